`verilator_config

// Waivers of the testbench lint (make lint-tb), by rule and file. Each
// names why the rule does not apply there.

// The RTL has its own lint in make lint, with rtl/lint.vlt.
lint_off -file "rtl/*"

// Extensions of counts, cycle stamps, limits, constants and narrower
// fields. None of the extended operands is ever negative.
lint_off -rule WIDTHEXPAND -file "dv/*"

// Conditions on wider values (a parameter, $urandom_range, an associative
// array method), which test for nonzero.
lint_off -rule WIDTHTRUNC -file "dv/*" -match "*expects 1 bit*"

// Cycle counts and limits passed to 32-bit task arguments. Every run is
// below 2^31 cycles.
lint_off -rule WIDTHTRUNC -file "dv/tests/*" -match "*Function Argument*"

// The shared tables are included whole, the models keep fields for each
// unit alike, and checkers take whole interfaces.
lint_off -rule UNUSEDPARAM -file "dv/*"
lint_off -rule UNUSEDSIGNAL -file "dv/*"

// Model and JTAG debugger fields that tests set through the handle.
lint_off -rule UNDRIVEN -file "dv/model/*"
lint_off -rule UNDRIVEN -file "dv/bfm/mb_jtag_bfm.sv"

// The model package and its classes are split into include files.
lint_off -rule DECLFILENAME -file "dv/*"

// A process that calls a model task on a change of the hold setting, not logic.
lint_off -rule LATCH -file "dv/tests/test_window.svh"

// Power-up values of checker history flags, set again by the first reset.
lint_off -rule PROCASSINIT -file "dv/checkers/*"

// BLOCKING ASSIGNMENTS IN CLOCKED MONITORS
// State that only its own block reads: the responder's timers and isolation
// bookkeeping, and the values a covergroup samples in the same block.
lint_off -rule BLKSEQ -file "dv/bfm/mb_iso_bfm.sv"
lint_off -rule BLKSEQ -file "dv/coverage/tb_cover.sv"

// The ADC log is a queue whose last entry is completed in place, and the
// IDLE count is only used as a difference between two log entries.
lint_off -rule BLKSEQ -file "dv/tests/tb_tests_eng.svh"

// Scoreboards that read back in the same cycle what they wrote (the
// functional-port queues, the episode records of the memory invariant, the
// scan timeline and the scheduler's slice log), and that tests clear from
// their own threads. Tests read them after a run or slice has ended. A read
// in the same cycle as an update sees the simulator's order.
lint_off -rule BLKSEQ -file "dv/tests/test_mem.svh"
lint_off -rule BLKSEQ -file "dv/checkers/tb_mem_inv_chk.sv"
lint_off -rule BLKSEQ -file "dv/tests/test_lbist.svh"
lint_off -rule BLKSEQ -file "dv/tests/test_rts.svh"

// Edge stamps of each monitored clock and lock, one generate block per
// clock. Tests read them only after that clock has stopped or its lock has
// risen. As nonblocking writes the blocks would drive one array on
// different clocks.
lint_off -rule BLKSEQ -file "dv/tests/test_clk.svh" -lines 70-82

// Scheduler tests are compiled into the small build too, where rts_busy_o
// is tied low, so their loops and waits on it are constant there. That
// build does not run them.
lint_off -rule UNUSEDLOOP -file "dv/tests/*"
lint_off -rule WAITCONST -file "dv/tests/*"
lint_off -rule WAITCONST -file "rtl/mb_top.v"

// Counts of the hung engine's quiet window, which the test clears at a clock
// edge. A nonblocking count would land after that clear and add the edge's
// request to the quiet window, where the test counts it with the phase before.
lint_off -rule BLKSEQ -file "dv/tests/test_hung.svh" -lines 78-84

// The repair latches and chain of a macro have no reset on the chip. The
// model starts them empty, so a memory without a load behaves unrepaired.
lint_off -rule PROCASSINIT -file "dv/bfm/mb_sram_bfm.sv"

// The chain checker keeps the bits of a load in queues that it pushes and
// compares in the same cycle.
lint_off -rule BLKSEQ -file "dv/checkers/tb_rep_chain_chk.sv"

// The interrupt's rise is stamped in the cycle the test waits on, and the
// test reads the stamp at that same edge.
lint_off -rule BLKSEQ -file "dv/tests/test_lbist_ctrl.svh" -lines 365-366
