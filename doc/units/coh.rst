kg_coh: coherent extension and secondary sync
=============================================

kg_coh takes every epoch dump from the collector, multiplies the eight pilot
taps (VE, E, NE, P, NL, L, VL and noise) by the dump's secondary chip and adds
them into the channel's 32-bit coherent sums. When the window of T_I epochs
is complete it hands one ``kg_coh_txn_t`` to kg_disc. A window keeps the tap
set of its first dump and is never restarted for a set change. Before secondary sync the
window is a single epoch, and kg_coh also keeps the sign of every prompt and
the chip the sequencer used for it, so it can find the secondary phase and
the carrier's half-cycle ambiguity.

The unit is built from these modules:

=================== =========================================================
Module              Contents
=================== =========================================================
``kg_coh``          dump register, state RAM sequencer, wipe-off and sums,
                    sign and code maps, output register
``kg_coh_sync``     matcher of the sign map against every rotation of the
                    code map and its complement
=================== =========================================================

Ports
-----

The port list is the one of ``u_coh`` in ``kg_top``.

============== ========= ================ =====================================
Port           Direction Type             Meaning
============== ========= ================ =====================================
coh_cfg        in        kg_coh_cfg_t[]   per channel: ``sync_max_errors``
ctrl           in        kg_coh_ctrl_t[]  per channel from kg_lock: T_I step,
                                          synced, restart
dump           in        kg_dump_t        epoch dump, valid/ready
txn            out       kg_coh_txn_t     completed window, valid/ready
stale_drop     out       logic            one-cycle pulse per dropped stale
                                          dump
set_mix        out       logic            one-cycle pulse per dump whose tap
                                          set differs from its window's
============== ========= ================ =====================================

``ctrl[c]`` and ``coh_cfg[c]`` are sampled in the cycle the dump of channel
*c* is accepted. ``dump_ready`` is low during reset and in the first cycle
after it.

Coherent sums
-------------

Each dump's VE, E, NE, P, NL, L, VL and noise taps are negated when ``sec_chip`` is 1
and added into the window's sums, each component saturating at
±(2^31 - 1). The noise tap is wiped as well, because its replica is the
pilot chip times the noise sequence and we keep it on the same footing as the
taps it is compared with. The data prompt is not used. A sum of 100 dumps of
at most 2^23 - 1 stays below 2^31, so the saturation cannot be reached by
legal dumps. It is kept so that a faulty dump cannot wrap.

A window opens on a dump when the channel has no open window, when the dump
carries ``first`` or when ``ctrl.restart`` is high. Its length is latched
then: one epoch for a ``first`` dump, one epoch while ``ctrl.synced`` is low,
and ``kg_ti_epochs(band, ctrl.ti_step)`` otherwise, so a change of T_I takes
effect at the next window start. A window closes on the dump that brings its
epoch count to the latched length, or on any dump that arrives with
``ctrl.synced`` low. A restart drops the open window without a result.

The transaction of a closed window carries:

================ ==============================================================
Field            Value
================ ==============================================================
chan, band,      of the closing dump
tick, rates
gen              the window's generation
first            the window was opened by a ``first`` dump
epochs           number of dumps in the window
ti_step          ``ctrl.ti_step`` latched at the window start
sat              OR of the dumps' ``sat`` and of any sum saturation
blank_count      sum of the dumps' blank counts, saturating at 2^17 - 1
sync             see below
tap_set          the window's tap set (that of its opening dump)
taps             the eight coherent sums (``kg_coh_tap_e`` order)
half_first       ``half_prompt`` of the closing dump, not wiped
half_second      prompt minus ``half_prompt`` of the closing dump, not wiped,
                 saturating at ±(2^23 - 1)
================ ==============================================================

Tap sets
--------

Every dump carries the tap set its epoch was taken with (``tap_set``, standard
or multipath). A window takes the set of the dump that opens it and reports
it in ``txn.tap_set``. kg_lock and the engine change a channel's set only at
a window boundary, so a dump of another set inside an open window is an
error. Such a dump is still added into the window, which keeps its set and
its length, and ``set_mix`` pulses for one cycle in the cycle after the
dump's last step. kg_top makes it bit 5 of ``STATUS_EXT``, which is sticky
and has its own counter. The assertion ``a_no_set_mix`` fails on the pulse.
A window is never restarted or dropped for a set change, because a dropped
window would leave the snapshots it covers unjudged. A stale dump is
dropped before the check and never pulses ``set_mix``.

Example (E1, 100 ms). The window opens on a standard-set dump, and kg_lock
sent the switch to the multipath set for the end of this window. If the
engine applied it one epoch early, the 25th dump carries the multipath set.
It is added, ``set_mix`` pulses once, and the window closes with
``tap_set`` standard. The next dump opens a multipath window.

Restarts, fresh starts and stale dumps
--------------------------------------

A dump with ``first`` set never uses what the RAM holds for its channel. It
starts zero sums, a one-epoch window and an empty sign history, and stores its
own generation. Any later dump whose generation differs from the stored one
is stale. It is accepted and dropped with no result and no change of state,
and ``stale_drop`` pulses for one cycle in the cycle after its last step, so
every dropped dump gives exactly one pulse. kg_top counts these as bit 4 of
``STATUS_EXT`` (see the register map).

``ctrl.restart`` is a level. Every dump accepted while it is high opens a new
window and clears the sign history, so kg_lock holds it for exactly the one
dump that should start the window.

Secondary sync
--------------

While ``ctrl.synced`` is low, kg_coh records two bits per dump in maps indexed
by ``sec_index``: the sign of the real part of the raw prompt (1 for
negative, like a code bit) in the sign map, and ``sec_chip`` in the code map.
We take the real part because the two-quadrant PLL holds the signal on the I
axis before sync. The maps are cleared by a ``first`` dump, by a restart and
by the first dump after a synced stretch. Indexing by ``sec_index`` means the
code is learned from the sequencer as the dumps arrive, so kg_coh never reads
the secondary RAM, and a full period of dumps gives both maps in the same
index frame.

Once N dumps have been recorded (N = 25 for E1, 100 for E5a, taken from the
band), every dump runs the matcher. For each rotation *r* from 0 to N-1 it
counts the errors e(r) between sign bit *j* and code bit (*j* + *r*) mod N
over all *j*, and N - e(r) for the complement. Sync is found when exactly one
of these 2N candidates has at most ``sync_max_errors + 2`` errors and that
candidate has at most ``sync_max_errors``. The margin of 2 is fixed.

============= =================================================================
sync field    Meaning
============= =================================================================
found         a unique candidate was found, or ``ctrl.synced`` was high for
              the closing dump
complement    the signs match the complement, so the carrier sits half a cycle
              off
rotation      the sequencer must move its secondary index forward by this many
              chips (mod N)
============= =================================================================

A window closed with ``ctrl.synced`` high reports found with rotation 0 and no
complement, meaning its wipe-off used the code in phase. kg_disc relies on
this rule to choose the four-quadrant ATAN2. E5a channels go through the same
check after handover, complement included. kg_lock is expected to slew the
sequencer by the rotation (and the carrier by half a cycle on a complement),
raise ``ctrl.restart`` for the first dump after the slew applies and raise
``ctrl.synced``.

Example (E1). Say the incoming signal's secondary phase is 17 chips ahead of
the sequencer. The dump with ``sec_index`` 3 then carries ``sec_chip`` = c[3],
while its prompt was modulated by c[20]. With the PLL at 180 degrees its sign
bit is NOT c[20]. After 25 dumps the code map holds c[j] at bit *j* and the
sign map holds NOT c[(*j* + 17) mod 25]. Rotation 17 against the complement
gives no errors apart from noise, and every other candidate of a code with
good autocorrelation lies near 12 errors. The result is found, complement 1,
rotation 17. After kg_lock's slew the sequencer attaches c[20] to the epoch
that was index 3, so the wipe-off, the handover and the measured code phase
all use the found phase.

State RAM
---------

The state sits in two 512 x 64 single-port RAMs side by side (``u_state_ram``
bank A and ``u_state_ram_b`` bank B, ``kg_ram_sp`` with the output register
on). Both banks share the address, enable and write enable, so each access
moves a pair of 64-bit words. Channel *c* owns pairs 0 to 4 at address
{c, pair}, and pairs 5 to 7 of each channel are not used.

====== ================================= =====================================
Pair   Bank A                            Bank B
====== ================================= =====================================
0      window state                      zero
1      sum VE (sign map bits 0-63)       sum E (sign map bits 64-99)
2      sum P (code map bits 0-63)        sum L (code map bits 64-99)
3      sum VL                            sum N
4      sum NE                            sum NL
====== ================================= =====================================

A sum is stored as {I[63:32], Q[31:0]}. The maps in parentheses replace the
sums of pairs 1 and 2 while the channel is not synchronized. They can share
the sum words because a window before sync is one epoch long, so no sum has
to survive between dumps. The window state word holds:

======== ==================================================================
Bits     Field
======== ==================================================================
7:0      generation
14:8     epoch count of the open window (0 when none is open)
21:15    latched length
24:22    latched T_I step
25       saturation
42:26    blank count
43       opened by ``first``
50:44    recorded history length
51       history live
52       the window's tap set
63:53    zero
======== ==================================================================

Eight sums and the state need nine words per channel, which no longer fit
the eight that one 512 x 64 macro gives each of 64 channels, and reading and
writing nine words through one port would take about 20 cycles per dump. Two
banks at the same address keep the sequence short and use macros of the
wrapper's list.

One dump at a time owns the RAM port. It reads pair 0 in the cycle it is
accepted and pairs 1 to 4 in the next four cycles, then writes only what the
next dump needs, pair 0 last. The read data of a macro goes into the
wrapper's output register before any logic uses it, because a macro read
takes most of the clock period, so each pair is used two cycles after its
read. Counting the accept cycle as step 0:

========================= ======================== =================
Case                      Writes (step)            Cycles per dump
========================= ======================== =================
window stays open         pairs 1-4 (5-8), 0 (9)   10
before sync               pairs 1-2 (5-6), 0 (7)   8
window closes, synced     pair 0 (7)               8
stale dump                none                     6
========================= ======================== =================

The next dump is accepted in the cycle after the last write, so a dump always
reads what the previous dump of its channel wrote and there is no
read-after-write hazard to forward around. A dump that closes a window also
waits at its last write until the output stage can take the window.

Timing
------

The output stage holds one window. A window that needs the matcher spends
ten cycles (E5a) or three (E1) issuing ten rotations per cycle, plus three
pipeline cycles, in the matcher before it is offered. The loop latency
budget allows kg_coh about 14 cycles per channel. Measured by
``make test-coh_unit`` with the output always ready:

================================================ ==========================
Measurement                                      Result
================================================ ==========================
dumps back to back, synced, window stays open    10 cycles per dump
dumps back to back, before sync, E1 match        8 cycles per dump
dumps back to back, before sync, E5a match       14 cycles per dump
accept to output transfer, synced window close   8 cycles
accept to output transfer, E1 match              14 cycles
accept to output transfer, E5a match             27 cycles
================================================ ==========================

``make synth-kg_coh`` meets 96 MHz at the slow corner with the kg_top port
budgets and 2.81 ns to spare (28,523 cells including the two macros, 2,811
flops). Its worst path runs from ``txn_ready``, with its budgeted input
delay, into the matcher's job registers.

Verification
------------

``make test-coh_unit`` (``dv/tb/cohdisc/tb_coh.sv``) checks every field of
every window bit-exactly against a behavioural model in the testbench, with
random gaps on the input and random backpressure on the output. It runs
random dumps on thirteen channels of both bands with random secondary chips
and indices, random T_I steps, restarts, stale generations, fresh starts and
loss of sync. It then runs the sign history at every rotation and both
polarities of a random E1 and E5a code with up to ``sync_max_errors`` injected
sign errors (3 for E1, 10 for E5a), plus twenty cases per band with more errors
than that, and compares the model's found, complement and rotation. The
number of ``stale_drop`` pulses must equal the number of stale dumps the
model dropped. Every dump carries a random tap set, so most windows of more
than one epoch hold dumps of both sets, and the number of ``set_mix`` pulses
must equal the number of mixed dumps the model counted (``a_no_set_mix`` is
switched off for this part). A run with the set changing only at window
boundaries must give no pulse. A reset in mid-traffic follows, then the
throughput runs above. The 32-bit saturation is
not exercised, because legal dumps cannot reach it.

Known limits
------------

* If a ``first`` dump is lost (for example to a collector overrun), every
  later dump of that run is stale and dropped until the next start.
* A slew of the secondary index without a restart leaves earlier signs in
  the maps at their old indices until N new dumps have overwritten them.
