# Wainfleet-HN home node slice

Wainfleet-HN is the directory home node slice of a 64-core coherent server SoC. One slice is the
home of one sixteenth of physical memory: every coherent request for its lines is ordered here,
looked up in the directory once, and answered from memory or by a forward to the owning cache.
It tracks 24,576 lines held in up to 16 private L2 caches, keeps 128 transactions in flight and
reaches memory through an AXI4 master with 256-bit data. Two variants are built from one RTL by
the `VARIANT` parameter of `wf_home`: SF keeps an inclusive snoop filter of 2,048 sets by
12 ways, and MD keeps the directory in memory with a 4,096-entry directory cache.

```
             REQ  RSP  DAT                                   SNP  RSP  DAT  retry
              |    |    |                                     ^    ^    ^    ^
        +-----v----v----v------+                        +-----+----+----+----+--+
        |  wf_fab_ingress      |----------------------->|  wf_fab_egress        |
        |  class queues, retry |  error responses       |  credits, arbitration |
        +--+---------+------+--+                        +--^------^----------^--+
           |req      |ack   |data                         |snoop |rsp/data  |beats
        +--v---------v--+   |    +---------------+     +--+------+---+      |
        |  wf_tracker   |<--+--->|  wf_data_buf  |<----| wf_snoop    |      |
        |  128 entries, |   |    |  128 slots    |-----+-------------+------+
        |  line chains  |   +--->|  4 banks      |<--+
        +--+-------^----+        +---------------+   |
    lookup |       | D3 result                        | R/W data
        +--v-------+----+                        +----+----------+
        |  wf_dir_pipe  |                        |  wf_mem_if    |<==> AXI4 master
        |  D0..D3, SRAM |                        |  64 reads,    |
        +---------------+                        |  write queue  |
                                                 +---------------+
        wf_regs / wf_ras <==> APB, interrupt
```

A request is captured at the REQ port, queued by class, and allocated a tracker entry in the
next cycle. The tracker chains it behind any unfinished request for the same line, so each line
has one transaction in progress and later ones are served in arrival order. A chain head that
reads issues a speculative AXI read at once and enters the four-stage directory pipeline. D3 is
the commit point: the directory row is rewritten there to the state the transaction leaves
behind, and the result drives the snoop engine (forwards first, then invalidations one per
cycle), the memory interface (drop or use the speculative read, write back dirty data) and the
tracker's response schedulers. The specifications are in `doc/`: `protocol.rst` (the
coherence protocol), `interface.rst` (ports, messages, AXI use, registers and reset) and
`design_review.rst` (the review findings and what covers each).

## Features

Built and tested in the SF variant:

- ReadShared and ReadUnique from the 16 caching agents against every directory state, with
  forwards to clean and dirty owners, dirty write-back on FwdShared, and multicast
  invalidations with the acknowledgement count carried to the requester
- Fabric ingress with three request classes and four retry classes (I/O reads apart from I/O
  writes), per-agent-and-class retry counts and round-robin credit grants with the granted
  tracker entry reserved. A Victim or coherent head without an entry waits 32 cycles before its
  RETRY_ACK, and a waiting coherent head goes ahead of a Victim head for the Victim's first four
  cycles. A retry pool holds at most four grants unspent, and a new request is admitted while its
  pool has more unclaimed entries than the grants it can still make. An I/O agent's reserve
  serves its writes only, granted resends are taken ahead of queued new requests, and grants go
  ahead of RETRY_ACKs on the retry path;
  outbound credit counters on SNP, RSP and DAT; wrong-slice requests answered with an error and
  logged
- Tracker of 128 entries with one allocation per cycle, line chains over unfinished entries,
  a second search port for line kills, class reservations and schedulers for memory reads,
  data responses and releases
- Directory pipeline over 8 banks of `fakeram7_256x256` (2,048 sets by 12 ways, the set index
  folded so that power-of-two strides spread over the banks), SECDED on
  every way and on the row metadata, a 4-row write queue with same-set bypass, the busy-way
  table, pseudo-LRU, parking with oldest-first replay (the parked lookups in a
  `fakeregfile_128x64` with five parity bits per row, and a lookup whose row fails the check
  issued again by the tracker, and a replay taking D0 only in a cycle that no chain head uses
  or after 128 cycles of waiting), correction write-back of single-bit errors and the 256-cycle
  init sweep
- Upgrade (won with UPG_ACK and the InvAck count, lost with UPG_FAIL) and clean and dirty
  Victims (from the owner with a data pull and one AXI write, from a sharer, and stale)
- The uncorrectable-error broadcast: after a double-bit directory error, and for later misses
  in the degraded set, every caching agent gets INV_WB and nothing is granted until all 16
  answer, with a dirty answer written back and memory read otherwise
- Eviction engine for full SF sets: pseudo-LRU victim among ways not busy, slot and held tracker
  entry reserved at D2, up to 16 evictions with INV_WB answers collected by target, dirty
  write-back or placeholder cancel, lookups of the victim line parked until the eviction is done
- Memory interface with speculative reads at allocation, 64 read slots, drops, read-after-write
  and write-after-write order per line, write combining and pending-write placeholders; the
  write queue's byte enables are kept in two `fakeregfile_64x64`, and a write whose two copies
  differ goes to memory with both W beats poisoned
- Data buffer of 128 slots in four banks of `fakeregfile_64x64`, byte-masked writes, per-byte
  parity, poison per beat that is cleared when a slot is allocated, and parity error injection;
  memory-side writes pass a one-cycle stage, and inbound DAT takes the banks the stage leaves
- APB registers: identification, control, status, per-class error logs with counts and
  interrupt enables, event counters (`sw/wf_home_regs.h`), and error injection into the
  directory rows, the park table, the data buffer, the I/O byte-enable store, the write queue's
  byte enables and (MD) the metadata path, the committed state, the metadata table's rows and
  the pending-write table's metadata rows
- Far atomics (add, swap, compare-and-swap, signed and unsigned min and max) on a 64-bit word,
  with an operand table of 16 rows and one operation started per cycle
- I/O reads, and full and partial I/O writes completed in each agent's `io_seq` order, linked
  into their line chains and committed in that order so that two agents cannot deadlock; the
  byte enables of pulled beats are kept per data buffer slot in a `fakeregfile_128x64`, so a
  write beyond the agent's window of eight keeps them too, with a parity bit per beat in flops
  beside it, and a partial write whose enables fail the check goes to memory with both W beats
  poisoned

Built and tested in the MD variant (every request type, with directed and random top-level
tests of the directory-cache writeback and the metadata errors):

- Directory cache of 512 sets by 8 ways over 8 banks of two `fakeram7_64x256` each (the SF
  array wrapper, row codec and pipeline stage modules with MD sizes), with the SF write queue,
  busy ways and parking, an 8-way pseudo-LRU tree, and a 64-cycle init sweep
- Directory state in memory as a 24-bit SECDED metadata word on RUSER and AWUSER; a miss waits
  for its own read's metadata and replays without parking, so a streaming miss reads its line
  once; a woken read head has the tracker issue its line read at its first pass, so it also
  reads once, and other heads without a read get a metadata-only read
- Provisional install: a fresh-line ReadShared, ReadUnique or I/O read whose line read is in
  flight takes its way at its first pass as if memory held the line in I, the tracker holds its
  data until the read's metadata confirms it, and only a word other than a clean I replays, so
  a stream of fresh-line reads costs one directory pass per line
- The metadata word of each pending write, SECDED-checked in a stage before AW (`INJECT.PWT_META`):
  a single-bit error is corrected, and a double-bit error goes to memory as read
- Per-entry metadata and the requests of waiting lookups in two `fakeregfile_128x64`, read in
  the cycle before their use, with five parity bits per row: a failed state row takes the
  broadcast flow, and a waiting lookup whose row fails is issued again by the tracker
- The state each tracker entry committed, kept SECDED-coded in the memory interface for its
  data write: a single-bit error is corrected, and a double-bit error goes to memory as read
- Metadata error injection (`INJECT.META`, and `INJECT.DMETA` and `INJECT.WAIT` for the
  metadata table's rows) and an EVICT count of dirty victims written back
- Writeback queue of 64 dirty victims held until B, with one retry, a holders-unknown table of
  8 lines and a sticky overflow flag; metadata errors take the broadcast flow
- A data write that leaves its line in I (a dirty Victim from the owner, an atomic, an I/O
  write) is the only record of that state in memory, so after an error response it is sent once
  more as a metadata-only write, and a second failure puts its line in the holders-unknown table

## Using it

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the SF and MD builds (`rtl/wf_sf.f`, `rtl/wf_md.f`, with the bound checkers of `rtl/wf_chk.f`); waivers with their reasons are in `rtl/lint.vlt` |
| `make elab` | Yosys reads each variant and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | Unit testbenches (`dv/unit/`), the reference model's self-test, then every top-level test of `dv/tests/tests.list`, spread over the cores; an `@skip` line in the list skips a variant and prints its reason |
| `make targets` | The four performance targets, each a top-level test that fails when missed |
| `make coverage` | Line and branch coverage of `rtl/` and the cover bins of the test plan, merged from the data that the last `make test` left in `build/`; fails below 90% of lines or branches or on a bin not hit, exclusions with their reasons in `dv/coverage/waivers.tsv` |
| `make mutants` | The planted faults of `dv/mutants/mutants.tsv` (deliberate test bugs) for the units listed in `dv/mutants/units.ci`, each applied to a copy of the RTL and run against its test, and the eqy proofs of the rows whose test is `<unit>:eqy` |
| `make formal` | SymbiYosys proofs of `formal/*.sby` on single modules at small sizes (`doc/formal.rst`); any result other than a pass fails |
| `make model` | The Murphi models of the protocol and the directory pipeline with rumur (outside CI) |
| `make ci` | What `.ci/run` runs: lint, elab, test, coverage, formal and mutants, side by side |
| `make ci-times` | The parts of `make ci` one after another, with the wall and CPU time of each (and of each top-level build step and test set) in `build/ci-times/table.txt`; run it under `taskset` to see a smaller machine |
| `make synth` | Synthesis of the full-size SF and MD slices unit by unit in the flow's synthesis step (`syn/config.mk`, `syn/wf_home.sdc`), the units joined into `wf_home`, timing before placement at both corners, and cell, flop and macro counts per unit (outside CI) |
| `make synth-units` | The same for each unit alone, with `SYNTH_VARIANT=sf` or `md` |
| `make pnr` | Place and route of each unit in the OpenROAD flow from the same config and SDC, a sign-off check of each routed unit, and the checks on a synthesized netlist (outside CI) |
| `make lint-small`, `make elab-small` | `make lint` and `make elab` on the small configuration (`rtl/cfg/wf_sf_small.f`, `rtl/cfg/wf_md_small.f`) |
| `make test-small` | `make lint-small`, then the top-level tests of `dv/tests/small.list` on both variants built at the small configuration, in `build/top_small/` (outside CI) |

The sizes that scale with the entries (tracker entries and pool reserves, read slots, write
queue, pending writes, eviction slots and MD writebacks) come from the configuration package
`wf_cfg_pkg`, which the file list picks, and `wf_pkg` derives every width from them. The
file lists in `rtl/` read the full size. Those in `rtl/cfg/` read a small configuration with
16 tracker entries (2 reserved for Victims, 2 for each I/O agent and 2 for evictions), 8 read slots, 4 write-queue entries, 8 pending writes, 4 eviction slots and
8 MD writebacks, which we use to take the large units through layout. The interface document
(section Configuration) lists the parameters and the rules that `wf_home` checks when it is
elaborated. `WF_CONFIG=small` selects the small configuration in `dv/run_tests.sh`,
`make synth` and `syn/pnr.mk`, and the synthesis and layout runs carry `_small` in their names.

A testbench is built once per run and variant, with Verilator's line coverage on, and each test
writes its own coverage data, so `make coverage` needs no second run of the tests. The two variants
build side by side. `dv/build_tb.sh` recompiles only the C++ files that
changed since the last build in the same folder. The mutants cannot use that, because a changed
line alters the header that every generated file includes, so `dv/mutants/run.sh` builds one
copy of each unit's testbench with all of that unit's rows behind plusarg switches, without
coverage and at `-O1`. The product RTL has no switch; each copy must pass its unit's test with
no row switched on before any of its kills counts.

`make synth` needs `FLOW_HOME`, takes `NUM_CORES`, `SYNTH_VARIANTS` and `SYNTH_JOBS` (runs at a
time, 4 by default), and leaves its reports in `build/synth/reports/asap7/wf_home_<variant>/base/`
(`synth_sta_*.rpt` for the paths, `synth_units.txt` for the counts). It builds the slice bottom up.
Every unit is synthesized alone in the flow's synthesis step, from the same configuration and with
ABC's speed script, and the units of both variants run in parallel. A unit without a `VARIANT`
parameter elaborates the same in both variants, so its one netlist (named after SF) serves both.
`wf_home` itself is then synthesized with every unit as a black box, which leaves the reset
synchronizer, a few gates and the unit instances, and the flow joins that netlist with the unit
netlists (`SYNTH_NETLIST_FILES`) into the `wf_home` run that the timing reads. The unit runs
overlap instead of adding up, paths between units are timed through the joined netlist, and the
counts per unit come from its instance names. Logic is not optimized across the units' ports. The
join stops on a module defined twice, a missing unit or a port whose width differs between the
slice and the unit, so a unit run must get the parameters that `wf_home` gives it (`syn/config.mk`
reads the number of error sources of `wf_regs` from `wf_home`).

The mutant table holds the 30 rows drawn across the units, split by the testbench that runs them
(fabric 6, memory interface 11, directory pipeline 7 with one of them in `wf_evict`, tracker 4, MD
pipeline 1 and top level 1), and one row for each unit that landed later (`wf_atomic`, `wf_io_order`,
`wf_dcache_wb` and `wf_dir_pipe_md`), drawn over its file alone with
`dv/mutants/draw.sh 1 <seed> <file>` before any run. Rows leave only when they do not build or
their line is gone, and a replacement is drawn for each.

The tools are Verilator 5.052, slang, Yosys with its slang front end, eqy with SymbiYosys for the
mutant proofs, the OpenROAD flow for `make synth`, and, for `make model`, rumur from Debian's
`rumur` package. `make elab` reads the ASAP7 macro libraries from
`$FLOW_HOME`.

### CI time

`.ci/run` has to finish within 30 minutes on eight cores and 90 on two. The testbenches are
compiled at -O1 in files of 20,000 statements, with the test sequences' large coroutine files at
-O0, the tasks of each formal job run side by side, the read-ordering proof starts beside the
top-level tests, and the fabric and tracker mutant runs stop at their first failed test
(*Verification*, section "Continuous integration").

The last full runs (`HOME=$(mktemp -d) taskset -c 2-7 bash .ci/run` and, started beside it,
the same with `taskset -c 0,1`, each on a clean clone of this tree before these run records were
written into the README and the documents) took 796 s (13.3 minutes) of wall time and 76 minutes
of user and system time on six cores, and 2,250 s (37.5 minutes) and 74 minutes on two. Each ran
339 top-level tests (337 passed, 2 known misses), passed every unit testbench, the reference
model's self-test, coverage (lines 94.5%, branches 99.0%, 385 of 385 cover bins not excluded), all
33 mutants (eqy proves one more equivalent) and all 24 formal tasks.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | The slice (`wf_home`), one module per file, the full-size configuration package, file lists per variant, bound checkers; `rtl/cfg/` holds the small configuration and its file lists |
| `dv/tb/` | Top-level testbench: caching and I/O agents, fabric model, AXI memory, APB driver, reference model, monitor and coverage |
| `dv/unit/` | Unit testbenches of the tracker, directory pipeline, memory interface with data buffer, fabric units with the snoop engine, data buffer poison and injection, registers, SECDED, atomics unit with data buffer and I/O ordering |
| `dv/tests/` | Test list, the list of tests run at the small configuration, and the case files the tests read |
| `dv/mutants/` | Mutant table, draw and run scripts |
| `dv/coverage/` | Coverage scope, exclusions and the merge and report script |
| `dv/gate/` | Checks on a synthesized netlist: reset from X in Icarus, and unit and top-level tests with one unit replaced by its netlist |
| `formal/` | Proof harnesses and SymbiYosys jobs |
| `model/` | Murphi models |
| `doc/` | Protocol, interface, design review, the test plan (`verification.rst`) and the formal proofs (`formal.rst`) |
| `syn/` | Elaboration check, OpenROAD flow configuration, timing constraints, place and route and its sign-off check |
| `sw/` | Register header |

## Measured results

Each figure comes from a top-level test that fails when its target is missed; `make targets`
runs them and prints the measurements.

| Target (requirement) | SF | MD | Test |
| --- | --- | --- | --- |
| AXI read of an uncached line within 3 cycles of acceptance | 3 cycles | 3 cycles | `target_ar_latency` |
| Forward for a line modified elsewhere within 6 cycles of acceptance | 6 cycles | 6 cycles on a directory-cache hit | `target_fwd_latency` |
| Outbound data channel at least 95% busy with 64 reads in flight and 100-cycle memory | 100% of 3,000 cycles | 100% of 3,000 cycles | `target_dat_busy` |
| 16 agents contending for ownership of one line: at most one retry, completion within 16 services | 0 retries, 15 services | 0 retries, 15 services | `target_contention` |
| The same with the tracker kept full, services counted from the send that is accepted | 1 retry at most, 15 services | 1 retry at most, 15 services | `target_contention_retry` |
| AXI read within 3 cycles while misses in full sets create evictions | 3 cycles | | `target_ar_latency_evict` |
| Stream in which every request evicts a clean single holder: inbound RSP at least 95% busy and one request accepted per cycle, while the shared tracker entries last | RSP 100.0% of 128 cycles, 120 of 120 accepted one per cycle, 0.66 lookups and 0.66 evictions per cycle | | `target_evict_rate` |
| The same with Modified holders: inbound DAT at least 95% busy while the shared tracker entries last | DAT 96.1% of 128 cycles, 120 of 120 accepted one per cycle, 0.48 lookups and 0.47 evictions per cycle | | `target_evict_rate_dirty` |
| The clean stream with a hit between misses: every hit looked up as many cycles after its REQ as on an idle slice, RSP at least 95% busy while the shared tracker entries last | 60 of 60 hits on time (6 cycles), RSP 100.0% of 128 cycles, 41 of 60 misses parked | | `target_evict_rate_mixed` |
| AXI read within 3 cycles on directory-cache misses that each write a dirty entry back | | 3 cycles | `target_ar_latency_miss` |
| Forward on a directory-cache miss, owner known only from the metadata, 100-cycle memory | | 112 cycles (missed) | `target_fwd_latency_miss` |
| Outbound data channel at least 95% busy with the directory cache full of dirty entries | | 100% of 3,000 cycles, 1,500 installs and 1,500 writebacks | `target_dat_busy_dirty` |
| Reads at an 8 KB stride (one directory bank without the bank fold), accepted and looked up one per cycle | 1.00 accepted, 1.00 looked up per cycle | 1.00 accepted, 1.00 looked up, 1.00 directory passes (the DIR_PASS event counter) and 1.00 AXI reads per cycle | `stride_8k` |
| Outbound data channel at least 95% busy with 64 reads in flight while dirty Victims stream one every two cycles, and AXI W carrying at least 0.475 lines per cycle | 97.7% and 0.481 lines per cycle | 96.9% and 0.485 lines per cycle | `target_dat_busy_wb` |
| Reads of fresh lines and dirty Victims with the directory cache thrashing, victim lines and eight fills a set in the 160 read sets, every message after 1 cycle (MD: each line also costs a metadata-only read and write): the busier of AXI R and W at least 95% busy | R 100.0% and W 98.6%, 0.496 lines read and 0.493 written per cycle | R 91.8% and W 81.0%, 0.331 lines read and 0.240 written, 0.252 metadata-only reads and 0.342 metadata-only writes per cycle (missed) | `target_thrash_rate` |
| The same reads and Victims with victim lines and fills in sets 0 to 255 and reads in sets 200 to 359, of which 104 start empty, retry-path messages after 1 to 4 cycles and granted resends 0 to 6 cycles after their grant | R 100.0% and W 99.7%, 1.000 requests accepted per cycle, no retry | R 95.6% and W 64.8%, 0.610 requests accepted per cycle, no retry | `target_thrash_retry` |
| The placement of `target_thrash_retry` with the agents spending their REQ credits on new requests ahead of granted resends, REQ delivered at once and other messages after 1 or 2 cycles | R 100.0% and W 99.6%, no retry | R 95.2% and W 65.3%, 0.608 requests accepted per cycle, 107.4 tracker entries in use, no retry | `target_thrash_newfirst` |
| The placement of `target_thrash_retry` with granted resends first and every message after 2 cycles | R 100.0% and W 99.7%, no retry | R 95.5% and W 64.6%, 0.610 requests accepted per cycle, 107.4 tracker entries in use, no retry | `target_thrash_resendfirst` |
| Requests that take no way accepted and looked up one per cycle while evictions run in their sets | 1.00 accepted and 1.00 looked up per cycle, all 540 hits looked up without delay | | `target_evict_unrelated` |

The three eviction streams (`target_evict_rate`, `target_evict_rate_dirty` and
`target_evict_rate_mixed`) send 120 ReadShared requests, one per cycle, each from the next caching
agent. Memory answers reads after 10 cycles, and the agents answer snoops with no added delay. The
128-cycle window opens 24 cycles after the stream's first D3 result. A parked miss holds a shared
tracker entry, and an eviction takes a shared entry only when its 4 reserved ones are in use and
at least 3 shared ones are unclaimed. Once parked misses have taken the shared entries, the
evictions are left with their reserved entries and the bounding channel falls below 95%, even
though requests are still accepted one per cycle.

In `target_evict_unrelated` the REQ port carries one request in every cycle for 600 cycles. One in
ten is a ReadShared that misses in one of 16 full sets, which keeps about 8 evictions in flight
(12 at the peak), and the others are hits in those sets (forwarded ReadShared, ReadShared of a
shared line, clean Victims and Upgrades), 96% of them sent to a set with an eviction in flight and
never two within four cycles to one directory bank. Every hit must be looked up as many cycles after its
REQ as a lone hit on the idle slice. The same stream with no misses passes (1.00 accepted and looked up per cycle).

The eviction-rate and stride tests count a request as looked up at the first D3 result of its
tracker entry. In MD a provisional result whose metadata is not a clean I is replayed, and the
replay's result is left out, so each request counts once.

In `target_dat_busy_wb` every caching agent first takes 128 lines Modified. Each agent then keeps
five reads of fresh lines open, with its own Victims not counted, so the agents ask for 80 reads
at once, and together they issue a VICTIM_DIRTY every two cycles. Memory answers reads after 100
cycles. Over a 3,000-cycle window DAT toward the agents must be valid in 95% of cycles and AXI W
must carry 0.475 lines per cycle. The test also fails when the agents asked for fewer than 64
reads at any cycle of the window or issued fewer than 1,499 Victims in it, because the figures
would then measure the stimulus rather than the slice. It prints the cycle counters of
`dv/tb/wf_tb_bw_counters.sv` for the window as MEASURE lines. Several of them read memory-interface
internals by name (the read slots' states, the write-queue, pending-write and MD writeback
counts in `u_pwt`, and the writes in `u_pwt` held for the B of their line's issued write), and
the directory passes come from the DIR_PASS event. Both variants were run with B 100 cycles
after a write's last W beat (`knob_axi_b_lat`).

The counters count RETRY_ACK and CREDIT_GRANT in all four retry classes, and `retry_window_io`
checks them against the agents. In its window the caching agents' reads take every shared
tracker entry and keep it while the fabric holds their COMP_ACKs, so eight I/O reads and four
coherent reads sent then are each retried once, and all are served once the entries are
released. The counts of each class must equal what the agents took, as their request records
and the I/O agents' own counts of retry-path messages give it.

Memory read data (R) and pulled Victim data each need a data buffer bank in almost every cycle,
and with random slots they often want the same one of the four banks. A memory-side write waits
one cycle in a stage and keeps its bank, and the inbound DAT sink writes any checked beat whose
bank the stage leaves free, so neither writer loses a cycle to the other (the row of refused
buffer writes below). Both columns come from
the test list's seed 1.

| Counter over the window | SF | MD |
| --- | --- | --- |
| REQ accepted, Victim and coherent class | 0.488 and 0.481 per cycle | 0.490 and 0.480 per cycle |
| RETRY_ACK, Victim and coherent class | 0 and 0 | 0 and 0 |
| CREDIT_GRANT, Victim and coherent class | 0 and 0 | 0 and 0 |
| Tracker shared pool in use | mean 103.1 of 104, max 104 | mean 103.1 of 104, max 104 |
| Tracker entries held by reads and by Victims | mean 63.0 and 44.0 | mean 60.9 and 46.1 |
| Directory pipeline passes | 0.975 per cycle | 0.987 per cycle |
| Inbound DAT beats | 0.973 per cycle | 0.986 per cycle |
| Data buffer writes refused for a bank, R and inbound DAT | 0 and 0 cycles | 0 and 0 cycles |
| Data buffer reads lost to a bank conflict or the staged write, outbound DAT and W | 23 and 22 cycles | 33 and 33 cycles |
| Reads waiting behind a pending write or placeholder | 0 | 0 |
| Write queue and pending writes | mean 7.1 (max 14) and mean 56.6 (max 64) | mean 8.5 (max 13) and mean 58.3 (max 64) |
| Writes held for the B of their line's issued write | mean 0.5, max 1 | mean 0.5, max 1 |
| MD metadata writebacks pending | | mean 0.0, max 0 |
| Tracker write requests waiting for the memory interface | 95 cycles | 205 cycles |
| AR, R beats, AW, W beats and B | 0.483, 0.975, 0.483, 0.963 and 0.481 per cycle | 0.479, 0.965, 0.488, 0.971 and 0.482 per cycle |
| Outbound DAT waiting for a credit | 0 cycles | 0 cycles |

In MD a fresh-line read takes one directory pass and is confirmed by its metadata, so the
pipeline carries 0.987 passes per cycle, and no request is retried in the window, because a head
without an entry waits for one.

The MD tests (`__md` names) run on the MD build. The rows shared with SF measure the hit path,
because their lines stay cached after the first miss. The `_miss` and `_dirty` rows measure
directory-cache misses: each probe of `target_ar_latency_miss` installs into a set of eight
dirty entries, `target_fwd_latency_miss` reads a Modified line whose entry was written back, and
`target_dat_busy_dirty` measures after 4,352 installs, when every set is full of dirty entries.
The RAS, poison, retry and directory-error tests also run on MD with the outcomes the
specification gives MD, where a read error or a bad metadata word on a read that supplies a
line's state takes the broadcast flow. Every other SF test has an MD row as well, except the
tests of the SF eviction engine, which MD does not have (*Verification*, section "Tests"); the
`md_writeback_*`, `md_park_all_busy`, `md_early_ended_read` and `random_md_*` tests take their
place.

Timing before placement comes from `make synth` (`syn/synth.mk`), with ABC's speed script, run
whole (every unit, the glue and the join) on this tree's RTL with two unit runs at a time
(`SYNTH_JOBS=2 NUM_CORES=1`) beside other synthesis and test runs.

| Build | Cells | Flops | Macros | Worst setup slack WC | Endpoints below zero WC | Worst setup slack BC | Worst hold BC, ideal clocks |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `wf_home`, SF | 639,719 | 70,584 | 48 | +112.2 ps | 0 | +1,320.2 ps | -51.9 ps |
| `wf_home`, MD | 671,363 | 76,879 | 44 | +128.2 ps | 0 | +1,305.9 ps | -51.9 ps |

Both variants meet 2.5 ns at the slow corner before placement. The worst paths run from the read
pointer of the ingress's Victim queue, through the pick of the class head that may go (the hold,
the admission flags and the Victim's yield), into the tracker's staged release pick (+112.2 ps in
SF, +128.2 ps in MD), and 783 endpoints of SF and 373 of MD are within 250 ps. Hold is repaired
after clock-tree synthesis; the -51.9 ps paths end at register-file macro pins with ideal
clocks.

The unit counts below come from this run.

| Unit (instance) | SF cells | SF flops | MD cells | MD flops |
| --- | --- | --- | --- | --- |
| `u_tracker` | 223,080 | 18,614 | 222,212 | 18,614 |
| `u_mem_if` | 140,874 | 15,740 | 160,044 | 18,374 |
| `u_dir_pipe` | 77,676 | 9,546 | 99,715 | 14,319 |
| `u_snoop` | 72,198 | 9,444 | 72,198 | 9,444 |
| `u_ingress` | 41,412 | 7,171 | 41,412 | 7,171 |
| `u_atomic` | 22,413 | 3,974 | 22,413 | 3,974 |
| `u_regs` | 21,632 | 2,208 | 22,426 | 2,214 |
| `u_data_buf` | 17,338 | 607 | 17,338 | 607 |
| `u_evict` (SF) | 9,478 | 1,114 | | |
| `u_io_order` | 6,738 | 815 | 6,738 | 815 |
| `u_egress` | 6,844 | 1,301 | 6,844 | 1,301 |

The flop counts per unit leave out the register-file macros, which the totals count.

The unit runs of `make synth` overlap, so a variant takes about as long as its largest unit. In
this run each tracker took about 31 minutes and the join and the timing of each variant about 19
minutes, 50 minutes in all.

### Small configuration

`make test-small` builds both variants at the small configuration (16 tracker entries) and runs
the 76 tests of `dv/tests/small.list`. `make lint-small` and `make elab-small` are clean, and
all 76 tests pass.

`make synth WF_CONFIG=small` synthesizes the whole small slice with its macros. On this tree's RTL
both variants meet 2.5 ns before placement, each with +363.6 ps at WC on a path from the data
buffer's stage into its poison flops. At about 250,000 cells the small slice is four times the
60,000 cells that route whole here, so it is not laid out whole (see Place and route). The run
took about 8 minutes with two unit runs at a time (`SYNTH_JOBS=2 NUM_CORES=1`) beside other work.

| Build | Cells | Flops | Macros | Worst setup slack WC | Endpoints below zero WC | Worst setup slack BC | Worst hold BC, ideal clocks |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `wf_home`, SF, small | 252,067 | 32,896 | 48 | +363.6 ps | 0 | +1,260.1 ps | -51.9 ps |
| `wf_home`, MD, small | 249,147 | 33,195 | 44 | +363.6 ps | 0 | +1,266.9 ps | -51.9 ps |

| Unit (instance) | SF cells | SF flops | MD cells | MD flops |
| --- | --- | --- | --- | --- |
| `u_dir_pipe` | 43,778 | 4,871 | 40,591 | 5,019 |
| `u_ingress` | 41,289 | 7,130 | 41,289 | 7,130 |
| `u_mem_if` | 32,714 | 4,773 | 34,441 | 5,192 |
| `u_snoop` | 30,752 | 5,133 | 30,752 | 5,133 |
| `u_tracker` | 32,831 | 2,673 | 32,897 | 2,673 |
| `u_atomic` | 24,430 | 3,908 | 24,430 | 3,908 |
| `u_regs` | 20,833 | 2,208 | 21,651 | 2,214 |
| `u_data_buf` | 14,425 | 365 | 14,425 | 365 |
| `u_egress` | 6,779 | 1,277 | 6,779 | 1,277 |
| `u_evict` (SF) | 2,331 | 270 | | |
| `u_io_order` | 1,869 | 238 | 1,869 | 238 |

Only the tables that scale with the entries shrink. The SF directory pipeline keeps its
directory RAMs, their checks and its write queue at the full size, so at 43,778 cells it stays
above the 40,000 that `make pnr` lays out.

### Place and route

The full SF slice (about 400,000 cells and 44 macros) is far larger than what routes on one of
our machines, so `make pnr` takes the slice unit by unit. Each unit of `PNR_UNITS` (the units of
`make synth-units`, smallest first) is synthesized alone from `syn/config.mk` and
`syn/wf_home.sdc`, the same files as `make synth`, and a unit under 40,000 cells then runs through
the stock flow to `finish` at 2.5 ns.

Every port but the clock has a maximum delay of 30% of the period and a minimum delay of 5% (125
ps), the budgets of `wf_home` at the SoC boundary. A unit run keeps them on the pins that `wf_home`
wires straight to its own ports: the fabric ports of `wf_fab_ingress` and `wf_fab_egress`, the AXI
ports of `wf_mem_if`, the APB ports and `home_irq` of `wf_regs`, and `slice_id` of both
`wf_fab_ingress` and `wf_regs`. `syn/wf_home.sdc` lists them by name pattern for each unit and stops
with an error if a pattern matches no port or a port of the wrong direction, so a renamed port must
be listed again there. Every other input of a unit comes from a flop of another unit on the slice's
clock tree, which sees the clock one insertion delay after the edge (170 to 280 ps in the units laid
out here), so its minimum input delay is 150 ps later, at 275 ps. Without that credit, hold repair
after clock-tree synthesis buffered every input bit of `wf_regs` and `wf_data_buf` against a launch
at an ideal edge and stopped at the flow's buffer limit.

The credit is only sound if the driving unit delivers it, so every output that feeds another
unit must arrive at least 275 ps after the edge. Its minimum output delay is -225 ps, because
the hold check of an output adds the 50 ps clock uncertainty, and the receiving unit's check
already carries the uncertainty for the same path. For example, `egr_snp_ready` of
`wf_fab_egress` is held to 275 ps while `home_fab_snp_valid`, which leaves the slice, keeps the
125 ps minimum output delay. A unit's `rst_n` is the output of the slice's reset synchronizer,
so it is timed like any other unit-facing input and keeps its recovery and removal checks. Only
in `wf_home`, where `rst_n` enters the synchronizer, is it a false path.

`syn/pnr_check.tcl` then reads the final database with the flow's RC extraction and passes the
unit only if every net with two or more pins is routed, the detailed router left no DRC
violation, every input has a delay and every endpoint is constrained, and setup, hold, recovery
and removal slack are all at least zero at WC and at BC. Its figures go to
`build/pnr/reports/asap7/<unit>_sf/base/pnr_summary.txt`, with the worst paths next to them.
`make pnr PNR_UNITS=wf_fab_egress` runs one unit, and `NUM_CORES` (2 by default) sets the
flow's threads. With two threads on a shared, busy machine `wf_fab_egress` took 87 minutes
to the sign-off check, 57 of them in detailed routing with one pass of the hold repair below.

Hold is repaired to 2 ps above zero (`HOLD_SLACK_MARGIN`) after clock-tree synthesis and after
global routing, both times on estimated parasitics. A larger margin does not help, because about
a thousand register paths of `wf_fab_egress` sit within 5 ps of zero under the 50 ps clock
uncertainty, and a 5 ps margin runs into the flow's limit on inserted buffers. Extraction after
detailed routing takes some of the margin back, most of all on the long hold-buffer chains that
hold the outputs to other units at 275 ps. The flow therefore runs `syn/route_hold.tcl` after
detailed routing (`POST_DETAIL_ROUTE_TCL`). It extracts the routed unit with the same rules as
the sign-off check, repairs hold again to `WF_ROUTE_HOLD_MARGIN` (2 ps, 5 ps in `wf_evict`),
legalizes the new buffers with every other cell held in place, and runs the detailed router
again. The repair sees a net that one of its buffers splits with the parasitics of the whole
net, which overstates its delay, so the script extracts again after each reroute and repeats,
up to `WF_ROUTE_HOLD_PASSES` passes (three, four in `wf_evict`), while any hold check is
negative. Each pass reroutes the whole unit and costs about as much time as the first routing.

Three passes were enough for `wf_fab_egress`, `wf_io_order` and `wf_regs`. In `wf_fab_egress`
the first pass found 313 endpoints below 2 ps (worst -27.6 ps) and inserted 367 buffers, the
second found -2.1 ps after the reroute and inserted 9, and the third extraction found no
negative hold slack. At a 2 ps margin `wf_evict` came out of its third pass at -0.9 ps on the
output `evc_dir_free[1]`, so it repairs to 5 ps. Its first pass then found -28.7 ps and inserted
934 buffers, the second found -4.5 ps and inserted 32, and the third found no negative slack.

A unit above 40,000 cells at the full size is synthesized again at the small configuration
(`WF_CONFIG=small`, see Using it) and laid out at that size, under the name
`<unit>_<variant>_small`. The first line of its summary names the configuration it took. A unit
still above the limit at the small size stops after synthesis and counts as failed. Only the
tables that scale with the entries shrink; the directory RAMs, queues and other fixed structures
keep their full size.

Each laid-out row below comes from the target in its last column, with `NUM_CORES=2` and one
unit per run, two or three runs at a time on a machine shared with test builds and a synthesis
run, and its slacks are the worst at each corner after extraction. Every laid-out row was run
with the constraints above on this tree's RTL of that unit. The rows of the units taken at the
small size give the cells after synthesis at both sizes.

| Unit | Cells after synthesis | Taken | Standard cells after layout | Routed nets | Router DRC | Setup WC | Hold WC | Setup BC | Hold BC | Run time | Result | Target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `wf_fab_egress` | 6,844 | whole | 7,835 | 8,201 of 8,201 | 0 | +481.6 ps | +31.8 ps | +744.4 ps | +0.8 ps | 147 minutes | pass | `make -f syn/pnr.mk pnr-one` |
| `wf_io_order` | 6,739 (one `fakeregfile_128x64`) | whole | 8,901 | 9,049 of 9,049 | 0 | +99.7 ps | +54.7 ps | +530.0 ps | +1.6 ps | 182 minutes | pass | `make -f syn/pnr.mk pnr-one` |
| `wf_evict` | 9,478 | whole | 12,061 | 12,175 of 12,175 | 0 | +84.7 ps | +32.4 ps | +591.8 ps | +5.0 ps | 66 minutes | pass | `make -f syn/pnr.mk pnr-one` |
| `wf_regs` | 21,632 in SF | whole | 25,334 | 26,476 of 26,476 | 0 | +860.6 ps | +47.6 ps | +1,328.4 ps | +2.0 ps | 329 minutes | pass | `make -f syn/pnr.mk pnr-one` |
| `wf_data_buf` | 17,358 (20 `fakeregfile_64x64`) | whole | 23,608 | 25,349 of 25,349 | 0 | +372.2 ps | +55.4 ps | +690.6 ps | +2.1 ps | 108 minutes | pass | `make -f syn/pnr.mk pnr-one` |
| `wf_atomic` | 22,413 | whole | 27,456 | 28,471 of 28,471 | 0 | +113.7 ps | +32.5 ps | +557.3 ps | +0.5 ps | 119 minutes | pass | `make -f syn/pnr.mk pnr-one` |
| `wf_fab_ingress` | 41,412; 41,289 small | | | | | | | | | | above the limit at the small size | `make -f syn/pnr.mk pnr-one` |
| `wf_tracker` | 223,080; 32,831 small | small | | | | | | | | | not run | `make synth WF_CONFIG=small` |
| `wf_snoop` | 72,198; 30,752 small | small | | | | | | | | | not run | `make synth WF_CONFIG=small` |
| `wf_mem_if` | 140,874; 32,714 small | small | | | | | | | | | not run | `make synth WF_CONFIG=small` |
| `wf_dir_pipe` | 77,676; 43,778 small | | | | | | | | | | above the limit at the small size | `make synth WF_CONFIG=small` |

Clock-tree synthesis inserted 241 hold buffers in `wf_fab_egress`, 1,004 in `wf_io_order`,
1,320 in `wf_evict`, 1,411 in `wf_regs`, 2,489 in `wf_atomic` and 4,053 in `wf_data_buf`. In
`wf_fab_egress` and `wf_evict` the endpoints are almost all outputs to other units (376 bits in
`wf_evict`), whose flops launch about 120 ps after the edge at BC, so each bit needs a chain of
hold buffers to reach 275 ps. The repair after routing took two passes in `wf_data_buf` (102
buffers) and three in `wf_atomic` (1,340 and 159 buffers). `wf_data_buf` needs
`CORE_UTILIZATION=25`, which `syn/config.mk` sets for it, because at 35% its 20 macros split the
rows so finely that detailed placement found no site for four clock buffers. Its detailed router
peaked at 13.4 GB, and `wf_atomic`'s at 9.2 GB. The first routing of `wf_data_buf` was ended by
the kernel at 11.1 GB beside the `wf_atomic` run, and its row gives the run resumed from the
global route alone. `wf_fab_ingress` has 41,289 cells at the small size, above the limit. The
units marked not run have not been through layout. A 32-entry tracker (with the
I/O reserves of the full size) gave 58,582 cells, still above the limit, so the small
configuration has 16 entries.

Before placement these units meet 2.5 ns on these constraints, each with this tree's RTL
(`make -f syn/synth.mk synth-one SYNTH_TOP=<unit> SYNTH_VARIANT=sf`):

| Unit | Cells | Worst setup slack WC | Worst setup slack BC | Endpoints below zero WC |
| --- | --- | --- | --- | --- |
| `wf_fab_egress` | 6,844 | +739.3 ps | +845.5 ps | 0 |
| `wf_evict` | 9,478 | +478.0 ps | +731.3 ps | 0 |
| `wf_regs` | 21,632 | +992.0 ps | +1,359.4 ps | 0 |
| `wf_io_order` | 6,738 | +429.6 ps | +704.2 ps | 0 |
| `wf_fab_ingress` | 41,412 | +206.3 ps | +586.2 ps | 0 |

`wf_tracker` alone (223,080 cells, the same command) misses by 423.1 ps at WC on 64 endpoints,
all on the path from the input `atm_trk_room` through the allocation pick to the output
`trk_atm_alloc`. A unit run gives that path only 1,000 ps, because its input and output each
take 30% of the period, while in `wf_home` the path starts at the flop behind `atm_trk_room` in
`wf_atomic` and ends at that unit's row flops, and the joined timing above meets 2.5 ns.

The same run also checks a synthesized netlist. `dv/gate/xreset.sh` simulates the synthesized
`wf_fab_egress` in Icarus on the ASAP7 cell models, starting with every flop at X, payload inputs
at X and `rst_n` low before the first clock edge. All nine valid and ready outputs must be known
in reset and in each of the 64 cycles after it, while credits and the buffer's read-ready toggle
at random. `dv/gate/unit_tb.sh` runs the fabric unit testbench in Verilator with `wf_fab_egress`
replaced by the same netlist (its bound checker is left out, because it reads internal signals),
and `dv/gate/top_test.sh` does the same in the top-level SF testbench for the tests of
`PNR_GATE_TESTS` (`random_small` by default).

All pass on the synthesized `wf_fab_egress` of this tree (`make -f syn/pnr.mk pnr-gate`): 66 of
66 checks of the control outputs in Icarus, `fabric: 33 passed, 0 failed`, and the top-level test
`random_small`. With `rst_n` held high from the start the Icarus check fails as it
should, with the outputs at X. No test has run on the flat netlist of the whole slice, because
its synthesis takes about three hours.

## Known issues

Every item is one line and its reason. A top-level test whose name opens an item may fail
without failing `make test`.

- `target_thrash_rate__md`: with the directory cache thrashing (dirty Victims every two cycles and fresh reads in 160 sets whose entries were all evicted, with the victim lines and eight fills a set in those 160 sets and every message after 1 cycle, so that every read installs over a dirty entry), AXI R is 91.8% and W 81.0% busy against 95% (0.331 lines read and 0.240 written, 0.252 metadata-only reads and 0.342 metadata-only writes per cycle, no RETRY_ACK, `make targets`). The tracker entries are the limit: requests hold 107.4 of the 108 entries that caching agents may use, Victims 66.0 of them for about 268 cycles each and reads 41.4 for about 127 (0.246 Victims and 0.325 reads accepted per cycle). A Victim waits for the 16-entry write queue, which holds 13.3 writes on average and refuses the tracker in 57% of cycles while 53.1 metadata writebacks are pending, so the write path holds the Victims' entries, and R would need about 0.35 lines read per cycle (a line read and a metadata-only read each) to reach 95%. SF carries the same stimulus at 100% R.
- In MD the thrashing streams with their own retry timing and with either order of credit use (`target_thrash_retry__md`, `target_thrash_newfirst__md` and `target_thrash_resendfirst__md`) reach the 95% target on R (95.6%, 95.2% and 95.5%, with little margin, `make targets`) only because most of their reads install into free ways: their fills leave sets 0 to 255 full of dirty entries, and 104 of the 160 read sets (200 to 359) start empty, so the order streams send 0.13 metadata-only writes a cycle against 0.34 lines read. With every read set full of dirty entries, each read installs over a dirty entry and both orders of credit use stay below 95%, as `target_thrash_rate__md` does. That placement was run only as a one-off change of the tests' set range, and the suite has no test of it. W is 64.6% to 65.3% busy in these streams (0.26 lines written per cycle), which are bound by the directory pipeline (0.98 passes per cycle, about 1.6 per request) and the read slots (63 of 64 busy).
- An I/O agent's ordered writes look up the directory one at a time, each after its predecessor has committed. In MD a write that misses the directory cache commits only after its metadata read, so the agent's next write waits about one memory latency (100 cycles in the tests) for its lookup. No I/O write rate is specified, and this cost has not been measured.
- `target_fwd_latency_miss__md`: a forward on a directory-cache miss leaves 112 cycles after acceptance with 100-cycle memory, against the 6-cycle target, because the owner is known only from the line's metadata in memory; MD misses this requirement by design and meets it on directory-cache hits only.
- The snoop engine's response records (27 bits by 128 entries) stay in flops, because a cycle can read three entries and write three.
- In MD a read whose speculative read the memory interface has not yet taken at its first pass (all read slots busy) does not install provisionally and takes two passes. A stream paced at the full R capacity took 435 passes for 256 lines; the window tests are paced so that their reads find slots.
- Mutants `M18` and `M25` are waived in `dv/mutants/waivers.tsv` with their reasons (a read past a vector's end that both simulator and synthesis read as zero, and a reset loop bound whose eqy proof crashes on the slot memories), which uses up the allowance of two; eqy proves M29 equivalent.
- Mutant rows M01, M09, M14, M17, M21, M23, M24 and M39 left the table (M01 and M17 do not build, and the lines of M09, M14, M21, M23, M24 and M39 are gone), and M31, M32, M33, M38, M39, M40, M41 and M42 were drawn in their places. M40 is drawn over the shared stage modules `wf_dir_merge`, `wf_dir_match` and `wf_dir_row_write`, because `wf_dir_pipe_md`, where M39's line was, already has a row.
- The directory-pipeline model has one bank and an abstract decision, so it does not cover the RTL's choice of the oldest queued row among free banks or its waking of one parked lookup of a set at a time.
- The formal proofs leave the tracker's line chains to simulation (`doc/formal.rst`).
- `make pnr` lays out the six units that fit at the full size (`wf_fab_egress`, `wf_io_order`, `wf_evict`, `wf_regs`, `wf_data_buf` and `wf_atomic`) to sign-off on the present constraints, each in its own run, but the units taken at the small size have not been laid out, and `wf_fab_ingress` (41,289 cells) and `wf_dir_pipe` are above the 40,000-cell limit even there (see Place and route). `wf_data_buf` needs about 13.4 GB in detailed routing, so it cannot run beside the other layouts on a 24 GB machine.
- `wf_dir_pipe` (SF) has 43,778 cells at the small configuration, above the 40,000 that `make pnr` lays out, because its directory RAMs, checks and write queue do not scale with the entries, so `make pnr` stops it after synthesis. The small slice (252,067 cells in SF) is not routed whole, as it is far above the 60,000 cells that route here, and the gate-level checks (reset from X in Icarus and the top-level smoke list) have run only on `wf_fab_egress`, not on the netlist of the small slice.
