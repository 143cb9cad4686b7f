Out-of-order path (mly_reasm)
=============================

mly_reasm is one unit shared by the four engines. An engine sends it every segment of a direction
that has a hole, and mly_reasm buffers the bytes that arrive ahead of ``rcv_nxt``, delivers them once
the hole closes, and abandons a hole as a gap record when the other direction acknowledges past it.
Everything it produces goes back to the owning engine on that engine's return channel, in order:
records, a summary of the direction, a hand-back when the direction holds nothing any more, and one
retire for each item it took. The channels are described in *Unit boundaries*.

In this version the buffered bytes stay in their packet-store frames, and the range list of each
buffered direction is kept on chip. Segment memory and mly_sbuf are not used yet. The retire of a
segment whose bytes became a range is kept back until that range is released, and then follows the
range's record, so the flow stays live in its engine and its slot can never drain with data in the
unit. That is why the drain handshake with mly_ctxm is answered at once and is not wired in mly_top.
It also lets the engine free the frame of a released record that it skips for a full queue.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - accept
     - round-robin over the four engines and one abandon request, read of the slot state RAM
   * - 1
     - picks the position to trust (the one kept in the slot, or the engine's for a fresh segment),
       finds the direction's buffer by owner compare, computes ``seq - rcv_nxt``
   * - 2
     - reads the buffer and rebases every range, the segment and the acknowledgment to
       ``rcv_nxt``, clamped to the window
   * - 3
     - range decision (``mly_reasm_range``) and the check for room
   * - 4
     - result for the engine, slot state and buffer write, counters

An item whose direction is in stages 1 to 4 waits at acceptance, so back-to-back items of one
direction are taken five cycles apart, while other directions go on every cycle. Items of other flows are
never held up by a buffered flow. Each engine has a result queue of four entries (``RES_DEPTH``),
and an engine is served only while its queue has room for everything it has in flight, so stage 4
never stalls. A result leaves as up to 29 return items, one per cycle (``mly_reasm_ret``).

A data segment that also carries an acknowledgment is taken twice when the other direction holds
ranges or has an item in the pipeline: first as an acknowledgment of that direction, without a
retire, then as the segment. Otherwise the acknowledgment could change nothing and is not taken. A command (``ROP_AGE``, ``ROP_EVICT``,
``ROP_END``) is taken once per direction. The part that carries the retire always goes last,
because that retire may be the flow's last reference.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``mly_reasm``
     - arbitration, slot state, buffers, pipeline, hold limit, counters
   * - ``mly_reasm_range``
     - which bytes of a segment are kept, insertion, releases and abandoned holes
   * - ``mly_reasm_ret``
     - per-engine result queue and the return items of each result
   * - ``mly_reasm_pkg``
     - internal types

Ranges
------

A buffer holds up to eight ranges ``[start, stop)`` of one direction, sorted and disjoint, each in
one frame. All positions are compared after rebasing to ``rcv_nxt`` (16 bits), so a hole that
straddles the sequence-number wrap needs nothing special. Bytes more than ``WINDOW`` (16,384) beyond
``rcv_nxt`` are not buffered and count in ``CNT_QUOTA_DROP``.

For a data segment we keep the lowest run of its bytes that is neither delivered nor buffered, and
the buffered bytes win (first-wins). For example, with ``rcv_nxt = 1000`` and ranges
``[1200, 1300)`` and ``[1400, 1500)``, a segment ``[1250, 1450)`` keeps ``[1300, 1400)``, which
joins the two ranges. A segment ``[900, 1350)`` delivers ``[1000, 1200)`` from its frame at once,
then ``[1200, 1300)`` is released, and its own bytes ``[1300, 1350)`` are dropped, because a frame
can back only one record or range. They show up later inside a gap unless the peer sends them again.

A kept run that starts at ``rcv_nxt`` is delivered at once, and then every range that is contiguous
with the new ``rcv_nxt`` follows. A kept run above ``rcv_nxt`` becomes a new range. A ninth range is
dropped (``CNT_RANGE_DROP``). The room check counts the frame cells held per packet-store bank
against ``i_hold_cells`` (a quarter of a bank in mly_top) and the sixteen buffers (``BUFFERS``). A
segment that finds no room is dropped (``CNT_QUOTA_DROP``). When the direction holds nothing yet,
such a segment instead abandons its hole at once: a gap up to the segment, then the segment.

An acknowledgment abandons every hole that starts before it: a gap record covers the hole and the
range behind it is released, and so on up the list. ``ROP_EVICT`` and ``ROP_END`` abandon every hole
of both directions, so the buffered data is delivered before the flow's end. ``ROP_AGE`` abandons the
lowest hole of a direction when ``now - hole_since`` is positive and above ``HOLE_TIMEOUT``, where
``now`` is ``desc.pkt.ts >> TIME_SHIFT`` and ``hole_since`` is the record time of the item that
opened the buffer, or of the last age check that abandoned a hole in it (``CNT_HOLE_EXPIRED``). As a safety net, a buffer that
has not moved for ``i_hold_cycles`` (131,072 cycles in mly_top, about 360 us) is abandoned whole by
an internal item, so a flow whose engine never sends a command cannot hold its cells for ever.

A FIN is buffered with the range that ends at it and counts as one stream offset when it is
released. Bytes that arrive at the sequence number of a buffered FIN win over the FIN, so no range
can end up behind ``rcv_nxt``.

Hand-back
---------

The slot state of a direction holds ``rcv_nxt``, its 48-bit stream offset, the flow ID and the
count of items processed. A fresh segment restarts the count at one, and every counted item adds
one. A summary goes back for every counted item and for every item that changed the direction, and
a hand-back follows when the direction holds no range. The engine takes the hand-back only when the
count matches its own. Hand-backs are sent only after the engine has marked one fresh segment,
because an engine that does not mark them could match a count by chance.

Counters
--------

.. list-table::
   :header-rows: 1

   * - counter
     - counted
   * - ``CNT_GAP_RECORDS``
     - every gap record made, one per cycle from a backlog
   * - ``CNT_RANGE_DROP``
     - a kept run that found eight ranges
   * - ``CNT_QUOTA_DROP``
     - a kept run that found no room, or bytes beyond the window
   * - ``CNT_HOLE_EXPIRED``
     - an age check that abandoned a hole

Verification
------------

The unit testbench (``dv/unit/reasm``) drives the four engine channels with an engine model that
keeps the flow record's view (``rcv_nxt``, ``ooo_active``, ``sent_count``), settles in-order
segments itself and applies summaries and hand-backs as the engine does. A reference model written
from this document predicts every return item, and every record is also checked on its own: the
offsets of each stream must be covered exactly once, and a data record must point at the stream
bytes it claims inside its frame. Frames must be freed exactly once, every item retired once, and
the counters must match. Each run ends by acknowledging past every hole, so all buffers empty.

.. list-table::
   :header-rows: 1

   * - run
     - content
   * - ``random``
     - eight flows on four engines, in-order, ahead, behind and beyond-window segments, random FIN
       and acknowledgments, return stalls (seeds 1, 2 and 10, the last without acknowledgments)
   * - ``random +nofresh``
     - an engine that never marks fresh segments, so no hand-back is sent
   * - ``wrap``
     - sequence numbers and stream offsets through their wrap
   * - ``handback``
     - slow return channels, so many hand-backs are refused
   * - ``drain``
     - drains of idle slots, some followed by a new flow in the slot
   * - ``reset``
     - reset in mid-traffic, with an item waiting in the first cycle after it
   * - ``b2b``
     - one flow per engine, back-to-back segments of one direction
   * - ``quota``
     - one engine, 20 directions, a cell limit of 80, so the buffers and cells run out
   * - ``random +cmds=10``
     - one item in ten an age check, eviction or end, with a hole timeout of 100 to 600 cycles
   * - ``hold``
     - one buffered direction, a hold limit of 400 cycles and pauses of 800, so the unit abandons
       the buffer itself

Commands are 2 % of the items in the other runs. All twelve runs passed with assertions on
(``make unit U=reasm``).

Limitations
-----------

* Segment memory is not used. The out-of-order bytes hold packet-store cells, at most a quarter of
  each bank, and at most sixteen directions can hold data at a time.
* Overlaps are always first-wins. ``overlap_last_wins`` is not applied, overlapping bytes are not
  compared, and no conflict event is sent.
* A segment keeps only its lowest new run of bytes.
* Released data goes out as one record per frame, so contiguous bytes of several segments are never
  merged into one record.
* The engines do not send ``ROP_AGE``, ``ROP_EVICT`` and ``ROP_END`` yet, so at the top level holes
  time out only on the internal hold limit, and a flow that ends with buffered data keeps it until
  then. ``CNT_SEG_EVICT`` is not counted.
* Segment-memory errors do not arise, because segment memory is not used.
