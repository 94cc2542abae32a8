// Repair chain protocol at the ports of mb_top.
module tb_rep_chain_chk #(
    parameter int NMEM = 16
) (
    input logic clk,
    input logic rst_ret_n,
    input logic rep_shift,
    input logic rep_upd,
    input logic rep_sdo,
    input logic rep_sdi,
    input logic [NMEM-1:0] fn_ready,
    input logic [NMEM-1:0] ram_cs
);

  localparam int LOAD_BITS = 42 * NMEM;
  localparam int HOLD = mb_tlm_pkg::REP_UPD_HOLD;

  // SHIFT HISTORY
  // The bits sent and received at the latest 2 * LOAD_BITS shifts. An update
  // must follow two equal passes whose second pass came back unchanged.
  bit          sent    [$];
  bit          received[$];
  logic        upd_q;
  int unsigned updates;
  int unsigned violations;

  // UPDATE WINDOW
  // fn_ready_o of every collar is low from HOLD cycles before rep_upd_o
  // through rep_upd_o, so no macro is accessed from HOLD - 1 cycles before
  // the update to the cycle after it.
  logic [NMEM-1:0] ready_hist[HOLD];  // [0] is the cycle before
  logic [NMEM-1:0] cs_hist[HOLD];

  task automatic violation(input string msg);
    violations++;
    $error("tb_rep_chain_chk: %s", msg);
  endtask

  always @(posedge clk or negedge rst_ret_n) begin
    if (!rst_ret_n) begin
      sent.delete();
      received.delete();
      upd_q <= 1'b0;
      foreach (ready_hist[i]) begin
        ready_hist[i] <= '0;
        cs_hist[i] <= '0;
      end
    end else begin
      upd_q <= rep_upd;
      ready_hist[0] <= fn_ready;
      cs_hist[0] <= ram_cs;
      for (int i = 1; i < HOLD; i++) begin
        ready_hist[i] <= ready_hist[i-1];
        cs_hist[i] <= cs_hist[i-1];
      end

      if ($isunknown(rep_shift) || $isunknown(rep_upd)) begin
        violation($sformatf("rep_shift_o %b, rep_upd_o %b", rep_shift, rep_upd));
      end else begin
        if (rep_shift && rep_upd) violation("rep_shift_o and rep_upd_o high together");
        if (rep_upd) begin
          if (fn_ready !== '0) violation($sformatf("fn_ready_o %h with rep_upd_o", fn_ready));
          if (ram_cs !== '0) violation($sformatf("ram_cs_o %h with rep_upd_o", ram_cs));
          for (int i = 0; i < HOLD; i++) begin
            if (ready_hist[i] !== '0) begin
              violation($sformatf("fn_ready_o %h %0d cycles before rep_upd_o", ready_hist[i], i + 1));
            end
            if (i < HOLD - 1 && cs_hist[i] !== '0) begin
              violation($sformatf("ram_cs_o %h %0d cycles before rep_upd_o", cs_hist[i], i + 1));
            end
          end
        end
        if (upd_q === 1'b1 && ram_cs !== '0) begin
          violation($sformatf("ram_cs_o %h in the cycle after rep_upd_o", ram_cs));
        end
        if (rep_upd && upd_q === 1'b1) violation("rep_upd_o high for two cycles");

        if (rep_upd) begin
          updates++;
          if (sent.size() < 2 * LOAD_BITS) begin
            violation($sformatf("update after %0d shifts, a load has %0d", sent.size(),
                                2 * LOAD_BITS));
          end else begin
            int first;
            int mismatch;
            first = sent.size() - 2 * LOAD_BITS;
            mismatch = -1;
            for (int k = 0; k < LOAD_BITS && mismatch < 0; k++) begin
              if (sent[first+k] != sent[first+LOAD_BITS+k] ||
                  received[first+LOAD_BITS+k] != sent[first+k]) begin
                mismatch = k;
              end
            end
            if (mismatch >= 0) begin
              violation($sformatf(
                        "update after a pass that differs at shift %0d (sent %b then %b, back %b)",
                        mismatch, sent[first+mismatch], sent[first+LOAD_BITS+mismatch],
                        received[first+LOAD_BITS+mismatch]));
            end
          end
        end

        if (rep_shift) begin
          if ($isunknown(rep_sdo)) violation("rep_sdo_o unknown at a shift");
          sent.push_back(rep_sdo === 1'b1);
          received.push_back(rep_sdi === 1'b1);
          if (sent.size() > 2 * LOAD_BITS) begin
            void'(sent.pop_front());
            void'(received.pop_front());
          end
        end
      end
    end
  end

endmodule

bind mb_top tb_rep_chain_chk #(
    .NMEM((BUILD == 1) ? 4 : 16)
) u_tb_rep_chain_chk (
    .clk      (clk),
    .rst_ret_n(rst_ret_n),
    .rep_shift(rep_shift_o),
    .rep_upd  (rep_upd_o),
    .rep_sdo  (rep_sdo_o),
    .rep_sdi  (rep_sdi_i),
    .fn_ready (fn_ready_o),
    .ram_cs   (ram_cs_o)
);
