Registers
=========

The registers sit behind a 32-bit APB slave with a 4 KiB window (``paddr_i``
is a byte address). Every transfer completes with no wait state. ``pready_o``
is low while the block is in reset and in the first cycle after, and high from
then on. The
slave samples the address and the read data in the setup phase, so a read
returns the value the register held in that cycle.

An access to an address that is not in the map below, or whose bits [1:0] are
not zero, completes with ``pslverr_o`` high. Such a write changes nothing and
such a read returns zero. A write to a read-only register is ignored without
an error. Bits not listed as fields read as zero and ignore writes.

Map
---

=============  ================  =========  ===========  =====================================
offset         name              access     reset        contents
=============  ================  =========  ===========  =====================================
0x000          ``CTRL``          RW         0x0000_0001  scrub enable, read-set extension
0x004          ``PF_CTRL``       RW         0x0808_0443  prefetcher configuration
0x008          ``ERR_INJ``       RW         0x0000_0000  error injection
0x010          ``TXN_STATUS``    RO         0x0000_0000  transaction status of thread 0
0x014          ``ST_STATUS``     RO         0x0000_0001  store side status
0x020          ``ERR_LOG``       RW1C       0x0000_0000  first logged error
0x024          ``ERR_ADDR_LO``   RO         0x0000_0000  its address, bits [31:0]
0x028          ``ERR_ADDR_HI``   RO         0x0000_0000  its address, bits [47:32]
0x02C          ``ERR_COUNT``     RO         0x0000_0000  errors since the log was cleared
0x030          ``IRQ_ENABLE``    RW         0x0000_0000  interrupt enables
0x034          ``IRQ_STATUS``    RW1C       0x0000_0000  interrupt status
0x040          ``TXN_STATUS1``   RO         0x0000_0000  transaction status of thread 1
0x100 + 4 i    ``CNT[i]``        RW         0x0000_0000  event counter i (see Event counters)
0x300 + 4 i    ``SCNT[i]``       RW         0x0000_0000  two-thread event counter i (see Event counters)
=============  ================  =========  ===========  =====================================

Control
-------

``CTRL`` (0x000):

=====  ============  ======  ==========================================================
bits   field         reset   meaning
=====  ============  ======  ==========================================================
0      ``SCRUB_EN``  1       write corrected words back after a single-bit error
1      ``RS_EXT``    0       L2-assisted read-set extension for the transactions that
                             begin from now on
=====  ============  ======  ==========================================================

``RS_EXT`` is read only at each thread's outermost TBEGIN, so a write during a
transaction changes nothing for that transaction (interface.rst, L2-assisted
read-set extension).

``PF_CTRL`` (0x004):

=======  ===============  ======  ===================================================
bits     field            reset   meaning
=======  ===============  ======  ===================================================
0        ``NEXTLINE``     1       next-line prefetch on demand misses
1        ``STRIDE``       1       stride prefetch
6:4      ``DEGREE``       4       lines proposed ahead by a confident stride entry,
                                  1 to 4; a write of 0 stores 1 and a write above 4
                                  stores 4
12:8     ``THR_LOW``      4       inside a transaction, the degree drops to 1 when
                                  more than this many of the thread's last 16
                                  transactions aborted
20:16    ``THR_HIGH``     8       inside a transaction, prefetching stops when more
                                  than this many of the thread's last 16
                                  transactions aborted
28:24    ``DISTANCE``     8       strides that a stride entry at full confidence
                                  keeps proposed ahead of its last load, 1 to 31; a
                                  write of 0 stores 1. Below full confidence, and
                                  while the degree is throttled, the distance is the
                                  degree, and it is never below the degree
=======  ===============  ======  ===================================================

Only cached loads train the prefetcher. An uncached load is sent as
ReadUncached and reads no line state, so it trains neither the next-line nor
the stride prefetcher, and its MISS is not a demand miss for ``NEXTLINE``.
This keeps cacheable reads away from memory that the core reads only uncached,
where a prefetch could be a read with side effects.

The thresholds act per thread. A candidate trained by a load of thread t is
throttled when thread t is inside a transaction (suspended or not), by the
abort history of thread t alone. Prefetches stay within the 4 KiB page of the
load that trained them.

Error injection
---------------

``ERR_INJ`` (0x008):

=====  ========  ======  ==============================================================
bits   field     reset   meaning
=====  ========  ======  ==============================================================
1:0    ``DATA``  0       0: off; 1: flip data bit 0 of word 0 of the next row that
                         the M pipe writes; 2 or 3: flip data bits 0 and 1 of that
                         word
4      ``TAG``   0       flip the parity of tag copy 0 on the next install
=====  ========  ======  ==============================================================

Each injection is a one-shot. ``DATA`` arms when the field changes to a
nonzero value and is spent by the first M pipe row write (an install beat, so
the error lands in a line being filled). Word 0 of that row is line word 0 or
line word 4, whichever row of the install is written first. Writing the same
value again does not re-arm it: software writes 0 and then the new value. The
flipped bits are applied after the check bits are encoded, so a value of 1
gives a correctable error and 2 or 3 an uncorrectable one when the word is
read. ``TAG`` follows the same rule.

Status
------

``TXN_STATUS`` (0x010) shows thread 0 and ``TXN_STATUS1`` (0x040) shows
thread 1, with the same fields. Both are read-only:

=======  ================  ===========================================================
bits     field             meaning
=======  ================  ===========================================================
3:0      ``DEPTH``         nesting depth, 0 outside a transaction
8        ``ACTIVE``        inside a transaction and not aborting, also while suspended
9        ``ABORTING``      an abort was signalled and not yet acknowledged by the core
10       ``SUSPENDED``     the core is in a suspended region. A TSUSPEND that is taken
                           sets it, and TRESUME or the acknowledgement of an abort
                           clears it
13:12    ``RS_STATE``      tracking state of the read-set extension: 0 IDLE, 1 TRACK,
                           2 CLEAR_WAIT, 3 CLEAR_SENT
23:16    ``LAST_CAUSE``    cause of the last abort (``cause_e``), 0 if none since reset
=======  ================  ===========================================================

``SUSPENDED`` can stay set after an abort until the core acknowledges it or
sends TRESUME, so it may read 1 with ``ABORTING`` set and ``DEPTH`` 0.

``RS_STATE`` shows the state register. A commit or abort pulse changes it at
the end of the pulse cycle, so a read in the cycle of the ``COMMIT`` or
``ABORT`` response can still show TRACK, although every unit already treats
the thread as out of TRACK in that cycle.

``ST_STATUS`` (0x014), read-only: bit 0 ``IDLE`` is high when the store merge
buffer is empty and no ownership miss is outstanding, for both threads
together. It is the AND of ``st_idle_o[0]`` and ``st_idle_o[1]``.

Error log
---------

Seven units report errors: the load-store unit, tags, MSHRs, writeback buffer,
snoops, fabric and transactions, numbered 0 to 6 in that order. The log keeps
the first error after it was last cleared. When several units report in the
same cycle, the lowest number is logged and every report is counted.

A unit can raise several errors in one cycle, such as uncorrectable or
misaligned loads on both load ports, a free retire beside a load's error, or
bad messages on several fabric channels. Each of them is a report and adds one
to ``ERR_COUNT``, whether or not it is the one logged. A unit passes at most
one report a cycle on to the log, in the order given in Microarchitecture,
Error reports, and holds or drops the others. A dropped report is still
counted. The transaction unit is the exception. It sends one report a cycle,
and when both threads have an error there in one cycle, thread 0's is
reported, and thread 1's is counted only in ``EV_BAD_TXN``.

``ERR_LOG`` (0x020):

=======  ============  =======  ============================================================
bits     field         access   meaning
=======  ============  =======  ============================================================
0        ``VALID``     RW1C     an error is logged; writing 1 clears the whole log and
                                ``ERR_COUNT``
12:8     ``CAUSE``     RO       ``err_e`` code of the logged error
18:16    ``SOURCE``    RO       number of the unit that reported it
24       ``THREAD``    RO       thread of the logged error, 0 when it belongs to no thread
=======  ============  =======  ============================================================

An error belongs to the thread of the load, store, retired entry or
transaction command that caused it: a misaligned load or store, a load with a
busy LQ id (the new load's thread), an uncorrectable error found by a load
(also a load woken after MISS), an
illegal command or acknowledgement (the port's thread), a transactional or
uncached transactional access, an access with both ``txn`` and ``susp``, and
the retire of a noticed load (the entry's thread). Every other error belongs
to no thread: fabric errors, poisoned fills, tag losses, lost dirty lines,
errors found by the S and M pipes, and the retire of a free entry.

``CAUSE`` holds one of these ``err_e`` codes (interface.rst, Errors and bad
input, gives each case and its outcome):

======  ========================  ==========================================================
code    cause                     error
======  ========================  ==========================================================
1       ``ERR_FAB_BAD_ID``        RDAT beat, grant or write acknowledgement with nothing
                                  outstanding on its id
2       ``ERR_FAB_BAD_OP``        opcode that does not match the request outstanding on its
                                  id
3       ``ERR_FAB_DUP_BEAT``      duplicate RDAT beat
4       ``ERR_FAB_CREDIT``        message beyond the credits granted
5       ``ERR_FAB_CREDIT_RET``    credit return beyond 16 on a channel
6       ``ERR_FAB_BAD_STATE``     granted state that the request cannot take
7       ``ERR_POISON_FILL``       poisoned fill
8       ``ERR_ECC_UNCORR``        double-bit error
9       ``ERR_TAG_LOST``          tag with no good copy
10      ``ERR_DIRTY_LOST``        dirty line lost with its tag
11      ``ERR_LD_MISALIGNED``     misaligned load
12      ``ERR_RETIRE_FREE``       retire of a free entry
13      ``ERR_LQ_BUSY``           load with the LQ id of a waiting load, or of any tracked
                                  load of the other thread
14      ``ERR_TXN_NO_BEGIN``      TEND with no transaction
15      ``ERR_TXN_NO_TXN``        transactional access with no transaction
16      ``ERR_TXN_NOTICED``       retire of a noticed transactional load
17      ``ERR_TXN_ACK``           acknowledgement with no abort outstanding
18      ``ERR_TXN_ABORTING``      command between an abort and its acknowledgement
19      ``ERR_UNC_TXN``           transactional uncached access in a transaction
20      ``ERR_STALE_CONFLICT``    conflict against a finished transaction
21      ``ERR_ST_MISALIGNED``     misaligned store
22      ``ERR_TXN_SUSPEND``       TSUSPEND with no transaction or while suspended
23      ``ERR_TXN_RESUME``        TRESUME while not suspended
24      ``ERR_TXN_SUSPENDED``     TBEGIN or TEND while suspended, or an access with both
                                  ``txn`` and ``susp``
25      ``ERR_FAB_BAD_MARK``      mark of an IDLE thread on a snoop or an RDAT beat
26      ``ERR_FAB_MARK_SPLIT``    beats of one answer with different marks
======  ========================  ==========================================================

``ERR_ADDR_LO`` and ``ERR_ADDR_HI`` hold the 48-bit address given with the
logged error. For ``ERR_ECC_UNCORR`` it is a line address, whichever unit
found the error (interface.rst, Uncorrectable errors). ``ERR_COUNT`` counts
every report since the last clear and stays at 0xFFFF_FFFF once it gets
there. Reports that arrive in the cycle of a clear are not lost: they are
logged and counted after it. A held report is counted in the cycle in which
it reaches the log or is dropped, so ``ERR_COUNT`` is never 0 while
``ERR_LOG.VALID`` is set.

Interrupt
---------

``irq_o`` is high while any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``. A status bit is set by its event, and a write of 1 clears it.
An event in the cycle of the clear wins and leaves the bit set.

=====  ==============  ============================================================
bit    field           set by
=====  ==============  ============================================================
0      ``ERR``         any error report, whether or not it is the one logged
1      ``CNT_WRAP``    an event counter wrapping past 0xFFFF_FFFF
=====  ==============  ============================================================

The same layout is used in ``IRQ_ENABLE`` (0x030) and ``IRQ_STATUS`` (0x034).

Event counters
--------------

Each ``event_e`` entry of ``tn_pkg`` has one 32-bit counter at offset
0x100 + 4 × index, so the map follows the enum and a new event only has to be
appended before ``EV_COUNT``.

A counter counts events, not cycles. When several events of its kind happen in
one cycle, such as a replay with the same cause on both load ports, the
counter adds all of them in one step. The table below says what one event is.
A counter wraps modulo 2^32 and never saturates. A step that carries it past
0xFFFF_FFFF sets ``IRQ_STATUS.CNT_WRAP``, and the counter keeps the remainder.
A write of any value clears it.

An event reaches its counter at most three cycles after the unit that reports
it has decided it (a load's response in C3, a snoop's check in S1, an
install), so a read taken once the block has been idle for three cycles
returns the exact count. Events that reach a counter in the cycle of its
clearing write are kept, so the counter then reads their number (1 for a
single event).

========  =====  ==========================  ======  ==============================================
offset    index  event                       thread  counts
========  =====  ==========================  ======  ==============================================
0x100     0      ``EV_LD0_HIT``              both    load hits on port 0
0x104     1      ``EV_LD1_HIT``              both    load hits on port 1
0x108     2      ``EV_LD0_MISS``             both    load misses on port 0
0x10C     3      ``EV_LD1_MISS``             both    load misses on port 1
0x110     4      ``EV_RPL_BANK``             both    replays: data bank busy (one per REPLAY
                                                     response, both ports counted)
0x114     5      ``EV_RPL_INSTALL``          both    replays: set between eviction and install
0x118     6      ``EV_RPL_SMB``              both    replays: partial store buffer overlap
0x11C     7      ``EV_RPL_WB``               both    replays: writeback or notice pending
0x120     8      ``EV_RPL_MSHR_FULL``        both    replays: no free MSHR
0x124     9      ``EV_RPL_MERGE_FULL``       both    replays: no room to merge
0x128     10     ``EV_RPL_TAG``              both    replays: tag parity error
0x12C     11     ``EV_ST_ACCEPT``            both    stores that enter the store merge buffer
                                                     (a dropped store is not counted)
0x130     12     ``EV_FILL``                 both    line fills installed with data (a dataless
                                                     Upgrade grant is not counted)
0x134     13     ``EV_WRITEBACK``            both    WriteBacks sent
0x138     14     ``EV_WRITECLEAN``           both    WriteCleans sent
0x13C     15     ``EV_SNP_SHARED``           both    SnpShared received
0x140     16     ``EV_SNP_INV_PEER``         both    SnpInvalid from a peer
0x144     17     ``EV_SNP_INV_EVICT``        both    SnpInvalid for an L2 eviction
0x148     18     ``EV_SNP_DATA``             both    snoop responses with data
0x14C     19     ``EV_TXN_BEGIN``            0       outermost TBEGINs
0x150     20     ``EV_TXN_COMMIT``           0       commits
0x154     21     ``EV_ABT_CONFLICT``         0       aborts: conflict
0x158     22     ``EV_ABT_CAPACITY``         0       aborts: capacity
0x15C     23     ``EV_ABT_SIGNATURE``        0       aborts: signature hit
0x160     24     ``EV_ABT_UNCACHEABLE``      0       aborts: uncacheable access
0x164     25     ``EV_ABT_NEST``             0       aborts: nesting overflow
0x168     26     ``EV_ABT_ILLEGAL``          0       aborts: illegal sequence
0x16C     27     ``EV_ABT_UNCORR``           0       aborts: uncorrectable error
0x170     28     ``EV_ABT_POISON``           0       aborts: poison
0x174     29     ``EV_ABT_EXPLICIT``         0       aborts: TABORT
0x178     30     ``EV_SNP_SPEC_SAFE``        both    snoops checked during a transaction that
                                                     found the line held only through prefetch
                                                     or unretired loads (see below)
0x17C     31     ``EV_SIG_INSERT``           both    signature inserts, one per signature
                                                     written
0x180     32     ``EV_SIG_HIT``              both    signature hits, one per lookup of one
                                                     signature (a snoop and an install can each
                                                     hit both signatures in one cycle)
0x184     33     ``EV_PF_ISSUE``             both    prefetch probes sent to the M pipe
0x188     34     ``EV_PF_USEFUL``            both    prefetched lines later hit by a demand load
                                                     (one per line, even when both ports hit
                                                     it in the same cycle)
0x18C     35     ``EV_ECC_CORR``             both    reads that found a single-bit error
0x190     36     ``EV_ECC_UNCORR``           both    reads that found an uncorrectable error
0x194     37     ``EV_TAG_REPAIR``           both    tag repairs
0x198     38     ``EV_BAD_FABRIC``           both    bad messages and credit returns from the
                                                     fabric, one per message or return
0x19C     39     ``EV_BAD_CORE``             both    bad input from the core: misaligned loads
                                                     and stores, retires of free entries and
                                                     loads with a busy LQ id
0x1A0     40     ``EV_BAD_TXN``              both    illegal transaction sequences, one per
                                                     command, acknowledgement, access or
                                                     retire
0x1A4     41     ``EV_STALE_CONFLICT``       both    abort requests against a finished
                                                     transaction or of an older epoch (see
                                                     below)
0x1A8     42     ``EV_NOTICE``               both    loads noticed: one per LQ id set in
                                                     ``ntc_mask_o``
0x1AC     43     ``EV_TXN_SUSPEND``          0       legal TSUSPENDs, whether answered
                                                     ``SUSPEND`` or by the ``ABORT`` of the
                                                     same cycle
0x1B0     44     ``EV_RPL_TXN``              both    replays with ``RPL_TXN`` (see below)
0x1B4     45     ``EV_ABT_SUSP``             0       aborts decided in a cycle in which a
                                                     suspended access raised an abort cause,
                                                     whichever cause the abort reports
0x1B8     46     ``EV_RSX_MARKED_NOTICE``    both    fill acknowledgements sent with a marked
                                                     victim notice
0x1BC     47     ``EV_RSX_MARKED_WB``        both    WriteBacks sent with marks
0x1C0     48     ``EV_RSX_CLEAR``            both    ReadSetClears sent
0x1C4     49     ``EV_RSX_OLD_MARK``         both    snoops and installs with an old mark, one
                                                     per snoop or install (see below)
0x1C8     50     ``EV_RSX_MARK_INSTALL``     both    installs that set an R bit from the marks of
                                                     their answer
0x1CC     51     ``EV_RSX_SIG_TRACK``        both    signature inserts for a thread in TRACK, one
                                                     per signature written
========  =====  ==========================  ======  ==============================================

Offsets from 0x1D0 to 0x1FC are unmapped.

The two-thread events have a window of their own, so that the single-thread
map keeps its size. ``SCNT[i]`` behaves as ``CNT[i]`` does.

========  =====  ==========================  ======  ==============================================
offset    index  event                       thread  counts
========  =====  ==========================  ======  ==============================================
0x300     0      ``SEV_T0_ABT_SIBLING``      0       aborts of thread 0 raised by an access of
                                                     thread 1 (see below)
0x304     1      ``SEV_T1_TXN_BEGIN``        1       as ``EV_TXN_BEGIN``
0x308     2      ``SEV_T1_TXN_COMMIT``       1       as ``EV_TXN_COMMIT``
0x30C     3      ``SEV_T1_ABT_CONFLICT``     1       as ``EV_ABT_CONFLICT``
0x310     4      ``SEV_T1_ABT_CAPACITY``     1       as ``EV_ABT_CAPACITY``
0x314     5      ``SEV_T1_ABT_SIGNATURE``    1       as ``EV_ABT_SIGNATURE``
0x318     6      ``SEV_T1_ABT_UNCACHEABLE``  1       as ``EV_ABT_UNCACHEABLE``
0x31C     7      ``SEV_T1_ABT_NEST``         1       as ``EV_ABT_NEST``
0x320     8      ``SEV_T1_ABT_ILLEGAL``      1       as ``EV_ABT_ILLEGAL``
0x324     9      ``SEV_T1_ABT_UNCORR``       1       as ``EV_ABT_UNCORR``
0x328     10     ``SEV_T1_ABT_POISON``       1       as ``EV_ABT_POISON``
0x32C     11     ``SEV_T1_ABT_EXPLICIT``     1       as ``EV_ABT_EXPLICIT``
0x330     12     ``SEV_T1_TXN_SUSPEND``      1       as ``EV_TXN_SUSPEND``
0x334     13     ``SEV_T1_ABT_SUSP``         1       as ``EV_ABT_SUSP``
0x338     14     ``SEV_T1_ABT_SIBLING``      1       aborts of thread 1 raised by an access of
                                                     thread 0
0x33C     15     ``SEV_T0_ABT_MARK``         0       aborts of thread 0 raised through a mark
                                                     (see below)
0x340     16     ``SEV_T1_ABT_MARK``         1       aborts of thread 1 raised through a mark
========  =====  ==========================  ======  ==============================================

Offsets from 0x344 to 0x3FC are unmapped.

The ``thread`` column says which thread a counter counts. The transaction
counters count one thread each. Thread 0 keeps the counters and offsets of the
single-thread map, and thread 1 has copies in the two-thread window. Every counter
marked both counts the events of both threads together.

``EV_ABT_SUSP`` counts an abort that is also counted under its reported cause.
The suspended accesses that raise a cause are a ``nonspec`` suspended load
that met a write-set line or a live transactional store buffer entry, a load
or store with both ``txn`` and ``susp`` while a transaction is active, and a
suspended store whose drain found its line W. One abort is counted once, even
when several of them and other causes meet in its cycle. Each thread's counter
counts only accesses of its own thread.

``SEV_T0_ABT_SIBLING`` and ``SEV_T1_ABT_SIBLING`` count, for their thread, the
aborts decided in a cycle in which an access of the other thread raised an
abort cause against it, whichever cause the abort reports. Such an abort is
also counted under that cause. The causes raised by the other thread are the
drain check that found a line in the thread's read or write set, a
``nonspec`` load or waiting load that met the thread's write set (when
tn_txn takes its request, see interface.rst, Stale requests), and the
capacity request of a fill of the other thread that evicts the thread's W
line. A snoop, and the thread's own accesses, are not counted here. One abort
is counted once.

``EV_RPL_TXN`` counts one event per ``REPLAY`` response with ``RPL_TXN``: a
suspended load that met its own transaction's data, a load that met the other
thread's write set, and a load answered after a MISS because its replay met
such data or its fill was declined. A load answered ``REPLAY`` after a MISS
stays counted as a miss too.

``EV_STALE_CONFLICT`` counts the abort requests that are dropped because the
transaction they were aimed at has ended (interface.rst, Stale requests).
Every such request counts one: a load's request aimed at the other thread
that finds that thread not active or of a newer epoch, a load's request aimed
at its own active thread of a newer epoch, and a capacity request against a
finished transaction (which this tag unit never raises). Each load port and
target thread counts separately, so two stale requests in one cycle add two. A
request of a load against its own thread that finds no transaction active is
dropped without a count.

The ECC counters count one event for every load port read and every S or M
pipe row read that found an error, however many words of the row were bad.
Up to four such reads can happen in one cycle, and all of them are counted.
A load with a single-bit error is counted in its port's hit counter in C3, so
it stays counted when a squash in the next cycle removes its correction-lane
return. A load that returns ERROR for an uncorrectable error is counted in
``EV_ECC_UNCORR`` only. A load that wakes after MISS and returns HIT was
counted as a miss and is not counted again.

``EV_SNP_SPEC_SAFE`` counts one event for each snoop that is checked while a
transaction of either thread is active and falls into the conflict table's
column for lines held only through prefetch or unretired loads (interface.rst,
Conflicts). SnpShared, SnpInvalid from a peer and SnpInvalid for an L2
eviction all count. The line is present with R0, R1 and W clear, and it is
prefetched (P), read by an unretired load of either thread, or both. A line
held in several ways is counted once, even with both threads' transactions
active. Such a snoop never aborts. A snoop is not counted when it finds the
line R0, R1 or W (it aborts, or the line is in a read set), when it finds the
line absent, or when the line is present with R0, R1, W and P clear and no
unretired load holds it. No snoop is counted while neither thread has an
active transaction. Store drains of the other thread are not snoops and are
never counted here.

The counters of the read-set extension (interface.rst, L2-assisted read-set
extension) count as follows:

* ``EV_RSX_MARKED_NOTICE`` and ``EV_RSX_MARKED_WB`` count a message when it
  leaves with a mark. A marked WriteBack is counted in ``EV_WRITEBACK`` as
  well.
* ``EV_RSX_OLD_MARK`` counts a snoop, at its check, that carries a mark of a
  thread not in TRACK, and an install whose answer carries a mark of a thread
  whose bit in the fill buffer slot is clear. Bad marks, which are removed
  first, are counted in ``EV_BAD_FABRIC`` and not here.
* ``EV_RSX_MARK_INSTALL`` counts an install once when its marks set the R bit
  of at least one thread, whether or not a signature hit sets it too.
* ``EV_RSX_SIG_TRACK`` counts the inserts into the signature of a thread in
  TRACK. They come from R victims that could not be marked because another
  thread with an R bit on them was not in TRACK, or because an Upgrade of the
  line was in flight. Each is also counted in ``EV_SIG_INSERT``.
* ``SEV_T0_ABT_MARK`` and ``SEV_T1_ABT_MARK`` count, for their thread, the
  aborts decided in a cycle in which a snoop's check found a mark hit of the
  thread, whichever cause the abort reports. Such an abort is also counted
  under its cause. One abort is counted once.
* A snoop with a mark hit is never counted in ``EV_SNP_SPEC_SAFE``, because
  the line is in the read set of the thread that the mark names.
* ``EV_BAD_FABRIC`` also counts one for each snoop or RDAT beat with the mark
  of an IDLE thread, and one for each answer whose two beats carry different
  marks.

``ERR_FAB_BAD_MARK`` is reported by the fabric unit (source 5) and
``ERR_FAB_MARK_SPLIT`` by the MSHR unit (source 2), which holds the first
beat's marks. Both belong to no thread.
