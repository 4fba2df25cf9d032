Design review
=============

The plan was reviewed before the RTL was written, by reviewers who had only
the requirements and the plan. A second review came after the units were
written, and its fixes were made in the RTL and the specification. The rules
for store drains in flight were reviewed before their RTL. Each review worked
concrete cases through the plan and reported the faults it could show, and the
plan and the specification were fixed as below. Every finding names the test
or model run that covers it. Whether that test passes on the current design is
in the known-issues list of README.rst.

First review
------------

=====  ===============================================================  ========  ================================================================  ==================================
id     failing case                                                     severity  fix                                                               covered by
=====  ===============================================================  ========  ================================================================  ==================================
DR-01  A WriteClean of X is unacknowledged at commit, so X is M with    high      Snoop data comes from the cache when the line is present with     ``snoop_states``, ``txn_commit``,
       new data. A SnpShared took the old data from the buffer. In a              W clear, and from the buffer only when the line is absent or      ``make model``
       second path a WriteClean reached the L2 after the L2 had taken             was just invalidated by the snoop's own abort. One buffer
       X by snoop, and the L2 recorded two owners.                                entry per line. The L2 takes writes only from the owner.
DR-02  The commit pulse is registered. In the cycle after the           high      Readers see the effective state with the pending pulse applied.   ``txn_snoop_at_tend``,
       decision the S pipe read X as W, answered invalid and                      Conflicts against a finished transaction are dropped and          ``txn_capacity_fill``,
       invalidated it, so committed data was lost. M1 waited on a                 counted. M2 chooses again after any wait. An abort cancels a      ``make model``
       stale W victim. An abort let a drain in flight set W.                      transactional drain that has not written.
DR-03  A drain read E at S1 and wrote at S3. A SnpShared read E at S2,  high      An S pipe operation waits in S0 while an older one on the same    ``ownership_stream``,
       answered without data, and the drain then wrote the line as M              set has yet to write its state and data.                          ``snoop_states``, ``make model``
       while a peer held S.
DR-04  A clean R line left silently. A peer's SnpShared hit the         high      While a transaction is active, a SnpShared that hits an R line    ``txn_signature``,
       signature, was answered invalid, the peer got E and wrote                  or the signature is answered shared.                              ``txn_conflict_read``
       silently, and the transaction committed on a stale read.
DR-05  An R line left into the signature and came back by prefetch or   high      While a transaction is active, an install that hits the           ``txn_signature``,
       an unretired load, without R. A SnpInvalid then found no                   signature gets R and clears P.                                    ``txn_pf_demand_snoop``
       conflict.
DR-06  The L1 was reset in mid-traffic while the L2 ran on. Credits     high      The L1's reset also resets the L2's port for it, which drops      ``reset_mid_traffic``,
       restarted from zero, stale responses matched new MSHRs, and                and closes everything in flight; each side then grants its        ``reset_first_access``
       snoops and acknowledgements waited forever.                                initial credits.
DR-07  A tag parity error on a clean R line invalidated the way with    high      A bad copy is repaired from another through the M pipe. With no   ``replay_tag``
       no abort and no notices.                                                   good copy the way is invalidated with notices, an R or W line
                                                                                  aborts, and lost dirty data is reported.
DR-08  A read-modify-write re-encoded all four words, hiding a          high      Untouched words are never rewritten. A partial store into a       ``store_merge``, ``ecc_uncorr``
       double-bit error. A late scrub wrote a stale word over a store.            word with an uncorrectable error poisons the line. A scrub
                                                                                  checks tag, state and syndrome again before it writes.
DR-09  An MSHR was held to the fill acknowledgement, about 52 cycles,   high      The MSHR frees at its last beat, the fill buffer slot carries     ``stream_bw``
       and a four-line fill buffer capped streaming near 89%.                     the rest, and the fill buffer holds eight lines.
DR-10  Ownership was asked only at the buffer head, one line at a       high      Ownership is asked when a store enters, and entries still drain   ``ownership_stream``
       time, so a store stream ran at about 0.15 stores per cycle.                in order.
DR-11  One-port banks made every drain a read-modify-write, so loads    high      1R1W banks with a bit mask. Full words are written without a      ``merge_replays``, ``stream_bw``
       lost about a quarter of their bank slots.                                  read, and loads lose a bank only to the S and M pipes.
DR-12  Clean victims and declined prefetches were dropped silently, so  medium    The fill acknowledgement names a clean victim that is not R and   ``fill_victims``,
       the L2 kept snooping this L1 and signature hits pushed spurious            acknowledges a declined prefetch as not installed.                ``spurious_abort``
       aborts past 0.1%.
DR-13  A corrected load delayed the two loads behind it to four         medium    Each load port has a correction lane in C4, and other loads       ``hit_latency``
       cycles.                                                                    keep C3.
=====  ===============================================================  ========  ================================================================  ==================================

One path of DR-01, a snoop that finds the line absent while older data waits
in the writeback buffer, cannot occur in the design: a line is not evicted
while its WriteBack or WriteClean waits for its acknowledgement. The assertion
``EvictWithWriteOut`` of tn_wb states this in every test, and
``case_old_buffer_data`` checks its premise (a fill whose only victim is such
a line waits, and the line still hits) instead of the snoop.

Second review
-------------

=====  ==============================================================  ========  ================================================================  ==================================
id     failing case                                                    severity  fix                                                               covered by
=====  ==============================================================  ========  ================================================================  ==================================
SR-1   A clean victim's notice reached the L2 after a new ReadShared   high      The L2 acknowledges every victim notice on RSP. Until then the    ``review_notice_late``
       of the same line from this L1, so the L2 dropped this L1 as a             line holds a notice entry, and a miss to it is replayed.
       sharer of a line it held. Later writes were never snooped.
SR-2   A declined prefetch of a line in the signature removed this L1  high      A declined fill whose line hits the signature is acknowledged     ``review_declined_prefetch``
       from the L2's list, so a peer's write never reached the                   with keep-sharer.
       signature.
SR-3   A load forwarded from the store buffer while its line was       high      A fully covered load of an absent line waits on the ownership     ``review_forwarded_load``
       absent recorded no way, so its retire set no R and it got no              MSHR and forwards on its replay, when its way is known.
       notices.
SR-4   An S copy with an Upgrade in flight was evicted, and the        high      A dataless grant that finds no S copy is acknowledged with this   ``review_upgrade_lost``
       dataless grant found nothing to install.                                  L1 kept listed, and the same MSHR is sent again as ReadUnique.
SR-5   An install waiting at M2 for a writeback entry held the set     high      An install that can't get its entry at once releases the set      ``review_install_wb_wait``
       interlock, which blocked the snoop that the entry's                       interlock and retries from M0, having changed nothing.
       acknowledgement depended on.
SR-6   RDAT credits counted beats while the fill buffer was allocated  high      One RDAT credit covers one whole response and reserves one fill   ``review_rdat_interleave``,
       by line, so interleaved first beats could overrun the buffer              buffer slot. The L1 grants eight and returns one per slot         ``mshr_directed``
       or deadlock it.                                                           freed.
=====  ==============================================================  ========  ================================================================  ==================================

Store drain rules
-----------------

This review covers the rules that let several entries of the store merge
buffer drain at once (D1 to D8 and the notes after them) and the reporting of
ownership completions to waiting entries.

=====  ==============================================================  ========  ==============================================================  ==========================
id     failing case                                                    severity  fix                                                             covered by
=====  ==============================================================  ========  ==============================================================  ==========================
DD-1   Inside a transaction, a transactional store to X, a plain       high      A drain carries ``txn_behind`` (a younger entry is              ``store_plain_write_set``
       store to X and a transactional store to Y enter the buffer in             transactional and not dead). A plain drain on a W line with it
       that order. The first drain sets W on X. The plain drain meets            set also raises an abort with cause conflict in S1 and answers
       W and answers RETRY on every pass, the Y entry waits behind               RETRY. Sent again, it finds X invalid and probes. With it
       it, and the TEND waits for the Y entry, so the buffer and the             clear the drain answers RETRY and writes after the commit.
       TEND hang.
DD-2   Entries on X, Y and X, in that order, and the first takes a     high      tn_mshr answers ``OWN_SLOT`` with the slot while it is not      ``store_probe_filling``
       ReadUnique. The third probes after the MSHR's last beat and               installed, and as for E or M once it is. An ``OWN_SLOT``
       before the install, reads X as absent and finds no MSHR, only             answer in the cycle of the slot's ``slot_ready_o`` takes it at
       the fill buffer slot. The rules give no answer. An                        once.
       ``OWN_MSHR`` would name a freed MSHR, and the entry and all
       behind it would wait forever.
DD-3   One writeback entry is free. A clean-before-write drain of X    high      The token reserves the entry. While it is held, tn_wb counts    ``store_clean_token``
       takes the token in S1 at t + 1, and an install in another set             one entry fewer as free for M2. Every drain that took the
       takes the last entry for a dirty victim at M2 in t + 3. The               token releases it in S6, whether or not ``clean_o`` leaves.
       drain writes X and sets W in S5, and ``clean_o`` in S6 finds
       no entry, so an abort loses the data of X from before TBEGIN.
       A dropped drain sends no ``clean_o``, and the rules do not say
       that it releases the token. Without the release every later
       clean-before-write answers RETRY.
DD-4   Stores into one row, or into the two rows of one set, drain     medium    An M0 candidate that has lost a tie or waited on its set is     ``store_install_starve``
       six cycles apart, and each drain holds the set in S0 to S6.               marked. While it is marked, S0 takes no new drain or scrub on
       The next one enters S0 as the last leaves S5, and S0 wins a               that set, so drains hold the install seven cycles at most.
       tie, so an install to the set waits in M0 as long as the                  Snoops keep their priority.
       stream runs, with the loads that wait for it.
DD-5   A dataless Upgrade grant is installed through the M pipe and    low       The MSHR is held until its ``own_done_o`` or its reissue as     ``store_upgrade_dataless``
       reported on ``own_done_o`` a cycle after ``inst_done_o``. The             ReadUnique and is freed at the end of that cycle, so
       rules do not say when the MSHR is freed. Freed at                         ``own_live_o`` is high in the cycle of ``own_done_o``.
       ``inst_done_o`` or earlier, its ``own_live_o`` bit is low
       while entries still wait on it, and the buffer's assertion,
       which excepts only the cycle of ``mshr_done_o``, fires.
DD-6   Stores to row 0 of X and then to row 1 of X, a cycle apart.     medium    An ``own_rsp_i`` answer is applied to the entry that probed     ``store_row_cross_probe``
       The first entry probes, and the second takes its ownership                and to every younger entry on its line that waits for that
       state while the probe is still unanswered, so it sends no                 probe. An entry that takes the state in the cycle of the
       probe of its own. Nothing in the rules gives it the first                 answer takes the answer.
       entry's answer, and it waits forever.
=====  ==============================================================  ========  ==============================================================  ==========================

The RTL builds DD-1, DD-5 and DD-6 as written. Three fixes are built
differently:

* DD-2: a probe that meets the fill buffer slot of its line is answered
  ``OWN_RETRY`` and probes again until it reads the installed line. No answer
  names a freed MSHR, so the hang is gone, but ``OWN_SLOT`` is not built.
* DD-3: a clean-before-write reserves an entry in S1 only while more entries
  are free than drains in S2 to S6 hold, and M2 takes a writeback entry only
  while no drain holds a reservation. A drain that holds one therefore keeps
  every victim out of the writeback buffer until S6, and tn_wb keeps no count
  of reserved entries. Every drain that reserved an entry releases it in S6,
  dropped or not. Release 1.0 allowed one reservation at a time.
* DD-4: the mark covers the head of the retry buffer when that is an install,
  as well as a new install. Snoops of the set did not keep their priority:
  the L2 may snoop the other lines of a set at least once every seven cycles,
  which kept an install out of M0 without bound. An install that has waited
  seven cycles holds snoops of its set too, until it enters M0, and the hold
  starts again empty at each pass, so an install that M2 sends back to wait for
  the L2 lets a snoop in each time (microarchitecture.rst, Install priority).
  ``install_snoop_stream`` and ``install_snoop_retry`` cover it.

These cases were worked through and found no fault: an older drain that loses
its line before S1 with younger drains to owned lines behind it (only the one
taken into S0 in its S1 cycle is in the pipe, and it is cancelled), an abort
with transactional and plain drains in flight before and after S5, a snoop
between two drains of one line, a drain of a line whose eviction is in the M
pipe, a commit decision with transactional drains in flight, a
clean-before-write followed by a drain of the same line and of another line, a
store that meets the youngest entry while it is offered, an Upgrade answered
with data or reissued as ReadUnique, a reset in mid-drain, an epoch flip with a
cancelled answer of the old epoch still in the pipe, the same-set wait with
drains to two rows of one set, and the order in which stores reach loads of
this core, snoop data and writebacks.

The drain rates were recomputed from the rules of release 1.0 and agreed with
its drain rate notes: one store a cycle into one row, seven cycles for eight
stores to consecutive addresses (eight when transactional), one a cycle for
plain stores to rows of other sets and one per two cycles for transactional
ones, one per six cycles for entries alternating between two rows of one set,
and one clean-before-write per nine cycles. The row-read rule of S0 and the
reservation of writeback entries were changed after that release, and the
drain rate notes give the rates of the current rules.

Suspend and resume
------------------

The rules for suspend and resume were reviewed before their RTL, by one
reviewer who had the requirements, the plan and the interface and
microarchitecture notes of the released block. Five faults were shown, and the
plan and the specification were fixed as below. SU-3 was already fixed in the
released design, so it needed only a test.

=====  ================================================  ========  ====================================================  ==========================
id     failing case                                      severity  fix                                                   covered by
=====  ================================================  ========  ====================================================  ==========================
SU-1   TBEGIN, a transactional store to X, TEND, then a  high      Loads and stores carry ``susp``, and loads            ``susp_su1_load``,
       plain load of X issued early. A rule that                   ``nonspec``. Only suspended loads are checked. One    ``txn_susp_random``
       aborted every plain load meeting a W line or a              that meets the transaction's data replays
       live transactional entry aborted the commit on              (``RPL_TXN``) without an abort, and aborts with
       every retry, and let a wrong-path suspended load            cause conflict only when issued again as
       abort too.                                                  ``nonspec``. Other plain loads keep the released
                                                                   rules.
SU-2   TBEGIN, a transactional store to X, TEND, then a  high      Only a drain of a suspended store aborts on a W       ``susp_su2_store``
       plain store to X+8. The plain drain reached S1              line, in S1 before it writes, and answers RETRY.
       in the earliest commit cycle, read W, and under             Plain stores after TEND keep the released rule. The
       one rule for all plain drains aborted the commit            store's own ``susp`` bit, not the transaction unit's
       on every retry.                                             flag, decides, so a store sent in the cycle of a
                                                                   TRESUME is judged by its own mode.
SU-3   A suspended store to an absent line, TRESUME,     high      No change: the released rule already makes a fully    ``susp_su3_forward``
       then a transactional load fully covered by the              covered load of an absent line wait on the ownership
       store's entry. Forwarded at once, the load                  MSHR and forward at its replay with its way.
       recorded no way, so its retire set no R and a
       peer's later write did not abort.
SU-4   A TRESUME is taken in the cycle that a snoop      high      Each response carries a mode field (none, suspended,  ``susp_su4_same_cycle``,
       conflict aborts the transaction. The response               resumed). The ABORT of that cycle answers the         ``susp_meeting``
       port gives one answer a cycle and has no ready,             TSUSPEND or TRESUME too, and the command's effect on
       so RESUME or ABORT was lost, or RESUME gave a               the flag is kept. An abort never absorbs a legal
       live depth for a dead transaction. TSUSPEND has             mode command.
       the same case.
SU-5   TSUSPEND, then a snoop abort. A core that         high      The abort acknowledgement clears the flag, because    ``susp_su5_ack``
       restores its checkpoint at once acknowledges and            the restored checkpoint is never suspended. A core
       never sends TRESUME, so the flag stayed set and             that acts on the abort at TRESUME sends it before
       every later TBEGIN was illegal until reset.                 the acknowledgement.
=====  ================================================  ========  ====================================================  ==========================

Drain rate and reservations
---------------------------

The row-read rule of S0, the reservation of writeback entries by several
clean-before-writes at once and the suspended drain were reviewed from the
microarchitecture and interface notes before their RTL, by one reviewer who
had no part in them and read no RTL. Two faults and two gaps in the notes were
shown.

=====  ==============================================  ========  ==================================================  ============================
id     failing case                                    severity  fix                                                 covered by
=====  ==============================================  ========  ==================================================  ============================
DW-1   One writeback entry is free. A                  high      M2 wins the token in that cycle and the drain       ``store_clean_token``,
       clean-before-write of X reserves it in S1 in              answers RETRY. The M pipe holds the token from M2   ``make formal`` (tn_tag:
       the cycle that M2 takes the token for a dirty             to its ``evict_o``, and S1 reserves nothing while   ``token_order``,
       victim of another set, because a drain in S1              the token is held or taken. tn_wb's free count      ``writeback_full_take``)
       held nothing yet. The victim takes the last               takes an allocation from the next cycle on.
       entry, the WriteClean of X finds none, and an
       abort loses X's data from before TBEGIN.
DW-2   In a transaction, a transactional store sets W  high      A plain drain on a W line also aborts (conflict)    ``susp_plain_before_fence``
       on X, then a plain store to X, then TSUSPEND,             while the suspended flag of tn_txn is set, and is
       a suspended store and a fence on                          then written. The flag is registered, so S1 gains
       ``st_idle_o``. The plain drain meets W with no            no path.
       transactional entry behind it and retries
       until a commit that can come only after the
       fence.
DW-3   The decision order of S1 and the answer table   low       The order and the table now name the writeback      ``store_clean_second``
       named only a missing entry to reserve as the              entry of the line and the M pipe's token as well.
       reason a clean-before-write retries. Read that            The design already retried in both cases.
       way, a second transaction's first store to X
       while the WriteClean of the first is
       unacknowledged would send a second WriteClean
       of X.
DW-4   The counter of aborts raised by suspended       low       registers.rst defines ``EV_ABT_SUSP``: one per      ``susp_su2_store``,
       accesses was not defined, nor how an abort is             abort decided in a cycle in which a suspended       ``susp_bad_access``
       counted when a suspended drain and a snoop                access raised a cause, whichever cause the abort
       raise conflicts in one cycle.                             reports.
=====  ==============================================  ========  ==================================================  ============================

The reviewer also worked these cases through and found no fault: a burst of
eight clean-before-writes into an idle buffer (all eight reserve, the ninth
retries), the stated drain rates, every S1 operation against every S0
candidate under the row-read rule, an abort with three reservations in S2 to
S6, a snoop of a line whose clean-before-write is in flight, a full buffer
with every free entry reserved, a suspended drain behind a transactional
entry of its line, an abort pulse pending at a suspended drain's S1, a
suspended drain and a snoop on one line in either order, a suspended drain to
an R line, and a reset in mid-drain. The reviewer could not show that the
longer S0 decision, which now waits on the S1 decision, misses the clock, and
asked that synthesis report it.

Two-thread SMT tagging
----------------------

The plan for two threads was reviewed before its RTL, by one reviewer who had
the requirements, the whole plan and the interface and microarchitecture notes
of the released block. Four faults were shown, and the plan and the
specification were fixed as below.

=====  ================================================  ========  ====================================================  ===========================
id     failing case                                      severity  fix                                                   covered by
=====  ================================================  ========  ====================================================  ===========================
SM-1   Thread A's transactional load of X reads 0 and    high      A sibling drain is a loss of the line for the other   ``smt_sm1_drain_notice``,
       is unretired. Thread B's plain drain of X passes            thread at its S1 check, as a snoop invalidation is.   ``smt_iso_drain_none``,
       S1 with R_A clear. A retires the load, which                The other thread's executed entries and its loads in  ``smt_meet_retire``
       sets R_A and frees the entry, before B writes,              C1 to C3 get notices then, and its loads of the line
       so a notice at the write finds nothing. B's next            get notices until the cycle after the write. A
       store to Y drains, A reads Y = 1 and commits                retire in the S1 cycle is ordered first, and a later
       having seen B's second store without its first.             retire of a noticed transactional load aborts.
       With a transactional drain, R_A and W_B end up
       on one line.
SM-2   Both threads copy memory with 8-byte stores to    high      A store merges into its own thread's youngest entry   ``smt_sm2_store_bw``,
       consecutive addresses, and the store port                   when the flags match and the entry has not been       ``smt_sm2_store_bw_txn``
       alternates between them. Each store finds the               offered for drain, even with younger entries of the
       other thread's entry youngest, so nothing                   other thread. Drains keep one age order.
       merges, four entries land on one set, the
       same-set wait spaces their drains, and the port
       runs at about 0.33 stores per cycle.
SM-3   A's commit is decided in the cycle that B's       medium    An epoch bit per thread toggles at each outermost     ``smt_sm3_epoch``,
       nonspec load of a W_A line is in C1. Its                    TBEGIN. A request raised after the cycle that read    ``make formal`` (tn_txn)
       conflict request reaches tn_txn in C3, after                the line state carries the owner's epoch, and tn_txn
       A's next TBEGIN has been taken, and aborts the              drops and counts a request of an older epoch.
       new transaction, which never touched the line.
SM-4   Thread A's transaction writes all eight ways of   medium    A demand fill takes the other thread's W way only     ``smt_sm4_declined_fill``
       a set. A wrong-path load of thread B misses on              for a store's ownership or a nonspec waiting load.
       that set, its fill finds only W_A ways, and A               Otherwise it is declined and acknowledged as not
       aborts with cause capacity because of a load                installed, and its waiting loads get REPLAY with
       that never retires.                                         ``RPL_TXN``. Issued again as nonspec, the load may
                                                                   evict.
=====  ================================================  ========  ====================================================  ===========================

L2-assisted read-set extension
------------------------------

The plan for the read-set extension was reviewed before its specification,
by one reviewer who had the requirements, the whole plan and the interface
and microarchitecture notes of the released block. Five faults were shown,
and the plan and the specification were fixed as below. RX-1 to RX-4 are
checked by the extension's run of the message model, ``tn_msg_rsx`` in ``make
model``, and by a copy of the model with the fix removed, which must fail.
protocol_model.rst gives those runs. The model cannot check the half of RX-4
that concerns a faulty L2, because its L2 follows the rules, nor RX-5, which
only chooses a log code. Those halves are checked by top-level tests with the
L2 bus-functional model told to send the bad input. Each finding also has a
top-level test of its own, with the extension on and every outcome checked by
the reference model.

=====  ================================================  ========  ====================================================  ===========================
id     failing case                                      severity  fix                                                   covered by
=====  ================================================  ========  ====================================================  ===========================
RX-1   Thread A tracks, and a clean line X with R of A   high      A SnpShared is answered shared when the snoop, or a   ``tn_msg_rsx``;
       is evicted with a marked notice, so X is in no              live notice or WriteBack entry of its line, has the   ``rsx_rx1_snp_shared``
       signature. A peer's SnpShared of X, sent before             mark of a thread in TRACK, as for a signature hit.
       the L2 applied the notice, carries no mark. X is            The peer then gets only S, and its write reaches
       absent and misses the signature, so the L1                  this L1 as a SnpInvalid.
       answered invalid, the peer got E and later
       wrote X with no snoop, and A committed on a
       stale read. A marked WriteBack of a dirty
       victim left the same gap.
RX-2   X has R of A and R of B. A tracks and B is in     high      A victim is marked only when every thread whose R     ``tn_msg_rsx``;
       CLEAR after its last transaction. The notice                bit it has is in TRACK. Otherwise it is handled as    ``rsx_rx2_two_readers``
       marked only A, and X went into B's signature.               released: no notice, this L1 stays listed, and the
       A's clear then removed the last mark, the L2                line goes into the signature of every thread whose R
       unlisted this L1, and a peer's write of X never             bit it has.
       reached B's signature.
RX-3   B's clear is in flight when A aborts with a       medium    CLEAR is split into CLEAR_WAIT and CLEAR_SENT. The    ``tn_msg_rsx``;
       marked notice unacknowledged, so A is in CLEAR              clear in flight keeps the mask of the threads that    ``rsx_rx3_clear_overlap``
       and has sent nothing. B's acknowledgement moved             it carries, and its acknowledgement moves only
       every thread in CLEAR, so A tracked again                   those.
       without a clear. A's old marks stayed at the
       L2, a peer's later write of such a line aborted
       A's next transaction, and a wrong-path load
       brought the line back with R of A.
RX-4   A is IDLE with an active transaction, begun with  medium    The MSHR bit is set only in TRACK, moves to the fill  ``tn_msg_rsx`` (the pulse
       ``RS_EXT`` clear. The MSHR bit was set whenever             buffer slot with the fill, and is cleared by the      that clears the bit);
       a thread was not in CLEAR, so a faulty L2's mark            thread's pulse. A mark of a thread in IDLE on a       ``rsx_rx4_idle_mark``
       of A on an answer set R of A at the install                 snoop or an answer is bad input: it is logged,
       with no report, and a peer's later write                    counted and removed.
       aborted A.
RX-5   The released bad-opcode test sends the reserved   low       An ``RSP_CLEAR_ACK`` with no clear in flight is       ``bad_fab_op`` with
       RSP code and expects ``ERR_FAB_BAD_OP``. The                logged as ``ERR_FAB_BAD_OP``.                         ``RS_EXT`` clear, unchanged;
       first proposal gave that code to                                                                                  ``rsx_rx5_clear_ack_bad_op``
       ``RSP_CLEAR_ACK`` with an error cause of its own
       when no clear is in flight, so the test would
       fail with the extension off.
=====  ================================================  ========  ====================================================  ===========================

Writing the specification showed one more case. A read answer formed from a
mark before the L2 took a ReadSetClear can arrive after the ``RSP_CLEAR_ACK``,
because RDAT and RSP are separate channels. Its thread can be IDLE again by
then, and the mark would be logged as bad input although the L2 did nothing
wrong. The L2 therefore acknowledges a clear only once every read answer that
it sent to this L1 before has been followed by its fill acknowledgement
(interface.rst, Rules the L2 follows with marks). The message model checks
this rule with the others.
