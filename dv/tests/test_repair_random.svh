task automatic test_rep_random();
  $display("ERROR: rep_random not written yet");
  $display("TEST FAILED");
  $fatal(1, "rep_random");
endtask
