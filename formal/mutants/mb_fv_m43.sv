// Miter of the TAP and its copy with mutant M43, both started in reset, as seen from the pads.
module mb_fv_m43 (
    input wire        tck_i,
    input wire        trst_n_i,
    input wire        tms_i,
    input wire        tdi_i,
    input wire        rst_ret_n,
    input wire        jtag_ack_tgl_i,
    input wire        jtag_fail_i,
    input wire [31:0] jtag_rdata_i
);

  reg started_q = 1'b0;
  always @(posedge tck_i) started_q <= 1'b1;

  // BOTH SIDES
  wire [49:0] gold_out;
  wire [49:0] mutant_out;
  wire        gold_tdo;
  wire        mutant_tdo;

  mb_tap u_gold (
      .tck_i         (tck_i),
      .trst_n_i      (trst_n_i),
      .tms_i         (tms_i),
      .tdi_i         (tdi_i),
      .tdo_o         (gold_tdo),
      .tdo_en_o      (gold_out[49]),
      .rst_ret_n     (rst_ret_n),
      .jtag_req_tgl_o(gold_out[48]),
      .jtag_op_o     (gold_out[47:46]),
      .jtag_addr_o   (gold_out[45:32]),
      .jtag_wdata_o  (gold_out[31:0]),
      .jtag_ack_tgl_i(jtag_ack_tgl_i),
      .jtag_fail_i   (jtag_fail_i),
      .jtag_rdata_i  (jtag_rdata_i)
  );

  mb_tap_mutant u_mutant (
      .tck_i         (tck_i),
      .trst_n_i      (trst_n_i),
      .tms_i         (tms_i),
      .tdi_i         (tdi_i),
      .tdo_o         (mutant_tdo),
      .tdo_en_o      (mutant_out[49]),
      .rst_ret_n     (rst_ret_n),
      .jtag_req_tgl_o(mutant_out[48]),
      .jtag_op_o     (mutant_out[47:46]),
      .jtag_addr_o   (mutant_out[45:32]),
      .jtag_wdata_o  (mutant_out[31:0]),
      .jtag_ack_tgl_i(jtag_ack_tgl_i),
      .jtag_fail_i   (jtag_fail_i),
      .jtag_rdata_i  (jtag_rdata_i)
  );

  // PADS
  // The TDO pad drives only while tdo_en_o is high, so tdo_o is compared
  // only then.
  always @(*) begin
    if (!started_q) assume (!rst_ret_n);
    if (started_q) begin
      p_outputs : assert (gold_out == mutant_out);
      p_tdo : assert (!gold_out[49] || (gold_tdo == mutant_tdo));
    end
  end

endmodule
