// Pipelined shift-subtract divider giving a rail's rounded deviation from nominal in per-mil.
module mb_sup_div #(
    parameter integer SAMPLE_W = 12,
    parameter integer DEV_W    = 12,
    parameter integer TAG_W    = 4
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                valid_i,
    input  wire [  SAMPLE_W:0] sum_i,    // twice the median
    input  wire [SAMPLE_W-1:0] nom_i,
    input  wire [   TAG_W-1:0] tag_i,
    output wire                valid_o,
    output wire [   DEV_W-1:0] dev_o,    // two's complement, saturated
    output wire [   TAG_W-1:0] tag_o,
    output wire                busy_o
);

  // SIZES
  localparam integer MAG_W = SAMPLE_W + 1;  // |sum - 2 nom|
  localparam integer DEN_W = SAMPLE_W + 1;  // 2 nom
  localparam integer NUM_W = MAG_W + 10;  // 1000 |D| + nom
  localparam integer QUO_W = DEV_W - 1;  // magnitude bits of the result
  localparam integer SHIFT_W = DEN_W + QUO_W;  // widest shifted divisor
  localparam integer STEPS_PER_STAGE = 1;  // one subtract a stage meets 96 MHz at the slow corner
  localparam integer DIV_STAGES = (QUO_W + STEPS_PER_STAGE - 1) / STEPS_PER_STAGE;
  localparam [QUO_W-1:0] QUO_MAX = {QUO_W{1'b1}};

  // PREPARE
  reg                 div_valid_s1;
  reg                 div_neg_s1;
  reg  [   MAG_W-1:0] div_mag_s1;
  reg  [SAMPLE_W-1:0] div_nom_s1;
  reg  [   TAG_W-1:0] div_tag_s1;
  reg                 div_valid_s2;
  reg                 div_neg_s2;
  reg  [   NUM_W-1:0] div_num_s2;
  reg  [   DEN_W-1:0] div_den_s2;
  reg  [   TAG_W-1:0] div_tag_s2;

  wire [   MAG_W+1:0] div_diff;
  wire [   NUM_W-1:0] div_scaled;

  assign div_diff = {2'b00, sum_i} - {2'b00, nom_i, 1'b0};

  // 1000 x = 1024 x - 16 x - 8 x
  assign div_scaled = ({div_mag_s1, 10'd0} - {{6{1'b0}}, div_mag_s1, 4'd0}) -
                      {{7{1'b0}}, div_mag_s1, 3'd0} + {{(NUM_W-SAMPLE_W){1'b0}}, div_nom_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_valid_s1 <= 1'b0;
      div_valid_s2 <= 1'b0;
    end else begin
      div_valid_s1 <= valid_i;
      div_valid_s2 <= div_valid_s1;
    end
  end

  always @(posedge clk) begin
    div_neg_s1 <= div_diff[MAG_W+1];
    div_mag_s1 <= div_diff[MAG_W+1] ? (~div_diff[MAG_W-1:0] + 1'b1) : div_diff[MAG_W-1:0];
    div_nom_s1 <= nom_i;
    div_tag_s1 <= tag_i;
    div_neg_s2 <= div_neg_s1;
    div_num_s2 <= div_scaled;
    div_den_s2 <= {div_nom_s1, 1'b0};
    div_tag_s2 <= div_tag_s1;
  end

  // DIVIDE
  // Stage k settles two quotient bits, most significant first, against the divisor shifted into place.
  reg  [     DIV_STAGES:1] div_valid_q;
  reg  [        NUM_W-1:0] div_rem_q    [1:DIV_STAGES];
  reg  [        QUO_W-1:0] div_quo_q    [1:DIV_STAGES];
  reg  [        DEN_W-1:0] div_den_q    [1:DIV_STAGES];
  reg  [     DIV_STAGES:1] div_neg_q;
  reg  [     DIV_STAGES:1] div_ovf_q;
  reg  [        TAG_W-1:0] div_tag_q    [1:DIV_STAGES];

  wire [SHIFT_W+NUM_W-1:0] div_limit;
  wire                     div_overflow;

  // A quotient of 2^QUO_W or more saturates, so the restoring steps below never overflow.
  assign div_limit = {{NUM_W{1'b0}}, div_den_s2, {QUO_W{1'b0}}};
  assign div_overflow = ({{SHIFT_W{1'b0}}, div_num_s2} >= div_limit);

  genvar stage;
  generate
    for (stage = 1; stage <= DIV_STAGES; stage = stage + 1) begin : g_stage
      wire                        valid_in;
      wire    [        NUM_W-1:0] rem_in;
      wire    [        QUO_W-1:0] quo_in;
      wire    [        DEN_W-1:0] den_in;
      wire                        neg_in;
      wire                        ovf_in;
      wire    [        TAG_W-1:0] tag_in;
      reg     [        NUM_W-1:0] rem_d;
      reg     [        QUO_W-1:0] quo_d;
      reg     [SHIFT_W+NUM_W-1:0] trial;
      integer                     step;
      integer                     bit_pos;

      if (stage == 1) begin : g_first
        assign valid_in = div_valid_s2;
        assign rem_in   = div_num_s2;
        assign quo_in   = {QUO_W{1'b0}};
        assign den_in   = div_den_s2;
        assign neg_in   = div_neg_s2;
        assign ovf_in   = div_overflow;
        assign tag_in   = div_tag_s2;
      end else begin : g_next
        assign valid_in = div_valid_q[stage-1];
        assign rem_in   = div_rem_q[stage-1];
        assign quo_in   = div_quo_q[stage-1];
        assign den_in   = div_den_q[stage-1];
        assign neg_in   = div_neg_q[stage-1];
        assign ovf_in   = div_ovf_q[stage-1];
        assign tag_in   = div_tag_q[stage-1];
      end

      always @(*) begin
        rem_d = rem_in;
        quo_d = quo_in;
        trial = {(SHIFT_W + NUM_W) {1'b0}};
        for (step = 0; step < STEPS_PER_STAGE; step = step + 1) begin
          bit_pos = QUO_W - 1 - (stage - 1) * STEPS_PER_STAGE - step;
          if (bit_pos >= 0) begin
            trial = {{SHIFT_W{1'b0}}, rem_d} -
                    ({{(SHIFT_W + NUM_W - DEN_W) {1'b0}}, den_in} << bit_pos);
            if (!trial[SHIFT_W+NUM_W-1]) begin
              rem_d = trial[NUM_W-1:0];
              quo_d[bit_pos] = 1'b1;
            end
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          div_valid_q[stage] <= 1'b0;
        end else begin
          div_valid_q[stage] <= valid_in;
        end
      end

      always @(posedge clk) begin
        div_rem_q[stage] <= rem_d;
        div_quo_q[stage] <= quo_d;
        div_den_q[stage] <= den_in;
        div_neg_q[stage] <= neg_in;
        div_ovf_q[stage] <= ovf_in;
        div_tag_q[stage] <= tag_in;
      end
    end
  endgenerate

  // SIGN AND SATURATION
  reg              dev_valid_q;
  reg  [DEV_W-1:0] dev_q;
  reg  [TAG_W-1:0] dev_tag_q;
  wire [QUO_W-1:0] dev_magnitude;

  assign dev_magnitude = div_ovf_q[DIV_STAGES] ? QUO_MAX : div_quo_q[DIV_STAGES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dev_valid_q <= 1'b0;
    end else begin
      dev_valid_q <= div_valid_q[DIV_STAGES];
    end
  end

  always @(posedge clk) begin
    dev_q <= div_neg_q[DIV_STAGES] ? (~{1'b0, dev_magnitude} + 1'b1) : {1'b0, dev_magnitude};
    dev_tag_q <= div_tag_q[DIV_STAGES];
  end

  assign valid_o = dev_valid_q;
  assign dev_o   = dev_q;
  assign tag_o   = dev_tag_q;
  assign busy_o  = div_valid_s1 || div_valid_s2 || (|div_valid_q) || dev_valid_q;

endmodule
