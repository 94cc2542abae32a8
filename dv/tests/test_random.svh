// RANDOM REGISTER TRAFFIC AGAINST A REGISTER MODEL
// Software-visible register model of windows 0 to 2, without keys.
logic [31:0] model_reg[logic [15:0]];
logic [31:0] model_mask[logic [15:0]];

function automatic void model_add(input logic [15:0] addr, input logic [31:0] reset_value,
                                  input logic [31:0] mask);
  model_reg[addr]  = reset_value;
  model_mask[addr] = mask;
endfunction

function automatic logic [31:0] parent_normalize(input logic [31:0] data);
  logic [31:0] word;
  word = '0;
  for (int s = 0; s < MB_NUM_STAGES; s++) begin
    word[4*s+:3] = (data[4*s+:3] < 3'(s)) ? data[4*s+:3] : 3'd7;
  end
  return word;
endfunction

function automatic bit unmapped_win(input logic [3:0] win);
  return win >= 4'd11 || (MB_HAS_RTS == 0 && win == 4'd9);
endfunction

task automatic test_apb_random();
  int win;
  localparam int TRANSFERS = 3000;
  logic [15:0] addresses[$];
  logic [31:0] data;
  logic [31:0] rdata;
  logic [15:0] addr;
  logic [3:0] strb;
  logic [2:0] prot;
  logic err;
  logic expect_err;
  int unsigned kind;
  int unsigned access_events;
  int unsigned writes_done;
  int unsigned reads_done;
  int unsigned errors_seen;

  power_on_reset();
  engines_setup();
  process::self().srandom(seed);

  model_add(REG_RUN_CTRL, 32'h0, 32'h0000_3FF0);
  model_add(REG_SELFCHK, 32'h0, 32'h0000_0010);
  model_add(REG_IRQ_EN, 32'h0, 32'h0000_00FF);
  model_add(SEQ_STG_EN, 32'h1F, 32'h0000_001F);
  model_add(SEQ_STG_PARENT, 32'h0001_2107, 32'h0007_7777);
  for (int s = 0; s < MB_NUM_STAGES; s++) begin
    model_add(SEQ_WDOG0 + 16'(4 * s), tlm.wdog[s], 32'h00FF_FFFF);
  end
  model_add(FLT_IRQ_EN, 32'h0, 32'h0000_FFFF);
  model_add(FLT_MIN_ACT, 32'h400, 32'h0000_FFFF);
  foreach (model_reg[a]) addresses.push_back(a);

  access_events = 0;
  writes_done = 0;
  reads_done = 0;
  errors_seen = 0;
  for (int i = 0; i < TRANSFERS; i++) begin
    kind = $urandom_range(0, 99);
    addr = addresses[$urandom_range(0, addresses.size()-1)];
    data = $urandom();
    prot = (kind < 15) ? 3'($urandom_range(0, 7)) & 3'b110 : 3'b001 | 3'($urandom_range(0, 7));
    strb = (kind >= 15 && kind < 25) ? 4'($urandom_range(0, 14)) : 4'hF;
    // unmapped windows: 11 to 15, and 9 in a build without the scheduler
    if (kind >= 25 && kind < 30) begin
      win = $urandom_range(MB_HAS_RTS ? 11 : 10, 15);
      if (win == 10) win = 9;
      addr = 16'(win << 12) | 16'($urandom_range(0, 1023) << 2);
    end
    if (addr == REG_RUN_CTRL || addr == REG_SELFCHK) data[3:0] = 4'h5;

    if (kind < 60) begin
      // write
      apb.write_strb(addr, data, strb, prot, err);
      expect_err = !prot[0] || strb != 4'hF || unmapped_win(addr[15:12]);
      if (!prot[0]) begin
        access_events++;
        tlm.flt_event(MB_SRC_ACCESS, MB_CODE_ACCESS, 8'(addr[15:12]));
      end
      if (!expect_err && model_reg.exists(addr)) begin
        model_reg[addr] = (addr == SEQ_STG_PARENT) ? parent_normalize(data) :
            data & model_mask[addr];
      end
      writes_done++;
    end else begin
      // read
      apb.read(addr, rdata, err, prot);
      expect_err = unmapped_win(addr[15:12]);
      if (!expect_err && model_reg.exists(addr)) begin
        check_eq($sformatf("random read %0d of 0x%04h", i, addr), rdata, model_reg[addr]);
      end
      if (expect_err) check_eq("read data with PSLVERR", rdata, 32'h0);
      reads_done++;
    end
    if (err) errors_seen++;
    check(err === expect_err, $sformatf(
          "transfer %0d to 0x%04h (strb %b prot %b): PSLVERR %b", i, addr, strb, prot, err));
    if ($urandom_range(0, 3) == 0) apb.idle($urandom_range(1, 3));
  end

  // every register once more, then the fault counts
  foreach (model_reg[a]) rd_check(a, model_reg[a], '1, "final read");
  figure("random_writes", writes_done);
  figure("random_reads", reads_done);
  figure("random_pslverr", errors_seen);
  figure("random_access_events", access_events);
  check_flt("random traffic");
  rd_check(REG_STATUS, (access_events != 0) << ST_ACCESS_ERR, 32'h0000_00FF,
           "STATUS after traffic");
  check(err_n === 1'b1, "err_n_o asserted by register traffic");
endtask
