Design review
=============

The plan was reviewed twice before the RTL was written, by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. The plan and the specification were fixed
as below. Each finding has a test or a model run that covers it. Whether that
test passes on the current design is in the known-issues list of README.rst.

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
