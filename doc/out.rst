Output unit (mly_out)
=====================

mly_out takes output descriptors from the four engines and sends each one as a record on a
single 512-bit AXI4-Stream toward 16 host queues. The record header travels in TUSER and the
queue number in TDEST. Payload is read from the packet store (or from segment memory through
mly_sbuf) and shifted so that the first payload byte lands in byte 0 of the first beat. Every
queue has its own descriptor storage and its own credit count, so a queue whose host has stopped
returning credits only fills up and never holds back another queue.

The unit is built from five submodules in pipeline order, and ``mly_out_ovf`` beside them:

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``mly_out_in``
     - queue selection, one two-entry input FIFO per producer, merge into the queue memory
   * - ``mly_out_queue``
     - queue memory (16 regions), fill flags, credits, round-robin queue arbiter
   * - ``mly_out_fetch``
     - read requests to the packet store and segment memory, record FIFO
   * - ``mly_out_rdbuf``
     - read response buffer, one per memory
   * - ``mly_out_align``
     - beat assembly, byte shift, output FIFO, frame release
   * - ``mly_out_ovf``
     - skipped bytes per queue and the queue-overflow events

``mly_out_pkg`` holds the internal record types.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_cfg``
     - in
     - uses ``queue_count``, ``queue_mark``, ``queue_cell_limit`` and ``total_cell_limit``
   * - ``i_od_valid[4]``, ``o_od_ready[4]``, ``i_od[4]`` (``odesc_t``)
     - in, out, in
     - one descriptor stream per engine
   * - ``o_queue_full[16]``
     - out
     - the queue takes no new record (see below)
   * - ``o_queue_pace[16]``
     - out
     - records released from segment memory should wait for this queue (see Pacing)
   * - ``o_ps_req_valid``, ``i_ps_req_ready``, ``o_ps_req`` (``ps_rd_req_t``)
     - out, in, out
     - packet-store read of ``beats`` beats from beat ``first_beat`` of the frame at ``store_cell``
   * - ``i_ps_rsp_valid``, ``i_ps_rsp`` (``ps_rd_rsp_t``)
     - in
     - read data, no back-pressure
   * - ``o_ps_free_valid``, ``i_ps_free_ready``, ``o_ps_free``
     - out, in, out
     - frees the frame whose head cell is given
   * - ``o_sb_req_valid``, ``i_sb_req_ready``, ``o_sb_req``, ``o_sb_req_block``
     - out, in, out, out
     - segment-memory read through mly_sbuf, ``store_cell`` is zero and the block is in
       ``o_sb_req_block``
   * - ``i_sb_rsp_valid``, ``i_sb_rsp``
     - in
     - segment-memory read data, no back-pressure
   * - ``o_tvalid``, ``i_tready``, ``o_tdata``, ``o_tkeep``, ``o_tlast``
     - out, in, out
     - output stream
   * - ``o_tuser`` (``out_hdr_t``), ``o_tdest``
     - out
     - record header and queue, constant over the beats of a record
   * - ``i_credit_valid``, ``i_credit_queue``, ``i_credit_beats``
     - in
     - credit return from the host, always accepted, ignored in reset
   * - ``i_skip_valid[4]``, ``i_skip_queue[4]``, ``i_skip_bytes[4]``
     - in
     - one report per record an engine skipped for a full queue, with the queue and the payload
       bytes of a skipped data record (0 for other records)
   * - ``o_evt_valid``, ``i_evt_ready``, ``o_evt`` (``event_t``)
     - out, in, out
     - queue-overflow events toward mly_host
   * - ``o_cnt_inc``
     - out
     - ``CNT_GAP_RECORDS`` once for every gap record sent

Normal operation
----------------

The configuration passes through a register on its way into the unit, which keeps
``cfg.queue_count`` off the path from the port into the full flags. This is safe because the
configuration changes only while the unit is idle. A descriptor offered in the cycle right after a
change is still placed by the old queue count, so the testbench offers none then.

A descriptor is accepted whenever the producer's input FIFO has room, whatever its queue. The
queue is chosen at acceptance as ``(h2_low * queue_count) >> 16``. We get it without a multiply
by comparing ``h2_low`` with the bounds ``ceil(k * 65536 / queue_count)`` for k from 1 to 15, taken
from a constant table, and counting the bounds it reaches. A ``queue_count`` of 0 sends every record to queue 0, and a value above
16 counts as 16. At acceptance we also work out the record's beat counts and the packet-store cells
it holds, and charge both to the queue.

The merge takes one descriptor per cycle from the heads of the four input FIFOs, oldest
acceptance first, and writes it into its queue's region of the queue memory. Taking the oldest
first keeps acceptance order across engines, which a flow that moves from one engine to another
relies on. A producer waits at most ten cycles for acceptance.

Each queue holds up to ``QUEUE_DEPTH`` records (64 by default). A queue is eligible when it holds a
record and its credit count covers that record's whole beat count. A round-robin arbiter picks one
eligible queue per cycle, its credit is charged with the record's beats, and the record is read
from the queue memory. Records are never interleaved on the stream. The beat count of each queue's
head record sits in a register in front of a FIFO of the other counts, and the arbiter keeps its
grant one-hot up to the queue-memory address, so the credit compare and the arbitration fit one
cycle.

The fetch stage turns the record into read requests. A request is sent only when the response
buffer has room for all of its beats, so the response ports need no back-pressure. The packet
store buffer (48 beats) holds the longest record (33 beats read), so every packet-store record is
read with one request. We avoid splitting because the packet store walks a frame's cell links
from its head on every request. Segment-memory records fit in one 4-beat request as well. The record
enters the record FIFO as it enters the fetch register, so the aligner drains the first
beats of a long record while its later requests wait for room. Reads run ahead of the stream by
up to that depth.

The larger storage of the unit:

.. list-table::
   :header-rows: 1

   * - storage
     - size
     - built from
   * - queue memory, 16 regions of ``QUEUE_DEPTH``
     - 1,024 entries of 279 bits
     - ``mly_ram_1r1w``
   * - beat counts beside the queue memory
     - 16 FIFOs of 64 entries of 6 bits
     - ``mly_fifo``
   * - packet-store response buffer
     - 48 beats of 512 bits
     - ``mly_fifo_ram``
   * - segment-memory response buffer
     - 32 beats of 512 bits
     - ``mly_fifo_ram``
   * - record FIFO
     - 12 records of 283 bits
     - ``mly_fifo``
   * - output FIFO
     - 4 beats of 512 bits plus 278 bits of side data
     - ``mly_fifo``

Credits
-------

Credits count 64-byte beats per queue. They start at zero after reset, so the host must grant its
buffer size for every queue it uses. A credit return adds ``i_credit_beats`` to queue
``i_credit_queue`` in the following cycle. A queue's credit count is 20 bits wide and must not be
driven past it. A record of ``n`` beats starts only when its queue has at least ``n`` credits, and
then ``n`` are taken at once.

Record format
-------------

A record carries ``hdr.len`` payload bytes, except that a gap record (``hdr.rtype = REC_GAP``) and a
record whose ``src`` is ``OSRC_NONE`` carry none. For a gap, ``hdr.len`` is the length of the gap in
bytes.

.. list-table::
   :header-rows: 1

   * - record
     - beats
     - TKEEP
   * - gap, no source, or zero length
     - 1
     - all zero on the one beat
   * - ``len`` payload bytes
     - ``ceil(len / 64)``
     - all ones except on the last beat, where the low ``len - 64 * (beats - 1)`` bits are set

TKEEP is always contiguous from byte 0. Bytes outside TKEEP are zero. TUSER holds the
descriptor's ``hdr`` and TDEST the queue on every beat of a record, and TLAST marks the last beat.

Payload byte ``i`` of a record is byte ``byte_offset + i`` of the stored frame, or of the 256-byte
segment block for ``OSRC_SEGMENT``. The unit reads ``ceil((byte_offset % 64 + len) / 64)`` beats
starting at beat ``byte_offset / 64`` and joins each beat with the next one read before shifting
right by ``byte_offset % 64`` bytes. For example, a record of 100 bytes at ``byte_offset`` 54 reads
beats 0 to 2 of the frame and sends two beats, the second with 36 bytes kept. The descriptor must
keep ``byte_offset`` below 2,048 and ``len`` at most 2,048 for a record with a source, and a
segment-memory record must end inside its block.

Memory reads
------------

We assume that the packet store and mly_sbuf answer requests in the order they were accepted, at
most one beat per cycle, with the request's ``tag`` on every beat and ``last`` on the final beat. The
first beat may come any number of cycles after acceptance (at least one), and beats may have gaps
between them. The unit checks tag order and ``last`` in simulation.

The response buffer holds 48 beats for the packet store (in a RAM behind ``mly_fifo_ram``) and 8
for segment memory, and the record FIFO holds 12 records. A read is issued only when its beats
fit in the buffer. A buffer smaller than the longest record (a build parameter) splits reads into
requests of half its size. With a packet store
whose first beat comes ``L`` cycles after its request, one-beat records go out at one per cycle up
to ``L = 9``, and at ``12 / (L + 3)`` per cycle beyond, where the record FIFO is the limit. Segment memory behind
mly_sbuf and HBM is much slower. The segment buffer holds eight reads of a whole block, which is as
many as mly_sbuf keeps open for us, so a run of segment-memory records goes out at about eight
records per memory round trip.

Frame release
-------------

When the last beat of a record with ``free_frame`` set has been formed, its frame is freed with
``o_ps_free``. All of the frame's reads have been answered by then. A frame is freed exactly
once, by the one record that carries ``free_frame``, and earlier records of the same frame must
come ahead of it in the same queue.

A segment block is returned in the same way by the read of the record that carries ``free_frame``,
with ``o_sb_req_free`` set. A free-only descriptor (``src = OSRC_FREE``) only returns a block. It
is queued like a record of no beats, so it needs no credit and waits behind the records of its
queue, and its read is one line of the block. The aligner drops that line when the read is
complete, with or without an error, and sends nothing.

Fill flags
----------

``o_queue_full[q]`` is high while any of these holds:

* the records accepted for queue ``q`` and not yet read out of the queue memory reach the
  fill mark, which is ``cfg.queue_mark`` limited to ``QUEUE_DEPTH - 4 * PRODUCER_WINDOW`` (16);
* the cells held by records of queue ``q`` reach ``cfg.queue_cell_limit``;
* the cells held by records of all queues reach ``cfg.total_cell_limit``.

A record holds cells only if it has ``free_frame`` set, from its acceptance until its frame is
freed. It holds ``ceil((byte_offset + len) / 64)`` cells for a packet-store record with payload,
and one cell otherwise. This counts the beats up to the end of the record's payload, so a frame
whose stored bytes run past the payload is counted short by those beats.

The flag is a register that reflects every acceptance and free of the previous cycle. A record read
from the queue memory leaves the count one cycle after its grant, so the flag can stay high one cycle
longer than the count alone would need. We accept that to keep the credit compare and the arbiter
off the path into the flag register. The charges of a cycle wait one cycle in pending registers
before they are added to the counts, and the flag compares them with the room the counts and the
pending charges leave, so the flag is exact while the adders stay off the input paths. An engine
samples the flag when it decides a record, a few cycles before it offers it, so up to
``PRODUCER_WINDOW`` (12) records of each engine can still arrive for a queue after its flag rose.
The mark limit keeps ``4 * PRODUCER_WINDOW`` entries of every region free for them, and every one
is accepted. A mark of 0 holds the queue full.

Should an engine offer more than that, the merge stops taking from that engine's input FIFO while
the queue region is full, so the region never overflows, and only that engine is held back. The
assertion ``a_no_region_stall`` fails if this happens.

mly_out never drops a record. The engine that finds the flag high decides what is skipped. A data
or header record becomes a pending gap of its direction, a flow-start or exception record is not
sent, and the engine counts each skipped record in ``CNT_QUEUE_SKIP``.

Pacing
~~~~~~

``o_queue_pace[q]`` tells the engines to hold back the records that mly_reasm returns for queue
``q``. It is a register, high while the queue holds at least one record and at least ``PACE_ROOM``
(8) fewer than the mark, so a release of many slices runs at the pace of the stream and stays below
the mark. Each queue also counts the cycles its head record has waited for credit. After
``STOP_CYCLES`` (64) such cycles in a row the host counts as stopped, and the flag stays low until
the head moves, so a queue without credit holds an engine back for those 64 cycles at most. For
example, with a mark of 16, a queue that holds 8 records asks for pacing, and a queue whose host
returns no credit stops asking 64 cycles after its head last found none.

Overflow events
~~~~~~~~~~~~~~~

``mly_out_ovf`` adds up the skip reports per queue, one cycle after they arrive. Once a queue's flag
has been low for 16 cycles and its count is nonzero, the queue asks for an event, and a round-robin
arbiter takes one such queue per cycle into the event register. The count of the queue taken starts
again from the reports of that cycle, so a byte is never reported twice or lost while an event waits
for ``i_evt_ready``. The 16 cycles cover the engines' decision window, so skips decided on a flag
just before it fell still join the event of that overflow.

Latency
-------

A one-beat record accepted into an idle unit, for a queue with credit, shows ``o_tvalid`` ``7 + L``
cycles after the cycle of acceptance, where ``L`` is the packet-store latency (the number of
cycles from the accepted request to its first beat, at least one). A record without payload
takes 6 cycles. The stages are the input FIFO, the merge write, the arbiter and queue memory
read, the fetch register, the response buffer, the assembly register and the output FIFO.

.. list-table:: Measured in the unit testbench
   :header-rows: 1

   * - case
     - result
   * - one-beat records, 4 producers, 16 queues or 1 queue, store latency 2
     - 1.000 records and beats per cycle
   * - the same, store latency 9, 10, 12 and 14
     - 1.000, 0.923, 0.800 and 0.706 records per cycle
   * - mixed records of 1 to 32 beats, random offsets, store latency 2
     - 0.85 beats per cycle on the stream, 0.999 beats per cycle on the store port
   * - one queue without credits for 30,000 cycles
     - 0.997 records per cycle on the other 15 queues
   * - latency of a one-beat record, ``L`` from 1 to 4
     - ``7 + L`` cycles

The stream can never run faster than the store port. A record whose ``byte_offset % 64 + len`` spills
into one more beat than it sends costs that extra read cycle, which is why mixed traffic stays
below one beat per cycle.

Reset
-----

``i_rst_n`` clears every queue, credit, buffer and count. Descriptors held inside the unit are
lost, and frames they held are not freed, so the packet store is expected to be reset with it.
Read responses and credit returns that arrive during reset are ignored. ``o_od_ready`` is low
during reset, and a descriptor offered in the first cycle after reset is accepted.

Verification
------------

The unit testbench (``dv/unit/out``) drives four producers, a packet-store model with random
frame contents and random read latency, a segment-memory model, and a host with per-queue credits.
It predicts every record's bytes, TKEEP, TUSER and TDEST from the descriptor and the stored bytes,
per queue and producer in order, and checks that records of one queue leave in acceptance order,
that no record starts without credit, that each frame is freed once after its last read, and the
fill flags against its own count of cells and records.

Its producers normally decide a record on the flag of the same cycle. With ``+late=10`` they decide
on the flag of ten cycles earlier, as an engine may, so records keep arriving for a queue after its
flag rose. These runs count such records and fail when there are none. With ``+mark=255`` the mark
sits at its limit of 16, and the runs check that the late records fit in the room above the mark
without stalling a producer.

In the ``pace`` run every record comes from segment memory, the producers hold a record while its
queue's pacing flag is high and decide on full flags three cycles old, and the host returns every
credit. The run fails if a record is skipped or none was ever held. ``starve +pace`` holds every record
the same way while one queue gets no credit, and the other queues must keep their rate, which they
can only if the starved queue stops asking for pacing.

With ``+free_only`` a producer that skips a segment record returning its block sends a free-only
descriptor for that block instead, at most two per queue while the queue's flag stays high, and the
run fails unless some were sent and every block handed over was freed once.

Every skipped record is reported on the skip ports with the payload bytes of a data record. The
testbench checks that each queue's overflow events add up to exactly the bytes skipped for it, and
that the queue's flag was low for 16 cycles after its previous event. ``+evt_ready=20`` holds the
event port off four cycles in five.
