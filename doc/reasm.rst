Out-of-order path (mly_reasm)
=============================

mly_reasm is one unit shared by the four engines. An engine sends it every segment of a direction
that has a hole, and mly_reasm buffers the bytes that arrive ahead of ``rcv_nxt`` in 256-byte blocks
of segment memory, delivers them once the hole closes, and abandons a hole as a gap record when the
other direction acknowledges past it. Everything it produces goes back to the owning engine on that
engine's return channel: records, a summary of the direction, a hand-back when the direction holds
nothing any more, and one retire for each item it took. The channels are described in *Unit
boundaries*.

The state of a flow that buffers data lives in segment memory: its reassembly record holds the
ranges of both directions, and an index block per buffering direction maps each 256-byte slice of
the stream to its data block. While the flow is live, this state is worked on in the flow's slot.
There is one slot per in-flight entry, ``{engine, ecell}``, 256 in all, and the slots sit in RAMs,
so every live flow has room for both directions and no hole is given up for lack of room. The first
item of a live period that needs the ranges loads the record and the index blocks into the slot,
and the drain of the in-flight entry writes them back. Each item gets its own retire, so a flow
with buffered bytes drains like any other (see Record load and write-back).

A record load, an allocation or an overlap compare takes a memory round trip. The item that needs
one waits in its unit, and later items of its flow are taken off their engine queue into the park
memory, so the items of other flows on that engine go on.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - accept
     - round-robin over the four engines, the park memory, the pass after a record load, the
       second pass of a segment after its allocations, the retire of a copied segment and the pass
       after a compare; an engine item whose flow waits goes to the park memory instead
   * - read (0)
     - read of the slot state RAM, the decision rows of both directions and the flow row, each
       RAM piece from its own registered copy of the slot address
   * - 1
     - picks the position to trust (the one kept in the slot, or the engine's for a fresh segment
       or a direction just loaded), takes the rows of a load in place of the RAM's, sends the item
       to the record load when its flow's record is not on chip, computes ``seq - rcv_nxt``
   * - 2
     - rebases every range, the segment and the acknowledgment to ``rcv_nxt``, clamped to the
       window; the overlaps with buffered bytes and the lines a compare of them would read, and the
       lookup of an earlier compare's outcome
   * - 3
     - compare decision, and the range decision (``mly_reasm_range``) made as if the item did not
       go to the compare; the blocks the segment still needs and the room check; read of the index
       rows of both directions
   * - 4
     - for an item that went to the compare, the outcome of a retire alone in place of the range
       decision; result for the engine, writes of the slot rows, jobs for allocation, copy and
       compare

No item is taken while an item of the same flow is in the read stage or stages 1 to 4, because the
last stage writes what the next item reads and the locks it sets are seen at acceptance only in
the next cycle. An engine item that meets one is parked, and it is offered again when that item
leaves stage 4, so back-to-back items of one flow are taken about seven cycles apart,
while other flows go on every cycle. Each engine has a result queue of four entries
(``RES_DEPTH``), and an item is taken only while its engine's queue and the job queues behind the
pipeline have room for everything in flight, so stage 4 never stalls. The record load, allocation
and record write units take at most one job per item and hold five jobs each, one for every stage
from the read stage to stage 4, so they hold up acceptance only once they have work queued.

A data segment that also carries an acknowledgment is taken twice when the other direction holds
ranges or has an item in the pipeline: first as an acknowledgment of that direction, without a
retire, then as the segment. A command (``ROP_AGE``, ``ROP_EVICT``, ``ROP_END``) is taken once per
direction. The part that carries the retire always goes last.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``mly_reasm``
     - the pipeline registers and the wiring of the units
   * - ``mly_reasm_position``
     - stage 1 and the slot state RAM, with the valid and loaded bits of each slot
   * - ``mly_reasm_result``
     - stage 4: the result for the engine, the new slot state and the jobs for the copy, compare
       and record units
   * - ``mly_reasm_request``
     - requests of the units to mly_sbuf, by fixed priority
   * - ``mly_reasm_count``
     - counter increments
   * - ``mly_reasm_accept``
     - arbitration over the engines, the park memory and the passes of the units, two-part items,
       flow locks, parking and the room in each unit
   * - ``mly_reasm_park``
     - park memory: parked items in per-slot lists and the offer of the oldest one of a slot
   * - ``mly_reasm_share``
     - flows and packet-store cells held by waiting and parked items, and the share flag
   * - ``mly_reasm_slots``
     - slot RAMs: reads in the read stage and in stage 3, the rows of a record load, the writes of
       stage 4, the buffering bit of each direction and the reads of a write-back
   * - ``mly_reasm_rows``
     - one slot RAM in pieces, each with registered copies of its addresses
   * - ``mly_reasm_decide``
     - stages 2 and 3: rebasing, window and quota settling, the range decision and the blocks a
       segment still needs
   * - ``mly_reasm_load``
     - record loads: reads of the record and the index blocks, held for the item's next pass, and
       the frees of what a failed read leaves unused
   * - ``mly_reasm_wb``
     - drains: write-back of the record and the index blocks, and the drain answers
   * - ``mly_reasm_range``
     - which bytes of a segment are kept, merging, releases and abandoned holes
   * - ``mly_reasm_alloc``
     - block allocations of a segment and the second pass that follows them
   * - ``mly_reasm_copy``
     - copies of new bytes from the packet store into data blocks, and the retires they owe
   * - ``mly_reasm_cmp``
     - overlap compare, last-wins writes of a hole filler and conflict events
   * - ``mly_reasm_ret``
     - per-engine result queue, the return items of each result and the frees of released blocks
   * - ``mly_reasm_meta``
     - writes of the reassembly record and the index blocks, and the frees of both
   * - ``mly_reasm_pkg``
     - internal types

Slots
-----

A slot's rows are split over five RAMs of 256 words by the stage that reads them. Stage 4 writes
every row its item changes, and items of one flow are spaced so that the next one reads what the
last one wrote. Each RAM is built of pieces of at most 16 macro tiles (``mly_reasm_rows``), and
every piece registers its own copy of the read and write addresses from the stage before, so no
address net drives more than one piece. This is why the rows read after acceptance are read in a
stage of their own, and the index rows are named in stage 2 for the read in stage 3.

.. list-table::
   :header-rows: 1

   * - RAM
     - read
     - contents
   * - decision row, one RAM per direction
     - read stage
     - the eight ranges with their FIN, conflict mark and timestamp, the range count,
       ``hole_since``, ``processed`` and the untracked mark, the valid bit of each slice, the
       blocks the direction holds, and whether it was just loaded (about 1,150 bits)
   * - index row, one RAM per direction
     - in stage 3
     - the data block and copy-failed mark of each slice, the index block, ``window_base`` and the
       sender charged for the direction's blocks (about 1,530 bits)
   * - flow row
     - read stage
     - the reassembly record's block and the sender charged for it

Of the slot state, only two things are flip-flops: a buffering bit per direction (512), which acceptance reads to
split two-part items and to reserve a place in the compare, and the loaded bit per slot (256). A
direction buffers from the pass that takes its first blocks, or from the load of a record that has
ranges for it, until its ranges are gone or the write-back ends. The other fields of a direction
that does not buffer are not read.

Jobs and results carry the blocks they need, so no unit looks the index up later. A copy or
compare job carries the blocks of the nine slices a segment can touch from its first byte on, a
record write job the blocks it enters, and a result the whole index of its direction with the
copy-failed marks, as stage 3 read it. A copy or overlap write that fails marks its slice when the
retire of the copy or the pass after the compare goes through stage 4, and the direction waits
until then, so a later result finds the mark.

Waits and the park memory
-------------------------

An item that goes to the record load, the allocations or the compare leaves the pipeline after its
first pass and waits in that unit, which offers it to acceptance again when its answers are in. A
flow with such an item is locked, and so is a direction with a copy whose retire has not been taken
or a record write that waits. An engine item of a locked flow is taken off its engine queue into
the park memory, and so is any engine item of a slot that already has parked items, so items of one
flow keep their order. So is an engine item that meets an item of its flow in the pipeline, because
that item's pass through stage 4 queues the slot.

The park memory holds 320 items (``PARK_DEPTH``) in one list per slot, with a head and a tail per
slot, the links and a free list, and the items themselves in a RAM. Whenever an item of a slot
leaves stage 4 and whenever a record write of it ends, the slot is queued if it has parked items.
The oldest item of the queued slot at the front is read and offered to acceptance beside the engine
items, and it is taken as soon as its flow is free. A candidate whose flow is still locked or has
an item in the pipeline is dropped from the offer, and its slot is queued again by the next event.
A new candidate is read in the cycle the previous one ends. A two-part item keeps its place at the
head of its list until its second part is taken.

The 320 entries were chosen for the default share. Every parked frame holds at least one
packet-store cell, so the share's 256 cells would bound the parked frames once the engines drop
segments for the share, and the other 64 entries would cover the items already in the engine
queues when the share fills and commands, which hold no cell. No engine drops for the share yet,
so nothing bounds the parked items, and heavy reordering at line rate fills the park memory. An
engine item that must be parked while every entry is taken stays at the head of its engine queue,
and so does every item behind it, until an entry comes free. Nothing else waits for that engine
queue, so the parked items still leave as their flows' waits end. The assertions check only that
no item is written into a full park memory.

For example, flows A and B are both on engine 0, and a segment of A overlaps a buffered range
whose compare is answered 400 cycles late. A's hole filler arrives next and is parked, and B's
segments behind it go through at once. When A's compare is answered and its segment leaves stage 4,
A is queued, and its filler is offered and taken.

Returns
-------

Each engine has one result queue, filled in the order items leave stage 4. Items of one flow leave
in the order they arrived, because a flow is locked while it waits and its later items are parked
in order. Items of different flows may return in another order than they were sent, which the
engine handles because it counts the items it has out per cell and applies return items by cell.
Within the records of one result, the first ``RRET_OUTPUT`` item carries ``release_start``.

Share
-----

mly_reasm counts what its waiting and parked items hold of the block. A flow counts while one of
its items waits for a record load, an allocation or a compare (the item is marked when it enters
the first of these units and unmarked on the pass that enters none). A frame counts while its item
waits or is parked, with ``ceil(frame_len / 64)`` packet-store cells. Both are counters updated
from those events, not popcounts.

.. list-table::
   :header-rows: 1

   * - output
     - meaning
   * - ``o_held_entries[8:0]``
     - flows with a waiting item (``OOO_HELD``)
   * - ``o_held_cells[10:0]``
     - packet-store cells of the frames of waiting and parked items (``OOO_HELD``)
   * - ``o_share_full``
     - registered, high while the flows reach ``cfg.ooo_share_entries`` or the cells reach
       ``cfg.ooo_share_cells``; the engines drop data segments for this path while it is high

Ranges
------

A direction holds up to eight ranges ``[start, stop)``, sorted, disjoint and never
adjacent. All positions are compared after rebasing to ``rcv_nxt`` (16 bits), so a hole that
straddles the sequence-number wrap needs nothing special.

A data segment is first trimmed of bytes before ``rcv_nxt``. When what is left starts at
``rcv_nxt``, it is delivered at once together with every range it overlaps or touches. The frame
fills the holes and the buffered bytes come from their blocks, because buffered bytes win over new
ones (first-wins). When what is left starts above ``rcv_nxt``, it is merged with the ranges it
overlaps or touches into one range, and every one of its bytes that was not buffered yet is copied
into the blocks. For example, with ``rcv_nxt = 1000`` and ranges ``[1200, 1300)`` and
``[1400, 1500)``, a segment ``[1250, 1450)`` leaves one range ``[1200, 1500)`` and copies bytes
1300 to 1399. A segment ``[900, 1600)`` then leaves as three records: bytes 1000 to 1199 from its
frame, 1200 to 1499 from the blocks and 1500 to 1599 from its frame again.

A segment above ``rcv_nxt`` is dropped (``CNT_QUOTA_DROP``) when it ends more than 64 slices above
the slice of ``rcv_nxt``, or when its allocations fail (see Segment memory). It is dropped as a
ninth range (``CNT_RANGE_DROP``) when it touches none of eight ranges. A segment that starts at
``rcv_nxt`` needs no block and is never dropped. Its bytes end up inside a gap unless the peer sends
them again.

While the flow holds ``QUOTA_FLOW`` blocks or more, a data segment that starts at or after the
lowest range of its direction (a serial compare of sequence numbers) is dropped before anything
else is done with it. It counts in ``CNT_QUOTA_DROP`` and raises ``ANOM_QUOTA`` in its summary, but
it is not compared, asks for no block, does not count in ``CNT_OOO_DROP`` and does not count as an
out-of-order segment for its bytes. Its acknowledgment still counts, and it retires at once with
its frame freed. The engine drops these segments itself once it has the summary that reports
``at_quota``, and we apply the same rule here because that summary reaches the engine only after
the return latency. For example, with ``QUOTA_FLOW = 3`` and positions as stream offsets,
``rcv_nxt`` at 100 and the range ``[300, 400)`` buffered, the flow holds its record, the index block
and one data block. A segment ``[450, 500)`` is then dropped even though its slice already has a
block, while the filler ``[100, 300)`` is delivered together with the range.

An acknowledgment abandons every hole whose end it reaches: a gap record covers the hole and the
range behind it is released, and so on up the list. An acknowledgment that falls inside the lowest
hole left gives up only the bytes below it. They leave as one gap record, ``rcv_nxt`` moves to the
acknowledgment, and the rest of the hole stays open for a late segment. For example, with
``rcv_nxt`` at 1,000 and ``[3,920, 6,840)`` buffered, an acknowledgment of 2,460 sends the gap
``[1,000, 2,460)``, and a later segment ``[2,460, 3,920)`` is delivered together with the range. ``ROP_EVICT`` and ``ROP_END`` abandon every hole
of both directions, so the buffered data is delivered before the flow's end. ``ROP_AGE`` abandons the
lowest hole of a direction when ``now - hole_since`` is positive and above ``HOLE_TIMEOUT``, where
``now`` is ``desc.pkt.ts >> TIME_SHIFT`` and ``hole_since`` is the record time of the segment that
started the direction's first range, or of the last age check that abandoned a hole in it (``CNT_HOLE_EXPIRED``).
``hole_since`` travels with the record, so the age walk finds the holes of idle flows too.

A FIN is kept with the range that ends at it and counts as one stream offset when it is released.
A FIN without payload above ``rcv_nxt`` is kept the same way when a range ends at its sequence
number, and is dropped otherwise. Bytes that arrive at or beyond the sequence number of a buffered
FIN win over the FIN. A data segment that is merged with a FIN clears the FIN of every other range,
because the record keeps one FIN per direction for the write-back.

Segment memory
--------------

Slices are aligned on stream offsets. Slice ``n`` of a direction holds stream bytes
``[256 * n, 256 * n + 256)`` and its block sits in index entry ``n mod 64``. The window of a
direction runs from the slice of ``rcv_nxt`` for 64 slices, so no two buffered slices share an entry.
A data block is allocated for a slice when its first byte is buffered and is freed when its last one
is released.

A segment that needs new blocks goes to ``mly_reasm_alloc`` after its first pass and changes
nothing there. The unit asks mly_sbuf for every block (``SB_ALLOC``): first the reassembly record
when neither direction of the flow buffers yet, then the index block when this direction does not,
then the data blocks in stream order. All of them are charged to the sender of the segment, and
``held`` counts the blocks the flow holds plus those asked for before. The record request has
``record`` set and names the flow's key and ID, so mly_sbuf appends the flow to the eviction list.
Every request after the first has ``chained`` set, so mly_sbuf counts only the first refusal of the
set, and no further request is sent once a refusal is answered. The granted data blocks go into the
index as they are answered. Then the segment goes through the pipeline a second time with the
outcome: it is merged when every block was granted, and otherwise dropped (``CNT_QUOTA_DROP``)
while the blocks it got are freed again (``SB_FREE`` with ``handoff`` clear). The whole flow waits
meanwhile, about 20 cycles, so nothing can change the ranges between the two passes.

Every merged segment with new bytes gives ``mly_reasm_copy`` a job. The job walks the segment, skips
the bytes already buffered and cuts the rest at slice ends, one ``SB_WRITE_PS`` per piece. Writes are
answered in issue order. Once all writes of a job are answered, an internal item returns the
segment's retire with ``free_frame``, which frees its frame. A direction waits while copies into
its blocks are still to be issued, so a block is never written after it was handed to mly_out.

Released ranges leave as ``OSRC_SEGMENT`` records, one per slice piece, with ``block`` from the
index that the result carries and ``byte_offset`` the position inside the block. A range keeps one
timestamp: that of the segment that opened it, or after a merge that of the lowest range merged.
Every piece carries it. The record that ends the use of a block has ``free_frame`` set, and
``mly_reasm_ret`` sends ``SB_FREE`` with ``handoff`` set for it, so mly_out returns the block to
the pool after its read. A direction waits while copies into its blocks are out, so a result that
reads them is made only after they are answered and marked. When a copy
into a slice failed, the pieces of that slice leave as gap records of the same offset and length,
and the block is freed at once. mly_sbuf also answers mly_out's reads of such lines with an error,
and mly_out then sends a gap of its own.

Record and index blocks
-----------------------

The record of a flow is allocated by the first direction that buffers and stays while either
direction buffers. When the last direction empties, the record is freed. The index block of a
direction is freed when the direction empties. Both frees carry the source that was charged for the
block.

``mly_reasm_meta`` writes the blocks through ``SB_WRITE``, one line per request, from a queue of
five jobs. Each job carries the ranges, the blocks and the sources it writes, as stage 4 left them.
A direction waits while a job of it is queued, so the writes of one direction go out in order and
the write-back comes after them. The writes are:

.. list-table::
   :header-rows: 1

   * - event
     - write
   * - record allocated
     - the whole record: key, flow ID and the fields of the allocating direction, the other
       direction zero
   * - index block allocated beside an existing record
     - the fields of that direction in the record (two lines with byte strobes)
   * - data blocks granted
     - their entries of the index block, bit 31 set and the block number in bits ``[19:0]``
   * - direction empties while the record stays
     - the fields of that direction in the record, cleared

Entry ``n mod 64`` of the index block holds slice ``n``, as on chip, and ``window_base`` is the
sequence number of the first byte of the slice that holds ``rcv_nxt``. The answers to these writes
are not used. For example, the first buffered segment of a flow, 200 bytes inside one slice, takes
three blocks (the record, the index block and one data block) and sends five writes: the four
lines of the record and one line of the index block.

Record load and write-back
--------------------------

Every item carries the flow record's ``rrec_valid`` and ``rrec_block``. The first item of a live
period whose flow has a record leaves the pipeline after its first pass, changing nothing, and
waits in ``mly_reasm_load`` while its flow is locked. The load reads the four lines of the record
(``SB_READ``), then the four lines of the index block of every direction whose ``range_count`` is
not zero. The item then goes through the pipeline again with the rows of its slot built from what
was read, in place of the RAM's, and its stage 4 writes them like any update. Up to five loads
(``LOAD_DEPTH``) are in flight, and their reads are answered in request order. Loads are offered in
order, and one at a time is in the pipeline, because the rows come from the load at the head. A
data item whose other direction may hold ranges in a record not loaded yet is taken in two parts,
so the acknowledgment part loads the record.

A direction just loaded has no slot state of its own. Its next item trusts the engine's
``rcv_nxt`` and takes ``processed`` from the record. This is exact, because every return item of
the flow was applied by its engine before the flow drained.

When the in-flight entry drains, ``mly_reasm_wb`` answers at once for a slot where no direction
buffers, at one drain per cycle. Otherwise it waits until nothing of the slot is in flight
(pipeline, allocation, compare, load, copies, record and index writes), then reads the slot's rows.
For the read, acceptance takes no item in one cycle, and the rows are read where an item would
read them. It then writes lines 0 to 2 of the record with the fields of both directions, the byte
of line 3 that holds the senders and the count marks, and all four lines of the index block of each
buffering direction. Entries of slices without a data block are written as zero, so entries of
freed data blocks are cleared. Once every write is answered, the directions stop buffering and the
drain is answered. Up to four write-backs (``WB_WAITS``) wait for their answers at a time, and
drains behind one that waits for a place wait too.

Beyond the fields of the package layout, the record and the index block keep what the slot needs
again after a load (see *Interface*, Segment memory): the sender that was charged for the record and
for each direction's blocks, the copy-failed mark of each slice, and the timestamp and conflict
mark of each range, spread over bits ``[29:20]`` of the 64 index entries.

A failed read makes the load give up the directions it covers: a failed record read loses both,
and a failed index read loses its direction. Those directions go on with nothing buffered, and
their bytes become part of a hole that the next acknowledgment or age check abandons once the
direction buffers again. Once every read is answered and before the item is offered, the load frees
the unreadable block, and the record as well when no direction is left. Only the blocks that the
unreadable block alone named stay allocated until reset: the index and data blocks of an unreadable
record, or the data blocks of an unreadable index block.

The frees of a readable record and of an index block carry the sender that the record names for
them. An unreadable record is freed with ``keep_charge`` set, because only the record itself says
which sender was charged for it, so mly_sbuf leaves the prefix counters alone and that sender stays
charged for one block until reset. The pass of an item whose load left no direction always sends a
summary, with ``rrec_valid`` clear, even when the item would send none otherwise (an age check,
an eviction or a pure acknowledgment). The flow record then never names a record that went back to
the pool, so no later load reads a block that another flow may hold.

The acknowledgment part of a data segment is the exception. Its data part, whose last pass always
sends a summary, clears ``rrec_valid`` instead. Such a summary would carry the other direction's
``rcv_nxt`` as the engine sent it with the segment. When the engine does not buffer that direction,
it takes the direction's in-order segments itself while the load is out, and the summary would then
set its ``rcv_nxt`` back. Before this rule, four of 25 seeds of ``+test=drain +loadfail=20`` failed
that way.

For example, a flow buffers ``[300, 700)`` in direction 0 and ``[500, 600)`` in direction 1 and
drains, and its next item loads the record. If the record read fails, the record goes back to the
pool and both index blocks and every data block stay allocated. If only the index read of
direction 0 fails, that index block goes back, the data blocks of direction 0 stay allocated, and
direction 1 goes on from the record as after any load. When direction 1 empties later, its index
block and the record are freed as usual.

A failed write-back reads the slot's rows again and frees every block of the flow, the data blocks named by the index, the index
blocks and the record, before the drain is answered with ``o_drain_done_lost``. mly_ctxm then
clears ``rrec_valid``, and the flow's directions go on as after a failed load.

Overlaps
--------

Compares may use one line read of the segment port in two cycles on average, with a burst of 64.
``mly_reasm_cmp`` keeps a token count that gains one every second cycle up to 64, and a segment
whose compare is decided in stage 3 takes one token for every 64-byte line its overlapping bytes
cover. A segment that finds fewer tokens than it needs is not compared (``CNT_CMP_SKIP``), sends
no conflict event, and is handled by the overlap policy as if its bytes were equal. For example, a
segment of 1,460 bytes inside a buffered range covers 23 or 24 lines, so after a quiet spell two
such segments are compared at once and a third right behind them is skipped.

The lines are counted per range in stage 2, so the tokens are checked early in stage 3. The range
decision does not wait for that check. It is made as if the segment were not compared, and an item
that goes to the compare has it replaced in stage 4 by what a retire alone decides: the ranges and
their count as they were, and no record, advance, allocation or drop. Registered copies of the
compare decision, one for every 16 bits they select, make that choice.

A data segment whose bytes overlap a buffered range and that finds its tokens leaves the pipeline
after its first pass and waits in ``mly_reasm_cmp``, which changes nothing in the slot. The overlapping
bytes are cut at slice ends like a copy, and each piece goes to mly_sbuf as an ``SB_COMPARE`` of the
frame bytes against the block. Compares are answered in order, and the unit keeps the first and
last differing byte over all pieces of the segment. Once every piece is answered, the segment goes
through the pipeline again as if it had just arrived, and that pass finds its outcome by slot
address. A segment that also needs blocks is compared first and then allocated, so it makes three
passes.

The pass that keeps the segment marks the merged range when bytes differed, sends the conflict event
(``offset`` from the stream offset of ``rcv_nxt`` and the first differing byte) and raises
``ANOM_CONFLICT`` in its summary. A segment dropped on that pass for its allocations sends nothing.
When any piece answers ``SBS_ERR``, the segment counts as not compared. The mark travels with the
range through merges, and every record of a marked range carries ``flags.conflict``, as do the frame
records of a hole filler that reaches it.

Each segment is handled by the policy in its descriptor (``desc.pkt.mode.overlap_last_wins``),
which is the one in force when its frame entered the block. Segments of one flow can therefore
carry different policies after a ``MODE`` write, and each is trimmed by its own.

Under last-wins, a segment above ``rcv_nxt`` writes over the buffered bytes with its copy job, which
then skips no range, so a segment that buffers nothing new gets a copy and an async retire as well.
A hole filler delivers its buffered part from the blocks, so ``mly_reasm_cmp`` writes its
overlapping pieces into them (``SB_WRITE_PS`` with ``TAG_OVERLAP``) before the second pass, and only after
every compare of the segment is answered, because mly_sbuf does not hold a write behind an earlier
read of its lines. A failed write marks its slice like a failed copy, so those pieces leave as gaps.
For example, with ``rcv_nxt = 100`` and a range ``[300, 500)``, a filler ``[100, 400)`` under
last-wins compares 300 to 399, writes them into the block, and then leaves as bytes 100 to 299 from
its frame and 300 to 499 from the block, where 300 to 399 are its own.

While a segment waits, its flow is locked like one waiting for allocations, and its later items
are parked, so that flow waits one memory round trip for the compare, and a hole filler under
last-wins a second one for its writes. Other flows go on. At most eight segments (``CMP_DEPTH``) wait or have an outcome not yet used,
and the conflict events waiting for mly_host count against the same eight places. A data segment of
a direction that buffers takes one of them when it is accepted, so such segments wait at acceptance
while all eight are in use, and segments of other directions never do.

Hand-back
---------

The slot state of a direction holds ``rcv_nxt``, its 48-bit stream offset, the flow ID and the
count of items processed. A fresh segment restarts the count at one, and every counted item adds
one. A segment that goes for allocations is counted only on its second pass. A summary goes back
for every counted item and for every item that changed the direction, and a hand-back follows when
the direction holds no range. The engine takes the hand-back only when the count matches its own.
Hand-backs are sent only after the engine has marked one fresh segment, because an engine that does
not mark them could match a count by chance. The summary carries ``blocks``, the flow's blocks as
charged to its quota, ``at_quota`` when that count has reached ``QUOTA_FLOW``, and ``rrec_valid``
with ``rrec_block`` while either direction of the flow buffers.

``processed`` survives a drain in the record of a direction that buffers, and is loaded with it. A
direction that holds no range at a drain has been handed back by its last counted item, because
every item was processed by then. When a record is lost, the count of its directions restarts at
one without a fresh segment and can no longer match the engine's. Such a direction is marked
untracked, in the slot state and in the record, and gets no hand-back until a fresh segment
restarts both counts, so it stays on this path.

Counters
--------

.. list-table::
   :header-rows: 1

   * - counter
     - counted
   * - ``CNT_RANGE_DROP``
     - a segment that found eight ranges and touched none
   * - ``CNT_QUOTA_DROP``
     - a segment beyond the window, one that found no buffer or cells, one whose allocations
       failed, or one at or after the lowest range while the flow was at its quota
   * - ``CNT_HOLE_EXPIRED``
     - an age check that abandoned a hole
   * - ``CNT_SEG_EVICT``
     - an eviction command that found buffered data in either direction
   * - ``CNT_CONFLICT``
     - a kept segment whose compared bytes differed
   * - ``CNT_CMP_SKIP``
     - a segment that overlapped buffered bytes and found too few compare tokens

Gap records are counted by mly_out as they leave.

Verification
------------

The unit testbench (``dv/unit/reasm``) drives the four engine channels with an engine model that
keeps the flow record's view (``rcv_nxt``, ``ooo_active``, ``sent_count``), settles in-order
segments itself and applies summaries and hand-backs as the engine does. A reference model written
from this document predicts the return items of every flow in order, with the timestamp of every
record except the gaps of failed copies. It predicts each run of segment bytes as a whole, and the
records must cut it at slice ends, and the first record of each item must carry
``release_start``. The retires of copied segments are checked as a set, because their order
depends on the memory. Every record is also checked on
its own: the offsets of each stream must be covered exactly once, a frame record must point at the
stream bytes it claims, and a block record must find the stream's bytes in the block.

The segment-memory model grants blocks from a pool of 4,096 against ``QUOTA_FLOW``, answers
allocations 13 cycles late and writes 2 to 60 cycles late, each kind in order and the two kinds in
random order, accepts requests 80 % of the time, and applies a write's bytes only when it answers.
With ``+errors`` it fails that share of the writes, and the testbench then accepts a gap for those
slices only. Frames must be freed exactly once and only after their copies are answered, blocks
must be freed exactly once and never written after they went to mly_out, every item must be
retired once, and the counters must match. A record or index write (``SB_WRITE``) must be one line
into a held block that never took segment bytes, and no copy may go into a block that took such a
write. Each run ends by acknowledging past every hole, so every direction empties and every block,
records and index blocks included, must be back in the pool, except the blocks that only an
unreadable record or index block named. A free must set ``keep_charge`` exactly when it returns a
held record block that the run made unreadable. The model keeps the lines of record and index
writes as they are answered, and a read (``SB_READ``) returns them, answered 2 to 60 cycles late (with ``+readdelay``, that many
cycles late) after every write accepted before it, in order among reads. A read of a block that is
not a held record or index block fails the run.

The engine model passes ``rrec_valid`` and ``rrec_block`` as the last summary left them, and a drain
of a flow is sent only when the flow has nothing outstanding. Its random traffic holds back while
``o_share_full`` is high, as the engines drop data for the unit then. Assertions at the end of
``mly_reasm`` check that the records of each result start at the item's ``rcv_nxt``, follow each
other without a hole or an overlap, each gap ending where its record starts, and end at the new
``rcv_nxt``. A drain of a flow with buffered data
must be answered without ``lost`` unless the run fails write-backs (``+wberr``), and a lost drain
drops the flow's ranges in the model. With ``+loadfail`` the first item after a drain makes the
record read fail for that share of the loads, every read of that block fails until it is freed,
and the model drops the flow's ranges before that item. When a load leaves no direction, the
model expects a summary with ``rrec_valid`` clear from the item that made the load, or from the
data part when the load was made by an acknowledgment part.

Compares are answered 2 to 60 cycles late (with ``+cmpdelay``, that many cycles late) from the block
bytes at that time, each after every write accepted before it, and fail when they cover a line whose
write failed. A write or free of a block while a compare of it is open fails the run. The directed
overlap tests send segments whose frames carry other bytes than the stream over a span that the test
names. The model keeps every delivered byte that differs from the stream, predicts each conflict
event by flow, and block records must hold those bytes. With ``+lastwins`` every segment carries the
last-wins policy, with ``+mixwins`` each segment carries a policy drawn at random, which the model
applies to that segment alone, and with ``+cmpfail`` every compare fails. In the ``quota`` run the engine model
offers nothing while an item is in the pipeline or waits for its compare, as it did when the
model counted working buffers in the order items were sent.

The share counts are checked in the ``share`` run against the testbench's own count: the flows it
gave a late compare and the cells of its frames that are still out, each ``ceil((payload offset +
payload + 4) / 64)`` as the engine model builds the frame length.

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
     - one engine, 40 flows, items offered one at a time
   * - ``random +cmds=10``
     - one item in ten an age check, eviction or end, with a hole timeout of 100 to 600 cycles
   * - ``drain_all``
     - pauses in which every flow drains, so every buffered direction is written back and loaded
       again by its next item; also with commands, a flow quota of 12 and a slow mly_sbuf
   * - ``many``
     - 152 flows whose two directions each buffer a range, four flows live at a time and drained
       before the next four, so 304 directions hold ranges in segment memory at once; then random
       traffic with at most eight flows live and drains in between
   * - ``drain +loadfail=20``, ``drain +wberr=10``
     - a fifth of the record loads and a tenth of the write-back lines fail
   * - ``drain +cmds=10 +errors=2 +lastwins``
     - drains of buffered flows with commands, failed copies and last-wins overlaps
   * - ``random +errors=3``, ``random +cmds=10 +errors=2``
     - 3 % and 2 % of the copies fail
   * - ``random +quota=12 +sbready=40``
     - a flow quota of 12 blocks, so allocations fail and granted blocks are freed again, with
       mly_sbuf taking a request 40 % of the time
   * - ``random +lonefin=5``
     - one data item in twenty a FIN without payload, mostly at the end of a buffered range
   * - ``random +cmds=10 +noretire=50``
     - half of the flow ends without a retire of their own
   * - ``evict``
     - both directions of a flow buffer and the flow is evicted, then it buffers again and is
       evicted after one direction emptied (so its record has moved), and a flow without data is
       evicted. Two evictions must be counted and two records allocated
   * - ``ninth``
     - eight ranges, a ninth that is dropped, a segment that joins two ranges, the same ninth again,
       then the filler of the lowest hole
   * - ``quota_fill``
     - a flow quota of 6: a range of three blocks, a segment that would need four more and is
       dropped, then the filler of the hole, which is delivered
   * - ``random +lastwins``, ``random +lastwins +errors=3 +cmds=10``
     - the random traffic under last-wins, where overlapping bytes are equal and written again
   * - ``conflict_one``, with and without ``+lastwins``
     - a range, a segment inside it whose bytes all differ, then the filler, whose records carry
       the mark
   * - ``conflict_span``, with and without ``+lastwins``, and with ``+cmpfail``
     - on two flows at once, two ranges and a segment over both and the hole, whose bytes differ
       over part of each overlap on one flow and over all of it on the other
   * - ``random +mixwins``
     - the random traffic with the policy drawn per segment, so items of one flow differ
   * - ``conflict_lead``, with and without ``+lastwins``, with both and ``+cmpfail``, and with
       ``+mixwins``
     - a filler that differs inside the range it reaches, and on another flow a segment that
       overlaps the front of a range with other bytes, then a filler that only touches the marked
       range
   * - ``conflict_equal +lastwins``
     - overlaps with equal bytes, one of them with changed bytes just beyond the overlap
   * - ``overtake +cmpdelay=400``
     - two flows of engine 0 with a range each, then on the first flow a segment whose compare is
       answered 400 cycles late and its hole filler, then the filler of the second flow. The second
       flow must be done before the first
   * - ``many_live``
     - 152 flows whose two directions each buffer a range, none drained, so 304 directions hold
       ranges in the slots at once, checked against the unit's buffering bits; then random traffic
       with drains
   * - ``park_load +readdelay=300``, also with ``+loadfail=100``
     - a flow buffers a range and drains; its next segment loads the record (reads answered 300
       cycles late), the segment behind it is parked, and a segment of another flow of the same
       engine must be done first. With ``+loadfail`` the record read fails
   * - ``share +cmpdelay=400``, with ``+share=3`` and with ``+sharecells=20``
     - five flows each with a range get a segment over it, whose compare is answered 400 cycles
       late, and a segment behind it; the held flows and cells and the share flag are checked
       before, while the compares wait and after
   * - ``ack_hole``
     - rcv_nxt r, ``[r + 2920, r + 5840)`` buffered, a pure acknowledgment of ``r + 1460``, then
       ``[r, r + 1460)`` with its new rcv_nxt; exactly 1,460 gap bytes and the records reach
       ``r + 5840``
   * - ``cmp_burst``
     - twenty flows with a range of 2,000 bytes each get a segment of 1,460 bytes inside it at
       once; compares must be skipped, and the compare lines asked for never exceed 64 plus one in
       two cycles since reset (checked in every run)
   * - ``park_full +readdelay=2000``
     - four flows, one per engine, buffer a range and drain, then each gets 100 segments while its
       record load waits 2,000 cycles; more items are parked than the park memory holds, engine
       items must wait for an entry, and every item is delivered
   * - ``drain_fill``
     - a flow buffers a range and drains, and the filler of its hole loads the record and releases
       both pieces
   * - ``load_lost``
     - four flows buffer and drain, then their loads fail: flow 0 on its record, flow 1 on the
       index block of direction 0 while direction 1 buffers on, flow 2 on the index block of its
       only buffering direction, flow 3 on both index blocks. A data segment, a hole filler, a pure
       acknowledgment and an eviction make the loads. At the end exactly the blocks that the
       unreadable blocks alone named, as read from segment memory, are still allocated, and only
       flow 0's record was freed with ``keep_charge``

Commands are 2 % of the items in the other runs. With assertions on (``make unit U=reasm``), all
49 runs pass.

Limitations
-----------

* The waiting items stay in their units (five record loads, five allocations of which one is
  asked at a time, eight compares), not in a wait memory of 256 entries. While a unit is full, an
  item that may need it waits at acceptance, and so do the engines behind it. Compares and loads of
  different flows are in flight together; allocations are asked for one segment at a time.
* Back-to-back items of one flow are not forwarded from stage 4, so every item that follows
  another of its flow within six cycles is parked and replayed.
* A parked slot is offered one item per pass through stage 4, so a flow whose items arrive faster
  than one in seven cycles keeps its list until they slow down.
* Nothing bounds the parked items until the engines drop segments for the share. When the park
  memory is full, an engine item that must be parked holds up its whole engine queue, including
  items of flows that do not wait.
* The heads and tails of the park lists, the queued and part-done bits of each slot and the links
  are flip-flops (about 5,000), as are the held buffering bits (512).
* A result carries the whole index of its direction (1,344 bits) through a return queue of four
  entries per engine, a RAM behind an output stage of two flip-flop entries, and the record load
  keeps the record and both index blocks of five loads in flip-flops. The write-back keeps the rows it read (about 5,500 bits) in flip-flops.
* The index blocks of a loaded direction are read whole at the load, four lines each, rather than
  the lines in use, and the drain waits for the write-back's answers.
* A direction waits while copies into its blocks are out, so a flow that buffers one segment after
  another takes them at about one per memory round trip.
* A direction whose record was lost stays on this path until a fresh segment, because its count no
  longer matches the engine's.
