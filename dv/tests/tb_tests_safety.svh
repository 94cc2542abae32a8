// These tests force and watch internal wires, which a netlist does not have.
`ifndef MB_TB_GATE
`include "test_hung.svh"
`include "test_frozen.svh"
`endif

// TEST SELECTION
task automatic run_test_safety(input string name, output bit found);
  found = 1'b0;
`ifndef MB_TB_GATE
  fork
    `TB_TEST(hung_lbist)
    `TB_TEST(hung_crc)
    `TB_TEST(frozen_fatal)
    `TB_TEST(frozen_record)
  join
`endif
endtask
