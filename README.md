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
`make mutants` (the CI rows of the mutant table), printing the wall and CPU
time of each stage. `make mutants-all` (every mutant row), `make coverage`
and `make formal` run outside CI. `make test`
prints every test's wall and CPU seconds on its result line, and
`make test-NAME` runs one test. The test plan is in `doc/verification.rst`.
Runs that need hundreds of milliseconds of signal at the top level, or many
seconds at dump level, are in `make test-long`, outside CI: `top_e2e`,
`top_slip_validity`, `top_side_peak`, `top_loop_latency`,
`top_acq_cold`, `top_acq_cold_full`, `top_acq_queue`, `top_dme_long`,
`top_cw_sweep`, `top_cw_agc`, `top_cw_agc_sweep`, `trk_slip_rate`,
`trk_slip_detect`, `trk_fade_seeds`, `trk_scint_full`, `trk_jitter_full`,
`trk_bias_sweep` and `ram_macro` (which needs the PDK's SRAM models).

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
  estimator's statistics, two-part pull-in on E1 (FLL, then PLL alone
  until locked) and PLL-only pull-in on E5a, coasting, slip detection on an averaged phasor and its turn,
  windows that leave the phase in doubt, or whose channel's code or phase
  average is off, judged not good,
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
| Fades of 200 ms and 25 dB on 192 noise seeds, 30 dB-Hz, every T_I of both bands | 11 slips, all flagged with the records across them invalid; phase lock back within 0.24 s. One E5a channel at 60 ms never reached track before its fades (see Known issues) | `make test-trk_fade_seeds` (outside CI) |
| E1 pull-in 0 and 180 degrees off, wrong secondary index | synced within 0.244 s, slew equal to the truth | `make test-trk_e1_pullin` |
| E5a pull-in as a handover leaves it, 45 and 48 dB-Hz, carrier 0.4 to 0.8 Hz and 47 to 60 degrees from a lock point, 64 channels | phase lock within 0.027 s (bound 0.05 s), all synced in track at 0.100 s, no FLL window | `make test-trk_e5a_handover` |
| E1 started on a BOC side peak, ±0.5 chip, 30 and 40 dB-Hz, two seeds | main peak within 0.22 s, at most one half-chip slew, no reacquisition, no good verdict before | `make test-trk_side_peak` |
| False slips at 30 dB-Hz, 64 channels for 25 s, per T_I (both bands) | at most 0.17 in 1,000 windows (40 ms: 1 in 5,750), no coast | `make test-trk_slip_rate` (outside CI) |
| Slip detection at 30 dB-Hz, every T_I | half-cycle step and one-cycle ramp over max(20 ms, 2 T_I) flagged at every T_I, no false slip in 2,197 quiet windows | `make test-trk_slip` |
| Slip detection against the slip's duration, E5a at 30 dB-Hz, 16 events a point | half-cycle steps: every slip detected at every T_I. One-cycle ramps: 50 of 426 slips undetected, 43 of them at 1 to 10 ms (table below) | `make test-trk_slip_detect` (outside CI) |
| Window that orders the sync slew | not good, a snapshot before the slew applies is invalid | `make test-trk_sync_gap` |
| Load into a running channel at dump level, E5a and E1 at 45 dB-Hz, to -2,210 Hz and 0.05 chip | worst code error 0.029 and 0.014 chip after the load, against 0.030 and 0.020 chip after a stop and start, no old-generation command | `make test-trk_load` |
| False-alarm rate on 102,400 noise cells, three thresholds, decimator at the code rate of +5 kHz | 0.94 to 0.99 of exp(-B/2σ²) | `make test-acqv_false_alarm` |
| Detection against Marcum-Q at 40 and 30 dB-Hz, 2,478 trials each, decimator at the jobs' code rate | 0.761 against 0.764 (-0.003) and 0.468 against 0.447 (+0.021) | `make test-acqv_detect` |
| Detection at 0 and ±5 kHz against Marcum-Q, 16 rounds of 4 ms, 30 and 40 dB-Hz | 30 dB-Hz: 0.996, 0.997 and 0.997 ±0.003 against 1.000; 40 dB-Hz: 1.000 (354 trials each) | `make test-acqv_doppler` |
| Detection at +5 kHz and 30 dB-Hz with the satellite a quarter chip and half a Doppler step off a cell, for information | 0.000 of 472 trials in any of the four cells around it | `make test-acqv_doppler` |
| E1 decimator against the model's, 400,000 samples, 61 code-rate words | every sum exact | `make test-acq_decim` |
| Scintillation, five scenarios from S4 0.2 to 0.9, E1 and E5a at 30 and 40 dB-Hz, 64 channels for 3 s each, misses per 1,000 valid epochs (availability) | weak 0 (0.927), moderate 0 (0.921), mid 0.30 (0.875), strong 0.33 (0.792), severe 0.86 (0.726): 22 misses in 81,220, the worst 93.7 degrees | `make test-trk_scint_full` (outside CI) |
| Scintillation, severe scenario, eight channels for 3 s | no miss in 1,647 valid epochs (availability 0.686) | `make test-trk_scint` |
| Code rate 1 to 2.5 chip/s off the carrier's (0.14 to 0.23 chip off), E1 and E5a at 30 and 40 dB-Hz, and pull-in from 6 and 12 Hz | no valid snapshot of the offset channels after 1.5 s; normal channels keep availability 0.98 and 1.00; no valid pull-in snapshot beyond 3 Hz. Fails on four early snapshots of the E1 channel at 30 dB-Hz, see Known issues | `make test-trk_verdict` |
| Dump to command, 64 channels dumping in one tick | 2,158 cycles worst against 8,192 to the apply tick (100 us requirement: 9,600 cycles) | `make test-trk_latency` |
| Mean carrier phase error of settled track windows, E1 at 48 dB-Hz climbing to 100 ms, eight channels | -0.05 degrees (limit 3); before 2 s the pull-in transient, -14.4 degrees on average at 4 ms and -0.6 at 100 ms, up to -27.8 on one channel (see Known issues) | `make test-trk_bias` |
| The same on both bands at 35 to 48 dB-Hz, targets 10 or 12 ms and 100 ms | mean phase error within 0.08 degrees; C/N0 -0.14 to +0.39 dB from the model's, scatter 1.1 to 1.34 dB a window, one 12-window run in five 1 dB high or more (see Known issues) | `make test-trk_bias_sweep` (outside CI) |
| PLL jitter against the coherent expression, both bands at 20 to 100 ms, 25 to 40 dB-Hz every 2.5 dB, ±5 % confidence | 0.99 to 1.15 of it at 30 to 40 dB-Hz on both bands; misses at 25 dB-Hz (E1 at 20 to 80 ms, 1.22 to 1.35; E5a at 20 and 100 ms, 1.18 and 1.16) and at 27.5 dB-Hz on E1 (20, 60 and 80 ms, 1.16 to 1.21), see Known issues | `make test-trk_jitter_full` (outside CI), `make test-trk_jitter`, `make test-trk_jitter_e5a` |
| Noncoherent map against the model, 256 lanes | 4,096 cells bit-exact | `make test-acqv_map_full` |
| Discriminator throughput | 32 cycles per channel | `make test-disc_unit` |
| Notch filters against the Python model, two in series | 143,991 records bit-exact | `make test-fe_notch` |
| Both notches inside `kg_fe` (one and two notches, a moving tone, freeze and re-enable) against the front-end model | 58,820 released samples and the final status of all four notches bit-exact | `make test-fe_notch_inside` |
| Notch convergence to a 30 dB depth, 40 dB tone, step shift 6 | 5,232 samples against 4,971 predicted | `make test-fe_notch` |
| C/N0 with a CW tone 40 dB over the noise, after notch convergence | see Known issues | `make test-top_cw`, `make test-top_cw_sweep` (outside CI) |
| The same with kg_fe's AGC in the loop (testbench ADC at 1 dB per gain step), 45 ms | one tone 18.41 dB and two tones 22.13 dB below the clean run (limit 1 dB), see Known issues | `make test-top_cw_agc` (outside CI) |
| AGC target against the loss, one tone at 40 dB | 18.41 dB at 100/4096 and at 205/4096 (the same gain sequence), default kept at 205/4096 | `make test-top_cw_agc_sweep` (outside CI, two targets run) |
| Highest tone level within 1 dB, AGC in the loop | 15 dB over the noise (0.29 dB), not 20 dB (1.61 dB); 17 dB not run | `make test-top_cw_agc_sweep` (outside CI, two levels run) |
| Code RAM arbiter wait, 66 requesters | 72 cycles worst, equal to its bound | `make test-code_mem` |
| Blanking against the Python front-end model | 18,490 released samples equal, hand-worked runs in 8 pattern periods and after a reset in mid-pulse | `make test-fe_blank` |
| AGC after a 10 dB step (0.75 dB per gain step, windows of 2^11 ticks) | settled in 13 windows against 15 | `make test-fe_blank` |
| AGC with a CW tone, and with blanked pulses (duty 0.0922) | mean gain 38.2 and 47.0, expected 38 and 47 | `make test-fe_blank` |
| AGC with a blanking trigger that fires on noise (2 of 4), blanking limit 1/2 and 1/8 | gain 47.7 and 45.6 against 46.8 clean (limit ±3 steps), blanked 0.38 and 0.09 (limits 0.5 and 0.125); 63 and 0.97 without the limit | `make test-fe_blank` |
| Blanking counters at the top level, DME-like pulse pairs on both bands, 8 ms | equal to the Python front-end model on the same ADC codes | `make test-top_dme` |
| C/N0 with DME-like pulse pairs, 40 dB-Hz, 100 ms, blanking on, against the clean run less 10 log10(1 - d), limit 0.5 dB | E1 +0.09 dB (d = 0.0426), E5a +0.16 dB (d = 0.0410); blanking off -1.13 and +0.54 dB from the clean run (768 CPU-s, current design) | `make test-top_dme_long` (outside CI) |
| Records under random AXI stalls and out-of-order responses | no gap or duplicate | `make test-host_unit`, `make test-top_smoke_small`, `make test-top_rings` |
| Code and carrier phase in channel records against the generator's truth (loop gains zero) | equal in every bit | `make test-top_smoke_small` |
| Eight channels dumping in one tick | all prompt records arrive | `make test-top_prompt_burst` |
| Slip inside a 100 ms window at the top level, 48 dB-Hz, a 0.35-cycle carrier step near 575 ms at T_I 100 ms | the 11 records the slipped window covers all invalid, the slip count 0 before and 1 in the records after the window closed, 905 ms of signal (2,481 CPU-s, design before the last acquisition, front-end and loop timing changes) | `make test-top_slip_validity` (outside CI) |
| Loop updates with every channel dumping in one tick, top level | eight channels: late count 0, so every update applied 2,048 ticks (85.3 us) after its dump (100 us requirement), every prompt and record arrived. 64 channels at the shipped size: 2,477 checks, every channel's record of the epoch from one NCO state 2,052 ticks after the last dump (130 CPU-s) | `make test-top_latency_small`, `make test-top_loop_latency` (outside CI) |
| E1 channel started on a side peak, 40 dB-Hz, top level | started 0.5 chip ahead and 0.5 chip behind the signal: one slew each within 38 ms, 0.028 and 0.030 chip from the truth at 120 ms, no valid record before the slew; none of the 8 later records valid, since the verdict judges the code only 2^(S-2) windows after pull-in (376 CPU-s) | `make test-top_side_peak` (outside CI) |
| Cold search of the whole E1 code at the top level, 256 lanes, ±5.3 kHz, 1 ms by 8 rounds, 40 dB-Hz at +4 kHz with its cell in the last of 32 batches | detected on the placed cell and verified 2 of 2: 34 dwells, 278.1 ms from submission to verified result, Doppler within 1 Hz, channel loaded with the next generation (21 CPU-minutes of simulation, 7 to build) | `make test-top_acq_cold_full` (outside CI) |
| Cold E1 search at the top level, 40 dB-Hz at +4.1 kHz, four batches of 32 lanes | detected and verified 0.34 half chip and 66.7 Hz from the truth, active channel loaded with the next generation (344 CPU-s) | `make test-top_acq_cold` (outside CI) |
| End-to-end flow, 45 dB-Hz, T_I 4 ms, 295 ms of signal | aided search 0 half chips and 88 units (0.5 Hz) from the truth, load starts the idle E1 channel, phase lock by 57 ms, sync by 161 ms, handovers across the E1 secondary wrap to an idle and an active E5a channel, E5a phase lock by 199 ms (30 ms after the handover), both E5a channels synced in track by 270 ms; records in phase lock within 0.030 chip (E1), 0.018 chip (idle-loaded E5a) and 0.025 chip (active-loaded E5a) of the truth, every E5a prompt on the truth's secondary chip, one valid record per E5a channel 0.25 and 0.12 Hz from the truth's Doppler. The checker fails: with the verdict's code and phase-average conditions the E1 channel gives no valid record (12 records synced in track), see Known issues (1,162 CPU-s in `.ci/run` on a loaded machine) | `make test-top_e2e_short` |
| End-to-end flow, 48 dB-Hz, T_I 12 ms (E1) and 10 ms (E5a), 330 ms of signal | every step passes, E5a phase lock by 169 ms, both E5a channels synced in track by 197 ms; valid records: 1 on E1 (16 in track; 15 before the verdict's code condition) within 0.0044 chip, 4 on each E5a channel within 0.0069 and 0.0106 chip and 0.59 and 0.19 Hz of the truth (1,037 CPU-s of simulation) | `make test-top_e2e` (outside CI) |
| Record audit of saved top-level rings, decoded from the register map and checked against the truth (runs of `top_e2e` and `top_slip_validity` made before the handover code-rate fix) | `top_loop_latency` no disagreement in 4,235 checks; `top_e2e` 18 in 7,229 and `top_slip_validity` 2 in 4,442, see Known issues (0.5 CPU-s each, no simulation). `top_e2e` rerun on the current tracking design: 1 in 6,978, the one valid E1 record's C/N0 1.43 dB above the signal's | `make audit-top_NAME` (outside CI) |
| Host submit to a full acquisition queue | refused in `ACQ_STATUS` with the queue-full event (`STATUS` bit 19), nine results in order | `make test-top_acq_refuse` |
| Channel reacquisition job behind a full queue | held while the queue is full, served after the nine host jobs, no job from the E5a channel (384 CPU-s) | `make test-top_acq_queue` (outside CI) |
| Mutants, rows 1 to 192 (at least three per module, two for kg_rst_sync, which has only two lines the operators apply to) | rows 1 to 42 run again: 38 of 40 killed by their own test, row 1 proven equivalent, row 17 waived. Rows 43 to 178 run again (135 rows, 3,859 CPU-s, two at a time): 117 killed by their own test, 6 by new tests, 10 proven equivalent (row 140 with a caveat), 1 waived (row 101), row 54 survived and is now killed by a new `host_unit` case in which the measurement FIFO fills and must stall (42 CPU-s). Rows 184 to 188 (kg_top, kg_rst_sync, 263 to 367 CPU-s each): 2 killed by their own test, 1 by a new test, 1 proven equivalent, row 185 open (see Known issues). Rows 23 and 98 to 100 left the table when the shared NCO datapath removed their lines, and rows 189 to 192 (kg_nco and kg_corr_engine) were drawn in their place: 4 of 4 killed by `corr_unit`, 386 CPU-s | `make mutants-all` (outside CI) |
| Mutants in CI | the 40 rows of `dv/mutants/ci.txt` (every unit but kg_top): all killed, 277 CPU-s with one at a time and row 187's objects already in the compiler cache; about 8.7 CPU-minutes estimated without them (row 187 alone took 263 CPU-s on its first run) | `make mutants` |
| Proofs | kg_fifo and the AXI4-Lite slave proven (unbounded, PDR); the code-RAM arbiter's 8G wait bound fails, 8G + 1 proven (see Known issues); kg_nco's command rules and phase accumulation, and the DMA ring's order, no-overwrite and head rules proven (unbounded, k-induction at depths 8 and 12); 495 s wall, 239 CPU-s | `make formal` (outside CI) |
| Proof properties in simulation (all five harnesses) | hold over 200,000 random cycles with resets | `make test-formal_sim` |
| Coverage of the unit tests, five engine tests and two dump-level tracking tests, per unit (target 90 % of lines) | lines 96.3 % (acq) to 100 % (code, common), branches 94.8 to 100 %, port toggles 50 to 97 %; functional bins 250 of 251 (acq 7/7, corr 10/10, fe 21/22, host 161/161, trk 51/51); 8.5 CPU-minutes with a warm compiler cache | `make coverage` (outside CI) |
| Corner cases at the top level, counted inside kg_top by a testbench monitor and required non-zero | NCO write on an epoch 8 (`top_corner_small`), secondary boundary at handover 1 (`top_e2e_short`, which fails its record check, see Known issues), Doppler through zero 24 (`top_corner_small`; 72 in `top_e2e_short`, not required there), blanking burst across a dump 1 through kg_fe (`top_dme`), all 8 channels dumping in one tick 6 (`top_latency_small`), 3 (`top_prompt_burst`) and 19 (`top_corner_small`) | `make test-top_corner_small`, `test-top_e2e_short`, `test-top_dme`, `test-top_latency_small`, `test-top_prompt_burst` |
| Corner cases at dump and unit level, each counted and required non-zero | NCO write on an epoch 11, all 8 slots dumping in one tick 6, blanking across a dump 1, Doppler through zero 12 (dump level); secondary boundary at handover 2 (unit level) | `make test-engine_cmd_epoch`, `test-engine_all_dump`, `test-engine_blank`, `test-engine_doppler_zero`, `test-handover_unit` |
| Testbench register package against `sw/kg_regs.h` | 847 constant and macro values equal in C and SV | `make test-regs_pkg` |
| Top-level build, small configuration, cold compiler cache, two compile jobs, loaded machine | 7.4 CPU-minutes and 16 minutes wall (21.3 CPU-minutes and 42 minutes before the scenarios were split into their own initial blocks) | `make build/top/small/Vtb_top` |
| Top-level simulation speed, small configuration, loaded machine | 2.0 CPU-seconds per millisecond of signal (38 ms in 76.7 CPU-s; 2.8 before kg_coh_sync's matcher was gated to its searches, 8.8 before the AXI4-Lite host model change); `top_dme` 2.3, `top_rings` 2.2 | `make test-top_smoke_small` |
| `.ci/run` on eight cores, clean clone, empty HOME, cold compiler cache | lint 0.5, elab 0.9, tests 15.1 (78 tests, 73 pass and 5 known failures, 62.6 CPU-minutes, `top_e2e_short` the longest at 11.6 CPU-minutes of simulation), mutants 3.0 (40 rows, all killed, 11.0 CPU-minutes): 19.6 minutes wall and 75 CPU-minutes in all | `bash .ci/run` (per-stage times on its output) |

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
same for one module, and `make sta-MODULE` repeats only the timing on the
netlist of an earlier run. The whole block is not synthesized at once because
kg_acq alone holds about 171,000 flops. kg_acq and kg_corr do not go through
one flat run either, so one lane (`kg_acq_lane`) and one engine
(`kg_corr_engine`) are synthesized on their own and black-boxed in their
unit. Those two units stop after Yosys and OpenSTA alone times their
netlists, because the layout database needs a LEF view of every instance.
Their rows add every instance of the part and take the worse slack of the
two runs, and the paths between a unit and its parts are not timed. kg_fe is
run twice, as the E1 instance with its decimator (`kg_fe`) and as the E5a
instance without it (`kg_fe_e5a`), and kg_rst_sync has a row of its own, so
the rows cover every unit instance of kg_top. Only kg_top's own glue, a few
gates, is left out. `syn/report.py` with no unit named fails if any unit's
report is missing or was timed without the port budgets below.

Every unit is timed with the input and output delays that kg_top gives it,
from the table in `syn/budgets.tcl`, which `syn/sta.tcl` applies. An input
driven straight from a flop of the neighbouring unit gets that flop's clock
to output, 0.30 ns (0.254 ns for sg13g2_dfrbpq_1 into four loads at this
corner). An input whose driver passes logic after its last register gets
half of the period, 5.21 ns, and so does every output towards another unit,
so two units on one path each get half of it. kg_top's own pins keep 0.4 of
the period, and the lane and engine runs keep it on every port because their
ports connect inside their unit. The engine's `tick_phase` and `sample` are
the exception, because kg_corr drives them straight from registers (kg_meas's
phase counter and `held_sample`), so they get the flop delay. The fan-out of
`tick_phase` over 16 engines is not in that figure. The table lists, for each unit, the inputs
whose driver passes logic. It was drawn from the driving units' RTL, a port
counting as logic unless its driver is a register. Where the driver's netlist
is in the table below (kg_host, kg_coh, kg_loop, kg_handover, kg_code_mem),
the input gets the latest arrival measured at the driving output instead,
for example 2.28 ns on kg_meas's `rec_ready` and 0.25 ns on the window
requests from kg_host. Two things are not covered. An input port drives its
loads ideally here, while in kg_top a flop of the neighbour drives them, and
a path through two units' logic (a ready that gates a valid, for example)
cannot fit the split at all.

The slack is pessimistic in one way and optimistic in another. ABC puts a
buffer after most gates and no net is buffered for fanout yet, both of which
placement reworks, while wires add no delay here. A flop output is not
buffered at all, and at this corner each load costs it about 40 ps, so no
register should drive more than about a hundred loads. The logic-level column
counts the gates of the worst path without buffers and inverters. A macro
read alone takes 6.4 ns at this corner (RM_IHPSG13_1P_512x64 clock to
output), so logic behind a macro output must wait for the next register.

Last runs of `make synth-MODULE` and `make sta-MODULE`, tabled by `python3
syn/report.py build/flow`, which fails unless every unit instance of kg_top
has its reports and was timed with the budgets from kg_top. Every netlist was
synthesized from RTL that equals this design's for its unit, compared with
`git diff`. kg_loop, kg_handover, kg_lock, kg_coh, kg_code_mem, kg_corr,
kg_corr_engine, kg_acq, kg_acq_lane, kg_fe and kg_fe_e5a were synthesized on
the final RTL. kg_meas, kg_host, kg_rst_sync and kg_disc keep the
netlists of earlier runs, whose RTL for those units has not changed since
(kg_disc's except for one declaration moved within its file), and were timed
again with `make sta-MODULE`. The block total adds every row.

| Unit | Cells | Flops | Std area (mm2) | Macros | Macro area (mm2) | WNS (ns) | TNS (ns) | Failing endpoints |
|---|---:|---:|---:|---:|---:|---:|---:|---:|
| kg_rst_sync | 3 | 2 | 0.000 | 0 | 0.000 | 4.78 | 0.0 | 0 |
| kg_fe | 145,789 | 3,855 | 1.408 | 0 | 0.000 | -0.09 | -0.1 | 1 |
| kg_fe_e5a | 145,833 | 3,761 | 1.405 | 0 | 0.000 | -0.33 | -0.6 | 3 |
| kg_code_mem | 4,190 | 628 | 0.068 | 2 | 0.990 | 0.35 | 0.0 | 0 |
| kg_corr (16 x kg_corr_engine black-boxed) | 2,096,710 | 213,306 | 30.200 | 0 | 0.000 | 0.22 | 0.0 | 0 |
| kg_coh | 21,297 | 2,516 | 0.332 | 1 | 0.150 | 3.08 | 0.0 | 0 |
| kg_disc | 101,636 | 7,575 | 1.315 | 0 | 0.000 | -0.05 | -0.1 | 2 |
| kg_lock | 94,119 | 7,411 | 1.187 | 1 | 0.150 | 0.20 | 0.0 | 0 |
| kg_loop | 68,956 | 6,165 | 0.982 | 1 | 0.150 | 1.14 | 0.0 | 0 |
| kg_handover | 31,220 | 3,032 | 0.467 | 0 | 0.000 | 0.30 | 0.0 | 0 |
| kg_acq (256 x kg_acq_lane black-boxed) | 859,970 | 171,899 | 16.433 | 2 | 0.404 | -1.33 | -187.9 | 1,026 |
| kg_meas | 140,388 | 14,127 | 1.955 | 12 | 1.800 | 2.25 | 0.0 | 0 |
| kg_host | 148,203 | 19,202 | 2.343 | 10 | 1.440 | -0.38 | -10.4 | 33 |
| total of the block | 3,858,314 | 453,479 | 58.095 | 29 | 5.083 | -1.33 | | |

| Module | Worst path start | Worst path end | Slack (ns) | Logic levels |
|---|---|---|---:|---:|
| kg_rst_sync | `stages[1]$_DFF_PN0_` | `rst_n` | 4.78 | 0 |
| kg_fe | `u_notch_second.z_im[2]$_DFFE_PN0P_` | `u_notch_second.prod_ir[33]$_DFF_P_` | -0.09 | 33 |
| kg_fe_e5a | `u_notch_first.z_re[20]$_DFFE_PN0P_` | `u_notch_first.prod_rr[34]$_DFF_P_` | -0.33 | 33 |
| kg_code_mem | `u_code_ram.g_macro_8192x32.u_macro` | `host_rsp[10]$_SDFF_PN0_` | 0.35 | 2 |
| kg_corr | `u_cmd.next_src[0]$_DFFE_PN0P_` | `loop_cmd_ready` | 1.42 | 11 |
| kg_corr_engine | `cmd[372]` | `cmd_accept` | 0.22 | 4 |
| kg_coh | `txn_ready` | `u_sync.sign_q[25]$_DFFE_PP_` | 3.08 | 4 |
| kg_disc | `raw_mag_q[2][0]$_DFFE_PP_` | `num_q[51]$_DFFE_PP_` | -0.05 | 30 |
| kg_lock | `disc_txn[479]` | `u_chan.restart_q[45]$_DFF_PN0_` | 0.20 | 9 |
| kg_loop | `txn_q[452]$_DFFE_PN0P_` | `cmd[363]` | 1.14 | 13 |
| kg_handover | `req_q[6]$_DFFE_PN0P_` | `probe_req[32]` | 0.30 | 1 |
| kg_acq | `host_job_valid` | `events[1]` | -1.33 | 1 |
| kg_acq_lane | `bcast[23]` | `dump_i[19]` | -0.44 | 3 |
| kg_meas | `order[115]$_DFF_PN0_` | `u_valid.row_good[1124]$_DFF_PN0_` | 2.25 | 14 |
| kg_host | `u_dma.done_head_value[29]$_DFFE_PN0P_` | `u_meas_ring.timer[28]$_DFFE_PN0P_` | -0.38 | 22 |

### Correlator engine by submodule

`make synth-hier-kg_corr_engine` synthesizes one engine with its hierarchy
kept, and `syn/hier_report.py` tables each child module with its subtree.
ABC maps each module on its own there and puts in far fewer buffers, so the
total is lower than the flat run's 1.768 mm2 and only the split carries over.
kg_nco is the one NCO datapath of the engine with the registers of its four
slots, and the engine's own logic holds the accumulators, holding registers,
snapshot copies and the sample pipeline.

| Submodule | Instances | Cells | Flops | Area (mm2) | Share of area |
|---|---:|---:|---:|---:|---:|
| kg_corr_engine (own logic) | 1 | 30,645 | 5,603 | 0.564 | 43% |
| kg_code_seek_share | 1 | 3,599 | 742 | 0.075 | 6% |
| kg_code_slot | 4 | 17,728 | 2,568 | 0.303 | 23% |
| kg_nco | 1 | 16,135 | 3,969 | 0.360 | 28% |
| total | | 68,107 | 12,882 | 1.302 | 100% |

The same run on the engine with one kg_nco per slot gave 86,917 cells,
14,221 flops and 1.504 mm2, of which the four NCOs took 32,796 cells, 5,308
flops and 0.552 mm2 (37%). In the flat run 66,369 of the engine's 119,400
cells are buffers (0.625 mm2). One kg_acq lane has no submodules, and
`make synth-kg_acq_lane` gives 2,991 cells, 641 flops and 0.060 mm2.

## Known issues

Failing tests stay in the suite and are listed in
`dv/tests/known_failures.txt`, which `make test` reads. Each item below is
open design or verification work.

Tracking and integrity:

* A channel enters track with the transient that pull-in leaves, and a
  strong channel climbs to 100 ms at two windows a step, so its track
  windows hold a phase offset of tens of degrees that takes about a second
  to decay (up to 27.8 degrees on one E1 channel at 48 dB-Hz from a 3 Hz
  start error, `make test-trk_bias`). It is the designed loop response,
  within the 60-degree limit, and settled track has no phase bias (`make
  test-trk_bias_sweep`). The valid E1 records of the record audit's runs show
  an offset of the same shape.
* The C/N0 estimate scatters by about 1.2 dB a window, and slowly, because
  the noise average uses only three halvings at high C/N0: one run of 12
  windows in five reads 1 dB high or more, up to 3.2 dB (`make
  test-trk_bias_sweep`). Its mean is within 0.4 dB. The 1.5 dB excess of the
  16 valid E1 records of `top_e2e` (the same on the current design, `make
  test-top_e2e` then `make audit-top_e2e`) fits such a run of windows, but
  only seed 1 has been run.
* `trk_jitter`, `trk_jitter_e5a`, `trk_jitter_full`: the PLL jitter misses
  the 15% limit at 25 dB-Hz (E1 at 20 to 80 ms 1.22 to 1.35, E5a at 20 and
  100 ms 1.18 and 1.16) and on E1 at 27.5 dB-Hz (20, 60 and 80 ms, 1.16 to
  1.21). The loop is not the cause: its noise bandwidth from the table
  equals the schedule's within 0.1 %, and fed with the RTL's own
  discriminator noise it reproduces the measured jitter. The excess is in
  the prompt. The DLL's code error (rms 0.095 chip on E5a and 0.05 to 0.06
  chip on E1 at 25 dB-Hz) costs 7 % and 12 to 15 % of the prompt's
  amplitude, ATAN2 adds 7.6 % on E5a at 20 ms, and together they predict
  every measured ratio at 20 ms and above within 0.07. With the code error
  removed from the signal model the same points measured 1.07 (E5a at
  20 ms) and 1.03 (E1 at 80 ms, before the code bandwidth change). The code
  error is that large because the normalized early-minus-late discriminator
  loses slope at low window SNR (E1 0.54 against 2.0 at 25 dB-Hz and 20 ms),
  which narrows the DLL but raises its code error. At the schedule's code
  bandwidth even a coherent EMLE would leave E5a at about 0.097 chip, so the
  loop and its table cannot meet the figure. A coherent VEMLE would cut the
  E1 code error by about a third (estimated, not built). The fade test also
  coasts falsely at 25 dB-Hz (42 coasts in eight channels over 10 s, E5a at
  20 ms). `make trk-jitter-budget` prints the Monte Carlo figures.
* The FLL part of pull-in now ends only on phase-locked steady windows, so an
  FLL bias above about 2.4 Hz at 4 ms would hold the FLL on until the
  pull-in limit (found by reasoning, not seen in the tracking tests). The
  top-level flow (`top_e2e_short`) reaches phase lock and sync on both bands
  with this rule.
* E5a pull-in runs the PLL alone, which suits a handover (carrier within a
  hertz). An E5a channel that the host starts or loads tens of hertz off its
  signal gets no FLL help and may not pull in. Only starts up to 3 Hz off are
  tested (`trk_e5a_ti`, `trk_restart`).
* `trk_fade` slips a cycle on seed 4 (E5a at 30 dB-Hz and 20 ms). Seeds 1 to
  3 pass. The fade table of kg_lock was derived from the estimator's
  statistics and has not been compared with a simulation of the estimator.
* `trk_fade_seeds` (in `make test-long`, 192 fades of 200 ms and 25 dB at
  30 dB-Hz, 12 per band and T_I): 11 fades slip a cycle (E5a at 4, 10 and
  20 ms, E1 at 4, 12 and 40 ms), and every one is flagged with an invalid
  snapshot across it. Phase lock returns within 0.24 s. One E5a channel
  (60 ms target) never reached track: from 0.2 s, still at 40 dB-Hz, it sat
  in secondary sync at T_I 1 ms with a frequency error of about -10 Hz (one
  turn per 100 ms secondary period), never synced, and the pull-in limit
  sent it to reacquisition at 5.06 s, during its first fade. The test
  fails on it. One valid snapshot (E1 at 4 ms, after a fade) is 65.7
  degrees off.
* `trk_slip_detect` (in `make test-long`): at 30 dB-Hz, 50 of 426 slips of
  one-cycle ramps completed within one to five windows go undetected: 29 of
  them within one window (4 ms: 14 of 16), 15 within two, 5 within three and
  1 within five, at T_I of 1 to 20 ms and two at 80 ms. Windows of 4
  to 20 ms have an SNR of 6 to 13 dB, and a turn within one or two of them
  costs each window only about 4.6 dB of prompt power and a step of about
  64 degrees, which their noise hides. At 1 ms the misses are the first
  one or two snapshots after the ramp, judged valid before the 0 dB windows
  showed the slip. Half-cycle steps are detected at every T_I. A step of
  exactly one cycle leaves the signal unchanged and cannot be seen.

Top level:

* The long top-level cases of `make test-long` (`top_e2e`, `top_slip_validity`,
  `top_side_peak`, `top_loop_latency`, `top_acq_cold`, `top_acq_queue`,
  `top_dme_long`) were run on the design with the verdict's code and phase
  conditions, but with the code-RAM arbiter that was later taken out again
  (see Implementation and flow), and `top_e2e`, `top_slip_validity` and
  `top_side_peak` also before the last timing changes of kg_acq, kg_fe,
  kg_loop and kg_handover (results bit-exact at unit level). They have not
  been repeated on the final design.
* `top_e2e_short` fails on this design, with the verdict's code and
  phase-average conditions (`make test-top_e2e_short`, 1,097 CPU-s with the
  build). The E1 channel gives no valid record (27 records after its load,
  23 in phase lock, 12 synced in track), while both E5a channels pass with
  the figures in the table above. Before those conditions, the E1 channel's
  records passed the same checks. Which condition holds the E1 records back
  was not determined. The candidates are the phase average's 30-degree
  limit, against the carrier phase offset that pull-in leaves on E1 at 4 ms
  (up to about 37 degrees, decaying over about a second, `make
  test-trk_bias`), and the code, which is judged only 128 ms after pull-in.
  `top_e2e` passes with them, but with one valid E1 record where it had 15.
  The end-to-end flow therefore does not pass in `make test`.
* A channel whose code rate disagrees with its carrier (a host start or
  load with a wrong code rate) settles off the correlation peak with its
  carrier locked. kg_lock's verdict now fails once the code discriminator,
  averaged over the windows since pull-in, passes 0.0625 chip, and judges
  the code only from 2^(S-2) windows after pull-in. While the offset is
  still building up it can pass: in `make test-trk_verdict` the E1 channel
  at 30 dB-Hz gives four valid snapshots from 0.15 to 0.18 s with its code
  0.115 chip off over 200 ms (it sits 0.161 chip off later, with no valid
  snapshot). The average also costs valid verdicts in the first windows
  after pull-in, about 10% at 1 ms and 25 to 30 dB-Hz in the design model,
  and the code is not judged, so no verdict is good, for 2^(S-2) windows
  (128 ms for E1 at 4 ms). At the top level this leaves `top_e2e` with one
  valid E1 record where it had 15 before the condition (16 records synced in
  track), and `top_side_peak` with none in its 120 ms.

* The record audit (see the test plan) disagrees with three saved runs, made
  before the handover code-rate fix. In `top_e2e` the E5a channel loaded while
  active has four valid records 0.061 to 0.072 chip from the truth, against
  its limit of 0.037 chip (six sigma of the DLL's thermal jitter), which the
  checker's 0.1 chip lets pass. The valid E1 records of `top_e2e` read C/N0
  49.55 dB-Hz on average for a 48 dB-Hz signal (14 of 15 more than 1 dB
  high), and the specification states no accuracy for it. In
  `top_slip_validity` no released record comes after the verdict of the
  window holding the phase step, so its slip count cannot be checked
  without about 70 ms more signal. The E1 channel's valid records also hold
  a slowly decaying carrier phase offset of up to 36 degrees, within the
  60-degree limit, which its own prompts confirm (the pull-in transient,
  `make test-trk_bias`). The `top_e2e` run repeated on the current tracking
  design has one disagreement, the C/N0 of its one valid E1 record, 1.43 dB
  above the signal's.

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
* The specification gives a host acquisition job no band field, so the
  refusal of an E5a job cannot be shown at the top level.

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
* `top_cw_agc`, `top_cw_agc_sweep` (CW acceptance with kg_fe's AGC in the
  loop): one tone at 40 dB loses 18.41 dB and two tones 22.13 dB. With the
  tone that far over the noise the full-scale count jumps from about 4 to
  520 in 4,096 across one 1 dB gain step, so the gain word alternates
  between two steps every window and the tone's peak sits either just under
  the top decision level or over it. Every target between those counts
  gives the same samples (100 and 205 measured), and the loss is still set
  by the 4-bit ADC. The 1 dB holds at 15 dB (0.29 dB) and not at 20 dB
  (1.61 dB). The 15 dB run fails its notch event check, because the notch
  removes 14.5 dB there against the 15 dB that its depth setting asks for.
  Of the sweep only targets 100 and 205 and the levels 15 and 20 dB have
  been run.
* The AGC's blanking limit also lowers the gain under pulsed interference
  whose blanked duty exceeds the limit (one half by default), because it
  cannot tell noise triggers from pulses.
* Each notch has its own multipliers rather than sharing them over the four
  cycles of a tick.

Implementation and flow:

* Timing at 96 MHz is not met before placement in these units, each
  timed with the budgets from kg_top (`make synth-MODULE`, or `make
  sta-MODULE` on an existing netlist):
  kg_disc -0.05 ns (2 endpoints), the sums of the code error, where the
  early and late sums and their difference are two 52-bit additions in one
  cycle (30 levels into `num_q`). Two attempts were made: each CORDIC
  micro-rotation now takes two stages (was -1.56 ns, the sign of y driving
  92 loads before the 37-bit addition), and the multiplier forms 16 x 8
  partial products and negates in two halves (was -0.49 ns). The sums can
  take a cycle each, which moves the division one cycle later.
  kg_acq -1.33 ns (2 endpoints, 1,026 with its lanes), timed with the
  budgets from kg_top. Both paths start at the `host_job_valid` input, which
  arrives 5.23 ns into the cycle from kg_host's submit decode and so already
  after the half period left to an output. It raises `events.queue_full`
  (-1.33 ns) and lowers `chan_job_ready` (-0.99 ns) in the cycle of the
  offer, so that a host job offered with a channel's goes first. A registered
  `queue_full` met the clock but broke `top_acq_refuse` (the event counted
  twice), because kg_host merges the event with its own refusal of the same
  submit, so it was reverted. The host read answer is now registered (two
  cycles from acceptance, was -3.17 ns behind the 4096x16 macro's 8.9 ns
  clock to output), and `time_now` is registered on entry (was -0.68 ns
  into the modulo unit). With two-cycle reads `acqv_aided` had found one
  window satellite a half chip off. Its window jobs were offered right after
  the read-back of the job before, so the slower read started that dwell 118
  samples later, and the neighbouring cell that comes first in zig-zag order
  went from 0.99 to 1.09 of the threshold, bit-exact
  with the model in both runs. The window jobs are now offered on fixed
  ticks. One lane alone (`make synth-kg_acq_lane`) still gives -0.44 ns
  (4 endpoints) from the `bcast` input to the `dump_i` output, because a
  part keeps the generic budget of 0.4 of the period on both sides. In
  kg_acq that path runs from the group's `bcast` register through an OR of
  the group's lanes into a register, and neither run times it.
  kg_host -0.38 ns (33 endpoints), after three attempts. The first moved
  the prompt skid into a RAM and left -6.99 ns, because the kg_fifo
  instances kept in flops read every bit through one pointer register (319
  loads). The second gave kg_fifo a pointer copy per 32-bit slice, registered
  the unit events on entry and put the AXI write channel behind a register
  slice, and left -0.67 ns on a path from kg_acq's ready back into kg_acq
  through `acq_job_valid`. The third offers the job without that gate. Two
  paths are left. The measurement ring's coalescing takes the head delta of a
  head-write response, adds it to the unreported count, compares that with
  the limit and resets the timer in one cycle (22 levels from
  `u_dma.done_head_value` into `u_meas_ring.timer`, 10.4 ns; the second run
  mapped the same logic within the period). The head delta can be registered
  first. The submit decode reaches `acq_job_valid` 0.22 ns after the half
  period that the split leaves the output, so the offer can be registered.
  kg_meas meets the clock since its selects were replicated (+2.25 ns, from
  -41.36 ns), kg_lock (+0.20 ns) since its long paths were split, and so do
  kg_coh (+3.08 ns) and kg_code_mem (+0.35 ns). kg_loop meets it (+1.14 ns,
  from -0.41 ns) since the shared multiplier's operands are selected and
  registered a cycle ahead of the product, and kg_handover (+0.30 ns, from
  -0.31 ns) since its load command leaves from registers filled in the cycle
  before it is offered.
* The port budgets (`syn/budgets.tcl`) count an input as driven through
  logic whenever its driver in kg_top is more than a register, which was read
  from the driving units' RTL, and give such a port half the period unless
  the driver's arrival was measured. Only the outputs of kg_host, kg_coh,
  kg_loop, kg_handover and kg_code_mem are measured, and the measured values
  go stale when those units change. An input port drives its loads ideally
  in a unit's own run, while in kg_top a flop of the neighbour drives them,
  so a wide fanout behind an input is not timed.
* kg_corr takes 30.200 mm2 of standard cells (`make synth-kg_corr`, with
  16 engines from `make synth-kg_corr_engine`), over the architecture's
  budget of 25 mm2, and meets the clock (+0.22 ns, 0 endpoints). One NCO
  datapath now serves the four slots of an engine, the probe and snapshot
  tick compares are shared, and the advanced NCO state no longer keeps its
  rates. Before that kg_corr took 34.826 mm2 and 234,906 flops. Of the flat
  engine's 1.768 mm2, 0.625 mm2 are buffers that ABC puts
  in and 0.630 mm2 are its 12,863 flops, mostly per-slot state that the
  specification fixes (eight complex accumulators, a holding register and a
  snapshot copy per slot, and each slot's pending commands and used and
  advanced NCO states). kg_corr's own logic adds 1.912 mm2. The engine's
  slack holds with the flop delay on `tick_phase` and `sample` (see
  Synthesis). With the generic 0.4 of the period on those two as well it is
  -2.15 ns (93 endpoints, OpenSTA run by hand on the same netlist), because
  ABC drives `tick_phase`, which selects the slot of the shared NCO's first
  stage, through a long chain of buffers before `cmd_accept`. The late and stale counts are summed a cycle after
  the decision (were -0.48 ns into them from `sample`). kg_corr without its
  engines has +1.42 ns, from -395.15 ns when the collector's `pick_chan_q`
  drove 8,353 loads with no buffer. The read-out is now a one-hot AND-OR
  tree whose select is copied per 64-bit slice of the dump, the FIFO is one
  narrow FIFO per 32-bit slice and the snapshot read-out a walking one-hot
  select copied the same way, so that no flop in kg_corr drives more than 99
  loads. The command router grants only sources that were already waiting
  in the previous cycle (was -1.43 ns from a `*_cmd_valid` input to a
  `*_cmd_ready` output), and the seek's tap masks and each engine's snapshot
  tick are registered (the engine was -1.42 ns there).
* kg_fe -0.09 ns (1 endpoint, `make synth-kg_fe`, 7.3 CPU-minutes). The
  miss is one product of the second notch, z_im times u_re, formed in one
  cycle from a copy of z_im that drives 43 loads. Earlier runs gave
  -5.26 ns (host read address), then -2.96 ns (301 endpoints,
  the first notch's last-stage valid driving 360 loads, the notch squares,
  products and look-ups, and the decimator's `acq_code_rate` input). Each
  notch now forms its products, look-up, gradient and squares every cycle
  from its own copies of the operand registers, keeps its last-stage valid in
  three copies and adds the two squares of each power with the power sums.
  The decimator registers its code-rate word, and the DC filters of I and Q
  each have their own copy of the shift. An intermediate run, before the
  squares were split and the shift copied, gave -1.88 ns (50 endpoints,
  the squares and the DC estimate first). The products still take
  one cycle each, so a third copy of z or a two-cycle product would be the
  next step.
* kg_fe_e5a -0.33 ns (3 endpoints, `make synth-kg_fe_e5a`, 7.2
  CPU-minutes), with the same RTL as kg_fe less the decimator. Its worst
  path is the product z_re times u_re of the first notch, from a copy of
  z_re that drives 46 loads, so the same fix applies. The flow's memory check
  is raised for both runs, because the notch sine tables are case ROMs of
  512 x 17 bits (8,704 bits each).

* `make pnr` has not produced a layout. The first attempt on this design
  stopped in synthesis at the flow's memory check (an array of 12,288 bits
  kept in flops), which `make pnr` now raises. The second attempt was still
  in synthesis, in ABC's mapping of kg_top_small, after 105 minutes and 34
  CPU-minutes on a shared machine, so floorplan, the macro power grid,
  placement and routing have not been tried. `syn/pnr_sta.tcl` (setup and
  hold slack at both corners) and `syn/pnr_report.py` (those figures, area,
  utilization, power, DRC and antenna counts) have not yet had reports to
  read.
* `.ci/run` fits its budget on eight cores (19.6 minutes and 75
  CPU-minutes), but on a two-core machine it is estimated from those
  CPU-minutes at about 40 minutes, not measured. The end-to-end test alone
  takes 11.6 CPU-minutes of one core after the small build, so it sets the
  wall time on any machine.
* The top level simulates at about 2.0 CPU-seconds per millisecond of
  signal on a loaded machine (`make test-top_smoke_small`), so a flow of
  hundreds of milliseconds still costs several CPU-minutes or more.
  kg_coh_sync's matcher now counts and compares only while a search issues.
  In a `top_dme` profile built with `--prof-cfuncs` the whole unit takes
  0.65% of the run, where its stage 1 alone took 11% before. In a perf
  profile of the normal build no generated function takes more than 8%,
  and the leading ones hold the correlator engines' logic (kg_nco alone is
  6% of the `--prof-cfuncs` run, spread over many lines). Verilator's
  assertion-control lookups and the sampling for the concurrent assertions
  take about 9% together and the testbench's models about 1%, so no single
  construct is left whose removal would change the figure much.
* `make formal` fails on the code-RAM arbiter: it grants a request at most
  8G + 1 cycles after it is raised (proven at 10 and 17 requesters), one
  cycle over the kg_code specification's bound of 8G. An arbiter without the
  per-group candidate registers was proven to meet 8G but made `code_slot`
  fail (an E1 reader's code window ran empty while active), and was taken
  out again with the cause not found. The specification or the arbiter must
  change.
* The proofs run at small sizes and leave parts out (see the test plan,
  Proofs). The DMA ring proof covers one run without errors or restarts,
  and the kg_nco proof leaves out the command router.
* Coverage (`make coverage`): one functional bin is not hit, a notch event
  on E5a in `fe_notch_inside`, whose E5a notches never reach their
  convergence depth (9.03 dB) on its two tones. The figure leaves
  out the top-level tests, so kg_top has none. The test plan groups the 46
  uncovered blocks with their reasons.
* Mutant row 185 (kg_top passes the host command port's ready instead of
  its handshake to kg_handover's snoop) survives `top_smoke_small`.
  kg_corr_cmd raises a source's ready only once the source has waited a
  cycle, and kg_host holds a command until it is taken, so ready never comes
  without valid. The mutant sees each host command from the cycle it is
  offered instead of the cycle it is taken, a cycle or more early. It can
  only differ when a host command to the source is offered in the last
  cycles before a handover changes stage, for example while the load
  command waits at the command bus, and no test places one that closely.
  With the row applied, `top_e2e_short` (1,147 CPU-s with the small build)
  accepts both handovers and fails only its record check, with no valid E1
  record, as does the unmutated design, so it cannot judge the row.
* Mutant row 140 (kg_acq_array's OR tree reads one group past the last) is
  proven equivalent only as the tools here read an out-of-range index:
  Verilator returns zero and the synthesis front end wraps it to group 0.
  The language standard returns X, which the two-state unit tests cannot
  show, and Icarus cannot read `kg_pkg`.
* `make test-ram_macro` (the RAM wrappers on the SRAM macro models) needs
  the PDK and runs outside CI. The CI mutant rows leave out kg_top, whose
  rows survive `top_smoke_small` and would need a second top-level build.
* Rows 113 to 178 were drawn while other changes to their files were still
  being merged, so `python3 dv/scripts/mutants.py relocate` must be run
  after every merge that touches them.
