Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had no
part in it and saw only the requirements and the plan. A second review of
the plan added six cases later. Each row below is a failing case that held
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
     - Before the acknowledge has been seen, an exit only withdraws
       ``iso_req_o``. A late acknowledge still gets the full exit with
       reset, and ``iso_req_o`` is not raised again while the acknowledge
       is high.
     - ``lbist_late_ack``; the logic unit testbench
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
