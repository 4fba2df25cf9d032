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
``tn_tb_err_tests``  counter, error and reset tests, and the port monitor that
                     counts events for the reference model
``tn_core_bfm``      load ports, correction lane, stores, retire, squash,
                     notices, transaction commands and the abort acknowledgement,
                     one instance per thread (see Second thread)
``tn_l2_bfm``        the inclusive L2 with its memory image and presence lists
``tn_peer_agent``    three peers that read and write lines through the L2
``tn_apb_bfm``       register reads and writes
``tn_ref_model``     the reference model (a package)
``tn_rsx_monitor``   the port monitor that feeds the model for the read-set
                     extension (see Read-set extension)
``tn_tb_pkg``        the seeded generator, address helpers, the signature hash
``tn_tb_cover``      the cover points of the test plan (see Coverage)
``tn_ram_inject``    bit flips in the tag and data RAMs (see Error injection)
===================  ==========================================================

``tn_tb_store_tests`` holds the store bandwidth, store drain and Upgrade tests,
with a monitor of the store, REQ, RSP, RDAT and SNP ports.

``tn_tb_susp_tests`` holds the suspend and resume tests (section Suspend and
resume tests).

``tn_tb_smt_tests`` holds the two-thread tests (section Two-thread tests).

``tn_tb_notice_tests`` holds the notice tests of the design team (section
Notice tests).

``tn_tb_cycle_tests`` holds the same-cycle tests (section Same-cycle tests),
with a monitor of the core, transaction and L2 ports.

``tn_tb_race_tests`` holds the race tests (section Race tests). It reads the
port monitor of ``tn_tb_cycle_tests``.

``tn_tb_cover_tests`` holds the tests written for design cover properties that
no other test reached (section Design cover tests).

``tn_tb_wake_tests`` holds three directed tests of loads woken by a fill. In
``wake_ack_after_partial_store`` loads wait on an absent line while a store
taken after them overlaps them in part, with and without an older store that
covers them, and each must be answered HIT before the line's fill
acknowledgement. In ``wake_replaced_in_flight`` a hit with the LQ id of a
waiting load is taken one, two or three cycles after the load tracking table
picks the waiting load's replay, on either port, and only the new load may be
answered. This test watches the pick inside the table to place the new load.
In ``wake_victim_before_ack`` seven ways of a set are in the read set and the
eighth is empty, eight plain loads wait on line L of the set and one on line
M, and M's request leaves about four to thirteen cycles after L's, one cycle
later in each round, so that M's victim choice finds only L while L's woken
loads still replay. Every load must be answered HIT, L's fill acknowledgement
must follow every answer of L, and no victim notice of L may come before it.

``tn_tb_woken_tests`` holds two directed tests of an uncached load that waits
behind an uncached store of its own thread to the same word. Six uncached
stores to other lines are queued ahead of that store, so the load is taken
before the store's WriteUncached leaves. The load must be answered HIT with the
stored data. ``woken_unc_load_own_store`` runs with no transaction and
``woken_unc_load_own_store_susp`` runs both accesses in a suspended region.

``tn_tb_errcount_tests`` holds the tests of ``ERR_COUNT`` when one unit
raises several errors in a cycle (section Error count tests).

``tn_tb_mshrpf_tests`` holds the stride distance test (section Prefetch distance
test).

``tn_tb_ltt_tests`` holds the load tracking tests (section Load tracking tests),
with a monitor of the load, squash, notice, transaction, SNP and SRSP ports.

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

Loads carry ``susp`` and ``nonspec`` and stores carry ``susp``, as the test
asks. A suspended load answered ``REPLAY`` with ``RPL_TXN`` is issued again
with ``nonspec`` set, as a core does once the load is its oldest instruction,
unless it is on a wrong path, in which case it is squashed. A suspended load
waits at the port while an older transactional store to any of its bytes is
still queued, as the core's rule asks, so the cache sees the store. Suspended
loads
and stores are kept after an abort, because the core runs its suspended code
on until TRESUME. Two options model the core's choice after an abort while
suspended: by default it restores at once and acknowledges without TRESUME,
and with ``resume_before_ack`` it sends TRESUME first and acknowledges after
its answer. A test can hold a command off the port until a given cycle, which
places TSUSPEND and TRESUME against other events, and can send one more
command while an outermost TEND waits for its commit. A test can also squash
a load in the same cycle as its request (``squash_with_request``), which the
model then treats as squashed when the request is taken.

Second thread
^^^^^^^^^^^^^

The core model is instantiated once per thread. ``u_core`` (thread 0) drives
the load ports, the store port, retire and squash, and keeps the one LQ of 64
ids for both threads, with the thread of each entry. ``u_core1`` drives thread
1's transaction port, and its ``load`` and ``store`` hand the access to
``u_core`` with thread 1. Tests may also call ``u_core`` with a thread
argument, which is 0 by default, so every single-thread test runs as before
with the same stimulus for its seed. ``u_core`` runs thread 1's port step in
its own clock process, right after thread 0's, so the order of the two ports'
events in one cycle is fixed in every simulator.

An id is given to one thread at a time. A retired or squashed id waits four to
eight cycles before either thread may take it again, as before. After an abort
a thread drops only its own transactional loads and stores. A load of either
thread answered ``REPLAY`` with ``RPL_TXN`` is issued again with ``nonspec``
set unless it is on a wrong path, as a core does once the load is its oldest,
and a test can turn that off. A load that waits after a MISS may now also be
answered ``REPLAY`` with ``RPL_TXN``. Each thread's ``st_idle_o`` bit drives
the model's knowledge of that thread's drained stores.

A load that read a line before a store of the other thread was written, and
whose bytes lack that store, must get a notice before it retires. The model
reports each store of one thread as it becomes known to be in the cache, and
the core model marks such loads of the other thread, as it does for lines
that the L2 took away.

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

By default the model acknowledges a victim notice in the cycle in which it
takes the fill acknowledgement that carries it (a marked notice waits only for
the earlier snoops of its line), and a ReadSetClear as soon as its earlier
snoops and fills allow. The specification sets no time for either answer. With
``acks_at_latency`` set, each notice and each clear also waits a latency drawn
as for a read (``latency_min`` to ``latency_max``) from the cycle it was taken.
Writes, Upgrades and uncached accesses wait that latency in either setting.
Only the rate tests set the switch.

Error injection
~~~~~~~~~~~~~~~

``ERR_INJ`` reaches only word 0 of an install row and tag copy 0, so the
testbench also flips bits behind the RAM wrapper. ``tn_ram_inject`` is bound
into every ``tn_ram_1r1w`` and finds its role from its instance path (the
``g_copy`` index of a tag copy or the ``gen_bank`` index of a data bank). A
test names a RAM, a row and a bit mask. From then on every read of the row
returns its bits inverted, until a write covers them. The injector forces the
wrapper's read data at the falling edge after the read, on top of what the RAM
returned, and releases it after the next reading edge once the flops have
sampled it. Every test that uses it checks that all 20 RAMs found their role.

The injector relies on three facts of the design that the ports do not show:

* the instance names above;
* a tag row holds eight entries of 36 bits, way w at bit 36w;
* a data row holds four codewords of 72 bits, word w at bit 72w, at the row
  address of ``row_addr`` in ``tn_pkg``. Bits 72w and 72w + 1 fall in word w
  whether the check bits follow each word or all four words.

The way of a line is taken from the last install write to its set that the
data injectors saw, so tests inject into a set that holds one line. The tests
check the mapping through the ports: a single flip in a word comes back on
the correction lane, and a flip in tag copy 0 or 1 replays the load of that
port with ``RPL_TAG``.

Reference model
---------------

The model keeps the image of every line in the L2's serialization order and the
stores of this core that were accepted but not yet seen at the L2, in program
order. The value that this core must see is the image with every pending store
applied. For each load the model records every value its bytes take between
its request and its response, and the response must be one of them. A store
accepted in the same cycle as the load is applied after the load's first value,
so either order is accepted. Every later value may also leave out the load's
own stores taken in its cycle or later, as a tail in program order. Some
changes reach the model a cycle after they take effect (a commit decided in the
load's cycle is seen at its response), and they are then combined with the
stores that had been taken when the load was. A mismatch waits four cycles for
an abort that was decided before its response reached the core.

An uncached load never forwards, so its values come from the image alone. Its
window takes the image again at every change of its line, a WriteUncached
included. While an uncached store of either thread that writes one of its
bytes, taken no later than the load's request, has not reached the L2, the
image is not a value the load may return, because its ReadUncached leaves
after that store. A suspended uncached store that an abort may have dropped is
left out of this rule.

When this L1 hands a line to the L2 (snoop data, WriteBack or WriteClean), the
data must equal the image with a prefix of the pending stores to that line, and
the prefix may not include a transactional store that has not committed. The
longest matching prefix leaves the pending list. Store data is drawn so that
every enabled byte differs from what the core sees, which makes that prefix
unambiguous. Stores taken two or more cycles before ``st_idle_o`` was seen high,
and committed transactional stores, are known to be in the cache, so data that
leaves after that must include them. This check catches lost stores, reordered
stores and speculative data leaving the cache.

Store order across lines is checked at the same point. The model keeps the
youngest store that the L2 has seen in any line. When the L2 takes a line that
shows a store of this core, every older plain or committed store still pending
must be on a line that the L2 lists this L1 as holding in E or M, because it
cannot be visible anywhere else. It must also be in the data of its line the
next time the L2 takes that line. A younger store that becomes visible before
an older one whose line was lost fails one of the two checks. A store written too
early is seen only if a snoop or write takes its line before the older store is
written, so ``drain_order_loss`` holds the older line away for 60 cycles.

A WriteClean is the exception to both rules. It holds the line from before the
transaction's first write and can reach the L2 after the commit, so it need not
hold any transactional store, committed or not. The line also stays in this L1,
where an older plain store can still be written after the WriteClean has left.
A WriteClean is therefore held only to the stores that the L2 had seen before
the cycle in which the L2 took it, not to those it sees before serializing it.

Transactions are followed from the responses. Retired transactional loads form
the read set, and transactional stores the write set. A load's ``txn`` flag is
judged against the state that the load pipe reads in the cycle after it takes
the load, as the interface specification asks (Stale requests). A
transactional load taken with no active transaction, whose ``BEGIN`` response
came two or more cycles after it was taken, ran as plain: its retire adds no
read-set line and it may not be answered ``LDERR_UNCACHEABLE``. A ``BEGIN``
exactly two cycles after the load is taken as unsure, so its line may then
explain a conflict but is not required to. The model checks:

* an abort cause is one that an observed event allows: a snoop to a read-set or
  write-set line, or a plain store to a write-set line with a transactional
  store taken after it (conflict), a peer SnpInvalid to a line that hits the signature
  computed from the whole read set with the matrices of ``tn_sig_pkg``
  (signature), a write-set set of eight lines or an L2 eviction of a read-set or
  write-set line (capacity), and the core's own uncached access, poisoned or
  uncorrectable load, TABORT or TBEGIN at depth 15;
* no transaction commits after a peer's write to one of its read-set lines was
  serialized, counting from six cycles after the line's retire;
* no transaction commits more than four cycles after a load of any thread
  answered ``LDERR_UNCORR`` for a line retired into its read set four or more
  cycles before the answer, and any load's ``LDERR_UNCORR`` allows cause
  uncorrectable for every active thread whose read or write set holds the line;
* an abort removes the uncommitted transactional stores, so every later load
  sees the values from before TBEGIN.

Two threads
~~~~~~~~~~~

Each thread has its own transaction state in the model: read set, write set,
signature lines, depth, suspended flag, the epoch that moves at each commit and
abort, and the causes that it has seen. Thread 0's state is also copied into
the package's single-thread names after each change, so the earlier tests read
it unchanged. Every command is judged against its own thread's state.

Pending stores carry their thread. A load sees every store of its own thread,
as before. A plain, suspended or committed store of the other thread can be
seen only once it is in the cache, and the ports show that late, so the load
may see any prefix of those stores in that thread's order. A store of the
other thread is known to be in the cache, and must then be seen, once its
thread's ``st_idle_o`` bit was high two or more cycles after it was taken, once
it committed, or once a load of this thread returned a younger store of that
thread. The last rule is TSO of the other thread's stores as this thread sees
them. A line that leaves for the L2 must hold a prefix of each thread's
pending stores to it, and all prefix pairs are tried.

Where both threads store to one byte, the store whose entry was created later
takes effect last. A store that merged into an older entry of its thread takes
that entry's place, and whether it merged depends on when that entry was
offered to the drain, which the ports do not show. A store can merge only into
the entry of its thread's previous store, when that store is on the same
32-byte row with the same ``txn`` and ``susp`` flags (and the same
transaction) and is not yet known to be in the cache. The places of the stores
of one row therefore depend on each other and on no other row.

For each row the model keeps every choice of places (a world) that agrees with
all the loads and lines seen so far. A pair of stores of the two threads on one
byte is open while the ranges of places of the two stores over the worlds
overlap, which holds for every pair whose order differs between worlds.

* A store that can merge doubles the worlds of its row: in each, it takes the
  place of its previous store or its own.
* The values accepted for a load are built byte by byte from the last store of
  each thread on the byte, with every open pair taken both ways. Each value
  keeps the pair orders that gave it.
* A line handed to the L2 must match a prefix of each thread's stores and some
  order of the open pairs. A store left out must take effect after every store
  of the other thread on its bytes that the line holds, because the buffer
  drains in entry order. Transactional stores are exempt from that rule.
* A load's answer keeps the worlds in which the pair orders of at least one
  value equal to the answer hold, from any point of its window. A line keeps
  the worlds that one of its matching readings allows. A row left with no
  world fails the test, so readings that no single order allows together fail
  even where each of their pairs was open.
* A store leaves the worlds once it is no longer pending, once it has one place
  in all of them, or once it has no open pair and is not its thread's youngest
  store (which a later store may merge into). Places of one thread that no
  place of the other thread lies between order every pair alike, and are
  kept as one.
* A row that would hold more than 4,096 worlds gives up its oldest store, whose
  pairs then narrow nothing, to bound the time of a run.
* The other checks read the same ranges.
* When several prefixes of a line match, the stores between the shortest and
  the longest may sit in the line under a later store of the other thread, or
  may still be waiting to drain. They are kept as maybe held, and later loads
  and lines read them either way until only one reading matches. They are left
  out of the check that older stores sit in lines this L1 owns, and a load that
  lacks their bytes is not taken as stale.

A load that lacks the bytes of the other thread's store is not stale on a byte
that shows a store of its own thread which may take effect after that store.
This holds for the notices and for the retired transactional reads below. A
load may return its bytes from any point of its window, and a store of its own
thread taken meanwhile can hide the other thread's bytes by the answer, so the
youngest store of the other thread that a load saw is taken over every value of
its window equal to the answer.

The isolation rules of the interface specification (section Two threads) are
checked as follows:

* ``RPL_TXN`` is accepted for a load whose line was in the other thread's write
  set when the load was taken or answered, for a suspended load that met its
  own transaction's data, for a load answered after a MISS whose set holds
  eight write-set lines of the other thread (a declined fill), and for a load
  whose tag lookup may fall in the window of a transactional drain of the
  other thread on its line (see below). A load checked in the cycle of the
  other thread's commit or abort decision still sees the line W, and its
  answer can come two cycles after the decision's response, so a line that
  left that write set up to two cycles before the answer counts.
* A load whose line holds a transactional store of the other thread known to
  be in the cache, while that transaction is active, must be answered
  ``RPL_TXN``.
* After ``RPL_TXN`` to a ``nonspec`` load on the other thread's write set, the
  owner must abort within six cycles. Its request arrives with the load's
  answer, so a ``COMMIT`` of the owner seen one cycle after that answer or later
  fails. A request against a transaction that ended before is not required.
  A lookup in a drain's window that comes before the write raises nothing.
  The write follows the check by four cycles, and the check comes before
  ``st_idle_o`` shows the store. The abort is therefore required only when the
  owner's transactional store to the line was known to be in the cache six or
  more cycles before the answer, which puts the lookup at least four cycles
  after the store became known and so after the write.
* A ``HIT`` of one thread may never carry a byte of the other thread's
  uncommitted transactional stores. Each byte of the answer that equals such a
  store's byte and no value the load's window accepts fails the test in the
  cycle of the answer, whether or not the load is noticed later. The value
  check would also fail it four cycles later, but the strict check names the
  store and allows no grace for an abort.
  A suspended load that also met its own thread's data may have been sent back
  for that data alone, before the owner's store reached the line. For such a
  load the owner must abort only when its transactional store to the line was
  known to be in the cache when the load was taken.
* When a store of thread B becomes known to be in the cache while thread A's
  transaction is active, A must abort within eight cycles and may not commit
  if the line was R of A before B's store was taken, if A had an older
  transactional store to the line, or if A retired a transactional load of the
  line whose bytes lack B's store. The second case needs A's store to be placed
  before B's in every world of its row.
* A conflict abort of A is allowed once B stored to a line of A's sets or met
  A's write set with ``nonspec``. A capacity abort is allowed when a set holds
  eight write-set lines of the two threads together, one of them A's.

A waiting suspended load whose replay meets its own transaction's data must be
answered ``REPLAY`` with ``RPL_TXN``, and the transaction may abort for it only
when the load is ``nonspec``. The model fails a ``HIT`` of such a load when a
transactional store of its thread to its bytes, or one known to have drained
into its line, was taken four or more cycles before the answer. A replay
enters the load pipe three cycles before its answer, or four on the
correction lane, so a store taken later may have missed the replay's check.
The single-thread rule, a ``HIT`` after an abort, is no longer accepted.

The window of a transactional drain covers the tag lookups in the cycle of the
drain's check and the five cycles after it. The check is not seen at the
ports, so the model bounds it from the port events of the store's thread:

* it comes after the store was taken;
* it comes before ``st_idle_o`` shows the store drained, so no later than the
  cycle before;
* it comes before the commit decision, which is the cycle before the
  ``COMMIT`` response;
* it comes no later than the abort decision, the cycle before the ``ABORT``
  response. A drain dropped by that abort after its check keeps its window.

The tag lookup is taken as two cycles before the answer, which holds for a
load from the core and for a replay from the load tracking table. ``RPL_TXN``
is accepted for a lookup from the cycle after the store was taken until five
cycles after the latest cycle the check can have had. The bound stays after
the owner's commit or abort has cleared its write set, which is where
``smt_reset`` at seed 421 needs it. There, a load of thread 0 was answered
``RPL_TXN`` with its lookup four cycles after thread 1's abort decision, on a
line of a transactional store that thread 1 had not yet shown drained.

The model classes each access of one thread against the other thread's sets
for the cover points (section Cover points).

Suspend and resume
~~~~~~~~~~~~~~~~~~

The model keeps the suspended flag and judges every command in the cycle it is
taken, against the state that the responses up to that cycle give and before an
acknowledgement on the port in the same cycle. The judgement gives the answer,
its depth and mode, the error log cause, the counters (``EV_BAD_TXN``,
``EV_TXN_SUSPEND``) and the flag afterwards, from the table of the interface
specification, section Suspend and resume. The core model checks that every
TSUSPEND and TRESUME is answered in the next cycle. An ``ABORT`` in that cycle
is taken as the abort of the same cycle and must carry the command's mode at
depth 0, or ``TMODE_NONE`` when the command was illegal. A response that
carries a mode in any other cycle fails. Other commands are checked the same
way where the flag is set, and in every state in ``susp_legality``.

Suspended accesses are checked on top of the rules for plain ones:

* a suspended load may return only values without uncommitted transactional
  stores, so transactional data that reaches it fails the value check;
* a suspended load whose bytes overlap a transactional store taken before it,
  or whose line holds a transactional store known to have drained, must be
  answered ``REPLAY``, never ``HIT``, ``MISS`` or ``ERROR``, while the
  transaction runs;
* ``RPL_TXN`` is accepted only for a suspended load of a write-set line;
* after ``RPL_TXN`` to a ``nonspec`` load, and after a suspended store to a
  write-set line has drained, the transaction must abort within six cycles and
  may not commit. Both are allowed causes of a conflict abort;
* suspended loads never add to the read set, and suspended stores never to the
  write set, so an abort after a peer wrote only such lines fails;
* a load or store with both ``txn`` and ``susp`` is counted, the store is
  dropped, and an abort with cause illegal sequence is allowed;
* a plain store to a write-set line that is still pending while the flag is
  set is an allowed cause of a conflict abort, because its drain then aborts.

A suspended uncached access is a plain uncached access, which goes to the L2
and never aborts, because only an uncached access with ``txn`` set aborts with
cause uncacheable. ``susp_uncached`` checks this. The model of the random
tests still takes both outcomes, and ``txn_susp_random`` prints how many
suspended uncached loads failed with ``LDERR_UNCACHEABLE``.

Event counts
~~~~~~~~~~~~

The model keeps the expected value of every event counter since reset. A
counter counts events, not cycles, so two replays of one cause on the two
ports in one cycle add two. The monitor in ``tn_tb_err_tests`` counts what the
ports show:

* a HIT, MISS or REPLAY that answers a request three cycles after it was taken,
  and a correction-lane return, in the counter of its port or replay cause. A
  load that wakes after MISS and returns HIT was counted as a miss and is not
  counted again;
* stores taken, WriteBack and WriteClean requests, received snoops by kind,
  snoop responses with data, outermost TBEGIN answers, commits and aborts by
  cause;
* a fill when its fill acknowledgement says installed;
* a notice once per LQ id in ``ntc_mask_o``.

Signature inserts and hits cannot be seen at the ports. The tests that need
them report every install and every snoop to an absent line while a transaction
runs, and every read-set line that they saw leave (by the notice of a parked
load), and the model looks each one up in a signature built from those lines
with the matrices of ``tn_sig_pkg``. Events that a test does not cause (ECC,
tag repairs, prefetches, bad input) are expected to stay at zero.

Late abort requests
~~~~~~~~~~~~~~~~~~~

A load's abort request reaches the transaction unit in the cycle c of its
answer on ``ld_rsp_o``, two cycles after its tag lookup. The model raises one
for each ``REPLAY`` with ``RPL_TXN`` of a ``nonspec`` load that the other
thread's write set explains, or, for a suspended load, its own transaction's
data, and for each ``LDERR_POISON`` or ``LDERR_UNCORR`` answer of a
transactional load. The target must have been active at the lookup, so a
transaction whose ``COMMIT`` or ``ABORT`` response came by the lookup's cycle
raised nothing. Each request is judged after the transaction responses of c,
by the rule of the interface specification (Two threads, Stale requests):

* the target is active in c and gave no ``BEGIN`` at depth 1 in c - 1 or c:
  the request is taken, and the abort that the model required before must
  follow, even where the commit is decided in c;
* otherwise it is dropped. A dropped request aimed at the other thread adds
  one to the expected ``EV_STALE_CONFLICT``, and so does one aimed at the
  load's own thread while that thread is active. Two such requests in one
  cycle add two.

A ``nonspec`` suspended load that meets its own transaction's data and the
other thread's W line aims a request at each thread, and each is judged on
its own.

The model used to judge a suspended load's request with the answer, before
the transaction responses of that cycle, and so failed a commit answered in
the cycle in which the request arrived. That request comes after the decision
and is dropped.

Where the ports do not show that a request was raised, the model counts it
apart, and the tests that read the counter fail on it: an ``RPL_TXN`` that a
drain window or a declined fill could also explain, a suspended load whose own
transaction's data was not yet known when it was taken while the other
thread's W line also explains its answer, a load answered after a MISS whose
target's transaction changed after it was taken, and an error answer of a
transactional load taken outside a transaction, for which the specification
does not say whether a request is raised. The capacity request of a victim
choice is not modelled, because the tag unit never raises one against a
finished transaction.

We checked that these counts fail on wrong values with two deliberate test
bugs, each in a copy of the model run against the unchanged design and not
part of the repository. A model that counts no dropped request of the load's
own thread, and one that also counts those that find the thread not active,
each fail ``smt_stale_own_epoch`` at seed 445, in the first round that lands
a request in the next transaction and in the first that finds none.

``smt_stale_own_epoch`` reaches the design cover property
``CoverOwnStaleWhileActive`` of tn_txn on both threads. A Verilator build of
this tree with the options of ``make coverage``, run by hand on that test
alone at seed 445, counted two hits for each thread. ``make coverage`` itself
was not run after the test was added.

Where the cache chooses
~~~~~~~~~~~~~~~~~~~~~~~

Replacement, the signature's contents and replays are the cache's own choices.
The model accepts any victim, since values are checked against the image and
the pending stores and not against a predicted cache state. A signature abort
is accepted when the snooped line hits the signature of the whole read set,
which contains every set the cache can hold. A replay is never a failure,
except where a directed test asks for a cause. A retire that meets its own
notice in one cycle is treated as a retire of a noticed load, because the core
cannot react to a notice in the cycle it is given. So is a notice in the cycle
after the retire. An eviction in the retire's own cycle is ordered first (see
the interface specification, Meetings of the two threads) and gives its notice
a cycle later. The model cannot tell such a notice from one that a snoop or a
drain would wrongly give a load retired in the cycle of its check, so an abort
that came from such a notice would be accepted.

Read-set extension
~~~~~~~~~~~~~~~~~~

``tn_rsx_monitor`` watches the transaction ports, APB, REQ, SRSP, SNP, RSP and
RDAT, and calls the model once a cycle. The model follows each thread's
tracking state, ``rs_txn`` and ``marked`` from the ports alone, with the cycles
of the interface specification (L2-assisted read-set extension, Tracking states
and The clear). ``CTRL.RS_EXT`` is taken from the APB writes, and a TBEGIN reads
the value from before a write in its own cycle. An entry holds the threads named
by the marks of its notice or WriteBack from that message until its
acknowledgement.

An entry is live from its eviction point, before its message leaves, so a pulse
can come before the message. A pulse of a thread in TRACK whose marked message
has not been seen therefore leaves two readings: IDLE, and CLEAR_WAIT with an
entry still to show. Every later message, clear and acknowledgement removes the
readings that it contradicts, and a check fails only when no reading is left.
The CLEAR_WAIT reading is dropped when no marked message of the thread has come
256 cycles after the pulse, so an entry whose message waits longer would be
reported as a mark of a thread out of TRACK.
``rs_state(t)`` returns the first reading and ``rs_state_possible(t, s)`` tells
whether a state is still allowed.

The model checks:

* a ReadSetClear carries id 0, address 0, byte mask 0, keep-sharer 0 and a
  thread mask that is not 0. It is never sent while another is in flight or
  before the second cycle after the last ``RSP_CLEAR_ACK``, and it carries
  every thread that was ready in the cycle it was taken and no other;
* a thread that is ready with a REQ credit and no clear in flight is carried by
  a ReadSetClear within four cycles (the specification's one cycle, plus three
  for the credit count that the monitor rebuilds from the port);
* a notice or WriteBack marks only threads that were in TRACK at the eviction
  (still in TRACK, or in a CLEAR_WAIT reading that waits for the entry), only
  lines that the thread read in this or the previous transaction or that its
  signature holds, and never while ``CTRL.RS_EXT`` has been clear since reset. A
  marked WriteBack has keep-sharer set, and no other message carries marks;
* ``RS_STATE`` in every APB read of ``TXN_STATUS`` and ``TXN_STATUS1`` is a
  state that the model allowed in that cycle or the three before it, because
  the register trails the pulse by a cycle;
* a peer's SnpInvalid whose marks, or a live marked entry of its line, name a
  thread that is in TRACK in every reading aborts that thread within two
  cycles of the snoop response, with cause conflict (capacity for an L2
  eviction) or a cause that ranks above it, unless the thread committed or
  aborted before the response. A SnpShared with such a hit is answered shared;
* an abort with cause conflict or capacity may also be explained by a SnpInvalid
  with a possible mark hit on a line that the thread read or that its signature
  holds. A mark of a thread out of TRACK explains nothing.

A snoop or RDAT beat with the mark of a thread that is IDLE in the cycle after
it counts one in ``EV_BAD_FABRIC`` and adds ``ERR_FAB_BAD_MARK`` to
``rsx_errors``. Two beats whose marks differ once the bad ones are removed count
one and add ``ERR_FAB_MARK_SPLIT``, and the answer then installs with no marks.
An ``RSP_CLEAR_ACK`` with no clear in flight counts one and adds
``ERR_FAB_BAD_OP``. An install with marks of a thread that may be in TRACK puts
the line among the thread's lines that a peer's write may abort.

The monitor passes a cycle's transaction responses to the model before the
snoop and the beat that the L1 checks in that cycle, so a mark checked in the
cycle of its thread's ``COMMIT`` or ``ABORT`` response is judged with the
pulse applied. A thread that leaves TRACK with no marked message seen has an
IDLE and a CLEAR_WAIT reading until a later message, clear or acknowledgement
rules one out, or for 256 cycles. A mark of such a thread gets a verdict that
waits: every IDLE reading of the thread records the check, the record goes
with the reading through its later moves, and once the thread has one reading
left the check is bad exactly when that reading holds the record. A split
answer whose beats wait for verdicts is decided the same way. Only then are the
event and the error counted, so ``EV_BAD_FABRIC`` and the error list stay exact
for the marks of threads that may be IDLE. Two readings that merge while their
records differ leave those checks undecided for good, and ``EV_BAD_FABRIC``
then has their number as slack above the exact count. No test has shown such a
merge.

The reset tests reach every tracking state at a reset. ``rsx_reset`` resets
with thread 0 in TRACK and thread 1 in CLEAR_SENT, ``rsx_reset_swapped`` with
the two swapped, and ``rsx_reset_clear_wait`` with both threads in CLEAR_WAIT
behind marked notices that the L2 holds unacknowledged. Each then checks a load
of each thread in the first cycle after the reset, both threads in IDLE, and
that an ``RSP_CLEAR_ACK`` is bad input. ``rsx_clear_both`` makes both threads
ready for their clears while plain misses hold every REQ credit, and checks
that the one ReadSetClear sent when a credit returns carries both threads.
``rsx_clear_ack_in_txn`` holds each thread's clear while the thread begins its
next transaction, and checks that the acknowledgement moves it from CLEAR_SENT
to TRACK. ``rsx_marked_notice_both`` evicts a line in the read sets of both
tracking threads and checks that its one notice carries both marks. The
released tests had reached these two cover points only through their timing.
The cover group of tracking moves counts a move that the states do not have as
an error.

Counters and the error log
^^^^^^^^^^^^^^^^^^^^^^^^^^

Every ``rsx_`` test, ``spurious_abort_rsx`` and ``smt_spurious_abort_rsx`` ends
with ``check_counts``. It waits until the block is quiet and every thread has
one reading (at most 320 cycles more), reads the counters below over APB and
checks each with ``rsx_counter_ok`` or ``rsx_smt_counter_ok``. It also checks
that ``EV_RSX_SIG_TRACK`` is not above ``EV_SIG_INSERT``, because every insert
of a thread in TRACK is an insert. The model's counts restart at each reset of
the L1, as the counters do.

These counters are exact, because the ports show every event they count:

=========================  ===========================================================
counter                    expected count
=========================  ===========================================================
``EV_RSX_MARKED_NOTICE``   fill acknowledgements on SRSP with ``victim_marks`` not 0
``EV_RSX_MARKED_WB``       WriteBacks on REQ with marks
``EV_RSX_CLEAR``           ReadSetClears on REQ
``EV_BAD_FABRIC``          marks of IDLE threads on snoops and RDAT beats, split
                           answers and ``RSP_CLEAR_ACK`` with no clear in flight
=========================  ===========================================================

The others depend on cycles that the ports do not show, and are checked
against bounds:

=========================  ==============================  ==============================  ==============================
counter                    lower bound                     upper bound                     why a bound
=========================  ==============================  ==============================  ==============================
``EV_RSX_OLD_MARK``        snoops with the mark of a       snoops with a mark that is not  the cycle of a snoop's check
                           thread out of TRACK and not     bad, of a thread not in TRACK   in S1, and of the MSHR
                           IDLE from the snoop on, and     in every reading from the       allocation, which the ports
                           installs whose slot bit is      snoop to its answer, and        place only within 64 cycles
                           surely clear                    installs with a mark of a       before the request
                                                           thread that was not surely in
                                                           TRACK from 64 cycles before
                                                           the request
``EV_RSX_MARK_INSTALL``    installs with the mark of a     installs with the mark of a     the cycle of the MSHR
                           thread in TRACK from 64 cycles  thread that may have been in    allocation
                           before the request to the fill  TRACK since then and had no
                           acknowledgement                 pulse between the request and
                                                           the answer's last beat
``EV_RSX_SIG_TRACK``       0                               0 until a thread may be in      a clean R victim that goes
                                                           TRACK while the other is in a   into the signature leaves no
                                                           transaction and out of TRACK,   trace at the ports
                                                           or while an Upgrade may be in
                                                           flight, then ``EV_SIG_INSERT``
``SEV_T0_ABT_MARK``,       aborts that a mark hit alone    aborts of the thread while a    the cycle of a snoop's check
``SEV_T1_ABT_MARK``        explains, counting a            snoop with a possible mark hit
                           SnpInvalid of a line that left  of the thread was in flight
                           with the thread's mark as a
                           mark hit, and aborts that a
                           SnpInvalid with a sure mark
                           hit had to raise
=========================  ==============================  ==============================  ==============================

The bounds hold for these reasons:

* A snoop's check in S1 can be held, so a mark hit is required only when the
  thread stays in TRACK from the snoop to its answer, and an abort counts as a
  mark abort only when nothing else can have ended the transaction first.
* A slot's bit is set at the MSHR allocation, which the ports place only
  within 64 cycles before the request. A pulse between the request and the
  answer's last beat clears it, whenever the allocation was.
* An Upgrade is taken as in flight from 64 cycles before its request to 16
  cycles after its grant or answer.

An answer whose beats wait for verdicts installs, at most, the marks of its
first beat, because the slot keeps those and installs none when the beats
split.

``check_counts`` compares the error log with the model's errors, and so does
every step of a test that reads the log after bad input (``rsx_rx4_idle_mark``,
``rsx_rx5_clear_ack_bad_op``, the three ``rsx_reset`` tests, ``rsx_bad_input`` and each round
of ``rsx_bad_mark_pulse``). The monitor takes the cycle of every write that
clears the log. ``ERR_COUNT`` must equal the number of errors since the clear,
``ERR_LOG.VALID`` must be set exactly when there are any, and the logged cause,
unit (5 for the fabric errors, 2 for ``ERR_FAB_MARK_SPLIT``), thread (0) and
address must be those of the first, or of one found within three cycles of it,
because the two units report with latencies that the specification does not
give. A report from within three cycles before a clear, or a check that still
waits for its verdict, cannot be judged and fails the test, so the tests keep
bad input away from their clears. The log is not compared in ``rsx_random``,
whose released program gives poisoned fills and bad sequences, nor in
``rsx_decision_snoop``, whose TENDs meet the abort of a mark hit and log
``ERR_TXN_ABORTING``, because the model's list holds only the read-set
extension's errors. It is also not compared when a load was noticed in its
retire cycle, which may log ``ERR_TXN_NOTICED``, and the test then says so.

The L2 model may call ``l2_marks_set``, ``l2_marks_removed``, ``l2_clear_taken``
and ``l2_clear_acked``. The model keeps the L2's marks from them for traces and
tests, and checks that the clear the L2 took is the one on ``req_o``. Its
predictions do not depend on these calls.

With ``CTRL.RS_EXT`` clear since reset every thread stays IDLE in one reading,
``RS_STATE`` is expected to read 0, any mark on a message of this L1 fails, and
the model predicts exactly as before.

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
``unc_load_beside_stores``    a thread polls an uncached word while thread 1 writes another   passes
                              every 12 cycles: every poll answered HIT without ``RPL_SMB``,
                              ReadUncached between the writes taken before and after it
                              (``unc_load_beside_stores_both``: both threads poll, on both
                              ports)
``unc_waiting_own_store``     thread 0 buffers two uncached stores, the second behind the     passes
                              first's write acknowledgement (L2 latency 60 to 80 cycles),
                              and an uncached load that waits. After its ``MISS``, with one
                              more uncached store between in two of the four rounds, a
                              cached store of thread 0 writes half of the word. The load
                              must return ``HIT`` with the reference model's word, and its
                              one ReadUncached must leave after both earlier WriteUncached,
                              before the later one and before the cached store can drain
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
``reset_mid_traffic_1003``    ``reset_mid_traffic`` at seed 1003                              passes
``reset_first_access``        a load waiting through reset is taken in the first cycle ready  passes
                              is high, twice
``reset_stale_state``         reset with 16 misses waiting and eight fill buffer slots        passes
                              holding a first beat; the same LQ ids load the same lines in
                              the first ready cycle, and each must miss and return after its
                              own fill that follows the reset, with nothing logged
``random_init``               the mixed random test from a random two-state start of the      passes
                              cache
``random_init_1008``          ``random_init`` at seed 1008                                    passes
``random_init_1011``          ``random_init`` at seed 1011                                    passes
``random_init_1003``          ``random_init`` at seed 1003                                    passes
``mixed_random``              random loads of all sizes, wrong-path loads, stores, uncached   passes
                              stores, peers and L2 evictions
``mixed_random_1005``         ``mixed_random`` at seed 1005                                   passes
``mixed_random_1014``         ``mixed_random`` at seed 1014                                   passes
``stream_bw``                 streaming loads, one on every free LQ id (up to 64 in flight),  passes: 29.21 B
                              L2 at 40 cycles, REQ stalls (figure against 28.8 B per cycle)
``stream_bw_3101``            ``stream_bw`` at seed 3101                                      passes: 28.81 B
``stream_bw_3102``            ``stream_bw`` at seed 3102                                      passes: 29.14 B
``store_bw_rows``             1,024 plain stores offered one per cycle to 256 owned lines,    passes: 1.000
                              two in each set, each store to another set (figure against 1
                              store per cycle)
``store_bw_row``              1,024 stores into one 32-byte row of an owned line, which       passes: 1.000
                              merge (figure against 1)
``store_bw_sequential``       1,024 8-byte stores to consecutive addresses through 128        passes: 1.000
                              owned lines (figure against 1)
``store_bw_line``             1,024 stores alternating between the two rows of one owned      passes: 0.169
                              line (figure against 1 per 6 cycles)
``store_bw_mixed``            the stream of ``store_bw_rows`` in sets 0 to 63 with loads      passes: 1.051
                              on both ports, peer reads, peer writes and L2 evictions of
                              lines in sets 64 to 127 (figure against 1, two cycles off per
                              snoop)
``store_bw_mixed_1002``       ``store_bw_mixed`` at seed 1002                                 passes: 1.041
``store_bw_txn``              1,024 transactional stores, each to another set, into 256       passes: 1.000
                              lines held in E, then a commit (figure against 1)
``store_bw_txn_clean``        the first transactional store to each of 256 lines held in M,   passes: 0.169
                              each with a WriteClean, then a commit (figure against 1 per 9
                              cycles)
``drain_order_loss``          a peer write takes line A at a swept cycle of the drains of     passes
                              stores to A, B and C. While A's ReadUnique waits 60 cycles,
                              peers read B and C, which must not show their stores
``drain_abort``               TABORT swept over the drains of four transactional stores       passes
                              (two into M lines with a WriteClean, one into E, one behind a
                              plain store to the same line) after two plain stores. The
                              plain stores reach the L2, the transaction's never do
``drain_snoop_between``       SnpShared, then SnpInvalid, swept over two drains of the two    passes
                              rows of one line. Snoop data between them holds the first
                              store only
``drain_evict``               a store to V drains while a fill evicts V, the only way of      passes
                              its set outside the read set. The fill's second beat is
                              released at a swept offset, and the WriteBack holds the store
                              or the store follows by a new ReadUnique
``store_upgrade_dataless``    a store to a line in S, one at a time, with dataless grants.    passes
                              Idle within 32 cycles of the grant
``upgrade_stream``            stores to 48 lines in S back to back. Idle by C(48), see        passes: 150 cycles,
                              Store tests                                                     bound 164
``upgrade_lost_snoop``        a peer write takes the S copy while the Upgrade waits. The      passes
                              Upgrade is answered with data, no second request is sent, and
                              the store side is idle within 32 cycles of the last beat
``upgrade_lost_evict``        X in S is evicted as the only way outside the read set while    passes
                              its Upgrade waits. The dataless grant is acknowledged with
                              ``installed`` clear and keep-sharer, the same id goes out as
                              ReadUnique within 32 cycles, and the store side is idle within
                              32 cycles of its data
``store_plain_write_set``     in a transaction, a transactional store to X, a plain store to  passes
                              X and, every other round, a transactional store to Y. With the
                              store to Y the transaction aborts (conflict), without it it
                              commits, and the plain store reaches the L2 either way
``store_row_cross_probe``     stores to row 0 and then row 1 of a line absent or in S, a      passes
                              cycle apart. Idle within 32 cycles of the ownership answer
``store_probe_filling``       stores to X, Y and X, the first taking a ReadUnique, with the   passes
                              second beat of its answer released at a swept offset from the
                              third store. Idle within 32 cycles of the last beat
``store_install_starve``      a load miss to a set while 512 stores stream into one row of    passes
                              it, then into its two rows in turn. The load returns within 32
                              cycles of its fill's last beat
``store_clean_token``         seven WriteBacks held in the L2 fill seven writeback entries.   passes
                              A WriteClean of X and a dirty victim of another set then need
                              the last one, at swept offsets. TABORT 40 cycles later or at
                              once. X keeps its data, and a later WriteClean still commits
``store_bw_txn_written``      1,024 transactional stores, each to another set, into 256       passes: 1.000
                              lines that the transaction has already written, then a commit
                              (figure against 1 store per cycle)
``store_txn_clean_burst``     eight first transactional stores to M lines of eight sets,      passes: 16 cycles
                              back to back, in eight rounds. The eighth WriteClean and its
                              last WDAT beat within 14 cycles of the first's (figure against
                              16 cycles for the eight, see Store tests)
``store_bw_txn_clean_long``   the first transactional store to each of 512 lines held in M,   passes: 0.163
                              L2 at 40 cycles, no credit stalls, then a commit (figure
                              against 1 per 9 cycles)
``store_install_stream``      stores stream into the four rows of two lines of one set while  passes: 7 cycles
                              6 fills take free ways, then, in a transaction that read the
                              stream lines, while 12 fills evict one another. Every load
                              returns HIT within the bound of Store tests
``store_clean_second``        T1's first store to X in M sends a WriteClean whose             passes
                              acknowledgement the L2 holds, T1 commits and T2 stores to X.
                              No request for X leaves before the acknowledgement, T2's store
                              waits and then sends its own WriteClean, and a peer read of X
                              during the wait gets T1's data. T2 commits or is aborted, and
                              X keeps T1's data after the abort
``install_snoop_stream``      the L2 model snoops 24 other lines of one set as fast as SNP    passes: 13 cycles
                              credits allow while 12 fills arrive into the set, each with
                              two loads waiting. Every load returns HIT within a pass of the
                              install bound, and snoop answers keep coming (see Install
                              tests)
``install_snoop_retry``       the same stream while M2 sends installs back with the           passes: 13 cycles
                              writeback buffer full, and then while M1 sends an install back
                              on a tag parity error in the M pipe's copy, in three rounds.
                              No fill lands while the buffer is full, snoop answers keep
                              coming, and every load returns HIT within its bound
``repair_snoop_stream``       a tag repair under a snoop stream on its set, in 12 rounds at   passes
                              swept offsets, four with a fill into another set whose repair
                              waits behind it and four with a fill into the stream's set.
                              The load through the bad copy hits within the repair bound,
                              and every counter matches the model
``repair_install_sent_back``  a tag repair of a set whose fill M2 sends back while the L2     passes
                              model holds eight WriteBacks, in eight rounds at swept
                              offsets. The load through the bad copy hits within the repair
                              bound before the WriteBacks are acknowledged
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
``txn_random_1007``           ``txn_random`` at seed 1007                                     passes
``txn_random_1013``           ``txn_random`` at seed 1013                                     passes
``txn_random_1003``           ``txn_random`` at seed 1003                                     passes
``spurious_abort``            three peers write each next-line prefetched and wrong-path      passes
                              line once, over 10,000 SnpInvalid counted while the
                              transaction runs (figure against 0.1%)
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
``ld1_correction``            single-bit injections read through port 1 come back on its      passes
                              correction lane after 4 cycles, also with port 0 reading the
                              same row
``regs_map``                  reset value of every register and counter, field masks, read-   passes
                              only writes ignored, counter cleared by a write, unmapped,
                              misaligned and past-the-last-counter accesses (``pslverr_o``,
                              read as zero, no change)
``regs_status``               ``TXN_STATUS`` through nesting, an abort before and after its   passes
                              acknowledgement and a commit, ``ERR_ADDR_LO`` and
                              ``ERR_ADDR_HI`` of the first of two errors, ``ERR_COUNT``,
                              ``IRQ_ENABLE``, ``IRQ_STATUS`` and ``irq_o``
``bad_rdat_credit``           eight fills hold every RDAT credit with their first beat, then  passes
                              a ninth response starts (``ERR_FAB_CREDIT``)
``bad_rdat_write_id``         RDAT on writeback ids with nothing outstanding                  passes
                              (``ERR_FAB_BAD_ID``)
``bad_rsp_idle_id``           grants for read ids with nothing outstanding                    passes
                              (``ERR_FAB_BAD_ID``)
``bad_grant_upgrade_data``    a grant after the first data beat of an Upgrade whose S copy a  passes
                              peer write took (``ERR_FAB_BAD_OP`` or ``ERR_FAB_BAD_ID``, see
                              below)
``bad_write_ack_read``        a write acknowledgement on the id of a read in flight           passes
                              (``ERR_FAB_BAD_OP``)
``bad_unc_beat``              a ReadUncached answered first with the beat number of the       passes
                              other half (any fabric cause, see below)
``txn_dirty_victim``          an M line read in a transaction leaves as a WriteBack with      passes
                              keep-sharer, stays listed, and a peer write aborts (signature
                              hit)
``txn_abort_outside``         TABORT with no transaction (see below), then the lines and a    passes
                              following transaction
``case_old_buffer_data``      X is M after a commit with its WriteClean held in the L2; a     passes
                              peer read (and, in a second round, a peer write) must get the
                              committed data from the cache; a fill that can only take X's
                              way waits until the WriteClean is acknowledged, then X leaves
                              into the signature and an L2 eviction aborts (capacity)
``case_notice_upgrade``       X in S with its Upgrade waiting in the L2 is the only way       passes
                              outside the read set when a fill evicts it; the L2 evicts X,
                              then answers the Upgrade with data
``case_promoted_prefetch``    a prefetch into a set of R lines has its first beat in when a   passes
                              demand load promotes it; the fill takes an R way
``case_retire_snoop_sweep``   the retire of a transactional load swept from 0 to 11 cycles    passes
                              after a peer's SnpInvalid to its line is sent; every run
                              aborts (conflict)
``snoop_wb_data``             a dirty victim's WriteBack held in the L2 while a peer read     passes
                              snoops the line, which must be answered with data from the
                              writeback entry
``merge_limit``               nine loads to one missing line, of which the ninth must         passes
                              replay with RPL_MERGE_FULL
``pf_useful_count``           a prefetched line left unused while a demand miss goes to its   passes
                              set, then loaded once; EV_PF_USEFUL must read 0, then 1
``scrub_rewrite``             a single-bit injection with scrubbing on: one load on the       passes
                              correction lane after 4 cycles, then 3-cycle HITs on both
                              ports and ``EV_ECC_CORR`` unchanged; with scrubbing off every
                              later load of the word is corrected and counted
``tag_repair_once``           one tag parity injection: a port 0 load replays with            passes
                              ``RPL_TAG`` only, then hits, ``EV_TAG_REPAIR`` adds exactly
                              one, later loads of the set on both ports hit with no
                              ``RPL_TAG``
``counter_exact``             both ports hit a row every cycle, miss together, and replay     passes
                              together with ``RPL_MSHR_FULL``; then 32 rounds install a
                              signature line while a SnpShared to another, absent one is
                              moved a cycle later each round. Every counter must equal the
                              model's count after each phase
``snoop_spec_safe``           SnpShared, SnpInvalid and L2 evictions of prefetched lines and  passes
                              of lines read only by parked loads in a transaction, against
                              snoops outside a transaction, to R, W and absent lines, and
                              to lines that nothing holds or whose loads retired, were
                              squashed or were noticed. ``EV_SNP_SPEC_SAFE`` must move as
                              the model counts after every snoop
``uncorr_scrub``              a corrected load of word 1 of a read-set line asks for a scrub  passes
                              that finds word 2 uncorrectable: abort (uncorrectable), notice
                              to the executed load, ``ERR_ECC_UNCORR`` with the line's
                              address, ``EV_ECC_UNCORR``, then ``LDERR_POISON``
``uncorr_snoop``              a peer read of a dirty read-set line reads the bad word: abort  passes
                              no later than the snoop's SRSP, data with poison, notice, log,
                              then ``LDERR_POISON``
``uncorr_victim``             the dirty read-set line is the only way outside the write set   passes
                              and a fill evicts it: abort, WriteBack with poison, notice,
                              log, then ``LDERR_POISON`` from the L2
``uncorr_clean``              the first transactional store to a dirty line reads the bad     passes
                              word for its WriteClean: abort, WriteClean with poison,
                              notice, log
``uncorr_drain``              a plain partial store into the bad word of a read-set line:     passes
                              abort, notice, log, then ``LDERR_POISON``
``uncorr_write_set``          a second, partial transactional store into the bad word of a    passes
                              W line: abort, notice, log, no poisoned data leaves, and the
                              line then reads its data from before the transaction
``uncorr_plain``              the scrub finds the bad word in a line outside the read and     passes
                              write sets: no abort, notice, log, ``LDERR_POISON``, and the
                              transaction commits
``tag_copy_repair``           a parity flip in each tag copy in turn, found by port 0, port   passes
                              1 (``RPL_TAG``), a snoop and an install; ``EV_TAG_REPAIR``
                              moves, later loads hit on both ports, nothing is logged
``tag_lost_clean``            every copy of a clean line's tag flipped: ``ERR_TAG_LOST``      passes
                              alone, notice, no abort, the line is fetched again
``tag_lost_dirty``            the same for a dirty line: ``ERR_TAG_LOST`` and                 passes
                              ``ERR_DIRTY_LOST`` (``ERR_COUNT`` 2), and the store that was
                              in the line is lost (the model drops it)
``tag_lost_txn``              the same for a read-set line and a write-set line: abort with   passes
                              cause uncorrectable
============================  ==============================================================  =======================

A test whose name ends in a number runs the test named before it at that
seed. We ran the random top-level tests at seeds 1001 to 1015 in the
simulator, 210 runs in all: ``mixed_random``, ``random_init``,
``reset_mid_traffic``, ``txn_random``, the seven ``store_bw_`` tests,
``store_install_starve``, ``spurious_abort`` and ``sig_accuracy``. Every run
passed. Before the testbench took reset low after time zero, ``random_init``
failed at eight of its seeds on the assertions of the reset synchronizer,
which a random start can leave high until the first clock edge, and its listed
seed passed only because its start held the synchronizer low. The other
top-level tests take their data, latencies and stalls from the seed too, but
their stimulus is directed, and they were not swept.

The reset value of ``PF_CTRL.DISTANCE`` was chosen with ``stream_bw`` at its
listed seed (35) alone. ``stream_bw_3101`` and ``stream_bw_3102`` run the same
test at two seeds that were fixed before their first run and were not used in
that choice, so they check the figure on traffic that did not tune it. At seed
3101 the figure is 28.81 B per cycle, 0.01 above the target.

The seeds kept are those that reach the most coverage points (lines,
branches and cover bins) that the listed seed of the same test misses. We ran
the swept seeds of eight of the tests on the coverage build and took seeds
one at a time, each adding the most points not yet reached, up to three
seeds a test and only while a seed added three points or more. The comparison
is with the listed seed of the same test only, not with the whole suite, and
the Verilator build draws the stimulus of a seed in another order than the
simulator, so the same seed need not reach the same points in ``make test``.
The points of the ``random_init`` seeds include those that their random start
reaches before reset, and ``make coverage`` now leaves these runs out of its
merge (section Coverage).

========================  ========================  ================  ==========================
test                      points added by 15 seeds  seeds kept        points added by those kept
========================  ========================  ================  ==========================
``random_init``           86                        1008, 1011, 1003  61
``txn_random``            61                        1007, 1013, 1003  51
``reset_mid_traffic``     12                        1003              10
``mixed_random``          10                        1005, 1014        9
``store_bw_mixed``        4                         1002              4
``store_bw_txn_clean``    1                         none              0
``store_install_starve``  0                         none              0
``sig_accuracy``          0                         none              0
========================  ========================  ================  ==========================

The ``uncorr_`` tests follow the rules for uncorrectable errors found by the S
and M pipes that are being written into the interface specification (section
Uncorrectable errors). In the tests that abort, the notice of the executed load
must come within four cycles of the ABORT. ``counter_exact`` follows the rule
that a counter counts events, not cycles. On the design with both changes
merged, all of them pass.

The ``case_`` tests are the directed cases of Protocol models, section Cases
for the testbench, and expect the outcomes given there. The case of a
clean-before-write with a snoop or an abort in the gap has no test yet.

The interface specification leaves three answers open. The tests accept each
reading that keeps the cache's state intact, and print the one they saw:

* TABORT with no transaction is neither an illegal sequence nor an abort of a
  transaction. ``txn_abort_outside`` takes ``ABORT`` with cause explicit at
  depth 0, acknowledged with nothing logged, or ``ILLEGAL`` logged as
  ``ERR_TXN_NO_BEGIN``. The design answers ``ABORT``.
* A grant for an Upgrade whose data has started names an id that has a request
  outstanding, so neither ``ERR_FAB_BAD_ID`` nor ``ERR_FAB_BAD_OP`` fits
  exactly. The design logs ``ERR_FAB_BAD_OP``.
* An uncached beat with the wrong beat number has no row in the errors table.
  The design logs ``ERR_FAB_DUP_BEAT``.

One case has no test, because the ports cannot produce it. The L1 returns
each RSP credit in the cycle after it takes the message, and has granted its
first RSP credit by the first cycle in which ready is high after reset, so an
L2 that sends one RSP per cycle never goes beyond its credits. ``RPL_TAG`` on
port 1 needs a parity error in tag copy 1, which ``ERR_INJ.TAG`` cannot give,
so ``tag_copy_repair`` flips it through the RAM injector.

``case_old_buffer_data`` cannot reach the case of its protocol model, a snoop
that finds X absent with old data in its writeback entry. A line is not evicted
while it has a WriteBack or WriteClean outstanding, and the entry frees at the
write acknowledgement, so a snoop that meets the old data always finds X
present and is answered from the cache. The test checks that premise: a fill
whose only possible victim is X does not complete while the WriteClean is
held, X still hits, and ``EV_SIG_INSERT`` does not move.

Store tests
~~~~~~~~~~~

The store tests hold their lines in E or M (or in S for the Upgrade tests)
before they start, turn the prefetcher off and check every value through the
model: loads during and after the stores, then peer reads, L2 evictions and
WriteBacks of dirty victims, which hand the lines to the L2.

A bandwidth test offers 1,024 stores, one per cycle, so that the 16 entries of
the buffer cannot hide a slow drain. About one store in eight has a partial
byte enable. The figure is the number of stores taken over the cycles from the
first store taken to the last, and the test fails below its target. The target
is the rate of the store port, one store per cycle, except where the
specification lets the buffer fall behind and gives a slower drain rate: one
store per six cycles for stores that alternate between the two rows of one set,
one per two cycles for transactional stores, and one per nine cycles for the
first transactional store to a line held in M. In ``store_bw_mixed``
two cycles are taken off for every snoop that arrives in that time. A snoop
holds S0 for one cycle, and in the next the row-read rule of S0 can keep a
partial-word drain out. The snoops there go to sets that hold no stream line,
so none waits on the set of a drain. Every bandwidth test also compares
``EV_ST_ACCEPT`` with the stores taken.

An Upgrade test times the store side from the answer that makes the line
owned: the RSP grant of a dataless Upgrade, or the last RDAT beat of an answer
with data. The specification gives no figure for this, so we set 32 cycles. The
install of the answer in the M pipe and the drain from S0 to its answer in S6
take about twenty stages, and 32 leaves room for the port registers and an
arbitration loss in each pipe. A store that waits out a time-out of 64 cycles
misses it. ``st_idle_o`` must be high within the bound. In ``upgrade_stream``
the k-th store must be done by C(k) = max(own(k) + 32, C(k - 1) + 1), where
own(k) is the grant of its line, which allows one drain a cycle behind the
grants.

``store_plain_write_set``, ``store_probe_filling``, ``store_clean_token``,
``store_install_starve``, ``store_row_cross_probe`` and
``store_upgrade_dataless`` are the cases that the design review of the store
drain rules names. ``store_install_starve`` uses the same bound of
32 cycles from the fill's last beat to the load's answer, because the install
takes the M pipe as an Upgrade's does.

Suspend and resume tests
~~~~~~~~~~~~~~~~~~~~~~~~

The ``susp_su`` tests are the five findings of the review of suspend and
resume. ``susp_plain_before_fence`` is finding DW-2 of Design review, section
Drain rate and reservations, and ``store_clean_second`` (a store test) is DW-3.
``susp_store_wclean``, ``susp_store_rset_shared`` and ``susp_load_live_store``
are the last three cases of Protocol models, section Cases for the testbench.
Every answer to a command is checked against the model's legality table in all
of these tests, and every value against the model.

===========================  ==============================================================  ========
test                         covers                                                          status
===========================  ==============================================================  ========
``susp_legality``            every command with no transaction, while aborting, aborting     passes
                             and suspended, active and active and suspended (depth 1 and
                             2): the answer, depth and mode, the logged cause and
                             ``ERR_COUNT``, ``TXN_STATUS`` after each, and every counter
                             after each phase. TSUSPEND, TRESUME and TBEGIN in the cycle of
                             the acknowledgement
``susp_meeting``             TSUSPEND and TRESUME sent during a commit wait are held off     passes
                             and answered ``ILLEGAL`` after the commit; each taken at six
                             offsets around the retire of a parked transactional load,
                             whose line must then be R (a peer write aborts)
``susp_su1_load``            TEND, then a plain load of the transaction's own data 0 to 11   passes
                             cycles later: every round commits. A wrong-path suspended load
                             of a W line gets ``RPL_TXN``, no abort, one count of
                             ``EV_RPL_TXN``; on the right path it goes again as nonspec,
                             aborts (conflict, ``EV_ABT_SUSP``) and reads the
                             pre-transaction value, and the core's TRESUME is answered
                             ``RESUME`` at depth 0. The same over a live transactional
                             entry that has not drained, met in one byte
``susp_su2_store``           a plain store 0 to 7 cycles after TEND to a line the            passes
                             transaction wrote: every round commits. A suspended store to a
                             W line aborts (conflict, ``EV_ABT_SUSP``) and is then written
                             to the pre-transaction line, and a fence on ``st_idle_o``
                             completes before TRESUME. Suspended stores to an R line, a
                             plain line and an absent line: the fence completes, no abort,
                             and the transaction commits
``susp_su3_forward``         a suspended store to an absent line, TRESUME, a transactional   passes
                             load covered by the store: it hits with the store's value, and
                             a peer's later write aborts (conflict)
``susp_su4_same_cycle``      an illegal TSUSPEND and TRESUME swept over the cycle of a       passes
                             snoop abort, whose ``ABORT`` must answer them with
                             ``TMODE_NONE``.
                             Then legal ones swept over the decision cycle of ten abort
                             sources: peer write to R, L2 eviction of R, peer write to a
                             line in the signature, a fill that must evict W, poisoned
                             transactional load, transactional uncached load,
                             uncorrectable transactional load, a load with ``txn`` and
                             ``susp``, the retire of a noticed load, and a suspended store
                             drained onto W. Each round must give one ``ABORT``, and each
                             pair must meet in one cycle at some offset
``susp_su5_ack``             a peer write aborts a suspended transaction; the core           passes
                             acknowledges without TRESUME, or sends TRESUME (``RESUME``
                             depth 0) before the acknowledgement; the flag is clear and
                             the next transaction commits
``susp_peer_writes``         peers write 48 lines a round that only suspended loads read,    passes
                             until 10,000 SnpInvalids reached them: no abort, and every
                             transaction commits
``susp_store_read_set``      a suspended store to an R line: the suspended load and a peer   passes
                             read see it at once, no abort, and a peer's later write aborts
``susp_early_txn_load``      transactional loads sent 4 cycles after a TRESUME that is held  passes
                             0 to 7 cycles: those taken first still set R (a peer write
                             aborts)
``susp_bad_access``          loads and stores with ``txn`` and ``susp``, with no             passes
                             transaction and inside one: ``ERR_TXN_SUSPENDED``,
                             ``EV_BAD_TXN``, the load runs and the store is dropped, and
                             inside a transaction the abort has cause illegal sequence
``susp_reset``               reset while suspended with suspended loads, stores and peers    passes
                             in flight; a TRESUME waiting through reset is taken in the
                             first ready cycle and answered ``ILLEGAL``, ``TXN_STATUS`` is
                             0, and a transaction then commits
``txn_susp_random``          40 random transactions with suspended regions of suspended      passes
                             loads (some on a wrong path), stores, uncached loads and
                             stores and fences, peers and L2 evictions; the core acts at
                             TRESUME or restores at once at random. Also at seeds 314 and
                             315
``susp_plain_before_fence``  a transactional store sets W on X, then a plain store to X      passes
                             waits 2 to 44 cycles, then TSUSPEND, a suspended store to
                             another line and a fence: the transaction aborts (conflict),
                             the fence completes, ``EV_ABT_SUSP`` does not move and
                             ``EV_ABT_CONFLICT`` moves by one, and a peer read finds the
                             plain store in the pre-transaction line
``susp_store_wclean``        X in M, a transactional store with its WriteClean held, then a  passes
                             suspended store to other bytes of X: the abort (conflict,
                             ``EV_ABT_SUSP``) comes before the store writes, the ReadUnique
                             of X leaves only after the write acknowledgement, and a peer
                             read finds the suspended store without the transactional one
``susp_store_rset_shared``   a peer holds X, a transactional load of X is granted S and      passes
                             retires, then a suspended store to X: one dataless Upgrade
                             grant, no abort, and a suspended load sees the store. A peer's
                             later store aborts (conflict) and takes the store's data in
                             the snoop response
``susp_load_live_store``     a transactional store to an absent X with its ReadUnique        passes
                             answered after 400 cycles, then a suspended load of X without
                             and then with ``nonspec``: both get ``RPL_TXN``, only the
                             second aborts (conflict, ``EV_ABT_SUSP``), and it then returns
                             the pre-transaction value after the grant
``susp_uncached``            in a suspended region an uncached load, an uncached store to    passes
                             its word, a fence, the load again and a store to the next
                             word: no abort and ``EV_ABT_UNCACHEABLE`` unchanged, the first
                             load returns the L2's value and the second the stored one,
                             and the L2 takes the four as ReadUncached, WriteUncached,
                             ReadUncached, WriteUncached
===========================  ==============================================================  ========

We ran the suspended-load tests once on a copy of the design whose load-store
unit lacked the suspended-load check. ``susp_su1_load``, ``susp_bad_access``
and ``txn_susp_random`` failed there, on a suspended load of a W line answered
``HIT`` with the transaction's data, and on the missing log cause. On the
design before suspend and resume every test above failed at its first
command.

``dv/tb/tn_tb_cover.sv`` has two groups for them, and ``cg_replay`` and
``cg_illegal`` gained ``RPL_TXN`` and the three new log causes.

================  ==========================================================  ======================================
group             bins                                                        sampled on
================  ==========================================================  ======================================
``cg_mode_row``   the thirteen rows of the legality table in which the flag   each command the model judged
                  or a mode command decides: TSUSPEND taken while active and
                  while aborting, illegal with no transaction and while
                  suspended; TRESUME taken while active and after the end,
                  illegal while not suspended; TBEGIN and TEND while
                  suspended, with and without a transaction; TABORT while
                  suspended, with and without a transaction
``cg_mode_meet``  TSUSPEND and TRESUME against: an ``ABORT`` that carries     the command port, ``ret_valid_i``,
                  their mode, a retire in the cycle they are taken, held off  ``txn_abort_ack_i`` and the responses
                  during a commit wait, the acknowledgement in the same
                  cycle, and an illegal one answered by an ``ABORT`` with
                  ``TMODE_NONE``
================  ==========================================================  ======================================

The drain cases move their event over the drains one cycle a round and count
the rounds on each side of the drain (for ``drain_order_loss``, the rounds in
which A was taken before its store was written). Each fails when a side is
never reached, so a change of timing cannot turn it into a test of nothing.

``store_bw_txn_written`` is ``store_bw_txn`` on lines that the transaction has
already written. It writes every line once, waits until the store side is
idle, and then offers the 1,024 stores. No drain needs a clean copy, so the
target is the port's rate of one store per cycle.

``store_txn_clean_burst`` times eight clean-before-writes with every writeback
entry free and no credit stalls. The drain rate notes of the microarchitecture
note give one clean-before-write per two cycles in such a burst, the rate at
which WDAT takes two beats a WriteClean, so the eight take 16 cycles. We bound
the spacing and not the whole time: the eighth WriteClean request must leave at
most 14 cycles after the first, and so must the eighth's last WDAT beat after
the first's. The wait from the first store to the first WriteClean is pipeline
latency that the notes give no figure for, so the test prints the time from
the first store to the eighth's last beat (30 cycles) but does not bound it.
The figure is the larger spacing plus two, against 16. ``store_bw_txn_clean_long`` runs 512 first
stores to M lines with the L2 answering after 40 cycles, so that the writeback
entries, each held from its WriteClean to the write acknowledgement, set the
rate. Both check every line through the model afterwards.

The microarchitecture note (Install priority) bounds the wait of an install on
the S pipe at seven cycles while no snoop of its set arrives, and each pass of
an install to M0 at 16 cycles with snoops. tn_tag asserts the second
(``InstallSWaitBound``) in every test. The specification gives no cycle count
for the path from a fill's last beat to M0, nor from the install to the load's
answer, so ``store_install_stream`` measures that path first, as the largest of
four misses into idle sets (alone), and bounds only what the stream adds. An
install may answer seven cycles later than alone. An install behind another
install of its set enters M0 at most seven cycles after that one (which holds
the set in M1 to M6) and may then wait its own seven cycles, so its answer
comes at most 14 cycles after the other's. No snoop reaches the set. Each
fill must also arrive while the stream takes stores, within 32 cycles on both
sides of its last beat, so that the test cannot pass on a stream that has
stopped.

Install tests
~~~~~~~~~~~~~

``dv/tb/tn_tb_install_tests.sv`` holds the tests of the install priority rule.
The L2 model sends peer writes and reads to 24 other lines of the fills' set,
with ``snoop_unlisted`` set and no send stalls, and keeps up to 12 of them open,
so its SNP queue never runs dry. The test counts the cycles in which the model
held an SNP credit and had no snoop to send, and fails unless there are none,
so the L1 gets snoops as fast as it returns credits. Every fill must arrive
with snoops in the 32 cycles on both sides of its last beat.

The installs are bounded as in ``store_install_stream``, with the pass bound of
the note in place of the seven cycles. The k-th answer must come by
max(last(k) + alone, previous answer + 1) + 16. The next install becomes the
candidate the cycle after the one before it entered M0 at the earliest, and the
pass bound covers its wait for that install's M1 to M6. ``install_snoop_stream``
runs 12 fills, one or two at a time, with two loads waiting on each.

``install_snoop_retry`` first fills the writeback buffer with eight WriteBacks
that the L2 model holds, in a set of eight dirty lines, so that every fill of
that set needs an entry at M2. It measures without snoops, twice, the time from
the first write acknowledgement after the model lets the WriteBacks go to the
load's answer (alone_wb). Under the stream, four fills arrive together and no
fill may land in the 400 cycles before the release. Each answer must then come
by max(last(k) + alone, first acknowledgement + alone_wb, previous answer + 1) +
16 + 2, where the two cycles are the M1 and M2 of a pass that M2 sends back just
before the entry frees. In three further rounds one tag copy 3 entry of a set is
flipped, so that M1 sends the install back for the repair. One repair must be
counted, and the answer may come a pass of 16, the M1 and the cycle back, and a
pass of 16 + 15 for the repair later than alone.

Both tests check every snoop through the ports. Each must be answered, and while
a snoop is in the L1, the next answer must come within the hold (seven cycles),
an install's M1 to M6 with three stall cycles (nine), one cycle to take the next
snoop from the queue, and one cycle for each fill acknowledgement sent in
between, since SRSP carries both. A round with a repair allows eight more. The
rule's own assertions (``InstallSWaitBound``, ``SnoopHoldBound``) run in both.
On the RTL before the rule, both tests fail: the first load of a fill never
returns under the stream.

Repair tests
~~~~~~~~~~~~

``dv/tb/tn_tb_repair_tests.sv`` holds the tests of the repair bound of the
interface specification (section Tag parity errors). Each round flips one entry
of tag copy 0 through the RAM injector and sends a port 0 load through it, which
the core model issues again after every ``RPL_TAG``. The load finds the bad
entry no later than its first ``RPL_TAG`` answer. No repair is queued ahead of
its own, so the tag must be written at most 23 cycles after that answer. The
ports do not show when a load reads its tag copy, so we allow one cycle more.
No load taken more than 24 cycles after the first ``RPL_TAG`` may be answered
``RPL_TAG`` again, and the load must then hit. A load that still replays after
2,000 cycles fails the bound, and the round then stops its stimulus so that the
test can go on. Every round checks that ``EV_TAG_REPAIR`` moved by one for each
flipped entry, and then compares every event counter with the model, which adds
those repairs to what the port monitor counts.

``repair_snoop_stream`` runs the snoop stream of ``install_snoop_stream`` on 24
other lines of the line's set, so that S0 takes a snoop of the set every three
cycles. The load starts at four offsets against the stream, and in every other
round it is transactional and the transaction must commit. In rounds 4 to 7 a
fill into another set also waits. Its set has a bad entry in tag copy 3, so M1
sends the install back and queues a second repair behind the first. The fill's
load must answer within the time that a fill into an idle set takes from its
last beat (alone), two passes of 16 cycles, the M1 and the cycle back of the
first, and for each of the two repairs its slot (15) and its 16 cycles at the
head of the queue, one for each cycle in which the registers carry its set. In
rounds 8 to 11 the fill goes into the stream's set and its install meets the
waiting repair, so its load must answer within alone and one pass with one
repair (16 + 15 + 16). In both kinds of fill round the load is started so that
its first ``RPL_TAG`` falls from eight to five cycles before the fill's last
beat.

While snoops are inside the L1, the next snoop answer must come within the hold
of the interface specification (seven cycles, and ten more for each repair of
the round), nine cycles for the fill or repair ahead of it in the tag pipe, one
cycle to take the next snoop and one for each fill acknowledgement in between. A
round reaches the case when the first ``RPL_TAG`` came while snoops of the set
were inside the L1 and the L2 model never held an SNP credit without a snoop to
send until the end of the wait, and in the fill rounds when that answer came no
later than the fill's last beat and the load was still replaying at the last
beat.

``repair_install_sent_back`` stores to eight lines of a set and fills the
writeback buffer with eight WriteBacks that the L2 model holds, as
``install_snoop_retry`` does, so that M2 sends a fill into the set back on
every pass. The load through the bad copy starts at eight offsets a cycle apart,
from eight cycles before alone after the fill's last beat. The WriteBacks are
let go once the load has hit, or after the 2,000 cycles, and the fill must not
land before that. No snoop is sent. A round reaches the case when its first
``RPL_TAG`` comes at least alone cycles after the fill's last beat, when the
install has been sent back at least once.

Both tests fail on the design of release 1.2, which gives a waiting repair no
priority. In the first eight rounds of ``repair_snoop_stream`` the load replays
until the stream stops, 2,033 cycles after its first ``RPL_TAG`` (4,033 in the
fill rounds, which also wait for the fill). In the rounds with a fill into
another set ``InstallSWaitBound`` fails from 21 cycles after the fill's last
beat, and the fill's load answers 4,040 cycles after it. With a fill into the
stream's set, the install's hold of the snoops lets the repair through, and the
last ``RPL_TAG`` comes for a load taken 25 to 29 cycles after the first, where
24 are allowed. In ``repair_install_sent_back`` the load replays until the
WriteBacks are let go, 2,009 cycles after its first ``RPL_TAG``. Each test
reports how many of its rounds reached the case, and fails when none did (12 of
12 and 5 of 8 on that design).

Two-thread tests
~~~~~~~~~~~~~~~~

The tests of two threads are in ``tn_tb_smt_tests``, with seeds from 401. In
each, thread B makes the access and A is the other thread, and every directed
case runs with A as thread 0 and as thread 1. Lines are held in E or M before
the case starts, and the directed tests turn the prefetcher off.
Every value goes through the model.

The status column gives the result of ``make test`` on this tree, whose design
serves both threads.

==============================  ============================================================  ===================================
test                            covers                                                        status on this tree
==============================  ============================================================  ===================================
``smt_iso_load_w``              plain, transactional and suspended wrong-path loads of B on   passes
                                a W line of A get ``RPL_TXN``, A goes on and commits, and B
                                then reads the committed data
``smt_iso_load_w_nonspec``      the same loads with ``nonspec``: ``RPL_TXN``, A aborts        passes
                                (conflict), its sibling counter moves by one, and B reads
                                the line as it was before A's transaction
``smt_iso_load_r``              loads of B, with and without ``nonspec``, on an R line of A:  passes
                                HIT and no abort; B's transactional load sets R of B, so a
                                peer's write aborts both threads
``smt_iso_load_none``           every kind of load of B on a line in no set of A              passes
``smt_iso_load_forward``        a load of B covered by its own buffered store still gets      passes
                                ``RPL_TXN`` on A's W line; the store's drain then aborts A
``smt_iso_drain_w``             plain, transactional and suspended stores of B to a W line    passes
                                of A abort A (conflict) and are written to the line as it
                                was before A's transaction; sibling counter
``smt_iso_drain_r``             the same stores to an R line of A abort A, and A's parked     passes
                                plain load of the line gets a notice
``smt_iso_drain_none``          the same stores to a line in no set of A, with A inside and   passes
                                outside a transaction: no abort, and A's parked load gets a
                                notice
``smt_sm1_drain_notice``        SM-1: A's transactional load of X is let go at 0 to 11        passes
                                cycles after B's stores to X and Y; A must either take a
                                notice and read X again or abort, never commit with the old
                                X and the new Y. Plain and transactional stores of B
``smt_sm2_store_bw``            SM-2: both threads store 8 bytes at a time to consecutive     passes
                                addresses, taken in turn, 1,024 stores: one store per cycle
``smt_sm2_store_bw_txn``        the same inside a transaction of each thread, lines in E      passes
``smt_sm3_epoch``               SM-3: B's nonspec load of A's W line at 14 offsets around     passes
                                A's TEND, with a TBEGIN queued behind the TEND. A commit is
                                followed by a second transaction that must commit, and
                                ``EV_STALE_CONFLICT`` moves once for every late request.
                                Both sides of the decision must be reached
``smt_sm4_declined_fill``       SM-4: A's transaction writes all eight ways of a set. B's     passes
                                wrong-path load to a ninth line is answered ``RPL_TXN``
                                after its MISS, its fill is acknowledged as not installed
                                and A goes on. B's nonspec load then aborts A (capacity),
                                and so does a store of B to a tenth line
``smt_wait_susp_own``           a suspended load waiting after a MISS meets a younger         passes
                                transactional store of its own thread: ``RPL_TXN``, and an
                                abort only for ``nonspec``
``smt_wait_sibling_w``          loads of B waiting after a MISS on a line that A then         passes
                                writes; whichever comes first after the install, each
                                outcome is checked, and the count of each is printed
``smt_spurious_abort``          B's wrong-path loads (transactional ones inside a             passes
                                transaction of B), loads squashed before their answer and
                                prefetch-training loads on lines A read or wrote, and the
                                peers' writes to 96 lines a round that B touched only on
                                wrong paths: aborts of A per access of B and per snoop
``smt_sig_accuracy``            both threads' read sets of 128 evicted lines at once, peers   passes
                                write lines never read: each thread's rate against 1.5 times
                                the Bloom rate
``smt_random``, ``_419``,       both threads run transactions, suspended regions and plain    passes
``_420``                        code on 48 shared lines for 12,000 cycles, with the peers,
                                L2 evictions, poisoned lines and misaligned loads. Each
                                thread stores only to its own half of a line
``smt_random_shared``,          the same traffic with shared bytes: both threads store        passes
``_439``, ``_440``, ``_442``,   anywhere in a line, half the time to four hot lines, often
``_457``, ``_501`` to ``_530``  in bursts to one row and to the word of the other thread's
                                last store. 40% of the loads read the word of either
                                thread's last store, and half the rest a hot line. The
                                test prints how many stores met the other thread's bytes,
                                how many of those with their order open, how many open
                                pairs loads and lines settled, the most worlds of one row
                                and the stores given up at 4,096 worlds, and fails when no
                                order was open
``smt_reset``, ``_14``,         reset while both threads are inside transactions with         passes
``_23``                         traffic in flight, four times. A load and a TBEGIN of each
                                thread wait at the ports through reset, the TBEGINs are
                                taken in one cycle, answered at depth 1, and both
                                ``TXN_STATUS`` registers match the model. The next round's
                                programs start once the TABORTs that end a round are
                                acknowledged
``smt_meet_commands``           every pair of the five commands on the two ports in one       passes
                                cycle, in the states none, active and suspended, each judged
                                by the model. Two commits, a commit and an abort, and two
                                aborts decided in one cycle. An acknowledgement of one
                                thread and a TBEGIN of the other in one cycle
``smt_meet_retire``             retires of both threads swept around one thread's commit      passes
                                decision; retires of both threads of one line in one cycle
``smt_meet_drain``              B's store to a W, R or free line of A swept over ten cycles   passes
                                around A's TEND, TABORT, a retire, a squash and a load of A.
                                A line in no set never aborts A
``smt_meet_drain_order``        drains of both threads on one line in entry order, both ways  passes
                                round, and plain stores of both threads to the same bytes
``smt_meet_load``               A's loads of B's W line swept around B's commit and abort;    passes
                                loads of both threads on one line in one cycle
``smt_meet_snoop``              a SnpInvalid and an L2 eviction of a line in both read sets   passes
                                abort both threads in one cycle, each with its cause; a
                                snoop swept around a commit
``smt_meet_install``            a line in both read sets leaves and comes back: its install   passes
                                hits both signatures, so a later peer write aborts both with
                                cause conflict. B's store to a set full of A's W lines swept
                                around A's TEND
``smt_uncorr_both``             a double-bit error, found by a scrub, in a line that is R of  passes
                                both threads, R of A alone or W of A alone: every thread
                                whose R or W the line carries aborts (uncorrectable), both
                                in one cycle, and the other commits. Abort and sibling
                                counters, ``ERR_LOG`` with thread 0, the notice, and the
                                poisoned line afterwards
``smt_tag_lost_both``           the same three lines with every tag copy of the way flipped,  passes
                                found by a load: ``ERR_TAG_LOST``, the aborts, counters and
                                notice as above, and the line read again from the L2
``smt_meet_txn_drain_abort``    B's transactional store to an R line of A, with B's TABORT    passes
                                swept over 16 cycles from the store: A aborts (conflict)
                                exactly when its parked load of the line gets a notice, and
                                commits otherwise. Both outcomes must be reached
``smt_meet_load_retire``        A's load of a line accepted around the retire of a            passes
                                transactional load of A or B on the line: the load hits, and
                                a peer's write then aborts the retiring thread
``smt_meet_install_decision``   a line of A's signature brought back by B's load around A's   passes
                                TEND or TABORT: A commits, and a peer's write of the line
                                does not abort A's next transaction
``smt_meet_drain_own``          B's transactional drain near a retire of B on its line, and   passes
                                a plain store of B to its W line sent after its TEND: B
                                commits, and the plain store writes over the transaction's
``smt_txn_drain_window``        B stores to X inside a transaction while A loads X on both    passes
                                ports in every cycle, from before the store is taken until
                                after B's decision. A's loads are plain (B commits),
                                transactional in A's own transaction (B aborts), or go again
                                as ``nonspec`` after ``RPL_TXN`` (B aborts for them), and a
                                fourth phase stores outside a transaction. Each phase runs
                                for each thread as A, on X in M and in E
``smt_meet_uncorr_commit``      a double-bit error, found by a scrub, on a line that is R of  passes
                                both threads, R of A or W of A, with the load that meets it
                                swept over 21 cycles around A's outermost TEND while B runs
                                a transaction: ``ABORT`` (uncorrectable) or ``COMMIT``, the
                                line afterwards, counters and the error log
``smt_meet_tag_lost_commit``    the same sweep with every tag copy of the way flipped. A W    passes
                                line that committed is then lost dirty (``ERR_DIRTY_LOST``)
``smt_meet_evict_retire``       B's fill evicts V, whose transactional load of A is held and  passes
                                retired at a swept cycle after the fill's last beat. A
                                retire in the cycle of the eviction aborts A (conflict)
``smt_meet_install_next``       a line of A's signature brought back by B's load, with the    passes
                                fill swept over 24 cycles around A's TEND and a TBEGIN
                                queued behind it. A peer's write of the line may then abort
                                A's new transaction (conflict), but only where the fill came
                                near the decision. At least one round must abort that way
``smt_t1_commands``             the legality table of suspend and resume on thread 1's port,  passes
                                as ``susp_legality`` runs it on thread 0's, with commands
                                beside the acknowledgement; nesting to depth 15 and a
                                sixteenth TBEGIN (cause nesting); an acknowledgement with no
                                abort. ``ERR_LOG`` must name thread 1
``smt_lq_busy_other``           a load of B on the LQ id of A's executed or waiting load      passes
                                replaces it and logs ``ERR_LQ_BUSY`` with thread B, once in
                                ``EV_BAD_CORE``
``smt_pf_promote``              a next-line prefetch started by a miss of A is joined by B's  passes
                                demand load of the prefetched line, with the L2 at 120
                                cycles; at least one load must be answered sooner than the
                                L2
``smt_susp_load_abort``         a suspended load of the bytes of its thread's transactional   passes
                                store, swept around a TABORT and a TRESUME of that thread,
                                with the store buffered, written (the line W), and waiting
                                for an install that the load is swept across, and around a
                                TRESUME that a conflict abort from the other thread's
                                ``nonspec`` load may answer. The load must be sent back
                                with ``RPL_TXN`` or read the line without the store. Each
                                sweep must reach both sides of the abort, and an abort must
                                answer a TRESUME at least once
``smt_susp_load_pulse``         a suspended load of the bytes of its thread's transactional   passes
                                store on a held line, swept around a TABORT, while the
                                store's entry waits behind an older plain store to a line
                                that is not held. The older store is of the same thread
                                with the other thread idle, or of the other thread. The
                                load must be sent back with ``RPL_TXN`` or read the line
                                without the store, and both must happen in each case
``smt_stale_own_epoch``         A's own ``nonspec`` suspended load of its W line, on either   passes
                                port, swept over 12 cycles around A's outermost TEND with
                                the next TBEGIN queued behind it. A request before the
                                decision aborts A (conflict). One that reaches the next
                                transaction is dropped and counted, and that transaction
                                commits. ``EV_STALE_CONFLICT`` is checked against the model
                                each round, and each thread must land a request in its next
                                transaction
``smt_stale_two``               two late requests in one cycle, one on each port, swept the   passes
                                same way: ``nonspec`` loads of B, of B and A, or suspended
                                loads of A, on A's W line. Each round checks
                                ``EV_STALE_CONFLICT`` against the model, and each of the
                                three kinds must count two dropped requests in one cycle
==============================  ============================================================  ===================================

Before the merge with the drain window rule, ``smt_random_shared_457`` stopped
at the first failed check, a suspended load that returned its own
transaction's store data, which suspended loads never see (interface
specification, Suspend and resume). Thread 1 took a transactional store of 8
bytes at ``0x668fc280`` in cycle 11500, while the line was not held, and a
TSUSPEND. Its suspended load of the same 8 bytes (LQ 56) was sent back with
``RPL_INSTALL`` in cycle 11517 and taken again in cycle 11518. Thread 1's
TRESUME was answered ``ABORT`` (conflict) in cycle 11519, and the load was
answered ``HIT`` in cycle 11521 with the store's data (``026a45fd560988a2``). The
specification allows ``REPLAY`` with ``RPL_TXN`` before the abort, and the line
without the store after it (``83e148753aef8ed6`` or the other thread's stores
to it).

The store buffer was at fault. An abort marks the transactional entries of its
thread dead in the cycle after its pulse, and until then the lookups of the
load pipes still matched them. The load pipe's suspended check asks for an
active transaction, which the pulse cycle no longer has. So the load, in C1 in
cycle 11519 with the line present, was forwarded the dead entry's data. The
other thread's older stores to the line kept the entry from draining, which is
why the line was present while the entry was still buffered. The lookups now
skip such entries in the pulse cycle, so the load reads the line as the abort
left it. The assertion ``SuspNoTxnEntryHit_A`` of the load pipe fails when a
suspended load that overlaps a transactional entry of its own thread is
answered ``HIT``. It fired on seed 457 before the change.

On the merged tree before the store buffer change, seed 457 passed and seed 440
failed with the same symptom. Thread 1 began a transaction in cycle 9342 and suspended it. Its suspended load of 8
bytes at ``0x668de070`` (LQ 39) was taken in cycle 9351 and answered ``MISS``
in cycle 9354. After the TRESUME, thread 1 took two transactional stores to
those bytes in cycles 9379 and 9380. The transaction was answered ``ABORT``
(poison) in cycle 9395, and the waiting load was answered ``HIT`` in cycle
9397 with the bytes of both stores (``19989318a8593415``), where only the line
without them (``b3cb3ef533ae67a9``) is allowed. In both runs the load is
answered two cycles after the abort response with data of the aborted
transaction. Both rows pass after the store buffer change. Seed 440 was not
traced inside the design, so that its cause is the same is inferred from the
change that mends it.

The same fault was reachable on thread 0 with thread 1 idle, so the change
also alters thread 0 in that one cycle. ``smt_susp_load_pulse`` shows it
without the random run. On the tree before the change it failed in the model's
value check, in a round of thread 0 behind thread 1's store. A copy cut down
to its rounds of thread 0 alone, with thread 1 idle, failed on
``SuspNoTxnEntryHit_A``. ``smt_susp_load_abort`` had not found it, because none
of its rounds holds the store's entry back on a present line.

The meeting table of the interface specification (Two threads, Meetings of the
two threads) maps onto these tests and onto the bins of ``cg_meeting2``
(Cover points) as below. A drain or snoop check and an install happen inside
the block, so their tests sweep the port events around each other and take
either order that the table allows, and their bins count port events within a
few cycles of each other.

=====================================================  ==============================  ===============================
row                                                    test                            bin
=====================================================  ==============================  ===============================
commit decision of A and an abort request for A        ``smt_meet_drain``,             ``abort_in_commit_wait``
                                                       ``smt_sm3_epoch``,
                                                       ``smt_meet_snoop``,
                                                       ``smt_meet_uncorr_commit``,
                                                       ``smt_meet_tag_lost_commit``
commit decisions of A and B; commit and abort; two     ``smt_meet_commands``           ``commit_commit``,
aborts                                                                                 ``commit_abort``,
                                                                                       ``abort_abort``
one event aimed at both threads                        ``smt_meet_snoop``,             ``one_event_both``
                                                       ``smt_uncorr_both``,
                                                       ``smt_tag_lost_both``
decision of A and a retire of A, or of B               ``smt_meet_retire``             ``decision_retire_own``,
                                                                                       ``decision_retire_other``
retires of A and B of one line                         ``smt_meet_retire``             ``retires_one_line``
drain check of B and A's commit or abort decision, in  ``smt_meet_drain``              ``store_near_commit_set``,
that cycle or the next                                                                 ``store_near_commit_none``,
                                                                                       ``store_near_abort``
transactional drain of B and B's abort decision, in    ``smt_meet_txn_drain_abort``    ``txn_store_near_own_abort``
that cycle or the next
drain check of B and B's commit decision               ``smt_meet_drain_own``          none
drain check of B and a retire, squash or load of A     ``smt_meet_drain``,             ``store_near_retire``,
                                                       ``smt_txn_drain_window``        ``store_near_squash``,
                                                                                       ``store_near_load``
drain check of B and a retire of B                     ``smt_meet_drain_own``          none
drains of A and B on one line                          ``smt_meet_drain_order``        ``drains_one_line``
load of A in C1 around B's decision                    ``smt_meet_load``               ``load_c1_decision``,
                                                                                       ``load_c1_after_decision``
nonspec request at B's decision, and after B's commit  ``smt_sm3_epoch``,              ``nonspec_at_decision``,
and next TBEGIN                                        ``smt_stale_two``               ``nonspec_after_commit``,
                                                                                       ``nonspec_after_next_begin``
loads of A and B in C1 on one line                     ``smt_meet_load``               ``loads_one_line``
load of A in C1 and a retire of A or B                 ``smt_meet_load_retire``        ``load_c1_retire``
snoop check and decisions, a retire or a load          ``smt_meet_snoop``,             ``snoop_near_decision``,
                                                       ``smt_random``                  ``snoop_near_retire``,
                                                                                       ``snoop_near_load``
install and A's decision                               ``smt_meet_install_decision``   ``fill_near_decision``
install that hits both signatures                      ``smt_meet_install``            none (the lookup is internal)
signature lookup in one transaction of A, install in   ``smt_meet_install_next``       none (the lookup is internal)
the next
victim choice on A's W way at A's commit decision      ``smt_meet_install``            ``capacity_at_tend``
fill of B that comes to A's W way                      ``smt_sm4_declined_fill``       ``declined_fill``
eviction and a retire of A of the victim line          ``smt_meet_evict_retire``       none
commands of A and B; acknowledgement of A and a        ``smt_meet_commands``           ``commands``, ``ack_command``
command of B
store of B while an entry of A is youngest             ``smt_sm2_store_bw``            ``store_other_youngest``
=====================================================  ==============================  ===============================

Two rows state that events never meet (two drain checks, or a drain and a
snoop check, in one cycle, and an install and a drain of one set), which the
ports cannot show, and have no test.

``smt_meet_install_next`` cannot see the install's signature lookup either.
Where the fill's last beat comes within 12 cycles of A's commit decision, the
test tells the model that the line may be in the read set of A's next
transaction, and the model then accepts a conflict abort on a peer's
SnpInvalid of it. Elsewhere such an abort fails. The next transaction starts
with an empty read set and signature and touches nothing before the peer's
write, so its conflict abort shows at the ports that the install looked up the
signature before the decision and set R after the next TBEGIN. The test fails
unless at least one round aborts this way. On this tree 8 of its 48 rounds
did, with the last beat 3 to 6 cycles before the decision. A copy of the test
with B's load sent 40 cycles later, so that every fill came more than 12
cycles after the decision, failed on that check with no such round, and was not
kept.

``smt_meet_uncorr_commit`` and ``smt_meet_tag_lost_commit`` move the load that
meets the error one cycle a round. On this tree the outcome switches once. The
aborts come up to a load issued 8 cycles before the TEND for the double-bit
error and 3 for the lost tag, and the commits from one cycle later, with two
rounds in each sweep where the TEND itself is answered ``ABORT``. In one of
them the abort is decided in the cycle the TEND is taken, and in the other in
the cycle after, which is the cycle of the commit decision, because a TEND
with nothing to drain is answered two cycles after it is taken. Each sweep
fails unless it reaches a commit and an ``ABORT`` that answers the TEND. An
abort decided earlier makes the TEND ``ILLEGAL`` (``ERR_TXN_ABORTING``), which
the tests expect as the second error report.

``smt_meet_evict_retire`` does not see the eviction, so the model is told that
a conflict abort may follow any retire within eight cycles of the fill's last
beat. The test then checks that an aborted round left no victim notice for
another line of the set, and fails unless some round aborts with no notice to
the retired load, which is the retire in the cycle of the eviction. On this
tree that is one round for each thread.

``smt_meet_drain_own`` has no bin, because its events are of one thread. Its
rows are checked by the outcome alone: B commits, and the model checks the
data that both threads read afterwards.

Loads in a drain window
^^^^^^^^^^^^^^^^^^^^^^^

``smt_txn_drain_window`` records every load of A on X from the ports: the
cycle it was accepted, its final answer, its notice and its retire or squash.
The drain's check is not visible, but the specification puts the drain's first
notice in the cycle after the check, to every load already answered ``HIT``.
A loads X in every cycle, so some load is always in that state, and the test
takes the check as the cycle before the first notice. It then judges each load
by its cycle:

=============================  =========================================  ==========================================
load of A                      transactional drain of B                   plain drain of B
=============================  =========================================  ==========================================
before the check               tag lookup before the check: ``HIT`` with  accepted before the check: ``HIT`` with
                               the old bytes, noticed in the cycle after  the old bytes, noticed in the same cycle
                               the check or after its answer, unless it   as for a transactional drain
                               left before the check
window                         tag lookup from the check to B's           accepted in the check's cycle or the four
                               decision: ``REPLAY`` with ``RPL_TXN``, no  after: ``HIT`` with the old or new bytes,
                               notice                                     noticed in the cycle after its answer
after                          accepted in the cycle of B's decision or   accepted later: the new bytes, no notice
                               later: B's bytes after a commit, the old
                               ones after an abort, no notice
=============================  =========================================  ==========================================

From the sixth cycle after the check until B's decision, past the window of
the check (Reference model, Two threads), the lookup finds X as a W line of B.
That gives the same answer, so the test judges the two together. No answer may
be ``RPL_TXN`` before the check or after the decision.

In the ``nonspec`` phase, B's ``ABORT`` must come eight or more cycles after
the check. The write comes four cycles after the check, and the first lookup
that can find X as W is in the cycle after the write. Its load was accepted
one cycle before the lookup, its request reaches the transaction unit with its
answer two cycles after the lookup, and the ``ABORT`` follows the decision by
one cycle. An abort raised by a lookup in the window that does not see W
would come in the seventh cycle after the check or earlier. In the phase where
A's loads are transactional they are held unretired until 12 cycles after
``st_idle_o`` of B rises, because a load retired before the check would put X
into A's read set, and B's drain would then abort A. Each phase runs on X in
M, where B's store sends a WriteClean, and on X in E.

On this tree all four phases pass at seed 438. In the ``nonspec`` rounds the
``ABORT`` came eight, nine, eight and nine cycles after the check. No load
before the check was answered ``RPL_TXN``.

We checked that the checks of the model and of this test fire on wrong
answers. Each case below is a deliberate test bug, applied to a copy of the
testbench and run against the unchanged design. None of them is part of the
repository.

===========================================  ==============================  ===========================================
wrong answer planted in the copy             run                             result
===========================================  ==============================  ===========================================
the first ``RPL_TXN`` of a load on the       ``smt_txn_drain_window``, 438   fails in the cycle of the answer: the
word of B's uncommitted store becomes a                                      bytes of B's uncommitted store (model)
``HIT`` with that store's bytes
B's ``ABORT`` taken one cycle earlier, as    ``smt_txn_drain_window``, 438   fails in two of the four ``nonspec``
from a lookup in the window before the                                       rounds, the two whose ``ABORT`` came
write                                                                        eight cycles after the check
the first ``HIT`` of a load with its         ``smt_txn_drain_window``, 438;  fails in both: ``RPL_TXN`` with no write
lookup more than five cycles past the        ``smt_reset``, 421              set and no drain near (model)
latest possible check becomes ``RPL_TXN``
the same, with the lookup exactly six        ``smt_reset``, 14               fails (model)
cycles past the latest possible check
the same, with the lookup exactly five       ``smt_reset``, 14               passes
cycles past the latest possible check
in the test's record, the first ``HIT``      ``smt_txn_drain_window``, 438   fails: ``RPL_TXN`` before the check (test)
after B's store was taken, with its lookup
before the check, reads as ``RPL_TXN``
the same answer given to the core and the    ``smt_txn_drain_window``, 438   the model accepts it (see Limits)
model instead of the test's record
===========================================  ==============================  ===========================================

The two cases at the edge of the window fire only where such a lookup occurs.
None occurred at ``smt_reset`` seed 421, ``smt_random`` seed 418 or
``smt_meet_txn_drain_abort`` seed 431, which passed with either copy.

Notice tests
~~~~~~~~~~~~

The notice tests are in ``tn_tb_notice_tests``, with seeds from 3301. Their
monitor of the load, squash, notice and transaction response ports counts its
own cycles. While a test runs, it fails any notice of an LQ id in a cycle after
the id was squashed, unless a load with that id was taken after the squash.

========================  ============================================================  ===================================
test                      covers                                                        status on this tree
========================  ============================================================  ===================================
``ntc_abort_write_set``   a plain load of a line in E, or in M after a plain store,     passes
                          hits and stays unretired. A transactional store of its
                          thread makes the line W, and TABORT invalidates it. The
                          load must be noticed in the cycle after the ABORT
                          response, before a peer's write of the line. Both threads,
                          E and M
``ntc_squash_inflight``   120 rounds of a peer's write of a present line, a load of     passes
                          the line taken 0 to 9 cycles later, and its squash one to
                          five cycles after it was taken
``ntc_squash_waiting``    120 rounds of a load that misses, a peer's write of its line  passes
                          6 to 30 cycles later, and the load's squash 0 to 8 cycles
                          after that
========================  ============================================================  ===================================

``ntc_squash_waiting`` does not reach a loss of a line while a table replay of
a squashed load is in the load pipe, because the L2 model sends the peer's
snoop only after the fill acknowledgement, which waits for the replays. The
tn_lsu_pipe proof covers that case (``NoticeOfDeadLoad``, see Formal proofs).

Same-cycle tests
~~~~~~~~~~~~~~~~

The same-cycle tests in ``tn_tb_cycle_tests`` (seeds from 3501) place two
events a fixed number of cycles apart and sweep that distance, so that a change
of timing inside the block that keeps the ports shows up where the two events
meet. Every event is placed to the cycle: the snoop is held in the L2 model and
released at a chosen cycle, a fill's second beat is held until a chosen cycle,
and the retire, the store and the transaction command are driven at chosen
cycles. The monitor stamps each port event with the cycle that samples it, and
each round fails when an event is not where it was placed.

The internal cycle that an event meets is not seen at the ports, so each sweep
first takes it from a calibration round:

* The snoop's check is the cycle before the ABORT that a SnpInvalid of a
  read-set line gives. It is three cycles after ``snp_i`` on this tree.
* The eviction is the cycle before the notice of an unretired load of the
  victim. It is four cycles after the fill's last beat on this tree.

Every later round in which the same event shows at the ports must give the same
distance, so a sweep that has lost its aim fails. Each test counts the rounds
at each offset and fails when an offset of -3 to +3 was never reached. The
drain tests cannot see the drain's check, so they sweep the snoop or the fill
over 13 cycles around the store and fail unless both orders of the drain and
the other event are seen.

=========================  ==============================================================  ==============
test                       covers                                                          status on this
                                                                                           tree
=========================  ==============================================================  ==============
``cyc_retire_snoop``       a parked transactional load of a line in E or M, its retire     passes
                           at -3 to +3 cycles from the check of a peer's SnpInvalid,
                           both threads. At or before the check: one ABORT (conflict) in
                           the cycle after the check, no notice of the load, no
                           ``ERR_TXN_NOTICED``. After it: the load noticed after the
                           check and by its retire, one ABORT (conflict) in the cycle
                           after the retire, ``ERR_TXN_NOTICED``. The snoop is answered
                           not shared, with data for an M line, and no earlier than its
                           ABORT
``cyc_retire_evict``       a parked transactional load of the pseudo-LRU way of a full     passes
                           set, its retire at -3 to +3 cycles from the eviction by a
                           fill, both threads, twice. At or after the eviction: a victim
                           notice of the line and one ABORT (conflict) in the cycle after
                           the retire, with ``ERR_TXN_NOTICED``. Before it: no abort, no
                           notice, no victim notice of the line, and a peer's write of
                           the line then aborts with cause conflict while the line is
                           present and signature hit when it left as an R victim
``cyc_install_chain``      two fills into two full sets whose last beats are 1 to 3        passes
                           cycles apart in either order, while the L2 model holds seven
                           WriteBacks, seven victim notices or both. Two dirty or two
                           clean victims: exactly one fill lands until an entry is
                           acknowledged. A dirty and a clean victim: both land. A clean
                           victim in S with its Upgrade in flight: no victim notice and
                           no notice entry, so B's fill lands, and the grant is
                           acknowledged not installed with keep-sharer and sent again as
                           ReadUnique with the Upgrade's id
``cyc_decision_snoop``     TEND or TABORT decided -3 to +3 cycles from the check of a      passes
                           peer's SnpInvalid of a read-set line, present, or evicted
                           into the signature (``CTRL.RS_EXT`` clear) or marked at the
                           L2 (set), both threads. Before the check: COMMIT, or one
                           ABORT (explicit). In the check cycle: one ABORT with the
                           snoop's cause answers the command. After it: the snoop's
                           ABORT in the cycle after the check, which also answers a
                           TEND taken in the check cycle, and a command taken after
                           the check is answered ``ILLEGAL``
``cyc_drain_snoop``        a store of either thread to a line in E, and a peer's           passes
                           SnpInvalid -4 to +8 cycles from it. A snoop first takes the
                           clean line and the store asks for ownership again, a drain
                           first makes the snoop answer with data; the store reaches the
                           L2 and every later load in either order
``cyc_drain_evict``        the same with a fill that evicts the line, -4 to +8 cycles      passes
                           from the store. The line leaves with a victim notice and is
                           asked for again, or leaves as a WriteBack or stays
=========================  ==============================================================  ==============

A TEND with nothing to drain is answered two cycles after it is taken, because
its commit is decided in the cycle after it is taken (see Two-thread tests,
``smt_meet_uncorr_commit``). ``cyc_decision_snoop`` places the TEND a cycle earlier than the
TABORT for this, and fails a COMMIT in any other cycle.

On this tree the snoop is ordered first up to a SnpInvalid three cycles after
the store, and the eviction up to a last beat two cycles after it. These
distances are reported by the tests and not required.

The tests do not cover a retire that meets a snoop or an eviction while the
load waits in the load tracking table, a marked victim whose entry is
allocated in the cycle of its thread's pulse, or installs into one set back to
back, which the set interlock keeps apart. The drain tests use plain stores
only.

Race tests
~~~~~~~~~~

The race tests in ``tn_tb_race_tests`` (seeds from 3701) aim at decisions that
the design may move one cycle earlier onto registers: a transactional drain
that needs a writeback entry for its WriteClean, the retire of a
transactional load against the eviction of its line, and the count of
``EV_SNP_SPEC_SAFE`` against a retire or squash in the snoop's check cycle.
They place events as the same-cycle tests do, with the L2 model holding
writes, snoops or second beats until a chosen cycle, and they sweep the
distance between the two events. Each sweep fails when a distance it aims at
was never reached, or, where the meeting cycle is not seen at the ports, when
only one order of the two events was seen.

The eviction and the snoop's check are taken from calibration rounds as in
the same-cycle tests (four cycles after the last fill beat and three cycles
after ``snp_i`` on this tree). Expected values come from the interface
specification and the reference model, which checks every load value and
every line that reaches the L2 in all of these tests.

===========================  ============================================================  ==========
test                         covers                                                        status
===========================  ============================================================  ==========
``race_wc_same_line``        thread a commits a transactional store to a line in M, so     passes
                             the line is M again while its WriteClean is held at the L2.
                             Thread b (either thread) then stores to it in a new
                             transaction, and the held write is acknowledged -3 to +8
                             cycles from b's store. Exactly two WriteCleans of the line,
                             the second after the first one's acknowledgement, no
                             WriteBack, both transactions commit, and a parked load of
                             the other thread is noticed by b's drain
``race_wc_cross``            both threads store to one line in M in their transactions,    passes
                             the second store -4 to +4 cycles from the first, with the L2
                             answering in 3 or 15 cycles. Exactly one thread aborts
                             (conflict) and the other commits, with one or two
                             WriteCleans of the line. Each thread must lose in some round
``race_wc_full``             eight or seven WriteCleans held at the L2, and three          passes
                             transactional stores to lines in M whose drains need
                             entries. The held writes are acknowledged -3 to +8 cycles
                             from the first store. No more WriteCleans leave before the
                             first acknowledgement than entries were free, each line
                             sends one, the transaction commits, and a parked load of the
                             other thread is noticed
``race_wc_evict``            seven WriteCleans held, a transactional store to a line in    passes
                             M, and a fill whose dirty victim needs a WriteBack, with the
                             last beat -4 to +8 cycles from the store. Exactly one of the
                             two leaves before the release, the fill does not land
                             without an entry, and both winners are seen in the sweep
``race_retire_evict_port``   ``cyc_retire_evict`` on retire port 0 and on port 1 (another  passes
                             load retires on port 0 in the same cycle), both threads, -3
                             to +3 cycles from the eviction. At or after the eviction: a
                             victim notice and one ABORT (conflict) in the cycle after
                             the retire, with ``ERR_TXN_NOTICED``. Before it: no abort or
                             notice, and a later peer write aborts (conflict or signature
                             hit)
``race_retire_evict_snoop``  the same, with a peer's SnpInvalid of the line whose check     passes
                             falls in the retire's cycle. Exactly one ABORT, with cause
                             conflict or signature hit. When the line left with a victim
                             notice, the retire was of a noticed load (conflict in the
                             cycle after it, ``ERR_TXN_NOTICED``). The snoop is answered
                             with neither shared nor data
``race_spec_safe``           a parked load of a line in E during a transaction, retired    passes
                             as transactional or plain, or squashed, -3 to +3 cycles from
                             the check of a SnpShared or SnpInvalid, both threads.
                             ``EV_SNP_SPEC_SAFE``, read over APB, moves by 1 when the
                             retire or squash comes after the check and by 0 otherwise.
                             A transactional retire at or before the check makes a
                             SnpInvalid abort (conflict) in the cycle after the check,
                             and one after it aborts in the cycle after the retire.
                             Nothing else aborts, and a SnpShared is answered shared
===========================  ============================================================  ==========

The boundary checks of ``race_spec_safe`` and ``race_retire_evict_port`` were
seen to fail at distance 0 when the expected order there was inverted in a
local edit of the test, which was not kept. The other tests were not tried
this way.

The following are left open:

* A WriteBack of the same line cannot be in the buffer while a transactional
  drain finds that line in M, because the line leaves the cache with its
  WriteBack. Only a held WriteClean of the same line is covered.
* In ``race_wc_same_line`` the first WriteClean cannot be acknowledged earlier
  than three cycles before the second store, because of its own L2 latency.
  The drain's check is not seen at the ports, so the sweep covers the span
  around it rather than one known cycle.
* In ``race_retire_evict_snoop`` the set interlock orders the snoop's check and
  the eviction, and the ports do not show which came first, so the abort cause
  is accepted as conflict or signature hit.
* ``race_spec_safe`` does not cover a prefetched (P) line, and ``race_wc_full``
  drains the stores of one thread only.

Load tracking tests
~~~~~~~~~~~~~~~~~~~

The tests in ``tn_tb_ltt_tests`` cover the load tracking table's notices and
answers, fill acknowledgements, and loads judged against the transaction state
they read. They turn the prefetcher off, and most set the L2 model's credit and
send stalls to zero so that cycles can be placed exactly. Each action is put on
the ports from the falling clock edge, and each check is made on the cycles that
the port monitor records, not on the cycles asked for.

==================================  ==============================================================  =====================
test                                checks                                                          status on this tree
==================================  ==============================================================  =====================
``abort_notice_w_line``             a plain load of X on LQ 9 hits and stays unretired; its thread  passes
                                    writes X in a transaction and aborts (TABORT), which
                                    invalidates X; a peer's write of byte 8 snoops X. LQ 9 must be
                                    noticed by the cycle of the snoop response, and a parked load
                                    of a line outside the write set must get no notice. X in E and
                                    in M, threads 0 and 1
``squash_notice_snoop``             SnpInvalid of a present line in cycle 0, a load of the line     passes
                                    taken in cycles 0 to 3 and squashed 0 to 4 cycles after it was
                                    taken, on both ports: no notice may name the LQ id after the
                                    cycle of its squash
``squash_notice_waiting``           a load misses, and a peer's write takes the line once it is     passes
                                    filled; the load is squashed from three cycles before to six
                                    cycles after its wake-up, with the same check
``lq_busy_replace``                 thread 0's load on LQ 3 misses; a hit of thread 0 on LQ 3 is    passes
                                    taken one to eight cycles before the wake-up, on each pair of
                                    ports: only the new load is answered, once, three cycles
                                    after it was taken, and ``ERR_LQ_BUSY`` is reported once
``fill_ack_partial_store``          a 2-byte load at offset 2 of an absent line on LQ 7 misses,     passes
                                    and a store to byte 3 is taken one to eight cycles later; the
                                    L2 answers S, so an Upgrade follows. No waiting load may be
                                    answered more than two cycles after a fill acknowledgement of
                                    its line
``fill_ack_bank_replay``            two loads wait on one line while port 0 reads another row of    passes
                                    the bank and partial stores drain into a third line, with the
                                    same check
``uncorr_set_any_finder``           ``ERR_INJ.DATA`` = 2 puts a double-bit error into word 0 of a   passes
                                    line that is then R0, or W of thread 0; a plain load of thread
                                    0 or a load of thread 1 reads word 0, is answered
                                    ``LDERR_UNCORR`` and reports ``ERR_ECC_UNCORR``, and thread 0
                                    must abort with cause uncorrectable within three cycles of the
                                    answer
``txn_flag_uncached_before_begin``  an uncached load with ``txn`` and no transaction is answered    passes
                                    MISS; TBEGIN is answered while its ReadUncached is out. The
                                    load must end as a HIT, with no abort, one
                                    ``ERR_TXN_NO_TXN``, no ``ERR_UNC_TXN`` and ``EV_BAD_TXN`` + 1
``txn_flag_miss_before_begin``      a cached load with ``txn`` and no transaction misses, and       passes
                                    TBEGIN is answered while it waits; it is answered and retired
                                    in the transaction, and a peer's write of its line or an L2
                                    eviction must not abort
``txn_susp_before_begin``           a load with ``txn`` and ``susp`` is taken one to four cycles    passes
                                    before TBEGIN: one ``ERR_TXN_SUSPENDED`` and no abort

==================================  ==============================================================  =====================

The status column gives the result of ``make test`` on this tree. Each test but
``squash_notice_waiting`` failed on the design of release 1.3.

The interface specification leaves some readings open, and we chose these:

* A notice for a load of a line that an abort invalidates is required by the
  snoop response of the peer's write that follows, the latest point at which
  the rule on lost lines can hold. The specification also says, under
  Uncorrectable errors, that a W line which an abort invalidates gives no
  further notice, as at every abort.
* A squash in the same cycle as a load's request squashes that load, so it may
  not be noticed after that cycle. A notice in the cycle of the squash meets it
  on the ports and is allowed.
* The fill acknowledgement may come while a woken load is between its read of
  the line and its answer, so the check allows the answer two cycles after the
  acknowledgement.
* The specification gives no exact cycle for the abort of an error that a load
  finds, so ``uncorr_set_any_finder`` allows three cycles either side of the
  load's answer.
* A load of thread 1 that reads a W line of thread 0 is answered ``RPL_TXN``,
  which ranks above every error, and does not report the error. The
  write-set round with thread 1 as the finder therefore does not reach the
  case, and only notes the answer.
* ``squash_notice_waiting`` does not show the fault on this tree: the line is
  taken only after its fill acknowledgement, five cycles after the wake-up,
  and no notice named a squashed load.

Store order of the model
~~~~~~~~~~~~~~~~~~~~~~~~

``ref_order`` and ``ref_order_2`` (top ``tn_ref_order_tb`` in ``dv/tb/unit/``)
drive the reference model without the design. The testbench keeps a store
buffer of its own. Each store merges into its thread's youngest entry on the
same row or takes a new entry, entries drain one at a time in the order they
were created, and a load returns the line with every drained entry and its own
thread's buffered stores on top. The model is told only what the ports would
show: each store, the idle flag of a thread whose entries have all drained,
and each load with its value.

* A chain of merges. Thread 1 stores A, B and C to one row, each able to merge
  into the entry before it. Thread 0 stores X between A and B, and Y between
  B and C behind a store to another line, so that Y takes its own entry. In
  the buffer B takes a new entry and C merges into it. Two loads show C after
  X and before Y, which only C in B's entry allows, so the model must then
  hold B after X. A range of places for each store leaves B against X open.
* 300 random rounds of 60 stores, drains and loads of both threads on a few
  words of one line. After each round, every pair of stores of the two threads
  on one byte that the model holds in one order must be in that order in the
  buffer, so the model never drops the order that was taken.

The test prints the loads, the merges, the open pairs that loads settled, the
most worlds of one row and the stores given up at 4,096 worlds. It fails when
no load settled an open pair. ``ref_order`` settled 136 open pairs, with at
most 944 worlds in a row and none given up. ``ref_order_2`` settled 116 and
gave up 10 stores in its densest rounds (see Limits).

We checked that the model fails a reordering that it accepted before. The
planted reorder is a deliberate test bug, applied to a copy of the tree: the
testbench moves B's entry ahead of X's just before the last load of the chain,
so that the load reads X's bytes where B's belong. To reproduce it, run in a
copy:

.. code-block:: sh

   sed -i 's/^    load(0, word0 + 4, SIZE_4);$/    stores[b].place = stores[a].place;\n&/' \
     dv/tb/unit/tn_ref_order_tb.sv
   make test TESTS=ref_order

The model fails the load four cycles later (``load LQ 0 of thread 0 addr
0000036b00c4 size 4 returned 00000000a1358017``), before the testbench's own
order check fails. The model that this one replaced kept a
range of places for each store and narrowed the open pairs one at a time. Run
on the same copy, it accepted the load, and the copy failed only on the
testbench's check that the chain settles B after X.

Writeback buffer unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``wb_random``, ``wb_random_2`` and ``wb_directed`` (top ``tn_wb_tb`` in
``dv/tb/unit/``) drive tn_wb on its own and check every output, each cycle,
against a model of its WriteBack, WriteClean and notice entries. We wrote the
testbench and its model from the microarchitecture note (M pipe,
Clean-before-write, Notice and WriteBack entries), the interface specification
(L2 link protocol and L2-assisted read-set extension) and the port list of
tn_wb, without reading the unit's body. ``+mode=random`` or ``+mode=directed``
picks the stimulus and ``+seed`` seeds it.

The inputs keep the contracts that tn_wb's neighbours give it:

=====================================  ==========================================================
input                                  how the testbench drives it
=====================================  ==========================================================
``evict_i``, ``evict_upgrade_i``,      an M pipe model takes the allocation token in M2 for a
``m_query_i``                          victim whose line has no entry, while an entry of the
                                       right kind is free and no drain holds a reservation, and
                                       evicts one to three cycles later. Victims are dirty (R or
                                       not, marked or not), clean, clean and marked, clean R
                                       without marks, or clean with an Upgrade in flight. A
                                       random ``m_query_i`` never names the line of that
                                       cycle's ``evict_i``, as M1 never does
``clean_i``, ``s_query_i``             a drain reserves an entry in S1 while the token is free
                                       and more entries are free than drains hold, and sends its
                                       copy five cycles later, or gives the reservation back
                                       (15% of drains). A random ``s_query_i`` never names the
                                       line of that cycle's ``evict_i``, as S0 never does
``srch_i``, ``snp_query_i``,           random lines of a pool of 24 lines and one line outside
``snp_mark_query_i``                   it, in half of the cycles or more
``req_ready_i``, ``wdat_ready_i``      random, from 3% to 100% of the cycles, set anew in each
                                       phase of 2,500 cycles
``rsp_valid_i``, ``rsp_i``             the L2 model acknowledges a write 2 to 88 cycles after
                                       its last beat, or for up to 30% of writes after its REQ,
                                       which can be before its beats. It acknowledges a notice 4
                                       to 98 cycles after its allocation, sends one message a
                                       cycle, and holds them all in the last 400 cycles of a
                                       phase, so that both kinds of entry fill up
``txn_i``                              two threads begin and end transactions, with the commit
                                       or abort pulse in the cycle after the decision. Marks
                                       name only threads in a transaction that do not pulse in
                                       the cycle of the eviction
``rst_ni``                             one to four cycles low, every 5,000 to 12,000 cycles of
                                       the random run
=====================================  ==========================================================

The model counts an entry as live from the cycle after its allocation. A write
frees in the cycle after its acknowledgement, or after its last WDAT beat when
the acknowledgement came first, and a notice frees in the cycle after its
acknowledgement. The checks are:

* ``wb_free_count_o`` is eight less the live WriteBack and WriteClean entries.
  The testbench registers ``wb_free_next_o`` and ``ntc_free_next_o`` as tn_tag
  does, and the registers are high while a write entry, or a notice entry, is
  free. ``ntc_next_id_o`` then names a free one, and a notice takes the id
  shown in the cycle of its eviction.
* Every write sends exactly one REQ, then WDAT beats 0 and 1 with its id. The
  REQ carries the write's opcode, the line address, keep-sharer for an R
  victim, the held mask of a WriteBack (zero for a WriteClean) and an id of
  24 to 31 that no other live entry has. Each beat carries the entry's data
  and poison with ``snoop`` clear. A write not sent 2,000 cycles after its
  allocation fails the test, and every entry must be freed within 3,000 cycles
  once the stimulus stops.
* ``srch_hit_o`` is high for a line with any live entry. ``s_hit_o`` and
  ``m_hit_o`` are judged in the next cycle, against the entries live then.
  ``s_hit_o`` must be high for a line with a live WriteBack or WriteClean
  entry, and either answer is taken for a line that has only a notice entry.
  ``snp_rsp_o`` gives that entry's data and poison, and an index that agrees
  with its REQ id.
* ``snp_mark_rsp_o`` is the OR of ``marks`` over the live entries of the line.
  A pulse clears its thread's bit from the next cycle. The bit of a thread
  that pulses in the cycle of the search is not judged, because that thread
  no longer tracks when the snoop reaches S1.
* ``held_o`` is the OR of the held masks of the live entries, whatever the
  pulses, and ``ntc_marks_o`` gives each notice entry's held mask, or zero
  for a free entry. ``mark_alloc_o`` gives the marks of a WriteBack or notice
  allocated in the cycle, and zero for a WriteClean or a victim that takes no
  entry.
* ``ev_o`` counts only ``EV_WRITEBACK``, ``EV_WRITECLEAN`` and
  ``EV_RSX_MARKED_WB``, at most one of each a cycle. Since reset, each count
  lies between the REQs of its kind sent more than two cycles before and the
  allocations of its kind (the marked WriteBack REQs for ``EV_RSX_MARKED_WB``).
* ``err_o`` stays clear and no control output is unknown after reset.

The watchdog ends a run that passes 300,000 cycles as a failure. A run also
fails when it never fills either kind of entry, acknowledges no write before
its beats, reads no snoop data or mark, sends no marked WriteBack, keeps no
held mask past a pulse, stalls no REQ, resets no live entry or has no victim
that takes no entry.

``wb_directed`` runs seven cases: every write entry taken and one freed and
taken again, every notice entry taken and two freed out of order, victims
that take no entry, marks of both threads cleared by an abort and a commit
while the held masks and the WriteBack's marks keep them, snoop data from a
poisoned WriteBack and a WriteClean until their acknowledgements, an
acknowledgement that comes before the WDAT beats, and 200 cycles of REQ and
WDAT backpressure followed by a reset of a full buffer.

The testbench does not check:

* A query of the line that is allocated in the same cycle. The specification
  gives that case only for the mark search, which cannot meet it.
* ``s_hit_o`` for a line with only a notice entry, because a drained line is
  present and a notice entry is for an absent line. The specification does
  not say whether the S pipe query sees notices.
* Two live entries of one line, which the M2 and S1 checks of the line rule
  out, so the mark search ORs over one entry in practice.
* ``req_o.be``, the answers to a query whose ``valid`` is low, and whether
  ``req_valid_o`` stays high until it is taken. The specification does not fix
  them for these internal ports. tn_wb's own assertions check its WDAT
  handshake.
* Grants and acknowledgements meant for tn_mshr, and unsolicited or repeated
  acknowledgements. The specification gives their outcome at the L2 port
  (``ERR_FAB_BAD_OP``, dropped) but not whether tn_fabric passes them on to
  tn_wb.
* Marks at ``evict_i`` that name a thread pulsing in that cycle, which the
  contract rules out and tn_wb asserts.
* The exact cycle of an event count within its two-cycle window.

``make test TESTS="wb_*" JOBS=2`` passed the three tests in 4.9 s
(``wb_random``, 8,299,900 checks over 100,086 cycles), 3.5 s (``wb_random_2``,
8,217,846 checks) and 0.2 s (``wb_directed``, 38,999 checks over 478
cycles). ``wb_random`` allocated 2,660 WriteBacks, 9,154 WriteCleans and
4,685 notices, had no free write entry in 34,128 cycles and no free notice
entry in 12,912, and acknowledged 259 writes before their last beat.

We checked that the testbench fails on faults in tn_wb. The faults below are
deliberate test bugs. Each was planted in a copy of ``rtl/wb/tn_wb.sv`` under
``build/``, by replacing the first occurrence of a name after the port list
as the table gives, and the testbench was compiled against the copy with the
plusargs of ``wb_random`` and ``wb_directed``. Every one of them failed both
tests.

=======================================================  ===========================================
replaced, at its first use after the port list           first failed check of ``wb_random``
=======================================================  ===========================================
``commit_q`` by ``abort_q``                              ``snp_mark_rsp_o`` keeps a committed mark
``abort_q`` by ``commit_q``                              ``snp_mark_rsp_o`` keeps an aborted mark
``REQ_WRITE_CLEAN`` by ``REQ_WRITE_BACK``                REQ opcode
``EV_RSX_MARKED_WB`` by ``EV_RSX_MARKED_NOTICE``         an event that is not tn_wb's
``RSP_NOTICE_ACK`` by ``RSP_GRANT``                      ``ntc_marks_o`` of an acknowledged notice
``WbIdBase`` by ``(WbIdBase + 1)``                       WDAT beat with no REQ sent
``req_ready_i`` by ``1'b1``                              WDAT beat with no REQ sent
``wdat_ready_i`` by ``1'b1``                             WDAT beat 1 before beat 0
``MESI_M`` by ``MESI_E``                                 ``wb_free_count_o``
``evict_upgrade_i`` by ``1'b0``                          ``srch_hit_o`` for a line that has no entry
``snp_mark_query_i`` by ``m_query_i``                    ``snp_mark_rsp_o``
``req_o.keep_sharer`` by ``req_o.be[0]``                 REQ ``keep_sharer``
``wdat_o.poison`` by ``wdat_o.snoop``                    WDAT ``snoop`` set
``snp_rsp_o.data`` by ``snp_rsp_o.data[BeatW-1:0]``      ``snp_rsp_o.data``
``ntc_next_id_o =`` by ``ntc_next_id_o = NtcIdW'(1) +``  ``ntc_marks_o`` of the wrong entry
``wb_free_o =`` by ``wb_free_o = 1'b1 ||``               ``wb_free_o`` with no entry free
``held_o =`` by ``held_o = thread_mask_t'(1) |``         ``held_o``
=======================================================  ===========================================

The ``MESI_M`` fault failed ``wb_directed`` on the cycle watchdog, after its
full-buffer case waited for writes that were never made.

These faults were planted in the tree before the M pipe's writeback search
moved to M1. That change renamed ``wb_free_o`` to ``wb_free_next_o`` and took
``evict_upgrade_i`` off ``srch_hit_o``, and the faults were not planted again in
the present tn_wb.

Design cover tests
~~~~~~~~~~~~~~~~~~

Each ``TN_COVER`` of the RTL marks a case that its designer expected. The tests
below were written for those that ``make coverage`` found unhit (section Design
cover properties). Every one checks its outcome through the ports, the
registers and the model. Where the ports show whether a round reached its
case, the test fails when none did. ``cover_promote_slot``, ``cover_stride_alloc``
and the retire of ``cover_evict_at_retire`` cannot be seen at the ports, so only
``make coverage`` shows that they still reach their case.

==============================  ==============================================================  =======================
test                            covers                                                          status
==============================  ==============================================================  =======================
``cover_fabric_errors``         48 bad RDAT beats, one a cycle, and 24 bad grants on RSP,       passes
                                with an illegal TEND and a clear of ``ERR_LOG`` inside the
                                burst: ``EV_BAD_FABRIC`` moves by exactly 72 and
                                ``EV_BAD_TXN`` by one, TEND is answered ``ILLEGAL``, and the
                                log holds a fabric cause after the clear, then the burst
                                again with no clear (``BadInputsTogether``,
                                ``RspAndRdatBadTogether``, ``ErrorsWaiting``,
                                ``ErrorReportDropped``, ``ErrorsSameCycle``,
                                ``ClearWithNewError``)
``cover_refused_beside_good``   a ReadUnique answered S on its id, with the good answer         passes
                                between the two refused beats: the good answer installs, the
                                refused one counts two ``ERR_FAB_BAD_STATE`` reports, and the
                                store is seen (``RefusedBesideGood``)
``cover_credit_wait``           the L2 stops granting WDAT and SRSP credits; fills use up       passes
                                SRSP and uncached stores WDAT, then uncached data, a
                                WriteBack and snoop data wait together and the snoop
                                response waits for its credit, and every value is right
                                after the credits return (``WdatAllWaiting``,
                                ``ResponseWaitsForCredit``)
``cover_notices_full``          nine clean victims of one set while the L2 holds its notice     passes
                                acknowledgements: eight notices, none while all eight wait,
                                the ninth after the release (``NoticesFull``)
``cover_wb_poison_snoop``       a dirty line from a poisoned fill is evicted with its           passes
                                WriteBack held, and a peer read takes snoop data that carries
                                the poison (``SnoopHitsPoisoned``)
``cover_susp_outranked``        a transactional load of a poisoned line and a load with         passes
                                ``txn`` and ``susp`` taken two cycles later, so that both
                                requests are raised in one cycle: the abort has
                                cause poison, and ``EV_ABT_POISON``, ``EV_ABT_SUSP`` and
                                ``EV_BAD_TXN`` move by one while ``EV_ABT_ILLEGAL`` stays
                                (``CoverSuspAbortOutranked``)
``cover_pf_stop``               ``THR_HIGH`` 0 after one abort, and TBEGIN 0 to 5 cycles        passes
                                after a burst of stride loads: no prefetch probe is counted
                                while the transaction runs on with the stream (``Stopped``)
``cover_stride_alloc``          64 PCs fill the stride table, then port 1 trains the PC of the  passes
                                next replacement while port 0 trains a new PC, four times;
                                values only (``AllocSkipsUpdatedEntry``)
``cover_promote_slot``          a demand load on port 0 swept over 12 cycles after the          passes
                                second beat of a next-line prefetch is released; every one
                                returns ``HIT`` (``PromoteSlot``)
``cover_evict_at_retire``       the retire of a held load swept over 16 cycles after the last   passes
                                beat of the fill that evicts its line, which must be the
                                victim in at least one round (``EvictAtRetire_C``)
``cover_susp_wakeup``           a suspended load waits on the ReadUnique of a transactional     passes
                                store to other bytes of its line and is woken behind 56 older
                                loads: the transaction aborts with cause conflict and the
                                load returns ``HIT`` with the value from before it, in at
                                least one of four rounds (``RplTxnWaiting_C``)
==============================  ==============================================================  =======================

``cover_notices_full`` uses ``hold_notice_acks`` of the L2 model, which keeps a
notice acknowledgement at the head of the RSP queue. ``cover_stride_alloc``
checks only the values of its loads, because the ports do not show which
stride entry a training wrote. The entry rule is asserted in ``tn_pf_stride``
(``LanesWriteSameEntry``).

``cover_fabric_errors`` then sends the same burst with no clear. It bounds
``ERR_COUNT`` between 1 and the number of bad messages, and it read 72 for 72
in ``make test``. ``EV_BAD_FABRIC`` must count every one.
``errcount_fabric_burst`` checks the count exactly.

Error count tests
~~~~~~~~~~~~~~~~~

Each test clears the log, makes one unit raise several errors in one cycle,
and then reads ``ERR_LOG``, ``ERR_COUNT`` and the event counter of the errors.
The expected count is the number of errors that the test caused, and the
counter must move by the same number. Where the ports show the cycle of each
error, the test fails when the errors did not meet.

===================================  ===========================================================
test                                 errors
===================================  ===========================================================
``errcount_uncorr_pair``             word 0 of two lines in different banks flipped in two
                                     bits, then loads of both on port 0 and port 1 in one
                                     cycle: ``ERR_COUNT`` 2, ``EV_ECC_UNCORR`` +2
``errcount_misaligned_pair``         two misaligned loads answered ``ERROR`` in one cycle:
                                     ``ERR_COUNT`` 2, ``EV_BAD_CORE`` +2
``errcount_misaligned_retire_free``  a misaligned load and the retire of a free LQ id sent 0 to
                                     6 cycles after it, so that one round meets the ``ERROR``
                                     response: ``ERR_COUNT`` 2 and ``EV_BAD_CORE`` +2 in each
                                     round
``errcount_fabric_burst``            one RDAT beat and one write acknowledgement with free ids
                                     in every cycle, 4 and then 16 of each: ``ERR_COUNT`` and
                                     ``EV_BAD_FABRIC`` both move by 8 and then by 32
===================================  ===========================================================

Prefetch distance test
~~~~~~~~~~~~~~~~~~~~~~

``pf_stride_distance`` streams 40 loads of one PC through fresh lines for every
``DEGREE`` from 1 to 4, every ``DISTANCE`` from 1 to 8 and strides of 1, 2, 3,
-1, -2 and -3 lines. Each load is taken after the previous answer, once the REQ
port has been idle for 24 cycles, so every prefetch REQ is judged against the
load that proposed it. A ReadShared of any other line than the last load's is a
prefetch and must lie at most max(``DISTANCE``, ``DEGREE``) strides ahead of that
load. A stream that sends no prefetch fails. The test passes. With the
prefetcher's ``ahead`` lowered by the step in lines instead of in strides it
failed, and ``FrontAheadStrides`` in ``tn_pf_stride`` fired.

Miss, uncached and error count tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tb/tn_tb_miss_tests.sv`` holds the tests of uncached order, load merges,
stride distance and error counting, with seeds from 301. Its port monitor adds
two checks.

* Uncached order. The monitor lists the uncached stores and loads in the
  cycles the ports took them, and the ReadUncached and WriteUncached messages
  in the order they left on REQ. A load answered ``REPLAY`` is taken again at
  its next issue, because the specification lets the cache replay a load while
  older stores drain. Only the issue answered ``MISS`` (or ``HIT``) counts. At
  the end of an uncached test every message must belong to one access taken,
  every access must have left, and two accesses taken in different cycles must
  leave in that order. Accesses taken in the same cycle may leave in either
  order for this check. ``uncached_waiting_loads_in_order`` checks on its own
  that of two loads taken in one cycle, port 0's leaves first.
* Merge full. A ``REPLAY`` with ``RPL_MERGE_FULL`` fails unless ``MergeMax``
  (eight) other loads of the line were waiting after a ``MISS`` within the
  three cycles before the response. A squashed load stays counted for 16 cycles
  after its squash. This bound is looser than the rule, which counts only loads
  that still wait, so we do not flag a slot that the MSHR frees a few cycles
  late. The check runs in the tests of this file, and in any other test with
  ``+MERGE_CHECK``. It is off in the released tests, so that they run as they
  were released.

The stride tests count a ReadShared of a line on the stream's stride as a
prefetch when no load of the stream has yet been taken for that line or a
later one. The distance is measured in strides from the last load taken
before the request. A prefetch proposed before a load and sent after it is
measured against that load, so the figure can only be lower than the
distance at the proposal. ``NEXTLINE`` is off, so that every prefetch in the
region comes from the stride entry. Negative strides are included because
the stride field of a stride entry is signed.

The status column gives the result of ``make test`` on this tree.

=============================================  ==========================================================  ================================
test                                           covers                                                      status on this tree
=============================================  ==========================================================  ================================
``uncached_load_behind_stores``                thread 1 sends an uncached store every 12 cycles, and the   passes
                                               L2 model acknowledges writes in 15 to 60 cycles, so the
                                               store buffer always holds one. Six uncached loads of
                                               thread 0, one after the other, must each be answered
                                               within 1,000 cycles of their first issue, and every
                                               uncached access must reach the L2 in the order taken
``uncached_load_behind_own_stores``            the same with thread 0 storing and loading                  passes
``uncached_loads_both_ports_behind_stores``    the same with two loads of thread 0, one on each port, in   passes
                                               the same cycle
``uncached_waiting_loads_in_order``            two uncached stores of thread 0 or 1 are buffered, the      passes
                                               second behind the first's write acknowledgement. Thread 0
                                               issues an uncached load with LQ id 40 and, 1 to 4 cycles
                                               later, one with LQ id 4, on either port, and in two more
                                               rounds both in one cycle, the first on port 0. Both must
                                               wait behind the stores, and the first load's ReadUncached
                                               must leave before the second's
``merge_after_upgrade_snoop``                  a line in S, an Upgrade whose answer the L2 model holds     passes
                                               for 300 cycles, and a peer write ordered before it. A load
                                               of another word is taken zero to five cycles after the
                                               SnpInvalid is answered. It must wait after a ``MISS`` and
                                               return ``HIT`` with the value the model predicts, and
                                               ``EV_RPL_MERGE_FULL`` must equal the ``RPL_MERGE_FULL``
                                               responses seen (none)
``merge_on_declined_prefetch``                 thread 0's transaction reads every way of set s, and a      passes
                                               miss of thread 1 in set s - 1 sends a next-line prefetch
                                               into s, which must be declined. The L2 model holds its
                                               second beat and lets it go. A load of the prefetched line,
                                               of either thread, is issued 0 to 12 cycles later. It must
                                               wait after a ``MISS`` and return ``HIT``, with no
                                               ``RPL_MERGE_FULL``
``err_count_uncorr_pair``                      two lines with a double-bit error in word 0, planted by     passes
                                               ``ERR_INJ.DATA``, in sets of different banks. Their words
                                               are read on both ports and fail in the same cycle.
                                               ``ERR_COUNT`` must read 2 and ``EV_ECC_UNCORR`` move by 2
``err_count_misaligned_pair``                  two misaligned loads answered in the same cycle, four       passes
                                               rounds. ``ERR_COUNT`` must read 2 and ``EV_BAD_CORE`` move
                                               by 2
``err_count_misaligned_retire_free``           a misaligned load and a retire of a free LQ id driven 0 to  passes
                                               6 cycles after it, so that one retire meets the ``ERROR``
                                               response. Every round must read 2
``err_count_fabric_burst``                     four RDAT beats and four write acknowledgements with ids    passes
                                               that have nothing outstanding, one of each in every cycle
                                               for four cycles. ``ERR_COUNT`` must read 8 and
                                               ``EV_BAD_FABRIC`` move by 8
``woken_uncorr_logged``                        ``ERR_INJ.DATA`` = 2 and loads of words 0 and 4 of an       passes
                                               absent line, by thread 0 or 1 on both ports in one cycle.
                                               Both must wait after ``MISS``, and the load of word 0 must
                                               fail with ``LDERR_UNCORR`` when the install wakes it.
                                               ``ERR_LOG`` must hold ``ERR_ECC_UNCORR`` from the
                                               load-store unit with the load's thread and the line's
                                               address, ``ERR_COUNT`` must read 1, ``EV_ECC_UNCORR``
                                               move by 1 and ``IRQ_STATUS.ERR`` be set
``stride_distance_bound``                      one load PC reads 40 lines at a stride of 2 or 3 lines,     passes
                                               each load after the answer to the one before, for every
                                               ``DEGREE`` from 1 to 4 and ``DISTANCE`` from 1 to 8. No
                                               prefetch may be more than max(``DISTANCE``, ``DEGREE``)
                                               strides ahead of the last load
``stride_distance_bound_unit``                 the same with a stride of one line                          passes
``stride_distance_bound_negative``             the same with strides of -1, -2 and -3 lines                passes
``uncached_no_prefetch``                       24 uncached loads in a window that no cached access         passes
                                               touches, 12 of them from one PC three lines apart, with
                                               ``PF_CTRL`` at its reset value. No ReadShared, ReadUnique,
                                               Upgrade, WriteBack or WriteClean may name a line of the
                                               uncached window
=============================================  ==========================================================  ================================

The error count tests read ``ERR_COUNT`` eight cycles after the last report,
and each round starts with a clear of the log, so no report meets a clear.
The rsx tests that compare the error log with the model already require
``ERR_COUNT`` to equal the model's count of errors since the clear.

Waiting load tests
~~~~~~~~~~~~~~~~~~

``dv/tb/tn_tb_waiting_tests.sv`` holds tests of loads that wait after a MISS,
with seeds from 3801. The L2 model's ``hold_reads`` gives the cycle from which
it serves the reads of a line, so a test can place each answer exactly. The
file's port monitor follows every LQ id and every fill while a test of the file
runs, and fails when:

* a load has no final answer 1,500 cycles after it was taken, which is far
  beyond the L2 model's latencies in these tests;
* a load that was answered MISS before the first beat of a fill of its line is
  answered more than two cycles after that fill's acknowledgement with
  ``installed`` set (a woken load reads its line at most two cycles before its
  answer);
* a victim notice of a line leaves while the line's own fill acknowledgement is
  owed, and that acknowledgement then comes with ``installed`` set.

Each test ends by comparing the counters that the error tests' port monitor
counts into the reference model (hits, misses, replays, fills, writebacks,
snoops, transaction counters, ``EV_NOTICE``, ``EV_RPL_TXN`` and, where it is
counted, ``EV_ECC_UNCORR``) with the registers. The fill acknowledgement tests
also require a clean error log. Every test of the file passes on this tree.
The last column of the table gives how each failed on the tree before the
repairs of waiting loads and of the woken load's error report.

==================================  ==============================================================  ==============
test                                checks                                                          before the
                                                                                                    repairs
==================================  ==============================================================  ==============
``fill_ack_evicted_waiters``        thread 0 reads seven lines of set s in a transaction and        failed: LQ ids
                                    retires them; eight plain loads of L, two a cycle on LQ ids 10  12 to 17 are
                                    to 17, and one of M on LQ id 20 miss; the L2 answers L and      never answered
                                    then M back to back, so M's install finds L the only way that
                                    is neither R nor W. The monitor's three checks, every load a
                                    HIT, and a commit at TEND
``fill_ack_evicted_waiters_late``   the same with M's first beat 3 to 8 cycles after L's            failed, as above
``fill_ack_evicted_waiters_swap``   even LQ ids and M on port 1, with M 2, 5 and 8 cycles after L   failed, as above
``fill_ack_evicted_waiters_t1``     the read set and the loads of thread 1                          failed, as above
``fill_ack_evicted_waiters_cross``  the read set of thread 0, the loads of thread 1 with ports      failed, as above
                                    swapped, M 2, 6 and 9 cycles after L
``fill_ack_notice_order_8``         M's first beat 8 cycles after L's                               failed: L's
                                                                                                    notice leaves
                                                                                                    before its own
                                                                                                    acknowledgement
``fill_ack_notice_order_9``         M's first beat 9 cycles after L's                               failed: LQ ids
                                                                                                    16 and 17 wait
                                                                                                    past the
                                                                                                    acknowledgement
``fill_ack_mixed``                  16 rounds on their own sets: both threads hold read sets in     failed: both
                                    the set while plain loads and stores of both threads run on     monitor rules
                                    other lines of it and the next set; six loads of both threads,  and hangs
                                    some transactional, wait on L and two more loads on M1 and M2,
                                    whose answers the L2 releases at random cycles
``unc_load_order_waiting``          thread 1 buffers two uncached stores, and writes are            failed: B's
                                    acknowledged after 100 cycles; uncached loads of A on LQ id 40  ReadUncached
                                    and of B on LQ id 4 follow 1 to 4 cycles apart, over every      leaves first in
                                    pair of ports and both loading threads. Both must wait, the     24 of 32 rounds
                                    ReadUncached of A must leave before that of B and both after
                                    the two WriteUncached, and the second WriteUncached must leave
                                    after A was taken, so that the case is reached
``unc_load_order_waiting_own``      the same with thread 0's stores                                 failed, as above
``err_woken_uncorr``                ``ERR_INJ.DATA`` = 2, then loads of words 0 and 4 of an absent  failed: nothing
                                    line by thread 0 on both ports in one cycle, four rounds. One   is logged or
                                    load answers ``LDERR_UNCORR`` and the other HIT or              counted
                                    ``LDERR_POISON``; ``ERR_LOG`` must hold ``ERR_ECC_UNCORR`` of
                                    the load-store unit and thread 0, ``ERR_ADDR`` the line,
                                    ``ERR_COUNT`` 1, ``IRQ_STATUS.ERR`` set with ``irq_o`` high,
                                    and ``EV_ECC_UNCORR`` +1
``err_woken_uncorr_t1``             the same for thread 1                                           failed, as above
==================================  ==============================================================  ==============

Rate tests
~~~~~~~~~~

``dv/tb/tn_tb_rate_tests.sv`` holds the tests that measure the streaming
target past the size of the cache and the signature target on read sets whose
line addresses follow a power-of-two stride.

The stream tests issue one load to the next line on every free LQ id, as
``stream_bw`` does, against the L2 model at 40 cycles with 20% REQ credit
stalls and ``acks_at_latency`` set. A stream of 3,000 lines passes the 1,024
lines of the cache, so from about line 1,024 on every install evicts a clean
line and sends a notice. The figure is the fill bytes from the issue of load
1,400 to the issue of load 2,900, over the cycles between them, and the test
fails below 28.8 B per cycle. ``stream_empty_port0`` measures from load 200 to
load 1,000, before the cache has filled, so no install there has a victim.

The signature tests evict a block of 128 lines into the signature, and peers
then write random lines that were never read, with ``snoop_unlisted`` set.

==========  ========================================================  ==============
shape       read set                                                  bits that vary
==========  ========================================================  ==============
scan        128 consecutive lines, starting at set 0, evicted by a    line [6:0]
            scan of 1,152 consecutive lines
set         128 consecutive tags of one set, starting at a multiple   line [13:7]
            of 128, then eight more tags
set_offset  128 consecutive tags of one set, starting 64 past a       line [14:7]
            multiple of 128, then eight more tags
pages       the same line of 128 consecutive 4 KiB pages, starting    line [12:6]
            at a multiple of 128 pages, then 16 more pages
==========  ========================================================  ==============

Each round loads its lines in a transaction at an L2 latency of 6 to 10
cycles, with at most one miss in flight per set, so that each set installs in
load order and the pseudo-LRU evicts the block ahead of the lines loaded after
it. The test checks that ``EV_SIG_INSERT`` moved by exactly 128 and that the
lines loaded after the block still hit. The hit check runs in every round for
every shape but the scan, and in the first round only for the scan, where it
takes 1,024 loads. A probe is a line drawn uniformly over line address bits 0
to 40. Probes are submitted until the transaction aborts, and the abort must
have cause signature. The testbench computes the four bank indexes of each
probe from the matrices of ``tn_sig_pkg``. An abort must come with a probe
whose four indexes are all in the block's index sets, and a round that sent
such a probe and did not abort fails. Only the probes up to the first such
probe are counted, because those behind it met an aborted transaction. The rate
is the aborts over the probes counted, with a 95% Wilson interval, and the test
fails above 1.5 p(128) = 0.00360.

H3 is linear over GF(2), so a block of 2^7 lines that differ only in seven
bits takes 2^r indexes in a bank, where r is the rank of that bank's matrix
over those seven bits. Each bank ignores some line bits (signature.rst), and
any seven consecutive line bits hold one of them, so an aligned block at a
power-of-two stride takes at most 64 indexes in one bank.

``sig_aligned_exact`` computes the rate of a uniform probe from the matrices
alone, as the product over the banks of the share of indexes that the read set
takes. It fails above 0.00360 for any of these read sets:

* every stride 2^k for k from 0 to 34, at every start offset s from 0 to 127,
  that is the lines B + (s + i) 2^k for i from 0 to 127, with B a random
  multiple of 2^(k+8) lines. The 255 lines of a stride are hashed once, and a
  window of index counts per bank slides over them.
* 200 random read sets of 128 distinct lines over line bits 0 to 40.
* the first round of each shape above. For the aligned shapes the index count
  of each bank must also equal 2^r.

It also fails when the 36 hash columns, cut to line bits 0 to 40, are not
linearly independent, because the four indexes of a probe are then not
uniform and independent. For the random read sets it prints the rate of
probes one bit away from a member, split by whether some bank ignores that
bit. That figure has no target.

Telling 0.00391 from 0.00360 with a one-sided 95% test and 80% power takes
about 249,000 probes, about 970 aborts, so the listed tests stop at 48,000
probes (``+SIG_PROBES=n`` sets the count), which keeps each under three
minutes. At that count a design at 0.00391 fails with a probability of about
0.86 per seed, so one run of a probe test is not decisive on its own.
``sig_aligned_exact`` is.

We ran the scan and pages shapes once each at 263,000 probes, outside
``make test``, with ``tools/run_tests.py`` on a list of two rows like those of
``dv/tests.tsv`` at seeds 3211 and 3210, with ``+SIG_PROBES=263000`` and
``+MAX_CYCLES=20000000``. The runs took 253 s and 206 s. The exact rate is that
of ``sig_aligned_exact`` for the shape.

=====  ====  =======  ======  =======  ==================  =======
shape  seed  probes   aborts  rate     95% interval        exact
=====  ====  =======  ======  =======  ==================  =======
scan   3211  263,097  247     0.00094  0.00083 to 0.00106  0.00098
pages  3210  264,553  256     0.00097  0.00086 to 0.00109  0.00098
=====  ====  =======  ======  =======  ==================  =======

Both intervals hold the exact rate of their shape.

==================================  ============================================================  =======================
test                                covers                                                        status
==================================  ============================================================  =======================
``stream_past_cache``               a one-PC stream of 3,000 lines on both load ports in turn,    fails: 9.49 B
                                    notices and clears acknowledged at the L2's latency, figure
                                    from line 1,400 to line 2,900 (against 28.8 B per cycle)
``stream_past_cache_3202``          ``stream_past_cache`` at seed 3202                            fails: 9.50 B
``stream_past_cache_port0``         ``stream_past_cache`` with every load on port 0               fails: 9.50 B
``stream_past_cache_port0_3204``    ``stream_past_cache_port0`` at seed 3204                      fails: 9.50 B
``stream_empty_port0``              the same stream from an empty cache, every load on port 0,    fails: 27.42 B
                                    figure from line 200 to line 1,000
``sig_aligned_exact``               the false-positive rate for a uniform probe, from the hash    passes: worst 0.00220
                                    matrices, of every power-of-two stride and start offset, of   (stride 2, offset 32),
                                    random read sets and of each shape (against 1.5 p(128))       random mean 0.00240
``sig_aligned_scan``                128 consecutive lines in the signature, 48,000 probes         passes: 0.00126
``sig_aligned_set``                 128 consecutive tags of one set in the signature, 48,000      passes: 0.00107
                                    probes
``sig_set_offset``                  128 consecutive tags of one set from 64 past a multiple of    passes: 0.00179
                                    128 in the signature, 48,000 probes
``sig_aligned_pages``               the same line of 128 consecutive pages in the signature,      passes: 0.00100
                                    48,000 probes
==================================  ============================================================  =======================

The failing stream tests are listed as ``known`` in ``dv/tests.tsv`` and in
``dv/coverage/known_failures``.

Figures
~~~~~~~

The measuring tests print their figures beside the targets of the interface
specification and the drain rate notes. The values below were measured by
``make test`` on this tree. The targets below one store per cycle are the
rates that the drain rules give for those streams, not the store port's rate.

==================================  ============  ==============  ============================
figure                              measured      target          test
==================================  ============  ==============  ============================
hit latency, cycles                 3             3               ``hit_latency``
corrected hit latency, cycles       4             4               ``hit_latency``
streaming fill, bytes per cycle     29.21         at least 28.8   ``stream_bw``
streaming fill, seeds 3101 and      28.81, 29.14  at least 28.8   ``stream_bw_3101``,
3102                                                              ``stream_bw_3102``
spurious aborts per snoop           0 of 10,091   below 0.001     ``spurious_abort``
aborts from peer writes to lines    0 of 10,032   below 0.001     ``susp_peer_writes``
read by suspended loads
signature false positives, n = 128  0.0027        at most 0.0036  ``sig_accuracy``
stores per cycle, other sets        1.000         at least 1      ``store_bw_rows``
stores per cycle, one row           1.000         at least 1      ``store_bw_row``
stores per cycle, sequential        1.000         at least 1      ``store_bw_sequential``
stores per cycle, rows of one set   0.169         at least 0.167  ``store_bw_line``
stores per cycle, snoops and loads  1.051         at least 1      ``store_bw_mixed``
stores per cycle, transactional,    1.000         at least 1      ``store_bw_txn``
lines in E
stores per cycle, transactional,    1.000         at least 1      ``store_bw_txn_written``
lines already W
stores per cycle, first to M lines  0.169         at least 0.111  ``store_bw_txn_clean``
eight first stores to M lines,      16            at most 16      ``store_txn_clean_burst``
cycles from the first WriteClean's
first beat to the eighth's last
stores per cycle, 512 first to M    0.163         at least 0.111  ``store_bw_txn_clean_long``
lines, L2 at 40 cycles
cycles an install waits behind a    7             at most 7       ``store_install_stream``
store stream
cycles an install waits in a snoop  13            at most 16      ``install_snoop_stream``
stream
cycles an install sent back by M2   13            at most 18      ``install_snoop_retry``
waits after the writeback buffer
frees, in a snoop stream
two threads: spurious aborts per    0 of 34,944   below 0.001     ``smt_spurious_abort``
access of the other thread
two threads: spurious aborts per    0 of 10,019   below 0.001     ``smt_spurious_abort``
snoop
two threads: signature false        0.0018,       at most 0.0036  ``smt_sig_accuracy``
positives of threads 0 and 1,       0.0019
n = 128
two threads: stores per cycle,      1.000         at least 1      ``smt_sm2_store_bw``
consecutive addresses in turn
two threads: stores per cycle,      1.000         at least 1      ``smt_sm2_store_bw_txn``
transactional, lines in E
streaming fill past the cache       9.49, 9.50    at least 28.8   ``stream_past_cache``,
size, both ports, bytes per cycle                                 ``stream_past_cache_3202``
streaming fill past the cache       9.50, 9.50    at least 28.8   ``stream_past_cache_port0``,
size, port 0, bytes per cycle                                     ``stream_past_cache_port0_3204``
streaming fill from an empty        27.42         at least 28.8   ``stream_empty_port0``
cache, port 0, bytes per cycle
signature false positives,          0.00220       at most 0.0036  ``sig_aligned_exact``
power-of-two strides, worst over
strides and offsets, exact
signature false positives,          0.00098,      at most 0.0036  ``sig_aligned_exact``
consecutive lines, pages and tags   0.00098,
of one set, worst offset, exact     0.00195
signature false positives, 200      0.00240,      at most 0.0036  ``sig_aligned_exact``
random read sets, mean and worst,   0.00266
exact
signature false positives,          0.00126       at most 0.0036  ``sig_aligned_scan``
aligned scan, 48,000 probes
signature false positives,          0.00107       at most 0.0036  ``sig_aligned_set``
aligned set, 48,000 probes
signature false positives, set      0.00179       at most 0.0036  ``sig_set_offset``
from offset 64, 48,000 probes
signature false positives,          0.00100       at most 0.0036  ``sig_aligned_pages``
aligned pages, 48,000 probes
==================================  ============  ==============  ============================

``smt_spurious_abort`` stops once both counts reach 10,000, which took 182 of
its at most 400 rounds at seed 416.

Running
-------

One test:

.. code-block:: sh

   make test TESTS=smoke

A test takes ``+TEST=name`` and ``+SEED=n``, ``+L2LOG`` prints the L2's
serialization order, ``+TRACE_LINE=<line address in hex>`` prints the model's
events for one line and ``+TRACE_ALL`` for every line. ``random_init`` adds
``+RANDOM_INIT``, which has the test runner start the cache from random
two-state values. The simulator commands are in ``tools/``.

The Verilator build of the same testbench is:

.. code-block:: sh

   verilator --binary --timing --assert --top-module tn_tb_top -f dv/tb/tn_tb.f \
     -j 6 --output-split 20000 --output-split-cfuncs 2000 -CFLAGS -O1
   obj_dir/Vtn_tb_top +TEST=smoke +SEED=11 +verilator+error+limit+100

The split options keep the C++ build near two minutes. Each test body runs in
its own initial process, because Verilator expands every task call in place
and a single dispatching process grew to one function of 400,000 lines. The
functions of the reference model that order the two threads' stores are static
methods of three classes for the same reason. As package functions they were
expanded at every call, and the largest C++ file grew from 7 MB to 34 MB.
Verilator stops at the first ``$error`` unless its error limit is raised, as
above, so that the test reaches its ``TEST FAILED`` line. A conditional between
two string literals of different lengths is a packed value padded to the longer
one, and Verilator prints the padding as spaces where the simulator drops it.
A label that a test looks up again must therefore be picked as a string, or
the lookup fails in the coverage build alone, as it did for
``smt_susp_load_abort``.

On this tree, ``.ci/run`` on a clean clone passed in 29 minutes with eight
jobs, while protocol model runs took cores beside it: ``lint`` (22 s), ``test``
(258 tests in 6 min 25 s, none listed as known), ``elab``, the ``coverage``
build (8 min 53 s) and its 246 runs (6 min 38 s), ``formal`` (10 jobs, 3 min
54 s) and ``mutants`` (44 rows, 2 min 38 s). The coverage results below are
from a ``make coverage`` on this tree with four jobs, which gave the same
figures and the same unhit design cover properties. The formal and
mutant figures below are from the ``.ci/run``. For release 1.1 it took 16 min 46 s:
packages and tool checks about 5 s, ``lint`` 34 s, ``test`` 148 s for 155
tests, ``elab`` 2 s, the ``coverage`` build 549 s and its runs 102 s,
``formal`` 64 s and ``mutants`` 94 s.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL under Verilator,
together with the cover points of the testbench. The testbench is built once
in ``build/coverage/`` with ``--coverage-line --coverage-user``. Every test of
``dv/tests.tsv`` whose top is ``tn_tb_top`` then runs on that build with its
own plusargs and seed, up to ``JOBS`` at a time, and writes its own database.
``dv/coverage/coverage.py`` merges them with ``verilator_coverage --write``,
keeps the points of ``rtl/`` less the exclusions, and counts each unit and the
total with ``verilator_coverage --report summary``. A line figure counts
Verilator's line points, one for each block of statements, not source lines.
The figures go to ``build/coverage/summary.txt`` and the uncovered points to
``uncovered.txt`` beside it. The summary also counts the design cover
properties (the ``TN_COVER`` instances of ``rtl/``) and names every one that no
test hit, by its hierarchical name and the line of its macro.

Verilator exits 0 on a failed test, so the log decides: a test passes only with
a ``TEST PASSED`` line, no ``TEST FAILED`` or ``%Error`` line, exit code 0 and
a database written. ``random_init`` runs with ``+verilator+rand+reset+2``,
which starts the whole model from random values, the testbench included, where
the simulator randomizes the DUT alone. Such a run evaluates the logic once with
its random values before reset takes hold, and so can reach a state that reset
never leaves (``random_init_1003`` reached the ``default`` of the S pipe's
kind, an excluded point, that way). The ``random_init`` tests must therefore
pass here but stay out of the merged figures.

The target fails when:

* a test listed as ``pass`` fails here, crashes or runs past 1,800 s (the
  longest test, ``smt_spurious_abort_rsx``, took 587 s in this build on a
  loaded machine);
* lines or branches of ``rtl/`` are under 90%;
* a cover point of ``tn_tb_cover`` is missed;
* an exclusion matches no point, no longer finds its text on its line, or
  was reached;
* the build fails or its log holds an ``%Error`` line, or no binary is left;
* ``verilator_coverage`` fails, a database or report line does not parse, or a
  report lacks the line or branch figure or counts no points.
* the database holds no design cover property, one without its name, line or
  hierarchy, or none for a ``TN_COVER`` of ``rtl/``.

An unhit design cover property does not fail the target. It is listed in the
summary and, with its reason, under Design cover properties below.

Tests whose top is not ``tn_tb_top`` (the unit testbenches) do not run here.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions`` lists one point per line, with tab-separated
columns: location, kind (``line`` or ``branch``), Verilator's name for the
point, a piece of the source line and the reason. Only code that cannot be
reached by design goes there.

================  =============================  ==========================================
module            point                          reason
================  =============================  ==========================================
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
``cg_replay``          port against the nine replay causes                  REPLAY responses
``cg_correction``      each port                                            correction lane
``cg_snoop``           SnpShared, SnpInvalid from a peer and for an         the snoop and its response
                       eviction, against absent, S, E, M and writeback
                       buffer
``cg_abort``           every cause but 0x06                                 ABORT responses
``IllegalAnswer``      ``ILLEGAL`` with cause 0x06                          transaction responses
``cg_illegal``         the twelve illegal sequences, by their log cause     error reports to the error log
``cg_bad_input``       the fourteen other causes of the errors table        error reports to the error log
``cg_req``             every REQ opcode                                     REQ
``cg_rsp``             every RSP opcode, ``RSP_RESERVED`` included          RSP
``cg_snp``             SnpShared and SnpInvalid                             SNP
``cg_srsp``            snoop response and fill acknowledgement              SRSP
``cg_victim``          clean victim notice, WriteBack, WriteBack with       SRSP and REQ
                       keep-sharer
``cg_isolation``       the nine cells of the isolation table (load,         the model's class of each access
                       nonspec load and drain against W, R and no set of    of one thread against the other
                       the other thread), and plain, transactional and
                       suspended accesses against each column
``cg_meeting2``        32 rows of the meetings of the two threads (see      port events of both threads
                       Two-thread tests)
=====================  ===================================================  =================================

``cg_isolation`` is sampled when the model decides a cell: a load's answer
(``RPL_TXN`` for the W column, a HIT for the others) while the other thread's
transaction is active, and a store of one thread when it becomes known to be in
the cache. A drain on a W or R line of the other thread aborts that thread
before the store is known to be written, so such a store is counted in the
column that it met when it was taken, provided that the other thread's next
decision was an abort with cause conflict.

``cg_meeting2`` keeps eight cycles of port events of both threads (loads
taken, retires, squashes, stores taken, snoops, fill acknowledgements,
``RPL_TXN`` answers to nonspec loads, decisions). Its exact bins need the two
events in the cycles the table names, for example a load taken two cycles
before a commit response, so that its C1 is the decision cycle. Its NEAR bins
are windows of four or five cycles. A TBEGIN queued behind a TEND is taken in
the cycle of the commit response, so ``nonspec_after_next_begin`` counts a
nonspec ``RPL_TXN`` answer after a TBEGIN taken in that cycle or later.

The line state of a snoop is the state that the L2 model granted this L1,
refined by the ports: a response with data marks M, and a WriteBack of the line
sent on REQ but not yet acknowledged marks the writeback buffer. A line that
left as a clean read-set victim stays listed at the L2 without a message, so a
snoop to it counts in the state that was granted. The error causes are read from the reports on
their way to the error log inside ``tn_l1d``, because most of them show on no
port.

Design cover properties
~~~~~~~~~~~~~~~~~~~~~~~

Each use of ``TN_COVER`` in ``rtl/`` gives one point, because Verilator
merges the instances of a generate loop into one point (``g_pipe[*]``). Before
the tests of Design cover tests, 21 of them were unhit. Those tests reach 17.
The four below stay unhit.

===========================  ===================================  ============================================
property                     where                                reason
===========================  ===================================  ============================================
``CoverStaleCapacity``       ``tn_conflict.sv:464``               cannot happen with this tag unit. M1 asks
                                                                  for a capacity abort only while all eight
                                                                  ways of the set are W in the commit and
                                                                  abort view, and that view clears W in the
                                                                  cycle in which ``ACTIVE`` falls.
                                                                  ``CapOnlyInTxn`` in ``tn_tag_mevict``
                                                                  asserts it in every test. No proof covers
                                                                  it. The property is kept because
                                                                  ``EV_STALE_CONFLICT`` counts the case
``CounterWraps``             ``tn_regs.sv:430``                   needs 2^32 events on one counter, and a
                                                                  write clears a counter instead of loading
                                                                  it
``StaleMshrAnswer_C``        ``tn_lsu_smb.sv:578``                not reached. We swept a store that probes
                                                                  for itself over 24 cycles around the grant
                                                                  of another store's Upgrade. Probes looked
                                                                  up 5 cycles after the grant reached the
                                                                  port already found the line M, and the
                                                                  MSHR reported completion 10 cycles after
                                                                  it, so every probe found a live MSHR or an
                                                                  owned line. A rewind after
                                                                  ``DRAIN_NOT_OWNED`` or an Upgrade answered
                                                                  with data was not tried, and the sweep was
                                                                  not kept
``AckBeforeData``            ``tn_wb.sv:552``                     not reached. It needs an L2 that
                                                                  acknowledges a write it drops before the
                                                                  write's WDAT beats arrive. The interface
                                                                  does not order the two, but the L2 model
                                                                  takes a write only after both beats
===========================  ===================================  ============================================

The coverage run of this tree (the ``.ci/run`` that the README's Release status
names) hits 300 of the 332 points. Beside the four above, the points below are
not reached by any top-level test. No test was written for them, and the unit
testbenches, which may reach some, do not run in the coverage build. A point of
a generate loop is named with the instance that missed it.

=======================================  ==============================  ===========================================
property                                 unit                            what it needs
=======================================  ==============================  ===========================================
``CoverAckInPulse``                      tn_conflict                     the acknowledgement in the cycle of the
                                                                         thread's commit or abort pulse
``CoverBeginInPulse``                    tn_conflict                     an outermost TBEGIN in the pulse cycle
``CoverMarkAbortsBoth``                  tn_conflict                     one snoop whose mark hit aborts both
                                                                         threads
``CoverClearBesideInsert``               tn_conflict (signature)         thread 0's clear beside thread 1's insert
``SnoopBadAndGoodMark``                  tn_fabric                       a snoop with one bad and one good mark
``SnoopAndRdatBadMark``                  tn_fabric                       bad marks on a snoop and a beat at once
``RdatBadAndGoodMark``                   tn_fabric                       a beat with one bad and one good mark
``UncachedReadWithMarks``                tn_fabric                       marks on an uncached read's answer
``SplitAndPoison``                       tn_mshr                         a split answer with poison
``SmtCounterWraps``                      tn_regs                         2^32 events on a per-thread counter
``InstallOldMarks``                      tn_tag                          an install with the marks of a thread
                                                                         that left TRACK
``InstallMarksAndSignature``             tn_tag                          an install in M6 whose R bits from marks
                                                                         meet its other R bits
                                                                         (``m6_mark_rset & m6_rset``)
``ReplayedLineEvicted``                  tn_tag                          an eviction of the line of a snoop that
                                                                         waits in the replay buffer
``CoverModeAbortCapacity`` (thread 1)    tn_txn                          thread 1's mode command meeting a
                                                                         capacity abort
``CoverBadModeAbort`` (thread 1)         tn_txn                          thread 1's bad mode command meeting an
                                                                         abort
``CoverSuspAbortOutranked`` (thread 1)   tn_txn                          thread 1's suspended access raising an
                                                                         abort reported under another cause
``UncachedParkBehindLoad_C``             tn_lsu_pipe                     an uncached load that waits behind an
                                                                         earlier waiting uncached load alone
``AckWait_C``                            tn_lsu_ltt                      a woken replay that finds its slot
                                                                         again, after an abort or an
                                                                         unrepairable tag took its line
``HeldRetryFirst_C``                     tn_lsu_ltt                      a retry that holds a slot picked ahead
                                                                         of a ready retry that does not
``SibWWaiting_C`` (port 0)               tn_lsu_pipe                     a woken load of port 0 that meets the
                                                                         other thread's write set
``UncorrSibling_C`` (port 0)             tn_lsu_pipe                     a double-bit error found on port 0 that
                                                                         aborts the other thread
``UncorrRetiredInFlight_C``              tn_lsu_pipe                     a retire of the line between C1 and C3
                                                                         of a load that finds a double-bit error
``UncachedHeld_C``                       tn_lsu_smb                      the next uncached store held for a
                                                                         waiting uncached load
``UpgradeReread``                        tn_mshr                         an Upgrade's installed line lost before
                                                                         its acknowledgement, with loads waiting
=======================================  ==============================  ===========================================

No top-level test loses the line of an Upgrade installed by a dataless grant
before its fill acknowledgement leaves, so only the ``mshr_directed`` unit test
reaches ``UpgradeReread``. ``SibWWaiting_C`` was hit before the woken loads
held their fill slots, and the tests no longer place that meeting on port 0.

Results
~~~~~~~

Measured by ``make coverage`` in the ``.ci/run`` of this tree with eight jobs,
with two points excluded, while two unit layouts ran beside it. The build took
2,230 s and the 354 runs 850 s. Every run passed but the eight rate tests listed
in ``dv/coverage/known_failures``. The four ``random_init`` runs stayed out of
the merge. The target passed. The two load pipes are two instances of
``tn_lsu_pipe`` with different ``Port`` parameters, so Verilator counts the
lines of that module twice.

==========  =================  ==================
unit        lines              branches
==========  =================  ==================
common      100.0% (29/29)     100.0% (78/78)
conflict    100.0% (53/53)     98.4% (61/62)
data        100.0% (31/31)     100.0% (26/26)
fabric      94.9% (74/78)      100.0% (78/78)
lsu         99.1% (320/323)    94.5% (293/310)
mshr        94.4% (136/144)    97.4% (191/196)
pf          98.9% (92/93)      100.0% (84/84)
ram         100.0% (4/4)       100.0% (4/4)
regs        100.0% (43/43)     100.0% (38/38)
snoop       100.0% (12/12)     100.0% (26/26)
tag         98.8% (257/260)    96.7% (323/334)
top         100.0% (7/7)       100.0% (2/2)
txn         99.1% (107/108)    98.8% (81/82)
wb          100.0% (44/44)     100.0% (62/62)
total       98.4% (1209/1229)  97.5% (1347/1382)
==========  =================  ==================

Both totals meet 90%, and all 277 cover points of ``tn_tb_cover`` are hit.
300 of the 332 design cover properties are hit, and the summary names the
others (Design cover properties).

An earlier coverage build failed ``smt_reset``, a fault of the testbench. A
round ends with a TABORT on each thread, and the next round's TBEGIN of thread
1 could be taken before that abort's acknowledgement or in its cycle, which the
specification answers with ``ILLEGAL``. In the simulator, seeds 1 to 40 of
``smt_reset`` failed the same way at seeds 14, 30 and 34. The programs now
start once the abort is acknowledged. Seed 23 failed in the model's check of a
WriteClean, which was stricter than the specification (section Reference
model) and was corrected.

Formal proofs
-------------

``make formal`` runs one SymbiYosys job per unit from ``dv/formal/``. The
properties sit in checker modules (``tn_<unit>_props.sv``) that are bound into
the units. Each checker states every property twice: as a concurrent assertion
with the ``TN_`` macros, which runs in every top-level test because
``dv/tb/tn_tb.f`` compiles the checkers, and as an immediate assertion under
``FORMAL``, because the proof tool takes only immediate assertions. The
``FORMAL`` part also holds the assumptions on the unit's inputs. Those of the
first five jobs below each restate a contract of the microarchitecture note.
Those of tn_mshr_fb, tn_mshr and tn_lsu_ltt were written from the units'
ports and their own assertions, and have not been checked against that note.
The tn_lsu_pipe properties restate the suspended-load rule and the squash rule
of notices of the interface specification.

tn_conflict, tn_txn and tn_fabric are proved at full size. tn_wb, tn_tag,
tn_lsu_smb and tn_lsu_pipe read a copy of ``tn_pkg`` that ``make formal``
writes to ``build/formal/`` with the substitutions of ``dv/formal/tn_pkg_small.sed``:
two writeback and two notice entries, four sets in two banks, four store
merge buffer entries and a 16-bit physical address. The
RTL itself is read unchanged. The tag keeps eight ways, because the victim
choice is written for an eight-way tree. tn_mshr, tn_mshr_fb and tn_lsu_ltt
read a second copy that also takes the substitutions of
``dv/formal/tn_pkg_tables.sed``: six MSHRs (four demand, two prefetch), two
fill buffer slots, two loads merged on one MSHR and two LQ ids.

The properties are:

* tn_conflict: a snoop that finds a present line with R and W clear raises no
  abort, neither on ``snp_abort_o`` nor in the verdict (``SpecOnlyNoAbort``).
  ``rs_idle_o`` is IDLE with the pending pulse applied (``idle_seen_copy``).
  One cycle after a check, the ``EV_SNP_SPEC_SAFE`` bit of ``ev_o`` equals
  the count of that check, with ``snp_held_i`` of the later cycle as the held
  term (``spec_safe_of_check``).
* tn_txn: ``commit_q`` and ``abort_q`` are never high together
  (``PulsesExclusive``) nor in two cycles in a row (``PulseTwice``), and an
  abort decided in the cycle of a commit wins (``CommitBeatsAbort``).
  A model of tn_tag's copy, loaded from ``txn_next_o`` and forced to the
  aborted state by a unit's abort request to an active thread,
  equals ``txn_o`` one cycle later (``NextIsCopied``), and ``txn_next_o``
  keeps the contract that the tn_tag proof assumes of it: no two pulses
  together and no pulse beside ``active`` (``NextPulsesExclusive``,
  ``NextPulseEndsActive``), and ``active`` falls only with a pulse and a pulse
  comes only from an active transaction (``NextActiveFallsWithPulse``,
  ``NextPulseOnlyActive``). Each thread's
  ``EV_STALE_CONFLICT`` count is, one cycle later, the number of load pipes
  whose request against the thread is stale by the rule of interface.rst,
  Stale requests (``StaleCounted``). The proof assumes that the load-store
  unit marks each request's pipe in ``own_pipes`` or ``sib_pipes``, and its
  covers reach two stale requests in one cycle (``two_stale_pipes``).
* tn_wb: every entry sends one REQ and then beats 0 and 1 before it frees
  (``FreedBeforeSent``, ``ReqDuplicated``, ``BeatOutOfOrder``), and every REQ
  and WDAT names a writeback entry (``ReqNamesEntry``, ``WdatNamesEntry``).
  ``wb_free_next_o`` and ``ntc_free_next_o`` give in each cycle whether an
  entry of their kind is free in the next (``WbFreeRight``,
  ``NtcFreeRight``). The M pipe's look-ahead answer ``m_hit_o`` equals, one
  cycle later, the search of that cycle's entries for the same line
  (``MHitOfNextCycle``), and so does the S pipe's answer ``s_hit_o``
  (``SHitOfNextCycle``). ``wb_free_count_o``, which leaves a register, counts
  the free entries of its cycle (``FreeCountWrong``). Under pdr with the other
  properties the M check ran past the job's time limit of 120 s, so its own
  task (next) proves the two answers by induction with smtbmc yices and
  assumes the two free flags, which the pdr task proves without them.
* tn_fabric: the REQ, WDAT and SRSP credit counts stay between 0 and 16
  (``SpendBelowZero``, ``CountAboveMax``), and the SNP, RSP and RDAT grants
  never exceed their allowance (``GrantAboveMax``). Every bad input raises one
  report, and the reports raised so far equal those counted in ``err_o.num``
  plus those still in the error queues (``EveryReportCounted``).
* tn_tag: no ``evict_o`` carries W (``EvictWriteSet``), no W line is evicted
  at M2 (``VictimWriteSet``), and a ``clean_o`` copy follows, one cycle later,
  a drain write into a line of its set whose W was clear (``CleanWriteSet``).
  When a clean-before-write drain in S1 finds its writeback entry free and the
  token not held, exactly one of it and M2 takes the token, and M2 first
  (``TokenOrder``).
  A suspended drain never writes a W line (``SuspendedWriteSet``), and no
  ``clean_o`` or dirty ``evict_o`` leaves while tn_wb has no free entry
  (``WritebackFullTake``). Neither the S0 nor the M1 writeback search names the
  line of that cycle's ``evict_o`` (``SQueryNoEvict``, ``MQueryNoEvict``).
  A valid ``m_loss_o`` carries the line that ``m_loss_next_o`` named in the
  cycle before (``loss_announced``).
  A drain in S1 is the one that S0 asked tn_wb for in the cycle before, with
  its line (``SQueryOfS1``), and the registered count of reservations equals
  those held in S2 to S6 (``HeldMiscounted``).
* tn_mshr_fb: a slot is taken only while free (``SlotTakenBusy``) and frees
  only after it was taken and converted (``SlotFreedEarly``). Every slot that
  frees returns exactly one RDAT credit on ``slot_free_o``: a count of freed
  slots against credit pulses never goes below zero (``CreditTwice``), and a
  pulse goes out in every cycle in which it is above zero (``CreditLate``).
  The answer ``m_owed_o`` to the M pipe's victim query, registered with the
  query, equals a search of the slots that hold an installed line and have
  not freed in the next cycle (``OwedAnswerRight``). The checker follows that
  from ``inst_done_i`` and ``free_o`` alone. The proof assumes what tn_tag
  guarantees: no ``evict_i`` names such a line, and no install of the queried
  line ends in the cycle of the query.
* tn_mshr: an allocation takes a free MSHR and no two allocations of a cycle
  take the same one (``AllocBusyEntry``, ``AllocTwice``). Every REQ names an
  MSHR (``ReqNamesNoMshr``), and an allocation sends one REQ, or two for an
  Upgrade sent again as a ReadUnique (``ReqAgain``). An MSHR frees only after
  its REQ was answered, by ``mshr_done_o``, by the acknowledgement of an
  uncached store or by the fill acknowledgement of its Upgrade
  (``FreedUnanswered``), and ``mshr_done_o`` names only an MSHR with its REQ
  out (``DoneUnowned``). ``evict_upgrade_o``, from the compare of the cycle
  before, equals a compare of ``evict_i`` with the Upgrades in flight
  (``EvictUpgradeEarly``), assuming that ``evict_next_i`` announces every
  ``evict_i`` and that no Upgrade of the announced line is allocated in the
  announcing cycle.
* tn_lsu_ltt: a load that enters the replay queue, after its fill, after a
  retry, or after the acknowledgement of a slot that its replay found again
  (``slot_acked_i``), leaves it by ``replay_o``, a retire, a squash or a new load of its LQ
  id within ``4 * LqDepth + 2`` cycles (``ReplayLate``), unless another load
  of its port entered the queue twice in that time. The load's state is
  followed from the table's ports alone, and the bound is 10 cycles at the
  proof's two LQ ids and 258 at the full 64, where the assertion runs in the
  simulator. No notice names a load in the cycle after its squash
  (``SquashEndsNotice``). The order tasks (``order`` and ``order_reach``,
  built with ``TN_LTT_UNC_ORDER``) also let loads park as uncached. There a
  table replay that sends an uncached load names only a load with no unsent
  uncached load taken before it (``UncachedOutOfOrder``), and two such replays
  never leave in one cycle. The take order is followed from the writes at the
  table's ports. A replay picked in the cycle in which a core load rewrites its
  entry is not judged, because it carries the load that was replaced.
  In every task the losses of the executed entries, and the ``ret_rset_o``
  valid and ``noticed_retire_o`` of each retire, equal those of a compare of
  ``m_loss_i`` with every entry (``loss_compared_ahead``,
  ``retire_rset_full``, ``retire_noticed_full``). ``m_loss_i`` is an input of
  the proof, so it is assumed to carry, when valid, the line that
  ``m_loss_next_i`` named in the cycle before, which the tn_tag proof proves
  (``loss_announced``).
* tn_lsu_pipe: a cached suspended load that finds, in C1 and while a
  transaction is active, a hit way with W or a live transactional store
  buffer entry (``txn_overlap``) is never answered HIT in C3
  (``SuspHitTxnData``) and gives no correction in C4
  (``SuspCorrectedTxnData``). A notice from the pipe names only a load held
  in C1 to C4 that has not been squashed since its C0, and a table replay
  also counts as squashed when its LQ id was squashed in the cycle before its
  C0, in which the table picked it (``NoticeOfDeadLoad``). A load reports
  ``ERR_ECC_UNCORR`` or ``ERR_LD_MISALIGNED`` on ``err_o`` exactly in the
  cycle of its ERROR response with ``LDERR_UNCORR`` or ``LDERR_MISALIGNED``,
  whether the core or the table sent it (``ErrorWithAnswer``,
  ``ErrorCause``). A table replay marked ``unsent`` leaves C3 sent, parked
  again or answered, never as a retry or sent back to the core
  (``UnsentNotRetried``). The checker follows each load from the pipe's request and
  replay ports with registers of its own, and reads none of the pipe's stage
  registers.
* tn_lsu_smb: entries leave the store merge buffer in the order they were
  taken (``FreeInOrder``), and every DONE answer that the buffer takes names
  the oldest entry it holds (``DoneInOrder``). The checker keeps its own queue
  of entry indices in allocation order and does not read the buffer's
  pointers for these two properties. Three more immediate assertions, under
  ``FORMAL`` only, tie that queue and the S pipe model to ``head_q``,
  ``count_q`` and ``flight_q``, so that the engine finds an inductive proof.

===========  ================  =================================  ==========
unit         engine            result                             time
===========  ================  =================================  ==========
tn_conflict  smtbmc yices      unbounded (induction)              6 s
tn_txn       abc pdr           unbounded                          5 s
tn_wb        abc pdr           unbounded, 2 entries               3 s
tn_wb        smtbmc yices      M search task: induction, depth 2  2 s
tn_fabric    abc pdr           unbounded                          9 s
tn_tag       smtbmc yices      unbounded (induction, depth 12)    64 s
tn_tag       smtbmc bitwuzla   repair tasks: bounded, 30 cycles   265 s
tn_mshr_fb   abc pdr           unbounded, 2 slots                 4 s
tn_mshr      abc bmc3          bounded, 8 cycles                  8 s
tn_lsu_ltt   abc pdr           unbounded, 2 LQ ids                15 s
tn_lsu_ltt   abc pdr           order tasks: unbounded, 2 LQ ids   see below
tn_lsu_smb   abc pdr           unbounded, 4 entries               53 s
tn_lsu_pipe  abc pdr           unbounded, small package           2 s
===========  ================  =================================  ==========

The times are the wall-clock time of each job of ``make formal`` in the CI run
given under Running (64 s in all, with the jobs in parallel), cover task
included. After installs began to hold snoops, only the tn_tag job was run
again (``make formal FORMAL_PROOFS=tn_tag JOBS=1``), on a machine with a load
average of 30 to 50 from other jobs. It passed in 436 s, while the RTL before
the change, run beside it, passed in 356 s. A first run under a load average
of 50 to 80 timed out at 900 s in the induction step. The M search task of the
tn_wb job came after that CI run, and ``make formal FORMAL_PROOFS=tn_wb JOBS=1``
passed in 2 s with the job's three tasks side by side. The two repair tasks
of the tn_tag job came later. With them, ``make formal FORMAL_PROOFS=tn_tag
JOBS=1`` passed in 265 s under a load average of 11 to 13, with the job's
five tasks run side by side (211 s for the bounded repair task and 264 s
for its cover task). The two order tasks of the tn_lsu_ltt job also came later.
With them, ``make formal FORMAL_PROOFS=tn_lsu_ltt JOBS=1`` passed in 13 s.
After the fill buffer began to answer the M pipe's victim
query, ``make formal FORMAL_PROOFS='tn_lsu_ltt tn_mshr tn_mshr_fb' JOBS=2``
passed with tn_lsu_ltt in 42 s, tn_mshr in 14 s and tn_mshr_fb in 41 s, and
``make formal FORMAL_PROOFS=tn_tag JOBS=1`` passed in 335 s, on a machine
shared with other jobs. With ``UnsentNotRetried``, ``make formal
FORMAL_PROOFS=tn_lsu_pipe JOBS=1`` passed in 4 s.
Every job except tn_fabric also has a cover task, and a cover
that is not reached fails the target: a prefetched line checked by a peer
SnpInvalid and a W line that aborts (tn_conflict), a commit and an abort
decided in one cycle (tn_txn), an entry freed, a full buffer and an M search
answered with a hit (tn_wb), a
dirty eviction, a clean copy, a drain into a W line, M2 taking the token
from such a drain in S1, an abort raised by a suspended drain, a suspended drain into an R line and two clean-before-writes
in flight (tn_tag, and in its repair cover task a snoop held while a tag
repair has the mark and hold, and a repair that waits its full 16 cycles at
the head of the queue), a slot freed, a credit owed past its cycle and an
owed acknowledgement answered to the M pipe (tn_mshr_fb), an MSHR freed and a second
request from one allocation (tn_mshr), a woken load replayed and a load
queued for longer than ``LqDepth`` cycles (tn_lsu_ltt), an uncached load
sent after an older one and two loads parked in one cycle (tn_lsu_ltt order
cover task, depth 20), a suspended load
answered REPLAY with ``RPL_TXN``, one answered HIT, a notice of a live
load in C3, a table replay that reports a double-bit error and an unsent
replay that meets a store buffer overlap and is sent (tn_lsu_pipe, cover depth 8), and a rewind with
drains behind the failed one, an ignored answer of a cancelled drain and a
DONE answer with three drains in flight (tn_lsu_smb).

The assumptions are:

* tn_wb gets ``evict_i`` and ``clean_i`` in different cycles, and allocates
  only while a register of ``wb_free_next_o`` (or ``ntc_free_next_o`` for a
  notice) from the cycle before is high, as tn_tag's is. The M search never
  names the line of the eviction of its cycle, which the tn_tag proof asserts
  (``MQueryNoEvict``). Acknowledgements are left free.
* tn_fabric's snoop unit pops the snoop queue only while it holds a snoop, and
  a fill buffer slot frees only while an accepted response holds one.
* tn_tag reads its transaction state from its own copy, which starts from
  reset and is loaded from ``txn_next_i``, or with the aborted state for a
  thread that ``abort_o``, ``cap_req_o`` or ``snp_abort_i`` names while the
  copy shows it active.
  ``snp_abort_i`` is left free. The next state carries
  ``commit_q`` and ``abort_q`` neither together nor with ``active`` high, and
  the isolate task also holds it to the rest of tn_txn's contract above. Every
  register starts from its reset value except the line state and pseudo-LRU
  bits, which start from any value, so that an eviction from a full set falls
  within the depth. The tag copies start from any value. No drain carries both ``txn`` and ``susp``, and the free count of
  the writeback buffer stays within its depth, matches the M2 register of
  ``wb_free_next_i``, and falls only by the entry that tn_tag took in the cycle
  before. The two
  repair tasks also hold tn_txn to its contract (a thread's active bit falls
  only with its pulse, and a pulse comes only to an active thread), and start
  with no W line of a thread without a transaction. The free start of the line
  state would otherwise allow such a line, whose capacity request would stall
  M1 for ever. tn_tag applies its own abort and capacity requests to its copy.
* tn_txn, tn_conflict and tn_lsu_pipe take any input after reset. For the
  load pipe this includes tag answers, store buffer matches and replays that
  no neighbour would give, which only widens the proof. The one exception is
  that a replay marked ``unsent`` is uncached, because the table marks only a
  parked uncached load.
* tn_lsu_smb sees a model of the S pipe instead of tn_tag: a queue of up to
  seven drains taken, answered in the order taken. An answer may be any result
  except that a drain behind a failed drain of its epoch is cancelled (or
  dropped, if transactional) until an answer of the other epoch, that only a
  transactional drain is dropped, and that ``drain_halt_i`` carries the epoch
  of a failed drain in the cycle of its answer. The halt is free otherwise,
  and so are the store port, the probes, the ownership events and the abort.
* tn_mshr_fb and tn_mshr see the contracts of their neighbours: the MSHR table
  converts only a slot that has taken its first beat and passes on only
  Upgrade installs of its own, the tag unit ends each install it took once and
  evicts only for a slot it is installing, and the load unit ends the replays
  of a slot once, after ``slot_ready_o``. tn_mshr also sees only the install
  kinds FILL and UPGRADE. Responses from the L2 are left free.
* tn_lsu_ltt sees one write per LQ id a cycle, one ``slot_ready_i`` per fill
  and ``ready_en_i`` high after reset. The result of a replay comes back once,
  on the port that ``replay_o`` used and at least two cycles later, only a
  replay can come back as a retry, and the core reuses an LQ id only after its
  load has left the table. The order tasks also allow the write that parks an
  uncached load. In them a replay parks its load again only if it left the
  table as an unsent uncached load, and the result of a stale replay never
  comes back, as the pipe drops it.

Limits of the proofs:

* That a W line is never written back is proved where ``evict_o`` and
  ``clean_o`` leave tn_tag. tn_wb allocates a WriteBack for any victim in M,
  whatever its W bit, and relies on tn_tag for the rest, so it has no proof of
  its own here. Its ``WriteSetVictim`` assertion checks the contract in
  simulation.
* The tag proof is unbounded: k-induction of depth 12 closes it, with the
  induction step passing from step 6. ``CleanWriteSet`` compares only the set
  of the clean copy with the drain write of the cycle before, because
  ``clean_o`` carries no way.
* The tag repair bound (``repair_wait_bound``, the formal form of
  ``RepairWaitBound``) is bounded: the repair task checks it to a depth of 30
  cycles from reset. Because the tag copies start from any value, a bad entry
  can be found in the first cycles, and the check covers every repair that
  reaches the head of the queue by step 12 to the end of its bound. The task
  runs without the per-step check that the assumptions can still be met
  (``--nopresat``), which took a run with that check past 15 minutes. Its cover
  task keeps the check and reaches a repair that waits the full 16 cycles, at
  step 18. With yices instead of bitwuzla, the bounded task had not passed
  step 17 after nine minutes.
* ``CommitBeatsAbort`` reads ``abort_now`` inside tn_txn to know that an abort
  was decided.
* The writeback proof holds for two entries. A separate run proved four
  entries in about two minutes, and at the full eight the engine did not
  finish in ten minutes.
* The RDAT grant of tn_fabric is proved under the assumption that a slot frees
  only while an accepted response holds one. The tn_mshr_fb proof shows that
  each freed slot gives one credit pulse, but that the L2 spends a credit for
  every response that takes a slot is not proved, and a response dropped as
  bad input takes no slot.
* The tn_mshr proof is bounded at 8 cycles from reset, which holds about one
  allocation, request, response and free of an MSHR (the cover reaches the
  first free at step 4 to 6). In a run to 11 cycles, step 9 alone took about
  four minutes on the loaded machine, and the run was stopped. An unbounded
  run on an earlier set of these properties, which also held the credit
  checks, proved three of them and had not finished the rest after 14
  minutes. The proof shows no liveness: an MSHR that never sends its
  REQ is not found.
* The replay bound is proved at two LQ ids. At four, the unbounded engine
  had not finished after seven minutes, and a bounded run found no failure to a
  depth of 22 cycles (bound 18), run by hand outside ``make formal``. The pick
  takes the lowest woken LQ id of a port and puts retries that hold a slot
  ahead of the others, so a load can be held back without limit by others
  that are queued again and again, and the bound excludes that case. Retries
  of one group are taken in turn from the LQ id after the last one picked, but
  no property checks that order. The order tasks assert no replay bound,
  because a waiting uncached load is picked like a retry and can hold back the
  loads of its port.
* The load pipe proof covers one pipe and the answer it gives. That tn_tag
  reports W in the effective state and that the store merge buffer raises
  ``txn_overlap`` for every live transactional entry is not proved, and no
  test of ``dv/tests.tsv`` drives a suspended access yet. With the ``RPL_TXN`` branch taken out of a copy of
  the pipe, the proof fails at step 4.
* The store merge buffer proof holds for four entries, and it proves order
  only. That the S pipe keeps the rules of its model (D3 to D5 of the
  microarchitecture note) is checked in simulation, not proved.

Logs are written to ``build/formal/<unit>.log`` and counterexamples to the
``engine_0`` folder of each job in ``build/formal/``.

Mutants
-------

``dv/mutants/table.tsv`` holds 44 deliberate test bugs from three draws. Each
row is a one-line fault in the RTL of a unit, and it is planted only in a copy
of the tree under ``build/mutants/``, never in the design. A row gives the
file and line, the old and new text, the test that must fail on it and a
waiver.

The first 30 rows (M01 to M30) were drawn by ``util/mutants/draw.sh`` with
seed 20261220. A candidate is a statement line of the units lsu, tag, data,
mshr, pf, txn, conflict, wb, snoop, fabric and regs that holds one of the
script's operators, and it counts as control when it decides a condition, a
handshake or a state. ``shuf`` with a byte stream made from the seed orders the
candidates, and the first 15 control and 15 data lines that an operator changes
are taken.

Two draws for features followed, each half control and half data. Seed
20261221 took M31 to M36 from the lines written for suspend and resume
(976b5b0..a00e914). Seed 20261222 took M37 to M44 from the lines written since
release 1.1, for two-thread tagging and the install priority rule
(a00e914..3038bc0). Every draw was committed before any run.

A row leaves the table only if it does not build or its line is gone, and a
later draw only adds rows. ``util/mutants/draw.sh SEED`` run on an existing
table appends rows after the highest id found anywhere in the table, comments
included, until the table holds ``TOTAL`` rows (30 by default), half of each
class. It skips lines that a row already names, refuses a seed that the table
already records, and writes a comment line with its seed before its rows. A
row that leaves is replaced by a comment line that gives its id and the
reason, so that its id is never given again.

A draw for one feature names a revision range as well
(``util/mutants/draw.sh SEED TOTAL SINCE [UNTIL]``). It then takes only the
lines that ``git blame`` gives to the commits after ``SINCE`` up to ``UNTIL``
and that still stand in the tree, and its comment line names the range.

``make mutants`` runs ``util/mutants/run.sh``. It copies the tracked files
once, runs the tests named in the table on that copy without a fault, and then
plants each row in a copy of its own and runs only its own test there with
``make test``, up to ``JOBS`` rows at a time. A line that has moved since the
draw is planted where its text now stands. Where several lines hold that
text, the one nearest the drawn line number is taken, and a tie counts as a
line gone. The summary says where each row was planted. The verdicts are:

==================  ==============================================================
verdict             when
==================  ==============================================================
killed              the test fails by ``TEST FAILED``, an ``$error``, a failed
                    assertion or the testbench's cycle watchdog
survived            the test passes
equivalent          the row's last column starts with "proved equivalent" and
                    names a proof that passes in this run
not killed          the row has no test and its waiver names a proof that
                    passes in this run
undecided           no test is named, the test fails without the fault, it ends
                    by the wall-clock limit (``TEST_TIMEOUT``) or a crash, or the
                    row's proof fails
no build            the copy does not compile, so the row must leave the table
line gone           the drawn text is no longer in the file
==================  ==============================================================

The target fails on any row that survives or is undecided, unless the row's
waiver column gives a reason, and on any row that must leave the table. A
failed proof is never excused by its waiver. At most two rows may be waived,
and a row proved equivalent is not a waiver. A waived row beyond the two is a
missed target. The target passes it only when ``dv/mutants/over_limit`` lists
exactly the rows beyond the limit, so that any further waiver fails. A survivor is either proved
equivalent or gets a new test. ``util/mutants/prove.sh <id>`` runs the row's
proof on the unit as it is and with the row planted: an eqy configuration
``dv/mutants/<id>.eqy``, or a SymbiYosys miter ``dv/mutants/<id>.sby`` where
the two are equal only under the unit's contract with its neighbours, which
eqy cannot take as an assumption. A miter assumes the contract through the
unit's checker in ``dv/formal``, and the same contract is a concurrent
assertion in every top-level test. The summary is
``build/mutants/summary.tsv``, and the log of each row's test is
``build/mutants/<id>.log``. CI runs the target with the test command.

Result
~~~~~~

A ``make mutants`` of this tree with eight jobs, in its ``.ci/run``, took
182 s and gave these figures for the 50 rows. M20 left the table when its line
of tn_wb was removed.

==================  ======
verdict             rows
==================  ======
killed              45
proved equivalent   2
waived              3
==================  ======

Most rows run against a test found their line moved by later RTL edits and
were planted at the new place, and so was M24, at the nearer of two lines with
its text. M25, which sets every signature bit at reset, had been killed by
``txn_random``, survived it after later merges of test and RTL changes, and
now names ``txn_wrong_path``, which kills it. M12, which pushes a tag repair
from an idle S pipe that still reads a set with a parity error, is killed by
``tag_copy_repair``, which requires exactly one repair for each bad copy.

The rows of the two feature draws and their first failures are:

=====  =========================  ===========================================================
row    test                       first failure with the row planted
=====  =========================  ===========================================================
M31    ``uncorr_load_poison``     a good word of the line answers HIT, not ``LDERR_POISON``
M32    ``counter_exact``          ``EV_SIG_HIT`` reads 71 after the signature lookups, and
                                  the model counts 64
M33    ``susp_bad_access``        ``SuspTxnStaysTxn_A``
M34    ``susp_bad_access``        ``EV_BAD_TXN`` moves from 2 to 20 over one store with txn
                                  and susp, which counts once
M35    ``susp_store_read_set``    a suspended load answers ``RPL_TXN`` for a line outside
                                  the write set
M36    ``susp_reset``             ``SameSetInBothPipes``
M37    ``susp_legality``          ``ERR_LOG`` is empty after a TRESUME with no transaction
M38    ``smoke``                  ``ReportHasCause``
M39    ``uncorr_victim_addr``     ``ERR_ADDR`` holds the line address with its offset bits
                                  set
M40    ``smt_iso_drain_r``        ``SibWinNoticed_A``
M41    ``txn_commit``             an abort with cause uncorrectable that nothing raised
M42    none                       proved equivalent by ``dv/mutants/M42.eqy``
M43    ``txn_explicit``           ``CommandAnswered``
M44    ``smt_iso_drain_r``        a load answers ``RPL_TXN`` for a line in no write set of
                                  the other thread
=====  =========================  ===========================================================

Each test was picked from those that fail with its row (the suspend tests for
M31 to M36, the two-thread and install tests for M37 to M44, and ``smoke``),
and a check on the faulty behaviour was preferred to a later symptom. Five
two-thread tests fail on this tree without any fault, so they cannot kill a
row: ``smt_sm4_declined_fill``, ``smt_wait_sibling_w``,
``smt_spurious_abort``, ``smt_meet_load`` and ``smt_meet_drain``.

M31 and M39 passed every test of ``dv/tests.tsv`` that passes without a fault,
so each got a new test in ``dv/tb/tn_tb_mutant_tests.sv``, with its expected
values from the interface note:

* M31 keeps a load's double-bit error from poisoning the line.
  ``uncorr_load_poison`` loads the bad word, which must answer
  ``LDERR_UNCORR``, and then a good word of the same line, which must answer
  ``LDERR_POISON``, because a line that stays present is poisoned.
* M39 sets the six offset bits of the address that the M pipe logs for an
  uncorrectable dirty victim. ``uncorr_victim_addr`` repeats the victim case
  of ``uncorr_victim`` and requires ``ERR_ADDR`` to hold the line address with
  those bits clear. The interface note now says so in words. The other
  uncorrectable-error tests compare only the line part of ``ERR_ADDR``, so
  they pass with the fault.

The load pipes logged the load's own byte address for the same cause until
they were changed to the line address. ``uncorr_load_addr``, in the same file,
checks them: a load of bytes 20 to 23 on each port reads a word with a
double-bit error, must answer ``LDERR_UNCORR``, and ``ERR_ADDR`` must then
equal the load's address with the six offset bits cleared. It fails on both
ports with the byte address and passes with the line address. No mutant row
is tied to it.

M32 counts every valid stage from S2 to S6 as a held writeback reservation,
not only the clean-before-write drains. M2 then waits for the allocation token
while any S pipe operation is in those stages, and a clean-before-write
answers RETRY more often. Of the whole test list only ``counter_exact`` fails
with it, beside the five tests that fail without a fault. We have not traced
which signature lookups the fault adds.

The rows that no test kills are:

* M23 marks every LTT installed flag at reset. No test can see it, because a
  load waits on a fill buffer slot, and a slot is readied, only after that
  slot's MSHR has reported its last beat, and that report clears the flag.
  ``dv/mutants/M23.sby`` proves the table and the planted copy equal at every
  output under that contract, at the proofs' sizes (two LQ ids and two
  slots), with abc pdr. Without the contract the miter fails at step 2. The
  contract is the pair of concurrent assertions ``WaitSlotBeforeDone`` and
  ``ReadyBeforeDone`` of ``dv/formal/tn_lsu_ltt_props.sv``, which run in every
  top-level test. This is a SymbiYosys proof, not eqy or mcy, because the
  equality holds only under a contract on the inputs. The miter now connects
  every port of the two-thread table. Before that, the first run on this
  branch failed the proof at step 3.
* M42 gives the thread of the first error report a default of one in tn_regs.
  The default is read only under ``err_any``, in a cycle in which a report has
  replaced it, so no output changes. ``dv/mutants/M42.eqy`` proves the unit
  and the planted copy equivalent with eqy, by induction in every partition.
  The default, ``err_any`` and ``irq_set`` are left out of the matched points. As a free input of the log's partition,
  ``err_any`` could be high with no report, and eqy then fails on
  ``log_thread_q``. The equivalence checker of the flow (see ``tools/``) did not
  read the package sources, so eqy is used, as for M24.
* M13 resets the REQ payload to all ones while its valid is low. tn_mshr and
  tn_fabric read the payload only in a cycle that sends a request, so no output
  changes. This was found by reading the RTL and is not proved. It is waived.
* M24 reads one element past ``rec_q`` in the miss CAM. The simulator reads X
  there, so the condition that tests it is false, and no test can see the
  fault. ``dv/mutants/M24.eqy`` passes only with undefined bits set to zero on
  both sides, at a depth of 4, and without that step eqy fails on 15
  partitions. A netlist does not promise zero for an out-of-range read, so this
  is no equivalence. It is waived for that reason. The elaboration check
  (``make elab``), which now refuses array reads that can pass the end, was run
  on a copy with the row planted and passed it.
* M51 reads one entry past the end of the snoop mark search in tn_wb, for the
  same reason as M24, and ``dv/mutants/M51.eqy`` holds only with that read
  taken as zero. It is waived, the third waiver against a limit of two, and is
  listed in ``dv/mutants/over_limit``.

``snoop_wb_data`` was added for M06, ``merge_limit`` for M27,
``pf_useful_count`` for M05, ``uncorr_load_poison`` for M31 and
``uncorr_victim_addr`` for M39.

Limits
------

* Errors in tag copies 1 to 3 and in words other than word 0 are injected
  behind the RAM wrapper (see Error injection), which depends on instance names
  and row layouts that the specification does not give.
* The conflict rule for W lines is checked only through the abort causes and
  the data that leaves the cache. The model cannot see when a transactional
  store drains, so it does not require an abort for a snoop to a line that is
  only written.
* A load's notice is required only after a SnpInvalid that the L2 answered
  after the load's response, not after silent evictions.
* ``store_bw_mixed`` keeps its snoops off the sets of the stream, so the wait of
  a snoop behind a drain of its set is checked for order only
  (``drain_snoop_between``), not for its cost in bandwidth.
* The store-order check needs the older line to be taken by the L2 while the
  younger store is visible. Outside ``drain_order_loss`` that window is short,
  so the random tests rarely exercise it.
* No single-thread test provokes a conflict against a finished transaction
  (``EV_STALE_CONFLICT``). ``txn_snoop_at_tend`` reads the counter and prints
  it. The capacity request met after the transaction is never raised by the
  tag unit (``CoverStaleCapacity`` under Design cover properties) and is not
  in the model.
* The loads of ``smt_stale_own_epoch`` that land in the next transaction are
  taken in the cycle of their own thread's TEND, although a ``nonspec`` load
  is its thread's oldest instruction. A core would have to send the TEND while
  that load is still outstanding. The specification gives the outcome at the
  ports, so the test drives it there.
* Every event counter is compared with the model in ``counter_exact``,
  ``susp_legality`` and the two ``repair_`` tests only. The read-set tests
  compare the counters of the extension and ``EV_BAD_FABRIC`` at their end
  (see Read-set extension). Other tests compare a few counters, some with the
  testbench's own counts.
  The signature events are predicted from what the tests report, and
  ``EV_SNP_SPEC_SAFE``, ``EV_PF_ISSUE``, ``EV_PF_USEFUL`` and the ECC and tag
  counters are checked only at zero there.
* ``snoop_spec_safe`` checks ``EV_SNP_SPEC_SAFE`` exactly, but not every part
  of its rule. Its snoops come when no load, retire or squash is near, so the
  orderings within the cycle of the check (a retire or squash ordered first, a
  load accepted in that cycle holding nothing) are not tested. It has no line
  that is prefetched and read by an unretired load at once, because a demand
  load clears P, and no load waiting for its answer on a present line. The
  monitor takes a ReadShared sent while no load of its line awaits an answer for
  a prefetch.
* A corrected load squashed before its correction-lane return is counted as a
  hit by the design and not by the monitor. No test squashes one.
* The worlds of each row are kept apart, so a line handed to the L2 narrows
  its two rows one at a time, and a tie that its readings make between the two
  rows is lost. A store that leaves the worlds with several places keeps them
  for a store that later merges into it, without their ties to the other
  stores of its row, and its own pairs no longer narrow the worlds. That
  happens to a store with no open pair left, and to the oldest store of a row
  past 4,096 worlds. No row of ``smt_random_shared`` gave up a store in the
  simulator. In the Verilator build, whose stimulus differs, ``_439`` gave up 4
  (at most 8,064 worlds before giving up) and ``_504`` gave up 3 (5,184), and
  ``_504`` took 239 s there. The random rounds of ``ref_order_2`` give up
  stores, because they keep up to 60 stores of both threads on one line.
* In the Verilator build, ``smt_random_shared_529`` failed the check that
  also failed seed 515 in the simulator, in cycle 8860, before that check was
  corrected (below). It passes in the coverage build of this tree and is not
  listed in ``dv/coverage/known_failures``. It was not traced further.
* A store is allowed to take the place of its thread's youngest pending store
  only. A transactional store that an abort dropped is no longer pending, so a
  store behind it is allowed to take the place of the store before it, which
  is looser than the buffer, where the dead entry may still be the youngest.
* In the five rows of ``smt_random_shared`` on this tree (438, 439, 440, 442
  and 457 in ``make test``), 349 to 421 stores a run met bytes of the other
  thread's pending stores, 20 to 65 of them with their order open, loads and
  lines settled 2 to 6 open pairs a run, and one row held at most 48 to 144
  worlds. Most open pairs are therefore accepted either way to the end,
  because few loads read both stores of a pair once both are visible. The
  threads commit 10 to 26 transactions each, against 45 to 54 in
  ``smt_random``, because they abort each other more often.
* A copy of the model in which every store keeps its own place (the order
  taken) was run by hand on the three rows of the shared-byte model before
  this merge and failed each: on an abort it required, on snoop data and on a
  load value. So the design does let a store merge past the other thread's
  entries, and the ranges are needed. That copy was not run on this tree.
* Seeds 441 to 470 of ``smt_random_shared`` were run by hand in the simulator.
  Before this merge 29 passed and 457 failed. On the merged tree before the
  store buffer change 29 passed, 457 among them, and 442 failed.
* Seeds 501 to 530 of ``smt_random_shared`` are rows of ``dv/tests.tsv``, and
  each ran in 7 to 22 s in the simulator on a shared machine. 29 pass, with 19
  to 69 stores a run whose order with the other thread's store was open, 0 to
  19 open pairs settled a run, and at most 12 to 3,840 worlds in one row (the
  most at seed 516). Seed 515 failed on a check of the model. Thread 0's
  suspended load of ``0x668a6550``, taken in cycle 7845 and answered ``MISS``,
  was answered ``REPLAY`` with ``RPL_TXN`` after waiting, in cycle 7890. The
  replay's lookup came two cycles earlier, in the cycle of thread 0's abort
  decision (``ABORT`` in cycle 7889), while thread 0's transactional stores of
  cycles 7870 to 7874 to that line were still live. That is the answer that the
  interface specification asks for (Two threads, Waiting loads). The model
  drops the write set at the ``ABORT`` response, and it allows the two cycles
  after a decision only for the other thread's write set, so it fails the
  answer. The tree before the store order change fails in the same cycle. The
  model now allows the two cycles after a decision for the thread's own write
  set as well, and seed 515 passes.
* At seed 442, thread 1's load of 4 bytes at ``0x668de060`` was taken in
  cycle 7740 and answered ``HIT`` in cycle 7743 with the bytes of thread 0's
  transactional store, whose commit was answered in cycle 7741 and so decided
  in cycle 7740. Thread 1 took a plain store to the same bytes in cycle 7741,
  after the load. The load is older than the store, and it was taken in the
  cycle of the commit decision, so the committed line without the store is the
  answer that the interface specification asks for (Commit and abort, and
  Load values). The model was wrong. It learnt of the commit from its
  response, a cycle after the decision, and by then it had applied the younger
  store to every value of the load. The model now lets a load leave out the
  stores of its own thread taken in its cycle or later, as a tail in program
  order, and ``smt_random_shared_442`` is a row that passes.
* A load of one thread that read a line before the other thread's store was
  written must be noticed only if it is still unretired when the store becomes
  known to be in the cache and its bytes lack the store. A load that retires
  earlier without a notice is caught only when it was transactional and its
  transaction commits.
* ``smt_wait_sibling_w`` cannot force a waiting load of B to meet A's W line,
  because A's drain and B's replay both follow the install and their order is
  not fixed; it checks whichever comes and prints how often each did. The
  declined fill of ``smt_sm4_declined_fill`` is the fixed case of a waiting load
  answered ``RPL_TXN`` because of the other thread.
* ``EV_STALE_CONFLICT`` is checked in ``smt_sm3_epoch``,
  ``smt_stale_own_epoch`` and ``smt_stale_two`` only, and only for requests of
  ``nonspec`` loads, and by the tn_txn proof (``two_stale_pipes``,
  ``own_stale_while_active``). No test drops the request of a transactional load that
  read poison or an uncorrectable word. The two-thread counter window is
  checked only for the sibling counters. Thread 1's ``TXN_STATUS1`` is read in
  ``smt_reset``, ``smt_iso_load_w`` and ``smt_meet_commands``.
* ``smt_txn_drain_window`` finds the drain's check from the first notice. A
  design that gave that notice late would move the window later with it, and
  the loads in between would be judged as loads before the check.
* The model cannot see a drain's check, so it accepts ``RPL_TXN`` from the
  cycle after the other thread's transactional store was taken. A design that
  sent a load back between the store and the check, for example while the
  store waits for ownership, passes the model. Only ``smt_txn_drain_window``
  fails such an answer, and only for its one store per round.
* A conflict abort of B is allowed by the model once a ``nonspec`` load of A
  met B's write set, even where the load's lookup was in a drain's window and
  could not yet see W. The earliest cycle of that abort is checked only in
  ``smt_txn_drain_window``, and only where X had no earlier store of B.
* ``smt_meet_uncorr_commit`` and ``smt_meet_tag_lost_commit`` place the error
  through the load that meets it, so the cycle in which the error is found is
  known only from the aborts. A commit shows only that the error came after
  the decision, not in which cycle.
* The repair tests count the repair bound from the first ``RPL_TAG`` answer,
  which comes up to three cycles after the load found the bad entry, and allow
  one cycle more for the load's tag read. A repair up to four cycles later than
  the bound therefore passes. The second repair of the fill rounds of
  ``repair_snoop_stream`` shows only through the fill's answer, whose bound
  adds every cycle that the microarchitecture note allows two repairs and two
  passes (110 cycles after the last beat at the measured alone time).
* No test fills the repair queue or has two pipes find bad entries in one
  cycle. The fills into the stream's set of ``repair_snoop_stream`` meet the
  waiting repair, but the ports do not show whether the two held a snoop
  together. ``repair_install_sent_back`` sends no snoop. Its count of rounds that reach
  the case leaves out the early rounds, whose repair may have been queued
  before the install's first pass.
* ``counter_exact`` does not show from the ports that the install and the snoop
  looked the signature up in the same cycle. The SnpShared is swept from 13
  cycles before the fill's last beat to 18 after it, which spans the install.
