Run-time scheduler, window 9 (mb_rts)
-------------------------------------

The scheduler keeps testing the chip in service, in the idle gaps between
radar frames. The radar sequencer opens a window by holding ``rts_win_i``
high. While the scheduler is enabled, mb_rts fills each window with
slices, one after another, and each slice is granted by the run arbiter
of mb_seq like any other engine start. A slice tests one item:

- a logic domain, for one service segment through mb_lbist (continue
  mode, so the lane resumes at its next interval), or
- a memory, for a programmed number of transparent words through mb_mbist,
  starting at the memory's resume address.

The items are taken in rotation. Each item has an age, which restarts
whenever the item has been covered in full, and an item that grows older
than the programmed period raises a non-fatal fault. Only the large build
has the scheduler. In the small build window 9 is not mapped and reads as
zero.

Items
~~~~~

Items are numbered so that the number also tells the engine.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Item
     - Engine
     - Slice
   * - 0 to 3
     - mb_lbist
     - Domain ``d`` = item. One service segment, mode word bits [7:2] =
       ``6'b000001`` (continue)
   * - 16 to 31
     - mb_mbist
     - Memory ``m`` = item - 16. ``MEM_WORDS`` transparent words from the
       resume address, mode word bits [7:2] = ``6'b000001`` (transparent)

Items 4 to 15 do not exist. Their bits in the item registers read as zero
and ignore writes.

Only eligible items take part in the rotation. An item is eligible when:

- it is a memory and its ``ITEM_EN`` bit is set, or
- it is a domain, its ``ITEM_EN`` bit is set and the service segment mask
  of mb_lbist (``SEG_MASK``, service field, seen here as ``svc_mask_i``)
  has at least one bit set.

Eligibility is taken when a request is prepared, and nothing else enters
it. A late item, an item whose last slice was preempted or failed, and a
domain that has never finished an interval all stay eligible. A memory
whose ``MEM_EN`` bit in mb_mbist is clear stays eligible too, and each of
its slices ends with a configuration error from mb_mbist, so software
should clear its ``ITEM_EN`` bit as well.

Signals
~~~~~~~

Besides the register bus and its fault source, mb_rts has the signals
below. Every input is synchronous to ``clk``, and every output is a flop
except ``rts_req_o``, which is also gated by the window while it waits
for its grant (see Windows and slices).

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``rts_win_i``
     - in
     - 1
     - Radar window, from the chip's radar sequencer
   * - ``rts_busy_o``
     - out
     - 1
     - A slice owns a domain or memory
   * - ``sched_en_i``
     - in
     - 1
     - Scheduler enabled, from mb_seq
   * - ``rts_req_o``, ``rts_eng_o``, ``rts_mode_o``
     - out
     - 1, 1, 6
     - Slice request to the run arbiter, engine (0 mb_lbist, 1 mb_mbist)
       and engine mode bits [7:2]
   * - ``rts_gnt_i``, ``rts_done_i``, ``rts_result_i``
     - in
     - 1, 1, 23
     - Grant, end and result of the slice, from the run arbiter
   * - ``slice_dom_o``, ``slice_seg_o``
     - out
     - 2, 2
     - Domain and service segment of a logic slice
   * - ``svc_mask_i``
     - in
     - 4
     - Service segment mask of mb_lbist
   * - ``lane_state_i``
     - in
     - 10 per domain
     - Lane resume state of mb_lbist, shown in ``DOM_STATE``
   * - ``slice_mem_o``, ``slice_addr_o``, ``slice_words_o``
     - out
     - 4, 12, 13
     - Memory, first word and word count of a memory slice
   * - ``slice_next_addr_i``
     - in
     - 12
     - First word not yet passed, from mb_mbist, valid after its ``done``

Registers
~~~~~~~~~

Offsets are from ``0x9000``. Every register is 32 bits wide. Bits not
listed read as zero and ignore writes. Offsets not listed read as zero,
and no read returns PSLVERR. Every register returns to its reset value on
a warm reset, and the scheduler keeps no retained state.

.. list-table::
   :header-rows: 1
   :widths: 8 13 11 9 7 12 40

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ``STATUS``
     - ``EN``
     - [0]
     - RO
     - 0
     - Scheduler enabled (``sched_en_i``)
   * -
     -
     - ``WIN``
     - [1]
     - RO
     - 0
     - ``rts_win_i``
   * -
     -
     - ``REQ``
     - [2]
     - RO
     - 0
     - ``rts_req_o``
   * -
     -
     - ``BUSY``
     - [3]
     - RO
     - 0
     - ``rts_busy_o``
   * -
     -
     - ``ITEM``
     - [12:8]
     - RO
     - 0
     - Current item of the rotation
   * - 0x004
     - ``ITEM_EN``
     - ``DOM``
     - [3:0]
     - RW
     - 0xF
     - Bit ``d`` enables domain ``d``
   * -
     -
     - ``MEM``
     - [31:16]
     - RW
     - 0xFFFF
     - Bit ``16+m`` enables memory ``m``
   * - 0x008
     - ``MEM_WORDS``
     - ``WORDS``
     - [11:0]
     - RW
     - 256
     - Words per memory slice. A write of 0 is stored as 1
   * - 0x00C
     - ``PRESCALE``
     - ``CYCLES``
     - [23:0]
     - RW
     - 95,999
     - An age tick every ``CYCLES + 1`` cycles (1 ms at 96 MHz)
   * - 0x010
     - ``PERIOD``
     - ``TICKS``
     - [15:0]
     - RW
     - 1,000
     - Coverage period in ticks. 0 turns the period check off
   * - 0x014
     - ``LAST``
     - ``RESULT``
     - [22:0]
     - RO
     - 0
     - ``rts_result_i`` of the latest slice
   * -
     -
     - ``ITEM``
     - [28:24]
     - RO
     - 0
     - Item of the latest slice
   * -
     -
     - ``VALID``
     - [31]
     - RO
     - 0
     - A slice has finished since reset
   * - 0x018
     - ``SLICES``
     - ``COUNT``
     - [31:0]
     - RO
     - 0
     - Slices granted, wraps. Counted two cycles after ``rts_gnt_i``
   * - 0x01C
     - ``PREEMPTS``
     - ``COUNT``
     - [31:0]
     - RO
     - 0
     - Slices that ended ``MB_ST_ABORTED``, wraps. Counted two cycles
       after ``rts_done_i``
   * - 0x020
     - ``COVERED``
     - as ``ITEM_EN``
     - [3:0], [31:16]
     - W1C
     - 0
     - Set each time the item is covered in full
   * - 0x024
     - ``LATE``
     - as ``ITEM_EN``
     - [3:0], [31:16]
     - RO
     - 0
     - The item has missed its period since it was last covered
   * - 0x040 + 4d
     - ``DOM_STATE0`` to ``DOM_STATE3``
     - ``SEG``
     - [1:0]
     - RO
     - 0
     - Service segment of the domain's next slice
   * -
     -
     - ``DONE``
     - [7:4]
     - RO
     - 0
     - Bit ``s`` set: segment ``s`` passed since the last restart
   * -
     -
     - ``LANE``
     - [25:16]
     - RO
     - 0
     - ``lane_state_i`` of the domain: segment [17:16], next interval
       [23:18], owner [25:24]
   * - 0x080 + 4m
     - ``MEM_STATE0`` to ``MEM_STATE15``
     - ``ADDR``
     - [11:0]
     - RO
     - 0
     - Resume address of memory ``m``
   * -
     -
     - ``DONE``
     - [27:16]
     - RO
     - 0
     - Words passed since the last restart
   * - 0x100 + 4i
     - ``AGE0`` to ``AGE31``
     - ``TICKS``
     - [15:0]
     - RO
     - 0
     - Age of item ``i`` in ticks. Items 4 to 15 read as zero

Writes to ``ITEM_EN``, ``MEM_WORDS``, ``PRESCALE`` and ``PERIOD`` are
accepted at any time. A slice reads ``MEM_WORDS`` and the item enables
when it is prepared, so a change never alters a slice that has already
been requested. A read of ``MEM_STATE`` in the cycle in which a slice
result is written returns the value from before that slice.

Windows and slices
~~~~~~~~~~~~~~~~~~

The scheduler requests a slice when the scheduler is enabled
(``sched_en_i``), the window is open, the freeze is low and at least one
item is eligible. A request is prepared in four cycles: the window seen
open in cycle *w* by an idle scheduler gives ``rts_req_o`` high in cycle *w* + 4, together with
``rts_eng_o``, ``rts_mode_o`` and the slice operands (``slice_dom_o`` and
``slice_seg_o``, or ``slice_mem_o``, ``slice_addr_o`` and
``slice_words_o``). All of them hold until the slice's ``rts_done_i``.

The arbiter answers with ``rts_gnt_i`` in the cycle it starts the engine.
``rts_busy_o`` rises in the cycle after ``rts_gnt_i`` and falls in the
cycle after ``rts_done_i``, so it is high exactly while the slice owns its
domain or memory.

No slice starts after the scheduler has seen the window closed. A
request that has not been granted is withdrawn in the first cycle in
which ``rts_win_i`` is low. ``rts_req_o`` is already low in that cycle,
so the arbiter cannot grant it, and the scheduler is idle from the next
cycle. This holds also when the window closes in
the very cycle in which the request rises (a window seen open for
exactly four cycles). A withdrawn request is not a turn and not a
preemption: ``rts_busy_o`` does not rise, ``SLICES`` and ``PREEMPTS`` do
not move, and the next request takes the same item. A grant decided in
the cycle before the close (``rts_gnt_i`` in the first cycle with the
window low) has started its engine, and that slice is preempted as below.

After ``rts_done_i`` the request stays low for at least one cycle, which
re-arms the arbiter, and the result is applied to the item (below). If
the window is still open, the next request rises 6 cycles after the
``rts_done_i`` cycle, one cycle later for every cycle in which a register
read of ``MEM_STATE`` holds the state table. A window therefore carries
as many slices as fit into it.

A slice ends one of three ways, and every one of them moves the rotation
on (see Rotation):

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - ``rts_result_i`` status
     - Domain item
     - Memory item
   * - ``MB_ST_PASS``
     - The segment is marked in ``DONE`` and the domain moves to its next
       service segment
     - The resume address moves to ``slice_next_addr_i`` and the words are
       added to ``DONE``
   * - ``MB_ST_ABORTED``
     - ``SEG`` and ``DONE`` are kept, so the lane resumes at its next
       interval on the domain's next turn
     - As for ``PASS``, so the memory resumes at its first word not yet
       passed on its next turn
   * - ``MB_ST_FAIL``
     - The domain moves to its next service segment with nothing marked
     - The resume address moves on with nothing added to ``DONE``

A memory result is taken from ``slice_next_addr_i`` only when the result
unit is ``MB_UNIT_MBIST``, its code is not ``MB_CODE_MEM_CFG``, and
``(slice_next_addr_i - slice_addr_o) mod 4096`` is at most the slice's
word count. Otherwise the resume address is kept and nothing is added.
This guards against an abort that reaches mb_mbist before its lane has
loaded the slice's first address. A slice ended by the arbiter's abort
time-out (result unit ``MB_UNIT_SEQ``) is handled in the same way.

Rotation
~~~~~~~~

The scheduler keeps one current item. When it prepares a request it
keeps the current item only if the item is eligible and has not had a
slice since it became current. That is the case after reset and after a
request that was withdrawn before its grant, which is not a turn.
Otherwise it moves on to the lowest eligible item number above the
current one, or, if there is none, to the lowest eligible item number.
Domains and memories therefore take turns in the order 0, 1, 2, 3, 16, 17,
and so on up to 31, and an item that is not eligible is passed over.

Every granted slice is a turn, whatever its result. A slice preempted at
any point after ``rts_gnt_i``, including the isolation handshake and the
domain reset of the exit path, moves the rotation on just as a slice that
passed or failed. While the set of eligible items does not change, each
of ``N`` eligible items therefore gets exactly one slice in every ``N``
consecutive slices. A preempted item resumes on its next turn, a domain at
its next interval and a memory at its next word.

A window too short for one interval of a domain plus the isolation
handshake preempts every slice of that domain before it finishes an
interval. The domain then makes no progress, its age grows until it misses
its period and it raises the period-miss fault, while the memories are
still tested on their own turns. An item whose enable is cleared is left
with its state, and resumes where it stopped when it is enabled and
comes round again.

A domain's segment is its ``SEG`` value if that segment is in the
service mask, otherwise the next service segment above it, wrapping from
3 to 0. After a slice that passed or failed, ``SEG`` becomes the next
service segment after the one just run. Which interval the lane resumes
at is decided by mb_lbist from its own lane state. A lane last used by
software, or holding another segment, restarts the segment at its first
interval.

Preemption
~~~~~~~~~~

A slice can be preempted in any cycle from its grant on. When
``rts_win_i`` is low in cycle *c* and ``rts_gnt_i`` has been high in
cycle *c* or before, ``rts_req_o`` is low in cycle *c* + 1, and it stays low until the
slice's ``rts_done_i`` even if the window opens again in between. The
arbiter raises the engine's abort in cycle *c* + 2. If the engine answers
with ``done`` in cycle *c* + 2 + *A*, ``rts_done_i`` follows in *c* + 3 +
*A* and ``rts_busy_o`` is low from cycle *c* + 4 + *A*.

``rts_busy_o`` must be low within 64 cycles of the window closing, that
is by cycle *c* + 64, with the domain reset done or the memory word
restored. This holds when each engine answers an abort within *A* = 60
cycles, counted from the cycle in which its ``abort`` rises to its
``done`` cycle. mb_lbist answers after its exit path (clocks and
scan-enable off, the domain reset of at most 32 cycles, clamps and
isolation released) and mb_mbist after the cut word has been restored.
A slice preempted before its domain was clamped only withdraws
``iso_req_o``, and mb_lbist answers without waiting for ``iso_ack_i``
to fall. The bound therefore holds whatever the responder does, and a
later slice of that domain waits for the acknowledge instead (see
*Isolation* in the logic self-test section).
The scheduler being disabled (``sched_en_i`` low) aborts a running slice
through the arbiter in the same way, one cycle earlier.

Coverage and age
~~~~~~~~~~~~~~~~

An item is covered in full as follows:

- A domain, once every segment of the service mask has passed since the
  last restart (``DONE`` includes the mask).
- A memory, once 4,096 words have passed since the last restart. Words
  beyond the 4,096th count towards the next round.

With ``rts_done_i`` in cycle *d*, the slice's result shows in ``DONE``,
``SEG`` and the resume address from cycle *d* + 2. Full coverage then
restarts the item: ``DONE`` goes to zero (for a memory, to the words
beyond 4,096) in cycle *d* + 2, and in cycle *d* + 3 ``AGE`` is zero,
``LATE`` is clear and ``COVERED`` is set. The age restart is one cycle
later than the rest to keep the word sum off the age logic.

A prescaler counts ``clk`` cycles while ``sched_en_i`` is high and gives a
tick every ``PRESCALE.CYCLES + 1`` cycles. It is reloaded while the
scheduler is disabled, so the first tick falls in the ``CYCLES + 1``-th
cycle with ``sched_en_i`` high, and ages hold their values while the
scheduler is disabled. At each tick the age of every enabled item is
incremented. When the incremented age would reach ``PERIOD.TICKS`` or
more, and the period is not 0, the item misses its period: the age goes to
zero instead, ``LATE`` is set and a fault event is queued. A late item
misses again after every further period until it is covered. With
``PERIOD`` at 0 an age stops at 65,535. A disabled item has its age and
``LATE`` held at zero and its queued event dropped.

Full coverage and a tick in the same cycle leave the item's age at zero.

Period-miss fault
~~~~~~~~~~~~~~~~~

mb_rts drives the non-fatal source ``MB_SRC_RTS_PERIOD``. Each item has
one queue bit, and queued events leave one per cycle with code
``MB_CODE_RTS_PERIOD`` and item = the item number. They leave in item
order, starting above the item reported last and wrapping, so that
frequent misses of low items cannot hold back a high one. After reset
the first event taken is the lowest queued item. An event leaves two
cycles after the tick that caused it when nothing else is queued. A miss
of an item whose previous event is still queued is merged with it, which
can only happen with a period shorter than 20 cycles.

``flt_cause`` is high while any item is ``LATE`` and in every event
cycle, so software can clear the fault status only once every late item
has been covered again.

Interactions
~~~~~~~~~~~~

- A software LBIST, MBIST or POST start is refused by mb_seq while the
  scheduler is enabled, so a software run never runs between the slices
  of a window. Software stops the scheduler with a stop key first, and
  the running slice is aborted.
- A supply fault disables the scheduler in mb_seq. It stays disabled,
  with every item's state kept, until software enables it again with a
  key.
- A slice never uses fault insertion, diagnostic mode or the compare
  self-check.
- A warm reset clears the rotation, every resume address and every age.
  A memory word left dirty is restored by its collar, and an isolated
  domain is released by mb_lbist before any run can start.
