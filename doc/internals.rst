Internal interfaces
===================

Every unit is built against the three internal interfaces below and the
shared codes of ``rtl/include/mb_defs.vh``. Sizes come from
``rtl/include/mb_build.vh`` through the ``BUILD`` parameter of ``mb_top``,
and each unit takes its sizes as parameters from the top.

The port widths of the shared records (result word, status, unit, code,
item, stage, owner, mode word, run target and repair word) and the counts
of stages, engines and fault sources are macros of
``rtl/include/mb_widths.vh``. A unit includes it ahead of its module line
and declares such ports with these names, for example
``[`MB_NUM_ENG*`MB_RES_W-1:0]``. ``mb_defs.vh`` takes its own widths and
counts from the same macros, so each value is written once.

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
side effects. A JTAG access drives the bus in a cycle without an APB access
(see *JTAG crossing*), so a unit can see strobes in two consecutive
cycles. An offset a unit does not implement reads as zero without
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
conversion in flight. An abort while idle does nothing.

Each engine has a last cycle in which a rising abort still gives
``MB_ST_ABORTED``. An abort that rises later leaves the engine's own
result, so the owner must take the status of ``done`` as it comes.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Engine
     - Last cycle for ``MB_ST_ABORTED``
   * - mb_lbist
     - The cycle before ``done``, also while the exit path runs. A run
       that has already failed, or fails in the cycle the abort rises,
       keeps ``MB_ST_FAIL``
   * - mb_mbist
     - The cycle before ``done``. A failing memory found earlier still
       gives ``MB_ST_ABORTED``, and its fault event is sent when it is
       found
   * - mb_sup
     - The cycle before the last conversion of the run ends
       (``adc_done_i``). The evaluation of the rails then completes with
       the run's own result
   * - mb_crc
     - The cycle in which the last address phase of the next-to-last
       burst is accepted. An abort is taken only at the end of a burst,
       so once the last burst has started the trailer is read and
       compared, and an image of one burst always ends with its own
       result
   * - mb_clk
     - The ``clk`` cycle before the one in which the third ``clk_ref``
       rising edge ahead of the settle edge falls. The settle edge is the
       ``clk_ref`` edge at which the last clock in WAIT or CHECK leaves
       them. When that clock is the SOURCE clock, ``fallback_req_o`` falls
       at the next ``clk_ref`` edge. The abort is sent at the ``clk`` edge
       that ends its first cycle and ends the run at the 4th ``clk_ref``
       edge after that send (*Clock monitor*, Crossings). It gives
       ``MB_ST_ABORTED`` when that edge is the settle edge or an earlier
       one, because the core then sees the abort while a clock is still in
       WAIT or CHECK. A later abort leaves the core's own result, which
       crosses back to ``clk`` as usual. As in every crossing, a send
       close to a ``clk_ref`` edge can take one edge longer

An abort that rises in the ``done`` cycle leaves the own result of every
engine.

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

Clock domains and resets
------------------------

The large build has seven clock domains: ``clk``, ``clk_ref``, ``tck_i``
and one per monitored clock ``mclk_i[k]`` (two in the small build). The
monitored clocks clock only their own Gray counters in mb_clk_cnt,
``clk_ref`` clocks only the core of mb_clk, and ``tck_i`` clocks only
mb_tap. Every other flop is on ``clk``. No path
between the domains is timed, so each crossing relies on one of the
methods below.

The resets are distributed as follows:

- ``rst_ret_n`` clears every flop asynchronously. Its release is
  synchronized in each domain (``rst_ret_clk_n`` from mb_rst_ctrl,
  ``rst_ret_ref_n`` from a reset synchronizer in mb_top).
- ``rst_n`` enters only mb_rst_ctrl, through a two-flop synchronizer. The
  internal warm reset ``rst_clk_n`` is a flop of the reset controller. It
  asserts two cycles after the freeze rises and releases one cycle before
  the freeze falls, both at ``clk`` edges.
- ``rst_ref_n`` is ``rst_clk_n`` through a reset synchronizer on
  ``clk_ref``. The core therefore enters a warm reset at the ``clk`` edge
  at which the ``clk`` side does, and leaves it two to three ``clk_ref``
  cycles later.
- Each Gray counter takes ``rst_ref_n`` through a reset synchronizer on its
  own clock.

Crossings
~~~~~~~~~

A quasi-static word is one that its source holds while the destination
samples it. The last column gives the reason it cannot change then.

.. list-table::
   :header-rows: 1
   :widths: 20 20 26 34

   * - Source
     - Destination
     - Method
     - Why a quasi-static word holds
   * - ``rst_n`` pin
     - ``clk``, mb_rst_ctrl
     - mb_sync2, cleared by ``rst_ret_n``
     - Single bit
   * - ``iso_ack_i[d]`` pin
     - ``clk``, mb_lbist_iso
     - mb_sync2 per domain, cleared by ``rst_clk_n``
     - Single bit per domain
   * - ``mclk_lock_i[k]`` pin
     - ``clk_ref``, mb_clk_mon
     - mb_sync2 per clock
     - Single bit per clock
   * - Gray count, ``mclk_i[k]``
     - ``clk_ref``, mb_clk_mon
     - 16-bit mb_sync2 on a Gray-coded register
     - One bit changes per ``mclk_i[k]`` edge, so a sample is the old or
       the new count if the bus skew stays below one period of the
       monitored clock (5 ns)
   * - Command word (start with watchdog limit, abort), 25 bits
     - ``clk`` to ``clk_ref``
     - Toggle request and acknowledge (mb_clk_xing), each toggle through
       mb_sync2
     - The source loads its data register only while the acknowledge of the
       previous word is back, in the same edge as it toggles the request.
       The destination samples the word after the toggle has passed two of
       its own flops, and the source cannot load again before the
       destination's acknowledge has passed two source flops
   * - Register load word, 38 bits
     - ``clk`` to ``clk_ref``
     - As the command word
     - As the command word
   * - Fatal clear, no data
     - ``clk`` to ``clk_ref``
     - As the command word, on the power-on handshake reset
     - No data
   * - Stage result (23 bits), fault event (18 bits), status word (32 bits)
     - ``clk_ref`` to ``clk``
     - As the command word
     - As the command word
   * - Any clock failed, any clock drifting
     - ``clk_ref`` to ``clk``, mb_clk_regs
     - mb_sync2 of two flops of the core
     - Two independent levels, each a fault cause of its own
   * - Handshake reset of each side (``rst_chan_clk_n``,
       ``rst_chan_ref_n``, ``rst_rchan_clk_n``)
     - The same domain, mb_clk_regs and mb_clk_core
     - mb_sync2, because the handshake reset asserts asynchronously
     - Single bit
   * - ``rst_clk_n``
     - ``clk_ref``
     - Reset synchronizer in mb_top
     - Reset
   * - ``rst_ret_n`` pin
     - ``clk``, ``clk_ref``
     - Reset synchronizers in mb_rst_ctrl and mb_top
     - Reset
   * - ``rst_ref_n``
     - ``mclk_i[k]``
     - Reset synchronizer in mb_clk_cnt
     - Reset
   * - ``clk_fatal_ref`` (``clk_ref``) and the error flop of mb_flt
       (``clk``)
     - ``err_n_o`` pin
     - AND of the two flops at the pin
     - Either flop alone pulls the pin low. A pulse high can only come
       when the ``clk`` flop releases in the instant in which the
       ``clk_ref`` flop sets, and lasts the skew between them
   * - ``fallback_req_o`` (``clk_ref`` flop)
     - Pin, the system's clock multiplexer
     - Flop at the pin
     - Single bit
   * - ``jtag_req_tgl`` (mb_tap)
     - ``clk``, mb_tap_bridge
     - mb_sync2, cleared by ``rst_ret_clk_n``
     - Single bit
   * - ``jtag_op``, ``jtag_addr``, ``jtag_wdata``, 48 bits
     - ``tck_i`` to ``clk``, mb_tap_bridge
     - Held with the request toggle, read at the copy edge
     - The TAP loads them only at an accepted update, in the edge that
       flips the toggle, and accepts no update while an access is pending.
       The bridge reads them in the cycle after the toggle has passed two
       ``clk`` flops, and the TAP cannot load again before the
       acknowledge has passed two ``tck_i`` flops
   * - ``trst_n_i`` pin, ``jtag_unlock_i`` pin
     - ``clk``, mb_tap_bridge
     - mb_sync2 each, cleared by ``rst_ret_clk_n``
     - Single bits, levels
   * - ``jtag_ack_tgl`` (mb_tap_bridge)
     - ``tck_i``, mb_tap
     - mb_sync2
     - Single bit
   * - ``jtag_fail``, ``jtag_rdata``, 33 bits
     - ``clk`` to ``tck_i``, mb_tap
     - Held with the acknowledge toggle, read at Capture-DR
     - The bridge loads them only in the edge that flips the acknowledge,
       and only for a pending request. Capture-DR reads them only when the
       synchronized acknowledge equals the request, so no load can follow
       before the next accepted update
   * - ``rst_ret_n`` pin
     - ``tck_i``
     - Reset synchronizer in mb_tap
     - Reset

The handshake data must reach the destination within two of its cycles,
and the Gray count with less skew than 5 ns. The JTAG held fields must
reach the bridge within two ``clk`` cycles, and the acknowledge fields
mb_tap within two ``tck_i`` cycles. None of these is constrained,
because the clock groups cut every path between the domains. The buses of
mb_clk are local to it and a few cells long. The JTAG fields run between
mb_tap and mb_reg, which the layout places apart. No report of synthesis
or layout checks either.

Asynchronous sets and clears
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every asynchronous set or clear comes straight from a reset synchronizer,
with the exceptions below.

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Clear
     - Flops
     - Reason
   * - ``rst_clk_n``, the reset controller's output flop
     - Every warm-reset flop on ``clk``
     - A flop of the same clock, so it asserts and releases at ``clk``
       edges and its readers see it as a synchronous reset. It asserts
       only two cycles after the freeze.
   * - ``rst_ret_n`` pin
     - mb_rst_ctrl's state, freeze and reset flops, and its two
       synchronizers
     - The reset controller is what makes the synchronized resets. At the
       release its flops hold their reset values until the synchronized
       ``rst_n`` rises two edges later, so a release next to a clock edge
       cannot change them.
   * - ``rst_clk_n & rst_ref_n``, and ``rst_ret_clk_n & rst_ret_ref_n``
     - The four handshake reset synchronizers of mb_clk
     - Both inputs are flops, and the AND only clears reset synchronizers.
       Either input asserts the handshake reset at once. A pulse high,
       when one input releases as the other asserts, is far shorter than a
       clock period, and a reset synchronizer needs two edges with its
       clear high to release.
   * - Handshake resets (``rst_chan_*``, ``rst_rchan_*``)
     - The flops of the six mb_clk_xing crossings
     - Straight from their synchronizers. They clear the ``clk`` side
       asynchronously when the core's reset asserts, which happens only at
       the ``clk`` edge at which ``rst_clk_n`` clears the clk-side
       registers that read the crossings.
   * - ``rst_ret_ref_n``
     - ``clk_fatal_ref``
     - Straight from a reset synchronizer, but its set input reads the
       monitors' states, which the warm reset clears at a ``clk`` edge,
       not at a ``clk_ref`` edge. In a cycle in which only the failure
       decides the flop's next value (the first cycle of a failure, or a
       clear that arrives while a clock is failed), a warm reset can
       change that value between ``clk_ref`` edges and leave the flop set
       or not. A failure that is lost this way is found again by the next
       CLK stage. This one is not fixed.
   * - ``dom_rst_n_o`` pins
     - The logic domains under test
     - Flops of mb_lbist_iso on ``clk``. They reset other circuits, not
       flops of this block.

Synthesis findings
~~~~~~~~~~~~~~~~~~

Synthesis of the clock monitor alone and of both whole tops reports two
kinds of crossing hazards. ``tools/cdc_warnings.txt`` holds each report
with its row here.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Finding
     - Where
     - Reason it is left
   * - A two-input choice ahead of the first register after a crossing is
       built of gates and may pulse when its select and an arm change
       together
     - The destination data register of mb_clk_xing (the unit and both
       tops), and the core's staging registers (the core alone)
     - The select (a new toggle seen) and the crossing arm (the source
       data register) never change together, as the crossing table says.
       The other arm is the register's own output, which changes only on
       the destination clock, so the choice settles within the cycle. In
       the core alone the load inputs are ports without timing. In the
       unit they come from the load crossing's destination registers on
       ``clk_ref``.
   * - Registers of the clk-side register window (read data, busy, done,
       result, fault outputs, register words and dirty flags, engine
       handshake flags, status copies) and the synchronizers and reset
       synchronizers race with a reset or clock of another domain
     - mb_clk alone
     - In the unit alone ``rst_ref_n`` is a port that can assert while the
       clk side runs. Then the handshake reset clears the crossings under
       these registers between ``clk`` edges. In mb_top ``rst_ref_n``
       follows ``rst_clk_n``, so the crossings are cleared only together
       with these registers. The whole tops do not report it. The
       synchronizers are listed because they read the other domain by
       design.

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
     - One cycle, the cycle before ``done``, at the end of a flow that
       repaired at least one memory and was not aborted. Sets
       ``STATUS.REPAIRED``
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
   * - ``upd_hold_o``
     - 1
     - High from three cycles before ``rep_upd_o`` to the cycle before
       it. Falls in the cycle after the loader stops on an abort, the
       freeze or a registered mismatch
   * - ``irq_o``
     - 1
     - ``STATUS.REPAIRED`` and ``CTRL.IRQ_EN``. mb_top ORs it into the
       register interrupt that mb_flt registers into ``irq_o``

The flow keeps the ``MEM_EN`` mask of a destructive run and raises the
hold input of those collars from the cycle before ``load_i`` until
``load_busy_o`` falls, so their functional ready is low from the
``load_i`` cycle to the cycle after the load ends. It ORs
``upd_hold_o`` into the hold input of every collar. The collar registers
its ready, so ``upd_hold_o`` leads the window of ``fn_ready_o`` by one
cycle.

JTAG crossing
-------------

mb_tap runs on ``tck_i`` and meets the ``clk`` side through the signals
below, and through no others. The ``clk`` side synchronizes
``jtag_req_tgl``, ``trst_n_i`` and ``jtag_unlock_i`` with ``mb_sync2``,
and mb_tap synchronizes ``jtag_ack_tgl`` the same way. An access is
pending on the ``tck_i`` side while ``jtag_req_tgl`` differs from the
synchronized ``jtag_ack_tgl``. ``jtag_fail`` and ``jtag_rdata`` are read
by Capture-DR only when nothing is pending, so they are stable then.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - From
     - Width
     - Meaning
   * - ``jtag_req_tgl``
     - tck
     - 1
     - Request toggle, flips at an accepted update. Reset by the power-on
       reset only
   * - ``jtag_op``
     - tck
     - 2
     - Held ``OP`` of the accepted update (1 read, 2 write). Changes only
       at an accepted update, reset by the power-on reset only
   * - ``jtag_addr``
     - tck
     - 14
     - Held word address, the APB byte address bits [15:2]. Same rules
   * - ``jtag_wdata``
     - tck
     - 32
     - Held write data. Same rules
   * - ``jtag_ack_tgl``
     - clk
     - 1
     - Acknowledge toggle. A ``clk`` flop reset by the power-on reset only
   * - ``jtag_fail``
     - clk
     - 1
     - The acknowledged access failed. Changes only with the acknowledge
   * - ``jtag_rdata``
     - clk
     - 32
     - Read data of the acknowledged access, zero unless it was a read
       that ended ok. Changes only with the acknowledge

mb_tap takes ``rst_ret_n`` unsynchronized and releases it into ``tck_i``
through ``mb_rst_sync``. Its IDCODE comes from the ``JTAG_IDCODE``
parameter of ``mb_top``. The ports of mb_tap are the JTAG pins, that raw
reset, and the signals above with ``_o`` and ``_i`` suffixes.

TAP implementation
~~~~~~~~~~~~~~~~~~

The controller state is held in four flops with the encoding of the
example controller in IEEE 1149.1, so a waveform reads the same as the
standard's state diagram. The unit testbench compares against these
codes.

.. list-table::
   :header-rows: 1
   :widths: 30 12 30 12

   * - State
     - Code
     - State
     - Code
   * - Test-Logic-Reset
     - ``0xF``
     - Run-Test/Idle
     - ``0xC``
   * - Select-DR-Scan
     - ``0x7``
     - Select-IR-Scan
     - ``0x4``
   * - Capture-DR
     - ``0x6``
     - Capture-IR
     - ``0xE``
   * - Shift-DR
     - ``0x2``
     - Shift-IR
     - ``0xA``
   * - Exit1-DR
     - ``0x1``
     - Exit1-IR
     - ``0x9``
   * - Pause-DR
     - ``0x3``
     - Pause-IR
     - ``0xB``
   * - Exit2-DR
     - ``0x0``
     - Exit2-IR
     - ``0x8``
   * - Update-DR
     - ``0x5``
     - Update-IR
     - ``0xD``

The instruction takes IDCODE at the edge that enters Test-Logic-Reset, so
it already reads IDCODE in that state. One 49-bit shift register serves
every instruction. ``tdi_i`` enters it at bit 48 under ACCESS, at bit 31
under IDCODE and at bit 0 under BYPASS, and ``tdo_o`` always comes from
bit 0. Outside Shift-IR and Shift-DR ``tdo_o`` is low.

The shift count is 6 bits wide. Capture-DR clears it and every rising
edge in Shift-DR increments it, whatever the instruction, up to 63, where
it stops. A scan of 113 bits would otherwise wrap to 49 and be accepted.

The flops take their resets as follows. The power-on reset is
``rst_ret_n`` released through ``mb_rst_sync`` on ``tck_i``. The TAP reset
is that synchronized reset ANDed with ``trst_n_i``, which is not
synchronized at either edge, as the standard expects.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Flops
     - Reset
   * - Controller state, instruction, instruction and data shift
       registers, shift count, bad-scan flag, sticky busy, ``tdo_o`` and
       ``tdo_en_o`` (falling edge)
     - TAP reset
   * - Request toggle, held ``OP``, ``ADDR`` and ``DATA``, the two
       synchronizer flops of ``jtag_ack_tgl_i``
     - Power-on reset
   * - The two stages of ``mb_rst_sync``
     - ``rst_ret_n`` directly

The held fields load with an enable decoded from TAP-reset flops, so a
``trst_n_i`` edge close to the update edge can leave them partly loaded.
The request toggle therefore does not flip at the update edge. A commit
flop on the TAP reset is set there, and the toggle flips at the next
rising edge. A ``trst_n_i`` that falls before that edge clears the commit
flop, the update is cancelled, and the clk side never sees fields that
may be torn. The TAP counts the commit cycle as pending.

Bridge on the clk side
~~~~~~~~~~~~~~~~~~~~~~

The ``clk`` end of the crossing is mb_tap_bridge, which mb_reg
instantiates as ``u_bridge`` next to its APB slave. It holds one access at
a time and steps through five states:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Cycle
   * - Idle
     - Waits until the synchronized request toggle differs from the
       acknowledge toggle
   * - Copy
     - The cycle that ends at the copy edge. The failure rules of the copy
       edge are decided from the synchronizers, the freeze and the TAP's
       held fields, which are stable by then. A failure acknowledges here.
       Otherwise ``OP``, ``ADDR`` and ``DATA`` are copied
   * - Request
     - Asks mb_reg for the bus. mb_reg loads its bus flops from the bridge
       at the end of this cycle unless an APB transfer starts in it. In
       that case the request stays one more cycle, in which APB cannot
       start
   * - Bus
     - The bus cycle. A write acknowledges at its end, failed when the
       freeze is high. A read notes the freeze
   * - Return
     - Reads only. The read data and read error of the selected unit
       arrive and the read acknowledges at the end of the cycle

The freeze covers the whole internal warm reset, because mb_rst_ctrl
raises it two cycles before ``rst_clk_n`` falls and drops it one cycle
after ``rst_clk_n`` rises. The bridge therefore tests the freeze alone for
"the block is in a warm reset", and never reads ``rst_clk_n`` as data.

Every flop of the bridge is reset by ``rst_ret_clk_n`` only: the three
synchronizers (request toggle, ``trst_n_i``, ``jtag_unlock_i``, all reset
low), the state, the copied fields, the freeze noted in a read's bus
cycle, and the acknowledge toggle with ``jtag_fail`` and ``jtag_rdata``. So
the bridge answers every request through a warm reset. The acknowledge
flops are loaded only in the cycle that toggles the acknowledge.

mb_reg marks a bus cycle driven by the bridge with ``rb_jtag_q`` and
keeps a read-return select of its own (``jtag_rd_sel_q``) next to the APB
one, both reset by ``rst_clk_n``. The key pulses to mb_seq carry
``key_port`` (0 APB, 1 JTAG), which is ``rb_jtag_q`` of the key's bus
cycle. The access fault event and the PPROT and PSTRB checks remain on
the APB path alone.

The owner port sits in mb_seq_arb. ``sw_port_o`` is loaded with every
granted software run or self-check and feeds ``STATUS.SW_PORT``.
``post_port_o`` is loaded with every POST grant (0 strap, 1 APB key, 2
JTAG key) and is read by the result bank with ``post_begin`` one cycle
later. Both are reset by ``rst_clk_n``. The bank keeps ``RUN.PORT`` and
``PREV_RUN.PORT`` in retained flops like ``RUN.NUMBER``.
