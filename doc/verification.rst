Verification
============

The slice is verified in one top-level testbench, built once for each variant, and in unit
testbenches for the units that are hardest to reach from the ports. The top-level testbench puts
``wf_home`` among the models of everything around it: 16 caching agents, two I/O agents, the fabric,
an AXI4 memory and an APB requester. Every message that crosses a port is watched by a monitor,
which turns it into protocol events and checks each transaction against a transaction-level
reference model when it commits. The model and the tests are written from the specification
(*Wainfleet-HN interface* and *Coherence protocol*), so where the RTL and the model disagree the
specification decides which one is fixed. The bound checkers of ``rtl/*_chk.sv`` are on in every
build, so their concurrent assertions fail a test as well.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File (``dv/tb/``)
     - Contents
   * - ``tb_top.sv``
     - The slice, the models around it, reset and clock, the knobs (``+name=value``), the
       watchdog and the end-of-test checks of memory against the last value written
   * - ``wf_tb_cache_agent.sv``
     - A behavioural private cache per caching agent, with a victim buffer, random evictions and
       upgrades, and a check of every load against the last value written to the line
   * - ``wf_tb_io_agent.sv``
     - An I/O agent with reads, full and partial writes numbered in its own ``io_seq`` order
   * - ``wf_tb_fabric.sv``
     - The fabric: the four channels with credits, the retry path, random delays, reordering
       where the channel allows it and backpressure
   * - ``wf_tb_axi_mem.sv``
     - An AXI4 memory with random latency, backpressure, read errors and the metadata on the user
       bits in MD
   * - ``wf_tb_apb.sv``
     - The APB requester
   * - ``wf_tb_ref_model.sv``
     - The reference model: directory state per line, the chain of each line in arrival order,
       the decision table of the protocol and what the home still owes every transaction
   * - ``wf_tb_monitor.sv``
     - The two-layer abstraction map from port handshakes to events and from events to
       transactions, and the checks at each commit and at the end of a test
   * - ``wf_tb_cov.sv``
     - The covergroups of the test plan
   * - ``wf_tb_tests.sv``, ``wf_tb_tests_ext.sv``, ``wf_tb_race_tests.sv``, ``wf_tb_cases.sv``
     - The tests, and the reader of the case files in ``dv/tests/cases``
   * - ``tb_ref_model_selftest.sv``
     - A self-test of the reference model with hand-made message sequences, each of which must be
       accepted or refused with the expected reason

A test is selected with ``+test=<name>`` and runs on a fixed seed (``+seed=<n>``). The first
half of a name before ``__`` is the test, the rest tells copies apart, so ``random_bp__2`` is
``random_bp`` on another seed and ``rs_dir_i__md`` is ``rs_dir_i`` in the MD build. A test
passes when it prints ``RESULT <name> PASS``, which it does only if no check, model comparison
or assertion failed and the watchdog did not fire.

Reference model and monitor
---------------------------

The monitor follows *Using a Formal Specification and a Model Checker to Monitor and Guide
Simulation*, sections "Abstraction Map Issues" and "Two-part recipe for map". Its first layer
turns valid cycles on REQ, SNP, RSP, DAT, the retry path, AXI and APB into protocol events (a
request accepted, a snoop sent, an answer received, an AXI read issued). Its second layer pairs
the events with transactions: a request, or an eviction, that the model tracks from acceptance
to its last message.

A transaction commits at D3, the commit point of the directory pipeline. The monitor reads the
commit from the RTL's D3 result (the line, the requester and the directory row written), looks
up the row of the decision table (*Coherence protocol*, section "Decision table") that the model
expects for the line's state at that moment, and fails the test when any field differs. From
then on the model knows what the home owes the transaction (snoops, responses, data, an AXI read
or write) and refuses any message that is not owed, sent twice or sent to the wrong agent.

The reference model is checked on its own by ``tb_ref_model_selftest.sv``, which feeds it
hand-written message sequences, some correct and some with one fault each, and expects the
model to report exactly the faults. ``make test`` builds and runs it before the top-level tests
(target ``ref-model-selftest``).

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Where it is checked
   * - One writer or many readers per line
     - At every commit of an idle line and at the end of a test, over the states the caching
       agents hold (an owner excludes every other copy)
   * - The directory's sharer set covers every agent that holds a copy
     - At the same points, every copy held by an agent must be in the model's sharer vector or be
       its owner. A Victim that is acknowledged but not yet dropped by its agent is exempt until
       it is
   * - Every request completes exactly once
     - The model refuses a second completion, and at the end of a test every transaction must
       have received all it was owed. The watchdog fails a test in which no request completes for
       its number of cycles
   * - A read returns the last value written
     - Every load of a caching agent and every I/O read is compared with a golden copy of the line
       written by the last store, and memory is compared with it at the end of a test
   * - No port moves while the slice is in reset
     - On every cycle in reset
   * - Credits are conserved
     - At the end of a test every credit is back and no message is half sent

Tests
-----

The top-level tests are listed in ``dv/tests/tests.list``, one per line with its variant and
arguments. Expected values come from the reference model, the golden memory or counts made by
the monitor at the ports, never from the RTL. The random tests run with backpressure, random
fabric delays and random memory latency, and the ``random_init`` tests start every RAM and flop
from random values.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Group
     - Tests
     - What they show
   * - Directory states
     - ``rs_dir_i``, ``ru_dir_i``, ``rs_dir_s``, ``rs_dir_s_self``, ``ru_dir_s``,
       ``ru_dir_s_self``, ``rs_dir_e_clean``, ``rs_dir_e_dirty``, ``ru_dir_e_clean``,
       ``ru_dir_e_dirty``, ``read_own_e``, ``multicast_inv``
     - Each read against each directory state gives the row of the decision table: memory or
       forward, the grant, the invalidations and the acknowledgement count
   * - Ordering and flow control
     - ``chain_order``, ``retry_grant``, ``credit_zero_snp``, ``credit_zero_rsp``,
       ``credit_zero_dat``, ``retry_other_slice``, ``retry_granted_other_slice``,
       ``park_no_starve``
     - Requests to one line are served in arrival order, a retried agent is granted in turn and
       its reserved entry is not lost, and no channel sends without a credit
   * - Races
     - ``upgrade_ack_before_fwd``, ``upgrade_loses``, ``victim_fwd_shared``,
       ``victim_fwd_unique``, ``case_victim_behind_fwd_unique``, ``evict_collide``,
       ``evict_compare_pipe``, ``evict_full_tracker``, ``evict_stale_victim``
     - The corner cases of the requirements: a Victim crossing a forward, an Upgrade losing to an
       invalidation, a back-invalidation meeting a request for its line, and evictions with the
       tracker full
   * - Atomics
     - ``atomic_modified_add``, ``_swap``, ``_cas``, ``_smin``, ``_smax``, ``_umin``, ``_umax``,
       ``atomic_chain``, ``atomic_poison``, ``atomic_malformed``
     - Each operation on a line modified elsewhere, with sign and carry edges, chained atomics,
       poisoned data and malformed requests
   * - I/O
     - ``io_payload_flag``, ``io_crossed``, ``io_seq_slices``, ``io_partial_dirty``,
       ``io_read_modified``
     - Writes complete in each agent's order, partial writes merge into dirty lines, and I/O reads
       of modified lines are forwarded
   * - Errors and RAS
     - ``wrong_slice``, ``bad_opcode``, ``dir_single_bit_error``, ``dir_double_bit_error``,
       ``dir_ue_forward``, ``dir_ue_invalidate``, ``dir_ue_pull``, ``dir_ue_chain``,
       ``dir_ue_hit``, ``axi_read_error``, ``poison_beats``, ``poison_slot_reuse``,
       ``registers``, ``ras_logs``, ``ras_counters``, ``ras_ingress_line``, ``ras_evict_count``
     - Refused requests, corrected and uncorrectable directory errors in mid-transaction, AXI
       errors, poison, and the registers, logs and counters against what was seen at the ports
   * - Reset
     - ``reset_mid``, ``first_cycle``, ``random_init``
     - Reset under traffic, an access in the first cycle after reset, and a start from random
       state
   * - Random
     - ``random_small``, ``random_bp``, ``random_upgrade``, ``random_victim``,
       ``random_caching``, ``random_atomic``, ``random_io``, ``random_mixed_bp``
     - Mixed traffic on few lines, so that requests collide, with backpressure on every channel
   * - Case files
     - ``case_fwd_chain``, ``case_inv_fanout``, ``case_delay_race``, ``case_same_cycle``,
       ``case_other_slice``, and ``case_model_*``
     - Timed stimulus read from ``dv/tests/cases``. The ``case_model_*`` files replay the
       counterexamples of the Murphi models (*Model checking*, section "Findings")
   * - Coverage
     - ``cover_chain``, ``cover_unknown``, ``cover_mix``, ``cover_load``,
       ``case_cover_owner``, ``case_cover_unknown_s``, ``case_cover_unknown_e``,
       ``case_cover_upgrade_lost``
     - Every request type against every directory state with none, one and three requests
       queued behind it, each scenario checked to commit at the cross point it aims at; the same
       after a double-bit error in the line's own entry, which makes an SF lookup miss on a line
       held S or E; reads from the recorded owner; an Upgrade that finds the line shared by
       others; and random traffic of every type on three lines and with the tracker near full
   * - Targets
     - ``target_ar_latency``, ``target_fwd_latency``, ``target_dat_busy``,
       ``target_contention``, ``target_contention_retry``, ``target_ar_latency_evict``,
       ``target_evict_rate``
     - The performance targets, each measured and failed when missed (``make targets``)

The MD build runs the tests of the directory-state, ordering, error, reset, random, case-file
and target groups that apply to it, under names ending in ``__md``. In the error group MD has
outcomes of its own: a read error on a read that supplies a line's state takes the broadcast
flow and logs ERR_META, and the line is then read again, clean. ``md_inject_meta`` arms
INJECT.META on an idle slice and checks each case of the injection (a miss, a hit that uses its
read, a hit that drops it, an Upgrade's metadata-only read) against the reference model, which is
told of the injection when the register is written.

The unit testbenches in ``dv/unit/`` each put one unit, or a few that are wired together in the
slice, among behavioural models of their neighbours.

.. list-table::
   :header-rows: 1
   :widths: 18 34 48

   * - Testbench
     - Units
     - Expected values from
   * - ``tracker``
     - ``wf_tracker`` and its pools and schedulers
     - Models of the ingress, directory, snoop engine, memory interface and egress
   * - ``dir_pipe``
     - ``wf_dir_pipe``, ``wf_evict``
     - A behavioural directory, with the tracker's held entries, the snoop engine and the memory
       interface modelled
   * - ``md``
     - ``wf_dir_pipe_md``, ``wf_dcache_wb``, ``wf_mem_if``
     - A reference directory and an AXI memory
   * - ``mem_if``
     - ``wf_mem_if``, ``wf_data_buf``
     - A tracker model with its own memory, and a random AXI memory
   * - ``fabric``
     - ``wf_fab_ingress``, ``wf_snoop``, ``wf_fab_egress``
     - Fabric, tracker, data buffer and directory models
   * - ``data_buf``
     - ``wf_data_buf``
     - A reference of bytes, poison bits and bytes with bad parity
   * - ``atomic``
     - ``wf_atomic`` with the data buffer
     - The operation table of the interface specification, and a shadow of every slot written
   * - ``io_order``
     - ``wf_io_order``
     - The sequence rules of the protocol specification, kept in the testbench's counters
   * - ``regs``
     - ``wf_regs``, ``wf_ras`` (one SF and one MD instance)
     - A register model per instance, and the C register header compiled into the testbench
   * - ``secded``
     - ``wf_secded_enc``, ``wf_secded_dec``
     - Every single-bit flip and random double flips

Running
-------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Command
     - What it does
   * - ``make lint``
     - Verilator ``-Wall`` and slang on both variants, waivers in ``rtl/lint.vlt``
   * - ``make elab``
     - Yosys reads each variant and fails on a latch, a combinational loop, or an undriven or
       multiply driven net
   * - ``make test``
     - Every unit testbench and every top-level test. A top-level failure named in the
       README's known issues is reported as ``KNOWN`` and does not fail the run
   * - ``make coverage``
     - Merges the coverage left by the last ``make test`` and checks it (below)
   * - ``make formal``
     - The SymbiYosys proofs (below)
   * - ``make mutants``
     - Every mutant run against its test, and the eqy proofs
   * - ``make targets``
     - Only the performance targets
   * - ``make ci``
     - All the checks above side by side, as ``.ci/run`` does

One top-level test or a few are run with ``TESTS='<regex>' BUILD=build dv/run_tests.sh``. The
variables ``JOBS`` (compile jobs, which the two variant builds share), ``TEST_JOBS`` (top-level
tests run at once per variant) and ``BUILD`` (the build folder) are taken by the make targets as well. A test's log is
``build/top/<name>.log``, its wall time ``build/top/time/<name>`` and its coverage
``build/top/cov/<name>.dat``. To see a failure, rerun the test by hand with ``+verbose=1``:

.. code-block:: sh

   build/top/sf/tb +test=random_bp__2 +seed=2 +verilator+rand+reset+2 +verbose=1

Coverage
--------

Code coverage is measured on ``rtl/`` by Verilator's line coverage (``--coverage-line``). The
testbench files are left out of the instrumentation by ``dv/coverage/tb.vlt``, but their
covergroups stay (``--coverage-user``). Every top-level test and unit testbench writes its own
data file, and ``make coverage`` merges them with ``verilator_coverage``, so the tests run once
for both ``make test`` and ``make coverage``.

Verilator places one counter on each basic block, and its coverage file names each counter's
kind (``t=line`` or ``t=branch``), its line and the source lines the block covers. We count the
points as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Verilator point
     - Counted as
   * - ``block`` (the body of an ``always`` block, an ``initial`` block or a function)
     - A line
   * - ``case`` (one per case item, ``default`` included)
     - A line
   * - ``elsif`` (the then-part of an ``if`` whose else-part is another ``if``)
     - A line
   * - ``if`` and ``else`` of the last ``if`` of a chain, an ``else`` that is not written
       included
     - Two branches
   * - ``cond_then`` and ``cond_else`` of a ``?:`` operator
     - Two branches

A line is covered when its counter is not zero in any test. Continuous assignments have no
counter and are not measured, and a statement inside a block counts as the block. A module that
is built with several parameter sets, or that runs in a unit testbench and at the top level,
counts each point once: before the merge, ``dv/coverage/report.sh`` keys every point by its file,
line, column and kind only. The per-file table and the total come from ``verilator_coverage
--report``, annotated sources are written to ``build/coverage/annotated``, and
``build/coverage/uncovered.txt`` lists the blocks never run, largest first. The same data per
source line, where a line takes the count of the blocks it belongs to, is written for lcov tools
to ``build/coverage/rtl.info``.

The goal is 90% of the RTL's lines and 90% of its branches, in total over both variants. Code is
excluded only when no shipped build can reach it (the other variant's code is measured by the
other build, so it needs no exclusion), and every exclusion is one line of
``dv/coverage/waivers.tsv`` with its reason. An exclusion names its line by number and text, and
``make coverage`` fails when the text is no longer found.

The cover points follow *Using a Formal Specification and a Model Checker to Monitor and Guide
Simulation*, section "Coverage Metric on Formal Spec". They are sampled by the monitor in
``wf_tb_cov.sv``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Cross
     - Sampled at
   * - ``cg_commit.x_chain``
     - Each commit: chain depth behind the head (alone, one, several) by directory lookup result
       (hit or miss) by directory state found (I, S, E) by request type
   * - ``cg_commit.x_load``
     - Each commit: tracker occupancy (up to 15, 63, 103, and the reserved entries above) by
       request type
   * - ``cg_commit.x_row_depth``
     - Each commit: decision table row by chain depth
   * - ``cg_msg.x_msg``
     - Each message at a port: message type by the directory state its transaction found by
       chain depth

Covergroup figures are read from the coverage data, because ``get_coverage()`` returns 0 in
Verilator. Every bin must be hit unless a line of ``dv/coverage/waivers.tsv`` (with ``bin`` in
its line column and a glob over bin names) excludes it with the reason. Two kinds of bin are
excluded. The retry-path messages and ``RSP_ERR`` belong to no chain, so the monitor samples
them with state I and depth 0 only. The others are combinations that the protocol never
produces, and each is excluded only once the protocol model proves it (*Model checking*,
section "Protocol model"):

* a lookup that hits an entry in state I (27 bins of ``x_chain``), because a transaction that
  leaves its line in I frees the entry;
* a forward after a commit that found I or S (18 bins), an INV after one that found I or E (6),
  an UPG_ACK after one that found I (3), and SNP_RESP_DATA to a transaction that found S (3).

Note that a holders-unknown commit is sampled with the state the reference model holds for
the line, so an SF lookup that misses on a line held S or E is reached by injecting a
double-bit error into the line's own entry (``case_cover_unknown_s`` and ``_e``), and the
messages of such a transaction, like those of an eviction, are sampled as found in I. The bins not
hit are listed in ``build/coverage/holes.txt``.

The figures below come from one ``make test`` of both variants and every unit testbench,
followed by ``make coverage``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Result
     - Goal
   * - RTL lines (Verilator line points)
     - 95.8% (551 of 575)
     - 90%
   * - RTL branches
     - 99.0% (952 of 962)
     - 90%
   * - Cover bins not excluded
     - 99.0% (384 of 388)
     - every bin

The largest blocks not run are the pseudo-LRU's tree-bound function, which is evaluated only at
elaboration, the default arm of the ingress grant decode and the RAM models' ``+wf_sram_zero`` start,
which no test uses. An earlier run left 86 bins not hit, 45 in the commit cross and 34 pairing a
message type with a directory state.

Those 86 have been sorted. The protocol model proves 57 of them unreachable (the 27 hits in
state I and the 30 message bins listed above), and the coverage tests hit 26: 18 misses in the
commit cross that find S or E, 7 of ``x_load`` and ``x_row_depth`` (commits at the reserved
tracker occupancy, and reads and Victims from the recorded owner with requests queued behind
them), and SNP_RESP_DATA with one waiter to a transaction whose holders are unknown. The
count of 18 assumes that the 45 commit holes held all 27 hits in state I, which the SF runs never
sample. Three stay open, ``rsp_upg_ack`` after a commit that found E, with each depth.
The home sends that UPG_ACK to an Upgrade from the recorded owner, which only a non-conforming
agent sends, and the testbench's caching agent treats an UPG_ACK for a line it holds E as an
error, so no test can send one yet. This was measured on the SF build alone, with the SF tests
of ``dv/tests/tests.list`` and the new ones, merged as ``make coverage`` merges them: 385 of the
388 bins that are not excluded are hit. ``make coverage`` over both variants and the unit
testbenches has not been run since, and the figures in the table above are from before.

Mutants
-------

Mutants show that the tests would notice a fault. ``dv/mutants/mutants.tsv`` holds the one-line
faults, each drawn by ``dv/mutants/draw.sh`` (``shuf`` over the unit sources, and an operator
from a fixed list), with its old text, its new text and the test that must catch it. The table
was committed before any run, and rows are only added. ``dv/mutants/run.sh`` applies each mutant
to a copy of the tree, rebuilds only the object files that its line reaches from the clean
unit build, and runs its test. A mutant is killed when the test fails on a check, an assertion
or the watchdog. A build error or a time-out does not count as a kill. A mutant that no test can
kill is proved equivalent by eqy (``dv/mutants/eqy.sh``), or is one of at most two waived in
``dv/mutants/waivers.tsv`` with its reason.

Formal
------

SymbiYosys proves at small sizes the properties that simulation misses most easily: ordering of
a line's chain, exclusive ownership, nothing lost or duplicated, and progress within a bound.
Each property is written twice, as a one-expression assertion for the proof and as concurrent
SVA in a bound checker, so that it also runs in every simulation. ``make formal`` runs the
proofs, and a bounded proof states its depth.

Continuous integration
----------------------

``.ci/run`` checks for the tools and runs ``make ci``, which runs lint, elab, test, coverage,
formal and mutants side by side (``CI_CHECKS`` holds the list), and goes on with the others when
one check fails. Coverage waits for the tests, whose data it merges. The mutants wait only for
the clean unit builds.

Most of the time goes into compiling the testbenches, not into running them. The parts were
timed on the 8-core machine while other builds kept its load between 19 and 28, so the CPU times
are the ones to compare.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Part
     - CPU time
     - Wall time under load
   * - Verilating the top-level testbench, SF and MD
     - 82 s and 134 s
     - 2.0 and 7.3 minutes
   * - Compiling it, per variant
     - about 19 minutes
     - 28 minutes (SF, 2 jobs)
   * - The 102 SF tests
     - 391 s (longest 29 s, ``random_caching__3``)
     - 11 minutes at 2 at once
   * - The 43 MD tests
     - 133 s
     - 4 minutes at 2 at once
   * - The ten unit testbenches, build and run
     - under a minute to a few minutes each
     - 1 to 15 minutes each at 1 job
   * - ``make coverage``
     - 10 s
     - 13 s
   * - Four mutants (``atomic`` and ``tracker``), two at once
     - 50 s each
     - 4.2 minutes

Line coverage adds about 9% to the C++ that Verilator writes for the top-level testbench (102.5 MB
in 122 files against 94.1 MB in 114 for SF). Its counters also slow the tests by an amount not
measured yet, but no second build or run is needed, because the same build runs the tests.

The top-level builds head the longest chain (build, tests, coverage), so ``make ci`` starts them
first. ``dv/build_tb.sh`` has Verilator split functions at 1,000 statements and files at 5,000,
because gcc's time grows faster than the size of a function. With Verilator's default of 20,000
for both, one clocked function of the MD slice (the park table and the memory read path, 18,600
lines with 2,225 line counters) took 93 s of CPU at ``-Os``, where the largest such function after
the split takes 32 s; the MD model went from 134 files to 380 for the same 135 MB. The two variants
are built by one make, so they share ``JOBS`` through its jobserver and MD takes over the jobs of
SF once SF is built, and the tests of each variant start as soon as its own build is done. One
build per variant serves the tests, coverage and the mutants' seed objects, so nothing runs twice.

Two parts do not shrink this way. The coroutine of the initial block that runs the tests (33 MB of
C++ in one function, built at ``-O0``) cannot be split, and the sixteen caching agents are compiled
once each (32 MB of the MD model), because ``AGENT`` is a parameter of ``wf_tb_cache_agent``, so
every instance is a module of its own.
