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

``mode`` (``frame_mode_t``) holds the modes that later units apply to the frame: ``default_action``,
``default_byte_limit``, ``overlap_last_wins``, ``pickup_en``, ``exc_malformed_en`` and
``exc_other_en``. The parser copies them from ``cfg`` when the frame's first beat is offered, as it
does ``dp_enable`` and ``csum_enforce``, and every unit behind it reads them from the descriptor. A
register write therefore applies to frames whose first beat is offered after it. A command's
descriptor carries zeros in ``mode``, because no mode applies to a command (an insert names its own
action).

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
``HO_DONE`` (the ACK that completes a handshake seen by mly_embr), and, when ``pkt.mode.pickup_en``
is set, for any TCP packet without SYN or RST. Commands pass through unchanged.

Context manager to flow table (mly_ctxm to mly_ftab)
----------------------------------------------------

Two request channels and two answer channels, each ``ftab_req_t`` or ``ftab_rsp_t`` with
valid/ready. Write-backs (``FOP_WRITE``) travel on the write-back channel (``i_wb_valid``,
``o_wb_ready``, ``i_wb``) and are answered on their own answer channel (``o_wb_rsp_valid``,
``i_wb_rsp_ready``, ``o_wb_rsp``). Every other operation travels on the request channel (``i_req``)
and is answered on ``o_rsp``. mly_ftab can take one request of each channel in the same cycle, so a
miss that evicts a dirty line costs no more issue cycles than a hit.

Order between the channels is arrival order, and a write-back taken in the same cycle as a request
counts as the earlier of the two. mly_ctxm never offers a request that reads a record while a
write-back of that record waits on the write-back channel, so a lookup always sees the latest copy
that left the context manager. ``tag`` is the requester's handle and comes back unchanged. Responses
may return in any order between buckets, and in request order for requests to one bucket. A ``FOP_WRITE`` never changes ``valid``, ``gen``,
``key`` or the displaced mark of the stored record, except at a place whose last write failed, where
it writes the whole record as sent. mly_ctxm takes every answer in the cycle it is offered. It
keeps a place for every answer it can have outstanding (two per in-flight entry, because a replace
answers twice), and it sends a write-back only while a failed one would find room. Answers to
write-backs and deletes therefore never wait behind answers that wait for engine room. mly_ftab in
turn never holds its request queue behind a busy bucket, so the two directions of the channel do
not depend on each other. Only a failed ``FOP_WRITE`` ends a flow. After a failed insert or replace the new flow goes on and its place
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
     - bucket, home_way, key, rec.last_seen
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
     - bucket, home_way, way, key, rec.last_seen
     - the old record first as an ``FST_DONE`` response with ``op = FOP_REPLACE`` when the way
       holds a flow, then ``FST_INSERTED`` with the way and the new record, or ``FST_WR_ERR``;
       ``FST_FULL`` when the way is bad
   * - ``FOP_WALK``
     - bucket
     - one ``FST_HIT`` per valid way (record and way), then ``FST_DONE``, or ``FST_RD_ERR`` when a
       read failed

A read error answers ``FST_RD_ERR``. ``bucket`` is the low ``cfg.table_log2`` bits of ``h1``, and
``home_way`` is ``h2[1:0]``. A new record written by an insert or a replace has ``valid``, ``key``,
``gen`` (the way's previous generation plus one), ``state = FST_OPEN``, ``first_seen`` and
``last_seen`` set to the request's ``rec.last_seen`` (the record time of the inserting descriptor)
and every other field zero. The record in the answer has both times zero, and the engine fills in
the rest on ``LOAD_NEW``. ``victim_order`` lists the four ways in replacement preference: closed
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
from the load. Commands arrive the same way with ``desc.kind = KIND_CMD``.

``CMD_VICTIM`` carries the victim record in ``rec`` with ``LOAD_RECORD``, and ``cmd.ts`` is the time
of the descriptor that replaced it. ``ecell`` is the cell of the entry whose insert replaced it. That
entry is still loading, so its cell and its mly_reasm slot are idle, and its own descriptors follow
with ``LOAD_NEW`` in the same engine queue, as the two flows of a port reuse do. The engine emits the
victim's flow-end event (``END_REPLACED``), sends ``ROP_END`` for the cell when the record has
reassembly state, and retires the command like any tracked descriptor, so the entry does not drain
before the victim's buffered data has been ended. With ``ROP_END`` the flow-end event waits in the
engine for the end item's ``RRET_RETIRE``, so it follows the gaps that mly_reasm returns for it, as
for every end through mly_reasm.

``CMD_WERR_END`` ends a flow whose write-back failed while no in-flight entry, cache line or the hold
register held a record of its place. It goes to the least loaded engine with ``LOAD_UNTRACKED`` and
the record the failed write carried, and the engine emits the flow-end event (``END_WRITE_ERR``) and
retires it with ``end_flow``.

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

Each engine has an ``rseg_t`` channel to mly_reasm and an ``rret_t`` channel back, both valid/ready.
mly_reasm takes at most one item per cycle from the four engines into its pipeline, and in the
same cycle at most one more into its park memory, where the items of a flow that waits for
segment memory wait in order. Its state for a flow is kept in the slot of the flow's in-flight
entry, ``{engine, ecell}``.

.. list-table::
   :header-rows: 1

   * - ``rseg_t`` field
     - meaning
   * - ``op``
     - ``ROP_SEGMENT`` for a segment, a pure ACK or a notice, ``ROP_AGE`` to check the hole
       timeout of both directions at ``desc.pkt.ts``, ``ROP_EVICT`` to abandon every hole of both
       directions, ``ROP_END`` when the flow has ended
   * - ``ecell``, ``flow_id``
     - the flow's cell and ID
   * - ``dir``, ``rdir``
     - the packet's ``dir`` and its record direction ``d``
   * - ``desc``
     - the descriptor, with ``pl_len`` zero and FIN clear for a pure ACK or notice, and FIN set only
       when it is in the window. mly_reasm trims overlaps by its ``pkt.mode.overlap_last_wins``.
   * - ``rcv_nxt``, ``wrap``, ``isn``
     - direction ``d`` after the engine's decision
   * - ``reverse``
     - ``rcv_nxt``, ``wrap`` and ``isn`` of direction ``!d``
   * - ``fresh``
     - the segment set ``ooo_active`` of direction ``d``, which was clear before it
   * - ``rrec_valid``, ``rrec_block``
     - the flow record's pointer to its reassembly record
   * - ``no_retire``
     - with ``ROP_END`` only: the item gets no ``RRET_RETIRE``, because the item behind it (the
       first segment of the flow that reuses the ports) retires the dispatch

A segment with payload or FIN counts in ``sent_count`` of direction ``d``, and a pure ACK or
notice counts in that of ``!d``. ``ROP_AGE``, ``ROP_EVICT`` and ``ROP_END`` count in neither.
mly_reasm counts ``processed`` per direction by the same rule, restarting at one on a ``fresh``
segment, so a hand-back carries the number of items of that direction it has handled. The
acknowledgment of every ``ROP_SEGMENT`` item with ``flags.ack`` applies to the holes of direction
``!d``: every hole whose end ``desc.pkt.ack`` reaches is abandoned, and an acknowledgment inside the
lowest hole left sends a gap up to it and moves ``rcv_nxt`` there.

Every item that mly_reasm produces for a flow returns on the owning engine's channel, in the order
mly_reasm decided it. Items of one flow are decided in the order they were sent. Items of different
flows return in the order they finish, which can differ from the order they were sent, because the
items of a flow that waits are parked while other flows go on. Each received item gets exactly one
``RRET_RETIRE``, after every other return item that it caused, except an item with ``no_retire``
set, which gets none. Every return item carries in ``odesc.hdr.flow_id`` the flow ID of the item
that caused it, so the engine can tell the returns of a flow that ended in the cell from those of the
flow that holds it now.

.. list-table::
   :header-rows: 1

   * - ``rret_t`` kind
     - fields used
     - effect in the engine
   * - ``RRET_OUTPUT``
     - ``dir``, ``odesc``, ``release_start``
     - queued like an in-order record, with the same full-queue handling. ``flags.fin`` is set on
       the record that carries the last byte before a buffered FIN. A FIN that comes alone at
       ``rcv_nxt`` makes no record, as in order, and only the summary's ``fin`` reports it.
       ``release_start`` is set on the first record of each part of an item that returns records,
       so an item taken in two parts can have two.
   * - ``RRET_SUMMARY``
     - ``dir``, ``rcv_nxt``, ``wrap``, ``rsum``, ``fin``, ``anomalies``, ``rrec_valid``,
       ``rrec_block``, ``odesc.hdr.flow_id``, ``ooo_segment``
     - sets ``rcv_nxt``, ``wrap``, ``range_count``, ``hole_end``, ``blocks`` and ``at_quota`` of
       the direction, sets its ``fin`` and the flow state as an in-order FIN does when ``fin`` is
       set, ORs ``anomalies`` into the record and copies ``rrec_valid`` and ``rrec_block``. It
       counts ``CNT_OOO_SEGMENTS`` when ``ooo_segment`` is set, whatever the generation
   * - ``RRET_HANDBACK``
     - as the summary, and ``processed``
     - when ``processed`` equals ``sent_count``, as the summary, and clears ``ooo_active`` and
       ``sent_count``. Otherwise only ``anomalies``, ``rrec_valid`` and ``rrec_block`` apply.
   * - ``RRET_RETIRE``
     - ``odesc.free_frame``, ``odesc.store_cell``, ``odesc.hdr.flow_id``
     - a retire of the cell with its current record

The engine keeps sending a direction's segments to mly_reasm until the hand-back arrives, so a
segment sent after a release may find no hole there. mly_reasm therefore decides which
``ROP_SEGMENT`` items count in ``CNT_OOO_SEGMENTS``, by the rule of the interface specification,
and marks the summary of each such item with ``ooo_segment``. An item counts when its data
segment finds ranges in its direction or starts above ``rcv_nxt`` (and is not trimmed whole), or
when its acknowledgment passes ``rcv_nxt`` of a direction that holds ranges. An item of two parts
has one summary, on the part that carries the retire, and it counts once. A data segment whose
bytes all lie before ``rcv_nxt`` counts in ``CNT_RETRANS_TRIM``, which mly_reasm increments
itself.

The engine sends ``ROP_AGE`` for a ``CMD_AGE`` that does not end a flow with ``ooo_active`` in a
direction, ``ROP_EVICT`` for every ``CMD_EVICT`` of a live flow, and ``ROP_END`` for every end of a
live flow whose record has ``rrec_valid`` or ``ooo_active`` set. The retires of these items come back
from mly_reasm. ``ROP_EVICT`` and ``ROP_END`` abandon every hole of both directions, so the buffered
data is delivered behind gap records before the flow's end, and every block of the flow is freed.
A segment whose bytes are copied into segment blocks gets its ``RRET_RETIRE``, with ``free_frame``
set and ``store_cell`` of its frame, once the copies are answered. That retire may come after
return items of later segments of the flow. No retire is kept for buffered bytes, so a flow that
holds them drains like any other, and its reassembly record is written back at the drain (see
*Out-of-order path to context manager (drain)*).
Released bytes come as ``OSRC_SEGMENT`` records, one per 256-byte slice piece, and the record that
ends the use of a block has ``free_frame`` set, so mly_out returns the block after reading it.
When the engine skips an ``RRET_OUTPUT`` record from the packet store for a full queue, it still
frees the record's frame, by setting ``free_frame`` on the ``RRET_RETIRE`` of the same frame that
follows it. Only the last record taken from one frame has ``free_frame`` set. When it skips an
``OSRC_SEGMENT`` record with ``free_frame``, it returns the block with a free-only descriptor to
mly_out (see *Engines to output*), within a limit per queue.

Out-of-order share (mly_reasm to the engines and mly_csr)
---------------------------------------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``o_share_full``
     - mly_reasm to engines
     - registered; high while the flows with a waiting item reach ``cfg.ooo_share_entries`` or the
       packet-store cells of waiting and parked items reach ``cfg.ooo_share_cells``
   * - ``o_held_entries[8:0]``, ``o_held_cells[10:0]``
     - mly_reasm to mly_csr
     - the two counts, read in ``OOO_HELD``

An item waits from the pass that sends it to a record load, an allocation or a compare until the
pass that sends it to none of them, and a parked item holds its frame until it is taken from the
park memory. A frame counts ``ceil(frame_len / 64)`` cells.

Out-of-order path to context manager (drain)
--------------------------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``i_drain_valid``, ``o_drain_ready``, ``i_drain_slot``
     - mly_ctxm to mly_reasm
     - the in-flight entry ``{engine, ecell}`` starts draining, sent once per drain when its last
       reference has retired
   * - ``o_drain_done_valid``, ``i_drain_done_ready``, ``o_drain_done_slot``,
       ``o_drain_done_lost``
     - mly_reasm to mly_ctxm
     - the reassembly state of that entry is written back, one answer per drain, in any order

mly_ctxm frees an in-flight entry only after it has taken ``o_drain_done_valid`` for that slot and
its own write-back of the flow record is complete. It writes the flow record back only after the
drain answer, and when ``o_drain_done_lost`` is set it clears ``rrec_valid`` and the out-of-order
summary of both directions in the record it writes, because the reassembly record could not be
written (see the memory errors of the interface specification). mly_reasm answers at once for a slot
that holds no reassembly record, and otherwise once the record's write has been answered. A slot
is not used again before its answer is taken.

Engines to output (mly_tcpt to mly_out)
---------------------------------------

``odesc_t`` per engine, valid/ready, and ``o_queue_full`` and ``o_queue_pace`` (one bit per queue
each) back. Each engine has
one reserved slot in every queue, so a descriptor for a queue whose bit is low is accepted at once. An
engine never offers a data or header record to a queue whose bit is high. It records a pending gap in
the flow's direction summary instead, and a single gap record covering the skipped bytes goes out ahead
of that direction's next record that finds room, or with the flow's end. ``h2_low`` selects the queue
as ``(h2_low * cfg.queue_count) >> 16``. ``src``, ``store_cell``, ``byte_offset`` and ``hdr.len`` say
where the payload is, with ``byte_offset`` below 2,048 and ``len`` at most 2,048. ``free_frame`` tells
mly_out to free the frame after its last beat.

A free-only descriptor (``src = OSRC_FREE``, ``free_frame`` set, ``len`` zero) carries no record. It
names a segment block whose last record the engine skipped for a full queue, goes into that queue
like a record, and returns the block to mly_sbuf when it reaches the head. An engine sends at most
two of them to a queue while the queue's bit stays high, so that with its late records they fit
the room kept above the fill mark.

An engine decides a record a few cycles before it offers it, so it may still offer up to twelve
records that it decided before a queue's bit rose. mly_out accepts every descriptor within a bounded
number of cycles, and keeps ``4 * 12`` entries of each 64-entry queue above the fill mark for these
late records. ``cfg.queue_count`` changes only while mly_out is idle.

``o_queue_pace`` paces the records that mly_reasm returns. It is high while the queue holds at least
one record and no fewer than its fill mark less 8 (``PACE_ROOM``), unless the queue's head record
has found no credit for 64 cycles (``STOP_CYCLES``). An engine does not take an ``RRET_OUTPUT`` item
while the bit of its queue is high, so a long release leaves at the pace of the stream and stays
below the fill mark while the host returns credits. The item waits on the return channel, so the
return items behind it on that engine wait too, and a long release holds them up for as long as its
records take to leave on the stream. A queue whose consumer has stopped drops the bit after 64
cycles, and released records then meet ``o_queue_full`` like any other record, so a stopped
consumer holds up an engine for those 64 cycles once per stop and never longer.

Packet-store and segment-memory reads are answered in request order, at least one cycle after the
request, with the tag echoed and no back-pressure on the response.

Output to packet store and segment memory
-----------------------------------------

mly_out reads frames through ``ps_rd_req_t``/``ps_rd_rsp_t`` (a run of beats of one frame, streamed
back in order, one beat per cycle) and frees them with ``ps_free_t``. Segment-memory blocks are read
through mly_sbuf with the same shape of request:

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``o_sb_req_valid``, ``i_sb_req_ready``, ``o_sb_req`` (``ps_rd_req_t``)
     - out to sbuf
     - ``beats`` lines from line ``first_beat`` of one block, ``first_beat + beats`` at most 4
   * - ``o_sb_req_block``
     - out to sbuf
     - the block
   * - ``o_sb_req_free``
     - out to sbuf
     - the block is free once this read is answered
   * - ``i_sb_rsp_valid``, ``i_sb_rsp`` (``ps_rd_rsp_t``)
     - sbuf to out
     - the read data in request order, no back-pressure
   * - ``i_sb_rsp_err``
     - sbuf to out
     - the beat was answered with an error and its bytes are not the block's

For an ``OSRC_SEGMENT`` record, ``block`` names the block and ``byte_offset`` the first byte inside
it, and the record must end inside the block, so mly_out reads it in one request. ``free_frame`` on
such a record returns the block instead of a packet-store frame, and the record must then carry at
least one byte, because a record without a read cannot return a block. mly_out sets
``o_sb_req_free`` on that record's read, and mly_sbuf puts the block back into the pool once the
read is answered. A free-only descriptor (``src = OSRC_FREE``) returns ``block`` the same way with
a one-line read of it and sends no record. It waits in its queue behind the records accepted
before it and needs no credit.

mly_out sends a segment read only when its buffer has room for the whole answer, and starts the
record only once every beat of it has arrived, so an error is known before the header goes out. A
record with an error on any beat goes out as a one-beat gap record with the same header apart from
``rtype``, its beats are dropped, and the beats charged for it beyond the one sent go back to the
queue's credit. Its block is freed as usual.

Out-of-order path to segment buffer (mly_reasm to mly_sbuf)
-----------------------------------------------------------

Requests ``sb_req_t`` (``i_rq_valid``, ``o_rq_ready``, ``i_rq``) and responses ``sb_rsp_t``
(``o_rs_valid``, ``i_rs_ready``, ``o_rs``), valid/ready both ways, one of each per cycle. ``tag``
comes back unchanged. Allocations are answered in request order, and so are reads, but the kinds
are merged in any order. Every answer has its place reserved inside mly_sbuf, so ``i_rs_ready`` may be
tied high.

.. list-table::
   :header-rows: 1

   * - op
     - request fields used
     - response
   * - ``SB_ALLOC``
     - ``tag``, ``held``, ``src_ipv6``, ``src_addr``, ``record``, ``chained``, and ``owner`` when
       ``record`` is set
     - one, within a fixed number of cycles and never waiting for memory: ``SBS_OK`` with ``block``
       and ``prefix``, or ``SBS_FLOW_QUOTA``, ``SBS_PREFIX_QUOTA``, ``SBS_NO_BLOCK``
   * - ``SB_FREE``
     - ``block``, ``src_ipv6``, ``src_addr``, ``handoff``, ``keep_charge``
     - none
   * - ``SB_READ``
     - ``tag``, ``block``, ``line``, ``count``
     - ``count + 1`` responses, one per line in order, ``last`` on the final one, ``SBS_OK`` or
       ``SBS_ERR`` each
   * - ``SB_WRITE``
     - ``tag``, ``block``, ``line``, ``count``, ``data``, ``strb``, ``last``
     - one, ``SBS_OK`` or ``SBS_ERR``, once memory has answered
   * - ``SB_WRITE_PS``
     - ``tag``, ``block``, ``offset``, ``len``, ``store_cell``, ``byte_offset``
     - one, ``SBS_OK`` or ``SBS_ERR``, once memory has answered
   * - ``SB_COMPARE``
     - ``tag``, ``block``, ``offset``, ``len``, ``store_cell``, ``byte_offset``
     - one, ``SBS_OK`` with ``differ``, ``diff_first`` and ``diff_last``, or ``SBS_ERR``

``held`` is the number of blocks the flow holds, its reassembly record included, and the
allocation is refused with ``SBS_FLOW_QUOTA`` when it is ``cfg.quota_flow`` or more. ``src_addr`` is
the sender of the bytes the block will hold and selects the prefix counter (its index comes back in
``prefix`` for information). An allocation with ``record`` set is the flow's reassembly record, and
its ``owner`` (key and flow ID) enters the eviction list. An allocation with ``chained`` set belongs
to the same set as the allocation before it, and its refusal is not counted when an earlier
allocation of the set was refused. mly_reasm sets it on every allocation of a segment but the
first. ``SB_FREE`` must carry the same source as
its allocation, and gives the quota back at once. With ``keep_charge`` set it gives nothing back and
the source is not used. mly_reasm sets it only for a reassembly record that it could not read,
because only the record names the sender charged for it. With ``handoff`` clear the block returns to the pool after
every write to it that was accepted earlier has been answered. With ``handoff`` set the block has
gone to mly_out in a released record, and mly_out frees it after its last read.

An ``SB_WRITE`` of ``count + 1`` lines is sent as that many requests with ascending ``line``, the
same ``count`` in each, and ``last`` on the final one. ``SB_WRITE_PS`` copies ``len`` bytes (1 to
256) from byte ``byte_offset`` of the packet-store frame at ``store_cell`` to byte ``offset`` of the
block, with ``offset + len`` at most 256, and leaves the other bytes of the block as they were.
``SB_COMPARE`` takes the same fields and compares those frame bytes with the block's bytes at the
same place. ``diff_first`` and ``diff_last`` are the first and last differing bytes counted from the
start of the piece (0 is the byte at ``offset``). The frame is no longer read once a copy or compare
is answered.

A read returns every write to its lines whose request was accepted before it, and two writes of one
line are applied in the order their requests were accepted. A compare reads the block like a read.
A read or compare that covers a line whose write answered ``SBS_ERR`` is answered with ``SBS_ERR``
on every line, and so is a mly_out read of such a line, until the block has gone back to the pool.
mly_reasm never writes or frees a block while one of its own reads or compares of that block is
unanswered, and never writes a block after freeing it.

Segment buffer to context manager (eviction)
--------------------------------------------

``o_evict_valid``, ``i_evict_ready``, ``o_evict`` (``icmd_t``). While fewer than ``cfg.low_water``
blocks are free, mly_sbuf takes the oldest entry of its eviction list and sends a command with
``op = CMD_EVICT``, ``src = CSRC_SBUF``, ``tag = 0``, the owner's key, ``loc_valid`` with the
owner's bucket and way, and ``ts`` set to the block's time (``i_now_ts``) when the entry was read
back. It is the second internal command source of mly_host, after the age walk, so it joins the
host commands in front of mly_key, which takes one command stream. The command reaches the flow's
current context like any other, and the engine passes it to mly_reasm, which abandons the flow's
holes as gap records and frees or hands off its blocks. A command whose flow no longer holds
buffered data, or no longer exists, does nothing and sends no event.

Segment buffer to registers (mly_sbuf to mly_csr)
-------------------------------------------------

``o_free_blocks`` (``i_free_blocks`` of mly_csr, ``BLOCK_W`` bits) is the number of free blocks, and
``o_cnt_inc`` counts ``CNT_SEG_ALLOC_FAIL``, ``CNT_SEG_FLOW_QUOTA``, ``CNT_SEG_PREFIX_QUOTA``,
``CNT_SEG_RD_ERR`` and ``CNT_SEG_WR_ERR``. ``CNT_SEG_EVICT`` is counted by mly_reasm when an
eviction command finds buffered data.

Packet store to segment buffer
------------------------------

mly_pstore has a second read port for mly_sbuf, of the same shape as mly_out's, and the two readers
take turns per request. mly_sbuf asks only for data it has room for.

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

mly_age keeps at most 32 walks in flight and has room for every answer they can bring, so it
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
     - one-cycle pulse of ``CTRL.FLUSH_START``, in the write's access phase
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
   * - ``i_evt_room`` (6 bits)
     - host to age
     - places left in the event queue for events other than responses, registered

mly_host counts the host flush as a command waiting for its response from the last beat on, so the
completion event always has its reserved place in the event queue.

``i_evt_room`` is the number of events other than responses that the queue would still take one
after the other before it drops, 24 minus the queued events and the responses still owed, and never
below 0. It is registered and exact for the cycle it is seen in. mly_age offers a flush command only
while the flush commands that may still bring a flow-end event, the one being sent included, number
fewer than that room. A command stops counting when it is dispatched untracked or when its marked
engine cell retires, which is after its flow-end event was taken (see *Flush end* in *Age walk and
flush*). With only flush events arriving, the queue then never reaches the drop point, whatever the
host's pace.

``o_flush_busy`` is high in the cycle after an ``i_flush_start`` pulse and in every cycle that
mly_host offers a host flush, so a STATUS read whose setup phase follows the start sees it.

Age commands in the engines and mly_reasm
-----------------------------------------

A walk command is ``CMD_AGE`` (timeouts) or ``CMD_FLUSH`` (end whatever the age) with
``src = CSRC_AGE``, tag 0, the flow's key, and ``ts`` set as it leaves mly_age. It is
looked up by key like a host command and never inserts. Without a flow it goes to an engine as
``LOAD_UNTRACKED`` and is retired without an event. mly_key copies ``cmd.ts`` into ``pkt.ts``, so the
engine's ``now`` is ``pkt.ts >> time_shift`` for commands as for packets.

For ``CMD_AGE`` on a tracked flow the engine hands the command to mly_reasm for every direction
whose ``rsum.ooo_active`` is set, and mly_reasm applies the hole timeout to that direction as
*Aging* specifies, returning its records on the ordered return channel. The engine then decides the
closed and idle timeouts on the record as it stands after those items, in 32-bit serial arithmetic.
Ends with buffered data release it through mly_reasm first, as for a delete. mly_reasm counts
``CNT_HOLE_EXPIRED``.

Flow-end events and their counters
----------------------------------

Every unit that ends a flow offers an ``EVT_FLOW_END`` event to mly_host. mly_host counts
``CNT_END_FIN`` to ``CNT_END_WRITE_ERR`` by the event's ``reason`` for every flow-end event it takes
from a source, whether the event enters the queue or is dropped. Several ends in one cycle are
queued in small per-reason accumulators and counted one per cycle each. The engines keep counting
``CNT_FLOW_END``.
