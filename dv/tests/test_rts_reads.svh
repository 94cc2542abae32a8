// MEM_STATE reads that collide with the scheduler's own fetches of the resume table
task automatic test_rts_state_reads();
  logic [31:0] data;
  int reads;
  int gap_min;
  int gap_max;

  rts_begin();
  rts_model.item_en = 32'h0003_0000;  // memories 0 and 1
  rts_model.mem_words = 16;
  rts_write_config();
  mem_fill_random(0);
  mem_fill_random(1);
  rts_enable();

  // Reads with random gaps of up to two cycles, so some land on a fetch.
  rts_window(1'b1);
  for (reads = 0; reads < 600; reads++) begin
    clocks($urandom_range(2));
    rd(SCHED_MEM_STATE0 + 16'(4 * (reads % 2)), data);
    check(data[11:0] % 16 == 0 && data[27:16] == data[11:0], $sformatf(
          "MEM_STATE%0d read 0x%08h in a window of whole 16-word slices", reads % 2, data));
  end
  rts_window(1'b0);
  rts_wait_idle("state reads");

  // Each read holds the table for a cycle, which may delay the next request by one.
  gap_min = 0;
  gap_max = 0;
  for (int i = 1; i < rts_slices.size(); i++) begin
    int gap;
    gap = int'(rts_slices[i].start - rts_slices[i-1].stop);
    if (i == 1 || gap < gap_min) gap_min = gap;
    if (gap > gap_max) gap_max = gap;
  end
  figure("state_reads_slices", rts_slices.size());
  figure("state_reads_gap_min", gap_min);
  figure("state_reads_gap_max", gap_max);
  check(rts_slices.size() >= 8, "state reads: fewer than eight slices in the window");
  check(gap_max <= gap_min + 1, $sformatf(
        "state reads: gaps between slices from %0d to %0d cycles", gap_min, gap_max));
  rts_check_slices("state reads");
  rts_check_state("state reads");
  check_flt("state reads");
endtask
