Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and read only the requirements and the plan. A second review of the plan
followed. Each row gives the failing case, its severity, the fix or the
reason for none, and the test or run that covers it. A test name is a target
of ``make test`` (``make test-NAME`` runs it alone).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - The two-quadrant PLL settles at 180 degrees half the time, so the prompt
       signs are the complement of a secondary-code rotation and sync never
       fires.
     - high
     - Match every rotation and its complement. A complement adds a
       half-cycle carrier slew to the sync slew.
     - ``coh_unit`` (every rotation and complement with sign errors),
       ``trk_e1_pullin`` (E1 and E5a started 0, 90 and 180 degrees off: sync
       within 0.104 s, one slew each)
   * - 2
     - Sync finds the secondary phase but nothing moves the sequencer, so the
       wipe-off, the handover and the code phase use the wrong phase.
     - high
     - Sync issues one slew of the secondary index (and half a cycle on a
       complement) at dump tick plus 2,048, and kg_coh restarts its window.
     - ``trk_e1_pullin`` (secondary offsets 0, 6, 17 and 24: slew values
       equal the truth), ``lock_unit``. Code phase in records and a later
       handover at the top level are not run yet.
   * - 3
     - An E5a channel past its coast limit queued an aided search, which
       kg_acq cannot do on E1 samples.
     - high
     - E5a reacquisition is a new handover from the configured E1 partner,
       held until the partner is synced. kg_acq never takes E5a jobs.
     - ``lock_unit`` (E5a past its coast limit raises a handover request held
       until the partner is synced), ``trkpipe_verdict``. The closed-loop
       return to track through a handover is not run yet.
   * - 4
     - At 100 ms integration a slip in mid-window is seen only when the window
       closes, after the covering 10 ms records went out valid.
     - high
     - Snapshots are held until every window covering them has closed, and
       validity includes those windows' verdicts.
     - ``meas_unit`` (slip late in a 100 ms window, late verdicts: every
       covered record invalid), ``top_slip_validity`` in ``make test-long``
       (slip inside a 100 ms window at the top level, not yet run to the end)
   * - 5
     - The E1 reader refilled its word buffer as the prompt entered a new
       word, while the late taps still read the old word.
     - high
     - Request the next word only when the latest tap enters a new word, and
       keep the wrap chip.
     - ``engine_taps_wrap``, ``engine_fast_code`` (bit-exact against the
       model), ``code_slot``
   * - 6
     - Cells were compared with the CFAR threshold as they were written, when
       the mean covered only part of the map.
     - high
     - Keep the maximum and the window cells and compare after the last
       write.
     - ``acqv_false_alarm`` (102,400 noise cells at three thresholds),
       ``acqv_aided`` (true cell at all 12 window positions), ``acq_unit``
   * - 7
     - A restarted channel read its previous run's sums, integrators and lock
       state. A two-bit generation repeats after four starts.
     - high
     - The first dump after a start or load is tagged and every stage writes
       fresh state. The generation is eight bits.
     - ``engine_restart``, ``engine_reset``, ``engine_cmd_mix``,
       ``coh_unit``, ``trk_restart``, ``trkpipe_verdict``, ``acqv_aided``
       (load carrying a generation four restarts old)
   * - 8
     - A host command applied at its write tick always arrived late.
     - medium
     - Host commands carry a future apply tick, or apply at write tick plus
       2,048.
     - ``engine_host_burst`` (host start during a burst of dumps: no late
       event, apply tick exact)
   * - 9
     - Handover near the end of the secondary period, or with a negative
       offset at index 0, left the range of the secondary index.
     - medium
     - Reduce modulo the 100 ms period on both sides with one conditional add
       or subtract, and bound the offset to one millisecond.
     - ``handover_unit`` (end of the secondary period, negative offsets at
       index 0, unsynchronized source rejected)
   * - 10
     - BOC(1,1) on half-chip lanes and unaligned dwells lose several dB, so
       detection misses Marcum-Q.
     - medium
     - The detection test places the signal on a cell, and its reference
       C/N0 is reduced by the correlation and quantization losses.
     - ``acqv_detect``, see row 14
   * - 11
     - A CW tone 40 dB over the noise on four-bit samples costs about 12 dB of
       C/N0 whatever the filters do.
     - target at risk
     - None within four-bit input. The test reports its figure and a miss is
       listed. The target is unchanged.
     - ``top_cw`` (in CI) and ``top_cw_sweep`` (``make test-long``), failing
       and listed as known issues: 13.9 dB at 40 dB with the notch converged.
       With kg_fe's AGC in the loop (``top_cw_agc``, ``make test-long``)
       18.4 dB for one tone and 22.1 dB for two, also listed.
   * - 12
     - One CORDIC micro-rotation per cycle needs up to 9,200 cycles for 64
       channels against 8,192 to the apply tick.
     - high
     - A pipelined CORDIC that takes an operation in every cycle, and powers
       by multipliers.
     - ``disc_unit`` (32 cycles per channel), ``trk_latency`` (64 channels in
       one tick, worst dump to command 2,158 cycles against 8,192)
   * - 13
     - At one-epoch integration the ATAN2 jitter follows the dot-product
       expression, well above the coherent one.
     - medium
     - The jitter sweep runs at 20 ms and above, and shorter points are
       reported against the dot-product expression.
     - ``trk_jitter`` (E1 at 20 to 100 ms) and ``trk_jitter_e5a`` (E5a at
       20 ms), both missing at 25 dB-Hz and listed as known issues;
       ``trk_jitter_full`` (both bands, every 2.5 dB, outside CI) not run. The
       dot-product comparison at short T_I is not run.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - A 90-degree phase jump late in a 100 ms window moves the window's
       ATAN2 by only 10 degrees, so the two snapshots after the jump go out
       valid. The next window shows it, too late for them.
     - high
     - Validity also takes the verdict of the window after the covering one,
       and the snapshot RAM holds 24 epochs per channel.
     - ``meas_unit`` (following-window rule; a copy of the reference without
       it gives 9 mismatches)
   * - S2
     - With a free-running tick phase, the E1 to E5a sample pairing moves by
       a tick between resets.
     - medium
     - The time base starts at the first E1 strobe after reset.
     - ``fe_unit`` (time base after two E1 strobe phases and a reset in mid-
       traffic, pairing unchanged)
   * - S3
     - A faded window moves the loop before kg_lock declares the fade, and the
       coast then holds a noise-driven rate and can lose a whole cycle.
     - high
     - kg_lock judges each window before kg_loop sees it. A coast runs on the
       integrator rate alone, and the first record after a coast flags a
       possible slip.
     - ``lock_unit`` (fade, coast and track with the possible-slip flag after
       the coast), ``trk_fade`` (no slip and no reacquisition after a 200 ms
       fade 25 dB deep)
   * - S4
     - The head pointer write can become visible before the record bursts it
       covers.
     - high
     - The head write waits for OKAY responses to every burst it covers, and
       the ring interrupt waits for the head write's response.
     - ``host_unit`` (memory completing writes out of order and late: no head
       write while a covered burst is unanswered, every ring interrupt after
       the head write's response)
   * - S5
     - Stepping the integration time down on low C/N0 makes a weak channel
       worse.
     - medium
     - Step up while thermal jitter is the limit and the longer step lowers
       it. Step down only for dynamic stress.
     - ``lock_unit`` (no step down at 27 dB-Hz, step down only on stress)
   * - S6
     - One pending register per slot cannot hold a timed host stop and the
       loop's updates.
     - high
     - Each slot has separate pending registers for rates, slews, loads and
       stops, with a stated priority.
     - ``corr_unit`` (rate and slew in one tick, load wins, stop wins),
       ``engine_cmd_mix``, ``engine_host_burst``

Corrections after the first design work
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 14
     - The detection reference of row 10 subtracted the reference thesis's
       correlation loss at 4.092 MHz. The integrate-and-dump decimator is a
       matched filter for an unfiltered code on the cell and loses nothing
       there, so the reference sat 0.07 to 0.12 below a correct detector. The
       real band limit is the E1 front end's 16 MHz.
     - medium
     - The test signal and its noise pass a 16 MHz band limit. The reference
       takes the thesis's correlation loss at 16 MHz for the BOC(1,1) test
       code (0.168 dB from its spectral integral, not the 0.5 dB table value
       of the MBOC signal), the decimator's own loss derived in the kg_acq
       section (0 dB) and the quantization loss (0.154 dB). The 0.05 target
       is unchanged.
     - ``acqv_detect``: 40 dB-Hz -0.010, 30 dB-Hz +0.028, both within the
       target. With the MBOC table value the 30 dB-Hz point was +0.067.
   * - 15
     - The replica ran at the nominal code rate, so at 5 kHz a dwell of 16
       rounds of 4 ms drifted 0.2 chip across the narrow BOC(1,1) peak, and
       the next dwell of the job started 0.2 chip further off.
     - medium
     - The E1 decimator runs at four times the code rate of the job's centre
       Doppler, so its samples follow the satellite's code there. The
       replica follows the rest of each dwell's code Doppler, its offset
       from the job's centre, in whole quarter chips, and the count of
       quarter chips gained carries over through the job's dwells and into
       the load command.
     - ``acqv_doppler``: at ±5 kHz, 30 and 40 dB-Hz, detection within
       0.003 of Marcum-Q, and both RTL jobs verify with their code phase
       exact. ``acq_decim``: the decimator sum for sum against the model.
       ``acqv_map``: replica steps in a cold search 4 kHz from the job's
       centre, bit-exact.

Corrections in the tracking path
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T1
     - The window that declares secondary sync was judged good, but its slew
       applies 2,048 ticks later. A 10 ms snapshot in between went out valid
       with the old secondary index.
     - high
     - The window that orders a sync or side-peak slew is never good, so
       every snapshot it covers is invalid. Its verdict also carries
       ``slew``, on which kg_meas makes invalid every record of the channel
       with a snapshot after the window's end and before the apply tick,
       however close the snapshots are.
     - ``trk_sync_gap`` (six E1 and two E5a channels: the sync window is not
       good and a snapshot in the gap is invalid under the kg_meas rule),
       ``meas_unit`` (snapshots 4 to 2,048 ticks after slew windows)
   * - T2
     - At one-epoch T_I and 30 dB-Hz the 60-degree test saw the
       discriminator's own noise (about 45 degrees rms at 1 ms) and flagged
       985 of 5,000 windows as slips, so every record was invalid and the slip
       count meant nothing.
     - high
     - The test judges the averaged unit phasor of the window errors, with an
       averaging shift set from the window SNR so that a false slip stays
       below 1e-4 per window, and counts one slip per excursion beyond 60
       degrees. A short phasor with two halvings less flags a turn of 270
       degrees, which catches a slip completed within a few windows.
     - ``trk_slip`` (no false slip at any T_I, half-cycle step and
       one-cycle ramp flagged at every T_I), ``trk_slip_rate`` and
       ``trk_slip_detect`` (detection against the slip's duration, with the
       windows in doubt judged not good) in ``make test-long``
   * - T3
     - Between a BOC side peak and the main peak the prompt passes through
       zero and both VE and VL exceed it, so the side count restarted on
       every other window and a channel on the late side peak never slewed.
     - medium
     - Only the larger of VE and VL counts as the side tap.
     - ``lock_unit`` (both outer taps above the prompt, VL larger: one slew
       toward VL), ``trk_side_peak`` (both sides at 30 and 40 dB-Hz, two
       noise seeds each)
   * - T4
     - A host start or stop of a handover source with its own apply tick
       between n0 and n1 was not covered by the epoch guard.
     - medium
     - kg_handover marks channels with a host command due and refuses a
       source marked at its probe or given a host command before the load.
       The load leaves 512 ticks before n1. A host command for the source
       taken after the load and due at or before n1 makes the unit stop the
       target for n1 and refuse the handover.
     - ``handover_unit`` (commands before the request, between the probe
       and the load, and after the load in the last 512 ticks before n1
       refused, others not)

Review of the multipath correlators and the release fixes
---------------------------------------------------------

One reviewer with no part in the plan read the requirements and the plan with
its multipath section. The rows name the tests that ran on the merged design
(``make test-long`` for the long ones).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 16
     - An offset commit lands at the epoch boundary 96 ms into a 100 ms E1
       window. A kg_coh that restarts at the first dump of the new set drops
       the window unjudged, the snapshot it covered waits past the 11-epoch
       hold, and every channel's records stall. A host sweeping offsets every
       90 ms closes no window at all.
     - high
     - kg_host lands the commit at the channel's next T_I boundary and pulses
       ``taps_commit``. kg_lock sends every set change and every such commit
       as a tap-set command after a verdict, with apply tick T + (L - 1/2) E
       for the window now running, and the engine switches at the first epoch
       boundary at or after it, which is that window's end. A T_I step decided
       by the same verdict starts at the same boundary. kg_coh never restarts
       a window for a set change, and a dump of another set in a window raises
       ``set_mix`` (``STATUS_EXT`` bit 5) and fails ``a_no_set_mix``.
     - ``trk_mp_switch`` (set changes and offset commits at T_I 4 and 100 ms:
       every change lands at the window end its command names, no window
       mixes sets, every epoch judged, worst snapshot hold 100 ms against the
       110 ms bound), ``coh_unit``, ``lock_unit``, ``host_unit``. The
       top-level case of set changes and offset commits is not written yet.
   * - 17
     - An E1 channel tracking in double-delta is stopped and loaded by a cold
       search 0.2 chip off. The slot keeps the multipath set, all four near
       taps sit on one flank and double-delta reads zero.
     - high
     - Every start and load puts the slot in the standard set, copies the
       standard offsets and clears a pending set change. A stop clears it
       too, and kg_lock clears its own set state on every new run.
     - ``engine_tapset_meet`` (load and start meeting an armed set change),
       ``corr_unit``, ``lock_unit``, ``trk_mp_switch`` (a channel stopped in
       the multipath set and started 0.2 chip off pulls in on the standard
       set)
   * - 18
     - Under one ray at half amplitude and 0.25 chip, double-delta locks on
       the direct path while the VE and VL pair reads 0.11 chip. A code limit
       on VE and VL either rejects correct tracking or passes errors that
       double-delta cannot pull back.
     - high
     - In the multipath set the code test requires the prompt to be the
       strongest of E, NE, P, NL and L, from averages of each tap's magnitude
       over the prompt's with the code average's span. VE and VL serve the
       side-peak test only. kg_disc gives kg_lock the magnitudes of NE and NL.
     - ``trk_mp_integrity`` (code offsets of d/2 and 0.2 chip caught, a ray at
       0.25 chip keeps every settled snapshot valid), ``lock_unit``,
       ``disc_unit``
   * - 19
     - E5a has no wide tap pair in the multipath set for the code test.
     - low
     - The fix of finding 18 uses the near taps on both bands.
     - ``trk_mp_integrity`` (E5a ray at 0.25 chip and E5a code offsets)
   * - 20
     - Offsets in sixty-fourths of a chip give spacings in multiples of 1/32
       chip, so 0.1 chip is not available.
     - low
     - The specification states the grid and the clamp at one chip, and
       names 3/32 chip as the narrow example.
     - ``engine_taps_wrap``, ``engine_tap_limit`` and ``engine_nine_taps``
       (offsets at the one-chip limit across word boundaries and the epoch
       wrap, bit-exact)
   * - 21
     - Channel 9 drops to reacquisition on code slot 3 and the host commits
       code slot 7 while its aided search waits. The load then starts slot 7
       at slot 3's phase and Doppler, and the next aided search looks in the
       wrong place.
     - medium
     - The code fields reach a slot only with a start or a load. Every start,
       acquisition job and handover request carries the code fields in force
       when it was issued (kg_host for the host's, kg_lock for its own), and
       kg_acq and kg_handover put that copy into their loads.
     - ``engine_code_commit`` (a code-slot commit to an active E1 channel
       leaves its dumps bit-exact with the old code until the next load),
       ``code_slot``, ``code_slot_random``, ``host_unit``, ``handover_unit``,
       ``lock_unit``, ``top_code_commit`` (code-slot commit while the
       channel's reacquisition job waits in the queue)
   * - 22
     - Under a ray at 0.25 chip each slip returns the channel to VEMLE, which
       settles 24 m from double-delta, and valid records on both sides of the
       switch differ with nothing to tell them apart.
     - medium
     - A slip alone keeps the multipath set. Every dump, window and record
       carries the set it was taken with (byte 63 of the record).
     - ``trk_mp_switch`` (a slip keeps the set), ``lock_unit``,
       ``meas_unit``, ``engine_tapset_slew``, ``top_mp_flow`` (records show
       the set)
