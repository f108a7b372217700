kg_disc: discriminators
=======================

kg_disc turns each coherent window from kg_coh into the carrier phase error,
the FLL frequency error, the code error, the seven tap magnitudes and the
prompt and noise powers. Every window runs through the same schedule on one
pipelined CORDIC of 16 micro-rotations, two register stages each, and one
pipelined multiplier. A new window can start every 38 cycles. The last result
of a window is written 84 cycles after it starts, so up to three windows
overlap, and every register that a window writes is read before the next
window can overwrite it.

The unit is built from these modules:

=================== =========================================================
Module              Contents
=================== =========================================================
``kg_disc``         schedule, input normalization, result scaling,
                    three-entry output buffer
``kg_cordic``       16-step CORDIC in vectoring and linear mode with fixed
                    shifts, two register stages per step (low and high
                    halves of each addition)
``kg_disc_mul``     six-stage signed 33 x 33 multiplier
=================== =========================================================

Ports
-----

kg_disc takes the configuration struct ``Cfg`` (default ``KgCfgShipped``) like
its neighbours. It sizes ``disc_cfg`` to ``Cfg.num_engines * 4`` channels.

============== ========= ================== ===================================
Port           Direction Type               Meaning
============== ========= ================== ===================================
disc_cfg       in        kg_disc_cfg_t[]    per channel: ``dll_mode`` and
                                            ``dll_gain``
coh_txn        in        kg_coh_txn_t       coherent window, valid/ready
txn            out       kg_disc_txn_t      results, valid/ready
============== ========= ================== ===================================

``disc_cfg[c]`` is sampled in the cycle a window of channel *c* is accepted.
``coh_txn_ready`` is low during reset, in the first cycle after it, for 37
cycles after each accepted window, from the 39th to the 45th cycle after it
(see Schedule) and while the output buffer has no room for the results in
flight.

Outputs
-------

Every field of ``kg_coh_txn_t`` that ``kg_disc_txn_t`` shares is passed
through unchanged, ``tap_set`` included. The results are:

============ ================= ==============================================
Field        Format            Definition
============ ================= ==============================================
phase_err    signed, 2^-16     angle of the prompt P, four-quadrant or
             cycle             two-quadrant (see below)
freq_err     signed, 2^-16     atan2(cross, dot) of the half prompts a
             cycle             (``half_first``) and b (``half_second``), with
                               dot = a_I b_I + a_Q b_Q and
                               cross = a_I b_Q - a_Q b_I, four-quadrant
code_err     signed, 2^-14     discriminator of the window's tap set and the
             chip              channel's DLL mode (see Code error)
mag_ve ...   unsigned, sum     magnitude of VE, E, NE, P, NL, L and VL, in
mag_vl       scale             every set and mode
power_p      unsigned 64-bit   P_I^2 + P_Q^2, exact
power_n      unsigned 64-bit   N_I^2 + N_Q^2, exact
============ ================= ==============================================

A zero vector gives a zero angle. Angles wrap, so +0.5 cycle reads -32,768.

freq_err is the carrier phase advance from the first half of the window's
last epoch to its second half. It is positive when the incoming carrier runs
ahead of the NCO. A frequency in cycles per second is freq_err times 2^-16
divided by half the epoch (2 ms for E1, 0.5 ms for E5a). Both halves come
from the same epoch, so neither the secondary chip nor the half-cycle
ambiguity flips it.

Carrier phase
~~~~~~~~~~~~~

The prompt angle is four-quadrant when the window's ``sync`` field says
found, rotation 0 and no complement, which kg_coh reports for every window
closed while the channel is synchronized and for a window whose sign history
matched the code in phase. Every other window uses the two-quadrant
atan(P_Q / P_I), in which a prompt with negative I is turned half a cycle
first, so the result lies within ±0.25 cycle. A prompt on the negative Q axis
(I = 0) gives -0.25 cycle.

Code error
----------

Let |x| be the magnitude of tap x. The window's ``tap_set`` and the channel's
``dll_mode`` choose the discriminator, on both bands:

============ ========================= =======================================
tap_set      dll_mode                  Discriminator
============ ========================= =======================================
standard     any                       VEMLE (E1) or EMLE (E5a)
multipath    standard (0), reserved    VEMLE (E1) or EMLE (E5a), on the
             (3)                       taps of the multipath set
multipath    narrow (1)                narrow early-minus-late N
multipath    double-delta (2)          double-delta DD
============ ========================= =======================================

The standard discriminators are those of release 1.0, bit for bit. The
reference thesis (section 3.5.3.5) tracks E1 with a four-tap VEMLE at
0.5-chip early-late and 1-chip very-early very-late spacing, and E5a with an
EMLE at 1-chip spacing. We form both as a normalized early-minus-late ratio:

* E1: D = ((|VE| + |E|) - (|L| + |VL|)) / (|VE| + |E| + |L| + |VL|),
  code_err = 0.75 D
* E5a: D = (|E| - |L|) / (|E| + |L|), code_err = 0.5 D

For the ideal BOC(1,1) correlation, D is 0.67 at a 0.5-chip error and keeps
its sign out to 0.7 chip, so the E1 gain of 0.75 reads a 0.5-chip error as
0.5 chip. Near zero the slope is steeper (about 2.7 per chip at zero) and
dips between 0.1 and 0.2 chip, which is the undulation the thesis mentions.
For E5a, 0.5 D is the code error exactly within ±0.5 chip for the ideal BPSK
correlation.

The multipath discriminators are normalized the same way and then scaled by
the channel's ``dll_gain`` G, an unsigned 4.12 factor (see Slopes and gain
words):

* narrow: N = (|NE| - |NL|) / (|NE| + |NL|), code_err = N G / 4096
* double-delta: DD = ((|NE| - |NL|) - (|E| - |L|) / 2) / |P|,
  code_err = DD G / 4096

In every mode a positive code_err means that the incoming code is ahead of
the prompt replica, so the code phase must increase. With NE, E early and NL,
L late (negative offsets early), a code ahead of the prompt raises the early
taps, so all four discriminators have the same sign for the same code error.
code_err is 0 when the ratio's denominator is zero. Before the gain, the
quotient is limited to ±(2 - 2^-15), which only DD can reach (a noisy window
can have |NE| - |NL| above |P|), and code_err saturates to -32,768 and
+32,767.

The division runs in the CORDIC's linear mode and resolves the ratio to
2^-15. No divide operator is used.

Slopes and gain words
~~~~~~~~~~~~~~~~~~~~~

kg_loop's coefficients assume the slope of the band's standard code_err on
the ideal correlation function, S = 2 per chip on E1 and S = 1 per chip on
E5a. The slope of a multipath ratio at zero code error depends on its spacing
and on the front-end band, so the host sets G = round(4096 S / slope), and
code_err then has the slope S in every mode, so the code loop keeps the
schedule's bandwidth. The table gives the slopes on the band-limited
correlation function (sine-phased BOC(1,1) through an ideal 16 MHz band for
E1, BPSK through 20 MHz for E5a, normalized to R(0) = 1) and the words that
follow. The slopes are computed by ``python3 dv/model/kg_multipath.py
--slopes``, the float model of the correlation function. Offsets are in
sixty-fourths of a chip, negative early.

====== ============== ============================ ============ ============
Band   Mode           Taps                         Ratio slope  dll_gain
                                                   (1/chip)
====== ============== ============================ ============ ============
E1     VEMLE          VE -32, E -16, L +16, VL +32 2.524        none
E1     narrow 3/32    NE -3, NL +3                 3.823        2142
E1     double-delta   NE -3, NL +3, E -6, L +6     3.734        2194
E5a    EMLE           E -32, L +32                 2.447        none
E5a    narrow 1/4     NE -8, NL +8                 0.557        7355
E5a    double-delta   NE -16, NL +16, E -32, L +32 0.602        6807
====== ============== ============================ ============ ============

On the same band-limited function the standard code_err has a slope of
0.75 x 2.524 = 1.893 on E1 and 0.5 x 2.447 = 1.223 on E5a, 5 % below and 22 %
above the S that kg_loop assumes. This is the behaviour of release 1.0 and is
left as it is.

Example. An E1 channel in the narrow mode at 3/32 chip with G = 2142 and the
incoming code 0.01 chip ahead has N of about 0.0382, so code_err is about
0.0382 x 2142 / 4096 = 0.0200, or 328 in units of 2^-14 chip, which is S
times the code error.

Bit-exact definition
~~~~~~~~~~~~~~~~~~~~

The code error and the magnitudes are defined exactly by the integer steps
below. Every ``>>`` is an arithmetic shift (floor), ``msb(b)`` is the index
of the highest set bit, and no step overflows its register, so the steps can
be run on unbounded integers. The CORDIC works on 37-bit x and y and a 22-bit
angle.

Vectoring (magnitudes and angles). For a tap with components (I, Q):

.. code-block:: text

   x, y, z = I, Q, 0
   if x < 0:                          # half-turn
       x, y = -x, -y
       z = (-2^19 if Q < 0 else 2^19) if four_quadrant else 0
   b = x | (y if y >= 0 else ~y) | (1 if y < 0 else 0)
   zero = (b == 0);  s = 0 if zero else 33 - msb(b)
   x, y = (x << s, y << s) if s >= 0 else (x >> -s, y >> -s)
   for i in 0 .. 15:
       if y >= 0: x, y, z = x + (y >> i), y - (x >> i), z + A[i]
       else:      x, y, z = x - (y >> i), y + (x >> i), z - A[i]
   raw = x >> (s - 16) if s >= 16 else x << (16 - s)
   mag = min(((x >> 4) * 2608131497) >> (28 + s), 2^32 - 1)

with A = 131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163,
81, 41, 20, 10, 5 (atan 2^-i in 2^-20 cycle) and 2,608,131,497 = round(2^32 /
K) for the gain K of 16 micro-rotations. four_quadrant applies to the prompt
only, as described above, and the magnitude does not depend on it. The
prompt's phase_err is (z + 8) >> 4 in 16 bits, or 0 when zero is set. The
FLL angle runs the same steps on (dot, cross), always four-quadrant.

Numerator and denominator, from the raw magnitudes:

============ ========================================= =======================
Mode         num                                       den
============ ========================================= =======================
VEMLE        (raw VE + raw E) - (raw L + raw VL)       (raw VE + raw E) +
                                                       (raw L + raw VL)
EMLE         raw E - raw L                             raw E + raw L
narrow       raw NE - raw NL                           raw NE + raw NL
double-delta (2 raw NE - raw E) - (2 raw NL - raw L)   2 raw P
============ ========================================= =======================

The double-delta ratio is taken over 2|P| so that no halving truncates.

Division (linear mode), when den is not zero:

.. code-block:: text

   b = den | (num if num >= 0 else ~num) | (1 if num < 0 else 0)
   s = 33 - msb(b)
   x, y = (den << s, num << s) if s >= 0 else (den >> -s, num >> -s)
   z = 0
   for i in 0 .. 15:
       if y >= 0: y, z = y - (x >> i), z + 2^(20 - i)
       else:      y, z = y + (x >> i), z - 2^(20 - i)

Scaling, with z the quotient in 2^-20:

============ ==================================================================
Mode         code_err
============ ==================================================================
VEMLE        (3 z + 128) >> 8
EMLE         (z + 64) >> 7
narrow,      min(max((z G + 2^17) >> 18, -32768), 32767)
double-delta
============ ==================================================================

code_err is 0 when den is 0. Because |z| < 2^21, the quotient is limited to
±(2 - 2^-15) as stated above.

Schedule
--------

Each operation passes a four-stage input pipeline (select, half-turn,
leading-bit search, shift) and then the 32 CORDIC stages, so its result
is ready 36 cycles after it is selected. The selected operands are registered
before the half-turn because the 52-bit negation does not fit in the cycle
of the select. The CORDIC accepts an operation in every cycle, and the seven
tap operations enter in consecutive cycles. The shift places the top bit of
the larger component at bit 33 of the 37-bit CORDIC word, so the angle
precision does not depend on the signal level. A magnitude is read from the
CORDIC's x, multiplied by round(2^32 / K) and shifted back by the
normalization.

======= ======================================= ============== ===============
Cycle   Input stage                             CORDIC start   Multiplier
======= ======================================= ============== ===============
0-6     P, VE, E, L, VL, NE, NL                 4-10
9-17                                                           a_I b_I,
                                                               a_Q b_Q,
                                                               a_I b_Q (9-11),
                                                               a_Q b_I (13),
                                                               P_I^2, P_Q^2,
                                                               N_I^2, N_Q^2
                                                               (14-17)
20      FLL                                     24
28      window fields and mode copied
36-42                                                          gain of P, VE,
                                                               E, L, VL, NE,
                                                               NL
43-45   sums (43, 44), division (45)            49
57      fields written to the output buffer
81-83   quotient scaled
84      code error written, entry valid
======= ======================================= ============== ===============

The numerator and denominator are formed from the raw magnitudes, before the
gain correction, which cancels in every ratio. The early and late sums of the
mode take one 52-bit addition each at cycle 43 and their difference and sum
(or 2|P|) one more at 44. The tap results come out of the CORDIC at cycles 36
to 42, the FLL angle at 56 and the quotient at 81. The multipath scaling is a
22 x 16 product in three stages (the partial products of the four nibbles of
G at 81, their sums in pairs at 82, the last sum, rounding and saturation at
83). The standard scaling is done at 81 and waits, so every mode has the same
latency.

Windows are at least 38 cycles apart, and each register is read before the
next window writes it: the window's fields and configuration are copied from
the input at 28, the powers (formed at 21 and 23) at 45, and the zero test of
the denominator, the mode and the gain word at 57. The normalization shift
and the zero flag of each operation travel beside the CORDIC. The multiplier
is used from cycle 9 to 42, which is shorter than a frame, so two windows
never meet there.

The division cannot be placed inside one frame, because it waits for the tap
magnitudes. A window that starts 39 to 45 cycles after the previous one would
put one of its tap operations on the CORDIC in the cycle of the previous
division, so ``coh_txn_ready`` stays low then, and such a window starts 46
cycles after the previous one. Back to back, windows are 38 cycles apart. An
entry of the output buffer takes the window's fields at cycle 57 and its code
error at 84, when it becomes valid. The buffer's three entries and a credit
count make sure that every window in flight has room, so the schedule never
stalls once started.

The loop latency budget allows kg_disc at most 48 cycles per channel. At 38
(46 in the worst spacing), 64 channels dumping in one tick pass kg_disc in
at most 64 x 46 = 2,944 cycles, against 8,192 cycles to the apply tick.

Measured by ``make test-disc_unit``:

=============================================== ==========================
Measurement                                     Result
=============================================== ==========================
64 windows back to back, output always ready    38 cycles per channel
accept to output transfer                       86 cycles
=============================================== ==========================

Accuracy
--------

The design bounds below are checked on every result of the test, against a
double-precision model of the definitions above (the multipath ratio limited
to ±2). The test uses random windows whose components have random sign and
a magnitude drawn up to a random power of two (so the full 32-bit and 24-bit
ranges are covered with small vectors as often as large ones), zero vectors,
windows near the correlation peak in the multipath set, and 64 prompts on
the axes, the diagonals and the ±0.5-cycle boundary. Every mode runs with
the gain words of the table and with random words.

================ ============================ ===============================
Result           Bound                        Largest error seen
================ ============================ ===============================
phase_err,       2 LSB (2^-16 cycle)          0.90 and 0.89 LSB
freq_err
code_err,        2 LSB (2^-14 chip)           0.75 LSB
standard
code_err, N, DD  2 + G / 4096 LSB             6.78 LSB, 1.63 LSB inside its
                                              bound
magnitudes       2 + 2^-26 of the magnitude   2.60
power_p, power_n exact                        exact
================ ============================ ===============================

The test also runs the integer steps of the bit-exact definition on every
window and compares code_err, phase_err, freq_err and every magnitude bit for
bit (5,265 windows on seed 1, none differ). Directed windows check a zero
denominator in both multipath modes (code_err 0), a double-delta quotient
beyond 2 (G = 2048 gives 16,384), a saturated gain (G = 65,535 gives
32,767), and that EMLE, narrow and double-delta give the same sign for 16
code errors of ±1/128 to ±1/16 chip on a triangle correlation.

Timing
------

Each CORDIC micro-rotation takes two register stages. The first adds the low
19 bits of x and y and the low 11 bits of z, with the direction taken from the
sign of y, and registers the three carries. A subtraction adds the inverted
operand with a carry in, so no negation comes before it. The second stage
adds the high halves with those carries, and takes its direction again from
the sign of y, which it holds in its own high half. With one micro-rotation in
one stage, the sign register drove 92 loads with no buffer (2.2 ns before
placement) ahead of the 37-bit addition (34 levels), at -1.56 ns against
96 MHz. The select and half-turn were one cycle until the first synthesis
(-0.84 ns there), and the selected operands are now registered between them.
After that split the CORDIC met the clock, and the multiplier's 16 x 16
partial products (-0.49 ns) and its 64-bit negation (-0.46 ns) were the worst
paths. The multiplier now forms its partial products from eight 16 x 8 ones
and negates in two halves, low half first. The sums of the code error were
then the last miss (-0.05 ns, two endpoints, 30 levels), with the early and
late sums and their difference in one cycle, so they take one addition a
cycle. The gain product of the multipath code error missed by 1.17 ns (seven
endpoints) with two 22 x 8 partial products in one cycle, so it now takes the
four nibbles of G in one cycle and their sums in the next two. With that the
unit meets 96 MHz at the slow corner with the kg_top port budgets, 0.84 ns
to spare, and its worst path is the half-turn negation of the input stage
(``make synth-kg_disc``: 119,764 cells, 8,470 flops, 1.51 mm2 before
placement).
