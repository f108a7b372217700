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
`make mutants`. `make test-NAME` runs one test, and the test plan is in
`doc/verification.rst`. Two top-level tests need 15 to 20 minutes each and
run in `make test-long`, outside CI: `top_e2e` and `top_slip_validity`.
`acqv_doppler` runs there too, for several minutes.
`doc/verification.rst`. Five top-level tracking tests need hundreds of
milliseconds of signal and run in `make test-long`, outside CI: `top_e2e`,
`top_e2e_short`, `top_slip_validity`, `top_side_peak` and `top_loop_latency`.
`make mutants`, printing the wall and CPU time of each. `make test` prints
every test's wall and CPU seconds on its result line. `make test-NAME` runs
one test, and the test plan is in `doc/verification.rst`. Two top-level
tests need 15 to 20 minutes each and run in `make test-long`, outside CI:
`top_e2e` and `top_slip_validity`.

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
  restarts, sample and pulse counters), DC removal, requantization to ±7, ADC
  histograms, AGC that counts no blanked sample and the E1 decimator to
  4.092 MSPS.
  extra sample counting, DC removal, two adaptive complex notch filters per
  band (LMS frequency step, programmable pole radius, power window with
  convergence and loss events), requantization to ±7, ADC histograms, AGC
  and the E1 decimator to 4.092 MSPS.
* 16 correlator engines of four slots: 32-bit carrier and code NCOs,
  seven complex correlators plus the first-half prompt, BOC(1,1) per tap,
  24-bit saturating dumps, separate pending registers for rates, slews,
  loads and stops, 8-bit generations, probes and snapshots.
* E1 codes from an 8192x32 code RAM behind a two-level round-robin arbiter,
  E5a codes from host-programmed LFSR pairs with an eight-step seek.
* Tracking pipeline: secondary-code wipe-off and coherent extension to
  100 ms, secondary sync on every rotation and its complement, CORDIC
  discriminators (ATAN2, FLL, VEMLE, EMLE), window verdicts before the loop,
  second- and third-order PLL and first- and second-order DLL with a
  generated coefficient table, coasting, slip and side-peak detection,
  T_I stepping, E1 reacquisition jobs and E5a handover requests.
* Acquisition with 256 lanes and 16 Doppler slots, a replica that follows
  the code Doppler of the search's centre, CFAR threshold after the last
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
| Coherent sums and rate commands against the Python model | 6,788 windows and 6,656 commands bit-exact | `make test-trkpipe_coh`, `make test-trkpipe_loop` |
| Discriminator error | at most 0.94 LSB against a 2 LSB bound | `make test-trkpipe_disc` |
| Float64 loop model against the fixed-point loop | within 0.51 NCO units | `make test-trkpipe_loop` |
| E5a acceptance, 30 dB-Hz, -0.8 Hz/s from 2 kHz, 3 Hz error, 5 s | see Known issues | `make test-trk_e5a_ti` |
| Phase lock after a 200 ms fade 25 dB deep | regained within 0.1 s, no reacquisition, no slip | `make test-trk_fade` |
| E1 pull-in 0 and 180 degrees off, wrong secondary index | synced within 0.104 s, slew equal to the truth | `make test-trk_e1_pullin` |
| E1 started on a BOC side peak, ±0.5 chip, 30 and 40 dB-Hz, two seeds | main peak within 0.22 s, at most one half-chip slew, no reacquisition, no good verdict before | `make test-trk_side_peak` |
| False slips at 30 dB-Hz, 64 channels for 25 s, per T_I (both bands) | at most 0.72 in 1,000 windows (20 ms: 5 in 6,900); none at 1, 4 and 60 to 100 ms | `make test-trk_slip_rate` (outside CI) |
| Slip detection at 30 dB-Hz, every T_I | half-cycle step flagged at every T_I, one-cycle ramp at 20 to 100 ms only (see Known issues) | `make test-trk_slip` |
| Window that orders the sync slew | not good, a snapshot before the slew applies is invalid | `make test-trk_sync_gap` |
| Scintillation, five scenarios from S4 0.2 to 0.9, E1 and E5a at 30 and 40 dB-Hz, 64 channels for 3 s each | 63 misses in 81,335 valid epochs (0.77 in 1,000); severe alone 43 in 13,953 | `make test-trk_scint_full` (outside CI) |
| Scintillation, severe scenario, eight channels for 3 s | no miss in 1,647 valid epochs | `make test-trk_scint` |
| Dump to command, 64 channels dumping in one tick | 2,098 cycles worst against 8,192 to the apply tick (100 us requirement: 9,600 cycles) | `make test-trk_latency` |
| PLL jitter against the coherent expression, 25 to 40 dB-Hz | see Known issues | `make test-trk_jitter` |
| False-alarm rate on 102,400 noise cells, three thresholds | 0.98 to 0.99 of exp(-B/2σ²) | `make test-acqv_false_alarm` |
| Detection against Marcum-Q at 40 and 30 dB-Hz, 2,478 trials each | 0.754 against 0.764 (-0.010) and 0.475 against 0.447 (+0.028) | `make test-acqv_detect` |
| Detection at ±5 kHz against 0 Hz, 16 rounds of 4 ms at 30 dB-Hz | 0.886 and 0.891 against 0.996 (0.712 and 0.661 with the replica at the nominal rate), see Known issues | `make test-acqv_doppler` (outside CI) |
| Noncoherent map against the model, 256 lanes | 4,096 cells bit-exact | `make test-acqv_map_full` |
| Discriminator throughput | 32 cycles per channel | `make test-disc_unit` |
| Notch filters against the Python model, two in series | 143,991 records bit-exact | `make test-fe_notch` |
| Notch convergence to a 30 dB depth, 40 dB tone, step shift 6 | 5,232 samples against 4,971 predicted | `make test-fe_notch` |
| C/N0 with a CW tone 40 dB over the noise, after notch convergence | see Known issues | `make test-top_cw`, `make test-top_cw_sweep` (outside CI) |
| Code RAM arbiter wait, 66 requesters | 72 cycles worst, equal to its bound | `make test-code_mem` |
| Blanking against the Python front-end model | 18,490 released samples equal, hand-worked runs in 8 pattern periods and after a reset in mid-pulse | `make test-fe_blank` |
| AGC after a 10 dB step (0.75 dB per gain step, windows of 2^11 ticks) | settled in 13 windows against 15 | `make test-fe_blank` |
| AGC with a CW tone, and with blanked pulses (duty 0.0875) | mean gain 38.2 and 47.0, expected 38 and 47 | `make test-fe_blank` |
| Blanking counters at the top level, DME-like pulse pairs on both bands, 8 ms | equal to the Python front-end model on the same ADC codes | `make test-top_dme` |
| C/N0 with DME-like pulse pairs, 40 dB-Hz, 100 ms, blanking on, against the clean run less 10 log10(1 - d), limit 0.5 dB | E1 +0.09 dB (d = 0.0426), E5a -0.08 dB (d = 0.0410); blanking off -1.13 and -1.20 dB from the clean run | `make test-top_dme_long` (outside CI) |
| Records under random AXI stalls and out-of-order responses | no gap or duplicate | `make test-host_unit`, `make test-top_smoke_small`, `make test-top_rings` |
| Code and carrier phase in channel records against the generator's truth (loop gains zero) | equal in every bit | `make test-top_smoke_small` |
| Eight channels dumping in one tick | all prompt records arrive | `make test-top_prompt_burst` |
| Slip inside a 100 ms window at the top level | not run to the end, see Known issues | `make test-top_slip_validity` (outside CI) |
| Loop updates with every channel dumping in one tick, top level | eight channels: late count 0, so every update applied 2,048 ticks (85.3 us) after its dump (100 us requirement), every prompt and record arrived. 64 channels: not run | `make test-top_latency_small`, `make test-top_loop_latency` (outside CI) |
| E1 channel started on a side peak, 40 dB-Hz, top level | code phase started 0.5 chip behind the signal: one slew within 38 ms, 0.021 chip from the truth at 120 ms. Started 0.5 chip ahead: see Known issues | `make test-top_side_peak` (outside CI) |
| Slip inside a 20 ms window at the top level | covering records invalid, slip count up | `make test-top_slip_validity` (outside CI) |
| Cold E1 search at the top level, 40 dB-Hz at +4.1 kHz, four batches of 32 lanes | detected and verified 0.34 half chip and 100 Hz from the truth, channel loaded with the next generation | `make test-top_acq_cold` (outside CI) |
| Host submit to a full acquisition queue | refused in `ACQ_STATUS`, nine results in order, no queue-full event, see Known issues | `make test-top_acq_refuse` |
| Channel reacquisition job behind a full queue | held while the queue is full, served after the nine host jobs, no job from the E5a channel | `make test-top_acq_queue` (outside CI) |
| Mutants | see `doc/verification.rst`, Mutants | `make mutants` |
| CPU time of the CI run, loaded machine | about 78 CPU-minutes (tests 61.8, mutants 14.4, lint and elab 2.2 from an earlier run) | `bash .ci/run` stages, measured as in `doc/verification.rst`, Suite and CI time |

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
| kg_handover | 10,043 | 490 | 0.130 | 0 | 0.000 | -1.78 | -13.8 | 14 |
| total | 160,784 | 11,525 | 2.244 | 4 | 1.290 | -1.78 | | |

| Unit | Worst path start | Worst path end | Slack (ns) | Logic levels |
|---|---|---|---:|---:|
| kg_fe | `param[232]` | `u_dc_q.estimate[20]$_DFFE_PN0P_` | 1.99 | 17 |
| kg_code_mem | `u_code_ram.g_macro_8192x32.u_macro` | `host_rsp[28]$_SDFF_PN0_` | 0.33 | 3 |
| kg_coh | `u_state_ram.g_macro_512x64.u_macro` | `sums_q[4][35]$_DFFE_PP_` | -0.86 | 18 |
| kg_loop | `txn_q[471]$_DFFE_PN0P_` | `aid_low_q[46]$_DFFE_PN0P_` | -0.15 | 22 |
| kg_handover | `time_now[6]` | `probe_req[31]` | -1.78 | 16 |

## Known issues

Failing tests stay in the suite and are listed in
`dv/tests/known_failures.txt`, which `make test` reads.

* `trk_e5a_ti`: the E5a acceptance holds lock on seven of the eight
  integration times. The 10 ms channel starts a false coast after settling
  on seed 1, because two single-window C/N0 estimates read low at a window
  SNR of 10 dB.
* `trk_jitter`: PLL jitter is outside 15% of the reference thesis's coherent
  expression at some points (E5a 25 dB-Hz at 20 ms, E1 30 dB-Hz at 80 ms),
  and the E1 80 ms channel at 25 dB-Hz drops to reacquisition.
* `top_e2e` (in `make test-long`): the aided search detects, verifies and
  loads the E1 channel, which reaches phase lock, but the prompt phase then
  stays between -55 and -21 degrees and the channel never leaves pull-in, so
  the handover and E5a steps of the end-to-end flow have not run at the top
  level. The same channel started on the truth leaves pull-in normally.
* The 100 ms slip-validity case has not run at the top level (about 25
  minutes of simulation). `meas_unit` covers the rule at unit level.
  `top_e2e_short` (45 dB-Hz, T_I target 4 ms) stops at the same step: phase
  lock at 56 ms, then synced but still in pull-in without phase lock at
  256 ms.
* `top_slip_validity` (in `make test-long`) has not run to the end at
  T_I = 100 ms. It needs 790 ms of signal (about 65 CPU minutes), because
  T_I climbs two windows a step after the 100 ms secondary sync. A first run
  with the slip at 399 ms found the channel still at 80 ms. `meas_unit`
  covers the rule at unit level.
* `top_side_peak` (in `make test-long`): an E1 channel whose code phase
  starts 0.5 chip ahead of the signal is pulled by its DLL to about +0.24
  chip, where both VE and VL exceed the prompt, and then slews half a chip
  toward VE, away from the main peak, to +0.69 chip. The kg_lock section does not say which side counts when both
  taps exceed the prompt. The channel started 0.5 chip behind is fine. On
  seed 2 the channel started ahead makes no slew, and its DLL alone pulls it
  to +0.09 chip in 110 ms.
* `top_loop_latency` (64 channels at the shipped size, in `make test-long`)
  has not been run. Its eight-channel version passes in `make test`.
* A register read's R channel answers three edges after AR, where the
  kg_host section of the specification says two cycles.
* The two notch filters are not built, so the CW interference acceptance
  (requirements use case 4) has no test.
* Blanking whose trigger fires on noise at the AGC's operating point (2 of 4
  at a target of 205/4096) makes the AGC raise the gain until nearly every
  sample is blanked, because blanked samples leave its count. The trigger
  must be set to stay quiet on noise (4 of 4 there). Nothing in the design
  prevents the runaway.
* Saturation-triggered blanking is not built.
* `top_cw` and `top_cw_sweep` (CW acceptance, requirements use case 4):
  with a tone 40 dB over the noise in the 24 MHz band, the E5a C/N0 after
  the notch converges is 13.4 to 14.5 dB below the clean run in the 45 ms
  sweep (17.6 dB without the notch), against a 1 dB limit. The notch sits
  on the tone and its output is within 0.7 dB of the ADC's quantization
  noise, so the loss arises in the 4-bit ADC at the emulated AGC level, as
  the architecture's review predicted. Two tones at 40 dB lose 29 dB. The
  1 dB limit holds up to a tone 15 dB over the noise (0.75 dB) and not at
  20 dB (2.3 dB).
* `fe_unit` runs with the notches off, and no test compares `kg_fe`'s
  samples with the notches on against the model bit for bit (the notch
  itself is compared in `fe_notch`).
* `top_acq_refuse` and `top_acq_queue` (in `make test-long`): a host submit
  refused by a full acquisition queue sets `ACQ_STATUS` bit 0 but never
  `STATUS` bit 19. The specification has kg_host offer a job only while the
  queue is ready and kg_acq pulse the event only for a refused offer, so the
  two sections disagree.
* The top-level cold search covers four batches, not the whole code, and
  the specification defines no E5a job from the host, so none is tested.
* The nominal E1 code rate given for kg_acq parameter word 1
  (183,072,768) is 1.2 ppm below 1.023 MHz over 24 MHz (183,072,981), found
  by reasoning. The DLL removes the difference after a load.
* Blanking and the two notch filters are not built, so the CW interference
  acceptance (requirements use case 4) has no test.
* `.ci/run` takes about 28 minutes on eight cores (19 for the tests, 9 for
  the mutants), over the ten-minute aim.
* Blanking and the two notch filters are not built, so the CW interference
  acceptance (requirements use case 4) has no test.
* `.ci/run` comes to about 78 CPU-minutes (lint and elab 2.2, tests 61.8,
  mutants 14.4), over the 60 planned for the present suite, so about 22
  of the 100-CPU-minute limit are left for new tests. The two top-level smoke
  builds take 28 of them. The eight-core wall time has not been measured
  since the compiler cache and the other changes in `doc/verification.rst`,
  Suite and CI time.
* The coverage and formal targets are not set up. `make synth` and
  `make pnr` have not completed: the flow's read of the SRAM macros' Verilog
  views stops elaboration. No timing or area figure exists.
* `trk_slip`: a one-cycle slip that the signal completes within a few
  windows is not flagged at T_I of 1, 4 and 10 ms (seed 1). There the loop
  loses the cycle on a one-cycle ramp over 20 ms at 30 dB-Hz and kg_lock's
  averaged phase test does not see it. At 20 ms it was flagged in one run
  and missed in another. Half-cycle steps are
  flagged at every T_I, and no window flags a slip without one.
* E1 alone at 30 dB-Hz and T_I of 12 to 40 ms flags 1.0 to 1.2 false slips
  per 1,000 windows in `trk_slip_rate`, nearly all at the exit of a false
  coast (the first window after a coast reports a possible slip). The two
  bands together stay below 1 in 1,000 at every T_I.
* A host command to a handover source that the command bus takes in the
  last 512 ticks before n1 and that applies at or before n1 is not caught
  by kg_handover.
* `acqv_doppler` (in `make test-long`): at ±5 kHz with 16 rounds of 4 ms,
  detection at 30 dB-Hz is 0.11 below the 0 Hz rate. The replica follows the
  code Doppler in whole quarter chips, so a moving code sits up to an eighth
  of a chip off its lane.
* The coverage and formal targets are not set up.
* `make synth` has not produced every unit: kg_acq, kg_corr_engine, kg_disc,
  kg_lock, kg_meas, kg_host had not finished when the last run was stopped
  (the machine was shared and ABC ran slowly), and kg_corr at 16 engines had
  run out of the 5 GB address-space limit set for that run, in technology
  mapping after 54 minutes. The block therefore has no total area or worst
  slack yet.
* Timing at 96 MHz is not met before placement in 3 of the synthesized
  units: kg_coh -0.86 ns (`u_state_ram.g_macro_512x64.u_macro` to
  `sums_q[4][35]$_DFFE_PP_`, 18 levels); kg_loop -0.15 ns
  (`txn_q[471]$_DFFE_PN0P_` to `aid_low_q[46]$_DFFE_PN0P_`, 22 levels);
  kg_handover -1.78 ns (`time_now[6]` to `probe_req[31]`, 16 levels). See
  Synthesis for how these figures are taken. A path from an input port to an
  output port has only 20% of the period here, because the unit constraints
  give 40% to each side.
* kg_disc with the first pipelined CORDIC (eight stages of two
  micro-rotations) gave -5.84 ns from one CORDIC stage to the next (40
  levels, `make synth-kg_disc` on that form). The second form (16 stages of
  one) had not finished synthesis.
* `make pnr` (kg_top_small with the macros black-boxed and the macro power
  grid of `syn/pdn.tcl`) passed elaboration but had not finished synthesis
  at the end of the last run, so floorplan and the power grid have not been
  tried.
* A channel configuration commit applies at once, not at the channel's next
  T_I boundary.
* A window that declares secondary sync gets a good verdict although its
  slew applies 2,048 ticks later, so a 10 ms snapshot in that gap could be
  valid with the old secondary index (found by reasoning, no test).
* At one-epoch T_I and 30 dB-Hz the 60-degree test flags most windows as
  slips, so those windows are invalid.
* kg_coh drops stale dumps without counting them.
* The handover guard against a rate update between n0 and n1 does not cover
  a host command written to the source with its own apply tick.
* kg_acq does not follow code Doppler within a dwell (about 0.2 chip after
  16 rounds of 4 ms at 5 kHz).
