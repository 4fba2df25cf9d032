Tannat-HTM interface specification
==================================

Tannat-HTM (``tn_l1d``) is the L1 data cache of one server core: 64 KiB,
8 ways, 128 sets of 64-byte lines, write-back, MESI, with best-effort hardware
transactional memory. It runs on one clock (``clk_i``, 384 MHz) and one
asynchronous active-low reset (``rst_ni``), which is synchronized on release
inside the block. Physical addresses are 48 bits: offset [5:0], set [12:6] and
tag [47:13]. A line address is bits [47:6] (42 bits).

The core runs two hardware threads, 0 and 1, which share the cache and its
ports. Each thread has its own transaction: its own read set, write set,
signature, depth, suspended flag and abort handshake. With thread 1 idle the
block behaves as a single-thread cache on thread 0. The rules between the
threads are in Two threads.

This document says what is seen at the ports and registers. Every type named
here is a packed struct or enum of ``tn_pkg``, and field order is as declared
there. Internal contracts between the units are in microarchitecture.rst.

Ports
-----

Every valid/ready port transfers in a cycle where both are high. A port with
only a valid transfers whenever valid is high, and its receiver must take it.
Credit pulses add one credit each.

Core
~~~~

=======================  =====  ===========================  ==================================
port                     dir    type                         meaning
=======================  =====  ===========================  ==================================
``ld_req_valid_i[p]``    in     logic [2]                    load request on port p
``ld_req_ready_o[p]``    out    logic [2]                    port p takes a request
``ld_req_i[p]``          in     ``ld_req_t`` [2]             LQ id, thread, address, size, txn,
                                                             susp, nonspec, uncached, load PC
``ld_rsp_valid_o[p]``    out    logic [2]                    load response, three cycles after
                                                             the request
``ld_rsp_o[p]``          out    ``ld_rsp_t`` [2]             LQ id, kind, replay cause, error,
                                                             data
``ld_cor_valid_o[p]``    out    logic [2]                    correction lane, four cycles after
                                                             the request
``ld_cor_o[p]``          out    ``ld_cor_t`` [2]             LQ id and corrected data
``st_req_valid_i``       in     logic                        store request
``st_req_ready_o``       out    logic                        the store merge buffer takes it
``st_req_i``             in     ``st_req_t``                 thread, 8-byte aligned address,
                                                             data, byte enables, txn, susp,
                                                             uncached
``st_idle_o[t]``         out    logic [2]                    no store of thread t is buffered
                                                             and no ownership miss of thread t
                                                             is outstanding
``ret_valid_i[r]``       in     logic [2]                    retire of one load, two per cycle
``ret_lq_id_i[r]``       in     logic [2][6]                 its LQ id
``sq_valid_i``           in     logic                        squash
``sq_mask_i``            in     logic [64]                   LQ ids squashed
``ntc_valid_o``          out    logic                        invalidation notice
``ntc_mask_o``           out    logic [64]                   LQ ids noticed
``txn_cmd_valid_i[t]``   in     logic [2]                    transaction command of thread t
``txn_cmd_ready_o[t]``   out    logic [2]                    command of thread t taken
``txn_cmd_i[t]``         in     ``txn_cmd_t`` [2]            TBEGIN, TEND, TABORT, TSUSPEND or
                                                             TRESUME
``txn_rsp_valid_o[t]``   out    logic [2]                    transaction response to thread t
``txn_rsp_o[t]``         out    ``txn_rsp_t`` [2]            kind, cause, depth, mode
``txn_abort_ack_i[t]``   in     logic [2]                    thread t has restored its
                                                             checkpoint after an abort
=======================  =====  ===========================  ==================================

Ports indexed by t come one per thread (``NumThreads`` = 2). The ``thread``
field of ``ld_req_t`` and ``st_req_t`` is a ``thread_t`` (one bit). Retire,
squash and notices name LQ ids and carry no thread, because the cache keeps
the thread of every tracked LQ id (see LQ ids of two threads).

Load responses, correction-lane data, notices and transaction responses have
no ready. The core must take them in the cycle they are given.

L2 link
~~~~~~~

===================  =====  ================  =============================================
port                 dir    type              meaning
===================  =====  ================  =============================================
``req_valid_o``      out    logic             REQ message
``req_o``            out    ``fab_req_t``     opcode, id, address, byte mask, keep-sharer,
                                              marks
``req_credit_i``     in     logic             REQ credit from the L2
``wdat_valid_o``     out    logic             WDAT beat
``wdat_o``           out    ``fab_wdat_t``    snoop flag, id, beat, poison, 32 bytes
``wdat_credit_i``    in     logic             WDAT credit from the L2 (one per beat)
``srsp_valid_o``     out    logic             SRSP message
``srsp_o``           out    ``fab_srsp_t``    snoop response or fill acknowledgement
``srsp_credit_i``    in     logic             SRSP credit from the L2
``snp_valid_i``      in     logic             SNP message
``snp_i``            in     ``fab_snp_t``     SnpShared or SnpInvalid, reason, snoop id,
                                              line, marks
``snp_credit_o``     out    logic             SNP credit to the L2
``rsp_valid_i``      in     logic             RSP message
``rsp_i``            in     ``fab_rsp_t``     Upgrade grant, write, notice or clear
                                              acknowledgement
``rsp_credit_o``     out    logic             RSP credit to the L2
``rdat_valid_i``     in     logic             RDAT beat
``rdat_i``           in     ``fab_rdat_t``    id, beat, granted state, poison, 32 bytes,
                                              marks
``rdat_credit_o``    out    logic             RDAT credit to the L2 (one per response)
===================  =====  ================  =============================================

Registers
~~~~~~~~~

==================  =====  =======  ======================================
port                dir    width    meaning
==================  =====  =======  ======================================
``psel_i``          in     1        APB select
``penable_i``       in     1        APB access phase
``pwrite_i``        in     1        write
``paddr_i``         in     12       byte address in the 4 KiB window
``pwdata_i``        in     32       write data
``prdata_o``        out    32       read data
``pready_o``        out    1        always high in the access phase
``pslverr_o``       out    1        unmapped address
``irq_o``           out    1        enabled interrupt status
==================  =====  =======  ======================================

The register map is in registers.rst.

Loads
-----

A load names its LQ id (0 to 63), its thread, a byte address, a size of 1, 2,
4 or 8 bytes, and flags for transactional (``txn``), suspended (``susp``),
non-speculative (``nonspec``) and uncached. The flags describe the load's own
thread. The core sets ``susp`` on every access of a suspended region of that
thread (see Suspend and resume), and ``nonspec`` on a load that it issues as
the oldest unretired instruction of that thread. Either port takes loads of
either thread. Every accepted load gets exactly one response on ``ld_rsp_o``
of the same port, three cycles after it was accepted, unless it is held for
the correction lane:

============  ==============================================================
kind          meaning
============  ==============================================================
HIT           ``data`` holds the value, right-aligned and zero-extended
MISS          the load waits inside the cache; it is answered later on the
              same port, with no new request from the core, by HIT, ERROR or
              REPLAY with ``RPL_TXN`` (see Waiting loads)
REPLAY        the core must issue the load again; ``replay`` gives the cause
ERROR         the load failed; ``err`` gives the cause and no value comes
============  ==============================================================

A load that read a word with a single-bit error gives no response in the third
cycle. Its corrected value comes on ``ld_cor_o`` of the same port in the
fourth cycle, and it counts as a HIT. The array is then scrubbed. Loads behind
it keep their three cycles, so a HIT on ``ld_rsp_o`` and a correction on
``ld_cor_o`` can come in the same cycle for different LQ ids.

A waiting load (after MISS) is replayed inside the cache once its line is
installed, and normally returns as a HIT. Such replays go ahead of core
requests, so ``ld_req_ready_o`` of the port is low in the cycles they use. A
load whose LQ id is squashed while it waits gets no response. Nor does a
load squashed after it is taken and before its response: it gets no response
and no correction, and raises no error report and no abort. The exceptions
are a load with both ``txn`` and ``susp``, whose error and request are raised
in the cycle after it is taken (see Illegal sequences), so that a squash after
that cycle does not withdraw them, and the aborts of a load that reads an
uncorrectable word of a line in a read or write set, which a squash does not
stop (see Uncorrectable errors).

Replay causes:

==================  ==========================================================
cause               condition
==================  ==========================================================
``RPL_BANK``        the data bank is read by the S or M pipe in that cycle,
                    or port 0 reads another row of the same bank
``RPL_INSTALL``     the set is between an eviction and its install
``RPL_SMB``         the load overlaps a buffered store only in part
``RPL_WB``          the line has a writeback entry, or a victim notice that
                    the L2 has not yet acknowledged
``RPL_MSHR_FULL``   a miss and no free demand MSHR
``RPL_MERGE_FULL``  the line's MSHR has eight waiting loads already; a
                    squashed waiting load keeps its place among the eight
                    until the line's fill
``RPL_TAG``         a tag parity error; the tag is repaired
``RPL_TXN``         the load met data that a transaction has written and
                    that the load may not see: a write-set line of the
                    other thread, or, for a suspended load, data of its own
                    thread's active transaction (see Suspended accesses and
                    Two threads); or a line that the other thread's
                    transactional drain is writing (see Notices from the
                    other thread's drains); or the fill that it waited for
                    was declined (see Victims with two threads)
==================  ==========================================================

Replays are never a failure. A replayed load may give a different kind when
issued again. ``RPL_TXN`` ranks below ``LDERR_MISALIGNED``, ``RPL_TAG`` and
``RPL_INSTALL`` and above every other replay cause and error.

Error causes: ``LDERR_MISALIGNED`` (the address is not a multiple of the size),
``LDERR_UNCORR`` (a double-bit error; the line is marked poisoned),
``LDERR_POISON`` (the line is poisoned) and ``LDERR_UNCACHEABLE`` (an uncached
load inside a transaction, which also aborts it).

Load values
~~~~~~~~~~~

A load returns the value of its bytes at a point between its request and its
response in this order of events: the L2's serialization order of the line,
combined with the stores of the load's own thread in program order and the
stores of the other thread at the points where they are written into the
cache. A load fully covered by a single buffered store entry of its own thread
returns the bytes of that entry. A load that overlaps buffered stores of its
own thread in part is replayed until the stores have drained, except a load
woken by its line's fill after a MISS. Such a load returns the bytes of the
oldest overlapping entry when that entry covers it, and otherwise the bytes of
the line without the buffered stores, which were then all taken after it, so
that it never waits on a store that waits for the fill. Buffered stores
of the other thread are not seen at all (see Two threads). Stores are made
visible in order (TSO), so a load never sees a younger store of either thread
before an older store of the same thread.

An uncached load is sent to the L2 as ReadUncached and returns its value as a
HIT after a MISS. Uncached accesses go to the L2 in the order they were taken.
An uncached load is taken when the port accepts it, and an uncached store when
the store port accepts it. A store accepted in the same cycle as the load, or
earlier, is taken before it.

An uncached load that finds uncached stores of either thread taken before it
and not yet sent, or an earlier uncached load not yet sent, is answered MISS
and waits inside the cache. Its ReadUncached is sent once those stores and
loads have been sent, and uncached stores taken after it wait until it has
been sent. Loads of both threads that wait at once are sent in the order they
were taken, whatever their ports and LQ ids. Of two uncached loads accepted in
one cycle, the one on port 0 is taken first, and a load answered REPLAY is
taken again when the core issues it again. The core sees MISS and then HIT,
as for any uncached load, and the load counts as a miss of its port
(``EV_LD0_MISS`` or ``EV_LD1_MISS``). It is never replayed for the uncached
stores. A load that overlaps a buffered cached store of its own thread when
the core issues it is still replayed with ``RPL_SMB``, since an uncached load
never forwards. A waiting load can meet only cached stores taken after it, so
it keeps its place and its ReadUncached is sent in its turn, whatever cached
stores of its thread it overlaps by then.

Stores
------

The store port takes one store per cycle of either thread: its thread, an
8-byte aligned address, 64 bits of data and eight byte enables. A store with
``addr[2:0]`` not zero or no byte enable is dropped and reported
(``ERR_ST_MISALIGNED``). The store merge buffer holds 16 entries of 32 bytes,
shared by both threads, and each entry belongs to the thread of its stores. A
store merges only into the youngest entry of its own thread, and only if that
entry is on the same 32-byte row, its ``txn`` and ``susp`` flags both match,
and the entry is neither draining nor offered for drain in that cycle.
Younger entries of the other thread do not prevent the merge. Store order is
kept within each thread, and neither thread sees the other's buffered stores,
so merging past the other thread's entries keeps TSO. Ownership is requested
when a store enters, so a stream of stores to lines not held keeps up to 16
ownership misses in flight. Entries of both threads drain in one age order
once their line is held in E or M, and several can be draining at once. A store whose line is lost
before it is written is written after the line is held again, and no younger
store of this core becomes visible before it. Stores waiting on an Upgrade go
on as soon as its grant is installed.

With the lines held in E or M, the buffer keeps up with one store per cycle
into one row, to consecutive addresses, and to rows of different sets. This
holds for plain stores and for transactional stores into lines held in E or
already written by the transaction. It falls behind, and ``st_req_ready_o``
goes low when it is full, for stores that alternate between the two rows of
one set, the first transactional store to each line held in M, and stores to
lines not held. The drain rate notes in microarchitecture.rst
give the rates.

These rates are for the port as a whole, whichever threads send the stores.
Two threads that store at once, each to consecutive addresses, keep one store
per cycle in total, because each thread merges into its own entries.

``st_idle_o[t]`` is high when the buffer holds no entry of thread t and no
ownership miss allocated for an entry of thread t is outstanding. The core
uses it for the fences of thread t, so a fence never waits for stores of the
other thread that are younger than the last entry of thread t. It can wait
while older entries of the other thread drain ahead of those of thread t,
since the buffer drains in one age order. Each such wait ends without any action of
thread t (see Drain waits with two threads).

Uncached stores are sent to the L2 as WriteUncached, in order with the other
buffered stores of both threads.

Retire, squash and invalidation notices
---------------------------------------

A load is tracked by its LQ id from its request until it retires or is
squashed. A retire frees the entry. When the load was transactional, executed
and a transaction of its thread is active, the retire puts the line into the
read set of that thread (R0 or R1). Only retired loads put lines into a read
set, so wrong-path loads never do.

``ntc_mask_o`` names, in one cycle, every tracked load that has read a line
which this cache has since lost: by a snoop invalidation, by an eviction, or by
a tag that could not be repaired. A line poisoned by an uncorrectable error
that the S pipe found counts as lost too (see Uncorrectable errors), and so
does a line that the other thread's store drain writes, for the loads of this
thread only (see Notices from the other thread's drains), and a W line that
the abort of its thread invalidates (see Notices at an abort). A load whose
request was accepted in the same cycle as the loss or up to three cycles before
it is included. A downgrade to S is not a loss. The core must issue every noticed
load again before it retires it. Retiring a noticed transactional load that
was not issued again aborts the transaction of its thread with cause
conflict.

The retire of an LQ id that is not tracked is reported (``ERR_RETIRE_FREE``)
and dropped. A load issued again with the LQ id of an executed or noticed load
of its own thread executes again, which is how noticed loads are reissued. A
load with the LQ id of a load that still waits (after MISS) is reported
(``ERR_LQ_BUSY``) and replaces the waiting entry.

A squash takes effect in its own cycle. A load squashed in the cycle of a loss
or earlier gets no notice for it, whether it had executed, was still in the
load pipe or was waiting for a fill. So ``ntc_mask_o`` never names a squashed
load in a cycle after its squash, until a new load with that LQ id is
accepted. A notice in the cycle of the squash itself was decided before it,
and the core ignores it.

Notices at an abort
~~~~~~~~~~~~~~~~~~~

An abort invalidates the W lines of its thread (see Two threads), and this is
a loss like any other. The abort rolls the core back only to its TBEGIN, so a
load older than the TBEGIN that read such a line, before or after the line
became W, must be issued again before it retires.

* Every tracked load that has read a line which the abort invalidates, and has
  not been noticed since, is named in ``ntc_mask_o`` in the cycle after the
  ABORT response. In practice these are loads of the aborting thread, because
  the other thread never reads a W line of it and is noticed by the drain
  that made the line W.
* A load has read the line when its response is HIT, or when its request was
  accepted two or more cycles before the ABORT response and its response,
  still to come, will be HIT. A load accepted later finds the line invalid.
* A retire or squash in the cycle of the ABORT response is ordered first, and
  the load gets no notice.
* A transactional store that has not been written into the cache by the cycle
  in which the abort is decided is dropped, so its line does not become W and
  gives no notice.

LQ ids of two threads
~~~~~~~~~~~~~~~~~~~~~

Both threads share the one space of 64 LQ ids. The core gives an LQ id to one
thread at a time, and retires or squashes it before giving it to the other
thread. The cache records the thread of each entry when a load writes it, and
a retire, a squash or a notice of the id applies to that thread: a retire sets
the R bit of the entry's thread, and a noticed retire aborts that thread's
transaction.

A load answered REPLAY leaves no entry. A load answered ERROR holds its entry
until it retires or is squashed.

A load with the LQ id of a tracked entry (waiting, executed or noticed) of the
other thread breaks this rule. It is reported (``ERR_LQ_BUSY``), counted in
``EV_BAD_CORE``, and replaces the entry, which then belongs to the new load's
thread. The old load gets no response and no notice.

Transactions
------------

Each thread has its own transaction and its own set of transaction ports.
Commands of thread t arrive on ``txn_cmd_*[t]``, its responses leave on
``txn_rsp_*[t]`` and its acknowledgement comes on ``txn_abort_ack_i[t]``. The
rules of this section, Suspend and resume, and Suspended accesses hold for
each thread on its own. In them, the transaction, the depth and the suspended
flag are those of the thread that sends the command or the access, and a
transactional or suspended access is one of that thread. Both threads can
have a command taken and a response given in the same cycle, and neither
thread's commands wait for the other's.

Nesting is flat with a depth of 0 to 15.

============  ===========================================================
command       response
============  ===========================================================
TBEGIN        ``BEGIN`` with the new depth; at depth 15, an abort with
              cause nesting overflow
TEND (inner)  ``NESTED_END`` with the new depth
TEND (outer)  ``COMMIT``, or ``ABORT`` if an abort wins first
TABORT        ``ABORT`` with cause explicit, at any depth
TSUSPEND      ``SUSPEND`` with the depth (see Suspend and resume)
TRESUME       ``RESUME`` with the depth (see Suspend and resume)
============  ===========================================================

Every command taken gets exactly one response on the same thread's port, one
cycle after it is taken.
When an abort of another source is decided for the thread in the cycle that
its TBEGIN, TEND or TABORT is taken, the one ``ABORT`` of the next cycle
answers the command, with the first cause in priority order (so a TABORT can
be answered with cause conflict).
The ``mode`` field of a response is ``TMODE_NONE`` except where the response
also answers a TSUSPEND or TRESUME (see Suspend and resume).

TABORT with no transaction active is answered ``ABORT`` with cause explicit
at depth 0. The core acknowledges it like any other abort, and nothing else
changes.

An outermost TEND is taken at once but commits only when no transactional
store of its thread is left in the store merge buffer, in the S pipe or
waiting for ownership. Stores of the other thread do not hold it back.
``txn_cmd_ready_o[t]`` is low from the cycle after such a TEND of thread t
until its commit or abort is decided. An abort request of any source that
tn_txn takes for the thread in the cycle of the commit decision wins, and the
TEND gets the abort. The core sends TEND only after every older store of the
thread has been taken on the store port, so the commit cannot overtake a
transactional store that the core has not yet sent.

Abort
~~~~~

An abort can be signalled at any time, by a ``txn_rsp_o[t]`` of kind
``ABORT`` with its cause. From then on, transactional stores of thread t are
dropped and its transactional loads run as plain loads, until the core pulses
``txn_abort_ack_i[t]`` after restoring the thread's checkpoint. A
transactional access taken in the cycle of the acknowledgement can be judged
before or after it (the order is free). The other thread is not affected. Commands in that window
get ``ILLEGAL``, except TSUSPEND and TRESUME, which follow the table of Suspend
and resume because the core may learn of an abort only after sending them.

Abort causes, in priority order when several arise in one cycle:

=====  ==================  =================================================
code   cause               raised by
=====  ==================  =================================================
0x07   uncorrectable       a transactional load read a double-bit error, a
                           double-bit error was found in a read-set or
                           write-set line, or such a line lost its tag
0x08   poison              a transactional load read a poisoned line
0x01   conflict            a snoop conflict, the retire of a noticed
                           transactional load, a plain store to a
                           write-set line with a transactional store
                           behind it, a nonspec suspended load that met
                           the transaction's data, a suspended store
                           whose drain found its line W, an access of
                           the other thread (see Two threads), or a
                           peer's SnpInvalid with a mark hit (see
                           L2-assisted read-set extension)
0x03   signature hit       a peer's SnpInvalid hit the signature
0x02   capacity            a write-set line must be evicted (for a fill
                           of either thread), or the L2 evicts a read-set
                           or write-set line, or a line with a mark hit
0x04   uncacheable         a transactional uncached load or store
0x05   nesting overflow    TBEGIN at depth 15
0x06   illegal sequence    see below
0x09   explicit            TABORT
=====  ==================  =================================================

Commit and abort
~~~~~~~~~~~~~~~~

A commit makes every line written in the transaction (W) modified and visible
at one point of the L2's serialization order: the cycle of the commit
decision. It is visible to the other thread at the same point: a load of the
other thread accepted in the cycle of the decision or later reads the
committed data. The write set was held exclusively from each line's first
transactional store, so no other agent or thread can observe a part of it.

An abort invalidates every W line of the thread and clears its read set and
its signature. A W line held the pre-transaction data in the L2 or in a
WriteClean, so every line reads as it did before TBEGIN. The other thread's
bits are not changed, and a commit and an abort of the two threads, or two
commits or two aborts, can be decided in the same cycle.

No data written by a transaction leaves the cache before its commit: not in a
writeback, a snoop response or an eviction. Nor is it returned to a load of
the other thread (see Two threads).

Illegal sequences
~~~~~~~~~~~~~~~~~

====================================================  =====================  ============================
sequence                                              error log cause        outcome
====================================================  =====================  ============================
TEND with no transaction                              ``ERR_TXN_NO_BEGIN``   ``ILLEGAL``, dropped
command between an abort and its acknowledgement,     ``ERR_TXN_ABORTING``   ``ILLEGAL``, dropped
other than TSUSPEND and TRESUME
acknowledgement with no abort outstanding             ``ERR_TXN_ACK``        dropped
transactional access with no transaction              ``ERR_TXN_NO_TXN``     load runs as plain, store
                                                                             dropped
retire of a noticed transactional load                ``ERR_TXN_NOTICED``    abort, cause conflict
transactional uncached access in a transaction        ``ERR_UNC_TXN``        abort, cause uncacheable;
                                                                             load gets ERROR, store
                                                                             dropped
TSUSPEND with no transaction, or while suspended      ``ERR_TXN_SUSPEND``    ``ILLEGAL``, dropped
TRESUME while not suspended                           ``ERR_TXN_RESUME``     ``ILLEGAL``, dropped
TBEGIN or TEND while suspended, transaction active    ``ERR_TXN_SUSPENDED``  abort, cause illegal
                                                                             sequence
TBEGIN or TEND while suspended, no transaction        ``ERR_TXN_SUSPENDED``  ``ILLEGAL``, dropped
load or store with both ``txn`` and ``susp``          ``ERR_TXN_SUSPENDED``  load runs as a suspended
                                                                             plain load, store dropped;
                                                                             an active transaction
                                                                             aborts, cause illegal
                                                                             sequence
====================================================  =====================  ============================

An ``ILLEGAL`` response carries cause 0x06 (illegal sequence). Each row is
counted in the bad-input counters (``EV_BAD_TXN``), one per command,
acknowledgement, access or retire. When one command fits two rows, the row
with the suspended flag comes first: TEND while suspended during an abort is
``ERR_TXN_SUSPENDED``, not ``ERR_TXN_ABORTING``.

The rows for accesses judge the ``txn`` and ``susp`` flags against the
transaction state of the access's thread in one cycle. For a load this is the
cycle after it is taken, in which the load pipe reads the line state, and the
request of a load with both flags is raised in that cycle. For a store it is
the cycle in which it is taken. The judgement is made once per access:

* A load that waits after a MISS and is replayed inside the cache, from the
  load tracking table or from the fill buffer, keeps the judgement of its first
  issue. A load that ran as plain stays plain, so it is not answered ERROR for
  an uncached access, joins no read set at its retire and raises no request
  when a transaction begins while it waits. A load that ran transactionally
  runs as plain once its transaction has ended.
* A load that the core issues again, with the LQ id of a load that it was told
  to replay or of a noticed load, is a new access and is judged anew.

Suspend and resume
~~~~~~~~~~~~~~~~~~

A transaction can be suspended, so that the core runs plain code inside it (a
trace buffer, a call that must not be rolled back, a device access), and then
resumed. The cache keeps a suspended flag beside the depth of each thread,
shown in ``TXN_STATUS.SUSPENDED`` for thread 0 and ``TXN_STATUS1.SUSPENDED``
for thread 1. It follows the core's mode: a TSUSPEND that is taken
sets it, and TRESUME, the abort acknowledgement and reset clear it, because
the checkpoint that the core restores after an abort is never suspended.

==========  ===============================================  ========================  ==============
command     when                                             response                  flag
==========  ===============================================  ========================  ==============
TSUSPEND    flag clear, and a transaction is active or an    ``SUSPEND`` with the      set
            abort waits for its acknowledgement              depth (0 after an abort)
TSUSPEND    otherwise                                        ``ILLEGAL``,              unchanged
                                                             ``ERR_TXN_SUSPEND``
TRESUME     flag set, whatever became of the transaction     ``RESUME`` with the       cleared
            since                                            depth, 0 if the
                                                             transaction has ended
TRESUME     flag clear                                       ``ILLEGAL``,              unchanged
                                                             ``ERR_TXN_RESUME``
TBEGIN,     flag set, transaction active                     ``ABORT``, cause illegal  stays set
TEND                                                         sequence,
                                                             ``ERR_TXN_SUSPENDED``
TBEGIN,     flag set, no transaction                         ``ILLEGAL``,              stays set
TEND                                                         ``ERR_TXN_SUSPENDED``
TABORT      flag set                                         as with the flag clear    stays set
==========  ===============================================  ========================  ==============

A response that answers a TSUSPEND or TRESUME carries ``mode`` =
``TMODE_SUSPENDED`` or ``TMODE_RESUMED``. When an abort is decided in the cycle
that a TSUSPEND or TRESUME is taken, the command is judged against the state
before the abort, its effect on the flag is kept, and the one response is
``ABORT`` (depth 0) with the command's mode, so it answers both. An abort never
absorbs a legal TSUSPEND or TRESUME. An illegal one in such a cycle is logged
and counted, and the ``ABORT`` answers it with ``TMODE_NONE``. An
acknowledgement in the cycle that a command is taken is applied after the
command, so the flag is clear after it in every case.

A few cases follow from these rules and are stated so that nothing is left to
choice:

* An acknowledgement with no abort outstanding, including one in the cycle of
  the abort decision itself, is dropped and leaves the flag alone.
* After a TABORT with no transaction active, an abort waits for its
  acknowledgement, so a TSUSPEND then is answered ``SUSPEND`` at depth 0.
* TBEGIN at depth 15 while suspended, with a transaction active, aborts with
  cause illegal sequence, not nesting overflow.
* TBEGIN or TEND while suspended with a transaction active is counted once in
  ``EV_BAD_TXN`` and once under its abort cause.
* When several errors of the transaction unit arise in one cycle, the error
  log takes the first of: the command's own error, the retire of a noticed
  load, an access with both ``txn`` and ``susp``, a transactional access with
  no transaction, a stray acknowledgement, an uncached transactional access.
  A load's error arises in the cycle of its response, three cycles after it is
  taken, except that of a load with both ``txn`` and ``susp``, which arises in
  the cycle after it is taken. A store's, a command's and an acknowledgement's
  error arises in the cycle in which it is taken.

The core follows three rules. It sends TEND only after every older store has
been taken on the store port. It never forwards a transactional store to a
suspended load, and issues a suspended load that overlaps an older
transactional store only after that store has been taken on the store port,
so that the cache sees the store and replays the load. A core that acts on an
abort at its TRESUME sends the TRESUME before the acknowledgement. A core that
restores its checkpoint at once acknowledges and need never send TRESUME.

While the core is suspended the transaction stays active. Snoops are checked
against R, W and the signature as before and abort at once, and evicting a W
line still aborts with cause capacity. An abort while suspended is reported at
once and rolls the cache back at once. A suspended transaction cannot commit,
because TEND is illegal while suspended. The prefetcher counts a suspended
core as inside the transaction for its throttle.

Suspended accesses
~~~~~~~~~~~~~~~~~~

The cache takes the mode of an access from its own ``txn`` and ``susp`` flags,
never from the command port. A suspended access has ``susp`` set and ``txn``
clear. It is a plain access in every respect, with the rules below on top,
which apply while a transaction is active and not aborting. Plain accesses
before TBEGIN and after TEND have ``susp`` clear and keep the rules of plain
accesses, because an abort squashes them with the checkpoint.

* A suspended load never returns data written by the active transaction. A
  suspended load that hits a W line of its thread, or overlaps a live
  transactional store buffer entry of its thread in any byte, gets ``REPLAY`` with ``RPL_TXN`` and raises no
  abort, because it may be on a wrong path. With ``nonspec`` set, such a load
  also aborts the transaction with cause conflict, and still gets ``REPLAY``
  with ``RPL_TXN``. Issued again, it finds the W line invalid and the entry
  gone, and reads the pre-transaction value.
* A suspended load that waits inside the cache after a MISS and whose replay
  meets a W line or a live transactional store buffer entry of its thread is
  answered ``REPLAY`` with ``RPL_TXN`` and is no longer tracked. The
  transaction aborts (conflict) only when the load is ``nonspec``, as for a
  load from the core (see Waiting loads).
* A suspended load never sets R, so a peer's write to a line that only
  suspended loads read never aborts.
* A suspended store is kept in its store buffer entry with its flag. A drain
  of a suspended store that finds its line W aborts the transaction with cause
  conflict before it writes. The store is then written to the line as it was
  before the transaction, once the cache holds it again. A suspended store
  never waits for a commit, so a fence on ``st_idle_o`` inside the suspended
  region completes. For the same reason a plain store made before the
  TSUSPEND whose drain finds its line W while the core is suspended aborts the
  transaction (conflict) and is then written.
* A suspended store to an R line writes without an abort, because it is this
  core's own store, after the transaction's earlier loads in program order. R
  stays set, so a peer's later write still aborts.
* A suspended uncached access is a plain uncached access.
* A suspended store becomes visible when it is written, ahead of the
  transaction's earlier stores, which become visible at the commit. Plain and
  suspended stores keep their order (TSO) among themselves, and the
  transaction's stores are ordered as one, at the commit.

Transactional loads that the core sends after its TRESUME may arrive before
the TRESUME is taken. They are ordinary transactional loads, and their retire
sets R. A transactional load fully covered by a suspended store's entry is
forwarded by the rule of Load values, and its retire sets R too.

A load or store with both ``txn`` and ``susp`` set is bad input. It is logged
(``ERR_TXN_SUSPENDED``) and counted. The load runs as a suspended plain load
and the store is dropped. An active transaction aborts with cause illegal
sequence. On a load without ``susp``, ``nonspec`` matters only where the load
meets the other thread's write set (see Two threads).

Conflicts
---------

Each snoop is checked once, at its ordering point in the S pipe, against
both threads. The table gives the outcome for each thread whose transaction
is active, with R, W and the signature read as that thread's: R0 or R1, a W
line owned by the thread, and the thread's own signature. A snoop that hits
both threads aborts both in the same cycle, each with the cause of its own
column, before the response leaves.

==========================  ============  ============  ======================  ======================
snoop                       line R        line W        line P or unretired     absent, signature hit
                                                        loads only
==========================  ============  ============  ======================  ======================
SnpShared                   no conflict,  abort,        no conflict             no conflict, answer
                            answer        conflict                              shared
                            shared
SnpInvalid from a peer      abort,        abort,        no conflict, notices    abort, signature hit
                            conflict      conflict
SnpInvalid for an L2        abort,        abort,        no conflict, notices    abort, capacity
eviction                    capacity      capacity
==========================  ============  ============  ======================  ======================

The abort is taken before the response is formed, so the response sees the
state after the abort (W lines invalid). A snoop that hits a line held only
through prefetch or unretired loads never aborts. A SnpShared that hits the R
bit or the signature of a thread with an active transaction is answered
shared, so the L2 grants the peer only S and the peer's later write reaches
this cache as a SnpInvalid.

For a thread in TRACK, the mark check of the read-set extension joins this
table in the same cycle (see L2-assisted read-set extension, Snoop checks).

A retire in the cycle of a snoop's check is ordered first, so the snoop sees
the line's R bit of the retiring load's thread.

The column for prefetch and unretired loads applies to a present line with
R0, R1 and W clear that is held in at least one of two ways:

* through prefetch, when its P bit is set;
* through unretired loads, when a tracked load of either thread has read it
  and has not retired, been squashed or been noticed. A load has read the line when its response is
  HIT, or when its request was accepted before the cycle of the check and its
  response, still to come, will be HIT. A retire or squash in the cycle of the
  check is ordered first. A load accepted in the cycle of the check does not
  hold the line, although it can still read it and then gets a notice.

A noticed load holds no line until it is issued again. A load whose read finds
an uncorrectable error is answered ERROR, but until that answer it holds the
line like any other. ``EV_SNP_SPEC_SAFE`` counts the snoops that fall into this
column (see registers.rst).

The table holds whether or not the core is suspended. Suspended loads never
set R, so a line that only suspended loads read never aborts a snoop. While
such a load is unretired, it holds the line as any unretired load does.

Signature
~~~~~~~~~

Each thread has its own signature of 2,048 bits in four banks of 512. Each
bank has its own H3 hash of the 42-bit line address to 9 bits: bit j of hash k
is the parity of the line address ANDed with column j of matrix k. The four
matrices are in ``tn_sig_pkg``, generated from a fixed seed (signature.rst),
and both signatures use them. A read-set line that leaves the cache is
inserted into the signature of each thread whose R bit it had, unless it is
marked at the L2 (see L2-assisted read-set extension, Marked victims). An
invalidating snoop that finds the line absent looks up both signatures. Every
install looks up the signature of each thread whose transaction is active,
and a hit sets that thread's R bit and clears P, because a read-set line is
coming back. An install that hits both sets both R bits. An install also
sets R from the marks of its answer (see L2-assisted read-set extension,
Installs). A thread's signature is cleared at every commit and abort of that
thread.

With n distinct lines inserted, a line that was never inserted hits with
probability (1 - (1 - 1/512)^n)^4. A signature hit on a line that was never in
the read set is a false positive. It aborts a transaction that had no real
conflict, and the reference model accepts it only where the signature, computed
from the same matrices, hits.

Two threads
-----------

Each line carries R0, R1 and W, and a W line also records the thread that
owns it. Both threads can hold a line in their read sets at once. A line has
at most one W owner, and a line in the write set of one thread is in neither
set of the other thread, except in the cycle in which an access of the other
thread aborts the owner.

Commit and abort act on the deciding thread's bits only:

* A commit of thread t turns the W lines of t into M, clears R of t and the
  W of those lines, and clears the signature of t.
* An abort of t invalidates the W lines of t (with notices, see Notices at an
  abort), clears R of t and the signature of t, drops the transactional
  entries of t from the store merge buffer, and cancels a transactional drain
  of t that has not yet written.

In the cycle after a decision of t, every check reads the state with the
pending change of t applied, and with the state of the other thread as it
stands. Below, B is the thread that makes an access and A is the other one.

Isolation between the threads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An access of B is checked against A's sets where it becomes visible to A, as
a peer's access would be. A cached load is checked at its tag lookup, in the
cycle after it is accepted, and again at a replay from the load tracking
table. A store becomes visible to A when it is written into the cache, so it
is checked at its drain, at the drain's check in the S pipe (see Notices from
the other thread's drains for when that is). Uncached loads read no line
state and are not checked.

=========================  ============================  ===========================  ===========================
access of B                line W, owned by A            line R of A, not W           line in no set of A
=========================  ============================  ===========================  ===========================
load without ``nonspec``   ``REPLAY`` with ``RPL_TXN``,  no conflict; a               no conflict
(plain, transactional or   no abort                      transactional load of B
suspended)                                               sets R of B at its retire
load with ``nonspec``      ``REPLAY`` with ``RPL_TXN``;  no conflict                  no conflict
                           A aborts (conflict)
drain (plain,              A aborts (conflict); the      A aborts (conflict); the     no abort; the store writes
transactional or           drain answers RETRY and,      store writes and A's loads   and A's loads of the line
suspended)                 sent again, finds the line    of the line get notices      get notices
                           invalid and asks for
                           ownership
=========================  ============================  ===========================  ===========================

* ``RPL_TXN`` from this check ranks as in Loads. A load of B that its own
  thread's buffered store covers fully is replayed all the same when the line
  is W of A, and it is not forwarded.
* The core sets ``nonspec`` only on a thread's oldest unretired instruction,
  and a prefetch never aborts, so a wrong-path load of one thread never aborts
  the other.
* A line W of B, or a drain of B on a line W of B, follows the single-thread
  rules of Stores and Suspended accesses. Only W owned by A takes the first
  column.
* A drain of B on a line with R of both threads aborts A and leaves R of B
  set. A transactional drain of B then sets W for B. R of A is clear by then,
  because the abort pulse comes in the cycle after the check and the write
  comes three cycles later.
* The abort of A and the notices belong to the drain pass that writes. A
  drain that fails its check for a reason of its own (not owned, a parity
  error, a clean-before-write without a free writeback entry) raises nothing
  against A, and the pass that writes is checked again. A drain dropped by
  B's abort after its check has still given its abort and its notices.
* A's transaction need not be active for the notices. They keep the store
  order of B as A sees it, with or without transactions.

Loads see only the buffered stores of their own thread. Forwarding, the
partial-overlap replay (``RPL_SMB``) and the suspended check compare the
thread, and the buffered stores of the other thread are invisible until they
drain, as a peer's are. Two threads' stores to the same bytes take effect in
the order in which their entries were created, which is also the drain order.
A store that merged into an older entry of its thread takes that entry's
place.

Notices from the other thread's drains
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A drain of B that writes is a loss of its line for A at the drain's check, as
a snoop invalidation is. The check comes after the store was taken on the
store port and before ``st_idle_o[B]`` rises with the store drained. The
write follows four cycles after the check.

* A load of A of the line that was accepted before the check and has been or
  will be answered HIT gets a notice, unless it retires or is squashed before
  or in the cycle of the check, or has already been noticed and not issued
  again. The notice is in ``ntc_mask_o`` in the cycle after the check, or in
  the cycle after the load's response if that is later.
* A load of A of the line accepted in the cycle of the check or in the four
  cycles after it, and answered HIT, gets a notice in the cycle after its
  response. It returns the bytes from before or after the store (order free).
  A replay from the load tracking table counts as accepted in the cycle in
  which it enters the load pipe. This holds for B's plain and suspended
  drains, whose data is current once written.
* A transactional drain of B writes data that A must never read. A load of A
  of the line whose tag lookup comes in the cycle of the check or in the five
  cycles after it is answered ``REPLAY`` with ``RPL_TXN``, with or without
  ``nonspec``, and gets no notice from this drain. The window raises no
  abort of its own. A ``nonspec`` load whose lookup already finds the line W
  of B, because an earlier store of B's transaction wrote it or because the
  lookup comes in the cycle after the write, aborts B as the first column of
  the table above says. A load accepted before the check whose lookup came
  earlier reads the bytes from before the store, and gets its notice as the
  first point says.
* A load of A accepted later returns the stored bytes and gets no notice from
  this drain.
* A retire or squash of A in the cycle of the check is ordered first. A
  retired transactional load then sets R of A, and the check sees it (middle
  column of the table above). A retire of a noticed load in a later cycle is
  the retire of a noticed load, which aborts A with cause conflict when the
  load is transactional.
* The loads of B get no notice from B's own drains.

Drain waits with two threads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The buffer drains the entries of both threads in one age order, so an entry
that waits also holds back the younger entries of the other thread. Each wait
ends without any command, store, commit or acknowledgement of the other
thread:

==========================================  ==================================================
wait of an entry of B                       ended by
==========================================  ==================================================
ownership of its line                       the L2's answer and the install
line with a writeback entry or an           the L2's acknowledgement
unacknowledged victim notice
clean-before-write without a free           a write acknowledgement, or the install that
writeback entry, or while the M pipe        holds the token
holds the allocation token
uncached store at the head                  its write acknowledgement
plain drain on a W line of B, no            B's commit. Such a store follows B's TEND in
transactional entry of B behind, B not      program order, so the TEND has been sent and
suspended                                   waits only for B's older transactional stores,
                                            which have drained
drain on a W line of A                      A's abort, decided at the drain's check
drains behind a failed drain                the failed drain's answer
same-set wait in the S pipe                 the older operation on the set, as in the
                                            single-thread design
==========================================  ==================================================

A transactional entry of B that an abort of B leaves dead is freed without
draining. Entries of A behind any of these waits drain once it ends.

Waiting loads
~~~~~~~~~~~~~

A load that waits after a MISS is replayed inside the cache once its line is
installed, and the replay is checked like a load from the core. A replay that
meets a W line owned by the other thread, or, for a suspended load, a W line
or a live transactional store buffer entry of its own thread, is answered
``REPLAY`` with ``RPL_TXN`` on the load's port, and the load is no longer
tracked. When the load was sent with ``nonspec``, the owner of the data also
aborts (conflict). The core issues the load again. A load whose fill is
declined (see Victims with two threads) is answered the same way, with no
abort.

After a MISS, a load therefore gets exactly one more answer: HIT (on
``ld_rsp_o`` or on the correction lane), ERROR, or ``REPLAY`` with
``RPL_TXN``. A squash while it waits removes that answer. This replaces the
single-thread rule of earlier releases, in which a waiting suspended load that
met its transaction's data aborted the transaction whatever ``nonspec`` said
and then returned a HIT.

Stale requests
~~~~~~~~~~~~~~

tn_txn keeps an epoch bit for each thread, which toggles at every outermost
TBEGIN of that thread that is answered ``BEGIN``. At the ports, a thread's
epoch changes in the cycle in which its transaction port gives a ``BEGIN``
response at depth 1. The thread is active from that cycle up to the cycle
before its next ``COMMIT`` or ``ABORT`` response.

The abort requests of a load reach tn_txn two cycles after the line state that
raised them was read. The load pipe reads the state in the cycle after it
accepts the load and raises the request in the cycle of the load's response on
``ld_rsp_o``. A replay from the load tracking table raises its request in the
cycle of its answer on ``ld_rsp_o`` in the same way. The requests are:

* a ``nonspec`` load of B, or its replay, that met a W line of A (aimed at A);
* a ``nonspec`` suspended load, or its replay, that met its own thread's data;
* a transactional load that read poison or an uncorrectable word (aimed at
  its own thread);
* any load that read an uncorrectable word of a line in the read or write set
  of a thread (aimed at each such thread, see Uncorrectable errors).

A load raises at most one request against each thread. It raises two when it
is a ``nonspec`` suspended load that met both its own thread's data and a W
line of the other thread, or when it read an uncorrectable word of a line in
the sets of both threads. Each request is then judged and counted on its
own. A request carries the target thread's epoch of two cycles before the
response. tn_txn drops the request when the target thread is not active
in the response cycle, or when the epoch has changed since. The epoch has
changed exactly when the target's port gave a ``BEGIN`` response at depth 1 in
the response cycle or in the cycle before it. So a conflict aimed at a
transaction that has ended never aborts the thread's next transaction. A
request that arrives in the cycle of its target's commit decision, with the
current epoch, wins over the commit.

A stale request is a dropped request of one of these two kinds:

* a request aimed at the other thread, dropped for either reason;
* a request aimed at the load's own thread while that thread is active, and
  dropped because the epoch has changed.

A request of the load's own thread that finds the thread not active is dropped
without a count, because the load ran in a transaction that had already ended
when the load was answered.

``EV_STALE_CONFLICT`` counts one for every stale request, so a cycle can add
up to four: one for each load port and target thread. Two stale requests in
one cycle add two, whether they come from the two ports or from one load aimed
at both threads. The kind of request does not matter, and a load counts at
most once for each thread it aims at.

The capacity request of a victim choice is the only other request that can be
stale. One that finds its owner not active counts once, however many cycles
the fill waits on it. The tag unit raises it only while the owner is active,
so it is never counted in this design.

All other abort requests are raised in the cycle in which their state is read
and carry no epoch: the snoop check, the drain check, the lost tag, the retire
of a noticed load, the uncached transactional access, the access with both
``txn`` and ``susp``, and commands. They are never stale and never counted.
The snoop check, the drain check and the lost tag are raised only while their
target is active. The abort of an uncorrectable error found by the S or M pipe
uses R and W bits that every commit and abort of their thread clears while the
operation is in flight, so it never reaches a finished transaction either. The
same holds for the request of a load that read an uncorrectable word of a line
in a read or write set, which is also raised only while its target is active,
so it is never stale.

Victims with two threads
~~~~~~~~~~~~~~~~~~~~~~~~

A fill belongs to the thread of the request that allocated its MSHR: a load,
a store's ownership probe or a prefetch (the thread whose load trained it). A
prefetch promoted by a demand load belongs to the promoting load's thread
from then on. The victim order is given in Fills, victims and writebacks.
Evicting a W line aborts its owner with cause capacity, and the victim is
chosen again after the abort.

A demand fill of B takes a W way of A only when it carries a store's
ownership, or when a load waiting on it was sent with ``nonspec``, as seen at
the victim choice. Otherwise, when the choice would come to a W way of A, the
fill is declined. It is acknowledged with ``installed`` clear, as a declined
prefetch is, with ``keep_sharer`` set when the line hits either signature.
Every load waiting on it at that point is answered ``REPLAY`` with
``RPL_TXN``. Issued again as ``nonspec``, the load misses again, and its fill
may evict the W way. A load that joins the fill after its victim choice
misses again when it is replayed, as for a declined prefetch. A prefetch fill
never takes an R or W way of either thread.

An eviction of a W line of A for a fill of B is counted as an abort of A
raised by the other thread (registers.rst, Event counters).

Meetings of the two threads
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Where requests of the two threads, or a request of one thread and an event
aimed at both, meet in one cycle, the outcome is as below. Several writes to
one line's state in one cycle keep the order of Meeting on one line or
resource, and the commit and abort of each thread act on its own bits. A
"check" is the drain's or the snoop's check in the S pipe, and a load "in
C1" is one accepted in the cycle before.

=================================================  ============================================================
requests in one cycle                              outcome
=================================================  ============================================================
commit decision of A and an abort request for A    the abort wins and the TEND of A gets ``ABORT`` with the
from any source (snoop, drain check of B,          first cause in priority order
``nonspec`` load of B of the current epoch,
capacity for a fill of either thread,
uncorrectable error, lost tag, A's own loads,
retires and drains)
commit decisions of A and B                        both commit; each port answers ``COMMIT`` in the next cycle
commit decision of A, abort decision of B          independent: A commits and B aborts
abort decisions of A and B                         both abort, each with the first of its own causes; a line
                                                   with both R bits loses both
one event aimed at both threads (a snoop that      both abort in that cycle, each with its own cause
hits both, an uncorrectable error or a lost tag
on a line in the sets of both)
commit or abort decision of A and a retire of A    the retire first: it sets R of A, which the pulse then
                                                   clears; a noticed transactional retire is an abort request
                                                   and wins over the commit
commit or abort decision of A and a retire of B    independent: the retire sets R of B if B's transaction is
                                                   active
retires of A and B of one line                     both R bits are set
drain check of B and A's commit decision, line W   A aborts (conflict) and its TEND gets ``ABORT``; the drain
or R of A                                          answers RETRY (W) or writes (R)
drain check of B and A's commit decision, line in  A commits; the drain writes and A's loads of the line get
no set of A                                        notices
drain check of B in the cycle after A's commit     W of A reads as M and R of A as clear: the drain writes,
decision                                           with no abort, and A's loads of the line get notices
drain check of B and an abort decision of A from   the check sees A's sets as before the abort: on a W line
another source                                     the drain answers RETRY and its conflict joins A's causes
                                                   (one abort, first cause reported); on an R line it writes
drain check of B in the cycle after A's abort      W of A reads as invalid: the drain answers NOT_OWNED and
decision                                           asks for ownership; R of A reads as clear: the drain
                                                   writes, no abort
transactional drain check of B and B's abort       the check against A stands (abort of A, notices); the
decision                                           drain is then dropped and writes nothing
transactional drain of B checked in the cycle      dropped at the check; nothing is raised against A and no
after B's abort decision                           notices are given
drain check of B and B's commit decision           no transactional drain of B can be in the S pipe; a plain
                                                   one follows the single-thread rules
drain check of B and a retire of A, same line      the retire first: the load gets no notice and sets R of A
                                                   if transactional with A's transaction active; the check
                                                   then aborts A (conflict), and the store writes
drain check of B and a squash of A's LQ id         the squash first: no notice
drain check of B and a retire of B                 independent; R of B raises nothing against B's drain
drain check of B and a load of A in C1 on the      the load gets a notice if answered HIT (see Notices from
line                                               the other thread's drains)
drain checks of A and B, or a drain check and a    never in one cycle: the S pipe checks one operation a
snoop check                                        cycle, and the older one on a set goes first
drains of A and B on one line                      in entry order; the second is checked after the first has
                                                   written, so it sees a W set by the first
load of A in C1 on a W line of B, and B's commit   the load sees W of B: ``REPLAY`` with ``RPL_TXN``; its
or abort decision                                  ``nonspec`` request arrives after the decision and is
                                                   dropped (counted); issued again, it reads the committed
                                                   data or misses
load of A in C1 in the cycle after B's commit or   W of B reads as M (HIT with the committed data) or as
abort decision                                     invalid (a miss)
``nonspec`` request of A's load and B's commit     current epoch: B aborts (conflict) and its TEND gets
decision in the cycle the request arrives          ``ABORT``
``nonspec`` request of A's load after B's commit   older epoch: dropped, counted in ``EV_STALE_CONFLICT``
and B's next outermost TBEGIN
loads of A and B in C1 on one line                 each is checked on its own; one load's abort request does
                                                   not change the other load's answer
load of A in C1 and a retire of A or B             independent
snoop check and commit or abort decisions of A     each thread is checked as in Conflicts; a conflict of a
or B                                               thread wins over its own commit decision; a snoop checked
                                                   in the cycle after a decision sees that thread's pulse
                                                   applied
snoop check and a retire of A or B, same line      the retire first: the snoop sees the R bit of the retiring
                                                   load's thread
snoop check and a load of A or B in C1             as for one thread (Meeting on one line or resource)
install and A's commit or abort decision           an install sets R of A on a hit of A's signature only
                                                   while A's transaction is active, so an install in the
                                                   cycle after the decision sets none; an install in the
                                                   decision cycle sets it and A's pulse clears it
install whose signature lookups hit for both       both R bits are set and P is cleared
threads
signature lookup of an install in one              the install still sets R of A when A's new transaction is
transaction of A, install after A has ended it     active at the install, so the line is in the new read set
and begun the next                                 (a possible extra conflict, never a missed one)
victim choice of a fill that comes to a W way of   the capacity request wins and A aborts, as any abort
A, and A's commit decision                         request does; a victim choice in the cycle after the
                                                   decision reads W of A as M and takes the way as a plain
                                                   one
victim choice of a fill of B that comes to a W     A aborts (capacity) if the fill carries a store's
way of A                                           ownership or a ``nonspec`` load; otherwise the fill is
                                                   declined (Victims with two threads)
eviction and a retire of A of a load of the        the retire of a noticed load, as for one thread
victim line in the cycle of the eviction
install and a drain of B on one set                never at the same time (set interlock)
R victim with R of both threads, only one in       not marked: no notice, and the line goes into both
TRACK                                              signatures (RX-2)
R victim with R of both threads, both in TRACK     one notice or WriteBack, marked with both threads
clear of B in flight and a pulse of A with         A goes to CLEAR_WAIT, and the acknowledgement of B's
marked entries unacknowledged                      clear moves only B; A's clear follows once its entries
                                                   are acknowledged (RX-3)
A and B ready for a clear in one cycle             one ReadSetClear carries both, and its acknowledgement
                                                   moves both
store of B to a line that A read and evicted       B's ownership answer carries A's mark and installs R of
with a mark                                        A, so B's drain aborts A (conflict)
snoop with mark hits of both threads               both abort in one cycle, each with its own cause
answer with marks of A in TRACK and of B in IDLE   B's mark is bad and removed; A's is applied when the
                                                   slot's bit of A is set
commands of A and B                                both taken; each answered on its own port
acknowledgement of A and a command of B            independent
store of B while an entry of A is youngest         B merges into its own youngest entry if it can, or takes
                                                   a new entry; it never merges into an entry of A
=================================================  ============================================================

L2 link protocol
----------------

The L2 is inclusive and is the serialization point of every line. It keeps, per
line, the list of L1s that hold it.

Messages
~~~~~~~~

REQ, from this L1:

===================  ====================  =====================================
opcode               address               answered by
===================  ====================  =====================================
ReadShared           line                  two RDAT beats, state S or E
ReadUnique           line                  two RDAT beats, state E or M
Upgrade              line                  RSP grant, or two RDAT beats of state
                                           M if the S copy was lost to a snoop
                                           ordered first
ReadUncached         8-byte word           one RDAT beat (beat = addr[5])
WriteUncached        8-byte word, ``be``   RSP write acknowledgement
WriteBack            line, keep-sharer     RSP write acknowledgement
WriteClean           line                  RSP write acknowledgement
ReadSetClear         none, thread mask     ``RSP_CLEAR_ACK`` (see L2-assisted
                                           read-set extension)
===================  ====================  =====================================

Ids 0 to 23 are used by reads, Upgrades and uncached accesses, and ids 24 to
31 by WriteBack and WriteClean. A ReadSetClear is sent with id 0 and
holds no id. An id is not reused before its answer has arrived. WriteUncached is followed by one WDAT beat with the same id, and
WriteBack and WriteClean by two. WDAT beats of one message may be separated by
other beats.

SRSP, from this L1:

* a snoop response: snoop id, ``shared`` (this L1 keeps an S copy, or asks to
  stay listed), and ``data`` (two WDAT beats with ``snoop`` set follow);
* a fill acknowledgement: the line filled, ``installed`` (clear for a declined
  prefetch or a lost Upgrade), ``keep_sharer``, and a victim notice
  (``victim_valid``, ``victim``, ``notice_id``) when the install evicted a
  clean line that was not in the read set and had no Upgrade in flight, or a
  marked clean line with ``victim_marks`` (see L2-assisted read-set
  extension).

SNP, from the L2: SnpShared (a peer reads) or SnpInvalid, with ``evict`` set
when the L2 evicts the line itself, a snoop id and this L1's marks of the
line.

RSP, from the L2: ``RSP_GRANT`` (id of an Upgrade), ``RSP_WRITE_ACK`` (id of a
write), ``RSP_NOTICE_ACK`` (id is the notice id), ``RSP_CLEAR_ACK`` (the
acknowledgement of a ReadSetClear, valid only while one is in flight).

RDAT, from the L2: id, beat, granted state, poison, 32 bytes and this L1's
marks of the line. Beats of different ids may interleave.

Credits
~~~~~~~

Every sender starts with no credits after reset. The receiver grants credits
as pulses, at most one per cycle per channel:

=========  ================================  ======================================
channel    credits granted after reset       returned when
=========  ================================  ======================================
REQ        by the L2, up to 16               the L2 has taken a message
WDAT       by the L2, up to 16               the L2 has taken a beat
SRSP       by the L2, up to 16               the L2 has taken a message
SNP        by this L1, 4                     a snoop has entered the S pipe
RSP        by this L1, 4                     a message has been passed on
RDAT       by this L1, 8                     a fill buffer slot frees; one credit
                                             covers one whole response
=========  ================================  ======================================

A snoop waits in this L1 while its set is busy. A fill of the same set that has
waited to be installed, or a tag repair of the set that has waited seven
cycles, can also hold it. Together they hold a snoop for at most seven cycles
in a row, and ten more for each tag repair in that time. A repair alone holds
it for at most ten cycles, and a repair together with a fill of the same set
for at most 17. After the hold the snoop waits while the repair or fill ahead of it
passes through the tag pipe, six cycles for a repair and up to nine for a fill.
Snoops are taken in order, so the snoops behind a held one wait with it, and
their SNP credits come back as late. A fill or repair holds snoops only while it
waits on the L1's own pipes, never while it waits for a writeback or notice
entry or any other answer of the L2, so a held snoop never waits on the L2.

Rules the L2 follows
~~~~~~~~~~~~~~~~~~~~

* The L2 sends no snoop for a line to this L1 between its answer to this L1's
  read or Upgrade of the line and the fill acknowledgement for it.
* A snoop that finds this L1's own request for the line in flight is ordered
  before that request. This L1 answers from the line's present state. An
  Upgrade whose S copy was invalidated this way is answered with data.
* The L2 takes a WriteBack or WriteClean only from the line's owner. A write
  that arrives after the L2 has taken the line by snoop is dropped and still
  acknowledged.
* The L2 takes the data of a snoop response only from the line's owner. Data
  from an L1 listed as sharer can be old data from a writeback entry, and it
  is dropped.
* RSP, RDAT and SRSP are always sunk. A snoop never waits for a REQ credit or
  for a fill.
* A victim notice removes this L1 from the line's list, and the L2 answers
  every notice with ``RSP_NOTICE_ACK``. Until the acknowledgement this L1 sends
  no request for that line.
* A fill acknowledgement with ``keep_sharer`` set keeps this L1 listed even
  when ``installed`` is clear. One with both clear removes it.
* A WriteBack with ``keep_sharer`` set leaves this L1 listed as a sharer (the
  line was in the read set).
* For a line with marks of this L1, the rules of L2-assisted read-set
  extension, Rules the L2 follows with marks, come first.

Snoop responses
~~~~~~~~~~~~~~~

A snoop is answered from the line's state after the conflict check:

==========  ===============  =========================  =============
line state  SnpShared        SnpInvalid                 data
==========  ===============  =========================  =============
M           becomes S        becomes I                  yes
E           becomes S        becomes I                  no
S           stays S          becomes I                  no
absent      invalid          invalid                    from a WriteBack or
                                                        WriteClean entry if one
                                                        holds the line
==========  ===============  =========================  =============

Data comes from the cache when the line is present with W clear, because the
cache copy is the newest. It comes from the writeback buffer only when the line
is absent or has just been invalidated by the snoop's own abort. A response
says ``shared`` when the line stays present, and when the conflict check asks to
stay listed (see Conflicts), which includes a SnpShared with a mark hit (see
L2-assisted read-set extension, Snoop checks).

Fills, victims and writebacks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A fill is installed once both beats have arrived. The fill acknowledgement is
sent after every load that waited for the line has read it or has been
answered. The victim of an install is chosen in this order: an invalid way; a
way with R0, R1 and W clear by pseudo-LRU, prefetched lines first; a read-set
way of either thread (its line goes into the signature of each thread whose R
bit it has, unless it is marked); a write-set way (after a capacity abort of its owner), the fill's
own thread's before the other thread's. A prefetch never evicts a read-set or
write-set line and is declined instead. A demand fill is declined in one more
case (see Victims with two threads).

An install never evicts a line whose own fill acknowledgement has not been
sent yet. It waits until that acknowledgement has left, and then chooses its
victim again. The loads that wait for a line therefore find it when they are
replayed, and the L2 never receives the victim notice of a line before the
line's own fill acknowledgement.

A line can still be lost before its waiting loads have read it, when the abort
of a transaction that wrote it invalidates it (see Notices at an abort) or its
tag cannot be repaired. Such a load does not hold the fill acknowledgement
back. It misses again once the acknowledgement has left, so its line is
requested from the L2 again, and it is answered from that fill. The same holds
for a load that waited on a fill that was not installed, such as a declined
prefetch that a load of the other thread waited on.

======================  ========================================================
victim                  what the L2 is told
======================  ========================================================
clean, not R            victim notice in the fill acknowledgement, unless an
                        Upgrade of the line is in flight (then nothing)
clean, R                nothing, so this L1 stays listed
dirty, not R            WriteBack
dirty, R                WriteBack with keep-sharer
W                       never evicted without a capacity abort first
======================  ========================================================

In this table R means R0 or R1. An R victim whose threads are all in TRACK
is marked instead, and the L2 is told as given in L2-assisted read-set
extension, Marked victims.

A transactional store to a line in M with W clear sends the line as a
WriteClean in the same operation as the store's write, which puts the line into
the write set. An abort before the write cancels both, so no WriteClean is sent
and the line stays M with its data. A line is not evicted while it has a
WriteBack or WriteClean outstanding, so no notice is sent for a line whose
WriteClean is outstanding. A miss to a line with a writeback entry or an unacknowledged notice is replayed
until the acknowledgement.

A clean victim whose line has an Upgrade in flight is evicted without a notice,
and this L1 stays listed until the grant settles it. A dataless Upgrade grant
that finds the S copy gone (evicted, or invalidated by a snoop ordered first)
is answered by a fill acknowledgement with ``installed`` clear and
``keep_sharer`` set, and the same id is sent again as ReadUnique. An Upgrade
answered with data is installed. Loads that miss on a line with an Upgrade in
flight wait on it. When the dataless grant installed the line and the line was
lost again before the fill acknowledgement left, and loads wait on the
Upgrade, the same id is sent again as ReadShared after that acknowledgement.

A demand load that misses on a prefetch in flight promotes it, up to the
install's victim choice. A promoted fill is installed like a demand fill of
the promoting load's thread: it may evict a read-set line, and after a
capacity abort a write-set line, and it is declined only as a demand fill is
(see Victims with two threads).
Once the fill's install has been requested, only a load of the thread the
install was requested for can still promote it. A load of the other thread
waits on it as on a prefetch, and misses again if the prefetch is declined.

Poison
~~~~~~

A poisoned RDAT beat installs a poisoned line. A load of it returns ERROR
(``LDERR_POISON``), and a transactional load aborts its own thread's
transaction with cause poison. A
poisoned or uncorrectable line that is written back or sent with a snoop
response carries the poison bit on its WDAT beats.

L2-assisted read-set extension
------------------------------

Without the extension, a read-set line that leaves the cache goes into the
signature of each thread whose R bit it had, and a SnpInvalid of an absent
line aborts on a signature hit. A read set a few times the size of the cache
fills the signature, and most such snoops then abort. With the extension, this
L1 tells the L2 which of its threads read a line that it evicts, and the L2
returns that on every snoop and read answer for the line. A conflict on an
absent line is then exact, and the signature holds only the lines that could
not be handed to the L2.

What the L2 keeps is a mark: a ``thread_mask_t`` per line for this L1, with
bit t for thread t. The L2 treats it as two opaque bits and never sees a
thread. ``CTRL.RS_EXT`` turns the extension on for the transactions that
begin after it is set. While it has been clear since reset, no thread leaves
IDLE, every mark that this L1 sends is zero, and the block behaves exactly as
without the extension. An L2 that follows the rules below then sends no mark
either, and a mark that it did send would be bad input. The rules of the
other sections hold unless this part, or a note in them that points here,
says otherwise.

Message fields
~~~~~~~~~~~~~~

Each mark field is a ``thread_mask_t`` (``NumThreads`` = 2 bits, bit t for
thread t), declared last in its struct of ``tn_pkg``.

=======  ================  ====  ======================================================
channel  field             bits  meaning
=======  ================  ====  ======================================================
REQ      ``op``            3     ``REQ_READ_SET_CLEAR`` = 7, the ReadSetClear
REQ      ``marks``         2     WriteBack: the victim's marks. ReadSetClear: the
                                 threads whose marks are removed, never 0. Every other
                                 opcode: 0
SRSP     ``victim_marks``  2     fill acknowledgement with ``victim_valid`` set: the
                                 marks of the victim notice, 0 for a notice without
                                 marks. Every other message: 0
SNP      ``marks``         2     this L1's marks of the line at the L2 when the snoop
                                 was sent
RSP      ``op``            2     ``RSP_CLEAR_ACK`` = 3, which acknowledges a
                                 ReadSetClear (the code was ``RSP_RESERVED``)
RDAT     ``marks``         2     this L1's marks of the line when the answer was
                                 formed, equal on both beats
=======  ================  ====  ======================================================

A ReadSetClear carries id 0, address 0, byte mask 0 and keep-sharer 0. It
takes one REQ credit, is followed by no WDAT beat, and is answered by one
``RSP_CLEAR_ACK``, whose id this L1 ignores. A WriteBack with marks still has
keep-sharer set. The marks of RDAT count on the answers of ReadShared,
ReadUnique and Upgrade. On a ReadUncached answer the L2 sends 0, and this L1
neither checks nor uses the field.

Tracking states
~~~~~~~~~~~~~~~

tn_conflict keeps a tracking state for each thread. A thread in TRACK has its
read-set victims marked at the L2. A thread that made marks removes them with
a ReadSetClear after its transaction ends, and tracks again only after the
L2 has acknowledged it, so that the marks of one transaction never abort the
next.

==========  ====  ==============================================================
state       code  meaning
==========  ====  ==============================================================
IDLE        0     the L2 holds no mark of the thread
TRACK       1     the thread's transaction is active and its read-set victims
                  are marked
CLEAR_WAIT  2     marks of the thread may remain at the L2, and no clear has been
                  sent for them yet
CLEAR_SENT  3     a ReadSetClear that carries the thread is in flight
==========  ====  ==============================================================

The code is what ``TXN_STATUS.RS_STATE`` and ``TXN_STATUS1.RS_STATE`` show
(registers.rst). Beside the state, each thread keeps two bits:

* ``rs_txn``: ``CTRL.RS_EXT`` as it was in the cycle in which the thread's
  last outermost TBEGIN that was answered ``BEGIN`` was taken.
* ``marked``: set when a notice or WriteBack entry is allocated with the
  thread's mark, and cleared when the thread enters TRACK.

A notice or WriteBack entry allocated with the mark of thread t holds t until
it is freed by its acknowledgement, whatever pulses come in the meantime.

==========  ==========================================================  ==========
from        event                                                       to
==========  ==========================================================  ==========
IDLE        an outermost TBEGIN, taken while ``CTRL.RS_EXT`` is set,    TRACK
            is answered ``BEGIN``
TRACK       commit or abort pulse of the thread, ``marked`` set         CLEAR_WAIT
TRACK       commit or abort pulse of the thread, ``marked`` clear       IDLE
CLEAR_WAIT  a ReadSetClear that carries the thread is sent              CLEAR_SENT
CLEAR_SENT  ``RSP_CLEAR_ACK`` is taken while the thread's transaction   TRACK
            is active and ``rs_txn`` is set
CLEAR_SENT  ``RSP_CLEAR_ACK`` is taken otherwise                        IDLE
any         reset                                                       IDLE
==========  ==========================================================  ==========

Nothing else changes the state:

* An outermost TBEGIN in IDLE with ``CTRL.RS_EXT`` clear, or in CLEAR_WAIT or
  CLEAR_SENT, only records ``rs_txn``. A transaction that begins while its
  thread is in CLEAR_WAIT or CLEAR_SENT is not tracked until the
  acknowledgement, and its read-set victims go into its signature meanwhile.
  A transaction never waits for the L2 to begin.
* ``CTRL.RS_EXT`` is read only at the outermost TBEGIN. Writing it during a
  transaction changes nothing for that transaction.
* A thread in TRACK always has an active transaction, suspended or not,
  because the pulse that ends the transaction also ends TRACK.

Every reader sees the state with the pending commit and abort pulses applied,
as it sees the line state. A thread therefore leaves TRACK in the cycle after
the decision, which is the cycle of its ``COMMIT`` or ``ABORT`` response. The
other events change the state at the end of the cycle in which they are
taken, so a reader in that cycle still sees the state before them:

* A TBEGIN taken in cycle b gives TRACK from b + 1, the cycle of its
  ``BEGIN`` response.
* A ReadSetClear appears on ``req_o`` in the cycle after it is taken, and its
  threads are in CLEAR_SENT from that cycle.
* An ``RSP_CLEAR_ACK`` on ``rsp_i`` in cycle a is taken in a + 1, and its
  threads are in their new state from a + 2. Taken in the cycle of an
  outermost TBEGIN of the thread, it sees that TBEGIN. Taken in the cycle of
  the thread's commit or abort decision or of its pulse, it leaves the thread
  in IDLE.

The clear
~~~~~~~~~

A thread is ready for a clear when it is in CLEAR_WAIT and no live entry
holds it. Only one ReadSetClear is in flight at a time. While none is, and a
thread is ready, tn_conflict asks for one, and it carries every thread that
is ready in the cycle in which REQ takes it. REQ sends it ahead of every other
request of this L1, as soon as it has a credit. The clear keeps its thread
mask until its acknowledgement, and the acknowledgement moves only the
threads in that mask. A thread that becomes ready while a clear is in flight
waits for the next one (RX-3).

Readiness is judged on the registered state. A thread becomes ready in the
later of two cycles: the cycle after the ``COMMIT`` or ``ABORT`` response that
ended its TRACK (whatever transactions of the thread began and ended in
CLEAR_WAIT since), and
the cycle after the acknowledgement that frees its last holding entry is
taken (a + 2 for an acknowledgement on ``rsp_i`` in cycle a). A clear in
flight whose ``RSP_CLEAR_ACK`` is on ``rsp_i`` in cycle a lets the next one be
taken from a + 2. With a REQ credit free, REQ takes the ReadSetClear in the
first cycle in which a thread is ready and no clear is in flight, and it is on
``req_o`` in the next cycle.

Marked victims
~~~~~~~~~~~~~~

The victim of an install is marked when, at its eviction point, it has an R
bit set and every thread whose R bit it has is in TRACK. Its marks are those R
bits. Both are read from the effective state.

=================================  =====================================================
victim                             what the L2 is told
=================================  =====================================================
clean, marked                      a victim notice with ``victim_marks`` in the fill
                                   acknowledgement, and a notice entry holds the line
dirty, marked                      a WriteBack with keep-sharer and ``marks``
clean, marked, with an Upgrade of  nothing, so this L1 stays listed
its line in flight
clean, R, not marked               nothing, so this L1 stays listed
dirty, R, not marked               a WriteBack with keep-sharer and no marks
=================================  =====================================================

A victim that is R and not marked, or that has an Upgrade in flight, goes
into the signature of every thread whose R bit it has, whether that thread
tracks or not. A line read by two threads of which only one tracks would
otherwise be listed at the L2 only through the mark of the tracking thread,
and that thread's clear would unlist it while the other thread still relies
on its signature (RX-2). A marked victim goes into no signature.

A marked clean victim needs a free notice entry at its eviction point, as a
clean victim that is not R does. While all eight are taken, the install goes
back to M0 and chooses its victim again on each pass, until an
acknowledgement frees one. It never falls back to the signature for want of
an entry. A marked dirty victim needs a writeback entry, as any dirty victim
does.

A commit or abort pulse of a thread between the eviction point and the
allocation of the entry removes that thread from the marks, as it clears the
thread's R bit. A victim left with no mark is handled as a victim that is not
R. Once the entry is allocated, its notice or WriteBack carries the marks that
it was allocated with, even when a pulse comes before the message leaves. The
L2 then holds a mark of a thread that is already in CLEAR_WAIT, and the
thread's clear removes it.

Snoop checks
~~~~~~~~~~~~

When S0 takes a snoop into the S pipe, the live notice and WriteBack entries
of its line are searched, and the OR of their marks is carried into S1 with
the snoop. WriteClean entries carry no marks. In S1, a thread t has a mark
hit when t is in TRACK and either the snoop's marks or the entries' marks
have bit t. A mark hit counts whether or not the line is present.

==========================  ============================================
snoop                       thread with a mark hit
==========================  ============================================
SnpShared                   no conflict, answered shared
SnpInvalid from a peer      aborts, cause conflict
SnpInvalid for an L2        aborts, cause capacity
eviction
==========================  ============================================

The mark check joins the check of Conflicts in the same S1 cycle, so the
same-cycle rules of Conflicts hold for it. A retire in that cycle is ordered
first. A mark hit in the cycle of the outermost TEND's commit decision wins,
and the TEND gets the abort. A snoop with mark hits of both threads aborts
both in one cycle, each with its own cause. When a peer's SnpInvalid gives a
thread both a mark hit and a signature hit, the cause priority reports
conflict.

A SnpShared with a mark hit is answered shared whatever the line's state, as
a signature hit is, so the L2 keeps this L1 listed and grants the peer only
S. Otherwise a SnpShared that the L2 sent before it applied a marked notice
would be answered invalid, the peer would get E, and its later write would
need no snoop of this L1 (RX-1).

A snoop's mark of a thread that is not in TRACK at S1 is old. It is ignored,
and ``EV_RSX_OLD_MARK`` counts one for each snoop that has such a mark. The
marks of threads that are IDLE when the snoop is taken from ``snp_i`` are bad
input, and are removed before the check (see Errors and bad input).

Installs
~~~~~~~~

Every MSHR and every fill buffer slot has a bit per thread. Bit t of an MSHR
is set at its allocation when thread t is in TRACK in that cycle, and is clear
otherwise. The slot takes the bits at the MSHR's last beat. A commit or abort
pulse of t clears bit t in every MSHR and slot. An Upgrade sent again as
ReadUnique, and a prefetch that a demand load promotes, keep their bits. A
load that misses allocates its MSHR two cycles after it is accepted, so a
transactional load accepted after the cycle of its thread's outermost TBEGIN
allocates with the bit set when the thread tracks. For ownership requests and
prefetches the order against a change of the state in nearby cycles is free.

An install sets the R bit of thread t and clears P, as a signature hit of t
does, when the answer's marks have t and the slot's bit t is set at the
install point, with pending pulses applied. An install in the cycle of t's
commit or abort decision sets R of t, which the pulse then clears. Marks and
a signature hit can set R together.

A bit that is clear means the marks can only be old:

* A request allocated in CLEAR_WAIT or CLEAR_SENT may be answered from marks
  that the clear has not yet removed.
* A thread in IDLE has no marks at the L2, and the line stays absent while its
  request is in flight, so no mark of it can appear meanwhile (RX-4).
* A request allocated in TRACK can carry only marks of the current
  transaction, because a line with an unacknowledged notice or WriteBack gets
  no request, and a line with an Upgrade in flight gets no notice.

Marks of a thread whose bit is clear at the install point are ignored, and
``EV_RSX_OLD_MARK`` counts one for each install that has such a mark. A
declined fill applies no marks and counts none. A dataless Upgrade grant
carries no marks.

The marks at installs keep the two threads isolated as well. A store of thread
B to a line that thread A read and evicted with a mark brings the line back
with R of A, and B's drain then aborts A (see Isolation between the threads).

Each commit or abort pulse of t clears bit t in the marks of every notice and
WriteBack entry, as it does in the MSHRs and slots, so a late snoop of such a
line never aborts the thread's next transaction. The entries still hold t
until they are acknowledged, and t's clear waits for them.

Bad marks
~~~~~~~~~

tn_fabric checks the marks of every snoop in the cycle after it is on
``snp_i``. It checks the marks of every RDAT beat of a ReadShared, ReadUnique
or Upgrade answer in the cycle after it is on ``rdat_i``, once the beat has
passed the checks of Errors and bad input. A mark of a thread that is IDLE in
that cycle is bad. It is logged as ``ERR_FAB_BAD_MARK`` (25) and removed, and
the snoop or beat goes on with its other marks. Each such snoop or beat counts
one in ``EV_BAD_FABRIC``. The logged address is the line address of a snoop
(offset bits zero), and the message id for a beat, as for the other fabric
errors.

The fill buffer slot keeps the marks of an answer's first beat as they are
after that check. When the marks of the second beat differ, the MSHR unit
logs ``ERR_FAB_MARK_SPLIT`` (26) with the message id, ``EV_BAD_FABRIC``
counts one, and the answer installs with no marks. Its data and state install
as they would otherwise.

Every other mark that does not count is old, not bad (see Snoop checks and
Installs). An ``RSP_CLEAR_ACK`` taken while no clear is in flight is logged as
``ERR_FAB_BAD_OP`` and dropped, as the reserved code was, so the released
test of that code keeps its answer (RX-5).

Rules the L2 follows with marks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These rules add to those of Rules the L2 follows, and take precedence over
them for a line with marks of this L1.

* The L2 keeps the marks of this L1 for each line apart from its list of the
  L1s that hold the line. A notice or WriteBack with marks ORs them into the
  line's marks. Only a ReadSetClear (its threads, on every line), the L2's own
  eviction of the line and the reset of this L1 remove marks.
* The list follows the released rules, and a notice with marks removes this
  L1 from it as one without marks does. A WriteBack with keep-sharer keeps
  this L1 on it, marks or not.
* The L2 sends this L1 the SnpInvalids of a line, those of its own eviction
  included, while this L1 is on the line's list or the line has any mark of
  this L1. So a snoop answered invalid, a notice, or a fill acknowledgement
  with ``installed`` and ``keep_sharer`` clear stops them only for a line
  without marks, and a clear that removes the last mark of a line that this
  L1 is not listed for stops them. Marks change nothing about which L1 gets a
  SnpShared, which follows the list as released.
* While a line has any mark of this L1, the L2 grants a peer's read of it only
  S, so a peer's later write reaches this L1 as a SnpInvalid.
* A snoop carries the line's marks of this L1 as they are when it is sent, and
  a read answer carries them as they are when it is formed, on both beats. The
  L2's eviction of a marked line sends SnpInvalid with ``evict`` set and the
  marks, and then removes them.
* The L2 applies a notice or WriteBack with marks, and acknowledges it, only
  once every snoop of that line that it sent to this L1 before has been
  answered. Such a snoop therefore meets the live entry in this L1. The rest
  of a fill acknowledgement that carries such a notice is handled at once.
* A WriteBack that the L2 drops because it has taken the line by snoop still
  sets its marks, and is acknowledged.
* A notice or WriteBack with marks for a line that the L2 has evicted since
  sets nothing and is acknowledged. The eviction's SnpInvalid met the live
  entry in this L1 and aborted every thread that the marks still concern.
* The L2 acknowledges a ReadSetClear, after removing the marks, only once
  every snoop that it sent to this L1 before taking the clear has been
  answered, and every read answer that it sent to this L1 before has been
  followed by its fill acknowledgement. RDAT and RSP are separate channels, so
  without the second condition an answer with a mark that the clear removed
  could arrive after ``RSP_CLEAR_ACK``, when its thread may be IDLE again, and
  be reported as bad input.
* The reset of this L1 removes all of its marks, with its presence.

Outcomes at the ports
~~~~~~~~~~~~~~~~~~~~~

A reference model can follow each thread's state from the ports alone, with
the cycles given under Tracking states: the ``BEGIN``, ``COMMIT`` and
``ABORT`` responses, the ReadSetClears on ``req_o``, the ``RSP_CLEAR_ACK`` on
``rsp_i``, and the notice and write acknowledgements of the entries that hold
the thread. The entries that hold a thread are exactly those whose fill
acknowledgement or WriteBack carries its mark, because a message always
carries the marks that its entry was allocated with. An entry is live from
its eviction point, which comes before its message leaves, so a snoop of the
line can meet the entry before the port shows the notice or WriteBack, and
the pulse that decides between CLEAR_WAIT and IDLE can come before it too.
The later message then shows which it was. On a peer's SnpInvalid the cause
also tells how the line left: conflict for a marked victim, signature hit for
one that went into the signature. A line that a thread read and still
holds, or that left the cache by either path, aborts that thread on a peer's
SnpInvalid. A mark never aborts a thread that is not in TRACK, and a thread's
marks come only from lines that it read in its current transaction.

Meeting on one line or resource
-------------------------------

Where requests meet, the outcome is fixed as below. Where the table says the
order is free, either order may be seen and the reference model accepts both.
The rows hold for each thread on its own, with the transaction, the stores
and the write set of the thread named in the row. Requests of the two threads
that meet are in Two threads, under Meetings of the two threads.

===============================================  =========================================================
requests                                         outcome
===============================================  =========================================================
two loads, same cycle, same row                  both read; both can HIT
two loads, same cycle, same bank, other rows     port 1 replays (bank)
load and S or M pipe read of the same bank       the load replays (bank)
load and store of one thread to the same bytes   the load sees the store when the store was accepted
                                                 in an earlier cycle; in the same cycle the order is
                                                 free
load and snoop invalidation of its line          the load returns the old or new value (order free);
                                                 if it returned the old value and is still tracked it
                                                 gets a notice
load and install of its set                      the load replays (install) between eviction and
                                                 install
miss to a line with a request in flight          the load merges and waits
miss to a line in the writeback buffer           the load replays until the write acknowledgement
miss to a line with an unacknowledged notice     the load replays until the notice acknowledgement
store drain and snoop on one line                the older in the S pipe goes first; a drain never
                                                 writes a line that a later snoop has already answered
fill and snoop on one line                       cannot meet: the L2 sends no snoop between its answer
                                                 and the fill acknowledgement
retire and snoop check on one line               retire first: the snoop sees R
retire after an invalidating snoop's check       the load was noticed at the check; a transactional
                                                 one aborts with cause conflict
commit decision and snoop conflict               the conflict wins; the TEND gets ABORT
abort and a transactional drain not yet written  the drain is dropped
commit and a snoop in the next cycle             the snoop sees the committed state (W as M)
abort and a snoop in the next cycle              the snoop sees W lines as invalid
several abort causes in one cycle                the first in the cause priority list
two stores to one line                           program order; merged only into the youngest entry
stores to two lines, the older's line lost       the younger becomes visible only after the older
before the older is written
plain store to a write-set line                  written after the commit; with a transactional
                                                 store behind it, or while the core is suspended,
                                                 the transaction aborts (conflict) and the store
                                                 is then written
suspended store to a write-set line              the transaction aborts (conflict) before the
                                                 store writes; the store is then written to the
                                                 pre-transaction line
suspended drain and snoop on one line            the older in the S pipe goes first, as for any
                                                 drain; a snoop conflict first leaves the line
                                                 invalid and the drain asks for it again
suspended load and a W line or live              ``REPLAY`` (``RPL_TXN``); the transaction aborts
transactional store entry                        (conflict) only when the load is ``nonspec``
TSUSPEND or TRESUME and an abort decision        one ``ABORT`` response carries the command's
(snoop, capacity, signature, uncorrectable,      mode; the command's effect on the flag is kept
poison, load-pipe, drain or retire sources)
TSUSPEND or TRESUME and a retire                 independent: the retire sets R as without the
                                                 command
TSUSPEND or TRESUME during a commit wait         not taken: ``txn_cmd_ready_o`` is low until the
                                                 commit or abort; the command is then judged in
                                                 the new state
TSUSPEND or TRESUME and the acknowledgement      the command first, then the acknowledgement: the
                                                 flag is clear
snoop of a line whose marked eviction is in the  cannot meet in S1 because of the set interlock, so the
M pipe                                           snoop is checked after the eviction and meets the new
                                                 entry with its marks
snoop check and the acknowledgement of a marked  the same outcome in either order: a snoop that the L2
entry of its line                                sent before it applied the entry is answered before the
                                                 acknowledgement, and a later one carries the marks
snoop check with a mark hit and the outermost    a SnpInvalid wins and the TEND gets ``ABORT`` (conflict,
TEND's commit decision                           or capacity for an L2 eviction); a SnpShared does not
                                                 conflict, so the TEND commits
snoop check in the cycle of the commit or abort  the thread reads as not in TRACK, so its marks are old
pulse of a tracking thread                       and raise nothing
snoop with old marks while a clear is in flight  the marks are ignored and counted, and a signature hit
                                                 of a new transaction of the thread still aborts it
snoop sent before the L2 took a ReadSetClear     answered before ``RSP_CLEAR_ACK`` (L2 rules), so its
                                                 marks of the cleared threads are old
``CTRL.RS_EXT`` written during a transaction     no effect on it; the next outermost TBEGIN reads the
                                                 new value, and a TBEGIN taken in the cycle of the APB
                                                 write reads the old one
reset with a clear or marked entries             every thread is IDLE after reset, and the L2 port
outstanding                                      removes every mark of this L1 and drops the
                                                 acknowledgement in flight, so a later
                                                 ``RSP_CLEAR_ACK`` is ``ERR_FAB_BAD_OP``
marked clean victim with all eight notice        the install goes back to M0 and chooses again on each
entries taken                                    pass until a notice acknowledgement frees an entry;
                                                 nothing enters the signature meanwhile
eviction of a marked victim and a pulse of a     before the entry is allocated, the pulse removes the
thread in its marks                              thread's mark, and a victim left with no mark is handled
                                                 as not R; after it, the message keeps the mark and the
                                                 thread's clear removes it at the L2
install with marks and the commit or abort of a  an install in the decision cycle sets R, which the pulse
thread in them                                   clears; an install in the pulse cycle or later sets
                                                 nothing and counts the marks as old
MSHR allocation and an outermost TBEGIN or       the allocation sees the state before the change, so its
``RSP_CLEAR_ACK`` in the same cycle              bit stays clear
``RSP_CLEAR_ACK`` and an outermost TBEGIN of     TRACK if ``CTRL.RS_EXT`` is set in that cycle, else IDLE
one of its threads
``RSP_CLEAR_ACK`` and the commit or abort        IDLE, whether it is taken in the decision cycle or in
decision or pulse of one of its threads          the pulse cycle
marked WriteBack and a snoop that the L2 orders  the snoop meets the entry, aborts a tracking thread
first                                            through the marks and takes its data from the entry;
                                                 the L2 drops the WriteBack, sets its marks and
                                                 acknowledges it
ReadSetClear and other requests waiting for REQ  the clear is sent first
several writes to one line's state in a cycle    abort, commit, snoop, install, store, retire, load hit;
                                                 the abort and commit of each thread act on that
                                                 thread's bits only
===============================================  =========================================================

Errors and bad input
--------------------

Every case below is logged in the error log (the first cause, its address and
its thread), counted, and otherwise dropped or turned into an abort. None
corrupts state. The thread is that of the load, store, retired entry or
transaction command that the error belongs to, and 0 for an error that
belongs to no thread (registers.rst, Error log).

========================================  ======================  ===========================================
case                                      log cause               outcome
========================================  ======================  ===========================================
RDAT beat, grant or write                 ``ERR_FAB_BAD_ID``      dropped
acknowledgement whose id has nothing
outstanding
opcode that doesn't match the request     ``ERR_FAB_BAD_OP``      dropped
outstanding on its id (an RDAT beat on
the id of a write, a write
acknowledgement on the id of a read, a
grant for anything but an Upgrade whose
data has not begun, an RSP message on
the id of an RDAT beat of the same
cycle), a notice acknowledgement with
no notice of its id pending, and code 3
with no clear in flight
duplicate RDAT beat                       ``ERR_FAB_DUP_BEAT``    dropped
message beyond the credits granted        ``ERR_FAB_CREDIT``      dropped
credit return beyond 16 on a channel      ``ERR_FAB_CREDIT_RET``  ignored
granted state the request can't take,     ``ERR_FAB_BAD_STATE``   dropped (S for ReadUnique or Upgrade, any
each RDAT beat checked and reported on                            state but M for an Upgrade's data)
its own
mark of an IDLE thread on a snoop         ``ERR_FAB_BAD_MARK``    the mark is removed and the snoop handled
mark of an IDLE thread on an RDAT beat    ``ERR_FAB_BAD_MARK``    the mark is removed and the beat taken
beats of one answer with different marks  ``ERR_FAB_MARK_SPLIT``  installed with no marks
old mark on a snoop or an answer          counted only            ignored (``EV_RSX_OLD_MARK``)
poisoned fill, each RDAT beat checked     ``ERR_POISON_FILL``     installed poisoned
and reported on its own (a bad
two-beat answer gives two reports)
double-bit error                          ``ERR_ECC_UNCORR``      line poisoned; load ERROR; abort as
                                                                  given below
tag with no good copy                     ``ERR_TAG_LOST``        way invalidated with notices; every
                                                                  thread whose R bit or W the line
                                                                  carries aborts (uncorrectable)
dirty line lost with its tag              ``ERR_DIRTY_LOST``      reported
misaligned load (whether its ``txn``,      ``ERR_LD_MISALIGNED``   ERROR
``susp`` and uncached flags also raise
their own errors is free)
misaligned store                          ``ERR_ST_MISALIGNED``   dropped
retire of a free entry                    ``ERR_RETIRE_FREE``     dropped
load with the LQ id of a waiting load,    ``ERR_LQ_BUSY``         replaces the entry
or of any tracked load of the other
thread
transaction sequences                     see Illegal sequences
``txn`` and ``susp`` on one access        ``ERR_TXN_SUSPENDED``   see Suspended accesses
conflict against a finished transaction   counted only            dropped (see Stale requests)
========================================  ======================  ===========================================

Tag parity errors
~~~~~~~~~~~~~~~~~

Each pipe checks the parity of its own tag copy. An access that finds a bad
entry in a valid way of its set is tried again later (a load is answered
REPLAY with ``RPL_TAG``, a scrub is dropped), and the way is queued for
repair. The repair reads all four copies, takes a good entry and
rewrites every copy. A way whose repair is queued or in flight is not queued
again, so one bad entry is repaired once and counts once in
``EV_TAG_REPAIR``, however many accesses found it. Until the repair has written
the tag, every access through the bad copy replays again, so a load that the
core issues again at once can get several ``RPL_TAG`` replays. A way with no
good copy is handled as given in the table above (``ERR_TAG_LOST``).

Repairs are made one at a time, in the order in which they were queued, from a
queue of four. A repair is queued at the end of the cycle in which an access
finds the bad entry. An entry found while the queue is full, or in a cycle in
which another pipe queues a repair, is not queued, and a later access finds it
again. The first repair in the queue starts by its 17th cycle as the first,
whatever snoops, stores, scrubs and fills meet its set, and writes every copy
six cycles after it starts, in the cycle in which ``EV_TAG_REPAIR`` counts it.
The next repair becomes the first in the cycle after the one before it starts.
With no other repair queued, a bad entry is therefore written by the 23rd cycle
after the cycle in which it was found, and each repair queued ahead of it adds
17.

Uncorrectable errors
~~~~~~~~~~~~~~~~~~~~

Every read of the data array checks each 64-bit word. Besides the load pipes,
the S and M pipes read lines: a scrub, the data of a snoop that hits an M line,
the old line of a clean-before-write, the row of a partial store (its
read-modify-write) and a dirty victim. A double-bit error found by any of them
is handled the same way:

* It is logged as ``ERR_ECC_UNCORR`` with the line's address, whose six offset
  bits are zero, and counted in ``EV_ECC_UNCORR``. A load that finds it logs
  the same address, whatever its own byte offset.
* Every thread whose transaction is active and whose read set (R0 or R1) or
  write set (W owned by the thread) holds the line aborts with cause
  uncorrectable (0x07). Both threads abort in the same cycle when the line is
  in the sets of both. A transactional store of a thread being drained into
  the line counts as W of that thread. A retire in the cycle in which the
  error is found is ordered first, so it counts as R of its thread.
* A line that stays present is poisoned. The next load of it returns ERROR
  (``LDERR_POISON``), and a transactional load aborts its own thread's
  transaction with cause poison.
* Data that leaves with the line (snoop data, a WriteClean or a WriteBack)
  carries the poison bit on its WDAT beats.

A plain line (in no read set or write set of a thread with an active
transaction) gets no abort. The error is only logged and the line poisoned.

A load finds the error in the cycle of its ERROR response (``LDERR_UNCORR``),
whatever its thread and flags and on either port, and also when it waited
after MISS and was woken by the install. The sets are those of the line in
that cycle. The load pipe reads R and W in the cycle after it takes
the load, or the replay of a woken load, and carries them to the response. A retire of the line in between, or
in the response cycle, adds its thread, and a commit or abort in between
removes it. A transactional store whose drain writes the line in between is
not counted as W for that load. A transactional load also aborts its own
thread when the line is in no set of that thread, because it read the bad
word. A squash of the load in the cycles before its response does not stop the
aborts of the threads whose sets hold the line, because the line is poisoned
all the same.

The abort is decided in the cycle in which the error is found. For a snoop that
reads the line, this is the cycle in which the snoop's outcome is handed to the
response queue, so the ABORT on ``txn_rsp_o`` comes no later than that snoop's
SRSP (it can come in the same cycle). Any later snoop of the line is checked
after the abort and sees the read set and write set cleared. A dirty victim is
read after its eviction point, and its abort is decided in the cycle in which
its WriteBack entry is allocated. A snoop of the victim's line cannot reach its
check while the M pipe holds the set, so it too is checked after the abort.

An executed, unretired load of a line that the error poisons gets a notice in
the cycle in which the error is found, together with the loads accepted in that
cycle and the three before it. The core must issue it again, and it then sees
the poison. A load of a line that the error's own operation invalidates (a
SnpInvalid or an eviction) gets the notice that operation gives anyway, before
the data is read. The abort then invalidates the W lines of its thread, and the
loads that read one of them and have not been noticed get notices as at every
abort (see Notices at an abort).

============================  =================================  ====================  ==================
reader                        line afterwards                    data that leaves      notice
============================  =================================  ====================  ==================
scrub                         poisoned                           none                  at the error
partial store, plain          poisoned                           none                  at the error
partial store, transactional  poisoned, W, then invalid (abort)  none                  at the error
clean-before-write            poisoned, W, then invalid (abort)  WriteClean, poisoned  at the error
SnpShared of an M line        S, poisoned                        snoop data, poisoned  at the error
SnpInvalid of an M line       invalid                            snoop data, poisoned  at the snoop check
dirty victim                  evicted                            WriteBack, poisoned   at the eviction
============================  =================================  ====================  ==================

A victim is never W (a capacity abort comes first), so only an R victim can
abort, and only the threads whose transactions in which it was R are still
active when the error is found.

Reset
-----

There is one reset domain. While ``rst_ni`` is low, and for two cycles after it
rises (the synchronizer), every ready and every valid output is low and no
credit is granted. Release clears every state flop: every line is invalid, no
transaction is active on either thread, both suspended flags are clear, both
epoch bits are 0, both tracking states are IDLE with no clear in flight, every counter is zero and the registers take their reset
values. RAM contents are never read before a
line is valid. After release this L1 grants its initial SNP, RSP and RDAT
credits, one pulse per cycle per channel, and accepts core requests from the
first cycle in which ready is high. A transaction command of either thread in
that first cycle is judged in the reset state: no transaction and the flag
clear.

The reset of this L1 is also the reset of the L2's port for this L1. When it is
asserted, that port:

* drops every message in flight to and from this L1;
* closes the snoops waiting on this L1 as answered invalid with no data;
* forgets pending fill acknowledgements and victim notices;
* removes this L1 from every presence list, so the L1's dirty data is lost;
* removes every mark of this L1 (see L2-assisted read-set extension);
* zeroes its credit counters for this L1.

Each side then grants its initial credits. An access in the first cycle after
reset ends is handled like any other: it sees every line invalid.

Targets and how they are measured
---------------------------------

==============================  ====================================================  ================
target                          workload and configuration                            make target
==============================  ====================================================  ================
hit latency 3, corrected 4      directed hits, then a hit with an injected
                                single-bit error                                      ``make test``
streaming at least 90% of       streaming loads to new lines, 16 demand misses in
32 B per cycle                  flight, the L2 model at 40 cycles, random REQ
                                credit stalls; fill bytes per cycle                   ``make test``
spurious aborts below 0.1%      three peers write only lines this core touched
                                through prefetch or wrong-path loads; aborts per
                                such snoop                                            ``make test``
signature false positives       read sets of n lines evicted into the signature,
within 1.5 times the Bloom      peers write lines never read; measured against
rate                            (1 - (1 - 1/512)^n)^4                                 ``make test``
==============================  ====================================================  ================

Each measuring test prints its figure beside the target in its log, and
README.rst lists the last measured values.
