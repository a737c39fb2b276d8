Formal proofs
=============

Random simulation rarely reaches the cases where a queue is full while it wraps, where a
duplicate answer arrives just before the last real one, or where a requester waits behind every
other. We prove those properties instead, each on one module at a small size, with SymbiYosys.
Every harness in ``formal/`` instantiates its module, drives all inputs freely except for the
interface rules it assumes, and compares the module with a small reference written from the
specification. ``make formal`` runs every proof and fails on any result other than a pass,
including an error, a time-out or an undecided induction.

Each property is written twice. The harness states it as a one-expression assertion, which is
what the proof tools accept. The module's bound checker states it as concurrent SVA, which
Verilator checks in every unit and top-level test that builds the module. The checkers are
``wf_fifo_chk``, ``wf_rr_arb_chk``, ``wf_credit_cnt_chk``, ``wf_dir_decide_chk``,
``wf_dir_wq_chk`` and ``wf_dir_park_chk``, bound to every instance of their module, the
answer-counting block of ``wf_snoop_chk``, the admission, hold, grant and cap assertions of
``wf_fab_ingress_chk``, the read-after-write assertion of ``wf_mem_if_chk``, and
``wf_trk_pool_chk``, which only the top-level testbench builds, because the unit benches drive
the pool's inputs outside the ingress rules.

Proofs
------

All proofs are unbounded. The PDR proofs need no help. The k-induction proofs carry extra
assertions that tie the module's state to the reference (for example, that the age matrix of
the write queue is a total order over its occupied slots), and these are proved along with the
rest. Their base case covers only the first cycles after reset, so a change that breaks a
property may end the induction undecided rather than failed, which ``make formal`` counts as a
failure all the same. A counterexample trace then comes from a ``bmc`` task run by hand. Times
are the wall-clock times of the prove tasks, as SymbiYosys reports them in whole seconds, in the
formal part of one ``make ci-times JOBS=2`` run on two cores (``taskset -c 6,7``) while other runs
used the other cores. That part, cover tasks included, took 10.2 minutes and 12.9 minutes of
processor time, and its longest task was the MD cover task of the memory interface (6.4 minutes).

.. list-table::
   :header-rows: 1
   :widths: 16 14 44 16 10

   * - Module
     - Size
     - Properties
     - Engine
     - Time
   * - ``wf_fifo``
     - depth 3 and 4, 4-bit items
     - Occupancy equals the reference queue and never exceeds the depth. Ready and valid
       follow the occupancy. The head is the oldest item still queued, so nothing is lost,
       duplicated or reordered.
     - abc pdr
     - under 1 s, 1 s
   * - ``wf_credit_cnt``
     - 3 bits
     - The count equals the credits given less those spent, and never wraps.
     - abc pdr
     - under 1 s
   * - ``wf_rr_arb``
     - 4 and 5 requesters
     - The grant is one-hot and goes to a requester, whenever any requests. A requester that
       keeps requesting sees at most N-1 grants to others. The cover task shows that N-1 is
       reached, so the bound is tight.
     - abc pdr
     - under 1 s each
   * - ``wf_dir_decide``
     - full size
     - From every legal directory entry and request, the next entry is legal: I with no agent,
       S with at least one, E with exactly one owner and no sharer. The next sharer vector
       lists exactly the holders that keep the line plus the requester if it is granted. Every
       grant goes to a caching requester, by a message, and asks for a CompAck. Forwards go to
       the recorded owner and never to the requester. Invalidations go only to other sharers,
       and the ack count is their number.
     - smtbmc yices
     - 2 s
   * - ``wf_snp_track``
     - full size, one entry chosen by the solver
     - A done is reported exactly once per load, only after every target owed an answer has
       answered, on the tracker port for a transaction and the eviction port for an eviction,
       and dirty exactly when a whole SnpRespData came in. Duplicate, early, stray and
       disallowed answers do not count. A done that is due stays in the done queue until it
       leaves.
     - smtbmc yices, k-induction depth 3
     - 39 s
   * - ``wf_dir_wq``
     - depth 4, one set chosen by the solver
     - Occupancy equals rows pushed less rows drained. The rows of a set drain in push order
       and never from the bank D0 reads. A lookup of the set hits exactly while a row of it is
       queued or pushed in that cycle, and returns the newest of those rows.
     - smtbmc yices, k-induction depth 2
     - 1 s
   * - ``wf_trk_pool``
     - small configuration (16 entries: 2 for Victims, 2 per I/O agent, 2 for evictions,
       8 shared)
     - Room for a retry pool is up exactly while an entry it may use is unclaimed, and admit is
       up exactly while it has more such entries than grants it can still make: those it owes,
       but at most ``GRANT_CAP`` less its claims. Admit is registered, so this shows that its
       step is exact when a retry, a spent or cancelled grant, or both move the grants the pool
       can make. No pool holds more than ``GRANT_CAP`` claims. Every request, grant and eviction
       hold is charged to the pool the specification names, and no pool, reserve or claim count
       goes past its size, so a granted request always finds its entry.
     - smtbmc bitwuzla, k-induction depth 1
     - 6 s
   * - ``wf_ing_req``
     - small configuration (``GRANT_CAP`` 2, ``RETRY_HOLD`` 32 as in the slice), one agent
       lane chosen by the solver
     - A new request goes to the tracker only on its pool's admit and is retried only without
       it, and a request sent with its grant is never retried. A Victim or coherent head is
       retried only after ``RETRY_HOLD`` cycles as head. While the retry path and the error
       queue have room and no grant takes the cycle, a head that can go (an I/O head always
       can) is accepted, retried or refused, or another head is. No Victim head takes an entry
       while a coherent head that has waited could and the Victim has waited fewer than
       ``VICTIM_YIELD`` cycles. A grant is made only on room, below the cap, and never in a cycle
       that admits a new request, and no pool holds more than ``GRANT_CAP`` grants unspent. No
       new request is admitted while a resend waits in the granted queue. A RetryAck goes out
       while a grant is ready only after ``RETRY_ACK_WAIT`` grants have passed it. The watched
       lane gets a grant only while it is owed one for a retry and spends only a grant it holds.
     - smtbmc bitwuzla, k-induction depth 1
     - 2 s
   * - ``wf_dir_park``
     - small configuration (16 entries)
     - A replay leaves only for a woken lookup with no older lookup of its set still parked,
       once per park. A head owed a wake-up asks the arbiter for its replay, and no other entry
       does. D1 sees a set as parked exactly while a lookup of it is parked or replaying. A
       shown replay stays until it is taken and turns urgent exactly when it has waited its
       bound (2 cycles in the proof, ``DIR_REPLAY_WAIT`` in the slice).
     - smtbmc bitwuzla, k-induction depth 1
     - 2.2 min
   * - ``wf_mem_if``
     - small configuration (12 pending-write entries in SF, 16 in MD, 8 read slots), both
       variants, one line and one read slot chosen by the solver
     - A read goes to AR only once every write of its line that the interface had accepted
       by the read's own acceptance cycle has had the B that ends it, and every placeholder
       of the line placed by then has been cancelled or replaced by a write whose B has come.
       A write combined into a queued one ends with that write's B, and in MD a failed
       write that memory's line state depends on alone (a writeback, or a data write that
       leaves its line in I) holds its reads through its second try. The read carries its own
       line, and a write of the line goes to exactly one entry, which has not been sent on AW.
       A placeholder and a new write always find a free entry.
     - smtbmc bitwuzla, k-induction depth 1
     - 1.3 min (SF), 1.6 min (MD)

The write-queue proof follows the low four bits of each row, which tells every queued row
apart. The other bits of a row take the same path through the queue, and following all 642 of
them makes the induction step take minutes. The bound checker compares whole rows.

The proof leaves the pipelines free to take a replay or not, so that an urgent replay gets the
next D0 cycle is not proved. The bound checkers of both pipelines assert it
(``a_replay_escape``, ``a_park_replay_escape``), and the ``dir_pipe`` unit test drives a replay to
its bound under a lookup in every cycle.

No progress bound is proved for the done queue of ``wf_snp_track`` at its full 128 entries.
The proof shows that a due done stays pending until it leaves, the queue is served by
``wf_rr_arb`` on every cycle with a pending done, and the arbiter proof shows that a waiting
requester is served within N grants. Together they bound the wait to 128 cycles, although no
single proof states it.

The pool and ingress proofs together cover the admission rule of the specification's retry and
credit grants. The pool proof assumes that the ingress admits a new request only on the pool's
admit, retries one only without it, grants only on room and below the cap, and makes at most one
new claim per cycle, and the ingress proof shows exactly that, with the pool's room and admit
left free. The ingress counts a pool's unspent grants from the same events that move the pool's
claims (a grant, a granted request taken, a cancel), so its cap is the pool's cap on claims. The
ingress proof also shows that an agent lane is granted only for a retry and spends only a grant
it holds, and that a pool's unspent grants are the sum of its lanes' held grants. So a pool holds
a claim whenever one of its lanes holds a grant, which is what the pool proof assumes of a
granted request and a cancel. With this, a new request takes only entries beyond those the pool
can still grant, so a retried request is passed over only while its pool sits at the cap, and
the entry claimed for a grant is still there when the granted request comes back, so no request
is retried twice. Both proofs read the small package, whose shared part (8 entries) fills in a
few cycles and whose cap is 2. The hold and the yield are counts of the package itself (32 and
4 cycles) and are not scaled.

The hold, the yield and the port's use are stated against a count of the cycles each class
queue has had its head, kept by the harness, so they say nothing of which request is at the
head. The queue data is cut loose, so the head may change under a count that keeps running. A
fault that ended the hold a cycle early, let a pool take a grant at its cap, dropped the yield
or held an I/O head, each planted in a copy of the RTL, ends the induction undecided on the hold
count, the cap, the yield or the port assertions.

The memory interface proof (``wf_mem_order.sby``) follows one line and one read slot. Its
reference lists the pending-write table entries that hold the line's writes and its
placeholder. A write joins the entry that the table gives it in the cycle after acceptance, and
from then on the reference follows that entry only by its AXI ID. The entry ends at the B that
ends its write, in the cycle after the B arrives as in the table, and a placeholder ends at its
cancel or passes to the write that takes it over. Whether a B ends a write is read from the
channels alone, and in MD a B with an error for a one-beat write (AWLEN 0) that has not yet
been sent twice does not end it. A read accepted into the watched slot notes the entries it
must outlive, including those of a write or placeholder of the same cycle, and none may be left
when the slot's AR is presented. We take the entry and slot numbers from the design only as names, so a
write put in the wrong entry or an entry freed early shows up as a difference between the
reference and the table. Three faults planted in a copy of the RTL each give a counterexample
in a ``bmc`` run: a new read sent straight to AR although it meets a write or placeholder of its
line in the same cycle, the same for a placeholder alone, and an MD metadata-only writeback
freed at its first failed B.

The harness cuts loose the W sequencer's and the combining unit's signals to the table (so a
write-queue entry is given back and a combine finishes at any time) and the R path's signals to
the read slots, and it ties off drops, byte enables, metadata and the data inputs. These move
data or delay a write's AW, and none decides when a read may leave. The proof leaves out the
data itself (that a read returns the combined bytes of the writes before it, which the
``mem_if`` bench and ``random_rw_mix`` check), the W beats (the slave may answer a write before
its beats), the full sizes (80 and 128 entries, 64 read slots) and a reset after the first.
Which MD writes get a second try is read from the table's own flags, because a data write's
state comes from the commit register file, which the proof leaves free. So the proof checks
that reads are held through both tries, and the ``mem_if`` checker and the ``md`` bench check
which writes are retried.
Nor does it prove progress, so that a held read is released at all is shown only by the cover
task.

The park table proof first failed on a lost wake-up in the design. Take a lookup A that is the
only parked lookup of set S and whose replay is in the replay register with a row that fails its
parity check. In the cycle the table drops A, a new miss B of set S parks. B finds A still at
the tail of S and records it as the lookup ahead of it, and A leaves in the same cycle. The
wake-up that A's departure should give B is sent to nobody, because B's link to A is written
only at the end of that cycle. B then never becomes ready, and every later miss of S, the
reissued A included, parks behind it. Only a park table row with a parity error (injected with
INJECT.PARK, or a real upset) leads there. A drop now waits for a cycle in which no new lookup
parks, as it already waited for a cycle without a commit, and the proof passes. The cover task
shows a failed replay held beside a new park (``c_drop_held``).

Assumptions
-----------

The free inputs are constrained only by these rules. Each is checked in simulation by the
checker named, so an assumption that the design breaks shows up in the tests. The unit bench
of the directory pipeline sends requests that ingress would have refused, so
``wf_dir_decide_chk`` leaves those out.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Proof
     - Rule
     - Checked by
   * - ``wf_credit_cnt``
     - A credit is spent only while one is held, and the sender never gives a credit that the
       counter cannot hold (the interface allows at most 63 per channel).
     - ``wf_credit_cnt_chk`` (``a_take_avail``, ``a_in_room``)
   * - ``wf_dir_decide``
     - The entry read is legal. Coherent requests come from caching agents and I/O requests
       from agents 16 and 17, because ingress answers any other request itself.
     - ``wf_dir_decide_chk`` (``a_prev_legal``, ``a_next_legal``), ``wf_fab_ingress_chk``
       (``a_req_source``)
   * - ``wf_snp_track``
     - An entry is loaded only once its previous answers are all in and its done has left,
       never by a result and an eviction in one cycle, and forwards go to caching agents. Snoop
       data reaches the tracker only from a caching agent, because the data check rejects
       others.
     - ``wf_snoop_chk`` (``a_load_idle_entry``, ``a_evc_other_entry``, ``a_fwd_tgt_caching``).
       The first allows a load one cycle earlier, as the done is granted, which the tracker
       cannot use because it has not yet seen the done.
   * - ``wf_dir_wq``
     - A row is pushed only when a slot is free or one drains in the same cycle. Error
       injection is off.
     - ``wf_dir_pipe_chk`` (``a_wq_overflow``). ``wf_dir_wq_chk`` undoes an injected flip
       before it compares a drained row.
   * - ``wf_trk_pool``
     - The ingress admits a new request only on admit and retries one only without it, grants
       only on room to a pool that owes a grant and holds fewer than ``GRANT_CAP`` claims,
       claims at most one entry per cycle, and sends
       a granted request or a cancel only for a pool holding a claim. A retry may come in the
       same cycle as a granted request or a cancel, never beside an admission. A retry pool
       owes at most 4,096 grants (16 agents with 256 transactions each). The tracker releases
       only entries in use, request entries on one port and eviction entries on the other.
     - ``wf_fab_ingress_chk`` (``a_admit_beyond_owed``, ``a_retry_without_admit``,
       ``a_grant_needs_room``, ``a_grant_below_cap``, ``a_one_room_user``,
       ``a_retry_msg_matches``, ``a_cancel_refused_grant``), ``wf_trk_pool_chk`` (``a_grant_owed``, ``a_alloc_claimed``,
       ``a_cancel_claimed``), ``wf_tracker_chk`` (``a_pool_total``)
   * - ``wf_ing_req``
     - The fabric sends a request only with a credit of its class, so a resend that finds the
       granted queue full has room in its class queue. The queues are cut out, so each class
       head is any request that the port would have queued in its class, and the granted head
       any request with ``granted`` set. An agent has at most 256 transactions, so its retried
       and granted requests stay below that.
     - ``wf_fab_ingress_chk`` (``a_req_q_no_overflow``, ``a_cnt_no_wrap``)
   * - ``wf_dir_park``
     - The pipeline parks a new lookup only for an entry with nothing parked, parks again or
       commits only a replay it took, takes a replay only while one is offered, and never parks
       and commits in one cycle. A set event in the cycle a lookup parks reaches the table as
       that lookup's own wake-up. The register file's read data is free, so any row may fail
       its check.
     - ``wf_dir_park_chk`` (``a_park_new_free``, ``a_park_replay_taken``, ``a_done_taken``,
       ``a_take_valid``, ``a_done_or_park``, ``a_park_event_woken``)
   * - ``wf_mem_if``
     - The slave sends a B only for a write it has taken on AW and not yet answered. A
       placeholder is placed only for a line with none in place, and only while fewer than
       four remain that no write takes over in that cycle, because the eviction engine has four
       slots and one eviction per line. SF sends no metadata reads or writebacks and MD no
       placeholders or eviction writes, as ``wf_home`` ties them. Reset is applied once, at
       the start.
     - ``wf_mem_if_chk`` (``a_b_expected``, ``a_one_hold_per_line``, ``a_hold_count``,
       ``a_hold_room``)

Every harness also has a cover task that must reach a named case within a few cycles: a full
FIFO refilled after its pointers wrapped, a full credit counter, the longest arbiter wait, a
ReadUnique with two acks, a dirty done after a FwdShared, a duplicate answer dropped, a
lookup that picks the newest of three queued rows, an admission beside grants owed, also with
the pool at its cap, a retry and a spent grant in one cycle of a pool that owes exactly what its
cap leaves, grants from a reserve and from the shared entries, an eviction hold in the shared
entries, a grant spent by the agent it was made for, a Victim and a coherent head retried after
their hold, a coherent head admitted within it, an I/O head retried while a coherent head waits,
a coherent head admitted ahead of a Victim that gives way, a pool at its cap of unspent grants,
a lookup woken as
the older one of its set leaves, a replay that parks again, a dropped replay, a head woken by
eviction resources, a drop in the cycle a new lookup of its set parks, an urgent replay
taken, and reads sent to AR
after being held behind a write or placeholder, after waiting on a named entry, after their
placeholder was taken over by a write (SF) and after being held behind a metadata-only write
sent a second time (MD). An assumption that ruled out real traffic would fail these tasks, so
a proof cannot pass vacuously. The memory interface's cover tasks send every request to one
line, which only narrows what the proof allows and keeps their search of up to 22 cycles to a
few minutes. The ingress cover task needs 34 cycles for the RetryAcks after the hold.

Running
-------

``make formal`` runs one SymbiYosys job per ``.sby`` file, each in ``build/formal/``, and prints
the result line of every task. The tasks of a job run side by side on every core, and under
``make -j2 formal`` all the jobs share two. The
answer-counting proof and the memory interface job take most of the time, the first because it
holds all 128 entries of the tracker and the second because its cover tasks search up to 22
cycles. The memory interface and ingress jobs write their traces by simulation (``vcd_sim``),
because the solver's own trace writer took minutes per trace on a design of this size, and ten
minutes for one 34-cycle trace of the ingress.
A failing proof leaves its counterexample as ``trace.vcd`` under the task's engine folder.

A value the solver picks once, such as the watched entry, is a flop with no reset and no
initial value that keeps its value. The slang front end of Yosys drops the ``anyconst``
attribute without a warning, and a signal marked with it would change every cycle. The FIFO
job maps its memory to flops before the proof, because the PDR engine otherwise finds a
counterexample that the trace writer cannot convert. The park table job cuts the read data of
its register file loose (``cutpoint``), which leaves the 16 rows of 64 bits out of the proof
and lets any replay fail its parity check, and the ingress job cuts the data of its class
queues in the same way. The pool, ingress and park table harnesses state their properties as
immediate assertions, so a one-step induction (depth 1) already assumes every one of them in
the step's first cycle. These three jobs use bitwuzla, which closed the pool's induction in 15
seconds of processor time where yices had not finished after minutes.

Not proved
----------

These properties are checked by simulation only: the tracker's line chains (one head per line,
service in arrival order, every waiting entry woken once). The chain logic is spread over
``wf_tracker`` and its entries, and a harness of the tracker at 16 entries would need every
event that completes an entry written down as an assumption.

The memory interface's read ordering is proved at the small configuration only, and the data a
held read returns and its release are left to simulation (see Proofs).
