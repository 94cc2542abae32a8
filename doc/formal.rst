Formal proofs
=============

We prove with SymbiYosys the properties of the control units that
simulation misses most easily: exclusive ownership of the engines, the
order of the stage records, the timing of the safety error, the failure
log and the order of freeze and reset. Each proof has a wrapper module in
``formal/`` that instantiates the unit, drives its inputs freely and checks
the properties, and a ``.sby`` file that lists the sources and the
engine. ``make formal`` runs every proof and fails on any proof that fails,
is undecided or does not run.

How the wrappers are built
--------------------------

The inputs of a wrapper are free in every cycle. Only what the
specification asks of the environment is built into the stimulus, never
stated as an assumption about the unit:

- ``rst_n`` stays low for at least four cycles once it falls, and the
  freeze and internal resets come from a real mb_rst_ctrl.
- A unit in reset raises no event, key request or bus access.
- An engine is busy from the cycle after its start up to its ``done``, and
  answers an abort within 1,024 cycles in ``seq_arb`` and within 6 cycles
  in ``seq_walk``. The ``release`` task of ``seq_arb`` has engines that
  may never answer, and in the simulator form of ``seq_arb`` an engine
  now and then ignores its abort for a few thousand cycles, so it hangs.
  In ``seq_walk`` an engine may also ignore its abort, and the arbiter is
  built with an abort limit of 8 cycles (``WAIT_W`` = 3) instead of
  1,024, so hangs fall inside the bound.

Each property is written twice in its wrapper. Under ``FORMAL`` it is an
immediate assertion on history flops, which is the form the proof tools
take. Otherwise the same rule is a concurrent assertion, and the wrapper
becomes a testbench with random inputs. ``make formal-sim`` runs every wrapper
that way in the simulator, 20,000 cycles for mb_rst_ctrl and 200,000 for
the others. Assertions named ``h_*`` are helpers. They hold on their own
and make the properties inductive.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 14 44 20 22

   * - Proof
     - Properties
     - Size
     - Engine and depth
   * - ``rst_ctrl``
     - The internal reset asserts only after two cycles of freeze, is
       always covered by the freeze, and is released one cycle before
       the freeze falls. It follows a fall of ``rst_n`` within 6 cycles.
     - As built
     - ``abc pdr``, unbounded
   * - ``flt``
     - ``STATUS`` reads match a model of the register rules, including the
       ignored write-one-to-clear while the cause is high. A fatal event
       sets its status bit on every cycle, also in the freeze before the
       internal reset. ``err_n_o`` is low two cycles after any fatal
       event, never rises while a fatal status bit is set or out of a
       frozen cycle, and stays low for at least ``MIN_ACT`` cycles outside
       the freeze (at least one).
     - As built, with mb_rst_ctrl
     - ``smtbmc`` with Yices, k-induction of depth 12, unbounded
   * - ``col_log``
     - ``COUNT`` and ``OVERFLOW`` match a model that places the events of a
       cycle lowest lane first. Every entry reads back as the event placed
       there, and each entry raises one fault event in log order with its
       memory number.
     - 4 lanes, 16 entries, 8-bit entries, 6-bit overflow count
     - ``abc pdr``, unbounded
   * - ``seq_arb`` (task ``owner``)
     - An owned engine never passes to another owner. An engine is
       started only while unowned and not busy, with its owner in the
       mode word. While a POST is active every owned engine belongs to
       it. A slice is granted only on an unowned engine outside a POST,
       and ``rts_gnt`` comes with its start, or for a hung engine with
       ``rts_done`` and the hang result in the next cycle. A software
       request or keyed POST is granted or refused in the next cycle, and
       a software request for a hung engine is refused as a hang.
     - As built, with a free stage walk
     - ``abc pdr``, unbounded
   * - ``seq_arb`` (task ``release``)
     - As ``owner``, with engines that never answer. No engine is started
       while busy. An owner holds an abort for at most 1,024 cycles, and
       an engine released without ``done`` is hung, keeps its abort and
       has its hang report waiting.
     - As built, with a free stage walk
     - ``abc pdr``, unbounded
   * - ``seq_walk`` (task ``bmc``)
     - Every record is the stage due next, so each stage records exactly
       once per POST and IMG never before LOGIC. ``post_end`` comes with
       the IMG record, a POST begins only after the previous one ended,
       and the IMG result enters the pending slot exactly once and before
       its record.
     - As built, whole mb_seq
     - ``smtbmc`` with Yices, bounded to 40 cycles
   * - ``seq_walk`` (task ``cover``)
     - Reaches a passing POST (12 cycles), IMG waiting for LOGIC, a
       watchdog record, a stopped POST that still ends with IMG, the
       hang record of a running stage, and a stage decided while its
       engine is still hung.
     - As built, whole mb_seq
     - ``smtbmc`` with Yices, 40 cycles
   * - ``rep``
     - mb_mbist_rep_load pulses ``rep_upd_o`` only in cycle ``2N + 4``
       after ``load_i``, after exactly ``2N`` shifts, when no echo bit of
       the second pass differed from the file bit sent at that shift and
       no abort or freeze came in the load before. Every shift sends the
       file bit due, one per cycle from cycle 3. A clean load ends with
       ``load_ok_o`` in cycle ``2N + 5``, a mismatch ends it two cycles
       later with ``load_fault_o`` and the memory of the first bad bit,
       and an abort or freeze ends it in the next cycle. Shift and update
       are never together and never in a second frozen cycle.
       ``upd_hold_o`` is high in the three cycles before every update and
       only in cycles ``2N + 1`` to ``2N + 3`` of a load. The file of
       mb_mbist_rep holds through the freeze, a load and a refused write.
     - Loader with 3 memories of 4-bit words (``N`` = 12), window and
       file as built with 2 memories
     - ``abc pdr``, unbounded
   * - ``bira``
     - Once a watched fail (an address and one of its failing bits) has
       been accepted, every live sub-analyzer of mb_mbist_bira replaces
       its row or its bit until a clear or an end empties them. A repaired
       result of a memory with the watched fail replaces its row or its
       bit. A result comes exactly three cycles after every end without a
       clear in its cycle. It is ``MB_REP_NONE`` exactly when the memory
       had no accepted fail, and ``MB_REP_UNREP`` only when every
       sub-analyzer was dead.
     - 8 rows of two 4-bit words (``AW`` = 4, ``CW`` = 1, ``DW`` = 4), the
       watched fail chosen freely
     - ``smtbmc`` with Yices, k-induction of depth 4, unbounded
   * - ``tap``
     - Acknowledges never outnumber accepted updates, and at most one
       update is waiting for its acknowledge. mb_tap_bridge takes the
       register bus only for a waiting update, at most once, with the
       operation, address and write data held by mb_tap. Every
       acknowledge follows exactly one bus cycle of its update, or is a
       failure without one.
     - mb_tap and mb_tap_bridge as built, joined as in mb_top
     - ``abc pdr`` in multiclock mode, unbounded

In ``seq_arb`` the stage walk is replaced by a free one that starts only
unowned engines while its POST is active and not frozen, aborts only its
own engines and may end at any cycle. This covers every walk that mb_seq
can make and keeps the watchdog counters out of the proof. The real walk
is in ``seq_walk``.

The ``seq_walk`` proof is bounded because the watchdogs are 24-bit
counters. A passing POST takes 12 cycles with engines that answer at
once, so 40 cycles hold about three POSTs with resets, stops and
watchdog expiries between them. A watchdog limit can be written small
through the register bus, so expiries are reached. Longer engine runs
are not covered by the bound.

In ``rep`` the loader is a second instance with its word width reduced
through a parameter, and reads a file that the wrapper changes only
while no load runs. That the real file holds is proved on mb_mbist_rep.
``rep_sdi_i``, the abort, the freeze, both resets and the register bus
are free in every cycle. The wrapper models the load from its own
counters: it expects the file bit ``C[N-1-k]`` at shift ``k`` of each
pass and counts any other echo bit in the second pass as a mismatch.
The simulation form runs two memories of 42-bit words against a chain
model that inverts one echo bit of the second pass in a third of the
loads.

In ``tap`` the two clocks are free signals and SymbiYosys runs in
multiclock mode, so the edges of ``tck`` and ``clk`` come in any order,
may coincide, and either clock may stop. ``tms_i``, ``tdi_i``,
``trst_n_i``, ``jtag_unlock_i``, the freeze, the APB start of mb_reg and
the read data and error of the register bus are free in every step. The
power-on reset is free after the first ``clk`` edge, and its release is
synchronized on each side as in mb_top. A free freeze covers every
freeze and internal reset that mb_rst_ctrl can give, and the internal
reset reaches neither unit. The wrapper counts accepted updates (flips of
the request toggle) and acknowledges modulo 4 from the power-on reset,
and bus cycles since the last acknowledge. A failure after a bus cycle
(a frozen bus cycle or a read error) is allowed. On copies of the RTL
the proof failed for a bridge that takes the bus again after a read
error and for a TAP that accepts an update while one is waiting.
The simulation form drives whole scans of reads and writes, with some
scans cut short, too long or with ``CLEAR``, and some random walks of
TMS. Its clock ratio changes during the run, ``clk`` stops now and then,
and test and power-on resets also fall while an update is waiting.

In ``bira`` a fail word has at least one failing bit, and the available
slots are held from the first accepted fail of a memory up to its end,
as the analyzer's interface asks. Clears, ends, resets and the slots
between memories are free. The helpers tie the wrapper's copy of the
input stage to the unit. That a solution uses the fewest spares is not
proved here. The unit testbench (``dv/unit/bira``) checks it on the
product geometry and on 72-bit words against a search over every choice
of rows and columns.

Results
-------

These are the results of ``make formal`` on the current RTL, which takes
about four minutes in all on a machine shared with other jobs.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Run
     - Result
     - Time
   * - ``rst_ctrl``
     - Pass
     - 2 s
   * - ``flt``
     - Pass
     - 1 s
   * - ``col_log``
     - Pass
     - 30 s
   * - ``seq_arb`` ``owner``
     - Pass
     - 8 s
   * - ``seq_arb`` ``release``
     - Pass
     - 8 s
   * - ``seq_walk`` ``bmc``
     - Pass, 40 cycles
     - 138 s
   * - ``seq_walk`` ``cover``
     - All six reached
     - 24 s
   * - ``rep``
     - Pass
     - 23 s
   * - ``bira``
     - Pass
     - 25 s
   * - ``tap``
     - Pass
     - 34 s

``make formal-sim`` passes for every wrapper in about five seconds.
The ``seq_arb`` and ``seq_walk`` simulations fail unless engines hung in
the run (99 hangs and 13 hang records with seed 1), and the ``flt``
simulation fails unless fatal events fell in the freeze (14 with seed 1),
so that their properties cannot hold only vacuously.
The ``rep`` simulation fails unless it saw at least 20 updates, 20 chain
faults, 5 cut loads and 5 refused file writes (612, 323, 81 and 5,432
with seed 1).
The ``bira`` simulation fails unless it saw repaired results of memories
with the watched fail and unrepairable results (1,079 and 2,080 with
seed 1).
The ``tap`` simulation fails unless it saw at least 250 accepted
updates, 150 ok answers, 90 failures at the copy edge, 9 failures after
a bus cycle, and 5 test resets and 3 power-on resets with an update
waiting (800, 494, 276, 27, 16 and 10 with seed 1).

Limits
------

- A hang report is proved to be waiting, not to reach mb_flt within a
  bound. It waits only behind stage watchdog events and other hang
  reports, one cycle each.
- A slice request waits while its engine is owned, as specified, so the
  proofs bound the answer to software requests and keyed POSTs only.
- The proofs run on single units. Ownership between mb_rts and the
  engines, and the engines' own answers to an abort, are not proved.
- mb_col_log is proved with narrow entries. The placement and counting
  logic does not depend on the entry width, but the full 87-bit entry is
  not in the proof.
- The order of the events of one cycle in the failure log is not stated
  in the specification. The proof takes the lowest lane first, as the
  log does.
- The repair loader is proved with 4-bit words. Its 42-bit form is the
  same RTL, and runs in the simulation form of ``rep``, in the unit
  testbench and under the bound checker.
- The redundancy analyzer is proved with 4-bit words and 3-bit rows.
  The order logic and the slot rules do not depend on these widths, but
  the input stage that finds the lowest failing bits is only simulated
  at 64 and 72 bits.
- The ``tap`` proof bounds how often an update is answered and how
  many bus cycles it takes, not how long the answer takes. With a free
  APB start the bridge may wait for the bus forever. The latency and the
  bus slot are checked in simulation by the bound checker of the bridge
  and the top-level JTAG tests, as are the rules that fail an access at
  its copy edge.
- The proofs work on clock cycles. That no retained flop sees an edge of
  ``rst_n`` follows from the internal reset being a ``clk`` flop with the
  power-on reset as its only asynchronous input, which the proof does not
  check.
