Clock monitor (window 4)
------------------------

The clock monitor counts each monitored clock against the 16 MHz reference
oscillator ``clk_ref``. Every monitored clock ``mclk_i[k]`` drives nothing
but its own 16-bit Gray counter. The core, which runs on ``clk_ref``,
synchronizes each Gray value with two flops, converts it to binary and
takes the difference over a programmed window of ``clk_ref`` cycles. The
registers below live in the ``clk`` domain and reach the core through a
load handshake. Start, abort, done and result cross between the two
domains by toggle request and acknowledge, as do the fault events and the
status that software reads back.

Because the core needs neither ``clk`` nor the register bus to run, it
keeps checking, raises ``fallback_req_o`` and sets the ``clk_ref`` fatal
flop while ``clk`` is stopped. Anything bound for the ``clk`` side waits in
its handshake and is delivered once ``clk`` runs again (from the
oscillator, through the chip's clock mux).

All cycle counts in this section are ``clk_ref`` cycles unless stated
otherwise. ``NCLK`` is 4 in the large build and 2 in the small build.

Registers
~~~~~~~~~

Offsets are bytes inside window 4. Registers of clocks that the build does
not have read as zero and ignore writes. Fields not listed read as zero.
Every read-write register is reset by the warm reset.

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 68

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - CTRL
     - RW
     - Global settings, see below
   * - 0x004
     - STATUS
     - RO
     - Summary, see below
   * - 0x008
     - RESULT
     - RO
     - Last engine result word ``{status, unit, code, item}`` in [22:0],
       reset 0
   * - 0x020 + 0x20·k
     - CFG\ *k*
     - RW
     - Clock *k* enable, PLL flag and parent
   * - 0x024 + 0x20·k
     - EXPECT\ *k*
     - RW
     - Clock *k* expected count per window
   * - 0x028 + 0x20·k
     - BAND\ *k*
     - RW
     - Clock *k* fail and drift bands
   * - 0x02C + 0x20·k
     - TIMEOUT\ *k*
     - RW
     - Clock *k* ready and lock timeouts
   * - 0x030 + 0x20·k
     - STATE\ *k*
     - RO
     - Clock *k* check state, failure code and last count

CTRL
^^^^

.. list-table::
   :header-rows: 1
   :widths: 12 14 12 62

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [11:0]
     - WINDOW
     - 128
     - Window length in ``clk_ref`` cycles, 16 to 4095
   * - [21:16]
     - LOSS
     - 32
     - Loss limit, 4 to 56 quiet cycles
   * - [25:24]
     - SOURCE
     - 0
     - Monitored clock that feeds ``clk``
   * - [31]
     - HOLD
     - 0
     - Stage register changes in the core without committing them

STATUS
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - [0]
     - BUSY
     - A CLK stage run is in progress (the engine's ``busy``)
   * - [1]
     - LOADING
     - A register change has not yet been acknowledged by the core, a
       write held until the end of a stage run included. After a reset of
       either side it reads 1 until every register sent again has been
       acknowledged
   * - [2]
     - FALLBACK
     - Copy of ``fallback_req_o``
   * - [3]
     - FATAL
     - Copy of the ``clk_ref`` fatal flop
   * - [11:8]
     - PASSED
     - One bit per clock in state MON
   * - [15:12]
     - FAILED
     - One bit per clock in state FAIL
   * - [19:16]
     - DRIFT
     - One bit per clock whose last window was outside its drift band

Bits [3:2] and [19:8] are copies sent by the core, so they lag the core by
the status latency given under *Crossings*.

Per-clock registers
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 62

   * - Register
     - Bits
     - Field
     - Meaning
   * - CFG\ *k*
     - [0]
     - EN
     - Clock is checked and monitored
   * -
     - [1]
     - PLL
     - Clock comes from a PLL and has a lock input
   * -
     - [2]
     - PEN
     - Clock has a parent
   * -
     - [5:4]
     - PARENT
     - Parent clock number, used when PEN is set
   * - EXPECT\ *k*
     - [14:0]
     - EXP
     - Expected count per window
   * - BAND\ *k*
     - [11:0]
     - FAIL
     - Fail band, counts either side of EXP
   * -
     - [27:16]
     - DRIFT
     - Drift band, counts either side of EXP
   * - TIMEOUT\ *k*
     - [11:0]
     - READY
     - Ready timeout in ``clk_ref`` cycles
   * -
     - [27:16]
     - LOCK
     - Lock timeout in ``clk_ref`` cycles, PLL clocks only
   * - STATE\ *k*
     - [2:0]
     - STATE
     - 0 OFF, 1 WAIT, 2 CHECK, 3 MON, 4 FAIL, 5 SKIP
   * -
     - [3]
     - DRIFT
     - Last window outside the drift band
   * -
     - [15:8]
     - CODE
     - ``MB_CODE_CLK_*`` of the clock's last failure, 0 if none
   * -
     - [31:16]
     - COUNT
     - Count of the last window

Reset values of the per-clock registers describe the reference clock plan.
Clock 0 is the system PLL that feeds ``clk`` at 96 MHz. The small build
has clocks 0 and 1 only.

.. list-table::
   :header-rows: 1
   :widths: 10 16 12 10 10 10 12 12

   * - Clock
     - Rate
     - CFG
     - EXP
     - FAIL
     - DRIFT
     - READY
     - LOCK
   * - 0
     - 96 MHz PLL
     - 0x03
     - 768
     - 38
     - 15
     - 1536
     - 1024
   * - 1
     - 48 MHz from clock 0
     - 0x05
     - 384
     - 19
     - 7
     - 512
     - 0
   * - 2
     - 200 MHz PLL from clock 0
     - 0x07
     - 1600
     - 80
     - 32
     - 1536
     - 1024
   * - 3
     - 40 MHz crystal
     - 0x01
     - 320
     - 16
     - 6
     - 2048
     - 0

Counting
~~~~~~~~

The window timer is free-running. It counts 0 to WINDOW−1, and the cycle
in which it holds WINDOW−1 is a boundary. At each boundary the core takes
the binary value of every synchronized Gray counter. The count of a window
is that value minus the one taken at the previous boundary, modulo 65536,
so it is the number of ``mclk_i[k]`` rising edges in WINDOW cycles with a
quantization of ±1 and a further ±1 from the synchronizer. The expected
count of a clock at frequency *f* is *f* / 16 MHz × WINDOW. A clock that
runs more than 65536 / WINDOW times faster than ``clk_ref`` aliases, so
the window must be chosen to keep counts well below that.

The band check of a window is made two cycles after its boundary (the
evaluation cycle). With ``d = |count − EXP|``:

- ``d ≤ FAIL`` is in band.
- ``d > FAIL`` is out of the fail band.
- ``d > DRIFT`` and ``d ≤ FAIL`` is out of the drift band only, which is a
  drift alarm and never a failure.

Loss of clock is detected on the synchronized Gray value. A quiet counter
is cleared in every cycle in which that value differs from its value in
the cycle before and counts up otherwise. A clock in MON fails with
``MB_CODE_CLK_LOSS`` in the cycle in which the quiet counter reaches LOSS.
A running clock must therefore make its Gray value change at least once
every LOSS − 2 cycles (at LOSS = 32, any clock above 0.6 MHz).

Clock states
~~~~~~~~~~~~

Each clock has its own state, which software reads in STATE\ *k*.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - State
     - Meaning
   * - OFF
     - Not checked and not monitored
   * - WAIT
     - In a stage run, waiting for its parent to reach MON
   * - CHECK
     - In a stage run, lock and ready checks running
   * - MON
     - Passed, and monitored continuously
   * - FAIL
     - Failed. This is the cause of the fatal fault
   * - SKIP
     - Not checked in the last stage run because its parent failed

Stage run
~~~~~~~~~

The CLK stage is started by mb_seq through the engine handshake. The mode
word carries only the owner. When the core takes the start it spends one
cycle checking the configuration (cycle S), and the run proper begins in
cycle S+1. Every enabled clock that is not in MON then goes to CHECK, or
to WAIT if PEN is set. A clock already in MON stays in MON, and its
monitoring is not disturbed. A clock in FAIL or SKIP is checked again.

A clock in WAIT enters CHECK one cycle after its parent enters MON, and
enters SKIP one cycle after its parent enters FAIL or SKIP. The cycle in
which a clock enters CHECK has age 0, and the age counts up by one per
cycle after that.

Lock check (PLL set):

- The lock is seen when the synchronized ``mclk_lock_i[k]`` is high in a
  cycle of age 0 to LOCK. The lock input passes two synchronizer flops, so
  it is seen two or three cycles after it rises at the port.
- If it is low in every cycle up to and including the cycle of age LOCK,
  the clock fails with ``MB_CODE_CLK_LOCK_TO`` at the end of that cycle. A
  lock seen in the cycle of age LOCK passes, and one seen in the cycle of
  age LOCK+1 is too late.
- The lock input is ignored after the lock check. Loss of lock in MON shows
  up in the count.

Ready check:

- A window qualifies if its opening boundary (the boundary just before its
  first cycle) falls in a cycle in which the clock is in CHECK and, for a
  PLL clock, the lock was already seen in an earlier cycle.
- The clock passes at the evaluation of the first qualified window that is
  in band and whose closing boundary has age READY or less. It then enters
  MON in the next cycle. Out-of-band windows during CHECK are not failures.
- If no such window has passed by the evaluation cycle of age READY+2, the
  clock fails with ``MB_CODE_CLK_READY_TO`` at the end of that cycle.
- Both timeouts run from age 0. A PLL clock therefore needs READY to exceed
  the lock time plus two windows, and READY must be at least 2·WINDOW+1 for
  any clock to pass.

If a lock timeout and a ready timeout fall in the same cycle, the lock code
is reported. A clock that passes with a count outside its drift band also
raises a drift alarm.

The run ends in the first cycle in which no clock is in WAIT or CHECK. Its
result is:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Outcome
     - Result
   * - No clock failed during the run
     - PASS, unit ``MB_UNIT_CLK``, code 0, item 0
   * - A clock failed during the run (in CHECK or in MON)
     - DEGRADED, unit ``MB_UNIT_CLK``, code and clock number of the first
       failure (lowest clock number if several fail in one cycle)
   * - Configuration error
     - FAIL, ``MB_CODE_CLK_CFG``, item as below
   * - Watchdog
     - FAIL, ``MB_CODE_WDOG``, item is the lowest clock still in WAIT or
       CHECK
   * - Abort
     - ABORTED, code 0, item 0

Configuration errors are checked in cycle S. The item is 0xFF for a global
error and the clock number otherwise:

- WINDOW below 16, or LOSS outside 4 to 56 (item 0xFF).
- SOURCE names a clock the build does not have, or a disabled clock
  (item 0xFF).
- An enabled clock whose parent is itself, does not exist, is disabled, or
  lies on a parent loop (item is that clock).

A configuration error also raises the ``MB_SRC_CLK_CFG`` event. Clock
states are not changed by it.

The stage watchdog counts ``clk_ref`` cycles inside the core, because
``clk`` changes frequency during the stage when the fallback drops. The
limit comes from mb_seq (``clk_wdog_limit_i``, taken with the start). The
counter holds 0 in cycle S+1. The run fails with the watchdog code in the
cycle in which the counter equals the limit, unless it ends in that same
cycle. The limit must exceed, along the longest parent chain, the sum of
each clock's ``max(READY + 3, LOCK + 1)`` plus one cycle per chain step.
With the reset values the longest chain (clock 0, then clock 2) ends by
cycle S+3080, well inside the reset limit of 8,192.

On a watchdog expiry or an abort, every clock in WAIT or CHECK returns to
OFF. Clocks in MON are not touched. A lock or ready timeout that falls in
the watchdog's cycle does not fail its clock. The clock returns to OFF
with the others and raises no event.

Continuous monitoring
~~~~~~~~~~~~~~~~~~~~~

A clock is monitored from the cycle it enters MON, whether or not the rest
of the stage has finished, and for as long as it stays enabled. In MON:

- An evaluation out of the fail band is a failure with
  ``MB_CODE_CLK_BAND``.
- Reaching the loss limit is a failure with ``MB_CODE_CLK_LOSS``. It takes
  priority over a band failure in the same cycle.
- An evaluation out of the drift band only sets the clock's DRIFT level and
  raises a drift event when DRIFT rises. DRIFT falls at the next evaluation
  inside the drift band.

A failed clock stays in FAIL until a later stage run checks it again, the
clock is disabled, or the core is reset. Writing EN to 0 sends the clock to
OFF at the commit of that write.

A stopped clock enters FAIL at the (LOSS + 4)th rising edge of ``clk_ref``
after its last rising edge at the latest, with ``MB_CODE_CLK_LOSS``, or
earlier with ``MB_CODE_CLK_BAND`` when the evaluation of the window that
the stop cut is out of the fail band. ``clk_fatal_ref_o`` and
``fallback_req_o`` change at the edge after the one that enters FAIL, at
the latest the (LOSS + 5)th. One more edge is added when the first
synchronizer flop resolves late. At LOSS = 56 the flag is therefore set
at most 61 or 62 edges after the clock stopped, within the limit of 64.

Fallback request
~~~~~~~~~~~~~~~~

``fallback_req_o`` comes from a ``clk_ref`` flop and is high after reset.
It is low only while the clock named by SOURCE is in MON and that clock has
not failed since the last reset of the core. It drops one cycle after the
source clock enters MON, which happens as soon as its own check passes and
not at the end of the stage. It rises one cycle after the source clock
enters FAIL, and from then on it stays high until the core is reset by a
warm or power-on reset, even if a later stage passes the clock again.
Disabling the source clock also raises it, but not for good.

Fatal flop and fault events
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``clk_fatal_ref_o`` is a ``clk_ref`` flop reset only by the power-on
reset. It is set one cycle after any clock enters FAIL, which is within
two cycles of the detection. It is cleared when a ``flt_clk_clr_i`` pulse,
carried across by toggle, reaches the core while no clock is in FAIL. A
clear that arrives while a clock is in FAIL is dropped. A set in the same
cycle as a clear wins. Clear requests that arrive while one is still in
flight are merged into one.

mb_clk drives three fault sources, all registered in the ``clk`` domain:

.. list-table::
   :header-rows: 1
   :widths: 22 14 30 34

   * - Source
     - Class
     - Event
     - Cause level
   * - ``MB_SRC_CLK``
     - fatal
     - A clock enters FAIL. Code is the failure code, item the clock
     - Any clock in FAIL
   * - ``MB_SRC_CLK_DRIFT``
     - non-fatal
     - DRIFT of a clock rises. Code ``MB_CODE_CLK_DRIFT``, item the clock
     - Any clock with DRIFT set
   * - ``MB_SRC_CLK_CFG``
     - non-fatal
     - Configuration error at a stage start. Code ``MB_CODE_CLK_CFG``
     - The event cycle only

The core keeps one pending flag per clock for failures and for drift, and
one for configuration errors. It sends one event at a time, failures
first, then configuration, then drift, lowest clock first. A pending flag
is cleared only when its event has been acknowledged, so an event that was
in flight when either domain was reset is sent again. Drift events of one
clock that occur while its previous one is still pending are merged. The
cause levels are synchronized copies of core levels, ORed with the event
so that they are high in the event cycle.

Crossings
~~~~~~~~~

Each crossing is a toggle request with a data word held by the sender, two
synchronizer flops and an edge detector at the receiver, and a toggle
acknowledge sent back the same way. A sender starts a new transfer only
after the previous acknowledge has arrived, and it is ready for one
whenever no request is outstanding, from the end of its reset on. An
acknowledge edge that arrives while no request is outstanding, such as one
left by a synchronizer after a reset, is ignored. In the table, *n*\ R and *n*\ C
mean *n* rising edges of ``clk_ref`` and ``clk``, and each figure can be one
edge longer when a synchronizer flop resolves late.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - Latency
   * - Start
     - ``start_i`` is taken at the end of its cycle and sent one ``clk``
       edge later, or once no register change waits or is in flight (see
       *Register load*). Cycle S begins at the 4th R edge after that send
   * - Abort
     - ``abort_i`` high while busy is sent at the next ``clk`` edge at which
       the command path is free. The core ends the run at the 4th R edge
       after that send. If the start has not been sent yet, the ``clk`` side
       drops it and answers with ABORTED itself, one ``clk`` edge later
   * - Done and result
     - The core queues the result at the end of the run's last cycle and
       sends it one R edge later. ``done_o`` is high in the cycle after the
       4th C edge following that send
   * - Register load
     - See *Register load*
   * - Fault events
     - The core sends an event at the 2nd R edge after the clock enters FAIL
       (or DRIFT rises), when no other event is in flight, and ``flt_evt_o``
       rises at the 4th C edge after that send
   * - Status read-back
     - The core sends one clock's state at a time, round robin. A change
       reaches STATE\ *k* within NCLK transfers of about 3 R plus 3 C
       edges each
   * - Fatal clear
     - The clear is sent at the 2nd C edge after the ``flt_clk_clr_i`` cycle,
       and ``clk_fatal_ref_o`` falls at the 4th R edge after that send

The engine signals on the ``clk`` side keep the timing of the engine
handshake: ``busy_o`` is high from the cycle after a taken start up to and
including the ``done_o`` cycle, and ``done_o`` is one cycle long. Exactly
one ``done_o`` answers every taken start.

Register load
~~~~~~~~~~~~~

A write marks the register as changed. A write that lands during a stage
run is marked only at the end of the run, and until then the load uses the
value from before the run, CTRL.HOLD included. The ``clk`` side sends
changed registers one at a time, lowest offset first, as a word carrying the
offset, the value and a commit flag. The flag is set when no other change
is waiting and CTRL.HOLD is 0. The core stages each word as it arrives and
commits all staged words together at the first boundary at which a word
with the flag has arrived and no stage run is active. A register written
while its previous value is in flight is sent again. A write that lands
during a stage run is therefore taken after the run, and never changes the
configuration of a run in progress. A write lands during a stage run when
STATUS.BUSY reads 1 in its cycle. A write in the cycle of the taken start,
in which STATUS.BUSY still reads 0, belongs to the run.

Writes that belong together (a new WINDOW with new EXPECT values, for
example) should be made with HOLD set and finished by a write of CTRL with
HOLD clear, so that they are committed at one boundary. The window that
ends at a commit boundary is not evaluated, because it was measured with
the old settings. Loss detection is not interrupted.

Each word takes about 4 R plus 3 C edges, and the commit waits for the next
boundary, so after a write made outside a stage run the core runs with
the new value at most (changed words) × (4 R + 3 C) + WINDOW + 1 cycles
later. STATUS.LOADING is high until the last word has been acknowledged. A start waits on
the ``clk`` side until no change is waiting or in flight, and the core
holds a start that arrives with a commit pending until that commit has
been made. A stage run therefore always uses every register written before
its start. A start while HOLD is set runs with the values committed
before, because staged words without the commit flag do not hold it back.

Resets
~~~~~~

A warm reset resets the core on ``rst_ref_n`` and the ``clk`` side on
``rst_clk_n``. Clock states, the fallback request (high) and every
register return to their reset values. Only ``clk_fatal_ref_o`` and the
clear path that feeds it (on the power-on resets of both domains) are kept.
Each Gray counter takes its reset through its own reset synchronizer, so a
stopped clock keeps its counter in reset, which reads as a quiet clock.

The handshake flops of both sides are reset when either side is reset,
through a reset synchronizer in each domain, so neither side can see a
false toggle edge. A reset of one domain alone behaves as follows.

``clk`` side reset while the core runs:

- A stage run in progress is dropped by the core without a result, and
  clocks in WAIT or CHECK return to OFF. Clocks in MON, the fallback
  request and the fatal flop are not touched.
- Pending fault events stay pending in the core and are sent once the
  handshake recovers.
- After the ``clk`` side leaves reset it sends every register again, so the
  core returns to the reset configuration.

Core reset while the ``clk`` side runs:

- A stage run whose start was already sent ends on the ``clk`` side with
  ``done_o`` and ABORTED, code ``MB_CODE_ABORT_RESET``, within four ``clk``
  edges of the core reset. A start not yet sent is kept and sent after the
  core leaves reset, so ``busy_o`` stays high meanwhile.
- After the core leaves reset the ``clk`` side sends every register again,
  so the core returns to the programmed configuration.

In both cases exactly one ``done_o`` answers each start, and no start or
abort is sent twice. A fault event whose acknowledge was lost in the reset
is sent again, so mb_flt can count it twice. A register access in the
first cycle after either reset ends is taken normally.

In a warm reset both sides enter reset at the same ``clk`` edge, because
``rst_ref_n`` is synchronized from ``rst_clk_n``. A stage run in progress
gives no result during the freeze, and the core keeps monitoring up to the
internal reset. The core leaves reset two to three ``clk_ref`` cycles after
the ``clk`` side, which holds a start meanwhile as described above. A
core reset that asserts while the ``clk`` side runs happens only where
mb_clk is used without mb_top.

While a warm reset is entered or held (``frz`` high) the ``clk`` side does
not forward a fatal clear, because the clear path is retained state.
