// Power-budget arbiter that lets lanes start memories while the held weights fit.
module mb_mbist_pwr #(
    parameter integer NLANE = 4,
    parameter integer NMEM  = 16,
    parameter integer MEM_W = 4,
    parameter integer NLM   = 4,
    parameter integer LM_W  = 2,
    parameter integer WT_W  = 4,
    parameter integer BUD_W = 8
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [     NLANE-1:0] req_i,
    input  wire [NLANE*LM_W-1:0] req_mem_i,
    input  wire [     NLANE-1:0] rel_i,
    input  wire [ NMEM*WT_W-1:0] weight_i,
    input  wire [     BUD_W-1:0] budget_i,
    output reg  [     NLANE-1:0] grant_o,
    output reg  [     NLANE-1:0] skip_o,
    output reg                   skip_evt_o,
    output reg  [     MEM_W-1:0] skip_mem_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg     [ WT_W-1:0] held_q      [0:NLANE-1];
  reg     [BUD_W-1:0] kept_q;  // held sum before the last grant
  reg     [ WT_W-1:0] grant_weight_q;  // weight of the last grant
  wire    [BUD_W-1:0] sum_q = kept_q + {{(BUD_W - WT_W) {1'b0}}, grant_weight_q};

  reg     [ WT_W-1:0] lane_weight [0:NLANE-1];
  reg     [MEM_W-1:0] lane_mem    [0:NLANE-1];
  reg     [NLANE-1:0] heavy;
  reg     [NLANE-1:0] fits;
  reg     [NLANE-1:0] cand;
  reg     [NLANE-1:0] pick;
  reg     [MEM_W-1:0] pick_mem;
  reg     [BUD_W-1:0] released;
  reg     [BUD_W-1:0] kept;
  reg     [ WT_W-1:0] grant_weight;
  reg                 found;
  integer             l;

  // CANDIDATES
  always @(*) begin
    for (l = 0; l < NLANE; l = l + 1) begin
      lane_mem[l] = l[MEM_W-1:0] * NLM[MEM_W-1:0] + {{(MEM_W - LM_W) {1'b0}}, req_mem_i[l*LM_W+:LM_W]};
      lane_weight[l] = weight_i[lane_mem[l]*WT_W+:WT_W];
      heavy[l] = ({{(BUD_W - WT_W) {1'b0}}, lane_weight[l]} > budget_i);
      fits[l] = ({1'b0, sum_q} + {{(BUD_W + 1 - WT_W) {1'b0}}, lane_weight[l]} <= {1'b0, budget_i});
      cand[l] = req_i[l] && !grant_o[l] && !skip_o[l] && (heavy[l] || fits[l]);
    end
  end

  // LOWEST LANE FIRST
  always @(*) begin
    pick        = {NLANE{1'b0}};
    pick_mem    = {MEM_W{1'b0}};
    found       = 1'b0;
    for (l = 0; l < NLANE; l = l + 1) begin
      if (cand[l] && !found) begin
        pick[l]     = 1'b1;
        pick_mem    = lane_mem[l];
        found       = 1'b1;
      end
    end
  end

  // HELD WEIGHT SUM
  // A granted weight is added to the sum one cycle later, together with the
  // releases, which keeps the adder behind the pick off the sum register.
  always @(*) begin
    released = {BUD_W{1'b0}};
    for (l = 0; l < NLANE; l = l + 1) begin
      if (rel_i[l]) begin
        released = released + {{(BUD_W - WT_W) {1'b0}}, held_q[l]};
      end
    end
    kept = sum_q - released;
    grant_weight = {WT_W{1'b0}};
    for (l = 0; l < NLANE; l = l + 1) begin
      if (pick[l] && !heavy[l]) begin
        grant_weight = lane_weight[l];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_o    <= {NLANE{1'b0}};
      skip_o     <= {NLANE{1'b0}};
      kept_q     <= {BUD_W{1'b0}};
      grant_weight_q <= {WT_W{1'b0}};
      skip_evt_o <= 1'b0;
      skip_mem_o <= {MEM_W{1'b0}};
      for (l = 0; l < NLANE; l = l + 1) begin
        held_q[l] <= {WT_W{1'b0}};
      end
    end else begin
      grant_o    <= pick & ~heavy;
      skip_o     <= pick & heavy;
      kept_q     <= kept;
      grant_weight_q <= grant_weight;
      skip_evt_o <= |(pick & heavy);
      skip_mem_o <= pick_mem;
      for (l = 0; l < NLANE; l = l + 1) begin
        if (pick[l] && !heavy[l]) begin
          held_q[l] <= lane_weight[l];
        end
      end
    end
  end

endmodule
