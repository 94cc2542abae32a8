Coverage
========

We measure two kinds of coverage. Line and branch coverage of the RTL
comes from the regression in Verilator, and the test plan's cover points
are counted in the same runs. Fault coverage of the reference circuit
tells how well the logic self-test's patterns test a real datapath.

Line and branch coverage of the RTL
-----------------------------------

``make coverage`` builds the testbenches in Verilator with line and
branch coverage, runs the whole regression list of both builds and the
unit runs of ``make unit``, merges the results and checks them. It fails
when any run fails that is not a known failure, when lines or branches of
``rtl/`` are below 90 %, when an exclusion matches nothing, or when a
cover point of the test plan was never hit.

How we build and run
~~~~~~~~~~~~~~~~~~~~

The unit testbenches (``tb_lbist`` and ``tb_mbist``) get one model per
build. ``tb_top`` gets one model per build and group of tests, because
Verilator needs over 20 GB for the whole test library in one model, most
of it in its scheduling stage. The groups are ``core`` (the control-path,
supply, image and coverage tests), ``mem_clk``, ``lbist_post`` and
``sched`` (the engine-owner and scheduler-rule tests), named by their
dispatch files in ``COV_GROUPS``. Each group peaks at about
7.5 GB. A model is shared by all runs of its group and build. The test is
chosen by ``+TEST`` and the scan chains by ``+CHAIN_LEN`` and
``+PLAIN_CHAINS``, so no run needs a model of its own.

- Verilation and the C++ compile are separate make steps under one make
  with ``nproc`` job slots, so the builds' models are built side by side
  and their compile jobs share the slots. The groups of one build are
  verilated one after the other to bound the memory.
- Verilator splits its output into files of about 4,000 statements.
  Each test is a fork branch of the dispatch, which Verilator turns into a
  function of its own, so no single function dominates the compile.
- Verilator's search for duplicate logic in its gate stage is off
  (``-fno-dedup``). On the logic tests alone it took 945 s of a 1,139 s
  verilation and merged nothing. Without it that verilation takes 47 s.
- The C++ is compiled at ``-O1`` (``COV_OPT``), which measured fastest
  overall (see below).
- Runs go ``nproc`` at a time, the longest first by the times of the
  previous run. Each starts from a random state
  (``--x-initial unique`` with ``+verilator+rand+reset+2``), seeded by
  the seed of its list line.
- The testbench's own code carries no counters
  (``dv/coverage/coverage.vlt``). The checkers keep their cover
  properties.

A line counts once however many instances or blocks cover it, and a
branch is one arm of an ``if``, ``case`` or ``?:``, with the instances of
a module folded together. Coverage data of a failed run is dropped.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one exclusion per line, in the form
``FILE:LINE[-LAST] KIND REASON`` with ``KIND`` one of ``line``,
``branch`` or ``any``. Each names logic that no test can reach, with the
reason. Where a figure is short we add tests, not exclusions.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are covergroups in
``dv/coverage/tb_cover.sv``, bound into ``mb_top``. The report lists every
bin by name with its hit count, read from the coverage data. The cover
properties of the checkers are listed too, and one that is never hit is
named but does not fail the run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Covergroup
     - Bins
   * - ``cg_w1c``
     - A W1C of a fault status bit in the event cycle and one, two and
       three cycles after
   * - ``cg_reset_in_transfer``
     - Warm and power-on reset in an APB write and in an APB read
   * - ``cg_stop_key``
     - Stop key values 0x0 to 0x9 and 0xB to 0xF on ``RUN_CTRL``
   * - ``cg_refusal``
     - Refused start of POST, LBIST, MBIST and the self-check
   * - ``cg_pending_at_recovery``
     - IMG result in the pending slot at a warm reset
   * - ``cg_first_failure``
     - ``FIRST`` naming IMG
   * - ``cg_bank_clear_in_post``
     - Bank clear while a POST runs
   * - ``cg_bank_clear_in_freeze``
     - Bank clear dropped in the freeze, and held off across the reset
   * - ``cg_access_count``
     - Access fault count saturated at 255
   * - ``cg_strap_post``
     - Strap POST after a recovery

Figures
~~~~~~~

All times below were taken on the 8-core build machine while it was
shared with seven other users (load average 20 to 31), so wall times are
three to nine times the CPU times. CPU times compare better.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Step
     - Wall
     - CPU
     - Peak memory
   * - Old flow: one model of the large build, gate stage with its
       search for duplicates, ``-O0``
     - over 61 min, stopped in verilation
     - over 19 min
     - 1.1 GB
   * - Logic tests alone, verilation with the search for duplicates
     - 1,141 s
     - 210 s
     - 2.7 GB
   * - Logic tests alone, verilation without it
     - 47 s
     - 35 s
     - 2.7 GB
   * - Whole library in one model, verilation without it
     - stopped at 19 GB and growing
     -
     - over 19 GB
   * - ``tb_top-core.b1``, verilation
     - 205 s
     -
     - 7.5 GB
   * - ``tb_top-lbist_post.b1``, verilation
     - 176 s
     - 64 s
     - 4.5 GB
   * - ``tb_top-core.b1``, C++ compile (205 files, 32 MB)
     - 753 s
     - 985 s
     -
   * - ``tb_top-mem_clk.b1``, C++ compile
     - 259 s
     - 955 s
     -

We compared optimization levels on ``tb_mbist`` of the small build
(``COV_OPT``). ``-O1`` is the fastest overall for a single run, and the
margin grows with every further run of the same model. On one 650 kB file
of ``tb_top`` the compile took 12 s of CPU at ``-O0`` and 22 s at
``-O1``, so a ``tb_top`` model costs roughly ten CPU minutes more at
``-O1`` and gains it back within a few of its runs.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Level
     - Compile, CPU
     - Run, CPU
     - Sum
   * - ``-O0``
     - 65 s
     - 27.0 s
     - 92 s
   * - ``-O1``
     - 80 s
     - 4.2 s
     - 84 s
   * - ``-O2``
     - 101 s
     - 4.1 s
     - 105 s

Results so far
~~~~~~~~~~~~~~

The figures below are intermediate. They cover the passing top-level runs
of the small build (``tb_top``, build 1, all three groups), the ``core``
and ``mem_clk`` groups of the large build, the unit runs of ``tb_mbist``
in both builds and of ``tb_lbist`` in the small build, all started from
zeros (``COV_RAND_RESET=0``). The large build's ``lbist_post`` model and
its ``tb_lbist`` model could not be compiled in the time the shared
machine gave.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Data
     - Lines
     - Branches
     - Test-plan bins hit
   * - Build 0 (``core``, ``mem_clk``, ``tb_mbist``)
     - 1,566/1,712, 91.5 %
     - 1,165/1,280, 91.0 %
     -
   * - Build 1
     - 1,478/1,613, 91.6 %
     - 1,085/1,177, 92.2 %
     -
   * - Merged
     - 1,618/1,712, 94.5 %
     - 1,220/1,280, 95.3 %
     - 37/38

The one bin never hit in these runs was ``cg_w1c.cp_gap.same_cycle``, a
W1C in the cycle of the event itself. Neither the covergroup nor
``flt_w1c`` was off by one cycle. The test's first sweep step writes the
clear in the cycle of the first BUSY event of the run, and both
simulators show the W1C strobe and the event at the same edge, where the
register keeps the bit as ``doc/regs_flt.rst`` requires. The covergroup
skipped every W1C of a source that had no earlier event, this one
included. It now counts a W1C in the event cycle without an earlier
event, and ``flt_w1c`` hits the bin. The largest regions still missed
are the rail sorter ``mb_sup_sort16`` (29.7 % of lines in both builds),
the pattern-source tables of ``mb_pm`` (67.2 %, its golden read-back
paths), the diagnostic and continue paths of ``mb_lbist`` and a few
branches of the scheduler ``mb_rts`` (88.3 % of branches).

From a random initial state (``COV_RAND_RESET=2``) three checkers used
to fire at the first clock edges on some seeds:
``err_in_power_on_reset`` of ``mb_top_chk``, ``a_no_check_outside_run``
of ``mb_clk_chk`` and ``a_dirty_clears_on_restore`` of ``mb_col_chk``.
Verilator sees no falling edge on a reset that starts low, so a flop
with an asynchronous reset kept its random value until its first clock
edge, which a level-sensitive reset in silicon would not allow. We fixed
this in the testbench and the checkers, not in the RTL:

- ``tb_top`` declares ``rst_n`` and ``rst_ret_n`` with an initial value
  of 1, so their drop to 0 at time 0 is a falling edge in both
  simulators. The four-state simulator's logs of ``smoke``, ``xstart``,
  ``reset_*`` and ``bank_*`` are unchanged by it.
- A reset derived from these two can still start low with no falling
  edge. This happens at the output of a synchronizer whose flops start at
  0, and at the AND of both resets that feeds the ``clk_ref``
  synchronizer. The flops behind such a reset keep their random values
  until the first clock edge in reset, so two checkers now start only once
  their reset has been seen low, as the Gray-counter checks do. The
  power-on check of ``err_n_o`` starts one ``clk`` edge after the
  synchronized retention reset was low, and the ``clk_ref`` checks of
  ``mb_clk_chk`` (among them ``a_fallback_low_only_mon``, which fired on
  the same edge once the others were gone) start once the synchronized
  reference reset was low. In the four-state simulator both flags are set
  by the falling edge at time 0.
- ``a_dirty_clears_on_restore`` needed no change of its own, because the
  synchronizer of its reset is driven by ``rst_ret_n`` directly.

With both changes no checker fires in seeds 1 to 6 of ``smoke`` and
``xstart`` on the ``core`` model of build 1 started from random values.

When the figures above were taken, four tests that pass in the
four-state simulator failed in Verilator, so their data is not counted.
Each came from the testbench, and each now passes in both simulators:

- ``rts_supply`` read word 0 of a filled memory as zero. Verilator runs
  every ``always @(var)`` block once at time zero, so the macro-command
  handler answered a request that was never made and the first command of
  the fill was lost. A handler now serves only an outstanding request.
- ``rts_rotation`` stopped on ``DIDNOTCONVERGE``. A random fill made 4,096
  zero-delay request and answer round trips in one time step, and Verilator
  counts each towards its convergence limit. A fill is now loaded in one
  command.
- ``mem_warm_march`` compared memory words with a scoreboard that marked
  unknown words with X, which Verilator holds as one arbitrary value. The
  scoreboard now keeps a mask of its known bits, and reads check exactly
  those bits.
- ``lbist_late_ack`` forced the acknowledge net and released it, and
  Verilator kept the forced value until the responder next assigned it.
  The responder now ORs a forced setting of its own into its port.

In the small build the 26 runs of ``core`` took 298 s on 8 jobs (856 s
in sum), the 22 runs of ``mem_clk`` 579 s (3,414 s in sum) and the 21
runs of ``lbist_post`` 610 s (2,544 s in sum, the longest ``lbist_post``
on 200-flop chains at 604 s). The 35 runs of ``core`` in the large build
took 90 s (311 s in sum) once the machine was quieter, when
``tb_top-mem_clk.b0`` verilated in 136 s and compiled in 293 s. Each
compile ends on one large file of static initialization that takes
several minutes alone at ``-O1``.

Fault coverage of the reference circuit
---------------------------------------

The reference circuit under test is a scan-wrapped 32-bit multiply-accumulate
and CRC-32 datapath (``mb_cut_mac_crc``) with 216 scan flops. Operand and
control inputs enter through wrapper cells, and the result port leaves through
an output register, so every input is set and every output is seen through the
chains. In test mode the operand cells rotate on a capture pulse instead of
loading the functional inputs, so the second pulse of a launch-on-capture pair
launches transitions into the multiplier. ``mb_cut_domain`` stitches the
datapath into the first chains of a domain and fills the remaining positions
with shift flops that hold while scan-enable is low.

How we measure
~~~~~~~~~~~~~~

We synthesize ``mb_cut_mac_crc`` with Yosys to two-input gates, multiplexers
and flops, and load the netlist into kyupy. The chains are traced on the
netlist by one shift with random contents, so the model does not depend on
flop names.

- The fault list holds stuck-at-0 and stuck-at-1 on every gate output and
  every fanout branch, uncollapsed (25,898 faults). The shift flops of the
  padding are not in the netlist. A fault on them breaks the chain and shows
  in every signature.
- The patterns are the chain loads of the two POST segments of domain 0 with
  the reset tables and 200-flop chains, as the logic self-test model computes
  them from the PRPG and the phase shifter: 4,096 patterns. Segment 1 applies
  its 2,048 patterns with launch-on-capture.
- A stuck-at fault is detected when the captured flop values differ from the
  good circuit in at least one flop, with the fault present in every capture
  pulse of the record. The reset tables mask no chain, so every flop reaches
  the MISR. Aliasing in the MISR is not counted.
- Faults that no capture detects get one shift cycle with scan-enable high
  over 256 of the loads. This finds faults on the scan-in legs of the scan
  multiplexers, on scan-enable and on the scan-out ports.
- Transition faults (slow-to-rise and slow-to-fall on the same lines) are
  simulated on the launch-on-capture patterns of segment 1. The first pulse
  launches and the second captures, and a fault is detected when the second
  capture differs from the good circuit.
- A fault counts as a functional-port fault when its line is driven from
  primary inputs alone or reaches no flop and no scan-out port. Test mode
  holds these lines or cannot see them, so the test coverage leaves them out.

The figures are printed by ``python3 dv/model/fault_coverage.py``, which takes
about five minutes on one core. ``--patterns N`` runs a shorter check.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Fault model
     - Patterns
     - Faults
     - Detected
     - Coverage
     - Port faults
     - Test coverage
   * - Stuck-at
     - 4,096
     - 25,898
     - 25,261
     - 97.54 %
     - 637
     - 100.00 %
   * - Transition, launch on capture
     - 2,048
     - 25,898
     - 23,586
     - 91.07 %
     - 1,300
     - 95.89 %

The stuck-at coverage meets the 90 % target. Every stuck-at fault left
undetected sits on the functional ports, so no random-pattern resistant fault
remains inside the datapath. We have not sorted the 1,012 transition faults
left inside it.

Limits
~~~~~~

- The figures come from the Yosys netlist of the datapath, not from the
  standard-cell netlist of the block.
- The shift-path check uses a single shift cycle, and the MISR and X-masks
  are not part of the fault simulation.
