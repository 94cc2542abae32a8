module mb_iso_bfm (
    input  logic clk,
    input  logic rst_n,
    input  logic iso_req,
    input  logic clamp,
    input  logic dom_rst_n,
    output logic iso_ack
);

  // SETTINGS
  int unsigned ack_delay = 2;  // cycles from a request edge to the matching acknowledge edge
  bit          never_ack;  // acknowledge never rises
  bit          forced;  // acknowledge held high at the port, unseen by the exit rule
  int unsigned late_delay;  // nonzero: rise this many cycles after every request rise, withdrawn or not
  bit          reset_excused;  // a request seen high while this is set owes no domain reset

  // FIGURES
  int unsigned requests;
  int unsigned releases;
  int unsigned reset_cycles;  // domain reset cycles seen in the current isolation
  int unsigned violations;

  // set_delay(cycles) and set_never_ack(on)
  task automatic set_delay(input int unsigned cycles);
    ack_delay = cycles;
  endtask

  task automatic set_never_ack(input bit on);
    never_ack = on;
  endtask

  // set_forced(on): the port shows a high acknowledge at once, whatever the
  // responder does. Tests use this instead of a force on the port net, since
  // in Verilator that net is the responder's own output variable, which keeps
  // the forced value after the release until it is next assigned.
  task automatic set_forced(input bit on);
    forced = on;
  endtask

  task automatic set_reset_excused(input bit on);
    reset_excused = on;
  endtask

  // set_late(cycles): the acknowledge of every request comes after this many
  // cycles even when the request has been withdrawn meanwhile, and falls
  // ack_delay cycles after the request is low; 0 returns to the normal mode
  task automatic set_late(input int unsigned cycles);
    late_delay = cycles;
  endtask

  logic        ack_q;
  logic        req_q;
  int unsigned count_q;
  logic        pending_q;
  bit          acked;  // the domain's outputs were clamped during the current isolation
  logic        iso_q;  // request or acknowledge was high in the previous cycle
  int unsigned late_count;
  bit          late_armed;
  int unsigned fall_count;

  assign iso_ack = ack_q || forced;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q     <= 1'b0;
      req_q     <= 1'b0;
      count_q   <= 0;
      pending_q <= 1'b0;
      iso_q     <= 1'b0;
    end else begin
      req_q <= iso_req;

      // late mode: the rise is owed to every request edge, the fall waits for a low request
      if (late_delay != 0) begin
        if (iso_req === 1'b1 && req_q !== 1'b1) begin
          late_armed = 1'b1;
          late_count = late_delay;
        end else if (late_armed) begin
          if (late_count <= 1) begin
            late_armed = 1'b0;
            fall_count = ack_delay;
            if (!never_ack) ack_q <= 1'b1;
          end else begin
            late_count--;
          end
        end
        if (!late_armed && ack_q === 1'b1 && iso_req !== 1'b1) begin
          if (fall_count <= 1) ack_q <= 1'b0;
          else fall_count--;
        end else if (iso_req === 1'b1) begin
          fall_count = ack_delay;
        end
        pending_q <= 1'b0;
      end else if (iso_req !== req_q) begin
        // acknowledge follows the request after ack_delay cycles
        pending_q <= 1'b1;
        count_q   <= ack_delay;
      end else if (pending_q) begin
        if (count_q <= 1) begin
          pending_q <= 1'b0;
          ack_q     <= (iso_req === 1'b1) && !never_ack;
        end else begin
          count_q <= count_q - 1;
        end
      end
      if (late_delay == 0 && ack_delay == 0 && iso_req !== req_q) begin
        pending_q <= 1'b0;
        ack_q     <= (iso_req === 1'b1) && !never_ack;
      end

      // isolation exit rule: the domain leaves isolation when both request and
      // acknowledge are low; once its outputs were clamped for a test it must have
      // seen a domain reset by then, while a request withdrawn earlier owes none
      iso_q <= iso_req === 1'b1 || ack_q === 1'b1;
      if ((iso_req === 1'b1 || ack_q === 1'b1) && !iso_q) begin
        requests <= requests + 1;
        reset_cycles = 0;
        acked = 1'b0;
      end
      if (clamp === 1'b1) acked = 1'b1;
      if (reset_excused && iso_req === 1'b1) reset_cycles = 1;
      if ((iso_req === 1'b1 || ack_q === 1'b1) && dom_rst_n === 1'b0) reset_cycles++;
      if (iso_req !== 1'b1 && ack_q !== 1'b1 && iso_q) begin
        releases <= releases + 1;
        if (acked && reset_cycles == 0) begin
          violations <= violations + 1;
          $error("iso %m: isolation released without a domain reset");
        end
      end
    end
  end

endmodule
