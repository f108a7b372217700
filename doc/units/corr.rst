Correlator engines (kg_corr)
============================

``kg_corr`` holds the channel datapath of every channel: ``Cfg.num_engines``
engines of four slots, the command router that feeds their NCOs, the dump
collector, the probe port and the snapshot read-out. The arithmetic it
implements is defined in the Channel datapath, Commands and Snapshots sections
of the interface specification. This section describes how the array is built
and the rules it settles where the specification leaves a choice.

Design
------

Channel *c* is slot *c* mod 4 of engine *c*/4. Each slot has its own NCO
state, its own code slot (``kg_code_slot``), nine complex 24-bit
accumulators plus the first-half prompt, a blank counter, a saturation flag
and one holding register. It also keeps the code fields of its last start or
load, its tap set and the six offsets of that set, so the only configuration
input of the array is ``corr_cfg`` (one ``kg_corr_cfg_t`` per channel), which
is read when a slot copies a set. The four slots of an engine share one datapath. Slot
*s* enters it in the cycle with ``tick_phase`` equal to *s*, so every stage of
the pipeline works on a different slot in each cycle and no slot waits for
another.

The NCO arithmetic is shared the same way. One ``kg_nco`` per engine holds the
per-slot registers (pending commands, generation, code fields, used and
advanced states, noise sequence, and in ``kg_nco_tapset`` the tap-set
registers), and its single datapath decides, applies and advances slot
*s* in the cycles c0 to c4 counted from the slot's own phase. The probe and
snapshot tick compares are shared too, because the used state of only one
slot completes in each cycle.

A sample is captured in the first cycle in which ``sample_valid`` is high
with a new tick stamp, and slot *s* takes the captured sample in its next
cycle with ``tick_phase`` equal to *s*, together with its tick stamp. Every
slot therefore sees every sample exactly once, 1 to 4 cycles after it
appears, whether ``sample_valid`` is high for one cycle of the tick or for all
four, and in whatever phase it appears. A slot does nothing in a tick without
a sample.

Slot pipeline
~~~~~~~~~~~~~

We count cycles from c0, the cycle in which the slot takes sample *n*. The NCO loop
(apply commands, then advance) closes in four cycles, exactly one tick.

===== ==================================================================
Cycle Work
===== ==================================================================
c0    The pending registers are compared with the sample tick *n* and the
      winners chosen. Consumed pending registers are freed.
c1    Apply, low halves: a load replaces the state, a rate replaces the
      rates, the carrier slew is added to the low 32 bits of the carrier
      phase and the code slew to the code fraction (34-bit signed sum). A
      load installs its code fields. The tap-set decision is made (see
      below).
c2    Apply, high halves: carrier cycle count, chip index and epoch
      crossings of a code slew. The state used for sample *n* is complete
      except for the secondary index. A slot that changed its set in c1
      copies the set's offsets from ``corr_cfg``.
c3    The code slot gets its step, step back or load. The secondary
      index of a sample with a slew is reduced modulo the secondary
      length. Advance,
      low halves: carrier phase plus rate and code fraction plus rate, with
      their carries. The datapath mixes sample *n* with the carrier of the
      used state and forms the tap positions from the top six fraction bits
      and the slot's offset registers.
c4    Advance, high halves: cycle count, chip index, epoch end, secondary
      index and period count. Probe and snapshot copies are taken from the
      complete used state.
c7    The code slot window (chips K-1, K and K+1 of both codes and the
      secondary chip) is read and the nine replica signs are formed.
c8    Saturating accumulation. At an epoch end the sums move to the
      holding register and the accumulators restart.
===== ==================================================================

The 64-bit carrier adds are split into two 32-bit halves in both the apply and
the advance, and the 24-bit accumulation has a stage of its own after the
replica stage.

Code slot timing
~~~~~~~~~~~~~~~~

The step, step back or load for sample *n* reaches the code slot in c3, and
the window is read in c7, four cycles later, which is the interface's window
guarantee. The secondary index input is the used state's index, which changes
at the end of c3, so the slot has it for the same four cycles. The chip moves
from sample *n*-1 to *n* are given as they happened: a carry of the last
advance or a code slew forward gives a step, and a code slew back gives a step
back. A carry followed by a slew back gives both in the same cycle, which the
code slot takes as the step first. This matters only when the carry ended an
epoch from a chip beyond the code (see Edge rules), because the step then goes
to chip 0 and the step back to *L* - 1. A load pulses ``load`` instead of a
step.

A load or start pulses ``prep_valid`` three cycles after it lands in its
pending register (in the slot's c2), with the secondary index of its NCO state
and its chip index *K* split into ``prep_chip``, *K* mod *L*, and
``prep_over``, the number of whole code lengths above it. We reduce *K* with
compare-and-subtract steps, 4\ *L* and 2\ *L* in the first cycle and *L* in
the second, because a 14-bit chip index is below 5\ *L* for E1 and below
2\ *L* for E5a. The load is taken only once the code slot reports
``prep_done`` after that ``prep_valid``, so an active slot always has a
prepared window. A preparation never waits for the running position of its
slot, wherever that lies and whatever its code rate.

Commands
--------

The router merges the five command inputs (loop, lock, handover, acquisition,
host) round robin into one bus register. The turn moves to the source after
the one last served. The bus holds a command until its slot lands it, then
takes the next. Each slot lands rate, slew, stop and tap-set commands in the
two cycles of the tick in which it does not read its pending registers (c2
and c3), and loads and starts in c3 only, so their ``prep_valid``, three
cycles later, never meets a code-slot load. A load or start also stores ``cmd.code`` with its NCO state,
and the code slot takes that copy with ``prep_valid`` for the preparation.

The turn is decided among the sources that were already waiting in the
previous cycle, so ``*_cmd_ready`` never depends on a ``*_cmd_valid`` of the
same cycle, and a command is accepted in the cycle after its valid is first
seen at the earliest. A command accepted on a source input in cycle *t* is in
the bus register in cycle *t* + 1 and in its pending register from cycle
*t* + 2 to *t* + 4 (*t* + 5 for a load), when nothing is queued ahead of it.

Meeting rules
~~~~~~~~~~~~~

A pending command applies at sample *n* when its apply tick is at or before
*n* (modulo 2^32, ``kg_tick_reached``). It is therefore applied exactly at its
tick when it is in the pending register by c0 of that tick. Otherwise it
applies at the next processed sample and counts one late-command event.

Rates, slews and stops are taken or dropped at the first processed sample
that reaches their tick. Two kinds can stay pending after that sample: a load
or start whose preparation is not done, and a tap-set command waiting for its
epoch boundary. Each keeps the fact that its tick was reached until it is
taken, replaced or cleared, so it stays due however far the sample tick moves
on. For example, a start with an apply tick of ``time_now`` + 2^31 + 40 lies
in the past. It is due at its first sample, waits for its seek, and applies at
the first sample after ``prep_done`` with one late-command event, although the
sample tick by then reads its apply tick as ahead.

================================= ============================================
Case                              Result
================================= ============================================
stop due                          The slot becomes inactive from this sample
                                  on. All four pending registers are cleared,
                                  including commands for later ticks. A stop is
                                  unconditional. A stop of an active slot
                                  increments the generation, as the interface
                                  specification requires. The partial epoch is
                                  not dumped.
load or start due                 Taken when its preparation is done. The
                                  state becomes the command's NCO state, the
                                  generation increments, the next dump is
                                  tagged first, the accumulators clear and the
                                  noise sequence reloads. A rate or slew due
                                  at the same sample is discarded without an
                                  event.
load due before its preparation   Stays pending and due, and applies at the
is done                           first sample after ``prep_done``, counted
                                  late.
rate and slew due together        Both apply, as specified.
command with a stale generation,  Dropped with one stale-drop event. A start
or rate, slew or load to an       or stop is never stale. The check is made
inactive slot                     when the command lands (so a stale command
                                  never replaces a pending one) and again at
                                  its tick (so a rate that was pending across
                                  a load is dropped at its tick).
command to a channel beyond the   Dropped with one stale-drop event, by the
configuration, or an unknown      router for a channel beyond the
operation                         configuration and by the slot for an
                                  unknown operation.
new command of a kind already     Replaces the pending one.
pending
================================= ============================================

Tap sets
~~~~~~~~

A tap-set command waits in ``kg_nco_tapset``, which holds one register per
slot (apply tick, generation, target set and a fresh flag) beside the four
NCO pending registers. It is decided in c1, after the load and stop
decisions of c0, from three facts about the sample: the command is armed,
the slot's previous sample ended an epoch in its advance (``epoch_end``),
and the sample tick has reached the apply tick at this c1 or at an earlier
one since the command landed. A load or stop decided for
the same sample wins and clears the register. The register is never compared
in c0, so a set change cannot delay a rate or a slew, and those apply in the
same sample as usual.

The fresh flag marks a command that has not been through a c1 yet. At its
first c1 the command counts a late-command event if that sample's tick is
past its apply tick, which is the same as arriving late, and the flag clears.
A decision in c1 sets the slot's ``tap_set`` and pulses the copy, so in c2
the engine loads the six offset registers from ``taps_std`` or ``taps_mp`` of
``corr_cfg``, and the tap positions of c3 already use them. A load pulses the
copy of ``taps_std`` the same way. The band and tap set of each sample travel
with it down the pipeline, so the dump formed in c8 of an epoch's last sample
carries that epoch's values even when the next sample has already switched.

Slews
~~~~~

A slew is applied in the order of the specification's sentence. The carrier
slew is added to the 64-bit carrier phase. The code slew is added to the code
position, and a crossing of the epoch boundary moves the secondary index one
step forward or back (modulo the pilot secondary length) with the period count
following the index's own wrap. The secondary slew is then added to the index
modulo the secondary length, without changing the period count. For example,
with a length of 25, index 24, a forward epoch crossing and a secondary slew
of +1, the index goes 24 to 0 with the period count incremented, then to 1.

Only a sample with a slew reduces the index, and it does so even when the
slew's ``sec_slew`` is zero. With *S* the index after the epoch crossing plus
``sec_slew``, the new index is the one value of *S* + *k* times the secondary
length, *k* from -3 to 3, that lies from 0 to the length less one. There is
none only when *S* is below -3 lengths or at or above 4 lengths, and the index
then stays as it was after the crossing. An index inside the code and a slew
below three lengths in magnitude are always reduced, which covers every slew
for lengths of 22 and more. With a length of zero the secondary slew is
ignored.

One tick can move the chip index by at most one chip forward, so a code slew
plus the code rate must not exceed 2^32 (one chip). A code slew is a signed
32-bit value, below half a chip, so every code rate up to half a chip per tick
(12 Mchip/s) meets this. The assertion ``a_single_chip`` fires on a
violation.

Edge rules
~~~~~~~~~~

* Tap offsets beyond 64 sixty-fourths of a chip either way are clamped to 64
  when the tap position is formed, not when they are copied.
* A loaded chip index *K* at or above *L* - 1 ends the epoch at its next
  carry, from the advance or from a code slew forward, and the chip index
  becomes 0. Until then the state keeps *K* (probes and snapshots show it), a
  code slew back lowers it by one, and the replica is that of chip *K* mod
  *L*, so the taps read chips (*K* - 1) mod *L*, *K* mod *L* and (*K* + 1)
  mod *L* of the window. The half prompt compares *K* itself with *L*/2, so
  these samples never count in the first half. For example, an E5a start at
  chip 10,806 correlates with chip 576 and its neighbours until the first
  carry, which ends the epoch at chip 0.
* A loaded secondary index *j* at or above the secondary length stays until
  the epoch ends, unless a slew reduces it (see Slews). The dumps of that
  epoch carry *j* and the secondary chip at *j*, bit *j* mod 32 of word *j*/32
  of the code slot's pilot secondary words, and at the epoch end the index
  returns to 0 with the period count incremented. The epoch end may come from
  the advance or from a code slew forward, and the rule holds up to index 127,
  the top of the 7-bit field, so the increment is formed one bit wider than
  the index. A code slew back across the start of the epoch lowers it by one.
  For example, with a length of 25 and index 52 loaded, the first dump
  carries the chip of index 52 and the next ones those of 0, 1 and 2, and an
  E5a channel loaded with length 100, index 127 and period count 9 goes to
  index 0 and period count 10 at its first epoch end.
* The blank count saturates at 2^17 - 1.
* The half prompt saturates like the other sums, and its clamp also sets the
  dump's saturation flag.
* An inactive slot keeps its state. It still forms the used state every
  sample, so probes and snapshots of an inactive channel complete, with
  ``active`` low.
* After reset every generation is 0, so the first start gives generation 1.

Dumps and prompts
-----------------

The dump of an epoch that ends after sample *n* carries the tick *n* + 1, the
generation and first tag of sample *n*, the secondary index of sample *n*
(before the increment) and the secondary chip read with the window of sample
*n*, the rates of the used state of sample *n*, the band and tap set with which
sample *n* was correlated, the blank count and saturation flag of the
epoch, the nine sums and the half prompt.

The collector picks a full holding register in every cycle in which its FIFO
(six entries) has room, round robin from the channel after the last one
picked. It reads the register out in the next cycle, pushes it into the FIFO
and sends the prompt record in the cycle after that. The prompt port has no
backpressure.

The read-out is an AND-OR tree over the 64 holding registers, selected by
the registered one-hot pick. A single select flop for each channel would
drive every bit of the dump, so the select is copied once per 64-bit slice of
the dump and each copy carries a keep attribute, which stops synthesis from
merging the copies again. No select flop then drives more than 64 loads.
The snapshot read-out works the same way, with a one-hot bit that walks from
channel 0 to the last channel, copied per 64-bit slice of the snapshot.
Outside a read-out both selects are zero, so ``snap_nco`` reads zero while
``snap_nco_valid`` is low.

A holding register that is written while still full loses its old dump,
counts an overrun and fires ``a_no_overrun``. When the write falls in the
cycle in which the collector picks that register, the newer dump is the one
delivered.

Latencies
---------

================================== =========================================
Path                               Latency
================================== =========================================
source input to pending register   3 to 5 cycles from the first cycle of
                                   valid, 3 to 6 for a load, when the bus
                                   is free
last sample of an epoch to         14 cycles from the slot's c0 of that
``dump_valid``                     sample, with an empty collector
last sample of an epoch to         12 cycles
``prompt_valid``
probe                              copied in c4 of the first sample at or
                                   after the probe tick that is formed after
                                   the probe is accepted, ``probe_rsp_valid``
                                   in c6 of that sample
snapshot                           every slot copies in c4 of the first
                                   sample at or after ``snap_tick``. The read-out
                                   begins three cycles after the last copy
                                   and gives one channel per cycle in channel
                                   order
================================== =========================================

The dump and prompt latencies were measured by ``make test-corr_unit``.

Only one probe is outstanding (``probe_req_ready`` is low until the response).
A probe of a channel beyond the configuration is answered at once with a
zero, inactive state. A new ``snap_req`` must not arrive before the read-out
of the previous one has finished, which ``a_snap_spacing`` checks.

Reset
-----

``rst_n`` clears every control register of the array: all channels become
inactive with generation 0, the pending registers, holding registers and
collector are empty, and the probe port is idle. The NCO states, accumulators
and snapshot copies are data and keep their contents, which no channel uses
before a start loads it. No command, probe or snapshot request is taken while
the reset is asserted or in the first cycle after its release.

Events
------

Late commands, stale drops, overruns and saturated dumps of all engines are
added into one backlog counter per event, and each counter gives one pulse on
``events`` per cycle until it is empty. Every occurrence is therefore counted
once, at most a few cycles late.

Assertions
----------

=================== ========================================================
Assertion           Checks
=================== ========================================================
a_conservation      every dump written to a holding register is delivered,
                    overwritten or still in the collector (none lost or
                    duplicated, so exactly one dump per epoch)
a_no_overrun        no holding register is written while full
a_src_stable,       command sources and the bus hold their command until it
a_bus_stable        is taken
a_window_ok         the code window is valid for every active sample
a_one_move,         a load never comes with a step or step back, and every
a_move_in_c3        move is in c3
a_prep_in_code,     the prepared chip is below *L*, and ``prep_valid`` never
a_prep_not_c3       falls in the slot's c3
a_single_chip       no tick moves the chip index by two
a_sample_taken      every slot has taken a sample before the next one is
                    captured
a_one_set_epoch     every sample of an epoch is correlated with the tap set
                    of its first sample
a_tapset_cleared    a load or stop leaves no tap-set command armed
a_tapset_gen        an armed tap-set command carries the slot's generation
=================== ========================================================

Verilator evaluates concurrent assertions with combinational nets as they are
after the clock edge. With a testbench that held its command valid from a
falling edge until the rising edge that took it, a plain ``|=>`` check on
``src_ready`` failed on a command that was taken correctly, so the handshake and
conservation checks compare registered copies instead.

Test
----

``corr_unit`` (``dv/tb/corr``) runs the reduced configuration with the
project's code memory. It starts one E1 channel and one E5a channel on
constant-rate test signals generated in the testbench, at rates faster than
the real chip rates to keep the run short. It checks:

* dump count, dump ticks and spacing against the true code phase, the
  secondary index and chip, the blank count of a ten-sample blanking burst
  and the first tag;
* the sums of three epochs per channel against a reference correlator in the
  testbench written from the specification's arithmetic, and the prompt's
  power against every tap but NE and NL in the standard set;
* a probe and a snapshot of the E1 channel against its true NCO state;
* a rate update applied exactly at its tick, a late rate, two stale drops, a
  load that wins over a rate of its tick, a rate and slew of one tick, and a
  stop that wins over a rate and clears a later slew;
* on the E1 channel, a tap-set command to the multipath set that takes the
  first epoch boundary at or after its tick (the dumps before it carry the
  standard set, and the first multipath epoch's nine sums match the reference
  with the ``taps_mp`` offsets), a stale one that is dropped, and a late one
  back to the standard set that is counted and takes the next boundary;
* six slews on a third channel parked at rate zero next to the epoch
  boundary, with forward and backward crossings, secondary wraps in both
  directions with their period counts, a carrier borrow and a secondary slew
  of -63;
* a load that lands 20 ticks after its apply tick. It must count exactly one
  late-command event and no stale drop, increment the generation, and leave a
  state that is the load's own advanced by a whole number of ticks, fewer
  than have passed since the apply tick.

It also reports the dump and prompt latencies it measures. One run takes about
40 seconds, most of it the Verilator build.
