# Kirkcaldy-GNSS

A 64-channel dual-frequency Galileo E1/E5a baseband in SystemVerilog, for
pilot tracking with coherent integration to 100 ms, a 4,096-cell parallel
acquisition engine and DMA delivery of 10 ms measurements. One 96 MHz clock,
aimed at IHP SG13G2.

```
 E1 ADC  ─► kg_fe ─┬────────────────────────────► kg_acq ─── loads ───┐
 E5a ADC ─► kg_fe ─┴─► kg_corr (16 engines x 4 slots) ◄── commands ◄──┤
                         │   kg_nco, kg_code_slot, kg_code_mem        │
                         ▼ dumps                                      │
                 kg_coh ─► kg_disc ─► kg_lock ─► kg_loop ── rates ────┤
                                        │         kg_handover ────────┘
                                        ▼ verdicts
                 kg_meas ─► kg_host ─► AXI4 DMA rings, AXI4-Lite registers, irq
```

## Test

```
make lint elab test
```

`.ci/run` installs what the tests need and runs these three targets and
`make mutants`, printing the wall and CPU time of each stage. `make test`
prints every test's wall and CPU seconds on its result line, and
`make test-NAME` runs one test. The test plan is in `doc/verification.rst`.
Runs that need hundreds of milliseconds of signal at the top level, or many
seconds at dump level, are in `make test-long`, outside CI: `top_e2e`,
`top_e2e_short`, `top_slip_validity`, `top_side_peak`, `top_loop_latency`,
`top_acq_cold`, `top_acq_cold_full`, `top_acq_queue`, `top_dme_long`,
`top_cw_sweep`, `trk_slip_rate`, `trk_scint_full` and `trk_jitter_full`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | design, one folder per unit, `.f` file lists (`rtl/kg_top.f` for the whole block) |
| `dv/` | testbenches, the Python reference models, scripts, the mutant table |
| `doc/` | specification (`interface.rst`, `registers.rst`, `units/`), architecture, design review, verification |
| `syn/` | OpenROAD flow set-up: per-unit synthesis and timing at the shipped size, layout of the reduced configuration |
| `sw/` | C register header `kg_regs.h` |

## Features

* Two front ends with capture aligned to the first E1 strobe, missing and
  extra sample counting, saturation-triggered pulse blanking (K of W
  full-scale samples, up to 15 samples before the trigger, a hold that
  restarts, sample and pulse counters), DC removal, two adaptive complex
  notch filters per band (LMS frequency step, programmable pole radius, power
  window with convergence and loss events), requantization to ±7, ADC
  histograms, AGC that counts no blanked sample and lowers the gain while
  more than a programmed fraction of the samples is blanked, and the E1
  decimator to about 4.092 MSPS, timed per acquisition job at the code rate
  of the search's centre Doppler.
* 16 correlator engines of four slots: 32-bit carrier and code NCOs,
  seven complex correlators plus the first-half prompt, BOC(1,1) per tap,
  24-bit saturating dumps, separate pending registers for rates, slews,
  loads and stops, 8-bit generations, probes and snapshots.
* E1 codes from an 8192x32 code RAM behind a two-level round-robin arbiter,
  E5a codes from host-programmed LFSR pairs, with one eight-step seek unit
  shared by the four slots of an engine.
* Tracking pipeline: secondary-code wipe-off and coherent extension to
  100 ms, secondary sync on every rotation and its complement, CORDIC
  discriminators (ATAN2, FLL, VEMLE, EMLE), window verdicts before the loop,
  second- and third-order PLL and first- and second-order DLL with a
  generated coefficient table, a fade test by window SNR level from the
  estimator's statistics, two-part pull-in (FLL, then PLL alone until
  locked), coasting, slip detection on an averaged phasor and its turn,
  windows that leave the phase in doubt judged not good,
  side-peak detection, T_I stepping, E1 reacquisition jobs and E5a handover
  requests guarded against host commands to the source.
* Acquisition with 256 lanes and 16 Doppler slots on a decimated stream
  that follows the code Doppler of the search's centre, a replica that
  follows the rest in quarter chips, CFAR threshold after the last
  write, cold and aided zig-zag searches, M-of-N verification and channel
  loads.
* 10 ms snapshots held until every covering window and the one after it
  are judged, measurement and prompt rings by AXI4 bursts, head pointer
  published after the covered bursts are acknowledged, interrupt coalescing.

## Measured results

Seed 1 unless stated. Each figure names the target that measures it.

| Figure | Result | Target |
|---|---|---|
| Correlator dumps, snapshots and probes against the Python model | all bit-exact in 14 engine tests | `make test-engine_random` and the other `engine_*` targets |
| Coherent sums and rate commands against the Python model | 6,856 windows and 6,852 commands bit-exact | `make test-trkpipe_coh`, `make test-trkpipe_loop` |
| Discriminator error | at most 0.94 LSB against a 2 LSB bound | `make test-trkpipe_disc` |
| Float64 loop model against the fixed-point loop | within 0.51 NCO units | `make test-trkpipe_loop` |
| E5a acceptance, 30 dB-Hz, -0.8 Hz/s from 2 kHz, 3 Hz error, 5 s | all eight T_I hold lock, no slip flagged at 1 ms | `make test-trk_e5a_ti` |
| E1 acceptance with the VEMLE DLL, same case | all eight T_I hold lock, seeds 1 to 3 (24 channels) | `make test-trk_e1_ti` |
| E1 start as an aided search leaves it (±0.25 chip, ±41.7 Hz) | all 24 channels track with the true secondary index within 0.18 to 0.68 s (1 s limit) | `make test-trk_acq_start` |
| Phase lock after a 200 ms fade 25 dB deep | regained within 0.092 s, no reacquisition, no slip (seed 1) | `make test-trk_fade` |
| Fades of 200 ms and 25 dB on 192 noise seeds, 30 dB-Hz, every T_I of both bands | 11 slips, all flagged with the records across them invalid; phase lock back within 0.24 s except one E5a channel at 60 ms that went to reacquisition (see Known issues) | `make test-trk_fade_seeds` (outside CI) |
| E1 pull-in 0 and 180 degrees off, wrong secondary index | synced within 0.244 s, slew equal to the truth | `make test-trk_e1_pullin` |
| E1 started on a BOC side peak, ±0.5 chip, 30 and 40 dB-Hz, two seeds | main peak within 0.22 s, at most one half-chip slew, no reacquisition, no good verdict before | `make test-trk_side_peak` |
| False slips at 30 dB-Hz, 64 channels for 25 s, per T_I (both bands) | at most 0.17 in 1,000 windows (40 ms: 1 in 5,750), no coast | `make test-trk_slip_rate` (outside CI) |
| Slip detection at 30 dB-Hz, every T_I | half-cycle step and one-cycle ramp over max(20 ms, 2 T_I) flagged at every T_I, no false slip in 2,197 quiet windows | `make test-trk_slip` |
| Slip detection against the slip's duration, E5a at 30 dB-Hz, 16 events a point | half-cycle steps: every slip detected at every T_I. One-cycle ramps: 50 of 426 slips undetected, 43 of them at 1 to 10 ms (table below) | `make test-trk_slip_detect` (outside CI) |
| Window that orders the sync slew | not good, a snapshot before the slew applies is invalid | `make test-trk_sync_gap` |
| False-alarm rate on 102,400 noise cells, three thresholds, decimator at the code rate of +5 kHz | 0.94 to 0.99 of exp(-B/2σ²) | `make test-acqv_false_alarm` |
| Detection against Marcum-Q at 40 and 30 dB-Hz, 2,478 trials each, decimator at the jobs' code rate | 0.761 against 0.764 (-0.003) and 0.468 against 0.447 (+0.021) | `make test-acqv_detect` |
| Detection at 0 and ±5 kHz against Marcum-Q, 16 rounds of 4 ms, 30 and 40 dB-Hz | 30 dB-Hz: 0.996, 0.997 and 0.997 ±0.003 against 1.000; 40 dB-Hz: 1.000 (354 trials each) | `make test-acqv_doppler` |
| Detection at +5 kHz and 30 dB-Hz with the satellite a quarter chip and half a Doppler step off a cell, for information | 0.000 of 472 trials in any of the four cells around it | `make test-acqv_doppler` |
| E1 decimator against the model's, 400,000 samples, 61 code-rate words | every sum exact | `make test-acq_decim` |
| Scintillation, five scenarios from S4 0.2 to 0.9, E1 and E5a at 30 and 40 dB-Hz, 64 channels for 3 s each, misses per 1,000 valid epochs (availability) | weak 0 (0.927), moderate 0 (0.921), mid 0.30 (0.875), strong 0.33 (0.792), severe 0.86 (0.726): 22 misses in 81,220, the worst 93.7 degrees | `make test-trk_scint_full` (outside CI) |
| Scintillation, severe scenario, eight channels for 3 s | no miss in 1,678 valid epochs (availability 0.699) | `make test-trk_scint` |
| Dump to command, 64 channels dumping in one tick | 2,099 cycles worst against 8,192 to the apply tick (100 us requirement: 9,600 cycles) | `make test-trk_latency` |
| PLL jitter against the coherent expression, E1 at 20 to 100 ms, ±5 % confidence | 1.01 to 1.06 of it at 30 to 40 dB-Hz; 25 dB-Hz misses (see Known issues) | `make test-trk_jitter`, `make test-trk_jitter_e5a` |
| Noncoherent map against the model, 256 lanes | 4,096 cells bit-exact | `make test-acqv_map_full` |
| Discriminator throughput | 32 cycles per channel | `make test-disc_unit` |
| Notch filters against the Python model, two in series | 143,991 records bit-exact | `make test-fe_notch` |
| Both notches inside `kg_fe` (one and two notches, a moving tone, freeze and re-enable) against the front-end model | 58,820 released samples and the final status of all four notches bit-exact | `make test-fe_notch_inside` |
| Notch convergence to a 30 dB depth, 40 dB tone, step shift 6 | 5,232 samples against 4,971 predicted | `make test-fe_notch` |
| C/N0 with a CW tone 40 dB over the noise, after notch convergence | see Known issues | `make test-top_cw`, `make test-top_cw_sweep` (outside CI) |
| Code RAM arbiter wait, 66 requesters | 72 cycles worst, equal to its bound | `make test-code_mem` |
| Blanking against the Python front-end model | 18,490 released samples equal, hand-worked runs in 8 pattern periods and after a reset in mid-pulse | `make test-fe_blank` |
| AGC after a 10 dB step (0.75 dB per gain step, windows of 2^11 ticks) | settled in 13 windows against 15 | `make test-fe_blank` |
| AGC with a CW tone, and with blanked pulses (duty 0.0922) | mean gain 38.2 and 47.0, expected 38 and 47 | `make test-fe_blank` |
| AGC with a blanking trigger that fires on noise (2 of 4), blanking limit 1/2 and 1/8 | gain 47.7 and 45.6 against 46.8 clean (limit ±3 steps), blanked 0.38 and 0.09 (limits 0.5 and 0.125); 63 and 0.97 without the limit | `make test-fe_blank` |
| Blanking counters at the top level, DME-like pulse pairs on both bands, 8 ms | equal to the Python front-end model on the same ADC codes | `make test-top_dme` |
| C/N0 with DME-like pulse pairs, 40 dB-Hz, 100 ms, blanking on, against the clean run less 10 log10(1 - d), limit 0.5 dB | E1 +0.09 dB (d = 0.0426), E5a -0.08 dB (d = 0.0410); blanking off -1.13 and -1.20 dB from the clean run | `make test-top_dme_long` (outside CI) |
| Records under random AXI stalls and out-of-order responses | no gap or duplicate | `make test-host_unit`, `make test-top_smoke_small`, `make test-top_rings` |
| Code and carrier phase in channel records against the generator's truth (loop gains zero) | equal in every bit | `make test-top_smoke_small` |
| Eight channels dumping in one tick | all prompt records arrive | `make test-top_prompt_burst` |
| Slip inside a 100 ms window at the top level | not run to the end, see Known issues | `make test-top_slip_validity` (outside CI) |
| Loop updates with every channel dumping in one tick, top level | eight channels: late count 0, so every update applied 2,048 ticks (85.3 us) after its dump (100 us requirement), every prompt and record arrived. 64 channels: not run | `make test-top_latency_small`, `make test-top_loop_latency` (outside CI) |
| E1 channel started on a side peak, 40 dB-Hz, top level | code phase started 0.5 chip behind the signal: one slew within 38 ms, 0.021 chip from the truth at 120 ms. Started 0.5 chip ahead: see Known issues | `make test-top_side_peak` (outside CI) |
| Cold E1 search at the top level, 40 dB-Hz at +4.1 kHz, four batches of 32 lanes | detected and verified 0.34 half chip and 100 Hz from the truth, channel loaded with the next generation | `make test-top_acq_cold` (outside CI) |
| Host submit to a full acquisition queue | refused in `ACQ_STATUS` with the queue-full event (`STATUS` bit 19), nine results in order | `make test-top_acq_refuse` |
| Channel reacquisition job behind a full queue | held while the queue is full, served after the nine host jobs, no job from the E5a channel (last run before the queue-full event fix, which it then failed) | `make test-top_acq_queue` (outside CI) |
| Mutants | see `doc/verification.rst`, Mutants | `make mutants` |
| Top-level build, small configuration, cold compiler cache, two compile jobs, loaded machine | 7.4 CPU-minutes and 16 minutes wall (21.3 CPU-minutes and 42 minutes before the scenarios were split into their own initial blocks) | `make build/top/small/Vtb_top` |
| Top-level simulation speed, small configuration, loaded machine | 2.8 CPU-seconds per millisecond of signal (38 ms in 106 CPU-s, 8.8 CPU-s/ms before the AXI4-Lite host model change); `top_dme` 2.9, `top_rings` 2.7 | `make test-top_smoke_small` |
| `.ci/run` on eight cores, clean clone, before the top-level build and speed changes | lint 0.9, elab 1.9, tests 32 (117.5 CPU-minutes), mutants 5.7 (37 CPU-minutes): about 41 minutes wall and 157 CPU-minutes, see Known issues | `bash .ci/run` (per-stage times on its output) |

Undetected slips in `make test-trk_slip_detect`: slips of the loop out of
16 events each, then those not flagged nor separated by an invalid 10 ms
snapshot, or with a valid snapshot off by more than 60 degrees before the
first invalid one. A step of exactly one cycle leaves the signal unchanged
and is not judged.

| Event | 1 ms | 4 ms | 10 ms | 20 ms | 40 ms | 60 ms | 80 ms | 100 ms |
|---|---|---|---|---|---|---|---|---|
| step 0.5 cycle | 9 / 0 | 10 / 0 | 8 / 0 | 8 / 0 | 7 / 0 | 8 / 0 | 8 / 0 | 8 / 0 |
| ramp within 1 window | 16 / 2 | 16 / 14 | 16 / 7 | 16 / 5 | 16 / 0 | 16 / 0 | 16 / 1 | 16 / 0 |
| ramp within 2 windows | 16 / 3 | 16 / 9 | 16 / 2 | 16 / 0 | 16 / 0 | 16 / 0 | 16 / 1 | 16 / 0 |
| ramp within 3 windows | 16 / 0 | 16 / 5 | 16 / 0 | 16 / 0 | 16 / 0 | 15 / 0 | 15 / 0 | 9 / 0 |
| ramp within 5 windows | 16 / 0 | 16 / 1 | 16 / 0 | 3 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 |

## Synthesis

`make synth` runs outside CI. It synthesizes each unit on its own at the
shipped size (16 engines, 256 lanes) with the OpenROAD flow scripts on IHP
SG13G2: the slang front end, Yosys with `-noabc` for the generic passes, ABC
mapping at the 10.416 ns period, and the SRAM macros black-boxed from their
Liberty views. `syn/sta.tcl` then times each netlist at the slow corner
(1.08 V, 125 C) before placement, with an ideal clock, no wire load and data
pins only, and `syn/report.py` prints the tables. `make synth-MODULE` does the
same for one module. The whole block is not synthesized at once because
kg_acq alone holds about 213,000 flops. kg_fe is the E1 instance, with its
decimator, and kg_corr_engine is one of the 16 engines of kg_corr.

The slack is pessimistic in one way and optimistic in another. ABC puts a
buffer after most gates and no net is buffered for fanout yet, both of which
placement reworks, while wires add no delay here. The logic-level column
counts the gates of the worst path without buffers and inverters. A macro
read alone takes 6.4 ns at this corner (RM_IHPSG13_1P_512x64 clock to
output), so logic behind a macro output must wait for the next register.

Last run of `make synth` (the rows present; the others are under Known
issues):

| Unit | Cells | Flops | Std area (mm2) | Macros | Macro area (mm2) | WNS (ns) | TNS (ns) | Failing endpoints |
|---|---:|---:|---:|---:|---:|---:|---:|---:|
| kg_fe | 7,659 | 1,246 | 0.134 | 0 | 0.000 | 1.99 | 0.0 | 0 |
| kg_code_mem | 5,033 | 776 | 0.083 | 2 | 0.990 | 0.33 | 0.0 | 0 |
| kg_coh | 20,853 | 2,452 | 0.325 | 1 | 0.150 | -0.86 | -193.2 | 387 |
| kg_loop | 117,196 | 6,561 | 1.572 | 1 | 0.150 | -0.15 | -0.7 | 9 |
| kg_lock | 89,589 | 6,791 | 1.116 | 1 | 0.150 | -2.11 | -2075.4 | 1,510 |
| kg_handover | 20,682 | 2,667 | 0.346 | 0 | 0.000 | 0.88 | 0.0 | 0 |
| total | 261,012 | 20,493 | 3.576 | 5 | 1.440 | -2.11 | | |

| Unit | Worst path start | Worst path end | Slack (ns) | Logic levels |
|---|---|---|---:|---:|
| kg_fe | `param[232]` | `u_dc_q.estimate[20]$_DFFE_PN0P_` | 1.99 | 17 |
| kg_code_mem | `u_code_ram.g_macro_8192x32.u_macro` | `host_rsp[28]$_SDFF_PN0_` | 0.33 | 3 |
| kg_coh | `u_state_ram.g_macro_512x64.u_macro` | `sums_q[4][35]$_DFFE_PP_` | -0.86 | 18 |
| kg_loop | `txn_q[471]$_DFFE_PN0P_` | `aid_low_q[46]$_DFFE_PN0P_` | -0.15 | 22 |
| kg_lock | `u_est.ratio_bits_q[15]$_DFFE_PN0P_` | `u_est.scaled_q[72]$_DFFE_PN0P_` | -2.11 | 33 |
| kg_handover | `source_q[5]$_DFFE_PN0P_` | `cmd[299]` | 0.88 | 24 |

## Known issues

Failing tests stay in the suite and are listed in
`dv/tests/known_failures.txt`, which `make test` reads. Each item below is
open design or verification work.

Tracking and integrity:

* `trk_jitter`, `trk_jitter_e5a`: at 25 dB-Hz the PLL jitter is 1.17 (E1,
  80 ms) and 1.23 (E5a, 20 ms) times the reference thesis's coherent
  expression, against a 15% limit. The full sweep of both bands every 2.5 dB
  (`make test-trk_jitter_full`, outside CI) has not been run, and points
  below 20 ms are not printed against the dot-product expression.
* The FLL part of pull-in now ends only on phase-locked steady windows, so an
  FLL bias above about 2.4 Hz at 4 ms would hold the FLL on until the
  pull-in limit (found by reasoning, not seen in the tracking tests). The
  top-level tests have not been run with this rule.
* `trk_fade` slips a cycle on seed 4 (E5a at 30 dB-Hz and 20 ms). Seeds 1 to
  3 pass. The fade table of kg_lock was derived from the estimator's
  statistics and has not been compared with a simulation of the estimator.
* `trk_fade_seeds` (in `make test-long`, 192 fades of 200 ms and 25 dB at
  30 dB-Hz, 12 per band and T_I): 11 fades slip a cycle (E5a at 4, 10 and
  20 ms, E1 at 4, 12 and 40 ms), and every one is flagged with an invalid
  snapshot across it. One E5a channel at 60 ms loses lock in its first fade
  and goes to reacquisition, so phase lock does not return within 1 s
  (its three fades fail), and one valid snapshot (E1 at 4 ms, after a
  fade) is 65.7 degrees off. Phase lock returns within 0.24 s everywhere
  else.
* `trk_slip_detect` (in `make test-long`): at 30 dB-Hz, 50 of 426 slips of
  one-cycle ramps completed within one to five windows go undetected: 29 of
  them within one window (4 ms: 14 of 16), 15 within two, 5 within three and
  1 within five, at T_I of 1 to 20 ms and two at 80 ms. Windows of 4
  to 20 ms have an SNR of 6 to 13 dB, and a turn within one or two of them
  costs each window only about 4.6 dB of prompt power and a step of about
  64 degrees, which their noise hides. At 1 ms the misses are the first
  one or two snapshots after the ramp, judged valid before the 0 dB windows
  showed the slip.
  Half-cycle steps are detected at every T_I. A step of exactly one cycle
  leaves the signal unchanged and cannot be seen.

Top level:

* `top_e2e` and `top_e2e_short` (in `make test-long`) have not been run
  since the two-part pull-in was merged. Before it, the E1 channel loaded by
  the aided search reached phase lock but stayed in pull-in, so the handover
  and E5a steps of the end-to-end flow have never run at the top level. The
  short flow needs about 220 ms of signal for the two secondary syncs, so it
  cannot fit a `make test` budget at the present simulation speed, and
  `make test` has no end-to-end test.
* `top_side_peak` (in `make test-long`) was last run before kg_lock took
  only the larger of VE and VL as the side tap. Then the channel started
  0.5 chip ahead slewed toward VE, away from the main peak. The dump-level
  `trk_side_peak` passes with the fix.
* `top_slip_validity` (100 ms windows, in `make test-long`) needs 790 ms of
  signal (about 65 CPU-minutes) and has not run to the end. `meas_unit`
  covers the validity rule at unit level and `trk_sync_gap` at dump level.
* `top_loop_latency` (64 channels at the shipped size, in `make test-long`)
  has not been run. Its eight-channel version passes in `make test`.

Acquisition:

* The E1 decimator follows the code Doppler of the job's centre only. In a
  cold search a satellite in an outer Doppler group keeps the code Doppler of
  its offset from the centre (up to about 5 kHz), which the replica follows
  in whole quarter chips, so it can sit up to an eighth of a chip off its
  lane, as on a fixed-rate stream.
* Lanes half a chip apart leave a satellite up to a quarter chip from the
  nearest lane, where the BOC(1,1) correlation is 0.25. At +5 kHz and
  30 dB-Hz with 16 rounds of 4 ms such a satellite, also half a Doppler step
  off, crossed the threshold in none of 472 model trials
  (`make test-acqv_doppler`, for information).
* `top_acq_queue` (in `make test-long`) failed only on the missing
  queue-full event, which kg_host now raises for a refused submit
  (`top_acq_refuse` passes), and has not been run since.
* The specification gives a host acquisition job no band field, so the
  refusal of an E5a job cannot be shown at the top level. The top-level cold
  search covers four batches, not the whole code.

Front end:

* `top_cw`, `top_cw_sweep` (CW acceptance): with a tone 40 dB over the noise
  in the 24 MHz band, the E5a C/N0 after the notch converges is 13.4 to
  14.5 dB below the clean run (17.6 dB without the notch), against a 1 dB
  limit. The notch sits on the tone and its output is within 0.7 dB of the
  ADC's quantization noise, so the loss arises in the 4-bit ADC at the
  emulated AGC level, as the architecture's review predicted. Two tones at
  40 dB lose 29 dB. The 1 dB holds up to a tone 15 dB over the noise
  (0.75 dB) and not at 20 dB (2.3 dB). The AGC in these runs is emulated in
  the sample generator.
* The AGC's blanking limit also lowers the gain under pulsed interference
  whose blanked duty exceeds the limit (one half by default), because it
  cannot tell noise triggers from pulses.
* Each notch has its own multipliers rather than sharing them over the four
  cycles of a tick.

Implementation and flow:

* `make synth` has produced 7 of the 11 units. kg_acq, kg_corr, kg_disc,
  kg_meas and kg_host had not finished on a shared machine, so the block has
  no total area or worst slack.
* Timing at 96 MHz is not met before placement in kg_coh (-0.86 ns, the
  512x64 state RAM's read data into the sums, 18 levels) and kg_loop
  (-0.15 ns, the aiding sum, 22 levels). Neither has been pipelined yet.
  kg_handover meets it (0.88 ns) since its probe tick is registered; its
  cell count is about twice the earlier figure, most of the difference
  being the 64 registered apply ticks of its host-command marks (2,048
  flops), so the earlier run did not cover the current RTL. kg_disc's CORDIC was pipelined twice (the first form
  gave -5.84 ns), and the second form has no timing figure.
* kg_lock misses 96 MHz before placement by 2.11 ns (`make synth-kg_lock`,
  TNS -2075.4 ns, 1,510 failing endpoints). Its first run gave -20.13 ns and
  3,240 failing endpoints, most of it from one flop of the window's channel
  number selecting the state of all 64 channels. The worst path is now one
  shift-and-add step of the noise scaling on a T_I change (33 levels into
  `u_est.scaled_q`), followed by the state machine's decision into the
  per-channel flags and counter words (-2.00 ns into `misc_b_new_q`). The
  scaling step can be split over two cycles and the decision needs a cycle
  of its own. Neither has been done.
* `make pnr` passed elaboration of kg_top_small with the macros
  black-boxed but did not finish synthesis, so floorplan and the macro power
  grid have not been tried.
* `.ci/run` took about 41 minutes and 157 CPU-minutes on eight cores
  (against 30 minutes and 100 CPU-minutes) before the top-level build was
  split, and has not been run since. From single-test times the suite is
  estimated at about 68 CPU-minutes (71 to 73 with an end-to-end test), so
  lint, elab and test at about 75 and the whole run at about 90 with a
  mutant stage of 15 CPU-minutes. `top_smoke_small` and `top_smoke_shipped`
  with their builds now take about 9 and 15 CPU-minutes from a cold cache,
  against 30 and 36 before. The eight-core wall time is not known (see
  `doc/verification.rst`, Suite and CI time).
* The top level simulates at about 2.8 CPU-seconds per millisecond of
  signal on a loaded machine (`make test-top_smoke_small`), so a flow of
  hundreds of milliseconds still costs several CPU-minutes or more. In a
  perf profile of `top_dme` the largest
  single block is kg_coh_sync's stage 1 (`rtl/trk/kg_coh_sync.sv` line
  118), which counts the ones of every lane and group at every clock,
  whether or not a search is issuing. The generated function that holds it
  takes 11% of the run. The rest is spread over the correlator engines
  (kg_nco, kg_code_e1_reader, kg_code_slot), Verilator's scheduling and its
  assertion checks (4%), with no other module above about 6%.
* The coverage and formal targets are not set up.
