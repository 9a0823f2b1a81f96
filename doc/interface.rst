Pavlodar-HN interface
=====================

The home node of one slice has one clock, one synchronous active-low reset,
four message channels to the agents (REQ and RSP in, FWD, RSP and DATA out,
and DATA in), an AXI4 master to memory, an AXI4 slave for I/O masters, APB
registers and one interrupt. Message structures, enums and register offsets
are defined in ``rtl/pvh_pkg.sv``. A packed structure puts its first field
in the most significant bits.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full build
     - Reduced build
     - Meaning
   * - AGENTS
     - 16
     - 4
     - caching agents, ids 0 to AGENTS-1 (1 to 16, or 64)
   * - TRACKERS
     - 64
     - 16
     - trackers and data-buffer slots
   * - SETS
     - 128
     - 16
     - directory-cache sets (8 ways each)
   * - AXI_READS, AXI_WRITES
     - 64, 64
     - 16, 16
     - memory reads and writes in flight

Message fields have the same width in every build. An agent id is 6 bits
and a target vector 64 bits, and the bits of agents above the build's
AGENTS are zero. The directory entry stays 25 bits in every build.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - i_clk
     - in
     - 1
     - clock, 575 MHz
   * - i_rst_n
     - in
     - 1
     - synchronous reset, active low
   * - i_req_valid, o_req_ready, i_req
     - in, out, in
     - 1, 1, req_msg_t
     - REQ channel, agent to home
   * - o_req_crd
     - out
     - [AGENTS-1:0]
     - one REQ credit to each agent whose bit is set
   * - o_fwd_valid, i_fwd_ready, o_fwd
     - out, in, out
     - 1, 1, fwd_msg_t
     - FWD channel, home to agents
   * - i_fwd_crd
     - in
     - [AGENTS-1:0]
     - one FWD credit from each agent whose bit is set
   * - o_rsp_out_valid, i_rsp_out_ready, o_rsp_out
     - out, in, out
     - 1, 1, rsp_msg_t
     - RSP out channel, home to agent
   * - i_rsp_out_crd
     - in
     - [AGENTS-1:0]
     - RSP out credits from the agents
   * - i_rsp_in_valid, o_rsp_in_ready, i_rsp_in
     - in, out, in
     - 1, 1, rsp_msg_t
     - RSP in channel, agent to home
   * - o_rsp_in_crd
     - out
     - [AGENTS-1:0]
     - RSP in credits to the agents
   * - o_dat_out_valid, i_dat_out_ready, o_dat_out
     - out, in, out
     - 1, 1, dat_msg_t
     - DATA out channel, one 256-bit beat a transfer
   * - i_dat_out_crd
     - in
     - [AGENTS-1:0]
     - DATA out credits from the agents, one a beat
   * - i_dat_in_valid, o_dat_in_ready, i_dat_in
     - in, out, in
     - 1, 1, dat_msg_t
     - DATA in channel, one beat a transfer
   * - o_dat_in_crd
     - out
     - [AGENTS-1:0]
     - DATA in credits to the agents, one a beat
   * - o_m_aw*, i_m_awready
     - 
     - id 8, addr 48, len 8, size 3, burst 2
     - AXI4 master write address
   * - o_m_w*, i_m_wready
     - 
     - data 256, strb 32, last, user 1
     - AXI4 master write data, WUSER is poison
   * - i_m_b*, o_m_bready
     - 
     - id 8, resp 2
     - AXI4 master write response
   * - o_m_ar*, i_m_arready
     - 
     - id 8, addr 48, len 8, size 3, burst 2
     - AXI4 master read address
   * - i_m_r*, o_m_rready
     - 
     - id 8, data 256, resp 2, last, user 1
     - AXI4 master read data, RUSER is poison
   * - i_s_aw*, o_s_awready
     - 
     - id 4, addr 48, len 8, size 3, burst 2
     - AXI4 slave write address
   * - i_s_w*, o_s_wready
     - 
     - data 256, strb 32, last
     - AXI4 slave write data
   * - o_s_b*, i_s_bready
     - 
     - id 4, resp 2
     - AXI4 slave write response
   * - i_s_ar*, o_s_arready
     - 
     - id 4, addr 48, len 8, size 3, burst 2
     - AXI4 slave read address
   * - o_s_r*, i_s_rready
     - 
     - id 4, data 256, resp 2, last
     - AXI4 slave read data
   * - i_psel, i_penable, i_pwrite, i_paddr, i_pwdata
     - in
     - 1, 1, 1, 12, 32
     - APB request
   * - o_prdata, o_pready, o_pslverr
     - out
     - 32, 1, 1
     - APB response
   * - o_irq
     - out
     - 1
     - interrupt, level, active high

Reset and enable
----------------

While i_rst_n is low every valid, ready and credit output is low, no port
accepts a transfer, and every tracker, credit counter, queue and register
returns to its reset value. i_rst_n must be held low for at least two
cycles, at power-up and at every later reset. A reset discards every
transaction in flight, so the agents, the memory, the I/O masters and the
APB master must be reset with the home, and the carve-out must be swept
again before enable.

The valid, ready and credit outputs are gated with i_rst_n itself, so they
are low from the cycle in which reset is asserted, and at power-up before the
first clock edge. The gate's timing from i_rst_n to these outputs is checked
for setup only, so a neighbour may see them low already at the edge that
launches the reset. The transfers of that edge are then lost on one side,
which the reset of both sides discards. o_prdata, o_pslverr and o_irq take their reset values at
the first clock edge of the reset, and the other outputs (payloads) at the
second.

In the first cycle after reset the inbound ready outputs (o_req_ready,
o_rsp_in_ready, o_dat_in_ready, o_s_awready, o_s_wready, o_s_arready) are
low, and they stay low, with no inbound credit granted, until software sets
CTRL.ENABLE. The memory master's RREADY and BREADY go high one cycle after
reset ends. BREADY stays high, and RREADY goes low only as the memory master
section states. APB works from the first cycle after reset: an
access whose setup phase falls in that cycle completes in its access phase
with no wait state.

Software brings the home up in this order: write DIR_BASE, DIR_BLOCKS,
SLICE, HASH0 to HASH2 and, if wanted, RESERVE, AGE_LIMIT, TIMEOUT and
SCRUB_RATE. Write CTRL.SWEEP, wait for STATUS.SWEEP_DONE, then set
CTRL.ENABLE (with CTRL.SCRUB if wanted). Changing DIR_BASE, DIR_BLOCKS,
SLICE or the HASH masks while enabled is not allowed. RESERVE may be written
while enabled. A claim in the cycle after the write may still follow the old
value, and from then on a raised reservation is met as trackers free and no
new claim breaks it. ENABLE may be cleared
only while no transaction is in flight. The agents then keep their credits,
and setting ENABLE again grants none.

Message channels
----------------

Each channel is valid/ready: a transfer happens in a cycle where both are
high, and valid with its payload stays until it does. On top of that every
transfer needs a credit.

Inbound (REQ, RSP in, DATA in), the home grants credits with o_*_crd, one
credit per set bit per cycle. When ENABLE is set it grants 4 REQ, 4 RSP in
and 4 DATA in credits to every agent, over consecutive cycles. A REQ credit
comes back when the request leaves its source queue (allocated or retried),
and RSP in and DATA in credits come back when the message arrives. The
home's inbound ready is high whenever it is enabled and out of reset, so RSP
in always sinks. o_dat_in_ready alone may also go low when the home is
enabled, while the data buffer's queues for DATA in beats are nearly full,
and a DATA in transfer then waits as on any valid/ready channel. The hold
waits on no other channel, so FWD, RSP out, DATA out credits or ready,
the memory master's AW and W and the I/O slave's R and B may all be held
without lengthening it. The design description states how long it can
last (Data buffer). A transfer
from an agent with no credit left is a protocol error: it is logged and
dropped, and its credit is not returned.

Outbound (FWD, RSP out, DATA out), the home's credit counters reset to zero
and the agents grant credits with i_*_crd pulses. An agent may have at most
15 credits of one channel that the home has not used. A FWD message takes one
credit of every agent in its target vector, an RSP out message one RSP out
credit and a DATA out beat one DATA out credit. The home asserts valid only
while every target holds a credit, and the receiver may still hold ready
low. A multicast whose targets do not all hold credits is split: the home
sends it now to those that do and later to the rest, and nothing else waits
behind it.

A line is two 256-bit beats, beat 0 holding bytes 0 to 31. The home sends
beat 0 then beat 1 of a line, usually back to back, but beats of different
lines may interleave, and every beat names its transaction and beat index.
An agent may send the two WB_DATA beats of a line in either order, and the
home holds the tracker until both have arrived.

No channel keeps order between two messages, not even from one sender to one
receiver. Where an order matters the protocol waits for an answer.

REQ messages (req_msg_t)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - op
     - 3
     - req_op_e: GETS, GET_INSTR, GETX, UPGRADE, PUTX, EJECT, ATOMIC
   * - src
     - 6
     - requesting agent
   * - txn
     - 8
     - the agent's transaction id, echoed in every answer
   * - addr
     - 42
     - line address PA[47:6]
   * - qos
     - 2
     - class 0, 1 or 2 (3 is taken as 2), for retry and grants
   * - granted
     - 1
     - resent with a CRD_GRANT of its class
   * - amo
     - 3
     - amo_op_e for ATOMIC: ADD, SWAP, CAS, SMIN, SMAX, UMIN, UMAX
   * - dword
     - 3
     - ATOMIC: the 64-bit little-endian word of the line it acts on

FWD messages (fwd_msg_t)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - op
     - 3
     - fwd_op_e: FWD_GETS, FWD_GET_INSTR, FWD_GETX, INV, RECALL
   * - targets
     - 64
     - every agent the message goes to
   * - to_home
     - 1
     - replies and data go to the home, not to the requester
   * - requester
     - 6
     - the agent that gets the data or acks (when to_home is 0)
   * - txn
     - 8
     - the requester's transaction id
   * - trk
     - 6
     - the home tracker, named in every reply
   * - addr
     - 42
     - line address

RSP messages (rsp_msg_t)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - op
     - 4
     - rsp_op_e, below
   * - src
     - 6
     - sending agent (zero from the home)
   * - dst
     - 6
     - receiving agent (zero toward the home)
   * - txn
     - 8
     - the requester's transaction id
   * - trk
     - 6
     - home tracker
   * - qos
     - 2
     - CRD_GRANT: the class granted
   * - amo
     - 1
     - CRD_GRANT: the grant is for a retried ATOMIC only
   * - acks
     - 6
     - UPG_ACK: invalidation acks the requester must collect

.. list-table:: RSP opcodes
   :header-rows: 1
   :widths: 18 22 60

   * - Opcode
     - Direction
     - Use
   * - RETRY
     - home to agent
     - the request got no tracker, wait for a CRD_GRANT of its class
   * - CRD_GRANT
     - home to agent
     - one resend of a retried request of class qos (amo 1: an ATOMIC)
   * - DBID
     - home to agent
     - send the PUTX data or the atomic operand, with this trk
   * - WB_ACK
     - home to agent
     - the PUTX or EJECT is finished and no data is wanted
   * - UPG_ACK
     - home to agent
     - the UPGRADE is granted, collect acks then hold M
   * - ERROR
     - home to agent
     - the request was refused (bad address, request from the owner)
   * - ACCEPTS, PUTS, EJECT, PUTX
     - agent to home
     - owner reply to FWD_GETS, FWD_GET_INSTR or a to_home forward
   * - INV_ACK
     - agent to home or agent
     - answer to INV, to the home when to_home is 1, else to the requester
   * - RECALL_ACK, RECALL_DATA
     - agent to home
     - answer to RECALL, RECALL_DATA when the agent held M
   * - COMP_ACK
     - agent to home
     - the requester has everything it needs

DATA messages (dat_msg_t)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - op
     - 3
     - dat_op_e: DATA_S, DATA_E, ATOMIC_RESULT, WB_DATA, OPERAND,
       OWNER_DATA, DATA_STASH
   * - src, dst
     - 6, 6
     - sender and receiver, zero for the home
   * - txn
     - 8
     - the requester's transaction id
   * - trk
     - 6
     - home tracker
   * - addr
     - 42
     - DATA_STASH: line address PA[47:6] of the stashed line, zero
       otherwise
   * - acks
     - 6
     - DATA_E: invalidation acks to collect, zero otherwise
   * - dirty
     - 1
     - OWNER_DATA: the requester must hold the line in M
   * - beat
     - 1
     - 0 for bytes 0 to 31, 1 for bytes 32 to 63
   * - poison
     - 1
     - the beat's data is not to be consumed
   * - data
     - 256
     - the beat

WB_DATA carries write-back or owner data to the home (two beats). OPERAND is
one beat: bits [63:0] hold the operand (the addend, the swap value, the CAS
new value, or the min or max operand) and bits [127:64] the CAS compare
value. ATOMIC_RESULT is one beat (beat 0) with the old 64-bit value in bits
[63:0]. OWNER_DATA and an INV_ACK to the requester go from agent to agent
and never pass the home's ports.

The home fills addr on both beats of DATA_STASH only, because a stash is
the one DATA message that no request of the target's names. A requester
finds the line of its DATA_S, DATA_E or ATOMIC_RESULT through txn, so the
home sends addr zero on those. Agents send zero on WB_DATA, OPERAND and
OWNER_DATA. The home ignores addr on DATA in, and a non-zero value there
is neither an error nor counted.

Addresses
---------

Line L of this slice is PA[47:9]. A line belongs to this slice when PA[8:6]
equals SLICE XOR {^(L & HASH2), ^(L & HASH1), ^(L & HASH0)}. Its entry sits
in memory at DIR_BASE + L × 4 and its data at byte L × 64 of the slice's
memory. A request is a bad address when its line belongs to another slice,
when L / 16 is not below DIR_BLOCKS, or when L × 64 lies inside the
carve-out [DIR_BASE, DIR_BASE + DIR_BLOCKS × 64). A bad address gets ERROR
(or SLVERR on the I/O port), changes nothing and logs a protocol error.

Agent rules
-----------

Every agent follows these rules. The testbench agents implement them, and a
violation is reported by the home as a protocol error where it can see one.

1. An agent sends no new request for a line while a request or an eviction
   for that line is outstanding (a retried request is outstanding).
2. It answers every FWD, INV and RECALL in every state, without waiting for
   its own requests.
3. It resends a retried request only with a CRD_GRANT of that class, and it
   uses every grant it gets. A grant may arrive before its RETRY, and the
   agent keeps it until a retried request of that class exists. An
   atomic-only grant (amo 1) is used for a retried ATOMIC only. A retried
   ATOMIC is resent only with an atomic-only grant. A retried request is
   never given up.
4. It sinks RSP and DATA unconditionally.
5. After sending PUTX or EJECT it no longer reads or writes the line. It keeps
   the data only to answer a forward or RECALL.
6. It sends COMP_ACK, with the trk it was given, once it has its data (or
   UPG_ACK, or ATOMIC_RESULT) and every invalidation ack it was told to
   expect. Acks may arrive before the data.
7. It accepts data (DATA_E, or OWNER_DATA) in answer to an UPGRADE.

A request from the recorded owner for its own line (other than ATOMIC), or a
reply that its tracker does not expect, is a protocol error: it is logged, a
request gets ERROR, and the entry is unchanged.

Transactions seen from outside
------------------------------

The tables give what the requester and the other agents see for each
directory state. The state of a line is not visible at the ports, but the
tests can derive it from the history of the line.

.. list-table:: Requests
   :header-rows: 1
   :widths: 16 10 36 38

   * - Request
     - Entry
     - To the requester
     - To other agents
   * - GETS
     - I
     - DATA_E, acks 0, hold E
     - none
   * - GET_INSTR
     - I
     - DATA_S, hold S
     - none
   * - GETS, GET_INSTR
     - S
     - DATA_S, hold S
     - none
   * - GETS, GET_INSTR
     - P(o)
     - OWNER_DATA from o (dirty 0), hold S
     - o gets FWD_GETS (FWD_GET_INSTR), keeps S or drops the line, replies
       to the home
   * - GETX
     - I
     - DATA_E, acks 0
     - none
   * - GETX from any agent, UPGRADE from a non-sharer
     - S
     - DATA_E with acks n, then n INV_ACK
     - every other sharer gets INV (requester named), sends INV_ACK to the
       requester
   * - UPGRADE from a sharer
     - S
     - UPG_ACK with acks n, then n INV_ACK, hold M
     - as above
   * - GETX, UPGRADE
     - P(o)
     - OWNER_DATA from o, dirty when o held M, hold M if dirty
     - o gets FWD_GETX, sends its data and invalidates, no reply to the home
   * - PUTX from the owner
     - P
     - DBID, then the agent sends two WB_DATA beats with that trk
     - none
   * - EJECT from the owner
     - P
     - WB_ACK
     - none
   * - PUTX, EJECT from a non-owner
     - any
     - WB_ACK, no data is sent
     - none
   * - ATOMIC
     - any
     - exactly one DBID (after any recovery of the line), the agent sends
       one OPERAND, later ATOMIC_RESULT, the line ends I
     - sharers get INV and the owner RECALL (the requester too if it holds
       the line), all answering the home

A requester holding E may store without telling the home. After a GETX or
UPGRADE the requester holds E (clean data) or M (dirty owner data, or
UPG_ACK) and may store. Every one of these ends with COMP_ACK, except PUTX,
EJECT and the answer to a bad request.

.. list-table:: Owner answers to forwards
   :header-rows: 1
   :widths: 22 22 56

   * - Forward
     - Owner state
     - Answer
   * - FWD_GETS, FWD_GET_INSTR
     - E
     - OWNER_DATA (dirty 0) to the requester, ACCEPTS to the home, keep S
   * - 
     - M
     - OWNER_DATA (dirty 0) to the requester, PUTS and two WB_DATA beats to
       the home, keep S
   * - 
     - E, EJECT outstanding
     - OWNER_DATA to the requester, EJECT to the home, keep nothing
   * - 
     - M, PUTX outstanding
     - OWNER_DATA to the requester, PUTX and two WB_DATA beats to the home,
       keep nothing
   * - FWD_GETS with to_home
     - any of the above
     - two WB_DATA beats to the home in all, in place of OWNER_DATA, with
       the same reply
   * - FWD_GETX
     - E or M, evicting or not
     - OWNER_DATA (dirty 1 if M) to the requester, invalidate, no reply
   * - INV
     - any
     - invalidate (the line may be absent), INV_ACK
   * - RECALL
     - any
     - invalidate, RECALL_DATA and two WB_DATA beats if M, else RECALL_ACK

An owner's eviction that crosses a forward is answered with WB_ACK once the
forward's transaction is done, because it is no longer the owner.

Replies that break the agent rules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A reply or data beat that names a tracker which does not wait for it, by
kind or by source, is dropped and logged as one PROTOCOL error. The tracker
goes on waiting for the reply it expects, so a reply that never comes shows
only as a TIMEOUT record.

An agent answering a forward sends WB_DATA only with a reply that carries
data (PUTS, PUTX or RECALL_DATA). The exception is the FWD_GETS with
to_home of an I/O read, which brings data with every reply. When a clean
reply (ACCEPTS, EJECT or RECALL_ACK) comes from an agent after one or both
beats of its WB_DATA for that tracker, or in the cycle of the second, the home
cannot tell which of the two is wrong. It then keeps the data and takes the
reply as the one that carries data, ACCEPTS as PUTS, EJECT as PUTX and
RECALL_ACK as RECALL_DATA. One PROTOCOL error is logged with the line
address, the tracker waits for the other beat if it has not come yet, and
the operation ends exactly as after the reply that it is taken as. A clean
reply in the same cycle as the first beat is taken as clean, and that beat
counts as one that comes after the reply. When the reply leaves the
tracker waiting for no data (it is the last reply due, no other reply of
the phase carried data, and the forward is not an I/O read's), each of the
two beats is dropped and logged as above (two PROTOCOL errors), and the
operation ends as after the clean reply. For example, an atomic whose
recalled owner sends RECALL_ACK with its first beat acts on the line read
from memory.

After FWD_GETS or FWD_GET_INSTR the line is written to memory and the entry
resolves to S{o, r} after ACCEPTS and to S{r} after EJECT. The requester
sees nothing of this. It has its OWNER_DATA, sends COMP_ACK and completes as
usual, and the tracker completes once the memory write is handed to the
memory master. For example, an owner in M that answers FWD_GETS with one
WB_DATA beat, then ACCEPTS, then the second beat leaves memory holding its
dirty data and the line shared by itself and the requester, so a later GETX
from a third agent gets DATA_E with 2 acks. After a RECALL the data is used
as RECALL_DATA's would be. It is written back by a flush or a recovery,
fills the bytes that a partial I/O write leaves, is the old value of an
atomic, and is discarded by a full-line I/O write or an invalidate.

Home operations
~~~~~~~~~~~~~~~

The I/O port and the maintenance engine start operations with the home as
requester. Their INV and RECALL name the home (to_home 1), and an I/O read
of a line in P sends FWD_GETS with to_home. A flush leaves every line of its
range in I with any dirty data written to memory, and an invalidate leaves
them in I with dirty data discarded. An atomic acts on the line after its
owner has been recalled and every sharer invalidated, and the line ends in
I. An atomic from the owner itself is served the same way: the owner gets a
RECALL for its own line while its ATOMIC is outstanding.

A request that finds its line in need of recovery (an uncorrectable entry,
PS with no operation in progress, or the recover bit) waits while every
agent gets a RECALL to the home and the line is written I, and is then
served from I like any other. An ATOMIC gets its DBID only from that second
look-up, so the requester sees one DBID and sends one OPERAND, and the
RECALL may reach the requester while its ATOMIC is outstanding.

Atomic results: ADD writes old + operand (modulo 2^64), SWAP writes the
operand, CAS writes the new value only when old equals the compare value,
SMIN, SMAX, UMIN and UMAX write the signed or unsigned minimum or maximum of
old and the operand. ATOMIC_RESULT returns the old value. If the beat that
holds the dword, or the OPERAND, was poisoned the line is not changed and
the result beat is poisoned. The other beat keeps its poison. A line
recalled dirty is still written to memory, unchanged and with WUSER set on
each poisoned beat, while a line read from memory is not written again.

Retry, credit grants and reservations
-------------------------------------

pvh_req_in takes one request a cycle from the heads of the AGENTS source queues
and the internal I/O and RAS sources. An ordinary request (not PUTX or
EJECT, not granted) gets a tracker or an immediate RETRY, so no queue ever
waits for trackers. A class may take a tracker only when the trackers left
after it cover the unused reservations of the write-back pool and of the
other classes (RESERVE, defaults 2 for write-backs, 1 for class 1, 1 for
class 2, none for class 0). A write-back beyond its pool's reservation
follows the same rule, so it leaves the unused reservations of classes 1
and 2 free. Atomics are capped at 8 in flight by the operand
store, and an atomic beyond that is retried.

Retries are counted per source and class, and separately per source for
atomics. A tracker that frees goes first to a write-back waiting at a queue
head, then to a due I/O or RAS operation (below), then to a CRD_GRANT, and
only then to a new request. Grants go to the oldest waiting source of the
highest class that has one, with atomic-only grants after the classes,
except that a source that has waited more than AGE_LIMIT cycles wins over
every class. A grant reserves a tracker for the resend (and for an
atomic-only grant an operand entry too), so a granted request is never
retried. A resend marked granted for which no grant is
outstanding is handled as a new request and logged as a protocol error.
The design description states how long a retried source can wait for its
grant (Request intake, Grant bound).

PUTX and EJECT are never retried. A write-back waits at the head of its
source queue only while the write-back pool and the shared trackers are all
busy, so it can hold up the requests behind it from the same agent. I/O and
RAS operations never get RETRY. They wait (the I/O port holds its ready
low) and are capped at 16 and 2 trackers. An operation that has waited
while 4 × AGENTS CRD_GRANTs were sent is due. From the next cycle, while it
is below its cap, no grant takes a shared tracker until the operation has
one, and it goes ahead of every new request and granted resend. A class 1
or 2 grant that the class's own reservation covers still goes. When the I/O
port and RAS both have an operation due, the I/O operation goes first. The
design description states how long each can wait (Request intake, Grant
bound).

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Meeting point
     - Outcome
   * - Two requests for one line, from any sources
     - Served one at a time in tracker allocation order. Each sees the entry
       left by the one before and starts only after the previous one's
       COMP_ACK (or last write) is in. Which of two agents' requests is
       allocated first is free.
   * - A request and a home operation (I/O, flush, invalidate, recovery) on
       one line
     - Allocation order, as above.
   * - The owner's PUTX or EJECT and another agent's request on the line
     - If the request is allocated first, the owner answers its forward and
       the eviction gets WB_ACK. If the eviction is first, the line goes to I
       and the request reads memory after the write-back has reached it.
   * - UPGRADE from a sharer and GETX or UPGRADE from another
     - The first allocated wins. The other finds itself no longer a sharer
       and gets data (DATA_E or OWNER_DATA), never UPG_ACK.
   * - Requests for different lines of one directory block or one set
     - Independent. Their passes go one at a time in an order that is free.
       A block evicted while a tracker holds one of its lines changes
       nothing seen outside.
   * - Two requests from one agent for one line
     - Not allowed (rule 1). They are served in order, and a request from
       the recorded owner gets ERROR.
   * - Trackers exhausted
     - RETRY, then a CRD_GRANT when a tracker of the class frees, as above.
   * - RETRY and CRD_GRANT to one agent
     - Either may arrive first.
   * - Operand store exhausted
     - ATOMIC retried, later an atomic-only grant.
   * - Write-back pool and shared trackers all busy
     - PUTX or EJECT waits at its queue head, and takes the next freed
       tracker ahead of any grant.
   * - Outbound credits exhausted
     - The message waits for the credit. Messages to other agents are not
       held behind it, and a multicast goes out in parts.
   * - Inbound credits exhausted
     - The agent must wait. A transfer without a credit is dropped and
       logged.
   * - Two writes, or two reads, with one AXI ID
     - Take effect in AW or AR handshake order, a write only once all its
       beats are in. B and R responses come in that order. A read and a
       write with one ID are ordered as transfers with different IDs.
   * - I/O transfers with different IDs
     - Free, except that operations on one line take effect in handshake
       order. An AW and an AR accepted in the same cycle are in a free order.
   * - I/O port at its cap of 16 trackers
     - The next operation waits, and AWREADY or ARREADY may go low.
   * - Memory accesses to one 64-byte address
     - A read waits for an older write's B, and a write waits for an older
       read's last beat and an older write's B. Different addresses are free.
   * - Error events in one cycle
     - All are counted, and the lowest source is logged as the first.
   * - MAINT_CMD written while busy
     - Ignored.

Memory master
-------------

Every transfer is one 64-byte line or directory block: AxLEN 1, AxSIZE 5 (32
bytes), AxBURST INCR, address aligned to 64 bytes. Line reads and writes use
AxID {2'b00, tracker}, directory-block fills and writes use {2'b01, index}.
Line writes carry WSTRB from the slot's valid bytes (a partial I/O write is
strobed) and WUSER set on a poisoned beat. Directory writes are whole blocks
for victims and the sweep, and strobed per entry for posted writes. Read
data of different IDs may come in any order and with beats interleaved.
RUSER or an error RRESP marks the data poisoned, and an error BRESP logs a
memory error. BREADY is high except in reset. RREADY is low in reset and
while the data buffer's queues for read beats are nearly full, so read data
may wait with RVALID high. As for DATA in, this hold waits on no other
channel. W carries the
lines in AW order and may lead its AW, as AXI4 allows.

A GETS, GET_INSTR or GETX to a line whose directory block is not in the
directory cache, or is being fetched for another request, may issue its
line read while the block is fetched, before the entry is known. The read
is a line read of the request's tracker like any other, so it waits for
the B of an older write to its address, and a younger write to the address
waits for its last beat. If the entry then shows an owner, needs recovery,
or names the requester as owner (the request gets ERROR), the read's data
is dropped and reaches neither an agent nor memory. Otherwise it is the
data that the requester gets, and no second read of the line is issued for
the request. The request is looked up again only after the read's last
beat, so its tracker never completes with the read outstanding, and a
look-up after a recovery may read ahead once more. A memory error on such
a read is logged exactly as on any line read, as one POISON event from the
memory master at the read's last beat, whether the data is then used or
dropped. Used data reaches the requester with its poison. For example, a
GETX to a cold line that agent 3 holds in M issues the line read and the
block read together, the read's data is dropped once the block shows P(3),
and the requester gets agent 3's OWNER_DATA after FWD_GETX.

I/O slave port
--------------

Each AXI transfer is at most one line and becomes one line operation. A
legal transfer has AxSIZE 5, AxBURST INCR and AxLEN 0 or 1, and a two-beat
transfer starts at the line's first beat (address bit 5 zero). Any other
transfer, which includes every transfer that crosses a line boundary, is
answered with SLVERR (one R beat per requested beat, or one B), does nothing
and logs a protocol error. A bad address is answered the same way.

A read returns the coherent bytes of the line: from memory, or from the
owner after FWD_GETS with to_home, in which case dirty data is also written
back. A poisoned line is returned with SLVERR. A write of the whole line
(two beats, all 64 strobes set) invalidates every cached copy and discards
the owner's data. Any other write recalls the owner, merges its strobed
bytes over the owner's dirty data (or writes memory with strobes when nobody
held the line dirty) and leaves the line in I. A single beat at an address
with bits [4:0] nonzero has its strobes below that offset ignored. Writes
take effect in order per AWID, and B and R responses come in order per ID.

Registers
---------

Registers are 32 bits at the byte offsets below. Reserved bits read zero and
ignore writes, and writes to read-only registers are ignored. An access to
an unmapped offset gets PSLVERR and has no effect. Line addresses are
PA[47:6]: the LO register holds PA[37:6] and the HI register PA[47:38] in
bits [9:0].

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x5048_0100
     - block identifier
   * - 0x004
     - CTRL
     - RW
     - 0
     - [0] ENABLE, [1] SWEEP (write 1 starts the sweep, reads 0),
       [2] SCRUB
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] SWEEP_BUSY, [1] SWEEP_DONE (set when a sweep ends, cleared when
       one starts), [2] ENABLED, [3] MAINT_BUSY
   * - 0x00C
     - DIR_BASE_LO
     - RW
     - 0
     - [31:6] DIR_BASE[31:6], [5:0] read zero
   * - 0x010
     - DIR_BASE_HI
     - RW
     - 0
     - [15:0] DIR_BASE[47:32]
   * - 0x014
     - DIR_BLOCKS
     - RW
     - 0
     - [31:0] directory blocks in the carve-out
   * - 0x018
     - RESERVE
     - RW
     - 0x0001_0102
     - [3:0] write-back pool (2), [11:8] class 1 (1), [19:16] class 2 (1).
       The three fields must add up to less than TRACKERS.
   * - 0x01C
     - AGE_LIMIT
     - RW
     - 256
     - [15:0] cycles a waiting source waits before it wins over every
       class. A write takes effect one cycle late. The grant chosen in the
       first cycle after the write still uses the old limit, and grants from
       the second cycle on use the new one.
   * - 0x020
     - TIMEOUT
     - RW
     - 0
     - [15:0] tracker timeout in units of 256 cycles, 0 disables. A
       tracker is logged once per allocation. Its wait counts from its
       allocation, whatever TIMEOUT was then.
   * - 0x024
     - SLICE
     - RW
     - 0
     - [2:0] this slice's number
   * - 0x028, 0x02C
     - HASH0_LO, HI
     - RW
     - 0
     - mask over L for PA[6]: LO [31:0] is L[31:0], HI [6:0] is L[38:32]
   * - 0x030, 0x034
     - HASH1_LO, HI
     - RW
     - 0
     - mask for PA[7], same layout
   * - 0x038, 0x03C
     - HASH2_LO, HI
     - RW
     - 0
     - mask for PA[8], same layout
   * - 0x040
     - ERR_STATUS
     - W1C
     - 0
     - [6:0] one bit per err_type_e, set by an event of that type
   * - 0x044
     - ERR_IRQ_EN
     - RW
     - 0
     - [6:0] interrupt enable per error type
   * - 0x048
     - ERR_FIRST
     - RO, W1C
     - 0
     - [2:0] KIND of the first error (RO), [8] VALID (W1C, clears OVF
       too), [9] OVF, an error was not recorded while VALID was set (W1C)
   * - 0x04C, 0x050
     - ERR_ADDR_LO, HI
     - RO
     - 0
     - line address (PA[47:6]) of the first error, or the AXI address
       over 64 for a MEMORY error and for the memory master's POISON
       event on a directory-block read
   * - 0x054
     - ERR_INFO
     - RO
     - 0
     - [15:0] syndrome, or opcode and phase, of the first error
   * - 0x058
     - ERR_LOST
     - RW
     - 0
     - [31:0] saturating count of errors not recorded in ERR_FIRST, any
       write clears it
   * - 0x060 + 4t
     - ERR_COUNT0 to 6
     - RW
     - 0
     - [31:0] saturating count of errors of type t, any write clears it
   * - 0x080
     - MAINT_CMD
     - RW
     - 0
     - [0] OP (0 flush, 1 invalidate), [1] RANGE, [31] GO on write and
       BUSY on read
   * - 0x084, 0x088
     - MAINT_ADDR_LO, HI
     - RW
     - 0
     - line address, or the first line of a range
   * - 0x08C, 0x090
     - MAINT_END_LO, HI
     - RW
     - 0
     - last line of a range, inclusive
   * - 0x094
     - SCRUB_RATE
     - RW
     - 1024
     - [15:0] cycles between scrub passes (at least 2)

The error types are CORRECTED (0), UNCORR (1), FATAL (2), POISON (3), MEMORY
(4), PROTOCOL (5) and TIMEOUT (6). ERR_STATUS bits are cleared by writing
one, and an event in the same cycle as the clearing write sets its bit
again. o_irq is the OR of the ERR_STATUS bits whose ERR_IRQ_EN bit is set,
registered, so it follows a change of either register one cycle later. The
first error is kept until software clears ERR_FIRST.VALID.

Every error event is counted in ERR_COUNT of its type, even where the unit
that found it drops or delays its details. A memory read with RUSER set or
an error RRESP on either beat is one POISON event. A directory-block read so
marked adds one POISON event for each poisoned beat, from the directory
memory, with the line of the beat's first entry as its address. An event reaches ERR_STATUS,
ERR_COUNT, ERR_FIRST and ERR_LOST two cycles after the unit reports it, and
a write to one of these registers acts before the events of its cycle, so an
event in the cycle of a clear is counted again. ERR_FIRST records the
details of at most one event a cycle, the one from the lowest unit, and only
while VALID is clear. The units from the lowest are the request intake, the
trackers, the directory cache, the transition table, the directory memory,
the memory master, the data buffer, the atomics and the I/O port. Every
other event adds one to ERR_LOST and, if VALID is
set or being set, sets OVF. When a unit reports an event's details a cycle
or more after its count, ERR_LOST counts the event at first and steps back
when ERR_FIRST records it, and it never goes below zero. So, once no details
are in flight, the ERR_COUNT registers add up to ERR_LOST plus the events
that ERR_FIRST recorded, counted from the last clear of all of them. For
example, three events in one cycle with VALID clear record the lowest unit's
event, set OVF and add two to ERR_LOST.

An uncorrectable directory entry is one UNCORR event, however often it is
read before its recovery. The first read that finds it (a fill of its
block, a request for any entry of its word, or a scrub pass) counts it and
leaves the entry in S with all sharers and the recover bit, so every later
read finds a legal entry that is due for recovery and counts nothing, unless
the tracker that holds the line then writes its final entry over it. A way
whose two tag copies are both uncorrectable is dropped and counted as
exactly one FATAL event, and neither copy adds an UNCORR event.

ERR_INFO of a TIMEOUT record holds the tracker's operation in [15:12]
(GETS 0, GET_INSTR 1, GETX 2, UPGRADE 3, PUTX 4, EJECT 5, ATOMIC 6, I/O read
7, I/O full-line write 8, I/O partial write 9, flush 10, invalidate 11,
recovery 12), the phase in [11:8], zero in [7:6] and the tracker id in
[5:0]. The phase is the first of the following that the tracker still
waits for when its timeout expires. For example, a GETS whose memory read
has not returned reports phase 6, because COMP_ACK comes first in the list.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Phase
     - The tracker waits for
   * - 0
     - its chain predecessor on the line to complete
   * - 1
     - a pass it has requested to enter the pipeline
   * - 2
     - a pass of its own that is still in the pipeline
   * - 3
     - a parked pass to be woken (fill, way or buffer credit)
   * - 4
     - the owner reply or the acks that resolve its operation
   * - 5
     - its look-up after a recovery
   * - 6
     - COMP_ACK from the requester
   * - 7
     - the line's data in its slot, for an operation that reads the line
       (memory read or owner data), or the line read ahead that a GETS,
       GET_INSTR or GETX waits for after its directory block is installed
   * - 8
     - the atomic operand
   * - 9
     - the atomic result
   * - 10
     - its memory write, including the data beats of a PUTX or PUTS, to be
       handed to the memory master
   * - 11
     - a forward or response that has not been sent
   * - 12
     - the I/O port to take its result
   * - 14
     - its stash, DATA_STASH not yet sent or the target's reply not yet in
   * - 13
     - nothing listed above, so it is about to complete

A PROTOCOL record that names an agent (a transfer without a credit, a
resent request without its grant, an unexpected reply or an unexpected DATA
in beat) holds the agent's 6-bit id in ERR_INFO[11:6].

Writing MAINT_CMD with GO set while MAINT_BUSY is clear starts an operation.
Without RANGE it flushes or invalidates the line in MAINT_ADDR. With RANGE
it walks every line index from that of MAINT_ADDR to that of MAINT_END of
this slice, rebuilding PA[8:6] from SLICE and the HASH masks. MAINT_BUSY
clears when the last line's operation has completed. A range whose end lies
below its start does nothing. A line that is a bad address (Addresses) is
skipped and logged as one PROTOCOL error, alone or inside a range.

Stashing
--------

A stashing write is an I/O write that also names an agent whose L2 should
receive the line. Both full-line and partial writes may stash. The hint is
advisory, so memory is written exactly as for the same write without the
hint, the B response is the same, and the copy the agent receives is clean.

.. list-table:: Stash hint on the I/O slave
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - i_s_awuser
     - in
     - 7
     - [6] STASH, [5:0] TARGET, sampled with AW

With STASH clear, TARGET is ignored and the write is an ordinary I/O write.
TARGET is 6 bits wide, like every agent id.
A transfer that gets SLVERR (an illegal transfer or a bad address) does
nothing, so its hint is neither sent nor counted.

Operation
~~~~~~~~~

With STASH set, the write runs as an ordinary I/O write until the home holds
the new line: the sharers are invalidated, the owner is recalled, and a
partial write merges its strobed bytes over the owner's dirty data. The
write's final pass then records the target as owner, P(target), where it
would otherwise write I, and the line goes to the target as DATA_STASH. The
target answers STASH_KEPT once it holds the line in E, or STASH_DROPPED,
after which the home writes the entry I. The final pass is the look-up for
a line in I, and otherwise the pass that follows the last INV_ACK,
RECALL_ACK or RECALL_DATA. DATA_STASH therefore leaves only once every other
copy is gone, which matters when the target was itself a sharer or the
owner.

A partial write that stashes needs the whole line for the copy. When the
owner returned dirty data, the copy is the merged line, which is also what
memory gets. Otherwise the final pass reads the line from memory into the
slot, and the written bytes win over the read ones. The memory write still
carries only the written bytes and their strobes, exactly as without the
hint, so the read serves the copy alone. The read and the write may reach
memory in either order and give the same copy.

The home sends nothing, and counts the stash as dropped, in these cases:

* STASH_CTRL.ENABLE is clear.
* TARGET is not an agent of this build (TARGET ≥ AGENTS).
* The STASH_MASK bit of TARGET is clear.
* The line is poisoned: a partial write merged over dirty data with a
  poisoned beat that the write does not replace in full, or the memory read
  for the copy returned poison or an error response.

None of these is an error. The first three are decided by the final pass
from the register values of that cycle, and the pass writes I as without
the hint. A poisoned line is found when DATA_STASH would be sent, after the
final pass has written P(target), so a second pass writes I as after
STASH_DROPPED. A poisoned or failed read is logged as POISON like any other
read, and the memory write is not affected by it.

The write's B response comes once every copy is gone and its memory write
has been handed to the memory master, as without the hint, and never waits
for the memory read for the copy, DATA_STASH or the target's reply. The next
write of the same AWID does not wait for them either. The tracker alone
waits. It completes only after the target's reply (after STASH_DROPPED, also
after the pass that writes I) and after its memory write data has been
handed to the memory master, whichever comes last, on both paths. Until then
the line stays serialized behind it, so no forward of a later request
reaches the target ahead of the stashed line. The tracker counts against the
I/O port's cap of 16 until it completes.

.. list-table:: Stashing writes by entry state
   :header-rows: 1
   :widths: 12 10 28 22 28

   * - Entry
     - Write
     - Before DATA_STASH
     - Memory gets
     - Target gets
   * - I
     - full
     - nothing
     - the written line
     - the written line
   * - I
     - partial
     - memory read
     - the written bytes, strobed
     - the read line with the written bytes over it
   * - S
     - full
     - INV to every sharer (the target too), INV_ACK from each
     - the written line
     - the written line
   * - S
     - partial
     - as above, then memory read
     - the written bytes, strobed
     - the read line with the written bytes over it
   * - P(o), o in E
     - full
     - RECALL to o, RECALL_ACK
     - the written line
     - the written line
   * - P(o), o in E
     - partial
     - RECALL to o, RECALL_ACK, memory read
     - the written bytes, strobed
     - the read line with the written bytes over it
   * - P(o), o in M
     - full
     - RECALL to o, RECALL_DATA and two WB_DATA beats, discarded
     - the written line
     - the written line
   * - P(o), o in M
     - partial
     - RECALL to o, RECALL_DATA and two WB_DATA beats
     - o's line with the written bytes over it, all 64 bytes
     - the same line

The owner o may be the target itself. It is recalled like any owner and
gets the line back in DATA_STASH. After STASH_KEPT the entry is P(target),
and after STASH_DROPPED, or a stash the home did not send, it is I.

Messages
~~~~~~~~

.. list-table:: Stashing opcodes
   :header-rows: 1
   :widths: 18 14 16 52

   * - Opcode
     - Channel
     - Encoding
     - Use
   * - DATA_STASH
     - DATA out
     - dat_op_e 6
     - the line to the target, two beats, one DATA out credit each
   * - STASH_KEPT
     - RSP in
     - rsp_op_e 14
     - answer to DATA_STASH, the target holds the line in E
   * - STASH_DROPPED
     - RSP in
     - rsp_op_e 15
     - answer to DATA_STASH, the target did not take the line

DATA_STASH has src 0, dst the target, txn 0, trk the home tracker, addr
the written line, acks 0, dirty 0 and poison 0 on both beats. The target
takes the line from addr and pairs the two beats by trk. The reply has src
the target, dst 0, txn 0 and the trk of the DATA_STASH. A STASH_KEPT or
STASH_DROPPED that names a tracker which does not wait for a stash reply
from that agent is dropped and logged as one PROTOCOL error, like any
unexpected reply.

Every agent that can receive DATA_STASH follows one more rule beside those
in Agent rules:

8. It answers every DATA_STASH with exactly one STASH_KEPT or STASH_DROPPED,
   after both beats. It drops the stash whenever a request or an eviction
   for the line is outstanding (a retried request too), and it may drop one
   for any other reason, such as no room or low priority. It sinks
   DATA_STASH unconditionally like all data. An agent that keeps the stash
   holds the line in E when it sends STASH_KEPT, and may then store to it,
   evict it or send an ATOMIC for it as usual.

The rule is needed because an agent that kept a stash while its own GETS
or GETX was outstanding would be the recorded owner when its request is
served, and the request would get ERROR.

Where a stash meets other requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Meeting point
     - Outcome
   * - A request from the target for the line while the stash is in flight
     - The request is outstanding when DATA_STASH arrives, so the target
       drops the stash. The request waits behind the stash tracker and is
       then served from I. A request from the target allocated before the
       write is served first, and the write then invalidates or recalls
       the target like any other holder.
   * - A request from another agent, allocated after the write
     - Waits in the chain behind the stash tracker. It finds P(target)
       after STASH_KEPT, so the target gets the forward with the line
       already installed, or I after STASH_DROPPED.
   * - The target evicting
     - An eviction that is outstanding when DATA_STASH arrives makes the
       target drop the stash. If the write recalled the line from the
       target, the eviction later gets WB_ACK as from a non-owner. An
       eviction of a kept line waits behind the stash tracker and is then
       served as the owner's.
   * - A flush, an invalidate or a recovery of the line
     - Allocation order. One allocated after the write waits for the stash
       tracker and then finds P(target) or I, so after STASH_KEPT the target
       gets the RECALL. One allocated first runs first. No INV or RECALL of
       another operation reaches the target while its stash is in flight.
   * - Another I/O write or read of the line
     - Handshake order, as for any I/O transfers on one line. A later
       write, stashing or not, recalls a kept line from the target.
   * - Two stashing writes with one AWID
     - The second is allocated once the first has its B, which may be
       before the first's stash reply, and it then waits in the line's chain
       if both are for the same line.
   * - The target holds no DATA out credit
     - DATA_STASH waits for it, like any data. Messages to other agents are
       not held behind it.
   * - STASH_CTRL or STASH_MASK written while stashes are in flight
     - For a register write between the stashing write's AW handshake and
       its DATA_STASH, or its count in STASH_DROPPED when none is sent,
       either value may apply. A stash already sent goes on.
   * - Reset in mid-stash
     - The stash is discarded with every other transaction, STASH_CTRL
       returns to stashing off and both counters to zero. The agents are
       reset with the home, so no reply from before the reset arrives.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0A0
     - STASH_CTRL
     - RW
     - 0
     - [0] ENABLE, stashes may be sent
   * - 0x0A4
     - STASH_MASK
     - RW
     - 0x0000_FFFF
     - [31:0] one bit per agent for agents 0 to 31, a stash to an agent
       whose bit is clear is not sent
   * - 0x0A8
     - STASH_MASK_HI
     - RW
     - 0
     - [31:0] the same for agents 32 to 63
   * - 0x0B0
     - STASH_KEPT
     - RW
     - 0
     - [31:0] saturating count of STASH_KEPT replies, any write clears it
   * - 0x0B4
     - STASH_DROPPED
     - RW
     - 0
     - [31:0] saturating count of STASH_DROPPED replies and of stashes the
       home did not send, any write clears it

A build of up to 16 agents keeps mask bits [15:0] of STASH_MASK, and the
64-agent build keeps every bit of both registers and resets them all to 1.
Bits that a build does not keep read zero and ignore writes. In a reduced
build the mask bits of absent agents below 16 are kept but have no effect,
because a target beyond AGENTS is refused first.
STASH_KEPT counts a reply when it arrives. STASH_DROPPED counts a reply
when it arrives, a refused hint at the final pass and a poisoned line when
DATA_STASH is cancelled. A write to a counter acts before the events of its
cycle, as for ERR_COUNT. Every accepted write with STASH set is counted
exactly once, so once no stash is in flight and neither counter has
saturated, STASH_KEPT plus STASH_DROPPED equals the number of such writes
since both were last cleared.

A tracker that still waits for its stash, meaning DATA_STASH not yet sent or
no reply yet, reports phase 14 in a TIMEOUT record, with the operation of
its write (8 or 9). Phase 14 is checked after phase 12 and before phase 13,
so it shows only when nothing else is outstanding. As for every timeout,
the tracker keeps waiting.

Coarse sharer vector
--------------------

The build with AGENTS = 64 keeps the 25-bit directory entry and reads each
of its 16 sharer bits as a group of 4 consecutive agents, so bit g stands
for agents 4g to 4g + 3. The owner is still recorded exactly. Builds of 16
or fewer agents are precise and behave as described above. The mode comes
with the build, and no register selects it.

At the ports the coarse mode changes only which agents get INV and what an
UPGRADE is answered with. Once a group is marked, every agent of the group
counts as a sharer, whether it holds the line or not, and agents without the
line answer INV with INV_ACK as always.

.. list-table:: Requests that differ in the coarse build
   :header-rows: 1
   :widths: 20 10 34 36

   * - Request
     - Entry
     - To the requester
     - To other agents
   * - GET_INSTR
     - I
     - DATA_S, hold S (the requester's group is marked)
     - none
   * - GETS, GET_INSTR
     - S
     - DATA_S, hold S (the requester's group is marked)
     - none
   * - GETX, UPGRADE from any agent
     - S
     - DATA_E with acks n, then n INV_ACK, hold E
     - every agent of every marked group except the requester gets INV
       (requester named), n is their number
   * - ATOMIC
     - S
     - as in the precise build
     - every agent of every marked group gets INV to the home, the
       requester included
   * - I/O write, flush, invalidate
     - S
     - as in the precise build
     - every agent of every marked group gets INV to the home

GETS to a line in I still gets DATA_E and leaves the line in P(req), and
everything about a line in P or PS is as in the precise build, because the
owner is exact. After FWD_GETS or FWD_GET_INSTR the line ends with the
groups of the owner (if it kept S) and of the requester marked. Recovery of
an uncorrectable entry sends RECALL to all 64 agents.

Every UPGRADE to a line in S is served as a GETX, with the line read from
memory, so the coarse build never sends UPG_ACK. A group bit can be set
again after the requester lost its copy, so the bit does not tell whether
the requester still holds the line. For example, agents 1 and 2 share the
line (group 0 marked) and both send UPGRADE. Agent 1 wins and invalidates
agent 2, agent 9 reads the line through agent 1 and the line ends with
groups 0 and 2 marked. Agent 2's UPGRADE then finds its group marked,
although agent 2 holds nothing, and gets DATA_E with 7 acks (agents 0, 1, 3
and 8 to 11). An agent that
still holds S when DATA_E arrives takes the data in place of its copy.

The ack count in DATA_E goes up to 63 (a GETX to a line with all 16 groups
marked). A home operation can wait for 64 acks. It waits for a reply from
every agent it sent INV or RECALL to, so no count limits it.

Groups take in agents that have no part in the line, so an INV can reach an
agent in any state. This includes an agent that holds the line in E and
waits for the WB_ACK of its EJECT, because the EJECT was served and a member
of its group then read the line. The agent invalidates, sends INV_ACK and
ends its EJECT when WB_ACK comes (rule 2 and rule 5 above).
