kg_handover: E1 to E5a handover
===============================

kg_handover starts an E5a channel from a tracking, secondary-synchronized E1
channel of the same satellite. It takes one request at a time, from the host
or from kg_lock, probes the E1 source at a tick n0 a little ahead of now,
extrapolates its code position to n1 = n0 + 2,048 ticks, converts it to an
E5a position within the 100 ms secondary period, and sends a load command for
n1 to the target. n0 is chosen so that no loop or lock command of the source
can apply between n0 and n1, and a source with a host command due is
refused, which makes the extrapolation exact. Every request gets
exactly one response.

Ports
-----

=================== ===== =====================================================
Port                Dir   Meaning
=================== ===== =====================================================
handover_cfg        in    band of source and target, ``band_offset`` of the
                          target (E5a chips, signed)
lock_flags          in    state and ``synced`` of the source
time_now            in    low 32 bits of the tick count
host_cmd,           in    every host command as the command bus takes it
host_cmd_valid
host_req, _valid,   in,   request from the host (``from_host`` set), with the
host_req_ready      out   target's code fields
lock_req, _valid,   in,   request from kg_lock (``from_host`` clear), with the
lock_req_ready      out   target's code fields
probe_req, _valid,  out,  probe of one channel's NCO at a tick
probe_req_ready     in
probe_rsp,          in    probe answer, matched by channel
probe_rsp_valid
cmd, cmd_valid,     out,  load command (``CmdLoad``, ``SrcLoad``), valid/ready
cmd_ready           in
rsp, rsp_valid      out   target and status, one pulse per request
=================== ===== =====================================================

Sequence
--------

When the unit is idle it accepts one request, never in reset or in the first
cycle after it. A reset abandons a handover in progress without a command or
response. If both inputs are valid in the
same cycle, they take turns: the input that was not served last goes first.
The request is then checked, in this order:

=============== ==============================================================
Status          Condition
=============== ==============================================================
HoBadBand       the source is not an E1 channel or the target not an E5a one
HoBadOffset     the target's ``band_offset`` is outside ±10,230 E5a chips
HoNotSynced     the source is not in track with ``synced`` in ``lock_flags``,
                or it has a host command due (checked after the probes, see
                Host commands)
HoDone          all checks passed and the load was sent
=============== ==============================================================

A rejected request is answered two cycles after acceptance, with no probe
and no command. Otherwise the unit probes the source at n0 = ``time_now`` +
64, where ``time_now`` is registered with the lead added, so it can be a
cycle old (the probe request leaves from flops and no input reaches it
through the adder). The 64-tick lead lets the probe reach its slot before its
tick. If it arrives late, the engine reports the tick it used, and the unit
takes that tick as n0.

The source's rate updates and slews apply 2,048 ticks after one of its dump
ticks, which are its epoch boundaries. A command that applied between n0 and
n1 would change the rate after the probe, so the unit checks the probed
position first. When the code travelled since the last epoch boundary (chip
and fraction) is below 2,112 ticks of the probed code rate, the source is
probed again at the probe's tick plus 2,112, which is more than 2,048 ticks
past that boundary and far from the next one (96,000 ticks). Every command of
the source that applies after n0 then answers a dump after n0 and applies
after n1, so the probed rates hold over the whole extrapolation. The margin
of 64 ticks covers the small change of rate at the boundary. A handover needs
one source probe, or two when the first lands within 2,112 ticks after an
epoch boundary (about 2.2% of the time).

The unit then probes the target at its own ``time_now`` + 64. The target's
probe supplies the generation for the load, so a target started, loaded or
stopped since then drops the load as stale. The target may be active or
idle. An idle, configured E5a channel is started by the load as by a host
start, so the host does not start it first (kg_lock asks only for its own
active channels). After the target's answer the
position and rates take nine cycles, and the last of them loads the command
into the output registers, so no logic lies between the unit's flops and
``cmd``. The command is then held until
``time_now`` reaches n1 - 512 and offered. The 512 ticks (2,048 cycles) cover
the command bus and the target's LFSR seek of at most 1,279 cycles, so the
load still lands before n1. The unit then watches the source's host commands
until ``time_now`` reaches n1 (see Host commands), and the response pulses
one cycle after that. A handover therefore takes about 2,100 ticks (88 us)
from request to response.

Host commands
-------------

A host start or stop carries its own apply tick, so the epoch guard above
does not cover it. A host start of the source between n0 and n1 would replace
the state the load was extrapolated from. The unit watches the command bus
(``host_cmd_valid`` is the bus handshake of kg_host's command) and marks
every channel that has a host command still to apply. The mark stays until
``time_now`` has passed the latest apply tick of that channel's host
commands, and a sweep of one channel per cycle clears it, so a mark can
outlive its tick by up to one sweep (64 cycles at the shipped size). The
handover is refused with ``HoNotSynced``, without a load, when

* the source is marked when its last probe is in (a command written before
  the request and due after n0, or far in the future), or
* a host command for the source is taken by the bus between the source's
  probe and the cycle in which the load is first offered.

The load leaves when it is first offered to the command bus, 512 ticks
before n1, because an offered command is held until the bus takes it and is
never withdrawn. A host command for the source that the bus takes from that
cycle on, including while the load still waits at the bus, and that applies
at or before n1 would change the source under a load that has already gone. The unit then sends a
stop of the target (``CmdStop``, ``SrcLoad``, apply tick n1) and answers
``HoNotSynced``. The engine takes a stop before a load due at the same tick
and drops every pending command of the slot, so the target never runs from
the withdrawn load, and it stays stopped until the host starts it again. A
command for the source due after n1 does not matter, and the handover
completes at n1. The stop is not conditional on the generation, so a target
restarted by the host in those 512 ticks is stopped as well.

For example, the host stops the source with apply tick n0 + 1,000 while the
handover waits for its target's probe: the handover answers ``HoNotSynced``
and the target keeps its state. A host command for another channel, or one
for the source that applied before the probe, does not matter.

Position arithmetic
-------------------

The source's code position within its 100 ms period is P = (s · 4,092 + k)
chips plus the fraction f, for secondary index s, chip k and 32-bit fraction f.
Extrapolation adds the code rate times 2,048, a shift by 11. The chip and
fraction part can then pass 4,092 chips once at most (the rate is below one
chip per tick, so the move is under 2,048 chips), and one compare-and-subtract
moves it back and steps s. At s = 24 the step wraps s to 0 and adds one to
the period count. This is the reduction of P modulo 102,300 chips.

The E5a position within the period is 10 P plus the offset. We take ten
times the chip-and-fraction part by shift and add (8x + 2x), add the offset
(in E5a chips), and start the E5a index at 4 s because one E1 epoch is four
E5a epochs. The sum lies between -10,230 and 51,150 chips. Then:

1. if it is negative, add 10,230 chips and take one from the index, else if it
   is at least 40,920, subtract 40,920 and add 4;
2. if it is at least 20,460, subtract 20,460 and add 2;
3. if it is at least 10,230, subtract 10,230 and add 1.

This leaves chip and fraction in [0, 10,230) chips and the index between -1
and 100. One conditional add or subtract of 100 brings the index into [0, 99]
and moves the period count the other way. This is the reduction of the E5a
result modulo 1,023,000 chips.

Example. The source is at index 24, chip 4,030.5 with the nominal E1 code
rate (0.042625 chip per tick). Extrapolation adds 87.30 chips to 4,117.80,
which wraps to chip 25.80 of index 0 in the next period. With zero offset the
E5a load is index 0, chip 257 and a fraction of 0.96. With an offset of
-10,230 the sum is negative, so the load is index 99, chip 257, in the period
before.

Rates
-----

The E5a carrier rate is the E1 carrier rate times 115/154, the ratio of the
carrier frequencies, as a product with round(115/154 · 2^32) = 3,207,280,773
taken in two 16-bit halves and rounded to the nearest unit. The E5a code rate
follows from that carrier rate exactly as kg_loop's aided DLL forms its base:
N + floor(carr_rate · R / 2^8), with the E5a nominal rate N and aiding ratio R
of ``kg_loop_coef_pkg``, rounded to the nearest unit (see the filter
arithmetic of kg_loop). Both rates are sent in the command's rate fields and
in its NCO state.

The code rate is not taken as ten times the source's code rate, because the
probed E1 rate holds the E1 DLL's correction of that moment. On a ``first``
window kg_loop keeps whatever the loaded code rate holds beyond the aided
rate in its code integrator, and a first-order DLL never changes that word,
so ten times the correction would stay as a code-rate error. In
``top_e2e_short`` a source probed just after an E1 update ran 59 units over
its aided rate, and ten times that (590 units, about 3.3 chip/s) held the E5a
channel 0.16 to 0.18 chip off the signal.

Load command
------------

============== ===============================================================
Field          Value
============== ===============================================================
op, src        ``CmdLoad``, ``SrcLoad``
chan, gen      target and the generation of its probe
apply_tick     n1 = n0 + 2,048, with n0 the tick of the source's probe
nco.code_*     period, index, chip and fraction from the arithmetic above
nco.code_rate  E5a code rate
nco.carr_rate  E5a carrier rate
nco.carr_phase zero, with zero cycle count
code           the request's code fields
============== ===============================================================

The load installs the code fields that came with the request, which are the
target's active ones when kg_host or kg_lock formed it. A commit to the
target's code fields while the request waits or runs changes nothing in
this handover, and the target takes the new code at its next start or load.
The band check reads the active configurations of source and target when
the request is taken.

The carrier phase of the target starts at zero, because the two carriers have
no defined phase relation. The PLL pulls it in on its own, because kg_lock
runs no FLL part on a run that the handover loaded: the loaded carrier is
already within a hertz of the signal. kg_lock learns the source from this
unit's load as the command bus takes it.

Verification
------------

``make test-handover_unit`` (``dv/tb/looplock/tb_handover.sv``) answers probes
from a model that holds each channel's NCO state, and sometimes reports a
later tick than asked. The reference computes each load from whole positions
in 2^-32 chip with the modulo operator (P modulo 102,300 chips, then
10 P + offset modulo 1,023,000 chips, then index, chip and fraction by
division), not by the unit's steps. The cases are the end of the period
(index 24, chip 4,030.5, with offsets 0 and +10,230), a negative offset at
index 0 (-10,230 and -17), 60 random positions, rates and offsets, rejection
of an unsynchronized, a coasting, an out-of-range offset (both signs) and an
E5a source, a load to a target whose probe reports it idle (carrying the
idle target's generation), a source 40 chips past an epoch boundary, host commands
(to another channel and to the source before n0, both leaving the handover
done, and to the source due after n0, written before the request or between
the probe and the load, both refused with no load), host commands to the
source taken after the load left at 400, 280 and 160 ticks before n1 and due
at or before n1 (each refused, with a stop of the target for n1 after the
load) and one due just after n1 (done, answered at n1), a host and a
kg_lock request together, and a reset while a
handover waits for its probes (no load or response from it, nothing accepted
in the first cycle after the release, a correct handover after it). Every
load is checked for position, period, rates (carrier within one unit of
115/154 and code rate within one unit of the nominal E5a rate plus 1/154 of
the E1 carrier rate, both in real arithmetic), generation, apply tick and
code fields, which must be the request's (random, and never the target's
active ones). One
case gives the source a code rate 59 units over its aided rate, as an E1 DLL
update can. The probe model
moves a channel probed twice in one handover on by its code rate over the
ticks between the probes, and every handover is checked to have used a source
state more than 2,048 ticks of code past its epoch boundary, with a second
probe exactly when the first was within 2,112 ticks of it.

Known limitations
-----------------

* A host command for the source that the bus takes after the load left
  stops the target, which the host must then start again before another
  handover.
* A source with a host command due long after n1 is refused as well, although
  its extrapolation would hold.
* The assertions expect ``from_host`` set on every host request and clear on
  every kg_lock request.
