Design review
=============

The plan was reviewed before design work by readers who had only the
requirements and the plan, and who worked concrete cases through it. A
second review of the refined plan followed, and the protocol models added
their own findings. Rows 24 and 25 come from a later review of the
intake's allocation register, by a reader who had only the requirements
and the plan. Rows 26 to 31 come from two later reviews of the same kind,
one of stashing and one of the directory cache's data banks and the
line-write rate. Every fault below was fixed in the specification. Tests named
test_* are top-level tests. Two later reviews of the same kind, of the read
ahead on a directory miss and of the set-aware pass scheduler with D0's
buffered-write rule, have a section of their own.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - 1
     - Owner o has a PUTX outstanding when R's GETX is forwarded to it, and
       o replies to the home under R's tracker. R's COMP_ACK frees the
       tracker first, it is reused for a GETS on another line owned by o,
       and the late reply resolves that PS wrongly and overwrites its slot.
     - critical
     - Owners reply to the home only for FWD_GETS, FWD_GET_INSTR and
       home-requested forwards. A tracker completes only when nothing
       addressed to it can still arrive, and replies are checked against
       the expected source and type.
     - test_putx_fwd_getx, pvh_msg.m
   * - 2
     - R's COMP_ACK arrives before owner o's ACCEPTS, the tracker frees, and
       its successor finds PS with no tracker, which starts a false recovery
       or refuses o's next request.
     - major
     - A tracker leaves the CAM, wakes its successor and frees only after
       its last entry write has left D3. The RESOLVE pass is one of its
       needs.
     - test_ps_late_reply, pvh_msg.m
   * - 3
     - With AWREADY held low at 0.2 directory misses a cycle, the ninth dirty
       victim has nowhere to go, its block reverts to the stale memory copy
       and two agents can hold M.
     - critical
     - pvh_dmem has an 8-block victim buffer handed out as credits. A miss
       with a dirty victim and no credit parks and replays. Writes in flight
       raised to 64.
     - test_random_wstall, pvh_pipe.m
   * - 4
     - D2 corrected only the requested entry while D3 wrote all 8 back, so a
       flip in a neighbour was stored unlogged and later paired with a
       second flip.
     - critical
     - D2 checks and corrects all 8 entries, D3 writes the corrected word,
       and each correction is logged.
     - test_ecc_neighbour
   * - 5
     - Every way of a set pending: a parked miss is woken by the first fill
       and evicts that fresh way before its own parked passes replay, and
       this repeats for every fill.
     - major
     - A freshly installed way is protected from victim choice until the
       passes parked on it have replayed.
     - test_set_conflict, pvh_pipe.m
   * - 6
     - A scrub pass reads a pending way's old word, a fill beat lands, and
       the scrub's D3 write puts the victim's entries into the new block.
     - critical
     - No pass writes a way that is pending or being evicted, and the
       scrubber skips them.
     - test_scrub
   * - 7
     - The tag write took a D0 slot and the fill install was a pass, so a
       directory miss cost 4 or more passes and read beats were capped near
       0.80 a cycle.
     - critical
     - Tags are written in D3 through the tag RAMs' write port, and fills
       install and release parked passes without a pass. A miss costs 2
       passes.
     - test_read_bw_cold
   * - 8
     - Evictions, grant round trips and queueing were missing from the
       tracker budget, and with dirty evictions 66 trackers were needed.
     - critical
     - Budget redone, memory data cut through to DATA out, write-backs take
       freed trackers ahead of grants, D1 and D3 meet through a write buffer
       per macro. Eviction mixes are reported beside the bandwidth test.
     - test_read_bw_warm, test_read_bw_evict_clean, test_read_bw_evict_dirty
   * - 9
     - With trackers full, every request costs a RETRY, a CRD_GRANT and a
       resend, so REQ and RSP out need about 1.3 messages a cycle for 0.425
       lines.
     - critical
     - Both channels are budgeted at one message a cycle, the bandwidth
       tests keep at most 4 requests outstanding per agent, and saturation
       is measured apart.
     - test_retry, test_saturation
   * - 10
     - Atomic operands sank into the line slot, and the recalled line or the
       memory read then overwrote them or lost the owner's bytes.
     - critical
     - pvh_atomic has an operand store for 8 atomics, and operand beats go
       there.
     - test_atomic
   * - 11
     - Tag correction before the 8-way compare (about 2.1 ns) and D0
       arbitrating 64 trackers (about 2.0 ns) missed the 1.739 ns cycle.
     - major
     - D1 compares copy A's raw tags while ECC is checked in parallel, and
       pvh_tt offers one registered candidate a cycle.
     - make synth, slow-corner paths through D0 and D1
   * - 12
     - 32 writes in flight capped writes at 0.26 a cycle with a 120-cycle
       write response.
     - critical
     - 64 writes in flight, and the test states the write response latency.
     - test_read_bw_cold
   * - 13
     - At a 64K-line footprint (25% directory hits) only about 0.28 requests
       a cycle are possible.
     - major
     - The throughput test's footprint fits the 16,384-line reach, and the
       larger-footprint figure is reported.
     - test_throughput, test_throughput_large
   * - 14
     - Data-buffer rows straddled beats, so a lone beat write clobbered the
       other beat and interleaved R beats broke assembly.
     - major
     - Two 1R1W banks, one per beat, each in whole macros.
     - test_random (interleaved R beats)
   * - 15
     - The reduced build stayed above 40,000 cells.
     - minor
     - The reduced build also has 16 trackers and 16 reads and writes in
       flight.
     - make pnr
   * - 16
     - The home drops PA[8:6], so scrub recovery and range flushes know only
       L and cannot name the line to the agents.
     - major
     - Every tracker keeps the full line address, and operations the home
       starts rebuild PA[8:6] from SLICE and the HASH registers.
     - test_flush (range), test_scrub (recovery), test_maint_hash
   * - 17
     - A pass reads pending in D0, the fill installs before D3, and the pass
       parks on a way no install will wake.
     - critical
     - D3 re-checks pending, candidates and credit before parking,
       including events of the same cycle, and replays if the event
       happened.
     - pvh_pipe.m, test_park_on_installed_fill
   * - 18
     - Dirty owner data sent on FWD_GETX is taken as clean, the requester
       later EJECTs it, and the last stores are lost.
     - critical
     - OWNER_DATA carries a dirty flag, and the requester holds M from
       arrival.
     - pvh_msg.m, test_putx_fwd_getx
   * - 19
     - A credit grant reserves a tracker but no operand entry, so the
       granted ATOMIC finds the operand store full and must be retried.
     - major
     - Atomic-only grants (amo bit) reserve both.
     - pvh_msg.m, test_atomic_retry
   * - 20
     - A far atomic from the line's owner: the table had no row for it.
     - major
     - Served, with the owner recalled first like any other owner.
     - pvh_msg.m, test_atomic
   * - 21
     - CRD_GRANT reaches the agent before its RETRY, and the agent has no
       retried request to use it for.
     - major
     - The agent keeps the grant until the RETRY arrives.
     - pvh_msg.m, test_grant_before_retry
   * - 22
     - An agent still reads its clean copy after the home has served its
       EJECT and another agent has changed the line.
     - major
     - An agent never uses a line it is evicting.
     - pvh_msg.m, test_eject_then_remote_write
   * - 23
     - Posted entry writes pile up while AWREADY is low, beyond any fixed
       store, and D3 cannot refuse one.
     - critical
     - A posted write merges into the pvh_dmem buffer entry that holds its
       block, or takes a free entry with a credit shared with victims, or
       parks on PARK_VCRD after the same re-check as a victim.
     - pvh_pipe.m, unit_dmem, unit_dcache,
       test_posted_write_stall
   * - 24
     - A tracker frees while a class 0 request is retried. In the next
       cycle the grant goes to the waiting source and the pick allocates a
       new class 0 request, both on the same registered room flag, and the
       granted resend finds no tracker. A waiting write-back's claim on a
       freed shared tracker meets a grant the same way.
     - major
     - Each pool also has a registered flag for room for two claims, and a
       new request beside a grant needs it. A write-back that can go stops
       the grant. The free count never goes below zero and a granted
       resend always finds a free tracker, both asserted and proved.
     - formal req_in, unit_req_in, test_saturation
   * - 25
     - Two requests for one carve-out line are allocated in consecutive
       cycles. The first becomes a chain tail before its address check,
       and the second links behind it and is later served as an ordinary
       line, so an agent reads and then overwrites a directory block.
     - major
     - The check result is written into the tracker, and a tracker with a
       bad address never becomes a tail, so the second request is checked
       on its own and both are answered with ERROR.
     - unit_tt, formal tt, test_bad_addr_chain
   * - 26
     - A stashing write's target keeps the line while AWREADY and WREADY
       are held low. The tracker completes on STASH_KEPT, its id is reused,
       the slot is cleared and refilled with another line, and the queued
       memory write of the stashed line then writes that data. A dropped
       stash does the same, and a PUTX chained behind can overtake the
       older write.
     - critical
     - The stash tracker completes only after the target's reply and after
       its memory write has been handed to the memory master, on both
       paths.
     - unit_tt, test_stash_wstall
   * - 27
     - A stashing partial write to a line in I rebuilt the whole line from a
       memory read and wrote all of it, so a double-bit error or SLVERR on
       that read poisoned good bytes for good, stored garbage or lost the
       I/O master's bytes.
     - major
     - The memory write carries only the I/O write's own strobes and data,
       as without the hint. The read builds the stashed copy alone, and a
       poisoned or failed read drops the stash.
     - unit_data, test_stash_partial_bad_read
   * - 28
     - With each way's data split by set parity, passes to sets 0, 32, 64
       and 96 of one way find their bank's write buffer full twice in a
       row and run at 0.67 passes a cycle, below the 0.85 the eviction
       mixes need.
     - major
     - 16 banks with the ways skewed across them, way w of set s in bank
       (w XOR (s[3:1] XOR s[6:4]), s[0]). The 8 ways of a set stay in 8
       banks, and the skew is known in D0.
     - unit_dcache pass-rate streams, pvh_pipe.m, the eviction mixes' D1
       hold figures
   * - 29
     - A line writer matched to the W channel is 85% busy in the dirty
       eviction mix, so PUTX data waits about 6 cycles for W, PUTX
       trackers live about 23 cycles and the mix needs 67 trackers.
     - major
     - The memory master takes line data into a write-data FIFO of 4
       lines, and the push is the hand-off at which a tracker with a memory
       write may complete. The data buffer reads both beat banks in one
       cycle and can push a line every second cycle.
     - unit_lw, the dirty eviction mix
   * - 30
     - A stashing partial write to a line in I reads the line for the
       copy, the read returns poison, and the poison lands in the slot's
       beat. The stash is dropped, but the memory write reads the same slot
       and writes the I/O master's bytes as poisoned.
     - major
     - The copy read's bytes set no valid or poison bit of the slot. Its
       poison is held in a flag of its own that only cancels the stash, so
       the memory write carries the I/O writer's poison alone.
     - unit_data, test_stash_partial_bad_read
   * - 31
     - An uncorrectable entry in the reduced build (4 agents) would be
       rebuilt with all 16 agents as sharers, and the recovery tracker
       would wait for acks from agents that do not exist.
     - critical
     - None needed. The recovery sharer vector and the broadcast targets
       already come from the build's agent count, and sharer bits above it
       are asserted zero.
     - dvr-ecc_double, dvr-ecc_neighbour

Review of the coarse sharer vector
----------------------------------

A reader who had only the requirements and the plan worked cases through
the coarse mode of the 64-agent build, where each sharer bit stands for a
group of 4 agents. The plan was fixed for each finding. The 64-agent tests
named here are in the 64-agent test list and passed with seed 1.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - 32
     - The atomic's INV went to every agent of the marked groups but the
       requester. Agent 5 holds S with value 10 under S{group 1} and sends
       ATOMIC ADD +1. Agents 4, 6 and 7 are invalidated, memory becomes 11
       and the entry I, but agent 5 still reads 10, and a later GETX from
       agent 9 gets DATA_E with 0 acks beside that stale copy.
     - critical
     - An atomic invalidates every agent of every marked group, the
       requester included, with acks to the home, as in the precise build.
       Only GETX and an UPGRADE served as GETX leave the requester out. I/O
       writes, flushes and invalidates include everyone.
     - dv64-coarse_atomic_sharer, msg_coarse_one_line (with the
       requester left out it breaks directory coverage in 6 steps), formal
       proto64
   * - 33
     - The coarse row gave S + group(req) for a GETS in I too, which
       answers DATA_E. Agent 5 gets E and stores silently to M, a GETS from
       agent 9 is then served stale data from memory, and a GETX from agent
       12 invalidates the dirty line without a write-back. Coverage in the
       coarse sense alone does not catch it.
     - major
     - GET_INSTR in I and GETS or GET_INSTR in S give S + group(req). GETS
       in I stays P(req). The checkers also require that an agent in E or
       M is the recorded owner of a P or PS entry.
     - dv64-coarse_gets_then_readers, dv64-coarse_random, msg_coarse and
       msg_coarse_one_line (with S recorded both fail the ownership check
       in 3 steps), formal proto64
   * - 34
     - The ack count stayed 5 bits wide while a GETX to a line with all 16
       groups marked needs 63 acks in DATA_E. A flush, I/O write, atomic or
       recovery there waits for 64 acks, which a 6-bit count wraps to 0, so
       its tracker would complete with invalidations in flight.
     - minor
     - DATA_E and UPG_ACK carry a 6-bit count (at most 63). The home waits
       on its tracker's 64-bit set of pending replies and never counts.
     - dv64-coarse_getx_all_groups, dv64-coarse_flush_all_groups, formal
       proto64 (the count in DATA_E). The model's trackers wait on a set of
       replies, but no run has more than 3 targets.

Findings of the unit tests
--------------------------

Row 35 comes from a failing seed of a unit test and not from a review. The
fault was in the testbench, and the specification was left as it was.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - 35
     - The data buffer's unit test wanted every injected bit flip in the
       error detail log. In seed 33 an atomic read a word with two flipped
       bits once, while bank 1's detail entry still held the event that
       bank 1 had reported a cycle earlier. The new event's detail was
       dropped, as the log allows, and the run stopped on a flip never
       logged.
     - minor
     - The test checks every error count exactly and allows a missing
       detail only behind its source's held entry or at a reset. A
       busy-log phase and a reset with a detail in flight make sure that
       both cases run.
     - unit_data, which runs seed 33 among its fixed seeds

Review of the read ahead and the pass scheduler
-----------------------------------------------

A reader who had only the documents and the top's ports worked cases
through two later changes. One is the read ahead on a directory miss. The
other is the set-aware pass scheduler with D0's buffered-write rule.
For the read ahead the cases were a read meeting a write-back or an I/O
write of its line, in either order, poison, SLVERR and DECERR on a read
that is used or dropped, the owner's own request answered with ERROR, a
reset with reads out, an owner that evicts while its forward crosses the
discard, a lookup that reaches the home next to the install of its block,
and a parked lookup beside a neighbour's uncorrectable entry. For the
scheduler they were requests for one line in consecutive cycles while
other sets keep it busy, one hot set beside many others, scrub turns, and
a pass taken while its set's last write still sits in a write buffer. None
of these cases showed a fault in the text, and the test_review tests run
the ones that no earlier test ran (``doc/verification.rst``). The one fault
found is in a budget.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - 36
     - The set-aware scheduler offers a pass request to D0 within 8 ×
       TRACKERS + 3 cycles in which D0 is ready, and at 4 trackers tt_done
       finds a request still not offered after 24 such cycles, where
       TRACKERS + 2 gives 6. The Grant bound took W_D0 = (TRACKERS
       + 3) × (S_D0 + 1) = 6,365 as the figure of the pass scheduler, and
       from it W_pass, W_way, T = 260,395 and H ≤ 16,665,298, which the
       README repeated. With the scheduler these were no longer bounds.
     - minor
     - The Grant bound takes W_off = 8 × TRACKERS + 3 from the proofs and
       W_D0 = (W_off + 1) × (S_D0 + 1), 49,020 in the full build, and
       composes T and H from them.
     - formal tt_offer and tt_done on the scheduler (35 cycles at 4
       trackers), test_review_hot_set_wait
