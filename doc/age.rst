Age walk and flush (mly_age)
============================

mly_age reads the flow table one bucket at a time and sends an age command for every flow that may
have timed out. The command travels the normal command path, so it reaches the flow's latest state
in an engine, the context cache or the table, and the engine decides there. The walk itself never
ends a flow and never writes the table. A flush uses the same machinery with one pass over every
bucket and a flush command for every valid way.

The unit has three files. mly_age holds the block time, the pacing and the flush sequence.
mly_age_check turns walk answers into commands and queues them. mly_age_tab puts the walk's reads on
the request port of mly_ftab beside mly_ctxm and steers the answers back.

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

A counter runs from the last periodic read. When it reaches ``WALK_INTERVAL`` and a read may start,
the bucket goes into the request register and the counter restarts, so a delayed read is never
made up. A read may start when:

- fewer than ``MAX_WALKS`` reads are in flight,
- the request register is free or being taken, and
- the check queue has room for four commands for every read in flight, the new one included.

The last rule lets mly_age take every walk answer in the cycle it comes, because a bucket has at
most four valid ways. A read counts as in flight from the cycle it is put into the request register
until its ``FST_DONE`` or ``FST_RD_ERR`` answer. The bucket number wraps at the configured table
size, and a rising ``cfg.dp_enable`` starts the walk again at bucket 0. A periodic read is never
started in the cycle a flush is asked for, so every read that starts after the request belongs to
the flush.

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

Checking the ways
-----------------

mly_age_check registers each answer with its idle time (``now - last_seen``, 32 bits, unsigned) and
decides in the next cycle. A way becomes a command when the pass is a flush, its state is ending,
either direction has ``ooo_active``, or the idle time is above the smallest of the three timeouts.
The unsigned compare is on purpose. A table copy written by an insert has ``last_seen = 0``, which
looks far in the future once time passes 2**31, and it must still be sent because its latest copy
may sit in the cache for good in a small table.

We do not read the context cache. A cached or live flow's table copy is older than its latest state,
and an older copy only has an older ``last_seen``, so the rule above picks every flow whose latest
state can have timed out, and a few more. For example, a flow cached with a fresh ``last_seen`` and
a hole opened after its last write-back has a table copy older than its hole, so the copy is sent as
soon as the hole can be due. The price is a command per pass for every cached flow whose table copy
is older than the smallest timeout.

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
     - reads buckets 0 up to the last one as fast as room allows
     - the last bucket's read is put into the request register
   * - ``WALK_FLUSH_END``
     - waits for answers and commands
     - nothing in flight and the check queue empty
   * - ``WALK_DONE``
     - offers the end to mly_host (host flushes only)
     - mly_host takes it

Requests from ``CTRL.FLUSH_START`` and from the host set pending bits. Leaving ``WALK_DRAIN`` moves
them to the pass being started, so one pass serves every request made before it, and a request that
comes during a pass waits for the next one. mly_host hands over a host flush only while no host
flush is pending here. ``o_flush_busy`` is high outside ``WALK_AGE`` and while a request is pending.
The periodic walk goes on afterwards from the bucket where it stopped.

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
A flush reads as fast as the check queue and the merge allow, at most 32 buckets per memory round
trip. That is nearly all of both table ports (32 reads of 8 beats per 144-cycle round trip is 1.8
beats per cycle). By that count a pass over 4,096 buckets takes about 19,000 cycles, and lookups
wait longer meanwhile. We accept that because a flush is rare.

Assertions
----------

The units assert that held requests, commands and flush completions stay stable, that no answer
arrives without a read in flight, that at most eight reads are in flight, that the check queue never
overflows, that a bucket is inside the table, and that no ready is high in reset.

Tests
-----

``make unit U=age`` runs the testbench in ``dv/unit/age`` against a table model, a walk responder
with random latency, answer order and read errors, and a command model that applies the rule above
on its own. Runs cover exact pacing without stalls, each timeout being the smallest, timeouts of
2**31 and more, flush passes from the register and from the host with requests during a pass,
datapath disable and enable, back-pressure on commands and reads, reset twice in mid-walk, and a
frame time and a host flush in the first cycle after each reset. The merge, the flush handover, the
completion event and the flow-end counters are tested in ``make unit U=host``.
