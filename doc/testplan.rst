Top-level test plan
===================

The top-level testbench (``tb_top``) instantiates ``mb_top`` of either
build with a bus-functional model on every port group, and a
transaction-level model (``mb_tlm``) that predicts what the tests read
back. Both were written from the interface specification alone. Every test
is a task selected by ``+TEST=name``, starts from a power-on reset, checks
itself against the model and ends with one line, ``TEST PASSED`` or
``TEST FAILED``, and a nonzero exit status on failure. A cycle watchdog
(``+WATCHDOG=cycles``, default 400,000) ends a hung test as a failure.

The small build is selected with ``+define+MB_TB_BUILD=1`` and the small
build's file list. Each test runs on fixed seeds (``+SEED=n``) in the
four-state simulator and in Verilator. The four-state run starts every flop of ``mb_top`` unknown,
so each test is also a check that reset reaches every flop that matters.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Model
     - What it does
   * - ``mb_apb_master``
     - APB4 transfers with chosen ``PPROT`` and ``PSTRB``, back to back
       when called back to back. Checks that writes take no wait state
       and reads one, and counts cycles per transfer
   * - ``mb_ahb_mem_bfm``
     - 1 MiB read-only image. Wait states fixed or drawn per beat, ERROR
       responses at chosen addresses for a chosen number of attempts.
       Checks IDLE in the second ERROR cycle, no burst across 1 KiB,
       word size, SEQ addresses and complete INCR16 bursts
   * - ``mb_adc_bfm``
     - Rail codes, uniform noise, outliers per group of 16 samples (high,
       low or split), conversion latency (96 cycles), stall. Checks that
       no start arrives during a conversion, and logs every sample per
       rail to a file for the median check
   * - ``mb_clk_src_bfm``
     - One monitored clock with start-up delay, lock delay for PLLs,
       period change, stop and restart
   * - ``mb_sram_bfm``
     - 4,096 x 64 single-port macro, read data the cycle after the read.
       Stuck-at, transition and coupling faults (inverting or setting,
       between any two cells), peek, poke and fill
   * - ``mb_iso_bfm``
     - Isolation acknowledge after a programmed delay, or never. Checks
       that isolation ends only after a domain reset
   * - ``mb_cut_domain``
     - Reference circuit per domain (``+define+MB_TB_PLAIN_CHAINS``
       replaces it with plain shift chains)

``clk`` runs at 96 MHz and ``clk_ref`` at 16 MHz. The chip's clock mux can
be modelled (``clk_mux_en``), in which case ``clk`` follows
``fallback_req_o`` onto the reference oscillator.

The model holds the sequencer configuration, the behaviour of each engine
(missing, or answering with a given result after a given time), the
result bank, the fault collector's status, counts and first fault, and
the status bits of window 0. From these it predicts every stage record,
``FIRST``, ``ABORT``, ``PEND``, the previous-run set, the watchdog faults,
``post_pass_o`` and a window of cycles for the end of the test. Engines
not yet in ``mb_top`` are modelled as never answering, so a started stage
fails on its watchdog after the limit plus the abort time-out of 1,024
cycles. The testbench finds mb_sup and mb_crc from the reset values of
``SUP_TIMEOUT`` and ``IMG_RETRY``, and mb_clk, mb_mbist and mb_lbist from
a nonzero value among the first 32 registers of their windows, since a
missing unit's window reads zero. ``+ENGINES=MEM,LOGIC`` (any of SUP, CLK,
MEM, LOGIC, IMG) declares an engine as well. The control-path tests keep a
present engine busy beyond their small watchdog limits (the image length
is set to 1 MiB, and eight rails take longer than the SUP limit used), so
it fails on the watchdog as well and answers the abort within the
time-out. Every record stays the same, and only the predicted window
widens.

Timing references
-----------------

The fault collector stamps ``FIRST_TIME`` from a counter that is zero in
the first cycle after the internal reset ends. The testbench dates that
cycle from ``err_n_o``, which rises at the first edge after the freeze
falls, one cycle after the internal reset ends. An event stamped *t* then
lies in testbench cycle ``rise - 2 + t``. The unprivileged-write event
lands in the APB access cycle and the BUSY event two cycles after the key
write's access cycle, which agrees with the register bus and the arbiter
as specified.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Covers
     - Answers
   * - ``smoke``
     - ``ID``, outputs after a clean power-on reset, empty bank and fault
       status
     - Interface specification, Ports
   * - ``apb_protocol``
     - Reads without privilege, write and read timing, back-to-back
       transfers, unprivileged writes (PSLVERR, no change, access fault
       with the window as item, ``ACCESS_ERR``), all 15 partial strobes,
       unmapped windows both ways, unimplemented offsets, W1C of the
       access bits, ``prdata_o`` zero outside reads
     - Requirement on privileged writes; APB slave and window 0, APB
       transfers
   * - ``apb_random``
     - 3,000 transfers with random address, data, ``PPROT``, ``PSTRB`` and
       idle gaps over every software register of windows 0 to 2 and the
       unmapped windows, checked against a register model, with the
       ``STG_PARENT`` rule, access counts saturating at 255 and the first
       fault
     - APB slave and window 0; Sequencer registers; Fault collector
       registers
   * - ``keys_stops``
     - No start from unprivileged or partial key writes, keyed POST,
       refused POST, LBIST and MBIST during a POST (BUSY with the target
       as item), stop key during MEM, stop with nothing active, every key
       value other than ``0xA`` as a stop, abort record and ABORTED
       records
     - Invariant: no test starts without a privileged key write; Run keys;
       Stops
   * - ``keys_software``
     - Software LBIST and MBIST owners, refused POST and self-check
       (item ``0x0F``), run stop releasing both (after the abort time-out
       where the engines are missing), ``SW_DONE`` and ``SW_FAIL``,
       self-check without fault insertion and its own stop key
     - Run arbiter; DR7 (partly, without the scheduler)
   * - ``flt_w1c``
     - W1C of a status bit in the cycle of its event (bit stays set) and
       one to three cycles later (bit clears), in window 2 and window 0
     - Fault collector, Events, status and counts
   * - ``flt_err``
     - ``err_n_o`` two edges after the fatal event (at most 4),
       ``MIN_ACT`` of 40 cycles with an early clear, error kept through a
       warm reset, release by W1C after it, interrupt enables of windows 0
       and 2
     - Safety error output; R2-3
   * - ``bank_records``
     - Run number, NOT RUN marking at the start, IMG in the pending slot,
       previous set, ``FIRST`` kept over later failures, refused clears
       (unprivileged, partial, wrong key), keyed clear, clear in mid-run,
       stage order polled during the run
     - Result bank; DR3 (records and pending slot)
   * - ``bank_warm``
     - Warm reset while LOGIC runs with MEM and IMG already failed:
       recovery writes IMG from ``PEND``, LOGIC ABORTED with the reset
       code, ``ABORT`` with run and stage, ``FIRST`` unchanged, error kept;
       the strap POST that follows moves the recovered set to ``PREV``
       and is stopped in its SUP stage
     - Recovery after a warm reset; DR3; R2-6
   * - ``reset_warm_traffic``
     - ``rst_n`` alone at four points of register traffic, registers back
       to reset unless written after the reset, transfer held through the
       freeze, bank kept, transfer set up in the first cycle after the
       reset
     - Requirement on each reset alone in mid-traffic
   * - ``reset_por_traffic``
     - ``rst_ret_n`` alone at three points of traffic, bank cleared,
       transfer set up in the first cycle after the reset
     - Requirement on each reset alone in mid-traffic
   * - ``reset_warm_key``
     - ``BANK_CLR`` written while ``rst_n`` falls at eight offsets around
       the transfer. The clear is taken whole or dropped whole, is dropped
       where its access cycle falls in the freeze, and is served after the
       reset where it was held off before its setup
     - APB transfers (writes during a warm reset); reset-domain crossing
       of the retained bank
   * - ``xstart``
     - Every control output known during and after the power-on reset
       and after a warm reset, from an unknown or random start state
     - Requirement on tests from a random initial state
   * - ``post_skipped``
     - Every stage disabled: SKIPPED with the disabled code, in order,
       ``post_pass_o`` high, three runs; strap POST after a warm reset,
       stopped in its SUP stage
     - Invariant: every stage records exactly once, in order
   * - ``post_missing``
     - Four configurations with engines that never answer: SUP watchdog
       with every child skipped, MEM before IMG, IMG before MEM (pending
       slot), LOGIC without a parent; records, first failure, watchdog
       faults, counts and the cycle window against the model
     - Sequencer, Normal operation and Watchdogs

Cover points
------------

Each point below is reached on the fixed seeds and printed as a
``FIGURE`` line by the test named.

- W1C in the event cycle, and one, two and three cycles after (``flt_w1c``)
- Warm reset in an APB write and in an APB read (``reset_warm_traffic``)
- Power-on reset in an APB write and in an APB read (``reset_por_traffic``)
- Stop key values ``0x0`` to ``0x9`` and ``0xB`` to ``0xF`` (``keys_stops``)
- Refusal of each target: POST, LBIST, MBIST and the self-check
  (``keys_stops``, ``keys_software``)
- IMG result in the pending slot at a warm reset (``bank_warm``)
- IMG failing before MEM, so that ``FIRST`` names IMG (``post_missing``)
- Bank clear while a POST runs (``bank_records``)
- Bank clear with its access cycle in the freeze, and held off across the
  reset (``reset_warm_key``)
- Access counts saturated at 255 (``apb_random``)
- Strap POST after recovery (``bank_warm``, ``post_skipped``)

Measured figures
----------------

Every test prints the figures it checks as ``FIGURE name = value``:
``err_n_latency_cycles`` (2), ``err_n_active_cycles`` (40 with
``MIN_ACT`` 40), ``w1c_to_err_n_rise_cycles`` (2), APB cycles per write (2)
and per read (3), the first transfer after each reset (6), and the length
of every POST against the model's window.

Not yet covered
---------------

- A W1C ignored while the cause is still active needs a source whose
  cause persists, which only mb_sup and mb_clk provide. No top-level test
  drives such a cause yet.
- The review rows DR1, DR2, DR4 to DR11 and R2-1, R2-2, R2-4 and R2-5 need
  top-level tests that run the engines and the scheduler.
- POST with passing engines, the clock mux and the fallback request. The
  strap POST runs the reset configuration, which starts mb_clk after SUP
  passes, so the tests stop it in SUP until mb_clk is in ``mb_top``.
