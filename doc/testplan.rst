Test plan
=========

The top-level testbench (``tb_top``) instantiates ``mb_top`` of either
build with a bus-functional model on every port group, and a
transaction-level model (``mb_tlm``) that predicts what the tests read
back. Both were written from the interface specification alone. Every test
is a task selected by ``+TEST=name``, starts from a power-on reset, checks
itself against the model and ends with one line, ``TEST PASSED`` or
``TEST FAILED``, and a nonzero exit status on failure. A cycle watchdog
(``+WATCHDOG=cycles``, default 400,000) ends a hung test as a failure.

The small build is selected with ``+define+MB_TB_BUILD=1`` and the small
build's file list. Each test runs on fixed seeds (``+SEED=n``) in
Verilator, where every flop and memory starts from a random value drawn
from the seed. The tests of reset, X start and warm reset (names that
contain ``reset``, ``xstart`` or ``warm``) also run in the four-state
simulator. There every flop of ``mb_top`` starts unknown, so these tests
also check that reset reaches every flop that matters.

The regression list gives every test its build, seed and defines. The
tests of MEM, the scheduler, LOGIC and the full POST run on scan chains of
16 flops in the large build and 32 in the small one to keep run times
short, and ``lbist_post`` runs again on the 200-flop chains that the reset
goldens are made for. A test in the known-failure list is reported and
does not fail the run.

Besides the top-level tests, the suite holds two unit testbenches, the
power-on budget run, formal proofs of the control units and a set of
mutants. ``make test``, ``make unit``, ``make budget``, ``make formal`` and
``make mutants`` run them, and ``make check`` runs them all.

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
       between any two cells), stuck-at regions (a row, a column, several
       bits of a word), peek, poke and fill. Its 42 bits of the repair
       chain, the repair latches, and two spare rows and two spare
       columns with cells and stuck-at faults of their own
   * - ``mb_iso_bfm``
     - Isolation acknowledge after a programmed delay, or never, or late:
       a set delay after every request, withdrawn or not. Checks that
       isolation ends only after a domain reset once the domain was clamped
   * - ``mb_jtag_bfm``
     - JTAG debugger with its own ``tck``, whose period and phase against
       ``clk`` are set at run time. It is a class (``mb_jtag_pkg``), and
       its pins and background processes are in the interface
       ``mb_jtag_if``. It drives ``trst_n_i``, TMS sequences, IR and DR
       scans of any length with detours through the pause states, and
       ``tck`` stops low or high for a set time. It samples
       ``tdo_o`` at the rising edge, follows the TAP state, and checks
       that ``tdo_en_o`` is high exactly in the shift states and that
       neither output moves while ``tck`` is high. It also drives
       ``jtag_unlock_i``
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
``post_pass_o`` and a window of cycles for the end of the test. An engine
that the testbench does not find in ``mb_top`` is modelled as never answering, so a started stage
fails on its watchdog after the limit plus the abort time-out of 1,024
cycles. The testbench finds mb_sup and mb_crc from the reset values of
``SUP_TIMEOUT`` and ``IMG_RETRY``, and mb_clk, mb_mbist and mb_lbist from
a nonzero value among the first 32 registers of their windows, since a
missing unit's window reads zero. ``+ENGINES=MEM,LOGIC`` (any of SUP, CLK,
MEM, LOGIC, IMG) declares an engine as well. The control-path tests (the
first fifteen rows of the table below) keep a present engine busy beyond their small watchdog limits (the image length
is set to 1 MiB, and eight rails take longer than the SUP limit used), so
it fails on the watchdog as well and answers the abort within the
time-out. Every record stays the same, and only the predicted window
widens.

Bound checkers hold the invariants that every test must keep. At the
ports of ``mb_top`` the isolation-order checker asserts that the clamps,
``test_mode_o``, ``scan_en_o`` and ``cg_en_o`` of a domain rise only after
its acknowledge was seen at two edges, that a new request waits for a low
acknowledge, that a domain reset lasts 1 to 32 cycles and reaches only a
clamped domain, and that the clamps fall only after a whole reset pulse
inside them.

The model also holds the register map of windows 0 to 9: every
register's reset value, writable and write-one-to-clear bits, the bits
that have no fixed value while a unit is idle (clock counts, the loading
flag, stale log entries) and the read-back rules of stage parents and the
scheduler's word count. The logic-test tables take their reset values
from the LBIST model's reference case for 200-flop chains.

The engine tests add a model of each engine they run (supply digest,
clock monitor, memory test, logic test and image reader) to ``mb_tlm``,
and monitors at the ADC, AHB, macro and isolation ports. The scheduler
tests also check after every slice that no memory contents changed.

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

A row says "Both builds" where the list runs the test in the small build
as well. The other tests run in the large build only, which for the
scheduler tests is because the small build has no scheduler.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Covers
     - Answers
   * - ``smoke``
     - ``ID``, outputs after a clean power-on reset, empty bank and fault
       status. Both builds
     - Interface specification, Ports
   * - ``apb_protocol``
     - Reads without privilege, write and read timing, back-to-back
       transfers, unprivileged writes (PSLVERR, no change, access fault
       with the window as item, ``ACCESS_ERR``), all 15 partial strobes,
       unmapped windows both ways, unimplemented offsets, W1C of the
       access bits, ``prdata_o`` zero outside reads. Both builds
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
   * - ``owner_post``
     - Keyed POST with MEM (a two-element program on one memory), LOGIC
       and IMG. ``OWNER`` shows POST on the three engines and on nothing
       else, the image, self-check and LBIST keys are refused with their
       items, targets above the scheduler are ignored, and in the large
       build the scheduler enabled during the POST starts its first slice
       only after ``post_done_o``. Records, signatures, the exit path of
       each pair and the image transfers against the models. A second POST
       with LOGIC alone starts no conversion, March access or image
       transfer. Both builds.
     - Run arbiter; Stages and engines
   * - ``owner_software``
     - A software March run owns mb_mbist while a second March key, a
       keyed POST and (while the image runs) a second image key are
       refused, and the self-check and the image reader run beside it. In
       the large build the scheduler is enabled meanwhile, its request
       waits with ``SLICES`` at zero, falls with the window and rises
       again with it, and the slice starts once the software run has
       ended. A wrong key then stops a second March run
       with the aborted result. Both builds.
     - Run arbiter; Run-time scheduler, Interactions
   * - ``owner_slice``
     - A logic slice owns mb_lbist and reaches only its own domain, every
       software start but the image reader is refused while it runs, and
       the image reader runs beside it. A memory slice then owns mb_mbist
       and touches only its memory.
     - Run arbiter; Scheduler handshake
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
       and is stopped in its SUP stage. Both builds
     - Recovery after a warm reset; DR3; R2-6
   * - ``reset_warm_traffic``
     - ``rst_n`` alone at four points of register traffic, registers back
       to reset unless written after the reset, transfer held through the
       freeze, bank kept, transfer set up in the first cycle after the
       reset. Both builds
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
       stopped in its SUP stage. Both builds
     - Invariant: every stage records exactly once, in order
   * - ``post_missing``
     - Four configurations with engines that never answer: SUP watchdog
       with every child skipped, MEM before IMG, IMG before MEM (pending
       slot), LOGIC without a parent; records, first failure, watchdog
       faults, counts and the cycle window against the model. Both
       builds
     - Sequencer, Normal operation and Watchdogs
   * - ``regs_reset``
     - Every register of every window after the power-on reset, including
       the rails, clocks, domains and log entries a build does not have.
       Writes of ones to every unused offset (gaps, the last word of each
       window, and each register's offset with bit 10 or 11 flipped) and
       to the unmapped windows, after which every register still holds
       its reset value. Every writable field written inverted and
       returned to reset by a warm reset. Both builds
     - Register tables of every unit; APB slave and window 0, Window map
   * - ``regs_walk``
     - A one and a zero walked through all 32 bits of every writable
       register, so that reserved bits read zero, read-only registers
       written with ones and zeros, and then a value of its own in every
       writable register read back after all are written. Both builds
     - Register tables of every unit
   * - ``regs_status_irq``
     - Each event bit of window 0 set by its own run, the ``POST_BUSY``
       and ``SW_BUSY`` levels, ``irq_o`` from each enable alone, and
       the bits cleared one at a time. Both builds
     - APB slave and window 0, STATUS and interrupt
   * - ``regs_ro_results``
     - Runs of the image reader, the memory and logic engines and two
       POSTs leave results in every unit, and each read-only register
       keeps its value through a write of its complement and of zero.
       Both builds
     - Register tables of every unit
   * - ``flt_sources``
     - The access, busy, image (CRC and bus), image configuration,
       watchdog, supply configuration, memory configuration (microcode
       and budget), logic configuration (no domain, zero seed), self-check
       and logic (isolation time-out, run time-out, diagnostic compare)
       sources, each provoked at the ports, with the logic configuration
       codes for a diagnostic run, run mode 3 and a continue of a lane
       that software never used. Status, first fault (source,
       code, item), counts, ``err_n_o`` at most 4 cycles after a fatal
       event and never for a non-fatal one, ``irq_o`` and the clear.
       Then ``CNT_CLR`` refused unprivileged and taken privileged. Both
       builds
     - Records and codes; Fault collector; R2-3
   * - ``flt_sources_engines``
     - The same checks for a clock configuration error, a ready time-out
       that leaves CLK DEGRADED (clear refused until the clock is off), a
       drift alarm, a loss and a band failure in monitoring, a lock
       time-out, a stuck memory cell with one event per log entry, and
       supply failures by time-out, low and high rail whose cause holds
       until a passing run. Both builds
     - Records and codes; Fault collector; Clock monitor, Fatal flop and
       fault events
   * - ``flt_sources_rts``
     - A memory item that no window serves misses its period, with the
       clear refused while it is late and taken once it is disabled, and
       the software key and self-check refused while the scheduler runs
     - Run-time scheduler, Period-miss fault; Sequencer, Run arbiter
   * - ``flt_iso_no_hang``
     - A late acknowledge held for 3,000 cycles with a stop swept across
       the handshake. Every stop ends the software run within 64 cycles
       with the owner released and no watchdog event, and a self-check
       runs afterwards. Both builds
     - Sequencer, Hung engines; Logic self-test, Isolation
   * - ``bank_warm_points``
     - Warm reset while MEM runs, after MEM has recorded its failure, with
       IMG in the pending slot, twice back to back, after the last
       record and after a keyed clear in mid-run. The recovered bank
       against the model, and a following POST moving it into ``PREV``.
       After the clear, ``ABORT`` names run 0 and the running stage
       (MEM), and every record reads ABORTED.
       Then, after a first POST that fills the bank, ``rst_n`` falling
       from four cycles before the POST key's setup to seven after it.
       The first frozen cycle is dated by ``fn_ready_o`` and checked
       against ``rst_n``, and the outcome at every offset is the model's:
       a setup in the freeze is refused after the reset, one to three
       cycles before it the start is dropped with the bank untouched
       (three puts the request in the last cycle before the freeze), and
       from four cycles before it is recovered whole. Both builds
     - Result bank, Recovery after a warm reset
   * - ``sup_post_pass``
     - SUP stage on the reference configuration, every rail with 96-cycle
       conversions. Checks the record, the registers, the number and
       spacing of conversions, the median of the logged samples, and that
       monitoring starts at the lowest passed rail after ``MON_EN``. Both
       builds.
     - Supply digest, Measurement, SUP run and Monitoring
   * - ``sup_outliers``
     - Seven outliers among 16 samples per rail (high, low and split),
       confirmed in the ADC log. The stage still passes and the median
       check agrees. Both builds.
     - Supply digest, Measurement
   * - ``sup_rail_fail``
     - A rail above its window fails SUP with its item and code, the later
       stages record ABORTED and ``err_n_o`` falls. A W1C is ignored while
       the rail is out and until a later POST measures it back, and then
       releases the error within 4 cycles. Both builds.
     - Supply digest, SUP run and Fault events; Fault collector, Events,
       status and counts
   * - ``sup_order``
     - Rails in dependency order pass. A parent later in the order, a rail
       that is its own parent, a zero nominal code, ``COUNT`` of 0 or 9
       and an entry past the rails are configuration errors, which are not
       fatal. Both builds.
     - Supply digest, Registers and SUP run
   * - ``sup_adc_timeout``
     - The sixth sample of rail 2 is never answered, so the stage fails
       with the ADC timeout code. The late answer is ignored, and a clear
       of the supply fault is refused until the next run, which passes,
       has measured rail 2 good. Both builds.
     - Supply digest, SUP run and Fault events
   * - ``sup_monitor``
     - Monitored rails move out beyond their window and come back only
       inside the window less the hysteresis, with ``RAIL_STAT``,
       ``SUP_STATUS`` and ``CAUSE`` following. The clear is taken once every
       rail is back. Both builds.
     - Supply digest, Monitoring
   * - ``sup_keyed_post``
     - Keyed POST runs whose start lands near the end of a monitored
       sample. Monitoring is suspended at a conversion boundary, the run
       converts whole measurements without overlap, and monitoring resumes
       from the lowest rail. Both builds.
     - DR8
   * - ``sup_stop``
     - Stop key on the fifth sample of the second rail. At most one
       conversion starts after the stop, the first rail's pass is kept,
       monitoring stays unarmed and the next run is whole. Both builds.
     - Supply digest, SUP run; Sequencer, Stops
   * - ``sup_reset_quiet``
     - No conversion starts in the quiet time after the power-on reset, nor
       after a warm reset in the middle of a monitored conversion. The
       strap POST records SUP. Both builds.
     - Supply digest, Measurement and SUP run
   * - ``sup_cause_timeout``
     - Rail 1's ADC channel dies in service, so every monitored pass of the
       rail times out. Over three passes a W1C of the supply status right
       after the timeout, during rail 2 and during rail 0 is ignored, and
       ``err_n_o`` stays low. Once the channel converts again and the rail
       measures good, the clear is taken and ``err_n_o`` rises within 4
       cycles. Both builds. This is a known failure, since the design drops
       the cause after the timeout event and takes the clear.
     - Supply digest, Monitoring and Fault events; Fault collector, Events,
       status and counts
   * - ``sup_cause_window``
     - Rail 1 moves to +35, +28 and +25 per mil against a window of 30 and
       a hysteresis of 5. W1C attempts during its own and the other rails'
       passes are ignored until it is back inside the window less the
       hysteresis. With ``MIN_ACT`` at 65,535 the clear is taken well
       before the minimum active time, and ``err_n_o`` rises only once it
       has passed. Both builds.
     - Supply digest, Monitoring and Fault events; Fault collector, Safety
       error output
   * - ``img_cases``
     - Every image of the random case set, with and without wait states,
       checked for CRC, trailer, record and bus transfers against the
       model. The engine is owned by software only while it runs. Both
       builds.
     - Boot-image reader, Results and Bus transfers
   * - ``img_throughput``
     - Beats per cycle at the AHB port with zero and one wait state, on the
       64-byte grid and off it (leading and trailing SINGLEs). Both builds.
     - Boot-image reader, Bus transfers
   * - ``img_errors``
     - ERROR responses and retries. Retries are counted per burst (a SINGLE
       counts as one), with the limits 0 and 15, an error on the trailer
       and retries between wait states. Both builds.
     - Boot-image reader, ERROR responses and retries
   * - ``img_config``
     - Bad lengths (0, 4 and not a multiple of 4), an unaligned base and
       images past or at the top of the address space are configuration
       errors without a bus transfer or a fatal error. An image that ends
       exactly at ``0xFFFFFFFF`` runs. Both builds.
     - Boot-image reader, Registers and Results
   * - ``img_abort``
     - A stop in the third burst ends the run at a burst boundary with the
       aborted record, and a stop after the trailer leaves the run its own
       result. The next run is normal. Both builds.
     - Boot-image reader, Abort and reset; Sequencer, Stops
   * - ``img_post``
     - IMG as a POST stage after SUP on two flat rails. The bank, the fault
       status, ``post_pass_o``, ``IMG_CRC`` and ``IMG_TRAILER`` are checked
       against the model. Both builds.
     - Sequencer, Normal operation; Boot-image reader, Results
   * - ``img_post_config``
     - The reset image length of zero, an odd length, an unaligned base
       and an image past the top of the address space each fail the IMG
       stage of a keyed POST with the configuration code, no bus transfer,
       a non-fatal event and ``err_n_o`` high. Both builds.
     - Boot-image reader, Results; Sequencer, Normal operation
   * - ``post_img_supply``
     - IMG fails its CRC and waits in the pending slot while MEM runs, then
       rail 1 fails. IMG keeps its failure, the running and later stages
       record ABORTED, and the supply cause holds the error until the rail
       is back. Both builds.
     - DR3
   * - ``post_img_warm``
     - The same CRC failure, then a warm reset while MEM runs. Recovery
       writes the IMG result, the error is kept, the IMG and SUP registers
       return to reset, and no conversion starts until the next SUP pass.
       Both builds.
     - DR3; Recovery after a warm reset
   * - ``clk_post_pass``
     - CLK stage on the reference clock plan with start-up and lock
       delays. Every clock passes, and the first qualified window opens
       after the lock is seen. Both builds.
     - Clock monitor, Counting, Clock states and Stage run
   * - ``clk_lock_boundary``
     - Lock and ready timeouts of a child clock met in the last allowed
       cycle and missed one cycle later. A failure sets the ``clk_ref``
       fatal flop one cycle after FAIL. Both builds.
     - Clock monitor, Stage run and Fatal flop and fault events
   * - ``clk_degraded``
     - A failing clock leaves the stage DEGRADED while later stages run,
       and the error comes through the ``clk_ref`` flop. A clear while the
       clock is in FAIL is ignored, and disabling the clock removes the
       cause. Both builds.
     - Clock monitor, Stage run and Fatal flop and fault events
   * - ``clk_loss``
     - Twelve losses of a clock at random stop phases and rates. The worst
       delay to the loss flag is checked against its limit in ``clk_ref``
       cycles. Both builds, and the small build on a second seed.
     - Clock monitor, Continuous monitoring
   * - ``clk_drift``
     - A clock 12 counts fast raises the drift alarm (band 7) without
       failing (band 19), the alarm clears when the clock is back to rate,
       and 30 counts fast fails. Both builds.
     - Clock monitor, Continuous monitoring
   * - ``clk_dr9``
     - The clock feeding ``clk`` stops, and ``clk`` with it. ``err_n_o``
       falls from the ``clk_ref`` flop, the event is delivered once
       ``clk`` runs from the oscillator, and the clear goes through only
       with every clock monitored again. Both builds.
     - DR9; Clock monitor, Fallback request
   * - ``clk_dr10``
     - ``clk`` speeds up in mid-stage when the fallback drops, and a child
       PLL locks just inside its own timeout without tripping the stage
       watchdog. Both builds.
     - DR10
   * - ``clk_dr11``
     - Keyed POST with ``clk`` at 96 MHz and, after clock 0 has failed for
       good, at 16 MHz. CLK starts and records once in both. Both builds.
     - DR11; Clock monitor, Crossings
   * - ``clk_source_gap``
     - Clock 0 stops while a child still waits for its lock. The stage
       reports the loss of clock 0 although the child locks later and
       passes. Both builds.
     - R2-5
   * - ``clk_warm``
     - A child fails in monitoring and a second stage re-checks it, then a
       warm reset lands at each ``clk`` edge of a ``clk_ref`` cycle. The
       ``clk_ref`` fatal flop and ``err_n_o`` survive, and the clear
       releases the error afterwards. Both builds.
     - R2-3; Clock monitor, Resets
   * - ``clk_warm_order``
     - A warm reset lands while a stage waits on a lock. Up to the internal
       warm reset the handshake stays out of reset, ``fallback_req_o``
       stays low and no stage result comes back, and after it the core and
       the registers are in their reset state. Both builds.
     - X-1; Clock monitor, Resets
   * - ``clk_xing_lone_ack``
     - A spare toggle crossing on two clocks of its own, outside the
       monitor. Both sides are reset at each of twelve source cycles of a
       transfer, and then the source side alone at each of sixteen, which
       leaves the destination's acknowledge standing. The source never
       passes an acknowledge with no request outstanding, is ready in
       every such cycle from the end of its reset on, and the next
       transfer delivers one word and one acknowledge. The destination
       is not judged after a reset of the source alone, because it then
       sees a false toggle. Both builds, RTL only.
     - X-2; Clock monitor, Crossings
   * - ``clk_lone_sweep``
     - The handshake reset of ``clk_lone_reset`` at each of eight
       ``clk_ref`` cycles from the send of a loss event. The event reaches
       mb_flt once, or twice where it arrived before the reset and its
       acknowledge did not, and is never lost. Both builds, RTL only.
     - X-2; Clock monitor, Resets and Fault events
   * - ``clk_config``
     - Reset values of the clock plan, global and per-clock configuration
       errors with the lowest clock named, the stage watchdog counted in
       ``clk_ref`` while ``clk`` stays at 96 MHz, and a stop while clock 0
       waits for its lock. Both builds.
     - Clock monitor, Registers and Stage run; Sequencer, Watchdogs and
       Stops
   * - ``clk_load``
     - A wrong ``EXPECT`` staged with ``HOLD`` set is not committed, and
       one written during a run applies only after it. Both builds.
     - Clock monitor, Register load
   * - ``clk_held_stop``
     - A start that meets a commit pending for a 4,000-cycle window is held
       in the core, and a stop key in the hold ends the stage ABORTED with
       every clock still off. The reference window then gives a passing
       stage. Both builds.
     - Clock monitor, Register load and Stage run; Sequencer, Stops
   * - ``clk_busy_write``
     - With clock 0 at 96 MHz, clock 1 at 48 MHz and CLK the only stage,
       ``EXPECT1`` is written with 300 as soon as ``STATUS.BUSY`` reads 1.
       In one run the core holds the start for the commit of a rewritten
       ``BAND0``, and in the other six rewritten words still load ahead of
       the start. The stage passes with no clock event, ``err_n_o`` high
       and ``clk_degraded_o`` low. The new value is committed at the first
       boundary after the run, so clock 1 fails its band at the evaluation
       of the next window. Both builds.
     - Clock monitor, Register load and Continuous monitoring; Interface
       specification, Requests that meet
   * - ``clk_busy_sweep``
     - The write of ``clk_busy_write`` at other points while ``STATUS.BUSY``
       reads 1: the first read of a start with nothing to load, two later
       points of the loading, clock 0 and clock 1 in CHECK, two cycles
       before the run ends in the core, and between that end and done.
       ``TIMEOUT1`` with a ready timeout of 100 leaves the run passing too,
       and clock 1 fails on it when it is checked again. A write in the
       cycle of the key or of the start is not judged. Both builds.
     - Clock monitor, Register load, Stage run and Continuous monitoring
   * - ``clk_reset_start``
     - Power-on resets released at each ``clk`` phase of a ``clk_ref``
       cycle, with ``STG_EN`` = 2 written in the first transfer and the
       POST key set up zero to two idle cycles later, so the CLK start is
       taken while the monitor's handshake is still in reset. The stage
       must pass against the model, every stage record once, and the clock
       checker asserts that no register word is sent once the start has
       been sent. Both builds.
     - Clock monitor, Register load and Resets; Sequencer, Normal
       operation
   * - ``clk_warm_start``
     - The same with a warm reset of 6 cycles and the key zero to four
       idle cycles after the first transfer. A last warm reset reads
       STATUS.LOADING in the first transfer, where it must be 1, and polls
       it until it reads 0 within the time in which every register can
       have been sent again. Both builds.
     - Clock monitor, STATUS, Register load and Resets; Interface
       specification, warm reset
   * - ``clk_lone_reset_start``
     - The handshake reset of ``clk_lone_reset`` forced at six points
       after a new ``EXPECT1`` has been sent, so that some cut the word off
       in the crossing, and a CLK POST keyed while it is held.
       STATUS.BUSY and STATUS.LOADING read 1 before the release, and the
       run must use the programmed ``EXPECT1`` (clock 1 fails its ready
       check with ``MB_CODE_CLK_READY_TO`` as the model predicts). It
       forces a reset inside the RTL, so it does not run on a netlist. Both
       builds.
     - Clock monitor, Register load and Resets
   * - ``mem_post_pass``
     - MEM stage on clean memories, with functional traffic before, during
       and after the run on one memory per group. Both builds.
     - Memory test, Run and result and Collar timing
   * - ``mem_faults``
     - One fault per POST (stuck-at 0 and 1, transition up and down,
       inverting and setting coupling), each failing the stage with its
       log entry. Both builds.
     - Memory test, Run and result and Fault events
   * - ``mem_coupling_wrap``
     - Coupling between the last address and address 0, in both address
       orders. Both builds.
     - Memory test, Addressing and backgrounds
   * - ``mem_log_overflow``
     - Seven stuck cells failing three reads each fill the 16 log entries
       and lose 5. The clear zeroes count and overflow but keeps the
       result, and a second run logs from entry 0. Both builds.
     - Memory test, Registers
   * - ``mem_log_saturate``
     - A program of a write and eleven reads that expect the other
       background fails every read of two memories, so that some 90,000
       miscompares are lost past the full log. ``OVERFLOW`` stops at
       0xFFFF, and a clear takes it back to zero. Both builds.
     - Memory test, Registers and Failure log
   * - ``mem_budget``
     - An overweight memory is reported untested with the configuration
       code, a miscompare elsewhere takes precedence, and weights that
       allow one lane at a time still test every memory. Both builds.
     - Memory test, Power budget
   * - ``mem_ucode``
     - Programmed microcode with retention pauses, traced at the macro for
       background and address order. A cell that loses its value in the
       pause is found, and an operation count of 0 ends the run at once.
       Both builds.
     - Memory test, Microcode and Addressing and backgrounds
   * - ``mem_transparent``
     - Transparent run with a stuck cell. A disabled memory, and any
       transparent request in the small build, are configuration errors
       that touch nothing. Both builds.
     - Memory test, Transparent mode
   * - ``mem_warm_march``
     - Warm reset in the middle of a destructive March, with a write and a
       read waiting at the functional port through the reset. Both builds.
     - Memory test, Collar timing; requirement on each reset alone in
       mid-traffic
   * - ``mem_warm_transparent``
     - Warm reset at each operation of the transparent element, some
       between edges. Reads of the cut word and a write next to it wait at
       the functional port and see the original contents.
     - DR1; R2-4
   * - ``rts_enable``
     - No slice while the scheduler is disabled or after an unprivileged
       key. A keyed enable shows in the ``STATUS`` registers of three
       windows, the slice request follows the window by four cycles and
       busy two cycles later, and the stop key aborts the slice. In the small build window
       9 is unmapped and the key is ignored. Both builds.
     - Run-time scheduler, Registers and Windows and slices
   * - ``rts_rotation``
     - Rotation over domains 1 and 2 and memories 3 and 12, with windows
       closing inside memory slices and traffic between windows. The
       domain slices fail on an empty service segment, so failing items
       rotate as well. This is a known failure, since the design resumes a
       preempted memory in the next window instead of moving on.
     - Run-time scheduler, Rotation
   * - ``rts_preempt``
     - Preemption at every offset of a memory slice and over 600 cycles of
       a logic slice, at random offsets and on capture pulses. The
       isolation rules are checked at the ports throughout.
     - Run-time scheduler, Preemption; Logic self-test, Isolation
   * - ``rts_preempt_iso``
     - Preemption inside the isolation handshake of a logic slice, also
       with the responder acknowledging 4 to 16 cycles late after the
       request was withdrawn. A domain that was never clamped gets no
       domain reset.
     - Run-time scheduler, Preemption; R2-2
   * - ``rts_period``
     - Period misses with equal ages and five misses of each item, ages
       held while disabled, and ``AGE``, ``LATE`` and ``COVERED`` after two
       full slices of memory 0.
     - Run-time scheduler, Coverage and age and Period-miss fault
   * - ``rts_dr2``
     - Software starts are refused with BUSY while the scheduler is
       enabled, and the same start runs after the stop key.
     - DR2
   * - ``rts_dr7``
     - A key start and a window rise swept across each other, and the
       enable key meeting the window rise. One owner wins every time and
       no two runs overlap.
     - DR7; Sequencer, Run arbiter
   * - ``rts_supply``
     - A rail leaving its window during a slice disables the scheduler. A
       new key enables it again with the item's resume address kept.
     - Run-time scheduler, Interactions
   * - ``rts_warm``
     - Warm reset at a random point of a transparent slice. The cut word is
       restored, a read of it waits at the functional port, and the
       scheduler comes back disabled and cleared.
     - Run-time scheduler, Interactions; DR1
   * - ``rts_state_reads``
     - ``MEM_STATE`` reads with random gaps through a window of 16-word
       slices on two memories. Every value read is a whole number of
       slices, and the gaps between slices differ by at most the one cycle
       that a read holding the table adds.
     - Run-time scheduler, Registers and Windows and slices
   * - ``rts_short_windows``
     - Domain 2 has a service interval of 60,000 patterns, which no window
       of 6,500 cycles holds, and shares 32 windows with memories 1, 6 and
       11. The rotation moves on after every preempted slice, so each
       memory is covered within a period of 200 ticks of 1,000 cycles while
       the domain misses its period. Slices, resume addresses, ``COVERED``,
       ``LATE``, ``AGE`` and the period-miss fault are checked against the
       model, and the memories against the scoreboard after every window.
       This is a known failure, since the design keeps the rotation on the
       preempted domain and the memories miss their period.
     - Run-time scheduler, Rotation and Period-miss fault; requirement on
       transparent slices
   * - ``rts_close_cycle``
     - The window held open 1 to 9 cycles, twice over two memories. Seen
       closed before or in the cycle in which the request rises (open up
       to 4 cycles), no slice starts, ``SLICES`` and ``PREEMPTS`` stay and
       the next slice takes the same item. Closed after the request rose
       in an open window, ``rts_busy_o`` rises 6 cycles after the window,
       and the slice is preempted within 64 cycles and counted as a turn.
       The same edges on a domain item clamp nothing and leave its lane
       state as it was. A checker property refuses any grant on a request
       made as the window closed.
     - Run-time scheduler, Windows and slices, Preemption and Rotation
   * - ``rts_held_ack``
     - Logic slices withdrawn at offsets around a late acknowledge that
       then stays high for 4 to 200 cycles. ``rts_busy_o`` must be low
       within 64 cycles of the window closing, a domain that was never
       clamped gets no reset, and no request rises while the acknowledge
       is high. This is a known failure, since the design holds the slice
       until the acknowledge falls.
     - Requirement on the 64-cycle release; Run-time scheduler,
       Preemption; Logic self-test, Isolation
   * - ``rts_spacing``
     - Twelve memory slices in one window with ``rts_busy_o`` low for
       seven cycles between them, and a domain item with no service
       segment that is never isolated.
     - Run-time scheduler, Items and Windows and slices
   * - ``rts_prepared``
     - ``MEM_WORDS`` and ``ITEM_EN`` written during a slice apply from the
       next one. A disabled memory keeps its state and resumes from it
       when it is enabled again.
     - Run-time scheduler, Registers and Rotation
   * - ``rts_clock_fault``
     - A monitored clock stops during a slice. ``err_n_o`` falls and
       ``clk_degraded_o`` rises, but the scheduler stays enabled, the slice
       finishes whole and slices go on.
     - Run-time scheduler, Interactions; Sequencer, Stops
   * - ``rts_mixed_rotation``
     - Domains 0 and 3 and memories 1 and 15 in one long window: twelve
       whole slices in the order 0, 3, 17, 31, domain results against the
       logic model, resume addresses, and both domains covered.
     - Run-time scheduler, Rotation and Coverage and age
   * - ``lbist_sw``
     - Keyed software run of one domain and of a pair, with signatures and
       port activity against the model. Both builds.
     - Logic self-test, Runs, Signature compare and Unit ports
   * - ``lbist_stuck``
     - A stuck-at in the circuit under test fails a software run of its
       domain alone and beside a good one, and the LOGIC stage of a POST.
       Both builds.
     - Logic self-test, Signature compare and Results and fault events
   * - ``lbist_modes``
     - Continue, preload and interval count, and a preloaded timeout that
       fails fatally through the exit path with an 8-cycle domain reset.
       Both builds.
     - Logic self-test, Runs and Isolation
   * - ``lbist_wrong_key``
     - A wrong key in mid-shift, then a continue that still meets the
       golden. Both builds.
     - Logic self-test, Runs; Sequencer, Stops
   * - ``lbist_idle``
     - Idle cycles 0 and 7 on each side of one and two capture pulses. Both
       builds.
     - Logic self-test, Timeline
   * - ``lbist_diag``
     - A diagnostic run names the failing interval. A domain pair or more
       than 16 intervals is refused at start with nothing isolated. Both
       builds.
     - DR5
   * - ``lbist_selfcheck``
     - Compare self-check with and without fault insertion, and fault
       insertion on a software run, which fails the first compare only.
       Both builds.
     - Logic self-test, Signature compare
   * - ``lbist_sig_access``
     - Signatures read only when done, errors and ignored table writes
       while busy, and W1C of ``FAIL``, ``FAIL_SEG`` and ``FAIL_DOM``. Both
       builds.
     - Logic self-test, Registers, window 6 and window 7
   * - ``lbist_late_ack``
     - An exit before the acknowledge only withdraws the request. An
       acknowledge that comes after the withdrawal gets no domain reset,
       and the next run raises its request only once the acknowledge is
       low. A stop key is then swept over 24 offsets while the responder
       acknowledges every request 12 cycles late, withdrawn or not, and a
       normal run afterwards passes. Both builds.
     - R2-2; Logic self-test, Isolation
   * - ``lbist_iso_timeout``
     - A domain that never acknowledges isolation fails the run with the
       isolation timeout code and its fault event. Both builds.
     - Logic self-test, Isolation and Results and fault events
   * - ``lbist_tables``
     - Every word of ``SEED``, ``GOLDEN`` and ``XMASK`` written with a
       pattern and its complement and read back, X-mask bits above
       ``NCHAIN`` reading zero. Writes while a run is busy are dropped and
       the run still meets its goldens. Both builds.
     - Logic self-test, Registers, window 7 and Reset contents
   * - ``lbist_cfg_codes``
     - A continue of two lanes at different points is refused at start
       (large build), a record with zero patterns fails the run through
       the exit path, and a POST with an empty POST mask fails LOGIC with
       nothing isolated. Both builds.
     - Logic self-test, Runs and Results and fault events
   * - ``lbist_warm_iso``
     - A warm reset while a request waits for its acknowledge withdraws it
       with no domain reset. A run started while the late acknowledge
       holds off the release waits without isolating and is stopped, a
       later run passes, and an acknowledge that stays high fails the
       next run at its isolation timeout. Both builds.
     - Logic self-test, Isolation
   * - ``lbist_rts_withdraw``
     - A slice request that waits behind a software run is withdrawn when
       its window closes, and ``rts_busy_o`` never rises for it. A window
       of four cycles closes in the cycle of the request, which is
       withdrawn with nothing counted and the domain never isolated. A
       window of five cycles closes in the cycle of the grant, the slice
       is preempted at once, and ``SLICES``, ``PREEMPTS`` and ``LAST``
       count it.
     - Run-time scheduler, Windows and slices and Preemption
   * - ``lbist_post_stop``
     - A stop key in the exit reset of the first pair of a POST ends the
       LOGIC stage ABORTED, and the second pair is never isolated.
     - Logic self-test, Runs; Sequencer, Stops
   * - ``lbist_exit_stop``
     - A software run of one domain, with the stop key timed so that the
       abort reaches the engine in every cycle from the last shift of the
       run to the cycle after done. The run leaves at the earlier of the
       abort and its own end. The exit path is checked at the ports (scan off and domain
       reset two cycles after the leave, reset length, ``test_mode_o``,
       ``clamp_o`` and ``iso_req_o`` in order) and done is dated by
       ``irq_o`` on ``SW_DONE``. Up to the cycle before done the result is
       ABORTED with ``SW_FAIL`` set, in the done cycle and after it PASS.
       After the last compare the signature and the lane are those of the
       whole run. Both builds
     - Logic self-test, Runs and Timeline; Internal interfaces, Engine
       handshake
   * - ``lbist_fail_stop``
     - Two software runs of one domain that fail on their own: a record of
       zero patterns after a record of two, on chains programmed to 6
       flops, and the isolation timeout of a domain that never
       acknowledges. A whole run dates the failing cycle, and the stop
       key's abort is swept from six cycles before it to four after.
       Before it the run ends ABORTED with no fault event, and from it on
       with its own failure (``MB_CODE_LB_CFG`` on ``MB_SRC_LOGIC_CFG``, or
       ``MB_CODE_LB_ISO_TO`` with the domain on ``MB_SRC_LOGIC``) and that
       event alone. At every point ``RESULT`` must be one row of the
       results table, and the fault counts, ``FIRST`` and ``err_n_o`` must
       agree with it. The exit path and ``irq_o`` on ``SW_DONE`` are dated
       from the leave. Both builds
     - Logic self-test, Runs and Results and fault events; Internal
       interfaces, Engine handshake
   * - ``lbist_fail_timeout``
     - The two runs of ``lbist_fail_stop`` with ``TIMEOUT`` swept so that
       the run timeout runs out from six cycles before the failing cycle
       to four after. An early timeout dates the count against
       ``iso_req_o``, the same in both runs. Before the failing cycle the
       run fails with ``MB_CODE_LB_TIMEOUT``, item 0 and its
       ``MB_SRC_LOGIC`` event alone, and from it on with its own failure.
       Both builds
     - Logic self-test, Runs and Results and fault events
   * - ``lbist_post_timeout_pair``
     - A POST with the LOGIC stage alone, ``SEG_MASK.POST`` holding
       segment 0 cut to its first record, on 16-flop chains. A run without
       a timeout passes and dates the cycle in which the first pair leaves.
       ``TIMEOUT`` is then swept so that the count runs out from eight
       cycles before that leave to eight after it, while the first pair is
       still in its exit reset. At every point the LOGIC record,
       ``RESULT``, ``STATUS`` and the fault collector show
       ``MB_CODE_LB_TIMEOUT``, item 0 and one ``MB_SRC_LOGIC`` event, the
       first pair leaves at the earlier of the count and its own end with
       each domain reset, and domains 2 and 3 are never requested, clamped
       or reset. Large build
     - Logic self-test, Runs; Sequencer, Normal operation
   * - ``sup_abort_point``
     - A SUP stage of one rail with an ADC answering in 8 cycles, stopped
       by a key whose abort reaches mb_sup in every cycle from six cycles
       before its last ABORTED cycle (the cycle before the last
       ``adc_done_i``) to done. The last conversion is dated from the run's
       first ``adc_start_o``, and every conversion is checked against that
       spacing. Up to the last ABORTED cycle SUP records ABORTED with the
       stop code, after it PASS, and every other stage records ABORTED once.
       ``SUP_RESULT`` and the abort record follow. Both builds
     - Internal interfaces, Engine handshake; Supply digest, SUP run;
       Sequencer, Stops
   * - ``img_abort_point``
     - A software run of two INCR16 bursts without wait states, with the
       abort swept from six cycles before the acceptance of the first
       burst's last address phase to done. An aborted run reads the first
       burst alone, a later abort reads the whole image and passes, and
       ``IMG_STATUS``, ``IMG_CRC``, ``IMG_TRAILER`` and ``SW_FAIL`` follow.
       Done is dated by ``irq_o`` on ``SW_DONE``, three cycles after the
       last data phase of an aborted run and two after the trailer's. Both
       builds
     - Internal interfaces, Engine handshake; Boot-image reader, Abort
       and reset
   * - ``img_post_abort_point``
     - The IMG stage alone on one INCR16 burst and its trailer as a
       SINGLE, with one wait state, and the stop key's abort swept from six
       cycles before the acceptance of the burst's last address phase to
       done. IMG records ABORTED with the stop code up to that cycle and
       PASS after it, and the transfers stop at the burst. Both builds
     - Internal interfaces, Engine handshake; Sequencer, Stops
   * - ``clk_abort_point``
     - A CLK stage with clock 0 alone, a PLL whose lock is raised in the
       middle of a 16-cycle window, so that the clock enters MON at a
       known ``clk_ref`` edge, which ``fallback_req_o`` confirms one edge
       later. A reference run places the window boundaries. The abort is
       swept over every ``clk`` cycle from two ``clk_ref`` cycles before
       the last ABORTED cycle to done, dated from the ``clk_ref`` edges as
       they fell. Up to that cycle CLK records ABORTED and clock 0 stays
       OFF with the fallback request high, after it CLK passes. Both
       builds
     - Internal interfaces, Engine handshake; Clock monitor, Stage run
       and Crossings
   * - ``lbist_post``
     - POST with the LOGIC stage alone on the reset program. Both builds
       on short chains, and both builds again on the 200-flop chains of
       the reset goldens with a longer watchdog.
     - Logic self-test, Reset contents; Sequencer, Normal operation
   * - ``lbist_preempt``
     - Slices preempted on either launch-on-capture pulse and resumed to a
       passing segment.
     - Logic self-test, Timeline; Run-time scheduler, Preemption
   * - ``lbist_dr2``
     - Software use of a preempted lane restarts the slice's segment, which
       then passes. A software continue on a lane that a slice used last is
       refused.
     - DR2
   * - ``lbist_dr4``
     - Armed fault insertion does not reach a slice.
     - DR4
   * - ``lbist_dr6``
     - Service slices with low-power records pass against their own
       goldens.
     - DR6
   * - ``lbist_warm_slice``
     - Warm reset in a slice. Clamps and request are held, the exit path
       then runs with its domain reset, and a run requested once the bank
       is ready waits for the release.
     - R2-1
   * - ``lbist_timeline``
     - Gaps between shift phases for several domain sets and for a
       continue from the shadow. Both builds. This is a known failure,
       since its gap checks disagree with the design between intervals,
       at segment ends and before the first load shift of a continue.
     - Logic self-test, Timeline
   * - ``lbist_chain_len``
     - Chain lengths 1, 37 and 256 on plain 256-flop chains, alone and
       paired, and preempted slices on the shortest and longest chains.
     - Logic self-test, Pattern source and compactor
   * - ``lbist_seed_sw``
     - Software runs with a zero seed in their first or second segment,
       or in the upper domain of a pair, end at start with
       ``MB_CODE_LB_CFG_SEED`` and the domain as item, raise no isolation
       request and leave the lanes as they were. Zero seeds outside the
       mask or outside the run change nothing. A preload loads its own
       segment, a continue inside a segment resumes from the shadow without
       loading the seed, and the next continue at interval 0 is refused.
       Both builds.
     - Logic self-test, Runs and Results and fault events
   * - ``lbist_seed_post``
     - A zero seed in segment 1 of the last domain fails the LOGIC stage of
       a keyed POST with the zero-seed code before any domain is isolated,
       in the large build also before the first pair. Zero seeds in the
       service segments alone let the stage pass. Both builds.
     - Logic self-test, Runs; Sequencer, Normal operation
   * - ``lbist_seed_slice``
     - A slice whose service segment has a zero seed ends at start with the
       zero-seed code and no isolation request, and the domain moves to its
       next service segment with nothing marked. Zero seeds in other
       segments and other domains change nothing, and a slice cut after its
       first interval resumes from the shadow past a zero seed of its
       segment.
     - Logic self-test, Runs; Run-time scheduler, Windows and slices
   * - ``lbist_sw_start``
     - Software runs with no domain, three domains or one outside the
       build, run mode 3, an empty software mask and a pair continue from
       different points end at start with their codes and no isolation.
       A run key with mode bit 4 runs the compare self-check as a software
       run, with and without fault insertion. Both builds.
     - Logic self-test, Runs; Sequencer, Run arbiter
   * - ``post_full_pass``
     - Strap POST with every engine passing while the boot software
       programs the later stages during SUP, then a keyed POST with
       monitoring suspended and every clock still monitored. Both builds.
     - Sequencer, Normal operation; DR8
   * - ``post_full_rail``
     - A rail out of its window fails SUP, and every later stage records
       ABORTED. Both builds.
     - Sequencer, Normal operation; Supply digest, SUP run
   * - ``post_full_clock``
     - Clock 0 never locks, so CLK is DEGRADED and the later stages run on
       the reference oscillator. Both builds.
     - Clock monitor, Fallback request; Sequencer, Normal operation
   * - ``post_full_mem``
     - A stuck-at cell fails MEM with its failure map and log, and LOGIC
       is skipped. Both builds.
     - Sequencer, Stages and engines; Memory test, Run and result
   * - ``post_full_logic``
     - A stuck-at in the circuit under test fails LOGIC on its signature.
       Both builds.
     - Logic self-test, Signature compare; Sequencer, Normal operation
   * - ``post_full_image``
     - A corrupt image fails IMG, which is recorded last from the pending
       slot. Both builds.
     - Result bank; Boot-image reader, Results
   * - ``post_full_dr3_supply``
     - IMG fails its CRC, then a rail leaves its window while LOGIC runs.
       Both builds.
     - DR3
   * - ``post_full_dr3_warm``
     - IMG fails its CRC, then a warm reset lands while LOGIC runs. The
       strap POST that follows the recovery is stopped in SUP and the
       whole bank is compared. Both builds.
     - DR3; R2-6
   * - ``post_stop_img``
     - A stop key while MEM runs and the image is read beside it records
       both stages ABORTED with the stop code, and the image reader's
       read-only registers ignore writes. Both builds.
     - Sequencer, Stops; Boot-image reader, Registers
   * - ``post_stop_img_end``
     - Stop keys swept from two bursts before the end of a 256-byte image
       to just after it. A stop after the last burst was issued keeps the
       image's own result, an earlier one records ABORTED, and both occur.
       Both builds.
     - Sequencer, Stops; Boot-image reader, Abort and reset
   * - ``post_clk_wdog_stop``
     - The CLK stage alone with a ``WDOG1`` limit of 400 and clock 0 a PLL
       that never locks, so the clock monitor's watchdog expires. A run
       without a stop dates the expiry from its watchdog event. The stop
       key is then swept over every ``clk`` cycle from two ``clk_ref``
       cycles before the last ABORTED cycle to done. Up to that cycle the
       engine reports ABORTED, and CLK records ABORTED with the stop code
       and raises no event. After it CLK records the engine's FAIL with
       ``MB_CODE_WDOG``, and exactly one ``MB_SRC_WDOG`` event with item 1
       loads ``FIRST`` and pulls ``err_n_o`` low two cycles later. Both
       kinds occur. Both builds.
     - Sequencer, Watchdogs and Stops; Clock monitor, Stage run and
       Crossings; Fault collector, Safety error output
   * - ``hung_lbist``
     - A software logic run is stopped and the engine is then held busy
       at the top (busy forced high, done hidden). The hung-engine fault
       comes exactly 1,024 cycles after the first abort cycle, with the
       engine as item and ``err_n_o`` low, and the owner is released while
       the engine's bit of the sequencer's ``STATUS.HUNG`` reads 1. The
       software key and the self-check key are refused with the hang
       fault. Every slice of a window is granted without a start and ends
       in the next cycle with the hang result, at the scheduler's usual
       spacing, and raises the hang fault again. A keyed POST records
       LOGIC as failed with the hung-engine code, and no start or
       isolation request reaches the engine. After the release a software
       run and a slice work again, and ``STATUS.HUNG`` reads 0. Both
       builds (the slices in the large build).
     - Sequencer, Hung engines, Run arbiter and Scheduler handshake;
       Run-time scheduler, Windows and slices
   * - ``hung_crc``
     - The POST image watchdog aborts the reader, which is then held busy.
       IMG records the hang once, after the hung-engine fault, and the hang
       replaces the watchdog event and goes to ``FIRST``. A software IMG
       key is refused with the hang fault, a keyed POST records IMG as
       failed with the hung-engine code, and the AHB port stays idle.
       ``STATUS.HUNG`` reads 0 before the hang and 1 while the reader is
       held busy. After the release it reads 0, and a POST and a software
       run read the image. Both builds.
     - Sequencer, Hung engines and Run arbiter; Records and codes
   * - ``frozen_fatal``
     - A fatal event (logic and memory sources) forced at the
       fault-collector inputs for one cycle, on each cycle from three
       before the fall of ``rst_n`` to four after the internal warm reset
       asserts. An event before the internal reset reaches the retained
       fatal status and ``err_n_o`` stays low across the reset. Both builds.
     - Clocks and resets; Fault collector, Warm reset
   * - ``frozen_record``
     - A POST of MEM and LOGIC, with mb_lbist held busy so that LOGIC
       waits. The March engine's ``done`` is forced with a failure for one
       cycle, on each cycle from three before the fall of ``rst_n`` to
       beyond the internal warm reset. A failure reported before the
       internal reset keeps its MEM record and ``FIRST``, also in the two
       frozen cycles, and the recovery aborts LOGIC. A later one is lost
       and MEM reads ABORTED with ``FIRST`` empty. The bank is compared
       with the model after each reset. Both builds.
     - Clocks and resets; Result bank, Recovery after a warm reset

Memory repair: models and random maps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every macro model holds its part of the repair chain and the repair
latches that ``rep_upd_o`` loads. A read or write goes through the active
repair word: a replaced row is served by its spare row, a replaced bit by
its spare column, and the array cells behind them are neither read nor
written. The testbench chains the macros from ``rep_sdo_o`` to
``rep_sdi_i``, can hold any link stuck at 0 or 1, and counts shifts and
update pulses. The bound checker ``tb_rep_chain_chk`` asserts at the
top's ports that shift and update are never high together, that an
update is a one-cycle pulse, that it follows two passes of
``42 * NMEM`` shifts in which the second pass was sent equal to the first
and came back unchanged, that every ``fn_ready_o`` is low in the window
before the update that the repair section gives, and that no macro is
accessed from the cycle before the update to the cycle after it. The
window length is taken from the transaction-level model. The engine's
bound checker asserts that the memories under test are held through
each load and that any other memory is held only while the loader holds
for the update.

The expected verdicts come from ``dv/model/bira_model.py``. It tries
every choice of up to two failing rows and two failing bits, with
retired slots left out, and returns the repair with the fewest spares.
``bira_model.py --self-test`` checks it on hand cases and against a wider
enumeration on small maps. ``dv/model/repair_cases.py`` writes eight case
files per build to ``dv/tests/cases/repair``, each with its stuck-at
regions, the state and fewest spares of every memory, and the run's
result. Odd seeds repair every failing memory and even seeds hold one or
more unrepairable memories. The small build's first seed has no fault.
Every file fails all four memories of one lane at their last and first
addresses, and mixes single cells, full rows and columns, words with
three to eight failing bits, two cells of one row or one column and
cells of adjacent addresses.

Four more files per build (``spares_*.txt``) add stuck-at cells to spare
rows or columns: in one row slot, one column slot or both row slots. A
faulty spare row has three failing bits in its first word, more than the
spare columns can hide, and a faulty spare column fails in three rows
without array fails, so the retry always retires the faulty slot itself.
The generator keeps only maps whose minimal repairs all agree on which
faulty slot they take, and gives the retired slot and the memory's final
state (repaired, unrepairable, or a faulty spare again).

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Covers
     - Answers
   * - ``rep_random``
     - The faults of the case file named by ``+REP_CASE``, then a
       software MBIST in the reset configuration. ``STATE``, ``ROWS`` and
       ``COLS`` of every memory against the file: the state, the fewest
       spares, every injected cell under a replaced row or bit, and an
       empty word without a repair. Each macro's active word equals its
       entry, and the entries beyond the build's memories read zero. A
       file write in the first load is refused (``STATUS.BUSY``,
       ``WR_REFUSED``). The result follows the result table, and is
       checked against the file's. ``STATUS.REPAIRED``, ``irq_o`` with ``CTRL.IRQ_EN``,
       one load, or two when a memory took spares, of ``2 * 42 * NMEM``
       shifts each, ``err_n_o`` high when every memory was repaired, and
       the ``MB_SRC_MEM`` events and ``FIRST`` of unrepairable ones.
       Functional reads and writes at every faulty address of each
       repaired memory. In the large build a software transparent run of
       the whole lowest repaired memory then passes with no load and
       keeps its words. Both builds, eight files each
     - Memory repair: Repair word and chain, Analysis, Solution file,
       Flow of a destructive run, Window 10 registers
   * - ``rep_random_order``
     - The same checks with ``ROW_FAST`` set and a background other than
       solid, so the analyzers take the fails in another order. Both
       builds
     - Memory repair: Analysis; Memory test, Addressing and backgrounds
   * - ``rep_random_spares``
     - The checks of ``rep_random`` on the files with faulty spares. A
       retried memory ends in the state of the file without the retired
       slot in its word, a memory whose second rerun fails ends in
       ``MB_REP_SPARE`` with ``MB_CODE_MEM_SPARE``, and a retry adds two
       loads. Both builds, four files each
     - Memory repair: Flow of a destructive run, Solution file
   * - ``rep_random_link``
     - After a flow that repairs its memories, one random link of the
       chain (``rep_sdo_o`` to memory 0, between two memories, or the last
       memory to ``rep_sdi_i``) is held at 0 or 1. A repair-load run and a
       software MBIST end with ``MB_CODE_MEM_CHAIN``, the item of the
       first mismatching bit, ``STATUS.CHAIN_FAULT`` and no update, and
       every macro keeps the repair of its last complete load. A link at 1
       stops the MBIST at its first load with the entries emptied, and a
       link at 0 passes that load and stops the one after the March.
       Released, a repair-load run brings the file to the macros. Both
       builds
     - Memory repair: Repair word and chain, Repair-load run
   * - ``rep_random_budget``
     - The checks of ``rep_random`` with a budget of 3, random weights of
       0 to 3 and one memory of weight 4. Lanes wait for each other
       between the flow's steps, the heavy memory is skipped with its
       ``MB_SRC_MEM_CFG`` event and keeps an empty entry, and the result
       is ``MB_CODE_MEM_BUDGET`` unless a memory is unrepairable. Both
       builds
     - Memory repair: Flow of a destructive run; Memory test, Power
       budget
   * - ``rep_random_subset``
     - A full flow, then a second one on random memories with the faults
       left in place. The tested memories are analyzed afresh from the
       raw array, and the others keep their entries and their macros'
       repair. Functional traffic to the untested memories is taken while
       the chain shifts, waits no longer than the model's update window
       and reads the repaired words. Unrepairable memories are always
       tested again. Both builds
     - Memory repair: Flow of a destructive run
   * - ``rep_sram_model``
     - The macro model alone, with repair words forced into two macros.
       Functional reads and writes see the spare rows and columns in place
       of faulty array cells, the faults of spare cells, and the array
       faults again once the repair is removed. Both builds
     - Testbench

The macro model lets a spare column replace its bit also in a word that
a spare row serves. The specification leaves this open, and the fault
maps avoid depending on it. It also leaves open whether an unrepairable
memory left out of a later run counts in that run's result,
whether ``STATUS.REPAIRED`` is set when the only repair of a flow failed
its retry, what a ``MB_REP_SPARE`` entry's word holds, and whether a retry
whose memories took no spares loads the file a second time. The tests
accept either answer in those cases, and ``rep_random_subset`` always
tests unrepairable memories again.

Memory repair: flow
~~~~~~~~~~~~~~~~~~~

The model ``mb_tlm_rep`` extends the March model with the repair flow.
It holds the solution file, each macro's active repair word, the spare
cells and their faults, and the chain with an optional stuck link. A
destructive run with ``CTRL.EN`` set goes through the steps of the flow
as the specification gives them. The model runs the six sub-analyzers on
each memory's fails in the order the lane reads them, loads the file bit
by bit through the chain with the second-pass compare, reruns the
repaired memories through their spares and retries with the retired
slot. It predicts the file and its states, the macros' words, the result
and its fault events, the loads and update pulses, the shifts, and the
least and greatest length of the run. Each step is also kept with the
file and macros as they stand while it runs, so a cut test can compare
the state it leaves.

The directed tests below run a POST of the MEM stage alone unless they
say otherwise. The failure log is cleared before each run, because the
specification does not say whether a run start clears it. Every test
compares ``RESULT``, ``FAIL_MAP``, the log, ``STATE``, all 16 ``ROWS`` and
``COLS``, the repair ``STATUS`` and ``CTRL``, the macros' active words,
the update pulses and shifts, ``irq_o`` and the fault collector with the
model. The functional-port tests (``rep_fn_window`` to
``rep_fn_flow_stop``) are the exception. They record the ports in every
cycle around each load and judge them against the load timing alone,
with only the result and one macro's word beside it.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Covers
     - Answers
   * - ``rep_maps``
     - One memory at a time with a single cell, a full row stuck at 0, a
       full column, a word with three failing bits (a row), two cells of
       one row, two cells of one column, and a map of ten cells that only
       order 2 repairs with all four spares. The column runs as a
       software MBIST, the others as POSTs. Each passes with
       ``MB_CODE_MEM_REPAIRED`` and a count of 1, two loads, no fault
       event and ``err_n_o`` high throughout. Both builds
     - Memory repair: Analysis, Solution file, Flow of a destructive run
   * - ``rep_back_to_back``
     - Programmed single-read elements put the fails of adjacent words in
       adjacent cycles. A column taken on the first fail covers the next
       two, and a row covers the following words of its row. Both builds
     - Memory repair: Analysis (a decision is complete in the cycle of
       its fail)
   * - ``rep_lane_ends``
     - In every lane the first memory fails its last read and the next
       memory its first reads. Each gets its own row solution and the
       count is two per lane. Both builds
     - Memory repair: Analysis
   * - ``rep_rp2``
     - Two repairable memories keep ``err_n_o`` high and the stage passes
       with their count. With an unrepairable memory (five cells on a
       diagonal) beside a repairable one, the fault collector counts
       exactly one ``MB_SRC_MEM`` event, ``MB_CODE_MEM_UNREP`` with that
       memory, and ``err_n_o`` falls once. A software run with two
       unrepairable memories and one whose spare rows are both bad raises
       three events, the first for the lowest memory although a higher
       one ended first. Both builds
     - RP2; Memory repair: Flow of a destructive run, result table
   * - ``rep_rp3``
     - A POST stores a two-row solution. Four more cells appear, and after
       a warm reset, which keeps the file and the macros' words, a second
       POST analyzes the raw array and passes with columns 4 and 5 and
       row 40. The six cells have no other cover of two rows and two
       columns, which the brute-force search of the model confirms. Five
       cells cannot force all three spares. Both builds
     - RP3; Memory repair: Flow of a destructive run, step 1
   * - ``rep_rp4``
     - A bad cell takes spare row 0, which has a stuck cell of its own.
       The rerun fails, row slot 0 is retired, and the retry passes on
       spare row 1 after four loads. With spare row 1 also bad the memory
       ends in ``MB_REP_SPARE`` with one ``MB_CODE_MEM_SPARE`` event. A
       stuck cell of spare column 0 retires column slot 0 the same way.
       Both builds
     - RP4; Memory repair: Flow of a destructive run, steps 4 and 5
   * - ``rep_rp5``
     - Two neighbouring memories are repaired, then the link between them
       is held at 0 and at 1 and a second flow runs on the other
       memories. The first load fails with ``MB_CODE_MEM_CHAIN`` and the
       item of the first mismatching bit, no update pulse comes, the
       macros keep the words of the first flow and the untested memory
       keeps its entry. A link held at 0 under a full flow passes the
       empty load and fails the load of the solutions: the entries stay
       repaired, the macros empty, and ``STATUS.REPAIRED`` stays clear.
       Both builds
     - RP5; Memory repair: Repair word and chain
   * - ``rep_cut_warm``, ``rep_cut_stop``, ``rep_cut_supply``
     - A flow with a retry (one bad cell, spare row 0 bad) cut by a warm
       reset, the stop key or a rail out of its window, in the analysis
       March, in each pass of every load, in the rerun and in each step of
       the retry. In a March the supply stop is a rail out of its window.
       Monitoring judges a rail only after 16 samples, longer than a load
       pass, so in a load it is a conversion timeout of rail 0, placed in
       the middle of the pass from the cycles of an uncut run. The small
       build has no such stop in the first pass of the empty load, which
       ends before monitoring has started a conversion. The step reached
       is told from the shifts and test accesses. No update pulse
       comes from the cut load, the stage reads ABORTED, the entries
       written before the cut and the macros' words stay, and functional
       requests placed at the cut and at the first cycle after the reset
       wait and complete with correct data. Both builds
     - Memory repair: Flow of a destructive run (stop, abort and warm
       reset), Repair word and chain
   * - ``rep_fn_load``
     - Back-to-back functional writes and reads to a memory not under
       test, from the first shift of the empty load and of the solution's
       load to beyond the update, and a read of the memory under test
       placed in the empty load. The stream is taken while the chain
       shifts and waits at each update exactly as long as the model
       predicts, and the read of the memory under test is not taken while
       the chain shifts. A repair-load run then streams to both memories,
       which wait only at the update. None is lost and the data is
       correct. Both builds
     - Memory repair: Repair word and chain (functional ready during a
       load)
   * - ``rep_fn_window``
     - Back-to-back reads to every memory through a repair-load run.
       ``fn_ready_o`` of every memory is low in exactly the two cycles
       before ``rep_upd_o`` and the cycle of ``rep_upd_o``, and high in
       every other cycle from eight before ``load_i`` to eight after the
       update. One memory has a stuck cell under a spare row that the
       load removes, so the read taken three cycles before the update
       returns the old repair's data and the read taken in the cycle
       after it the new one. Both builds
     - RP6; Memory repair: Repair word and chain
   * - ``rep_fn_fault``
     - Repair-load runs through a link held at 0, which fails only the
       last shift of the second pass, and held at 1, which fails the
       first. The first may hold the ports only from two cycles before
       the update's cycle through that cycle, the second never holds
       them, and neither pulses ``rep_upd_o``. Both builds
     - RP6; Memory repair: Repair word and chain, Load timing
   * - ``rep_fn_flow``, ``rep_fn_post``, ``rep_fn_retry``
     - A software March with repair, the same as the MEM stage of a
       POST, and the software March with a bad first spare row, so that
       the flow retries and loads four times. Three memories are under
       test: one repaired, one clean and one heavier than the budget.
       They are held from ``load_i`` to the cycle after ``load_done_o``
       in every load and are ready in the cycle before the first load.
       Those that no lane takes next are ready again two cycles after
       ``load_done_o``. Every other memory streams reads and is held in
       exactly the update window, and the data memory shows the repair
       change at the window's edges. The result is the budget failure
       of the heavy memory. Both builds
     - RP6; Memory test: Collar timing; Memory repair: Flow of a
       destructive run
   * - ``rep_fn_stop``
     - The engine abort of a stop key is placed in each cycle from six
       before the update of a repair-load run to the one after it. Where
       the update still goes out the window is exact, otherwise the
       ports are held only inside the window, the reads see the old
       repair and the macro keeps its word. Both builds
     - RP6; Memory repair: Repair word and chain, Load timing
   * - ``rep_fn_flow_stop``
     - A stop in the first pass of the empty load of a software flow.
       The memories under test are held up to two cycles after the last
       shift and free from four cycles after it. The others are never
       held, and the run ends ABORTED. Both builds
     - RP6; Memory repair: Load timing
   * - ``rep_load_run``
     - Software writes a word for every memory, including one entry
       beyond ``NMEM`` in the small build, and the states. A repair-load
       run (``TARGET`` 5) loads them, every macro holds its word, and a
       cell under a loaded spare row stays hidden from a March with
       repair off. A stop key and a warm reset in the second pass of a
       repair-load run leave the macros as they were, with no update.
       Through a stuck link the same run fails with ``MB_CODE_MEM_CHAIN``
       and ``CHAIN_FAULT``. Both builds
     - Memory repair: Repair-load run, Window 10 registers
   * - ``rep_load_bad_ucode``
     - Repair-load runs with programmed microcode of one element with no
       operation, and with an operation count of seven in the third
       element. Each loads and updates every macro's word and passes with
       ``MB_CODE_NONE``. No ``MB_SRC_MEM_CFG`` event is raised, so its
       count, ``FIRST`` and ``irq_o`` with the source enabled stay as they
       were, and ``err_n_o`` stays high. A software MBIST with the same
       microcode fails with ``MB_CODE_MEM_CFG``, item 0xFF and one event, a
       repair load after it still raises none, and the MEM stage of a POST
       fails like the software run, with no load. Both builds
     - Memory test: Run and result, Fault events; Memory repair:
       Repair-load run
   * - ``rep_sw_writes``
     - ``STATUS.BUSY`` during a flow, and writes to ``ROWS``, ``COLS``
       and ``STATE`` during it are ignored and set ``WR_REFUSED``. After
       the flow the same writes are taken, and the macros keep their
       words. Both builds
     - Memory repair: Window 10 registers
   * - ``rep_transparent``
     - A memory repaired with a spare row and a spare column takes random
       contents and a software transparent run over all 4,096 words, then
       scheduler slices of 1,024 words. No load, no miscompare, no fault,
       the contents are identical afterwards and the slice invariance
       checker sees no change. Large build
     - Memory repair: Flow (a transparent run never loads); Transparent
       mode
   * - ``rep_irq``
     - ``STATUS.REPAIRED`` after a repairing flow drives ``irq_o`` while
       ``CTRL.IRQ_EN`` is set, masked and unmasked, untouched by a W1C of
       another bit and cleared by its own. A flow without a repair leaves
       it clear. Both builds
     - Memory repair: Window 10 registers
   * - ``rep_repaired_stop``
     - A software March with repair on the last memory alone, whose stuck
       cell takes a spare row, with ``CTRL.IRQ_EN`` set. A reference run
       dates done from the first shift by ``irq_o`` on ``SW_DONE``, and
       the stop key's abort is then placed in each cycle from six before
       done to the one after it, with ``SW_DONE`` masked. Up to the cycle
       before done the run ends ABORTED with ``STATUS.REPAIRED`` clear and
       ``irq_o`` low. From done on it passes with ``MB_CODE_MEM_REPAIRED``
       and a count of 1, and ``irq_o`` rises in the cycle after done. At
       every point the file, the macros' words, the log, both loads and
       their shifts match the model, and no fault event is raised. Both
       builds
     - Memory repair: Flow of a destructive run (``STATUS.REPAIRED``,
       result table); Internal interfaces, Engine handshake and Repair
   * - ``post_budget_repair``
     - The reference configuration of ``post_budget`` with every memory
       needing a row whose first spare row is bad, so every memory is
       repaired and retried. Every watchdog keeps its reset value. Prints
       ``FIGURE budget_repair``, checks the POST under 2,500,000 cycles,
       the MEM stage inside the model's bounds and below its watchdog,
       and the file and macros of all sixteen memories. Large build,
       200-flop chains, run like ``make budget`` with
       ``+TEST=post_budget_repair``
     - RP1; Memory repair: Budget

The March tests (``mem_faults``, ``mem_coupling_wrap``,
``mem_log_overflow``, ``mem_budget``, ``mem_ucode``, ``mem_warm_march``,
``mem_log_saturate``), ``post_full_mem``, ``flt_sources`` and
``flt_sources_engines`` clear ``CTRL.EN`` and keep their old checks.
``mem_post_pass`` and every other POST keep repair on and expect the
empty load, which makes the MEM stage ``2 * 42 * NMEM`` cycles longer.

Cover points of the flow are sampled in ``tb_cover`` from the top's ports
and from software's reads: the empty load, the analysis March, the load of
the solutions, the rerun, the retry's first load, a spare failed, a chain
fault and a repair-load run, and each of the four states read from
``STATE``.

JTAG access
~~~~~~~~~~~

The model ``mb_tlm_jtag`` holds the TAP's table and the tck side of the
access register: the held fields, the pending access, the sticky busy,
the bad-scan flag and the last result. It gives the captured ``STATUS``,
``ADDR`` and ``DATA`` of every scan and the outcome of every update. The
clk side is given as cycle counts from the ``tck`` edge that flips the
request toggle, one ``tck`` edge after the update edge, where cycle *c*
ends at the *c*-th rising edge of ``clk`` after it. The copy edge is edge
4, and it sees the ``jtag_unlock_i`` and ``trst_n_i`` levels from before
edge 2, so a level that changes in cycle *c* is seen by the access when
*c* is 2 or less. The bus cycle is cycle 6, or cycle 7 when cycle 6 is
the first access cycle of an APB transfer. A warm reset whose ``rst_n``
falls in cycle *c* freezes cycle *c* + 3 on, and the access fails when
the freeze covers its copy edge or its bus cycle. After a long warm
reset whose ``rst_n`` rises in cycle *c*, the freeze covers cycles up to
*c* + 3. A capture earlier than 5 ``clk`` plus 3 ``tck`` periods after
the update finds the access pending, and one later than 8 ``clk`` plus 4
``tck`` periods finds it done. Every test captures the result of an
access at the first ``tck`` edge past that bound.

A JTAG write of window 0 has the same effect on ``mb_tlm`` as the APB
write: a POST key sets the port of the next POST, and a bank clear clears
the bank. ``RUN.PORT`` and ``PREV_RUN.PORT`` follow each POST, the strap
giving 0, APB 1 and JTAG 2, and the bank checks of every test compare
them. The run arbiter's model refuses every keyed start from one port
while a software run or self-check of the other is active, and keeps the
port of the latest grant for ``STATUS.SW_PORT``.

Tests that time an access against ``clk`` run ``tck`` at a quarter of
``clk`` with its rising edge a quarter period after a rising edge of
``clk``, so each update falls in a known cycle. The others run ``tck``
free. Every test runs in both builds.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Covers
     - Answers
   * - ``jtag_tap``
     - Every transition of the state table, each from a state reached by
       the shortest TMS path, then a walk through Capture-IR to Shift-IR
       that must raise ``tdo_en_o`` on arrival and shift out ``00001``.
       IDCODE after ``trst_n_i`` and after five TMS-high clocks from BYPASS
       and from Shift-DR of ACCESS, BYPASS as a one-stage delay for its own
       and three unused opcodes, IDCODE and BYPASS while locked
     - JTAG access: TAP controller and instructions
   * - ``jtag_clocks``
     - Writes and reads of a stored register, ``ID``, ``IRQ_EN``, an
       unused offset, an unmapped window, a signature register before the
       LBIST is done, with ``tck`` at 50, 10 and 1 MHz against ``clk`` at
       96 MHz, and at 50 and 10 MHz with ``clk`` on the 16 MHz oscillator.
       A capture three ``tck`` cycles after an update at 50 MHz is busy.
       Checks that ``tck`` ran at its set rate
     - JTAG access: ACCESS data register, Crossing and register access
   * - ``jtag_lock``
     - Locked writes, reads and keys fail and change nothing. The unlock
       rises and falls in cycles 1 to 5 after the request toggle of a write, and
       the register shows whether the write was done
     - JTAG access: Crossing and register access
   * - ``jtag_reset_sweep``
     - ``rst_n`` falls in cycles 1 to 6 after the request toggle of a
       write to ``ROWS0`` of window 10, and in cycles 2 to 4 after a bank
       clear. ``trst_n_i`` falls in cycles 1 to 4 after a write to
       ``IRQ_EN`` and in cycle 2 after one to ``ROWS0``. A request made and
       answered inside a warm reset. Each write is done whole with ok or
       not at all with failed, as the model says. A ``trst_n_i`` pulse
       between the update edge and the toggle edge of a write to
       ``IRQ_EN`` and to ``ROWS0`` cancels it: the register keeps its
       value, no acknowledge comes, and the next capture gives ok with the
       data of the read before it. Pulses in cycles 1 to 3 after the
       toggle edge follow the copy-edge rule. Every write is repeated
       after the pulse
     - JT1; JTAG access: Resets
   * - ``jtag_clk_stopped``
     - With ``clk`` stopped: a write, a second write that sets the sticky
       busy and changes no held field, a third that is dropped. Once
       ``clk`` runs the first write is done and the others are not, busy
       stays until ``CLEAR``, and ``CLEAR`` with a write op does nothing
       else. A no-operation update while pending, a bad scan with the
       sticky busy and one while pending, ``trst_n_i`` clearing the sticky
       busy but not the pending access, and IDCODE and BYPASS with ``clk``
       stopped
     - JT2; JTAG access: ACCESS data register
   * - ``jtag_bad_scan``
     - Scans of 48, 50, 1, 0 and 97 bits and a five-TMS recovery out of a
       scan carrying a stop key: nothing is performed and the next capture
       fails, the one after gives the last result again. A full scan
       through Pause-DR is accepted, op 3 does nothing, and ``trst_n_i``
       clears the bad-scan flag
     - JT3; JTAG access: ACCESS data register
   * - ``jtag_order``
     - An APB write posted after each of cycles 0 to 7 from the request
       toggle of a JTAG write or read of the same register. The final value, and the
       value the JTAG read returns, follow the bus order the model gives,
       including the bus cycle moved past an APB access cycle
     - JTAG access: Crossing and register access; Interface
       specification, Simultaneous events
   * - ``jtag_reset_traffic``
     - APB traffic with a JTAG scan cut by ``trst_n_i`` and followed by an
       access from the first ``tck`` edge after it. ``rst_n`` rising in the
       cycle before and the cycle of a request toggle, the copy landing in the
       first cycle without the freeze or in the freeze, with APB held
       across the reset. A power-on reset in a scan, and an access from
       the third ``tck`` edge after it
     - JTAG access: Resets
   * - ``jtag_tck_stop``
     - ``tck`` stopped low and high in Shift-DR, high in Pause-DR, low and
       high while an access crosses, and a change of period and phase
       between scans
     - JTAG access: Ports, Crossing and register access
   * - ``jtag_targets``
     - From JTAG: a POST with every stage disabled (its bank and
       ``RUN.PORT`` read over JTAG), the self-check, a logic run ending at
       its configuration check, a two-element March on one memory, a
       repair load, a two-word image, the scheduler on and off (ignored in
       the small build) and a bank clear, each result read over JTAG
     - JTAG access: Software ownership; Run keys
   * - ``jtag_owner``
     - An APB image run refuses JTAG starts of every target and the
       self-check with BUSY, a JTAG stop ends it. The reverse from JTAG,
       with an APB stop. The same port starts a self-check beside its own
       run. The refusal bits cleared by W1C from the refusing port.
       ``STATUS.SW_PORT`` after each grant, and ``RUN.PORT`` and
       ``PREV_RUN.PORT`` of POSTs from APB, JTAG and the strap, and after
       a bank clear
     - JT4; JTAG access: Software ownership
   * - ``jtag_apb_random``
     - APB and JTAG masters at once, each reading and writing the
       read-write and write-one-to-clear registers of every mapped window
       (the keys left out), with unprivileged APB writes setting the access
       events. A bus monitor applies each access in its bus cycle, APB from
       the pins and JTAG from its request toggle, and every read is compared
       with the copy. ``tck`` runs at two or three ``clk`` periods at a
       fixed phase, where APB may reach the JTAG register in the
       neighbouring cycle, or free at about 43 MHz, where APB keeps off the
       register that JTAG has in flight. The figures count JTAG bus cycles
       next to APB ones by window, register and kind
     - JTAG access: Crossing and register access; Interface
   * - ``jtag_apb_sweep``
     - One register of each window and of each table (LBIST records, seed,
       golden and X-mask tables, March microcode, the repair solution file,
       clock-monitor registers): an APB write with a JTAG read and a JTAG
       write with an APB read of it, with the APB access cycle from three
       before to three after the JTAG bus cycle, then the read-back
     - JTAG access: Crossing and register access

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

Unit testbenches and the budget run
-----------------------------------

Each unit testbench drives one engine through its register bus and
engine handshake and checks it against a model of its own. ``make unit``
runs both testbenches in both builds.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Testbench
     - Covers
     - Answers
   * - ``tb_mbist``
     - The memory-test engine with its collars, failure log and macros,
       and a scoreboard of functional traffic. Clean runs of four lanes in
       parallel, faults with and without row-fast addressing, log
       overflow, the power
       budget, programmed microcode, transparent runs, a warm reset at
       every cycle of the transparent element and in mid-March, and an
       abort.
     - Memory test; DR1; R2-4
   * - ``tb_lbist``
     - The logic-test engine with its pattern source, compactor and
       reference circuit in every domain, against a model of the pattern
       source and compactor. POST and software runs, service segments
       with low-power records, abort and continue, configuration errors,
       a diagnostic run, self-check and fault insertion, preempted slices,
       isolation and run timeouts, and warm reset while isolated. A
       monitor checks the order of every scan-enable low window.
     - Logic self-test; R2-1; R2-2

``tb_lbist`` also runs four cases of the logic-test case set in the large
build and one in the small build, one of them with table reads during the
run and one with a stuck-at injected in the circuit under test.

``post_budget`` runs the power-on test of the large build in the
reference configuration, with 200-flop chains, the reset program and a
1 MiB image. POST must end within 2,500,000 ``clk`` cycles of the release
of ``rst_ret_n``, with every stage passing and ``err_n_o`` high. The run
prints the measured length, the model's bounds and the model's figure for
each stage as ``FIGURE budget_*`` lines. It is run by ``make budget`` rather than the
regression list because it needs its own image and chain length.

The proofs (``rst_ctrl``, ``flt``, ``col_log``, ``seq_arb`` and
``seq_walk``) cover the reset order, the fault collector and the safety
error, the failure log, the run arbiter and the order of the stage
records. Each mutant names the test or unit run that must kill it.
