Host interface (kg_host)
========================

``kg_host`` is where software meets the baseband. Its AXI4-Lite slave feeds
one internal register bus that reaches the global registers, the channel
configuration, the command block and five windows onto unit tables and RAMs.
Its AXI4 master writes two rings in host memory: measurement records from
``kg_meas`` and prompt records from the dump collector. One level interrupt
collects the sticky status. The register map and the record layouts are in
``doc/registers.rst``.

============== ==============================================================
Submodule      Job
============== ==============================================================
kg_host_axil   AXI4-Lite slave, one read and one write at a time
kg_host_regs   identification, status and interrupt, parameter words, event
               counters, ring registers
kg_host_chan   channel shadow RAM, commit, active configuration and state view
kg_host_cmd    NCO commands, handover requests, acquisition jobs and results
kg_host_win    one window onto a unit's ``kg_mem_req_t`` port (five instances)
kg_host_ring   one DMA ring: sequence numbers, record FIFO, burst planner,
               head pointer, coalescing (two instances)
kg_host_dma    AXI4 write master shared by the rings
============== ==============================================================

Register access
---------------

The slave takes an address and its data on AW and W in either order and an
address on AR, holding each until its response has been taken, so one write
and one read can be outstanding. When both are waiting they take turns on the
register bus.

An access passes three registers. The slave captures the AXI4-Lite request,
the addressed block decodes it and registers its answer in the next cycle,
and the slave registers that answer again before it drives R or B. We keep
the last register on purpose, because it gives the decode and read mux of
every block a whole cycle and leaves no port with a combinational path into
the register file. The cost is one cycle per access. Counted from the clock
edge that completes the AR handshake (for a write, the later of the AW and W
handshakes), with ``r_ready`` or ``b_ready`` held high, the response
handshake falls on these edges:

=================================== ==========================================
Access                              Response handshake
=================================== ==========================================
global register, unmapped address   third edge (``r_valid`` or ``b_valid``
                                    rises at the second)
command block register              fourth edge, or later for a command,
                                    handover or submit write (see Commands)
channel view word                   fourth edge
channel shadow word                 sixth edge
window access                       second edge after the window completes
kg_fe window read                   sixth edge
=================================== ==========================================

A window completes at the edge where its unit takes a write, or where its
unit's ``rsp_valid`` is seen for a read. Its request is offered from the first
edge, and kg_fe takes it at once and answers two cycles later, which gives the
sixth edge. A commit needs about eleven cycles more than a shadow write, and a
command or handover write answers once the unit has taken the request. A
request that waits behind an access in the other direction is offered to the
register bus in the cycle after that access's block has answered.

The struct types of the bus are parameters (``axil_req_t``, ``axil_rsp_t``,
``axi_req_t``, ``axi_rsp_t``), defaulting to the ``kg_pkg`` structs.

Channel configuration
---------------------

Writes to a channel's eight configuration words go to a shadow RAM
(``kg_ram_sp``, 8 words per channel) with a written flag per word, so words
never written since reset read and commit as zero. The RAM has its output
register (``OutReg``), so its read data reach a flop before any logic, and
every read of the shadow takes two cycles. A byte-strobed write reads the
word, merges it and writes it back, and a shadow read answers a cycle after
the data arrive. A write to the commit register reads the eight words in ten
cycles. For an inactive channel they load its ``chan_cfg`` in the next
cycle. For an active channel they are held
and load ``chan_cfg`` three cycles after the channel's next window verdict from
kg_lock (``verdict_valid`` with ``verdict.chan``), which is its next T_I
boundary, or two cycles after the channel stops, if it stops first. The
decision to load and the tap comparison below are registered and the load
follows a cycle later, because ``chan_active`` arrives late and the load
reaches every flop of the configuration. The write response does not wait
for the verdict. One commit can be held at a time: a commit to another
channel while one is held keeps its write response until the held one has
loaded, at most one T_I of the held channel (100 ms). A host write to the
shadow never meets a unit's use of the configuration.

A read of the active view registers a one-hot select of its channel and word
and answers from the selected word in the next cycle, one edge later than a
global register. A multiplexer of the 64 channels on the bus address would
load each address bit with about two thousand gates. The channel state words
are sampled in the cycle after the request, and a write to the active view
answers SLVERR at the third edge.

kg_host gives every unit its own view of the active configuration (see the
interface specification). When a held commit loads into a channel that is
still active (in the cycle of the decision) and changes either tap set's
offsets or the DLL mode,
``taps_commit`` of that channel pulses for one cycle, the cycle in which the
new ``chan_cfg`` first shows, so kg_lock can send the new offsets to the
engine at a window boundary. A commit to an inactive channel, or one that
loads because its channel stopped, does not pulse, since the next start
loads the offsets anyway. The reserved DLL mode 3 is stored as standard.

Commands
--------

The command block registers the bus request before it decodes it, because
its issue, handover and submit strobes reach several hundred flops and the
bus arrives late from the front end. Its reads and plain writes therefore
answer one edge later than the global registers, and "the cycle the write is
decoded" below is the cycle after the request is on the register bus. Every
later step of a command, handover or submit keeps its own separate
registered stage, so no strobe loads more than about a hundred flops.

``CMD_ISSUE`` builds one ``kg_nco_cmd_t``: ``CmdStart`` with the staged NCO
state (rates also in ``carr_rate`` and ``code_rate``) or ``CmdStop``, source
``SrcHost``, the channel, its current generation, the code fields of its
active configuration, zero slews and the apply tick. An untimed command
applies at the low 32 bits of ``time_now`` in the cycle the write is decoded,
plus 2,048 ticks. ``host_cmd_valid`` rises in the fourth cycle after that one
and holds with a stable payload until ``host_cmd_ready``. The staged NCO
state and rates are driven from the staged registers themselves, not from a
copy, which is safe because the write response waits until the command is
taken and no access reaches the registers before it. A command to a
channel at or above the configuration's count answers SLVERR and is not
sent. ``HO_REQ`` sends a ``kg_handover_req_t`` with ``from_host`` set and the
target's active code fields in the same way. A job takes the code slot of
``ACQ_JOB0`` and the other code fields of the channel it names.

The code fields are read in the second cycle after the write is decoded,
from the configuration active in that cycle, and then held with the request.
We register the channel in the decode cycle, decode it to a one-hot select
in the next and read the 64 channels through an AND-OR in the one after,
because a mux selected by the write data would load each data bit with over
a thousand inputs. This costs the three cycles of delay above. A staged commit that lands while a request waits
for its unit does not change the request. Every ``ho_rsp_valid``, from a host
or a channel request, updates ``HO_STATUS`` and sets status bit 31.

A job submit is registered and drives ``acq_job_valid`` from a flop for one
cycle, the fourth cycle after the write is decoded, and kg_acq takes it only if
``acq_job_ready`` is high in that cycle. Otherwise the job is refused,
``ACQ_STATUS`` bit 0 is set and the acquisition queue-full event (``STATUS``
bit 19) fires. kg_acq registers its event, and kg_host raises the event itself
too, because kg_acq does not while it is not yet open. kg_host delays its own
refusal by a cycle, so the two pulses of one refused submit fall in the same
cycle and count once. The write response follows the offer, so a read of
``ACQ_STATUS`` after it sees the outcome. The ready never gates the valid, so
no path runs from kg_acq's ready back into kg_acq. Results enter an eight-entry ``kg_fifo``. A
result that meets a full FIFO is lost and counted in ``ACQ_STATUS``.

Windows
-------

A window access becomes one ``kg_mem_req_t`` whose ``addr`` is the word
address within the window, held with ``req_valid`` until ``req_ready``. A
write completes when it is taken, without waiting for a response. A read
completes with the first ``rsp_valid`` after it is taken, or with SLVERR 4,096
cycles after it is taken if the unit stays silent. A response that arrives
while no read is waiting is ignored.

DMA rings
---------

Each record that arrives at a ring takes the ring's next sequence number,
whatever becomes of it. A record is taken into the ring only if the ring is
enabled, not halted and has room for it, counting the records already taken
but not yet written. So a ring that the host does not drain drops new records
at the door, counts them in ``RING_DROP_FULL`` and leaves the gap in the
sequence numbers. Records taken are split into 64-bit beats in the ring's
record FIFO (``kg_fifo``, ``Cfg.ring_fifo_depth`` beats, 512 shipped), beat 0
holding the most significant bits of the record struct.

The measurement ring backpressures ``meas_rec_ready`` only while its FIFO
lacks room for a record or the previous record is still being split (8
cycles). The prompt ring never stalls the collector. A prompt enters a
four-record input buffer, and a prompt that finds the buffer full is dropped.
A prompt at the head of the buffer waits while a record is being split and is
dropped if the FIFO has no room. Both drops count in ``RING_DROP_FIFO``, and
both still take a sequence number. The prompt skid holds one prompt per
channel. It sits in a 512-entry two-port RAM (five 512 x 32 macros), the
smallest macro there is, and its occupancy is limited to the channel count, so
it drops exactly where a skid of that depth would.

The planner of each ring cuts the waiting records into INCR bursts of whole
records. A burst ends at 16 beats (two measurement or four prompt records),
at a 4 KB boundary and at the ring's wrap. Records are aligned to their size
and never straddle a 4 KB page. Once 32 or more records have been issued
since the last head write (a head covers at most 35, because a burst is never
cut), or when no complete record is waiting, the ring stops issuing data and
waits until every data burst it has issued has been answered. Only then does
it write the head index, as one 64-bit beat to ``RING_HEAD_ADDR``, and it
issues no head write while earlier data bursts of the ring are unanswered.

``kg_host_dma`` grants the two rings in turn. Each address it issues takes
the next of 16 tags, and the tag is the AXI ID, so up to 16 writes are
outstanding and the memory may answer them in any order. Data beats follow
the address order through a 16-entry queue, which may present a burst's data
before its address has been accepted. They leave through a four-beat register
slice, so W is driven from flops and each beat reaches the port at least two
cycles after the queue offers it. Responses are retired in issue order,
and each retirement is reported to its ring.

A data response OKAY moves the ring's written index on. The head write's own
OKAY updates ``RING_HEAD`` and adds the records it covers to the ring's
unreported count one cycle later, because that count (the head's move, with
the wrap) is registered before the coalescing compare. The ring notifies, setting its status bit, when the
unreported count reaches ``RING_COAL_COUNT`` or when ``RING_COAL_TIME``
cycles have passed since it became nonzero. So a ring interrupt always
follows the response to the head write that published its records.

Any error response halts the ring. ``RING_STATUS`` shows it with the
response, the halt status bit is set, no further head write is issued, records
still in the FIFO are discarded and new ones are dropped and counted. The head
in memory never covers a record whose burst failed, but records after it
whose bursts succeeded may already be in memory and are not published.
Clearing and setting ``ENABLE`` restarts the ring. Records arriving in
between are dropped, and records left in the FIFO are discarded. The restart
itself waits until every write of the previous run has been answered, and
``RING_STATUS`` shows running only from then on. The ring then starts at index
0, with head and tail 0, and its first write is a head word of 0. Software
that rewrites the ring's memory should clear ``ENABLE`` and wait for the busy
bit to clear before it does, because until then a late head write of the old
run can still land.

When requests meet:

* A ``RING_SEQ`` write and an arriving record in the same cycle: the record
  takes the old number and the next record the written one.
* A tail write and a record arrival: the room check uses the tail of the
  previous cycle.
* Both rings requesting: the ring not granted last goes first.

AXI4 master fields: ``aw_size`` 3, ``aw_burst`` INCR, ``aw_cache`` 0010,
``aw_prot`` 000, ``w_strb`` all ones. The master never reads, so
``ar_valid`` is low and ``r_ready`` high.

Reset
-----

Reset clears every register to its reset value, both rings, the tag table and
the data queue. ``aw_ready``, ``w_ready``, ``ar_ready``, ``b_ready`` and
every valid are low in reset and in the first cycle after it, and a request
waiting on the slave is taken from the second cycle. A burst cut short by
reset is abandoned, and the memory behind the master must be reset with the
block. The shadow RAM keeps its contents, but the written flags make them read
as zero.

Verification
------------

``make test-host_unit`` runs ``dv/tb/host/tb_host.sv`` with 8 channels
against an AXI4 memory model (``tb_axi_mem.sv``) that stalls AW, W and B at
random (30%), answers writes up to 24 cycles late in any order, and checks
burst length, 4 KB boundaries, ``w_last`` and that no head write is issued
while a data burst of its ring is unanswered. An AXI4-Lite model
(``tb_axil_host.sv``) drives the registers with random skew and ready. The
test checks:

* an access waiting across reset is not taken in the first cycle after it and
  completes correctly later, both at power-up and after a reset in mid-burst,
* ID, version, parameter words and byte strobes, SLVERR for fourteen unmapped
  addresses, for the read-only view and for a command to a missing channel,
* all ones written to the shadow words (and read in the active view), the
  job words, ``CMD_CODE_POS``, ``CMD_CODE_PERIOD``, ``CONTROL``,
  ``IRQ_ENABLE_EXT``, the ring size, tail and coalescing count, and all 44
  parameter words, reading back as the fields of the register map and the
  unit tables, with the parameter ports carrying the same value,
* shadow, commit and the active view of all eight words, channel state words,
  the reserved DLL mode, and the correlator, discriminator, kg_lock and
  handover views against the active configuration in every cycle,
* ``taps_commit`` against a monitor that expects a pulse exactly in the cycle
  a running channel's offsets or DLL mode change: a standard-set change, the
  same words again, a multipath-set change, a gain-only change, a mode change
  and a code-slot change at the verdict, and a commit loaded because its
  channel stopped,
* the code fields of a start, of a handover request (also one held at the
  handover unit while a staged code commit to its target lands) and of an
  acquisition job,
* start and timed stop commands (fields and apply tick), handover request and
  status, refused and accepted job submits, result FIFO and its overflow,
* window reads and writes with the word address, and the window timeout,
* event counters, sticky status, W1C and the interrupt,
* 150 measurement and 600 prompt records read back in order by a software
  model with no gap or duplicate (895 bursts in the run), with the
  measurement sequence number crossing 2^32 and the ring wrapping,
* a full prompt ring dropping 51 records and the gap of 51 in the sequence,
* thirteen back-to-back prompts, with the FIFO drops matching the gap,
* 70 measurement records offered to a 100-record ring while the memory
  holds AW and W low: the ring takes the 64 that fill its FIFO, holds
  ``meas_rec_ready`` low for the rest and counts no drop, and all 70 are read
  back with no gap once the memory lets go,
* a coalescing timeout with no interrupt before it, a count of three with no
  interrupt for the first two records, and every ring interrupt after the
  response to a head write,
* an error response halting the measurement ring, the head not passing the
  failed burst, drops while halted, and recovery after a restart,
* a disable and enable while writes are unanswered (responses up to 400
  cycles late): the ring reports not running until they are in, then 30
  records follow with no gap,
* a reset in mid-burst followed by 60 measurement and 200 prompt records
  with no gap,
* the response edge of a global register read and write, a command register
  write and read, a channel shadow word read, a channel view word read and a
  front-end window read, each exactly as in the table under Register access
  (3, 3, 4, 4, 6, 4 and 6 edges).
