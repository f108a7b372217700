kg_loop: carrier and code loop filters
======================================

kg_loop closes the carrier and code loops of every channel. It takes one
window at a time from kg_lock, already judged and tagged with a loop mode,
reads the channel's three integrators from its state RAM, runs the filters
with the coefficients of the window's band and T_I step, writes the
integrators back and sends one rate command to the channel's NCO. The carrier
loop is an ATAN2 PLL of second or third order (``pll_third_order``) with FLL
assistance during pull-in. The code loop is a first- or second-order DLL
(``dll_second_order``) on top of the nominal chip rate and carrier aiding.

Because kg_lock sits in front, a window that kg_lock rejects never moves the
loop. In a coast the integrators stay frozen and the NCO is driven from the
frequency integrator alone, so a noise-driven proportional term is never held
through a fade.

Ports
-----

================= ===== =======================================================
Port              Dir   Meaning
================= ===== =======================================================
chan_cfg          in    channel configuration, ``pll_third_order`` and
                        ``dll_second_order`` are read when a window is accepted
txn, txn_valid,   in,   window from kg_lock (``kg_lock_txn_t``), valid/ready
txn_ready         out
cmd, cmd_valid,   out,  rate command (``kg_nco_cmd_t``), valid/ready
cmd_ready         in
tbl_req,          in,   host access to the coefficient table (``kg_mem_req_t``)
tbl_req_valid,    out
tbl_req_ready
tbl_rsp,          out   read data, one cycle after the read is accepted
tbl_rsp_valid
================= ===== =======================================================

Filter arithmetic
-----------------

Rates are kept in NCO units (2^-32 cycle or chip per 24 MHz tick) with 32
more fraction bits, so every integrator is a signed 64-bit Q32.32 number. The
errors come from kg_disc: ``phase_err`` and ``freq_err`` in 2^-16 cycle and
``code_err`` in 2^-14 chip, positive when the signal is ahead of the replica.
Each gain G is an unsigned 32-bit table word, and a product G·e is an exact
integer in the integrators' units. Sums wrap at 64 bits.

With F the carrier frequency integrator, A the carrier acceleration
integrator, C the code integrator, u = 1 in pull-in and track and 0
otherwise, and f = 1 in pull-in only, one window does::

   if first:  F = carr_rate * 2^32,  A = 0
   A' = A + u*G3*phase_err
   F' = F + u*G2*phase_err + f*Gf*freq_err + u*A'
   carrier = F' + u*G1*phase_err
   carr_rate = sat32(round(carrier))

   aid = floor(carr_rate * R / 2^8)
   base = N + aid
   if first:  C = code_rate * 2^32 - base
   C' = C + u*D2*code_err
   code = base + C' + u*D1*code_err
   code_rate = clamp(round(code), 0, 2^32 - 1)

where round(x) is floor(x / 2^32) plus bit 31 of x (nearest, halves up),
``carr_rate`` and ``code_rate`` on the ``first`` line are those of the window,
and F', A' and C' are written back. For a second-order PLL G3 is zero, for a
first-order DLL D2 is zero, and those integrators then stay at their fresh
values. The nominal chip rates N and the aiding ratios R are constants of the
generated package ``kg_loop_coef_pkg``:

======== ============================================= ==========================
Band     N (2^-64 chip per tick)                       R (chip per cycle, 2^-40)
======== ============================================= ==========================
E1       round(1.023e6 / 24e6 · 2^64)                  round(1.023 / 1575.42 · 2^40)
E5a      round(10.23e6 / 24e6 · 2^64)                  round(10.23 / 1176.45 · 2^40)
======== ============================================= ==========================

Aiding uses the commanded carrier rate of the same window, so the code NCO
follows the carrier NCO exactly, coast included. On ``first`` the code
integrator absorbs whatever the loaded code rate holds beyond nominal and
aiding, so the first command keeps the loaded code rate apart from the DLL
correction.

With a first-order DLL that difference stays in C for the whole run, and
the DLL settles where D1·code_err cancels it, off the signal. A load or start
must therefore give a code rate that agrees with its carrier rate. kg_handover
derives the E5a code rate from the carrier for this reason, and kg_acq forms
its loaded code rate from the carrier it found as well.

Modes
-----

========== ===================================================================
Mode       Behaviour
========== ===================================================================
LoopPullIn PLL and FLL update F and A, DLL updates C, full command
LoopTrack  PLL updates F and A, DLL updates C, full command
LoopCoast  no update, command from F' = F and C' = C without proportional terms
LoopHold   no update and no command (the NCO keeps its rates)
========== ===================================================================

A ``first`` window always writes fresh integrators, in every mode. kg_lock
also marks a window ``first`` when the channel was idle in kg_lock, so RAM
contents from before a reset never reach a live channel.

Command
-------

The command is ``CmdRate`` from ``SrcLoop`` with the window's channel and
generation and ``apply_tick`` = window tick + 2,048. Slew and NCO-state fields
are zero.

Timing
------

The unit holds one window at a time. ``txn_ready`` is high only when idle.
Neither ``txn_ready`` nor ``tbl_req_ready`` is high in reset or in the first
cycle after it. A reset drops the window in progress, and its integrators may
or may not have been written, which is harmless because every channel starts
again with a ``first`` window.
The command is offered 24 cycles after the edge that accepts the window, and
the next window can be accepted in the cycle after the command is taken, so a
window costs at least 26 cycles (kg_disc needs 32 per channel). A hold window
returns to idle 24 cycles after acceptance. Every product goes through one
multiplier of a signed and an unsigned 17-bit operand, one operation per cycle
in cycles 1 to 16: the low and then the high half of each gain, and four
partial products of the carrier command and the aiding ratio. The operands
are selected and registered in the cycle before their product (the first pair
while the unit is idle, from the window on the port), and each result is
registered before it is summed, and no stage adds more than three 64-bit
operands.

State RAM
---------

The state RAM is ``kg_ram_sp`` of ``trk_ram_depth`` x 64. Channel *c* uses
words 8c to 8c+2: F, A and C. The words are read in the accepting cycle and
the two after it, and written in cycles 22 to 24 after acceptance. The RAM
has its output register (``OutReg``), so each word is taken two cycles after
its read, in cycles 2 to 4. Words 8c+3
to 8c+7 are unused.

Coefficient table
-----------------

The table holds one entry per band and T_I step (``kg_ti_epochs``), 16 word
slots per entry, of which nine are used. The host address is a word address::

   addr[15:8] = 0,  addr[7] = band (0 E1, 1 E5a),  addr[6:4] = T_I step,
   addr[3:0] = slot

==== ========== ==============================================================
Slot Name       Use
==== ========== ==============================================================
0    pll2_k1    second-order PLL, proportional (G1)
1    pll2_k2    second-order PLL, integrator (G2)
2    pll3_k1    third-order PLL, proportional (G1)
3    pll3_k2    third-order PLL, first integrator (G2)
4    pll3_k3    third-order PLL, second integrator (G3)
5    fll_kf     FLL gain into F (Gf)
6    dll1_k1    first-order DLL (D1)
7    dll2_k1    second-order DLL, proportional (D1)
8    dll2_k2    second-order DLL, integrator (D2)
9-15 —          reserved, read 0, writes ignored
==== ========== ==============================================================

Reads of any address outside the map return 0 and writes there are ignored.
``tbl_req_ready`` is always high. A read answers with ``tbl_rsp_valid`` and
its data one cycle after acceptance, and a write has no response. The table is
in flops and is reset to the generated values. A window latches its gains when
it is accepted, so a host write in that cycle or later affects the next
window of that entry.

Reset contents
~~~~~~~~~~~~~~

``dv/scripts/gen_loop_coef.py`` generates ``rtl/trk/kg_loop_coef_pkg.sv``
from the loop-bandwidth schedule of the reference thesis, section 3.5.3.5:

=============== ================== ==============
T_I             Carrier B_N        Code B_N
=============== ================== ==============
up to 40 ms     10 Hz              5 Hz
60 ms           8 Hz               3.33 Hz
80 ms           6 Hz               5 Hz
100 ms          5 Hz               5 Hz
=============== ================== ==============

The code loop narrows to 3.33 Hz at 60 ms alone, where the thesis wants its
B_N T_I at 0.2. At 80 and 100 ms it is back at 5 Hz, so the DLL runs at
B_N T_I of 0.4 and 0.5.

The loops are designed in the digital domain. The script models one update
exactly: the discriminator sees the mean phase error over the window, the NCO
integrates rate, and a command takes effect 2,048 ticks after the window ends
(the old rate holds until then). It takes the usual continuous prototypes
(second order with a damping of 0.707, third order with coefficients 1.1 and
2.4, first order), builds the gains from them per window and scales the
natural frequency by bisection until the discrete noise bandwidth
sum(h^2)/(2 T_I), from discriminator noise to the phase the discriminator
sees, equals B_N (1 - B_N T_I / 2). That is the bandwidth in the coherent
jitter expression of the reference thesis, section 3.6.2, so the designed
loop's thermal jitter is that of the expression. The FLL gain is 4 B_F T_I
with B_F = 4 Hz, and it is zero in entries longer than one epoch because
pull-in always runs at one epoch. On E5a the gain applies to the cross
product of successive block sums that kg_lock puts in place of kg_disc's
frequency on the window that ends a block (see kg_lock), on runs started or
loaded by the host.

The code gains are divided by the slope of kg_disc's code error at lock,
taken from the ideal correlation and the band's taps: 2.0 for the E1 VEMLE
(0.75 times the slope of 2.67 per chip of its ratio) and 1.0 for the E5a
EMLE. Without it the E1 DLL ran at twice its designed gain and about twice
its designed noise bandwidth. At 25 dB-Hz and 80 ms the code error then reached
0.2 chip, the prompt fell by 8 dB, and the fade test coasted the channel with
the code frozen until the coast limit sent it to reacquisition (``make
test-trk_jitter``, E1 at 80 ms).

For every entry and every configuration it can run (second- and third-order
PLL with and without the FLL, first- and second-order DLL) the script
computes the closed-loop poles of the exact model, including the 2,048-tick
delay, and fails unless every pole lies inside the unit circle. The largest
pole radius over the table is 0.9985 (E5a at 1 ms), and 0.9413 at 100 ms where
B_N T_I reaches 0.5. ``python3 dv/scripts/gen_loop_coef.py --summary`` prints
the radius and the achieved bandwidths of every entry, and ``--check``
compares the committed package with the generator's output.

Dynamic stress
~~~~~~~~~~~~~~

Because the design fixes the discrete noise bandwidth and not the natural
frequency, the second-order PLL at long T_I is much narrower than a
continuous loop of the same B_N. Two things narrow it: the target B_N (1 -
B_N T_I / 2) is 3.75 Hz at 100 ms, and the window average and the 2,048-tick
delay raise the discrete bandwidth for a given natural frequency. The steady
phase error of a second-order loop on a Doppler ramp of R Hz/s is R / ω0^2
cycles, so at the -0.8 Hz/s of the acceptance case the table's own ω0 gives:

=========== ======== ============== ==========================
T_I         B_N      ω0 (rad/s)     error at -0.8 Hz/s (deg)
=========== ======== ============== ==========================
20 ms       10 Hz    11.8           2.1
40 ms       10 Hz    8.50           4.0
60 ms       8 Hz     6.10           7.7
80 ms       6 Hz     4.57           13.8
100 ms      5 Hz     3.71           20.9
=========== ======== ============== ==========================

These figures come from the generator's gains (k2 = ω0^2 T_I). A continuous
second-order loop of 5 Hz would have ω0 = 9.4 rad/s and 3.2 degrees. The
errors match the -15 to -20 degrees seen at 80 and 100 ms in ``make
test-trk_e5a_ti``, so they are a property of the schedule and the design
rule, not a fault of the filter arithmetic. A third-order PLL
(``pll_third_order``) has no steady error on a ramp. With the second-order
loop, the bias adds to the thermal jitter against the 30-degree stress
threshold of kg_lock.

Phase error after pull-in
~~~~~~~~~~~~~~~~~~~~~~~~~

On a constant Doppler the second-order PLL has no steady phase error, and in
settled track the mean of the window errors stays within a tenth of a degree
(``make test-trk_bias_sweep``, both bands at 35 to 48 dB-Hz, T_I of 12 and
100 ms). A channel does enter track with an error of its own, though. The
FLL-assisted pull-in removes most of the starting frequency error, and the
rest leaves the loop's usual transient, tens of degrees on a 3 Hz start
error. The FLL's own noise on the half windows adds a random part of either
sign. A strong channel then climbs the T_I schedule at two windows a step
(see kg_lock), so the transient is carried into the long steps, where B_N is
5 to 8 Hz and a window lasts up to 100 ms, and it takes about a second to die
away. Records that are valid in
this time hold the offset. For example, ``make test-trk_bias`` (E1 at 48
dB-Hz, 3 Hz start error, climbing to 100 ms, eight channels) gives:

======= ============= =================== ======================
T_I     Mean (deg)    Spread of channels  Largest channel mean
                      (deg, rms)          (deg)
======= ============= =================== ======================
4 ms    -14.4         11.9                -27.8
12 ms   -11.5         11.1                -24.3
40 ms   -5.7          8.1                 -15.1
80 ms   -2.3          5.2                 -9.8
100 ms  -0.6          2.3                 -2.4
settled -0.05         0.46 (jitter)       -0.21
======= ============= =================== ======================

The first five rows cover the windows in track before 2 s and the last row
those after. The noiseless discrete model of ``dv/scripts/gen_loop_coef.py``,
started from a channel's loop state at its entry to track, follows the same
decay, and kg_disc's phase agrees with the true window mean to 0.1 degree on
average. So the offset is the designed response and not an error in the
filter or the discriminator. It stays inside the 60-degree limit. The valid
E1 records of the saved top-level runs, and the prompts of the same runs,
show the same kind of decay. Holding the climb until the phase error has
settled would shorten it, at the cost of a later 100 ms step.

Thermal jitter at low C/N0
~~~~~~~~~~~~~~~~~~~~~~~~~~

The table's words give back the schedule. Read through the float64 model's
gains, the second-order entries have a discrete noise bandwidth
sum(h^2)/(2 T_I) within 0.1 % of B_N (1 - B_N T_I / 2) at every T_I, B_N T_I
of 0.5 included. In the closed loop the jitter sweep confirms it. With
``+window_trace=1`` it prints, for every measured window, the true mean phase
error and the phase that kg_disc gave the loop. Their difference is the noise
the loop was fed, and filtering it with the loop's impulse response reproduces
the measured jitter to within 1 % at 25 dB-Hz (E5a at 20 ms, E1 at 80 ms).
The noise is white (lag-one correlation within 0.02). So the loop turns its
input into exactly the jitter of the expression, and any excess is already
in the discriminator's input.

At 25 dB-Hz that input is noisier than the expression assumes for two
reasons. ATAN2 adds 7.6 % in sigma on E5a at 20 ms and 1.2 % on E1 at 80 ms,
from a Monte Carlo of arg(A + n) (``make trk-jitter-budget``). The larger
part is the DLL. Its code error scales the prompt by ``1 - |x|`` on E5a and
by ``1 - 3|x|`` on the E1 BOC peak. At the schedule's code bandwidth the rms code
error at 25 dB-Hz is 0.095 chip on E5a at 20 ms and 0.052 to 0.062 chip on E1,
so the prompt loses about 7 % and 12 to 15 % of its amplitude. ATAN2 with
that prompt loss predicts 1.20 and 1.19 times the expression's sigma, where
the sweep measures 1.18 and 1.19. Run with ``+ideal_code=1``, the signal model
correlates as if the code error were zero while the DLL still runs, and the
same points fall to 1.07 and 1.03. Neither the discriminator's word widths
nor its amplitude normalization shows up. At 35 to 40 dB-Hz, where both
effects are small, the noise the loop is fed is within 3 % of the prediction
on both bands (0.99 to 1.05 of the coherent figure).

Verification
------------

``make test-loop_unit`` runs ``dv/tb/looplock/loop_model.py``, an integer
model written from this section, on 4,000 random operations (windows of 64
channels in every mode, both bands, both orders, first windows, table writes
and reads, including addresses outside the map, and resets in the middle of a
window) and replays them in ``tb_loop`` with random stalls on both
handshakes. Every command, every integrator word in the state RAM and every
table read must match the model exactly, and every command must appear 24
cycles after its window. After each reset the testbench checks that no
command or read data is valid, that neither port accepts in the first cycle
after the release, that the interrupted window sends at most one command, and
that the table is back at its reset contents (the following reads and windows
use them). The same script runs a float64 model of the loop in hertz, cycles
and chips with the gains read back from the table and fails if a rate differs
from the integer model by more than 0.51 NCO units. On seed 1 the run has
3,763 windows and 17 resets and makes 3,885 checks, all matching, and the
largest differences from the float64 model are 0.4999 (carrier) and 0.4997
(code) units, the final rounding.

The test does not close the loop around a signal. Jitter, pull-in and
stability against a real discriminator are left to the tracking acceptance
runs at dump level.
