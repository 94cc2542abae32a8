Fault collector, window 2 (mb_flt)
----------------------------------

mb_flt collects the fault events of every unit, drives the safety error
``err_n_o`` and the interrupt ``irq_o``, and keeps a sticky status bit,
an event count and one first-fault record. Each source ``s`` is one of
``MB_SRC_*`` and is fatal when bit ``s`` of ``MB_SRC_FATAL`` is set (WDOG,
SUP, CLK, MEM, LOGIC, SELFCHK and IMG). Software cannot change which
sources are fatal.

Registers
~~~~~~~~~

Offsets are from ``0x2000``. Fields not listed read as zero and ignore
writes.

.. list-table::
   :header-rows: 1
   :widths: 10 14 14 10 10 42

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
   * - ``0x000``
     - ``STATUS``
     - bit ``s`` per source
     - [15:0]
     - W1C
     - 0 (fatal bits: power-on reset only)
   * - ``0x004``
     - ``CAUSE``
     - bit ``s`` per source
     - [15:0]
     - RO
     - live
   * - ``0x008``
     - ``IRQ_EN``
     - bit ``s`` per source
     - [15:0]
     - RW
     - 0
   * - ``0x00C``
     - ``CTRL``
     - ``CNT_CLR``
     - [0]
     - WO
     - reads 0
   * - ``0x010``
     - ``MIN_ACT``
     - ``CYCLES``
     - [15:0]
     - RW
     - ``0x0400`` (1024)
   * - ``0x014``
     - ``ERR``
     - ``ERR_N``
     - [0]
     - RO
     - 0 during power-on reset
   * - ``0x020``
     - ``FIRST``
     - ``SOURCE``
     - [3:0]
     - RO
     - 0
   * -
     -
     - ``CODE``
     - [15:8]
     - RO
     - 0
   * -
     -
     - ``ITEM``
     - [23:16]
     - RO
     - 0
   * -
     -
     - ``VALID``
     - [31]
     - W1C
     - 0
   * - ``0x024``
     - ``FIRST_TIME``
     - ``CYCLE``
     - [31:0]
     - RO
     - 0
   * - ``0x040``
     - ``COUNT0``
     - count of source 4 *k* + *j*
     - [8 *j* + 7 : 8 *j*]
     - RO
     - 0
   * - ``0x044``
     - ``COUNT1``
     - as ``COUNT0``, *k* = 1
     -
     - RO
     - 0
   * - ``0x048``
     - ``COUNT2``
     - as ``COUNT0``, *k* = 2
     -
     - RO
     - 0
   * - ``0x04C``
     - ``COUNT3``
     - as ``COUNT0``, *k* = 3
     -
     - RO
     - 0

``COUNT``\ *k* holds the counts of sources 4 *k* to 4 *k* + 3, source
4 *k* in bits [7:0]. ``ERR.ERR_N`` reads the level of the ``clk``-domain
error flop, without the ``clk_ref`` fatal flop of mb_clk that is ANDed
into ``err_n_o`` at the top.

Fatal status bits, the error flop and its minimum-active timer are reset
by the power-on reset only and keep their state through a warm reset.
Everything else (non-fatal status bits, counts, ``FIRST``,
``FIRST_TIME``, ``IRQ_EN`` and ``MIN_ACT``) is reset by every reset.

Events, status and counts
~~~~~~~~~~~~~~~~~~~~~~~~~

An event of source ``s`` (``flt_evt[s]`` high in cycle *t*) sets
``STATUS[s]`` at the edge that ends cycle *t* and increments its 8-bit
count, which saturates at 255. ``CAUSE[s]`` shows ``flt_cause[s]`` in the
cycle of the read access.

Writing one to ``STATUS[s]`` clears the bit unless ``flt_cause[s]`` is
high or a new event of ``s`` arrives in the cycle of the write. In those
cases the write is ignored and the bit stays set. Software clears a
persisting fault by writing again after the cause has gone.

Writing one to ``CTRL.CNT_CLR`` sets every count to zero. An event that
arrives in the cycle of the clear is counted, so its count reads 1.

First fault
~~~~~~~~~~~

While ``FIRST.VALID`` is clear, the first event loads ``FIRST`` with its
source, code and item, and ``FIRST_TIME`` with the value of a free-running
32-bit cycle counter in the event cycle. The counter is zero in the first
cycle after the reset ends and wraps. If several sources raise events in
the same cycle, the lowest source number is recorded. Writing one to
``FIRST.VALID`` clears it. An event in the cycle of that write loads the
cleared record, so ``VALID`` then stays set with the new event.

Safety error output
~~~~~~~~~~~~~~~~~~~

``err_n_o`` is low while the error is asserted. The timing from a fatal
event of a ``clk``-domain source is the same with the freeze high or low:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Edge
     - Action
   * - E0
     - The source unit registers the event (``flt_evt`` rises)
   * - E1
     - mb_flt sets the fatal status bit
   * - E2
     - The error flop asserts, so ``err_n_o`` is low after E2

The error flop asserts whenever any fatal status bit is set. At the edge
where it asserts, the minimum-active timer is loaded from ``MIN_ACT``. It
deasserts at the first edge where both of these hold:

* it has been asserted for at least ``MIN_ACT`` cycles (at least one
  cycle when ``MIN_ACT`` is zero),
* no fatal status bit is set.

A fatal event while the error is already asserted does not restart the
timer. Because a write-one-to-clear is ignored while the cause is high,
``err_n_o`` cannot deassert while a fatal condition persists.

During a power-on reset the error flop is asserted and the timer is
zero. After the reset ``err_n_o`` rises at the edge that ends the first
cycle with the freeze low, unless a fatal status bit is set by then.

Warm reset
~~~~~~~~~~

A fatal event is recorded on every cycle up to the internal warm reset,
including the two cycles of freeze before it. Its status bit is set at
E1 and the error flop asserts at E2, as in the table above, so
``err_n_o`` is low across the reset and stays low after it until software
clears the bit. While the freeze is high the fatal status bits and the
error flop can only be set:

- a write-one-to-clear has no effect on a fatal bit;
- the error flop does not deassert;
- the minimum-active timer pauses until the freeze falls.

The timer is loaded with the value ``MIN_ACT`` holds in the cycle before
the edge at which the error asserts. An event in the first frozen cycle
asserts the error at the edge where the internal reset asserts, so the
timer takes the value software wrote. An event in the second frozen cycle
asserts it one edge later, after ``MIN_ACT`` has been reset, so the timer
takes the reset value (1,024). In both cases ``err_n_o`` then stays low
for at least that many cycles with the freeze low.

We keep taking events in the freeze because an event comes from a flop of
its source unit, which the internal reset clears at a ``clk`` edge. A set
in a frozen cycle is therefore a complete single-edge write, and the
asynchronous ``rst_n`` edge cannot tear it. Clears come from the register
bus, which the freeze keeps out of retained state as before.

Clock-monitor clear
~~~~~~~~~~~~~~~~~~~

A write of one to ``STATUS[MB_SRC_CLK]`` (bit 5) that is not ignored by
the rules above, and that falls outside the freeze, sends a one-cycle
pulse ``flt_clk_clr`` to mb_clk in the next cycle. It is sent whether
or not the status bit was set, so software can always clear mb_clk's
``clk_ref`` fatal flop once the clock failure has gone.

Interrupt
~~~~~~~~~

``irq_o`` is a registered level. It is high while any ``STATUS`` bit is
set together with its ``IRQ_EN`` bit, or while any event bit of window 0
is set together with its enable (``STATUS`` and ``IRQ_EN`` of mb_reg). It follows a change of either with a delay of one
cycle.
