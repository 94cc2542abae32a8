Memory test and window 5 (mb_mbist, mb_col, mb_col_log)
--------------------------------------------------------

mb_mbist runs March tests on the ``NMEM`` SRAM macros. Memory ``m``
belongs to group ``m / (NMEM/NGRP)``, so the large build has four groups
of four memories and the small build one group of four. Each group has
its own lane with an address generator, a sequencer and an expected-data
pipeline. A lane issues one operation per cycle with no stall and tests
the enabled memories of its group one after another, lowest number
first. The lanes run in parallel under a power budget.

Every macro sits behind a collar (mb_col). The collar multiplexes the
functional port and the test lane onto one request register that drives
the macro, and registers the macro read data. For a test read the read
register takes the difference from the expected data carried with the
request instead. Miscompares go to a
16-entry failure log (mb_col_log) that software reads through window 5.

We start the engine only through the run arbiter (engine handshake of
*Internal interfaces*). Mode bit [2] selects the transparent element, and
mode bit [3] a repair load (*Memory repair and window 10*). The result
unit is always ``MB_UNIT_MBIST``.

Run and result
~~~~~~~~~~~~~~

A destructive run (mode bit [2] low) applies the selected microcode to
every memory whose ``MEM_EN`` bit is set. A memory takes about 10N + 20
cycles with March C-, so four memories per lane take about 164 K cycles.
A disabled memory is not touched and is not reported.

With ``CTRL.EN`` of window 10 set, which is its reset value, a
destructive run is a repair flow. The flow runs up to four such Marches,
each on a subset of the enabled memories, with the same budget and group
order, and loads the repair chain between them. Its steps and its result
are given in the repair section, whose result table then replaces the one
below.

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
   * - Bad microcode (destructive runs only, since a transparent run
       does not use it), or a bad transparent request (below)
     - ``MB_ST_FAIL``
     - ``MB_CODE_MEM_CFG``
     - 0xFF, or the memory
   * - At least one miscompare
     - ``MB_ST_FAIL``
     - ``MB_CODE_MEM_FAIL``
     - Lowest failing memory
   * - A memory heavier than the whole budget
     - ``MB_ST_FAIL``
     - ``MB_CODE_MEM_BUDGET``
     - Lowest such memory
   * - Otherwise
     - ``MB_ST_PASS``
     - ``MB_CODE_NONE``
     - 0

A configuration error found at start (bad microcode, transparent mode in
the small build, a transparent memory that does not exist or is disabled)
ends the run without touching any memory. ``done`` is then high three
cycles after the ``start`` cycle.

A memory whose weight exceeds ``BUDGET`` is skipped and left untested,
and the lane goes on with its next memory. The results of the other
memories are still reported, so a run with both a miscompare and an
overweight memory returns ``MB_CODE_MEM_FAIL``. ``FAIL_MAP`` shows both.

A repair load (mode bit [3]) loads the solution file into the macros and
touches no memory. It is never a configuration error, whatever the
microcode, and its result is given in the repair section. Mode bit [3]
of a slice is ignored.

Fault events
~~~~~~~~~~~~

mb_mbist drives two fault sources:

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Source
     - Code
     - Event
   * - ``MB_SRC_MEM`` (fatal)
     - ``MB_CODE_MEM_FAIL``
     - One event for every miscompare that enters the log, in log
       order, item the memory. Miscompares counted as overflow raise no
       event, and neither do those logged during a repair flow.
   * - ``MB_SRC_MEM`` (fatal)
     - ``MB_CODE_MEM_UNREP``, ``MB_CODE_MEM_SPARE``
     - In a repair flow, one event for each memory whose entry becomes
       ``MB_REP_UNREP`` or ``MB_REP_SPARE``, item the memory
   * - ``MB_SRC_MEM`` (fatal)
     - ``MB_CODE_MEM_CHAIN``
     - One event for a repair-chain fault, item the memory of the first
       mismatching bit
   * - ``MB_SRC_MEM_CFG``
     - ``MB_CODE_MEM_BUDGET``
     - One event for each memory skipped for its weight, item the memory
   * - ``MB_SRC_MEM_CFG``
     - ``MB_CODE_MEM_CFG``
     - One event for a configuration error at start, item as in the
       result

The cause of each source is high in its event cycles only. Events are
sent at most one per cycle per source, so a burst of miscompares reaches
mb_flt over several cycles. A repair event waits for a cycle without a
log event, and a chain fault goes before the memory events, which go in
memory order. The event of a log entry follows it by at
most four cycles plus one cycle for every earlier entry still waiting.
A log clear drops the events of entries that have not been sent yet.

Registers
~~~~~~~~~

Every register is 32 bits. Bits not listed read as zero and ignore
writes. Writes to the configuration registers (``CTRL``, ``MEM_EN``,
``BUDGET``, ``WEIGHT0``, ``WEIGHT1``, ``PAUSE``, ``TR_*`` and ``UCODE*``)
are ignored while ``STATUS.BUSY`` is high, so every run uses the values
it started with. No register returns a read error.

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
     - 0x0000_0050
     - [0] ``UCODE_SEL``: 0 built-in March C-, 1 programmed microcode.
       [1] ``ROW_FAST``: 1 steps the row field fastest.
       [3:2] ``BG``: background, 0 solid, 1 checkerboard, 2 row stripe,
       3 column stripe. [6:4] ``UCODE_LEN``: number of programmed
       elements minus one
   * - 0x004
     - ``STATUS``
     - RO
     - 0
     - [0] ``BUSY``. [1] ``LOG_FULL``: 16 entries held
   * - 0x008
     - ``RESULT``
     - RO
     - 0
     - [22:0] result word of the latest run, ``{status, unit, code, item}``
   * - 0x00C
     - ``FAIL_MAP``
     - RO
     - 0
     - [15:0] memories with a miscompare in the latest run, or after a
       repair flow the memories left in ``MB_REP_UNREP`` or
       ``MB_REP_SPARE``. [31:16] memories skipped for their weight in
       the latest run. Zero after a repair load
   * - 0x010
     - ``MEM_EN``
     - RW
     - all ones
     - [NMEM-1:0] memory ``m`` is tested when bit ``m`` is set
   * - 0x014
     - ``BUDGET``
     - RW
     - 4
     - [7:0] power budget
   * - 0x018
     - ``WEIGHT0``
     - RW
     - 0x1111_1111
     - [4m+3:4m] power weight of memory ``m``, memories 0 to 7
       (bits [31:16] read as zero in the small build, reset 0x0000_1111)
   * - 0x01C
     - ``WEIGHT1``
     - RW
     - 0x1111_1111
     - [4m-29:4m-32] power weight of memory ``m``, memories 8 to 15
       (reads as zero in the small build)
   * - 0x020
     - ``PAUSE``
     - RW
     - 0x0000_0400
     - [23:0] length of a retention pause element in cycles
   * - 0x024
     - ``TR_MEM``
     - RW
     - 0
     - [3:0] memory of a software transparent run
   * - 0x028
     - ``TR_ADDR``
     - RW
     - 0
     - [11:0] first word of a software transparent run
   * - 0x02C
     - ``TR_WORDS``
     - RW
     - 0x0000_1000
     - [12:0] number of words of a software transparent run
   * - 0x030
     - ``TR_NEXT``
     - RO
     - 0
     - [11:0] first word not yet tested after the latest transparent run
   * - 0x040 + 4e
     - ``UCODE0`` to ``UCODE7``
     - RW
     - March C-
     - Element ``e`` of the programmed microcode (below)
   * - 0x080
     - ``LOG_STAT``
     - RW
     - 0
     - [4:0] ``COUNT``: entries held, 0 to 16. [8] ``CLR``: writing one
       clears the log, reads as zero. [31:16] ``OVERFLOW``: miscompares
       lost after the log filled, saturating at 0xFFFF
   * - 0x100 + 16i
     - ``LOG_INFO[i]``
     - RO
     - \-
     - [31:28] memory, [26:24] element, [22:20] operation, [11:0] address
   * - 0x104 + 16i
     - ``LOG_BITS0[i]``
     - RO
     - \-
     - Failing bits [31:0] of entry ``i``, a one marks a bit that read
       differently from the expected value
   * - 0x108 + 16i
     - ``LOG_BITS1[i]``
     - RO
     - \-
     - Failing bits [63:32]
   * - 0x10C + 16i
     - ``LOG_BITS2[i]``
     - RO
     - \-
     - Failing bits [71:64] (zero for 64-bit macros)

Log entries ``i`` at or above ``COUNT`` hold stale data. A ``LOG_STAT``
clear takes effect in the cycle after the write's access cycle.
A miscompare whose ``LOG_STAT.COUNT`` change shows in the cycle after the
clear takes effect is kept as the first entry after the clear. One whose
change shows in the cycle in which the clear takes effect, or earlier, is
cleared.

Microcode
~~~~~~~~~

A program is a list of ``UCODE_LEN + 1`` elements. Each element register
has this format:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - [11:0]
     - Operations. Operation ``k`` sits at [2k+1:2k], with bit 2k+1 set
       for a write (clear for a read) and bit 2k set for the inverse
       background (clear for the background itself)
   * - [14:12]
     - Operation count, 1 to 6
   * - [17:16]
     - Direction: 0 ascending, 1 descending, 2 either (run ascending),
       3 retention pause of ``PAUSE`` cycles (operations ignored)

Operations of an element run at one address in order, then the address
steps. An element that is not a pause and has an operation count of 0 or
7 is a configuration error. The reset values of ``UCODE0`` to ``UCODE5``
and ``UCODE_LEN`` hold March C-, the same program as the built-in one:

.. list-table::
   :header-rows: 1
   :widths: 15 20 20 45

   * - Element
     - March C-
     - Register value
     - Notes
   * - 0
     - ⇕ (w0)
     - 0x0002_1002
     - Either order
   * - 1
     - ⇑ (r0, w1)
     - 0x0000_200C
     -
   * - 2
     - ⇑ (r1, w0)
     - 0x0000_2009
     -
   * - 3
     - ⇓ (r0, w1)
     - 0x0001_200C
     -
   * - 4
     - ⇓ (r1, w0)
     - 0x0001_2009
     -
   * - 5
     - ⇕ (r0)
     - 0x0002_1000
     - Either order
   * - 6, 7
     - unused
     - 0
     -

The failure log records the element and operation numbers of the
failing read (element 1, operation 0 for the ``r0`` of ⇑ (r0, w1)).

Addressing and backgrounds
~~~~~~~~~~~~~~~~~~~~~~~~~~

A word address is ``{row[8:0], column[2:0]}``. The lane counts a linear
index ``k`` from 0 to 4095 (or down for a descending element). With
``ROW_FAST`` clear the address is ``k`` itself, so the column field steps
fastest. With ``ROW_FAST`` set the address is ``{k[8:0], k[11:9]}``, so
the row field steps fastest. In both orders ascending starts at address
0 and ends at 4095.

The background ``B`` of a word depends on its row ``r`` and column ``c``.
Data ``0`` of an operation is ``B`` and data ``1`` is ``~B``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - ``BG``
     - ``B``
   * - 0 solid
     - All zeros
   * - 1 checkerboard
     - 0x5555_5555_5555_5555 where ``r[0] ^ c[0]`` is 0, else
       0xAAAA_AAAA_AAAA_AAAA
   * - 2 row stripe
     - All zeros where ``r[0]`` is 0, else all ones
   * - 3 column stripe
     - All zeros where ``c[0]`` is 0, else all ones

Test writes use a full write mask.

Power budget
~~~~~~~~~~~~

Each memory has a weight (``WEIGHT0``, ``WEIGHT1``). A lane that is ready
for its next memory requests it from the budget arbiter. The arbiter keeps
the registered sum of the weights of the memories that lanes hold. Each
cycle it grants at most one request, to the lowest lane whose memory
weight ``w`` meets ``sum + w <= BUDGET``. A memory with ``w > BUDGET`` is
answered with a skip instead (an ``MB_CODE_MEM_BUDGET`` event). A lane
holds its memory from the grant until 15 cycles after its last
operation, by which time every result of that memory has reached the
log. Its weight leaves the sum two cycles after the release, and a
weight of 0 takes no budget.

The sum of the weights of the memories that lanes hold never exceeds
``BUDGET``. Every macro access of a test falls inside the holding time,
so memories whose test accesses overlap in time stay within the budget
as well. With the reset weights and budget the four lanes run in
parallel, each starting within a few cycles of ``start``.

Collar timing
~~~~~~~~~~~~~

The collar places one register on the request side and one on the read
side of the macro:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Functional read accepted in cycle ``a``
   * - ``a``
     - ``fn_valid_i`` and ``fn_ready_o`` high
   * - ``a + 1``
     - ``ram_cs_o`` high with the request
   * - ``a + 2``
     - ``ram_rdata_i`` valid
   * - ``a + 3``
     - ``fn_rvalid_o`` high with ``fn_rdata_o``

A functional write is presented to the macro in cycle ``a + 1``.
Requests reach the macro in the order they are accepted. ``fn_ready_o``
is low in these cases:

* during the internal warm reset and while the freeze is high;
* while a lane holds the memory, and for two cycles after the release;
* while a transparent word is dirty, and in the cycle after the macro
  has taken its restore write;
* for a memory under test of a destructive run with repair, while the
  repair chain is loaded, from the cycle in which the load starts to the
  cycle after its end, so a request accepted just before reaches the
  macro ahead of the first shift;
* for every other memory, in the window around the update pulse of a
  load (see *Repair word and chain* in the repair section).

``fn_ready_o`` is the AND of a flop and the freeze, which is itself a
flop of the reset controller. It falls in the first freeze cycle, so
every accepted request reaches the macro. A request that is not
accepted must be held by the master, so it waits and is never dropped.
A request to a memory under a destructive test waits until that
memory's test ends, which takes about 41 K cycles with March C-.
Ready falls before the first test request of a lane reaches the collar.

Test requests reach the collar three cycles after the lane issues them
and the macro one cycle later. A test read is compared as the macro
returns its data, and the read register holds the failing bits in the
next cycle. The group fail mux of the engine registers the miscompare,
and it enters the log (``LOG_STAT.COUNT`` changes) three cycles after
the data was returned.
The collar never selects the macro while the freeze is high, so the macro
takes no access after the freeze rises except one already presented in
that cycle.

Transparent mode
~~~~~~~~~~~~~~~~

The large build can test one memory without losing its contents. A run
with mode bit [2] set applies the element ⇑ (r, w~, r~, w, r) to a number
of words from a resume address, with data relative to each word's own
contents. For a software run (owner ``MB_OWN_SW`` or ``MB_OWN_POST``) the
memory, first word and word count come from ``TR_MEM``, ``TR_ADDR`` and
``TR_WORDS``. For a slice (owner ``MB_OWN_SLICE``) they come from
``slice_mem_i``, ``slice_addr_i`` and ``slice_words_i``, valid with
``start``. Addresses ascend and wrap from 4095 to 0. A word count of 0
passes at once.

A word takes 7 cycles: the first read, two idle cycles while the collar
captures the original word, then the complement write, a read of the
complement, the restore write and a final read. The two later reads are
compared and logged as element 0, operations 2 and 4. The collar marks
the word dirty from the complement write until the macro has taken the
restore write. The dirty flag, the original word and its address are
kept through a warm reset.

When the element is cut short, the collar writes the original word back
itself before the functional port gets the macro again. This covers an
abort, a preemption and a warm reset (the restore then follows the
freeze). ``done`` comes only after every dirty word has been restored.
At ``done``, ``slice_next_addr_o`` and ``TR_NEXT`` give the first word
whose element did not complete, so a resumed slice tests a cut word
again. A word that completes with a miscompare counts as done.

Transparent mode in the small build, a transparent memory at or above
``NMEM``, or a transparent memory with its ``MEM_EN`` bit clear is a
configuration error.
