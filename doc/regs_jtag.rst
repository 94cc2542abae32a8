JTAG access (mb_tap)
--------------------

Every register that APB reaches can also be reached from JTAG. The block
has an embedded IEEE 1149.1 TAP on ``tck_i``, which the chip links behind
its own TAP. Its private access instruction selects a data register in
the style of a debug-module interface: the debugger shifts in an
operation, a word address and write data, and at the next capture shifts
out the status and read data of the previous access. The access crosses
into ``clk`` through a toggle handshake and enters the internal register
bus of mb_reg in a cycle that APB does not use, so every guard of the
register windows (write-one-to-clear, the signature read guard, the
freeze, the keys) applies to JTAG exactly as to APB.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``tck_i``
     - in
     - 1
     - Test clock, up to 50 MHz, asynchronous to ``clk`` and ``clk_ref``.
       It may stop in any state
   * - ``trst_n_i``
     - in
     - 1
     - Test reset, active low, asynchronous
   * - ``tms_i``, ``tdi_i``
     - in
     - 1
     - Test mode select and test data in, sampled on the rising edge of
       ``tck_i``
   * - ``tdo_o``
     - out
     - 1
     - Test data out, changes on the falling edge of ``tck_i``
   * - ``tdo_en_o``
     - out
     - 1
     - High while ``tdo_o`` carries data (Shift-IR and Shift-DR), changes
       on the falling edge of ``tck_i``
   * - ``jtag_unlock_i``
     - in
     - 1
     - From the chip's lifecycle control, asynchronous, synchronized into
       ``clk`` by two flops. High permits JTAG register accesses

TAP controller and instructions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The controller has the sixteen states of IEEE 1149.1 and moves on the
rising edge of ``tck_i``. ``trst_n_i`` low, or five rising edges with
``tms_i`` high from any state, put it in Test-Logic-Reset. The instruction
register is 5 bits, shifted LSB first. Capture-IR loads ``5'b00001``, and
Test-Logic-Reset loads IDCODE.

.. list-table::
   :header-rows: 1
   :widths: 18 12 14 56

   * - Instruction
     - Opcode
     - Data register
     - Capture value
   * - IDCODE
     - ``0x01``
     - 32 bits
     - The ``JTAG_IDCODE`` parameter of ``mb_top`` (default
       ``0x14D42001``, bit 0 is always 1)
   * - ACCESS
     - ``0x11``
     - 49 bits
     - Status and read data of the previous access (below)
   * - BYPASS
     - ``0x1F`` and every other opcode
     - 1 bit
     - 0

A data register is captured at the rising edge of ``tck_i`` in
Capture-DR, shifts at every rising edge in Shift-DR (``tdi_i`` into the
MSB, the LSB out on ``tdo_o``), and is acted on at the rising edge in
Update-DR. The instruction register works the same way in the IR states.
IDCODE and BYPASS work whatever ``jtag_unlock_i`` and the state of the
rest of the block.

ACCESS data register
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 12 38 38

   * - Bits
     - Field
     - Shifted in (acted on at Update-DR)
     - Captured (shifted out)
   * - [1:0]
     - ``OP`` / ``STATUS``
     - 0 no operation, 1 read, 2 write, 3 no operation
     - 0 ok, 2 failed, 3 busy (1 is never returned)
   * - [15:2]
     - ``ADDR``
     - Word address, the APB byte address bits [15:2]
     - ``ADDR`` of the last accepted access
   * - [47:16]
     - ``DATA``
     - Write data
     - Read data of the last acknowledged access if it was a read that
       ended ok, otherwise zero
   * - [48]
     - ``CLEAR``
     - 1 clears the sticky busy and does nothing else
     - 0

The TAP counts the rising edges of ``tck_i`` in Shift-DR since the last
Capture-DR. Update-DR acts only when the count is exactly 49. Any other
count (a scan cut short, an over-long scan, no shift at all) performs
nothing and sets the bad-scan flag. With the count at 49, Update-DR does
the first of these that applies:

#. ``CLEAR`` is 1: the sticky busy is cleared.
#. ``OP`` is a no operation: nothing.
#. The sticky busy is set: nothing. The update is dropped.
#. The previous access is still pending (below): the sticky busy is set,
   and nothing else changes.
#. Otherwise the update is accepted. ``OP``, ``ADDR`` and ``DATA`` are
   stored in held flops, and the request toggle flips at the next rising
   edge of ``tck_i``. A ``trst_n_i`` that falls before that edge cancels
   the update, and ``ADDR`` may then capture the cancelled address.

An access is pending from its accepted update until its acknowledge has
reached ``tck_i``. Capture-DR of ACCESS loads ``STATUS`` from the first
rule that applies, then clears the bad-scan flag:

#. The sticky busy is set: 3 (busy).
#. The bad-scan flag is set: 2 (failed).
#. An access is pending: 3 (busy).
#. Otherwise the result of the last access, 0 (ok) or 2 (failed), or 0
   if there has been none since the power-on reset.

``DATA`` captures zero unless ``STATUS`` is ok and the last acknowledged
access was a read. An update cancelled by ``trst_n_i`` is never
acknowledged, so it leaves ``DATA`` as it was.

A debugger therefore sees busy when it captures too early, and it learns
from the sticky busy that at least one update was dropped. It clears the
sticky busy with ``CLEAR`` and repeats the dropped operations.

Crossing and register access
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The held ``OP``, ``ADDR`` and ``DATA`` change only at an accepted update
and are reset only by ``rst_ret_n``, so neither reset can tear them while
the ``clk`` side copies them. The request toggle is synchronized into
``clk`` by two flops. In the cycle after the synchronized toggle differs
from the acknowledge toggle, the ``clk`` side copies the held fields into
its own flops at the end of that cycle (the copy edge), and samples the
synchronized ``jtag_unlock_i`` and the state of the block with them. For
a toggle that flips away from a ``clk`` edge, the copy edge is the fourth
rising edge of ``clk`` after the flip. The synchronized levels sampled
there are those of ``jtag_unlock_i`` and ``trst_n_i`` before the second
rising edge of ``clk`` after the flip.

The access fails at the copy edge, and is acknowledged there, when any of
these holds:

* the synchronized ``jtag_unlock_i`` is low;
* the block is in a warm reset (the freeze or the internal warm reset is
  asserted);
* the synchronized ``trst_n_i`` is low;
* ``ADDR`` is in an unmapped window (11 to 15, and 9 in the small build).

Otherwise the access takes one cycle of the register bus, its bus cycle.
The bus cycle is the second cycle after the copy edge, unless that cycle
is the first access cycle of an APB transfer (the cycle in which the APB
access drives the bus). Then it is the third cycle after the copy edge,
which APB never uses. APB keeps its zero-wait writes and one-wait reads.
A JTAG write counts as a privileged full-word write. A JTAG access and an
APB access therefore never share a bus cycle, and two writes to one
register take effect in the order of their bus cycles.

* A write takes effect at the end of its bus cycle, as an APB write does
  at the end of its access cycle. It is acknowledged at the same edge with
  ok.
* A read returns the unit's read data in the cycle after the bus cycle
  and is acknowledged at the end of that cycle, with ok and the data, or
  with failed and zero data when the unit returns a read error (for
  example a signature read before the LBIST is done).
* If the freeze is high in the bus cycle, the access ends failed. As for
  APB, a key or ``BANK_CLR`` write in a frozen cycle has no effect, and
  every other register is reset by the warm reset that follows.

The acknowledge toggle, the status and the read data sit in ``clk`` flops
that are reset only by ``rst_ret_n`` and change only together with the
acknowledge. The acknowledge is synchronized into ``tck_i`` by two flops,
and Capture-DR reads the status and data only once it has arrived. From
the update edge to the acknowledge reaching ``tck_i`` takes at most 8
``clk`` cycles plus 4 ``tck_i`` cycles. With ``clk`` stopped the access
stays pending.

Resets
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Reset
     - Effect on JTAG access
   * - ``trst_n_i`` low
     - TAP controller to Test-Logic-Reset, instruction IDCODE, sticky
       busy, bad-scan flag and shift count cleared. The held fields, the
       request toggle and the last result are kept. A request not yet
       copied fails at its copy edge if ``trst_n_i`` is low when the
       crossing samples it, and completes otherwise. A copied one
       completes
   * - ``rst_n`` low (warm reset)
     - Nothing on the ``tck_i`` side. A request copied before the freeze
       completes (or fails by the freeze rule above); a request copied
       during the reset ends failed at its copy edge. The ``clk`` side
       answers requests throughout the warm reset, since ``clk`` runs
   * - ``rst_ret_n`` low (power-on)
     - Everything, on both sides. Its release is synchronized into
       ``tck_i`` by two flops, so the ``tck_i`` side leaves reset two
       rising edges of ``tck_i`` after ``rst_ret_n`` rises

No one-cycle pulse crosses between ``tck_i`` and ``clk``. The only
multi-bit values that cross are the held fields (stable while the
request is pending) and the status and read data (stable while the
acknowledge is settled).

Software ownership
~~~~~~~~~~~~~~~~~~

A key written from JTAG acts exactly as the same key written from APB,
and every key request carries the port it came from. One port at a time
owns software runs. A keyed start (``RUN_CTRL.KEY`` 0xA with any target,
or ``SELFCHK.KEY`` 0xA) from one port while a software run or self-check
started from the other port is active is refused with ``BUSY`` (see the
sequencer section). A stop key from either port stops every run and the
scheduler, as before. ``STATUS.SW_PORT`` gives the port of the latest
granted software run or self-check, and ``RUN.PORT`` in the result bank
the port that started the latest POST.
