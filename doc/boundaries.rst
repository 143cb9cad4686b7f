Unit boundaries
===============

Every internal channel is valid/ready: a transfer happens in a cycle where both are high, the sender
holds its payload stable while valid is high and ready is low, and valid never waits for ready. The
payload types are those of ``mly_pkg``. Every unit takes ``i_clk``, ``i_rst_n`` (synchronous, active
low), the configuration ``i_cfg`` (``cfg_t``) where it needs run-time modes, and drives ``o_cnt_inc``
(``cnt_inc_t``), one bit per counter class that it increments in that cycle. The counter block adds
the vectors of all sources, so two units may count the same class in one cycle.

The pipeline carries one descriptor per cycle after the direction merge. A descriptor keeps its
packet-store frame until the last unit that needs the bytes frees it, and exactly one unit frees each
frame.

Parser to packet store (mly_parse to mly_pstore)
------------------------------------------------

The packet store is its own unit, mly_pstore, beside mly_ctxm. It holds 64 KiB in 64-byte cells, one
bank of 512 cells per direction. Each parser writes its own bank, one beat per cycle, while the frame
streams in.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``o_ps_valid``, ``o_ps_wr`` (``ps_wr_t``)
     - parser to store
     - one beat, with ``sop`` on the first beat and ``eop`` on the last
   * - ``i_ps_ready``
     - store to parser
     - a free cell is available for this beat
   * - ``i_ps_cell``
     - store to parser
     - the cell the store gives the beat offered in this cycle, valid whenever ``i_ps_ready`` is high

The store links the cells of one frame in order. The parser puts the cell of the first beat into the
descriptor. A frame longer than ``MAX_FRAME`` bytes stores only its first ``MAX_FRAME / 64`` beats.
The parser lowers ``o_rx_tready`` only while ``i_ps_ready`` is low or its own descriptor queue is
full, so the MAC input is held off only by the store or by the merge behind it. While the datapath is
disabled (``cfg.dp_enable`` low) the parser accepts and counts frames (``CNT_RX_DISABLED``) and
writes nothing.

Parser to key (mly_parse to mly_key)
------------------------------------

``o_desc_valid``, ``i_desc_ready``, ``o_desc`` (``pdesc_t``), one descriptor per frame, produced
after the frame's last beat. Every frame that was written into the store gets a descriptor, including
malformed ones, whose ``err`` is the highest-priority class found (lowest enum value). Fields that the
parser did not reach are zero. ``pl_offset`` and ``pl_len`` give the L4 payload inside the stored
frame. The L4 checksum class is raised only while ``cfg.csum_enforce`` is set.

Key to half-open table (mly_key to mly_embr)
--------------------------------------------

``kdesc_t``, one per cycle. mly_key merges the two parser streams oldest first by their ``arrival`` stamps (round-robin on equal
stamps) and takes internal
commands (``icmd_t``) in free cycles, with a command served at least once every four cycles while
commands wait. Per-input order is kept. For a packet it sets ``key`` (canonical), ``dir`` (1 when the
sender is the ``hi`` endpoint), ``h1`` and ``h2``. A descriptor whose ``err`` is not ``PERR_NONE``, or
whose protocol is neither TCP nor UDP, gets ``kind = KIND_EXC`` and ``no_lookup = 1``. A command
gets ``kind = KIND_CMD`` and its hashes from ``cmd.key``, which is canonical already.

Half-open table to context manager (mly_embr to mly_ctxm)
---------------------------------------------------------

The same ``kdesc_t`` stream, one per cycle, with ``ho`` filled in for TCP packets and ``may_insert``
set. SYN and SYN-ACK segments leave with ``no_lookup = 1``, so they never reach the flow table and
only free their frame. ``may_insert`` is set for a UDP packet, for a TCP packet whose ``ho.state`` is
``HO_DONE`` (the ACK that completes a handshake seen by mly_embr), and, while ``cfg.pickup_en`` is
set, for any TCP packet without SYN or RST. Commands pass through unchanged.

Context manager to flow table (mly_ctxm to mly_ftab)
----------------------------------------------------

Requests ``ftab_req_t`` and responses ``ftab_rsp_t``, valid/ready both ways. ``tag`` is the
requester's handle and comes back unchanged. Responses may return in any order between buckets, and
in request order for requests to one bucket. A ``FOP_WRITE`` never changes ``valid``, ``gen``,
``key`` or the displaced mark of the stored record, except at a place whose last write failed, where
it writes the whole record as sent. mly_ctxm takes every ``FST_FULL`` answer in the cycle it is
offered, because mly_ftab may hold its requests until the answer for a bucket is taken. Only a
failed ``FOP_WRITE`` ends a flow. After a failed insert or replace the new flow goes on and its place
stays bad until a write-back succeeds, and a failed delete is not retried.

.. list-table::
   :header-rows: 1

   * - op
     - request fields used
     - response
   * - ``FOP_LOOKUP``
     - bucket, home_way, key
     - ``FST_HIT`` with way and record, or ``FST_MISS``
   * - ``FOP_LOOKUP_INSERT``
     - bucket, home_way, key
     - ``FST_HIT``, or ``FST_INSERTED`` with the way and a new record (followed by ``FST_WR_ERR``
       with the same way and record if its write fails), or ``FST_FULL`` with ``victim_order`` and
       ``way_valid``
   * - ``FOP_WRITE``
     - bucket, way, rec
     - ``FST_DONE``, or ``FST_WR_ERR`` with the way and the record the write carried
   * - ``FOP_DELETE``
     - bucket, way
     - ``FST_DONE``, or ``FST_WR_ERR`` with the way and the cleared record
   * - ``FOP_REPLACE``
     - bucket, home_way, way, key
     - the old record first as an ``FST_DONE`` response with ``op = FOP_REPLACE`` when the way
       holds a flow, then ``FST_INSERTED`` with the way and the new record, or ``FST_WR_ERR``;
       ``FST_FULL`` when the way is bad
   * - ``FOP_WALK``
     - bucket
     - one ``FST_HIT`` per valid way (record and way), then ``FST_DONE``, or ``FST_RD_ERR`` when a
       read failed

A read error answers ``FST_RD_ERR``. ``bucket`` is the low ``cfg.table_log2`` bits of ``h1``, and
``home_way`` is ``h2[1:0]``. A new record written by an insert has ``valid``, ``key``, ``gen`` (the
way's previous generation plus one), ``state = FST_OPEN`` and every other field zero. The engine fills
in the rest on ``LOAD_NEW``. ``victim_order`` lists the four ways in replacement preference: closed
flows first, then by ``last_seen``, oldest first. mly_ctxm removes the ways that are live or cached,
ends the first remaining one with a ``CMD_VICTIM`` descriptor and then sends ``FOP_REPLACE`` for that
way. When no way remains, the insert fails (``CNT_TAB_INSERT_FAIL``) and the packet is untracked.

Context manager to engines (mly_ctxm to mly_tcpt)
-------------------------------------------------

``dispatch_t`` per engine, valid/ready. An engine accepts one dispatch per cycle and holds ready high
except while its retire queue is full. ``ecell`` is the engine cell of the flow's in-flight entry.
``load`` says what the dispatch carries:

.. list-table::
   :header-rows: 1

   * - load
     - meaning
   * - ``LOAD_RECORD``
     - first descriptor of a live period, ``rec`` is the latest record (from the cache or the table)
   * - ``LOAD_NEW``
     - first descriptor of a newly inserted flow, ``rec`` is the new record from mly_ftab
   * - ``LOAD_JOIN``
     - a later descriptor of a live flow, ``rec`` is unused
   * - ``LOAD_UNTRACKED``
     - no flow context (exception, SYN, SYN-ACK, untracked or failed insert), ``ecell`` is unused

``flow_id`` is the record location and generation. It is valid with ``LOAD_RECORD``, ``LOAD_NEW``,
``CMD_VICTIM`` and ``CMD_WERR_END``, and a join names only its cell, whose place the engine keeps
from the load. Commands arrive the same way with ``desc.kind = KIND_CMD``. ``CMD_VICTIM`` carries the victim record in ``rec`` with ``LOAD_UNTRACKED``,
and the engine emits its flow-end event (``END_REPLACED``) and retires it with ``end_flow``.
``CMD_WERR_END`` does the same for a flow whose write-back failed while no in-flight entry, cache line or the hold register held a
record of its place, with reason ``END_WRITE_ERR`` and the record the failed write carried.

Frees of packet-store frames
----------------------------

mly_pstore has one free port for mly_ctxm and one for mly_out (``ps_free_t``, valid/ready). A free
names the frame's first cell, and the store walks the frame's cells back onto its free list. mly_ctxm
frees the frames named by retires with ``free_frame`` and those of descriptors it drops itself.

Engines to context manager (retire)
-----------------------------------

``retire_t`` per engine, valid/ready, one per dispatch, in dispatch order per engine, sent only after
every output descriptor of that dispatch was accepted by mly_out. ``rec`` is the cell's record as it
stands after the descriptor. ``end_flow`` asks mly_ctxm to delete the flow from the table when its
last reference retires instead of writing it back. ``free_frame`` with ``store_cell`` frees the
descriptor's frame when no output record uses it.

Engines to the out-of-order path (mly_tcpt to mly_reasm)
--------------------------------------------------------

``rseg_t`` valid/ready from the engine and ``rret_t`` valid/ready back. Every item that mly_reasm
produces for a flow returns on that one channel, in order: ``RRET_OUTPUT`` (an output descriptor that
the engine puts into its single output queue), ``RRET_SUMMARY``, ``RRET_HANDBACK`` (with the final
``rcv_nxt`` and the ``processed`` count) and ``RRET_RETIRE``. The engine accepts a hand-back only
when ``processed`` equals the direction's ``sent_count``, and applies it before it forwards the retire
that follows it.

Engines to output (mly_tcpt to mly_out)
---------------------------------------

``odesc_t`` per engine, valid/ready, and ``o_queue_full`` (one bit per queue) back. Each engine has
one reserved slot in every queue, so a descriptor for a queue whose bit is low is accepted at once. An
engine never offers a data or header record to a queue whose bit is high. It records a pending gap in
the flow's direction summary instead, and a single gap record covering the skipped bytes goes out ahead
of that direction's next record that finds room, or with the flow's end. ``h2_low`` selects the queue
as ``(h2_low * cfg.queue_count) >> 16``. ``src``, ``store_cell``, ``byte_offset`` and ``hdr.len`` say
where the payload is, with ``byte_offset`` below 2,048 and ``len`` at most 2,048. ``free_frame`` tells
mly_out to free the frame after its last beat.

An engine decides a record a few cycles before it offers it, so it may still offer up to twelve
records that it decided before a queue's bit rose. mly_out accepts every descriptor within a bounded
number of cycles, and keeps ``4 * 12`` entries of each 64-entry queue above the fill mark for these
late records. ``cfg.queue_count`` changes only while mly_out is idle.

Packet-store and segment-memory reads are answered in request order, at least one cycle after the
request, with the tag echoed and no back-pressure on the response.

Output to packet store and segment memory
-----------------------------------------

mly_out reads frames through ``ps_rd_req_t``/``ps_rd_rsp_t`` (a run of beats of one frame, streamed
back in order, one beat per cycle) and frees them with ``ps_free_t``. Segment-memory blocks are read
through mly_sbuf with the same shape of request.

Commands into the merge (mly_host and mly_age to mly_key)
---------------------------------------------------------

mly_key has one command input, ``icmd_t`` valid/ready, and mly_host drives it. mly_host merges its
own host commands with the internal command sources (``i_int_cmd_valid``, ``o_int_cmd_ready``,
``i_int_cmd``, one per source, the age walk first) round-robin, one command per transfer. A source
holds its command stable until it is taken. Every command leaves with ``ts`` set to the block's time
(``i_now_ts`` from mly_age) in the cycle it enters the merge queue of mly_host, except that a source
may set ``ts`` itself; mly_age does. ``src`` says who made the command: host commands have
``CSRC_HOST``, the walk's ``CSRC_AGE``. Only ``CSRC_HOST`` commands produce completion or query
events.

Age walk to flow table (mly_age to mly_ftab)
--------------------------------------------

The walk shares the request port of mly_ftab with mly_ctxm. A small merge, mly_age_tab, sits
between mly_ctxm and mly_ftab. It passes the requests of mly_ctxm first and puts a walk
(``FOP_WALK``, tag below eight) in a cycle without one. A walk once offered stays on the port until
it is taken. Answers whose ``op`` is ``FOP_WALK`` go to mly_age, all others to mly_ctxm, so mly_ctxm
never sees a walk and its answers are held up only while mly_ftab waits on mly_ctxm itself.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``o_walk_valid``, ``i_walk_ready``, ``o_walk_bucket`` (``bucket_t``), ``o_walk_tag``
     - age to table
     - a ``FOP_WALK`` of one bucket
   * - ``i_walk_rsp_valid``, ``o_walk_rsp_ready``, ``i_walk_rsp`` (``ftab_rsp_t``)
     - table to age
     - one ``FST_HIT`` per valid way that is not bad (way, record), then ``FST_DONE``, or
       ``FST_RD_ERR`` as the last answer of a walk whose read failed

mly_age keeps at most eight walks in flight and has room for every answer they can bring, so it
takes each answer in the cycle it is offered. mly_ftab orders a walk with the other operations on
its bucket like any read. The answers of one walk come in order, and those of different walks in any
order. Read errors of walks count in ``CNT_MEM_RD_ERR`` like those of lookups.

The walk does not read the context cache. The commands it sends are a superset of those needed (see
*Aging* in the interface specification), because a stale table copy has an older ``last_seen``.

Age and flush control (mly_csr and mly_host to mly_age)
-------------------------------------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``i_flush_start``
     - csr to age
     - one-cycle pulse of ``CTRL.FLUSH_START``
   * - ``o_flush_busy``
     - age to csr
     - ``STATUS.FLUSH_BUSY``
   * - ``i_host_flush_valid``, ``o_host_flush_ready``, ``i_host_flush_tag``
     - host to age
     - a host flush command; taken when no host flush waits for its pass
   * - ``o_host_done_valid``, ``i_host_done_ready``, ``o_host_done_tag``
     - age to host
     - the pass that served the host flush is over; mly_host sends the completion event
   * - ``i_time_valid[1:0]``, ``i_time[1:0]``
     - merge to age
     - timestamps of the descriptors mly_key takes from each parser
   * - ``o_now_ts``
     - age to host
     - the block's time, stamped on host commands

mly_host counts the host flush as a command waiting for its response from the last beat on, so the
completion event always has its reserved place in the event queue.

Age commands in the engines and mly_reasm
-----------------------------------------

A walk command is ``CMD_AGE`` (timeouts) or ``CMD_FLUSH`` (end whatever the age) with
``src = CSRC_AGE``, tag 0, the flow's key, and ``ts`` set when its bucket's answer was checked. It is
looked up by key like a host command and never inserts. Without a flow it goes to an engine as
``LOAD_UNTRACKED`` and is retired without an event. mly_key copies ``cmd.ts`` into ``pkt.ts``, so the
engine's ``now`` is ``pkt.ts >> time_shift`` for commands as for packets.

For ``CMD_AGE`` on a tracked flow the engine hands the command to mly_reasm for every direction
whose ``rsum.ooo_active`` is set, and mly_reasm applies the hole timeout to that direction as
*Aging* specifies, returning its records on the ordered return channel. The engine then decides the
closed and idle timeouts on the record as it stands after those items, in 32-bit serial arithmetic.
Ends with buffered data release it through mly_reasm first, as for a delete. mly_reasm counts
``CNT_HOLE_TIMEOUT``.

Flow-end events and their counters
----------------------------------

Every unit that ends a flow offers an ``EVT_FLOW_END`` event to mly_host. mly_host counts
``CNT_END_FIN`` to ``CNT_END_WRITE_ERR`` by the event's ``reason`` for every flow-end event it takes
from a source, whether the event enters the queue or is dropped. Several ends in one cycle are
queued in small per-reason accumulators and counted one per cycle each. The engines keep counting
``CNT_FLOW_END``.
