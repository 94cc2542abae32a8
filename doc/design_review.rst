Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had no
part in it and saw only the requirements and the plan. A second review of
the plan added six cases later, and a third review read the landed RTL
and its known issues. Each row below is a failing case that held
for the plan, the fix that is now in the specification, and the test that
covers it. Test names are those of ``dv/tests/list.txt``, run by
``make test``. Proofs run by ``make formal``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR1
     - A warm reset lands while a transparent word is dirty, and the
       functional master accesses the macro in the first cycle after the
       reset. The access was dropped and a collision fault raised.
     - High
     - The functional port is valid/ready. Ready stays low while the test
       owns the macro or a restore is pending, also after a warm reset, so
       a request waits and is never dropped. There is no collision fault.
     - ``mem_warm_transparent`` (warm reset at every operation of the transparent element, functional access in the first cycle after it); the memory unit testbench
   * - DR2
     - A slice is preempted mid-segment, a software LBIST run uses the same
       lane between windows, and the slice resumes from the software run's
       state and miscompares. The reverse breaks a software continue.
     - High
     - Software LBIST, MBIST and POST starts are refused with BUSY while the
       scheduler is enabled. Each lane's resume state carries its owner. A
       continue by another owner is a config error, and a scheduler item
       whose lane software used restarts its segment.
     - ``lbist_dr2``, ``rts_dr2``
   * - DR3
     - IMG fails its CRC while its record waits for LOGIC. A supply failure
       then records IMG as ABORTED, or a warm reset loses the result and
       the bank still shows the previous POST's PASS.
     - High
     - IMG's finished result goes to a retained pending slot, and its
       failure to the fault collector and the first-failure record at
       once. A finished stage keeps its result on abort. POST start marks
       every record NOT RUN and bumps a retained run number.
     - ``post_img_supply``, ``post_img_warm``
   * - DR4
     - Fault insertion is armed, a window opens before the run key, and the
       slice takes the inserted fault and fails fatally while the software
       run then compares clean.
     - High
     - Fault insertion is a mode bit of a keyed software run or self-check
       and applies to that run's compares only.
     - ``lbist_dr4``
   * - DR5
     - A diagnostic run on a domain pair compares both lanes against one
       golden entry per interval, so one lane always miscompares, and 16
       intervals of two lanes need 32 entries.
     - Medium
     - A diagnostic run takes exactly one domain and at most 16 intervals,
       otherwise it is a config error at start.
     - ``lbist_diag``
   * - DR6
     - Service slices with low-power shift are compared against goldens
       made for normal shift, and POST cannot afford low-power shift.
     - High
     - Separate POST and service segment masks (defaults {0,1} and {2,3}).
       A segment's goldens match its own records' shift mode, and the POST
       program uses normal shift.
     - ``lbist_dr6``
   * - DR7
     - A software key start and a slice start for the same engine arrive in
       the same cycle, and both owners start it.
     - High
     - One run arbiter takes POST, software and slice requests in one
       registered decision, priority POST, software, slice. The software
       loser gets BUSY.
     - ``rts_dr7``; the arbiter proof ``seq_arb`` (``make formal``)
   * - DR8
     - A keyed POST re-run starts SUP and CLK while continuous monitoring
       uses the ADC and the clock counters, so the start is refused or two
       clients drive the ADC.
     - High
     - Monitoring is a background client inside mb_sup and mb_clk. A stage
       start suspends it at a conversion or window boundary and resumes it
       afterwards, and busy covers stage runs only.
     - ``sup_keyed_post``
   * - DR9
     - A monitored clock fails and the fault crosses a synchronizer into
       ``clk``, so ``err_n_o`` is late, and never asserts if the failing
       clock feeds ``clk``.
     - High
     - mb_clk keeps a ``clk_ref``-domain fatal flop that is ANDed into
       ``err_n_o``, cleared by a synchronized write-one-to-clear.
     - ``clk_dr9``
   * - DR10
     - The CLK stage watchdog counts ``clk``, which runs six times faster
       once the fallback drops, so a slow PLL lock within its own timeout
       trips it.
     - High
     - The CLK stage watchdog counts ``clk_ref`` inside mb_clk and is sized
       above the timeouts along the parent chain plus the windows.
     - ``clk_dr10``
   * - DR11
     - One-cycle start and done pulses cross between ``clk`` and
       ``clk_ref``, so a start is missed or a done is seen six times.
     - High
     - Start, abort, done and result of mb_clk cross by toggle request and
       acknowledge with edge detection.
     - ``clk_dr11``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R2-1
     - A warm reset during an LBIST slice resets the isolation outputs, so
       the domain leaves isolation with scan data in its flops and without
       a reset.
     - High
     - The per-domain isolated flag, ``iso_req_o`` and ``clamp_o`` are on
       the power-on reset. After a warm reset the normal exit path, with
       its domain reset, runs for every flagged domain before any run can
       start.
     - ``lbist_warm_slice``; the logic unit testbench
   * - R2-2
     - The common exit path resets a domain in functional use that never
       acknowledged isolation.
     - Medium
     - A domain is under test from the rise of its clamps. Before that, an
       exit only withdraws ``iso_req_o`` and waits for the acknowledge to
       fall. No domain reset is given, also for a late acknowledge, and
       ``iso_req_o`` is not raised again while the acknowledge is high.
       (The first fix gave a late acknowledge the full exit with reset; see
       R3-2.)
     - ``lbist_late_ack``, ``rts_preempt_iso``; the isolation-order
       checker; the logic unit testbench
   * - R2-3
     - A warm reset clears the fatal status and ``err_n_o`` without a
       write-one-to-clear.
     - High
     - Fatal status bits, the ``err_n_o`` flop, its minimum-active timer
       and the ``clk_ref`` fatal flop are on the power-on reset. Writes
       into them are blocked by the freeze before the warm reset asserts.
     - ``flt_err``, ``clk_warm``; the fault-collector proof ``flt``
   * - R2-4
     - A warm reset asserts next to the clock edge while a transparent
       complement write is in the collar's request register, so the macro
       may write another word.
     - High
     - A warm reset first raises a synchronized freeze that blocks every
       macro access, and the internal reset asserts two cycles later. The
       dirty flag clears only after the macro has taken the restore write.
     - ``mem_warm_transparent``; the reset-controller proof ``rst_ctrl``
   * - R2-5
     - The clock feeding ``clk`` is not monitored between its own pass and
       the end of the CLK stage.
     - High
     - Continuous monitoring of each clock starts inside the ``clk_ref``
       core as soon as that clock passes its check.
     - ``clk_source_gap``
   * - R2-6
     - The automatic POST after a warm reset erases or mixes the records
       just recovered.
     - High
     - Recovery completes before any POST may start, and the new POST
       moves the recovered set into a second retained set.
     - ``bank_warm``

Review of the landed design
---------------------------

The third review read the landed RTL against the specification and the
known-issues list. Each functional case was first written as a top-level
test that failed on the landed design.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R3-1
     - The gaps between intervals and at a segment end depend on the
       highest domain of the run, and a continue from the shadow starts its
       first load shift 7 cycles early (5 in the small build), cutting the
       scan-enable settling.
     - Medium
     - The pattern source serves a request's domains in their order within
       the run, and a resume goes through it like a reseed.
     - ``lbist_timeline`` (both builds)
   * - R3-2
     - A request withdrawn before its acknowledge gets the exit's domain
       reset when the acknowledge comes late, after the domain has gone
       back into service.
     - High
     - As R2-2. Every fall of ``clamp_o`` follows a domain reset inside
       the clamps, and no reset reaches a domain that was never clamped.
     - ``lbist_late_ack``, ``rts_preempt_iso``; the isolation-order
       checker; the logic unit testbench
   * - R3-3
     - An engine ignores its abort. The run arbiter releases it after
       1,024 cycles and a later key, slice or POST starts it while its busy
       is still high.
     - High
     - A free engine is unowned with busy low. At the abort limit the
       owner gets a hang result and a fatal ``MB_CODE_ENG_HUNG`` (watchdog
       source, item = engine) is raised. Later requests are refused, or
       recorded as failed with that code, until busy falls.
     - ``hung_lbist``, ``hung_crc``; the arbiter proof ``seq_arb``
       (no start while busy) and the stage-walk proof ``seq_walk``
   * - R3-4
     - Windows shorter than one logic interval plus the isolation
       handshake preempt every slice of a domain. The rotation stays on
       that domain, so no memory is tested again.
     - High
     - The rotation moves on after every slice, preempted or not. A
       preempted item resumes at its next interval or word on its next
       turn, and a domain that never finishes is reported by its
       period-miss fault.
     - ``rts_short_windows``, ``rts_rotation``
   * - R3-5
     - In service a dead ADC channel times out on every pass, but the
       supply cause is high for one cycle, so a write-one-to-clear between
       passes releases ``err_n_o`` with the rail unmeasured. A stage
       timeout behaves the same.
     - High
     - A timeout marks the rail out. Only a later measurement that finds
       it inside (less the hysteresis in monitoring) drops the cause.
     - ``sup_cause_timeout``, ``sup_cause_window``, ``sup_adc_timeout``
   * - R3-6
     - A fatal event in the two frozen cycles between a warm reset's freeze
       and the internal reset is not recorded, and ``err_n_o`` can rise
       across the reset.
     - High
     - Fatal status bits and the error flop take events on every cycle up
       to the internal reset. Clears, the minimum-active timer and the
       release wait for the freeze to fall.
     - ``frozen_fatal``; the fault-collector proof ``flt``
   * - R3-7
     - A zero seed locks the pattern generator at zero, so the run shifts
       constant stimulus and then fails fatally on its signature.
     - Medium
     - A run that would load a zero seed for any of its segments ends at
       start, before isolation, with ``MB_CODE_LB_CFG_SEED`` (non-fatal,
       item = domain).
     - ``lbist_seed_post``, ``lbist_seed_sw``, ``lbist_seed_slice``; the
       logic unit testbench
   * - R3-8
     - The logic and March engines are single modules of about 880 and
       810 lines, past the house limit of about 600 lines of logic.
     - Low
     - Each is split along its natural boundaries: run control,
       configuration check and scan timeline for the logic engine, run
       control, register window and lane dispatch for the March engine.
     - Every logic and memory test; ``make unit``

Cases from the release tests
----------------------------

The specification-driven tests written for the release (registers, fault
sources, the result bank, run modes per owner and the scheduler's rules)
found the cases below. Each test failed on the design before its fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - V-1
     - A logic slice is withdrawn while its domain's acknowledge is high
       but not yet seen. With the acknowledge held for 200 cycles,
       ``rts_busy_o`` stays high for 211 cycles, and 8 of 45 withdrawals
       miss the 64-cycle release.
     - High
     - A domain that was never clamped counts as released once its
       request is low. A per-domain flag holds off any new request to it,
       from a run of any owner, until its acknowledge falls or the
       isolation timeout runs out. The engine's abort bound counts every
       cycle.
     - ``rts_held_ack``, ``flt_iso_no_hang``, the logic unit testbench's
       held-acknowledge cases
   * - V-2
     - A stage failure reported in the frozen cycles before the internal
       warm reset loads ``FIRST``, but the bank drops the stage record, so
       after the recovery ``FIRST`` names MEM while its record reads
       ABORTED.
     - Medium
     - While frozen, the bank also writes a failing stage record (IMG's
       into the pending slot), and the recovery leaves it.
     - ``frozen_record``
   * - V-3
     - An engine released at the 1,024-cycle abort limit reads free in
       ``OWNER``, and no register shows that its ``busy`` is still high.
     - Low
     - ``STATUS.HUNG`` of the sequencer window shows a hung March, logic
       or image engine until its ``busy`` falls.
     - ``hung_lbist``, ``hung_crc``
   * - V-4
     - A write of ``0x04000000`` to ``RECORD0`` of the logic window reads
       back ``0x04000000``. Every record stored bits [31:26], which the
       table leaves unused.
     - Low
     - The record memory is 26 bits wide, and bits [31:26] read as zero.
     - ``regs_reset``, ``regs_walk``
   * - V-5
     - The window is seen closed in the cycle in which a slice request
       rises (open for exactly four cycles). The arbiter granted the
       request and started the engine, and the slice was aborted at once.
       ``rts_busy_o`` rose two cycles after the close and fell four cycles
       later, and the slice counted as a preempted turn.
     - Low
     - A request that waits for its grant is withdrawn in the cycle in
       which the window is seen closed, so no slice starts after the
       close. A withdrawn request is neither a turn nor a preemption.
     - ``rts_close_cycle``, and the scheduler checker's grant property
   * - V-6
     - A stop key lands after the logic engine's last interval, while its
       exit path runs (or in the cycle of the last commit). The run
       reported PASS, where the logic engine's section says that an
       abort reports ABORTED.
     - Medium
     - The result taken at ``done`` is ABORTED for an abort seen up to the
       cycle before ``done``, unless the run has already failed. The
       exit path is not shortened. The Engine handshake gives each
       engine's last cycle for ABORTED.
     - ``lbist_exit_stop``

Review of the crossings
-----------------------

We went through every clock-domain crossing and every asynchronous set or
clear that does not come straight from a reset synchronizer
(``doc/internals.rst``). X-1 below was a real hazard, and the others
have their reasons in that table. X-2 was found later, when mutant M28
of the mutant table showed that a spurious acknowledge lost a fault
event.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - X-1
     - A warm reset asserts the ``clk_ref`` reset as soon as ``rst_n``
       falls, which clears the clock monitor's handshake between ``clk``
       edges while its clk-side registers keep running through the
       freeze. A word in flight then changes their inputs next to a
       ``clk`` edge, so a stage result, a fault event for mb_flt or a
       status copy can be taken torn or metastable. A stage run also ends
       ABORTED inside the freeze, and ``fallback_req_o`` rises before the
       internal reset.
     - High
     - The ``clk_ref`` reset synchronizer takes the internal warm reset
       instead of ``rst_n``. Core and handshake enter reset at the ``clk``
       edge at which the clk-side registers do, and the core keeps
       monitoring through the freeze.
     - ``clk_warm_order`` (both builds), ``clk_warm``; the reset-order
       assertion of the clock monitor checker
   * - X-2
     - The handshake of the clock monitor is reset while the core has a
       loss event in flight (a reset of the ``clk`` side alone), and the
       acknowledge synchronizer of the event crossing leaves reset at 1
       instead of 0 (mutant M28). The core takes the level as an
       acknowledge, clears the event's pending flag, and the event never
       reaches mb_flt.
     - Medium
     - Each crossing keeps a flag for its outstanding request and passes an
       acknowledge edge only while the flag is set, so an edge with no
       request outstanding is ignored. The crossing checker asserts that
       every acknowledge has a request outstanding and that a crossing
       with none is ready.
     - ``clk_lone_reset``, ``clk_lone_sweep`` and ``clk_xing_lone_ack``
       (both builds); the acknowledge and ready assertions of the
       crossing checker

Memory repair
-------------

The rows below are the failing cases that the memory repair part of the
specification answers, each with the test that shows the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - RP1
     - Every memory of the large build has one bad cell and a defective
       first spare row. The flow needs four Marches per lane and four
       loads, about 661 K cycles, so the MEM stage runs into its
       262,144-cycle watchdog and fails.
     - High
     - The worst flow is bounded at four Marches per lane and four loads
       of ``2 * 42 * NMEM`` shifts each, and the reset value of
       ``WDOG2`` is 786,432. In the reference configuration the MEM stage
       of that flow took 661,156 cycles and the POST 2,382,527, under
       the 2,500,000-cycle budget.
     - ``post_budget_repair``
   * - RP2
     - A memory with one stuck cell is repaired, but every miscompare of
       the analysis March raised a fatal ``MB_SRC_MEM`` event, so
       ``err_n_o`` fell on a chip that works.
     - High
     - Miscompares during analysis and reruns are logged and raise no
       event. A memory that ends unrepairable or with a failed spare
       raises exactly one event, and a repaired memory passes the stage
       with ``MB_CODE_MEM_REPAIRED`` and the count.
     - ``rep_rp2``, ``rep_maps``
   * - RP3
     - A POST stores rows 10 and 20. New cells appear, and after a warm
       reset the next POST tests through the stored rows, so it sees only
       the new cells and misses the only cover of the whole map, columns
       4 and 5 with row 40.
     - High
     - The flow empties and loads the entries of the memories under test
       before the analysis, which always sees the raw array.
     - ``rep_rp3``
   * - RP4
     - The solution takes a spare row with a stuck cell. The memory is
       reported repaired and fails in service.
     - High
     - Every repaired memory is tested again through its spares. The
       first failing rerun retires the failing slot and retries once, and
       a second failure ends in ``MB_REP_SPARE`` with
       ``MB_CODE_MEM_SPARE``.
     - ``rep_rp4``, ``rep_cut_warm``, ``rep_cut_stop``
   * - RP5
     - A link of the repair chain between two macros is stuck. Every
       macro beyond it takes a wrong word, repairs the wrong cells, and
       nothing is reported.
     - High
     - A load sends the file twice and compares what comes back in the
       second pass with what was sent in the first. The update pulses
       only on a full match, so every macro keeps its last complete
       repair, and a mismatch is a chain fault with the memory of the
       first bad bit as item.
     - ``rep_rp5``, ``rep_load_run``
   * - RP6
     - A memory that the run does not test is in functional use while
       the chain loads. Every collar held its functional port through
       the whole load, so a request to it waited up to 1,349 cycles,
       although only the update pulse changes a macro's active repair.
     - Medium
     - Only the memories under test are held through a load. Every
       other collar, and every collar in a repair-load run, is held
       only in a short window around ``rep_upd_o``, long enough that a
       request taken before it has reached its macro and returned its
       data before the update.
     - ``rep_fn_load``, ``rep_fn_window``, ``rep_fn_fault``,
       ``rep_fn_flow``, ``rep_fn_post``, ``rep_fn_retry``, ``rep_fn_stop``
       and ``rep_fn_flow_stop`` (both builds), the repair unit testbench

Review of the JTAG access plan
------------------------------

The JTAG access plan was reviewed in the same way before its RTL was
written. JT5 was found while the TAP was built, by reading the reset
paths of its held fields.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - JT1
     - ``rst_n`` or ``trst_n_i`` asserts while the ``clk`` side copies a
       JTAG request. The held operation, address and data clear inside
       the setup window and a torn write lands, possibly on a retained
       register.
     - High
     - The held fields change only at an accepted update and are reset
       only by the power-on reset. The ``clk`` side copies them in the
       cycle after it sees the toggle. A request that meets the
       synchronized ``trst_n_i`` or a warm reset at its copy edge ends
       failed, and one copied before completes or fails as a whole.
     - ``jtag_reset_sweep``, ``jtag_reset_traffic``,
       ``jtag_por_pending``, ``jtag_warm_read``, ``jtag_warm_flags``, the
       proof ``tap``
   * - JT2
     - ``clk`` stops for the fallback and the debugger updates twice. The
       toggle flips back, neither operation is done, and the debugger
       captures a stale ok.
     - Medium
     - An update while the previous access is pending changes neither
       the toggle nor a field. It sets a sticky busy that only the
       ``CLEAR`` bit removes.
     - ``jtag_clk_stopped``, ``jtag_ack_race``, ``jtag_capture_race``,
       ``jtag_scan_rules``, the TAP unit testbench
   * - JT3
     - The debugger recovers with five TMS-high clocks from Shift-DR, and
       Update-DR performs a privileged write of shifted capture bits, for
       example a stop key.
     - Medium
     - Update acts only when exactly 49 bits were shifted since
       Capture-DR, and a no-operation exists. Any other count performs
       nothing and reports failed at the next capture.
     - ``jtag_bad_scan``, ``jtag_scan_rules``, ``jtag_opcodes``, the TAP
       unit testbench
   * - JT4
     - The CPU and a debugger run software tests at once and share one set
       of done, fail and refused bits, so each reads or clears the other's
       result.
     - Medium
     - One port owns software runs at a time. A keyed start from the
       other port while a software run or self-check is active is refused
       with BUSY. ``STATUS.SW_PORT`` and ``RUN.PORT`` name the port.
     - ``jtag_owner``, ``jtag_targets``, ``jtag_key_port``,
       ``jtag_owner_race``, ``jtag_sched_owner``, ``jtag_bank_race``
   * - JT5
     - ``trst_n_i`` falls just before the ``tck_i`` edge that accepts an
       update. The held fields load with an enable decoded from flops
       that ``trst_n_i`` clears, so some of them load and the toggle
       still flips, and the ``clk`` side performs a torn access.
     - High
     - The toggle flips one edge after the fields load, from a commit
       flop that ``trst_n_i`` clears, so an update that meets the test
       reset is cancelled and never reaches the ``clk`` side.
     - The TAP unit testbench (random ``trst_n_i`` against updates) and
       the TAP checker

Findings after release 1.2
--------------------------

A reading of release 1.2 against the specification found the first three
rows and the constraint gap. Looking for the same causes in every other
unit found R12-4 and R12-5. R12-7 was found by reading the logic engine
after the mend of R12-1, and R12-8 by the clock checker's assertion that
came with the mend of R12-3. Each functional row was first written as a
top-level test that failed on release 1.2.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R12-1
     - A stop key or the run timeout reaches the logic engine in the cycle
       in which it finds a zero-pattern record or an isolation timeout.
       The result mixed two outcomes, for example ABORTED with
       ``MB_CODE_LB_CFG`` and its event, or ``MB_CODE_LB_TIMEOUT`` with
       both events.
     - Medium
     - The stop and timeout branch stands aside in every cycle in which a
       failure is found, so the failure stands with its own code, item
       and single event.
     - ``lbist_fail_stop``, ``lbist_fail_timeout``
   * - R12-2
     - A repair-load run starts with bad microcode. It passed, but raised
       a ``MB_SRC_MEM_CFG`` event with ``MB_CODE_MEM_CFG``.
     - Low
     - The state machine and the event take the start check from one
       condition, which excludes a repair load.
     - ``rep_load_bad_ucode``
   * - R12-3
     - EXPECT1 is written while a CLK stage run is busy, either while the
       core holds the start for a pending commit or while earlier words
       are still loading. The run checked clock 1 against the new value and
       recorded DEGRADED with a fatal event.
     - High
     - A write in a cycle in which STATUS.BUSY reads 1 is held on the
       ``clk`` side with the run's values kept apart, and is sent and
       committed after ``done``. The clock checker asserts that every word
       sent during a run carries the value from the run's start.
     - ``clk_busy_write``, ``clk_busy_sweep``
   * - R12-4
     - A stop key lands in the last two cycles before ``done`` of a March
       with repair that repaired a memory. The run reported ABORTED but
       set ``STATUS.REPAIRED`` of window 10 and raised ``irq_o``.
     - Low
     - ``STATUS.REPAIRED`` is set as the result is taken, from the same
       abort condition as the result.
     - ``rep_repaired_stop``
   * - R12-5
     - A POST stop meets the clock monitor's watchdog result while it
       crosses back from ``clk_ref``. The CLK stage recorded FAIL with
       ``MB_CODE_WDOG`` but raised no ``MB_SRC_WDOG`` event, so
       ``err_n_o`` stayed high.
     - High
     - The watchdog event follows the stage record, so every FAIL record
       with ``MB_CODE_WDOG`` raises it.
     - ``post_clk_wdog_stop``
   * - R12-6
     - The synthesis constraints named the ``clk`` ports by hand and left
       out the repair chain (``rep_sdi_i``, ``rep_shift_o``, ``rep_sdo_o``,
       ``rep_upd_o``), and timed ``err_n_o`` on ``clk_ref`` only, although
       it also leaves the mb_flt error flop on ``clk``.
     - Medium
     - The port lists are every port less the clocks, the asynchronous
       ports and the ports of ``clk_ref`` and ``tck_i``, and ``err_n_o``
       has the delays of both clocks.
     - ``make synth`` (no port without delays)
   * - R12-7
     - A logic POST of the large build whose ``TIMEOUT`` runs out in the
       commit that ends the first pair, or while that pair exits. In the
       commit the timeout was lost, so the stage passed and the second
       pair ran with no timeout. During the exit the count stood still,
       so the second pair was isolated and the run failed R + 4 cycles
       after ``start`` + ``TIMEOUT`` + 2. The stage watchdog still bounds
       the run.
     - Medium
     - The commit that ends the first pair no longer counts as the end of
       the run, and the count goes on while the first pair exits. Running
       out there fails the run with ``MB_CODE_LB_TIMEOUT`` and keeps the
       second pair from being isolated.
     - ``lbist_post_timeout_pair``
   * - R12-8
     - A CLK stage start waits while the clock monitor's handshake is in
       reset (power-on, warm reset, or a reset of the core alone). It was
       sent in the cycle in which the handshake came up, before every
       register was sent again, so the words went out during the run. After
       a reset of the core alone the run used the reset configuration.
       STATUS.LOADING read 0 up to that cycle.
     - Medium
     - A start also waits out the cycle in which the handshake comes up,
       at the end of which every register is marked to be sent again.
       STATUS.LOADING reads 1 from the reset until those words are
       acknowledged.
     - ``clk_reset_start``, ``clk_warm_start``, ``clk_lone_reset_start``
