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
`trk_slip_detect`, `trk_fade_seeds`, `trk_scint_full` and `trk_jitter_full`.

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
| Fades of 200 ms and 25 dB on 192 noise seeds, 30 dB-Hz, every T_I of both bands | 11 slips, all flagged with the records across them invalid; phase lock back within 0.24 s. One E5a channel at 60 ms never reached track before its fades (see Known issues) | `make test-trk_fade_seeds` (outside CI) |
| E1 pull-in 0 and 180 degrees off, wrong secondary index | synced within 0.244 s, slew equal to the truth | `make test-trk_e1_pullin` |
| E1 started on a BOC side peak, ±0.5 chip, 30 and 40 dB-Hz, two seeds | main peak within 0.22 s, at most one half-chip slew, no reacquisition, no good verdict before | `make test-trk_side_peak` |
| False slips at 30 dB-Hz, 64 channels for 25 s, per T_I (both bands) | at most 0.17 in 1,000 windows (40 ms: 1 in 5,750), no coast | `make test-trk_slip_rate` (outside CI) |
| Slip detection at 30 dB-Hz, every T_I | half-cycle step and one-cycle ramp over max(20 ms, 2 T_I) flagged at every T_I, no false slip in 2,197 quiet windows | `make test-trk_slip` |
| Slip detection against the slip's duration, E5a at 30 dB-Hz, 16 events a point | half-cycle steps: every slip detected at every T_I. One-cycle ramps: 50 of 426 slips undetected, 43 of them at 1 to 10 ms (table below) | `make test-trk_slip_detect` (outside CI) |
| Window that orders the sync slew | not good, a snapshot before the slew applies is invalid | `make test-trk_sync_gap` |
| Load into a running channel at dump level, E5a and E1 at 45 dB-Hz, to -2,210 Hz and 0.05 chip | worst code error 0.027 and 0.014 chip after the load, against 0.030 and 0.020 chip after a stop and start, no old-generation command | `make test-trk_load` |
| False-alarm rate on 102,400 noise cells, three thresholds, decimator at the code rate of +5 kHz | 0.94 to 0.99 of exp(-B/2σ²) | `make test-acqv_false_alarm` |
| Detection against Marcum-Q at 40 and 30 dB-Hz, 2,478 trials each, decimator at the jobs' code rate | 0.761 against 0.764 (-0.003) and 0.468 against 0.447 (+0.021) | `make test-acqv_detect` |
| Detection at 0 and ±5 kHz against Marcum-Q, 16 rounds of 4 ms, 30 and 40 dB-Hz | 30 dB-Hz: 0.996, 0.997 and 0.997 ±0.003 against 1.000; 40 dB-Hz: 1.000 (354 trials each) | `make test-acqv_doppler` |
| Detection at +5 kHz and 30 dB-Hz with the satellite a quarter chip and half a Doppler step off a cell, for information | 0.000 of 472 trials in any of the four cells around it | `make test-acqv_doppler` |
| E1 decimator against the model's, 400,000 samples, 61 code-rate words | every sum exact | `make test-acq_decim` |
| Scintillation, five scenarios from S4 0.2 to 0.9, E1 and E5a at 30 and 40 dB-Hz, 64 channels for 3 s each, misses per 1,000 valid epochs (availability) | weak 0 (0.927), moderate 0 (0.921), mid 0.30 (0.875), strong 0.33 (0.792), severe 0.86 (0.726): 22 misses in 81,220, the worst 93.7 degrees | `make test-trk_scint_full` (outside CI) |
| Scintillation, severe scenario, eight channels for 3 s | no miss in 1,678 valid epochs (availability 0.699) | `make test-trk_scint` |
| Dump to command, 64 channels dumping in one tick | 2,124 cycles worst against 8,192 to the apply tick (100 us requirement: 9,600 cycles) | `make test-trk_latency` |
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
| Slip inside a 100 ms window at the top level | not run to the end, see Known issues | `make test-top_slip_validity` (outside CI) |
| Loop updates with every channel dumping in one tick, top level | eight channels: late count 0, so every update applied 2,048 ticks (85.3 us) after its dump (100 us requirement), every prompt and record arrived. 64 channels: not run | `make test-top_latency_small`, `make test-top_loop_latency` (outside CI) |
| E1 channel started on a side peak, 40 dB-Hz, top level | started 0.5 chip ahead and 0.5 chip behind the signal: one slew each within 38 ms, 0.028 and 0.030 chip from the truth at 120 ms (305 CPU-s) | `make test-top_side_peak` (outside CI) |
| Cold search of the whole E1 code at the top level, 256 lanes, ±5.3 kHz, 1 ms by 8 rounds, 40 dB-Hz at +4 kHz with its cell in the last of 32 batches | detected on the placed cell and verified 2 of 2: 34 dwells, 278.1 ms from submission to verified result, Doppler within 1 Hz, channel loaded with the next generation (21 CPU-minutes of simulation, 7 to build) | `make test-top_acq_cold_full` (outside CI) |
| Cold E1 search at the top level, 40 dB-Hz at +4.1 kHz, four batches of 32 lanes | detected and verified 0.34 half chip and 66.7 Hz from the truth, active channel loaded with the next generation (358 CPU-s) | `make test-top_acq_cold` (outside CI) |
| End-to-end flow, 45 dB-Hz, T_I 4 ms, 295 ms of signal | aided search 0 half chips and 88 units (0.5 Hz) from the truth, load starts the idle E1 channel, phase lock by 57 ms, sync by 161 ms, handover across the E1 secondary wrap starts the idle E5a channel, E5a phase lock by 200 ms and sync by 270 ms; idle-loaded channels within 0.030 chip of the truth, every E5a prompt on the truth's secondary chip. The E5a channel loaded while active fails, see Known issues (791 CPU-s of simulation) | `make test-top_e2e_short` |
| Host submit to a full acquisition queue | refused in `ACQ_STATUS` with the queue-full event (`STATUS` bit 19), nine results in order | `make test-top_acq_refuse` |
| Channel reacquisition job behind a full queue | held while the queue is full, served after the nine host jobs, no job from the E5a channel (408 CPU-s) | `make test-top_acq_queue` (outside CI) |
| Mutants, rows 1 to 188 (at least three per module, two for kg_rst_sync, which has only two lines the operators apply to) | rows 1 to 42 run again: 38 of 40 killed by their own test, row 1 proven equivalent, row 17 waived. Rows 43 to 178 run again (135 rows, 3,859 CPU-s, two at a time): 117 killed by their own test, 6 by new tests, 10 proven equivalent (row 140 with a caveat), 1 waived (row 101), row 54 survived (see Known issues). Rows 184 to 188 (kg_top, kg_rst_sync, 263 to 367 CPU-s each): 2 killed by their own test, 1 by a new test, 1 proven equivalent, row 185 open (see Known issues) | `make mutants-all` (outside CI) |
| Mutants in CI | the 40 rows of `dv/mutants/ci.txt` (every unit but kg_top): all killed, 277 CPU-s with one at a time and row 187's objects already in the compiler cache; about 8.7 CPU-minutes estimated without them (row 187 alone took 263 CPU-s on its first run) | `make mutants` |
| Proofs | kg_fifo and the AXI4-Lite slave proven (unbounded, PDR); DMA ring pointers hold to depth 16 (bounded); the code-RAM arbiter's 8G wait bound fails (see Known issues) | `make formal` (outside CI) |
| Proof properties in simulation | hold over 200,000 random cycles with resets | `make test-formal_sim` |
| Coverage of the unit tests, per unit (target 90 % of lines) | lines 93.5 % (acq, host) to 100 % (code, common), branches 92.7 to 100 %, port toggles 51 to 97 %; 60 of 150 register bins in `host_unit`. Unit tests only | `make coverage` (outside CI) |
| Corner cases, each counted and required non-zero | NCO write on an epoch 11, all 8 slots dumping in one tick 6, blanking across a dump 1, Doppler through zero 12 (dump level); secondary boundary at handover 2 (unit level) | `make test-engine_cmd_epoch`, `test-engine_all_dump`, `test-engine_blank`, `test-engine_doppler_zero`, `test-handover_unit` |
| Testbench register package against `sw/kg_regs.h` | 576 constant and macro values equal in C and SV | `make test-regs_pkg` |
| Top-level build, small configuration, cold compiler cache, two compile jobs, loaded machine | 7.4 CPU-minutes and 16 minutes wall (21.3 CPU-minutes and 42 minutes before the scenarios were split into their own initial blocks) | `make build/top/small/Vtb_top` |
| Top-level simulation speed, small configuration, loaded machine | 2.8 CPU-seconds per millisecond of signal (38 ms in 106 CPU-s, 8.8 CPU-s/ms before the AXI4-Lite host model change); `top_dme` 2.9, `top_rings` 2.7 | `make test-top_smoke_small` |
| `.ci/run` on eight cores, clean clone, empty HOME | lint 0.6, elab 1.1, tests 17.9 (70 tests, 66 pass and 4 known failures, 74.3 CPU-minutes, `top_e2e_short` the longest at 13.8), mutants 1.3 (39 rows, all killed, 8.5 CPU-minutes): 21 minutes wall and 85 CPU-minutes in all | `bash .ci/run` (per-stage times on its output) |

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
kg_acq alone holds about 171,000 flops. kg_acq and kg_corr do not go through
one flat run either, so one lane (`kg_acq_lane`) and one engine
(`kg_corr_engine`) are synthesized on their own and black-boxed in their
unit. Those two units stop after Yosys and OpenSTA alone times their
netlists, because the layout database needs a LEF view of every instance.
Their rows add every instance of the part and take the worse slack of the
two runs, and the paths between a unit and its parts are not timed. kg_fe is
the E1 instance, with its decimator.

The slack is pessimistic in one way and optimistic in another. ABC puts a
buffer after most gates and no net is buffered for fanout yet, both of which
placement reworks, while wires add no delay here. The logic-level column
counts the gates of the worst path without buffers and inverters. A macro
read alone takes 6.4 ns at this corner (RM_IHPSG13_1P_512x64 clock to
output), so logic behind a macro output must wait for the next register.

Last runs of `make synth-MODULE` (each unit alone, kg_acq and kg_corr after
`make synth-kg_acq_lane` and `make synth-kg_corr_engine`), tabled by
`python3 syn/report.py`. kg_acq, kg_corr, kg_coh, kg_disc, kg_loop, kg_lock,
kg_meas and kg_host were run on this design, and kg_handover on the same
design with its probe tick registered in another branch. The rows marked as
an earlier run were not repeated here, and the block total adds them and
kg_handover to the total of this run.

| Unit | Cells | Flops | Std area (mm2) | Macros | Macro area (mm2) | WNS (ns) | TNS (ns) | Failing endpoints |
|---|---:|---:|---:|---:|---:|---:|---:|---:|
| kg_acq (256 x kg_acq_lane black-boxed) | 856,561 | 171,404 | 16.392 | 2 | 0.404 | -4.87 | -477.6 | 1,110 |
| kg_corr (16 x kg_corr_engine black-boxed) | 2,466,197 | 232,907 | 33.788 | 0 | 0.000 | -395.15 | -281853.1 | 17,558 |
| kg_fe (earlier run, before the AGC blanking limit and the decimator's code-rate word) | 7,659 | 1,246 | 0.134 | 0 | 0.000 | 1.99 | 0.0 | 0 |
| kg_code_mem (earlier run) | 5,033 | 776 | 0.083 | 2 | 0.990 | 0.33 | 0.0 | 0 |
| kg_coh | 21,038 | 2,516 | 0.327 | 1 | 0.150 | 3.59 | 0.0 | 0 |
| kg_disc | 96,467 | 5,031 | 1.169 | 0 | 0.000 | -1.56 | -18.8 | 31 |
| kg_loop | 67,527 | 6,131 | 0.964 | 1 | 0.150 | 0.07 | 0.0 | 0 |
| kg_lock | 89,589 | 6,791 | 1.116 | 1 | 0.150 | -2.11 | -2075.4 | 1,510 |
| kg_handover (registered probe tick) | 21,025 | 2,667 | 0.340 | 0 | 0.000 | 0.73 | 0.0 | 0 |
| kg_meas | 139,549 | 13,627 | 2.020 | 12 | 1.800 | -41.36 | -385198.1 | 9,706 |
| kg_host | 196,563 | 27,902 | 3.239 | 5 | 0.683 | -102.38 | -16411.4 | 391 |
| total of the block | 3,967,208 | 470,998 | 59.572 | 24 | 4.327 | -395.15 | | |

| Module | Worst path start | Worst path end | Slack (ns) | Logic levels |
|---|---|---|---:|---:|
| kg_acq | `u_map.u_ram_low.g_macro_4096x8.u_macro` | `u_map.written[12]$_DFF_P_` | -4.87 | 21 |
| kg_acq_lane | `bcast[23]` | `dump_i[19]` | -0.44 | 3 |
| kg_corr | `u_collector.pick_chan_q[0]$_DFFE_PP_` | `u_collector.read_q[0]$_DFFE_PP_` | -395.15 | 4 |
| kg_corr_engine | `cfg[134]` | `u_seek.u_seek.ahead[383]$_DFFE_PP_` | -1.83 | 23 |
| kg_fe (earlier run, before the AGC blanking limit and the decimator's code-rate word) | `param[232]` | `u_dc_q.estimate[20]$_DFFE_PN0P_` | 1.99 | 17 |
| kg_code_mem (earlier run) | `u_code_ram.g_macro_8192x32.u_macro` | `host_rsp[28]$_SDFF_PN0_` | 0.33 | 3 |
| kg_coh | `u_state_ram.g_macro_512x64.u_macro` | `old_state[0]$_DFF_P_` | 3.59 | 0 |
| kg_disc | `u_cordic.vec_q[1][154]$_DFFE_PP_` | `u_cordic.vec_q[1][247]$_DFFE_PP_` | -1.56 | 34 |
| kg_loop | `cycle_q[2]$_DFFE_PN0P_` | `mul_q[33]$_DFFE_PN0P_` | 0.07 | 28 |
| kg_lock | `u_est.ratio_bits_q[15]$_DFFE_PN0P_` | `u_est.scaled_q[72]$_DFFE_PN0P_` | -2.11 | 33 |
| kg_handover (registered probe tick) | `source_q[3]$_DFFE_PN0P_` | `cmd[297]` | 0.73 | 23 |
| kg_meas | `order[115]$_DFF_PN0_` | `u_valid.row_good[79]$_DFF_PN0_` | -41.36 | 16 |
| kg_host | `u_prompt_skid.rd_ptr[0]$_DFFE_PN0P_` | `u_prompt_skid.u_ram.rd_data[0]$_DFFE_PP_` | -102.38 | 4 |

## Known issues

Failing tests stay in the suite and are listed in
`dv/tests/known_failures.txt`, which `make test` reads. Each item below is
open design or verification work.

Tracking and integrity:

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

* `top_e2e_short` (in `make test`) passes every step of the flow, but the
  E5a channel that was active (started rough) when its handover load came
  drifts from 0.150 to 0.180 chip off the truth over its last 72 ms, against
  the checker's 0.15 chip, while the idle channel loaded by the same kind of
  handover holds within 0.030 chip. The record at the end is flagged valid
  while 0.180 chip off, so this is a bad measurement reported as good. The
  cause has not been located. A load into a running channel at dump level
  (`make test-trk_load`, one E5a and one E1 channel loaded while tracking
  noise, against two stopped and started) leaves no old state: the loaded
  channels hold within 0.027 and 0.014 chip. Two causes remain open: the
  active E5a channel may ask kg_handover for a load of its own through its
  partner, and the first dump after a load into an active slot may carry the
  old code rate. The test
  takes 13.2 CPU-minutes of simulation, above the 10 we aim at for one CI
  test, because the two secondary syncs need 100 ms of signal each.
* `top_e2e` (48 dB-Hz, in `make test-long`) has not been run on the current
  design.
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

* Timing at 96 MHz is not met before placement in these units
  (`make synth-MODULE`):
  kg_disc -1.56 ns (31 endpoints), a CORDIC stage in which the sign of y
  drives 92 loads with no buffer (2.2 ns) before the 37-bit addition, 34
  levels. Registering the selected operands removed the first form's worst
  path (-0.84 ns, the seven-way select and the 52-bit negation); the stage
  itself has not been split.
  kg_lock -2.11 ns (1,510 endpoints). Its first run gave -20.13 ns, most
  of it from one flop of the window's channel number selecting the state of
  all 64 channels, and the channel is now held one-hot and the estimates
  take a cycle each. The worst path is now one shift-and-add step of the
  noise scaling on a T_I change (33 levels into `u_est.scaled_q`), then the
  state machine's decision into the per-channel flags (-2.00 ns into
  `misc_b_new_q`). The scaling step can be split over two cycles and the
  decision needs a cycle of its own.
  kg_meas -41.36 ns (9,706 endpoints) and kg_host -102.38 ns (391
  endpoints), almost all of it one register driving a flop array's read
  multiplexers with no buffer (968 loads, 38.9 ns, and 2,291 loads, 92.6 ns),
  followed by 16 and 4 levels.
  kg_acq -4.87 ns (1,110 endpoints with its lanes), the noncoherent map's
  4096x8 macro read (8.8 ns clock to output) followed by 21 levels into
  `u_map.written`, so that read needs a register like kg_coh's. One lane
  alone (`make synth-kg_acq_lane`) gives -0.44 ns from the `bcast` input to
  the `dump_i` output, a path through the lane under the generic budgets.
  kg_corr -395.15 ns (17,558 endpoints with its engines), the collector's
  `pick_chan_q` driving 8,353 loads with no buffer (337 ns), then 4 levels.
  One engine alone (`make synth-kg_corr_engine`) gives -1.83 ns from the
  `cfg` input, with the generic input delay of 0.4 of the period, into the
  seek unit, 23 levels.
  Because nets are not buffered for fanout before placement, the figures of
  kg_corr, kg_meas and kg_host say little about their logic. Every unit is
  timed with the same budget of 0.4 of the period on each input and output,
  not with the delays that kg_top gives it. Apart from kg_lock, none of these paths has
  been pipelined. kg_coh (+3.59 ns), kg_loop (+0.07 ns) and kg_handover
  (+0.73 ns, with its probe tick registered) now meet the clock.
* kg_fe has not been synthesized since the AGC's blanking limit and the
  decimator's code-rate word were added, so its row is from the earlier RTL.
* `make pnr` has not produced a layout. The first attempt on this design
  stopped in synthesis at the flow's memory check (an array of 12,288 bits
  kept in flops), which `make pnr` now raises. The second attempt was still
  in synthesis, in ABC's mapping of kg_top_small, after 105 minutes and 34
  CPU-minutes on a shared machine, so floorplan, the macro power grid,
  placement and routing have not been tried. `syn/pnr_sta.tcl` (setup and
  hold slack at both corners) and `syn/pnr_report.py` (those figures, area,
  utilization, power, DRC and antenna counts) have not yet had reports to
  read.
* `.ci/run` fits its budget on eight cores (21 minutes and 85 CPU-minutes),
  but on a two-core machine it is estimated from those CPU-minutes at about
  45 minutes. The end-to-end test alone takes 13.8 CPU-minutes of one core
  after the small build, so it sets the wall time on any machine.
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
* `make formal` fails: the code-RAM arbiter grants a request at most 8G + 1
  cycles after it is raised (proven at 10 and 17 requesters), one cycle over
  the kg_code specification's bound of 8G. The counterexample lines up one
  group's eight requesters behind each other. `code_mem` measures at most
  8G because its traffic never meets that order. The specification or the
  arbiter must change.
* Not proven yet: a slot's command rules and kg_nco's phase accumulation
  (the engine tests cover them). The DMA ring proof is bounded to 16 cycles,
  one run without errors or restarts.
* Coverage: the figure covers the unit tests only, and the testbenches have
  covergroups only for the register map (`host_unit`). The other functional
  bins of the test plan (command pairs in one tick, T_I steps, lock states
  and transitions, acquisition job kinds, ring wrap under backpressure,
  front-end events) are not built.
* Mutant row 54 (kg_host) survived `host_unit` in the last run of rows 43
  to 178, after an earlier kill. It has not been looked into.
* Mutant row 185 (kg_top passes the host command port's ready instead of
  its handshake to kg_handover's snoop) survives `top_smoke_small`. It only
  shows in an accepted handover whose source took the last host command.
  `top_e2e_short`, the CI test with accepted handovers, fails on the
  unmutated design (its known failure), so it cannot judge the row.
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
* The corner cases run at dump level (engine array) and unit level
  (kg_handover), not at the top level. The blanking case drives the
  engines' blank flags directly, not through kg_fe.
