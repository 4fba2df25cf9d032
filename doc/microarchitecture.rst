Microarchitecture
=================

This note fixes the contracts between the units of tn_l1d: which unit drives
each internal port, in which pipe stage, and what the receiver may assume.
What is seen at the ports of tn_l1d is specified in interface.rst. Types and
widths are those of ``tn_pkg``.

Units and pipes
---------------

Four pipes read the tag array and the line state. Each pipe has its own tag
copy, so it never waits for another pipe's tag read.

=========  ========  ================================================================
pipe       tag copy  users, in priority order
=========  ========  ================================================================
LP0, LP1   0, 1      replays from the load tracking table, then core loads
S          2         snoops, scrubs, store drains (clean-before-write is part of a drain)
M          3         installs, tag repairs, ownership probes, prefetch probes
=========  ========  ================================================================

tn_tag owns the S and M pipes: their stage registers, arbitration, interlocks,
tag and state reads, state writes, victim choice, and the data array's pipe
ports. The other units present requests and observe results on the ports below.

Load pipes
----------

tn_lsu owns C0 to C4. A request is accepted in C0 when valid and ready are
both high.

======  ==========================================================================
stage   ports
======  ==========================================================================
C0      ``lp_tag_req_o`` (set and tag) addresses the port's tag copy
C1      ``lp_tag_rsp_i`` (hit, way, effective state, parity error, set blocked);
        ``lp_rd_req_o`` (bank, row, word) to the data array;
        ``lp_bank_busy_i`` from the data array; ``lp_miss_req_o`` for every
        load in C1, so that the miss CAM can search in parallel with the tag
        compare; ``fb_rd_req_o`` for an uncached load replayed from its slot
C2      ``lp_rd_rsp_i`` (raw word, single and double error); ``lp_miss_go_o``
        when the load missed and is not replayed for another reason;
        ``lp_miss_rsp_i`` answers a go in the same cycle; ``fb_rd_rsp_i``
C3      response on ``ld_rsp_o``; ``lp_cor_data_i`` holds the corrected word;
        ``lp_pclr_o`` for a demand hit; ``lp_poison_o`` for a double-bit error;
        ``pf_train_o``
C4      correction lane ``ld_cor_o``
======  ==========================================================================

tn_tag reads the line state of a load's set in C0, with the state writes of C0
applied, and registers it. The effective state in C1 is therefore the one that a
read of the line state in C1 would give. The row is selected from the state
registers first, and the writes of C0 are then applied to the selected row
alone. The writes that arrive late in the cycle (the eviction at M2 and the
retires behind it) thus reach the row register through a few gates, not through
the set multiplexer. A commit or abort pulse in C0 is applied to the row as to
the array, and a pulse in C1 is applied when the row is read, as for every other
reader of the effective state. tn_txn's decision of the same cycle reaches
neither.

``lp_bank_busy_i`` is high when the S or M pipe reads the bank in this cycle,
or, for port 1 only, when port 0 reads another row of the same bank. Two loads
to the same row share the read.

A load with a single-bit error gives no response in C3. It returns in C4 on the
correction lane, and tn_lsu asks for a scrub on ``scrub_req_o``.

A load with a double-bit error answers ``LDERR_UNCORR`` in C3 and reports
``ERR_ECC_UNCORR`` on ``err_o`` with its address cut to the line (offset bits
zero), as the S and M pipes report it. A misaligned load reports its own byte
address. The report goes with the ERROR response, whether the load came from
the core or is a replay from the table, so every load is reported once. A
replay that must run again has no error, and a squashed or stale load has no
response and no report.

The load also raises ``uncorr`` in C3 against every thread whose read or write
set holds the line. C1 takes the threads from the effective state of the hit
way (``r``, and ``owner`` when ``w`` is set) into ``txn_sets``, and C1 and C2
add the thread of a retire of the same set and way (``ret_rset``) and clear a
thread at its commit or abort pulse, as tn_tag_rwtrack does for the S and M
pipes. C3 adds a retire of its own cycle and keeps only active threads. These
requests set ``own_pipes`` like the load's own ``uncorr``, and since their
target is active in C3 and has not ended a transaction since C1, tn_txn never
drops them. No field of tn_tag is added for this. A transactional store that
drains into the line between C1 and C3 is not added, so such a W line is not
seen by that load.

Suspended loads
~~~~~~~~~~~~~~~

A load with ``susp`` set is a plain load with one more check. A core load with
both ``txn`` and ``susp`` has ``txn`` cleared in C0 and runs as a suspended
load. It raises ``susp_txn`` on ``txn_ev_o`` in C1, against the state that C1
reads, and counts once in ``EV_BAD_TXN``, never also as a transactional load
without a transaction. A pipe can therefore raise ``susp_txn`` for its C1 load
beside ``no_txn_access`` or ``uncacheable`` for its C3 load, and tn_lsu counts
the two apart. A squash after C1 does not withdraw the request.

While a transaction is active, C1 checks a cached suspended load against the
transaction's data with two signals it already has: the W bit of the hit way's
effective state, and ``txn_overlap`` from the store merge buffer's lookup,
which is high when a live transactional entry holds any byte of the load. A
load that meets either is answered REPLAY with ``RPL_TXN`` and counted in
``EV_RPL_TXN``. The check comes after the tag parity and blocked-set replays,
because it needs a trustworthy tag answer, and ahead of the partial-overlap
replay, the miss and the forward. A suspended load fully covered by a
transactional entry on an absent line is therefore replayed at once and does
not wait on that entry's ownership MSHR.

The abort request ``susp_conflict`` is raised in C3, beside the poison and
uncorrectable requests, for a load with ``nonspec`` set, whether it comes from
the core or is replayed from the load tracking table. A table replay that
meets the transaction's data is answered REPLAY with ``RPL_TXN`` and its entry
is freed (see Two threads, Load tracking table). A load that has only a line
held in W and no transactional bytes of its own is replayed all the same,
because the state gives no byte detail.

The table keeps ``susp`` and ``nonspec`` in each entry, so a replay after a
fill runs with the flags of the core's request. A suspended load has
``exec_txn`` clear, so its retire never sets R, and the table asserts this.

C1 of a core load's first issue judges ``txn`` against ``txn_i[thread].active``
and gives ``exec_txn``. The entry keeps it, and every table or fill buffer
replay takes ``exec_txn`` from the entry (``ltt_replay_t.exec_txn``) instead of
judging ``txn`` again. C1 of a replay only clears it when the transaction is no
longer active, so a replay can turn plain but never transactional. A reissue by
the core, noticed loads included, comes through C0 as a new request and is
judged anew.
Uncached suspended loads are not checked. They read no line state, and any
overlap with a buffered store already replays them with ``RPL_SMB``.

Misses and the load tracking table
----------------------------------

``lp_miss_rsp_i.result`` tells what a go did:

============  ===================================================================
result        meaning for the load
============  ===================================================================
ALLOC         a new MSHR was taken; the load waits on it (MISS)
MERGE         the line has an MSHR in flight, an Upgrade included; the load waits
              on it (MISS)
FILLING       the line is in the fill buffer; the load waits on the slot (MISS)
FULL          no free demand MSHR (REPLAY, MSHR full)
MERGE_FULL    the MSHR or its slot has ``MergeMax`` waiting loads already
              (REPLAY, merge full)
WB_WAIT       the line has a writeback entry or an unacknowledged victim notice
              (REPLAY, writeback)
============  ===================================================================

When port 0 and port 1 go on the same line in the same cycle, port 0 allocates
and port 1 merges.

Four events between tn_mshr and tn_lsu follow a fill through the fill buffer,
each naming a slot:

==================  =======  ==========================================================
port of tn_lsu      driver   pulse
==================  =======  ==========================================================
``mshr_done_i``     tn_mshr  an MSHR's last beat has landed in the named slot
``slot_ready_i``    tn_mshr  the slot's line has been installed, or its uncached data
                             is in the slot
``slot_done_o``     tn_lsu   every load that waited on the slot has read the line or
                             been answered
``slot_acked_i``    tn_mshr  the slot's fill acknowledgement has left, and the slot is
                             free
==================  =======  ==========================================================

At ``mshr_done_i`` every load waiting on the MSHR starts to wait on the slot.
For a fill, ``slot_ready_i`` comes in the cycle of ``inst_done_o``, which is
also the cycle of the tag write, unless an earlier announcement is still
queued. In that case the slot waits in ``SL_READY`` and is announced from a
register, one slot a cycle. The table then replays every load waiting on the
slot, ahead of core requests. ``slot_done_o`` pulses once for every
``slot_ready_i`` (at once if no load waited). Only then does tn_mshr send the
fill acknowledgement, and ``slot_acked_i`` pulses in the cycle in which tn_fabric
takes it from the SRSP register.

Each woken entry holds its slot from the wake-up until its replay has passed
C1 on a path that reads the line or answers the load. C1 also decides whether
the replay is sent back to run again (``RPL_BANK``, ``RPL_TAG``,
``RPL_INSTALL``). Such a replay reports itself in C2 and C3 on ``rerun_o``, so
the hold goes on through those stages and then stays in the entry, which is
replayed again behind the core's requests like any other retry. The hold ends
when the load is answered, retired, squashed or replaced by a new load with
its LQ id, and at reset. Ending the hold after C1 for a replay that reads the
line keeps the fill buffer's turnaround, and with it the streaming fill rate,
as it was.

The table picks at most one replay per port and cycle:

* A woken entry that has not been sent back goes first, the lowest LQ id of
  the port.
* Otherwise a retry is picked, once the port has been left to the core for
  three cycles since the last retry. The retries that still hold a slot go
  ahead of the rest. Within that group the pick takes the first entry at or
  after the LQ id that follows the last retry picked on the port, so no entry
  of the group is picked twice while another waits.

An uncached load whose token is due counts as a retry that holds no slot.

A woken replay must not wait on anything that waits on the acknowledgement. The
Upgrade of a store to the line is sent only after the acknowledgement, so the
replay of a holding entry never takes ``RPL_SMB``. Every store that it meets in
the store merge buffer was taken after the load, except the oldest overlapping
entry when that entry covers the load, because the load was answered MISS and
not REPLAY. The replay forwards from that oldest entry if it covers the load,
and otherwise reads the line and leaves the younger stores out, which Load
values allows. The buffer's lookup gives the oldest overlapping entry of the
load's thread for this, and that is also the entry forwarded in the common case
of a single overlap.

No install evicts a line while its slot's acknowledgement is owed (see Eviction
point), so a woken replay normally finds its line. The line can still be
invalidated in between by the abort of a transaction that wrote it, or by a tag
that could not be repaired. The replay then misses, and the miss CAM answers
FILLING with the same slot, since the load is too late to join it. The table
gives up the hold, sets ``wait_ack`` and keeps the entry in ``LTT_WAIT_SLOT``
until ``slot_acked_i`` names the slot. The entry is then replayed as a retry,
misses again and takes a new MSHR, so its request leaves after the
acknowledgement. Waiting in the table avoids a loop of misses and replays that
would take a port every few cycles until the slot frees.

The table keeps a flag per slot, set at ``slot_acked_i`` and cleared at the
slot's next ``mshr_done_i``. A replay whose slot was freed in the cycle of its
miss answer or of its C3 write sees the flag and goes straight to READY, so no
entry waits for an acknowledgement that has already left. ``AckWaitMissed_A``
checks this in simulation.

A new load with the LQ id of an entry whose replay is in flight replaces the
entry, and the replay is dropped at C3 with no response and no write. The
replacement's own C3 write can come before, with or after the replay's C3,
depending on the cycle in which it was taken and on its port. The table keeps
the LQ id of each replay in C0 to C3 of each pipe, and marks it stale when a
core load of that LQ id is in C1 of either pipe or writes its result in C3. A
replay is stale in C3 when it was marked, when a core load of its LQ id is in
C1 in that cycle, or when its entry is no longer ``LTT_ISSUED``. A new load
taken in the cycle of the replay's C3 or later finds the entry answered and
executes again.

A load that finds a slot past its last point of joining (the cycle of the
install's ``inst_done_o`` or later) is answered FILLING too, but the slot does
not count it. When the slot has been announced already, a core load goes
straight into READY and holds back ``slot_done_o`` while the slot is armed. Its
replay hits, or misses again when the fill was declined or the line has been
lost. A table replay that finds an announced slot in this way holds nothing and
waits for ``slot_acked_i`` as above, because the slot will not bring its line
again.

A demand load that merges into a prefetch MSHR, or joins a prefetch's slot
before its install is done, promotes it. The MSHR hands its kind to
the slot at the last beat. The install request keeps the kind it had when it
was sent, so tn_mshr also drives ``slot_prefetch_o`` (one bit per slot) and M1
treats a fill as a prefetch only while both still say so. A promoted fill is
never declined. It may take a read-set way, or a write-set way after a capacity
abort. A load that joins in the cycle of the M1 decision or later is too late.
It is replayed at ``slot_ready_i`` like any other waiting load, and if the fill
was declined it misses again.

Prefetcher
----------

tn_pf takes one training a cycle from each load pipe in C3 and sends one probe a
cycle into the M pipe. Only the first issue of a cached core load trains it,
whatever the answer (HIT, MISS or REPLAY). Uncached loads never train it. The load tracking table marks an LQ id when its
load is told to replay and clears the mark at the next other answer, at retire
and at squash. We train this way because loads that replay while the MSHRs are
full come back long after younger ones, and a stride table trained on them sees
no stride at all.

Each stride entry holds the last line, the stride, a 2-bit confidence, the
number of strides already proposed past the last line (``ahead``) and the page
offset of the farthest of them (``front``). A training that matches the stride
moves the last line and lowers ``ahead`` by the number of strides it stepped, so
``front`` stays ``ahead`` strides past the last line. A training proposes new lines
continuing from ``front``, at most ``DEGREE`` of them, until ``ahead`` reaches
the entry's distance:

========== ===========================================================
confidence distance
========== ===========================================================
0, 1       nothing proposed
2          ``DEGREE``
3          ``PF_CTRL.DISTANCE``, and never below ``DEGREE``
========== ===========================================================

While the throttle holds the degree at 1 inside a transaction, the distance is 1
too. Proposed lines stay in the page of the training line, and a step into the
next page clears ``ahead``.

A confident entry with a stride of one line is trained differently, because
replayed loads still reach it out of order when a demand miss has to wait:

- a step forward of any length is a match, and ``ahead`` drops by its length;
- a step back is ignored;
- a training more than a stride field (64 lines) away is a strike, and only the
  fourth strike in a row lowers the confidence, so a load that waited long does
  not end the stream but a new stream elsewhere is still learnt.

A next-line candidate is dropped when a stride entry in the same cycle covers
that line, either with a new proposal or with one made before.

Note that a loop that starts again less than 64 lines behind a confident
unit-stride entry is not learnt until it passes the entry's last line, because
its trainings are steps back.

A probe that finds no free prefetch MSHR at allocation is dropped, and its line
is not proposed again. A distance far beyond what eight prefetch MSHRs can hold
therefore wastes probes. The reset value of ``DISTANCE`` (8) was chosen by
running ``stream_bw`` with distances from 5 to 20.

Stores
------

A store entering the store merge buffer for a line that may not be owned sends
an ownership probe (``own_probe_o``) into the M pipe. tn_tag answers every probe
in M1 on ``probe_rsp_o``. tn_mshr then takes a demand MSHR (Upgrade for S,
ReadUnique when absent, nothing for E or M) and answers tn_lsu on
``own_rsp_i``. A new entry on the line of the youngest entry does not probe. It
takes the youngest entry's ownership state as it stands after the events of
the same cycle, so that it cannot miss a completion reported in that cycle.
When that state is a probe still unanswered, the new entry waits for the same
answer. An ``own_rsp_i`` answer is therefore applied to the entry that probed
and to every younger entry on its line that waits for that probe, and an entry
that takes the state in the cycle of the answer takes the answer.
Uncached stores leave on ``unc_st_o``, and ``unc_st_done_i`` pulses at their
write acknowledgement.

Uncached loads are ordered against uncached stores by two counters in the
store merge buffer, modulo 32: ``unc_taken_o`` counts the uncached stores
taken and ``unc_sent_o`` those accepted on ``unc_st_o``. We use the contract
below between the buffer, the load pipes and the load tracking table.

* A core uncached load reads ``unc_taken_o`` in C1 as its token. If the token
  equals ``unc_sent_o`` and no earlier uncached load is waiting, the load
  sends its miss in C2 as before. Otherwise it is parked: no ``miss_go_o``,
  MISS in C3, and the table entry goes to ``LTT_WAIT_UNC`` with the token in
  ``wait_id``.
* A parked entry is picked like a retry once ``unc_sent_o`` equals its token
  and no uncached load taken before it is still open (see below). The replay
  carries ``unsent``, so it sends its miss instead of reading the fill buffer.
  If no MSHR is free, it returns to ``LTT_WAIT_UNC``. C1 ignores an overlap
  with cached store buffer entries for it, because they were all taken after
  the load. Waiting for such an entry could deadlock, since the entry can sit
  behind the uncached store that the load holds.
* From C2 of a parked load, and from C0 of its replay, until its result in C3,
  the load raises ``unc_hold_i`` while its token equals ``unc_sent_o``. The
  buffer then does not offer its head uncached store. Loads are pushed ahead
  of the uncached store in the MSHR allocation order, so a store offered in
  the cycle of the load's C2 still follows it.
* ``unc_sent_o`` never passes a waiting token, so at most 16 tokens are open
  and five bits are enough. A squash frees the entry and with it the hold.

Several loads can wait for the same token, so the table also keeps their take
order. An entry is open from the C3 write that parks a core load until the C3
write of the replay that sends it, or until the entry is retired, squashed or
written by another load. A replay that comes back to ``LTT_WAIT_UNC`` keeps its
place. One bit for each pair of entries (``later_q[i][j]``, i < j) records
whether entry j was parked after entry i. A park makes the entry younger than
every other, and of two parks in one cycle port 0's is older. Only the oldest open entry can be due, so at most one uncached
load is replayed at a time and the next one is picked only after the result of
the one before. Every parked entry whose token equals ``unc_sent_o`` raises
``unc_hold_i``, the oldest or not.

A core load parks whenever an uncached load is waiting in the table or on its
way through a pipe (``unc_wait_i``), so it never passes an older one. Two core
loads that are sent in one cycle go to tn_mshr's allocation order port 0
first, as the table's order has it.

Each entry keeps the ``susp`` flag of its store, and a store merges only into
a youngest entry with the same ``txn`` and ``susp`` flags. ``drain_req_o.susp``
takes the flag to the S pipe, which decides what a suspended drain does on a W
line. ``unc_st_o.susp`` carries it as well, although tn_mshr does not read it.
A store with both ``txn`` and ``susp`` is dropped and raises ``susp_txn``,
counted once in ``EV_BAD_TXN``. A misaligned store is reported as misaligned
only, whatever its flags, as for the other bad transactional stores.

Ownership completion
~~~~~~~~~~~~~~~~~~~~

An entry answered ``OWN_MSHR`` waits on its MSHR until tn_mshr reports that
the ownership request has completed. Every completion is reported, and there
is no time-out.

=========================  ================  ===============================  ====================
event                      tn_mshr port      when                             waiting entries
=========================  ================  ===============================  ====================
grant with data            ``mshr_done_o``   the cycle after the last beat,   wait on the slot
(ReadUnique, an Upgrade                      naming the MSHR and the fill
answered with data, or                       buffer slot
the reissued ReadUnique)
install of that slot       ``slot_ready_o``  after the install                become owned
dataless Upgrade grant     ``own_done_o``    the cycle after ``inst_done_o``  become owned
installed as M                               of an ``INST_UPGRADE`` with
                                             ``installed`` set
dataless grant that found  none              the fill acknowledgement keeps   keep waiting on the
no S copy                                    this L1 listed and the MSHR      same MSHR
                                             goes again as ReadUnique under
                                             the same id
=========================  ================  ===============================  ====================

A probe that reads its line as absent after the MSHR's last beat and before the
install finds no MSHR, but the miss CAM finds the line's fill buffer slot. The
RTL answers ``OWN_RETRY`` there, and the entry probes again until the probe
reads the installed line in E or M. The ``OWN_SLOT`` answer of the review
(DD-2) is not built. The retry loop cannot hang, because the slot is installed
without waiting for the buffer, but it spends M pipe slots.
An ``OWN_MSHR`` answer in the same cycle as ``mshr_done_o`` or ``own_done_o``
for that MSHR takes the event at once. A probe cannot merge into an Upgrade
after its ``own_done_o``. A probe that reads the line in S has left M1 before
the Upgrade's install can enter M0 on that set, so the report comes six cycles
after the probe's answer at the earliest.

``own_live_o`` has one bit per MSHR, high while it holds a ReadUnique or an
Upgrade. An Upgrade installed by a dataless grant stays in the MSHR table until
its fill acknowledgement has been sent, but its bit drops after the cycle of
its ``own_done_o``. Its bit is therefore still high in that cycle, and no
waiting entry can name it later. A lost S copy keeps the bit high through the
reissue as ReadUnique. ``st_idle_o`` is high only when the buffer is empty and
every bit is low.

A probe can still merge into an installed Upgrade whose line was evicted
before the fill acknowledgement. The buffer takes an ``OWN_MSHR`` answer that
names an MSHR whose bit is low, outside the cycle of its ``mshr_done_o``, as
``OWN_RETRY``, so the entry never waits on a completion that has already been
reported.

Loads merge into an Upgrade MSHR as into any other. A load misses on the line
only once the S copy is gone, so the Upgrade then ends with data: the grant
brings them, or the dataless grant finds no S copy and the ReadUnique sent
again does. Either way the waiting loads move to the slot with the last beat.
A load can still find an Upgrade that a dataless grant has installed, when the
line was lost again before the fill acknowledgement left. It replays with
``RPL_WB`` while the line has a writeback entry. Otherwise it merges, and after
the acknowledgement the MSHR sends a ReadShared for the line under the same id,
which does not carry the store's right to evict the other thread's W way.
``WaitersHandedToSlot`` asserts that an MSHR is freed with waiting loads only
by its last beat.

The buffer asserts that an entry waiting on an MSHR names a live one, except in
the cycle of that MSHR's ``mshr_done_o``, that it leaves the wait in the cycle
after ``mshr_done_o`` or ``own_done_o``, and that an entry waiting on a slot is
owned in the cycle after the slot's ``slot_ready_o``. This bounds the wait
after a completion to one cycle.

A new entry that takes the state of a youngest entry whose probe is not yet
sent or answered goes to ``SMB_SHARE`` and records that entry's index. The
answer is applied to both (DD-6). A sharer whose entry will send no probe (it
was freed or marked dead before probing) goes back to ``SMB_PROBE``.

Store drains
~~~~~~~~~~~~

Entries drain in order through the S pipe, several at once, and one entry can
enter S0 in every cycle. A drain taken in S0 in cycle t is decided in S1 at
t + 1, writes in S5 and is answered on ``drain_done_o`` in S6 at t + 6. The S
pipe never stalls, so answers come back in S0 order. The buffer needs no
sequence numbers: its pointers give the order, and an epoch bit separates the
drains that must be sent again from those sent since.

============  ================================================================
register      meaning
============  ================================================================
``head_q``    oldest entry
``send_q``    oldest entry without a drain in flight. The entries from
              ``head_q`` to the one before ``send_q`` are in flight
              (``SMB_DRAINING``), at most six
``tail_q``    next free entry
``epoch_q``   epoch carried by every drain sent now, flipped at each rewind
============  ================================================================

``drain_req_o`` carries the entry index, ``epoch``, line, half, data, mask,
the transactional and suspended flags and ``txn_behind`` (a younger entry is transactional
and not dead), and ``drain_done_o`` returns the index, ``epoch`` and
result. tn_tag drives ``drain_halt_o`` (valid and epoch) back to tn_lsu. The
buffer keeps a count of the drains in flight (``flight_q``) next to the
pointers, and ``send_q`` is always ``head_q`` plus that count.

=============  =============================================  ================================
result         decided in the S pipe                          buffer, for an answer of
                                                              ``epoch_q``
=============  =============================================  ================================
DONE           written in S5                                  the head is freed
NOT_OWNED      line absent or not E or M at S1                the head probes again, rewind
RETRY          a tag parity error, a plain drain on a W       the head is offered again,
               line, or a clean-before-write whose line has   rewind
               a writeback entry, that meets the M pipe's
               token, or that finds no entry left to
               reserve
DROPPED        transactional drain while no transaction is    the head, now dead, is freed
               active, seen in S1 to S5
CANCELLED      a drain behind a failed drain of its epoch     never given with ``epoch_q``
=============  =============================================  ================================

A dead head is freed on any answer, and NOT_OWNED or RETRY still rewind,
because the drains behind it may have been cancelled.

D1 Offer
   The buffer offers the entry at ``send_q`` when it is valid, cacheable, not
   dead and owned, and ``drain_halt_i`` does not carry ``epoch_q``. In a cycle
   with ``drain_ready_i`` the entry goes to ``SMB_DRAINING`` and ``send_q``
   moves on, so the next entry is offered in the next cycle. An offer that is
   not taken stays on the same entry with the same data, unless a halt or an
   abort takes it back.

D2 In order
   ``send_q`` never passes an entry it cannot offer. An entry waiting for
   ownership stops it. A dead entry that is not in flight is freed when it is
   the head and nothing is in flight, and both pointers move past it. An
   uncached entry is sent on ``unc_st_o`` only when ``head_q`` equals
   ``send_q``, and is freed at ``unc_st_done_i``.

D3 Decision in S1
   S1 decides every drain, in this order: DROPPED, CANCELLED, RETRY on a
   parity error, NOT_OWNED, RETRY for a plain drain on a W line, RETRY for a
   clean-before-write whose line has a writeback entry, or while the M pipe
   holds or takes the allocation token, or without an entry to reserve, and
   otherwise the write.
   Later stages change the result only to DROPPED, for an abort seen up to S5,
   and only for a drain that was going to write. A drain that failed in S1
   keeps NOT_OWNED or RETRY under a later abort. Its halt has already
   cancelled the drain behind it, and only its answer rewinds the buffer, so a
   DROPPED answer in its place would leave the halt set with ``epoch_q`` and
   the buffer would offer nothing again.
   A plain drain on a W line with ``txn_behind`` set also raises an abort with
   cause conflict. The transactional entries behind it keep the TEND from
   committing, so without the abort W would never clear and the buffer would
   hang. It is a write by this core into its own write set, which aborts as a
   peer's would. The drain is sent again after its answer, finds the line
   invalid and probes.
   A suspended drain (``susp`` set) on a W line raises the same abort whether
   or not ``txn_behind`` is set, and also answers RETRY. It may not wait for
   the commit, because a suspended thread that waits for its own store would
   wait for a TEND that it can only send after resuming. The abort sets
   ``abort_o.susp``. A suspended drain on an R line writes, and R stays set.
   A plain drain on a W line also aborts while tn_txn's suspended flag is
   set. A plain store made before the TSUSPEND can sit ahead of every store of
   the suspended region, and a fence there on ``st_idle_o`` would otherwise
   wait for a commit that needs the fence to finish first. The flag is a
   register of tn_txn, so it adds no path to S1. Such an abort does not set
   ``abort_o.susp``, because the drain is not a suspended access.

D4 Halt
   When S1 gives NOT_OWNED or RETRY, the S pipe sets ``halt_q`` and records
   the drain's epoch. While it is set, S1 cancels every drain of that epoch.
   A cancelled drain reads no row, writes nothing, reserves no writeback
   entry, sends no ``clean_o`` and answers CANCELLED. The first drain of the
   other epoch to reach S1 clears ``halt_q``, or sets it again with its own
   epoch if it fails.

D5 Hold
   ``drain_halt_o`` is ``halt_q`` with its epoch, from the register. The
   buffer makes no offer while it carries ``epoch_q``. The only drain that a
   failure cancels is therefore the one taken into S0 in the failing drain's
   S1 cycle.

D6 Answers
   An answer whose epoch differs from ``epoch_q`` comes from a cancelled
   drain, or from one dropped behind it, and is ignored. An answer of
   ``epoch_q`` always names ``head_q``. At a NOT_OWNED or RETRY answer the
   buffer rewinds: ``send_q`` goes back to the head as it stands after the
   answer, every other entry in ``SMB_DRAINING`` goes back to owned, and
   ``epoch_q`` flips. A cancelled entry thus keeps its data and ownership
   state and is offered again in order once the failed entry has drained.

D7 Epoch
   One bit is enough. The epoch flips only at the answer of a failed drain,
   which comes after every drain sent before it, so no drain of a reused epoch
   value is still in the pipe. For the same reason an entry index that is
   freed and taken again cannot be confused with a cancelled drain of the old
   entry.

D8 Merge
   A store merges into the youngest entry only when that entry is live (not
   left dead by an abort) and neither in flight nor offered in the cycle.
   Otherwise it takes a new entry. A store that merged into a dead entry would
   be dropped with it, and the transaction after the abort would commit
   without it.

An example with entries A, B and C on three sets, all owned, where A's line
was invalidated after its probe:

=======  =====================================  =======================================
cycle    S pipe                                 buffer
=======  =====================================  =======================================
t        A taken in S0 (epoch 0)                ``send_q`` to B
t + 1    A in S1 fails with NOT_OWNED, halt     ``send_q`` to C
         set. B taken in S0
t + 2    B in S1 cancelled                      halt carries epoch 0, so C is not
                                                offered
t + 6    A answers NOT_OWNED                    A probes again, B back to owned,
                                                ``send_q`` to A, ``epoch_q`` to 1
t + 7    B answers CANCELLED with epoch 0       ignored
later    A taken with epoch 1, halt cleared     B and C follow, one a cycle
         at its S1
=======  =====================================  =======================================

Drains meeting other operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Same-set wait
   S0 keeps every operation waiting while an older S operation on its set is
   in S1 up to its last write (S2 for a snoop, S5 for a drain or scrub), and
   while the M pipe holds the set in M1 to M6. A drain waiting there stays
   offered and no younger entry passes it. Two drains on one set are
   therefore six cycles apart, and the second reads the state that the first
   wrote. A failed or cancelled drain keeps the wait although it writes
   nothing.

Abort
   tn_txn decides the abort in cycle a. In a + 1 ``txn_i.active`` is low and
   the buffer marks every transactional entry dead. Transactional drains in
   S1 to S5 in a + 1 are dropped, and the drop sticks to the drain. A drain
   taken in S0 in a + 1 reaches S1 in a + 2 and is dropped there. ``active``
   cannot rise before a + 3, because the abort is acknowledged in a + 1 at the
   earliest and a TBEGIN is taken a cycle later. A transactional drain in S6
   in a + 1 has written. It answers DONE, its ``clean_o`` still leaves, and
   the abort pulse invalidates its W line. Plain entries go on, and a plain
   drain behind a dropped one writes, because the dropped store no longer
   exists. An abort neither rewinds nor flips the epoch.

Commit
   ``txn_busy_o`` is high while the buffer holds a transactional entry that
   is not dead, or a dead one in flight. An outermost TEND commits in a cycle
   where it is low, so no transactional drain that can still write is in the
   S pipe at the commit decision. The last one was freed at its DONE answer
   in S6, so the decision comes two cycles after its write at the earliest.
   Plain drains go on through the commit. A plain drain that met a W line in
   S1 before the commit pulse answers RETRY and is sent again, and then reads
   the line as M and writes. Its ``txn_behind`` is clear, because the commit
   was decided with no transactional entry left, so it raises no abort.

Snoop between two drains of one line
   A and B are entries on the two rows of line X, in that order, and a
   SnpInvalid to X arrives while A is in the S pipe. The snoop and B both wait
   in S0 until A has passed S5. The snoop goes first, because snoops win S0
   over drains, and its data includes A's store. B then waits until the snoop
   has passed S2, reads X as absent in S1, answers NOT_OWNED and probes again.
   The drains behind B are held or cancelled (D4, D5). Had B been taken before
   the snoop arrived, B would have written first and the snoop would carry
   both stores. In neither order is B visible before A. A SnpShared works the
   same way, and B then asks for an Upgrade.

Eviction in the M pipe
   S0 waits while the M pipe holds the drain's set in M1 to M6, and M0 waits
   while the S pipe holds it in S0 to S6, with S0 first in a tie. S0 makes its
   pick twice, without and with an S3 read of the op in S1 ahead of it, and
   the S1 decision selects one of the two. M0 waits on the sets of both picks,
   so that its decision does not wait on the S1 tag compare, and it may wait a
   cycle that the pick taken did not need. An install that waits in M0 marks
   its set, and then holds snoops of it too (Install priority, under M pipe).
   Without the mark, a stream of stores into the rows of one set keeps a drain
   in S0 to S6 of the set in every cycle (the next one enters S0 as the last
   leaves S5) and installs to the set wait as long as the stream runs. A drain
   taken first has written before the install's victim choice, so a dirty
   victim's WriteBack carries the store, and a W line is never chosen. A drain
   behind the eviction of its line reads the line as absent in S1 and answers
   NOT_OWNED. Its probe meets the writeback entry or the unacknowledged notice
   and retries until the acknowledgement, and then takes a ReadUnique.

Install wait
   A drain or scrub of a marked set waits in S0 until the install has entered
   M0. Without snoops of the set, the install then waits on the S pipe for
   seven cycles at most. In its first cycle of waiting, t, S0 can still take a
   drain or scrub of the set. From t + 1 the mark keeps them out, so the last
   of them is in S6 at t + 6 and the install can enter M0 at t + 7.

Clean-before-write
   A transactional drain into an M line with W clear takes its WriteClean in
   the same pass as the write. S1 checks that the line has no writeback entry,
   that the M pipe does not hold the allocation token, and that more
   writeback entries are free than clean-before-write drains hold in S2 to
   S6, and then reserves one. Several clean-before-writes can therefore be in
   flight, up to the free entries. M2 takes a writeback entry or notice only
   while it holds the token, and takes the token only while no drain holds a
   reservation, so M2 can't take an entry reserved by a drain between its S1
   and S6 (DD-3), and tn_wb never gets ``clean_o`` and ``evict_o`` in one
   cycle. When M2 takes the token in the cycle in which a drain in S1 would
   reserve, M2 gets it and the drain answers RETRY. M2's eviction then waits
   on nothing from the S1 tag compare, which keeps the S1 compare, the
   eviction and the retires behind it out of one cycle. tn_wb reports the
   count of free entries and keeps no count of reserved ones. S1 reads every
   term of this check from a register (Writeback check in S1). S2 and S3 read
   both rows, S5 writes the store and sets W,
   and S6 sends the old line on ``clean_o`` and releases the reservation. A
   drain that reserved an entry releases it in S6 whether or not ``clean_o``
   leaves, including a dropped one. A later drain of the line waits in S0 for
   S5 and finds W set, so it sends no second copy. A clean-before-write that
   finds every free entry reserved, or the token held by the M pipe, answers
   RETRY and is sent again after its answer. An abort seen up to S5 drops
   both the write and ``clean_o`` (DROPPED). One seen after the write leaves
   ``clean_o`` to go out, and the abort pulse invalidates the W line. A snoop
   of the set waits in S0 until the drain has passed S5, so no snoop or victim
   choice ever sees the line with W clear while its WriteClean is
   outstanding. The line keeps M under W. Every reader treats a W line the
   same whether it is marked E or M.

Drain rate
~~~~~~~~~~

A drain holds S0 for one cycle. Entries on different sets therefore drain at
one a cycle, as long as no snoop or scrub takes S0, no M-pipe operation holds
the set or bank, and the row-read rule of S0 allows it. The S pipe has one
row read a cycle, and only a snoop or a clean-before-write reads a second row
in S3. The rule keeps a candidate that may read a row in S2 (a snoop, a scrub,
a transactional drain, or a drain with a partial word) out of S0 while the
operation in S1 is a snoop, or a transactional drain, while a transaction is
active, into a line that the stored row shows in M with W clear. That drain is
a clean-before-write unless the line has a writeback entry, no entry is left
to reserve or M2 takes the token, and in those cases it answers RETRY and still
holds the row for the cycle. Drains into lines in E or already W, and plain
drains, never hold it, so only clean-before-writes slow the drains behind
them. The S0 pick waits on the S1 tag compare in the same cycle, but not on
tn_txn's pulses, the writeback buffer's answers or M2, because these reach
tn_tag late. M0 waits on both picks (Eviction in the M pipe), so it does not
wait on S1 at all.

* Stores into one row merge into the youngest entry. A new entry is taken
  only when the youngest has been offered, so the row uses about three
  entries (in flight, offered and merging), and the port does not wait.
* 8-byte stores to consecutive addresses fill a row in four stores. The two
  rows of a line drain six cycles apart and the next line follows one cycle
  later, which is seven cycles for eight stores, plain or transactional.
* An entry offered while its row is still being written splits the row. This
  happens only when the youngest entry is offered, that is, when nothing is
  queued behind the drains, and the delay it adds leaves a queue, which is
  then not split.
* Stores each to a row of another set drain at one a cycle: plain stores,
  and transactional stores into lines in E or already W. A drain into a W
  line is a plain write in S1, so it does not hold back the drain behind it.
  ``make test TESTS='store_bw_rows store_bw_txn store_bw_txn_written'``
  measures 1.000 stores a cycle in each case.
* First transactional stores to lines in M with W clear, each to another
  set, drain at one per two cycles while writeback entries are free, because
  each clean-before-write reads two rows. That matches the WDAT channel, which
  takes two beats a WriteClean. A burst of eight finds eight free entries when
  the buffer is idle. Its WriteCleans leave two cycles apart, and
  ``store_txn_clean_burst`` measures the eighth sent 28 cycles after the first
  store is taken, with its second data beat done after 30.
* A longer stream of such stores is paced by the write acknowledgements, one
  entry for each. An entry goes round a loop of L + 11 + w cycles. L is the
  L2's time from taking a WriteClean to sending its acknowledgement. The L1
  and the link add 11 (the acknowledgement frees the entry, the next drain
  reserves it in S1, and its WriteClean leaves through S6, the writeback
  buffer and the REQ register). The drain that found no entry is back in S1
  seven cycles after it failed, so w, the wait for that pass, is 0 to 6. With
  eight entries the stream drains one store per (L + 11 + w) / 8 cycles.
* The testbench's L2 model draws L evenly from 15 to 60 unless a test sets it,
  which gives about (37.5 + 11 + 3) / 8, or 6.4 cycles a store (0.155 a
  cycle) in the steady state. With every L at 60 and every w at 6 it is
  (60 + 11 + 6) / 8, or 9.6 cycles (0.104 a cycle), before the model's random
  send stalls. ``make test TESTS=store_bw_txn_clean`` measures 0.169 a
  cycle over its 256 stores, because the count starts at the first store
  taken and the first eight drains and the buffer's own entries come ahead of
  the steady state. With L fixed at 40, ``store_bw_txn_clean_long`` reuses
  every entry exactly 51 cycles after its previous WriteClean in the L2
  model's log (6.4 cycles a store) and measures 0.163 a cycle over its 512
  stores.
* Slower: entries alternating between two rows of one set (one per six
  cycles), and lines not held, which wait for ownership.

S pipe
------

============  ===================================================================
stage         work and ports
============  ===================================================================
S0            arbitration; the set interlock against the M pipe; an operation
              waits here while an older S operation on the same set has yet to
              write its state and data; ``sig_s_req_o`` carries a snoop's line;
              ``wb_s_query_o`` carries the line of a drain picked for S1
S1            tag compare and effective state; ``snp_check_o`` to tn_conflict,
              which answers in the same cycle on ``snp_verdict`` and raises the
              abort to tn_txn and to tn_tag's copy of the transaction state; a
              retire in this cycle is seen first;
              ``s_loss_o`` for a SnpInvalid that hits a present line; the
              result of a drain and the drain halt (``drain_halt_o``)
S2 onwards    row reads, state write on the state after the abort view, row
              write of a drain, ``snp_done_o`` with the outcome and any dirty
              data
============  ===================================================================

A present line hit by SnpInvalid always ends invalid, so its notices go out at
S1 with the conflict check, a cycle ahead of the state write. A retire after S1
then finds its entry noticed and aborts, instead of setting R on a line that is
being invalidated. tn_lsu matches loads in C1 to C3 against the losses of this
cycle and the previous one. A load in C1 in the cycle of the state write still
reads the line as present, and the previous cycle's loss covers it. A W line
hit by a SnpShared is not written by the snoop, because the conflict aborts the
transaction and the abort pulse invalidates the line.

For ``EV_SNP_SPEC_SAFE``, tn_conflict also needs to know whether an unretired
load holds the line of a snoop of either kind. tn_l1d forms ``snp_line`` (set
and hit way of a present line) from ``snp_check_o``, and tn_lsu matches it in
the cycle of the check. The match is the one the notices use: an executed
entry of the load tracking table that has not been noticed, or a load in C1 to
C3 that reads the line and is not squashed. Entries that retire or are
squashed in this cycle are left out, because a retire is ordered before the
check, as it is for R. For a SnpInvalid, every load that the match counts is
also noticed, and tn_lsu asserts this on the value of the check cycle
(``HeldLineNoticed_A``).

tn_lsu registers the match and drives ``snp_held_o`` from that flop in the
cycle after the check. This keeps tn_tag's ``sib_win_o`` and the snoop line
off the chain into tn_conflict. tn_conflict registers the other terms of the
count for the check:

* a transaction of either thread is active
* the line is present with R0, R1 and W clear
* no thread has a mark hit
* the line has P

In the next cycle it forms the ``EV_SNP_SPEC_SAFE`` bit of ``ev_o`` from
those flops and ``snp_held_i``, without passing it through ``ev_q``. The count
therefore leaves tn_conflict in the cycle after the check, as the other events
of the check do. This bit is the only part of tn_conflict's ``ev_o`` that does not
leave a flop of the unit, and its path runs from tn_lsu's flop through one
AND-OR gate to the sum in the top.

A snoop that finds its line absent is answered with the data of the line's
writeback entry, if there is one, whatever this L1's listing at the L2. That
data can be older than the L2's copy when this L1 is only a sharer, and the L2
drops snoop data from a sharer. The L1 needs no check of its own for this.

Writeback check in S1
~~~~~~~~~~~~~~~~~~~~~

The clean-before-write check in S1 compares registers only. Each term is formed
a cycle ahead and registered:

==============================  ============================  =========================================
S1 reads                        register                      formed in the cycle before from
==============================  ============================  =========================================
the line has a writeback entry  ``s1_wb_hit_q`` in tn_tag     ``s_hit_o`` of tn_wb for ``wb_s_query_o``
free WriteBack entries          ``wb_free_count_q`` in tn_wb  the next state of the valid bits
reservations held in S2 to S6   ``held_q`` in tn_tag          the reservations that S2 to S6 will hold
==============================  ============================  =========================================

In S0, ``wb_s_query_o`` is valid when S0 picks a drain and carries the drain
candidate's line, which is the line that enters S1. tn_wb answers on
``s_hit_o`` for its entries of the next cycle, as it does for the M1 query:
the live entries that do not free in this cycle, and a WriteClean allocated in
it. The eviction of the cycle is left out (Eviction point). The answer cannot
include the WriteClean that S6 sends on ``clean_o`` in the S1 cycle, so S1
compares the S6 line with its own and counts a match as an entry. S1 then
sees exactly what a search of tn_wb's entries and ``clean_i`` in its own
cycle would give. ``wb_free_count_o`` leaves tn_wb from ``wb_free_count_q``
and carries the count of the entries of its cycle, as before.

The drain decision, ``d_loss`` and ``sib_win_o[0]`` therefore start at
registers of tn_tag. In series on that path there remain the tag compare of
tag copy 2, the hit-way select of the stored rows, the pulse view from
tn_tag's copy of the transaction state, the drain's priority chain and the
token, whose M2 take is one AND-OR on registers of M2.

=====================  ===========================================================
assertion              check
=====================  ===========================================================
``SHitOfNextCycle``    in tn_wb, the registered S answer equals the search of the
                       entries of the next cycle
``FreeCountWrong``     in tn_wb, ``wb_free_count_o`` counts the free entries of
                       its cycle
``SQueryOfS1``         in tn_tag, a drain in S1 was asked for in the cycle before,
                       with its line
``HeldMiscounted``     in tn_tag, ``held_q`` counts the reservations in S2 to S6
=====================  ===========================================================

The writeback buffer proof proves ``s_hit_of_next_cycle`` with the M answer in
its next task, and ``free_count_right`` in its prove task. The tag unit proof
proves ``s_query_of_s1`` and ``held_right``.

M pipe
------

============  ===================================================================
stage         work and ports
============  ===================================================================
M0            arbitration and the set interlock; tag copy 3 and line state
              row read; ``sig_m_req_o`` with the line of an install
M1            victim choice on the effective state and pseudo-LRU;
              ``sig_m_hit_i``; ``slot_prefetch_i`` for a fill; ``probe_rsp_o``
              for a probe; ``cap_req_o`` while the victim is a W line;
              ``wb_m_query_o`` with the victim's line, to tn_wb and tn_mshr;
              M2's go, formed from the next values of M2's check and
              registered (Eviction point); ``m_loss_next_o`` with the line
              of the next cycle's ``m_loss_o``
M2            eviction point; the answers of the M1 query must show no entry
              for the victim, no fill buffer slot that still owes the victim's
              fill acknowledgement and, for a dirty victim, a free WriteBack
              entry, or for a clean victim that is not R, a free notice entry.
              Otherwise the set interlock is released and the install retries
              from M0 without changing anything. ``m_loss_o`` names the victim.
              ``evict_next_o`` announces the line of a clean victim's
              ``evict_o``
M3, M4        row writes from the fill buffer through ``inst_rd_o``;
              ``evict_next_o`` announces a dirty victim in M4
install       tag write to all four copies, state and pseudo-LRU write,
              ``inst_done_o``
============  ===================================================================

tn_tag_mpipe holds M0, the retry buffer and the stages from M3 to the install.
tn_tag_mevict holds M1 and M2.

``evict_o`` pulses once per eviction, after M2 and before the install's
``inst_done_o``, with the victim's address, state and (for a dirty victim) data.
tn_wb allocates on it: a WriteBack for a dirty victim (keep-sharer when R), a
notice entry numbered ``ntc_next_id_o`` for a clean victim that is not R, and
nothing for a clean R victim. tn_conflict inserts an R victim into the
signature. tn_mshr records the victim notice for the fill acknowledgement. A W
victim never reaches M2, because the capacity abort comes first and the victim
is chosen again.

A clean victim whose line has an Upgrade MSHR in flight gets no notice, because
the notice could reach the L2 after the Upgrade's grant and leave this L1 with
the line in E while the L2 no longer lists it. tn_mshr raises
``evict_upgrade_o`` in the cycle of ``evict_o`` for such a victim. tn_wb then
allocates no notice entry, and tn_mshr puts no notice into the fill
acknowledgement. The grant settles the listing: a dataless grant finds no S
copy and is acknowledged with keep-sharer and sent again as ReadUnique, and a
grant with data is installed. No Upgrade
can be allocated for the victim's line between M2 and ``evict_o``, because its
ownership probe would have to pass M1 of the same set. M2 still asks for a
free notice entry for such a victim, which only delays it.

tn_tag lets at most one allocation into tn_wb happen per cycle.

Eviction point
~~~~~~~~~~~~~~

M2 decides from registers alone. In M1, ``wb_m_query_o`` carries the line of
the victim that M2 will hold, for every fill in M1 whether it stalls or not.
tn_wb answers on ``m_hit_o`` for its entries of the next cycle: the live
entries that do not free in this cycle, and a WriteClean allocated in it.
tn_tag registers the answer beside ``wb_free_next_i`` and ``ntc_free_next_i``,
which tn_wb forms from the next state of its valid bits, so the registers hold
in M2 what a search and the free flags of tn_wb would give in that cycle. An
op that stalls in M1 asks again in the next cycle, and one that M1 sends back
never reads the answer.

tn_mshr answers the same query on ``m_owed_o``, which reaches tn_tag as
``fb_m_hit_i``. It is high when a fill buffer slot holds the victim's line,
was installed, and will not have sent its fill acknowledgement by the next
cycle. Such a slot is in ``SL_READY``, ``SL_REPLAY``, ``SL_ACK`` or
``SL_ACK_OUT`` with ``installed`` set and is not freed in the query's cycle.
tn_tag takes the answer into M2's go as it takes tn_wb's (see below), and M2
sends the install back while it is set, as for a writeback entry. The install retries until the
acknowledgement has left. No install of the victim's set is in M1 to M6 beside
the asking one, so no slot turns installed between the query and M2. In
simulation ``MOwedOfNextCycle`` in tn_mshr_fb checks the answer against the
slots of the next cycle, and ``EvictOwedLine`` checks that no ``evict_o``
names the line of a slot that still owes its acknowledgement. The fill buffer
proof checks the answer from the ports (``OwedAnswerRight``) and assumes the
second rule of tn_tag.

The retrying install cannot hold back the acknowledgement it waits for. That
acknowledgement waits only on the loads that hold the slot and on the SRSP
register and its credit. A retrying install never leaves M2, so it blocks no load's set
(``RPL_INSTALL`` comes from installs in M3 to the cycle after the tag write),
reads no bank and takes no tag port, and a repair of its set goes ahead of it
as for any retry. Its own slot never owes an acknowledgement, since it has not
been installed, so two installs cannot wait on each other. The wait does hold
the head of the retry buffer, and with it new installs and probes, until the
woken loads have run.

The M1 answer leaves out an eviction allocated in the M1 cycle. That eviction
belongs to an op in M3 or M5, and two ops of one set are never in M1 to M6
together, so its line is never the one asked for. ``MQueryMeetsEviction`` in
tn_tag and ``MQueryNoEvict`` in its proof check this.
``MHitOfNextCycle`` in tn_wb checks the answer against the entries of the next
cycle, and the writeback buffer proof proves it and the two free flags.

tn_wb's other searches leave the eviction of their cycle out as well, so no
search answer waits on ``evict_i`` or ``evict_upgrade_i``:

* The S search is asked in S0 for the drain entering S1 (Writeback check in
  S1). S0 takes no op of a set that M1 to M6 hold, so the victim of an
  ``evict_o`` is never the drain's line (``SQueryMeetsEviction`` in tn_tag,
  ``SQueryNoEvict`` in its proof).
* The miss searches of the load pipes in C1 read the same. A load in C1 whose
  line is evicted in that cycle has its set blocked (the install holds it from
  M3), answers REPLAY with ``RPL_INSTALL`` and sends no go, so its search
  result is never used. The probe search comes the cycle after the probe's M1,
  when no op of its set is in M3 to M5. ``EvictMeetsLoadSearch`` and
  ``EvictMeetsProbeSearch`` in tn_l1d assert both.

tn_mshr compares the line a cycle early and drives ``evict_upgrade_o`` from
registers. tn_tag announces each eviction on ``evict_next_o`` in the cycle
before its ``evict_o`` (the M2 go of a clean victim, M4 of a dirty one). tn_mshr
registers which of its live Upgrade entries hold that line, and in the
``evict_o`` cycle keeps those that are still live Upgrades. An Upgrade that
frees in between, or is sent again as ReadUnique or ReadShared, drops out, and
an entry freed in one cycle is not allocated again before the next. By the
rule above, no Upgrade allocated in between can match.
``EvictUpgradeEarly`` in tn_mshr and in its proof compares the result with a
compare against ``evict_i``.
``EvictAnnounced`` in tn_tag and tn_mshr checks the announcement.

M1 also decides M2's go and registers it. It takes the next value of every
term of M2's check, so the flops hold in M2 what the check gives from M2's own
registers:

==========================================  ==================================================
M2's check reads                            M1 forms it from
==========================================  ==================================================
the op (valid, install, evict)              the op that M1 passes on
the line's state                            the M1 row with the writes and pulses of M1
                                            applied, at the way chosen for M2
``rs_track_q`` (tn_tag's copy)              ``rs_track_next_i``
``m2_wb_hit_q``, ``wb_free_q``,             ``wb_m_hit_i``, ``wb_free_next_i``,
``ntc_free_q``                              ``ntc_free_next_i``
``m2_fb_hit_q``                             ``fb_m_hit_i``
the token and the reservations of S2 to S6  the token's next value and the reservations that
                                            S2 to S6 will hold (``reserved_next_o``)
==========================================  ==================================================

The pulses of M2 are the one term that M1 cannot know in time, because they
follow from tn_txn's decision and the S1 aborts of the M1 cycle. They
matter only for a clean victim when no notice entry is free: it goes while
some thread that does not track keeps its R bit, and a pulse of that thread
clears the bit, so the victim then needs an entry. M1 registers whether the
go is sure, whether it waits on the pulses, and the untracked R bits, and M2
ends the decision with one AND-OR on its own copy of the pulses. The victim
of an eviction is never in a write set (``EvictFromWriteSet``), so no pulse
changes its MESI state, and the dirty test needs no pulse.

M2's go and retry, ``m_loss_o``, the state write and the token that the S1
drain decision reads therefore start at flops of M2 with at most that AND-OR
in front. ``evict_next_o`` and the victim's row read on ``prd_req_o`` add the
dirty test of the registered line, and ``make budgets`` gives them about 615
to 640 ps from the edge, against 1,235 to 1,280 ps before.
``GoDecidedAhead`` checks the go against M2's check in every cycle, so a term
added to the check must also be given its next value in M1. The answers of
tn_wb wait on its acknowledgements and WDAT handshake, which come from
tn_fabric, and end at a register of tn_tag or tn_mshr.

M1 also names the line of the next cycle's ``m_loss_o`` on ``m_loss_next_o``,
so that the load tracking table can compare it with its entries a cycle ahead
(Transactions). The set and way are those of the op that enters M2. The valid
is high for every op that enters M2 to evict a line or to drop a lost tag,
which is a superset of the next cycle's loss. We leave the go out of it,
because the go waits on the answers of tn_wb and tn_mshr and would put those
units in front of tn_lsu's register.

Install priority
~~~~~~~~~~~~~~~~

M0 takes, in this order, a tag repair that holds the repair slot, the head of
the retry buffer, a new install, an ownership probe and a prefetch probe. The
install candidate is the head of the retry buffer when that is an install, and
otherwise the new install while the retry buffer is empty. A pass of the
candidate runs from its first cycle as candidate to the cycle in which M0 takes
it. In a pass the candidate waits while M0 is closed for a repair, M1 stalls,
S0 to S6 or M1 to M6 hold its set, or, for an op sent back by M1, the repair of
its set is pending. S0 wins a tie with M0 on a set.

Two registers give the candidate priority over new S pipe work on its set:

* The mark is set after a cycle of waiting in which either S0 pick or S1 to S6
  hold the candidate's set, and it stays while the candidate waits, whatever
  the wait is on. While the set is marked, S0 takes no new drain or scrub of
  it.
* The hold is set after a cycle of waiting in which the candidate has the mark
  (or earns it in that cycle) and has waited at least seven cycles in this
  pass, or seven in an earlier pass. While the set is held, S0 takes no snoop
  of it, new or replayed.

Both end in the cycle after the candidate enters M0 or stops being the
candidate. An install that M1 or M2 sends back keeps its age as the ``aged``
bit of the op, so in its next pass it holds snoops after its first cycle of
waiting on the S pipe. It does not keep its mark or its hold. In the first cycle
of each pass S0 can still take a snoop of the set, and the rule needs that. An
install that M2 sends back for want of a writeback or notice entry, or because
its victim's line has one, waits on acknowledgements from the L2, and the L2 may
be waiting for a snoop of the set. An install sent back because its victim's
fill acknowledgement is owed waits on that acknowledgement, which needs an SRSP
credit from the L2. Each pass of such an install lets one snoop
of its set in.

The hold never makes a snoop wait on the L2. At M0 a candidate waits only on the
S pipe, which ends each op within seven cycles, and on repairs, M1 stalls and
the op of its set ahead of it in M1 to M6, which end without the L2. Writeback
entries, notice entries and the allocation token are checked in M2, after the
hold has ended. Credits and write acknowledgements are not checked in the M pipe
at all. While the set is held, no new op of the set enters S0, so the S pipe is
free of the set six cycles after the hold begins, and the candidate enters M0
in that cycle unless M0 is closed for a repair. After the hold, a snoop waits
for the install's M1 to M6 as before.

Tag repairs
   The repair queue serves its four entries in order. Its head asks for the
   repair slot in a cycle in which neither S0 pick, S1 to S5, the M0 pick nor
   M1 to M5 hold its set. It holds the slot in the next cycle, in which S0 and
   M0 take nothing else, and enters M0 then unless M1 stalls. Every cycle at
   the head in which the repair does not enter M0 is a cycle of waiting. A
   stream of snoops of the set, or an install of the set that M2 keeps sending
   back, would keep the set busy in every cycle, so the repair has a mark and
   a hold of its own:

   * The repair mark is set after the second cycle at the head, and it stays
     until the repair enters M0.
   * The repair hold is set after a cycle in which the head has the repair
     mark (or earns it in that cycle) and has been at the head for at least
     seven cycles. It stays until the repair enters M0.

   S0 reads one mark, one hold and their set. While the head has the repair mark
   they carry the repair's mark, hold and set, and otherwise the candidate's, so
   S0 compares no more sets than before. A candidate of the repair's set adds
   its own hold, so that a retry that M1 sent back for the repair of its set
   keeps holding snoops. The candidate keeps its own mark and age meanwhile, and
   its mark and hold act again from the cycle after the repair enters M0. While
   the repair hold is set, M0 is closed and takes nothing but the repair. These
   are registers loaded from the decisions of the cycle before, like the slot,
   so that no new term reaches the S0 or M0 pick. The mark and hold count cycles
   at the head only, and do not wait on the slot decision, which comes late in
   the cycle from both picks.

Repair bound
   A repair enters M0 by its 17th cycle at the head, after at most 16 cycles of
   waiting, whatever meets its set:

   * The repair mark acts from the third cycle. The drains and scrubs of the
     set that S0 took before it are past S5 by the eighth cycle.
   * S0 can take a snoop of the set every three cycles up to the seventh. The
     last is in S5 in the twelfth, and the head can ask in the thirteenth.
   * M0 can take an op of the set up to the seventh cycle. It holds the set in
     M1 to M5 for at most eight cycles, three of them stalls in M1, so it is
     past M5 by the sixteenth. The head asks then and enters M0 in the
     seventeenth. An install that M2 sends back meanwhile waits in the retry
     buffer, because M0 is closed.
   * M0 takes nothing from the eighth cycle, so M1 is empty from the twelfth
     and no stall can take the slot after that. A slot lost to an M1 stall
     before then is asked for again two cycles later.

   A repair becomes the head in the cycle after the one ahead of it enters M0,
   so a queued repair enters M0 within 17 cycles for itself and for each
   repair ahead of it. A retry that waits for the repair of its set, and every
   op behind it in the retry buffer, waits as long.

   The repair hold never makes a snoop wait on the L2 either. The repair waits
   only on the S pipe, on the op of its set in M1 to M5 and on M1 stalls, and
   none of these waits on the L2, because M2 sends an install back rather
   than wait for a writeback or notice entry.

Held snoops
   A snoop is held for at most seven cycles in a row, and ten more for each
   cycle in which a repair holds the slot meanwhile. A repair alone holds
   snoops from its eighth cycle at the head to its slot, ten cycles at most.
   With an install of the same set holding before or after it, a run of held
   cycles with one repair ends within 17. The S pipe is free of the set six
   cycles after the run begins, so the repair then waits at most for one op of
   the set in M1 to M5 and for its slot, and the install for the repair's M1
   to M6. A repair given the slot without a wait of its own while an install
   holds costs eight, as before (its slot cycle, and for a repair of the set
   M1 to M6 and the cycle after, which a retry waiting for that repair also
   waits out). Snoops enter the S pipe in order, so the snoops behind a held
   one wait with it.

A pass ends within 16 cycles of waiting, 15 more for each cycle in which a
repair holds the slot during it, and one more for each cycle in which the mark
and hold registers carry a repair's set:

* Two ops of one set are never in M1 to M6 together, and M0 takes nothing but
  repairs ahead of the candidate, so at most one op of the set is ahead of it
  in the M pipe. It holds the set for at most nine cycles, M1 to M6 and three
  stall cycles in M1 (a bank clash with S1 to S3 or with a dirty victim ahead,
  or one cycle of capacity abort). The S pipe cannot hold the set then.
* In the first cycle that this op has left, S0 can take an op of the set,
  because the candidate has not waited on the S pipe and has no mark. The hold
  is then set, and that op leaves S6 seven cycles after it entered S0. That is
  9 + 7 = 16 cycles.
* When the S pipe holds the set instead, S0 can take a snoop of the set every
  three cycles until the hold is set after the seventh cycle of waiting. The
  last op taken leaves S6 by the thirteenth, and the candidate enters M0 in its
  fourteenth cycle.
* A stalled op of another set in M1 keeps M0 closed for at most three cycles,
  within the time above.
* A repair costs its slot cycle, seven cycles of M1 to M6 and the cycle after
  when it repairs the candidate's set, and, if the set was not held yet, one
  more S pipe op of seven cycles.
* While the registers carry a repair's set, the candidate's mark and hold do
  not act on another set, and M0 is closed while the repair holds. Each such
  cycle counts one.
  The S pipe ops of the candidate's set that S0 took meanwhile have left S6
  within seven cycles of the repair's slot, which its 15 cover.

``InstallSWaitBound`` in tn_tag counts every cycle of waiting in a pass of the
candidate, snoops and repairs included, and fails when the count passes 16
plus 15 for each repair slot cycle in the pass and one for each cycle in which
the registers carry a repair's set. ``SnoopHoldBound`` in tn_tag_spipe counts
the cycles in a row in which S0 holds a snoop, and fails when the count passes
seven plus ten for each repair slot cycle in that time. ``RepairWaitBound`` in
tn_tag counts every cycle in which the head of the repair queue waits, and
fails when a repair waits more than 16. All three run in every simulation test.

The bound is per pass. A new install that waits behind the retry buffer is not
the candidate, and its cycles there are not counted, because an install that M2
sent back for an entry comes back to the head after every pass until the L2
acknowledges a write or notice, which the L1 cannot bound. For the same reason
an install that needs a writeback or notice entry lands only after the L2 has
freed one.

Data array
----------

``prd_req_o[k]`` (k = 0 for S, 1 for M) announces a read in cycle t. The bank
is read in cycle t + 1, when a load in C1 to the same bank sees
``lp_bank_busy_i``, and ``prd_rsp_i[k]`` holds the corrected row in t + 2 with
per-word single and double error flags. ``dwr_req_o[k]`` writes whole codewords
(check bits encoded in tn_data) at the end of the cycle. tn_tag never lets the S
and M pipes read or write the same bank in the same cycle.

Each 72-bit codeword is decoded in the cycle that the row leaves the bank. The
correction compares the syndrome with every data column, while the error flags
are looked up by the syndrome alone in a table of the 72 single-error syndromes,
because the OR of the column compares lay on the latest path from the read-out
select to ``prd_rsp_o``. A nonzero syndrome outside that table is a double error.

The data banks and the tag copies sit behind the RAM wrapper ``tn_ram_1r1w``.
The one-port wrapper ``tn_ram_1p`` returns read data in the cycle after a
read, and a write or idle cycle leaves ``rdata_o`` unchanged.

Transactions
------------

tn_txn decides a commit or an abort in cycle t. ``txn_i.active`` is low from
t + 1, and ``txn_i.commit_q`` or ``txn_i.abort_q`` is high in t + 1 only. The
line state and the signature change at the end of t + 1. Every reader in t + 1
uses the effective state: on commit, W lines read as M; on abort, W lines read
as invalid; R and W read as clear.

tn_tag does not read ``txn_o``. It keeps a copy of every field in its own
flops, with the same reset, loaded from ``txn_next_o`` and from the abort
requests that the other units raise in the cycle: its own on ``abort_o``, its
capacity requests on ``cap_req_o``, which tn_conflict passes on for an active
thread, and the snoop aborts on ``snp_abort_o`` of tn_conflict.
``txn_next_o`` carries the values that would load tn_txn's registers if no
unit raised an abort in the cycle. When one of these requests names thread t
and the copy shows it active, tn_tag loads the aborted state instead: active
and commit clear, abort and aborting set, depth zero and the epoch kept. tn_txn
always decides such an abort (``TagAbortDecided``, ``CapacityAbortDecided``,
``SnoopAbortDecided``), so the copy equals ``txn_o`` in every cycle, and tn_l1d
asserts that it does. tn_txn asserts that ``txn_next_o`` equals its next state
whenever no unit's abort is taken, and its proof checks a model of the copy
against ``txn_o``. Every rule here that names ``txn_i`` holds for this copy
inside tn_tag.

We keep the copy in tn_tag because a pulse that enters at a port starts late
against the port budget, and its paths to the S1 compare and to the output
ports missed setup in the layout of the unit. Reading ``txn_o`` instead would
also put tn_txn at the head of every chain that starts at the effective state
(the load pipe lookup, the victim marks at ``evict_o``), which ``make budgets``
showed as one more unit on those chains. The snoop abort is kept out of
``txn_next_o`` because the S1 check is decided late. Through tn_txn, a retire
would reach the copy across four units (tn_lsu, tn_tag, tn_conflict and
tn_txn). Taken from tn_conflict, it passes three, and ``make budgets`` lists
no chain from ``ret_lq_id_i`` through more than three units. tn_tag's own
requests are kept out for the same reason: the retire's R bit reaches
``abort_o`` through the S1 drain check and the error checks of both pipes, a
nonspec load's wait reaches ``cap_req_o``, and the way back through tn_conflict
and tn_txn left the copy less time than its layout needs.

S1 compares its tags against the stored rows and applies the view to the hit
way alone, which keeps the pulses off the tag compare. Because no set holds a
tag twice, the hit is then the same as a compare against the effective rows,
except that a parity error on a W way that the pending abort invalidates is
still reported and repaired.

A retire that reaches the load tracking table in the cycle in which
``m_loss_o`` names the load's line counts as the retire of a noticed load. The
victim was chosen first, in M1, so the line does not enter the read set, a
transactional load aborts the transaction with cause conflict, and the notice
still names the load. A retire in the cycle of ``s_loss_o`` needs no such rule,
because S1 sees it first.

The table takes the line of an M loss a cycle early:

==================  =======  ==========================================================
port of tn_lsu      driver   content
==================  =======  ==========================================================
``m_loss_i``        tn_tag   the line that M2 evicts or drops in this cycle, of which
                             the retire reads only the valid
``m_loss_next_i``   tn_tag   the line of ``m_loss_i`` in the next cycle, valid for every
                             op that enters M2 to evict or drop a line
==================  =======  ==========================================================

Each entry registers whether the line on ``m_loss_next_i`` matches its set, way
and thread as the entry will hold them in the next cycle, with the C3 writes of
the cycle applied, including a new load that takes the LQ id. In the next cycle
the entry is lost to M2 when that bit, ``m_loss_i.valid`` and its executed
state with the line held are all high. The executed state is read in that
cycle, so a retire, squash or notice in between needs no forwarding. An
executed entry that is not retiring is noticed on the same bit. The load pipes
still compare ``m_loss_i`` in full in C1 to C3.

The table forms the outcome of a retire for every entry before it knows which
entry retires. ``ret_lq_id_i`` selects, for each thread, whether the entry is
executed in a transaction with its line held, whether it was noticed, and
whether it matched the M loss, and all of these come from flops.
``m_loss_i.valid``, the thread's ``txn_active_i`` and ``ret_valid_i`` are
applied behind the select, so they meet only the last gates of ``ret_rset_o``
and ``noticed_retire``. ``LossComparedAhead_A``, ``RetireLostFull_A``,
``RetireNoticedFull_A`` and ``RetireRsetFull_A`` in tn_lsu_ltt compare the
result with a full compare of ``m_loss_i`` against every entry in every cycle
of simulation, and the table's proof proves the same.

Suspended flag
~~~~~~~~~~~~~~

tn_txn keeps the suspended flag in a flop beside the depth and drives it on
``txn_o.suspended``. The transaction stays active while the flag is set, so
every unit that tests ``txn_i.active`` treats a suspended transaction as a live
one. tn_pf reads the flag for its throttle and tn_regs shows it. No unit takes
the mode of an access from the flag, because the access carries its own
``susp`` bit.

TSUSPEND and TRESUME are judged on the registered flag, ``active`` and
``aborting`` only, never on the abort decided in the same cycle. We keep them
off the abort path, because the path from the abort requests to the depth and
the load pipes is timing critical. The abort response
takes the mode of a legal command of its cycle through the response mux, and
the flag takes the command's effect as if no abort had come. The flag applies
the command first and the acknowledgement last. A stray acknowledgement is
dropped and leaves the flag as it was.

A TBEGIN or TEND while the flag is set joins the illegal-sequence abort
request, and a TBEGIN at depth 15 while suspended raises that request instead
of nesting overflow. Suspended accesses raise their aborts on the existing
ports:

===========================  ============================================  ===============
request                      raised for                                    cause
===========================  ============================================  ===============
``lsu_ev_i.susp_conflict``   a ``nonspec`` suspended load that met a W     conflict
                             line or a live transactional SMB entry
``lsu_ev_i.susp_txn``        a load or store with both ``txn`` and         illegal
                             ``susp``                                      sequence
``tag_abort_i.susp``         a suspended drain that found its line W       conflict
===========================  ============================================  ===============

Each request joins the cause vector in the slot of its cause, so the priority
logic is unchanged. ``EV_ABT_SUSP`` is raised when any of them arrives while a
transaction is active, whatever cause wins. tn_txn logs ``ERR_TXN_SUSPENDED``
for ``susp_txn`` with or without a transaction, and tn_lsu counts it in
``EV_BAD_TXN``.

tn_txn sends one error report a cycle. When several arise together it reports
the command's own error first, then a noticed retire, ``susp_txn``, a
transactional access with no transaction, a stray acknowledgement and an
uncached transactional access, in that order. The others are still counted in
``EV_BAD_TXN`` by the unit that raised them.

Errors found by the S and M pipes
---------------------------------

An S pipe operation that reads rows learns of a double-bit error in S6, from
the flags that ``prd_rsp_i`` gave in S4 and S5. A dirty victim's second row
arrives in M5, so the M pipe learns of it there. tn_tag then does three things
in that cycle:

* ``err_o`` logs ``ERR_ECC_UNCORR`` with the line address.
* ``abort_o`` requests cause uncorrectable when ``txn_i.active`` is high and
  the line is R or W. The same port carries the abort of a read-set or
  write-set line whose tag was lost.
* For an S pipe line that stays present, the S pipe writes the poison bit and
  ``p_loss_o`` names the line to tn_lsu.

The R and W bits that decide the abort are those of the effective state read
in S1, or at the eviction point M2 for a victim. One tn_tag_rwtrack per pipe
carries them down to the error check and updates them every stage: a retire
of the line sets R, and a commit or abort pulse clears R and W. A retire in
the S6 or M5 cycle itself is counted too, which orders it before the error. A
transactional drain counts as W from S1, because it sets W in S5. A victim is
invalid from M2 on, so only the pulses can change its bits after that.

tn_lsu treats ``p_loss_o`` like ``s_loss_o`` in the cycle it is high: every
executed entry of the line becomes noticed, and loads in C1 to C3 that read the
line are noticed. It needs no match a cycle later, because the poison is
written at the end of the same cycle and a load in C1 after that reads the
poisoned state and returns ERROR. ``s_loss_o`` and ``p_loss_o`` can name
different lines in one cycle, so they are separate ports.

A snoop's outcome leaves S6 on ``snp_done_o`` in the cycle of the abort
request. tn_txn decides the abort in that cycle and answers in the next, and
the snoop's SRSP cannot leave tn_snoop before the next cycle either.

Two threads
-----------

The two hardware threads share every pipe, array and queue. What is kept per
thread is small: the transaction state in tn_txn, the R bit and W ownership of
each line, the signature, the prefetch throttle, and a thread field in each
request that has to know whose it is. Every contract above that reads
``txn_i`` holds for each thread with ``txn_i[t]``, and every abort request
port becomes one port per target thread, so tn_txn keeps its released cause
vector and priority logic once per thread.

Line state and pulses
~~~~~~~~~~~~~~~~~~~~~

``line_state_t`` holds MESI, ``r[NumThreads]``, ``w``, ``owner``, P and poison
(8 bits a line, 8,192 flops). ``owner`` means something only while ``w`` is
set, and writers leave it alone otherwise.

tn_txn drives ``txn_o[t]`` for each thread, with its own ``commit_q`` and
``abort_q``. Both threads can pulse in one cycle. Every reader of the
effective state applies each pending pulse to its own thread's bits:

=====================  ========================================================
pending pulse of t     effective view
=====================  ========================================================
commit                 lines with ``w`` and ``owner`` = t read as M with ``w``
                       clear; ``r[t]`` reads clear; signature t reads empty;
                       thread t reads inactive
abort                  lines with ``w`` and ``owner`` = t read as invalid;
                       ``r[t]`` reads clear; signature t reads empty; thread t
                       reads inactive
=====================  ========================================================

The other thread's bits pass through unchanged. The row select of C0 and the
hit-way-only view of S1 work as released, with the W term now qualified by
``owner``. A pulse of t clears ``r[t]`` on every line and ``w`` on the lines
whose ``owner`` is t, so it still reaches one R bit and one W bit a line, as
the single pulse of the released design did, with the owner compare in front
of W.

tn_tag_rwtrack carries ``r[NumThreads]``, ``w`` and ``owner`` down the S and
M pipes to the uncorrectable check, and each thread's pulse clears that
thread's bits. The check raises ``abort_o[t]`` for every thread t with
``r[t]``, or with ``w`` and ``owner`` = t, while ``txn_i[t].active``. A
transactional drain of thread t counts as ``w`` with ``owner`` = t from S1.

Load pipes
~~~~~~~~~~

``ld_req_i.thread`` travels with the load through C0 to C3 and into its load
tracking table entry. C1 adds one compare to the released suspended check:

* ``sib_w``: the hit way is W in the effective state and its ``owner`` is not
  the load's thread.
* ``own_w``: W with ``owner`` equal to the load's thread. The suspended check
  uses ``own_w`` where it used W, and ``txn_overlap`` from the store merge
  buffer now counts only entries of the load's thread.

A cached load with ``sib_w`` is answered REPLAY with ``RPL_TXN``, in the same
priority slot as the suspended check, so it is never forwarded and never
misses. When the load has ``nonspec`` set, C3 raises ``sib_conflict`` toward
the owner's port of tn_txn. Both compares are one gate level beside the
released W term.

A load's C3 abort requests (``sib_conflict``, ``susp_conflict``, ``uncorr``,
``poison``) carry ``sib_epoch``, sampled in C1 from ``txn_i[target].epoch``,
where the target is the owner for ``sib_conflict`` and the load's own thread
otherwise. Both pipes sample C1 in the same cycle, so one epoch per thread
serves both. tn_txn drops a request whose target is inactive or whose epoch
differs from ``epoch_q[target]`` (Epoch below). Only the load-pipe requests
carry an epoch. The S and M pipe requests read the state of their own cycle,
so ``abort_req_t`` has no epoch.

tn_lsu ORs the two pipes' request bits of each thread for the abort decision.
Beside them, each pipe sets its own bit (its ``Port`` parameter) in
``own_pipes`` when its load raised ``uncorr``, ``poison`` or
``susp_conflict`` against the thread, and in ``sib_pipes`` when it raised
``sib_conflict``, so the OR keeps the pipes apart. tn_txn reads the two masks
only to count stale requests, so they stay off the abort path. A pipe's load raises at most one
request against each thread, and two (one against each) only when a
``nonspec`` suspended load meets its own data and the other thread's W line,
or when a double-bit error is read in a line of both threads' sets.

Forwarding, ``RPL_SMB`` and ``txn_overlap`` come from the store merge
buffer's CAM, which now matches an entry only when its thread equals the
load's. A load never sees the other thread's buffered bytes.

Load tracking table
~~~~~~~~~~~~~~~~~~~

Each entry stores the thread of the load that wrote it. A retire sets
``r[thread]`` on its line, and a noticed
transactional retire raises ``noticed_retire`` on the entry's thread's port.
A load whose LQ id names a tracked entry of the other thread raises
``ERR_LQ_BUSY`` and ``EV_BAD_CORE`` and overwrites the entry, thread included.
Waiting uncached loads of both threads share one take order, because uncached
accesses go to the L2 in the order the block took them.

A replay from the table runs through C1 with the entry's ``susp``,
``nonspec`` and thread, and it is checked like a core load. A replay answered
REPLAY with ``RPL_TXN`` (``sib_w``, or the suspended check) frees its entry in
C3, as a core load's REPLAY leaves none. It raises ``sib_conflict`` or
``susp_conflict`` only when the entry's ``nonspec`` is set. Release 1.1 raised
``susp_conflict`` on every such table replay, because a waiting load could not
be told to replay, and a replay that waited for W to clear could hang the
core.

``inst_done_i.sib_declined`` marks a declined demand fill. Every load waiting
on the slot, or written to it in that cycle, is marked declined, and the table
still replays it ahead of core requests, as ``force_txn``. Such a replay skips the tag result in C1, is
answered REPLAY with ``RPL_TXN`` in C3, frees its entry and raises no abort.
``slot_done_o`` follows the last of them past C1 as for any slot, so the fill
acknowledgement (``installed`` clear) leaves after the core has been told.
``slot_nonspec_o[s]`` is high while a load with ``nonspec`` waits on slot s.
M1 reads it for the victim choice.

Notices from a sibling drain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

tn_tag raises ``d_loss`` (valid, set, way, thread of the drain) in S1 for
every drain that S1 decides to write, and for no other result, and holds it in
a shift register for five more cycles. ``sib_win_o`` gives the six stages
(``SibWinDepth``) to tn_lsu as ``loss_t`` entries whose thread mask names the
other thread only. They cover C1 in S1 to S6: the write is in S5 and a read in
S6 sees it, so the window ends one cycle late rather than early. tn_lsu treats
every valid entry as a loss of its line for the threads it names, in every
cycle of the window:

* Every executed entry of the other thread on the line that is not noticed yet
  is noticed in the next cycle. Retires and squashes of the same cycle are
  applied first, as for ``s_loss_o``.
* A load of the other thread in C1 to C3 that reads the line is noticed in the
  cycle after its response (after the correction lane for a corrected load),
  whatever data it read. A load already noticed on its way is not noticed
  again.

The line stays present and keeps its state, so, unlike ``s_loss_o``, the
matches do not invalidate anything and the drain's own thread is never
noticed. ``d_loss`` and ``s_loss_o`` cannot come in one cycle, because both
are S1 results. ``p_loss_o`` can, and the three are merged into one mask.
``EV_NOTICE`` counts the merged mask as before.

A transactional drain writes data that the other thread must not read, and a
notice does not keep it off the load port. A load in C1 at S4 or S5 reads the
tag state from before the write, but its C2 reads the new row. tn_tag
therefore marks each window entry whose drain is transactional
(``sib_win_txn_o``, one bit per entry of ``sib_win_o``), and the load pipe
handles such an entry apart:

* A load of the other thread that hits the line in C1 while a marked entry is
  open takes the ``RPL_TXN`` branch of the C1 decision, below ``RPL_TAG`` and
  ``RPL_INSTALL`` and ahead of forwarding, poison and ``RPL_BANK``. It reads
  no line, so it gets no notice from the window.
* The window itself raises no abort, with or without ``nonspec``. A load
  whose C1 state already shows the line W of the other thread keeps
  ``sib_met``, so with ``nonspec`` it still aborts the owner as on any W line.
  That is the case in S6, which reads the state after the write, and for a
  line that an earlier store of the same transaction made W.
* A table replay is checked in the same way and frees its entry, as for any
  ``RPL_TXN`` answer.
* A load whose C1 came before the check read the old row in C2, and its C2 or
  C3 match still gives it the notice of the window, as for a plain drain.

Notices at an abort
~~~~~~~~~~~~~~~~~~~

An abort pulse of thread t invalidates the W lines of t in the effective view,
and no S or M pipe operation reports it, so tn_lsu finds the loads itself. Each
entry of the load tracking table has ``w_line``, one bit per thread, meaning
that the entry's line is W of that thread. The bit is set in two ways:

* C1 reads the line W of t. The mask rides with the load to C3 and is written
  into the entry.
* The store merge buffer drives ``txn_write_o`` (line and thread) when a
  transactional drain is answered DONE in S6, the cycle after its S5 write.
  Every entry whose line address equals it sets the bit, and so do the loads
  in C2 and C3 on that line. A load in C1 then already reads the line W. We
  compare line addresses, because the buffer does not know the way, and an
  executed entry that has not been noticed still holds its line where it read
  it.

A commit or abort pulse of t clears bit t in every entry and in the masks
that C2 and C3 pass on. At an abort pulse of t, an executed entry whose bit t
is set (counting a drain answered in the same cycle) is noticed as for
``s_loss_o``, and retires and squashes of that cycle are applied first. Loads
in C2 and C3 with bit t set are noticed from the pipe, as for the other
losses. C1 needs no such check, because it reads the effective state, in which
the line is already invalid, so the load misses. A drain whose S5 falls in the
pulse cycle or later is dropped and writes nothing, so it never sets a bit.

Only the aborting thread's loads can hold such a bit in practice. A load of
the other thread never reads a W line of t, and one that read the line before
t's drain was noticed by the drain window.

Squashed loads and notices
~~~~~~~~~~~~~~~~~~~~~~~~~~

The table clears the squashed ids of the cycle from the merged notice mask
after it ORs in the pipe notices, so no path can name a load squashed in the
cycle of its loss. Each pipe stage gives its in-flight notice only for a load
that has not been killed (``kill`` in C1 and C2, ``c3_live`` in C3). A table
replay picked in the cycle of its squash still enters C0, so the pipe keeps
the previous cycle's squash mask (``sq_prev_q``) and kills such a replay in
C0 as well.

S pipe drain check
~~~~~~~~~~~~~~~~~~

``drain_req_o`` gains ``thread``, and ``txn_behind`` now means a younger live
transactional entry of the same thread. S1 decides a drain in this order
(D3, with step 3 and the abort of step 6 new):

#. DROPPED, when the drain is transactional and ``txn_i[thread]`` is not
   active (or a pulse of that thread's abort was seen in S1 to S5);
#. CANCELLED, RETRY on a parity error, NOT_OWNED, as released;
#. sibling W, a line W with ``owner`` not the drain's thread. RETRY, and
   ``abort_o[owner]`` with cause conflict and ``sibling`` set;
#. own W: the released plain and suspended rules, with the suspended flag
   and ``txn_behind`` of the drain's thread;
#. RETRY for a clean-before-write without an entry or the token, as released;
#. write. When ``r`` of the other thread is set (after the retires of this
   cycle), ``abort_o[other]`` with cause conflict and ``sibling`` set.
   ``d_loss`` names the line for the other thread.

So a sibling R abort and the notices happen only on the pass that writes, and
a pass that fails for its own reasons raises nothing against the other
thread. A drain dropped between S2 and S5 by its thread's abort keeps what its
S1 did. The S1 decision now reads ``owner`` and the other thread's ``r`` bit
from the row already selected for the hit way, and its new abort request
joins tn_txn's cause vector of the owner. The latest path of the released
block runs through the S1 compare, the drain decision and the abort decision,
so this path is timed again first.

The drain halt, epoch and rewind of D4 to D7 are unchanged. A sibling W RETRY
halts and rewinds like any other RETRY, and its second pass finds the line
invalid and answers NOT_OWNED.

Store merge buffer
~~~~~~~~~~~~~~~~~~

Every entry keeps its ``thread``. The buffer keeps one age order for both
threads (``head_q``, ``send_q``, ``tail_q`` as released) and, per thread, the
index of that thread's youngest live entry (``young_q[t]``, with a valid bit).

Each entry also has an offered mark. It is set in the cycle after the entry
is first offered (``drain_req_o`` or ``unc_st_o`` valid for it), stays set
while it drains, and is cleared when a rewind sends the entry back to owned.
A store of thread t merges into ``young_q[t]`` when that entry is live,
cacheable, on the same row, has the same ``txn`` and ``susp``, has the mark
clear and is not offered in this cycle. Otherwise the store takes the tail.
The released condition looked at the tail entry and ``send_q`` only, which is
enough when the youngest entry is the tail. With two threads the youngest
entry of a thread can be anywhere behind ``send_q``, and the mark saves a
pointer-range compare on the store path.

Two threads that store to consecutive addresses at once therefore fill a row
each in four of their own stores, as one thread does, and the rates of Drain
rate hold for the port as a whole. Without the per-thread merge, alternating
stores would each take an entry, four entries would land on one set, and the
same-set wait would space their drains. No test measures the two-thread rate
yet.

Per thread, the buffer also drives:

* ``txn_busy_o[t]``: a live transactional entry of t, or a dead one in
  flight, for t's commit;
* ``st_idle_o[t]``: no entry of t, and no ``own_live`` MSHR whose ownership
  request was made for an entry of t. tn_mshr records the thread of every
  ownership MSHR at allocation, and a shared probe (``SMB_SHARE``) does not
  change it;
* the abort of t, seen in the cycle after the decision as released, marks
  the transactional entries of t dead and leaves every other entry alone.
  The entries are dead only from the cycle after the pulse, so the load
  lookups skip them in the pulse cycle itself, as the tag view does for W
  lines.

Epoch
~~~~~

tn_txn keeps ``epoch_q[t]`` and flips it in the cycle in which an outermost
TBEGIN of t is taken and answered ``BEGIN``. ``txn_o[t].epoch`` shows the
register. A load-pipe request is dropped unless ``txn_i[target].active`` and
its epoch equals ``epoch_q[target]`` in the cycle it arrives. Each pipe of
``sib_pipes`` whose request is dropped, and each pipe of ``own_pipes`` whose
request is dropped for its epoch alone, adds one to ``EV_STALE_CONFLICT`` in
tn_txn, registered with the other events. The counter has two sources (tn_txn
and tn_conflict). A request of the current epoch that arrives in the cycle of
the commit decision is in the cause vector and wins, as released.

One bit is enough. A request is at most two cycles old when it arrives, and
two outermost TBEGINs of one thread are at least three cycles apart, because
a commit or abort decision comes between them and the next TBEGIN is taken
no earlier than the cycle after that decision.

Victim choice and declined fills
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The install request gains the fill's ``thread`` and ``own`` (the MSHR was an
ownership request, a ReadUnique or Upgrade of the store merge buffer). tn_mshr sets the thread at allocation (the load, the
ownership probe, or the prefetch candidate) and moves it to the promoting
load's thread when a demand load promotes a prefetch. The slot takes both at
the last beat.

M1 chooses the victim on the effective state, by class, and pseudo-LRU inside
the class:

#. invalid;
#. ``r`` and ``w`` clear, P lines first;
#. any ``r`` set, ``w`` clear;
#. ``w`` with ``owner`` = the fill's thread;
#. ``w`` with ``owner`` = the other thread, only for a demand fill with
   ``own`` or ``slot_nonspec_i``.

Here ``own`` is ``inst_req_i.sib_evict``, which tn_mshr sets for a store's
ownership fill. A prefetch fill stops after class 3 and is declined, as
released. A demand fill that reaches class 5 without ``own`` and without
``slot_nonspec_i`` is declined the same way, and ``inst_done_o.sib_declined``
is set. Its ``keep_sharer`` is set when the line hits either
signature, and the install sends ``inst_done_o`` with ``installed`` clear.
tn_mshr raises ``slot_ready_o`` for the slot as for any other fill, and tn_lsu
takes the decline from ``inst_done``. A class 4 or 5
victim raises ``cap_req_o[owner]`` and waits for that thread's capacity
abort. After any wait M1 chooses again, so a commit of the owner in the
meantime turns the victim into a class 2 or 3 way. ``cap_req_o`` carries
``sibling`` (``cap_sibling_o``) when the owner is not the fill's thread, for
``SEV_T0_ABT_SIBLING`` and ``SEV_T1_ABT_SIBLING``.

``slot_nonspec_i`` is read in the M1 cycle of the choice. A load that joins
later is too late, as released, and a decline it misses is answered on its
replay by a new miss.

M2 and the eviction point are unchanged. tn_conflict inserts an R victim into
each signature whose thread has ``r`` set on it.

Signatures
~~~~~~~~~~

tn_conflict holds two signatures and one set of H3 hashes. ``sig_s_req_o``
and ``sig_m_req_o`` keep their single line, and the hash stage serves both
banks of both signatures, so the lookup stays two stages long.

* A snoop's lookup returns one hit bit per thread, and ``snp_verdict`` gives a
  per-thread abort and cause. The response is shared when either thread has
  an active transaction and an R or signature hit of that thread.
  ``snp_abort_o[t]`` goes to each thread it hits, both in one cycle if both.
* An install's lookup returns ``sig_m_hit_i[t]`` for each thread. The install
  point sets ``r[t]`` when ``sig_m_hit_i[t]`` was seen in M1 and
  ``txn_i[t].active`` holds at the install, and clears P when any bit is set.
* Inserts and clears act on one thread's signature each. A victim with both
  ``r`` bits inserts into both in one cycle.

``EV_SIG_HIT`` can now reach four in a cycle (two lookups, two signatures) and
``EV_SIG_INSERT`` two, and tn_conflict asserts those bounds.

Prefetcher
~~~~~~~~~~

A training carries the load's thread. Stride entries match on PC and thread,
so two threads at one PC train two entries. A next-line candidate takes the
thread of the miss that proposed it, and a stride candidate that of its
entry. tn_txn drives ``abort_hist_o[t]`` per thread, and the throttle of a
candidate uses its thread's history and its thread's ``active`` or
``suspended``. The registered throttle of the released design becomes one
register per thread, read through the candidate's thread.

Each thread has its own candidate queue, and the probe port takes the heads of
the two queues in turn. A stop of thread t flushes queue t as the single queue
was flushed, keeping only a head that is on the probe port and waits for
ready. A head of queue t that is not on the port when the stop takes effect
(because the port holds the other thread's probe) is dropped, so that no
candidate trained before the stop is sent when the stop ends.

Transaction unit
~~~~~~~~~~~~~~~~

tn_txn instantiates its released state, legality table, cause vector and
priority once per thread, indexed by the port. The two copies share nothing
but the error report and the event vector:

* The error report takes thread 0's error when both have one in a cycle, and
  puts the thread into ``err_o`` for ``ERR_LOG.THREAD``. Errors raised by
  tn_lsu carry the load's, store's or entry's thread.
* Per-thread events go to the thread's own counter index
  (``EV_TXN_BEGIN`` or ``SEV_T1_TXN_BEGIN`` and so on). The sibling counter of
  a thread is raised when an abort of that thread is decided in a cycle in
  which any of its requests had ``sibling`` set (the drain check, the
  capacity request of the other thread's fill, or a ``sib_conflict`` that
  passes the epoch check).

``lsu_ev_i`` becomes one ``lsu_txn_ev_t`` per thread, routed by the load's,
store's or entry's thread, or by the owner for ``sib_conflict``.

Read-set extension
------------------

This section places the L2-assisted read-set extension of interface.rst in the
units. The tracking state and the clear sit in tn_conflict. Marks are made at
the eviction point in tn_tag, kept in tn_wb's notice and WriteBack entries and
in tn_mshr's MSHRs and fill buffer slots, checked in S1 by tn_conflict, and
applied at the install by tn_tag. tn_fabric carries the new fields and checks
them, and tn_regs holds ``RS_EXT``, the state fields and the counters.

Tracking state and the clear
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

tn_conflict keeps, per thread, ``rs_state_q`` (``rs_state_e``: IDLE 0, TRACK
1, CLEAR_WAIT 2, CLEAR_SENT 3), ``rs_txn_q`` and ``marked_q``, and one
``clear_q`` mask for the clear in flight (zero when none is). Its inputs are:

============================  =========  =========================================================
signal                        from       meaning
============================  =========  =========================================================
``txn_i[t].outer_begin``      tn_txn     an outermost TBEGIN of t is taken and answered ``BEGIN``
                                         (new field, high in that cycle only)
``txn_i[t].commit_q``,        tn_txn     the pulses, as released
``txn_i[t].abort_q``
``cfg_i.rs_ext``              tn_regs    ``CTRL.RS_EXT`` (new field of ``cfg_t``)
``wb_mark_alloc_i``           tn_wb      threads in the marks of an entry allocated in this cycle
``wb_held_i``                 tn_wb      per thread, some live entry holds it
``rs_clear_gnt_i``            tn_fabric  REQ takes the ReadSetClear in this cycle
``rs_clear_ack_i``            tn_fabric  an ``RSP_CLEAR_ACK`` passed its check in this cycle
============================  =========  =========================================================

``rs_clear_req_o`` is valid while ``clear_q`` is zero and some thread is in
CLEAR_WAIT with ``wb_held_i`` clear, and carries those threads. In the cycle
of ``rs_clear_gnt_i`` the mask goes into ``clear_q`` and those threads go to
CLEAR_SENT. At ``rs_clear_ack_i`` each thread of ``clear_q`` goes to TRACK when
its transaction is active, with this cycle's pulse applied, and was begun with
``rs_ext`` set (``rs_txn_q[t]``, or an ``outer_begin`` in this cycle). The other
threads of ``clear_q`` go to IDLE, and ``clear_q`` is cleared. ``outer_begin`` loads
``rs_txn_q[t]`` from ``cfg_i.rs_ext`` and moves IDLE to TRACK when it is set.
A pulse of t moves TRACK to CLEAR_WAIT when ``marked_q[t]`` is set and to IDLE
otherwise. No entry can be allocated with the mark of t in the pulse cycle,
because the marks at ``evict_o`` have the pulse applied. ``marked_q[t]`` is
set by ``wb_mark_alloc_i`` and cleared on every entry into TRACK.

tn_conflict drives ``rs_track_q`` (per thread, ``rs_state_q`` is TRACK) and
``clear_busy_q`` straight from flops. Each reader applies its own copy of the
pending pulse to ``rs_track_q``, as tn_tag does for the line state, so the
pulse never enters a unit late through a port. The state changes only at clock
edges, and an ``outer_begin``, a grant or an acknowledgement is seen by the
readers from the next cycle. ``rs_track_q``, ``rs_idle_q`` (per thread,
``rs_state_q`` is IDLE) and ``clear_busy_q`` are flops of their own, loaded
from the next state beside ``rs_state_q``, which adds five flops to the table
below.

tn_conflict also drives ``rs_track_next_o``, the value that ``rs_track_q``
loads at the next edge. Its one reader is tn_tag, which registers it into a
copy of ``rs_track_q`` for M2 (Tag unit timing). ``TagTrackCopy`` in tn_l1d
checks that the copy equals ``rs_track_o`` in every cycle. The path runs from
tn_txn's ``outer_begin`` and tn_fabric's acknowledgement through the next
state of tn_conflict into that flop.

``rs_idle_o`` is the one output with the pending pulse applied. Its only
reader is tn_fabric, which judges bad marks against it, and interface.rst
makes a thread whose pulse leaves TRACK with ``marked_q`` clear IDLE in the
pulse cycle. tn_conflict drives ``rs_idle_o[t]`` high when ``rs_idle_q[t]`` is
set, or when ``rs_track_q[t]`` is set, ``marked_q[t]`` is clear and
``txn_i[t]`` carries a pulse. Every input of this AND-OR is a flop, so the
decision of a cycle reaches no flop of tn_conflict, and the path from
tn_txn's pulse flops through tn_conflict and tn_fabric to tn_mshr passes two
units. An assertion checks that ``rs_idle_o`` is the state with the pulse
applied. An acknowledgement in the decision cycle, below, leaves the state in
TRACK with ``marked_q`` clear when the pulse comes, so ``rs_idle_o`` shows IDLE
from the decision cycle + 1, as every other reader sees it. The layouts of
tn_conflict and tn_fabric (``make pnr-unit``) have not been run with
``rs_idle_o`` in this form.

``rs_state_q`` still holds TRACK in the pulse cycle, so tn_conflict applies
the pulse to it before the other events of that cycle:

* An ``outer_begin`` in the pulse cycle sees IDLE or CLEAR_WAIT, and from IDLE
  with ``rs_ext`` set it returns to TRACK at once.
* An acknowledgement in the decision cycle finds the transaction active and
  moves the thread to TRACK with ``marked_q`` clear. The pulse of the next cycle
  then moves it to IDLE. Every reader, which applies the pulse, sees IDLE from
  the decision cycle + 1, and only ``rs_state_o`` shows TRACK in that one
  cycle, as it does in the pulse cycle of any tracked transaction.

A grant loads ``clear_q`` only while ``rs_clear_req_o`` is nonzero, so a grant
with nothing requested, or one during a clear in flight, changes nothing.
``wb_mark_alloc_i`` sets ``marked_q`` even in a cycle in which the thread
enters TRACK, although the assertions below rule that cycle out.

The assertions of tn_conflict: a thread is in TRACK only while
``txn_i[t].active`` (the pulse cycle aside), a clear is requested only for
threads that no entry holds and no entry holds a thread of ``clear_q``,
``clear_q`` is never loaded while it is nonzero, an acknowledgement changes no
thread outside ``clear_q``, and an entry is allocated and a victim is marked
only with threads in TRACK. The states CLEAR_SENT and the bits of ``clear_q``
agree, and the output flops agree with ``rs_state_q``. A cover point is
placed on every transition of the table in interface.rst and on the same-cycle
cases above.

Victim marking in M2
~~~~~~~~~~~~~~~~~~~~

tn_tag_mevict computes the marks in M2 from the victim's effective R bits
``rv`` and ``rs_track_q`` with the pulses applied: the victim is marked when
``rv`` is nonzero and every thread in ``rv`` tracks, and its marks are then
``rv``. A marked clean victim asks for ``ntc_free_i``, as a clean victim that
is not R does, and without it the install goes back to M0 as released. The
marks join ``evict_o`` (new field ``marks`` of ``evict_t``). They ride the M
pipe's stage registers from M3 to ``evict_o`` (field ``vmarks`` of ``mop_t``),
and every stage load and ``evict_o`` itself clear the thread of a pending
pulse, so a pulse on the way removes the thread's mark as it removes its R
bit. tn_tag_rwtrack follows only dirty victims from M3 to M5, while a clean
victim leaves in M3, so it does not carry them.

The entry check needs no separate test for an empty R set. A clean victim
needs an entry when ``rv & ~track`` is zero, which holds both for a victim
that is not R and for a marked one, so the check adds one AND level to the
released one, on registered inputs.

At ``evict_o``:

* tn_wb allocates a notice entry for a clean victim that is not R or has
  marks, unless ``evict_upgrade_o`` is high, and a WriteBack entry for a dirty
  victim. Both take the marks.
* tn_conflict inserts the victim into the signature of each thread in its
  carried R bits when it has no marks, or when ``evict_upgrade_o`` is high. It
  counts ``EV_RSX_SIG_TRACK`` for each such insert of a thread in TRACK.
* tn_mshr records the notice for the fill acknowledgement as released.

Notice and WriteBack entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each notice entry and each WriteBack entry of tn_wb gets two thread masks:

* ``marks``: loaded at allocation, and cleared bit by bit by each thread's
  pulse. Only the snoop search reads it.
* ``held``: loaded at allocation with the same value, and kept until the
  entry frees at its acknowledgement. The messages carry it.
  ``wb_held_o[t]`` is the OR of ``held[t]`` over the live entries, and
  ``wb_mark_alloc_o`` names the threads of an allocation in its cycle.

A WriteBack leaves on REQ with the entry's ``held`` mask as its marks, and
tn_wb counts ``EV_RSX_MARKED_WB`` when it is nonzero. tn_wb drives
``ntc_marks_o`` (the ``held`` mask of every notice entry), and tn_mshr puts
the entry's mask into ``victim_marks`` when it sends the fill
acknowledgement. The messages keep the marks that a pulse cleared from
``marks``, so that the ports show every entry that holds a thread. A
WriteClean entry has no marks.

A free entry keeps both masks at zero, so ``wb_held_o``, ``ntc_marks_o`` and
the snoop search need no valid term. The marks at ``evict_i`` never name a
thread that pulses in that cycle, which tn_wb asserts, and it still clears
such a thread from the new entry's ``marks``.

The snoop search is a third line query of tn_wb. ``snp_mark_query_i`` carries
the line of the snoop that S0 may take in this cycle, and ``snp_mark_rsp_o``
returns, in the same cycle, the OR of ``marks`` over the live notice and
WriteBack entries of that line. No entry of the line can be allocated in that
cycle, because the M pipe holds the set from M0 to the install and S0 takes
no snoop of a set that the M pipe holds. An entry of the line can be freed in
the S0 or S1 cycle only by an acknowledgement that the L2 sends after the
snoop has been answered, or after it applied the marks that the snoop then
carries, so the search and the snoop agree.

MSHRs and fill buffer slots
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each MSHR gets ``rs_bit`` (a thread mask), loaded at allocation from
``rs_track_q`` with the pulses applied, whatever the request (load, ownership
probe, prefetch). A reissue as ReadUnique and a promotion keep it. At the last
beat the slot takes it. Each thread's pulse clears its bit in every MSHR and
slot.

A slot also keeps ``marks``, the marks of the answer's first beat as tn_fabric
passes it on. When the second beat's marks differ, tn_mshr reports
``ERR_FAB_MARK_SPLIT`` with the id on its ``err_o``, counts one in
``EV_BAD_FABRIC``, and clears the slot's marks. An uncached read's slot keeps
no marks.

The slot takes the marks with the first beat that reserves it, and the last
beat compares its own against them when it converts the MSHR. The split
report keeps only the MSHR id. It waits behind a report of RDAT and one of
RSP, so a poisoned last beat with split marks gives two reports, the
poisoned fill first. A split that comes while an earlier one still waits
replaces it in the log, and ``EV_BAD_FABRIC`` and ``ERR_COUNT`` still count
both.

The install request register in the fill buffer keeps clearing ``rs_bit`` at
each pulse while it waits for ``inst_ready_i``, and ``inst_req_o.rs_bit`` has
the pulse of its own cycle applied. Nothing else of a waiting request
changes. A dataless Upgrade grant carries neither marks nor ``rs_bit``.

``victim_marks`` is read from ``ntc_marks_i`` when the fill acknowledgement
is loaded into the SRSP register. The notice entry is live then, because the
L2 can acknowledge the notice only after it has the fill acknowledgement.

The install request carries the slot's ``marks`` and ``rs_bit`` (new fields of
``inst_req_t``). tn_tag carries both from M0 to the install point in its
stage registers, and each thread's pulse clears that thread's ``rs_bit`` on
the way. The install point sets ``r[t]`` when the released signature term of
t is set or when both ``marks[t]`` and ``rs_bit[t]`` are, and clears P when
either term is set. The new term is one gate level beside the signature term
of the R write. tn_tag counts ``EV_RSX_MARK_INSTALL`` when the
marks term sets a bit, and ``EV_RSX_OLD_MARK`` when ``marks & ~rs_bit`` is
nonzero. A declined fill writes nothing and counts nothing. tn_mshr counts
``EV_RSX_MARKED_NOTICE`` for each fill acknowledgement that leaves with
nonzero ``victim_marks``.

Snoops and the S1 check
~~~~~~~~~~~~~~~~~~~~~~~

Each snoop queue entry of tn_snoop keeps the snoop's ``marks`` as tn_fabric
pushed them. tn_snoop drives ``snp_mark_query_o`` with the line of the snoop
that it offers to S0, and puts the snoop's marks and tn_wb's answer
(``entry_marks``) into ``s_req_o`` (new fields of ``s_snp_req_t``). tn_tag
registers them into S1 with the snoop, and ``snp_check_o`` carries both to
tn_conflict (new fields of ``s_snp_check_t``). A snoop that S0 takes again
after a hold is searched again in that cycle.

A snoop that meets a tag parity error in S1 waits in the S pipe's replay
buffer for the repair of its set, and S0 takes it from there, not from
tn_snoop, so no new search is made. The replay entry keeps both masks of the
first take, and an ``evict_o`` of its line while it waits ORs the victim's
marks into its ``entry_marks``. Without that, an install that evicts the line
during the wait would leave a marked entry that the replayed snoop does not
see, and the line is in no signature. A bit kept from the first take cannot
be stale, because the entry that gave it cannot be acknowledged before the
snoop is answered. tn_tag cannot see ``evict_upgrade_o``, so a clean victim
whose line has an Upgrade in flight adds its marks too, although it gets no
entry. It goes into the signature of the same threads, so the snoop still
aborts them, but a peer's SnpInvalid then reports cause conflict where the
interface gives signature hit, and the counters differ.

In S1, tn_conflict forms ``mark_hit[t]``, which is set when ``marks[t]`` or
``entry_marks[t]`` is set and thread t tracks (``rs_track_q`` with the pulses
applied). For a SnpInvalid a mark hit joins the released abort OR of the
thread, with cause capacity when ``evict`` is set and conflict otherwise, and
``abort_req_t`` gets a new bit ``mark`` for the counters. For a SnpShared a
mark hit sets ``answer_shared``, also when the line is W of the same thread
and the snoop aborts it, so ``answer_shared`` and an abort can come together
only through a mark. ``EV_RSX_OLD_MARK`` counts a checked snoop with
``marks & ~track`` nonzero. A snoop with a mark hit is left out of
``EV_SNP_SPEC_SAFE``. Every input of ``mark_hit`` comes from a register, apart
from the snoop's ``valid``, which gates the released terms as well. The term
settles long before the tag compare, and the check adds one AND-OR per thread
into the released OR. The path through the S1 compare and tn_txn's abort
decision is the latest one of the block, and it gains nothing in series.

The signature insert of an eviction is forwarded into the S1 lookup of the
same cycle, and the insert now also reads ``evict_upgrade_i``. tn_mshr drives
it from registers (M pipe), so only the hash of the victim's
line reaches ``snp_abort_o`` through the forward, as before the extension.

tn_txn raises ``SEV_T0_ABT_MARK`` or ``SEV_T1_ABT_MARK`` when an abort of the
thread is decided in a cycle in which one of its requests had ``mark`` set,
as it does for ``sibling``.

Tag unit timing
~~~~~~~~~~~~~~~

Every pipe of tn_tag now reads its line state from a register. The S pipe's
row is registered in S0 for the set that S0 takes, and the M pipe's in M0 for
the set that M1 will hold (the M0 pick, or M1's own set while it stalls). Both
registers load from ``state_d``, the next state of the array, so they hold
exactly what the array holds for their set in S1 and M1. The load ports
still select from the array and apply the writes to the selected row,
because their set comes from ``ld_req_i`` early in the cycle and the late
writes would otherwise lie in front of the set multiplexer. The S0 and M0 sets
come out of their picks, after the writes and pulses have settled, so there
the multiplexer is the better last step before the register.

The S row moves on to S2 with the writes and pulses of S1 applied, and the S2
line read selects the S2 way from that register. The snoop's state write and
the row read request on ``prd_req_o`` therefore no longer wait for a read of
one line of 1,024. The line of ``sig_m_req_o`` is taken from the head of the
retry queue, or from the MSHR's request when the queue is empty, because an
install in M0 can only be one of these two. Only its valid bit waits for the
M0 pick. Assertions check each row register against the array
(``SRowStale``, ``S2RowStale``, ``MRowStale``), that M1's op belongs to the
registered set, and that the line of ``sig_m_req_o`` is M0's.

The flops of the 1,024 lines take a retire's R bit one cycle late. tn_tag_state
registers the retires of the cycle (``ret_held_q``, with the thread's active
bit applied) and ORs them into the lines in the next cycle, ahead of the pulse
view and that cycle's writes, which is the order the bits would have had in the
flops. The array is read only through that OR (``state_view``), so every
reader sees what an immediate write would have left. A retire never changes
the valid state of a line, so a line that was valid after the writes of the
retire's cycle is still valid when the held retire reaches it. The rows
loaded in the retire's own cycle take it directly: the S and M rows apply it
after their set multiplexer, and the load ports, the S2 row and M2's line
apply it with the other writes, as before. The retire port then loads those
few rows and the S1 and error checks, instead of the write decode of every
line, which was a third of its time to ``snp_check_o`` in the unit's
layout.

We made these changes after the unit layout of ``make pnr-unit UNIT=tn_tag``
missed setup at WC by 91.3 ps. The failing paths ran from S2 through the S2
line read to ``prd_req_o`` (-91.3 ps), from M1 through the M1 row read and
tag compare to ``probe_rsp_o`` (-90.8 ps), from M1 through the M0 pick to
``sig_m_req_o`` (-49.8 ps), from ``snp_req_i`` through the S0 pick into the
S0 row read (-41.7 ps), and into a load port's row (-11.9 ps). The release 1.2.1 layout of the unit had met setup by 28.0 ps, and
none of these paths was changed by the extension except the S0 row read, so
most of the loss came from the larger unit (174,761 cells against 169,696).

After the change the unit layout meets setup by 152.8 ps at WC and
516.2 ps at BC, with hold slacks of 18.1 ps and 23.6 ps (``make pnr-unit
UNIT=tn_tag``). The unit has 148,725 cells instead of 174,761, mostly because
the two reads of one line of 1,024 are gone. ``make synth`` meets the clock
with 48 ps beyond the block's setup margin. Its worst paths end at the S0 row
register, from ``ret_lq_id_i`` through the retire's R write in ``state_d``, and
from the M2 register. A run of the tree before the bad-mark change in
tn_conflict gave 7 ps, on the path from the M5 register through the S0 pick,
which shows how much the estimate moves between runs.

M2 reads its line from a register as well. In M1, ``st_ln_ref_next_o`` names
the set of M1 and the way that M2 will hold (the victim, the hit way of an
Upgrade or the repair's way), for every op in M1, whether it moves on or not.
tn_tag_state applies the writes and pulses of M1 to the M row, selects that
way last, because it comes late from the victim choice, and registers the
line. The register holds what the array holds for M2's line, which M2 used
to read from one line of 1,024 behind its set and way. M2 applies its pulses
to it for the victim marks, ``evict_o`` and the lost tag, as before.

tn_tag keeps a copy of tn_conflict's ``rs_track_q``, loaded from
``rs_track_next_o``, as it keeps one of tn_txn's state. With the line
register and the copy, M1 decides M2's go from the next values of everything
M2 checks (Eviction point), and ``m_loss_o`` leaves the unit from a flop
through one AND-OR. M1 does not apply the pulses of M2, because they come from
``txn_next_i`` and the aborts of the cycle, which end the longest chains between the
units (a retire's R bit through the S1 check and tn_txn back into tn_tag's
copy). M2 reads them from a copy of its own, so the decision does not wait on
the fanout of the pulse flops. The S pipe gives M1 the reservations of the
next cycle as an OR over the next values of S2 to S6 (``reserved_next_o``),
and counts the same values into the register that S1 compares with the free
entries.

Assertions tie the early values to the late ones:

=====================  ============================================================
assertion              check
=====================  ============================================================
``MLineStale``         the line register equals ``state_view`` at its set and way
``MLineLate``          M2's view equals the view of the array read at M2's set and
                       way, which M2 used before
``MLineOutsideRow``    M1's line lies in the registered M row
``M2LineFromM1``       M2's set and way are those that M1 named
``ReservedAhead``      the next reservations equal those of the next cycle
``PulseCopy``          M2's copy of the pulses equals the pulses
``UntrackedOfView``    the untracked threads equal the rule with the pulses applied
``EvictFromWriteSet``  no victim that M1 passes on for eviction is in a write set
``GoDecidedAhead``     the registered go equals M2's own check
``LossIsStateWrite``   ``m_loss_o`` is valid exactly with M2's state write
``LossLine``           and then names its set and way
``LossAnnounced``      a valid ``m_loss_o`` carries the line that ``m_loss_next_o``
                       named in the cycle before
``TagTrackCopy``       tn_tag's copy equals ``rs_track_o`` (in tn_l1d)
=====================  ============================================================

``make budgets``, run from the committed ``syn/tn_l1d.sdc``, gives tn_tag's
``m_loss_o`` 200 ps from the edge to the port instead of 1,020 ps, and the
factor of the block goes from 0.707 to 0.962. The limiting chain is now the
retire itself: ``m_loss_o`` into tn_lsu's ``ret_rset_o`` (655 ps), the S1 check
to ``abort_o`` (830 ps), and tn_txn's ``txn_next_o`` back into tn_tag's copy.
``make synth`` still meets the clock, with 15 ps beyond the block's setup
margin, and its worst path now runs from the pulse flops through M1's victim
choice into the register of M2's go. Since these runs, the retire takes only
the valid of ``m_loss_o`` behind its select (Transactions). Neither ``make
budgets`` nor ``make synth`` has been run on that change.

Fabric
~~~~~~

* REQ: the ReadSetClear joins the REQ arbiter ahead of tn_mshr and tn_wb,
  which keep their round robin. The round robin does not move in a cycle that
  the clear wins. ``fab_req_t.marks`` takes the clear's mask, or a
  WriteBack's marks. The clear is not entered in tn_fabric_check's table of
  requests, because its id 0 belongs to MSHR 0. tn_fabric counts
  ``EV_RSX_CLEAR`` in the cycle in which the clear is on ``req_o``.
* SNP: when a snoop is pushed into the snoop queue, one cycle after
  ``snp_valid_i``, its marks of threads in ``rs_idle_o`` (IDLE with the
  pending pulse applied) are removed and reported as ``ERR_FAB_BAD_MARK``
  with the snoop's line, through the snoop error queue. A snoop beyond its
  credits is dropped before this check.
* RDAT: a beat of a read that passes the released checks has its marks of
  threads in ``rs_idle_o`` removed and reported through the RDAT error queue,
  which then holds at most one error per beat as before. The beat goes to
  tn_mshr with the remaining marks. Uncached reads are not checked.
* RSP: code 3 is ``RSP_CLEAR_ACK``. After the credit check it passes when
  ``clear_busy_q`` is set and goes to tn_conflict as ``rs_clear_ack_o``.
  Otherwise it is ``ERR_FAB_BAD_OP``, as ``RSP_RESERVED`` was. Its id is not
  checked, and it goes neither to tn_mshr nor to tn_wb nor into the table.

A bad mark shares its channel's place in ``EV_BAD_FABRIC`` with the
channel's other bad input, because a snoop beyond its credits and a beat
that fails a released check are dropped before their marks are looked at.
tn_fabric therefore counts at most six a cycle, and the seventh of
``ev_max`` is the split marks of tn_mshr. The RDAT marks are checked in
tn_fabric_check, which takes ``rs_idle_o`` and ``clear_busy_q`` for this.

The later mark checks agree with this one. A mark that passes it names a
thread that is not IDLE in the check cycle. If that thread has left TRACK by
the time the snoop reaches S1, or the answer installs, tn_conflict or tn_tag
counts the mark as old in ``EV_RSX_OLD_MARK``, and a removed mark is counted
only in ``EV_BAD_FABRIC``. A bad mark is removed before the slot takes the
marks of a first beat or compares those of a second, so when a pulse falls
between the two checks of one answer, the beats differ and tn_mshr reports
``ERR_FAB_MARK_SPLIT`` as for any other split.

tn_regs registers ``CTRL.RS_EXT`` into ``cfg_o``, reads ``RS_STATE`` from
``rs_state_q``, and adds the counters of registers.rst.

Install rate
~~~~~~~~~~~~

A marked clean victim holds a notice entry from M2 to its acknowledgement,
about 48 cycles with the 40-cycle L2 model, as a clean victim that is not R
does today. A tracked transaction that evicts clean read-set lines without a
break therefore installs at most about eight lines per 48 cycles, the rate of
release 1.2 for clean victims that are not R. Dirty read-set victims are
bounded the same way by the eight writeback entries. No target applies inside
such a transaction, and the rate is to be measured by the large read-set test
when it is written.

Flops
~~~~~

================================================================  ======
item                                                              flops
================================================================  ======
``rs_state_q``, ``rs_txn_q`` and ``marked_q`` of two threads      8
``rs_track_q``, ``rs_idle_q`` and ``clear_busy_q``                5
``clear_q``                                                       2
``marks`` and ``held`` of 8 notice and 8 WriteBack entries        64
``rs_bit`` of 24 MSHRs                                            48
``rs_bit`` and ``marks`` of 8 fill buffer slots                   32
the install request register and the split-marks report           10
marks of 4 snoop queue entries, and two masks into S1             12
marks and ``rs_bit`` in the M pipe stages and the retry buffer,   about 46
and victim marks
``CTRL.RS_EXT``                                                   1
total                                                             about 230
================================================================  ======

The eight new 32-bit counters add 256 flops in tn_regs. The estimate of about
150 made when the extension was planned counted a pending-acknowledgement
count per thread instead of the ``held`` masks, and left out the marks in the
slots and in the M pipe. A count would need the unpulsed marks of each entry
anyway, to know which threads an acknowledgement releases.

Events
------

Every unit drives ``ev_o`` (``ev_vec_t``), which holds for each ``event_e``
kind the number of events that the unit saw in the cycle, as an ``ev_cnt_t``
of ``EvCntW`` bits. A unit does not merge two events of one kind. The top
adds the ten ``ev_o`` vectors kind by kind, and tn_regs registers the sum
before it adds each count to its 32-bit counter. Most kinds have one source,
so the sum is a wire for them, and the widest step is one 32-bit add of a
7-bit count per counter.

==============  ==============================================================  ============
unit            events                                                          most a cycle
==============  ==============================================================  ============
tn_lsu          hits and misses per port, ``EV_ST_ACCEPT``                      1
tn_lsu          replays by cause, one per REPLAY response                       2
tn_lsu          ``EV_NOTICE``, one per LQ id in ``ntc_mask_o``                  64
tn_lsu          ``EV_BAD_CORE`` (misaligned loads and stores, free retires,     7
                busy LQ ids)
tn_lsu          ``EV_BAD_TXN`` for transactional accesses with no transaction,  7
                uncached transactional accesses, accesses with both ``txn``
                and ``susp`` (a load's in C1, beside the C3 load of its
                pipe), and noticed retires
tn_txn          ``EV_BAD_TXN`` for illegal commands and stray acknowledgements  4
                of both threads
tn_txn          begins, commits, aborts by cause, ``EV_TXN_SUSPEND``,           1
                ``EV_ABT_SUSP``, the sibling aborts, each in its thread's
                counter
tn_txn          ``EV_STALE_CONFLICT``, one per load pipe and target thread      4
tn_tag          fills, tag repairs, snoops by type                              1
tn_tag          ``EV_PF_USEFUL``, one per line whose P bit a demand hit clears  2
tn_data         ``EV_ECC_CORR`` and ``EV_ECC_UNCORR``, one per read             4
tn_conflict     ``EV_SIG_HIT``, one per lookup of one signature that hits       4
tn_conflict     ``EV_SIG_INSERT``, one per signature written                    2
tn_conflict     ``EV_SNP_SPEC_SAFE``, stale capacity requests                   1
tn_wb           WriteBacks and WriteCleans                                      1
tn_snoop        snoop responses with data                                       1
tn_pf           prefetch probes                                                 1
tn_fabric       ``EV_BAD_FABRIC``, one per bad message or credit return         6
tn_fabric       ``EV_RSX_CLEAR``                                                1
tn_conflict     ``EV_RSX_OLD_MARK`` for snoops                                  1
tn_conflict     ``EV_RSX_SIG_TRACK``, one per signature written                 2
tn_tag          ``EV_RSX_MARK_INSTALL``, ``EV_RSX_OLD_MARK`` for installs       1
tn_wb           ``EV_RSX_MARKED_WB``                                            1
tn_mshr         ``EV_RSX_MARKED_NOTICE``, ``EV_BAD_FABRIC`` for split marks     1
tn_txn          ``SEV_T0_ABT_MARK`` and ``SEV_T1_ABT_MARK``, in the two-thread  1
                window
==============  ==============================================================  ============

``ev_max`` in ``tn_pkg`` gives the bound of each kind summed over the units,
and tn_regs asserts it on its input. With the read-set extension the bound of
``EV_BAD_FABRIC`` becomes 7 (six channels and the split marks of tn_mshr),
and that of ``EV_RSX_OLD_MARK`` and ``EV_RSX_SIG_TRACK`` is 2. tn_lsu asserts that the replay counts
together stay within the two ports, tn_data that the two ECC counts stay within
its four readers, tn_conflict its bounds of four and two, tn_tag its bound of
two, and tn_txn its bound of four stale requests.

Most units register ``ev_o``. tn_tag and tn_pf drive it without a register,
from their pipe stage registers and the prefetch probe handshake. The
exception is ``EV_PF_USEFUL``, which tn_tag registers because the count reads
the P bits of the lines that the load pipes name at its ports. Either way an
event reaches its counter two or three cycles after it is decided.

Error reports
-------------

Every unit that can raise more than one error in a cycle drives ``err_o`` as an
``err_bundle_t``. Its ``rep`` is the one report that the unit passes on to the
log in the cycle, and ``num`` is the number of reports that the unit counts in
that cycle: ``rep`` itself and every report that it drops. tn_regs adds the
seven ``num`` fields to ``ERR_COUNT``, saturating, and logs the ``rep`` of the
lowest unit number. tn_wb, tn_snoop and tn_txn send a plain ``err_rep_t``,
at most one report a cycle, and the top gives each a ``num`` equal to its
valid bit.

A report that waits in a unit is counted when it leaves on ``rep``. A dropped
report is counted in the cycle after the drop, so every report is counted once
and a logged report is never left out of ``ERR_COUNT``.

==========  ===============================================  ===============================================  ====
unit        reports raised in a cycle                        passed on to the log                             most
==========  ===============================================  ===============================================  ====
tn_lsu      one per load pipe, two free retires and two      port 0, port 1, free retires, busy LQ ids,       7
            busy LQ ids from the tracking table, one         store, in that order. The others are dropped.
            misaligned store
tn_tag      tag lost, dirty line lost, M pipe and S pipe     one pending report per source, taken in that     5
            uncorrectable errors                             order. A second report of a source while one
                                                             waits is dropped.
tn_mshr     RDAT, RSP, split marks                           RDAT, then RSP, then split marks. A waiting      3
                                                             RSP or split report that a new one replaces is
                                                             dropped.
tn_fabric   RDAT, RSP, SNP, one credit return per channel    a queue of two per source (RDAT, RSP, SNP,       7
                                                             credit returns), in round robin. A report to a
                                                             full queue is dropped, and the credit returns
                                                             of one cycle share one queue entry.
tn_txn      one                                              thread 0's error before thread 1's               1
==========  ===============================================  ===============================================  ====

The last column is the largest ``num`` of the unit, which ``ErrNumW`` must hold.
Each unit asserts that a valid ``rep`` comes with a ``num`` of at least one,
and tn_regs asserts the same at its input and that ``ERR_COUNT`` is not 0 while
the log is valid. The fabric proof checks that the reports raised, one per bad
input as ``EV_BAD_FABRIC`` counts them, equal those counted on ``err_o`` plus
those still in the queues.
