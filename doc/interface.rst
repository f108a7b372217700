Interface specification
=======================

This document specifies what is seen at the ports of ``kg_top`` and at the
boundaries between its units, fully enough to build a reference model from.
Types and widths are those of ``rtl/pkg/kg_pkg.sv``. The register map is in
``doc/registers.rst``. Each unit's own behaviour is specified in its section
of ``doc/units/``.

Top-level ports
---------------

============== ========= ===== ==================================================
Port           Direction Width Meaning
============== ========= ===== ==================================================
clk            in        1     96 MHz clock, the only clock
rst_n          in        1     asynchronous active-low reset, released
                               synchronously inside the block
e1_i, e1_q     in        4     E1 ADC sample, two's complement
e1_valid       in        1     E1 sample strobe, once per tick at a fixed phase
e1_gain        out       6     E1 gain word to the RF front end
e5a_i, e5a_q   in        4     E5a ADC sample, two's complement
e5a_valid      in        1     E5a sample strobe, once per tick at a fixed phase
e5a_gain       out       6     E5a gain word
pps            in        1     pulse per second, asynchronous
s_axil_req     in        —     AXI4-Lite 32-bit slave request (``kg_axil_req_t``)
s_axil_rsp     out       —     AXI4-Lite slave response (``kg_axil_rsp_t``)
m_axi_req      out       —     AXI4 64-bit write master request (``kg_axi_req_t``)
m_axi_rsp      in        —     AXI4 master response (``kg_axi_rsp_t``)
irq            out       1     level interrupt, OR of the enabled sticky status
============== ========= ===== ==================================================

The bus structs are type parameters of ``kg_top``, so an integrator can
substitute structs with the same field names. The AXI4 master never issues a
read, so ``ar_valid`` is held low and ``r_ready`` high.

Clock, reset and time
---------------------

``rst_n`` resets every control register asynchronously. Its release passes
through ``kg_rst_sync``, so the logic leaves reset two clock edges after
``rst_n`` rises. While the internal reset is asserted and in the first cycle
after its release, no port accepts a transfer: ``aw_ready``, ``w_ready`` and
``ar_ready`` are low, ``b_valid`` and ``r_valid`` are low, ``m_axi_req`` has
every valid low, ``irq`` is low and both gain words hold their reset value
(32, mid range). RAM contents survive a reset but are never used before they
are written again, because every channel starts from fresh state (see
Commands).

Time is counted in ticks of 24 MHz, four clock cycles each. After reset the
time base waits for the first sampled ``e1_valid``. The cycle after the
clock edge that samples it becomes phase 0 of tick 0, and from then on a
two-bit phase counter names the cycles of each tick and a 64-bit tick
counter (``time_now``) increments as the phase wraps from 3 to 0. Aligning to the first E1 strobe makes the pairing of E1 and E5a
samples, and the offset between PPS stamps and samples, the same after every
reset, as long as the two strobes keep a fixed relation to each other.

The capture window of tick *n* is the four cycles with ``time_now`` equal to
*n*. A strobe sampled in that window captures sample *n* of its band. A window
with no strobe yields a blanked zero sample and counts a missing-sample error.
A second strobe in one window replaces the first sample and counts an
extra-sample error. Sample *n* of both bands leaves the front ends together,
stamped with tick *n*, after the fixed front-end latency given in the kg_fe
section, and is held, with ``sample_valid`` high, for the four cycles of one
tick.

Tick stamps on the internal buses are the low 32 bits of the tick count.
Two stamps are ordered modulo 2^32 (``kg_tick_reached``), so an apply tick may
lie at most 2^31 ticks (89 s) ahead.

Configuration views
-------------------

kg_host keeps the active configuration of every channel (``kg_chan_cfg_t``)
and gives each unit, per channel, only the fields that unit reads. The views
are combinational functions of the active configuration (``kg_*_cfg_of`` in
``kg_pkg``), so every unit sees a commit in the same cycle.

============ ===================== ============================================
Port         Type                  Fields
============ ===================== ============================================
corr_cfg     ``kg_corr_cfg_t``     offsets of the standard and multipath sets
coh_cfg      ``kg_coh_cfg_t``      secondary sync error limit
disc_cfg     ``kg_disc_cfg_t``     DLL mode and gain
loop_cfg     ``kg_loop_cfg_t``     PLL and DLL orders
lock_cfg     ``kg_lock_cfg_t``     code fields, E1 partner, T_I target, coast
                                   limit, DLL mode, windows before the
                                   multipath set
handover_cfg ``kg_handover_cfg_t`` code fields, inter-band offset
taps_commit  one bit per channel   pulse to kg_lock in the cycle a commit
                                   changes a running channel's offsets of
                                   either set or its DLL mode
============ ===================== ============================================

kg_meas and kg_acq take no configuration. The standard set places NE and NL
at the multipath set's NE and NL offsets, and both sets keep VE and VL at the
standard set's offsets. A channel is running for ``taps_commit`` when
``chan_active`` is high in the cycle the commit lands, and a commit that
lands because the channel stopped raises no pulse.

The code fields (``kg_code_cfg_t``: band, code slot, LFSR tap set, seeds and
secondary lengths) reach a slot only with a start or a load, in the
command's ``code`` field, and the slot keeps them until its next start or
load. Whoever issues the start or queues the job or request fills the field:

================================ =============================================
Command or request               Code fields
================================ =============================================
host start (``CMD_ISSUE``)       the channel's active configuration at the
                                 write
host acquisition job             code slot from ``ACQ_JOB0``, the rest from
                                 the named channel's active configuration at
                                 the submit
host handover request            the target's active configuration at the
                                 write
reacquisition job, E5a           ``lock_cfg`` of the channel when kg_lock
reacquisition handover request   raises the request, kept while it is held
load from kg_acq                 ``job.code`` of the job it answers
load from kg_handover            ``req.code`` of the request it answers
================================ =============================================

So a commit to a running channel's code fields changes nothing in its slot,
and a load that answers a job or request queued before the commit installs
the old code, with the phase and Doppler found for it. The new code takes
effect at the channel's next start or load.

Numeric conventions
-------------------

=================== ============================================================
Quantity            Representation
=================== ============================================================
carrier phase       unsigned 32-bit fraction of a cycle above a signed 32-bit
                    cycle count, 64 bits in all
carrier rate        signed 32-bit, 2^-32 cycle per tick (5.59 mHz per step)
code phase          unsigned 32-bit chip fraction, chip index, secondary index
                    and a 16-bit count of secondary periods
code rate           unsigned 32-bit, 2^-32 chip per tick
tap offset          signed eight bits, sixty-fourths of a chip, at most one
                    chip either way, negative toward early
angles              signed 16-bit, 2^-16 cycle
code error          signed 16-bit, 2^-14 chip
C/N0                unsigned 16-bit, 2^-8 dB-Hz
=================== ============================================================

Channel datapath
----------------

Channel *c* lives in engine *c*/4, slot *c* mod 4, and runs on the code fields
(``kg_code_cfg_t``: band, code slot, LFSR set, seeds and secondary lengths)
that its last start or load carried in ``cmd.code``. The slot keeps its own
copy of them, and no configuration commit reaches a running slot's code
before its next start or load. The following defines the correlator
bit-exactly. The model
in ``dv/model`` follows it, and the engine must match it at every dump.

NCO update
~~~~~~~~~~

For every sample tick *n* in which a channel is active, the engine:

1. applies the commands whose apply tick is *n* (see Commands),
2. correlates sample *n* with the state as it then stands,
3. advances the state by one tick.

The advance adds the sign-extended carrier rate to the 64-bit carrier phase,
and the code rate to the code fraction. A carry out of the fraction moves the
chip index on by one. When the chip index reaches the code length *L* (4,092
for E1, 10,230 for E5a) it returns to 0 and the epoch ends. The secondary
index then moves on by one, modulo the pilot secondary length of the
slot's code fields, and the period count increments when the secondary
index returns to 0 (or at every epoch when the secondary length is zero).
The code rate is below one chip per tick, so at most one chip boundary is
crossed per tick.

Replica
~~~~~~~

The prompt position is X = K·2^32 + F for chip index K and fraction F. A slot
has nine correlators: VE, E, NE, P, NL, L and VL on the pilot code, the data
prompt, and the noise correlator, plus the first-half prompt. Tap *t* with
offset *o* sits at X_t = X - o·2^26, so *o* counts sixty-fourths of a chip
and a negative offset is early (its replica leads the prompt). P, the data
prompt, the noise tap and the half prompt have *o* = 0. The other six take
their offset from the slot's offset registers (see Tap sets). An offset
beyond one chip either way acts as -64 or +64. The chip index of the tap is
floor(X_t / 2^32) reduced modulo *L* into 0 to *L*-1, and its fraction f_t is
X_t mod 2^32. A code bit of 0 gives chip +1 and a bit of 1 gives -1. For
example, VE at -32 sits half a chip ahead of the prompt, and with F at
0.8 chip it reads chip K+1 with f_t at 0.3 chip.

Because *o* is a whole number of sixty-fourths, only the top six bits of F
matter: with F6 = floor(F / 2^26), the tap reads chip K + floor((F6 - o) /
64) and its subcarrier sign is bit 5 of F6 - o. Spacings are therefore
multiples of 1/32 chip. The narrow spacing of 3/32 chip puts NE at -3 and NL
at +3.

* E1 taps take their chip from the code RAM: the pilot taps from E1-C and the
  data prompt from E1-B of the slot's code slot. Each is multiplied by the
  sine-phased BOC(1,1) subcarrier of its own fraction: +1 when
  f_t < 2^31 and -1 otherwise.
* E5a taps take their chip from the slot's LFSR pairs (pilot pair for VE, E,
  NE, P, NL, L, VL and noise, data pair for the data prompt), with no
  subcarrier.
* The noise tap is the prompt pilot replica times the output of the slot's
  noise sequence (see below).

The late taps of the first samples of an epoch read chips of the previous
epoch through the modulo, and the early taps of the last samples read the next
epoch's first chips. Secondary chips are not applied in the engine.

Tap sets
~~~~~~~~

Every slot has two tap sets, standard and multipath, and six offset
registers (VE, E, NE, NL, L, VL) that hold the offsets of the set it
correlates with. The offsets of both sets come from the channel's
``kg_corr_cfg_t`` (``taps_std`` and ``taps_mp``) on the ``corr_cfg`` port.
The slot copies one set into its registers at exactly these samples:

* the sample at which a start or load applies, which copies ``taps_std`` and
  puts the slot in the standard set;
* the epoch boundary at which a tap-set command applies (see Commands), which
  copies ``taps_std`` or ``taps_mp`` as the command's ``tap_set`` names.

The copy is taken from ``corr_cfg`` as it stands at that sample. Between
these samples the registers do not change, so a commit of new offsets
reaches a running slot only through a start, a load or a tap-set command.
An epoch boundary is the first sample after an epoch end of the advance,
which is the sample whose tick the dump of the ended epoch carries. A code
slew that carries the position across the epoch wrap makes no boundary.

Carrier wipe-off and accumulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The carrier table index is the top five bits of the carrier phase, and
``kg_carr_cos`` and ``kg_carr_sin`` give c and s. For index k,
c = round(6 cos(2π(k + 1/2)/32)) and s = round(6 sin(2π(k + 1/2)/32)).
The mixed sample is
I_m = I·c + Q·s and Q_m = Q·c - I·s, where a blanked sample has I = Q = 0.
Each tap accumulates r_t·I_m and r_t·Q_m, clamping each component to
±(2^23 - 1) after every addition. A clamp sets the dump's saturation flag.
The half prompt accumulates the prompt pilot product for samples whose chip
index is below *L*/2.

With requantized samples bounded to ±7 and |c| + |s| at most 9, a mixed
component is at most 63 per tick, so a 96,000-tick E1 epoch reaches at most
6,048,000 and cannot saturate at full-scale input.

Dumps
~~~~~

When an epoch ends after sample *n*, the slot's sums move to its holding
register as one ``kg_dump_t``, and accumulation restarts with sample *n* + 1.
The dump carries the tick *n* + 1, the pilot secondary chip of the epoch that
ended (the secondary code bit at the index before the increment, as ±1 coded
0/1 like the code bits; a zero-length secondary code gives bit 0), the
secondary index before the increment, the count of blanked samples and the
saturation flag of the epoch, the carrier and code rates in force at its last
sample, the tap set of the epoch (``tap_set``) and the channel's generation.
The band is that of the slot's code fields. Every sample of one epoch uses
the same tap set, so the dump's ``tap_set`` is exact. The first dump after a start or load
has ``first`` set. An epoch begun by a load is partial and is dumped as any
other.

The dump collector drains the holding registers in round-robin order. A
holding register that is still full when its slot's next epoch ends is
overwritten, counts an overrun error and fires an assertion. The collector
also sends the pilot and data prompts of every dump to the prompt ring, which
never stalls it.

Code sources
~~~~~~~~~~~~

Code RAM word address is {code slot (5 bits), code (1 bit, 0 for E1-B data,
1 for E1-C pilot), word (7 bits)}. Chip *k* is bit *k* mod 32 of word
*k*/32. The secondary RAM word address is {code slot, 0 for pilot or 1 for
data, word (2 bits)}, and secondary chip *j* is bit *j* mod 32 of word *j*/32.

An E5a code is the exclusive OR of two 14-stage registers A and B. Each steps
as x' = {parity(x & taps), x[13:1]} and outputs x[0]. The tap masks come from
the LFSR tap table entry named by the slot's ``lfsr_set``, read as the table
stands (a table write reaches running slots). At chip 0 of
every epoch both registers hold their seeds (``seed_pilot_a`` and
``seed_pilot_b`` for the pilot pair, ``seed_data_a`` and ``seed_data_b`` for
the data pair), and each chip step steps both once.

The noise sequence of a slot is a 15-bit register x' = {x[13:0], x[14] ^
x[13]} with output x[14], where a 1 gives -1. It is loaded with
15'h1A5 XOR the channel number on every start or load and steps once per
processed sample.

Commands
--------

Every change to a channel's NCO, code or tap set is a ``kg_nco_cmd_t`` with
an apply tick. Each slot has five pending registers, one each for rate
updates, slews, loads (a host start is a load), stops and tap-set commands,
so a timed host stop never blocks the loop's updates and a set change never
blocks a rate or a slew. A new command replaces a pending command of its own
kind.

======================= ========================== =============================
Source                  Operation                  Apply tick
======================= ========================== =============================
kg_loop                 rate                       dump tick + 2,048
kg_lock                 slew                       dump tick + 2,048
kg_lock                 tap set                    end tick of the window
                                                   after the judged one, less
                                                   half a primary epoch
handover                load                       request tick + 2,048
kg_acq                  load                       result tick + 2,048
host                    start, stop                tick written by the host, or
                                                   write tick + 2,048
======================= ========================== =============================

When commands meet:

* A stop wins over everything in its tick and clears the other pending
  registers of the slot.
* A load replaces the whole NCO state, wins over a rate or slew of its tick
  and discards them.
* A rate and a slew of one tick both apply. The slew is added to the phases
  and the rate replaces the rates, so the tick's sample uses the slewed phase
  and the advance uses the new rate.
* A command whose apply tick has passed when it reaches its slot is applied at
  the next processed tick and counts a late-command error.
* Rates and slews carry the generation of the dump they answer. One whose
  generation differs from the slot's, or that is addressed to an inactive
  slot, is dropped and counts a stale-generation event.
* A load from kg_acq or the handover carries the generation its requester
  saw, and is applied if that is still the slot's generation, whether the
  slot is active or idle. A load to an idle, configured slot therefore starts
  it exactly as a host start would. A load whose generation differs is
  dropped and counts a stale-generation event, both when it lands and when
  its tick comes.
* A host start is unconditional. A start and a load share the slot's load
  register, so a start that lands while a load is pending replaces it, and a
  load that lands while a host start is pending is dropped as stale. The
  host start wins either way.
* Every applied load or start increments the slot's 8-bit generation, tags
  the next dump ``first``, clears the accumulators, reloads the noise
  sequence, installs ``cmd.code`` as the slot's code fields and puts the slot
  in the standard set with the offsets of ``taps_std``. A stop that applies to an active slot increments the generation
  too, so a load made for the stopped run is stale.

The generation of a slot is 0 after reset and counts, modulo 256, its applied
starts and loads and its stops of an active slot. An idle slot keeps the
generation of its last such command, which the host reads in the channel
state word. To have an acquisition job or a handover start an idle channel,
the host configures the channel, reads its generation, and gives that
generation to the job (for example, a channel never started since reset has
generation 0, and the load makes it 1). Any start, load or stop of the
channel in the meantime makes the load stale. The handover reads the
target's generation from its own probe, so a handover request to an idle
E5a channel needs no generation from the host.
* How a new run pulls in depends on the command that loaded it. A run loaded
  by the handover pulls in on the PLL alone, because its carrier comes from a
  phase-locked E1 channel. A run started or loaded by the host, or loaded by
  kg_acq, gets FLL assistance while its window SNR allows (see the kg_lock
  section). The last load, start or stop of the channel taken from the host
  or the handover decides. If a handover load is taken while a host start
  for the same channel is pending, the start wins at the slot but its run
  pulls in on the PLL alone.
* A host write to a channel's configuration registers never touches the NCO.
  It lands in the shadow copy and takes effect at commit (see the register
  map), so it cannot meet an apply on the slot.
  A commit does not touch the slot either. The slot reads the committed
  offsets only at a start, a load or a tap-set boundary, and takes its code
  fields only from start and load commands.
* A host write to a code RAM slot that a running channel reads is served in
  arbiter order, so the channel sees old and new words in an unspecified mix.
  Software must stop the channels of a code slot before rewriting it.

Tap-set commands
~~~~~~~~~~~~~~~~

A tap-set command (``CmdTapSet``, with ``chan``, ``gen``, ``apply_tick`` and
``tap_set``) waits in the slot's tap-set register until the first epoch
boundary *s* with *s* at or after its apply tick (``kg_tick_reached``). At
*s* the slot takes the set named by ``tap_set`` and copies its offsets from
``corr_cfg``, so the epoch that begins with sample *s* is the first one
correlated with the new set, and its dump carries the new ``tap_set``. A
command naming the set already in use still copies the offsets again, which
is how a commit of new offsets reaches a running channel. The apply tick
half an epoch before the end of a window makes the boundary the end of that
window, whatever the Doppler.

=========================================== ===================================
Case                                        Result
=========================================== ===================================
tap set lands, slot active, generation      armed, replacing any armed tap-set
current                                     command
tap set to an inactive slot or with a       dropped with one stale-generation
stale generation                            event when it lands
tap set that lands after its apply tick     counts one late-command event
                                            when it lands and applies at the
                                            next epoch boundary
rate, slew or both at the boundary          all apply. The slew is added to the
sample                                      state of that sample and never
                                            moves the boundary, which the
                                            previous sample's advance decided
load or start at the boundary sample, or    the load or start wins: the slot
at any sample while a tap set is armed      ends in the standard set with the
                                            ``taps_std`` offsets and the armed
                                            command is cleared
stop while a tap set is armed               the armed command is cleared and
                                            the slot returns to the standard
                                            set
second tap set before the boundary          replaces the first
=========================================== ===================================

The armed command is not checked again at the boundary, because the
generation changes only by a start, load or stop, and each of these clears
it.

A slew adds carr_slew (2^-32 cycle, signed) to the 64-bit carrier phase,
code_slew (2^-32 chip, signed, less than one chip) to the code position, and
sec_slew to the secondary index modulo the secondary length. A code slew that
crosses an epoch boundary moves the secondary index and period count with it
and produces no dump of its own. A code slew plus the code rate must not
move the code position by more than one chip in one tick.

Snapshots and probes
--------------------

A snapshot request names a sample tick. Every engine copies each slot's state
as used for that sample (after the tick's commands, before the advance), and
the array then delivers one ``kg_probe_rsp_t`` per channel in channel order.
A probe names one channel and a tick, and returns the same copy for that
channel alone. A probe whose tick has already passed is taken at the next
processed tick, and the response carries the tick actually used. Both carry
the slot's band and tap set for that sample, so a copy taken at an epoch
boundary where a tap-set command applies shows the new set.

Window verdicts
---------------

kg_lock gives kg_meas one ``kg_verdict_t`` per judged window, with
``verdict_valid`` and no backpressure. kg_meas decides the validity of each
record from them (see the kg_meas section, Validity).

======= ======================================================================
Field   Meaning
======= ======================================================================
chan    channel
gen     generation of the window's dumps
tick    end tick of the window
good    the window vouches for phase and code (kg_lock section, Verdicts and
        flags)
slip    the window flags a cycle slip
slew    the window orders a slew (secondary sync or side peak), which applies
        at ``tick`` + 2,048
======= ======================================================================
