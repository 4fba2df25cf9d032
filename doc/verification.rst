Top-level verification
======================

The top-level testbench drives ``tn_l1d`` through its ports only, and checks it
against one transaction-level reference model written from the interface
specification. It is module-based SystemVerilog with tasks and bus-functional
models, and it builds in the simulator of the flow and under Verilator
(``--binary --timing --assert``), which measures coverage.

Structure
---------

===================  ==========================================================
file (``dv/tb/``)    contents
===================  ==========================================================
``tn_tb_top``        clock, reset, the DUT, the models, the cycle watchdog, and
                     the port checks in reset and after it
``tn_tb_tests``      run control (``+TEST``, ``+SEED``), helpers and the tests of
                     the main path, bad input and reset
``tn_tb_txn_tests``  transactional tests, targets and review cases
``tn_core_bfm``      load ports, correction lane, stores, retire, squash,
                     notices, transaction commands and the abort acknowledgement
``tn_l2_bfm``        the inclusive L2 with its memory image and presence lists
``tn_peer_agent``    three peers that read and write lines through the L2
``tn_apb_bfm``       register reads and writes
``tn_ref_model``     the reference model (a package)
``tn_tb_pkg``        the seeded generator, address helpers, the signature hash
``tn_tb_cover``      the cover points of the test plan (see Coverage)
===================  ==========================================================

Every test ends by printing ``TEST PASSED`` or ``TEST FAILED: reason``, where the
reason is the first failed check. Each measured figure is printed as
``FIGURE name value target``. The watchdog ends a test that runs past
``+MAX_CYCLES`` (200,000 by default) as a failure, so a hang fails.

Core model
~~~~~~~~~~

Tests queue loads and stores; the model allocates LQ ids and drives the ports.
A load that is accepted must answer on the same port exactly three cycles later,
or on the correction lane four cycles later, and any other response must belong
to a load waiting after a MISS. REPLAY answers are issued again with the same
LQ id. Loads are retired two per cycle after a random delay, except:

* a noticed load is issued again before it is retired;
* a wrong-path load is squashed, never retired, whether it was answered or is
  still waiting;
* a load that read a line which the L2 later took by SnpInvalid must have been
  noticed before its retire.

After an ABORT the model squashes its transactional loads, drops its queued
transactional stores and pulses ``txn_abort_ack_i`` 2 to 10 cycles later.

L2 model and peers
~~~~~~~~~~~~~~~~~~

The L2 model holds the memory image and, per line, the state this L1 was
granted and the peers that hold it. Requests wait 15 to 60 cycles (a test can
fix the latency) and are then serialized one at a time per line: a snoop, a
read answer and its fill acknowledgement, or a write, in the order their time
comes. An L1 request still waiting can therefore be overtaken by a peer's
operation, which gives the case of a snoop ordered before a request in flight.
The model follows the L2 rules of the specification: no snoop between an
answer and its fill acknowledgement, notice acknowledgements, keep-sharer,
writes taken only from the owner, and uncached accesses in arrival order.

The model grants 16 credits on REQ, WDAT and SRSP with random stalls, takes
credits for SNP, RSP and RDAT from the L1, and interleaves the beats of
different fills at random. It fails a test on a message sent with no credit, a
credit granted beyond the specification's count, an id reused before its
answer, a request for a line whose victim notice is not yet acknowledged, or a
fill acknowledgement with nothing outstanding. While ``rst_ni`` is low the
port drops every message to and from this L1, closes its snoops as answered
invalid with no data, removes this L1 from every presence list, and grants its
credits again two cycles after release.

Three peers (agents 1 to 3) submit reads, partial and full writes and short
transactions of two to four lines to a list of lines that the test gives them.
The L2 then sends this L1 SnpShared for peer reads of E, M and some S lines, and
SnpInvalid for peer writes. Tests add L2 evictions (SnpInvalid with ``evict``).
For the signature test the L2 also snoops lines on which this L1 is not listed.

Reference model
---------------

The model keeps the image of every line in the L2's serialization order and the
stores of this core that were accepted but not yet seen at the L2, in program
order. The value that this core must see is the image with every pending store
applied. For each load the model records every value its bytes take between
its request and its response, and the response must be one of them. A store
accepted in the same cycle as the load is applied after the load's first value,
so either order is accepted. A mismatch waits four cycles for an abort that was
decided before its response reached the core.

When this L1 hands a line to the L2 (snoop data, WriteBack or WriteClean), the
data must equal the image with a prefix of the pending stores to that line, and
the prefix may not include a transactional store that has not committed. The
longest matching prefix leaves the pending list. Store data is drawn so that
every enabled byte differs from what the core sees, which makes that prefix
unambiguous. Stores taken two or more cycles before ``st_idle_o`` was seen high,
and committed transactional stores, are known to be in the cache, so data that
leaves after that must include them. This check catches lost stores, reordered
stores and speculative data leaving the cache.

Transactions are followed from the responses. Retired transactional loads form
the read set, and transactional stores the write set. The model checks:

* an abort cause is one that an observed event allows: a snoop to a read-set or
  write-set line (conflict), a peer SnpInvalid to a line that hits the signature
  computed from the whole read set with the matrices of ``tn_sig_pkg``
  (signature), a write-set set of eight lines or an L2 eviction of a read-set or
  write-set line (capacity), and the core's own uncached access, poisoned or
  uncorrectable load, TABORT or TBEGIN at depth 15;
* no transaction commits after a peer's write to one of its read-set lines was
  serialized, counting from six cycles after the line's retire;
* an abort removes the uncommitted transactional stores, so every later load
  sees the values from before TBEGIN.

Where the cache chooses
~~~~~~~~~~~~~~~~~~~~~~~

Replacement, the signature's contents and replays are the cache's own choices.
The model accepts any victim, since values are checked against the image and
the pending stores and not against a predicted cache state. A signature abort
is accepted when the snooped line hits the signature of the whole read set,
which contains every set the cache can hold. A replay is never a failure,
except where a directed test asks for a cause. A retire that meets its own
notice in one cycle is treated as a retire of a noticed load, because the core
cannot react to a notice in the cycle it is given.

Tests
-----

Every test is listed in ``dv/tests.tsv`` with its seed and runs with random
credit stalls unless the table says otherwise. Status is the result on the
design as it stood when this note was written.

============================  ==============================================================  =======================
test                          covers                                                          status
============================  ==============================================================  =======================
``smoke``                     a load miss fills and returns a HIT with the L2's value, then   passes
                              hits and a store
``hit_latency``               3 cycles for a hit, 4 on the correction lane after a single-    passes
                              bit injection (``ERR_INJ.DATA`` = 1)
``merge_replays``             bank, merge-full, MSHR-full and partial store overlap replays,  passes
                              two loads on one row, replay counters
``replay_wb``                 a miss to a dirty victim still in the writeback buffer replays  passes
                              with ``RPL_WB``
``replay_install``            loads to a set during its installs replay with ``RPL_INSTALL``  passes
``replay_tag``                a tag parity injection (``ERR_INJ.TAG``) replays with           passes
                              ``RPL_TAG`` and is repaired
``fill_victims``              clean victims (victim notices) and dirty victims (WriteBack),   passes
                              then values reloaded
``store_merge``               stores merging into the youngest entry, partial words,          passes
                              forwarding, ``st_idle_o`` and ``ST_STATUS``
``ownership_stream``          stores to 24 lines not held keep ownership misses in flight     passes
                              (figure against 16)
``snoop_states``              SnpShared, SnpInvalid from a peer and for an L2 eviction        passes
                              against absent, S, E, M and writeback-buffer lines, snoop
                              counters
``uncached``                  WriteUncached and ReadUncached in order, sizes 2 to 8           passes
``poison``                    a poisoned fill gives ``LDERR_POISON`` and logs                 passes
                              ``ERR_POISON_FILL``, a full peer write clears it
``ecc_uncorr``                a double-bit injection gives ``LDERR_UNCORR``, logs             passes
                              ``ERR_ECC_UNCORR`` and counts
``bad_fab_id``                an RDAT beat with no request outstanding (``ERR_FAB_BAD_ID``)   passes
``bad_fab_op``                ``RSP_RESERVED`` and an unsolicited notice acknowledgement      passes
                              (``ERR_FAB_BAD_OP``)
``bad_dup_beat``              a fill beat sent twice (``ERR_FAB_DUP_BEAT``)                   passes
``bad_credit``                snoops sent back to back with no regard to credits              passes
                              (``ERR_FAB_CREDIT``)
``bad_credit_return``         a seventeenth REQ credit (``ERR_FAB_CREDIT_RET``)               passes
``bad_state``                 a ReadUnique answered in S, then correctly                      passes
                              (``ERR_FAB_BAD_STATE``)
``bad_core``                  misaligned load and store, store with no byte enable, retire    passes
                              of a free entry, busy LQ id
``reset_mid_traffic``         three resets under loads, stores and peer traffic, then a full  passes
                              check of every line
``reset_first_access``        a load waiting through reset is taken in the first cycle ready  passes
                              is high, twice
``random_init``               the mixed random test from a random two-state start of the      passes
                              cache
``mixed_random``              random loads of all sizes, wrong-path loads, stores, uncached   passes
                              stores, peers and L2 evictions
``stream_bw``                 streaming loads that keep the 16 demand MSHRs busy, L2 at 40    fails: 22.5 B per cycle
                              cycles, REQ credit stalls (figure against 28.8 B per cycle)
``txn_commit``                read and write sets commit, peers then read the committed data  passes
``txn_nesting``               depth 1 to 15, nested TEND, nesting overflow                    passes
``txn_explicit``              TABORT at depth 2 restores the pre-transaction values           passes
``txn_conflict_read``         a peer writes a retired read-set line (conflict), TEND          passes
                              afterwards is ILLEGAL
``txn_conflict_write``        a peer reads a write-set line (conflict) and gets the old data  passes
``txn_capacity_fill``         a fill into a set of eight W lines (capacity)                   passes
``txn_capacity_evict``        an L2 eviction of a read-set line (capacity)                    passes
``txn_signature``             a read-set line evicted into the signature, then written by a   passes
                              peer (signature hit)
``txn_uncacheable_load``      uncached load in a transaction: ``LDERR_UNCACHEABLE``, abort,   passes
                              ``ERR_UNC_TXN``
``txn_uncacheable_store``     uncached store in a transaction: abort, store dropped,          passes
                              ``ERR_UNC_TXN``
``txn_poison``                a transactional load of a poisoned line (poison)                passes
``txn_uncorr_readset``        a double-bit error in a read-set line (uncorrectable)           passes
``txn_illegal_no_begin``      TEND with no transaction (``ERR_TXN_NO_BEGIN``)                 passes
``txn_illegal_aborting``      TBEGIN between an abort and its acknowledgement                 passes
                              (``ERR_TXN_ABORTING``)
``txn_illegal_ack``           acknowledgement with no abort (``ERR_TXN_ACK``)                 passes
``txn_illegal_no_txn``        transactional load and store with no transaction                passes
                              (``ERR_TXN_NO_TXN``)
``txn_illegal_noticed``       retire of a noticed transactional load (``ERR_TXN_NOTICED``,    passes
                              conflict)
``txn_snoop_at_tend``         a peer write swept over the cycles around the outermost TEND    passes
``txn_pf_demand_snoop``       a prefetched line demanded by a transactional load while a      passes
                              snoop to it is in flight
``txn_wrong_path``            a wrong-path load never aborts; the right path then reads,      passes
                              retires and conflicts
``txn_random``                random transactions against three peers with transactional      passes
                              traffic and L2 evictions
``spurious_abort``            peers write only prefetched and wrong-path lines (figure        passes
                              against 0.1%)
``sig_accuracy``              read sets of n = 128 evicted lines, peers write lines never     passes
                              read (figure against 1.5 p(n))
``review_notice_late``        a late victim notice and a new request for the same line        passes
``review_declined_prefetch``  a declined prefetch of a read-set line that left into the       passes
                              signature
``review_forwarded_load``     a transactional load forwarded from a plain store to an absent  passes
                              line
``review_upgrade_lost``       the S copy behind an Upgrade in flight is evicted from a set    passes
                              of read-set lines
``review_install_wb_wait``    an install waiting for a writeback entry while a snoop needs    passes
                              the set
``review_rdat_interleave``    first beats of many fills ahead of second beats                 passes
============================  ==============================================================  =======================

Figures
~~~~~~~

The measuring tests print their figures beside the targets of the interface
specification. The values below were measured by ``make test`` on the design
as it stood when this note was written.

==================================  =========  ==============  ==================
figure                              measured   target          test
==================================  =========  ==============  ==================
hit latency, cycles                 3          3               ``hit_latency``
corrected hit latency, cycles       4          4               ``hit_latency``
streaming fill, bytes per cycle     22.5       at least 28.8   ``stream_bw``
spurious aborts per snoop           0 of 1102  below 0.001     ``spurious_abort``
signature false positives, n = 128  0.0020     at most 0.0036  ``sig_accuracy``
==================================  =========  ==============  ==================

Running
-------

One test:

.. code-block:: sh

   make test TESTS=smoke

A test takes ``+TEST=name`` and ``+SEED=n``, ``+L2LOG`` prints the L2's
serialization order, ``+TRACE_LINE=<line address in hex>`` prints the model's
events for one line and ``+TRACE_ALL`` for every line. ``random_init`` uses
``dv/tb/tn_tb_random_init.f``, which starts the cache from random two-state
values. The simulator commands are in ``tools/``.

The Verilator build of the same testbench is:

.. code-block:: sh

   verilator --binary --timing --assert --top-module tn_tb_top -f dv/tb/tn_tb.f \
     -j 6 --output-split 20000 --output-split-cfuncs 2000 -CFLAGS -O1
   obj_dir/Vtn_tb_top +TEST=smoke +SEED=11 +verilator+error+limit+100

The split options keep the C++ build near two minutes. Each test body runs in
its own initial process, because Verilator expands every task call in place
and a single dispatching process grew to one function of 400,000 lines.
Verilator stops at the first ``$error`` unless its error limit is raised, as
above, so that the test reaches its ``TEST FAILED`` line.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL under Verilator,
together with the cover points of the testbench. The testbench is built once
in ``build/coverage/`` with ``--coverage-line --coverage-user``. Every test of
``dv/tests.tsv`` whose top is ``tn_tb_top`` then runs on that build with its
own plusargs and seed, up to ``nproc`` at a time, and writes its own database.
``dv/coverage/coverage.py`` merges them with ``verilator_coverage --write``,
keeps the points of ``rtl/`` less the exclusions, and counts each unit and the
total with ``verilator_coverage --report summary``. A line figure counts
Verilator's line points, one for each block of statements, not source lines.
The figures go to ``build/coverage/summary.txt`` and the uncovered points to
``uncovered.txt`` beside it.

Verilator exits 0 on a failed test, so the log decides: a test passes only with
a ``TEST PASSED`` line, no ``TEST FAILED`` or ``%Error`` line, exit code 0 and
a database written. ``random_init`` runs with ``+verilator+rand+reset+2``,
which starts the whole model from random values, the testbench included, where
the simulator randomizes the DUT alone.

The target fails when:

* a test listed as ``pass`` fails here, crashes or runs past 600 s;
* lines or branches of ``rtl/`` are under 90%;
* a cover point of ``tn_tb_cover`` is missed;
* an exclusion matches no point, no longer finds its text on its line, or
  was reached.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions`` lists one point per line, with tab-separated
columns: location, kind (``line`` or ``branch``), Verilator's name for the
point, a piece of the source line and the reason. Only code that cannot be
reached by design goes there.

================  =============================  ==========================================
module            point                          reason
================  =============================  ==========================================
``tn_tag_mpipe``  ``default`` of the install     no unit drives ``INST_DECLINE`` and code 3
                  kind                           is unused
``tn_tag_spipe``  ``default`` of the S-pipe      S0 assigns only snoop, scrub and drain
                  operation
``tn_regs``       saturation of the error count  needs 2^32 logged errors
================  =============================  ==========================================

Cover points
~~~~~~~~~~~~

``dv/tb/tn_tb_cover.sv`` holds covergroups with plain crosses and one cover
property. Verilator writes their bins into the same database, and the script
reads them from there.

=====================  ===================================================  =================================
group                  bins                                                 sampled on
=====================  ===================================================  =================================
``cg_load``            port against HIT, MISS, REPLAY and ERROR             load responses
``cg_replay``          port against the seven replay causes                 REPLAY responses
``cg_correction``      each port                                            correction lane
``cg_snoop``           SnpShared, SnpInvalid from a peer and for an         the snoop and its response
                       eviction, against absent, S, E, M and writeback
                       buffer
``cg_abort``           every cause but 0x06                                 ABORT responses
``IllegalAnswer``      ``ILLEGAL`` with cause 0x06                          transaction responses
``cg_illegal``         the six illegal sequences, by their log cause        error reports to the error log
``cg_bad_input``       the fourteen other causes of the errors table        error reports to the error log
``cg_req``             every REQ opcode                                     REQ
``cg_rsp``             every RSP opcode, ``RSP_RESERVED`` included          RSP
``cg_snp``             SnpShared and SnpInvalid                             SNP
``cg_srsp``            snoop response and fill acknowledgement              SRSP
``cg_victim``          clean victim notice, WriteBack, WriteBack with       SRSP and REQ
                       keep-sharer
=====================  ===================================================  =================================

The line state of a snoop is the state that the L2 model granted this L1,
refined by the ports: a response with data marks M, and a WriteBack of the line
sent on REQ but not yet acknowledged marks the writeback buffer. A line that
left as a clean read-set victim stays listed at the L2 without a message, so a
snoop to it counts in the state that was granted. The error causes are read from the reports on
their way to the error log inside ``tn_l1d``, because most of them show on no
port.

Results
~~~~~~~

Measured by ``make coverage`` on the design as it stood when this note was
written, with three points excluded. The build took 114 s and the 54 runs 9 s
on 8 cores, and 228 s and 19 s on 2.

==========  ================  ================
unit        lines             branches
==========  ================  ================
common      100.0% (29/29)    100.0% (78/78)
conflict    96.7% (29/30)     90.0% (27/30)
data        100.0% (35/35)    93.3% (28/30)
fabric      90.0% (63/70)     95.3% (61/64)
lsu         95.7% (132/138)   94.4% (134/142)
mshr        94.8% (109/115)   94.3% (166/176)
pf          98.6% (71/72)     98.6% (71/72)
ram         100.0% (4/4)      100.0% (4/4)
regs        77.8% (28/36)     88.2% (30/34)
snoop       100.0% (12/12)    100.0% (26/26)
tag         94.3% (148/157)   92.7% (202/218)
txn         93.8% (30/32)     96.2% (25/26)
wb          100.0% (23/23)    100.0% (40/40)
total       94.7% (713/753)   94.9% (892/940)
==========  ================  ================

Both totals meet 90%, and 104 of the 109 cover points are hit. The target still
fails, for three reasons:

* ``stream_bw`` fails here as it does in the simulator (24.3 B per cycle
  against 28.8);
* ``txn_random`` passes in the simulator but fails here at cycle 4356, where
  the snoop data of line 0x4e351e matches no order of this core's stores. The
  cause is not yet known;
* five cover points are missed.

The missed cover points are:

* ``ERR_TAG_LOST`` and ``ERR_DIRTY_LOST``, for the reason given under Limits;
* the correction lane on port 1, and ``RPL_TAG`` on port 1;
* a dirty read-set victim (WriteBack with keep-sharer).

The registers are the weakest unit. No test reads ``TXN_STATUS``,
``ERR_ADDR_LO``, ``ERR_ADDR_HI``, ``IRQ_ENABLE`` or ``IRQ_STATUS``, writes the
interrupt registers or a counter, reads a counter index past the last event,
or makes an unmapped or misaligned access. In the tag unit no scrub of a
corrected word enters the S pipe, and neither the install retry queue nor a
snoop replayed after a tag parity error is reached. The fabric checks never see
an RDAT or RSP beyond its credits, an RDAT for a write id, an uncached beat out
of order, an RSP for an id with nothing outstanding or beside an RDAT of its
id, a grant for an Upgrade whose data has started, a write acknowledgement for
a read, or a refused second beat. The MSHR's own checks of RDAT are never
reached, which suggests that the fabric checks filter every case first. No test
sends TABORT outside a transaction, a single-bit error in check bits, or a
prefetch degree above 4.

Limits
------

* ``ERR_TAG_LOST`` and ``ERR_DIRTY_LOST`` need every tag copy of a way to be
  bad, and error injection flips only copy 0, so no test reaches them.
* The conflict rule for W lines is checked only through the abort causes and
  the data that leaves the cache. The model cannot see when a transactional
  store drains, so it does not require an abort for a snoop to a line that is
  only written.
* A load's notice is required only after a SnpInvalid that the L2 answered
  after the load's response, not after silent evictions.
* No test provokes a conflict against a finished transaction
  (``EV_STALE_CONFLICT``); ``txn_snoop_at_tend`` reads the counter and prints
  it.
* Event counters are compared with the testbench's own counts for replays and
  snoops only. A counter adds one per cycle, so two replays of one cause in one
  cycle count once.
