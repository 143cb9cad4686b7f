TCP engine (mly_tcpt)
=====================

Each of the four engines holds the live flow records of its 64 cells and takes one item per cycle:
a dispatch from mly_ctxm or an item returned by mly_reasm. The item reads its cell, its new record
is decided and written back one cycle later, its output records, events, segment and retire are
built in the cycle after that, and then they are queued toward mly_out, the host event stream,
mly_reasm and the retire channel. A same-flow item in the next cycle takes the record just written
by forwarding, so back-to-back segments of one flow never stall.

An engine is the only writer of a live record. It tracks per direction the initial sequence number,
``rcv_nxt``, the 64-bit stream offset, the highest ACK and the scaled window, in 32-bit
serial-number arithmetic. In-order TCP data and all UDP datagrams are emitted at once as data
records that point into the packet store. Everything else of a direction with a hole goes to
mly_reasm, whose output comes back through the engine on one ordered channel.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``mly_tcpt``
     - input arbitration, cell RAM and side state, forwarding, counts of items out at mly_reasm,
       notice counts, owed frames and forced records
   * - ``mly_tcpt_ends``
     - end slots of flows that ended with their stream incomplete, and their flush requests (see
       End slots)
   * - ``mly_tcpt_queue``
     - queue stage: result queues, retire gate, counter increments and skip reports
   * - ``mly_tcpt_core``
     - decision for packets of tracked flows, one copy in the decide stage and one in the build
       stage (``BUILD``, see Pipeline)
   * - ``mly_tcpt_ctl``
     - decision for commands, descriptors without a flow context, returned items and slot
       flushes, in the same two copies
   * - ``mly_tcpt_pkg``
     - internal types and the record builders shared by the two decision modules

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_cfg``
     - in
     - uses ``queue_count``, ``time_shift``, ``idle_timeout``, ``closed_timeout`` and
       ``h2_key``. The modes of a packet come from its descriptor (``desc.pkt.mode``)
   * - ``i_disp_valid``, ``o_disp_ready``, ``i_disp`` (``dispatch_t``)
     - in, out, in
     - dispatch from mly_ctxm
   * - ``o_ret_valid``, ``i_ret_ready``, ``o_ret`` (``retire_t``)
     - out, in, out
     - retire toward mly_ctxm
   * - ``o_od_valid``, ``i_od_ready``, ``o_od`` (``odesc_t``)
     - out, in, out
     - output descriptors toward mly_out
   * - ``i_queue_full[16]``
     - in
     - fill flags of the output queues
   * - ``i_queue_pace[16]``
     - in
     - pacing flags of the output queues, for records returned by mly_reasm
   * - ``o_rseg_valid``, ``i_rseg_ready``, ``o_rseg`` (``rseg_t``)
     - out, in, out
     - segments for the out-of-order path
   * - ``i_rret_valid``, ``o_rret_ready``, ``i_rret`` (``rret_t``)
     - in, out, in
     - ordered return channel from mly_reasm
   * - ``o_evt_valid``, ``i_evt_ready``, ``o_evt`` (``event_t``)
     - out, in, out
     - host events
   * - ``o_cnt_inc``
     - out
     - counter increments, registered
   * - ``o_skip_valid``, ``o_skip_queue``, ``o_skip_bytes``
     - out
     - skip report toward mly_out, registered (see Queue-overflow reports)

The parameter ``ENGINE`` only names the instance in assertion messages. ``OD_DEPTH`` (2),
``EV_DEPTH`` (4), ``RSEG_DEPTH`` (4) and ``RET_DEPTH`` (3) size the result queues. The record queue
is kept short on purpose, because every record in it was decided against an older queue flag (see
the limitations).

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - accept
     - picks a dispatch or a return item, starts the cell RAM read, computes the record time
       (``ts >> time_shift``), the queue ``(h2_low * queue_count) >> 16`` (queue 0 for a malformed
       frame) and the sums of packet fields that the decision needs (``seq + pl_len``, the same
       plus one, ``seq - 1``, ``ack - 1`` and both handshake ISNs plus one), and whether the
       item's cell is the one the write register will hold
   * - decide
     - selects the record (from the dispatch on ``LOAD_RECORD`` and ``LOAD_NEW``, from the last
       write when the cell matches, otherwise from the RAM), reads ``i_queue_full`` of the item's
       queue, decides the new record, writes the cell back and registers its compares and sums
   * - build
     - builds the item's records, events, segment, retire and skip report from the registered
       record, item, compares and sums of the decide stage
   * - queue
     - pushes the item's records (one per cycle), events, segment and retire into their queues

The cell records (64 x 1,024 bits) sit in ``mly_ram_1r1w``. A read in the same cycle as a write to
the same cell returns the old record, so the decide stage takes the record from a register that
holds the last write whenever the cells match. That register always holds the newest copy of the
cell it names, so forwarding is correct even while the pipeline is stalled. The side state of a
cell (bucket, way and the low 16 bits of H2) is kept in flops and written on ``LOAD_RECORD`` and
``LOAD_NEW``. Items from mly_reasm take their flow location from it, and their queue too, except
that a returned record (``RRET_OUTPUT``) uses its own ``odesc.h2_low``.

The loop from the record register through the decision back into the register must fit in one
cycle, so we keep it down to one serial subtraction and a few multiplexer levels. The compares
of a segment (``rel``, the window tests, the FIN window, the ACK against ``hi_ack`` and against
the reverse ``rcv_nxt``, the hole end, the byte limit and the carry into ``wrap``) are made three
times side by side: against the record as read, against the same record with the segment's
direction started, and against a new flow's record. The late signals of the flow's case (port
reuse, ``started``, ``LOAD_NEW``) only pick one set. Counter sums (``pkts + 1``, ``bytes +
pl_len``, and ``rcv_nxt + pl_len`` for UDP) are likewise made from the record as read. Sums of
packet fields are made in the accept stage, and the forwarding match of the next item is found in
the accept stage too, against the cell that the write register will hold.

Some of those tests use one subtraction where two in a row would be the obvious form:

.. list-table::
   :header-rows: 1

   * - test
     - form
   * - in window, ``seq - rcv_nxt < W``
     - ``u = seq - rcv_nxt - W`` in 35 bits. Without a borrow of ``seq - rcv_nxt`` the segment is
       in the window when ``u`` is negative, with a borrow when ``u`` lies in ``[-2^33, -2^32)``
       (pattern ``110`` in the top three bits)
   * - offset at the byte limit, ``{wrap, rcv_nxt - isn - 1} >= limit``
     - ``wrap != 0``, or ``u = rcv_nxt - isn - 1 - limit`` in 35 bits is not negative when
       ``rcv_nxt > isn``, and at least ``-2^32`` otherwise
   * - carry into ``wrap`` for an advance ``a``
     - ``a > isn - rcv_nxt``, compared in the low 17 bits while bits 31 to 17 of ``isn - rcv_nxt``
       must be zero, because ``a`` is never above 2^16 + 1. Both advances (with and without the
       FIN) are tried and the FIN test picks one.
   * - age command past a timeout, ``now - last_seen > T``
     - as the byte limit, with a negative ``now - last_seen`` counting as zero

The decide copy passes its compares and sums to the build stage in a register (``tpre_t``): the
compare set of the flow's case, the port-reuse decision, the bytes still to deliver, the trim, the
stream offset of ``rcv_nxt``, the room below the byte limit, the length of a pending gap up to the
segment, and per direction the length and end offset of a final gap. The build copy takes those
instead of computing them, and takes the counters and the positions it sends to mly_reasm from
the record that the decide stage wrote, so no compare and no long subtraction is made twice. What
is left in the build stage is one 32-bit subtraction for the offset of a gap record (with the upper
word from a decrement beside it) and the length cut of a bypass record. The record of the build
copy must equal the one written, and an assertion checks that.

The queue flag is read in the decide stage rather than on acceptance, so that records decided
against an old flag are at most those of the build and queue stages and the record queue. The
queue stage holds an item until all its results are in their queues. It stalls the build stage
while it has more than one record left, or while a queue is full, and the earlier stages move only
when the stage after them does. ``o_disp_ready`` is therefore low while the results back up, and
also in a cycle given to the return channel. When both inputs wait, the return channel wins every
other cycle.

A returned record (``RRET_OUTPUT``) is not taken while ``i_queue_pace`` of its queue is high. We
look the queue up from the waiting item's ``h2_low`` in a register and take the record one cycle
later at the earliest, so the flag and the multiply stay off the ready path. Other return items
never wait for the flag. A released range therefore leaves at the pace of its queue, and the
return items behind it on this engine wait with it (see *Engines to output* in the unit
boundaries).

A dispatch is taken only while the segment queue has room for one segment from it and from every
dispatch still in the decide, build and queue stages (the first two counted whether or not they will
send one, and a port reuse that sends two items counted twice once it has been decided). Without
that rule the queue stage could wait on mly_reasm, which stops taking segments while this engine
leaves its return items waiting, and both would hang. While there is no room the return channel
takes every cycle. Four entries keep the rate at one dispatch per cycle when every dispatch goes to
mly_reasm.

Latency
~~~~~~~

A dispatch accepted in cycle *c* that produces one record shows it on ``o_od_valid`` in cycle
*c* + 4, and each further record of the same item follows one cycle later. The retire of that
dispatch is offered at the earliest one cycle after its last record and event were accepted. The
``latency`` run of the unit testbench prints the cycles from the dispatch handshake to the record
handshake with ``i_od_ready`` held high, and the ``b2b`` run fails unless dispatches are taken at
one per cycle while nothing pushes back.

Flow state
----------

Record direction ``d`` is 0 for the initiator-to-responder direction, ``d = desc.dir ^
rec.init_dir``. The stream offset of ``rcv_nxt`` is ``{wrap, rcv_nxt - isn - 1}`` (48 significant
bits, upper 16 bits zero), so the first payload byte after the SYN has offset 0. ``wrap`` counts
the times ``rcv_nxt - isn - 1`` has wrapped. For example, with ``isn = 0xffffff00`` the first byte
has sequence number ``0xffffff01`` and offset 0, and sequence number ``0x00000001`` has offset
256.

A new record (``LOAD_NEW``, or a port reuse) is started as follows. Every new record gets
``state = FST_OPEN``, ``action = pkt.mode.default_action``, ``byte_limit =
pkt.mode.default_byte_limit``, ``first_seen = last_seen`` = the record time, and both windows at
``0xffff``. The modes are those the frame entered the block under, so a ``MODE`` write that falls
between the frame's first beat and its dispatch does not change them.

.. list-table::
   :header-rows: 1

   * - case
     - initial state
   * - UDP
     - ``init_dir`` = the datagram's ``dir``, ``isn = 0xffffffff`` and ``rcv_nxt = 0`` both ways,
       so ``rcv_nxt`` is the running byte count
   * - TCP, ``ho.state == HO_DONE``
     - ``init_dir = ho.init_dir``, ISNs from the note, ``rcv_nxt = isn + 1``, ``hi_ack`` = the
       other side's ``isn + 1``, ``wscale`` from the note when ``ho.ws_ok``, else 0
   * - TCP, mid-stream pickup
     - ``pickup = 1``, ``init_dir`` = the packet's ``dir``, direction 0 from ``seq`` (``isn =
       seq - 1``, ``rcv_nxt = seq``), direction 1 from ``ack`` when the ACK flag is set, else
       not started, ``wscale = 14``
   * - ``CMD_INSERT``
     - ``pickup = 1``, ``init_dir = 0``, both TCP directions not started, action and limit from
       the command

A direction that is not started has ``started = 0`` and ``wscale = 14``. Its first segment (other
than SYN) starts it with ``isn = seq - 1``, ``rcv_nxt = seq`` and ``started = 1``. Window checks
against it use scale 14. Every segment that is not out of window sets the sender's
``window`` and raises its ``hi_ack`` when the ACK flag is set and ``ack`` is ahead. Every packet of
a tracked flow counts in ``pkts`` and ``bytes`` of its direction and sets ``last_seen``.

Segments
--------

For a TCP segment with sequence number ``seq`` and payload length ``len`` in direction ``d``, let
``rel = seq - dirs[d].rcv_nxt`` and ``W = dirs[!d].window << dirs[!d].wscale`` (the receiver's
scaled window). The segment is *behind* when ``rel`` is negative, *ahead* when it is positive and
*in window* when ``rel == 0`` or ``rel < W`` (unsigned). A FIN has its own sequence number
``seq + len`` and is in window when ``rel + len`` is 0 or below ``W``, measured against
``rcv_nxt`` and ``W`` as they were before the segment. The first matching row decides.

.. list-table::
   :header-rows: 1

   * - condition
     - result
   * - SYN set
     - frame freed, nothing else
   * - RST set
     - in window: the flow ends (``END_RST``, state ``FST_RESET``), else ``CNT_OOW_RST``
   * - payload or FIN, ahead and not in window
     - ``CNT_OOW_FIN`` when FIN is set, else ``CNT_OOW_DATA``
   * - payload at ``rcv_nxt`` while ``W = 0``
     - the same, because a closed window takes no payload
   * - FIN without payload, FIN not in window
     - ``CNT_OOW_FIN``
   * - payload, ends at or before ``rcv_nxt``, no FIN in window
     - ``CNT_RETRANS_TRIM``, frame freed
   * - payload, direction ``ooo_active`` with ``at_quota`` and a range, ``seq`` at or after
       ``hole_end``, no item of the cell out at mly_reasm (see Items out at mly_reasm)
     - ``CNT_QUOTA_DROP``, frame freed
   * - payload or FIN, direction ``ooo_active`` or ahead
     - to mly_reasm, ``ooo_active`` set, ``sent_count + 1``
   * - payload or FIN otherwise
     - in order: trimmed to start at ``rcv_nxt`` and delivered
   * - pure ACK past ``rcv_nxt`` of a reverse direction with ``ooo_active``
     - to mly_reasm, ``sent_count + 1`` of the reverse direction
   * - pure ACK otherwise
     - frame freed

Out-of-window segments change nothing but the packet counters, ``last_seen`` and the anomaly bit
of their class. A segment with payload whose FIN is not in window is handled by the rows above as
if it had no FIN, and the FIN only counts in ``CNT_OOW_FIN`` and sets ``ANOM_OOW_FIN``. The
engine clears such a FIN in the descriptor copy it sends to mly_reasm, so mly_reasm only sees
FINs in window. The window rule for RST and FIN, with ``rcv_nxt = 1000`` and ``W = 500``:

.. list-table::
   :header-rows: 1

   * - ``seq``
     - RST
     - FIN
   * - 999 (behind)
     - out of window
     - out of window
   * - 1000 (``rcv_nxt``)
     - accepted, also when ``W = 0``
     - accepted, delivered in order
   * - 1001 to 1499
     - accepted
     - accepted, goes to mly_reasm
   * - 1500 (right edge)
     - out of window
     - out of window
   * - 1501 and beyond
     - out of window
     - out of window

The FIN column holds for a FIN without payload. With payload the FIN sits at ``seq + len``. A
segment at 900 with 200 bytes and FIN overlaps 100 delivered bytes, delivers 1000 to 1099 with
``flags.fin`` and moves ``rcv_nxt`` to 1101. With 600 bytes its FIN falls on 1500, so bytes 1000
to 1499 are delivered and the FIN is counted as out of window. Sent again after its FIN was taken,
the 200-byte segment is trimmed whole and its FIN at 1100 is behind (``CNT_RETRANS_TRIM`` and
``CNT_OOW_FIN``). A segment at 980 with 20 bytes and FIN carries nothing new, but its FIN at 1000
is taken (and the segment counts in ``CNT_RETRANS_TRIM``).

An in-order delivery advances ``rcv_nxt`` to ``seq + len`` plus one for a FIN, and raises ``wrap``
when the offset wraps. A FIN delivered in order sets ``fin`` of its direction and the state to
``FST_HALF_CLOSED``, or ``FST_CLOSED`` when both directions have it. A UDP datagram is always in
order at ``seq = rcv_nxt``.

Output records
--------------

A data record from the packet store has ``src = OSRC_STORE``, ``store_cell`` of the frame,
``byte_offset = pl_offset + trim`` (trim being the bytes already delivered), ``hdr.len`` the bytes
delivered, ``hdr.offset`` the stream offset of the old ``rcv_nxt`` and ``free_frame`` set. Records
carry ``hdr.dir = d``, ``hdr.ts`` of the descriptor, ``flags.udp`` for UDP flows, ``flags.pickup``
for picked-up flows and ``flags.fin`` on the record of a segment whose FIN was delivered. The first
packet of a new flow is preceded by a zero-length ``REC_DATA`` with ``flags.flow_start`` and
``src = OSRC_NONE`` (not for ``ACT_DROP``).

When ``i_queue_full`` of the flow's queue was set at acceptance, a record with payload is not
made. Instead the direction gets ``sum.gap_pending`` with ``gap_start`` = the first skipped
sequence number (unless a gap is pending already), ``rcv_nxt`` advances as if the bytes were
delivered and ``CNT_QUEUE_SKIP`` counts. The next record of that direction that finds room is
preceded by one ``REC_GAP`` from ``gap_start`` up to its own start (``hdr.offset`` = its offset
minus the gap length). A header, exception or flow-start record for a full queue is dropped with
``CNT_QUEUE_SKIP``.

A flow that ends sends one final ``REC_GAP`` (``flags.flow_end``) per direction with a pending gap,
ahead of its flow-end event. If its queue is full then, nothing is sent. The record is kept with
``state = FST_ENDING`` and the reason in ``end_reason``, and the retire leaves without
``end_flow``. The next ``CMD_AGE``, ``CMD_DELETE`` or ``CMD_FLUSH`` retries. Packets of an ending or
ended flow are handled as untracked (``CNT_UNTRACKED``, and the untracked exception record when
``exc_other_en``).

Anomalies
~~~~~~~~~

Every time an item raises an anomaly flag that the flow's record did not hold, the engine queues
one ``EVT_ANOMALY`` with the flow ID and the newly raised flags in ``anomalies``, the other fields
zero. It comes ahead of a flow-end event of the same item. ``ANOM_GAP`` is raised when a gap record
is queued for the flow, including gaps returned by mly_reasm, and not when a gap is only recorded
as pending. ``ANOM_WRITE_ERR`` appears only in the flow-end event of ``END_WRITE_ERR`` and never
gets an anomaly event. For example, a port reuse of a flow that had no anomaly gives
``EVT_FLOW_END`` (``END_REUSED``) for the old flow and then ``EVT_ANOMALY`` with bit 7 for the
new one.

Actions
~~~~~~~

.. list-table::
   :header-rows: 1

   * - action
     - behaviour
   * - ``ACT_REASSEMBLE``
     - as above
   * - ``ACT_HEADERS``
     - every segment not out of window gives one ``REC_HEADER`` (``byte_offset = 0``,
       ``hdr.len = pl_offset``, offset of the old ``rcv_nxt``). State is tracked, nothing goes to
       mly_reasm.
   * - ``ACT_BYPASS``
     - as reassemble while the direction's offset is below ``byte_limit``, the record cut at the
       limit, then nothing but counters
   * - ``ACT_DROP``
     - state is tracked, nothing is emitted, ``CNT_ACTION_DROP`` per packet

Out-of-order path
-----------------

A segment for mly_reasm leaves as ``rseg_t`` with ``op = ROP_SEGMENT``, ``dir`` = the packet's
dir, ``rdir = d``, the direction's ``rcv_nxt``, ``wrap`` and ``isn`` after the decision, the same
three of direction ``!d`` in ``reverse``, and the record's ``rrec_valid`` and ``rrec_block``.
``fresh`` is set on the segment that sets ``ooo_active`` of a direction where it was clear. Its
retire comes back as ``RRET_RETIRE``, so the engine does not retire it. Note that a pure ACK counts
in ``sent_count`` of the reverse direction, whose hole it concerns.

Three more kinds of item go to mly_reasm, each with the positions of direction 0 and its retire
coming back from there. They count in no ``sent_count``.

.. list-table::
   :header-rows: 1

   * - item
     - sent for
   * - ``ROP_AGE``
     - a ``CMD_AGE`` that leaves a flow live with ``ooo_active`` in a direction
   * - ``ROP_EVICT``
     - every ``CMD_EVICT`` of a live flow
   * - ``ROP_END``
     - every end of a live flow by an RST or a command, when the record has ``rrec_valid`` or
       ``ooo_active`` in a direction

A hole is abandoned by any acknowledgment past its start, so a segment with payload or FIN whose
ACK passes ``rcv_nxt`` of a reverse direction with ``ooo_active`` tells mly_reasm as well. When
the segment goes there for its own bytes, it carries the ACK along and counts only in its own
direction, and mly_reasm applies the ACK of every segment it receives. When the engine settles
the segment itself (in order, trimmed or dropped for quota), its records, counters and state are
as above, and it also sends a *notice*: the segment with ``pl_len`` and FIN cleared, which
mly_reasm handles as a pure ACK, counted in ``sent_count`` of the reverse direction and in
``CNT_OOO_SEGMENTS``. The dispatch then retires through mly_reasm like a pure ACK, so the flow
stays live until the notice has been processed. As for pure ACKs, nothing is sent for out-of-window,
RST or SYN segments, for ``ACT_HEADERS`` and ``ACT_DROP``, or for ``ACT_BYPASS`` past the limit.

The retire of a pure ACK frees its frame, but the frame of a notice may be held by the data record
that the engine queued for it, which mly_out frees. The engine counts such notices per frame, in three
bits for each packet-store cell (``NOTICE_W``). An ``RRET_RETIRE`` with ``free_frame`` set whose
frame has a count above zero leaves with ``free_frame`` clear and takes one off the count. A retire
that frees nothing never takes a count. A notice whose frame the retire frees (trimmed, dropped for
quota, skipped for a full queue, or without payload) is not counted.

The count goes by frame alone, whatever the cell. mly_out can free a notice's frame while the
notice is still out, and the packet store can then hand the frame to a later packet, whose retire
from mly_reasm may come back before the notice's. That retire frees nothing, and the notice's
retire, which comes later, frees the frame in its place. A frame is thus freed once per use and
never before its last user is done. For example, a notice of flow A and a pure ACK of flow B both
name frame 900. B's retire comes back first and leaves with ``free_frame`` clear, and A's retire
then frees frame 900.

A count stops at seven (``NOTICE_MAX``). While a frame has seven notices out, dispatches wait at
the input and the return channel takes every cycle, so the dispatch in the decide stage always
finds room for its notice. The dispatch taken in the same cycle as the one that tops a frame can
top a second frame, so at most two are at the top. Every settled segment whose ACK passes a hole
therefore sends its notice, and mly_reasm abandons the hole with the same timestamp as for a
segment that went there for its bytes. A frame reaches seven only when the packet store hands it
out six more times, through its whole free list each time, while the first notice is still in
mly_reasm. Notices can wait there for thousands of cycles while its park memory is full, which is
why the count has three bits rather than two.

.. list-table::
   :header-rows: 1

   * - return item
     - effect
   * - ``RRET_OUTPUT``
     - ``odesc`` is queued like an in-order record, with the same full-queue and gap handling
       (the start sequence number is ``isn + 1 + hdr.offset[31:0]``)
   * - ``RRET_SUMMARY``
     - sets ``rcv_nxt``, ``wrap``, ``range_count``, ``hole_end``, ``blocks``, ``at_quota``, takes
       ``fin`` as an in-order FIN does, ORs ``anomalies`` into the record and copies
       ``rrec_valid`` and ``rrec_block``
   * - ``RRET_HANDBACK``
     - when ``processed == sent_count``: as the summary, and clears ``ooo_active`` and
       ``sent_count``. Otherwise only ``anomalies``, ``rrec_valid`` and ``rrec_block`` apply.
   * - ``RRET_RETIRE``
     - a retire with the cell's current record, ``free_frame`` and ``store_cell`` from ``odesc``

Some frames are owed a free by a later retire from mly_reasm, whose own ``free_frame`` is clear:

* an ``RRET_OUTPUT`` record from the packet store with ``free_frame`` that is skipped for a full
  queue, because mly_reasm clears ``free_frame`` on the retire of its segment, and
* the frame of a packet whose retire is replaced by a ``ROP_END`` item (an RST end, or a port
  reuse) when no record of the packet holds it.

The engine keeps one bit per packet-store cell for them, set when the item is decided and cleared
by the first ``RRET_RETIRE`` that names the frame, which then leaves with ``free_frame`` set. A
frame has one first cell while it is allocated, so the bit cannot be confused with another frame,
and there is no limit on how many are owed at once. Assertions check that a frame is never owed
twice and that no dispatch brings a frame that is still owed.

An ``RRET_OUTPUT`` record from segment memory with ``free_frame`` set ends the use of its block. When
it is skipped for a full queue, the engine sends a free-only descriptor in its place (``src =
OSRC_FREE``, the record's ``block``, ``h2_low``, flow ID, direction and offset, ``free_frame`` set,
``len`` zero). mly_out keeps it in the queue like a record, so the block goes back to mly_sbuf only
after the earlier records of the same block in that queue were read, and sends nothing for it.
Such descriptors use the room that mly_out keeps above the fill mark, so an engine sends at most
``FORCED_LIMIT`` (2) of them to a queue while its flag stays high. The final gaps of victim and
write-error ends share that count (see Commands and untracked descriptors). With the records it
decided before the flag rose (at most 10), that keeps it within the 12 places mly_out keeps for one
engine. The count of a queue starts again in any cycle in which its flag is low. A block whose
record is skipped beyond that limit stays allocated. For example, with a queue full from the
start, four skipped records that end blocks 70 to 73 return blocks 70 and 71, and after the flag
has been low for a cycle the next one returns its block again (run ``segfree``).

Return items pass the same decide stage as dispatches, in arrival order, so a hand-back is applied
before the retire that follows it.

Items out at mly_reasm
~~~~~~~~~~~~~~~~~~~~~~

Each cell keeps a count of the items of its flow that are out at mly_reasm, in 8 bits beside the
cell record in the same RAM, so it is read and forwarded with the record. Every item sent counts
one (a port reuse that sends two counts its second item for the new flow), and every
``RRET_RETIRE`` of the flow takes one off. A loaded or new record starts at zero, because mly_ctxm
hands out a cell only after every retire of the entry that held it. A retire that finds the count
at zero leaves it there.

The summary in the record is exact only while the count is zero, because mly_reasm may still be
working on an item of the flow, of either direction, or on an age or eviction item. For example, a
filler that closes the hole may still be inside mly_reasm when the next segment arrives, while the
record still holds ``at_quota`` from the summary of the range above the hole. The engine therefore
drops a segment for quota only while the count is zero. Otherwise the segment goes to mly_reasm,
which applies the same rule to its own state.

End slots
~~~~~~~~~

A flow can end before its stream is complete in two ways. A flow that ends with ``ROP_END`` (an
RST, a command, a port reuse or a victim with reassembly state) still holds ranges that mly_reasm
turns into gaps and records, and those come first. A victim or write-error end whose queue is full
and whose forced room is used up cannot send its final gaps yet. In both cases the flow-end event is
held in one of four end slots of the engine, with the cell, the flow ID, the flow's H2 and queue,
the count of the flow's items (the end item included), and the kept final gaps of each direction as
a range of stream offsets. The count moves from the cell to the slot, so the cell starts again at
zero (or at one for the new flow's segment of a port reuse).

Return items whose cell and ``odesc.hdr.flow_id`` match a slot update that slot instead of the
cell. The anomaly flags of their summaries and hand-backs, and ``ANOM_GAP`` for every gap record
queued, are collected in the slot. A returned record that finds its queue full is counted in
``CNT_QUEUE_SKIP`` and joins the kept gap of its direction, and the next record of that direction
that finds room is preceded by that gap, as for a live flow. The retire that brings the count to
zero sends an ``EVT_ANOMALY`` with the collected flags that the held event lacks, if there are any,
then the held ``EVT_FLOW_END`` with those flags added, and frees the slot. For an RST end of a flow
whose hole at offset 200 mly_reasm abandons, the order is: the data records up to the RST, the end
item, the gap record from mly_reasm, its other records, then ``EVT_ANOMALY`` with bit 5 and
``EVT_FLOW_END`` with bit 5 set.

A slot whose count is zero while it still keeps gaps waits for its queue. In a cycle where that
queue's flag is low, it asks the input stage for a flush item, which goes ahead of both inputs. The
flush item reads the flag again in the decide stage. If the queue has room, it sends the kept gaps
(with ``flags.flow_end``, and ``flags.rst`` after an RST), the anomaly event and the flow-end event,
and frees the slot. Otherwise it does nothing and the slot asks again later.

Only a command, an RST or a packet with a completed handshake can take a slot. Such a dispatch is
taken only while a slot is free for it and for one in the decide stage, and the return channel
goes on meanwhile, so slots that wait for retires always drain.

mly_ctxm keeps no H2 for a victim or a write-error end, and sends ``desc.h2`` as zero. When the
ended record has a pending gap, the item waits in the decide stage while the engine computes H2
from ``rec.key`` and ``cfg.h2_key`` with its own copy of the key unit's hash. The result takes 11
cycles and is registered as the item's ``h2_low`` and queue, so the item decides 12 cycles after it
arrived, and its gaps go to the queue of that H2. The engine takes no other item meanwhile. An end
without a pending gap sends no record and does not wait. A victim on ``LOAD_RECORD`` also waits when
it holds reassembly state, and the H2 replaces ``desc.h2``, so its ``ROP_END`` carries it to
mly_reasm. Records that come back for it take the flag of the queue of their own ``odesc.h2_low``,
as every returned record does, because the flow that replaced the victim has rewritten the cell's
side state by then.

Commands and untracked descriptors
----------------------------------

.. list-table::
   :header-rows: 1

   * - descriptor
     - result
   * - ``CMD_QUERY``
     - ``EVT_QUERY`` with the counters
   * - ``CMD_SET_ACTION``, ``CMD_INSERT`` on a live flow
     - new action and byte limit, ``EVT_CMD_DONE``
   * - ``CMD_DELETE``, ``CMD_FLUSH``
     - the flow ends with ``END_HOST``
   * - ``CMD_AGE``
     - ends with ``END_FIN`` when the state is ``FST_CLOSED`` or ``FST_RESET`` and ``now -
       last_seen > closed_timeout``, else with ``END_IDLE`` when ``now - last_seen >
       idle_timeout``. ``now`` is ``desc.cmd.ts >> time_shift``, and a negative ``now -
       last_seen`` (bit 31 set) counts as zero.
   * - ``CMD_VICTIM`` (``LOAD_UNTRACKED``)
     - the pending gaps of ``rec`` to the flow's own queue, then ``EVT_FLOW_END`` with
       ``END_REPLACED`` and the counters of ``rec``, ``end_flow``. A full queue takes the gaps
       anyway while they fit in ``FORCED_LIMIT``, otherwise they wait in an end slot with the
       flow-end event until the queue has room
   * - ``CMD_WERR_END`` (``LOAD_UNTRACKED``)
     - as ``CMD_VICTIM`` with ``END_WRITE_ERR``, for a flow whose write-back failed while it was
       neither live nor cached
   * - ``CMD_VICTIM`` or ``CMD_WERR_END`` (``LOAD_RECORD``)
     - as above, never put off. The cell's record is written with ``valid`` clear, and when
       ``rec`` has ``rrec_valid`` or ``ooo_active`` in a direction, ``ROP_END`` goes to mly_reasm
       and the retire comes back from there
   * - host command on an ended flow or without a flow
     - ``EVT_CMD_DONE`` with status 1
   * - ``KIND_EXC``
     - ``REC_EXCEPTION`` with the first ``min(frame_len, 128)`` bytes and ``hdr.err``, when
       ``exc_malformed_en`` (error set) or ``exc_other_en`` (other protocol), else freed
   * - SYN or SYN-ACK without a flow
     - frame freed
   * - other TCP or UDP without a flow
     - ``CNT_UNTRACKED``, ``REC_EXCEPTION`` with ``flags.untracked`` when ``exc_other_en``

A flow that ends emits ``EVT_FLOW_END`` with its reason and counters, clears ``valid`` in its
record and retires with ``end_flow``. Every later descriptor of the cell retires with ``end_flow``
as well and emits nothing.

A ``LOAD_RECORD`` or ``LOAD_JOIN`` packet whose ``ho.state`` is ``HO_DONE`` and whose ISNs differ
from the record's is a port reuse. The old flow sends its pending gaps and ``EVT_FLOW_END`` with
``END_REUSED``, ``CNT_REUSED_PORTS`` counts, and the cell starts a new flow with ``gen + 1``,
``ANOM_REUSED`` set and ``rrec_valid`` clear. The packet is then handled as the first packet of that
flow. When the old record has ``rrec_valid`` or ``ooo_active`` in a direction, the item also sends
``ROP_END`` with the old flow's ID and positions, and its retire comes back from mly_reasm. If the
new flow's first segment would go to mly_reasm as well, the item sends it as a second item right
behind ``ROP_END``, and the segment's retire then stands for the packet. mly_ctxm expects one
retire per dispatch, so the cell owes one retire that stands for nothing: the first
``RRET_RETIRE`` of the cell after the reuse leaves with ``untracked`` set, which mly_ctxm counts
for no dispatch but whose frame it still frees. It is never the last retire of the cell, because
the end item and the segment both retire after it. The second item needs room in the segment
queue for both items and for a dispatch accepted in the same cycle (``RSEG_DEPTH`` less 3 items
in the queue and in the later stages), and a cell owes at most one such retire. Without that room
the segment's bytes are dropped and counted in ``CNT_OOO_DROP``, and they later lie inside a gap.

Return items of the old flow can reach the cell after the new flow has started. They match the
old flow's end slot by their flow ID and go through it (see End slots), so a record that finds its
queue full becomes part of a gap. An ``RRET_SUMMARY`` or ``RRET_HANDBACK`` of an older generation
leaves the cell's record alone. When the queue is full
and the old flow has a pending gap, a reassembly record or ``ooo_active`` in a direction, the reuse
is not taken. The old flow is parked as ending with ``END_REUSED`` and the packet is handled as
untracked, so the old stream keeps its final gap. The new connection is tracked again from a later packet, by pickup or a new handshake.

Retire order
------------

Each dispatch gives one retire, or one item for mly_reasm whose retire returns later (two for a port
reuse, see above). Retires leave in the order the items were decided. Each retire carries the number
of records and events queued up to its own, and is offered only when mly_out and the event stream
have taken all of them. ``rec`` is the record after the item.

Counters
--------

.. list-table::
   :header-rows: 1

   * - counter
     - counted
   * - ``CNT_OOW_RST``, ``CNT_OOW_FIN``, ``CNT_OOW_DATA``
     - once per out-of-window segment
   * - ``CNT_RETRANS_TRIM``, ``CNT_QUOTA_DROP``, ``CNT_ACTION_DROP``, ``CNT_UNTRACKED``
     - once per descriptor
   * - ``CNT_OOO_SEGMENTS``
     - once per ``RRET_SUMMARY`` with ``ooo_segment`` set. A segment sent to mly_reasm after its
       direction caught up there is in order and is not counted
   * - ``CNT_QUEUE_SKIP``
     - once per item that skipped a record for a full queue
   * - ``CNT_OOO_DROP``
     - once per first segment of a reused port dropped beside the old flow's end item
   * - ``CNT_FLOW_END``
     - once per flow-end event queued
   * - ``CNT_REUSED_PORTS``
     - once per port reuse

Queue-overflow reports
----------------------

Every item that skips a data record for a full queue reports it to mly_out, which adds the bytes
up per queue for the queue-overflow event. The report is one cycle on ``o_skip_valid`` with the
item's queue and the record's ``hdr.len``, saturated at 65,535, in the cycle of the item's counter
increments. A skipped header, exception, flow-start or gap record carries no payload
bytes and is not reported. For example, a 1,400-byte in-order segment and a returned record of
100,000 bytes, both skipped for queue 3, give two reports of 1,400 and 65,535 bytes on queue 3.

Timing
------

The figures below are the worst setup slack of register-to-register paths at the slow corner,
read from the netlist of ``make synth UNIT=mly_tcpt`` (the whole engine at full size, its cell
records in register-file macros, one 360 MHz clock with 50 ps of uncertainty, before placement).
A path counts in the stage of the register it ends in.

.. list-table::
   :header-rows: 1

   * - stage
     - worst slack
     - start and end of that path
   * - accept
     - +1,009 ps
     - ``s1_item_r`` to ``s1_item_r``
   * - decide (record loop and cell write)
     - +817 ps
     - cell RAM read data to cell RAM write data
   * - build
     - +1,078 ps
     - ``s2_pre_r`` to ``s3_res_r``
   * - queue
     - +1,693 ps
     - inside the segment queue

The table was read from an earlier netlist of 137,642 cells, before the end item of a port reuse,
the frames owed to end items, the generation compare of return items, the hash of ended flows, the
free-only descriptors, the item counts, the end slots and the notice counts went in. The engine as
it stands (``make synth UNIT=mly_tcpt``) has 216,042 cells (41,194 um2). Its worst
register-to-register slack is +307 ps, in the decide stage, from ``s1_item_r`` to the write data of
a cell RAM. Over every path, ports included, the worst slack is +2 ps, from ``i_rret`` into the
accept register, because the constraint file leaves 1,111 ps of each period outside the block. The
slack of the other stages was not read out of this netlist.

Known limitations
-----------------

* The queue flag is sampled when an item is accepted, while the record is offered to mly_out
  three or more cycles later. After a flag rises, an engine can still offer to that queue the
  records decided before: at most ``OD_DEPTH + 2 * MAX_OD`` (10), and one to three in normal
  traffic. mly_out reserves one record per engine and holds an engine back beyond that, so a
  queue without credits can still hold an engine that had records for it in flight.
* A victim end and a write-error end on ``LOAD_UNTRACKED`` do not send ``ROP_END``, because such
  a flow holds no slot of mly_reasm. A reassembly record named by the ended record is neither read
  nor freed. mly_ctxm must send a victim that holds reassembly state on ``LOAD_RECORD``.
* The last record that mly_reasm returns for an end item does not carry ``flags.flow_end`` (nor
  ``flags.rst`` for an RST end), which the reference model sets, because the engine cannot tell
  which record is the last before the end item's retire.
* With every end slot taken, commands, RSTs and packets with a completed handshake wait at the
  input. A slot that keeps gaps waits for its queue, so four ends whose queue the host has
  stopped hold those dispatches of the engine until the host takes that queue again.
* The first segment of a reused port is dropped when it would go to mly_reasm beside the old
  flow's end item and the segment queue has no room for the second item, or the cell still owes a
  retire from an earlier reuse.
* The hole timeout of ``ROP_AGE`` is checked by mly_reasm after the engine has taken its own
  idle and closed decision on the same command, not before.
* The decide stage makes the segment compares three times side by side, which costs area.
* A segment record skipped for a full queue after the engine has sent ``FORCED_LIMIT``
  free-only descriptors to that queue does not free its block, which stays allocated.
* A returned record that waits for its queue's pacing holds up every later return item of the
  engine, of other flows and queues as well. While a long release drains, the engine's other flows
  on the out-of-order path wait with it, and once mly_reasm stops taking this engine's segments the
  engine stops taking dispatches too. A release is only as fast as mly_out reads segment memory.
* The stream offset has 48 significant bits and wraps after 2^48 bytes. ``bytes`` of a direction
  has 34 bits and wraps after 16 GiB.

Verification
------------

The unit testbench (``dv/unit/tcpt``) drives dispatches and return items directly and checks every
record, event, segment, retire and counter against a transaction-level model written as a
SystemVerilog class. The model takes each input in the order the engine accepted it, with the queue
flags of the cycle in which the engine decided it, and with the engine's room bit for the second
item of a port reuse, which depends on how full the segment queue is. Some tests also check
hand-counted outcomes. A watchdog fails a run that makes no progress for 3,000 cycles or runs past
200,000.

.. list-table::
   :header-rows: 1

   * - run
     - content
   * - ``inorder``
     - three flows (handshake, pickup, UDP) with overlaps, repeats and trims, output stalls
   * - ``b2b``
     - back-to-back segments of one flow in both directions, then with output stalls
   * - ``wrap``
     - sequence numbers through zero, the offset past 2^32 and past the top of ``wrap``
   * - ``rst``
     - RST and FIN at, inside and beyond the window edge, zero and scaled windows, pickup scale
   * - ``fin``
     - FIN both ways, closed and idle ageing
   * - ``pickup``
     - pickup with and without ACK
   * - ``reuse``
     - port reuse on a join and on a record reload with a pending gap
   * - ``qfull``
     - pending gaps, gap ahead of the next record, final gap deferred while full, UDP
   * - ``actions``
     - headers only, bypass with limit, drop, action changes
   * - ``commands``
     - query, set action, delete, age, insert, victim, commands without a flow
   * - ``exc``
     - exception records under all enable settings, full queue
   * - ``reasm``
     - segments to mly_reasm, quota, pure ACKs, summary, output with full queue, hand-back with
       stale and matching count, retires, mixed traffic
   * - ``random``
     - 12 flows, 3,000 random descriptors, random full and pacing flags, stalls and returns (seeds
       1 and 2)
   * - ``reset``
     - reset in mid-traffic, then a dispatch in the first cycle after it
   * - ``latency``
     - dispatch to record latency
   * - ``finwin``
     - FIN overlapping delivered bytes with new ones, the same segment again, FIN alone at
       ``rcv_nxt - 1``, FIN at ``rcv_nxt`` with nothing new, FIN one past the right edge, FINs
       ahead of ``rcv_nxt`` at and past the edge
   * - ``werr``
     - ends after a failed write-back beside a victim, live traffic, a full queue and a cell in use
   * - ``acknotice``
     - notices from in-order, trimmed and FIN segments, the frame kept by the first, six notices
       out at once, full queue, data and ACK in one segment, hand-back counting the notices
   * - ``noticeframe``
     - a pure ACK of another flow in a later use of a notice's frame retires first and frees
       nothing, then the notice's retire frees the frame. ``NOTICE_MAX - 1`` notices of one frame
       hold nothing up, one more holds the next dispatch until one of them retires
   * - ``b2b_kinds``
     - same-cell items in consecutive cycles: in-order, hole, notice, trim, out-of-window, RST,
       FIN, bypass cut, commands, direction start, UDP, return items, port reuse, delete and
       packets behind it
   * - ``endgaps``
     - victim and write-error ends with pending gaps in both directions
   * - ``reusefull``
     - port reuse meeting a full queue with a pending gap, the later age retry
   * - ``excqueue``
     - malformed and other-protocol exception records with only queue 0 or only the H2 queue full
   * - ``anomaly``
     - anomaly events for the first RST, data and FIN out of window, the first gap, a port reuse
   * - ``endreason``
     - an RST end parked for a full queue keeps its byte limit, directions of an inserted flow
   * - ``skipfree``
     - the frame of a returned record skipped for a full queue, freed by the next retire, and a
       retire that frees nothing ahead of a notice's own
   * - ``rsegfull``
     - return items taken while ``i_rseg_ready`` is held low with the segment queue full
   * - ``skipmany``
     - six returned records skipped for a full queue before any of their retires, all six frames
       freed, and their skip reports
   * - ``skipreport``
     - skip reports of in-order data, a header record, a pure ACK and a returned record above
       65,535 bytes
   * - ``reuseend``
     - port reuse of a flow with a hole: the old flow's end item, its returns after the new flow
       started, the reuse packet's frame freed by the end item's retire, and a new flow whose first
       segment is ahead
   * - ``reasmops``
     - fresh marks and reverse positions, age and eviction items, ends by RST and delete with
       reassembly state, summary with FIN and anomalies, refused hand-back
   * - ``segfree``
     - blocks of segment records skipped for a full queue, returned by free-only descriptors up to
       the limit, and again after the flag was low
   * - ``reusetwo``
     - port reuse whose first segment is ahead: the end item and the segment behind it, and the
       first retire after it standing for no dispatch. ``reuseend`` covers the drop when the
       segment queue is held full
   * - ``evictitem``
     - eviction command from the segment buffer on a live flow with a reassembly record pointer,
       on an ended flow and without a flow context
   * - ``victimqueue``
     - final gaps of a victim and a write-error end sent without H2, with queue 0 or the flow's own
       queue full, against the reference hash
   * - ``victimfull``
     - three victim ends with two final gaps each at a full queue: the first sends them, the
       second keeps them in an end slot until the flag is low, the third sends them after the
       flag was low for a cycle
   * - ``reuseooofull``
     - port reuse of a flow with a hole while the queue is full: the old flow waits as ending,
       and its end item leaves with the age retry
   * - ``victimooo``
     - victim with buffered data on a tracked load: end item with the H2 of its key, and its
       returned record judged by its own queue's flag after the replacing flow took the cell
   * - ``zerowin``
     - payload at ``rcv_nxt`` into a closed window is out of window, and goes through once a
       window update opens it
   * - ``ooocount``
     - segments and a notice sent to mly_reasm count nothing themselves; summaries count when
       marked, a hand-back never
   * - ``pace``
     - a summary passes a paced queue, a returned record waits 200 cycles while its queue is
       paced and goes once only other queues are
   * - ``quotastale``
     - an at-quota summary that comes back while a hole filler is still out at mly_reasm: the data
       behind the filler goes to mly_reasm, and once everything has retired the engine drops such
       data itself
   * - ``endheld``
     - an RST ends a flow with a hole: no flow-end event until the end item retires, then an
       anomaly event with the gap bit and the flow-end event with it
   * - ``victimkeep``
     - three victim ends at a queue that stays full: two gaps in the forced room, four kept with
       their flow-end events and sent once the queue has room, each event with the gap bit
   * - ``reusekeep``
     - after a port reuse, the old flow's gap finds its queue full, is kept and goes out ahead of
       the old flow's next record, and the old flow's flow-end event waits for its end item
   * - ``modeentry``
     - a segment into a hole, a new flow and an untracked packet made under last-wins, bypass after
       300 bytes and ``exc_other_en``, with ``cfg`` written back before the engine takes them: the
       segment item carries last-wins, the flow takes the bypass action and the packet leaves as an
       exception record
   * - ``quotawrap``
     - at-quota directions whose ``hole_end`` lies across a multiple of 65,536 or the top of the
       sequence space from ``rcv_nxt``, and one 16,112 bytes ahead of it: a filler and a segment
       just below ``hole_end`` go to mly_reasm, segments at and above it are dropped
