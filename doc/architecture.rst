Architecture
============

Kirkcaldy-GNSS is a dual-frequency Galileo baseband for monitoring
receivers. It tracks up to 64 pilot channels on E1-C and E5a-Q with coherent
integration up to 100 ms, acquires E1 with a 4,096-cell parallel search, and
delivers 10 ms measurements and prompt correlations to host memory by DMA.
Everything runs on one 96 MHz clock.

.. code-block:: text

      E1 ADC ──► kg_fe (E1) ──┬──────────────────────────► kg_acq ──┐ loads
                              │ 4.092 MSPS                          │
      E5a ADC ─► kg_fe (E5a) ─┤                                     ▼
                              └─► kg_corr: 16 engines x 4 slots ◄── command router ◄──┐
                                   │ kg_nco, kg_code_slot        ▲                   │
                 kg_code_mem ◄─────┘ code and secondary RAMs     │ rates, slews      │
                                   │ dumps                        │                   │
                                   ▼                              │                   │
                 kg_coh ──► kg_disc ──► kg_lock ──► kg_loop ──────┘        kg_handover┘
                                          │ verdicts, flags
                                          ▼
                 kg_meas (time base, PPS, epochs, snapshots) ──► kg_host ──► AXI4 DMA
                                                                   ▲
                                                             AXI4-Lite registers

Time and samples
----------------

We count time in ticks of 24 MHz, which is the sample rate of both bands and
exactly four clock cycles. The time base in kg_meas starts counting at the
first E1 strobe after reset, so the pairing of E1 and E5a samples does not
move between resets. Each front end captures one sample per tick, removes
DC, requantizes to a symmetric four-bit range and releases the sample to the
engines at a fixed latency. The four clock cycles of a tick are the four
channel slots of every engine, so one engine serves four channels without any
buffering of samples.

Correlation
-----------

A channel lives in one slot of one engine. Its NCO holds a 64-bit carrier
phase and a code position of chip index, 32-bit fraction, secondary index
and period count. For every sample the slot wipes off the carrier with a
32-entry table, forms seven replicas from a three-chip window around the
prompt (VE, E, P, L, VL, the data prompt and a noise tap that correlates with
no satellite) and accumulates them into 24-bit saturating sums. At the end of
each primary code epoch (4 ms on E1, 1 ms on E5a) the sums move to a holding
register, and the dump collector drains the 64 holding registers in turn.

E1 codes are data in the code RAM, read through a round-robin arbiter by a
small word buffer in each slot. E5a codes come from two LFSR pairs per slot,
with tap masks and seeds from the host, and one seek unit per engine that
moves them to any chip before a load applies.

Commands
--------

Nothing writes an NCO directly. Rate updates, slews, loads, starts and stops
are commands with an apply tick, carried on one bus to per-slot pending
registers, one register per kind. The loop's rate updates and kg_lock's
slews apply 2,048 ticks after the dump that caused them, and loads 2,048
ticks after their request. This fixed delay hides the pipeline's variable
latency, so the loop behaves the same whatever the load, and a bit-exact
model can replay it. Every start or load bumps the channel's 8-bit
generation, and every unit drops work tagged with an old generation.

Tracking pipeline
-----------------

kg_coh wipes the secondary code off each dump and extends the sums to the
coherent integration time. Before E1 secondary sync it matches the prompt sign
history against every rotation of the secondary code and its complement.
kg_disc runs a pipelined CORDIC of 16 stages, one micro-rotation each, to
produce the ATAN2 phase error, the FLL frequency error, the tap magnitudes
and the normalized VEMLE (E1) or EMLE (E5a) code error. kg_lock judges each
window (C/N0, PLI, slips, side peaks), runs the channel state machine and
only then passes the window to kg_loop, which updates the PLL and DLL and
issues the rate command. Judging first means a faded or slipped window never moves the loop.

Acquisition
-----------

kg_acq works on the E1 stream decimated to about 4.092 MSPS by an
integrate-and-dump in the E1 front end. For each job kg_acq sets the
decimator's rate to four times the code rate of the search's centre Doppler,
so every decimated sample is a quarter of a received chip there and the code
stays on its lane for the whole dwell, even at ±5 kHz. It holds 256 lanes of
code phase half a chip apart and 16 Doppler slots, so one dwell covers 4,096
cells. Coherent dwells of 1 to 4 ms are squared and added into a noncoherent
RAM, and the CFAR threshold is taken from the mean of the whole map after the
last write. A detection is verified M of N times and can load a channel
directly.

Measurements and the host
-------------------------

Every 10 ms kg_meas has all engines copy their NCO state in one tick. The
snapshots wait in a RAM until every coherent window that covers them, and
the window after that, has been judged, because a slip inside a 100 ms window
is only seen when it closes. kg_host then writes one record per channel to a
measurement ring in host memory, next to a ring of prompt correlations for
scintillation work. Both rings are written by one AXI4 burst master, and the
head pointer is published only after the records it covers are acknowledged.

Sizes
-----

One configuration struct in ``kg_pkg`` sets the number of engines, lanes and
Doppler slots and the RAM depths. The shipped configuration has 16 engines
and 256 lanes. The fast tests use a reduced configuration of two engines and
32 lanes. The register map is the same for every configuration.

Area
----

``make synth`` synthesizes each unit at the shipped size and the README's
Synthesis section holds its table. Of the units that completed, the largest by
standard-cell area are kg_loop (1.57 mm2), kg_coh (0.32 mm2), kg_fe (0.13
mm2), kg_handover (0.13 mm2). The SRAM macros of those units add 1.29 mm2. The
figures come before placement and include the buffers that ABC adds. Not yet
synthesized at the shipped size: kg_acq, kg_corr, kg_corr_engine, kg_disc,
kg_lock, kg_meas, kg_host.

References
----------

The documents cite one work as "the reference thesis": N. Kassabian,
*Design of pilot channel tracking loop systems for high sensitivity Galileo
receivers*, PhD thesis, Politecnico di Torino, 2014. It gives the ATAN2, EMLE
and four-tap VEMLE discriminators, the loop-bandwidth schedule, the
thermal-jitter expressions and lock thresholds, the correlation loss against
front-end bandwidth, and the acquisition threshold, Doppler step and aided
zig-zag order.
