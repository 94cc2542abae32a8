// Next state of one power-on test stage: decide, run, abort and the record it writes.
`include "mb_widths.vh"
module mb_seq_stage #(
    parameter integer LIM_W = 24
) (
    // current stage
    input  wire [           2:0] state_i,
    input  wire [     LIM_W-1:0] wdog_i,
    input  wire                  hit_i,
    input  wire [ `MB_STG_W-1:0] stage_i,
    input  wire                  ready_i,
    input  wire                  enabled_i,
    input  wire [ `MB_STG_W-1:0] parent_i,
    input  wire                  parent_ok_i,
    // engine
    input  wire                  hung_i,
    input  wire                  free_i,
    input  wire                  done_i,
    input  wire [ `MB_RES_W-1:0] result_i,
    input  wire [     LIM_W-1:0] limit_i,
    // stop and freeze
    input  wire                  stopped_i,
    input  wire                  stopping_i,
    input  wire [`MB_CODE_W-1:0] stop_code_i,
    input  wire                  frz,
    // next stage
    output reg  [           2:0] state_o,
    output reg  [     LIM_W-1:0] wdog_o,
    output reg                   hit_o,
    output reg                   rec_o,
    output reg  [ `MB_RES_W-1:0] res_o,
    output reg                   start_o,
    output reg                   wdog_evt_o,
    output reg                   hung_rec_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RES_W = MB_RES_W;

  // Same encoding as the stage states of mb_seq_post.
  localparam [2:0] ST_DECIDE = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_ABORT = 3'd3;

  function [RES_W-1:0] seq_res;
    input [2:0] status;
    input [7:0] code;
    input [2:0] item;
    begin
      seq_res = {status, MB_UNIT_SEQ, code, 5'd0, item};
    end
  endfunction

  wire hang_res = (result_i[MB_RES_UN+:4] == MB_UNIT_SEQ) &&
      (result_i[MB_RES_CD+:8] == MB_CODE_ENG_HUNG);

  always @* begin
    state_o    = state_i;
    wdog_o     = wdog_i;
    hit_o      = hit_i;
    rec_o      = 1'b0;
    res_o      = {RES_W{1'b0}};
    start_o    = 1'b0;
    hung_rec_o = 1'b0;

    case (state_i)
      ST_DECIDE: begin
        if (stopped_i) begin
          rec_o = 1'b1;
          res_o = seq_res(MB_ST_ABORTED, stop_code_i, stage_i);
        end else if (stopping_i) begin
          state_o = ST_DECIDE;
        end else if (ready_i) begin
          if (!enabled_i) begin
            rec_o = 1'b1;
            res_o = seq_res(MB_ST_SKIPPED, MB_CODE_DISABLED, stage_i);
          end else if (!parent_ok_i) begin
            rec_o = 1'b1;
            res_o = seq_res(MB_ST_SKIPPED, MB_CODE_PARENT, parent_i);
          end else if (hung_i) begin
            rec_o      = 1'b1;
            res_o      = seq_res(MB_ST_FAIL, MB_CODE_ENG_HUNG, stage_i);
            hung_rec_o = 1'b1;
          end else if (free_i && !frz) begin
            start_o = 1'b1;
            wdog_o  = limit_i;
            hit_o   = 1'b0;
            state_o = ST_RUN;
          end
        end
      end

      ST_RUN: begin
        if (done_i) begin
          rec_o = 1'b1;
          res_o = result_i;
        end else if (stopping_i) begin
          state_o = ST_ABORT;
        end else if ((stage_i != MB_STG_CLK) && (wdog_i <= 1)) begin
          hit_o   = 1'b1;
          state_o = ST_ABORT;
        end else begin
          wdog_o = wdog_i - 1'b1;
        end
      end

      ST_ABORT: begin
        if (done_i) begin
          rec_o = 1'b1;
          if (hang_res) begin
            res_o = result_i;
          end else if (hit_i) begin
            res_o = seq_res(MB_ST_FAIL, MB_CODE_WDOG, stage_i);
          end else if (result_i[MB_RES_ST+:3] != MB_ST_ABORTED) begin
            res_o = result_i;
          end else begin
            res_o = seq_res(MB_ST_ABORTED, stop_code_i, stage_i);
          end
        end
      end

      default: ;
    endcase

    // Every watchdog failure a stage records raises the watchdog event. The
    // clock monitor counts the CLK stage's watchdog itself, so its expiry comes
    // as the engine result, which a stop that aborts the stage still records.
    wdog_evt_o = rec_o && (res_o[MB_RES_ST+:3] == MB_ST_FAIL) &&
        (res_o[MB_RES_CD+:8] == MB_CODE_WDOG);
  end

endmodule
