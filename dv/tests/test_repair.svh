task automatic test_rep_smoke();
  $display("ERROR: rep_smoke not written yet");
  $display("TEST FAILED");
  $fatal(1, "rep_smoke");
endtask
