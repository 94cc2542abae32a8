// One logic domain's PRPG, phase shifter, X-mask, MISR and shadow.
module mb_pm_lane #(
    parameter integer NCHAIN = 64
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              seed_load_i,
    input  wire [      31:0] seed_i,
    input  wire              restore_i,
    input  wire              save_i,
    input  wire              mask_load_i,
    input  wire [NCHAIN-1:0] mask_i,
    input  wire [       1:0] shift_i,      // active halves this cycle
    input  wire              compact_i,
    output wire [NCHAIN-1:0] scan_in_o,
    input  wire [NCHAIN-1:0] scan_out_i,
    output wire [      63:0] misr_o
);

  localparam integer PRPG_W = 32;
  localparam integer MISR_W = 64;
  localparam integer HALF = NCHAIN / 2;

  reg     [PRPG_W-1:0] pm_prpg_q;
  reg     [PRPG_W-1:0] pm_prpg_d;
  reg     [MISR_W-1:0] pm_misr_q;
  reg     [MISR_W-1:0] pm_misr_d;
  reg     [PRPG_W-1:0] pm_shadow_prpg_q;
  reg     [MISR_W-1:0] pm_shadow_misr_q;
  reg     [NCHAIN-1:0] pm_mask_q;
  reg     [NCHAIN-1:0] pm_scan_in_q;
  reg     [NCHAIN-1:0] pm_scan_out_q;
  reg     [       1:0] pm_take_s1_q;
  reg     [       1:0] pm_take_s2_q;
  reg     [NCHAIN-1:0] pm_phase_d;
  reg     [MISR_W-1:0] pm_misr_in_d;
  wire                 pm_prpg_feedback;
  wire                 pm_misr_feedback;
  wire                 pm_shifting;
  integer              c;

  assign pm_shifting = |shift_i;
  assign pm_prpg_feedback = pm_prpg_q[31] ^ pm_prpg_q[21] ^ pm_prpg_q[1] ^ pm_prpg_q[0];
  assign pm_misr_feedback = pm_misr_q[63] ^ pm_misr_q[62] ^ pm_misr_q[60] ^ pm_misr_q[59];

  // PHASE SHIFTER
  always @(*) begin
    for (c = 0; c < NCHAIN; c = c + 1) begin
      pm_phase_d[c] = pm_prpg_q[c&31] ^ pm_prpg_q[(5*(c&31)+2+3*(c>>5))&31] ^
          pm_prpg_q[(13*(c&31)+6+11*(c>>5))&31];
    end
  end

  // MISR INPUT
  always @(*) begin
    pm_misr_in_d = {MISR_W{1'b0}};
    for (c = 0; c < NCHAIN; c = c + 1) begin
      pm_misr_in_d[c] = pm_scan_out_q[c] & ~pm_mask_q[c] & pm_take_s2_q[(c>=HALF)?1 : 0];
    end
  end

  // NEXT STATE
  always @(*) begin
    pm_prpg_d = pm_prpg_q;
    pm_misr_d = pm_misr_q;
    if (seed_load_i) begin
      pm_prpg_d = seed_i;
      pm_misr_d = {MISR_W{1'b0}};
    end else if (restore_i) begin
      pm_prpg_d = pm_shadow_prpg_q;
      pm_misr_d = pm_shadow_misr_q;
    end else begin
      if (pm_shifting) begin
        pm_prpg_d = {pm_prpg_q[PRPG_W-2:0], pm_prpg_feedback};
      end
      if (|pm_take_s2_q) begin
        pm_misr_d = {pm_misr_q[MISR_W-2:0], pm_misr_feedback} ^ pm_misr_in_d;
      end
    end
  end

  // STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_prpg_q <= {PRPG_W{1'b0}};
      pm_misr_q <= {MISR_W{1'b0}};
      pm_shadow_prpg_q <= {PRPG_W{1'b0}};
      pm_shadow_misr_q <= {MISR_W{1'b0}};
      pm_mask_q <= {NCHAIN{1'b0}};
    end else begin
      pm_prpg_q <= pm_prpg_d;
      pm_misr_q <= pm_misr_d;
      if (save_i) begin
        pm_shadow_prpg_q <= pm_prpg_q;
        pm_shadow_misr_q <= pm_misr_q;
      end
      if (mask_load_i) begin
        pm_mask_q <= mask_i;
      end
    end
  end

  // SCAN PORTS AND COMPACTION PIPELINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_scan_in_q  <= {NCHAIN{1'b0}};
      pm_scan_out_q <= {NCHAIN{1'b0}};
      pm_take_s1_q  <= 2'b00;
      pm_take_s2_q  <= 2'b00;
    end else begin
      if (pm_shifting) begin
        pm_scan_in_q <= pm_phase_d;
      end
      pm_scan_out_q <= scan_out_i;
      pm_take_s1_q  <= compact_i ? shift_i : 2'b00;
      pm_take_s2_q  <= pm_take_s1_q;
    end
  end

  assign scan_in_o = pm_scan_in_q;
  assign misr_o = pm_misr_q;

endmodule
