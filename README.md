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
  parity, poison per beat that is cleared when a slot is allocated, and parity error injection
- APB registers: identification, control, status, per-class error logs with counts and
  interrupt enables, error injection and event counters (`sw/wf_home_regs.h`)
- Far atomics (add, swap, compare-and-swap, signed and unsigned min and max) on a 64-bit word,
  with an operand table of 16 rows and one operation started per cycle
- I/O reads, and full and partial I/O writes completed in each agent's `io_seq` order, linked
  into their line chains in that order so that two agents cannot deadlock

Built and tested in the MD variant (ReadShared and ReadUnique):

- Directory cache of 512 sets by 8 ways over 8 banks of two `fakeram7_64x256` each, with the
  SF write queue, busy ways, pseudo-LRU and parking, and a 64-cycle init sweep
- Directory state in memory as a 24-bit SECDED metadata word on RUSER and AWUSER; a miss waits
  for its own read's metadata and replays without parking, so a streaming miss reads its line
  once; heads without a read get a metadata-only read
- Writeback queue of 64 dirty victims held until B, with one retry, a holders-unknown table of
  8 lines and a sticky overflow flag; metadata errors take the broadcast flow

## Using it

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the SF and MD builds (`rtl/wf_sf.f`, `rtl/wf_md.f`, with the bound checkers of `rtl/wf_chk.f`); waivers with their reasons are in `rtl/lint.vlt` |
| `make elab` | Yosys reads each variant and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | Unit testbenches (`dv/unit/`), then every top-level test of `dv/tests/tests.list`, spread over the cores; an `@skip` line in the list skips a variant and prints its reason |
| `make targets` | The four performance targets, each a top-level test that fails when missed |
| `make mutants` | The planted faults of `dv/mutants/mutants.tsv` for the units listed in `dv/mutants/units.ci`, each run against its test, and the eqy proofs of the rows whose test is `<unit>:eqy` |
| `make model` | The Murphi models of the protocol and the directory pipeline with rumur (outside CI) |
| `make ci` | What `.ci/run` runs: lint, elab, test and mutants, side by side |
| `make synth` | Synthesis of the full-size SF and MD slices in the flow's synthesis step (`syn/config.mk`, `syn/wf_home.sdc`), timing before placement at both corners, and cell, flop and macro counts per unit (outside CI) |
| `make synth-units` | The same for each unit alone, with `SYNTH_VARIANT=sf` or `md` |

A testbench is built once per run and variant. `dv/build_tb.sh` recompiles only the C++ files that
changed since the last build in the same folder, so a mutant starts from a copy of the clean unit
build and costs one or two object files. `make synth` needs `FLOW_HOME`, takes `NUM_CORES` and
`SYNTH_VARIANTS`, and leaves its reports in `build/synth/reports/asap7/wf_home_<variant>/base/`
(`synth_sta_*.rpt` for the paths, `synth_units.txt` for the counts). The per-unit counts come from a
second mapping of the same elaborated design with each unit kept as a block and ABC run without the
delay target. Flop and macro counts match the flat netlist, but the cell counts leave out the buffers
and larger gates of the timing-driven mapping, so their sum is lower (by a fifth on `wf_fab_egress`).

The mutant table holds the 30 rows drawn across the units, split by the testbench that runs them
(fabric 6, memory interface 11, directory pipeline 8 with one of them in `wf_evict`, tracker 4 and
top level 1), and one row for each unit that landed later (`wf_atomic`, `wf_io_order`,
`wf_dcache_wb` and `wf_dir_pipe_md`), drawn over its file alone with
`dv/mutants/draw.sh 1 <seed> <file>` before any run. Rows leave only when they do not build or
their line is gone, and a replacement is drawn for each.

The tools are Verilator 5.052, slang, Yosys with its slang front end, eqy with SymbiYosys for the
mutant proofs, the OpenROAD flow for `make synth`, and, for `make model`, rumur from Debian's
`rumur` package. `make elab` reads the ASAP7 macro libraries from
`$FLOW_HOME`.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | The slice (`wf_home`), one module per file, file lists per variant, bound checkers |
| `dv/tb/` | Top-level testbench: caching and I/O agents, fabric model, AXI memory, APB driver, reference model, monitor and coverage |
| `dv/unit/` | Unit testbenches of the tracker, directory pipeline, memory interface with data buffer, fabric units with the snoop engine, data buffer poison and injection, registers, SECDED, atomics unit with data buffer and I/O ordering |
| `dv/tests/` | Test list and the case files the tests read |
| `dv/mutants/` | Mutant table, draw and run scripts |
| `model/` | Murphi models |
| `doc/` | Protocol, interface and design review |
| `syn/` | Elaboration check, OpenROAD flow configuration and timing constraints |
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
| The same with the tracker kept full | 1 retry at most, 15 services | 1 retry at most, 15 services | `target_contention_retry` |
| AXI read within 3 cycles while misses in full sets create evictions | 3 cycles | | `target_ar_latency_evict` |
| One request accepted and looked up per cycle while every lookup creates an eviction | 1.00 accepted, 0.77 looked up per cycle (missed) | | `target_evict_rate` |

The MD tests (`__md` names) run on the MD directory cache. Their lines stay cached after the
first miss, so they measure the hit path. The MD miss path, where a forward waits for the
metadata from memory, and the data channel with a directory cache full of dirty entries are not
measured yet.

Timing was measured on the full-size SF slice as it stood before the eviction engine, atomics,
I/O ordering and MD were added (`make -f syn/synth.mk synth`, the step behind `make synth`,
synthesis and timing before placement). Its flat mapping took about three hours.

| Block | Cells | Flops | Macros | Worst setup slack, slow corner |
| --- | --- | --- | --- | --- |
| `wf_home`, SF | 400,106 | 57,876 | 44 | -209 ps (26 endpoints below zero) |
| `wf_tracker` alone | 133,649 | 16,060 | 0 | -223 ps |
| `wf_dir_pipe` alone | | | 24 | +682 ps |
| `wf_evict` alone | | | 0 | +443 ps |
| `wf_fab_egress` alone | 6,844 | 1,301 | 0 | +739 ps |

The failing paths of the slice all end in the tracker: from an entry's valid flag through the
128-entry release pick to the pool's room flags (-209 ps), and from the memory interface's R
buffer through the read-data event into the drop scheduler's round-robin mask (-152 ps). Hold at
the fast corner is -19 ps on register-to-register paths with ideal clocks, before clock-tree
synthesis. These figures predate the tracker's two-level release pick.

## Known issues

Every item is one line and its reason. A top-level test named here may fail without failing
`make test`.

- `target_evict_rate`: with a miss in a full set arriving every cycle, 0.77 lookups and 0.78 evictions commit per cycle against one, because at most 16 evictions are in flight and each lasts its INV_WB round trip through the fabric (47 of 100 misses park); no test yet measures unrelated requests while evictions run.
- `retry_granted_other_slice`: its stimulus falls short (5 of 6 grants of a wave, and 17 of 18 in all, reach an I/O agent that spends them on another slice), so the test's own coverage checks fail; the checks that no reserved entry leaks pass.
- `axi_read_error__md`: in MD a read error on the read that supplies the directory state takes the broadcast flow, which drops that read and reads the line again after the last InvWb answer, so the data arrives clean and ERR_META is logged; the test expects the SF outcome (poisoned data, no ERR_META).
- `first_cycle__md`: the test waits for the SF sweep of 256 cycles, and the MD sweep is 64 cycles by the specification.
- The MD build runs only the read, error, reset, register and target tests of the list; Upgrade, Victim, eviction-race, atomic and I/O tests run in SF only, so the MD write-back of a line left in I is not tested at the top level.
- The MD targets are measured on directory-cache hits only: the forward latency of a miss (owner known only from memory metadata, a known miss of the 6-cycle requirement by design) and the data channel with a directory cache full of dirty entries are not measured yet.
- MD reads a woken head's line twice when it misses the directory cache (metadata first, data after the commit), because the tracker issues no read before the commit.
- MD's pseudo-LRU is the 12-way tree with four ways held busy, so ways 6 and 7 are chosen as often as ways 0 to 5 together.
- MD keeps its per-entry metadata, waiting lookups and committed states (about 13,000 flops over 128 tracker entries) in flops; they should move to RAM behind a wrapper.
- The EVICT event counter stays at zero in MD: the directory-cache writeback that starts MD evictions is not counted.
- The directory park table keeps the lookup of every parked entry (59 bits by 128 entries, about 7,500 flops) in flops. The payload should move to a `fakeregfile_128x64` behind a wrapper, written at park and read one cycle after the replay winner is picked, while the set, order and state fields stay in flops because every cycle searches them. The snoop engine's response records (27 bits by 128 entries) stay in flops, because a cycle can read three entries and write three.
- The snoop engine reports an unexpected snoop response and unexpected snoop data of one cycle as one event, so ERR_PROTO counts one where the specification counts two.
- An I/O partial write beyond an agent's eight outstanding writes is written as a whole line, because it has no place to keep its byte enables.
- INJECT.UE corrupts the next directory entry written, but a row is written whole, so the entry that takes the error is not always the one of the lookup's line; `doc/interface.rst` does not yet say which entry it is.
- No top-level test sends poisoned dirty data from a caching agent (SNP_RESP_DATA), and a read error poisons whole bursts in the AXI memory model, so per-beat poison is tested only through RUSER.
- Timing misses 2.5 ns before placement in the last measurement: the full-size SF slice had -209 ps at the slow corner on 26 endpoints, all in the tracker (release pick to pool room flags, and the R buffer through the drop pick), and `wf_tracker` alone had -223 ps. The tracker now has a two-level release pick (16 groups of 8 with registered group winners, picked from the next cycle's candidates so no release comes later), pool room flags selected from compares of the registered counts, and a drop pick without the R data term, but its synthesis (`make -f syn/synth.mk synth-one SYNTH_TOP=wf_tracker`) has not finished, so the new slack is not measured.
- `make synth` has not been run on the design as it stands (with the eviction engine, atomics, I/O ordering and MD), and MD has not been synthesized; the flat mapping of the SF slice alone took about three hours.
- Mutants `M18` and `M25` are waived in `dv/mutants/waivers.tsv` with their reasons (a read past a vector's end that both simulator and synthesis read as zero, and a reset loop bound whose eqy proof crashes on the slot memories), which uses up the allowance of two; eqy proves M24 and M29 equivalent.
- Mutant rows M01, M09, M17 and M21 left the table (M01 and M17 do not build, and the lines of M09 and M21 are gone), and M31, M32, M33 and M38 were drawn in their places.
- `wf_dir_pipe_md` repeats much of the SF pipeline's stage logic, and `wf_dcache_ram`, `wf_sram_64x256` and `wf_dcache_row_dec` repeat their SF counterparts with other sizes; they should become shared modules with size parameters.
- The directory-pipeline model has one bank and an abstract decision, so it does not cover the RTL's choice of the oldest queued row among free banks or its waking of one parked lookup of a set at a time.
- Coverage, formal proofs and `make pnr` are not run. A whole `.ci/run` (`make ci`) took 26 minutes on an 8-core machine, against its aim of ten; the top-level testbench builds and the memory-interface mutants, whose bench runs long under a fault, take most of it.
