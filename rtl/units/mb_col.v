// Memory collar with functional/test request mux, read compare and transparent restore.
module mb_col #(
    parameter integer AW = 12,
    parameter integer DW = 64,
    parameter integer ELEM_W = 3,
    parameter integer OP_W = 3
) (
    input  wire              clk,
    input  wire              rst_clk_n,
    input  wire              rst_ret_clk_n,
    input  wire              frz,
    input  wire              fn_valid_i,
    output wire              fn_ready_o,
    input  wire              fn_we_i,
    input  wire [    AW-1:0] fn_addr_i,
    input  wire [    DW-1:0] fn_wdata_i,
    input  wire [    DW-1:0] fn_wmask_i,
    output reg               fn_rvalid_o,
    output wire [    DW-1:0] fn_rdata_o,
    output wire              ram_cs_o,
    output wire              ram_we_o,
    output wire [    AW-1:0] ram_addr_o,
    output wire [    DW-1:0] ram_wdata_o,
    output wire [    DW-1:0] ram_wmask_o,
    input  wire [    DW-1:0] ram_rdata_i,
    input  wire              hold_i,
    input  wire              tst_own_i,
    input  wire              tst_valid_i,
    input  wire              tst_we_i,
    input  wire [    AW-1:0] tst_addr_i,
    input  wire [    DW-1:0] tst_data_i,
    input  wire              tst_cmp_i,
    input  wire [ELEM_W-1:0] tst_elem_i,
    input  wire [  OP_W-1:0] tst_op_i,
    input  wire              tst_trn_i,
    input  wire              tst_inv_i,
    input  wire              tst_cap_i,
    output wire              fail_valid_o,
    output wire [    AW-1:0] fail_addr_o,
    output wire [ELEM_W-1:0] fail_elem_o,
    output wire [  OP_W-1:0] fail_op_o,
    output wire [    DW-1:0] fail_bits_o,
    output wire              dirty_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // RETAINED RESTORE RECORD
  reg               dirty_q;
  reg  [    DW-1:0] orig_q;
  reg  [    AW-1:0] orig_addr_q;

  // REQUEST REGISTER
  reg               req_cs_q;
  reg               req_we_q;
  reg  [    AW-1:0] req_addr_q;
  reg  [    DW-1:0] req_wdata_q;
  reg  [    DW-1:0] req_wmask_q;
  reg               req_fn_q;
  reg               req_cmp_q;
  reg               req_cap_q;
  reg               req_restore_q;
  reg  [ELEM_W-1:0] req_elem_q;
  reg  [  OP_W-1:0] req_op_q;

  reg               ready_q;
  wire              fn_take;
  wire              restore_go;
  wire              restore_taken;
  wire              tst_dirty;
  wire              tst_restore;
  wire [    DW-1:0] trn_data;
  wire [    DW-1:0] tst_wdata;

  assign fn_take       = fn_valid_i && fn_ready_o;
  assign restore_go    = dirty_q && !tst_valid_i && !(req_cs_q && req_restore_q) && !frz;
  assign restore_taken = req_cs_q && req_we_q && req_restore_q;
  assign tst_dirty     = tst_valid_i && tst_trn_i && tst_we_i && tst_inv_i;
  assign tst_restore   = tst_valid_i && tst_trn_i && tst_we_i && !tst_inv_i;
  assign trn_data      = tst_inv_i ? ~orig_q : orig_q;
  assign tst_wdata     = tst_trn_i ? trn_data : tst_data_i;
  assign dirty_o       = dirty_q;

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      req_cs_q      <= 1'b0;
      req_we_q      <= 1'b0;
      req_addr_q    <= {AW{1'b0}};
      req_wdata_q   <= {DW{1'b0}};
      req_wmask_q   <= {DW{1'b0}};
      req_fn_q      <= 1'b0;
      req_cmp_q     <= 1'b0;
      req_cap_q     <= 1'b0;
      req_restore_q <= 1'b0;
      req_elem_q    <= {ELEM_W{1'b0}};
      req_op_q      <= {OP_W{1'b0}};
    end else begin
      // The select is cleared as soon as the freeze rises, ahead of the internal reset.
      req_cs_q      <= !frz && (tst_valid_i || restore_go || fn_take);
      req_fn_q      <= 1'b0;
      req_cmp_q     <= 1'b0;
      req_cap_q     <= 1'b0;
      req_restore_q <= 1'b0;
      if (tst_valid_i) begin
        req_we_q      <= tst_we_i;
        req_addr_q    <= tst_addr_i;
        req_wdata_q   <= tst_wdata;
        req_wmask_q   <= {DW{1'b1}};
        req_cmp_q     <= tst_cmp_i && !tst_we_i;
        req_cap_q     <= tst_cap_i && !tst_we_i;
        req_restore_q <= tst_restore;
        req_elem_q    <= tst_elem_i;
        req_op_q      <= tst_op_i;
      end else if (restore_go) begin
        req_we_q      <= 1'b1;
        req_addr_q    <= orig_addr_q;
        req_wdata_q   <= orig_q;
        req_wmask_q   <= {DW{1'b1}};
        req_restore_q <= 1'b1;
      end else if (fn_take) begin
        req_we_q    <= fn_we_i;
        req_addr_q  <= fn_addr_i;
        req_wdata_q <= fn_wdata_i;
        req_wmask_q <= fn_wmask_i;
        req_fn_q    <= !fn_we_i;
      end
    end
  end

  assign ram_cs_o    = req_cs_q;
  assign ram_we_o    = req_we_q;
  assign ram_addr_o  = req_addr_q;
  assign ram_wdata_o = req_wdata_q;
  assign ram_wmask_o = req_wmask_q;

  // FUNCTIONAL READY
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= !frz && !tst_own_i && !hold_i && !dirty_q && !restore_go && !restore_taken &&
          !tst_dirty;
    end
  end

  // The freeze flop gates ready directly, so no request is taken in the first freeze cycle.
  assign fn_ready_o = ready_q && !frz;

  // READ SIDE
  reg                  fn_s1;
  reg                  cmp_s1;
  reg                  cap_s1;
  reg     [    DW-1:0] exp_s1;
  reg     [    AW-1:0] addr_s1;
  reg     [ELEM_W-1:0] elem_s1;
  reg     [  OP_W-1:0] op_s1;
  reg     [    DW-1:0] rdata_q;
  reg                  cmp_s2;
  reg     [    AW-1:0] addr_s2;
  reg     [ELEM_W-1:0] elem_s2;
  reg     [  OP_W-1:0] op_s2;

  wire                 rd_go;

  assign rd_go = req_cs_q && !req_we_q;

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      fn_s1       <= 1'b0;
      cmp_s1      <= 1'b0;
      cap_s1      <= 1'b0;
      exp_s1      <= {DW{1'b0}};
      addr_s1     <= {AW{1'b0}};
      elem_s1     <= {ELEM_W{1'b0}};
      op_s1       <= {OP_W{1'b0}};
      rdata_q     <= {DW{1'b0}};
      fn_rvalid_o <= 1'b0;
      cmp_s2      <= 1'b0;
      addr_s2     <= {AW{1'b0}};
      elem_s2     <= {ELEM_W{1'b0}};
      op_s2       <= {OP_W{1'b0}};
    end else begin
      // macro access cycle
      fn_s1   <= rd_go && req_fn_q;
      cmp_s1  <= rd_go && req_cmp_q;
      cap_s1  <= rd_go && req_cap_q;
      // test reads carry their expected data in the write-data field
      exp_s1  <= req_wdata_q;
      addr_s1 <= req_addr_q;
      elem_s1 <= req_elem_q;
      op_s1   <= req_op_q;

      // read data register, which takes the failing bits of a test read
      if (fn_s1) begin
        rdata_q <= ram_rdata_i;
      end else if (cmp_s1) begin
        rdata_q <= ram_rdata_i ^ exp_s1;
      end
      fn_rvalid_o <= fn_s1;
      cmp_s2      <= cmp_s1;
      addr_s2     <= addr_s1;
      elem_s2     <= elem_s1;
      op_s2       <= op_s1;
    end
  end

  assign fn_rdata_o = rdata_q;

  // FAIL EVENT
  // The OR of the failing bits fits in the cycle after the read register, and the
  // event is registered by the group fail mux of the engine.
  assign fail_valid_o = cmp_s2 && (|rdata_q);
  assign fail_addr_o  = addr_s2;
  assign fail_elem_o  = elem_s2;
  assign fail_op_o    = op_s2;
  assign fail_bits_o  = rdata_q;

  // RESTORE RECORD
  // These flops sit on the power-on reset and change only while the freeze is low,
  // so a warm reset leaves a dirty word and its original contents for the restore.
  always @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) begin
      dirty_q     <= 1'b0;
      orig_q      <= {DW{1'b0}};
      orig_addr_q <= {AW{1'b0}};
    end else if (!frz) begin
      if (cap_s1) begin
        orig_q      <= ram_rdata_i;
        orig_addr_q <= addr_s1;
      end
      if (tst_dirty) begin
        dirty_q <= 1'b1;
      end else if (restore_taken) begin
        dirty_q <= 1'b0;
      end
    end
  end

endmodule
