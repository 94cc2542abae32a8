Coverage
========

We measure two kinds of coverage. Line and branch coverage of the RTL
comes from the regression in Verilator, and the test plan's cover points
are counted in the same runs. Fault coverage of the reference circuit
tells how well the logic self-test's patterns test a real datapath.

Line and branch coverage of the RTL
-----------------------------------

The test and unit runs of ``make check`` are the coverage runs. Each
runs once in Verilator with line and branch coverage and gives its own
verdict. ``make coverage`` merges the data of the runs that passed and
checks it, and when it is run alone it makes those runs first. It fails
when any run fails that is not a known failure, when lines or branches
of ``rtl/`` are below 90 %, when an exclusion matches nothing, or when a
cover point of the test plan was never hit.

How we build and run
~~~~~~~~~~~~~~~~~~~~

Every testbench (``tb_top``, ``tb_lbist``, ``tb_mbist``, ``tb_bira`` and ``tb_rep``) gets one
model per build, shared by all of its runs. The test is chosen by
``+TEST`` and the scan chains by ``+CHAIN_LEN`` and ``+PLAIN_CHAINS``,
so no run needs a model of its own. ``make test``, ``make unit`` and
``make coverage`` share the models of one build folder.

- Models are verilated in parallel, and the C++ compiles of all models
  share the job slots of the one make of ``make check``.
  ``COV_LOCK`` can name a lock file that other builds on the same machine
  take for their verilations too.
- A model is verilated again only when a source or its Verilator command
  changes, and compiled again only when the compiler options change. The
  command and the options are kept in stamp files beside the model.
- Verilator splits its output into files of about 4,000 statements.
  Each test is a fork branch of the dispatch, which Verilator turns into a
  function of its own, so no single function dominates the compile.
- Verilator's search for duplicate logic in its gate stage is off
  (``-fno-dedup``). On the logic tests alone it took 945 s of a 1,139 s
  verilation and merged nothing.
- The C++ is compiled at ``-O1`` (``COV_OPT``), which measured fastest
  overall (see below). The ``__Slow`` files hold code that runs once at
  start-up, and they are compiled at ``-O0`` (``COV_OPT_SLOW``).
  ``COV_OPT_<model>`` sets the level of one model, and ``tb_lbist.b0`` is
  compiled at ``-O0``.
- Runs go ``JOBS`` at a time, the longest first by the CPU times in
  ``dv/tests/run_times.txt``. Each starts from a random state
  (``--x-initial unique`` with ``+verilator+rand+reset+2``), seeded by
  the seed of its list line.
- The testbench's own code carries no counters
  (``dv/coverage/coverage.vlt``). The checkers keep their cover
  properties.
- Every step records its wall time, CPU time and peak memory from the
  resource usage of its own process. The figures of a model's
  verilation and compile go to ``model_log/*.time`` in the coverage
  folder. Those of a run go to its result in ``results/`` of the build
  folder, and ``make check`` gathers them in ``results/times.txt``.

``COV_GROUPS`` can still split ``tb_top`` into groups of tests, each
named with the dispatch files it takes its tests from, for a machine with
little memory. The groups were needed while a model of the whole library
took over 20 GB to verilate (see below).

A line counts once however many instances or blocks cover it, and a
branch is one arm of an ``if``, ``case`` or ``?:``, with the instances of
a module folded together. Coverage data of a failed run is dropped.

Where the run time went
~~~~~~~~~~~~~~~~~~~~~~~

The long runs took 11 to 35 times as much CPU time in Verilator as in the
four-state simulator, and their cost followed the simulated time rather
than the clock cycles. ``post_full_clock`` runs most of its POST on the
16 MHz oscillator. It took 955 s of CPU for 179,081 ``clk`` cycles
(11 ms), while ``clk_pll`` and the four monitored clock sources kept
running at up to 200 MHz. Every toggle is a time step, and in every time
step Verilator evaluates its triggers and resumes the processes waiting
on them.

We sampled the stack of that run 30 times with gdb. In 25 samples it was
evaluating, queueing or resuming triggers, in three it was in the delay
queue of the clock generators, and in two it was in design logic. The
model had 1,441 trigger schedulers, and 1,417 of them came from one line
of the APB master, ``wait (completed == ticket)``. Verilator inlines
``transfer`` into each of its call sites, and a level wait on a local
variable becomes a trigger of its own at each site. The APB master now
waits on the counter (``while (completed != ticket) @(completed)``),
which gives one trigger for all sites and the same order of events in
both simulators. No test, check or counter changed.

With the change ``post_full_clock`` took 82 s of CPU instead of 955 s,
and all 186 runs of both builds took 1,070 s together. The figures of
the longest runs are in the tables below.

The same change took the scheduling stage of the verilation from most of
its time and memory to little. The ``lbist_post`` group of the large
build verilated in 29 s of CPU and 0.3 GB instead of 93 s and 6.0 GB, and
the whole library of the large build now verilates in 81 s and 0.7 GB. We
therefore build one ``tb_top`` model per build instead of three groups,
so the design and the checkers are compiled once per build.

Other suspects were checked and left alone:

- ``--x-assign unique`` costs nothing while the model runs, because the
  RTL assigns no X. ``--x-initial unique`` only sets the start state.
- The ``--timing`` coroutines of the clock generators took three
  samples of 30. They are the stimulus itself and stay.
- Coverage counters are plain increments in the evaluated code, and no
  sample fell in them.
- The rail sorter ``mb_sup_sort16`` is circular logic to Verilator
  (``UNOPTFLAT``), so its network can be settled more than once per
  step. Only one sample of 30 fell in combinational logic of any kind.

The JTAG debugger in Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The JTAG debugger was a module, and the tests call its scan tasks from
hundreds of places. Verilator copies a module task into each call site,
and these timed tasks nest several levels deep, so every JTAG test's
coroutine held many copies of them. ``jtag_clocks`` came to one function
of 65 MB of C++, and with ``jtag_targets`` and ``jtag_owner`` the
compile of a ``tb_top`` model took over an hour. Verilator refuses
``no_inline_task`` on these tasks, because they drive the port, so the
three tests ran in the four-state simulator alone for a while.

The debugger is now the class ``mb_jtag_bfm`` of the package
``mb_jtag_pkg``. Verilator compiles each method once, as a function of
its own. The class drives its pins through a virtual interface
``mb_jtag_if``, and ``tb_top`` builds it at its declaration as the handle
``jtag``, so the tests call it as before. Only the two pins that tests
touch directly are named through the handle (``jtag.pins.trst_n`` and
``jtag.pins.jtag_unlock``).

The idle clock and the check that ``tdo_o`` and ``tdo_en_o`` hold while
``tck`` is high run in the interface, not in the class. A Verilator model
resumes a process that waits inside a class method at every time step,
and in a small trial two such waits made a model about twice as slow. A
wait in the interface is a plain trigger. The unlock pin is set at its
declaration, because ``jt_begin`` unlocks the port at time 0, and an
initial block of the interface can run after it.

In the four-state simulator all 30 JTAG runs of the list give the same
log, byte for byte, with the module and with the class. The figures
below are for ``tb_top.b0`` on the shared 8-core machine, with three
jobs and a load average between 7 and 30, so the wall times say little.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - ``tb_top.b0``
     - Module, without the three tests
     - Class, with every test
   * - C++ written by Verilator
     - 253 MB in 456 files
     - 189 MB in 452 files
   * - Largest file
     - 16.5 MB (``jtag_reset_sweep``)
     - 8.2 MB (a repair test)
   * - Largest JTAG test
     - 16.5 MB (``jtag_reset_sweep``)
     - 2.4 MB (``jtag_clocks``)
   * - All JTAG tests
     - 77 MB (10 tests)
     - 10 MB (13 tests)

The largest functions are now the repair, logic and memory tests, which
call the module tasks of the APB master in the same way.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one exclusion per line, in the form
``FILE:/TEXT/[+N] KIND REASON`` with ``KIND`` one of ``line``,
``branch`` or ``any``. ``TEXT`` must appear on exactly one line of the
file, and the exclusion covers that line and the ``N`` after it, so it
moves with its code when lines above it change. The form
``FILE:LINE[-LAST]`` is read as well. Each names logic that no test can reach, with the
reason: functions that only form parameters at elaboration, and the
default arms of state registers for codes that no run enters. The report
fails on an exclusion that matches no point, and on one that covers a
point some run reached. Where a figure is short we add tests, not
exclusions.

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
   * - ``cg_jtag_tap``
     - Every TAP state, and each state with TMS low and high, from a TAP
       model on the JTAG pins
   * - ``cg_jtag_op``
     - Update of ACCESS with no operation, read, write, op 3, ``CLEAR``
       and a bad scan
   * - ``cg_jtag_status``
     - Capture of ACCESS with ok, failed and busy

Figures
~~~~~~~

We measured every step of ``make coverage`` of both builds with
six jobs on the 8-core build machine, which was shared with other
users at the time. Wall times therefore stretch with the load average, and
the CPU times compare better. The verilation of ``tb_top.b0`` and
``tb_mbist.b0`` includes a wait for the lock that another build held. The
models come from one full run, except the ``-O0`` compile of
``tb_lbist.b0``, which we measured alone on four jobs. The runs come from
the last full run, which reused those models.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 14 12

   * - Step
     - CPU
     - Wall
     - Peak memory
     - Load average
   * - Verilation, ``tb_top.b0``
     - 81 s
     - 502 s
     - 0.7 GB
     - 51
   * - Verilation, ``tb_top.b1``
     - 67 s
     - 175 s
     - 0.6 GB
     - 25
   * - Verilation, ``tb_lbist.b0``
     - 79 s
     - 298 s
     - 1.4 GB
     - 21
   * - Verilation, ``tb_lbist.b1``
     - 6 s
     - 21 s
     - 0.1 GB
     - 23
   * - Verilation, ``tb_mbist.b0``
     - 3 s
     - 129 s
     - under 0.1 GB
     - 22
   * - Verilation, ``tb_mbist.b1``
     - 2 s
     - 6 s
     - under 0.1 GB
     - 23
   * - Compile, ``tb_top.b0`` (273 files)
     - 1,794 s
     - 2,396 s
     - 0.9 GB
     - 15
   * - Compile, ``tb_top.b1``
     - 1,484 s
     - 2,232 s
     - 0.8 GB
     - 15
   * - Compile, ``tb_lbist.b0`` (153 files), ``-O1``
     - 1,463 s
     - 1,875 s
     - 0.4 GB
     - 16
   * - Compile, ``tb_lbist.b0``, ``-O0``
     - 499 s
     - 151 s
     - 0.3 GB
     - 11
   * - Compile, ``tb_lbist.b1``
     - 145 s
     - 365 s
     - 0.3 GB
     - 22
   * - Compile, ``tb_mbist.b0``
     - 104 s
     - 273 s
     - 0.3 GB
     - 16
   * - Compile, ``tb_mbist.b1``
     - 77 s
     - 181 s
     - 0.3 GB
     - 23
   * - Runs of build 0 (107, unit runs included)
     - 838 s
     -
     - 41 MB
     -
   * - Runs of build 1 (79)
     - 233 s
     -
     - 27 MB
     -
   * - All 186 runs on 6 jobs
     - 1,070 s
     - 236 s
     - 41 MB
     - 4 to 12
   * - Merge and report
     - 8 s
     - 8 s
     -
     - 6
   * - Sum of ``make coverage`` with ``tb_lbist.b0`` at ``-O0``
     - 5,419 s
     -
     -
     -

The compile takes most of the CPU time. The logic unit testbench of the
large build was as costly to compile as a whole top model (213 MB of C++
against 88 MB), while its five runs took 14 s together. At ``-O0`` its
compile takes a third of the time and its runs 160 s, which saves about
800 s of CPU, so that model alone is compiled at ``-O0``.

The longest runs, by CPU time:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - Before
     - After
     - Four-state simulator
   * - ``lbist_post``, build 0, seed 2, 200-flop chains
     - 978 s
     - 155 s
     - 53 s
   * - ``tb_lbist``, build 0, ``reset_l16``
     - 13 s at ``-O1``
     - 145 s at ``-O0``
     -
   * - ``post_full_clock``, build 0, seed 1
     - 955 s
     - 82 s
     - 28 s
   * - ``post_full_pass``, build 0, seed 1
     - 397 s
     - 40 s
     - 37 s
   * - ``lbist_post``, build 1, seed 2
     -
     - 38 s
     -

The figures of the four-state simulator include its compile of the
testbench. Every other run takes under 30 s.

We compared optimization levels on ``tb_mbist`` of the small build
(``COV_OPT``). ``-O1`` is the fastest overall for a single run, and the
margin grows with every further run of the same model. On one 650 kB file
of ``tb_top`` the compile took 12 s of CPU at ``-O0`` and 22 s at
``-O1``. A ``tb_top`` model therefore costs more to compile at ``-O1``,
and gains it back over the runs of its build.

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

Time of the check target
~~~~~~~~~~~~~~~~~~~~~~~~

``make check`` used to run its steps one after another, and every
top-level test and unit run twice, once in the four-state simulator for
its verdict and once in Verilator for its coverage. Each now runs once in
Verilator, which gives both. The reset, X-start and warm reset tests and
the unit runs also run in the four-state simulator. Every run is a job of
one parallel make (see the README), so the proofs, mutants, budget runs
and four-state runs fill the job slots while the models compile.

Three changes cut the compile of the models:

- The checks of the top testbench print through static class methods
  (``tb_print_pkg``). Verilator inlines a module task into each call, and
  the 64,000 messages inlined that way made the header of each top model
  take six minutes to precompile.
- The C++ files that hold nothing but testbench processes are compiled at
  ``COV_OPT_SLOW`` (``COV_PROCESS_SLOW``), with the design at
  ``COV_OPT``.
- The Verilator runtime objects are compiled once and copied into every
  model.

We ran ``.ci/run`` on a clean clone. Alone on the 8 cores it passed in
16 minutes, and with two jobs (``JOBS=2``) in 65 minutes. The CPU times
below are those of the eight-job run. An earlier run of 567 of these
runs took 209 minutes of CPU on a slower machine, with the same commands
and options.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Step
     - Runs
     - CPU
   * - Verilation and compile of the 12 models and the runtime
     - 13
     - 2,502 s
   * - Verilator runs of the list
     - 425
     - 3,694 s
   * - Verilator unit runs
     - 15
     - 103 s
   * - Four-state runs of the list and of the unit benches
     - 61
     - 171 s
   * - ``list``, ``lint``, ``elab`` and ``lint-tb``
     - 4
     - 336 s
   * - ``budget``, ``formal``, ``formal-sim`` and ``mutants``
     - 61
     - 363 s
   * - Coverage report
     - 1
     - 13 s
   * - Sum
     - 580
     - 7,182 s (120 min)

The compile of the two ``tb_top`` models is the longest chain, 1,018 s and
816 s of CPU with their verilation. The longest runs are ``lint-tb``
(325 s), ``rep_cut_supply`` of the large build (222 s) and
``lbist_post`` of the large build on 200-flop chains (166 s).

Results
~~~~~~~

One full ``make coverage`` of both builds, with the whole list and the
unit runs started from a random state, gave the figures below, as part of
``make check`` through ``.ci/run`` on a clean clone for release 1.1. All
319 runs passed in 710 s on 8 jobs (4,297 s of CPU), and no known failure
was listed. The longest run took 310 s.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Data
     - Lines
     - Branches
     - Test-plan bins hit
   * - Build 0
     - 2,032/2,050, 99.1 %
     - 1,471/1,499, 98.1 %
     -
   * - Build 1
     - 1,916/1,948, 98.4 %
     - 1,341/1,399, 95.9 %
     -
   * - Merged
     - 2,036/2,050, 99.3 %
     - 1,480/1,499, 98.7 %
     - 50/50

All 19 cover properties of the checkers were hit. The repair units
(``mb_mbist_bira``, ``mb_mbist_rep``, ``mb_mbist_rep_load``) are covered
whole, and the repair flow (``mb_mbist_flow``) to 94.2 % of its lines and
97.6 % of its branches. Its misses are stops that land in the cycles
between two steps. The other points still missed are single lines and
branches spread over the units. The largest is a stop in the one
reference-clock cycle after a commit at a window boundary of the clock
monitor (``mb_clk_core``, three points), which no port shows.

The default arm of the clock monitor core's run state was excluded as
unreachable until this run reached it from a random start, so the
exclusion was dropped. We have not traced which run enters the unused
code. The arm returns it to idle.

Testbench changes for Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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

Four tests that pass in the four-state simulator used to fail in
Verilator. Each came from the testbench, and each now passes in both
simulators:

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

The logic unit testbench also checked the half-chain clocks during
capture before its reset had reached the design, and stopped at 5 ns
from a random start. Its monitor now starts when the reset reaches the
design, and its runs pass in both builds.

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
