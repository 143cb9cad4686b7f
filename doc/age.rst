Age walk and flush (mly_age)
============================

mly_age walks the flow table one bucket at a time, and the context cache beside it, and sends an age
command for every flow that may have timed out. For each bucket it first reads the four lines of the
bucket's cache set, then the bucket itself. A flow found in the cache is judged on its cached copy,
and every other flow on its table copy. The command travels the normal command path, so it reaches
the flow's latest state in an engine, the context cache or the table, and the engine decides there.
The walk itself never ends a flow and never writes the table. A flush uses the same machinery with
one pass over every bucket and a flush command for every valid way.

The unit has four files. mly_age holds the block time, the pacing, the cache probe with its kept
decisions and the flush sequence. mly_age_check turns walk answers into
commands and queues them. mly_age_fence tells when the flush commands have left their engines and
counts those that may still bring a flow-end event.
mly_age_tab puts the walk's reads on the request port of mly_ftab beside mly_ctxm and steers the
answers back.

Block time
----------

The time is the largest frame timestamp seen at the direction merge. We take it from the
descriptors that mly_key accepts from the two parsers, register both, keep the larger and compare it
with the running maximum one cycle later. ``now`` in record time is that maximum shifted right by
``cfg.time_shift``. The whole path is four registers deep, so a command can carry a time a few
cycles older than a packet that overtook it at the merge. That is why the engines compare in serial
arithmetic and count a negative idle time as zero.

``o_now_ts`` goes to mly_host, which stamps host commands with it.

Walk pacing
-----------

A counter runs from the start of the last periodic bucket. When it reaches ``WALK_INTERVAL`` and a
bucket may start, the bucket goes to the cache probe and the counter restarts, so a delayed start is
never made up. When the probe has decided all four lines, the bucket goes into the request register
toward mly_ftab. A bucket may start when:

- the probe is idle,
- fewer than ``MAX_WALKS`` reads are in flight, and
- the check queue has room for four commands for every read in flight, the new one included.

The last rule lets mly_age take every walk answer in the cycle it comes, because a bucket has at
most four valid ways. A read counts as in flight from the start of its probe until its ``FST_DONE``
or ``FST_RD_ERR`` answer. The bucket number wraps at the configured table size, and a rising
``cfg.dp_enable`` starts the walk again at bucket 0. A periodic bucket is never started in the cycle
a flush is asked for. A probe that started before the request still finishes and sends its read,
and the flush pass waits for that read like any other.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``MAX_WALKS``
     - 32
     - reads in flight
   * - ``CMD_DEPTH``
     - 128
     - entries of the check queue, at least ``4 * MAX_WALKS``
   * - ``FLUSH_GAP``
     - 32
     - cycles between two flush reads under table traffic

Cache probe
-----------

The context cache is set-associative on the low ten bits of the bucket, so all cached flows of a
bucket sit in one set of four lines. mly_age reads those four lines one after the other through
the walk port of mly_ctxm_cache. That port shares the cache's record RAM and is served only in cycles
when no evicting fill uses the RAM and the lookup in the context manager's deciding stage, if any,
cannot take a line of the way read, so lookups never wait for the walk. A read is answered one cycle
later with the line's valid bit, its flow ID and its record.

A valid line whose flow ID names the bucket being probed is decided at once, by the rule of the next
section on the cached record. The decision, the line's way and its generation are stored in the
read's slot, one of ``MAX_WALKS``. The slot number travels to mly_ftab in the walk tag, with the top
tag bit set to mark a probed read, and comes back with every answer of that read. Flush reads carry
tag 0 and are not probed.

At the reset interval of 64 cycles the probe reads four lines per bucket, one line every 16 cycles.
A probe holds its bucket for at least eight cycles, so an interval below eight runs only as fast as
the probe, and slower when lookups and evictions keep the record RAM busy.

The cache can change between the probe and the table answer, and none of that breaks the rule.
A flow that leaves the cache after the probe was judged on its latest state when the probe read it.
A flow that enters the cache after the probe is judged on its table copy, which is older and so errs
toward sending a command. A way that holds a new flow by the time the table answers has a different
generation, so the probe's decision is not used for it.

Checking the ways
-----------------

mly_age_check registers each answer with its idle time (``now - last_seen``, 32 bits, unsigned) and
decides in the next cycle. In a flush every valid way becomes a command. Otherwise, when the
answer's slot holds a probe decision for the same way and generation, that decision is taken.
Otherwise the table copy decides, and the way becomes a command when its state is ending, either
direction has ``ooo_active``, or the idle time is above the smallest of the three timeouts. The
probe applies the same rule to the cached record.

The unsigned compare is on purpose. A table copy written by an insert has ``last_seen = 0``, which
looks far in the future once time passes 2**31, and it must still be sent, because the flow may be
live in an engine and its latest state may be due.

A flow that is live in an engine is judged on its table copy. That copy is older than the flow's
latest state, and an older copy only has an older ``last_seen``, so the rule picks every flow whose
latest state can have timed out, and a few more. For example, a flow whose hole opened after its
last write-back has a table copy older than its hole, so the copy is sent as soon as the hole can be
due. With the probe, a flow that sits in the cache costs a command only when its cached copy is due.

A queue entry holds the key and whether the pass is a flush. The command takes the block's time in
the cycle it first offers itself to mly_host and keeps it while it waits, so the time stays stable
under back-pressure. It leaves as ``CMD_AGE`` or
``CMD_FLUSH`` with ``src = CSRC_AGE``, tag 0 and no location, and is looked up by key.

Flush
-----

.. list-table::
   :header-rows: 1

   * - state
     - what happens
     - leaves when
   * - ``WALK_AGE``
     - periodic walk
     - a flush is pending and ``cfg.dp_enable`` is set
   * - ``WALK_DRAIN``
     - no new reads
     - the request register is empty and no read is in flight
   * - ``WALK_FLUSH``
     - reads buckets 0 up to the last one, paced as below
     - the last bucket's read is put into the request register
   * - ``WALK_FLUSH_END``
     - waits for answers and commands
     - nothing in flight and the check queue empty
   * - ``WALK_FENCE``
     - waits until every flush command has left its engine
     - mly_age_fence reports clear
   * - ``WALK_DONE``
     - offers the end to mly_host (host flushes only)
     - mly_host takes it

Requests from ``CTRL.FLUSH_START`` and from the host set pending bits. Leaving ``WALK_DRAIN`` moves
them to the pass being started, so one pass serves every request made before it, and a request that
comes during a pass waits for the next one. mly_host hands over a host flush only while no host
flush is pending here. ``o_flush_busy`` is high outside ``WALK_AGE``, while a request is pending,
and while mly_host offers a host flush. A CSR start pulse comes in the CTRL write's access phase and
a host flush is offered in the cycle after its last beat, so a STATUS read whose setup phase follows
either start sees the bit set. The periodic walk goes on afterwards from the bucket where it stopped.

A flush reads as fast as the check queue and the merge allow while the table is quiet. While
mly_ctxm has offered a request to mly_ftab in the last ``FLUSH_GAP`` (32) cycles, it reads one bucket
per 32 cycles. That is 0.25 beats per cycle, inside the 0.26 that target 1's lookups leave over on
the two table ports. For example, a pass over 4 Mi buckets under traffic takes 134 million cycles
(0.37 s). On a quiet table, 32 reads per 144-cycle round trip pass over 4,096 buckets in about 18,000
cycles when few ways are valid.

Flush commands are also paced by the event queue of mly_host, so that their flow-end events are
never dropped while the host takes every event beat at once. mly_host reports ``i_evt_room``, the
places left for events other than responses (24 at most), with the responses it still owes counted
as queued. mly_age_fence reports ``o_pending``, the flush commands between the merge and either
their untracked dispatch or the retire of their marked cell. An engine lets that retire go only
after the command's flow-end event was taken, so each command holds one place until its event is
queued or the command turns out to end nothing. mly_age registers whether ``o_pending``, plus a
flush command taken in that cycle, is below ``i_evt_room``, and mly_age_check first offers a flush
command only while that bit is set. A command once offered stays offered until mly_host takes it.
Age commands are not paced this way, because an age command that leaves its flow open retires like
the flow's packets, and its place could not be given back. A periodic walk sends at most four commands
per bucket start, well below the port's rate at the reset interval of 64 cycles. Below an interval of
12 cycles, a walk over a table of flows that are all due can outrun the port.

As a result a pass ends at most about one flow per three cycles, the rate of the event port, and
fewer when 24 commands do not cover the trip from the merge to the retire. For example, in age run 11
the trips take 2 to 140 cycles, and a pass over 64 buckets ends 177 flows in 840 cycles (0.21 per
cycle, the drain of the last commands included). Other events that enter the queue during a pass,
flush commands still on their way after a lookup read error, and a command whose mark an earlier
descriptor of an ending flow clears (see Flush end) are not counted, so they can still make the queue
drop.

Flush end
---------

The end of a pass is reported only after every flush command of the pass has been applied, so that a
host sees the completion event after the flow-end events of the flows that the pass ended. The
commands leave mly_age long before that. They wait in the merge, mly_key and mly_embr, may park in
mly_ctxm on a table miss, and are then dispatched to an engine cell. mly_age_fence follows them from
signals that mly_top picks off those channels:

- a flush command that enters the merge adds one to a count,
- a flush command that mly_ctxm dispatches takes one off, and marks its engine cell unless it was
  dispatched untracked, and
- a tracked retire from a marked cell clears the mark when it leaves the flow ended or ending.

The fence is clear when the count is zero and no cell is marked. A tracked flush command always
leaves its flow ended or ending, and the retires of earlier packets of its flow do neither while the
flow is open. An untracked flush command (its flow is gone) reports nothing, so it needs no mark.
Untracked retires are ignored, because an untracked descriptor sent into a free cell can retire after
that cell was given to a flow. An engine lets a retire go only after every event queued ahead of it has been
taken, and mly_host puts an event into its FIFO in the cycle it takes it, so the flow-end event of the
command is queued before the fence clears. The completion event follows at least a cycle later.

A table read error in mly_ctxm drops the descriptors parked on that read, and the dropped ones are
not reported. When one happens the count restarts at zero, so a lost flush command cannot hold the
flush forever. Flush commands still on their way at that time may then be applied after the
completion event.

A flow that another descriptor left ending (its final gap found a full queue) just before the flush
command reached it can clear the mark early with that descriptor's retire, so its flow-end event may
follow the completion event.

Commands into the merge
-----------------------

mly_host merges host commands and the commands of mly_age round-robin into a two-entry queue in
front of mly_key, so the command offered to mly_key never changes while it waits. mly_key serves a
waiting command at least once every four descriptors.

Table port
----------

mly_age_tab gives mly_ctxm's requests priority. A walk is offered only in a cycle without one, and
once offered it is held until mly_ftab takes it. Answers are split by ``op``. mly_age is always
ready for its answers, so the split never holds up mly_ctxm's answers.

At the reset interval of 64 cycles a read of 8 beats takes 0.125 beats per cycle of the table ports.
A flush under traffic takes 0.25 beats per cycle (see Flush). On a quiet table it reads as fast as the
check queue and the merge allow, at most 32 buckets per memory round trip.

mly_age_tab also tells mly_age whether mly_ctxm offers a request, for the flush pacing, and when one
of mly_ctxm's answers is a read error, for the flush end.

Assertions
----------

The units assert that held requests, cache reads, commands and flush completions stay stable, that
no answer arrives without a read in flight, that a probed answer finds its slot taken, that at most
``MAX_WALKS`` reads are in flight, that the check queue never overflows, that a bucket is inside the
table, and that no ready or cache read is high in reset.

Tests
-----

``make unit U=age`` runs the testbench in ``dv/unit/age`` against a table model, a cache model whose
lines hold their own copies of table flows (some of an older generation), a walk responder with
random latency, answer order and read errors, and a command model that applies the rule above on its
own. A model of the path to the engines dispatches every flush command to a free cell after a random
delay and retires it later, among retires of unmarked cells. The flow-end event of a retiring command
enters a model of the event queue of mly_host in the cycle of the retire, and the queue sends three
beats per event on a port that is ready in every cycle with ``+evt_ready`` and in 3 of 4 cycles
otherwise. Runs cover exact pacing without stalls,
each timeout being the smallest, timeouts of 2**31 and more, flush passes from the register and from
the host with requests during a pass, flush pacing in long phases with and without table traffic,
datapath disable and enable, back-pressure on commands, reads and cache reads, reset twice in
mid-walk, and a frame time and a host flush in the first cycle after each reset. The testbench fails
when the table copy decides a cached flow, when a flush completes or drops its busy bit before its
commands have retired, when ``o_flush_busy`` is low while a host flush is offered, when a flush
event finds the queue model past the drop point of mly_host, and when flush reads under traffic come
closer than 32 cycles. A lookup read
error during a flush is not exercised there. The merge, the flush handover, the
completion event and the flow-end counters are tested in ``make unit U=host``.
