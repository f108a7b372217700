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

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | design, one folder per unit, `.f` file lists (`rtl/kg_top.f` for the whole block) |
| `dv/` | testbenches, the Python reference models, scripts, the mutant table |
| `doc/` | specification (`interface.rst`, `registers.rst`, `units/`), architecture, design review, verification |
| `syn/` | OpenROAD flow set-up for the reduced configuration |
| `sw/` | C register header `kg_regs.h` |

## Features

* Two front ends with capture aligned to the first E1 strobe, missing and
  extra sample counting, DC removal, requantization to ±7, ADC histograms,
  AGC and the E1 decimator to 4.092 MSPS.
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
* Acquisition with 256 lanes and 16 Doppler slots, CFAR threshold after the
  last write, cold and aided zig-zag searches, M-of-N verification and
  channel loads.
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
| E1 start as an aided search leaves it (±0.25 chip, ±41.7 Hz) | 23 of 24 channels track with the true secondary index within 0.61 s, one at 1.06 s (see Known issues) | `make test-trk_acq_start` |
| Phase lock after a 200 ms fade 25 dB deep | regained within 0.092 s, no reacquisition, no slip (seed 1) | `make test-trk_fade` |
| E1 pull-in 0 and 180 degrees off, wrong secondary index | synced within 0.244 s, slew equal to the truth | `make test-trk_e1_pullin` |
| E1 started on a BOC side peak, ±0.5 chip, 30 and 40 dB-Hz, two seeds | main peak within 0.22 s, at most one half-chip slew, no reacquisition, no good verdict before | `make test-trk_side_peak` |
| False slips at 30 dB-Hz, 64 channels for 25 s, per T_I (both bands) | at most 0.50 in 1,000 windows (80 ms: 2 in 4,018), no E1 false coast at 12 to 40 ms (run before the DLL gain change) | `make test-trk_slip_rate` (outside CI) |
| Slip detection at 30 dB-Hz, every T_I | half-cycle step and one-cycle ramp over max(20 ms, 2 T_I) flagged at every T_I, no false slip in 2,197 quiet windows | `make test-trk_slip` |
| Window that orders the sync slew | not good, a snapshot before the slew applies is invalid | `make test-trk_sync_gap` |
| Scintillation, five scenarios from S4 0.2 to 0.9, E1 and E5a at 30 and 40 dB-Hz, 64 channels for 3 s each | 63 misses in 81,397 valid epochs (0.77 in 1,000); severe alone 43 in 13,971 | `make test-trk_scint_full` (outside CI) |
| Scintillation, severe scenario, eight channels for 3 s | 1 miss in 1,729 valid epochs (E1 at 30 dB-Hz), within the limit of 1 | `make test-trk_scint` |
| Dump to command, 64 channels dumping in one tick | 2,099 cycles worst against 8,192 to the apply tick (100 us requirement: 9,600 cycles) | `make test-trk_latency` |
| PLL jitter against the coherent expression, E1 at 20 to 100 ms, ±5 % confidence | 1.01 to 1.06 of it at 30 to 40 dB-Hz; 25 dB-Hz misses (see Known issues) | `make test-trk_jitter`, `make test-trk_jitter_e5a` |
| False-alarm rate on 102,400 noise cells, three thresholds | 0.97 to 0.99 of exp(-B/2σ²) | `make test-acqv_false_alarm` |
| Detection against Marcum-Q at 30 and 40 dB-Hz | see Known issues | `make test-acqv_detect` |
| Noncoherent map against the model, 256 lanes | 4,096 cells bit-exact | `make test-acqv_map_full` |
| Discriminator throughput | 32 cycles per channel | `make test-disc_unit` |
| Code RAM arbiter wait, 66 requesters | 72 cycles worst, equal to its bound | `make test-code_mem` |
| Records under random AXI stalls and out-of-order responses | no gap or duplicate | `make test-host_unit`, `make test-top_smoke_small`, `make test-top_rings` |
| Code and carrier phase in channel records against the generator's truth (loop gains zero) | equal in every bit | `make test-top_smoke_small` |
| Eight channels dumping in one tick | all prompt records arrive | `make test-top_prompt_burst` |
| Slip inside a 20 ms window at the top level | covering records invalid, slip count up | `make test-top_slip_validity` (outside CI) |
| Mutants | see `doc/verification.rst`, Mutants | `make mutants` |

## Known issues

Failing tests stay in the suite and are listed in
`dv/tests/known_failures.txt`, which `make test` reads.

* `trk_jitter`, `trk_jitter_e5a`: at 25 dB-Hz the PLL jitter is 1.17 (E1,
  80 ms) and 1.23 (E5a, 20 ms) times the reference thesis's coherent
  expression, against a 15% limit. The full sweep of both bands every 2.5 dB
  (`make test-trk_jitter_full`, outside CI) has not been run.
* `trk_acq_start`: one of 24 E1 channels started as an aided search leaves
  them (40 dB-Hz, +0.25 chip, +41.7 Hz) reaches track at 1.06 s, over the
  1 s of the specification.
* `trk_fade` slips a cycle on seed 4 (E5a at 30 dB-Hz and 20 ms), so the fade
  is not always seen before the loop runs off on noise. Seed 1 passes.
* `acqv_detect`: detection is 0.07 to 0.12 above the Marcum-Q reference,
  which subtracts a BOC(1,1) correlation loss at 4.092 MHz that an on-cell
  signal through the integrate-and-dump decimator does not suffer. Against
  the quantization loss alone it is within 0.03.
* `top_e2e` (in `make test-long`): the aided search detects, verifies and
  loads the E1 channel, which reaches phase lock 44 ms after the load. With
  the two-part pull-in (FLL, then PLL alone until locked) it is still in
  pull-in when the 160 ms of samples end, and no longer run has been made,
  so the handover and E5a steps have not run at the top level. Before that
  change the prompt phase stayed between -55 and -21 degrees with the FLL on
  and the channel never left pull-in.
* The 100 ms slip-validity case has not run at the top level (about 25
  minutes of simulation). `meas_unit` covers the rule at unit level.
* A register read's R channel answers three edges after AR, where the
  kg_host section of the specification says two cycles.
* Blanking and the two notch filters are not built, so the CW interference
  acceptance (requirements use case 4) has no test.
* `.ci/run` takes about 28 minutes on eight cores (19 for the tests, 9 for
  the mutants), over the ten-minute aim.
* The coverage and formal targets are not set up. `make synth` and
  `make pnr` have not completed: the flow's read of the SRAM macros' Verilog
  views stops elaboration. No timing or area figure exists.
* The E5a LFSR seek is built into every slot, not shared per engine.
* kg_lock's turn test on the short phasor cannot tell the direction of a
  half-turn step between two windows, so a slip that the signal completes
  within about two windows at T_I of 20 ms and above may be missed (found by
  reasoning). `trk_slip` flags its one ramp per T_I at every T_I, which is
  not a detection rate.
* E1 alone at 30 dB-Hz and 80 ms flags 2 false slips in 2,009 windows in
  `trk_slip_rate` (1.0 in 1,000), from two false coasts, whose exits each
  report a possible slip. The two bands together stay below 1 in 1,000 at
  every T_I. The run predates the merge of the E1 DLL gain change.
* A host command to a handover source that the command bus takes in the
  last 512 ticks before n1 and that applies at or before n1 is not caught
  by kg_handover.
* kg_acq does not follow code Doppler within a dwell (about 0.2 chip after
  16 rounds of 4 ms at 5 kHz).
