Register map
============

Software sees the block through one AXI4-Lite slave of 32-bit registers and
through two DMA rings in its own memory. The C header ``sw/kg_regs.h`` holds
the same offsets, fields and record layouts as this document.

The block decodes address bits 20:0, so it needs a 2 MB window, and higher
bits are left to the interconnect. Every register is a 32-bit word at an
aligned address. An access to an address that this map does not list, an
unaligned address, a channel number at or above the configuration's channel
count, or a write to the active channel block answers SLVERR and has no
effect.
Writes honour the byte strobes on plain registers. A write to a trigger
register (commit, command issue, handover request, job submit, result pop,
counter clear) acts on any strobe. Reserved bits read as zero.

Reset puts every register at the value in its table. The map is the same in
every configuration. A reduced configuration only has fewer channels.

========== ========================= ==========================================
Offset     Block                     Contents
========== ========================= ==========================================
0x000000   global                    identification, status, interrupt,
                                     parameters, counters, rings
0x001000   channel shadow            eight configuration words and a commit
                                     register per channel
0x002000   channel active            the configuration in force and the
                                     channel's state, read only
0x003000   commands                  NCO start and stop, handover, acquisition
0x040000   code memory window        code RAM, secondary RAM, LFSR taps
0x080000   loop table window         loop coefficient table
0x0C0000   E1 front-end window       histograms and front-end state
0x100000   E5a front-end window      histograms and front-end state
0x140000   acquisition window        noncoherent map and results
========== ========================= ==========================================

Global registers
----------------

=========== =================== ====== ========== ===============================
Offset      Name                Access Reset      Meaning
=========== =================== ====== ========== ===============================
0x000       ``ID``              RO     0x4B474E53 "KGNS"
0x004       ``VERSION``         RO     see text   31:24 major (1), 23:16 minor
                                                  (1), 15:8 engines, 7:0
                                                  channels
0x008       ``CONTROL``         RW     0          bit 0 ``IRQ_EN``, the master
                                                  interrupt enable
0x00C       ``STATUS``          W1C    0          sticky event bits, see below
0x010       ``IRQ_ENABLE``      RW     0          one enable per ``STATUS`` bit
0x014       ``IRQ_PENDING``     RO     0          ``STATUS`` AND ``IRQ_ENABLE``
0x018       ``TIME_LO``         RO     0          receiver time, ticks 31:0.
                                                  Reading it latches
                                                  ``TIME_HI``.
0x01C       ``TIME_HI``         RO     0          ticks 63:32 as latched
0x020       ``PPS_LO``          RO     0          last PPS stamp, ticks 31:0
0x024       ``PPS_HI``          RO     0          last PPS stamp, ticks 63:32
0x028       ``PPS_PHASE``       RO     0          bits 1:0, cycle phase of the
                                                  last PPS stamp
0x030       ``CHAN_ACTIVE_LO``  RO     0          active flags of channels 31:0
0x034       ``CHAN_ACTIVE_HI``  RO     0          active flags of channels 63:32
0x040       ``STATUS_EXT``      W1C    0          sticky extended event bits 7:0
0x044       ``IRQ_ENABLE_EXT``  RW     0          one enable per ``STATUS_EXT`` bit,
                                                  bits 7:0, read back as written
0x048       ``IRQ_PENDING_EXT`` RO     0          ``STATUS_EXT`` AND
                                                  ``IRQ_ENABLE_EXT``
0x100-0x11C ``FE_PARAM_E1``     RW     0          eight E1 front-end words
0x120-0x13C ``FE_PARAM_E5A``    RW     0          eight E5a front-end words
0x140-0x17C ``TRK_PARAM``       RW     0          sixteen tracking words
0x180-0x19C ``ACQ_PARAM``       RW     0          eight acquisition words
0x1A0-0x1AC ``MEAS_PARAM``      RW     0          four measurement words
0x200-0x260 ``EVENT_COUNT``     RO     0          25 event counters, see below
0x280-0x29C ``EXT_COUNT``       RO     0          8 extended event counters
=========== =================== ====== ========== ===============================

Each unit's document gives the fields of its parameter words. A parameter
word stores only those field bits, and the unit receives the word as stored.
The other bits are dropped at the write, so they read as zero. For example,
all ones written to ``MEAS_PARAM`` word 0 read back as 0x3, and to
``TRK_PARAM`` words 8 to 15 as 0. Front-end words 4 to 7 set the band's two
notch filters, whose frequency, status and powers are read in the front-end
window at word addresses 0x40 to 0x5F (byte offsets 0x100 to 0x17C), as the
kg_fe document describes.

The interrupt line is high while ``IRQ_EN`` is set and any bit of
``IRQ_PENDING`` or ``IRQ_PENDING_EXT`` is set. It follows the registers one cycle later. A status
bit is set by its source in any cycle that the source fires, and a write of
one clears it. A set and a clear in the same cycle leave the bit set.

``STATUS`` bits and event counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bits 0 to 24 follow the unit event ports bit for bit. Counter *n* at
``0x200 + 4n`` counts the cycles in which the event of bit *n* fired and
wraps at 2^32. Any write to a counter clears it. An event in the cycle of the
write is not counted. The event ports are
registered on entry, so a bit and its counter change one cycle after the
unit's pulse.

===== ================================ =====================================
Bit   Event                            Source
===== ================================ =====================================
0     blanked sample, E1               ``fe_e1_events.blank``
1     ADC saturation, E1               ``fe_e1_events.adc_sat``
2     extra sample, E1                 ``fe_e1_events.extra``
3     missing sample, E1               ``fe_e1_events.missing``
4-7   the same four for E5a            ``fe_e5a_events``
8     correlator saturation            ``corr_events.sat``
9     holding register overrun         ``corr_events.overrun``
10    stale generation dropped         ``corr_events.stale_drop``
11    late command                     ``corr_events.late_cmd``
12    handover rejected                any response of the handover unit
                                       other than done
13    secondary sync                   ``trk_events.sync``
14    reacquisition                    ``trk_events.reacq``
15    lock lost                        ``trk_events.lock_lost``
16    slip                             ``trk_events.slip``
17    stale transaction dropped        ``trk_events.stale_drop``
18    acquisition load dropped         ``acq_events.load_dropped``
19    acquisition queue full           ``acq_events.queue_full``
20    acquisition job done             ``acq_events.job_done``
21    snapshot response dropped        ``meas_events.record_drop``
22    snapshot epoch dropped           ``meas_events.snap_overflow``
23    PPS edge                         ``meas_events.pps``
24    epoch snapshot                   ``meas_events.epoch``
25    measurement ring notification    coalesced, after a head write
26    prompt ring notification         coalesced, after a head write
27    measurement ring halted          AXI error response
28    prompt ring halted               AXI error response
29    measurement record dropped       ring full, disabled or halted
30    prompt record dropped            ring full, FIFO full, disabled or
                                       halted
31    handover response                any response of the handover unit
===== ================================ =====================================

``STATUS_EXT`` holds the events that did not fit in the first word. It
behaves as ``STATUS`` does, and counter *n* of these bits is at
``0x280 + 4n``.

===== ================================ =====================================
Bit   Event                            Source
===== ================================ =====================================
0     blanking pulse, E1               ``fe_e1_ext_events.blank_pulse``
1     notch event, E1                  ``fe_e1_ext_events.notch``
2     blanking pulse, E5a              ``fe_e5a_ext_events.blank_pulse``
3     notch event, E5a                 ``fe_e5a_ext_events.notch``
4     stale dump dropped in kg_coh     ``u_coh.stale_drop``
5     dump of another tap set inside   ``u_coh.set_mix``
      a window, in kg_coh
6-7   reserved, read as zero
===== ================================ =====================================

Ring registers
--------------

The measurement ring's registers start at 0x400 and the prompt ring's at
0x440, with the same layout.

====== =================== ====== ===== =======================================
Offset Name                Access Reset Meaning
====== =================== ====== ===== =======================================
+0x00  ``RING_CTRL``       RW     0     bit 0 ``ENABLE``. Setting it sets
                                        ``RING_TAIL`` to 0 and starts the ring
                                        at index 0 once the previous run is
                                        drained.
+0x04  ``RING_BASE``       RW     0     byte address of record 0, aligned to
                                        the record size (low bits read back
                                        as written and not used)
+0x08  ``RING_SIZE``       RW     0     bits 15:0, ring size in records, at
                                        least 2
+0x0C  ``RING_HEAD_ADDR``  RW     0     byte address of the head word, aligned
                                        to 8 bytes (low bits read back as
                                        written and not used)
+0x10  ``RING_TAIL``       RW     0     bits 15:0, index of the next record
                                        software will read
+0x14  ``RING_HEAD``       RO     0     bits 15:0, last head index written to
                                        memory
+0x18  ``RING_STATUS``     RO     0     bit 0 halted, bit 1 running, bits 3:2
                                        the error response that halted it,
                                        bit 4 busy (writes or records still
                                        in the ring's pipeline)
+0x1C  ``RING_SEQ``        RW     0     sequence number of the next record. A
                                        full-word write sets it. A write with
                                        fewer byte strobes has no effect.
+0x20  ``RING_DROP_FULL``  RO     0     records dropped because the ring was
                                        full, disabled or halted, and records
                                        discarded from the FIFO after a halt.
                                        A write clears it.
+0x24  ``RING_DROP_FIFO``  RO     0     prompt records dropped on arrival
                                        because the record FIFO or its input
                                        buffer was full. A write clears it.
+0x28  ``RING_COAL_COUNT`` RW     1     bits 15:0, records per notification,
                                        0 acts as 1
+0x2C  ``RING_COAL_TIME``  RW     0     cycles from the first unreported record
                                        to a notification, 0 for no timeout
====== =================== ====== ===== =======================================

The ring holds ``RING_SIZE`` records, of which at most ``RING_SIZE`` - 1 are
in use, so the ring is empty when head equals tail. To start a ring, software
clears ``ENABLE``, waits until ``RING_STATUS`` bit 4 (busy) is clear, programs
base, size, head address and the coalescing registers, sets the head word in
memory to zero and sets ``ENABLE``. From then on it reads records from
``RING_TAIL`` up to the head word in memory and writes the new tail back. The
tail must only move forward. The head word is one 64-bit write whose bits 15:0
hold the head index and whose other bits are zero. The ring's first write
after a start is a head word of 0.

Channel configuration
---------------------

Channel *c* has 64 bytes at ``0x1000 + 0x40·c`` in the shadow block and at
``0x2000 + 0x40·c`` in the active block.

====== ============ ======================= ======================================
Offset Shadow       Active                  Contents
====== ============ ======================= ======================================
+0x00  RW           RO                      word 0: bit 0 band (1 for E5a), 12:8
                                            code slot, 18:16 LFSR tap set, 29:24
                                            E1 partner channel
+0x04  RW           RO                      word 1: 13:0 pilot seed A, 29:16
                                            pilot seed B
+0x08  RW           RO                      word 2: 13:0 data seed A, 29:16 data
                                            seed B
+0x0C  RW           RO                      word 3: standard tap set, 7:0 VE,
                                            15:8 E, 23:16 L, 31:24 VL
                                            (offsets, see below)
+0x10  RW           RO                      word 4: 6:0 pilot secondary length,
                                            14:8 data secondary length, 31:16
                                            inter-band offset (signed E5a chips)
+0x14  RW           RO                      word 5: 2:0 T_I target step, 15:8
                                            coast limit (10 ms units), 16
                                            third-order PLL, 17 second-order DLL,
                                            28:24 sync error limit
+0x18  RW           RO                      word 6: multipath tap set, 7:0 E,
                                            15:8 NE, 23:16 NL, 31:24 L
+0x1C  RW           RO                      word 7: 1:0 DLL mode (0 standard,
                                            1 narrow, 2 double-delta, 3 runs
                                            as 0 and reads as 0 in the active
                                            block), 15:8 windows
                                            before the multipath set, 31:16
                                            DLL gain (unsigned 4.12)
+0x20  (SLVERR)     RO                      state: 2:0 channel state (0 idle, 1
                                            pull-in, 2 secondary sync, 3 track,
                                            4 coast, 5 reacquisition), 3 synced,
                                            4 phase lock, 5 coast seen, 6
                                            saturation seen, 10:8 T_I step, 15
                                            active, 23:16 generation
+0x24  (SLVERR)     RO                      31:16 slip count, 15:0 C/N0 in 2^-8
                                            dB-Hz
+0x3C  W (commit)   (SLVERR)                any write applies the eight shadow
                                            words, reads as zero
====== ============ ======================= ======================================

A shadow word that has not been written since reset reads as zero and
commits as zero. A commit copies all eight words into the channel's active
configuration. For a channel that is not active the copy is made about eleven
cycles after the write is accepted. For an active channel it is made at the
channel's next T_I boundary, three cycles after kg_lock's verdict of its next
window. The write response follows the read of the six words and does not
wait for the boundary. While one active channel's commit waits, a commit to
another channel holds its write response until the first has been applied.
Other offsets in the block answer SLVERR.

Tap offsets are signed counts of sixty-fourths of a chip, from -64 to +64,
and a negative offset is early (its replica leads the prompt). Software
must keep every offset within one chip, and spacings are multiples of 1/32
chip. The reset value of every word is zero, so software writes the offsets
before the first start. The usual standard set is VE -32, E -16, L +16 and
VL +32 on E1, and VE -64, E -32, L +32, VL +64 on E5a. A narrow correlator
of 3/32 chip puts NE at -3 and NL at +3, and double-delta at 3/32 and 3/16
chip adds E at -6 and L at +6. The NE and NL offsets of word 6 serve both
sets, and VE and VL of word 3 serve both sets too. The DLL gain scales the
normalized multipath discriminator to chips, and the kg_disc document gives
its value for each mode and band.

A commit to an active channel lands at its next T_I boundary as above. The
offsets of the running slot then change only at a later window boundary,
because kg_lock sends the new offsets to the engine as a tap-set command
after the channel's next verdict (see the kg_lock document). A commit that
changes neither set's offsets nor the DLL mode sends nothing.

The code fields (band, code slot, LFSR tap set, the four seeds and the two
secondary lengths) choose the code a slot correlates with. A commit changes
them in the active configuration, but a running slot keeps the code it was
started or loaded with until its next start or load. Each start, acquisition
job and handover request takes a copy of the code fields when it is issued,
and its load installs that copy:

* ``CMD_ISSUE``: the channel's active code fields at the write.
* ``ACQ_SUBMIT``: the code slot of ``ACQ_JOB0`` and the other code fields of
  the channel named in ``ACQ_JOB0``, active at the write.
* ``HO_REQ``: the target's active code fields at the write.
* A request that kg_lock raises for a channel in reacquisition: the channel's
  active code fields when the request is raised. A request that waits for
  its turn keeps them.

For example, a channel in reacquisition on code slot 3 whose host commits
code slot 7 during the search is loaded with slot 3 at the phase and Doppler
that slot 3 was found at, and it changes to slot 7 only at its next start.

Commands, handover and acquisition
----------------------------------

====== =================== ====== ===== =======================================
Offset Name                Access Reset Meaning
====== =================== ====== ===== =======================================
0x3000 ``CMD_CARR_CYCLES`` RW     0     start state: carrier cycle count
0x3004 ``CMD_CARR_PHASE``  RW     0     carrier phase, 2^-32 cycle
0x3008 ``CMD_CARR_RATE``   RW     0     carrier rate, 2^-32 cycle per tick
0x300C ``CMD_CODE_FRAC``   RW     0     code fraction, 2^-32 chip
0x3010 ``CMD_CODE_RATE``   RW     0     code rate, 2^-32 chip per tick
0x3014 ``CMD_CODE_POS``    RW     0     13:0 chip, 22:16 secondary index
0x3018 ``CMD_CODE_PERIOD`` RW     0     15:0 secondary period count
0x301C ``CMD_APPLY_TICK``  RW     0     apply tick of a timed command
0x3020 ``CMD_ISSUE``       W      —     5:0 channel, bit 8 stop (0 start),
                                        bit 9 timed. Reads as zero.
0x3024 ``CMD_LAST_TICK``   RO     0     apply tick of the last issued command
0x3040 ``HO_REQ``          W      —     5:0 target channel, 13:8 source
                                        channel. Reads as zero.
0x3044 ``HO_STATUS``       RO     0     bit 31 done, 13:8 target, 1:0 status
                                        (0 done, 1 not synced, 2 bad band,
                                        3 bad offset)
0x3080 ``ACQ_JOB0``        RW     0     7:0 id, 8 aided, 9 load, 15:10
                                        channel, 23:16 generation, 28:24 code
                                        slot
0x3084 ``ACQ_JOB1``        RW     0     13:0 code phase in half chips, 17:16
                                        dwell - 1 ms, 23:20 rounds - 1, 27:24
                                        M, 31:28 N
0x3088 ``ACQ_JOB2``        RW     0     centre carrier rate
0x308C ``ACQ_JOB3``        RW     0     15:0 threshold multiplier, 8.8
0x3090 ``ACQ_SUBMIT``      W      —     any write submits the staged job
0x3094 ``ACQ_STATUS``      RO     0     bit 0 last submit refused, bit 1
                                        result waiting, 11:8 results held,
                                        31:16 results lost to a full FIFO
0x30A0 ``ACQ_RESULT0``     RO     0     31:24 id, 23:16 generation, 13:8
                                        channel, bit 1 verified, bit 0 detected
0x30A4 ``ACQ_RESULT1``     RO     0     13:0 code phase in half chips
0x30A8 ``ACQ_RESULT2``     RO     0     carrier rate
0x30AC ``ACQ_RESULT3``     RO     0     23:0 peak
0x30B0 ``ACQ_RESULT4``     RO     0     threshold
0x30B4 ``ACQ_RESULT5``     RO     0     result tick
0x30B8 ``ACQ_POP``         W      —     any write drops the oldest result
====== =================== ====== ===== =======================================

A write to ``CMD_ISSUE`` sends one ``kg_nco_cmd_t`` with source ``SrcHost``.
A start carries the staged NCO state and the channel's active code fields,
and a stop carries the channel's current generation. The apply tick is ``CMD_APPLY_TICK`` for a timed command
and otherwise the low 32 bits of receiver time in the cycle the write is
decoded, plus 2,048. The write response is held until the command bus has
taken the command. ``HO_REQ`` works the same way for a handover request.

``ACQ_SUBMIT`` never waits for queue space. The job is offered in the fourth
cycle after the write is decoded. If the acquisition queue is not ready then, the
job is not sent and ``ACQ_STATUS`` bit 0 is set, otherwise the job is sent and
the bit is cleared. The write response comes after the offer, so a later read
of ``ACQ_STATUS`` shows its outcome. A channel in ``ACQ_JOB0`` at or above the
configuration's channel count is not checked at the submit: the job runs, and
its load is dropped by the command router with one stale-drop event. Results
are kept in an eight-entry FIFO whose oldest entry shows in ``ACQ_RESULT0``
to ``ACQ_RESULT5``. While no result is held (``ACQ_STATUS`` bit 1 clear), the
six words read zero.

Windows
-------

A window passes word address *a* = (offset within the window) / 4 to its
unit as ``kg_mem_req_t.addr`` with the write flag and data. The unit's own
document defines the words. For example, the code window puts the code RAM at
word 0, the secondary RAM at word 0x2000 and the LFSR tap table at word
0x2100, so secondary word 1 is at byte offset 0x048004, and the E1 blanked
sample counter (front-end word 0x30) is at byte offset 0x0C00C0. A write completes when
the unit takes it. A read completes with the unit's answer, or with SLVERR if
the unit has not answered 4,096 cycles after taking the request.

DMA records
-----------

Records are written as 64-bit beats in little-endian memory, so the byte
offsets below are those that software sees. Every record starts with its
kind and the ring's sequence number. A ring gives every arriving record the
next sequence number, dropped ones included, so a gap in the numbers shows
exactly how many records were lost. The number wraps from 2^32 - 1 to 0.

Measurement record (64 bytes, ``kind`` 1):

====== ===== ================ ===================================================
Offset Bytes Field            Meaning
====== ===== ================ ===================================================
0      1     ``flags``        bit 0 valid, 1 phase lock, 2 secondary sync, 3 coast
                              (in coast or coasted since the last snapshot), 4
                              saturation seen, 5 band E5a, 6 possible slip (first
                              record after a coast), 7 unresolved (released by
                              the hold limit before its windows closed)
1      1     ``gen``          channel generation at the snapshot
2      1     ``chan``         channel number
3      1     ``kind``         1
4      4     ``seq``          ring sequence number
8      8     ``time_tick``    receiver time of the snapshot, ticks
16     8     ``code_phase``   63:48 secondary period count, 46:40 secondary index,
                              37:24 chip, 23:0 chip fraction in 2^-24 chip
24     8     ``carr_phase``   63:32 signed carrier cycles, 31:0 phase in 2^-32
                              cycle
32     4     ``code_rate``    2^-32 chip per tick
36     4     ``carr_rate``    signed, 2^-32 cycle per tick (the Doppler)
40     2     ``epoch``        epoch number, 16 bits, wrapping
42     1     ``ti_step``      T_I step
43     1     ``state``        channel state (``kg_chan_state_e``): 0 idle, 1
                              pull-in, 2 secondary sync, 3 track, 4 coast, 5
                              reacquisition
44     2     ``slip_count``   slips since the channel started
46     2     ``cn0``          C/N0 in 2^-8 dB-Hz
48     8     ``pps_stamp``    last PPS stamp before the snapshot, ticks
56     7     ``reserved``     zero
63     1     ``tap_set``      bit 0 set for a snapshot taken with the multipath
                              tap set
====== ===== ================ ===================================================

Epoch header (64 bytes, ``kind`` 0) has the same layout. Its ``chan`` holds
the number of channel records that follow, ``gen`` the number of epochs
dropped since the previous header (saturating at 255), ``flags`` bits 1:0 the
cycle phase of the PPS stamp and bit 2 whether a PPS has been seen since
reset. ``time_tick``, ``epoch`` and ``pps_stamp`` are as above and every other
field is zero.

Prompt record (32 bytes, ``kind`` 2):

====== ===== ================ ===================================================
Offset Bytes Field            Meaning
====== ===== ================ ===================================================
0      1     ``sec_chip``     secondary chip of the epoch, 0 or 1
1      1     ``gen``          channel generation
2      1     ``chan``         channel number
3      1     ``kind``         2
4      4     ``seq``          ring sequence number
8      4     ``pilot_i``      pilot prompt I, sign-extended from 24 bits
12     4     ``tick``         dump tick
16     4     ``data_i``       data prompt I
20     4     ``pilot_q``      pilot prompt Q
24     4     ``reserved``     zero
28     4     ``data_q``       data prompt Q
====== ===== ================ ===================================================
