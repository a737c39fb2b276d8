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
       upgrades, and a check of every load against the last value written to the line. The cache
       is the class ``wf_tb_cache_model``, one object per agent, so its code is compiled once
   * - ``wf_tb_io_agent.sv``
     - An I/O agent with reads, full and partial writes numbered in its own ``io_seq`` order
   * - ``wf_tb_fabric.sv``
     - The fabric: the four channels with credits, the retry path, random delays, reordering
       where the channel allows it and backpressure. Requests wait in one queue per agent, the
       agents with a request ready and a credit for it take the REQ port in round-robin order, and
       an agent's granted resend goes ahead of its newer requests. ``fab_req_order`` selects one
       of the two other orders that the interface allows: 1 sends the oldest ready request of any
       agent first, so new requests made before a grant spend the class credits ahead of its
       resend, and 2 sends a ready granted resend ahead of every new request. REQ and the retry
       path can have delays of their own (``fab_req_delay_*``, ``fab_retry_delay_*``), and an
       agent queues a granted resend up to ``fab_resend_max`` cycles after its grant.
       A test can hold agents' COMP_ACKs and Victims and release each agent's pair in one cycle,
       hold the granted resends of a class, or have an agent's WR_DATA beat 0 arrive twice
   * - ``wf_tb_axi_mem.sv``
     - An AXI4 memory with random latency, backpressure, read and write errors and the metadata
       on the user bits in MD. A test can set the latency of the next read of a line, hold the B
       of every metadata-only write until it releases the write's line, and have a line's
       failing writes keep its older metadata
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
   * - ``wf_tb_tests.sv``, ``wf_tb_tests_ext.sv``, ``wf_tb_race_tests.sv``,
       ``wf_tb_ras_tests.sv``, ``wf_tb_stream_tests.sv``, ``wf_tb_md_tests.sv``,
       ``wf_tb_cover_tests.sv``, ``wf_tb_io_order_tests.sv``
     - The test modules, one per area, each with its own tests
   * - ``wf_tb_cases.sv``
     - The reader and player of the case files in ``dv/tests/cases``
   * - ``tb_ref_model_selftest.sv``
     - A self-test of the reference model with hand-made message sequences, each of which must be
       accepted or refused with the expected reason

A test is selected with ``+test=<name>`` and runs on a fixed seed (``+seed=<n>``). The first
half of a name before ``__`` is the test, the rest tells copies apart, so ``random_bp__2`` is
``random_bp`` on another seed and ``rs_dir_i__md`` is ``rs_dir_i`` in the MD build. A test
passes when it prints ``RESULT <name> PASS``, which it does only if no check, model comparison
or assertion failed and the watchdog did not fire.

Each test module runs its own tests. A test is a task of the module, and the module has three
entries that name it: ``configure`` sets the test's knobs before reset, ``owns`` tells whether
the module runs the name (in ``wf_tb_tests_ext`` and ``wf_tb_ras_tests``, the ``owned`` bit that
``configure`` sets) and ``run`` calls the task. ``tb_top`` resets the slice, waits for it to
hand out its first COH credit and then raises ``tb_test_started`` with the name in
``tb_test_name``. Every test module waits for that in an initial block of its own, and the one
that owns the name runs the test and hands its result to ``tb_test_end``. ``tb_top`` then waits
for the slice to go idle, checks memory and prints the result. A name that no module owns, or
that two modules own, fails the test.

We keep the tests apart in this way because Verilator turns each initial block into one C++
coroutine with every task it calls inlined. With one block for all tests that coroutine was
33 MB of C++ in a single function; with a block per module the largest is the 14 MB of
``wf_tb_tests_ext``. A new test goes into the module of its area as a task, with a line in each
of the three entries and a row in ``dv/tests/tests.list``. A new module follows
``wf_tb_stream_tests.sv``: it is instantiated in ``wf_tb_tests``, its ``configure`` joins the
chain in ``wf_tb_tests::configure``, and its file goes into ``dv/tb/tb.f``.

Reference model and monitor
---------------------------

The monitor follows *Using a Formal Specification and a Model Checker to Monitor and Guide
Simulation*, sections "Abstraction Map Issues" and "Two-part recipe for map". Its first layer
turns valid cycles on REQ, SNP, RSP, DAT, the retry path, AXI and APB into protocol events (a
request accepted, a snoop sent, an answer received, an AXI read issued). Its second layer pairs
the events with transactions: a request, or an eviction, that the model tracks from acceptance
to its last message.

A transaction commits at D3, the commit point of the directory pipeline, except for an MD
provisional install, which commits when its metadata confirms it (*Wainfleet-HN interface*,
section "Commit points"). The monitor's first layer holds a provisional D3 result against its
tracker entry and emits it as the commit at the confirmation, or discards it when the entry's
next D3 result arrives, which is then the commit. The reference model sees one commit per
transaction either way and decides it from the line's state at that moment, which for a
confirmed install is I. The monitor reads the
commit from the RTL's D3 result (the line, the requester and the directory row written), looks
up the row of the decision table (*Coherence protocol*, section "Decision table") that the model
expects for the line's state at that moment, and fails the test when any field differs. From
then on the model knows what the home owes the transaction (snoops, responses, data, an AXI read
or write) and refuses any message that is not owed, sent twice or sent to the wrong agent.
A VICTIM or COH request must not commit after a later request of its class to the same line,
because requests in one class queue keep their REQ order. A granted resend is exempt both ways,
because its order against other requests is only that of acceptance.

Two checks of the monitor time the retry path against the admission rules (*Wainfleet-HN
interface*, section "Retry and credit grants"), in every test. A RETRY_ACK of class VICTIM or COH
must not be offered on the retry path earlier than ``RETRY_HOLD`` cycles after its request
arrived at the REQ port. For each retry pool, the CREDIT_GRANTs offered minus the granted resends
that reached the REQ port must never exceed ``GRANT_CAP``. The model's count of grants each agent
holds gives the second figure, so a resend from an agent that holds no grant of its class
spends none. Both limits come from ``wf_pkg``.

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
       ``retry_grant_bad``, ``park_no_starve``, ``admit_beside``, ``io_write_reserve``,
       ``retry_window_io``, ``retry_hold``, ``retry_hold_victim``, ``grant_cap``
     - Requests of one class to one line are served in arrival order and a granted resend in
       the order it is accepted. A retried agent is granted in turn and its reserved entry is
       not lost, and no channel sends without a credit. A new request is admitted beside
       retried ones exactly when its pool's unclaimed entries exceed the grants the pool can
       still make (those owed, up to ``GRANT_CAP`` less the unspent ones), and an I/O agent's
       first write is accepted while its reads and later writes wait.
       The window counters count each retry class as its agents took it. A ReadShared or a
       VICTIM_DIRTY that finds an entry within ``RETRY_HOLD`` cycles is not retried, and a pool
       at ``GRANT_CAP`` grants unspent makes no grant and admits new requests
   * - Races
     - ``upgrade_ack_before_fwd``, ``upgrade_loses``, ``victim_fwd_shared``,
       ``victim_fwd_unique``, ``case_victim_behind_fwd_unique``, ``evict_collide``,
       ``evict_compare_pipe``, ``evict_full_tracker``, ``evict_stale_victim``,
       ``md_victim_compack_burst`` (MD only)
     - The corner cases of the requirements: a Victim crossing a forward, an Upgrade losing to an
       invalidation, a back-invalidation meeting a request for its line, and evictions with the
       tracker full. In ``md_victim_compack_burst`` twelve owners' VICTIM_CLEANs arrive one per
       cycle, each with the COMP_ACK of its own grant of E
   * - Atomics
     - ``atomic_modified_add``, ``_swap``, ``_cas``, ``_smin``, ``_smax``, ``_umin``, ``_umax``,
       ``atomic_chain``, ``atomic_poison``, ``atomic_malformed``
     - Each operation on a line modified elsewhere, with sign and carry edges, chained atomics,
       poisoned data and malformed requests
   * - I/O
     - ``io_payload_flag``, ``io_crossed``, ``io_seq_slices``, ``io_partial_dirty``,
       ``io_read_modified``, ``io_window_refill``, ``io_window_random``, ``io_write_set_held``
     - Writes complete in each agent's order, partial writes merge into dirty lines, and I/O reads
       of modified lines are forwarded. An agent that sends its next write in the cycle a COMP
       arrives keeps its full window with no ERR_PROTO, while reads and upgrades reach the slice
       nearly every cycle. Later writes to the lines of a full set, issued while their agents'
       earlier writes wait behind a read of the set, do not stop that read
   * - Errors and RAS
     - ``wrong_slice``, ``bad_opcode``, ``dir_single_bit_error``, ``dir_double_bit_error``,
       ``dir_ue_forward``, ``dir_ue_invalidate``, ``dir_ue_pull``, ``dir_ue_chain``,
       ``dir_ue_hit``, ``axi_read_error``, ``poison_beats``, ``poison_slot_reuse``,
       ``registers``, ``ras_logs``, ``ras_counters``, ``ras_ingress_line``, ``ras_evict_count``,
       ``ras_log_classes``, ``ras_clear_race``, ``ras_park_parity``, ``ras_io_be_parity``,
       ``ras_wq_be_parity``, ``ras_commit_parity``, ``ras_pwt_meta``, ``ras_wr_data_repeat``,
       ``ras_pwt_meta_combine`` and ``ras_pwt_meta_writeback`` (MD only)
     - Refused requests, corrected and uncorrectable directory errors in mid-transaction, AXI
       errors, poison, and the registers, logs and counters against what was seen at the ports.
       A Victim's WR_DATA beat 0 repeated 1 to 4 cycles later with other bytes is logged and
       dropped, and memory and the next reader keep the first beat
   * - Reset
     - ``reset_mid``, ``first_cycle``, ``random_init``
     - Reset under traffic, an access in the first cycle after reset, and a start from random
       state
   * - Random
     - ``random_small``, ``random_bp``, ``random_upgrade``, ``random_victim``,
       ``random_caching``, ``random_atomic``, ``random_io``, ``random_mixed_bp``,
       ``random_rw_mix``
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
       ``target_evict_rate``, ``target_evict_rate_dirty``, ``target_evict_rate_mixed``,
       ``target_evict_unrelated``, ``target_dat_busy_wb``, ``target_thrash_rate``,
       ``target_thrash_retry``, ``target_thrash_newfirst``, ``target_thrash_resendfirst``
     - The performance targets and the budget rows of the architecture, each measured and failed
       when missed (``make targets``). An eviction stream is measured on the inbound channel that
       bounds it (RSP for clean holders, DAT for Modified ones), and the thrashing stream on the
       busier of AXI R and W. ``target_thrash_retry`` runs that stream's reads and Victims in
       another placement (below) with retry messages 1 to 4 cycles in the fabric and resends 0 to
       6 cycles after their grants, and also fails when a request is retried twice or never
       completes. ``target_thrash_newfirst`` and ``target_thrash_resendfirst`` run it in the
       fabric's other two REQ orders (below)
   * - MD provisional install
     - ``md_prov_meta_shared``, ``md_prov_owner_dirty``, ``md_prov_meta_ue``,
       ``md_prov_read_error``, ``md_prov_stale``, ``md_prov_read_not_taken``,
       ``md_prov_early_meta``, ``md_prov_all_busy``, ``md_prov_degraded``, ``md_prov_io_read``,
       ``md_prov_stream`` (MD only)
     - A fresh read installs at its first pass and commits on a clean I word, and every other
       word (S, E of another agent, uncorrectable or corrected, RRESP error, stale) replays into
       the same way and decides from memory's state. A stream costs one directory pass per line,
       and no COMP_DATA leaves before its read's last R beat
   * - MD write errors
     - ``md_meta_write_error``, ``md_bresp_victim``, ``md_bresp_atomic``,
       ``md_bresp_io_write``, ``md_hu_io_read``, ``md_hu_victim``, ``md_hu_upgrade`` (MD only)
     - A metadata writeback, and the data write of a dirty Victim, an atomic or an I/O write,
       that fails once is sent again as one metadata-only beat, and memory then holds the
       reference model's state. One that fails twice is not sent a third time, its line is
       logged as ERR_META and its next miss broadcasts. The memory keeps the older metadata on
       the failed data writes, and the line's next reader gets E with the last written data.
       A broadcast lookup that takes no way leaves memory holding I

``random_rw_mix`` sends reads (ReadShared, ReadUnique and I/O reads) and dirty Victims of six
lines with no gap between requests, so that a read often arrives while a write of its line is
still in the memory interface. The AXI memory answers a read that overlaps a write of its line
with the old or the new contents at random, so a read let past the write returns stale data about
half the time, and the agent that gets it fails the test against the last value written. The test
also fails when fewer than 20 reads arrive with a write of their line in flight at AXI, which
keeps the stimulus honest as the slice's timing changes. Each seed brings about 2,200 reads (300
of them I/O reads) and 800 dirty Victims in about 15,500 cycles in either variant. The REQ port is
busy about 25% of the cycles, because each line serves one request at a time, and between 111 and
157 reads per run arrive with a write of their line in flight. In these runs the slice issued no
AXI read of a line while a write of it was outstanding.

``retry_grant_bad`` spends credit grants on requests that the home refuses or answers with
RSP_ERR. In each of twelve waves the caching agents' reads fill the shared tracker entries with
400-cycle memory, so the I/O agents' reads are retried at once and further reads once they have
waited ``RETRY_HOLD`` cycles at the head of the COH queue. Every grant an agent then gets goes to
a read of another slice, an atomic with operation 7 or a misaligned one, or a request of an
opcode the agent may not send (sent with ``granted`` set in a class the agent holds no grant of),
and the retried read is sent again without the grant. Because the hold lets about one COH head
be retried per ``RETRY_HOLD`` cycles while the entries are full, a wave brings about 13 grants
spent on other slices, and twelve waves bring about 160. The test fails unless more grants are
spent on other slices than the tracker has entries, every refused or malformed request gets
RSP_ERR and every other one is served, ERR_SLICE and ERR_PROTO count what the reference model
counts, and STATUS.ACTIVE reads 0 after each wave. A last burst of 128 reads must then raise
STATUS.ACTIVE to exactly 104 (the shared entries) with no read retried twice, while 16 I/O writes
sent beside it find room in their agents' reserves and are not retried.

In ``target_thrash_rate`` every caching agent takes 80 lines Modified, eight to a
directory-cache set in the 160 sets 200 to 359, and in MD eight ReadShared requests of other
lines in each of those sets leave every one of them full of dirty entries. For a 2,000-cycle
window each agent then keeps five ReadShared requests of fresh lines in the same 160 sets open
while a VICTIM_DIRTY goes out every second cycle. Every message takes 1 cycle in the fabric, and
memory answers R and B 100 cycles after AR and the last W beat. In MD each read installs over a
dirty entry and writes it back.

``target_thrash_newfirst`` and ``target_thrash_resendfirst`` send the stream of
``target_thrash_retry``: every caching agent takes 128 lines Modified, eight to a set in sets 0
to 255 of the 512, in MD 4,352 ReadShared requests of other lines (17 a set) leave sets 0 to 255
full of dirty entries and the other sets empty, and then for a 2,000-cycle window each agent
keeps five ReadShared requests of fresh lines in sets 200 to 359 open while a VICTIM_DIRTY goes
out every second cycle. 104 of those 160 sets start empty, so in MD most reads install into free
ways and write no entry back. Memory answers R and B 100 cycles after AR and the last W beat,
and an agent queues a granted resend 0 to 6 cycles after its grant. In
``target_thrash_newfirst`` the fabric spends REQ credits oldest first (``fab_req_order=1``), REQ
arrives in the cycle it is sent, the retry path takes 1 to 4 cycles and every other channel 1 or
2. In ``target_thrash_resendfirst`` granted resends go first (``fab_req_order=2``) and every
message takes 2 cycles. Both are held to the requirement of ``target_thrash_rate``: the busier
of AXI R and W must be at least 95% busy in the window. They also fail when a request is retried
twice or never completes (every read's data is checked by its agent), when fewer than 100 of the
108 tracker entries that caching agents may use hold requests on average, or when more than
``2 * GRANT_CAP`` grants wait for their resend to reach the home on average, so the fabric's order
must not leave claimed entries idle. They print R and W busy, the lines read and written, the
metadata-only reads and writes, the directory passes, RETRY_ACK and CREDIT_GRANT per retry
class, the REQ messages of the window, the tracker entries in use and the grants whose resend
has not yet reached the home.

``target_contention_retry`` runs the contention of ``target_contention`` (16 agents, each with
12 ReadUniques of one line in turn) while the two I/O agents keep 104 I/O reads of fresh lines
open until the last ReadUnique is issued. Memory answers them after 300 cycles through the 64
read slots, so they free their entries in bursts, and the owner's answer to each FWD_UNIQUE
takes 40 cycles more in the fabric, so the ReadUniques ahead in the chain free theirs more than
``RETRY_HOLD`` cycles apart. About half the ReadUniques then wait out their hold at the head of
the COH queue and are retried, and the test fails unless at least a quarter of them are. Every
ReadUnique must complete within 16 services counted from the send that was accepted, with at
most one retry. The I/O reads wait in the IO queue, where they hold up no ReadUnique.

``retry_hold`` holds every shared tracker entry with caching agents' reads whose COMP_ACKs the
fabric keeps back. One COMP_ACK is let through 2 cycles after a ReadShared arrives, and the
ReadShared must take the freed entry with no RETRY_ACK. A second ReadShared then finds no entry
for 128 cycles and must get its RETRY_ACK no earlier than ``RETRY_HOLD`` cycles after it arrived,
then a CREDIT_GRANT once the next COMP_ACK goes, and complete. ``retry_hold_victim`` does the same
with VICTIM_DIRTY requests, with the Victim reserve held as well by four dirty Victims whose
WR_DATA the fabric keeps back. ``grant_cap`` has 12 ReadShared requests retried while the fabric
holds every granted COH resend, then lets 10 COMP_ACKs through. Exactly ``GRANT_CAP`` grants may
go out in the next 1,000 cycles, and six new ReadShared requests sent in that time must be
accepted without a retry. Once the resends and the COMP_ACKs go, every request completes, each
retried one after one grant. We hold the entries with COMP_ACKs rather than with slow memory,
because the 104 shared entries outnumber the 64 read slots, and a request admitted while slow
reads hold every slot could not issue its own read.

``ras_park_parity`` holds every way of one set with reads whose CompAck the fabric keeps back,
so that a miss to the set parks with INJECT.PARK armed, and checks ERR_DIR_CE with the miss's
tracker entry, the interrupt and the normal service of the miss. Lookups that do not park leave
the injection armed, and a second parked miss is clean. ``ras_io_be_parity`` arms INJECT.IO_BE
before a full I/O write and before a partial write over a dirty line, neither of which may be
affected, and then before a partial write over memory, whose memory write must carry byte 0 of
beat 0 disabled and WUSER on both beats, with ERR_BUF_PAR naming {slot, 0}, and whose next
reader gets poison on both beats. The reference model is told which beat takes the error.

``ras_wq_be_parity`` arms INJECT.WQ_BE, checks that a read leaves it armed, and then lets a dirty
Victim take it. The Victim's write must reach memory with full strobes and WUSER on both beats,
with ERR_BUF_PAR naming {slot, 0} of the Victim's DATA_PULL and agent 31, and another agent's read
of the line must get both beats poisoned, while the next Victim of another line is clean. For the
combine, the B of the line's first write is held for 1000 cycles (``knob_axi_b_lat``), so that a
second write of the line waits in the write queue. The injection is armed after that write is
queued and taken by a third write, which enables byte 0 and must merge into it. The test fails
unless the line sees two data writes for the three, the second one poisoned and logged with the
slot of the second write. In SF the three are partial I/O writes. In MD each I/O write of a line
left in I misses the directory cache and waits for a metadata read, which is held behind the
earlier write's B, so MD takes the dirty write-backs of three forwards (a ReadShared from another
agent after each Upgrade and store of the owner), which hit the directory cache. The reference model is told the line whose next write is poisoned.
``ras_commit_parity`` arms INJECT.COMMIT before an owner's dirty Victim. In SF nothing may change.
In MD the write's AWUSER must decode (with the testbench's own SECDED) as state I with two bits
flipped, ERR_META must name the line and agent 31, and after 16 misses in the line's
directory-cache set the next read of the line must take the broadcast flow, which the reference
model then expects.

``ras_pwt_meta`` does the same with INJECT.PWT_META, and two MD tests cover the other writes that
can take it. ``ras_pwt_meta_combine`` holds the B of a forward's dirty write-back for 1000 cycles
and arms the injection before the next write-back of the line, which then waits in the
pending-write table with the bad word. A third write-back combines into it and stores its own
word over the bad one, so the line must see two data writes, both with valid AWUSER words, no
error may be logged, and a ReadUnique that misses after 16 fillers must invalidate the two
sharers without a broadcast. A dirty Victim of another line then shows that the injection was
used up. ``ras_pwt_meta_writeback`` arms the injection on an idle slice with one dirty entry in a
set and fills the set until an entry is written back. The fillers write no data, so the first
metadata writeback takes the error. Its AWUSER must be the word of the line's state in the
reference model with bits 0 and 1 inverted, ERR_META must name that line and agent 31, and the
line's next miss must broadcast. Writebacks in another set are then clean.

``ras_log_classes`` takes each error class on its own through its log: the first error's line and
agent, OVERFLOW and a count of 3 after two more, the interrupt with only that class enabled and
with every other class enabled, a write-one-to-clear of the other bits and then of its own, and a
write of its count. ``ras_clear_race`` checks that an error is never lost to a clear on the same
clock edge (*Wainfleet-HN interface*, section "Registers"). It finds the edge at which a stray
COMP_ACK reaches the ERR_PROTO log from ``home_irq``, which rises as many cycles after that edge as
it falls after the edge of a clearing write, and then moves the stray response across a clear of
IRQ_STATUS and a write of ERR_COUNT, 16 positions each. An error on the clear's edge or later must
leave VALID set without OVERFLOW and a count of one, and an error before it is cleared with the
rest. The test fails if no position lands on the same edge.

The MD build runs every top-level test that applies to it, under names ending in ``__md`` (or
``__2md`` and so on for the other seeds). In the error group MD has outcomes of its own: a read
error on a read that supplies a line's state takes the broadcast flow and logs ERR_META, and the
line is then read again, clean. A case file may have an MD version (``<case>_md.txt``), which the
MD build plays in its place. The pipeline cases ``case_model_pipe_busy_forward``, ``_copy_takes_d3``,
``_drain_visible`` and ``_wake_in_flight`` have one, aimed at MD set 0 (and set 8, which shares
its bank) with its eight ways, because their SF lines fall into different MD sets.
``park_no_starve`` and ``ras_evict_count`` take an MD set and its eight ways in the MD build, and
``ras_evict_count`` then checks that EVT_COUNT(EVICT) counts the misses that replace a dirty
directory-cache entry and not the write of a line that a Victim leaves in I.

The ``md_hu_*`` tests look up a line of the holders-unknown table with a request that takes no
way, while memory still holds E(1) from before the failed writes and agent 1 no longer holds the
line. In ``md_hu_io_read`` the line gets there as in ``md_bresp_victim`` (agent 1's dirty Victim
and its retry fail) and agent 16 reads it. A Victim or an Upgrade needs a holder, so in
``md_hu_victim`` and ``md_hu_upgrade`` agents 3 and 4 share agent 1's clean copy and the shared
entry's writeback fails twice instead. Agent 4's VICTIM_CLEAN is then made stale by its own
broadcast, and agent 3's Upgrade loses to it. Agent 3's reissued ReadUnique is held in the fabric
for 4,000 cycles, so that agent 2's ReadShared and its write-back come first. Each test checks the broadcast, then that memory holds I, then that agent
2's ReadShared is granted E from memory with the last written data and no forward to agent 1, and
that memory holds E(2) once agent 2's entry is written back.

``md_inject_meta`` arms INJECT.META on an idle slice and checks each case of the injection (a
miss, a hit that uses its read, a hit that drops it, an Upgrade's metadata-only read) against the
reference model, which is told of the injection when the register is written.
``md_early_ended_read`` plays the case of row 27 of *Design review*. The AXI memory holds the B of
60 metadata writebacks, so the 61st leaves three writeback entries free and stalls D0. A ReadShared
head of line A waits there while a metadata replay evicts A's dirty entry, which makes the
metadata of the head's speculative read stale and leaves its data usable. DIR_PASS stays unchanged
while A's writeback waits for B, and the test releases that B only after the read has ended. It
then checks at the AXI port that the head reads A once more, with ARLEN 0, after that B, that this
read returns the S state the writeback wrote and ends before the commit, and that the S grant
carries the data of the first read.

``ras_dmeta_parity`` arms INJECT.DMETA before a read of an uncached line and before a read of a
line Modified elsewhere whose entry was written back. Each read must take the broadcast flow, the
second one served with the old owner's dirty data, and log ERR_META with its line and requester.
The reference model is told as for INJECT.META. ``ras_wait_parity`` arms INJECT.WAIT before a read
of an uncached line, a read of a line Exclusive elsewhere whose entry was written back, and an
Upgrade whose entry was written back. Each must be served as the decision table gives it (E from
memory, S forwarded by the owner, UPG_ACK with one InvAck) without a broadcast, and log
ERR_DIR_CE with its tracker entry and agent 31. Both tests end with a clean miss, which shows
that the injection was used up.

The tests of the SF eviction engine have no MD row: ``evict_collide``, ``evict_compare_pipe``,
``evict_full_tracker``, ``evict_stale_victim``, ``case_model_eviction_held_read``,
``case_model_eviction_marks_speculative``, ``case_model_pipe_evict_forward``,
``poison_evict_dirty``, ``target_ar_latency_evict``, ``target_evict_rate`` and
``target_evict_unrelated``. Each of them sets up a back-invalidation (INV_WB to the holders of a
way taken from a full SF set) and checks what meets it. MD has no such eviction: a miss in a full
MD set replaces a directory-cache entry and writes its state to memory without a snoop, and the
holders keep their copies. The MD tests of that replacement are ``md_writeback_held``,
``md_writeback_race``, ``md_park_all_busy``, ``md_victim_miss``, ``md_early_ended_read`` and the
``random_md_*`` tests.

``random_md_mixed`` adds atomics and I/O requests to the MD writeback traffic of three
directory-cache sets, with random delays on every fabric channel and memory latencies from 2 to
120 cycles. On seed 3 an atomic on a shared line leaves it I while its own metadata writeback
is owed, and the next atomic queued on the line must take as its old line the sum that the first
wrote, not a read of memory presented before that write. The tracker keeps the data of a read
that meets a metadata writeback and does not read the line again, and the reference model treats
a read presented before a write of its line was owed as stale for later transactions (its
self-test has that case). ``random_md_mixed__3md`` keeps seed 3 in the list.

The unit testbenches in ``dv/unit/`` each put one unit, or a few that are wired together in the
slice, among behavioural models of their neighbours.

.. list-table::
   :header-rows: 1
   :widths: 18 34 48

   * - Testbench
     - Units
     - Expected values from
   * - ``tracker``
     - ``wf_tracker`` and its pools and schedulers, and a second ``wf_trk_pool`` on its own
     - Models of the ingress, directory, snoop engine, memory interface and egress, and a
       reference of the second pool's entries, claims and grants owed
   * - ``dir_pipe``
     - ``wf_dir_pipe``, ``wf_evict``
     - A behavioural directory, with the tracker's held entries, the snoop engine and the memory
       interface modelled
   * - ``md``
     - ``wf_dir_pipe_md``, ``wf_dcache_wb``, ``wf_mem_if``
     - A reference directory and an AXI memory
   * - ``mem_if``
     - ``wf_mem_if``, ``wf_data_buf``, and an MD ``wf_mem_if`` for the committed state
     - A tracker model with its own memory, and a random AXI memory. The byte-enable and
       committed-state error outcomes and the metadata code of the interface specification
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
     - The sequence rules of the protocol specification, kept in the testbench's counters, and
       the byte-enable error outcome of the interface specification
   * - ``regs``
     - ``wf_regs``, ``wf_ras`` (one SF and one MD instance)
     - A register model per instance, and the C register header compiled into the testbench
   * - ``secded``
     - ``wf_secded_enc``, ``wf_secded_dec``
     - Every single-bit flip and random double flips

The ``md`` testbench keeps the design fault that its entry-reuse test was written against, as
``dv/unit/md/own_read_open_at_request.patch``. With it, a metadata-only read counts as
outstanding from its request rather than its issue, so a head that commits before the read
starts leaves its tracker entry unusable, and the next request on that entry waits forever. The
patch is applied to a copy of the tree (``patch -p1``), where ``make unit-md`` then fails two
checks of ``test_commit_before_own_read``. The product tree passes them.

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
     - Every unit testbench and every top-level test. A failing top-level test whose name opens
       an item of the README's known issues is reported as ``KNOWN`` and does not fail the run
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
   * - ``make test-small``
     - Lint of the small configuration and the top-level tests of ``dv/tests/small.list`` built
       at that size (outside CI)

One top-level test or a few are run with ``TESTS='<regex>' BUILD=build dv/run_tests.sh``. The
variables ``JOBS`` (compile jobs, which the two variant builds share), ``TEST_JOBS`` (top-level
tests run at once per variant) and ``BUILD`` (the build folder) are taken by the make targets as well. A test's log is
``build/top/<name>.log``, its wall time ``build/top/time/<name>`` and its coverage
``build/top/cov/<name>.dat``. To see a failure, rerun the test by hand with ``+verbose=1``:

.. code-block:: sh

   build/top/sf/tb +test=random_bp__2 +seed=2 +verilator+rand+reset+2 +verbose=1

``WF_CONFIG=small`` builds the testbench around the small configuration (interface document,
section Configuration) in ``build/top_small/``. The testbench takes its widths and table sizes
from the packages, but some tests aim their stimulus at the full sizes (performance targets and
streams, for example), so ``dv/tests/small.list`` names the tests whose stimulus does not depend
on them: the directed reads, line chains, retries and credit grants, ``random_small``, the atomics,
the I/O writes and the pending-write metadata injection, each in both variants where it applies. The reference model and the monitor check them as at
the full size.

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

The figures below come from the ``make ci-times`` run of "Where the time goes": every unit
testbench and the top-level tests of both variants, followed by ``make coverage``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Result
     - Goal
   * - RTL lines (Verilator line points)
     - 94.5% (651 of 689)
     - 90%
   * - RTL branches
     - 99.0% (1,115 of 1,126)
     - 90%
   * - Cover bins not excluded
     - 100% (385 of 385)
     - every bin

The largest blocks not run are the pseudo-LRU's tree-bound function and the pending-write
table's mask of the entries in use, constant functions that are evaluated only at elaboration,
and the arm of the ingress grant decode for the second I/O agent's write pool: no test has that
agent's I/O write retried and then granted.

The three bins of ``rsp_upg_ack`` after a commit that found E are excluded as well: the home
sends that UPG_ACK only to an Upgrade from the recorded owner, and the protocol model's run
``protocol_upgrade`` proves that no conforming agent sends one (invariant "no UpgAck answers an
Upgrade from the recorded owner", 196,801 states), while the fault run ``fault_owner_upgrade``,
in which an owner may send Upgrade from E, is caught by it.

Mutants
-------

Mutants show that the tests would notice a fault. ``dv/mutants/mutants.tsv`` holds the one-line
faults, each drawn by ``dv/mutants/draw.sh`` (``shuf`` over the unit sources, and an operator
from a fixed list), with its old text, its new text and the test that must catch it. Two rows
were picked by hand instead, with an operator from the same list, because the grant cap and the
admission step were added to units that already had rows: M43 lets the ingress make one grant
past ``GRANT_CAP``, and M44 takes the tracker pool's admission step for a pool that owes exactly
what its cap leaves as if it owed less. The table was committed before any run, and rows are
only added. ``dv/mutants/run.sh`` applies each mutant
to a copy of the tree: one copy per unit holds every row of that unit behind its own switch
(see Continuous integration), and the row's test runs with that switch on. A mutant is killed when the test fails on a check, an assertion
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

``.ci/run`` checks for the tools and runs ``make ci``. The tools that the distribution packages
(make, perl, openssl, coreutils, gawk and the like) are installed after an ``apt-get update`` when
one is missing. Verilator 5, slang, Yosys, SymbiYosys and eqy must be newer than the
distribution's, so a missing one fails the run, as does a missing ``FLOW_HOME``. ``make ci`` runs
lint, elab, test, coverage, formal and mutants side by side (``CI_CHECKS`` holds the list), and
goes on with the others when one check fails. Coverage waits for the tests, whose data it merges.
The memory interface's read-ordering proof starts beside the top-level tests, because its cover
tasks take longest of the formal jobs, and the tasks of every formal job run side by side on free
slots. The mutants need nothing from the other checks and fill the slots that they leave free.

CI must finish within 90 minutes on two cores and within 30 on eight, and ``make ci`` takes its
width from ``nproc``, which follows ``taskset``.

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Variable
     - Value in ``make ci``
     - Meaning
   * - ``CI_SLOTS``
     - ``nproc``
     - Recipes run at once. The mutants' builds and runs take their jobs from these slots too
   * - ``JOBS``
     - 2
     - Compile jobs of each recipe
   * - ``TOP_JOBS``
     - ``CI_SLOTS``
     - Compile jobs that the two top-level builds share
   * - ``TEST_JOBS``
     - ``nproc``
     - Top-level tests run at once per variant
   * - ``MUTANT_JOBS``
     - not used
     - Mutant compile jobs and runs at once when ``make mutants`` runs alone, or under a make
       older than 4.4, whose job pool a plain recipe cannot reach (``nproc`` by default)

Mutant runs
~~~~~~~~~~~

A mutant built on its own costs as much as a whole unit build. Its line changes the members of
the root class that Verilator writes into one header, every generated file includes that header,
and so every file is compiled again even when only one or two of them differ. For the memory
interface that is about 220 s of CPU per row, and the ten rows of that unit alone took most of
the mutants' time.

``dv/mutants/run.sh`` therefore builds one copy per unit, in which every row of the unit is
written so that it takes its new text only in a run that names it with ``+mutant_<id>``, and the
old text otherwise. The switch of each row is a bit of a package that the script writes into the
copy, set once from the plusarg, so that the expression does not scan the arguments each time it
is evaluated. For example, M03 becomes

.. code-block:: systemverilog

   // package wf_mutant_pkg
   bit M03_on = $test$plusargs("mutant_M03");

   // wf_mem_if.sv
   assign merge_wr_ready = wf_mutant_pkg::M03_on ? (buf_mem_wr_ready || wr_sel_merge) : (buf_mem_wr_ready && wr_sel_merge);

The script knows four forms of line: a continuous assignment, a procedural assignment (written
as ``begin if (...) <new> else <old> end``), the condition of an ``if`` or ``else if``, and an
operand that ends a statement. Every row of the table has one of them. A row of another form gets
a copy of its own as before, and so does a row whose test is a top-level test, seeded from the
clean top-level build. The unit's test must pass on the copy with no mutant named, or none of
that unit's kills counts, so a wrong rewrite cannot pass for a kill.

The copies are built without coverage, which a kill does not need.

A run is stopped at the first line that adds to a failure count that is never cleared, because
the test can no longer pass after it. That is the first failed check in most unit testbenches,
and the first failed test in ``fabric`` and ``tracker``, whose check counts start again with each
test. Without that, a mutant that stalls the unit waits for the testbench's watchdog, at four times
the length of a clean run in the memory interface and 50 ms in the MD pipeline's testbench. The
run's output is line-buffered (``stdbuf -oL``), so the line is seen as soon as it is printed. The
kill is still the check's, and a build error or the wall-clock limit of 30 minutes is no kill.

Each unit's rows start as soon as its copy is built. Under ``make ci`` the copies' compile jobs
and the runs take their slots from ``make ci`` itself, so the mutants fill the cores that the
other checks leave idle and widen to every core once the top-level tests end.

On two cores there are two slots. The top-level chain takes one of them (both builds with two
compile jobs between them, then the tests two at a time), and the mutants, unit builds, formal
proofs, lint and elab share the other. Up to four compilers then share the two cores. That costs
little, because the work is bound by the processor, and the largest compile (the 13.8 MB
coroutine described below) needs 1.6 GB.

Where the time goes
~~~~~~~~~~~~~~~~~~~

``make ci-times`` runs the parts of ``make ci`` one after another and reports the wall and CPU
time of each in ``build/ci-times/table.txt``. ``PARTS`` picks some of them, so that parts can be
timed side by side in separate build folders. We reason from the CPU time, because the machine
is shared and its wall times say little. Two cores give CI 180 CPU-minutes (10,800 s) within its
90 minutes, and eight cores give it 240 within 30.

The figures below come from ``taskset -c 6,7 make ci-times JOBS=2`` on two cores of the shared
machine, with ``HOME`` empty, while synthesis and test runs used the other cores. CPU time grows
with the load there, so they err on the high side. The run took 2,492 s of wall time and 4,264 s
of CPU time, with 337 of 339 top-level tests passed and the two known misses, 33 mutants killed
and every formal task passed.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Part (target)
     - CPU time
     - Wall time
   * - Lint (``lint``)
     - 46 s
     - 47 s
   * - Elaboration (``elab``)
     - 50 s
     - 46 s
   * - Formal proofs (``formal``)
     - 774 s
     - 613 s
   * - Mutants (``mutants-run``), 33 rows
     - 652 s
     - 332 s
   * - of which the seven copies' builds
     - 545 s
     -
   * - of which the seven clean runs and the 33 mutant runs
     - 107 s
     -
   * - Mutant equivalence proof of M29 (``mutants-eqy``)
     - 62 s
     - 39 s
   * - Reference model self-test, build and run (``ref-model-selftest``)
     - 44 s
     - 23 s
   * - The unit testbenches, build and run (``unit-tests``)
     - 779 s
     - 455 s
   * - Top-level builds and tests (``top-tests``), 154 SF and 185 MD tests
     - 1,844 s
     - 924 s
   * - of which verilating SF and MD
     - 67 s and 74 s
     -
   * - of which compiling SF and MD
     - 394 s and 416 s
     -
   * - of which the tests, SF and MD
     - 666 s and 820 s
     -
   * - Coverage (``coverage``)
     - 12 s
     - 13 s

The whole of ``.ci/run`` was timed on clean clones of this tree, before its run records were
written into the documents, with an empty ``HOME``, with ``taskset -c 2-7`` and
``taskset -c 0,1`` started together. It passed in 796 s (13.3 minutes) on six cores and in
2,250 s (37.5 minutes) on two, against 30 minutes on eight cores and 90 on two.

Every top-level test runs at its full length in CI. The top-level tests take about a third of
the CPU time, so moving the slowest seeds out of CI would gain little, and ``make test`` and ``make ci``
run the same list.

About half of the CPU time goes into compiling testbenches. Each build also compiles Verilator's
run-time library and two precompiled headers, about 45 s of CPU, which is why even the smallest
unit testbench costs most of a minute.

``dv/build_tb.sh`` has Verilator split functions at 1,000 statements, because gcc's time grows
faster than the size of a function. With Verilator's default of 20,000, one clocked function of
the MD slice (the park table and the memory read path, 18,600 lines with 2,225 line counters) took
93 s of CPU at ``-Os``, where the largest such function after the split takes 32 s. Files are
split at 20,000 statements, because every file loads the precompiled header of the whole model
(about 100 MB). The design's files are compiled at ``-O1`` in place of Verilator's ``-Os``. On
this tree the SF build compiled in 641 s of CPU with files of 5,000 statements at ``-Os``, 488 s
with files of 20,000, 533 s at ``-O1`` and 383 s with both, and ten of its tests, long and short,
took 61 s of CPU on that build against 68 s on the first.

The two variants are built by one make, so they share ``TOP_JOBS`` through its jobserver and MD
takes over the jobs of SF once SF is built, and the tests of each variant start as soon as its
own build is done. One build per variant serves the tests and coverage, and seeds
the copy of a top-level mutant row.

Two parts of the testbench are written for the size of the C++ that Verilator makes of them:

- Verilator writes a copy of a module's code for each of its instances, so sixteen caching
  agents as modules, with the agent's number as a parameter or a port, would be 26 to 32 MB of
  C++. The cache is therefore the class ``wf_tb_cache_model``, whose 0.45 MB of C++ is written
  once, and ``wf_tb_cache_agent`` holds one object of it.
- Verilator turns an initial block into one coroutine with every task it calls inlined, and no
  option splits that function; with every test in one block it would be 33 MB of C++. Each test
  module runs its own tests from its own initial block (see "Testbench"), so the coroutines are
  one per module, the largest 13.8 MB (``wf_tb_tests_ext``), and compile in parallel.

The coroutine files of the top-level testbench (those over 2 MB) are built at ``-O0``,
which ``dv/build_tb.sh`` picks by the coroutine's name and the file's size. For the 2.9 MB
coroutine of ``wf_tb_ras_tests`` gcc takes 67 s of CPU at ``-Os`` and 18 s at ``-O0``. The 13.8 MB
one takes 56 s at ``-O0``, and all of them together about 170 s per variant. The tests spend their
time in the design's clocked functions, which stay optimized. These files take the precompiled
header of the slow files, which is also built at ``-O0``, because gcc refuses a header built at
another level and then parses the whole model again.

A unit testbench's coroutine is split over many files of its root class, none over about 1 MB,
and these files are built at ``-O1`` like the design: the memory interface's bench has 27 such
files of 59, and its checks take 8.4 s of CPU at ``-O1`` against 39 s at ``-O0``, for the same
compile time of about 100 s.
