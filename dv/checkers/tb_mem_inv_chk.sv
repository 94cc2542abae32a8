// Transparent slices leave every memory word they touch as they found it.
module tb_mem_inv_chk #(
    parameter int NMEM = 16,
    parameter int AW   = 12,
    parameter int DW   = 64
) (
    input logic               clk,
    input logic               rst_n,
    input logic               rst_ret_n,
    input logic [   NMEM-1:0] fn_valid,
    input logic [   NMEM-1:0] fn_ready,
    input logic [   NMEM-1:0] ram_cs,
    input logic [   NMEM-1:0] ram_we,
    input logic [ NMEM*AW-1:0] ram_addr,
    input logic [ NMEM*DW-1:0] ram_wdata,
    input logic [ NMEM*DW-1:0] ram_rdata,
    input logic               rts_busy
);

  typedef logic [DW-1:0] word_map_t[int];

  // EPISODE STATE
  // An episode is every test access to one memory between two functional
  // accepts. It is held on the power-on reset, so a restore that follows
  // a warm reset still closes the episode it belongs to.
  word_map_t   original    [NMEM];  // word as the first test read found it
  word_map_t   written     [NMEM];  // latest test write
  bit          active      [NMEM];
  bit          in_slice    [NMEM];  // a test access came while rts_busy was high
  bit          reset_seen  [NMEM];  // rst_n fell during the episode
  bit          fn_taken    [NMEM];  // functional accept at the previous edge
  bit          read_pending[NMEM];
  int          read_addr   [NMEM];
  bit          busy_seen;
  int unsigned episodes;  // slice episodes checked
  int unsigned violations;

  function automatic void close_episode(input int m);
    int a;
    if (active[m] && in_slice[m]) begin
      episodes++;
      if (written[m].first(a)) begin
        do begin
          if (!original[m].exists(a)) begin
            violations++;
            $error("tb_mem_inv_chk: memory %0d word 0x%03h written by a slice before it was read",
                   m, a);
          end else if (written[m][a] !== original[m][a]) begin
            violations++;
            $error("tb_mem_inv_chk: memory %0d word 0x%03h left at %h, was %h", m, a,
                   written[m][a], original[m][a]);
          end
        end while (written[m].next(a));
      end
    end
    original[m].delete();
    written[m].delete();
    active[m]     = 1'b0;
    in_slice[m]   = 1'b0;
    reset_seen[m] = 1'b0;
  endfunction

  always @(posedge clk or negedge rst_ret_n) begin
    if (!rst_ret_n) begin
      for (int m = 0; m < NMEM; m++) begin
        original[m].delete();
        written[m].delete();
        active[m]       = 1'b0;
        in_slice[m]     = 1'b0;
        reset_seen[m]   = 1'b0;
        fn_taken[m]     = 1'b0;
        read_pending[m] = 1'b0;
      end
      busy_seen = 1'b0;
    end else begin
      for (int m = 0; m < NMEM; m++) begin
        bit accept;

        // data of the test read presented in the previous cycle
        if (read_pending[m] && !original[m].exists(read_addr[m])) begin
          original[m][read_addr[m]] = ram_rdata[DW*m+:DW];
        end
        read_pending[m] = 1'b0;

        // test accesses
        if (ram_cs[m] === 1'b1 && !fn_taken[m]) begin
          int a;
          a = int'(ram_addr[AW*m+:AW]);
          active[m] = 1'b1;
          if (rts_busy === 1'b1) in_slice[m] = 1'b1;
          if (ram_we[m] === 1'b1) begin
            written[m][a] = ram_wdata[DW*m+:DW];
          end else begin
            read_pending[m] = 1'b1;
            read_addr[m] = a;
          end
        end
        if (rst_n !== 1'b1 && active[m]) reset_seen[m] = 1'b1;

        // the functional port takes the macro back
        accept = fn_valid[m] === 1'b1 && fn_ready[m] === 1'b1;
        if (accept) close_episode(m);
        fn_taken[m] = accept;
      end

      // the end of a slice, unless a warm reset moved the restore after it
      if (busy_seen && rts_busy !== 1'b1) begin
        for (int m = 0; m < NMEM; m++) if (!reset_seen[m] && !read_pending[m]) close_episode(m);
      end
      busy_seen = rts_busy === 1'b1;
    end
  end

endmodule

bind mb_top tb_mem_inv_chk #(
    .NMEM(MB_NMEM),
    .AW  (MB_MEM_AW),
    .DW  (MB_MEM_DW)
) u_tb_mem_inv_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .rst_ret_n(rst_ret_n),
    .fn_valid (fn_valid_i),
    .fn_ready (fn_ready_o),
    .ram_cs   (ram_cs_o),
    .ram_we   (ram_we_o),
    .ram_addr (ram_addr_o),
    .ram_wdata(ram_wdata_o),
    .ram_rdata(ram_rdata_i),
    .rts_busy (rts_busy_o)
);
