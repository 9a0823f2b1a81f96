Pavlodar-HN design
==================

Pavlodar-HN is the directory home node of one address slice of a 16-cluster
coherent SoC. The chip places eight identical instances, and each one owns
the lines whose slice hash selects it. Every core cluster has a private L2
that runs MESI, and the home keeps one directory entry per line in a
carve-out of the slice's own memory. A 1,024-block directory cache holds the
entries of 16,384 lines on die. Agents reach the home over four message
channels, memory sits behind a 256-bit AXI4 master, I/O masters come in on a
256-bit AXI4 slave, and software programs the home over APB. There is one
clock (575 MHz, 1.739 ns) and one synchronous active-low reset, so nothing
crosses a clock domain.

What is seen at the ports and registers, including the agent rules and the
outcome of every collision, is specified in the interface specification.
This document explains how the block works inside.

.. code-block:: text

   agents: REQ in --> pvh_req_in --> pvh_tt (64 trackers, CAM, chains) <-- RSP in
            ^  RETRY, CRD_GRANT        |  passes             ^ events
            |                          v                     |
   RSP out <+     pvh_dcache D0 - D1 - D2 - D3 (pvh_proto) --+
   FWD out <+-- pvh_fwd <------------------------------------+
   DATA out <-- pvh_data (64 line slots) <-- DATA in         +--> pvh_dmem --+
                   |  ^                                      |               v
                   v  |                                      +--------> pvh_axim == AXI4 master
   AXI4 slave == pvh_iocoh --> tracker requests     pvh_atomic beside pvh_data
   APB == pvh_ras (registers, error log, IRQ, maintenance, scrubber)

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - Unit
     - Role
     - Main structures
   * - pvh_req_in
     - Per-source request queues, inbound credits, tracker allocation,
       RETRY and CRD_GRANT, reservations and caps
     - a queue of 4 and the inbound credits per agent (pvh_req_in_src),
       reservation counters (pvh_req_in_pool), retry counts per source and
       class and age-ordered wait queues (pvh_req_in_wait)
   * - pvh_tt
     - 64 trackers: allocation, line CAM, wait chains, needs and sticky
       events, pass scheduling, reply checking, timeouts
     - tracker state, lines and request fields in flops, chain links, one
       registered pass candidate
   * - pvh_dcache
     - 8-way, 128-set directory-block cache and the D0..D3 pipeline, PLRU,
       pending and protected ways, parking
     - two SECDED tag copies in 1R1W RAMs, 16 single-port data banks with
       the ways skewed across them, each with a one-entry write buffer,
       flags in flops
   * - pvh_proto
     - The transition table, evaluated in D3
     - combinational table and action encoder
   * - pvh_dmem
     - Block fills with SECDED, victim write-backs, posted entry writes
       merged per block, boot sweep
     - 8-block write buffer shared by dirty victims and posted entry
       writes and handed out as credits, block CAM for fill ordering
   * - pvh_fwd
     - FWD and RSP out with per-target credits, multicast split by target
     - job tables indexed by tracker, each with its candidate pick
       (pvh_fwd_pick)
   * - pvh_data
     - 64 line slots (slot = tracker), byte merge, poison, send and write
       jobs, cut-through of memory data
     - two 1R1W banks, one per beat, SECDED per 64 bits
   * - pvh_axim
     - AXI4 master with 64 reads and 64 writes in flight and same-address
       ordering
     - read side (pvh_axim_rd) with the read table and AR pick register,
       write side (pvh_axim_wr) with the write slots and the write-data
       FIFO, hazard CAMs in both
   * - pvh_atomic
     - 64-bit add, swap, CAS, signed and unsigned min and max
     - operand store for 8 atomics, two-stage ALU
   * - pvh_iocoh
     - AXI4 slave, one line operation per transfer, order per ID
     - op table with an age matrix, W queue; B, the read engine and the R
       queue in pvh_iocoh_resp
   * - pvh_ras
     - APB registers, error log and counters, interrupt, flush and
       invalidate, scrubber, sweep and enable
     - APB decode, read mux, error log and counters; configuration
       registers (pvh_ras_regs), maintenance sequencer with the recovery
       queue (pvh_ras_maint), scrubber (pvh_ras_scrub)

Addresses and the directory entry
---------------------------------

Agents and the I/O port send full addresses, and messages carry the 42-bit
line address PA[47:6]. The chip's slice hash folds upper bits into PA[8:6],
so within one slice the 39-bit index L = PA[47:9] names a line uniquely and
the home drops PA[8:6] for its own tables. Memory is slice-local, so line L
sits at byte address L × 64. Every tracker still keeps the full line
address, because every message to an agent must name the full address.
Operations that the home starts itself (range flushes and scrub recovery)
only know L, so they rebuild PA[8:6] from the SLICE and HASH registers with
the same hash that selects the slice (``rebuild_line`` in the package).

The entry of line L is the 32-bit word at DIR_BASE + L × 4, so a 64-byte
directory block B = L[38:4] holds 16 consecutive lines. In the directory
cache a block is two 256-bit words (word L[3], entry L[2:0]). The set is
B[6:0] and the remaining 28 bits are the tag.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - state
     - [1:0]
     - I 0, S 1, P 2, PS 3
   * - owner
     - [7:2]
     - the agent holding E or M (P and PS)
   * - sharers
     - [23:8]
     - S: every agent that may hold the line. PS: the requester waiting for
       the owner's data, or zero when the home is the requester
   * - recover
     - [24]
     - rebuilt after an uncorrectable error, broadcast recovery still due
   * - check_n
     - [31:25]
     - SECDED check bits, stored inverted

The check bits are an odd-weight SECDED code over the 25 entry bits, stored
inverted so that unswept memory (all zeros) decodes as uncorrectable rather
than as a valid I entry. Fields that a state does not use are zero. The
sharer vector is a superset, because agents drop S lines silently. The
owner is 6 bits in every build, like every agent id, and in a build of up
to 16 agents sharer bit i stands for agent i. In the 64-agent build bit g
stands for agents 4g to 4g + 3 (see Coarse sharer vector).

Protocol
--------

The home serializes each line. At most one tracker is active on a line, and
later requests for it wait in a chain in allocation order. A requester sends
COMP_ACK once it has its data (or UPG_ACK, or ATOMIC_RESULT) and every
invalidation ack it was told to expect, and the tracker frees only after
that, so no forward or invalidation of the next transaction can overtake the
data of the previous one. The event set and the directory states follow the
reference thesis on the MESI protocol for PS-NUCA chip multiprocessors with
private L2 caches (Appendix B, events of the directory cache, and Appendix
C, Tables 7 and 8). We keep its I, S, P and PS states, its GET_INSTR, GETS
and GETX requests, its ACCEPTS, PUTS, EJECT and PUTX owner replies and its
write-back from a non-owner, and add UPGRADE, atomics, I/O operations and
the error states. Its directory-side states for blocks in flight between
memory and the directory cache are replaced by our pending ways.

Each row below is one LOOKUP pass. The next state is written by that pass,
except that PS is resolved by a second (RESOLVE) pass once the owner has
replied. The tracker completes when all its needs are met and its last pass
has left D3.

.. list-table:: Agent requests
   :header-rows: 1
   :widths: 14 22 40 12 12

   * - State
     - Request
     - Actions
     - Next
     - Needs
   * - I
     - GETS
     - memory read, DATA_E (acks 0)
     - P(req)
     - COMP_ACK
   * - I
     - GET_INSTR
     - memory read, DATA_S
     - S{req}
     - COMP_ACK
   * - I
     - GETX, UPGRADE
     - memory read, DATA_E (acks 0)
     - P(req)
     - COMP_ACK
   * - S
     - GETS, GET_INSTR
     - memory read, DATA_S
     - S + req
     - COMP_ACK
   * - S
     - GETX from any agent, UPGRADE from a non-sharer
     - INV to the sharers but req (acks to req), memory read, DATA_E with
       the ack count
     - P(req)
     - COMP_ACK
   * - S
     - UPGRADE from a sharer
     - INV to the other sharers, UPG_ACK with the ack count
     - P(req)
     - COMP_ACK
   * - P(o)
     - GETS, GET_INSTR
     - FWD_GETS or FWD_GET_INSTR to o, which sends its data to req
     - PS(o, {req})
     - owner reply, COMP_ACK
   * - P(o)
     - GETX, UPGRADE
     - FWD_GETX to o, which sends its data (with the dirty flag) to req
     - P(req)
     - COMP_ACK
   * - P(o)
     - PUTX from o
     - DBID, write the slot to memory once both beats are in
     - I
     - memory write
   * - P(o)
     - EJECT from o
     - WB_ACK
     - I
     - none
   * - any
     - PUTX or EJECT from a non-owner
     - WB_ACK, no data taken
     - unchanged
     - none
   * - P(o)
     - GETS, GET_INSTR, GETX or UPGRADE from o
     - ERROR, protocol error logged
     - unchanged
     - none
   * - any
     - ATOMIC
     - DBID for the operand, then as in the home operations below
     - I
     - see below

.. list-table:: RESOLVE of PS(o, {r})
   :header-rows: 1

   * - Owner reply
     - Owner keeps
     - Next
     - Memory
   * - ACCEPTS
     - S (clean)
     - S{o, r}
     - none
   * - PUTS and two data beats
     - S (was dirty)
     - S{o, r}
     - slot written
   * - EJECT
     - nothing (was evicting clean)
     - S{r}
     - none
   * - PUTX and two data beats
     - nothing (was evicting dirty)
     - S{r}
     - slot written

Only FWD_GETS, FWD_GET_INSTR and forwards with the home as requester get an
owner reply. The owner replies on RSP, never on REQ, so a tracker that waits
for an owner never waits behind that owner's own eviction. FWD_GETX is
answered with data to the requester alone. An owner whose PUTX or EJECT is
still queued answers the forward all the same, and its eviction later finds
it is no longer the owner and gets WB_ACK. This covers a PUTX crossing a
forwarded GETX or GETS. An UPGRADE that finds its requester already removed
by an invalidation is served as a GETX, so the agent gets data.

Home operations use trackers with the home as requester. Their INV and
RECALL are acknowledged to the home, and RECALL works in every agent state.

.. list-table:: Home operations
   :header-rows: 1
   :widths: 18 34 34 14

   * - Operation
     - I or S
     - P(o)
     - Final
   * - I/O read
     - memory read into the slot
     - FWD_GETS to o with the home as requester, o's data to the slot,
       PUTS or PUTX data also written back
     - unchanged, S{o} or I
   * - I/O full-line write
     - INV the sharers, write memory
     - RECALL o, its data discarded
     - I
   * - I/O partial write
     - INV the sharers, strobed write
     - RECALL o, strobed bytes merged over its dirty data, line written
     - I
   * - Atomic
     - INV the sharers (the requester too), memory read, ALU, line written,
       ATOMIC_RESULT with the old value
     - RECALL o (o may be the requester), o's dirty data or memory, then as
       on the left
     - I
   * - Flush
     - INV the sharers
     - RECALL o, dirty data written back
     - I
   * - Invalidate
     - INV the sharers
     - RECALL o, dirty data discarded
     - I
   * - Recovery
     - RECALL to every agent, dirty data written back
     - same
     - I

A lookup that finds PS without a tracker, an entry with the recover bit, or
an uncorrectable entry first runs the recovery. The entry becomes S with
every sharer bit of the build and recover set, RECALL goes to every agent,
and once every reply is in a RECOVER pass writes I and the original request
looks up again. The recovery's own look-up sends nothing to the requester.
Before the second look-up the tracker empties its slot and forgets the
recalled data and its memory write, so an ATOMIC gets its one DBID from the
second look-up and its ALU waits for the line that this look-up reads.

An I/O write cannot give up its slot in the same way, because the I/O port
copies the write's data into the slot once, at allocation. Its slot is cut
back to the bytes that the write brought, and only the recalled bytes
merged below them are dropped. The second look-up then finds the line in I
and writes memory with the write's own strobes, as any write from I does.
For example, take a partial write of bytes 0 to 3 to a line that agent 2
holds in M. The recovery writes agent 2's line back with the new bytes 0 to
3 already over it, because both sit in one slot, and the write then writes
bytes 0 to 3 again with only those strobes. Nothing can read the line in
between, since every other request for it waits behind the write.

Request intake
--------------

Every agent has a queue of four requests in pvh_req_in_src, and the kind,
class and grant flag of each queue's head sit in registers beside it. Each
cycle the intake takes one request from the heads, the I/O port and the RAS
engine, by round robin over AGENTS + 2 positions. An ordinary request gets
a tracker or a RETRY in that cycle. A retried source waits in one of four
wait queues (classes 0, 1 and 2, and atomics) in the order of its first
retry. It sits in a queue once however many of its requests are retried,
and its retry count for that queue is kept beside the queues. A grant takes
the head of one queue, and the source goes to the back again if it still
has retries of that kind. Which head is granted follows the rules of the
interface specification.

A grant belongs to the source it was sent to. Beside the retry counts, the
intake counts for each source the grants of each class and the atomic-only
grants that it holds, from the grant decision to the allocation of the
resend that uses one, with a registered flag for each count that is not
zero. A head marked granted is taken as granted only when its own source's
flag for the head's kind is set, a select of four flags by the head's
registered kind. Otherwise it is handled as a new request and logged as a
PROTOCOL error, and the grants of other sources stay with them. A count
can pass one, because a granted source that still has retries goes to the
back of its queue at once and can be granted again before it resends.

A count takes its retry a cycle late. The retried source's one-hot bit and
class go into a register, and in that cycle every read of the count (is
the source queued yet, does a grant send it to the back) adds the late
retry back. The pick thus reaches that register and the queue push but
none of the 9-bit counters. The queue slot past the tail is written in
every cycle and only counts once the push moves the tail, so the push
selects no write enable of the queue storage either. In a full queue the
slot past the tail is the head, so there the write waits for a pop, and
the pop still enables it.

The grant choice only ever looks at four heads. It reads a registered flag
for each head (past the age limit) and for each pair of heads (which is
older), so it is the same few gates at any number of agents. The granted
source is read from its queue by a registered pointer, a select of AGENTS
to 1 that is ready before the choice.

The round robin over the heads is split into groups of eight. Each group
finds its lowest requesting head, both at or above the pointer and
overall, together with that head's kind (tracker or RETRY, write-back,
atomic, granted, class). The top then picks the lowest group in the same
way and takes that group's kind. The winner is the one a flat round robin
would pick, and an assertion compares the two in every simulation. At 64
agents the kind is ready after a prefix OR over eight heads, a prefix OR
over the eight groups and two AND-OR selects of eight, where the flat form
needs a prefix OR over 66 positions in seven levels and then an AND-OR of
64.
pvh_req_in_pool works out the next room flags for every outcome of the
pick before the pick is known, so the pick's claim only selects among them.
No step of the decision walks the sources one a cycle.

A write-back that can take a tracker goes ahead of every other request and
stops the cycle's grant. We therefore run two of these round robins side
by side, one over the write-backs and one over the other requests, and the
flag that some write-back can go only chooses between their results. The
other requests are formed as if the grant goes, which is right whenever
their round robin is the one chosen, so no head's request waits for the OR
over all write-backs. Each head's ready flag (valid while the home is
enabled) has a register of its own, which keeps the enable's fanout off
the start of the pick.

The flops kept per agent grow with AGENTS as below. The 16-agent column is
the full build.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Flops
     - Per agent
     - 16 agents
     - 64 agents
   * - Source queues (4 entries of 62 bits)
     - 248
     - 3,968
     - 15,872
   * - Queue pointers, counts and head flags
     - 14
     - 224
     - 896
   * - Inbound credits (REQ, RSP in, DATA in)
     - 21
     - 336
     - 1,344
   * - Retry counts (three classes and atomics, 9 bits each) and the late
       retry's source bit
     - 37
     - 592
     - 2,368
   * - Grants held (three classes of 7 bits, atomics of 4 bits) and
       their flags
     - 29
     - 464
     - 1,856
   * - Wait queues (source id and 16-bit stamp, four queues)
     - 4 × (id + 16)
     - 1,280
     - 5,632
   * - Wait-queue pointers, counts, non-empty flags, head ages and age
       order, and the late retry's class
     -
     - 239
     - 271
   * - Round-robin pointer
     - 1
     - 18
     - 66
   * - Total
     -
     - 7,121
     - 28,305

Grant bound
~~~~~~~~~~~

A cycle is a grant opportunity of a class when its pool has room for one
more claim (for atomics the operand store as well), no write-back at a
queue head can take a tracker, no due I/O or RAS request holds the grants
back, the response queue has room and the home is enabled. A grant is made
in every such cycle. Entries are pushed at most one a cycle, and once an
entry has waited AGE_LIMIT cycles, counted from its RETRY decision or from
its last grant if it went to the back again, every grant opportunity of its
class goes to it or to an entry pushed before it. Each queue holds a source
once, so the source has its CRD_GRANT by the N-th such opportunity, with
N = 4 × AGENTS while atomics wait and 3 × AGENTS otherwise.

In cycles the bound rests on the terms below, with an example for 16 agents,
64 trackers, 128 sets and 64 reads in flight. The RTL bounds are estimates
read from the design, and none was measured. W_off is counted in cycles in
which D0 is ready (HEAD_WAIT = 4), and the bounded proofs ``tt_offer`` and
``tt_done`` show it and the completion grant at 4 trackers. B counts the
trackers that write-backs beyond their reservation, RESERVE raises and new
requests while the response queue is full take while the source waits.

======== ======= ======================================== ======= =================================
Term     Source  Upper bound                              Example What waits
======== ======= ======================================== ======= =================================
L_mem    memory  none                                     120     AR to the last R beat, or AW to B
A_mem    memory  none                                     0       ARREADY, AWREADY or WREADY low
L_agent  agents  none                                     4       an agent's reply or resend
L_crd    agents  none                                     4       a message out, for credits
n_w, n_v traffic none                                     2, 3    parks on PARK_WAY, PARK_VCRD
W_rl     traffic none                                     4,096   the look-up after a recovery
B        traffic none                                     0       trackers taken ahead of a source
S_D0     RTL     94, or 26 without ECC errors             94      refusals of an offer in a row
W_off    proof   TRACKERS × (HEAD_WAIT + 4) + 3           515     a pass request to its offer
W_D0     RTL     (W_off + 1) × (S_D0 + 1)                 49,020  a pass request to its take at D0
W_pass   RTL     W_D0 + 4                                 49,024  a pass request to its D3 decision
W_rsp    RTL     L_crd + 2                                6       the response queue staying full
Q_rd     RTL     2 × TRACKERS × (A_mem + 1)               370     a read in pvh_axim to ARVALID
                 + ⌈2 × TRACKERS / AXI_READS⌉ × L_mem + 2
Q_wr     RTL     Q_rd + 5 × (L_mem + 2 × A_mem + 4)       990     a write's push to its AW and W
W_push   RTL     2 × (Q_rd + L_mem + 2 × A_mem + 5)       990     a push into the write-data FIFO
W_lw     RTL     TRACKERS × (W_push + 2)                  63,488  a ready line write to its push
W_lr     RTL     Q_wr + Q_rd + 2 × L_mem                  1,600   a line read, D3 to its last beat
W_dmem   RTL     Q_wr + L_mem + 8 × (W_push + 2)          9,046   a pvh_dmem entry to pvh_axim
W_fill   RTL     2 × L_mem + W_dmem + Q_wr + Q_rd         11,910  a miss in D3 to its install
                 + 18 × TRACKERS + 112
W_free   RTL     2 × (SETS + TRACKERS + 2)                388     a way-free mark to its wake-up
W_way    RTL     W_fill + W_pass + W_free + 5             61,327  a PARK_WAY to a wake-up
W_vcrd   RTL     Q_wr + L_mem + W_push + 16               2,116   a PARK_VCRD to a victim credit
======== ======= ======================================== ======= =================================

The slowest operation is an atomic that misses the directory cache, needs
a recovery and misses again, in five passes and one more per park. It
holds its line for at most T cycles, and a tracker stays claimed for at
most H. With R the reservations in RESERVE (4 at reset) and K =
INT_PASS_GRANTS = 4 × AGENTS, a retried source has its tracker within
G_wait cycles and a waiting I/O or RAS request within G_int:

.. code-block:: text

   T = 3 × L_agent + 3 × L_crd + AGENTS + (5 + n_w + n_v) × W_pass
       + 2 × W_fill + n_w × W_way + n_v × W_vcrd + W_lr + 2 × W_lw
       + W_rl + 7 × TRACKERS + 65
   H = 2 × W_rsp + L_agent + 2 + TRACKERS × T
   G_wait = AGE_LIMIT + ⌈(N + 2 × ⌊N / K⌋ + 2 + B) / (TRACKERS - R)⌉ × H + W_rsp + 1
   G_int = ⌈(4 × AGENTS + 3 + B) / (TRACKERS - R)⌉ × H + 1

In the example T = 776,287, H = 49,682,386, G_wait = 99,365,035 with
atomics waiting and G_int = 99,364,773.

The terms without a bound are set by the memory, the agents and the traffic,
so no cycle bound holds for every legal input. A pass woken from PARK_WAY or
PARK_VCRD has no claim on the way or credit that woke it, so a newer pass
can take it and the woken pass parks again for as long as other misses come
(case 10 of the model findings). The look-ups after a recovery go lowest
tracker first, one in each cycle without an allocation, and the intake can
allocate in every cycle while trackers free as fast. The example's W_rl lets
every lower tracker go first once, each after up to 63 cycles with an
allocation. The formulas hold for every legal input with these terms taken
from its run, and so give a cycle bound whenever those terms are finite.

Trackers and serialization
--------------------------

In the cycle after the REQ handshake pvh_req_in picks a request and loads
its allocation register, which holds the request, its pool and the tracker
id taken from the free list's registered head. In the next cycle, in
parallel, pvh_tt writes the tracker from that register, pvh_data clears the
slot, the line is compared with the tail of every chain, the line is
checked against the slice hash and the directory range, and the first
LOOKUP goes to D0. The lookup is offered to D0 straight from the register
when the pass candidate is empty, and otherwise goes into the candidate, the
pick register or the pass arbiter (see "Pass scheduling" below).

The slot clear is the one path that still starts from the pick, which
pvh_data registers on entry, so the clear lands in the same cycle as the
tracker write. An I/O write sends its first beat to the slot in that cycle,
and the beat must find the slot cleared already. A look-up after a
recovery empties its slot through the same port, so it waits for a cycle
without a pick. An I/O write's slot is cut back on a port of its own, and
its look-up waits for such a cycle too, so that one rule covers both.

The compare and the check end in registers, so their results reach D1
with the kill of the pass taken one cycle earlier. A match kills the pass
in D1 and links the tracker behind the chain tail. The tracker allocated in
the cycle before is already a tail when the next one is compared, so
requests for one line allocated in consecutive cycles chain in allocation
order. When the tail completes in the compare cycle the new tracker is not
linked and its lookup goes on, so it is never left waiting for a tracker
that has gone. The trackers' own testbench checks both cases. When a
tracker completes it leaves the CAM, wakes its successor (whose LOOKUP
becomes a candidate) and frees its slot.

A grant and a pick of one cycle decide on the same registered room, so
they must never take the same last tracker. Each pool therefore has a
second flag, room for two claims, and a new request in a cycle with a grant
needs it whenever the grant lowers that pool's room. A class 1 or 2 grant
that its own reservation covers lowers only its own pool. A write-back that
can go stops the grant in its cycle, so a waiting write-back's claim on a
freed shared tracker never meets a grant either. We took neither of the
two simpler rules. If grants could take only trackers freed in their own
cycle, a retried source would be stranded when a tracker frees in a cycle
where no grant can go (a write-back takes it, or the response queue is
full) and no other tracker is left in use. If a class with waiting sources
offered no room to new requests, a grant of one class and a new request
of another could still take the last shared tracker together, and I/O and
RAS, which wait instead of being retried, would wait behind the retried
agents for as long as new ones keep coming. The intake's proof shows that
the free count never goes below zero and that a granted resend always
finds a free tracker, and both are asserted in the RTL.

The check result is written into the tracker, and a tracker whose line is
bad never becomes a tail. A second request for the same bad line is
therefore never linked behind it and is checked on its own. The bad
tracker's lookup reads no directory state, and D3 answers it with ERROR
and leaves the entry unchanged, as for any bad address.

Each D3 decision sets the tracker's needs: COMP_ACK, the set of agents whose
reply or ack the home waits for, a full slot, a memory write handed to
pvh_axim, the atomic's ALU result, the operand, and the I/O port's release.
Responses and data set sticky events directly and need no pass, except that
the last expected reply requests the RESOLVE or RECOVER pass. A tracker
completes only when every need is met, no pass is requested or in flight,
and nothing addressed to it can still arrive. A reply or data beat is
checked against the source and type its tracker expects, and anything else
is a protocol error and is dropped. Owner data that arrives on DATA in
before the owner's RSP reply is kept. Each tracker notes whether a WB_DATA
beat has come in its reply phase and which agent sent the latest one. A
clean reply (ACCEPTS, EJECT or RECALL_ACK) from that agent after one or
both of its beats, or in the cycle of the second, is a protocol error, and
pvh_tt_done takes it as the reply that carries data (PUTS, PUTX or
RECALL_DATA). The tracker then waits for the agent's other beat, and its
RESOLVE or RECOVER pass uses the data as in the tables above. Replies to the forward
of an I/O read carry data anyway and are exempt. One source per tracker is
enough, because only one agent can hold dirty data. If two agents send
data in one phase, only a clean reply from the agent of the latest beat is
caught. A beat in the reply's own cycle is not compared, because the source
compare from the DATA in port into the tracker state missed the clock by
about 300 ps, so a clean reply in the cycle of the first beat is taken as
clean and the beat counts as one after it.

Such a beat has already passed the port check, which reads the tracker
state before the reply, when the agent still owed it. pvh_tt_done therefore
registers two things in the reply's cycle. The first is whether the reply,
taken as clean, leaves its agent owing the tracker no data, which holds for
every such reply but the answer to an I/O read's forward while the slot
waits for its line. The second is whether a WB_DATA beat for the reply's
tracker came from the reply's agent in the same cycle and was taken only
because that agent owed a reply, and not because it is the requester of a
PUTX whose slot still waits or the agent of an earlier data reply. pvh_data
holds every accepted beat in its DATA in port register for a cycle before
the bank queues, and the AND of the two registers drops the beat there and
counts it as a PROTOCOL error. The second beat finds that the agent owes
nothing and is refused at the port like any other. The agent's two beats
therefore give two PROTOCOL errors whether or not other agents still owe
their replies. For example, in a recovery at 4 agents, agent 1's RECALL_ACK
with its beat 0 and beat 1 a cycle later give two errors while agents 0, 2
and 3 still owe their RECALL replies. The tracker still records the dropped
beat as its latest beat and sets the flag of its beat index (see below). An
atomic's slot also waits for a line, but only an I/O read's slot takes
WB_DATA for it, so an atomic refuses owner beats after a clean RECALL_ACK
and reads its line from memory.

An agent may send the two WB_DATA beats of a line in either order, because
no channel keeps order and no agent rule orders them. Each tracker
therefore keeps one flag for beat 0 and one for beat 1. Every WB_DATA beat
that the port check lets in sets the flag of its index, and both flags are
cleared at allocation and at the look-up after a recovery. A reply with
data counts as in only once both flags are set, so completion, the look-up
after a recovery and the I/O release all wait for the second beat to
arrive, whichever it is. For example, an owner that answers the RECALL of a
full-line I/O write with RECALL_DATA, beat 1 and, 200 cycles later, beat 0
keeps the tracker until beat 0 is in, although the write needs nothing of
the recalled data. Without the wait the late beat 0 would be refused as a
PROTOCOL error, or taken by the tracker's next user. The flags are set from
the same per-tracker DATA in events as before, so the port-to-register
path gains one AND and no compare. They do not record the agent of each
beat. With one agent sending data in a phase, as the agent rules require,
the two flags are that agent's beats. When agents break the rules and two
of them send data in one phase, a beat of one can stand in for a beat of
the other, and a beat that comes after the completion is refused at the
port. A flag pair per agent would cover that case too, at 2 × AGENTS bits
a tracker.

The port check follows the beat's source as well as its tracker. A tracker
takes WB_DATA from an agent whose owner or recall reply is still due, from
the agent whose reply carried data (the owner field), from the agent that
answered an I/O read's forward while the slot waits for the line, and from
the requester of a PUTX until its slot is full. In a recovery, or a flush of
an entry with a coarse or uncorrectable sharer set, every agent that still
owes its RECALL reply is in the pending set, so any of them may hold the
line dirty. pvh_tt decodes the beat's source once, and each tracker masks
its pending set with it and compares its owner field and requester, so no
state is added per agent. pvh_data selects the tracker's bit and registers
the result as before.

A stashing write keeps its hint with the other request fields and puts it
into every pass. Its final pass adds the stash need. The tracker then takes
STASH_KEPT or STASH_DROPPED only from the target that the hint names and
only until the first answer, and anything else is a protocol error like
any unexpected reply. STASH_KEPT meets the need. STASH_DROPPED, or
pvh_data's cancel of DATA_STASH, requests a RESOLVE pass that carries
STASH_DROPPED as its reply, and the need is met when that pass leaves D3.
The I/O port's release waits for every need but this one. It does not wait
for the RESOLVE after a drop either, because that pass adds no need.
Completion waits for all of them, so it comes after the reply, the RESOLVE
after a drop and the memory write hand-off, whichever is last. The
accepted replies reach the counters in pvh_ras from a register, a cycle
after the tracker takes them.

Every tracker has a timeout counter on a shared 256-cycle prescaler. On
expiry it logs one timeout error with the address, opcode and phase, and the
tracker keeps waiting.

The trackers are split into four submodules around the tracker state, which
pvh_tt keeps together with its update.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Work
   * - pvh_tt_alloc
     - free list, line and request registers, and the bad-address check and
       the line compare of the allocation register
   * - pvh_tt_pass
     - pass arbiter with its set masks and same-set table, the pick and the
       registered candidate, the new lookup's bypass and kill
   * - pvh_tt_done
     - reply checking, readiness, the look-up after a recovery, and the
       completion, atomic and I/O arbiters with their output registers
   * - pvh_tt_timeout
     - prescaler, timeout checks, error counts and the error record

The line of every tracker is compared at once, so the 64 lines (2,688 bits)
are registers. The other request fields (32 bits a tracker, the stash hint
included) are read by the
pass, reply, completion, atomic and error paths in one cycle, so they are
registers as well, in an array of their own below the synthesis memory
limit.

A tracker that is ready to complete, to start its atomic or to release its
I/O operation stays ready until it is granted. The atomic and I/O readiness
vectors are therefore registered before their round-robin arbiters. The
completion arbiter picks from the current readiness, less the tracker whose
grant is in its register, and it is the registered grant that clears the
tracker, wakes its successor and frees its id. In both cases a grant takes
effect one cycle after the tracker became ready, one cycle more than the
needs alone would take, which is off the latency path.

A read's last need is usually its COMP_ACK, which arrives in the cycle
its slot's full event does. While no tracker waits for the completion
arbiter, a COMP_ACK that meets every other need of its tracker (the slot
full or filling in this cycle) loads the grant register directly, so the
grant takes effect in the cycle after the ack. The free goes to the
intake from the grant register, with its pool and atomic flag selected
beside the grant, and reaches the intake's counters in the cycle the
tracker is cleared. Together the two save a read two cycles of its
tracker, which the read-bandwidth tests with one class measure.

Every tracker checks a reply on RSP in against its own state, and the
reply's tracker id only selects the result. Selecting the tracker's state
by the id first put a 64-to-1 select between RSP in and the check.

In the same way a tracker keeps its pass request until its pass is loaded
into the candidate. The pass arbiter therefore writes a registered pick,
and the pick's pass is loaded into the candidate when the candidate is free,
which keeps the 64-way choice and the wide pass multiplexer in separate
cycles. A woken lookup, a replay or a RESOLVE pass reaches D0 one cycle
later than it would with a single stage.

The reply that ends a reply phase is found without reducing the pending
set behind RSP in. From registers alone, each tracker works out whether its
set is empty, whether it holds one agent at most, and that agent's id. The
set is empty after this cycle if it was empty, or if the reply names the
tracker, comes from that one agent and is of the kind the phase waits for,
which is the reply the check takes. ``a_pending_empty`` compares the result
with the updated set in every simulation.

A D3 decision reaches every tracker in the cycle it is made, and pvh_tt
decodes it once for all of them: replay or park, a wake-up in the same
cycle, the new pending set, whether a reply phase starts, and whether that
phase has no agent to wait for, so that its RESOLVE or RECOVER pass is due
at once. The tracker whose pass it is only selects these values. The
decision always finds its tracker with the pass in flight, so a park
wake-up, the end of a reply phase, the look-up after a recovery and
completion never come in the same cycle, and the update keeps them in a
branch of their own (``a_flight_alone`` asserts this). pvh_dcache_decide
takes the decision's valid bit, tracker and request copies straight from
its D3 registers, because pvh_proto and the pipeline's own outcome both copy
them from the pass, so each tracker finds its decision without waiting for
the select between the two.

An allocation's pick also clears a slot, so it keeps the look-up after a
recovery out of its cycle. The pick comes late from the intake, and it only
masks the result of the lowest-first choice among the trackers that are
ready to look up again, rather than entering that choice.

The timeouts are checked for one group of eight trackers a cycle. The
group's ages are read and registered in one cycle and compared with the
timeout in the next, because the select, the subtract and the compare did
not fit in one cycle together. A tracker is therefore found within nine
cycles of its expiry. It is checked only if it was valid in both cycles,
so a tracker allocated in between is never compared with the age of the
one before. Every
tracker of the group that has expired is counted in the cycle of the
compare, and the lowest of them is recorded in the next, unless a reply
error takes the record or the tracker has completed. A reply error is
counted in the cycle after RSP in and recorded a cycle after its count,
because its details are registered before the record. The error counts
therefore hold every event, and the record may miss some.

Pass scheduling
~~~~~~~~~~~~~~~

D0 takes a tracker pass only when its set has no pass in D1 to D3, so one
set takes at most one pass every four cycles. The candidate waits at D0
until D0 takes it, and a candidate whose set is busy would hold back the
passes of every other set. The scheduler therefore tries to offer only
passes whose set will be free when they reach D0.

The arbiter skips every tracker whose set is that of the pick, of the
candidate, of the new lookup in the allocation register or of the pass
taken in the cycle before. A pick reaches D0 two cycles after it is made,
and these are exactly the sets that are then still in D1 to D3. The set
compares run on registers (the line registers, the candidate and a
register of the last take's set), so they stay off the D0 ready. As a
result the pick and the candidate are always of different sets
(``a_pick_apart``). A killed pass leaves the pipeline in D1 and is not
counted.

The pick's set is not compared with the lines. A same-set table holds one
bit for every pair of trackers, TRACKERS × (TRACKERS - 1) / 2 registers
(2,016 at 64 trackers), and the pick's one-hot register selects the bits
of its own tracker. A line changes only when its tracker is allocated, so
the bits of the new tracker are written then, from the new set compared
with every other line. In simulation ``a_pick_mates`` checks the pick's
bits against the lines of every tracker allocated since reset. A set
register for the pick would need a select of the granted tracker's set
behind the round robin, in the loop from one pick to the next, and at 64
trackers that loop misses the clock in full-size synthesis. The new lookup
is compared with the pick's set taken from the pick's pass, which the pick
register selects early in the cycle.

The round robin keeps a head, the first request from its pointer. While
the head's set is busy the pointer stays on it, and trackers of free sets
are picked meanwhile. A later tracker of the head's set is masked whenever
the head is, so it cannot go first, and the head is picked as soon as its
set frees.

A new tracker's first lookup is offered to D0 straight from the allocation
register when the candidate is empty. It is taken into the
candidate ahead of the pick when its set is free a cycle later (not the
candidate's, nor that of a take in the last two cycles) and differs from
the pick's set. A refused direct lookup goes into the candidate by the same
rule. A pick lets at most one new lookup go ahead of it. When no tracker
asks for a pass, a lookup that could not go into the candidate takes the
free pick register if its set is free two cycles later, and otherwise its
tracker asks the arbiter. A direct lookup is offered for its own cycle
only, so the candidate is the one offer that D0 sees again until it takes
it.

New lookups could keep the head's set busy for ever, so once the head has
waited HEAD_WAIT = 4 cycles without being picked, new lookups ask the
arbiter until it is. Only registers decide whether a new lookup may go
first, so nothing new reaches D0's ready.

Every pass request is therefore offered to D0 within TRACKERS × (HEAD_WAIT
+ 4) + 3 = 8 × TRACKERS + 3 cycles in which D0 is ready, 515 cycles at 64
trackers. At most TRACKERS - 1 trackers are heads before a given one. A
head waits at most HEAD_WAIT cycles before new lookups stop, then at most
two cycles for the one pass of its set in the pick or the candidate, one
cycle for that pass's take to leave the mask and one for the pick to free,
which is HEAD_WAIT + 4 cycles to its pick. The last head then needs up to
three cycles from the pick to the candidate, one of them for a new lookup
that goes ahead of the pick. The tt_offer and tt_done proofs show the bound
at 4 trackers (35 cycles) with every pass in one set, the worst case for
the set masks. With the bound lowered to 24 cycles tt_done finds a
counterexample at step 38. At 25 it does not finish within the proof's
time limit, so the smallest bound that holds at 4 trackers is not known.

Home pipeline
-------------

Every event that reads or writes a directory entry is a pass through one
four-stage pipeline, one pass a cycle. The clients are new and woken
lookups, replays after a park, RESOLVE and RECOVER passes, and scrub passes.
pvh_tt offers one pass a cycle, the registered candidate or a new lookup
(see "Pass scheduling"), so D0 only chooses among a few client classes.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - D0
     - Choose a client whose set is free, read both tag copies and the valid,
       dirty, pending, protected and PLRU flags of the set. A scrub pass
       goes only when no tracker pass is on offer, unless it has its turn
       (see "Errors and RAS"). The flags of the tracker's set and of the
       scrubber's set are read together into registers of their own, and
       D1 uses one of them by its scrub flag.
   * - D1
     - Compare copy A's raw tags for the 8 ways while both copies' ECC is
       checked, choose the hit way or a victim, read the word {set, L[3]}
       from the bank that holds the hit way.
   * - D2
     - Check and correct all 8 entries of the word, register the requested
       entry, flag uncorrectable entries.
   * - D3
     - pvh_proto decides, and the whole corrected word goes to its bank's
       write buffer with its uncorrectable entries rebuilt and the new
       entry beside it, which is encoded and put in place when the buffer
       drains. Tags are written through the tag RAMs' write port, actions
       go out.

D0 and D1 are in ``pvh_dcache_front``, D2 in ``pvh_dcache_check`` and D3
with its registers in ``pvh_dcache_decide``. ``pvh_dcache`` itself only
connects them to the tag store, the way state, the data banks
(``pvh_dcache_data``), the fill path and the error log.

The data words sit in 16 single-port banks, and the ways are skewed across
them. Way w of set s is in bank 2 × (w XOR k(s)) + s[0], with
k(s) = s[3:1] XOR s[6:4], at row {s[6:1], word}. The reduced build has 16
sets, so there k(s) is s[3:1] and the row is {s[3:1], word}. The 8 ways of
one set are in the 8 banks of the set's parity, and neighbouring sets of
one way are in different banks. For example, set 21 (binary 0010101) has
k = 2 XOR 1 = 3, so its way 0 is in bank 7 and its way 5 in bank 13, both
at rows 20 and 21. Way 0 of sets 20 to 23 is in banks 6, 7, 4 and 5, and
way 0 of sets 0, 32, 64 and 96 in banks 0, 4, 8 and 12. D0 computes k(s)
and registers it with the pass, so D1 finds the hit way's bank with one XOR
and reads it without an extra stage.

Two stall rules are the only hazard mechanisms, and there are no bypasses.
First, D0 does not issue a pass for a set while an older pass for that set
is in D1, D2 or D3. A scrub pass also waits while its set has a write in a
write buffer. A tracker pass does not, because that write nearly always
drains in the cycle of the take. D0 instead registers which buffers held a
write of the pass's set, and D1 holds while one of them is still full, so
D1 never reads a word older than the set's last write. The way state
marks a written way dirty one cycle after D3, too late for a pass that D0
takes in the next cycle, so D1 marks the way of each registered buffer
dirty in its own copy of the flags. The buffer compare thus goes into a
register rather than into D0's ready, and one set takes a pass every four
cycles instead of five. The rule makes every read-modify-write of a word,
every PLRU update and every victim choice atomic. Second, a bank is single-ported, so the D3 write goes into the
bank's one-entry write buffer and drains in a later cycle in which D1 does
not read that bank. When D3 writes a bank whose buffer is still full and D1
reads the same bank in that cycle, D1 holds for one cycle and the buffer
drains. When D1 reads another bank or none, the buffer drains in that cycle
and takes the new write. D3 counts as writing whenever it read its word,
because pvh_proto's decision comes too late for the hold. The hold follows
D1's tag compare through the hit way's bank, but the D1 read of the held
bank is masked directly, so the compare reaches the macros without passing
through the hold. A bank's port is given, in order, to that forced drain,
the D1 read, a normal drain, a victim readout and a fill install. A buffer
that has been denied its drain in two cycles in a row, or a victim readout
or fill install that has waited two cycles, holds D1 for a cycle in the
next cycle, so that nothing starves.

A D3 write finds its bank's buffer still full only when the write before
it went to the same bank, or when D1 has read that bank in every cycle
since, and D1 then holds only if it reads that bank as well. Passes to
consecutive sets never share a bank, because their set parity alternates,
so a way filled in set order is read back at one pass a cycle.

D0 chooses the tag address before the compare, so it takes nothing in the
cycle of such a write whenever D1 may read the write's bank, that is, when
a valid way of D1's set that is not pending lies in it. In a full set that
is nearly every such write. No test counts these empty D0 cycles.
``dv-read_bw_warm-s1`` and ``dv-read_bw_cold-s1`` count only the cycles in
which a pass waits on a D1 hold (``_d1_hold``), 0.000 and 0.005 of their
cycles on this tree, with none for a D3 write, and ``dv-throughput-s1``
prints no hold rate.

A miss chooses a victim in D1 from the flags read in D0: an invalid way
first, else the PLRU way if it is a candidate, else the lowest-numbered
candidate. A candidate is neither pending, nor being evicted, nor protected.
In D3 the miss writes the new tag into both copies, marks the way pending
and parks on it. A dirty victim needs a credit for pvh_dmem's block buffer.
The victim's block address enters pvh_dmem in the same cycle, and its 16
entries are read out in free cycles of the victim's bank before the fill of
the same way is written. A clean victim is dropped.

The fill path writes the new block's words in free cycles of their bank,
then clears pending and releases the passes parked on the way, so an install
takes no pass. The release goes to the trackers in the install's own
cycle. A pass that D3 parks on the way in that cycle still saw the way
pending and is released by the same install, and from the next cycle on
the re-check sees the install. Its buffer holds two fetched blocks in arrival order, and the
older one is written. A block that pvh_dmem delivers while another is
written therefore waits here rather than in pvh_dmem, and its first word can
be written in the cycle after the last word of the block before. Only the
buffer's valid flags and pointers follow the bank's grant, so the grant does
not reach the enables of the 512-bit block registers. With the banks and a
one-block buffer the cold read-bandwidth test fell just below its target of
0.85 (printed as 0.850), and a fill waited about 1.3 cycles in pvh_dmem for
the buffer. The second block cut those waits by 86%, counted with counters
added for that measurement only, and the test then gave 0.856.

A freshly installed way is protected (not a victim candidate) until every
pass released by its install has been through D3 again. This is what keeps
a set with more blocks in demand than ways from livelocking.

A pass parks in D3 when its way is pending (PARK_FILL), when its set has no
candidate (PARK_WAY), or when it needs a buffer credit that is not there
(PARK_VCRD). Before parking, D3 re-checks the current pending bit, the
current candidates and the current credit, and these include an install or a
credit return in the same cycle. If the event has already happened the pass
replays at once. Wake-ups are taken from the park flags as they stand at the
start of the cycle, which is why the re-check must see the same-cycle event.

A LOOKUP that misses allocates. RESOLVE and RECOVER passes compute their
entry from the pass alone (a blind write) and never allocate. When such a
pass misses (the block was evicted while the tracker held its line), the
entry goes to pvh_dmem as a posted entry write. It merges into an entry of
pvh_dmem's block buffer that already holds the same block (a victim, whose
data may still be on its way, or earlier posted writes), or takes a free one
with a credit, or the pass parks on PARK_VCRD. A victim's credit carries its
block address, so an entry names its block from the moment the credit is
taken. Merged entries override the victim's readout.

The merge is found one stage early. While the blind pass is in D2, its
block is compared with the blocks of the buffer entries that are still open
(not yet copied to the write register, and not being copied in that cycle),
and the registered answer reaches D3 with the pass. An entry that matched is
kept out of the write register while the pass is in D3, and for one more
cycle while the posted entry itself is written, so the entry is still open
when the post arrives. Its mask bit is set in D3, so victim data that comes
later does not overwrite it. A pass in D2 and the pass in D3 never share a
set, so the entry that D3 opens in the same cycle can never hold the block
being probed. In D3 a blind pass is served when the probe hit or a credit is
available, and otherwise it parks on PARK_VCRD exactly like a dirty victim
without a credit. An entry is freed one cycle after its write is accepted,
and then returns its credit and wakes the passes parked on PARK_VCRD.

A fill of a block waits while pvh_dmem still holds a write to that block, in
an entry or in the write register, and pvh_axim then orders the read behind
the write. Because a victim's entry names its block from the credit on, a
fill waits only for a write of its own block.

pvh_dmem registers fill requests as they come from D3, picks one queued fill
a cycle in two round-robin levels (groups of 8 trackers, then within the
group), registers the pick before it reads the block for the check, and
adds DIR_BASE to the block address in two halves over two cycles. A
request that finds no fill queued skips the queue: it goes from its entry
register straight to the check register, or to the pick register when the
check register is busy, so the check comes two cycles after D3. Read
beats are checked in one cycle and stored and logged in the next. The read
request and write registers load only when empty, and an accepted write
releases held fills one cycle later, so neither ARREADY nor AWREADY reaches
a decision inside the unit. Each register issues at most one request every
two cycles, which is more than twice what the cold-miss budget below needs.
Completed blocks wait for the cache in a queue in completion order. When
that queue is empty and the output is free, the block of a last beat goes
to the output in the next cycle instead. Its other beat is read from its
bank in that cycle, and the last beat, which is written to its bank only
then, comes from a 256-bit register beside the banks. The fill side is
``pvh_dmem_fill``, whose error log of checked beats is ``pvh_dmem_err``,
and the write side is ``pvh_dmem_wr``.

The state a fill brings in is installed as it is. An entry in PS is legal
only while a tracker holds its line. A correctable error in any of the 8
entries is logged and the corrected word is written back, and a corrected
fill marks its block dirty. No pass writes a way that is pending or being
evicted, and the scrubber skips such ways.

Read ahead on a directory miss
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When every access misses the directory cache, a read would wait for its
block and only then read its line, so it would pay two memory latencies in
a row. We overlap them. When a LOOKUP pass of a GETS, GET_INSTR or GETX
parks on PARK_FILL, because it allocated the way for its miss or found the
way pending for another tracker's fill, the same D3 decision also reads the
line into the tracker's slot, without a send. It does so only when the
tracker holds no line read ahead already. UPGRADE, write-backs, atomics,
I/O and RAS operations never read ahead, and neither does a pass that parks
on PARK_WAY or PARK_VCRD, nor a RESOLVE or RECOVER pass. The read is an
ordinary line read of the tracker, with the tracker's AXI ID and two beats,
so pvh_axim orders it behind the writes to the line that it already holds,
and its poison and response are kept in the slot as for any line read.

The tracker records the read in its ``ahead`` flag, and every pass it
sends carries the flag (``pass_t.ahead``), so D3 decides from its own
registers. When the install wakes the parked pass, the tracker does not
request the replay until its slot is full. It waits in ``ahead_wait``
instead, and the slot's full event requests the pass. If the line is in
first, the replay is requested in the cycle of the wake-up as before.
Every D3 decision that finds ``ahead`` set therefore finds the line in the
slot already, and what it does with the line follows from its action.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Decision of a pass with ``ahead``
     - Line read ahead
   * - pvh_proto's action has mem_rd set and stash_read clear (GETS,
       GET_INSTR or GETX finding I or S)
     - used. No second read goes out, and the send, armed on a full slot,
       leaves once the requester has a credit.
   * - the pass parks or replays
     - kept for the next pass
   * - any other (entry in P, a recovery, ERROR to a requester that owns
       the line)
     - discarded (``act.ahead_drop``)

A discard clears the slot's valid bytes, poison bits and full flags in
pvh_data one cycle after the decision, from a registered one-hot copy as
for the clear at allocation, and the tracker drops its full event in the
decision's cycle. The generation stays, because no write for the slot is
in flight then. A beat that the decision asks for (owner or recall
WB_DATA) can leave its agent only after the forward, which is valid a cycle
after D3, and it passes the DATA in port register, its queue and the
select before it reaches the write stage, so it always finds the slot
empty. pvh_data asserts that no write of the slot is in the write stage or
in a merge when the discard lands.

Every served decision clears ``ahead``, so a look-up after a recovery that
misses again reads ahead again. A tracker never completes while its read is
outstanding, because the decision that lets it complete comes after the
slot filled. This also keeps the tracker's line entry in pvh_axim's read
table free when the tracker id is taken again. pvh_tt asserts both, and D3
asserts that a pass with ``ahead`` never issues a line read.

Data buffer
-----------

pvh_data keeps one line slot per tracker. Each beat of a slot sits in its
own bank, a 1R1W RAM of four SECDED-coded 64-bit words per row, and a
byte-valid mask and a poison bit per beat are kept in flops. A second byte
mask per slot records the bytes that the I/O write claimed, so that the
look-up after a recovery can drop the recalled bytes and keep the write's.
The unit is split into the modules below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Role
   * - pvh_data
     - Slot state (valid bytes, I/O bytes, poison, generation, I/O and
       atomic outcome, stash copy flags), the I/O and atomic read ports,
       events, and the two banks
   * - pvh_data_in
     - Write queues: memory and DATA in per bank, combined I/O beats, atomic
       results
   * - pvh_data_pipe
     - One bank's write and read pipeline
   * - pvh_data_bank
     - One bank's RAM with SECDED encode and decode
   * - pvh_data_send
     - Send jobs, cut-through, the DATA_STASH hold, DATA out credits,
       atomic results, the DATA out queue
   * - pvh_data_lw
     - Memory write jobs, the line output register and the holding
       register
   * - pvh_data_err
     - Error counts and the error detail log

A write goes through each bank in these stages.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - Select
     - One queue head is chosen and registered: a nearly full I/O queue
       first, then any nearly full queue, then memory data.
   * - Write
     - The slot's valid bytes are looked up. A stale write (its tracker was
       freed, or the slot is cleared now) or one that adds no byte is
       dropped. A write into an empty beat goes to the RAM, and a write into
       a partly valid beat reads the row. The bytes are claimed here.
   * - R1
     - Read data comes out of the RAM corrected, and the merge is formed.
   * - R2
     - The merged row is written, ahead of any direct write.

A merge owns its slot's beat until its R2 write, so a later write to that
beat waits in the write stage. The two banks' write stages go on their own,
so the last beat of an I/O write can pass an earlier beat of the same write
that still waits in the other bank. That waiting beat then takes over the
last flag, and the I/O data counts as complete only when it is claimed. The
read port serves the I/O and atomic reads first, then merge reads, memory
writes (both banks in one cycle) and sends. A memory write decides from
registers whether it may read, so it yields to a merge that is due in either
bank and to any I/O or atomic read request, whether or not that request is
taken in the cycle.

A memory write job is armed by D3 with the condition that makes its slot
ready: both beats full (write-backs, recall data, atomics' old lines), the
I/O data complete (``WR_IO``, whose strobes are the slot's valid bytes), or
the atomic's result written. The round-robin pick among the ready slots is
made a cycle ahead. A taken slot is read in both banks at once, and the line
goes into the output register in the next cycle, or into a holding register
when the output register still waits. The output register pushes the line
into pvh_axim's write-data FIFO whenever the FIFO offers room, and the push
is the hand-off: the tracker's memory write need is met in the cycle after
it. Because the holding register is free whenever a line returns, a full
FIFO never keeps the next ready slot from being read, and the next push can
follow in the cycle after the FIFO frees an entry. A take needs no take in
the cycle before, so with the FIFO free a line is pushed every second
cycle, the rate at which W drains it. A poisoned atomic leaves its slot as
it is. If a D3 decision read the line from memory, which pvh_data notes
per slot, the job then ends without a write, since memory holds the line.
A line recalled dirty is still written to memory, with WUSER on each
poisoned beat, because memory holds no other copy of it.

A memory beat for a slot whose read serves a stash copy alone is a copy
beat. It fills the bytes that are not valid, as any write does, but it
claims none of them and sets no poison bit. A flag per slot and beat records
that the copy has filled the beat, and a later write into that beat merges
even where no byte is valid, so the written bytes win in either order.

An I/O write's beats must be claimed before its owner's recall data,
because a write fills only bytes that are not valid yet and the I/O write
is the newer of the two. The I/O beats reach pvh_data_in before the
look-up reaches D3, but memory beats take a bank ahead of the I/O queue, so
a recall reply could still win the bank and fill the whole beat, and the
I/O beat would then add nothing. pvh_data therefore keeps a flag per slot
from the I/O write's first beat until its data is complete, and a DATA in
queue head for a flagged slot is not offered to its bank. The head's slot
selects the flag from flops, beside the other queue heads' requests.
``a_io_claims_first`` asserts that no other source claims a byte of a slot
whose I/O data is owed. For example, a partial write of bytes 0 to 3 whose
beat waits behind memory beats in bank 0 keeps agent 2's recalled beat 0
in the DATA in queue until bytes 0 to 3 are claimed, and the recalled
bytes then fill the rest.

Inbound signals are registered before they reach counters or arbiters.
A DATA in beat is checked against the trackers that expect it at the port,
takes its slot generation there and enters its queue one cycle later.
Memory read beats arrive from the registers of pvh_axim's R stage.
DATA out credit returns reach the counters one cycle after the pulse.
Tracker allocation is also registered, so a slot is cleared in the cycle
after allocation, and writes that arrive in that cycle already carry the new
generation.

In one cycle a bank can be offered a memory beat, a DATA in beat, an I/O
entry and an atomic result, and its write stage takes at most one write.
Merges take more of it: a merge keeps later writes to its slot waiting for
two cycles, its R2 write keeps a direct write out for one, and it waits for
the read port while an I/O or atomic read asks for it. The sources alone
give no depth. R may interleave beat 0 of up to 64 reads, and the agents
may send beat 0 of many write-backs before any beat 1, so memory and DATA
in together can offer one bank two beats a cycle for dozens of cycles.

Memory beats and DATA in beats are therefore held off at their ports. A
beat taken at either port reaches its queue one cycle later, from the
registers of pvh_axim's R stage or from pvh_data's DATA in port register.
Each source has a hold register, set for the next cycle when, in either
bank, the queue's count plus the beat arriving now plus one for the beat
the open port may take now reaches the depth of four. Pops are not counted,
so the decision comes from registers alone. While R is held, pvh_top keeps
RREADY low and shows pvh_axim no RVALID. While DATA in is held it keeps
o_dat_in_ready low and shows the intake no valid, so the credit counts see
only beats that were taken. The count, the arriving beat and an open port
then always fit in the queue, which holds by induction from reset and is
asserted for each of the four queues (``a_queue_fits``). A beat thus never
meets a full queue, however long the write stage waits, which the formal
run data_in proves for any pops. For example, with two beats of bank 0
queued and a third arriving, the port closes for the next cycle, and a
beat it takes in this cycle makes the fourth.

The holds wait on no channel, because the write stage never does. A write
waits for a merge in flight on its own slot (two cycles) and for a merge's
R2 write (one cycle), and a merge also waits while an I/O or atomic read
asks for the bank's read port. Those reads stop when their own outputs
wait. The I/O read engine asks only while its R queue has room, and the
atomic unit only while its pipeline and result queue do, so holding the
I/O slave's R or the DATA out credits ends the reads instead of
lengthening the wait. The memory write jobs and the send jobs yield the
read port to a due merge, so AW, W and DATA out never reach the write
stage either.

A port stays held only while one of its bank queues is full, and it opens
two cycles after the write stage pops that queue. The head of a full
memory or DATA in queue waits behind the write in the write stage and at
most one write of the other of the two queues, and each waits at most
three cycles. With no nearly full I/O or atomic queue, a hold therefore
lasts at most 8 cycles, plus 3 for each I/O or atomic read asked of the
bank in the meantime, since such a read may itself wait two cycles for a
merge on its slot. For example, with the I/O slave's R held the read
engine stops after four reads, so a hold then lasts at most 20 cycles
plus 3 for each atomic that executes.
A DATA in head that waits for its slot's I/O beats adds that wait, in which
the I/O beats stand behind at most three other I/O entries and behind the
bank's memory beats. Memory beats can arrive for one bank in every cycle
for as many reads as are in flight (64 at the full size), so the hold can
last that much longer. It still waits on no channel, because the I/O beats
never wait for DATA in and the R hold does not depend on it.

We hold DATA in by its ready and not by its credits. Every agent holds
four DATA in credits from enable, so holding back the returns would still
let 64 beats (256 at 64 agents) arrive back to back, and queues that deep
would not fit in flops.

The I/O and atomic queues cannot be held off. The atomic queue has one
entry per atomic that the intake admits, and each atomic writes one
result, so it never fills. The I/O port hands a write's data over after
the write's request is taken, as one or two beats in consecutive cycles,
and it can make its next request only once the last beat has gone. A cycle
without an I/O beat therefore follows every write. The beats of a write
stay on one slot and never go back from beat 1 to beat 0, and the register
that combines narrow I/O beats passes each write on as at most two
entries. The I/O queue of four entries thus takes at most two entries in
any three cycles, one for each bank in the case of a two-beat write. For
example, writes A and B with beats in cycles 1, 2, 4 and 5 push A's beat 0
in cycle 2, its beat 1 in cycle 3 and B's beats in cycles 5 and 6.
pvh_data asserts these rules at its port (``a_io_wr_one_slot`` and
``a_io_wr_gap``). A nearly full I/O queue is served ahead of every other
queue, because the held queues can wait. The I/O queue can still overflow
when its head's bank waits for about six cycles in a row, for example with
a merge that a stream of I/O and atomic reads keeps from the read port,
and a beat that finds the queue full is counted as a fatal error.

A send job waits until its slot is full and its agent holds a credit. Ready
jobs are registered, and the pick takes one of them into the candidate
register, or into a next register while a candidate is still reading. The
candidate reads its two beats in the following cycles and is dropped, to be
picked again later, if it lost its credit or its slot in between. At zero
load the first beat is valid on DATA out five cycles after the write stage
takes the write that fills the slot.

Memory data for an armed send cuts through in the write stage when its beat
is the next to send and the beat was empty, so at zero load a memory beat is
valid on DATA out two cycles after it left the memory master. Atomic results
are taken into a one-entry buffer and share the credits and the output queue
with the sends.

A DATA_STASH job is ready once the I/O data is in and the line is whole or
the copy has filled both beats, and its target holds a credit. It never
cuts through. Its candidate reads both banks in one cycle into a two-beat
hold, and the next cycle judges both beats together. A poison bit of the
slot, the copy's poison flag or an uncorrectable word in either beat
cancels the job, and pvh_data pulses o_evt_stash_cancel for the tracker one
cycle later. Otherwise the hold sends beat 0 and then beat 1, each when the
target has a credit, ahead of every other DATA out message. The hold also
copies the slot's line address into addr of both beats. It reads the
address register that the tracker's decisions fill, selected by the
hold's own slot register, in the cycle the beats come back from the banks,
so no new path reaches DATA out. The hold costs 512 flops of beat data and
42 of address. We chose it because a beat judged clean is then
sent from a register that no later bit flip reaches, and the cancel comes
from a register and not from the bank's decoder. While the hold is busy a
second DATA_STASH waits, so a stash whose second beat waits for its
target's credit can delay a stash to another agent until that credit comes
back. No other message waits for it.

Every error is counted by type in the cycle it is detected: each
corrected or uncorrectable word of a bank read, each lost queue beat and
each refused DATA in beat. A read judges the words that hold valid bytes,
and a merge or a send also judges the words that hold copy bytes alone. An
uncorrectable copy word sets the copy's poison flag and not the slot's
poison bit. The detail log keeps one event per source and
may drop a later one, but the counts in pvh_ras see every event.

Memory master
-------------

pvh_axim keeps reads in a read table, one entry per tracker and per block
fill, from D3 or pvh_dmem to their last R beat, and writes in write slots
from their push to their B. Line writes from pvh_data and directory-block
writes from pvh_dmem are pushed into a write-data FIFO of four lines
(2,512 bits of flops). The FIFO gives a registered ready to one writer a
cycle, when it and the write slots will have room for one more push, and
the two writers alternate while both wait. A push never waits for another
access to its address, so a tracker may complete at its push, and the
memory master orders everything it has accepted.

Ordering rests on one rule: each access waits for the older accesses to its
64-byte address. A write slot remembers whether it holds the newest write
to its address. A read that arrives checks the slots, and a write pushed in
the same cycle counts as older, so the read waits for the B of the newest
write to its address. The FIFO entry of a pushed write notes the newest
older write to its address and waits for its B. Its check against the reads
is made when the entry is the oldest not yet cleared to go: it waits while
any read of its address is in the table and waits for no write. A read
that arrived after the push waits for this write or a later one, so only
older reads are seen, and an older read that still waits for an older
write is released by the same B that releases the entry. An entry's
hazards only clear, so the check may use the previous cycle's state. AW and
W leave in push order from the entries cleared to go, so a held entry holds
the later ones behind it.

For example, with AWREADY and WREADY held low, a write-back pushes its
line and its tracker completes. A read of the line then waits for that
write's B. A second write of the line, pushed after the read, waits for the
first write's B and then for the read's last beat before it goes out on AW.
The read returns the first write's data, and memory ends with the second.
``unit_lw`` runs this case.

Atomics
-------

pvh_atomic registers each OPERAND beat at the port and keeps it in one of
8 store entries until the atomic's result has been sent. With each beat
the trackers report which of them wait for an operand from the beat's
source. An atomic's tracker waits for one from its requester until the
operand event reaches it. A beat that names no such tracker, or one whose
operand is already in the store, is dropped and logged as one PROTOCOL
error with the agent's id in ERR_INFO[11:6], so it takes no entry and
cannot stand in for the operand of a later atomic on that tracker. An
atomic whose
look-up goes through a broadcast recovery is ordered only after the second
look-up, and it finds its operand still in the store, because the tracker
sends no second DBID. The read of the slot beat returns in the next cycle.
The ALU then takes two stages. The first adds each 16-bit quarter of the
word twice, without and with a carry in, and compares the quarters. The
second picks each quarter's sum by the carry out of the quarter below,
combines the comparisons and selects the new word. We split the sum this
finely because a 32-bit add with its operand fan-out and the result select
does not fit in one cycle at the slow corner.

Budgets
-------

The 6-cycle targets follow this schedule at zero load, with the REQ
handshake in cycle 0.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 1
     - pvh_req_in picks one queue head from registered room flags and loads
       the allocation register
   * - 2
     - from the allocation register, in parallel: the tracker write and the
       slot clear, the CAM compare against the chain tails, the address
       check, and D0
   * - 3
     - D1 (a CAM match kills the pass, a bad address flags it)
   * - 4
     - D2
   * - 5
     - D3 loads the AXI AR register or the FWD output register directly
   * - 6
     - ARVALID or FWD valid is asserted

No unit on this path adds a queue stage that is not bypassed when empty.

We recomputed the throughput budgets from the figures above. A memory read
that hits the directory holds its tracker for about 131 cycles with a
120-cycle memory at zero load: 6 to AR, 120 to the first R beat and one
more for the second, two to cut the data through to DATA out, and two for
the agent's COMP_ACK to come back and the tracker to free. Under load
the warm test measures 135 cycles, and the budgets below use that figure.
A PUTX that completes at the push of its line holds its tracker about 17
cycles at zero load, and a clean eviction about 8.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Case
     - Lines a cycle
     - Trackers held
     - Other limit
   * - Read-bandwidth test, directory warm (0.85 beats a cycle)
     - 0.425
     - 0.425 × 135 = 57
     - 0.425 passes a cycle
   * - Same, every read paired with a clean eviction (about 8 cycles)
     - 0.425
     - 0.425 × 143 = 61
     - 0.85 passes a cycle
   * - Same, every read paired with a dirty eviction (about 17 cycles)
     - 0.425
     - 0.425 × 152 = 65
     - 0.85 passes and 0.425 line writes a cycle, W 85% busy
   * - Every read also misses the directory (4 beats a request)
     - 0.25
     - 0.25 × 160 = 40
     - AXI R channel, 0.5 passes and 0.25 victim writes a cycle
   * - Throughput test, 0.4 requests a cycle at about 75 cycles average
     - 0.4
     - 30
     - about 0.55 passes a cycle

The 75-cycle average assumes half of the requests read memory (132 cycles),
a quarter are write-backs (12) and a quarter are served by forwards or
upgrades (25). Below a directory hit rate of about 80% the trackers, and
below about 60% the AXI read channel, cannot sustain 0.4 requests a cycle.
With a 120-cycle write response, 0.21 victim writes a cycle keep about 26
writes in flight, within the 64 that pvh_axim allows. The default
reservations leave 60 trackers to class 0 alone. With the directory warm
the 57 reads fit in one class, and the one-class test measures 0.862 beats
a cycle. With the directory cold a read reads its line ahead (see Read
ahead on a directory miss). The line's AR leaves in the cycle after the
first D3 and the block's about 12 cycles later, so the line is in the slot
before the block installs, and the replay and the send follow the install
as for any parked read. By this schedule a cold read holds its tracker
about 160 cycles: one memory latency of about 121 cycles after the
block's AR, about 13 cycles to that AR, about 10 from its last beat to the
release of the parked pass, and the replay's pass, the send and
COMP_ACK. A freed tracker then waits about 6 cycles for the grant and the
resend (3 to the CRD_GRANT, 1 for the agent, 2 to the allocation), so the
60 trackers could carry about 60 × 4 / 166 = 1.4 beats a cycle, more than
R's one. R is the limit, because every cold read moves 4 beats over it.
``dv-read_bw_one_class_cold-s1`` measures 1.000 read-data cycles with a
beat, 0.497 of them line beats (``_line_beats``), at 0.250 requests a
cycle, and seeds 2 and 3 give 1.000 with 0.498 and 0.497 line beats. The
dirty-eviction mix needs 65 trackers, one more than the home
has, so even with nothing else in the way the trackers hold it just below
0.85 beats a cycle, and the clean mix needs 61. At the REQ and RSP-out
channels one message a cycle is the limit, and when trackers run out every
request costs a RETRY, a CRD_GRANT and a resend, so saturation is measured
apart from these targets.

When the 15 agents read the lines of one warm block at about the same time,
block after block (``dv-read_bw_walk``), every pass of the block goes to
one set, and one set takes at most one pass every four cycles. The pass
scheduler keeps D0 on passes of free sets (see "Pass scheduling"). Seeds 1
to 8 measure 0.868, 0.864, 0.866, 0.865, 0.867, 0.860, 0.858 and 0.866
beats a cycle. With all 16 agents reading every line of each block
(``dv-read_bw_walk_all``) seeds 1 to 8 measure 0.864, 0.860, 0.865, 0.855,
0.856, 0.865, 0.863 and 0.864. As in the one-class test, class 0's 60
trackers limit the reads, so a read's life and gap must stay within 141
cycles. The table below splits a read's use of its class-0 tracker in
``dv-read_bw_walk-s1`` with the scheduler in place but before a COMP_ACK
went straight into its completion grant, when the total was 141.1 cycles
and the seeds gave 0.843 to 0.851. That change takes up to two cycles off
the step from COMP_ACK to the free. On that tree
D0 took a tracker pass in 0.425 of the cycles and had no pass on offer
with no tracker asking in 0.321, so the pass scheduler is not the
limit. In the other cycles the pick was on its way to the candidate
(0.078), every tracker that asked waited for a busy set (0.062), or a new
lookup offered straight from the allocation register found its set busy
(0.111). We counted these figures with counters added for that
measurement only.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Part of a read's tracker use (``dv-read_bw_walk-s1``)
     - Cycles
   * - Wait for the D0 take after the allocation cycle
     - 1.1
   * - D0 take to the D3 decision
     - 3.0
   * - D3 decision to the line's AR
     - 1.0
   * - AR to the first R beat
     - 121.8
   * - First to last R beat
     - 1.0
   * - Last R beat to the last DATA out beat
     - 3.0
   * - Last DATA out beat to COMP_ACK
     - 1.0
   * - COMP_ACK to the free
     - 2.0
   * - Free to the next allocation, that cycle included
     - 7.2
   * - Total
     - 141.1

The read-bandwidth tests warm the directory by reading one line of every
block in address order. The misses fill way 0 of all 128 sets, then way 1
and so on, and the measured reads walk the blocks in the same order, so
most passes go to the same way as the pass before. With one data macro per
way, every such pass needed two cycles of that way's single port, one for
its D1 read and one for its write-back, so one way took at most one pass
every two cycles. The warm test needs 0.44 passes a cycle and got by, but
the eviction mixes need twice as many, and a pass waited on a D1 hold in
about 40% of cycles. Lookups then waited 22 to 32 cycles for D0, the
trackers lived longer and ran out, requests were retried, and the mixes
reached only about 0.6 beats a cycle. With the ways skewed over 16 banks,
consecutive sets of one way sit in different banks, and a pass waits on a
D1 hold in less than 1% of cycles in each of these tests. The table below
gives the figures of both designs.

.. list-table::
   :header-rows: 1
   :widths: 36 16 16 16 16

   * - Figure (8,000-cycle window, seed 1)
     - Warm
     - Cold
     - Clean mix
     - Dirty mix
   * - Read-data cycles with a beat, one macro per way
     - 0.878
     - 0.851
     - 0.595
     - 0.593
   * - Same, 16 banks
     - 0.874
     - 0.867
     - 0.808
     - 0.756
   * - Cycles in which a pass waits on a D1 hold, one macro per way
     - 13.5%
     - 0.6%
     - 39.6%
     - 40.1%
   * - Same, 16 banks
     - 0.0%
     - 0.2%
     - 0.2%
     - 0.2%

These are the figures that ``make dv-read_bw_warm-s1``,
``dv-read_bw_cold-s1``, ``dv-read_bw_evict_clean-s1`` and
``dv-read_bw_evict_dirty-s1`` print (``METRIC`` lines, the hold as
``_d1_hold``). The bank rows are the tree with the two-block fill buffer
and the fill-queue skip but without the read ahead on a directory miss.
With the read ahead, the cold test gives 1.000 read-data cycles with a
beat (0.501 of them line beats) and a D1 hold in 0.5% of its cycles, and
the warm test 0.875 and 0.0%.
The other rows are the tree just before the banks, run with its testbench
given the same hold count. With the banks, stall rule 2 holds D1 in 0.1% of
the cycles of each eviction mix and in less than 0.05% of the warm and cold
tests' cycles. The other holds are for a buffer, victim readout or fill
install that has waited two cycles (``_d1_hold_write`` counts stall rule 2
alone).

The clean mix now reaches 0.826 beats a cycle, close to what the agents'
request slots allow. A read holds one of its agent's 4 slots for about 147
cycles in the warm test, and every EJECT holds one too, so the 64 slots of
the 16 agents carry about 64 / (147 + 8) = 0.41 lines a cycle, or 0.83
beats, if an EJECT frees its slot about 8 cycles after it is sent. We did
not measure the slot times with the banks. The dirty mix reaches 0.665
beats a cycle, at the line writer's limit of 0.667 described below.

The line writer's limit was first measured with one macro per way, with
the eviction tests' reads shuffled so that the passes spread over the ways
(only 13% of the D1 reads then went to the same way as the read before).
The clean mix then reached 0.801 beats a cycle and the dirty mix 0.667. The
dirty mix's PUTX trackers lived 43 cycles rather than the 12 budgeted, 35
of them after the DBID while the data came in and the memory write was
handed over, so the trackers ran out, about 0.24 requests a cycle were
retried, and a read then held its slot at the agent about 36 cycles longer
than its tracker.

Most of the 35 cycles were spent waiting to hand the line write to pvh_axim,
and that has not changed with the banks. A write reads both banks of its
slot in one cycle, loads the output register of pvh_data in the next, and is
taken on pvh_axim's registered check a cycle later. Line writes therefore
leave at most one every three cycles, which is the PUTX rate of the dirty
mix at 0.667 beats a cycle, so the mix is held at that figure, and about 7
full slots wait for the hand-off, each for 21 cycles. The other 13 cycles
are close to the zero-load figure, where a PUTX in ``dv-table_wb-s1`` frees
its tracker 12 cycles after the DBID (17 after allocation): one for the
agent to answer, one between the beats, three to write the slot, three to
read it and hand the line over, and four to report the write and complete.
The agents answer at once and never wait for a DATA in credit, and the DBID
itself waits about 3 cycles longer in pvh_fwd because RSP out carries 0.8
messages a cycle.
pvh_data now pushes a line every second cycle into pvh_axim's write-data
FIFO, and the tracker completes at the push. A PUTX in ``dv-table_wb-s1``
is pushed two cycles after its slot is ready, where it was taken three
cycles after, so at zero load the tracker frees one cycle earlier than the
12 cycles after the DBID (17 after allocation) measured before.

Each agent of the two mixes now holds up to 2 evictions in a write-back
buffer beside its 4 outstanding requests, as an L2 does. The mixes then
measure as below (``make dv-read_bw_evict_clean-s1`` and
``dv-read_bw_evict_dirty-s1``, 8,000-cycle window, seed 1, the ``METRIC``
lines of the same names).

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Clean mix
     - Dirty mix
   * - Read-data cycles with a beat
     - 0.808
     - 0.758
   * - Passes a cycle (``_passes_per_cycle``)
     - 0.807
     - 0.758
   * - Cycles in which a pass waits on a D1 hold
     - 0.1%
     - 0.1%
   * - Requests retried a cycle
     - 0.13
     - 0.17
   * - Read slot at the agent, REQ to completion (cycles)
     - 158
     - 169
   * - PUTX tracker life, allocation to release (cycles)
     - none
     - 19.5
   * - Ready line write to its push (``_lw_ready_wait``, cycles)
     - none
     - 1.5
   * - Line writes a cycle, and cycles with the FIFO full
     - 0, 0%
     - 0.379, 0%
   * - Cycles in which W carries a beat
     - 0%
     - 76%

In both mixes the agents' request slots are the limit. A read holds one of
its agent's 4 slots for 158 cycles in the clean mix and 169 in the dirty
mix, so the 64 slots of the 16 agents carry 64 / 158 = 0.405 and 64 / 169
= 0.379 lines a cycle, which are the measured rates. The trackers come
next: the retries show that the 64 trackers run out at times, with about
0.4 × 135 = 54 of them held by reads alone. Neither the directory cache nor the
line writer holds the mixes back. A pass waits on a D1 hold in 0.1% of
cycles, well under the 10% that the mix tests check, and a ready line
write waits 1.5 cycles for its push, which W's load explains: W carries a
beat in 76% of the dirty mix's cycles, and the FIFO never fills. We have
not measured where the 11 extra cycles of a read's slot in the dirty mix
go, so the dirty mix stays below the 0.85 of the read-bandwidth tests for
a reason not yet pinned down.

The tables below give the measurements that led to the banks and the FIFO,
on the trees before them.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - One macro per way (8,000-cycle window, seed 1)
     - Warm
     - Clean mix
     - Dirty mix
     - Clean, random order
     - Dirty, random order
   * - Read-data cycles with a beat
     - 0.877
     - 0.588
     - 0.600
     - 0.801
     - 0.667
   * - Passes a cycle
     - 0.44
     - 0.59
     - 0.60
     - 0.80
     - 0.67
   * - Cycles in which a pass waits on a D1 hold
     - 7%
     - 41%
     - 39%
     - 9%
     - 4%
   * - Allocation to the first pass (cycles)
     - 0.4
     - 32
     - 22
     - 3.5
     - 1.2
   * - Read tracker life (cycles)
     - 135
     - 166
     - 156
     - 139
     - 136
   * - Read slot at the agent (cycles)
     - 147
     - 173
     - 177
     - 145
     - 172
   * - Eviction tracker life (cycles)
     - none
     - 44
     - 47
     - 14
     - 43
   * - Trackers in use, average of 64
     - 59
     - 62
     - 61
     - 61
     - 60
   * - Requests retried a cycle
     - 0.40
     - 0.18
     - 0.24
     - 0.10
     - 0.24
   * - PUTX, DBID to tracker release (cycles)
     - none
     - none
     - 17
     - none
     - 35
   * - PUTX, full slot to line write taken (cycles)
     - none
     - none
     - 3.5
     - none
     - 21

The table above was measured with the previous line writer and one data macro per way, and has not been measured again with the banks. Its read-data
figures of the first three columns are those of ``make dv-read_bw_warm-s1``,
``dv-read_bw_evict_clean-s1`` and ``dv-read_bw_evict_dirty-s1`` on the tree
before the allocation register. The other rows come from the same tests run
with counters on the pipeline, the trackers and the agents, which were added
to the testbench for this measurement only, and the zero-load PUTX comes
from ``dv-table_wb-s1`` run with the same counters. The random order is the
eviction tests with their reads shuffled, run the same way, and is not in
the suite.

The table below compares the line writers on one tree, before and after
the write-data FIFO, with counters on the trackers' allocation and release
and on pvh_data's line writer, again for the measurement only. A PUTX's life
is counted for the PUTX allocated in the 8,000 cycles that start 1,500
cycles after the run's first PUTX, which is about the measurement window.
A slot is ready when its write condition holds, and its hand-off is the
cycle pvh_axim takes the line. On this tree ``dv-read_bw_warm-s1``,
``dv-read_bw_cold-s1`` and ``dv-latency-s1`` give 0.878, 0.851 and 6 and 6
cycles, as before.

.. list-table::
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Figure (seed 1)
     - Dirty mix, before
     - Dirty mix, after
     - Dirty, random order, before
     - Dirty, random order, after
   * - Read-data cycles with a beat
     - 0.593
     - 0.592
     - 0.666
     - 0.759
   * - Ready slot to hand-off, mean and worst (cycles)
     - 6.6, 47
     - 2.3, 7
     - 24.6, 62
     - 2.6, 17
   * - PUTX, allocation to tracker release (cycles)
     - 48.1
     - 46.0
     - 42.9
     - 22.7
   * - Cycles a line waits at pvh_axim before it is taken
     - one each
     - none
     - one each
     - none

The clean mix gives 0.595 in address order and 0.804 in random order with
either line writer.

Memory stays far from its limits. The dirty mix keeps about 37 writes in
flight, and AR, AW and W never wait for ready. Note that the warm test also
retries about 0.4 requests a cycle, so RSP out carries 0.8 messages a cycle
there. Its agents may keep 64 reads outstanding, and the write-back and
class reservations leave fewer trackers than that to reads.

Registered paths
----------------

A path from an input port has about 1.1 ns before its first register, and
a wide pick followed by a wide select takes most of a cycle, so the memory
master, the I/O port and the forward sender register their inputs and
their picks as below, and the intake queues its responses. The direct D3
loads of the AR and FWD registers keep their one cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Unit
     - Registered stage
     - Effect
   * - pvh_axim
     - A queued read is picked round-robin into a one-hot pick register,
       and the picked entry's ID and address are selected from it as AR
       loads. The entry leaves the queue and moves the round-robin pointer
       in the next cycle, from the pick register, and the pick leaves it
       out until then. A D3 read loads AR directly only when no read is
       queued and no write to its line is outstanding or on offer.
     - A queued read reaches AR one cycle later. A pick in the cycle after
       another sees the older pointer.
   * - pvh_axim
     - A write is pushed on a registered ready, which offers room for one
       push a cycle to one writer. The oldest FIFO entry not yet cleared to
       go is checked against the read table, and AW and W load from
       entries cleared in an earlier cycle.
     - A waiting writer gets ready the cycle after valid, and the line
       writer, whose ready stays high while there is room, is taken at
       once. A write reaches AWVALID three cycles after its push at the
       earliest.
   * - pvh_axim
     - The R ID is looked up in the read table in the handshake cycle, and
       the beat with its slot, bank and poison leaves for pvh_data and
       pvh_dmem from registers in the next cycle.
     - None at the ports.
   * - pvh_data
     - The write stage starts from a registered generation check and a
       one-hot slot, which selects the cut-through condition that is worked
       out for every slot from registers. The DATA out credits a send takes
       leave the counters a cycle later, and each agent's credit check is
       a register, set from the next count less the cycle's take.
     - None at the ports.
   * - pvh_data
     - The R and DATA in holds are registers, set from the queue counts and
       the registered arriving beats, and reach RREADY, o_dat_in_ready and
       the RVALID and DATA in valid seen inside through one AND. A nearly
       full I/O queue takes the other queues' urgency from its count and
       stored head, so the select keeps its request logic.
     - A held port waits for a beat that would have fit after a pop.
   * - pvh_data
     - Each beat of a slot has a full flag beside its byte mask, so the
       send and memory write picks no longer reduce the masks. The memory
       write pick is made a cycle ahead, a round robin over the slots that
       will be ready in the next cycle, and the banks read the picked slot
       from a register. The send slot is the read address whenever no
       other read has the port.
     - None at the ports.
   * - pvh_data
     - The memory write pick is made for both outcomes of the cycle's
       take, and the take selects one. The take is decided from registers:
       it yields to a due merge and to the I/O and atomic read requests
       rather than to their takes. A pick into an empty send candidate
       register is
       made from the registered jobs alone, because there is no candidate
       to leave out. The candidate's bank is read whenever its port is
       free, and the send decision, which waits for the credit check, only
       marks the read as a send. The reset gates the read ports' readies
       and no internal take.
     - None at the ports. A candidate that waits for a credit reads its
       bank every cycle.
   * - pvh_ras
     - A maintenance request is added to the outstanding count a cycle
       after its handshake, and BUSY also waits for that registered
       handshake, so the intake's ready reaches no adder.
     - None. BUSY clears in the same cycle as before.
   * - pvh_dmem
     - Whether the fill read's first step is free in the next cycle is kept
       in a register, which enables the address halves and the check
       stage's go. A block's dirty bit is queued with its slot in
       completion order, so the output register does not look it up
       behind the queue's read.
     - None at the ports.
   * - pvh_fwd
     - FWD and RSP credit pulses are registered on entry, and the credits a
       message takes leave the counters a cycle later. The credit check adds
       both back, so a credit is usable as early as before.
     - None at the ports.
   * - pvh_fwd
     - The jobs whose targets hold credits are registered, and a job is
       picked round-robin from that set into a candidate register. The
       candidate loads the output register in the next cycle with the
       targets that hold credits then, or is dropped, to be picked again
       later, if none does. The candidate is left out of the registered set
       and of the pick. The round-robin pointer follows the candidate
       register a cycle later, and the candidate's fields are selected by
       its one-hot register. A decision loads the output register directly
       only when there is no candidate and the registered set is empty.
       Both tables use the same pick (pvh_fwd_pick).
     - A job from the table reaches the output two cycles later than
       before. The zero-load path through the direct load is unchanged. A
       pick in the cycle after another sees the older pointer.
   * - pvh_fwd
     - The RETRY or CRD_GRANT message from pvh_req_in is not picked. It
       takes turns with the response candidate: whenever both are present
       and the output is free, the turn passes to the other, whether or not
       the one whose turn it was held a credit. With no candidate the
       message loads as soon as its agent holds a credit.
     - Unchanged while no response job waits.
   * - pvh_fwd
     - Every decision writes its job's fields, and the candidate writes
       back the targets it has not reached in every cycle it is the
       candidate. A forward decision marks its slot pending at once, and a
       register clears the mark in the next cycle if the decision loaded
       directly or had no targets. A direct load's credits are taken a
       cycle later from a flag and the registered targets.
     - None. The credit checks select no write enable of the job tables.
   * - pvh_req_in
     - The pick decides on flags registered from the tracker counters'
       next values: for each pool, room for one claim and room for two,
       whether classes 1 and 2 are short of their reservations, the atomic
       cap with one and two left, and the I/O and RAS caps. The pick loads
       the allocation register, which feeds the trackers and D0. The data
       buffer registers the pick itself for its slot clear.
     - None at zero load, because the register's cycle is the one the
       tracker write and the compare took before.
   * - pvh_req_in
     - The grant choice reads registered flags for each wait queue's head
       (past the age limit) and for each pair of heads (which is older,
       with the class order on equal ages). They are worked out from the
       ages the heads will have in the next cycle, with and without a pop,
       and the age of each queue's second entry is kept in a register for
       the case of a pop.
     - The same grants. A new age limit applies a cycle after its write.
   * - pvh_req_in
     - RETRY and CRD_GRANT go into a two-entry response queue that feeds
       pvh_fwd. A RETRY or a grant is decided only while the queue has
       room, which its registered count tells, so the RSP-out ready and
       pvh_fwd's credit counters no longer reach the decision.
     - None at zero load, because a message is at the queue output in the
       cycle after its decision. Under RSP-out back-pressure two messages
       can wait before the intake stops deciding, where one could before.
   * - pvh_req_in
     - Each source queue's head has its write-back, atomic, granted and
       class flags in registers, loaded from the entry behind the head or
       from the arriving request, with the pop as the last select. The pick
       starts from these flags rather than from a queue read.
     - None. The flags always match the head.
   * - pvh_req_in
     - The I/O request comes late from pvh_iocoh's operation table, so it
       stays out of the round robin over the queue heads and RAS. The
       registered pointer alone tells whether I/O would come first, and
       the request only selects at the end.
     - None. The winners are those of the full round robin.
   * - pvh_req_in
     - The write-backs and the other requests are picked by two round
       robins side by side, and whether a write-back can go chooses at the
       end. The other requests and the room flags they read assume that
       the cycle's grant goes.
     - None. The winners are those of one round robin.
   * - pvh_req_in
     - A retry reaches the retry counts a cycle late, from its registered
       one-hot source bit and class, and the reads of the counts add it
       back. The queue storage writes the slot past the tail in every
       cycle. The wait queues' non-empty flags, each source's flags for the
       grants it holds and each head's ready flag are registers,
       and each wait queue keeps a pointer two entries behind its head for
       the second entry's age after a pop.
     - None at the ports.
   * - pvh_tt, pvh_data
     - The intake's allocation blocks the look-up after a recovery at
       pvh_tt_done's outputs, behind the lowest-tracker pick, so the
       tracker number that pvh_data decodes into the kept slot's one-hot
       register does not wait for the intake's pick.
     - None.
   * - pvh_tt
     - A reply error, with its opcode, source, tracker and line, is
       registered before the error record, so the record's select is off
       the reply check.
     - The PROTOCOL record of a reply error reaches the log a cycle after
       its count, and ERR_LOST counts the event until then. A reply error
       takes the record from a timeout of that later cycle.
   * - pvh_tt, pvh_data
     - A clean reply after which its agent owes the tracker no data, and a
       WB_DATA beat from that agent for the reply's tracker in the same
       cycle, are registered apart in pvh_tt_done. Their AND drops the beat
       from pvh_data's DATA in port register ahead of the bank queues, so
       neither port reaches the other's tracker check or the slot write.
     - None at the ports. The PROTOCOL error of such a beat is counted a
       cycle after that of a beat refused at the port.
   * - pvh_tt
     - The completion grant is registered after its arbiter, which picks
       from the current readiness less the registered grant. A COMP_ACK
       that meets its tracker's last need loads the register while the
       arbiter has no request, and only selects at the end, after the
       reply check and an OR over the trackers that wait for the ack alone.
     - None. A tracker is granted in the same cycle as when its readiness
       was registered ahead of the arbiter, or in the cycle after its
       COMP_ACK.
   * - pvh_iocoh
     - The sets of operations ready for B and R are registered, and so is
       the oldest write still owed W data, which WREADY follows. The read
       engine selects the picked transfer by its one-hot grant, registers
       its length as it is and counts its beats up from zero, so neither an
       encoder nor an adder follows the R pick.
     - B and R are picked one cycle later.
   * - pvh_axim, pvh_iocoh
     - Error counts for the register block are registered where the events
       are found, independent of the detail queue.
     - A count reaches the register block one cycle after detection.

The round-robin arbiter, the memory master's picks over its 128-entry read
table and 64-entry write slots, and the package's lowest-set-bit functions
share one prefix OR of log depth rather than the carry chain of ``v & -v``.

Timing at the slow corner
-------------------------

The table gives the worst setup slack of each unit's endpoints after
full-size synthesis at the slow corner with the 1,739 ps clock, from
``make synth`` (its ``units.rpt``), over four rounds of pipelining. The
first run had to raise the synthesis memory limit to 8,192 bits, because
the tracker information array was then 4,352 bits of flops; the later runs
ran at the 4,096-bit limit. The registers column is the fourth run's.

.. list-table::
   :header-rows: 1
   :widths: 12 9 9 9 9 9 43

   * - Unit
     - First (ps)
     - Second (ps)
     - Third (ps)
     - Fourth (ps)
     - Registers
     - Worst path in the fourth run, start to end
   * - pvh_tt
     - -1,033
     - -474
     - -505
     - -242
     - 12,121
     - RSP in, through the reply check, to the timeout unit's error
       record; next the completion readiness register to the tracker
       control (-232) and RSP in to the tracker control (-202)
   * - pvh_data
     - -1,304
     - -391
     - -407
     - -232
     - 20,120
     - a bank pipeline's external read register, through the memory
       write take, to the early memory write pick; next the intake's queue
       read to the slot clear (-201)
   * - pvh_req_in
     - -818
     - -639
     - -669
     - -195
     - 6,871
     - a source queue's read, through the pick, to the pools' room flags
   * - pvh_axim
     - -1,177
     - -206
     - -242
     - -118
     - 14,699
     - the D3 decision's scrub flag to the AR register
   * - pvh_dcache
     - -469
     - -155
     - -195
     - -104
     - 12,931
     - the trackers' candidate valid to the D1 set register
   * - pvh_fwd
     - -1,130
     - -244
     - -266
     - -71
     - 6,901
     - the credits taken last cycle to a target's FWD credit count
   * - pvh_dmem
     - -1,075
     - -10
     - -24
     - -8
     - 10,983
     - the fill check's block register to the address split
   * - pvh_ras
     - -973
     - -319
     - -230
     - +61
     - 1,310
     - none failing
   * - pvh_iocoh
     - -701
     - -267
     - -361
     - +98
     - 3,968
     - none failing
   * - pvh_atomic
     - -1,042
     - -255
     - +96
     - +241
     - 2,428
     - none failing

The design had 456,466 cells in the first run, 448,877 in the second,
451,406 in the third and 458,008 in the fourth (92,296 registers). The
fourth round brought in the intake's allocation register, which took the
pool counters out of the RETRY, grant and allocation decisions, and then
registered the wait queues' aged flags and age order, the timeout unit's
group ages, the I/O read engine's length, the forward sender's pick
pointer, the memory master's read pointer, pvh_data's slot flags, early
memory write pick and send candidate read, the maintenance engine's
request count and the fill state's first step (see "Registered paths").
The worst path fell from -669 ps to -242 ps, and the synthesis tool's
layout estimate now meets the clock with 52 ps to spare, but 4,171
endpoints still fail. What is left is spread over the trackers' reply
and completion logic, the data buffer's pick after the atomic read take,
and the intake's pick into its room flags.

The estimate moves by 150 to 250 ps between trees that differ in
unrelated logic, and a rerun of one tree gives the same figures. The
third round's best figure was -496 ps.

Since the fourth run, pvh_data's memory write take is decided from
registers and the I/O and atomic read requests instead of behind their
takes, which removes the unit's worst path above. The intake now starts its
pick from registered head flags, runs its round robin in groups of eight
and lets the pick only select the next room flags (see "Request intake"),
which shortens its path from a queue read to the room flags.

``make synth`` of the tree with these changes, stashing, the
banks, the write-data FIFO and the coarse mode, gives 502,362 cells and
-193.7 ps with 2,552 failing endpoints, and ``make synth SYNTH_AGENTS=64``
gives the 64-agent build 659,423 cells and -415.8 ps with 11,785. The table
gives each unit's worst endpoint slack and failing endpoints in both.

.. list-table::
   :header-rows: 1
   :widths: 12 12 10 12 10 44

   * - Unit
     - 16 agents (ps)
     - Failing
     - 64 agents (ps)
     - Failing
     - Worst path at 16 agents, start to end
   * - pvh_tt
     - -194
     - 501
     - -281
     - 805
     - D3's valid register to the tracker control
   * - pvh_data
     - -185
     - 275
     - -203
     - 626
     - the intake's enable register to the kept slot's one-hot register
   * - pvh_fwd
     - -176
     - 381
     - -416
     - 2,114
     - the credit take register to the credits left; at 64 agents D3's hit register to the credits left
   * - pvh_req_in
     - -162
     - 1,344
     - -302
     - 8,033
     - the enable register to the wait queues' counts
   * - pvh_axim
     - -145
     - 16
     - -77
     - 44
     - R's ID to the count of reads out
   * - pvh_dmem
     - -106
     - 30
     - -84
     - 43
     - the fill queue's read pointer to the fill state
   * - pvh_iocoh
     - -56
     - 1
     - -65
     - 35
     - the read response's ready register to AR ready
   * - pvh_dcache
     - -21
     - 4
     - -302
     - 85
     - the allocation register to D1's pending flags; at 64 agents the
       trackers' pass candidate to D1's set register
   * - pvh_ras
     - +155
     - 0
     - +88
     - 0
     - 
   * - pvh_atomic
     - +256
     - 0
     - +277
     - 0
     - 

At 64 agents the forward sender's direct load and the intake's pick over
66 sources lost the most. The next round changed both, with no cycle added
to any path (see "Registered paths"):

* pvh_fwd: every decision writes its job and the candidate writes back its
  remaining targets, so no credit check selects the write enables of the
  job tables (4,096 target flops at 64 agents). We kept the direct load for
  multicasts, because its check is as deep for one target as for 64. What
  cost the time was the table's enables behind it.
* pvh_req_in: the write-backs and the other requests are picked side by
  side, so no head's request waits for the OR over all write-backs.
* pvh_req_in: the retry counts take a retry a cycle late and the wait
  queues' storage writes the slot past the tail in every cycle, so the pick
  reaches one register bit per source instead of the 9-bit counts and the
  queue storage.
* pvh_req_in: each head's ready flag, the wait queues' non-empty flags and
  each source's flags of the grants it holds are registers, which
  takes the enable's fanout and three compares off the start of the pick.
  A pointer two entries behind each wait queue's head takes two pointer
  steps off the path to the second entry's age.
* pvh_tt: the allocation blocks the look-up after a recovery at
  pvh_tt_done's outputs, so the kept slot's number in pvh_data no longer
  waits for the intake's pick.

The table gives the two units synthesized alone (see below), before and
after, as the worst setup slack and the failing endpoints.

.. list-table::
   :header-rows: 1
   :widths: 14 8 14 14 50

   * - Unit alone
     - Agents
     - Before (ps)
     - After (ps)
     - Worst path after
   * - pvh_fwd
     - 16
     - +26, none
     - +18, none
     - the FWD candidate register through its round robin
   * - pvh_fwd
     - 64
     - -254, 249
     - -18, 1
     - RSP-out ready (a port) to the RSP candidate register; the worst path
       inside the unit has +116
   * - pvh_req_in
     - 16
     - -16, 4
     - -70, 4
     - a free's pool (a port) to a room flag; the worst path inside the unit
       has +7
   * - pvh_req_in
     - 64
     - -180, 7,492
     - -90, 163
     - a wait queue's non-empty flag, through the grant choice and the
       pick, to the wait queue's count

A unit run moves by up to 100 ps between trees that differ in logic off
the path. The same intake without the pointer two entries behind the head
gave -3 ps (+25 ps inside the unit) at 16 agents and -20 ps (-3 ps inside
the unit) at 64 agents.

A unit can also be synthesized alone at full size with ``make synth-unit
UNIT=<unit>``, which writes ``build/synth_<unit>`` and its ``units.rpt``,
and ``UNIT_PARAMS=AGENTS=64`` gives the 64-agent build.
Its ports take the constraints' port delays, so a path that starts at a
port which a register drives inside the design (the allocation register
on i_alloc, for example) looks up to 500 ps worse than it is. Paths from
RSP in see the same delay as in the design. These figures are not
comparable with the table above, because the full synthesis optimizes
every unit together.

The table gives pvh_tt alone before and after the trackers' reply check,
the reply error register and the completion grant register (see
"Registered paths"), as the worst setup slack of the endpoints each path
ends at.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Path
     - Before (ps)
     - After (ps)
     - Change
   * - RSP in to the tracker control
     - -170
     - +156
     - reply check
   * - RSP in to the error record
     - 0
     - +144
     - reply error register
   * - Completion readiness to the tracker control
     - -73
     - none left
     - grant register
   * - Worst of the unit (i_alloc to the tracker control)
     - -170
     - -6
     -
   * - Failing endpoints
     - 157
     - 3
     -

After the changes the error record's worst path starts at the timeout
record's tracker register, and the registered completion grant's worst
input path starts at i_alloc_tracker (+171). pvh_req_in alone meets the
clock with 26 ps to spare at its room flags, from the free input, and with
57 ps from a source queue's read pointer, so the unit run does not show the
intake's path of the full synthesis, and the intake was left unchanged.

The drop of a beat beside a clean reply adds two registers to pvh_tt_done
(see "Registered paths"). pvh_tt alone, synthesized with ``make
synth-unit`` before and after the change, gives these slacks.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Endpoint
     - Before (ps)
     - After (ps)
     - Start
   * - the reply's outcome register (rsp_ends_r)
     - none
     - +242
     - RSP in
   * - the pairing register (beat_pair_r)
     - none
     - +689
     - RSP in
   * - tracker control, worst from RSP in
     - +78
     - +34
     - RSP in
   * - tracker control, worst from the allocation register
     - +27
     - -65
     - i_alloc
   * - worst of the unit
     - +27
     - -65
     -

The reply's outcome reads only registers for each tracker, and the reply
selects it like the reply check, so it adds no load on the RSP in fields
beyond the selected AND and its OR tree. The worst path after the change
is the allocation register's line compare into the tracker control, which
the change does not touch (before it, the candidate register to
o_clear_valid had the same +27 ps). It starts at a port with the
constraints' input delay (see above), and its 92 ps move between the two
runs is within the spread that unrelated logic gives. An earlier form of
the outcome that compared every tracker's pending agents with the reply's
source left RSP in to the tracker control at -8 ps.

The 502,362-cell synthesis above includes the two pvh_tt changes before
this paragraph. In it the trackers' worst path at 16 agents ran from D3's
valid register through pvh_proto and the decision's select into the
tracker control (-194 ps), and at 64 agents from D3's scrub flag on the
same way (-307 ps). At 16 agents the allocation register's line reached
D1's pending flags at -21 ps. The trackers now decode the decision
once, find an emptied pending set from registers, and let the pick only
mask the look-up after a recovery (see "Trackers and serialization"). D1
registers the way state of both sets that D0 reads, so the tracker pass's
set compare no longer reaches the state read. The trackers also used to
keep a second set beside the pending one, the agents that had replied, and
carried it in the RESOLVE and RECOVER passes. pvh_proto never read it, so
it was removed. We ran ``make synth-unit`` for both units before and after
these changes. The two pvh_dcache runs differ only in D1's registers, and
the tracker's runs cover every change above, the removal of the replied
sets included.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Path
     - Before (ps)
     - After (ps)
     - Start
   * - pvh_tt: the D3 decision to the tracker control
     - -63
     - +303
     - i_act
   * - pvh_tt: RSP in to the tracker control
     - +16
     - +120
     - RSP in
   * - pvh_tt: the candidate to the relook's slot clear (output)
     - +36
     - -35
     - cand_valid_r
   * - pvh_tt: failing endpoints
     - 16
     - 5
     -
   * - pvh_tt: registers
     - 17,060
     - 13,281
     -
   * - pvh_dcache: the tracker pass to D1's way state
     - +14
     - +374
     - i_pass
   * - pvh_dcache: the pass's bad address flag to D1's valid register
     - -3
     - -62
     - i_pass_bad

Both worst paths after the changes start or end at a port that a register
drives or loads inside the design, so the port delays make them read
about 400 ps worse than they are. o_clear_valid goes to pvh_data's slot
clear register, and i_pass_bad comes from the candidate's bad address
register. The second path runs through the D1 hold, whose logic only
gained the select of the registered way state, and its 59 ps move is
within the spread between runs.

With the tag copies in banks of fakeregfile_64x64, each bit of D0's set
address reaches 20 macro address pins and D1's set register. The full
synthesis put the D1 hold, behind copy A's read mux and the tag compare,
on the select of that address, and left the net driven by one unbuffered
AO21x1 (-421 ps at D1's set register, -314 ps at the macros). Two changes
took the address off that path, with no cycle added:

* D0's tag address and its take follow an early hold, which assumes that a
  tracker pass hits in any valid way that is not pending. When it is set
  and D1 goes on after all, D0 takes nothing for a cycle (see "Home
  pipeline"), so the address select no longer waits for the tag macros.
* Each tag copy gets its own address net, marked so that synthesis does
  not merge the two, so one gate drives 10 macros.

A scrub pass now also yields to a tracker pass whose set is busy, so
o_scrub_ready no longer waits for the pass's set compare, and i_pass_bad
no longer reaches it. In the full-size layout of pvh_dcache alone that
port-to-port path had failed by 37 ps. The table gives ``make synth-unit
UNIT=pvh_dcache`` before and after the three changes, as the worst setup
slack of each group of endpoints. The scrub turn (see "Errors and RAS")
came after these runs and has not been synthesized. It is a register, so
it reaches both readies and D0's set select early in the cycle, and the
tracker's set compare still reaches neither the scrub ready nor the set
select.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Endpoint
     - Before (ps)
     - After (ps)
     - Start after
   * - D1's set register
     - -537
     - +202
     - copy A's bank select
   * - the tag macros' address pins
     - -431
     - +64
     - D1's bank key
   * - o_scrub_ready
     - -21
     - +120
     - D1's scrub flag
   * - worst of the unit
     - -537
     - -16
     - the fill buffer's head
   * - failing endpoints
     - 263
     - 4
     -

The fill buffer's path, from its head register to the install's valid
register, had -7 ps before, and its move is within the spread between
runs. After the changes the paths from an input port to an output port of
the unit have at least +219 ps (i_vcrd_avail to o_act).

A later full synthesis put four pvh_data paths between -138 and -189 ps:
the slot clear register into a bank pipeline's old-bytes register, the
DATA-out credit counts into the output FIFO's head, the reset pin into the
same old-bytes register, and a pipeline's write register into the line
writer's round-robin pointer. Each was changed without a cycle added or a
change at the unit's ports:

* The slot clear also comes as its own one-hot register, which the bank
  pipelines AND with their one-hot write slot for the stale check, so the
  write stage's go no longer waits for a compare on the widely shared slot
  number.
* Each DATA-out credit check is a register, set from the next count less
  the take of the cycle, so the pick and the cut-through start from a flop
  instead of a 4-bit compare.
* The reset gates a memory or DATA-in beat only on its push into the
  queue. The cut-through to the bank pipelines leaves it out, since every
  control register behind it is held in reset.
* The line writer's next pointer is the prefix of the ready slots rather
  than of its one-hot pick, which takes one 64-bit prefix off the path.

The changes from the forward sender's job writes on were measured with
their units synthesized alone, except these pvh_data changes, which were
not. ``make synth`` of the tree after them gives 509,706 cells at 16 agents
and a worst setup slack of -341.8 ps at the slow corner, from the count of
pvh_data's atomic write queue (u_in.u_amo_queue.count_r) into a bank
pipeline's old-bytes register (x_old_r). The synthesis tool's layout
estimate of that tree meets the clock with 41 ps to spare. ``make synth
SYNTH_AGENTS=64`` gives 645,342 cells and -186.5 ps at the intake's pool
counts (u_req_in.u_pool.used_r), and a layout estimate of +61 ps.

RAMs
----

Every array over 4,096 bits sits behind the project's RAM wrapper.

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Ports
     - Macros
   * - Directory-cache data
     - 16 banks × 128 words × 256 bits
     - single port, no mask
     - 16 × fakeram7_256x256, half used
   * - Directory-cache tags, two copies
     - 128 × 8 × 35 bits each
     - 1R1W
     - 10 × fakeregfile_64x64 per copy, two banks of 5
   * - Data buffer, two banks
     - 64 × 288 bits each
     - 1R1W
     - 5 × fakeregfile_64x64 per bank

A directory-cache bank takes one fakeram7_256x256 with half its rows
unused, rather than two fakeram7_64x256, because one 256-row macro
(33.25 × 84.0 µm) is smaller than two 64-row ones (33.25 × 46.8 µm each).
In the reduced build a bank is 8 sets × 2 words × 256 bits, exactly 4,096
bits, which the wrapper would keep in flops. The 16 banks would then add
65,536 registers to the layout, so the wrapper's FORCE_MACRO parameter maps
every bank to a fakeram7_64x256, of which it uses 16 rows. ``syn/config.mk``
lists the macros of the reduced build.

The tag copies are the only array deeper than 64 rows in register-file
macros. The wrapper splits such an array into banks of 64 rows, so each
copy holds sets 0 to 63 in one bank of five fakeregfile_64x64 and sets 64
to 127 in another. Only the addressed bank is read, and a registered copy
of the set's top bit, one per macro column, picks the bank's word at the
output. The read keeps its one-cycle latency, the tag compare in D1 gains
one mux level, and a read of the row being written still returns the old
word, because that is what each macro does.

We do not use fakeregfile_128x64, although its pins are spread more thinly
(210 signal pins over 31.8 µm of one edge, against 208 over 25.6 µm on the
64x64). All of them are on M4 along the left edge, and the 128x64 abstract
starts its M4 power straps 24 nm from the inner end of those pins, where
the 64x64 and the 32x46 leave 72 nm. Both full-size layouts with the
128x64 tags (2 µm and 8 µm macro halo) stopped with router violations at
those pins. The banks cost ten more macros per slice (about 1,800 µm² of
macro area) and put twice the macro load on the tags' read address, which
layout buffers.

A beat of the data buffer sits in whole macros, so one beat is written
without touching the other and AXI read data may interleave beats of
different IDs. Queues, trackers, job tables, the pvh_dmem buffers and the
atomic operand store are flops, each array at or below 4,096 bits. The
largest of them is pvh_dmem's write buffer, 8 entries of 512 bits (4,096
bits), which stays in flops because a posted write merges into it one 32-bit
entry at a time. The memory master's read addresses (128 entries of 42 bits,
5,376 bits) also stay in flops, because every write compares its address
against all of them in one cycle, and so do its 64 write-slot addresses,
which every read compares against. Its write-data buffer holds four lines,
2,512 bits, below the limit. The directory cache's 16 write buffers (one
256-bit word each) and its fill buffer (two 512-bit blocks) are flops as
well.

Errors and RAS
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Event
     - Action
     - Logged as
   * - Correctable entry, tag or data-buffer error
     - corrected in use and written back, a corrected fill marks its block
       dirty
     - CORRECTED
   * - Uncorrectable entry (lookup, fill or scrub)
     - entry becomes S with all sharers and recover set where it is first
       found, broadcast RECALL, dirty data written back, entry I
     - UNCORR, once per entry
   * - Uncorrectable tag copy
     - pass killed, the other copy used and the bad one rewritten, pass
       replayed. Both copies bad drops the way
     - UNCORR, or one FATAL for both
   * - Uncorrectable data-buffer word
     - the beat is poisoned
     - UNCORR
   * - AXI read with RUSER set or an error response
     - data marked poisoned and carried on to agents, I/O (SLVERR) and
       atomics (no ALU write, poisoned result)
     - POISON
   * - AXI write error response
     - none beyond the log
     - MEMORY
   * - Unexpected message, missing credit, request from the owner, bad
       address
     - dropped, or answered with ERROR, entry unchanged
     - PROTOCOL
   * - Tracker timeout
     - tracker keeps waiting
     - TIMEOUT

Each unit counts its error events by type in the cycle it finds them, or
the cycle after, and pvh_ras adds these counts into ERR_COUNT whatever
becomes of the event's detail record. A directory-cache pass can find up to
16 events of one type (both tag copies of all 8 ways), and a directory-block
beat up to 8, so a count is five bits wide. The detail of an event (kind,
address, info) reaches the error log through a short queue in the unit. A
burst can overrun that queue and lose details, but never counts. The memory
master, for example, can find a poisoned read and a failed write in one
cycle, and the I/O port can reject an AW and an AR in one cycle.

pvh_ras registers the per-type sums of these counts before it adds them.
Each 32-bit counter, and ERR_LOST, is then added in two 16-bit halves in the
same cycle: the carry out of the low half selects the high half or the high
half plus one, which is formed beside it, so saturation and the register
timing stay as specified. The APB address is registered in the setup phase
and writes are decoded from that register, while read data is still taken
from the port address in the setup phase. A GO write to MAINT_CMD sets
MAINT_BUSY at once and the sequencer loads its first line a cycle later.

A beat that an I/O write replaces in full carries no poison. Otherwise
poison is never dropped or cleared by a merge. The scrubber walks every set,
way and word, one pass every SCRUB_RATE cycles, using idle D0
slots. It rewrites corrected words and hands each uncorrectable entry to a
recovery operation, whose line address it rebuilds from L.

D0 refuses a scrub pass whenever a tracker pass is on offer, even one that
waits for its set, so the scrub pass's ready does not wait for the
tracker's set compare. A stream of tracker passes that keeps a pass on
offer in every cycle could then hold a scrub pass off for as long as the
stream lasts. A scrub pass that has been refused for 16 cycles in a row
therefore has its turn. A
register is set in the next cycle, and from then on D0 refuses the tracker
pass until it takes the scrub pass. The scrub pass then waits only for its
own checks (its set free, D1 not held, room in the error queue, no scrub
report in progress), and no new tracker pass can enter ahead of it, so
without errors it is taken at most a few cycles after its turn. For
example, a scrub pass for the set of a pass just taken waits until that
pass has left D1 to D3 and its write buffer has drained. The pass scheduler
offers passes of free sets, so passes of one set alone cannot fill D0.
``dv-scrub-s1`` therefore drives its stream on the 8 blocks of each of six
sets and requires every scrub pass to be taken within 24 refused cycles,
and some of them to be refused 16 cycles beside a tracker pass.

Reset and initialization
------------------------

In reset no port accepts a transfer and no credit is issued. pvh_ras takes
its reset from i_rst_n, because APB must work from the first cycle after
reset. Every other unit takes it from core_rst_n_r, a register in pvh_top
that follows i_rst_n a cycle later. The large reset tree of the units then
starts at a register, not at the pin's 500 ps input delay, and the pin
drives only that register, pvh_ras and the output gate. The gate's paths
from the pin to the outputs run from port to port, and the constraints
check them for setup only (see the interface's reset section).

The units' valid, ready and credit registers take their reset value only at
a clock edge, and a cycle late, so pvh_top gates each of these outputs with
i_rst_n. They are then low in the first two reset cycles and at power-up
too. The reset must last at least two cycles, which pvh_top asserts in
simulation. The units are then in their reset state in the first cycle
after reset, and they leave it a cycle after pvh_ras does. No port shows the
difference, because the inbound readies wait for enable anyway and pvh_axim
drives RREADY and BREADY from its own reset input, which rises in the cycle
after reset ends. In the first two reset cycles the units still show their
old state behind the gate, and whatever they send to pvh_ras in the second
is lost in its reset.

After reset software programs DIR_BASE, DIR_BLOCKS, SLICE, the HASH masks and the
reservations, starts the sweep, which writes every directory block with I
entries, waits for it, and sets enable. Only then does the home grant its
inbound credits and accept I/O transfers. A reset in mid-traffic discards
every transaction, so the agents, memory and the I/O and APB masters are
reset with the home, and the carve-out must be swept again.

Stashing
--------

The interface specification gives what is seen at the ports, and the
messages model checks the rows below.

pvh_iocoh carries the hint (STASH and TARGET) from AW into the line
operation, which keeps its operation code (I/O full-line or partial write).
pvh_proto has the rows below. pvh_data sends DATA_STASH from the slot with
the target's DATA out credits, pvh_tt waits for the reply and requests the
pass after a drop, and pvh_ras holds STASH_CTRL, STASH_MASK and the two
counters. The package names the encodings DAT_DATA_STASH (3'd6),
RSP_STASH_KEPT (4'd14) and RSP_STASH_DROPPED (4'd15), which fill rsp_op_e,
the timeout phase 14 and the registers REG_STASH_CTRL (12'h0A0),
REG_STASH_MASK (12'h0A4), REG_STASH_KEPT (12'h0B0) and REG_STASH_DROPPED
(12'h0B4). Its hint structure, stash_hint_t, has the stash bit first and
the 6-bit target below it, and travels in the internal request, the
allocation and every pass of the tracker.

pvh_iocoh keeps the hint with the rest of AW in the op table and puts it
into the write's request. A read carries a clear hint, and a rejected
transfer makes no request at all. pvh_req_in passes the hint of an I/O
request on to the allocation and gives agent requests and RAS operations a
clear one.

The write's final pass checks the hint against STASH_CTRL.ENABLE, AGENTS
and STASH_MASK. A refused hint leaves the pass as it is without a hint and
counts one drop. The rows assume an accepted hint, and tgt is the target.
pvh_proto takes ENABLE and the mask from the configuration as two inputs of
its own. The final pass is the look-up of a line in I, and also of a line
in S whose sharers hold no agent of the build, because that look-up sends
no INV and no RESOLVE follows it. Entries never hold such an S, but we
still count its hint. Otherwise the final pass is the RESOLVE of the write
whose reply is anything but STASH_DROPPED. A partial write counts as
having no dirty owner data when its pass has reply_data clear, and a
look-up always counts so. The decision carries the stash in the fields
below, and D3 broadcasts them to every unit with the rest of the decision.

.. list-table:: Stash fields of the decision
   :header-rows: 1
   :widths: 34 66

   * - Field
     - Meaning
   * - send_valid, send_op DAT_DATA_STASH
     - the pass's send job is DATA_STASH, which a stash never puts in
       place of another send job
   * - stash_target
     - the agent that DATA_STASH goes to, in place of src
   * - need.stash
     - the tracker waits for the stash reply, or for a drop and its RESOLVE
   * - mem_rd with stash_read
     - a memory read that fills the slot for the copy alone
   * - stash_refused
     - the final pass refused the hint, and one drop is counted

.. list-table:: Stashing writes
   :header-rows: 1
   :widths: 14 22 40 12 12

   * - State
     - Pass
     - Actions
     - Next
     - Needs
   * - I
     - LOOKUP, final
     - memory write of the I/O data (strobed for a partial write), a
       partial write also reads the line into the slot, DATA_STASH to tgt
       once the slot is full
     - P(tgt)
     - memory write, stash reply, I/O release
   * - S
     - LOOKUP
     - INV to every sharer (tgt too) with acks to the home, memory write as
       without the hint
     - I
     - replies, memory write, I/O release
   * - P(o)
     - LOOKUP
     - RECALL to o (o may be tgt)
     - I
     - reply, I/O release
   * - I, after the INV_ACKs
     - RESOLVE, final
     - a partial write reads the line into the slot, DATA_STASH to tgt once
       the slot is full
     - P(tgt)
     - stash reply
   * - I, after RECALL_ACK
     - RESOLVE, final
     - memory write of the I/O data (strobed for a partial write), a
       partial write also reads the line into the slot, DATA_STASH to tgt
       once the slot is full
     - P(tgt)
     - memory write, stash reply
   * - I, after RECALL_DATA
     - RESOLVE, final
     - a full write discards o's data and writes its own, a partial write
       merges its bytes over o's and writes all 64, DATA_STASH to tgt once
       the slot is full
     - P(tgt)
     - memory write, stash reply
   * - P(tgt)
     - STASH_KEPT
     - none, no pass
     - P(tgt)
     - none
   * - P(tgt)
     - RESOLVE after STASH_DROPPED, or after DATA_STASH was cancelled on a
       poisoned slot
     - one drop counted
     - I
     - the pass through D3

DATA_STASH waits for every INV_ACK or the recall reply because the
channels keep no order. A target that was a sharer could otherwise take the
stash before its INV and then be invalidated as an owner. A line in I has
no copies, so its look-up is the final pass. The final pass of a partial
write that has no dirty data from an owner reads the line, and the memory
beats fill only the bytes the write left invalid. These copy beats set none
of the slot's valid bytes, so the slot's memory write still takes exactly
the I/O write's strobes, data and poison from the valid bytes, as without
the hint, whichever of the read and the write reaches pvh_axim first. The
copy's poison or error response sets a flag of its own that only cancels
DATA_STASH. A flag per beat that the copy has filled, together with the
I/O data loaded, arms DATA_STASH. We chose these flags over a strobe mask
kept beside the slot because they take 4 flops a slot (256 at 64 trackers)
where a mask takes 64 (4,096), and the line writer is left as it is.

The final pass adds one need, the stash reply, and pvh_tt reports the write
done to the I/O port once every other need is met, so B and the next write
of the AWID never wait for the target. The tracker completes only when the
reply is in, the RESOLVE after a drop has left D3, and its memory write has
been handed to pvh_axim, whichever comes last. The last condition is the
one PUTX already uses. It matters because the next tracker with the same
id reuses the slot, so a tracker freed before pvh_axim had taken its write
data would let the slot be cleared and refilled with another line before
the write read it, and a PUTX chained behind could overtake the older
write. The slot stays with the tracker until DATA_STASH has been read out
of it. A DATA_STASH job that finds a poisoned beat is cancelled, and
pvh_data reports the cancel to the tracker, which then takes the same
RESOLVE as after STASH_DROPPED. The RESOLVE of a drop carries
RSP_STASH_DROPPED as its reply in the pass, which tells it from the final
RESOLVE, and carries no data, so the tracker clears its flag of a reply
with data when it takes the drop. The owner's beats of a recall are in by
then, because DATA_STASH leaves only once the line is in the slot. While the tracker waits for nothing but DATA_STASH or its reply,
its timeout reports phase 14.

A STASH_KEPT or STASH_DROPPED is checked like any reply, against the
tracker's expected source (tgt) and kind. The counters take a kept reply,
and up to three drops a cycle (a reply, a cancel and a refused hint).
pvh_top ORs the cancel flags of all trackers into one drop, so pvh_data must
cancel at most one DATA_STASH a cycle. pvh_ras registers the events before
it adds them, as it does the error counts. An event therefore shows in its
counter two cycles after it reaches pvh_ras, and a write to a counter acts
before the events that reach the counter in the write's cycle. The counters
are added in two 16-bit halves like ERR_COUNT.

Coarse sharer vector
--------------------

The 64-agent build (AGENTS = 64) keeps the 25-bit entry. Its 16 sharer bits
name groups of 4 agents, bit g standing for agents 4g to 4g + 3, and the
6-bit owner field stays exact, so P, PS, forwards, owner replies and the
write-back races work as in the precise build. pvh_proto reads and writes
group bits in the rows below, the marked groups are expanded into a 64-bit
target vector, so pvh_fwd sends one multicast INV, and pvh_tt keeps a
64-bit set of pending replies per tracker. Builds of 16 or fewer agents are
unchanged.

.. list-table:: Rows that change in the coarse build
   :header-rows: 1
   :widths: 12 24 30 34

   * - State
     - Event
     - Precise
     - Coarse
   * - I
     - GET_INSTR
     - S{req}
     - S{group(req)}
   * - S
     - GETS, GET_INSTR
     - S + req
     - S + group(req)
   * - S
     - GETX, UPGRADE served as GETX
     - INV to the sharers but req, acks to req
     - INV to every agent of every marked group but req, acks to req, ack
       count = number of targets
   * - S
     - UPGRADE from a sharer
     - UPG_ACK
     - served as GETX (memory read, DATA_E with the ack count)
   * - S
     - ATOMIC
     - INV to the sharers, req included, acks to the home
     - INV to every agent of every marked group, req included, acks to the
       home
   * - S
     - I/O write, flush, invalidate
     - INV to the sharers, acks to the home
     - INV to every agent of every marked group, acks to the home
   * - P(o)
     - GETS, GET_INSTR
     - PS(o, {req})
     - PS(o, {group(req)}), the tracker keeps req
   * - PS(o, {r})
     - ACCEPTS, PUTS
     - S{o, r}
     - S{group(o), group(r)}
   * - PS(o, {r})
     - EJECT, PUTX reply
     - S{r}
     - S{group(r)}
   * - any
     - uncorrectable entry
     - S with every agent, RECALL to all
     - S with all 16 groups, RECALL to all 64 agents

GETS to a line in I still gives DATA_E and P(req). Recording S{group(req)}
there would let the requester store silently in M while the entry names no
owner. The UPGRADE row is the one real loss. A group bit can be set again
by another member after an INV took the requester's copy, so a marked group
does not prove that the requester holds the line, and answering UPG_ACK
would make it the owner of data it does not have. Memory is current in S,
so every UPGRADE in S reads the line and gets DATA_E, which costs one memory
read. For an EJECT or PUTX reply to FWD_GETS we write S{group(r)} only,
because the owner keeps no copy, and its group stays marked anyway when it
is the requester's.

With a target vector the ack count to the requester is the number of
targets, at most 63, which fits the 6-bit count of DATA_E. A home operation
can have 64 targets, so its tracker sets one bit per INV or RECALL target,
clears it on the matching reply and goes on when the set is empty. It never
counts. A multicast INV takes the FWD credit of every target, and the home's
acks come back at up to one a cycle on RSP in, so a recovery at 64 agents
waits at least 64 cycles for them. Its completion bound is the one that the
testbench applies to every request in every build, 20,000 cycles from the
request, and the recoveries of ``dv64-coarse_recovery-s1`` took 357 to 381
cycles from request to completion.

Groups include agents that never touched the line, so an INV can reach an
agent in any state. The messages model found one such case that the
precise build never sees: an agent whose EJECT was served still holds its
E data until WB_ACK, and a group member's GET_INSTR marks the group, so the
next GETX sends the agent an INV while it is in E. The agent drops the copy
and acknowledges, which the agent rules already require. The model runs are
described in the verification plan.

How the mode is built
~~~~~~~~~~~~~~~~~~~~~

A build of 64 agents keeps the 25-bit entry and reads each of its 16 sharer
bits as a group of four agents, so bit g stands for agents 4g to 4g + 3. The
owner field stays exact, so P, PS, forwards and owner replies work as in the
precise builds. The mode follows from AGENTS when the design is elaborated
(``coarse_build`` in the package is true above 16 agents), and the interface
specification gives the rows that change.

All of the mode sits in pvh_proto. Two generate branches, ``g_precise`` and
``g_coarse``, produce the same few signals, and the table below them is
shared by both modes.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Signal
     - Precise build
     - Coarse build
   * - ``marked``
     - sharer bits of agents of the build
     - sharer bits of groups of the build
   * - ``sharers``
     - the agents of the marked bits
     - every agent of every marked group (``group_agents``)
   * - ``req_mark``, ``replier_mark``
     - the agent's own bit
     - the agent's group bit (``agent_group``)
   * - ``others_acks``
     - population count of the INV targets
     - four times the marked groups, less one if the requester's group is
       marked (``group_ack_count``)
   * - ``upgrade_kept``
     - the requester's bit is set
     - zero, so every UPGRADE in S gets a memory read and DATA_E

The precise branch computes exactly what the table computed before, so a
build of 16 or fewer agents has the same logic and the same latency
(``dv-latency-s1`` still gives 6 and 6 cycles). Every row that invalidates
uses ``sharers``: a GETX or an UPGRADE masks out the requester's bit and
sends the rest one INV with acks to the requester, and atomics, I/O writes,
flushes and invalidates send INV to all of it with acks to the home. A read
adds ``req_mark``. A PS entry records ``req_mark`` as its waiter, and its
RESOLVE writes ``replier_mark | req_mark`` after ACCEPTS or PUTS and
``req_mark`` alone after EJECT or PUTX. The tracker needs nothing new for
that, because the pass already carries the requester (``src``) and the agent
that replied (``owner``). A recovery marks every group of the build
(``build_sharers``, also used for the entries that D3 and the fill path
rebuild) and recalls every agent.

The group expansion is wiring. Each group bit drives the bits of its four
agents, so an INV set costs the same AND with the requester's decoded id as
in a precise build, only 64 bits wide. It reads the entry and the pass from
the D3 registers, which D2 loaded with the corrected entry. The ack count
never counts 64 bits: it adds the 16 group bits, shifts the sum by two and
subtracts the requester's own mark. That is exact because every marked group
lies wholly inside the build, and an assertion compares it with the number of
INV targets. The largest count is 63, a GETX with all 16 groups marked.

Every 64-bit set that D3 produces is registered by the unit that keeps it,
in the D3 cycle, and the wide checks that follow start from those
registers. pvh_tt loads the set into the tracker's pending set, which
every reply on RSP in is checked against and which must empty before the
RESOLVE or RECOVER pass. A recovery therefore waits for 64 replies as a set,
never as a count. pvh_fwd loads the targets into its job table or straight
into the FWD output register, and the send takes one credit of each target
at once. pvh_data keeps DATA_E's ack count in its send job. The one wide
check inside the D3 cycle is pvh_fwd's direct load, which needs a credit for
every target of the decision. It is an AND over 64 targets where a precise
build has 16. It sets only the output valid, the register that clears the
job's pending mark and the flag of the credits taken, because the job's
fields are written whatever it decides (see "Registered paths").

The per-agent state grows with AGENTS as below. The pending sets of pvh_tt
are 64 bits in every build, but in a precise build the bits above AGENTS
are loaded with zero and never change.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Flops
     - 16 agents
     - 64 agents
   * - pvh_tt pending sets, 64 trackers
     - 1,024
     - 4,096
   * - pvh_fwd FWD job targets, 64 trackers
     - 1,024
     - 4,096
   * - pvh_fwd FWD and RSP credit counters (4 bits) and their input and
       take registers, and a direct load's targets
     - 209
     - 833
   * - pvh_data DATA out credit counters (4 bits) and their return and take
       registers
     - 96
     - 384

The request intake's own per-agent flops are listed under Request intake.

pvh_proto keeps no state and adds a 16-input population count and a 7-bit
subtract.

Protocol models
---------------

Two Murphi models in ``model/`` were checked with rumur before the RTL was
written, and ``make model`` runs them again (outside CI). The C that rumur
emits is compiled with ``-O2 -mcx16``.

``pvh_msg.m`` is the message protocol: 3 agents, 2 lines, 3 trackers with a
write-back reservation of 1, an operand store of 1 and a RAS cap of 1. It
has REQ with RETRY and CRD_GRANT, per-source request queues, the chains, the
states I, S, P and PS with the tables above, owner-to-requester data with
the dirty flag, acks counted by the requester, COMP_ACK, PUTX and EJECT
crossing forwards, UPGRADE losing to GETX, atomics (from the owner too) and
flush. Every channel is unordered, each message kind per agent and line is
its own slot, and a message that a state does not expect is an error. Data
is modelled as an age per copy: a store or an atomic makes every other copy
(memory, messages, slots) older, and every copy an agent may read must be
the latest. It checks single writer or multiple readers, that the directory
covers every cached copy, that no copy an agent uses is stale, that memory
is current for an idle I or S line, tracker and grant accounting, deadlock
(rumur's default check) and, as a liveness property, that from every state
all requests can complete.

With its STASH constant set, ``pvh_msg.m`` also has an I/O master that
writes full or partial lines on one AWID. A write is allocated once the
previous one has its B, the I/O port may hold two trackers (IO_CAP), and
each write carries a stash hint for any agent or none. The writes follow
the stashing rows above: invalidations and recalls first, the final pass
writing P(target), the memory write, B, DATA_STASH and the reply as
separate events, a home drop after a failed read for a partial write, and
the RESOLVE that writes I after a drop. Agents keep or drop a stash freely
and must drop it while a request or eviction for the line is outstanding.
Beside the checks above it checks that a partial write merges over a
current line, that a stash in flight has its target recorded as owner, that
DATA_STASH carries the written value, and, through the coverage and data
invariants, the stashed copy in the target's cache.

The full protocol at 3 agents and 2 lines had explored more than 30 million
states after ten minutes when we stopped it, so the two-line run is cut
down. In it an agent cache holds one line and has one request or eviction
outstanding, at most two agents have requests outstanding, agents never drop
S lines silently, and the home starts no flush. Two lines are still needed
there for trackers reused across lines, for retries and grants when trackers
or the operand store run out, and for the write-back pool. The same file is
also run at 3 agents and 1 line without those cuts (``msg_one_line`` in
``make model``), which covers flush and silent drops against every
interleaving on one line. A third run, ``msg_stash``, sets STASH at 3 agents
and 1 line with flush, so the stashing writes meet agent requests,
evictions, atomics, flushes and each other on one line. It keeps the
two-line run's cut of two agents with requests outstanding and has no silent
drops, which keeps it well under five minutes. The same stashing writer on
the two-line run's cuts, with one I/O tracker, had explored 2.46 million
states without an error, its queue still growing, when we stopped it after
seven minutes, so it is not part of ``make model``. What no run covers:
GET_INSTR (it differs from GETS only in the I row), I/O reads, I/O writes
and stashing across two lines (trackers reused by another line, and retries
while I/O writes hold trackers), poison other than the failed read of a
stashing partial write, the home's refusals of a hint (which look like a
write without one), reset in mid-stash, invalidate and recovery, QoS classes
and age ordering (grants go to any waiting source, and a new request is
retried while any source waits, which is stricter than pvh_req_in), credits
on the channels, the REQ queue blocking behind a write-back of the same
agent, and the directory cache (every lookup finds its entry at once).
Passes, the atomic and completion are taken as soon as they are due, because
they touch only their own line and tracker.

``pvh_pipe.m`` is the pipeline cycle by cycle: D0 to D3, 2 sets of 2 ways in
2 data banks, 4 blocks (3 in set 0, so that set evicts), 2 entries in one
word of block 0, 2 trackers, a one-block pvh_dmem buffer, the banks' write
buffers, pending and protected ways, the three park reasons with the
re-check, fills that install without a pass, victim readout, dirty victims
that need a credit, posted entry writes, and only the two stall rules.
Memory latency and AWREADY are free choices every cycle. It checks that a
lookup never reads a stale entry, that no way or write buffer holds a stale
entry, that every write of an uncached block is in memory or in pvh_dmem,
that a parked pass always waits for an event still to come, and, as
liveness, that every pass can complete. It leaves out ECC, the scrubber, the
tag copies, more than two entries per word and the CAM kill in D1.

At this size the model's banks follow the skew alone: way w of set s is in
bank w XOR s. The two ways of a set are then in different banks, and each
bank holds one way of each set, so a write buffered for one set sits in a
bank that the other set's D1 read can need. Adding the set-parity bit of
the real mapping would give every way of every set a bank of its own, and
no two passes could ever meet in one bank.

Note that with 2 sets the model never reaches stall rule 2, whatever the
mapping. A hold needs D1 to read a bank while D3 writes it and its buffer
still holds the write of the pass before, and stall rule 1 keeps those
three passes in three different sets. A copy of the model that asserts
that D1 never holds, without the liveness property, explored the same
2,572,163 states in 154 s with no error, and so did a copy without stall
rule 2 at all, with the liveness property. The model therefore checks the
banks' drains, victim readouts and fill installs, and the hold itself is
checked by the directory cache's unit test (its one-bank stream holds D1
for about one cycle a pass) and by the assertion that D3 never writes a full
buffer that does not drain.

.. list-table:: Model runs (``make model``, rumur with 8 threads)
   :header-rows: 1

   * - Run
     - States
     - Time
     - Result
   * - pvh_msg.m, 3 agents, 2 lines, cut down
     - 366,306
     - 50 to 128 s
     - no error
   * - pvh_msg.m, 3 agents, 1 line
     - 629,303
     - 57 to 154 s
     - no error
   * - pvh_msg.m, 3 agents, 1 line, stashing
     - 443,422
     - 80 to 155 s
     - no error
   * - pvh_pipe.m, data banks
     - 2,572,163
     - 328 s
     - no error
   * - pvh_pipe.m, way partitioning (``pipe_wp``)
     - 1,849,536
     - 150 to 226 s
     - no error
   * - pvh_pipe.m, way partitioning, 3 trackers (``pipe_wp3``)
     - 658,566
     - 97 s
     - no error
   * - pvh_pipe.m, way partitioning without claims
     - 117,907
     - 5 to 7 s
     - owed way taken, as required
   * - pvh_pipe.m, way partitioning with the mask wake sent at once
     - 11,211
     - under 1 s
     - park with a free way, as required

The times were taken on a shared 8-core machine with other jobs running
(load average 3 to 15), and most of each run is rumur's liveness check.
The pvh_pipe.m run with the data banks was made at a lower priority at a
load average of 40 to 50, and a first run of the same model at 35 to 48
took 1,442 s. With a write buffer per way it had explored the same number
of states in 124 to 497 s.
The way-partitioning runs were made with 4 threads (the two that must fail
with one, so that their traces are shortest) at a load average of 8 to 20,
through ``make MODEL_THREADS=4``.
The stashing run and the last runs of the other two messages runs were made
beside synthesis runs at a load average of 55 to 75, and they give the
upper ends of the messages rows. Adding the stash fields, which stay idle without STASH, moved the
two older counts slightly (from 366,375 and 629,364). We take this to be
rumur's heuristic symmetry reduction, whose choice of representative
depends on the state's layout, and did not check it further.

To check that the models can fail, we also ran them with single faults put
back: a requester that takes dirty owner data as clean, a tracker that
completes before the owner's reply, an atomic grant that reserves no operand
entry, an UPGRADE from a non-sharer answered with UPG_ACK, a fill that
ignores a queued write of its block, no first stall rule, and no re-check
before parking. Every one gave a counterexample. The stashing run was
checked the same way with five faults, listed with their counterexamples
as findings 5 to 9 below.

Way partitioning model
~~~~~~~~~~~~~~~~~~~~~~

Way partitioning by QoS class is not in the RTL yet, and the rules below
are the ones the model checks. Each of the three classes has an 8-bit way
mask, all ones at reset, and a zero mask is refused. A miss may take a
victim only among the ways of its tracker's class mask, even when other
ways of the set are invalid. Look-ups still compare all ways, and hits
update PLRU as before. D0 registers the class mask with the pass, D1 ANDs
it into the victim candidates, and D3 re-checks the current candidates
under the same registered mask before it parks a pass on PARK_WAY.

A way that becomes a candidate while misses wait on PARK_WAY in its set is
withheld from every pass for one cycle while its claim is decided. It is
then claimed for the pass that parked first among those whose current
class mask contains the way, and only that tracker is woken. When no
waiter's mask contains it, the way becomes an ordinary candidate and
nobody wakes, so a way that frees outside a waiter's mask costs that
waiter nothing. Only the claimer's pass may take a claimed way. The claim
ends when that pass allocates into it. Any other outcome (a hit, another
victim, a park on a fill or on PARK_WAY) releases it, and the way is
decided again for the next waiter. An error, a recovery, and the tracker
completing, timing out or being reset release it as well, and the model
has none of these. A claimer whose victim is dirty and finds no credit
keeps its claim while it waits on PARK_VCRD.

Buffer credits follow the same order. A credit that returns while passes
wait on PARK_VCRD is reserved for the one that parked first, only that
tracker is woken, and no new pass can take it. The reservation is used up
when its holder allocates over a dirty victim or posts an entry write, and
any other outcome passes it to the next waiter.

When a miss allocates a block, every other tracker whose line lies in that
block and that waits on PARK_WAY or PARK_VCRD, or has been woken with a
claim or a credit and not yet replayed, drops its claim and credit and
parks on the new way's fill. It then counts toward that way's protection
like any pass that found the way pending.

A mask write takes effect for passes that enter D0 after it, and it evicts
and moves nothing. It wakes every pass on PARK_WAY and releases every claim
on a way outside its claimer's new mask. That wake is held while any pass
in D1 to D3 carries a mask other than its class's current one, so a pass
that read the old mask and then parks in D3 is woken too (finding 11
below).

The runs set WAYPART in ``pvh_pipe.m``. Without it the file is the model of
the pipe run, which explored the same 2,572,163 states after the change
(395 s with 4 threads). In the main run, ``pipe_wp``, each of the 2
trackers stands for a class of its own, and both masks start with both
ways. Software may write either mask with any non-zero value between any
two cycles, at most twice in a run, which is the fewest writes that can
give both classes one way alone. Beside the checks of the pipe run, it
checks that no pass allocates a way that is claimed for another tracker or
still being decided (the owed-way check), that a claimed way stays a
candidate in its claimer's mask (or a mask wake is held) and its claimer is
woken or waits for a credit, that a tracker holds at most one claim, that a
reserved credit is free and its holder woken, and that the park order ranks
exactly the passes on PARK_WAY and PARK_VCRD. The parked-pass check now
reads the waiter's current mask, and a held mask wake counts as an event
still to come. The owed-way check passes over a pass that allocates the
very block that the claimer waits for, because the claimer then re-parks on
that fill and is served by it. The first run without claims stopped on
exactly that case.

With all of the pipe run's size it had explored 2.86 million states after
150 s with 4 threads, and with one set and no posted writes it needed
6,543,611 states and 373 s, most of it in the liveness check. The
way-partitioning runs therefore leave out the following:

* the second set, so a pass of another set never sits in D1 to D3 beside
  one of this set, credits are never contended across sets, and stall
  rule 2 and the banks' write buffers see one set only
* posted entry writes (RESOLVE passes), and so every RESOLVE pass
* read-only lookups except of block 2, so clean victims come from that
  block alone
* mask writes after the second
* a third tracker, except in ``pipe_wp3`` below

Cutting the banks' write buffers as well saved 8% of the states and made
the liveness check slower, so the runs keep them.

With 2 trackers, the one beside a waiter holds at most one way of the set
pending or protected, so a way never frees outside a waiter's mask, and
two passes never wait on PARK_WAY at once. A copy of the run whose claims
ignore the mask explored the same states, and copies with either case as
an invariant to break found neither. A second run, ``pipe_wp3``,
therefore has 3 trackers (three classes) on the same set. To fit, at most
two masks are set, to way 0 alone and before the first tracker starts,
every lookup writes its entry, and it keeps no entry ages. It checks
claims, parks, credits, deadlock and liveness but not data, and it
reaches both cases above. ``pipe_wp`` checks the data and the mask writes
in mid-traffic. With any two masks written before traffic, 3 trackers
needed 1,783,891 states and 329 s.

We put single faults into copies of the two runs to see that the checks can
fail. A D0 that ignores claims in its PLRU choice, a claim decision that
does not withhold the way, credits that a new pass may take although they
are reserved, and (in ``pipe_wp3``) claims that ignore the waiter's mask
each gave a counterexample. Three faults gave none. A claimer that drops
its claim when it parks on PARK_VCRD is not seen, because the owed-way
check follows the claim itself. Leaving out the re-park on allocation
explored 1,954,026 states (892,144 in ``pipe_wp3``) without an error.
Without it, a waiter whose block another pass allocates still hits when it
replays, and what it loses is the block's protection until then, which no
invariant here expresses. A D3 re-check under the class's current mask in
place of the registered one explored the same states as ``pipe_wp``,
because the held wake comes in the cycle in which the pass parks. With that
re-check and the wake sent at once, the run explored 1,812,825 states
without an error, so at this size a re-check under the current mask closes
finding 11 as well as the held wake does.

Decisions taken while modelling
-------------------------------

* The RSP out channel does not keep order, so a CRD_GRANT can reach an agent
  before the RETRY it answers. The agent keeps such a grant until a RETRY of
  that class arrives. The home counts a retry before it can grant it, so the
  RETRY is always on its way.
* After sending PUTX or EJECT an agent neither reads nor writes the line. It
  keeps the data only to answer a forward or RECALL, because the home may
  already have served the eviction and moved the line on.
* The owner recorded in P may still hold S while its UPG_ACK is in flight,
  and a downgraded owner holds S while its reply resolves PS. The coverage
  invariant accepts both.
* A posted entry write is flow-controlled like a dirty victim: it needs a
  place in pvh_dmem's block buffer, merged into an entry of its block or a
  free one, and parks on PARK_VCRD without one. D3 cannot refuse a write,
  and with AWREADY low for long a fixed store of posted writes overflows.
* Wake-ups use the park flags at the start of the cycle, and the re-check
  before parking sees installs and credit returns of the same cycle.
* Stall rule 2 holds D1 only when D1 reads the bank whose full buffer D3
  writes. Otherwise the buffer drains in that cycle.
* A stashing write takes effect in the model at its final pass, once every
  copy is gone and any dirty data is in the slot. Every other copy becomes
  older there and the slot holds the new line. In the RTL the memory write
  for a line in S may leave at the look-up, before the INV_ACKs, and the
  final pass may come before the owner's data beats. No agent can see
  either difference, because the line stays serialized behind the tracker
  and only a later tracker reads memory again.
* The final pass of a write to a line in S or P is the RESOLVE after the
  last INV_ACK or the recall reply, never the look-up, and DATA_STASH
  leaves only after it (finding 6 below).
* A partial write must merge over a current line, the owner's dirty data
  when it sent some and memory otherwise. The model asserts both, which
  checks that a RECALL_ACK or the last INV_ACK leaves memory current.
* The home's refusals of a hint (stashing disabled, a target outside the
  build, a masked target) look to every agent like a write without a hint,
  so the model's writes come with a hint or without one. A failed or
  poisoned read is a free choice of the home for a partial write that got
  no dirty data, and it drops the stash.
* The I/O master uses one AWID and starts a write only after the previous
  one's B, and the port may hold two trackers. A new write can therefore
  meet the previous write's stash in the line's chain.
* An agent whose one-line cache holds another line drops a stash, which is
  one of the reasons an agent may choose.
* A claim is decided in the cycle after its way frees, from the waiters and
  masks of that cycle, and D3's re-check sees the decisions of its own
  cycle. A way freed by an install is thus decided after a pass that the
  same install sent to PARK_WAY has parked, and that pass can get it.
* PARK_WAY and PARK_VCRD share one park order. A pass that is woken leaves
  it and joins at the back if it parks again, also after a mask write's
  wake.
* A claimer's D1 choice keeps the usual order (an invalid way, the PLRU
  way, the lowest candidate) over its candidates, which include its claimed
  way. It may therefore pick another way, which releases the claim.
* A credit holder that allocates over a clean victim needs no entry, so it
  passes the credit on.
* The re-park on allocation also takes a posted entry write of the block
  that waits on PARK_VCRD. It writes the cache after the fill instead.
* The mask write's wake is held while a pass in D1 to D3 has a registered
  mask other than its class's current one, compared per stage. A second
  write that restores the old mask ends the hold early. That is safe,
  because such a pass then parks under its class's current mask.
* The model's mask writes may repeat the current value, and such a write
  still wakes the passes on PARK_WAY.

Model findings
--------------

Each case below was found with a model and fixed in the spec, and the
top-level tests must reproduce it. The directed tests are described at
the end of the verification plan.

1. CRD_GRANT before its RETRY (``pvh_msg.m``). With trackers full, agent A's
   GETS is retried, a tracker frees and the home grants A's class at once.
   The CRD_GRANT reaches A before the RETRY, and A has no retried request to
   use it for. Fixed by the agent rule above. Test: test_grant_before_retry.
2. Stale copy after an EJECT (``pvh_msg.m``). A holds a line in E and sends
   EJECT. The home serves it (entry I, WB_ACK on its way), B's atomic runs on
   the line and changes it, and A still holds the old data until WB_ACK
   arrives. A load from A in that window returns a stale value. Fixed by the
   rule that an agent does not use a line it is evicting. Test:
   test_eject_then_remote_write.
3. Park on an installed fill (``pvh_pipe.m``, with the re-check removed).
   Tracker 1 misses block 0 and parks on the new pending way. Tracker 2's
   lookup of the other entry of block 0 reads pending in D0, the fill
   installs while the pass is in D2, and D3 parks it on a way that is no
   longer pending, so no install will ever wake it. Fixed by the re-check,
   which also sees an install in the same cycle. Test:
   test_park_on_installed_fill.
4. Posted writes without a place (a gap found while writing ``pvh_pipe.m``,
   not a rumur counterexample). A
   RESOLVE that misses must hand its entry to pvh_dmem in D3, which cannot
   stall. With AWREADY held low and RESOLVE passes missing on many blocks, a
   store sized to the trackers fills, because a tracker that completes can
   post again before its earlier write has left. Fixed by giving posted
   writes a buffer credit, shared with victims. Test:
   test_posted_write_stall.

The stashing run found no error with the rules as specified. The cases
below are its counterexamples with one of those rules taken out. Case 6
decided which pass is final for a line in S or P. The others confirm rules
that the stashing design already had, and each becomes a directed test.

5. Stash kept with a request outstanding (``pvh_msg.m``, agent rule 8
   removed). Agent B's GETS waits in the home's request queue while a
   stashing write to the line in I names B. B keeps the stash and replies
   STASH_KEPT, the write completes, and B's GETS then finds B recorded as
   owner and gets ERROR. Fixed by agent rule 8. Test:
   test_stash_target_pending.
6. DATA_STASH ahead of the INV (``pvh_msg.m``, final pass taken at the
   look-up of a line in S). The line is in S{A, C}, and a stashing write
   names A. Its look-up sends INV to A and C and DATA_STASH to A together.
   The stash reaches A first, while A still holds S, so A would take E over
   a copy that the INV then removes, and the entry would name an owner with
   no copy. Fixed by taking the final pass after the last INV_ACK or recall
   reply. Test: test_stash_sharer_target.
7. Tracker free before the reply (``pvh_msg.m``, completion at B). A
   stashing write to a line in I names A, sends DATA_STASH and gets its B,
   and its tracker completes. C's GETS, waiting behind it, finds P(A) and
   sends FWD_GETS to A before the stash arrives, so A owns nothing. Fixed by
   the stash reply need. Test: test_stash_chained_request.
8. No I after a drop (``pvh_msg.m``, the RESOLVE after a drop removed). A
   drops the stash, the entry stays P(A) with no copy anywhere, and the next
   GETS forwards to an agent that owns nothing. Fixed by the RESOLVE that
   writes I. Test: test_stash_dropped_then_read.
9. Memory write lost behind a stash (``pvh_msg.m``, B and completion of a
   stashing write not waiting for the memory write). A stashing partial
   write to a line in I gets its B, its memory read fails, the home drops
   the stash and writes I, and the tracker completes while its memory write
   is still queued. The slot goes with the tracker, so memory keeps the old
   line of an idle uncached line. The kept path has the same fault, though
   the shortest trace does not show it. Fixed by completing only after the
   memory write has been handed to pvh_axim, on both paths. Test:
   test_stash_wstall.

The way-partitioning runs found the two cases below before any of the
RTL was written. The rules above close both.

10. A waiter starved by newer misses (``pvh_pipe.m``, way partitioning
    without claims, where a way that frees wakes every waiter of the set).
    Both classes have way 0 alone. Tracker 0 misses block 2 and allocates
    way 0, and tracker 1 misses block 0 and parks on PARK_WAY because way 0
    is pending. The fill installs and protects way 0 for tracker 0, whose
    replay hits and completes, and way 0 frees and wakes tracker 1. Tracker
    0 then starts a miss of block 1 and reaches D0 before tracker 1
    replays, so it takes way 0 again. Tracker 1 finds way 0 pending and
    parks, and the same can repeat for as long as tracker 0's class keeps
    missing in the set. In the RTL this is class 2 with way 7 alone and
    class-0 misses that always reach D0 first. Fixed by claims. Test:
    test_waypart_claim.
11. A park under a replaced mask (``pvh_pipe.m``, way partitioning with the
    mask write's wake sent at once). Tracker 1's class has way 0 alone.
    Tracker 0 allocates way 0 for block 1, and tracker 1's miss of block 0
    reads mask {0} in D0 while way 0 is pending. In the next cycle software
    writes {1}, and the wake finds no pass parked. In D3 the pass re-checks
    under its registered mask {0} and parks on PARK_WAY, while way 1 is
    invalid and in its new mask. Way 1 is a candidate already and way 0 is
    outside the mask, so neither will ever wake it. Fixed by holding the
    wake until the pass has left D3. Test: test_waypart_mask_write.
