Supply digest (window 3)
------------------------

mb_sup measures the supply rails through the chip's 12-bit SAR ADC. It is
the only driver of the ADC port and never has more than one conversion in
flight. Each measurement of a rail takes 16 samples, sorts them, and turns
the median into a signed deviation from the rail's nominal code in per-mil,
which is compared against the rail's window.

The SUP stage of POST checks the rails in a programmed order and fails at
the first rail that is out of its window. Once a SUP run has passed, the
rails it passed are monitored round-robin in the background, with
hysteresis, until the next reset. Monitoring is not a run, so ``busy``
covers only stage runs.

Measurement
~~~~~~~~~~~

A conversion is a one-cycle ``adc_start_o`` with the rail number on
``adc_chan_o``, answered by a one-cycle ``adc_done_i`` with the result on
``adc_data_i``. The next conversion starts two cycles after the previous
``adc_done_i``, so with an ADC that answers 96 cycles after the start a
conversion takes 98 cycles. ``adc_chan_o`` holds its value until the next
start. A conversion that has not been answered ``SUP_TIMEOUT`` cycles after
its start pulse has timed out (``adc_done_i`` in the cycles 1 to
``SUP_TIMEOUT`` after the start is accepted). An ``adc_done_i`` with no
conversion in flight is ignored. No conversion starts in the first 255
cycles after either reset is released, so that a conversion started before
a warm reset cannot be taken as the answer to a new one.

From the 16 samples of one rail we take the 8th and 9th smallest and add
them. Their sum ``S`` is twice the median as NumPy's ``median`` returns it,
so no half-LSB is lost. With the rail's nominal code ``NOM``:

- ``D = S - 2 * NOM`` (signed)
- ``M = floor((1000 * |D| + NOM) / (2 * NOM))``, limited to 2047
- ``DEV = M`` if ``D`` is positive, ``-M`` otherwise

``DEV`` is ``1000 * (median - NOM) / NOM`` rounded to the nearest integer,
with halves rounded away from zero. A testbench can compute it with
integers from ``S = round(2 * numpy.median(samples))``.

A rail is inside its window when ``|DEV| <= WINDOW``. A result with
``DEV`` below zero reports ``MB_CODE_SUP_LOW`` and above zero
``MB_CODE_SUP_HIGH``.

Registers
~~~~~~~~~

Offsets are bytes inside the window. ``r`` is the rail number, from 0 to
``NRAIL - 1``. Registers of rails at or above ``NRAIL`` read as zero. All
registers return to their reset values on a warm reset, except the ``OUT``
flags (see Fault events).

.. list-table::
   :header-rows: 1
   :widths: 14 16 14 8 12 36

   * - Offset
     - Register
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ``SUP_CTRL``
     - [0] ``MON_EN``
     - RW
     - 1
     - Background monitoring allowed
   * - 0x004
     - ``SUP_ORDER``
     - [3k+2:3k] ``ENTRY`` k
     - RW
     - k
     - Rail checked in position k of the SUP stage (k = 0 to 7)
   * -
     -
     - [27:24] ``COUNT``
     - RW
     - ``NRAIL``
     - Number of entries used, 1 to 8
   * - 0x008
     - ``SUP_TIMEOUT``
     - [15:0]
     - RW
     - 256
     - Conversion timeout in ``clk`` cycles
   * - 0x00C
     - ``SUP_STATUS``
     - [0] ``BUSY``
     - RO
     - 0
     - A SUP run is in progress
   * -
     -
     - [1] ``MON_ACTIVE``
     - RO
     - 0
     - Monitoring is converting (armed, enabled and not suspended)
   * -
     -
     - [15:8] ``OUT``
     - RO
     - 0
     - Bit ``r``: rail ``r`` is out (out of its window, or its last
       conversion timed out, see Fault events)
   * -
     -
     - [23:16] ``PASSED``
     - RO
     - 0
     - Bit ``r``: rail ``r`` passed in the current or last run
   * -
     -
     - [31:24] ``MON``
     - RO
     - 0
     - Bit ``r``: rail ``r`` is in the monitored set
   * - 0x010
     - ``SUP_RESULT``
     - [2:0] ``STATUS``
     - RO
     - 0
     - Result status of the last run (``MB_ST_*``)
   * -
     -
     - [15:8] ``CODE``
     - RO
     - 0
     - Result code of the last run
   * -
     -
     - [23:16] ``ITEM``
     - RO
     - 0
     - Result item of the last run
   * - 0x100 + 0x10r
     - ``RAIL_NOM``
     - [11:0]
     - RW
     - 0x800
     - Nominal ADC code of the rail
   * - 0x104 + 0x10r
     - ``RAIL_WIN``
     - [9:0] ``WINDOW``
     - RW
     - by type
     - Half-width of the window in per-mil
   * -
     -
     - [25:16] ``HYST``
     - RW
     - 5
     - Hysteresis in per-mil, used by monitoring only
   * - 0x108 + 0x10r
     - ``RAIL_PARENT``
     - [2:0] ``PARENT``
     - RW
     - 0
     - Rail that must pass earlier in the same SUP run
   * -
     -
     - [3] ``NONE``
     - RW
     - 1
     - The rail has no parent
   * - 0x200 + 0x4r
     - ``RAIL_STAT``
     - [12:0] ``SUM``
     - RO
     - 0
     - ``S`` of the latest measurement (twice the median)
   * -
     -
     - [27:16] ``DEV``
     - RO
     - 0
     - ``DEV`` of the latest measurement, two's complement
   * -
     -
     - [28] ``VALID``
     - RO
     - 0
     - The rail has been measured since reset
   * -
     -
     - [29] ``OUT``
     - RO
     - 0
     - Same as ``SUP_STATUS.OUT`` bit ``r``

``RAIL_STAT`` is written at the end of every measurement, by a run or by
monitoring. Bits not listed read as zero. The reset value of ``WINDOW``
follows the rail type:

.. list-table::
   :header-rows: 1
   :widths: 30 30 20 20

   * - Rails, large build
     - Rails, small build
     - Type
     - ``WINDOW``
   * - 0, 1, 2
     - 0
     - Core
     - 30
   * - 3, 4, 5
     - 1
     - I/O
     - 50
   * - 6, 7
     - 2, 3
     - Analog
     - 20

``SUP_ORDER`` resets to 0x08FAC688 in the large build and 0x04FAC688 in the
small one. ``COUNT`` and the entries are copied when a run starts.
``RAIL_NOM``, ``RAIL_WIN`` and ``RAIL_PARENT`` are read after the 16th
sample of a measurement, and ``SUP_TIMEOUT`` when a conversion starts.

SUP run
~~~~~~~

A start while monitoring has a conversion in flight waits for that
conversion to end and discards the rail's partial samples. Then the run
checks its copy of ``SUP_ORDER`` and measures the rails of entries 0 to
``COUNT - 1``, one after another. With no conversion in flight, and
outside the quiet time after reset, the first conversion starts three cycles
after ``start``. A run clears ``PASSED`` when
it starts.

Each measurement is evaluated in order as below, and the first check that
fails ends the run with ``MB_ST_FAIL`` and that rail as the item:

#. ``RAIL_NOM`` is zero, or the parent (unless ``NONE``) is not yet in
   ``PASSED``: ``MB_CODE_SUP_CFG``. A rail that is its own parent, or
   whose parent comes later in the order, always fails this way.
#. ``|DEV| > WINDOW``: ``MB_CODE_SUP_LOW`` or ``MB_CODE_SUP_HIGH``.
#. Otherwise the rail's bit is set in ``PASSED``.

A conversion timeout ends the run with ``MB_CODE_SUP_ADC_TO`` and the rail
of that conversion. ``COUNT`` of 0 or above 8, or an entry at or above
``NRAIL`` (small build), ends the run with ``MB_CODE_SUP_CFG`` and item
0xFF before any conversion, with ``done`` three cycles after ``start``.

After a failure no new conversion starts, and ``done`` comes once no
conversion is in flight and every measurement already taken has been
evaluated. If several failures are found, the run reports the rail that
comes first in the order. When every entry passes, the run ends with
``MB_ST_PASS``, ``MB_CODE_NONE`` and item zero, 23 cycles after the 16th
``adc_done_i`` of the last rail. The reference run of 8 rails with an ADC
that answers in 96 cycles therefore takes 3 + 127 x 98 + 96 + 23 = 12,568
cycles from ``start`` to ``done``.

An abort stops new conversions. ``done`` with ``MB_ST_ABORTED`` follows
once no conversion is in flight and the pipeline is empty, unless the run
had already found its result, which it then reports.

Monitoring
~~~~~~~~~~

A run that passes arms monitoring and sets ``MON`` to its ``PASSED`` set.
A run that fails or is aborted leaves both unchanged. While monitoring is
armed, ``MON_EN`` is set, ``MON`` is not empty and no run is active, the
rails of ``MON`` are measured round-robin in ascending order, 16 samples
each, with conversions back to back. Clearing ``MON_EN`` or starting a run
suspends monitoring at the end of the conversion in flight, and the rail's
partial samples are discarded. Monitoring resumes with that rail, except
after a passing run, which restarts it at the lowest rail of ``MON``. A
conversion that times out discards the rail's partial samples too, and
monitoring goes on with the next rail of ``MON``.

Monitoring applies hysteresis. A rail inside its window goes out when
``|DEV| > WINDOW``. A rail that is out comes back only when
``|DEV| <= WINDOW - HYST``, or when ``DEV`` is zero if ``HYST`` is not
below ``WINDOW``. A rail whose ``OUT`` bit was set by a timeout is out in
the same sense and comes back by the same rule. A run evaluates without
hysteresis and sets ``OUT`` to ``|DEV| > WINDOW``, whatever its earlier
value. A config error leaves ``OUT`` unchanged.

Fault events
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Source
     - Codes
     - Raised
   * - ``MB_SRC_SUP``
     - ``SUP_LOW``, ``SUP_HIGH``
     - In the ``done`` cycle of a failing run, and when a monitored rail
       goes out
   * - ``MB_SRC_SUP``
     - ``SUP_ADC_TO``
     - In the ``done`` cycle of a failing run, and at a timeout during
       monitoring (monitoring then goes on with the next rail)
   * - ``MB_SRC_SUP_CFG``
     - ``SUP_CFG``
     - In the ``done`` cycle of a failing run

The item is the rail number (0xFF for a bad ``COUNT`` or entry). A
monitored rail raises a window event only when it goes out, so a rail
that is already out raises none while it stays out, whether a
measurement or a timeout put it out.
Every timeout raises its own event.

The cause of ``MB_SRC_SUP`` is high while any ``OUT`` bit is set and in
every event cycle, so the supply error cannot be cleared while a rail is
out. A rail's ``OUT`` bit is set by either of:

- a conversion timeout on that rail, in a run or in monitoring, from
  ``SUP_TIMEOUT + 1`` cycles after the start pulse of the conversion,
- a measurement of that rail that finds it out (``|DEV| > WINDOW`` in a
  run, the hysteresis rule above in monitoring).

It is cleared only by a later measurement of the same rail that finds it
inside, that is ``|DEV| <= WINDOW`` in a run, or back under the hysteresis
rule in monitoring. A measurement counts as later only if all 16 of its
conversions started after the rail's last timeout, so a measurement that
was already being evaluated when the timeout came cannot clear it. ``OUT``
changes, and the cause falls if no other rail is out and no event is
being raised, 22 cycles after the 16th ``adc_done_i`` of the measurement.

This holds for a failed SUP stage as well. The failing rail keeps the
cause high until a later run measures it inside its window or monitoring
brings it back. A rail that is neither in a later run nor in ``MON``
keeps the cause high until the power-on reset. ``OUT`` and the cause are
on the power-on reset, and an evaluation does not write ``OUT`` while the
freeze is high, so a warm reset keeps the supply error cause. The cause of
``MB_SRC_SUP_CFG`` is high in its event cycle only.
