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

``lp_bank_busy_i`` is high when the S or M pipe reads the bank in this cycle,
or, for port 1 only, when port 0 reads another row of the same bank. Two loads
to the same row share the read.

A load with a single-bit error gives no response in C3. It returns in C4 on the
correction lane, and tn_lsu asks for a scrub on ``scrub_req_o``.

Misses and the load tracking table
----------------------------------

``lp_miss_rsp_i.result`` tells what a go did:

============  ===================================================================
result        meaning for the load
============  ===================================================================
ALLOC         a new MSHR was taken; the load waits on it (MISS)
MERGE         the line has an MSHR in flight; the load waits on it (MISS)
FILLING       the line is in the fill buffer; the load waits on the slot (MISS)
FULL          no free demand MSHR (REPLAY, MSHR full)
MERGE_FULL    the MSHR or its slot has ``MergeMax`` waiting loads already, or the
              slot's line has just been installed (REPLAY; the load hits when
              issued again)
WB_WAIT       the line has a writeback entry or an unacknowledged victim notice
              (REPLAY, writeback)
============  ===================================================================

When port 0 and port 1 go on the same line in the same cycle, port 0 allocates
and port 1 merges.

``mshr_done_i`` pulses when an MSHR's last beat lands, naming the fill buffer
slot that now holds the line. Every load waiting on the MSHR then waits on the
slot. ``slot_ready_i`` pulses when the slot's line has been installed (or, for
an uncached read, when its data is in the slot). For a fill it comes in the
cycle of ``inst_done_o``, which is also the cycle of the tag write, unless an
earlier announcement is still queued. In that case the slot waits in
``SL_READY`` and is announced from a register, one slot a cycle. The table then replays every
load waiting on the slot, ahead of core requests. ``slot_done_o`` pulses once
for every ``slot_ready_i``, after the last of those replays has passed C1 (at
once if none waited). Only then does tn_mshr send the fill acknowledgement and
free the slot.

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
cycle into the M pipe. Only a core load's first issue trains it, whatever the
answer (HIT, MISS or REPLAY). The load tracking table marks an LQ id when its
load is told to replay and clears the mark at the next other answer, at retire
and at squash. We train this way because loads that replay while the MSHRs are
full come back long after younger ones, and a stride table trained on them sees
no stride at all.

Each stride entry holds the last line, the stride, a 2-bit confidence, the
number of strides already proposed past the last line (``ahead``) and the page
offset of the farthest of them (``front``). A training proposes new lines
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
in M1 on ``probe_rsp_o``; tn_mshr then takes a demand MSHR (Upgrade for S,
ReadUnique when absent, nothing for E or M) and answers tn_lsu on
``own_rsp_i``. A head entry drains through ``drain_req_o``. tn_tag answers each
accepted drain exactly once on ``drain_done_o``:

=============  ==================================================================
result         meaning
=============  ==================================================================
DONE           written; the entry is freed
NOT_OWNED      the line is absent or not E or M; the entry probes again
RETRY          a resource was busy (writeback entry for a clean-before-write)
DROPPED        a transactional drain cancelled by an abort
=============  ==================================================================

A transactional drain into an M line with W clear takes its WriteClean in the
same S pipe pass as the write. S1 checks that the line has no writeback entry
and that one is free, and takes the allocation token. S2 and S3 read both rows, S5 writes
the store and sets W, and S6 sends the old line on ``clean_o``. An abort seen
up to S5 drops both the write and ``clean_o`` (``DROPPED``). One seen after
the write leaves ``clean_o`` to go out, and the abort pulse invalidates the W
line. A snoop of the set waits in S0 until the drain has passed S5, so no
snoop or victim choice ever sees the line with W clear while its WriteClean is
outstanding. The line keeps M under W. Every reader treats a W line the same
whether it is marked E or M. Uncached stores leave the head on ``unc_st_o`` and
``unc_st_done_i`` pulses at their write acknowledgement.

S pipe
------

============  ===================================================================
stage         work and ports
============  ===================================================================
S0            arbitration; the set interlock against the M pipe; an operation
              waits here while an older S operation on the same set has yet to
              write its state and data; ``sig_s_req_o`` carries a snoop's line
S1            tag compare and effective state; ``snp_check_o`` to tn_conflict,
              which answers in the same cycle on ``snp_verdict`` and raises the
              abort to tn_txn; a retire in this cycle is seen first;
              ``s_loss_o`` for a SnpInvalid that hits a present line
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

A snoop that finds its line absent is answered with the data of the line's
writeback entry, if there is one, whatever this L1's listing at the L2. That
data can be older than the L2's copy when this L1 is only a sharer, and the L2
drops snoop data from a sharer. The L1 needs no check of its own for this.

M pipe
------

============  ===================================================================
stage         work and ports
============  ===================================================================
M0            arbitration and the set interlock; tag copy 3 read;
              ``sig_m_req_o`` with the line of an install
M1            victim choice on the effective state and pseudo-LRU;
              ``sig_m_hit_i``; ``slot_prefetch_i`` for a fill; ``probe_rsp_o``
              for a probe; ``cap_req_o`` while the victim is a W line
M2            eviction point; ``wb_m_query_o`` must find no entry for the
              victim and, for a dirty victim, ``wb_free_i``, or for a clean
              victim that is not R, ``ntc_free_i``. Otherwise the set interlock
              is released and the install retries from M0 without changing
              anything. ``m_loss_o`` names the victim
M3, M4        row writes from the fill buffer through ``inst_rd_o``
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
the line in E while the L2 no longer lists it. tn_mshr compares ``evict_o`` with its Upgrade entries and raises
``evict_upgrade_o`` in the same cycle. tn_wb then allocates no notice entry,
and tn_mshr puts no notice into the fill acknowledgement. The grant settles the
listing: a dataless grant finds no S copy and is acknowledged with keep-sharer
and sent again as ReadUnique, and a grant with data is installed. No Upgrade
can be allocated for the victim's line between M2 and ``evict_o``, because its
ownership probe would have to pass M1 of the same set. M2 still asks for
``ntc_free_i`` for such a victim, which only delays it.

tn_tag lets at most one allocation into tn_wb happen per cycle.

Data array
----------

``prd_req_o[k]`` (k = 0 for S, 1 for M) announces a read in cycle t. The bank
is read in cycle t + 1, when a load in C1 to the same bank sees
``lp_bank_busy_i``, and ``prd_rsp_i[k]`` holds the corrected row in t + 2 with
per-word single and double error flags. ``dwr_req_o[k]`` writes whole codewords
(check bits encoded in tn_data) at the end of the cycle. tn_tag never lets the S
and M pipes read or write the same bank in the same cycle.

Transactions
------------

tn_txn decides a commit or an abort in cycle t. ``txn_i.active`` is low from
t + 1, and ``txn_i.commit_q`` or ``txn_i.abort_q`` is high in t + 1 only. The
line state and the signature change at the end of t + 1. Every reader in t + 1
uses the effective state: on commit, W lines read as M; on abort, W lines read
as invalid; R and W read as clear.

A retire that reaches the load tracking table in the cycle in which
``m_loss_o`` names the load's line counts as the retire of a noticed load. The
victim was chosen first, in M1, so the line does not enter the read set, a
transactional load aborts the transaction with cause conflict, and the notice
still names the load. A retire in the cycle of ``s_loss_o`` needs no such rule,
because S1 sees it first.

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
tn_lsu          ``EV_BAD_TXN`` for transactional accesses with no transaction,  5
                uncached transactional accesses and noticed retires
tn_txn          ``EV_BAD_TXN`` for illegal commands and stray acknowledgements  2
tn_txn          begins, commits, aborts by cause                                1
tn_tag          fills, tag repairs, snoops by type                              1
tn_tag          ``EV_PF_USEFUL``, one per line whose P bit a demand hit clears  2
tn_data         ``EV_ECC_CORR`` and ``EV_ECC_UNCORR``, one per read             4
tn_conflict     ``EV_SIG_HIT``, one per lookup that hits                        2
tn_conflict     signature inserts, ``EV_SNP_SPEC_SAFE``, stale conflicts        1
tn_wb           WriteBacks and WriteCleans                                      1
tn_snoop        snoop responses with data                                       1
tn_pf           prefetch probes                                                 1
tn_fabric       ``EV_BAD_FABRIC``, one per bad message or credit return         6
tn_mshr         none
==============  ==============================================================  ============

``ev_max`` in ``tn_pkg`` gives the bound of each kind summed over the units,
and tn_regs asserts it on its input. tn_lsu asserts that the replay counts
together stay within the two ports, tn_data that the two ECC counts stay within
its four readers, and tn_conflict and tn_tag assert their bounds of two.

Most units register ``ev_o``. tn_tag and tn_pf drive it without a register,
from their pipe stage registers and the prefetch probe handshake. Either way
an event reaches its counter two or three cycles after it is decided.
