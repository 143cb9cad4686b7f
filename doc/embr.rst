Half-open table (mly_embr)
==========================

mly_embr keeps the connections whose handshake is under way, in 65,536 entries on chip. It sees
every descriptor after mly_key. A SYN creates or refreshes an entry, a SYN-ACK advances it, and the
ACK that completes the handshake removes it and marks the descriptor as a completed handshake, so
mly_ctxm may insert the flow into the flow table. Every other TCP descriptor is annotated with the
entry of its flow, if there is one. SYN and SYN-ACK segments leave with ``no_lookup`` set and never
reach the flow table.

The table is 4-way set associative on H2. The set index is ``h2[15:2]`` (16,384 sets), and the
signature of a flow is ``{h1, h2}``, 64 bits. One set is one word of a ``mly_ram_1r1w`` of
16,384 words by 768 bits. Every TCP descriptor reads its set, updates it and writes it back, one per
cycle, and sets that are still being written are forwarded, so the unit never stalls on a hazard.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - clock and synchronous active-low reset
   * - ``i_cfg``
     - in
     - ``ho_timeout``, ``ho_synack_floor``, ``ho_steps`` and ``time_shift`` are used
   * - ``i_kdesc_valid``, ``o_kdesc_ready``, ``i_kdesc``
     - in
     - keyed descriptors from mly_key
   * - ``o_kdesc_valid``, ``i_kdesc_ready``, ``o_kdesc``
     - out
     - annotated descriptors toward mly_ctxm
   * - ``o_occupancy[16:0]``
     - out
     - entries in use
   * - ``o_cnt_inc``
     - out
     - ``CNT_HO_EVICT_SYN``, ``CNT_HO_EVICT_SYNACK``, ``CNT_HO_EXPIRED``, ``CNT_HO_PROMOTED``

Entries
-------

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``valid``
     - 1
     - entry in use
   * - ``sig``
     - 64
     - ``{h1, h2}`` of the flow
   * - ``synack``
     - 1
     - 0 after the SYN, 1 after the SYN-ACK
   * - ``init_dir``
     - 1
     - ``dir`` of the SYN sender
   * - ``isn_init``, ``isn_resp``
     - 32 each
     - sequence numbers of the SYN and the SYN-ACK
   * - ``ws_init``, ``ws_resp``
     - 4 each
     - window scale of each side, 0 when not offered
   * - ``ws_ok``, ``sack_ok``, ``ts_ok``
     - 1 each
     - window scaling, SACK-permitted and timestamps offered (by the initiator after the SYN, by both
       sides after the SYN-ACK)
   * - ``mss``
     - 16
     - the initiator's MSS after the SYN, the smaller announced MSS after the SYN-ACK, 0 when none
   * - ``stamp``
     - 32
     - record time of the last create, refresh or advance

A set holds four entries (190 bits each) and a 2-bit rank per way. The ranks are a permutation of 0
to 3, and rank 0 is the entry written last. Each create, refresh or advance makes its entry rank 0
and moves the entries that were newer than it down by one, so "oldest" below means the entry
written longest ago. We keep ranks rather than compare stamps because a 32-bit compare does not fit
into the update cycle next to the forwarding.

Record time is ``pkt.ts >> cfg.time_shift``, truncated to 32 bits. The time of an update is that of
its descriptor.

Operation
---------

Only descriptors with ``kind = KIND_PKT`` and protocol TCP use the table. Before a TCP descriptor
looks for its flow, every expired entry of its set is freed and counted (``CNT_HO_EXPIRED``). A
flow's entry is the live entry of its set whose ``sig`` equals ``{h1, h2}``. What happens next
depends on the segment:

.. list-table::
   :header-rows: 1

   * - segment
     - condition
     - table
     - annotation ``ho``
   * - SYN (SYN set, ACK clear)
     - entry with the same ``init_dir`` and ``isn_init``
     - stamp refreshed, the rest kept (a retransmitted SYN)
     - entry, ``HO_SYN`` or ``HO_SYNACK``
   * - SYN
     - entry with another ISN or direction
     - replaced by a new SYN-only entry
     - new entry, ``HO_SYN``
   * - SYN
     - no entry
     - new SYN-only entry (see eviction)
     - new entry, ``HO_SYN``
   * - SYN-ACK
     - entry, ``dir != init_dir`` and ``ack == isn_init + 1``
     - advanced: ``synack`` set, ``isn_resp`` and options recorded, stamp refreshed
     - entry, ``HO_SYNACK``
   * - SYN-ACK
     - otherwise
     - unchanged
     - entry if any, else ``HO_NONE``
   * - no SYN
     - entry with ``synack``, ``dir == init_dir``, ACK set, RST clear, ``ack == isn_resp + 1``
     - entry freed, ``CNT_HO_PROMOTED``
     - entry, ``HO_DONE``
   * - no SYN
     - otherwise
     - unchanged
     - entry if any, else ``HO_NONE``

The annotation copies ``init_dir``, both ISNs, both window scales, ``ws_ok``, ``sack_ok`` and ``mss``
from the entry as it stands after the update (for ``HO_DONE``, before it is freed). A retransmitted
SYN-ACK advances the entry again, which refreshes its stamp.

On the way out a TCP descriptor gets ``no_lookup = 1`` when SYN is set, and ``may_insert = 1`` when
SYN is clear and either ``ho.state == HO_DONE`` or ``pkt.mode.pickup_en`` is set and RST is clear.
The pickup mode is the one the frame entered the block under, which mly_parse put into the
descriptor. A UDP packet gets ``may_insert = 1`` and ``ho`` zero.
Commands and exception descriptors pass unchanged.

Eviction
--------

A new entry takes a free way of its set, an expired entry counting as free. When all four ways hold
live entries, the oldest SYN-only entry is evicted (``CNT_HO_EVICT_SYN``). Only when all four have
seen their SYN-ACK is the oldest of them evicted (``CNT_HO_EVICT_SYNACK``). A SYN flood into a
set therefore pushes out only SYN-only entries as long as at most three entries of the set have seen
their SYN-ACK.

A legitimate SYN-only entry is still exposed until its SYN-ACK arrives. At 148.8 Mpps of flood SYNs
a set receives about one new SYN every 110 us, so four of them, which push out the newest entry,
come within 100 us for roughly 1.5 % of connections and within 1 ms for most. Such a connection
is saved by mid-stream pickup, which is on after reset: its SYN-ACK finds no entry and changes
nothing, and its completing ACK misses the table, carries ``may_insert`` and inserts the flow with
both directions starting at the ACK's sequence and acknowledgment numbers. Its bytes are then
delivered from the first byte, with ``flags.pickup`` set and the window checks of a picked-up flow.
With pickup off the connection is untracked and lost.

Timeout
-------

An entry is expired when ``now - stamp > T`` in 32-bit arithmetic, where ``now`` is the record time
of the descriptor that looks at it and ``T`` is:

* ``ho_timeout >> shift`` for a SYN-only entry, where ``shift`` is that of the highest-numbered step
  in ``ho_steps`` whose ``threshold`` is at most the occupancy, or 0 when there is none.
* The larger of that value and ``ho_synack_floor`` for an entry that has seen its SYN-ACK.

Software should program the steps with rising thresholds and give unused steps the threshold and
shift of the step below. For example, with ``ho_timeout`` 4,000, steps (10, 1), (20, 2), (30, 3),
(30, 3) and an occupancy of 23, a SYN-only entry expires after 1,000 and a SYN-ACK-seen entry with a
floor of 1,500 after 1,500.

The step is chosen from the occupancy count as it stood six cycles before the descriptor reached
the update stage, so it does not yet include the changes of the five updates just ahead of it. The
time comparison is done as a serial number (``stamp`` older than ``now - T``), which is exact as long
as ``T`` is below 2^31 and no entry stays unvisited for more than 2^31 time units. The sweep visits
every set far more often than that.

Sweep and occupancy
-------------------

A sweep step reads one set, frees its expired entries with the record time of the last descriptor,
and writes the set back through the same pipeline. It takes every cycle in which no TCP descriptor
enters, including cycles that carry a command, a UDP or an exception descriptor, and it walks the
sets in order. So that the sweep also moves under a full input, ``o_kdesc_ready`` is held low for one
cycle when 63 cycles have passed without a sweep step. ``o_occupancy`` is updated from the
difference between the valid entries of a set before and after each update, so it always equals the
number of valid entries in the RAM. Expired entries stay in it until the sweep or a descriptor frees
them.

Up to four entries of one set can expire at once, and ``o_cnt_inc`` has one bit per class, so
expiries go into a pending count and ``CNT_HO_EXPIRED`` is raised once per cycle while it is
nonzero. The count never exceeds 65,540.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - input
     - admission, record time, set index, ``ack - 1``
   * - 1
     - RAM read of the set issued
   * - wait 1, wait 2
     - the read passes the RAM's registers, ``now - T`` for both entry classes at the end of wait 2
   * - 2
     - RAM data, or a set written two to five cycles earlier from the write registers, signature
       compare and expiry per way
   * - 3
     - a set written in the previous cycle replaces the stage-2 view, then the update of the set and
       the annotation
   * - write
     - RAM write of the updated set, output register into a 10-entry output queue

The RAM is a ``mly_ram_1r1w`` with ``READ_LATENCY`` 3. It is built from 1,536 register-file tiles,
and one gate cannot drive an address or enable pin on all of them. So the wrapper registers its
inputs in copies, each of which drives at most 16 tiles, and gathers the read data into a register.
A read returns its data in the third cycle after it is issued, and it sees every write issued in an
earlier cycle but not one issued in the same cycle. Five descriptors can therefore be ahead of a
read without their writes being visible. The write register of the update stage (``W1``) and three
delayed copies (``W2`` to ``W4``) cover them: a descriptor one behind its predecessor on the same set
takes ``W1`` in stage 3, and two, three, four or five behind takes ``W1``, ``W2``, ``W3`` or ``W4``
in stage 2. The youngest match wins. The critical path is in stage 3, where the
expiry of a forwarded way needs a 32-bit subtraction ahead of the update logic. A logic-only mapping
of the unit (Yosys and ABC on the ASAP7 RVT slow-corner cells, no wires, 16 sets) gave 1.94 ns for
its longest path, from ``W1`` through the update to the annotated descriptor. The occupancy and the
counters are updated one cycle after the write registers to keep their adders off that path.

``o_kdesc_ready`` is high when the output queue and the descriptors in the stages together leave room
in the queue, so the output can stop at any time without loss and the ready does not depend on
``i_kdesc_ready`` in the same cycle.

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - latency
     - 7 cycles from the input transfer to ``o_kdesc_valid``, with the output ready
   * - throughput
     - one descriptor per cycle, less one cycle in 64 when no sweep step found a free cycle
   * - initialization
     - 16,384 cycles after reset, during which ``o_kdesc_ready`` is low

The parameter ``SET_W`` (14) sets the number of sets. Smaller values are meant only for a
reduced-size layout.

Reset
-----

Reset empties the pipeline and the output queue and clears the occupancy and the pending expiries.
After reset the unit writes every set empty, one per cycle, before it accepts the first descriptor.
A descriptor offered meanwhile is held and taken in the first cycle after the initialization. The
datapath stays disabled after reset for much longer than that while software initializes the flow
table, so the delay is not seen in operation.

Verification
------------

The testbench (``dv/unit/embr``) drives descriptors with chosen hashes, so it can aim at any set,
and predicts every output with a reference model of the table written from this document: an
associative array of sets, each a list of entries ordered from newest to oldest. Every output
descriptor is compared in full. At the end of each run the input stays idle for two sweep passes,
the model frees its own expired entries, and the occupancy and the totals of all four counters are
compared. The random stimulus keeps the effective timeout constant and time rising, so that the
order in which the sweep reaches the sets cannot change the outcome.

.. list-table::
   :header-rows: 1

   * - run
     - content
   * - ``+test=random +seed=1``, ``+seed=2``, ``+seed=3``
     - handshakes, retransmissions, wrong ACKs, RST, flood SYNs, UDP, exceptions and commands on four
       sets, so the same set meets itself back to back, with back-pressure (seed 2) and at full rate
       (seed 3)
   * - ``+test=random +seed=4 +resets=3000``
     - reset in mid-traffic, and a descriptor held over each reset and initialization
   * - ``+test=random +seed=12 +modeflip``
     - ``cfg.pickup_en`` inverted after every descriptor was made, so ``may_insert`` must follow
       each descriptor's own ``pkt.mode.pickup_en``
   * - ``+test=flood +seed=5``, ``+seed=6``
     - SYN flood into four sets with legitimate handshakes in between, with pickup on. Every
       handshake that reached SYN-ACK must complete, and every later segment of an evicted one must
       leave with ``HO_NONE`` and ``may_insert`` set
   * - ``+test=steps +seed=7``
     - four occupancy levels, a SYN-only entry one unit past and one unit short of the step's timeout
   * - ``+test=floor +seed=8``
     - a SYN-ACK-seen entry survives past the shrunken timeout, a SYN-only one does not, and one past
       the floor expires
   * - ``+test=retransmit +seed=9``
     - retransmitted SYN, SYN with a new ISN, SYN-ACK with a wrong ACK, retransmitted SYN-ACK
   * - ``+test=sweep +seed=10``
     - 300 entries in random sets expire and are reclaimed by the sweep alone
