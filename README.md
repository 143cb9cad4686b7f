# Malayaite-SFE

Malayaite-SFE is a stateful TCP/IP flow-processing and stream-reassembly block for both directions of a
100GbE tap. It parses every frame at line rate, tracks TCP and UDP flows in a flow table held in HBM,
and hands each flow's bytes to 16 host queues as ordered data records, on one 360 MHz clock. It is
written in SystemVerilog for an ASIC and verified with Verilator.

```
 rx0 -> mly_parse --+--> mly_pstore (packet store, 64 KiB) <-------------------------+
                    |                                                               |
 rx1 -> mly_parse --+--> mly_key --> mly_embr --> mly_ctxm <--> mly_tcpt x4 ----------+--> mly_out --> out
                          ^            (half-     |   ^   (context   (engines)   ^    |   (16 queues,
                          |            open)      |   |   manager)       |       |    |    credits)
 cmd/evt <--> mly_host ---+                     mly_ftab               mly_reasm  |    |
                 ^                             tab0   tab1          (out-of-order)|    |
                 |                         (flow table in HBM)                    |    |
              mly_age (age walk, flush) ------> mly_ftab             mly_sbuf <---+----+
                                                                 (segment memory, seg port)
 APB <--> mly_csr (registers and counters of every unit)
```

The specification of everything seen at the ports and registers is `doc/interface.rst`. The
boundaries between units are in `doc/boundaries.rst`, each unit has its own document in `doc/`, and
the review of the plan with the test behind each finding is `doc/design_review.rst`. Software sees
the registers through `include/mly_regs.h`.

## Features

| feature | state |
|---|---|
| Ethernet with up to two VLAN tags, IPv4 with options, IPv6 with extension headers, TCP options, UDP, all checks at line rate; IPv6 flows keyed on a routing header's final destination (mly_parse) | built, unit tested |
| Canonical flow key, two keyed hashes, merge of both directions and commands (mly_key) | built, unit tested |
| 65,536-entry half-open table with SYN-flood eviction rules and shrinking timeout, its RAM fed through registered copies of its inputs (mly_embr) | built, unit tested |
| Packet store of 1,024 linked 64-byte cells with two readers (mly_pstore) | built, unit tested |
| Flow table with hint array, four ways on two ports, serialized buckets (a request for a busy bucket parks behind it without holding others), bad places per bucket with a full-table filter, and two lanes that take a request and a write-back in the same cycle with 256 tracking entries each (mly_ftab) | built, unit tested |
| Context manager with in-flight table, transaction memory, context cache, retry of signature collisions, write-backs on their own channel with 192 credits, a two-stage releaser at one job per cycle, the drain handshake with mly_reasm and the `IFT_USED` count (mly_ctxm) | built, unit tested |
| Four TCP/UDP engines in four pipeline stages, with in-order path, window checks, actions, commands, eviction items, anomaly events, queue-overflow reports, free-only descriptors for skipped segment records, released records paced by their queue and the out-of-order count taken from mly_reasm's summaries (mly_tcpt) | built, unit tested |
| Out-of-order reassembly (mly_reasm) | built in part: buffered bytes in segment-memory data blocks through mly_sbuf; the ranges and index of a flow are loaded from its reassembly record and index blocks on the first item of a live period and written back when the flow drains, so no flow stays live because of its holes; up to eight ranges per direction; both overlap policies with a byte compare, conflict events and flags; eviction. The working buffers of live flows are flip-flops and compares and loads still hold their engine's channel (see known issues); unit tested, at the top level |
| Segment buffer with write ordering, free-block stack, quotas, eviction commands and failed-write marks (mly_sbuf) | built, unit tested, at the top level (data, record and index blocks of mly_reasm, block return by mly_out, eviction) |
| Age walk of the flow table and the context cache, idle and closed timeouts, hole-timeout commands, flush paced under traffic with its completion after its flow ends (mly_age) | built, unit tested, at the top level |
| Output with 16 queues, credits, fill marks, cell limits, queue-overflow events, segment-block records with block return, free-only descriptors, read errors sent as gaps, pacing flags for released records and the configuration through a register (mly_out) | built, unit tested |
| Registers with atomic 64-bit counters (mly_csr) | built, unit tested |
| Host command and event streams, command merge with the age walk and eviction commands, flow ends counted by reason (mly_host) | built, unit tested |

## Building and testing

The checks run in CI by `.ci/run`, which installs what it needs and then calls:

```
make -k -j$(nproc) JOBS=$(nproc) lint elab test
make mutants JOBS=$(nproc)
make formal JOBS=$(nproc)
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build; waivers with reasons in `rtl/mly.vlt` |
| `make elab` | Yosys reads the design and fails on latches, combinational loops, undriven or multiply driven nets |
| `make test` | every unit testbench in `dv/unit/` and the top-level testbench in `dv/top/`, on fixed seeds, built and run in parallel within `JOBS` |
| `make unit U=<unit>` | one testbench (`RUNS=<file>` takes another list of runs) |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, each applied to a copy of the RTL |
| `make formal` | the SymbiYosys proofs of `dv/formal/` at small sizes; an undecided or timed-out proof fails |
| `make coverage` | line and branch coverage of the RTL over every unit and top-level run, per unit against 90 %, exclusions with reasons in `dv/coverage/exclusions` (outside CI, about two hours on eight cores) |
| `make targets` | the full-size target runs of `dv/top/runs_targets` (outside CI) |
| `make model` | the Murphi models of the context protocol (outside CI) |
| `make synth [UNIT=<module>]` | the OpenROAD flow's synthesis of `mly_top` or one unit at full size, then slow-corner timing of the netlist (outside CI) |
| `make pnr UNIT=<module>` | layout of one unit (outside CI) |

## Measured results

Every figure below was printed by the named make target in this landing, unless the row says
otherwise.

| figure | requirement | measured | make target (run) |
|---|---|---|---|
| Target 1, scaled: 1,024 flows, 20,000 frames of 64 bytes over both inputs, in order, 400 ns memory | 0.827 frames per cycle, input held off at most 16 beats | 0.827 frames per cycle, input never held off; the cache holds these flows, so this is not target 1 | `make unit U=top` (`+test=throughput`) |
| Target 1 as stated (1,000,000 flows, 2 % displaced) | 0.827 frames per cycle, input held off at most 16 beats | not met: on this landing's merged design the scaled runs `target1` and `target1 +walk=64` (16,384 flows in a table of 2^14 buckets) stop on the assertion `a_wake_wait` of mly_ftab (see known issues). On the context manager's branch before the merge they ran to their end at 0.539 frames per cycle with rx0 held off up to 53 beats and 162 lookups in flight on average (199 at most), and with the walk 0.528 frames per cycle and 43 beats (the previous landing: 0.036 and 594 beats) | `make unit U=top` (`+test=target1`, `+test=target1 +walk=64`) |
| Target 2: last beat in to first beat out, in-order segment, cache hit | 64 cycles | 48 cycles | `make unit U=top` (`+test=latency`) |
| Target 2: cache hit whose reverse direction has a hole | 64 cycles | 48 cycles | `make unit U=top` (`+test=hole_latency`) |
| Target 2: miss on an established flow, 144-cycle memory | hit + 144 + 24 = 211 cycles | 205 cycles | `make unit U=top` (`+test=latency`) |
| Target 2: first segment of a new flow (insert), 144-cycle memory | 211 cycles | 200 cycles | `make unit U=top` (`+test=latency`) |
| Target 3: SYN flood at 148.8 Mpps on one input with 2,000 legitimate connections, SYN-ACK 10 us after its SYN | 99 % delivered byte-exact | 1,999 of 2,000; the miss is connection 1626 (172.16.6.90:63008 to 198.51.100.3:80), of which no byte of either side is delivered, and the run's records agree with the reference model, which loses it too | `make unit U=top` (`+test=syn_flood`) |
| Target 3 with SYN-ACK delays drawn from 10 us to 1 ms | 99 % delivered byte-exact | 2,000 of 2,000, input never held off | `make unit U=top` (`+test=syn_flood +pickup +answer=3600 +answer_max=360000`) |
| Input hold-off during target 3 | at most 16 beats | 0 beats on rx0 | `make unit U=top` (`+test=syn_flood`) |
| Target 4 | 99 % of legitimate flows byte-exact | not met: 0 of 40 in the scaled run, every legitimate flow missed (see known issues) | `make unit U=top` (`+test=target4`) |
| Flow-table lookups at full size: 1,000,000 flows in 4 Mi buckets, 0.83 offered per cycle, 144-cycle memory | 0.827 per cycle, 119 in flight | 0.829 per cycle, 131.7 in flight on average (161 at most), 2.151 beats per lookup | `make unit U=ftab` (`+test=full_size`) |
| Flow-table insert overhead over the memory latency, free home way | 24 cycles for the whole miss path | 10 cycles (hit 7; an insert that needs the second read: 18 over two reads) | `make unit U=ftab` (`+test=latency`) |
| Output records of one beat, back to back | 0.827 per cycle | 1.000 per cycle | `make unit U=out` (run 1) |
| Engine latency, dispatch to output descriptor | | 4 cycles | `make unit U=tcpt` |
| Unit and top-level test runs | all pass | 15 of the 76 top-level runs fail and are listed below; every other run passes | `make test` |
| Murphi message model and cycle model of the context protocol | no error | no error in either model (message model 162 s, cycle model 87 s), run on the context manager's branch; the models were not changed | `make model` |

### Synthesis

A synthesis of the whole block (`make synth`) was not run in this landing, because the one started
in the previous landing was stopped after 56 minutes at 11.6 GB of memory, still in Yosys's check
after flattening. Units are synthesized one at a time at full size with `syn/config.mk` and
`syn/constraint.sdc` (one 360 MHz clock, 50 ps uncertainty, separate maximum and minimum delays of
1,111 ps and 20 ps on every port), and the netlist is timed at the slow corner before placement.
Port-to-port paths of a unit run get only 506 ps, so the register-to-register column is the one that
holds inside the block. Rows of this landing were run on the unit's own branch just before the
merge, with the unit's RTL as merged, except that mly_out's row predates the free-only descriptor
hunk of the engines.

| unit | cells | area (um2) | worst slack (ps) | register to register (ps) | landing | make target |
|---|---|---|---|---|---|---|
| mly_parse (one instance) | 102,134 | 16,649 | +184 | +554 | previous | `make synth UNIT=mly_parse` |
| mly_key | 58,312 | 10,173 | +107 | +1,470 | this | `make synth UNIT=mly_key` |
| mly_out | 159,502 | 35,222 | -11 | +37 | this | `make synth UNIT=mly_out` |
| mly_tcpt (one engine, before the victim-end key hash) | 148,117 | 30,383 | +107 | +660 | previous | `make synth UNIT=mly_tcpt` |
| mly_sbuf | 139,696 | 36,124 | +163 | +1,288 | previous | `make synth UNIT=mly_sbuf` |
| mly_ctxm_ift | 163,046 | 22,112 | -209 | +1,932 | two before | `make synth UNIT=mly_ctxm_ift` |
| mly_csr | 41,473 | 5,719 | +344 | +1,998 | previous | `make synth UNIT=mly_csr` |
| mly_pstore | 11,073 | 28,233 | +953 | +1,744 | this | `make synth UNIT=mly_pstore` |
| mly_embr | 137,522 | 450,560 | +492 | +1,058 | this | `make synth UNIT=mly_embr` |
| mly_host | 14,400 | 3,240 | +113 | +1,667 | previous | `make synth UNIT=mly_host` |

The half-open table's RAM and the packet store's data RAM now take address, data and enables from
registered copies that drive at most 16 tiles each (`READ_LATENCY` 3 of the RAM wrapper), which took
mly_embr from -46,697 ps, one gate driving 1,536 tiles, to +492 ps, and mly_pstore from -8 ps to
+1,744 ps register to register. mly_key's worst path is now `i_cmd_valid` to `o_cmd_ready` (port to
port), and mly_out misses by 11 ps on a port path from `cfg.queue_count` to the full flags. The
engine met 360 MHz in every stage in the previous landing; it has not been synthesized since it got a
key hash for victim ends. mly_ftab's synthesis, started on the previous landing's RTL at the
beginning of this landing's work, was still in ABC after more than two and a half hours. mly_ctxm's
per-entry state was packed so that Yosys no longer sees a memory with one write port per element
(its memory pass on mly_ctxm_ift alone went from over 900 s to 252 s), and its synthesis reached ABC
after about 8 minutes, but had not finished when this landing was cut. mly_reasm and mly_age have no figure.

Every array over 4,096 bits maps to the kit's macros through the RAM wrappers under
`MLY_ASAP7_MACROS`, checked against a reference memory by `make unit U=ram`.

## Known issues

Each line is a failing test, a missed target, a feature not built or a weakness found by a test or
a reading of the code, with its reason.

- **Reassembly state on chip.** mly_reasm allocates a reassembly record and an index block per
  buffering direction in segment memory, charges them to both quotas, enters the flow in the
  eviction list and frees them, but works on its on-chip copy of each buffered direction's ranges and
  slice index (20 buffers, at most 16 in use). The record and index blocks hold the state of their
  last write (allocation, or a direction starting or stopping to buffer), and entries of freed data
  blocks are not cleared, because nothing reads them back yet. So at most 16 directions buffer at a
  time (target 4 fails), and a direction with buffered data keeps one retire and its opening frame,
  so its flow does not drain while bytes are buffered. The contents of these writes are checked by no
  test.
- **Segments after a release.** A segment that arrives while a release of its direction is still
  leaving is taken by the out-of-order path, so `CNT_OOO_SEGMENTS` counts it although the
  specification counts it as in order (`top.26`, `top.28`, `top.46`, `top.50`, `top.51`, `top.52`,
  `top.63`, `top.73`). Fixing it needs a bit from mly_reasm to the engine that counts.
- **Overlap compare holds its flow.** A segment that overlaps buffered bytes waits one memory round
  trip for its compare (a hole filler under last-wins a second one for its writes) while its flow is
  locked, and with eight segments parked, data segments of buffering directions wait at acceptance.
  The test for overlapping bytes sits in front of the range decision of mly_reasm's stage 3, whose
  timing is not known because mly_reasm has no synthesis figure. The reference model does not model
  failed compare reads.
- **Out-of-order throughput.** Both directions of a flow are taken at least five cycles apart, a
  segment that needs blocks holds up its flow while they are allocated (one such segment at a time
  in the unit), and a direction waits while the records of its blocks are in a return queue or its
  record and index writes are pending. A long release makes one record per 256-byte slice and can
  overflow its queue (`top.49`: records skipped, input held off 421 beats).
- **Eviction overshoots.** In `top.67` 13 flows are evicted where 8 would bring `FREE_BLOCKS` back to
  `LOW_WATER`, because data blocks return only after mly_out has read them while eviction commands go
  on every 256 cycles. The run checks a lower bound only, because the specification sets only a lower
  bound on the spacing of eviction commands. No run evicts a flow while its output queue is full, so eviction
  against a full queue is not simulated.
- **Lone FIN above `rcv_nxt`.** A FIN without payload above `rcv_nxt` is kept only when a buffered
  range ends at its sequence number, because a FIN needs a range to stay with. Gaps of a buffer that
  mly_reasm abandons for its hold limit carry timestamp zero, because that abandon comes from no
  frame.
- **Skipped segment records.** An engine returns the block of a segment record it skips for a full
  queue with a free-only descriptor, at most two per queue while the queue stays full, because more
  would not fit the room mly_out keeps above the fill mark. Blocks of further skipped records stay
  allocated. No top-level run reaches the free-only path or the two-item port reuse; unit runs do.
- **Known failing top-level runs** (listed in `dv/known_failures`, so they do not fail `make test`):
  - `top.26`, `top.28`, `top.63` (reordered traces and `reorder`), `top.46` (`ooo_ranges`),
    `top.50` (`wrap_hole`), `top.51`, `top.52` (`conflict_span`, both policies), `top.73`
    (`quota_drop`): segments after a release, above. The record cuts, timestamps, conflict events
    and flags of these runs agree with the reference model.
  - `top.29` (throughput with displaced segments): holes are given up as gaps when no on-chip buffer
    is free, which the model does not do.
  - `top.49` (`long_release`): records skipped at a full queue, above.
  - `top.53` (`full_bucket_tcp`): a flow with buffered out-of-order data stays live in its engine,
    so it is never the replaced flow that the model picks, and a loading entry of the same bucket
    refuses the sixth insert because its way is not known yet.
  - `top.57`, `top.58` (`target1`, with and without the walk): the assertion `a_wake_wait` of
    mly_ftab fails, and target 1 is not met (next item).
  - `top.59` (`target4`): the attackers hold all 16 on-chip buffers, so legitimate flows are not
    delivered byte-exact in the scaled run.
  - `top.74` (`quota_drop +quota=3`): a segment that needs no new block is buffered although the
    flow is at its quota, and the later hole filler is then dropped, so 200 bytes never come; not
    traced to the end.
- **Target 1 not met.** mly_ctxm now has 256 write-back credits and sends an evicted line straight
  to the table queue, which took the scaled run from 0.036 to 0.539 frames per cycle on the context
  manager's branch. On the merged design both `target1` runs stop on the assertion `a_wake_wait` of
  mly_ftab, which allows a woken parked request at most eight free cycles of the second stage before
  it enters. Read from the code, not traced: with all 256 tracking entries in use, a new request in
  the first stage waits there for a free entry, and a woken request, which needs no new entry, waits
  behind it for up to a memory round trip. The change that lets a woken request pass a new request
  waiting for an entry is not built. What limits the rate beyond that is mly_ftab as well: its 256
  tracking entries (one per AXI ID) are shared by lookups and write-backs and are all in use at 0.76
  requests per cycle, and it takes one request per cycle while every miss costs a lookup and a
  write-back, about 1.1 requests per cycle in the scaled run and 1.65 at full size. The releaser of
  mly_ctxm takes one job every two cycles and would be the next limit.
- **Flow table.** A parked request holds a tracking entry, so with all 256 entries in use every new
  request waits in front of the issue stage whatever its bucket, for at most a memory round trip. A
  failed place that finds the bad-place table full takes its bucket and every bucket equal to it
  modulo 1,024 out of use until table initialization.
- **Context manager.** The full-bucket answer is decided two table reads after the packet, and a
  loading entry of the same bucket still refuses an insert, because its way is not known yet. The
  home way of a replace request (now sent, it was always 0) is checked by no unit test, because the
  unit testbench's table model ignores it. No test injects write errors near 256 write-backs in
  flight. The signature-collision retry is covered by the `ctxm_sig` unit build, not by the Murphi
  models.
- **Timing.** See the synthesis table. mly_out misses by 11 ps on its path from `cfg.queue_count`
  to the full flags, which a register on the configuration would fix. The half-open table's RAM and
  the packet store's data RAM take their inputs from registered copies of at most 16 tiles each; those
  copies still drive up to about 128 flip-flop inputs, and synthesis keeps them apart only through a
  keep attribute. mly_ctxm, mly_ftab, mly_reasm and mly_age have no synthesis figure, and mly_tcpt's
  figure predates the key hash each engine now has for victim ends.
- **Events.** The testbench compares memory-error events and queue-overflow events in the runs that
  make them (`+mem_events`, `+overflow_events`). Queue-overflow events are compared as a total of
  bytes per queue, not one by one, because the block decides when to send them. The walk's
  memory-error events are not modelled, because no run injects errors where the walk reads.
  `long_release` with `+overflow_events` fails like `top.49`.
- **Engines.** A victim or write-error end loses its final gaps when its own queue is full, because
  its record is not kept, and such an end with a final gap waits 12 cycles in the engine while its
  H2 is computed from the key. Such an end sends no end item to mly_reasm, which is harmless while a
  stored flow never points at a reassembly record. The first segment of a reused port is dropped
  (`CNT_OOO_DROP`) when it would go to mly_reasm beside the old flow's end item and the engine's
  segment queue has no room for both items. A record of the old flow returned after a port reuse and
  skipped for a full queue is lost without a gap record. The decide stage makes every segment compare
  three times side by side, which costs area. Byte counters of the flow record are 34 bits and wrap
  after 16 GiB per direction.
- **Aging.** A flow live in an engine is judged on its older table copy, because engines are not
  walked, so it may get an age command every pass that does nothing. A flush completion can come
  before the flow-end event of a flow that an earlier packet or command left ending at a full queue.
  After a table read error on a lookup during a flush, flush commands still on their way may be
  applied after the completion event; this case is not simulated. A walk interval below 8 cycles
  acts as 8.
- **Segment buffer.** With more than 16 blocks holding failed writes, every segment read fails (gaps,
  no wrong bytes) until all those blocks are free, because the table of failed writes has no overflow
  path, and a mark clears only when its block is freed. A read that meets an unanswered write of its
  lines holds the later reads of the same reader for up to one write round trip. A free waits for
  every accepted write. Copies and compares run one at a time through the packet-store reader.
  Eviction-list entries stay after their flow frees its blocks. A change of `PREFIX_LEN` or `H1_KEY`
  while blocks are held leaves prefix counters off until those blocks are freed, and prefixes that
  share one of the 1,024 counters share one quota. The sixteen-block pool check
  (`dv/unit/sbuf/fv_sbuf_pool.sby`) is bounded at 12 cycles and run by hand, in no make target. The
  sbuf unit testbench does not exercise the `chained` flag of allocations.
- **Reference model.** It models segment blocks and both quotas but not eviction under `LOW_WATER`
  nor segment-port errors, whose outcome depends on timing it does not see, so `seg_pressure` and
  `seg_errors` check each stream's coverage, byte values and free blocks. `CNT_SEG_ALLOC_FAIL` is
  incremented by no top-level run, because running out of 1,048,575 blocks takes far longer than a
  simulation. The model decides points the interface specification does not state in so many words:
  a ninth range counts in `CNT_OOO_DROP` as well as `CNT_RANGE_DROP`, a segment of the other
  direction counts in `CNT_OOO_SEGMENTS` when its acknowledgment passes a hole, an acknowledgment
  abandons only the holes open when it arrives, and a flow started by a reused handshake sends an
  anomaly event for bit 7.
- **Parser and key.** Home Address options are not read. `o_cmd_ready` of mly_key follows
  `i_kdesc_ready` in the same cycle. The key testbench reads an internal signal (the input-queue pop)
  to check merge order and command fairness.
- **Merge order.** The merge orders the two inputs by 16-bit cycle stamps, which is exact only while
  neither descriptor has waited 32,768 cycles.
- **Hash.** H1 and H2 are keyed ARX mixes with fewer rounds than a published PRF; after reset the
  keys are fixed constants until software writes them.
- **Half-open table.** It spends 16,384 cycles clearing its sets after reset, during which it holds
  its input.
- **Elab.** `make elab` checks each module on its own and the logic between registers and RAM
  macros across the hierarchy for loops. It sees the RAM macros as black boxes, as synthesis does, so
  the simulation models inside the RAM wrappers are not checked by Yosys. One engine is checked and
  stands for all four, which is exact while `ENGINE` only names an engine in simulation messages. A
  variable that is never assigned is read as its constant initial value and is not reported as
  undriven. Yosys's `check` is slow on the wide multiplexers of the engine (about 4 minutes for one
  module).
- **Top-level testbench build.** Each test of the top-level testbench runs in its own process, so
  gcc compiles the tests as separate functions (the largest generated file is 3.9 MB, it was 33 MB);
  files that hold only testbench processes are compiled at -O0. The tcpt unit testbench still builds
  as one 18.8 MB coroutine.
- **Mutant table.** Rows were drawn by unit as each unit's tests first passed, each draw rounding its
  control share up, so the table has 36 rows (23 control, 13 datapath) rather than 30 split half and
  half. Row M017 (the byte limit of the bypass action) mutates the compare against the room computed
  a stage early, and names run `actions`. Row M032 (the hold-limit abandon of mly_reasm) names run
  `hold`, because the first random run never reaches the hold limit. Rows M001 and M008 are waived in
  `dv/mutants/waivers.tsv` as equivalent, argued from the code and not proved with eqy. mly_reasm's
  overlap compare, record and index blocks have no row yet. Formal proofs and coverage are not in CI
  yet, because mly_reasm does not yet run at the top level as specified.
- **CI time.** `.ci/run` now runs lint, elab and test as one make with one pool of job slots, builds
  each testbench with `JOBS` compile jobs and uses ccache when installed. The top-level testbench
  built in about 3 minutes with six jobs and a warm cache, and its 76 runs took about 10 minutes with
  six in parallel, now that simulation no longer copies the segment pool's million-entry assertion
  array at every evaluation. A full `.ci/run` on this landing's sources, in a fresh clone with an
  empty HOME and a cold compiler cache, took 32 minutes on this 8-core machine with one synthesis
  run beside it: 27 minutes for lint, elab and test (266 passed, 15 failed, the 15 known failures),
  whose tail is the 17-minute `syn_flood` run with drawn delays, and 5 minutes for `make mutants`
  (36 rows: 34 killed, 2 waived). This is over the ten-minute aim, and a 2-core machine takes
  longer.
