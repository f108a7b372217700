kg_disc: discriminators
=======================

kg_disc turns each coherent window from kg_coh into the carrier phase error,
the FLL frequency error, the code error, the five tap magnitudes and the
prompt and noise powers. Every window runs through the same schedule on one
pipelined CORDIC of 16 micro-rotations, two register stages each, and one
pipelined multiplier. A new window can start every 32 cycles. The last result
of a window is written 79 cycles after it starts, so up to three windows
overlap, and every register that a window writes is read within 32 cycles,
before the next window can overwrite it.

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

The port list is the one of ``u_disc`` in ``kg_top``: ``coh_txn`` in and
``txn`` out, each with valid/ready. ``coh_txn_ready`` is low during reset, in
the first cycle after it, for 31 cycles after each accepted window, from the
38th to the 42nd cycle after it (see Schedule) and while the output buffer has
no room for the results in flight.

Outputs
-------

Every field of ``kg_coh_txn_t`` that ``kg_disc_txn_t`` shares is passed
through unchanged. The results are:

============ ================= ==============================================
Field        Format            Definition
============ ================= ==============================================
phase_err    signed, 2^-16     angle of the prompt P, four-quadrant or
             cycle             two-quadrant (see below)
freq_err     signed, 2^-16     atan2(cross, dot) of the half prompts a
             cycle             (``half_first``) and b (``half_second``), with
                               dot = a_I b_I + a_Q b_Q and
                               cross = a_I b_Q - a_Q b_I, four-quadrant
code_err     signed, 2^-14     0.75 D for E1, 0.5 D for E5a (see below)
             chip
mag_ve ...   unsigned, sum     magnitude of VE, E, P, L and VL
mag_vl       scale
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
~~~~~~~~~~

Let |x| be the magnitude of tap x. The reference thesis (section 3.5.3.5)
tracks E1 with a four-tap VEMLE at 0.5-chip early-late and 1-chip very-early
very-late spacing, whose linear range is ±0.5 chip with some undulation, and
E5a with an EMLE at 1-chip spacing. We form both as a normalized
early-minus-late ratio:

* E1: D = ((|VE| + |E|) - (|L| + |VL|)) / (|VE| + |E| + |L| + |VL|)
* E5a: D = (|E| - |L|) / (|E| + |L|)

and D = 0 when the denominator is zero. For the ideal BOC(1,1) correlation,
D is 0.67 at a 0.5-chip error and keeps its sign out to 0.7 chip, so the E1
gain of 0.75 reads a 0.5-chip error as 0.5 chip. Near zero the slope is
steeper (about 2.7 per chip at zero) and dips between 0.1 and 0.2 chip,
which is the undulation the thesis mentions. For E5a, 0.5 D is the code error
exactly within ±0.5 chip for the ideal BPSK correlation. A positive
code_err means the incoming code is ahead of the prompt replica, so the code
phase must increase.

The division runs in the CORDIC's linear mode. It resolves D to 2^-15, and no
divide operator is used.

Schedule
--------

Each operation passes a four-stage input pipeline (select, half-turn,
leading-bit search, shift) and then the 32 CORDIC stages, so its result
is ready 36 cycles after it is selected. The selected operands are registered
before the half-turn because the 52-bit negation does not fit in the cycle
of the seven-way select. The CORDIC accepts an operation in
every cycle, and the five tap operations enter in consecutive cycles. The
half-turn negates both components when x is negative, so the CORDIC always
starts with x >= 0, and adds ±0.5 cycle to the angle in the four-quadrant
case. The shift places the top bit of the larger component at bit 33 of the
37-bit CORDIC word, so the angle precision does not depend on the signal
level. A magnitude is read from the CORDIC's x, multiplied by
round(2^32 / K) for the gain K = 1.64676 of 16 steps and shifted back by the
normalization.

======= ======================================= ============== ===========
Cycle   Input stage                             CORDIC start   Multiplier
======= ======================================= ============== ===========
0-4     P (0), VE (1), E (2), L (3), VL (4)     P to VL at 4-8
9-17                                                           a_I b_I,
                                                               a_Q b_Q,
                                                               a_I b_Q (9-11),
                                                               a_Q b_I (13),
                                                               P_I^2, P_Q^2,
                                                               N_I^2, N_Q^2
                                                               (14-17)
20      FLL                                     FLL at 24
36-40                                                          gain of P, VE,
                                                               E, L, VL
39-42   sums for D (39-41), division (42)       division at 46
57      fields written to the output buffer
79      code error written, entry valid
======= ======================================= ============== ===========

The numerator and denominator of D are formed from the tap magnitudes with
16 fraction bits, before the gain correction, which cancels in the ratio.
They take one 52-bit addition a cycle as the magnitudes arrive: VE + E at 39
(E alone on E5a), that sum plus and minus L at 40, and VL added to the one and
taken from the other at 41 (nothing on E5a).
The results of P to VL come out of the CORDIC at cycles 36 to 40, the FLL
angle at 56 and the quotient at 78. A product comes out of the multiplier six
cycles after its operands go in.

The next window starts at cycle 32 at the earliest, so a register written at
cycle w must be read by cycle w + 32. The powers, formed at 21 and 23, are
copied at 41, the window's own fields are copied from the input at 28, and
the zero test of the denominator and the band that scale the quotient are
copied at 57. The normalization shift and the zero flag of each operation
travel beside the CORDIC, because the next window's operations enter before
this window's results come out. The multiplier is used from cycle 9 to 40,
which is less than one frame, so two windows never meet there.

The division cannot be placed inside one frame, because it waits for the tap
magnitudes. A window that starts 38 to 42 cycles after the previous one would
put one of its tap operations on the CORDIC in the cycle of the previous
division, so ``coh_txn_ready`` stays low then, and such a window is accepted
43 cycles after the previous one. Back to back, windows are 32 cycles apart.
An entry of the output buffer takes the window's fields at cycle 57 and its
code error at 79, when it becomes valid. The buffer's three entries and a
credit count make sure that every window in flight has room, so the schedule
never stalls once started.

Measured by ``make test-disc_unit``:

=============================================== ==========================
Measurement                                     Result
=============================================== ==========================
64 windows back to back, output always ready    32 cycles per channel
accept to output transfer                       81 cycles
=============================================== ==========================

Accuracy
--------

The design bounds below are checked on every result of the test, against a
double-precision model of the definitions above. The test uses 4,000 random
windows whose components have random sign and a magnitude drawn up to a
random power of two (so the full 32-bit and 24-bit ranges are covered with
small vectors as often as large ones), zero vectors, and 64 prompts on the
axes, the diagonals and the ±0.5-cycle boundary.

================ ============================ ===============================
Result           Bound                        Largest error seen
================ ============================ ===============================
phase_err,       2 LSB (2^-16 cycle)          0.89 and 0.94 LSB
freq_err
code_err         2 LSB (2^-14 chip)           0.75 LSB
magnitudes       2 + 2^-26 of the magnitude   2.62
power_p, power_n exact                        exact
================ ============================ ===============================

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
late sums and their difference in one cycle. With one addition a cycle the
unit meets the clock with 1.54 ns to spare (``make synth-kg_disc``).
