kg_acq: acquisition engine
==========================

kg_acq searches the decimated E1 stream for one satellite at a time. Each
decimated sample is wiped by sixteen Doppler slot NCOs in turn, and each wiped
value is broadcast to every code lane. A lane multiplies it by its tap of a
replica delay line and adds it to the accumulator of that slot. Lanes are half
a chip apart in code phase, so one dwell evaluates ``Cfg.num_lanes`` x 16
cells (4,096 at the shipped size of 256 lanes, 512 at the test size of 32).
At the end of a coherent round each lane's sixteen sums are squared, scaled
and added into the noncoherent map RAM. After the last round the CFAR
threshold is formed from the mean of the map, and the job sequencer decides,
verifies and hands the satellite over to its channel.

The unit is built from these modules:

=================== =========================================================
Module              Contents
=================== =========================================================
``kg_acq``          port wiring, sample count, host read port, events
``kg_acq_queue``    job queue for host and channel jobs
``kg_acq_ctrl``     job sequencer, time link, threshold, decision, result,
                    load command
``kg_acq_dwell``    slot NCOs, carrier wipe-off, preroll, per-sample
                    sequencing of the lane array
``kg_acq_replica``  code-RAM reads and the BOC(1,1) replica
``kg_acq_array``    fan-out, replica delay line, lanes, dump tree
``kg_acq_lane``     one lane with its sixteen slot sums
``kg_acq_power``    squarer and scaler
``kg_acq_map``      read-modify-write of the noncoherent RAM and the
                    last-round statistics
``kg_acq_mult``,    shift-and-add multiplier and constant remainder used for
``kg_acq_mod``      the few products per job
=================== =========================================================

Ports
-----

The port list is the one of ``u_acq`` in ``kg_top``.

=================== ===== ==========================================================
Port                Dir   Use
=================== ===== ==========================================================
``param``           in    eight parameter words, see Parameters
``time_now``        in    low 32 bits of the tick count
``sample``          in    decimated E1 sample, 8-bit signed I and Q
``sample_valid``    in    one-cycle strobe per decimated sample (about 4.092 MSPS)
``decim_code_rate`` out   code-rate word for the E1 decimator, see Decimator rate
``host_job``        in    job from the host, valid/ready
``chan_job``        in    reacquisition job from a channel, valid/ready
``code_rd_*``       out   request to the code-RAM arbiter, reader id ``NumChan``
``code_rsp_*``      in    arbiter response, taken when ``code_rsp_id`` is ours
``cmd``             out   channel load, valid/ready
``result``          out   one ``kg_acq_result_t`` per job, one-cycle valid
``rd_req``          in    host read, valid/ready, see Host address map
``rd_rsp``          out   read data, valid exactly three cycles after acceptance
``events``          out   one-cycle pulses, see Events
=================== ===== ==========================================================

No port accepts a transfer while ``rst_n`` is low or in the first cycle
after its release. ``host_job_ready``, ``chan_job_ready`` and
``rd_req_ready`` are then low.

Jobs
----

Host and channel jobs share one queue of ``Cfg.acq_queue_depth`` entries
(eight). The job being run has left the queue, so eight more can wait. When
the queue is full, ``host_job_ready`` is low. A host job offered then is
refused, which the host sees as a pulse of ``events.queue_full`` in the
cycle after the offer. A channel's request is not refused: ``chan_job_ready``
stays low and the channel holds its request until there is space. In a
cycle where both are offered the host job is taken and the channel waits.
Jobs run in queue order, one at a time.

The job fields are used as follows. ``code_half_chip`` must be below 8,184.

=================== ============================================================
Field               Use
=================== ============================================================
``mode``            cold or aided search
``code_half_chip``  aided: window centre c. cold: first cell of batch 0.
``carr_rate``       aided: Doppler of the window. cold: centre of the search.
                    Both in 2^-32 cycle per tick, as in the channel NCOs.
``code_slot``       E1-C code of this code-RAM slot is the replica
``dwell_ms_m1``     coherent round length T = 1 to 4 ms
``rounds_m1``       noncoherent rounds R = 1 to 16
``verify_m``,       M-of-N verification. N = 0 runs no verification dwell.
``verify_n``
``threshold_mult``  threshold multiplier, unsigned 8.8
``load``, ``chan``, load the channel once verified, with this generation
``gen``
``id``              copied to the result
=================== ============================================================

Code phase and receiver time
----------------------------

A cell's code phase is given in half chips, 0 to 8,183, as the E1 code
position of the signal at receiver ticks that are multiples of 96,000 (one
code period of 4 ms). At tick t the signal of code phase h is then at about
2h + (t mod 96,000) x 16,368 / 96,000 quarter chips. Job and result use the
same convention, so a reacquisition job can be built from a channel's own
code phase and a result can be loaded into a channel.

Inside the unit everything is counted in decimated samples. The sample count
S runs from 0 after reset (the first decimated sample after reset has count
0), increments with every ``sample_valid`` and wraps
from 16,367 to 0, which is one code period of samples (four per chip). At the
start of every job the sequencer takes the first sample after the job leaves
the queue, with count S_J and tick T_J, and forms the offset

* τ = T_J mod 96,000
* k = (τ x 178,782 + 2^19) >> 20 (quarter chips, rounded)
* O = (k - S_J) mod 16,368

O stays fixed for the whole job. A cell of code phase h is then matched by the
signal whose quarter-chip position at the sample of count S is
(2h + O + S + K) mod 16,368, where K is the replica's code-Doppler count of
the job (see Replica), which is 0 when the job starts. So a result's code
phase is the satellite's code phase at the job's first sample. The offset of
the last job can be read at 0x1006.

Decimator rate
~~~~~~~~~~~~~~

The E1 decimator in ``kg_fe`` steps its phase accumulator by four times the
word on ``decim_code_rate``. While the sequencer takes S_J and T_J for a new
job, it sets that word to the code rate of the job's centre f_J (its
``carr_rate``) by the rule of the load command:
param[1] + ((f_J x 681) >>> 20). The word changes in the cycle after the
sample of S_J at the latest, holds until the next job and is 183,072,981
(the nominal rate) after reset. From then on a decimated sample is one
quarter of a received chip for a satellite at f_J, so the sample count S
counts that satellite's quarter chips, and the time link above is the only
place where nominal receiver time enters. The few samples after S_J that
were already in the front end when the word changed are 3 ppm off at 5 kHz,
which is nothing at the scale of a quarter chip.

Code phase and the load both follow from this. A result's h is still the
satellite's code phase at T_J against the nominal rate. At a later sample of
count S the satellite at f_J sits at quarter chip 2h + O + S, whatever the
time since T_J, and a satellite elsewhere in the search gains the code
Doppler of its offset from f_J, which the replica follows with K (see
Replica). The load command therefore takes its position from the sample
count at a sample after the result, plus K, and only the last step from that
sample to the apply tick uses the loaded code rate.

For example, a cold job centred on 0 Hz keeps the nominal word, and a
satellite at +4 kHz found in the last Doppler group gains 10.4 quarter chips
per second on the sample count, which K tracks in whole quarter chips. An
aided job at +5 kHz runs the decimator at 183,073,562, and its satellite stays
on its quarter chip with K at 0.

The tick of a decimated sample is ``time_now`` in the cycle of its strobe
less the sample delay D of parameter word 3. ``time_now`` is registered on
entry, and the modulo unit and the load multiplier start one cycle after the
strobe, so they still take the tick of the strobe cycle. The E1 decimator strobes a sum
about 22.5 ticks after the middle of the samples it holds (see the kg_fe
section), so D of 23 places the sample at its own time. With D of 22 the
rounding of the time link falls on a quarter-chip boundary, and O then
changes by one quarter chip with the job's start sample.

Dwell
-----

Plan
~~~~

A dwell is given a lane-0 cell h0, a centre rate f_c for slot 8, a slot
spacing Δ and T, R and the power shift. Lane l holds the cells of code phase
(h0 - l) mod 8,184, so the code phase falls by half a chip per lane. Slot s
holds Doppler f_c + (s - 8) Δ. The cell index in the map is 16 l + s.

========================= ================================= ================ =============
Dwell                     h0                                f_c              Δ
========================= ================================= ================ =============
aided search              c + L/2                           job Doppler      step(T)
cold batch b, group g     c0 + L - 1 + bL                   see below        step(T)
verification              reported cell + L/2               reported Doppler step(T) >>> 2
========================= ================================= ================ =============

L is the number of lanes and every h0 is reduced modulo 8,184. The reported
cell and Doppler are updated after each passing verification dwell, so later
verification dwells are centred on the latest report. The aided
window cell c + k (k from -6 to +5) therefore sits on lane L/2 - k, slot 8.

The Doppler step is 2/(3T), from the reference thesis, section A.2.2, held in
a constant table in 2^-32 cycle per tick:

===== ========== ============
T     step(T)    in Hz
===== ========== ============
1 ms  119,305    666.7
2 ms  59,652     333.3
3 ms  39,768     222.2
4 ms  29,826     166.7
===== ========== ============

A cold search covers the code in B batches of L half chips (B from parameter
word 2, or all 8,184 half chips when it is zero, 32 batches at the shipped
size) and, in each batch, G = T/1 ms groups of sixteen slots. Group g has
f_c = f_job - 8 (G - 1) step + 16 g step, so the groups together span
16 G steps centred on the job's Doppler, which covers at least ±5 kHz for
every T. Groups run inside batches, and the search stops at the first dwell
with a detection.

Start and preroll
~~~~~~~~~~~~~~~~~

After the slot rates are loaded, the sequencer picks a start count S0 63 or 64
samples ahead of the count then current (which of the two is free), readable
at 0x1005 once the dwell runs. It restarts the replica at quarter position
Q = (2 h0 + O + S0 + K_0 - 512) mod 16,368 and shifts 512 replica samples into
the delay line at one per cycle. The dwell then starts on the sample whose
count is S0. If that sample arrives before the preroll has finished, a new S0
is picked and the preroll starts again.

A verification dwell waits for the code epoch. Its S0 is the first count at
least 63 to 64 samples ahead at which 2 h0 + O + S0 + K_0 is a multiple of
A = 4,092 T samples for T of 1 and 2 ms, and of A = 16,368 for 3 and 4 ms.
This quarter position is the one every lane meets at the start of its first
round (see Replica), so each lane's rounds start on the code epoch of its
own cells, and a round of T = 1, 2 or 4 ms never contains an E1-C secondary
chip boundary of a signal on the lane. Without the wait, a 4 ms round
straddles a boundary, and when the two secondary chips differ the signal's
Doppler response splits in two lobes with a dip between them, so the largest
of the sixteen quarter-step slots is often a slot or more from the truth and
the refinement is lost. The wait is up to A samples, 2 ms on average at
T = 4 ms. Search dwells do not wait.

Replica
~~~~~~~

Replica sample q (quarter chips, modulo 16,368) is -1 when the E1-C bit of
chip q >> 2 XOR bit 1 of q is one, and +1 otherwise. A code bit of 0 is +1,
as in the channels, and the second half of every chip is negated by the
sine-phased BOC(1,1) subcarrier. Words are read from code-RAM address
{code slot, 1, word}, and chip k is bit k mod 32 of word k / 32. The chip
after 4,091 is chip 0, so the last word's bits 28 to 31 are never used.

The delay line takes one replica sample per cycle of the preroll. In the
dwell it advances one replica sample per decimated sample, which is the code
rate of the job's centre f_J, plus the code Doppler of the dwell's offset
f_c - f_J from it (the carrier offset over 1,540). The offset is zero in an
aided search dwell, and up to about ±5 kHz in the outer Doppler groups of a
cold search and in the verification dwells that follow them. A replica NCO
does this with a 32-bit fraction F and a
count K of the quarter chips gained. Both restart with every job, at
F = 2^31 (so that the replica rounds) and K = 0, and carry over from one
dwell of the job to the next. In a dwell:

* step = ((f_c - f_J) x 15,974) >>> 20, with f_c - f_J in 32-bit wrapping
  arithmetic and the floor of the exact signed product, in
  2^-32 quarter chip per decimated sample (15,974 / 2^20 is
  24 / 1,575.42 to 6 x 10^-6)
* every dwell sample after the first adds step to F, and the carry or borrow
  (at most one) moves K up or down by one, modulo 16,368
* k(m) is the number of quarter chips gained by dwell sample m, so
  k(m) = (F_0 + m x step) >> 32 with F_0 the fraction at the dwell's first
  sample

A dwell of R rounds has R N + 2 (L - 1) samples after its first, so that is
how many steps it adds. Before the slot words of sample m the line takes
1 + k(m) - k(m - 1) replica samples (one for m = 0), so zero, one or two.
Lane l reads the line two samples per lane deep, so at dwell sample m (count
S = S0 + m) lane l correlates with replica sample
(2 (h0 - l) + O + S + K_0 + k(m)) mod 16,368, where K_0 is K at the dwell's
first sample. At an offset of 5 kHz the step is 13,631 and a dwell of 16
rounds of 4 ms gains 0.83 quarter chip, so the replica moves by one quarter
chip about 38 ms into the first dwell. Between dwells K holds still, which
leaves out the code Doppler of the few hundred samples between them.

Each decimated sample is sent to the lanes as eighteen words: two that may
shift the delay line, then one per slot. They fit between two
strobes, which are at least 20 cycles apart.

Slot NCOs and wipe-off
~~~~~~~~~~~~~~~~~~~~~~

Slot rates are formed in tick units and scaled to decimated samples:

* t_0 = f_c - (Δ <<< 3), t_(s+1) = t_s + Δ, in 32-bit wrapping arithmetic
* rate_s = (t_s x 24,023) >>> 12, the floor of the exact signed product,
  kept to 32 bits

The phase of every slot is 0 at dwell sample 0 and gains rate_s (modulo 2^32)
after every sample. At sample m slot s uses its phase before the gain. The
carrier index is phase bits 31 to 27, c = ``kg_carr_cos(index)`` and
s = ``kg_carr_sin(index)``, and the wiped sample is

* I_w = sat((I c + Q s + 8) >>> 4)
* Q_w = sat((Q c - I s + 8) >>> 4)

where sat limits to ±31, so the wiped sample is 6 bits wide. The products fit
in 12 bits for any 8-bit input, because ``|c| + |s|`` is at most 9. The E1
decimator never delivers more than ±42, which gives at most ±24 after the
shift, so the limit only acts on inputs outside that range.

Coherent rounds
~~~~~~~~~~~~~~~

A round has N = 4,092 T samples. Lane l runs round r (0 to R - 1) over dwell
samples 2l + rN to 2l + (r + 1) N - 1, so every lane starts and stops two
samples after the lane before it. For each slot it sums
replica x I_w and replica x Q_w over those samples. The longest round (4 ms)
stays within 16,368 x 31 = 507,408 < 2^19, so the 20-bit sums never
overflow. Rounds are summed noncoherently in the map, so the number of rounds
does not widen them. The dwell ends 2 (L - 1) samples after the last round of
lane 0.

Power and scaling
~~~~~~~~~~~~~~~~~

At the end of each round the lane's sixteen sums leave in slot order, one per
cycle, and each becomes

* P = I^2 + Q^2, exact (at most 39 bits)
* v = (P + 2^(sh - 1)) >> sh, or P when sh = 0, limited to 2^24 - 1

where sh is the power shift of parameter word 0 for the round length.

Noncoherent map
~~~~~~~~~~~~~~~

The map holds one 24-bit value per cell, in a 16-bit and an 8-bit single-port
RAM (4,096 deep at the shipped size, L x 16 at reduced sizes). Round 0 writes
v. Every later round writes min(2^24 - 1, old + v). The macros take most of
the clock period from clock to read data, so both RAMs have their output
register (``OutReg``), the addition follows it, and a cell is written two
cycles after its read. A read
is issued in every cycle without a write, so the port settles into two reads
followed by two writes and still takes two cycles per cell. Two cells in
flight together always have different addresses, because a lane's sixteen
cells are in different slots, and an assertion checks it. A lane's sixteen
cells still take 32 cycles from the first read to the last write and are
queued in a sixteen-entry FIFO in front of the RAM. Lanes dump two samples
(46 or 47 cycles) apart, so the queue is empty and the last cell written when
the next lane starts to dump, which an assertion checks.

In the last round the values written are also fed to the statistics, in write
order (lane by lane, slots 0 to 15):

* the sum of all values (28 bits plus the cell index width)
* the largest value and its cell, where a later cell replaces the kept one
  only if it is strictly larger, so a tie keeps the earlier cell
* the twelve aided-window cells (slot 8, lanes L/2 + 6 down to L/2 - 5)

CFAR threshold and decision
---------------------------

After the last write of a dwell the sequencer forms

* mean = sum >> log2(16 L) (that is, >> 12 at the shipped size)
* threshold = (mean x threshold_mult) >> 8, 32 bits

and then compares, always with "greater than":

* cold search: the largest cell against the threshold. A detection is that
  cell.
* aided search: the window cells in zig-zag order, c, c - 1, c + 1, c - 2,
  c + 2, ..., c + 5, c - 6 (reference thesis, section A.2.2). The first one
  over the threshold is the detection.
* verification: the largest cell against the threshold of the search dwell
  that made the detection, and its lane must lie within the tolerance of
  parameter word 2 (two half chips by default) of lane L/2.

Verification dwells keep the search dwell's threshold because their sixteen
slots sit a quarter step apart inside the main Doppler lobe, so the signal
raises many of their cells and their own mean no longer estimates the noise.
This matters most at reduced sizes, where 512 cells average the signal in.

A detected cell of lane l and slot s in a dwell with lane-0 cell h0 gives the
code phase (h0 - l) mod 8,184 and the Doppler f_c + (s - 8) Δ, both computed
as written in 32-bit wrapping arithmetic.

Verification
~~~~~~~~~~~~

After a detection the sequencer runs verification dwells until one of these
holds, checked in this order before each dwell:

1. passes ≥ M: the job is verified,
2. N dwells have run, or fewer remain than passes are still needed: the job
   is not verified.

So M = 0 verifies without a dwell and N = 0 with M > 0 never verifies. Every
passing dwell moves the reported cell to its own largest cell, which refines
the Doppler to a quarter step. A job whose verification fails reports the
cell of the search detection.

Result
~~~~~~

``result_valid`` pulses once per job with:

================== ============================================================
Field              Value
================== ============================================================
``id``             job id
``detected``       a search dwell crossed the threshold
``verified``       see Verification
``chan``, ``gen``  from the job
``code_half_chip`` reported cell (last passing verification dwell, else the
                   detection), 0 with no detection
``carr_rate``      Doppler of the reported cell, 0 with no detection
``peak``           value of the reported cell; with no detection, the largest
                   cell of the last dwell
``threshold``      threshold of the last search dwell
``tick``           ``time_now`` in the cycle the result is formed
================== ============================================================

Channel load
------------

A verified job with ``load`` set sends one ``kg_nco_cmd_t`` with
``op = CmdLoad``, ``src = SrcLoad``, ``chan`` and ``gen`` from the job and
``apply_tick = result.tick + 2,048``. The command router drops it if the
channel's generation has changed since the job was made. The NCO state is:

* carrier: phase 0, cycle count 0, rate = result Doppler f
* code rate r = param[1] + ((f x 681) >>> 20), with f x 681 taken exactly in
  42 bits, which applies the E1 aiding ratio 1/1540 to the nominal rate
* code position: at the first decimated sample that kg_acq takes three or
  more cycles after the cycle that forms the result (count S_R, tick T_R)
  the sequencer takes q = (2h + O + S_R + K) mod 16,368, with K as the
  job's last dwell left it, and
  X = q x 2^30 + ((apply_tick - T_R) mod 2^16) x r, where T_R is again
  ``time_now`` less D. The chip is
  (X >> 32) mod 4,092 and the fraction is X mod 2^32.
* secondary index and period count 0, since secondary sync is found in
  tracking

``cmd_valid`` then stays high until ``cmd_ready``. The same values are also
placed in ``cmd.carr_rate`` and ``cmd.code_rate``, and the other fields are
zero. A job with ``load`` set that is not verified sends nothing and pulses
``events.load_dropped``.

Code-RAM reads
--------------

The replica reader keeps up to four words buffered or in flight, and never
has more than seven requests outstanding, counting words it will drop. A request
is held on ``code_rd_valid`` with a fixed address until ``code_rd_grant``,
and the word is taken from the first later ``code_rsp_valid`` cycle whose
``code_rsp_id`` is ``NumCodeReaders - 1``. Responses must return in request
order. In a dwell one word is used per 128 samples (about 3,000 cycles), so
with three words ahead the arbiter may take up to about 9,000 cycles to
serve a request, far above the wait bound given in the kg_code section. The preroll uses a word every 128 cycles and simply waits
for slow words, repeating itself if the start sample is missed. Words still
in flight when the replica restarts are counted and dropped as they arrive.
The testbench serves requests with a grant delay of 0 to 20 cycles and a
response latency of 2 to 190 cycles.

Host address map
----------------

Host reads use ``kg_mem_req_t`` word addresses. Writes are accepted,
ignored and answered with 0. A map read waits while the read-modify-write port is busy, so
``rd_req_ready`` may be low for up to 32 cycles during a dump. Register reads
are always accepted. The response comes exactly three cycles after the
accepting cycle. Reads are pipelined, so one can be accepted in every cycle.
The map macros drive their read data 8.9 ns after the clock at the slow
corner, so the map word is taken from the RAM output registers two cycles
after the read, and the selection between map and registers is registered
once more in kg_acq before ``rd_rsp``. The map can be read at any time, but during a dwell it holds a mix of rounds.

=============== ==============================================================
Address         Contents
=============== ==============================================================
0x0000-0x0FFF   map cell 16 l + s, bits 23:0. Cells at or above 16 L read 0.
0x1000          threshold of the last dwell
0x1001          mean of the last dwell, bits 23:0
0x1002          largest cell value of the last dwell so far
0x1003          bit 15: a value was written in the last round; bits 11:0:
                largest cell index
0x1004          bits 31:24 queue count, 23:16 running job id, 9 dwell running,
                8 job running, 7:0 lanes / 16
0x1005          start sample count S0 of the last dwell
0x1006          sample-count offset O of the last job
0x1008          last result: bits 7:0 id, 8 detected, 9 verified, 21:16
                channel, 31:24 generation
0x1009          last result code phase, half chips
0x100A          last result Doppler
0x100B          last result peak
0x100C          last result tick
other           0
=============== ==============================================================

Parameters
----------

================ ============================================================
Word             Fields
================ ============================================================
``param[0]``     power shift sh for T = 1, 2, 3, 4 ms in bits 5:0, 13:8,
                 21:16 and 29:24. Bits 7:6, 15:14, 23:22 and 31:30 reserved.
``param[1]``     nominal E1 code rate, 2^-32 chip per tick (183,072,981 for
                 1.023 Mchip/s), all 32 bits
``param[2]``     bits 15:0 cold batches, 0 for the whole code. Bits 19:16
                 verification code tolerance in half chips, 0 for 2. Bits
                 31:20 reserved.
``param[3]``     bits 7:0 sample delay D in ticks. Bits 31:8 reserved.
``param[4..7]``  reserved, ignored
================ ============================================================

The words are registered where they enter ``kg_acq``, so a change takes
effect one cycle after it reaches the port.

The testbench uses shifts of 0, 1, 2 and 2. With a decimated noise of
6 LSB per component, the mean cell is then about 45,000 per 1 ms round, and a
strong satellite stays clear of the 24-bit limit for a few rounds.

Events
------

======================== ====================================================
Event                    Pulse
======================== ====================================================
``events.job_done``      with ``result_valid``
``events.queue_full``    a host job offered to a full queue is refused
``events.load_dropped``  a job asked for a load and was not verified
======================== ====================================================

Timing
------

A job spends the following, in cycles unless stated:

* time link: up to one sample period, then 16 + 20 + 3
* each dwell: 4 for planning, 19 for the slot rates, at least 512 for the
  preroll, then the wait for S0 (up to 64 samples, and up to A more in a
  verification dwell), then R N + 2 L - 1 samples, then at least 16 to
  drain and 18 for the threshold
* result to load command: 3, one sample period, 17 and 2, then the command
  handshake

In ``make test-acq_unit`` a cold job with one batch, T = 1 ms, R = 2 and
three verification dwells of which two are needed took about 721,000 cycles
(7.5 ms) from submission to result at 32 lanes.

Detection losses
----------------

The detection reference takes the C/N0 less three losses: the correlation
loss of the E1 front end's 16 MHz band limit, the loss of the decimator for
that band-limited signal, and the quantization loss of this datapath. The
first comes from the reference thesis, section 3.6.1: its correlation-loss
integral of the normalized BOC power spectral density over the double-sided
bandwidth. The test code is BOC(1,1), for which the integral over 16 MHz keeps
0.962 of the power, a loss of 0.168 dB (the script evaluates it on a 8 Hz
grid). The thesis's table value of 0.5 dB at 16 MHz is for the MBOC(6,1,1/11)
signal and does not apply to a BOC(1,1) test code. The other two losses are
derived here.

The decimator has no loss of its own. Its impulse response is a box one
quarter chip long, which is also the pulse of one replica sample, so the
decimator followed by the ±1 replica correlates the input with the
unfiltered BOC(1,1) waveform of the cell. For an unfiltered code on the cell
this is the matched filter, and the loss is 0 dB. When signal and noise have
passed the same band limit, the correlation keeps the in-band part of the
code's power, and the noise in the sum is the noise density times that same
in-band power, so the SNR falls by exactly the in-band fraction. That is the
correlation loss, which is already counted, so the decimator adds 0 dB. The 5
and 6-tick widths of the decimated samples do not change this, because an
on-cell code changes quarter chip on the same ticks.

The quantization loss is 0.154 dB:

============================================ ========= =====================================
Source                                       Loss      Derivation
============================================ ========= =====================================
requantized samples, 2.5 LSB noise           0.061 dB  squared signal gain of the quantizer
                                                       over its output power
32-entry carrier table, over a full cycle    0.028 dB  squared mean gain over mean c^2 + s^2
wiped samples rounded to 6 bits              0.065 dB  10 log10(1 + 21.25 / 1,399)
============================================ ========= =====================================

The wiped samples carry a noise variance of 6.278 x 24 / 4.092 x 38 = 1,399
(the requantized sample variance, the mean width of a decimated sample and the
mean c^2 + s^2 of the table), and dropping four bits adds a rounding variance
of (2^8 - 1) / 12 = 21.25. Dropping five bits would cost 0.26 dB, more than
the 0.2 dB we allow, so the lanes take 6-bit samples. The half LSB of rounding
bias cancels in every sum, because the BOC(1,1) replica has zero mean over
each chip. The decimated sums lose nothing further, because they are exact
sums of the requantized samples.

Lane storage
------------

Each lane holds sixteen complex 20-bit sums, 640 flops, and 163,840 flops for
256 lanes (26-bit sums of 12-bit samples needed 212,992). A slot word reads
its slot's sum through a 16-way multiplexer, adds the signed wiped sample and
writes it back, so only that slot's 40 flops are loaded. A ring that turns
once per slot word needs no multiplexer, because its head is always the
current slot, but it loads all 640 flops on every slot word. We synthesized
one lane of each kind at these widths with Yosys (``read_slang``, ``synth``,
``dfflibmap`` and ``abc`` on the typical SG13G2 standard-cell liberty):

=============== ======= ======= ============ ============== ====================
Lane storage    Cells   Flops   Area (um^2)  Flops loaded   256 lanes: cells,
                                             per slot word  area (mm^2)
=============== ======= ======= ============ ============== ====================
ring            1,648   641     46,253       640            421,888, 11.84
indexed         2,702   641     51,000       40             691,712, 13.06
=============== ======= ======= ============ ============== ====================

Indexed storage is 10 % larger, mostly in the read multiplexer, but it loads
a sixteenth of the flops, and the array works on every slot word of a dwell.
We use indexed storage. Neither variant has a clock gate, so a flop that is
not loaded is held by a multiplexer in both. The per-lane figures were scaled
by 256 and do not come from a synthesis of the whole block.

Limits
------

* The decimator follows the job's centre, and the replica follows the rest of
  a dwell's code Doppler in whole quarter chips. A satellite away from the
  job's centre (the outer groups of a cold search) therefore sits up to an
  eighth of a chip from the lanes between two steps, as on a fixed-rate
  stream. A slot away from the dwell's centre keeps the code Doppler of its
  offset, about 0.22 quarter chip over 16 rounds of 4 ms in the outer slots.
* Search dwells start without regard to the code epoch, so a round of
  T = 4 ms contains a secondary chip boundary of the signal. When the two
  chips differ and the boundary falls a fraction x into the round, the
  signal keeps (2x - 1)^2 of its power on its own slot, 4.8 dB less on
  average over x. This lowers detection but does not move the reported
  Doppler, which verification refines.
* The replica, and with it the load command, follows the code Doppler of
  each dwell's centre rate, not that of the reported slot. After a
  verification dwell the two differ by at most half a quarter step.
* The time link is taken once per job against the nominal rate. The code-rate
  word is exact to about 1.6 x 10^-4 of the code Doppler (681 / 2^20 for
  1 / 1,540), which moves a satellite at the job's centre by about 0.002
  quarter chip per second of job at 5 kHz.
* The testbench runs with D = 0 only, because its source stamps every
  decimated sample with its own tick.
* The unit tests run one directed case each. The false-alarm rate, the
  detection probability and the detection under code Doppler are measured by
  ``make test-acqv_false_alarm``, ``make test-acqv_detect`` and
  ``make test-acqv_doppler`` (see doc/verification.rst).

Testbench
---------

``dv/tb/acq/tb_acq.sv`` drives a decimated source with a satellite planted on
a cell (code phase on a lane, Doppler on a slot) and Gaussian noise of 6 LSB
per component, and a code RAM behind an arbiter with random delays and other
readers' responses on the bus. ``make test-acq_unit`` runs at 32 lanes:

* a cold search that must detect and verify the planted cell, with its load
  checked against the planted receiver-time code phase at the apply tick
  (within a quarter chip) and the whole map read back, whose mean, threshold
  and largest cell must match the registers
* a cold search over two batches and two Doppler groups of 2 ms dwells with
  the satellite in the last dwell of the plan, which must be found on its
  cell and refined to a quarter step
* aided searches with the true cell at window offsets 0, -1, +1, -4, +5 and
  -6, each detected on the true cell
* an aided search with no verification whose read-back window must give the
  engine's zig-zag detection, and in which four map cells (the signal cell and
  three noise cells) must equal, bit for bit, the values the testbench
  computes from its logged samples by the rules of this section, using S0 and
  O read from 0x1005 and 0x1006
* a satellite lost after the search dwell, which must be detected, not
  verified, and produce no load but a ``load_dropped`` event
* a full queue, where the ninth waiting host job is refused with one
  ``queue_full`` event, a channel job waits for space, and all results come
  back in queue order
* a reset in the middle of a dwell, with every port quiet in reset and closed
  in the first cycle after it, followed by an aided job that must detect its
  satellite, whose first replica restart meets words still in flight

``make test-acq_full`` runs the cold case alone at 256 lanes.

``dv/tb/acq/tb_acq_decim.sv`` replays full-rate samples into ``kg_fe_decim``
with code-rate words that change between jobs, and ``make test-acq_decim``
compares every sum with the model's decimator (see the kg_fe section).
The acquisition testbenches above replay the model's own decimated stream,
which follows the job's code rate where a test needs it (``acqv_detect``,
``acqv_doppler``), and check the word on ``decim_code_rate`` of every job
against the model.
