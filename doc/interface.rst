Wainfleet-HN interface
======================

Wainfleet-HN is the home for one sixteenth of physical memory. Caching agents and I/O agents
reach it over four credited fabric channels (REQ, SNP, RSP and DAT) and a retry path, memory
sits behind an AXI4 master, and software sees the block through APB registers. This document
describes what is seen at the ports of ``wf_home``, fully enough to build a testbench and a
reference model from it. Internal timing is given only where a target depends on it.

The message structs, opcodes and widths live in ``wf_pkg``. Both variants (SF with an on-chip
snoop filter, MD with the directory in memory) have the same ports. The ``VARIANT`` parameter
selects between them. The sizes that scale with the number of entries come from a configuration
package, and this document gives their full-size values (see `Configuration`_).

Ports
-----

Every port runs on ``clk``. Struct-typed ports are packed, first field in the most significant
bits.

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - The only clock, 400 MHz.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low. It is synchronized inside the block.
   * - ``slice_id``
     - in
     - 4
     - Strap naming the interleave this slice serves. Compared with PA[9:6] of every request.
       Must be stable while the block is out of reset.
   * - ``fab_home_req_valid``
     - in
     - 1
     - One request on REQ in this cycle.
   * - ``fab_home_req``
     - in
     - 77
     - ``req_msg_t``.
   * - ``home_fab_req_crd``
     - out
     - 3
     - REQ credit returns, one bit per request class (bit 0 VICTIM, bit 1 COH, bit 2 IO). A
       high bit returns one credit of that class.
   * - ``fab_home_rsp_valid``
     - in
     - 1
     - One response on RSP in this cycle.
   * - ``fab_home_rsp``
     - in
     - 36
     - ``rsp_msg_t``.
   * - ``home_fab_rsp_crd``
     - out
     - 1
     - Returns one inbound RSP credit.
   * - ``fab_home_dat_valid``
     - in
     - 1
     - One data beat on DAT in this cycle.
   * - ``fab_home_dat``
     - in
     - 324
     - ``dat_msg_t``.
   * - ``home_fab_dat_crd``
     - out
     - 1
     - Returns one inbound DAT credit.
   * - ``home_fab_snp_valid``
     - out
     - 1
     - One snoop on SNP in this cycle.
   * - ``home_fab_snp``
     - out
     - 77
     - ``snp_msg_t``.
   * - ``fab_home_snp_crd``
     - in
     - 1
     - Gives the home one SNP credit.
   * - ``home_fab_rsp_valid``
     - out
     - 1
     - One response on RSP in this cycle.
   * - ``home_fab_rsp``
     - out
     - 36
     - ``rsp_msg_t``.
   * - ``fab_home_rsp_crd``
     - in
     - 1
     - Gives the home one outbound RSP credit.
   * - ``home_fab_dat_valid``
     - out
     - 1
     - One data beat on DAT in this cycle.
   * - ``home_fab_dat``
     - out
     - 324
     - ``dat_msg_t``.
   * - ``fab_home_dat_crd``
     - in
     - 1
     - Gives the home one outbound DAT credit.
   * - ``home_fab_retry_valid``
     - out
     - 1
     - A retry-path message is offered. It stays offered, unchanged, until taken.
   * - ``home_fab_retry``
     - out
     - 16
     - ``retry_msg_t``.
   * - ``fab_home_retry_ready``
     - in
     - 1
     - The fabric takes the retry-path message in a cycle with valid and ready both high.
   * - ``home_axi_ar*``
     - out
     - see AXI
     - Read address channel: ``arvalid``, ``arid`` (7), ``araddr`` (48), ``arlen`` (8),
       ``arsize`` (3), ``arburst`` (2), ``arcache`` (4), ``arprot`` (3).
   * - ``axi_home_arready``
     - in
     - 1
     - Read address ready.
   * - ``axi_home_r*``
     - in
     - see AXI
     - Read data channel: ``rvalid``, ``rid`` (7), ``rdata`` (256), ``rresp`` (2), ``rlast``,
       ``ruser`` (25).
   * - ``home_axi_rready``
     - out
     - 1
     - Read data ready.
   * - ``home_axi_aw*``
     - out
     - see AXI
     - Write address channel: ``awvalid``, ``awid`` (7), ``awaddr`` (48), ``awlen`` (8),
       ``awsize`` (3), ``awburst`` (2), ``awcache`` (4), ``awprot`` (3), ``awuser`` (24).
   * - ``axi_home_awready``
     - in
     - 1
     - Write address ready.
   * - ``home_axi_w*``
     - out
     - see AXI
     - Write data channel: ``wvalid``, ``wdata`` (256), ``wstrb`` (32), ``wlast``, ``wuser`` (1).
   * - ``axi_home_wready``
     - in
     - 1
     - Write data ready.
   * - ``axi_home_bvalid``, ``axi_home_bid``, ``axi_home_bresp``
     - in
     - 1, 7, 2
     - Write response channel.
   * - ``home_axi_bready``
     - out
     - 1
     - Write response ready.
   * - ``apb_home_psel``, ``apb_home_penable``, ``apb_home_pwrite``
     - in
     - 1 each
     - APB select, enable and direction.
   * - ``apb_home_paddr``
     - in
     - 12
     - Byte address in the 4 KB register window.
   * - ``apb_home_pwdata``
     - in
     - 32
     - Write data.
   * - ``home_apb_prdata``
     - out
     - 32
     - Read data, zero outside the access phase of a read.
   * - ``home_apb_pready``
     - out
     - 1
     - High whenever the block is out of reset, except in its first cycle out of reset.
   * - ``home_apb_pslverr``
     - out
     - 1
     - Error for an access outside the register map.
   * - ``home_irq``
     - out
     - 1
     - Level interrupt, high while any error log with its interrupt enable set is valid.

Fabric messages
---------------

Caching agents are 0 to 15, I/O agents 16 and 17, and the home itself is 31 (``HOME_ID``) when it
is the source or target of a message. An agent numbers its own requests with an 8-bit
transaction id, unique among its requests in flight. The home numbers each transaction by its
tracker entry, a 7-bit home transaction id. Line addresses are PA[47:6].

On the four credited channels a message is present for exactly one cycle with its valid bit, and
there is no ready. At most one message per channel and direction is sent per cycle. A sender
needs one credit of the channel (and, on REQ, of the request's class) for every message, and a
DAT message is one 256-bit beat, so a line takes two DAT credits.

REQ (agent to home)
~~~~~~~~~~~~~~~~~~~

.. list-table:: ``req_msg_t``, 77 bits
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Bits
     - Meaning
   * - ``opcode``
     - 4
     - ``req_opcode_e``, see below.
   * - ``src``
     - 5
     - Requesting agent.
   * - ``txn``
     - 8
     - The requester's transaction id.
   * - ``addr``
     - 48
     - Physical address. PA[47:6] names the line, PA[9:6] must equal ``slice_id``, PA[5:3] names
       the 64-bit word of an atomic. The home ignores PA[5:0] for every other opcode.
   * - ``atomic_op``
     - 3
     - ``atomic_op_e`` of an ATOMIC, zero otherwise.
   * - ``io_seq``
     - 8
     - Sequence number of an I/O write, zero otherwise.
   * - ``granted``
     - 1
     - The request spends a credit given by CREDIT_GRANT.

.. list-table:: REQ opcodes
   :header-rows: 1
   :widths: 22 6 10 62

   * - Opcode
     - Code
     - Class
     - Use
   * - ``REQ_READ_SHARED``
     - 0
     - COH
     - Read a line to share it.
   * - ``REQ_READ_UNIQUE``
     - 1
     - COH
     - Read a line to own it.
   * - ``REQ_UPGRADE``
     - 2
     - COH
     - Own a line already held S, without data.
   * - ``REQ_VICTIM_CLEAN``
     - 3
     - VICTIM
     - Give up a line held S or E.
   * - ``REQ_VICTIM_DIRTY``
     - 4
     - VICTIM
     - Give up and write back a line held M.
   * - ``REQ_ATOMIC``
     - 5
     - COH
     - Far atomic on the 64-bit word at PA[5:3].
   * - ``REQ_IO_READ``
     - 6
     - IO
     - Read the current line without caching it.
   * - ``REQ_IO_WRITE``
     - 7
     - IO
     - Write a full line.
   * - ``REQ_IO_WRITE_PARTIAL``
     - 8
     - IO
     - Write the bytes named by the byte enables of the pulled data.

Caching agents (0 to 15) may send the VICTIM and COH opcodes, and I/O agents (16 and 17) the
IO opcodes. The class decides which REQ credits and queue a request uses (``req_class_e``:
VICTIM 0, COH 1, IO 2).

Atomic operations (``atomic_op_e``) work on the signed or unsigned 64-bit word. The operand is
``x`` and the compare value ``c``.

.. list-table::
   :header-rows: 1
   :widths: 16 6 78

   * - Operation
     - Code
     - New word
   * - ``ATM_ADD``
     - 0
     - old + x, modulo 2\ :sup:`64`
   * - ``ATM_SWAP``
     - 1
     - x
   * - ``ATM_CAS``
     - 2
     - x if old equals c, else old
   * - ``ATM_SMIN``, ``ATM_SMAX``
     - 3, 4
     - Signed minimum or maximum of old and x
   * - ``ATM_UMIN``, ``ATM_UMAX``
     - 5, 6
     - Unsigned minimum or maximum of old and x

Every atomic returns the old word.

SNP (home to agent)
~~~~~~~~~~~~~~~~~~~

.. list-table:: ``snp_msg_t``, 77 bits
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Bits
     - Meaning
   * - ``tgt``
     - 5
     - Snooped agent.
   * - ``opcode``
     - 3
     - ``snp_opcode_e``, see below.
   * - ``line_addr``
     - 42
     - Line address.
   * - ``home_txn``
     - 7
     - Home transaction the answers belong to.
   * - ``req_agent``
     - 5
     - Requester that receives forwarded data or InvAcks.
   * - ``req_txn``
     - 8
     - Requester's transaction id.
   * - ``state``
     - 2
     - Grant state the owner passes on with forwarded data (``grant_state_e``: I 0, S 1, E 2,
       M 3).
   * - ``ack_cnt``
     - 5
     - InvAck count the owner passes on with forwarded data.

.. list-table:: SNP opcodes
   :header-rows: 1
   :widths: 18 6 76

   * - Opcode
     - Code
     - The snooped agent must
   * - ``SNP_FWD_SHARED``
     - 0
     - Send FWD_DATA with ``state`` S to the requester and keep S. Answer the home with
       SNP_RESP_DATA (state S) if its line was dirty, else SNP_RESP (state S).
   * - ``SNP_FWD_UNIQUE``
     - 1
     - Send FWD_DATA to the requester, with state M if its line was dirty and E otherwise,
       invalidate, and answer the home with SNP_RESP (state I).
   * - ``SNP_FWD_ONCE``
     - 2
     - Send FWD_DATA with state I to the requester, keep its own state, and answer the home with
       SNP_RESP carrying that state.
   * - ``SNP_INV``
     - 3
     - Invalidate and send INV_ACK to the requester.
   * - ``SNP_INV_WB``
     - 4
     - Invalidate and answer the home with SNP_RESP_DATA (state I) if its line was dirty, else
       SNP_RESP (state I).

INV and INV_WB carry ``state`` I and ``ack_cnt`` 0, and an INV_WB sent for a request names that
request's agent and transaction in ``req_agent`` and ``req_txn``.

An agent answers every snoop, including one for a line it no longer holds (state I, no data).
A forward is only sent to an agent that holds the line or keeps it in its victim buffer, and the
agent serves it from there.

RSP (both ways)
~~~~~~~~~~~~~~~

.. list-table:: ``rsp_msg_t``, 36 bits
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Bits
     - Meaning
   * - ``src``
     - 5
     - Sender.
   * - ``tgt``
     - 5
     - Receiver.
   * - ``opcode``
     - 4
     - ``rsp_opcode_e``, see below.
   * - ``txn``
     - 8
     - Transaction id in the receiver's numbering: the home transaction id (zero-extended)
       toward the home, the requester's own id toward an agent.
   * - ``home_txn``
     - 7
     - Home transaction id. The home fills it on everything it sends, an owner or sharer copies
       it from the snoop, and the home ignores it on what it receives.
   * - ``state``
     - 2
     - SNP_RESP: the holder's state after the snoop. UPG_ACK: E. Otherwise I.
   * - ``ack_cnt``
     - 5
     - UPG_ACK: the number of INV_ACKs the requester must collect. Otherwise zero.

.. list-table:: RSP opcodes
   :header-rows: 1
   :widths: 18 6 12 64

   * - Opcode
     - Code
     - Direction
     - Meaning
   * - ``RSP_COMP_ACK``
     - 0
     - agent to home
     - The requester has its grant (data or UPG_ACK) and every INV_ACK.
   * - ``RSP_SNP_RESP``
     - 1
     - agent to home
     - Answer to a forward or INV_WB without data.
   * - ``RSP_INV_ACK``
     - 2
     - agent to agent
     - Answer to INV, sent to the requester.
   * - ``RSP_UPG_ACK``
     - 3
     - home to agent
     - The Upgrade won. ``ack_cnt`` InvAcks follow from the other sharers.
   * - ``RSP_UPG_FAIL``
     - 4
     - home to agent
     - The Upgrade lost. The agent no longer holds the line and reissues it as ReadUnique.
   * - ``RSP_VIC_ACK``
     - 5
     - home to agent
     - The Victim is done. The agent frees its victim buffer entry.
   * - ``RSP_COMP``
     - 6
     - home to agent
     - The I/O write is done and visible.
   * - ``RSP_DATA_PULL``
     - 7
     - home to agent
     - Send the data of the request named by ``txn`` as WR_DATA, with ``txn`` set to this
       message's ``home_txn``.
   * - ``RSP_ERR``
     - 8
     - home to agent
     - The request was consumed without service (wrong slice, or an opcode its source may not
       send), or an atomic was malformed. ``home_txn`` is zero.

DAT (both ways)
~~~~~~~~~~~~~~~

.. list-table:: ``dat_msg_t``, 324 bits
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Bits
     - Meaning
   * - ``src``, ``tgt``
     - 5, 5
     - Sender and receiver.
   * - ``opcode``
     - 2
     - ``dat_opcode_e``, see below.
   * - ``txn``
     - 8
     - As on RSP.
   * - ``home_txn``
     - 7
     - As on RSP.
   * - ``beat``
     - 1
     - 0 for bytes 0 to 31 of the line, 1 for bytes 32 to 63.
   * - ``state``
     - 2
     - COMP_DATA and FWD_DATA: the granted state. SNP_RESP_DATA: the holder's state after the
       snoop. WR_DATA: I.
   * - ``ack_cnt``
     - 5
     - COMP_DATA and FWD_DATA: the number of INV_ACKs the requester must collect.
   * - ``poison``
     - 1
     - The beat's data is known bad.
   * - ``be``
     - 32
     - Byte enables. Only WR_DATA of IO_WRITE_PARTIAL uses them. Everything else carries all
       ones and the home ignores them.
   * - ``data``
     - 256
     - Byte 0 of the beat in bits 7:0.

.. list-table:: DAT opcodes
   :header-rows: 1
   :widths: 22 6 16 56

   * - Opcode
     - Code
     - Direction
     - Meaning
   * - ``DAT_COMP_DATA``
     - 0
     - home to agent
     - Granted data. State I for IO_READ and atomic results.
   * - ``DAT_FWD_DATA``
     - 1
     - owner to requester
     - Forwarded data, with the state and ack count taken from the snoop.
   * - ``DAT_SNP_RESP_DATA``
     - 2
     - agent to home
     - Dirty line answering FWD_SHARED or INV_WB. It replaces SNP_RESP.
   * - ``DAT_WR_DATA``
     - 3
     - agent to home
     - Data pulled by DATA_PULL: a Victim line, I/O write data, or an atomic's operand
       (beat 0 bits 63:0) and compare value (beat 0 bits 127:64).

Every DAT transfer is two beats, one message each. Beat 1 of an atomic's WR_DATA is ignored.
The two beats of one line may arrive in either order and may interleave with other messages.
The home sends beat 0 before beat 1. An atomic's COMP_DATA carries the old word at its position
in the line (beat PA[5], bits 64 x PA[4:3] upward), and the other words are undefined.

Retry path (home to agent)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``retry_msg_t``, 16 bits
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Bits
     - Meaning
   * - ``opcode``
     - 1
     - ``RTY_RETRY_ACK`` (0) or ``RTY_CREDIT_GRANT`` (1).
   * - ``tgt``
     - 5
     - Agent.
   * - ``txn``
     - 8
     - RETRY_ACK: the retried request's transaction id. CREDIT_GRANT: zero.
   * - ``cls``
     - 2
     - Retry class (see `Retry and credit grants`_): VICTIM 0, COH 1, IO write 2, IO read 3.

Credits
-------

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Credits
     - Number
     - Rule
   * - REQ, per class
     - 8 (``REQ_Q_DEPTH``)
     - Handed to the fabric as pulses on ``home_fab_req_crd[cls]``, at most one per class per
       cycle, only after the directory sweep after reset has finished (STATUS.INIT_DONE), and in
       MD only after software has set CONTROL.MD_ENABLE as well. After that one credit returns
       each time a request leaves its class queue or the queue of granted resends, whether it
       was accepted, retried or refused. When two requests of one class leave in one cycle,
       the second credit follows in a later cycle.
   * - Inbound RSP
     - 8 (``RSP_IN_DEPTH``)
     - Handed out after reset without waiting for the sweep, one pulse per cycle. One returns for
       each message taken from the queue.
   * - Inbound DAT
     - 8 (``DAT_IN_DEPTH``)
     - As RSP, one per beat.
   * - Outbound SNP, RSP, DAT
     - counted by the home
     - Each counter starts at zero after reset and counts ``fab_home_*_crd`` pulses. The home
       sends a message only when its counter is not zero and spends one credit on it. The fabric
       may hand out at most 63 credits per channel.

Inbound RSP and DAT are always sunk: what they answer already has its entry and data slot, so
nothing waits on them. The fabric must not send a message without a credit. Outbound traffic
waits only for fabric credits.

The data buffer has four banks, selected by a beat's index and the parity of its slot, and each
bank takes one write per cycle. The memory side's writes (R data, write-combining merges and
atomic results) are never refused, because holding ``rready`` low would cost read bandwidth.
Such a write is complete for its writer once it is accepted. It is held for one cycle in a
stage register and written into its bank in the next cycle, so the free banks that inbound DAT
sees depend on flops only. The ingress checks inbound DAT beats in arrival order at the head of
its queue. A beat that passes is written at once if its bank is free, and otherwise it is
placed in a held set of four beats and its credit is returned. Every cycle the oldest held beat
whose bank the staged write leaves free is written, and the head of the queue is written when
no held beat can be. The tracker and the snoop engine learn of a beat in the cycle it is
written, so a slot's beats can be declared complete in a different order from their arrival.

For example, take Victim data for slots 5 and 7, both odd, arriving as 5/0, 5/1, 7/0, 7/1
while R writes bank 1 (beat 0 of odd slots) for several cycles. Beats 5/1 and 7/1 are
written first, and 5/0 and 7/0 follow in that order once R moves on.

Writes of one beat take effect in the order in which they were accepted. When R and inbound
DAT write the same beat in one cycle, the DAT write counts as the later one, and its bytes are
kept. A read of the beat whose staged write is placed in the bank in that cycle is refused for
the cycle, in the same way as the loser of two reads in one bank, so no reader sees the bytes
from before the write. The two readers (outbound DAT and the memory side's W and atomic reads)
that meet in a bank take turns.

Two beats of one slot and beat index are always written in arrival order. The head of the queue
is not checked while a held beat of its slot has the same beat index, another opcode or
another source, because the check would not yet see that beat. The other beat of the same
message is checked at once. For pulled data it is dropped as stray if the tracker already holds
its beat index, since the held partner completes the line.

Requests and their messages
---------------------------

Every request is served once at the home, at its commit point, against the directory state of
its line. The table gives the directory state before (I, S with a sharer vector v, or E with
owner X), what the home sends, what it collects, and the state after. ``req`` is the requester.
COMP_DATA always carries two beats, and a grant of S, E or M, like UPG_ACK, is answered by
COMP_ACK from the requester once it has both beats and every InvAck it was told to expect.
Grants of state I (IO_READ, atomics) are not acknowledged.

.. list-table::
   :header-rows: 1
   :widths: 14 14 42 18 12

   * - Request
     - Before
     - The home sends
     - It collects
     - After
   * - ReadShared
     - I
     - COMP_DATA E, ack 0, from memory
     - COMP_ACK
     - E(req)
   * - ReadShared
     - S(v)
     - COMP_DATA S, ack 0, from memory
     - COMP_ACK
     - S(v + req)
   * - ReadShared
     - E(X)
     - FWD_SHARED to X (S, ack 0). X sends FWD_DATA S to req
     - SNP_RESP or SNP_RESP_DATA from X, COMP_ACK
     - S{X, req}
   * - ReadUnique
     - I
     - COMP_DATA E, ack 0, from memory
     - COMP_ACK
     - E(req)
   * - ReadUnique
     - S(v)
     - COMP_DATA E from memory with ack = the number of agents in v - req, and INV to each of
       them (they send INV_ACK to req)
     - COMP_ACK
     - E(req)
   * - ReadUnique
     - E(X)
     - FWD_UNIQUE to X (E, ack 0). X sends FWD_DATA E or M to req
     - SNP_RESP from X, COMP_ACK
     - E(req)
   * - Upgrade
     - S(v), req in v
     - UPG_ACK with ack = the number of agents in v - req, and INV to each of them
     - COMP_ACK
     - E(req)
   * - Upgrade
     - E(req)
     - UPG_ACK with ack 0 (a protocol error, see below)
     - COMP_ACK
     - E(req)
   * - Upgrade
     - I, S(v) without req, E(X)
     - UPG_FAIL
     - nothing
     - unchanged
   * - VictimDirty
     - E(req)
     - DATA_PULL, then VIC_ACK once the line is written to memory (held by the memory
       interface)
     - WR_DATA
     - I
   * - VictimClean
     - E(req)
     - VIC_ACK
     - nothing
     - I
   * - Victim
     - S(v), req in v
     - VIC_ACK
     - nothing
     - S(v - req), I if empty
   * - Victim
     - I, S(v) without req, E(X)
     - VIC_ACK (a stale Victim, its data is not pulled)
     - nothing
     - unchanged
   * - Atomic
     - any
     - INV_WB to every holder, DATA_PULL to req, then COMP_DATA I with the old word
     - SNP_RESP or SNP_RESP_DATA from each holder, WR_DATA
     - I
   * - IoRead
     - I or S(v)
     - COMP_DATA I from memory
     - nothing
     - unchanged
   * - IoRead
     - E(X)
     - FWD_ONCE to X (I, ack 0). X sends FWD_DATA I to the I/O agent
     - SNP_RESP from X
     - unchanged
   * - IoWrite, IoWritePartial
     - any
     - INV_WB to every holder, DATA_PULL once every holder has answered, then COMP in sequence
       order
     - SNP_RESP or SNP_RESP_DATA from each holder, WR_DATA
     - I

A few rules complete the table:

* A dirty line returned by SNP_RESP_DATA is written to memory. A FWD_SHARED to a dirty owner
  completes only when that write is held by the memory interface, so a later request sees it.
* The atomic takes the old line from a holder's SNP_RESP_DATA if one was dirty, and from
  memory otherwise. Memory then holds the line with the new word merged. If the beat holding
  the word or the operand's beat is poisoned, that beat is written to memory poisoned, and
  COMP_DATA carries the old word with the poison of the beat it was read from.
* An atomic with ``atomic_op`` 7 or a nonzero PA[2:0] is malformed. It is logged as ERR_PROTO,
  invalidates and pulls as in the table, leaves the word unchanged (memory gets the old line)
  and is answered with RSP_ERR instead of COMP_DATA once that write is held.
* The home takes up to 16 atomics at a time. The DATA_PULL of a further atomic waits until
  one of them completes.
* A full I/O write replaces the line. A partial write to a line that a holder returned dirty is
  merged over the holder's data and the whole line is written. Otherwise memory is written with
  the write's byte enables as WSTRB. The DATA_PULL of an I/O write goes out only after every
  INV_WB has been answered.
* A read from the line's recorded owner (E(req)) is a protocol error. It is logged as
  ERR_PROTO, served as from I with a grant of E, and the line stays E(req). An Upgrade from the
  recorded owner is logged the same way and answered with UPG_ACK and an ack count of zero, and
  the line stays E(req).
* A request from a caching agent with an IO opcode, or from an I/O agent with a VICTIM or COH
  opcode, is consumed, answered with RSP_ERR and logged as ERR_PROTO.
* A request whose PA[9:6] differs from ``slice_id`` is consumed, answered with RSP_ERR and
  logged as ERR_SLICE, with no directory lookup.

In SF a miss in a set whose 12 ways are all in use evicts another line of the set, one whose
own transaction, if any, has completed. Its holders get INV_WB, answer the home, and a dirty
answer is written to memory. An agent sees this as an INV_WB it did not ask for, with these
fields:

.. list-table:: Eviction INV_WB
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - ``tgt``
     - Every agent in the evicted entry's sharer set or its owner, one INV_WB each
   * - ``line_addr``
     - The evicted line
   * - ``home_txn``
     - A tracker entry lent to the eviction. The agent copies it into ``txn`` of its SNP_RESP
       or SNP_RESP_DATA, and the dirty line lands in that entry's data buffer slot
   * - ``req_agent``, ``req_txn``
     - 31 (``HOME_ID``) and 0
   * - ``state``, ``ack_cnt``
     - I and 0

Forwards are never held behind an eviction's INV_WB. A dirty line is written as one ordinary
line write (full strobes) once every holder has answered. A clean eviction writes nothing. The
eviction's ``home_txn`` is not used by any request until the eviction is over and its data
buffer slot has been read for the write. In MD a directory-cache eviction writes the
entry's state to memory metadata and sends no snoops.

The agents keep these rules, which the home relies on:

* A caching agent has at most one request in flight per line, counting its own Victim until
  VIC_ACK. It keeps a victimized line in its victim buffer until VIC_ACK and serves snoops from
  there. An I/O agent may have several reads and writes of one line in flight.
* An I/O agent has at most ``IO_WRITE_WINDOW`` I/O writes in flight to one slice (8 at the full
  size), counting a write from the cycle it is sent until its COMP arrives.
* COMP_ACK is sent for every grant of S, E or M and every UPG_ACK, after both data beats and all
  ``ack_cnt`` InvAcks have arrived. It carries the home transaction id from the grant's
  ``home_txn``.
* SNP_RESP, SNP_RESP_DATA and INV_ACK carry ``home_txn`` and ``req_txn`` from the snoop as
  described above. WR_DATA carries the ``home_txn`` of its DATA_PULL in ``txn``.

Retry and credit grants
-----------------------

Every request that the home accepts takes a tracker entry. The 128 entries are split into
pools: 4 are reserved for Victims, 8 for the writes of each I/O agent, 4 for evictions, and the
104 others are shared. For admission and retry a request belongs to a retry class, which
decides the entries it may use. The retry class is the request's REQ class, except that I/O
reads form a class of their own. They still arrive in the IO queue with IO credits, and only
retry and grant accounting treats them apart.

.. list-table:: Retry classes
   :header-rows: 1
   :widths: 14 8 34 44

   * - Retry class
     - Code
     - Opcodes
     - Entries it may use, in this order
   * - VICTIM
     - 0
     - VICTIM_CLEAN, VICTIM_DIRTY
     - The Victim reserve, then shared entries
   * - COH
     - 1
     - READ_SHARED, READ_UNIQUE, UPGRADE, ATOMIC
     - Shared entries
   * - IO write
     - 2
     - IO_WRITE, IO_WRITE_PARTIAL
     - The reserve of the sending I/O agent, then shared entries
   * - IO read
     - 3
     - IO_READ
     - Shared entries

Retried requests are counted in retry pools: one for VICTIM, one for COH, one for IO read (both
I/O agents together) and one for the IO writes of each I/O agent. An entry is unclaimed while it
is neither in use nor held for a CREDIT_GRANT that has not been spent yet.

New requests wait in their class queue, and the home offers one head to the tracker per cycle. A
request with ``granted`` set is placed in a queue of two entries of its own instead, whose head
is offered ahead of every class head, because its entry is already claimed. When that queue is
full, the resend goes to its class queue, where its credit guarantees room. A request gets an
entry if ``granted`` is set, or if the entries it may use hold more unclaimed entries than the
grants its retry pool can still make. Those are the grants the pool owes, but no more than
``GRANT_CAP`` less the grants it holds unspent (see below).

A VICTIM or COH head that gets no entry stays at the head of its queue while other heads go past
it to the tracker, and it is answered with RETRY_ACK only once it has been head for
``RETRY_HOLD`` (32) cycles without an entry. An IO head that gets no entry is answered at once,
because the IO queue carries both I/O agents' writes and reads, and a write waiting for its own
agent's reserve would hold up the other agent. RETRY_ACK carries the agent, txn and retry class,
and the home adds one to that agent's count of grants owed in the retry class. When a COH head
and a VICTIM head can both take an entry, the COH head goes first if it has waited at least one
cycle and the VICTIM head has waited fewer than ``VICTIM_YIELD`` (4) cycles. Otherwise the class
heads take turns. Reads are few per agent and each waits for its data, while a Victim's entry
mostly waits for the memory write path, so freed entries serve waiting reads first, and a Victim
that has waited longer takes its turn again and keeps the write stream going.

Admission takes only entries beyond the grants the pool can make, so a new request passes over
a retried one of its pool only while the pool holds ``GRANT_CAP`` grants unspent, and then only
on entries that no grant could take. Retries never take the request port from requests that have
room.

For example, with 40 shared entries in use, none claimed, and three ReadShared requests owed a
grant, a new ReadUnique is accepted (104 - 40 = 64 is more than 3). With 101 shared entries in
use it waits at the head of the COH queue (3 is not more than 3). If a shared entry frees within
its hold it still waits, because the three owed grants come first, and after 32 cycles it is
retried and owed the fourth grant. Had the COH pool held four grants unspent, nothing would be
kept for grants, and the ReadUnique would take the first shared entry that frees.

A retry pool can take a grant when it is owed one, holds fewer than ``GRANT_CAP`` (4, and 2 in
the small configuration) grants unspent, and at least one entry it may use is unclaimed. A grant
is unspent from the cycle it is made until its resend is accepted or refused. The agent may
spend its REQ credits on new requests ahead of its resends, so without the cap the claimed
entries could sit idle in large numbers while new requests were retried. The home then claims an entry for it, from the pool's own reserve while that has an
unclaimed entry and from the shared entries otherwise, and sends CREDIT_GRANT (agent, retry
class) to the next agent of the pool in round-robin order. At most one grant is made per cycle,
and the retry pools that can take one are served in round-robin order, so a freed shared entry
goes in turn to every class waiting for shared entries and I/O reads cannot starve. An agent
gets exactly one CREDIT_GRANT for each RETRY_ACK, of the same retry class, though not tied to a
transaction id: it may spend the grant on any of its retried requests of that retry class. It
resends that request with ``granted`` set, using an ordinary REQ credit of the request's class
(IO for an I/O read), and the home accepts it ahead of the new requests waiting in that class. A
request is never sent with ``granted`` set without an unspent grant of its retry class, and a
request sent with ``granted`` set is never retried, so no request is retried more than once.

An IO read is thus retried with a RETRY_ACK of class 3 and granted with a CREDIT_GRANT of class
3, and the agent resends it as an IO_READ with ``granted`` set. A grant of class 2 can be spent
only on an IO write of the same agent and a grant of class 3 only on an IO read, so an entry
taken from an agent's write reserve never serves a read.

An I/O agent may have up to ``IO_WRITE_WINDOW`` writes in flight to one slice (8 at the full
size), each from the cycle it is sent until its COMP arrives, and every configuration reserves at
least that many entries for each I/O agent. The reserve serves only the agent's own writes and the
grants made for them. A write is retried only when every entry of its agent's reserve is in use,
claimed or kept for grants to the agent's earlier retried writes, and no shared entry is
unclaimed. The agent's other writes in flight hold or claim fewer entries than the reserve has, so
at least one reserved entry then belongs to a write that has already sent COMP and is still
handing its data to memory. That entry frees without waiting for anything else, and the grant made
from it can only be spent on a write of the same agent. Every write of the window therefore gets
an entry, and the agent's oldest write can always be accepted, whatever its later writes and its
reads hold.

For example, let the shared entries be full of caching agents' reads, an IO read of agent 16 be
retried, its writes w6 to w12 hold seven reserved entries, and w5 be delayed in the fabric. When
the eighth reserved entry frees (its write w4 has completed), no grant goes to the IO read,
because that entry serves writes only, and w5 is accepted into it on arrival. Had w5 arrived
while w4 still held the entry, it would have been retried, and the grant made when w4's entry
frees has class 2, which the agent can spend only on w5. The IO read is granted when a shared
entry frees.

A granted request that the home refuses (another slice's address, or an opcode or source that
is not allowed) is answered with RSP_ERR and spends its grant, and the entry claimed for it
returns at once, where it can serve the next grant. A request with ``granted`` set from an agent
that holds no grant of its retry class is refused the same way and returns nothing. An IO write
with ``granted`` set from an agent that holds only IO read grants is such a request.

The admission and grant decisions use the counts at the start of the cycle. A new request taken
on room and a grant both claim an entry, so they take turns when both are ready in one cycle. On
the retry path a CREDIT_GRANT goes ahead of a RETRY_ACK, and a head that needs a RETRY_ACK waits
for at most two grants (``RETRY_ACK_WAIT``) before it is sent. A class head can get its
RETRY_ACK in the same cycle as a resend is accepted. The choice is made as a message enters the
home's queue of retry-path messages, so a message once offered on the port never changes, and
while that queue is full no grant is made and the count of grants a waiting RETRY_ACK has
let pass holds. Under overload the class queues stay full, new requests wait in the fabric for
their REQ credits, and each freed entry goes to a waiting head or, in turn, to a grant. Few
requests are retried, so the REQ port carries about one message per request served, whichever
order the agents spend their credits in.

For example, let the COH pool owe grants, with new READ_SHAREDs queued in COH and each of them
to be retried. When a shared entry frees, the grant goes out in the next cycle even though a
RETRY_ACK is waiting, and the agent's resend is taken as soon as it arrives, ahead of the queued
READ_SHAREDs. Were grants ready in three cycles in a row, the third would wait one cycle for the
RETRY_ACK.

While ``fab_home_retry_ready`` is low, a request that needs a RETRY_ACK waits at the head of its
queue, so the fabric must take retry messages without waiting for anything the home sends.

Memory (AXI4)
-------------

The home is an AXI4 master with 256-bit data. A line read or write is one burst.

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - Signal
     - Line access
     - MD metadata-only access
   * - ``araddr``, ``awaddr``
     - Line address << 6
     - Line address << 6
   * - ``arlen``, ``awlen``
     - 1 (two beats)
     - 0 (one beat)
   * - ``arsize``, ``awsize``
     - 5 (32 bytes)
     - 5
   * - ``arburst``, ``awburst``
     - INCR (1)
     - INCR
   * - ``arcache``, ``awcache``
     - 4'b0011
     - 4'b0011
   * - ``arprot``, ``awprot``
     - 3'b000
     - 3'b000
   * - ``wstrb``
     - All ones, or the byte enables of a partial write (a beat with no enabled byte is still
       sent, with zero strobes)
     - Zero
   * - ``wuser``
     - Poison of the beat
     - Zero
   * - ``awuser``
     - MD: the line's directory metadata after this write. SF: zero
     - The metadata word
   * - ``ruser``
     - {poison, metadata}: bit 24 the beat's poison, bits 23:0 the metadata (MD only)
     - Metadata in bits 23:0

IDs are unique among the reads in flight and among the writes in flight, so the slave may
return them in any order. Their values carry no other meaning. Up to 64 data writes are in
flight, each from its acceptance to its B. At most 16 of them still hold their data in the
slice, from acceptance until both of their W beats have been read out of the data buffer. ``bready`` is high from the
second cycle after reset on. ``rready`` is registered from the space in a small R buffer in
front of the data buffer, so it also rises in the second cycle after reset and falls only while
that buffer is full. Up to 64 reads are in flight, and a read may be issued speculatively and
its data discarded when an owner supplies the line.

The MD metadata word is the 18-bit directory state {``state`` (2), ``vec`` (16)} in bits 17:0,
with its six SECDED check bits in 23:18. ``state`` is 0 for I, 1 for S and 2 for E. ``vec`` is
the sharer set for S, the owner's bit alone for E and zero for I. Memory cleared to zero
therefore reads as state I with a valid code. The slave stores 24 bits of metadata per line,
writes it from ``awuser`` on every write (including one with zero strobes), and returns it on
``ruser`` of every read beat. The home takes it from the beat with ``rlast``.

The code is an extended Hamming code. Data bit j (0 to 17) takes the j-th codeword position,
counting from 3 upward and skipping powers of two, so bit 0 is at position 3, bit 1 at 5 and
bit 17 at 23. Check bit i (bits 22:18, i from 0 to 4) is the XOR of the data bits whose
position has bit i set. Bit 23 is the XOR of bits 22:0, so the whole word has even parity. A
word whose parity is odd has one error and is corrected. A word with even parity and a nonzero
syndrome is uncorrectable.

Ordering on AXI:

* At most one write per line is on AXI at a time. A write to a line whose write has not yet been
  issued on AW is combined with it, newer bytes over older, and one to a line whose write is
  already issued waits for its B.
* A read of a line with a write pending (queued or awaiting B) is held until that B.
* An MD metadata writeback is not held for reads of its line that the memory interface took
  before it, and those reads are not held for the writeback either, so such a read may reach AR
  before or after the write's AW. Its metadata may be from before the write, and the home does
  not use it. Its data is the same either way, because the write has zero strobes and changes no
  data byte, so the home uses that data like the data of any other read, with the poison of an
  RRESP error.
* Reads and writes to different lines are unordered.

Errors from memory: an R beat with RRESP SLVERR or DECERR is kept with poison set and logged
once per read as ERR_AXI_RD. Every B with an error is logged as ERR_AXI_WR, and in SF the write
then counts as done. In MD, a read error on a read that supplies the directory state, or metadata
with an uncorrectable error, takes the broadcast flow described under errors.

In MD a write that is memory's only record of its line's state is sent once more after an error
response. These are the metadata-only writebacks, data writes that carry a writeback, and data
writes whose AWUSER state is I (a dirty Victim from the owner, an atomic, an I/O write). The
second send has the ID, address and AWUSER of the first, with AWLEN 0 and one beat of zero
strobes, because the data has left the slot. It restores the metadata only, and whether the data
reached memory is left to the ERR_AXI_WR log. The write keeps its pending-write entry until the
second B, so reads and later writes of the line wait for that B. If the second send fails as
well, it is logged as ERR_AXI_WR again, the line is logged as ERR_META and it is entered in the
holders-unknown table. Other MD data writes count as done after an error, because their line's
directory-cache entry is dirty and is written back when it is evicted.

Table sizes
~~~~~~~~~~~

The memory interface's tables are sized for a line every two cycles in each direction with 100
cycles from AR to the first R beat and from AW to B. A table holds an item from the cycle the
item is taken to the cycle it is given back, so at that rate it needs half as many entries as the
item's lifetime in cycles.

.. list-table::
   :header-rows: 1
   :widths: 26 30 10 10 24

   * - Table
     - Lifetime at full rate
     - Needed
     - Size
     - Reason for the size
   * - Read slots
     - Acceptance to the last beat in the data buffer, about 105 cycles
     - 53
     - 64
     - 64 reads in flight are required
   * - Data writes awaiting B
     - Acceptance to B, about 108 cycles (the table takes the write one cycle after
       acceptance, it reaches AW five cycles later, and B is registered on entry)
     - 54
     - 64
     - Room for a slave whose B latency varies around 100 cycles
   * - Write-queue entries (writes still holding their data)
     - Acceptance to the read of the second W beat, 8 cycles
     - 4
     - 16
     - A write to a line whose previous write awaits B keeps its entry until that B, and a
       stalled W channel holds entries too
   * - SF eviction placeholders
     - Creation to the write-back or its cancel
     - 16
     - 16
     - One per eviction slot
   * - MD metadata writebacks
     - Creation to B, about 105 cycles, with a dirty entry evicted by every miss
     - 53
     - 64
     - One per entry of the directory cache's writeback queue
   * - Pending-write table
     - Data writes and, beside them, placeholders (SF) or writebacks (MD)
     - 
     - 80 SF, 128 MD
     - In MD, dirty Victims and directory-cache writebacks can both run at full rate, so the two
       counts are kept apart

Only what is searched by line address is kept in flops: the line of every table entry and read
slot, and the tracker entry of every read slot, which drops search. Payloads that are read by
index go to register files, and each is read one cycle before it is needed.

.. list-table::
   :header-rows: 1
   :widths: 34 20 46

   * - Payload
     - Register file
     - Read
   * - Byte enables of the 16 write-queue entries
     - ``wf_rf_64x64``
     - With each W beat's data read. A combine sets the newer write's bytes through the write
       mask.
   * - MD metadata of each pending write (AWUSER)
     - ``wf_rf_128x64``
     - As the entry is taken for AW. The word is checked in the next cycle and registered into
       the AW register, so AWVALID rises a cycle later than in SF
   * - MD state committed by each tracker entry
     - ``wf_rf_128x64``
     - As the entry's write is accepted. A commit in the same cycle is not seen, as with flops.

MD metadata traffic
-------------------

Seen at the AXI port, the MD slice behaves as follows. Every rule applies to one line.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - AXI traffic
   * - Read-type head allocated with no earlier request to the line
     - One line read (ARLEN 1), as in SF. On a directory-cache miss its RUSER metadata decides
       the request, or confirms its provisional install, and no other read is issued for the
       decision
   * - Read-type head (READ_SHARED, READ_UNIQUE, IO_READ or ATOMIC) with no read in flight
       when its first pass misses the directory cache, because it was woken from its chain, or
       its speculative read was cancelled, or was dropped and has ended
     - One line read (ARLEN 1), issued when the first pass finds no state. Its RUSER metadata
       decides the request and its data serves it, so the line is read once
   * - Other head that misses the directory cache (Upgrade, Victim, I/O write), or a read-type
       head whose own read brings no usable metadata (it was dropped while still in flight at
       the first pass, or a metadata writeback of the line made its metadata stale), once that
       read has ended
     - One metadata-only read (ARLEN 0) before the decision. A head that then needs memory data
       and has no usable line read of its own reads the line again after it
   * - Directory-cache hit
     - No metadata read
   * - Miss that installs over a dirty entry
     - One metadata-only write (AWLEN 0, WSTRB zero, AWUSER the victim's state), issued without
       waiting for anything on the REQ side. Reads of the victim line wait for its B
   * - Miss that installs over a clean entry, or into a free way
     - None
   * - Transaction that leaves the line in I without writing it (VictimClean from the owner,
       the Victim of the last sharer), when memory does not already hold I
     - One metadata-only write of I, as for a dirty victim entry. In the broadcast flow the slice
       writes I even when it takes no way (an IO_READ, a stale Victim, a losing Upgrade) and
       its metadata read I, except in a degraded set, whose misses all broadcast until reset.
       Reads of the line wait for the write's B
   * - Transaction that leaves the line in I and writes it (VictimDirty from the owner, an
       atomic, an I/O write)
     - Only its data write, with I on AWUSER
   * - Metadata-only write, data write carrying a writeback, or data write with I on AWUSER,
       answered with SLVERR or DECERR
     - Sent once more as a metadata-only write with the same AWUSER. Reads and writes of the
       line keep waiting until that B
   * - Data write
     - AWUSER holds the line's state as committed by the transaction that writes it

Up to 64 metadata writebacks are in flight, each from its creation to its B, in addition to
the 64 data writes. A lookup of a line with a writeback in flight takes its state from the
writeback and does not wait for the B.

The slice loses track of a line's holders when its state-supplying read has an RRESP error or
uncorrectable metadata, or when a write that is retried fails twice. The first two are handled
at once by the broadcast flow (see `Errors and poison`_). A line whose write failed twice is
kept in a holders-unknown table of 8 lines until its next lookup, which broadcasts. A ninth such
line sets a sticky overflow flag, and from then until reset every directory-cache miss
broadcasts. Each of these is logged as ERR_META, and the overflow once more when it is set.

A data write with I on AWUSER is the only record of its line's new state, since its transaction
left nothing in the directory cache or the writeback queue. After an error response memory may
still hold the line's older state, so the write is sent again as a metadata-only write, like a
metadata writeback. Other data writes answered with an error are logged as ERR_AXI_WR and not
sent again.

Commit points
-------------

A transaction commits once, and the testbench checks it against the reference model at that
point. The commit is reported on signals inside ``wf_home`` between the directory pipeline and
the tracker, which the snoop engine and the memory interface also read.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Signal
     - Width
     - Meaning
   * - ``dir_res_valid``
     - 1
     - A D3 result is present
   * - ``dir_res``
     - ``dir_result_t``
     - The lookup's request, directory location, previous state and decision
   * - ``dir_res_prov``
     - 1
     - Qualifies ``dir_res_valid``. The result is a provisional install (MD only, zero in SF)
   * - ``dir_confirm_valid``
     - 1
     - A provisional result is confirmed by its metadata (MD only)
   * - ``dir_confirm_id``
     - 7
     - The tracker entry whose provisional result commits

A result with ``dir_res_prov`` low commits at its D3. A result with ``dir_res_prov`` high does
not commit yet. It is held against its tracker entry, and the transaction commits either at a
confirmation naming that entry, with the fields of the held result, or at the entry's next
result, which has ``dir_res_prov`` low and replaces the held one. Exactly one of the two
follows every provisional result. A provisional result always decides from state I, sends no
snoop and no message, and its COMP_DATA leaves only after the commit. A confirmation never
falls in the same cycle as a result for the same entry, and in every other combination the
commits of one cycle belong to different lines. A confirmation comes at least three cycles
after the metadata word reaches the pipeline (``mem_dir_meta_valid``) and at least two cycles
after the provisional D3.

Timing
------

Cycle 0 is the cycle ``fab_home_req_valid`` is high. These figures assume an empty class queue,
room in the pool with no agent waiting, no earlier request to the same line in flight, an idle
directory pipeline, a free read slot, no pending write to the line and no earlier AR still
waiting for ARREADY.

.. list-table::
   :header-rows: 1
   :widths: 52 10 38

   * - Event
     - Cycle
     - Condition
   * - ARVALID of the read for a ReadShared or ReadUnique to an uncached line
     - 3
     -
   * - ``home_fab_snp_valid`` with the forward for a read of a line held E or M elsewhere
     - 6
     - An SNP credit is held and no snoop is ahead. MD: only on a directory-cache hit
   * - Next request accepted
     - 1 later
     - One request per cycle

Evictions do not slow the requests that take no new way: those whose line the directory
holds, and those that leave a missing line uncached (Victims, Upgrades, atomics and I/O
requests). Such a request keeps the figures above while evictions are in flight in its set and
misses of the set wait for a way or an eviction slot, so the slice still accepts and looks up
one of them per cycle. A miss that parks costs one lookup cycle when it replays, and a new
request waits that cycle.

With 64 independent reads in flight and a memory latency of 100 cycles the outbound DAT
channel is at least 95% busy. With all 16 caching agents asking for ownership of one line
continuously, no request is retried more than once and each completes within 16 services of the
line.

Registers
---------

The APB completer has no wait states: PREADY is high in every access phase once the block has
been out of reset for a cycle. PSLVERR is raised for an offset outside the map and for an
offset that is not a multiple of 4, and such an access has no effect. A write to a read-only
register is ignored without an error. A write takes effect at the clock edge that ends its
access phase, and read data is taken in the cycle before the access phase that completes (the
setup phase, when there is no wait state). There is no PSTRB, so every write writes all 32
bits. The C header ``sw/wf_home_regs.h`` carries the same offsets and fields.

.. list-table::
   :header-rows: 1
   :widths: 12 16 8 64

   * - Offset
     - Register
     - Access
     - Contents
   * - 0x000
     - ID
     - RO
     - Identification, variant and slice
   * - 0x004
     - CONTROL
     - RW
     - MD enable
   * - 0x008
     - STATUS
     - RO
     - Sweep done, credits on, active transactions
   * - 0x00C
     - INJECT
     - WO
     - Error injection into the directory, the data buffer, the metadata path and the checked
       register files, reads 0
   * - 0x010
     - IRQ_STATUS
     - RW1C
     - Valid bit of each error log
   * - 0x014
     - IRQ_ENABLE
     - RW
     - Interrupt enable of each error class
   * - 0x100 + 16c
     - ERR_ADDR_LO(c)
     - RO
     - PA[31:0] of the logged line of class c (bits 5:0 read 0)
   * - 0x104 + 16c
     - ERR_ADDR_HI(c)
     - RO
     - PA[47:32] of the logged line in bits 15:0
   * - 0x108 + 16c
     - ERR_INFO(c)
     - RO
     - Log valid, overflow and agent
   * - 0x10C + 16c
     - ERR_COUNT(c)
     - RW
     - Event count of class c. Any write clears it
   * - 0x200 + 4e
     - EVT_COUNT(e)
     - RW
     - Event counter e. Any write clears it

Fields (every bit not listed reads 0):

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Register
     - Bits
     - Field
   * - ID
     - 31:16
     - IDENT, always 0x5746
   * - ID
     - 8
     - VARIANT, 0 for SF and 1 for MD
   * - ID
     - 3:0
     - SLICE_ID, the ``slice_id`` strap
   * - CONTROL
     - 0
     - MD_ENABLE. Writing 1 sets it, writing 0 has no effect, and only reset clears it. In SF it
       reads 0 and cannot be set
   * - STATUS
     - 0
     - INIT_DONE, the directory sweep after reset is complete
   * - STATUS
     - 1
     - REQ_CREDITS, INIT_DONE and (SF or MD_ENABLE): REQ credits are being or have been handed
       out
   * - STATUS
     - 15:8
     - ACTIVE, tracker entries in use (0 to 128)
   * - INJECT
     - 0
     - CE. Writing 1 corrupts one bit of an entry of the next directory row written
   * - INJECT
     - 1
     - UE. Writing 1 corrupts two bits of an entry of the next directory row written
   * - INJECT
     - 2
     - BUF. Writing 1 corrupts the parity of the next data buffer write
   * - INJECT
     - 3
     - META. MD only: writing 1 makes the next metadata word read from memory uncorrectable. In
       SF it has no effect
   * - INJECT
     - 4
     - PARK. Writing 1 corrupts the park table row of the next lookup that parks
   * - INJECT
     - 5
     - IO_BE. Writing 1 corrupts the byte-enable store row half of the next WR_DATA beat written
   * - INJECT
     - 6
     - WQ_BE. Writing 1 corrupts the copy of bit 0 in the next write of that bit in a byte-enable
       row of the memory interface's write queue
   * - INJECT
     - 7
     - COMMIT. MD only: writing 1 corrupts two bits of the next committed state that the memory
       interface keeps for a data write
   * - INJECT
     - 8
     - DMETA. MD only: writing 1 corrupts the next state row written into the metadata table
   * - INJECT
     - 9
     - WAIT. MD only: writing 1 corrupts the next waiting-request row written into the metadata
       table
   * - INJECT
     - 10
     - PWT_META. MD only: writing 1 corrupts two bits of the metadata word of the next write
       that enters the memory interface's pending-write table. In SF it has no effect
   * - IRQ_STATUS
     - 7:0
     - Bit c is the valid bit of log c. Writing 1 clears that log's valid and overflow bits
   * - IRQ_ENABLE
     - 7:0
     - Bit c enables the interrupt of class c
   * - ERR_INFO(c)
     - 31
     - VALID, an error of class c was logged since the last clear
   * - ERR_INFO(c)
     - 30
     - OVERFLOW, a further error of class c arrived while VALID was set
   * - ERR_INFO(c)
     - 4:0
     - AGENT of the logged error
   * - ERR_COUNT(c)
     - 15:0
     - Errors of class c since reset or the last clear, saturating at 0xFFFF
   * - EVT_COUNT(e)
     - 31:0
     - Events since reset or the last clear, wrapping at 2\ :sup:`32`

Error classes (``err_class_e``) and what a log holds:

.. list-table::
   :header-rows: 1
   :widths: 6 14 50 30

   * - c
     - Class
     - Logged when
     - Address and agent
   * - 0
     - ERR_SLICE
     - A request's PA[9:6] differs from ``slice_id``
     - Request line, requester
   * - 1
     - ERR_PROTO
     - A message the home does not expect: COMP_ACK, SNP_RESP or DAT for an entry not waiting for
       it or from the wrong agent, a duplicate snoop answer, an opcode its source may not send,
       a read or Upgrade from the recorded owner, a malformed atomic, an I/O write beyond the
       agent's limit of eight
     - The request's line, or the line of the tracker entry that the message's transaction
       names, and the sender. The line is 0 when the transaction is beyond the 128 entries or
       its entry is free
   * - 2
     - ERR_DIR_CE
     - A single-bit error in a directory entry or row, or in MD metadata, was corrected, or a
       parked lookup whose park table row failed its parity check was issued again
     - Line looked up, requester. For the park table, the tracker entry in the line address
       field and 31
   * - 3
     - ERR_DIR_UE
     - A double-bit error in the directory. The set is marked degraded
     - Line looked up, requester
   * - 4
     - ERR_AXI_RD
     - A read had an R beat with an error response
     - Line, 31 (the memory side does not know the requester)
   * - 5
     - ERR_AXI_WR
     - A write had an error response
     - Line, 31
   * - 6
     - ERR_BUF_PAR
     - A data buffer read found a parity error, or the byte enables of a partial I/O write
       failed their parity check
     - {slot, beat} in the line address field, 31
   * - 7
     - ERR_META
     - MD only: an uncorrectable metadata word or a read error on a state-supplying read, a
       retried write failing twice, or an overflow of the holders-unknown table
     - Line, requester or 31

Logs. The first error of a class after a clear sets VALID and stores its line address and
agent. Any later error of that class sets OVERFLOW and leaves the stored fields alone. When
several errors of one class arrive in the same cycle, the one from the lowest-numbered source
is stored and OVERFLOW is set as well. One event may name several classes, and each logs it.
Every error of a cycle reaches the log, because a unit that can find two errors in one cycle
reports them as separate sources. The sources are numbered as follows.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Source
     - Unit
     - Errors
   * - 0
     - Ingress, REQ
     - ERR_SLICE, ERR_PROTO of a request
   * - 1
     - Tracker
     - ERR_PROTO of a COMP_ACK
   * - 2
     - Directory pipeline
     - ERR_DIR_CE, ERR_DIR_UE, ERR_PROTO of a read from the owner, and in MD ERR_META of a
       lookup
   * - 3
     - Snoop engine, responses
     - ERR_PROTO of a SNP_RESP
   * - 4
     - Memory interface, R
     - ERR_AXI_RD
   * - 5
     - Data buffer, egress reads
     - ERR_BUF_PAR of a read for the egress
   * - 6
     - Ingress, RSP
     - ERR_PROTO of a response
   * - 7
     - Ingress, DAT
     - ERR_PROTO of a data beat
   * - 8
     - Memory interface, B
     - ERR_AXI_WR
   * - 9
     - Atomics unit
     - ERR_PROTO of a misaligned or malformed atomic
   * - 10
     - I/O ordering
     - ERR_PROTO of an I/O write out of sequence range
   * - 11
     - Snoop engine, data
     - ERR_PROTO of a SNP_RESP_DATA beat that the buffer kept waiting while its entry stopped
       waiting for it (the ingress drops and logs every other unexpected beat)
   * - 12
     - Data buffer, memory reads
     - ERR_BUF_PAR of a read for a memory write or for the atomics unit
   * - 13
     - MD directory-cache writeback
     - ERR_META of a retried write that failed twice, with its line and agent 31
   * - 14
     - MD holders-unknown table
     - ERR_META of the table's overflow, with the line whose failed write set it and agent 31
   * - 15
     - Directory pipeline, park table
     - ERR_DIR_CE of a replay whose row failed its parity check
   * - 16
     - I/O ordering, byte enables
     - ERR_BUF_PAR of a partial I/O write whose byte enables failed their parity check
   * - 17
     - Memory interface, write-queue byte enables
     - ERR_BUF_PAR of a write whose two byte-enable copies differ
   * - 18
     - Memory interface, MD committed state
     - ERR_DIR_CE of a corrected single-bit error, ERR_META of an uncorrectable one
   * - 19
     - MD metadata table, state
     - ERR_META of a lookup whose state row failed its parity check
   * - 20
     - MD metadata table, waiting requests
     - ERR_DIR_CE of a replay or metadata-only read whose row failed its parity check
   * - 21
     - Memory interface, MD pending-write metadata
     - ERR_DIR_CE of a corrected single-bit error, ERR_META of an uncorrectable one

ERR_COUNT adds every error, so two in one cycle add two. For example, a read error and a write
error that the memory interface finds in one cycle are logged in ERR_AXI_RD and ERR_AXI_WR with
their own lines, and an unexpected response and an unexpected data beat that the ingress or the
snoop engine finds in one cycle add two to the ERR_PROTO count. Likewise, bad parity on both of
the data buffer's read ports in one cycle adds two to the ERR_BUF_PAR count, and in MD a lookup
on uncorrectable metadata and a metadata write failing for the second time in one cycle add two
to the ERR_META count, with the lookup's line in the log. A write that clears a log or a count and an error
that reaches the registers on the same clock edge leave the error logged (a new log with VALID
set and OVERFLOW clear) or counted (a count of one), so no error is lost to a clear. Event counters behave the same way toward a clearing
write.

``home_irq`` is high in the cycle after some class has both VALID and its IRQ_ENABLE bit set,
and low in the cycle after none has. A unit's error event is in the log at most 2 cycles after
the unit reports it, and the logging adds no delay that depends on traffic.

Event counters (``perf_event_e``). Each counts cycles in which any unit reports the event.

.. list-table::
   :header-rows: 1
   :widths: 6 20 74

   * - e
     - Event
     - Counted when
   * - 0
     - REQ_ACCEPT
     - A request gets a tracker entry
   * - 1
     - REQ_RETRY
     - A RETRY_ACK is sent
   * - 2
     - CREDIT_GRANT
     - A CREDIT_GRANT is sent
   * - 3
     - DIR_HIT
     - A lookup commits on a directory hit
   * - 4
     - DIR_MISS
     - A lookup commits on a miss, or installs provisionally (its replay is not counted again)
   * - 5
     - SNP_FWD
     - A forward is sent
   * - 6
     - SNP_INV
     - An INV or INV_WB is sent
   * - 7
     - MEM_READ
     - An AXI read is issued
   * - 8
     - MEM_WRITE
     - An AXI write is issued
   * - 9
     - SPEC_DROP
     - A speculative read is dropped
   * - 10
     - DIR_PARK
     - A lookup parks
   * - 11
     - EVICT
     - SF: an eviction starts (a way of a full set is reclaimed for a miss). MD: a miss
       replaces a dirty directory-cache entry, whose state goes to the writeback queue. A clean
       entry that is replaced, and the write-back of a line that its own transaction leaves in
       I, are not counted
   * - 12
     - DIR_PASS
     - A lookup enters D0 of the directory pipeline: a new head, a parked lookup's replay, or
       in MD the second pass of a miss whose metadata has arrived. At most one per cycle

Error injection. A write of 1 to INJECT.CE or INJECT.UE arms one error for the next directory
row written after it: one bit flipped for CE, two for UE, in one entry (an SF way entry, or an
MD directory-cache entry). A row is written whole by the lookup that commits in its set, and
the error goes into the entry of that lookup's own line, the way it hit or the way it
installed. A row written by a lookup that neither hit nor took a way (a miss that installs
nothing, such as an IO_READ or a Victim of an uncached line, or a parked lookup that only
writes back a corrected row) takes the error in way 0. In MD a row is written only by a
lookup that takes a way or rewrites a corrected or degraded row, so after an IO_READ (hit or
miss) or a stale Victim outside the broadcast flow the injection stays armed and goes into the
next row written. The error is applied as the row goes into the RAM, so the next lookup of the
set that reads the RAM reports ERR_DIR_CE (and rewrites the row corrected) or ERR_DIR_UE (and
marks the set degraded). With both bits written at once the entry gets the double-bit error.
Injection stays armed until a directory write takes it.

For example, with lines A and C cached in one SF set, INJECT.UE followed by a READ_SHARED of C
puts the double-bit error in C's entry. A later READ_SHARED of A hits its good way, is served
as usual and logs ERR_DIR_UE. The next lookup of C misses in the degraded set and takes the
broadcast flow.

A write of 1 to INJECT.META (MD only) arms one uncorrectable error in the metadata path. The
metadata word of the next read that returns directory state to the slice is taken with its
bits 0 and 1 inverted, which leaves its parity even and its syndrome nonzero. Such a read is a
line read issued before its lookup decided (a speculative read, or the read of a waiting head)
or a metadata-only read, and a read that was dropped does not count. The injection stays
armed until such a word arrives, and writing META again while it is armed leaves one error
armed. A lookup that decides from that word treats the line's holders as unknown. It takes the
broadcast flow (INV_WB to all 16 caching agents, nothing granted until all have answered) and
logs ERR_META with the line and the requester. No ERR_DIR_CE is logged for it. If the word
belongs to a read whose lookup hit the directory cache, the error is used up without effect.
For example, on an idle MD slice, INJECT.META followed by a READ_SHARED of a line that misses
the directory cache produces 16 INV_WB, one ERR_META naming the line and the reader, and then
the usual grant.

A write of 1 to INJECT.BUF arms one parity error for the next data buffer write that enables at
least one byte. That write stores every byte it enables with inverted parity. Each later read of
the beat (for DAT or W) returns it poisoned and logs ERR_BUF_PAR, with {slot, beat} in the
address field, until the bad bytes are overwritten. For example, with BUF armed on an otherwise
idle slice, the first R beat of the next line read is stored with bad parity, and beat 0 of the
COMP_DATA to the requester carries ``poison``.

A write of 1 to INJECT.PARK arms one error for the next park table write, which is made by the
next lookup that parks anew (a replay that parks again keeps its row and does not take the
error). Its row is stored with bit 0 of the line address inverted and the parity bits of the
true request, so its replay fails the check (see `Errors and poison`_). The injection stays
armed until a lookup parks, and writing PARK again while it is armed leaves one error armed.
For example, with every way of an SF set held by a transaction in flight, INJECT.PARK followed
by a READ_SHARED that misses in the set parks the reader with the error. When one of those
transactions completes, the reader's replay is dropped, ERR_DIR_CE is logged with the reader's
tracker entry in the address field and agent 31, and the tracker issues the lookup again. That
lookup evicts the line of the way that is no longer busy, and the reader is granted its own line
as usual.

A write of 1 to INJECT.DMETA (MD only) arms one error for the next state row written into the
metadata table. A row is written when a word of directory state arrives for a tracker entry
whose lookup has not committed (from a speculative read, the read of a waiting head or a
metadata-only read). A read that was dropped, or whose word a metadata writeback of the line
made stale, does not count. The row is stored with one
parity bit inverted, so the lookup that decides from it fails the check (see `Errors and
poison`_). If that lookup hits the directory cache or finds its line in the writeback queue, the
error is used up without effect. The injection stays armed until a state row is written, and
writing DMETA again while it is armed leaves one error armed. For example, on an idle MD slice,
INJECT.DMETA followed by a READ_SHARED of a line that misses the directory cache produces 16
INV_WB, one ERR_META on source 19 naming the line and the reader, and then the usual grant.

A write of 1 to INJECT.WAIT (MD only) arms one error for the next waiting-request row written,
which is made by the next lookup that starts to wait for its metadata (a directory-cache miss
whose entry has no metadata yet). The row is stored with one parity bit inverted, so the
lookup's replay or its metadata-only read fails the check. The injection stays armed until a
lookup starts to wait, and writing WAIT again while it is armed leaves one error armed. For
example, on an idle MD slice, INJECT.WAIT followed by a READ_SHARED of a line that misses the
directory cache makes the reader wait with the error. When its metadata arrives, the replay is
dropped, ERR_DIR_CE is logged with the reader's tracker entry in the address field and agent 31,
and the tracker issues the lookup again. That lookup decides from the metadata already in, the
line is read from memory once, and the reader is granted as usual. For a waiting lookup that
gets a metadata-only read (an Upgrade, for example), the error stops that read instead, and the
reissued lookup waits again and gets its read from the new row.

A write of 1 to INJECT.IO_BE arms one error for the next write to the byte-enable store, which
is the next WR_DATA beat written to the data buffer (a beat of a Victim line, of an I/O write or
of an atomic's operands). That beat's byte enables are stored with the enable of its byte 0
inverted and the parity of the true enables. The injection stays armed until such a beat is
written. Only a partial I/O write over memory reads the store, so an error taken by any other
beat, or by a partial write whose line a holder returns dirty, has no effect. For example, on an
idle slice, INJECT.IO_BE followed by an IO_WRITE_PARTIAL of an uncached line sends the line to
memory with the enable of byte 0 of beat 0 inverted and both W beats poisoned, and logs
ERR_BUF_PAR with {slot, 0} in the address field and agent 31. The writer gets its COMP as usual,
and a later read of the line returns poison on both beats.

A write of 1 to INJECT.WQ_BE arms one error for the next write into the memory interface's write
queue that writes bit 0 of a byte-enable row. A write with data that takes a write-queue entry
writes its whole row, and a write that combines into a queued write writes only the bits of the
bytes it enables. The copy of the row is written with bit 0 inverted, so a combining write that
leaves byte 0 alone does not take the error. The injection stays armed until it is taken, and writing WQ_BE again while it is
armed leaves one error armed. A later combining write that enables byte 0 sets the bit in both
copies and so removes the error. For example, on an idle slice, INJECT.WQ_BE followed by a
VictimDirty sends the line to memory with its true byte enables and both W beats poisoned, and
logs ERR_BUF_PAR with {slot, 0} in the address field and agent 31, slot being the Victim's
tracker entry. A later read of the line returns poison on both beats.

A write of 1 to INJECT.COMMIT (MD only) arms one error for the next state that the memory
interface stores for a tracker entry, which is the next directory result of a lookup that
decides. That state is stored with data bits 0 and 1 of its metadata word inverted (the presence
bits of agents 0 and 1), which leaves its parity even and its syndrome nonzero. The injection
stays armed until a result is stored, and writing COMMIT again while it is armed leaves one error
armed. Only a data write of the transaction reads the state, so the error taken by a transaction
without one has no effect. For example, on an idle MD slice, INJECT.COMMIT followed by a
VictimDirty from the line's owner writes the line with the metadata word of state I and bits 0
and 1 inverted on AWUSER, and logs ERR_META with the line and agent 31. The next lookup that reads
the line's metadata from memory takes the broadcast flow.

A write of 1 to INJECT.PWT_META (MD only) arms one error for the next write that enters the
memory interface's pending-write table. That is the next data write or metadata writeback that
the memory interface accepts, whether it takes a new entry or combines into the queued write of
its line, and it enters the table in the cycle after its acceptance. Its metadata word is
stored with data bits 0 and 1 inverted, which leaves its parity even and its syndrome nonzero.
The injection stays armed until a write enters the table, and writing PWT_META again while it
is armed leaves one error armed. A later write that combines into the same entry before it
goes to AW stores its own word over the bad one and so removes the error. Otherwise the check
at AW finds the word uncorrectable, sends it as stored and logs ERR_META on source 21 with the
line and agent 31. SF keeps no metadata per write, and the bit has no effect there.

For example, on an idle MD slice, INJECT.PWT_META followed by a VictimDirty from the line's
owner writes the line with the metadata word of state I and bits 0 and 1 inverted on AWUSER
(0x000003 in place of 0x000000), and logs ERR_META on source 21 with the line and agent 31. The
next lookup that reads the line's metadata from memory finds the word uncorrectable, takes the
broadcast flow and logs ERR_META again, this time on source 2 with the line and its requester.
The metadata writeback of a miss that installs over a dirty directory-cache entry enters the
table as well and can take the error in the same way.

Errors and poison
-----------------

Poison travels per beat: from an RRESP error or a data buffer parity error, through the data
buffer, on DAT ``poison`` and on WUSER, and back from memory on RUSER. Poisoned data is
delivered, never dropped, and the agent decides what to do with it. Poison from memory (RUSER)
is not logged again.

The data buffer keeps one poison bit per slot and beat. The table gives what each event does to
it.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Poison of the beat
   * - The tracker allocates the slot to a new transaction
     - Cleared
   * - R beat written (memory read)
     - Set if RRESP is an error or RUSER bit 24 is set, else cleared
   * - WR_DATA or SNP_RESP_DATA beat with ``poison`` and any byte enabled
     - Set
   * - Clean beat with all 32 bytes enabled
     - Cleared
   * - Clean beat with some bytes enabled, or a write with none
     - Unchanged
   * - Write combining copies a newer write into an older one
     - As a write of the newer beat's poison with the newer byte enables
   * - A partial I/O write's byte enables fail their parity check
     - Set, on both beats of the slot

So a partial I/O write over a poisoned beat stays poisoned and goes to memory with WUSER set,
and a partial write into a slot whose previous transaction was poisoned is clean. The poison of
each W beat is that of the slot's beat when W reads it.

The register files of the control path carry check bits. The kind of check in each depends on
what its 64-bit row leaves free and on how the row is written.

.. list-table::
   :header-rows: 1
   :widths: 22 30 28 20

   * - Register file
     - Row
     - Check
     - Error source
   * - Park table
     - Request of a parked lookup (59 bits), one row per tracker entry
     - Five parity bits in the row
     - 15
   * - I/O byte-enable store
     - Byte enables of a slot's pulled beats (64 bits), one row per data buffer slot
     - Two parity bits per slot, in flops
     - 16
   * - Memory interface write queue
     - Byte enables of a queued write (64 bits), one row per write-queue entry
     - A second copy of every row, in a register file of its own
     - 17
   * - MD committed state, in the memory interface
     - State and presence vector that a tracker entry committed (18 bits), one row per entry
     - SECDED, the six check bits of the metadata code (see `Memory (AXI4)`_)
     - 18
   * - MD metadata table, state
     - Directory state that memory returned for a tracker entry's read (20 bits), one row per
       entry
     - Five parity bits in the row
     - 19
   * - MD metadata table, waiting requests
     - Request of a lookup that waits for its metadata (59 bits), one row per tracker entry
     - Five parity bits in the row
     - 20
   * - MD pending-write metadata, in the memory interface
     - Metadata word that a pending write carries on AWUSER (24 bits, check bits included),
       one row per pending-write table entry
     - SECDED, the metadata code itself
     - 21

SECDED over the park table's 59 bits needs eight check bits and the row has five to spare, so
the row carries five parity bits, in bits 63:59. They follow the same rule as in the metadata
table's rows below: column c of the row, parity bits included, belongs to parity group c modulo
five, and each group has even parity. An upset that flips a run of up to five adjacent bits of
the row, parity bits included, is therefore detected. The byte-enable store's row is full, so its two
parity bits per slot (one over each beat's 32 enables) are kept in flops beside it. A beat's
enables and their parity are written a cycle after the beat, because the write mask reaches
every column of the register file, and a read of the slot for its memory write waits while that
write is pending. Neither of these two needs correction, because the slice recovers from a detected
error in either without knowing the bad bit.

A parked lookup's row is checked when it is read for the replay. A row that fails the check is
not replayed. Its entry leaves the park table as if the lookup had committed, so the next
parked lookup of its set moves up, and the tracker, which still holds the request, issues the
lookup again. That lookup enters D0 as a new head: it parks at the tail of its set's list when
lookups of the set are parked, and is decided at once otherwise. It loses its place in age
order and nothing else, so the request is served and the directory is unchanged, and the error
is logged as corrected (ERR_DIR_CE).

In MD the metadata table keeps two more register files of 128 rows, one row per tracker entry,
and both carry parity. A state row holds the directory state that memory returned for the
entry's read, in the form the lookup uses: the 18-bit state, a bit that marks it uncorrectable
(an uncorrectable word or a read error) and a bit that marks a corrected word, 20 bits in all. A
waiting-request row holds the request of a lookup that waits for its metadata, the same 59 bits
as a park table row. Each row has five parity bits just above its data (bits 24:20 of a state
row, bits 63:59 of a waiting-request row). Column c of the row, parity bits included, belongs to
parity group c modulo five, and each group has even parity. Any five adjacent columns then hold
one bit of each group, so an upset of up to five adjacent bits is detected. The state row has
room for SECDED (six check bits over 20), but neither row is ever corrected, because the slice
recovers from a failed row without knowing the bad bit. Five groups detect the same upsets as in
the park table, and each group of a state row is only four data bits wide, so its check fits in
the D1 cycle ahead of a flop.

A state row is checked when a lookup reads it in D1 and decides from memory's state, which is
when the lookup misses the directory cache and the writeback queue and the entry's metadata has
arrived. A row that fails is taken as uncorrectable metadata. The lookup takes the broadcast
flow and, when it commits, logs ERR_META with its line and requester on source 19 (not on
source 2), and no ERR_DIR_CE. A lookup that parks after reading a failed row logs nothing until
its replay commits, and the replay reads the same row again. A lookup that enters D0 in the
cycle its metadata is stored takes the word as it is stored, without a check, and a later pass
of the same entry reads the stored row.

A waiting-request row is read for the replay of its lookup into D0, once the metadata has
arrived, and for a metadata-only read, which takes the line address from it. Both reads are
checked. The replay's check runs beside D0 and its result is registered, so a replay that fails
enters D0 and is dropped in D1, before it changes anything. It is not replayed. Its entry stays
in the metadata table with the metadata, counted as replayed, and the tracker, which still holds
the request, issues the lookup again. The reissued lookup finds that metadata and is decided
from it, as the replay would have been: it commits, or parks when its set has no way to give.
Nothing is read from memory again. A metadata-only read whose row fails is not issued. Its entry
stops waiting, and the tracker issues the lookup again. The reissued lookup decides from the
entry's metadata if some has arrived in the meantime (from a read still in flight), and
otherwise waits again with a new row and gets its metadata as a waiting head does (the
tracker's line read or a metadata-only read). In both cases the request is served and the directory is
unchanged, and ERR_DIR_CE is logged on source 20 with the tracker entry in the line address
field and agent 31. The dropped replay counts as a DIR_PASS, and so does the reissued lookup.

A provisional install that its metadata confirms reads neither of its rows, because the
confirmation needs only the word's check and state. An install whose state row or
waiting-request row took an injected error (INJECT.DMETA or INJECT.WAIT) is therefore never
confirmed. It replays, and the replay reads the rows and finds the error as above. A row that
fails without an injection goes unseen when its install is confirmed, which is harmless,
because nothing reads the row before the entry's next use writes it again.
The tracker takes one reissued lookup per cycle. When the park table drops a replay in the same
cycle, the metadata table holds its lookup back and, until that lookup has gone, presents no
replay to D0.

A partial I/O write's byte enables are checked as its row is read for the memory write. If
either half fails, the write still goes to memory with the byte enables as read, and the poison
of both of the slot's beats is set before W reads them, so both W beats carry WUSER. The line is
poisoned in memory rather than written with bytes the agent did not ask for, and its next
reader gets poison. The error is logged as ERR_BUF_PAR with {slot, beat} of the failing half
(beat 0 when both fail), and the writer gets its COMP as usual.

The write queue's byte enables cannot carry parity, because a write that combines into a
queued write sets its bytes through the row's write mask without reading the row. A second
register file therefore holds a copy of every row, written in the same cycles with the same
data and mask and read with the first for each W beat. If the two copies differ, the write still
goes to memory with the byte enables of the first copy, and both of its W beats carry WUSER,
whatever the poison of the slot. As for a partial I/O write, the line is poisoned in memory
rather than written with bytes the agents did not ask for, and its next reader gets poison. The
error is logged once per write as ERR_BUF_PAR with {slot, 0} in the address field and agent 31,
where slot is the data buffer slot the write is sent from (that of the oldest write combined into
it). The poison kept in the data buffer is not changed. A metadata-only write has no row and is
not checked.

In MD the memory interface keeps, for each tracker entry, the state that the entry's transaction
committed, which a data write of the transaction carries on AWUSER. The row holds the 24-bit
metadata word, check bits included, and is decoded when a data write reads it in the cycle after
the write is accepted. A single-bit error is corrected, the write carries the corrected word
with correct check bits, and ERR_DIR_CE is logged. A double-bit error is left as read, so memory
stores the word with its error. When the line's metadata is next read from memory, the lookup
finds it uncorrectable and takes the broadcast flow below. The write itself is logged as
ERR_META. Both logs carry the write's line and agent 31.

The word that a write carries on AWUSER then waits in the pending-write table until the write
goes to AW, and a metadata writeback of the directory cache waits there too. That row is the
word as it will be sent, already SECDED-coded, so it is checked with the same code when it is
read for AW. The row is read as its entry is taken for AW, and the word is decoded in the next
cycle and registered into the AW register, so every MD write reaches AW one cycle later than it
would without the check. A single-bit error is corrected, the write carries
the corrected word with correct check bits, and ERR_DIR_CE is logged. A double-bit error is left
as read. Memory then holds an uncorrectable word, and the line's next metadata read takes the
broadcast flow, as for the committed state. The write is logged as ERR_META. Both logs are on
source 21 and carry the write's line and agent 31. A word that the committed state's check has
already logged as uncorrectable is marked as such in its row, sent as read and not logged again,
so a double-bit error in the committed state gives one ERR_META (on source 18). Every read for
AW is checked, so a metadata writeback sent once more after an error response is checked and
logged again.

A double-bit directory error makes the holders of a line unknown. The transaction that found it
drops its speculative read, sends INV_WB to all 16 caching agents and grants nothing until all
16 have answered. Dirty data from an answer becomes the line's data and is written back,
otherwise memory is read after the last answer. The set stays degraded until reset, and every
later miss in it takes the same broadcast flow, because the lost entry's line may still be
cached. An Upgrade or Victim in this flow is answered as on an invalid line (UPG_FAIL, or
VIC_ACK without a pull) after all 16 answers and after any dirty answer is held by the memory
interface. In MD the same flow serves a state-supplying read with a read error or uncorrectable
metadata, and a lookup of a line in the holders-unknown table. That table holds 8 lines whose
metadata write failed twice. A line leaves it with the commit of its next broadcast
(*Coherence protocol*, section "Uncorrectable errors"). If a ninth line must be entered, the
table's sticky overflow flag is set (logged as ERR_META) and from then on, until reset, every
directory-cache miss broadcasts.

When requests meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Requests to one line
     - Served one at a time in the order they join the line's chain, which is the order the
       home accepts them (tracker allocation), except that an I/O write joins only once the
       same agent's preceding write has joined. Requests
       in one class queue keep their REQ order. The order between classes, and of a retried
       request against others, is the order of acceptance and is otherwise free
   * - Requests to different lines
     - Free, and they overlap
   * - A request and a Victim from the same agent for one line
     - Not allowed: the agent waits for VIC_ACK before asking for the line again
   * - A forward or INV_WB meeting a Victim (the agent's Victim is in flight)
     - The agent answers from its victim buffer. FWD_SHARED: it sends FWD_DATA S and answers the
       home with data if dirty, and the home then finds it a sharer and answers the Victim with
       VIC_ACK only. FWD_UNIQUE or INV_WB: it answers state I, and the Victim finds itself stale
       and gets VIC_ACK without a pull
   * - A request to a line being evicted (SF)
     - The request waits until the eviction has collected every answer and its dirty line, if
       any, is held by the memory interface, and is then served from I. If the line was dirty,
       the request's AXI read of it is issued after the eviction write's B
   * - A miss in a full set (SF)
     - It takes the way at once and the eviction runs beside it. It waits only when every way
       of the set belongs to a transaction in progress, when 16 evictions are in flight, or when
       no tracker entry is free for the eviction, and then only later misses of that set queue
       behind it. A line whose transaction is in progress is never evicted
   * - An eviction's INV_WB meeting the holder's Victim
     - Answered from the victim buffer (state I, data if dirty). The Victim is stale and gets
       VIC_ACK without a pull
   * - An INV meeting a Victim
     - The agent sends INV_ACK. The Victim is stale and gets VIC_ACK
   * - An Upgrade losing to another agent's ReadUnique or Upgrade
     - The agent gets INV first and acknowledges it, then UPG_FAIL. It reissues as ReadUnique
   * - A snoop meeting the agent's own read for that line
     - Cannot happen for a read that has been granted: the home sends no snoop for a line to an
       agent until that agent's COMP_ACK. A sharer with a ReadUnique in flight may get an INV
       first, acknowledges it and is later served from I
   * - I/O writes of one agent to one slice
     - Complete in ``io_seq`` order whatever order they arrive in. A write takes its place in
       its line's order only once the agent's preceding write has taken its own, and looks up
       the directory only once that write has committed, so no waits through line chains or
       the ways of a set can close on themselves. Each write hands its data to memory, lets its
       line's later requests go and sends COMP only after its predecessor has sent COMP
   * - ``io_seq``
     - Counted per I/O agent and per slice, from 0 after reset, one per IO_WRITE or
       IO_WRITE_PARTIAL to that slice, wrapping at 256. A retried write keeps its number.
       IO_READ does not use it. A write numbered ``IO_WRITE_WINDOW`` or more ahead of the agent's oldest write
       without COMP, or with the number of a write still in flight, is logged as ERR_PROTO and
       served without order
   * - I/O writes to different slices
     - Unordered. An agent that needs them in order waits for COMP of the first before issuing
       the second
   * - I/O reads
     - Unordered against the agent's own writes, also to the same line, because the home cannot
       tell whether a read was sent before a write that has not arrived. An agent that needs a
       read to see its write waits for that write's COMP
   * - Full tracker pool
     - RETRY_ACK, then CREDIT_GRANT in round-robin order. Victims, the writes of each I/O agent
       and evictions have entries no other pool can take
   * - Class queue full
     - Cannot happen: the fabric holds no credit for it
   * - Two errors of one class in one cycle
     - The lower source is logged, OVERFLOW is set and the count adds two
   * - An error and a clearing write on one edge
     - The error is logged and counted after the clear
   * - APB writes during traffic
     - Take effect at the end of their access phase and disturb nothing in flight.
       IRQ_ENABLE changes ``home_irq`` two cycles after the access phase of the write.
       MD_ENABLE set during traffic only starts the REQ credits, which it can do at any time
   * - Data channel, AXI channels, data buffer ports
     - Shared by all transactions. Order between transactions is free, and no transaction waits
       for an unrelated one except through credits and the memory slave's backpressure

Reset
-----

There is one clock and one reset domain. ``rst_n`` is asynchronous and active low. The block
enters reset as soon as ``rst_n`` falls and leaves it on the second rising edge of ``clk`` after
``rst_n`` rises (a two-flop synchronizer). The first cycle after reset is the cycle that follows
that edge.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Ports
     - In reset
   * - REQ, RSP, DAT credit returns
     - Low. No credit is handed out
   * - SNP, RSP, DAT, retry valid
     - Low
   * - Inbound valids and credit pulses
     - Ignored. Credits the fabric gives during reset are lost
   * - ``arvalid``, ``awvalid``, ``wvalid``
     - Low
   * - ``rready``, ``bready``
     - Low
   * - ``home_apb_pready``, ``home_apb_pslverr``, ``home_apb_prdata``
     - Low (zero)
   * - ``home_irq``
     - Low

No port accepts a transfer during reset. Reset clears every tracker entry, credit counter,
queue, log, counter and register, and CONTROL.MD_ENABLE. After reset:

* An APB transfer may be set up in the first cycle after reset and completes without a wait
  state. A transfer in its access phase when reset came waits, and completes as a fresh one
  after it.
* RSP and DAT credits are handed out at once.
* The directory pipeline sweeps every row to invalid, 256 cycles in SF and 64 in MD, and then
  sets STATUS.INIT_DONE. REQ credits follow in SF. In MD software must first zero memory (data
  and metadata), because the slice cannot tell old metadata from new, and then set
  CONTROL.MD_ENABLE.

The port values in the table hold at every clock edge in reset, the first one included, and no
clock is needed to reach them. Every flop behind the synchronizer has an asynchronous clear that
acts on the level of the synchronized reset as soon as ``rst_n`` falls, so a flop that drives a
port or decides whether a port accepts a transfer must not rely on a synchronous reset. The
bound checkers and the top-level testbench's port monitors check the table from the first clock
edge of reset on. The testbench drops ``rst_n`` before that edge.

Simulation needs one accommodation. A two-state simulator started from random flop values, as
in the random-initial-state tests, can begin with the synchronized reset already at 0. The flops
model their clear with a falling-edge event, so none of them would fire, and they would keep
their random values until their first clock edge, where the checks sample them. The simulation
model of ``wf_rst_sync`` therefore holds its output high until ``rst_n`` is first seen low, which
turns the first assertion into a falling edge for every flop, as a four-state simulator's drop
from X to 0 does. The synthesized synchronizer has no such term. We chose this over starting the
checks one edge later, because a later start would let a port flop with only a synchronous reset
pass, and in silicon such a flop could offer a transfer at the first clock edge of reset.

Outstanding transactions and cached ownership cannot survive a reset of one side alone. A reset
of the slice must therefore also reset its AXI slave (so no R or B from before the reset
arrives), its fabric port (credits in both directions and messages in flight) and the coherence
state of every agent. A slice reset without them is not supported: a response from before it
could match an entry allocated after it.

Configuration
-------------

The tables that scale with the number of entries take their sizes from ``wf_cfg_pkg``, and
``wf_pkg`` derives every width from them. The file list picks the package, so the RTL is the same
at every size. ``rtl/wf_sf.f`` and ``rtl/wf_md.f`` read ``rtl/wf_cfg_pkg.sv``, the full size that
the rest of this document describes. ``rtl/cfg/wf_sf_small.f`` and ``rtl/cfg/wf_md_small.f`` read
``rtl/cfg/wf_cfg_small_pkg.sv``, a small configuration that we use to take the large units
through layout. It is not a product: the performance figures above hold at the full size only.

.. list-table::
   :header-rows: 1
   :widths: 20 52 14 14

   * - Parameter
     - Sets
     - Full
     - Small
   * - ``TRK_ENTRIES``
     - Tracker entries, and with them the data buffer slots, park table, snoop records and the
       register files kept per entry
     - 128
     - 16
   * - ``RSV_VICTIM``
     - Entries reserved for Victims
     - 4
     - 2
   * - ``RSV_IO``
     - Entries reserved for each I/O agent
     - 8
     - 2
   * - ``RSV_EVICT``
     - Entries reserved for evictions
     - 4
     - 2
   * - ``IO_WRITE_WINDOW``
     - I/O writes an I/O agent may have in flight to the slice, and with them the places per
       agent of the I/O write order
     - 8
     - 2
   * - ``READ_SLOTS``
     - Reads in flight
     - 64
     - 8
   * - ``MEM_WQ_ENTRIES``
     - Data writes still holding their data in the slice
     - 16
     - 4
   * - ``MEM_WR_PENDING``
     - Data writes from acceptance to B
     - 64
     - 8
   * - ``EVICT_SLOTS``
     - SF evictions in flight, and with them the eviction placeholders of the pending-write table
     - 16
     - 4
   * - ``MD_WB_ENTRIES``
     - MD metadata writebacks in flight
     - 64
     - 8

The derived sizes change the ports and registers as follows.

.. list-table::
   :header-rows: 1
   :widths: 36 36 14 14

   * - Size
     - Derived as
     - Full
     - Small
   * - Shared tracker entries
     - ``TRK_ENTRIES - RSV_VICTIM - 2 * RSV_IO - RSV_EVICT``
     - 104
     - 8
   * - Tracker ID (``home_txn`` of SNP, RSP and DAT, and the ``txn`` of WR_DATA)
     - log2 of ``TRK_ENTRIES`` bits
     - 7
     - 4
   * - Pending-write table
     - ``MEM_WR_PENDING`` plus ``EVICT_SLOTS`` (SF) or ``MD_WB_ENTRIES`` (MD)
     - 80, 128
     - 12, 16
   * - AXI IDs (``arid``, ``rid``, ``awid``, ``bid``)
     - log2 of the larger of ``READ_SLOTS`` and the larger pending-write table, rounded up
     - 7
     - 4
   * - STATUS.ACTIVE
     - Tracker ID plus one bit, from bit 8 upward
     - 15:8
     - 12:8

The directory geometry, the fabric queues and credits, the snoop queues, the atomics operand
table (which has room signalling of its own) and the holders-unknown table do not change. The register files keep their macros at the small size and use their low
rows.

A configuration must keep the rules below. Each is an elaboration-time ``$error`` in ``wf_home``,
which stops slang, Yosys and Verilator (the simulation builds take ``-Werror-USERERROR``).

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Rule
     - Reason
   * - ``TRK_ENTRIES`` is a power of two from 8 to 128
     - The data buffer splits a slot into row and bank bits, the park table and the staged picks
       take entries in groups of eight, the register files hold 128 rows, and a tracker ID must
       leave the top bit of an agent's ``txn`` clear
   * - ``RSV_VICTIM + 2 * RSV_IO + RSV_EVICT`` is below ``TRK_ENTRIES``
     - Coherent requests have no reserve and need at least one shared entry
   * - ``RSV_VICTIM`` and ``RSV_IO`` are at least 1
     - Victims and each I/O agent have entries that no other pool can take
   * - ``RSV_EVICT`` is at least 2
     - The tracker holds two entries ready for evictions
   * - ``RSV_IO`` is at least ``IO_WRITE_WINDOW``
     - An I/O agent's writes in flight must fit in its reserve, or its oldest write can be
       retried while its later writes hold every entry it may use and wait for it
   * - ``READ_SLOTS`` is from 2 to ``TRK_ENTRIES``
     - Every read belongs to a tracker entry
   * - ``MEM_WQ_ENTRIES`` is from 2 to ``MEM_WR_PENDING`` and at most 64
     - A write that holds data also awaits its B, and the byte enables sit in a 64-row register
       file
   * - The larger pending-write table has at most 128 entries
     - Its MD metadata sits in a 128-row register file
   * - ``EVICT_SLOTS`` is from 2 to ``TRK_ENTRIES``
     - D2 and D3 can each start an eviction in one cycle, and each eviction lends a tracker
       entry's data buffer slot
   * - ``MD_WB_ENTRIES`` is above 4
     - Four entries are kept free for the lookups in D0 to D3
