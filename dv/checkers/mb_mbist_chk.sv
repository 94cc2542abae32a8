// Engine handshake, power budget and lane rules of the memory-test engine.
module mb_mbist_chk #(
    parameter int NMEM = 16,
    parameter int NGRP = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              start,
    input logic              abort,
    input logic              busy,
    input logic              done,
    input logic [      22:0] result,
    input logic [  NMEM-1:0] own,
    input logic [NMEM*4-1:0] weight,
    input logic [       7:0] budget,
    input logic [       7:0] held_sum,
    input logic [  NMEM-1:0] fail_valid,
    input logic [  NGRP-1:0] evt_valid,
    input logic [NGRP*4-1:0] evt_mem,
    input logic [       4:0] log_count,
    input logic [  NMEM-1:0] ram_cs,
    input logic [  NMEM-1:0] fn_ready,
    input logic [  NMEM-1:0] mem_en,
    input logic              flow_busy,
    input logic              flow_lane_start,
    input logic [  NMEM-1:0] flow_mask,
    input logic [  NGRP-1:0] lane_fin,
    input logic [  NMEM-1:0] hold,
    input logic              upd_hold,
    input logic              load_run,
    input logic              load,
    input logic              load_busy,
    input logic              load_done,
    input logic              sol_wr
);

  localparam int MPG = NMEM / NGRP;
  localparam logic [2:0] ST_ABORTED = 3'd5;

  // POWER BUDGET
  logic [8:0] own_sum;
  always_comb begin
    own_sum = '0;
    for (int m = 0; m < NMEM; m++) begin
      if (own[m]) own_sum = own_sum + 9'(weight[4*m+:4]);
    end
  end

  a_budget_owned :
  assert property (@(posedge clk) disable iff (!rst_n) own_sum <= {1'b0, budget});

  a_budget_sum :
  assert property (@(posedge clk) disable iff (!rst_n) held_sum <= budget);

  // LANES
  logic [NGRP-1:0] group_multi;
  logic [NGRP-1:0] group_own_multi;
  always_comb begin
    for (int g = 0; g < NGRP; g++) begin
      group_multi[g] = !$onehot0(fail_valid[g*MPG+:MPG]);
      group_own_multi[g] = !$onehot0(own[g*MPG+:MPG]);
    end
  end

  a_one_report_per_group :
  assert property (@(posedge clk) disable iff (!rst_n) group_multi == '0);

  a_one_memory_per_lane :
  assert property (@(posedge clk) disable iff (!rst_n) group_own_multi == '0);

  // The lane releases a memory after its drain, which also ends the memory's
  // analysis, so every group event must come while the lane still holds it.
  logic [NGRP-1:0] evt_late;
  always_comb begin
    for (int g = 0; g < NGRP; g++) begin
      evt_late[g] = evt_valid[g] && !own[int'(evt_mem[4*g+:4])];
    end
  end

  a_event_before_end :
  assert property (@(posedge clk) disable iff (!rst_n) evt_late == '0);

  a_log_bound :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= 5'd16);

  // ENGINE HANDSHAKE
  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) (start && !busy) |=> busy);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_done_in_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy);

  a_busy_ends :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !busy);

  a_aborted_only_on_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    (done && result[22:20] == ST_ABORTED) |-> (abort || $past(
      abort
  )));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> own == '0);

  // REPAIR FLOW
  a_flow_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) flow_busy |-> busy);

  a_pass_in_mem_en :
  assert property (@(posedge clk) disable iff (!rst_n)
    flow_lane_start |-> ((flow_mask & ~mem_en) == '0 && lane_fin == '1));

  a_load_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !load_busy);

  // The loader reads the file twice and compares, so the file must hold still.
  a_no_write_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) (load || load_busy) |-> !sol_wr);

  a_load_ends :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> ##[1:$] load_done);

  // MEM_EN cannot change while the engine is busy. A repair-load run tests
  // no memory.
  logic [NMEM-1:0] tested;
  assign tested = load_run ? '0 : mem_en;

  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) hold != '0 |=> (fn_ready & $past(hold)) == '0);

  a_tested_held_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) (flow_busy && load_busy) |-> (hold & tested) == tested);

  a_tested_held_before_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    load |-> ((hold & tested) == tested) && (($past(hold) & tested) == tested));

  a_others_held_for_update :
  assert property (@(posedge clk) disable iff (!rst_n) (hold & ~tested) != '0 |-> upd_hold && load_busy);

  // COVERAGE
  c_abort_run :
  cover property (@(posedge clk) disable iff (!rst_n) busy && abort ##1 busy);

  c_full_log :
  cover property (@(posedge clk) disable iff (!rst_n) log_count == 5'd16);

  c_load_abort :
  cover property (@(posedge clk) disable iff (!rst_n) load_busy && abort);

endmodule

bind mb_mbist mb_mbist_chk #(
    .NMEM(NMEM),
    .NGRP(NGRP)
) u_mb_mbist_chk (
    .clk            (clk),
    .rst_n          (rst_clk_n),
    .start          (start_i),
    .abort          (abort_i),
    .busy           (busy_o),
    .done           (done_o),
    .result         (result_o),
    .own            (u_dispatch.lane_own),
    .weight         (weight),
    .budget         (budget),
    .held_sum       (u_dispatch.u_pwr.sum_q),
    .fail_valid     (col_fail),
    .evt_valid      (ge_valid),
    .evt_mem        (ge_mem),
    .log_count      (log_count),
    .ram_cs         (ram_cs_o),
    .fn_ready       (fn_ready_o),
    .mem_en         (mem_en),
    .flow_busy      (flow_busy),
    .flow_lane_start(flow_lane_start),
    .flow_mask      (flow_mask),
    .lane_fin       (lane_fin),
    .hold           (flow_hold),
    .upd_hold       (upd_hold),
    .load_run       (run_load_q),
    .load           (load),
    .load_busy      (load_busy),
    .load_done      (load_done),
    .sol_wr         (sol_wr)
);
