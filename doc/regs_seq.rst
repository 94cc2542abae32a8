Sequencer, window 1 (mb_seq)
----------------------------

The sequencer runs the power-on test (POST) and owns the five engines. It
holds the stage configuration, walks the stages, writes one record per
stage into the result bank of mb_reg, and arbitrates every engine start
between POST, software runs and scheduler slices.

Registers
~~~~~~~~~

Every register is 32 bits wide. Bits not listed read as zero and ignore
writes. Offsets not listed read as zero without an error, and reads never
return PSLVERR. Every register returns to its reset value on a warm reset.

.. list-table::
   :header-rows: 1
   :widths: 8 14 12 9 7 11 39

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ``STG_EN``
     - ``EN``
     - [4:0]
     - RW
     - 0x1F
     - Bit ``s`` enables stage ``s`` (``MB_STG_*``)
   * - 0x004
     - ``STG_PARENT``
     - ``SUP``
     - [2:0]
     - RW
     - 7
     - Parent of SUP (7 is none)
   * -
     -
     - ``CLK``
     - [6:4]
     - RW
     - 0
     - Parent of CLK
   * -
     -
     - ``MEM``
     - [10:8]
     - RW
     - 1
     - Parent of MEM
   * -
     -
     - ``LOGIC``
     - [14:12]
     - RW
     - 2
     - Parent of LOGIC
   * -
     -
     - ``IMG``
     - [18:16]
     - RW
     - 1
     - Parent of IMG
   * - 0x010
     - ``WDOG0``
     - ``LIMIT``
     - [23:0]
     - RW
     - 32,768
     - SUP stage watchdog, ``clk`` cycles
   * - 0x014
     - ``WDOG1``
     - ``LIMIT``
     - [23:0]
     - RW
     - 8,192
     - CLK stage watchdog, ``clk_ref`` cycles, counted by mb_clk
   * - 0x018
     - ``WDOG2``
     - ``LIMIT``
     - [23:0]
     - RW
     - 786,432
     - MEM stage watchdog, ``clk`` cycles
   * - 0x01C
     - ``WDOG3``
     - ``LIMIT``
     - [23:0]
     - RW
     - 2,097,152
     - LOGIC stage watchdog, ``clk`` cycles
   * - 0x020
     - ``WDOG4``
     - ``LIMIT``
     - [23:0]
     - RW
     - 1,048,576
     - IMG stage watchdog, ``clk`` cycles
   * - 0x030
     - ``STATUS``
     - ``ACTIVE``
     - [0]
     - RO
     - 0
     - A POST is running
   * -
     -
     - ``DONE``
     - [1]
     - RO
     - 0
     - The latest POST has written its last record (``post_done_o``)
   * -
     -
     - ``PASS``
     - [2]
     - RO
     - 0
     - The latest POST passed (``post_pass_o``), valid with ``DONE``
   * -
     -
     - ``DEGRADED``
     - [3]
     - RO
     - 0
     - Degraded-clock flag (``clk_degraded_o``)
   * -
     -
     - ``SCHED``
     - [4]
     - RO
     - 0
     - Scheduler enabled
   * -
     -
     - ``HUNG``
     - [7:5]
     - RO
     - 0
     - Bit 5 mb_mbist, bit 6 mb_lbist, bit 7 mb_crc: the engine is hung
       and its ``busy`` is still high (see Hung engines)
   * -
     -
     - ``STAGE``
     - [10:8]
     - RO
     - 0
     - Lowest stage the latest POST has not yet recorded, 5 once every
       stage has recorded
   * -
     -
     - ``RECORDED``
     - [20:16]
     - RO
     - 0
     - Bit ``s`` is set once stage ``s`` has recorded in the latest POST
   * - 0x034
     - ``OWNER``
     - ``ENG0`` to ``ENG4``
     - [9:0]
     - RO
     - 0
     - Bits [2e+1:2e] give the owner of engine ``e`` (``MB_ENG_*``) as
       ``MB_OWN_*``: 0 none, 1 POST, 2 software, 3 slice

A parent field holding a number not lower than its own stage number is
stored as 7 (none), so SUP always reads 7 and a write of 4 to ``IMG``
reads back as 7. A stage reads its enable and parent when it is decided,
and its watchdog limit when its engine is started, so a write during a
POST affects only stages not yet decided. ``WDOG1`` is driven to mb_clk as
``clk_wdog_limit`` and used there.

Stages and engines
~~~~~~~~~~~~~~~~~~

Stage ``s`` uses engine ``s``: SUP uses mb_sup, CLK mb_clk, MEM mb_mbist,
LOGIC mb_lbist and IMG mb_crc. POST starts every engine with mode word
``{6'b0, MB_OWN_POST}``.

Normal operation
~~~~~~~~~~~~~~~~

A POST begins with a one-cycle ``post_begin`` to mb_reg and clears
``STATUS.DONE`` and ``STATUS.PASS``. SUP, CLK, MEM and LOGIC are then
decided one after another. A stage is decided only after the stage before
it has recorded. Deciding a stage gives exactly one of these outcomes, in
this order of precedence:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Outcome
   * - The POST has been stopped
     - Records ``ABORTED``, unit ``MB_UNIT_SEQ``, code of the stop, item
       = stage
   * - Stage disabled in ``STG_EN``
     - Records ``SKIPPED``, unit ``MB_UNIT_SEQ``, ``MB_CODE_DISABLED``,
       item = stage. The engine is not started
   * - Parent not satisfied
     - Records ``SKIPPED``, unit ``MB_UNIT_SEQ``, ``MB_CODE_PARENT``,
       item = parent stage. The engine is not started
   * - Engine hung (see Hung engines)
     - Records ``FAIL``, unit ``MB_UNIT_SEQ``, ``MB_CODE_ENG_HUNG``,
       item = engine. The engine is not started
   * - Otherwise
     - The engine is started once it is free, and the stage records the
       engine's result when ``done`` arrives

A stage is satisfied, for its children, once it has recorded ``PASS``,
``DEGRADED``, or ``SKIPPED`` with ``MB_CODE_DISABLED``. A stage with no
parent is always allowed to start.

IMG is decided as soon as CLK has recorded and its own parent (if any) has
recorded. With the reset parents it is decided in the same cycle as MEM,
so mb_crc runs beside mb_mbist and then mb_lbist. Its record is written
only after LOGIC has recorded, which keeps the bank in stage order.
IMG's outcome always passes through the bank's pending slot. It is sent
with ``pend_wr`` in the cycle after IMG's ``done`` (or its decision, for a
skip), and written as the IMG record no earlier than the cycle after
LOGIC's record, so a warm reset in between cannot lose it.

Every stage records exactly once per POST, and records are written in
stage order, one per cycle at most. An engine result with status
``FAIL`` also goes to the first-failure record (``fail_wr``) in the cycle
after its ``done``, also for IMG, whose stage record may come much later.
If MEM or LOGIC reports a failure in the same cycle as IMG, IMG's
``fail_wr`` (and its watchdog event) follows one cycle later.

The POST ends with the IMG record. In that cycle ``post_done_o`` rises,
``post_end`` and the POST-done event go to mb_reg, and ``post_pass_o``
is set if every record of the run is ``PASS``, ``DEGRADED``, or
``SKIPPED`` with ``MB_CODE_DISABLED``. ``post_done_o`` and ``post_pass_o``
hold until the next POST begins.

A POST is requested in two ways:

- by the ``post_en_i`` strap, sampled once after each reset, in the first
  cycle in which the bank reports ready and the freeze is low;
- by a keyed run request with target ``MB_TGT_POST``.

A strap POST uses the registers as software has written them when each
stage is decided. Software writes ``IMG_BASE`` and ``IMG_LEN`` (or clears
bit 4 of ``STG_EN``) before CLK records. Otherwise IMG records ``FAIL``
with ``MB_CODE_IMG_CFG``.

Watchdogs
~~~~~~~~~

The SUP, MEM, LOGIC and IMG watchdogs count ``clk`` cycles from the cycle
of the engine start. If ``done`` has not arrived when the count reaches
the stage's ``LIMIT``, the engine is aborted. When its ``done`` arrives,
whatever result it carries (unless the engine hangs, see Hung engines),
the stage records ``FAIL``, unit
``MB_UNIT_SEQ``, ``MB_CODE_WDOG``, item = stage, the same result goes to
``fail_wr``, and the fatal source ``MB_SRC_WDOG`` raises an event with
code ``MB_CODE_WDOG`` and item = stage. A watchdog stops counting once its
engine has been aborted for any reason.

The CLK stage has no watchdog here. mb_clk counts ``WDOG1`` in
``clk_ref`` cycles and reports the expiry as its own result (``FAIL``,
``MB_CODE_WDOG``). The sequencer records that result as it is and raises
``MB_SRC_WDOG`` with item = CLK stage, so every stage watchdog is fatal.

Stops
~~~~~

A POST is stopped by the first of these while it is active:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cause
     - Code
   * - Event on fault source ``MB_SRC_SUP``
     - ``MB_CODE_ABORT_SUPPLY``
   * - SUP stage result ``FAIL`` from mb_sup
     - ``MB_CODE_ABORT_SUPPLY``
   * - Run stop key (``run_stop``)
     - ``MB_CODE_ABORT_KEY``

A supply event and a stop key in the same cycle give the supply code.
Later stops of the same POST are ignored. A POST that begins in the cycle
in which the sequencer takes a supply event is not stopped by it. Its SUP
stage measures the rails. A stop key is taken in the cycle after its
``run_stop`` pulse, and ``eng_abort`` of the running POST engines rises in
the cycle after that, three cycles after the key's APB access cycle. A
software run's ``eng_abort`` comes from the arbiter's registered decision
on ``run_stop`` and rises one cycle earlier. When the stop is taken:

- ``abort_wr`` loads the bank's abort record with the stop code and the
  lowest stage that had not recorded when the stop was taken (for a SUP
  ``FAIL``, that is CLK);
- every running POST engine is aborted;
- a stage whose engine has already reported keeps its own result,
  including IMG in the pending slot;
- a running stage records the engine's result if its ``done`` carries a
  status other than ``ABORTED`` (the engine finished as the abort rose),
  otherwise ``ABORTED`` with the stop code;
- every stage not yet decided records ``ABORTED`` with the stop code.

A stage already aborted by its watchdog still records the watchdog
failure.

A ``done`` from an engine that has no owner is ignored.

A stop that arrives in the cycle in which the IMG record is written is
ignored, because the POST has then finished.

Clock failures do not stop a POST. ``clk_degraded_o`` is set by an event
on ``MB_SRC_CLK`` at any time, or by a CLK stage result of ``DEGRADED``,
and is cleared only by a warm reset.

Hung engines
~~~~~~~~~~~~

An engine must answer an abort with ``done`` within 1,024 ``clk`` cycles,
counted from the first cycle with ``eng_abort`` high. If ``done`` has not
arrived by the 1,024th cycle, the engine is hung. In that cycle the
arbiter ends the run for its owner as if ``done`` had arrived with
``{MB_ST_FAIL, MB_UNIT_SEQ, MB_CODE_ENG_HUNG, engine}``, so a POST, a
software run or a slice never waits on an engine that has stopped
answering. The owner is cleared in the next cycle, but the engine stays
hung, and is never started again, until its ``busy`` falls. ``eng_abort``
stays high while it is hung, so an engine that is only late still stops
at its next abort point. A late ``done`` is ignored, because the engine no
longer has an owner.

While mb_mbist, mb_lbist or mb_crc is hung, its bit of ``STATUS.HUNG``
reads 1, although ``OWNER`` shows the engine free. The bit rises in the
cycle in which the owner is cleared and falls in the cycle in which the
engine's ``busy`` falls. A hang of mb_sup or mb_clk, which only a POST
runs, shows in the fault record alone.

A hang is a fatal fault. The fault source ``MB_SRC_WDOG`` raises an event
with code ``MB_CODE_ENG_HUNG`` and item = engine (``MB_ENG_*``), in the
cycle after the 1,024th abort cycle. Its cause stays high while any hung
engine is still busy, so software cannot clear ``STATUS`` bit
``MB_SRC_WDOG`` of mb_flt before the engine has ended. Each of the
following raises the event again while the engine is hung:

- a POST stage that is decided while its engine is hung, which records
  ``FAIL``, ``MB_CODE_ENG_HUNG``, item = engine without starting it;
- a software request for the engine (below);
- a slice for the engine (see the scheduler handshake).

A stage watchdog event takes the source first. A hang report that meets
it, or another hang report, waits and follows one per cycle, lowest
engine first. Several requests for the same hung engine before its report
is sent give one event.

Apart from that merge, a hung engine raises one ``MB_SRC_WDOG`` event for
each of these, and for nothing else:

- the hang itself, when it is found;
- each POST stage decided while its engine is hung;
- each refused software request or self-check for the hung engine;
- each slice answered with the hang.

The cause, which stays high while the engine is hung, raises no event.
A slice answered with the hang is a turn like any other, so the scheduler
does not wait on a hung engine. With the window open and the hung engine's
item the only one eligible, a slice is requested, answered and ends every
8 ``clk`` cycles (the next request rises 6 cycles after ``rts_done``), and
each raises one event in its ``rts_gnt`` cycle. The count then climbs to
its saturation at 255 unless software disables the scheduler or clears
the item's enable.

The POST stage that owned the engine records the hang result as it is
(``FAIL``, ``MB_UNIT_SEQ``, ``MB_CODE_ENG_HUNG``, item = engine), also when
its watchdog or a stop caused the abort, and it goes to ``fail_wr``. We
record the hang rather than the watchdog or the stop code because the
engine is now unusable, which the later records of the run depend on.
The hang event replaces the stage's watchdog event, so the source counts
one event for that stage. The stage records exactly once and in order,
like any other. The later stages are decided as usual. A child of the
hung stage records ``SKIPPED`` with ``MB_CODE_PARENT``, because ``FAIL``
does not satisfy it. A POST stopped earlier records ``ABORTED`` with its
stop code in the stages not yet decided. In a later POST, a stage whose
engine is still hung records ``FAIL`` with ``MB_CODE_ENG_HUNG`` when it
is decided, and a disabled stage or a stage with an unsatisfied parent
keeps its ``SKIPPED`` record. A warm reset clears the arbiter and every
engine, and with them the hang.

Run arbiter
~~~~~~~~~~~

Every engine has an owner register, shown in ``OWNER``. It is loaded
together with the start and cleared in the cycle after the engine's
``done`` (or its hang). An engine is free when it has no owner and its
``busy`` is low, and the arbiter never starts an engine that is not free.
In normal operation ``busy`` falls at the edge that clears the owner, so
the check on ``busy`` delays no start. The arbiter takes one
registered decision per cycle, so ``eng_start`` and the new owner appear
in the cycle after the request. Requests are served in this priority:

1. POST, which owns every engine it starts. While a POST is active, every
   engine counts as reserved for it.
2. Software: a keyed run request with target ``MB_TGT_LBIST``,
   ``MB_TGT_MBIST``, ``MB_TGT_IMG`` or ``MB_TGT_REPLOAD``, or a self-check
   request.
3. Slices of the scheduler.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Request
     - Granted when
     - Otherwise
   * - Keyed POST
     - No POST active, every engine free or hung, scheduler disabled
     - Refused
   * - Software LBIST, MBIST or repair load
     - No POST active, engine free, scheduler disabled
     - Refused
   * - Software IMG
     - No POST active, mb_crc free
     - Refused
   * - Self-check
     - No POST active, mb_lbist free, scheduler disabled
     - Refused
   * - Scheduler enable (``MB_TGT_SCHED``)
     - Always
     - None
   * - Slice
     - Scheduler enabled, no POST active, engine free
     - Waits, or ends with the hang if the engine is hung

Every keyed request carries its port, APB or JTAG. While a software run
or a self-check is active, every keyed request from the other port is
refused, whatever its target (scheduler enable included), so software
runs have one owner port at a time. The port of each granted software
run or self-check is kept for ``STATUS.SW_PORT``, and the port of each
POST goes to ``RUN.PORT`` in the result bank.

Every software request, and every keyed POST, is also refused until the
strap has been sampled after a reset, including a request that reaches
the sequencer in the cycle in which the strap is sampled, and no slice is
granted before then. A request that arrives while the freeze is high is
dropped without a response. A run request with a target above ``MB_TGT_REPLOAD`` is
ignored, and so is ``MB_TGT_SCHED`` in the small build, which has no
scheduler. A repair load (``MB_TGT_REPLOAD``) is a software run of
mb_mbist and is granted and refused exactly like a software MBIST run.

A keyed POST does not wait for a hung engine. The stage of the hung
engine records the hang without starting it, and that record also goes
to the bank's first-failure record when it is empty.

A refused request sends ``busy_ev`` to mb_reg and raises the non-fatal
source ``MB_SRC_BUSY`` with code ``MB_CODE_BUSY`` and item = the run
target, or 0x0F for a self-check. A software request (or self-check)
for a hung engine is also refused with ``busy_ev``, but it raises
``MB_CODE_ENG_HUNG`` on the fatal source ``MB_SRC_WDOG``, item = engine,
and not ``MB_CODE_BUSY``. A busy refusal tells software to try again
later, which never helps with a hung engine, and the hang code names the
engine that software must not count on until a warm reset or the end of
its ``busy``.

The engine mode words are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - ``eng_mode``
   * - POST
     - ``{6'b0, MB_OWN_POST}``
   * - Software
     - ``{RUN_CTRL.MODE, MB_OWN_SW}``, except for mb_mbist, whose mode
       bit [3] is set for ``MB_TGT_REPLOAD`` and cleared for
       ``MB_TGT_MBIST``
   * - Self-check (mb_lbist)
     - ``{1'b0, 1'b1, fault_insertion, 3'b000, MB_OWN_SW}``
   * - Slice
     - ``{rts_mode, MB_OWN_SLICE}``

When a software run's engine reports ``done``, ``sw_done_ev`` goes to
mb_reg with ``sw_pass`` = (status is ``PASS``). A self-check gives
``chk_done_ev`` and ``chk_pass`` instead. If two software runs finish in
the same cycle, one event is sent and ``sw_pass`` is the AND of both.

The run stop key aborts every software run, including a self-check,
disables the scheduler and stops an active POST. The self-check stop key
aborts only a running self-check. An event on ``MB_SRC_SUP`` also
disables the scheduler.

Scheduler handshake
~~~~~~~~~~~~~~~~~~~

The scheduler holds ``rts_req`` high, with ``rts_eng`` (0 mb_lbist,
1 mb_mbist) and ``rts_mode``, from its request until the slice's
``rts_done``. ``rts_gnt`` is high for one cycle, in the cycle the engine
start is issued. ``rts_req`` falling while the slice owns its engine, or
the scheduler being disabled, aborts the engine. ``rts_done`` and
``rts_result`` follow the engine's ``done`` by one cycle. A slice whose
engine is hung is granted without a start. ``rts_gnt`` is high as for
any grant, and ``rts_done`` follows in the next cycle with ``rts_result``
``{MB_ST_FAIL, MB_UNIT_SEQ, MB_CODE_ENG_HUNG, engine}``, so the scheduler
moves on to its next item. Such a slice is answered only while no other
slice owns an engine. After a grant,
no new slice is granted until ``rts_req`` has been low for at least one
cycle, so a request still high in the ``rts_done`` cycle does not start a
second slice.
