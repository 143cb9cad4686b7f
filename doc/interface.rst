Malayaite-SFE interface specification
=====================================

Malayaite-SFE takes the two directions of a 100GbE tap, tracks the TCP and UDP flows it sees in a flow
table in external memory, and hands each flow's bytes to the host in order, as data records on one
output stream with a queue number. This document specifies everything that can be seen at the block's
ports and registers. The reference model and the top-level tests are written from it. Unit boundaries
inside the block are in *Unit boundaries*, and the unit documents describe each unit's pipeline.

Numbers in this document are decimal unless written with ``0x``. Byte ``i`` of a 512-bit data bus is
bits ``[8i+7:8i]``, and byte 0 is the first byte on the wire. Multi-byte protocol fields keep network
byte order inside the data bytes. Fields of the record header, commands and events are packed structs
of ``mly_pkg``, whose first-declared field holds the most significant bits.

Clock and reset
---------------

The block has one clock, ``i_clk`` (360 MHz), and one synchronous active-low reset, ``i_rst_n``.
Every port belongs to this clock domain. The clock crossings from the MACs and from the host DMA lie
outside the block.

While ``i_rst_n`` is low, no port accepts a transfer: every ``tready``, ``awready``-side ``valid``,
``o_pready`` and ``o_cmd_tready`` is low, and every output ``valid`` is low. A reset clears all
control state, every on-chip table (in-flight table, transaction memory, packet store free lists,
context cache, half-open table, hint array, output queues and credits) and every counter, and sets
every register to its reset value. Flow records in external memory are not touched, and a reset
leaves the datapath disabled until software enables it. Beats of a frame that was cut by reset are
dropped, and the MACs are reset with the block, so the first beat after reset starts a frame. AXI transactions in flight at reset are abandoned, so the memory models must also be reset
with the block. The first cycle after ``i_rst_n`` rises may carry a transfer on any port: a frame's
first beat, an APB access or a credit return.

After reset the datapath stays disabled (``CTRL.DP_ENABLE = 0``). Frames received meanwhile are
accepted and counted in ``CNT_RX_DISABLED``, and nothing else happens to them. Software sets
``TABLE_LOG2``, starts table initialization with ``CTRL.INIT_START``, waits for ``STATUS.INIT_DONE``
and then sets ``CTRL.DP_ENABLE``.

After reset the half-open table clears its sets for 16,384 cycles and holds descriptors meanwhile.
Frames received then wait in the packet store, and the inputs are held off once it is full.

Ports
-----

MAC inputs
~~~~~~~~~~

Two AXI4-Stream inputs, ``rx0`` and ``rx1``, one per tap direction. ``rx0`` and ``rx1`` carry the
same kind of traffic, and either may carry the initiator of a connection.

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - port
     - width
     - meaning
   * - ``i_rxN_tvalid``, ``o_rxN_tready``
     - 1
     - beat handshake
   * - ``i_rxN_tdata``
     - 512
     - frame bytes from the destination MAC address on, without FCS
   * - ``i_rxN_tkeep``
     - 64
     - contiguous from byte 0; only the last beat may be partial
   * - ``i_rxN_tlast``
     - 1
     - last beat of the frame
   * - ``i_rxN_tuser``
     - 66
     - ``[65:2]`` timestamp (sampled on the first beat), ``[1]`` truncated and ``[0]`` FCS error
       (both sampled on the last beat)

A frame shorter than 14 bytes is malformed (runt). The input accepts one beat per cycle. It is held off only while the
packet store has no free cell for the beat or the descriptor path behind the parser is full. Frames
longer than 2,048 bytes are accepted whole, stored up to 2,048 bytes and handled as malformed.

Memory ports
~~~~~~~~~~~~

Three AXI4 manager ports with 512-bit data: ``tab0`` and ``tab1`` hold the flow table, ``seg`` holds
the segment memory. Each port has the usual five channels with these signals (``P`` is the port).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - signals
     - use
   * - ``o_P_awvalid``, ``i_P_awready``, ``o_P_awid[8:0]``, ``o_P_awaddr[33:0]``, ``o_P_awlen[7:0]``,
       ``o_P_awsize[2:0]``, ``o_P_awburst[1:0]``
     - write address; size is always 6 (64 bytes), burst always INCR
   * - ``o_P_wvalid``, ``i_P_wready``, ``o_P_wdata[511:0]``, ``o_P_wstrb[63:0]``, ``o_P_wlast``
     - write data, in the order of the write addresses
   * - ``i_P_bvalid``, ``o_P_bready``, ``i_P_bid[8:0]``, ``i_P_bresp[1:0]``
     - write response
   * - ``o_P_arvalid``, ``i_P_arready``, ``o_P_arid[8:0]``, ``o_P_araddr[33:0]``, ``o_P_arlen[7:0]``,
       ``o_P_arsize[2:0]``, ``o_P_arburst[1:0]``
     - read address
   * - ``i_P_rvalid``, ``o_P_rready``, ``i_P_rid[8:0]``, ``i_P_rdata[511:0]``, ``i_P_rresp[1:0]``,
       ``i_P_rlast``
     - read data

Addresses are byte addresses and bursts never cross a 256-byte boundary. On ``tab0`` and
``tab1`` the write IDs 256 to 511 belong to write-backs, which never read. The block uses AXI IDs
freely: the memory may return responses of different IDs in any order, and responses of one ID in
issue order. Writes of one ID to one address take effect in issue order, as AXI requires. The block
keeps its own order where it needs one (see Ordering), so no response order between the read and
write channels is assumed. ``OKAY`` is the only successful response; ``SLVERR``
and ``DECERR`` are errors (see Errors).

Output stream
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - port
     - width
     - meaning
   * - ``o_out_tvalid``, ``i_out_tready``
     - 1
     - beat handshake
   * - ``o_out_tdata``
     - 512
     - record payload, first payload byte in byte 0 of the first beat
   * - ``o_out_tkeep``
     - 64
     - contiguous from byte 0; all ones except on the last beat; all zero on a record without payload
   * - ``o_out_tlast``
     - 1
     - last beat of the record
   * - ``o_out_tdest``
     - 4
     - queue number
   * - ``o_out_tuser``
     - 209
     - record header ``out_hdr_t``, the same on every beat of a record
   * - ``i_credit_valid``, ``i_credit_queue[3:0]``, ``i_credit_beats[15:0]``
     - 
     - credit return: adds ``i_credit_beats`` beats to the queue's credit; always accepted

Records are never interleaved on the stream. A record starts only when its queue has credit for all of
its beats, and its beats are then taken from that credit. Credits start at zero after reset.

Host command and event streams
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two 128-bit AXI4-Stream ports toward the host DMA: ``i_cmd_tvalid``, ``o_cmd_tready``,
``i_cmd_tdata[127:0]``, ``i_cmd_tlast`` for commands, and ``o_evt_tvalid``, ``i_evt_tready``,
``o_evt_tdata[127:0]``, ``o_evt_tlast`` for events. Formats are under Commands and Events.

APB
~~~

``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr[15:0]``, ``i_pwdata[31:0]``, ``o_prdata[31:0]``,
``o_pready``, ``o_pslverr``. APB4 without ``pprot`` and ``pstrb``; every access is a whole 32-bit
word. The register map is under Registers.

Flow identity
-------------

A flow is a TCP or UDP conversation between two endpoints (address and port) in one VLAN. Its
canonical key ``flow_key_t`` orders the endpoints so that both directions produce the same key: the
``lo`` endpoint has the lower address, or the lower port when the addresses are equal. IPv4 addresses
occupy the low 32 bits with the upper 96 zero, and ``ipv6`` tells the families apart. ``vid`` is the
outer VLAN ID, or 0 for an untagged frame. A packet's ``dir`` is 1 when its sender is the ``hi``
endpoint.

Two keyed hashes of the key, H1 and H2, are defined in *Flow key and direction merge*, section
*Hash* (unit document of mly_key), with the keys ``H1_KEY`` and ``H2_KEY``. H1 selects the table bucket and H2 the home way,
the half-open set and the output queue. Both are symmetric because the key is canonical.

The flow ID is 32 bits, ``{bucket[21:0], way[1:0], gen[7:0]}``: the flow's place in the table and
the generation of that place, which grows by one (modulo 256) with every flow inserted there, so the
first flow at a place after table initialization has generation 1. A reused place therefore never
carries the old flow's ID until 256 flows later.

Record directions are relative to the initiator. Direction 0 is from the initiator to the responder.
The initiator is the sender of the SYN, or for a flow picked up mid-stream or a UDP flow, the sender of
its first packet.

Flow life
---------

Handshake and promotion
~~~~~~~~~~~~~~~~~~~~~~~

A SYN (SYN set, ACK clear) creates a half-open entry for its key, or refreshes the one there. A
SYN-ACK in the reverse direction whose acknowledgment number is the SYN's sequence number plus one
advances the entry. The initiator's next segment with ACK set, without SYN or RST, whose
acknowledgment number is the SYN-ACK's sequence number plus one completes the handshake. SYN and SYN-ACK segments never produce
records and never reach the flow table. The completing segment looks up the flow table, and on a miss
inserts the flow with both initial sequence numbers and the negotiated window scales. It is then
processed as the flow's first segment.

A completed handshake whose key hits a flow already in the table with other initial sequence numbers
ends that flow (flow-end event with reason ``END_REUSED``, ``CNT_REUSED_PORTS``) and starts a new flow
in the same place with the next generation. The new flow takes the place without a table insert, so
``CNT_TAB_INSERT`` does not count it, and its anomaly flags start with the reused-ports bit (bit 7).

Mid-stream pickup
~~~~~~~~~~~~~~~~~

With ``MODE.PICKUP_EN`` set, a TCP segment without SYN or RST that misses the table and has no
completed handshake inserts the flow from that segment. Its sender becomes the initiator, its
direction starts at its sequence number, and the reverse direction starts at its acknowledgment
number when ACK is set. Such a flow has ``flags.pickup`` on its records, and its window checks assume
the largest window scale (14). Without pickup such a segment is untracked (``CNT_UNTRACKED``).

UDP
~~~

A UDP datagram inserts its flow on a miss. Every datagram becomes one data record in arrival order.
The offset of a datagram is the number of payload bytes sent before it in its direction.

Half-open table limits
~~~~~~~~~~~~~~~~~~~~~~

The half-open table has 65,536 entries in 16,384 sets of four, selected by ``H2[15:2]``. A SYN
creates an entry or restarts its age, and the SYN-ACK that advances an entry restarts its age too.
Among entries of one kind, the oldest is the one created, refreshed or advanced longest ago. The
order is that of the updates as the block applies them, not of their record times, which are often
equal. A SYN that finds its set full evicts the oldest entry that has seen only its SYN (``CNT_HO_EVICT_SYN``). An entry that has
seen its SYN-ACK is evicted only when the set holds nothing else (``CNT_HO_EVICT_SYNACK``). An entry
expires when it is older than the effective timeout: ``HO_TIMEOUT`` shifted right by the shift of the
highest step of ``HO_STEP0..3`` whose threshold the occupancy has reached when the set is judged
(so the expiries of one sweep lower the step as they go), and never less than
``HO_SYNACK_FLOOR`` for an entry that has seen its SYN-ACK (``CNT_HO_EXPIRED``). Time is the frame
timestamp shifted right by ``TIME_SHIFT``. An effective timeout of 2^31 units or more acts as
2^31 - 1, because ages compare in serial-number order.

An expired entry is freed by the next TCP segment of its set or by a sweep, whichever comes first,
and counts once in ``CNT_HO_EXPIRED`` when it is freed. The sweep visits the 16,384 sets in order,
one in every cycle in which no TCP descriptor enters the half-open table and at least one every 64
cycles, and judges each set at the record time of the last descriptor. ``HO_OCCUPANCY`` counts an
expired entry until it is freed. Once the input has been idle for two passes (32,768 cycles), every
entry that had expired at the time of the last descriptor is freed and counted.

Table placement
~~~~~~~~~~~~~~~

The table has ``2**TABLE_LOG2`` buckets of four ways. A flow's bucket is ``H1 mod 2**TABLE_LOG2`` and
its home way is ``H2[1:0]``. Ways 0 and 1 form pair 0 and ways 2 and 3 pair 1. An insert takes the
home way if it is free, then the other way of the home pair, then the lower free way of the other
pair. When all four ways are valid, the ways are ranked: closed flows first (state closed or reset),
then by last-seen time, oldest first, then by way number. Ways whose flow is live in an engine or
held in the context cache are skipped. A flow is held in the cache from the end of its live period
until a fill of its cache set evicts it. The set is the bucket index modulo 1,024 and holds four
flows, and a fill takes a free line or the set's next line in round-robin order, so in a table of at most 1,024 buckets a bucket's flows stay cached and a full bucket refuses
new flows. The first remaining way's flow is ended (flow-end event,
reason ``END_REPLACED``, ``CNT_TAB_REPLACED``) and the new flow takes its place. The record that an insert
writes has ``first_seen`` and ``last_seen`` set to the time of the inserting packet, so a flow
whose table copy is still its insert record ranks by the time it started. When every way is
live or cached, the insert fails (``CNT_TAB_INSERT_FAIL``) and the packet is untracked.

Ending a flow
~~~~~~~~~~~~~

A flow ends on an accepted RST, on the age walk (idle or closed timeout), on a host delete or flush,
when it is replaced, on a reused handshake, or on a write error. Every end emits one flow-end event
with the flow's counters and reason, and the flow's place in the table becomes free. A flow that
ends with buffered out-of-order data first abandons its holes as gaps and delivers the buffered
bytes, so its streams still cover every offset once.

A flow whose last gap record finds its queue full stays in the table, marked ending (record state 4),
and keeps its end reason. Every visit of the age walk sends it an age command, whatever its age, and
the command tries the end again. A delete or flush of an ending flow does the same and reports the
kept reason. An ending flow is never chosen for replacement, and its packets are handled as
untracked (``CNT_UNTRACKED``) until the end is out.

Every flow end is counted once by its reason, also when its flow-end event is dropped on a full event
queue: ``CNT_END_FIN``, ``CNT_END_RST``, ``CNT_END_IDLE`` (idle timeout), ``CNT_END_HOST`` (delete or
flush), ``CNT_END_REPLACED`` and ``CNT_END_WRITE_ERR``. A closed flow ended by its closed timeout
reports ``END_FIN``. An end by a reused handshake (``END_REUSED``) is counted in
``CNT_REUSED_PORTS`` only.

A packet that reaches a flow's context after the flow ended, by an RST or any other end, while that
context is still held on chip, is handled as untracked (``CNT_UNTRACKED``), as after a flush. Later
packets may start the flow anew.

Aging
~~~~~

The age walk reads the flow table one bucket at a time, from bucket 0 to the last bucket of the
configured size and then from bucket 0 again, and the context cache beside it. It starts a bucket
every ``WALK_INTERVAL`` cycles while ``CTRL.DP_ENABLE`` is set, and setting ``DP_ENABLE`` restarts
it at bucket 0. It never makes up a start that it had to delay because 32 reads were in flight, its
commands had not yet entered the merge, or the cache lines of the last bucket were not yet read.
A bucket start first reads the four lines of the bucket's cache set (the set is the bucket number
modulo 1,024) and then the bucket, 8 beats, 4 on each table port. At the reset interval of 64 cycles
the walk takes 0.125 of the 2.0 beats per cycle that the two ports give and reads one cache line
every 16 cycles, and one pass over 4 Mi buckets takes 268 million cycles (0.75 s). The cache lines
are read only in cycles that lookups and cache evictions leave free, and a bucket start takes at
least 8 cycles, so a smaller ``WALK_INTERVAL`` acts as 8 or more. ``WALK_INTERVAL = 0`` stops the
walk, and flush still works.

The block's time is the largest frame timestamp that has passed the direction merge since reset,
malformed frames included, and 0 before the first frame. Its record time ``now`` is that timestamp
shifted right by ``TIME_SHIFT``, taken to 32 bits. Every command, from the host or from the walk,
carries the block's time of the cycle it was handed to the command merge, and a gap or data record made by a command
carries that time in ``ts``.

For every valid way it reads, the walk sends an age command for the flow when the deciding copy of
its record has state ending, has out-of-order data buffered in either direction, or when
``now - last_seen`` taken as an unsigned 32-bit number is larger than the smallest of
``IDLE_TIMEOUT``, ``CLOSED_TIMEOUT`` and ``HOLE_TIMEOUT``. The deciding copy is the cached record
when the bucket's cache lines, read just before the bucket, held the flow (same bucket, way and
generation), with ``now`` of that cache read. Otherwise it is the record read from the table. The
table record may be older than the flow's latest state, which can sit in an engine or may have entered
the cache since, but an older copy only has an older ``last_seen``. The walk therefore sends a
command to every flow that may have timed out, and the command decides on the latest state.

An age command reaches the flow's current context in order with its packets, like a host command
(see Ordering). Let ``idle`` be the command's ``now`` minus the flow's ``last_seen`` in 32-bit serial
arithmetic, counted as 0 when negative (the flow was seen after the command was made). The command
then does the following, in order:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - condition
     - outcome
   * - the flow is ending
     - the end is tried again, with the kept reason
   * - a direction has buffered data and its hole age (``now - hole_since``, serial) is greater than
       ``HOLE_TIMEOUT``
     - the lowest hole of that direction is abandoned as one gap record up to the first buffered
       range, the buffered bytes that now follow ``rcv_nxt`` are delivered, ``CNT_HOLE_EXPIRED``
       counts and the hole age restarts at ``now``; the flow stays
   * - the flow is closed (an accepted FIN in both directions) or reset, and ``idle`` is greater than
       ``CLOSED_TIMEOUT``
     - the flow ends with ``END_FIN``
   * - otherwise, ``idle`` is greater than ``IDLE_TIMEOUT``
     - the flow ends with ``END_IDLE``
   * - none of these
     - nothing, and no record or event

A direction's hole age counts from the time it first buffered data while it had none buffered, and
restarts when the timeout abandons a hole, so a command abandons at most one hole per direction.
For example, with ``HOLE_TIMEOUT = 100`` a direction that buffered data at time 1000 behind a hole at
``rcv_nxt = 5000`` and holds ranges from 6000 and from 9000 sends, on the first command after time
1100, a gap from 5000 to 6000 and the bytes of the first range. The hole before 9000 stays until a
command comes more than 100 units after that one. A timeout of 2**31 or more never expires. The walk takes no
decision itself, so a flow ends at the first visit of its bucket after it has timed out. Between
timing out and ending, a flow waits at most one pass of the walk.

The requirements' corner case is a flow that the walk finds idle while one of its packets waits on a
table miss. The packet entered the merge before the command, so the command is parked behind it and
reaches the context after it. The packet's records are delivered and ``last_seen`` moves to the
packet's time. That time is at most a few cycles older than the command's ``now``, or later, so the
command finds the flow recently seen and the flow stays. It ends on a later visit only if it is idle
then.

Flush
~~~~~

A flush is started by the host command with opcode 5 or by ``CTRL.FLUSH_START``. It runs one pass of
the walk over every bucket of the configured size, from bucket 0, and sends a flush command to every
valid way it reads, whatever the flow's age. A flush command ends its flow with ``END_HOST`` (or the
kept reason of an ending flow), after the flow's packets that entered the merge before it. The
periodic walk pauses meanwhile and goes on from where it stopped. A bucket whose read fails is left
as it is by that pass (``CNT_MEM_RD_ERR``). A flow whose table write failed and that is still on
chip is not ended by a flush, because its place reads as empty. It ends on a later pass, once its
write-back has restored the place.

While the block has had a lookup or write-back for the flow table in the last 32 cycles, the pass
reads one bucket every 32 cycles, which takes 0.25 of the 2.0 table beats per cycle. On a quiet table
it reads as fast as the merge takes its commands, with up to 32 reads in flight. The cache is not read
by a flush.

A flush command is sent only while the event queue has room for the flow-end event of every flush
command still on its way to its flow, so no flow-end event of a flush is dropped while the host takes
every event beat at once, and while no other unit fills the queue. A pass then ends at most one flow
per three cycles, the rate of the event port, and in the unit testbench of the age walk, whose flush
commands take 2 to 140 cycles to reach and leave their engine, a pass ended 177 flows in 840 cycles.

``STATUS.FLUSH_BUSY`` is set from the cycle after the start (the access phase of the ``CTRL`` write,
or the command's last beat), so a ``STATUS`` read whose setup phase follows the start reads it set,
until the pass has read its last bucket and every one of its flush commands has been applied
to its flow. A host flush then sends its completion event (status 0), which follows the flow-end
event of every flow that the pass ended. There are two exceptions. A flow that was already ending
(see Ending a flow) when its flush command reached it may report its end after the completion event.
After a table read error on a lookup during the pass, flush commands that had not yet been
dispatched to an engine at the time of the error may be applied after the completion event. A flush requested
while a pass runs, or while ``CTRL.DP_ENABLE`` is 0, waits, and the next pass serves every request
made before it starts.

Packets keep flowing during a flush and are handled as usual. A flow whose bucket the pass has not
read yet ends when its flush command reaches it. A packet that reaches the flow's context after the
flush command ended it, while that context is still held on chip, is handled as untracked
(``CNT_UNTRACKED``). Later packets miss the table and may start the flow anew (a completed handshake,
or mid-stream pickup), and so may the packets of a flow that was inserted into a bucket the pass had
already read. Such flows are not ended by that flush, so a flush under traffic leaves the table
holding only flows that started during the pass.

Stream processing
-----------------

Each direction of a TCP flow keeps ``rcv_nxt``, the sequence number of the next byte it will deliver.
The stream offset of sequence number ``s`` is the count of stream bytes from the direction's first
byte (the byte after the SYN, or the pickup segment's first byte) to ``s``, as a 64-bit number that
keeps counting through sequence-number wraps. Sequence numbers compare in 32-bit serial arithmetic.

In-order segments
~~~~~~~~~~~~~~~~~

A segment with payload ``[seq, seq + len)`` whose direction holds no buffered data is handled at once:

* ``seq + len`` at or before ``rcv_nxt``: every byte was delivered already. The segment is dropped
  and counted in ``CNT_RETRANS_TRIM``, unless it carries a FIN at ``rcv_nxt``. Such a segment is not
  trimmed, and its FIN is accepted.
* ``seq`` at or before ``rcv_nxt`` and ``seq + len`` after it: the bytes from ``rcv_nxt`` on are
  delivered as one data record at the offset of ``rcv_nxt``, and ``rcv_nxt`` moves to ``seq + len``.
  Bytes before ``rcv_nxt`` are never delivered again, whatever their content (first wins against
  delivered data).
* ``seq`` after ``rcv_nxt``: the segment opens a hole and goes to the out-of-order path.

A FIN is accepted when its sequence number (``seq + len``) equals ``rcv_nxt`` after the segment's data
and lies in the window (see RST and FIN window), and the data record of that segment then carries
``flags.fin``. A segment that delivers no new bytes produces no record.

Out-of-order segments
~~~~~~~~~~~~~~~~~~~~~

Once a direction has a hole, every later segment of that direction goes to the out-of-order path,
except those settled at once: a segment entirely before ``rcv_nxt`` is dropped as above, and a data
segment that starts beyond the lowest hole while the flow is at its quota is dropped
(``CNT_QUOTA_DROP``). A segment that fills the hole is never dropped for quota. The out-of-order path
keeps up to eight buffered ranges per direction, trims overlaps with buffered bytes by the overlap
policy (``MODE.OVERLAP_LAST_WINS``), compares the overlapping bytes and raises a conflict event when
they differ, and releases ranges as data records when they become contiguous with ``rcv_nxt``. A
hole is abandoned as a gap record when the reverse direction acknowledges past its end, when it is
older than ``HOLE_TIMEOUT``, or when its blocks are evicted. An acknowledgment that falls inside the
lowest hole gives up only the bytes below it: they leave as one gap record, ``rcv_nxt`` moves to the
acknowledgment, and the rest of the hole stays open. For example, with ``rcv_nxt`` at 1,000 and
``[3,920, 6,840)`` buffered, an acknowledgment of 2,460 sends a gap ``[1,000, 2,460)``, and a later
segment ``[2,460, 3,920)`` is delivered together with the range. The acknowledgment of every segment
counts, whatever it carries, except that of an RST, a SYN or a segment outside the window. A ninth range or a segment over quota is
dropped (``CNT_RANGE_DROP``, ``CNT_QUOTA_DROP``) and its bytes end up inside a gap.

The out-of-order path may hold only a share of the block's in-flight entries and packet-store cells
with segments that wait for segment memory (a record load, a block allocation or an overlap compare)
or that wait behind such a segment of their flow. The share is set in ``OOO_SHARE`` and the amount
held is read in ``OOO_HELD``. While either part is used up, a data segment that would go to the
out-of-order path for its bytes is dropped by its engine and counted in ``CNT_OOO_SHARE_DROP``
(not in ``CNT_OOO_SEGMENTS``), and its bytes end up inside a gap. Its acknowledgment, FIN and RST are
ignored with it. Overlap compares may use a fixed part of the segment port's read beats, one beat
in two on average with a burst of at most 64. A segment whose compare finds no beats left is not
compared (``CNT_CMP_SKIP``), sends no conflict event, and is trimmed by the overlap policy as if its
bytes were equal.

Whether a direction has a hole is judged on its state after every earlier segment of the flow was
handled in full. A segment that fills the lowest hole releases every range it makes contiguous with
``rcv_nxt`` at once, so the next segment of that direction finds no buffered data and is handled in
order, even while the released records are still being read from segment memory. Each segment
counts once in ``CNT_OOO_SEGMENTS`` when it goes to the out-of-order path for its bytes or for its
acknowledgment:

* for its bytes, a segment with payload that starts after ``rcv_nxt``, and a segment with payload
  or FIN of a direction that has a hole, unless it is settled at once as above
* for its acknowledgment, a segment with ACK set whose acknowledgment passes ``rcv_nxt`` of the
  reverse direction while that direction has a hole, a pure ACK included

Segments outside the window and RSTs never count. For example, with ``rcv_nxt`` at stream offset
1000 and the range ``[1200, 1300)`` buffered, a segment ``[1000, 1200)`` fills the hole and counts.
A segment ``[1300, 1400)`` right behind it is delivered in order and does not count, even when it
arrives while the records of ``[1200, 1300)`` are still leaving.

The bytes of a segment that lie inside buffered ranges are compared with the buffered bytes before
the overlap policy is applied. Bytes before ``rcv_nxt`` are trimmed first, so delivered bytes are
never compared. A segment dropped for its quota or the window sends no event. When at least one
compared byte differs, the segment sends exactly one conflict event (type 2) in its own direction,
counts once in ``CNT_CONFLICT`` and raises anomaly bit 3. The event's ``offset`` is the stream
offset of the first differing byte, and its ``len`` reaches the last differing byte, so it also
spans equal bytes and holes in between. For example, with ranges ``[300, 400)`` and ``[500, 600)``
buffered, a segment ``[350, 550)`` whose bytes all differ from the buffered ones sends one event
with offset 350 and length 200, although bytes 400 to 499 fill a hole. Under first-wins the buffered
bytes are kept. Under last-wins the segment's bytes replace them, and this holds for a segment that
fills the lowest hole too. A segment is handled by the policy that was set when it entered the
block. A segment that fills the lowest hole is merged with the ranges it reaches before they are
released, so every data record it delivers, from its frame or from segment memory, carries
``flags.conflict`` when its own bytes differed or when a range it reaches is marked. Gap records
never carry the flag.

Buffered data is kept in segment memory in slices of 256 stream bytes. When a direction first
buffers data, its window base is the stream offset of ``rcv_nxt`` rounded down to a multiple of 256,
and it moves up by whole slices once no buffered byte is left below it. The blocks a flow holds are
its reassembly record, one index block per direction that buffers data, and one data block for each
slice that holds a buffered byte. A data block is freed when its last buffered byte is released or
dropped. The blocks a segment needs are allocated in this order: the reassembly record when the
flow has none, the index block when the direction has none, then the data blocks. A segment whose
kept bytes need more blocks than it can get keeps none of them (``CNT_QUOTA_DROP`` once), and the
blocks it did get are freed. Its allocations count one refusal, by the first check that failed
(see Quotas). A segment that fills the lowest hole
is delivered from the packet store and needs no block for those bytes.
``flags.conflict`` is set on every record released from a range into which a conflicting overlap
was merged.

Released bytes are cut into records by where they come from:

* A released range leaves as one data record per slice piece. It is cut at every stream offset
  that is a multiple of 256, and every piece carries the timestamp of the range.
* A segment that fills the lowest hole delivers its own bytes from its frame, as one data record
  for each hole it fills and one for its bytes above the last range it reaches. These records are
  not cut at slices and carry the segment's timestamp. The ranges it reaches leave in between, in
  stream order.
* A gap record carries the timestamp of the segment or command that abandoned the hole. A slice
  piece whose copy failed leaves as a gap with the timestamp of the segment or command that
  released it.

A FIN without payload above ``rcv_nxt`` and in the window is buffered with the range that ends at
its sequence number. It is ignored when no range ends there, also when the direction buffers
nothing. An ignored FIN is not counted, and a range that grows up to its sequence number later
leaves without it. ``flags.fin`` of a buffered FIN goes on the last record of the range that ends
at it.

A range carries one timestamp. A segment that overlaps or touches no range opens a new range with
its frame's timestamp. A segment that overlaps or touches ranges is merged with them, and the
merged range keeps the timestamp of the lowest of those ranges (the one with the lowest start),
also when the segment starts below it or fills the hole between two of them. The timestamp of a
merging segment is therefore never kept. A range is always released whole and never trimmed, and
a range that a segment extends downward or upward keeps its own timestamp.

For example, let ``rcv_nxt`` be at stream offset 1000, with range ``[1200, 1300)`` from a frame
with timestamp 5 and range ``[1400, 1500)`` with timestamp 7. A segment ``[1250, 1450)`` with
timestamp 9 leaves one range ``[1200, 1500)`` with timestamp 5, and so would a segment
``[1150, 1450)``. A segment ``[900, 1600)`` with timestamp 11 then leaves four records: 1000 to
1199 from its frame with timestamp 11, 1200 to 1279 and 1280 to 1499 from segment memory with
timestamp 5, and 1500 to 1599 from its frame with timestamp 11.

A failed segment-memory access never delivers wrong bytes:

.. list-table::
   :header-rows: 1

   * - failed access
     - outcome
   * - copy of segment bytes into a data block
     - those bytes are never delivered. Each record of their 256-byte slice leaves as a gap record
       of the same offset and length when it is released, and the block is freed then
   * - read of buffered bytes for the overlap compare
     - no compare is made for the whole segment, even where its other reads succeeded: no conflict
       event, no count and no ``flags.conflict`` mark. The overlap policy applies as usual
   * - read of a block for an output record
     - a gap record of the same offset and length goes out instead
   * - load of a reassembly record or an index block
     - the buffered bytes of the directions it covers are lost (both for the record, one for an
       index block). Such a direction goes on with nothing buffered, so its lost bytes fall into
       the hole that the next acknowledgment or age check abandons as a gap once the direction
       buffers again. The next summary of the flow clears ``rrec_valid`` when no direction is left.
       The unreadable block itself is freed, and so is the record when no direction is left.
       Blocks that only the unreadable block named stay allocated until reset. An unreadable
       record's block stays charged to its sender's prefix counter until reset, because nothing
       readable names that sender
   * - write-back of a reassembly record or an index block at a drain
     - the drain is answered with ``lost`` and every block of the flow is freed. The flow record is
       written with ``rrec_valid`` clear and with ``ooo_active``, ``sent_count``, ``range_count``,
       ``hole_end``, ``blocks`` and ``at_quota`` of both directions cleared, and ``rcv_nxt`` as it
       was. Both directions go on in order from ``rcv_nxt``, a later segment above it opens a new
       buffer, and the lost bytes become a gap through the usual hole rules (an acknowledgment past
       that hole, the hole timeout or an eviction)

RST and FIN window
~~~~~~~~~~~~~~~~~~

The receive window of a direction is ``[rcv_nxt, rcv_nxt + W)``, where ``W`` is the last window
advertised by the other side in a segment that was accepted, shifted by that side's window
scale. Until the other side has sent such a segment, ``W`` is 65,535 shifted by that scale, because
the windows of the SYN and the SYN-ACK are not kept. A segment with payload whose ``seq`` lies ``W``
or more ahead of ``rcv_nxt`` is outside the window, so with ``W = 0`` even payload at ``rcv_nxt``
is. It is dropped, counted in ``CNT_OOW_DATA`` and raises anomaly bit 2. An RST is accepted when its
sequence number lies in the window. An RST exactly at the right edge ``rcv_nxt + W`` is outside and
ignored (``CNT_OOW_RST``). An RST at ``rcv_nxt`` with ``W = 0`` is accepted. An accepted RST ends
the flow with reason ``END_RST``.

The sequence number of a FIN is ``seq + len``. A FIN is in the window when that number lies in the
window as it stood before the segment, or equals ``rcv_nxt``. A FIN outside the window is ignored and
counted (``CNT_OOW_FIN``), and the segment's payload is handled as if it had no FIN. For example, with
``rcv_nxt = 1000`` and ``W = 500``, a segment at 900 with 200 bytes and FIN delivers bytes 1000 to
1099, and its FIN at 1100 is accepted. With 600 bytes, bytes 1000 to 1499 are delivered and the FIN at
1500 is ignored. A FIN alone at 999 is ignored.

An accepted FIN holds a sequence number of its own, so the window of its direction then starts one
past it. A copy of that FIN, alone or with its data, is therefore outside the window and counted in
``CNT_OOW_FIN``.

Per-flow actions
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - action
     - records
   * - reassemble (0)
     - data and gap records as above
   * - headers only (1)
     - one header record per segment with the frame's bytes up to the start of the L4 payload
   * - bypass after N bytes (2)
     - data records until each direction has delivered ``N`` bytes, then none; the flow stays tracked.
       ``N`` counts the direction's stream offset, bytes not delivered under an earlier action
       included, and the record that crosses ``N`` is cut at ``N``
   * - drop (3)
     - no records (``CNT_ACTION_DROP`` per segment)

A new flow takes ``MODE.DEFAULT_ACTION`` and ``DEFAULT_BYTE_LIMIT``. The set-action command changes
them for a live or stored flow.

Output records
--------------

Every record has a header ``out_hdr_t`` in ``o_out_tuser``:

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``rtype``
     - 3
     - 0 data, 1 gap, 2 header, 3 exception
   * - ``flow_id``
     - 32
     - flow ID; zero for exception records
   * - ``dir``
     - 1
     - 0 from the initiator, 1 toward it
   * - ``offset``
     - 64
     - stream offset of the first byte (data, gap); zero otherwise
   * - ``len``
     - 32
     - payload bytes of the record; for a gap, the number of stream bytes skipped
   * - ``ts``
     - 64
     - timestamp of the frame that produced the record
   * - ``flags``
     - 8
     - ``fin``, ``rst``, ``udp``, ``pickup``, ``flow_start``, ``flow_end``, ``conflict``,
       ``untracked`` (most significant first); ``udp`` is set on every record of a UDP flow,
       flow-start and gap records included
   * - ``err``
     - 5
     - error class of an exception record, 1 to 16 in the order of the counters under Errors (1 FCS
       error to 16 other protocol); zero on every other record, an untracked packet's included

A data record carries ``len`` payload bytes in ``ceil(len / 64)`` beats. A gap record has one beat with
``tkeep`` zero. A header record carries the frame from byte 0 up to the L4 payload. An exception
record carries the first ``min(frame length, 128)`` bytes of the frame.

A new flow first sends an empty data record (``len`` 0, offset 0, ``flags.flow_start``) in the
direction of the packet that created it, ahead of that packet's own records. It tells the host the
flow ID before any data. A flow with the drop action sends none. When a flow ends it sends its pending
gaps before its flow-end event. In each direction that has a gap pending, the last gap carries
``flags.flow_end`` (and ``flags.rst`` when an RST ended the flow). A flow ended through the
out-of-order path carries these flags instead on the last record that the path returns for it, in
whichever direction that record lies. A direction with nothing pending gets no record with
``flags.flow_end``.

The queue of a flow's records is ``(H2[15:0] * QUEUE_COUNT) >> 16``. An exception record's ``dir`` is
its input port (0 for ``rx0``). Exception records of malformed frames go to queue 0, because such a
frame may have no usable key. Records of other protocols (enabled by ``MODE.EXC_OTHER_EN``) and of
untracked TCP or UDP packets (``flags.untracked``, enabled by the same bit) go to the queue of their
key's H2, where the key of another protocol has both ports zero.

Queue overflow
~~~~~~~~~~~~~~

Each queue has a fill mark (``QUEUE_MARK`` records, ``QUEUE_CELL_LIMIT`` packet-store cells) and all
queues share ``TOTAL_CELL_LIMIT`` cells. A data or header record whose queue is over a limit is not
queued. It is counted in ``CNT_QUEUE_SKIP``, and its bytes become a pending gap of the flow's
direction. Flow-start and exception records that find their queue over a limit are dropped and
counted in ``CNT_QUEUE_SKIP`` too.
The direction's next record that finds room is preceded by one gap record covering every skipped
byte, and a flow that ends with a pending gap emits it before its flow-end event. A queue without
credit therefore never holds up another queue or the input.

A flow ended as a table victim or after a failed write-back has no record left in which a pending
gap could wait. Its final gaps are queued even when the queue is over its mark, up to two records
per engine and queue until the queue falls below every limit again. Final gaps beyond that are lost
and counted in ``CNT_QUEUE_SKIP``, and the flow-end event is still sent. A reused handshake that
finds the old flow's queue over a limit while the old flow has a pending gap or buffered
out-of-order data does not start the new flow. The old flow is marked ending with reason
``END_REUSED`` and ends as described in *Ending a flow*, and the segment is handled as untracked.

The records that one segment or command releases from the out-of-order path are judged together,
when the first of them reaches its engine's output. When the queue is under its mark, all of them
are queued, also past the mark, because every queue keeps room for a whole release of 64 slices per
engine above its mark. When the queue is over its mark, none of them is queued, their bytes become
the direction's pending gap at once and count in ``CNT_QUEUE_SKIP``, and their blocks are freed. A
release therefore never waits for credits. For example, a range of 14,000 bytes released at once to
a queue under its mark goes out as 55 data records without a gap, whether or not its host grants
credits meanwhile, and the same release to a queue over its mark leaves a pending gap.

The host also learns of an overflow from a queue-overflow event (type 6). Its ``offset`` is the
queue number and its ``len`` the payload bytes of the data records skipped for that queue since the
queue's previous overflow event, saturating at 2^32 - 1. The event is made once the queue has been
below every limit for 16 cycles, so a queue that stays over a limit sends none until it recovers.
For example, a queue whose host returns no credit for a while and then resumes sends one event,
shortly after the resume, covering every byte skipped in between.

Per-stream guarantees
~~~~~~~~~~~~~~~~~~~~~

For every flow and direction, the data and gap records leave in stream order on one queue, and their
offsets cover the stream from offset 0 exactly once, without overlap, up to the last byte delivered.
A byte is never delivered twice. Records of one flow never overtake each other, even when the flow's
context moves from one engine to another between live periods.

Commands
--------

A command is a run of 128-bit beats ending with ``tlast``. Beat 0 carries the header, and the commands
that name a flow carry its canonical key in beats 1 to 3 (``flow_key_t`` in the low 309 bits of the
384-bit concatenation of beats 1, 2 and 3, beat 3 most significant).

.. list-table::
   :header-rows: 1

   * - header bits
     - field
   * - ``[3:0]``
     - opcode: 1 insert, 2 delete, 3 query, 4 set action, 5 flush
   * - ``[11:4]``
     - tag, returned in the completion or query event
   * - ``[13:12]``
     - action (insert and set action)
   * - ``[37:14]``
     - byte limit (insert and set action)

Insert, delete, query and set action carry a key (four beats). Flush has one beat and ends every flow
in the table (see Flush). A command is applied to the flow's current context, in order with the
flow's packets that entered before it. Query produces a query event (status 1 when the flow is not
found) and every other command a completion event. A delete of a live flow sends the flow-end event
first. A command with another opcode or another number of beats is rejected with completion status
4 and does nothing else. The command stream is held off while eight commands wait for their
responses, and a flush is held off while an earlier host flush has not yet started its pass. A
command waits for its response until its completion or query event enters the event queue, so with
the event stream held up to 32 commands are taken.

Events
------

An event is three 128-bit beats (``tlast`` on the third) holding ``event_t``, least significant beat
first.

.. list-table::
   :header-rows: 1

   * - type
     - meaning
   * - 1 flow end
     - reason, flow ID, anomaly flags, and per direction the segments that reached the flow and their
       TCP or UDP payload bytes
   * - 2 conflict
     - flow ID, direction, and ``offset`` and ``len`` of the bytes from the first to the last that
       differed (see Out-of-order segments)
   * - 3 anomaly
     - flow ID and the anomaly flags that were raised
   * - 4 query
     - tag, flow ID, counters (status 1 when the flow is not found)
   * - 5 command done
     - tag and status (0 done, 1 not found, 2 table full, 4 rejected)
   * - 6 queue overflow
     - queue number in ``offset`` and skipped bytes in ``len``
   * - 7 memory error
     - flow ID and ``status`` as in Memory-error events

The fields of ``event_t`` sit at these bits of the 384-bit event. Bits above 291 are zero, and a
field that an event type does not use is zero.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``etype``
     - [291:288]
     - event type, as above
   * - ``tag``
     - [287:280]
     - command tag (query and command done)
   * - ``status``
     - [279:276]
     - status of a query, command done or memory-error event
   * - ``reason``
     - [275:273]
     - end reason of a flow-end event: 1 FIN, 2 RST, 3 idle, 4 host, 5 replaced, 6 write error,
       7 reused ports
   * - ``dir``
     - [272]
     - direction (conflict)
   * - ``flow_id``
     - [271:240]
     - flow ID
   * - ``anomalies``
     - [239:232]
     - anomaly flags
   * - ``offset``
     - [231:168]
     - stream offset (conflict), queue number (queue overflow)
   * - ``len``
     - [167:136]
     - byte count (conflict, queue overflow)
   * - ``pkts0``, ``pkts1``
     - [135:104], [103:72]
     - segments of direction 0 and 1
   * - ``bytes0``, ``bytes1``
     - [71:36], [35:0]
     - payload bytes of direction 0 and 1

A flow's anomaly flags are kept in its record and reported in its flow-end event. An anomaly event
(type 3) is sent when a flag is raised for the first time.

.. list-table::
   :header-rows: 1

   * - bit
     - raised when
   * - 0
     - an RST outside the window arrived
   * - 1
     - a FIN outside the window arrived
   * - 2
     - data outside the window arrived
   * - 3
     - overlapping bytes differed (conflict)
   * - 4
     - a segment was dropped at the flow's quota
   * - 5
     - a gap record was sent for the flow (not raised by the gap that replaces a record whose
       segment-memory read failed)
   * - 6
     - the flow's write-back failed; set only in the flow-end event with ``END_WRITE_ERR``
   * - 7
     - the flow started from a handshake that reused the ports of a live flow

Memory-error events
~~~~~~~~~~~~~~~~~~~

Every flow-table operation whose reads or writes got an error response sends one memory-error event
per phase: one for its reads and one for its writes. A table initialization bucket counts as one
write. The fields are:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``flow_id.bucket``
     - the bucket of the operation
   * - ``flow_id.way``
     - the way written, or for a lookup, insert or walk the flow's home way, or for an initialization
       bucket way 0 when ``tab0`` failed and way 2 otherwise
   * - ``flow_id.gen``
     - the generation of the record written, 0 for a read
   * - ``status[1:0]``
     - the port that failed, 0 for ``tab0`` and 1 for ``tab1``, the lower one when both failed (2 is
       the ``seg`` port)
   * - ``status[2]``
     - 1 for a write
   * - ``status[3]``
     - 1 when the failed place found no room in the bad-place table (see Errors)

Other fields are zero. For example, a write-back of flow ``{bucket 5, way 3, gen 2}`` that gets
``SLVERR`` on ``tab1`` sends an event with that flow ID and ``status`` 0x5.

Every segment-memory burst that is answered with an error sends one memory-error event with
``status`` 0x2 for a read and 0x6 for a write, and every other field zero. These are exactly the
bursts that ``CNT_SEG_RD_ERR`` and ``CNT_SEG_WR_ERR`` count, so a read that fails because it meets a
failed write sends no event. The segment port keeps up to 15 such events of each kind waiting for
the event queue, and drops further ones with a count in ``CNT_EVT_DROP``.

The event queue is shared by all units. Command completions and query events have reserved space. When
the queue is full, other events are dropped and counted in ``CNT_EVT_DROP``.

Registers
---------

The registers are 32-bit words at byte addresses on the APB port. Every access is a whole word.
Bits not listed in a register read as zero and are ignored on write. Reset values are given in
hexadecimal unless the field is a count.

Access rules
~~~~~~~~~~~~

Every transfer completes with zero wait states, except one whose setup phase fell in a reset cycle
(see *Register block*). A write takes effect at the end of its access phase, and the configuration it
sets applies to descriptors that enter the block after that cycle.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - access
     - outcome
   * - read of a mapped register
     - its value, ``PSLVERR`` low
   * - write of a read-write register
     - stored, ``PSLVERR`` low
   * - write of a read-only register or counter
     - ignored, ``PSLVERR`` high
   * - ``TABLE_LOG2`` or ``QUEUE_COUNT`` written while ``CTRL.DP_ENABLE`` is 1
     - ignored, ``PSLVERR`` high
   * - ``TABLE_LOG2`` or ``QUEUE_COUNT`` written with a word outside its range
     - ignored, ``PSLVERR`` high (the whole 32-bit word is checked, so ``0x110`` is out of range for
       ``TABLE_LOG2``)
   * - any access to an address not listed here, including addresses that are not a multiple of 4
     - read data 0, write ignored, ``PSLVERR`` high

Identification and control
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 12 12 48

   * - address
     - register
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - ro
     - 0x4D4C5953
     - block identifier
   * - 0x004
     - ``VERSION``
     - ro
     - 0x00010000
     - ``[31:16]`` major, ``[15:0]`` minor
   * - 0x008
     - ``CTRL``
     - rw
     - 0x0
     - ``[0]`` DP_ENABLE, read back. ``[1]`` INIT_START, ``[2]`` FLUSH_START and ``[3]``
       CNT_CLEAR act when written as 1 and read as 0
   * - 0x00C
     - ``STATUS``
     - ro
     - 0x0
     - ``[0]`` INIT_DONE, ``[1]`` INIT_BUSY, ``[2]`` FLUSH_BUSY, ``[3]`` DP_ENABLED (a copy of
       ``CTRL.DP_ENABLE``), ``[4]`` TAB_BAD_FULL (a failed table write found the bad-place
       table full, cleared when table initialization starts)

Writing 1 to INIT_START starts table initialization and writing 1 to FLUSH_START starts a flush. Each
gives one start pulse, in the write's access phase. From the next cycle on, ``STATUS`` shows
INIT_BUSY set and INIT_DONE clear, or FLUSH_BUSY set, so a read whose setup phase follows the write
sees the start. CNT_CLEAR sets
every counter to zero (see Counters). The bits of one ``CTRL`` write act together, so a single write
can, for example, clear the counters and enable the datapath.

Sizes
~~~~~

Both registers can be written only while ``CTRL.DP_ENABLE`` is 0.

.. list-table::
   :header-rows: 1
   :widths: 10 18 12 12 48

   * - address
     - register
     - access
     - reset
     - fields
   * - 0x010
     - ``TABLE_LOG2``
     - rw
     - 4
     - ``[4:0]`` log2 of the number of table buckets, 4 to 22
   * - 0x014
     - ``QUEUE_COUNT``
     - rw
     - 16
     - ``[4:0]`` number of host queues in use, 1 to 16

Modes
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 12 12 48

   * - address
     - register
     - access
     - reset
     - fields
   * - 0x018
     - ``MODE``
     - rw
     - 0x18
     - ``[1:0]`` DEFAULT_ACTION (0 reassemble, 1 headers only, 2 bypass after N bytes, 3 drop),
       ``[2]`` OVERLAP_LAST_WINS, ``[3]`` PICKUP_EN, ``[4]`` CSUM_ENFORCE, ``[5]``
       EXC_MALFORMED_EN, ``[6]`` EXC_OTHER_EN
   * - 0x01C
     - ``DEFAULT_BYTE_LIMIT``
     - rw
     - 0
     - ``[23:0]`` byte limit given to new flows with the bypass action
   * - 0x020
     - ``TIME_SHIFT``
     - rw
     - 10
     - ``[5:0]`` record time is the frame timestamp shifted right by this amount

After reset the block reassembles new flows, keeps the first copy of overlapping bytes, picks up
flows mid-stream, enforces TCP and UDP checksums and sends no exception records.

Timeouts
~~~~~~~~

Timeouts are in record-time units. With nanosecond timestamps and the reset ``TIME_SHIFT`` of 10,
one unit is 1.024 us, so the reset idle timeout of 0x10000000 units is about 275 s. The reset values
are far longer than any simulation, so nothing expires unless a test sets them.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 14 46

   * - address
     - register
     - access
     - reset
     - fields
   * - 0x024
     - ``IDLE_TIMEOUT``
     - rw
     - 0x10000000
     - ``[31:0]`` an open flow idle for longer is ended by the age walk
   * - 0x028
     - ``CLOSED_TIMEOUT``
     - rw
     - 0x00800000
     - ``[31:0]`` the same for a closed or reset flow
   * - 0x02C
     - ``HOLE_TIMEOUT``
     - rw
     - 0x00100000
     - ``[31:0]`` a hole older than this is abandoned as a gap
   * - 0x030
     - ``HO_TIMEOUT``
     - rw
     - 0x00800000
     - ``[31:0]`` half-open timeout before any step applies
   * - 0x034
     - ``HO_SYNACK_FLOOR``
     - rw
     - 0x00100000
     - ``[31:0]`` least timeout of a half-open entry that has seen its SYN-ACK
   * - 0x038
     - ``HO_STEP0``
     - rw
     - 0x00018000
     - ``[15:0]`` occupancy threshold, ``[20:16]`` shift of ``HO_TIMEOUT`` at or above it
   * - 0x03C
     - ``HO_STEP1``
     - rw
     - 0x0002C000
     - as ``HO_STEP0``
   * - 0x040
     - ``HO_STEP2``
     - rw
     - 0x0003E000
     - as ``HO_STEP0``
   * - 0x044
     - ``HO_STEP3``
     - rw
     - 0x0004F000
     - as ``HO_STEP0``

With the reset steps the half-open timeout halves at 32,768 entries and again at 49,152, 57,344 and
61,440 entries.

Segment buffer
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 12 12 48

   * - address
     - register
     - access
     - reset
     - fields
   * - 0x048
     - ``QUOTA_FLOW``
     - rw
     - 64
     - ``[15:0]`` blocks one flow may hold, its reassembly record included
   * - 0x04C
     - ``QUOTA_PREFIX``
     - rw
     - 4096
     - ``[15:0]`` blocks the flows of one source prefix may hold
   * - 0x050
     - ``PREFIX_LEN``
     - rw
     - 0x3018
     - ``[5:0]`` IPv4 prefix length (24), ``[14:8]`` IPv6 prefix length (48)
   * - 0x054
     - ``LOW_WATER``
     - rw
     - 1024
     - ``[19:0]`` eviction starts when fewer blocks than this are free

Aging and output
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 12 48

   * - address
     - register
     - access
     - reset
     - fields
   * - 0x058
     - ``WALK_INTERVAL``
     - rw
     - 64
     - ``[15:0]`` cycles between two buckets of the age walk (8 at least in effect), 0 stops the walk
   * - 0x05C
     - ``QUEUE_MARK``
     - rw
     - 16
     - ``[7:0]`` records a queue may hold before new records become gaps; values above 16 act as 16,
       because every engine may still deliver twelve records it decided before the queue filled
   * - 0x060
     - ``QUEUE_CELL_LIMIT``
     - rw
     - 128
     - ``[9:0]`` packet-store cells one queue may hold
   * - 0x064
     - ``TOTAL_CELL_LIMIT``
     - rw
     - 512
     - ``[9:0]`` packet-store cells all queues together may hold
   * - 0x068
     - ``OOO_SHARE``
     - rw
     - 0x01000040
     - ``[8:0]`` in-flight entries (64) and ``[26:16]`` packet-store cells (256) that segments
       waiting in the out-of-order path may hold

The reset cell limits leave half of the 1,024-cell packet store to frames in flight, which is more
than the 119 parked frames of the full-rate budget, and let no single queue take more than a quarter
of what the queues may hold.

Hash keys
~~~~~~~~~

Word 0 of each key holds key bits ``[31:0]`` and word 3 bits ``[127:96]``. The reset keys are fixed
constants (hexadecimal digits of pi), so H1 and H2 differ from the start. Software should load its
own secret keys before it enables the datapath.

.. list-table::
   :header-rows: 1
   :widths: 10 18 12 12 48

   * - address
     - register
     - access
     - reset
     - fields
   * - 0x080
     - ``H1_KEY0``
     - rw
     - 0x243F6A88
     - H1 key bits ``[31:0]``
   * - 0x084
     - ``H1_KEY1``
     - rw
     - 0x85A308D3
     - H1 key bits ``[63:32]``
   * - 0x088
     - ``H1_KEY2``
     - rw
     - 0x13198A2E
     - H1 key bits ``[95:64]``
   * - 0x08C
     - ``H1_KEY3``
     - rw
     - 0x03707344
     - H1 key bits ``[127:96]``
   * - 0x090
     - ``H2_KEY0``
     - rw
     - 0xA4093822
     - H2 key bits ``[31:0]``
   * - 0x094
     - ``H2_KEY1``
     - rw
     - 0x299F31D0
     - H2 key bits ``[63:32]``
   * - 0x098
     - ``H2_KEY2``
     - rw
     - 0x082EFA98
     - H2 key bits ``[95:64]``
   * - 0x09C
     - ``H2_KEY3``
     - rw
     - 0xEC4E6C89
     - H2 key bits ``[127:96]``

Occupancy
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 12 12 48

   * - address
     - register
     - access
     - reset
     - fields
   * - 0x0C0
     - ``HO_OCCUPANCY``
     - ro
     - 0
     - ``[16:0]`` valid half-open entries
   * - 0x0C4
     - ``FREE_BLOCKS``
     - ro
     - 1,048,575
     - ``[19:0]`` free segment-memory blocks, counted live (every block is free after reset)
   * - 0x0C8
     - ``IFT_USED``
     - ro
     - 0
     - ``[8:0]`` in-flight entries in use (loading, live or draining), counted live
   * - 0x0CC
     - ``OOO_HELD``
     - ro
     - 0
     - ``[8:0]`` in-flight entries and ``[26:16]`` packet-store cells held by segments waiting in
       the out-of-order path, counted live

Counters
~~~~~~~~

Counter ``i`` is a 64-bit count at ``0x400 + 8 * i``: the low word at that address and the high
word 4 bytes above it. All counters are zero after reset and after ``CTRL.CNT_CLEAR``, and wrap at
2**64. Software reads a counter low word first. That read latches the counter's high word, and a
following read of the high word returns the latched copy, so the pair is one 64-bit value even while
the counter runs. A high-word read of a counter whose low word was not the last counter low word
read (or was read before the last clear or reset) returns the counter's current high word, which is
not consistent with any low word. Reads of other registers in between do not disturb the latched copy.

A low-word read returns every increment made up to three cycles before the read's setup phase, and
none made later. A clear counts exactly the increments made from the cycle of the clearing write's
access phase on. *Register block* gives the exact timing.

.. list-table::
   :header-rows: 1
   :widths: 8 10 26 56

   * - index
     - address
     - counter
     - counts
   * - 0
     - 0x400
     - ``CNT_RX0_FRAMES``
     - frames received on ``rx0``
   * - 1
     - 0x408
     - ``CNT_RX1_FRAMES``
     - frames received on ``rx1``
   * - 2
     - 0x410
     - ``CNT_RX_FCS``
     - frames with an FCS error
   * - 3
     - 0x418
     - ``CNT_RX_TRUNC``
     - frames marked truncated
   * - 4
     - 0x420
     - ``CNT_RX_OVERSIZE``
     - frames over 2,048 bytes
   * - 5
     - 0x428
     - ``CNT_RX_RUNT``
     - frames shorter than their headers
   * - 6
     - 0x430
     - ``CNT_RX_ETHERTYPE``
     - frames that are neither IPv4 nor IPv6
   * - 7
     - 0x438
     - ``CNT_RX_IP_VERSION``
     - frames with a wrong IP version
   * - 8
     - 0x440
     - ``CNT_RX_IHL``
     - IPv4 frames with a bad header length
   * - 9
     - 0x448
     - ``CNT_RX_IP_LEN``
     - frames with a bad IP length
   * - 10
     - 0x450
     - ``CNT_RX_IP_CSUM``
     - IPv4 frames with a bad header checksum
   * - 11
     - 0x458
     - ``CNT_RX_FRAGMENT``
     - IPv4 or IPv6 fragments
   * - 12
     - 0x460
     - ``CNT_RX_CHAIN``
     - frames whose headers pass the first 256 bytes
   * - 13
     - 0x468
     - ``CNT_RX_TCP_DOFF``
     - TCP segments with a bad data offset
   * - 14
     - 0x470
     - ``CNT_RX_TCP_OPT``
     - TCP segments with a bad option length
   * - 15
     - 0x478
     - ``CNT_RX_UDP_LEN``
     - UDP datagrams with a bad length
   * - 16
     - 0x480
     - ``CNT_RX_L4_CSUM``
     - TCP or UDP checksum errors, while enforced
   * - 17
     - 0x488
     - ``CNT_RX_PROTO``
     - IP packets that are neither TCP nor UDP
   * - 18
     - 0x490
     - ``CNT_RX_DISABLED``
     - frames received while the datapath is disabled
   * - 19
     - 0x498
     - ``CNT_HO_EVICT_SYN``
     - half-open entries evicted after their SYN only
   * - 20
     - 0x4A0
     - ``CNT_HO_EVICT_SYNACK``
     - half-open entries evicted after their SYN-ACK
   * - 21
     - 0x4A8
     - ``CNT_HO_EXPIRED``
     - half-open entries expired
   * - 22
     - 0x4B0
     - ``CNT_HO_PROMOTED``
     - completed handshakes
   * - 23
     - 0x4B8
     - ``CNT_TAB_INSERT``
     - flows inserted into the table
   * - 24
     - 0x4C0
     - ``CNT_TAB_INSERT_FAIL``
     - packets and insert commands whose insert found every way of the bucket live or cached
   * - 25
     - 0x4C8
     - ``CNT_TAB_REPLACED``
     - flows ended to make room for a new one
   * - 26
     - 0x4D0
     - ``CNT_UNTRACKED``
     - packets handled without a flow
   * - 27
     - 0x4D8
     - ``CNT_MEM_RD_ERR``
     - table read errors
   * - 28
     - 0x4E0
     - ``CNT_MEM_WR_ERR``
     - table write errors
   * - 29
     - 0x4E8
     - ``CNT_PARKED_DROP``
     - parked packets dropped after a read error
   * - 30
     - 0x4F0
     - ``CNT_OOW_RST``
     - RST segments outside the window
   * - 31
     - 0x4F8
     - ``CNT_OOW_FIN``
     - FIN segments outside the window
   * - 32
     - 0x500
     - ``CNT_OOW_DATA``
     - data segments outside the window
   * - 33
     - 0x508
     - ``CNT_RETRANS_TRIM``
     - segments whose bytes were all delivered already
   * - 34
     - 0x510
     - ``CNT_OOO_SEGMENTS``
     - segments sent to the out-of-order path
   * - 35
     - 0x518
     - ``CNT_OOO_DROP``
     - segments the out-of-order path dropped: as a ninth range, for lack of blocks or beyond the
       window, and a reused port's first segment that finds no room beside the old flow's end item;
       not those settled at the flow's quota
   * - 36
     - 0x520
     - ``CNT_QUOTA_DROP``
     - segments dropped at a quota
   * - 37
     - 0x528
     - ``CNT_RANGE_DROP``
     - segments that would have made a ninth range
   * - 38
     - 0x530
     - ``CNT_CONFLICT``
     - overlaps whose bytes differed
   * - 39
     - 0x538
     - ``CNT_GAP_RECORDS``
     - gap records sent
   * - 40
     - 0x540
     - ``CNT_QUEUE_SKIP``
     - data or header records not queued because their queue was over a limit
   * - 41
     - 0x548
     - ``CNT_ACTION_DROP``
     - segments dropped by the flow's drop action
   * - 42
     - 0x550
     - ``CNT_EVT_DROP``
     - events dropped on a full event queue
   * - 43
     - 0x558
     - ``CNT_FLOW_END``
     - flow-end events
   * - 44
     - 0x560
     - ``CNT_REUSED_PORTS``
     - flows ended by a new handshake on the same key
   * - 45
     - 0x568
     - ``CNT_SEG_ALLOC_FAIL``
     - segment-block allocations refused because no block was free
   * - 46
     - 0x570
     - ``CNT_SEG_FLOW_QUOTA``
     - segment-block allocations refused by the flow quota
   * - 47
     - 0x578
     - ``CNT_SEG_PREFIX_QUOTA``
     - segment-block allocations refused by the source-prefix quota
   * - 48
     - 0x580
     - ``CNT_SEG_EVICT``
     - flows whose buffered data was evicted under segment-memory pressure
   * - 49
     - 0x588
     - ``CNT_SEG_RD_ERR``
     - segment-memory reads answered with an error
   * - 50
     - 0x590
     - ``CNT_SEG_WR_ERR``
     - segment-memory writes answered with an error
   * - 51
     - 0x598
     - ``CNT_HOLE_EXPIRED``
     - holes abandoned because they were older than ``HOLE_TIMEOUT``
   * - 52
     - 0x5A0
     - ``CNT_END_FIN``
     - flows ended by FIN in both directions, at their closed timeout
   * - 53
     - 0x5A8
     - ``CNT_END_RST``
     - flows ended by an accepted RST
   * - 54
     - 0x5B0
     - ``CNT_END_IDLE``
     - flows ended by the idle timeout
   * - 55
     - 0x5B8
     - ``CNT_END_HOST``
     - flows ended by a host delete or flush
   * - 56
     - 0x5C0
     - ``CNT_END_REPLACED``
     - flows ended as the victim of a full bucket
   * - 57
     - 0x5C8
     - ``CNT_END_WRITE_ERR``
     - flows ended after a failed write-back
   * - 58
     - 0x5D0
     - ``CNT_BAD_PLACE_FULL``
     - failed table writes that found the bad-place table full
   * - 59
     - 0x5D8
     - ``CNT_OOO_SHARE_DROP``
     - data segments dropped by an engine while the out-of-order share was used up
   * - 60
     - 0x5E0
     - ``CNT_CMP_SKIP``
     - overlap compares skipped for lack of read beats

Addresses from 0x5E8 up are unmapped.

Ordering and meeting requests
-----------------------------

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - two packets of one flow on one input
     - applied in arrival order
   * - two packets of one flow on different inputs
     - applied in the order their last beats arrived when they are at least 16 cycles apart; closer
       than that, the order is free, because the parsers and the merge may take either first
   * - a packet and a command of one flow
     - applied in the order they leave the merge; a command waiting at the merge is taken within four
       cycles
   * - a host command and a walk command
     - taken into the merge in turn while both wait, so either may reach a flow first
   * - a packet and the walk's read of its flow's bucket
     - free; the command decides on the flow's state after every packet that entered the merge before
       it, so a packet that the read missed only delays the flow's end
   * - two flows in one bucket
     - lookups are independent; inserts, deletes and replacements of one bucket are applied in the
       order the last beats of their packets arrived when these are at least 16 cycles apart; closer
       than that, the order is free
   * - a write-back and a lookup of one record
     - the lookup sees the written record
   * - two writes to one segment-memory line
     - applied in issue order; both are sent on one AXI ID, and the second does not wait for the
       response of the first
   * - a read and a write of one segment-memory line
     - the read waits for the write's response

Errors
------

.. list-table::
   :header-rows: 1

   * - error
     - outcome
     - counter
   * - FCS error or truncation (TUSER)
     - exception record if enabled
     - ``CNT_RX_FCS``, ``CNT_RX_TRUNC``
   * - frame over 2,048 bytes
     - exception record if enabled
     - ``CNT_RX_OVERSIZE``
   * - frame shorter than 14 bytes or than the end of the last header it announces
     - exception record if enabled
     - ``CNT_RX_RUNT``
   * - EtherType other than IPv4 or IPv6
     - exception record if enabled
     - ``CNT_RX_ETHERTYPE``
   * - IP version, IHL, IP length, IPv4 header checksum
     - exception record if enabled
     - ``CNT_RX_IP_VERSION``, ``CNT_RX_IHL``, ``CNT_RX_IP_LEN``, ``CNT_RX_IP_CSUM``
   * - IPv4 or IPv6 fragment
     - exception record if enabled
     - ``CNT_RX_FRAGMENT``
   * - headers past the first 256 bytes, or more than eight IPv6 extension headers
     - exception record if enabled
     - ``CNT_RX_CHAIN``
   * - TCP data offset, TCP option length, UDP length
     - exception record if enabled
     - ``CNT_RX_TCP_DOFF``, ``CNT_RX_TCP_OPT``, ``CNT_RX_UDP_LEN``
   * - TCP or UDP checksum, with ``MODE.CSUM_ENFORCE``
     - exception record if enabled
     - ``CNT_RX_L4_CSUM``
   * - protocol other than TCP or UDP
     - exception record if ``MODE.EXC_OTHER_EN``
     - ``CNT_RX_PROTO``
   * - table read error
     - the flow's parked packets are dropped and no context is built
     - ``CNT_MEM_RD_ERR``, ``CNT_PARKED_DROP``
   * - table write error
     - the place reads as empty and is never taken by an insert until a write to it succeeds. A flow
       whose write failed and that is no longer on chip is ended from the record of the failed
       write (flow-end with ``END_WRITE_ERR``, holes abandoned as gaps). A flow still on chip goes
       on, and its next write-back restores the place
     - ``CNT_MEM_WR_ERR``
   * - table write error whose place finds the bad places of 16 other buckets held
     - every way of the place's bucket, and of every bucket equal to it modulo 1,024, reads as empty
       and is never taken, until the next table initialization. ``STATUS.TAB_BAD_FULL`` is set
       until then
     - ``CNT_MEM_WR_ERR``, ``CNT_BAD_PLACE_FULL``
   * - table initialization write error
     - the two ways of the failed port (four when both failed) read as empty and are never taken
       until a write to them succeeds, and every lookup of the bucket reads all four ways
     - ``CNT_MEM_WR_ERR``
   * - delete whose own way cannot be read
     - the way reads as empty and is never taken until a write to it succeeds
     - ``CNT_MEM_RD_ERR``
   * - insert into a bucket whose flows are all live or cached
     - packet untracked
     - ``CNT_TAB_INSERT_FAIL``, ``CNT_UNTRACKED``

The TCP and UDP checksum of an IPv6 frame is taken over a pseudo-header whose destination is the
final destination (RFC 8200, section 8.1). It is taken from the last routing header of the chain
whose Segments Left is nonzero, whose Routing Type is 0, 2 or 4 and whose Hdr Ext Len is at least 2.
For types 0 and 2 it is the last whole address of that header, address number Hdr Ext Len / 2
(rounded down, counting from 1), which starts at byte 16 * (Hdr Ext Len / 2) - 8 of the header. A
type 2 header holds one address, the home address. For type 4 it is Segment List[0], at byte 8 of the
header. Without such a routing header, and for routing headers of any other type, it is the
destination of the IPv6 header. The pseudo-header source is always the IPv6 source, and a Home
Address option is not read. A routing header is read only when it ends within the first 256 bytes of
the frame. One that runs past them makes the frame malformed as a header past the first 256 bytes
(``CNT_RX_CHAIN``), and its checksum is not checked. The flow key uses the same final destination
in place of the IPv6 destination, so a connection whose packets carry routing headers in one or both
directions keys on its two endpoints. For example, a client that reaches server S through a type 4
header with Segments Left 1 sends packets whose IPv6 destination is the next segment and whose
Segment List[0] is S. They share their flow key with S's replies, which carry no routing header.

A malformed frame never changes flow state, even where its header fields could be read. The frame
counters ``CNT_RX0_FRAMES`` and ``CNT_RX1_FRAMES`` count every frame received, also while the
datapath is disabled. A window-scale option over 14 is taken as 14. Exception records for malformed frames are sent when
``MODE.EXC_MALFORMED_EN`` is set. The class reported is the first in the order of the table above.

Memory layouts
--------------

Flow table
~~~~~~~~~~

A bucket is four 128-byte ways. Ways 0 and 1 are on ``tab0`` and ways 2 and 3 on ``tab1``, so way
``w`` of bucket ``b`` is at byte address ``b * 256 + (w mod 2) * 128`` of port ``tab(w / 2)``. Each way
is two 64-byte beats, beat 0 holding bits ``[511:0]`` of the record and beat 1 bits ``[1023:512]``. A
way whose ``valid`` bit is clear is free, and its ``gen`` is the generation of the last flow it held.
Table initialization writes every way of the configured size with zeros.

A lookup reads the flow's home way, the other way of its home pair when the home pair holds a flow
outside its own home way, and both ways of the other pair when that pair does. The block keeps the two
bits per bucket that say this on chip, so every lookup is one read round trip of 2, 4, 6 or 8 beats.
An insert learns from the directory in the home way's record which other ways are free and their
generations, so it needs no second read unless the bucket is full or has a bad place.

The flow record (``flow_rec_t``) has these fields. ``dirs[0]`` is the direction from the initiator.
Sequence fields are TCP sequence numbers, times are record times (timestamp shifted right by
``TIME_SHIFT``), and the reassembly summary (``sum``) mirrors the out-of-order state of the
direction.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - field
     - bits
   * - ``dir[2]``
     - 1023:1014
   * - ``dir[1]``
     - 1013:1004
   * - ``dir[0]``
     - 1003:994
   * - ``disp``
     - 993
   * - ``valid``
     - 992
   * - ``gen``
     - 991:984
   * - ``state``
     - 983:981
   * - ``end_reason``
     - 980:978
   * - ``key.ipv6``
     - 977
   * - ``key.addr_lo``
     - 976:849
   * - ``key.addr_hi``
     - 848:721
   * - ``key.port_lo``
     - 720:705
   * - ``key.port_hi``
     - 704:689
   * - ``key.proto``
     - 688:681
   * - ``key.vid``
     - 680:669
   * - ``init_dir``
     - 668
   * - ``pickup``
     - 667
   * - ``action``
     - 666:665
   * - ``byte_limit``
     - 664:641
   * - ``first_seen``
     - 640:609
   * - ``last_seen``
     - 608:577
   * - ``anomalies``
     - 576:569
   * - ``rrec_valid``
     - 568
   * - ``rrec_block``
     - 567:548
   * - ``dirs[1].isn``
     - 547:516
   * - ``dirs[1].rcv_nxt``
     - 515:484
   * - ``dirs[1].wrap``
     - 483:468
   * - ``dirs[1].hi_ack``
     - 467:436
   * - ``dirs[1].window``
     - 435:420
   * - ``dirs[1].wscale``
     - 419:416
   * - ``dirs[1].started``
     - 415
   * - ``dirs[1].fin``
     - 414
   * - ``dirs[1].pkts``
     - 413:382
   * - ``dirs[1].bytes``
     - 381:348
   * - ``dirs[1].rsum.ooo_active``
     - 347
   * - ``dirs[1].rsum.sent_count``
     - 346:341
   * - ``dirs[1].rsum.range_count``
     - 340:337
   * - ``dirs[1].rsum.hole_end``
     - 336:321
   * - ``dirs[1].rsum.blocks``
     - 320:309
   * - ``dirs[1].rsum.at_quota``
     - 308
   * - ``dirs[1].rsum.gap_pending``
     - 307
   * - ``dirs[1].rsum.gap_start``
     - 306:275
   * - ``dirs[0].isn``
     - 274:243
   * - ``dirs[0].rcv_nxt``
     - 242:211
   * - ``dirs[0].wrap``
     - 210:195
   * - ``dirs[0].hi_ack``
     - 194:163
   * - ``dirs[0].window``
     - 162:147
   * - ``dirs[0].wscale``
     - 146:143
   * - ``dirs[0].started``
     - 142
   * - ``dirs[0].fin``
     - 141
   * - ``dirs[0].pkts``
     - 140:109
   * - ``dirs[0].bytes``
     - 108:75
   * - ``dirs[0].rsum.ooo_active``
     - 74
   * - ``dirs[0].rsum.sent_count``
     - 73:68
   * - ``dirs[0].rsum.range_count``
     - 67:64
   * - ``dirs[0].rsum.hole_end``
     - 63:48
   * - ``dirs[0].rsum.blocks``
     - 47:36
   * - ``dirs[0].rsum.at_quota``
     - 35
   * - ``dirs[0].rsum.gap_pending``
     - 34
   * - ``dirs[0].rsum.gap_start``
     - 33:2
   * - ``pad``
     - 1:0

The top 40 bits (bytes 123 to 127) are the way's top word. ``disp`` is the displaced mark, set
while the flow sits outside its home way. ``dir`` is the bucket directory:
entry ``k`` holds ``valid``, ``disp`` and ``gen`` (a ``way_tag_t``, in that order from the top) of
way ``w ^ (k + 1)``, where ``w`` is the way that holds the record, so in way 1 ``dir[0]`` describes
way 0, ``dir[1]`` way 3 and ``dir[2]`` way 2. Every insert, replace and delete writes bytes 124 to
127 of each way of the bucket that is not a bad place, so the directories agree with the ways (see
the flow-table document, *Bucket directory*). A write-back leaves those bytes as they are, except at
a bad place, and writes ``gen``, so the directory's generation of a valid way may be older than the
way's own. A record answered to the context manager as a new record (``FST_INSERTED``) carries a
zero directory.

``state`` is 0 open, 1 half closed (a FIN accepted in one direction), 2 closed (FINs accepted in
both directions), 3 reset (an RST accepted) or 4 ending (see Ending a flow). ``end_reason`` holds the
reason (``end_reason_e``) of a flow whose state is ``FST_ENDING`` and is zero otherwise. ``dirs[d].started`` is set once direction ``d`` has a sequence base: from the
handshake, from the segment that created or picked up the flow, or from the first segment the
direction sends. A direction that has not started carries ``wscale`` 14, the scale its window
checks assume. ``wrap`` counts the times the low 32 bits of the stream offset have wrapped, so
the stream offset is ``{wrap, rcv_nxt - isn - 1}``. ``pkts`` counts the direction's segments and
``bytes`` its payload bytes. Both wrap silently, and the flow-end and query events carry ``bytes``
zero-extended to 36 bits. ``rsum.hole_end`` holds bits 15 to 0 of the sequence number at which the
direction's lowest hole ends. That number lies less than 64 slices above ``rcv_nxt``, so it is
``rcv_nxt + ((hole_end - rcv_nxt) mod 65536)``. ``pad`` is written as zero.

Segment memory
~~~~~~~~~~~~~~

Segment memory on ``seg`` is divided into 256-byte blocks, block ``n`` at byte address ``n * 256``,
for ``n`` from 1 to 1,048,575. Block 0 is never used. A block is a data block, an index block or a
reassembly record. Two more regions hold the free stack (from ``0x3_0000_0000``) and the eviction
list (from ``0x2_0000_0000``). Nothing else on ``seg`` is used.

A reassembly record (``rrec_t``, one block) is allocated when a flow first buffers data and is freed
when both directions are empty. Per direction it holds up to eight buffered ranges as
``[start, stop)`` sequence numbers, kept sorted and disjoint, the count of segments processed, the
window base (the sequence number that slice 0 of the index block maps), the index block, the position
of a buffered FIN and the time the oldest hole appeared. Ranges are stored highest index first, so
range 0 of a direction sits just above its other fields. The record and the index blocks are
written when they are allocated and when a direction starts or stops buffering, and both
directions with their index blocks are written back when the flow's in-flight entry drains. The
record is read back, with the index blocks of the directions that buffer, on the first item of the
flow's next live period that needs it. ``processed`` of a direction that buffers is kept there
across the drain.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - field
     - bits
   * - ``pad``
     - 2047:1629
   * - ``dirs[1].untracked``
     - 1628
   * - ``dirs[0].untracked``
     - 1627
   * - ``dirs[1].src_hi``
     - 1626
   * - ``dirs[0].src_hi``
     - 1625
   * - ``record_src_hi``
     - 1624
   * - ``pad``
     - 1623:1621
   * - ``key.ipv6``
     - 1620
   * - ``key.addr_lo``
     - 1619:1492
   * - ``key.addr_hi``
     - 1491:1364
   * - ``key.port_lo``
     - 1363:1348
   * - ``key.port_hi``
     - 1347:1332
   * - ``key.proto``
     - 1331:1324
   * - ``key.vid``
     - 1323:1312
   * - ``flow_id.bucket``
     - 1311:1290
   * - ``flow_id.way``
     - 1289:1288
   * - ``flow_id.gen``
     - 1287:1280
   * - ``dirs[1].ranges[7].start``
     - 1279:1248
   * - ``dirs[1].ranges[7].stop``
     - 1247:1216
   * - ``dirs[1].ranges[6].start``
     - 1215:1184
   * - ``dirs[1].ranges[6].stop``
     - 1183:1152
   * - ``dirs[1].ranges[5].start``
     - 1151:1120
   * - ``dirs[1].ranges[5].stop``
     - 1119:1088
   * - ``dirs[1].ranges[4].start``
     - 1087:1056
   * - ``dirs[1].ranges[4].stop``
     - 1055:1024
   * - ``dirs[1].ranges[3].start``
     - 1023:992
   * - ``dirs[1].ranges[3].stop``
     - 991:960
   * - ``dirs[1].ranges[2].start``
     - 959:928
   * - ``dirs[1].ranges[2].stop``
     - 927:896
   * - ``dirs[1].ranges[1].start``
     - 895:864
   * - ``dirs[1].ranges[1].stop``
     - 863:832
   * - ``dirs[1].ranges[0].start``
     - 831:800
   * - ``dirs[1].ranges[0].stop``
     - 799:768
   * - ``dirs[1].range_count``
     - 767:764
   * - ``dirs[1].processed``
     - 763:758
   * - ``dirs[1].window_base``
     - 757:726
   * - ``dirs[1].index_valid``
     - 725
   * - ``dirs[1].index_block``
     - 724:705
   * - ``dirs[1].fin_valid``
     - 704
   * - ``dirs[1].fin_seq``
     - 703:672
   * - ``dirs[1].hole_since``
     - 671:640
   * - ``dirs[0].ranges[7].start``
     - 639:608
   * - ``dirs[0].ranges[7].stop``
     - 607:576
   * - ``dirs[0].ranges[6].start``
     - 575:544
   * - ``dirs[0].ranges[6].stop``
     - 543:512
   * - ``dirs[0].ranges[5].start``
     - 511:480
   * - ``dirs[0].ranges[5].stop``
     - 479:448
   * - ``dirs[0].ranges[4].start``
     - 447:416
   * - ``dirs[0].ranges[4].stop``
     - 415:384
   * - ``dirs[0].ranges[3].start``
     - 383:352
   * - ``dirs[0].ranges[3].stop``
     - 351:320
   * - ``dirs[0].ranges[2].start``
     - 319:288
   * - ``dirs[0].ranges[2].stop``
     - 287:256
   * - ``dirs[0].ranges[1].start``
     - 255:224
   * - ``dirs[0].ranges[1].stop``
     - 223:192
   * - ``dirs[0].ranges[0].start``
     - 191:160
   * - ``dirs[0].ranges[0].stop``
     - 159:128
   * - ``dirs[0].range_count``
     - 127:124
   * - ``dirs[0].processed``
     - 123:118
   * - ``dirs[0].window_base``
     - 117:86
   * - ``dirs[0].index_valid``
     - 85
   * - ``dirs[0].index_block``
     - 84:65
   * - ``dirs[0].fin_valid``
     - 64
   * - ``dirs[0].fin_seq``
     - 63:32
   * - ``dirs[0].hole_since``
     - 31:0

``record_src_hi`` is set when the sender that was charged for the record is the key's ``hi``
endpoint, and ``dirs[d].src_hi`` likewise for the data and index blocks of direction ``d``.
``dirs[d].untracked`` is set when the count of processed items of direction ``d`` restarted
without a fresh segment after a record was lost (see *Out-of-order segments*), so the direction
gets no hand-back until a fresh segment. Bits 1621 to 1623 and the rest of ``pad`` are zero.

An index block holds 64 entries of 32 bits. Slice ``n`` of the stream (stream bytes
``[256 * n, 256 * n + 256)``) is held in entry ``n mod 64``, and ``window_base`` is the sequence
number of the first byte of the slice that holds ``rcv_nxt``. Bit 31 of an entry is set when a data
block holds the slice, and bits ``[19:0]`` are its number. Bit 30 is set when a copy of segment
bytes into that block failed, and an entry without a data block is zero in bits 31, 30 and
``[19:0]``. Bits ``[29:20]`` of the 64 entries, entry 0 lowest, form one 640-bit vector of the
direction's range attributes: bits ``[64i+63:64i]`` are the timestamp of range ``i`` and bit
``512+i`` its conflict mark, for the ranges below ``range_count``, and the other bits are zero.
An entry written when its data block is granted has bits ``[30:20]`` zero until the drain writes
the whole block. A data block holds the stream bytes of its slice at their offset inside the slice.
Bytes beyond the 64 slices of the window are not buffered and count against the quota.

Free blocks
^^^^^^^^^^^

Free block numbers are kept in three places: a cache of 128 numbers on chip, a stack in segment
memory below it, and a counter of the blocks not handed out since reset. The stack holds 32-bit
numbers, entry ``i`` at ``0x3_0000_0000 + 4 * i``, sixteen to a line. When the cache holds 112 numbers
or more, 64 of them are written to the top of the stack in one 256-byte burst, and when it holds
fewer than 32 while the stack is not empty, the top 64 are read back. An allocation takes a number
from the cache, or from the counter when the cache is empty, and is refused when both are empty,
even while a refill is on its way. After reset every block is free (``FREE_BLOCKS`` reads 1,048,575),
the stack is empty and the counter starts at block 1, so no set-up pass is needed and an allocation
in the first cycle after reset is served. The stack contents from before a reset are ignored.

A block is freed only after every write to it that was accepted before the free has been answered,
and a block read by ``mly_out`` for the last time is freed only after that read was answered. A
block whose write failed is freed like any other, because a later owner writes it before reading it.

Quotas
^^^^^^

Each allocation names the flow's current block count, its reassembly record included, and the
sender of the bytes it will hold. It is refused, in this order of checks, when the flow holds
``QUOTA_FLOW`` blocks or more (``CNT_SEG_FLOW_QUOTA``), when the sender's prefix counter is at
``QUOTA_PREFIX`` or more (``CNT_SEG_PREFIX_QUOTA``), or when no block is free
(``CNT_SEG_ALLOC_FAIL``). The allocations of one segment count only their first refusal, because
the segment gives up all of them on it. Allocations are answered in a fixed number of cycles and
never wait for a block. The reassembly record and the index block of a direction are charged to the
sender of the segment that allocated them.

The prefix counters are a table of 1,024 counters of 16 bits, cleared by reset. The sender's
address is masked to its first ``PREFIX_LEN`` bits (IPv4 length for an IPv4 sender, IPv6 length
otherwise) and hashed with ``H1_KEY``, using the function of *Key and hashes* on a key whose
``addr_lo`` is the masked address, whose ``ipv6`` is the sender's family and whose other fields are
zero. The low 10 bits of that hash select the counter. Prefixes that fall on one counter share one
quota, so a prefix can be refused before it holds ``QUOTA_PREFIX`` blocks itself, and never after.
A free counts down the counter of the address it names, and a counter never goes below zero. A
change of ``PREFIX_LEN`` or ``H1_KEY`` while blocks are held therefore leaves counters too high or
too low until those blocks are freed.

Eviction
^^^^^^^^

Every allocation of a reassembly record appends its flow to the eviction list, a ring of 1,048,576
lines of 64 bytes from ``0x2_0000_0000``. Line ``p mod 1,048,576`` holds the flow's ``flow_id`` in bits
``[31:0]``, its ``flow_key_t`` in bits ``[340:32]`` and the position ``p`` in bits ``[372:341]``. A full
ring drops its oldest entry. While ``FREE_BLOCKS`` is below ``LOW_WATER``, the oldest entry is read
back and its flow gets an eviction command, which abandons the flow's holes with gap records and
frees or hands off its blocks. Commands are at least 256 cycles apart. An entry whose line does not
carry its own position (its write failed, or the ring wrapped over it) sends nothing. A command for a
flow that no longer buffers data, or has ended, does nothing, and ``CNT_SEG_EVICT`` counts only the
flows that gave up buffered data. An entry is not removed when its flow frees its record, so a flow
may be named by an older entry of its own.

Segment-port errors
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - failed access
     - outcome
     - counter
   * - read of a block for an output record
     - the record's bytes are not delivered. It goes out as a gap record (one beat, ``tkeep``
       zero) with the data record's flow ID, direction, offset, length, timestamp and flags, in
       the data record's place in its queue, and the block is freed after the read
     - ``CNT_SEG_RD_ERR``
   * - read or compare for the out-of-order path, write of a data block, an index block or a
       reassembly record
     - answered with an error to the out-of-order path (see *Out-of-order segments*). Every
       later read of the lines that a failed write covered, an output read included, fails as
       well until the block is freed. Such a read is not counted
     - ``CNT_SEG_RD_ERR``, ``CNT_SEG_WR_ERR``
   * - refill of the free stack
     - the numbers stay in the stack and the refill is tried again 1,024 cycles later
     - ``CNT_SEG_RD_ERR``
   * - spill of the free stack
     - the numbers go back to the cache and are spilled again later
     - ``CNT_SEG_WR_ERR``
   * - eviction list
     - the entry sends no command, and its flow's holes are still abandoned by the hole timeout
     - ``CNT_SEG_RD_ERR``, ``CNT_SEG_WR_ERR``

Each failed burst counts once.
