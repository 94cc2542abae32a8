Boot-image reader (window 8)
----------------------------

mb_crc reads the boot image over AHB-Lite and checks its CRC-32. The image
is ``IMG_LEN`` bytes long starting at ``IMG_BASE``. Its last four bytes are
the trailer, a little-endian word that holds the CRC-32 of every byte
before it. The CRC is the one that Python's ``zlib.crc32`` computes: the
reflected polynomial 0x04C11DB7, initial value and final XOR 0xFFFFFFFF.
Byte 0 of each word is on ``HRDATA[7:0]`` and is taken first, so the
engine folds in 32 bits per cycle.

The engine is started by the run arbiter (the IMG stage of POST, or a keyed
IMG run) through the engine handshake. Base, length and retry count are
copied when the run starts, so writes during a run apply to the next one.

Registers
~~~~~~~~~

Offsets are bytes inside the window. Reset values are those after either
reset. Every register is 32 bits and ignores writes to its read-only bits.

.. list-table::
   :header-rows: 1
   :widths: 10 16 12 10 10 42

   * - Offset
     - Register
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ``IMG_BASE``
     - [31:0]
     - RW
     - 0
     - Byte address of the first word of the image
   * - 0x004
     - ``IMG_LEN``
     - [31:0]
     - RW
     - 0
     - Image length in bytes, trailer included
   * - 0x008
     - ``IMG_RETRY``
     - [3:0]
     - RW
     - 2
     - Retries of one burst after an ERROR response (0 to 15)
   * - 0x00C
     - ``IMG_STATUS``
     - [0] ``BUSY``
     - RO
     - 0
     - A run is in progress
   * -
     -
     - [1] ``DONE``
     - RO
     - 0
     - A run has ended since the last start or reset
   * -
     -
     - [4:2] ``STATUS``
     - RO
     - 0
     - Result status of the last run (``MB_ST_*``)
   * -
     -
     - [15:8] ``CODE``
     - RO
     - 0
     - Result code of the last run (``MB_CODE_*``)
   * -
     -
     - [19:16] ``RETRIES``
     - RO
     - 0
     - Retries in the last run (each re-issue of a burst after an ERROR
       counts one), saturating at 15
   * - 0x010
     - ``IMG_CRC``
     - [31:0]
     - RO
     - 0
     - CRC-32 computed over the image, final XOR applied
   * - 0x014
     - ``IMG_TRAILER``
     - [31:0]
     - RO
     - 0
     - Trailer word as read from the image
   * - 0x018
     - ``IMG_ERR_ADDR``
     - [31:0]
     - RO
     - 0
     - Address of the transfer that took the last ERROR response

A start clears ``DONE``, ``STATUS``, ``CODE``, ``RETRIES``, ``IMG_CRC``,
``IMG_TRAILER`` and ``IMG_ERR_ADDR``. ``STATUS`` and ``CODE`` are written in
the ``done`` cycle. ``IMG_CRC`` and ``IMG_TRAILER`` are written only when
the trailer has been read, so they stay zero after a config error, a bus
error or an abort. ``IMG_ERR_ADDR`` is written at every ERROR response.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Status
     - Code
     - Cause
   * - ``MB_ST_PASS``
     - ``MB_CODE_NONE``
     - ``IMG_CRC`` equals ``IMG_TRAILER``
   * - ``MB_ST_FAIL``
     - ``MB_CODE_IMG_CRC``
     - ``IMG_CRC`` differs from ``IMG_TRAILER``
   * - ``MB_ST_FAIL``
     - ``MB_CODE_IMG_BUS``
     - An ERROR response with no retry left for its burst
   * - ``MB_ST_FAIL``
     - ``MB_CODE_IMG_CFG``
     - At start: ``IMG_LEN`` is not a multiple of 4 or is below 8,
       ``IMG_BASE`` is not word aligned, or the image runs past address
       0xFFFFFFFF
   * - ``MB_ST_ABORTED``
     - ``MB_CODE_NONE``
     - Abort before the last word was issued

The result unit is ``MB_UNIT_CRC`` and the item is always zero. A failure
with ``MB_CODE_IMG_CRC`` or ``MB_CODE_IMG_BUS`` raises a one-cycle event on
source ``MB_SRC_IMG`` (fatal), and one with ``MB_CODE_IMG_CFG`` on
``MB_SRC_IMG_CFG`` (non-fatal), both in the ``done`` cycle with the same
code. The cause of either source is high only in that cycle, because the
fault belongs to the run and not to a condition that persists. A config
error ends the run with ``done`` in the cycle after ``start`` and no bus
transfer.

Bus transfers
~~~~~~~~~~~~~

The image is read as ``IMG_LEN / 4`` words at increasing addresses, every
word exactly once unless a burst is retried. We use two kinds of transfer:

- SINGLE transfers (NONSEQ, ``HBURST`` = SINGLE) from the base up to the
  next 64-byte boundary, and for the words left after the last full burst.
- INCR16 bursts (NONSEQ then 15 SEQ, ``HBURST`` = INCR16) starting on a
  64-byte boundary while at least 16 words remain. Such a burst never
  crosses a 1 KiB boundary.

A run whose base is 64-byte aligned and whose length is a multiple of 64
therefore uses bursts only. Address and data phases overlap, and the next
transfer (SEQ, or the NONSEQ of the next burst or SINGLE) is driven in the
cycle after the previous address phase is accepted. With no wait states a
word is read every cycle, and with one wait state every second cycle.
There is no IDLE cycle between transfers of a run and no BUSY transfer.
``HSIZE`` is word, ``HPROT`` is 4'b0011, and ``HWRITE``, ``HMASTLOCK`` and
``HWDATA`` are zero.

The first address phase is driven in the cycle after ``start``. The
``done`` pulse comes two cycles after the cycle in which the trailer's data
phase ends (``HREADY`` high with OKAY). A run of ``N`` words with no ERROR
response and ``w`` wait states per transfer therefore ends with ``done``
``N * (w + 1) + 3`` cycles after ``start``.

ERROR responses and retries
~~~~~~~~~~~~~~~~~~~~~~~~~~~

On an ERROR response the engine drives IDLE in the second cycle of the
response, which cancels any address phase that was waiting, including the
first transfer of the next burst. The data of the failing transfer and of
every earlier beat of its burst is discarded, and the CRC returns to its
value at the start of that burst. A SINGLE transfer counts as a burst of
one. If the burst still has a retry, its first transfer (NONSEQ, with the
same ``HBURST``) is driven in the cycle after the second error cycle.
Otherwise ``done`` comes in that cycle, with ``MB_CODE_IMG_BUS``.

Each burst starts with ``IMG_RETRY`` retries, so a burst that takes
``IMG_RETRY + 1`` ERROR responses fails the run, while errors spread over
different bursts do not add up.

Abort and reset
~~~~~~~~~~~~~~~

An abort stops the run at the next burst boundary. A SINGLE transfer that
has been issued, or the rest of an INCR16 burst, completes first, because
AHB-Lite does not let a master end a fixed-length burst early except after
an ERROR response. ``done`` with ``MB_ST_ABORTED`` follows three cycles
after the last data phase has ended. An ERROR response during that time is
not retried and does not change the result. If the trailer has already been
issued when the abort rises, the run ends with its own result.

The freeze of a warm reset stops new bursts in the same way. The internal
reset follows the freeze after two cycles, which is shorter than most
bursts, so a warm reset can still end an INCR16 burst early and the slave
then sees IDLE in the middle of it. The engine and its registers return to
their reset values, and the image memory must accept such a burst end.
