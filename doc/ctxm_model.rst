Context manager models
======================

Before the RTL of mly_ctxm was written we checked its protocol with two small Murphi models in
``model/``. The message model follows one record through every place it can be (engine cell, cache
line, write-back in flight, table way) while packets, commands, fills, drains, evictions and memory
errors interleave freely. The cycle model follows the lookup pipeline clock by clock, with its tables
and only the stalls and bypasses that the design has. Both are run by ``make model`` with rumur, and
both finish without an error. The rules they forced on us are collected at the end of this document.
They are part of the specification of mly_ctxm, and the unit testbench has a directed test for each
counterexample.

Message model
-------------

``model/mly_ctx_msg.m`` has three flows in one bucket of two ways. Flows A and B start in the table
and flow C is new, so C can only get in by replacing one of them. All three share one cache set of one
line, so every drain into the cache evicts. There are two engines with one cell each, two
transaction-memory slots, one write-back in flight, and an output queue whose mark is one record.
Each engine's retires wait in a queue of two, and the engine waits while that queue is full. The
table answers in any order between requests but applies them in request order, as mly_ftab does.

Every message is checked against the state it arrives in. A fill for an entry that is not loading, a
retire for a context that is not live, a return from the out-of-order path to a context that is not
in order, or a write-back to a way that holds no such flow stops the run. The invariants are:

- a flow's record is held on chip at most once (engine cell, cache line or write-back in flight);
- a live flow's newest copy is the one on chip, or the table way when nothing is on chip;
- a table read is issued only for a flow with nothing on chip, and it returns the newest copy;
- a replacement never takes a flow that is on chip;
- every descriptor takes effect exactly once, in arrival order, and output records of a flow leave
  in arrival order;
- the reference count of every live entry equals the number of its descriptors in the engine queues,
  on the out-of-order path and in the retire queues, and the slots in use equal the parked
  descriptors;
- when the run has ended and nothing is in flight, every descriptor was applied or dropped.

Deadlock is checked by rumur. The finished state has a rule of its own, so only a state that stops
early counts as a deadlock.

The engine is modelled only as far as ownership needs it. It either finishes a descriptor at once or
hands it to the out-of-order path, which returns it on the engine's ordered channel with a hand-back
when the path holds nothing more of the flow. The write-back in flight stands for the record that
waits in the context manager's hold register and then in mly_ftab's write queue, where lookups of
that flow find it.

.. list-table:: Message model limits
   :header-rows: 1

   * - parameter
     - value
   * - input descriptors per run
     - 4 (packets, and age commands for A and B)
   * - memory errors per run
     - 1 (read or write)
   * - age walk retries per run
     - 1
   * - flows that may use the out-of-order path
     - A only

The first complete run had host commands as a third kind of input and every flow on the
out-of-order path. It ended without an error after 13,270,355 states and 453 s, past the five-minute
limit. We took out host commands (9,021,411 states, 315 s), then limited the out-of-order path to A
(7,747,775 states, 346 s on a loaded machine), then age commands to A and B (5,181,657 states). None
of these runs found an error. That run still took 451 s on two threads, so we made the in-flight
entries (each with its own engine) and the places of the table's answers scalarsets. Any two entries,
and any two answers, are interchangeable in the model, so rumur keeps one state for each ordering of
them. It is the same model with the same rules and invariants, and it explored 2,748,589 states.
The retire queue of two per engine took that to the 2,741,121 states in the results below.

Left out: host commands other than age (they take the same path as packets), SYN and SYN-ACK
(they never reach mly_ctxm), reassembly records in segment memory, the flow generation count, errors
on deletes and inserts, and the per-direction state of a record. Timing is absent, so the model says
nothing about throughput.

Cycle model
-----------

``model/mly_ctx_pipe.m`` has three flows in one cache set of one line, three in-flight entries, three
slots, one write-back register, a table queue of four, an engine queue of ten and a retire queue of
two. One rule firing is one clock. In each cycle the environment chooses whether a descriptor
arrives, whether the table answers its oldest request, whether the engine finishes a descriptor and
whether that descriptor ends the flow (once a run), whether the retire port takes the head of the
retire queue, and which draining entry, if any, mly_reasm answers.

Inside the cycle the order is:

1. the drain answer and the table answer
2. stage 7 into the engine queue, and stage 4's table request of the cycle before into the table
   queue
3. the stage 4 decision
4. R1 into the engine queue when stage 7 left it free, then R0 reads the next descriptor of its
   job, and the next job is taken when this one has ended
5. stage 4's release job of the cycle before into the job queue
6. the retire taken in the cycle before, which takes effect after this cycle's grants, and the
   take of the next one
7. the drain in D1 and the engine's finish into the retire queue
8. the shift of the stages, with the tag read of stage 1, the signature search of stage 2 and
   admission into stage 0

Whatever depends on the releaser, the drain or stage 4 is taken from the registers as the cycle
starts, as in the RTL. Release jobs wait in one queue in the order they were made.

A descriptor reads the cache tags in stage 1 and the signature CAM in stage 2, and keeps what it
read. In stage 4 it acts on the entry state as it is then, with the match taken from the same-flow
interlock when an older descriptor of its flow was in stage 3 or 4 at its search. A decision takes
its reference at once, and its dispatch reaches the engine queue from stage 7, as in the RTL, where
it waits for the record to come out of the cache RAM. A table request or a release job of stage 4
waits one cycle in its register, and admission counts the request as queued.

R0 knows at the start of the cycle whether it reads its entry's last descriptor. If it does, the
job ends even when stage 4 parks a descriptor onto that entry in the same cycle, and that park
makes a continuation job. A park onto an entry that only R1 still holds makes a job of its own.

A retire that ends the flow sets the entry's end flag, and a later retire of the same live period
clears it again, because the drain reads the last record retired. The drain in D1 acts only while
stages 1 to 4 hold no lookup, because every lookup is of its set. An ended flow sends a delete, and when descriptors parked on it, the
lookup again in the next cycle, which leaves the entry loading. Each of these requests goes in only
while stage 4's request register is empty. A drain with parked descriptors and no end goes straight
back to the releaser, and any other drain fills the line. A fill also waits when a take or a fill
was decided in the cycle before, because the valid bit takes a take or a fill one cycle late, and
the model lets a fill read that late valid bit. A drain that has waited two cycles in D1 holds
back admission. Admission keeps one place of the table queue for a drain's request, which may go
in while the new descriptor is still in stage 0. A write-back takes a place in that queue too.

The checks are one entry per flow, one copy of a record, no fill over a cached record, no table
read for a flow held on chip, dispatch in arrival order, slot and reference counts, exactly one
release job for an entry that is releasing with descriptors parked, no more than one request into
the table queue per cycle from stage 4 and the drain, and no deadlock.

A run has four descriptors. The retire queue and its register, the registers in front of the
queues, the flow end with its delete and lookup again, and the late valid bit made the state space
larger. The same model with five descriptors, compiled and run as ``make model`` does, ended
without an error after 3,759,364 states, but it took 476 s, most of it in the liveness proof, at a
load of about 9, so we cut it to four.

Left out: the engines and the out-of-order path (a finish is one cycle), commands, memory errors,
replacement and victim jobs, the releaser's three round-robin job queues, and the key confirm of a
signature match (flows have distinct signatures). The model has one cache set of one line, so it
cannot show what the per-way record RAMs change. A take and an evicting fill of different sets
reading in the same cycle, a fill that moves its victim off a way being taken, and a drain that
holds back only the descriptors of its own set all need several sets and ways. In the model a
waiting drain holds every descriptor. The unit build ``ctxm_sets`` with its run ``fill_share``
exercises the rest in the RTL.

Before the changes above, we ran the model twice with one of the then new stages taken out. With
the drain not waiting for stage 1, a lookup missed a flow whose record the drain had just put in
the cache ("miss on a flow held on chip"). With the interlock at the search taken only against
stage 4, a flow took two entries. The faults run on the present model are rows P8 to P13 below.

Results
-------

The figures below are from ``make model`` (rumur 2025.02.02, gcc -O2 -mcx16, eight threads) on a
build machine that was shared with other builds and ran at a load of about 13, so the times are
upper bounds. The make took 172 s in all, compiling included.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - time
     - result
   * - mly_ctx_msg
     - 2,741,121
     - 7,628,566
     - 85 s
     - no error
   * - mly_ctx_pipe
     - 509,974
     - 1,538,809
     - 63 s
     - no error

Counterexamples
---------------

Each row is a fault that a model or the unit testbench showed, with the change it led to and the test
that repeats it. The rows marked "removed" were found by taking the named mechanism out of a finished
model, to show that the model depends on it. Rows T1 to T6 were found by the testbench in the first
RTL and repeat the model's hazards at a level the model leaves out.

.. list-table::
   :header-rows: 1
   :widths: 6 40 30 24

   * - #
     - case
     - change
     - test
   * - M1
     - A packet of flow A goes to the out-of-order path, and a command of A behind it finishes in the
       engine at once. The command takes effect before the packet.
     - Rule 3.
     - mly_tcpt unit test (to be written)
   * - M2
     - The out-of-order path returns A's last segment with a hand-back, and the engine sends it another
       segment before taking the return. Checking only the path's input queue, the engine accepts the
       hand-back, and the next return finds the context in order.
     - Rule 4.
     - mly_tcpt unit test (to be written)
   * - M3
     - B is cached, C's two packets fill both slots behind its insert, and the bucket is full. Ending
       victim A through a normal lookup needs a slot to park A's delete. No rule can fire.
     - Rule 6. The victim's record comes back with the replace and is ended untracked.
     - ``+test=full_table``
   * - M4
     - C's insert finds the bucket full and A is chosen. A packet of A then misses and queues a read
       behind the replace.
     - None. Rule 7 allows it: A's packet reads after the replace and starts a new flow.
     - ``+test=full_bucket``
   * - P1
     - A parked descriptor is released and retires while a second one is still parked. The count
       reaches zero and the entry drains with a descriptor parked.
     - Rule 13.
     - ``+test=release_join``, ``+test=burst``
   * - P2 (removed)
     - Without the same-flow interlock, two back-to-back descriptors of a flow that is not in flight
       both allocate an entry.
     - Rule 11.
     - ``+test=interlock``, ``+test=burst``
   * - P3 (removed)
     - A fill goes straight to live while its parked list is released one per cycle. A new descriptor
       joins and is dispatched ahead of the parked ones.
     - Rule 12.
     - ``+test=random +seed=2``, ``+test=full_bucket``, ``+test=errors``
   * - P4 (removed)
     - A drain fills the line while a lookup of the same set holds an old tag read. The lookup misses a
       flow whose record is in the cache and reads the table.
     - Rule 14.
     - every test except ``+test=interlock``
   * - P5 (removed)
     - A lookup does not search the write-back register. A flow evicted a cycle ago misses and reads
       the table while its record waits to be written.
     - Rule 2.
     - ``+test=random +seed=1``
   * - T1
     - A full-bucket answer is filtered against an in-flight search made two cycles earlier. A flow
       that moved from the cache to an engine in between is replaced and ended from its old record.
     - Rule 8, allocations of the last two cycles are checked as well.
     - ``+test=full_bucket``, ``+test=errors``
   * - T2
     - Admission reserved slots for the full-bucket answer too. Every slot was parked behind the
       insert, so the answer that would release them was never admitted.
     - Rule 15.
     - ``+test=full_table``
   * - T3
     - The releaser took the next job in the cycle it issued a victim, and the victim left with the
       next job's record.
     - A victim job ends only when its dispatch has left.
     - ``+test=full_bucket``
   * - T4
     - The list became empty when the releaser read its last descriptor, one cycle before that
       descriptor entered the engine queue. A join decided in between was queued first.
     - Rule 12, the entry stays releasing until the last descriptor is queued.
     - ``+test=full_bucket``, ``+test=random +seed=2``, ``+test=errors``
   * - T5
     - A write-back fails, and a replace already queued behind it takes the bad way. The flow is ended
       twice, once from the stale table copy.
     - Rule 10.
     - ``+test=errors``
   * - T6
     - A flow is deleted at the end of its live period, and a replace of its way decided earlier
       returns the empty way as a victim.
     - Rule 10.
     - ``+test=errors +seed=3``
   * - T7
     - A flow is ended after a write error. Its job carries the tag of the failed write (zero for a
       write from the hold register), and the releaser counted it as a walk of entry 0. A
       descriptor of the live flow in entry 0 parked behind that job, which never walks, and the
       next descriptor joined and overtook it.
     - Rule 12, only a walk holds back joins.
     - ``+test=errors +seed=1``, ``+test=errors +seed=4``
   * - T8
     - Full-bucket answers of several flows wait for room in the table queue. The queue holds
       requests that mly_ftab does not take, because the first one waits for a bucket whose answer
       the context manager does not take. Nothing moves. The cycle model applies table answers at
       once and leaves out replacement, so it could not show this.
     - Rule 15, a full-bucket answer is always taken.
     - ``+test=full_burst``
   * - T9
     - A write-back fails, and a packet of the flow reaches mly_ftab after it. The place reads as
       empty, so the flow is inserted into another way and is live when the old flow is ended.
     - None. Rule 9 allows it, and the testbench checks the end against the failed write's place
       and record instead of the flow key.
     - ``+test=errors +seed=8``
   * - T10
     - Several packets of a new flow park behind its insert, and the bucket is full. The failed
       insert was counted once for the whole list, and the top-level test expects one count per
       packet.
     - Rule 21.
     - ``+test=full_bucket``, ``+test=full_burst``
   * - T11
     - A delete at the end of a flow fails. The error was taken as a failed write-back, and the
       flow was ended a second time from the cleared record.
     - Rule 9.
     - ``+test=errors +seed=5 +del_err=20``
   * - T12
     - The write of an insert fails after ``FST_INSERTED``. The error was taken as a failed
       write-back, so the new flow was ended and its place deleted while it was live. A failed
       replace answers in place of ``FST_INSERTED``, and no job released the inserting entry.
     - Rule 9.
     - ``+test=full_table +seed=1 +ins_err=40 +wr_err=10``
   * - T13
     - Found at the top level. The engines' retire queues are full, a drain waits for its victim's
       write to enter the table queue, the release queue of table answers is full because the
       engines take nothing, and mly_ftab holds its queue behind an insert whose bucket has a write
       whose answer cannot be taken. Answers to write-backs also waited behind answers that waited
       for engines, so their credits could stop the drain in the same way.
     - Rule 15, every table answer is taken at once. mly_ftab parks requests of a busy bucket.
     - mly_ftab's ``+test=park``. The assertion ``a_answer_taken`` checks in every unit and
       top-level run that each answer is taken when offered. No unit test of mly_ctxm made an
       answer wait before the change, because its engines and table are too small to fill the
       release queue.

   * - P6 (removed)
     - Without R1 in the walk check, a descriptor of an entry whose last parked descriptor waits in
       R1 joins, and stage 7 puts it into the engine queue ahead of that descriptor.
     - Rule 12, an entry is walked while R1 holds one of its descriptors.
     - The cycle model (dispatch out of order after 223 states). In the RTL, R1 waits only when
       stage 7 takes its engine queue in the same cycle, and with the check taken out no unit run
       dispatched out of order; ``+test=rel_orphan`` fails only because no descriptor parks behind
       R1 any more.
   * - P7 (removed)
     - Without the continuation job, a descriptor that parks behind a descriptor in R1 has no walk,
       and the next descriptor of the flow joins ahead of it.
     - Rule 12, such a park reopens the entry and gets a job of its own.
     - The cycle model (dispatch out of order after 545 states). In the RTL the parked
       descriptor is never released: ``+test=rel_orphan``, ``+test=release_join``,
       ``+test=random +seed=2`` and ``+test=burst`` stop on the watchdog.
   * - T14
     - The first RTL of the two-stage releaser returned the cell of an untracked walk from R1 in a
       cycle where a drain returned a cell too, when R1 held a dropped descriptor.
     - R1 returns its cell only in the cycle it leaves, and leaves only when the cell port is free.
     - ``+test=errors`` (seeds 1, 3, 4, 5, 8, 9), assertion ``a_cell_once``.
   * - T15 (removed)
     - Without the hold register in the replacement filter, a full-bucket answer replaces the way
       of a flow whose evicted record waits in the hold register for a write-back credit. The flow
       is ended from its stale table copy, or the held write lands on the new flow's way.
     - Rule 8.
     - ``+test=hold_replace``, which counts the full-bucket decisions made while the hold register
       holds a flow of their bucket and fails if there is none.
   * - T16
     - Found at the top level. Most lookups hit full cache sets, so a take is decided in almost
       every cycle. With one record read port for takes and evicting fills, an evicting fill waits,
       the drains behind it wait, entries stay draining and admission runs out of cells.
     - Rule 14, a record RAM per way and the victim moved off a taken way. A drain that waits for
       its set holds back only descriptors of that set.
     - ``make unit U=ctxm_sets`` runs ``fill_share``, and every run checks that a drain into the
       cache never waits while its set is free and the write-back has room.
   * - P8 (removed)
     - The last retire of an entry takes effect in the cycle a join of the entry is granted, and
       the retire ignores the join. The entry drains with the join's descriptor on its way to the
       engine.
     - Rule 24.
     - The cycle model ("reference counts" after 10,229 states).
   * - P9 (removed)
     - Without the continuation job, a descriptor that parks onto the walked entry as R0 reads
       its last descriptor has no job, and the entry stays releasing.
     - Rule 12.
     - The cycle model ("a releasing entry has its job" after 544 states, and a deadlock after
       47,540 states with that invariant taken out).
   * - P10 (removed)
     - The ending job sets its entry live although a descriptor parked onto it in that cycle. The
       continuation job then walks a live entry.
     - Rule 12, the entry stays releasing.
     - The cycle model ("job for an entry with nothing parked" after 1,725 states).
   * - P11 (removed)
     - A drain's delete or lookup again goes into the table queue while stage 4's request register
       is full. The queue has one write port, so in the RTL one of the two requests would be lost.
     - Rule 14.
     - The cycle model ("two requests into the table queue in one cycle" after 10,825 states).
   * - P12 (removed)
     - A fill does not wait for a take or a fill of the cycle before, and reads a valid bit that
       does not show it yet. It writes over the record a fill of the cycle before put in the line.
     - Rule 14.
     - The cycle model ("fill over a cached record" after 10,813 states).
   * - P13 (removed)
     - An engine finishes a descriptor while its retire queue is full.
     - Rule 24, the engine waits.
     - The message model ("retire queue overflow" after 1,977 states).

Four more faults in the cycle model found nothing. With stage 4's request register left out of
admission's count, with no place kept for a drain's request, or with both, the run ended without an
error (512,677, 520,645 and 520,645 states), because four descriptors never fill a table queue of
four. With admission not held by a waiting drain it also ended without an error (510,766 states),
because a run of four descriptors ends, so a drain can never wait for good. These parts of rules 14
and 15 are therefore not shown by the models. Rows P8 to P13 were found in the models only, and
no RTL build was made with those mechanisms taken out.

The tests named for the rows marked "removed" and for T1, T2 and T4 were checked by building the RTL
with that mechanism taken out and running every test in ``dv/unit/ctxm/runs``. Each such build failed
the tests named. For P6 and P7 the RTL builds were run only on ``+test=rel_orphan``,
``+test=rel_rate``, ``+test=release_join``, ``+test=drain_park``, ``+test=random +seed=2`` and
``+test=burst``. These builds were of the RTL before the cache RAMs took three cycles, and they were
not repeated after that change. For T15 the check was taken out of the replacement filter only (a
failed write-back still looks at the hold register), and ``+test=hold_replace`` (write-backs
answered 400 cycles late) failed on each of seeds 1 to 30 and passes on all of them with the check.
With answers 200 cycles late, seed 1 of the final RTL made only one such decision and passed without
the check. For T16 the RTL with one record RAM, whose fills waited for
every take, failed each ``fill_share`` run of ``dv/unit/ctxm_sets/runs``.

Rules
-----

These rules come from the models and the counterexamples above. The numbering is used by the unit
testbench and by the design review.

Ownership
~~~~~~~~~

1. A record is held in exactly one place: an engine cell, a cache line, the hold register, the
   table queue or mly_ftab's write queue, or its table way. A cache hit moves the record to the engine and
   invalidates the line in the cycle the lookup decides.
2. An evicted record goes straight into the write-back queue when that queue has a place and a
   credit is free, and waits in the hold register otherwise. The record comes out of the cache RAM
   three cycles after its fill, so a fill evicts only when the queue's free places and credits,
   with the hold register if it is free, cover that eviction and those still on their way. A
   lookup that finds its flow's record
   in the hold register takes it from there, and the write is not sent. A record already in the
   write-back queue or in mly_ftab's write queue is served to a later read of that record from the
   write data, because the read waits for the write (rule 22).
3. While a direction of a flow uses the out-of-order path, every later descriptor of the flow,
   commands included, goes through that path and takes effect on its return.
4. The engine accepts a hand-back only when the number of segments it sent to the out-of-order path
   equals the number processed, counting segments already returned but not yet taken from the
   channel.

Replacement and errors
~~~~~~~~~~~~~~~~~~~~~~

5. A flow end that finds its output queue over the mark leaves the record marked ending and retires
   as usual. The engine never waits on the output queue. The age walk retries the end, and a marked
   flow is never replaced.
6. ``FOP_REPLACE`` carries the record time of the descriptor that allocated the replacing entry,
   kept beside the entry's key, so mly_ftab stamps the new record as it stamps an insert.
   The victim of a full bucket is ended from the record that ``FOP_REPLACE`` returns, dispatched as
   ``CMD_VICTIM`` into the cell of the entry that replaced it, which holds a reference for it. It
   takes no entry and no slot of its own. A flow ended after a write error (rule 9) leaves as an
   untracked ``CMD_WERR_END``.
7. The replacement is decided when the full-bucket answer is admitted to the lookup stages. A lookup
   of the victim that reaches mly_ftab after the replace misses and starts a new flow.
8. A way is not replaced while its flow is live, loading, cached or in the hold register. Loading
   entries do not know their way, so a loading entry of the same bucket fails the insert. Entries
   of other buckets that share the cache set are left out of both checks. Allocations decided in
   the two cycles before the full-bucket answer's own decision count as well.
9. A write error ends the flow from the record in the error response only when no in-flight entry,
   cache line or the hold register holds a record of that place (bucket and way). The place is then
   deleted, which clears its bad mark, and the end names the place and the record's generation.
   Otherwise the bad mark stays until the flow's next write-back succeeds. The place reads as empty
   from the error on, so a packet of the same key may already have started a new flow in another
   way (T9). That flow is left alone, and the old flow's end follows its first records. Only a
   failed write-back is handled this way. A failed delete belongs to a flow that has ended already,
   so it is not retried and its place stays marked bad in mly_ftab. A failed insert write is
   answered after ``FST_INSERTED``, and a failed replace write in its place. In both cases the new
   flow goes on from its new record, and its place stays bad until a write-back succeeds.
10. A way marked bad is not free for an insert and is never offered as a candidate. mly_ftab answers
    a replace of a bad way with ``FST_FULL``, and a replace of a way that became free meanwhile
    inserts without returning a victim.

Lookup stages
~~~~~~~~~~~~~

11. A descriptor that matches the key of one decided in the two previous cycles takes that one's
    entry, then acts on the entry's current state (join if live, park otherwise).
12. The releaser reads a parked descriptor in stage R0 and dispatches it from stage R1, and a job
    ends when R0 reads its entry's last descriptor, so the next job starts one cycle later. A
    descriptor of an entry that R0 walks or whose descriptor R1 holds parks instead of joining, so
    nothing overtakes a released descriptor on its way to the engine queue. A park onto R0's entry
    is walked by the same job, except in the cycle R0 reads the entry's last descriptor. The job
    ends then all the same, so its end never waits on the decision, and the entry stays releasing
    with the new descriptor parked. That park gets a continuation job in the walk's mode (joins
    after a tracked walk), and an untracked walk keeps its cell for it. A park onto an entry that
    only R1 holds (it went live when R0 read its last descriptor) sets the entry back to releasing
    and gets a job of its own, which walks the list as joins, and later descriptors park behind it.
    Only a walk of the entry's own list holds back joins. A victim job walks no list. Its index is
    the tag of the answer that started it, the replacing entry, which is still loading and takes no
    joins.
13. An entry drains only when its reference count is zero and its parked list is empty. A live
    entry never has a parked list (rule 12), and only a live entry drains.
14. A drain writes the cache, deletes the record or reloads it only when no lookup of the same cache
    set is in stages 1 to 4, the stages that have read the tags and not yet decided. The cache's
    valid bits and victim pointers take each take and fill one cycle after it is decided, so a fill
    also waits when a take or a fill of its set was decided in the cycle before. A drain that has
    waited two cycles for its set holds back the descriptors of that set until it is done, and the
    others are still admitted. A drain that has waited two cycles for anything else (room in the
    table queue, the job queue or the write-back queue) holds back every descriptor. The reason is
    taken from the cycle before, so admission sees only registers. A drain's table request (a
    delete, or the lookup again for descriptors parked on a deleted flow) enters the table queue
    only in a cycle when stage 4 holds no lookup and no operation and no request of stage 4 waits in
    front of the queue, because the drain must not wait on the decision. Full-bucket and write-error
    answers are always admitted, because a failed write-back frees its credit only when it leaves
    the stages, and an evicting fill may wait for that credit. The cycle model has one cache set, so
    there every descriptor is held. A lookup admitted after an evicting fill decides at least four
    cycles later, when the victim's record has left the cache RAM for the hold register or the
    write-back queue. Each cache way has its own record RAM, so a take and an evicting fill read in
    the same cycle and a take never holds back a drain. When a take reads the way that a fill of a
    full set would evict, the fill evicts the next way of its set instead.
15. Admission reserves an entry, a slot, room in the table queue and room in every engine queue for
    each descriptor in the stages. A full-bucket answer or a write error needs only room in the
    table queue and the release queue, so parked descriptors can never hold back the answer that
    frees them. Every answer of mly_ftab is taken in the cycle it is offered, because an answer that
    waits would hold the answers behind it, among them those of write-backs, whose credits the
    drains need. Record, insert and victim answers go to a release queue with two places per entry,
    which cannot fill because an entry has at most one lookup, insert or replace outstanding and a
    replace answers twice. Every full-bucket answer goes to a queue with one place per entry. Failed
    write-backs go to the stages ahead of full-bucket answers and wait in a queue with one place per
    write-back credit. A write-back is sent only while it can take a credit, and the credit comes
    back when the write is answered or its failure leaves that queue, so every failed write-back
    finds a place. There are 192 credits: one write-back per cycle over a 400 ns round trip (144
    cycles) and about 40 cycles in mly_ftab and the queues keeps 184 in flight. Target 1 needs 0.827
    per cycle, about 150. A continuation job of rule 12 goes to the stage 4 job queue, whose room
    admission reserves like that of a failed insert. Stage 4's table requests and jobs wait one
    cycle in a register in front of their queues, and count as queued from then on. A descriptor
    that never looks up (a SYN of the half-open table or an exception) needs only room in the engine
    queues.
16. Retires, drains and releases never wait for the lookup stages, except for rule 14. A release
    yields the engine queue to stage 7 in the same cycle.

Other decisions
~~~~~~~~~~~~~~~

17. The first parked descriptor decides whether a miss may insert. A command first means that
    packets parked behind it are handled as untracked when the flow is not in the table.
18. A packet that reaches a cell whose flow ended in the same live period restarts the flow in that
    cell, and the drain writes it back instead of deleting it.
19. A drain whose entry has parked descriptors hands the record straight back to the releaser
    instead of filling the cache and reading the line again.
20. Entries may share a signature. A descriptor whose signature matches an entry of another flow
    (about one lookup in 3 x 10^7 at 119 entries in use) goes to a retry queue of four and looks up
    again ahead of new descriptors, skipping the entries it has already compared, until it finds
    its flow's entry or none. A new descriptor of a flow that waits there goes behind it and
    searches from entry 0 again, because the older one may take an entry below the one it met.
    Only the head looks up, one lookup at a time, so a flow's descriptors keep their order. The
    unit build ``ctxm_sig`` keeps two bits of each signature half, so flows collide all the time.
    The Murphi models do not include the retry queue.
21. When an insert fails, every parked descriptor that would have inserted (a packet with
    ``may_insert`` or a ``CMD_INSERT``) counts once in ``CNT_TAB_INSERT_FAIL`` as it leaves, so
    the count is the same as if each had asked mly_ftab on its own.

Table channels and drains
~~~~~~~~~~~~~~~~~~~~~~~~~

22. Write-backs go to mly_ftab on their own channel, and every other request on the request
    channel. The request at the head of its queue is not offered while the write-back queue holds a
    write to its bucket, so mly_ftab, which takes a write-back offered in the same cycle as the
    earlier of the two, never reads a record older than the last copy that left. A request once
    offered stays offered: a write queued after it is of another record, because a flow whose read
    waits has no copy on chip. mly_ftab takes write-backs whatever the request channel does, so the
    held head waits at most for the writes queued ahead of it.
23. When an entry's last reference retires, its record waits in a RAM indexed by entry and the
    entry is sent to mly_reasm as a drain. The entry stays draining until mly_reasm answers, in any
    order and any number of cycles later, and only then does the drain of rule 14 run. An answer
    with ``lost`` clears ``rrec_valid`` and the out-of-order summary of both directions in the
    record before it goes into the cache, to the table or back to the releaser. Descriptors of the flow that arrive meanwhile park on the entry and
    leave with that record (rule 19), and mly_reasm reloads its state on the flow's next segment.
    Drains and their answers each wait in a queue with one place per entry, so a retire never waits
    for mly_reasm and every answer is taken when offered. A drain that waits for its answer does not
    stop admission.
24. A retire first waits in a queue of two places per engine, so the engine ports see only
    registers, and is taken from there at the earliest one cycle after it arrives. It takes effect
    one cycle after it is taken, because the reference counts are read from register files. A join,
    a release or a victim granted to the entry in that cycle keeps the entry from draining, even
    when the retire was its last reference before. Every tracked retire writes its record into the
    drain RAM as it is taken, and the last one before the drain is the one read. Both models have
    the queue, and the cycle model has the register too.
