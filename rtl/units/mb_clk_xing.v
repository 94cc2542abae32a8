// Toggle request and acknowledge crossing of one data word.
module mb_clk_xing #(
    parameter integer WIDTH = 8
) (
    input  wire             src_clk,
    input  wire             src_rst_n,
    input  wire             src_valid_i,
    input  wire [WIDTH-1:0] src_data_i,
    output wire             src_ready_o,
    output wire             src_ack_o,
    input  wire             dst_clk,
    input  wire             dst_rst_n,
    output reg              dst_valid_o,
    output reg  [WIDTH-1:0] dst_data_o
);

  // SOURCE SIDE
  reg              xs_req_q;
  reg  [WIDTH-1:0] xs_data_q;
  reg              xs_ack_prev_q;
  reg              xs_wait_q;  // request sent, acknowledge not yet seen
  wire             xs_ack_s2;

  // DESTINATION SIDE
  reg              xd_ack_q;
  wire             xd_req_s2;
  wire             xd_new;

  assign src_ready_o = (xs_req_q == xs_ack_s2);
  // An acknowledge edge counts only while a request is outstanding, so a
  // synchronizer that leaves reset at the wrong level cannot end a transfer.
  assign src_ack_o   = xs_wait_q && (xs_ack_s2 != xs_ack_prev_q);

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      xs_req_q      <= 1'b0;
      xs_data_q     <= {WIDTH{1'b0}};
      xs_ack_prev_q <= 1'b0;
      xs_wait_q     <= 1'b0;
    end else begin
      xs_ack_prev_q <= xs_ack_s2;
      if (src_valid_i && src_ready_o) begin
        xs_req_q  <= ~xs_req_q;
        xs_data_q <= src_data_i;
        xs_wait_q <= 1'b1;
      end else if (src_ack_o) begin
        xs_wait_q <= 1'b0;
      end
    end
  end

  mb_sync2 #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d_i  (xd_ack_q),
      .q_o  (xs_ack_s2)
  );

  // REQUEST EDGE AND CAPTURE
  mb_sync2 #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d_i  (xs_req_q),
      .q_o  (xd_req_s2)
  );

  assign xd_new = (xd_req_s2 != xd_ack_q);

  // The data word has been stable since the toggle left the source, so it
  // is sampled directly once the synchronized toggle shows the edge.
  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      xd_ack_q    <= 1'b0;
      dst_valid_o <= 1'b0;
      dst_data_o  <= {WIDTH{1'b0}};
    end else begin
      dst_valid_o <= xd_new;
      if (xd_new) begin
        xd_ack_q   <= xd_req_s2;
        dst_data_o <= xs_data_q;
      end
    end
  end

endmodule
