// Proof wrapper showing that the failure log loses and repeats no entry until full.
module mb_fv_col_log;

  localparam integer NLANE = 4;
  localparam integer MEM_W = 2;
  localparam integer AW = 2;
  localparam integer DW = 2;
  localparam integer ELEM_W = 1;
  localparam integer OP_W = 1;
  localparam integer OVF_W = 6;  // smallest width the log accepts
  localparam integer ENTRY_W = MEM_W + AW + ELEM_W + OP_W + DW;
  localparam integer DEPTH = 16;

  // FREE INPUTS
  // The index under watch is chosen freely in the first cycle and then held,
  // so one proof covers every entry.
`ifdef FORMAL
  wire clk;
  (* anyseq *) wire [3:0] free_pick;
  (* anyseq *) wire [NLANE-1:0] free_valid;
  (* anyseq *) wire [NLANE*ENTRY_W-1:0] free_entry;
  (* anyseq *) wire [3:0] free_entry_rd;
  (* anyseq *) wire [3:0] free_ctl;
`else
  reg                       clk = 1'b0;
  reg  [               3:0] free_pick = 4'd0;
  reg  [         NLANE-1:0] free_valid = '0;
  reg  [NLANE*ENTRY_W-1:0]  free_entry = '0;
  reg  [               3:0] free_entry_rd = '0;
  reg  [               3:0] free_ctl = '0;
  integer                   cycle = 0;
  always #5 clk = !clk;
  initial free_pick = $urandom;
  always @(negedge clk) begin
    for (int l = 0; l < NLANE; l++) free_valid[l] = ($urandom % 6) == 0;
    free_entry    = {$urandom, $urandom};
    free_entry_rd = $urandom;
    free_ctl[0]   = ($urandom % 5000) != 0;  // reset
    free_ctl[1]   = ($urandom % 60) == 0;  // clear
    free_ctl[2]   = $urandom;  // read
    cycle = cycle + 1;
    if (cycle == 200000) begin
      $display("TEST PASSED");
      $finish;
    end
  end
`endif

  reg        started_q = 1'b0;
  reg  [3:0] pick_q = 4'd0;
  wire [3:0] pick = started_q ? pick_q : free_pick;
  wire rst_n = started_q && free_ctl[0];
  wire clr = free_ctl[1];
  wire rd_en = free_ctl[2];

  always @(posedge clk) begin
    started_q <= 1'b1;
    pick_q    <= pick;
  end

  // UNIT
  wire [ENTRY_W-1:0] rd_data;
  wire [        4:0] count;
  wire [  OVF_W-1:0] overflow;
  wire               flt_evt;
  wire [  MEM_W-1:0] flt_mem;

  mb_col_log #(
      .NLANE (NLANE),
      .MEM_W (MEM_W),
      .AW    (AW),
      .DW    (DW),
      .ELEM_W(ELEM_W),
      .OP_W  (OP_W),
      .OVF_W (OVF_W)
  ) u_log (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr_i      (clr),
      .quiet_i    (1'b0),
      .evt_valid_i(free_valid),
      .evt_mem_i  ({free_entry[3*ENTRY_W+ENTRY_W-MEM_W+:MEM_W], free_entry[2*ENTRY_W+ENTRY_W-MEM_W+:MEM_W],
                    free_entry[1*ENTRY_W+ENTRY_W-MEM_W+:MEM_W], free_entry[ENTRY_W-MEM_W+:MEM_W]}),
      .evt_addr_i ({free_entry[3*ENTRY_W+DW+2+:AW], free_entry[2*ENTRY_W+DW+2+:AW],
                    free_entry[1*ENTRY_W+DW+2+:AW], free_entry[DW+2+:AW]}),
      .evt_elem_i ({free_entry[3*ENTRY_W+DW+1], free_entry[2*ENTRY_W+DW+1],
                    free_entry[1*ENTRY_W+DW+1], free_entry[DW+1]}),
      .evt_op_i   ({free_entry[3*ENTRY_W+DW], free_entry[2*ENTRY_W+DW],
                    free_entry[1*ENTRY_W+DW], free_entry[DW]}),
      .evt_bits_i ({free_entry[3*ENTRY_W+:DW], free_entry[2*ENTRY_W+:DW],
                    free_entry[1*ENTRY_W+:DW], free_entry[0+:DW]}),
      .rd_en_i    (rd_en),
      .rd_entry_i (free_entry_rd),
      .rd_data_o  (rd_data),
      .count_o    (count),
      .overflow_o (overflow),
      .flt_evt_o  (flt_evt),
      .flt_mem_o  (flt_mem)
  );

  // LOG MODEL
  // Events of one cycle take consecutive places, lowest lane first.
  reg  [        4:0] model_count_q = 5'd0;
  reg  [  OVF_W-1:0] model_ovf_q = '0;
  reg                watch_valid_q = 1'b0;
  reg  [ENTRY_W-1:0] watch_q = '0;
  reg  [        4:0] place;
  reg  [        4:0] lost;
  reg                watch_valid_d;
  reg  [ENTRY_W-1:0] watch_d;
  integer            l;

  always @* begin
    place         = clr ? 5'd0 : model_count_q;
    lost          = 5'd0;
    watch_valid_d = watch_valid_q && !clr;
    watch_d       = watch_q;
    for (l = 0; l < NLANE; l = l + 1) begin
      if (free_valid[l]) begin
        if (place < DEPTH[4:0]) begin
          if (place[3:0] == pick) begin
            watch_valid_d = 1'b1;
            watch_d       = free_entry[l*ENTRY_W+:ENTRY_W];
          end
          place = place + 5'd1;
        end else begin
          lost = lost + 5'd1;
        end
      end
    end
  end

  wire [OVF_W:0] ovf_sum = {1'b0, clr ? {OVF_W{1'b0}} : model_ovf_q} + {{(OVF_W - 4) {1'b0}}, lost};

  always @(posedge clk) begin
    if (!rst_n) begin
      model_count_q <= 5'd0;
      model_ovf_q   <= '0;
      watch_valid_q <= 1'b0;
    end else begin
      model_count_q <= place;
      model_ovf_q   <= ovf_sum[OVF_W] ? {OVF_W{1'b1}} : ovf_sum[OVF_W-1:0];
      watch_valid_q <= watch_valid_d;
      watch_q       <= watch_d;
    end
  end

  // EVENT SEQUENCE
  // Events already in flight when a clear arrives still come out in the
  // next cycle and belong to the old contents.
  reg       clr_q = 1'b0;
  reg [4:0] sent_q = 5'd0;
  reg       read_q = 1'b0;
  reg       read_watch_q = 1'b0;
  reg [ENTRY_W-1:0] read_expect_q = '0;
  wire      evt_counted = flt_evt && !clr_q;

  always @(posedge clk) begin
    clr_q         <= clr;
    read_q        <= rd_en && rst_n;
    read_watch_q  <= rd_en && (free_entry_rd == pick) && watch_valid_q;
    read_expect_q <= watch_q;
    if (!rst_n || clr) begin
      sent_q <= 5'd0;
    end else if (evt_counted && (sent_q != 5'd31)) begin
      sent_q <= sent_q + 5'd1;
    end
  end

  // PROPERTIES
  wire ok_count = (count == model_count_q) && (overflow == model_ovf_q);
  wire ok_read = !(read_watch_q && read_q && rst_n) || (rd_data == read_expect_q);
  wire ok_event_bound = !evt_counted || (sent_q < model_count_q);
  wire ok_event_mem = !(evt_counted && (sent_q[3:0] == pick) && watch_valid_q) ||
      (flt_mem == watch_q[ENTRY_W-1-:MEM_W]);
  wire ok_watch_held = !watch_valid_q || (model_count_q > {1'b0, pick});

`ifdef FORMAL
  always @(posedge clk) begin
    if (started_q && rst_n) begin
      p_count : assert (ok_count);
      p_read : assert (ok_read);
      p_event_bound : assert (ok_event_bound);
      p_event_mem : assert (ok_event_mem);
      h_watch_held : assert (ok_watch_held);
    end
  end
`else
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count == model_count_q) && (overflow == model_ovf_q));

  a_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_en && (free_entry_rd == pick) && watch_valid_q) |=> rd_data == $past(watch_q));

  a_event_bound :
  assert property (@(posedge clk) disable iff (!rst_n) evt_counted |-> sent_q < model_count_q);

  a_event_mem :
  assert property (@(posedge clk) disable iff (!rst_n)
      (evt_counted && (sent_q[3:0] == pick) && watch_valid_q) |-> flt_mem == watch_q[ENTRY_W-1-:MEM_W]);
`endif

endmodule
