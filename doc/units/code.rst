kg_code: code memory and slot replica sources
=============================================

kg_code has two halves. ``kg_code_mem`` is instanced once in ``kg_top`` and
holds the E1 code RAM (8192 x 32), the secondary-code RAM (256 x 32) and the
LFSR tap table, each RAM behind its own round-robin arbiter. ``kg_code_slot``
is instanced once per channel slot inside the correlator engines. It follows
the slot's prompt chip K and shows the pilot and data chips at K-1, K and K+1
with the pilot secondary chip, taking E1 chips from the code RAM and E5a chips
from its own LFSR pairs. The four slots of an engine share one LFSR seek,
``kg_code_seek_share``, which the engine instances next to them. The RAM layouts and the LFSR definition are those of
the interface specification (Code sources).

=========================== ====================================================
Module                      Contents
=========================== ====================================================
``kg_code_mem``             both RAMs, host request register, tap table,
                            response pipeline
``kg_code_arb``             two-level round-robin arbiter, used for each RAM
``kg_code_slot``            chip index, LFSR pairs and wrap states, output
                            registers
``kg_code_e1_reader``       E1 word entries and the slot's code-RAM reads
``kg_code_seek_share``      one seek for the four slots of an engine, request
                            queue and the last seek result of each slot
``kg_code_seek``            eight-steps-per-cycle LFSR seek
``kg_code_sec``             secondary-code buffer and the slot's secondary reads
=========================== ====================================================

Code memory
-----------

Arbitration
~~~~~~~~~~~

Every reader raises ``rd_valid`` with ``rd_addr`` and holds both, unchanged,
up to and including the cycle in which its ``rd_grant`` is high. It may raise
its next request in the cycle after the grant. The host takes one more arbiter
id, above the readers (id ``NumReaders`` on the code RAM, id ``NumSecReaders``
on the secondary RAM).

A single round robin over 66 requesters would be too deep for one cycle at
96 MHz, so the arbiter works in two levels. Requesters are split into groups
of eight by id (ids 0 to 7, 8 to 15, and so on), each with its own round
robin. A second round robin over the groups that have a request picks one
group per cycle, and that group's winner goes into the issue register, whose
requester sees ``rd_grant`` in the next cycle. The issue register holds the
grant vector already decoded, and both round robins find their winner with a
log-depth prefix OR rather than a chain. A group's pointer moves only when
the top round robin serves the group. Because requests stay at the
requesters until the grant, the issue register holds ids only, and its
member is masked from its group's round robin in the grant cycle.

The grant cycle is also the RAM access. The word read in grant cycle g is
broadcast in cycle g+2 on ``rsp_valid``, ``rsp_id`` and ``rsp_data``, so a
reader knows its response is exactly two cycles after its grant. At most one
grant is given per cycle and per RAM, and responses leave in grant order.
Both RAMs have their output register (``OutReg`` of ``kg_ram_sp``), and
``rsp_data`` and ``sec_rsp_data`` are driven straight from it. The 8192 x 32
macro takes 9.26 to 9.66 ns from clock to output at the slow corner, which
leaves no room for any gate before the next register.

Wait bound
~~~~~~~~~~

With N requesters (readers and host) there are G = ceil(N/8) groups. A request
raised in cycle t is granted by cycle t + 8·G at the latest. From cycle t
until it reaches the issue register the request is eligible in its group, so
the group takes part in the top round robin in every one of those cycles and
is served at least once in every G cycles, the first time by t + G - 1. The
group's pointer moves only on a service, so at most seven other members are
served ahead of the waiting one, which is served in the eighth service, by
t + 8·G - 1, and granted in the next cycle. ``make formal`` proves the bound
at 10 and 17 requesters. The group winners are not registered between the
levels on purpose. A request that meets an empty register would lose a cycle
there, and the bound would become 8·G + 1.

============================ ========== ======= ========== ==========
Arbiter                      Requesters Groups  Bound      Measured
============================ ========== ======= ========== ==========
code RAM, shipped (64 ch.)   66         9       72 cycles  71 cycles
secondary RAM, shipped       65         9       72 cycles  71 cycles
code RAM, 8 channels         10         2       16 cycles  15 cycles
secondary RAM, 8 channels    9          2       16 cycles  10 cycles
============================ ========== ======= ========== ==========

The measured column is the longest wait of any requester in ``make
test-code_mem``, where every reader requests in every cycle it may and the
host reads and writes at the same time. The testbench fails on any wait above
the bound. The E1 readers need two reads per 32 chips, about one read per
1,500 cycles and slot at the nominal chip rate, so the bound leaves a margin
of about twenty.

Host access
~~~~~~~~~~~

``host_req`` is a valid/ready port that holds one request at a time.
``host_req_ready`` is low while the request register is full, during reset and
in the first cycle after reset is released. The request joins the arbiter of
the RAM its address decodes to. Tap-table and unmapped addresses join the
code-RAM arbiter. A write takes effect in its grant cycle and gives no
response. A read is answered by ``host_rsp_valid`` with ``host_rsp.data``
three cycles after its grant, one cycle later than a reader, because the
selection between the two RAMs and the tap table follows the RAM output
registers. Since the host is one requester among the readers, its wait has
the same bound, and a read is answered at most 8·G + 4 cycles after it was
accepted (20 cycles measured at the shipped size by ``make
test-code_mem``). The host sees its own accesses in order, because the next
one is accepted only after the grant of the previous one.

=================== ============================= ==================================
Word address        Contents                      Notes
=================== ============================= ==================================
0x0000 - 0x1FFF     code RAM word 0 to 8191       {code slot, code, word}
0x2000 - 0x20FF     secondary RAM word 0 to 255   {code slot, pilot/data, word}
0x2100 - 0x2107     LFSR tap table entry 0 to 7   bits 13:0 mask A, 29:16 mask B
all others          none                          writes ignored, reads return 0
=================== ============================= ==================================

The tap table drives ``lfsr_taps_a`` and ``lfsr_taps_b`` directly from flops.
It resets to all-zero masks, which are harmless but give no usable code, so
software writes the entries before it starts an E5a channel. Bit 0 of every
mask in use must be set, as it is in every maximal-length mask, because the
slots step their registers backward. The RAMs are not cleared by reset.

When a host write and a reader's read meet on one word, the order of their
grants decides which word the reader gets. Software stops the channels of a
code slot before rewriting it, as the interface specification requires.

Reset
~~~~~

Reset empties both arbiters, the host register and the response pipeline, so
no response from before the reset appears after it, and clears the tap table.
RAM contents are kept.

Slot replica source
-------------------

Ports
~~~~~

The slot's ports follow its instances in the correlator engines.

============================ ===== ================================================
Port                         Dir   Use
============================ ===== ================================================
``prep_code``                in    code fields of the pending load or start
                                   (``kg_code_cfg_t``), taken with ``prep_valid``
``prepared``                 out   code fields of the last preparation
``running``                  out   code fields of the last load, which the slot
                                   runs on
``taps_a``, ``taps_b``       in    tap masks of the entry ``running.lfsr_set``
``prep_valid``               in    one-cycle pulse, a load to ``prep_chip``,
                                   ``prep_over`` and ``prep_sec`` with
                                   ``prep_code`` is pending
``prep_chip``                in    chip index of the load modulo *L*
``prep_over``                in    whole code lengths the load's chip index
                                   lies above ``prep_chip`` (0 to 4)
``prep_sec``                 in    secondary index of the load
``seek_rsp``                 in    this slot's result from the shared seek:
                                   done flag, registers at the prepared chip and
                                   at the last chip
``prep_done``                out   the last preparation is complete
``load``                     in    move to the prepared chip now
``step``                     in    K moves to K+1 (L-1, or any chip beyond the
                                   code, goes to 0)
``step_back``                in    K moves to K-1 (0 wraps to L-1)
``sec_index``                in    current pilot secondary index
``pilot_chips``              out   pilot code bits at K-1, K, K+1 (bit 0 is K-1)
``data_chips``               out   data code bits at K-1, K, K+1
``sec_chip``                 out   pilot secondary bit at ``sec_index``, 0 for a
                                   zero length
``window_ok``                out   the outputs above are right for the current K
``rd_*``, ``rsp_*``          both  code-RAM reader, id ``ReaderId``
``sec_rd_*``, ``sec_rsp_*``  both  secondary-RAM reader, id ``SecReaderId``
============================ ===== ================================================

Timing
~~~~~~

All outputs are registered. A ``step``, ``step_back`` or ``load`` in cycle c
shows in the outputs from cycle c+2, inside the four cycles of a tick, and a
change of ``sec_index`` shows one cycle after it. A ``step`` together with a
``step_back`` is the step first, then the step back, which leaves K where it
was unless the step goes to chip 0. A ``load`` together with a ``step`` or
``step_back`` applies the load first, so the slot ends one chip after or
before the prepared chip. ``prep_valid`` and ``load`` never come together,
and a ``load`` must find ``prep_done`` high (an assertion checks both).

Chips beyond the code
~~~~~~~~~~~~~~~~~~~~~

A load command carries a 14-bit chip index, which may lie at or above the
code length *L*. The NCO keeps that index and ends the epoch at its next
carry, so the slot follows the NCO with two values: K, the index modulo *L*,
and the number of whole lengths above it, which the preparation takes from
``prep_over`` and the load installs. While that number is not zero, the slot
shows the window of K as usual, a ``step`` goes to chip 0 and clears the
number, and a ``step_back`` from K = 0 goes to *L* - 1 and lowers the number
by one. A ``step`` with a ``step_back`` therefore ends at *L* - 1 with the
number cleared. For example, an E5a load at chip 10,806 arrives as K = 576
with one length above, shows chips 575 to 577, and its first step loads the
seeds for chip 0. An assertion checks that ``prep_chip`` is below *L* and
that ``prep_over`` times *L* plus ``prep_chip`` fits 14 bits.

E5a needs nothing more, because the seeds and the wrap state are at hand.
An E1 slot needs the words of chip 0 and its neighbours at once, so its
preparation also reads words 127 and 0 (see below).

The slot copies ``prep_code`` into ``prepared`` with ``prep_valid`` and
``prepared`` into ``running`` with ``load``. Nothing else changes either, so a
configuration commit never reaches a running slot's code. The engine takes
the seek's seeds and tap masks from ``prepared`` and the running tap masks
from ``running``.

``prep_done`` is low from the cycle after ``prep_valid`` until the prepared
words, the seek and the secondary words are all in, and then stays high
through the load until the next ``prep_valid``. Before the first preparation
after reset it is low.

E1 code reader
~~~~~~~~~~~~~~

The reader has eight entries, each holding one code-RAM word of E1-C (pilot)
and the matching word of E1-B (data), named by code slot and word number.
They form four pairs.

==================== ======== ==================================================
Pair                 Entries  Holds
==================== ======== ==================================================
running pair         0, 1     words of the running position
prepared pair        2, 3     words of the pending load's chip
prepared wrap pair   4, 5     words 127 and 0 of the prepared code slot, for a
                              preparation beyond the code
running wrap pair    6, 7     copy of the prepared wrap pair, made by a load
                              beyond the code for the running position
==================== ======== ==================================================

A load never disturbs the running channel, and a loaded channel starts with
its words in place. The running entries are named with the running code
slot and the prepared ones with the prepared code slot, so a load to another
satellite reads the new code while the old run still correlates with the
old one. A response fills every entry of the first three pairs that names
its word, and never the running wrap pair.

The running pair holds the word of chip K-2 and the word after it. It moves on
only when K-2 enters a new word, and the freed entry is then filled with the
word after the new one. For example, when K steps from 33 to 34, chip 32
enters word 1, so the pair becomes words 1 and 2 and word 2 is read. Word 2 is
first needed by the early tap when K reaches 63, 29 chips later. Keying the
pair on K-2 rather than K keeps the late taps (down to K-1) in reach, and one
step back as well. The epoch wrap works the same way, because the word after
word 127 (which holds chips 4,064 to 4,091) is word 0, so chip 4,091 stays
readable while K is at 0 or 1.

A step back that takes K-2 back into the previous word retags the pair and
reads that word again. The window stays valid, because K-1 to K+1 are still in
the kept word. Only a second step back before that read completes would lower
``window_ok``, and steps back come from code slews, at least one dump apart.

The running code slot changes only with a load, which takes over the
prepared pair whole, and K moves by at most one chip per tick, so the running
pair always keeps at least one of its two words. An assertion
(``a_pair_kept``) checks this.

A preparation beyond the code (``prep_over`` not zero) also reads words 127
and 0 of its code slot into the prepared wrap pair, and ``prep_done`` waits
for them too. A load beyond the code copies the prepared wrap pair into the
running wrap pair. The first step from beyond the code (to chip 0, or to
*L* - 1 with a step back) takes the running wrap pair over as the running
pair, as a load takes the prepared pair, and a load together with that step
takes the prepared wrap pair directly. The running wrap pair changes only at
a load, which marks it empty when the load is not beyond the code. An
assertion (``a_run_wrap_kept``) checks this.

Because the preparation and the running position each have their own wrap
pair, a preparation never waits for the running position. For example, with
two loads beyond the code within one chip to different code slots, the first
position wraps on its copy of words 127 and 0 while the second preparation
reads its own. A position beyond the code at a code rate of zero may stand
still for any time, and a preparation beyond the code over it completes in
the usual time and can be loaded. A channel that stops may still get the
step of its last carry, and when that step wraps it takes the running wrap
pair like any other wrap, so the window stays right.

The reader makes one read at a time, running entries before prepared ones
and pilot before data. A read takes at most 76 cycles at the shipped size
(up to 72 to its grant, two to the response and one back to idle), so a word
pair takes at most 152 cycles and the running pair keeps up with any code
rate below 0.75 chip per tick, far above the E1 rate of about 0.043 chip per
tick. A preparation takes four reads, and eight beyond the code. The
prepared entries take their new names in the cycle after ``prep_valid``, so
the reader picks no read in that cycle, and its first read is for the new
preparation. Only a read already under way at ``prep_valid`` can come
first, so ``prep_done`` rises at most 9 x 76 + 2 = 686 cycles after
``prep_valid`` for a preparation beyond the code (5 x 76 + 2 = 382 cycles
for one within the code), plus 152 cycles for every word that the running
pair enters in the meantime. ``make test-code_slot`` measured at most 714
cycles for an E1 preparation with both arbiters fully loaded, and 570
cycles for a preparation beyond the code with no running read (674 and 577
in ``make test-code_slot_random``).

E5a LFSR pairs
~~~~~~~~~~~~~~

Each slot has four 14-stage registers (pilot A and B, data A and B). A step
forward is x' = {parity(x & taps), x[13:1]}. A step back recovers x =
{x'[12:0], x'[13] ^ parity(x'[12:0] & taps[13:1])}, which needs bit 0 of the
mask set. The chip at K is x_A[0] ^ x_B[0] and the chip at K+1 is x_A[1] ^
x_B[1]. The chip at K-1 comes from the back-step formula without stepping.

The code is truncated at 10,230 chips, well short of the register period, so
the neighbours across the epoch wrap cannot be stepped to. A step from chip
10,229 reloads the seeds, and the chip at K+1 while K is 10,229 is the seeds'
output. A step back from chip 0 loads the wrap state (the registers at chip
10,229), whose output is also the chip at K-1 while K is 0. The slot keeps the
wrap state from its last seek.

The seek in ``kg_code_seek`` starts from the seeds and steps all four
registers eight chips per cycle through the whole epoch. On the way it
captures the state at the prepared chip and the wrap state. Every seek
therefore takes the same 1,279 cycles (10,229 steps at eight per cycle). The
running registers keep stepping during a seek.

One seek serves the four slots of an engine. ``kg_code_seek_share`` sets a
pending flag for a slot whose ``prep_valid`` comes with ``prep_code.band``
E5a, and
whenever the seek is idle it starts the next pending slot in round-robin
order, with the seeds and tap masks of that slot's ``prepared`` code fields
and its prepared chip. The tap masks are
registered when the seek starts and held for the whole seek, because the
eight chained steps leave no time for the slot and tap-set selection in the
same cycle. A tap table write during a seek therefore reaches only the next
seek. At the end of the
seek it copies the target and wrap states into the slot's result and raises
the slot's done flag, which ``prep_done`` waits for. A new request from a slot
clears its done flag, and if that slot is being served its seek is abandoned
and queued again, so a result always belongs to the slot's last preparation.

An uncontended preparation takes the 1,279 cycles of the seek and four more
(queue, start, result copy and the registered ``prep_done``). A request can wait behind one seek from each of the other three slots, so the
bound is 4 x 1,282 = 5,128 cycles, well inside the 2,048 ticks (8,192 cycles)
between a load command and its apply tick. ``make test-code_slot`` checks this
bound on every E5a preparation.

A seek in every slot would cost 64 seek units. Synthesized on its own, one
``kg_code_seek`` takes 0.032 mm2 of standard cells (196 flops,
``make synth-kg_code_seek``), so 64 of them would take 2.05 mm2. One
``kg_code_seek_share`` for four slots, with the seek and the four result
registers, takes 0.073 mm2 (714 flops, ``make synth-kg_code_seek_share``),
and the 16 of them take 1.17 mm2. The result registers (112 flops per slot)
are needed in either form, because a result must wait for its load. The
saving is 0.88 mm2. kg_corr has not been synthesized at its shipped size yet
(see the README's known issues), so its share of kg_corr is not known, and
the seek is shared as the architecture places it.

Secondary sequencer
~~~~~~~~~~~~~~~~~~~

A pilot secondary code has at most 127 chips, so ``kg_code_sec`` keeps all of
it, up to four words, in flops. Any secondary index then reads its chip at
once, whether it changed at an epoch, by a slew or by a load. There are two
banks. The prepared bank is read at every ``prep_valid`` from the prepared
code slot and pilot secondary length, starting with the word of
``prep_sec``, and ``load`` copies it whole into the running bank, which the
chip output reads. A ``prep_sec`` at or above the length also reads the words
up to its own, so the index reads its bit (bit *j* mod 32 of word *j*/32)
until the epoch end returns it to 0, and after any step back below it. A channel that is loaded while it runs therefore keeps its
old secondary code until the load, even when the load names another code
slot. A read already under way when a new preparation arrives is discarded
and made again.

Window validity
~~~~~~~~~~~~~~~

``window_ok`` is low after reset until the first load. After that it is low
whenever any of the following holds:

* an E1 slot lacks the word of K-1, K or K+1 in its running pair,
* an E5a slot was loaded before its seek had finished.

A rewrite of the code RAM, the secondary RAM or the tap table under a
running channel is not detected. The first two must be followed by a new
preparation and load, and a tap table write changes the masks of every
running slot that names the entry.

Verification
------------

==================== ==================================================================
Test                 What it checks
==================== ==================================================================
``code_mem``         host writes and reads of every code and secondary word and all
                     tap entries, unmapped addresses, tap outputs; 20,000 cycles of
                     full load on both arbiters with host traffic, then random load,
                     a reset in mid-traffic and a host read right after it; every
                     response's id, data and cycle; the wait bound for every
                     requester. Run at the shipped size and at eight channels.
``code_slot``        eight slots (E1 and E5a, reader ids in eight different groups,
                     two groups of four sharing a seek as in an engine) on
                     a shipped-size code memory with random codes, secondary codes,
                     tap masks and seeds; steps at about 23.5 and 2.35 ticks per chip,
                     steps back (a quarter of them followed by a second one in
                     the next tick), secondary index jumps, loads at chip 0, L-1,
                     near the end and near word boundaries, loads over running
                     channels (some of them to another code slot), loads with a
                     step; one load in six beyond the code (a chip index of
                     up to 14 bits) and one in eight with a secondary index
                     at or above the length; steps with a step back in the
                     same cycle (one in four of the steps from beyond the
                     code, one in 64 of the others); about one preparation
                     in eight followed within 64
                     cycles by another over it, half of them to another code
                     slot; the other 57 readers idle for half
                     the run and flooding both arbiters for the other half; a reset
                     in mid-run. At the end every slot is prepared as an E1 slot and
                     held, the host rewrites the code RAM words of the prepared code
                     slots, and the same preparation is made again at the same chip
                     and loaded.
                     In every slot cycle of an active slot, ``window_ok`` must be high,
                     all seven outputs must equal the testbench's reference for the
                     code fields of the last load, and ``running`` must equal those
                     fields. After a second step back within 1,000 cycles of the
                     first, ``window_ok`` may be low until it first rises again,
                     which must come within 20,000 cycles.
                     A preparation beyond the code over an active E1 position
                     still beyond the code must raise ``prep_done`` within
                     686 cycles of its ``prep_valid``, and 152 cycles more for
                     every word that the running pair has entered since its
                     load (see E1 code reader). A directed part follows the
                     random run on six E1 slots (table below), with the
                     other readers flooding both arbiters.
                     Every secondary read of a slot must name the pilot words of
                     its last preparation's code slot, each at most once (the
                     words up to a secondary index beyond the length count
                     too), except a
                     request still waiting for its grant at the next
                     ``prep_valid``, which must keep its address.
``code_mem_random``  ``code_mem`` at the shipped size with random grant latency
``code_slot_random`` ``code_slot`` with random grant latency
==================== ==================================================================

In the directed part every slot is loaded beyond the code and then
prepared beyond the code again over that running position. Each new
preparation is loaded once ``prep_done`` is seen, and its position is
checked through its own wrap.

===== ========================================================================
Slot  Directed case
===== ========================================================================
0     The preparation, to another code slot, comes one slot cycle after the
      load, and the position runs on through its wrap with every window
      checked.
1     As slot 0, but the channel stops before its wrap with a last step that
      wraps in the stop's cycle. The window after that step must be right.
2     The position stands still (code rate zero) for 10,000 cycles before
      the preparation, to the same code slot, which is loaded over the still
      position.
3     As slot 2, to another code slot.
4     As slot 3, but the position stands still for 2,000 cycles more after
      ``prep_done``, then wraps and runs 36 chips into the code, every
      window checked, before the load.
5     The position sits at chip 0 one length beyond the code, and after the
      preparation, to another code slot, it steps back into the code.
===== ========================================================================

The random grant latency tests compile ``dv/tb/code/tb_code_arb_random.sv``
in place of ``kg_code_arb``. It gives every request a grant cycle drawn at
random from those of t+1 to t+8·G that no other request holds, so every
latency from one cycle to the bound occurs and the grants of different
readers come in every order. The response pipeline and the host path are
the RTL's. The testbench fails if any latency from 1 to 8·G was never drawn.

The reference in ``tb_code_slot`` reads E1 chips directly from its copy of the
RAM image and builds each E5a sequence by stepping the two registers forward
from the seeds, chip by chip, so steps back, the wrap state and the seek are
checked against a plain forward sequence.

=========================================== ================= ====================
Result (seed 1)                             ``code_slot``     ``code_slot_random``
=========================================== ================= ====================
window checks (E1, E5a)                     3,008,428 and     1,921,835 and
                                            1,464,421         2,542,710
epoch wraps forward (E1, E5a)               2,564 and 84      1,457 and 184
epoch wraps backward (E1, E5a)              2,376 and 14      1,343 and 44
loads at chip 0 (E1, E5a)                   60 and 17         48 and 30
loads at chip L-1 (E1, E5a)                 65 and 11         28 and 28
loads beyond the code in the random part    77 and 9          44 and 13
(E1, E5a)
steps from beyond the code to chip 0        83 and 8          50 and 11
(E1, E5a)
steps back across chip 0 beyond the code    11                8
secondary indices loaded at or above the    57                47
length
steps with a step back in one cycle         11,689            17,887
preparations beyond the code over a         6 (5)             6 (5)
running position beyond the code (to
another code slot)
of these, done while that position was      3                 3
still beyond the code
how those positions left the end of the     2 (1), 1, 1, 2    2 (1), 1, 1, 2
code: wrap (after ``prep_done``), stop,
step back, the new load
longest of these preparations (with no      714 (570) cycles  674 (577) cycles
running read)
least margin of these to their bound        116 cycles        109 cycles
loads of another code slot over a running   150               123
E1 slot
E1 second steps back at a word edge         14                9
preparations over a pending one (to         60 (26)           55 (29)
another code slot)
preparations that met secondary words       22                39
still to read
secondary reads                             1,101             1,100
repeated E1 preparations loaded after the   8                 8
code RAM rewrite
longest preparation (E1, E5a)               714 and 3,845     674 and 3,842
                                            cycles            cycles
=========================================== ================= ====================

The six preparations over a running position beyond the code in each run
are those of the directed part. The random part made none at seed 1,
because it needs a second preparation beyond the code within one chip of a
load beyond the code.

We also built ``tb_code_slot`` as ``make test-code_slot`` does, on a copy of
the RTL whose reader makes a preparation beyond the code wait while an
active running position is still beyond the code. It fails with 8
errors: the preparations over the still positions of slots 2, 3 and 4 and
over the stopped position of slot 1 miss their bound, slots 2 and 3 are
given up, the window after slot 1's stop is invalid, and the end of the run
reports required cases missing, because no preparation finished while its
running position was still beyond the code.

Not covered here: the slots inside a correlator engine, the acquisition
reader, a tap table write under a running E5a channel, and a bound on the
time of the other E1 preparations, which are only measured.
