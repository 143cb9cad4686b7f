Design review
=============

The plan was reviewed before design work by reviewers who had not written it. They worked concrete
cases through it and reported the faults they could show. A second reading of the plan added the cases
marked R2. Each row gives the failing case, its severity, the fix now in the design, and the test or
run that covers it. A row whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 32 27

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A segment written to a block is read back by the release before the write is answered, because
       AXI does not order reads against writes. The read returns another flow's bytes. The same race
       hits the overlap compare, two last-wins writes and a free-stack refill.
     - high
     - mly_sbuf holds a read or a second write of a line until the line's write is answered, and
       frees a block or refills a stack line only after that answer.
     - ``make unit U=sbuf`` (every run: reads, compares and output reads right behind unanswered
       writes of the same lines, with a memory model that answers writes late); ``make unit U=top``
       runs ``seg_quota`` and ``seg_pressure`` carry buffered bytes through segment memory, but
       whether they meet a read behind an unanswered write is not measured
   * - 2
     - A hole is filled with eight ranges behind it, and the next in-order segment reaches mly_out
       ahead of the released ranges because the two took different paths.
     - high
     - Everything mly_reasm produces returns through the owning engine on one ordered channel, and the
       engine has a single output queue.
     - ``make unit U=tcpt`` run ``reasm`` (return channel into the single output queue); ``make unit
       U=top`` run ``ooo_ranges`` (a known failure: its records agree with the model, and
       ``CNT_OOO_SEGMENTS`` counts segments that arrive while a release is leaving)
   * - 3
     - The hole filler is the flow's only descriptor in flight. It retires, the cell drains with the
       old ``rcv_nxt``, and the hand-back arrives at a freed or reused cell.
     - high
     - mly_reasm retires through the engine, which applies the hand-back before it forwards the
       retire.
     - ``make unit U=tcpt`` run ``reasm`` (hand-back before retire, count mismatch); ``make unit
       U=reasm`` run ``handback``; ``make unit U=top`` run ``handback``
   * - 4
     - A full bucket replaces a flow whose latest record is in the cache. Its later write-back
       overwrites the new flow.
     - high
     - mly_ctxm removes live and cached flows from the candidates; the victim is ended through the
       delete path before the new flow takes its way; with no candidate left the insert fails.
     - ``make unit U=ftab`` run ``full``; ``make unit U=ctxm`` runs ``full_bucket`` and
       ``victim_hold``
   * - 5
     - A packet and the reverse ACK of one cached flow arrive in consecutive cycles and both take an
       in-flight entry, each with its own copy of the record.
     - high
     - New descriptors are compared with those in the lookup stages and parked behind a match; drains
       and evictions are interlocked by cache set.
     - ``make model`` (pipeline model); ``make unit U=ctxm`` run ``interlock``
   * - 6
     - A queue without credits fills, its gap records need FIFO slots, an engine blocks on them and the
       whole block stalls.
     - high
     - Overflow is decided where records are made: a producer over the queue's mark records a pending
       gap and emits one gap later; mly_out keeps a reserved slot per producer.
     - ``make unit U=out`` run ``starve``; ``make unit U=tcpt`` run ``qfull``; ``make unit U=top``
       run ``starve``
   * - 7
     - A failed write-back leaves the older table copy, which is read again and delivers bytes twice.
     - high
     - A write-back completes only on OKAY; on an error the flow is ended from its on-chip copy and the
       location reads as empty until a write to it succeeds; a read error drops the parked packets.
     - ``make unit U=ftab`` runs ``errors`` and ``bad``; ``make unit U=ctxm`` runs ``errors`` (with
       the check that an ended flow leaves no bad place behind); ``make unit U=top`` runs
       ``mem_error`` and ``mem_wr_error`` on each table port
   * - 8
     - The reassembly record needs about 240 bytes, and one per flow ID at a fixed address needs
       gigabytes of segment memory.
     - high
     - The record is one 256-byte block allocated on demand, pointed to by the flow record and charged
       to the quota.
     - elaboration-time size check of ``rrec_t`` in ``mly_top`` (``make lint``); ``make unit U=top``
       runs ``seg_quota`` and ``seg_prefix`` (the record and index blocks are charged to both quotas)
   * - 9
     - Every visit of a flow with a hole loads its reassembly record, which exceeds the segment port
       under target 4 and breaks target 2 for a cache hit whose reverse direction has a hole.
     - high
     - The flow record keeps a per-direction summary and the record is loaded only for segments that
       add, compare or release bytes.
     - the engine's summary rules are in ``make unit U=tcpt``; ``make unit U=top`` runs
       ``hole_latency`` (48 cycles against 64) and ``target4`` (segment port 0.205 beats per cycle
       over the legitimate traffic of the scaled run)
   * - 10
     - Releasing a long range walks a chain of blocks one round trip each, overrunning the packet
       store.
     - high
     - Each direction has an index block mapping every 256-byte slice of its window to its data
       block.
     - ``make unit U=top`` run ``long_release`` (a known failure: every released byte is delivered,
       but the input is held off 1,130 beats during the release)
   * - 11
     - A flow outside its home way, and every new flow, need a second dependent table read.
     - medium
     - An on-chip hint array of two bits per bucket chooses the ways to read, so every lookup is one
       round trip.
     - ``make unit U=ftab`` runs ``hint`` and ``latency``
   * - 12
     - Under target 3's SYN flood a legitimate SYN-only entry is lost with 1.4 % probability.
     - medium
     - SYN-only entries are evicted first, SYN-ACK-seen entries keep a timeout floor, and mid-stream
       pickup takes both directions from the first segment.
     - ``make unit U=embr`` runs ``flood`` (two seeds) and ``floor``; ``make unit U=top`` runs
       ``pickup_evicted`` and ``syn_flood`` (target 3)
   * - 13
     - A flow drains from one engine while its last records wait in that engine's output queue, reloads
       on another engine and overtakes them.
     - high
     - A descriptor retires only after mly_out has accepted its output descriptors.
     - assertion ``a_retire_after_records`` in mly_tcpt, checked in every ``make unit U=tcpt`` run;
       ``make unit U=top`` runs ``engine_move`` (with and without ``+nosettle``)
   * - R2-1
     - Flow Z (home way 0) is placed in way 2 because pair 0 is full. Pair 0's hint bit stays clear, so
       Z's next lookup reads way 0 alone and misses.
     - high
     - A lookup also reads the other pair whenever that pair's bit is set.
     - ``make unit U=ftab`` run ``hint``
   * - R2-2
     - With the table full and pickup on, misses take every in-flight entry, and each victim delete
       needs an entry of its own, so the block hangs.
     - high
     - Victim deletes use reserved in-flight entries and slots and a separate path; with none free the
       insert fails and the packet is untracked.
     - ``make model`` (message model); ``make unit U=ctxm`` run ``full_table``
   * - R2-3
     - A stopped queue holds 1,518-byte frames in the packet store until a direction's bank is full and
       the input stops.
     - high
     - mly_out counts the packet-store cells held per queue and in total, and a queue over either limit
       takes the pending-gap rule.
     - ``make unit U=out`` runs ``cells``
   * - R2-4
     - At quota, the segment that would fill the hole is dropped with the rest, so an attacker can hide
       payload behind a full quota.
     - high
     - At quota only segments that start beyond the lowest hole are dropped.
     - rule in mly_tcpt, and ``make unit U=reasm`` run ``quota``; no top-level run, because the
       out-of-order path does not charge segment blocks yet
   * - R2-5
     - A new connection on the ports of a closed one hits the old record and its data is trimmed as
       already delivered.
     - medium
     - A completed handshake that hits a record with other initial sequence numbers ends the old flow
       and starts the new one under the next generation.
     - ``make unit U=tcpt`` run ``reuse``; ``make unit U=top`` run ``trace +trace=reuse``
   * - R2-6
     - Flows that end while their queue is full either hold the engine's reserved slot or lose their
       final gap.
     - high
     - The record stays in the table marked ending, the command retires, and the age walk retries; such
       records are never replaced.
     - ``make unit U=tcpt`` run ``qfull``; ``make unit U=age`` (retries of ending flows); ``make unit
       U=top`` runs ``aging`` and ``age_miss``

Review of the lookup-path change
--------------------------------

The change of the lookup path for the rate of target 1 (a write-back channel into mly_ftab beside the
request channel, write-backs tracked apart, a releaser job per cycle in mly_ctxm, and an in-flight
entry that waits for the reassembly record's write-back) was reviewed before its RTL by a reviewer
who got only the requirements and the changed plan. The rows are numbered L1 to L12.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 32 27

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - mly_ftab takes a write-back of record X that waits for a write-job place, mly_ctxm's check for
       a queued write of the bucket clears, and a lookup of X overtakes the write and reads the old
       record.
     - high
     - Both input queues are visible to the issue stages. A new request waits while an earlier or
       same-cycle write-back of its bucket waits, and a write-back waits while an earlier request of
       its bucket waits (assertion ``a_lane_order``).
     - ``make unit U=ftab`` run ``two_lane`` (write-back then lookup of one record 0, 1 and 2 cycles
       apart, write addresses accepted 10 % of the time)
   * - L2
     - A new request waiting for a request entry blocks woken entries that alone could free one.
     - high
     - None needed: a new request enters the decision stage only with a free entry counted for it, so
       woken entries always pass it (assertion ``a_new_has_entry``).
     - ``make unit U=ftab`` run ``wake``
   * - L3
     - A write-back and a request of one bucket move in one cycle, the request stalls a cycle, and its
       link overwrites the write-back's link, so the write-back is never woken.
     - high
     - The rule of L1 keeps a write-back and an unallocated request of one bucket out of the decision
       stages together; a link is never written twice (``a_link_once``).
     - ``make unit U=ftab`` run ``two_lane``
   * - L4
     - The write-back completion and the main completion answer two write-backs in one cycle.
     - medium
     - Write-back answers go through one queue and the write-back lane yields to the main completion
       (``a_wb_rsp_one``).
     - ``make unit U=ftab`` run ``two_lane`` (random part)
   * - L5
     - The reassembly record's write-back fails at a drain while a packet of the flow is parked. The
       blocks leak and the flow record still describes the lost buffer.
     - high
     - mly_reasm frees every block of the flow before it answers ``lost``, and mly_ctxm clears
       ``rrec_valid`` and the out-of-order summary of both directions in the record it writes back.
     - ``make unit U=ctxm`` runs ``drain_late`` and ``drain_park``; ``make unit U=reasm`` (write
       errors on drain)
   * - L6
     - A retire drains an entry whose last descriptor still waits in the releaser's dispatch stage.
     - high
     - None needed: the reference is counted when the descriptor leaves the transaction memory, so
       the entry cannot reach zero (``a_no_drain_under_r1``, and the Murphi cycle model).
     - ``make unit U=ctxm`` runs ``rel_rate`` and ``rel_orphan``; ``make model``
   * - L7
     - A line in the hold register is taken back by a lookup in the cycle it moves to the write-back
       queue.
     - medium
     - None needed: a take-back wins the cycle (``a_take_not_queued``).
     - ``make unit U=ctxm`` run ``victim_hold``
   * - L8
     - A failed write-back of X is ordered after the miss of a lookup attached to it, and the end of X
       deletes a new flow X' inserted meanwhile.
     - medium
     - None needed: a place marked bad is never free for an insert, so X' takes another way and the
       end of X deletes only X's place.
     - ``make unit U=ctxm`` run ``errors +seed=8``
   * - L9
     - A lookup of a bucket with a write-back of another way in flight waits for it and takes two
       round trips, above the miss bound of target 2.
     - low
     - Not fixed. About 3 lookups in 100,000 at 1,000,000 flows; listed in the known issues.
     - none
   * - L10
     - Two wake queues each wake one entry per cycle and the issue stage takes one, so a burst breaks
       the eight-cycle bound of ``a_wake_wait``.
     - low
     - The bound is stated per wake-queue head: the head of each queue leaves within 8 cycles in
       which the command stage has room.
     - ``make unit U=ftab`` run ``wake``
   * - L11
     - A write-back of the same bucket arrives while the request head waits for ready, and the
       same-bucket rule lowers valid before the handshake.
     - low
     - A request once offered stays offered (``a_req_stable``).
     - ``make unit U=ctxm`` runs with request stalls (``random``, ``errors``, ``werr_burst``)
   * - L12
     - A full bucket picks as victim a flow whose latest copy sits in the hold register.
     - low
     - None needed: the filter excludes a way whose record is in the hold register, and a replace
       waits until a queued write of its bucket has left. No unit run fails without the hold check.
     - ``make unit U=ctxm`` run ``victim_hold``

Review of the out-of-order rebuild
----------------------------------

The rebuild of the out-of-order path on slot RAMs with per-flow waits was reviewed before its RTL by
a reviewer who got only the requirements and the changed plan. The rows are numbered O14 to O19,
after the findings of the plan they continue. Where a fix is not built yet, the row says so, and its
run is a listed known failure.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 32 27

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - O14
     - Flow F at 10 Gb/s goes to queue 5, whose host drains 1 Gb/s. F closes an eight-segment hole,
       and its 11.7 KB release, paced by queue 5's fill mark, takes about 94 us. F stays busy, its
       later segments park with 24 packet-store cells each, and after about 36 frames the store is
       full and every input is held off.
     - high
     - A release never waits on its queue. Its records are judged together at the first one: all are
       queued when the queue is under its mark, or all become the direction's pending gap with their
       blocks freed. mly_reasm marks the first record. The engine and output side is not landed,
       because with it a release took its queue past the mark and the records behind it were skipped
       (see the README's known issues).
     - ``make unit U=top`` run ``slow_queue`` (a known failure until the rule is landed)
   * - O15
     - Overlapping retransmissions at line rate on 200 flows need about 1.1 compare read beats per
       cycle against 1.0, and every such flow keeps its in-flight entry and a waiting frame. Small
       segments into the holes of many flows that are not live hold an entry for a load each, and
       lookups are left too few of the 256 entries.
     - high
     - Compares get one read beat in two (``CNT_CMP_SKIP`` when none is left). Segments waiting in
       the out-of-order path are counted against ``OOO_SHARE`` (``OOO_HELD``), and past it the
       engine drops the data segment (``CNT_OOO_SHARE_DROP``). The engine's drop is not landed.
     - ``make unit U=reasm`` runs ``share`` and ``cmp_burst``; ``make unit U=top`` runs
       ``overlap_attack``, ``hole_crowd`` and ``ooo_share`` (known failures)
   * - O16
     - A legitimate flow at quota gets its delayed segment at ``rcv_nxt``. A shortcut that drops
       every data segment of a direction at quota drops the filler, and the hole becomes a gap.
     - high
     - The shortcut applies only to segments at or above the lowest buffered range.
     - ``make unit U=top`` run ``quota_filler``; ``make unit U=reasm`` run ``quota_fill``
   * - O17
     - ``rcv_nxt`` is 1,000, the tap loses ``[1,000, 2,460)``, and ``[2,460, 3,920)`` comes after
       ``[3,920, 6,840)``. An acknowledgment of 2,460 abandoned the whole hole, and the late segment
       was then trimmed as old.
     - high
     - The gap runs only to the acknowledgment, ``rcv_nxt`` moves there, and the rest of the hole
       stays open until an acknowledgment passes its end, the hole timeout or an eviction.
     - ``make unit U=top`` run ``ack_in_hole``; ``make unit U=reasm`` run ``ack_hole``; ``make
       formal`` task ``reasm_range.rules``
   * - O18
     - Flow F has a hole in direction 0 and in-order data in direction 1. F drains, its entry stays
       busy until the reassembly write is answered, and a direction-1 cache hit comes out after
       about 214 cycles against 64.
     - high
     - A drain is answered once the record and the changed index lines are in a write-back buffer,
       and a later load waits in mly_sbuf's table of pending writes. Not built.
     - ``make unit U=top`` run ``writeback_hit`` (a known failure)
   * - O19
     - A failed record read leaves the blocks that only that record names allocated for good.
     - medium
     - A background sweep frees the blocks of that flow. Not built: mly_sbuf keeps an owner only
       per reassembly record, so the sweep needs a tag for every block in segment memory (about
       4 MiB at full size) and a write at every allocation and free.
     - ``make unit U=top`` run ``load_errors`` (a known failure); ``make unit U=reasm`` runs
       ``park_load +loadfail=100`` and ``drain +loadfail=20``

Review of the bucket directory
------------------------------

The bucket directory of the flow table, which lets an insert decide in the lookup's round trip, was
reviewed after its first RTL by a reviewer who got only the requirement behind it and the changed
flow-table documents, and who read no RTL. The rows are numbered D1 to D12. Where a fix is not built,
the row says so and the weakness is listed under known issues in the README.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 32 27

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - A write-back of flow A in way 0 is in flight when a new flow C with home way 0 sends
       ``FOP_LOOKUP_INSERT``. Reading beside the write-back, C would read no way and have no
       directory, and a directory taken from the write data could let C overwrite flow B.
     - high
     - None needed in the design, which never lets a lookup-insert read beside a write-back: it
       parks behind it. The documents now say so. Such an insert is answered a write round trip
       later, which is listed.
     - ``make unit U=ftab`` runs ``two_lane`` (a lookup-insert taken with a write-back of its
       bucket)
   * - D2
     - In a marked bucket a delete reads a way with an error and would write that way's top word
       from another way's stale directory, clearing a live flow's ``valid``.
     - high
     - Already so in the design, and now in the documents: an operation that cannot read a way of
       a marked bucket writes only its own way and marks every way's directory stale.
     - ``make unit U=ftab`` run ``dir`` (deletes and a replace in a marked bucket that cannot read
       a way)
   * - D3
     - Stale-directory marks stay in the bad-location table until the next insert, replace or
       delete of their bucket, so long-lived buckets can fill its 16 entries, after which a mark
       sends the bucket to the filter and its flows are lost.
     - high
     - Not built: mly_ftab would repair a directory itself, holding the entry until the rewrite
       succeeds.
     - listed under known issues; no test
   * - D4
     - A port reuse raises ``gen`` in the engine and only a write-back carries it to the table, but
       write-backs did not write the top word, so the reused flow reloads with the ended flow's
       ID.
     - high
     - ``gen`` sits alone in byte 123, which write-backs write, and top words of other ways leave
       it alone. A directory entry's generation is used only while its way is free.
     - ``make unit U=top`` run ``reuse_reload`` (a reused flow's write-back carries the new
       generation, and the flow reloads with it)
   * - D5
     - An insert's record write fails, so the place keeps the free way's old generation. The flow
       ends and its delete writes that old generation back, and the next insert there gets the
       failed flow's ID again. This predates the directory.
     - high
     - Not built: keep the generation of the failed write with the bad place.
     - listed under known issues; no test
   * - D6
     - The packet and byte counts of a record, narrowed to 22 and 29 bits for the directory, wrap
       long before the flow-end event's 32 and 36 bits.
     - high
     - The counts are 32 and 34 bits, as before the directory. The room comes from
       ``rsum.hole_end``, of which a record keeps bits 15 to 0 per direction, because the lowest
       hole ends less than 64 slices above ``rcv_nxt``.
     - ``make unit U=top`` run ``wide_counts`` (a flow's counts pass 2^22 segments and 2^29 bytes
       and its flow-end event reports them); ``make unit U=tcpt`` run ``quotawrap`` (the engine's
       ``hole_end`` rebuilt across a multiple of 65,536)
   * - D7
     - An insert in a marked bucket reads the whole bucket first even when its home way, read and
       free, settles the placement.
     - medium
     - Not built: answer after the first round trip and read the rest for the top words only.
     - listed under known issues
   * - D8
     - Inserts and deletes now write 6 or 7 and 6 beats. Beside target 1's write-backs (1.66 of the
       2 write beats a cycle) about 0.027 new flows a cycle are left, against 0.11 before.
     - medium
     - Not built. The figure, worked from the beat counts, is listed; no run measures it.
     - listed under known issues
   * - D9
     - The measured table, the ``latency`` and ``order`` tests and the Ordering example described
       the second read that the directory removed.
     - low
     - Tests and documents follow the directory.
     - ``make unit U=ftab`` runs ``latency``, ``order`` and ``dir``
   * - D10
     - The beat counts of inserts with bad places and of a delete of a bad place were wrong or
       unclear.
     - low
     - Documents corrected.
     - none needed
   * - D11
     - An entry kept only the four bad bits, so a bucket with only stale marks could be trusted.
     - low
     - Already so in the design, now in the documents: the entry keeps a marked bit from I1.
     - ``make unit U=ftab`` run ``dir`` (a bucket with only stale marks is read whole, then
       trusted again)
   * - D12
     - Wording: the top word is not written by the table alone, and inserts were named among
       operations that cannot learn their bucket.
     - low
     - Documents corrected.
     - none needed
