// Isolation, clamp and domain reset sequencing of one logic domain.
module mb_lbist_iso (
    input  wire        clk,
    input  wire        rst_clk_n,
    input  wire        rst_ret_clk_n,
    input  wire        frz,
    input  wire        run_i,          // isolation wanted
    input  wire [ 4:0] rst_len_m1_i,
    input  wire [15:0] timeout_i,
    input  wire        iso_ack_i,      // asynchronous
    output wire        iso_req_o,
    output wire        clamp_o,
    output wire        test_mode_o,
    output wire        dom_rst_n_o,
    output wire        ready_o,
    output wire        idle_o,
    output wire        err_o
);

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ACK_LOW = 3'd1;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_ISO = 3'd3;
  localparam [2:0] ST_RST = 3'd4;
  localparam [2:0] ST_REL = 3'd5;
  localparam [2:0] ST_DROP = 3'd6;
  localparam [2:0] ST_ERR = 3'd7;

  wire        iso_ack_s;
  reg  [ 2:0] iso_state_q;
  reg  [ 2:0] iso_state_d;
  reg  [15:0] iso_timer_q;
  reg  [ 4:0] iso_rst_count_q;
  reg         iso_test_mode_q;
  reg         iso_dom_rst_n_q;
  reg  [ 1:0] iso_req_low_q;  // cycles since the request fell, saturating

  // retained across a warm reset
  reg         iso_req_q;
  reg         iso_clamp_q;
  reg         iso_isolated_q;
  reg         iso_withdrawn_q;
  reg         iso_req_d;
  reg         iso_clamp_d;
  reg         iso_isolated_d;
  reg         iso_withdrawn_d;

  mb_sync2 #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk  (clk),
      .rst_n(rst_clk_n),
      .d_i  (iso_ack_i),
      .q_o  (iso_ack_s)
  );

  wire iso_timer_zero = (iso_timer_q == 16'd0);
  wire iso_ack_settled = iso_req_low_q[1] && !iso_ack_s;

  // NEXT STATE
  always @(*) begin
    iso_state_d = iso_state_q;
    iso_req_d = iso_req_q;
    iso_clamp_d = iso_clamp_q;
    iso_isolated_d = iso_isolated_q;
    iso_withdrawn_d = iso_withdrawn_q;
    case (iso_state_q)
      ST_IDLE: begin
        if (iso_isolated_q) begin
          iso_state_d = ST_RST;
        end else if (iso_req_q) begin
          iso_req_d = 1'b0;
          iso_withdrawn_d = 1'b1;
        end else if (iso_withdrawn_q) begin
          // Hold off the next request until the acknowledge of the withdrawn
          // one has fallen, or its isolation timeout has run out. The domain
          // was never clamped, so it already counts as released.
          if (iso_ack_settled || iso_timer_zero) begin
            iso_withdrawn_d = 1'b0;
          end
        end else if (run_i) begin
          iso_state_d = ST_ACK_LOW;
        end
      end
      ST_ACK_LOW: begin
        if (!run_i) begin
          iso_state_d = ST_IDLE;
        end else if (!iso_ack_s) begin
          iso_req_d   = 1'b1;
          iso_state_d = ST_WAIT;
        end else if (iso_timer_zero) begin
          iso_state_d = ST_ERR;
        end
      end
      ST_WAIT: begin
        if (iso_ack_s && run_i) begin
          iso_clamp_d = 1'b1;
          iso_isolated_d = 1'b1;
          iso_state_d = ST_ISO;
        end else if (!run_i || iso_timer_zero) begin
          iso_req_d = 1'b0;
          iso_withdrawn_d = 1'b1;
          iso_state_d = run_i ? ST_ERR : ST_IDLE;
        end
      end
      ST_ISO: begin
        if (!run_i) begin
          iso_state_d = ST_RST;
        end
      end
      ST_RST: begin
        if (iso_rst_count_q == rst_len_m1_i) begin
          iso_state_d = ST_REL;
        end
      end
      // The isolated flag falls with the clamp, so a warm reset after this
      // point only withdraws the request and never resets an unclamped domain.
      ST_REL: begin
        iso_clamp_d = 1'b0;
        iso_isolated_d = 1'b0;
        iso_state_d = ST_DROP;
      end
      ST_DROP: begin
        iso_req_d   = 1'b0;
        iso_state_d = ST_IDLE;
      end
      default: begin
        if (!run_i) begin
          iso_state_d = ST_IDLE;
        end
      end
    endcase
  end

  // CONTROL
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      iso_state_q <= ST_IDLE;
      iso_timer_q <= 16'd0;
      iso_rst_count_q <= 5'd0;
      iso_test_mode_q <= 1'b0;
      iso_dom_rst_n_q <= 1'b1;
      iso_req_low_q <= 2'd0;
    end else if (!frz) begin
      iso_state_q <= iso_state_d;
      if ((iso_state_q == ST_IDLE) && !iso_withdrawn_q) begin
        iso_timer_q <= timeout_i;
      end else if (!iso_timer_zero) begin
        iso_timer_q <= iso_timer_q - 1'b1;
      end
      if (iso_state_q != ST_RST) begin
        iso_rst_count_q <= 5'd0;
      end else begin
        iso_rst_count_q <= iso_rst_count_q + 1'b1;
      end
      if (iso_req_q) begin
        iso_req_low_q <= 2'd0;
      end else if (!iso_req_low_q[1]) begin
        iso_req_low_q <= iso_req_low_q + 1'b1;
      end
      iso_test_mode_q <= (iso_state_d == ST_ISO) || (iso_state_d == ST_RST);
      iso_dom_rst_n_q <= (iso_state_d != ST_RST);
    end
  end

  // RETAINED
  always @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) begin
      iso_req_q       <= 1'b0;
      iso_clamp_q     <= 1'b0;
      iso_isolated_q  <= 1'b0;
      iso_withdrawn_q <= 1'b0;
    end else if (!frz) begin
      iso_req_q       <= iso_req_d;
      iso_clamp_q     <= iso_clamp_d;
      iso_isolated_q  <= iso_isolated_d;
      iso_withdrawn_q <= iso_withdrawn_d;
    end
  end

  assign iso_req_o = iso_req_q;
  assign clamp_o = iso_clamp_q;
  assign test_mode_o = iso_test_mode_q;
  assign dom_rst_n_o = iso_dom_rst_n_q;
  assign ready_o = (iso_state_q == ST_ISO);
  assign idle_o = (iso_state_q == ST_IDLE) && !iso_isolated_q && !iso_req_q;
  assign err_o = (iso_state_q == ST_ERR);

endmodule
