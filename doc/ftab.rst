Flow table (mly_ftab)
=====================

mly_ftab keeps the flow records in the two table memories and serves the context manager's
lookups, inserts, write-backs, deletes, replacements and walks. Write-backs come on a channel of
their own, and mly_ftab takes one request and one write-back in the same cycle. Every operation is
one entry in one of two tracking tables of 256 operations in flight, one for requests and one for
write-backs. The entry number ``{table, index}`` is the AXI ID of every burst the operation sends,
so bursts on both ports complete in any order. A lookup reads only the ways that
can hold its flow, compares the full key of each way it reads, and takes one memory round trip
whether it hits or misses. An insert chooses its way in that same round trip, from a directory of
the bucket that every record carries, is answered at once, and its writes complete behind the
answer. Operations on one bucket run in arrival order, and operations on
different buckets overlap freely. A lookup of a bucket with a write-back in flight reads beside it
and also takes one round trip. A request whose bucket is busy parks in its tracking entry, so it
never holds up the requests behind it. A small table on chip remembers the places whose last write
failed, so that they read as empty until a write to them succeeds.

Table layout
------------

A bucket has four ways of one 128-byte record each. Ways 0 and 1 live on port 0 and ways 2 and 3
on port 1, so each port holds 256 bytes per bucket, and the two ways of one port form a pair.

.. list-table::
   :header-rows: 1

   * - way
     - port
     - byte address on that port
   * - 0
     - 0
     - ``bucket * 256``
   * - 1
     - 0
     - ``bucket * 256 + 128``
   * - 2
     - 1
     - ``bucket * 256``
   * - 3
     - 1
     - ``bucket * 256 + 128``

A way is two 64-byte beats. Beat 0 is bits 511 to 0 of ``flow_rec_t`` and beat 1 is bits 1023 to
512. The table has ``2 ** cfg.table_log2`` buckets (16 to 4 Mi), and the bucket index of a request
is masked to that size.

The record's top five bytes (bits 1023 to 984) are its top word: the bucket directory, the
displaced bit and ``valid`` in bytes 124 to 127, and ``gen`` alone in byte 123. mly_ftab sets the
displaced bit when it puts a flow into a way other than its home way. A write-back (``FOP_WRITE``)
never writes bytes 124 to 127 unless the place is bad, because a write-back cannot change ``valid``
or the displaced bit, and this keeps the directory that the table needs later. It does write
``gen``, which a port reuse raises in the engine. A compile-time check in mly_ftab fails if
``flow_rec_t`` puts any other field into the top word.

Bucket directory
----------------

Entry ``k`` of a record's directory holds ``valid``, the displaced bit and ``gen`` of way
``w ^ (k + 1)`` of the bucket, where ``w`` is the record's own way. Entry 0 is thus the partner and
entries 1 and 2 the other pair. With the record's own three fields, the top word of any one way
describes the whole bucket, and the home way, which every lookup reads, tells an insert which ways
are free and what generation each of them held. Without it the new record's generation, one above
the free way's, could only come from a second read of that way.

Every operation that changes ``valid`` or the displaced bit of a way, or frees or fills it (insert,
replace and delete), writes bytes 124 to 127 of all four ways, skipping other ways that are bad
places. On the port of its way it sends one burst with its record and the partner's top word: four
beats from the pair's start for a lower way (the third beat has no strobes) or three beats from
byte 64 for an upper way, and the record's two beats alone when the partner is a bad place. On the
other port it sends the two top words as a three-beat burst from byte 64 whose middle beat has no
strobes, or one beat when one of them is a bad place. A delete sends the two top words of its own
pair the same way, its own included even when its place is bad. With no bad place an insert writes
6 or 7 beats and a delete 6. The new top words come from the bucket as it will be after the
operation: the ways that were read, and the directory of the home way (insert) or of the named way
(delete, replace) for the ways that were not.

A directory entry's ``gen`` is used only while its way is free. A write-back may raise the ``gen``
of a valid way (port reuse) and leaves the directories as they are, so the entry of a valid way can
hold an older generation. A delete or replace takes its own way's generation from the record it
read, never from a directory.

For example, flow X (home 0) sits in way 0 and flow Y (home 2) in way 2. A new flow Z with home way
0 reads way 0 alone (no hint bit is set). X's directory says way 1 is free with generation 4, so Z
goes to way 1 with generation 5 in the one round trip. The insert writes way 1's record with the
top word of way 0 ahead of it (three beats from byte 64 on port 0) and the top words of ways 2 and 3
on port 1, and every directory of the bucket now shows way 1 valid with generation 5.

A bucket whose ways are marked in the bad-location table (see Bad places) trusts no directory, and
the entry of every request keeps a bit that says so, from the table as I1 read it. An insert,
replace or delete there reads every way it has not read before it decides, so it takes a second
round trip, and writes the top words from what it read. Bad places need no read, because no top
word goes to them, so when every way left unread is a bad place the operation decides after its
first round trip. When a read of a way that is not a bad place fails, the operation cannot know
that way, so it writes only its own way and marks the stale directory of every way of the
bucket.

Hint array
----------

The hint array keeps two bits per bucket on chip (1 MiB at 4 Mi buckets). Bit ``p`` is set while
pair ``p`` holds a flow that is not in its own home way. The home way is ``home_way`` of the
request and the home pair is ``home_way[1]``. A lookup reads:

- the home way, always;
- the other way of the home pair, when the home pair's bit is set;
- both ways of the other pair, when the other pair's bit is set.

The bit that matters is the bit of the pair where the displaced flow sits, not the bit of the
flow's home pair. For example, flows X (home 0) and Y (home 1) fill pair 0, so Z (home 0) goes to
way 2 and sets bit 1 only. A lookup of Z reads way 0 (its home way) and ways 2 and 3 (bit 1 is
set), 6 beats, and finds Z in way 2.

An insert that places a flow outside its home way sets the bit of the pair it lands in. A delete
sets the bit of its pair to the displaced bit of the other way of the pair if that way is valid,
and clears it otherwise. A replace sets it when the new flow is displaced or the other way holds a
displaced flow. The other pair's bit is never changed by a delete or replace, since the delete
reads only its own pair.

The array is 32-bit words of 16 buckets in single-port RAM (``mly_ram_sp``), cut into banks of
32,768 words, so that a bank is at most 16 tiles of 2,048 x 39 (eight banks at 4 Mi buckets). Each
bank takes its enable, address and write data from registers of its own, and the word read is
registered once more after the banks, so the bits come back three cycles after the read. The
hint-bit block of the request lane (``mly_ftab_bits``) hides this from lookups. A new lookup reads
its bits in the cycle it is taken, and they wait in a queue of four until the lookup reaches I2,
where they arrive just in time when the lookup did not wait on the way. A woken lookup reads from
I1 ahead of new requests and waits there three cycles for its bits.

A bit update is a read-modify-write that reads the word and writes it three cycles later. One
update is in its read-modify-write at a time and one more can wait, so updates come at most every
four cycles, which is far above the rate of inserts and deletes. The port serves the update's write
first, then the waiting update's read, then a lookup. A lookup may read a word that an update has
read but not yet written, so the bits it gets are patched with the update in flight, the one
before it and the waiting one, and bits that wait in the queue or in I2 are patched with every
update taken meanwhile. That covers every update a lookup must see, because a bucket's bits change
only when an operation on that bucket completes, and a lookup leaves I1 for memory only after every
earlier operation of its bucket has completed and handed its update over. For example, a delete of
bucket 9 completes and hands over an update that clears pair 0's bit, and a lookup of bucket 9
taken in the same cycle reads the word before the update writes it. Its bits come back with pair
0's bit set, the waiting update is applied to them, and the lookup reads only its home way.

Operations
----------

.. list-table::
   :header-rows: 1

   * - op
     - memory traffic
     - responses
   * - ``FOP_LOOKUP``
     - 2, 4, 6 or 8 read beats as the hint bits say
     - ``FST_HIT`` (way, record), ``FST_MISS`` or ``FST_RD_ERR``
   * - ``FOP_LOOKUP_INSERT``
     - as a lookup, plus a second read for a full bucket or one with a bad place, and 6 or 7 write
       beats on an insert (see Bucket directory)
     - ``FST_HIT``, ``FST_INSERTED`` (way, new record) and then ``FST_WR_ERR`` if its write
       fails, ``FST_FULL`` or ``FST_RD_ERR``
   * - ``FOP_WRITE``
     - 2 write beats, top word not written unless the place is bad
     - ``FST_DONE`` or ``FST_WR_ERR``
   * - ``FOP_DELETE``
     - 4 read beats (the pair of ``way``), then the four top words in 6 write beats
     - ``FST_DONE``, ``FST_RD_ERR`` or ``FST_WR_ERR``
   * - ``FOP_REPLACE``
     - 4 read beats (the pair of ``way``), then 6 or 7 write beats, or 8 read beats when ``way``
       is bad
     - ``FST_DONE`` with the old record if the way holds a flow, then ``FST_INSERTED`` with the
       new one or ``FST_WR_ERR``; ``FST_FULL`` when ``way`` is bad; ``FST_RD_ERR``
   * - ``FOP_WALK``
     - 8 read beats
     - ``FST_HIT`` for each valid way that is not bad, in any order, then ``FST_DONE`` or
       ``FST_RD_ERR``

Every response carries ``op``, ``tag`` and ``bucket`` of its request. ``way`` and ``rec`` are
meaningful for ``FST_HIT``, ``FST_INSERTED``, ``FST_WR_ERR`` and the ``FST_DONE`` of a replace,
and ``victim_order`` and ``way_valid`` for ``FST_FULL``. Other fields are zero. The record of
``FST_WR_ERR`` is the one the failed write carried: the request's record for a write-back, the new
record for an insert or replace, and for a delete the cleared record (``valid`` clear, ``gen`` and
the displaced bit of the way, every other bit zero), and the new record of an insert or replace has
a zero directory. A record of ``FST_HIT`` or of the ``FST_DONE`` of a replace is the record as
read, directory included, and a hit served from a write-back's data carries the top word that the
write-back brought.

A new record has ``valid`` set, the request's key, ``gen`` one above the way's previous
generation, ``state = FST_OPEN``, the displaced bit when it is not in its home way, and every other
bit zero, the directory included. The record written to the way carries the bucket's directory. A delete clears ``valid`` and keeps ``gen``. ``FOP_REPLACE`` uses ``home_way`` of the
request for the displaced bit of the new flow.

Insert placement
----------------

An insert puts the flow in its home way if that way is free (``valid`` clear and not bad), then in
the other way of the home pair, then in the lower free way of the other pair. It knows every way
after the lookup's round trip: the ways read from their records and the others from the home way's
directory. The record it writes carries the time that mly_ctxm puts in ``last_seen`` of the request
as both ``first_seen`` and ``last_seen``. That time is kept with the entry's key, so a bucket that
fills later ranks the new flow by when it started and not as the oldest flow, even while the
engine's newer copy is still in the context cache. The beat counts are:

.. list-table::
   :header-rows: 1

   * - case
     - reads
     - writes
     - read round trips
   * - a free way, no bad place in the bucket
     - the lookup's 2 to 8 beats
     - 6 or 7
     - 1
   * - a mark in the bad-location table
     - 8 in total
     - 2 to 7
     - 1 or 2
   * - bucket full
     - 8 in total
     - none
     - 1 or 2

``FST_INSERTED`` leaves after the last read round trip. The writes are sent in the cycle the insert
is answered, and the entry stays busy until the write responses of both ports are in, so a later
request on the bucket waits for them (see Ordering). When the record write fails, ``FST_WR_ERR``
follows with the insert's ``op``, the way and the new record. A full bucket is read whole before it
is answered, because the replacement order needs the state and ``last_seen`` of every way.

We chose the directory over reading the whole home pair on every ``FOP_LOOKUP_INSERT``. With
mid-stream pickup every TCP lookup of the context manager is a ``FOP_LOOKUP_INSERT``, and two more
beats on each would need more than the 2 beats per cycle of the two ports at 0.83 lookups per cycle.
The directory costs write beats instead, on the rarer inserts and deletes.

``FST_FULL`` lists the four ways in ``victim_order`` from index 0, the first to replace: free ways
first, then closed flows (``FST_CLOSED`` or ``FST_RESET``), then by ``last_seen`` oldest first as
an unsigned compare, then by way number. A free way can only be listed in the answer to a replace
of a bad way. ``way_valid`` is set for every way that is not bad.

Pipeline
--------

The two channels feed two lanes. The request lane handles every operation except
``FOP_WRITE`` and takes request entries. The write-back lane handles ``FOP_WRITE`` and takes
write-back entries. A write-back never reads, so read IDs 256 to 511 are never used.

Requests enter a two-entry queue and then three issue stages. I0 takes a woken entry (see
Ordering) ahead of a new request and compares the request's bucket with the bucket of all 512
tracking entries in parallel, and with the entries that either lane takes in the same cycle. A
woken entry brings only its number, and I1 reads its operation, tag, bucket and ways from its own
copy of the descriptors (see Entry storage). I1 decides whether the request goes to memory, reads
beside a write-back or parks, takes a free entry, writes the key into the key RAMs and links the
request to the entry it waits for. I2 turns the hint bits into one read command per port (a single
way of 2 beats or a pair of 4 beats) or into write jobs. I2 leaves a port to a read or write that
the completion stage holds, whether or not that one is sent in this cycle, so I2 never waits for
the completion's answer to be taken. A free entry comes from a counter after reset and then from a
queue of released entries, one of each per table (``mly_ftab_free``). The next free entry of each
table waits in a register, together with a decoded copy of 256 bits, so I1 and W1 take their entry
from flops and the flags of the new entry are set through the decoded copy. A released entry can be
taken two cycles after it is freed.

Write-backs enter their own two-entry queue, which is ready only while it has a free place, so
``o_wb_ready`` comes from registers. Unlike the request queue, a full write-back queue takes nothing
in the cycle its head leaves, so a write-back that finds it full waits one cycle more. W0 compares
the bucket like I0, and W1 takes a write-back entry, stores the write data and reads the bad places
of the bucket on a second query port. When nothing on the bucket is in flight, W1 puts the record
write into a four-job queue of its port, and otherwise it parks the write-back like any other
request. W1 never waits, because W0 moves only when a write-back entry and a job place are certain.
A new write-back uses neither I1, I2, the hint port nor the completion stage. The write jobs of a
port go out behind those of the completion stage and I2.

A write response of a write-back entry goes to the write-back lane's own completion, which
answers ``FST_DONE`` on ``o_wb_rsp``, frees the entry and wakes the entry parked behind it. A
write-back that failed, wrote a bad place or has a lookup waiting on it (see Ordering) is handed to
the main completion stage instead, which answers it on ``o_wb_rsp`` and does the rest as described
below. The main completion stage has priority on ``o_wb_rsp`` and on the free list of write-back
entries, and the lane waits a cycle when both want them. At the target rate each completion sees
about 0.83 entries per cycle.

Each port has its command queues (``mly_ftab_cmd``) and a read return path. The read channel ends in
a beat register, where every beat spends one cycle, with a skid register behind it. A beat that
arrives while beat 1 of a way waits in the beat register for its answer goes into the skid register,
and ``o_r_ready`` is low while that one is full, so ``o_r_ready`` comes from a register. The inputs
of the channel arrive 1,111 ps into the cycle, too late for the per-ID state that must be looked up
by their ID, so the port drives only registers and, through a multiplexer, the read addresses of the
RAMs and entry files of the return path. These are read at the ID of the beat that the beat register
takes next (the skid register's, or the port's when the skid register is empty), so their data
arrive together with the beat and the registers add no cycle to a lookup. While beat 1 of a way
waits in the beat register, the RAMs and files skip their reads and keep the data read for it. The
read enable is thus the only signal that waits for the beat's answer, and the read addresses, which
drive many macro pins, come from registers and the port alone.

Beats of one ID arrive in order, beat 0 and beat 1 of each way in turn, so a phase bit per read ID,
looked up at the ID in the beat register, tells them apart. Beat 0 is written from the beat register
into a RAM indexed by entry, and a copy of the last beat 0 written stays in a register. Beat 1 takes
beat 0 from the RAM, or from that copy when it follows in the very next cycle, because it then read
the RAM in the cycle of the write. One place per entry is enough, because beat 1 has taken beat 0
before beat 2 of a pair read is written. On beat 1 the record is complete, the way it came from
follows from the shape of the read command (a pair, or the lower or upper way alone), which was
stored by entry when the command was queued, its key is compared with the entry's key, and the way's
summary (valid, generation, state, ``last_seen``, displaced bit, read status) is written for the
completion stage. A lookup hit, a valid way of a walk and the old record of a replace are answered
from here at once. When the last beat of an entry's reads arrives on a port and the other port has
nothing outstanding for it, the entry joins a completion queue. Write responses do the same.

The completion stage takes an entry from the completion queue into C0, reads its way summaries,
key, write state and write data (``mly_ftab_fetch``), decides (C1) and acts (C2): it answers and
frees the entry, sends a second read, or sends the writes, at most one burst per port, which for
an insert go out together with ``FST_INSERTED``. C0 keeps the entry number in one register per RAM
and one for the entry files, and these registers address the reads, so no read address waits for
the queue's arbitration. An event that finds its queue empty goes straight into C0, so an entry
still reaches C1 two cycles after its last beat. C1 gets the fields in the cycle it takes the
entry and keeps them while it waits. One entry completes per cycle.

Each port's write jobs wait in a queue of two. An entry that may send a job (a request entry whose
reads of an insert, delete or replace ended without a hit, or a woken write-back) is taken from the
completion queue only while both queues have room for it beside the jobs that entries in C0 to C2
may still send. Other events go on meanwhile, so during a run of inserts that fills the write
channels, a write response still frees its entry and wakes the request behind it within a few
cycles (``wake``), and C2 seldom waits for room.

The answers of C2 and of both read ports share one answer queue. C2 goes first, and the read
ports take turns for what is left. We give C2 the priority because its grant decides whether it
frees an entry in that cycle, which I1 and W1 look at, and a grant that also waited for the read
ports' key compares made that path too long for the clock. A read port that loses waits with its
beat 1 in the beat register.

.. list-table::
   :header-rows: 1

   * - structure
     - size
     - kind
   * - tracking entries
     - 256 requests and 256 write-backs, one per AXI ID
     - registers for the bucket, compared in parallel, and one-bit state (see Entry storage)
   * - entry register files
     - see Entry storage
     - ``mly_ram_1r1w``
   * - key store
     - 3 copies of 256 keys (one per read port, one for completion)
     - ``mly_ram_1r1w``
   * - read channel
     - a beat register and a skid register per port
     - registers
   * - parked beat 0
     - 256 beats per port, and the last beat 0 of each port
     - ``mly_ram_1r1w``, registers
   * - hit beside a write-back
     - one answer per port
     - registers
   * - way summaries
     - 4 x 256
     - ``mly_ram_1r1w``
   * - write data
     - 512 records, used by write-back entries
     - ``mly_ram_1r1w``
   * - write state (generation, displaced bit and hint update of the record write)
     - 512 entries
     - ``mly_ram_1r1w``
   * - write-back jobs
     - 4 per port
     - ``mly_fifo_ram``
   * - hint array
     - 2 bits x 4 Mi buckets
     - ``mly_ram_sp``, 32-bit words, eight banks of 16 tiles behind registers
   * - hint bits of new lookups
     - 4 places
     - registers
   * - bad-location table
     - 16 places (bucket and way)
     - registers, compared in parallel
   * - two wake queues
     - 512 entry numbers each
     - ``mly_fifo_ram``
   * - woken writes, handed-over write-backs
     - 256 entry numbers each
     - ``mly_fifo_ram``

Entry storage
-------------

The wide fields of an entry, which stages read by entry number, sit in 1R1W register files
(``mly_ftab_rf`` over ``mly_ram_1r1w``). A reader gets its own copy of each file it needs, and all
copies are written together. The read address is the entry number that the reading stage will
hold in the next cycle, and a write to that entry in the same cycle is passed on with the read
data. The stage therefore sees the same values as it would from registers indexed in its own
cycle. A cycle without a read keeps the last data read, and a write to the entry it holds is
passed on in the same way. The completion stage reads its files and RAMs at the entry number in C0, and C1 keeps what
it read, because no file or RAM is written for an entry while it waits in C1. The completions
learn which entry they free only in the cycle they free it. They read its link then, so the parked
successor joins its wake queue one cycle later. A descriptor file is split into the request half
and the write-back half, because the two lanes allocate in the same cycle.

.. list-table::
   :header-rows: 1

   * - file
     - entries and width
     - written by
     - read by
   * - descriptor (``init``, ``op``, ``tag``, ``bucket``, ``home_way``, ``way``)
     - 256 + 256 x 38 bits
     - I1 (request half), W1 (write-back half)
     - I1 for woken entries, both read ports (request half), completion C1, write-back answer
       (write-back half)
   * - bad bits of the bucket's ways
     - 256 x 4
     - I1
     - both read ports, C1
   * - ways read so far
     - 256 x 4
     - I2
     - C1
   * - lookup reading beside the write-back (its entry and tag)
     - 256 x 16, by write-back entry
     - I1 of that lookup
     - C1
   * - link to the next entry of the bucket
     - 512 x 8, one file per lane that links
     - I1 or W1 when a request parks
     - both completions when they free an entry
   * - read shape
     - 256 x 2 per port
     - the port's read command queue
     - the port's second-beat stage

The way that an insert chooses is kept with the rest of the write state, so the descriptor never
changes after allocation. The key of a lookup that reads beside a write-back is written under the
write-back's entry in the completion's key store, where the completion reads it with the write
data. I1 decides that entry late in its cycle, so the key store takes its writes one cycle later
from registers and passes a write on to a read in that cycle, which leaves the keys read
unchanged. A woken write-back carries the bad bit of its place through the completion queue, and every
write-back entry keeps a one-bit flag saying that its write went to a bad place.

Some state stays in registers, one or two bits per entry (``ft_state_t``): busy, parked, the chain
and wait flags, the commands in flight per port, the hit, error and phase flags that returns set,
and the phase of each read ID, which reset must clear. The bucket is kept in registers as well as in
the descriptors, because I0, W0 and W1 compare it for every entry at once.

Ordering
--------

All operations on one bucket complete in arrival order. Arrival order over the two channels is
the order in which they were taken, and a write-back taken in the same cycle as a request counts as
the earlier of the two. Each operation that waits in a lane before it has an entry counts the
waiting operations of the other lane that were taken before it. A new request leaves I0 only when
no earlier write-back of its bucket still waits in the write-back queue, and a write-back leaves W0
only when no earlier request of its bucket waits in the request queue or in I1. Once both have
entries, the chain below keeps the order. For example, a write-back of bucket 7 waits in W0 because
its port's job queue is full, and a lookup of the same record is taken the next cycle. The lookup
stays in I0 until the write-back has its entry, then attaches to it and is answered from the write
data.

A request that finds an operation on its bucket in flight still takes a tracking entry at once.
It stores its key or write data, sends nothing, and parks behind the youngest entry of the bucket,
so the entries of a bucket form a chain in arrival order and only the oldest one has memory
traffic. When an entry is freed, the entry parked behind it goes to a wake queue in the next
cycle, and from there through I1 and I2 again, ahead of new requests. There are two wake queues,
one for each completion, because both can free an entry in the same cycle, and I0 takes their
heads in turn. The woken entry reads the hint bits and the bad places as the finished operation
left them and sends its reads. A woken write-back is sent by the completion stage, which holds its
write data.
Requests of other buckets pass a parked request in I1, so a bucket whose operation waits for its
answer to be taken never holds up the request queue.

For example, a write-back W of bucket 5 is in flight and its ``FST_DONE`` waits because the
context manager takes no answer. An insert of bucket 5 parks behind W in the cycle after it
reaches I1, and a lookup of bucket 9 behind it goes to memory in the next cycle. When W's answer
is taken and W is freed, the insert wakes, reads the hint bits and sends its reads.

One case goes faster than the chain. A lookup that finds exactly one write-back to its bucket in
flight (queued for its port or sent, its response not yet in) and nothing else reads beside it. It
sends its reads at once, for the ways its hint bits name less the way that the write-back writes,
and the write-back's completion compares the written record with the lookup's key. The lookup is
answered in one round trip, never before the write-back:

- a hit in the written way is answered with the write data right after the write-back's
  ``FST_DONE``, and a failed write-back leaves its place bad, so the lookup does not hit there;
- a hit in another way waits in a hold register of its read port until the write-back has been
  answered;
- a miss or read error is answered by the write-back's completion or by the lookup's own,
  whichever comes last.

Each read port has one hold register. A second such hit on a port while the register is taken is
dropped, and that lookup reads again once the write-back is answered, leaving out the written way.
A later request of the bucket parks behind the lookup. For example, flow A sits in way 0 and flow B
in way 1 of bucket 20. A write-back of A and a lookup of B are taken together. The lookup reads
way 1 while the write goes to way 0, finds B, and its ``FST_HIT`` leaves 13 cycles after the memory
latency, just behind the write-back's ``FST_DONE``.

An insert that has been answered and still waits for its write response counts as an operation in
flight, and every request on its bucket parks behind it, lookups too. So a later request always sees
the new flow, or the bad place when the write failed, and the ``FST_WR_ERR`` of the insert leaves
before any answer to a later request on the bucket. For example, the context manager may send a
write-back of a new flow 40 cycles after ``FST_INSERTED``, and that write-back stays parked until
the insert's write response is in.

An insert keeps its entry through its round trips and its writes, so a later insert, delete or
replace of the bucket stays parked until the first insert has chosen its way and its writes are in.
For example, with pair 0 full, an insert C (home 0) takes way 2 from the directory of way 0. An
insert D (home 2) that arrives while C reads waits, then reads way 2 as taken and takes way 3,
although way 2 was still free when D arrived.

Only ``FOP_LOOKUP`` reads beside a write-back. A ``FOP_LOOKUP_INSERT`` that meets a write-back of
its bucket parks behind it like any other request, so it never takes a directory from a way that
is being written, and its answer comes a write round trip later.

So a read never overtakes an earlier write to the same record, a lookup that meets a pending
write-back of its flow is served from the write data, and every response to requests on one bucket
leaves in request order. Requests on different buckets complete in any order. Since only one
write is ever in flight per bucket, no two writes to one record are in flight together.

A parked request holds one tracking entry and nothing else, and each wake queue has a place for
every entry, so parking needs no room of its own. A new request enters I1 only when a free request
entry is certain to be there for it. Otherwise a new request could sit in I1 without an entry while
the woken entries whose completion would free one wait behind it. Requests wait in front of I1 only
while all 256 request entries are in use, whatever their bucket, and write-backs wait in front of
W1 only while all 256 write-back entries are in use. Either table can be full while the other lane
goes on (``+test=wb_full``). Each chain moves on. Its oldest entry is either in memory, waiting only
for memory and for its answer to be taken, or in a wake queue. The head of each wake queue leaves it
within 12 cycles in which I2 has room, because a woken lookup holds I1 for at least four cycles
while it reads its hint bits, so an entry at place ``p`` of its queue leaves within ``12 * (p + 1)``
such cycles, whatever waits in the request queue.

Errors
------

A write completes only on an OKAY response. An error response to the burst with the operation's own
way answers ``FST_WR_ERR`` with the place and the record of the write, and marks the place bad (see
Bad places). An error response to a burst of top words alone leaves the operation's answer as it
is and marks those ways' directories stale. We assume that a failed write left the way unchanged,
as the memory model does. An insert, replace or delete whose own write fails still applies the hint
bits it would set, but none that it would clear, because a later write-back can bring the new flow
back into the way.

A lookup answers ``FST_HIT`` when a way that was read without error holds the key, ``FST_RD_ERR``
when any beat read had an error, and ``FST_MISS`` otherwise. An insert answers
``FST_RD_ERR`` when a read of either round trip had an error. A delete or replace answers
``FST_RD_ERR`` only when its own way could not be read. When only the other way of the pair had an
error, it goes ahead and the pair's bit is left as it was for a delete, or set if the new flow is
displaced for a replace, which may leave the bit set when it could be clear but never clear when
it must be set.

A delete whose own way could not be read answers ``FST_RD_ERR`` and marks the place bad, because
the place may still hold the ended flow.

``o_cnt_inc`` counts ``CNT_TAB_INSERT`` for every ``FST_INSERTED`` (insert or replace),
``CNT_MEM_RD_ERR`` once for every operation that saw a read error, and ``CNT_MEM_WR_ERR`` once for
every operation or initialization bucket whose write had an error. Each is one cycle late.

Every phase that counts a read or write error also sends one memory-error event on ``o_evt``
(``EVT_MEM_ERROR``), through a queue of four. ``flow_id`` holds the bucket, the way (the home way
for a lookup, insert or walk, the lower way of the failed port for an initialization bucket) and,
for a write, the generation written. ``status`` holds the lower port that failed in bits 1:0, a
write in bit 2, and in bit 3 a place that found the bad-place table full. An event that finds the
queue full is dropped and counted in ``CNT_EVT_DROP``, so completion never waits for it.

Bad places
----------

A place (bucket and way) whose write failed still holds its old record, which may be another flow
or an older copy of the same flow. The bad-location table keeps such places on chip until a write
to them succeeds, so that they read as empty. It also keeps ways whose directory may be stale. It
has 16 entries of a bucket, a mask of its bad places and a mask of its stale directories, in
registers and compared in parallel. A failed record write of any operation sets the place, a delete
that could not read its way sets it too, and a successful write-back or delete of the place clears
it. A directory is marked stale when its top word failed to be written, when a replace or delete
in a marked bucket could not read a way, and when a write-back restores a bad place with the top
word that it brought. It is cleared when a
top word computed from the whole bucket is written to it. An entry is freed when its last mark
clears, and any mark in an entry makes the bucket trust no directory (see Bucket directory). A bad
place has these effects:

.. list-table::
   :header-rows: 1

   * - operation
     - on a bad place
   * - ``FOP_LOOKUP``, ``FOP_LOOKUP_INSERT``
     - never hits it, even if the record there holds the key
   * - ``FOP_LOOKUP_INSERT``
     - never takes it, since it is not free, and ``FST_FULL`` shows it with ``way_valid`` clear
   * - ``FOP_REPLACE``
     - reads the whole bucket and answers ``FST_FULL``, so the requester can choose again
   * - ``FOP_WRITE``
     - writes the whole record, top word included, so a flow whose insert or replace failed is
       restored by its next write-back, clears the place on success and marks its directory stale
   * - ``FOP_DELETE``
     - as usual, and clears the place on success
   * - insert, replace or delete of another way
     - writes no top word to it
   * - ``FOP_WALK``
     - skips it

The request's own ``valid``, ``gen`` and displaced bit go into the top word of such a write-back, so
the context manager must send the record as it received it, as it does for every write-back.

The table is read in I1 for the bucket of the request, again when a parked request wakes, and the
entry keeps the four bits until it is freed. That is safe because nothing else on the bucket is in
flight when the request goes to memory, except the write-back in front of a lookup that waits on
it. When that write-back completes, its outcome is copied into the lookup's bits.

When all 16 entries are in use and a place or a directory of a seventeenth bucket is marked, the
bucket is marked in a filter of 1,024 bits indexed by the low ten bucket bits instead. A bucket in
the filter is bad and marked whole already, so a later mark of it takes no entry and counts
nothing. Every way of a bucket whose
filter bit is set is bad, so the failed place never reads as its old record. The price is that
those buckets (one in 1,024 of the table) hold no flow until the next table initialization, and
their flows are lost: a lookup misses and an insert answers ``FST_FULL`` with no way offered. The
overflow counts ``CNT_BAD_PLACE_FULL``, sets bit 3 of its memory-error event and raises
``o_bad_full``, which stays high until initialization. The context manager clears a place soon
after the error (a delete when the flow is no longer on chip, otherwise the next write-back), so 16
buckets are in use only when places of 16 buckets failed without a successful write in between.

Initialization and reset empty the table and the filter. A failed initialization write marks the
two ways of the failed port bad (all four when both ports failed) and sets both hint bits of the
bucket (see Initialization), so those ways stay out of use until a write to them succeeds.

Initialization
--------------

A pulse on ``i_init_start`` (ignored while ``o_init_busy`` is high) runs through every bucket of the
configured size. Each bucket is one tracking entry that writes four zero beats on each port in
parallel and then clears the bucket's hint bits. ``o_req_ready`` stays low while ``o_init_busy`` is
high. ``o_init_done`` rises when the last bucket has completed and stays high until the next start
or reset. A bucket whose write fails gets both hint bits set, so later lookups read it whole.
Initialization of 16 buckets took 217 cycles and of 64 buckets 409 cycles with the fixed memory
latency (``+test=latency`` and ``+test=init``), which is 8 write beats per bucket.

Reset
-----

A reset drops every operation in flight without a response. No port accepts a transfer while
``i_rst_n`` is low. The hint array and the entry RAMs are not cleared, so the table must be
initialized again before it is used. The memory must also drop its outstanding bursts, as the
testbench model does, because the IDs are reused after reset.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_cfg`` (``cfg_t``)
     - in
     - only ``table_log2`` is used, clamped to 4 to 22
   * - ``i_req_valid``, ``o_req_ready``, ``i_req`` (``ftab_req_t``)
     - in
     - requests; ``o_req_ready`` is low in a cycle in which an update or a woken lookup has the
       hint RAM's port, two cycles per update
   * - ``o_rsp_valid``, ``i_rsp_ready``, ``o_rsp`` (``ftab_rsp_t``)
     - out
     - responses
   * - ``i_wb_valid``, ``o_wb_ready``, ``i_wb`` (``ftab_req_t``)
     - in
     - write-backs, ``op = FOP_WRITE`` only
   * - ``o_wb_rsp_valid``, ``i_wb_rsp_ready``, ``o_wb_rsp`` (``ftab_rsp_t``)
     - out
     - answers to write-backs
   * - ``o_aw_valid[p]``, ``i_aw_ready[p]``, ``o_aw[p]`` (``axi_a_t``)
     - out
     - write address of port ``p`` (packed arrays indexed by port), ID ``{table, index}``
   * - ``o_w_valid[p]``, ``i_w_ready[p]``, ``o_w[p]`` (``axi_w_t``)
     - out
     - write data
   * - ``i_b_valid[p]``, ``o_b_ready[p]``, ``i_b[p]`` (``axi_b_t``)
     - in
     - write response
   * - ``o_ar_valid[p]``, ``i_ar_ready[p]``, ``o_ar[p]`` (``axi_a_t``)
     - out
     - read address
   * - ``i_r_valid[p]``, ``o_r_ready[p]``, ``i_r[p]`` (``axi_r_t``)
     - in
     - read data; beats of one burst arrive in order, and since the phase is kept per ID,
       bursts of different IDs may be interleaved (the testbench model does not interleave them)
   * - ``i_init_start``, ``o_init_busy``, ``o_init_done``
     - in, out, out
     - table initialization
   * - ``o_evt_valid``, ``i_evt_ready``, ``o_evt`` (``event_t``)
     - out
     - memory-error events (see Errors)
   * - ``o_bad_full``
     - out
     - a failed place found the bad-location table full since the last initialization
   * - ``o_cnt_inc`` (``cnt_inc_t``)
     - out
     - counter increments

The parameter ``LOG2_MAX`` (default 22) sets the size of the hint array.

Measured figures
----------------

The unit testbench runs two AXI memory models (``dv/common/mly_axi_mem.sv``) and a reference model
of the table that predicts every response in arrival order. With a fixed memory latency of 144
cycles (400 ns) from the read address to the first data beat, we measured:

.. list-table::
   :header-rows: 1

   * - case
     - request to response
     - over the memory latency
   * - hit in the home way (2 beats)
     - 151 cycles
     - 7
   * - miss (2 beats)
     - 154 cycles
     - 10
   * - hit of a displaced flow (4 beats on one port)
     - 153 cycles
     - 9
   * - miss reading one pair whole (4 beats)
     - 156 cycles
     - 12
   * - insert into a free home way (``FST_INSERTED``)
     - 154 cycles
     - 10
   * - insert whose home way is taken and partner not read (from the directory)
     - 154 cycles
     - 10
   * - insert into a full bucket (second read, ``FST_FULL``)
     - 306 cycles
     - 18 over two round trips
   * - lookup beside a write-back of another way, hit on the same port (2 beats)
     - 157 cycles
     - 13
   * - the same, hit on the other port
     - 157 cycles
     - 13
   * - lookup beside a write-back of its own flow (no read)
     - 157 cycles
     - 13
   * - miss beside a write-back (2 beats)
     - 157 cycles
     - 13

.. list-table::
   :header-rows: 1

   * - run
     - lookups per cycle
     - lookups in flight (mean, peak)
     - beats per lookup
   * - back to back, 2,000 flows in 64 Ki buckets
     - 0.985
     - 219.1, 256
     - 2.013
   * - 0.83 per cycle offered, 2,000 flows in 64 Ki buckets
     - 0.822
     - 127.3, 148
     - 2.014
   * - 0.83 per cycle offered, 2,000 flows in 8 Ki buckets
     - 0.823
     - 130.3, 150
     - 2.156
   * - back to back, 2,000 flows in 2 Ki buckets
     - 0.692
     - 241.8, 256
     - 2.851
   * - 0.83 per cycle offered, 1 M flows in 4 Mi buckets
     - 0.829
     - 131.7, 161
     - 2.151
   * - the same with one write-back per lookup
     - 0.813
     - 129.3, 161 (write-backs 125.4, 142)
     - 2.151

The throughput runs insert 2,000 flows into a 64 Ki-bucket table, spread over the number of
buckets given by ``+buckets`` with a hash, and then send 20,000 lookups, never two to one bucket at
a time. That is how the context manager behaves at the full table size, where two lookups in flight
rarely share a bucket. The 8 Ki-bucket run has the occupancy of 1 M flows in 4 Mi buckets, and the
2 Ki-bucket run is limited by the ports (2 beats per cycle over 2.85 beats per lookup).

The full-size run (``+test=full_size``) sets ``table_log2`` to 22 and places 1 M flows straight
into sparse beat memories (``dv/unit/ftab/tb_ftab_mem.sv``), each where an insert in flow order
would put it, with the hint bits written into the hint array to match. It skips initialization,
since unplaced ways read as zero. 999,975 flows were placed, 29,552 of them outside their home
way, and the 25 flows that found their bucket full were left out. It then sends 200,000 lookups of
placed flows drawn uniformly, at 0.83 per cycle offered, and every one must hit with the placed
record. With ``+wb`` it also sends one write-back of another placed flow for every lookup, as at
target 1, where almost every packet misses the cache and evicts a dirty line. That makes 1.64 table
requests per cycle, and lookups after a write-back of their flow must return the written record.
The run takes about 25 s and 570 MB. The figures come from these commands, run from the
repository root:

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal -Irtl -f dv/unit/ftab/files.f \
     dv/unit/ftab/tb_ftab.sv --top-module tb_ftab -Mdir build/ftab -o sim
   build/ftab/sim +test=latency
   build/ftab/sim +test=throughput +count=20000
   build/ftab/sim +test=throughput +count=20000 +gap=17
   build/ftab/sim +test=throughput +count=20000 +gap=17 +buckets=8192
   build/ftab/sim +test=throughput +count=20000 +buckets=2048
   build/ftab/sim +test=full_size +count=200000 +gap=17
   build/ftab/sim +test=full_size +count=200000 +gap=17 +wb
   build/ftab/sim +test=beside

``make unit U=ftab`` builds the same binary and runs every line of ``dv/unit/ftab/runs``.

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``hint``
     - the displaced-flow case above, deletes that clear the bit, a bit kept while a second
       displaced flow lives, a flow displaced into its partner way, with beat counts
   * - ``full``
     - ``FST_FULL`` with the victim order (closed first, age, way), replace of the first victim,
       walk, ties ordered by way
   * - ``errors``
     - read and write errors on each port for every operation, with the place and record of each
       ``FST_WR_ERR``, then random traffic with errors injected by address, which also fail the
       bursts of top words that cover the address
   * - ``bad``
     - a failed write-back on port 0, then lookup, walk, insert, replace and write-back of the
       place; a failed displaced insert on port 1, whose pair bit is still set, restored by its
       write-back; a failed replace
       and a delete of the place; a failed delete; a replace of a free way; a lookup parked behind
       a failed and then a repaired write-back; a delete that cannot read its way; 16 failed
       buckets, a second place of a listed bucket, a seventeenth bucket that sets the filter and
       ``o_bad_full``, lookups and an insert there, a repaired place; initialization emptying the
       table and the status. The number of bad places and of table entries in use is compared
       with the model after each step
   * - ``init``
     - initialization over stale memory, the configured size, a failed initialization write on one
       port and on both, with the bad ways counted and inserts that avoid them
   * - ``wr_bursts``
     - every write of 16 buckets fails on port 0 for a run of random traffic, then on port 1, with
       traffic between the bursts, checking every response, the bad places and one memory-error
       event per failed phase against the model
   * - ``latency``
     - the latency table above, with the insert whose home way is taken and partner not read in
       one round trip and an insert into a full bucket in two, failing above 12 cycles of overhead
       for a lookup and 24 per read round trip for an insert
   * - ``random``
     - 4,000 random requests over three buckets with random latency (8 to 220 cycles),
       reordering, ready stalls and response backpressure, checked in bucket order. With
       ``+wr_errs=3``, three beats of those buckets fail every write for the whole run, so bad
       places are set and cleared under traffic
   * - ``throughput``
     - the throughput table above, failing below 128 lookups in flight
   * - ``full_size``
     - the full-size run above, with or without write-backs, failing below 0.8 lookups per cycle
   * - ``order``
     - an insert followed 1, 16, 145 or 200 cycles later by an insert, delete, replace or lookup
       of the same bucket: the C and D example above, a delete and a replace of the way C takes
       and a lookup of C, each once with C deciding from the directory and once in a bucket whose
       failed top words make C read it whole, and C taking its unread partner, with the read
       beats of each pair
   * - ``reset``
     - reset in mid-traffic, no port active in reset, a request taken in the first cycle after
       reset, then initialization and random traffic
   * - ``two_lane``
     - a write-back and a lookup, lookup-insert, delete, replace or walk of one bucket taken in one
       cycle, a lookup of the written record answered from the write data with no read, a request
       0 to 2 cycles before or after a write-back of its record, the same while port 0 takes write
       addresses only one cycle in ten, then random traffic on both channels over three buckets
       with random latency and stalls
   * - ``wb_full``
     - write-back answers are held until all 256 write-back entries are busy and the channel is
       not ready, then 2,000 lookups of other buckets must run at 0.8 per cycle or more
   * - ``wake``
     - with the request table full and new requests waiting for an entry, the last write response
       of an insert's two bursts wakes a lookup, then a write-back, parked behind it, which must
       reach memory within 16 cycles
   * - ``beside``
     - lookups taken with a write-back of their bucket: a hit on the same port, on the other port
       and in the written way, misses with and without a read, a displaced flow, a failed and a
       repaired write-back and a read error, each failing above the memory latency plus 24 cycles
       (target 2's miss bound) or on another beat count. Then 20 rounds of 36 such pairs at once
       with random latency, so that hits come before and after the writes and the hold registers
       overflow. The same test run against the design before lookups read beside a write-back
       failed with 302 cycles, two round trips
   * - ``dir``
     - an insert whose home way is taken and partner not read gets the partner's generation plus
       one in one round trip; with the home pair full and the other pair not read, an insert takes
       the lower free way of the other pair in one round trip; the top word of every way in memory
       against the directory after inserts, deletes, replaces, a write-back with a zero
       directory and one that raises the generation of its way; a failed top-word write on the other port, answered ``FST_INSERTED`` with one
       memory-error event, after which the next insert reads the bucket whole in two round trips,
       the directories are right and the insert after it takes one round trip; the same after a
       write-back that restores a bad place; an insert and a delete whose bursts fail on a beat
       without strobes; deletes and a replace in a marked bucket that cannot read the partner,
       the other pair or both, each counting one read error and writing its own way alone. Each
       failing on another beat count or round trip
   * - ``park``
     - answers are held back while a write-back of bucket 3 is in flight, then eight requests of
       every kind queue on bucket 3 (two of them write-backs) and sixteen inserts of other buckets
       follow. Each request must be taken within 100 cycles and the other buckets must be read
       while no answer is taken. The same test run against the design before parking was built
       failed with its insert of another bucket not taken

Every test checks each response against the reference model, the order of responses per bucket,
the counters and the memory-error events, every write burst on both ports (address, length,
strobes and the data under them) and, at its end, the memory of every bucket it used, and a
watchdog fails a run that makes no progress for 20,000 cycles.

Assertions
----------

Each module ends with concurrent assertions. The top level checks that an ID is never sent on a port
while it is outstanding there, that every read beat and write response carries an outstanding ID,
that no two writes to one bucket are in flight, that entries are taken only when free and freed only
when busy, that responses retire only accepted requests, and that the address and response channels
hold their payload while stalled. For parking they check that the parked entries equal the links
from busy entries plus the wake queue plus the successors being read at a free and a woken entry in
I1, so none is lost, that a request links to exactly one youngest entry of its bucket, that a parked
entry is never freed, that a new request in I1 always has a free entry, that I1 waits only for a
woken lookup's hint bits when I2 has room, and that the head of each wake queue leaves it within 12
cycles in which I2 has room. For the two lanes they check that a write-back never takes its entry
while an earlier request of its bucket waits in I1, that a link is never written twice, and that
only one answer a cycle enters the write-back answer queue. The submodules check their own
handshakes, the last-beat flag against the expected burst length, that only request entries read,
that a read port's skid register fills only behind a waiting beat 1, that the copy of beat 0 is
passed on only to a beat 1 and that no key is written under a waiting beat 1, the hint array's port sharing and one update at a time in its
read-modify-write, that a new lookup's hint bits are in by the time it reaches I2 and never overflow
their queue, that a port's command queues get one read address and one write job a cycle, and that a
place is held at most once in the bad-location table.

Limitations
-----------

- A request that waits for its bucket goes through I1 and I2 a second time when it wakes, so it
  takes a few cycles more than the operation in front of it.
- When all 256 request entries are in use, every new request waits in front of I1, whatever its
  bucket, and a write-back of the bucket of such a request waits behind it.
- An insert into a full bucket, or into a bucket with a mark in the bad-location table, reads the
  bucket whole in a second round trip, and so does a delete or replace in a marked bucket that
  reads only its pair.
- Every insert, replace and delete writes 6 or 7 beats over both ports, against 2 (and 1 for a
  delete) without the directory, so a long run of inserts is bounded by the write channels.
- A write-back that restores a bad place leaves its way's directory marked stale, and so holds an
  entry of the bad-location table, until the next insert, replace or delete of the bucket.
- A request that meets an answered insert whose write is still in flight waits for the write
  response, like any other request that waits for its bucket.
- A lookup beside a write-back never reads the written way, so a read error injected on that way
  is not seen. The testbench keeps write-backs out of its random runs while read errors are
  injected.
- Two lookups of one bucket never overlap, even for different flows.
- A hit beside a write-back that finds its port's hold register taken is read again after the
  write-back, two round trips. In the 720 lookups of the second half of ``beside`` this happened
  250 times, because the 36 lookups of a round are in flight together (counted by hand in a copy
  of the testbench). At 1 M flows in 4 Mi buckets a lookup reads beside a write-back about 3 times
  in 100,000, so two at once on one port are rare.
- A woken lookup waits three cycles in I1 for its hint bits, and no new request is taken in the
  cycle it reads them.
- Hint updates come at most every four cycles, and a completion that needs one waits when two are
  ahead of it.
- A failed write that finds the bad-location table full takes its bucket and the buckets that share
  its filter bit out of use until the next initialization.
- Which bucket finds the table full depends on the order of operations on different buckets, so the
  ``wr_bursts`` runs stay within 16 buckets, and only the directed ``bad`` test fills the table.
