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
c3    The code slot gets its step, step back or load. The secondary slew
      is reduced modulo the secondary length. Advance,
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
at the end of c3, so the slot has it for the same four cycles. The net chip
move from sample *n*-1 to *n* is the advance carry plus the code slew's move,
and it is given as one step or one step back. A load pulses ``load`` instead
of a step.

A load or start pulses ``prep_valid`` one cycle after it lands in its pending
register, with the chip and secondary index of its NCO state. The load is
taken only once the code slot reports ``prep_done``, so an active slot always
has a prepared window.

Commands
--------

The router merges the five command inputs (loop, lock, handover, acquisition,
host) round robin into one bus register. The turn moves to the source after
the one last served. The bus holds a command until its slot lands it, then
takes the next. Each slot lands rate, slew, stop and tap-set commands in the
two cycles of the tick in which it does not read its pending registers (c2
and c3), and loads and starts in c3 only, so a ``prep_valid`` never meets a
code-slot load. A load or start also stores ``cmd.code`` with its NCO state,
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
load due before its preparation   Stays pending and applies at the first
is done                           sample after ``prep_done``, counted late.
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
and the sample tick has reached the apply tick. A load or stop decided for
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

The secondary slew is reduced exactly when its magnitude is below three
secondary lengths, which covers every slew for lengths of 22 and more. With a
length of zero the secondary slew is ignored.

One tick can move the chip index by at most one chip forward, so a code slew
plus the code rate must not exceed 2^32 (one chip). A code slew is a signed
32-bit value, below half a chip, so every code rate up to half a chip per tick
(12 Mchip/s) meets this. The assertion ``a_single_chip`` fires on a
violation.

Edge rules
~~~~~~~~~~

* Tap offsets beyond 64 sixty-fourths of a chip either way are clamped to 64
  when the tap position is formed, not when they are copied.
* A loaded chip index at or above *L* - 1 ends the epoch at its next carry,
  and a secondary index at or above the secondary length returns to 0 at the
  next epoch end.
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
a_one_move,         at most one step, step back or load per slot per tick,
a_move_in_c3        always in c3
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
