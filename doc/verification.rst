Verification
============

Correlator datapath
-------------------

The sample-to-dump path is checked against a Python reference model that
follows the Channel datapath, Commands and Snapshots and probes sections of
the interface specification. The model and the engine testbench were written
from the specification alone, without the RTL.

Reference model
~~~~~~~~~~~~~~~

The model lives in ``dv/model``. It is a transaction-level model of the
whole engine array and works on absolute tick numbers.

==================== ==========================================================
Module               Contents
==================== ==========================================================
``kg_types``         widths, packed-struct layouts of ``kg_pkg`` (packing and
                     unpacking of bus words), carrier table
``kg_codes``         code RAM image and its word addressing, E5a LFSR pairs,
                     secondary codes, the per-slot noise sequence
``kg_engine``        NCO advance, replica of every tap, carrier wipe-off,
                     24-bit clamped accumulation, half prompt, dumps, the four
                     pending registers per slot with their meeting rules,
                     generations, snapshots and probes
``kg_invariants``    closed-form phase of every channel run from its load and
                     the applied rates and slews, used to check the model
``kg_signal``        NumPy sample generator: spread signals at a chosen code
                     phase, code rate, Doppler and C/N0 in Gaussian noise,
                     quantized to ±7, with blanking bursts
``kg_frontend``      sample capture window, DC removal and requantization of
                     the front end
``kg_scenario``      one engine test case: memory loads, configuration, timed
                     commands, snapshots, probes, resets and the sample stream,
                     written out for the testbench and replayed in the model
==================== ==========================================================

Between two events (a command, a snapshot, a probe or a reset) a channel's
state moves by fixed rates, so the model computes whole spans of ticks with
NumPy. The clamp after every addition is exact. A span is first summed
without it, and only a span whose running sum leaves ±(2^23 - 1) is redone
sample by sample.

The model takes the following readings, where the interface specification
alone leaves a choice. The kg_corr section of the unit documents settles the
last three in the same way.

* The noise sequence gives its output for a sample before it steps, so the
  first sample after a load uses the seed's top bit.
* The late taps at the start of an E5a epoch read chip L-1 of the truncated
  sequence (the seeds stepped L-1 times), as the modulo in the replica rule
  gives.
* A stop ends the channel before its tick's sample and discards the partial
  sums. A dump already in the holding register is still delivered.
* Rates, slews and loads are checked against the slot's generation when they
  land in the pending register and again when they apply. A host start is
  taken unconditionally, and the generation is 0 after reset.
* Tap offsets beyond one chip act as one chip, and the blank count saturates
  at 2^17 - 1.

Only a command that reaches its slot after its apply tick depends on the
command latency. The check takes it from the testbench's log of each
handshake: a command accepted in cycle *t* is written into its pending
register from cycle *t* + 1 in the slot's cycles c2 or c3 (c3 alone for a
load) and is seen by the apply check of the slot's next c0. This holds when
no other command is queued ahead on the command bus, which is the case in
every late command of the tests below.

Model self-checks
~~~~~~~~~~~~~~~~~

``make test-engine_model`` runs four checks on the model alone.

* A second implementation, one tick at a time in plain Python, runs a short
  case with fast code rates (four channels, rate and slew commands on and
  next to epoch boundaries, a stop and restart, a load, a blanking burst).
  Every dump and every snapshot must match the NumPy model exactly.
* A strong signal at a known code phase is tracked by seven channels offset
  by -1 to +1 chip. The prompt power must peak at offset 0, the E5a power at
  half a chip must be near a quarter of the peak, the E1 power at a quarter
  and half chip must follow the BOC(1,1) correlation (1 - 3|τ|), and the
  noise correlator must hold under 5 % of the prompt power.
* Every engine case below is run through the model, and the closed-form
  invariants must hold on its dumps and snapshots.
* The front-end part settles its DC estimate (output mean within 0.6 of a
  step for input DC of -1.7, 0 and 3.1), keeps blanked samples at zero and
  the output within ±7, and counts one missing and one extra strobe in a
  stream with one of each. Only ``engine_model`` uses this part, because the
  engine testbench drives the engines directly.

Engine testbench
~~~~~~~~~~~~~~~~

``dv/tb/engine/engine_tb.sv`` instantiates ``kg_corr`` in the small
configuration (two engines, eight channels) with ``kg_code_mem`` (nine code
readers with the acquisition reader tied off, eight secondary readers), wired
as in ``kg_top``. It replays a case written by
``dv/scripts/engine_run.py gen`` into the build folder. The case holds a
sample stream (both bands, one sample per tick, held for the four cycles of
its tick) and a list of events stamped with
the tick in which they are presented: host writes of code, secondary and
tap-table words, channel configurations, commands on each of the five
command ports, snapshot and probe requests, resets and the probability of
``dump_ready`` in each cycle.

Like the front end, the testbench raises ``sample_valid`` in phase 0 of each
tick, keeps it low in reset and resumes at the next tick boundary after
reset. Two tests hold it high in all four cycles of each tick instead, which
the kg_corr section allows as well, and one of them resumes in the middle of
a tick.

The code memory is loaded before the first command. The testbench logs the
tick of the last host write and the check fails if a command landed before
it, because a slot reads its words when its start lands.

The testbench logs every command handshake, dump, prompt, snapshot
response, probe response, event pulse and reset, and the final
``chan_active`` and ``chan_gen``. It checks these rules by assertion, and a
violation is logged rather than stopping the run:

* a dump is held stable until ``dump_ready``,
* no command port, probe port or host port accepts a transfer in reset,
* no dump, snapshot, probe response or prompt is valid in reset.

The rules in reset fail ``engine_reset``, which resets the array in the
middle of traffic. The other tests only report them, because there they
concern nothing but the reset at time zero.

``dv/scripts/engine_run.py check`` then rebuilds the case from its seed,
replays it through the model with the logged handshake ticks and compares:

* every dump field, per channel in order, so a lost, duplicated or reordered
  dump is an error,
* the drain time of every dump against one epoch of its channel,
* one prompt per drained dump with its pilot and data prompt,
* every snapshot response (one per channel in channel order) and every probe
  response, with the NCO fields of every channel started since reset (a
  stopped channel keeps its state),
* the tick used by every probe, which must lie between the requested tick
  and 16 ticks after the probe's handshake,
* the counts of late-command and stale-generation events, no overrun event,
  and one saturation event per saturated dump,
* the final activity and generation of every channel,
* the closed-form invariants, on the model's dumps, snapshots and probes and
  again on those the array delivered,
* every simulation error, assertions in the RTL included.

Invariants
~~~~~~~~~~

For each run of a channel (from a start or load to the next stop, load or
reset) the check keeps one 64-bit carrier count and one code count in
2^-32 chip, starts them from the loaded state and adds each applied rate
times its duration and each applied slew. At every snapshot and probe the
state must equal this sum. At every dump the code count must have just
crossed an epoch boundary (chip 0 and a fraction below the code rate), and
exactly one epoch must have ended by advance since the previous dump of the
run. An epoch end without a dump before the run stops is an error, except
before a reset, which may take queued dumps with it. Slews that cross a
boundary are counted apart, because they produce no dump. The applied
commands are those the model found applied, so the check on the array's
output shows that its phases add up, and the comparison with the model shows
that the same commands were applied.

Tests
~~~~~

Each test is a make target that generates its case with a fixed seed, runs
the testbench and checks the log. Every test in this table has the checks
listed above.

=========================== =======================================================
Test                        Case
=========================== =======================================================
``engine_random``           Five E1 and three E5a channels at random code phases,
                            code rates within ±0.4 % of nominal and Doppler of
                            0.3 to 3 kHz. Twelve rate updates per channel carry
                            the Doppler through zero to its negative. Random
                            carrier and code slews, eight snapshots, ten probes,
                            60 % ``dump_ready``. The tick stamp wraps through
                            2^32 during the run.
``engine_cmd_mix``          Every channel gets a random stream of commands, about
                            one every two thousand ticks: rates, slews (carrier,
                            code up to a quarter chip and secondary up to ±30),
                            a rate and a slew in one tick, acquisition and
                            handover loads, a load meeting a rate, stops with
                            restarts, a stop meeting a rate, a pending rate
                            replaced by a newer one and rates of a stale
                            generation. Code rates of 0.3 to 0.7 chip per tick
                            keep the epochs short. Ten snapshots, twelve probes,
                            50 % ``dump_ready``.
``engine_taps_wrap``        Taps at +1, -0.25, -0.5 and -1 chip. Channels start
                            just before a code word boundary or the epoch wrap,
                            at code rates from 0.043 to 0.7 chip per tick (E1)
                            and up to 0.9 chip per tick (E5a), so every word
                            boundary and the wrap are crossed many times. Two
                            E5a channels cross the wrap with taps one chip
                            either side. Backward code slews over the
                            boundaries.
``engine_cmd_epoch``        Rate, slew and load commands applied on the first
                            sample of an epoch and on the last sample of one, a
                            rate and a slew in one tick, a load and a rate in one
                            tick, code slews over the epoch wrap in both
                            directions, and a rate and a slew (with secondary
                            slews of ±40 and ±63) on later epoch boundaries.
``engine_all_dump``         Eight E5a channels with one code state, so every
                            slot of both engines dumps in the same tick of every
                            epoch, with 30 % ``dump_ready``.
``engine_blank``            Blanking bursts on both bands (blanked samples keep
                            random values, which the engine must zero), bursts
                            over dump ticks, and a channel with a frozen code on
                            full-scale input whose sums must clamp.
``engine_restart``          All eight channels end an epoch within ten ticks while
                            ``dump_ready`` is held low, so the collector queue
                            fills and later dumps wait in their holding
                            registers. Four of the channels are stopped and
                            restarted at another Doppler before their held dumps
                            drain, and are then sent a rate update of the old
                            generation. A start on an active channel, an
                            acquisition load with the current and with a stale
                            generation, a handover load, a stop and a rate in one
                            tick, and a probe of a tick already passed. A load
                            made for the run that a stop ended, a rate to a
                            channel beyond the configuration and an unknown
                            operation, each a stale drop.
``engine_reset``            Reset for 17 cycles while all channels run and
                            commands and snapshots are in flight. Tap-table
                            writes and eight starts wait during reset and are
                            presented from the first cycle after it.
``engine_host_burst``       Seven channels dump in one tick with 25 %
                            ``dump_ready``. In that tick the host starts the
                            eighth channel with the default apply tick, and rate
                            updates follow for the seven. A timed stop and a
                            restart one tick later. No late-command event, and
                            snapshots at the apply ticks.
``engine_late``             On every channel, a rate 40 ticks late, a slew one
                            tick late, a rate issued in its own apply tick and a
                            rate 2^20 ticks late, then a stop ten ticks late. Each
                            late one must apply at the sample after it lands and
                            count one event.
``engine_fast_code``        Eight E1 channels with taps one chip either side at
                            code rates from 0.5 to 0.95 chip per tick.
``engine_hold_valid``       Each channel started alone, with ``sample_valid``
                            held for all four cycles of each tick instead of
                            phase 0 alone.
``engine_resume_midtick``   ``sample_valid`` held for whole ticks and resumed in
                            the middle of a tick after reset, at the start and
                            after a reset in mid-traffic. Restarts after it.
=========================== =======================================================

Results
~~~~~~~

Measured with ``make test-<name>`` at seed 1.

=========================== ====== ==========================================================
Test                        Result Figures
=========================== ====== ==========================================================
``engine_model``            pass   14 dumps and 4 snapshots equal in both model
                                   implementations, peaks at offset 0, invariants hold on
                                   all thirteen cases, front-end checks met
``engine_random``           pass   45 of 45 dumps, 8 snapshots, 10 probes
``engine_cmd_mix``          pass   77 of 77 dumps, 10 snapshots, 12 probes, 33 stale drops
``engine_taps_wrap``        pass   114 of 114 dumps, 5 snapshots
``engine_cmd_epoch``        pass   38 of 38 dumps, 8 probes, 5 stale drops
``engine_all_dump``         pass   48 of 48 dumps (six bursts of eight), 4 snapshots
``engine_blank``            pass   42 of 42 dumps, one saturated, 4 snapshots
``engine_restart``          pass   30 of 30 dumps, 4 snapshots, 1 late probe, 8 stale drops
``engine_reset``            pass   22 of 22 dumps, 4 snapshots, no transfer in reset
``engine_host_burst``       pass   28 of 28 dumps, 2 snapshots, no late command
``engine_late``             pass   17 of 17 dumps, 27 late commands, 4 snapshots
``engine_fast_code``        pass   83 of 83 dumps
``engine_hold_valid``       pass   11 of 11 dumps, 1 snapshot
``engine_resume_midtick``   pass   4 of 4 dumps, 1 snapshot
=========================== ====== ==========================================================

Each case simulates 60,000 to 260,000 ticks. With four tests running side by
side, each case took 7 to 45 seconds including generation and checking, after
a shared Verilator build of about a minute, and ``engine_model`` took 57 to
103 seconds.

Known issues
~~~~~~~~~~~~

None of the engine tests fails on the present RTL.

Not covered
~~~~~~~~~~~

* A snapshot or probe of a channel that has not been started since reset is
  compared only for its ``active``, generation, band and tick fields, not
  for its NCO state.
* Loads with a chip index at or above the code length, secondary indices at
  or above the secondary length, and secondary slews with a zero length.
* Commands queued behind one another on the command bus when they are late.
* A code slew that, with the code rate, moves more than one chip in a tick.
  The kg_corr section forbids it (``a_single_chip``), while the interface
  specification bounds the slew and the rate only one by one.
* The acquisition reader of the code memory is tied off, and the code memory
  has the readers of eight channels. E1 code rates near one chip per tick
  pass here, but the code memory section gives 0.75 chip per tick as the
  limit at the shipped size, which no engine test runs.


Tracking pipeline model
-----------------------

The tracking pipeline is checked against ``dv/model/trk_model.py``, a Python
model of kg_coh, kg_disc and kg_loop written from their sections of
``doc/units`` and from the interface specification, without the RTL. It
works one transaction at a time. kg_lock is not modelled. Its outputs are
logged and serve as the inputs of the units behind it.

Testbench
~~~~~~~~~

``dv/tb/trkpipe/tb_trkpipe.sv`` instantiates the production kg_coh, kg_disc,
kg_lock and kg_loop in the small configuration (eight channels), wired as in
``kg_top``. Dumps come from the dump-level signal model of the tracking
acceptance (``dv/tb/trk/trk_signal.cpp``, through DPI-C), which receives the
rate commands of kg_loop and the slews of kg_lock back at their apply ticks,
so the loop is closed. We compress time: the epochs whose ends lie within
2,048 ticks of each other form a batch, every channel appears in a batch at
most once, and the pipeline must drain before the next batch is computed.
Each epoch is therefore computed with every command of the channel's
previous dump known, as in the chip. For a channel marked in the scenario,
the bench stands in for kg_acq and loads the channel again (a new generation
and a ``first`` dump) after kg_lock raises its aided job. The bench can also
replay the dumps of a log open loop, in which case a batch ends before a
channel's next dump.

The bench logs every dump with the ``coh_ctrl`` word of its channel in the
cycle it is accepted, every ``kg_coh_txn_t``, ``kg_disc_txn_t`` and
``kg_lock_txn_t``, every rate and slew command, every verdict, acquisition
job, handover request and event of kg_lock, and from the signal model the
true secondary phase and mean phase error of every epoch. It asserts that every valid is held with stable data
until ready. Dumps arrive with random gaps, and both command ports see
random back-pressure.

Scenarios
~~~~~~~~~

``dv/scripts/trkpipe_run.py`` writes the scenarios from the seed, builds the
bench once and runs them. Each closed-loop run covers 2.5 s of signal. The
build and the four runs take about 80 seconds, and the four tests share them.

============ ===================================================================
Scenario     Contents
============ ===================================================================
``mixed``    Eight channels at 38 to 45 dB-Hz with a -0.8 Hz/s ramp. E1 sync on
             the complement at rotation 17, E5a sync at rotation 80 (a slew of
             -20), T_I targets up to 100 ms on both bands, third-order PLL and
             second-order DLL on one channel each, a 200 ms fade of 25 dB (a
             coast), 1 s fades of 35 dB past the 300 ms coast limit on E1 (an
             aided job, after which the testbench loads the channel again) and
             on E5a (a handover request), a stop, a restart in pull-in and
             one inside a 40 ms window, each followed by a dump of the old
             generation, a saturated dump, random blank counts
``random``   Eight channels with random band, C/N0 (36 to 48 dB-Hz), Doppler,
             ramp, carrier, code and secondary phase, T_I target and loop
             orders, all started in one tick so that their dumps meet
``replay``   The dumps of ``random`` again, open loop, with other gaps and
             back-pressure
``corners``  Synthetic dumps, open loop, on one E1 and one E5a channel. A
             strong prompt that follows the secondary code brings each to
             sync and track, then taps and half prompts at zero, on the axes
             and diagonals, at ±(2^23 - 1) and at random scales reach the
             four-quadrant discriminator. A restart, a stale dump, a saturated
             dump and blank counts up to 2^17 - 1
============ ===================================================================

Checks
~~~~~~

``dv/scripts/trkpipe_check.py`` replays the logs through the model. Every
transaction is compared per channel and in order, so a lost, duplicated or
reordered one is an error, and a check that finds nothing to compare fails.

=================== =============================================================
Test                Check
=================== =============================================================
``trkpipe_coh``     Every field of every ``kg_coh_txn_t`` bit-exactly: the six
                    coherent sums, half prompts, window length and T_I step,
                    generation and ``first``, saturation, blank count and the
                    secondary-sync result. The replayed windows must equal the
                    live run's.
``trkpipe_disc``    Fields passed from kg_coh and both powers bit-exactly. The
                    angles, code error and magnitudes have only an error bound
                    in the kg_disc section, so we check that bound against a
                    double-precision evaluation of the definitions: 2 LSB for
                    ``phase_err``, ``freq_err`` and ``code_err``, 2 plus 2^-26
                    of the value for the magnitudes.
``trkpipe_loop``    Every rate command bit-exactly (rates, generation, apply
                    tick, zero slews), from the logged ``kg_lock_txn_t`` through
                    the integer filter of the kg_loop section. A float64 twin of
                    the filter in NCO units, with the table's gains and no
                    rounding, must stay within 0.51 units of each commanded
                    rate. A second twin with the unrounded design gains of
                    the table generator is printed. Rate commands, slews and
                    ``kg_lock_txn_t`` of the replay must equal the live run's.
                    Every slew of kg_lock must match the window it answers
                    (generation, apply tick, secondary and carrier slew for the
                    rotation and complement, or a side-peak code slew).
``trkpipe_verdict`` ``coh_ctrl.restart`` must be high on exactly the first
                    dump of the channel after each sync slew. Two more rules
                    use the signal model's truth. A run takes its secondary
                    phase only from its own sync, so no dump after a run's
                    first may reach kg_coh with
                    ``coh_ctrl.synced`` high before a window of that run was
                    matched. No window wiped with a secondary phase other than
                    the signal's may get a good verdict, and neither may the
                    window whose match decides the sync, whose slew applies
                    2,048 ticks later. Channels 1 and 6 of ``mixed`` (a load after
                    reacquisition and a restart while synced) are the cases
                    for the first rule.
=================== =============================================================

Results on seed 1 (``make test-trkpipe_coh``, ``make test-trkpipe_disc``,
``make test-trkpipe_loop`` and ``make test-trkpipe_verdict``):

=========================================== ===================================
Measurement                                 Result
=========================================== ===================================
dumps, windows compared                     30,381 dumps, 6,856 windows, all
                                            exact
largest ``phase_err``, ``freq_err`` error   0.94 and 0.94 LSB (bound 2)
largest ``code_err`` error                  0.75 LSB (bound 2)
largest magnitude error beyond 2^-26 of it  1.00 (bound 2)
rate commands compared                      6,852, all exact
slews compared                              28, all as specified
float64 loop against the commands           0.4998 units carrier (2.8 mHz),
                                            0.5056 units code
runs with a sync carried into a new run     0 of 2 restarted or reloaded
good verdicts on a wrong secondary phase    0, and 0 on windows deciding a sync
=========================================== ===================================

Limits
~~~~~~

* The loop integrators live in the state RAM of kg_loop and are not visible
  at its ports, so we check them only through the commands. A difference
  below 2^31 in the Q32.32 integrators that never reaches a rounded rate is
  not seen.
* The kg_coh section does not say what ``sync.complement`` and
  ``sync.rotation`` hold when ``found`` is low, so they are compared only
  when it is high.
* The 32-bit saturation of the coherent sums cannot be reached by legal dumps
  and is not exercised.
* kg_lock's own decisions (states, estimates, T_I steps) are logged but not
  checked against a model. Its slews, its verdicts and the sync it hands to
  kg_coh are checked as described above, and the replay shows that its
  decisions do not depend on timing.
* The kg_disc section gives only error bounds for the angles, the code error
  and the magnitudes. A bit-exact model would need the rounding of every
  micro-rotation shift, the arctangent constants, the rounding of the gain
  multiply and of the final angle, the steps of the linear-mode division and
  the rounding of 0.75 D and 0.5 D.
* A window that decides a sync gets a good verdict, although its slew applies
  2,048 ticks later. A snapshot taken between the decision and the apply tick
  would see the synced flags with the old secondary index and, after a
  complement, the carrier half a cycle off. kg_meas is not in this bench, so
  this case is not run.
* The scenario depends on the signal model's DPI-C functions, which belong to
  the tracking acceptance bench.

Acquisition
-----------

``kg_acq`` is checked against a Python reference model written from the
kg_acq section of the unit specification, without the RTL. The testbench
replays a generated case through the RTL and logs everything seen at the
ports, and the check replays the same jobs through the model.

Reference model
~~~~~~~~~~~~~~~

``dv/model/acq_model.py`` follows the specification step by step: the time
link (offset O), the dwell plans of aided, cold and verification dwells, the
slot rates, the BOC(1,1) replica from the code RAM image, the carrier wipe-off
with ``kg_carr_cos`` and ``kg_carr_sin``, the coherent rounds of each lane,
power and scaling, the 24-bit noncoherent map, the mean, the threshold, the
zig-zag window, M-of-N verification, the result and the load command. One
dwell is computed for all lanes and slots at once with NumPy. All sums are
integers below 2^24 in magnitude, so the single-precision products are exact.

The model needs two things that only the engine knows: the start count S0 of
every dwell and the time of every result. The testbench reads S0 (address
0x1005) every 256 cycles while a job runs, and the check keeps the last value
seen before each dwell's first sample. The sample after ``result_valid``
gives the count and tick that the load command is built from.

Where the specification leaves a choice open, the model takes the reading
below. Each was confirmed against the RTL in ``acqv_map``.

* The first sample after reset has count 0.
* A verification dwell is centred on the cell reported so far, so after a
  passing dwell the next one moves to that dwell's largest cell.
* ``result.tick`` is ``time_now`` in the cycle of ``result_valid`` or in the
  cycle before, so it may be one below ``time_now`` at ``result_valid``.
* After a verification dwell, address 0x1000 holds that dwell's own
  threshold, while the decision uses the threshold of the search dwell.

Testbench and samples
~~~~~~~~~~~~~~~~~~~~~

``dv/tb/acqv/tb_acqv.sv`` instantiates ``kg_acq`` with ``kg_code_mem`` as in
``kg_top``. The replica reader is id ``NumChan`` and the other readers request
random words in 40 % of their cycles, so the replica words meet arbitration
and foreign responses. The code RAM is written through the memory's host
port. ``cmd_ready`` is high in 40 % of cycles, and the testbench checks that
a waiting load command holds still. It also checks that no port is ready and
no output valid in reset or in the first cycle after it, that every read is
answered exactly one cycle after acceptance and that ``job_done`` pulses with
every result.

``dv/scripts/acq_run.py gen`` writes the case into the build folder: the
decimated samples with their strobe ticks, the code and the script of jobs.
The samples are made as the E1 front end would deliver them. A random E1-C
code of 4,092 chips with the BOC(1,1) subcarrier and Gaussian noise of 2.5 LSB
per component are sampled at 24 MSPS, rounded and clipped to ±7 and summed
by the decimator's phase accumulator (732,291,924 per tick), and each sum is
strobed in phase 1 of the tick three after its last sample. The sample delay
D is 6 ticks. In ``acqv_detect`` signal and noise first pass a 129-tap FIR
(Kaiser-windowed sinc, 16 MHz double-sided bandwidth, within 10^-4 of unity
up to 7.5 MHz and below 10^-4 beyond 8.5 MHz), which stands in for the E1
front end's band limit. The noise is then scaled so that it is 2.5 LSB per
component after the FIR, and the C/N0 refers to its density in the pass band.

A satellite on a cell (h, s) is placed so that every decimated sum holds
exactly one quarter chip, the one the engine's replica gives that sample for
cell h, and its Doppler is the Doppler of slot s. Its carrier phase is random
and its code has no secondary modulation, so every dwell lies inside one
secondary chip. In ``acqv_doppler`` the code also runs at its Doppler rate,
(1 + f / 1,575.42 MHz) times the nominal rate, and is on its cell at the
first sample of the dwell.

Statistics
~~~~~~~~~~

The noise variance of one component of a cell's coherent sum is computed,
not fitted. For white noise it is the variance of a requantized sample
(6.278 LSB^2 for the clipped Gaussian above) times the sum, over the lane's
samples, of the sample's width (5 or 6) times c^2 + s^2 of the slot's carrier
index, plus the rounding variance of the wiped samples (21.25 per sample),
all over 2^8. With the shift sh, a map value v then exceeds an integer
threshold B when I^2 + Q^2 > (B + 0.5) 2^sh, so a single round gives
P_fa = exp(-(B + 0.5) 2^sh / 2σ^2) for each cell.

Behind the band limit the requantized samples are correlated. Their
autocorrelation comes from the FIR's autocorrelation through the Hermite
series of the quantizer (Price's theorem), and the variance of a cell is the
sum over tick pairs of that autocorrelation times the replica and carrier
weights of the two ticks. ``acqv_detect`` checks the figure against 32
noise-only model dwells of 1 ms through the same FIR, and fails if their
mean map value is more than three standard errors from 2σ^2.

For detection, the reference is Marcum's Q function (the reference thesis,
section A.1.2.1) from ``scipy.stats.ncx2``, with α/σ = (2 T C/N0)^0.5. The
C/N0 is reduced by the losses of the kg_acq section of the specification,
none of which is fitted to detection results:

============================================================ =========
Loss                                                         Value
============================================================ =========
correlation loss at 16 MHz (reference thesis, section 3.6.1) 0.168 dB
integrate-and-dump decimator                                 0 dB
requantized samples at 2.5 LSB noise                         0.061 dB
32-entry carrier table over a full cycle                     0.028 dB
wiped samples rounded to 6 bits                              0.065 dB
============================================================ =========

The correlation loss is the thesis's integral of the BOC(1,1) power spectral
density over 16 MHz, because the test code is BOC(1,1). The thesis's table
value of 0.5 dB is for the E1 MBOC signal, and a first version of the test
took it by mistake. For information, the test checks how much of the
BOC(1,1) test code's power the FIR passes: it loses 0.10 dB.

Each dwell of ``acqv_detect`` carries 59 satellites, one on each trial cell.
Slots whose Doppler differs by a multiple of three steps are orthogonal over
a round, so the slots of one residue modulo 3 share lanes (slots 0, 3, ... 15
on lanes 0, 9, 18 and 27, slots 1, 4, ... 13 on lanes 3, 12, 21 and 30, slots
2, 5, ... 14 on lanes 6, 15 and 24). Satellites of different classes are 1.5
chips apart, beyond the BOC(1,1) correlation, and the noise of two trial
cells is then independent. Every satellite has a fresh carrier phase in every
dwell.

Tests
~~~~~

All tests run at 32 lanes except ``acqv_map_full``, which runs at 256.
Every job in every test is replayed through the model, and its result,
load command and read-back map must match bit for bit.

===================== ============================================================
Test                  Case
===================== ============================================================
``acqv_map``          Eight jobs. Six on one satellite at 47 dB-Hz: aided
                      2 ms x 2 with two of three verification dwells and a
                      load; cold over two batches; aided away from the
                      satellite; 3 ms with M = 0; 4 ms x 3 with a power shift of
                      0, so the satellite's cells clamp at 2^24 - 1; cold 2 ms
                      over two Doppler groups. A noise-only aided job of
                      4 ms x 2 at +45 kHz, whose replica gains a quarter chip
                      in the second round, and a noise-only cold search of two
                      batches of 1 ms x 8 at -45 kHz, whose replica loses one
                      in the first dwell, so the second starts from it. After every
                      job the whole map and addresses 0x1000 to 0x100C are read.
                      Loads must also land within a quarter chip of the
                      satellite at the apply tick.
``acqv_map_full``     One aided job with a verification dwell and a load at 256
                      lanes, 4,096 cells read back.
``acqv_false_alarm``  200 noise-only aided dwells of 1 ms, each map read back
                      (102,400 cells). Thresholds are set for P_fa of 0.1, 0.03
                      and 0.01, where the expected counts (about 10,240, 3,070
                      and 1,020) make a 20 % error many standard errors.
``acqv_detect``       59 satellites per dwell behind the band limit, at
                      40 dB-Hz (1 ms, one round, threshold at P_fa 10^-3) and
                      30 dB-Hz (4 ms, one round, P_fa 10^-2). 14 and 6 dwells
                      run on the RTL and must match the model, and the model
                      runs 28 and 36 more on fresh streams, which gives 2,478
                      trials per point. The 95 % interval of each rate must be
                      within ±0.02. For information, the model also runs eight
                      dwells with every satellite half-way between two lanes
                      and two slots.
``acqv_doppler``      Satellites at 30 dB-Hz with code Doppler, dwells of
                      16 rounds of 4 ms. The RTL runs an aided job centred at
                      +5 kHz with one verification dwell, which must verify
                      with its code phase within a quarter chip of the
                      satellite at the job's first sample. The model then runs
                      dwells of 59 satellites each at centres of 0, +5 and
                      -5 kHz, and the detection rates at ±5 kHz must be within
                      0.05 of the rate at 0 Hz, at a fixed threshold of cell
                      P_fa 10^-6.
``acqv_aided``        The satellite at all twelve window offsets in zig-zag
                      order, each found on its own cell and confirmed from the
                      read-back window. A cold search of four batches that finds
                      the satellite in the last and verifies it. A satellite that
                      stops between the search dwell and the first verification
                      dwell (detected, not verified, ``load_dropped``, no load).
                      Nine host jobs, a tenth refused with ``queue_full``, a
                      channel job that waits for space, and a host and a channel
                      job offered in one cycle, where the host job goes first.
                      A channel job made at generation 0x7E for a channel since
                      restarted four times (0x82).
===================== ============================================================

Part of the detection trials runs on the model alone. We rely on it there
because it was first shown bit-exact against the RTL on the same kind of
input (the same generator, satellites on cells and noise) in ``acqv_map`` and
in the RTL dwells of ``acqv_detect`` and ``acqv_doppler`` themselves. The
false-alarm figures come from the RTL alone.

Results
~~~~~~~

Every job of ``acqv_map``, ``acqv_map_full``, ``acqv_aided``,
``acqv_false_alarm`` and ``acqv_doppler`` and the twenty RTL dwells of
``acqv_detect`` match the model bit for bit: results, load commands, maps and
registers.

============================================= ========================================
Result (seed 1)                               Value
============================================= ========================================
``acqv_map``                                  8 jobs, 15 dwells, 4,096 cells, 2 loads
                                              within a quarter chip of the satellite
``acqv_map_full``                             1 job, 2 dwells, 4,096 cells
``acqv_aided``                                27 jobs bit-exact, all 12 window offsets
                                              found on their cell
============================================= ========================================

False-alarm rate in ``make test-acqv_false_alarm``, 102,400 noise-only cells
of the RTL. The standard error comes from the spread of the per-dwell counts,
so it includes the correlation between neighbouring cells.

============ ============== ============== ========== ================
Threshold B  exp(-B/2σ^2)   Measured       Ratio      Standard error
============ ============== ============== ========== ================
104,559      0.1000         0.0994         0.994      0.012
159,232      0.0300         0.0294         0.979      0.023
209,119      0.0100         0.0099         0.992      0.035
============ ============== ============== ========== ================

For information, the engine's own threshold (multiplier 4.6) was crossed by
979 cells against 1,070 from the same formula at each dwell's threshold. The
count is expected to run low, because every cell enters its own mean.

Detection in ``make test-acqv_detect``, 2,478 trials per point (826 and 354
of them on the RTL), fixed thresholds:

========== ========== ============ ========== ============ =================
Point      Measured   95 %         Marcum-Q   Difference   Requirement met
           Pd         interval     reference
========== ========== ============ ========== ============ =================
40 dB-Hz   0.754      ±0.017       0.764      -0.010       yes
30 dB-Hz   0.475      ±0.020       0.447      +0.028       yes
========== ========== ============ ========== ============ =================

With the MBOC table value of 0.5 dB the reference sat 0.042 and 0.067 below
these figures, so the 30 dB-Hz point missed the target. The engine loses
about what the test signal costs it: 0.10 dB in the band limit and 0.154 dB
in quantization.
The 32 noise-only model dwells give a mean map value of 1.003 ± 0.009 of
the computed 2σ^2.

For information, with every satellite half-way between two lanes (a quarter
chip off each) and half-way between two slots, a cell of the four around it
crossed B in 0.017 of 472 trials at 40 dB-Hz and 0.070 at 30 dB-Hz, because
the BOC(1,1) correlation is 0.25 a quarter chip off its peak.

Code Doppler in ``make test-acqv_doppler`` (outside CI), dwells of 16 rounds
of 4 ms at 30 dB-Hz, fixed threshold at cell P_fa 10^-6. The RTL job at
+5 kHz verified with its code phase on the satellite (replica one quarter chip
ahead in each of its two dwells, both bit-exact). The rates come from 1,416
model trials per point, with every satellite on its cell at the first sample
of the dwell:

========== ========== ============ ============== ================================
Centre     Measured   95 %         Difference to  Replica at the nominal rate,
           Pd         interval     0 Hz           for information (472 trials)
========== ========== ============ ============== ================================
0 Hz       0.996      ±0.003
+5 kHz     0.886      ±0.017       -0.110         0.712
-5 kHz     0.891      ±0.016       -0.105         0.661
========== ========== ============ ============== ================================

``acqv_doppler`` fails and is listed in ``dv/tests/known_failures.txt``.
Following the code Doppler halves the loss, but the replica moves in whole
quarter chips. At 5 kHz the code gains 0.83 quarter chip over the dwell and
the replica steps once, at half a quarter chip, so the satellite sits up to an
eighth of a chip off its lane, where the BOC(1,1) correlation is 0.625. That
costs about 2 dB on average, while the satellite at 0 Hz stays on its lane. A
±1 replica on samples a quarter chip long cannot follow the code more
closely.

Limits of these tests
~~~~~~~~~~~~~~~~~~~~~

* Only D = 6 is run. With D = 5 the rounding in the time link falls on a
  quarter-chip boundary, so O depends on the sample that starts the job. The
  model finds that the replica position of a sample, less its count, is one
  higher for about 87.5 % of start samples than for the rest, so the cell
  that holds a satellite moves by a quarter chip from job to job.
* The satellite signals have no secondary code. Only ``acqv_detect`` passes
  them through the band limit, and only ``acqv_doppler`` gives them code
  Doppler.
* The generation case checks that the load carries the job's channel and
  generation. The drop itself belongs to the command router and is checked
  here against its rule, not against ``kg_corr``.
* Reset in mid-dwell, host writes on the read port, a channel job whose
  channel is itself reset and the 2^32 wrap of the tick stamp are not run.

Tracking
--------

The tracking acceptance runs at dump level. ``dv/tb/trk/tb_trk.sv`` holds the
production kg_coh, kg_disc, kg_lock and kg_loop, wired as in ``kg_top``, and
closes them around a signal model in C++ (``dv/tb/trk/trk_signal.cpp``)
through DPI-C. The model turns the units' rate and slew commands into the
correlator dumps the engine would produce for a signal with a known carrier
phase, Doppler ramp, code phase, secondary phase and C/N0. Because we know the
true signal, we score the loop on its real phase error, not on what kg_lock
believes. The testbench and the model were written from the unit sections of
the specification and the port lists of ``kg_top``, without reading the RTL
of these units.

Signal model
~~~~~~~~~~~~

Each channel keeps its NCO in the engine's units (a 64-bit carrier phase in
2^-32 cycle, the code position in 2^-32 chip, the secondary index) and applies
rates and slews at their apply ticks as the Commands section of the interface
specification says, including the drop of a command of another generation.
An epoch is integrated in up to 16 spans, also cut at every apply tick and at
the half epoch. Over each span the model takes the true carrier phase error at
the span's middle and gives each tap the code correlation at its offset t
in chips, ``1 - |t|`` for E5a and the BOC(1,1) shape ``1 - 3|t|`` (then
``|t| - 1`` out to one chip) for E1. The true code phase follows the carrier Doppler scaled by the
ratio of chip rate to carrier frequency, and the signal's secondary code can
start ahead of the sequencer. Secondary codes are random, 25 or 100 chips
long, but a code is only used when every other rotation, and every
complement, differs from it in at least 9 of 25 (E1) or 36 of 100 (E5a)
chips, as a real code's autocorrelation guarantees. Otherwise an unlucky draw
could make secondary sync ambiguous.

Noise has a standard deviation of 2 per component at the sample, scaled by
the carrier table's rms gain of 6.03, as after the 4-bit front end. The noise
of the five pilot taps is correlated as the code correlation of their offsets,
the half prompt shares the prompt's noise in proportion to its ticks, and the
data prompt and the noise tap carry noise alone. The signal amplitude is set
from C/N0 less the correlation loss of the reference thesis, section 3.6.1, at
the front-end bandwidth (0.5 dB for E1 at 16 MHz, 1 dB for E5a at 20 MHz, the table values for the E1 MBOC and E5a signals).

The model leaves out quantization, blanking, saturation, data bits, the dump
collector and the command bus. ``cmd_ready`` and ``txn_ready`` of the
outputs that leave the pipeline are held high.

Time compression
~~~~~~~~~~~~~~~~

Simulating 5 s of samples is out of reach, so the testbench only simulates
the cycles the pipeline needs. Every running channel whose next dump ends
within 12,000 ticks of the earliest one gives one dump to a batch. The batch
is offered to kg_coh back to back in tick order, and the testbench then waits
until 64 cycles pass with no transfer and no busy input anywhere in the
pipeline before it computes the next epochs. A command must therefore reach
the model before the epoch it acts on is computed. One that arrives after the
model has passed its apply tick is counted as late and fails the test, so a
wait that is too short cannot go unnoticed. Every command must also carry the
apply tick of its dump plus 2,048 and be produced within 8,192 cycles of the
start of its batch.

Configuration
~~~~~~~~~~~~~

Unless a test says otherwise, every tracking parameter word is zero, which
selects the defaults of the kg_lock section, and the loop coefficient table
keeps its reset contents. Each channel is configured as follows.

===================== =========================================================
Field                 Value
===================== =========================================================
band                  as the test case
off_ve, off_e,        E1: +8, +4, -4, -8 sixteenths of a chip. E5a: +16, +8,
off_l, off_vl         -8, -16 (only E and L are used)
sec_len_pilot         25 for E1, 100 for E5a
ti_target             as the test case
partner               the neighbouring channel (never used, no reacquisition
                      is answered)
coast_limit           0, the default of 1 s
sync_max_errors       3 for E1, 20 for E5a
===================== =========================================================

The E5a error allowance follows from the signal. At 30 dB-Hz less the 1 dB
loss a 1 ms prompt has the wrong sign about 10 times in 100 even in phase
lock (standard deviation 3), while any wrong rotation sits near 50 errors. At
3 errors the E5a check would almost never pass.

The specification gives a handed-over E5a channel no start of its own. Its
first dump is fresh, so it starts like any channel: pull-in at one epoch
(1 ms), with the FLL only in windows whose SNR (C/N0 times T_I) is at least
``fll_snr`` (15 dB), so at 30 dB-Hz the pull-in runs on the PLL alone. Eight
windows in lock end it, kg_coh checks the secondary phase over 100 dumps, and
track steps T_I toward the target. The testbench starts the channel as a
handover leaves it: secondary phase right, carrier phase zero, NCO 3 Hz off
the signal and code 0.2 chip off.

Holding lock
~~~~~~~~~~~~

A channel holds lock over a run when all of the following are true. The
settling time is 1 s from the start, and the definition does not change from
test to test.

* After settling, the true carrier phase error (signal minus NCO, not wrapped)
  stays within a quarter cycle of the whole number of cycles it held at 1 s.
  A cycle slip therefore breaks it, while the carrier's whole-cycle ambiguity
  does not.
* After settling, kg_lock reports the channel in track at every epoch, and
  the channel never passes through reacquisition or idle during the run.
* After settling, the T_I step equals the target at every epoch.
* No command is late, stale or off its apply tick.

Jitter reference
~~~~~~~~~~~~~~~~

The reference thesis, section 3.6.2, gives the thermal jitter of a PLL with a
coherent discriminator as

.. code-block:: text

   sigma^2 = B_N (1 - 0.5 B_N T_I) / (L_c C/N0)   [rad^2]

with B_N the carrier loop's noise bandwidth, T_I the integration time and L_c
the correlation loss. We take B_N from the loop table's schedule (10 Hz at
20 ms, 6 Hz at 80 ms), L_c as in the model and C/N0 as set. The loop table is
designed so that its noise bandwidth to the phase the discriminator sees is
B_N (1 - 0.5 B_N T_I), so we measure the standard deviation of the true
phase error averaged over each window, about its mean, over the windows that
end in track at the target step after settling. The per-epoch figure is
printed beside it. A point passes within 15 % of the expression.

Tests
~~~~~

========================= =====================================================
Test                      Case and pass condition
========================= =====================================================
``trk_e5a_ti``            Use case 1 on E5a-Q. Eight channels, one per T_I
                          target step (1, 4, 10, 20, 40, 60, 80 and 100 ms),
                          at 30 dB-Hz with a -0.8 Hz/s ramp from 2 kHz and a
                          3 Hz initial error, started as after a handover, for
                          5 s. Every channel must hold lock. One line per
                          T_I gives the step reached, the time it was first
                          reached, the sync time, the worst and rms phase
                          error, the epochs out of track, the epochs off the
                          target step, the coasts and the slips flagged by
                          kg_lock after settling.
``trk_e1_pullin``         Six E1 channels at 40 dB-Hz started 0, 90 and 180
                          degrees off and with the signal's secondary code 0,
                          6, 17 and 24 chips ahead, and two E5a channels
                          started as after a handover at 0 and 180 degrees.
                          Each must sync with exactly one slew whose
                          ``sec_slew`` equals the true offset (modulo the
                          code length) at the time of the slew, whose
                          ``carr_slew`` is half a cycle exactly when the true
                          phase error was beyond a quarter cycle then (zero
                          otherwise), and whose ``code_slew`` is zero. From
                          1.5 s to 2 s the true phase error must stay within
                          a quarter cycle and its rms under 18 degrees.
``trk_fade``              E5a and E1 at 30 dB-Hz and T_I 20 ms, E5a at 40 dB-Hz
                          and 60 ms, E1 at 40 dB-Hz and 4 ms, each case on two
                          channels with their own noise. Channels start at 40
                          dB-Hz and drop to their level at 1 s, and a 200 ms
                          fade 25 dB deep starts at 3 s. The tick stamp wraps
                          through 2^32 at 1 s. Within 1 s of the fade's end
                          the channel must be in track with phase lock, it
                          must never reach reacquisition, and the true phase
                          error at the end must lie within half a cycle of its
                          value at 2 s. The time at which ``coast_seen`` is
                          first set after the fade starts is printed.
``trk_jitter``            PLL jitter against the expression above at T_I of
                          20 ms and above: E1 at every T_I (40, 35, 30, 25 and
                          32.5 dB-Hz at 20 to 100 ms). ``trk_jitter_e5a`` runs
                          E5a at 20 ms and 25 dB-Hz. Each point pools eight
                          channels with their own noise, which pull in at 40
                          dB-Hz, drop to their level at 1.5 s and are measured
                          from 2 s, each about its own mean, for 4,000
                          windows (2,400 from 60 ms). The 95 % confidence
                          interval of the standard deviation uses the count
                          of windows divided by 1 + 2 sum rho_k over the
                          positive autocorrelation lags (up to 20). Every
                          point must be within 15 % with an interval within
                          ±5 %, without a slip of a quarter cycle or
                          reacquisition. ``trk_jitter_full`` (outside CI) runs
                          both bands at every T_I from 25 to 40 dB-Hz in
                          steps of 2.5 dB.
``trk_e1_ti``             Use case 1 on E1-C with the VEMLE DLL: the case of
                          ``trk_e5a_ti`` on E1, one channel per T_I step (4, 4,
                          12, 20, 40, 60, 80, 100 ms), 30 dB-Hz, -0.8 Hz/s from
                          2 kHz, 3 Hz initial error, 5 s, settled at 1.5 s,
                          on three noise seeds run as 24 channels of one
                          simulation at the shipped size.
``trk_acq_start``         E1 channels started as an aided search leaves them:
                          code up to ±0.25 chip off, Doppler up to ±41.7 Hz
                          off (a quarter of the verification spacing at a
                          1 ms dwell), any carrier phase and secondary index,
                          at 40, 45 and 48 dB-Hz on a -0.8 Hz/s ramp from
                          -2,210 Hz, on three noise seeds (24 channels). Each
                          must reach track within 1 s with the true secondary
                          offset, and never slip or reach reacquisition.
``trk_restart``           Four channels tracking at +3 kHz and T_I 20 ms are
                          stopped in mid-window (one of them before secondary
                          sync) and restarted 10 ms later at -2 kHz, one of
                          them four times in a row. The last dump of the old
                          run is delivered after the restart, as the collector
                          may. No command may carry the old generation after
                          the restart, the first rate of the new run must lie
                          within 20 Hz of its loaded rate, and the new run must
                          hold lock.
``trk_latency``           The shipped size, 64 channels (32 E5a, 32 E1) at
                          45 dB-Hz with one code state and T_I of one epoch,
                          so that every fourth batch closes a window on all 64
                          channels in the same tick, through pull-in and
                          secondary sync (slews included). Every command must
                          be produced within 8,192 cycles of its batch start
                          and carry its apply tick. The worst time is printed.
``trk_boc_shape``         The signal model alone: E1 epochs at 75 dB-Hz with
                          the code 1.5 chip early to 1.5 chip late in steps of
                          1/16 chip. Every tap (VE, E, P, L, VL at +8, +4, 0,
                          -4, -8 sixteenths) must follow the BOC(1,1)
                          function, with its side peaks of -0.5 at ±0.5
                          chip, within 0.02 of the prompt's peak.
``trk_side_peak``         E1 channels started on the side peak, code 0.5 chip
                          ahead and behind, at 30 and 40 dB-Hz, two noise
                          seeds each, for 2.5 s. Each must reach the main
                          peak (code error below 0.15 chip, staying below 0.3)
                          within 2 s, with at most one half-chip slew toward
                          the main peak, no reacquisition, and end in track
                          and synced. No window that ends before the slew
                          applies (or before the main peak is reached, when
                          there is no slew) may be good.
``trk_slip``              E5a at 30 dB-Hz, one channel per T_I step, started at
                          40 dB-Hz and dropped at 1 s. From 2 s to 3.5 s no
                          more than 1 in 1,000 windows may flag a slip. At
                          3.5 s the signal's carrier phase steps by half a
                          cycle, and at 5 s it turns by one cycle over
                          max(20 ms, 2 T_I). Each event must be flagged by a
                          slip within max(0.5 s, 5 T_I). The cycles the loop
                          lost against the truth over each event are printed.
``trk_sync_gap``          Six E1 and two E5a channels pull in at 40 dB-Hz with
                          wrong secondary indices, 0 and 180 degrees off.
                          The window that orders the sync slew must not be
                          good, and a snapshot half-way between its end and
                          the slew's apply tick must be invalid under the
                          kg_meas rule (see below). Later windows must be
                          good.
``trk_scint``             The severe scintillation scenario (below) on eight
                          channels (E1 and E5a at 30 and 40 dB-Hz, T_I of one
                          epoch and the next step) for 3 s after 1.5 s of
                          settling. Fewer than 1 in 1,000 valid 10 ms
                          snapshots may be a miss.
``trk_slip_rate``         ``make test-long`` only. The shipped size: 64
                          channels at 30 dB-Hz, on both bands, more channels
                          at the longer steps (1, 1, 2, 3, 5, 6, 7, 7 per
                          step), for 25 s. Per T_I step, both bands together,
                          fewer than 1 in 1,000 windows after 2 s may flag a
                          slip.
``trk_scint_full``        ``make test-long`` only. All five scenarios at the
                          shipped size (16 channels each of E1 and E5a at 30
                          and 40 dB-Hz, T_I steps 0 to 3), 3 s each after
                          1.5 s of settling, with the same pass condition
                          over all valid snapshots.
========================= =====================================================

Each test prints its figures on lines starting with ``TRK`` and passes on
``TEST PASSED``. ``make test-NAME`` builds and runs it. The small size
(eight channels) is used for all tests but ``trk_latency``, ``trk_jitter``,
``trk_e1_ti``, ``trk_acq_start``, ``trk_slip_rate`` and ``trk_scint_full``,
which need more channels.

Scintillation and measurement validity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scintillation generator (``dv/tb/trk/trk_scint.cpp``) multiplies a
channel's signal by a complex factor sampled every 0.5 ms and interpolated
linearly. The amplitude part is a Rician field, a fixed term plus a complex
Gaussian term whose power spectrum is exp(-(pi f tau)^2), so its
autocorrelation falls as exp(-(t/tau)^2) with decorrelation time tau. The
Rician factor K = ((1 - S4^2) + sqrt(1 - S4^2)) / S4^2 gives the chosen S4,
and the mean power is one. Through a deep fade the field passes near zero,
so its own phase turns quickly, which is what provokes slips in strong
scintillation. On top of it comes a refractive phase, Gaussian with a power
spectrum (0.25 + f^2)^-1.3 (slope -2.6 above 0.5 Hz), scaled to rms
sigma_phi. Both are drawn by FFT over the run. The truth carrier phase is
the Doppler ramp plus the unwrapped phase of the field plus the refractive
phase, and each test prints the S4 and phase rms it realized.

============ ====== ============= =
Results
~~~~~~~

On seed 1 (``SEED=1``, the default) each test gives the following. Figures
are copied from the ``TRK`` lines of the runs named.

``make test-trk_e5a_ti``:

====== ======= ========= ======== ======== ========= ======== ===========
T_I    Step    First at  Sync     Worst    Rms       Slips    Holds lock
(ms)   reached (s)       (s)      (deg)    (deg)     flagged
====== ======= ========= ======== ======== ========= ======== ===========
1      0       0.001     0.184    31.5     8.2       0        yes
4      1       0.206     0.204    24.2     7.6       0        yes
10     2       0.245     0.235    21.8     6.5       0        yes
20     3       0.198     0.126    17.0     6.1       0        yes
40     4       0.473     0.369    26.4     7.8       1        yes
60     5       0.421     0.231    23.5     10.6      0        yes
80     6       0.464     0.120    24.6     15.3      0        yes
100    7       0.902     0.441    31.9     22.3      0        yes
====== ======= ========= ======== ======== ========= ======== ===========

No channel coasted, slipped a cycle or left track after settling, and seeds
2 and 3 hold lock on all eight steps too. The worst and rms figures include
the mean error, which the -0.8 Hz/s ramp holds near -15 degrees at 80 ms and
-20 degrees at 100 ms. The 100 ms channel runs at B_N T_I = 0.5, the largest
of the schedule, and holds lock for the 4 s after settling.

``make test-trk_e1_ti``: all 24 channels (eight T_I steps on seeds 1 to 3)
hold lock for 5 s with no coast, slip or reacquisition. The 100 ms channels
reach their step 0.58 to 0.88 s after the start, and their worst phase error
is 27.5 to 31.6 degrees.

``make test-trk_acq_start``: 23 of the 24 channels reach track with the true
secondary offset 0.15 to 0.61 s after their start, without a slip or
reacquisition. The 40 dB-Hz channel started 0.25 chip and 41.7 Hz off on
seed 1 needs 1.06 s.

``make test-trk_jitter`` and ``make test-trk_jitter_e5a`` (seed 1; the E1
lines were run with 3,600 windows at 20 and 40 ms, before the count became
4,000):

==== ===== ====== ========= ========== ========== ===== ========= ======
Band C/N0  T_I    Effective Measured   Expected   Ratio 95 % CI   Result
     dB-Hz (ms)   windows   (deg)      (deg)            (±%)
==== ===== ====== ========= ========== ========== ===== ========= ======
E1   40    20     767       1.88       1.82       1.03  5.0       pass
E1   35    40     1,074     3.18       3.05       1.04  4.2       pass
E1   30    60     789       4.99       4.73       1.06  4.9       pass
E1   25    80     784       8.51       7.29       1.17  4.9       miss
E1   32.5  100    793       2.81       2.79       1.01  4.9       pass
E5a  25    20     814       13.32      10.85      1.23  4.9       miss
==== ===== ====== ========= ========== ========== ===== ========= ======

The full sweep (``make test-trk_jitter_full``) has not been run.

``make test-trk_fade``: all eight channels coast in the fade and regain
phase lock in track 0.004 to 0.092 s after its end with no reacquisition,
and none slips a cycle (the largest true excursion is 0.218 cycle, E1 at
30 dB-Hz and 20 ms). ``coast_seen`` is first set 0.004 to 0.070 s after the
fade starts. Other seeds have not been run since the slip tests were
merged with the fade test by window SNR level.

``make test-trk_e1_pullin``: every channel syncs 0.100 to 0.244 s after its
start (the 90-degree channel last) with one slew whose secondary and
half-cycle fields match the truth, and ends with an rms phase error under
3.2 degrees.

``make test-trk_restart``: no command of the old generation after any restart,
the first rate of every new run within 1.7 Hz of its loaded rate, and every
new run holds lock. kg_lock counted one stale drop per restart.

``make test-trk_latency`` (64 channels): the worst time from a batch of dumps
to a command is 2,099 cycles against 8,192, with every apply tick right.

``make test-trk_boc_shape``: 245 tap values, the largest difference from the
BOC(1,1) function 0.0033 of the peak.

``make test-trk_side_peak``: every channel is on the main peak 0.048 to
0.184 s after its start, with no reacquisition and no good verdict before.
The four 40 dB-Hz channels slew half a chip toward the main peak after eight
windows (0.032 s). At 30 dB-Hz the DLL leaves the side peak before eight
side-tap windows in a row are seen, so no slew is sent.

``make test-trk_sync_gap``: on all eight channels the sync window's verdict
is not good, the snapshot in the gap is invalid and later windows are good.

``make test-trk_slip`` (1.5 s quiet span): no false slip in 2,197 windows
(1,500 of them at 1 ms). The half-cycle step is flagged at every T_I. The
one-cycle ramp makes the loop lose a cycle at every T_I (0.95 to 1.03 cycle
against the truth) and is flagged at every T_I, at 1, 4 and 10 ms by the turn
test of the short phasor.

``make test-trk_scint``: 1,729 valid snapshots and one miss (E1 at 30 dB-Hz),
against a limit of one.

``make test-trk_slip_rate`` (outside CI, 394 CPU seconds): windows from 2 s
to 25 s and the false slips among them. It was run with the turn test and the
fade test by window SNR level, before the E1 DLL gain change of kg_loop.

====== ========== ======== ======== ========= ======== ======== =========
Step   T_I (ms)   E5a      E5a      E1        E1       E1       Both per
       E5a / E1   windows  slips    windows   slips    coasts   1,000
====== ========== ======== ======== ========= ======== ======== =========
0      1 / 4      23,000   0        5,750     1        0        0.03
1      4 / 4      5,750    0        5,750     0        0        0
2      10 / 12    4,600    0        3,832     0        0        0
3      20 / 20    3,450    1        3,450     1        0        0.29
4      40 / 40    2,875    0        2,875     0        0        0
5      60 / 60    2,298    0        2,301     1        0        0.22
6      80 / 80    2,009    0        2,009     2        2        0.50
7      100 / 100  1,610    0        1,610     0        0        0
====== ========== ======== ======== ========= ======== ======== =========

Every step passes. With the fade test by window SNR level, E1 at 12 to
40 ms no longer starts false coasts (before it, 4, 4 and 2 coasts at 12, 20
and 40 ms, each reporting a possible slip at its exit). E1 alone at 80 ms
flags 2 slips in 2,009 windows (1.0 in 1,000) and starts 2 false coasts,
and every coast exit reports a possible slip.

``make test-trk_scint_full`` (outside CI, 415 CPU seconds): misses and
valid 10 ms snapshots per scenario, over E1 and E5a at 30 and 40 dB-Hz,
16 channels each, 3 s. S4 and phase rms are the values realized over the
run, averaged over the channels (the phase rms includes the field's own
phase).

========= ======= ========= ======== ========= =======
Scenario  S4      Phase rms Valid    Invalid   Misses
                  (rad)
========= ======= ========= ======== ========= =======
weak      0.19    0.13      17,906   1,237     0
moderate  0.36    0.34      17,737   1,406     0
mid       0.55    0.61      16,624   2,520     5
strong    0.74    1.14      15,159   3,985     15
severe    0.81    1.64      13,971   5,175     43
all                         81,397   14,323    63
========= ======= ========= ======== ========= =======

63 misses in 81,397 valid snapshots is 0.77 in 1,000, within the
requirement over the scenarios together. The severe scenario alone has 3.1
in 1,000 and the strong one 1.0. 44 of the 63 misses lie between 60 and
75 degrees. One E1 channel at 30 dB-Hz and 12 ms (strong) turned a whole
cycle over 100 ms while still judged good. The realized S4 of the severe scenario is 0.81 against 0.9
set, because 3 s holds only a few decorrelation times.

Known issues
~~~~~~~~~~~~

* ``trk_jitter`` misses at 25 dB-Hz on both bands (E1 at 80 ms 1.17, E5a at
  20 ms 1.23, with slips flagged on windows whose own noise passes 60
  degrees but no slip of a quarter cycle and no reacquisition).
* ``trk_acq_start``: one channel of the 24 (40 dB-Hz, +0.25 chip, +41.7 Hz,
  seed 1) reaches track at 1.06 s, over the 1 s of the kg_lock section, since
  the E1 code gains were halved to their designed value.
* ``trk_fade`` slips a cycle on seed 4 (E5a at 30 dB-Hz and 20 ms).
* The steady phase error on the ramp is several times that of a second-order
  loop of the same noise bandwidth with a damping of 0.707 (about 3 degrees at
  100 ms), which uses up part of the 60-degree margin.
* The model leaves out quantization, data bits, the collector and command-bus
  back-pressure, so these tests say nothing about them.

Top level
---------

The top-level testbench puts ``kg_top`` in the reduced configuration (two
engines, eight channels) between models of everything it meets, and works it
the way software would: through the registers, the code window and the two
rings. Expected values come from the sample generator's description of the
signal, never from the design. ``top_smoke_shipped`` repeats the smoke test
at the shipped size, and ``top_loop_latency`` also runs there.

Testbench
~~~~~~~~~

============================ ==================================================
Part                         Job
============================ ==================================================
``dv/scripts/top_gen.py``    draws E1 codes, secondary codes, LFSR tap masks
                             (maximal length) and seeds, then writes one byte
                             per sample and band (4-bit I and Q, Gaussian noise
                             of 2 LSB per component plus the satellite) and a
                             set-up file of memory words, channel words and
                             start states
``top_adc_src``              replays one band's file, one strobe per tick, E1
                             at phase 0 and E5a two cycles later
``top_axil_host``            AXI4-Lite master with random AW and W skew and
                             random B and R ready
``top_axi_mem``              AXI4 write memory with random AW, W and B stalls,
                             responses late and in any order, injected error
                             responses, and checks of size, length, 4 KB
                             boundaries, ``w_last``, strobes, the absence of
                             reads, and that no head write is issued while a
                             data burst of its ring is unanswered
``top_pps_src``              PPS pulses with a sub-cycle offset
``tb_top``                   clock, reset, a model of the time base and of the
                             PPS stamp, the software side of both rings (it
                             reads records up to the head word in memory and
                             writes the tail back every 0.1 ms), the scenarios
``dv/scripts/top_check.py``  compares the records read from memory with the
                             generator's truth
``dv/scripts/interference.py`` DME-like pulse pairs for the ``_pulse`` sample
                             files, from their own random generator so that
                             the noise is the same with and without them, and
                             the check of the interference tests
============================ ==================================================

The signal is defined in NCO units. At tick *n* the E1 code position is
g + r·n in 2^-32 chip and the carrier phase θ + f·n in 2^-32 cycle. The E5a
code position is ten times the E1 one and its Doppler is 115/154 of the E1
Doppler. A channel started on the state of the truth with its rates runs
exactly on the signal, so where the loops are held the checker asks for
equality, bit for bit.

Each test is run by ``make test-<name>``, which generates the samples into
``build/top/<name>/``, runs the scenario and then the checker. The sample
files also bound the run: a step that has not completed when the samples run
out fails.

Tests
~~~~~

====================== ========================================================
Test                   What it does and checks
====================== ========================================================
``top_smoke_small``    A write and a read held on the slave across reset (not
                       taken before the fourth edge after ``rst_n`` rises,
                       then completed), every output quiet in reset, ID,
                       version, byte strobes, TIME against the testbench's time
                       base, SLVERR for unmapped, unaligned, out-of-range and
                       read-only addresses. 520 code, secondary and tap words
                       written and read back. The E5a loop gains are set to
                       zero, and channel 5 is started by a timed host command
                       on the truth's state of an E5a signal at 50 dB-Hz. Over
                       38 ms every prompt record must arrive in sequence with
                       the truth's dump tick, secondary chip and a pilot on I
                       of the expected size. Every measurement record must
                       carry the truth's code phase and carrier phase exactly,
                       with the carrier advanced by exactly the rate times the
                       ticks between records. PPS stamp and phase, epoch
                       spacing, the ring interrupts and W1C.
``top_rings``          Eight E5a channels (epochs 0.125 ms apart) feed the
                       prompt ring under heavy stalls (50 % AW, 40 % W and B,
                       responses up to 64 cycles late). The sequence wraps from
                       ``RING_SEQ`` = 0xFFFFFFF0 without a gap. The host stops
                       reading for 3 ms, and the gap in the sequence must
                       equal the drop counters. Restart on a larger ring. A
                       count of 12 notifies after 12 records at least, and a
                       timeout of 30,000 cycles notifies that long after the
                       first unreported head response. An error response
                       halts the ring with its status, the halt bit and the
                       interrupt, the head stays where it was, and after a
                       restart the gap is the counted drops plus the failed
                       burst. A reset in the middle of a burst, then a fresh
                       run with no gap on either ring.
``top_prompt_burst``   Eight channels whose epochs end in the same tick, with a
                       memory that never stalls. Every prompt must arrive.
``top_e2e``            An aided E1 search (4 ms, one round, 2 of 3) from a
                       code phase on the truth and a Doppler 84 Hz off, whose
                       load starts the idle channel 2 with the generation
                       read from its state word (0, then 1), pull-in to phase
                       lock, secondary sync and track. Then two host
                       handovers: to the idle E5a channel 6, requested about
                       1,264 ticks before the E1 secondary code wraps from
                       index 24 to 0, so that its extrapolation crosses the
                       wrap, and to E5a channel 7, which was started rough
                       and is active. Both E5a channels reach phase lock,
                       sync and track, then records. The checker compares
                       code phase, carrier advance and prompt ticks with the
                       truth, every valid record with the bounds below, and
                       the secondary chip of every E5a prompt from the first
                       dump after the handover with the truth. 48 dB-Hz, T_I
                       target 12 ms (E1) and 10 ms (E5a), default limits,
                       420 ms of samples.
``top_e2e_short``      The ``top_e2e`` flow at 45 dB-Hz with a T_I target of
                       one step (4 ms on both bands), coast limits of 50 ms,
                       an E5a sync limit of 10 errors and a pull-in timeout
                       of 100 ms, on 400 ms of samples. The two secondary
                       syncs take 100 ms each, and the wait for the wrap up
                       to 100 ms more.
``top_slip_validity``  Channel 2 is started on the truth of an E1 signal,
                       synchronizes and steps up to T_I = 100 ms. The carrier
                       then steps by 0.35 cycle in the middle of an epoch
                       near 400 ms. Every record of the 100 ms before the
                       step and the first one after it must be invalid, the
                       slip count must rise, and records up to 200 ms before
                       the step must have been valid.
``top_side_peak``      Channels 2 and 3 start on the truth of a 40 dB-Hz E1
                       signal, but with the code half a chip ahead and
                       behind, so each prompt sits on a BOC(1,1) side peak,
                       for 120 ms. Each
                       must make exactly one slew within 2 s, seen as a step
                       of half a chip toward the truth between two 10 ms
                       records, with no reacquisition and no new generation.
                       Records before the slew must be invalid, records after
                       it must lie on the main peak, and the last one within
                       the code bound below.
``top_loop_latency``   Shipped size. All 64 channels start in one tick on
                       the truth of a 50 dB-Hz E5a signal with the loops
                       running, so every channel dumps in the same tick each
                       millisecond and every loop update of a dump shares one
                       apply tick. Over 7 ms every prompt record must arrive
                       on the truth's dump ticks with identical values on all
                       channels, a snapshot near an apply tick must give 64
                       records with one NCO state and a rate moved by the
                       loop, and the late-command, overrun, stale and drop
                       counters must read zero.
``top_latency_small``  The ``top_loop_latency`` scenario on the eight
                       channels of the small configuration.
``top_smoke_shipped``  The smoke steps at the shipped size, up to the first
                       prompt record of the started channel in host memory.
``top_acq_cold``       A cold E1 search (1 ms, 16 rounds, 2 of 3, threshold
                       multiplier 2.5) for a 40 dB-Hz satellite at +4,100 Hz, centred on
                       0 Hz, so its sixteen slots span ±5.3 kHz. The code
                       phase is drawn from the seed inside four batches of
                       32 lanes from a first cell that is drawn too, and
                       parameter word 2 limits the search to those batches.
                       The host reads the result registers and the unit's
                       result words through the acquisition window, and the
                       checker compares the result with the truth at the
                       submit tick: code phase within one half chip plus the
                       code Doppler of 4,100 Hz over the job, which the
                       replica does not follow at a centre of 0 Hz, and
                       Doppler within one verification slot (29,826 units,
                       166.7 Hz). The load of channel 2 must apply with the
                       next generation, and 20 ms later the channel must be
                       in pull-in with a C/N0 of at least ``cn0_lock``.
``top_acq_refuse``     A running aided job and eight waiting host jobs fill
                       the queue. The tenth submit must set ``ACQ_STATUS``
                       bit 0, ``STATUS`` bit 19 and a count of one, and the
                       unit's status word must show eight queued behind job 1.
                       The nine results must come back in submit order.
``top_acq_queue``      As ``top_acq_refuse``, with the first job 64 ms long,
                       while E1 channel 2 and E5a channel 6 (partner 2) pull
                       in on noise with a pull-in limit of 100 ms. Both must
                       reach reacquisition while the queue is full, the queue
                       must stay at eight, and the E1 channel's job
                       ({01, channel}) must come back after the nine host
                       results, not detected, with a load-dropped event. The
                       E5a channel must raise no job and, with its partner
                       not synced, no handover.
``top_dme``            A 40 dB-Hz satellite on both bands with DME-like pulse
                       pairs (Gaussian, 3.5 us at half amplitude, 12 us apart,
                       2,700 pairs per second at random times, peak 100 ADC
                       steps against noise of 2, E1 at -1.3 MHz and E5a at
                       +0.7 MHz, ADC codes -8 to +7). The E1 and E5a channels
                       start on the truth with loop gains zero, and blanking
                       runs at 2 of 4 with ``pre`` 12 and ``hold`` 24 for
                       12 ms. The strobes then stop and both bands' blanked
                       sample and pulse counters must equal the Python
                       front-end model on the same codes, and ``STATUS_EXT``
                       bits 0 and 2 must be set.
``top_dme_long``       The same signal for 100 ms, run three times from reset:
                       without pulses, with pulses and blanking, and with
                       pulses and no blanking. The mean C/N0 of each channel's
                       records with blanking must be within 0.5 dB of the
                       clean run's less 10 log10(1 - d), with d the blanked
                       fraction from the counter. The run without blanking is
                       reported.
``top_notch``          The smoke scenario's E5a signal at 50 dB-Hz with a CW
                       tone 40 dB over the noise (full 24 MHz band) at
                       2.7183 MHz, scaled as an AGC would, to 6.5 steps RMS.
                       The first E5a notch starts 150 kHz below the tone. Over
                       9 ms the notch must end within 10 kHz of the tone with
                       its converged flag set, ``STATUS_EXT`` must hold the E5a
                       notch bit and not the E1 one, and a measurement record
                       must arrive. Its C/N0 is reported.
``top_cw``             The CW acceptance: the ``top_notch`` run and the same
                       run without the tone, each 9 ms with one record, and
                       the C/N0 with the tone within 1 dB of the clean one.
``top_cw_sweep``       The acceptance over 45 ms runs (records at 20, 30 and
                       40 ms averaged) for the tone without a notch, at
                       2.7183 MHz, at 618 kHz, at 4.1421 MHz drifting at
                       10 kHz/s, two tones (2.7183 and -3.3166 MHz, one notch
                       each), and one tone at 10, 15, 20 and 30 dB. The
                       converged flag is required where the tone is at least
                       18 dB over the noise. In ``make test-long``.
====================== ========================================================

In the end-to-end tests every valid record must lie within these bounds of
the generator's truth:

==================== ============ ==============================================
Quantity             Bound        Reason
==================== ============ ==============================================
code phase           0.1 chip     about ten times the thermal jitter of a 5 Hz
                                  early-late DLL at 45 dB-Hz (0.009 chip at the
                                  1-chip spacing of E5a, less for E1)
carrier phase        60 degrees   the ATAN2 slip threshold, taken modulo a
                                  cycle against the truth's phase
Doppler              3 Hz         the initial frequency error that the loops
                                  must remove in the tracking acceptance
==================== ============ ==============================================

In the side-peak test a record is on the main peak when its code phase is
within 1/3 chip of the truth, where the BOC(1,1) correlation has its first
zero. The loops move the code by well under a tenth of a chip in 10 ms, so a
slew shows as a step of more than 0.3 chip between two records.

The host cannot see an apply directly. A command that reaches its slot after
its apply tick is applied at once and counted as late, so in
``top_loop_latency`` a late count of zero means that every loop update applied
at its dump tick plus 2,048 ticks, 85.3 us after the dump, against the 100 us
of the requirement. All 64 channels see the same samples from the same state,
so an update applied at another tick on one channel would also make its later
prompts and its snapshot differ from the others.

Results
~~~~~~~

Seed 1 gives the following. The CPU time is that of the simulation alone, on
a machine busy with other builds. The build of the small configuration takes
about four minutes and that of the shipped one about ten. The small
configuration simulates at about 5 CPU-seconds per millisecond of signal. A
perf profile of a long run puts nearly all of that in the evaluation of the
design's sequential logic, mostly the correlator and acquisition units, and
little in the testbench. The tracking scenarios need hundreds of
milliseconds of signal, so ``top_e2e``, ``top_e2e_short``,
``top_slip_validity``, ``top_side_peak`` and ``top_loop_latency`` run in
``make test-long`` and not in CI.
about four minutes and that of the shipped one about ten. ``top_e2e`` and
``top_slip_validity`` need 15 to 20 minutes of simulation each, and
``top_dme_long`` about 30, so they run in ``make test-long`` and not in CI.

====================== ======= ======= ===========================================
Test                   Result  CPU s   Figures
====================== ======= ======= ===========================================
``top_smoke_small``    pass    140-240 The held write and read are taken at the
                                       fourth edge after ``rst_n`` rises. 520
                                       memory words read back. 36 prompt records,
                                       4 epoch headers and 3 channel records, whose
                                       code and carrier phases equal the truth in
                                       every bit. C/N0 50.4 to 50.6 dB-Hz for a
                                       50 dB-Hz signal.
``top_rings``          pass    140-170 No gap from 0xFFFFFFF0 through 0. A full
                                       ring dropped 9 records, counted 9, gap 9.
                                       The count of 12 notified after 12 records,
                                       the timeout 30,005 cycles after the first
                                       unreported head response. After the error
                                       response the gap was 17, of which 16
                                       counted and 1 record in the failed burst.
                                       24 prompts without a gap after the reset.
                                       290 bursts, 11 answered out of order.
``top_prompt_burst``   pass    30      All 24 prompts arrive, both drop counters
                                       read 0.
``top_e2e``            not run —       Not run on the current design.
``top_e2e_short``      fail    791     Every step passes. Detected and verified
                                       on the true half chip, Doppler 88 units
                                       (0.5 Hz) from the truth, the load starts
                                       the idle channel 2 at tick 409,131, phase
                                       lock by 57 ms (C/N0 43.2 dB-Hz), sync by
                                       161 ms. The handover to the idle channel
                                       6 is requested 1,264 ticks before the E1
                                       wrap at tick 4,051,611, the one to the
                                       active channel 7 after it, both done. E5a
                                       phase lock by 200 ms (39.4 dB-Hz), sync by
                                       270 ms, 295 ms in all. Channels 2 and 6
                                       stay within 0.030 chip of the truth and
                                       every E5a prompt carries the truth's
                                       secondary chip. Channel 7 drifts from
                                       0.150 to 0.180 chip off the truth over its
                                       last 72 ms and fails the checker (known
                                       issue).
``top_slip_validity``  not run 1,938   The 100 ms case needs 790 ms of samples,
                                       about 65 CPU minutes, and has not been run
                                       to the end. A first run with the slip at
                                       399 ms stopped at the T_I 100 ms step.
                                       The channel synced at 101 ms and climbed
                                       two windows a step, as the kg_lock section
                                       specifies (12 ms at 120 ms, 20 ms near
                                       150 ms, 40 ms near 190 ms, 60 ms near
                                       265 ms), and ran at 80 ms when the slip
                                       came. Its records from 110 to 320 ms were
                                       valid. The slip now sits near 575 ms.
``top_side_peak``      pass    305     Both channels made one half-chip slew
                                       toward the main peak within 38 ms of the
                                       start and ended the 120 ms run 0.028 chip
                                       (channel 2, started 0.5 chip ahead) and
                                       0.030 chip (channel 3, 0.5 chip behind)
                                       from the truth. No reacquisition, no new
                                       generation, records before the slews
                                       invalid. The CPU time includes the sample
                                       generation.
``top_latency_small``  pass    46      Eight channels, five dump ticks: every
                                       prompt on the truth's tick and equal on all
                                       channels. The snapshot, 2,053 ticks after a
                                       dump, gives one NCO state on all eight and
                                       a Doppler moved by the loop (1,369.01 Hz
                                       against 1,369.55 Hz). Late commands,
                                       overruns, stale drops and ring drops 0, so
                                       every update applied 2,048 ticks (85.3 us)
                                       after its dump.
``top_loop_latency``   not run         The shipped build did not complete in the
                                       time available on a loaded machine.
``top_smoke_shipped``  pass    80      One prompt record of the started channel,
                                       with the truth's tick and secondary chip.
``top_dme``            pass    53      E1 6,995 blanked samples in 35 pulses and
                                       E5a 6,159 in 31, of 191,801 samples, equal
                                       to the model.
``top_notch``          pass    54      Notch at 2,718.34 kHz for the 2,718.30 kHz
                                       tone, within 10 kHz at the first read
                                       (0.55 ms), converged, E5a notch bit set.
                                       C/N0 38.5 dB-Hz.
``top_cw``             fail    115     Clean 49.4 dB-Hz, with the tone 38.5
                                       dB-Hz: 10.9 dB lost against the 1 dB
                                       limit (one record each, four windows
                                       after the start, so about ±2 dB).
``top_cw_sweep``       fail    see     45 ms runs, three records each, clean run
                               below   51.0 dB-Hz. See the table below.
``top_dme_long``       pass    1,830   Blanked fraction d of 0.0426 (E1) and
                                       0.0410 (E5a), counters equal to the model.
                                       Mean C/N0 of 9 records: E1 clean 40.91,
                                       blanked 40.82 dB-Hz (+0.09 dB from the
                                       clean run less the duty-cycle loss), E5a
                                       38.85 and 38.59 (-0.08 dB). Without
                                       blanking E1 loses 1.13 dB and E5a 1.20 dB.
                                       Through the Python front-end model the
                                       released samples' SNR against the known
                                       signal drops by 0.201 and 0.191 dB with
                                       blanking, against duty-cycle losses of
                                       0.189 and 0.182 dB, and by 1.52 and 1.50
                                       dB without.
``top_acq_cold``       pass    760     Truth at half chip 3,993.66 in the last of
``top_acq_cold``       pass    760-920 Truth at half chip 3,993.66 in the last of
                                       the four batches. Detected there and
                                       verified by two dwells, half chip 3,994
                                       (error +0.34, bound 1.51 with 0.51 of code
                                       Doppler drift), Doppler 4,000 Hz (error
                                       -100 Hz, bound 166.7 Hz), result 96 ms
                                       after the submit. The load applies with
                                       generation 2, and 20 ms later the channel
                                       is in pull-in at 22.2 dB-Hz.
``top_acq_refuse``     fail    90-110  The tenth submit is refused in
                                       ``ACQ_STATUS`` with eight jobs queued
                                       behind job 1, and the nine results come
                                       back in submit order, but ``STATUS`` bit
                                       19 stays clear and its counter at 0 (known
                                       issue).
``top_acq_queue``      pass    408     The queue is full at tick 1,440,000 and the
                                       channel's reacquisition job waits behind
                                       it. The results come back as jobs 1 to 9
                                       and then 0x42, the channel's job, and the
                                       checker's three checks pass.
====================== ======= ======= ===========================================

The sweep (``make test-top_cw_sweep``, about 300 CPU seconds per case) gave,
against the clean run's 51.0 dB-Hz:

=========================================== =========== ==========
Case                                        C/N0 dB-Hz  Loss dB
=========================================== =========== ==========
tone at 2.7183 MHz, 40 dB, no notch         33.4        17.6
tone at 2.7183 MHz, 40 dB                   37.1        13.9
tone at 618 kHz, 40 dB                      37.7        13.4
tone at 4.1421 MHz, 10 kHz/s, 40 dB         36.5        14.5
two tones, 40 dB each                       22.0        29.0
tone at 2.7183 MHz, 20 dB                   48.8        2.3
tone at 2.7183 MHz, 15 dB                   50.3        0.75
tone at 2.7183 MHz, 10 dB                   51.0        0.0
=========================================== =========== ==========

The 1 dB limit therefore holds up to a tone 15 dB over the noise, and not
at 20 dB. The 30 dB case is in the target but has not been run. Every run
uses the same seed, so the clean and tone runs share their noise and signal
samples and the comparison is paired. In every notched case each notch sat
within 0.2 kHz of its tone at the end, except the first notch of the two
tones, 1.9 kHz off, as the bias of the other tone predicts (1.8 kHz, see the
kg_fe specification). At 40 dB the last notch's output
power (0.17 to 0.195 step², from the window) was within 0.7 dB of the ADC's
own quantization noise (2/12 step²), 23 dB below its input with one tone.
The loss therefore arises at the 4-bit ADC and not in the notch (see Open
items). With two tones each tone is at 3.25 steps, so the noise is even
further below a quantization step and the loss is larger.

Open items
~~~~~~~~~~

* ``top_e2e_short``: an E5a channel loaded by a handover while it was
  active keeps a code error of 0.15 to 0.18 chip that grows, while a channel
  loaded from idle tracks within 0.03 chip. Some per-channel state survives
  the load; the cause has not been located.
* ``top_slip_validity`` needs 790 ms of signal and has not been run to the
  end. Secondary sync takes 25 epochs, T_I then climbs two windows a step up
  to 100 ms (about 440 ms), and the covered records are released only once
  the slipped window and the one after it have closed (up to 200 ms), so no
  shorter scenario meets its statement.
* ``top_loop_latency`` has not been run, so the 64-channel case is covered at
  the top level only by its eight-channel version, and at dump level by
  ``trk_latency``.
* The tracking scenarios are far over the few minutes a test should take.
* The accumulated-phase check is exact only where the loop gains are set to
  zero (``top_smoke_small``). With the loops running, the checker compares
  each carrier advance with the truth within 0.1 cycle.
* ``top_cw`` and ``top_cw_sweep`` miss the 1 dB limit of the CW acceptance.
  With the tone 40 dB over the noise and the composite at 6.5 steps RMS,
  the thermal noise that carries the signal is 0.065 steps RMS at the ADC,
  16 dB below the quantization error of a one-step quantizer. The ADC
  output is the quantized tone plus a quantization error that follows the
  tone's phase, and the signal only reaches it where the tone sits near a
  decision level. The notch removes the tone to that floor and cannot
  recover what the ADC discarded, so the loss is set by the ADC and the AGC
  level, not by the notch depth or the notch width.
* The sweep's AGC is an emulation in the sample generator (the composite
  scaled to 6.5 steps RMS, the output gain picked from the expected residue),
  not the closed kg_fe AGC loop, and only one level was run per case.
* The sweep was run case by case with the same steps as the make target
  (sample generation, simulation, checker, comparison), two at a time, and
  not through ``make test-top_cw_sweep`` itself. ``top_rings`` and
  ``top_prompt_burst`` were not rerun after the front-end latency grew to
  four ticks (``top_smoke_small`` was, and passes).
* ``top_acq_refuse`` and ``top_acq_queue`` failed because a refused host
  submit set ``ACQ_STATUS`` bit 0 but not ``STATUS`` bit 19: kg_host offers
  a job only while the queue is ready, so kg_acq never saw a refused offer.
  kg_host now raises the queue-full event for a refused submit itself, as the
  kg_host section says. The result order of both runs was checked by running
  ``dv/scripts/top_check.py`` by hand.
* ``top_acq_cold`` searches four batches of 32 lanes (128 half chips, set by
  parameter word 2), not the whole code. At these dwell settings a search of
  the whole code takes 256 batches at 32 lanes, about 4.2 s of signal, or
  32 batches at 256 lanes, about 0.5 s on the shipped build. Neither has been
  run at the top level.
* Parameter word 1 of kg_acq was given as 183,072,768 for the nominal E1
  code rate, 1.2 ppm below 1.023 MHz over 24 MHz (183,072,981). The
  specification, the model and the tests now use 183,072,981.
* The job registers carry no band, so the specification defines no E5a job
  from the host, and no test submits one. ``top_acq_queue`` checks the case
  the specification does name, that an E5a channel in reacquisition raises
  no acquisition job.

Mutants
-------

The mutants are deliberate test bugs. Each row of ``dv/mutants/table.csv``
is one changed line, applied to a copy of the tree under ``build/mutants``
and never to the product, and run against the test named in its row. The
lines were drawn with ``shuf`` by ``dv/scripts/mutants.py draw``, half from
control lines and half from datapath lines of each unit, and the fault is
the first operator of the script's fixed list that applies to the line. A
row leaves the table only when it no longer builds or its line is gone, and
later draws only add rows. ``make mutants`` runs every row. A failing test
is a kill, while a build error or a wall-clock time-out is reported as such
and is not a kill.

Two rows survive their tests, and ``dv/mutants/survivors.csv`` gives their
disposition:

===== ======================= =================================================
Row   Disposition             Reason
===== ======================= =================================================
1     proven equivalent       Changing ``>`` to ``>=`` in kg_coh's half-prompt
                              clamp only matters when the value equals the
                              clamp, which is unchanged. ``make mutants`` runs
                              the proof in ``dv/scripts/mutant_equiv.sh``
                              (Yosys ``equiv_simple`` and ``equiv_induct``, RAM
                              wrapper as a black box).
17    waived                  The reset value of ``rsp_err`` in kg_host_cmd is
                              overwritten on the first clock after reset and is
                              read only with ``rsp_valid``.
===== ======================= =================================================

Row 7, a redundant clear of ``hit`` in kg_acq_ctrl, left the table with its
line, because the decision is now formed from the kept cell's value and no
flag register is left to clear. Rows 31 to 34 were drawn from kg_acq_dwell
after its replica-rate logic was added, and row 33 lands on it.

Rows 12, 28 and 29 first named a test that does not build the mutated module
(kg_timebase in ``meas_unit``, kg_handover in ``lock_unit``). Those rows now
name ``fe_unit`` and ``handover_unit``, which build and exercise it.

The runner compiles each copy through the tree's compiler cache (see Suite
and CI time below), so a copy recompiles only the generated files that its
changed line reaches. Rows run ``MUTANT_JOBS`` at a time, one per core by
default, and the longest tests of the last suite run start first. The
equivalence proofs run in the same pool. ``mutant_equiv.sh`` merges the
cells that gold and gate share (Yosys ``equiv_struct``) before it proves,
which cut the proof of row 1 from about 150 to 55 CPU seconds. Every
``$equiv`` cell, those added by the merge included, must still be proven, and
the proof of a killed row (row 2) still fails. Each result line gives the
row's wall and CPU seconds.

Suite and CI time
-----------------

``.ci/run`` installs what the tests use (apt packages, among them ccache, and
the Python packages of ``dv/requirements.txt``) and runs ``make lint``,
``make elab``, ``make test`` and ``make mutants``. It prints the wall and CPU
time of every stage and of the whole run, then the suite's closing count. The
run must finish within 30 minutes on eight cores and within 100 CPU-minutes,
so that a two-core machine stays inside a 120-minute limit.

``make test`` runs ``SUITE_JOBS`` tests at a time (one per core by default),
each compiling with ``TEST_JOBS`` processes (2). The tests named in
``SUITE_FIRST`` in the Makefile run longest and start first. Every result
line gives the wall and CPU seconds of the test's make target, so a build
shared under a lock is charged to the test that made it::

    PASS  coh_unit                    73.2 s wall    78.7 s CPU

A failing test listed in ``dv/tests/known_failures.txt`` does not fail the
suite, and a listed test that passes is flagged so that its line can go.

Most of the time is C++ compilation, which is kept down in four ways:

* Tests of one testbench and parameter set share one build, made once under
  a lock (the engine, acqv, top, trk and trkpipe tests).
* When ccache is installed, every Verilator build goes through it, with the
  cache in ``build/ccache``. The Verilator runtime is then compiled once per
  flag set instead of once per build, and a mutant copy finds every object
  that its changed line does not reach.
* The unit testbenches that the mutants use compile one object per
  generated file (``VL_UNGROUPED``), so a mutant recompiles one or two files
  instead of half the model. Built side by side, the grouped and ungrouped
  corr_unit builds took the same CPU time (117 and 115 s).
* Tests whose simulation takes a second or less (code_mem, disc_unit,
  fifo_unit, host_unit, loop_unit, lock_unit and handover_unit) build with
  unoptimized C++ (``VL_SHORT_FLAGS``), which cut the lock_unit build from 54
  to 31 CPU seconds. Longer simulations keep ``-O1``, because unoptimized
  code runs about ten times slower (coh_unit simulated for 42 s instead of 4).

Splitting large functions (``--output-split-cfuncs 2000``) did not speed up
the top-level build. Compiled side by side with the default, the fast code of
the small configuration took the same time (about 11 minutes of wall time on a
loaded machine). We did not try unoptimized C++ on the top-level tests,
because their simulations are long and would run about ten times slower.

The CPU time of each group was measured on a shared, loaded machine, before
these changes by one timing run of every ``make test-NAME`` (four at a time)
and after them by ``dv/scripts/run_suite.sh`` and ``make mutants`` from a
cold cache, one or two tests at a time. Loaded-machine figures run high, so
the two columns compare better with each other than with a quiet machine.

========================================== ============ ============
Group                                      Before       After
========================================== ============ ============
lint and elab                              2.2 min      not rerun
top_smoke_shipped                          19.1 min     18.8 min
top_smoke_small (with the small top build) 9.5 min      9.0 min
acquisition (acq and acqv, 7 tests)        9.1 min      9.0 min
unit tests used by the mutants (11 tests)  14.2 min     10.9 min
trk_e5a_ti and trk_jitter                  2.4 min      1.9 min
the other 25 tests (engine, trkpipe,       12.2 min     12.2 min
trk, top_rings, top_prompt_burst, fifo)
mutants (30 rows, proofs included)         not measured 14.4 min
========================================== ============ ============

The whole CI run therefore comes to about 78 CPU-minutes (tests 61.8, mutants
14.4 and lint and elab at their earlier 2.2). That is over
the 60 CPU-minutes planned for the present suite and leaves about 22 of the
100 for new tests. The two top-level smoke builds alone take 28 CPU-minutes,
and none of the settings above made them cheaper. No test was moved to
``make test-long``, because every remaining long test is a top-level smoke
test, a test of a requirement figure or the only test of its unit, and the
few that are none of these (``acq_full`` at 2 CPU-minutes) would not close
the gap. The eight-core wall time of ``.ci/run`` was not measured after the
changes. On a two-core machine the run needs about 78 / 2 = 39 minutes plus
the serial tail of the shipped build (about 10 minutes), well inside 120.

Row 12 (kg_timebase under ``fe_unit``) is the dearest mutant at 227 CPU
seconds, because the whole front-end test runs on with the broken time base.
No cheaper test builds kg_timebase. Rows 9 and 10 (``code_slot``, 75 and 62
CPU seconds) might be killed more cheaply by ``corr_unit``, which was not
tried.
