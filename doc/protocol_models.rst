Model checking
--------------

The protocol and the SF directory pipeline are written in Murphi and checked
with rumur: ``model/wf_protocol.m`` for the messages and
``model/wf_dir_pipe.m`` for the pipeline, cycle by cycle. ``make model`` runs
eight configurations of the two and fails if rumur reports an error or a
check runs past five minutes. ``make -C model faults`` reruns them with each
fix in turn taken out and passes only if rumur then reports the expected
violation. Fault runs use one thread, so that their counterexamples are
the shortest and the same every time. Both models keep the fixed design as
their default.

Protocol model
~~~~~~~~~~~~~~

Three caching agents share two lines, and the SF directory has one entry,
so a miss for one line back-invalidates the other. Agents have M, E, S and
I, a victim buffer that serves snoops until VIC_ACK, and the requester rules
above. Every message travels in its own slot per source, destination and
line, and the slots are delivered in any order. The home keeps a chain per
line, decides at one atomic commit point with the decision table of this
document, and tracks completion flags, the eviction engine, speculative
reads with the eviction placeholder and mark, I/O write order per agent and
the holders-unknown broadcast after an uncorrectable error.

Data is tracked as one bit per copy (cache, victim buffer, message, data
slot, speculative read and memory) that says whether the copy equals the
last value written. A store, an atomic result and an I/O write clear the
bit of every other copy of the line. This is stronger than a counter, which
can wrap around to a stale value that looks right.

A message that its receiver does not expect in its state is an error, at
the agents and at the home. The checks are:

* one writer or many readers per line;
* the directory covers every holder, unless an INV, INV_WB or FWD_UNIQUE to
  that holder is in flight or the line was lost to an uncorrectable error;
* every cached copy holds the last value written, every COMP_DATA and
  FWD_DATA carries it when sent (atomic results aside), and atomics and
  partial writes merge over it;
* memory holds the last value whenever no dirty copy exists;
* an agent sees no snoop for a line between its grant and its CompAck;
* every request completes exactly once: a second final response is an
  unexpected message, and from every state a state with nothing outstanding
  is reachable (rumur's liveness check), besides rumur's deadlock check.

Cover properties require each corner case of the requirements to be
reached: a victim crossing a forward, an Upgrade losing to an invalidate, a
back-invalidation meeting a request for its line, an atomic to a line
modified elsewhere, an uncorrectable error while a transaction is between
D3 and completion, a CompAck overtaking a FwdShared writeback, and an I/O
write waiting for its predecessor. A cover that is never reached fails the
run.

The model also answers which points of the test plan's coverage crosses
(*Verification*, section "Coverage") the protocol can reach. A commit
samples whether its lookup hit and the state it found, and a message samples
the state its transaction found. The checks of the first item below run in
every configuration. The others need the state each transaction found, which
adds states, so only ``protocol_line`` and ``protocol_cover`` keep it
(``TRACK_FOUND_STATE``).

* the never-rule "a commit hits an entry in state I", because every
  transaction that leaves its line in I frees the entry, and the invariant
  that a valid entry names one owner in E or at least one sharer in S;
* a forward (FWD_SHARED, FWD_UNIQUE or FWD_ONCE) comes only from a commit that
  found E;
* an INV comes only from a commit that found S, and so does an UPG_ACK
  (from a conforming agent, which never upgrades a line it owns);
* a transaction that found S gets no SNP_RESP_DATA, because sharers hold
  clean copies and a victim buffer that served a FwdShared is clean.

Each of them fails as it should when its state is changed to one the
protocol does reach (a hit in S, or a forward after a commit that found S).
``protocol_cover`` checks them on two lines with every request type.

The model leaves out the MD variant, retry and credits, tracker, data slot
and queue capacity, data beats, poison and AXI errors, more than one
eviction at a time, ReadUnique from S and requests from the recorded owner
(the model asserts that conforming agents never send them). The pipeline's
parking is not modelled, so a head may decide at any time after an eviction
of its line completes, and it keeps its speculative read. Three bounds keep
the state space small: a caching agent has one request outstanding at a
time, only I/O writes cross the REQ network (other requests join their
chain as they are sent, which loses no order because an agent has one
outstanding), and each configuration caps the requests in flight.

===================== ================================================================= ========= =======
Configuration         Contents                                                          States    Check
===================== ================================================================= ========= =======
``protocol_line``     One line. Agent 2 also sends I/O reads, full and partial I/O      455,649   139 s
                      writes and atomics. One uncorrectable error may strike at any
                      point. Up to 3 requests in flight.
``protocol_evict``    Two lines, three caching agents, up to 2 requests in flight.      1,255,062 102 s
``protocol_io``       Two lines, agent 0 caching, agents 1 and 2 I/O agents sending     289,882   22 s
                      full-line writes, up to 4 requests in flight.
``protocol_cover``    Two lines. Agent 2 also sends I/O reads, full-line I/O writes     2,428,925 1,061 s
                      and atomics. Up to 2 requests in flight.
===================== ================================================================= ========= =======

Pipeline model
~~~~~~~~~~~~~~

One rule is one clock cycle. Its inputs are a new chain head, a
transaction completion (with or without a successor waiting in the chain)
and an eviction completion, each for any line or none. D0 takes woken heads,
then new heads, and a woken parked lookup's replay in a cycle with no head
waiting or once the replay has waited ``REPLAY_WAIT`` cycles (1 in the
model), stalls only when the write queue is full, and reads the one-port
bank. D1 samples
the busy mask and the eviction table and adds what D3 holds. D2 merges the
newest copy of the row and forwards D3 again, and then hits, installs into
a free way, evicts the first way not busy, or parks. D3 queues the whole
row in the 4-entry write queue and enters the transaction in the tracker
and the eviction in a 2-entry eviction table. The queue drains its oldest
row in any cycle in which D0 does not read. The row D2 merges comes either
from D3, the write queue, rows drained in the last two cycles and the RAM
data (the plan), or from D3, the copy D1 took of the newest queued row
including D3's row of that cycle, and the RAM data (the RTL). Each
configuration is run both ways.

The decision itself is abstract: a hit updates its entry (a version bit
flips) and a miss installs the line. A reference directory is updated at
each decision. The checks are that D2 always merges a row equal to the
reference, that the RAM, queue and D3 together hold the reference
directory, that no line sits in two ways, that no lookup proceeds while its
line's eviction is in flight, that no eviction picks a line whose
transaction is between D3 and completion, and that every parked lookup
still has an event left that can wake it, with the liveness check that the
pipeline can always drain.

The model leaves out the protocol content of the decision, SECDED and
degraded sets, the MD second pass, more than one bank and the pseudo-LRU
order. At two sets of two ways a collision in both the set and the ways
needs a fourth line, and that configuration ran past ten minutes without
finishing, so the pipeline is checked in two configurations instead.

=================== ============================================== ======= =====
Configuration       Contents                                       States  Check
=================== ============================================== ======= =====
``pipe_sets``       Two sets of one way in one bank, lines 0 and 1 64,402  21 s
                    in set 0 and line 2 in set 1, drained rows
``pipe_ways``       One set of two ways, three lines, drained rows 250,540 86 s
``pipe_sets_copy``  As ``pipe_sets`` with the D1 copy              43,196  13 s
``pipe_ways_copy``  As ``pipe_ways`` with the D1 copy              222,574 63 s
=================== ============================================== ======= =====

The pipeline rows come from runs with one thread each on an 8-core machine
at a load of about 18, and in the same model the five pipeline fault runs
end with their errors. The other check times come from one ``make model``
run from an empty build folder, which took 4 minutes 39 seconds in all with rumur and the C
compiler, on an 8-core machine shared with other jobs (load about 8). They
include the liveness checks. ``protocol_evict`` takes the longest of them,
about a third of the limit, so a heavily loaded machine can push it over.
The configurations were run again after the coverage checks were added, on
a machine with a load of about 22. ``protocol_line`` (one thread) and
``protocol_cover`` (two threads) passed, and their rows give those runs.
``protocol_io`` passed with the same number of states. ``protocol_evict``
explored all its states without an error but ran past the limit in its
liveness check, with one thread and again with two. ``protocol_cover`` has a
limit of 40 minutes of its own, because its liveness check alone takes about
a quarter of an hour.

Findings
~~~~~~~~

The models found three things that the plan did not say. They also give a
counterexample for each review finding they cover, and for a D1 copy that
leaves out the row D3 queues in the same cycle, which is how the RTL meets
finding 1. Each counterexample became a directed case in
``dv/tests/cases``.

.. list-table::
   :header-rows: 1
   :widths: 48 30 22

   * - Finding
     - Fault run and error
     - Case
   * - A speculative read issued while its line's eviction is in flight must wait behind the eviction's write. Marking data unusable at creation covers only earlier reads.
     - ``fault_hold_reads``, a read returns stale data
     - ``model_eviction_held_read``
   * - An agent whose dirty Victim had been pulled answered a broadcast InvWb with its old line, which overwrote a newer one. The victim buffer copy is now clean once sent on WR_DATA.
     - ``fault_victim_clean``, a read returns the old line
     - ``model_victim_buffer_after_pull``
   * - A requester's next request can join the chain while its CompAck for the head is in flight, so a chain can hold two entries of one agent.
     - The chain overflow assertion of the first version of the model
     - ``model_chain_compack_in_flight``
   * - FwdShared to a dirty owner completing on the requester's CompAck alone (review finding 2).
     - ``fault_fwd_shared_wait``, a read returns stale data
     - ``model_fwd_shared_writeback``
   * - Speculative data not marked when an eviction is created (review finding 3).
     - ``fault_mark_speculative``, a read returns stale data
     - ``model_eviction_marks_speculative``
   * - I/O writes linked in arrival order (review finding 22).
     - ``fault_io_link_order``, deadlock
     - ``model_io_link_order``
   * - A drained row not visible to the merge (review finding 1).
     - ``fault_drain_visible``, D2 merges a stale row
     - ``model_pipe_drain_visible``
   * - The D1 copy without the row D3 queues in the same cycle.
     - ``fault_copy_without_d3``, D2 merges a row older than the directory
     - ``model_pipe_copy_takes_d3``
   * - Busy mask without the D3 forward (review finding 10).
     - ``fault_busy_forward``, an eviction of a line in its own transaction
     - ``model_pipe_busy_forward``
   * - Eviction compare without the D3 forward (review finding 10).
     - ``fault_evict_forward``, a lookup misses an eviction in flight
     - ``model_pipe_evict_forward``
   * - A wake-up in D1 or D2 lost (review finding 18).
     - ``fault_wake_in_flight``, a parked lookup with nothing left to wake it
     - ``model_pipe_wake_in_flight``

Writing the models settled these points, all now in the text above. With
drained rows, one cycle of visibility is the minimum (the model passes with
one and fails with none). The D1 copy needs the row D3 queues in the same
cycle and no drained rows at all. The busy mask and the eviction compare
need the D3 forward both when D1 samples them and again in D2. With a
single way the eviction-compare fault hides behind the busy mask, because
the lookup parks for the wrong but safe reason, so it shows only with two
ways. An atomic result and IoRead data in state I are not acknowledged, an
Upgrade never comes from the recorded owner, UPG_FAIL reaches only an agent that
is already in I, an atomic result reaches only an agent that no longer
holds the line, and a clean owner answers FwdShared with SNP_RESP (S). A
forward always carries an acknowledgement count of zero.

The cases reproduce the models' sequences at the slice's ports, with the
lines of one SF set (set 0, bank 0, slice 3) where a set matters. Exact
cycle alignment inside the pipeline cannot be forced from a case file, so
the pipeline cases crowd the window and the reference model judges the
outcome. Four cases use a ``store`` command (an agent writes its E or M
copy) and one an ``inject`` command (INJECT.UE, a double-bit error in the
next directory entry written), which the case format does not have yet. Those cases
fail to load until it does. The victim-buffer case also needs a VIC_ACK to
arrive after a later InvWb, which only the fabric's random delays give.
