Logic self-test, windows 6 and 7 (mb_lbist, mb_pm)
--------------------------------------------------

mb_lbist runs the scan self-test of the logic domains. It takes interval
records from a control memory, isolates the domains of the run, drives
their scan-enables and clock-gate enables, and hands the pattern
generation and compaction to mb_pm, which holds one lane per domain and
the seed, golden and X-mask tables. Window 6 (offsets from ``0x6000``)
belongs to mb_lbist and window 7 (offsets from ``0x7000``) to mb_pm.

We use the following names below. ``L[d]`` is the programmed chain length
of domain ``d`` (1 to 256), ``Lmax`` the largest ``L[d]`` of the domains
in the run, ``NCHAIN`` the chains per domain (64 large, 16 small) and
``e = 4*segment + domain`` the index of the seed and golden tables.

Pattern source and compactor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every lane has a 32-bit PRPG ``P[31:0]``, a 64-bit MISR ``M[63:0]``, an
X-mask register of ``NCHAIN`` bits and a shadow copy of ``P`` and ``M``.
A Python model that follows the rules in this section gives the same
signatures bit for bit.

PRPG
  A Fibonacci LFSR that shifts towards the MSB. One step is::

    fb = P[31] ^ P[21] ^ P[1] ^ P[0]
    P  = ((P << 1) & 0xFFFFFFFF) | fb

  Its characteristic polynomial is x^32 + x^31 + x^30 + x^10 + 1, the
  reciprocal of the primitive x^32 + x^22 + x^2 + x + 1, so the period is
  2^32 - 1 for every non-zero seed. Bit ``i`` of a seed register loads
  ``P[i]``. A zero seed would hold the PRPG at zero, so a run that would
  load one is refused at its start (see *Runs*).

Phase shifter
  Chain ``c`` (0 to ``NCHAIN-1``) receives the XOR of three PRPG bits.
  With ``a = c mod 32`` and ``b = c div 32``::

    t0 = a
    t1 = (5*a + 2 + 3*b) mod 32
    t2 = (13*a + 6 + 11*b) mod 32
    si[c] = P[t0] ^ P[t1] ^ P[t2]

  The three taps of a chain are distinct and no two chains share a tap
  set. ``si[c]`` is computed from the PRPG state before the step of the
  same shift cycle.

Shift cycle
  In every shift cycle in which domain ``d`` shifts, its lane does the
  following, in this order, from the state at the start of the cycle:

  1. chain ``c`` (in the active half, see low-power shift) takes ``si[c]``
     as its new scan-in bit;
  2. if the shift is compacted, the MISR takes the bit ``so[c]`` that the
     chain presents at its scan-out before this shift (the bit nearest
     scan-out first, so the first compacted bit of a chain is the one its
     last flop captured);
  3. the PRPG steps once.

  A lane whose domain does not shift in a cycle (a shorter chain that has
  finished, see the run rules) does nothing in that cycle.

X-mask
  Each interval record selects one of the four X-masks of the domain.
  Mask bit ``c`` set to 1 masks chain ``c``: the MISR takes 0 in place of
  ``so[c]``. A masked chain still shifts and still receives ``si[c]``.

MISR
  One step with the input word ``D[63:0]`` is::

    fb = M[63] ^ M[62] ^ M[60] ^ M[59]
    M  = (((M << 1) & 0xFFFFFFFFFFFFFFFF) | fb) ^ D

  Its characteristic polynomial (``D`` zero) is x^64 + x^4 + x^3 + x + 1,
  which is primitive. ``D[c] = so[c] & ~mask[c]`` for ``c < NCHAIN``, and
  ``D[c] = 0`` for ``c >= NCHAIN`` (bits 16 to 63 in the small build). In
  a low-power pass ``D[c]`` is also 0 for every chain of the inactive
  half.

Compacted cycles
  The load shift at the start of an interval is not compacted (its PRPG
  steps still count). Every other shift of the interval is compacted,
  including the unload shift at its end. Capture and idle cycles do
  nothing to the PRPG or the MISR.

Low-power shift
  A record with the low-power bit shifts in two passes. Pass A shifts
  chains ``0..NCHAIN/2-1`` for ``L[d]`` cycles, then pass B shifts chains
  ``NCHAIN/2..NCHAIN-1`` for ``L[d]`` cycles. The PRPG steps in every
  cycle of both passes (``2*L[d]`` steps), so in pass B the upper half
  receives ``si[c]`` of the PRPG states that follow pass A. In a compacted
  shift the MISR steps in every cycle of both passes, with ``D`` limited
  to the active half.

Capture
  One capture cycle, or two back-to-back for launch-on-capture, with
  scan-enable low and both halves of the domain clocked. The scan chains
  capture the circuit's response. Neither PRPG nor MISR changes.

Segment start
  At the start of every segment the lane loads ``P = SEED[e]`` and clears
  ``M`` to 0. A continue that resumes inside a segment loads ``P`` and
  ``M`` from the shadow instead.

Shadow
  The shadow takes ``P`` and ``M`` at the end of every interval (after the
  last compacted bit of the unload shift) and at the start of every
  segment, so it always holds the state from which the next interval
  starts.

Putting these together, for a record with ``n`` patterns an interval of
domain ``d`` is: one load shift (``L[d]`` PRPG steps, not compacted), then
``n`` times a capture followed by a compacted shift of ``L[d]`` cycles (the
``n``-th of these is the unload shift). A segment with ``k`` records and
a normal-shift domain takes ``sum over records of (n + 1) * L[d]`` PRPG
steps and ``sum of n * L[d]`` MISR steps.

Signature compare
~~~~~~~~~~~~~~~~~

At the end of every segment each lane's MISR is compared with
``GOLDEN[e]``. A mismatch fails the run with ``MB_CODE_LB_MISR``, item =
domain, and records the segment and domain in ``STATUS``. In a diagnostic
run the MISR is compared after every interval with ``GOLDEN[k]``, where
``k`` counts the intervals of the run from 0, and the segment-end compare
is not made. The MISR is not cleared between the intervals of a segment.

Fault insertion (mode bit 5, software runs and self-checks only) inverts
bit 0 of the golden value in the first compare of the run, which must
then fail. A slice never inserts a fault.

The compare self-check (mode bit 6) scans no chain and needs no
isolation. For every domain of ``RUN_CFG.DOMAINS`` and every segment, the
lane compares ``GOLDEN[e]`` with itself, which must match, and with
``GOLDEN[e] ^ 1``, which must mismatch. The checks run in the order
domain, then segment, both ascending, matched compare first. Any other
answer fails the run with ``MB_CODE_SELFCHK``, item = domain. With fault
insertion, the first matched compare sees the inverted bit and the
self-check fails.

Runs
~~~~

A run is started through the engine handshake of *Internal interfaces*
with mode bits [3:2] run mode (0 restart, 1 continue, 2 preload from
segment), [4] diagnostic, [5] fault insertion and [6] compare self-check.
Bits [6:4] count only in software runs. A run walks the segments of its
segment mask in ascending order, and inside a segment the records from
``START`` to ``START + COUNT - 1``, one interval per record.

.. list-table::
   :header-rows: 1
   :widths: 14 22 22 42

   * - Owner
     - Domains
     - Segments
     - Start point
   * - POST
     - pairs (0,1) then (2,3), domain 0 alone in the small build
     - ``SEG_MASK.POST``
     - always restart, for each pair
   * - Software
     - ``RUN_CFG.DOMAINS``
     - ``SEG_MASK.SW``
     - restart: lowest segment of the mask. Continue: the lane's resume
       point. Preload: ``RUN_CFG.PRELOAD``, then the mask's segments above
       it
   * - Slice
     - ``slice_dom_i``
     - ``slice_seg_i`` alone
     - with run mode continue, the lane's resume point if the lane was last
       used by a slice in the same segment, otherwise the first interval of
       that segment

Every lane keeps a resume point (segment, interval, owner) and a shadow
of its PRPG and MISR. A run writes its owner into the lanes of its
domains when it starts a segment, and moves the resume point after every
completed interval. After the last interval of the mask the resume point
goes back to the lowest segment of the mask. A resume point with
interval 0 reseeds, and any other resumes from the shadow. An abort
therefore leaves the last completed interval as the continue point, and a
failing segment compare leaves the failing interval as the point.

The following rules apply:

- ``RUN_CFG.INTERVALS`` (software runs only) ends the run after that many
  intervals, with ``MB_ST_PASS`` and without a segment compare if it stops
  inside a segment. Zero means no limit.
- ``TIMEOUT`` is loaded at the start and counts every cycle from the
  third cycle after ``start``, two cycles before ``iso_req_o`` rises, to
  the start of the exit path. Reaching zero fails the run with
  ``MB_CODE_LB_TIMEOUT`` through the exit path, unless the run ends or
  finds a failure of its own in that cycle, which then stands alone. A
  run that times out therefore leaves (cycle ``a`` of the exit path) in
  cycle ``start`` + ``TIMEOUT`` + 2. In a POST of two pairs the count goes on
  while the first pair exits. Reaching zero there fails the run with
  ``MB_CODE_LB_TIMEOUT`` in the same way, the first pair's exit ends the
  run, and the second pair is not isolated. A value of zero disables it.
- A domain of a pair that has a shorter chain stops shifting after
  ``L[d]`` cycles of every shift phase. Its PRPG and MISR do not move
  while it waits, so its signature does not depend on its partner.
- Abort (stop key, preempted slice or the sequencer's abort) leaves from
  any cycle of the run through the exit path. Busy falls at most
  ``R + 7`` cycles after abort rises, where ``R`` is the domain reset
  length, so at most 39 cycles. The bound does not depend on
  ``iso_ack_i``, because an exit that only withdraws a request does not
  wait for the acknowledge (see *Isolation*).
- An abort that rises after the run has left on its own, while its exit
  path runs, does not shorten the exit path. The clocks stop, the domain
  reset and the release of the clamps and the request all complete
  before ``done``.
- The run reports ``MB_ST_ABORTED`` for an abort that rises in any cycle
  up to and including the cycle before ``done``, which is ``a + 5 + R``
  in the exit timeline below. An abort that rises in the ``done`` cycle
  leaves the run's own result. A run that has already failed keeps its
  failure, and so does a compare self-check. So does a run that finds a
  failure in the cycle the abort rises (a failing compare, a bad segment
  or record, or an isolation timeout), with that failure's code, item and
  single fault event.
- A compare self-check needs no isolation and cannot be aborted. It ends
  within 48 cycles of its start.
- Writes to ``RECORD``, ``SEG_DESC``, ``CHAIN_LEN``, the other
  configuration registers and every window 7 table are ignored while the
  engine is busy. ``STATUS`` can be cleared at any time.

A run fails at start, before any isolation, with one of these codes
(source ``MB_SRC_LOGIC_CFG``). Where several apply, the upper row of the
table wins. The item is 0, except for ``MB_CODE_LB_CFG_SEED``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Code
     - Cause
   * - ``MB_CODE_LB_CFG_DOM``
     - Software run with no domain, more than two, or a domain outside
       the build. Slice domain outside the build
   * - ``MB_CODE_LB_CFG_DIAG``
     - Diagnostic run with other than one domain, or ``INTERVALS`` 0 or
       above 16
   * - ``MB_CODE_LB_CFG_OWNER``
     - Software continue on a lane whose owner is not software
   * - ``MB_CODE_LB_CFG``
     - Run mode 3, empty software or POST mask on restart, continue of two
       lanes at different points, slice segment not in ``SEG_MASK.SERVICE``
   * - ``MB_CODE_LB_CFG_SEED``
     - A zero ``SEED[e]`` for a segment that the run will load and a domain
       of the run. The item is the lowest such domain

A compare self-check is checked only for ``MB_CODE_LB_CFG_DOM``, with
``RUN_CFG.DOMAINS`` as for a software run.

A segment counts as loaded when the run starts it from its seed. That
gives the following sets:

- Restart, software or POST: every segment of the mask. POST checks every
  domain of the build at its start, both pairs in the large build.
- Preload: ``RUN_CFG.PRELOAD`` and the segments of ``SEG_MASK.SW`` above
  it.
- Continue: the segments of ``SEG_MASK.SW`` above the resume segment, and
  the resume segment itself if the resume point is interval 0.
- Slice: ``slice_seg_i``, unless the slice resumes inside it from the
  shadow.

``RUN_CFG.INTERVALS`` is not taken into account, so a segment that the
limit would leave unreached still counts. The compare self-check loads no
seed.

``MB_CODE_LB_CFG`` is also raised during a run, through the exit path,
for a segment with ``COUNT`` 0 or ``START + COUNT`` above 64 and for a
record with zero patterns.

Unit ports
~~~~~~~~~~

Besides the scan, isolation, register bus and engine handshake ports
named in *Macon-BIST interface specification* and *Internal interfaces*,
mb_lbist has these:

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``slice_dom_i``, ``slice_seg_i``
     - in
     - 2, 2
     - Domain and segment of a slice, valid with ``start`` when the owner
       is ``MB_OWN_SLICE``
   * - ``lane_state_o``
     - out
     - 10*NDOM
     - Per domain ``{owner[1:0], interval[5:0], segment[1:0]}``, the
       lane's resume point
   * - ``flt_evt_o``, ``flt_cause_o``
     - out
     - 3
     - Bit 0 ``MB_SRC_LOGIC``, bit 1 ``MB_SRC_LOGIC_CFG``, bit 2
       ``MB_SRC_SELFCHK``
   * - ``flt_code_o``, ``flt_item_o``
     - out
     - 24
     - Code and item of bit ``i`` at ``[8i+7:8i]``
   * - ``lb_rb_rdata_o``, ``lb_rb_err_o``
     - out
     - 32, 1
     - Read data and error of window 6
   * - ``pm_rb_rdata_o``, ``pm_rb_err_o``
     - out
     - 32, 1
     - Read data and error of window 7

``rb_sel_i[0]`` selects window 6 and ``rb_sel_i[1]`` window 7.

Results and fault events
~~~~~~~~~~~~~~~~~~~~~~~~

The result unit is ``MB_UNIT_LBIST``.

.. list-table::
   :header-rows: 1
   :widths: 24 12 18 46

   * - Code
     - Status
     - Source
     - Item
   * - none
     - PASS, ABORTED
     - none
     - 0
   * - ``MB_CODE_LB_MISR``
     - FAIL
     - ``MB_SRC_LOGIC``
     - failing domain; diagnostic: interval in [7:4], domain in [1:0]
   * - ``MB_CODE_LB_TIMEOUT``
     - FAIL
     - ``MB_SRC_LOGIC``
     - 0
   * - ``MB_CODE_LB_ISO_TO``
     - FAIL
     - ``MB_SRC_LOGIC``
     - domain
   * - ``MB_CODE_LB_CFG*``
     - FAIL
     - ``MB_SRC_LOGIC_CFG``
     - 0; domain for ``MB_CODE_LB_CFG_SEED``
   * - ``MB_CODE_SELFCHK``
     - FAIL
     - ``MB_SRC_SELFCHK``
     - domain

The fault event is a one-cycle pulse when the failure is found, before
the exit path. ``cause`` equals the event.

Timeline
~~~~~~~~

Cycles are counted at the ports. Scan-in, scan-enable and the clock-gate
enables leave from flops in the same cycle, and scan-out is registered
before it reaches the MISR.

A pattern with ``pre`` and ``post`` idle cycles and ``n_cap`` capture
pulses (1, or 2 for launch-on-capture) is, starting with its shift:

.. list-table::
   :header-rows: 1
   :widths: 30 12 12 46

   * - Phase
     - ``scan_en_o``
     - ``cg_en_o``
     - Cycles
   * - Shift
     - 1
     - 1 for the first ``L[d]`` cycles
     - ``Lmax``, or ``2*Lmax`` for low-power shift
   * - Scan-enable switch
     - 0
     - 0
     - 1
   * - Pre-capture idle
     - 0
     - 0
     - ``pre``
   * - Capture
     - 0
     - 11
     - ``n_cap``
   * - Post-capture idle
     - 0
     - 0
     - ``post``
   * - Scan-enable switch
     - 1
     - 0
     - 1

A pattern period is ``Lmax + pre + post + n_cap + 2`` cycles. In a
low-power shift ``cg_en_o`` is 01 in pass A and 10 in pass B, and pass B
starts ``Lmax`` cycles after pass A.

Between intervals and at run start, scan-enable stays high with the
clocks off while the next record, X-mask or seed is fetched. The first
two rows below count the cycles without shift between the last shift
cycle of one phase and the first shift cycle of the next. The other rows
give the distance between two events, so an event in cycle ``t`` followed
by one in cycle ``t + 3`` counts as 3.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Gap
     - Large build
     - Small build
   * - Interval to interval inside a segment
     - 13
     - 11
   * - Segment end (compare, reseed) to next segment
     - 28
     - 23
   * - ``start`` to ``iso_req_o``
     - 5
     - 5
   * - ``iso_ack_i`` rise to ``clamp_o`` and ``test_mode_o``
     - 3
     - 3
   * - Last domain clamped to ``scan_en_o`` rise
     - 2
     - 2
   * - ``scan_en_o`` rise to first load shift
     - 17
     - 13

These figures do not depend on which domains the run holds. mb_pm
serves the domains of a request in the order of their rank in the run,
not of their number, so a fetch or compare for domain 3 takes as long as
one for domain 0. A continue that resumes from the shadow restores the
lanes in the time a reseed takes, so the last row holds for it too. A
diagnostic run adds the compare at every interval boundary.

The exit path runs the same way for done, failure, stop, abort,
preemption and timeout. With the engine leaving its run in cycle ``a``
(the abort cycle for an abort that cuts the run short) and ``R`` the
domain reset length:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - ``scan_en_o`` and ``cg_en_o`` low, ``dom_rst_n_o`` low
     - ``a + 2``
   * - ``dom_rst_n_o`` high, ``test_mode_o`` low
     - ``a + 2 + R``
   * - ``clamp_o`` low
     - ``a + 3 + R``
   * - ``iso_req_o`` low
     - ``a + 4 + R``
   * - ``done``
     - ``a + 6 + R``

A POST run exits the first pair completely, then isolates the second.

Isolation
~~~~~~~~~

Each domain has its own isolation sequencer. It raises ``iso_req_o`` only
once the synchronized acknowledge is low, and clamps the domain and
raises ``test_mode_o`` once the synchronized acknowledge is high. The
acknowledge must fall (if it is still high) and rise again within
``ISO_TIMEOUT`` cycles of the run's request, or the run fails with
``MB_CODE_LB_ISO_TO``.

A domain is under test from the rise of its clamps. ``test_mode_o``,
``clamp_o``, ``scan_en_o`` and ``cg_en_o`` rise only after the
synchronized acknowledge has been seen high. Every fall of
``clamp_o`` comes after a domain reset of ``R`` cycles (``dom_rst_n_o``
low), given while ``clamp_o`` and ``test_mode_o`` are still high, and
``dom_rst_n_o`` is never low outside the clamps. Only the exit path
releases a clamped domain.

Two cases need care:

- If the run leaves before the acknowledge is seen, the sequencer only
  withdraws ``iso_req_o``. Nothing was clamped, so no reset is given,
  and none is given if the acknowledge rises later. The domain counts as
  released once ``iso_req_o`` is low, and the run ends without waiting for
  the acknowledge. The sequencer then sets the domain's withdrawn flag,
  which holds off every new request for that domain, from a run of any
  owner, until the synchronized acknowledge is low at least two cycles
  after the request fell, or until the ``ISO_TIMEOUT`` count that started
  with the withdrawn request runs out. A run that needs the domain waits
  for the flag to clear, and its own ``ISO_TIMEOUT`` count starts then. It
  still raises no request while the synchronized acknowledge is high, so
  an acknowledge held past that count fails the run with
  ``MB_CODE_LB_ISO_TO``.
- ``iso_req_o``, ``clamp_o`` and the per-domain isolated and withdrawn
  flags sit on the power-on reset and are not written while the freeze is
  high. After a warm reset, a domain whose isolated flag is set runs the
  exit path with its reset (using the reset value of ``DOM_RST``), and a
  domain whose request is still high without clamps is withdrawn as
  above. The isolated flag falls with the clamps, so a warm reset in the
  last cycles of an exit does not reset the domain a second time. A run
  started meanwhile is accepted and waits until every domain is
  released. ``test_mode_o`` is high during that reset.

Registers, window 6
~~~~~~~~~~~~~~~~~~~

Offsets are from ``0x6000``. Fields not listed read as zero and ignore
writes. Every register returns to its reset value on a warm reset.

.. list-table::
   :header-rows: 1
   :widths: 12 14 16 10 10 38

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
   * - ``0x000``
     - ``STATUS``
     - ``DONE``, ``FAIL``, ``TIMEOUT``
     - [0], [1], [2]
     - W1C
     - 0
   * -
     -
     - ``BUSY``
     - [3]
     - RO
     - 0
   * -
     -
     - ``FAIL_SEG``, ``FAIL_DOM``
     - [5:4], [7:6]
     - W1C
     - 0
   * -
     -
     - ``CODE``, ``ITEM`` of the last result
     - [15:8], [23:16]
     - RO
     - 0
   * - ``0x004``
     - ``SEG_MASK``
     - ``POST``, ``SERVICE``, ``SW``
     - [3:0], [7:4], [11:8]
     - RW
     - ``0x3``, ``0xC``, ``0x3``
   * - ``0x008``
     - ``RUN_CFG``
     - ``DOMAINS``, ``INTERVALS``, ``PRELOAD``
     - [3:0], [11:4], [13:12]
     - RW
     - ``0x1``, 0, 0
   * - ``0x00C``
     - ``TIMEOUT``
     - cycles, 0 disables
     - [31:0]
     - RW
     - ``0x001C_0000``
   * - ``0x010``
     - ``ISO_TIMEOUT``
     - cycles
     - [15:0]
     - RW
     - ``0x0100``
   * - ``0x014``
     - ``DOM_RST``
     - ``R - 1``
     - [4:0]
     - RW
     - 15 (16 cycles)
   * - ``0x018``
     - ``RESULT``
     - last result word
     - [22:0]
     - RO
     - 0
   * - ``0x020 + 4d``
     - ``CHAIN_LEN``
     - ``L[d] - 1``
     - [7:0]
     - RW
     - 199 (200 flops)
   * - ``0x030 + 4s``
     - ``SEG_DESC``
     - ``START``, ``COUNT``
     - [5:0], [14:8]
     - RW
     - ``MB_LB_SEGMENT_INIT``
   * - ``0x040 + 4d``
     - ``LANE``
     - segment, interval, owner
     - [1:0], [7:2], [9:8]
     - RO
     - 0
   * - ``0x100 + 4r``
     - ``RECORD``
     - see below
     - [25:0]
     - RW
     - ``MB_LB_RECORD_INIT``

``DONE`` is set at the end of every run, cleared at every start and is
the condition for reading signatures. ``FAIL`` is set by a failing
result, ``TIMEOUT`` by ``MB_CODE_LB_TIMEOUT``, and ``FAIL_SEG`` and
``FAIL_DOM`` are written by ``MB_CODE_LB_MISR``. ``lane_state_o`` carries
bits [9:0] of ``LANE`` for every domain, domain ``d`` at ``[10d+9:10d]``.

An interval record is:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - ``PATTERNS``
     - Patterns of the interval, 1 to 65,535
   * - [18:16]
     - ``PRE``
     - Idle cycles before capture
   * - [21:19]
     - ``POST``
     - Idle cycles after capture
   * - [23:22]
     - ``XSEL``
     - X-mask of the domain, ``XMASK[4*d + XSEL]``
   * - [24]
     - ``LOC``
     - Launch-on-capture, two capture pulses
   * - [25]
     - ``LP``
     - Low-power shift

Registers, window 7
~~~~~~~~~~~~~~~~~~~

Offsets are from ``0x7000``. Every table is written a 32-bit word at a
time, and 64-bit entries have their low word first.

.. list-table::
   :header-rows: 1
   :widths: 18 16 14 12 40

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
   * - ``0x000 + 4e``
     - ``SEED[e]``
     - [31:0]
     - RW
     - ``MB_PM_SEED_INIT``
   * - ``0x080 + 8e``, ``+4``
     - ``GOLDEN[e]``
     - [63:0]
     - RW
     - ``MB_PM_GOLDEN_INIT`` (large), ``MB_PM_GOLDEN_SMALL_INIT`` (small)
   * - ``0x100 + 8i``, ``+4``
     - ``XMASK[i]``, ``i = 4*d + select``
     - [NCHAIN-1:0]
     - RW
     - ``MB_PM_XMASK_INIT``
   * - ``0x180 + 8d``, ``+4``
     - ``SIG[d]``
     - [63:0]
     - RO
     - 0

``SIG[d]`` reads the lane's MISR while ``STATUS.DONE`` is set. Otherwise it
reads as zero with ``rb_err`` (PSLVERR). The X-mask bits above
``NCHAIN`` read as zero.

Reset contents
~~~~~~~~~~~~~~

The control memory, segment descriptors, seeds and X-masks come from the
generated include ``mb_lbist_tables.vh``, and the goldens from
``mb_pm_golden.vh``, which the LBIST model writes as two 16 x 64-bit
localparams (entry ``e`` at bits ``[64e+63:64e]``), one for each build.
The reset program is:

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Segment
     - Records
     - Content
   * - 0
     - 0 to 7
     - 256 patterns each, 2 idle cycles each side, one capture, normal
       shift
   * - 1
     - 8 to 15
     - As segment 0, with launch-on-capture
   * - 2
     - 16 to 23
     - 32 patterns each, low-power shift
   * - 3
     - 24 to 31
     - As segment 2, with launch-on-capture

Records 32 to 63 hold 16 patterns each and are not used. All X-masks are
zero. With 200-flop chains the POST program takes 8 x (200 + 256 x 207)
plus 8 x (200 + 256 x 208) shift and capture cycles per pair, plus the
gaps above, which fits the logic stage budget of 1.71 M cycles for two
pairs. The unit testbench (plusarg ``+budget``) measures 1,706,785 cycles
from ``start`` to ``done`` for the large build's POST run.
