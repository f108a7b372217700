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
``kg_engine``        NCO advance, replica of each of the nine correlators,
                     carrier wipe-off, 24-bit clamped accumulation, half
                     prompt, dumps, the four pending registers per slot with
                     their meeting rules, the tap-set register and the two
                     tap sets, the code fields and offsets latched per slot,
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
* Tap offsets beyond one chip (±64 sixty-fourths) act as one chip, and the
  blank count saturates at 2^17 - 1.

The engine's specification settles the tap sets and the code fields, and the
model follows it. A start or load installs the command's code fields and
copies the standard set's offsets from ``corr_cfg`` at the sample it
applies. A tap-set command waits in its own register and applies at the
first epoch boundary at or after its apply tick, where the offsets of the
named set are copied from ``corr_cfg`` as it stands at that sample. A
configuration write in the boundary's own tick is seen there. A code slew
across the epoch wrap makes no boundary. Starts, loads and stops clear an
armed set change and return the slot to the standard set, and a set change
that lands after its apply tick counts one late-command event when it lands.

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
  case with fast code rates (four channels with nine distinct offsets, rate
  and slew commands on and next to epoch boundaries, a stop and restart, a
  load, a blanking burst, set changes into and out of the multipath set, one
  after an offset commit, one ended by a stop and one cleared by a load, a
  start at chip 9,000 of E1 with secondary index 60, and a load at chip
  16,383 of E5a with index 127). Every dump and every snapshot, tap set
  included, must match the NumPy model exactly.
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
tap-table words, channel configurations (``corr_cfg``, the engine's view of
them), commands on each of the five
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
* the first dump of every run that the case requires to begin, so a start or
  load that never applies fails even where no later dump would show it,
* every simulation error, assertions in the RTL included.

A start or load that may wait for its preparation past its apply tick is
marked by its case. The model cannot know when the preparation ends, so the
check runs the model once with the load applied where it is due, finds the
first dump of the new generation in the array's output, and moves the apply
sample by the difference. That sample must lie between the landing (or the
apply tick, if later) and the longest preparation after the landing (75
ticks for E1, four E5a seeks or 1,284 ticks), and the model rerun with it
must match every dump. A load that never applies fails here.

Invariants
~~~~~~~~~~

For each run of a channel (from a start or load to the next stop, load or
reset) the check keeps one 64-bit carrier count and one code count in
2^-32 chip, starts them from the loaded state and adds each applied rate
times its duration and each applied slew. At every snapshot and probe the
state must equal this sum. At every dump the code count must have just
crossed an epoch boundary (chip 0 and a fraction below the code rate), and
exactly one epoch must have ended by advance since the previous dump of the
run. A loaded chip index at or above *L* - 1 counts as chip *L* - 1 and a
secondary index at or above the length as the last index, until the first
epoch end. An epoch end without a dump before the run stops is an error, except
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
``engine_cmd_meet``         Commands of several kinds due on the same sample of
                            one slot: a load and a slew, a stop and a load, a
                            stop and a slew (two channels each), a load with a
                            rate and a slew, and all four kinds.
``engine_tapset_meet``      Set changes meeting loads and stops on one slot: a
                            change cleared by a load before its boundary, a load
                            on the boundary sample (the load wins), a handover
                            load in the multipath set followed by a change of the
                            new generation, a stop and host restart in the
                            multipath set, a stop with a change armed, a stop on
                            the boundary sample and a change sent to the stopped
                            slot (stale), a change landing after its apply tick
                            (late), one replaced by a second, and one of the
                            generation before a load (stale).
``engine_tap_limit``        Both sets with taps at -64 and +64 sixty-fourths.
                            Channels start at code word boundaries and the epoch
                            wrap on E1 (chips 31, 95, 4063, 4091, 0) and E5a
                            (10229, 10198, 1), at 0.09 to 0.9 chip per tick,
                            switch to the multipath set at their second epoch
                            boundary and back at the fourth, with backward code
                            slews over the boundaries in either set. One channel
                            has offsets beyond the limit (-128 to +127), which
                            act as one chip.
``engine_nine_taps``        All nine correlators at distinct offsets in both sets
                            (drawn from ±60 sixty-fourths), the set changed every
                            two epochs on every channel. The case requires seven
                            distinct pilot sums in at least nine dumps in ten.
``engine_tapset_slew``      A set change meeting a slew on the first and on the
                            last sample of the epoch it starts, a slew back over
                            the wrap just after the boundary (a three-tick epoch
                            in the new set), a change due one sample after the
                            boundary with such a slew (the wrap that follows is
                            its boundary), a forward slew over the wrap before
                            the boundary (no boundary of its own), a rate, and
                            a rate with a slew on the boundary sample.
``engine_code_commit``      Commits that change the code of running channels (an
                            E1 code slot, an E5a LFSR set and seeds) and offsets
                            without a set change. The dumps keep the old code and
                            offsets until an acquisition load and a handover load
                            install new code fields, each on a satellite of its
                            own code, and a host restart takes the new offsets.
                            The case requires each run to correlate with its own
                            satellite (prompt over noise power above 10).
``engine_chip_beyond``      Host starts, acquisition and handover loads at chip
                            indices from *L* to 16,383 (E5a 10,230, 10,806,
                            15,345 and 16,383, E1 4,092, 8,183, 12,276 and
                            16,383), each held for 1 to 90 samples before its
                            carry, then a rate command to 0.5 to 0.8 chip per
                            tick. A second start or load over each running
                            channel at a random chip beyond the code. No
                            snapshot or probe falls in a held stretch.
``engine_sec_beyond``       Starts and loads at secondary indices at or above the
                            pilot secondary length (25 with 25, 52, 65 and 100,
                            4 with 11, 7 with 20, 3 with 8, 100 with 127), a
                            probe in each first epoch, and a load over each
                            running channel at a random index beyond the length.
``engine_late_prep``        Starts and loads whose apply tick lies 2^31 - 40
                            ticks in the past when they land: host starts of idle
                            E5a channels at chips 9,000 to 10,230, an acquisition
                            load of an idle channel, a handover load over a
                            running channel and a start in the same engine that
                            waits behind its seek, an E1 start 2^31 - 4 ticks
                            late, a tap-set command as late thousands of ticks
                            before its boundary, a late rate and slew, and an
                            on-time load whose seek outlasts its apply tick. The
                            tick stamps wrap through zero.
``engine_edge_random``      Random starts and loads on every channel at chips
                            anywhere in the 14-bit field and secondary indices
                            anywhere in the 7-bit field, with random secondary
                            lengths of 1 to 127.
``engine_wrap_hold``        E1 starts beyond the code, each held for 24 to 32
                            samples, and one tick after each apply a second
                            load beyond the code (another code slot on three
                            channels, the same on one). Its preparation must
                            neither wait for the first run's wrap nor disturb
                            the first run's window. Two loads are due three
                            ticks after landing and apply late, within the
                            preparation bound. One is due after the wrap and
                            applies on time, so the first run crosses its wrap
                            with the new preparation made. On the fourth
                            channel a stop clears the pending load and a start
                            beyond the code follows.
``engine_wrap_still``       E1 starts beyond the code (chip 4,092, 16,383 or
                            random) at a code rate of zero, or of 1 to 999
                            units so that the carry lies far beyond the run.
                            Between 4,000 and 8,000 ticks later each channel
                            gets a second command beyond the code at 0.35 to
                            0.49 chip per tick: host starts to the same and to
                            another code slot, an acquisition and a handover
                            load, and a host start and an acquisition load
                            whose apply tick passed 30 ticks before they
                            landed. The on-time ones must apply at their tick
                            and the late ones within the preparation bound. A
                            control channel has its second chip inside the
                            code.
=========================== =======================================================

``engine_tapset_meet`` and the six cases from ``engine_chip_beyond`` on run
in ``make test``, the other four in ``make test-long``.

Results
~~~~~~~

Measured with ``make test-<name>`` at seed 1, on the engine with nine
correlators and two tap sets.

=========================== ====== ==========================================================
Test                        Result Figures
=========================== ====== ==========================================================
``engine_model``            pass   15 dumps and 4 snapshots equal in both model
                                   implementations, four set changes among them, peaks at
                                   offset 0, invariants hold on all 26 cases, front-end
                                   checks met
``engine_random``           pass   45 of 45 dumps, 8 snapshots, 10 probes
``engine_cmd_mix``          pass   77 of 77 dumps, 10 snapshots, 12 probes, 33 stale drops
``engine_taps_wrap``        pass   114 of 114 dumps, 5 snapshots
``engine_cmd_epoch``        pass   38 of 38 dumps, 8 probes, 5 stale drops
``engine_all_dump``         pass   48 of 48 dumps (six bursts of eight), 4 snapshots
``engine_blank``            pass   42 of 42 dumps, one saturated, 4 snapshots
``engine_restart``          pass   30 of 30 dumps, 4 snapshots, 1 late probe, 8 stale drops
``engine_reset``            pass   22 of 22 dumps, 4 snapshots, no transfer in reset
``engine_host_burst``       pass   28 of 28 dumps, 2 snapshots, no late command
``engine_late``             pass   17 of 17 dumps, 29 late commands, 4 snapshots
``engine_fast_code``        pass   83 of 83 dumps
``engine_hold_valid``       pass   11 of 11 dumps, 1 snapshot
``engine_resume_midtick``   pass   4 of 4 dumps, 1 snapshot
``engine_doppler_zero``     pass   86 of 86 dumps, 3 snapshots
``engine_cmd_meet``         pass   19 of 19 dumps, 3 snapshots, no stale or late command
``engine_tapset_meet``      pass   122 of 122 dumps, 4 snapshots, 8 probes, 1 late and 2
                                   stale set changes
``engine_tap_limit``        pass   95 of 95 dumps, 5 snapshots
``engine_nine_taps``        pass   138 of 138 dumps, 4 snapshots
``engine_tapset_slew``      pass   98 of 98 dumps, 8 probes
``engine_code_commit``      pass   104 of 104 dumps, 6 snapshots
``engine_chip_beyond``      pass   138 of 138 dumps, 5 snapshots, 8 probes
``engine_sec_beyond``       pass   137 of 137 dumps, 4 snapshots, 8 probes
``engine_late_prep``        pass   82 of 82 dumps, 4 snapshots, 11 late commands
``engine_edge_random``      pass   174 of 174 dumps, 6 snapshots
``engine_wrap_hold``        pass   55 of 55 dumps, 4 snapshots, 3 late commands
``engine_wrap_still``       pass   28 of 28 dumps, 4 snapshots, 8 probes, 2 late commands,
                                   all eight second runs begun
=========================== ====== ==========================================================

Each case simulates 42,000 to 260,000 ticks. Run one at a time after a
Verilator build of 48 seconds on two jobs, each of the other cases took 4 to
21 seconds including generation and checking, and ``engine_model`` with 25
cases took 31 seconds. On a machine loaded by other jobs, ``make
test-engine_wrap_still`` took 8 seconds (7.8 CPU-seconds) and ``make
test-engine_model`` with all 26 cases took 99 seconds.

A model with a deliberate fault (the offsets of the new set not copied at the
boundary), run in a scratch copy against the logs of ``engine_tapset_meet``
and ``engine_tap_limit``, fails both checks on the taps of the dumps after a
set change.

We also built the engine testbench from a scratch copy of the RTL with a
deliberate test bug, an E1 reader whose preparation beyond the code waits
for the wrap of an active running position still beyond the code. On it
``make test-engine_wrap_still`` fails with 430 errors. None of the seven second
commands beyond the code applies, and the check prints "never applied (no
first dump of generation 2)" for each of them (twice for the two late ones,
whose preparation bound is checked too). The 25 dumps of their runs are
missing, no late-command event is counted against the two expected, and the
seven channels end at generation 1 instead of 2. The control channel's three
dumps match, and no RTL assertion fires. ``make test-engine_wrap_hold``
passes on the same copy (57 of 57 dumps), because its first runs wrap
within 33 samples, inside the preparation bound, so only
``engine_wrap_still`` tells the two readers apart.

Not covered
~~~~~~~~~~~

* A snapshot or probe of a channel that has not been started since reset is
  compared only for its ``active``, generation, band and tick fields, not
  for its NCO state.
* Snapshots and probes while a chip index beyond the code is held, slews
  of a channel that holds a chip or secondary index beyond the code or its
  length, a nonzero secondary index with a zero length, and secondary slews
  with a zero length. The specification does not settle them yet.
* A pending rate, slew or stop that waits past its tick for a sample, because
  the testbench gives a sample in every tick outside reset.
* Commands queued behind one another on the command bus when they are late.
* A code slew that, with the code rate, moves more than one chip in a tick.
  The kg_corr section forbids it (``a_single_chip``), while the interface
  specification bounds the slew and the rate only one by one.
* A configuration write in the tick of a tap-set boundary, and a tap-set
  command that lands in the tick of its boundary. The cases keep both a few
  hundred ticks away, because the specification gives the copy at the sample
  but not the cycle within the tick that it reads ``corr_cfg``.
* A commit of code fields reaches the engine only through a start or load
  command, because ``corr_cfg`` carries offsets alone, so at engine level the
  code-field rule is checked only as the installation of ``cmd.code``.
* The preparation bound of 75 ticks for E1 is four reads at the shipped
  arbiter bound, while a preparation beyond the code takes eight. It holds
  here because the testbench's code memory has ten requesters, which are
  granted within 16 cycles, so no engine case bounds a preparation beyond
  the code at the shipped size.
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
answered within eight cycles of acceptance (an assertion in kg_acq holds the
answer to exactly two) and that ``job_done`` pulses with every result.

``dv/scripts/acq_run.py gen`` writes the case into the build folder: the
decimated samples with their strobe ticks, the code and the script of jobs.
The samples are made as the E1 front end would deliver them. A random E1-C
code of 4,092 chips with the BOC(1,1) subcarrier and Gaussian noise of 2.5 LSB
per component are sampled at 24 MSPS, rounded and clipped to ±7 and summed
by the model's decimator, which steps its phase accumulator by four times a
code-rate word (732,291,924 per tick at the nominal rate), and each sum is
strobed in phase 1 of the tick three after its last sample. The stream's
code-rate word is set by the case: nominal in ``acqv_map`` and
``acqv_aided``, the code rate of +5 kHz throughout ``acqv_false_alarm``, and
the code rate of each job's centre from its offer in ``acqv_detect`` and
``acqv_doppler``. Off the nominal rate the time link's rounding changes from
one sample to the next every 77 ms or so (at 5 kHz), so the testbench logs the
sample on which the sequencer takes each job's time link and the model uses
that sample. Every job's word on ``decim_code_rate`` is checked against
the model, and ``acq_decim`` checks the RTL decimator against the model's
sum for sum. The sample delay
D is 6 ticks. In ``acqv_detect`` signal and noise first pass a 129-tap FIR
(Kaiser-windowed sinc, 16 MHz double-sided bandwidth, within 10^-4 of unity
up to 7.5 MHz and below 10^-4 beyond 8.5 MHz), which stands in for the E1
front end's band limit. The noise is then scaled so that it is 2.5 LSB per
component after the FIR, and the C/N0 refers to its density in the pass band.

A satellite on a cell (h, s) is placed so that every decimated sum holds
exactly one quarter chip, the one the engine's replica gives that sample for
cell h, and its Doppler is the Doppler of slot s. Its carrier phase is random
and its code has no secondary modulation, so every dwell lies inside one
secondary chip. In ``acqv_detect`` and ``acqv_doppler`` the code also runs at
its Doppler rate, (1 + f / 1,575.42 MHz) times the nominal rate, and is on
its cell, its quarter chips lined up with the decimated samples, at the first
sample of its job. Each RTL job of ``acqv_detect`` has satellites of its own
for that reason, because a satellite with code Doppler leaves its cell of
the nominal time frame between jobs.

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
                      4 ms x 2 at +45 kHz and a noise-only cold search of two
                      batches of 1 ms x 8 at -45 kHz, with code-rate words far
                      from nominal. A cold search of 4 ms x 16 with the
                      satellite in the first Doppler group, 4 kHz below the
                      job's centre, whose replica loses a quarter chip in that
                      dwell, so the verification dwell starts from it. After every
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
``acqv_doppler``      Satellites with code Doppler, dwells of 16 rounds of
                      4 ms. The RTL runs aided jobs centred at +5 and -5 kHz
                      with one verification dwell each, which must verify
                      with their code phase within a quarter chip of the
                      satellite at the job's first sample. The model then runs
                      dwells of 59 satellites each at centres of 0, +5 and
                      -5 kHz, at 30 and 40 dB-Hz, with the decimator at the
                      centre's code rate. Every rate must be within 0.05 of
                      Marcum-Q at a fixed threshold of cell P_fa 10^-6. For
                      information, the model also runs eight dwells at
                      +5 kHz with every satellite a quarter chip and half a
                      step off its cell, and eight with the decimator at the
                      nominal rate.
``acqv_aided``        The satellite at all twelve window offsets in zig-zag
                      order, each found on its own cell and confirmed from the
                      read-back window. Each window job is offered on its own
                      tick, 26,000 ticks apart, so its dwell takes the same
                      samples whatever the host read latency. A cold search of four batches that finds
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
``acqv_map``                                  9 jobs, 18 dwells, 4,608 cells, 2 loads
                                              within a quarter chip of the satellite
``acqv_map_full``                             1 job, 2 dwells, 4,096 cells
``acqv_aided``                                27 jobs bit-exact, all 12 window offsets
                                              found on their cell. The cell next to
                                              the satellite that comes first in
                                              zig-zag order reaches at most 0.88 of
                                              the threshold (offset -3)
============================================= ========================================

False-alarm rate in ``make test-acqv_false_alarm``, 102,400 noise-only cells
of the RTL. The standard error comes from the spread of the per-dwell counts,
so it includes the correlation between neighbouring cells.

============ ============== ============== ========== ================
Threshold B  exp(-B/2σ^2)   Measured       Ratio      Standard error
============ ============== ============== ========== ================
104,559      0.1000         0.0987         0.987      0.012
159,232      0.0300         0.0291         0.971      0.021
209,119      0.0100         0.0094         0.939      0.037
============ ============== ============== ========== ================

The stream's decimator runs at the code rate of +5 kHz. For information, the
engine's own threshold (multiplier 4.6) was crossed by 979 cells against
1,098 from the same formula at each dwell's threshold. The
count is expected to run low, because every cell enters its own mean.

Detection in ``make test-acqv_detect``, 2,478 trials per point (826 and 354
of them on the RTL), fixed thresholds:

========== ========== ============ ========== ============ =================
Point      Measured   95 %         Marcum-Q   Difference   Requirement met
           Pd         interval     reference
========== ========== ============ ========== ============ =================
40 dB-Hz   0.761      ±0.017       0.764      -0.003       yes
30 dB-Hz   0.468      ±0.020       0.447      +0.021       yes
========== ========== ============ ========== ============ =================

With the MBOC table value of 0.5 dB the reference sat 0.042 and 0.067 below
these figures, so the 30 dB-Hz point missed the target. The engine loses
about what the test signal costs it: 0.10 dB in the band limit and 0.154 dB
in quantization.
The decimator runs at the code rate of the jobs' centre (2,345 Hz), and the
satellites have code Doppler. The 32 noise-only model dwells give a mean map
value of 1.002 ± 0.009 of the computed 2σ^2.

For information, with every satellite half-way between two lanes (a quarter
chip off each) and half-way between two slots, a cell of the four around it
crossed B in 0.017 of 472 trials at 40 dB-Hz and 0.072 at 30 dB-Hz, because
the BOC(1,1) correlation is 0.25 a quarter chip off its peak.

Code Doppler in ``make test-acqv_doppler``, dwells of 16 rounds of 4 ms,
fixed threshold at cell P_fa 10^-6, with the decimator at the code rate of
the centre. Both RTL jobs (+5 and -5 kHz) verified with their code phase on
the satellite and no replica step, bit-exact. The rates come from model
trials with every satellite on its cell at the first sample of the dwell.
The reference uses the losses of ``acqv_detect`` less the correlation loss
(0.155 dB), because these streams have no band limit.

========== ========== ========== ============ ========== ============
C/N0       Centre     Measured   95 %         Marcum-Q   Difference
                      Pd         interval
========== ========== ========== ============ ========== ============
30 dB-Hz   0 Hz       0.996      ±0.003       1.000      -0.003
30 dB-Hz   +5 kHz     0.997      ±0.003       1.000      -0.003
30 dB-Hz   -5 kHz     0.997      ±0.003       1.000      -0.003
40 dB-Hz   0 Hz       1.000      ±0.008       1.000      0.000
40 dB-Hz   +5 kHz     1.000      ±0.008       1.000      0.000
40 dB-Hz   -5 kHz     1.000      ±0.008       1.000      0.000
========== ========== ========== ============ ========== ============

The 30 dB-Hz points have 1,416 trials and the 40 dB-Hz points 354, whose
interval is the rule of three because every trial crossed. For
information, at +5 kHz and 30 dB-Hz with every satellite a quarter chip and
half a Doppler step off its cell, none of 472 trials crossed B in any of the
four cells around it, because the BOC(1,1) correlation is 0.25 there. With
the decimator at the nominal rate and the replica stepping in whole quarter
chips, the on-cell rate at +5 kHz was 0.913 of 472 trials.

Limits of these tests
~~~~~~~~~~~~~~~~~~~~~

* Only D = 6 is run. With D = 5 the rounding in the time link falls on a
  quarter-chip boundary, so O depends on the sample that starts the job. The
  model finds that the replica position of a sample, less its count, is one
  higher for about 87.5 % of start samples than for the rest, so the cell
  that holds a satellite moves by a quarter chip from job to job.
* The satellite signals have no secondary code. Only ``acqv_detect`` passes
  them through the band limit, and only ``acqv_detect`` and ``acqv_doppler``
  give them code Doppler.
* The acqv testbench replays the model's decimated stream, whose code-rate
  word is chosen by the case, not taken from the RTL. The RTL decimator is
  compared with the model's in ``acq_decim``, and the RTL decimator driven by
  kg_acq's own word runs only at the top level.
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
``|t| - 1`` out to one chip) for E1. The multipath tests switch a channel to
the band-limited correlation instead (see Multipath correlators), and every
other test keeps these shapes. The true code phase follows the carrier Doppler scaled by the
ratio of chip rate to carrier frequency, and the signal's secondary code can
start ahead of the sequencer. Secondary codes are random, 25 or 100 chips
long, but a code is only used when every other rotation, and every
complement, differs from it in at least 9 of 25 (E1) or 36 of 100 (E5a)
chips, as a real code's autocorrelation guarantees. Otherwise an unlucky draw
could make secondary sync ambiguous.

Noise has a standard deviation of 2 per component at the sample, scaled by
the carrier table's rms gain of 6.03, as after the 4-bit front end. The noise
of the seven pilot taps is correlated as the code correlation of their offsets,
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
off_ve, off_e,        E1: -32, -16, +16, +32 sixty-fourths of a chip (negative
off_l, off_vl         is early). E5a: -64, -32, +32, +64 (only E and L are used)
mp_off_e, mp_off_ne,  0 and standard, so NE and NL sit on the prompt, except in
mp_off_nl, mp_off_l,  the multipath tests
dll_mode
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
(1 ms), on the PLL alone, because the testbench gives kg_lock the start as a
load taken from kg_handover. Every E5a start of the dump-level tests is
given that way, except in ``trk_e5a_host_start``, where the host starts
them, and every E1 start is given as a host start. Eight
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

The expression assumes a discriminator that is linear in the phase with a
known amplitude. ATAN2 is not quite that when the window's SNR is low. A
Monte Carlo of arg(A + n), with complex Gaussian n and A^2 / 2 sigma^2 =
T_I C/N0, gives the phase noise below as a ratio of standard deviations to
the coherent 1 / (2 T_I C/N0) (``make trk-jitter-budget``, two million
samples a point, C/N0 less the model's correlation loss of 0.5 dB on E1 and
1 dB on E5a). Without the loss, 25 dB-Hz at 20 ms gives a variance 11 % over
the coherent one (5.4 % in sigma) and 80 ms under 2 %.

==== ====== ======= ======= ======= ======= =======
Band T_I    25      27.5    30      35      40
     (ms)   dB-Hz   dB-Hz   dB-Hz   dB-Hz   dB-Hz
==== ====== ======= ======= ======= ======= =======
E1   20     1.064   1.029   1.015   1.005   1.001
E1   80     1.012   1.005   1.004   1.001   1.000
E5a  20     1.075   1.034   1.017   1.005   1.002
E5a  80     1.014   1.007   1.004   1.002   1.000
==== ====== ======= ======= ======= ======= =======

The prompt also loses amplitude to the DLL's code error, by ``3|x|`` on E1
and ``|x|`` on E5a for a code error x in chips. The sweep prints the rms code error of
every point, and ``make trk-jitter-budget`` repeats the Monte Carlo with the
prompt scaled by the correlation at a Gaussian code error of that rms, which
is the discriminator noise that the loop must turn into jitter.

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
``trk_e5a_handover``      E5a channels started as a handover leaves them:
                          carrier 0.4 or 0.8 Hz off, phase 47 to 60 degrees
                          from the nearer lock point of the two-quadrant PLL,
                          code 0.02 chip off, secondary phase right, at 45 and
                          48 dB-Hz with a T_I target of 20 ms, eight channels
                          on each of eight noise seeds, 0.6 s. Each must hold
                          phase lock within 50 ms of its start, reach track
                          synced, and from 0.3 s stay within a quarter cycle
                          of its start with no epoch out of track. The 50 ms
                          is the test's own bound, a little under twice the
                          slowest lock seen without the FLL.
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
                          20 ms and above. The short E1 set has one point at
                          each T_I (40, 35, 30, 25 and 32.5 dB-Hz at 20 to
                          100 ms), and ``make test`` runs only its point that
                          misses, 80 ms at 25 dB-Hz (``+ti_ms=80``, see Suite
                          and CI time). ``trk_jitter_e5a`` runs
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
                          steps of 2.5 dB, as two simulations (one per band).
                          Points below 20 ms are printed against the
                          dot-product expression of the same section for
                          information and are not judged. Every point also
                          prints its slips, coasts, epochs out of track and
                          rms code error.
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
``trk_e5a_host_start``    E5a channels started by the host as an aided search
                          leaves them: carrier 41.7 Hz off and code 0.25
                          chip off (both signs, four pairings), any carrier
                          phase and secondary index, at 30 and 40 dB-Hz, one
                          channel per T_I target, on a -0.8 Hz/s ramp from
                          2 kHz (64 channels, shipped size, 1.5 s). Each must
                          reach track within 1 s with the true secondary
                          offset, be in track at the end, never reach
                          reacquisition or idle, and keep within a quarter
                          cycle of its phase at 1.2 s.
``trk_sync_limit``        Two E5a channels at 40 dB-Hz whose carrier rate the
                          testbench holds 10 Hz above and below the signal in
                          place of the loop's, each beside an E1 partner that
                          tracks normally. Each must enter secondary sync,
                          leave it for reacquisition within 1 s (two
                          milliseconds of slack for the window), and ask its
                          partner for a handover. The testbench answers with
                          a load 0.5 Hz off, released from the hold, which
                          must reach track with its true secondary offset
                          within 1 s.
``trk_restart``           Four channels tracking at +3 kHz and T_I 20 ms are
                          stopped in mid-window (one of them before secondary
                          sync) and restarted 10 ms later at -2 kHz, one of
                          them four times in a row. The last dump of the old
                          run is delivered after the restart, as the collector
                          may. No command may carry the old generation after
                          the restart, the first rate of the new run must lie
                          within 20 Hz of its loaded rate, and the new run must
                          hold lock.
``trk_load``              Two E5a and two E1 channels at 45 dB-Hz and T_I
                          step 1 start with the NCO at 0 Hz and the code far
                          off, so they track noise (on seed 1 all four are
                          in secondary sync at the load). After 1 s one
                          channel of each band is loaded while running and
                          the other is stopped and started, all at -2,210 Hz
                          with the code 0.05 chip off, and the last old dump
                          is delivered late. From 1.5 s on, sampled every
                          10 ms, the model's code error must stay within
                          0.05 chip, with no old-generation command, no lost
                          window and no reacquisition.
``trk_latency``           The shipped size, 64 channels (32 E5a, 32 E1) at
                          45 dB-Hz with one code state and T_I of one epoch,
                          so that every fourth batch closes a window on all 64
                          channels in the same tick, through pull-in and
                          secondary sync (slews included). Every command must
                          be produced within 8,192 cycles of its batch start
                          and carry its apply tick. The worst time is printed.
``trk_bias``              Eight E1 channels at 48 dB-Hz on a constant -2,210
                          Hz, started 3 Hz off, climb to 100 ms. The mean
                          true phase error of the track windows at the target
                          step after 2 s, pooled over the channels, must lie
                          within 3 degrees, with no reacquisition and no
                          quarter-cycle excursion. The means per T_I step
                          before 2 s, the mean and scatter of the reported
                          C/N0 against the model's C/N0 after its correlation
                          loss, and the means of the C/N0 error over runs of
                          12 settled windows are printed for information.
                          ``trk_bias_sweep`` (outside CI) runs the same case
                          on both bands at 48, 40 (E1) and 35 dB-Hz with
                          targets of 12 ms (10 ms on E5a) and 100 ms, 12 s
                          each.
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
``trk_verdict``           Four channels (E1 and E5a at 30 and 40 dB-Hz, T_I
                          target 20 ms) start with a code rate 1 to 2.5 chip/s
                          off the carrier's, so the first-order DLL settles
                          0.1 to 0.25 chip off, and four like them start
                          normally, for 4 s. Then eight channels pull in from
                          6 and 12 Hz off with the phase 59 degrees from the
                          nearer lock point. No valid snapshot may have the
                          code more than 0.1 chip off (mean of the 20
                          snapshots around it) or the carrier more than 3 Hz
                          off. After 1.5 s the offset channels must have no
                          valid snapshot and the normal ones an availability
                          of at least 0.9.
``trk_verdict_first``     Six channels start 3 Hz off at 40, 45 and 48
                          dB-Hz: E1 with T_I 4 ms and the code 0.2 chip off,
                          as an aided search of half-chip cells leaves it,
                          and E5a with T_I target 10 ms and the code 0.05
                          chip off, as a handover leaves it. The first valid
                          snapshot must come no later than 100 ms after the
                          channel syncs.
``trk_verdict_settled``   The shipped size: every T_I target of both bands
                          at 35, 40, 45 and 48 dB-Hz (64 channels) for 4 s,
                          -0.8 Hz/s from 2 kHz and 3 Hz off. From 1 s after
                          sync at least 99% of the judged snapshots must be
                          valid. A second run at 25 and 30 dB-Hz prints the
                          same figures without judging them.
``trk_slip_rate``         ``make test-long`` only. The shipped size: 64
                          channels at 30 dB-Hz, on both bands, more channels
                          at the longer steps (1, 1, 2, 3, 5, 6, 7, 7 per
                          step), for 25 s. Per T_I step, both bands together,
                          fewer than 1 in 1,000 windows after 2 s may flag a
                          slip.
``trk_scint_full``        ``make test-long`` only. All five scenarios at the
                          shipped size (16 channels each of E1 and E5a at 30
                          and 40 dB-Hz, T_I steps 0 to 3), 3 s each after
                          1.5 s of settling. Each scenario must have fewer
                          than 1 miss in 1,000 of its own valid snapshots,
                          and its availability (valid snapshots over all
                          judged ones) is printed beside it. ``trk_scint``
                          judges its one scenario the same way.
``trk_slip_detect``       ``make test-long`` only. E5a at 30 dB-Hz, the shipped
                          size, one channel for each of eight T_I steps and
                          six kinds of event: carrier phase steps of half and
                          one cycle, and one-cycle ramps completed within 1,
                          2, 3 and 5 windows. Each channel has 16 events,
                          max(1 s, 15 T_I) apart, at a random offset to the
                          window grid and alternating in sign. An event
                          slipped when the truth error moved by more than half
                          a cycle from the snapshot before it to one
                          max(0.6 s, 9 T_I) after it, and it is detected when
                          a slip is flagged or an invalid snapshot lies
                          between the two. No slip may go undetected and no
                          valid snapshot may be a miss. A step of exactly one
                          cycle leaves the signal unchanged, so it is printed
                          but not judged.
``trk_fade_seeds``        ``make test-long`` only. The shipped size: four
                          channels for each band and T_I step at 30 dB-Hz,
                          each with three 200 ms fades 25 dB deep, 3 s apart,
                          so 12 fades on independent noise per point. A
                          cycle slip over a fade must be flagged, with an
                          invalid snapshot between the fade and a snapshot
                          1.5 s after it, phase lock must return within 1 s
                          with no reacquisition, and no valid snapshot may
                          be a miss. Fades with a valid snapshot inside
                          (while the phase still holds) are counted for
                          information.
``trk_loss``              Use case 2 on a signal lost for good. Four cases on
                          eight noise seeds each: E1 at 4 ms and E5a at 1 ms
                          at 48 dB-Hz with a coast limit of 20 ms, and both
                          bands at 20 ms at 35 dB-Hz (from 40 dB-Hz, lowered
                          at 0.8 s) with 200 ms. In steady track at the
                          target step the signal is removed (1.2 s, 2.2 s at
                          20 ms) and noise alone remains for 1 s. The
                          channel must coast within the kg_lock fade table's
                          windows to see a 25 dB fade at its level (rounded
                          up, the level from the lower of the signal and the
                          estimate, plus the window that holds the loss),
                          never return to track, and reach reacquisition at
                          the window after which its coast time first exceeds
                          the limit, give or take one window. From the first
                          window that starts after the loss no verdict may be
                          good or carry a slip, the slip count may not rise
                          and no snapshot may be valid. One line per channel
                          gives these counts and the states after the loss.
========================= =====================================================

Each test prints its figures on lines starting with ``TRK`` and passes on
``TEST PASSED``. The plusarg ``+fll_snr=N`` sets ``fll_snr`` (2^-8 dB) for
experiments, and no make target uses it. ``make test-NAME`` builds and runs it. The small size
(eight channels) is used for all tests but ``trk_latency``, ``trk_jitter``,
``trk_e1_ti``, ``trk_acq_start``, ``trk_e5a_host_start``, ``trk_slip_rate``,
``trk_scint_full``, ``trk_verdict_settled`` and the multipath tests other than
``trk_mp_switch``, which need more channels.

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
80     6       0.464     0.120    24.6     15.4      0        yes
100    7       0.902     0.441    31.9     22.4      0        yes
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

``make test-trk_acq_start``: all 24 channels reach track with the true
secondary offset 0.18 to 0.68 s after their start, without a slip or
reacquisition. The slowest is the 40 dB-Hz channel started 0.25 chip and
41.7 Hz off on seed 1. It needed 1.06 s while the FLL part of pull-in could
end on a steady phase near 90 degrees, the unstable point of the two-quadrant
PLL. The PLL then slipped 2.5 cycles before it locked. The FLL part now ends
only on windows that are also phase locked.

``make test-trk_bias`` (seed 1, 1 CPU-second): the settled mean phase error is
-0.05 degree over 320 windows at 100 ms (jitter 0.46 degree). Before 2 s the
channels still carry the pull-in transient, -14.4 degrees on average at 4 ms
and -0.6 at 100 ms (table in the kg_loop section). ``make
test-trk_bias_sweep`` (seed 1, 45 CPU-seconds) gives, after settling:

==== ===== ==== ======= ========== ====== ====== =========== =========
Band C/N0  T_I  Windows Mean phase C/N0   C/N0   12-window   Worst
     dB-Hz (ms)         (deg)      error  sd     means 1 dB  12-window
                                   (dB)   (dB)   high        mean (dB)
==== ===== ==== ======= ========== ====== ====== =========== =========
E1   48    12   6,672   0.01       +0.11  1.20   108 of 552  +3.24
E1   48    100  800     0.01       +0.06  1.10   12 of 64    +1.70
E1   40    12   6,672   0.03       -0.03  1.34   83 of 552   +3.01
E1   40    100  800     0.03       +0.04  1.14   13 of 64    +1.73
E1   35    100  800     0.07       -0.14  1.28   10 of 64    +2.53
E5a  48    10   8,007   0.01       +0.12  1.16   113 of 664  +3.03
E5a  48    100  800     0.02       +0.39  1.10   15 of 64    +2.14
E5a  35    100  800     0.08       +0.12  1.17   9 of 64     +1.94
==== ===== ==== ======= ========== ====== ====== =========== =========

The C/N0 error is taken against the model's C/N0 less its correlation loss
(0.5 dB on E1, 1 dB on E5a). The estimator has no bias worth the name, but a
single window's value scatters by about 1.2 dB and the scatter is slow: the
noise average of kg_lock uses three halvings at high C/N0, so an error lasts
about eight windows, and one run of 12 windows in five reads 1 dB high or
more. The specification states no accuracy for the C/N0 of a record.

``make test-trk_jitter`` and ``make test-trk_jitter_e5a`` (seed 1, 1.0 and
0.5 CPU-minutes). Slips and coasts are totals over the point's eight channels
after settling, and the code error is the rms over its windows. The E1 rows
are from a run of the whole short set. ``make test-trk_jitter`` now runs the
80 ms row alone, which starts at another tick and so draws other noise: ratio
1.233 (interval 5.0 %), 13 slips, 11 coasts, code error 0.0619 chip rms and
37 CPU-seconds of simulation:

==== ===== ==== ========= ======== ======== ===== ======= ===== ====== ======== ========= ======
Band C/N0  T_I  Effective Measured Expected Ratio 95 % CI Slips Coasts Code rms Reference Result
     dB-Hz (ms) windows   (deg)    (deg)          (±%)                 (chip)
==== ===== ==== ========= ======== ======== ===== ======= ===== ====== ======== ========= ======
E1   40    20   820       1.87     1.82     1.027 4.8     0     0      0.0106   coherent  pass
E1   35    40   1,255     3.17     3.05     1.037 3.9     0     0      0.0195   coherent  pass
E1   30    60   786       5.20     4.73     1.100 4.9     0     0      0.0276   coherent  pass
E1   25    80   779       8.97     7.29     1.231 5.0     16    14     0.0612   coherent  miss
E1   32.5  100  779       2.87     2.79     1.030 5.0     0     0      0.0253   coherent  pass
E5a  25    20   839       12.83    10.85    1.183 4.8     46    42     0.0946   coherent  miss
==== ===== ==== ========= ======== ======== ===== ======= ===== ====== ======== ========= ======

``make test-trk_jitter_full`` on seed 1, both bands, with the design above.
E1 ran as one simulation. E5a ran as the same simulation split by T_I
(``+ti_ms``), because its single run takes about an hour, so each E5a T_I
starts from its own tick and its figures differ from a single run's by the
noise only (E5a at 20 ms and 25 dB-Hz measured 1.189 in a single run of an
earlier build and 1.183 here). At 20 ms and above every point at 30 to 40
dB-Hz passes. The misses are E1 at 25 dB-Hz from 20 to 80 ms and at 27.5
dB-Hz at 20, 60 and 80 ms, and E5a at 25 dB-Hz at 20 and 100 ms. Four points
(``pass, wide CI``) have a 95 % interval of 5.0 % that rounds past the ±5 %
limit, because 2,400 windows at 60 ms and above are only just enough. The
E1 simulation also raised two reacquisition requests, which the sweep does
not attribute to a point. ``make trk-jitter-budget`` repeats
the ATAN2 Monte Carlo with the prompt scaled at each point's rms code error,
and it predicts every ratio at 20 ms and above within 0.07 (within 0.03 at
25 dB-Hz and 20 ms on both bands). The cause is described in the kg_loop
section (thermal jitter at low C/N0).

==== ===== ==== ========= ======== ======== ===== ======= ===== ====== ======== =========== =============
Band C/N0  T_I  Effective Measured Expected Ratio 95 % CI Slips Coasts Code rms Reference   Result
     dB-Hz (ms) windows   (deg)    (deg)          (±%)                 (chip)
==== ===== ==== ========= ======== ======== ===== ======= ===== ====== ======== =========== =============
E1   25    4    148       19.76    12.84    1.540 11.4    20    20     0.0748   dot product information
E1   27.5  4    211       11.30    8.96     1.262 9.5     0     0      0.0525   dot product information
E1   30    4    214       7.96     6.42     1.241 9.5     2     0      0.0359   dot product information
E1   32.5  4    222       4.86     4.68     1.039 9.3     0     0      0.0281   dot product information
E1   35    4    213       3.65     3.45     1.056 9.5     0     0      0.0201   dot product information
E1   37.5  4    218       2.60     2.56     1.012 9.4     0     0      0.0154   dot product information
E1   40    4    219       1.91     1.91     0.998 9.4     0     0      0.0108   dot product information
E1   25    12   545       15.61    11.21    1.393 5.9     36    34     0.0652   dot product information
E1   27.5  12   612       9.51     8.17     1.165 5.6     3     3      0.0460   dot product information
E1   30    12   580       6.60     6.02     1.096 5.8     0     0      0.0353   dot product information
E1   32.5  12   573       4.86     4.47     1.088 5.8     0     0      0.0267   dot product information
E1   35    12   580       3.41     3.33     1.024 5.8     0     0      0.0197   dot product information
E1   37.5  12   639       2.45     2.49     0.984 5.5     0     0      0.0137   dot product information
E1   40    12   535       1.88     1.87     1.008 6.0     0     0      0.0105   dot product information
E1   25    20   806       13.79    10.24    1.347 4.9     8     8      0.0623   coherent    miss
E1   27.5  20   834       9.25     7.68     1.205 4.8     2     2      0.0460   coherent    miss
E1   30    20   791       6.62     5.76     1.150 4.9     1     0      0.0346   coherent    pass
E1   32.5  20   845       4.57     4.32     1.059 4.8     0     0      0.0245   coherent    pass
E1   35    20   811       3.40     3.24     1.051 4.9     0     0      0.0185   coherent    pass
E1   37.5  20   857       2.43     2.43     1.000 4.7     0     0      0.0140   coherent    pass
E1   40    20   830       1.85     1.82     1.017 4.8     0     0      0.0105   coherent    pass
E1   25    40   1,241     12.24    9.65     1.268 3.9     33    32     0.0625   coherent    miss
E1   27.5  40   1,267     8.18     7.24     1.131 3.9     4     3      0.0482   coherent    pass
E1   30    40   1,255     5.90     5.43     1.087 3.9     1     0      0.0348   coherent    pass
E1   32.5  40   1,234     4.41     4.07     1.084 3.9     0     0      0.0251   coherent    pass
E1   35    40   1,235     3.26     3.05     1.068 3.9     0     0      0.0197   coherent    pass
E1   37.5  40   1,251     2.41     2.29     1.052 3.9     0     0      0.0144   coherent    pass
E1   40    40   1,223     1.78     1.72     1.036 4.0     0     0      0.0107   coherent    pass
E1   25    60   773       10.28    8.42     1.221 5.0     18    15     0.0493   coherent    miss
E1   27.5  60   773       7.34     6.31     1.164 5.0     0     0      0.0402   coherent    miss
E1   30    60   769       5.37     4.73     1.135 5.0     0     0      0.0288   coherent    pass
E1   32.5  60   765       3.79     3.55     1.069 5.0     0     0      0.0212   coherent    pass, wide CI
E1   35    60   788       2.68     2.66     1.008 4.9     0     0      0.0162   coherent    pass
E1   37.5  60   813       1.99     2.00     0.997 4.9     0     0      0.0116   coherent    pass
E1   40    60   767       1.54     1.50     1.030 5.0     0     0      0.0090   coherent    pass, wide CI
E1   25    80   781       8.98     7.29     1.233 5.0     13    11     0.0619   coherent    miss
E1   27.5  80   807       6.32     5.47     1.156 4.9     1     1      0.0454   coherent    miss
E1   30    80   774       4.31     4.10     1.052 5.0     0     0      0.0343   coherent    pass
E1   32.5  80   783       3.24     3.07     1.055 5.0     0     0      0.0253   coherent    pass
E1   35    80   786       2.40     2.30     1.043 4.9     0     0      0.0197   coherent    pass
E1   37.5  80   783       1.82     1.73     1.055 5.0     0     0      0.0141   coherent    pass
E1   40    80   766       1.34     1.30     1.035 5.0     0     0      0.0109   coherent    pass, wide CI
E1   25    100  779       7.53     6.61     1.140 5.0     15    15     0.0578   coherent    pass
E1   27.5  100  812       5.69     4.96     1.148 4.9     0     0      0.0451   coherent    pass
E1   30    100  790       4.09     3.72     1.101 4.9     0     0      0.0333   coherent    pass
E1   32.5  100  784       2.92     2.79     1.046 5.0     0     0      0.0262   coherent    pass
E1   35    100  804       2.21     2.09     1.056 4.9     0     0      0.0186   coherent    pass
E1   37.5  100  808       1.59     1.57     1.012 4.9     0     0      0.0140   coherent    pass
E1   40    100  798       1.20     1.18     1.018 4.9     0     0      0.0107   coherent    pass
E5a  25    1    97        12.94    19.72    0.656 14.1    35    32     0.0618   dot product information
E5a  27.5  1    111       10.65    12.45    0.856 13.1    1     1      0.0461   dot product information
E5a  30    1    117       7.63     8.19     0.932 12.8    0     0      0.0388   dot product information
E5a  32.5  1    115       6.33     5.60     1.131 12.9    0     0      0.0338   dot product information
E5a  35    1    115       4.33     3.95     1.097 12.9    0     0      0.0277   dot product information
E5a  37.5  1    121       2.83     2.85     0.992 12.6    0     0      0.0244   dot product information
E5a  40    1    119       2.09     2.09     1.002 12.7    0     0      0.0155   dot product information
E5a  25    4    188       16.04    13.85    1.158 10.1    1     1      0.0790   dot product information
E5a  27.5  4    243       10.33    9.60     1.076 8.9     0     0      0.0709   dot product information
E5a  30    4    241       7.21     6.85     1.054 8.9     0     0      0.0486   dot product information
E5a  32.5  4    218       5.12     4.98     1.029 9.4     0     0      0.0378   dot product information
E5a  35    4    204       3.74     3.67     1.020 9.7     0     0      0.0295   dot product information
E5a  37.5  4    227       2.74     2.72     1.007 9.2     0     0      0.0241   dot product information
E5a  40    4    190       2.15     2.03     1.062 10.1    0     0      0.0172   dot product information
E5a  25    10   487       14.67    12.20    1.202 6.3     23    19     0.0878   dot product information
E5a  27.5  10   486       9.62     8.81     1.092 6.3     0     0      0.0713   dot product information
E5a  30    10   486       6.72     6.46     1.041 6.3     0     0      0.0583   dot product information
E5a  32.5  10   501       5.25     4.78     1.098 6.2     0     0      0.0428   dot product information
E5a  35    10   516       3.58     3.56     1.006 6.1     0     0      0.0330   dot product information
E5a  37.5  10   490       2.68     2.66     1.009 6.3     0     0      0.0244   dot product information
E5a  40    10   488       2.00     1.99     1.008 6.3     0     0      0.0183   dot product information
E5a  25    20   839       12.83    10.85    1.183 4.8     46    42     0.0946   coherent    miss
E5a  27.5  20   835       9.01     8.13     1.108 4.8     0     0      0.0785   coherent    pass
E5a  30    20   858       6.56     6.10     1.076 4.7     0     0      0.0573   coherent    pass
E5a  32.5  20   815       4.90     4.57     1.071 4.9     0     0      0.0460   coherent    pass
E5a  35    20   854       3.65     3.43     1.064 4.7     0     0      0.0325   coherent    pass
E5a  37.5  20   843       2.62     2.57     1.018 4.8     0     0      0.0244   coherent    pass
E5a  40    20   871       1.96     1.93     1.014 4.7     0     0      0.0184   coherent    pass
E5a  25    40   1,247     11.35    10.23    1.110 3.9     17    16     0.1026   coherent    pass
E5a  27.5  40   1,258     8.44     7.67     1.101 3.9     0     0      0.0779   coherent    pass
E5a  30    40   1,229     6.02     5.75     1.047 4.0     0     0      0.0624   coherent    pass
E5a  32.5  40   1,231     4.68     4.31     1.086 3.9     0     0      0.0448   coherent    pass
E5a  35    40   1,248     3.21     3.23     0.992 3.9     0     0      0.0337   coherent    pass
E5a  37.5  40   1,271     2.45     2.42     1.009 3.9     0     0      0.0253   coherent    pass
E5a  40    40   1,251     1.85     1.82     1.019 3.9     0     0      0.0190   coherent    pass
E5a  25    60   799       9.75     8.91     1.094 4.9     13    9      0.0847   coherent    pass
E5a  27.5  60   779       6.92     6.68     1.035 5.0     1     0      0.0655   coherent    pass
E5a  30    60   783       5.20     5.01     1.038 5.0     0     0      0.0504   coherent    pass
E5a  32.5  60   780       3.92     3.76     1.042 5.0     0     0      0.0366   coherent    pass
E5a  35    60   777       2.86     2.82     1.013 5.0     0     0      0.0274   coherent    pass
E5a  37.5  60   787       2.24     2.11     1.062 4.9     0     0      0.0203   coherent    pass
E5a  40    60   772       1.58     1.59     0.999 5.0     0     0      0.0156   coherent    pass
E5a  25    80   793       8.69     7.72     1.126 4.9     4     4      0.1021   coherent    pass
E5a  27.5  80   797       6.21     5.79     1.073 4.9     2     0      0.0802   coherent    pass
E5a  30    80   792       4.61     4.34     1.062 4.9     0     0      0.0582   coherent    pass
E5a  32.5  80   803       3.38     3.26     1.039 4.9     0     0      0.0459   coherent    pass
E5a  35    80   797       2.54     2.44     1.042 4.9     0     0      0.0325   coherent    pass
E5a  37.5  80   778       1.90     1.83     1.036 5.0     0     0      0.0251   coherent    pass
E5a  40    80   768       1.39     1.37     1.016 5.0     0     0      0.0185   coherent    pass, wide CI
E5a  25    100  788       8.14     7.00     1.162 4.9     10    9      0.1044   coherent    miss
E5a  27.5  100  789       5.68     5.25     1.083 4.9     0     0      0.0780   coherent    pass
E5a  30    100  815       4.04     3.94     1.026 4.9     0     0      0.0576   coherent    pass
E5a  32.5  100  794       2.94     2.95     0.995 4.9     0     0      0.0446   coherent    pass
E5a  35    100  801       2.21     2.21     1.000 4.9     0     0      0.0322   coherent    pass
E5a  37.5  100  809       1.66     1.66     1.001 4.9     0     0      0.0240   coherent    pass
E5a  40    100  782       1.25     1.24     1.003 5.0     0     0      0.0182   coherent    pass
==== ===== ==== ========= ======== ======== ===== ======= ===== ====== ======== =========== =============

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

``make test-trk_e5a_handover``: all 64 channels hold phase lock 0.008 to
0.027 s after their start and reach track synced at 0.100 s (the 100-dump
secondary check), with no FLL window. The same test on the previous rule,
which ran the FLL part on E5a while the window SNR was at least 15 dB, failed
7 of 64: up to 120 FLL windows, phase lock after 0.060 to 0.281 s, and one
channel slipped a cycle.

``make test-trk_e5a_host_start`` (110 CPU seconds): at 40 dB-Hz all 32
channels reach track with the true secondary offset 0.10 to 0.29 s after
their start, after 48 to 282 FLL windows, and hold it. At 30 dB-Hz 24 of the
32 do, 0.60 to 0.88 s after their start, each after the whole block schedule
of the FLL (588 windows). The other eight leave the schedule 30 to 99 Hz
off and wander until the end of the run. The test fails on them (see Known
issues). With the FLL on the phase step between windows, none of the 32 at
30 dB-Hz reached track.

``make test-trk_sync_limit``: both held channels enter secondary sync 9 ms
after their start, having passed the pull-in lock test with their phase
turning, leave it for reacquisition 1.000 s later and ask their partner for a
handover. The answering loads reach track synced 0.100 s after they apply.

``make test-trk_restart``: no command of the old generation after any restart,
the first rate of every new run within 1.7 Hz of its loaded rate, and every
new run holds lock. kg_lock counted one stale drop per restart.

``make test-trk_load``: the worst code error after settling is 0.029 chip
(E5a) and 0.014 chip (E1) on the channels loaded while running, against
0.030 and 0.020 chip on the stopped and started ones.

``make test-trk_latency`` (64 channels): the worst time from a batch of dumps
to a command is 2,158 cycles against 8,192, with every apply tick right.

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

``make test-trk_scint``: 1,657 valid snapshots out of 2,400 (availability
0.690) and no miss. With the verdict's earlier averages since pull-in it had
1,647 (0.686), before the code and carrier tests of the verdict 1,678
(0.699), and before the doubt rule of kg_lock 1,729 and one miss (E1 at
30 dB-Hz).

``make test-trk_verdict`` (seed 1, 4 s a part): the offset channels sit
0.136 (E5a, 30 dB-Hz), 0.161 (E1, 30 dB-Hz), 0.159 (E5a, 40 dB-Hz) and 0.227
chip (E1, 40 dB-Hz) off the truth and have no valid snapshot at all. The
code averages that kg_lock held reached 0.127 to 0.180 chip on them after
1.5 s and at most 0.034 chip on the normal channels. The normal channels
keep an availability of 1.000 and 0.980 (E5a and E1 at 30 dB-Hz) and 1.000
(40 dB-Hz). The pull-in channels have no snapshot beyond 3 Hz (the worst
valid one is 2.30 Hz off) and keep 241 to 382 valid snapshots of about 396.
With the averages since pull-in the E1 channel at 30 dB-Hz gave four valid
snapshots from 0.15 to 0.18 s with its code 0.115 chip off over 200 ms, and
with a 45-degree phase limit at every SNR one E1 pull-in channel at 30
dB-Hz had a valid snapshot 3.66 Hz off the truth.

``make test-trk_verdict_first`` (seed 1): the first valid snapshot comes 34
to 50 ms after sync on E1 at 4 ms and 10 ms after it on E5a at 10 ms, at
40, 45 and 48 dB-Hz (limit 100 ms).

``make test-trk_verdict_settled`` (seed 1, 300 CPU seconds for both runs):
58 of the 64 channels at 35 to 48 dB-Hz keep 99% or more of their snapshots
valid from 1 s after sync, and every channel from 45 dB-Hz on keeps all of
them but E5a at 1 ms and 48 dB-Hz (0.990). The test fails on E5a at 1 ms at
35 and 40 dB-Hz (0.938 and 0.972) and 48 dB-Hz (0.9897), and at 35 dB-Hz on
E5a at 4 ms (0.986), E5a at 20 ms (0.983) and E1 at 4 ms (0.986). The test
counts the windows judged not good from 1.2 s on by cause: none fails on the
code or phase average, while the doubt rule gives 8, the turn of the short
phasor 5 and the phase-lock test 23, 20 of those at E5a 1 ms. At 30 dB-Hz
the shares are 0.788 to 1.000, and 0.230 on E5a at 1 ms. At 25 dB-Hz they
are 0.000 to 0.869, and two E5a channels (10 and 60 ms) never sync.

Tracing every window judged not good from 1.2 s on (``+bad_trace=1``)
shows each on a channel tracking within a few degrees of the truth. The
phase-lock test gives 23: the PLI below 0.2 on E5a at 1 ms and 35 dB-Hz
(about 3 dB, 14 windows), and a single window's C/N0 estimate of 0 to 19.6
dB-Hz, below ``cn0_lock``, when its power fell to 0.02 to 0.23 of the
average (E5a at 1 ms and 40 dB-Hz, E1 at 4 ms and 35 dB-Hz, 9 windows). The
doubt rule gives 8: a 3 dB power loss at 16 dB or more, a step of 50 to 54
degrees at 13 to 14 dB and an error of 65 to 72 degrees near 6 dB. The turn
doubt gives 5, four of them at sector -4, which starts at -67.5 degrees.
Their counts are of the order of those rules' false rates on white noise at
the channels' window SNRs. A rule set designed by window SNR level for a
false rate of 10^-5 per window (``python3 dv/scripts/verdict_limits.py
--doubt``), with a longer PLI average on 1 ms windows in track and a C/N0
test that fails on the second low window in a row, passed all 64 channels
but lost slip detection (84 of 426 ramp slips undetected in ``make
test-trk_slip_detect``) and had 10 misses in the severe scintillation
scenario against 6, so it was not kept (see the README's known issues).

``make test-trk_slip_detect`` (outside CI, 16 events a point, 236 CPU
seconds): each cell gives the events in which the loop lost or gained a
cycle, then how many of those were undetected. A slip is undetected when it
was neither flagged nor separated by an invalid snapshot, or when a valid
snapshot between the slip and the first invalid one was a miss.

========== ====== ====== ====== ====== ====== ====== ====== ======
Event      1 ms   4 ms   10 ms  20 ms  40 ms  60 ms  80 ms  100 ms
========== ====== ====== ====== ====== ====== ====== ====== ======
step 0.5   9 / 0  10 / 0 8 / 0  8 / 0  7 / 0  8 / 0  8 / 0  8 / 0
ramp 1 w   16 / 2 16/14  16 / 7 16 / 5 16 / 0 16 / 0 16 / 1 16 / 0
ramp 2 w   16 / 3 16 / 9 16 / 2 16 / 0 16 / 0 16 / 0 16 / 1 16 / 0
ramp 3 w   16 / 0 16 / 5 16 / 0 16 / 0 16 / 0 15 / 0 15 / 0 9 / 0
ramp 5 w   16 / 0 16 / 1 16 / 0 3 / 0  0 / 0  0 / 0  0 / 0  0 / 0
step 1     16 / 0 16 / 8 16 / 4 16/14  16/15  16/16  16/16  16/15
========== ====== ====== ====== ====== ====== ====== ====== ======

The half-cycle step slips the loop in about half the events, and every such
slip is detected at every T_I. Of the 426 slips from ramps, 50 are
undetected: 43 at 1 to 10 ms, 5 at 20 ms and 2 at 80 ms, nearly all from
ramps completed within one or two windows. At 30 dB-Hz windows of 4 to
20 ms have an SNR of 6 to 13 dB, and a cycle turned within one or two of
them leaves the next window's phase where it was and costs each window only
about 4.6 dB of prompt power and a step of about 64 degrees (for a ramp
centred on the window edge), within the noise of such windows. At 1 ms the
misses are the first one or two snapshots after the ramp, judged valid
before the 0 dB windows showed the slip. A step of exactly one cycle leaves
the signal unchanged and is not judged. Counting a slip as detected by any
invalid snapshot between the snapshots around it (the first form of this
test), the design without the doubt rule left 60 slips undetected and the
design with it 30, and without it 4 half-cycle steps at 1 ms put valid
snapshots 134 to 179 degrees off. Availability (valid snapshots over judged
ones) over these runs is 0.22 to 0.31 at 1 ms, where the window SNR is
0 dB, and 0.23 to 0.99 elsewhere, lowest where a slow ramp makes the loop
step its T_I down.

``make test-trk_fade_seeds`` (outside CI, 389 CPU seconds on a loaded
machine): 192 fades, 12 for each band and T_I step, on the design with the
load-source pull-in and the secondary sync limit. Run again on the design
with the E5a block FLL (395 CPU seconds), it gave the same figures.

==== ======== ====== ======= ======= ========= ============= ======== =======
Band T_I step Fades  Slips   Flagged Invalid   Fades with a  Relock   Worst
                                     across    valid inside  over 1 s relock
                                                                      (ms)
==== ======== ====== ======= ======= ========= ============= ======== =======
E5a  0 to 7   96     6       6       6         11            0        240
E1   0 to 7   96     5       5       5         5             0        220
==== ======== ====== ======= ======= ========= ============= ======== =======

Every fade passes. Every slip is flagged, with an invalid snapshot across
it: E5a at 4 ms (1), 10 ms (3) and 20 ms (2), E1 at 4 ms (3), 12 ms (1) and
40 ms (1). No valid snapshot is a miss, no channel reaches reacquisition,
and every fade regains phase lock within 0.24 s. The same run on the design
just before that change gives the same table, so the E5a channel with a
60 ms target that an earlier design left in secondary sync about -10 Hz off
for 5 s no longer reaches that state on seed 1. ``trk_sync_limit`` covers
the state itself.

``make test-trk_slip_rate`` (outside CI, 645 CPU seconds on a loaded
machine): windows from 2 s to 25 s, the false slips among them and the
windows not good, on the verdict with recent-window averages.

====== ========== ======== ======== ======== ========= ======== ======== ========= =========
Step   T_I (ms)   E5a      E5a      E5a not  E1        E1       E1 not   Coasts    Both per
       E5a / E1   windows  slips    good     windows   slips    good     (both)    1,000
====== ========== ======== ======== ======== ========= ======== ======== ========= =========
0      1 / 4      23,000   0        7,336    5,750     1        129      0         0.03
1      4 / 4      5,750    0        23       5,750     0        150      0         0
2      10 / 12    4,600    0        61       3,832     0        60       0         0
3      20 / 20    3,450    1        19       3,450     0        12       0         0.14
4      40 / 40    2,875    0        0        2,875     1        3        0         0.17
5      60 / 60    2,298    0        2        2,299     0        6        0         0
6      80 / 80    2,009    0        5        2,011     0        0        0         0
7      100 / 100  1,610    0        4        1,610     0        6        0         0
====== ========== ======== ======== ======== ========= ======== ======== ========= =========

Every step passes, and no channel coasts. The E1 false coasts at 80 ms of
the previous run (before the DLL gain change) are gone. At 1 ms on E5a the
window SNR is 0 dB and a third of the windows are not good.

``make test-trk_scint_full`` (outside CI, 668 CPU seconds): misses and
valid 10 ms snapshots per scenario, over E1 and E5a at 30 and 40 dB-Hz,
16 channels each, 3 s. S4 and phase rms are the values realized over the
run, averaged over the channels (the phase rms includes the field's own
phase). Availability is the share of judged snapshots flagged valid.

========= ======= ========= ======== ========= ============ ======= =========
Scenario  S4      Phase rms Valid    Invalid   Availability Misses  Per 1,000
                  (rad)
========= ======= ========= ======== ========= ============ ======= =========
weak      0.19    0.13      17,754   1,393     0.927        0       0
moderate  0.36    0.34      17,577   1,569     0.918        0       0
mid       0.55    0.61      16,643   2,504     0.869        3       0.18
strong    0.74    1.14      14,928   4,217     0.780        2       0.13
severe    0.81    1.64      13,505   5,645     0.705        6       0.44
all                         80,407   15,328                 11      0.14
========= ======= ========= ======== ========= ============ ======= =========

Every scenario is within the requirement on its own. 10 of the 11 misses
lie between 60 and 76 degrees, and the worst is 93.7 degrees (severe, E5a
at 4 ms). No miss carries a whole cycle. The table is from the verdict on
recent windows. With the earlier averages since pull-in the same run gave 22
misses in 81,220 valid snapshots (severe 12 at an availability of 0.726,
strong 5 at 0.792), so the new verdict gives about 1% less availability in
the three strongest scenarios for half the misses. Before
the doubt rule of kg_lock the same run gave 63 misses in 81,397 valid
snapshots, the severe scenario alone 43 in 13,971 (3.1 in 1,000) at an
availability of 0.730 and the strong one 15 in 15,159, so the rule removed
two thirds of the misses for about 0.4% of availability. The realized S4 of
the severe scenario is 0.81 against 0.9 set, because 3 s holds only a few
decorrelation times.

Multipath correlators
~~~~~~~~~~~~~~~~~~~~~

The multipath tests run the same testbench with the channel's nine
correlators and both tap sets in the model. The model keeps the slot's
offsets in sixty-fourths of a chip, loads them from the standard set at
every start and load, and follows the ``CmdTapSet`` commands that kg_lock
sends as the kg_corr section specifies: a command waits in its own register,
a second one replaces it, one of another generation is dropped, and it
applies at the first epoch boundary at or after its apply tick, latching
that set's offsets from the configuration port there. Every dump carries the
set of its epoch. A host commit changes the model's configuration port and
pulses ``taps_commit`` of kg_lock, and the slot takes the new offsets only
when a command applies.

In these tests every tap uses the band-limited correlation function. We
compute it once per band as a table, by integrating the unit-area PSD of the
ideal waveform (sine-phased BOC(1,1) for E1, BPSK for E5a) through an ideal
band pass of 16 MHz (E1) or 20 MHz (E5a), two-sided, with Simpson's rule over
16,384 intervals, at delays of ±2.5 chips in steps of 1/512 chip, and
interpolate linearly. The table is normalized to one at zero, and the C/N0
loss is the band's power share, 0.168 dB on E1 and 0.444 dB on E5a, in place
of the thesis's loss that the other tests use. The noise of the taps is
correlated by the same table. One reflected ray per channel adds, at every
tap, the correlation at the tap's offset less the ray's delay, times the
amplitude ratio and the ray's phase, which can turn at a fading rate. The ray
can grow linearly from zero over a given time. It shares the direct path's
secondary chip, so near each primary epoch boundary it is wrong for the ray's
delay, which the tests accept. The NE and NL taps draw their own share of the
noise from a second generator, so the ideal-shape tests keep the noise
sequence of release 1.0 exactly: ``trk_verdict``, ``trk_fade``,
``trk_side_peak`` and ``trk_slip`` print the same figures with the old model
and the new one, and again with the multipath RTL merged, where only the
worst dump-to-command latency grows, by up to 43 cycles (the longer kg_disc
schedule and kg_lock's registered state RAM).

Float model
^^^^^^^^^^^

``dv/model/kg_multipath.py`` computes the same table with NumPy and, from it,
each mode's discriminator on tap magnitudes with the kg_disc definitions.
``--cases`` writes ``dv/tests/cases/trk_multipath.txt`` (generated, do not
edit), which the tests read, and ``make trk-mp-cases`` checks the committed
file against the model. Each test also checks 194 points of the C++ table
against the file to within 1e-6. The tap sets of the tests are:

====== ============== ============================== ========== ==========
Band   Mode           Taps (sixty-fourths)           Slope      dll_gain
                                                     (1/chip)   (4.12)
====== ============== ============================== ========== ==========
E1     standard       VE -32, E -16, L +16, VL +32   2.524      (0.75 D)
E1     narrow         NE -3, NL +3 (E, L at ±16)     3.823      2143
E1     double-delta   NE -3, NL +3, E -6, L +6       3.734      2194
E5a    standard       E -32, L +32                   2.447      (0.5 D)
E5a    narrow         NE -8, NL +8                   0.557      7355
E5a    double-delta   NE -16, NL +16, E -32, L +32   0.602      6807
====== ============== ============================== ========== ==========

The slope is that of the ratio at zero code error. The gain word is
round(4096 S / slope), with S the units of ``code_err`` per chip that the
loop's coefficients assume on the band (2 on E1, 1 on E5a), as the kg_disc
section specifies. On this function the standard discriminators' own slopes
(1.893 and 1.223 in ``code_err`` units) are 5 % below and 22 % above what the
loop assumes. At 20 MHz the E5a peak is rounded over about half a chip, so
the E5a modes barely improve on EMLE.

The multipath error of a mode is the code error at which its discriminator
is zero. The model grows the ray's amplitude from zero to one half in 20
steps and follows the zero from the direct path, because the tests grow the
ray the same way and the VEMLE has more than one stable zero under a strong
ray. It does this for delays of 0 to 1.5 chip every 0.05 chip, in phase and
in anti-phase.

The thermal code jitter is the coherent early-minus-late expression of the
reference thesis (section 3.6.3, equation 3.169), generalized to the taps and
weights of each mode and linearized at zero error:

.. code-block:: text

   sigma^2 = B_N (1 - B_N T_I / 2) K / (eta C/N0)          [chip^2]
   K = sum_jk w_j w_k s_j s_k R(o_j - o_k) / (sum_k w_k s_k R'(o_k))^2

R is the normalized band-limited function, o_k the tap offsets, w_k the
numerator weights (narrow: +1 NE, -1 NL; double-delta: +1 NE, -1 NL, -1/2 E,
+1/2 L), s_k the sign of R(o_k) and eta the band's power share. For two taps
at spacing d this is the thesis's expression with the (2 pi)^2 of its
derivation in the denominator, which reduces to B_N d / (2 C/N0) for an
ideal BPSK code. K is 0.01087 for E1 narrow and 0.01365 for E1 double-delta,
so at 30 dB-Hz, 20 ms and 5 Hz the expected jitter is 0.0073 and 0.0082 chip.

Multipath tests
^^^^^^^^^^^^^^^

Every expected value below comes from the float model or from the model's
table, never from the RTL.

========================= =====================================================
Test                      Case and pass condition
========================= =====================================================
``trk_mp_switch``         Eight channels at 45 dB-Hz (small size, in CI). E1
                          at T_I 4 and 100 ms and E5a at 4 ms in double-delta,
                          with the host turning the DLL mode off and on every
                          0.29 to 0.53 s; E1 at 100 ms with an offset commit
                          every 90 ms; E1 narrow at 4 and 100 ms. Every window
                          from 1.5 s must hold dumps of one set and one set of
                          offsets, have as many epochs as dumps since the
                          previous window and get a verdict, no 10 ms
                          snapshot may wait more than 11 epochs for its
                          verdict, and every change of set or offsets must
                          fall at the end of the window that was running when
                          the last command before it arrived. The last
                          commit must have reached the slot. A channel
                          stopped in the multipath set and started 0.2 chip
                          off must reach track before the first multipath
                          epoch and be within 0.05 chip from 1 s on. A
                          half-cycle phase step in the multipath set must be
                          flagged as a slip and no command to the standard
                          set may follow (findings 16, 17 and 22).
``trk_mp_envelope``       Multipath error envelope (outside CI). A ray at half
                          amplitude, in phase and in anti-phase, grown from
                          2 s to 3 s, at 45 dB-Hz and T_I 20 ms: E1 standard,
                          narrow and double-delta at every 0.05 chip from 0
                          to 1.5 chip, E5a standard and double-delta at 0.1,
                          0.25, 0.5, 0.75, 1.0 and 1.25 chip, 206 channels in
                          four runs. The mean true code error from 3.5 s to
                          4.5 s must be within 0.005 chip or 10 % of the
                          model's, whichever is larger, with every epoch in
                          track with phase lock and in the wanted set.
``trk_mp_jitter``         Code jitter without a ray (outside CI): E1 narrow
                          and double-delta at 30, 35, 40 and 45 dB-Hz and T_I
                          4 and 20 ms, four channels a point on their own
                          noise, pulled in at 45 dB-Hz and dropped to the
                          level at 2 s. The rms true code error from 3 s to
                          13 s, about each channel's mean, must be within
                          20 % of the expression.
``trk_mp_integrity``      Verdict in the multipath set (outside CI). E1
                          double-delta at 45 dB-Hz forced ±3/64 chip (half the
                          inner spacing) and ±0.2 chip off, and narrow forced
                          0.2 chip off, with the code rate held at the
                          signal's: no snapshot from 0.5 s after the force may
                          be valid where the model's prompt is not the
                          strongest of E, NE, P, NL and L. A ray at 0.25 chip
                          in and against phase on E1 and E5a: at least 99 %
                          of the snapshots from 3 s valid where the model's
                          prompt is the strongest at the model's settled
                          error (findings 18 and 19). E1 double-delta at 30 and
                          40 dB-Hz forced ±0.5 chip off: at most one slew of
                          the right sign, the main peak within 2 s and no
                          good verdict before it. A 200 ms fade 25 dB deep at
                          3 s on E1 and E5a at 20 and 100 ms: phase lock in
                          track within 1 s of its end, no reacquisition, back
                          in the multipath set at the end.
``trk_mp_avail``          Settled availability (outside CI): pairs of
                          channels on the same noise, one with the DLL mode
                          standard and one double-delta, E1 and E5a at T_I 4
                          and 20 ms and 35, 40, 45 and 48 dB-Hz, 4 s. The
                          share of valid snapshots from 1 s after sync in the
                          multipath set must not be lower than in the
                          standard set.
========================= =====================================================

The checks of ``trk_mp_switch`` were tried against a copy of the signal model
that applies each tap-set command one epoch after its boundary (not in the
repository): kg_coh's set-mix assertion stops the run at the first switch,
so the test fails. The copy was not tried with that assertion off.

Multipath results
^^^^^^^^^^^^^^^^^

Seed 1, against kg_coh and kg_disc of the cohdisc landing and kg_lock of the
lock landing merged into this branch. ``make test-trk_mp_envelope`` (206
cases, four runs of about 30 s) gives the following, in chips.

========================== ====== =========================================
Mode                       Misses Largest miss of the passing points
========================== ====== =========================================
E1 narrow, 62 points       0      0.0014 (0.45 chip in phase)
E1 double-delta, 62 points 0      0.0010
E1 standard, 62 points     8      0.0029
E5a double-delta, 12       0      0.0043 (1.0 chip in phase, limit 0.005)
E5a standard, 12           1      0.0029
========================== ====== =========================================

The envelopes, model against measured, at a few delays (the first column is
0.1 chip on E5a):

============ ===== ================= ================= ================= =================
Mode         Ray   0.05 chip         0.25 chip         0.5 chip          1.0 chip
============ ===== ================= ================= ================= =================
E1 standard  in    0.0170, 0.0168    0.0816, 0.0824    -0.0407, -0.0432  0.0224, 0.0228
E1 standard  anti  -0.0530, -0.0552  -0.0708, -0.0687  0.1989, 0.2409    -0.0337, -0.0333
E1 narrow    in    0.0156, 0.0153    0.0220, 0.0223    0.0106, 0.0115    -0.0032, -0.0035
E1 narrow    anti  -0.0233, -0.0243  -0.0220, -0.0230  -0.0052, -0.0053  0.0038, 0.0035
E1 d-delta   in    0.0143, 0.0139    -0.0014, -0.0013  -0.0004, -0.0001  0.0002, 0.0003
E1 d-delta   anti  -0.0133, -0.0134  0.0014, 0.0016    0.0002, -0.0003   -0.0002, 0.0005
E5a d-delta  in    0.0331, 0.0329    0.0802, 0.0830    0.1347, 0.1373    -0.0317, -0.0274
E5a d-delta  anti  -0.0874, -0.0876  -0.1365, -0.1394  -0.1065, -0.1092  0.0195, 0.0212
============ ===== ================= ================= ================= =================

The E1 standard misses are at 0.70 and 1.05 chip in phase (0.0089 and 0.0067
off), where the VEMLE's zero is close to a fold, and at 0.40 to 0.65 chip
against phase, where the side-peak test of kg_lock orders two to four
half-chip slews and the channel loses phase lock (0.12 to 0.27 chip
measured, against 0.2 or less in the model). The E5a miss is EMLE at 0.1
chip against phase, -0.0830 against -0.0923 (limit 0.0092). At 60 dB-Hz
(``+cn0=60``, for diagnosis) the points at 0.70 and 1.05 chip and the E5a
point agree within 0.002, so their misses come from the noise at 45 dB-Hz,
which the noise-free float model leaves out. The anti-phase points at 0.45
to 0.60 chip still miss at 60 dB-Hz.

``make test-trk_mp_jitter`` (64 channels, 13 s, four channels a point):

============= ====== ====== ========== =========== ======= ======================
Mode          C/N0   T_I    Measured   Expression  Ratio   Epochs out of lock
              dB-Hz  (ms)   (chip)     (chip)              (of 10,000)
============= ====== ====== ========== =========== ======= ======================
narrow        30     4      0.00873    0.00748     1.17    12
narrow        35     4      0.00435    0.00420     1.03    5
narrow        40     4      0.00237    0.00236     1.00    0
narrow        45     4      0.00133    0.00133     1.00    0
narrow        30     20     0.00780    0.00732     1.07    0
narrow        35     20     0.00418    0.00412     1.02    0
narrow        40     20     0.00230    0.00232     0.99    0
narrow        45     20     0.00129    0.00130     0.99    0
double-delta  30     4      0.01126    0.00838     1.34    13
double-delta  35     4      0.00511    0.00471     1.08    4
double-delta  40     4      0.00274    0.00265     1.03    0
double-delta  45     4      0.00148    0.00149     1.00    0
double-delta  30     20     0.00868    0.00821     1.06    0
double-delta  35     20     0.00488    0.00462     1.06    0
double-delta  40     20     0.00267    0.00260     1.03    0
double-delta  45     20     0.00150    0.00146     1.03    0
============= ====== ====== ========== =========== ======= ======================

Only double-delta at 30 dB-Hz and 4 ms misses. Its window SNR (C/N0 T_I) is
6 dB, where the magnitudes of NE, NL, E and L are no longer linear in the
noise and the coherent expression no longer holds (the thesis's noncoherent
form, equation 3.170, adds the squaring loss). Epochs out of track or lock
are printed and not judged.

``make test-trk_mp_switch`` is the only multipath test in ``make test``. It
uses the small trk build that the other dump-level tests already make and
adds about 8 s of simulation (8 CPU-s) to the suite. It passes: the
channels that switch change set or offsets 5 to 14 times, every change falls
at the window end that the command names, no window mixes sets or offsets,
every window is judged, the worst hold of a 10 ms snapshot is 100 ms at T_I
100 ms (bound 110 ms), the last of 20 offset commits at 90 ms intervals
reaches the slot, the channel stopped in the multipath set and started 0.2
chip off tracks at 0.10 s, enters the set at 0.20 s and stays within 0.003
chip from 1 s, and the slip channel flags three slips with no command to the
standard set.

``make test-trk_mp_integrity``: every forced code offset (±3/64 and ±0.2
chip, double-delta and narrow) gives no valid snapshot, every channel with a
ray at 0.25 chip (E1 and E5a, in and against phase) keeps 1.000 of its
snapshots valid, all four fades return phase lock within 0.001 to 0.072 s
and end in the multipath set, and the four channels forced half a chip off
at 40 dB-Hz and at -0.5 chip at 30 dB-Hz reach the main peak within 0.14 to
0.43 s with no valid snapshot before. Two of the three channels forced +0.5
chip off at 30 dB-Hz coast at once and drop to reacquisition (see Known
issues).

``make test-trk_mp_avail`` (4 s, 32 channels): the multipath set keeps
1.0000 of the settled snapshots valid at 45 and 48 dB-Hz and at T_I 20 ms on
both bands, the same as the standard set. E1 at 4 ms misses at 35 dB-Hz
(0.9931 against 1.0000) and 40 dB-Hz (0.9894 against 0.9931), by one and two
windows that the doubt rule judges not good, none by the code test.
Known issues
~~~~~~~~~~~~

* ``trk_jitter``, ``trk_jitter_e5a`` and ``trk_jitter_full`` miss at 25
  dB-Hz (E1 at 20 to 80 ms, 1.22 to 1.35, E5a at 20 and 100 ms, 1.18 and
  1.16) and on E1 at 27.5 dB-Hz (20, 60 and 80 ms, 1.16 to 1.21). The cause
  is the prompt loss from the DLL's code error at the schedule's code
  bandwidth, with ATAN2's own noise at low window SNR (see the kg_loop
  section). Four points have a confidence interval of 5.0 %, just past
  ±5 %.
* ``trk_fade`` slips a cycle on seed 4 (E5a at 30 dB-Hz and 20 ms).
* ``trk_e5a_host_start``: 8 of the 32 E5a host starts at 30 dB-Hz
  (41.7 Hz and 0.25 chip off) miss track within 1 s. They end the block
  FLL's schedule 30 to 99 Hz off (see the lock unit's specification).
* ``trk_slip_detect``: 50 of 426 ramp slips at 30 dB-Hz go undetected, 43
  of them at T_I of 1 to 10 ms (see Results).
* The steady phase error on the ramp is several times that of a second-order
  loop of the same noise bandwidth with a damping of 0.707 (about 3 degrees at
  100 ms), which uses up part of the 60-degree margin.
* The model leaves out quantization, data bits, the collector and command-bus
  back-pressure, so these tests say nothing about them.
* ``trk_mp_envelope`` misses 9 of 206 points. E1 standard against phase at
  0.40 to 0.65 chip (six points): the side-peak test slews the channel two to
  four times and it loses phase lock. E1 standard in phase at 0.70 and 1.05
  chip, 0.0089 and 0.0067 chip off (limits 0.0079 and 0.005), and E5a
  standard against phase at 0.1 chip, 0.0092 off (limit 0.0092): the noise
  at 45 dB-Hz, as they agree within 0.002 at 60 dB-Hz.
* ``trk_mp_jitter`` misses for double-delta at 30 dB-Hz and 4 ms, 1.34 times
  the coherent expression (limit 1.2), at a window SNR of 6 dB.
* ``trk_mp_integrity``: two of the three E1 double-delta channels forced
  +0.5 chip off at 30 dB-Hz coast in the next window, never order a side-peak
  slew (the test does not run in coast) and drop to reacquisition. The force
  is a jump of the testbench's replica with no physical cause.
* ``trk_mp_avail``: E1 at 4 ms in the multipath set keeps 0.9931 and 0.9894
  of its settled snapshots valid at 35 and 40 dB-Hz against 1.0000 and 0.9931
  in the standard set on the same noise, by one and two windows of the doubt
  rule.
* The dump-level tests show the tap set of dumps, windows and discriminator
  transactions only. The record's tap-set byte is for the top-level tests.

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
                             of 2 LSB per component plus the satellite through
                             the band limit, with an optional reflected ray) and
                             a set-up file of memory words, channel words and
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

The satellite's signal passes the front-end band limit of its band, 16 MHz
on E1 and 20 MHz on E5a (two-sided), as it would at the RF front end. The
generator forms it at four times the tick rate, filters it with a 769-tap
linear-phase low-pass (windowed sinc, Kaiser β = 8, unit gain at DC) and
takes every fourth sample. The filter has no delay, so the code truth is
unchanged, and the correlation with the ideal replica is the band-limited
function of the float model (``dv/model/kg_multipath.py``). ``make
test-top_gen_band`` (in ``make test-long``) measures it over 200,000 ticks:
at 0, ±0.05 and ±0.1 chip it reads 0.963, 0.860 and 0.693 of the unfiltered
peak on E1 (model 0.962, 0.861 and 0.693, tolerance 0.004) and 0.906, 0.895
and 0.884 on E5a (model 0.903, 0.898 and 0.883, tolerance 0.006), and with a
ray at half amplitude 0.2 chip late the E1 reading at 0 and 0.2 chip is the
model's sum of the two paths within 0.004. The noise stays white. The
checkers take the C/N0 in the band (0.17 dB below the generator's on E1 and
0.44 dB on E5a) for their bounds.

A reflected ray is a copy of the satellite's signal, code, secondary and data
bits included, a given delay behind it (in E1 chips, the same time on E5a),
scaled by its amplitude ratio and turned by its phase plus its fading rate
times the time (both given on E1 and scaled by 115/154 on E5a). It passes the
band limit with the direct signal.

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
                       sync and track, then records run for 60 ms (25 ms in
                       the short flow). The checker compares code phase,
                       carrier advance and prompt ticks with the truth, every
                       valid record with the bounds below, and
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
                       near 575 ms, and the run goes on for 330 ms. Every
                       record of the 100 ms before the step and the first
                       one after it must be invalid, and records up to 200 ms
                       before the step must have been valid. A record carries
                       the slip count of its snapshot, and the slip is
                       counted when its window closes, so every record more
                       than 100 ms after the step must show a higher count
                       than the records before it.
``top_side_peak``      Channels 2 and 3 start on the truth of a 40 dB-Hz E1
                       signal, but with the code half a chip ahead and
                       behind, so each prompt sits on a BOC(1,1) side peak,
                       for 200 ms. Each
                       must make exactly one slew within 2 s, seen as a step
                       of half a chip toward the truth between two 10 ms
                       records, with no reacquisition and no new generation.
                       Records before the slew must be invalid, records after
                       it must lie on the main peak, and the last one within
                       the code bound below. The channels sync near 108 ms,
                       and at least one record after the slew must be
                       valid, every valid one within the bounds below.
``top_loop_latency``   Shipped size. All 64 channels start in one tick on
                       the truth of a 50 dB-Hz E5a signal with the loops
                       running, so every channel dumps in the same tick each
                       millisecond and every loop update of a dump shares one
                       apply tick. Over 7 ms every prompt record must arrive
                       on the truth's dump ticks with identical values on all
                       channels, a snapshot at most 100 ticks after an apply
                       tick must give 64 records with one NCO state and a
                       rate moved by the loop, and the late-command, overrun,
                       stale and drop counters must read zero.
``top_latency_small``  The ``top_loop_latency`` scenario on the eight
                       channels of the small configuration.
``top_corner_small``   ``top_latency_small`` at 0 Hz for 20 ms, with every
                       channel restarted on the truth's state at the first
                       sample of an epoch (see Corner cases).
``top_wrap_still``     A second untimed start over a run that lies beyond the
                       E1 code at code rate zero, which never carries and so
                       never dumps. E1 codes are in code slots 1 and 2 and the
                       E1 loop gains are zero. Channels 1, 2, 5, 6 and 7 (both
                       engines) are started on slot 1 at chips 4,496, 4,496,
                       4,496, 4,092 and 12,000 with rate zero, and each state
                       word must then read 0x00018000. From 3,550 to 4,200
                       ticks later each is started again, 200 ticks apart, at
                       0.36 to 0.49 chip per tick: channels 1, 6 and 7 beyond
                       the code on slot 1 (chips 4,403, 5,091 and 9,000),
                       channel 2 beyond the code on slot 2, and channel 5
                       inside the code (chip 1,234) as the control. Channel
                       2's slot 2 is committed while the channel is idle,
                       between its first start's write and that start's apply
                       tick, because a commit to an active channel waits for a
                       verdict that a run at rate zero never gives. Each
                       second start must read back its planned apply tick, the
                       state word must show generation 1 thirty ticks before
                       it and generation 2 sixty ticks after it, and the late-
                       command, stale, overrun and saturation counters must
                       read zero at the end. Eleven snapshots by PPS alignment
                       at ``OFFSET`` 64, one at each second apply tick, must
                       hold records of exactly the channels the truth has
                       active, with the generation, code phase, carrier phase
                       and rates of the run in force in every bit. A satellite
                       without the band limit sits on each second run, and
                       every prompt must carry the truth's dump tick and
                       secondary chip and, over a whole epoch, the pilot on I.
                       No first run may dump. 1.75 ms of signal.
``top_reg_reserved``   All ones written to the acquisition job words, the
                       staged code position and period, ``CONTROL``,
                       ``IRQ_ENABLE_EXT``, the ring registers and a channel's
                       eight shadow words (then committed to the idle
                       channel's active view) must read back as the fields
                       of the register map. DLL mode 3 reads back as 3 in
                       the shadow block and as 0 in the active block, and
                       ``RING_BASE`` and ``RING_HEAD_ADDR`` keep their low
                       bits. Every parameter word, written with all ones,
                       must read back exactly the fields of its unit's
                       parameter table (kg_fe, kg_lock, kg_acq and kg_meas),
                       and its old value is written back afterwards.
                       ``ACQ_RESULT0`` to ``ACQ_RESULT5`` must read 0 after
                       reset. On 4 ms of noise an aided search (1 ms, one
                       round, no verification, threshold a quarter of the
                       mean) must then hold one result with the job's id,
                       generation, channel and Doppler and a cell of the
                       window, and after ``ACQ_POP`` the six words must read
                       0 again.
``top_pps_offset``     Eight E5a channels track. An alignment at the
                       smallest legal ``OFFSET`` (one constant in the test)
                       gives an epoch *s*, then a second PPS is stamped from
                       7 ticks before *s* to 44 ticks after it, on every
                       tick with the phase in turn, or ``GRID_EN`` is cleared
                       and set from 7 ticks before *s* on, every 5 cycles.
                       The PPS cases repeat at two larger offsets (7 and 25
                       ticks more), every 17 cycles.
                       Both epochs of every case must reach the ring, each
                       header announcing eight records with none dropped,
                       and no assertion may fire.
``top_sync_snap``      An E1 channel starts on the truth with its secondary
                       index eight code epochs ahead and syncs near 100 ms.
                       PPS alignments at ``OFFSET`` 300 place snapshots 305,
                       709 and 1,113 ticks after the sync event, before the
                       slew applies 2,048 ticks after the ordering window.
                       Every record off the signal's secondary index must be
                       invalid, and the synced records after the slew must
                       be on it.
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
``top_acq_cold_full``  A cold search of the whole E1 code at 256 lanes (its
                       own build with ``AcqLanes`` = 256 and the small
                       engine count), centred on 0 Hz so that its slots span
                       ±5.3 kHz, 1 ms by 8 rounds, 2 of 3, threshold
                       multiplier 4.0 (about 1.4 % chance of a false alarm
                       over the 131,072 cells of the search). The satellite
                       is at 40 dB-Hz and +4 kHz, its cell drawn inside the
                       last of the 32 batches, and its code is placed on that
                       cell, quarter chips on the decimated samples, at the
                       middle of the last search dwell. The testbench counts
                       the dwells from the dwell start count at 0x1005 and
                       records the result's tick against the submission. The
                       checker applies the ``top_acq_cold`` bounds, and the
                       cell must be within one half chip of the placed cell,
                       in the last batch, after at least 34 dwells. The load
                       must apply with the next generation.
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
``top_ho_snoop``       Host stops of a handover's source placed to the cycle
                       around two stages of the handover. Seven E1 channels
                       start on the truth of one 45 dB-Hz signal and are
                       synced in track by 104 ms, and E5a channel 7 is the target of every
                       handover. A first handover with no command measures
                       when the load is offered after ``time_now`` reaches
                       n1 - 512, and a rough start of the target measures
                       the edges from the ``CMD_ISSUE`` write to the host
                       command's offer. Then each source in turn gets one
                       timed stop, offered one to three edges
                       after the load's offer (due n1 + 256), or two edges
                       before to one edge after the edge at which
                       ``time_now`` reaches n1 (due n1). A testbench monitor reads the host command
                       handshake in kg_top and kg_handover's documented
                       probe, command and response ports by hierarchical
                       reference, and the handover section decides each
                       outcome from the edges at which the bus took the
                       stop and offered the load: taken before the load's
                       offer, refused with no load and the target unchanged.
                       Taken from that edge on and due by n1 while ``time_now`` is below n1,
                       refused with a stop of the target for n1 and the
                       target idle. Otherwise done, with the target loaded.
                       ``HO_STATUS``, the target's state word and exactly one
                       response are checked in every case, and the source
                       must be idle with its generation moved on by the stop.
                       An assertion of the design counts as an error and
                       fails the test, but the cases after it still run.
``top_ho_snoop_wait``  The same scenario with the stop offered three edges
                       before to the edge of the load's offer, so that the
                       bus takes it just before the load or while the load
                       waits at the command bus, due n1 + 256 in four cases
                       and due n1 in two. ``top_ho_snoop`` runs in ``make
                       test-long`` and this one in ``make test``.
``top_mp_flow``        One E1 satellite at 45 dB-Hz with a reflected ray at
                       half amplitude, 0.2 chip late and in phase. E1 channel
                       2 is started on the truth in the double-delta mode (NE
                       and NL at -3 and +3, E and L at -6 and +6
                       sixty-fourths, gain word 2194, four windows before the
                       set, T_I target 20 ms). It must sync, reach the
                       multipath set in track (seen in the records' tap-set
                       byte) and stay in track there for 120 ms. E5a channel
                       6 is then handed over from it and must sync and track.
                       The checker requires at least five valid records in
                       the multipath set, no return to the standard set
                       within the run, every valid record within the code
                       bound plus the multipath envelope of the set it was
                       taken with, and valid E5a records against the truth.
                       In ``make test-long``.
``top_code_commit``    Design review finding 21 at the top level. E1 channel
                       2 tracks satellite A on code slot 9, which fades out
                       from 160 to 260 ms. Two aided host jobs of 16 rounds
                       of 4 ms are submitted at the fade, so that the
                       channel's reacquisition job waits behind them. Once
                       the channel is in reacquisition and its job waits in
                       the queue (checked in the acquisition status word),
                       the host commits code slot 7, on which satellite B
                       sits at another code phase and Doppler. The job must
                       be detected and verified on A's code phase (within two
                       half chips) and Doppler (within 7,500 rate units),
                       its load must start generation 2, the channel must
                       sync and track, and its valid records must hold A's
                       truth, while the active configuration reads code slot
                       7. In ``make test-long``.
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
                       The tone run is simulated once for both tests, and
                       each test checks its log and records.
``top_cw_sweep``       The acceptance over 45 ms runs (records at 20, 30 and
                       40 ms averaged) for the tone without a notch, at
                       2.7183 MHz, at 618 kHz, at 4.1421 MHz drifting at
                       10 kHz/s, two tones (2.7183 and -3.3166 MHz, one notch
                       each), and one tone at 10, 15, 20 and 30 dB. The
                       converged flag is required where the tone is at least
                       18 dB over the noise. In ``make test-long``.
``top_cw_agc``         The CW acceptance with the AGC in the loop. The E5a
                       ADC model of the testbench takes analog samples
                       (noise, satellite and tones, before any gain), scales
                       them by kg_fe's gain word at 1 dB per step, rounds
                       them and clips them to ±7 as the replayed codes are,
                       so the AGC counts only the +7 codes. kg_fe's AGC runs
                       with a window of 2^11 ticks, target 205/4096 and a
                       dead band of ±41, from the gain word 32 after reset
                       (noise at 0.5 steps per component). Clean, one
                       tone (2.7183 MHz) and two tones (2.7183 and -3.3166
                       MHz), 40 dB over the noise in the 24 MHz band, 45 ms
                       each, records after 15 ms averaged. The output gain
                       of the last notch is picked from the expected residue
                       at the AGC's level. Each tone run must be within 1 dB
                       of the clean run. In ``make test-long``.
``top_cw_agc_sweep``   The same runs at AGC targets of 50, 100, 410 and
                       820/4096 (clean and one tone, each tone run against
                       the clean run at the default target, each clean run
                       against it too), and one tone at 15, 17, 20 and 30 dB
                       at the default target. In ``make test-long``.
====================== ========================================================

In the end-to-end tests every valid record of the E1 channel and of both E5a
channels, whatever its generation, must lie within these bounds of the
generator's truth, and each of the three runs that the flow loads must give
at least one valid record. A valid record must also show track, phase lock
and secondary sync, and no coast, saturation, possible slip or unresolved
flag. The code and carrier bounds are the record audit's limits (see Record
audit), computed by the same function:

==================== ============================== ===========================
Quantity             Bound                          Reason
==================== ============================== ===========================
code phase, with its six sigma of the coherent      the early-late spacing and
secondary index      early-late DLL jitter (the     code bandwidth of
                     reference thesis, section      requirement 1 at the
                     3.6.3, BPSK form), 0.038 chip  generator's C/N0
                     for E1 and 0.053 chip for E5a
                     at 45 dB-Hz and 4 ms
accumulated carrier  60 degrees from the truth,     the ATAN2 threshold that
phase                with the whole cycles of the   requirement 2 applies to
                     run's first valid record kept  valid epochs, so a cycle
                     until its slip count changes   slip on valid records fails
Doppler              3 Hz, or the rate that turns   the initial error that the
                     60 degrees in one T_I where    loops of requirement 1 must
                     that is less (2.78 Hz at 60    remove, and the same
                     ms, 1.67 Hz at 100 ms)         threshold
secondary chip       equal to the truth's for       the interface
                     every prompt record from the   specification's dump rule,
                     previous record of the run up  and the kg_meas validity
                     to a valid record, whose dump  rule, by which a valid
                     tick must lie on the truth's   record vouches for those
                     epoch end within the code      windows
                     bound
==================== ============================== ===========================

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
a machine busy with other builds. Most rows were measured before the two
changes below, and those tests now take about a third of the CPU time given.

Each scenario has its own initial block in ``tb_top``, and the generated C++
is split into files and functions of at most 10,000 statements. With one
block that dispatched every scenario by name, Verilator inlined every task of
every test into one coroutine of 164,000 lines, and its compile took about
20 minutes on one core. From a cold compiler cache with two jobs, the small
build now takes 7.4 CPU-minutes against 21.3 before (16 and 42 minutes of
wall time on the same loaded machine, ``make build/top/small/Vtb_top``).

The AXI4-Lite host model's tasks set their request in a variable that one
process copies to the port by a nonblocking assignment. A nonblocking
assignment inside the tasks is copied into every inlined call, and Verilator
then tested 3,834 commit flags at every clock edge, about 40% of the run.
``top_smoke_small`` went from 336 to 106 CPU-seconds for its 38 ms of signal
(2.8 CPU-seconds per millisecond), with records and log equal to those of
the run before. ``top_dme`` runs at 2.9 and ``top_rings`` at 2.7. The profile
that remains is spread over the correlator engines, kg_coh_sync's stage-1
counts, Verilator's scheduling and its assertion checks. Reading the sample
files and the testbench's polling take under 1%.

kg_coh_sync's stage 1 held 11% of that profile, because it counted the ones
of every lane and group at every clock. Its counts and stage 2's compares now
change only while a search issues (the lane valid flags already masked them
otherwise). ``coh_unit``, ``trkpipe_coh`` (1,912 sync results equal to the
reference model's), ``trk_sync_gap`` and ``trk_e5a_ti`` pass. ``top_smoke_small`` then took 76.7
CPU-seconds (2.0 per millisecond), ``top_dme`` 2.3, ``top_rings`` 2.2 and
``top_e2e_short`` 2.0 (599 CPU-seconds for 295 ms), on the same kind of
loaded machine. In a perf profile of ``top_dme`` the largest
generated function now takes 8% and holds the correlator engines' logic.
Verilator's assertion-control lookups and the sampling for the concurrent
assertions take about 9% together, which no testbench or RTL construct of
ours causes beyond having the assertions at all.

A ``--prof-cfuncs`` profile of ``top_e2e_short`` then showed kg_fifo's
output stage, written as a loop over every bit, at 8.2% of the samples with
its assertions and 2.4 MB of the generated C++. It now updates each 32-bit
slice as one part-select under its own select copy, the same logic in
synthesis (``fifo_unit``, ``formal_sim`` and the kg_fifo proof pass). The
first 30,000 cycles of ``top_e2e_short`` went from 3.18 to 2.59 billion
instructions under callgrind, and the whole run from 1,371 to 1,196
CPU-seconds (4.65 and 4.05 per millisecond) on a machine loaded about four
times over, with records, prompts, log and check output equal.

The tracking scenarios need hundreds of milliseconds of signal, so
``top_e2e``, ``top_e2e_short``, ``top_slip_validity``, ``top_side_peak``,
``top_loop_latency`` and ``top_dme_long`` run in ``make test-long`` and not
in CI.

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
``top_e2e``            pass    1,533   Every step passes, on the verdict
                                       with recent-window averages. Channel 2
                                       gives 15 valid records of the 16 synced
                                       in track, within 0.0080 chip, 0.035
                                       cycle and 0.62 Hz of the truth (one
                                       with the earlier averages since
                                       pull-in). The handovers to channels
                                       6 and 7 are both done, E5a phase lock
                                       by 169 ms, both E5a channels synced in
                                       track by 197 ms, and each gives 4 valid
                                       records, within 0.0069 chip and 0.59 Hz
                                       (channel 6) and 0.0106 chip and 0.19 Hz
                                       (channel 7) of the truth. 330 ms in
                                       all.
``top_e2e_short``      pass    1,415   Every step passes. Detected and verified
                                       on the true half chip, Doppler 88 units
                                       (0.5 Hz) from the truth, the load starts
                                       the idle channel 2 at tick 409,131, phase
                                       lock by 57 ms, sync by 161 ms. The
                                       handover to the idle channel 6 is
                                       requested 1,264 ticks before the E1 wrap
                                       at tick 4,051,611, the one to the active
                                       channel 7 after it, both done. E5a phase
                                       lock by 199 ms, 30 ms after the
                                       handover, both E5a channels synced in
                                       track by 270 ms, 295 ms in all. Records
                                       in phase lock stay within 0.030 chip
                                       (channel 2), 0.018 chip (channel 6) and
                                       0.025 chip (channel 7) of the truth, and
                                       every E5a prompt carries the truth's
                                       secondary chip. With the verdict on
                                       recent windows the E1 channel gives 12
                                       valid records (all 12 synced in track),
                                       within 0.0109 chip, 0.063 cycle and
                                       1.0 Hz of the truth, and each E5a
                                       channel one, within 0.015 chip, 0.032
                                       cycle and 0.25 and 0.12 Hz.
``top_slip_validity``  pass    2,481   905 ms of signal. The channel synced
                                       near 100 ms and climbed to T_I 100 ms
                                       at 550 ms, and the 0.35-cycle carrier
                                       step came at tick 13,795,624. All 11
                                       records the slipped window covers are
                                       invalid, and the records after the
                                       window closed carry the slip count 1 (0
                                       before). Run on the design with the
                                       verdict conditions, before the last
                                       acquisition, front-end and loop timing
                                       changes.
``top_side_peak``      pass    812     Both channels made one half-chip slew
                                       toward the main peak within 38 ms of
                                       the start (channel 2 started 0.5 chip
                                       ahead, channel 3 0.5 chip behind),
                                       synced in track at 121 ms and gave 6
                                       valid records of the 16 after the
                                       slew, from 140 ms, within 0.0134 and
                                       0.0218 chip, 3.9 and 4.9 degrees and
                                       0.88 and 0.97 Hz of the truth. The last
                                       records, at 190 ms, were 0.001 and
                                       0.007 chip off. No reacquisition, no
                                       new generation, records before the
                                       slews invalid. 196 checker checks.
``top_latency_small``  pass    46      Eight channels, five dump ticks: every
                                       prompt on the truth's tick and equal on all
                                       channels. The snapshot, 2,053 ticks after a
                                       dump, gives one NCO state on all eight and
                                       a Doppler moved by the loop (1,369.01 Hz
                                       against 1,369.55 Hz). Late commands,
                                       overruns, stale drops and ring drops 0, so
                                       every update applied 2,048 ticks (85.3 us)
                                       after its dump.
``top_corner_small``   pass    54      Every prompt of the 18 dump ticks on the
                                       truth's tick and equal on all channels, one
                                       NCO state per epoch, late commands 0. NCO
                                       writes on an epoch 8, carrier rates through
                                       zero 24, ticks with every channel dumping
                                       19.
``top_wrap_still``     pass    6-7     The first starts apply 2,048 ticks after
                                       their writes (ticks 5,048 to 5,208) and
                                       every state word reads 0x00018000. Every
                                       second start applies at its planned tick
                                       (8,600 to 9,400), and the late-command
                                       count reads 0. All 11 snapshots of five
                                       records equal the truth in every bit,
                                       among them the loaded chips 4,403, 4,700,
                                       5,091 and 9,000 at the apply ticks. The
                                       18 prompts arrive on the truth's ticks,
                                       the first dump of each start beyond the
                                       code one or two ticks after its apply
                                       tick, with pilot I at 0.76 to 1.10 of
                                       the expected sum. 1,139 testbench and
                                       360 checker checks. Generator seeds 2
                                       and 3 pass as well.
``top_loop_latency``   pass    172     64 channels at the shipped size, five
                                       dump ticks: 384 prompt records, all 64
                                       channels at each tick. The snapshot
                                       2,052 ticks after the last dump gives
                                       one NCO state on all 64 and a Doppler
                                       moved by the loop (1,369.28 Hz against
                                       1,369.55 Hz). 2,477 testbench checks
                                       and 74 checker checks, no error.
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
``top_cw_agc``         fail    see     45 ms runs with the AGC in the loop, three
                               below   records each, clean run 50.55 dB-Hz. One
                                       tone loses 18.41 dB and two tones 22.13
                                       dB. See the table below.
``top_cw_agc_sweep``   fail    see     Targets 100 and 205 only, and the tone at
                               below   15 and 20 dB. See the table below.
``top_dme_long``       pass    1,182   Blanked fraction d of 0.0426 (E1) and
                                       0.0410 (E5a), counters equal to the model.
                                       Mean C/N0 of 9 records: E1 clean 40.91,
                                       blanked 40.82 dB-Hz (+0.09 dB from the
                                       clean run less the duty-cycle loss), E5a
                                       36.98 and 36.95 (+0.16 dB). Without
                                       blanking E1 reads 1.13 dB below the
                                       clean run and E5a 0.54 dB above it.
                                       Through the Python front-end model the
                                       released samples' SNR against the known
                                       signal drops by 0.201 and 0.191 dB with
                                       blanking, against duty-cycle losses of
                                       0.189 and 0.182 dB, and by 1.52 and 1.50
                                       dB without.
``top_acq_cold``       pass    433     Truth at half chip 3,993.66 in the last of
                                       the four batches. Detected there and
                                       verified by two dwells, half chip 3,994
                                       (error +0.34, bound 1.52 with 0.52 of code
                                       Doppler drift), Doppler 4,166.7 Hz (error
                                       +66.7 Hz, bound 166.7 Hz), result 98 ms
                                       after the submit. The load applies with
                                       generation 2, and 20 ms later the channel
                                       is in pull-in at 38.7 dB-Hz.
``top_acq_cold_full``  pass    1,273   Satellite placed on half chip 3,753 in the
                                       last of 32 batches. Detected there after
                                       32 search dwells and verified by two
                                       (34 dwells), half chip 3,753 (error
                                       +1.35 against the truth at the submit,
                                       bound 2.45 with 1.45 of code Doppler
                                       drift), Doppler error 2 units (0.0 Hz),
                                       peak 2,574,129 against a threshold of
                                       998,972, result 278.1 ms after the
                                       submit. The load applies with generation
                                       2.
``top_ho_snoop``       pass    544     Seven sources synced in track by 104 ms.
                                       The undisturbed load is offered one
                                       edge after ``time_now`` reads n1 - 512
                                       and taken one edge later, and the host
                                       command is offered three edges after
                                       the ``CMD_ISSUE`` call and taken one
                                       later. Stops taken one edge before n1
                                       stop the target, the one taken in the
                                       edge that reads n1 and later ones leave
                                       the handover done, and stops taken four
                                       edges after the load (due n1 + 256)
                                       leave it done. 3,342 checks.
``top_ho_snoop_wait``  pass    418     Stops taken one and two edges before
                                       the load's offer are refused with no
                                       load. Stops taken in the edge of the
                                       offer or while the load waits leave the
                                       load to be taken. Due n1 + 256 they
                                       leave the handover done, and due n1
                                       they stop the target for n1 and answer
                                       not synced, one of them through the
                                       offer held while the stop was seen.
                                       3,327 checks. The first run of this
                                       test found kg_handover withdrawing an
                                       offered load, which is fixed.
``top_mp_flow``        pass    1,938   The E1 channel synced and its records
                                       showed the multipath set from 153 ms
                                       on: 49 of its 61 records, every one in
                                       track and none back in the standard
                                       set. All 39 valid records were in the
                                       set, the worst 0.0261 chip from the
                                       truth (0.67 of the code bound plus the
                                       double-delta envelope of 0.0015 chip,
                                       against 0.066 chip for VEMLE under the
                                       same ray), mean -0.0054 chip. The
                                       handover from it was done (HO_STATUS
                                       80000600) and the E5a channel gave 23
                                       valid records, the worst 0.0145 chip
                                       (0.26 of its bound). 14,734 testbench
                                       and 959 checker checks.
``top_code_commit``    pass    1,778   The channel coasted at the fade and was
                                       in reacquisition 25 ms after it, with its
                                       job queued behind host job 1 (status
                                       word 02010302). The commit of code slot
                                       7 reached the active configuration 3.8
                                       ms later with the job still queued. The
                                       job's result (id 42h) was 0.23 half chip
                                       from A's code phase (232 from B's) and
                                       0.6 Hz from its Doppler, and the load
                                       started generation 2 on slot 9's code:
                                       10 valid records within 0.37 of the code
                                       bound of A's truth. 9,844 testbench and
                                       97 checker checks.
``top_acq_refuse``     pass    90-110  The tenth submit is refused in
                                       ``ACQ_STATUS`` with eight jobs queued
                                       behind job 1, ``STATUS`` bit 19 is
                                       raised and its counter reads 1, and the
                                       nine results come back in submit order.
``top_acq_queue``      pass    517     The queue is full at tick 1,440,000, both
                                       channels reach reacquisition by about
                                       102 ms with eight jobs still queued, and
                                       the channel's reacquisition job waits
                                       behind them. The results come back as
                                       jobs 1 to 9 and then 0x42, the channel's
                                       job, not detected, with the load-dropped
                                       event. 945 testbench checks, and the
                                       checker's three checks pass.
====================== ======= ======= ===========================================

``make test-top_wrap_still`` was also run on a copy of the tree with a
deliberate test bug, an E1 code reader whose preparation beyond the code
waits for the wrap of an active running position still beyond the code,
built in a folder of its own. There the second starts of channels 1, 2, 6 and 7, all beyond the code,
never applied. Their state words still read 0x00018000 sixty ticks after
the apply tick and at the end of the run near tick 41,300, every snapshot
up to tick 35,000 showed generation 1 at the first start's chip, and none of
them sent a prompt. No late command was counted, so the late-command
counter alone would not have shown the fault. Channel 5, started again
inside the code, gave the same snapshots and prompts as on the design. The testbench reported 8 errors and the checker 116.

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

With the AGC in the loop (``make test-top_cw_agc`` and cases of ``make
test-top_cw_agc_sweep``, about 500 CPU seconds per case, run case by case
through their ``cw-agc-<scenario>`` targets and compared by the same
``cw_tones.py compare`` command, two at a time), against the clean run's
50.55 dB-Hz at target 205/4096:

=========================================== ======== =========== ==========
Case                                        Gain     C/N0 dB-Hz  Loss dB
=========================================== ======== =========== ==========
clean, target 205                           50       50.55       0
tone at 2.7183 MHz, 40 dB, target 205       11, 12   32.14       18.41
tone at 2.7183 MHz, 40 dB, target 100       11, 12   32.14       18.41
two tones, 40 dB each, target 205           6, 7     28.42       22.13
tone at 2.7183 MHz, 20 dB, target 205       31, 32   48.94       1.61
tone at 2.7183 MHz, 15 dB, target 205       36       50.27       0.29
=========================================== ======== =========== ==========

The AGC settles where the generator's calculation puts it (word 50 for the
clean run, 11.4 for one tone, 6.7 for two), one step per window from word
32, so within 26 windows (2.2 ms) after reset.
With a tone 40 dB over the noise the full-scale fraction is set by the
tone's peak alone, so it jumps across one gain step of 1 dB, from 4 to
about 520 codes in 4,096 (the AGC's window count read back), and the gain
word alternates between 11 and 12 from one window to the next. Every target
between those two counts (with its dead band) therefore gives the same gain
sequence and the same samples, which is why targets 100 and 205 give the
same C/N0 to the last bit. A target above about 520/4096 moves the tone
into clipping and a target below 4/4096 below the top decision level, and
both are expected to be worse, so the default target stays 205/4096. The
clean runs at other targets, the targets 50, 410 and 820 and the tone at 17
and 30 dB are in the sweep target but were not run for lack of time. The
one-tone loss is 4.5 dB above the emulated run's 13.9 dB, whose tone sat at
6.5 steps, exactly at the top decision level, while here it alternates
between about 6.3 and 7.1 steps. The notch output power in the window was
0.156 step², again at the ADC's quantization floor. Two tones lose 22.1 dB,
less than the emulated 29.0 dB. The ADC stays the limit of the CW case.

With the AGC in the loop the 1 dB limit holds for a tone 15 dB over the
noise (0.29 dB) and not at 20 dB (1.61 dB). The 15 dB run itself fails the
testbench's notch event check: its notch removed 14.5 dB of the input power
(40.6 to 1.43 step² in the window), just short of the 15.05 dB that depth 5
asks for, so no convergence event was raised. Its C/N0 is from the same
records as every other case.

Open items
~~~~~~~~~~

* The band limit of the generator applies to every scenario. Only
  ``top_smoke_small`` (173 checker checks, pass) has been run with it, on a
  tree with the new engine, kg_host and kg_lock but release 1.0's kg_coh and
  kg_disc, besides ``top_mp_flow`` and ``top_code_commit``. The other
  top-level tests have not been rerun since.
* ``top_mp_flow`` runs one ray, in phase and without fading, and only the
  double-delta mode. Narrow mode, a fading ray, and set changes and offset
  commits at T_I of 4 and 100 ms at the top level (design review finding 16)
  are not run here.
* kg_lock's verdict has no code-tracking condition. Before the E5a code
  rate of a handover followed the carrier, ``top_e2e_short`` held the
  active-loaded E5a channel 0.18 chip off the truth with a valid last record.
* ``top_slip_validity`` needs 905 ms of signal. A run of the 790 ms version
  (1,756 CPU-s of simulation) passed its testbench with one slip counted in
  the channel register and all 11 covered records invalid, but its checker
  looked for a raised slip count in the records of the 215 ms after the
  step. Those records come from snapshots taken before the slipped window
  closed, and the first snapshot after it is released only two windows
  later, so the run now ends 330 ms after the step and the checker expects
  the new count from 100 ms after it. The longer run has not been made.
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
* The ``top_cw_sweep`` AGC is an emulation in the sample generator (the
  composite scaled to 6.5 steps RMS, the output gain picked from the
  expected residue). ``top_cw_agc`` closes the loop through kg_fe's AGC but
  still picks the notch output gain from the expected residue.
* The sweep was run case by case with the same steps as the make target
  (sample generation, simulation, checker, comparison), two at a time, and
  not through ``make test-top_cw_sweep`` itself. ``top_rings`` and
  ``top_prompt_burst`` were not rerun after the front-end latency grew to
  four ticks (``top_smoke_small`` was, and passes).
* Since kg_host offers a job from a register and kg_acq registers its
  queue-full event, ``tb_acq`` counts the event two clock edges after the
  refused offer, and ``tb_acqv`` looks for it in the cycle after.
  ``acq_unit``, ``acqv_aided``, ``acqv_map``, ``host_unit`` and
  ``top_acq_refuse`` pass on that design, and so does ``top_acq_queue``
  (outside CI).
* ``top_acq_refuse`` and ``top_acq_queue`` failed because a refused host
  submit set ``ACQ_STATUS`` bit 0 but not ``STATUS`` bit 19: kg_host offers
  a job only while the queue is ready, so kg_acq never saw a refused offer.
  kg_host now raises the queue-full event for a refused submit itself, as the
  kg_host section says. The result order of both runs was checked by running
  ``dv/scripts/top_check.py`` by hand.
* ``top_acq_cold`` searches four batches of 32 lanes (128 half chips, set by
  parameter word 2), not the whole code. ``top_acq_cold_full`` searches the
  whole code in 32 batches at 256 lanes, about 0.3 s of signal, at the small
  engine count only.
* Parameter word 1 of kg_acq was given as 183,072,768 for the nominal E1
  code rate, 1.2 ppm below 1.023 MHz over 24 MHz (183,072,981). The
  specification, the model and the tests now use 183,072,981.
* The job registers carry no band, so the specification defines no E5a job
  from the host, and no test submits one. ``top_acq_queue`` checks the case
  the specification does name, that an E5a channel in reacquisition raises
  no acquisition job.

Record audit
------------

``dv/scripts/record_audit.py`` is a second reading of the rings that a
top-level run leaves in its folder. We wrote it from the register map (DMA
records), the kg_meas section and the interface specification alone, without
the RTL and before reading ``top_check.py``, so that a misreading shared by
the design and the top-level checker has a chance to show. It rebuilds the
truth from the scenario name and seed through ``top_gen.py``.
``make audit-top_NAME`` runs it on ``build/top/top_NAME`` (``AUDIT_DIR``
names another folder) and fails on any disagreement. It simulates nothing, so
it is in neither ``make test`` nor ``make test-long``.

Checks
~~~~~~

====================== =========================================================
Group                  Check
====================== =========================================================
Sequence               both rings count up by one from record to record, with
                       no gap (no run here drops a record)
Epoch headers          kind 0, the announced number of channel records follows,
                       epoch number and receiver time step by one epoch (240,000
                       ticks) plus the dropped count, zero fields zero, PPS
                       stamp zero until a PPS is seen and before the snapshot
Channel records        time, epoch and PPS stamp equal to the header's, channels
                       ascending, band flag from the configuration, chip below
                       the code length, secondary index below its length,
                       unused code-phase bits and ``reserved`` zero, state and
                       T_I step in range
Flags of a valid       track, phase lock, secondary sync, and no coast,
record                 saturation, possible slip or unresolved flag
Possible slip          set exactly on the first record after one with the coast
                       flag
Verdict rules          a slip count that changes between two records leaves at
                       least one of them invalid. A record followed by a new
                       generation or by no record is invalid when its T_I is
                       10 ms or more, because its windows can no longer close.
                       Every record whose windows can include the generator's
                       phase step (previous snapshot before the step, snapshot
                       at most one T_I before it) is invalid
Slip count             after a phase step of more than 90 degrees, the first
                       record at least one T_I and one epoch later shows a
                       higher slip count (the 45-degree jump test of kg_lock).
                       If no such record was released, the check fails as not
                       observable
Valid record accuracy  see the limits below, against the truth at the
                       snapshot's tick
Continuity             between two valid records of one run with equal slip
                       counts, the accumulated carrier phase moves as the
                       truth's does, within 60 degrees, and the code position
                       with its period count within twice the code limit
Prompt records         kind 2, ``reserved`` zero, the four prompts sign-extended
                       from 24 bits, consecutive dumps of a run one code period
                       apart within one chip. Between two valid records of a
                       run, every dump lies on the truth's epoch end within the
                       code limit, carries the truth's secondary chip and the
                       records' generation, and its pilot I has the sign of
                       that chip
====================== =========================================================

The limits on a valid record come from the requirements:

========== =============================== =====================================
Quantity   Limit                           Source
========== =============================== =====================================
carrier    60 degrees                      the ATAN2 threshold that requirement
phase                                      2 applies to valid epochs
Doppler    60 degrees over one T_I         the same threshold (41.7 Hz at 4 ms,
                                           1.67 Hz at 100 ms)
code phase six sigma of the coherent       early-late spacing (0.5 chip E1, 1
           early-late DLL jitter (the      chip E5a) and code bandwidth (5 Hz,
           reference thesis, section       3.33 Hz at 60 ms) of requirement 1,
           3.6.3, unlimited bandwidth,     the generator's C/N0. 0.026 chip for
           BPSK form for both bands)       E1 and 0.037 chip for E5a at 48 dB-Hz
C/N0       1 dB                            requirement 4, with the generator's
                                           C/N0 in place of the clean run
========== =============================== =====================================

The DME tests run only the measurement ring, once for each blanking set-up
and each time from its own reset, and write one file per run
(``meas_on.txt`` for ``top_dme``, and ``meas_clean.txt``, ``meas_on.txt``
and ``meas_off.txt`` for ``top_dme_long``). The audit reads every file as a
run of its own, with the same truth, and makes no prompt checks. C/N0 is
checked on the clean run only, because the pulses change the signal's C/N0
and ``top_check.py`` already compares the blanked run with the clean one.

The verdict windows themselves are not in the records, so the three-window
rule of kg_meas is checked only through the cases in the table. The
channel-state numbers are taken from the order of the state table in the
kg_lock section, because the register map names ``kg_chan_state_e`` without
its values.

Results
~~~~~~~

The runs of ``top_e2e`` and ``top_slip_validity`` below were made before the
handover code-rate fix (the design at commit 7dfe7e9) and audited from their
saved rings, and neither was repeated on the fixed design. ``top_side_peak``
and ``top_loop_latency`` were run again on the present design.

===================== ======= ================================================
Run                   Result  Disagreements
===================== ======= ================================================
``top_loop_latency``  pass    none in 4,235 checks. One epoch, no valid record,
                              so only the format, sequence and flag rules apply
``top_side_peak``     fail    6 in 1,963 checks, all C/N0 (case 2): 6 of the
                              12 valid records read 37.34 to 42.22 dB-Hz for
                              a 40 dB-Hz signal, 1.28 to 2.66 dB off, on both
                              sides. Code, carrier, Doppler and prompts agree
``top_e2e``           fail    18 in 7,229 checks: E5a channel 7 code phase and
                              E1 channel 2 C/N0 (cases 1 and 2)
``top_slip_validity`` fail    2 in 4,442 checks: one C/N0 (case 2) and the slip
                              count (case 3)
===================== ======= ================================================

Each disagreement falls into one of three cases:

1. Design. E5a channel 7 of ``top_e2e``, running when its handover load came,
   has four valid records (epochs 28 to 31) whose code phase is +0.065,
   +0.061, +0.067 and +0.072 chip from the truth, against the limit of
   0.037 chip. This is the fault family of the active-load known issue, and
   the handover code-rate fix addresses a cause of this kind. Whether it
   removes it needs a new ``top_e2e`` run. ``top_check.py`` passes these
   records because its code bound is 0.1 chip.
2. Specification. Fourteen of the 15 valid E1 records of ``top_e2e`` read
   49.10 to 50.27 dB-Hz and one record of ``top_slip_validity`` reads
   49.21 dB-Hz, against the generator's 48.00 dB-Hz. The valid E1 records
   of ``top_e2e`` (T_I 12 ms) average 49.55 dB-Hz and none reads low, while
   those of ``top_slip_validity`` average 48.30 dB-Hz and the four valid E5a
   records 47.86 dB-Hz, so the short E1 windows may carry a bias. The
   specification gives no accuracy for the record's C/N0, and
   ``top_check.py`` checks none for these scenarios.
3. Checker and scenario. ``top_check.py`` fails ``top_slip_validity``
   because the slip count stays at 0 after the phase step, and the audit
   fails the same count as not observable. The 100 ms window that holds the
   step (tick 13,795,624) has not closed by the last released record (tick
   15,361,985), because the carrier rate is the same in every record from
   epoch 55 to 64. Later records wait for windows that end after the run, so
   no record can show the count. The scenario would have to run to about
   860 ms of signal, some 70 ms more, to check it.

Not a disagreement, but listed as a weakness: the E1 channel's valid records
hold a carrier phase offset that decays slowly, +36.2 degrees at T_I 12 ms
down to +18.8 degrees at 100 ms in ``top_slip_validity`` and +17.8 to +2.7
degrees in ``top_e2e``. The pilot prompts show the same offset with their own
phase, so it is not an artefact of the truth. At 48 dB-Hz the thermal jitter
is about 2 degrees. The loop followed the 0.35-cycle step without a cycle
slip, and the nine records that the step covers are all invalid.

Mutants
-------

The mutants are deliberate test bugs. Each row of ``dv/mutants/table.csv``
is one changed line, applied to a copy of the tree under ``build/mutants``
and never to the product, and run against the test named in its row. The
lines were drawn with ``shuf`` by ``dv/scripts/mutants.py draw``, half from
control lines and half from datapath lines, and the fault is the first
operator of the script's fixed list that applies to the line. Rows 1 to 42
were drawn per unit. From row 43 on, every module gets at least three rows of
its own, drawn from its file alone and run against the unit test that builds
it. Rows 184 to 188 come from kg_top and kg_rst_sync, which only the
top-level build contains, and name ``top_smoke_small``. kg_rst_sync has just
two lines that an operator of the list applies to, so it has two rows.
Rows 198 to 240 were drawn from the lines that the multipath correlators
added or changed since release 1.0 (the draw takes ``FILE@COMMIT`` and keeps
to the lines that ``git diff`` shows), three or four per changed module. A
module whose new lines hold fewer candidates gets all of them: kg_handover
two, and kg_meas and kg_corr_cmd none, because no operator of the list
applies to the four new lines of kg_meas and kg_corr_cmd did not change.
Rows 241 to 244 were drawn from the lines of kg_code_e1_reader that its
running wrap pair added or changed. Those lines hold only two control
candidates, so the draw took both of them and two data lines. A
row leaves the table only when it no longer builds or its line is gone, and
later draws only add rows. A failing test is a kill, while a build error or a
wall-clock time-out is reported as such and is not a kill.

``make mutants`` runs the rows listed in ``dv/mutants/ci.txt``, at least one
per unit but kg_top, each on the cheapest test that catches it, and is the
stage that ``.ci/run`` calls. ``make mutants-all`` runs every row and is run
outside CI. The list holds 40 rows. kg_loop (row 26) and kg_rst_sync (row 187) joined it, and row 18 (kg_fe_agc under ``fe_unit``, about 70 CPU
seconds) left it to make room for the top-level build of row 187. kg_top has
no CI row, because each of its rows survives ``top_smoke_small`` and would
need a second top-level build. With ``MUTANT_JOBS=1`` all 40 rows were
killed in 277 CPU seconds (37 rows in 285 s of wall time, then rows 85, 89
and 91). The compiler cache then already held the objects of row 187, which
took 20 CPU seconds. Its first run, with the cache warm from the other
top-level builds only, took 263, so a CI run is estimated at about 520 CPU
seconds (8.7 CPU-minutes).

Other changes to the RTL move the lines. ``mutants.py relocate`` moves each
row's line number to the line that now holds its exact old text, the nearest
one to the old number when the text occurs more than once, and prints every
row whose text is gone. It is run after every merge that touches a mutated
file.

The draw skips code that no simulation builds, such as the SRAM macro
hookup under ``KG_SRAM_MACROS``. Rows 46, 48, 49 and 51 were drawn before
that rule and fall on those lines. ``make test-ram_macro`` builds them: it
compiles both RAM wrappers with ``KG_SRAM_MACROS`` against the PDK's
behavioural macro models (``FUNCTIONAL``), at every mapped size, one
unmapped size of each wrapper over 4,096 bits and one small single-port size,
and checks 20,000 random accesses per instance against a plain array. It needs the PDK,
so it runs in ``make test-long``.

Survivors and their disposition (``dv/mutants/survivors.csv``):

===== ======================= =================================================
Row   Disposition             Reason
===== ======================= =================================================
1     proven equivalent       Changing ``>`` to ``>=`` in kg_coh's half-prompt
                              clamp only matters when the value equals the
                              clamp, which is unchanged. ``make mutants`` runs
                              the proof in ``dv/scripts/mutant_equiv.sh``
                              (Yosys ``equiv_simple`` and ``equiv_induct``, RAM
                              wrapper as a black box).
17    proven equivalent       The reset value of ``rsp_err`` in kg_host_cmd is
                              overwritten on the first clock after reset and is
                              read only with ``rsp_valid``. The proof runs at
                              kg_host with the register, channel, window and
                              ring blocks as black boxes and leaves
                              ``rsp_err`` and the merged ``bus_rsp_err``
                              unpaired, so that the AXI4-Lite slave's
                              ``b_err`` and ``r_err`` flops and every output
                              must match. With ``!mapped`` made ``mapped``
                              instead, the same proof fails on those two flops.
46,   killed by a new test    The flop warning of the RAM wrappers, built only
49                            with ``KG_SRAM_MACROS``, made true for every size.
                              ``ram_macro`` builds both wrappers on the PDK's
                              behavioural macro models and requires the
                              warning for exactly the two unmapped sizes over
                              4,096 bits in its build log.
48,   proven equivalent       A BIST pin of a macro instance tied the other
51                            way (``B_BIST_CLK``, ``A_BIST_REN``). The
                              models select the BIST pins only while
                              ``BIST_EN`` is high, and it is tied low. The
                              proof reads the PDK's models.
54    killed by a new test    The measurement ring drops a record that meets
                              a full FIFO instead of holding
                              ``meas_rec_ready`` low. The 40-record ring of
                              ``host_unit`` never holds more than 39 records
                              (312 beats) in its 512-beat FIFO, so the case
                              never came up. ``host_unit`` now offers 70
                              records to a 100-record ring while the memory
                              holds AW and W low, and requires the ring to
                              stop after 64, count no drop and deliver all 70
                              once the memory lets go.
59    killed by a new test    ``host_unit`` now also reads and writes words 6
                              and 7 of the shadow and active channel blocks,
                              which answer SLVERR.
77    proven equivalent       A reset loop of kg_meas_valid that runs one
                              index past the last channel writes nothing
                              (proof 55 s).
86    killed by a new test    ``code_slot`` now rewrites the secondary RAM and
                              loads every slot again with its configuration
                              unchanged, so the preparation alone must fetch
                              the new words.
90    proven equivalent       A loop of kg_code_seek that runs one LFSR past
                              the last writes nothing.
95    killed by a new test    ``||`` for ``&&`` in the window lookup counts a
                              running entry that holds its pilot word but not
                              yet its data word. The directed part of
                              ``code_slot`` floods both arbiters while its
                              positions enter new words, so a window waits
                              for a refill, and the row gives four wrong data
                              chips there.
114   proven equivalent       kg_coh_sync's ``busy`` feeds only an assertion
                              of kg_coh.
161   killed by a new test    ``fe_unit`` now reads the start words of the
                              disabled notches and unmapped window words,
                              which read zero.
175   proven equivalent       A histogram clear loop one bin past the last.
178   proven equivalent       ``>`` to ``>=`` in a shift of kg_lock_cond
                              that gives 0 either way at the bound.
195   proven equivalent       ``<`` to ``<=`` at the lower saturation bound
                              of kg_lock_fll's frequency, where both branches
                              give -32,767.
137   proven equivalent       The reset value of ``rsp_from_map`` in kg_acq.
                              In reset the read data is zero either way, and
                              the flop is loaded on the first clock after it.
                              The proof keeps the kg_acq submodules as black
                              boxes and leaves the flop itself unpaired.
138   killed by a new test    A dump-tree valid that leaves reset set.
                              ``acq_array`` checks every record of the lane
                              array against a lane model, so the record that
                              no lane dumped fails it.
140   proven equivalent,      The OR tree of kg_acq_array reads one group past
      with a caveat           the last. Verilator reads the missing element as
                              zero and the synthesis front end wraps the index
                              to group 0, whose second OR changes nothing, so
                              the proof (lanes as black boxes) passes. Under
                              the language standard the read returns X, which
                              only a four-state simulator would show, and none
                              here builds the unit (Icarus cannot read
                              ``kg_pkg``).
143   killed by a new test    The lane subtracts the Q term, which negates
                              every Q sum. The power squares it, so the map
                              and ``acqv_map`` cannot see it, but the signed
                              sums of ``acq_array`` can.
147,  killed by a new test    The remainder unit's compare and input width.
149                           ``acq_mod`` checks 20,608 remainders at kg_acq's
                              size, among them exact multiples of the code
                              period and ticks in the upper half of the range.
155   proven equivalent       ``||`` for ``&&`` in the acquisition queue's
                              room. The two differ only while the FIFO does
                              not accept, in reset and the cycle after it,
                              when the queue's ports are closed anyway.
184   killed by a new test    kg_top raises the handover-reject event on a
                              completed handover instead of a refused one.
                              ``top_ho_reject`` requires the event after
                              three refusals.
185   killed by a new test    kg_top passes the host command port's ready, not
                              its handshake, to kg_handover's snoop, so the
                              snoop sees each host command from the edge it is
                              offered, a cycle or more before it is taken.
                              ``top_ho_snoop`` offers a timed stop of the
                              source one edge before ``time_now`` reaches n1,
                              which the bus takes at n1. The unmutated design
                              leaves the handover done, and the mutant stops
                              the target and answers not synced. The kill was
                              run with ``run_one`` of ``mutants.py`` and the
                              row's test set to ``top_ho_snoop`` (893 s wall,
                              608 CPU seconds on a loaded machine), not by a
                              full ``mutants.py run 185``, which first runs
                              ``top_smoke_small`` as well.
186   proven equivalent       The loop of kg_top that gathers the code-RAM
                              read addresses runs one reader past the last.
                              That element is written again by the next
                              statement. The proof keeps every unit but
                              kg_host as a black box (kg_host has type
                              parameters, which a black box cannot take).
101   killed by a new test    The flop feeds only ``a_src_stable`` of
                              kg_corr_cmd, which checks that a command source
                              holds its request, and the equivalence flow
                              cannot read the mutant, whose reset no longer
                              matches its edge. ``corr_cmd_hold`` drives the
                              router with sources that break the rule about
                              once in 40 waits, by dropping the request or
                              changing the command, and requires exactly one
                              failure of ``a_src_stable`` per break and no
                              other error (3,648 breaks in 40,000 cycles, 6
                              CPU seconds). The mutant fires none.
199   killed by a new test    ``>=`` for ``>`` at kg_coh's 32-bit clamp of the
                              sums raises ``sat`` for a sum exactly at the
                              bound. Legal dumps never reach the clamp, so
                              ``coh_unit`` now writes the sum words of a
                              running window into both RAM banks and its
                              model and sends a dump that lands exactly on
                              2^31 - 1 and one that lands one past it.
203   proven equivalent       ``>=`` for ``>`` at kg_disc's clamp of the
                              multipath code error, which gives the same
                              value at the bound.
205   waived                  kg_disc's gain product loop writes
                              ``part_q[4]``, one past the array. The language
                              standard and Verilator ignore the write, but
                              the synthesis front end wraps the index to
                              ``part_q[0]``, so the proof fails on that
                              element.
208   proven equivalent       The reset value of ``wait_fourth_q`` in kg_lock,
                              loaded from ``wait_third_q`` on every clock and
                              read only in ``StWait`` (flop left unpaired).
209   waived                  The reset value of ``dec_in_track_q`` in
                              kg_lock. It is read only while the channel's
                              multipath bit is set, and only a decision, which
                              writes the register, can set that bit. The
                              register holds between decisions, so the
                              induction fails with the flop unpaired.
211   killed by a new test    kg_lock_mag's stored averages held in reset, so
                              the prompt test sees only the window itself.
                              ``lock_unit`` now requires one window with NE
                              above the prompt to leave the verdict good.
217   proven equivalent       kg_lock_chan's reset loop runs one channel past
                              the last.
219   proven equivalent       ``>=`` for ``>`` at the engine's tap offset
                              clamp, which gives the same offset at the bound
                              (kg_nco and the code slots as black boxes).
235,  proven equivalent       Loops of kg_host_chan and kg_host_cmd that
238                           build a channel select one past the last
                              channel.
243   proven equivalent,      The clear loop of kg_code_e1_reader's running
      with a caveat           wrap pair runs one entry past the last. The
                              language standard ignores a write at an index
                              out of bounds, and the proof passes (it fails
                              when entry 0 is cleared instead). Verilator
                              wraps the index to entry 0, so the unit tests
                              fail on the row and the runner counts it as
                              killed. That failure comes from the simulator,
                              not from the design.
===== ======================= =================================================

Row 7, a redundant clear of ``hit`` in kg_acq_ctrl, left the table with its
line, because the decision is now formed from the kept cell's value and no
flag register is left to clear. Rows 31 to 34 were drawn from kg_acq_dwell
after its replica-rate logic was added, and row 33 lands on it.

Row 25, a condition on kg_loop's second aiding stage, left the table with its
line, because kg_loop now runs its gains and the aiding on one shared
multiplier and has no such stage.

Row 124, the restart mark of kg_lock_chan on a sync slew, left the table with
its line, because the mark is now written through a one-hot channel loop.
Row 123, the clear of that mark on acceptance, left it with its line too,
because the clear now also goes through the loop, a cycle later. Row 193
(the request-sent mark of kg_lock_chan) takes its place, and rows 194 to 197
were drawn from kg_lock_fll, the E5a block FLL. Rows 193, 194, 196 and 197
are killed by ``lock_unit``. Row 195 (``<`` to ``<=`` at the lower
saturation bound of the FLL's frequency) survives and is proven equivalent
(see the table above). The draw now matches its operator on the line as it stands,
because an operator at the start of a continued line (row 197) had matched
with the space before it and was then applied to the stripped text, which
left the line unchanged.

Row 80, the refill condition of kg_code_arb's candidate register, left the
table with its line, because the arbiter no longer has that register. Row
179, the reset branch of the group pointer (``if (!rst_n)`` made
``if (rst_n)``), takes its place as a control fault of the same unit and is
killed by ``code_mem``.

Rows 109 to 111 (kg_cordic) and 117 (kg_disc) left the table with their
lines when each CORDIC micro-rotation was split over two register stages and
the multiplier's schedule moved. Rows 183 and 180 to 182 replace them with the same
kinds of fault on the new lines: the rotation's direction, the reset of the
valid pipeline, the sign of y's high-half step and the FLL dot product. All
four are killed by ``disc_unit``, and row 183 takes row 109's place in
``dv/mutants/ci.txt``.

Rows 2 (a clear of kg_coh's saturation flag) and 4 (the E1 code error of
kg_disc) left the table with their lines when kg_coh's sums moved to two RAM
banks and kg_disc's code error to its registered stage. Rows 85 and 86 (the
ready and refresh conditions of kg_code_sec) left with theirs when the
secondary fetch took the latched code fields, and row 97 (the load mark of
kg_code_slot) when its line was realigned (row 229 now holds that line). In
``dv/mutants/ci.txt``, row 201 (kg_coh's map word) takes row 2's place and
row 230 (kg_code_sec's response guard) row 85's, both killed by their own
unit test.

Rows 222, 227 and 231 survived their unit tests at first, because neither
test drove the case that shows them. Row 222 subtracts the late-load flag in
kg_nco's late count, and ``corr_unit`` checked the late count of rates, slews
and tap-set commands but of no load. It now sends a load 20 ticks after its
apply tick and requires exactly one late-command event. Row 227 starts the E1
reader's preparation on E5a loads instead of E1 ones, and row 231 lets
kg_code_sec's idle fetcher start a read without a needed word and in the
cycle of a new preparation. ``code_slot`` now counts the secondary reads of
every preparation (each pilot word of its code slot at most once), starts
about one preparation in eight again within 64 cycles, half of them with
another code slot, and ends with every slot prepared as an E1 slot, the host
rewriting the code RAM words of the prepared code slots, and the same
preparation repeated at the same chip and loaded. All three rows are killed
by their own test (``mutants.py run 222 227 231``, two rows at a time, 34,
35 and 36 CPU seconds). Row 222 fails on the late load counted seven times, row 227 on the
old chips after the repeated preparation, and row 231 on secondary reads
without a preparation from the first cycles after reset.

Rows 12, 28 and 29 first named a test that does not build the mutated module
(kg_timebase in ``meas_unit``, kg_handover in ``lock_unit``). Those rows now
name ``fe_unit`` and ``handover_unit``, which build and exercise it.

The runner compiles each copy through the tree's compiler cache (see Suite
and CI time below), so a copy recompiles only the generated files that its
changed line reaches. Rows run ``MUTANT_JOBS`` at a time, one per core by
default, and the longest tests of the last suite run start first. The other
rows of a test start only once its first row has ended, so that the objects
its build added to the cache serve them. The builds that compile all their
code at ``-O0`` (``VL_SHORT_FLAGS``) used to make their fast and slow
precompiled headers with one compiler command, so ccache kept one entry for
two different headers, and the first ``host_unit`` row of a run compiled 13
of its 40 files. Those builds now copy one header to the other (see Suite
and CI time), and in the latest ``.ci/run`` every ``host_unit`` row took 36
to 38 of its 39 compiles from the cache. Each result line also gives the CPU seconds of the
row's simulations and how many of its compiles the cache served, from
ccache's statistics log in the copy. A run stopped by an assertion prints no
simulation report and so no simulation time. In a run of ``make mutants``
(two rows at a time, normal environment) 30 of the 40 rows stopped at an
assertion, and the other 10 spent 46 of the stage's 820 CPU seconds
simulating, so stopping a testbench at its first error would save little.
The rest goes to Verilator, the few files that a changed line reaches and
linking. The kg_corr and kg_nco rows 104, 189 and 191 recompile large
generated files at ``-O1`` and take 33 to 56 CPU seconds each. Row 187
compiles one of its 66 files, and most of its 88 CPU seconds are
Verilator's own run on the whole top level (about 60 in a top-level build).

ccache keys on the locale variables (``LANG`` and the ``LC_`` variables).
Python started without a locale, as under ``env -i`` in CI, sets
``LC_CTYPE`` in its own environment, and the copies inherited it, so every
compile in a copy missed the objects of ``make test``. In such a run the
first row of each test found none of its files in the cache (rows 13, 15
and 21 with 13, 40 and 21 files). The runner now passes ``LC_CTYPE`` on only
when it was itself started with it. The equivalence proofs run in the same
pool. ``mutant_equiv.sh`` merges the
cells that gold and gate share (Yosys ``equiv_struct``) before it proves,
which cut the proof of row 1 from about 150 to 55 CPU seconds. Every
``$equiv`` cell, those added by the merge included, must still be proven, and
the proof of a killed row (row 88) still fails. Each result line gives
the row's wall and CPU seconds. Once a row has run, only its log and times
stay in its copy, because the copies of a full run with their top-level
builds filled the disk (23 GB).

After ``equiv_struct``, ``opt_merge -share_all`` joins the cells that gold
and gate still hold twice with the same inputs, such as the bits of an array
that feed themselves back, so that only the cells the mutant reaches go to
the SAT solver. The proof of row 77 dropped from about 6 CPU-minutes to 55 s
and that of row 175 from 105 s to 1 s. A proof can also keep submodules as
black boxes (``bb:FILE`` reads only the module header), leave a net of gold
and gate unpaired (``nomatch:NAME``, for a reset value or a tied pin that no
output sees), and read the PDK's SRAM models (``pdk:PATH`` under
``PDK_ROOT``). The front end reads a model marked ``celldefine`` as a black
box, so the marks are removed from the copy it reads, together with the
two-port model's real-valued time stamps, which nothing reads. The proofs of
the killed rows 136 and 156 and of the top-level rows 184 and 185 fail under
the same options, and so do the BIST enable pins tied high on both models.

After the merges of the multipath correlators (kg_coh, kg_disc, kg_lock,
kg_lock_mag, kg_meas, the engine, the code slots and the host), 96 rows ran
with ``mutants.py run`` (``MUTANT_JOBS=2``, one compile job per row, no
compiler cache, 4,905 CPU seconds in the test runs): the 43 new rows 198 to
240 and 53 older rows on the changed files, among them every moved row of
``ci.txt`` (28, 52, 58, 70, 87, 96, 189 and 191). The 53 older rows ended
with 50 killed by their own test and rows 1, 17 and 178 proven equivalent.
Row 1's proof failed at first, because the RAM black box of
``mutant_equiv.sh`` lacked kg_ram_sp's new ``OutReg`` parameter, and passes
since the box takes it. Of the new rows, 30 were killed by their own test,
and 13 survived it:

* rows 199 and 211 are killed by the new cases of ``coh_unit`` and
  ``lock_unit`` (``mutants.py run 199 211``, 77 CPU seconds);
* rows 203, 208, 217, 219, 235 and 238 are proven equivalent by
  ``mutant_equiv.sh``, run on its own with the options that
  ``survivors.csv`` gives (3 to 41 CPU seconds each);
* rows 205 and 209 are waived, the two waivers the table allows, because
  their proofs fail for the reasons in the table above;
* rows 222, 227 and 231 are killed by the new cases of ``corr_unit`` and
  ``code_slot`` described above (``mutants.py run 222 227 231``).

The older rows on the files that the multipath merges did not change, the
kg_top rows 184 to 186 and the other rows of the acquisition and front-end
files were not run again on this design. The RAM output registers of
kg_code_mem, kg_acq_map, kg_meas_snap and kg_loop had not landed when these
runs were made.

The latest run of ``make mutants-all`` (``MUTANT_JOBS=2``, one compile job
per row, on a machine loaded about four times over) covered rows 1 to 183,
171 rows, in 99 minutes of wall time and 8,787 CPU seconds in the test runs,
proofs not counted. Every row ended killed or proven equivalent:

* 152 killed by their own test, the slowest being row 12 (kg_timebase under
  ``fe_unit``, 343 CPU seconds);
* 6 killed by the test that ``survivors.csv`` names (rows 46 and 49 by
  ``ram_macro``, 138 and 143 by ``acq_array``, 147 and 149 by ``acq_mod``);
* 12 proven equivalent by ``mutant_equiv.sh`` (rows 1, 17, 48, 51, 77, 90,
  114, 137, 140, 155, 175 and 178);
* row 101 killed by the new ``corr_cmd_hold``.

Rows 17 and 101 were still waived when the run started, so both were run
again with their new dispositions (``mutants.py run 17 101``, 51 CPU seconds
with the proof): row 17 survives ``host_unit`` and is proven equivalent, and
row 101 survives ``corr_unit`` and is killed by ``corr_cmd_hold``.

Rows 189 to 192 ran on their own afterwards with ``mutants.py run 189 190
191 192``: all four killed by ``corr_unit`` (193 CPU seconds). Rows 184 to
188 were stopped before their end in that run, and were then run on the
merged design with ``mutants.py run 184 185 186 187 188`` (2,225 CPU seconds
with the proof): 184 and 185 killed by ``top_ho_reject`` and
``top_ho_snoop``, 186 proven equivalent, 187 and 188 killed by
``top_smoke_small``. After the merge of the notch square split, the E5a
block FLL and the registered probe channel of kg_handover, the rows on those
files were run again: the 21 kg_lock rows (19 killed by ``lock_unit``, 178
and 195 proven equivalent), rows 39 to 42 of kg_fe_notch and rows 28, 29 and
118 to 120 of kg_handover (all killed by their own test).

On the design before that, rows 43 to 178 were run again (135 rows, 3,859
CPU seconds with the proofs): 117 killed by their own test, 6 by the new
tests, 10 proven equivalent and row 101 waived. Row 54 (kg_host under
``host_unit``), killed in its first run, survived. No case of the test filled
the FIFO, so what made that first run fail is not known. With the full-FIFO
case added (see the table above), ``python3 dv/scripts/mutants.py run 54``
kills it in 42 CPU seconds.

Rows 43 to 112 ran on a loaded machine, two at a time: 60 of 70 killed, 2,101
CPU seconds in all, from 1 s (kg_ram_dp rows under ``fifo_unit``) to 156 s
(row 106 under ``corr_unit``). Rows 113 to 175 cover kg_coh_sync, the
host-command guard of kg_handover (drawn from its lines alone), the kg_lock
submodules, every kg_acq module and the kg_fe submodules. They were drawn
while those files were still changing, so ``relocate`` must be run on them
after the merge. Their first run killed 21 of 22 tracking rows (340 CPU
seconds), 13 of 15 front-end rows (1,316 CPU seconds) and 19 of 26
acquisition rows (996 CPU seconds). Rows 176 to 178 cover kg_lock_cond,
which arrived with the last merge: two killed by ``lock_unit`` and one
proven equivalent. ``mutant_equiv.sh`` maps ROM tables to cells
(``memory_map``) before it proves, because Yosys cannot reason about a
table kept as a memory.

Rows 184 to 188 rebuild the small top level in their copy, through the
compiler cache, and ran two at a time on a loaded machine: 197 to 319 s of
wall time and 263 to 367 CPU seconds each, 1,630 in all. Row 187 (the
synchronizer's reset inverted) was killed by an assertion of kg_fe_agc and
row 188 (a synchronizer that never releases) by the testbench's cycle
watchdog. Rows 184 to 186 survive ``top_smoke_small``, which sends no
handover request. Row 186 is proven equivalent and row 185 is killed by
``top_ho_snoop`` (see the table above). ``top_ho_reject`` (in
``dv/tests/mk/top_events.mk``) is the test for row 184: on the small build it
sends three handover requests between unconfigured channels, which
kg_handover refuses, and requires the handover-reject event (``STATUS`` bit
12) and its counter after each. Its run takes a fraction of a CPU second once
the small build exists.

New unit tests for the acquisition survivors are in
``dv/tests/mk/parts.mk`` and run in ``make test``. ``acq_mod`` runs the
remainder unit at kg_acq_ctrl's size over 20,608 ticks (edges of the range,
200 multiples of the code period with their neighbours, random ticks and a
reset in mid-division) and checks each remainder and the 17-cycle latency.
``acq_array`` drives the 32-lane array with eight dwells of one to four
restarts, random replica shifts and gaps and a reset between dwells, and
checks all 9,216 records (lane, slot, round flags and the signed I and Q
sums) against a lane model in the testbench. With a warm compiler cache each
takes about 3 CPU seconds, and the first build of ``acq_array`` about 15.

A survivor of its unit test may name another test of the suite in
``survivors.csv`` (disposition ``test``). The runner then runs that test on
the same mutant, and a kill there counts.

Proofs
------

``make formal`` runs the SymbiYosys proofs in ``dv/formal`` through
``dv/scripts/formal.sh`` and fails unless every one ends proven. A proof
that fails, cannot run, times out (30 minutes) or ends undecided counts as
failed, and so does an induction that does not close. Each harness drives
every input freely apart from the stated assumptions, starts in reset and
may reset again at any cycle. Yosys does not read SVA implications, so the
module is read without its own assertions, at the harness's sizes, and the
harness's properties are each one expression.

Two kinds of engine are used, and every result but one is unbounded. ABC's
PDR proves a property for every reachable state or gives a counterexample.
For kg_nco, the DMA ring's single run and the command router we use
k-induction (``smtbmc`` with Bitwuzla, depth 8, 12 and 4). Its base case
checks the first k cycles from reset, and its induction step shows that any
k cycles in which every property holds are followed by a cycle in which they
hold too. ``formal.sh`` also accepts a bounded proof (``mode bmc``), for
which it reports the depth, and a cover task (``mode cover``), which passes
when every cover point is reached within its depth. The DMA ring's error
and restart proof is the bounded one. ``make formal PROOFS="FILE:TASK ..."``
runs a subset. The times in the table are wall times of the last ``make
formal``, which passed all six proofs in 495 s on a loaded machine (239 CPU
seconds), except those of the router and of the ring's tasks, which come
from runs of each task alone on a heavily loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 18 14 42 26

   * - Proof
     - Result
     - Properties
     - Leaves out
   * - kg_fifo (depth 4, 4 bits)
     - proven, unbounded
     - words leave in order and unchanged (shadow queue), ``count`` equals
       the words held, no push when full and ready whenever there is room
       (after the first cycle out of reset), no pop when empty, a held word
       reaches the output within 3 cycles
     - depths other than 4, the SRAM macro model
   * - kg_host_axil
     - proven, unbounded
     - nothing accepted or answered in reset, B and R held with their
       payload until taken, one write and one read at a time, one bus
       request per access with the access's address, data and strobes, B
       and R carry the bus answer (OKAY or SLVERR), an idle channel takes a
       request within one cycle, a whole access is answered within 16
       cycles
     - the register blocks behind the bus, replaced by a responder that
       answers each request once, 1 to 5 cycles later
   * - kg_host_ring, one run (4-beat records, FIFO of 8 beats, batches
       of 4)
     - proven, unbounded (k-induction, depth 12, 182 s)
     - the first write is a head word of 0, data bursts in index order at
       the record's address with whole records, no burst over a record the
       host has not read (the tail moving only over published records), the
       head written only once every data burst before it is answered, and
       covering exactly those records, no record dropped
     - errors and restarts (the enable is held and every response is
       OKAY), rings of 2 to 5 records, record contents (fixed at zero), a
       master that takes beats of granted bursts only
   * - kg_host_ring, errors and restarts (same sizes)
     - no failure to depth 15, bounded (BMC, 421 s)
     - the properties of the single run except the last, each across any
       number of error responses (OKAY, SLVERR or DECERR on any write) and
       enable pulses, with the harness's ring starting over at index 0, head
       and tail 0 at each restart. Also: the halt bit is set from the cycle
       after the first error response, with that response in ``err_resp``
       and running low, no head write after it, at most the one data burst
       already planned is still issued, records arriving while halted are
       dropped and counted, the head only covers records answered OKAY
       before the first error, drops only while not running, a restart only
       with every write of the run before it answered and no request
       pending, running rising only with a restart, and once the enable is
       clear and busy has read clear no write is issued until the restart
     - as for the single run, and the sequence numbers
   * - kg_corr_cmd, four channels (five sources)
     - proven, unbounded (k-induction, depth 4, 29 s)
     - a ready only to a source that waited in the cycle before, at most one
       a cycle, to the first waiting source after the one served last, and
       whenever the bus is free (a model of the grant rule), a taken command
       in the bus register in the next cycle and unchanged, held there until
       its slot lands it or it is dropped, nothing else on the bus (commands
       taken less commands landed or dropped is ``bus_valid``), one ``drop``
       pulse for each command to a channel beyond the configuration, and a
       source waiting at most 19 cycles from its valid to its ready
     - the engines, replaced by a bus that lands a command within its tick
       of four cycles and only while it is offered, sources that hold valid
       and command until ready (assumed), other channel counts
   * - kg_code_arb, 10 and 17 requesters (groups of 8)
     - proven, unbounded (PDR, 111 and 1,332 s)
     - grants only to requesters, at most one per cycle, ``grant_id`` names
       the grant, no grant in reset, a request raised in cycle t is granted
       by t + 8G (the kg_code bound)
     - other sizes, the RAM and host behind the arbiter
   * - kg_nco with one slot, either band, fixed secondary length, the code
       fields of every start and load equal to the run's, no tap-set command
     - proven, unbounded (k-induction, depth 8, 34 s with a synthesis run beside it)
     - landing in c2 and c3 (loads in c3 only), ``prep_valid`` three cycles
       later with the load's secondary index and its chip index as the chip
       modulo *L* and the whole lengths above it, a load due before its
       preparation staying due until it is taken, ``active`` and
       ``gen`` as the command rules give, one stale-drop event for each
       stale or unknown command when it lands or at its tick, one late event
       for each late apply, the used state complete in c4 (``u_ready``). A
       stop wins its tick, a load discards a rate or slew of its tick and
       gives exactly its own state, a command with a stale generation never
       applies, and the used phases follow the phase rule below, for any
       loaded chip and secondary index. The code slot gets a load, or a
       step for an advance carry or a slew forward and a step back for a
       slew back (both for a carry with a slew back), in c3, and
       ``epoch_end`` follows the advance that wraps the chip index
     - ``u_first`` and ``u_noise``, the four-slot multiplex of the shared
       datapath (left to the engine tests), the command router and its sources,
       secondary slews of three secondary lengths or more, an advance carry
       and a slew forward in one tick (over the specification's one-chip
       limit), a
       configuration that changes during the run, tap-set commands (left
       to the engine tests and the assertions of kg_nco_tapset)

The arbiter meets 8G because its top round robin takes each group's winner
in the same cycle, with no register between the two levels. With a candidate
register per group the worst wait is 8G + 1. Shorter grants from this arbiter
once made ``code_slot`` fail, but the fault was the E1 reader's. After a code
slot change it raised ``window_ok`` on the first word of the new pair and
lowered it again when K+1 reached the second word before its reads were
done, so any change of grant timing could show it. ``code_mem_random`` and
``code_slot_random`` run the two code tests with a testbench arbiter that
draws each grant latency at random from 1 to 8G (see the kg_code section,
Verification). On the reader before the fix, ``code_slot_random`` failed
with 53 errors (seed 1, each printed one an empty window at a word
boundary), and ``code_slot`` with 47 on the arbiter with candidate
registers. The arbiter's times in the table come from its proof alone
(``dv/scripts/formal.sh kg_code_arb``, the script of ``make formal``), run
on a loaded machine.

The kg_nco harness holds shadow pending registers, written by the landing
rules of the interface specification (Commands) and the meeting rules of the
kg_corr section, decides each sample's outcome from them and checks the used
state in c4 against it. The phase rule is the interface specification's NCO
update, stated from one processed sample to the next. For a sample *n* that
is not a load, the used 64-bit carrier phase is the used phase of the
previous processed sample plus that sample's sign-extended carrier rate (if
the slot was active for it), plus the carrier slew that applies at *n*. The
used rates are the previous ones, or those of a rate that applies at *n*.
The code fraction is the previous fraction plus the previous code rate, and
its carry moves the chip index, with the epoch end, secondary index and
period count of the specification. A code slew that applies at *n* is then
added to the fraction, and a carry or borrow moves the chip index one step,
across the epoch boundary with the secondary index and period count, before
the secondary slew is added modulo the secondary length (the kg_corr
section, Slews). So across a rate written for tick *m*, the
phase at *m* is the old phase plus the old rate, and from *m* + 1 on it grows
by the new rate. Between two processed samples the harness lets up to 15
ticks pass without a sample.

The harness builds kg_nco with one slot (``Slots`` of 1), so the shared
datapath serves that slot in phase 0 of every tick. kg_nco now latches the
code fields of each start and load, so the harness keeps its band and
secondary-length inputs and assumes that every start and load carries them
in ``cmd.code`` and that no tap-set command arrives. The induction needs
five helper invariants on kg_nco's own registers: the stage strobes follow
the harness's sample strobe, the pending registers equal the shadow ones,
the load readiness matches, the advanced state equals the last used state
advanced, with the rates of the used state unchanged until it is rewritten,
and no tap-set command is armed while the slot's code fields equal the run's
(or have zero length before anything was active) and the load register's
code equals them while a load applies. They are proven like every other property, so
they add nothing that has to be trusted. To name those registers, the proof
reads kg_nco and the harness in one read, which leaves out every SVA.
The harness therefore gives each property as a wire (``p_`` for properties,
``h_`` for helper invariants, ``q_`` for assumptions), and
``dv/formal/kg_nco.sby`` adds the wires as assertions, enabled while
``rst_n`` is high, and as assumptions. A failing property shows in the
counterexample as the wire that is low. The checks were seen to fail on four
deliberately broken copies of kg_nco, one in which a load beats a stop of its
tick (a counterexample in the base case), one whose advance adds one more
unit, one whose code slew never borrows and one that forms the secondary
increment in seven bits, so that a loaded index of 127 returns to 0 without
the period increment (the induction fails in the last three).

The DMA ring proof is built the same way. Its helper invariants say that the
ring is idle until the restart after reset is applied, that the first head
write is the next request while it is due, that the write, answer and head
indices equal the harness's, that the records from the tail to the last
accepted one never fill the ring, that the master's queue of writes follows
on from the last answered record without crossing the wrap, and that the
planner's sizes and the pending request match the queued records. A copy of
kg_host_ring without the ring-full test fails in the base case, and a copy
that writes the head with data in flight fails the induction.

For errors and restarts the enable and every response are left free, and the
single run's helper invariants no longer hold (the indices stand still while
the ring is halted, and writes of the old run are still in the master's
queue during a restart). The harness keeps its own error state: the first
error response sets it, OKAY answers after it no longer move the answered
index, and the restart (``restart_apply``) clears it and sets the harness's
indices, head and tail to 0. The master pops the beats of drop requests as
the DMA engine does. This proof is bounded. ABC's PDR ran for 25 minutes
without a result, and k-induction would need the helper invariants restated
for halts and restarts, which has not been done. Bounded model checking
finds no failure in the first 15 cycles after reset (steps 0 to 14). The
cover task (``reach``) shows what that depth contains: a data burst issued
after an error response, and a restarted ring's first data burst after a
halt, are both reached within it (at steps 10 and 14). A longer
run of the bounded check was stopped at step 15 after 20 minutes on a
loaded machine.

This proof found a fault in kg_host_ring. Stimulus: a ring whose head write
is due (the head 0 of its start, or a head covering answered data) has its
enable cleared before the head write is issued, busy reads clear, and the
enable is set again. Expected: the ring shows running only after the
restart has waited for the old run, and no write of the old run is issued
once busy has read clear. Observed: in the cycle in which the enable rose
the pending restart was not yet set, so the ring ran for that cycle.
``RING_STATUS`` showed running, and the planner issued the old run's head
write, which reached memory after software had been told the ring was quiet.
The ring now also needs the enable of the previous cycle to run. The second
ring of ``formal_sim`` (below), which the old ring fails at its first enable,
now catches it in simulation.

The router proof checks kg_corr_cmd against a model of its grant rule (the
first source, from the one after the source served last, that waited in the
cycle before) and a scoreboard of the command taken in each cycle. The bus
is assumed to land a held command within one tick, because a slot lands
rate, slew and stop commands in two cycles of each tick and loads in one. A
source then waits at most 19 cycles: it raises its valid just after its own
command was taken, and each of the four others holds the bus for a whole
tick before it. ``formal_sim`` reaches exactly that wait. The induction
closes with one helper invariant: for every waiting source, its wait so
far, plus four cycles for each source ahead of it in turn, plus what is
left of the bus's tick, is at most 19. PDR proved a bound of 20 without it
in 13 minutes and had not finished the bound of 19 after 40.

A stop offered by the host in cycle *t* is therefore taken by *t* + 19 and
is in its pending register by *t* + 23, about six ticks later, and from there the kg_nco proof shows that it wins its tick. A host
stop with a lead of seven ticks or more (2,048 unless the host writes the
tick) thus wins its tick, whatever the other four sources do. The router
gives a stop no priority over other commands, and it needs none. A copy of
kg_corr_cmd whose turn never moves fails in the base case (step 3).

``make test-formal_sim`` (in ``make test``) runs all six harnesses in
Verilator for 200,000 cycles of random stimulus within their assumptions,
with resets at random cycles, so every property and helper invariant is also
checked as a Verilator assertion, next to the modules' own assertions. The
kg_nco stimulus gives commands near the sample tick, three in four of them
with the slot's own generation. The ring has five records and starts 64
bytes below a 4 KB line, so bursts are cut there. It runs twice, once as the
single-run proof sees it and once with an error response on one write in 100
and the enable cleared for 1 to 20 cycles on one cycle in 300, without the
single run's helper invariants. The router's sources offer commands to six
channels, so a third of them are dropped, and the bus lands a command at a
random cycle of its tick. The test fails unless it sees at least 1,000 each
of fifo pops, AXI4-Lite writes and reads, arbiter grants, NCO advances,
applied rates, loads, stops of an active slot, stale drops, ring data bursts,
head writes and router grants, 100 each of ring halts, ring restarts, router
drops and router waits of 12 cycles or more, and 20 restarts after a halt
that then write data. The last run saw 180 ring halts, 705 restarts (166 of them after a halt and
followed by data), 102,958 router grants and 34,084 drops, and a longest
router wait of 19 cycles, the proven bound.

The ring's master takes beats of granted bursts only, as the DMA engine
does. A master that takes beats ahead of the grant breaks kg_host_ring's own
``a_queued_bound`` in ``formal_sim``.

Coverage
--------

``make coverage`` rebuilds a set of tests under ``build/cov`` with
Verilator's line, toggle and user coverage (``--coverage-line
--coverage-toggle --coverage-user``), runs them with their usual seed and
prints, per RTL unit (folder), the lines and branches hit, the toggles of
module ports and the functional bins hit, merged over the tests. Two tests
run side by side (``COV_RUNS``), each building with ``JOBS`` compile jobs. A
test that fails or leaves no data fails the run. The report fails as well when there is
no data, when a data line cannot be read, or when a unit has no line points
or, where its testbenches hold covergroups, no bins. The uncovered lines of
each unit are written to ``build/cov/uncovered/UNIT.txt`` and its bins not
hit to ``UNIT.bins.txt``. ``make coverage-report`` prints the tables again
from the data files.

The set is the unit tests (``fifo_unit``, ``code_mem``, ``code_slot``,
``corr_unit``, ``coh_unit``, ``disc_unit``, ``loop_unit``, ``lock_unit``,
``handover_unit``, ``host_unit``, ``meas_unit``, ``fe_unit``, ``fe_blank``,
``fe_notch``, ``fe_notch_inside`` and ``acq_unit``), five engine tests
(``engine_cmd_mix``, ``engine_cmd_epoch`` and ``engine_cmd_meet`` for the
command bins, ``engine_blank`` and ``engine_taps_wrap`` for the engine's
clamps and wide tap windows), two dump-level tracking tests
(``trk_e5a_ti``, ``trk_e1_ti``) for the T_I bins, and the top-level tests of
``make test`` on a coverage build of the small kg_top (``top_smoke_small``,
``top_rings``, ``top_prompt_burst``, ``top_dme``, ``top_latency_small``,
``top_corner_small``, ``top_acq_refuse``, ``top_ho_reject`` and
``top_notch``). Three are left out. ``top_smoke_shipped`` would need a second
coverage build of kg_top at 64 channels, and ``top_cw`` runs ``top_notch``'s
case and a clean one. ``top_e2e_short`` takes 20 CPU-minutes without
coverage, and the coverage build of kg_top simulates about six times slower
(``top_smoke_small`` took 463 CPU-seconds for its 38 ms of signal against
76), so it would take about an hour of CPU time on its own. It is the only top-level test that takes a handover
across a secondary period, so that bin of kg_top is not hit by ``make
coverage``. The case is counted by ``make test-top_e2e_short`` and, at unit
level, by ``handover_unit``.

The coverage builds compile the C++ that registers the coverage points
without optimization (Verilator's ``OPT_SLOW``) and the rest at ``-O1``. The
small kg_top gets two such functions of about 14,000 calls each, and gcc at
``-O1`` spent over ten CPU-minutes on the first without finishing, which is
the likely reason that the earlier coverage build of kg_top did not end.
Toggle coverage counts every bit of a port, so wide RAM and
struct ports weigh as much as they hold. The target is 90 % of lines in every
unit.

Functional bins
~~~~~~~~~~~~~~~

The bins are covergroups in the testbenches. Verilator 5.052 counts each bin
in the coverage data file but returns 0 from ``get_coverage()``, so the
report reads the file. Each covergroup samples the design through
hierarchical names and changes nothing in it.

====== ============================== ==================================================
Unit   Covergroup (testbench)         Bins
====== ============================== ==================================================
corr   ``cg_cmd_meet``                pending commands of one slot due on the same
       (``engine_tb``)                sample: rate, slew, load and stop alone and the
                                      six pairs (10)
trk    ``cg_lock``, ``cg_lock_idle``  the state after every window (5), the 13
       (``tb_lock_cov``, in           transitions of the state machine, T_I step by
       ``tb_lock`` and ``tb_trk``)    band (2 + 8 + 16), a step up and a step down,
                                      and a channel returning to idle from each state
                                      (5)
acq    ``cg_acq_dwell``,              dwells of cold, aided, verification and
       ``cg_acq_queue`` (``tb_acq``)  reacquisition jobs, the queue full, a host submit
                                      refused and a channel request waiting (7)
host   ``cg_written``, ``cg_read``    every register word of the map written and read,
       (``tb_host_regcov``),          channel and counter blocks folded onto their
       ``cg_ring`` (``tb_host``)      first entry (150), and per ring the index
                                      wrapping alone and under backpressure (earlier
                                      records still in the ring's FIFO or a write
                                      channel stalled) and a record meeting a full
                                      ring (2 + 3 + 6)
fe     ``cg_fe_events``               per band a blanked sample, a blanking pulse, a
       (``kg_fe_tb``), ``cg_notch``   notch event and ADC saturation (2 + 4 + 8), and
       (``tb_fe_notch``)              per notch a convergence and a loss (2 + 2 + 4)
top    cover points ``c_nco_epoch``,  the five corner cases of the requirements, as
       ``c_sec_handover``,            ``top_corner_mon`` counts them (see Corner cases):
       ``c_doppler_zero``,            an NCO write on an epoch, a handover across a
       ``c_blank_straddle``,          secondary period, Doppler through zero, a blanked
       ``c_all_slots_dump``           sample on both sides of a dump, and every channel
       (``top_corner_mon``)           dumping in one tick (5)
====== ============================== ==================================================

Test cases were added for bins that no test reached. ``host_unit`` ends
with a register walk that reads all 87 listed words (global, rings,
channel 0, commands, acquisition) and writes back 59 of them: plain
read-write words keep the value written, read-only words keep their value
under a write of its complement, the ring drop counters clear, and the
active channel block answers SLVERR. Trigger registers are only read, and
those that read as zero must. ``host_unit`` also fills the 40-record
measurement ring with its reader stopped (39 records taken, 6 dropped and
counted, a gap of 6 after it), makes a commit to a second active channel
while the first one's commit waits (its write response must wait for the
first to apply), and accesses an unlisted offset of a ring's register block
(SLVERR). ``lock_unit`` stops a coasting channel, one in pull-in and one in
secondary sync, and with the pull-in limit at 200 ms runs one channel
without signal and one without a secondary match into reacquisition.
``acq_unit`` reads the window's last-result, status and mean words after its
cold search and compares them with the result. ``engine_cmd_meet`` puts a load and a slew, a stop and a
load, a stop and a slew, a load, a rate and a slew, and all four kinds on
one sample of a slot, two channels each for the pairs, and compares every
dump with the model.

Last run of ``make coverage`` (32 tests, 35 simulations, seed 1), with one
compile job per test and two tests side by side on a machine loaded about
four times over: 89 minutes of wall time and 91 CPU-minutes, from a cold
compiler cache, with the build of kg_top and the part of ``top_e2e_short``
that ran. The run also started ``top_e2e_short``,
which was stopped for the reason given above, so ``make coverage`` ended
with that test failed and the tables were printed by ``make
coverage-report``.

====== ================ ================ ==================== =======
Unit   Lines            Branches         Port toggles         Bins
====== ================ ================ ==================== =======
acq    432/444 97.3 %   217/226 96.0 %   4,939/5,926 83.3 %   7/7
code   291/291 100 %    158/158 100 %    3,860/3,944 97.9 %   none
common 20/20 100 %      36/36 100 %      1,144/1,144 100 %    none
corr   381/382 99.7 %   219/220 99.5 %   4,800/5,526 86.9 %   10/10
fe     268/268 100 %    147/148 99.3 %   1,997/2,240 89.2 %   22/22
host   520/524 99.2 %   231/242 95.5 %   9,473/12,792 74.1 %  161/161
meas   204/205 99.5 %   122/124 98.4 %   2,447/2,652 92.3 %   none
top    15/15 100 %      none             571/916 62.3 %       4/5
trk    1076/1091 98.6 % 661/672 98.4 %   7,761/8,700 89.2 %   51/51
====== ================ ================ ==================== =======

Lines are source lines that hold a Verilator line coverage point, so the
counts are smaller than the files' line counts. Every unit is above the
90 % line target and every branch figure is above 90 %. The five cover
points of kg_top are the corner cases, and four of them are hit:
``c_nco_epoch`` and ``c_doppler_zero`` by ``top_corner_small``,
``c_blank_straddle`` by ``top_dme`` and ``c_all_slots_dump`` by
``top_smoke_small``. ``c_sec_handover`` is not hit, because
``top_e2e_short`` is not in the set. The E5a notch event bin of
``cg_fe_events`` is hit three times by ``fe_notch_inside``, so every
front-end bin is hit (22 of 22). Of the 256 bins, 255 are hit.

Uncovered lines
~~~~~~~~~~~~~~~

The 33 uncovered lines fall into three groups.

* Default branches of ``unique case`` statements over a state register or a
  word select whose listed values are the only ones it can hold (8 lines):
  ``kg_host_chan`` (word select and state), ``kg_host_ring`` (planner),
  ``kg_host_win``, ``kg_meas``, ``kg_handover``, ``kg_lock`` and
  ``kg_lock_req``. They are there so that every case is full, and the state
  machines' defaults return to idle.
* Saturation and clamp branches that no test in the set drives (13 lines):
  tap offsets beyond 16 sixteenths of a chip in ``kg_corr_engine``, the
  positive 32-bit saturation of the coherent sums in ``kg_coh``, the C/N0
  ceiling of ``kg_lock_est`` and the 32-bit limits of the loop's rate
  rounding in ``kg_loop``.
* Job settings that ``acq_unit`` does not use (12 lines): 3 and 4 ms dwells
  (power shift, first cold rate, dwell length, round alignment), a start that
  arrives during the pre-roll and a forward step of the replica drift.

Every line of the front end is hit (268 of 268), the AGC count register
among them, which the earlier run had left uncovered.

Corner cases
------------

Each corner case of the requirements is counted in two places: at dump or
unit level, where the engine and handover tests check every counted event
against the model, and at the top level, where ``dv/tb/top/top_corner_mon.sv``
watches kg_top's own signals. The monitor is instantiated in ``tb_top`` and
reaches into the engines, the NCOs and kg_handover by hierarchical names, so
it adds no port to the design. A scenario that produces a case prints its
count (``corner NAME: N``) and fails when the count is zero, so a change that
stops the case from occurring is caught. At the end of every top-level run
the monitor prints all five counts. It also holds a cover point for each
case, which ``make coverage`` reports as the bins of kg_top.

The monitor counts the cases as follows:

* NCO write on the cycle of a code epoch: a rate, slew or load applied to a
  slot on the first sample of an epoch (its previous sample crossed the
  epoch) or on the last sample of one (the sample's own advance crosses it).
* Secondary-code boundary at handover: a handover load taken by the command
  bus whose target's secondary period differs from the period of the source
  at its probe, so the extrapolation to n1 crossed a 100 ms boundary.
* Doppler through zero: a rate command that takes an active slot's carrier
  rate from a nonzero value to zero or to the other sign, counted when the
  slot's next dump is written.
* Blanking burst straddling a dump: a dump whose last sample was blanked,
  followed by a blanked first sample of the same slot. The blank flags come
  from kg_fe's blanker, not from the testbench.
* All slots dumping in one cycle: a tick in which every channel of the
  configuration writes a dump into its holding register. The slots of an
  engine share its pipeline and dump in their own cycle of the tick (slot *s*
  in phase *s*), so the four cycles of one tick are the closest the design
  comes to one cycle.

No top-level scenario applied a command on an epoch or took a carrier rate
through zero, so ``top_corner_small`` was added. It is ``top_latency_small``
(eight E5a channels on one 50 dB-Hz signal, all started from the same state)
with the satellite at 0 Hz, so the loop's rate commands cross zero on noise,
and 20 ms of signal. At the first sample of the second epoch after the start
every channel is started again by a timed host command on the truth's state
at that sample. The restart is issued 12,000 ticks ahead, because an
engine's four slots share one LFSR seek unit and a load is late when the
seeks of all four take longer than its lead (1,200 ticks were too few on two
channels). The restart retires the generation of the dump that ends at the
restart tick, so the scenario allows eight stale drops in all (one per
channel) where ``top_latency_small`` allows none. Its other checks are those of
``top_latency_small``: every channel dumps in the same ticks with the same
prompts, and every record of an epoch carries one NCO state.
``top_e2e_short`` also takes carrier rates through zero (72 times, while the
E5a channel started at 0 Hz pulls in), but does not require it.
``top_dme`` places one pulse pair of its E5a pulse file on the third dump of
the E5a channel, so that a burst straddles a dump on every seed. The long
run (``top_dme_long``) keeps its random pulses only.

================================= ============================ ==========================
Case                              Top level (test, count)      Dump or unit level (test,
                                                               count)
================================= ============================ ==========================
NCO write on the cycle of a code  ``top_corner_small``, 8      ``engine_cmd_epoch``, 11
epoch
secondary-code boundary at        ``top_e2e_short``, 1         ``handover_unit``, 2
handover
Doppler through zero              ``top_corner_small``, 24     ``engine_doppler_zero``, 12
blanking burst straddling a dump  ``top_dme``, 1               ``engine_blank``, 1
all slots dumping in one cycle    ``top_latency_small``, 6;    ``engine_all_dump``, 6
                                  ``top_prompt_burst``, 3;
                                  ``top_corner_small``, 19
================================= ============================ ==========================

``engine_doppler_zero`` steps the carrier rates of eight channels through
zero by rate commands, from either side, onto exactly zero and across it by
one rate unit, and compares every dump with the model. The engine tests
count from the delivered dumps and the commands that the model found
applied, so every event they count was also compared bit for bit with the
model. The engine blanking case drives the blank flags straight into the
engines, and ``top_dme`` gives the same case through kg_fe.

Register package
----------------

``dv/tb/common/kg_regs_pkg.sv`` gives the testbenches the register map of
``sw/kg_regs.h``: every address and field as a constant or a function of
the same name, and the two DMA record layouts as packed structs. It is
written from the header by ``dv/scripts/gen_regs_pkg.py``, and ``make
test-regs_pkg`` checks that the committed package is the header's
translation and that every constant, and every macro at six argument
values, gives the same value compiled as C and simulated as SV (847 values),
with the record fields at the same bit offsets.

The top-level testbench and its models take every register address, field
and record layout from the package, so a change to the header reaches them
by the script alone. A few literals are left on purpose: the SLVERR cases
read and write addresses that the map does not name (word 0x38, window
space at 0x180000 and an unaligned address), and the head word that the DMA
writes to host memory keeps its index in bits 15:0, which the header does
not describe. On the same RTL, the records and logs of ``top_smoke_small``,
``top_rings``, ``top_prompt_burst``, ``top_dme``, ``top_latency_small`` and
``top_acq_refuse`` are equal to those of the testbench before the change.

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

Most of the time is C++ compilation, which is kept down in these ways:

* Tests of one testbench and parameter set share one build, made once under
  a lock (the engine, acqv, top, trk and trkpipe tests).
* When ccache is installed, every Verilator build goes through it, with the
  cache in ``build/ccache``. The Verilator runtime is then compiled once per
  flag set instead of once per build, and a mutant copy finds every object
  that its changed line does not reach. The split builds include
  Verilator's precompiled header, which ccache caches only with
  ``CCACHE_SLOPPINESS=pch_defines,time_macros``, so the Makefile sets it.
  Without it, one file of the small top-level build compiled twice into an
  empty cache was counted uncacheable both times ("could not use
  precompiled header"). With it the second compile was a hit.
* Verilator's slow code (construction and settling) and every generated
  file that holds only coroutines of the testbench compile at ``-O0``, the
  design's logic at ``-O1`` (``VL_CXX_FLAGS`` in the Makefile and
  ``dv/scripts/verilated_tb.mk``, which Verilator's make reads after its
  own makefile). A scenario's initial block becomes one coroutine with
  every task it calls inlined, up to 52,000 lines in ``tb_top``, and such
  coroutines were 61 % of the small top-level build's generated lines. They
  run only when the test's own process resumes. The largest file took 75
  CPU-seconds at ``-O1`` and 23 at ``-O0``. In ``tb_trk`` the tests inline
  into one coroutine of 77,000 lines, which Verilator put in one file with
  the model's entry points, so it compiled at ``-O1``. The tracking builds
  therefore split their output into files of 100 statements and keep
  functions whole (``--output-split-cfuncs 20000``), which gives the
  coroutine a file of its own. The shipped tracking build compiles the
  design's code at ``-O2``, because its tests simulate for several minutes
  in all. Three of them ran about 40 % faster than at ``-O1``.
* The unit testbenches that the mutants use compile one object per
  generated file (``VL_UNGROUPED``), so a mutant recompiles one or two files
  instead of half the model. Built side by side, the grouped and ungrouped
  corr_unit builds took the same CPU time (117 and 115 s).
* Tests whose simulation takes a second or less (code_mem, disc_unit,
  fifo_unit, host_unit, loop_unit, lock_unit and handover_unit) build with
  unoptimized C++ (``VL_SHORT_FLAGS``), which cut the lock_unit build from 54
  to 31 CPU seconds. Longer simulations keep ``-O1``, because unoptimized
  code runs about ten times slower (coh_unit simulated for 42 s instead of 4).
* In a short build the fast and the slow code compile with the same flags,
  so Verilator's two precompiled headers are the same file. Every build of
  ``VL_SHORT_FLAGS`` therefore copies the fast header to the slow one
  (``dv/scripts/verilated_one_pch.mk``) instead of compiling it, which saves
  7 to 9 CPU-seconds in host_unit, lock_unit, handover_unit, disc_unit and
  formal_sim. GCC uses the copy (``-H`` marks it valid). The copy is byte for
  byte the cached header, so mutant copies hit the cache for every object.
  Two compiles of the one header would leave ccache a single entry for two
  different files, and the first mutant copy of such a test recompiled the
  objects of the other header (13 of 40 files for host_unit). loop_unit has
  the same flags but Verilator compiles it as one file without a header.
* corr_unit, coh_unit and meas_unit simulate for a few seconds and compile
  the design's logic at ``-Og`` (``VL_UNIT_OG_FLAGS``). GCC spends less time
  on it than at ``-O1`` and the simulations run only a little slower, with
  the same printed results (table below).
* The top-level builds split their C++ into files and functions of at
  most 10,000 statements, after each scenario got its own initial block
  (see the top-level results). Splitting alone had not helped, because one
  coroutine held nearly the whole testbench and a coroutine is never split.
  ``make test`` compiles the two top-level builds with four jobs
  (``SUITE_TOP_JOBS``). The files are not grouped either, because
  Verilator groups them by the job count, so a build with another count
  (the mutant copy of kg_rst_sync builds with two) could reuse no object of
  the suite's build. Ungrouped, a second small build with two jobs in
  another folder found all 62 objects in the cache and took 56 CPU-seconds
  with Verilator's own run, against 714 from a cold cache.

We measured the header copy and the ``-Og`` builds with ``make test-NAME
JOBS=2``, old and new tree side by side, each from an empty build folder and
compiler cache. The machine was shared and loaded four to six times over, so
the CPU seconds (user and system of the make target) run high, and repeated
runs of one build differed by 5 to 15 %.
Simulation is the CPU time of Verilator's own report (for meas_unit the sum
of its three runs).

============= ================ ================ =====================
Test          Before (CPU-s)   After (CPU-s)    Simulation (CPU-s)
============= ================ ================ =====================
host_unit     98.3             89.9             4.9 and 4.8
lock_unit     89.9             78.9             1.7 and 1.9
handover_unit 61.6             58.1             15.5 and 15.8
disc_unit     49.3             43.4             4.0 and 4.3
formal_sim    60.5             52.5             12.6 and 12.7
coh_unit      78.1             71.5             2.6 and 2.9
corr_unit     146.6            120.8            13.6 and 15.9
meas_unit     165.2            138.6            9.6 and 11.0
============= ================ ================ =====================

The Verilator runtime (about 20 CPU-seconds of each figure) is compiled once
per flag set in ``make test``, so the saving in CI is the difference of the
two columns, not their ratio. The engine build keeps ``-O1``, because its
15 cases run the same binary (engine_random alone simulated for 25
CPU-seconds), and ``-Og`` was not measured there. handover_unit simulates
for 15 CPU-seconds at ``-O0``, so we built it at ``-Og`` too, side by side
with the short flags: 58.2 against 56.4 CPU-seconds (simulation 2.1 against
15.4). The build grew by as much as the simulation saved, so it keeps the
short flags.

The small top-level build and ``top_e2e_short`` are the longest path of
``make test``. They keep normal priority (``SUITE_CRITICAL``) and every
other test runs at nice 10, so the short builds beside them take only the
cores that the critical path leaves idle.

The top-level builds keep the design's logic optimized, because their
simulations are long. The small build compiles it at ``-O2``
(``TOP_OPT_SMALL`` in ``dv/tests/mk/top.mk``), because the twelve tests of
``make test`` that share it simulate for several times longer than it takes
to build. The shipped build compiles it at ``-Og`` and the 256-lane build
keeps ``-O1`` (see the measurements at the end of this section).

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

``.ci/run`` on a clean clone with an empty HOME and a cold compiler cache,
on eight cores of an otherwise idle machine, took 21 minutes and 85
CPU-minutes: lint 38 s, elab 64 s, the suite 1,074 s wall and 74.3
CPU-minutes (70 tests, 66 passed and the 4 known failures), and the CI rows
of the mutant table 81 s wall and 8.5 CPU-minutes. The run before the
top-level changes above took 41 minutes and 157 CPU-minutes. The suite's
longest path is the small top-level build followed by ``top_e2e_short``
(826 CPU-seconds of one core after the build), which is why it starts first.
On two cores the run is estimated from its CPU time at about 45 minutes,
which has not been measured.

Row 12 (kg_timebase under ``fe_unit``) is the dearest mutant at 227 CPU
seconds, because the whole front-end test runs on with the broken time base.
No cheaper test builds kg_timebase. Rows 9 and 10 (``code_slot``, 75 and 62
CPU seconds) might be killed more cheaply by ``corr_unit``, which was not
tried.

The ``-O0`` split of slow code and coroutines, and the ccache setting,
came after the figures above. They were measured on a shared machine loaded
about four times over, where CPU figures run high:

* The C++ step of ``make build/top/small/Vtb_top`` (four jobs, no ccache)
  took 655 CPU-seconds with every file at ``-O1`` and 297 with the split,
  on the same generated files. Verilator's own run adds about 60. The
  whole target through ccache from an empty cache took 385 CPU-seconds (62
  of them Verilator's), and all 65 compiles were cacheable.
* ``make build/top/shipped/Vtb_top`` took 797 CPU-seconds with the split,
  126 of them Verilator's own run. Its generated C++ is 48 % design logic,
  28 % coroutines and 24 % slow code. The shipped build was not measured
  with every file at ``-O1``. With the design's logic at ``-O0`` as well,
  its C++ step took 410 CPU-seconds against about 670, but
  ``top_smoke_shipped`` (3.5 ms of signal) had used 241 CPU-seconds and was
  still loading the code memory when it was stopped, against 89 for the
  whole run at ``-O1`` beside it, so the shipped build keeps ``-O1``.
* The first 2,000,000 cycles of ``top_e2e_short`` (set-up, code memory and
  acquisition), run twice with the old and the new binary side by side,
  took 78.4 and 85.7 CPU-seconds with the old and 82.9 and 92.1 with the
  new, about 6.6 % more. The scenario's coroutine resumed at every clock
  edge while it waited for a tick, and it now runs at ``-O0``.
* Waiting for a tick with ``wait (tb_time >= t)`` and one clock edge
  instead of a loop over every edge gave the same log over those cycles but
  took 103.4 CPU-seconds against 80.0 side by side, because Verilator
  checks a wait on an automatic variable at every evaluation. It was not
  kept.

A whole ``make test-top_e2e_short`` on the new build could not be finished
on that machine before this was written (it ran at about a tenth of a core),
so its CPU-seconds per millisecond of signal were not measured again.
Verilator ``--threads 2`` for the small build was started and stopped
before its compile ended, because a threaded model on a machine loaded four
times over waits on its threads and its figures would not carry over to CI.
It has not been measured.

The small build's design at ``-O2`` was measured against ``-O1`` on a shared
machine, loaded five to six times over for most of the runs. Both builds were cold (no compiler
cache, two jobs) from the same generated C++, but they did not run side by
side: ``-O1`` took 351 CPU-seconds at a load of 20 to 36 and ``-O2`` took
768 at a load of 40 to 50. The tests were then run one after another on each
build, the two series side by side. Every file that a test writes (records,
prompts, notch reads, check logs) was equal between the builds, and so were
the run logs apart from Verilator's time lines.

=================== ============= =============
Test                -O1 (CPU-s)   -O2 (CPU-s)
=================== ============= =============
top_prompt_burst    20.7          20.4
top_latency_small   36.4          30.3
top_dme             42.9          35.7
top_notch           47.2          38.1
top_acq_refuse      76.5          63.9
top_corner_small    104.9         85.4
top_rings           129.1         115.4
top_smoke_small     201.8         167.8
top_ho_snoop_wait   600.3         531.9
top_e2e_short       1,582.1       1,295.5
=================== ============= =============

The figures are Verilator's own simulation times, and ``-O2`` saved 2 to
19 % of them (18 % on ``top_e2e_short``, 11 % on ``top_ho_snoop_wait``). The load fell from about 50 to
about 3 during the two runs of ``top_e2e_short``, which took 4,498 and 3,494
s wall. The ``-O2`` one ran the make target's commands by hand on another
build of the same generated C++ and flags, so that it could start before
this build had finished. The two binaries were byte-identical. ``top_cw`` fell from 94.9 to 41.6 CPU-seconds for its make target,
because its tone run is now the one that ``top_notch`` makes.

Verilator's ``no_inline`` for kg_acq_lane, kg_corr_engine and kg_lock_chan
was tried for both builds, so that repeated instances would share one C++
class. They do not share it here. Every lane has its own ``Index`` and every
engine its own ``Engine`` parameter, so Verilator still makes one class per
lane and per engine (256 and 16 in the shipped build), and only the
kg_lock_chan instances share one. A shipped build made that way outside
``make`` took more CPU than the present one, so the setting was not adopted.
The shipped build's one test in ``make test`` simulates for about 100
CPU-seconds, too little to repay ``-O2``, and ``-O0`` runs it far slower
(see above), so it compiles the design at ``-Og``. From the same sources,
both cold with four jobs and side by side on an otherwise quiet machine, the
build took 705 CPU-seconds at ``-Og`` against 879 at ``-O1``, and
``top_smoke_shipped`` then 107 against 102, with the same run log.

``trk_jitter`` measured five E1 points in ``make test`` (112 s of signal
for eight channels), of which only 80 ms at 25 dB-Hz misses the limit. It
now runs that point alone (``+ti_ms=80``), so it still fails and stays in
``dv/tests/known_failures.txt``, in 37 CPU-seconds of simulation for 26 s
of signal. The other four points (40, 35, 30 and 32.5 dB-Hz at 20, 40, 60
and 100 ms) pass, and ``trk_jitter_full`` in ``make test-long`` measures
every one of them again among its points every 2.5 dB, with other noise
seeds. What ``make test`` gives up is a check of those four on every CI
run, and they are checked whenever ``make test-long`` runs. The test with
its shared trk build took 339 CPU-seconds from a cold cache on the loaded
machine.

``SUITE_FIRST`` starts the longest tests of the last CI run first, in this
order: ``top_e2e_short``, ``top_smoke_shipped``, ``top_smoke_small``,
``top_ho_snoop_wait``, ``acqv_doppler``, ``trk_e5a_ti``, ``trk_jitter``,
``fe_unit`` and ``acqv_false_alarm``. With ``SUITE_JOBS=2`` the suite is
bound by its CPU time rather than by its longest path (the small build,
then about 20 minutes of ``top_e2e_short``), so a run of about 130 CPU-minutes
takes about 65 minutes on two cores, inside the 120-minute limit. This is
an estimate from the figures above, not a measurement.

The unit testbenches that cost ``make test`` the most were profiled with
``perf record`` on their simulation binaries. Three changes came of it,
and every test they touch printed the same results before and after:

* ``tb_code_slot`` cleared its slot and reader inputs in the sequence's
  initial block, which waits on clock edges. Verilator then evaluates all
  logic that reads such an input in the active region as well, at every
  clock edge, and that evaluation took about a fifth of the run. The inputs
  now start in an initial block without timing controls, and the generated
  model has no active-region logic left. ``code_slot`` and
  ``code_slot_random`` share the testbench, and so do the five CI mutant
  rows of ``code_slot`` (85, 87, 89, 91 and 96), which were run again on
  it and are all killed (``mutants.py run 85 87 89 91 96``, 99 CPU-s).
* The random code arbiter of ``code_mem_random`` and ``code_slot_random``
  kept its reserved grant cycles in an associative array. They all lie in
  the next 8G cycles, so a ring of 8G + 1 entries now holds them, and the
  free cycles are listed in the same order for the same draw.
* ``code_mem_random`` compiles with optimized C++ (``VL_TEST_FLAGS``),
  because its arbiter draws for every requester in every cycle.

Measured side by side on the loaded machine, each old and new run at the
same time:

================================================== ============= =============
Run                                                Before        After
================================================== ============= =============
``make test-code_slot``, simulation, two pairs     39.7 and 40.6 28.4 and 28.6
``make test-code_slot_random``, simulation         52.9          34.5
``make test-code_mem_random``, no compiler cache   74.3          60.5
``make test-code_mem_random``, simulation          31.4          3.6
================================================== ============= =============

The figures are CPU-seconds. The builds of ``code_slot`` and
``code_slot_random`` did not change.

A 40-second profile of ``fe_unit`` from the start of its run found no hot
spot in its testbench. About a sixth of the samples are Verilator's
assertion-control lookups for the design's concurrent assertions
(``assertOnMask`` and ``assertCtlGet``) and an eighth the four notches.
The rest is spread over functions in which Verilator merged the inlined
design with the testbench's model, checker and driver, none above 8 %.
Two changes were tried and not kept, because side by side they made no
difference: waking the scenario only at the end of its long waits instead
of at every falling edge (193 CPU-s against 190 for the simulation of
``make test-fe_unit``), and
compiling the design and Verilator's runtime at ``-O2`` (185 CPU-s, run
three minutes later than that pair, with a build about 17 CPU-s dearer).
The same wake change in ``tb_code_slot`` gave 40.2 against 40.2 CPU-s. The
driver draws its random ADC codes in every cycle, strobed or not, and
drawing them only for strobes would change every printed result, so it
was left alone.
