Coherence protocol
==================

Wainfleet-HN runs our own MESI directory protocol. Every line has exactly one
home slice, and that slice orders all requests for the line, keeps the
directory and decides every grant. Caching agents (0 to 15) hold lines
Modified, Exclusive, Shared or Invalid. I/O agents (16 and 17) never hold a
line. The fabric gives no ordering between messages, on one channel or
across channels, so everything below holds whatever order messages arrive in.

This document is the specification the RTL, the reference model and the
tests are written from. Messages are named as in the message set. ``wf_pkg``
prefixes each with its channel (REQ_READ_SHARED, SNP_INV, RSP_COMP_ACK,
DAT_FWD_DATA) and calls ERR_RESP RSP_ERR.

Agents
------

A caching agent holds each line in one of four states.

===== ======================================================================
State Meaning
===== ======================================================================
M     Only copy, dirty. The agent may read and write it.
E     Only copy, clean. The agent may read it and may write it, which makes it M
      without telling the home.
S     One of possibly several clean copies. Read only.
I     No copy.
===== ======================================================================

An agent has at most one request outstanding per line, and an outstanding
Victim counts. A request stays outstanding until its final response
arrives (COMP_DATA or FWD_DATA with all acknowledgements, UPG_ACK with all
acknowledgements, UPG_FAIL, VIC_ACK, COMP). Note that the agent's next
request for the line can reach the home before the CompAck of the previous
one, so a line's chain can hold two entries from one agent.

When an agent evicts a line it sends VICTIM_DIRTY (from M) or
VICTIM_CLEAN (from E or S), moves the line to its victim buffer and drops
it from the cache. The line stays in the victim buffer until VIC_ACK. Snoops
that reach the agent in the meantime are served from the victim buffer
exactly as they would be from the cache, and the buffered copy follows the
same state changes (it becomes clean after FwdShared and is gone after
FwdUnique, Inv or InvWb). Once the agent has sent the buffered line on
WR_DATA it treats the copy as clean, because the home has the data and may
already have granted the line to someone else. Agents never drop a line
without a Victim.

An agent answers every snoop at once, whatever requests it has outstanding.
It never receives a snoop for a line between a grant of that line and its
CompAck, because the home does not start the line's next transaction
before the CompAck arrives.

Snoop handling
~~~~~~~~~~~~~~

"Copy" means the cache line or, while a Victim is outstanding, the victim
buffer. The home only forwards to an owner and only sends Inv to a sharer,
so the combinations missing from the table do not occur.

============ ============== ====================================== ================= ==================
Snoop        Copy           Sent to the requester                  Sent to the home  Copy becomes
============ ============== ====================================== ================= ==================
FWD_SHARED   M              FWD_DATA, state S                      SNP_RESP_DATA     S (clean)
FWD_SHARED   E              FWD_DATA, state S                      SNP_RESP, S       S
FWD_UNIQUE   M              FWD_DATA, state M                      SNP_RESP, I       I
FWD_UNIQUE   E              FWD_DATA, state E                      SNP_RESP, I       I
FWD_ONCE     M or E         FWD_DATA, state I                      SNP_RESP, M or E  unchanged
INV          S              INV_ACK                                none              I
INV_WB       M              none                                   SNP_RESP_DATA     I
INV_WB       E, S or none   none                                   SNP_RESP, I       I
============ ============== ====================================== ================= ==================

FWD_DATA and INV_ACK go straight to the requester named in the snoop. The
forwarded data carries the granted state and an acknowledgement count of
zero, because a line owned in E has no other holder.

Requester
~~~~~~~~~

A requester collects its data response (COMP_DATA or FWD_DATA) or UPG_ACK,
which carries the number of INV_ACKs to expect, and counts INV_ACKs, which
can arrive before it. When it has the response and all acknowledgements it
takes the granted state and sends COMP_ACK to the home. It must not make a
store to the line visible before that point. Every grant of S, E or M and
every UPG_ACK is answered with COMP_ACK. Data in state I (an atomic result
or IoRead data) grants no copy and is not acknowledged, so I/O agents never
send COMP_ACK.

On UPG_FAIL the agent is already in I (its copy was invalidated by the
transaction that beat it) and reissues the request as READ_UNIQUE. On
VIC_ACK it frees the victim buffer.

Home
----

Chains and the commit point
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each request gets a tracker entry and is linked behind the tail of its
line's chain of entries that still wait for an answer, so a line's requests
are served in arrival order. Only the chain head may be in the directory pipeline or
active, so a line has at most one transaction in progress. An I/O write is
the one exception to linking at arrival (see `I/O writes`_).

The head's lookup commits in D3. The directory entry is written there,
once, with the state the transaction leaves behind, and all snoops, pulls
and memory reads of the transaction are issued from that decision. Nothing
later rewrites the entry for that transaction. A transaction completes
when every condition in its row of the decision table has been met. It then
wakes its chain successor. Its entry is released later, once the memory
interface no longer needs the data slot and any memory read it started has
returned or been dropped.

The tracker picks one completing entry per cycle and reports it to the
directory pipeline, and with a request in every cycle the entries that wait
for that pick can pile up. An entry that has met every condition therefore
leaves its line's chain at once, and a request for the line that arrives
after that becomes head without waiting for the pick. The old entry sends
nothing more, and its busy way stays set in the directory pipeline until
its completion is reported, so the new head can only hit on that way or
pick another one. An entry already linked behind it is still woken by the
pick.

Completion rules
~~~~~~~~~~~~~~~~

* Every grant of S, E or M (COMP_DATA or FWD_DATA) and every UPG_ACK ends
  with a COMP_ACK from that requester. A later snoop therefore never
  overtakes a grant.
* Every forward ends with a SNP_RESP or SNP_RESP_DATA from its target to
  the home, and every InvWb with one from each target.
* A FwdShared to a dirty owner completes only when the written-back line
  from SNP_RESP_DATA is held by the memory interface. Held means the
  memory interface has taken the data into its pending-write table, so any
  later read of the line is ordered behind it.
* Data the home writes (pulled Victim data, atomic results, I/O writes,
  dirty data from InvWb) is likewise held by the memory interface before
  the transaction completes.
* A transaction whose answer needs no acknowledgement (UPG_FAIL, VIC_ACK,
  COMP, or COMP_DATA in state I) has sent it before it completes.

Writes to memory
~~~~~~~~~~~~~~~~

A write is held from the cycle the memory interface accepts it. It takes
one of 16 write-queue entries, which keep the tracker entry's data slot, the
byte enables and any pending combine. The entry and the slot are given back
once both W beats have been read from the data buffer, so the tracker entry
can be released long before memory answers. The write's line stays in the
pending-write table until its B, and reads of the line wait for that B.
The table holds 64 data writes, enough for a line every two cycles
at a write latency of about 100 cycles, and beside them the 64 MD metadata
writebacks (128 entries) or the 16 SF eviction placeholders (80 entries).
Its index is the AWID.

The table is compared with every new read, every waiting read that looks
again, and every new write, and these compares are kept apart from the
logic that acts on them. A new read only learns in its
first cycle whether its line is in the table, which is enough to send it to
AR at once when it is not. A read that finds its line there (or meets a
write or placeholder of its line in the same cycle) looks the line up
again through a registered compare, which names the entry it then waits
on. A write is compared in the cycle it is accepted and enters the table
in the next, from the registered result. In that cycle a queued write of
its line is kept from AW, so that it can still be combined, and the new
entry itself waits one cycle more, until the registered compare has named
the issued write of its line, if there is one. An entry that may go to AW
is marked in a register, and one marked entry per cycle is picked into a
register in front of AW. A write that combines into the picked entry sends
it back until its bytes are merged. A B is registered as it arrives, and
the reads waiting on the entry it frees are released one cycle later. At
most one write per line is on AXI, and a read never passes a write of its
line that was held before the read was accepted.

Speculative reads
~~~~~~~~~~~~~~~~~

A read-type request (READ_SHARED, READ_UNIQUE, ATOMIC, IO_READ) that
becomes chain head at allocation sends a speculative read to the memory
interface at once. Its data is used only if the decision needs memory data
and nothing has written the line since the read was issued. Writes inside
the chain cannot, because they complete (data held) before the next head
starts and the memory interface orders reads behind held writes. Writes
outside the chain (SF evictions and MD metadata writebacks) enter the
memory interface's pending-write table as a placeholder the cycle they are
created, which holds every later read of the line until the write's B or
until it is cancelled. In that same cycle the tracker marks the speculative
data of every uncommitted entry for the line unusable. An MD writeback has
zero strobes and changes no data byte, so in MD only the metadata of those
entries is dropped and their speculative data stays usable. A head that was
woken rather than allocated as head, or whose speculative data is unusable,
reads memory from D3. In MD a woken read that misses the directory cache
reads earlier, at its first pass (see `MD variant`_). The speculative read
is dropped when an owner supplies the data, when the decision needs no
memory data, when the lookup parks on an eviction and when holders are
unknown.

Decision table
--------------

R is the requester and X an owner other than R. The directory states are I,
S with a sharer set, E(R) and E(X). "Memory" means the speculative read if
usable and otherwise a read issued from D3. The acknowledgement count is the
number of INV_ACKs the requester must collect.

ReadShared and ReadUnique
~~~~~~~~~~~~~~~~~~~~~~~~~

============= =========== ======================================= ==== ===== ========== =========== =============================================
Request       Directory   Messages                                Acks Grant Next dir   Data        Completes on
============= =========== ======================================= ==== ===== ========== =========== =============================================
READ_SHARED   I           COMP_DATA to R                          0    E     E(R)       memory      CompAck
READ_SHARED   S           COMP_DATA to R                          0    S     S + R      memory      CompAck
READ_SHARED   E(X)        FWD_SHARED to X                         0    S     S{X, R}    owner       CompAck, and SNP_RESP or SNP_RESP_DATA held
READ_UNIQUE   I           COMP_DATA to R                          0    E     E(R)       memory      CompAck
READ_UNIQUE   S           INV to every sharer but R, COMP_DATA    n    E     E(R)       memory      CompAck
READ_UNIQUE   E(X)        FWD_UNIQUE to X                         0    E, M  E(R)       owner       CompAck and SNP_RESP
============= =========== ======================================= ==== ===== ========== =========== =============================================

For READ_SHARED in S, R may already be in the sharer set, and the set is
then unchanged. For READ_UNIQUE in S, n counts the sharers other than R.
A READ_SHARED or READ_UNIQUE from the agent the directory records as owner
(E(R)) is never sent by a conforming agent. The home logs it as a protocol
error and serves it as in I. On FWD_UNIQUE the owner grants M if its copy
was dirty, so the dirty line moves to R without a writeback.

Upgrade
~~~~~~~

=========== ================= ============================== ==== ===== ========= ==== ================
Request     Directory         Messages                       Acks Grant Next dir  Data Completes on
=========== ================= ============================== ==== ===== ========= ==== ================
UPGRADE     S, R a sharer     INV to the other sharers,      n    E     E(R)      none CompAck
                              UPG_ACK to R
UPGRADE     E(R)              UPG_ACK to R                   0    E     E(R)      none CompAck
UPGRADE     I, S without R,   UPG_FAIL to R                  none none  unchanged none UPG_FAIL sent
            E(X)
=========== ================= ============================== ==== ===== ========= ==== ================

The winner's INV_ACKs go to R, not to the home, so the transaction waits
only for R's CompAck. R sends it once it holds UPG_ACK and all n INV_ACKs,
and the line's next transaction starts after that, so no later snoop can
reach R before its grant.

An Upgrade fails when R has lost its copy to an earlier transaction. That
transaction's Inv or InvWb has already been answered by R, because the
earlier transaction completed before the Upgrade became head. R reissues
the request as READ_UNIQUE, which joins the tail of the chain.

An Upgrade from the recorded owner (E(R)) is never sent by a conforming
agent. The home logs it as a protocol error and answers UPG_ACK with no
InvAcks, and the directory stays E(R). Failing it would leave the
directory naming R as owner while R drops to I, and the next request in
the chain would send R a forward that no one can serve with data.

Victim
~~~~~~

============== ================ =============================== ========= ============ ======================
Request        Directory        Messages                        Next dir  Data         Completes on
============== ================ =============================== ========= ============ ======================
VICTIM_DIRTY   E(R)             DATA_PULL to R, then VIC_ACK    I         pulled       data held, VIC_ACK sent
VICTIM_CLEAN   E(R)             VIC_ACK                         I         none         VIC_ACK sent
VICTIM_*       S, R a sharer    VIC_ACK                         S - R     none         VIC_ACK sent
VICTIM_*       I, S without R,  VIC_ACK (stale Victim)          unchanged none         VIC_ACK sent
               E(X)
============== ================ =============================== ========= ============ ======================

S - R becomes I when R was the last sharer. A Victim never installs a
line, so it never takes a new way and never parks. DATA_PULL carries the
tracker entry as ``home_txn``, and the pulled line lands in that entry's
data slot and goes to memory as one AXI write. A Victim is stale when a
forward or invalidation has already taken the line from R's victim buffer,
and then carries nothing the home needs. VICTIM_DIRTY from a sharer is one
case of this: R served a FwdShared from its victim buffer, the line was
written back with that forward's SNP_RESP_DATA, and the buffered copy has
been clean since. VIC_ACK for a dirty Victim is sent only once the pulled
line is held by the memory interface.

Atomics
~~~~~~~

An atomic (ADD, SWAP, CAS, SMIN, SMAX, UMIN, UMAX) operates on the 64-bit
word at PA[5:3] and is executed at the home. Only caching agents issue
atomics. The home pulls the operand (WR_DATA beat 0, bits 63:0, with the CAS
compare value in bits 127:64), takes the old line, writes the merged result
to memory and returns the old line in COMP_DATA with state I, the old word
at its position.

=========== ============== ================================ ========= ======================================= ===================================================
Request     Directory      Messages                         Next dir  Old line from                           Completes on
=========== ============== ================================ ========= ======================================= ===================================================
ATOMIC      I              DATA_PULL to R                   I         memory                                  result held, COMP_DATA sent
ATOMIC      S              INV_WB to every sharer,          I         memory                                  every SNP_RESP, result held, COMP_DATA sent
                           DATA_PULL to R
ATOMIC      E(X) or E(R)   INV_WB to the owner,             I         SNP_RESP_DATA, or memory read after     SNP_RESP, result held, COMP_DATA sent
                           DATA_PULL to R                             a clean SNP_RESP
=========== ============== ================================ ========= ======================================= ===================================================

R may itself hold the line, and is then invalidated like any other holder.
For E the speculative read is dropped at D3 because the owner may be dirty.
COMP_DATA is sent only after every InvWb has been answered and the result
is held, so no stale copy survives once the requester has its result.

The old line is kept in the transaction's data buffer slot, and the
operand does not share it. The atomics unit holds up to 16 atomics in an
operand table. A row is taken when the DATA_PULL goes out, so the pull of a
17th atomic waits until a row frees. The WR_DATA beats are written into the
slot with no byte enabled, and the operand and compare value of beat 0 go
into the row. Once the pulled data, every InvWb answer and any memory read
are in, the unit reads the word's beat from the slot, computes the new word
and writes it back with its 8 byte enables, and the memory write carries
the whole line. The old word stays in the row and takes the new word's
place when the egress reads that beat for COMP_DATA. The row is freed when
the transaction completes. The unit starts one operation per cycle, so
atomics to different lines overlap.

For example, agent 2 sends ADD with PA[5:0] = 0x28 to a line that agent 1
holds in M. Word 5 is in beat 1, bits 127:64. Agent 1's SNP_RESP_DATA fills
the slot, agent 2's operand goes into a row, and the unit writes old + x
into bits 127:64 of beat 1. Memory gets the dirty line with that word
replaced, and agent 2 gets COMP_DATA whose beat 1 carries the old word in
bits 127:64.

If the word's beat or the operand's beat is poisoned, the result beat is
written poisoned and reaches memory with WUSER set. COMP_DATA carries the
old word with the poison of the beat it was read from.

An atomic is malformed when atomic_op is 7 or PA[2:0] is not zero. It is
logged as ERR_PROTO when its row is taken and otherwise runs like any
atomic (InvWb, pull, line I), but it leaves the word unchanged and is
answered with RSP_ERR instead of COMP_DATA once its memory write is held.

I/O requests
~~~~~~~~~~~~

=================== ============== ============================= ========= ================================ ==================================================
Request             Directory      Messages                      Next dir  Data                             Completes on
=================== ============== ============================= ========= ================================ ==================================================
IO_READ             I or S         COMP_DATA (state I) to R      unchanged memory                           COMP_DATA sent
IO_READ             E(X)           FWD_ONCE to X                 unchanged owner                            SNP_RESP
IO_WRITE            I              DATA_PULL to R                I         pulled                           data held in sequence order, COMP sent
IO_WRITE            S              INV_WB to every sharer,       I         pulled                           every SNP_RESP, data held in order, COMP sent
                                   DATA_PULL to R
IO_WRITE            E(X)           INV_WB to X, DATA_PULL to R   I         pulled, dirty line discarded     SNP_RESP, data held in order, COMP sent
IO_WRITE_PARTIAL    I or S         as IO_WRITE                   I         pulled bytes over memory         as IO_WRITE
IO_WRITE_PARTIAL    E(X)           INV_WB to X, DATA_PULL to R   I         pulled bytes over the dirty      SNP_RESP, data held in order, COMP sent
                                                                           line, or over memory if clean
=================== ============== ============================= ========= ================================ ==================================================

An I/O write sends its DATA_PULL only after every InvWb is answered, so
pulled bytes always land on a dirty line already in the data buffer, and a
full write simply replaces it. The home keeps the byte enables of a partial
write's pulled beats. Memory is written with them as WSTRB, unless a holder
returned the line dirty, and then the merged line is written whole.

Caching agents send the VICTIM and COH opcodes (reads, Upgrade, atomics)
and I/O agents the IO opcodes. Any other request, and a request to the
wrong slice, is answered with ERR_RESP and logged.

Evictions (SF)
--------------

The snoop filter is inclusive, so a line can only be cached while it has a
way. A miss in a set whose 12 ways are valid takes a way from another line
V of the set and evicts V from every cache that holds it. The victim is the
pseudo-LRU choice among the ways that are not busy, where a way is busy
while a transaction that committed in it has not completed. A line is
therefore never back-invalidated in the middle of its own transaction. The
miss writes its own entry into the victim way at its D3 and goes on like
any other miss, without waiting for the eviction.

Before committing, D2 reserves the eviction. It needs a free slot in the
eviction engine (16 slots) and one of the tracker entries the tracker holds
ready for evictions, after counting what the lookup ahead takes in D3 in
the same cycle. If either is missing the lookup parks, and it is woken as
soon as both are available again. The tracker entry takes no part in line
chains. It only lends the eviction its data buffer slot and its number as
the home transaction id.

1. In the cycle the eviction is created, V enters the memory interface's
   pending-write table as a placeholder and the tracker marks the
   speculative data of every entry for V unusable.
2. The eviction sends INV_WB to every holder in the old entry, with the
   eviction's tracker entry as ``home_txn``.
3. Each holder answers the home with SNP_RESP, or SNP_RESP_DATA if dirty.
   The snoop engine records which holders still owe an answer, so a
   duplicate never stands in for a missing one.
4. Dirty data lands in the eviction's data buffer slot and is written back
   through the memory interface, where it replaces the placeholder.
   Without dirty data the placeholder is cancelled.
5. The eviction completes when every holder has answered and any dirty data
   is held by the memory interface. Lookups parked on V then replay.
6. The tracker entry is freed once the memory interface no longer needs the
   data buffer slot. The tracker frees eviction entries beside the one
   request entry it releases per cycle, because a slice that accepts a
   request in every cycle releases one in every cycle too, and evictions
   sharing that turn would fill the pool.

A lookup for V that arrives while the eviction is in flight parks and
drops its speculative read. When it replays, V misses and the request is
served as in I, with memory read from D3. A read of V issued meanwhile waits
behind the placeholder, so it returns the written-back line.

An eviction stays in the pipeline's eviction compare until the cycle its
completion is reported to the pipeline, and that report wakes the set's
parked lookups, so a lookup that matched the eviction cannot miss its
wake-up.

Sets and banks
--------------

An SF line's set index is PA[20:10] XORed with PA[31:21], the low bits of its
tag. The eight directory banks are picked by the index's low three bits, and
these also take the XOR of the index's upper three-bit groups (bits 5:3, 8:6
and 10:9). A bank that D0 reads in every cycle has no cycle left for its
writes, so a stream that stays in one bank runs at half rate. Without the
second fold an 8 KB stride would stay in one bank for 256 lines. With it, a
stream at any power-of-two stride visits all eight banks in eight lines. The
second fold is its own inverse, so an entry's line is rebuilt from its tag and
set by applying it again before the tag fold. MD builds its 9-bit index the
same way, from PA[18:10] XORed with PA[27:19], and folds bits 5:3 and 8:6 into
the bank bits.

Directory pipeline rules
------------------------

The decision at D2 is only right if it sees every earlier update to the
set, because D3 writes the whole row. These rules make sure of that. The
pipeline model checks them cycle by cycle.

* D1 takes the newest queued copy of its set from the write queue,
  including the row D3 queues in that same cycle, and uses the RAM data only
  when there is none. D2 then merges the row of the lookup just ahead, which
  is in D3. A queued row drains only in a cycle in which D0 does not read
  its bank, so the one lookup that can have read the bank before a drain is
  the one in D1 during the drain, and that row is still queued when D1 takes
  its copy. The plan kept drained rows visible to D2 for two cycles instead.
  The pipeline model checks both ways, and with drained rows one cycle is
  enough.
* D1 takes the busy mask and the eviction compare from the tracker and the
  eviction table, and adds the transaction and eviction in D3 in that same
  cycle. D2 adds the ones in D3 in its own cycle. Together they cover every
  transaction and eviction that passed D3 before the lookup's D2.
* A transaction completion or eviction completion in the lookup's set that
  happens between the lookup's D1 and the cycle it parks is recorded with
  the lookup. Such a lookup parks already woken and replays at once.
* A parked lookup keeps its place in age order while it replays, and a new
  miss in a set that has parked lookups parks behind them. The one
  exception is a replay whose park table row fails its parity check: it
  leaves the table and the tracker issues it again as a new head (interface
  specification, Errors and poison).
* D0 takes the tracker's chain heads (woken and new) first. The replay of
  the oldest woken parked lookup of a set waits in the replay register and
  takes D0 in the first cycle in which no head is offered. A replay that has
  waited ``DIR_REPLAY_WAIT`` cycles (128, the tracker size) takes the next
  D0 cycle ahead of any head, so parked lookups cannot starve under a
  steady stream of requests. The waiting replay still counts as parked in
  D1, so a head of its set that needs a way parks behind it, while hits go
  ahead. D0 stalls only when the write queue is full.
* With replays placed first, every parked miss took a D0 cycle from the
  arriving stream and pushed all later lookups back. In the clean eviction
  stream with a hit between every two misses (``target_evict_rate_mixed``,
  ``make targets``), only 37 of its 60 hits were looked up as early as on
  an idle slice, and the worst was looked up 72 cycles after its REQ. With
  heads first, 41 of the 60 misses park, all 60 hits are looked up 6 cycles
  after their REQ as on an idle slice, and RSP stays 100% busy. The price
  is paid by streams in which almost every miss parks. With Modified
  holders (``target_evict_rate_dirty``) 120 of 120 misses park, and DAT is
  96.1% busy against the 95% target, where it was 100.0% with replays
  first.
* Only a lookup that needs a new way waits behind the parked lookups of its
  set. A hit, and any lookup that installs nothing (a Victim, a losing
  Upgrade), is decided at once beside them, because no parked lookup can be
  of its line: a line's lookups come only from its chain head, one at a
  time. A lookup of a line being evicted parks on the eviction, whatever it
  needs. So misses parked for a way, and evictions in flight, never hold up
  the hits of their set.

MD variant
----------

MD keeps each line's directory state in a 24-bit metadata word beside the
data in memory and caches 4,096 entries on chip, 512 sets by 8 ways. The
decision table is the same as in SF. Only the source of the directory
state and its writeback differ. A cache entry holds the tag, the state and
vector, and a dirty bit that is set when the state may differ from memory.

Where the state comes from
~~~~~~~~~~~~~~~~~~~~~~~~~~

D2 takes the line's previous state from the first of these that holds it:

1. the directory cache (a hit, decided in one pass as in SF);
2. the writeback queue, while the line's entry waits for its B there;
3. the metadata of the head's own memory read.

A lookup that finds none of them yet has no state to decide with. A
read-type head whose own line read is still in flight then installs
provisionally (see `Provisional install`_), and any other such lookup
waits. A waiting lookup emits no D3 result, writes nothing and keeps its
read. When that read's metadata is in, the lookup re-enters D0 ahead of
new heads and of any parked replay short of its wait bound, decides with the metadata and installs its
entry at that pass's D3. Waiting is not a park: the lookup holds no place
in the park table, and a streaming miss costs exactly one AXI read per
line. The tracker sees a single commit, because the first pass never
reaches it.

For example, an UPGRADE from agent 4 to line A, which memory holds as
S{2, 3, 4}, misses in the cache and waits, and the pipeline sends a
metadata-only read. About 100 cycles later the word returns S{2, 3, 4}.
The replay decides INV to 2 and 3 and UPG_ACK with two acks, and installs
A as E(4) dirty.

A read-type head with no read in flight when its first pass waits has the
tracker issue its line read, at that pass's D3. That covers a head woken
from its chain and a head whose speculative read was cancelled, or was
dropped and has already ended. The read counts as the head's speculative read: its
metadata decides the replay, and its data is used, or dropped, at the
commit under the rules for speculative data. It is issued after the head
became head, so every write of the chain is held by the memory interface
before it, and a writeback of the line created later makes its metadata
stale but leaves its data usable, as for any speculative read in MD. A
woken read therefore costs one read, as a new head does. Any other head
without a read (an Upgrade, a Victim or an I/O write) gets a metadata-only
read from the pipeline when its first pass waits, and so does a read-type
head whose own read brings no usable metadata (a read dropped while still
in flight at the first pass, or one whose metadata a writeback made
stale), once that read has ended.
Such a head still uses the data of a read that was not dropped.

Metadata counts only for the use of the tracker entry that read it. It is
dropped when the entry commits, and when a writeback of the same line is
created before a waiting lookup has claimed it, since it may be older than
that writeback. A word of the line that memory returned in the cycle the
writeback was created counts as older and is dropped as well. A writeback
leaves the metadata of every other line alone, so a head whose read
returned before its first pass keeps its word however many writebacks of
other lines are created meanwhile. A read that is already past its write
lookup when a metadata write of its line enters the pending-write table
(the cycle after the memory interface accepts it) returns its metadata
marked stale, and a waiting lookup whose reads all end without usable
metadata reads on its own.

The metadata of each tracker entry and the request of each waiting lookup
are kept in two register files of 128 rows, one row per tracker entry. A
lookup's metadata row is read in D0 and used in D1, and a word that
arrives for the same entry in that D0 cycle is forwarded beside the
register file. A waiting lookup's request is written at its D3 and read
when its replay is picked, and the register file's output is the replay
register itself. A metadata-only read takes its line from the same read
port, so it is started only while no replay is picked or held, and one
such read is prepared at a time.

A metadata-only read counts as outstanding for its entry from the cycle it
is started, not from the cycle it is requested. A head may still commit
in between, for example when the tracker took its ask, a writeback of the
line then made the head give up that claim and request its own read, and
the claimed read brought the metadata first while D0 was stalled and
replays held the read port. The request is withdrawn at the commit, so the
entry is free for its next use.

Provisional install
~~~~~~~~~~~~~~~~~~~

Most reads of a fresh line find I in memory. Instead of passing D0 a
second time when the metadata arrives, such a read installs at its first
pass the entry it would leave behind if memory held the line in I, and the
metadata then only has to confirm it. A stream of fresh-line reads costs
one directory pass per line, so reads and Victims together fit the one
lookup per cycle that D0 takes.

A first pass installs provisionally when all of these hold at its D2:

* the request is READ_SHARED, READ_UNIQUE or IO_READ;
* it misses the directory cache and the writeback queue, and its tracker
  entry has no metadata yet;
* its holders are known, which means the set is not degraded, the line is
  not in the holders-unknown table and the table has not overflowed;
* the memory interface has accepted the entry's speculative line read and
  that read has not returned;
* the entry has no provisional install already;
* a READ_SHARED or READ_UNIQUE can take a way without parking (a free way,
  or a way that no transaction holds busy, with no older lookup of the set
  parked).

Any other lookup without state waits as described above. A head woken
from its chain has no read in flight at its first pass, so it waits for
the read that the tracker issues then. A lookup that finds all 8 ways of
its set busy waits without installing, and its replay parks if the ways
are still busy by then.

The provisional pass decides as if the previous state were I. A
READ_SHARED or READ_UNIQUE from R is granted E from memory with no
acknowledgements and installs E(R), dirty. It takes its way as any miss
does: a dirty victim entry goes to the writeback queue, a clean one is
dropped, the pseudo-LRU tree is touched, and the way is busy from this D3
until the transaction's completion is reported. An IO_READ is answered
COMP_DATA in I and installs nothing. The D3 result goes to the tracker,
the snoop engine and the memory interface as usual, but marked
provisional. It sends no snoop. The tracker holds the entry's COMP_DATA,
and with it the completion, until the decision is confirmed or replaced,
because the data and its metadata come back in the same R beats and the
data must not leave before the metadata is checked.

The entry's metadata confirms the provisional decision when all of these
hold:

* it was returned by the entry's line read, not by a metadata-only read;
* it is usable, which means RRESP was OKAY and the memory interface did
  not mark it stale;
* it decodes with no error, not even a corrected one;
* it says I with an empty vector;
* no writeback of the line was created in the cycle memory returned the
  word or later.

A writeback created earlier, while the read was in flight, either made
the word stale or held the read until the write's B, in which case the
word already reflects it.

The word may arrive at any time after the lookup entered D0, also while
the first pass is still in D1 to D3. The confirmation is the
transaction's commit point. The pipeline reports it with the tracker
entry, at most one per cycle, no earlier than three cycles after the word
reaches the pipeline and two cycles after the provisional D3. The tracker
then releases the held data. The confirmation writes nothing and takes no
D0 cycle, because the entry is already right.

Any other outcome replays. That covers metadata of S or E, an
uncorrectable or corrected word, an RRESP error, a stale word, a writeback
of the line created meanwhile, an injected error in one of the entry's
rows in the metadata table, and a read that ended without usable
metadata, after which the pipeline sends a metadata-only read as for any
waiting head. The replay enters D0 like a waiting lookup's replay, and at
D2 it treats its own provisional way as a miss. The previous state comes
from the writeback queue or the metadata, never from the provisional
entry, and a degraded set, bad metadata or the holders-unknown table lead
to the broadcast flow as for any miss. The decision is written into the
provisional way, which stays busy, so the replay evicts nothing. Its
result is not provisional, so it is the commit point, and the tracker
replaces everything the provisional result set. The replay's result
carries hit clear, like any decision taken from memory's state. A lookup
that the tracker issues again, because its waiting-request row failed its
check, also treats the provisional way as a miss, and never installs
provisionally again.

Nothing else sees the provisional entry. Its way is busy, so no other
lookup evicts it, and the only lookup of its line is the chain head's
own, because the line's later requests wait in the chain behind a
transaction that has not completed.

A provisional D3 counts as DIR_MISS and its replay is not counted again,
so each transaction counts once. Like any row written at D3, the row
written by a provisional pass takes an armed directory-row injection.

For example, agent 4 sends READ_UNIQUE for line A, which no cache holds
and memory holds as I.

1. The request allocates as head and its speculative read goes to AXI.
2. The first pass misses in the cache and the writeback queue, and finds
   the read in flight. At D3 it installs A as E(4) dirty into way 2 of its
   set, whose clean entry is dropped, and sends a provisional result
   (COMP_DATA E, ack 0, from memory).
3. About 100 cycles later the read returns the line with I on RUSER. The
   data goes into the entry's slot and is held.
4. Three cycles after the word, the confirmation names the tracker entry.
   The transaction has committed, COMP_DATA E leaves, and agent 4 answers
   COMP_ACK. The line took one directory pass.

Had memory held A as S{2, 3}, the replay would have decided INV to 2 and 3
and COMP_DATA with two acks, written E(4) dirty into way 2 again, and used
the data already in the slot.

A stale state in the cache must never be read back as the line's state.
Agent 1 holds A in M, and memory's metadata says E(1) because A's entry
was written back when its way was taken. Agent 2 sends READ_SHARED for A.

1. The first pass misses and installs E(2) provisionally.
2. The metadata arrives as E(1), so the lookup replays.
3. The replay hits E(2), but that way is its own provisional entry, so
   it takes E(1) from the metadata. It sends FWD_SHARED to agent
   1, drops its speculative read, and writes S{1, 2} into the way.
4. Agent 1 sends FWD_DATA (S) to agent 2 and SNP_RESP_DATA to the home,
   and the transaction completes as in SF.

Installing and writing back
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A miss installs into a free way, else into the pseudo-LRU way among those
no transaction holds busy. It parks when all 8 ways are busy, or behind
older parked lookups of the set, as in SF. Installing or evicting never
sends a snoop. A clean victim is dropped, because memory already holds its
state. A dirty victim moves to the writeback queue and is written to memory
at once as a metadata-only single beat with WSTRB zero. The queue entry,
and the write's place in the memory interface's pending-write table, stay
until the write's B. Later reads of the line wait behind that write in the
memory interface, and the metadata of the line's uncommitted entries is
dropped in the same cycle. Their speculative data is kept, because the
write changes no data byte.

The write goes out on AW without waiting for reads of its line that the
memory interface took before it, whether they are already on AXI or still
queued for AR. AXI orders neither channel against the other, so such a read
may return the metadata from before or after the write, and nothing uses
that metadata. The metadata of the line's uncommitted entries has just been
dropped, and the memory interface marks the metadata of every read of the
line that is past its write lookup stale (a read still held behind an older
write of the line looks the line up again and then waits for this write
too). The read's data is the same before and after the write, so it is used
under the rules for speculative data, and an RRESP error on it poisons the
data as on any read. A transaction's own writeback is created at its
commit, so it may meet that transaction's speculative read, which the
transaction then uses, and any read the transaction issues later waits for
the write's B.

A lookup that takes its state from the writeback queue reinstalls the line
dirty, and that queue entry then supplies state to no later lookup, so a
line has at most one live entry. A transaction that leaves its line in I
(a Victim from the owner, for example) frees the line's way, or installs
nothing on a miss, and puts I in the writeback queue unless the previous
state was already I or the transaction writes the line itself. If the line
is evicted again before the first write went out on AW, the new write takes
the older one's place.

A dirty Victim from the owner, an atomic and an I/O write all leave the line
in I and write it to memory, and that data write carries I on AWUSER. They
put nothing in the writeback queue. A metadata-only write of their own would
go out on AW as soon as it was created, long before the pulled data, and the
data write would then wait about 100 cycles for its B while holding a
write-queue entry, so a stream of dirty Victims would be capped at about 16
lines per 100 cycles. Until the data write is taken, memory still holds the
line's older state, and no lookup can read it: the line's later requests
wait in its chain until this transaction completes, which is after the
memory interface holds the write, and their reads then wait for its B.
Because this write is then memory's only record that the line is in I, it
is sent again if it gets an error response (see `Uncorrectable errors`_).

Every data write carries the line's directory state on AWUSER, as set at
the D3 of the transaction that writes it. When a data write and a metadata
writeback of one line meet in the queue before AW, the later one's
metadata is kept.

The writeback queue holds 64 entries, and the memory interface reserves 64
pending-write entries for it, because at the data-channel target every miss
can evict a dirty entry, one line every two cycles, and each writeback
waits about 100 cycles for its B. With 8 entries only 8 writebacks would
fit in that time, capping the data channel near 16% busy. D1 compares
every lookup against all 64 entries. D0 takes a lookup only while at least
4 entries are free, one for each lookup that may be in D0 to D3.

Holders unknown
~~~~~~~~~~~~~~~

A miss treats its line's holders as unknown (see `Uncorrectable errors`_)
when its state-supplying read had an RRESP error or uncorrectable metadata,
when its line is in the holders-unknown table, or while the table's
overflow flag is set. A single-bit metadata error is corrected and logged
as a corrected error.

I/O writes
----------

Each I/O agent numbers its writes to each slice in io_seq, counting from
zero after reset and wrapping at 256. The count is kept per agent and per
slice, so the home sees a gapless sequence from each I/O agent. An I/O
agent has at most 8 writes outstanding to a slice, and each slice reserves
8 tracker entries for each I/O agent, so the oldest outstanding write can
always be accepted.

An I/O write gets its tracker entry as soon as it arrives but is linked
into its line's chain only after the same agent's preceding write (by
io_seq) has been linked. A write that arrives early waits, unlinked, and is
linked in a later cycle ahead of new requests. Once it heads its chain, a
linked write enters the directory pipeline only after its predecessor has
committed. It then proceeds like any chain head up to handing its data to
the memory interface, which it does only after its predecessor has sent
COMP. Its own COMP follows once its data is held, so an agent's writes
commit, reach memory and send COMP in io_seq order, one at a time.

Linking in sequence order is what keeps two I/O agents from deadlocking.
Agents 16 and 17 each write lines A and B, 16 in the order A then B and 17
in the order B then A, and the writes arrive as 16.2 (B), 17.2 (A), 16.1
(A), 17.1 (B). Linked in arrival order, B's chain would be 16.2 then 17.1
and A's 17.2 then 16.1. Then 16.2 waits for 16.1, which waits behind 17.2,
which waits for 17.1, which waits behind 16.2. With the rule, 16.2 and 17.2
wait unlinked. 16.1 links as head of A and 16.2 then links as head of B.
17.1 links behind 16.2 and 17.2 behind 16.1, and the four writes complete
as 16.1, 16.2, 17.1, 17.2.

Committing in sequence order does the same for the ways of a set. A write
that hits commits in its way and holds it busy until it completes, which
is after its predecessor. Suppose lines L1 to L12 fill an SF set and a
READ_SHARED of L0, another line of the set, waits behind an atomic, with
the next writes of agents 16 and 17 to L0 linked behind the read. If the
agents' following writes to L1 to L12 could commit, they would hold all 12
ways, the read would find no way when the atomic completes, and nothing
would move again. With the rule they stay out of the pipeline until the
writes to L0 have committed, which is after the read has taken its way.

Every wait now points at an entry linked earlier or at a committed
transaction. A request waits on the earlier entries of its chain, a write
waits for its predecessor to link and to commit, and a lookup waits for
ways and eviction resources that committed transactions hold. A committed
transaction waits only for agents' messages, memory and, for an I/O write,
the COMP of its committed predecessor. None of these can form a cycle.
Note that only one write per agent is in the directory pipeline at a time,
so in MD a write that misses the directory cache holds up the agent's next
lookup for its metadata read.

The home keeps eight places per agent, indexed by the low three bits of
io_seq, with counts of the next write to link, to commit and to complete.
A write's place is freed, and the next write's turn to hand over its data
begins, in the cycle its COMP goes to the egress. The agent may send a
write that reuses the place as soon as that COMP reaches it, so the place
must be free by then. A write whose io_seq is eight or more ahead of the
agent's oldest write whose COMP has not been sent, or whose place is
taken, breaks the limit of eight. It is logged as ERR_PROTO and served
without order: it links and looks up at once and completes on its own.
The agent's counts do not move past it.
A partial one still keeps its byte enables, because they are held per data
buffer slot rather than per place, so memory is written with them as for
any other partial write.

The byte enables of every pulled beat go into a register file with one
row per data buffer slot, and a partial write's row is read when its
memory write is offered to the memory interface. The register file answers
a cycle later, so a partial write over memory reaches the memory interface
one cycle after it is offered. Full writes, partial writes whose line a
holder returned dirty and all other writes are written whole and pass at
once. Each beat's half of a row has a parity bit, and a partial write whose
enables fail the check is written with both beats poisoned.

The home orders only one agent's writes to one slice. An agent that needs a
write to one slice to follow a write to another waits for the first COMP
before issuing the second. The home does not order I/O reads against I/O
writes, because it cannot tell whether a read was sent before or after a
write that has not arrived. An agent that needs a read to see its own
write waits for that write's COMP.

Errors
------

Protocol errors
~~~~~~~~~~~~~~~

The home logs and drops, without changing any transaction:

* a COMP_ACK for an entry that is not waiting for one, or not from the
  entry's requester;
* a SNP_RESP or SNP_RESP_DATA from an agent the entry does not wait for,
  including a second response from the same agent;
* WR_DATA for an entry that has not pulled from that agent.

A duplicate cannot stand in for a missing response, because the snoop
engine records which targets still owe one. It also records which beats of
SNP_RESP_DATA have arrived, and the ingress asks it before writing a beat
into the data buffer, so a repeated beat is dropped there and the beat
already held is kept. A repeat that arrives while the first beat still
waits in the ingress for a free bank is checked after that beat is
written.

Uncorrectable errors
~~~~~~~~~~~~~~~~~~~~

A single-bit error in a directory row is corrected and the row is written
back corrected at D3. A double-bit error in an SF row invalidates the
failing entry and marks the set degraded until reset. The lookup that found
it, unless its own line hit a good way, and every later miss in a degraded
set treat their line's holders as unknown, because the lost entry may have
been theirs. In MD the same applies to a line whose metadata read returns an
error (RRESP) or uncorrectable metadata, and to the holders-unknown table
below.

A transaction whose holders are unknown drops its speculative read, sends
INV_WB to all 16 caching agents and grants nothing until all 16 have
answered. Dirty data from a response becomes the line's data and is
written back, and otherwise memory is read after the last response. The
transaction then proceeds as in directory state I (a read is granted E, an
Upgrade fails, a Victim is stale) and installs the state it leaves behind.
A way that still holds the line is rewritten with that state, so a failed
Upgrade or a Victim frees it. UPG_FAIL and VIC_ACK also wait for all 16
answers and for any dirty data to be held. A dirty Victim is not pulled in
this case, because R answers the InvWb from its victim buffer with the
dirty line, which is written back like any other dirty answer.

In MD, a write that is memory's only record of its line's state is sent
once more after an error response. That covers a metadata-only writeback,
a data write that carries a writeback, and the data write of a transaction
that leaves its line in I (a dirty Victim from the owner, an atomic, an I/O
write). A data write's data has left its slot by then, so the second send
is a metadata-only write of the same word. Reads and later writes of the
line stay held until the retry's B. If the retry fails too, the line enters
a holders-unknown table of 8 entries outside the writeback queue, compared
by every lookup in D1. If the table is full, a sticky overflow flag is set
instead, and from then until reset every directory-cache miss treats its
holders as unknown. Both events are logged. Any other MD data write is not
sent again, because the directory cache still holds the line's entry dirty
and writes it back when the entry is evicted.

Memory may still name the holders that an MD broadcast has just
invalidated, whatever made them unknown. So a broadcast that leaves its
line in I without a data write sends a metadata-only write of I through the
writeback queue at its D3, even when it takes no way (an IO_READ, a stale
Victim, a losing Upgrade) and its metadata read I. Later lookups take I
from the writeback queue, and reads of the line wait for the write's B as
for any other pending write. A degraded set writes no I, because all its
misses broadcast until reset.

A line leaves the holders-unknown table at the D3 of a commit that leaves
the line's state where later lookups find it, which is the directory cache,
the writeback queue (the write of I above, issued in that cycle) or the
transaction's own data write. A broadcast in a degraded set removes it too.
Any other commit leaves the entry in place. Such a commit can be a lookup
that took its state from a writeback just before that write failed for the
second time, and that commits after the line has entered the table. If a
write of I fails twice, its line enters the table again.

For example, agent 1 holds A in M, and A's entry has been written back as
E(1). Agent 1's VICTIM_DIRTY misses in the directory cache, the home pulls
the data and writes A with I on AWUSER. Memory answers SLVERR and keeps
E(1). The home sends a one-beat write of I for A, and agent 2's READ_SHARED
of A, which arrives meanwhile, waits for that write's B, reads I and is
granted E from memory. Had the write not been sent again, agent 2 would
have found E(1) and been forwarded to agent 1, which no longer holds A.
Had the retry failed too, A would be in the table with E(1) still in
memory. An IO_READ of A would then broadcast, read memory after the 16
answers and send a write of I for A as it commits, so agent 2's READ_SHARED
would wait for that write's B and find I.

Worked examples
---------------

Victim crossing a forward
~~~~~~~~~~~~~~~~~~~~~~~~~

Agent 1 holds A in M and evicts it. VICTIM_DIRTY is in flight and A sits in
1's victim buffer. Agent 2's READ_SHARED for A reached the home first and
is chain head, with the Victim linked behind it.

1. The head sees E(1), sends FWD_SHARED to 1 and commits S{1, 2}.
2. Agent 1 serves it from the victim buffer: FWD_DATA (S) to 2,
   SNP_RESP_DATA to the home. The buffered copy becomes clean.
3. Agent 2 sends COMP_ACK. The head completes when it has the CompAck and
   the written-back line is held, in whichever order the two arrive.
4. The Victim becomes head, finds 1 in the sharer set, commits S{2} and
   sends VIC_ACK without a pull. Agent 1 frees its victim buffer.

Had the request been READ_UNIQUE, agent 1 would have sent FWD_DATA (M) and
SNP_RESP (I), the directory would be E(2), and the Victim would be stale.
Had the Victim arrived first, it would have pulled the data and left I, and
agent 2 would have been granted E with memory read from D3.

Upgrade losing to an invalidate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Agents 1 and 2 share A and both send UPGRADE. Agent 2's is head.

1. The head sees S{1, 2}, sends INV to 1 and UPG_ACK (1 ack) to 2, and
   commits E(2).
2. Agent 1 answers INV_ACK to 2 and drops to I with its Upgrade outstanding.
3. Agent 2 has UPG_ACK and the ack, takes E and sends COMP_ACK.
4. Agent 1's Upgrade becomes head, finds E(2) and gets UPG_FAIL.
5. Agent 1 reissues READ_UNIQUE, which finds E(2) and is served by
   FWD_UNIQUE. Agent 2 passes the line in M if it wrote it.

Back-invalidation meeting a request for the victim line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Line V is held M by agent 1 and its set is full. A miss for line B takes
V's way at D3.

1. The eviction for V is created. The placeholder holds reads of V and
   speculative data of V's entries is marked unusable. INV_WB goes to 1.
2. Agent 3 sends READ_SHARED for V. Its speculative read is held behind the
   placeholder. The lookup matches the eviction, parks and drops the read.
3. Agent 1 answers SNP_RESP_DATA. The line is written back and the
   eviction completes.
4. The lookup replays and misses, and agent 3 is granted E with data read
   from D3, which the placeholder has made wait for the writeback.

If agent 1 had sent a Victim for V before the InvWb arrived, it answers
the InvWb from its victim buffer and the Victim, parked the same way,
replays as a stale Victim.

Atomic to a line modified elsewhere
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Agent 1 holds A in M. Agent 2 sends ATOMIC ADD.

1. The head sees E(1), drops its speculative read, sends INV_WB to 1 and
   DATA_PULL to 2, and commits I.
2. Agent 1 answers SNP_RESP_DATA with the dirty line. Agent 2 sends the
   operand on WR_DATA.
3. With both in, the home adds, writes the result line and, once it is
   held, returns the old line in COMP_DATA (I) and completes. Agent 2
   sends no CompAck for a result in state I.

Had agent 1 held A clean, it would answer SNP_RESP and the home would read
memory after that response.

Uncorrectable directory error in mid-transaction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Agent 1's READ_UNIQUE for A has committed E(1) and waits for CompAck. A
double-bit error then corrupts A's entry in the RAM.

1. Agent 1's transaction is unaffected, because its decision was made at
   D3 and completion needs only the CompAck.
2. A lookup for line B in the same set reads the row, finds the error,
   invalidates A's way, marks the set degraded and, B missing, sends INV_WB
   to all 16 agents before granting anything for B.
3. A later READ_SHARED for A from agent 2 misses in the degraded set and
   does the same. Agent 1, which has written A meanwhile, answers with its
   dirty line. The home writes it back and sends it to agent 2 in
   COMP_DATA, granting E.

.. include:: protocol_models.rst
