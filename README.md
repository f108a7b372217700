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
| Dump to command, 64 channels dumping in one tick | 2,098 cycles worst against 8,192 to the apply tick (100 us requirement: 9,600 cycles) | `make test-trk_latency` |
| PLL jitter against the coherent expression, 25 to 40 dB-Hz | see Known issues | `make test-trk_jitter` |
| False-alarm rate on 102,400 noise cells, three thresholds | 0.98 to 0.99 of exp(-B/2σ²) | `make test-acqv_false_alarm` |
| Detection against Marcum-Q at 40 and 30 dB-Hz, 2,478 trials each | 0.754 against 0.712 (+0.042) and 0.475 against 0.409 (+0.067), see Known issues | `make test-acqv_detect` |
| Detection at ±5 kHz against 0 Hz, 16 rounds of 4 ms at 30 dB-Hz | 0.886 and 0.891 against 0.996 (0.712 and 0.661 with the replica at the nominal rate), see Known issues | `make test-acqv_doppler` (outside CI) |
| Noncoherent map against the model, 256 lanes | 4,096 cells bit-exact | `make test-acqv_map_full` |
| Discriminator throughput | 32 cycles per channel | `make test-disc_unit` |
| Code RAM arbiter wait, 66 requesters | 72 cycles worst, equal to its bound | `make test-code_mem` |
| Records under random AXI stalls and out-of-order responses | no gap or duplicate | `make test-host_unit`, `make test-top_smoke_small`, `make test-top_rings` |
| Code and carrier phase in channel records against the generator's truth (loop gains zero) | equal in every bit | `make test-top_smoke_small` |
| Eight channels dumping in one tick | all prompt records arrive | `make test-top_prompt_burst` |
| Slip inside a 20 ms window at the top level | covering records invalid, slip count up | `make test-top_slip_validity` (outside CI) |
| Cold E1 search at the top level, 40 dB-Hz at +4.1 kHz, four batches of 32 lanes | detected and verified 0.34 half chip and 100 Hz from the truth, channel loaded with the next generation | `make test-top_acq_cold` (outside CI) |
| Host submit to a full acquisition queue | refused in `ACQ_STATUS`, nine results in order, no queue-full event, see Known issues | `make test-top_acq_refuse` |
| Channel reacquisition job behind a full queue | held while the queue is full, served after the nine host jobs, no job from the E5a channel | `make test-top_acq_queue` (outside CI) |
| Mutants | see `doc/verification.rst`, Mutants | `make mutants` |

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
* `acqv_detect`: at 30 dB-Hz detection is 0.067 above the Marcum-Q
  reference (40 dB-Hz is within 0.05). The reference takes the reference
  thesis's 0.5 dB correlation loss at 16 MHz, which is the MBOC signal's,
  while the BOC(1,1) test code loses 0.10 dB in the band limit.
* `top_e2e` (in `make test-long`): the aided search detects, verifies and
  loads the E1 channel, which reaches phase lock, but the prompt phase then
  stays between -55 and -21 degrees and the channel never leaves pull-in, so
  the handover and E5a steps of the end-to-end flow have not run at the top
  level. The same channel started on the truth leaves pull-in normally.
* The 100 ms slip-validity case has not run at the top level (about 25
  minutes of simulation). `meas_unit` covers the rule at unit level.
* A register read's R channel answers three edges after AR, where the
  kg_host section of the specification says two cycles.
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
* The coverage and formal targets are not set up. `make synth` and
  `make pnr` have not completed: the flow's read of the SRAM macros' Verilog
  views stops elaboration. No timing or area figure exists.
* A channel configuration commit applies at once, not at the channel's next
  T_I boundary.
* The E5a LFSR seek is built into every slot, not shared per engine.
* A window that declares secondary sync gets a good verdict although its
  slew applies 2,048 ticks later, so a 10 ms snapshot in that gap could be
  valid with the old secondary index (found by reasoning, no test).
* At one-epoch T_I and 30 dB-Hz the 60-degree test flags most windows as
  slips, so those windows are invalid.
* kg_coh drops stale dumps without counting them.
* The handover guard against a rate update between n0 and n1 does not cover
  a host command written to the source with its own apply tick.
* `acqv_doppler` (in `make test-long`): at ±5 kHz with 16 rounds of 4 ms,
  detection at 30 dB-Hz is 0.11 below the 0 Hz rate. The replica follows the
  code Doppler in whole quarter chips, so a moving code sits up to an eighth
  of a chip off its lane.
