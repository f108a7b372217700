kg_lock: lock detection and channel state
=========================================

kg_lock sits between kg_disc and kg_loop and judges every window before the
loop sees it. For each window it updates the channel's prompt and noise power
averages, its C/N0 and PLI, checks for slips and BOC side peaks, advances the
channel state machine and decides the T_I step. It then passes the window to
kg_loop with a loop mode, sends the window's verdict to kg_meas and, when
needed, a slew command to the NCO, an aided job to kg_acq or a handover
request. The channel flags and the control of kg_coh are live outputs.

The unit is split into five files. ``kg_lock`` holds the sequencer, the state
RAM, the window conditions and the output registers. ``kg_lock_est`` forms the
power averages and C/N0, ``kg_lock_fsm`` is the combinational channel state
machine, ``kg_lock_chan`` holds the per-channel flags and the control of
kg_coh, and ``kg_lock_req`` holds the acquisition job and handover request.

Ports
-----

=================== ===== =====================================================
Port                Dir   Meaning
=================== ===== =====================================================
chan_cfg            in    band, ``ti_target``, ``coast_limit``, ``partner``,
                          ``code_slot`` of each channel
param               in    the 16 tracking parameter words (see Parameters)
chan_active,        in    live channel state from the engines
chan_gen
disc_txn, _valid,   in,   window from kg_disc, valid/ready
disc_txn_ready      out
txn, txn_valid,     out,  window and loop mode to kg_loop, valid/ready
txn_ready           in
cmd, cmd_valid,     out,  slew command (``CmdSlew``, ``SrcLock``), valid/ready
cmd_ready           in
coh_ctrl            out   per channel: ``ti_step``, ``synced``, ``restart``
flags               out   per channel ``kg_lock_flags_t``, live
verdict,            out   one pulse per judged window, no back-pressure
verdict_valid
reacq_job, _valid,  out,  aided acquisition job, held until accepted
reacq_job_ready     in
ho_req,             out,  handover request to the partner, held until accepted
ho_req_valid,       in
ho_req_ready
events              out   one-cycle pulses: ``stale_drop``, ``slip``,
                          ``lock_lost``, ``reacq``, ``sync``
=================== ===== =====================================================

Timing
------

One window is processed at a time. ``disc_txn_ready`` is high only when the
unit is idle, and never in reset or in the first cycle after it. The window is
offered to kg_loop 15 cycles after the edge that accepts it, and its verdict
pulses 11 cycles after that edge. A window whose T_I step differs from the
channel's previous window, and which is not fresh, takes 17 cycles more for
the noise scaling (see C/N0). A slew command, when there is one, is
offered in the same cycle as the window. The next window is accepted once both
have been taken, so windows are accepted at least 17 cycles apart, against
kg_disc's 32. A handover request is raised one cycle after the verdict, and an
acquisition job 35 cycles after it, once its code phase is computed (see
Reacquisition).

A window whose generation differs from ``chan_gen`` of its channel, or whose
channel is inactive, is accepted and dropped with a ``stale_drop`` event and
no other output. A reset leaves every channel idle, so the first window of
each channel after it is fresh. A channel that goes inactive returns to idle
at once: its state, ``synced``, phase lock, coast and saturation flags, T_I
step and pending restart are cleared, and slip count and C/N0 keep their last
values.

Every run of a channel starts from fresh state. kg_lock keeps the last
``chan_gen`` it saw for each channel, and in the cycle after ``chan_gen``
changes (a start or load, active or not) the channel returns to idle as above
and its slip count and C/N0 are cleared too. The engine changes the
generation when the load applies, before the run's first dump exists, so
kg_coh sees ``synced``, ``restart`` and ``ti_step`` low for every dump of the
new run until kg_lock has judged one of its windows. Nothing of the previous
run (its secondary phase in particular) can reach the new one. A window of
the old generation still in flight is judged but writes nothing back.

A window is handled as fresh when it carries ``first`` or its channel is idle
in kg_lock. A fresh window starts the averages, the PLI and every counter from
this window alone, puts the channel in pull-in at T_I step 0, and is passed to
kg_loop with ``first`` set, so kg_loop starts fresh integrators too. A
``sync.found`` on a window that carries ``first`` is ignored, because such a
window holds one dump and no real match. kg_coh would only report one there
if it had seen ``synced`` high, which the rule above prevents.

Estimates
---------

C/N0
~~~~

The prompt and noise powers of the window (``power_p``, ``power_n``) are
averaged over windows as X' = X + (x - X) / 2^s. The prompt's shift s comes
from the channel's window SNR level (see Fade test): it is 0 where a single
window is strong enough and grows for weaker windows, up to ``avg_max_shift``
(default 6). For example, E1 at 20 ms and 30 dB-Hz (level 8) uses s = 0, and
E5a at 1 ms and 30 dB-Hz (level 1) uses s = 6. Noise does not fade, so the
noise average always uses three more halvings, at most 7. Both averages
restart from the window's own powers on a fresh window. When the window's T_I
step differs from the previous window's, the prompt average restarts, but the
noise average is multiplied by the ratio of the two window lengths in epochs
(a constant table, ``kg_lock_noise_ratio``, in 2^-13, for steps one apart) and
then averaged as usual. The noise power of a coherent sum grows exactly with
its length, so the scaled average stays good, while a noise average restarted
from a single window was off by several dB often enough to start false coasts
just after a step. The multiply takes 16 shift-and-add cycles.

The noise correlator sees the same noise as the prompt and no signal, so::

   C/N0 = 10 log10((P - N) / N) + 10 log10(1 / T_I)

with P and N the averages. Both logarithms are taken as the position of the
leading one plus log2(1 + (i + 0.5)/64) from a 64-entry table indexed by the
six bits below it, in 2^-10. The difference is scaled by 49,321 / 2^16 (10
log10 2 in the output's 2^-8 dB per 2^-10 of log2) and 10 log10(1/T_I) comes
from a table by band and step. The result is in 2^-8 dB-Hz, zero when P does
not exceed N, and at most 65,535. No divider is used. The tables keep the
error below 0.07 dB.

PLI
~~~

The PLI is the average of cos(2 phase_err) over windows, X' = X + (c - X) /
2^``pli_shift``, in 2^-14. The cosine comes from a 64-entry table indexed by
the top six bits of 2 phase_err. It is insensitive to a half-cycle error, as
the two-quadrant PLL needs before sync. The sine of 2 phase_err is averaged
the same way (the table read a quarter turn back), and both averages start
from zero on a fresh window, so the PLI has to build up over windows and a
single lucky window cannot show lock. A channel is in lock when its C/N0 is
at least ``cn0_lock`` and its PLI at least ``pli_lock``. The PLI of a locked
loop averages about exp(-1 / (C/N0 T_I)) because of the window's own phase
noise, which is 0.37 for E5a at 1 ms and 30 dB-Hz, so the default threshold
is 0.2. Without a signal the PLI averages zero, and the C/N0 condition fails
as well. The ``phase_lock`` flag is this condition outside coast and
reacquisition.

The length of the vector (cosine average, sine average) shows whether the
phase holds still, whatever its mean. A phase that turns by w radians of 2
phase_err per window leaves a vector of at most 2^-s / |1 - (1 - 2^-s)
e^-jw|, so the default ``fll_lock`` of 0.7 (with s = 3) is reached only below
about 7.7 degrees of 2 phase_err per window, 2.7 Hz at 4 ms. This is the
frequency lock test of pull-in.

Channel states
--------------

The state after a window decides the loop mode of that window, so the window
that starts a coast already leaves the loop frozen.

=========== ============ =====================================================
State       Loop mode    Left when
=========== ============ =====================================================
ChIdle      LoopHold     any window arrives (fresh window, goes to pull-in)
ChPullIn    LoopPullIn,  ``lock_windows`` locked windows in a row after the
            LoopTrack    FLL part (below): to track if synced, else to
                         secondary sync. Pull-in time beyond
                         ``pullin_limit``: to reacquisition
ChSecSync   LoopTrack    ``sync.found``: slew, to track. Time beyond
                         ``pullin_limit``: to reacquisition
ChTrack     LoopTrack    the fade test (below) sees a fade: to coast
ChCoast     LoopCoast    C/N0 at least ``cn0_lock + cn0_hyst``: to track, and
                         the window reports a slip. Coast time beyond the
                         coast limit: to reacquisition
ChReacq     LoopHold     only by a fresh window (a load by kg_acq or handover)
=========== ============ =====================================================

Pull-in runs in two parts. While the window SNR is at least ``fll_snr``
(default 15 dB) it starts with the FLL on (``LoopPullIn``). In this part the
lock counter counts windows with C/N0 at least ``cn0_lock`` and a PLI vector
of at least ``fll_lock`` (see PLI), so it counts while the phase holds
still, even away from zero. After ``lock_windows`` such windows in a row the
FLL is switched off for the rest of pull-in (``LoopTrack``), the counter
starts again and counts locked windows, and ``lock_windows`` of those in a
row end pull-in. Below ``fll_snr`` the FLL part is skipped, because the FLL
measures frequency over half an epoch and its noise would then drive the
frequency integrator further than the error it is there to remove.

The FLL has to go before the lock test. An FLL and a PLL that feed the same
frequency integrator settle where their two terms cancel, so any bias of the
FLL's estimate holds the phase away from zero: 1 Hz of FLL bias gives about
-16 degrees at 4 ms with the default table. Near -40 degrees the PLI sits at
its threshold and the channel could stay in pull-in with the FLL on. The
opposite fault is also closed: with a PLI that started from one window, an
E1 channel loaded 30 Hz off left pull-in after eight windows with 22 Hz
still to go, and the two-quadrant PLL alone could not pull it in.

A channel loaded by an acquisition, with its code within a quarter chip and
its Doppler within a quarter of the verification spacing (``acq`` section),
must reach track with secondary sync within 1 s at 40 dB-Hz and above.

Times are the sum of the window lengths since the state was entered. The coast
limit is ``chan_cfg.coast_limit`` in 10 ms units, or the parameter default
when that field is zero. A ``sync.found`` seen during pull-in is acted on at
once (slew and ``synced``) when the window is in lock and the FLL part is
over, and pull-in then ends directly in track. An earlier match is ignored,
because a turning phase writes sign patterns that can match a wrong rotation.
In track and coast, ``sync.found`` is ignored, because kg_coh reports every
window closed while synced as found with rotation 0.

Fade test
---------

A fade is a loss of the signal, so the test asks whether the prompt power
has fallen to the noise. Its statistics depend only on the window SNR, so the
generated table ``kg_lock_fade`` gives, for each level of window SNR, the
averaging shift s, the threshold and the number of faded windows in a row
that start a coast. The level of a channel is floor(SNR / 2 dB) + 2, from 0
(below -2 dB) to 15 (26 dB and above), from the C/N0 estimate and the window
length. It follows every window before track. In track it moves one level per
four windows toward the level of the window's estimate, and a faded window
or a coast never lowers it, so that a fade does not weaken its own test. On a
T_I change it is taken again from the last C/N0.

A window is faded when its C/N0 estimate is below the lower of ``cn0_lock``
and the level's threshold (a window SNR, plus 10 log10(1 / T_I)), once the
prompt average holds min(2^s, 15) windows. The channel coasts when the run of
faded windows reaches the table's count, or ``fade_windows`` if that is
larger. Any other window ends the run.

``dv/scripts/gen_loop_coef.py`` designs each level at its lower edge. With s
= 0 the window's power over the noise is a noncentral chi-square with two
degrees of freedom, exact. With s > 0 the prompt average is taken as a gamma
variable with the mean and variance of the exponential average, and the
noise average, with its own shift, as a gamma of mean 1, which the script
integrates over. For every shift (and, at s = 0, every run of 1 to 15
windows) it takes the highest threshold at which a false coast has a
probability of at most 10^-6 per window, and keeps the design that sees a 25
dB fade soonest: with s = 0 the mean wait for the run, with s > 0 the time for
the average to fall from the top of the level to the threshold. A level
where no design meets the false rate uses ``cn0_lock``, s = 6 and two faded
windows, which is the behaviour of a heavily averaged estimate.
``python3 dv/scripts/gen_loop_coef.py --summary`` prints the table:

===== ========= ===== ========== ============== ===============
Level SNR (dB)  Shift Run        Threshold (dB)  Windows to see
                                                 a 25 dB fade
===== ========= ===== ========== ============== ===============
0-1   below 0   6     2          ``cn0_lock``   —
2     0 to 2    5     1          -12.7          124
3     2 to 4    4     1          -8.6           54
4     4 to 6    3     1          -7.5           28
5     6 to 8    2     1          -8.3           16
6     8 to 10   0     4          -1.5           7.3
7     10 to 12  0     3          1.6            3.8
8     12 to 14  0     2          3.3            2.2
9     14 to 16  0     1          1.7            1.1
10    16 to 18  0     1          7.6            1.0
11    18 to 20  0     1          11.4           1.0
12    20 to 22  0     1          14.3           1.0
13    22 to 24  0     1          16.8           1.0
14    24 to 26  0     1          19.1           1.0
15    26 up     0     1          21.3           1.0
===== ========= ===== ========== ============== ===============

For example, E5a at 10 ms and 30 dB-Hz (29 dB-Hz at the correlator) has a
window SNR of 9 dB, level 6. It coasts after four windows in a row below
-1.5 dB of window SNR (18.5 dB-Hz). The earlier rule, two windows below
``cn0_lock`` on a single-window estimate, started a false coast there in
``make test-trk_e5a_ti``. At
100 ms and 40 dB-Hz (level 15) the level's threshold of 31.3 dB-Hz is above
``cn0_lock``, so ``cn0_lock`` applies and a drop to 25 dB-Hz does not coast.

Times are the sum of the window lengths since the state was entered. The coast
limit is ``chan_cfg.coast_limit`` in 10 ms units, or the parameter default
when that field is zero. A ``sync.found`` seen during pull-in is acted on at
once (slew and ``synced``), and pull-in then ends directly in track. In track
and coast, ``sync.found`` is ignored, because kg_coh reports every window
closed while synced as found with rotation 0.

Secondary sync
--------------

On ``sync.found`` kg_lock sends one slew with the window's generation and
``apply_tick`` = window tick + 2,048. It carries ``sec_slew`` = rotation and
``carr_slew`` = -2^31 (half a cycle) for a complement, else zero. An E5a
rotation above 63 does not fit the signed seven-bit field and is sent as
rotation - 100, which is the same move modulo the period. ``coh_ctrl.synced``
rises with the decision and ``coh_ctrl.restart`` is held from the decision
until the channel's next window is accepted, which is exactly the one dump
after the slew applies, because dumps of a channel are at least 1 ms apart.
The phase-jump test skips the next window.

Slips
-----

In track, a window flags a slip when

* ``|phase_err|`` exceeds ``slip_phase`` (default 60 degrees, the ATAN2
  threshold of the reference thesis, section 3.6.2), or
* ``|phase_err - previous phase_err|`` exceeds ``jump_phase`` (default 45
  degrees). The loop removes only part of an error within one window, so the
  previous window's error is what it predicts for this one. The test is off
  for the first window after a fresh start, a sync slew or a coast, and in
  any window whose own SNR, C/N0 times T_I, is below ``quiet_snr`` (default
  13 dB). Below that the window's phase noise alone (about 9 degrees at 13 dB,
  20 degrees at 30 dB-Hz and 4 ms) would make false jumps common.

The first window after every coast also reports a slip, because phase
continuity through the fade cannot be shown. A slip increments
``slip_count`` (16 bits, wrapping), pulses ``events.slip`` and sets
``verdict.slip``.

Side peaks
----------

On E1, a window has a side tap when VE or VL exceeds the prompt magnitude by
more than 1/2^``side_margin`` of it. While C/N0 is in lock and the channel is
in pull-in, secondary sync or track, consecutive windows with a side tap on
the same side are counted, and any other window clears the count. At
``side_windows`` windows kg_lock sends a slew of half a chip toward that tap
(``code_slew`` = 2^31 - 1 toward VE, -2^31 toward VL, so the early move is
2^-32 chip short of half a chip) and clears the count. A sync slew in the same
window takes precedence. E5a channels never slew for side peaks.

T_I stepping
------------

T_I moves only in track and at most one step per window. The rule keeps weak
signals at the long T_I they need: low C/N0 alone never steps T_I down.

The thermal jitter of the reference thesis, section 3.6.2, for an ATAN2 PLL
(the dot-product expression, with no correlation loss) is::

   sigma^2 = B_N (1 - B_N T_I / 2) / (C/N0) * (1 + 1 / (2 (C/N0) T_I))   [rad^2]

It falls as T_I grows along the schedule, so a longer step never raises it.
We take the 60-degree ATAN2 threshold as the limit on three sigma, so sigma
must stay within 20 degrees. Solving the expression for C/N0 at 20 degrees
gives the C/N0 each step needs (``kg_lock_step_cn0``, generated):

===== ================== ==================
Step  E1 (dB-Hz)         E5a (dB-Hz)
===== ================== ==================
0     21.71 (4 ms)       23.93 (1 ms)
1     21.71 (4 ms)       21.71 (4 ms)
2     20.30 (12 ms)      20.52 (10 ms)
3     19.71 (20 ms)      19.71 (20 ms)
4     18.83 (40 ms)      18.83 (40 ms)
5     17.57 (60 ms)      17.57 (60 ms)
6     16.32 (80 ms)      16.32 (80 ms)
7     15.46 (100 ms)     15.46 (100 ms)
===== ================== ==================

In a track window that is not a fade:

1. T_I steps down by one (not below step 0) on dynamic stress, that is
   ``stress_windows`` windows in a row with ``|phase_err|`` above
   ``stress_phase`` (default 45 degrees), each with a window SNR of at least
   ``quiet_snr``, or when the step is above ``ti_target`` after the host
   lowered it. A slip alone does not step down, and neither does a window
   whose error may be thermal noise. The default sits between the slip
   threshold and the steady error of the second-order loop on the
   acceptance ramp, which is 14 to 21 degrees at 80 and 100 ms (see the
   kg_loop section). With a 30-degree threshold that bias plus the window's
   noise stepped the 100 ms channel of ``make test-trk_e5a_ti`` down.
2. Otherwise T_I steps up by one when it is below ``ti_target``, the PLI is
   in lock, C/N0 is at least the next step's value above plus
   ``stepup_margin`` (default 3 dB), and either at least ``stepup_windows``
   windows have passed since the last step, or at least one window has
   passed, C/N0 clears the next step's value by twice ``stepup_margin``, the
   window has no slip and the channel has not yet reached ``ti_target`` in
   this run. The second way lets a strong channel climb the schedule at two
   windows a step after its secondary sync. Once the step has reached the
   target in track (a bit in the state RAM), every later step up, after a
   stress step or a host change, takes the first way. For example, E5a at
   30 dB-Hz needs 26.5 dB-Hz for the 10 ms step, so it spends 8 ms at 4 ms
   instead of 16 ms.
   In ``make test-trk_e5a_ti`` (30 dB-Hz, seed 1) the 100 ms channel reaches
   its step 0.90 s after its start, 0.46 s after its secondary sync.

The new step reaches kg_coh through ``coh_ctrl.ti_step`` and applies from its
next window.

Reacquisition
-------------

An E1 channel in reacquisition raises one aided job on ``reacq_job``:
``id`` = {01, channel}, ``mode`` aided, ``from_channel`` and ``load`` set,
the channel's generation and code slot, ``carr_rate`` of the last window,
``code_half_chip`` as below, and dwell, rounds, M, N and threshold from
parameter word 6.

kg_acq takes the code phase of a job at the receiver ticks that are multiples
of 96,000 (see the kg_acq section). The window ends at tick T with the prompt
at chip 0, so at the last multiple of 96,000 ticks at or before T the prompt
was (T mod 96,000) times the code rate behind chip 0. The job carries::

   code_half_chip = (8,184 - round(2 (T mod 96,000) code_rate / 2^32)) mod 8,184

with T and ``code_rate`` of the window that decided the request. kg_lock_req
forms T mod 96,000 by 16 compare-and-subtract steps of 96,000 x 2^k (k = 15
down to 0), one per cycle, and the product by 17 shift-and-add steps, so the
job is offered 35 cycles after the verdict and no divider or modulo operator
is used. For example, T = 4,123,456,789 gives T mod 96,000 = 64,789, and with
a code rate of 183,073,014 (2^-32 chip per tick) the prompt was 2,761.6 chips
back, 5,523 half chips rounded, so the job carries 8,184 - 5,523 = 2,661.

An E5a channel instead raises a handover request {target = channel, source
= ``chan_cfg.partner``, ``from_host`` = 0}, but only in a window where the
partner is active, in track and synced. kg_acq never gets an E5a job.

Each output has one holding register that stays valid until accepted, so a
full acquisition queue leaves the job pending. The job register counts as
busy from the verdict until the job is accepted. A channel that finds the
register busy tries again at its next window. A job still held when its
channel is restarted keeps the old generation, and kg_acq drops its load as
stale. A channel whose request went
out and which is still in reacquisition ``retry_windows`` windows later sends
it again. A fresh window (the load) ends reacquisition.

Verdicts and flags
------------------

Every judged window gives one verdict: channel, generation, window end tick,
``slip``, and ``good`` = state after the window is track, synced, in phase
lock, no slip and no saturation. A window that coasts, pulls in or waits for
sync is never good. No verdict is sent for a dropped window or for a window
whose channel was stopped or restarted while it was being judged.

The flags of a channel change at the decision of each of its windows:
``state``, ``synced``, ``phase_lock``, ``coast_seen``, ``sat_seen``,
``slip_count``, ``cn0`` and ``ti_step``. ``coh_ctrl.ti_step`` and
``coh_ctrl.synced`` equal the flags.

kg_meas copies the flags at every 10 ms snapshot, and kg_lock does not know
the snapshot ticks, so ``coast_seen`` and ``sat_seen`` are sticky over time
measured in windows. Each is set by a window that coasts (loop mode
``LoopCoast``) or saturates (``sat``), and stays set until the decision of the
first later window of the channel that ends more than 10 ms after the last
window with the event. The time is the sum of the window lengths (4 ms per E1
epoch, 1 ms per E5a epoch) kept in the state RAM. Windows are whole
milliseconds, so the flag stays up for at least 11 ms less the difference in
pipeline latency of the two decisions (well under 0.1 ms), and the next 10 ms
snapshot after the event's decision sees it. For example, an E5a channel at
1 ms that saturates in one window shows ``sat_seen`` for that window's decision and ten
more, and clears it on the eleventh. A channel at 20 ms or more clears it on
the next window, which ends 20 ms or more later.

Parameters
----------

A field left at zero selects its default.

==== ======= ================ =========== ====================================
Word Bits    Field            Default     Meaning
==== ======= ================ =========== ====================================
0    15:0    cn0_lock         5,120       lock and fade threshold, 2^-8 dB-Hz
0    31:16   cn0_hyst         256         coast exit hysteresis, 2^-8 dB
1    15:0    pli_lock         3,277       PLI lock threshold, 2^-14 (0.2)
1    19:16   pli_shift        3           PLI averaging shift
1    22:20   avg_max_shift    6           largest prompt averaging shift
1    31:24   lock_windows     8           locked windows that end pull-in
2    15:0    slip_phase       10,923      slip threshold, 2^-16 cycle (60 deg)
2    31:16   jump_phase       8,192       jump threshold, 2^-16 cycle (45 deg)
3    7:0     coast_default    100         coast limit, 10 ms units
3    15:8    pullin_limit     50          pull-in and sync limit, 100 ms units
3    23:16   side_windows     8           side-tap windows before a slew
3    27:24   side_margin      3           side tap margin, 1/2^n of the prompt
4    15:0    stepup_margin    768         step-up C/N0 margin, 2^-8 dB
4    23:16   stepup_windows   3           windows between steps up
4    27:24   stress_windows   3           stressed windows that step down
4    31:28   fade_windows     1           fewest faded windows in a row that
                                          start a coast
5    15:0    stress_phase     8,192       stress threshold, 2^-16 cycle (45 deg)
5    23:16   retry_windows    250         windows before a request is resent
5    31:24   fll_lock         179         PLI vector that ends the FLL part
                                          of pull-in, 2^-8 (0.7)
7    15:0    quiet_snr        3,328       window SNR for jump and stress
                                          tests, 2^-8 dB (13 dB)
7    31:16   fll_snr          3,840       window SNR for the FLL in pull-in,
                                          2^-8 dB (15 dB)
6    1:0     dwell_ms_m1      —           aided job dwell, ms - 1
6    5:2     rounds_m1        —           aided job noncoherent rounds - 1
6    9:6     verify_m         —           aided job M
6    13:10   verify_n         —           aided job N
6    29:14   threshold_mult   —           aided job threshold, 8.8
==== ======= ================ =========== ====================================

Words 8 to 15 and the bits not listed are reserved.

State RAM
---------

Channel *c* uses words 8c to 8c+3 of the ``kg_ram_sp`` of ``trk_ram_depth`` x
64: the prompt power average, the noise power average, and two counter words
(PLI and its sine average, previous phase error, time in state, lock, side
and step counts, the previous T_I step, the stress and retry counts, the
jump-test enable, the window SNR level, the hold times of the coast and
saturation flags, the bit that ends the FLL part of pull-in and the bit that
ends the fast climb). They
are read in the accepting cycle and the three after it and written in cycles
11 to 14 after acceptance. Per-channel flags, ``synced``, restart and the
request-sent bit, and the last generation seen, are flops.

Verification
------------

``make test-lock_unit`` (``dv/tb/looplock/tb_lock.sv``) drives windows built
from a chosen C/N0 (noise power 2^20 per epoch, prompt power N (1 + C/N0 T_I))
and phase error through these cases, with random back-pressure on the window
and slew outputs, and checks states, loop modes, verdicts, flags, commands
and requests after each step:

* E1 pull-in in two parts (the FLL off after window 17 at a still phase,
  pull-in still on after seven locked windows and over after the eighth),
  secondary sync on a complement at rotation 17 (slew fields, apply tick,
  restart for one window), track with good verdicts;
* a new run on an active channel that is synced, with a restart pending and a
  saturation seen: two cycles after ``chan_gen`` changes, ``coh_ctrl`` and
  every flag are fresh, and the run's first window, reported matched as kg_coh
  would with the old ``synced``, does not sync, sends no slew and reaches
  kg_loop as ``first``;
* the aided job's ``code_half_chip`` for a window ending at tick
  4,123,456,789 against the expression above evaluated in real arithmetic in
  the testbench, and the job offered 35 cycles after its verdict;
* ``sat_seen`` held for ten 1 ms E5a windows after a saturated one and
  cleared on the eleventh, and ``coast_seen`` at a coast exit kept only when
  the last coasting window ended 10 ms or less before;
* C/N0 within 0.2 dB of 40 dB-Hz at 4 ms and 40 ms and of 27 dB-Hz at 40 ms;
* T_I stepping up to the target and holding there, no step down at 27 dB-Hz,
  one step down after three stressed windows (52 degrees);
* a 70-degree window: slip, verdict not good, slip counted, T_I kept;
* a 50-degree jump ignored at 30 dB-Hz and 4 ms and flagged at 45 dB-Hz;
* fade, coast with frozen loop, return to track with a reported slip;
* fade runs: at 45 dB-Hz and 1 ms (level 9) one faded window coasts, at 41
  dB-Hz and 1 ms (level 7) two faded windows in a row twice stay in track
  and three in a row coast;
* coast past its limit, an aided job with its fields held for 50 cycles
  until accepted, no second job;
* E5a channel with rotation 80 (slew -20), fade into reacquisition, no
  handover request while its partner is in reacquisition, then a request held
  until accepted once the partner is tracking and synced;
* a stale window dropped and counted, an E1 side peak giving one half-chip
  slew toward VE, pull-in without the FLL at 28 dB-Hz and with it at 45
  dB-Hz (4 ms), a stopped channel returning to idle;
* a reset in the middle of a window: outputs low, nothing accepted in the
  first cycle after the release, and the channel's next window (without
  ``first``) starts fresh and reaches kg_loop as ``first``;
* the window latency (15 cycles) and the verdict latency (11 cycles) on every
  window, 17 cycles more on a window whose T_I step changed.

On seed 1 the test makes 1,661 checks and all pass. It is a directed test
written from this section, not a comparison with an independent model of the
whole state machine.

Known limitations
-----------------

* The fade test is designed for independent windows and a known level. The
  level comes from the channel's own noisy estimate, so a channel can sit one
  level above its signal for a while, where the false rate is above the
  design's 10^-6 per window. The table is not checked against a simulation
  of the estimator.
* A level-8 or level-7 channel needs two to four windows to see a fade (40
  to 80 ms at 20 ms), where the earlier rule needed two. On seed 4 the E5a
  channel at 30 dB-Hz and 20 ms of ``make test-trk_fade`` slips a cycle in the
  fade before it coasts (seeds 1 to 3 pass). The earlier rule slipped on seed
  5.
* The second-order loop's ramp bias at 80 and 100 ms (kg_loop section) still
  takes part of the margin to the stress and slip thresholds.
* A channel loaded 0.25 chip and 41.7 Hz off at 40 dB-Hz can need more than
  the 1 s above (1.06 s in ``make test-trk_acq_start``, seed 1). Its prompt is
  12 dB down until the DLL has pulled the code in, and below a window SNR
  of 15 dB the FLL stays off. This case has not been traced further.
* ``events.handover_reject`` is tied low: handover results reach the host on
  the handover response, not here.
* At window SNRs below 0 dB (levels 0 and 1, E5a at 1 ms below 30 dB-Hz) no
  fade threshold meets the false rate, and the fade test falls back on
  ``cn0_lock`` with s = 6, which needs several tens of windows to see a fade.
* At a window SNR below about 10 dB the window's own phase noise exceeds 60
  degrees often enough that many windows are flagged as slips and are not
  good (985 of 5,000 windows of E5a at 1 ms and 30 dB-Hz in the
  ``make test-trk_e5a_ti`` run on seed 1).
* The side-peak path and the stress rule are tested with directed windows
  only, not in closed loop.
