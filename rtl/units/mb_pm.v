// Pattern source and compactor: lanes, seed, golden and X-mask tables, compare.
module mb_pm #(
    parameter integer NDOM   = 4,
    parameter integer NCHAIN = 64
) (
    input  wire                   clk,
    input  wire                   rst_clk_n,
    // register window
    input  wire                   rb_sel_i,
    input  wire [           11:0] rb_addr_i,
    input  wire [           31:0] rb_wdata_i,
    input  wire                   rb_wr_i,
    input  wire                   rb_rd_i,
    output wire [           31:0] rb_rdata_o,
    output wire                   rb_err_o,
    input  wire                   busy_i,
    input  wire                   sig_ok_i,
    // table requests
    input  wire                   req_i,
    input  wire [            2:0] op_i,
    input  wire [            1:0] seg_i,
    input  wire [            1:0] xsel_i,
    input  wire [            3:0] entry_i,
    input  wire                   diag_i,
    input  wire                   flip_i,
    input  wire [       NDOM-1:0] dom_i,
    output wire                   ack_o,
    output wire                   fail_o,
    output wire [            1:0] fail_dom_o,
    output wire [           15:0] seed_zero_o,
    // lanes
    input  wire [       NDOM-1:0] lane_restore_i,
    input  wire [       NDOM-1:0] lane_save_i,
    input  wire [     2*NDOM-1:0] lane_shift_i,
    input  wire                   lane_compact_i,
    output wire [NDOM*NCHAIN-1:0] scan_in_o,
    input  wire [NDOM*NCHAIN-1:0] scan_out_i
);

  // Shared includes carry more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  `include "mb_lbist_tables.vh"
  `include "mb_pm_golden.vh"
  /* verilator lint_on UNUSEDPARAM */

  // OPERATIONS
  localparam [2:0] OP_SEED = 3'd1;
  localparam [2:0] OP_MASK = 3'd2;
  localparam [2:0] OP_CMP = 3'd3;
  localparam [2:0] OP_SELF = 3'd4;
  localparam [2:0] OP_RESUME = 3'd5;

  localparam integer ENTRIES = 16;
  // The small build's goldens differ because its domain has 16 chains.
  localparam [16*64-1:0] GOLDEN_INIT = (NCHAIN < 64) ? MB_PM_GOLDEN_SMALL_INIT : MB_PM_GOLDEN_INIT;
  localparam integer ENTRY_W = 4;
  localparam integer WORD_W = 32;
  localparam integer LO_W = (NCHAIN > WORD_W) ? WORD_W : NCHAIN;
  localparam integer HI_W = (NCHAIN > WORD_W) ? NCHAIN - WORD_W : 1;
  localparam integer ITEM_W = 5;  // {slot, segment, pass}
  localparam integer ITEMS_SELF = 4 * 2 * NDOM - 1;
  localparam integer ITEMS_DOM = NDOM - 1;
  localparam [ITEM_W-1:0] ITEM_LAST_SELF = ITEMS_SELF[ITEM_W-1:0];
  localparam [ITEM_W-1:0] ITEM_LAST_DOM = ITEMS_DOM[ITEM_W-1:0];

  // READ KINDS
  localparam [2:0] RD_NONE = 3'd0;
  localparam [2:0] RD_SEED = 3'd1;
  localparam [2:0] RD_GOLD_LO = 3'd2;
  localparam [2:0] RD_GOLD_HI = 3'd3;
  localparam [2:0] RD_MASK_LO = 3'd4;
  localparam [2:0] RD_MASK_HI = 3'd5;
  localparam [2:0] RD_SIG = 3'd6;

  function automatic [ENTRIES*WORD_W-1:0] half_words;
    input [ENTRIES*64-1:0] table_bits;
    input integer upper;
    integer k;
    begin
      for (k = 0; k < ENTRIES; k = k + 1) begin
        half_words[k*WORD_W+:WORD_W] = table_bits[k*64+upper*WORD_W+:WORD_W];
      end
    end
  endfunction

  function automatic [ENTRIES*LO_W-1:0] mask_lo_init;
    input [ENTRIES*64-1:0] table_bits;
    integer k;
    begin
      for (k = 0; k < ENTRIES; k = k + 1) begin
        mask_lo_init[k*LO_W+:LO_W] = table_bits[k*64+:LO_W];
      end
    end
  endfunction

  function automatic [ENTRIES*HI_W-1:0] mask_hi_init;
    input [ENTRIES*64-1:0] table_bits;
    integer k;
    begin
      for (k = 0; k < ENTRIES; k = k + 1) begin
        mask_hi_init[k*HI_W+:HI_W] = table_bits[k*64+WORD_W+:HI_W];
      end
    end
  endfunction

  function automatic [ENTRIES-1:0] zero_words;
    input [ENTRIES*WORD_W-1:0] table_bits;
    integer k;
    begin
      for (k = 0; k < ENTRIES; k = k + 1) begin
        zero_words[k] = (table_bits[k*WORD_W+:WORD_W] == {WORD_W{1'b0}});
      end
    end
  endfunction

  // ADDRESS DECODE
  wire               pm_window_ok = rb_sel_i && (rb_addr_i[11:9] == 3'd0);
  wire               pm_hit_seed = pm_window_ok && (rb_addr_i[8:6] == 3'b000);
  wire               pm_hit_gold = pm_window_ok && (rb_addr_i[8:7] == 2'b01);
  wire               pm_hit_mask = pm_window_ok && (rb_addr_i[8:7] == 2'b10);
  wire               pm_hit_sig = pm_window_ok && (rb_addr_i[8:5] == 4'b1100);
  wire               pm_rb_unused = |rb_addr_i[1:0];  // word aligned by the bus
  wire [ENTRY_W-1:0] pm_rb_entry = pm_hit_seed ? rb_addr_i[5:2] : rb_addr_i[6:3];
  wire               pm_rb_upper = rb_addr_i[2];
  wire               pm_table_wr = rb_wr_i && !busy_i;
  wire               pm_rb_table_rd = rb_rd_i && (pm_hit_seed || pm_hit_gold || pm_hit_mask);

  // SEQUENCER SIGNALS
  reg                pm_active_q;
  reg  [        2:0] pm_op_q;
  reg  [        1:0] pm_seg_q;
  reg  [        1:0] pm_xsel_q;
  reg  [        3:0] pm_entry_q;
  reg                pm_diag_q;
  reg                pm_flip_pending_q;
  reg  [   NDOM-1:0] pm_dom_q;
  reg  [ ITEM_W-1:0] pm_item_q;
  reg                pm_s1_valid_q;
  reg  [        1:0] pm_s1_dom_q;
  reg                pm_s1_pass_q;
  reg                pm_s1_flip_q;
  reg                pm_s2_valid_q;
  reg                pm_s2_equal_q;
  reg                pm_s2_expect_q;
  reg  [        1:0] pm_s2_dom_q;
  reg                pm_fail_q;
  reg  [        1:0] pm_fail_dom_q;
  reg                pm_ack_q;
  wire [ ITEM_W-1:0] pm_item_last;
  wire [        1:0] pm_item_dom;
  wire [        1:0] pm_item_seg;
  wire               pm_item_pass;
  wire               pm_item_used;
  wire               pm_issue;
  reg  [ENTRY_W-1:0] pm_seq_entry;

  // TABLES
  wire [ WORD_W-1:0] pm_seed_rdata;
  wire [ WORD_W-1:0] pm_gold_lo_rdata;
  wire [ WORD_W-1:0] pm_gold_hi_rdata;
  wire [   LO_W-1:0] pm_mask_lo_rdata;
  wire [   HI_W-1:0] pm_mask_hi_rdata;
  wire [ENTRY_W-1:0] pm_table_raddr = pm_rb_table_rd ? pm_rb_entry : pm_seq_entry;
  wire               pm_table_re = pm_rb_table_rd || pm_issue;

  mb_ram_rf #(
      .WIDTH (WORD_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W),
      .INIT  (MB_PM_SEED_INIT)
  ) u_seed (
      .clk    (clk),
      .rst_n  (rst_clk_n),
      .we_i   (pm_table_wr && pm_hit_seed),
      .waddr_i(pm_rb_entry),
      .wdata_i(rb_wdata_i),
      .re_i   (pm_table_re),
      .raddr_i(pm_table_raddr),
      .rdata_o(pm_seed_rdata)
  );

  mb_ram_rf #(
      .WIDTH (WORD_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W),
      .INIT  (half_words(GOLDEN_INIT, 0))
  ) u_gold_lo (
      .clk    (clk),
      .rst_n  (rst_clk_n),
      .we_i   (pm_table_wr && pm_hit_gold && !pm_rb_upper),
      .waddr_i(pm_rb_entry),
      .wdata_i(rb_wdata_i),
      .re_i   (pm_table_re),
      .raddr_i(pm_table_raddr),
      .rdata_o(pm_gold_lo_rdata)
  );

  mb_ram_rf #(
      .WIDTH (WORD_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W),
      .INIT  (half_words(GOLDEN_INIT, 1))
  ) u_gold_hi (
      .clk    (clk),
      .rst_n  (rst_clk_n),
      .we_i   (pm_table_wr && pm_hit_gold && pm_rb_upper),
      .waddr_i(pm_rb_entry),
      .wdata_i(rb_wdata_i),
      .re_i   (pm_table_re),
      .raddr_i(pm_table_raddr),
      .rdata_o(pm_gold_hi_rdata)
  );

  mb_ram_rf #(
      .WIDTH (LO_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W),
      .INIT  (mask_lo_init(MB_PM_XMASK_INIT))
  ) u_mask_lo (
      .clk    (clk),
      .rst_n  (rst_clk_n),
      .we_i   (pm_table_wr && pm_hit_mask && !pm_rb_upper),
      .waddr_i(pm_rb_entry),
      .wdata_i(rb_wdata_i[LO_W-1:0]),
      .re_i   (pm_table_re),
      .raddr_i(pm_table_raddr),
      .rdata_o(pm_mask_lo_rdata)
  );

  generate
    if (NCHAIN > WORD_W) begin : g_mask_hi
      mb_ram_rf #(
          .WIDTH (HI_W),
          .DEPTH (ENTRIES),
          .ADDR_W(ENTRY_W),
          .INIT  (mask_hi_init(MB_PM_XMASK_INIT))
      ) u_mask_hi (
          .clk    (clk),
          .rst_n  (rst_clk_n),
          .we_i   (pm_table_wr && pm_hit_mask && pm_rb_upper),
          .waddr_i(pm_rb_entry),
          .wdata_i(rb_wdata_i[HI_W-1:0]),
          .re_i   (pm_table_re),
          .raddr_i(pm_table_raddr),
          .rdata_o(pm_mask_hi_rdata)
      );
    end else begin : g_no_mask_hi
      assign pm_mask_hi_rdata = {HI_W{1'b0}};
    end
  endgenerate

  // ZERO SEEDS
  // One flag per seed entry, kept with every write, so that the start-time
  // check reads them all at once instead of walking the table.
  reg [ENTRIES-1:0] pm_seed_zero_q;

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      pm_seed_zero_q <= zero_words(MB_PM_SEED_INIT);
    end else if (pm_table_wr && pm_hit_seed) begin
      pm_seed_zero_q[pm_rb_entry] <= (rb_wdata_i == 32'd0);
    end
  end

  assign seed_zero_o = pm_seed_zero_q;

  // LANES
  wire [NDOM*64-1:0] pm_lane_misr;
  reg [4*64-1:0] pm_misr_all;  // signatures padded to four domains
  wire [NCHAIN-1:0] pm_mask_word;
  wire [31:0] pm_seed_word = pm_seed_rdata;

  generate
    if (NCHAIN > WORD_W) begin : g_mask_wide
      assign pm_mask_word = {pm_mask_hi_rdata, pm_mask_lo_rdata};
    end else begin : g_mask_narrow
      assign pm_mask_word = pm_mask_lo_rdata;
    end
  endgenerate

  // The domain numbers are two bits wide in every build, so the signatures
  // are read from a copy with four entries, zero above NDOM.
  always @(*) begin
    pm_misr_all = {4 * 64{1'b0}};
    pm_misr_all[NDOM*64-1:0] = pm_lane_misr;
  end

  genvar d;
  generate
    for (d = 0; d < NDOM; d = d + 1) begin : g_lane
      mb_pm_lane #(
          .NCHAIN(NCHAIN)
      ) u_lane (
          .clk        (clk),
          .rst_n      (rst_clk_n),
          .seed_load_i(pm_s1_valid_q && (pm_op_q == OP_SEED) && (pm_s1_dom_q == d)),
          .seed_i     (pm_seed_word),
          .restore_i  (lane_restore_i[d]),
          .save_i     (lane_save_i[d]),
          .mask_load_i(pm_s1_valid_q && (pm_op_q == OP_MASK) && (pm_s1_dom_q == d)),
          .mask_i     (pm_mask_word),
          .shift_i    (lane_shift_i[2*d+:2]),
          .compact_i  (lane_compact_i),
          .scan_in_o  (scan_in_o[d*NCHAIN+:NCHAIN]),
          .scan_out_i (scan_out_i[d*NCHAIN+:NCHAIN]),
          .misr_o     (pm_lane_misr[d*64+:64])
      );
    end
  endgenerate

  // SEQUENCER
  // Items run {slot, segment, pass} for the self-check and {slot} otherwise.
  // Slot n serves the n-th domain of the request, so the domains of a run
  // take the first slots and an operation lasts the same whatever they are.
  wire [1:0] pm_item_slot = (pm_op_q == OP_SELF) ? pm_item_q[4:3] : pm_item_q[1:0];
  assign pm_item_seg  = pm_item_q[2:1];
  assign pm_item_pass = (pm_op_q == OP_SELF) && pm_item_q[0];
  assign pm_item_last = (pm_op_q == OP_SELF) ? ITEM_LAST_SELF : ITEM_LAST_DOM;

  reg     [3:0] pm_dom_all;
  reg     [2:0] pm_slot_count;
  reg     [1:0] pm_slot_dom;
  reg           pm_slot_used;
  integer       k;

  always @(*) begin
    pm_dom_all = 4'd0;
    pm_dom_all[NDOM-1:0] = pm_dom_q;
    pm_slot_count = 3'd0;
    pm_slot_dom = 2'd0;
    pm_slot_used = 1'b0;
    for (k = 0; k < 4; k = k + 1) begin
      if (pm_dom_all[k]) begin
        if (pm_slot_count == {1'b0, pm_item_slot}) begin
          pm_slot_dom  = k[1:0];
          pm_slot_used = 1'b1;
        end
        pm_slot_count = pm_slot_count + 3'd1;
      end
    end
  end

  assign pm_item_dom = pm_slot_dom;
  assign pm_item_used = pm_slot_used;
  assign pm_issue = pm_active_q && !pm_rb_table_rd && pm_item_used;

  always @(*) begin
    case (pm_op_q)
      OP_MASK: pm_seq_entry = {pm_item_dom, pm_xsel_q};
      OP_SELF: pm_seq_entry = {pm_item_seg, pm_item_dom};
      OP_CMP: pm_seq_entry = pm_diag_q ? pm_entry_q : {pm_seg_q, pm_item_dom};
      // A resume reads the seed without loading it, to take as long as a reseed.
      OP_RESUME: pm_seq_entry = {pm_seg_q, pm_item_dom};
      default: pm_seq_entry = {pm_seg_q, pm_item_dom};
    endcase
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      pm_active_q <= 1'b0;
      pm_op_q <= 3'd0;
      pm_seg_q <= 2'd0;
      pm_xsel_q <= 2'd0;
      pm_entry_q <= 4'd0;
      pm_diag_q <= 1'b0;
      pm_flip_pending_q <= 1'b0;
      pm_dom_q <= {NDOM{1'b0}};
      pm_item_q <= {ITEM_W{1'b0}};
      pm_s1_valid_q <= 1'b0;
      pm_s1_dom_q <= 2'd0;
      pm_s1_pass_q <= 1'b0;
      pm_s1_flip_q <= 1'b0;
      pm_ack_q <= 1'b0;
    end else begin
      pm_ack_q <= 1'b0;
      pm_s1_valid_q <= pm_issue;
      if (pm_issue) begin
        pm_s1_dom_q  <= pm_item_dom;
        pm_s1_pass_q <= pm_item_pass;
        pm_s1_flip_q <= pm_flip_pending_q && !pm_item_pass;
        if (!pm_item_pass && ((pm_op_q == OP_CMP) || (pm_op_q == OP_SELF))) begin
          pm_flip_pending_q <= 1'b0;
        end
      end
      if (req_i && !pm_active_q) begin
        pm_active_q <= 1'b1;
        pm_op_q <= op_i;
        pm_seg_q <= seg_i;
        pm_xsel_q <= xsel_i;
        pm_entry_q <= entry_i;
        pm_diag_q <= diag_i;
        pm_flip_pending_q <= flip_i;
        pm_dom_q <= dom_i;
        pm_item_q <= {ITEM_W{1'b0}};
      end else if (pm_active_q && (pm_issue || !pm_item_used)) begin
        if (pm_item_q == pm_item_last) begin
          pm_active_q <= 1'b0;
        end else begin
          pm_item_q <= pm_item_q + 1'b1;
        end
      end
      if (!pm_active_q && (pm_op_q != 3'd0) && !pm_s1_valid_q && !pm_s2_valid_q) begin
        pm_ack_q <= 1'b1;
        pm_op_q  <= 3'd0;
      end
    end
  end

  // COMPARE
  wire [63:0] pm_golden_word = {pm_gold_hi_rdata, pm_gold_lo_rdata};
  wire [63:0] pm_compare_a = (pm_op_q == OP_SELF) ? pm_golden_word : pm_misr_all[pm_s1_dom_q*64+:64];
  wire [63:0] pm_compare_b = pm_golden_word ^ {63'd0, pm_s1_flip_q || pm_s1_pass_q};

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      pm_s2_valid_q <= 1'b0;
      pm_s2_equal_q <= 1'b0;
      pm_s2_expect_q <= 1'b0;
      pm_s2_dom_q <= 2'd0;
      pm_fail_q <= 1'b0;
      pm_fail_dom_q <= 2'd0;
    end else begin
      pm_s2_valid_q <= pm_s1_valid_q && ((pm_op_q == OP_CMP) || (pm_op_q == OP_SELF));
      pm_s2_equal_q <= (pm_compare_a == pm_compare_b);
      pm_s2_expect_q <= !pm_s1_pass_q;
      pm_s2_dom_q <= pm_s1_dom_q;
      if (req_i && !pm_active_q) begin
        pm_fail_q <= 1'b0;
        pm_fail_dom_q <= 2'd0;
      end else if (pm_s2_valid_q && (pm_s2_equal_q != pm_s2_expect_q) && !pm_fail_q) begin
        pm_fail_q <= 1'b1;
        pm_fail_dom_q <= pm_s2_dom_q;
      end
    end
  end

  assign ack_o = pm_ack_q;
  assign fail_o = pm_fail_q;
  assign fail_dom_o = pm_fail_dom_q;

  // REGISTER READS
  reg [2:0] pm_rd_kind_q;
  reg [31:0] pm_sig_rdata_q;
  reg pm_rd_err_q;
  wire [1:0] pm_sig_dom = rb_addr_i[4:3];
  wire pm_sig_dom_ok = ({30'd0, pm_sig_dom} < NDOM);

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      pm_rd_kind_q <= RD_NONE;
      pm_sig_rdata_q <= 32'd0;
      pm_rd_err_q <= 1'b0;
    end else begin
      pm_rd_err_q <= 1'b0;
      if (rb_rd_i) begin
        pm_rd_kind_q   <= RD_NONE;
        pm_sig_rdata_q <= 32'd0;
        if (pm_hit_seed) begin
          pm_rd_kind_q <= RD_SEED;
        end else if (pm_hit_gold) begin
          pm_rd_kind_q <= pm_rb_upper ? RD_GOLD_HI : RD_GOLD_LO;
        end else if (pm_hit_mask) begin
          pm_rd_kind_q <= pm_rb_upper ? RD_MASK_HI : RD_MASK_LO;
        end else if (pm_hit_sig) begin
          pm_rd_kind_q <= RD_SIG;
          if (!sig_ok_i) begin
            pm_rd_err_q <= 1'b1;
          end else if (pm_sig_dom_ok) begin
            pm_sig_rdata_q <= pm_misr_all[pm_sig_dom*64+pm_rb_upper*WORD_W+:WORD_W];
          end
        end
      end
    end
  end

  reg [31:0] pm_rdata_d;
  always @(*) begin
    pm_rdata_d = 32'd0;
    case (pm_rd_kind_q)
      RD_SEED: pm_rdata_d = pm_seed_rdata;
      RD_GOLD_LO: pm_rdata_d = pm_gold_lo_rdata;
      RD_GOLD_HI: pm_rdata_d = pm_gold_hi_rdata;
      RD_MASK_LO: pm_rdata_d[LO_W-1:0] = pm_mask_lo_rdata;
      RD_MASK_HI: if (NCHAIN > WORD_W) pm_rdata_d[HI_W-1:0] = pm_mask_hi_rdata;
      RD_SIG: pm_rdata_d = pm_sig_rdata_q;
      default: pm_rdata_d = 32'd0;
    endcase
  end

  assign rb_rdata_o = pm_rdata_d;
  assign rb_err_o   = pm_rd_err_q;

endmodule
