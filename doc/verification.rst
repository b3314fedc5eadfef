============
Verification
============

The top-level testbench drives one ``dr_dfe`` instance from plain
SystemVerilog classes. ``tb_top`` owns the clock (2,712 ps, the period of
368.64 MHz rounded down to whole picoseconds), the reset, one interface per port group and the
instance, built with ``CFG.paths`` set by its ``PATHS`` parameter and every
other field at the product value. A test is a class derived from
``dr_test_base``, picked at run time with ``+TEST=<name>``. Every run starts
from random initial state (``+verilator+rand+reset+2``) with assertions on and
a fixed seed, and prints ``PASS`` or ``FAIL`` as its last verdict line.

Expected values come from models written from the interface specification:
the register model here, the transaction-level model of the transmit path in
``dv/model`` and the NumPy scripts in ``dv/py``. None of them reads the RTL.

Environment
===========

The classes live in the package ``dr_tb_pkg`` (``dv/tb/``). ``dr_env`` builds
one of each and starts them before the test's ``startup`` task.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Class
     - Job
   * - ``dr_axil_driver``
     - AXI4-Lite master. ``write(addr, data, resp)`` and
       ``read(addr, data, resp)`` block until the response. ``post_write``
       and ``post_read`` queue a transfer and return its ``dr_axil_item``,
       which ``wait_done`` waits for, so several transfers can be in flight.
       ``max_valid_delay`` (cycles before a valid rises) and
       ``ready_percent`` (chance of ``bready`` and ``rready`` per cycle) set
       the stalls. With 0 and 100 the channels carry a transfer every cycle.
       The item records the handshake edges of address, data and response.
       A reset aborts every transfer in flight.
   * - ``dr_carrier_source``
     - One carrier stream (``env.sources[path][carrier]``). It plays
       ``samples`` (32-bit words, I low) once or in a loop, sample ``k`` due
       at ``start + (k - lead) * period`` plus a random offset inside its
       period. ``rate_period(rate)`` gives 3, 6 or 12 cycles. In
       ``DR_SOURCE_BURSTY`` mode it also holds groups of samples back and
       drops single samples (``hold_percent``, ``hold_max_periods``,
       ``drop_percent``), which makes the carrier underflow. A source keeps
       its valid high through a reset.
   * - ``dr_carrier_monitor``
     - Reports every accepted carrier beat with its path, carrier, data and
       handshake edge.
   * - ``dr_dac_monitor``
     - Samples ``dac_data`` and ``dac_valid`` of every path at every edge.
       It can keep a record per path (``keep[path]``) and write a path's
       valid cycles to a text file (``dump_open``), one line of cycle and
       four sample codes per cycle.
   * - ``dr_strobe_gen``
     - Frame strobe every ``frame_length`` cycles from ``start``.
       ``move_next(delta)`` shifts the next strobe (the later ones follow
       it), ``skip_next`` leaves one out, ``wait_strobe`` waits for the next
       one, ``next_strobe`` gives its edge and ``strobes`` lists the edges so
       far. ``next_block_strobe`` and ``seen`` give the same strobes one
       cycle later, as the block sees them.
   * - ``dr_watchdog``
     - Fails the test when the edge count passes the test's ``cycle_limit``
       (or ``+CYCLE_LIMIT=<n>``).
   * - ``dr_reset_checker``
     - Runs in every test. At every edge with ``rst_n`` low, at the edge at
       which it is first seen high and at the two after that, it fails the
       test if any ready signal, ``bvalid``, ``rvalid``, ``dac_valid`` or
       ``irq`` is not low.
   * - ``dr_obs_model``
     - Observation switch and receiver (``env.obs``), off until a test sets
       ``enabled``. Every cycle each path's DAC samples go through that
       path's own ``dr_pa_model``. The switch passes the path in
       ``obs_select`` while ``obs_select_valid`` is high, and the receiver
       applies an integer delay (``delay``) and a fractional one
       (``fraction``, cubic Lagrange), the complex gain ``gain`` at
       ``phase``, Gaussian noise (``noise_rms``), rounding to 16 bits with
       saturation, and ``obs_overrange`` when I or Q reaches
       ``overrange_level``. It sums each amplifier's output energy
       (``output_energy``) and can write one path's amplifier input and
       output, one line per cycle (``dump_open``).
   * - ``dr_pa_model``
     - Wiener-Hammerstein amplifier at the composite rate: a three-tap
       complex input filter, Saleh AM/AM ``a r / (1 + b r^2)`` and AM/PM
       ``c r^2 / (1 + d r^2)``, then a three-tap complex output filter. The
       filters and the nonlinearity differ a little from path to path, and
       none of them has the predistorter's structure.
   * - ``dr_reg_map``
     - The register map of the interface specification, section Registers.
       ``address(name, path, element)`` gives a byte address.
   * - ``dr_regs_model``
     - Register file model of the register tests. It predicts responses, RW
       read-back and the read value of identity and W1P registers.
   * - ``dr_listener``
     - Base class of anything that observes traffic. Override
       ``carrier_beat``, ``dac_sample``, ``frame_strobe``, ``reset`` or
       ``axil_write_accepted`` or ``axil_done`` and hand it to
       ``env.add_listener``.

Every monitor reads the ports just after a rising edge, so the value seen is
the one the design presents to that edge, and every reported cycle is the
edge number (``sys.cycle``). The cycle ``t`` of the specification is the
cycle that ends at edge ``t``. A carrier beat at edge ``n`` was captured by
the design at edge ``n``, and a read accepted at edge ``h`` samples its
register in cycle ``h + 1``. ``dr_dfe`` registers ``frame_strobe`` once, so
a strobe sampled at the port at edge ``n`` is the specification's strobe in
cycle ``n + 1``. ``dr_strobe_gen`` drives the port and tells the listeners
about the registered strobe, at ``n + 1``, so the model, the coverage and
every listener count from the strobe the block sees. A strobe sampled
before the reset synchronizer has released, or one followed by a reset
before the next edge, is never passed on. ``next_strobe()`` and
``strobes`` give port cycles, ``next_block_strobe()`` and ``seen`` the
block's, and the tests place their waits and expectations on the block's. A DAC sample at edge ``n`` was driven by a
register that was updated at edge ``n - 1``.

The transmit listener hands every register write to the reference model at
the end of the cycle in which the write takes effect, not when its response
comes. A write whose address and data were taken at edge ``h`` takes effect
at the end of the cycle before its ``bvalid`` rises, which is ``h + 1``
unless it waited, and a write through ``LUT_DATA``, ``STRUCT_WRITE`` or
``DPD_COMMIT`` reaches the actuator in ``h + 2``, one cycle in ``dr_regs``
and one in the register of the actuator arbiter, when the loop holds no
lock on the path. The driver records the
first edge with ``bvalid`` high for each write. The listener steps the model
one edge behind the clock and applies a write just before it steps the cycle
after its effect, so the write is always known by then, and it never goes in
ahead of the samples of an earlier cycle. The response of an actuator write
is compared with the model's prediction once it arrives.

The model steps the two paths of a pair as a unit. Before any path steps, it
takes the window sums that each output stage completed three cycles earlier
and hands them to the partner. After every path has stepped, each actuator
gets its partner's power of the pair that entered three cycles before, and
then the strobe or pair swap is applied from both pending flags of the
cycle. The order in which the paths are stepped therefore never matters. An
actuator request in the cycle of a strobe or pair swap is judged against
the state before the swap and is refused. The loop's pair pulse is not
built yet, so a test sets it in the model (``pair_pulse``) for the cycle in
which it reaches both actuators.

The reset helpers of ``dr_env`` are ``reset_assert`` (drops ``rst_n`` at a
random point inside a cycle, or at ``+RESET_PHASE_PS=<n>`` after an edge),
``reset_release`` (raises it a quarter period after an edge),
``reset(cycles)`` and ``wait_out_of_reset``, which returns at the first edge
at which the ports may accept a transfer. Every run holds ``rst_n`` low
from just after time zero for eight cycles. Simulation models an
asynchronous reset by its falling edge, and a reset net inside the design
that starts low from the random initial state has none, so the reset checker
starts at edge 1.

Writing a test
==============

A test extends ``dr_test_base`` and implements ``run``. ``startup`` holds
reset for eight cycles and returns when the ports are out of reset, and a
test can override it. ``final_check`` runs after ``run`` for checks at the
end. ``reg_write(name, value, path, element)``, ``reg_read`` and
``reg_check`` reach a register by its name in the specification and fail on
an unexpected response. ``arm_commit`` and ``wait_commit_applied`` drive the
shadow commit, and ``check`` and ``check_equal`` count errors. Any error
makes the test fail, whoever reports it.

.. code-block:: systemverilog

   class tx_example_test extends dr_test_base;
     virtual task run();
       reg_write("CAR_CFG", 32'h4000_0001, 0, 0);
       arm_commit();
       env.strobe.start(3_686_400, 100);
       wait_commit_applied(1000);
     endtask
   endclass

A group of tests is one package that imports ``dr_tb_pkg``, includes its
test classes and has a function ``register_tests`` calling
``dr_test_registry::add("<name>", creator)`` for each of them, where the
creator is a ``dr_test_creator #(<class>)``. ``tb_top`` calls the function
of every group whose define is set.

.. list-table::
   :header-rows: 1

   * - Define
     - Package
     - Tests
   * - ``DR_TESTS_REGS``
     - ``dr_regs_tests_pkg`` (``dv/tests/regs``)
     - Registers, commit, interrupts, counters and reset
   * - ``DR_TESTS_TX``
     - ``dr_tx_tests_pkg`` (``dv/tests/tx``)
     - Transmit path against the reference model
   * - ``DR_TESTS_METRICS``
     - ``dr_metrics_tests_pkg`` (``dv/tests/metrics``)
     - CFR measurement run and the model checks
   * - ``DR_TESTS_ADAPT``
     - ``dr_adapt_tests_pkg`` (``dv/tests/adapt``)
     - Adaptation engine at the top level, on its own binaries ``adapt_p2``
       and ``adapt_p8`` (two and eight paths)
   * - ``DR_TESTS_RX``
     - ``dr_rx_tests_pkg`` and ``dr_rx_tdd_tests_pkg`` (``dv/tests/rx``)
     - Receive chains against the receive model, and the receive timing
       against its own calculation, on the binaries ``rx_p2`` and ``rx_p8``

Stimulus
========

Configurations come from constrained-random classes in ``dr_tb_pkg``. Each
holds ``rand`` fields whose constraints give the legal space of the interface
specification, so a plain ``randomize()`` draws any setting that software may
write. A test narrows that space with inline constraints, and a directed test
holds every value it needs in the same way. Every class prints itself with
``print()``, and the tests print each configuration as they apply it, so the
log of a failing seed shows what was running.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class
     - Fields and rules
   * - ``dr_rand_carrier``
     - Enable, rate, gain, NCO frequency and the frequency and gain after a
       retune. The frequency is drawn in kHz plus a fraction of a kHz in step
       codes. The occupied band (100, 50 or 20 MHz for the three rates) stays
       inside the stretch that the path leaves free, before and after the
       retune.
   * - ``dr_rand_path``
     - Path enable, carrier enables and rates, CFR stage count (0 to 2),
       thresholds, half windows (16 to 32), clip threshold, DPD enable, NCO
       sync and its source path, transmit and backoff gain. Its
       ``post_randomize`` places the enabled carriers in random order across
       a band of plus or minus 250 MHz without overlap, draws each as a
       ``dr_rand_carrier`` and draws a ``dr_rand_dpd``.
   * - ``dr_rand_dpd``
     - Branch enables and the sample and bin delays of the eight branches.
   * - ``dr_rand_tdd``
     - Frame length (at least ``FRAME_MIN``), a period that divides it,
       ``ramp_log2`` from 0 to 8 and four windows. An enabled window is never
       empty and is at least ``2^ramp_log2`` cycles long, counted across the
       end of the period when it wraps, so both ramps fit.
   * - ``dr_rand_txout``
     - ``METER_CFG`` window (``meter_log2``, the whole 4-bit field), transmit
       and backoff gain, DPD enable and the two CFR half windows over the
       whole 6-bit field (0 to 63), so a test can draw codes that the
       specification clamps.
   * - ``dr_rand_dpd_op``
     - One operation of ``tx_dpd_random``, declared with that test: its kind
       (LUT writes, structure, structure and commit, immediate commit in a
       window gap, commit at the strobe, DPD enable change, weighted 4, 2,
       1, 1, 1 and 1), path, bank, LUT address and up to 128 entries.
   * - ``dr_rand_engine``
     - Capture length (``length_log2`` 10 to 13), trigger offset, loop
       delay, power floor, retries, settle time, ``mu`` (0 to 1), NMSE target
       below the ceiling, margin of at least 1, convergence count, tracking
       interval and the basis. The orders of the enabled branches add up to
       at most 32. The float settings are drawn as integers in millionths or
       billionths and converted.

For example, ``tx_random`` draws each path with

.. code-block:: systemverilog

   cfg.require(cfg.randomize() with {
     foreach (threshold[s]) threshold[s] inside {[4000 : 14000]};
     tx_gain inside {[16'h2000 : 16'h5000]};
   });

``require`` fails the test and prints the object when ``randomize()`` does
not return 1. Verilator drops the weights of a ``dist`` in an inline
constraint (it acts as ``inside``) and holds a ``dist`` of a class
constraint as a hard choice that an inline constraint cannot override, so
the classes carry no ``dist`` and ``tx_random`` draws its weighted enables
with ``$urandom`` and holds them inline. The one exception is the kind of
``dr_rand_dpd_op``, whose ``c_kind`` is turned off with
``constraint_mode(0)`` where a test needs one kind. Verilator solves constraints with the SMT solver ``z3``, which
must be on ``PATH`` at run time, and it manages about 100 calls a second at
best (a path with its four carriers takes a few tenths of a second), so tests
draw once per frame or per visit. Verilator also mishandles constraints on
array sizes, so the classes size and fill their queues in
``post_randomize`` and never constrain a size. Sample payloads (carrier
samples, and the LUT entries of most tests) stay plain ``$urandom`` values.
``dr_rand_dpd_op`` draws its LUT entries as free 16-bit fields and folds
them into range, because ``z3`` returns sparse bit patterns, mostly near
zero or all ones, for a field under a range constraint.

Values that software can write but that the specification clamps or
rejects lie outside these classes, except the meter window and the CFR half
windows of ``dr_rand_txout``. ``tx_clamp`` draws its out-of-range half windows
there with inline constraints, and ``tx_clamp`` and ``tx_frame_min`` write
the other clamped codes on purpose and check that they act as the specification says (see the
test plan), and ``tx_ramps`` and ``tx_meters`` cover the ramp and meter
codes. The engine's clamps (``length_log2`` outside 10 to 13, orders adding
up to more than 32) have no top-level test yet.

The adaptation tests draw their engine settings through ``dr_rand_engine``
with every value held, which checks them against the legal space.

``make regress SEEDS=<n>`` runs the random tests (``REGRESS_TESTS``, the
transmit and register tests and the receive tests that draw their settings)
for seeds 1 to ``n`` outside CI, in ``build/regress``, with one result line per
test and seed and a closing count. A run is named ``<test>_seed<n>`` and
runs with ``SEED=<n>``, so one seed of a test can be run again with, for
example, ``make test-tx_random SEED=17``.

Register tests
==============

The register tests check timing to the cycle wherever the specification
gives it. Reads are issued back to back with no stalls, so each read samples
a known cycle, and the test compares every sampled value with the cycle in
which the specification makes the change. For example, the commit test
reads ``STATUS`` in every cycle around a strobe and expects
``COMMIT_ARMED`` to read 1 up to cycle ``S`` and 0 from the apply cycle
``S + 1`` on. A write of one to a status bit is placed around the cycle in
which its source sets it, and the result is predicted from the handshake
cycle that the driver recorded. Counters are read in every cycle while an
underflow occurs in every third one, so every three consecutive reads must
add up to exactly one.

Receive timing
==============

The receive tests of ``dr_rx_tests_pkg`` compare the receive ports with the
receive model, and the model also places the receive window. So that a
misreading shared by the model and ``dr_tdd`` cannot pass unseen,
``rx_tdd_timing`` (package ``dr_rx_tdd_tests_pkg``) imports nothing from
``dv/model``. Its expected values come from ``dr_rx_window_calc``, a small
class that steps the frame timer, the commit decision and every path's
receive side one cycle at a time, written from the TDD section of the
interface specification ("Timer state", "Commit decision and apply",
"Receive window and switch point", "Closed window" and "Receive commit").
It learns of strobes from the strobe generator and of arms from the
handshake cycle of the ``COMMIT_ARM`` write, and gives the window flag and
the frame-start flag of every path in every cycle at ``dr_rx_path``, the
switch points with and without a commit, the receive epoch and the cycles
of the status events.

The test reads the receive side back only at the ports and registers of
``dr_dfe``. Carriers 0 to 2 of every path run at 122.88 MS/s behind
consumers that are always ready, and their reference cycles take the three
schedule slots in turn, so every cycle at ``dr_rx_path`` is presented in
one of their beats 28 cycles later (6 cycles to ``dr_ddc`` and its latency
of 22). A beat missing from its slot fails the run. Carrier 3 changes its
rate or enable at random commits, so the start and stop of each of its runs
pins the cycle in which ``dr_rx_path`` took a commit. Its first run is at
30.72 MS/s, whose single slot in twelve cycles fixes the schedule phase for
the later runs.

Arms are placed at random frame positions, but at least 20 cycles from any
cycle in which one cycle more or less would change the outcome (555 cycles
before a boundary, a boundary, a predicted strobe). The register reads are
compared only where no event or switch point lies within a few cycles of
the read. We made sure the test fails: with the expected window shifted by
one cycle, with the switch point moved by one cycle, with a resynchronization
closing one cycle late and with the offset clamp at 468 left out, each in a
copy of the test, and with fault row m036 applied to a copy of
``dr_tdd_rx``, every run of seed 1 failed. Seeds 1 to 10 pass, in 5 to 12
CPU-seconds each, so the test runs in ``make test``. On the coverage build,
seed 1 hits all 17 bins of its covergroups ``cg_rx_windows`` and
``cg_rx_steps``.

Measurements
============

``dv/py/cfr.py`` generates one draw of four 20 MHz NR carriers of 64-QAM at
30.72 MS/s, at -30, -10, 10 and 30 MHz, each at -20 dBFS rms, into its own
folder under ``$(BUILD)/tb/cfr``. A draw is one numerology and one symbol
seed:

.. list-table::
   :header-rows: 1

   * - Spacing
     - FFT
     - Subcarriers
     - Prefix
     - Symbols
   * - 15 kHz
     - 2,048
     - 1,272
     - 144
     - 6
   * - 30 kHz
     - 1,024
     - 612
     - 72
     - 12

Both loops are 13,152 carrier samples long. Each carrier is band-limited over
its whole loop, so the source can replay it without a seam. The test
``cfr_metrics`` plays two draws at once, one on each path of the two-path
transmit build (``tx_p2``), with both CFR stages at 7.8 dB above the
composite rms and the clipper at 7.5 dB. The scoreboard compares every DAC
sample of both paths with the model, and the test writes one loop of the
stimulus plus a margin from each path, about 164,000 DAC cycles. The loop is not a whole number of NCO periods, so
the carriers' relative phases, and with them the peaks, depend on the cycle
in which the sources start. The script then measures each draw:

* PAPR at 0.01% of the CCDF of ``|x|^2``,
* EVM per carrier. The carrier is mixed down, filtered and decimated, and its
  sample phase and start are found by circular correlation with the carrier
  file. The prefix is removed, each symbol is transformed, and the data
  subcarriers are compared with the transmitted symbols after one
  least-squares complex gain per carrier,
* ACLR as the worse of the two outer carriers against a band of the
  occupied width centred 20 MHz outside them, from a Welch PSD.

Before it measures the RTL, the script checks the measurement on NumPy
composites of seed 1 of each numerology without CFR (PAPR above 9 dB, EVM
below 1%, ACLR above 60 dBc) and hard-clipped at 6 dB (EVM above 2% and ACLR
below 50 dBc). The clean EVM is the band limit of the stimulus itself, about
0.4% at 15 kHz and 0.8% at 30 kHz. ``make cfr-metrics`` and ``cfr_targets``
both run symbol seeds 1 to 6 of both numerologies (``CFR_SEEDS`` and
``CFR_NUMEROLOGIES`` choose others) and print one line per draw and the range
of each figure. ``make cfr-metrics`` fails only when a figure cannot be
computed, and ``cfr_targets`` also fails when any draw misses a target. The
twelve draws take about two and a half CPU-minutes once the binary is built.

The closed-loop run uses the same four carriers on path 0 of the two-path
adaptation build. ``dv/py/adapt.py`` reads the window interiors that
``adapt_closed_loop`` dumps, one before the loop starts and one after each
of the first four iterations, and measures:

* ACLR of the amplifier output, with the bands of the CFR measurement and a
  Welch PSD on 8,192-sample segments,
* NMSE between the actuator input and the amplifier output, after an
  integer lag found by correlation, a fractional delay to 1/64 sample and a
  least-squares complex gain.

``adapt_eight`` measures every path of the eight-path build in the same way,
from one window dumped on all paths at once before the loop starts and one
after every path has had its own four iterations. Only the final NMSE is
computed, because the alignment search takes about 13 seconds per window.

Before it measures, the script checks itself on a NumPy composite. A copy
delayed by 37.3 samples, scaled and with noise 40 dB down must read -40 dB
within 1 dB, and the ACLR must be above 60 dBc for the clean composite and
below 50 dBc for a compressed one.

The test ``tb_models`` drives a tone ramping from small signal into
compression through one ``dr_pa_model`` and a ``dr_obs_model`` receiver, and
``dv/py/models.py`` recomputes both from the written parameters with
``scipy.signal.lfilter``. The amplifier must agree within ``1e-9`` and the
receiver codes and overrange flags exactly.

Dual-band amplifier
-------------------

A pair of paths drives one amplifier, so the testbench has a second
amplifier class, ``dr_dual_pa_model``. It takes one sample of band A and one
of band B per call, at the band rate of 737.28 MS/s with full scale at 1.0,
and returns one sample for each observation receiver. Inside, each band is
interpolated by 4 to a composite at 2,949.12 MS/s, band A is mixed to
-552.96 MHz and band B to +552.96 MHz, and the sum goes through one
Wiener-Hammerstein amplifier. Receiver 0 mixes band A back to zero, filters
and keeps every fourth sample, and receiver 1 does the same for band B. The
cross-band terms therefore come from the amplifier and never from the
actuator's structure. The class stops at the receiver's band filter, so a
top-level test passes each output through its own ``dr_obs_model``
``receive()`` for the delay, gain, noise, 16-bit codes and overrange, as
``tb_models`` does for one band.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Setting
   * - Band offset
     - 552.96 MHz, 3/16 of the composite rate, so the mixers use a
       16-entry table
   * - Interpolators and receiver filters
     - One 72-tap Kaiser low-pass (beta 8, cutoff at half the band rate),
       computed in the class. Ripple 0.0009 dB up to 258 MHz (0.35 of the
       band rate), at least 80.8 dB down from 479 MHz (0.65)
   * - Memory filters
     - Three complex taps each side of the nonlinearity, one band sample
       (four composite samples) apart, the values of ``dr_pa_model`` for
       path 0
   * - Nonlinearity
     - Saleh AM/AM (1.0, 0.6) and AM/PM (0.35, 0.6), written as a complex
       gain of ``|v|^2`` so that no arctangent is needed

The constructor takes a pair number and spreads the taps and Saleh
parameters by 0.02 per pair, as ``dr_pa_model`` does per path. Each call
costs 144 real-by-complex products for the two polyphase interpolators (18
taps per phase), four amplifier samples with six complex products, a cosine
and a sine each, eight mixer products and 144 products for the two
receivers, which compute only the sample they keep.
In ``tb_models_dual`` (``make test-tb_models``) the 4,096 calls took 0.03
to 0.04 seconds, under 10 us each, so a pair at two samples per cycle adds
about 20 seconds per million cycles.

We chose the offset from where the amplifier's products fall. A complex
baseband amplifier puts band products only at odd multiples of the offset,
and on the composite they fold back modulo 2,949.12 MHz. Each band spans
plus or minus 40 MHz, a product of order k about 40k MHz, and ACLR reads
plus or minus 59.2 MHz around a band centre (the outer carriers and the
channel beyond each).

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Order
     - Folded position
     - Distance from the nearest band centre
   * - 3
     - -+1,290.24 MHz
     - 737.28 MHz, in the receivers' stopband
   * - 5
     - -+184.32 MHz
     - 368.64 MHz, so the product reaches 168.6 MHz from the centre
   * - 7
     - +-921.6 MHz
     - 368.64 MHz, reaching 88.6 MHz from the centre
   * - 9
     - -+921.6 MHz
     - 368.64 MHz, reaching 8.6 MHz from the centre

Every product up to the seventh order therefore stays out of the other
band's measured span, and the first that lands on a band centre is of order
15. With the offset at a quarter of the composite rate the third-order
product would land on the other band, and at an eighth the seventh-order
one would, with the two bands' spans touching. Note that the folded fifth-
and seventh-order products are an artefact of the composite rate. They fall
inside each receiver's passband beyond 88.6 MHz, where the dual-band basis
cannot fit them, so they count in the NMSE but not in the ACLR.

The test ``tb_models_dual`` runs in the ``top_p2`` binary after ``tb_models``
(same make target). It drives band A with two tones, alone and small, small
beside a strong tone in band B, and alone at two higher levels. Band B must
lower band A's gain by at least 3 %, band A must compress by 20 % at full
drive, and receiver 1 must see band A at least 80 dB down while band B is
off. A copy of the test with band B left off failed on the first of these. ``dv/py/dual.py models`` reads the written parameters and samples and
recomputes the run in NumPy. The taps must agree within ``1e-12`` and both
receivers' outputs within ``1e-9``. The check then alters its own record
seven ways (one output off by ``1e-6``, receivers swapped, receiver 1 one
sample late, one input code off by one, one filter tap off by ``1e-9``, the
AM/PM 1 % stronger, the record cut below 1,000 samples) and fails unless
every altered copy is rejected.

Dual-band references
--------------------

``dv/py/dual.py`` also holds the NumPy references for a pair capture. For
band X with partner P, it aligns observation X to reference X over plus or
minus 64 samples and to 1/64 sample, forms the error ``e = u - G g/|g| y``
with the record's reference gain ``G`` as ``adapt.py`` does, and solves
``numpy.linalg.lstsq`` on the basis ``u(n - m_k) s_k(n - l_k)^p``. The bin
centre ``s_k`` comes from branch k's source: the own bin of ``|u_X|^2``, the
partner bin of ``|u_P|^2`` or the joint bin of ``(|u_A|^2 + |u_B|^2)/2``
(sum of the squared codes, shifted right by one), all through the squared
bin edges of the actuator. Source code 3 indexes by the own bin. ACLR is
taken per band by Welch PSD on 4,096-sample segments, and NMSE per band
after the same alignment.

A pair capture is written as ``pair.txt``, one item per line.

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Line
     - Meaning
   * - ``structure X EN MD LD ORD SRC``
     - Band X (``a`` or ``b``): enable bits, sample delays, bin delays and
       orders 4 bits per branch, sources 2 bits per branch
   * - ``reference_gain X G``
     - Reference gain magnitude of band X
   * - ``step X MU``
     - Update step of band X, needed with ``lut`` lines
   * - ``lut X K B BI BQ AI AQ``
     - Entry B of branch K of band X before and after the update, LUT codes
       with 1.0 at 16,384 (all 1,024 entries, or none)
   * - ``sample RA_I RA_Q RB_I RB_Q OA_I OA_Q OB_I OB_Q``
     - One sample of the references and observations of both bands, 16-bit
       codes, at least 1,024 lines

``dual.py lstsq FOLDER`` judges every band that has ``lut`` lines: the
hardware's update must leave at most 0.5 dB more error than lstsq. A band
without them (a held band) is only reported, and a record with no judged
band fails.

``dual.py selfcheck`` is the test ``dual_numpy`` and takes 7 to 12
seconds. It checks the prototype's ripple and stopband, that one band alone
puts less than -70 dB of itself into the other receiver's measured span, and
that the NMSE and ACLR measurements read a known error and see compression.
It then runs both bands through the amplifier twin in a closed loop. Each
band is 16,384 samples of the four-carrier composite of the CFR measurement
(band B from a later, mirrored stretch) at 0.16 rms, the actuator is the
NumPy LUT model with eight branches and 30 coefficients per band (own
orders 6, 4, 3 and 2 at delays 0 to 3, partner orders 4 and 3 and joint
orders 5 and 3 at delays 0 and 1), the LUTs are regenerated at the bin
centres and rounded to LUT codes, and the observation is rounded to 16-bit
codes. Each iteration makes one direct-learning update of both bands with
step 1.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Figure (``make test-dual_numpy``)
     - Band A
     - Band B
     - Target
     - Result
   * - Observation ACLR without predistortion
     - 32.71 dBc
     - 33.88 dBc
     -
     -
   * - Observation ACLR after four iterations
     - 61.53 dBc
     - 62.79 dBc
     -
     -
   * - ACLR improvement
     - 28.81 dB
     - 28.91 dB
     - at least 15 dB
     - met
   * - NMSE after four iterations
     - -54.98 dB
     - -55.92 dB
     - below -35 dB
     - met

The same loop with every branch indexed by the own magnitude improves the
ACLR by only 1.41 and 1.59 dB and stops at -29.40 and -31.11 dB NMSE, and
the self-check fails unless it misses the targets, which shows that the
amplifier's cross-band terms are what the partner and joint sources fit.
Finally the script writes the first capture of the loop as ``pair.txt``,
with the loop's own update as the LUTs, and ``lstsq`` must pass on it
(-55.67 against -55.68 dB for band A). It must reject two altered records
(band B's LUTs with half the update, band A's sources recorded as own) and
refuse one without band B's reference gain. This is a check of the amplifier
model and the basis, not of the RTL. No top-level test writes a pair
capture yet.

Unit testbenches
================

The benches in ``dv/unit`` drive one unit at its own ports. The DUC, CFR and
register-timer benches use the classes of ``dv/model``, so the unit and the
top level are checked against the same model. The DUC bench steps ``dr_duc_model`` in
every cycle and compares the composite, ``s_axis_tready``, ``underflow``,
``combiner_sat`` and ``nco_phase``. The CFR bench steps ``dr_cfr_model``,
which holds the two ``dr_cfr_stage_model`` instances and the
``dr_clip_model`` that the path model uses, together with the pulse
builder's timeline from the CFR section of the specification (the first
write, the hold behind a swap that has not reached stage 1, the drain after
a swap and the last write). It compares ``out``, ``dropped``,
``pulse_valid`` and ``build_busy`` in every cycle. At the top level the path
model's stages take each finished pulse at the commit instead, because the
register model keeps commits clear of running builds. The register-timer
bench runs ``dr_regs`` and ``dr_tdd`` together and steps ``dr_tdd_model``,
the class that ``dr_tx_model`` uses for the commit decision, the events, the
epoch and the sideband. It compares every sideband field, ``commit_take``
and ``commit`` in every cycle, and ``EVENT_STATUS``, ``STATUS`` and the
shadow read-back at its reads. ``dr_tdd`` holds the block's strobe register,
so the bench's strobe schedule names the cycles in which the timer sees a
strobe, the port is driven one cycle earlier, and the model steps on the
bench's own copy of the register. The register output and
``decision_slot`` are compared with that copy and the model in every
cycle. The capture bench steps ``dr_cap_model`` on the port values of
every cycle and compares every output of ``dr_cap`` in that cycle. Its
scenarios lay out the TX window of the captured path from the request
cycle, so that a reject cause can be placed in an exact cycle of the
capture, and they read back both buffers through the alignment port after
each capture. The eight ``cap_*`` tests share one binary, as the
gain-control, CFR, DDC and DUC tests share theirs. Which units keep a
bench, and why, is given in the test plan, section "Unit tests".

A shared binary is a file target on its sources, and ``make test`` builds
the binaries of the chosen tests before it starts any of them. A test that
finds its binary stale rebuilds it under a lock, and Verilator links it
under a temporary name that is then renamed over the old file. A running
test therefore keeps the binary it started with, and a starting test never
sees a half-written one. Each link adds a line to ``builds.log`` beside the
binary.

The correlator and solver benches read their cases from files that NumPy
writes and write back what the unit produced, which NumPy then checks.
``tb_corr``, ``tb_chain`` and ``tb_solve`` share the clock, watchdog and
file handling of ``dv/unit/case_files.svh``, and their Python checkers share
``dv/py/engine_files.py`` for the case format, the solver float and the
verdict. The engine register block and the actuator arbiter are checked
against the register table and the arbitration rules, with stand-ins for
the units around them. The shared blocks have small self-checking benches
of their own.

Running
=======

``make test`` runs every test and closes with a summary, one line per test,
then ``known failures: N`` and ``N passed, N failed``. A test passes when its
make target exits 0 and the last ``PASS`` or ``FAIL`` line of its log is
``PASS``. ``make test`` fails when any test fails, with one exception: a test
named in a ``:Test: name`` line of the known-failure list
(``dv/known_failures.rst``) is printed as ``KNOWN FAIL name`` and counted
apart, so CI stays green while the failure stays visible. A listed test that
passes is printed as passing and counted with the passes. A listed test
that was not part of the run is named in a note. A ``:Test:`` line that
cannot be parsed and a missing list fail the run.

The fragment ``dv/tests/top.mk`` defines two
templates for the groups' fragments:

* ``$(call dr_tb_binary,BUILD_NAME,PATHS,FLAGS,SOURCES)`` builds
  ``$(BUILD)/tb/BUILD_NAME/Vtb_top`` with the group's define and files in
  ``FLAGS``.
* ``$(call dr_tb_test,TARGET,TEST,BUILD_NAME,PLUSARGS)`` defines
  ``test-TARGET``, which brings the binary up to date and runs test
  ``TEST`` in ``$(BUILD)/TARGET``.

The register tests and ``tb_models`` share one binary per path count
(``top_p2`` and ``top_p8``), and the CFR measurement runs in the two-path
transmit binary (``tx_p2``). For example, ``make test-regs_access`` builds
the two-path binary and runs one test, and ``make cfr-metrics`` runs the CFR
measurement. A single test can also be run
by hand from the binary with ``+TEST=<name>``, ``+verilator+seed+<n>`` and
``+CYCLE_LIMIT=<n>``. ``+PROBE_DUMP`` makes ``regs_commit`` print every
register value it sampled.

Coverage
========

``make coverage`` runs ``make test`` again in ``build/coverage`` with
``COVERAGE=1``, which builds every Verilator binary with ``--coverage-line``
and ``--coverage-user`` and binds the test plan's cover points
(``dv/coverage/dr_cover_points.sv``) and the probe covergroups
(``dv/coverage/dr_cover_groups.sv``) into the top-level binaries. Each run
writes its data to ``build/coverage/coverage/<test>.dat``, named after the
test because several unit benches run from the repository root.
``scripts/coverage.py`` then merges the files with ``verilator_coverage``,
prints line and branch coverage per file, per RTL folder and in total, the
cover points and the covergroup bins, writes ``uncovered.txt`` and an
annotated copy of every source (``annotated/``) beside the data, and checks
the result. ``COVERAGE_TESTS`` limits the run to some tests, for example
``make coverage COVERAGE_TESTS="tx_lut regs_access"``.

The target fails when any of these holds:

* the instrumented ``make test`` fails (a known failure does not count),
* a test that passed left no data, or a test did not run,
* line or branch coverage of ``rtl/`` is below 90% in total,
* a cover point of the test plan is never reached (see the test plan,
  section "Cover points in the coverage build"),
* a covergroup left no data, or one of its bins was never hit and is not
  excluded,
* a row of an exclusion file matches nothing, or an excluded bin was hit.

Lines and branches are measured on ``rtl/`` only. ``dv/coverage/coverage.vlt``
turns line instrumentation off for the testbench, the reference model, the
unit benches, the probe modules and the behavioural models of the memory
macros in ``rtl/sim``. Cover points and covergroups are recorded wherever
they are declared.

Covergroups
-----------

The covergroups record which configurations the tests gave the design and
what it did with them. Verilator ignores ``binsof`` and its
``get_coverage()`` returns 0, so every group uses plain coverpoints and
crosses, and the script reads the bins from the merged database. A bin is
named ``group.coverpoint.bin``, a cross bin joins the bins of its
coverpoints with ``_x_`` (for example ``cg_tdd.x_ramp_windows.long_x_four``),
and the counts of all instances of a group are added.

The groups of ``dr_coverage`` (``dv/tb/dr_coverage.svh``) sit in a listener
that ``dr_env`` adds in every top-level test. It keeps its own
``dr_regs_model`` from the writes answered ``OKAY`` and samples what
software committed at the first frame strobe after an accepted
``COMMIT_ARM``. The build without coverage compiles them too, because they
are ordinary testbench classes.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Group
     - Sampled
     - Coverpoints and crosses
   * - ``cg_carriers``
     - At a commit, for every enabled path with an enabled carrier
     - Path, rate mix (one rate of three, two rates, three rates) crossed
       with the number of enabled carriers
   * - ``cg_cfr``
     - At a commit, for every enabled path
     - Stage count, the threshold (below ``0x2000``, below ``0x4000``,
       above) and half window of each stage that is on, and the clip
       threshold (off or the same ranges)
   * - ``cg_retune``
     - At a commit, for every enabled path with an enabled carrier
     - A changed ``CAR_NCO`` on a carrier that was already enabled,
       crossed with the NCO sync enable of ``PATH_CTRL``
   * - ``cg_tdd``
     - At a commit with at least one window enabled
     - ``ramp_log2`` (0, 1 to 3, 4 to 6, 7 and 8, above 8) crossed with
       the number of enabled windows
   * - ``cg_dpd_structure``
     - For every enabled branch of a ``STRUCT_WRITE`` that the actuator
       took, and of ``ADAPT_BRANCH`` when the loop is enabled for the path
     - Number of enabled branches crossed with the branch's bin delay
       ``l_k``, and the source (software or loop)

The probe groups are bound into units, because the events they sample
cannot be seen at the ports. They read the unit ports that the interface
specification names, and ``generator_free`` of both CFR detectors. The
groups bound into every path (``cg_cfr_window`` and ``cg_bank_swap``) take
their values as arguments of ``sample()``. Verilator 5.052 reads the module
variables of a bound covergroup from one instance only, so a group that
sampled its own variables would count path 1's values for every path.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Group
     - Sampled
     - Coverpoints and crosses
   * - ``cg_cfr_window`` (``dr_cfr``)
     - When a TX window leaves ``dr_cfr``, with the peaks assigned or
       dropped in both stages since the previous window left
     - Peaks per window, peaks per window in which all twelve generators
       were busy at once, and the peaks dropped by each stage
   * - ``cg_bank_swap`` (``dr_dpd_act``)
     - At every change of ``status.active_bank``
     - Position of the first pair from the new bank in its window (gap,
       on-edge pair, pairs 1 to 7 whose memory taps reach across the
       on-edge, later) crossed with an immediate or a strobe swap
   * - ``cg_loop_event`` (``dr_loop``)
     - At every bit of ``status.event_pulse``
     - The event crossed with ``status.event_path``
   * - ``cg_capture`` (``dr_loop``)
     - At every capture response
     - The status (accepted or the reject reason) crossed with the path of
       the request
   * - ``cg_protect_adapt`` (``dr_loop``)
     - At every rise of ``protect`` while the loop is busy
     - The tripped path being the visited one or another, crossed with the
       loop phase

A test can also keep a group in its own class, and ``make coverage`` counts
it like the others. ``cg_drain`` of ``adapt_lock_drain`` samples every
abandoned load: the enabled branches and the powers of the path's basis,
whether an enabled branch has order zero, the highest order, the path, where
the refusing commit fell in its gap and which side of the drain's end the
edge access aimed at. Every coverpoint has two bins, and the test draws its
two refusals on opposite sides of each, so the group is full on every seed.
``cg_clear`` of ``adapt_enable_load`` samples, for every enable cleared
during an identity load, which enable it was and the third of the load in
which the clear fell. The test places its five cases in the thirds in turn
and clears each enable at least once, so this group is full on every seed
too.

``dv/coverage/bin_exclusions.tsv`` lists the bins that need not be hit, one
row each with the bin and the reason. A ``*`` in the name stands for any
text. A row whose group has data but which matches no bin stops the run, and
so does an excluded bin that was hit, so the file stays honest as the groups
change.

Counting
--------

Verilator places two kinds of point. A line point sits on every block of
statements: the body of an ``always`` block, an ``else if`` arm, a ``case``
item. A branch point sits on each arm of an ``if`` (the ``if`` and the
``else``, also when the ``else`` is not written) and of a ``?:`` operator.
Every point names the source lines it holds, without those of nested blocks.
The script counts as follows.

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - Figure
     - What is counted
     - Covered when
   * - Lines
     - Every source line held by at least one line or branch point
     - Any point holding the line was reached
   * - Branches
     - Every branch point, by file, line, column and arm
     - The point was reached

A point is reached when its count is above zero in any instance of its
module in any run, so the eight paths and every unit bench add up. A line
that is held by no point (a declaration, a port, a ``generate`` branch that
no build elaborates) is not counted. The totals add up covered and counted
lines, and covered and counted branches, over all files, so they are not an
average of the files.

Exclusions
----------

``dv/coverage/exclusions.tsv`` holds every exclusion, one row each, with a
file pattern, the exact text of a source line (leading and trailing blanks
removed) and the reason. Every point on a matched line leaves the count. A
row whose text is ``*`` takes whole files, a row whose text is an
``ifdef`` or ``ifndef`` line takes the region up to the matching ``endif``,
and a row whose text is a function header takes the whole function.
Because rows match text and not line numbers, they stay valid while the RTL
moves around them, and a row that no longer matches anything stops the run
so that it is seen and removed.

Cost
----

We measured the instrumentation on the two-path binaries in CPU seconds,
because the machine was shared and wall times varied by a factor of five.
The plain figures come from ``make test-<name>`` and the instrumented ones
from the runs of ``make coverage``.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Step
     - Plain
     - Instrumented
   * - Build of ``adapt_p2``
     - 304
     - not timed whole
   * - Build of ``tx_p2``
     - 320
     - not timed whole
   * - Compiling the constructor file of ``tx_p2`` (``Vtb_top_vm_classes_Slow_1.cpp``)
     - part of the 320
     - over 390 at ``-O1``, stopped unfinished, and 29 at ``-O0``
   * - Run of ``adapt_overrange``
     - 20.3
     - 20.6
   * - Run of ``tx_dpd_reset``
     - 9.2
     - 12.5
   * - Run of ``tx_protect_edge``
     - 12.8
     - 19.9

Running costs 1% on the adaptation test and 36% to 55% on the two
transmit tests. Building costs far more. Verilator registers every point
of every instance in one constructor (about 19,000 calls in
``tx_p2``), and gcc at the project's ``-O1`` spends many minutes on that
file. The coverage build therefore compiles cold code at ``-O0`` and the
rest at ``-O1``. With these flags the six top-level binaries built in 45
minutes of wall time, two at a time on five cores of the shared machine
(``make coverage`` on five tests, ``JOBS=2``). ``adapt_p8`` took 19.5 minutes
of that and each of the others 12 to 16. We have no CPU-time figure for
these builds.

The covergroups of ``dr_coverage`` are compiled into the plain build too.
We built ``tx_p2`` once without and once with them, and ran two tests in
turns on both binaries, in CPU seconds.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Step
     - Without
     - With
   * - Build of ``tx_p2``
     - 290
     - 270
   * - Run of ``tx_random``, mean of five
     - 7.65
     - 7.74
   * - Run of ``tx_dpd_reset``, median of three
     - 4.33
     - 4.19

The differences are within the spread of repeated runs (7.1 to 8.5 s for
``tx_random`` on one binary), so the covergroups cost ``make test`` nothing
we could measure.

Because of the build cost and the slower transmit runs, ``make test``
stays uninstrumented, and ``make coverage`` builds and runs the suite on its
own. It therefore costs a second pass over the suite, about as long as
``make test`` itself, which is why it is not in the CI command yet. The time
limits of the tests are the same in both passes, so a transmit test that
runs close to its limit can time out under instrumentation.
