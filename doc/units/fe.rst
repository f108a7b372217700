Front end (kg_fe) and time base (kg_timebase)
=============================================

Each band has its own ``kg_fe``. It captures one ADC sample per tick, blanks
pulses that saturate the ADC, removes DC, removes up to two CW tones with two
adaptive complex notch filters, requantizes the sample to the correlator
range of -7 to +7 and releases it to the engines, stamped with the tick it
was captured in. Beside the sample path it keeps ADC histograms, drives the
gain word of its RF front end and, in the E1 instance, feeds the 4.092 MSPS
decimated stream to ``kg_acq``.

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
notch 1                     tick *n* + 17, phase 3 three cycles, see Notch filters
                            to *n* + 18, phase 1
notch 2                     tick *n* + 18, phase 2 three cycles
                            to *n* + 19, phase 0
requantization              tick *n* + 19, phase 1 round and clamp to ±7
release                     tick *n* + 19, phase 3 output register loaded
=========================== ====================== ==============================

Sample *n* is therefore on ``sample`` during the four cycles of tick *n* +
20, with ``sample_tick`` = *n*, and ``sample_valid`` is high in all four of
them, because each engine slot takes the sample in its own cycle of the tick.
A new sample is released every tick, so once the pipeline has filled
``sample_valid`` stays high until the next reset. A consumer that wants one
strobe per tick takes ``sample_valid`` in phase 0. The latency is 20 ticks in
both bands, so ``kg_top`` pairs the two bands' samples by taking both in the
same cycle. The first sample after reset (sample 0) is released in tick 20.
The 16 ticks of the blanking delay line and the two notches are part of this
latency whether blanking and the notches are on or off.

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
A missing sample within the hold or the ``pre`` window of a trigger is blanked
by the stage like any other: it raises ``events.blank``, counts at 0x30, can
start a blanking pulse and counts against the AGC's blanking limit. A missing
sample outside them counts in none of these.

While ``blank_enable`` is clear no sample is blanked, the hold is cleared and
the held marks in the delay line are dropped, but the full-scale history keeps
shifting, so a trigger can follow at once when blanking is switched on.

The trigger should stay quiet on noise at the AGC's operating point. At a
target of 205/4096 about one sample in ten has a full-scale component, so 2
of 4 triggers on a large part of the noise, while 4 of 4 triggers about once
in 10^4 samples. Without AGC, at the noise level of the top-level tests
(σ = 2 steps), 2 of 4 triggers on noise about once in 10^5 samples. A
trigger that does fire on noise cannot run the AGC away, because the AGC
also counts the blanked samples against its blanking limit (see AGC).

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

Notch filters
~~~~~~~~~~~~~

Each band has two identical adaptive complex notches in series. Each one is

   y[n] = x[n] + z·(r·y[n-1] - x[n-1])

that is, y[n] = x[n] - z·x[n-1] + r·z·y[n-1], with its zero z = exp(jω) on
the unit circle and its pole at r·z, r = 1 - 2^-k. The frequency ω follows
the strongest tone near it by a gradient step on the output power. The
first notch takes the DC removal output, and the second takes the first's
output and locks onto a second tone when its start frequency is set near
one. A notch takes exactly three cycles whether it is enabled or not, so the
front-end latency never depends on the notch settings.

Samples are signed 16-bit values in units of 2^-8 of an ADC step. The first
notch's input is the DC output times 16, so ADC codes -8 to +7 become
-2,048 to +1,792. The frequency is a 32-bit phase word *w* in 2^-32 cycle per
sample, read as signed, so f = w · 24 MHz / 2^32 (1 MHz is 178,956,971).
The zero is rebuilt from *w* with a quarter-wave table S[i] = round(sin(iπ/512)
· 2^16), i = 0 to 256 (``kg_fe_notch_pkg``, generated by
``dv/scripts/gen_notch_table.py``), and a first-order correction for the
low bits. With q = w[31:30], m = w[29:22] and ρ = w[21:6]:

=== ====================== ======================
q   c                      s
=== ====================== ======================
0   S[256 - m]             S[m]
1   -S[m]                  S[256 - m]
2   -S[256 - m]            -S[m]
3   S[m]                   -S[256 - m]
=== ====================== ======================

φ = (ρ · 25,736) >> 14 is the residue in 2^-24 rad, and z = (c - ((s·φ) >>>
24)) + j(s + ((c·φ) >>> 24)) in 2^-16. The correction leaves the magnitude
of z within 3·10^-5 of one, which keeps the notch depth limit far below the ADC's own
quantization noise.

For every sample the notch does the following, in this order. Shifts are
arithmetic (floor), and ``sat`` clamps to the 16-bit range.

#. The control and start words are sampled with the sample.
#. The output sum uses the state left by the previous sample: y = sat(x +
   ((z·u) >>> 16)), with the complex product done in full width.
#. The frequency word moves. While disabled it is set to the start word.
   The first enabled sample after reset or after a disabled sample also sets
   it to the start word. Later samples add the step of the previous
   unblanked sample, unless the sample is blanked or ``freeze`` is set.
#. The output is zero for a blanked sample, x for any other sample while
   disabled, and sat(y·2^g) otherwise.
#. For an unblanked enabled sample the state becomes u = (y - (y >>> k)) -
   x and the next step (y_q·x_i - y_i·x_q) >>> s, taken modulo 2^32. A
   disabled sample clears both, and a blanked one leaves them.
#. The zero is rebuilt from the new frequency word for the next sample.

The step follows the gradient of the output power with respect to ω for a
fixed state. Since ∂y/∂ω = j·(y - x), the power falls along
2·Im(y·conj(x)). Because the zero for sample *n* comes from the word after
sample *n* - 1, the loop runs with one sample of delay, which does not
matter at the step sizes that are useful.
A blanked sample is skipped altogether, so the filter state and the
frequency carry over a blanking burst unchanged.

In hardware the steps are spread over the four cycles of a tick. The
complex product is formed in the cycle of the input, the output sum and
the table look-up in the next, the gradient, the correction products and
the two halves of each square in the third, and the new step, the zero and
the sum of each square's halves in the last. The power sums follow one
cycle later, in the first cycle of the next tick, with their own copy of
the sample's blank flag and window and depth fields, because the next
sample has loaded the control word by then. The power window sits outside
the filter loop, so this delay only moves the window-end flag, the event
pulse and the latched powers by a cycle. The products, the look-up and the
squares run every cycle rather than with the sample, because their
operands hold from the stage that writes them until the next sample. The
filter products, the gradient and the squares read their own copies of the
operand registers (four copies of z, two of u, three of x and y), and the
last stage's valid is kept in two copies, to keep the fanout of each
register small.

Convergence
^^^^^^^^^^^

Near lock a tone of power P (ADC steps², at the notch input) sees the notch
response H(δ) = (1 - e^-jδ) / (1 - r·e^-jδ) at the frequency error δ, and the
mean step moves δ at the rate μ·P·Im H(δ) per sample, with μ = 2π·2^-(16+s)
rad per step² per sample. Close to the tone Im H ≈ δ/a with a = 2^-k, so the
error decays with the time constant

   τ = a · 2^(16+s) / (2π·P) samples.

From a start offset δ0 the time to reach an error δ1 is the integral of
1/(μ·P·Im H(δ)) from δ1 to δ0. Noise does not change the mean rate, only
adds jitter, so P is the tone's own power, P_total · J/(J + N) for a
tone-to-noise ratio J/N. For example, k = 4, s = 6 and a tone of 5.5 steps
(P = 30.25) give τ = 1,379 samples (57 µs), and from 200 kHz below the
tone the notch reaches the 7.6 kHz error at which its depth is 30 dB after
4,971 samples. The step must stay small against the notch width, so s
should give τ of at least 20 samples.

Every tone outside the notch biases the gradient by its own Im H. With two
tones of powers P1 and P2 a distance Δ apart, the notch on the first one
settles about (P2/P1)·(a²/2)·cot(Δ/2) rad off. For k = 4, tones of 4 and 3
steps and Δ = 4.6 MHz this is 6.1 kHz (the unit test sees 6.6 kHz), and
each step of k reduces it fourfold.

Power window and events
^^^^^^^^^^^^^^^^^^^^^^^

An enabled notch sums (x_i² + x_q²) >> 8 and (y_i² + y_q²) >> 8 over
windows of 2^W unblanked samples, counted from the first enabled sample. At
the end of a window it is converged if the output sum times 2^d is at most
the input sum, that is if the notch removes at least 3.01·d dB of the power.
A change of the flag from 0 to 1 is a convergence event and from 1 to 0 a
loss event. Each event pulses ``ext_events.notch`` and increments its 8-bit
count in the status word. The window's mean powers (sum >> W) are latched
too. Disabling the notch clears the sums and the flag without an event.

Control words
^^^^^^^^^^^^^

Word 4 controls the first notch and word 6 the second. Words 5 and 7 are
their start frequencies, all 32 bits, in the same units as *w*.

====== ================ =========================================================
Bits   Field            Meaning
====== ================ =========================================================
0      ``enable``       Notch on. Off passes the sample through exactly.
1      ``freeze``       The frequency word holds its value.
7:4    ``radius_shift`` k, pole radius r = 1 - 2^-k. k = 0 gives r = 0.
12:8   ``step_shift``   s, the gradient is shifted right by s.
20:16  ``window_log2``  W, window of 2^W samples. Values above 20 act as 20.
27:24  ``depth``        d, converged when the notch removes at least 3.01·d dB.
31:29  ``out_shift``    g, output gain 2^g, saturated. Lifts the residue after a
                        strong tone into the requantizer's range.
others                  Reserved, ignored.
====== ================ =========================================================

The notch 3 dB width is about a·24 MHz/π, for example 477 kHz at k = 4 and
119 kHz at k = 6. The output gain has no effect while the notch is disabled,
so with one tone the gain goes on the first notch, and with two on the
second.

Requantization
~~~~~~~~~~~~~~

The input is the output *v* of the second notch, in units of 2^-8 of an ADC
step. The output is r = (v + 128) >>> 8, that is v/256 rounded half up,
clamped to -7 ... +7. With both notches disabled v = 16·y, so r = (y + 8)
>>> 4. The range is symmetric, so the correlator bound of the interface
specification holds (63 per tick per mixed component) whatever the notches
do. Blanked samples stay zero and keep their ``blank`` bit.

Parameter words
---------------

``param[0]`` to ``param[7]`` come from the host's front-end registers of the
band. Words 2 and 3 set the blanking stage and words 4 to 7 the notch
filters (see Notch filters). With every word zero, blanking, the notches, DC
removal and the AGC are off, the gain word holds its value (32 after reset)
and the histograms count. Word 1 and the ``dc_shift`` field of word 0 are
registered where they enter ``kg_fe``, so a change to them takes effect one
cycle later than a change to the other fields.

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
7:5    ``blank_limit``     Blanking limit *L* = 2^-(1 + ``blank_limit``) of the
                           window, from one half (0) to 1/256 (7).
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

* if more than *L*·2^W samples of the window were blanked, or f > target +
  tolerance, the gain word steps down by one (not below 0),
* else if target >= tolerance, f < target - tolerance and no more than
  *L*·2^(W-1) samples were blanked, it steps up by one (not above 63),
* else it stays.

Only the samples that the blanking stage zeroes count as blanked here, not
missing samples outside the blanking. The blanking limit is there because
blanked samples leave the full-scale count. A trigger that fires on noise (2 of 4 at the usual
target, for example) blanks mostly the samples near full scale, so the count
falls, the gain rises, more noise triggers, and without the limit the gain
ran to 63 with nearly every sample blanked. With the limit the gain stops
rising once *L*/2 of the window is blanked and falls while more than *L* is,
so it settles where the blanked fraction lies between *L*/2 and *L*. On
noise, then, no setting keeps more than half of the samples blanked for
longer than the few windows it takes the gain to come down. The price is that pulsed interference whose
blanked duty exceeds *L* also lowers the gain, so *L* should be set above the
expected pulse duty. The default of one half suits every pulse case in the
tests (duty below 0.1).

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
  without the pulses, and the pulses themselves do not pull it down as long
  as *d* stays below *L*/2.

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
Addresses are word addresses. The address is decoded into one-hot selects
in the cycle of acceptance, and the answer is the OR of the selected words.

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
0x40            Notch 1 frequency word *w*
0x41            Notch 1 status: bit 0 converged, bits 15:8 convergence count,
                bits 23:16 loss count (both 8 bits, wrapping)
0x42            Notch 1 mean input power of the last window, 2^-8 step²
0x43            Notch 1 mean output power of the last window, 2^-8 step²
0x50 to 0x53    Notch 2, same order
other           Zero
=============== =============================================================

Decimator (E1 instance)
-----------------------

The E1 instance (``Decimator`` = 1) feeds ``kg_acq`` with an integrate-and-dump
stream at about 4.092 MSPS. A 32-bit phase accumulator starts at zero after
reset and, for every released sample, adds four times the code-rate word on
``acq_code_rate`` (2^-32 chip per tick, bits 29 to 0 shifted up by two). The
word comes from ``kg_acq``, which sets it per job to the code rate of the
search's centre Doppler, so each output is one quarter of a received chip at
that Doppler. Out of reset it is the nominal 183,072,981, a step of
732,291,924, which is 4,092,000.0002 samples per second. A new word applies
from the first sample released at least one cycle after it, because the
decimator registers the word on entry. The released samples (after requantization,
blanked ones as zero) are summed, and the sample whose addition carries out
of the accumulator is the last of its sum. The sum is then output and the
next sum starts from zero. Any step above 2^32 / 6 gives five or six samples
per output, so I and Q lie within ±42 and fit the eight signed bits of
``kg_acq_sample_t``. Every job rate qualifies, because a carrier rate of
±12 MHz moves the step by less than 1 %.

For example, a job centred on +5 kHz asks for 183,072,981 + 581 = 183,073,562,
a step of 732,294,248. The stream then runs 3.2 ppm fast, and over a 64 ms
dwell it gains the 0.83 quarter chip that the satellite's code gains on the
nominal rate.

When sample *n* closes a sum, ``acq_sample_valid`` is high for one cycle in
phase 1 of tick *n* + 20, and ``acq_sample`` holds the sum until the next
output. The E5a instance drives ``acq_sample`` and ``acq_sample_valid`` to
zero and leaves ``acq_code_rate`` unused. ``make test-acq_decim`` compares the
decimator, sum by sum, with the model's decimator over 400,000 samples and 61
code-rate words from the nominal rate to both ends of the carrier-rate range.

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
first sample of every run of blanked samples. ``ext_events.notch`` pulses for
one cycle when either notch of the band raises a convergence or a loss event
(see Notch filters). The host's ``STATUS_EXT`` holds both (bits 0 and 1 for
E1, bits 2 and 3 for E5a), and the window's status words tell which notch and
which event it was.

Reset
-----

``rst_n`` clears the time base, the capture window, the blanking delay line,
full-scale history, hold and counters, the pipeline valid flags, the DC
estimates, the histograms, the AGC window, the decimator and the whole state
of both notches (frequency word 0, zero 1 + 0j, filter state, power sums,
flags and counts). A pulse being blanked when reset is asserted is
forgotten, and blanking after reset starts only from a new trigger.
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
released samples against the Python model,      18,482 samples, all equal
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
AGC, 10 dB louder input, no blanking            gain 46.8 to 33.5, settled (within
                                                one step of the final mean) after
                                                13 windows, limit 15
AGC, CW tone of 3 σ per component               mean gain 38.2, expected 38
AGC, pulses of peak 60 σ every 1,000 samples,   duty 0.0922 from the counter,
4 of 4, ``pre`` 15, ``hold`` 24                 mean gain 47.0, expected 47
same pulses, blanking off                       gain 43 (for information)
AGC on noise, trigger 2 of 4, ``pre`` 2,        gain 47.7 and 47.8 (E1, E5a)
``hold`` 8, ``blank_limit`` 0 (*L* = 1/2)       against 46.8 clean, limit ±3
                                                steps; blanked 0.384 and 0.396,
                                                limit 0.5
same, ``blank_limit`` 2 (*L* = 1/8)             gain 45.6 and 45.5, blanked
                                                0.092 and 0.097, limit 0.125
=============================================== =================================

The rate figure is limited by the whole-tick stamps of the first and last
output (±0.17 ppm over this run). The accumulator's own error is 0.00004 ppm.
The model follows this document, as the design does, so it checks the design
against the document but cannot find a fault in the document itself.

``make test-fe_notch`` runs ``dv/tb/fe/tb_fe_notch.sv``, two ``kg_fe_notch``
in series as in ``kg_fe``, driven from a stimulus file that
``dv/scripts/notch_run.py`` writes. The samples come one every four to nine
cycles. The checker runs the bit-exact model ``dv/model/kg_notch.py``,
written from this document, and compares every output sample, blank flag,
frequency word, status word and window power of both notches, and the count
of event pulses. The stimulus has three parts:

* 12,000 samples of random full-range values, small values and a loud
  tone, 5 % blanked, with random control and start words every 400 samples
  (enable, freeze, every radius, step, window, depth and gain), and two
  resets that cut samples off in both notches,
* 30,000 samples of one tone 40 dB over the noise at 1.5 MHz, 5.5 steps,
  through the 4-bit ADC, with the first notch started 200 kHz below it, then
  frozen, disabled for 10 samples, restarted and reset,
* 30,000 samples of two tones (1.5 MHz at 4 steps and -3.1 MHz at 3 steps)
  with 100 blanked samples, one notch started near each.

================================================ ================================
Check (``make test-fe_notch``)                   Result
================================================ ================================
records against the model, both notches          143,991 equal, 3 samples cut
                                                 off at each reset
event pulses against the model                   201 and 7, equal
one tone: time to the 30 dB error (7.6 kHz),      5,232 samples against 4,971
k = 4, s = 6, limit ±25 %                        (ratio 1.05)
two tones: each notch within 10 kHz of its tone  1,493.4 and -3,099.8 kHz
================================================ ================================

The test takes 33 CPU seconds, build included.

``make test-fe_notch_inside`` runs the notch part of the ``kg_fe``
testbench, with both notches inside both instances and DC removal on. E1
carries one tone that starts at 1.5 MHz (5 steps) and moves by 80 kHz over
the run, and E5a two tones (1.5 MHz at 5 steps and -3.1 MHz at 1 step),
over noise of 0.8 steps with 1 % missing and 1 % extra strobes. The words
change in phase 0 of a tick, so the first notch uses them from sample *m* -
17 and the second from *m* - 18 for a change in tick *m*. The run is:

* 12,000 ticks with the first E1 notch and both E5a notches running,
* 4,000 ticks with all of them frozen while the E1 tone moves on, then free,
* the first notch of each band disabled for 300 ticks and enabled again from
  a new start word, and the second E1 notch enabled on the same tone,
* 8,000 more ticks, then the strobes stop.

The testbench logs every captured code, every released sample and every
word change, and reads the four status words of every notch after the last
sample. ``notch_run.py fe`` runs DC removal, both notches of
``kg_notch.py`` and the requantization on the captured codes and compares
every released sample and the final status, bit for bit. It also counts the
samples that the notches changed, so a run with the notches off would fail.

=============================================== =================================
Check (``make test-fe_notch_inside``)           Result
=============================================== =================================
released samples, both bands                    58,820 equal (28,714 and 29,017
                                                changed by the notches)
final frequency, status and window powers       equal in all four notches (E1
                                                first notch 1,585.2 kHz, E5a
                                                1,514.6 and -3,178.2 kHz)
change of the words one tick early or late      fails the comparison
=============================================== =================================

``make test-fifo_unit`` checks ``kg_fifo`` at depths 4, 16 and 512 for order,
count, reset in mid-traffic and readiness after reset, and measures one pop
per cycle over 2,000 cycles with both sides always willing.

Open items
~~~~~~~~~~

* A blanking burst that straddles a correlator dump is not run through
  ``kg_fe``. ``make test-engine_blank`` drives blank flags straight into the
  engines, with bursts across E1 and E5a dumps.
* ``fe_notch_inside`` does not check the event pulses of the notches
  inside ``kg_fe`` cycle by cycle, only the convergence and loss counts that
  the status words hold at the end.
* The notch check compares the window sums only after the shift by 8 and the
  mean powers after the shift by W, so an error of one in a single square is
  rarely seen. A square raised by one whenever its upper partial product is
  odd, applied to a copy of the RTL, passed ``make test-fe_notch``, while an
  error of 1,024 in the same place failed it.
* Each notch has its own nine multipliers and four squarers. Sharing them
  over the four cycles of a tick would cut the area and is not done.
* Histogram saturation at 2^24 - 1 is built but not exercised by the test.
* The AGC is checked with a testbench plant whose amplitude doubles every
  eight gain steps. The gain law of the real RF front end is not modelled.
