Internal interfaces
===================

Every unit is built against the three internal interfaces below and the
shared codes of ``rtl/include/mb_defs.vh``. Sizes come from
``rtl/include/mb_build.vh`` through the ``BUILD`` parameter of ``mb_top``,
and each unit takes its sizes as parameters from the top.

All units run on ``clk`` with the internal warm reset ``rst_clk_n`` and,
where they hold retained state, the power-on reset ``rst_ret_clk_n``. The
exception is the core of mb_clk, which runs on ``clk_ref``.

Register bus
------------

mb_reg decodes ``PADDR[15:12]`` into one 4 KiB window per unit and drives a
registered bus to every unit. The bus is valid in the APB access phase
(the cycle after the setup phase).

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Signal
     - Width
     - Meaning
   * - ``rb_sel``
     - 11
     - One-hot window select, bit ``MB_WIN_*``
   * - ``rb_addr``
     - 12
     - Byte offset inside the window, bits [1:0] zero
   * - ``rb_wdata``
     - 32
     - Write data
   * - ``rb_wr``
     - 1
     - Write strobe, one cycle, privileged and full-word writes only
   * - ``rb_rd``
     - 1
     - Read strobe, one cycle
   * - ``<unit>_rb_rdata``
     - 32
     - Read data from the unit, valid the cycle after ``rb_rd``
   * - ``<unit>_rb_err``
     - 1
     - Read error from the unit (PSLVERR), valid with the read data

A unit takes a write at the clock edge that ends the ``rb_wr`` cycle, so
the written value is visible to a read that starts in the next APB
transfer. A unit registers its read data at the edge that ends the
``rb_rd`` cycle; mb_reg selects it by the window of the read. Reads have no
side effects. An offset a unit does not implement reads as zero without
an error and ignores writes.

Engine handshake
----------------

The five engines (mb_sup, mb_clk, mb_mbist, mb_lbist, mb_crc) are started
and stopped only by the run arbiter in mb_seq.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Signal
     - Width
     - Meaning
   * - ``<eng>_start``
     - 1
     - One-cycle start, taken only while the engine is idle
   * - ``<eng>_mode``
     - 8
     - Mode word, valid with ``start``
   * - ``<eng>_abort``
     - 1
     - Level, held by the owner until ``done``
   * - ``<eng>_busy``
     - 1
     - High from the cycle after ``start`` up to and including the ``done`` cycle
   * - ``<eng>_done``
     - 1
     - One-cycle end of run
   * - ``<eng>_result``
     - 23
     - ``{status[2:0], unit[3:0], code[7:0], item[7:0]}``, valid with ``done``

Mode word bits [1:0] give the owner (``MB_OWN_POST``, ``MB_OWN_SW``,
``MB_OWN_SLICE``). Bits [7:2] belong to the engine:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Engine
     - Bits [7:2]
   * - mb_lbist
     - [3:2] run mode (0 restart, 1 continue, 2 preload from segment),
       [4] diagnostic, [5] fault insertion, [6] compare self-check
   * - mb_mbist
     - [2] transparent, [3] repair load (ignored for a slice)
   * - others
     - zero

An engine's result status is ``MB_ST_PASS``, ``MB_ST_FAIL``,
``MB_ST_DEGRADED`` or ``MB_ST_ABORTED``. An abort is answered with
``done`` and ``MB_ST_ABORTED`` (code ``MB_CODE_NONE``; mb_seq fills in the
cause) once the engine has reached a safe state: isolation released with
the domain reset done, a transparent word restored, no AHB burst or ADC
conversion in flight. If the engine finishes in the same cycle as the
abort rises, it reports its own result. An abort while idle does nothing.

The core of mb_clk is on ``clk_ref``. Its start, abort, done and result
cross through toggle request and acknowledge with edge detection on each
side, so the ``clk``-side signals above keep exactly this timing, only
with a longer latency (2 ``clk_ref`` plus 3 ``clk`` cycles each way).

Fault events
------------

Each source ``s`` of ``MB_SRC_*`` has exactly one driver. The driver
registers every signal below.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Signal
     - Width
     - Meaning
   * - ``flt_evt[s]``
     - 1
     - One-cycle pulse for each new fault event
   * - ``flt_cause[s]``
     - 1
     - Level, high at least in the event cycle and while the condition
       persists (a rail out of its window, a failed clock)
   * - ``flt_code[8s+7:8s]``
     - 8
     - ``MB_CODE_*``, valid with the event
   * - ``flt_item[8s+7:8s]``
     - 8
     - Rail, clock, memory or domain number, valid with the event

The fatal sources are fixed by ``MB_SRC_FATAL``. mb_clk also drives
``clk_fatal_ref``, a ``clk_ref``-domain flop that is set within two
``clk_ref`` cycles of a clock failure, is reset only by the power-on reset,
and clears only when mb_flt forwards a write-one-to-clear of the CLK source
(``flt_clk_clr``, a one-cycle ``clk`` pulse that mb_clk carries across by
toggle) while no clock failure is present. ``mb_top`` drives
``err_n_o = flt_err_n & ~clk_fatal_ref``.

Repair
------

The repair flow of mb_mbist (mb_mbist_flow) drives one redundancy
analyzer per March lane and the loader of the solution file. Both run on
``clk`` with the internal warm reset, and the solution file itself is on
the power-on reset.

Each lane's analyzer (mb_mbist_bira) takes the lane's registered group
fail event and is ended by the lane's memory release, which comes nine
cycles after the last group event of that memory.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Signal
     - Width
     - Meaning
   * - ``clr_i``
     - 1
     - One cycle, empties the analyzer. Pulsed with every lane start
   * - ``en_i``
     - 1
     - Analysis on, high through the analysis passes
   * - ``avail_i``
     - 4
     - Spare slots ``{col1, col0, row1, row0}`` available for the lane's
       current memory, all ones but in the retry
   * - ``evt_valid_i``, ``evt_addr_i``, ``evt_bits_i``
     - 1, 12, 64
     - The lane's fail event, at most one per cycle, with no stall
   * - ``end_i``
     - 1
     - One cycle, the memory has ended and its last fail has arrived.
       Also empties the analyzer
   * - ``res_valid_o``
     - 1
     - One cycle, a fixed latency of at most three cycles after ``end_i``
   * - ``res_state_o``, ``res_word_o``, ``res_count_o``
     - 2, 42, 3
     - ``MB_REP_NONE``, ``MB_REP_REPAIRED`` or ``MB_REP_UNREP``, the
       repair word and the number of spares it uses, valid with
       ``res_valid_o``

The solution file, the loader and window 10 sit in mb_mbist_rep, which
mb_mbist instantiates. Its register bus is that of window 10.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Signal
     - Width
     - Meaning
   * - ``en_o``
     - 1
     - ``CTRL.EN``, sampled at the start of a run
   * - ``flow_busy_i``
     - 1
     - Level, a repair flow or a repair load is running
   * - ``flow_repaired_i``
     - 1
     - One cycle at the end of a flow that repaired at least one memory.
       Sets ``STATUS.REPAIRED``
   * - ``sol_wr_i``, ``sol_mem_i``, ``sol_state_i``, ``sol_word_i``
     - 1, 4, 2, 42
     - Writes one entry of the file, at most one per cycle
   * - ``sol_state_o``, ``sol_word_o``
     - 2*NMEM, 42*NMEM
     - The whole file
   * - ``load_i``
     - 1
     - One cycle, starts a load. Only while no load runs, and the file is
       not written until the load ends
   * - ``load_abort_i``
     - 1
     - Level, stops a running load with no update
   * - ``load_busy_o``
     - 1
     - High from the cycle after ``load_i`` up to and including the
       ``load_done_o`` cycle
   * - ``load_done_o``
     - 1
     - One cycle, the end of every load, including a stopped one
   * - ``load_ok_o``, ``load_fault_o``, ``load_mem_o``
     - 1, 1, 4
     - Valid with ``load_done_o``: the macros were updated, or the echo
       mismatched at the bit of memory ``load_mem_o``
   * - ``irq_o``
     - 1
     - ``STATUS.REPAIRED`` and ``CTRL.IRQ_EN``. mb_top ORs it into the
       register interrupt that mb_flt registers into ``irq_o``

The flow raises the hold input of every collar from the cycle before
``load_i`` until ``load_busy_o`` falls, so functional ready is low from
the ``load_i`` cycle to the cycle after the load ends.
