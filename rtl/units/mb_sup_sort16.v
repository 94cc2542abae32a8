// Pipelined Batcher odd-even merge sort of 16 samples, returning the sum of the middle two.
module mb_sup_sort16 #(
    parameter integer SAMPLE_W = 12,
    parameter integer TAG_W    = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   valid_i,
    input  wire [16*SAMPLE_W-1:0] samples_i,
    input  wire [      TAG_W-1:0] tag_i,
    output wire                   valid_o,
    output reg  [     SAMPLE_W:0] sum_o,
    output wire [      TAG_W-1:0] tag_o,
    output wire                   busy_o
);

  localparam integer COUNT = 16;
  localparam integer LEVELS = 10;
  localparam integer STAGES = LEVELS >> 1;
  localparam integer VEC_W = COUNT * SAMPLE_W;
  localparam integer LOWER_MID = 7;
  localparam integer UPPER_MID = 8;

  // NETWORK SHAPE
  // Level l compares a with a+k inside blocks of 2p, with p = 2^pe and k = 2^ke.
  function integer level_pe;
    input integer level;
    begin
      if (level <= 1) level_pe = 0;
      else if (level <= 3) level_pe = 1;
      else if (level <= 6) level_pe = 2;
      else level_pe = 3;
    end
  endfunction

  function integer level_ke;
    input integer level;
    begin
      case (level)
        1: level_ke = 0;
        2: level_ke = 1;
        3: level_ke = 0;
        4: level_ke = 2;
        5: level_ke = 1;
        6: level_ke = 0;
        7: level_ke = 3;
        8: level_ke = 2;
        9: level_ke = 1;
        default: level_ke = 0;
      endcase
    end
  endfunction

  function integer is_lower;
    input integer index;
    input integer pe;
    input integer ke;
    integer span;
    integer offset;
    begin
      span = 1 << ke;
      offset = span & ((1 << pe) - 1);
      is_lower = ((((index + span) < COUNT) && (index >= offset) &&
                 (((index - offset) & (2 * span - 1)) < span) &&
                 ((index >> (pe + 1)) == ((index + span) >> (pe + 1)))) ? 1 : 0);
    end
  endfunction

  // LEVELS
  wire [VEC_W-1:0] sort_level[0:LEVELS];  // input of each level
  wire [VEC_W-1:0] sort_cmp[1:LEVELS];  // output of each level's comparators
  reg [VEC_W-1:0] sort_stage_q[1:STAGES];
  reg [STAGES:1] sort_valid_q;
  reg [TAG_W-1:0] sort_tag_q[1:STAGES+1];
  reg sort_valid_sum_q;

  assign sort_level[0] = samples_i;

  genvar level;
  genvar index;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer PE = level_pe(level);
      localparam integer KE = level_ke(level);
      localparam integer SPAN = 1 << KE;

      for (index = 0; index < COUNT; index = index + 1) begin : g_elem
        if (is_lower(index, PE, KE) != 0) begin : g_min
          wire [SAMPLE_W-1:0] own = sort_level[level-1][index*SAMPLE_W+:SAMPLE_W];
          wire [SAMPLE_W-1:0] other = sort_level[level-1][(index+SPAN)*SAMPLE_W+:SAMPLE_W];
          assign sort_cmp[level][index*SAMPLE_W+:SAMPLE_W] = (other < own) ? other : own;
        end else if ((index >= SPAN) && (is_lower(index - SPAN, PE, KE) != 0)) begin : g_max
          wire [SAMPLE_W-1:0] own = sort_level[level-1][index*SAMPLE_W+:SAMPLE_W];
          wire [SAMPLE_W-1:0] other = sort_level[level-1][(index-SPAN)*SAMPLE_W+:SAMPLE_W];
          assign sort_cmp[level][index*SAMPLE_W+:SAMPLE_W] = (other > own) ? other : own;
        end else begin : g_pass
          assign sort_cmp[level][index*SAMPLE_W+:SAMPLE_W] =
              sort_level[level-1][index*SAMPLE_W+:SAMPLE_W];
        end
      end

      // a register after every second level
      if ((level & 1) == 0) begin : g_reg
        always @(posedge clk) begin
          sort_stage_q[level>>1] <= sort_cmp[level];
        end
        assign sort_level[level] = sort_stage_q[level>>1];
      end else begin : g_wire
        assign sort_level[level] = sort_cmp[level];
      end
    end
  endgenerate

  // VALID AND TAG
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_valid_q     <= {STAGES{1'b0}};
      sort_valid_sum_q <= 1'b0;
    end else begin
      sort_valid_q     <= {sort_valid_q[STAGES-1:1], valid_i};
      sort_valid_sum_q <= sort_valid_q[STAGES];
    end
  end

  always @(posedge clk) begin
    sort_tag_q[1] <= tag_i;
    for (stage = 2; stage <= STAGES + 1; stage = stage + 1) begin
      sort_tag_q[stage] <= sort_tag_q[stage-1];
    end
  end

  // MIDDLE PAIR
  always @(posedge clk) begin
    sum_o <= {1'b0, sort_level[LEVELS][LOWER_MID*SAMPLE_W+:SAMPLE_W]} +
             {1'b0, sort_level[LEVELS][UPPER_MID*SAMPLE_W+:SAMPLE_W]};
  end

  assign valid_o = sort_valid_sum_q;
  assign tag_o   = sort_tag_q[STAGES+1];
  assign busy_o  = (|sort_valid_q) || sort_valid_sum_q;

endmodule
