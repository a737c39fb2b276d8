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
- Fabric ingress with three request classes, per-agent-and-class retry counts and round-robin
  credit grants with the granted tracker entry reserved; outbound credit counters on SNP, RSP
  and DAT; wrong-slice requests answered with an error and logged
- Tracker of 128 entries with one allocation per cycle, line chains over unfinished entries,
  a second search port for line kills, class reservations and schedulers for memory reads,
  data responses and releases
- Directory pipeline over 8 banks of `fakeram7_256x256` (2,048 sets by 12 ways), SECDED on
  every way and on the row metadata, a 4-row write queue with same-set bypass, the busy-way
  table, pseudo-LRU, parking with oldest-first replay, correction write-back of single-bit
  errors and the 256-cycle init sweep
- Upgrade (won with UPG_ACK and the InvAck count, lost with UPG_FAIL) and clean and dirty
  Victims (from the owner with a data pull and one AXI write, from a sharer, and stale)
- The uncorrectable-error broadcast: after a double-bit directory error, and for later misses
  in the degraded set, every caching agent gets INV_WB and nothing is granted until all 16
  answer, with a dirty answer written back and memory read otherwise
- Eviction engine for full SF sets: pseudo-LRU victim among ways not busy, slot and held tracker
  entry reserved at D2, up to 16 evictions with INV_WB answers collected by target, dirty
  write-back or placeholder cancel, lookups of the victim line parked until the eviction is done
- Memory interface with speculative reads at allocation, 64 read slots, drops, read-after-write
  and write-after-write order per line, write combining and pending-write placeholders
- Data buffer of 128 slots in four banks of `fakeregfile_64x64`, byte-masked writes, per-byte
  parity and poison
- APB registers: identification, control, status, per-class error logs with counts and
  interrupt enables, error injection and event counters (`sw/wf_home_regs.h`)

Atomics, I/O requests, I/O ordering and the MD variant are specified but not built yet (see
the known issues).

## Using it

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the SF and MD builds (`rtl/wf_sf.f`, `rtl/wf_md.f`, with the bound checkers of `rtl/wf_chk.f`); waivers with their reasons are in `rtl/lint.vlt` |
| `make elab` | Yosys reads each variant and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | Unit testbenches (`dv/unit/`), then every top-level test of `dv/tests/tests.list` |
| `make targets` | The four performance targets, each a top-level test that fails when missed |
| `make mutants` | The planted faults of `dv/mutants/mutants.tsv` for the units listed in `dv/mutants/units.ci` |
| `make model` | The Murphi models of the protocol and the directory pipeline with rumur (outside CI) |
| `make ci` | What `.ci/run` runs: lint, elab, test and mutants |

The tools are Verilator 5.052, slang, Yosys with its slang front end, and, for `make model`,
rumur from Debian's `rumur` package. `make elab` reads the ASAP7 macro libraries from
`$FLOW_HOME`.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | The slice (`wf_home`), one module per file, file lists per variant, bound checkers |
| `dv/tb/` | Top-level testbench: caching and I/O agents, fabric model, AXI memory, APB driver, reference model, monitor and coverage |
| `dv/unit/` | Unit testbenches of the tracker, directory pipeline, memory interface with data buffer, fabric units with the snoop engine, registers and SECDED |
| `dv/tests/` | Test list and the case files the tests read |
| `dv/mutants/` | Mutant table, draw and run scripts |
| `model/` | Murphi models |
| `doc/` | Protocol, interface and design review |
| `syn/` | Elaboration check, OpenROAD flow configuration and timing constraints |
| `sw/` | Register header |

## Measured results

Each figure comes from a top-level test of the SF build that fails when its target is missed;
`make targets` runs them all and prints the measurements.

| Target (requirement) | Measured | Test |
| --- | --- | --- |
| AXI read of an uncached line within 3 cycles of acceptance | 3 cycles | `target_ar_latency` |
| Forward for a line modified elsewhere within 6 cycles of acceptance | 6 cycles | `target_fwd_latency` |
| Outbound data channel at least 95% busy with 64 reads in flight and 100-cycle memory | 100% of 3,000 cycles | `target_dat_busy` |
| 16 agents contending for ownership of one line: at most one retry, completion within 16 services | 0 retries, 15 services | `target_contention` |
| The same with the tracker kept full | 1 retry at most, 15 services from the accepted send | `target_contention_retry` |
| AXI read of an uncached line within 3 cycles while misses in full sets create evictions | 3 cycles | `target_ar_latency_evict` |
| One request accepted and looked up per cycle while every lookup creates an eviction | 1.00 accepted, 0.77 looked up per cycle (missed) | `target_evict_rate` |

The MD build runs the same tests (`__md` names) with the SF array standing in for its directory
cache, so its figures say nothing about MD yet. Timing at 400 MHz has not been measured on the
slice: no synthesis or layout of `wf_home` has been run, and `make synth` and `make pnr` do not
exist yet.

## Known issues

Every item is one line and its reason. A top-level test named here may fail without failing
`make test`.

- Atomics, I/O reads and writes are not built: the directory pipeline commits them without change, so their tests (`random_atomic`, `random_io`) hang and are not in the list.
- The MD variant is not built: the directory cache, metadata on AXI user bits and the directory-cache writeback (at least 64 entries, per the specification) are missing, and the MD build uses the SF array.
- `random_init`, `random_init__2`, `random_init__md` and `random_init__2md`: with random initial flop values, a flop whose synchronized reset never falls in simulation keeps its random value until the first clock edge, so the in-reset port assertions fire at that edge; the checks or the testbench's reset sequence must account for it.
- Mutants `M17`, `M18`, `M19`, `M24`, `M25`, `M29` and `M31` survive their unit tests, against the allowance of two: five widen a loop bound past the last array element, which the simulator drops, so they need an equivalence proof with eqy, and two (`M19` merge read order, `M31` retry-path turn between RETRY_ACK and CREDIT_GRANT) need a new directed test.
- `case_model_io_link_order`: the counterexample needs I/O writes, which are not built, so the case is blocked.
- `evict_stale_victim`, `random_victim`, `random_caching`, `random_caching__2` and `random_caching__3`: a miss in a full set picks as victim the way of a stale Victim that has committed but not sent VIC_ACK, and the tracker checker `a_kill_before_commit` fires (`evict_stale_victim`, cycle 4124, two cycles after the Victim of line bae3 commits).
- `target_evict_rate`: with a miss in a full set arriving every cycle, 0.77 lookups and 0.78 evictions commit per cycle against the target of one (47 of 100 misses park).
- Mutant `M09` (in `wf_home`) names a top-level test and is not run until the top level joins the mutant stage.
- Mutant row `M01` left the table because it does not build, and `M31` was drawn in its place.
- The directory-pipeline model has one bank and an abstract decision, so it does not cover the RTL's choice of the oldest queued row among free banks or its waking of one parked lookup of a set at a time.
- `doc/protocol.rst` and `doc/interface.rst` still differ on rows of features not built (acknowledgement of atomic results, I/O reads after the agent's own write), and the reference model follows the protocol document.
- The snoop engine keeps a 16-target response record per tracker entry in flops (about 8,000 flops), and the directory park table is in flops; both should move to RAM behind a wrapper.
- A granted request that turns out to be for another slice or malformed is answered with an error, but its reserved tracker entry is not returned to the pool.
- A read error and a write error logged by the memory interface in one cycle share one event, so the write's line is lost from the log.
- A slot left poisoned by its previous user poisons a later partial write into it, because poison is cleared only by a full clean write.
- Coverage, formal proofs and `make synth`/`make pnr` are not run; CI runs lint, elab, test and the mutants of units whose own tests pass, and takes well over ten minutes because every mutant rebuilds its unit testbench.
