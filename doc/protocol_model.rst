Protocol models
===============

The coherence protocol between the L1 and the inclusive L2, and the pipes
that read and write the line state, are model-checked in Murphi with rumur.
There are two models in ``dv/protocol``:

- ``tn_msg.m`` is a message model of two L1s, one L2 and the six fabric
  channels, with MESI and the R, W and P bits.
- ``tn_pipe.m`` is a cycle model of one set of one L1: the S pipe, the M pipe,
  a load pipe, the retire port, the store merge buffer with its drains and the
  registered commit and abort pulse, with the L2 and a peer as its
  environment.

Both models have a constant ``THREADS``. At 2, one L1 of the message model
and the L1 of the pipe model run two hardware threads with SMT tagging of the
read and write sets. At 1, each model is the released one-thread model.

``make model`` builds and runs both (``make -C dv/protocol``), the message
model in five runs and the pipe model in thirteen cuts. Each model is
translated by rumur, compiled with ``cc -O3 -mcx16`` and run with a limit of
five minutes. A violated property, a deadlock, a time-out or a missing summary
fails the run. ``make model`` also runs four copies of cuts, each with a rule
removed, which must fail (Checks against the review fixes). Build output goes to
``build/protocol``.

Data values
-----------

Neither model carries real data. Every copy of a line (cache way, writeback
buffer entry, message in flight, L2 memory, value returned to a load) holds
one of three values relative to the serialization order of that line:
current, old or speculative. When a write is serialized, every current copy
elsewhere becomes old. This abstraction is exact for the checks below and
removes the symmetric states that a small integer domain would add.

A write is serialized when a plain store writes an owned line, when the peer
writes, and at the commit decision for the whole write set.

Message model
-------------

Each L1 holds, per line, its MESI state, R, W, P, the value, one MSHR
(ReadShared, prefetch, ReadUnique, Upgrade), one writeback buffer entry, the
victim-notice wait and its REQ slot. It has one load and one store in flight,
a transaction flag, the suspended flag and the signature. The core runs plain,
transactional and suspended loads and stores, wrong-path loads (executed, then
squashed), retires, prefetches, TBEGIN, TEND, TABORT, TSUSPEND and TRESUME.
Evictions happen as victims of a fill of the other modelled line, or of a fill
outside the model, and cover clean, dirty, R (clean and dirty) and W lines
(capacity abort first).

The L2 keeps a presence state per L1 (invalid, sharer, owner) and its memory
value. It serializes each line: a request is taken when the line is idle, the
snoops go out, the grant follows the last response, and the line stays busy
until the fill acknowledgement. The L2 also evicts lines, which sends
SnpInvalid with the eviction reason to every listed L1.

SNP, RSP, RDAT and SRSP are in-order queues of four entries per L1 (overflow is
an error). Any message that the receiving state does not expect is an error.

Properties:

- at most one L1 holds a line in E or M, and then no other L1 holds it;
- the L2 lists every L1 that holds a line, and lists an L1 in E or M as owner;
- an L2 owner excludes every other listing;
- every copy with W clear holds the current value;
- the L2 copy is current whenever no L1 owns the line;
- a plain or suspended load returns the current value (hit and replay);
- strong isolation: a value written by a transaction stays in that
  transaction's own W lines until the commit. It is never held by another L1,
  the L2, a writeback entry, a message or a load entry, and a suspended load of
  the same core never returns it;
- every present R line was read by a retired transactional load or hits the
  signature, so suspended loads never set R;
- the suspended flag is set only inside a transaction;
- snoop data, writebacks and clean-before-write data are never speculative,
  and data that the L2 takes is current;
- a transactional load retires a current value, and no write by anyone else is
  serialized while the line is in a live read set (R, the signature or a
  retired read), so a committed transaction read a snapshot at its commit;
- W lines are owned, P lines are outside the read set and the signature, and a
  present line that hits the signature is R or W;
- no R, W or signature bit survives the end of a transaction;
- no deadlock (rumur's stuttering check: every state has a rule that changes
  it).

Suspend and resume
~~~~~~~~~~~~~~~~~~

TSUSPEND sets the suspended flag inside a transaction, and TRESUME or an abort
clears it. The core sends no TEND while the flag is set, because the abort
that answers such a TEND is the same move as TABORT. While the flag is set,
the core issues only suspended loads and stores, and a store issued before
the TSUSPEND may still be in the store slot. A suspended access is a plain
access with these rules on top, as long as the transaction is active:

- A suspended load that hits a W line, or whose line has the live
  transactional store in the slot, replays. Without ``nonspec`` nothing
  changes, so only the ``nonspec`` issue is a rule, and it aborts the
  transaction. Any other suspended load runs as a plain load and never sets R.
- A suspended store whose drain finds its line W aborts the transaction
  first. The store stays in its slot, asks for the line again and writes it as
  it was before the transaction.
- A suspended store to an R line writes without an abort, and R stays.
- A suspended store never holds back TEND, so it may drain after the commit.

The flag only decides which accesses the core issues and whether it may send
TEND. The cache takes every rule from the access's own flags, and the rules
above end with the transaction, so the model clears the flag at the abort
instead of at its acknowledgement. After an abort, a state with the flag
still set has the same moves as one with it clear, because its suspended
accesses run as plain ones, except that TBEGIN waits.

The store slot carries no suspended flag. A plain store from before TBEGIN
holds the only slot until it is written, so it never meets a W line, and a
store without the transactional flag that finds its line W is suspended. A
suspended load that waits for a fill is an ordinary plain entry, because a
fresh fill has no W and the replay is checked as for a plain load.

Two threads
~~~~~~~~~~~

In the two-thread runs one L1 runs threads 0 and 1 and the other L1 runs one
thread. The start state picks the two-thread L1, so the L1s stay a scalarset,
and the threads are a scalarset as well. Each thread has its own transaction
flag, suspended flag, signature, retired-read ghost, load slot and store
slot. Each line holds R per thread, W and the thread that owns W. The two
store slots drain in age order, so the younger one waits for the older.

The isolation rules of the plan are modelled as follows, with B the accessing
thread and A the other one:

- A load of B on a W line of A replays. Without ``nonspec`` nothing changes,
  so only the ``nonspec`` issue is a rule, and it aborts A. The same rule
  covers the suspended load on its own transaction's data.
- A drain of B (plain, transactional or suspended) on a W line of A aborts A
  and answers RETRY. The store stays in its slot and asks for the line again.
  On an R line of A it aborts A and writes. In every case that writes, an
  executed load of A on the line gets a notice.
- A snoop checks the R bit, W owner and signature of each thread, aborts each
  thread that it hits, and answers a SnpShared to an absent line shared when a
  thread with an active transaction has it in its signature.
- An eviction puts an R line into the signature of every thread with R, and
  aborts the owner of a W line. An install sets R for every thread with an
  active transaction whose signature it hits.
- A commit makes only its own thread's W lines M, and an abort invalidates
  only them.
- A demand read fill of the two-thread L1 may be declined while a transaction
  runs. Its loads replay, and it is acknowledged as not installed, with
  keep-sharer when a signature of an active transaction hits. The W ways that
  cause the decline lie outside the model, so the model declines more often
  than the design does.

These properties are added:

- no load hit, replay or suspended load returns the other thread's
  speculative data;
- a line in one thread's write set is in no other thread's R bits, signature
  or retired reads;
- a transaction's writes stay in its own W lines (a ghost of the lines that
  each transaction wrote), so no drain overwrites the other thread's W line;
- a write by one thread while the line is in the other thread's live read set
  is an error, as a peer's write is. With the value checks this also shows
  that a commit is seen by the other thread at once: after it, that thread's
  load hits return the current value and its transactional loads retire only
  current values;
- no retire sets R on the other thread's W line;
- liveness: from every state, a state with nothing outstanding can be reached
  (no load or store in a slot, no MSHR, writeback, request or victim notice,
  no message, and every L2 line idle). Rumur's stuttering check cannot see a
  wait while the core still has moves, and the core always has one.

Six covers must be reached in the two-thread run: a drain meets the other
thread's W line, a drain aborts the other thread on its read set, a drain
gives a notice to the other thread's executed load, a ``nonspec`` load aborts
the other thread, a demand fill is declined, and a snoop aborts both threads.
Each holds at once with one thread.

A snoop can abort both threads only on a line that both have read (R or the
signature of each). A line in one thread's write set is in no set of the
other thread, which the model checks, so R of one thread and W of the other
never meet on one line, and a snoop never aborts both threads that way.

Only ``tn_msg_smt`` checks the liveness property. The one-thread runs leave it
out to keep their time, and a depth-bounded search could not decide it.

With ``THREADS`` at 1 the model is the released one. ``tn_msg_1line``, which
sets that constant, reached 6,177,236 states and fired 51,979,360 rules,
exactly the figures of the released model.

Read-set extension
~~~~~~~~~~~~~~~~~~

With the constant ``RSEXT`` set, the message model has the L2-assisted
read-set extension. At ``false`` none of its state is used, and the released
runs are unchanged: with the extension in the file, ``tn_msg_1line``
reached exactly the 6,177,236 states and 51,979,360 rules of the released
model. It was run by itself with two verifier threads and took 314 seconds,
so it was run outside the five-minute limit of its make target.

Each thread of an L1 has its tracking state (IDLE, TRACK, CLEAR_WAIT or
CLEAR_SENT), the value of CTRL.RS_EXT taken at its TBEGIN, and a flag that a
marked entry was allocated since it entered TRACK. CTRL.RS_EXT is a free
choice at every TBEGIN, and every TBEGIN is outermost. Each notice entry and
WriteBack entry has two masks:

- the live marks, which the snoop check searches and which each thread's
  pulse clears;
- the marks it was allocated with, which its message carries and which hold
  back that thread's clear until the entry is acknowledged.

Each MSHR has a bit per thread, set at allocation for every thread in TRACK,
cleared by that thread's pulse and kept when an Upgrade is sent again as
ReadUnique. The L1 keeps the mask of the one clear in flight.

The L1 works as follows:

- An R victim is marked when every thread with R on it is in TRACK. A clean
  one gets a marked notice, unless an Upgrade for its line is in flight, and a
  dirty one a WriteBack with keep-sharer and the marks. Any other R victim is
  handled as released and goes into the signature of every thread with R.
- A SnpInvalid aborts a thread in TRACK with an active transaction when the
  snoop's marks or the live marks of the line's notice or WriteBack entry
  name it. A SnpShared that meets the same never aborts and is answered
  shared.
- An install sets R of a thread when the answer's marks name it, the thread
  has an active transaction and the MSHR's bit for it is set.
- A ReadSetClear carries every thread in CLEAR_WAIT whose marked entries are
  all acknowledged, and its acknowledgement moves only those threads.

The L2 keeps the presence of each L1 (invalid, sharer, owner) as released,
and beside it the marks of each L1 per line:

- A marked notice removes presence, as any notice does, and adds its marks. A
  marked WriteBack is taken or dropped as released and adds its marks in both
  cases.
- An L1 with marks on a line gets the SnpInvalid of every write by another
  L1 and of the L2's eviction, whatever its presence. SnpShared still goes
  only to an owner. A ReadShared of another L1 is granted only S while the
  line has marks.
- A marked notice that finds a snoop of its line to the same L1 unanswered is
  held, and applied and acknowledged in a later step of its own, so the
  grant to the peer can come before or after it. The L2 takes a write only
  on an idle line, as released, so a marked WriteBack never finds such a
  snoop.
- A ReadSetClear removes the marks of its threads at once. It is acknowledged
  once every snoop that the L2 sent to that L1 before taking the clear has
  been answered, and every read answer that it sent to that L1 before has had
  its fill acknowledgement.
- An eviction removes the line's marks. A marked notice or WriteBack that the
  L2 applies after it evicted the line, and before it took another request
  for the line, adds no marks.

The model has no reset, so the removal of an L1's marks at its reset is not
checked.

These properties are added:

- strong isolation across an eviction: the released check that no write is
  serialized while the line is in a live read set uses the ghost of retired
  reads, so it also covers a line that left the cache with a mark and is in
  no signature;
- a SnpInvalid aborts through a mark only a transaction that retired a read of
  the line;
- no snoop or answer carries a mark of a thread in IDLE, and no clear
  acknowledgement comes without a clear in flight (the L2 of the model follows
  its rules, so each would be bad input);
- a thread in IDLE has no mark at the L2, in a held notice or in an entry;
- a thread in TRACK has an active transaction, and each of its marks at the
  L2, in a held notice or in a live entry names a line that the transaction
  read;
- a thread is in CLEAR_SENT exactly when the clear in flight carries it;
- for liveness, no clear is in flight, no thread is in CLEAR and no notice is
  held.

The extension is checked in two runs, both on the sizes of ``tn_msg_smt``
with fewer moves of the core (see What the models leave out).
``tn_msg_rsx`` runs transactions of both threads at once and has no stores
in the two-thread L1, so its victims are clean. ``tn_msg_rsx_store`` has
stores in the two-thread L1, so victims can be dirty and one thread's store
can bring back a line that the other thread read, and runs one transaction
at a time. Each run must reach these covers, except the dropped WriteBack in
``tn_msg_rsx``:

- an answer carries an old mark, and an install sets R from a mark;
- a snoop carries an old mark;
- a SnpInvalid aborts through the mark of an absent line, and through a
  live entry;
- a SnpShared is answered shared through a mark;
- a clear acknowledgement moves both threads;
- a dropped WriteBack sets its marks;
- a marked notice waits for a snoop response;
- a clear acknowledgement waits for a snoop response or a fill
  acknowledgement.

Pipe model
----------

The pipe model works on one set. One clock rule advances every stage; the
core, the L2 and the peer change only input registers between clocks.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work in the model
   * - S0
     - Arbitration: snoop, then the entry the buffer offers. Waits while an S
       op of its set is in S1 up to its last write (S3 for a snoop, S5 for a
       drain), or the M pipe holds the set. A drain of the set also waits
       while an install marks it, and a snoop while an install holds it.
   * - S1
     - Tag and state read on the effective state, conflict check (ordering
       point), abort decision, notices of an invalidating snoop. Drain result
       and halt.
   * - S2
     - Data read for a snoop: the cache when present with W clear (dirty
       lines), else the writeback buffer entry. Old row of a
       clean-before-write.
   * - S3
     - Snoop state write and response.
   * - S4
     - Nothing, the drain moves on to its write.
   * - S5
     - Store write (W set for a transactional drain).
   * - S6
     - Drain answer to the buffer, WriteClean and release of its writeback
       entry reservation.
   * - M0
     - Set interlock (S pipe first in a tie), signature lookup, the install's
       mark and hold. In ``tn_pipe_repair``, the repair's slot, mark and hold.
   * - M1
     - Victim choice on the effective state, prefetch decline.
   * - M2
     - Eviction point. A W victim raises the capacity abort and goes back to
       M1. A victim whose own fill acknowledgement is owed sends the install
       back to M0. A dirty victim takes the allocation token and a buffer
       entry, or, with no entry free or a reservation held, releases the set
       and retries from M0.
   * - M3, M4
     - Row writes, install point at the end of M4.
   * - C1 to C3
     - Load tag compare (effective state), data, response and tracking entry.

Commit and abort are decided in one cycle and applied by the pulse at the end
of the next. In between, every reader sees the effective state: W lines read
as M (commit) or invalid (abort), R, W and the signature read as clear, and the
transaction as inactive. The same-line write order is abort, commit, snoop,
install, store, retire, load hit, and a retire is applied before the snoop
check of the same cycle.

A store to a line held in S takes an Upgrade MSHR. While this L1 is still
listed as a sharer, the L2 grants the Upgrade without data, and the grant goes
through the M pipe as an install that turns the S copy into M in place. If the
copy has gone by then (evicted without a notice while the Upgrade was in
flight), the grant is acknowledged with keep-sharer and the MSHR is sent again
as ReadUnique. An Upgrade from an L1 that is no longer listed is answered with
data, like a ReadUnique.

The environment grants requests with one RDAT credit per whole response and
per fill buffer slot. There is one slot, and two in ``tn_pipe_fill2`` (constant
``FBS``). Beats arrive one at a time, the MSHR frees at its last beat, and the
slot carries the install, the replay of the waiting load and the fill
acknowledgement, which leaves after the last woken replay passed C1 without
being sent back. The M pipe installs from the first full slot, and one
acknowledgement leaves per cycle, the lowest slot first. The L2 holds a
write acknowledgement while a snoop to that line is unanswered.

Store drains
~~~~~~~~~~~~

The store merge buffer is a ring of ``SMBS`` entries with ``head_q``,
``send_q`` and ``epoch_q``. A store enters through an input register and
merges into the youngest entry only when that entry has the same line and
transactional flag, is not in flight, not offered in the cycle and not dead.
The core issues plain and transactional stores inside a transaction, and the
same kinds to a line of another set. TSUSPEND sets the core's suspended flag,
after which the core issues only suspended stores, and no loads or TEND. A
suspended store is a plain store that carries ``susp``, and merges only into
an entry with the same flags. The core takes TRESUME only when the store slot
and the buffer are empty, which stands for a fence on ``st_idle_o`` before
it. An abort clears the flag with the pulse. The core can suspend again after
a TRESUME, and TABORT stays allowed while suspended. The line of another set is held in E, M or W or not, and its loss
and regrant are environment events, so a drain to it overlaps the drains and
snoops of the modelled set. Its loss while W aborts the transaction, as a
snoop of that set would.

The drain rules D1 to D8 of the microarchitecture description (Store drains)
are modelled as written, with the two decisions listed under Decisions. The
offer is taken from the
registers at the start of the cycle, S1 decides DROPPED, CANCELLED, NOT_OWNED,
RETRY (plain drain on a W line, or a clean-before-write without the buffer
entry left to reserve) or the write, and sets or clears ``halt_q``. S2 to S5 turn a
write into DROPPED when no transaction is active. The answer in S6 frees the
head, or rewinds ``send_q`` to the head and flips ``epoch_q``, and answers of
the other epoch are ignored. A plain drain on a W line raises the conflict
abort when ``txn_behind`` is set or the core is suspended, and a suspended
drain on a W line raises it in every case. A clean-before-write of either line
reserves a writeback entry in S1 while more entries are free than drains hold
reservations, and releases it in S6. M2 takes the allocation token and its
entry in one cycle, only while no drain in S2 to S6 holds a reservation. A
clean-before-write that S1 decides in that cycle answers RETRY, so M2 wins.
The writeback buffer has ``WBS`` entries. The abort marks every transactional
entry dead, and a dead head with nothing in flight is freed. Of the review
fixes, DD-1 (``txn_behind``), DD-3 (the reservation), DW-1 (M2 first at the
token) and DW-2 (the abort of a plain drain while suspended) are modelled. Every recorded epoch is stored relative to ``epoch_q``, and a rewind
flips them all instead of ``epoch_q``. Only equality of epochs is used, so this
is exact, and it halves the states.

Drain properties
~~~~~~~~~~~~~~~~

Every store carries ghost state that the buffer does not use: each entry
records which entries held an older store when a store entered or merged into
it, and how many of its stores belong to an aborted transaction. The checks
are:

- when a drain writes (plain or transactional, this set or the other), every
  older store has been written or belongs to an aborted transaction (TSO, so
  no younger store reaches a load, a snoop, a writeback or the L2 first);
- an entry is freed only after a write that carried all of its stores, or
  when all of its stores belong to an aborted transaction;
- a drain writes only a line held in E or M, and a plain drain never writes a
  W line;
- a drain of an epoch that has been rewound never writes, an answer of the
  current epoch names the head, CANCELLED never carries the current epoch, and
  no offer is taken in the cycle of a rewind;
- while a TEND waits, a plain drain is answered RETRY on a W line at most once
  without an abort. A second such answer means the TEND and the store wait for
  each other, which the stuttering check cannot see because the pipe keeps
  moving;
- a suspended drain meets a W line at most once in a transaction, so it never
  waits for a commit;
- while the core is suspended, a plain drain is answered RETRY on a W line at
  most once. A second such answer means that the store and the TRESUME wait
  for each other, because the TRESUME waits for the buffer to empty and the
  commit needs the TRESUME. Only a snoop, the loss of the other line or a
  TABORT would end that wait, so the progress check does not see it;
- a clean-before-write finds a writeback entry free in S6.

Four cover properties must be reached, or the run fails: two
clean-before-writes holding reservations at once, a suspended drain that
meets a W line, a plain drain that meets a W line while the core is
suspended, and a clean-before-write in S1 that answers RETRY only because M2
takes the token in that cycle. Each holds at once in the cuts that leave its
case out.

We take a transactional store as ordered at its speculative write. A plain
store behind it in the same transaction is written, and so visible to others,
before the commit makes the older transactional store visible. The rules allow
this, and the model does not flag it.

The same properties as in the message model are checked, plus a progress
check: a clock in which no stage moves, while work is pending and the L2 has
nothing it can do, is a deadlock.

Install priority
~~~~~~~~~~~~~~~~

The install at M0 marks the modelled set after each cycle in which it waits,
and holds its snoops after a wait in which it has waited seven cycles in this
pass, or with ``aged`` set by a pass of seven waits before M2 sent it back.
Both are registers, so a pass that starts after M2 sends the install back
starts without them. While the set is marked, S0 takes no drain of it, and
while it is held, no snoop. Drains of the line of another set are not
affected.

Two ghost counters check the bounds in the model's timing. An install waits
at M0 for at most ten cycles in a pass: a drain taken in its first cycle of
waiting leaves S6 six cycles later, a snoop can then enter S0 before the hold
is set, and it leaves S3 three cycles after that. The hold lasts at most seven
cycles in a row: an aged install sets it after a drain that S0 took in the
first cycle of the pass, which leaves S6 six cycles later. A cover must be
reached in ``tn_pipe``, the only cut with two lines and snoops of the modelled
set: an install holds a snoop of its set.

Tag repair
~~~~~~~~~~

``tn_pipe_repair`` adds one tag repair of the modelled set, queued at any
cycle of the run. The model has no tags, so the repair is only its wait at the
head of the queue and its pass through the M pipe. It asks for the slot in a
cycle in which neither the S0 pick nor S1 to S5 hold the set, nor the M0 pick
or M1 to M3, because the model's M4 is its last stage as M6 is in the design.
It holds the slot in the next cycle, in which S0 and M0 take nothing else, and
then passes M1 to M4, holding the set as an install does. The slot is never
lost, because no op of another set can stall M1 in the model.

The repair marks the set after its second cycle at the head. After a wait in
which it has waited seven cycles it also holds snoops of the set and closes
M0. While it has its mark, the mark and hold that
S0 reads are the repair's, and the install, which is always of the same set
here, adds its own hold. The install keeps a mark of its own, which it earns
only by a wait on the S pipe and keeps while it waits on the repair.

Three more ghost checks use bounds worked out for the model's timing, with a
capacity abort of the op ahead in M2:

- the repair waits at the head for at most 13 cycles;
- a pass of an install that meets the repair waits at most 18 cycles more
  than the ten of a pass that does not;
- a run of held cycles that meets the repair lasts at most five cycles more
  than seven.

The cut has no transactions, so no capacity abort. Copies of it with smaller
bounds, run by hand, show what it reaches: the copies that allowed 10 repair
waits, 15 install waits and 9 held cycles failed, and those that allowed 11,
16 and 10 passed. Two covers must be reached in it: a repair holds a snoop of
its set, and an install waits while the repair closes M0.

Load tracking at an abort and at the fill slot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two rules of the load tracking table are checked in ``tn_pipe_abort``, and
the second also in ``tn_pipe_smt_snoop``. Both use constants that are off in
the other cuts, so those cuts search what they searched before.

The abort pulse invalidates the W lines of its thread, and this is a loss like
any other. At the pulse, every executed entry of either thread on such a line
is noticed, and so is every load in C1 to C3 of the line. A retire in the
pulse cycle is applied first and gets no notice, as the interface
specification orders it (Notices at an abort). The rule matters for a load
that outlives the abort, which is a plain load taken before TBEGIN. So with
``TRACKPLAIN`` set, a plain load that hits keeps its entry as an executed
entry until the core retires or squashes it, and TBEGIN may be taken while the
thread has such an entry. A transactional store of the new transaction can
then make the line W, and the abort invalidates it under the plain load.

The check is the one the model already made for transactional loads, now
made for every retire of an executed entry that has not been noticed: the way
that the load read must still hold its line. It reads the line state before
any pending pulse, because the loss happens at the pulse and a retire in that
cycle comes first.

A woken replay can be sent back in C1 (a busy bank, a partial store overlap
and so on). With ``SENDBACK`` set, a rule of its own may mark the woken
replay that is about to enter C1, and C1 then sends it back when it hits and
is not answered REPLAY with ``RPL_TXN``. The entry waits for the slot again
and keeps its hold, so the slot stays in the replay state and the entry is
woken again in a later cycle, thread 0 first. The acknowledgement therefore
leaves only after every entry woken by the slot has read the line, been
answered, or missed on a line that an abort took (see Owed fill
acknowledgements). The model checks this where the acknowledgement leaves: an entry
that still waits for the slot's line, or a woken replay picked for C1, is an
error. While the slot holds its line, no MSHR for that line can be allocated,
so every waiting entry of the line waits for this slot.

Two covers must be reached: an abort pulse notices an executed plain load
(``tn_pipe_abort``), and a woken replay is sent back (both cuts, and
``tn_pipe_fill2``).

Owed fill acknowledgements
~~~~~~~~~~~~~~~~~~~~~~~~~~

With two slots a fill can come to M1 while the only way holds a line whose own
slot has installed it and still owes its acknowledgement, because a woken load
of that line has been sent back in C1. The install then follows the rule of the
microarchitecture description (Eviction point). M2 reads the slots as they
stand in its cycle, which is what the registered answer on ``fb_m_hit_i``
gives. When a slot holds the victim's line in the replay or acknowledgement
state with ``installed`` set, M2 sends the install back to M0, as for a dirty
victim without a writeback entry, and takes no allocation token. The install
keeps its ``aged`` bit and chooses its victim again in M1. A W victim still
raises its capacity abort first. The install's own slot has not been
installed, so two installs never wait on each other.

A woken replay can still miss when an abort has invalidated its line, after a
transactional store drained into the line following the install. The replay gives
up its hold on the slot, so the acknowledgement waits only for the other
woken entries, and the entry waits in ``LT_ACK_WAIT``. When the slot's
acknowledgement leaves, the entry becomes a retry that holds no slot. C0
takes woken entries first (a sent-back entry still holds its slot), then
retries, then the core. A retry runs as a core load, so its miss takes a new
MSHR and goes to the L2. The model has no tags, so an unrepairable tag is not
a way to lose the line here.

The victim notice travels in the acknowledgement of the slot whose install
evicted the line. With two slots a miss or an ownership request for that
line waits until the notice has left, as the miss CAM does for an
unacknowledged notice. With one slot the next grant needs the slot's credit,
so the notice always leaves first and the wait is not modelled.

These properties are added, each an error when it fails:

- an acknowledgement carries a victim notice of a line whose own grant still
  waits for its acknowledgement at the L2;
- an entry waits in ``LT_ACK_WAIT`` while no slot holds its line.

The check at the acknowledgement (no entry of the line still waits, and no
woken replay of the line is in C1) stays as it was. An entry and a slot that
wait for each other stop the pipe, which the progress check reports, unless
another stage keeps moving, such as an install that M2 keeps sending back.
The pipe model has no liveness property, so such a loop, and a woken replay
sent back forever, are not reported. Three covers must be reached: an
install waits for its victim's fill acknowledgement (``tn_pipe_fill2``), a
woken replay waits for its slot's acknowledgement, and a load that waited for
an acknowledgement misses to the L2 (both in ``tn_pipe_abort`` and
``tn_pipe_fill2``).

The table's retry pick takes the retries that hold a slot first and the rest
in turn by LQ id. The model has one entry per thread and picks thread 0 first,
so the turn is not modelled, and it could not be checked without a liveness
property.

Two threads
~~~~~~~~~~~

With ``THREADS`` at 2 the core runs threads 0 and 1. Each has its own
transaction, pulse, signature, TEND, suspended flag, TBEGIN epoch, tracking
entry and retire, and one load in flight. Each line holds R per thread, W and
its owner. Buffer entries, drains, MSHRs and the fill buffer slot carry their
thread. The threads share the one load pipe of the model, which takes one
load a cycle. The thread is a range and not a scalarset, because woken
entries replay in thread order. The rules on top of the one-thread model are:

- S1 of a drain of thread B on a W line of A aborts A and answers RETRY. On
  B's own W line the released rules hold, and ``txn_behind`` counts only B's
  entries.
- A drain that S1 decides to write (WRITE or CLEAN) is a loss of the line for
  A. S1 aborts A if the line is R for A, and gives notices to A's executed
  entry and to A's loads in C1 to C3 for the line. A retire of the same cycle
  is applied first.
- A load of A that reaches C1 on the line from the drain's S1 to the cycle
  after its write (S6) is noticed, and, when the drain is transactional,
  replayed with ``RPL_TXN`` instead (see Counterexamples).
- In C1, a load of A on B's W line is answered REPLAY with ``RPL_TXN``, as is a
  woken entry at its replay. A ``nonspec`` load raises an abort request for B
  in C3 with B's epoch read in C1. The epoch toggles at TBEGIN, and a request
  of an older epoch is dropped.
- Each thread's commit and abort are decided in the same cycle if they fall
  there, and each pulse applies to its own thread's bits. Readers see each
  thread's effective state.
- A snoop checks each thread in S1, and both threads can abort in one cycle.
- The install sets R for each thread whose signature hit at M0. Evicting a W
  line aborts its owner. Among W victims the fill's own thread goes first. A
  load fill whose victim is the other thread's W line is declined unless a
  waiting load is ``nonspec``, and its waiting loads replay.
- A store merges into its own thread's youngest entry under the released
  conditions, even when the other thread has younger entries (SM-2). Store
  order is checked within each thread. TRESUME waits only for its own
  thread's stores.

The model reads a hit's data in C1 with its tag and orders the S5 write
before C1 of the same cycle, which hides the design's timing for a write of
the other thread. For a transactional write of the other thread the model
follows the design instead: in the S5 cycle a load in C1 reads the state from
before the write, and a load in C2 reads the new row.

These properties are added, each an error when it fails:

- no load returns the other thread's speculative data;
- a write by one thread, or its commit, while the line is R, in the
  signature or read by a retired load of the other thread's live transaction;
- a retire that sets R on the other thread's W line;
- a drain that writes the other thread's W line;
- an abort request of a ``nonspec`` load taken by a transaction that does not
  hold the line in W, so a request never aborts the owner's next transaction;
- on the effective state, a line in one thread's write set that is in the
  other thread's read set, signature or retired reads;
- a store on the port that does not merge while its thread's youngest entry
  could take it (live, on its line with its flags, neither in flight nor
  offered, with room), or that merges into any other entry. This is checked
  by a function of its own, apart from the merge choice, and it fails when
  the other thread's younger entry stops a merge, which is the bandwidth
  fault of SM-2;
- a transaction aborted for capacity by a fill of the other thread that
  carries neither a store's ownership nor a waiting ``nonspec`` load, which
  is the fault of SM-4 (a wrong-path load that aborts the other thread).

Fifteen covers must be reached in the two-thread cuts, and each holds at once
with one thread or in a cut that leaves its case out: a drain aborts the
other thread's W owner, a drain aborts the other thread on its read set, a
drain gives a notice to the other thread's executed load, a load in the
window is noticed, a load in the window of a transactional drain replays, a
load meets the other thread's W line, a ``nonspec`` load aborts the W owner, a
stale abort request is dropped, a retire goes before the other thread's drain
check, a snoop aborts both threads, both threads have a pulse in one cycle, a
load fill is declined, a store merges past the other thread's younger entry,
a store's fill evicts the other thread's W line, and a ``nonspec`` load's fill
evicts the other thread's W line. As in the message model, a snoop aborts
both threads only on a line that both threads have read, so its cover needs
a cut in which both threads load in transactions.

With ``THREADS`` at 1 the model is the released one. The five one-thread cuts
reach exactly the states of the released model with the install's mark and
hold, and so did a two-line configuration with loads and without the peer
(1,395,016 states and 4,121,384 rules, run by hand).

Sizes and results
-----------------

.. list-table::
   :header-rows: 1

   * - Run
     - Size
     - Search
     - States
     - Rules fired
     - Time
   * - ``tn_msg_1line``
     - 2 L1s of 1 thread, 1 line
     - exhaustive
     - 6,177,236
     - 51,979,360
     - 53 s
   * - ``tn_msg_2line``
     - 2 L1s of 1 thread, 2 lines
     - depth 15
     - 6,388,624
     - 33,112,528
     - 147 s
   * - ``tn_msg_smt``
     - an L1 of 2 threads and an L1 of 1 thread without transactions, 1 line
     - exhaustive, with liveness
     - 1,303,580
     - 9,154,626
     - 72 s
   * - ``tn_msg_rsx``
     - as ``tn_msg_smt`` with the read-set extension, no stores in the two-
       thread L1
     - exhaustive, with liveness
     - 793,461
     - 5,623,431
     - 37 s
   * - ``tn_msg_rsx_store``
     - as ``tn_msg_smt`` with the read-set extension, one transaction at a
       time
     - exhaustive, with liveness
     - 1,317,463
     - 7,440,685
     - 198 s
   * - ``tn_pipe``
     - 1 set, 1 way, 2 lines, 1 MSHR, 1 buffer entry, 1 writeback entry
     - exhaustive
     - 20,677,604
     - 69,217,222
     - 80 s
   * - ``tn_pipe_drain``
     - 1 set, 1 way, 1 line and a line of another set, 1 MSHR, 2 buffer
       entries of 2 stores, 1 writeback entry, no loads
     - exhaustive
     - 3,573,178
     - 11,090,562
     - 19 s
   * - ``tn_pipe_clean``
     - as ``tn_pipe_drain``, entries of 1 store, transactional stores to the
       other line, 2 writeback entries
     - exhaustive
     - 9,838,848
     - 33,242,476
     - 55 s
   * - ``tn_pipe_susp``
     - as ``tn_pipe_clean``, 1 writeback entry, TSUSPEND and TRESUME
     - exhaustive
     - 11,728,962
     - 37,760,174
     - 67 s
   * - ``tn_pipe_token``
     - 1 set, 1 way, 2 lines and a line of another set, 1 MSHR, 2 buffer
       entries of 1 store, 1 writeback entry, no loads, no peer
     - exhaustive
     - 3,743,780
     - 11,885,230
     - 23 s
   * - ``tn_pipe_smt``
     - 2 threads, 1 set, 1 way, 1 line, 1 MSHR, 1 buffer entry, 1 writeback
       entry, loads of thread 0, stores of thread 1
     - exhaustive
     - 3,902,080
     - 13,489,832
     - 27 s
   * - ``tn_pipe_smt_drain``
     - 2 threads, 1 set, 1 way, 1 line, 1 MSHR, 2 buffer entries of 1 store,
       1 writeback entry, no loads, no peer
     - exhaustive
     - 2,556,672
     - 8,546,256
     - 17 s
   * - ``tn_pipe_smt_merge``
     - 2 threads, 1 set, 1 way, 1 line, 1 MSHR, 3 buffer entries of 2
       stores, 1 writeback entry, no loads, no peer, plain stores of thread
       0, transactional stores of thread 1
     - exhaustive
     - 1,972,624
     - 6,064,368
     - 14 s
   * - ``tn_pipe_smt_fill``
     - 2 threads, 1 set, 1 way, 2 lines, 1 MSHR, 1 buffer entry, 1 writeback
       entry, no peer, plain loads and stores of thread 0, transactional
       stores of thread 1
     - exhaustive
     - 2,685,108
     - 8,753,998
     - 18 s
   * - ``tn_pipe_smt_snoop``
     - 2 threads, 1 set, 1 way, 1 line, 1 MSHR, 1 writeback entry, loads of
       both threads, no stores, replays sent back
     - exhaustive
     - 1,359,272
     - 4,368,124
     - 6 s
   * - ``tn_pipe_repair``
     - 1 set, 1 way, 2 lines, 1 MSHR, 1 buffer entry, 1 writeback entry, no
       transactions, one tag repair
     - exhaustive
     - 488,590
     - 1,580,497
     - 2 s
   * - ``tn_pipe_abort``
     - 1 set, 1 way, 1 line, 1 MSHR, 1 buffer entry, 1 writeback entry,
       plain loads tracked to their retire, replays sent back
     - exhaustive
     - 134,642
     - 405,897
     - 1 s
   * - ``tn_pipe_fill2``
     - 1 set, 1 way, 2 lines, 1 MSHR, 2 fill buffer slots, 1 buffer entry,
       1 writeback entry, no peer, replays sent back
     - exhaustive
     - 1,845,978
     - 5,406,695
     - 39 s

The copies with a rule removed stopped on their errors as follows:

.. list-table::
   :header-rows: 1

   * - Copy
     - States
     - Rules fired
     - Time
   * - ``tn_pipe_repair_nomark``
     - 84,240
     - 229,588
     - 0 s
   * - ``tn_pipe_abort_nonotice``
     - 16,615
     - 38,836
     - 0 s
   * - ``tn_pipe_abort_nohold``
     - 284
     - 571
     - 0 s
   * - ``tn_pipe_fill2_noowed``
     - 25,642
     - 54,602
     - 0 s

The verifier runs eight threads, so the count at which a copy stops varies
from run to run (in the first run below ``tn_pipe_repair_nomark`` stopped at
85,981 states, ``tn_pipe_abort_nonotice`` at 16,026 and
``tn_pipe_abort_nohold`` at 410). The times are the verifier's own, on an
8-thread host shared with other jobs, and they vary with its load.

The rows are from two runs. The first was ``make -k model`` without ``-j``,
which took 1,997 s including the builds, under a one-minute load average of
15 to 48. Every message run and every pipe cut but ``tn_pipe`` passed in it
with every cover reached, and the first three copies stopped on their errors.
``tn_pipe`` timed out at 300 s without an error at about 15 million states,
under a load average of 44 to 48. The target of ``tn_pipe_fill2_noowed`` did
not run its copy, because its error text held a quote that broke the shell
command of the check, so ``make model`` failed. Only the text of that error
was changed, to the one given under Checks against the review fixes, and
``make -k run-tn_pipe_fill2 fail-tn_pipe_fill2_noowed fail-tn_pipe_repair_nomark
fail-tn_pipe_abort_nonotice fail-tn_pipe_abort_nohold run-tn_pipe_abort
run-tn_pipe`` was run right after it, in 283 s under a load average of 16 to
22. All seven targets passed. The rows of ``tn_pipe``, ``tn_pipe_abort``,
``tn_pipe_fill2`` and the four copies are from this second run, and the
other rows from the first. The other pipe cuts were not run again after the
change of the text.

With ``THREADS`` at 1 the one-thread rows are the released models. The
one-line message run has the 6,177,236 states and 51,979,360 rules of the
released model, and the one-thread pipe cuts other than ``tn_pipe_repair``,
``tn_pipe_abort`` and ``tn_pipe_fill2`` have the states of the released model
with the install's mark and hold. ``TRACKPLAIN`` and ``SENDBACK`` are off in
every pipe cut but ``tn_pipe_abort``, ``tn_pipe_smt_snoop`` and
``tn_pipe_fill2``, and ``FBS`` is 2 only in ``tn_pipe_fill2``. Every other
pipe cut reached exactly the states and rules that it reached before those
rules were added, and ``tn_pipe_smt_snoop`` those that it reached before the
second slot was added. ``tn_pipe_abort`` reaches
116 states more than it did with one slot and no wait for the
acknowledgement, because a woken load whose W line is lost to an abort now
waits for it. ``tn_pipe_smt_snoop`` had 1,245,096 states without the
send-back. The depth-bounded run counted 6,388,624 states in the first run
above, and 6,272,765, 6,349,179, 6,157,928, 6,385,578, 5,813,680 and
6,291,763 in earlier runs at the same depth. We take the differences to come
from the order in which the verifier's threads reach the bound, and have not
checked it further. Rumur does not report the depth that the exhaustive runs
reached.

Run time of the one-thread message runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tn_msg_1line`` and ``tn_msg_2line`` come near the limit because of the
work per state, not because their searches grew. The one-line run has the
states and rules of the released model, and compiled with ``-O2`` it took
768 seconds of CPU time in a run by hand (239 seconds under a load average of
14 to 21, so about three cores on average). A profile of its first 45
seconds with perf put about half of the samples in the verifier's reads and
writes of the bit-packed state, about 7 % in the symmetry reduction over the
two L1s and about a tenth in the invariants, the strong-isolation invariant
alone 6 %. Eight verifier threads that other jobs leave about two
and a half cores, as under a load average of 35 to 45, need five minutes for
that.

Compiled with ``-O3``, the same run took 463 seconds of CPU time (147
seconds under a load average of 17 to 22) and reached the same 6,177,236
states and 51,979,360 rules. A single-threaded run of the one-line model
bounded at depth 14 (63,705 states) took 3.6 seconds of CPU time against 5.1
with ``-O2``. ``make model`` therefore compiles every run with ``-O3``,
which searches exactly what ``-O2`` did. The two-line run was not compared
on its own.

The gain does not reach the wall-clock time reliably. In the run of the
table, without ``-j``, they took 53 and 147 seconds. In an earlier ``make -j3
model`` both timed out side by side under a load average of 23 to 30, and
passed alone in 72 and 121 seconds under 5 to 15, and runs before that took
250 and 259 seconds under 16 to 24. Both runs therefore stay close to the
limit on a shared host, and so does ``tn_pipe``, which timed out in the run
of the table under a load average of 44 to 48 and passed alone in 80
seconds. We did not cut
them further, because a bound on the one-line run, a lower bound on the
two-line run or fewer invariants would check less. Rumur's options that
trade memory or trace quality for speed were not tried.

What the models leave out
-------------------------

Both models were cut down to finish within five minutes:

- The two-line message model is searched to a depth of 15 rules, not
  exhaustively. The L1s and the lines are scalarsets, so rumur's symmetry
  reduction folds the states that differ only by a renaming of either, and
  fields of idle entries and queue slots are undefined. Even so, an
  exhaustive run of the model before suspend and resume were added passed
  18.5 million states without an error and was stopped at 15 minutes with 4
  million states still queued. Exhaustive symmetry reduction instead of
  rumur's default grew the queue at the same rate, and a depth of 18 did not
  finish in 400 seconds. That model was searched to a depth of 16. With
  suspend and resume, a depth of 15 reaches about as many states as 16 did
  before (6.3 million in 157 seconds with four threads, outside ``make
  model``), and a depth of 16 was not tried. One line is checked
  exhaustively, with the victim notice carried by the fill acknowledgement of
  a line outside the model.
- A suspended load's value is checked where it returns and is not kept in the
  load entry, because no rule reads it later. Keeping it took the one-line
  run past 7 million states with more than 0.7 million still queued when it
  was stopped.
- ``tn_pipe`` has one way and two lines, so every fill of the other line
  needs a victim. Victim choice among several ways (P first, then other
  non-transactional ways, then R, then W) and pseudo-LRU are not checked. A
  two-way, three-line configuration with one MSHR, on an earlier version of
  the model, passed 44 million states and was stopped at five minutes. Two of
  the counterexamples below (the clean line with its WriteClean outstanding,
  and the commit-pulse data rule) were found in that configuration.

Neither model covers uncached accesses, nesting depth, abort cause values and
their priority, ECC, poison, scrubs, tag repair beyond its wait for the set
in ``tn_pipe_repair``, credits other than RDAT,
reset, or more than one load in flight per core. Plain loads keep a tracking
entry up to their retire only in ``tn_pipe_abort``, and woken replays are
sent back only there and in ``tn_pipe_smt_snoop``. ``tn_pipe_abort`` has one
thread, one line and no snoops from L2 evictions, so it checks the notices at
an abort of the thread's own loads only, never a victim or a second line, and
the other thread's loads only by the argument of the specification (they never
read a W line of the aborting thread). The message model was not changed for
these two rules and does not check them. The message model has no
credits and one store in flight. In the pipe model there is one load pipe,
one LTT entry, one or two writeback entries and one fill buffer slot (two in
``tn_pipe_fill2``), and the peer is
reduced to the snoops that the L2 sends for it and a write-through of its
writes. A load to a line with its own pending store waits in the message
model, and the value that the SMB forwards is not checked in the pipe model.

Suspend and resume are checked in the message model with these limits:

- The abort clears the suspended flag at once. The window up to the abort
  acknowledgement, TSUSPEND and TRESUME in that window, and the mode field of
  the responses are not modelled. TBEGIN and TEND while suspended abort like
  TABORT and are not separate rules.
- Transactional loads are issued only while the flag is clear, so the early
  transactional loads that arrive before their TRESUME is taken are not
  modelled. A suspended store issued before the TRESUME may still drain after
  it, and after the commit.
- With one store slot, a suspended store never sits behind a transactional
  store or ahead of one in the store merge buffer. The order of such drains,
  and the TSO order between a suspended store and the transaction's earlier
  stores, are not checked here.
- A suspended load meets a live transactional store only when the store slot
  holds a transactional store to its line. Byte overlap and forwarding are
  not modelled, and a suspended load to a line with a plain or suspended
  store in the slot waits, as a plain load does.
- The core's own store queue is not modelled. The model assumes that the
  cache takes every older transactional store before a suspended load of the
  same bytes (see Cases found by reasoning).

The pipe model is checked in cuts of one file (the constants at its top),
because the full configuration (two lines, two MSHRs, loads, two buffer
entries with merging and the line of another set), on an earlier version of
the drain model, passed 35.8 million states without an error and was stopped
at 633 seconds with 4.6 million states queued. This and the other stopped runs below were runs of the verifier with
three threads, outside ``make model``. The cuts are:

- ``tn_pipe`` keeps two lines and the load pipe, with one MSHR, no
  prefetches, no L2 evictions, one writeback entry and one buffer entry that
  takes one store, and stores inside a transaction are transactional. It
  checks drains against
  loads, fills, evictions, Upgrades and snoops, but never two drains in
  flight. Larger versions were stopped before they finished:

  - two MSHRs, prefetches and L2 evictions, before the epochs were stored
    relative to ``epoch_q``: 24.3 million states at 300 seconds, 0.8 million
    queued;
  - one MSHR, prefetches and L2 evictions: 18.8 million states at 248
    seconds, 0.6 million queued;
  - one MSHR and L2 evictions: 25.9 million states at 276 seconds, 0.2
    million queued.

  With one MSHR, no fill can evict a line while its Upgrade is in flight.
  Without prefetches nothing is promoted, and without L2 evictions a
  SnpInvalid always comes from a peer write. The counterexamples of the victim
  notice racing an Upgrade, of the dataless grant that finds no S copy, of the
  promoted prefetch and of old writeback data taken from a sharer (below) are
  therefore no longer reached in ``tn_pipe``. For the pipe model they rest on
  the runs of its earlier version, in which the S pipe had three stages and
  one drain, and which checked the Upgrade with two MSHRs exhaustively in 147
  seconds. The present model with two MSHRs, prefetches, L2 evictions and one
  buffer entry passed 43.9 million states without an error and was stopped at
  ten minutes.
- ``tn_pipe_drain`` has two buffer entries of up to two stores, plain stores
  to a line of another set, one line in the modelled set, one MSHR, one
  writeback entry and no loads or prefetches. It checks several drains in
  flight, the halt, cancel, rewind and epoch, the abort drop, merging and the
  order property. With one line and one way, no drain meets an eviction, and
  no fill needs a victim. It reaches the same states as before the changes
  below, so the released drain rules are checked as they were.
- ``tn_pipe_clean`` is ``tn_pipe_drain`` with entries of one store,
  transactional stores to the line of another set and two writeback entries.
  It checks two clean-before-writes in flight at once, one on each line.
- ``tn_pipe_susp`` is ``tn_pipe_clean`` with one writeback entry, TSUSPEND
  and TRESUME. It checks the suspended drain on a W line of either line, a
  plain store from before the TSUSPEND that meets a W line while the core
  waits to resume (DW-2), and a clean-before-write that finds the only free
  entry reserved.

  Two larger cuts, on the model before the suspended flag was added, timed
  out at 300 s in ``make model`` without an error: the
  ``tn_pipe_drain`` sizes with transactional and suspended stores to the line
  of another set and two writeback entries (18.5 million states, 0.5 million
  queued), and ``tn_pipe`` with suspended stores (19.9 million states). Only
  ``tn_pipe`` has loads, so a suspended drain on an R line is not checked by
  the model.
- ``tn_pipe_repair`` is ``tn_pipe`` without transactions and with one tag
  repair of the modelled set. Without transactions there are no read sets,
  W lines or capacity aborts, so the repair is checked against drains,
  snoops, loads and installs that M2 sends back for the writeback entry, but
  not against a capacity abort in M2. With one repair a run, no repair waits
  behind another, and the order of the queue is not modelled. No slot is lost
  to an M1 stall. The same cut with transactions and without loads passed
  10,861,558 states in 140 s with two verifier threads, run by hand, and
  reached no more than 12 repair waits (a copy that allowed 12 passed in
  186 s). It was not taken, because it would come close to the limit on a
  loaded host.
- ``tn_pipe_token`` keeps two lines and the line of another set, with
  transactional stores to both, one MSHR, one writeback entry, two buffer
  entries of one store, no loads, prefetches or L2 evictions, and no peer
  reads or writes of the modelled set. Stores inside a transaction are
  transactional. A store to one line evicts the other, dirty, line through
  M2 while a clean-before-write of the line of another set is in the S pipe,
  so it checks the order at the allocation token (DW-1). The same cut with
  the peer passed 32.8 million states without an error and timed out at 300
  s in its make target, with 0.2 to 0.5 million states queued per thread.
  Without the peer no snoop reaches the modelled set, so this cut checks no
  drain against a snoop. The other cuts do.
- ``tn_pipe_fill2`` is ``tn_pipe`` with two fill buffer slots, woken replays
  that C1 sends back, and no peer. One thread has one load in flight, so the
  second fill is a store's ReadUnique, and because the MSHR frees at its last
  beat, one MSHR is enough to fill both slots. It checks the install that
  waits for its victim's owed acknowledgement against drains, writebacks,
  capacity aborts and the aborts that take a woken load's line, but not
  against snoops, and not with two threads, two woken loads of one slot or a
  second MSHR. The same cut with the peer passed 26,736,834 states and
  87,763,501 rules without an error in 683 s with one verifier thread, run by
  hand, and reached every cover, among them an install that holds a snoop of
  its set. It was not taken, because on one core it needs more than twice the
  limit.

The drain rules are left out or simplified where noted:

- The buffer holds 16 entries and six drains can be in flight, but the model
  has two entries, so at most two drains are in flight and one rewind cancels
  at most one drain.
- The set of the line of another set has no M pipe, snoop data or values.
  Only the order of its writes, its E, M and W state and its writeback entries
  are checked, and its WriteClean carries no value.
- Ownership is read from the tag state when the entry is offered. The probe,
  its answer and the per-entry ownership state (``OWN_MSHR``, ``OWN_SLOT``)
  are not modelled, so the fixes DD-2, DD-5 and DD-6 of the design review are
  not checked. The Upgrade lifetime is modelled only as the MSHR held until
  its grant is acknowledged.
- The model has one M pipe op, and a repair beside it only in
  ``tn_pipe_repair``, so no M1 stall, retry buffer or other op of the set
  ahead of an install in the M pipe. Outside that cut an install at M0 waits
  only on the S pipe, and the model checks the bound of that case in its own
  timing (ten waits), not the 16 of the design. It bounds the length of a
  hold, but not the whole wait of a snoop, so it would not see a rule that
  held snoops one cycle at a time in every pass of an install that M2 keeps
  sending back. That the first cycle of each pass holds nothing, which rules
  this out, is argued in the microarchitecture note (Install priority) and
  not checked here.
- An install cannot reach M2 while a drain holds the modelled set, and the
  set of the other line has no installs, so M2 meets only the reservations of
  drains to the line of another set. Only ``tn_pipe_token`` reaches that
  case, and it has no peer and no loads. M2 takes the token and its
  writeback entry in one cycle, so the token held from M2 to ``evict_o`` is
  one cycle long in the model, and tn_wb's registered free count is not
  modelled.
- Suspended loads are not issued by the pipe model, and the cuts with
  suspend have no loads at all. Because TRESUME waits for an empty buffer,
  no suspended store drains after its TRESUME in the pipe model, though the
  core may send TRESUME without a fence. A suspended entry with a live
  transactional entry of the same transaction behind it is therefore not
  reached, which the version before the suspended flag did reach. It is
  reached only across an abort, with the store of the next transaction. The abort clears the suspended flag
  with its pulse, not at its acknowledgement.
- The S pipe has one row read a cycle in the design, and the row-read rule of
  S0 keeps it so. The model reads no rows, so it does not check that rule.
  The design asserts it (``ReadPortClash`` in the S pipe).
- A snoop keeps its old timing (state write and response in S3), so the
  same-set wait behind it lasts to S3, where the design has S2. The M pipe
  keeps M0 to M4. Parity errors, uncached entries and the drain rates are not
  modelled.

The two-thread runs are cut down further:

- ``tn_msg_smt`` has one line, no TSUSPEND, no prefetches, no L2 evictions,
  and no transactions in the one-thread L1, which issues only plain loads and
  stores. On an earlier version of the two-thread model, the full model with
  one line passed 3.25 million states in 535 seconds with 0.13 to 0.16 million
  queued per verifier thread, and the same without TSUSPEND, prefetches and L2
  evictions passed 3.27 million in 555 seconds with about 0.09 million queued
  per thread. Both timed out at 600 seconds, run by hand under a load average
  of 40 to 70. So suspended accesses of one thread against the other thread's data,
  prefetches into the two-thread L1, victims chosen by a fill of another
  modelled line, and the interplay with the other L1's transactions are not
  checked with two threads. The demand fill decline is modelled loosely (see
  above), and the rule that only a store or a ``nonspec`` load may take the
  other thread's W way is not modelled in the message model at all. The pipe
  model checks it in ``tn_pipe_smt_fill``.
- The two runs of the read-set extension cut ``tn_msg_smt`` further. In the
  two-thread L1 there are no transactional stores, no loads outside a
  transaction and no wrong-path loads, and no demand fill is declined. The
  one-thread L1 loads and stores but evicts nothing, so its lines leave only
  by snoops. ``tn_msg_rsx`` has no stores in the two-thread L1, and
  ``tn_msg_rsx_store`` lets only one of its threads run a transaction at a
  time. CTRL.RS_EXT stays a free choice at every TBEGIN in both.
  Larger cuts were stopped without an error, run by hand with two verifier
  threads under a load average of 10 to 45:

  - ``tn_msg_smt`` with the extension and without transactional stores: 4.0
    million states at 420 seconds, 0.63 million queued;
  - the same without loads outside a transaction in the two-thread L1: 3.2
    million states at about 410 seconds, 0.49 million queued;
  - the same without wrong-path loads, declined fills and evictions in the
    one-thread L1: 2.8 million states at 428 seconds, 0.28 million queued;
  - ``tn_msg_rsx`` with wrong-path loads and evictions in the one-thread L1:
    1.6 million states at 433 seconds, 0.2 million queued.

  The third of these with CTRL.RS_EXT always set finished, at 2,010,387
  states in 488 seconds and without an error. The free choice is kept in the
  runs, because only with it does a transaction run in IDLE, or begin in
  CLEAR and end before the acknowledgement moves its thread.

  So neither run checks a marked victim of a line that was also written in a
  transaction, a dirty victim read by both threads' transactions at once,
  the extension together with suspend, prefetches or L2 evictions, or more
  than one line, so no victim is chosen by a fill of a modelled line and no
  notice rides in a modelled fill acknowledgement.

  L2 evictions were checked once by hand, outside ``make model``:
  ``tn_msg_rsx`` with L2 evictions and without the liveness property passed
  4,886,491 states in 523 seconds without an error and reached every cover.
  It runs past the five-minute limit, so it is not a make target. No cover
  shows whether a notice or WriteBack was applied after the L2 had evicted
  its line, so that rule may not have been reached.
- The message model's prefetch and MSHRs carry no thread, so a fill's thread
  is not modelled there.
- Every two-thread pipe cut has one way, one MSHR, one writeback entry and
  no line of another set, prefetches, L2 evictions or TSUSPEND, and no plain
  stores inside a transaction. ``tn_pipe_smt`` has one line, loads of thread
  0 only, stores of thread 1 only and one buffer entry of one store. It
  checks the drain and load rules of the two threads against retires, snoops
  of the peer and both threads' pulses, but never a drain of thread 0, so no
  drain meets the other thread's W line there. ``tn_pipe_smt_drain`` has one
  line, stores of both threads, two buffer entries of one store, no loads and
  no peer. It checks a drain on the other thread's W line, the buffer's one
  age order across the threads and both threads' pulses.
- ``tn_pipe_smt_merge`` is ``tn_pipe_smt_drain`` with three entries of two
  stores, so a store can merge, and a thread can hold an older entry that it
  must not merge into. To fit the limit, thread 0 runs no transactions and
  thread 1 stores only inside its transactions. It checks the merge of a
  store of thread 0 into its own entry past a younger entry of thread 1, the
  merge rule property and the order of both threads' stores through rewinds
  and the abort of thread 1, but not a merge past the other thread's entries
  with transactional stores on both sides.
- ``tn_pipe_smt_fill`` has two lines, so every fill needs the one way as its
  victim. Thread 0 issues plain loads, with or without ``nonspec``, and plain
  stores, and runs no transactions. Thread 1 stores only inside its
  transactions and does not load. One buffer entry of one store, no peer. It
  checks the victim choice of a fill of thread 0 that comes to thread 1's W
  way: the load fill declined with its loads replayed, the fill of a
  ``nonspec`` load and the fill of a store's ownership that abort thread 1,
  and the property of SM-4. With one way there is no choice among W ways of
  both threads, so the rule that the fill's own thread goes first among W
  victims is not checked, and neither is a decline with a signature hit,
  since thread 0 has no signature.
- ``tn_pipe_smt_snoop`` has one line, loads of both threads, no stores and
  the peer. It checks a snoop that aborts both threads in one cycle, with
  retires and notices of both threads, and both threads' pulses. Without
  stores, no drain or W line meets the snoop there.
- Larger two-thread cuts did not finish. On earlier versions of the model,
  run by hand under a load average of 30 to 70: loads and stores of both
  threads with two buffer entries passed 35.5 million states in 898 seconds
  with 0.6 to 2.2 million queued per verifier thread; the same with loads of
  thread 0 only passed 24.5 million in 589 seconds; and ``tn_pipe_smt_drain``
  with the peer and entries of two stores passed 19.9 million in 588 seconds
  with about 0.4 million queued per thread. ``tn_pipe_smt_drain`` with the
  peer and entries of one store finished in 382 seconds with 8,545,952
  states, too slow for the limit at that load. Before the checks of SM-2
  and SM-4 were added, ``tn_pipe_smt`` with two lines and without the peer
  passed 64.4 million states in 598 seconds with 0.2 to 0.3 million queued
  per verifier thread. On the present model, under a load average of 40 to
  65, ``tn_pipe_smt_merge`` with two entries passed 14.5 million states in
  351 seconds with transactions and plain stores in both threads, 11.3
  million in 581 seconds without transactions of thread 0, and 2.1 million
  in 129 seconds without plain stores of thread 1, with 0.3 million queued.
  ``tn_pipe_smt_snoop`` with stores of thread 1 passed 5.3 million in 250
  seconds with about 1 million queued. Each was stopped or timed out, and
  none found an error up to there. ``tn_pipe_smt_fill`` with plain stores of
  thread 1 finished with 3,465,936 states and no error, every cover reached,
  in 312 seconds under a load average of about 60, over the limit.
- Suspended accesses, prefetches, L2 evictions and the line of another set
  are not checked with two threads.
- The model has one load pipe, so two loads never enter C1 in one cycle.

Decisions
---------

These rules were needed to write the models and belong in the interface
specification:

- The L2 sinks REQ and WDAT into per-line buffers, so we model each as one
  slot per L1 and line, which allows any arrival order. WDAT beats are carried
  with their header, because the L2 acts on a write or on a snoop response
  with data only when all its beats are in.
- The L2 takes a WriteBack or WriteClean only when the line is idle, so a write
  is ordered against requests and snoops of that line.
- Every grant, dataless Upgrade grants included, is closed by a fill
  acknowledgement naming the line. A ReadShared is granted E when no other L1
  is listed and S otherwise. A ReadUnique, and an Upgrade from an L1 no longer
  listed, are granted E with data. A dataless Upgrade grant goes only to an L1
  still listed as sharer.
- A new request for a line (load miss, prefetch, ReadUnique, Upgrade) waits
  while that line has an unacknowledged write or victim notice. Hence at most
  one notice per line is outstanding, and the notice id can be the line.
- A SnpInvalid looks up the signature whether or not the line is present.
- A snoop to an absent line answers with data from the writeback buffer entry
  when there is one. It answers shared only for a SnpShared that hits the
  signature while a transaction is active.
- The signature is modelled as an exact set of lines, so the models show no
  false-positive aborts.
- An install takes R from the signature lookup made at M0 only if the
  transaction is still active at the install point. A commit or abort in
  between drops the lookup result.
- Data read from a W line in the cycle between a commit decision and its pulse
  is committed data. The commit decision is the serialization point of the
  whole write set.
- The S pipe wins a tie with M0 at the set interlock. An install that waits
  there marks its set against new drains, and once it has waited seven cycles
  it holds snoops of the set until it enters M0. Each pass of an install
  starts without the mark and the hold, so a snoop can pass an install that
  M2 has sent back.
- A load noticed while in the load pipe returns its data. A transactional one
  aborts at retire, and a plain one is replayed by the core.
- TBEGIN waits until the loads before it have left the load pipe.
- A failed drain keeps NOT_OWNED or RETRY when an abort comes after its S1.
  Only a drain that S1 decided to write becomes DROPPED in S2 to S5, so the
  rewind that its answer owes the drains behind it is not lost (see the
  counterexamples).
- A store never merges into a dead entry (see the counterexamples).
- A miss or probe to a line whose clean-before-write holds a reservation (S1
  to S6) treats it as the line's writeback entry. The design gets this from its
  timing: prefetch and ownership probes wait at M0 while the S pipe holds the
  set, and the miss CAM searches in C2, after S6 has filled the entry. The
  model allocates an MSHR in one step, so it needs the rule stated. Without
  it, an abort between the write and S6 lets a prefetch reach the L2 before
  the WriteClean, and the L2 grants its old copy.
- A store of the current transaction does not follow a TEND, and stores enter
  the buffer ahead of the TEND that follows them.

With two threads, these rules were needed as well:

- A plain drain on its own thread's W line keeps the released rules, and
  ``txn_behind`` counts only live transactional entries of the same thread,
  because only those hold its TEND. The other thread's entries behind it wait
  for the commit but do not hold it back.
- A drain on the other thread's W line answers RETRY, which halts and rewinds
  the buffer as any RETRY does.
- A drain is a loss of the line for the other thread only when S1 decides to
  write it (WRITE or CLEAN). A drain answered RETRY, NOT_OWNED, CANCELLED or
  DROPPED in S1 writes nothing. A write that S2 to S5 turn into DROPPED keeps
  its notices and its window.
- The abort request of a ``nonspec`` load is raised in C3 and carries the
  owner's epoch read in C1. A woken entry that meets the other thread's W line
  at its replay is answered the same way as a load from the core.
- Woken entries replay one a cycle, thread 0 first, and the fill
  acknowledgement waits until no entry of either thread waits for the slot.
  An entry whose replay C1 sends back waits for the slot again, so it keeps
  the acknowledgement back as well.
- A declined load fill is acknowledged with keep-sharer when a thread with an
  active transaction hit its signature at M0, as a declined prefetch fill is.
- TRESUME of a thread waits only for that thread's stores, as its
  ``st_idle_o`` bit does.
- In the message model the two store slots of the two-thread L1 drain in age
  order.

For the notices at an abort and the slot hold we decided the following:

- The check at retire reads the way's state before the pending pulse, not the
  effective state, because the specification orders a retire in the pulse
  cycle before the abort's notices. Between the decision and the pulse the
  line already reads as invalid, and the effective state would flag such a
  retire.
- A SnpInvalid in the model notices the executed loads of its line even when
  the line is absent, where the design notices only a present line. This does
  not hide a loss without a notice, because the core of the model may retire
  in any cycle, so a run in which the retire comes before the snoop always
  exists.
- A send-back is a free choice of the environment on a woken replay that hits
  in C1 and is not answered with ``RPL_TXN``. Its causes (banks, tag repair,
  store overlap) are not modelled, and a replay can be sent back any number
  of times.
- ``TRACKPLAIN`` and ``SENDBACK`` are off in every cut except the ones named,
  so that the other cuts keep their states and their times.

Counterexamples and fixes
-------------------------

Each counterexample below was found by the models and is fixed in them. The
fix is written as the rule the specification must state.

Old writeback data taken from a sharer
   L1 A holds X in M after a commit, and its WriteClean of the data from
   before the transaction is still unacknowledged. A peer reads X: A answers
   SnpShared with the current data from the cache and keeps S. A then evicts X
   as a clean R victim, silently. An L2 eviction sends SnpInvalid, X is absent,
   and A answers with the old data of its buffer entry, which the L2 took.

   Rule: the L2 takes the data of a snoop response only from the line's owner,
   as it does for writes. Data from an L1 listed as sharer is dropped.

Victim notice overtaken by the line's own Upgrade
   A holds X in S and has an Upgrade in flight. X is evicted as a clean, non-R
   victim, so a notice is owed. An L2 eviction snoops A, which answers
   invalid. The L2 then takes the Upgrade, finds A not listed and grants E
   with data. A installs X in E, and the notice, sent earlier on SRSP, reaches
   the L2 after the grant and removes A. A holds X in E and is not listed.

   Rule: a victim whose line has an Upgrade in flight is evicted without a
   notice, and the L1 stays listed. The grant settles the listing: a dataless
   grant that finds no S copy is acknowledged with keep-sharer and reissued as
   ReadUnique, and a grant with data is installed.

Clean line with its WriteClean outstanding
   A transactional store to X in M sends its WriteClean and turns X to E, and
   the store writes later. If a snoop comes in between, or the transaction
   aborts first, X sits in E with W clear while the L2 still holds the old
   data. A SnpShared is answered without data, or X is chosen as a clean,
   non-R victim and its notice removes the L1. In both cases the L2 then drops
   the WriteClean, because the L1 is no longer the owner, and the dirty data is
   lost.

   Rule: clean-before-write and the first speculative write to the line are one
   S pipe operation. S1 reserves a writeback entry, S2 reads the old row, S5 writes the
   store and sets W (the line keeps M under W), and S6 sends the WriteClean.
   An abort seen up to S5 drops both, so a line never sits with W clear while
   its WriteClean is outstanding.

Promoted prefetch declined at install
   A prefetch of X is granted and its data starts to arrive. A demand load then
   misses on X and merges into the MSHR, which promotes it, but the fill buffer
   slot keeps the prefetch kind. At M1 every way is R or W, so the fill is
   declined, and the load waits for a fill that never comes.

   Rule: promotion applies to the MSHR and, once data has started to arrive,
   to its fill buffer slot. M1 decides with the promoted kind, so a promoted
   fill may take an R way or, after a capacity abort, a W way.

Retire between a snoop's ordering point and its state write
   A transactional load of X has executed and is not retired. A SnpInvalid to
   X passes S1 and finds R clear, so there is no conflict. The load retires in
   the cycle of S3 and sets R, and then S3 invalidates X. The entry was freed
   by the retire, so it gets no notice, and the peer's write is serialized
   after a retired read of the running transaction.

   Rule: an invalidating snoop gives its notices at S1, to executed entries and
   to loads in C1 to C3 for its line. A load that hits the line while that
   snoop is in S2 or S3 is noticed at once. A retire of a noticed entry aborts.

Store merged into a dead entry
   A plain store to Y waits for ownership at the head of the buffer, and a
   transactional store to X is the youngest entry behind it. The transaction
   aborts, so the X entry is dead, but it is not freed while it is not the
   head. A new transaction begins and stores to X. The store merges into the
   dead entry, because that entry is the youngest, has the same line and flag,
   and is neither in flight nor offered. When the dead entry is freed, the
   new store goes with it, and the transaction can commit without it.

   Rule: a store merges only into a live entry. A store meeting a dead
   youngest entry takes a new entry.

Failed drain turned into DROPPED
   A transactional drain of X answers RETRY in S1 (clean-before-write without
   a writeback entry), so the plain drain taken behind it is cancelled. An abort comes
   while the failed drain is in S2 to S5. If its result is changed to
   DROPPED, its answer frees the dead head without a rewind, the cancelled
   entry stays marked in flight, ``halt_q`` still carries ``epoch_q``, and the
   buffer makes no further offer. The model stops when the cancelled drain
   answers with the current epoch.

   Rule: a failed drain keeps its result whatever comes after S1, and its
   answer rewinds as D6 says. The rules read "later stages change the result
   only to DROPPED", which also allows the failing reading.

Load of a row that the other thread's transactional drain writes
   Thread 1 holds X in E and stores to it transactionally. Its drain passes S1
   in cycle n, where X has no R of thread 0, and writes the row and sets W in
   S5, in cycle n+4. A plain load of X by thread 0 reaches C1 in cycle n+3. It
   hits, and the window gives it a notice. In cycle n+4 it is in C2 and reads
   the new row, and in cycle n+5 it returns HIT with thread 1's speculative
   data, marked noticed. A load in C1 in cycle n+4 does the same, because the
   state it reads there is from before the write.

   The core replays the noticed load before it retires, so the value never
   becomes architectural, but speculative data of one thread leaves the cache
   on the other thread's load port. The plan allows this, because it lets
   every load in the window get a notice instead of a replay. The first
   version of the check allowed a noticed load to return such data. Made
   strict, it failed in ``tn_pipe_smt`` at 85,455 states with the trace above.

   Rule: a load of thread A whose C1 falls from the S1 of thread B's
   transactional drain of the line to the cycle after its write is answered
   REPLAY with ``RPL_TXN`` and raises no abort. Loads of a line that B's plain
   drain writes keep the notice, because that data is current.

Clear acknowledgement overtaking an old answer
   A thread's line is marked at the L2, and the L1 asks for the line again
   while the thread's clear is on its way. The L2 answers the request with
   the thread's mark, then takes the clear, and every snoop that it sent
   before has been answered, so it acknowledges. RDAT and RSP are separate
   channels, so the acknowledgement can arrive first and move the thread to
   IDLE. The answer then carries a mark of a thread in IDLE, which the L1
   logs as bad input although the L2 broke no rule. The copy of the model
   without the second half of the rule below fails this way.

   Rule: the L2 acknowledges a ReadSetClear only once every snoop that it
   sent to this L1 before taking the clear has been answered, and every read
   answer that it sent to this L1 before has had its fill acknowledgement.

The message model with suspend and resume found no counterexample, in the
one-line run or in the two-line run to its depth. With TSUSPEND taken out of a
copy, the one-line run reached exactly the 1,995,535 states of the model
before suspend and resume were added (run by hand with three threads), so the
released behaviour is unchanged. Two cases were found by
reasoning about what the model leaves out, and each needs a rule in the
specification:

Suspended load and an older transactional store not yet taken
   A transactional store to X retires and stays in the core's store queue. The
   core executes TSUSPEND and a suspended load of X. If the core forwards the
   store to the load from its own queue, the load returns speculative data. If
   it sends the load to the cache first, X has no W and no live entry, so the
   load returns the value from before that store and misses its own older
   store. The cache can check a suspended load only against stores it has
   taken.

   Rule: the core never forwards a transactional store to a suspended load. It
   issues a suspended load that overlaps an older transactional store only
   after that store has been taken on the store port, and the load then
   replays with ``RPL_TXN``. A store that the cache takes while a suspended
   load waits after MISS is then younger than the load, and a core that sends
   stores after they retire cannot send it before the load has its value. So
   the replay of a waiting suspended load never meets the transaction's
   data.

Suspended store ahead of the transaction's earlier stores
   A transactional store to X and then, after TSUSPEND, a suspended store to Y
   are both written. Y is visible to a peer at once, and X only at the commit,
   so a peer can read the new Y and the old X. Stores reads "stores are made
   visible in order (TSO)" without an exception.

   Rule: a suspended store becomes visible when it is written, ahead of the
   transaction's earlier stores, which become visible at the commit. Plain and
   suspended stores keep TSO among themselves, and the transactional stores
   are ordered as one at the commit. The model checks neither order, as it
   has one store slot.

Checks against the review fixes
-------------------------------

To see that the models can fail, we removed one fix of the plan at a time from
a copy of a model during development and ran it by hand. Each copy failed:

.. list-table::
   :header-rows: 1

   * - Fix removed
     - Model
     - Failure
   * - new requests wait for the victim notice acknowledgement
     - message, two lines
     - the L2 lists every holder
   * - SnpShared that hits the signature is answered shared
     - message, one line
     - write serialized in a live read set
   * - declined prefetch that hits the signature keeps the sharer
     - message, one line
     - write serialized in a live read set
   * - M2 releases the set when no buffer entry is free
     - pipe
     - no stage can advance
   * - readers see the effective state between decision and pulse
     - pipe
     - the L2 copy is current when not owned
   * - a dataless grant that finds no S copy keeps the sharer
     - pipe (two MSHRs)
     - peer write serialized after a retired read

The drain rules were checked the same way, each removed from a copy of the
``tn_pipe_drain`` configuration and run with three threads. These copies, and
those in the two tables after this one, are deliberate test bugs and not part
of the product:

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Failure
   * - S1 cancels the drains of a halted epoch (no halt)
     - a younger store is written before an older one
   * - the failed answer moves ``send_q`` back to the head (no rewind)
     - no stage can advance
   * - the buffer makes no offer while the halt carries ``epoch_q`` (no hold)
     - an offer is taken in the cycle of a rewind
   * - answers of the other epoch are ignored
     - an answer of the current epoch does not name the head
   * - merge only into an entry neither in flight nor offered
     - a store merged into an entry in flight is lost
   * - merge only into a live entry
     - a store left the buffer without being written
   * - transactional drains are dropped in S1 to S5 after an abort
     - no transactional state outside a transaction
   * - a plain drain on a W line with ``txn_behind`` aborts (DD-1)
     - a TEND and a plain store on the write set wait for each other
   * - a failed drain keeps its result after an abort
     - a cancelled drain answers with the current epoch
   * - same-set wait for drains in S1 to S5
     - speculative write over a dirty line

Every copy of the final model failed within 20 seconds. On an earlier
version, before the epoch was stored relative to ``epoch_q``, the copies
failed the same way, except that the one without the same-set wait stopped at
the check that a drain writes only a line it owns. The reservation in M2
(DD-3) was not tried on this cut, because no install reaches M2 while a drain
holds the modelled set. It is tried on ``tn_pipe_token`` below. These runs
are not part of ``make model``.

The rules added for several clean-before-writes and for suspended drains were
checked the same way, on copies of the ``tn_pipe_susp`` configuration:

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Failure
   * - S1 reserves an entry only while more are free than are reserved
       (reserve while any is free)
     - writeback entry taken with none free, at 718,455 states
   * - a suspended drain on a W line aborts (it waits as a plain drain does)
     - a suspended store waits on the write set, at 106,645 states
   * - a plain drain on a W line aborts while the core is suspended (DW-2)
     - a plain store ahead of TRESUME waits on the write set, at 143,738
       states

The DW-2 copy was run with the verifier's default of eight threads and failed
in under one second. Its trace is the case of the review with the line of
another set: a transactional store sets W, a plain store to the line follows,
the core suspends, and the plain drain is answered RETRY twice while the
TRESUME waits for it. No suspended store is needed for the hang.

Letting M2 ignore the reservations, on a copy of ``tn_pipe_clean``, ran to
the end without an error (9,811,456 states, as the model itself), for the
reason given above. The two token rules were then checked on copies of
``tn_pipe_token``, each with eight threads:

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Failure
   * - a clean-before-write in S1 answers RETRY while M2 takes the token
       (DW-1, S1 reserves as well)
     - writeback entry taken with none free, at 629,016 states
   * - M2 takes the token only while no drain holds a reservation (DD-3)
     - writeback entry taken with none free, at 143,469 states

Both failed within three seconds.

The suspend rules were checked the same way, each removed from a copy of the
one-line message model and run with two threads. These copies are deliberate
test bugs and not part of the product:

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Failure
     - States
   * - a suspended load replays on a W line
     - suspended load hit returned transactional data
     - 2,753
   * - a suspended store aborts before it writes a W line
     - the L2 copy is current when no L1 owns the line
     - 54,235
   * - R stays on a suspended store to an R line
     - a present line that hits the signature is in the read set
     - 30,025
   * - a suspended load never sets R
     - a read-set line was read by a retired load or hits the signature
     - 134

Each copy failed within one second. Two rules were not tried, because the
model cannot catch their removal. Without the ``nonspec`` abort, a core that
never issues the load again is a legal run, and the one-thread runs have no
liveness check.
Without the replay on a live transactional store in the slot, the suspended
load waits for that store, as a plain load does, because the model does not
forward.

The snoop hold was checked the same way. A copy of the ``tn_pipe`` cut in which
S0 takes a snoop whatever the hold, a deliberate test bug, failed in 58 seconds
at 138,301 states: an install waits at M0 beyond its bound. In its trace a
store drain and then a peer read and a peer write of the other line take the
set one after the other while the install waits.

The repair's mark and hold are checked by ``make model`` itself. Its target
``fail-tn_pipe_repair_nomark`` builds a copy of ``tn_pipe_repair`` in which the
repair never marks or holds its set, a deliberate test bug, and passes only
when the verifier stops with "a repair waits at the head beyond its bound". A
time-out or any other error fails it. Its figures are under Sizes and
results. In its trace a store drain, the snoop of a peer write and then an
install take the set one after the other while the repair waits.

Two more copies of ``tn_pipe_abort``, deliberate test bugs as well, are run
by ``make model`` in the same way:

.. list-table::
   :header-rows: 1

   * - Target
     - Rule removed
     - Error that must stop it
   * - ``fail-tn_pipe_abort_nonotice``
     - the abort pulse notices the loads of the W lines it invalidates
     - retire to a lost line without notice
   * - ``fail-tn_pipe_abort_nohold``
     - a woken replay that C1 sends back keeps its hold on the slot (the copy
       lets the acknowledgement go as for any other C1 outcome)
     - fill acknowledged while a woken load waits for it

Both stop within a second (see Sizes and results). In the first, the shortest
trace is a transactional load of a line that the transaction then writes,
TABORT, and the retire of that load, which the core of the model may still
retire after the abort. A copy of it run by hand in which the core issues only
plain loads, outside transactions, stopped at 7,743 states with the trace of
the specification: a plain load hits a line in E, TBEGIN, a transactional
store makes the line W, TABORT, and the plain load retires. In the second, a
load misses, its fill is installed, the woken replay is sent back in C1, and
the acknowledgement leaves while the entry waits. The check at the
acknowledgement states the rule directly. A copy of ``tn_pipe_smt_snoop`` run
by hand, with the hold removed and that check taken out as well, stopped at
6,785 states with "no stage can advance", because the entry then waits for a
slot that has gone. No value check is reached in that copy, since the model
has no path on which such an entry reads the line later.

A fourth copy, of ``tn_pipe_fill2`` and again a deliberate test bug, is run by
``make model`` in the same way. ``fail-tn_pipe_fill2_noowed`` lets M2 evict a
victim whose fill acknowledgement is owed, and take the token for it, and
passes only when the verifier stops with "victim notice sent before the
fill acknowledgement of its line". Run by hand with one verifier thread, it
stopped at 444,114 states with the shortest trace. A store to X fills the way
and writes it, a load of Y misses, and Y's fill evicts X with a WriteBack.
Y's woken replay is sent back in C1 again and again, while a second store to
X takes a ReadUnique into the other slot. X's install then evicts Y and puts
Y's notice into its own acknowledgement, which leaves before Y's. The rule for
a woken replay that finds its slot again has no such copy. Without it the
entry is answered and the core issues the load again, which misses until the
slot is freed, and that loop is a legal run of a model without a liveness
property.

The two-thread rules were checked the same way, each removed from a copy of
``tn_msg_smt`` or ``tn_pipe_smt`` of the final models, the rule for the other
thread's W line in S1 from a copy of ``tn_pipe_smt_drain``, and run with eight
threads. These copies are deliberate
test bugs and not part of the product:

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Model
     - Result
     - States
   * - a drain on the other thread's W line aborts its owner and answers
       RETRY (it writes as on its own line)
     - message
     - a transaction's writes stay in its own W lines
     - 7,392
   * - a drain aborts the other thread on its read set
     - message
     - write serialized while the line is in a live read set
     - 2,676
   * - a drain gives a notice to the other thread's executed load
     - message
     - transactional load retires a value that is not current
     - 1,825
   * - a load of the other thread's W line replays
     - message
     - load returned another thread's transactional data
     - 3,233
   * - the two store slots drain in age order (each waits while the other
       slot is full)
     - message
     - liveness property violated, after the full 1,303,580 states
     - 1,303,580
   * - S1 gives notices to the other thread's executed entry and C1 to C3
       loads
     - pipe
     - other thread's write serialized after a retired read
     - 45,026
   * - a load in C1 in the window of the other thread's drain is noticed
     - pipe
     - plain load returned an old value
     - 10,184
   * - a load in the window of the other thread's transactional drain
       replays (the rule of the counterexample above)
     - pipe
     - a load returned the other thread's transactional data
     - 101,081
   * - C1 replays a load on the other thread's W line
     - pipe
     - a load read the other thread's transactional data
     - 39,876
   * - S1 aborts the other thread on its read set
     - pipe
     - other thread's write serialized after a retired read
     - 252,148
   * - S1 aborts the owner of the other thread's W line and answers RETRY
     - pipe
     - a drain writes the other thread's W line
     - 241,815
   * - an abort request of an older epoch is dropped
     - pipe
     - a load's abort request reaches a transaction without its W line
     - 300,426
   * - the window includes the cycle after the write
     - pipe
     - no error
     - 3,858,960
   * - a retire is applied before the other thread's drain check in S1
     - pipe
     - no error
     - 3,902,080

Each copy that failed did so within two seconds, except the one with the
store slots out of order, whose liveness failure is found only after the
search, in 89 seconds. The stuttering check did not see that hang, because
the core can always act. Two copies ran to the end without an error. In the
model's timing a load that reaches C1 in the cycle after the write (S6)
reads the state with W already set and is replayed as a load on the other
thread's W line, and a plain drain's data is current by then, so that cycle
of the window is not needed. A retire that comes after the drain check of
its cycle finds its entry noticed by that check and aborts, as it does when
it comes first, and the copy reached exactly the states of the model. Both
rules are kept as the plan states them, and neither is needed for safety in
the model.

The fixes of SM-2 and SM-4, and the check of each thread by a snoop, were
checked the same way, each removed from a copy of the cut named and run with
eight threads. These copies are deliberate test bugs and not part of the
product:

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Cut
     - Result
     - States
   * - a store merges into its own thread's youngest entry past the other
       thread's younger entries (SM-2). The copy merges only into the
       youngest entry of either thread, when that entry is the store's own
     - ``tn_pipe_smt_merge``
     - a store passes over an open entry of its own thread
     - 496
   * - a load fill that comes to the other thread's W way is declined unless
       a ``nonspec`` load waits (SM-4). The copy takes the way
     - ``tn_pipe_smt_fill``
     - a fill without a store or a ``nonspec`` load aborts the other thread
     - 85,723
   * - a snoop aborts every thread that it hits. The copy aborts only the
       first
     - ``tn_msg_smt``
     - write serialized while the line is in a live read set
     - 135,770
   * - the same, in S1
     - ``tn_pipe_smt_snoop``
     - peer write serialized after a retired read of the transaction
     - 424,200

Each copy failed within 30 seconds, on a host with a load average of 30 to
60. In the SM-2 copy, thread 0 stores X, which waits for ownership in entry
0, thread 1 begins a transaction and stores X into entry 1, and thread 0
stores X again. Entry 0 could take the store, but entry 1 is the youngest,
so the copy gives the store a new entry. With a stream of such stores the
buffer fills with entries of one store each, which is the bandwidth loss of
SM-2. In the SM-4 copy, a plain load of Y by thread 0 fills the one
way in E, and thread 1 begins a transaction and writes Y, so the way holds Y
in W of thread 1. A plain load of X by thread 0 then misses, its fill comes
to that way, and the copy evicts Y and aborts thread 1 for capacity. In the
snoop copies both threads load X in transactions and retire, a peer writes
X, and the SnpInvalid aborts only one of them, so the write is serialized
while X is in the other thread's read set.

Read-set extension
~~~~~~~~~~~~~~~~~~

The rules of the read-set extension were checked the same way. Each copy
removes one rule from ``tn_msg.m`` by sed and was run on the cut named, with
two verifier threads and the verifier compiled with ``-O0`` or ``-O2`` to
shorten the build. These copies are deliberate test bugs and not part of
the product:

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Run
     - Result
     - States
   * - a marked notice is applied and acknowledged only once every snoop of
       its line sent before to this L1 is answered. The copy applies it at
       once
     - ``tn_msg_rsx``
     - write serialized while the line is in a live read set
     - 23,670
   * - the same for a marked WriteBack. The copy lets the L2 take a marked
       WriteBack while such a snoop is unanswered
     - ``tn_msg_rsx_store``
     - write serialized while the line is in a live read set
     - 76,170
   * - a clear is acknowledged only once every snoop sent before to this L1
       is answered
     - ``tn_msg_rsx``
     - a snoop carries a mark of a thread in IDLE
     - 41,717
   * - the same for every read answer sent before, up to its fill
       acknowledgement
     - ``tn_msg_rsx``
     - an answer carries a mark of a thread in IDLE
     - 39,787
   * - a WriteBack that the L2 drops still sets its marks
     - ``tn_msg_rsx_store``
     - write serialized while the line is in a live read set
     - 171,188
   * - marks keep the L1 listed for SnpInvalid
     - ``tn_msg_rsx``
     - write serialized while the line is in a live read set
     - 12,673
   * - a marked line is granted to a peer's ReadShared only in S
     - ``tn_msg_rsx``
     - write serialized while the line is in a live read set
     - 34,318
   * - a SnpShared that meets a live marked entry is answered shared (RX-1)
     - ``tn_msg_rsx``
     - write serialized while the line is in a live read set
     - 34,203
   * - a victim is marked only when every thread with R on it is in TRACK
       (RX-2). The copy marks it for the threads in TRACK and puts it into
       the signature of the others
     - ``tn_msg_rsx``
     - write serialized while the line is in a live read set
     - 80,059
   * - the clear acknowledgement moves only the threads that the clear
       carried (RX-3). The copy moves every thread in CLEAR
     - ``tn_msg_rsx``
     - a thread in IDLE has no mark at the L2 or in an entry
     - 43,679
   * - the MSHR bit of a thread is cleared by its pulse (RX-4)
     - ``tn_msg_rsx``
     - a read-set line was read by a retired load or hits the signature
     - 41,101
   * - the MSHR bit is set only in TRACK (RX-4). The copy sets it in IDLE too
     - ``tn_msg_rsx``
     - no error in the search; stopped in the liveness phase
     - 878,281
   * - a clear is sent only once every marked entry of its threads is
       acknowledged
     - ``tn_msg_rsx``
     - a thread in IDLE has no mark at the L2 or in an entry
     - 5,093
   * - the pulse clears the thread's live marks in the notice and WriteBack
       entries
     - ``tn_msg_rsx``
     - no error
     - 793,461

In the traces, T0 and T1 are the threads of the two-thread L1, X is the
modelled line, the peer is the one-thread L1, and every TBEGIN is taken with
CTRL.RS_EXT set unless it says otherwise. Each trace starts from empty
caches.

Notice applied before an unanswered snoop
   T1 begins, loads X (filled in E) and retires. X is evicted clean, and
   its notice with marks {T1} is sent. The peer stores to X, and the L2 sends
   SnpInvalid(X) without marks. The copy applies the notice and acknowledges
   it. The L1 frees the notice entry and then takes the snoop, which finds no
   line, entry or mark and aborts nobody. The peer is granted X and writes it
   while T1 is active.

WriteBack taken before an unanswered snoop
   T0 stores to X (M). T1 begins, loads X (a hit) and retires. X is evicted
   dirty: a WriteBack with keep-sharer and marks {T1}. The peer stores to X,
   and the L2 sends SnpInvalid(X) without marks to the owner. The copy takes
   the WriteBack and acknowledges it, the L1 frees the entry, and the snoop
   finds nothing and aborts nobody. The peer writes X while T1 is active.

Clear acknowledged before an old snoop
   T0 begins, loads X and retires. X is evicted clean with marks {T0}, and
   T0 commits (CLEAR_WAIT). The L2 applies the notice and acknowledges it,
   and T0 sends its clear (CLEAR_SENT). The peer stores to X, and the L2
   sends SnpInvalid(X) with marks {T0}. The copy takes the clear and
   acknowledges it at once, and the L1 takes the acknowledgement first (T0
   IDLE). The snoop then carries the mark of a thread in IDLE. Had T0 begun a
   tracked transaction, the snoop would have aborted it though it never read
   X.

Clear acknowledged before an old answer
   T1 begins, loads X and retires. X is evicted clean with marks {T1}, and
   the L2 applies the notice and acknowledges it. T1 loads X again, so an
   MSHR is allocated with T1's bit, and then aborts (CLEAR_WAIT, bit
   cleared). T1 sends its clear. The L2 answers the ReadShared with marks
   {T1}, then takes the clear and, in the copy, acknowledges it at once. RDAT
   and RSP are separate channels, so the L1 takes the acknowledgement first
   (T1 IDLE), and the answer then carries the mark of a thread in IDLE. A
   correct L2 would be logged as bad input.

Dropped WriteBack without its marks
   T1 stores to X (M). T0 begins, loads X and retires. X is evicted dirty: a
   WriteBack with keep-sharer and marks {T0}. The peer reads X, and the L2
   sends SnpShared(X) to the owner. The L1 answers shared with the data of
   the WriteBack entry (its live mark), and the L2 lists it as a sharer and
   grants the peer S. The peer's store sends an Upgrade. The L2 now takes the
   WriteBack from an L1 that is no longer the owner, drops it and, in the
   copy, sets no marks. The L1 frees the entry. The Upgrade's SnpInvalid(X)
   carries no mark and finds nothing, and the peer writes X while T0 is
   active.

Marks that do not keep the L1 listed
   T0 begins, loads X (E) and retires. X is evicted clean with marks {T0},
   and the L2 applies the notice (presence removed). The peer stores to X,
   and the copy sends no snoop to the L1, so the peer writes X while T0 is
   active.

Marked line granted E
   As above, but the peer reads X. No L1 owns X, so no snoop is sent, and
   the copy grants the peer E. The peer's later store writes X silently
   while T0 is active.

SnpShared answered invalid before the notice is applied (RX-1)
   T0 begins, loads X (filled in E, so this L1 is the owner) and retires. X
   is evicted clean and a notice with marks {T0} is owed, but has not left.
   The peer reads X, and the L2 sends SnpShared(X) without marks to the
   owner. The copy answers invalid, as for an absent line without a
   signature hit, so the L2 removes the L1 and grants the peer E. The peer
   writes X silently while T0 is active, and the notice that arrives later
   cannot undo the grant.

Line read by a tracking and an untracked thread (RX-2)
   T0 begins, and T1 begins with CTRL.RS_EXT clear (IDLE). Both load X, one
   fill serves both, and both retire. The copy evicts X with a notice that
   carries marks {T0} and puts X into T1's signature. T0 commits, the L2
   applies the notice and acknowledges it, and T0's clear removes the only
   mark, so the L2 no longer snoops the L1 for X. The peer stores to X
   without a snoop while X is in T1's signature.

Acknowledgement that moves a thread it did not carry (RX-3)
   T0 and T1 begin, both load X and retire. X is evicted clean with marks
   {T0, T1}. T0 commits, the L2 applies the notice and acknowledges it, and
   T0's clear leaves carrying T0 alone, because T1 is still in TRACK. T1
   commits (CLEAR_WAIT). The L2 removes T0's marks and acknowledges, and the
   copy moves T1 to IDLE as well, with its mark still at the L2.

MSHR bit kept across the pulse (RX-4)
   T0 begins, loads X and retires. X is evicted clean with marks {T0}, and
   the L2 applies the notice and acknowledges it. T1, in a transaction begun
   with CTRL.RS_EXT clear, loads X, and the MSHR is allocated with T0's bit
   (T0 is in TRACK). T0 commits (CLEAR_WAIT) and begins again with
   CTRL.RS_EXT clear. The L2 answers the ReadShared with marks {T0} before
   T0's clear, and the install sets R of T0 in a transaction that never read
   X.

Clear sent ahead of its notice
   T0 begins, loads X and retires. X is evicted clean with marks {T0}, and
   the notice is owed. T0 commits (CLEAR_WAIT), and the copy sends the clear
   at once. The L2 finds no mark to remove and acknowledges, and T0 goes to
   IDLE while its notice, which will set marks {T0}, has not yet left.

Each copy that failed did so within 35 seconds. Three did not fail:

- Setting the MSHR bit in IDLE as well as in TRACK, the failing case of RX-4,
  cannot fail against an L2 that follows its rules. No mark of a thread in
  IDLE exists at the L2, which the model checks, and the line stays absent
  while the request is in flight, so no answer can carry such a mark. The
  fix guards against a faulty L2, which the model does not generate, so it
  needs the bad-input tests of the L2 model. The copy's search ended at
  878,281 states without an error and was stopped in the liveness phase,
  which the ``-O0`` verifier ran too slowly. Enlarged once, with loads
  outside a transaction in the two-thread L1 and without the liveness
  property, it reached 1,458,016 states in 135 seconds without an error.
- Without the pulse's clear of a thread's live marks in the notice and
  WriteBack entries the copy reached exactly the states of the model. The
  snoop check also needs the thread in TRACK, and a thread whose transaction
  allocated a marked entry stays in CLEAR until that entry is acknowledged,
  so a live entry never names a thread that tracks a later transaction. The
  model keeps the clear, but does not need it.
- RX-5 only chooses the error code of an RSP_CLEAR_ACK with no clear in
  flight. The model treats that message as an error and its L2 never sends
  it, so a message model cannot check the code.

The L2 of the model takes a write only on an idle line, as released, so it
cannot take a marked WriteBack while a snoop of the line to the same L1 is
unanswered. Its copy had to let the L2 take the write on a busy line.

Cases for the testbench
-----------------------

Each case is a directed test. The expected outcome follows from the rules
above.

Snoop data from a sharer's old buffer entry
   Stimulus: make X dirty (M), start a transaction, store to X (WriteClean
   sent), commit, and hold the write acknowledgement in the L2 model. Let a
   peer read X (SnpShared), then evict X from the L1 as an R victim of a full
   set, then evict X from the L2 (SnpInvalid, eviction reason), then release
   the write acknowledgement.

   Expected: the SnpShared response carries the committed data and the L2
   keeps it. The SnpInvalid response may carry the old data, and the L2 drops
   it. The WriteClean is dropped and acknowledged. A peer load of X returns the
   committed data.

Victim notice racing an Upgrade
   Stimulus: hold X in S and store to it, so an Upgrade leaves. Before the L2
   answers, fill another line of the set so that X is the clean, non-R victim.
   Have the L2 evict X (SnpInvalid) before it takes the Upgrade.

   Expected: the fill acknowledgement carries no notice for X. The Upgrade is
   answered with data and granted E, the store completes, and the L2 lists the
   L1 as owner of X. A peer read of X then snoops the L1 and gets the stored
   data.

Clean-before-write with a snoop or abort in the gap
   Stimulus: hold X in M with W clear, issue a transactional store to X, and
   in the cycles around its drain in the S pipe send SnpShared to X in one run
   and TABORT in another, with the WriteClean acknowledgement held back.

   Expected: either the store has written (X is E with W, the snoop aborts the
   transaction and is answered from the buffer with the pre-transaction data)
   or the drain is cancelled (X stays M and dirty, and the snoop is answered
   with its data). In no run does the L2 end with old data for X, and no
   notice is sent for X while its WriteClean is outstanding.

Promoted prefetch into a set full of transactional lines
   Stimulus: fill every way of a set with R or W lines in a transaction. Issue
   a prefetch to X in that set, let its first beat arrive, then issue a demand
   load of X.

   Expected: the load returns X's data. The fill takes an R way (its address
   goes into the signature) and is acknowledged as installed. If only W ways
   are left, the transaction aborts with cause capacity first.

Retire in the cycle of an invalidating snoop's state write
   Stimulus: execute a transactional load of X (R clear, not yet retired).
   Send SnpInvalid to X and sweep the retire of that load over every cycle from
   the snoop's S1 to two cycles after its S3.

   Expected: in every run the transaction aborts with cause conflict and the
   snoop is answered invalid. A retire up to the cycle of S1 sets R before the
   check. A later retire finds its entry noticed. The transaction never
   commits.

Store to a dead entry's line in a new transaction
   Stimulus: hold Y in I and X in M. Start a transaction, store to Y plainly
   and then transactionally to X, and hold the ReadUnique grant for Y in the
   L2 model. Abort with TABORT, start a new transaction, store to X, release
   the grant, and end with TEND.

   Expected: the second transaction commits, and a peer read of X returns the
   value of its store. The first store to X is dropped and the store to Y is
   written.

Abort after a failed drain with a cancelled drain behind it
   Stimulus: make the writeback buffer full, then, in a transaction with X in
   M and W clear, store transactionally to X and plainly to a line of another
   set held in M, so the drain of X answers RETRY and the next one is
   cancelled. Sweep TABORT over the cycles from the failed drain's S1 to its
   S6.

   Expected: the plain store is written after the answer of the failed drain
   in every run, the buffer empties, and ``st_idle_o`` rises.

Suspended store into the write set
   Stimulus: in a transaction, store transactionally to X held in E, suspend,
   store to X with ``susp`` set, and resume.

   Expected: the suspended drain aborts the transaction with cause conflict,
   counted as raised by a suspended access, and is sent again. It probes,
   writes X over the data from before the transaction, and a peer read of X
   returns that data with the suspended store merged in. The transactional
   store is never visible.

Clean-before-writes up to the free entries
   Stimulus: hold eight lines of eight sets in M, hold back the write
   acknowledgements in the L2 model, and in a transaction store once to each
   line and then to a ninth line held in M.

   Expected: eight WriteCleans leave with the data from before the
   transaction, and none of the eight drains answers RETRY. The ninth drain
   answers RETRY until an acknowledgement frees an entry, and then writes
   with its own WriteClean.

Suspended store to a W line with its WriteClean outstanding
   Stimulus: hold X in M, start a transaction, store to X transactionally
   (WriteClean sent) and hold the write acknowledgement in the L2 model. Then
   TSUSPEND and a suspended store to other bytes of X. Release the
   acknowledgement once the abort is reported.

   Expected: the transaction aborts with cause conflict before the suspended
   store writes. The ReadUnique for X leaves only after the write
   acknowledgement, the grant carries the data from before the transaction,
   and the suspended store is written into it. A peer read of X returns that
   data with the suspended store's bytes and without the transactional
   store's.

Suspended store to a read-set line held in S
   Stimulus: let a peer hold X in S. Start a transaction, load X
   transactionally and retire the load, then TSUSPEND, a suspended store to X
   and TRESUME. Before TEND, let the peer store to X.

   Expected: the Upgrade is granted and the suspended store writes without an
   abort, with R still set. The peer's store then aborts the transaction with
   cause conflict, and the snoop response gives the peer the suspended
   store's data.

Suspended load on a live transactional store
   Stimulus: start a transaction, store to X (not held) transactionally and
   hold the ReadUnique grant in the L2 model. Then TSUSPEND and a suspended
   load of X without ``nonspec``, then the same load with ``nonspec``.

   Expected: both loads get ``REPLAY`` with ``RPL_TXN``. Only the second
   aborts the transaction, with cause conflict. Issued again, the load waits
   for the grant and returns the data from before the transaction.

Load in the write cycle of the other thread's transactional drain
   Stimulus: hold X in E. Thread 1 starts a transaction and stores to X.
   Thread 0 issues plain loads of X, one per run, swept so that C1 falls on
   every cycle from two cycles before the drain's S1 to two cycles after its
   S6.

   Expected: no load returns thread 1's stored data. A load with C1 before
   the S1 returns the old data with a notice when it is still in C1 to C3 at
   the S1. A load with C1 from the S1 to the S6 is answered REPLAY with
   ``RPL_TXN`` and thread 1 does not abort. Later loads are answered REPLAY
   with ``RPL_TXN`` on the W line. After thread 1 commits, a load of thread 0
   returns the stored data at once.

Retire of one thread around the other thread's drain check
   Stimulus: thread 0 starts a transaction and loads X transactionally (R
   clear, not retired). Thread 1 stores X plainly. Sweep the retire of thread
   0's load from the cycle before the drain's S1 to two cycles after its S5.

   Expected: in every run thread 0 aborts with cause conflict, counted as
   raised by the other thread, and the store is written. A retire up to the
   S1 sets R first and the drain check aborts. A later retire finds its entry
   noticed. Thread 0 never commits.

Drain on the other thread's W line
   Stimulus: thread 0 starts a transaction and stores to X held in E (W set).
   Thread 1 stores to X plainly, then transactionally in a second run.

   Expected: thread 0 aborts with cause conflict in the drain's S1, and the
   drain answers RETRY. Sent again, it finds X invalid, asks for ownership and
   writes over the data from before thread 0's transaction. A peer read of X
   returns thread 1's data without thread 0's.

Stale abort request of a nonspec load
   Stimulus: thread 0 writes X in a transaction (W set). Thread 1 issues a
   nonspec load of X so that its C1 falls in the cycle of thread 0's
   outermost TEND commit decision, and thread 0 sends the next TBEGIN as
   early as the port takes it. Sweep the TBEGIN over the cycles up to the
   load's C3.

   Expected: the load is answered REPLAY with ``RPL_TXN``. Its abort request
   is dropped and counted in every run, and no transaction of thread 0
   aborts. Issued again, the load returns the committed data.

Both threads in one cycle
   Stimulus: thread 0 holds X in its read set and thread 1 holds Y in its
   write set, and both send TEND in the same cycle. In a second run both
   threads load X transactionally and retire, and a peer writes X.

   Expected: in the first run both commits are answered in the same cycle and
   Y becomes M. In the second run the SnpInvalid aborts both threads with
   cause conflict in one cycle, before its response leaves. No pulse of one
   thread changes the other thread's R or W bits.

Read-set extension
~~~~~~~~~~~~~~~~~~

Each trace in the table of the extension's deliberate test bugs (Checks
against the review fixes) is a directed test, run with CTRL.RS_EXT set and
the L2 model following its rules. The stimulus is the trace up to the step
that the copy changes. The expected outcome with the rule in place is:

- Notice applied before an unanswered snoop: the L2 model holds the notice
  until the SnpInvalid is answered. The snoop meets the live notice entry,
  and T1 aborts with cause conflict before the response leaves.
- WriteBack taken before an unanswered snoop: the SnpInvalid meets the live
  WriteBack entry, T1 aborts with cause conflict, and the response carries
  the entry's data. The WriteBack is dropped afterwards and still
  acknowledged.
- Clear acknowledged before an old snoop: the acknowledgement waits for the
  snoop's response. The snoop finds T0 in CLEAR_SENT, its mark is old and
  counted, and nothing aborts or is logged.
- Clear acknowledged before an old answer: the acknowledgement waits for the
  fill acknowledgement. The answer's mark finds T1's MSHR bit clear and is
  counted as old, and no bad input is logged.
- Dropped WriteBack without its marks: the dropped WriteBack sets {T0}, the
  Upgrade's SnpInvalid carries it, and T0 aborts with cause conflict.
- Marks that do not keep the L1 listed, and marked line granted E: the peer
  gets S at most, and its write reaches the L1 as a SnpInvalid with {T0},
  which aborts T0 with cause conflict.
- SnpShared answered invalid before the notice is applied: the SnpShared is
  answered shared, the peer gets S, and its store's SnpInvalid aborts T0.
- Line read by a tracking and an untracked thread: the victim gets no
  notice, X goes into both signatures, the L1 stays listed, and the peer's
  store aborts T1 through its signature.
- Acknowledgement that moves a thread it did not carry: T1 stays in
  CLEAR_WAIT, sends its own clear after T0's acknowledgement, and reaches
  IDLE only at its own acknowledgement.
- MSHR bit kept across the pulse: the install after T0's commit sets no R of
  T0, the answer's mark is counted as old, and a later write of X by the
  peer does not abort T0's new transaction.
- Clear sent ahead of its notice: T0's clear leaves only after the notice's
  acknowledgement.
