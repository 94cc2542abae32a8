Memory repair and window 10 (mb_mbist_rep, mb_mbist_bira)
---------------------------------------------------------

Every macro has two spare rows and two spare columns. A spare row
replaces one row of the array, that is every word whose row field
(``addr >> MEM_CW``) equals the row address. A spare column replaces
one data bit in every word, the words of a spare row included. Repair is part of the memory engine: a
destructive March run with repair enabled analyzes the failures, loads
the solutions into the macros and tests the repaired memories again.
There is no separate engine and no separate POST stage.

The solutions are kept in a solution file that survives a warm reset.
Software reads it (to blow fuses) and writes it (to restore a repair from
fuses), and a keyed repair-load run loads the file into the macros
without a test.

Repair word and chain
~~~~~~~~~~~~~~~~~~~~~

The repair word of one macro is 42 bits (``MB_REP_WORD_W``):

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - [11:0]
     - ``ROW0``
     - Row replaced by spare row 0 (row number, not word address)
   * - [12]
     - ``ROW0_EN``
     - Spare row 0 in use
   * - [24:13]
     - ``ROW1``
     - Row replaced by spare row 1
   * - [25]
     - ``ROW1_EN``
     - Spare row 1 in use
   * - [32:26]
     - ``BIT0``
     - Data bit replaced by spare column 0
   * - [33]
     - ``COL0_EN``
     - Spare column 0 in use
   * - [40:34]
     - ``BIT1``
     - Data bit replaced by spare column 1
   * - [41]
     - ``COL1_EN``
     - Spare column 1 in use

The words of all macros form one serial chain of ``42 * NMEM`` bits (672
in the large build, 168 in the small). Let ``C`` be the chain, with
memory ``m`` holding ``C[42m+41:42m]``. ``rep_sdo_o`` feeds ``C[0]``, and
``rep_sdi_i`` shows ``C[42*NMEM-1]``. At every rising edge of ``clk`` with
``rep_shift_o`` high, ``C[i+1]`` takes ``C[i]`` and ``C[0]`` takes
``rep_sdo_o``. At a rising edge with ``rep_upd_o`` high, every macro
copies its part of ``C`` into the repair latches that its array uses.
``rep_shift_o`` and ``rep_upd_o`` are never high in the same cycle.

A load sends the file in the order ``C[42*NMEM-1]`` first and ``C[0]``
last, so after ``42 * NMEM`` shifts every macro holds its own word. It
then sends the same bits a second time. In the second pass the bit that
leaves the chain at each shift must equal the bit sent at the same shift
of the first pass. The loader samples ``rep_sdi_i`` at the edge of each
shift. ``rep_upd_o`` pulses once, after the last shift, only if every
bit of the second pass matched. A mismatch ends the load with no update,
so every macro keeps its last complete repair. This is a repair-chain
fault. Its item is the memory whose word the first mismatching bit was
sent for, ``NMEM - 1 - k / 42`` for shift ``k`` of the pass.

A load that is stopped, aborted or cut by a warm reset never pulses
``rep_upd_o``. The freeze stops shifting at once.

Shifting leaves the repair latches alone, so a functional access only
has to stay clear of the update. A collar whose memory is under test in
a destructive run holds ``fn_ready_o`` low through each load of the run
(see *Collar timing* in the memory-test section). Every other collar, and
every collar in a repair-load run, holds ``fn_ready_o`` low only from two
cycles before ``rep_upd_o`` through the cycle of ``rep_upd_o``. A request
taken before that window reaches its macro two cycles before the update
at the latest, and its read data is registered before the update edge,
so no functional access reaches a macro from the cycle before
``rep_upd_o`` to the cycle after it. A request that meets the window
waits and is never dropped. A load that ends without an update drops the
hold when it ends.

Load timing
~~~~~~~~~~~

The loader (mb_mbist_rep_load) takes one bit of the file per cycle
through a three-stage pipeline: a counter names the memory and bit, the
next stage registers that memory's word, and the last registers the bit
on ``rep_sdo_o`` with ``rep_shift_o``. The second pass fetches the words
from the file again. The file cannot change during a load, because a
software write is refused while ``STATUS.BUSY`` is high and the flow
must not pulse ``sol_wr_i`` while ``load_busy_o`` is high. In the second
pass the bit that leaves the chain at a shift is therefore compared with
the bit sent at the same shift, which is the one sent at that shift of
the first pass.

With ``load_i`` high in cycle 0 and ``N = 42 * NMEM``, a load with no
mismatch, abort or freeze runs as follows:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Event
     - Cycle
     - Large (``N`` = 672)
     - Small (``N`` = 168)
   * - ``load_busy_o`` rises
     - 1
     - 1
     - 1
   * - First shift (``C[N-1]`` of the file)
     - 3
     - 3
     - 3
   * - Last shift
     - ``2N + 2``
     - 1,346
     - 338
   * - ``rep_upd_o``
     - ``2N + 4``
     - 1,348
     - 340
   * - ``load_done_o`` with ``load_ok_o``
     - ``2N + 5``
     - 1,349
     - 341

``rep_shift_o`` is high in every cycle from 3 to ``2N + 2``, so there
are exactly ``2N`` shifts before the update. ``load_busy_o`` stays high
up to and including the cycle of ``load_done_o``, and ``load_i`` is
ignored while it is high.

A load ends early in these cases:

- A mismatch at a shift in cycle ``t`` ends the load with
  ``load_done_o`` and ``load_fault_o`` in cycle ``t + 2``. At most one
  more shift follows, in cycle ``t + 1``. ``load_mem_o`` names the
  memory of the first mismatching bit and ``STATUS.CHAIN_FAULT`` is set.
- ``load_abort_i`` or the freeze high in any cycle ``t`` from 1 to
  ``2N + 3`` ends the load with ``load_done_o`` in cycle ``t + 1``,
  with no update and no shift after cycle ``t``. ``load_ok_o`` is low,
  and ``load_fault_o`` is high only if a mismatch was already seen.
- A warm reset clears the loader at once, with no ``load_done_o``.

Once ``rep_upd_o`` is high the update has been sent, so an abort in that
cycle still ends with ``load_ok_o``. Every output of the loader is a
flop. A shift or update that was registered in the cycle before the
freeze rises still goes out in the first frozen cycle, as a collar
access does, and none goes out from the second frozen cycle on. The
internal reset follows the freeze by two cycles, so that last edge
completes before it.

Analysis
~~~~~~~~

Each March lane has a redundancy analyzer (mb_mbist_bira). It takes the
lane's fail events {memory, address, failing bits}, one per cycle with no
stall, beside the failure log. It holds six sub-analyzers, one for each
order of allocating two rows and two columns:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Order
     - Allocation sequence
   * - 0
     - row, row, column, column
   * - 1
     - row, column, row, column
   * - 2
     - row, column, column, row
   * - 3
     - column, row, row, column
   * - 4
     - column, row, column, row
   * - 5
     - column, column, row, row

A sub-analyzer ignores a fail word whose row it has already replaced or
whose failing bits all lie in columns it has already replaced. Otherwise
it allocates its next spares in its order until the word is covered. A
row covers the whole word. A column covers one bit, the lowest failing
bit that is not yet covered. A sub-analyzer that needs a fifth spare is
dead. Each decision is complete in the cycle of the fail, so a fail in
the next cycle sees it.

A spare slot can be marked unavailable for the retry of one memory (see
below). A sub-analyzer then skips the positions of its order that would
take that kind of spare beyond what is left, and allocates the
remaining slots of a kind in slot order.

When the lane's memory has ended and its last compare has drained, the
live sub-analyzer that uses the fewest spares is the memory's solution,
the lowest order winning a tie. A memory with no fail needs no repair,
and a memory with no live sub-analyzer is unrepairable. Because the
six orders cover every sequence of choices, a memory is reported
unrepairable only if no choice of two rows and two columns covers its
failures, and a solution uses the fewest spares.

The analyzer gives the result three cycles after the end of the memory
(``end_i``). The end may come in the same cycle as the memory's last
fail or in any later cycle, and a fail in the cycle after the end
belongs to the next memory.

Solution file
~~~~~~~~~~~~~

The file holds one repair word and one state per memory:

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - State
     - Name
     - Meaning
   * - 0
     - ``MB_REP_NONE``
     - No repair (no failure seen, or never analyzed)
   * - 1
     - ``MB_REP_REPAIRED``
     - Repaired with the spares in the word
   * - 2
     - ``MB_REP_UNREP``
     - The failures need more spares than the macro has
   * - 3
     - ``MB_REP_SPARE``
     - A repaired memory failed its retry (a spare is defective)

The file is reset by the power-on reset only. Like the result bank, it
takes no write while the freeze is high, so a warm reset cannot tear a
word.

Flow of a destructive run
~~~~~~~~~~~~~~~~~~~~~~~~~

A destructive March run (POST MEM stage or software MBIST) with
``CTRL.EN`` of window 10 set runs these steps on the memories whose
``MEM_EN`` bit is set. The steps run one after another, and a step with
no memory to work on is left out.

1. The file entries of the memories under test are set to an empty word
   and state ``MB_REP_NONE``, and the file is loaded. The analysis then
   always sees the raw array, never a stored repair.
2. The March runs on every memory under test with analysis on. At each
   memory's end its entry is written: empty and ``MB_REP_NONE`` with no
   failure, the solution and ``MB_REP_REPAIRED``, or an empty word and
   ``MB_REP_UNREP``.
3. If a memory took spares, the file is loaded and the March runs again
   on those memories only, with analysis off.
4. A memory that fails this rerun gets one retry. Its first rerun fail
   retires one spare slot: the row slot whose row holds the failing
   address if there is one, otherwise the column slot of its lowest
   failing bit if there is one, otherwise none. The entries of the
   retried memories are emptied and the file is loaded, the March runs
   on them with analysis on and the retired slot unavailable, the file is
   loaded again, and the March runs on the memories that took spares with
   analysis off.
5. A memory that fails its second rerun goes to ``MB_REP_SPARE``. Its
   entry keeps the word of the failed repair, which stays loaded.

A memory is under test when its ``MEM_EN`` bit is set, also if the power
budget then skips it. If no memory takes spares in the retry's analysis,
the second load of step 4 is left out.

Memories not under test keep their entries, and each load sends their
stored words, so their macros keep the repair they had.

While analysis is on (steps 2 and 4) and during a rerun, a miscompare is
logged in the failure log but raises no fault event. mb_mbist raises one
``MB_SRC_MEM`` event for each memory that ends in ``MB_REP_UNREP``
(``MB_CODE_MEM_UNREP``) or ``MB_REP_SPARE`` (``MB_CODE_MEM_SPARE``),
item the memory, and one for a repair-chain fault (``MB_CODE_MEM_CHAIN``).
A chain fault ends the flow at once. A flow that ends without a chain fault,
with at least one memory under test in ``MB_REP_REPAIRED``, sets
``STATUS.REPAIRED`` of window 10 in the ``done`` cycle, which raises
``irq_o`` while ``CTRL.IRQ_EN`` is set. A run aborted up to the cycle
before ``done`` does not set it. The failure log is not cleared by
a run, so it holds the miscompares of every pass in the order they came.

The result at ``done`` is the first row that applies:

.. list-table::
   :header-rows: 1
   :widths: 40 15 25 20

   * - Case
     - Status
     - Code
     - Item
   * - ``abort`` high in any cycle from the one after ``start`` to the
       one before ``done``
     - ``MB_ST_ABORTED``
     - ``MB_CODE_NONE``
     - 0
   * - Bad microcode
     - ``MB_ST_FAIL``
     - ``MB_CODE_MEM_CFG``
     - 0xFF
   * - A repair-chain fault
     - ``MB_ST_FAIL``
     - ``MB_CODE_MEM_CHAIN``
     - The memory of the first mismatching bit
   * - A memory under test in ``MB_REP_UNREP`` or ``MB_REP_SPARE`` after
       this run
     - ``MB_ST_FAIL``
     - ``MB_CODE_MEM_UNREP`` or ``MB_CODE_MEM_SPARE``, of the lowest such
       memory
     - Lowest such memory
   * - A memory heavier than the whole budget
     - ``MB_ST_FAIL``
     - ``MB_CODE_MEM_BUDGET``
     - Lowest such memory
   * - A memory repaired in this run
     - ``MB_ST_PASS``
     - ``MB_CODE_MEM_REPAIRED``
     - Number of memories under test in ``MB_REP_REPAIRED``
   * - Otherwise
     - ``MB_ST_PASS``
     - ``MB_CODE_NONE``
     - 0

With ``CTRL.EN`` clear, a destructive run loads nothing and behaves as in
the memory-test section. A transparent slice never analyzes or loads,
and a miscompare in service is reported as there.

A stop, an abort (including the supply stop of a POST) or a warm reset
ends the flow in whatever step it is. Entries already written stay in the
file.

Repair-load run
~~~~~~~~~~~~~~~

``RUN_CTRL.TARGET = 5`` (``MB_TGT_REPLOAD``) with the start key starts a
software run on the memory engine (mode bit [3]) that loads the file as
it stands, with no March. It is granted and refused like a software
MBIST run. Its result is ``MB_ST_PASS`` with ``MB_CODE_NONE``, or
``MB_ST_FAIL`` with ``MB_CODE_MEM_CHAIN`` after a chain fault, or
``MB_ST_ABORTED``.

Budget
~~~~~~

A load is two passes of ``42 * NMEM`` shifts and takes
``2 * 42 * NMEM + 5`` cycles from ``load_i`` to ``load_done_o``. The
worst flow (every memory repaired and every one retried) is four Marches
per lane and four loads, about 4 x 164 K + 4 x 1,349 = 661 K cycles. The
reset value of the MEM stage watchdog (``WDOG2``) is 786,432 cycles to
cover it.

Window 10 registers
~~~~~~~~~~~~~~~~~~~

Every register is 32 bits. Bits not listed read as zero and ignore
writes. No register returns a read error. ``STATE``, ``ROWS*`` and
``COLS*`` are the solution file and are reset by the power-on reset
only. ``CTRL`` and ``STATUS`` are reset by every reset.

A write to the solution file while ``STATUS.BUSY`` is high is ignored and
sets ``STATUS.WR_REFUSED``. A write from the flow (``sol_wr_i``) takes
priority over a software write in the same cycle, which is then ignored
and refused in the same way. While the freeze is high neither writer
changes the file, and no refusal is recorded. Entries of memories
``NMEM`` and up read as zero and ignore writes. A status bit that is set
in the same cycle as a write of one to clear it stays set.

.. list-table::
   :header-rows: 1
   :widths: 10 14 10 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``CTRL``
     - RW
     - 0x0000_0001
     - [0] ``EN``: repair in destructive runs. [1] ``IRQ_EN``: interrupt
       on ``STATUS.REPAIRED``
   * - 0x004
     - ``STATUS``
     - W1C, RO
     - 0
     - [0] ``REPAIRED`` (W1C): a flow ended with a repaired memory.
       [1] ``CHAIN_FAULT`` (W1C): a load ended with a mismatch.
       [2] ``WR_REFUSED`` (W1C): a file write was ignored.
       [8] ``BUSY`` (RO): a repair flow or a load is running
   * - 0x008
     - ``STATE``
     - RW
     - 0
     - [2m+1:2m] state of memory ``m``
   * - 0x100 + 8m
     - ``ROWS0`` to ``ROWS15``
     - RW
     - 0
     - [11:0] ``ROW0``, [12] ``ROW0_EN``, [27:16] ``ROW1``, [28]
       ``ROW1_EN`` of memory ``m``
   * - 0x104 + 8m
     - ``COLS0`` to ``COLS15``
     - RW
     - 0
     - [6:0] ``BIT0``, [7] ``COL0_EN``, [14:8] ``BIT1``, [15]
       ``COL1_EN`` of memory ``m``
