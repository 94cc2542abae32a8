// Proof wrapper showing that each accepted JTAG update gives one register-bus cycle or a failure.
module mb_fv_tap;

  `include "mb_jtag.vh"

  // FREE INPUTS
  // Both clocks are free, so their edges come in any order and may coincide.
  // The freeze is free as well, which covers every freeze and internal reset
  // of mb_rst_ctrl. The internal reset itself does not reach the bridge.
`ifdef FORMAL
  (* anyseq *) wire tck;
  (* anyseq *) wire clk;
  (* anyseq *) wire [7:0] free_ctl;
  (* anyseq *) wire [31:0] free_rdata;
`else
  reg            tck = 1'b0;
  reg            clk = 1'b0;
  reg     [ 7:0] free_ctl;
  reg     [31:0] free_rdata = 32'h0000_0000;
  reg            tms_r = 1'b1;
  reg            tdi_r = 1'b0;
  reg            trst_n_r = 1'b0;
  reg            por_n_r = 1'b1;
  reg            frz_r = 1'b0;
  reg            unlock_r = 1'b1;
  reg            apb_r = 1'b0;
  reg            err_r = 1'b0;
  integer        clk_half = 5;
  integer        tck_half = 20;
  integer        clk_stop = 0;  // clk cycles left with the clock stopped
  integer        frz_left = 0;
  integer        lock_left = 0;
  bit            reset_seen = 1'b0;  // the TAP must be set up again
  integer        n_scan = 0;
  integer        n_update = 0;
  integer        n_ok = 0;
  integer        n_fail_copy = 0;
  integer        n_fail_bus = 0;
  integer        n_trst_open = 0;
  integer        n_por_open = 0;
`endif

  reg started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;

  wire        tms = free_ctl[0];
  wire        tdi = free_ctl[1];
  wire        trst_n = free_ctl[2];
  wire        rst_ret_n = started_q && free_ctl[3];
  wire        frz = free_ctl[4];
  wire        unlock = free_ctl[5];
  wire        apb_start = free_ctl[6];
  wire        rd_err = free_ctl[7];

  // TAP AND BRIDGE
  wire        rst_ret_clk_n;
  wire        tdo;
  wire        tdo_en;
  wire        req_tgl;
  wire [ 1:0] op;
  wire [13:0] addr;
  wire [31:0] wdata;
  wire        ack_tgl;
  wire        fail;
  wire [31:0] rdata;
  wire        take;
  wire        bus_wr;
  wire [13:0] bus_addr;
  wire [31:0] bus_wdata;

  mb_rst_sync u_ret_sync (
      .clk         (clk),
      .rst_n       (rst_ret_n),
      .rst_sync_n_o(rst_ret_clk_n)
  );

  mb_tap u_tap (
      .tck_i         (tck),
      .trst_n_i      (trst_n),
      .tms_i         (tms),
      .tdi_i         (tdi),
      .tdo_o         (tdo),
      .tdo_en_o      (tdo_en),
      .rst_ret_n     (rst_ret_n),
      .jtag_req_tgl_o(req_tgl),
      .jtag_op_o     (op),
      .jtag_addr_o   (addr),
      .jtag_wdata_o  (wdata),
      .jtag_ack_tgl_i(ack_tgl),
      .jtag_fail_i   (fail),
      .jtag_rdata_i  (rdata)
  );

  mb_tap_bridge u_bridge (
      .clk           (clk),
      .rst_ret_clk_n (rst_ret_clk_n),
      .frz           (frz),
      .jtag_req_tgl_i(req_tgl),
      .jtag_op_i     (op),
      .jtag_addr_i   (addr),
      .jtag_wdata_i  (wdata),
      .jtag_ack_tgl_o(ack_tgl),
      .jtag_fail_o   (fail),
      .jtag_rdata_o  (rdata),
      .trst_n_i      (trst_n),
      .jtag_unlock_i (unlock),
      .apb_start_i   (apb_start),
      .bus_take_o    (take),
      .bus_wr_o      (bus_wr),
      .bus_addr_o    (bus_addr),
      .bus_wdata_o   (bus_wdata),
      .rd_data_i     (free_rdata),
      .rd_err_i      (rd_err)
  );

  // COUNTS
  // Counts are kept modulo 4 and restart with the power-on reset. A toggle
  // flip is counted from the instant it happens, before the next edge of its
  // clock moves it into the count flops.
  reg        req_last_q;
  reg  [1:0] upd_q;
  reg        ack_last_q;
  reg  [1:0] ack_q;
  reg  [1:0] took_q;  // bus cycles since the last acknowledge

  wire       upd_seen = req_tgl != req_last_q;
  wire       ack_seen = ack_tgl != ack_last_q;
  wire [1:0] updates = upd_q + {1'b0, upd_seen};
  wire [1:0] acks = ack_q + {1'b0, ack_seen};
  wire [1:0] open_reqs = updates - acks;
  wire [1:0] took_now = ack_seen ? 2'd0 : took_q;

  always @(posedge tck or negedge rst_ret_n) begin
    if (!rst_ret_n) begin
      req_last_q <= 1'b0;
      upd_q      <= 2'd0;
    end else begin
      req_last_q <= req_tgl;
      upd_q      <= updates;
    end
  end

  always @(posedge clk or negedge rst_ret_n) begin
    if (!rst_ret_n) begin
      ack_last_q <= 1'b0;
      ack_q      <= 2'd0;
      took_q     <= 2'd0;
    end else begin
      ack_last_q <= ack_tgl;
      ack_q      <= acks;
      took_q     <= (took_now == 2'd3) ? 2'd3 : took_now + {1'b0, take};
    end
  end

  // PROPERTIES
  wire ok_acks = open_reqs != 2'd3;
  wire ok_one_open = open_reqs != 2'd2;
  wire ok_take_open = !take || (open_reqs == 2'd1);
  wire ok_take_once = !take || (took_now == 2'd0);
  wire ok_take_fields = !take || ((bus_wr == (op == MB_JTAG_OP_WRITE)) && (bus_addr == addr) &&
      (bus_wdata == wdata));
  wire ok_ack_bus = !ack_seen || (took_q == 2'd1) || (fail && (took_q == 2'd0));

`ifdef FORMAL
  always @* begin
    p_acks : assert (ok_acks);
    p_one_open : assert (ok_one_open);
    p_take_open : assert (ok_take_open);
    p_take_once : assert (ok_take_once);
    p_take_fields : assert (ok_take_fields);
    p_ack_bus : assert (ok_ack_bus);
  end
`else
  always @* free_ctl = {err_r, apb_r, unlock_r, frz_r, por_n_r, trst_n_r, tdi_r, tms_r};

  // CLK SIDE
  // The clock period changes now and then, and the clock sometimes stops
  // for a few hundred cycles.
  always begin
    if (clk_stop > 0) begin
      clk_stop = clk_stop - 1;
      #(2 * clk_half);
    end else begin
      #(clk_half) clk = 1'b1;
      #(clk_half) clk = 1'b0;
    end
  end

  always @(negedge clk) begin
    if (($urandom % 3000) == 0) clk_half = 2 + $urandom % 12;
    if (($urandom % 20000) == 0) clk_stop = 100 + $urandom % 400;
    if (frz_left > 0) frz_left = frz_left - 1;
    else if (($urandom % 800) == 0) frz_left = 1 + $urandom % 40;
    if (lock_left > 0) lock_left = lock_left - 1;
    else if (($urandom % 4000) == 0) lock_left = 1 + $urandom % 300;
    frz_r      = frz_left > 0;
    unlock_r   = lock_left == 0;
    apb_r      = ($urandom % 3) == 0;
    err_r      = ($urandom % 8) == 0;
    free_rdata = $urandom;
  end

  // RESETS
  // Test resets and power-on resets fall at any time, also inside a scan.
  initial begin
    #100 trst_n_r = 1'b1;
    forever begin
      if ($urandom % 2) begin
        #(200 + $urandom % 80000);
      end else begin
        #(200 + $urandom % 40000);
        wait (open_reqs != 2'd0);
        #($urandom % 200);
      end
      if (($urandom % 4) == 0) begin
        if (open_reqs != 2'd0) n_por_open = n_por_open + 1;
        por_n_r = 1'b0;
        reset_seen = 1'b1;
        #(1 + $urandom % 100) por_n_r = 1'b1;
      end else begin
        if (open_reqs != 2'd0) n_trst_open = n_trst_open + 1;
        trst_n_r   = 1'b0;
        reset_seen = 1'b1;
        #(1 + $urandom % 100) trst_n_r = 1'b1;
      end
    end
  end

  // JTAG DRIVER
  task automatic step(input bit tms_value, input bit tdi_value);
    tms_r = tms_value;
    tdi_r = tdi_value;
    #(tck_half) tck = 1'b1;
    #(tck_half) tck = 1'b0;
  endtask

  task automatic set_access;
    bit [4:0] ins = MB_JTAG_INS_ACCESS;
    reset_seen = 1'b0;
    repeat (5) step(1'b1, 1'b0);
    step(1'b0, 1'b0);
    step(1'b1, 1'b0);
    step(1'b1, 1'b0);
    step(1'b0, 1'b0);
    step(1'b0, 1'b0);
    for (int b = 0; b < 5; b++) step(b == 4, ins[b]);
    step(1'b1, 1'b0);
    step(1'b0, 1'b0);
  endtask

  task automatic scan(input int length, input bit [MB_JTAG_DR_W-1:0] value);
    step(1'b1, 1'b0);
    step(1'b0, 1'b0);
    if (length == 0) begin
      step(1'b1, 1'b0);
    end else begin
      step(1'b0, 1'b0);
      for (int b = 0; b < length; b++) step(b == length - 1, (b < MB_JTAG_DR_W) ? value[b] : 1'b0);
    end
    step(1'b1, 1'b0);
    step(1'b0, 1'b0);
  endtask

  // Most scans are whole reads and writes to mapped and unmapped windows,
  // some are cut short or too long, clear the sticky busy or wander
  // through the controller with random TMS.
  initial begin
    bit [MB_JTAG_DR_W-1:0] value;
    int length;
    #150;
    set_access();
    while (n_scan < 3000) begin
      if (reset_seen || (($urandom % 200) == 0)) set_access();
      tck_half = 4 + $urandom % 40;
      value = {1'b0, 32'($urandom), 4'($urandom), 10'($urandom), 2'(1 + $urandom % 2)};
      if (($urandom % 10) == 0) value[1:0] = 2'($urandom);
      if (($urandom % 6) == 0) value[MB_JTAG_CLEAR_BIT] = 1'b1;
      case ($urandom % 20)
        0: length = MB_JTAG_DR_W - 1;
        1: length = MB_JTAG_DR_W + 1;
        2: length = 0;
        default: length = MB_JTAG_DR_W;
      endcase
      scan(length, value);
      n_scan = n_scan + 1;
      repeat ($urandom % 12) step(1'b0, 1'b0);
      if (($urandom % 50) == 0) repeat (1 + $urandom % 20) step(1'($urandom), 1'($urandom));
      if (($urandom % 30) == 0) #($urandom % 5000);
    end
    $display("scans %0d, updates %0d, ok %0d, copy failures %0d, bus failures %0d", n_scan,
             n_update, n_ok, n_fail_copy, n_fail_bus);
    $display("test resets with a request open %0d, power-on resets %0d", n_trst_open, n_por_open);
    if (n_update < 250 || n_ok < 150 || n_fail_copy < 90 || n_fail_bus < 9 ||
        n_trst_open < 5 || n_por_open < 3) begin
      $display("TEST FAILED: too few updates, answers or resets with a request open");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end
  // TALLY
  always @(posedge tck) begin
    if (rst_ret_n && upd_seen) n_update <= n_update + 1;
  end

  always @(posedge clk) begin
    if (rst_ret_n && ack_seen) begin
      if (!fail) n_ok <= n_ok + 1;
      else if (took_q == 2'd0) n_fail_copy <= n_fail_copy + 1;
      else n_fail_bus <= n_fail_bus + 1;
    end
  end

  a_acks_clk :
  assert property (@(posedge clk) disable iff (!rst_ret_n) open_reqs != 2'd3);

  a_acks_tck :
  assert property (@(posedge tck) disable iff (!rst_ret_n) open_reqs != 2'd3);

  a_one_open_clk :
  assert property (@(posedge clk) disable iff (!rst_ret_n) open_reqs != 2'd2);

  a_one_open_tck :
  assert property (@(posedge tck) disable iff (!rst_ret_n) open_reqs != 2'd2);

  a_take_open :
  assert property (@(posedge clk) disable iff (!rst_ret_n) take |-> open_reqs == 2'd1);

  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_ret_n) take |-> took_now == 2'd0);

  a_take_fields :
  assert property (@(posedge clk) disable iff (!rst_ret_n)
      take |-> (bus_wr == (op == MB_JTAG_OP_WRITE)) && (bus_addr == addr) && (bus_wdata == wdata));

  a_ack_bus :
  assert property (@(posedge clk) disable iff (!rst_ret_n)
      ack_seen |-> (took_q == 2'd1) || (fail && (took_q == 2'd0)));
`endif

endmodule
