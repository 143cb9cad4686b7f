Segment buffer (mly_sbuf)
=========================

mly_sbuf owns the ``seg`` memory port and lends its 256-byte blocks to the out-of-order path.
mly_reasm allocates and frees blocks, reads and writes their lines, copies packet-store bytes into
them and compares packet-store bytes with them. mly_out reads released blocks, and the eviction list
turns memory pressure into eviction commands. The channels are in *Unit boundaries*, and the memory
layout, quotas and error outcomes in the interface specification under *Segment memory*.

The unit has one AXI ID for all writes, so memory answers and applies them in issue order, and one
ID per reader (mly_out 0, mly_reasm 1, free-stack refill 2, eviction list 3, compare 4), so each
reader's answers come back in its own order while different readers overtake each other. Every read has a reserved
place for its data before it is issued, and ``rready`` is always high.

Submodules
----------

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``mly_sbuf``
     - request decode, answer merge toward mly_reasm, counters
   * - ``mly_sbuf_quota``
     - allocation and free pipeline: prefix hash, counter table, quota checks
   * - ``mly_sbuf_pool``
     - free-number cache, fresh counter, spill and refill of the free stack
   * - ``mly_sbuf_wr``
     - write table, AW and W issue, write answers, frees waiting for writes
   * - ``mly_sbuf_rd``
     - five readers, hazard check against the write table, AR issue, read answers
   * - ``mly_sbuf_ps``
     - packet-store reads and byte alignment for copies and compares
   * - ``mly_sbuf_cmp``
     - overlap compare of aligned frame bytes against block lines
   * - ``mly_sbuf_evict``
     - eviction list in segment memory and eviction commands
   * - ``mly_sbuf_bad``
     - lines whose write from mly_reasm failed

Allocation and quotas
---------------------

Allocations and frees share one pipeline of 12 stages that never stalls. The first stage masks the
sender address to its prefix and starts the keyed hash (``mly_key_hash`` with ``H1_KEY``, 11 cycles).
The last stage reads the counter that the hash selects, checks ``held`` against ``QUOTA_FLOW`` and the
counter against ``QUOTA_PREFIX``, takes a block from the pool and writes the counter back. The counter
RAM read in the stage before misses a write made in the same cycle, so the last stage forwards the
value it wrote in the cycle before. A valid bit per counter, cleared by reset, lets the RAM start
dirty. A request enters only while the answer FIFO, the owner FIFO of the eviction list and the free
FIFO have room for every request already in the pipeline, so nothing downstream has to stall it.
The owner of a reassembly-record allocation (key and flow ID, 341 bits) does not travel through
the stages. It waits in a two-entry FIFO beside the pipeline, so at most two record allocations are
in flight, and a third waits at the entry. Record allocations are rare, one per flow that starts
buffering, and twelve stages of owners would take about 4,100 flops.

For example, with ``QUOTA_PREFIX = 5`` and five blocks held by senders in 10.1.2.0/24, the next
allocation for 10.1.2.9 is answered ``SBS_PREFIX_QUOTA`` 13 cycles after it entered, and the first
free of one of those blocks lets the allocation after it through.

A free with ``keep_charge`` set runs through the same stages and returns its block, but leaves the
counter as it was. mly_reasm sends it for a reassembly record that it could not read, because
only that record names the sender that was charged for it. The charge then stays until reset,
like the charges of the blocks that only the unreadable record named.

Free pool
---------

The cache is a ring of 128 numbers in flops with one pop (allocation) and one push (free) per cycle.
A 64-number buffer moves a burst between the cache and the stack in memory, one number per cycle
through the cache's ports, so a move takes 64 cycles plus one memory round trip. Only one move runs at
a time:

- spill: at 112 numbers or more, 64 are popped into the buffer in cycles without an allocation, then
  written to the stack top. The stack pointer moves only when the write is answered without error;
  after an error the buffer drains back into the cache.
- refill: below 32 numbers, with 64 or more in the stack, the top burst is read into the buffer and
  drained into the cache after its last beat. A failed beat drops the whole burst, the stack pointer
  moves back and the refill waits 1,024 cycles.

The numbers held by the buffer, and the 64 places a refill will need, count against the cache, so a
refill always has room when it lands and frees cannot take it first. Frees that find no room wait in
their FIFOs. Blocks never handed out since reset come from a counter, which is why the pool is usable
in the first cycle after reset. The free count is kept in its own register, moved only by frees and
allocations.

Write table and ordering
------------------------

A write enters the write table of 16 entries when its request is accepted, before its data is
complete, and leaves when memory answers. An entry holds the 256-byte region and its first and last
line. Entries are issued in table order on the one write ID. A write of a line that already has an
unanswered write goes out at once, because AXI answers and applies writes of one ID in issue order.
Each write keeps its own entry, so a line stays in the table until the last write that covers it
is answered. Because the table is searched from acceptance on, a read accepted after a write of its
lines waits for that write even when the write's packet-store bytes have not arrived yet.

For example, two 1,400-byte segments that follow each other in one stream share the line that holds
their boundary. The copy of the second segment's first piece goes out right behind the copy of the
first segment's last piece, and a read of that line waits for both answers. Before writes of one
line were sent back to back, the second copy waited one write round trip, and every write behind it
in the table waited too.

Each reader's head request is checked against every table entry in the cycle it competes for the
address register, and it is held while any entry covers one of its lines. Reads do not enter the
table, so a write accepted after a read can overtake it. mly_reasm never writes or frees a block
while its own read of that block is open, and released blocks are never written again, so no
write-after-read order is needed.

Frees wait in a FIFO with the count of writes accepted before them and return to the pool once that
many writes have been answered. This is coarser than looking for writes of the same block, and a free
waits at most one write round trip longer than it must.

Example of design review finding 1: mly_reasm writes segment S2 into block 17 (copy from the packet
store) and S1 closes the hole in the next cycle, so the block is released and mly_out asks for it. The
copy sits in the write table from the cycle of its request, the mly_out read finds it there and waits,
and the read is issued in the cycle after memory answers the write.

Failed writes
-------------

mly_reasm may release the bytes of a copy to mly_out before the copy is answered, which is the
case of design review finding 1. When that copy then fails, the read of mly_out still waits for it
but would return the block's old bytes without an error. So we keep the lines of every failed
write from mly_reasm in a table of 16 blocks with a line mask each. A read, compare or mly_out read
that covers a marked line when it is issued is answered with an error on every beat, and mly_out
sends its record as a gap. A block leaves the table when it goes back to the pool, because its next
owner writes a line before reading it. A later successful write does not clear the mark, because it
may cover only part of the line.

When a failure finds the table full, every read of a data block fails from then on until all
blocks are free again. This only trades bytes for gaps, and it needs seventeen blocks that hold
failed writes at once.

Copies and compares
-------------------

A copy or compare reads the frame beats that hold its bytes from the packet store, through the second
read port of mly_pstore, and rotates each pair of neighbouring beats into one block line. Jobs run one
at a time, and a job starts only when its line FIFO (eight lines, one FIFO for copies and one for
compares) has room for all its lines, because the packet store answers without back-pressure. A copy's
lines go out as the W data of its table entry, with byte strobes for the bytes of the piece. A compare
reads the block lines through reader 4 and compares them with the lined-up frame bytes under the same
strobes, one line per cycle. It answers with the first and last differing byte of the piece.

Eviction list
-------------

Each reassembly-record allocation writes one 64-byte line of the ring, through the write table. While
``FREE_BLOCKS`` is below ``LOW_WATER`` the oldest line is read through reader 3 and, when it carries
its own ring position, becomes a ``CMD_EVICT`` command stamped with the block's time of the read.
mly_host takes these commands as its second internal source, after the age walk, so they reach the
flow's context like host commands. After a command is taken the list waits ``EVICT_GAP`` cycles
(256) before the next read, which leaves time for the evicted flow's blocks to come back before the
next flow is chosen. The list never waits on an allocation and allocations never
wait on the list, so eviction cannot deadlock against them.

Reset
-----

Every control register, the write table, the reader queues, the cache and the prefix valid bits are
reset. AXI transactions in flight are abandoned with the memory model. The free stack and the eviction
list start empty, so their lines from before the reset are never read as valid, except that an
eviction-list line whose first write after reset failed can still hold its position from before the
reset. Its command then names a flow that buffers nothing and does nothing.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``NUM_BLOCKS``
     - 1,048,575
     - blocks 1 to ``NUM_BLOCKS``
   * - ``CACHE_DEPTH``
     - 128
     - numbers in the on-chip cache, a power of two and at least 128
   * - ``RING_ENTRIES``
     - 1,048,576
     - lines of the eviction list, a power of two
   * - ``WR_ENTRIES``
     - 16
     - writes accepted and not answered
   * - ``EVICT_GAP``
     - 256
     - cycles between eviction commands

A pool of fewer than 64 blocks never uses the stack, and its cache may then be as small as the
pool. The proof setting is ``NUM_BLOCKS = 16`` with ``CACHE_DEPTH = 16``, which covers the cache and
the fresh counter but not the spill and refill paths.

A top-level build in which allocations run out within a simulation passes a smaller pool, for
example ``NUM_BLOCKS = 4,095`` with ``RING_ENTRIES = 4,096``. Nothing else has to change, because
``BLOCK_W`` stays 20 and the stack and the list shrink with the parameters. ``FREE_BLOCKS`` then
reads 4,095 after reset, the free stack takes at most 16,380 bytes and the eviction list 256 KiB.
``RING_ENTRIES`` must be a power of two, and this setting keeps the default's ratio of one line
per block. Run 8 of the unit testbench checks it.

Assertions
----------

``a_free_counted`` (mly_sbuf_quota) checks that every free without ``keep_charge`` finds its counter
above zero. ``a_count_kept`` (mly_sbuf_pool) checks that the free count equals the numbers in the cache, the
buffer, the stack and the fresh counter, and ``a_none_lost`` that the free count and the allocated
blocks add up to the pool, so no block is leaked. ``a_take_free_block`` and ``a_free_allocated``
keep a shadow bit per block and check that an allocation takes a block that is not allocated and that
a free returns one that is. ``a_granted_in_quota`` (mly_sbuf_quota) checks that no granted
allocation has a flow at its quota or a prefix counter at its quota, and ``a_count_held`` that the
counter the last stage decides on equals the grants less the frees of that counter.
``a_read_after_write`` (mly_sbuf_rd) checks that no read is issued over an unanswered write of its
lines, and ``a_one_write_id`` (mly_sbuf_wr) that every write goes out on the one write ID. The
shadow bits and counts are simulation-only.

Two proofs of ``make formal`` cover this unit. ``dv/formal/sbuf_pool.sby`` takes the pool at sixteen
blocks with a sixteen-entry cache, where the stack is never used. Its harness keeps the set of
blocks it holds and asserts that an allocation never takes a held block or one out of range, that
``o_free_blocks`` plus the held blocks is always 16, and that a block is available whenever one is
free. The proof is unbounded, by k-induction of depth 2: the harness also asserts that every block
sits in exactly one place (the live part of the cache ring, the range the fresh counter has not
reached, or the harness), which makes the properties inductive. ``dv/formal/sbuf_quota.sby`` takes
the quota pipeline at full size with the keyed hash replaced by a free value in every cycle, so it
holds for any mapping of senders to counters. It follows one counter that the solver picks and
proves, unbounded, that the count the last stage reads, forwarded or from the RAM, equals that
counter's grants less its frees, that a grant never takes the counter past ``QUOTA_PREFIX`` and
that a granted allocation's ``held`` is below ``QUOTA_FLOW``. Frees are assumed to find their
counter above zero, as they do when every block is freed with the source of its allocation, and a
free with ``keep_charge`` may name any sender and counts nothing.

Tests
-----

``make unit U=sbuf`` runs the unit testbench. The main instance has a pool of 600 blocks and an
eviction list of 64 lines, and a second instance has the sizes of a reduced top-level build (4,095
blocks, 4,096 lines). The runs are:

.. list-table::
   :header-rows: 1

   * - run
     - arguments
     - what it adds
   * - 1
     - ``+seed=1``
     - directed cases and random traffic
   * - 2
     - ``+seed=2 +err``
     - read and write errors at 3 % per burst in the random traffic
   * - 3
     - ``+seed=3 +reset_mid``
     - a reset in mid-traffic
   * - 4
     - ``+seed=13 +err +reset_mid``
     - both
   * - 5
     - ``+seed=5 +rs_ready=20 +err``
     - errors while mly_reasm takes only one answer in five
   * - 6
     - ``+seed=6 +err +evt_ready=0``
     - errors while the event queue takes nothing, so events are dropped
   * - 7
     - ``+seed=7 +same_line=40``
     - forty rounds of the writes of one line instead of four
   * - 8
     - ``+seed=8 +small_pool``
     - the reduced pool alone

The segment-memory model applies a write only when it answers it and takes a read's data when it
accepts the address, so a read that overtook an unanswered write would return old bytes. It answers
reads of different IDs in random order with interleaved beats, and writes of different IDs in random
order too, while the writes of one ID are answered and applied in issue order. A write of a line
that has an unanswered write on another ID fails the run, because AXI would not order the two. The
model answers writes 20 to 400 cycles late and reads 1 to 30 cycles late. Expected bytes, quota
outcomes and eviction order come from the testbench's own model of the requests it sent. The
directed cases are:

- an allocation in the first cycle after reset;
- a read, a compare and an mly_out read right behind a write of the same lines, twenty times, and a
  copy handed off and read by mly_out with free right after its request;
- two writes of one line, then a read;
- a copy that fails while a read, a compare and an mly_out read of its lines wait behind it, eight
  times, after which every read of those lines must fail and the block goes back to the pool;
- writes of one line with answers 300 to 400 cycles late, four rounds: six writes back to back
  (whole-line, copied and partial strobes, so a change of order shows in the bytes), which must all
  be issued before the first answer and on one ID; a read behind two writes of its line, which must
  be issued after the second answer; and a failed write followed by a second write of its line,
  issued before the first answer, after which a read, a compare and an mly_out read of the line
  fail while a read of another line of the block succeeds;
- forty consecutive 1,400-byte segments of one stream copied into their blocks with every write
  answered 144 cycles late, which must take fewer than 144 cycles per segment (below);
- flow quota, prefix quota for IPv4 /24 and IPv6 /48, a free that lets a refused prefix through,
  and a free with ``keep_charge`` after which the prefix is still refused;
- every block allocated, a refusal when none is free, a free of the only free block behind a slow
  write while allocations keep asking, 300 frees past the cache into the stack, and every block
  allocated again through refills, then a check that no block is missing;
- eviction: no command without pressure, a ring overfilled by six entries, and 64 commands in ring
  order, at least ``EVICT_GAP`` cycles apart, once the pressure starts.

Random traffic of 3,000 requests over twelve flows follows, with ``LOW_WATER`` set so that eviction
runs. At the end every block is freed and ``FREE_BLOCKS`` must equal ``NUM_BLOCKS``. The counters
must match the refusals and the errors the model saw. A port monitor fails the run when a read is
issued over an unanswered write or a freed block is handed out again before its last write was
answered. A read that fails without an injected error, a pending write or a failed write of its
lines since its block was handed out also fails the run, which catches a mark that outlives its
block.

The reduced pool of run 8 hands out all 4,095 blocks from the fresh counter, then refuses ten sets
of three chained allocations and five single ones, and ``CNT_SEG_ALLOC_FAIL`` must count 15. Every
block is freed through the cache into the stack, whose writes must stay below its 4,095 numbers,
and handed out again through refills as reassembly records, so the list wraps and keeps the newest
4,096 owners. Under pressure the first twelve eviction commands must name the oldest of those in
order. Five more refusals are counted. With every block free again and most numbers in the stack,
1,024 allocations back to back drain the cache faster than refills land, and the run prints how
many were refused (213 of them in run 8, with 3,284 blocks still free). Such refusals are allowed,
because an allocation is refused when the cache and the fresh counter are empty, even while a refill
is on its way. Every refusal must be counted, and every block must be free at the end.

Segment rate
------------

The segment-rate case prints its figure in every run of ``make unit U=sbuf``. Writes are answered
144 cycles late (400 ns at 360 MHz), the memory and the packet store never stall, and the 40
segments make 257 copies. The first row was measured in runs 1 and 7 on the write side as it was
before writes of one line went out back to back, the second in runs 1 to 7 as it is now.

.. list-table::
   :header-rows: 1

   * - writes of one line
     - cycles for 40 segments
     - cycles per segment
   * - second waits for the first's answer
     - 7,456 to 7,491
     - 186.4 to 187.3
   * - back to back on one ID
     - 2,982 to 2,997
     - 74.5 to 74.9

The copies now take about 11.6 cycles each, which is the packet-store reader working on one copy
at a time. A write table of 32 entries gave the same figure, so the table is not the limit.
