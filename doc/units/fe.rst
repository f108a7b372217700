Front end (kg_fe) and time base (kg_timebase)
=============================================

Each band has its own ``kg_fe``. It captures one ADC sample per tick, blanks
pulses that saturate the ADC, removes DC, requantizes the sample to the
correlator range of -7 to +7 and releases it to the engines, stamped with the
tick it was captured in. Beside the sample path it keeps ADC histograms,
drives the gain word of its RF front end and, in the E1 instance, feeds the
4.092 MSPS decimated stream to ``kg_acq``. The two adaptive notch filters have
their place in the pipeline, but in this release it passes the sample through
unchanged.

``kg_timebase`` sits in ``kg_meas`` and gives every unit the tick phase and
the tick count. It is described here because the front ends depend on it
cycle by cycle.

Time base
---------

After reset the time base idles with ``tick_run`` low, ``tick_phase`` 0 and
``time_now`` 0. It waits for the first rising edge that samples ``e1_valid``
high, and the cycle after that edge is phase 0 of tick 0, with ``tick_run``
high. From then on ``tick_phase`` counts 0, 1, 2, 3 and ``time_now``
increments as the phase wraps from 3 to 0. ``tick_run`` stays high until the
next reset. A strobe sampled in the first cycle after reset is ignored, so
the time base starts on the E1 strobe after it.

The front ends sample their strobes on the same edges, so the E1 strobe that
starts time always captures sample 0 of E1. An E5a strobe that arrives *d*
cycles after an E1 strobe (0 <= *d* <= 3) lands in the same tick as that E1
strobe, whatever the reset timing. This keeps the pairing of E1 and E5a
samples the same after every reset.

Sample path
-----------

A strobe is sampled on a rising edge and belongs to the tick shown by
``time_now`` in the following cycle. The capture window of tick *n* is thus
the four strobe edges that precede phases 0 to 3 of tick *n*. The window keeps
the last strobed sample. At the end of phase 3 the sample moves on, or a
blanked zero sample (I = Q = 0, ``blank`` set) if the window had no strobe.
Strobes sampled while ``tick_run`` is low are dropped without an event.

The stages then follow one another cycle by cycle:

=========================== ====================== ==============================
Stage                       Done in                Operation
=========================== ====================== ==============================
capture                     tick *n*, phase 3      window closes
blanking, trigger           tick *n* + 1, phase 2  full-scale count, hold
blanking, delay line out    tick *n* + 17, phase 0 zero if blanked
DC removal, difference      tick *n* + 17, phase 1 d = x·2^16 - e
DC removal, estimate        tick *n* + 17, phase 2 e += d >>> s, y = d >>> 12
adaptive notch filters      tick *n* + 17, phase 3 pass-through
requantization              tick *n* + 18, phase 0 round and clamp to ±7
release                     tick *n* + 18, phase 3 output register loaded
=========================== ====================== ==============================

Sample *n* is therefore on ``sample`` during the four cycles of tick *n* +
19, with ``sample_tick`` = *n*, and ``sample_valid`` is high in all four of them,
because each engine slot takes the sample in its own cycle of the tick. A new
sample is released every tick, so once the pipeline has filled
``sample_valid`` stays high until the next reset. A consumer that wants one
strobe per tick takes ``sample_valid`` in phase 0. The latency is 19 ticks
in both bands, so ``kg_top`` pairs the two bands' samples by taking both in
the same cycle. The first sample after reset (sample 0) is released in tick
19. The 16 ticks of the blanking delay line are part of this latency whether
blanking is on or off.

Saturation blanking
~~~~~~~~~~~~~~~~~~~

A pulse that drives the ADC into saturation carries far more power than the
noise, so we zero the samples it covers and let the correlators count them
through the ``blank`` flag. The trigger is saturation itself: a sample is at
full scale when its I or Q code is -8 or +7. A single full-scale code is
common in noise, so a sample *triggers* only when at least ``min_count`` of
the last ``window`` samples, itself included, were at full scale. Missing
samples are never at full scale. The hold then keeps blanking: sample *n* is
*held* when some sample *t* with *n* - ``hold`` <= *t* <= *n* triggered, so a
new trigger restarts the hold.

The leading edge of a pulse rises through the ADC range before it saturates,
so every sample first passes a delay line of 16 ticks. When sample *m* leaves
it, sample *m* is blanked if any of the samples *m* to *m* + ``pre`` is held.
A pulse whose first trigger is at sample *t0* and whose last trigger is at
*t1* is thus blanked from *t0* - ``pre`` to *t1* + ``hold``. For example, with
``window`` 4, ``min_count`` 2, ``pre`` 6 and ``hold`` 20, full-scale codes at
samples 300 and 303 trigger at 303 only (sample 304 sees one full-scale code
in 301 to 304), and samples 297 to 323 are blanked.

A blanked sample leaves the stage with I = Q = 0 and ``blank`` set, as a
missing sample does. It is kept out of the DC estimates and out of the AGC's
full-scale count, because both see it as blanked. The histograms count the
raw codes of every captured sample, blanked or not, so the host sees the
pulses in the top and bottom bins. Every blanked sample raises
``events.blank`` for one cycle, and the first sample of every run of blanked
samples raises ``ext_events.blank_pulse``. Two counters of 32 bits count the
same two things, stop at 2^32 - 1 and can be read at 0x30 and 0x31.

While ``blank_enable`` is clear no sample is blanked, the hold is cleared and
the held marks in the delay line are dropped, but the full-scale history keeps
shifting, so a trigger can follow at once when blanking is switched on.

The trigger must stay quiet on noise at the AGC's operating point. At a target
of 205/4096 about one sample in ten has a full-scale component, so 2 of 4
triggers on several percent of the noise. Blanked samples leave the AGC's
count, so the AGC then raises the gain, which blanks more, and in the
testbench the gain word ran to 63. With 4 of 4 noise triggers about once in
10^4 samples. Without AGC, at the noise level of the top-level tests (σ = 2
steps), 2 of 4 triggers on noise about once in 10^5 samples.

DC removal
~~~~~~~~~~

Each component has its own estimate *e*, a signed 21-bit value in units of
2^-16 of an ADC step. For every unblanked sample with code *x*, the
difference d = x·2^16 - e is formed, the estimate moves to e + (d >>> s)
with the shift *s* from the control word, and the output is y = d >>> 12, a
signed 9-bit value with four fractional bits. Shifts are arithmetic (floor).
A blanked sample gives y = 0 and leaves *e* unchanged. While DC removal is
disabled, *e* is held at zero and y = x·16.

The estimate always stays within the code range -8 to +7, because each update
moves it part of the way toward *x* and the floor never overshoots. Note that
the codes are integers and the estimate is not, so the requantized output
keeps a DC residue of up to half a step. With a floor-coded ADC (code *k* for
inputs in [*k*, *k* + 1)) the estimate settles near the input DC minus 0.5.

Requantization
~~~~~~~~~~~~~~

The output is r = (y + 8) >>> 4, that is y/16 rounded half up, clamped to
-7 ... +7. The range is symmetric, so the correlator bound of the interface
specification holds (63 per tick per mixed component). Blanked samples stay
zero and keep their ``blank`` bit.

Parameter words
---------------

``param[0]`` to ``param[7]`` come from the host's front-end registers of the
band. Words 4 to 7 are reserved for the notch stages and are ignored. With
every word zero, blanking, DC removal and the AGC are off, the gain word holds
its value (32 after reset) and the histograms count.

Word 0, control:

====== ================ =========================================================
Bits   Field            Meaning
====== ================ =========================================================
0      ``dc_enable``    DC removal on. Off holds both estimates at zero.
1      ``agc_enable``   AGC steps the gain word once per window.
2      ``gain_manual``  Gain word follows ``manual_gain`` from the next cycle.
                        Takes precedence over ``agc_enable``.
3      ``hist_clear``   While set, all histogram bins are zero and do not count.
4      ``hist_hold``    While set, the histograms do not count.
11:8   ``dc_shift``     Shift *s* of the DC estimate update (time constant 2^s
                        samples).
21:16  ``manual_gain``  Gain word in manual mode.
others                  Reserved, ignored.
====== ================ =========================================================

Word 1, AGC:

====== =================== ======================================================
Bits   Field               Meaning
====== =================== ======================================================
4:0    ``window_log2``     Window length W, 2^W ticks. Values below 11 act as 11
                           and values above 24 act as 24.
19:8   ``target``          Target fraction of full-scale codes, in 2^-12.
31:24  ``tolerance``       Half width of the dead band, in 2^-12.
others                     Reserved, ignored.
====== =================== ======================================================

Word 2, blanking:

====== =================== ======================================================
Bits   Field               Meaning
====== =================== ======================================================
0      ``blank_enable``    Blanking on.
1      ``blank_clear``     While set, both blanking counters are zero.
11:8   ``window_m1``       Trigger window length minus one (``window`` 1 to 16).
20:16  ``min_count``       Full-scale samples in the window that trigger. 0 acts
                           as 1, and values above the window never trigger.
27:24  ``pre``             Samples blanked before a trigger, 0 to 15.
others                     Reserved, ignored.
====== =================== ======================================================

Word 3, blanking hold:

====== =================== ======================================================
Bits   Field               Meaning
====== =================== ======================================================
15:0   ``hold``            Samples held after the last trigger.
others                     Reserved, ignored.
====== =================== ======================================================

The words are used as they stand, without a shadow of their own, so software
should change them only through the host's commit. A change of
``window_log2`` in the middle of a window gives one window of irregular
length.

AGC
---

The AGC counts full-scale codes, that is I or Q codes of -8 or +7 in
unblanked samples as they leave the blanking stage, so a tick adds 0, 1 or 2,
and a tick that was blanked or missing adds 0. Windows are aligned to tick 0:
window *k* covers the samples of ticks k·2^W to (k + 1)·2^W - 1. At the end
of a window the count is scaled to a fraction f = count >> (W - 11), which is
the fraction of the window's 2^(W+1) components in units of 2^-12. Then:

* if f > target + tolerance, the gain word steps down by one (not below 0),
* else if target >= tolerance and f < target - tolerance, it steps up by one
  (not above 63),
* else it stays.

For a window ending with sample *t*, the new gain word is driven from phase 0
of tick *t* + 18. The decision uses the parameter words as they are in phase
3 of tick *t* + 17. Manual mode sets the gain word every cycle and suppresses the
decisions, and the AGC continues from the manual value when manual mode ends.
A higher gain word is assumed to give a larger signal at the ADC.

The gain word moves by one step per window, so after a step of *P* dB in input
power it settles within ceil(*P* / *g*) + 1 windows, where *g* is the RF front
end's gain change per step in dB and the extra window is the one in which the
step happened. The testbench plant has *g* = 0.75 dB, so a 10 dB step settles
within 15 windows, 1.28 ms at W = 11.

The AGC settles at the gain word whose expected fraction lies within target ±
tolerance. With a floor-coded ADC, a component x is at full scale when x >= 7
or x < -7, so for Gaussian noise of standard deviation σ steps the probability
is p = 2 Q(7/σ), and a target of 205/4096 puts σ near 3.6 steps. Two cases change this point:

* A CW tone of amplitude *A* per component adds to the noise, and p becomes
  the average of Q((7 - A cos φ)/σ) + Q((7 + A cos φ)/σ) over the tone's
  phase φ. The tone lifts p, so the gain settles lower than for noise alone.
* Blanked samples add nothing to the count but stay in the window, so with a
  fraction *d* of the samples blanked the count is (1 - *d*) p of the window.
  The gain settles where (1 - *d*) p meets the target, slightly higher than
  without the pulses, and the pulses themselves do not pull it down.

Histograms
----------

Each component has 16 bins of 24 bits. Bin *b* counts the codes *b* - 8, so
bin 0 counts -8 and bin 15 counts +7. Every captured sample increments one I
bin and one Q bin in phase 1 of tick *n* + 1, before blanking, so samples that
the blanking stage zeroes are counted with their ADC codes. A bin stops at 2^24 - 1 (about
0.7 s of samples). Missing samples are not counted, and neither are samples
while ``hist_hold`` or ``hist_clear`` is set. A histogram read during counting
sees each bin as it was in one cycle, so bins read one after another may
differ by the samples in between. Setting ``hist_hold`` first gives a
consistent set.

Read port
---------

The host reads the front end over ``rd_req`` / ``rd_rsp``. ``rd_req_ready``
is low in reset and in the first cycle after it, and high from then on. The
response is on ``rd_rsp`` with ``rd_rsp_valid`` exactly two cycles after the
cycle of acceptance, and one request can be accepted in every cycle. Every
request is served as a read, and the ``write`` flag and data are ignored.
Addresses are word addresses.

=============== =============================================================
Address         Contents
=============== =============================================================
0x00 to 0x0F    I histogram, bin 0 (code -8) to bin 15 (code +7), zero-extended
0x10 to 0x1F    Q histogram, same order
0x20            Gain word, bits 5:0
0x21            Full-scale count of the last complete AGC window, bits 25:0
0x22            DC estimate of I, 2^-16 step, sign-extended
0x23            DC estimate of Q, 2^-16 step, sign-extended
0x30            Blanked samples since reset or ``blank_clear``
0x31            Blanking pulses (runs of blanked samples) since reset or
                ``blank_clear``
other           Zero
=============== =============================================================

Decimator (E1 instance)
-----------------------

The E1 instance (``Decimator`` = 1) feeds ``kg_acq`` with an integrate-and-dump
stream at 4.092 MSPS. A 32-bit phase accumulator starts at zero after reset
and adds round(4.092/24·2^32) = 732,291,924 for every released sample, which
is 4,092,000.0002 samples per second. The released samples (after
requantization, blanked ones as zero) are summed, and the sample whose
addition carries out of the accumulator is the last of its sum. The sum is
then output and the next sum starts from zero. Each output holds five or six
samples, so I and Q lie within ±42 and fit the eight signed bits of
``kg_acq_sample_t``.

When sample *n* closes a sum, ``acq_sample_valid`` is high for one cycle in
phase 1 of tick *n* + 19, and ``acq_sample`` holds the sum until the next
output. The E5a instance drives ``acq_sample`` and ``acq_sample_valid`` to
zero.

Events
------

``events`` carries one-cycle pulses to the host's status and counters.

=========== ================================================================
Field       Pulse
=========== ================================================================
missing     phase 0 of tick *n* + 1 when the window of tick *n* had no strobe
extra       one cycle after each strobe that finds its window already filled
adc_sat     phase 0 of tick *n* + 1 when sample *n* has an I or Q code of -8
            or +7
blank       phase 1 of tick *n* + 17 when the blanking stage blanks sample *n*
=========== ================================================================

``ext_events.blank_pulse`` is raised in the same cycle as ``blank`` for the
first sample of every run of blanked samples. ``ext_events.notch`` is held low
in this release.

Reset
-----

``rst_n`` clears the time base, the capture window, the blanking delay line,
full-scale history, hold and counters, the pipeline valid flags, the DC
estimates, the histograms, the AGC window and the decimator. A pulse being
blanked when reset is asserted is forgotten, and blanking after reset starts
only from a new trigger.
The gain word returns to 32, ``sample`` to a blanked zero with
``sample_tick`` 0, and ``acq_sample`` and ``rd_rsp`` to zero. During reset and in the first cycle after it no
strobe and no read request is accepted, and ``sample_valid``,
``acq_sample_valid``, ``rd_rsp_valid`` and every event are low. Samples in
flight when reset is asserted are lost, and the first sample after reset is
sample 0 of the new time base.

Verification
------------

``make test-fe_unit`` runs ``dv/tb/fe/kg_fe_tb.sv``. It drives the time
base and both front ends with strobes at chosen phases, random missing and
extra strobes, and reset in mid-traffic. A reference model in the testbench,
written from this document, predicts every released sample and tick stamp,
every event pulse, every gain word and every decimated sum at its cycle.
The testbench reads the histograms and compares every bin. Every difference
is an error.

=============================================== =================================
Check (``make test-fe_unit``)                   Result
=============================================== =================================
time base on first E1 strobe, E1 phases 1 and 2 matches every cycle, also after
and after a reset in mid-traffic                a reset with the same phases
E1/E5a pairing across that reset                unchanged
strobe and read in the first cycle after reset  both ignored
missing and extra strobes (3 % each)            every pulse and blank sample as
                                                modelled
histograms after 5,000 ticks, after clear,      all 64 bins exact
after hold
DC removal, shift 9, input DC -1.7 to 3.1       estimates within 0.2 of the
                                                expected value, output mean within
                                                ±0.42
AGC, window 2^11, target 205/4096               gain 32 to 46 or 47, then down to
                                                39 after a 6 dB louder input
decimator over 6,000,000 ticks                  1,022,999 sums, all exact, rate
                                                -0.12 ppm from 4.092 MHz
requantized range                               never outside ±7
=============================================== =================================

``make test-fe_blank`` runs the blanking part of the same testbench. It logs
every captured code and every released sample, and
``dv/scripts/fe_blank_check.py`` compares them with the Python front-end
model (``dv/model/kg_frontend.py``), bit for bit. The same script checks the
blanked runs of the directed pattern against runs worked out by hand. The
pattern repeats every 1,000 samples: an isolated full-scale code at 100, two 5
samples apart at 200 and 205, two 3 apart at 300 and 303, a Gaussian pulse of
peak 40 steps and σ of 8 samples at 500, and pairs at 700/702, 716/718 and
740/742. E1 uses 2 of 4 with ``pre`` 6 and ``hold`` 20, E5a 3 of 8 with
``pre`` 15 and ``hold`` 5. The cycle-level model in the testbench checks every
sample, event and counter as for the other parts.

=============================================== =================================
Check (``make test-fe_blank``)                  Result
=============================================== =================================
released samples against the Python model,      18,490 samples, all equal
pattern, reset and random codes with missing
and extra strobes and DC removal
E1 pattern runs                                 297 to 323 and 696 to 763 in all
                                                8 full periods, nothing at 100
                                                or 200
E5a pattern runs                                only the pulse
pulse runs                                      one per period, from before the
                                                first full-scale code
reset at position 722, inside the hold          after it only 736 to 763
counters and event pulses after each part       equal to the model
AGC, 10 dB louder input, no blanking            gain 47 to 33.3, settled (within
                                                one step of the final mean) after
                                                13 windows, limit 15
AGC, CW tone of 3 σ per component               mean gain 38.2, expected 38
AGC, pulses of peak 60 σ every 1,000 samples,   duty 0.0875 from the counter,
4 of 4, ``pre`` 15, ``hold`` 24                 mean gain 47.0, expected 47
same pulses, blanking off                       gain 43 (for information)
=============================================== =================================

The rate figure is limited by the whole-tick stamps of the first and last
output (±0.17 ppm over this run). The accumulator's own error is 0.00004 ppm.
The model follows this document, as the design does, so it checks the design
against the document but cannot find a fault in the document itself.

``make test-fifo_unit`` checks ``kg_fifo`` at depths 4, 16 and 512 for order,
count, reset in mid-traffic and readiness after reset, and measures one pop
per cycle over 2,000 cycles with both sides always willing.

Open items
~~~~~~~~~~

* The two adaptive notch filters are not built. Their stage passes the sample
  through.
* A blanking burst that straddles a correlator dump is not run through
  ``kg_fe``. ``make test-engine_blank`` drives blank flags straight into the
  engines, with bursts across E1 and E5a dumps.
* Histogram saturation at 2^24 - 1 is built but not exercised by the test.
* The AGC is checked with a testbench plant whose amplitude doubles every
  eight gain steps. The gain law of the real RF front end is not modelled.
