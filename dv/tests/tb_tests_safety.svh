// These tests force and watch internal wires, which a netlist does not have.
`ifndef MB_TB_GATE
`include "test_hung.svh"
`include "test_frozen.svh"
`endif

// TEST SELECTION
task automatic run_test_safety(input string name, output bit found);
  found = 1'b1;
  case (name)
`ifndef MB_TB_GATE
    "hung_lbist": test_hung_lbist();
    "hung_crc": test_hung_crc();
    "frozen_fatal": test_frozen_fatal();
`endif
    default: found = 1'b0;
  endcase
endtask
