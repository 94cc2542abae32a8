package tb_print_pkg;

  // The checks of the top testbench print through these static methods,
  // which Verilator never inlines. Printed by the module's tasks, every
  // inlined call kept a string of its own in the model: 64,000 of them,
  // whose header took the C++ compiler six minutes to precompile.
  class tb_print;
    static function void error(longint unsigned at, string msg);
      $display("ERROR: [%0d] %s", at, msg);
    endfunction

    static function void mismatch(longint unsigned at, string what, logic [31:0] got, logic [31:0] expected);
      $display("ERROR: [%0d] %s: got 0x%08h, expected 0x%08h", at, what, got, expected);
    endfunction

    static function void note(longint unsigned at, string msg);
      $display("tb: [%0d] %s", at, msg);
    endfunction

    static function void figure(string name, longint value);
      $display("FIGURE %s = %0d", name, value);
    endfunction
  endclass

endpackage
