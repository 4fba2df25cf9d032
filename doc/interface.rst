Tannat-HTM interface specification
==================================

Tannat-HTM (``tn_l1d``) is the L1 data cache of one server core: 64 KiB,
8 ways, 128 sets of 64-byte lines, write-back, MESI, with best-effort hardware
transactional memory. It runs on one clock (``clk_i``, 384 MHz) and one
asynchronous active-low reset (``rst_ni``), which is synchronized on release
inside the block. Physical addresses are 48 bits: offset [5:0], set [12:6] and
tag [47:13]. A line address is bits [47:6] (42 bits).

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

=====================  =====  ===========================  ==================================
port                   dir    type                         meaning
=====================  =====  ===========================  ==================================
``ld_req_valid_i[p]``  in     logic [2]                    load request on port p
``ld_req_ready_o[p]``  out    logic [2]                    port p takes a request
``ld_req_i[p]``        in     ``ld_req_t`` [2]             LQ id, address, size, txn,
                                                           susp, nonspec, uncached, load PC
``ld_rsp_valid_o[p]``  out    logic [2]                    load response, three cycles after
                                                           the request
``ld_rsp_o[p]``        out    ``ld_rsp_t`` [2]             LQ id, kind, replay cause, error,
                                                           data
``ld_cor_valid_o[p]``  out    logic [2]                    correction lane, four cycles after
                                                           the request
``ld_cor_o[p]``        out    ``ld_cor_t`` [2]             LQ id and corrected data
``st_req_valid_i``     in     logic                        store request
``st_req_ready_o``     out    logic                        the store merge buffer takes it
``st_req_i``           in     ``st_req_t``                 8-byte aligned address, data, byte
                                                           enables, txn, susp, uncached
``st_idle_o``          out    logic                        no store is buffered and no
                                                           ownership miss is outstanding
``ret_valid_i[r]``     in     logic [2]                    retire of one load, two per cycle
``ret_lq_id_i[r]``     in     logic [2][6]                 its LQ id
``sq_valid_i``         in     logic                        squash
``sq_mask_i``          in     logic [64]                   LQ ids squashed
``ntc_valid_o``        out    logic                        invalidation notice
``ntc_mask_o``         out    logic [64]                   LQ ids noticed
``txn_cmd_valid_i``    in     logic                        transaction command
``txn_cmd_ready_o``    out    logic                        command taken
``txn_cmd_i``          in     ``txn_cmd_t``                TBEGIN, TEND, TABORT, TSUSPEND or
                                                           TRESUME
``txn_rsp_valid_o``    out    logic                        transaction response
``txn_rsp_o``          out    ``txn_rsp_t``                kind, cause, depth, mode
``txn_abort_ack_i``    in     logic                        the core has restored its
                                                           checkpoint after an abort
=====================  =====  ===========================  ==================================

Load responses, correction-lane data, notices and transaction responses have
no ready. The core must take them in the cycle they are given.

L2 link
~~~~~~~

===================  =====  ================  =============================================
port                 dir    type              meaning
===================  =====  ================  =============================================
``req_valid_o``      out    logic             REQ message
``req_o``            out    ``fab_req_t``     opcode, id, address, byte mask, keep-sharer
``req_credit_i``     in     logic             REQ credit from the L2
``wdat_valid_o``     out    logic             WDAT beat
``wdat_o``           out    ``fab_wdat_t``    snoop flag, id, beat, poison, 32 bytes
``wdat_credit_i``    in     logic             WDAT credit from the L2 (one per beat)
``srsp_valid_o``     out    logic             SRSP message
``srsp_o``           out    ``fab_srsp_t``    snoop response or fill acknowledgement
``srsp_credit_i``    in     logic             SRSP credit from the L2
``snp_valid_i``      in     logic             SNP message
``snp_i``            in     ``fab_snp_t``     SnpShared or SnpInvalid, reason, snoop id,
                                              line
``snp_credit_o``     out    logic             SNP credit to the L2
``rsp_valid_i``      in     logic             RSP message
``rsp_i``            in     ``fab_rsp_t``     Upgrade grant, write or notice acknowledgement
``rsp_credit_o``     out    logic             RSP credit to the L2
``rdat_valid_i``     in     logic             RDAT beat
``rdat_i``           in     ``fab_rdat_t``    id, beat, granted state, poison, 32 bytes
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

A load names its LQ id (0 to 63), a byte address, a size of 1, 2, 4 or 8
bytes, and flags for transactional (``txn``), suspended (``susp``),
non-speculative (``nonspec``) and uncached. The core sets ``susp`` on every
access of a suspended region (see Suspend and resume) and ``nonspec`` on a load
that it issues as its oldest unretired instruction. Every accepted load gets
exactly one response on ``ld_rsp_o`` of the same port, three cycles after it
was accepted, unless it is held for the correction lane:

============  ==============================================================
kind          meaning
============  ==============================================================
HIT           ``data`` holds the value, right-aligned and zero-extended
MISS          the load waits inside the cache; its value will come later as
              a HIT on the same port, with no new request from the core
REPLAY        the core must issue the load again; ``replay`` gives the cause
ERROR         the load failed; ``err`` gives the cause and no value comes
============  ==============================================================

A load that read a word with a single-bit error gives no response in the third
cycle. Its corrected value comes on ``ld_cor_o`` of the same port in the
fourth cycle, and it counts as a HIT. The array is then scrubbed. Loads behind
it keep their three cycles, so a HIT on ``ld_rsp_o`` and a correction on
``ld_cor_o`` can come in the same cycle for different LQ ids.

A waiting load (after MISS) returns as a HIT once its line is installed. Such
replays go ahead of core requests, so ``ld_req_ready_o`` of the port is low in
the cycles they use. A load whose LQ id is squashed while it waits gets no
response.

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
``RPL_MERGE_FULL``  the line's MSHR has eight waiting loads already
``RPL_TAG``         a tag parity error; the tag is repaired
``RPL_TXN``         a suspended load met data written by the active
                    transaction (see Suspended accesses)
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
combined with this core's own stores in program order. A load fully covered by
a single buffered store entry of this core returns the bytes of that entry. A
load that overlaps buffered stores in part is replayed until the stores have
drained. Stores are made visible in order (TSO), so a load never sees a younger
store of this core before an older one.

An uncached load is sent to the L2 as ReadUncached and returns its value as a
HIT after a MISS. Uncached accesses go to the L2 in the order they were taken.

Stores
------

The store port takes one store per cycle: an 8-byte aligned address, 64 bits
of data and eight byte enables. A store with ``addr[2:0]`` not zero or no byte
enable is dropped and reported (``ERR_ST_MISALIGNED``). The store merge buffer
holds 16 entries of 32 bytes. A store merges only into the youngest entry, and
only if its ``txn`` and ``susp`` flags both match, so store order is kept. Ownership is
requested when a store enters, so a stream of stores to lines not held keeps up
to 16 ownership misses in flight. Entries drain in order once their line is
held in E or M, and several can be draining at once. A store whose line is lost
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

``st_idle_o`` is high when the buffer is empty and no ownership miss is
outstanding. The core uses it for fences.

Uncached stores are sent to the L2 as WriteUncached, in order with the other
buffered stores.

Retire, squash and invalidation notices
---------------------------------------

A load is tracked by its LQ id from its request until it retires or is
squashed. A retire frees the entry. When the load was transactional, executed
and a transaction is active, the retire puts the line into the read set (R).
Only retired loads put lines into the read set, so wrong-path loads never do.

``ntc_mask_o`` names, in one cycle, every tracked load that has read a line
which this cache has since lost: by a snoop invalidation, by an eviction, or by
a tag that could not be repaired. A line poisoned by an uncorrectable error
that the S pipe found counts as lost too (see Uncorrectable errors). A load
whose request was accepted in the same cycle as the loss or up to three cycles
before it is included. A downgrade to S
is not a loss. The core must issue every noticed load again before it retires
it. Retiring a noticed transactional load that was not issued again aborts the
transaction with cause conflict.

The retire of an LQ id that is not tracked is reported (``ERR_RETIRE_FREE``)
and dropped. A load issued again with the LQ id of an executed or noticed load
executes again, which is how noticed loads are reissued. A load with the LQ id
of a load that still waits (after MISS) is reported (``ERR_LQ_BUSY``) and
replaces the waiting entry.

Transactions
------------

Commands arrive on ``txn_cmd_*``. Nesting is flat with a depth of 0 to 15.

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

Every command taken gets exactly one response, one cycle after it is taken.
The ``mode`` field of a response is ``TMODE_NONE`` except where the response
also answers a TSUSPEND or TRESUME (see Suspend and resume).

TABORT with no transaction active is answered ``ABORT`` with cause explicit
at depth 0. The core acknowledges it like any other abort, and nothing else
changes.

An outermost TEND is taken at once but commits only when no transactional
store is left in the store merge buffer, in the S pipe or waiting for
ownership. ``txn_cmd_ready_o`` is low from the cycle after such a TEND until
its commit or abort is decided. A conflict in the cycle of the commit decision
wins, and the TEND gets the abort. The core sends TEND only after every older
store has been taken on the store port, so the commit cannot overtake a
transactional store that the core has not yet sent.

Abort
~~~~~

An abort can be signalled at any time, by a ``txn_rsp_o`` of kind ``ABORT``
with its cause. From then on, transactional stores are dropped and
transactional loads run as plain loads, until the core pulses
``txn_abort_ack_i`` after restoring its checkpoint. Commands in that window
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
                           the transaction's data, or a suspended store
                           whose drain found its line W
0x03   signature hit       a peer's SnpInvalid hit the signature
0x02   capacity            a write-set line must be evicted, or the L2
                           evicts a read-set or write-set line
0x04   uncacheable         a transactional uncached load or store
0x05   nesting overflow    TBEGIN at depth 15
0x06   illegal sequence    see below
0x09   explicit            TABORT
=====  ==================  =================================================

Commit and abort
~~~~~~~~~~~~~~~~

A commit makes every line written in the transaction (W) modified and visible
at one point of the L2's serialization order: the cycle of the commit
decision. The write set was held exclusively from each line's first
transactional store, so no other agent can observe a part of it.

An abort invalidates every W line and clears the read set and the signature.
A W line held the pre-transaction data in the L2 or in a WriteClean, so every
line reads as it did before TBEGIN.

No data written by a transaction leaves the cache before its commit: not in a
writeback, a snoop response or an eviction.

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

Each is counted in the bad-input counters (``EV_BAD_TXN``), one per command,
acknowledgement, access or retire. When one command fits two rows, the row
with the suspended flag comes first: TEND while suspended during an abort is
``ERR_TXN_SUSPENDED``, not ``ERR_TXN_ABORTING``.

Suspend and resume
~~~~~~~~~~~~~~~~~~

A transaction can be suspended, so that the core runs plain code inside it (a
trace buffer, a call that must not be rolled back, a device access), and then
resumed. The cache keeps a suspended flag beside the depth, shown in
``TXN_STATUS.SUSPENDED``. It follows the core's mode: a TSUSPEND that is taken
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
  suspended load that hits a W line, or overlaps a live transactional store
  buffer entry in any byte, gets ``REPLAY`` with ``RPL_TXN`` and raises no
  abort, because it may be on a wrong path. With ``nonspec`` set, such a load
  also aborts the transaction with cause conflict, and still gets ``REPLAY``
  with ``RPL_TXN``. Issued again, it finds the W line invalid and the entry
  gone, and reads the pre-transaction value.
* A suspended load that waits inside the cache after a MISS cannot be given a
  REPLAY. When its wake-up meets a W line or a live transactional store buffer
  entry, the transaction aborts with cause conflict whatever ``nonspec`` says,
  and the load then returns the pre-transaction value as a HIT. The core can
  avoid such aborts from wrong-path loads only by squashing them before the
  transaction writes their line.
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
sequence. ``nonspec`` on a load without ``susp`` has no effect.

Conflicts
---------

Each snoop is checked once, at its ordering point in the S pipe. While a
transaction is active the outcome is:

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
through prefetch or unretired loads never aborts. A SnpShared that hits a
read-set line or the signature while a transaction is active is answered
shared, so the L2 grants the peer only S and the peer's later write reaches
this cache as a SnpInvalid.

A retire in the cycle of a snoop's check is ordered first, so the snoop sees
the line's R bit.

The column for prefetch and unretired loads applies to a present line with R
and W clear that is held in at least one of two ways:

* through prefetch, when its P bit is set;
* through unretired loads, when a tracked load has read it and has not retired,
  been squashed or been noticed. A load has read the line when its response is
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

The signature holds 2,048 bits in four banks of 512. Each bank has its own H3
hash of the 42-bit line address to 9 bits: bit j of hash k is the parity of
the line address ANDed with column j of matrix k. The four matrices are in
``tn_sig_pkg``, generated from a fixed seed (signature.rst). A read-set line
that leaves the cache is inserted. An invalidating snoop that finds the line
absent looks it up, and so does every install while a transaction is active:
an install that hits gets R and clears P, because a read-set line is coming
back. The signature is cleared at every commit and abort.

With n distinct lines inserted, a line that was never inserted hits with
probability (1 - (1 - 1/512)^n)^4. A signature hit on a line that was never in
the read set is a false positive. It aborts a transaction that had no real
conflict, and the reference model accepts it only where the signature, computed
from the same matrices, hits.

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
===================  ====================  =====================================

Ids 0 to 23 are used by reads, Upgrades and uncached accesses, and ids 24 to
31 by WriteBack and WriteClean. An id is not reused before its answer has
arrived. WriteUncached is followed by one WDAT beat with the same id, and
WriteBack and WriteClean by two. WDAT beats of one message may be separated by
other beats.

SRSP, from this L1:

* a snoop response: snoop id, ``shared`` (this L1 keeps an S copy, or asks to
  stay listed), and ``data`` (two WDAT beats with ``snoop`` set follow);
* a fill acknowledgement: the line filled, ``installed`` (clear for a declined
  prefetch or a lost Upgrade), ``keep_sharer``, and a victim notice
  (``victim_valid``, ``victim``, ``notice_id``) when the install evicted a
  clean line that was not in the read set and had no Upgrade in flight.

SNP, from the L2: SnpShared (a peer reads) or SnpInvalid, with ``evict`` set
when the L2 evicts the line itself, and a snoop id.

RSP, from the L2: ``RSP_GRANT`` (id of an Upgrade), ``RSP_WRITE_ACK`` (id of a
write), ``RSP_NOTICE_ACK`` (id is the notice id). ``RSP_RESERVED`` is never
valid.

RDAT, from the L2: id, beat, granted state, poison and 32 bytes. Beats of
different ids may interleave.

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
waited to be installed can also hold it, for at most seven cycles in a row, and
eight more for each tag repair in that time. Snoops are taken in order, so the
snoops behind a held one wait with it, and their SNP credits come back as late.
A fill holds snoops only while it waits on the L1's own pipes, never while it
waits for a writeback or notice entry, so a held snoop never waits on the L2.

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
stay listed (see Conflicts).

Fills, victims and writebacks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A fill is installed once both beats have arrived. The fill acknowledgement is
sent after every load that waited for the line has read it. The victim of an
install is chosen in this order: an invalid way; a way outside the transaction
by pseudo-LRU, prefetched lines first; a read-set way (its line goes into the
signature); a write-set way (after a capacity abort). A prefetch never evicts a
read-set or write-set line and is declined instead.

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
answered with data is installed.

A demand load that misses on a prefetch in flight promotes it, up to the
install's victim choice. A promoted fill is installed like a demand fill: it is
never declined, it may evict a read-set line, and after a capacity abort a
write-set line.

Poison
~~~~~~

A poisoned RDAT beat installs a poisoned line. A load of it returns ERROR
(``LDERR_POISON``), and inside a transaction it aborts with cause poison. A
poisoned or uncorrectable line that is written back or sent with a snoop
response carries the poison bit on its WDAT beats.

Meeting on one line or resource
-------------------------------

Where requests meet, the outcome is fixed as below. Where the table says the
order is free, either order may be seen and the reference model accepts both.

===============================================  =========================================================
requests                                         outcome
===============================================  =========================================================
two loads, same cycle, same row                  both read; both can HIT
two loads, same cycle, same bank, other rows     port 1 replays (bank)
load and S or M pipe read of the same bank       the load replays (bank)
load and store to the same bytes                 the load sees the store when the store was accepted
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
several writes to one line's state in a cycle    abort, commit, snoop, install, store, retire, load hit
===============================================  =========================================================

Errors and bad input
--------------------

Every case below is logged in the error log (the first cause and its address),
counted, and otherwise dropped or turned into an abort. None corrupts state.

========================================  ======================  ===========================================
case                                      log cause               outcome
========================================  ======================  ===========================================
RSP or RDAT id with nothing outstanding   ``ERR_FAB_BAD_ID``      dropped
opcode that doesn't match the request     ``ERR_FAB_BAD_OP``      dropped (includes ``RSP_RESERVED``, a
                                                                  grant for a non-Upgrade, an unsolicited
                                                                  write or notice acknowledgement)
duplicate RDAT beat                       ``ERR_FAB_DUP_BEAT``    dropped
message beyond the credits granted        ``ERR_FAB_CREDIT``      dropped
credit return beyond 16 on a channel      ``ERR_FAB_CREDIT_RET``  ignored
granted state the request can't take      ``ERR_FAB_BAD_STATE``   dropped (S for ReadUnique or Upgrade, any
                                                                  state but M for an Upgrade's data)
poisoned fill                             ``ERR_POISON_FILL``     installed poisoned
double-bit error                          ``ERR_ECC_UNCORR``      line poisoned; load ERROR; abort as
                                                                  given below
tag with no good copy                     ``ERR_TAG_LOST``        way invalidated with notices; abort if
                                                                  R or W
dirty line lost with its tag              ``ERR_DIRTY_LOST``      reported
misaligned load                           ``ERR_LD_MISALIGNED``   ERROR
misaligned store                          ``ERR_ST_MISALIGNED``   dropped
retire of a free entry                    ``ERR_RETIRE_FREE``     dropped
load with the LQ id of a waiting load     ``ERR_LQ_BUSY``         replaces the entry
transaction sequences                     see Illegal sequences
``txn`` and ``susp`` on one access        ``ERR_TXN_SUSPENDED``   see Suspended accesses
conflict against a finished transaction   counted only            dropped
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

Uncorrectable errors
~~~~~~~~~~~~~~~~~~~~

Every read of the data array checks each 64-bit word. Besides the load pipes,
the S and M pipes read lines: a scrub, the data of a snoop that hits an M line,
the old line of a clean-before-write, the row of a partial store (its
read-modify-write) and a dirty victim. A double-bit error found by any of them
is handled the same way:

* It is logged as ``ERR_ECC_UNCORR`` with the line's address and counted in
  ``EV_ECC_UNCORR``.
* If a transaction is active and the line is in its read set (R) or write set
  (W), the transaction aborts with cause uncorrectable (0x07). A transactional
  store being drained into the line counts as W. A retire in the cycle in which
  the error is found is ordered first, so it counts as R.
* A line that stays present is poisoned. The next load of it returns ERROR
  (``LDERR_POISON``), and inside a transaction aborts with cause poison.
* Data that leaves with the line (snoop data, a WriteClean or a WriteBack)
  carries the poison bit on its WDAT beats.

A plain line (neither R nor W, or no transaction active) gets no abort. The
error is only logged and the line poisoned.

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
the data is read. A W line that the abort then invalidates gives no further
notice, as at every abort.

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
abort, and only if the transaction in which it was R is still active when the
error is found.

Reset
-----

There is one reset domain. While ``rst_ni`` is low, and for two cycles after it
rises (the synchronizer), every ready and every valid output is low and no
credit is granted. Release clears every state flop: every line is invalid, no
transaction is active, the suspended flag is clear, every counter is zero and
the registers take their reset values. RAM contents are never read before a
line is valid. After release this L1 grants its initial SNP, RSP and RDAT
credits, one pulse per cycle per channel, and accepts core requests from the
first cycle in which ready is high. A transaction command in that first cycle
is judged in the reset state: no transaction and the flag clear.

The reset of this L1 is also the reset of the L2's port for this L1. When it is
asserted, that port:

* drops every message in flight to and from this L1;
* closes the snoops waiting on this L1 as answered invalid with no data;
* forgets pending fill acknowledgements and victim notices;
* removes this L1 from every presence list, so the L1's dirty data is lost;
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
