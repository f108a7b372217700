kg_lock: lock detection and channel state
=========================================

kg_lock sits between kg_disc and kg_loop and judges every window before the
loop sees it. For each window it updates the channel's prompt and noise power
averages, its C/N0 and PLI, checks for slips and BOC side peaks, advances the
channel state machine and decides the T_I step. It then passes the window to
kg_loop with a loop mode, sends the window's verdict to kg_meas and, when
needed, a slew command to the NCO, an aided job to kg_acq or a handover
request. The channel flags and the control of kg_coh are live outputs.

The unit is split into six files. ``kg_lock`` holds the sequencer, the state
RAM and the output registers. ``kg_lock_est`` forms the power averages and
C/N0, ``kg_lock_cond`` registers the window conditions (thresholds, PLI, fade
level, slip phasors, the jump test and the code and carrier averages of the
verdict), ``kg_lock_fsm`` is the channel state
machine, ``kg_lock_chan`` holds the per-channel flags and the control of
kg_coh, and ``kg_lock_req`` holds the acquisition job and handover request.
The window's SNR tests (quiet, jump and doubt levels, the phasor averaging
shift and the FLL's SNR) are registered in the cycle that the fresh C/N0
arrives, one before the other conditions. The state machine then takes three
cycles. In the first (early) it registers the sector of the short phasor, the
cone test of the averaged phasor, the time in state against its limits and
the decay of the sticky flags, and in the second the turn count and its slip
test. In the third it decides, and kg_lock registers the decision into the
state RAM words, the outputs and the per-channel flags.

Ports
-----

=================== ===== =====================================================
Port                Dir   Meaning
=================== ===== =====================================================
lock_cfg            in    per channel ``kg_lock_cfg_t``: code fields (band,
                          code slot and the rest of ``kg_code_cfg_t``),
                          ``partner``, ``ti_target``, ``coast_limit``,
                          ``dll_mode``, ``mp_entry_windows``
param               in    the 16 tracking parameter words (see Parameters)
chan_active,        in    live channel state from the engines
chan_gen
taps_commit         in    per channel, a one-cycle pulse from kg_host when a
                          commit changes the tap offsets of a running channel
disc_txn, _valid,   in,   window from kg_disc, valid/ready
disc_txn_ready      out
txn, txn_valid,     out,  window and loop mode to kg_loop, valid/ready
txn_ready           in
cmd, cmd_valid,     out,  slew (``CmdSlew``) and tap-set (``CmdTapSet``)
cmd_ready           in    commands, ``SrcLock``, valid/ready
coh_ctrl            out   per channel: ``ti_step``, ``synced``, ``restart``
flags               out   per channel ``kg_lock_flags_t``, live
verdict,            out   one pulse per judged window, no back-pressure
verdict_valid
reacq_job, _valid,  out,  aided acquisition job, held until accepted
reacq_job_ready     in
ho_req,             out,  handover request to the partner, held until accepted
ho_req_valid,       in
ho_req_ready
handover_cmd,       in    kg_handover's command and a pulse when the command
handover_cmd_taken        bus takes it (only ``op`` and ``chan`` are used)
host_cmd,           in    the host's command and a pulse when the command bus
host_cmd_taken            takes it (only ``op`` and ``chan`` are used)
events              out   one-cycle pulses: ``stale_drop``, ``slip``,
                          ``lock_lost``, ``reacq``, ``sync``
=================== ===== =====================================================

Timing
------

One window is processed at a time. ``disc_txn_ready`` is high only when the
unit is idle, and never in reset or in the first cycle after it. The window is
offered to kg_loop 23 cycles after the edge that accepts it, and its verdict
pulses 18 cycles after that edge. A window whose T_I step differs from the
channel's previous window, and which is not fresh, takes 17 cycles more for
the noise scaling (see C/N0). A command, when there is one, is offered in
the same cycle as the window, and a second one (a tap-set command after a
slew) once the first has been taken. The next window is accepted once all
have been taken, so windows are accepted at least 25 cycles apart, against
kg_disc's 32. A handover request is raised one cycle after the verdict, and an
acquisition job 35 cycles after it, once its code phase is computed (see
Reacquisition).

Before placement the unit meets 96 MHz with 0.64 ns to spare (``make
synth-kg_lock``, with the port budgets of kg_top, 130,331 cells and 9,166
flops), on the path from the PLI through the square of its cosine average
in kg_lock_cond.
The state RAM's output register added one cycle to every window, and the
tap-set logic, the prompt test and word 7 did not reach the worst paths. The
release before them met the clock with 1.07 ns, its worst path within the
PLI sine average of kg_lock_cond.
Its first pipelined form missed by 2.11 ns. To close that,
the noise scaling adds the 80-bit product in 40-bit halves, the state
machine's phasor tests take the two cycles before the decision, the window
SNR tests are registered as the C/N0 arrives, the PLI squares and the side
tap limit take two cycles each, the prompt average's difference is formed in
the start cycle, and the job's remainder and multiply take their divisor and
bits from shift registers. The window and verdict latencies grew by two
cycles, and the arithmetic is unchanged. With the code and carrier averages
of the verdict added, the unit first missed by 0.40 ns on the path from
``chan_cfg`` into the coast limit and then by 0.07 ns on the PLI update,
paths that the averages do not touch but that the synthesis maps
differently with them. The fields of ``chan_cfg`` that the state machine
reads are therefore registered after their selection by channel, so a
change of the configuration reaches it one cycle later, and the PLI update
drops its select on a fresh window, which reads its counter words as zero
anyway.

Later the unit missed by 0.28 ns on the path from the accepted window's
channel field, through the generation compare of the stale test and a
64-way decode, into every ``restart`` flop, and from the same compare into
the RAM enable. The ``restart`` flags are now cleared in the first read
cycle from the registered one-hot channel, and the RAM is enabled on every
accepted window, stale or not. With that change alone the unit met the clock
by 0.53 ns, and with the block FLL by 1.07 ns.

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
just after a step. The multiply takes 16 shift-and-add cycles. Each step adds
the low 40 bits of the 80-bit product in one cycle and the high 40 bits, with
the carry, in the next, so the high half runs one step behind the low half.
The first step needs no addition (it selects the noise average or zero) and is
taken when the scaling starts, so the scaling still takes 17 cycles.

The noise correlator sees the same noise as the prompt and no signal, so::

   C/N0 = 10 log10((P - N) / N) + 10 log10(1 / T_I)

with P and N the averages. Both logarithms are taken as the position of the
leading one plus log2(1 + (i + 0.5)/64) from a 64-entry table indexed by the
six bits below it, in 2^-10. The difference is scaled by 49,321 / 2^16 (10
log10 2 in the output's 2^-8 dB per 2^-10 of log2) and 10 log10(1/T_I) comes
from a table by band and step. The result is in 2^-8 dB-Hz, zero when P does
not exceed N, and at most 65,535. No divider is used. The tables keep the
error below 0.07 dB.

In closed loop the estimate is unbiased to within 0.4 dB on both bands from
35 to 48 dB-Hz at 10 to 100 ms (``make test-trk_bias_sweep``). Its scatter is
about 1.2 dB a window and slow, because the noise average at high C/N0 has
only three halvings, so runs of 12 windows still read 1 dB high or more about
one time in five, and up to 3.2 dB high. For example, the valid E1 records
of ``top_e2e``, which span about 12 windows at 12 ms, read 1.5 dB high on
average (``make test-top_e2e`` with the current design, then ``make
audit-top_e2e``). That fits one such run of windows rather than a bias, but
only seed 1 has been run. A longer noise average would cut the scatter but takes
longer to settle after a fresh window.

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
                         1 s (the sync limit below) or
                         ``pullin_limit``: to reacquisition
ChTrack     LoopTrack    the fade test (below) sees a fade: to coast
ChCoast     LoopCoast    the coast exit (see Fade test) sees the signal: to
                         track, and the window reports a slip. Coast time
                         at or beyond the coast limit: to reacquisition
ChReacq     LoopHold     only by a fresh window (a load by kg_acq or handover)
=========== ============ =====================================================

Pull-in runs in two parts. While the window SNR is at least ``fll_snr``
(default 15 dB) it starts with the FLL on (``LoopPullIn``). In this part the
lock counter counts windows with C/N0 at least ``cn0_lock``, a PLI vector
of at least ``fll_lock`` (see PLI) and a PLI of at least ``pli_lock``, so it
counts while the phase holds still within about 39 degrees of 0 or 180
degrees. A phase that holds still near 90 degrees is the unstable point of
the two-quadrant PLL, where the loop can hang for a while: an E1 channel
loaded 0.25 chip and 41.7 Hz off at 40 dB-Hz ended the FLL part there, and
the PLL alone then slipped 2.5 cycles and reached track only after 1.06 s.
After ``lock_windows`` such windows in a row the
FLL is switched off for the rest of pull-in (``LoopTrack``), the counter
starts again and counts locked windows, and ``lock_windows`` of those in a
row end pull-in. Below ``fll_snr`` the FLL part is skipped, because the FLL
measures frequency over half an epoch and its noise would then drive the
frequency integrator further than the error it is there to remove.

A run loaded by kg_handover skips the FLL part at every SNR. Its carrier
comes from a phase-locked E1 channel and is within a hertz of the signal, so
the PLL alone pulls it in. The FLL would only add noise there, because at 1 ms
kg_disc measures frequency over half a millisecond. At 45 dB-Hz each half has
an SNR near 12 dB, so the estimate's standard deviation is about 90 Hz, and
with the gain of 0.016 each FLL window moves the frequency integrator by
about 1.4 Hz rms. The PLL's integral path moves it by a few hundredths of a
hertz per window. With the FLL part, E5a channels started 47 to 60 degrees
from a lock point (as a handover leaves them, carrier phase zero) kept the
FLL on for up to 120 windows, 7 of 64 took 60 to 281 ms to reach phase lock,
and one slipped a cycle. On the PLL alone all 64 hold phase lock within 27 ms
(``make test-trk_e5a_handover``).

Every other run, a host start or load or a load by kg_acq, has the FLL part
on both bands, on E1 while the window SNR is at least ``fll_snr`` as above. kg_lock tells the two apart by the command that loaded the
run. It keeps one bit per channel, set when the command bus takes a load
from kg_handover for the channel and cleared when it takes a host start,
load or stop for it, or the handover's own cancelling stop. The fresh window
of a run copies its channel's bit into the counter word, so a command that
arrives later does not change how a run already started pulls in. kg_acq
loads E1 channels only and leaves the bit alone. If a handover load is taken
while a host start for the same channel is still pending at the slot, the
start wins there (see the interface) but its run pulls in on the PLL alone.

An E5a run from the host may start tens of hertz off, as far as an aided
search leaves it (41.7 Hz), which the PLL alone does not pull in at all. For
these runs the FLL part is not gated by ``fll_snr``, because at 1 ms the
window SNR of E5a reaches 15 dB only at 46 dB-Hz. Before secondary sync an E5a
window is one epoch whose sign is unknown, so kg_disc's estimate across the
window's halves (0.5 ms apart, at half the window's SNR) is useless at low
C/N0, and so is the step of the two-quadrant phase from one window to the
next. At 30 dB-Hz the window SNR is near -1 dB, and the squared unit phasor
u = exp(j 2 phase_err), which the unknown sign does not touch, has a mean of
only 0.31 against a noise of nearly one. A step between two windows then
carries about 0.01 of its own noise power (-21 dB). The earlier rule, which
fed that step to the loop, pulled in none of 32 such channels at 30 dB-Hz
(``make test-trk_e5a_host_start``).

kg_lock_fll therefore sums u over blocks of windows, which is coherent as long
as twice the frequency error turns the phasor by less than about half a cycle
over the block, and crosses each block sum B with the one before::

   cross = Im(B_n conj(B_(n-1))) = B_n.im B_(n-1).re - B_n.re B_(n-1).im

which is |B|^2 sin(4 pi f_err M T) for blocks of M windows of T. At 30 dB-Hz a
block of four has an SNR near -4 dB and one of sixteen near +2 dB. The block
length grows with the schedule below, and each stage's gain is the loop gain
per block that a block of its length can carry. The u come from the 64-entry
cosine table at the top six bits of 2 phase_err, in 2^-4, so a block of 16
sums to at most 256. kg_lock passes the cross product to kg_loop as the
window's ``freq_err`` on the window that ends a block (zero on the others and
on the first block of a stage), and kg_loop applies its FLL gain of 0.016 to
it. The cross product is shifted so that the frequency integrator moves by
about the stage's gain times the block's frequency error at a squared-phasor
mean of 0.31 (30 dB-Hz), and by one more halving per group of window SNR
levels above that, since the mean and so the slope rise with the SNR.

===== ============ ====== ============ ========== ========== ===========
Stage Block        Blocks Range        Shift      Loop gain  Windows
      (windows)           (Hz)                    per block
===== ============ ====== ============ ========== ========== ===========
0     4            61     ±62.5        +3         0.08       244
1     8            21     ±31          +1         0.16       168
2     16           11     ±15.6        -2         0.16       176
===== ============ ====== ============ ========== ========== ===========

The extra halvings by window SNR level are none at levels 0 and 1, one at
level 2, two at levels 3 and 4 and three from level 5. A run whose block
schedule is done (588 windows, 0.588 s) leaves the FLL part on that window,
whatever its lock count, and pull-in goes on with the PLL alone. The FLL part
can end earlier by the lock count above, which is what happens at 40 dB-Hz.
The state of the schedule (the two block sums, the windows of the current
block, the blocks of the stage and the stage) is word 6 of the channel (see
State RAM). A handover load never runs it, and every fresh window starts it
again.

At 40 dB-Hz every E5a host start 41.7 Hz and a quarter chip off reaches
track with its secondary sync 0.10 to 0.29 s after the start, the lock count
having ended the FLL part after 48 to 282 windows. At 30 dB-Hz 24 of the 32
do, 0.60 to 0.88 s after the start. The other eight leave the schedule 30 to
99 Hz off and wander (``make test-trk_e5a_host_start``, seed 1). ``python3
dv/scripts/fll_pullin.py``, a window-level model of this loop with the same
arithmetic, puts 0.79 of such runs within 3 Hz and 0.84 within 8 Hz at the
end of the schedule at 30 dB-Hz, and all of them at 35 and 40 dB-Hz. In the
model about one run in seven is still more than 31 Hz off when the first
stage ends, beyond the range of the second, and such a run does not recover.
The eight test channels were not traced window by window. A
schedule of 81, 17 and 9 blocks did better in the model (0.84 and 0.92 at 604
windows) but passed 20 of the 32 in the test, so the shorter one was kept.

The FLL has to go before the lock test. An FLL and a PLL that feed the same
frequency integrator settle where their two terms cancel, so any bias of the
FLL's estimate holds the phase away from zero: 1 Hz of FLL bias gives about
-16 degrees at 4 ms with the default table. Near -40 degrees the PLI sits at
its threshold, so an FLL bias beyond about 2.4 Hz at 4 ms would keep the FLL
part from ending until the pull-in limit. None of the dump-level tracking
tests reaches that case. The
opposite fault is also closed: with a PLI that started from one window, an
E1 channel loaded 30 Hz off left pull-in after eight windows with 22 Hz
still to go, and the two-quadrant PLL alone could not pull it in.

A channel loaded by an acquisition, with its code within a quarter chip and
its Doppler within a quarter of the verification spacing (``acq`` section),
must reach track with secondary sync within 1 s at 40 dB-Hz and above.

Times are the sum of the window lengths since the state was entered, the
window that enters a state counting zero. The coast limit is
``chan_cfg.coast_limit`` in 10 ms units, or the parameter default when that
field is zero. A ``sync.found`` seen during pull-in is acted on at
once (slew and ``synced``) when the window is in lock and the FLL part is
over. The channel stays in pull-in, synced, until its lock count ends
pull-in, and then goes to track without the secondary sync state. An earlier
match is ignored, because a turning phase writes sign patterns that can match
a wrong rotation. In track and coast, ``sync.found`` is ignored, because
kg_coh reports every window closed while synced as found with rotation 0.

Fade test
---------

A fade is a loss of the signal, so the test asks whether the prompt power
has fallen to the noise. Its statistics depend only on the window SNR, so the
generated table ``kg_lock_fade`` gives, for each level of window SNR, the
averaging shift s, the threshold and the number of faded windows in a row
that start a coast. The level of a channel is floor(SNR / 2 dB) + 2, from 0
(below -2 dB) to 15 (26 dB and above), from the C/N0 estimate and the window
length. It follows every window before track. In track it moves one level
per four windows toward the level of the fourth window's estimate, except
that from level 5 up a rise needs four windows in a row whose estimate lies
above it. A faded window never lowers it, so that a fade does not weaken its
own test. Levels 6 and up judge single windows, and such a window reads a
level above a steady signal about one time in four, so a level that rose on
the fourth window alone could climb two or three levels above the signal,
where the fade test of a level designed at its lower edge fires far more
often than designed. Below level 5 the averaged estimate is steadier, and a
level that lags the signal there sees a fade later than the table says. In a window-level model of
the averages, the level and the fade test (``python3
dv/scripts/level_walk.py``, 2,000 channels of 2,000 windows, fade table of
``gen_loop_coef.py``), a steady signal at 5 to 13 dB of window SNR starts a
false coast at most 3.3 x 10^-6 times per window with this rule, against up
to 6.6 x 10^-5 when the level moved on the fourth window alone. A coast steps
it down (below), and the window that ends a coast takes the lower of that
level and its own. A window whose T_I step differs from the previous one
takes its level from the last C/N0 at the new length, and the channel keeps
that level, because the restarted prompt average holds one window.

A window is faded when its C/N0 estimate is below the level's threshold (a
window SNR, plus 10 log10(1 / T_I)), once the prompt average holds
min(2^s, 15) windows. Levels 0 and 1 have no threshold of their own and use
``cn0_lock``. The channel coasts when the run of faded windows reaches the
table's count, or ``fade_windows`` if that is larger. Any other window ends
the run.

A coast begins at the level of the window that started it and then steps
down, so that it looks for a weaker signal as it goes on. The generated
table ``kg_lock_exit`` gives, for each level, the exit threshold (a window
SNR, plus 10 log10(1 / T_I)) at the level where the coast began and at a
level it stepped down to, the number of exit windows in a row that end the
coast, and the dwell, the number of coasting windows at the level before
the coast steps down one level (level 0 is never left). A coasting window is
an exit window when its C/N0 estimate is at least the threshold of the level
at the window's start, and any other window starts the run again. The
window that completes the run goes to track and reports a slip, even when
the coast time has reached the limit. Otherwise the coast goes to
reacquisition when its time reaches the limit, and else steps down once the
dwell is reached. A step down from level 6 or below, where the averaging
shift grows, restarts the prompt average at the noise average and the run
at zero. The estimate is otherwise formed as in track, with the shifts of
the level at the window's start. The window SNR of noise alone does not depend on T_I, so neither do
the false rates below.

``dv/scripts/gen_loop_coef.py`` designs each level at its lower edge. With s
= 0 the window's power over the noise is a noncentral chi-square with two
degrees of freedom, exact. With s > 0 the prompt average is taken as a gamma
variable with the mean and variance of the exponential average. The noise
average, with its own shift, is a gamma of mean 1, which the script
integrates over. For the fade test it takes, for every shift (and, at s = 0,
every run of 1 to 15 windows), the highest threshold at which a false coast
has a probability of at most 10^-6 per window. At s = 0 the threshold goes no
higher than a window of a 25 dB fade from the top of the level needs to be
faded with probability 0.99, so that a deep dip that leaves a usable signal
does not coast. The script keeps the design that sees a 25 dB fade soonest:
with s = 0 the mean wait for the run, with s > 0 the time for the average to
fall from the top of the level to the threshold. A level where no design
meets the false rate uses ``cn0_lock``, s = 6 and two faded windows, which is
the behaviour of a heavily averaged estimate. A total loss of the signal
lies below a 25 dB fade, so every level sees it at least as soon as the
table says. At s = 0 a window of noise alone is faded with probability 0.80
(level 6) to 0.99998 (level 15).

For the coast exit the script takes, at the level's own shift, the lowest
threshold at which noise alone ends a coast with a probability of at most
10^-6 per window. With s = 0 that is a run of windows, each independently
above the threshold, and the script keeps the run of 1 to 15 that a signal
back at the level's lower edge completes soonest. Between levels of s = 0
the thresholds never rise on the way down (the script checks it), so a run
carries over a step. With s > 0 the coast ends on one window, and 10^-6
bounds the chance that the average of any one window of noise reaches the
threshold. The time to leave is that for the average to climb from the
noise to the threshold. At a level stepped down to, the prompt average has
restarted at the noise average, so its spread stays within that of the
settled average, but the noise average may still be settling from the
shorter shift of a level above. Its variance is taken as the worst over the
levels at which the coast can have begun, from that level's noise shift
through the dwells of the steps down, which is why those thresholds are
higher. The dwell is the run
at s = 0 and 2^(s+1) windows at s > 0. ``python3 dv/scripts/gen_loop_coef.py
--summary`` prints both tables:

===== ======== ===== ==== ========= ======== ==== ========= ======== ========= =====
Level SNR (dB) Shift Fade Fade      Windows  Exit Exit      Windows  Exit      Dwell
                     run  threshold to see a run  threshold to leave threshold
                          (dB)      25 dB         where it  coast    stepped
                                    fade          began              down to
                                                  (dB)               (dB)
===== ======== ===== ==== ========= ======== ==== ========= ======== ========= =====
0     below -2 6     2    cn0_lock  —        1    -1.80     —        -1.60     never
1     -2 to 0  6     2    cn0_lock  —        1    -1.80     —        -0.35     128
2     0 to 2   5     1    -12.66    124      1    -0.55     68       1.95      64
3     2 to 4   4     1    -8.58     54       1    1.00      26       3.90      32
4     4 to 6   3     1    -7.50     28       1    3.15      14       6.05      16
5     6 to 8   2     1    -8.26     16       1    5.70      10       8.55      8
6     8 to 10  0     4    -1.49     7.3      4    4.60      6.9      4.60      4
7     10 to 12 0     3    1.64      3.8      3    6.45      3.8      6.45      3
8     12 to 14 0     2    3.25      2.2      2    8.95      2.3      8.95      2
9     14 to 16 0     1    1.66      1.1      1    13.40     1.6      13.40     1
10    16 to 18 0     1    7.64      1.0      1    13.40     1.0      13.40     1
11    18 to 20 0     1    8.20      1.0      1    13.40     1.0      13.40     1
12    20 to 22 0     1    8.85      1.0      1    13.40     1.0      13.40     1
13    22 to 24 0     1    9.65      1.0      1    13.40     1.0      13.40     1
14    24 to 26 0     1    10.55     1.0      1    13.40     1.0      13.40     1
15    26 up    0     1    11.60     1.0      1    13.40     1.0      13.40     1
===== ======== ===== ==== ========= ======== ==== ========= ======== ========= =====

The false rate of every design lies between 0.8 and 1.0 x 10^-6 per window,
except the capped fade thresholds of levels 11 to 15, which are far lower.
The times are mean windows. At levels 0 and 1 the exit threshold lies above
the lower edge, so a signal there does not leave a coast that began there
on average, and one back at -1 dB takes about 114 windows. A coast that
begins at level 6 or above reaches level 0 after at most 252 windows at
levels 6 to 1, and the last step to level 0 keeps the average.

For example, an E1 channel at 4 ms with an estimate near 48 dB-Hz (window
SNR 24 dB, level 13 or 14) sees a window as faded below 33.63 or 34.53 dB-Hz,
which a window of noise alone is with probability 0.9996 or 0.9999, so a
total loss starts a coast on its first window. Each coasting window then
steps down one level, and at levels 9 to 14 the coast ends only on a window
at 37.38 dB-Hz or more, which noise alone reaches with probability 9.2 x
10^-7. With a coast limit of 20 ms the window that starts the coast is
followed by four coasting windows, and the fifth goes to reacquisition. If
the same channel's signal instead drops for good to 30 dB-Hz (6 dB), the
coast reaches level 6 after ten or eleven coasting windows, where four
windows in a row at 28.58 dB-Hz or more end it. E5a at 10 ms and 30 dB-Hz (29 dB-Hz at
the correlator) has a window SNR of 9 dB, level 6. It coasts after four
windows in a row below -1.49 dB of window SNR (18.5 dB-Hz) and leaves after
four in a row at 4.60 dB (24.6 dB-Hz) or more. At 100 ms and 40 dB-Hz (level
15) a drop to 25 dB-Hz stays above the threshold of 21.6 dB-Hz and does not
coast.

Secondary sync
--------------

On ``sync.found`` kg_lock sends one slew with the window's generation and
``apply_tick`` = window tick + 2,048. It carries ``sec_slew`` = rotation and
``carr_slew`` = -2^31 (half a cycle) for a complement, else zero. An E5a
rotation above 63 does not fit the signed seven-bit field and is sent as
rotation - 100, which is the same move modulo the period. ``coh_ctrl.synced``
rises with the decision and ``coh_ctrl.restart`` is held from the decision
until the cycle after the channel's next window is accepted, which is exactly the one dump
after the slew applies, because dumps of a channel are at least 1 ms apart.
The phase-jump test skips the next window.

A channel that has not synced 1 s after it entered ChSecSync goes to
reacquisition, whatever ``pullin_limit`` says. That is ten secondary periods
on either band (25 epochs of 4 ms, 100 of 1 ms). A phase-locked channel
needs far less. kg_coh matches on every dump once its sign map holds a
period, and the map is refreshed within one period, so three periods give
three independent chances. The chance that a locked channel misses one
period's match is set by the chance that a prompt has the wrong sign,
Q(sqrt(2 C/N0 T)), and by the allowance ``sync_max_errors``. With the
allowances of the test plan (3 for E1, 20 for E5a) and its correlation
losses:

====== ========== ================ ================== ====================
Band   C/N0       Wrong signs      Miss in one period Miss in three
       (dB-Hz)    per period       (binomial)         periods
====== ========== ================ ================== ====================
E5a    30         10.4 of 100      1.3e-3             2.2e-9
E5a    28         15.8 of 100      0.10               1.1e-3
E1     30         0.10 of 25       2.4e-6             1.5e-17
E1     27         0.74 of 25       5.7e-3             1.9e-7
====== ========== ================ ================== ====================

Four periods would cover that, but at 1 ms and 30 dB-Hz the pull-in lock
test can pass before the PLL holds the phase, so a channel may finish its
pull-in in ChSecSync. In ``make test-trk_e5a_ti`` the 100 ms channel entered
sync 0.02 s after its start, still slipping, and synced 0.42 s later, which
a limit of 400 ms cut off. The other six periods are for that. A channel
that left pull-in on a false lock never matches, because its phase turns
through the period, and the limit is what sends it back to acquisition.
Without it such a channel sat in sync until ``pullin_limit`` (5 s by
default), as an E5a channel about -10 Hz off (one turn per 100 ms period) did
in ``make test-trk_fade_seeds`` on an earlier design. ``make test-trk_sync_limit`` holds
two E5a channels 10 Hz above and below their signal through sync (see the
test plan).

Slips
-----

A single window's ATAN2 phase is too noisy at low window SNR to be judged on
its own. At 30 dB-Hz an E5a window of 1 ms has a window SNR near 0 dB, and
more than one window in six lies beyond 60 degrees with no slip at all. So
kg_lock judges an average instead. In track it keeps, per channel, the mean
unit phasor of the window errors::

   Z' = Z + (u - Z) / 2^s,   u = (cos phase_err, sin phase_err)

in 2^-13 per unit. The cosine and sine come from the 64-entry cosine table
(``kg_lock_cos``) at ``phase_err`` rounded to 1/64 cycle. The shift s follows
the window SNR (C/N0 estimate times T_I): it is 0 at 12 dB and above and
grows by one for every 3 dB below, up to 6 below -3 dB. The averaged phase
is beyond 60 degrees (the ATAN2 threshold of the reference thesis, section
3.6.2) when Re Z < 0 or sqrt(3) Re Z < |Im Z|. We form sqrt(3) Re Z as Re Z
(1 + 1/2 + 1/4 - 1/64 - 1/256), 0.1% low, so no multiplier is needed. At
s = 0 the test is the plain 60-degree test on the window's own phase.

The shifts come from the false-alarm rate of this test on white phase noise,
computed by ``python3 dv/scripts/slip_threshold.py`` (10^5 windows per point,
seed 1, no loop). A zero means no window of the 10^5 was beyond 60 degrees.
The knee of each shift sits where its rate has fallen below 10^-4:

========== ======== ======== ======== ======== ======== ======== ========
Window SNR s = 0    s = 1    s = 2    s = 3    s = 4    s = 5    s = 6
========== ======== ======== ======== ======== ======== ======== ========
-4 dB      0.34     0.22     0.07     7.9e-03  4.0e-05  0        0
-2 dB      0.27     0.14     0.02     1.1e-03  0        0        0
0 dB       0.18     0.07     5.2e-03  5.1e-05  0        0        0
2 dB       0.11     0.03     6.3e-04  0        0        0        0
4 dB       0.05     7.0e-03  3.0e-05  0        0        0        0
6 dB       0.01     1.1e-03  0        0        0        0        0
8 dB       2.0e-03  6.1e-05  0        0        0        0        0
10 dB      9.1e-05  0        0        0        0        0        0
12 dB      0        0        0        0        0        0        0
========== ======== ======== ======== ======== ======== ======== ========

For example, E5a at 1 ms and 30 dB-Hz (window SNR about -1 dB with the
1 dB correlation loss) uses s = 5, E1 at 4 ms (5.5 dB) uses s = 3, and every
T_I of 40 ms and above uses s = 0. The loop's own jitter adds to the
window's phase noise but is well below it at these SNRs.

In track, a window flags a slip when

* its averaged phase goes beyond 60 degrees and the previous window's was
  not, so one excursion counts once,
* its short phasor has turned through 270 degrees (see below), or
* ``|phase_err - previous phase_err|`` exceeds ``jump_phase`` (default 45
  degrees). The loop removes only part of an error within one window, so the
  previous window's error is what it predicts for this one. The test is off
  for the first window after a fresh start, a sync slew or a coast, and in
  any window whose own SNR is below ``quiet_snr`` plus 3 dB (16 dB by
  default). The difference of two windows' phase noise is about 14 degrees
  rms at 13 dB and 10 degrees at 16 dB, so 45 degrees is 3.1 and 4.5
  standard deviations. With the threshold at 13 dB, ``make
  test-trk_slip_rate`` flagged 6 false slips in 3,450 E5a windows at 20 ms
  and 30 dB-Hz (about 12 dB).

The averaged phasor cannot see a slip that the signal completes within a few
windows. At 1 ms a one-cycle slip over 20 ms turns the window phasor once
around within 20 windows, and an average over 32 windows sums that turn to
almost nothing, so the averaged phase never leaves its cone. We therefore
keep a second, short phasor in 2^-10 per unit, averaged like Z with a shift
of s - 2 (0 for s up to 2, and at most 3). Its sector, in sixteenths of a
turn, is found from the signs of its two parts, the larger of them, and the
smaller against tan(22.5 degrees) times the larger. In track the signed
sector steps from window to window are summed. A step of half a turn is
ambiguous and counts as none. A sum of 12 sectors (270 degrees) or more
either way is a slip, and the sum then moves back by a full turn, so noise
must undo half a turn before it can count again. Outside track the sum
restarts at the current sector. The short phasor itself runs in every state.

At 10 ms and 30 dB-Hz (s = 2) the short phasor is the window's own phasor.
With a shift of 1 there, two windows of a slip in progress at +105 and -92
degrees average to a phasor that steps backwards by 110 degrees, and the turn
is missed. The false rate of the turn test on white phase noise, from
``python3 dv/scripts/slip_threshold.py --turn`` (10^5 windows per point, seed
1, no loop), is at most 1.5 x 10^-4 per window (at -4 dB) and zero from 8 dB
up.

Every window whose averaged phase is beyond 60 degrees is judged not good,
slip or not. The phasor restarts at (1, 0) outside track, on a sync slew and
on every coast, and the first window after a coast reports a slip because
phase continuity through the fade cannot be shown. A slip increments
``slip_count`` (16 bits, wrapping), pulses ``events.slip`` and sets
``verdict.slip``. ``slip_phase`` (word 2, bits 15:0) is no longer used.

Side peaks
----------

On E1, a window has a side tap when the larger of VE and VL exceeds the
prompt magnitude by more than 1/2^``side_margin`` of it. Between the side
peak and the main peak the prompt passes through zero, and there both
outer taps exceed it, so only the larger one counts (VE on a tie). While C/N0 is in lock and the channel is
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

Multipath tap set
-----------------

A channel whose ``dll_mode`` is narrow or double-delta pulls in and syncs on
the standard tap set and moves to the multipath set once it has tracked for
a while. kg_lock decides the change after a window's verdict and sends it as
a ``CmdTapSet`` command, and the engine switches the slot at a window
boundary. kg_lock keeps the set it has last commanded for each channel, the
set state, in a flop. Every window carries the set it was taken with
(``tap_set``), and each test that depends on the set reads the window's own
field, not the set state.

Entering and leaving the set
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A window counts toward entry when all of these hold: its channel was in
track before the window and is in track with phase lock after it, the window
was taken with the standard set, the set state is standard, and
``dll_mode`` is narrow or double-delta. Any other window clears the count.
When the count reaches ``mp_entry_windows`` (zero counts as one), kg_lock
sends a tap-set command for the multipath set, sets the set state and clears
the count. For example, with ``mp_entry_windows`` = 8 at 20 ms, the eighth
window after the sync window sends the command, the window then running is
still taken with the standard set, and the window after it is the first
multipath window.

With the set state at multipath, kg_lock sends a tap-set command for the
standard set and clears the set state after a window that

* leaves track (a coast, and so before any reacquisition),
* orders a side-peak slew, or
* is decided while ``dll_mode`` reads standard (or the reserved value 3).

A slip alone leaves the set as it is, whether the phasor, turn or jump test
flagged it, because a carrier slip does not move the code. A pull-in after a
reacquisition or any other new run needs no command: every start and load
puts the slot in the standard set and clears the set state, the entry
count, a pending commit and a deferred T_I step. A stopped channel is
cleared the same way.

Host commits
~~~~~~~~~~~~

kg_host pulses ``taps_commit`` for a channel when a commit changes the tap
offsets of a running channel. kg_lock keeps one pending bit per channel. At
the decision of the channel's next window that was judged in track, it sends
a tap-set command for the set state after that decision, and the engine
latches the committed offsets of that set at the window boundary. A window
that also changes the set sends one command, which serves both. The bit
waits through pull-in, sync and coast. A pulse that arrives after the command
has been decided (in the cycle after the window's decision or later) is kept
for the next window, which sends the command once more.

Apply tick
~~~~~~~~~~

A tap-set command carries the judged window's channel and generation and::

   apply_tick = T + (L - 1/2) E

with T the judged window's end tick, E the band's primary epoch (96,000 ticks
on E1, 24,000 on E5a) and L the length in epochs of the window now running,
the one that kg_coh opened at T. The engine applies the command at the first
epoch boundary at or after that tick, which is T + L E, the end of the
running window. No window therefore holds two sets and none is cut short.
The verdict of a window leaves kg_lock within about 550 ticks of T, well
before the running window's first dump at T + E, so that window is opened
with the T_I step that the judged window's decision left on
``coh_ctrl.ti_step``, and L follows from that step. A constant table gives
(L - 1/2) E by band and step:

==== ============ ============
Step E1 (ticks)   E5a (ticks)
==== ============ ============
0    48,000       12,000
1    48,000       84,000
2    240,000      228,000
3    432,000      468,000
4    912,000      948,000
5    1,392,000    1,428,000
6    1,872,000    1,908,000
7    2,352,000    2,388,000
==== ============ ============

For example, an E1 window of 100 ms that ends at tick 1,000,000 and enters
the set gives an apply tick of 3,352,000, and the slot switches at tick
3,400,000.

A T_I step decided by a window that sends a tap-set command starts at the
same boundary. ``coh_ctrl.ti_step`` keeps the step of the running window
until the decision of that window and takes the new step then, so kg_coh
opens the window after the boundary with it. The state machine works from
the new step at once. ``flags.ti_step`` follows ``coh_ctrl.ti_step``. A
window that sends no tap-set command steps T_I as before.

When a window orders both a slew and a tap-set command, the slew is offered
first on ``cmd`` and the tap-set command after it.

Code test in the multipath set
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first window taken with a new set, one whose ``tap_set`` differs from
the previous window's (kept in counter word 3), restarts the settle word and
the magnitude word below as a fresh window does. The code is then judged
again once the span reaches 2^(S-1) windows (see Code and carrier settling),
and the window is not good before that.

A window taken with the multipath set is judged by its tap magnitudes
instead of the code discriminator average. The narrow and double-delta
discriminators read nearly zero for a code offset beyond their spacing, and
under a reflected ray the VE and VL pair reads the ray's bias rather than
the code offset. Word 7 of the state RAM holds, for X = E, NE, NL and L, an
average of::

   d_X = (|X| - |P|) 2^13 / 2^k

clamped to 16 bits, where k is half the position of the leading one of the
prompt reference, rounded down. The reference is the prompt power average
before this window's update, or the window's own prompt power when the
prompt average restarts, so 2^k lies within a factor of about 2.8 below
|P|. The four averages take the code average's shift, restart with it and
hold with it through coast and reacquisition. A multipath window fails the
code test when the code is not yet judged or any of the four averages is
above zero, that is unless the prompt is the strongest of E, NE, P, NL and
L. VE and VL take part only in the side-peak test in both sets. A window
taken with the standard set is judged by the code average limit as before.
The magnitude word is kept in both sets.

On the ideal BOC(1,1) correlation (1 - 3|x| within half a chip) with
double-delta at 3/32 and 3/16 chip, a code 3/64 chip (d/2) late puts NE at
the peak and P at 0.86, so d_NE averages near +0.14 of the prompt and the
window fails. A ray of half amplitude, in phase and 0.25 chip late, with the
code on the direct path gives P = 1.125 and NL = 1.055, and the window
passes.

Reacquisition
-------------

An E1 channel in reacquisition raises one aided job on ``reacq_job``:
``id`` = {01, channel}, ``mode`` aided, ``from_channel`` and ``load`` set,
the channel's generation, ``code`` (below), ``carr_rate`` of the last window,
``code_half_chip`` as below, and dwell, rounds, M, N and threshold from
parameter word 6.

kg_acq takes the code phase of a job at the receiver ticks that are multiples
of 96,000 (see the kg_acq section). The window ends at tick T with the prompt
at chip 0, so at the last multiple of 96,000 ticks at or before T the prompt
was (T mod 96,000) times the code rate behind chip 0. The job carries::

   code_half_chip = (8,184 - round(2 (T mod 96,000) code_rate / 2^32)) mod 8,184

with T and ``code_rate`` of the window that decided the request. The product
is taken modulo 2^46, which is exact for code rates below 0.085 chip per
tick, twice the E1 rate. kg_lock_req
forms T mod 96,000 by 16 compare-and-subtract steps of 96,000 x 2^k (k = 15
down to 0), one per cycle, and the product by 17 shift-and-add steps, so the
job is offered 35 cycles after the verdict and no divider or modulo operator
is used. For example, T = 4,123,456,789 gives T mod 96,000 = 64,789, and with
a code rate of 183,073,014 (2^-32 chip per tick) the prompt was 2,761.6 chips
back, 5,523 half chips rounded, so the job carries 8,184 - 5,523 = 2,661.

An E5a channel instead raises a handover request {target = channel, source
= ``lock_cfg.partner``, ``from_host`` = 0, ``code``}, but only in a window
where the partner is active, in track and synced. kg_acq never gets an E5a
job.

The ``code`` field of a job or request is the channel's ``lock_cfg.code`` in
the cycle the request is raised, one cycle after the decision, and a held
request keeps it. The load that the request leads to installs these fields,
so a commit of a new code slot while the request waits reaches the channel
only at its next start or load after that.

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
``slip``, ``slew`` when the window orders a sync or side-peak slew, and
``good`` when all of these hold:

* the state after the window is track, synced and in phase lock,
* no slip, and the averaged phase is within 60 degrees (see Slips),
* no saturation,
* the window orders no slew, and its side-tap count is below two,
* the window leaves no doubt about its phase (see below),
* the code has been judged and passes its test, the code average limit for
  a window taken with the standard set and the prompt test for one taken
  with the multipath set (see Multipath tap set), and the phase average is
  within 45 degrees, or 30 below a window SNR of 6 dB (see Code and carrier
  settling).

A window that coasts, pulls in or waits for sync is never good. A slew
applies 2,048 ticks after the end of the window that orders it, so a
snapshot taken in between still carries the old secondary index, code phase
or carrier half cycle. On the verdict's ``slew`` bit kg_meas makes every
record of the channel whose snapshot lies after the window's end and before
the apply tick invalid, however close together the snapshots are (see the
kg_meas section, Validity). The next window of the channel ends at least
1 ms later, after the slew. A window with a side tap seen twice in a row
may sit on a side peak, half a chip off, so it is not good either. No verdict is sent for a dropped window or for a window
whose channel was stopped or restarted while it was being judged.

A window can leave the phase in doubt without any slip being flagged, and
such a window is not good. The tests depend on the window SNR (C/N0 T_I),
because a window's own phase noise must stay well below each limit:

============== ========================================================
Window SNR     The window is in doubt when
============== ========================================================
any            its short phasor has turned 90 degrees or more from where
               the turn count started (a slip may be under way)
6 dB and up    the step from the previous window's phase error exceeds
               90 degrees (its direction is not known), its phase error
               exceeds 60 degrees, or its prompt power is 9 dB or more
               below the prompt power average (a deep amplitude fade,
               in which the phase of the signal turns fast)
13 dB and up   (``quiet_snr``) the step exceeds ``jump_phase`` (45
               degrees), the phase error exceeds ``stress_phase`` (45
               degrees), or the prompt power is 6 dB below the average
16 dB and up   the prompt power is 3 dB below the average
============== ========================================================

A one-cycle turn of the signal within one window leaves the next window's
phase where it was, so it shows only as a loss of prompt power and a step
of under 90 degrees, which is why the power limit tightens with the SNR.
At 6 dB the difference of two windows' phase noise is about 29 degrees
rms, so 90 degrees is about three standard deviations, and at 13 dB 45
degrees is 3.2. A 3 dB power loss at 16 dB lies 2.6 standard deviations of
the prompt amplitude below its mean.

Code and carrier settling
~~~~~~~~~~~~~~~~~~~~~~~~~

The slip and doubt tests look at the carrier only. A channel whose code rate
disagrees with its carrier (a host start or a load with a wrong code rate)
settles with its carrier locked but its code off the correlation peak,
because the first-order DLL needs a steady error to make up the rate. At 5 Hz
(loop gain 4 B_N = 20 per second) a rate error of 3 chip/s holds the code
0.15 chip off. A carrier that is still pulling in from a frequency error
keeps its phase error on one side while the loop's integrators catch up. So
kg_lock keeps two averages per channel in word 5 of the state RAM and makes
a window not good when either is off:

* the code discriminator (``code_err``), against a limit that depends on the
  band and the window SNR,
* the phase error (``phase_err``), against 45 degrees, or 30 degrees below a
  window SNR of 6 dB.

We judge what the tracking loops hold now, not what they held during
pull-in, so both are exponential averages X + (x - X) / 2^s over the recent
windows. Their time constant of 2^S windows follows the loop of the T_I
step, 2^S near 1 / (2 B_N T_I), with the code's 5 Hz (3.33 Hz at 60 ms) and
the carrier's 10 Hz (8, 6 and 5 Hz from 60 ms). The code also has a floor on
S that rises as the window SNR falls, because fewer windows than that leave
too much discriminator noise in the average. Both averages restart only at
a fresh window, run through pull-in and sync, and hold still through coast
and reacquisition. The span counts the windows since the fresh window up to
255, and s is the whole part of log2 of the span until it reaches S, so
the average starts as the plain mean of the windows so far. The code is
judged only once the span reaches 2^(S-1) windows, and until then the
window is not good. When T_I changes the window length, the span is scaled
by the ratio of the lengths rounded to powers of two (10 ms counts as 8,
12 and 20 ms as 16, 60 and 80 ms as 64 and 100 ms as 128), so that it keeps
counting time. For example, 40 windows of 4 ms become 10 windows when the
channel steps to 12 ms.

========== ===== ===== ===== ===== ===== ===== ===== =====
Step       0     1     2     3     4     5     6     7
========== ===== ===== ===== ===== ===== ===== ===== =====
Code, E1   5     5     3     2     1     1     0     0
Code, E5a  7     5     3     2     1     1     0     0
Phase, E1  3     3     1     1     0     0     0     0
Phase, E5a 5     3     2     1     0     0     0     0
========== ===== ===== ===== ===== ===== ===== ===== =====

The window SNR level is the one of the fade test (2 dB a level, level 1 at
-2 dB), taken at the start of the window. The code limit is the least mean
discriminator reading of a code 0.0625 to 0.3 chip off at that SNR, because
the normalized discriminators lose gain as the SNR falls and the BOC(1,1)
one is about twice as steep near zero as further out. The floor is the
shift at which four standard deviations of the average of independent
windows fit below the limit, at most 7. Where 7 is not enough, the limit
rises to four standard deviations instead, so a weak channel is allowed a
larger offset. ``python3 dv/scripts/verdict_limits.py`` computes both from
the ideal correlation shapes, the taps of the band and complex noise at the
window SNR:

========= ====== ============ ====== ============
Level     E1 S   E1 limit     E5a S  E5a limit
          floor  (chip)       floor  (chip)
========= ====== ============ ====== ============
0 to 5    7      0.047-0.050  7      0.044-0.047
6         7      0.045        7      0.044
7         7      0.052        6      0.051
8         6      0.067        6      0.056
9         5      0.084        5      0.060
10        4      0.099        4      0.061
11        3      0.112        4      0.061
12        2      0.122        3      0.062
13        1      0.121        2      0.062
14        1      0.117        2      0.062
15        0      0.114        1      0.063
========= ====== ============ ====== ============

For example, an E1 channel at 40 dB-Hz and 4 ms has a window SNR near 15 dB
(level 9), so it averages 32 windows (128 ms, S = 5 from the loop) and fails
the verdict when the average reads beyond 0.084, which is what a code about
0.0625 chip off reads there. At 100 ms and the same C/N0 (level 15) the
average is the window itself against 0.114. An E5a channel at 30 dB-Hz and
1 ms (level 1) averages 128 windows against 0.047, which only an offset of
about a third of a chip reaches, so a weak channel is judged at a longer
T_I.

The phase limit keeps the phase error within the 60-degree threshold of the
requirements. The pull-in transient of a carrier started 3 Hz off peaks
at about 30 degrees in closed loop (up to 37 degrees on E1 at 4 ms, ``make
test-trk_bias``) and passes. From a window SNR of
6 dB every window is also tested against 60 degrees on its own (see doubt
above). Below that the average keeps a wider margin, because a carrier
still catching up with a frequency error of a few hertz holds its error
on one side, and in ``make test-trk_verdict`` a 45-degree limit let an E1
pull-in channel at 30 dB-Hz through 3.66 Hz off the truth.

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
0    15:0    cn0_lock         5,120       lock threshold, and fade threshold
                                          at levels 0 and 1, 2^-8 dB-Hz
1    15:0    pli_lock         3,277       PLI lock threshold, 2^-14 (0.2)
1    19:16   pli_shift        3           PLI averaging shift
1    22:20   avg_max_shift    6           largest prompt averaging shift
1    31:24   lock_windows     8           locked windows that end pull-in
2    15:0    slip_phase       10,923      not used (see Slips)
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
7    15:0    quiet_snr        3,328       window SNR for the stress test,
                                          3 dB below the jump test's, 2^-8
                                          dB (13 dB)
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

Channel *c* uses words 8c to 8c+7 of the ``kg_ram_sp`` of ``trk_ram_depth`` x
64: the prompt power average, the noise power average, two counter words (PLI
and its sine average, previous phase error, time in state, lock, side and step
counts, the previous T_I step, the stress and retry counts, the jump-test
enable, the window SNR level, the hold times of the coast and saturation
flags, the bit that ends the FLL part of pull-in, the bit that ends the fast
climb, the bit that marks a run loaded by the handover, and in word 3 the
multipath entry count in bits 59:52 and the set of the previous window in
bit 60), the slip word, the settle word, the block word and the magnitude word
below. The RAM has its output register (``OutReg`` = 1), so a word read in
one cycle is on ``rdata`` two cycles later, and ``rdata`` feeds only that
register inside the wrapper. Words 2, 3, 0, 1, 4, 5, 6 and 7 are read in
that order in the accepting cycle and the seven after it. Word 7 is written
in the condition stage, word 5 in the cycle after it, once its averages are
ready, word 6 in the cycle of the decision, and words 0 to 4 in cycles 18 to
22 after acceptance. A stale window reads word 2 in its accepting cycle as
well, which changes nothing. Per-channel flags, ``synced``, restart, the
request-sent bit, the last generation seen, the load-source bit (see Channel
states), the set state, the pending commit bit and the step of the running
window are flops.

===== ========== ====================================================
Bits  Field      Meaning
===== ========== ====================================================
14:0  phasor_im  averaged phasor, imaginary part, 2^-13
29:15 phasor_re  averaged phasor, real part, 2^-13
30    phase_out  averaged phase beyond 60 degrees
42:31 short_im   short phasor, imaginary part, 2^-10
54:43 short_re   short phasor, real part, 2^-10
60:55 turn       summed sector steps, 1/16 turn
63:61 reserved   written as zero
===== ========== ====================================================

Settle word (word 5), see Code and carrier settling:

===== ========== ====================================================
Bits  Field      Meaning
===== ========== ====================================================
23:0  phase_avg  phase error average, signed, 2^-24 cycle
47:24 code_avg   code discriminator average, signed, 2^-20 chip
55:48 span       windows since the fresh window, saturating at 255
63:56 reserved   written as zero
===== ========== ====================================================

Magnitude word (word 7), see Multipath tap set. Each field is a signed
average of (|X| - |P|) in 2^-13 of 2^k:

===== ========== ====================================================
Bits  Field      Meaning
===== ========== ====================================================
15:0  avg_e      E against P
31:16 avg_ne     NE against P
47:32 avg_nl     NL against P
63:48 avg_l      L against P
===== ========== ====================================================

Block word (word 6), see Channel states. It is written as zero outside the
FLL part of an E5a run:

===== ========== ====================================================
Bits  Field      Meaning
===== ========== ====================================================
9:0   sum_im     block sum of the squared phasor, imaginary, 2^-4
19:10 sum_re     block sum, real part, 2^-4
29:20 prev_im    previous block's sum, imaginary part, 2^-4
39:30 prev_re    previous block's sum, real part, 2^-4
44:40 count      windows in the current block
51:45 blocks     blocks ended in the current stage
53:52 stage      block stage, 3 when the schedule is done
63:54 reserved   written as zero
===== ========== ====================================================

The lock state outgrew the two counter words when the fade test, the
two-part pull-in and the slip tests were added, since together they need
more than 64 bits of the second word. We keep the word width at 64 and use a
fifth word of the eight that each channel already spans. The 512 x 64 array
still maps to the single-port SRAM macro of that size, where a wider word has
no macro and would be built from flops, and narrowing the phasor or the PLI
sine average would cost resolution that their averaging shifts need. The
price is one write cycle per window. The read of word 4 falls in a cycle where
the RAM is otherwise idle. Words 5 and 6 are read and written while the C/N0
is formed and the state machine decides, when the RAM is idle too, so they
add no cycle to the window.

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
  restart for one window, the sync window not good and marked ``slew``), and
  track with the window after the sync good, since the code was judged
  during pull-in;
* at 40 ms, one window with a code discriminator of 0.15 chip still good,
  twenty such windows not good with track and phase lock kept, good again
  forty windows later, a window 40 degrees off good and settled, and one
  50 degrees off not good and not settled while phase lock holds;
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
* a 70-degree window: slip, verdict not good, slip counted, T_I kept, and a
  second one: not good, no second slip;
* a 50-degree jump ignored at 30 dB-Hz and 4 ms and flagged at 45 dB-Hz;
* fade, coast with frozen loop, return to track with a reported slip;
* E1 at 4 ms and 48 dB-Hz (level 14): a window at 35 dB-Hz not faded, one
  at 34 dB-Hz coasting, 37 dB-Hz not ending the coast and 38 dB-Hz ending it
  with a slip one level down, after which 34 dB-Hz no longer fades (the
  exit's level 9);
  then a total loss, windows of 20 to 37 dB-Hz keeping the coast with no
  slip, and reacquisition on the fifth window after the coast began (coast
  limit 20 ms), with its aided job;
* an E5a window turning 100, 200 and 300 degrees at 45 dB-Hz and 1 ms: a
  slip when the averaged phase leaves its cone, none at 200 degrees, a slip
  from the turn test at 300 degrees and none on the way home;
* fade runs: at 45 dB-Hz and 1 ms (level 9) one faded window coasts, at 41
  dB-Hz and 1 ms (level 7) two faded windows in a row twice stay in track
  and three in a row coast; the coast is judged at level 7 for three windows
  (41, 41 and 34 dB-Hz) and then steps down to level 6, where three windows
  at 41 dB-Hz keep it and the fourth ends it with a slip, after which three
  faded windows stay in track and the fourth coasts;
* coast past its limit, an aided job with its fields held for 50 cycles
  until accepted, no second job;
* E5a channel with rotation 80 (slew -20), fade into reacquisition, no
  handover request while its partner is in reacquisition, then a request held
  until accepted once the partner is tracking and synced;
* a stale window dropped and counted, an E1 side peak giving one half-chip
  slew toward VE, and with both VE and VL above the prompt (VL larger) one
  slew toward VL and no good verdict from the second such window on,
  pull-in without the FLL at 28 dB-Hz and with it at 45 dB-Hz (4 ms), a
  stopped channel returning to idle, and a secondary sync past a pull-in
  limit of 200 ms in reacquisition;
* the load source: an E5a run loaded by the handover without the FLL at
  50 dB-Hz, and keeping that after a later stop; the same channel started by
  the host with the FLL, and with the FLL after a handover load that its own
  stop cancelled and after a handover load followed by a host load; the E5a
  frequency zero inside a block and, on a run turning 10 degrees a window,
  the cross product of its first two blocks of four at the eighth window
  (from the cosine expression evaluated in the testbench); and at 15 dB-Hz,
  where the lock count never runs, the FLL on for 587 windows and off on
  the 588th, the end of the block schedule;
* secondary sync with the default pull-in limit: still in sync after 249
  windows of 4 ms, in reacquisition at the 250th (1 s);
* a reset in the middle of a window: outputs low, nothing accepted in the
  first cycle after the release, and the channel's next window (without
  ``first``) starts fresh and reaches kg_loop as ``first``;
* the window latency (23 cycles) and the verdict latency (18 cycles) on every
  window, 17 cycles more on a window whose T_I step changed, and the
  verdict's ``slew`` bit set on exactly the windows that sent a slew;
* the multipath set (see Multipath tap set): no entry in standard mode,
  entry after ``mp_entry_windows`` windows in track with phase lock and its
  command's fields and apply tick at 4 ms and 100 ms, a T_I step in the
  entering window deferred to the set's boundary, a slip keeping the set,
  exit on a coast, a side-peak slew (slew first, then the tap-set command)
  and ``dll_mode`` set to standard, a host commit sent after the next track
  window and held through a coast, the code average restarted by the first
  multipath window, the prompt test passing with the prompt strongest and
  failing with NE or L above it, and the set state, count and pending commit
  cleared by a new run;
* the code fields of an aided job and of an E5a handover request taken from
  ``lock_cfg.code`` when the request is raised, and kept while it is held
  across a later change of ``lock_cfg``.

On seed 1 the test makes 9,841 checks and all pass. The multipath cases
drive each window's ``tap_set`` from a model of the slot that switches at the
first window start at or after a command's apply tick, and compute the
expected apply tick as (L - 1/2) E in real arithmetic. It is a directed test
written from this section, not a comparison with an independent model of the
whole state machine.

The slip test, the side-peak path and the verdict rule also run in closed
loop at dump level (see the test plan): ``make test-trk_slip`` (false slips
and injected phase steps and ramps at every T_I), ``make test-trk_side_peak``,
``make test-trk_sync_gap``, ``make test-trk_scint``, ``make
test-trk_verdict`` (code rate errors and pull-in from a frequency error)
and, in ``make test-long``, ``trk_slip_rate`` and ``trk_scint_full``.

Known limitations
-----------------

* The prompt test of the multipath set has no margin and no designed false
  rate. It averages with the code average's shift, whose floor was designed
  for the standard discriminator average, and its rate of rejecting windows
  of a correctly tracking channel at low window SNR has not been computed or
  simulated. ``make test-lock_unit`` runs it on directed E1 windows at 40
  dB-Hz only, and no E5a case is run at unit level.
* A host commit of a channel's offsets made during pull-in, sync or coast
  reaches the slot only after the first window judged in track, so the
  channel runs on its old offsets until then.
* The apply tick of a tap-set command assumes that the verdict leaves kg_lock
  before the first dump of the window now running (about 550 ticks against
  at least 24,000 on the loop latency budget) and that kg_coh opened that
  window at the judged window's end, which holds in track because kg_coh
  restarts a window only after a sync slew.

* The fade test is designed for independent windows and a known level. The
  level comes from the channel's own noisy estimate and lies above the
  signal's own level in 7 to 10 % of the windows. The window-level model above
  (``python3 dv/scripts/level_walk.py``) puts the false coast rate of a
  steady signal at 1.3 to 5.3 x 10^-6 per window from 1 to 13 dB of window
  SNR (none seen at 3 dB), above the design's 10^-6. A run of six at every
  level brings the modelled rate to at most 7.5 x 10^-7 from 3 to 13 dB, but
  leaves the level below the signal more often, where a fade is seen later
  than the table says for the signal's level. With it an E1 channel of
  ``make test-trk_loss`` at 20 ms coasted a window late, and with a run of
  four at every level an E1 channel of ``make test-trk_fade_seeds`` at 4 ms
  and 30 dB-Hz slipped through a fade. The model leaves out the loop, the cn0_lock
  threshold of levels 0 and 1 at other window lengths than 4 ms and the
  settling of the averages after a fresh window or a T_I step, and the RTL's
  false rate has not been measured over enough windows to check it.
* The E1 step from T_I step 0 to step 1 keeps the window length (4 ms) but
  still restarts the prompt average, so its first window alone sets the
  estimate, which can read 0 dB-Hz. The fade test waits for 2^s windows, but
  the average then still carries about 40 % of that first window.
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
* An E5a run started from the host 41.7 Hz off does not always pull in
  within 1 s at 30 dB-Hz (``make test-trk_e5a_host_start``, 8 of 32
  channels miss it). Such a run ends the block schedule of the FLL tens of
  hertz off, and the PLL alone then wanders until the pull-in limit. No
  second pass of the schedule is tried.
* The FLL's gain follows the channel's window SNR level, which comes from
  the C/N0 estimate and can read a few levels off in the first windows of a
  run, so its loop gain there can be off by up to a factor of eight.
* At 1 ms the pull-in lock test can pass on a channel whose phase turns
  steadily: an E5a channel held 10 Hz off left pull-in after 9 windows in
  ``make test-trk_sync_limit``. The sync limit then sends it to
  reacquisition after 1 s.
* kg_lock's own ``events.handover_reject`` is tied low. ``STATUS`` bit 12
  comes from the handover unit's responses.
* At window SNRs below 0 dB (levels 0 and 1, E5a at 1 ms below 30 dB-Hz) no
  fade threshold meets the false rate, and the fade test falls back on
  ``cn0_lock`` with s = 6. At 1 ms that is a window SNR of -10 dB, which the
  average reaches about 150 windows after a total loss from the top of
  level 1. The coast exit there needs -1.80 dB (-1.60 dB at level 0 after
  steps down), so a channel whose signal comes back below that drops to
  reacquisition at the coast limit.
* The false rates of the fade test and the coast exit hold for the table's
  shifts. An ``avg_max_shift`` below 6 shortens the average at levels 0 to 5
  and raises them.
* A coast finds a weaker signal only as fast as it steps down. A channel
  whose signal drops for good from a high level to near 0 dB at 1 ms spends
  up to about 300 windows in coast, and at 20 ms and above the default coast
  limit of 1 s ends such a coast in reacquisition. The thresholds of levels
  stepped down to assume the noise average settling from its track shift, a
  gamma model of the prompt and noise averages, not a simulation.
* The turn test cannot tell the direction of a step of half a turn between
  two windows, so a slip that the signal completes within about two windows
  at T_I of 20 ms and above is seen only when the loop's response breaks the
  symmetry, or by the averaged phasor. In ``make test-trk_slip`` on seed 1 the
  one-cycle ramp over max(20 ms, 2 T_I) is flagged at every T_I, but that is
  one ramp per T_I, not a rate.
* The stress rule is tested with directed windows only, not in closed loop.
* The code limits and floor shifts come from a model with ideal correlation
  shapes and independent windows. The closed loop and the front-end filter
  are left out, and the E1 VEMLE table was checked only in closed loop
  (``make test-trk_verdict``, ``make test-trk_verdict_settled``).
* At low window SNR the code is judged late and loosely: an E5a channel at
  1 ms and 30 dB-Hz averages 128 windows against a limit that only an
  offset of about a third of a chip reaches.
* The 30-degree phase limit below 6 dB is set from the ATAN2 noise and one
  closed-loop case, not from the loop's response to a frequency error.
* The doubt, turn and phase-lock limits are fixed or set by the fresh
  window SNR, not designed for a false rate. On a correctly tracking channel
  they reject 10^-3 to 10^-2 of the windows near 3, 6, 13 and 16 dB, which
  costs 1 ms channels and single windows at 20 ms and above more than 1 %
  of their snapshots (``make test-trk_verdict_settled``, see the test plan).
* At 30 dB-Hz the VEMLE DLL leaves an E1 side peak on its own within about
  0.2 s, before eight side-tap windows in a row are seen, so the half-chip
  slew fires only at 40 dB-Hz in ``make test-trk_side_peak``.
