Design review
=============

The plan was reviewed before design work by readers who had only the
requirements and the plan, and who worked concrete cases through it. A
second review of the refined plan followed, and the protocol models added
their own findings. Rows 24 and 25 come from a later review of the
intake's allocation register, and row 26 from a review of line writes at
the W channel's rate, each by a reader who had only the requirements and
the plan. Every fault below was fixed in the specification. Tests named
test_* are top-level tests.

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
     - A line writer matched to the W channel is 85% busy at 0.425 writes a
       cycle in the dirty eviction mix, so a PUTX waits about 6 cycles on
       average to hand its line over, its tracker lives about 23 cycles,
       and the mix needs about 67 trackers. The budgets also used 131 and
       135 cycles for the same read.
     - major
     - pvh_axim takes line data into a write-data FIFO of four lines at
       once, and the push is the hand-off, so a tracker with a memory write
       completes at the push. The FIFO's entries wait there for the older
       accesses to their line. pvh_data reads both banks of a slot in one
       cycle, can push a line every second cycle, and reads the next line
       into a holding register while a push waits. The budgets use the
       measured 135 cycles.
     - unit_lw, unit_axim, formal axim_order, test_read_bw_evict_dirty
