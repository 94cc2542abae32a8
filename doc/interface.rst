Macon-BIST interface specification
==================================

Macon-BIST is the self-test subsystem of the radar transceiver. At reset
release, or on a keyed request, it runs the power-on test in five stages
(supplies, clocks, memories, logic and the boot image) and records each
stage in a result bank that survives a warm reset. In service it keeps
monitoring the supplies and clocks, and the run-time scheduler tests one
logic domain or one memory at a time in the gaps between radar frames.
Every fault goes to one fault collector, which drives the safety error
output and the interrupt.

This document gives everything that is seen at the ports and through the
registers. The internal buses between units are described in *Internal
interfaces*, and each unit's register window has its own section below.

Builds
------

``mb_top`` takes one parameter, ``BUILD``. Every size below follows from
it.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Size
     - Large (``BUILD=0``)
     - Small (``BUILD=1``)
   * - Logic domains (``NDOM``)
     - 4
     - 1
   * - Scan chains per domain (``NCHAIN``)
     - 64
     - 16
   * - Memories (``NMEM``) and groups
     - 16 in 4
     - 4 in 1
   * - Supply rails (``NRAIL``)
     - 8
     - 4
   * - Monitored clocks (``NCLK``)
     - 4
     - 2
   * - Run-time scheduler and transparent March
     - yes
     - no

Memories are 4,096 words of 64 bits (``MEM_AW=12``, ``MEM_DW=64``) with
three column address bits. The collar accepts up to 72 bits. Every macro
has two spare rows and two spare columns, set by a serial repair chain
that links all macros.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Signal
     - Use
   * - ``clk``
     - System and test clock, 96 MHz. Everything but the clock-monitor core
       runs on it.
   * - ``clk_ref``
     - 16 MHz internal reference oscillator, free-running. Only the
       clock-monitor core runs on it.
   * - ``mclk_i[k]``
     - Monitored clocks. Each clocks only its own Gray counter.
   * - ``rst_n``
     - Warm reset, active low.
   * - ``rst_ret_n``
     - Power-on reset, active low. It resets everything, including the
       retained state.
   * - ``tck_i``
     - JTAG test clock, up to 50 MHz. Only the TAP runs on it (see *JTAG
       access*).
   * - ``trst_n_i``
     - JTAG test reset, active low. It resets the TAP alone.

A power-on reset (``rst_ret_n`` low) resets every flop of the block
asynchronously. Its release is synchronized in each clock domain.

A warm reset (``rst_n`` low while ``rst_ret_n`` is high) goes through a
reset controller on ``clk``. ``rst_n`` is synchronized (two flops), which
raises an internal freeze and, two ``clk`` cycles later, the internal warm
reset. With ``rst_n`` falling in cycle t, the freeze is high from cycle
t + 3 and the internal reset from t + 5. With ``rst_n`` rising in cycle u,
the internal reset ends in cycle u + 3 and the freeze in u + 4. While the
freeze is high no memory macro is accessed and no retained flop is
written, with two exceptions, so an asynchronous ``rst_n`` edge can never
land inside a write to retained state or to a macro. The exceptions are
single-edge loads from flops that the internal reset, itself a ``clk``
flop, clears at a clock edge, so they cannot be torn either. They go on up
to the internal reset:

- a fatal event sets its status bit in mb_flt and asserts the error flop,
  so a fatal event on any cycle up to the internal reset keeps
  ``err_n_o`` low across the reset;
- a stage failure from mb_seq loads the bank's ``FIRST`` record while it
  is empty, and its own stage record (for IMG, the pending slot) while a
  POST is being recorded.

A warm reset needs a running ``clk`` (from the PLL or, through the
fallback mux, from the oscillator) and ``rst_n`` must stay low for at
least 4 ``clk`` cycles. The
``clk_ref`` domain takes the internal warm reset, and each monitored-clock
counter the ``clk_ref`` reset, through their own reset synchronizers
(asynchronous assertion, synchronous release). The clock monitor's core
therefore enters a warm reset at the ``clk`` edge at which the internal
reset asserts, and keeps running through the freeze.

What a warm reset keeps and what it clears is given unit by unit:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Kept through a warm reset
   * - mb_reg
     - The result bank: run number, stage records of the latest and of the
       previous POST, first-failure record, abort record, pending slot
   * - mb_flt
     - Fatal status bits, the ``err_n_o`` flop and its minimum-active
       timer, so a warm reset never clears the safety error
   * - mb_clk
     - The ``clk_ref`` fatal flop
   * - mb_lbist
     - Per-domain isolation flags, ``iso_req_o`` and ``clamp_o``; after the
       reset the normal exit path, with its domain reset, runs for every
       flagged domain before any run can start
   * - mb_col
     - The transparent-restore record (dirty flag, word, address); after
       the reset the word is written back before functional ready rises
   * - mb_mbist
     - The repair solution file (``STATE``, ``ROWS0`` to ``ROWS15`` and
       ``COLS0`` to ``COLS15`` of window 10). A load cut by the reset
       never updates the macros, so they keep their last complete repair

Everything else returns to its reset value, including every register
that software writes.

Ports
-----

Every output is driven from a flop with three exceptions. ``err_n_o`` is
the AND of two flops, one per clock domain. The APB read response
(``prdata_o``, ``pslverr_o``) is selected from the read-data flops of the
addressed unit. ``fn_ready_o`` is a flop gated by the freeze, so that no
functional request is accepted in the first cycle of a warm reset and then
lost. ``N = NDOM * NCHAIN``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``clk_ref``
     - in
     - 1
     - Clocks
   * - ``rst_n``, ``rst_ret_n``
     - in
     - 1
     - Warm and power-on resets
   * - ``post_en_i``
     - in
     - 1
     - Strap. High at reset release starts the power-on test without a key
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
     - APB4 address
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, bit 0 marks a privileged access
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB4 response
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``haddr_o``
     - out
     - 32
     - AHB-Lite address
   * - ``htrans_o``
     - out
     - 2
     - AHB-Lite transfer type (IDLE, NONSEQ, SEQ)
   * - ``hburst_o``
     - out
     - 3
     - SINGLE or INCR16
   * - ``hsize_o``
     - out
     - 3
     - Always word (3'b010)
   * - ``hwrite_o``, ``hmastlock_o``
     - out
     - 1
     - Always low
   * - ``hprot_o``
     - out
     - 4
     - Always 4'b0011 (data, privileged)
   * - ``hwdata_o``
     - out
     - 32
     - Always zero
   * - ``hready_i``, ``hresp_i``
     - in
     - 1
     - AHB-Lite response
   * - ``hrdata_i``
     - in
     - 32
     - AHB-Lite read data, byte 0 on bits [7:0]
   * - ``adc_chan_o``
     - out
     - 3
     - ADC channel (rail number)
   * - ``adc_start_o``
     - out
     - 1
     - One-cycle conversion start
   * - ``adc_done_i``
     - in
     - 1
     - One-cycle end of conversion
   * - ``adc_data_i``
     - in
     - 12
     - Conversion result, valid with ``adc_done_i``
   * - ``mclk_i``
     - in
     - NCLK
     - Monitored clocks
   * - ``mclk_lock_i``
     - in
     - NCLK
     - PLL lock indications, asynchronous
   * - ``fallback_req_o``
     - out
     - 1
     - High: the chip runs ``clk`` from the oscillator. Driven from
       ``clk_ref`` flops
   * - ``scan_in_o``
     - out
     - N
     - Scan-in of chain ``c`` of domain ``d`` at bit ``d*NCHAIN+c``
   * - ``scan_out_i``
     - in
     - N
     - Scan-out, same order
   * - ``scan_en_o``
     - out
     - NDOM
     - Scan enable per domain
   * - ``cg_en_o``
     - out
     - 2*NDOM
     - Clock-gate enables per domain, bit ``2d`` for chains
       ``0..NCHAIN/2-1`` and bit ``2d+1`` for the upper half. Only used while
       ``test_mode_o[d]`` is high
   * - ``test_mode_o``
     - out
     - NDOM
     - Domain under test: its clock runs from ``cg_en_o``
   * - ``iso_req_o``
     - out
     - NDOM
     - Isolation request
   * - ``iso_ack_i``
     - in
     - NDOM
     - Isolation acknowledge, asynchronous
   * - ``clamp_o``
     - out
     - NDOM
     - Output clamps of the domain
   * - ``dom_rst_n_o``
     - out
     - NDOM
     - Domain reset, active low
   * - ``fn_valid_i``
     - in
     - NMEM
     - Functional request per memory
   * - ``fn_ready_o``
     - out
     - NMEM
     - Functional request accepted when high with ``fn_valid_i``
   * - ``fn_we_i``
     - in
     - NMEM
     - Functional write
   * - ``fn_addr_i``
     - in
     - NMEM*12
     - Functional address, memory ``m`` at bits ``12m+11:12m``
   * - ``fn_wdata_i``, ``fn_wmask_i``
     - in
     - NMEM*64
     - Functional write data and bit write mask (1 writes the bit)
   * - ``fn_rvalid_o``
     - out
     - NMEM
     - Functional read data valid, two cycles after the macro read
   * - ``fn_rdata_o``
     - out
     - NMEM*64
     - Functional read data
   * - ``ram_cs_o``, ``ram_we_o``
     - out
     - NMEM
     - Macro select and write enable
   * - ``ram_addr_o``
     - out
     - NMEM*12
     - Macro address
   * - ``ram_wdata_o``, ``ram_wmask_o``
     - out
     - NMEM*64
     - Macro write data and bit write mask
   * - ``ram_rdata_i``
     - in
     - NMEM*64
     - Macro read data, valid the cycle after a read is presented
   * - ``rep_shift_o``
     - out
     - 1
     - Repair chain shift, one chain bit per ``clk`` cycle
   * - ``rep_sdo_o``
     - out
     - 1
     - Repair chain data into the first chain bit, valid with
       ``rep_shift_o``
   * - ``rep_sdi_i``
     - in
     - 1
     - Repair chain data from the last chain bit, sampled at each shift
   * - ``rep_upd_o``
     - out
     - 1
     - Repair update: every macro copies its chain word into the repair
       latches that its array uses
   * - ``rts_win_i``
     - in
     - 1
     - Radar window: high while the chip may run service slices
   * - ``rts_busy_o``
     - out
     - 1
     - High while a slice owns a domain or memory
   * - ``post_done_o``, ``post_pass_o``
     - out
     - 1
     - Power-on test finished, and passed (PASS or DEGRADED everywhere)
   * - ``clk_degraded_o``
     - out
     - 1
     - A monitored clock has failed and ``clk`` may run from the
       oscillator
   * - ``err_n_o``
     - out
     - 1
     - Safety error, active low. Low during power-on reset
   * - ``irq_o``
     - out
     - 1
     - Interrupt, level
   * - ``tck_i``, ``trst_n_i``, ``tms_i``, ``tdi_i``
     - in
     - 1
     - JTAG test port (see *JTAG access*)
   * - ``tdo_o``, ``tdo_en_o``
     - out
     - 1
     - JTAG test data out and its enable, from ``tck_i`` flops on the
       falling edge
   * - ``jtag_unlock_i``
     - in
     - 1
     - High permits JTAG register accesses, asynchronous

Records and codes
-----------------

Results, stage records and fault events use the codes of
``rtl/include/mb_defs.vh``. A result is ``{status[2:0], unit[3:0],
code[7:0], item[7:0]}``. The item is the rail, clock, memory, domain or
stage that the code refers to. The fatal sources are fixed in hardware,
so software cannot make a fatal fault non-fatal.

.. list-table::
   :header-rows: 1
   :widths: 10 26 10 54

   * - Source
     - Name
     - Fatal
     - Raised by
   * - 0
     - ``MB_SRC_ACCESS``
     - no
     - An unprivileged APB write
   * - 1
     - ``MB_SRC_BUSY``
     - no
     - A refused software start or keyed POST
   * - 2
     - ``MB_SRC_WDOG``
     - yes
     - A stage watchdog of mb_seq, or an engine that did not end within
       the abort limit (``MB_CODE_ENG_HUNG``, item = engine)
   * - 3
     - ``MB_SRC_SUP``
     - yes
     - A rail out of its window, or an ADC conversion timeout
   * - 4
     - ``MB_SRC_SUP_CFG``
     - no
     - A supply configuration error
   * - 5
     - ``MB_SRC_CLK``
     - yes
     - A clock failure (band, loss, ready or lock timeout)
   * - 6
     - ``MB_SRC_CLK_DRIFT``
     - no
     - A clock inside its fail band but outside its drift band
   * - 7
     - ``MB_SRC_CLK_CFG``
     - no
     - A clock-monitor configuration error
   * - 8
     - ``MB_SRC_MEM``
     - yes
     - A March miscompare, or in a repair flow a memory left unrepairable,
       a defective spare or a repair-chain fault
   * - 9
     - ``MB_SRC_MEM_CFG``
     - no
     - A memory over the power budget, or a March configuration error
   * - 10
     - ``MB_SRC_LOGIC``
     - yes
     - A signature mismatch, an LBIST timeout or an isolation timeout
   * - 11
     - ``MB_SRC_LOGIC_CFG``
     - no
     - An LBIST configuration error, including a zero seed for a segment
       that the run will load (``MB_CODE_LB_CFG_SEED``, item = domain)
   * - 12
     - ``MB_SRC_SELFCHK``
     - yes
     - A failed compare self-check
   * - 13
     - ``MB_SRC_IMG``
     - yes
     - A CRC mismatch, or a bus error after the retries
   * - 14
     - ``MB_SRC_IMG_CFG``
     - no
     - An image configuration error
   * - 15
     - ``MB_SRC_RTS_PERIOD``
     - no
     - A scheduler item not covered within its period

Requests that meet
------------------

Where two requests meet on one resource in the same cycle, the outcome is
fixed as follows. Each unit section gives the details.

* A key write and a slice request for the same engine. They never
  compete: while the scheduler is enabled a software LBIST, MBIST or
  repair-load request is refused with BUSY, and slices run only then.
* A slice request and the close of the radar window. No slice starts
  after the scheduler has seen ``rts_win_i`` low. A request not yet
  granted is withdrawn in that cycle, so ``rts_busy_o`` does not rise for
  it and it counts neither as a turn nor as a preemption (see
  *Windows and slices* in the scheduler section).
* A POST key and a warm reset. The freeze wins over a start that the
  bank has not begun before it. A key whose request reaches the sequencer
  in the last cycle before the freeze is dropped and leaves no trace in
  the bank (see *Recovery after a warm reset* in the window 0 section).
* A write-one-to-clear and a new event on the same fault status bit: the
  bit stays set. A write-one-to-clear while the bit's cause is still high
  is ignored.
* An APB write to a table or configuration register of an engine that is
  busy. The LBIST and March engines ignore the write and keep the old
  value. The image reader copies its registers at the start, so the write
  applies to the next run. The clock monitor commits register changes to
  its core only between runs. The supply digest takes the write at once,
  so a rail evaluated after it uses the new value.
* A stop key and the last record of a POST in the same cycle: the POST
  completes and the stop has no effect on it.
* A JTAG access and an APB access. They never share a cycle of the
  register bus. APB keeps its timing, and a JTAG access takes the next
  bus cycle that APB does not use, so writes to one register take effect
  in bus order (see *Crossing and register access* in the JTAG section).
* Keyed starts from APB and from JTAG. A start from one port while a
  software run or self-check that the other port started is active is
  refused with BUSY. A stop key from either port stops every run.
* A software write to the repair solution file (``STATE``, ``ROWS*``,
  ``COLS*`` of window 10) while a repair flow or a chain load runs. The
  write is ignored and sets ``STATUS.WR_REFUSED`` of window 10.

.. include:: regs_reg.rst

.. include:: regs_seq.rst

.. include:: regs_flt.rst

.. include:: regs_sup.rst

.. include:: regs_clk.rst

.. include:: regs_mbist.rst

.. include:: regs_lbist.rst

.. include:: regs_crc.rst

.. include:: regs_rts.rst

.. include:: regs_rep.rst

.. include:: regs_jtag.rst
