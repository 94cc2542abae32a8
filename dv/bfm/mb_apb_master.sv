module mb_apb_master #(
    parameter int ADDR_W  = 16,
    parameter int DATA_W  = 32,
    parameter int TIMEOUT = 64   // cycles before a stuck PREADY is fatal
) (
    input  logic                pclk,
    input  logic                presetn,
    output logic                psel,
    output logic                penable,
    output logic                pwrite,
    output logic [  ADDR_W-1:0] paddr,
    output logic [  DATA_W-1:0] pwdata,
    output logic [DATA_W/8-1:0] pstrb,
    output logic [         2:0] pprot,
    input  logic                pready,
    input  logic                pslverr,
    input  logic [  DATA_W-1:0] prdata
);

  localparam logic [2:0] PROT_PRIV = 3'b001;

  // SETTINGS AND FIGURES
  bit          check_timing = 1'b1;  // writes take no wait state, reads one
  int unsigned write_waits_expected = 0;
  int unsigned read_waits_expected = 1;
  int unsigned last_waits;  // wait cycles of the last transfer
  int unsigned last_cycles;  // setup to completion, in pclk cycles
  int unsigned transfers;
  int unsigned errors;
  int unsigned timing_violations;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = 3'b000;
  end

  // REQUEST HANDOFF
  // Transfers run in the one process below. A caller only posts a request
  // and waits for it, so a call site stays small when a simulator inlines
  // tasks into their callers.
  logic                       req_write;
  logic        [  ADDR_W-1:0] req_addr;
  logic        [  DATA_W-1:0] req_wdata;
  logic        [DATA_W/8-1:0] req_strb;
  logic        [         2:0] req_prot;
  logic        [  DATA_W-1:0] rsp_rdata;
  logic                       rsp_err;
  int unsigned                posted;
  int unsigned                completed;

  // One transfer. Call right after a pclk rising edge; returns right after
  // the edge that completes the transfer, so a following call is back to back.
  task automatic transfer(input logic write, input logic [ADDR_W-1:0] addr,
                          input logic [DATA_W-1:0] wdata, input logic [DATA_W/8-1:0] strb,
                          input logic [2:0] prot, output logic [DATA_W-1:0] rdata,
                          output logic err);
    int unsigned ticket;
    req_write = write;
    req_addr  = addr;
    req_wdata = wdata;
    req_strb  = strb;
    req_prot  = prot;
    posted++;
    ticket = posted;
    // Wait on the counter, not on the comparison with this call's own
    // ticket. Verilator gives every inlined call site of a level wait its
    // own trigger and checks all of them in every time step, which took
    // most of the run time of the long tests.
    while (completed != ticket) @(completed);
    rdata = rsp_rdata;
    err   = rsp_err;
  endtask

  // PSEL falls after a transfer unless the caller posts the next one in the
  // same time step, which the step delay lets it do first. Two nonblocking
  // writes of PSEL in one step are avoided on purpose, because one simulator
  // does not keep their order inside a suspended process.
  always begin : transfer_engine
    int unsigned waits;
    logic write;
    logic [ADDR_W-1:0] addr;

    wait (posted != completed);
    write = req_write;
    addr  = req_addr;

    // setup phase
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? req_wdata : '0;
    pstrb   <= write ? req_strb : '0;
    pprot   <= req_prot;
    @(posedge pclk);

    // access phase
    penable <= 1'b1;
    waits = 0;
    @(posedge pclk);
    while (pready !== 1'b1) begin
      waits++;
      if (waits > TIMEOUT) begin
        $fatal(1, "apb: no PREADY for %0d cycles at 0x%h", waits, addr);
      end
      @(posedge pclk);
    end
    rsp_rdata = prdata;
    rsp_err   = pslverr;
    penable <= 1'b0;

    // figures and checks
    last_waits  = waits;
    last_cycles = waits + 2;
    transfers++;
    if (rsp_err) errors++;
    if (check_timing && waits != (write ? write_waits_expected : read_waits_expected)) begin
      timing_violations++;
      $error("apb: %s at 0x%h took %0d wait states, expected %0d", write ? "write" : "read", addr,
             waits, write ? write_waits_expected : read_waits_expected);
    end
    if (!write && !rsp_err && $isunknown(rsp_rdata)) begin
      $error("apb: read of 0x%h returned unknown data %h", addr, rsp_rdata);
    end
    if ($isunknown(rsp_err)) begin
      $error("apb: PSLVERR unknown at 0x%h", addr);
    end

    completed++;
    #0;
    if (posted == completed) psel <= 1'b0;
  end

  // write(addr, data, prot): full-word write
  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                       input logic [2:0] prot = PROT_PRIV);
    logic [DATA_W-1:0] unused;
    logic err;
    transfer(1'b1, addr, data, '1, prot, unused, err);
  endtask

  // write_err(addr, data, prot, err): full-word write returning PSLVERR
  task automatic write_err(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                           input logic [2:0] prot, output logic err);
    logic [DATA_W-1:0] unused;
    transfer(1'b1, addr, data, '1, prot, unused, err);
  endtask

  // write_strb(addr, data, strb, prot, err): write with chosen byte strobes
  task automatic write_strb(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                            input logic [DATA_W/8-1:0] strb, input logic [2:0] prot,
                            output logic err);
    logic [DATA_W-1:0] unused;
    transfer(1'b1, addr, data, strb, prot, unused, err);
  endtask

  // read(addr, data, err): read, unprivileged unless prot is given
  task automatic read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                      output logic err, input logic [2:0] prot = 3'b000);
    transfer(1'b0, addr, '0, '0, prot, data, err);
  endtask

  // idle(n): n cycles with PSEL low
  task automatic idle(input int unsigned cycles = 1);
    psel    <= 1'b0;
    penable <= 1'b0;
    repeat (cycles) @(posedge pclk);
  endtask

  // PROTOCOL
  always @(posedge pclk) begin
    if (presetn && psel && penable && pready !== 1'b0 && pready !== 1'b1) begin
      $error("apb: PREADY unknown in the access phase");
    end
  end

endmodule
