// Failure log that keeps the first miscompares of all lanes and counts the rest.
module mb_col_log #(
    parameter integer NLANE = 4,
    parameter integer MEM_W = 4,
    parameter integer AW = 12,
    parameter integer DW = 64,
    parameter integer ELEM_W = 3,
    parameter integer OP_W = 3,
    parameter integer OVF_W = 16
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               clr_i,
    input  wire                               quiet_i,
    input  wire [                  NLANE-1:0] evt_valid_i,
    input  wire [            NLANE*MEM_W-1:0] evt_mem_i,
    input  wire [               NLANE*AW-1:0] evt_addr_i,
    input  wire [           NLANE*ELEM_W-1:0] evt_elem_i,
    input  wire [             NLANE*OP_W-1:0] evt_op_i,
    input  wire [               NLANE*DW-1:0] evt_bits_i,
    input  wire                               rd_en_i,
    input  wire [                        3:0] rd_entry_i,
    output wire [MEM_W+AW+ELEM_W+OP_W+DW-1:0] rd_data_o,
    output reg  [                        4:0] count_o,
    output reg  [                  OVF_W-1:0] overflow_o,
    output reg                                flt_evt_o,
    output reg  [                  MEM_W-1:0] flt_mem_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Entries are spread over four banks by the low bits of their index, so the events of
  // one cycle, which take consecutive indices, always land in different banks.
  localparam integer NBANK = 4;
  localparam integer BANK_DEPTH = 4;
  localparam integer DEPTH = NBANK * BANK_DEPTH;
  localparam integer ENTRY_W = MEM_W + AW + ELEM_W + OP_W + DW;
  localparam integer CNT_W = 5;
  localparam integer POS_W = 6;

  reg     [  POS_W-1:0] pos          [0:NLANE-1];
  reg     [  NLANE-1:0] keep;
  reg     [  POS_W-1:0] ahead;
  reg     [  POS_W-1:0] held_pos;
  reg     [  POS_W-1:0] held_total;
  reg     [  POS_W-1:0] lost;
  reg     [  CNT_W-1:0] count_d;
  reg     [  NBANK-1:0] bank_we;
  reg     [        1:0] bank_waddr   [0:NBANK-1];
  reg     [ENTRY_W-1:0] bank_wdata   [0:NBANK-1];
  reg     [    MEM_W:0] bank_wmem    [0:NBANK-1];
  wire    [ENTRY_W-1:0] bank_rdata   [0:NBANK-1];
  wire    [    MEM_W:0] bank_rmem    [0:NBANK-1];
  reg     [        1:0] rd_bank_q;
  reg     [  CNT_W-1:0] evt_ptr_q;
  reg                   evt_pend_q;
  reg     [        1:0] evt_bank_q;
  wire                  evt_go;
  wire    [    OVF_W:0] overflow_sum;
  integer               l;
  integer               b;

  // SLOT ASSIGNMENT
  // Places are counted from the held count and from zero side by side, and the clear
  // only picks between them at the end, to keep it off the adders. After a clear the
  // events of one cycle always fit, so nothing is lost then.
  always @(*) begin
    ahead = {POS_W{1'b0}};
    keep  = {NLANE{1'b0}};
    lost  = {POS_W{1'b0}};
    for (l = 0; l < NLANE; l = l + 1) begin
      held_pos = {1'b0, count_o} + ahead;
      pos[l]   = clr_i ? ahead : held_pos;
      if (evt_valid_i[l]) begin
        if (clr_i || held_pos < DEPTH[POS_W-1:0]) begin
          keep[l] = 1'b1;
        end
        if (held_pos >= DEPTH[POS_W-1:0]) begin
          lost = lost + 1'b1;
        end
        ahead = ahead + 1'b1;
      end
    end
    held_total = {1'b0, count_o} + ahead;
    if (clr_i) begin
      count_d = ahead[CNT_W-1:0];
    end else if (held_total > DEPTH[POS_W-1:0]) begin
      count_d = DEPTH[CNT_W-1:0];
    end else begin
      count_d = held_total[CNT_W-1:0];
    end
  end

  // BANK WRITE PORTS
  always @(*) begin
    for (b = 0; b < NBANK; b = b + 1) begin
      bank_we[b]    = 1'b0;
      bank_waddr[b] = 2'd0;
      bank_wdata[b] = {ENTRY_W{1'b0}};
      bank_wmem[b]  = {(MEM_W + 1) {1'b0}};
      for (l = 0; l < NLANE; l = l + 1) begin
        if (keep[l] && pos[l][1:0] == b[1:0]) begin
          bank_we[b] = 1'b1;
          bank_waddr[b] = pos[l][3:2];
          bank_wdata[b] = {
            evt_mem_i[l*MEM_W+:MEM_W],
            evt_addr_i[l*AW+:AW],
            evt_elem_i[l*ELEM_W+:ELEM_W],
            evt_op_i[l*OP_W+:OP_W],
            evt_bits_i[l*DW+:DW]
          };
          bank_wmem[b] = {quiet_i, evt_mem_i[l*MEM_W+:MEM_W]};
        end
      end
    end
  end

  assign evt_go = (evt_ptr_q < count_o) && !clr_i;

  genvar g;
  generate
    for (g = 0; g < NBANK; g = g + 1) begin : g_bank
      mb_ram_rf #(
          .WIDTH (ENTRY_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(2)
      ) u_entry (
          .clk    (clk),
          .rst_n  (rst_n),
          .we_i   (bank_we[g]),
          .waddr_i(bank_waddr[g]),
          .wdata_i(bank_wdata[g]),
          .re_i   (rd_en_i && rd_entry_i[1:0] == g),
          .raddr_i(rd_entry_i[3:2]),
          .rdata_o(bank_rdata[g])
      );

      // The memory of each entry for its fault event, and whether the entry is quiet.
      mb_ram_rf #(
          .WIDTH (MEM_W + 1),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(2)
      ) u_mem (
          .clk    (clk),
          .rst_n  (rst_n),
          .we_i   (bank_we[g]),
          .waddr_i(bank_waddr[g]),
          .wdata_i(bank_wmem[g]),
          .re_i   (evt_go && evt_ptr_q[1:0] == g),
          .raddr_i(evt_ptr_q[3:2]),
          .rdata_o(bank_rmem[g])
      );
    end
  endgenerate

  assign rd_data_o = bank_rdata[rd_bank_q];

  // COUNT AND OVERFLOW
  assign overflow_sum = {1'b0, overflow_o} + {{(OVF_W + 1 - POS_W) {1'b0}}, lost};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_o    <= {CNT_W{1'b0}};
      overflow_o <= {OVF_W{1'b0}};
      rd_bank_q  <= 2'd0;
    end else begin
      count_o <= count_d;
      if (clr_i) begin
        overflow_o <= {OVF_W{1'b0}};
      end else if (overflow_sum[OVF_W]) begin
        overflow_o <= {OVF_W{1'b1}};
      end else begin
        overflow_o <= overflow_sum[OVF_W-1:0];
      end
      if (rd_en_i) begin
        rd_bank_q <= rd_entry_i[1:0];
      end
    end
  end

  // FAULT EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_ptr_q  <= {CNT_W{1'b0}};
      evt_pend_q <= 1'b0;
      evt_bank_q <= 2'd0;
      flt_evt_o  <= 1'b0;
      flt_mem_o  <= {MEM_W{1'b0}};
    end else begin
      if (clr_i) begin
        evt_ptr_q <= {CNT_W{1'b0}};
      end else if (evt_go) begin
        evt_ptr_q <= evt_ptr_q + 1'b1;
      end
      evt_pend_q <= evt_go;
      evt_bank_q <= evt_ptr_q[1:0];
      flt_evt_o  <= evt_pend_q && !bank_rmem[evt_bank_q][MEM_W];
      flt_mem_o  <= bank_rmem[evt_bank_q][MEM_W-1:0];
    end
  end

endmodule
