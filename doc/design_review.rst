Design review
=============

The plan was reviewed before design work by reviewers who saw only the requirements and the
plan. Each row gives a failing case they worked through, its severity, the fix that is now in
the design (or why there is none) and the test or run that covers it. Severity S is data
corruption, lost ownership, a hang or an unmet requirement, and M is minor. Unit tests are named
by unit (``make unit-<name>``), top-level tests by the name ``make test`` runs them under, and
``make model`` runs the Murphi models of the protocol and of the directory pipeline. A test
marked planned is not written yet, and the entry says what it must show. Rows 34 and 35 come from a review of two later
changes by a reviewer who read the requirements, the architecture and the changed sections of
the specifications.

.. list-table::
   :header-rows: 1
   :widths: 4 30 4 32 30

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - 1
     - Lookup L reads a bank while T's row for the same set waits in the write queue, the row
       drains during L's D1, and L's whole-row write then erases T's update.
     - S
     - D1 copies the newest queued row of its set from the write queue, including the row D3
       pushes in that cycle, so a row that drains while the lookup is in D1 is still merged.
       The plan's alternative, keeping a drained row visible for two more cycles, is what the
       pipeline model checks.
     - ``dir_pipe`` (a row draining while the next lookup of its set is in D1), ``make model``
       (pipeline runs ``pipe_sets_copy`` and ``pipe_ways_copy`` check the D1 copy, the others
       the plan's variant)
   * - 2
     - The requester's CompAck overtakes a dirty owner's writeback after FwdShared, and the next
       ReadUnique reads stale memory. FwdOnce and a winning Upgrade had no completion event.
     - S
     - Every forward is answered by a snoop response to the home. FwdShared to a dirty owner
       completes only when the memory interface holds the writeback. Upgrade ends with CompAck.
     - ``make model`` (FWD_SHARED_WAITS_OWNER), ``rs_dir_e_dirty`` (a third reader after the
       forward gets the written-back line from memory), ``case_model_fwd_shared_writeback``,
       ``upgrade_ack_before_fwd`` (the UPG_ACK or the InvAck of a winning Upgrade held in the
       fabric while a read of the line waits for its forward)
   * - 3
     - A new head's speculative read of line V passes the memory interface before V's eviction
       or directory-cache writeback is entered, and returns data or metadata older than the
       write.
     - S
     - The write enters the pending-write table as a placeholder at creation, and a second
       tracker search port marks speculative data for V unusable. MD's D2 also takes state from
       the writeback queue, and because an MD writeback changes no data byte, the port drops
       only the metadata there and the data stays usable.
     - ``make model`` (MARK_SPECULATIVE_ON_EVICT), ``mem_if`` (placeholders hold reads),
       ``make formal`` (``wf_mem_order``: a read waits for every placeholder of its line
       placed by its acceptance),
       ``tracker`` (kills of speculative data), ``md`` (lookup of a line whose writeback
       awaits its B), ``evict_collide`` (a read or Victim of the
       evicted line sent from 6 cycles before to 30 cycles after the miss that evicts it, with
       the InvWb held in some rounds), ``case_model_eviction_held_read``,
       ``case_model_eviction_marks_speculative``
   * - 4
     - An MD directory-cache miss parks before its read returns, drops the read on replay and
       reads again, so it can loop and every miss costs two reads.
     - S
     - Waiting for its own metadata is not a park. The lookup keeps its read, re-enters D0 when
       it returns and installs the entry on that pass.
     - ``md`` (64 streaming misses read 64 lines once each), ``md_stream_one_read__md`` (AXI
       reads counted per line, in waves and with the read slots full)
   * - 5
     - After an uncorrectable directory error the transaction grants E from memory while the
       real owner still holds M, and the owner's data is lost.
     - S
     - The transaction drops its speculative read, sends InvWb to all 16 agents, grants nothing
       until all have answered and takes dirty data from an answer. Later misses in the
       degraded set do the same.
     - ``make model`` (INJECT_DIRECTORY_ERROR), ``dir_pipe``, ``regs`` (INJECT.UE pulse),
       ``dir_double_bit_error``, ``dir_ue_forward``, ``dir_ue_invalidate``, ``dir_ue_pull``,
       ``dir_ue_chain``, ``dir_ue_own_line``, ``poison_ue_dirty``
   * - 6
     - MD: a read error with zero RUSER looks like valid state I, and a failed metadata
       writeback leaves stale state in memory.
     - S
     - RRESP errors and uncorrectable metadata on a state-supplying read take the broadcast
       flow. A failed write that is memory's only record of its line's state (a metadata
       writeback, or the data write of a dirty Victim, an atomic or an I/O write, which
       leaves the line in I) is sent once more as a metadata-only write, and then its line
       is held as holders-unknown. BRESP is logged.
     - ``md`` (RRESP error, corrected and uncorrectable metadata, a writeback and a dirty
       Victim's data write each failing once and twice), ``axi_read_error__md``,
       ``md_meta_read_error__md`` (line read and metadata-only reads of an Upgrade and a
       Victim), ``md_meta_ecc__md``, ``md_meta_write_error__md``, ``md_bresp_victim__md``,
       ``md_bresp_atomic__md``, ``md_bresp_io_write__md``
   * - 7
     - Reset in mid-traffic: MD metadata names owners that are gone and a forward hangs, and
       AXI or fabric responses from before the reset match entries allocated after it.
     - S
     - The slice's reset is shared with its AXI slave, fabric port and the agents' coherence
       state. MD requires memory zeroed after reset and grants REQ credits only once software
       sets CONTROL.MD_ENABLE.
     - ``reset_mid``, ``first_cycle``, ``regs`` (reset in traffic, APB in the first cycle
       after reset, MD_ENABLE), ``mem_if`` and ``dir_pipe`` (reset in traffic),
       ``reset_mid__md``, ``first_cycle__md``, ``md_reset_enable__md`` (no REQ credit before
       MD_ENABLE, reset with writebacks in flight, MD_ENABLE written in the first cycle)
   * - 8
     - An I/O agent writes payload then flag, the fabric reorders or retries them, and a core
       sees the new flag with the old payload.
     - S
     - I/O writes carry a sequence number and complete in its order. At most 8 are outstanding
       per I/O agent, with 8 tracker entries reserved for each.
     - ``io_order`` (writes out of order, with gaps and eight in flight, completing in
       sequence), ``io_payload_flag`` (payload and flag writes reordered by the fabric, flag
       read by a core)
   * - 9
     - A forwarded read completes but is released only when its dropped read returns. A request
       that links behind it in between is never woken.
     - S
     - The chain search matches only entries that have not completed, with a bypass for a
       completion in the same cycle.
     - ``tracker`` (a request in the cycle its predecessor completes), ``chain_order``
   * - 10
     - X evicts line b in D3 while head Y for b is in D1. Y misses the eviction and busy
       compares a cycle later and grants b from memory while its owner holds M.
     - S
     - The busy mask and eviction compare cover every transaction and eviction that passed D3
       before the lookup's D2.
     - ``make model`` (pipeline model, D3_FORWARD_TO_BUSY and D3_FORWARD_TO_EVICT_COMPARE), ``dir_pipe`` (the last free
       way taken in D3 while a miss is in D1 or D2, and an eviction created in D3 while the
       lookup of its line is in D1 or D2), ``evict_compare_pipe`` (a lookup of the evicted line
       one, two and three cycles behind the miss), ``evict_stale_victim`` (a stale Victim of the
       line reaching the home a few cycles before or after the miss),
       ``case_model_pipe_evict_forward``, ``case_model_pipe_busy_forward``
   * - 11
     - With two beat banks in the data buffer every port is fully loaded at the full memory
       rate, and atomic results and write-combining merges have no write port.
     - S
     - Four banks by beat and slot parity, with every reader and writer assigned a port, each
       about half loaded.
     - ``target_dat_busy``, ``atomic`` (atomics sharing the memory interface's ports with its
       own and inbound traffic), ``target_dat_busy_dirty__md`` (a metadata writeback for every
       install), ``target_dat_busy_wb`` and ``target_dat_busy_wb__md`` (the same with a dirty
       Victim every two cycles; writes now give back their write-queue entry once their W beats
       are read and the pending-write table keeps 64 of them until B, see the README's known
       issues)
   * - 12
     - MD: most modified lines miss the 4,096-entry cache, so the forward waits for memory
       metadata, about 107 cycles against the 6-cycle target.
     - S
     - None inside MD, because the owner is known only from memory. MD meets the target on
       directory-cache hits, and the miss case is a known issue, measured per variant.
     - ``target_fwd_latency`` (SF), ``target_fwd_latency__md`` (hit),
       ``target_fwd_latency_miss__md`` (miss, measured and listed as a known issue)
   * - 13
     - A stream at an 8 KB stride hits one directory bank and runs at half rate.
     - M
     - The set index folds in upper address bits, and its upper three-bit groups fold into
       the bank bits. The first fold alone left an 8 KB stride in one bank for 256 lines, and
       ``stride_8k`` measured 0.50 lookups per cycle before the second was added.
     - ``dir_pipe`` (one-bank lookup rate), ``stride_8k`` and ``stride_8k__md`` (an 8 KB-stride
       read stream at one request per cycle; the MD run is a known issue, because each MD miss
       takes a second pass when its metadata returns)
   * - 14
     - D2 as written is about 2.85 ns against a 2.5 ns clock.
     - M
     - The bypass source select moves to D1 and every source is tag-compared in parallel.
     - ``make synth`` timing at the slow corner
   * - 15
     - Evictions reserve 4 entries but 16 may be in flight, so a fifth eviction could take a
       way with no tracker entry for its data.
     - M
     - D2 reserves the eviction slot and its tracker entry before committing, or parks.
     - ``dir_pipe`` (a miss parks with no held tracker entry, and a seventeenth eviction parks
       until a slot frees), ``evict_full_tracker`` (20 misses in full sets while reads with
       400-cycle memory fill the tracker and snoop answers take 150 cycles more, with at most 16
       evictions in flight and no request retried twice)
   * - 16
     - An eviction's line search on the allocation port delays a read captured in the same
       cycle to ARVALID in cycle 4.
     - M
     - The eviction search has its own tracker port.
     - ``tracker`` (kills on their own port), ``target_ar_latency``,
       ``target_ar_latency_evict`` (reads to uncached lines captured 2 to 7 cycles after misses
       that evict)
   * - 17
     - A forward queued behind a 15-target invalidation goes out 20 cycles after acceptance.
     - M
     - Forwards go ahead of invalidation expansion in the snoop engine.
     - ``fabric`` (forwards first), ``multicast_inv``
   * - 18
     - A parked lookup starves while new misses take each freed way, and a wake-up that fires
       while a lookup is in D2 or D3 is lost.
     - M
     - Parked lookups replay oldest first, new misses in a set with parked lookups park behind
       them, and no wake-up is lost in D2 or D3. A replay leaves D0 to arriving heads for at
       most ``DIR_REPLAY_WAIT`` cycles.
     - ``make model`` (pipeline model, WAKE_IN_FLIGHT), ``dir_pipe`` (parking, replay
       order and the wake-up window, misses of a set in arrival order under continuous traffic,
       eviction completions across the window, two sets woken in consecutive cycles, and a
       replay that waits for a free D0 cycle or takes D0 after ``DIR_REPLAY_WAIT`` cycles),
       ``case_model_pipe_wake_in_flight``, ``park_no_starve`` (60 misses to a set whose ways
       free one by one commit in arrival order)
   * - 19
     - A duplicate ack from one agent closes a count while another agent still holds the line,
       and a stale CompAck completes a reused entry.
     - M
     - The snoop engine tracks pending responses by target, and CompAck must come from the
       entry's requester. Anything else is logged as ERR_PROTO and dropped.
     - ``fabric`` (a duplicate cannot stand in for a missing response), ``tracker`` (stray
       CompAcks), ``regs`` (logs), ``ras_proto_same_cycle``, ``ras_snoop_dup_data`` (a
       repeated beat with other data leaves the held beat alone)
   * - 20
     - One waiting flag per agent and class gives one grant to an agent with three retried
       requests, and an eviction could take a granted entry.
     - M
     - Retries are counted per agent and class, and granted entries are reserved against
       evictions and other classes.
     - ``fabric`` (retry and grant), ``retry_grant``, ``target_contention``
   * - 21
     - MD streaming with Victims adds metadata reads and writes, so a line every two cycles in
       both directions cannot also carry metadata.
     - M
     - Metadata-only accesses are single beats, metadata rides on every data write, and rates
       are reported per variant.
     - ``target_dat_busy_dirty__md`` (reads with a metadata write per install),
       ``target_dat_busy__md``, ``stride_8k__md`` and ``target_dat_busy_wb__md`` (Victims and reads
       at once), with their rates in the README per variant

A second review of the plan added four rows.

.. list-table::
   :header-rows: 1
   :widths: 4 30 4 32 30

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - 22
     - Agent 16 writes A then B and agent 17 writes B then A, and both arrive reordered. Each
       later write heads its line's chain and waits for its own predecessor, which is linked
       behind the other agent's later write, so all four wait forever.
     - S
     - An I/O write is linked into its line's chain only after the same agent's preceding
       write has been linked.
     - ``io_order`` (the crossed writes of two agents to two lines, second writes first),
       ``io_crossed``, ``case_model_io_link_order``
   * - 23
     - A sequence number counted per agent across all slices has gaps at each slice, so a slice
       waits forever for a number that went elsewhere.
     - S
     - The sequence number is counted per agent and per slice, from zero after reset. An agent
       that needs order between slices waits for COMP.
     - ``io_seq_slices`` (one agent writing to four slices with interleaved addresses)
   * - 24
     - With 8 MD writeback entries held until B and 100-cycle memory, at most 8 writebacks per
       about 110 cycles go out, which caps a writeback-bound stream near 16% of the data
       channel.
     - S
     - The writeback queue holds 64 entries (``MD_WB_ENTRIES``).
     - ``target_dat_busy_dirty__md`` (a miss stream that evicts a dirty directory-cache entry
       per install keeps DAT at least 95% busy)
   * - 25
     - A metadata write that fails twice must be remembered as holders-unknown, and an
       unbounded list of such lines cannot be built.
     - S
     - An 8-entry holders-unknown table with a sticky overflow flag. Once it overflows, every
       directory-cache miss broadcasts until reset, and the overflow is logged as ERR_META.
     - ``md`` (nine failed metadata writes, then a miss that must broadcast),
       ``md_meta_write_error__md``

One change to the architecture was made during design work, after both reviews, and no reviewer
has seen it yet. It is listed here in the same form.

.. list-table::
   :header-rows: 1
   :widths: 4 30 4 32 30

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - 26
     - In MD a read-type head woken from its chain has no speculative read. If its first pass
       misses the directory cache, a metadata-only read and then a line read from D3 cost two
       memory reads and two memory latencies, where a head allocated as head reads its line once.
     - M
     - The architecture changes: when the woken head's first pass finds no state, the pipeline
       asks the tracker for the head's line read at that pass's D3, and the tracker issues it as
       the head's speculative read. Its metadata decides the replay and its data serves the
       request, or is dropped, under the rules for speculative data. It is issued after the head
       became head, so the memory interface holds it behind every write of the chain, and a
       writeback of the line created later makes its metadata stale. The tracker declines for a
       head that is not read-type or whose read cannot be reissued, and the pipeline then reads the
       metadata alone.
     - ``md`` (a woken ReadShared of an E line and of an S line each read their line exactly
       once and decide from its metadata, and a head the tracker declines gets one metadata-only
       read), and among other traffic ``random_md_writeback__md`` (305 early reads taken),
       ``random_md_writeback__2md`` (303), ``random_md_mixed__md`` (221) and
       ``md_stream_one_read__md`` (3), whose results the reference model checks

Review of the woken head's early read
-------------------------------------

A later review covered only the change of row 26, against the MD sections of the protocol and
interface documents. We worked the early read against Victims of its line (clean and dirty,
from the owner and from a sharer), directory-cache evictions and their placeholders, metadata
writebacks of the line with and without an error response and retry, a line in the
holders-unknown table, a later head's speculative read of the line, a drop of the early read,
a reset with the read in flight and reads held at the memory interface's limit of 64. None of
these lost data or ownership or left a lookup waiting, and one case differs from the documents.

.. list-table::
   :header-rows: 1
   :widths: 4 30 4 32 30

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - 27
     - A ReadShared of line A is allocated as head and the memory interface takes its
       speculative read. A miss of another line in A's set then evicts A's dirty entry, the
       writeback marks the read unusable and it is dropped. The head's first pass is held in D0
       behind metadata replays and woken heads until the writeback's B has come and the dropped
       read has ended, so the pass finds A neither in the cache nor in the writeback queue and
       waits. Both documents give such a head, whose own read ended without usable metadata, a
       metadata-only read (ARLEN 0) and a second line read after the decision. The tracker
       instead finds the entry without a read and takes the ask, so one line read (ARLEN 1)
       decides the request and serves it. A speculative read cancelled in the tracker before it
       reached the memory interface ends the same way.
     - M
     - None in the RTL. The line read goes out after the writeback's B, so its data and
       metadata are current and the request costs one read. The MD variant section and the MD
       metadata traffic table now say that a read-type head with no read in flight when its
       first pass waits gets the line read, whether it was woken or its speculative read was
       cancelled or has ended. Only a head whose dropped read is still in flight waits for it
       to end and then reads the metadata alone. A later change keeps the data of a read that
       meets an MD writeback, so in the case above the read is no longer dropped: the head
       serves the request from it and reads only the metadata (ARLEN 0) after the B.
     - ``md_early_ended_read__md``: the case above, with the grant's data taken from A's first
       read, one ARLEN 0 read of A after the writeback's B and no second ARLEN 1 read

Review of the closure changes
-----------------------------

Three changes were made to the plan late in the design: the MD provisional install, admission
beside retried requests with the I/O reserves kept for writes, and two new rows of the budgets.
One reviewer read them with the requirements and the protocol specification's MD section. Two
details were settled during design work and are in the specifications. A confirmation needs a
clean word from the entry's own line read, so a corrected word also replays. An I/O write's
entry stays in use after its COMP until its data has left the data buffer, so a write can still
be retried when its agent's whole reserve is in use or claimed and no shared entry is unclaimed,
but one reserved entry then belongs to a completed write and frees without waiting for anything,
and the grant made from it serves only that agent's writes.

.. list-table::
   :header-rows: 1
   :widths: 4 30 4 32 30

   * - #
     - Failing case
     - Sev
     - Fix
     - Covered by
   * - 28
     - Agent 1 holds A in M and memory's metadata says E(1). Agent 2's ReadShared installs a
       provisional E(2). The metadata arrives as E(1), the lookup replays, hits its own
       provisional way, takes E(2) as the state and grants E from memory while agent 1 still
       holds M.
     - S
     - The replay treats its own provisional way as a miss, both as the source of state and for
       the holders-unknown flow, and writes its decision into that way.
     - ``md`` (``test_prov_replay``: memory says E(1), the replay forwards to agent 1 into the
       same way), ``md_prov_owner_dirty__md`` (the case above with slow metadata and with
       metadata one cycle after the request), ``md_prov_stale__md`` (a stale word that says I
       while agent 1 holds the line M)
   * - 29
     - The shared entries are full of caching agents' reads. I/O agent 16's read is retried,
       its writes w6 to w12 hold seven reserved entries and w5 is delayed in the fabric. The
       eighth reserved entry frees, a grant goes to agent 16, and it spends the grant on the
       read. Then w5 is retried while w6 to w12 wait on it, or the granted read is refused.
     - S
     - I/O reads are a retry class of their own (class 3), served from the shared entries only.
       Admission and grants count only the entries the request may use, and a freed shared
       entry goes round robin to the classes waiting for shared entries.
     - ``io_write_reserve`` and ``io_write_reserve__md`` (the case above step by step, and at the
       small configuration scaled to its reserve of two), ``fabric`` (``io_read_class``),
       ``make formal`` (``wf_ing_req``: a grant is spent only in its own class)
   * - 30
     - In MD, once the directory cache thrashes, a line's entry is evicted with a metadata-only
       write and its later dirty Victim misses and needs a metadata-only read. Each line then
       costs three beats on R and three on W, so a line every two cycles each way cannot be
       carried.
     - S
     - MD claims the both-ways rate while Victims hit the directory cache. The thrashing rate,
       bound by AXI at about a line every three cycles each way, is measured and reported per
       variant.
     - ``target_thrash_rate`` and ``target_thrash_rate__md``, with their figures in the README.
       MD misses the measure, see the known issues
   * - 31
     - A stream in which every miss evicts a line held M sends two DAT beats per eviction and one
       CompAck per grant, so inbound DAT fills while RSP is half busy, and a measure on RSP alone
       cannot be met.
     - S
     - The stream is bound by whichever inbound channel fills first, and that channel's
       occupancy is the measure, beside requests that take no way being accepted and looked up
       without delay.
     - ``target_evict_rate`` (clean holders, RSP bound), ``target_evict_rate_dirty`` (Modified
       holders, DAT bound), ``target_evict_rate_mixed`` (with unrelated hits, which D0 serves
       ahead of the parked misses' replays)
   * - 32
     - A metadata word that lands while the first pass is still in D1 to D3 finds no
       provisional entry yet, so the head could wait forever. The grant's data could also leave
       before its metadata is checked.
     - M
     - Such a word counts for the provisional commit. The grant's data is held until the
       metadata has been checked.
     - ``md`` (``test_prov_early_word``: words landing in each of D0 to D3 of the first pass),
       ``md_prov_early_meta__md`` (memory latency of 0 to 8 cycles), ``md_prov_stream__md`` (no
       COMP_DATA before its read's last R beat)
   * - 33
     - Admission compared free entries with agents waiting, but grants are owed per retried
       request. At the small configuration two I/O agents whose first writes are delayed fill the
       shared entries with later writes and hang.
     - M
     - Admission compares free unclaimed entries with retried requests still owed a grant. Every
       configuration keeps the I/O reserve at least the agent's window of outstanding writes
       (``IO_WRITE_WINDOW``), which ``wf_home`` checks when it is elaborated, so the small build
       narrows the window to two.
     - ``admit_beside`` and ``admit_beside__md`` (admitted when the room exceeds the grants the
       pool can make, retried when it only covers them), ``make formal`` (``wf_trk_pool`` and ``wf_ing_req``),
       ``io_write_reserve`` at the small configuration (``make test-small``)
   * - 34
     - Later I/O writes of two agents hit lines of one full set, commit and hold every way busy,
       while the agents' earlier writes wait in a line chain behind a miss of that set. The miss
       waits for a way, the ways wait for the later writes, and those wait for the earlier ones.
     - S
     - An ordered I/O write looks up the directory only after the same agent's preceding write
       has committed, so a way is only ever held by a write whose predecessors have committed.
       Its place is freed as its COMP leaves. The review of this change found the per-line order
       stated as allocation order (now chain order) and the cost in MD, where an agent's next
       write waits for the metadata read of a write that misses (a known issue).
     - ``io_write_set_held`` and ``io_write_set_held__md``, ``io_window_refill`` and
       ``io_window_random`` (both variants), ``io_order`` (``later_write_waits``), ``tracker``
       (``io_lookup_gate``, ``io_done_at_comp``)
   * - 35
     - Under overload every new request is retried, granted resends wait behind new requests
       in their class queue, and grants take turns with RETRY_ACKs on the retry path, so claimed
       entries sit idle and acceptance falls to the grant rate.
     - S
     - Granted resends enter a queue of two of their own, offered ahead of the class heads. A
       grant goes ahead of a RETRY_ACK not yet queued for the port, and a RETRY_ACK lets at most
       ``RETRY_ACK_WAIT`` grants pass. The review of this change found the REQ credit rule silent
       on the granted queue and on two frees in one cycle, and the reserve rule silent on owed
       entries; the interface document now states all three.
     - ``target_thrash_retry`` and ``target_thrash_retry__md``, ``target_thrash_rate``,
       ``fabric`` (``retry_turns``,
       ``admit_grant_turns``), ``make formal`` (``wf_ing_req``, ``wf_trk_pool``)
   * - 36
     - Under overload the agents may spend their REQ credits on new requests ahead of granted
       resends. Grants then claim entries that sit idle for hundreds of cycles while admission
       stays closed and every new request is retried (R 51.9% and W 42.4% in MD). With resends
       first, every freed entry goes to a grant, so each request costs two REQ messages and two
       retry-path messages, and the reads queue behind the Victims.
     - S
     - A VICTIM or COH head without an entry waits ``RETRY_HOLD`` cycles at its queue head before
       its RETRY_ACK, and other heads go past it. A retry pool holds at most ``GRANT_CAP``
       grants unspent, and admission keeps back only the grants a pool can still make, so a
       pool at its cap no longer keeps new requests out. A COH head that has waited and can take
       an entry goes ahead of a VICTIM head for the first ``VICTIM_YIELD`` cycles of the Victim's
       wait. The caps are per pool, so a slow resend holds up only grants of its own pool.
     - ``target_thrash_newfirst__md`` and ``target_thrash_resendfirst__md`` (fail on the tree
       before), ``retry_hold``, ``retry_hold_victim`` and ``grant_cap`` (both variants),
       ``target_dat_busy_wb`` (both variants), ``fabric`` (``retry_hold``,
       ``hold_others_pass``, ``victim_yield``, ``grant_cap``, ``admit_at_cap``), ``tracker``
       (``grant_cap``, ``pool_step``), ``make formal`` (``wf_ing_req``, ``wf_trk_pool``)
