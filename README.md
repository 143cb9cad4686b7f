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
| Flow table with hint array, four ways on two ports, serialized buckets (a request for a busy bucket parks behind it without holding others), bad places per bucket with a full-table filter, two lanes that take a request and a write-back in the same cycle with 256 tracking entries each, the entries' wide fields in register files, insert records stamped with the inserting packet's time, a bucket directory in the top word of every record so that an insert chooses its way and generation in the lookup's round trip, a lookup beside a write-back of its bucket served in one round trip, and the hint array behind registered copies per bank of 16 tiles (mly_ftab) | built, unit tested, at the top level |
| Context manager with in-flight table, transaction memory, context cache, retry of signature collisions, write-backs on their own channel with 192 credits, a two-stage releaser at one job per cycle, the drain handshake with mly_reasm, table victims ended in the replacing entry's cell, the `IFT_USED` count, the cache's RAMs, valid bits and victim pointers behind registered copies, and one record RAM per cache way, so that a take and an evicting fill read in the same cycle (mly_ctxm) | built, unit tested, at the top level |
| Four TCP/UDP engines in four pipeline stages, with in-order path, window checks, actions, commands, eviction items, anomaly events, queue-overflow reports, free-only descriptors for skipped segment records, released records paced by their queue and the out-of-order count taken from mly_reasm's summaries (mly_tcpt) | built, unit tested |
| Out-of-order reassembly (mly_reasm): 256 slots, one per in-flight entry, in RAMs; items of a flow that waits for a record load, a compare, an allocation or a copy parked in per-slot lists, so other flows of the engine pass; ranges and index loaded from the reassembly record on the first item of a live period and written back at the drain; up to eight ranges per direction; both overlap policies with a byte compare under a read-beat share (`CNT_CMP_SKIP`), conflict events and flags; an acknowledgment inside a hole gives up only the bytes below it; the out-of-order share counted in `OOO_HELD`; the first record of each release marked; eviction | built, unit tested, at the top level. The engines do not yet drop segments for the share, and waits still sit in their units (see known issues) |
| Segment buffer with write ordering (writes of one line back to back on one AXI ID, reads held behind them), free-block stack, quotas, eviction commands, failed-write marks and memory-error events of the segment port (mly_sbuf) | built, unit tested, at the top level (data, record and index blocks of mly_reasm, block return by mly_out, eviction) |
| Age walk of the flow table and the context cache, idle and closed timeouts, hole-timeout commands, flush paced under traffic with its completion after its flow ends (mly_age) | built, unit tested, at the top level |
| Output with 16 queues, credits, fill marks, cell limits, queue-overflow events, segment-block records with block return, free-only descriptors, read errors sent as gaps, pacing flags for released records and the configuration through a register (mly_out) | built, unit tested |
| Registers with atomic 64-bit counters (mly_csr) | built, unit tested |
| Host command and event streams, command merge with the age walk and eviction commands, flow ends counted by reason (mly_host) | built, unit tested |

## Building and testing

The checks run in CI by `.ci/run`, which installs what it needs and then calls:

```
make -k -j$(nproc) JOBS=$(nproc) lint elab test
make coverage-ci JOBS=$(nproc)
make mutants JOBS=$(nproc)
make formal JOBS=$(nproc)
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build; waivers with reasons in `rtl/mly.vlt` |
| `make elab` | Yosys reads the design and fails on latches, combinational loops, undriven or multiply driven nets |
| `make test` | every unit testbench in `dv/unit/`, the top-level testbench in `dv/top/` and its small build in `dv/top_small/`, on fixed seeds, built and run in parallel within `JOBS`. Every run starts from random initial state (flip-flops, RAMs and testbench variables), drawn from a seed equal to its run number, and so do the runs of the coverage and mutant targets |
| `make unit U=<unit>` | one testbench (`RUNS=<file>` takes another list of runs), failing when any of its runs fails, known failures included |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, each applied to a copy of the RTL |
| `make formal` | the SymbiYosys proofs of `dv/formal/` at small sizes; an undecided or timed-out proof fails |
| `make coverage` | line and branch coverage of the RTL over every unit and top-level run, per unit against 90 %, exclusions with reasons in `dv/coverage/exclusions` (outside CI, about two hours on eight cores) |
| `make coverage-ci` | the same check over every unit run and the top-level runs, less those of `COVERAGE_CI_SKIP` in the Makefile, which take a minute or more, the small build's runs and the known failures |
| `make long` | the whole top-level runs of `dv/top/runs_long`, which CI runs scaled (outside CI) |
| `make targets` | the full-size target runs of `dv/top/runs_targets` (outside CI) |
| `make model` | the Murphi models of the context protocol (outside CI) |
| `make synth [UNIT=<module>]` | the OpenROAD flow's synthesis of `mly_top` or one unit at full size, timed at both corners, failing on negative setup slack (outside CI) |
| `make pnr UNIT=<module>` | layout of one unit, with the routed design timed at both corners, failing on negative setup or hold slack, a router DRC violation or an unrouted net (outside CI) |
| `make gates UNIT=<module>` | the unit's netlist in Icarus from X through reset, failing on an unknown control output, then one top-level test (`GATE_TEST`, default `+test=commands`) with the netlist in place of the unit's RTL (outside CI) |

One top-level run takes too long for CI. It keeps its place in `dv/top/runs` with scaled
arguments, so no run number moves, and runs whole under `make long`.

| run | in `make test` | in `make long` |
|---|---|---|
| top.72 | `+test=syn_flood +pickup +answer=3600 +answer_max=360000 +conns=200` | the same with 2,000 connections |

The small build in `dv/top_small/` is the same testbench around a mly_top with a context cache of 64
sets (256 lines) and a pool of 16,383 segment blocks, set through the parameters `CTX_CACHE_SETS`
and `SEG_BLOCKS`. In it the flows of a run can outnumber the cache lines, and the pool can run dry.

Every top-level build binds a stream checker (`dv/common/mly_stream_check.sv`) into mly_top. Its
concurrent assertions check, for every flow and direction, that each data or gap record at the
output starts where the previous one ended, from offset 0, and that no record continues a direction
after its record with `flags.flow_end`. On mly_reasm's return channel they check that no record of a
flow and direction starts below the end of one returned before. A flow-start record, or a record at
offset 0 after the flow's end, starts a new stream, because flow IDs come back when places are
reused. We made sure the checker fails by planting two faults in a copy of the tree: an offset one
too high at mly_out's input fails the output check at the first such record (`ooo_ranges`), and
return-channel records moved one byte down in the checker's view fail the return-channel check.

### CI time

`make test` gives every testbench a make of its own, which builds the testbench and then starts its
runs, and all of these makes share the `JOBS` job slots. The long top-level runs (`SLOW_RUNS` in the
Makefile) therefore start as soon as the top-level testbench is built. With one make over every
run, as before, make started all 18 builds before the first run, so the longest runs started last.
Every build and run prints its wall time and its CPU time, so the CI time of another machine can be
worked out from one log.

The table gives the CPU time of each step of one `make -k -j4 JOBS=4 lint elab test` in a clean
build folder with an empty ccache. The 8-core machine was shared with three syntheses and other
simulations at the time (load 15 to 30, our jobs at nice 10), so the wall time of that run, 57
minutes, says little about CI.

| step | CPU minutes | longest job, CPU minutes |
|---|---|---|
| lint (Verilator and slang) | 0.4 | |
| elab | 17.3 | `check` of the flattened design, 6.9, which starts after the rest of the design (6.3) and the engine (4.2) are checked |
| 18 testbench builds | 22.1 | the top level, 9.1, of which 0.9 in Verilator |
| 319 runs | 37.3 | `top.72`, 4.4 |

The run total counts the reasm runs built with the design file at -O1 (223 CPU seconds, measured
apart, against 354 at -O0 in the table's run). A list schedule of these jobs on eight idle cores
gives about 13 minutes for lint, elab and test, and elab alone sets this figure. Its two parts run
side by side and the check across modules runs after them, a chain of 13 minutes on one core.
Without elab the test step would take about 8 minutes. On two cores we expect about 39 minutes for
lint, elab and test. `make coverage-ci`, `make mutants` and `make formal` were not run in this
measurement.

The small top-level build (`top_small`) came later and adds one testbench build of about 8 CPU
minutes and two runs of 1.7 and 2.9 CPU minutes (`top_small.1` and `top_small.2`, measured beside
other work). Both runs are in `SLOW_RUNS`, so they start as soon as their build is done.

This landing's `.ci/run`, in a fresh clone with an empty HOME on the 8-core machine beside the
synthesis and gate-level check of mly_host, passed in 34 minutes: lint, elab and test (every run from random initial state, 379
passed and the 8 known failures), then `make coverage-ci` (99.9 % of lines, 99.3 % of branches),
`make mutants` (47 rows, 45 killed, 2 waived) and `make formal` (19 proofs, the range decision's
longest task 172 s). Only documents changed after that run. The two-core time was not measured.

## Measured results

Every figure below was printed by the named make target in this landing, unless the row says
otherwise.

| figure | requirement | measured | make target (run) |
|---|---|---|---|
| Target 1, scaled: 1,024 flows, 20,000 frames of 64 bytes over both inputs, in order, 400 ns memory | 0.827 frames per cycle, input held off at most 16 beats | 0.827 frames per cycle, input never held off; the cache holds these flows, so this is not target 1 | `make unit U=top` (`+test=throughput`) |
| Target 1, scaled: 16,384 flows in a table of 2^14 buckets, 20,000 frames of 64 bytes over both inputs, 400 ns memory | 0.827 frames per cycle, input held off at most 16 beats | 0.8266 frames per cycle of 0.8267 offered, input never held off, 95.5 lookups in flight on average (120 at most); with the walk 0.8266, never held off, 100.5 (125 at most). Every record and event agrees with the reference model in both runs | `make unit U=top` (`+test=target1`, `+test=target1 +walk=64`) |
| Target 1 as stated: 1,000,000 flows in 4 Mi buckets, both inputs at 64-byte frames, 2 % of segments displaced (each chosen segment moved one to four places later in the input stream), 400 ns memory, 200,000 packets | 0.827 frames per cycle, input held off at most 16 beats | met: 0.8267 frames per cycle of 0.8267 offered, input never held off, 122.4 lookups in flight on average (141 at most), all 381,346 records agree with the reference model; with the walk at 64 cycles 0.8267, never held off, 130.9 (161 at most), all records agree. Each run took 16 minutes (10 CPU-minutes) beside other work | `make targets` (runs 1 and 2) |
| Line rate with a full context cache: 4,096 flows picked up in a table of 2^14 buckets, 12,000 frames of 60 bytes of uniformly drawn flows and directions over both inputs, in order, 144-cycle memory, walk interval 64 | 0.827 frames per cycle, input held off at most 16 beats | 0.8266 frames per cycle of 0.8267 offered, input never held off, 27.2 lookups in flight on average (41 at most); every record agrees with the reference model | `make unit U=top` (`+test=line_rate_full`) |
| Target 2: last beat in to first beat out, in-order segment, cache hit | 64 cycles | 52 cycles, as in the previous landing (the context manager's lookup still decides in stage 4 and dispatches from stage 7) | `make unit U=top` (`+test=latency`) |
| Target 2: cache hit whose reverse direction has a hole | 64 cycles | 52 cycles | `make unit U=top` (`+test=hole_latency`) |
| Target 2: cache hit of direction 1 while direction 0's reassembly record is written back | 64 cycles | not met: up to 218 cycles in the rounds that meet a write-back | `make unit U=top` (`+test=writeback_hit`) |
| Target 2: miss on an established flow, 144-cycle memory | hit + 144 + 24 = 211 cycles | 205 cycles | `make unit U=top` (`+test=latency`) |
| Target 2: first segment of a new flow (insert), 144-cycle memory | 211 cycles | 201 cycles (200 in the previous landing; a table request of the context manager now waits a cycle in a register in front of its queue) | `make unit U=top` (`+test=latency`) |
| Target 2: first segments of 24 new flows in a table of 1,024 buckets holding 316 flows, 144-cycle memory | 64 + 144 + 24 = 232 cycles | 204 cycles at most, the same in six runs each of the default and the small build (seeds 1 to 6, a runs file of six `+test=insert_latency` lines) | `make unit U=top` (`+test=insert_latency`), `make unit U=top_small` with that runs file |
| Target 3: SYN flood at 148.8 Mpps on one input with 2,000 legitimate connections, SYN-ACK 10 us after its SYN | 99 % delivered byte-exact | 2,000 of 2,000, and the run's records agree with the reference model. The previous landing delivered 1,999 (connection 1868 was lost by the block and the model alike); which change of this landing brought it back was not traced | `make unit U=top` (`+test=syn_flood`) |
| Target 3 with SYN-ACK delays drawn from 10 us to 1 ms | 99 % delivered byte-exact | 2,000 of 2,000, input never held off | `make long` (`+test=syn_flood +pickup +answer=3600 +answer_max=360000`) |
| Target 3 with drawn delays, scaled to 200 connections | 99 % delivered byte-exact | 200 of 200, input never held off | `make unit U=top` (`+test=syn_flood +pickup +answer=3600 +answer_max=360000 +conns=200`) |
| Input hold-off during target 3 | at most 16 beats | 0 beats on rx0 | `make unit U=top` (`+test=syn_flood`) |
| Target 4, scaled: 300 attacker directions, each holding a hole at its quota of 40 blocks (checked through `FREE_BLOCKS`), 40 legitimate flows reordered up to eight segments deep | 99 % of legitimate flows byte-exact | 40 of 40 (100 %), segment port 0.183 beats per cycle over the legitimate traffic; the attackers' frames are taken in 242,203 cycles with the input held off up to 482 beats | `make unit U=top` (`+test=target4`) |
| Target 4, scaled on the small build (256 cache lines, 16,383 blocks): 1,000 attackers, each holding a hole with 12 blocks at a quota of 40, and the 40 legitimate flows of the scaled run | 99 % of legitimate flows byte-exact | 40 of 40 (100 %), segment port 0.192 beats per cycle over the legitimate traffic; the attackers' frames are taken in 322,841 cycles with the input held off up to 1,091 beats | `make unit U=top_small` (run 1) |
| Target 4 as stated: 20,000 attacker flows at their quota of 40 blocks in a table of 2^20 buckets, 200 legitimate flows reordered up to eight segments deep | 99 % of legitimate flows byte-exact | not met: 27 of 200 (13.5 %). Every attacker reached its quota (800,000 blocks held). Of the 173 misses, 154 streams carry one to four gap records and 19 end one to three 900-byte segments short with no gap. 16,538,292 cycles in 79 CPU-minutes, run by hand with the arguments of run 3 on the RTL of two landings before, not run again in this landing, in a build without the bucket check, which was run on its own (at most three flows in a bucket) | `make targets` (run 3) |
| 1,000 flows each holding a hole, in bursts of 100 with 10 new flows each | in-flight entries back to the live level between bursts, every new flow delivered | `IFT_USED` back to 0 between bursts (48 at most during them), every stream byte-exact | `make unit U=top` (`+test=hole_hold`) |
| 200 attackers sending overlapping retransmissions at line rate beside 40 legitimate flows reordered eight deep | every legitimate flow byte-exact, input held off at most 16 beats | every stream byte-exact; not met: input held off 3,527 beats, 2,560 frames in 251,628 cycles (see known issues) | `make unit U=top` (`+test=overlap_attack`) |
| Flow-table lookups at full size: 1,000,000 flows in 4 Mi buckets, 0.83 offered per cycle, 144-cycle memory | 0.827 per cycle, 119 in flight | 0.829 per cycle, 131.7 in flight on average (161 at most), 2.151 beats per lookup | `make unit U=ftab` (`+test=full_size`) |
| The same with one write-back per lookup (1.64 table requests per cycle) | 0.827 lookups per cycle | not met: 0.813 lookups per cycle (0.818 in the previous landing, before the write-back queue's ready came from a register), 129.3 lookups (161 at most) and 125.4 write-backs (142 at most) in flight | `make unit U=ftab` (`+test=full_size +wb`) |
| Flow-table insert overhead over the memory latency, free home way | 24 cycles for the whole miss path | 10 cycles, also for an insert whose home way is taken and whose partner was not read (hit 7; an insert into a full bucket, which reads it whole: 18 over two reads) | `make unit U=ftab` (`+test=latency`) |
| Flow-table lookup beside a write-back of another way of its bucket | memory latency + 24 | 13 cycles over the latency, one round trip (a second such hit on a port whose hold register is taken is read again) | `make unit U=ftab` (`+test=beside`) |
| Copies of 40 consecutive 1,400-byte segments into blocks, writes answered 144 cycles late | | 74.5 to 74.9 cycles per segment (186 before writes of one line went out back to back) | `make unit U=sbuf` |
| Output records of one beat, back to back | 0.827 per cycle | 1.000 per cycle | `make unit U=out` (run 1) |
| Engine latency, dispatch to output descriptor | | 4 cycles | `make unit U=tcpt` |
| Unit and top-level test runs, every run from random initial state | all pass | 379 passed, 8 failed: the 8 known failures listed below, all top-level runs; every other run passes | `make test` (in this landing's `.ci/run`) |
| Deliberate test bugs | every row killed or waived | 47 rows: 45 killed, 2 waived | `make mutants` (in this landing's `.ci/run`) |
| Murphi message model and cycle model of the context protocol | no error, each within five minutes | message model (2,741,121 states, with the retire queue of two per engine) no error in 85 s, cycle model (four descriptors, with the retire queue and its register, stage 4's request and job registers, continuation jobs, flow ends whose drains delete and look up again, and the fill's wait for the late valid bit, 509,974 states) no error in 63 s, run on this landing's RTL before its timing cuts of the context manager. The cycle model has one cache set, so it does not show the per-way record RAMs or a drain that holds back only its own set | `make model` |
| Formal proofs at small sizes (table below) | every proof passes | 19 of 19 (the packet-store check bounded at 8 cycles), 163 s for the longest proof | `make formal` (in this landing's `.ci/run`) |
| Line and branch coverage of the RTL in CI, every unit run and the top-level runs less six long ones and the known failures (370 databases) | 90 % in every unit | 99.9 % of lines (7,950 of 7,961) and 99.3 % of branches (2,576 of 2,594), every unit at 96.6 % or more (mly_sbuf's branches are the lowest) | `make coverage-ci` |
| Line and branch coverage of the RTL | 90 % | 99.6 % of lines (6,148 of 6,170) and 98.7 % of branches (1,930 of 1,956), on the sources of the fourth landing before this one (see known issues); 139 minutes with three jobs | `make coverage` |

### Formal proofs

Each property except those of mly_ftab_inq, mly_ctxm_cells and mly_reasm_range is also written as
concurrent SVA in the unit and runs in its Verilator testbench. Those of mly_reasm_range are written
as concurrent SVA in the proof's wrapper, which no testbench runs; mly_reasm's own assertions check
that the records of each result join from the item's `rcv_nxt` to the new one in every run. The times are of one `make formal` with two jobs.

| property | unit | engine | depth | time |
|---|---|---|---|---|
| No block leaked or handed out twice, free and held blocks add up to 16, a block available whenever one is free (16 blocks, 16-entry cache) | mly_sbuf_pool | smtbmc bitwuzla, k-induction | unbounded (k = 2) | 25 s |
| The count checked by the last quota stage equals its counter's grants less its frees, and no grant passes `QUOTA_PREFIX` or a flow at `QUOTA_FLOW` (full size, hash replaced by a free value) | mly_sbuf_quota | smtbmc bitwuzla, k-induction | unbounded (k = 2) | 3 s |
| An allocation takes a free cell, a free walk returns an allocated cell, free and allocated cells add up to 512 per bank (full size) | mly_pstore | abc bmc3 | 8 cycles from reset | 50 s |
| A followed entry leaves in order with its data, count and ready follow pushes and pops (depths 2 and 5) | mly_fifo | abc pdr | unbounded | 0 s, 4 s |
| The same, and the head is never empty two cycles running while entries are held (depths 4 and 5) | mly_fifo_ram | abc pdr | unbounded | 1 s, 3 s |
| The same with `LATE_READY`, whose RAM enables never wait on the pop, as the context manager's dispatch and table request queues use it (depths 4 and 5) | mly_fifo_ram | abc pdr | unbounded | 2 s, 3 s (run alone) |
| An operation leaves a two-place queue of the flow table in order with its request and with its count of older operations of the other channel, less one for each that got its entry and never below zero. Its bucket shows in the place it holds, and place flags and ready follow pushes and pops, with ready taken from registers (the write-back queue) and with ready following the pop (the request queue), two tasks | mly_ftab_inq | smtbmc bitwuzla, k-induction | unbounded (k = 4) | 8 s (earlier landing, one task; this landing's times are in `make formal`'s output) |
| An allocation takes a free cell of an engine with the most free cells, and free and allocated cells add up to every cell, assuming that no two cells come back in one cycle (four engines of two cells; four cells per engine, task `cells4`, passed in 335 s outside `PROOFS`) | mly_ctxm_cells | abc pdr | unbounded | 2 s |
| The records of one range decision of the out-of-order path start at `rcv_nxt`, follow each other without hole or overlap and end at the advance, with none when it is zero, so every position below the advance is covered exactly once. Every buffered byte and every byte of a kept piece is either delivered (buffered bytes from their blocks) or kept in a new range moved down by the advance, never both. Gaps cover only holes, and nothing is invented. New ranges are sorted, disjoint, never adjacent, above the new `rcv_nxt` and at most eight. Acknowledgment (also inside a hole), age, abandon and filler advances follow the hole rules. Positions up to 255, `rcv_nxt` and its offset at zero or 128 below their wrap | mly_reasm_range | smtbmc bitwuzla | every input (combinational, depth 1), seven tasks | 13 s to 202 s |

### Synthesis

A synthesis of the whole block (`make synth`) was not run in this landing. The last one, seven
landings ago, was stopped after 56 minutes at 11.6 GB of memory, still in Yosys's check after
flattening, and the unit rows below add up to 3,887,178 cells (two parsers and four engines
counted, mly_ctxm_ift inside mly_ctxm), which a flat run on these machines' 24 GB is not expected
to hold. The block is therefore synthesized unit by unit, as the requirements allow past 40,000 cells. Units are synthesized one at a time at full size with `syn/config.mk` and
`syn/constraint.sdc` (one 360 MHz clock, 50 ps uncertainty, separate maximum and minimum delays of
1,111 ps and 20 ps on every port, measured from the clock's arrival at the unit's own flip-flops),
and the netlist is timed at both corners before placement. The
worst slack column is setup at the slow corner (WC), and every row with a negative figure fails
`make synth`.
Port-to-port paths of a unit run get only 506 ps, so the register-to-register column is the one that
holds inside the block. The landing column names the landing whose RTL was synthesized.

| unit | cells | area (um2) | worst slack (ps) | register to register (ps) | landing | make target |
|---|---|---|---|---|---|---|
| mly_parse (one instance) | 102,401 | 17,028 | +212 | +722 | previous | `make synth UNIT=mly_parse` |
| mly_key | 58,312 | 10,299 | +130 | +1,523 | previous | `make synth UNIT=mly_key` |
| mly_out | 161,108 | 35,545 | +68 | +139 | previous | `make synth UNIT=mly_out` |
| mly_tcpt (one engine) | 216,042 | 41,194 | +2 | +307 | this | `make synth UNIT=mly_tcpt` |
| mly_age | 19,833 | 4,052 | +477 | +1,624 | previous | `make synth UNIT=mly_age` |
| mly_sbuf | 139,597 | 36,057 | +163 | +1,301 | previous | `make synth UNIT=mly_sbuf` |
| mly_ftab | 409,350 | 558,687 | +461 | +692 | previous | `make synth UNIT=mly_ftab ABC_AREA=1` |
| mly_ctxm | 691,838 | 421,959 | +310 | +504 | previous | `make synth UNIT=mly_ctxm ABC_AREA=1` |
| mly_reasm (hierarchical) | 1,127,848 | 286,922 | -2,653 | -2,653 | previous | `make synth UNIT=mly_reasm ABC_AREA=1 SYNTH_HIERARCHICAL=1` |
| mly_csr | 42,613 | 5,888 | +355 | +1,989 | previous | `make synth UNIT=mly_csr` |
| mly_pstore | 11,539 | 28,292 | +950 | +1,832 | previous | `make synth UNIT=mly_pstore` |
| mly_embr | 139,513 | 450,828 | +414 | +901 | previous | `make synth UNIT=mly_embr` |
| mly_host | 16,657 | 3,187 | +65 | +1,090 | this | `make synth UNIT=mly_host` |

mly_ftab, mly_ctxm and mly_reasm were mapped with the flow's area script for ABC (`ABC_AREA=1`), because with
the default speed script ABC had not finished after 2 h 25 min and 2 h in earlier runs. With the
area script each synthesis took 25 to 70 minutes. Every other row used the speed script. A row's
landing column says whether its RTL is this landing's (this) or an earlier landing's (previous).

On the previous landing's RTL, mly_ftab meets 360 MHz at both corners before placement
(`make synth UNIT=mly_ftab ABC_AREA=1`): 409,350 cells, 558,687 um2, +461 ps at WC, +987 ps at BC
and +692 ps register to register. The bucket directory and the job-room check added 15,591 cells to
the 393,759 before them. This landing moved no record field that mly_ftab reads. The
worst path is a port path, from the read data of I1's descriptor file through the request queue's
ready to `o_req_ready`. The read ports address their RAMs and entry files from the skid register or
the port alone, so only the read enable waits for a beat's answer, and the completion stage's
answers go ahead of the read ports', so its grant never waits for their key compares.

mly_ctxm reads its cache tags in stage 1 and compares them in stage 4, and dispatches in stage 7.
Its tag and record RAMs use `READ_LATENCY` 3, with one record RAM per way, and the valid bits and
victim pointers are read and written through registered set copies. The least loaded engine, the
count of free cells and the transaction memory's free-list head are registers, each retire port
feeds a queue of two, stage 4's table requests and release jobs wait a cycle in a register in front
of their queues, and the engine dispatch and table request queues are `mly_fifo_ram` with
`LATE_READY`, so the RAM's enables never wait on the pop. On an earlier landing's RTL it meets
360 MHz at both corners: 691,838 cells, 421,959 um2, +310 ps at WC (a port path, into
`o_age_ready`), +414 ps at BC and +504 ps register to register, with the dispatch queues' counts at
+543 ps. The same queue logic in a module of its own gave -231 ps on those endpoints, and why two
netlists of one logic differ by 770 ps there was not traced, so that path may come back with other
changes.

mly_reasm was synthesized with its submodules apart (`SYNTH_HIERARCHICAL=1`), because a flat run
with the area script had grown to 13.7 GB in ABC. The hierarchical run keeps each submodule's
netlist apart, so no logic crosses a module boundary and paths are cut at the submodule ports. On
an earlier landing's RTL it fails by 2,653 ps: 1,127,848 cells, 286,922 um2. Slot rows are read
in a stage of their own from addresses registered per 16 tiles (`mly_reasm_rows`), the range
decision does not wait for the compare decision, and the record load, allocation and record write
units hold five jobs.

The worst failing register-to-register path of each submodule, at WC, is listed below
(`make synth UNIT=mly_reasm ABC_AREA=1 SYNTH_HIERARCHICAL=1`).

| from | to | slack (ps) | path |
|---|---|---|---|
| mly_reasm_ret (each engine) | itself | -2,653 | the head of the result queue through the choice of the next return item and its piece of a block to the queue's pop, which drives the two-entry output stage of mly_fifo_ram (the whole result, about 2,800 bits), where one inverter drives 77 loads in 2,395 ps |
| mly_reasm_park | itself | -1,187 | the head of the queue of ready slots through the read of that slot's list head (256 flip-flop entries, one inverter driving 88 loads in 2,788 ps) |
| mly_reasm_decide | mly_reasm_ret | -910 | stage 4's ranges, from the registered copies of the compare decision, through the result into the result queue's output stage |
| mly_reasm_cmp, mly_reasm_copy | themselves | -512, -478 | the walk of the registered job into the count of the compare order queue, and into the copy cursor |
| mly_reasm_decide | mly_reasm_slots, itself | -322, -278 | stage 4's ranges through the result into the write data of the decision rows, and stage 3's range decision |

The return channel needs the end of a result known a cycle ahead, so that the result queue pops
from a register; that was not done. Paths from and to ports, which get 1,111 ps of external delay at
each end, fail too: the engine items through acceptance into the park memory (-961 ps), to
`o_rseg_ready` (-737 ps) and to the share counters (-518 ps), and the compare and copy requests to
`o_rq` (-1,680 ps and -1,651 ps).

Items of one flow are taken seven cycles apart, and five items are in flight. `top.29` takes 0.350
frames per cycle, held off 935 beats, `top.78` takes 251,628 cycles held off 3,527 beats, and
`top.91` is held off 2,069 beats, all on an earlier landing's RTL.

The half-open table's RAM and the packet store's data RAM take address, data and enables from
registered copies that drive at most 16 tiles each (`READ_LATENCY` 3 of the RAM wrapper). mly_key's
worst path runs from the command input `i_cmd` into a write of its ring's macros (port to
register), and mly_tcpt's from `i_queue_full` into the end slots' registered copy of it.

Every array over 4,096 bits maps to the kit's macros through the RAM wrappers under
`MLY_ASAP7_MACROS`, checked against a reference memory by `make unit U=ram`.

### Layout and gate-level checks

`make pnr` is the release gate. It runs the flow to its final step and then times the routed design
(`6_final.odb` with the parasitics that OpenRCX extracted, clocks propagated) at the slow (WC) and
fast (BC) corners. It fails on negative setup or hold slack or negative total slack at either corner,
on any violation that the detailed router leaves and on an unrouted net. `make synth` fails on
negative setup slack at either corner. It prints hold slack too but does not judge it, because
before clock tree synthesis the clock is ideal and the flow has not yet placed its hold buffers.
Both targets also fail when a report is missing or has a line that `syn/report.sh` does not read.

Only mly_host was taken through `make pnr`, and the target still fails on hold at the fast corner.
Its 4,823 pins sit on two layers on each side of the die (M4 and M6, M5 and M7). The core is kept at
25 % utilization with a placement density of 0.35, because about 3,300 input bits converge on the
command and event merges. The event FIFO stores only the 292-bit event body in five register-file
tiles, which `syn/mly_host_macros.tcl` places in a row across the middle of the core. Left to the
flow's macro placer, the tiles sat in the corners of the die and their clock arrived 137 ps after
the flip-flops'. Port delays are measured from the clock's arrival at one of the unit's own
flip-flops, because the neighbouring units' flip-flops sit on the same clock tree. Global routing
finishes without overflow (12.7 % usage), and the detailed router leaves no violation. Hold is
repaired to zero on estimated parasitics, and the routed design then misses by up to 19 ps, from
input ports to flip-flops and to the tiles' write data. A repair margin of 30 ps exceeded the
resizer's buffer limit. A margin used by the repair but not by the sign-off check, or a hold repair
after routing, is the next step.

| mly_host, routed (`make pnr UNIT=mly_host`) | setup WC | setup BC | hold WC | hold BC |
|---|---|---|---|---|
| worst slack / negative sum (ps) | +27 / 0 | +287 / 0 | +15 / 0 | -19 / -1,070 |

Every net is routed, the router leaves no DRC violation, and standard cells take 29 % of the core,
in 41 minutes from the floorplan. This layout was resumed from the files of the run before it
(pins on two layers, tiles left to the macro placer), not built from a clean folder. It was made on
an earlier landing's RTL. Yosys elaborates mly_host of this landing and of the previous one to the
same design, byte for byte after `proc`, so the layout was not run again.

`make gates UNIT=mly_host` passes on this landing's synthesized netlist, and on a routed netlist of
the same RTL from a layout with more hold buffers than the one in the table. Icarus runs the netlist with the kit's
RVT cell models and `syn/macro_models.sv` from unknown state through 16 reset cycles with every
input at 0, and no output whose name holds `valid`, `ready` or `irq` or ends in `_inc` is unknown in
the 32 cycles after reset. Released at time 0 instead, an earlier landing's netlist showed 160 unknown values, so
the check can fail. Verilator then builds the top-level testbench with the netlist in place of
`rtl/mly_host.sv` (the cell models, UDPs included, are read as they are). The target's test,
`+test=commands`, passes with 36 records and 13 events checked, so the unit's command and event
streams are both in use. On an earlier landing's netlist `+test=config` (32 records) and
`+test=inorder` (2,086 records) passed too, and with the netlist's `o_evt_tvalid` held at 0,
`+test=commands` failed with 13 errors, so the netlist is the one in use. The build takes about 22 minutes at `JOBS=2`. The target uses the
routed netlist (`6_final.v`) once `make pnr` has written it.

## Known issues

Each line is a failing test, a missed target, a feature not built or a weakness found by a test or
a reading of the code, with its reason.

- **Out-of-order waits.** mly_reasm works on 256 slots in RAMs, one per in-flight entry, and an
  item of a flow that waits for a record load, a compare, an allocation, a copy or a record write is
  taken off its engine's queue into a park memory of 320 entries (per-slot lists) and replays in
  order once the flow is free, so other flows of the engine pass (`reasm.37` passes). An engine item
  that meets its own flow in the pipeline is parked too. The waiting items themselves still sit in
  their units (five record loads, allocations one at a time, eight compares) rather than in a wait
  memory of 256 entries, so a full unit still stops acceptance for every flow. Parking an item that
  finds its unit full was tried: it cut `top.78`'s hold-off from 3,380 to 1,750 beats but left
  in-flight entries in use after the bursts of `top.77`, which was not traced, so it was not kept. A
  direction also waits until its copies are answered, so one flow takes its buffered segments at
  about one per memory round trip. The park memory's links and free list are flip-flops (320 of 9
  bits), and each result carries its direction's whole index through the result queue.
- **Out-of-order share.** mly_reasm counts the flows with a waiting item and the packet-store cells
  of waiting and parked frames (`OOO_HELD`) and raises its share flag at `OOO_SHARE`, but no engine
  reads the flag yet, so no segment is dropped for the share and `CNT_OOO_SHARE_DROP` stays zero
  (`top.94`). The engine side was built and unit tested, but with it the scaled target 4 run
  (`top.59`) delivered 0 of 40 legitimate flows: with copies counted as waits, about 11 parked
  full-size frames use up the 256 cells of the default share, and legitimate out-of-order segments
  are dropped. It waits for the copy wait to go. Because nothing bounds the parked items, the park
  memory of 320 entries fills under heavy reordering at line rate (2 % of 20,000 segments swapped
  with their successor over 1,024 flows). An engine item that finds no free entry then waits at the
  head of its engine queue, with the items behind it, until one comes free. The assertion
  `a_park_room` checks only that no item is parked into a full memory (`reasm.45`).
- **Releases.** The rule that a release is judged whole at its first record and never waits for
  credits (*Queue overflow*) is specified, and mly_reasm marks the first record of each release, but
  the engines still pace released records by their queue as before (`top.90`, `top.49`). The new
  rule was built in mly_tcpt and mly_out and unit tested, but it was not landed: with it the scaled
  target 4 run dropped to 14 of 40 legitimate flows, because a release of many records takes its
  queue past the mark of 16 and every record behind it, in-order data included, is then skipped
  until the queue drains. A second version, in which engines mark the records of an admitted
  release, mly_out counts them apart from its fill mark and a release is admitted only while at most
  162 released records are held, brought the scaled target 4 run back to 40 of 40 and `top.49` to no
  skip (1,082 beats of hold-off), but it was not landed: an output unit run with four producers
  fails on a second overflow event within 16 cycles, the queue memory grows to 16 regions of 874
  records, and mly_out, already at -284 ps with the first version's registered memory inputs, was
  not synthesized again. `top.49` (`long_release`) holds the input off 1,084 beats (1,130 in
  the previous landing), with the release paced by its queue and read at eight slices per round
  trip. How the time splits between the intake and the release was not measured again.
- **Drains.** A drain of a flow that holds buffered data waits for the write of its record and index
  lines, so a cache hit of the other direction during that write takes up to 218 cycles
  (`top.92`). The write-back buffer that answers the drain at once is not built, and a load reads
  the record and every index line of a buffering direction whole.
- **Lost reassembly records.** After a failed write-back of a reassembly record at a drain, the
  flow's out-of-order summary is cleared and `rcv_nxt` kept, so the lost bytes become a gap only once
  a later segment opens a hole and an acknowledgment, the hole timeout or an eviction passes it, not
  on an acknowledgment alone. When a load cannot read a reassembly record or an index block, that
  block goes back to the pool, and so does the record once no direction is left, but the blocks
  that only the unreadable block named stay allocated until reset (`top.95`, `reasm.49`), because
  mly_sbuf keeps an owner only per reassembly record and the background sweep of the plan is not
  built. A sweep needs a tag for every block in segment memory, about 4 MiB at full size, and a
  write at every allocation and free. An unreadable record is freed with `keep_charge`, which leaves
  the prefix counters alone, because only the record names the sender charged for it. That sender's
  counter then stays one block high until reset, as it does for each block left allocated. Found by
  reading the RTL and not run in any test: after a failed index-block load, the direction that lost
  its buffer can keep its old `at_quota` and `range_count` in the flow record, so the engine may drop
  segments at or above the old `hole_end` at the quota until a segment below it reaches mly_reasm.
- **Eviction overshoots.** In `top.67` 13 flows are evicted where 8 would bring `FREE_BLOCKS` back to
  `LOW_WATER`, because data blocks return only after mly_out has read them while eviction commands go
  on every 256 cycles. The run checks a lower bound only, because the specification sets only a lower
  bound on the spacing of eviction commands. No run evicts a flow while its output queue is full, so eviction
  against a full queue is not simulated.
- **Lone FIN above `rcv_nxt`.** A FIN without payload above `rcv_nxt` is kept only when a buffered
  range ends at its sequence number, because a FIN needs a range to stay with. Otherwise it is
  dropped without a count, also when the direction buffers nothing (`fin_edges`), so a peer whose
  FIN overtakes its last data segment must send the FIN again. A data segment with a FIN that merges
  into a range clears the FIN of every other range, but a FIN without payload kept with a range does
  not, so a direction can still hold two FINs that way, and only the higher one survives a drain.
- **Closed window.** Payload at `rcv_nxt` while the window is 0 is out of the window
  (`zero_window`), so a one-byte zero-window probe counts in `CNT_OOW_DATA` and raises anomaly bit 2.
- **Skipped segment records.** An engine returns the block of a segment record it skips for a full
  queue with a free-only descriptor, at most two per queue while the queue stays full, because more
  would not fit the room mly_out keeps above the fill mark. Blocks of further skipped records stay
  allocated. With pacing, a segment record is skipped only after its queue's head has waited 64
  cycles for credit, at a cell limit, or when several engines release into one queue at once. No
  top-level run reaches the free-only path or the two-item port reuse; unit runs do.
- **Known failing top-level runs** (listed in `dv/known_failures`, so they do not fail `make test`):
  - `top.29` (throughput with displaced segments): every record and counter agrees with the model,
    but the input takes 0.350 frames per cycle of 0.827 and is held off 935 beats. A probe in the
    testbench, not kept, found mly_reasm's park memory full in about half of the measured cycles,
    so the engines' segment queues stop and dispatches wait for them (out-of-order share, above),
    and each engine's returned records waiting for their queue's pacing in about a fifth of the
    cycles (releases, above).
  - `top.49` (`long_release`): input held off 1,084 beats, above.
  - `top.78` (`overlap_attack`): every stream is byte-exact, but 2,560 frames take 251,628 cycles
    against 19,389 at line rate and the input is held off 3,527 beats. A compare waits in one of
    eight compare places, and a full compare unit stops acceptance (out-of-order waits, above). The
    compare share does not bind here (0.226 segment-port beats per cycle).
  - `top.90` (`slow_queue`): the input is held off 593 beats, because released records still wait
    for their queue's credits (releases, above). The run also reports that its slow queue never
    passed the fill mark, so the stimulus does not reach the case it was written for; this shows on
    the engine before this landing's notice change too.
  - `top.91` (`hole_crowd`): small segments into the holes of 2,000 drained flows hold the input off
    2,069 beats at line rate. Every legitimate flow comes out
    byte-exact and as the model has it.
  - `top.92` (`writeback_hit`): a cache hit of direction 1 that arrives while direction 0's
    reassembly record is written back takes up to 218 cycles, against target 2's 64 (drains, above).
  - `top.94` (`ooo_share`): `OOO_HELD` rises past the share set in `OOO_SHARE` (4 entries and 56
    cells against 4 and 32), because no engine drops segments for the share yet.
  - `top.96` (`quota_tail`): bytes refused at a quota above the last buffered range never become a
    gap (refused tail bytes, below).
- **Flow ends at the ports.** Records of a flow can leave the output after its flow-end event has
  left the event stream. In `top.19` (a host that returns credits slowly) the final gaps follow the
  event by a cycle, and in `top.53` a victim's buffered range, read from segment memory, follows it
  by about 140 cycles. The interface specification says that a flow sends its pending gaps before
  its flow-end event, and does not say whether this holds at the ports, so the stream checker does
  not order records against events. A flow that ends with gaps pending in both directions sets
  `flags.flow_end` on the last gap of each direction (`top.19`), where the specification names only
  the last gap of the flow.
- **Target 1.** Target 1 as stated is met in both full-size runs of `make targets`. The scaled `target1` runs (16,384 flows) pass, after the record that an
  insert writes was given the inserting packet's time. Before that, a full bucket ranked a flow whose
  table copy was still its insert record as the oldest (last seen at 0) while its engine's copy was in
  the cache, and if that line left the cache before the decision, the block ended that flow instead of
  the oldest one. A flow whose table copy is older than a cached copy that was evicted between the
  table read and the decision is still ranked by the older time; no run has shown it.
- **Refused tail bytes.** A data segment refused at a quota (`CNT_QUOTA_DROP`) whose bytes lie
  above every buffered range of its direction leaves no trace once the hole below is filled. Nothing
  is buffered then, so an acknowledgment past those bytes, a FIN of the other side included, finds
  no hole, and the stream ends short with no gap. The interface specification says that the bytes
  of a segment over quota end up inside a gap. `top.96` (`quota_tail`) sends `[0, 900)`, buffers
  `[1800, 2700)` at a flow quota of 6 blocks, has `[2700, 3600)` refused, fills `[900, 1800)` and
  then the FINs of both sides, the second acknowledging 3,601. The stream ends at 2,700 with no gap
  record and no gap is counted, where a gap `[2700, 3600)` is expected. The reference model does
  the same, so the scoreboard passes and only the check against the bytes sent fails.
- **Target 4 as stated.** Missed: in the full-size run, on the RTL of two landings before (not run again), only 27 of the
  200 legitimate flows come out byte-exact, although every attacker holds its quota (see the results table). With 3,000 attackers,
  fewer flows than the 4,096 lines of the context cache, the same 200 legitimate flows all come out
  byte-exact, and so do the 40 of the scaled run. One cause found is the prefix quota, not the
  cache. The 200 legitimate clients share one /24 prefix (10.70.0.0), so they share one prefix
  counter, and by a count of the run's stimulus with the model's hash their buffered segments hold
  about 3,900 to 4,000 blocks at once at the busiest step, just under `QUOTA_PREFIX` (4,096 at
  reset). With 20,000 attackers, 10 of them hash to the same counter and hold 400 blocks there, and
  with 3,000 none does. Past the quota, legitimate segments are refused (`CNT_SEG_PREFIX_QUOTA`),
  their bytes become gaps, and where they lie above every buffered range the stream ends short
  (refused tail bytes, above). On the small build, with `QUOTA_PREFIX` 400 blocks lower (3,696),
  200 legitimate flows and 1,000 attackers of 6 blocks, 161 of 200 flows come out byte-exact and
  the 39 others carry gaps (39 refusals), and with `QUOTA_PREFIX` at 300 and 40 legitimate flows,
  32 streams carry gaps and 8 end short in whole segments (478 refusals). On the full-size build,
  the 3,000-attacker run with `QUOTA_PREFIX` at 3,696 (`+test=target4 +grow=20 +attackers=3000
  +legit=200 +quota_prefix=3696`, 9.6 CPU-minutes) delivers 24 of 200 byte-exact, 160 streams carry
  gaps and 16 end one to three segments short with no gap (492 refusals), close to the 27, 154 and 19
  of the full-size run. That run was not repeated, so its own `CNT_SEG_PREFIX_QUOTA` is not known.
  The flows outnumbering the cache
  lines cost nothing at the scales simulated: on the small build (256 lines), 1,000 attackers with
  40 or 200 legitimate flows, and 3,000 attackers with 40, each attacker holding 4 to 12 blocks,
  deliver every legitimate flow byte-exact. The full-size run takes 79 CPU-minutes, nearly all of
  it the attackers' setup at about 800 cycles per attacker, because
  the block takes their buffered 1 KB segments at about 0.2 input beats per cycle and holds the
  input off for up to 1,367 beats. The testbench itself takes a few percent of the time. The table
  of 2^16 buckets that run 3 had before puts six of its flows in one bucket, where the block must
  end one of them, so the run now grows the table to 2^20 buckets and fails when a bucket would get
  more than four flows.
- **Simulation speed.** mly_sbuf_pool checks double allocation and double free against a 1 Mi-entry
  array of allocated blocks with immediate assertions ahead of blocking writes, because with
  concurrent assertions and nonblocking writes Verilator copied the whole array at every edge, about
  a quarter of the time of a top-level run. In this landing's `make test` the five longest top-level
  runs took 19 to 32 % fewer CPU-seconds than in the CI-time measurement above (`top.59` 89 against
  132), which ran under a heavier load, so part of that drop comes from the load.
- **Flow table.** The wide per-entry fields (the descriptor, bad bits, ways read, the lookup waiting
  on a write-back, bucket links and the read shape of each port) are in register files, one copy per
  reader. The bucket of each of the 512 entries stays in flip-flops, because three stages compare it
  for every entry at once, and so do the one- and two-bit state of each entry and the beat count per
  read ID and port. mly_ftab.sv has 643 lines of logic, above the 600 aimed at. A parked request
  holds a tracking entry, so with all 256 request entries in use every new request waits in front of
  the issue stage. A write-back waits behind an earlier request of its bucket that waits for a
  request entry, so while the request table is full the write-back channel can depend on the request
  channel for that one bucket; no deadlock was found. A lookup of a bucket with a write-back of
  another way in flight waits for that write and takes two round trips (about 3 lookups in 100,000 at
  1,000,000 flows), above target 2's miss bound. If write-back answers were not taken at once, a
  port's write-response queue would hold those of request entries too; mly_ctxm always takes them.
  With one write-back per lookup the full-size rate drops from 0.829 to 0.813 lookups per cycle, not
  traced. A failed place that finds the bad-place table full takes its bucket and every bucket equal
  to it modulo 1,024 out of use until table initialization.
- **Bucket directory.** Every insert, replace and delete writes the top words of all four ways of
  its bucket, 6 or 7 write beats in two bursts (one per port) against 2 before, and a delete 6
  against 1. Worked from these beat counts (no run measured it), a run of inserts alone is bounded
  at about one insert per 3.5 cycles, and beside target 1's write-backs (1.66 of the 2 write beats
  a cycle) about 0.027 new flows a cycle are left, against 0.11 before. A new flow whose
  `FOP_LOOKUP_INSERT` meets a write-back of its bucket parks behind it and is answered a write
  round trip later. An insert into a full bucket, and an insert, replace or delete in a bucket with
  a mark in the bad-place table, reads the bucket whole in a second round trip, even when the ways
  read first would settle the placement. A write-back that restores a bad place leaves a
  stale-directory mark, which holds a bad-place entry until the next insert, replace or delete of
  that bucket, so long-lived buckets with repaired places can fill the 16 entries and send later
  buckets to the filter (design review D3). An insert whose record write fails leaves the way's old
  generation in memory, so after the flow's delete the next insert there gets the failed flow's ID
  again (D5, older than the directory). The directory's 30 bits of a record take the room of the
  upper 16 bits of each direction's `hole_end`, which the engine rebuilds from `rcv_nxt`, so
  mly_reasm must keep every buffered range less than 65,536 bytes above `rcv_nxt` (it keeps them
  within 64 slices, and an assertion of mly_reasm_result checks it).
- **Context manager.** The full-bucket answer is decided two table reads after the packet, and a
  loading entry of the same bucket still refuses an insert, because its way is not known yet. The
  request head waits for any queued write-back of its bucket, not only one of its own record. No test
  fails if the hold-register check is taken out of the replacement filter. No unit run reaches the
  releaser window in which a descriptor parks behind a dispatch still in its second stage more than
  about twice. In-flight entries are not measured with drains that wait for reassembly-record writes
  under target 4 at line rate. The drain adds a 256 x 1,025-bit record RAM and two 256-place queues.
  The signature-collision retry is covered by the `ctxm_sig` unit build, not by the Murphi models.
  The in-flight table keeps its parked lists and reference counts in register files, with one writer
  for each, and the transaction memory's links are a register file too. The cache's valid bits and
  victim pointers (6,144 flip-flops) are still read by index, because a fill reads them in the cycle
  it decides and its set comes from the location RAM only in that cycle. Moving them needs a drain
  stage ahead of D1, and with register files of at most 128 words the copies that their three
  readers need would take more area than the flip-flops. A retire waits in a queue of two per
  engine and takes effect one cycle after it leaves it (rule 24 of "Context manager models"). Which flows count as cached at a full-bucket decision depends on
  timing that the specification does not fix. No unit run checks a victim's timestamp. Some unit
  runs check that their stimulus reached a path, and whether it does depends on the interleaving:
  `ctxm.19` (a write-error burst longer than the queue of failed writes) and `ctxm.20` (a read error
  that drops a packet) each failed that check on an RTL between two changes of this landing, though
  every other check passed, and pass on the final RTL.
- **Murphi models.** The cycle model runs four descriptors (five took 476 s). It has one cache set
  of one line, so it leaves out what the per-way record RAMs and the per-set hold change, along with
  the releaser's three round-robin job queues and victim jobs. Leaving stage 4's request register out
  of admission's count, dropping the place kept for a drain's request, or dropping the admission
  hold makes no invariant fail, because four descriptors never fill its table queue. The message
  model takes the in-flight entries and the places of the table's answers as scalarsets, which
  halves its states without changing its rules, sizes or invariants.
- **Timing.** See the synthesis table. The half-open table's RAM and the packet store's data RAM take
  their inputs from registered copies of at most 16 tiles each; those copies still drive up to about
  128 flip-flop inputs, and synthesis keeps them apart only through a keep attribute. mly_out applies a new queue count one cycle late, which is safe only
  because the configuration changes while the unit is idle.
- **Sign-off.** `make pnr` is not met for any unit. mly_host, the only unit laid out, is routed
  with no DRC violation and meets setup at both corners, but misses hold at the fast corner by up to
  19 ps (-1,070 ps in total) after the flow's repair, which works on estimated parasitics (see
  *Layout and gate-level checks*). No other unit and not the whole block has been laid out. On the
  figures of the synthesis table, `make synth` fails for mly_reasm (-2,653 ps) on this
  landing's RTL. The gate-level checks ran
  on mly_host's netlists only.
- **Events.** The testbench compares memory-error events and queue-overflow events in the runs that
  make them (`+mem_events`, `+overflow_events`). Queue-overflow events are compared as a total of
  bytes per queue, not one by one, because the block decides when to send them. The walk's
  memory-error events are not modelled, because no run injects errors where the walk reads.
  `long_release` with `+overflow_events` fails like `top.49`. Segment-port memory-error events
  (status 0x2 for a read, 0x6 for a write) are not in the reference model, because which bursts fail
  depends on timing it does not see. `seg_errors` and `seg_event_drop` count them against the bursts
  the memory model failed, leaving out reads of lines whose last write failed, and check that every
  other field is zero. In `seg_event_drop` the host holds the event stream while 416 segment writes
  fail, so 392 events are dropped, and the events received plus `CNT_EVT_DROP` must make up the
  failed bursts. That run treats every drop as a memory-error event, so nothing else may send an
  event during the hold. No top-level run drops read events (the sbuf unit run 6 does), and the
  limit of 15 waiting events per kind is checked only in the sbuf unit testbench.
- **Engines.** A victim or write-error end whose queue is full sends its final gaps in the room
  mly_out keeps above the mark, at most two records per engine and queue while the queue stays full.
  The rest wait with the flow-end event in one of four end slots of the engine and go out once the
  queue has room. A slot asks for its flush item on the full flags of the cycle before, so that the
  engine's ready does not depend on mly_out's flags in the same cycle. A flow that ends through mly_reasm (RST, command, port reuse or a victim that
  holds reassembly state) also holds its flow-end event in an end slot until its end item retires,
  so the event follows mly_reasm's gaps and carries the gap-sent bit. The engine counts the items of
  each cell out at mly_reasm to find that retire, and its own at-quota drop applies only while that
  count is zero, because the summary it judges by is out of date while an item is still out. A
  record of an ended flow that finds its queue full becomes part of a gap kept in its slot. While
  every slot is taken, commands, RSTs and packets with a completed handshake wait at the engine's
  input, so four ends whose queue the host has stopped hold those dispatches of the engine until the
  host takes that queue again. Such an end with a final gap waits 12 cycles in the engine while its
  H2 is computed from the key. mly_reasm marks the last record it returns for a flow ended through it
  with `flow_end`, and with `rst` when an RST ended the flow (`top.53`). The first segment of a reused port is dropped (`CNT_OOO_DROP`) when it
  would go to mly_reasm beside the old flow's end item and the engine's segment queue has no room
  for both items. The decide stage makes every segment compare three times side by side, which
  costs area. Byte counters of the flow record are 34 bits and wrap after 16 GiB per direction.
  mly_tcpt.sv has about 870 lines, above the 600 aimed at. The item counts and end slots add a
  compare of four flow IDs and 64-bit gap sums to the decide stage of return items, and the engine
  still meets 360 MHz register to register (+307 ps, synthesis table).
- **Aging.** A flow live in an engine is judged on its older table copy, because engines are not
  walked, so it may get an age command every pass that does nothing. A flush completion can come
  before the flow-end event of a flow that an earlier packet or command left ending at a full queue.
  After a table read error on a lookup during a flush, flush commands still on their way may be
  applied after the completion event; this case is not simulated. A walk interval below 8 cycles
  acts as 8. A flush sends a command only while mly_host's event queue has a place for it beside
  every flush command still on its way to a flow end, so flush events are not dropped while the
  host takes the event stream (`top.108`). Age commands are not paced that way, because one that
  leaves its flow open retires like a packet and gives no place back. With `WALK_INTERVAL` below
  about 12 cycles a walk over a table of flows that are all due could outrun the event port and drop
  events; at the reset interval of 64 it stays far below it. The pacing does not count events of
  other units or of host commands taken during a pass, flush commands still on their way after a
  lookup read error (the count restarts then), nor a mark cleared early by an earlier descriptor of
  an ending flow, and each of these can still lead to a dropped event. With 24 places and table
  misses of 144 cycles a pass is limited to about 0.12 flows per cycle, an estimate from the places
  and the round trip that no run measured.
- **Segment buffer.** With more than 16 blocks holding failed writes, every segment read fails (gaps,
  no wrong bytes) until all those blocks are free, because the table of failed writes has no overflow
  path, and a mark clears only when its block is freed. A read that meets an unanswered write of its
  lines holds the later reads of the same reader for up to one write round trip. A free waits for
  every accepted write. Copies and compares run one at a time through the packet-store reader.
  Eviction-list entries stay after their flow frees its blocks. A change of `PREFIX_LEN` or `H1_KEY`
  while blocks are held leaves prefix counters off until those blocks are freed, and prefixes that
  share one of the 1,024 counters share one quota. The sbuf unit testbench does not exercise the
  `chained` flag of allocations. Read from the code and not simulated: at full size `o_avail` of the
  pool can be low while free blocks sit only in the stack, so an allocation can be refused although
  `FREE_BLOCKS` is above zero.
- **Reference model.** It models segment blocks and both quotas but not eviction under `LOW_WATER`
  nor segment-port errors, whose outcome depends on timing it does not see, so `seg_pressure` and
  `seg_errors` check each stream's coverage, byte values and free blocks. For the same reason
  `CNT_SEG_EVICT` is checked against the flows whose streams show an eviction gap (`seg_pressure`),
  and `CNT_SEG_RD_ERR` and `CNT_SEG_WR_ERR` against the bursts that the memory model failed
  (`seg_errors +exact_counts`), not against the model. `CNT_QUEUE_SKIP`, `CNT_GAP_RECORDS` and
  `CNT_EVT_DROP` are checked against the model's count plus the skips, gaps and dropped events that
  the testbench saw, because the model does not time queues. The model's pool is fixed
  at 1,048,575 blocks, so `CNT_SEG_ALLOC_FAIL` is reached only in the small build (`top_small.2`,
  `seg_alloc_fail`, 16,383 blocks) and is checked there against the testbench's own count. The
  model does not sweep the half-open table by itself: a run that needs the sweep waits two passes
  and then calls it (`half_open_age`), and other runs compare `CNT_HO_EXPIRED` without a sweep. The
  model decides points the interface specification does not state in so many words: a ninth range
  counts in `CNT_OOO_DROP` as well as `CNT_RANGE_DROP`, an acknowledgment
  abandons only the holes open when it arrives, one that passes a hole and falls inside the next
  also gives up the bytes of that next hole below it, and a flow started by a reused handshake sends
  an anomaly event for bit 7. It counts the records a hole filler delivers from its own frame as
  part of that segment's release. Whether a release is queued or skipped, share drops
  (`CNT_OOO_SHARE_DROP`) and skipped compares (`CNT_CMP_SKIP`) depend on timing the model does not
  see, so it counts neither. It notes the stream bytes of every release instead, and `slow_queue`
  checks that no gap of a skipped record cuts through one. A failed record or index-block load is
  told to the model by the run that injects it (`load_errors`), and the model then drops the bytes
  of the directions that block covers.
- **Parser and key.** Home Address options are not read. The two IPv6 routing traces have no
  tshark check. `o_cmd_ready` of mly_key follows
  `i_kdesc_ready` in the same cycle. The key testbench reads an internal signal (the input-queue pop)
  to check merge order and command fairness.
- **Merge order.** The merge orders the two inputs by 16-bit cycle stamps, which is exact only while
  neither descriptor has waited 32,768 cycles.
- **Configuration in flight.** The modes of `MODE` and `DEFAULT_BYTE_LIMIT` travel with each frame
  from its first beat, so a write leaves frames already inside the block alone. Other registers are
  read when a unit uses them. `TIME_SHIFT` is read by mly_embr, mly_ctxm, mly_tcpt and mly_reasm as
  each handles a frame, so a write while frames are inside gives those frames record times in two
  scales. It sets the scale of every stored time and of the age walk's clock, which a write changes
  for records already in the table as well, so it is not carried per frame. The timeouts, quotas,
  `OOO_SHARE` and the output limits are judged when they are applied, against the state of that
  moment, and `QUEUE_COUNT` and the hash keys map flows rather than frames.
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
- **Testbench builds.** Each test of the top-level and tcpt testbenches runs in its own process, so
  gcc compiles the tests as separate functions (the largest generated file of the top level is
  3.9 MB, it was 33 MB, and of tcpt 2.9 MB, it was 21 MB with the engine's code inside and was
  compiled at -O0). Files that hold only testbench processes are compiled at -O0. The flow-table
  testbench still has an 8.4 MB file of its initial processes, compiled at -O0. A large file of
  design code alone (8.1 MB of mly_reasm) is compiled at -O1, which cut the CPU time of the reasm
  runs by 40 %.
- **Mutant table.** Rows were drawn by unit as each unit's tests first passed, each draw rounding its
  control share up. Rows M013, M030 and M032 left the table because their lines are gone (the flow
  table's and context manager's issue stages were rebuilt, and the hold limit of mly_reasm was
  removed). Rows M038 to M041 were drawn for the record load, the write-back, the overlap compare and
  the return path of mly_reasm. Row M052 was written by hand, not drawn: it rebuilds the engine's
  `hole_end` from its low bits without the carry from `rcv_nxt`, and names run `quotawrap`. The
  table has 47 rows (30 control, 17 datapath) rather than 30 split half and half. Row M017 (the byte limit of the bypass action) mutates the compare against the room
  computed a stage early, and names run `actions`. Rows M001 and M008 are waived in
  `dv/mutants/waivers.tsv` as equivalent, argued from the code and not proved with eqy.
- **Formal proofs.** At sixteen blocks the pool never spills to or refills from its stack, so those
  paths are checked only in simulation. The packet-store check is bounded at 8 cycles, so link
  chains are not proved beyond one recycle. The quota proof replaces the keyed hash by a free value,
  assumes that frees find their counter above zero, and trusts `held` per flow from mly_reasm. The
  FIFO checks in simulation follow one entry at a time. Of mly_ftab only the request queue is
  proved, and its properties are not written as concurrent SVA in the unit, so they run in
  simulation only through the flow-table testbench's bucket-order checks. Of mly_ctxm only the
  engine-cell lists are proved. mly_ctxm_cells drops the second of two cells freed in one cycle, and
  the proof assumes that this never happens, which was not checked in mly_ctxm. Its own assertions
  cover double allocation and double frees in simulation. The least loaded engine and the count of
  free cells are registers worked out a cycle ahead, and assertions compare them with the counts in
  every run as well as in the proof. Of mly_reasm only the range decision is
  proved, at positions up to 255. Its outputs `o_fin`, `o_insert`, `o_new_bytes`, `o_released`,
  `o_in_path` and `o_trimmed`, conflict marks and timestamps are not covered. The proof also found
  that a piece whose FIN sits one offset below a buffered range takes the FIN and leaves the range
  at the new `rcv_nxt`, where an acknowledgment releases such a range; the design document does not
  settle which is right. Across units, the stream checker of the top-level testbench checks in every
  top run that the records of each stream follow each other without hole or overlap.
- **Coverage.** `make coverage` was last run on the sources of the fourth landing before this one,
  so its figures are not of this RTL. `make coverage-ci` ran on this landing's sources. It leaves out six long top-level runs and the
  known failures, which write no database anyway, and every unit still reaches 90 % without them.
  The check now fails when any unit is below 90 %, where before only the total was checked.
  Verilator counts only procedural code and conditional operators as line and branch points, so
  continuous assigns are not measured, and runs that stop on `$fatal` or a time-out (the known
  failures, and `syn_flood` in that run) write no database. The unit run `host.4` sends commands of
  five to sixteen beats, and with it mly_host's lines and branches are all reached (78 and 18).
- **Random initial state.** Every run starts from random state (`make test`), and so do the
  top-level runs 97 to 104 with seeds of their own, which leave a flow's in-flight entry to drain
  with buffered data and then fill or evict it. The search for control state that decides progress
  and is not reset was made by a script over every `always_ff` and by reading, not by a proof. It
  found the two answer counters of the out-of-order write-back and record load, and FIFOs that
  showed a valid entry in reset. Two-state testbench variables (`int`, `bit`) start at zero. On the
  RTL before the fix, `random_filler` stops at the first edge on a RAM wrapper's address check, and
  in nine seeds with that check let through it passed, so the hang itself is shown by
  `random_evict` and by the out-of-order unit run `drain_fill`. `park_reorder +swap=50` (0.5 % of
  the segments swapped) passed before the park-memory change as well.
- **Testbench.** A top-level run stops after 200 errors (`+max_errors=N`). The credit returned in the
  first cycle after reset is checked only as offered, and no top-level run resets during an APB
  transfer. `overlap_attack` lets the block drop conflict events, which are checked against
  `CNT_EVT_DROP`. The host unit testbench reads the block's own drop decision (`drop` inside
  mly_host) to choose which events it expects, and compares the drops with the counter pulses of the
  same block, so in that testbench the rule for dropping events at a full queue is not checked
  against a model.
- **CI time.** The CI-time measurement above gave elab a chain of 13 minutes on one core, about 80 %
  of it Yosys's `check`. With this landing's engine the `check` of the flattened block grew past
  16 GB and was stopped, so the step across modules now finds loops with `scc` (84 s, 6.4 GB peak,
  on its own). Undriven and multiply driven nets are still found by `check` in each part (the engine
  alone and the rest), and across modules by slang and Verilator's lint, not by Yosys. A full
  `.ci/run` of this landing, in a fresh clone with an empty HOME on the 8-core machine with little
  else running, took 18 minutes: about 8 for the package installs, lint, elab and test (322 passed,
  4 failed, the 4 known failures), then `make coverage-ci`, `make mutants` (37 rows: 35 killed, 2
  waived) and `make formal` (9 of 9). A 2-core machine was not measured. From the CPU times we
  expect about 33 minutes there for lint, elab and test and about 35 for `make coverage-ci`, which
  leaves about 50 minutes of the 120-minute limit for the mutant rows and the proofs; the mutant rows
  were not timed. The top-level testbench is built at -O1, which
  gave the shortest build plus run. -O2 took 10.5 CPU-minutes to build cold against 7.6.
