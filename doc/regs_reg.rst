APB slave and window 0 (mb_reg)
-------------------------------

mb_reg is the only APB4 slave of the block. It decodes ``paddr_i[15:12]``
into sixteen 4 KiB windows, one per unit, and drives the internal register
bus described in *Internal interfaces*. Window 0 holds the run keys, the
run status and the retained result bank.

APB transfers
~~~~~~~~~~~~~

A transfer starts in a cycle where ``psel_i`` is high, no transfer is in
progress and the freeze is low. In normal operation this is the setup
phase. The transfer ends in the cycle where ``pready_o`` is high.

* A write completes with no wait state, so ``pready_o`` is high in the
  first access cycle.
* A read has one wait state, so ``pready_o`` is high in the second access
  cycle. ``prdata_o`` and ``pslverr_o`` are valid in that cycle.
* ``prdata_o`` is zero in every cycle that does not end a read, and in a
  read that ends with ``pslverr_o`` high.
* Reads need no privilege and have no side effects.

A write takes effect at the clock edge that ends its access cycle, so a
read that starts in the next transfer returns the new value.

``pslverr_o`` is raised in these cases, and the transfer then has no
effect on any register:

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Case
     - Access
     - Fault source
   * - ``pprot_i[0]`` low (unprivileged)
     - write
     - ``MB_SRC_ACCESS``
   * - ``pstrb_i`` not ``4'b1111``
     - write
     - none
   * - Window 11 to 15, or window 9 in a build without the scheduler
     - read or write
     - none
   * - The addressed unit returns a read error (``<unit>_rb_err``)
     - read
     - none

An unprivileged write raises ``MB_SRC_ACCESS`` whatever its window and
strobes. The event carries code ``MB_CODE_ACCESS`` and item
``paddr_i[15:12]``, and its cause is high only in the event cycle. The
same write sets ``STATUS.ACCESS_ERR``. An offset that a mapped window
does not implement reads as zero with no error and ignores writes.

No transfer starts while the freeze is high. A transfer that started
before the freeze rose still completes, because the internal reset
asserts only two cycles later, but a key or ``BANK_CLR`` write whose
access cycle falls inside the freeze has no effect. While the internal
reset is asserted ``pready_o`` is low. A master that keeps ``psel_i``
high across the reset is served as a new transfer that starts in the
first cycle with the freeze low.

Window map
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Window
     - Base
     - Unit
   * - 0
     - ``0x0000``
     - mb_reg (this section)
   * - 1
     - ``0x1000``
     - mb_seq
   * - 2
     - ``0x2000``
     - mb_flt
   * - 3
     - ``0x3000``
     - mb_sup
   * - 4
     - ``0x4000``
     - mb_clk
   * - 5
     - ``0x5000``
     - mb_mbist
   * - 6
     - ``0x6000``
     - mb_lbist
   * - 7
     - ``0x7000``
     - mb_pm
   * - 8
     - ``0x8000``
     - mb_crc
   * - 9
     - ``0x9000``
     - mb_rts (large build only)
   * - 10
     - ``0xA000``
     - Memory repair, mb_mbist_rep inside mb_mbist (both builds)
   * - 11 to 15
     - ``0xB000`` and up
     - unmapped

Window 0 registers
~~~~~~~~~~~~~~~~~~

Offsets are from ``0x0000``. Fields not listed read as zero and ignore
writes. Registers below ``0x100`` are reset by every reset. The result
bank from ``0x100`` up is reset by the power-on reset only, or cleared by
``BANK_CLR``.

.. list-table::
   :header-rows: 1
   :widths: 10 16 16 10 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
   * - ``0x000``
     - ``ID``
     - ``MAGIC``
     - [31:16]
     - RO
     - ``0x4D42``
   * -
     -
     - ``REV``
     - [15:8]
     - RO
     - ``0x01``
   * -
     -
     - ``BUILD``
     - [7:0]
     - RO
     - ``BUILD`` parameter (0 large, 1 small)
   * - ``0x004``
     - ``RUN_CTRL``
     - ``KEY``
     - [3:0]
     - WO
     - reads 0
   * -
     -
     - ``TARGET``
     - [7:4]
     - RW
     - 0
   * -
     -
     - ``MODE``
     - [13:8]
     - RW
     - 0
   * - ``0x008``
     - ``SELFCHK``
     - ``KEY``
     - [3:0]
     - WO
     - reads 0
   * -
     -
     - ``FAULT_INS``
     - [4]
     - RW
     - 0
   * - ``0x00C``
     - ``STATUS``
     - event bits
     - [7:0]
     - W1C
     - 0
   * -
     -
     - level bits
     - [19:16]
     - RO
     - live
   * - ``0x010``
     - ``IRQ_EN``
     - ``EN``
     - [7:0]
     - RW
     - 0
   * - ``0x100``
     - ``RUN``
     - ``NUMBER``
     - [15:0]
     - RO
     - 0
   * -
     -
     - ``ACTIVE``
     - [16]
     - RO
     - 0
   * -
     -
     - ``CUR_STAGE``
     - [22:20]
     - RO
     - 0
   * -
     -
     - ``PORT``
     - [25:24]
     - RO
     - 0
   * - ``0x104``
     - ``BANK_CLR``
     - ``KEY``
     - [3:0]
     - WO
     - reads 0
   * - ``0x108``
     - ``FIRST``
     - see below
     - [31:0]
     - RO
     - 0
   * - ``0x10C``
     - ``ABORT``
     - see below
     - [31:0]
     - RO
     - 0
   * - ``0x110``
     - ``PEND``
     - see below
     - [31:0]
     - RO
     - 0
   * - ``0x120`` + 4 *s*
     - ``STAGE0`` to ``STAGE4``
     - stage record
     - [23:0]
     - RO
     - 0
   * - ``0x140``
     - ``PREV_RUN``
     - ``NUMBER``
     - [15:0]
     - RO
     - 0
   * -
     -
     - ``PORT``
     - [25:24]
     - RO
     - 0
   * - ``0x160`` + 4 *s*
     - ``PREV_STAGE0`` to ``PREV_STAGE4``
     - stage record
     - [23:0]
     - RO
     - 0

Stage *s* is numbered as ``MB_STG_*`` (0 SUP, 1 CLK, 2 MEM, 3 LOGIC,
4 IMG).

Run keys
~~~~~~~~

Every privileged full-word write to ``RUN_CTRL`` first stores ``TARGET``
and ``MODE``, then acts on ``KEY``:

* ``KEY`` equal to ``0xA`` (``MB_KEY_START``) sends one run request to
  the run arbiter in mb_seq, with the written ``TARGET`` (``MB_TGT_*``)
  and ``MODE``. ``MODE`` is bits [7:2] of the engine mode word (*Internal
  interfaces*, Engine handshake).
* Any other ``KEY`` sends a stop, which stops whatever run or scheduler
  is active. A stop with nothing active does nothing.

The targets are:

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - ``TARGET``
     - Name
     - Run
   * - 0
     - ``MB_TGT_POST``
     - Power-on test
   * - 1
     - ``MB_TGT_LBIST``
     - Software logic test
   * - 2
     - ``MB_TGT_MBIST``
     - Software memory test
   * - 3
     - ``MB_TGT_IMG``
     - Software image check
   * - 4
     - ``MB_TGT_SCHED``
     - Scheduler enable (large build only)
   * - 5
     - ``MB_TGT_REPLOAD``
     - Repair load: the solution file of window 10 is loaded into the
       macros, with no test

A request with any other target is ignored by the run arbiter.

``SELFCHK`` works the same way. ``KEY`` equal to ``0xA`` requests the
compare self-check with fault insertion set to the written ``FAULT_INS``,
and any other value stops it.

The request or stop leaves mb_reg as a one-cycle pulse in the cycle after
the access cycle (for JTAG, after the bus cycle), with the port it came
from. Whether a request is granted or refused is decided by
mb_seq and shows in ``STATUS``. An unprivileged or partial write never gets
this far, so no test starts without a privileged key write.

STATUS and interrupt
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 12 58

   * - Bit
     - Name
     - Access
     - Set by
   * - 0
     - ``POST_DONE``
     - W1C
     - End of a power-on test
   * - 1
     - ``POST_FAIL``
     - W1C
     - End of a power-on test that did not pass
   * - 2
     - ``SW_DONE``
     - W1C
     - End of a software run
   * - 3
     - ``SW_FAIL``
     - W1C
     - End of a software run that did not pass
   * - 4
     - ``CHK_DONE``
     - W1C
     - End of a compare self-check
   * - 5
     - ``CHK_FAIL``
     - W1C
     - End of a compare self-check that did not pass
   * - 6
     - ``BUSY_REFUSED``
     - W1C
     - A software start refused by the run arbiter
   * - 7
     - ``ACCESS_ERR``
     - W1C
     - An unprivileged write
   * - 16
     - ``POST_BUSY``
     - RO
     - Power-on test running
   * - 17
     - ``SW_BUSY``
     - RO
     - Software run running
   * - 18
     - ``SCHED_ON``
     - RO
     - Scheduler enabled
   * - 19
     - ``CLK_DEGRADED``
     - RO
     - Degraded-clock flag
   * - 20
     - ``SW_PORT``
     - RO
     - Port of the latest granted software run or self-check: 0 APB,
       1 JTAG

Writing one to an event bit clears it. If the bit's event arrives in the
same cycle as the clear, the bit stays set. The level bits show the
state in the cycle of the read access.

``IRQ_EN`` has one enable per event bit at the same position. mb_reg
passes the OR of the enabled event bits to mb_flt, which ORs it into
``irq_o``. The repair interrupt of window 10 (``STATUS.REPAIRED`` with
``CTRL.IRQ_EN``) joins this OR in mb_top, so it reaches ``irq_o``
through the same flop.

Result bank
~~~~~~~~~~~

The bank holds the records of the latest power-on test, the records of
the one before, the first failure since the bank was last cleared, the
last abort and a pending slot for a result that is finished but not yet
recordable. It is reset only by the power-on reset, so it survives a warm
reset. While the freeze is high only a stage failure can be written (see
the recovery below). Records use one layout:

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``STATUS``
     - [2:0]
     - ``MB_ST_*``: 0 NOT RUN, 1 PASS, 2 FAIL, 3 DEGRADED, 4 SKIPPED,
       5 ABORTED
   * - ``UNIT``
     - [7:4]
     - ``MB_UNIT_*`` that reported the result
   * - ``CODE``
     - [15:8]
     - ``MB_CODE_*``
   * - ``ITEM``
     - [23:16]
     - Rail, clock, memory or domain number

``FIRST``, ``ABORT`` and ``PEND`` carry a ``VALID`` bit at [31]. They are
read-only. When the bank clears ``PEND.VALID`` after writing the IMG
record, the other fields of ``PEND`` keep their values.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Register
     - Fields
     - Loaded when
   * - ``FIRST``
     - ``STAGE`` [2:0], ``UNIT`` [7:4], ``CODE`` [15:8], ``ITEM`` [23:16],
       ``VALID`` [31]
     - An engine reports a stage failure and ``VALID`` is clear
   * - ``ABORT``
     - ``RUN`` [15:0], ``CODE`` [23:16], ``STAGE`` [26:24], ``VALID`` [31]
     - A power-on test is aborted (key stop, supply failure, warm reset)
   * - ``PEND``
     - record layout [23:0], ``VALID`` [31]
     - The IMG stage finished before LOGIC recorded

``FIRST.STAGE`` and ``ABORT.STAGE`` hold the stage, where a record holds
the status. ``ABORT.RUN`` is the run number of the aborted test, and
``ABORT.STAGE`` the lowest stage that the aborted test had not yet
recorded, which is ``RUN.CUR_STAGE`` at the abort. Every abort overwrites
``ABORT``, while ``FIRST`` keeps the oldest failure.

The bank follows the power-on test as mb_seq reports it:

#. At the start of a power-on test, ``PREV_RUN`` and ``PREV_STAGE0`` to
   ``PREV_STAGE4`` take ``RUN.NUMBER``, ``RUN.PORT`` and ``STAGE0`` to
   ``STAGE4``. Then ``RUN.NUMBER`` is incremented (wrapping at 16 bits),
   ``RUN.PORT`` takes the port that started the test (0 the strap at
   reset release, 1 an APB key, 2 a JTAG key), every stage record becomes
   NOT RUN (all zero), ``PEND.VALID`` is cleared and ``RUN.ACTIVE`` is
   set.
#. Each stage writes its own record once, in stage order. Writing the IMG
   record clears ``PEND.VALID``.
#. While ``RUN.ACTIVE`` is set, ``RUN.CUR_STAGE`` follows the lowest stage
   not yet recorded.
#. At the end of the test ``RUN.ACTIVE`` is cleared.

Requests from mb_seq that meet in one cycle are applied in this order:
``BANK_CLR``, start of test, then the record, pending, first-failure and
abort writes. An abort written in the cycle of a start carries the new
run number.

Recovery after a warm reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

If a warm reset hits a power-on test, ``RUN.ACTIVE`` is still set when the
freeze falls. At the end of the first cycle with the freeze low, the bank
completes the interrupted set in one step:

* If ``PEND.VALID`` is set, ``STAGE4`` (IMG) takes the pending record and
  ``PEND.VALID`` is cleared.
* Every other record still NOT RUN becomes ABORTED with unit
  ``MB_UNIT_SEQ`` (2), code ``MB_CODE_ABORT_RESET`` (``0x08``) and item 0.
* ``ABORT`` is loaded with ``RUN.NUMBER``, ``RUN.CUR_STAGE`` and
  ``MB_CODE_ABORT_RESET``.
* ``RUN.ACTIVE`` is cleared.

The bank reports ready to mb_seq two cycles after the first cycle with
the freeze low, and it ignores requests from mb_seq while it is not
ready. A
power-on test that starts after the reset therefore finds the recovered
set and moves it into the ``PREV`` registers. ``FIRST`` is not changed by
the recovery.

A stage failure that mb_seq reports in the two frozen cycles before the
internal reset is kept, because the failure was seen and the engine that
found it is reset next. It loads ``FIRST`` if ``FIRST.VALID`` is clear.
While ``RUN.ACTIVE`` is set it is also written into its stage record (for
IMG, into ``PEND``), and ``RUN.CUR_STAGE`` moves past that stage as for any
record. The recovery then leaves the failure in place and aborts only the
stages after it, so ``FIRST`` and the stage record always tell the same
story. Every other request from mb_seq in those cycles is dropped: a record
that is not a failure, the end of the test and an abort. The recovery
completes the set without them.

A POST key that meets a warm reset has one of three outcomes, set by
its setup phase against the first frozen cycle. The key's run request
reaches mb_seq two cycles after the setup phase, and the bank begins the
test one cycle after the request.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setup phase
     - Outcome
   * - In a frozen cycle
     - The transfer is served after the reset, before the strap has been
       sampled, so the start is refused with ``MB_SRC_BUSY``.
   * - One to three cycles before the first frozen cycle
     - The start is dropped. At three cycles the request reaches mb_seq
       in the last cycle before the freeze, and the freeze still wins
       because the bank would begin the test in the first frozen cycle.
       The bank keeps no trace of the start: ``RUN.NUMBER`` and the
       ``PREV`` registers keep their values, no record is marked NOT RUN,
       ``ABORT`` is not written and no recovery follows.
   * - Four or more cycles before
     - The bank begins the test before the freeze, and the recovery
       completes it after the reset.

Clearing the bank
~~~~~~~~~~~~~~~~~

A privileged write of ``0xA`` to ``BANK_CLR.KEY`` sets ``RUN.NUMBER``,
``RUN.PORT``, ``PREV_RUN.PORT``,
``FIRST``, ``ABORT``, ``PEND``, every stage record and the ``PREV``
registers to zero. ``RUN.ACTIVE`` and ``RUN.CUR_STAGE`` are kept, so a
test in progress goes on recording into the cleared bank and is still
recovered after a warm reset. Other key values do nothing.

A clear does not move ``RUN.CUR_STAGE`` back, although the records of
the stages already recorded now read NOT RUN. If a warm reset then hits
the test, the recovery loads ``ABORT.STAGE`` with the stage that was
running when the reset hit, exactly as without the clear, and
``ABORT.RUN`` with ``RUN.NUMBER``, which the clear has set to zero. Every
record that reads NOT RUN becomes ABORTED, the cleared ones included.
For example, a clear while MEM runs and a warm reset before MEM records
leave ``ABORT`` at run 0, stage MEM, and all five records ABORTED.
