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
kg_disc runs a pipelined CORDIC of 16 micro-rotations, two stages each, to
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

Area and timing
---------------

``make synth`` synthesizes each unit on its own at the shipped size and times
it at the slow corner before placement, and the README's Synthesis section
holds its table. kg_acq and kg_corr are too large for one flat run, so one
acquisition lane and one correlator engine are synthesized on their own and
black-boxed in their unit, and the unit's row adds 256 lanes or 16 engines.
The figures come before placement and include the buffers that ABC adds.

The five largest units by standard-cell area are these (``make synth``):

=========== ========== ==================================================
Unit        Area (mm2) Reason
=========== ========== ==================================================
kg_corr     34.83      16 engines of 2.06 mm2 and 14,213 flops each, for
                       four slots of NCOs, correlators, dumps and pending
                       commands
kg_acq      16.43      256 lanes of 16 slot accumulators in flops (0.060
                       mm2 and 641 flops each), 15.4 mm2 together, and the
                       replica delay line
kg_host     2.34       19,202 flops, 9,152 of them the active
                       configuration of the 64 channels, next to 10 macros
                       for the two ring FIFOs, the channel shadow and the
                       prompt skid
kg_meas     1.96       14,127 flops, among them the validity rows of every
                       channel's held snapshots, next to 12 macros
                       (1.80 mm2) for the snapshots
kg_disc     1.32       a CORDIC of 16 micro-rotations, each with three
                       adders split over two register stages, the 52-bit
                       normalizing shifter and a 33 x 33-bit multiplier
=========== ========== ==================================================

Each of the two kg_fe instances takes 1.41 mm2, more than kg_disc, because
each notch filter has its own multipliers rather than sharing them over the
four cycles of a tick. kg_lock (1.19 mm2) and kg_loop (0.98 mm2) follow. The macros add 0.99 mm2 in
kg_code_mem, 1.80 mm2 in kg_meas, 1.44 mm2 in kg_host, 0.40 mm2 in kg_acq and
0.15 mm2 in each of kg_coh, kg_loop and kg_lock.

kg_loop used to take 117,196 cells and 1.572 mm2 of standard cells (``make
synth-kg_loop`` before the change), far more than kg_coh, which holds more
state. Each of its six gains had two 16 x 17-bit multipliers of its own and
the carrier aiding two 32 x 18-bit ones, all used in one cycle of the 17 that
a window holds the unit. They are now one multiplier of two 17-bit operands
(one signed, one unsigned) that works through the 16 products in cycles 1 to
16, so the command leaves 24 cycles after acceptance instead of 16. The
arithmetic is unchanged and the commands stay bit-exact to the model (``make
test-loop_unit``, ``make test-trkpipe_loop``). kg_disc still needs
32 cycles per channel, so the pipeline's throughput does not change. After the
change kg_loop takes 67,527 cells and 0.964 mm2 (``make synth-kg_loop``),
49,669 cells and 0.608 mm2 less. Of what is left, the flops take 0.300 mm2
(6,131 flops, 4,608 of them the 16 x 9 x 32-bit coefficient table), the
multiplexers 0.175 mm2 (mostly the table's two reads, the six gains latched at
acceptance and the host read), the buffers and inverters that ABC adds 0.340
mm2 and other logic 0.149 mm2. The table would fit in one 256x32 macro of
0.050 mm2, which would save about another 0.3 mm2, but a RAM needs its reset
contents loaded after every reset and a host port that can wait, which changes
the unit's interface. That is left for later.

Timing before placement is pessimistic in one way and optimistic in
another. No net is buffered for fanout yet, so a register that drives several
hundred loads adds several nanoseconds, while wires add nothing. A macro read
takes 6.4 ns at the slow corner, so the data of every RAM is registered before
any logic uses it (kg_coh does so since its first synthesis gave -0.86 ns).
The aiding sum that failed in kg_loop went with the shared multiplier. In
kg_disc the operands are registered after the seven-way select, which took
the select and the 52-bit negation off one cycle, and each CORDIC
micro-rotation adds the low halves in one stage and the high halves in the
next, since the sign of y reached 92 loads before the 37-bit addition when a
micro-rotation took one stage. Each unit is timed with the input and output
delays that kg_top gives it (``syn/budgets.tcl``, described in the README's
Synthesis section). The units that miss 96 MHz are listed in the README's
known issues.

References
----------

The documents cite one work as "the reference thesis": N. Kassabian,
*Design of pilot channel tracking loop systems for high sensitivity Galileo
receivers*, PhD thesis, Politecnico di Torino, 2014. It gives the ATAN2, EMLE
and four-tap VEMLE discriminators, the loop-bandwidth schedule, the
thermal-jitter expressions and lock thresholds, the correlation loss against
front-end bandwidth, and the acquisition threshold, Doppler step and aided
zig-zag order.
