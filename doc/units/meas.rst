Measurements (kg_meas)
======================

``kg_meas`` keeps receiver time, stamps the PPS input and runs the 10 ms
epoch grid. At every epoch it takes a snapshot of all channels: the engines
copy each slot's NCO state as used for the epoch's sample, and ``kg_meas``
copies the lock flags in the same tick. The snapshot is held until every
tracking window that can still change its validity has closed, and then it
leaves as one epoch header and one record per active channel on the ``rec``
port. ``kg_host`` writes these records into the measurement ring.

The time base ``kg_timebase`` is placed inside ``kg_meas`` and is described
with the front end.

Ports
-----

================== ===== ======================================================
Port               Dir   Meaning
================== ===== ======================================================
``e1_valid``       in    E1 sample strobe, starts the time base
``pps``            in    PPS, asynchronous
``param[0..3]``    in    measurement parameter words (``MEAS_PARAM``)
``tick_phase``     out   cycle of the tick, 0 to 3
``tick_run``       out   time base running
``time_now``       out   64-bit tick count
``snap_req``       out   one-cycle snapshot request
``snap_tick``      out   sample tick of the requested snapshot
``snap_nco``       in    one ``kg_probe_rsp_t`` per channel, with
                         ``snap_nco_valid``
``chan_cfg``       in    not used by this unit
``lock_flags``     in    live per-channel flags from ``kg_lock``
``verdict``        in    window verdicts from ``kg_lock`` (chan, gen, end
                         tick, good, slip, slew), with ``verdict_valid`` and
                         no backpressure
``rec``            out   ``kg_meas_rec_t`` with ``rec_valid`` and ``rec_ready``
``pps_stamp``      out   tick count of the last PPS edge
``pps_phase``      out   cycle phase of the last PPS edge
``events``         out   one-cycle pulses: epoch, pps, snap_overflow,
                         record_drop
================== ===== ======================================================

Parameter words
---------------

======== ====== ===================================================================
Word     Bits   Meaning
======== ====== ===================================================================
0        0      ``GRID_EN``. The grid runs while set.
0        1      ``PPS_ALIGN``. A rising edge arms alignment to the next PPS.
1        23:0   ``OFFSET`` in ticks, see below. Write it before setting
                ``GRID_EN`` or ``PPS_ALIGN``.
2        4:0    ``HOLD``, the longest an epoch is held, in epochs. 0 and values
                above 22 mean 22.
3        —      reserved
======== ====== ===================================================================

Bits not listed are reserved.

PPS
---

``pps`` passes through ``kg_sync``. If the pin is first sampled high at clock
edge *k*, the edge is seen in the cycle after edge *k* + 1, and ``pps_stamp``
and ``pps_phase`` take ``time_now`` and ``tick_phase`` of that cycle. The
stamp is therefore two cycles after the sampling edge, a fixed offset that
software can remove. Edges before the time base runs are ignored. Edges may
come at any spacing. Each is stamped and counted, and an armed alignment
takes the first.

Epoch grid
----------

The grid starts at the first tick boundary (phase 0) at which ``GRID_EN`` is
set, at tick *T*. Its first epoch is at *T* + ``OFFSET`` if ``OFFSET`` is at
least 64, and at *T* + ``OFFSET`` + 240,000 otherwise. Later epochs follow
every 240,000 ticks. Clearing ``GRID_EN`` stops new requests, and the epochs
already requested complete.

With ``PPS_ALIGN`` armed, the next PPS edge restarts the grid with *T* equal
to the stamp's tick, and alignment disarms. For example, with ``OFFSET`` 1,000
and a PPS stamped at tick 5,000,123, the next epoch is at tick 5,001,123 and
epochs follow every 10 ms from there. The first epoch after reset is number
0, and the epoch number counts on across restarts.

For an epoch at tick *s*, ``snap_req`` is high in phase 1 of tick *s* - 8 with
``snap_tick`` = *s*. In phase 0 of tick *s* the unit allocates a snapshot slot
and copies ``lock_flags`` of every channel. The engines then return one
``snap_nco`` per channel, each carrying tick *s*, which are written to the
snapshot RAM as they arrive. A response while no snapshot is open is dropped
and pulses ``events.record_drop``.

The smallest ``OFFSET`` keeps every request behind the read-out of the
snapshot before it, which kg_corr requires. A restart can fall in the very
tick of a request: a PPS edge stamped in tick *s* - 8, or ``GRID_EN`` cleared
and set again so that the grid starts in tick *s* - 7. The engines copy
sample *s* in tick *s* + 22 (the 20 ticks of the front end, the capture and
the NCO stages) and give one channel per cycle from phase 3 of that tick, so
with 64 channels the last response arrives in phase 2 of tick *s* + 38. A
restart at *s* - 8 with an offset *K* places the next request in phase 1 of
tick *s* + *K* - 16, which is behind the read-out for *K* of 55 or more. The
limit of 64 leaves nine ticks for changes of the engines' latency and holds
for every configuration, since none has more than 64 channels. For example,
with ``OFFSET`` 64 and a PPS stamped in the tick of the request for an epoch
at 1,000,000, that epoch is delivered and the next one follows at
1,000,056. The assertion ``a_request_after_readout`` checks that no request
is issued while the previous snapshot is still being captured.

Validity
--------

A slip or a phase error in a T_I window is known only when the window closes,
up to 100 ms after the snapshots inside it. A phase jump late in a window may
also show only in the following window's verdict. So the record of channel
*c* at snapshot *s_k* is valid only when all of these hold:

* its own flags at the snapshot: state track, phase lock, secondary sync, no
  coast seen and no saturation seen,
* it is not the first record after a coast (flag 6, possible slip),
* every verdict of channel *c* is good and without slip for the windows that
  end after the previous snapshot *s_(k-1)*, up to and including the first
  window that ends at or after *s_k*, and for the one window after that,
* no window of channel *c* that orders a slew (``verdict.slew``) ends at a
  tick *D* with *D* < *s_k* < *D* + 2,048.

For the first epoch after reset every earlier window counts. The previous
snapshot is the previous epoch of the grid, whether or not it was dropped.

The last rule covers the slews of kg_lock (the secondary index and half a
cycle of carrier at secondary sync, half a chip at a side peak), which apply
at *D* + 2,048. A snapshot in between carries the state from before the
slew, and snapshots can be closer than 2,048 ticks after a restart of the
grid, so the ordering window's own verdict, which is never good, does not
reach every such snapshot. The engines copy the state after the commands of
the snapshot's tick, so a snapshot at exactly *D* + 2,048 carries the slewed
state and this rule leaves it alone. For example, with a slew window ending
at 5,000,000 and snapshots at 5,000,305, 5,000,709 and 5,002,048, the first
two records are invalid and the third is judged by the other rules.

Snapshots at or before *D* need nothing more. A sync slew is ordered from
pull-in or secondary sync, whose snapshots fail their own flags. A
side-peak slew ends a run of ``side_windows`` windows with a side tap, and
every window of that run from the second on is not good, as is the last one
that orders the slew, so every snapshot after the start of the run's first
window is invalid already. A snapshot
from before the run may still sit on the side peak if the side tap went
unseen, which no verdict can show.

A good verdict already says that the window leaves no doubt about its phase
(see the kg_lock section, Verdicts and flags), so a window SNR too low to
vouch for the phase, a large phase excursion or step, a deep loss of prompt
power or a turn of the short phasor reaches the record through this rule,
and kg_meas needs no test of its own for them.

Example: a channel at T_I = 100 ms has windows ending at ticks 0.8 M, 3.2 M
and 5.6 M. The snapshot at 1.0 M (previous one at 0.76 M) depends on the
windows ending at 0.8 M, 3.2 M and 5.6 M. A slip at 4.0 M fails the window
ending at 5.6 M, and with it every snapshot after 0.8 M up to and including
the first one after 5.6 M.

``kg_meas_valid`` keeps three bits per channel and held epoch: good, star
(the first window ending at or after the snapshot has closed) and done (the
window after it has closed too). A verdict of channel *c* ending at tick *e*
updates every held epoch of *c* that is not done and whose previous snapshot
is before *e*: a bad verdict clears good, and then done is set if star was
set, or star is set if *e* reaches the epoch's own snapshot. Verdicts that
arrive between two snapshots are gathered per channel and enter the next
epoch when it is allocated. A verdict is taken in the cycle after it arrives
and every cycle can carry one.

A verdict with ``slew`` also clears good of every held epoch of *c* whose
snapshot is after *e*, one cycle after it is taken because the tick compares
are on the unit's longest path, and sets a mark for *c* that clears good of
every epoch allocated while it is set. The mark keeps the low 11 bits of the apply
tick *e* + 2,048 and ends in the tick before it. Verdicts leave kg_lock
well before the apply tick (see the kg_lock section, Apply tick), and
``a_slew_verdict_early`` checks that a slew's verdict arrives before it, so
the two parts together cover every snapshot between *e* and the apply tick.

The generation of a verdict is not compared. A verdict of an older run can
only make a record invalid.

When a channel's snapshot shows it inactive, or with a generation different
from its previous snapshot, its windows for older epochs will never close, so
those epochs are marked done and invalid for that channel. An inactive
channel has no record, and its column is done at once.

Release and records
-------------------

Epochs leave in order. The oldest held epoch is released when every channel is
done with it and its snapshot responses are all in, or once ``HOLD`` later
epochs of the grid have been allocated. A record released by ``HOLD`` with
windows still open is marked invalid and unresolved (flag 7). At T_I = 100 ms
an epoch can wait up to about 21 epochs for its windows, which the default
``HOLD`` of 22 covers when verdicts arrive within an epoch of their window's
end.

A release puts the epoch header on ``rec`` two cycles later. The unit then
reads the snapshot RAM channel by channel, one read every three cycles at most,
and offers a record for each channel that was active. ``rec`` and ``rec_valid``
hold until ``rec_ready``. The header of the released slot is read through one
copy of its slot number per 16 header bits, and the validity bits through one
copy per eight channels, because a single register selecting the header and
validity of every held slot would drive about a thousand loads. The record formats are given byte by byte in the
register map (DMA records). The unit leaves ``seq`` zero for the ring writer.
Byte 63 of a channel record, ``tap_set`` (bits 63:56 of the last beat),
carries in bit 0 the tap set of the channel's slot at the snapshot
(``snap_nco.tap_set``, 1 for the multipath set). Its other bits and bytes 56
to 62 are zero. Together
with the record's validity it tells the host which code discriminator the
measurement was taken with, since the two sets can settle a few metres apart
under multipath. The epoch header leaves the byte zero.

Snapshot RAM
------------

The RAM has ``Cfg.snap_epochs`` × channels entries of 251 bits, 24 × 64 in
the shipped configuration, addressed by {slot, channel}. It is built from
``kg_ram_sp`` banks of at most 512 words by four 64-bit lanes, so the shipped
RAM is twelve 512 × 64 macros (``kg_meas_snap``). A macro's output takes
6.4 ns of the period at the slow corner, so every bank has its output register
(``OutReg``), and the bank multiplexer and the record follow it in the next
cycle, two cycles after the read. A
free-slot mask and an order list of the held slots keep the epochs in order.
The unit's RAM port serves snapshot writes first, and a record read waits for
a cycle without one.

If the host side stalls ``rec_ready`` long enough that all 24 slots are held
when an epoch arrives, the oldest epoch that is not being sent is dropped, the
new epoch takes its slot and ``events.snap_overflow`` pulses. An epoch already
being sent always completes. The next header reports the number of dropped
epochs in its ``gen`` field, and its epoch number shows the gap.

Reset
-----

Reset clears the time base, the grid, the PPS stamp, every held epoch and
the validity state. ``rec_valid`` and ``snap_req`` are low in reset and in the
first cycle after it. The RAM keeps its contents, which are never read before
they are written again.

Verification
------------

``make test-meas_unit`` runs ``dv/tb/host/tb_meas.sv`` in three builds. The
first two run the grid at 2,400 ticks per epoch (parameter ``EpochTicks``) so
that about 60 epochs fit in a short run, with windows, delays and offsets
scaled to match, once with 8 channels and one RAM bank and once with 64
channels and three banks. The slew delay and the smallest offset are not
scaled. The engine model answers with the engines' timing above and fails a
request that arrives before the previous read-out has finished. The
reference for validity is written from the rule above, not from the design.
The scenario has channels at T_I of 4, 10, 20 and 100 ms with verdicts
arriving 21 to 126 ticks after their windows, a slip late in a 100 ms
window, a bad 20 ms window, one epoch in pull-in, one coast and the
possible-slip flag after it, an inactive channel, a stalled host that
overflows the snapshot RAM (dropped epochs counted against the headers), the
first epoch after enabling, and alignment to a PPS. Every record field is
compared with the engine model's state for its tick and the flags of its
epoch, and every header must announce one record per active channel.

A second part restarts the grid seven times at ``OFFSET`` 64, by PPS in the
tick of the previous request and by ``GRID_EN`` in the tick after it, so
that snapshots fall 4, 60, 117, 305, 709, 1,113 and 2,048 ticks after the
end *D* of windows of channels 1, 7 and 3 that order slews and end at *D*,
*D* + 1 and *D* + 20. Channel 7's verdict arrives after two of these
snapshots are held, and the snapshot at *D* + 2,048 is at channel 1's apply
tick and must be valid. Then offsets of 63 and 30, each in the tick of a
request, must start the grid one period later. The third build runs the
shipped 240,000-tick grid for two epochs and checks their spacing and the
PPS stamp.
