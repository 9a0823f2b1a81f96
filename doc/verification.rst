Pavlodar-HN verification plan
=============================

The top-level testbench drives pvh_top with behavioral MESI agents that
follow the agent rules of the interface specification, an AXI memory model
with programmable latency, back-pressure, R-beat interleaving, poison and
bit-error injection, an I/O master and an APB driver. A C transaction-level
model of the home, written from the specification and reached over DPI,
predicts every directory state and every outgoing message. Checkers cover
single writer or multiple readers, directory coverage of every cached copy,
loads returning the last globally ordered store, and a completion bound per
request. SRAM models inject bit errors through the testbench, never through
a product port. pvh_tt, pvh_dcache with pvh_proto, pvh_req_in and the other
units also have benches of their own.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Purpose
   * - test_smoke, test_latency
     - one request of each kind, and the 6-cycle AR and FWD targets
   * - test_table_i, test_table_s, test_table_p, test_table_wb, test_table_err
     - every row of the transition tables, with the model predicting each
       message
   * - test_putx_fwd_getx, test_putx_fwd_gets
     - an eviction crossing a forward, with the owner's RSP and DATA delayed
       and the tracker reused on a second line
   * - test_upgrade_lost, test_ps_late_reply
     - UPGRADE losing to GETX, and the owner's reply arriving after COMP_ACK
       with a second request waiting
   * - test_atomic
     - every atomic operation on lines in I, S and P, from the owner too
   * - test_io
     - I/O reads, full and partial writes (a partial write to a line in M),
       ordering per ID, illegal transfers
   * - test_retry
     - tracker exhaustion, RETRY and CRD_GRANT in every class and for
       atomics, write-backs past full trackers
   * - test_random, test_random_amo_io, test_random_wstall
     - random traffic on fixed seeds with back-pressure on every channel,
       and with AWREADY and WREADY held low for long stretches
   * - test_set_conflict
     - 16 agents on a stride that maps 12 or more blocks to one set
   * - test_reset_mid
     - reset in mid-traffic, then an access in the first cycle after reset
   * - test_throughput, test_throughput_large, test_read_bw_warm,
       test_read_bw_cold
     - the throughput and read-bandwidth targets, reported with their
       conditions and, for read bandwidth, the cycles in which a
       directory-cache pass waits on a D1 hold
   * - test_ecc_single, test_ecc_double, test_ecc_neighbour, test_poison,
       test_scrub
     - error injection at one per 1,000 reads, uncorrectable entries and
       recovery, poison, the scrubber with fills in the same set and behind
       a stream of passes to one set
   * - test_flush, test_irq, test_timeout
     - maintenance by address and range, the interrupt, the tracker timeout
   * - test_grant_before_retry
     - a CRD_GRANT that reaches the agent before its RETRY, with every
       class-0 tracker busy, is kept and used once the RETRY arrives
   * - test_atomic_retry
     - one and then two atomics beyond a full operand store, retried and
       resent with atomic-only grants
   * - test_eject_then_remote_write
     - a store or an atomic from another agent while an EJECT's WB_ACK is
       still on its way
   * - test_park_on_installed_fill
     - a lookup of another entry of a block being filled, moved cycle by
       cycle across the install
   * - test_posted_write_stall
     - RESOLVE passes that miss their evicted blocks and post entry writes
       while AWREADY is low
   * - test_saturation
     - every agent without a limit on requests in flight, RETRY and
       CRD_GRANT rates, and the longest time a source completes nothing
   * - test_fill_behind_writeback
     - a lookup that misses a block whose write-back is still queued while
       AWREADY is low
   * - test_read_bw_evict_clean
     - the warm read-bandwidth traffic with every miss evicting a clean line
       (EJECT) and two evictions in flight per agent beside its four
       requests, reported beside the read-bandwidth figure with the cycles
       in which a directory-cache pass waits on a D1 hold
   * - test_read_bw_evict_dirty
     - the same with every miss evicting a dirty line (PUTX)
   * - test_atomic_recovery
     - an ATOMIC whose entry is uncorrectable, from the owner and from
       another agent, gets one DBID and sends one operand, with the old
       value and the result checked
   * - test_io_recovery
     - a full and a partial I/O write whose entry is uncorrectable, to a
       line held clean by one agent and a partial one to a line shared by
       two: one UNCORR event each, the holders recalled, memory holding the
       written bytes, and a GETS from memory afterwards
   * - test_io_recovery_dirty
     - the same with the line held in M, the owner answering the recall at
       once or 300 cycles late: the dirty line written back, then the
       write with its own strobes over it
   * - test_err_count
     - uncorrectable errors in a tag copy, an entry word, the data buffer
       and a directory block from memory at once, counted once each, with
       ERR_LOST plus the event in ERR_FIRST equal to the count
   * - test_maint_hash
     - a range flush and scrub recoveries with nonzero SLICE and HASH
       masks, every forward naming the full line address
   * - test_resolve_error
     - an owner in M answers FWD_GETS with its WB_DATA and then ACCEPTS, or
       with its PUTX queued and then EJECT, and a third agent sends an
       owner reply for the waiting tracker: one PROTOCOL error each, the
       data in memory, and the acks of a later GETX show the entry
   * - test_clean_between_beats
     - an owner answers FWD_GETS or FWD_GET_INSTR with one WB_DATA beat,
       then ACCEPTS (it held M) or EJECT (its PUTX was queued), then the
       second beat: one PROTOCOL error, the line written to memory, and the
       model's entry and the acks of a later GETX show S{owner, reader} or
       S{reader}
   * - test_recall_ack_after_data
     - a recalled owner in M sends one or both WB_DATA beats before
       RECALL_ACK for a flush, an I/O partial write, an atomic and an
       invalidate: one PROTOCOL error each, and the data is used as
       RECALL_DATA's would be (dropped by the invalidate)
   * - test_clean_with_first_beat
     - an owner in M sends ACCEPTS (to FWD_GETS and FWD_GET_INSTR), EJECT
       (its PUTX queued) or RECALL_ACK (for a flush and an atomic) in the
       cycle of its first WB_DATA beat, and once the second beat 200
       cycles later: the reply is taken as clean, both beats are dropped
       with one PROTOCOL error each, memory keeps its old line, the atomic
       acts on that line, and the entry is that of the clean reply
   * - test_beat_before_clean_reply, test_beat_with_clean_reply,
       test_beat_after_clean_reply
     - an owner in M answers FWD_GETS with ACCEPTS or (its PUTX queued)
       EJECT, and a recalled owner in M answers a flush, a partial and a
       full-line I/O write and an atomic with RECALL_ACK, each time with
       its two WB_DATA beats. The first beat is taken one cycle before the
       reply (the second in the reply's cycle, or one cycle after it), in
       the reply's cycle, or one cycle after it, with the second beat in
       the next cycle, and the test checks these cycles at the ports. A
       beat ahead of the reply makes it PUTS, PUTX or RECALL_DATA with one
       PROTOCOL error at the line's address. Otherwise the reply is clean
       and both beats are dropped with one error each. Memory, the
       atomic's old value, the model's entry and the acks of a later GETX
       or the DATA_E of a later GETS show which reply the home took
   * - test_recall_ack_before_data
     - a recalled owner in M sends RECALL_ACK and then both WB_DATA beats,
       the first one cycle after the reply, for a flush, an atomic and an
       I/O partial write: both beats are dropped with one PROTOCOL error
       each, memory keeps its line for the flush, the atomic acts on it and
       the write merges with it
   * - test_recall_ack_with_beat, test_flush_ack_with_beat
     - agent 1 holds a line in M when its directory block comes back from
       memory with two bits of the line's entry flipped. A GETS of agent 2,
       or a flush of the line, starts a recovery that recalls every agent.
       Agent 1 sends RECALL_ACK with its first WB_DATA beat and the second
       beat a cycle later, and every other agent acks 300 cycles later.
       The reply is clean and the tracker no longer waits for agent 1's
       data, so both beats are dropped with one PROTOCOL error each, counted
       behind the UNCORR record in ERR_LOST. Memory and the GETS's DATA_E
       keep memory's line, and the model's entry shows the outcome
   * - test_beat_order
     - owners send beat 1 of their WB_DATA first and beat 0 200 cycles
       later (the agents' beat0_lag knob) for the RECALL of a full-line I/O
       write, an invalidate by address of a line in M, a recovery's RECALL,
       a PUTX and a FWD_GETS answered with PUTS. The test checks the beat
       cycles at the port, memory, the model's entry, that no error is
       logged (one UNCORR for the recovery) and that the model saw no rule
       break. Loads from every agent, more than there are trackers, then
       reuse the round's tracker id, and a later GETS or GETX shows the
       line's state
   * - test_timeout_phase
     - ERR_INFO and ERR_ADDR of the timeout record of a tracker held waiting
       for COMP_ACK, an owner reply, its chain predecessor and its data
       (memory read data of an I/O read, PUTX write-back data)
   * - test_cover_io
     - partial I/O writes to a line in S and to a clean owner, an owner
       that answers an I/O read's FWD_GETS with its queued EJECT or PUTX,
       and two writes and a read of three IDs held open on one line while
       RREADY and BREADY are low
   * - test_cover_split
     - an agent keeps its FWD credits back, so the INV of a GETX goes out
       in two parts and the requester completes once the rest arrives
   * - test_cover_recovery
     - a PS entry written back into the directory cache with no tracker on
       its line is recovered, and both tag copies of a clean way made
       uncorrectable log FATAL and the block is read again from memory
   * - test_cover_reset
     - resets with REQ, FWD, RSP out, memory AW and W, I/O W, I/O AR and
       an I/O write in flight, and last with the DATA in beats of eight
       write-backs let go together, each followed by an access in the first
       cycle after reset and a new bring-up
   * - test_cover_saturation
     - the protocol error counter, preset by the testbench three below its
       top, stops at all ones after five bad requests and starts again from
       zero after a write
   * - test_bad_addr_chain
     - bad-address requests that meet on one line: two agents (three in
       some rounds) send for a carve-out line and for a line past
       DIR_BLOCKS with 0, 1 and 2 idle cycles between their REQ
       handshakes, alone and beside a bad I/O transfer. Every one gets
       ERROR (or SLVERR) and one PROTOCOL error, and memory and the entries
       of the lines below stay as they were
   * - test_stash
     - every row of the stashing tables, full and partial writes to lines
       in I, S and P with the owner clean and dirty (the target as sharer
       and owner too), kept and dropped, each refused hint, poisoned owner
       data, the registers, the counters and timeout phase 14
   * - test_stash_target_pending, test_stash_sharer_target,
       test_stash_chained_request, test_stash_dropped_then_read,
       test_stash_wstall
     - the stashing model's counterexamples, below
   * - test_stash_partial_bad_read
     - a stashing partial write whose memory read is poisoned or fails
   * - test_stash_recovery
     - a full write without a hint, then full and partial stashing writes,
       whose look-up finds an uncorrectable entry: one UNCORR event each,
       the recovery, then the write (and the stash) from I, kept, and a
       GETS forwarded to the target
   * - test_stash_reset_mid
     - a reset with one stash answer held and one copy read in flight, the
       stashing registers at their reset values in the first cycle after
       it, a hint refused until software enables stashing again, then a
       stash kept
   * - test_atomic_poison_dirty
     - an ADD on a line that another agent holds in M after a store to its
       second beat, with the line read poisoned in its first beat, with the
       atomic's OPERAND poisoned, and with neither. The recalled line must
       reach memory (the poisoned beat with WUSER) and a GETS from a third
       agent must read the store
   * - test_stray_operand
     - an OPERAND for an idle tracker right after bring-up, then atomics of
       one agent until one gets that tracker, and an OPERAND from another
       agent ahead of a waiting atomic's own. Each stray beat is one
       PROTOCOL error naming its sender in ERR_INFO, and the atomic is
       served with its own operand
   * - test_wb_data_wrong_source
     - WB_DATA from an agent whose data the tracker does not wait for:
       both beats for the tracker of a GETX while the owner in M still
       holds its FWD_GETX, one beat ahead of the owner's own after the
       DBID of its PUTX, and one while the owner holds the RECALL of a
       flush. Each stray beat is one PROTOCOL error naming its sender in
       ERR_INFO, the requester gets the owner's line, memory gets the
       owner's data, and the stray value reaches no agent and no memory
       line
   * - test_reset_outputs
     - every valid, ready and credit output low at power-up and in every
       cycle of three resets driven at a random cycle of traffic, the
       last two with an APB access phase in their first cycle, each
       followed by an APB and an I/O read in the first cycle after reset
   * - test_stash_bench
     - the testbench's own handling of DATA_STASH, without the home
   * - test_random_stash
     - the random agent, atomic and I/O traffic of test_random_amo_io with
       most I/O writes stashing (targets beyond the build and masked ones
       among them), agents keeping at the stated chance, some storing to
       and evicting a kept line at once, the registers changed once while
       the I/O port is idle, and the counters against the model at the end
   * - test_io_ras_wait
     - reduced build: the four agents keep up to six requests of every kind
       and class open, the I/O port up to 40 transfers, and memory answers
       in 200 to 400 cycles. After 1,000 cycles a flush of a line nobody
       uses, and in a second round an invalidate, must clear MAINT_BUSY
       within one I/O and RAS wait of the design's grant bound and one
       tracker hold, with H the longest hold seen at the ports. Each I/O
       transfer gets one such wait for itself and for every transfer
       accepted before it that is still open
   * - test_read_bw_one_class_warm, test_read_bw_one_class_cold
     - the read-bandwidth target with every read a class-0 GETS, so the 64
       reads of 16 agents meet the 60 trackers that class 0 may take. Both
       beats of a line come back to back and a granted resend goes ahead of
       the agent's new requests
   * - test_read_bw_walk
     - the same class-0 reads over blocks 0 to 899, warmed through their
       line 0, taken one block after another. Agent a reads line
       (a + B) mod 16 of block B and skips the block where that is line 0,
       so 15 agents read the lines of one block at about the same time
   * - test_read_bw_walk_all
     - the same walk with all 16 agents and every line of each block. The
       warm-up's holder of line 0 evicts it first, so every read misses.
       The run fails unless each agent keeps 4 reads open throughout the
       window, no directory block is read, no forward is sent and line 0
       is read from memory
   * - test_read_bw_warm_random
     - the reads of test_read_bw_walk in a seeded random order, with the
       same window checks
   * - test_granted_without_grant
     - ten GETS and GETX marked granted with no grant outstanding, one at a
       time: each served from I and logged as one PROTOCOL error naming the
       agent, as the model counts it. Then every agent reads in all three
       classes until requests are retried, and nothing more is logged
   * - test_granted_other_source, test_granted_other_source_atomic
     - every agent but the last keeps class-0 reads and writes open (or, in
       the atomic form, atomics that fill the operand store) with memory
       answering in 200 to 400 cycles. One of them, B, holds back the
       CRD_GRANTs it gets. While B holds a class-0 grant (an atomic-only
       one), the last agent A, which has no grant, sends a class-0 GETS (an
       ATOMIC) marked granted. Once the home has answered A, B resends. A's
       request is handled as new, served or retried, and logged as one
       PROTOCOL error with A in ERR_INFO[11:6], which is also the model's one
       rule break. B's resends are never retried and nothing names B
   * - test_granted_other_source_slow_memory
     - the class-0 form with memory answering every access in 1,500
       cycles, class-0 GETS only, B agent 4 and A agent 11 (0 and 3 in the
       reduced build), and B's resends at least 300 cycles after its
       grant. While other sources wait for grants, a freed tracker goes
       to a grant before any new request, so A's request must get RETRY
   * - test_reserve_in_traffic
     - reduced build: RESERVE raised from 0 to 0x0000_0102 while class 0
       fills every tracker. Once the requests open at the write are done,
       class 0 holds at most 13 trackers as seen at the ports (first data
       beat or grant to COMP_ACK), and a class-1 GETS is never retried
   * - test_ahead_owner
     - a GETS to a line in P whose directory block was evicted, with the
       owner in M or E, the line read or the block fill held back in some
       rounds and the owner's reply late in one: at most one read of the
       line, the owner's data for the requester and in memory, and a later
       GETS that reads the line itself
   * - test_ahead_cold_getx_s
     - the same misses served from memory: a GETX to a line in S (sharers
       invalidated), GET_INSTR and GETS to lines in I and a GET_INSTR to a
       line in S read the line exactly once, and an UPGRADE from a sharer
       reads nothing (once in the 64-agent build, where it gets DATA_E)
   * - test_ahead_poison
     - a missing GETS whose line read is poisoned or gets an error
       response, used on a line in I (DATA_E poisoned) and dropped on a
       line in P (no poison reaches an agent or memory), with one POISON
       event for each poisoned read the memory answered and nothing else
   * - test_ahead_recovery
     - a missing GETS whose fill brings its entry uncorrectable while the
       owner holds the line in M or E: one UNCORR event, the dirty data in
       memory, DATA_E with the owner's data and at most two reads of the line
   * - test_ahead_behind_write
     - the owner's PUTX with its memory write held at AW or at W, a stride
       that evicts the block, then a missing GETS: no read of the line until
       the write has reached memory, then DATA_E with the written-back data
   * - test_ahead_reset
     - resets with missing GETS to 24 lines in P and in I in flight, first
       with every read held and then once one line read has returned, and
       every line read again from memory after a new bring-up
   * - test_model_ahead_error
     - the owner of a line in M or E sends GETS, GET_INSTR or GETX for it
       after its directory block was evicted, alone or with another agent's
       GETS two cycles behind, and with the line read held in some rounds.
       The owner gets ERROR and keeps the line, and the model must tie any
       read ahead to the request answered with ERROR or to the other GETS
   * - test_model_ahead_park_way
     - one more GETS to never-used lines than there are ways, all to
       blocks of one set, with memory answering in 800 cycles, so the last
       look-up waits on PARK_WAY. Every request reads its line once, the
       last fill leaves only after an install, and the model checks that
       no read ahead left long before its block's fill
   * - test_storm_burst
     - write-backs on every tracker but the class 1 and 2 reservations get
       their DBIDs with their data held at the agents, and as many reads
       of lines in I wait at memory with R held. Both are let go together
       (DATA in up to three cycles after R, by seed), beat 0s first, so
       bank 0 of the data buffer is offered an R and a DATA in beat in
       every cycle of the burst. The reads get DATA_E, memory holds the
       written-back lines and nothing is logged
   * - test_storm_mix
     - random stores, dirty evictions, owner forwards, atomics and partial
       I/O writes with R and DATA in each sent in batches, first beats
       first, with the memory image and an empty error log checked
   * - test_storm_evict_dirty
     - the dirty-eviction mix of test_read_bw_evict_dirty, every access a
       store, with R and DATA in sent in batches
   * - test_sink_held
     - write-backs past their DBIDs, recalls under partial I/O writes and
       recalls for atomics keep their DATA in beats at the agents, and
       loads, I/O reads and atomics of cold lines wait at memory with R
       held. Then FWD, RSP out and DATA out (ready low, credits kept at
       the agents), AR, AW, W and the I/O slave's R and B are held for
       3,000 cycles, and DATA in and R are let go, first beats first.
       Every queued beat and every due read must be taken and written
       into the data buffer while the holds last, with no outbound
       handshake, and no beat may wait on a low ready for longer than the
       hold bound of the design description (8 cycles plus 3 for each of
       the four I/O reads and each atomic).
       Then the holds end, and every operation, the memory image and an
       empty error log are checked
   * - test_sink_held_io_r
     - test_sink_held with the I/O slave's R and B open in the storm. Its
       I/O reads, all of beat 0, have their lines before the storm and
       wait behind the held R queue of the read engine, so that bank 0 is
       asked for them while the storm runs, and the bound counts 3 cycles
       for each of them
   * - test_review_ahead_owner_race
     - a GETS to a line that another agent holds in M or E reaches the home
       from 16 cycles before to 12 after the last beat of its block's
       fetch, with every mix of owner state and a prompt or late reply near
       the install: the owner's data for the requester and in memory, at
       most one read of the line, and with that read held, 128 loads that
       reuse trackers while it is out
   * - test_review_ahead_evict_cross
     - a missing GETS or GETX to an owned line, with its line read held and
       the owner's PUTX or EJECT sent once the fetch is out, so the owner
       answers the forward while evicting: the owner's data for the
       requester, a GETS's RESOLVE writing dirty data, WB_ACK for the
       eviction and at most one read of the line
   * - test_review_ahead_error
     - the owner's own GETS, GET_INSTR, GETX and UPGRADE to its line whose
       block was evicted, with the line's next read poisoned in half the
       rounds: ERROR and one PROTOCOL event each, one POISON event for each
       poisoned read, and another agent then gets the owner's clean data
   * - test_review_ahead_io_write
     - an I/O full-line or partial write recalls a line in M while WREADY
       (and in half the rounds AWREADY) is low, a stride evicts the block,
       and a missing GETS must not read the line before the write reaches
       memory: then DATA_E with the written line and one read
   * - test_review_ahead_io_chained
     - an I/O full-line or partial write arrives while a missing GETS of a
       line in I waits for its held line read or fetch: DATA_E with the old
       line, the write recalls it, memory ends with the write merged in,
       and the line is read once
   * - test_review_ahead_decerr
     - the line read of a missing GETS is answered with DECERR, on a line in
       I (DATA_E poisoned) and on an owned line (clean owner data, memory
       clean), with one POISON event for each such read
   * - test_review_ahead_neighbour_recovery
     - a GETS fetches a block whose entry of a neighbouring line in M or E
       is uncorrectable, and a GETS of that line parks on the pending way:
       one UNCORR event, the owner's line in memory, DATA_E with it and at
       most two reads of the line
   * - test_review_chain_burst
     - every agent sends a GETX and then a GETS to one warm line in one
       cycle, beside loads and stores on warm blocks of the same set or of
       other sets: every request completes without error, with the
       checkers and the model watching that only one tracker serves the
       line at a time
   * - test_review_hot_set_wait
     - half the agents read warm blocks of one set and half read blocks of
       other sets, 3 requests an agent at a time: every request completes
       within (8 × TRACKERS + 4) × 27 + 1,000 cycles, the pass offer bound
       of the set-aware scheduler with D0's refusals without ECC errors,
       plus the read and the send. The longest waits of both halves are
       printed (``review_hot_set_longest``, ``review_other_sets_longest``)
   * - test_review_victim_after_hit
     - a set holds one block that a non-owner's EJECT brought in unchanged
       and seven held fetches, a GETS hits that block and writes its
       entry, and a miss of the set follows 0 to 7 cycles after the hit's
       REQ handshake, so it evicts the way just written: the written-back
       entry in memory is P(hit's requester), and a later GETS of the line
       is forwarded to that agent

In the test_ahead tests every request must miss its directory block, which
the testbench sees as exactly one fill of the block while the request is
open. The line read that the home may issue during that fill is optional,
so the tests pass on a design that never issues it. They report the reads
issued for requests that were not served from memory as
``ahead_<test>_dropped_reads``, and the requests served from memory whose
line was read before their fill was in as
``ahead_<test>_early_reads``. Both are zero on such a design. The
test_review_ahead tests, too, accept a design that never issues the read.

The reference model places every read ahead. A request that names its
tracker (in a forward, a data beat, DBID or UPG_ACK) owns each read of its
line on that tracker since it arrived. A decision that reads memory uses
one of them, and any other read is a second one. A GETS, GET_INSTR or GETX
that is forwarded drops at most one, whose data must be in before the
forward, and an UPGRADE owns none. A recovery drops the read on its
tracker, whose data must be in by the RECALL. A read still on a tracker when its
request completes is an error. ERROR names no tracker, so a request
answered with ERROR gets the reads of its line that left after it arrived
and were in before the answer, once no older request of the line can take
them on its own tracker, and only one of them may be its read ahead. A
read ahead that a forward or ERROR drops also needs a fill of its block
whose data came in before
the decision and at most 16 × (TRACKERS + 1) cycles before the request
arrived, because each fill in flight installs within 16 cycles. The
test_model_ahead tests also give the model a fill lag of 2 × TRACKERS + 64
cycles (``HN_OPT_FILL_LAG``). A read ahead then needs its block's fill to
leave within that many cycles of it, which a read from a look-up parked on
PARK_WAY does not, because that fill waits for a free way. The lag holds
only while memory takes every AR at once, so the other tests run without
it.

The storm tests drive the data buffer's write queues as hard as the ports
allow. The memory model can hold R and then send the first beat of every due read before any second
beat, and the testbench fabric can hold DATA in and send beat 0 of every
ready write-back first, taken from anywhere in an agent's queue. Either
can also run in batches, waiting until a number of beats is ready or the
oldest has waited a set time. These knobs are off in every other test. The
environment counts the line beats that R, DATA in and I/O W hand to each
bank in a cycle and the backlog they would leave if the bank wrote one
beat a cycle. Each storm test reports, as ``storm_<test>_...`` METRIC
lines, the beats each bank took from each source, the most R and DATA in
beats one bank took in a cycle, the cycles with two and the longest run of
them, and the peak backlog with and without the I/O beats. While the
storm runs it also prints the backlog peak each time it rises, so a run
stopped by an assertion shows how far it got. A test fails if no cycle
brought two beats to one bank, and test_storm_burst also if the longest
run of cycles in which an R and a DATA in beat for one bank are both valid
is shorter than half its write-backs. That run is counted on valid alone,
because the home holds both ports while the bank's queues are nearly
full.

64-agent build
--------------

The 64-agent build has 64 agents and otherwise the full build's sizes (64
trackers, 128 sets, 64 reads and 64 writes in flight). Its entry keeps the
coarse sharer vector, in which sharer bit g stands for agents 4g to 4g + 3.
The testbench is the same as for the other builds, with 64 agent models.
``make dv64-<test>-s<seed>`` builds it into ``build/dv_vl_agents64`` (with
the define ``PVH_AGENTS64``) and runs one test, and ``make test`` runs the
list below. The reference model takes the coarse rules from the agent count,
so every message of these runs is predicted with them.

Two checks change for this build. Once the traffic has drained, every agent
that holds a line in S must be in a group that the model's entry marks, and
an agent in E or M must be the recorded owner of a P entry, as in the other
builds but with whole groups in place of the sharers. While the traffic
runs, an agent that fills a line in E or M must be the owner that the
model's entry records at that moment, because no later request of the line
is served before its COMP_ACK. A GETS in I that recorded a group rather than
P(requester) fails there at the fill. An INV may also reach an agent whose
EJECT has finished while its WB_ACK is still on the way (its group was
marked again meanwhile), and the agent models accept that in this build only.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - test_latency
     - the zero-load GETS to AR and GETX to FWD times, measured and printed
       as in the full build, with the same 6-cycle check
   * - test_coarse_random
     - three rounds of 40 operations per agent, 60% of them on 24 shared
       lines (loads, stores, instruction fetches, evictions and atomics),
       100 I/O reads and writes on the same lines, back-pressure on every
       channel, and the directory compared with the agents' copies after
       each round
   * - test_coarse_upgrade_regrouped
     - an UPGRADE from a sharer gets DATA_E with the rest of its group as
       acks. Then, five times with other agents, the regrouped upgrade: agent
       a holds S and sends UPGRADE, agent w's GETX (or UPGRADE, when w
       shares the line too) is served first and invalidates a, and agent r
       reads the line through w, so the entry is S with the groups of w and
       r. a's UPGRADE must get DATA_E from memory with one ack for every
       other agent of those groups, never UPG_ACK, and the INV must reach
       exactly them. The last round is the interface specification's
       example (a = 2, w = 1, r = 9, 7 acks)
   * - test_coarse_upgrade_regained_group
     - the model's UPGRADE counterexample at its own timing: agent 5's
       UPGRADE leaves while it holds S with its INV held, and waits at the
       home behind agent 4's GETX and agent 9's GETS. It must get DATA_E with
       7 acks, never UPG_ACK, once agent 4's answer has marked groups 1 and
       2 (clean and dirty owner rounds)
   * - test_coarse_inv_after_eject
     - the model's EJECT counterexample: an INV reaches agent 4 in E with
       its EJECT served and the WB_ACK held, and agent 4 must acknowledge to
       agent 9's GETX (DATA_E with 4 acks) before its EJECT ends (E from a
       GETX and from a GETS)
   * - test_coarse_atomic_sharer
     - an ATOMIC ADD from an agent that holds S in a group with other
       sharers (and from one that holds nothing in a marked group): INV to
       every agent of every marked group, the requester included, with one
       INV_ACK each to the home, the old value returned, and the requester
       and a former holder then reading the new value
   * - test_coarse_gets_then_readers
     - a GETS in I gives DATA_E and P(requester). The owner stores silently,
       a reader of another group gets the owner's data, a GETX invalidates
       both groups, and readers of the owner's group, after an EJECT and
       from memory after a write-back all see the last store. Then random
       loads of fresh lines with readers and writers of every group
   * - test_coarse_getx_all_groups
     - a GETX or UPGRADE to a line with all 16 groups marked (one holder in
       each group, then all 64 agents holding it): INV to the other 63
       agents and DATA_E with 63 acks
   * - test_coarse_flush_all_groups
     - a flush, an invalidate and a full I/O write of a line with all 16
       groups marked: INV to all 64 agents and 64 INV_ACKs to the home, also
       when every holder had dropped its copy, the line uncached and memory
       holding its last value
   * - test_coarse_recovery
     - an entry that comes back from memory with a double-bit error, for a
       line in M, a line with one holder in every group and a line held by
       all 64 agents: RECALL to all 64 with one reply each, the dirty copy
       in memory, one UNCORR event, and the request served from I. The
       cycles from the request to its completion are printed
   * - test_coarse_stash_63
     - stashing writes naming agent 63: a full write to a line in I kept, a
       partial write to a line with every group marked (agent 63 among the
       holders) kept after INVs to all 64 agents, a partial write over agent
       62's dirty copy dropped, and the target masked in STASH_MASK_HI
       (refused) beside agent 62 unmasked (kept), with the counters against
       the model
   * - test_coarse_saturation
     - test_saturation with 64 sources sending the 16-agent test's 2,560
       misses at once (40 each), because 160 each would keep requests
       waiting past the 20,000-cycle completion bound on the tracker count
       alone. The longest wait for a grant must stay within the design
       description's bound for a saturated slice without atomics, AGE_LIMIT
       + ⌈3 × AGENTS / (TRACKERS - R)⌉ × H + 1 with R = 4, where the test
       takes H as the longest tracker hold it sees at the ports: from the
       REQ handshake that is allocated, or from the CRD_GRANT of a resend,
       to the request's COMP_ACK handshake. That H leaves out the cycles a
       tracker needs to free after COMP_ACK, so the check is slightly
       tighter than the design's bound
   * - test_random_amo_io, test_reset_mid, test_ecc_double, test_timeout
     - the full build's tests as they are, since they take their agents
       from the build: random traffic with atomics and I/O from all 64
       agents, a reset in mid-traffic, double-bit errors whose recoveries
       recall all 64 agents, and the tracker timeout with a late owner reply

The coarse tests fail at once on any other build. The rest of the full
build's list, the unit benches, the gate-level test, the formal proofs and
the mutants are not run on the 64-agent build, and ``make test-sim`` has no
64-agent build.

The first list was run with seed 1 on the design with the coarse sharer
vector, first with the intake as it was for 16 agents and then with the
intake widened for 64 sources, and every test passed in both.
test_coarse_inv_after_eject and test_coarse_upgrade_regained_group came
later and passed with seed 1 on the design with the widened intake, as did
a rerun of every other coarse test with the agents' new UPG_ACK check. The
first run of test_coarse_stash_63 found a fault of the reference model,
which took a stash's DATA out credit from the wrong agents for targets of
31 and above. Before the bound above was stated, test_coarse_saturation
held the wait to the 16-agent test's 1,024 cycles and failed with 1,120.

test_coarse_random on seeds 2 and 3 and the four tests of the full build
joined the list last. They passed with no change for 64 agents. test_timeout
then gained the figures below and a check that the timeout is counted
before the owner's reply reaches the home, and passes in the full and the
64-agent build.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Run
     - Cycles
     - Result
   * - ``dv64-coarse_random-s2``
     - 28,483
     - pass, 9,142 requests with 4,209 retried
   * - ``dv64-coarse_random-s3``
     - 28,890
     - pass, 9,240 requests with 4,250 retried
   * - ``dv64-random_amo_io-s1``
     - 37,813
     - pass, 18,026 requests with 7,939 retried
   * - ``dv64-reset_mid-s1``
     - 29,531
     - pass, 13,498 requests
   * - ``dv64-ecc_double-s1``
     - 35,612
     - pass, 15 uncorrectable errors counted under random traffic
   * - ``dv64-timeout-s1``
     - 63,992
     - pass

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure (seed 1)
     - 64-agent build
   * - GETS in I, REQ to AR (test_latency)
     - 6 cycles
   * - GETX to P, REQ to FWD (test_latency)
     - 6 cycles
   * - request whose entry is recovered, REQ to completion
       (test_coarse_recovery: owner in M, one holder a group, 64 holders)
     - 381, 357 and 357 cycles
   * - longest wait for a grant with a request retried
       (test_coarse_saturation)
     - 1,120 cycles against a bound of 3,557 (272 in the 16-agent
       test_saturation). Seed 2 gave 1,024 against 3,253
   * - longest tracker hold seen at the ports (test_coarse_saturation)
     - 825 cycles, most of it a granted resend waiting for its turn on REQ
       among 64 sources
   * - requests accepted a cycle while the trackers are full
       (test_coarse_saturation)
     - 0.238 (0.263 in the 16-agent test_saturation)
   * - TIMEOUT = 1, GETS to the count's rise, with the owner's reply held
       (test_timeout)
     - 99 cycles, as in the full build. The first 256-cycle unit of the
       shared prescaler can be short
   * - the same GETS to the owner's reply at the home, and to the
       requester's completion (test_timeout)
     - 30,009 and 9 cycles, against the test's completion bound of 60,000

Directory-cache unit test
-------------------------

``make unit_dcache`` runs the directory cache's own bench, at full size
(seeds 1 to 4) and at the reduced build's 16 sets (seeds 5 to 10). Random
passes from tracker models run against a model of the cache, the directory
in memory and the protocol table, with bit errors flipped into the tag and
data macros. The testbench places a data flip by its own copy of the bank
mapping, so a design that stored a way in another bank would show the
flip in the wrong entry and fail.

Before the random traffic the bench fills every way of every set and then
offers streams of 512 hits, one pass a cycle, each pass writing its entry.
A stream's rate is its passes divided by the cycles from its first take to
its last. By the mapping, passes of one way in set order or in sets a
quarter apart never use the bank of the pass before, and random sets or
ways rarely do, so stall rule 2 lets these streams run at one pass a cycle.
The test requires 0.95 passes a cycle of each of them. A stream that reads
one bank on every pass is measured and printed with no target. Each figure
is printed beside what a cycle model of the two stall rules alone gives
for the same stream, with the D1 holds counted in the design. The figures
below are from one ``make unit_dcache``, which passed.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Stream (512 passes)
     - Target
     - Passes a cycle, seeds 1 to 10
   * - one way, sets in order
     - 0.95
     - 1.000 in every run
   * - one way, sets a quarter apart (0, 32, 64, 96, 1, 33 ... of 128)
     - 0.95
     - 1.000 in every run
   * - one way, sets at random, none of the last four again
     - 0.95
     - 0.990 to 1.000
   * - sets and ways at random, no set of the last four again
     - 0.95
     - 0.987 to 0.998
   * - one bank, the sets of its parity in order
     - none
     - 0.502 in every run, as the stall rules alone give

Request intake unit test
------------------------

``make unit_req_in`` runs the intake's own bench at the full size (seeds 1
to 3), at the reduced size (4 agents and 16 trackers, seeds 11 to 13) and
at 64 agents (seeds 21 and 22), from random initial state with assertions
on. Random agents send requests of every kind and class, resend with the
grants they get, and send RSP and DATA transfers, some of them without a
credit. A tracker pool frees trackers after short or long holds, and the
I/O port and RAS raise requests beside them. A model of the intake,
written from the interface specification, follows every cycle: each
source's requests are taken in order, a request that its class has no room
for is retried, a tracker that frees goes to a waiting write-back first,
then to a due I/O or RAS request and then to a grant, the grant goes to
the oldest head past the age limit or else the highest class,
reservations and caps hold, and every credit comes back to its own source.
The age limit is lowered and restored under traffic, and a reset comes in
the middle of the run.

The model also checks the grant bound of the design description. For every
waiting source that has waited the age limit, it counts the grants that go
to others in cycles where the source's class could take one, and the count
may pass neither the entries that were waiting when the source was pushed
nor 4 x AGENTS - 1. In the runs of this tree the largest count was 9 at 4
agents, 37 at 16 and 141 at 64. For the I/O port and RAS it counts, from
the grants the unit makes, those that take shared room while a request
waits below its cap, and more than INT_PASS_GRANTS (4 × AGENTS) fails the
run. The count reached that bound in every run. The 4-agent runs allocated
28 to 54 I/O and 33 to 70 RAS requests while due, and only they must reach
both. At 16 agents the runs allocated 0 to 5 I/O and 11 to 18 RAS requests
while due, and the first 64-agent run none and one.

Tracker unit test
-----------------

``make unit_tt`` runs the trackers' own bench at the full size (seeds 1 to
3), at the reduced size (4 agents, 16 trackers and 16 sets, seeds 11 to 13)
and at 64 agents (seeds 21 and 22), from random initial state with
assertions on. Every seed runs twice, the second time with
``+overtake=20``, which has a fifth of the data replies send beat 1 ahead
of beat 0. A model of the trackers follows every cycle. It fails a run
whose tracker completes before the model allows it or more than
3 × TRACKERS cycles after, or looks up again after a recovery in any other
cycle than the one it predicts. A tracker whose data reply came from a
single agent must also not complete before that agent's beat 0. The bench
holds its requests for three cycles after each reset, because the unit's
copies of the configuration take that long to settle and the home is
still disabled then.

Line writes
-----------

``make unit_lw`` builds pvh_data and pvh_axim together around an AXI memory
model and a reference memory kept in issue order, where a write is issued
at its push into the write-data FIFO and a read at its D3 decision. It runs
at the full size on seeds 1 to 3 and at the reduced size (16 trackers, 16
reads and 16 writes in flight) on seeds 11 and 12, from random initial
state with assertions on, in three phases.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Phase
     - Traffic and checks
   * - Rate
     - Up to 48 write-backs fill their slots, and their decisions then
       come one a cycle with memory always ready. Each line must be pushed
       no later than two cycles after the one before. The test reports the
       push rate (``lw_push_rate``, 0.500 at both sizes) and the W beats a
       cycle while the lines leave.
   * - Hold
     - AWREADY and WREADY are held low. A write-back is pushed and handed
       off, a read of its line is decided, and a second write of the line
       is pushed after it, then a second read. Two more writes fill the
       FIFO, the next waits in the output register and the one after it
       is read into the holding register, and neither may be handed off.
       After the release the first read must return the first write's
       data, the second read the second write's, and memory must end with
       the second write.
   * - Random
     - Write-backs, strobed I/O writes and reads on 5 or 12 lines and on
       lines far apart, with back-pressure and random latency on every
       memory channel and on DATA out. A write may start while a read of
       its line is outstanding, and a read waits until the writes of its
       line are handed off, as the trackers' chains make it.

In every phase each push is compared with its operation's line and
strobes, and the tracker's write event must come exactly one cycle after
its push. AR is checked against the older writes of its line and AW against
the older reads and writes, both in issue order, AW and W against push
order, and every read's DATA out against the reference line at its
decision. The memory model changes memory only at B and reads it at every R
beat, so an access issued out of order returns or leaves the wrong data,
and at the end memory must equal the reference. The run also fails if the
random phase did not push enough writes behind an outstanding write or
read of their line.

Data-buffer unit test
---------------------

``make unit_data`` runs pvh_data's own bench at the full size on seeds 1,
2, 3, 24, 25, 33 and 101, at the reduced size (4 agents, 16 trackers) on
seeds 4 and 5, and with 64 agents on seeds 6 and 7. After directed phases
for cut-through, a destination without credits, simultaneous errors and
stashes, a flood fills bank 0 as hard as the ports allow, an I/O order
case follows, and then tracker lifetimes of every kind (reads, write-backs, I/O writes
and reads, atomics, merges and stashing writes) run at random on the slots
against a byte model of each slot. Two directed phases close the run, one
that drops WB_DATA beats beside a clean reply and one that keeps the
error log busy. DATA out, the line writes, the slot reads, the events, the
error log and the error counts are checked, with back-pressure, bit flips
in the banks, poison and a reset in mid-traffic. I/O write beats keep to
the I/O port's rules, which pvh_data asserts: one slot per write, beats
that walk up the line, and no beat in the cycle after a write's last beat.
Memory beats and DATA in beats keep to the port holds: a memory beat comes
only if R was open in the cycle before, and a DATA in beat only while DATA
in is open.

In the flood every slot is set up at once, as a read from memory, a
write-back or a one-beat I/O write, and no fill beat goes until all of
them are. Then the beats 0 go, a memory beat and a DATA in beat in every
cycle that their ports are open and an I/O beat every second cycle, all
for bank 0, and the beats 1 follow once every beat 0 is in. That is twice
what the bank's write stage takes. The run fails if the flood never held
R or DATA in. On seed 1 at the full size the 32 memory, 16 DATA in and 16
I/O beats 0 went in 57 cycles, with R held for 26 cycles and DATA in for
40.

In the I/O order case half the slots read both beats from memory into bank
0, and the other half each take a strobed I/O write to beat 0 and then the
owner's two beats a cycle later, as a partial write over a recalled line
does. Memory beats take the bank ahead of the I/O queue, so owner beats
arrive while their slot's I/O beat still waits. The byte model expects the
I/O bytes over the owner's, and the run fails unless at least one owner
beat was taken before its slot's I/O data was in. On seed 1 at the full
size 13 owner beats were (``make unit_data``).

The error counts and the detail log are checked against the bits that the
testbench flips. It keeps every flipped bit by bank, row and word, watches
the read and write ports of both bank RAMs, and clears a row's flips when
the row is written. A flip left from an earlier life of the slot is never
judged, because allocation and reset clear the slot's valid bytes. The
check holds pvh_data to these rules.

- Every count is exact. A bank read counts each flipped word it judges,
  one flipped bit as CORRECTED and two as UNCORR, two cycles after the
  RAM read. A read whose data is not used counts nothing, and any other
  count fails. A refused DATA in beat is counted as PROTOCOL one cycle
  after the port, and a beat dropped beside a clean reply one cycle later
  than that.
- A read that reaches a port is counted. An I/O or atomic read, a DATA
  out beat, a line write, a DATA_STASH or a stash cancel whose beat held a
  flip from before the request must find a counted read of that beat
  between the request and the result.
- Each counted read and each PROTOCOL error is one event for the detail
  log, whose sources are bank 0, bank 1 and DATA in. A detail must name a
  counted event that has none yet, with the slot's line address and a
  kind that its read found (and a nonzero syndrome), or for PROTOCOL the
  sending agent in info[11:6]. The details of one source come out in the
  order of their counts, so a detail ends the wait of every older event of
  its source.
- An event may lack its detail only while its source's entry still holds
  an earlier event, which means that an earlier event of that source is
  logged in or after the cycle of the new count, or when a DATA in event
  of the same cycle took the entry. A reset empties the entries, so an
  event whose detail has not come out by then is lost. An event counted
  more than 64 cycles before the reset must have its detail or a held
  entry by then.

The design specification leaves four points open, and the check takes
these readings. A read with several bad words is one event for the log, as
the simultaneous-error case has always expected. A read whose data is not
used judges nothing. In the runs this happens, for example, when a send
candidate reads its beats again while it waits for a credit. A read's
count comes two cycles after the RAM read, as in the simultaneous-error
case. The details of one source keep the order of their counts, as one
entry a source implies. No time limit is set on a detail, because a
detail can wait behind the other sources (ten cycles for a DATA in
detail in the busy-log phase of seed 159).

In the busy-log phase four I/O reads of beat 0 and four atomic reads of
beat 1 are taken in four consecutive cycles, one of each in every cycle.
Every read beat holds one or two flipped bits in a word, and a refused
DATA in beat is counted beside each pair. The twelve events share one
detail output, and the run fails if none of them found its entry held or
none was dropped. In each of the runs below nine of them found it held,
and three to six were dropped. Before the reset in mid-traffic every
lifetime that can take a flip takes one. The reset takes effect at the end
of a cycle that counts a bad read, after that cycle's outputs are checked,
so the read's detail is still in the unit and is lost. The run fails if
the reset cut off no detail of a bank read, or if no bad word was counted
in the 500 cycles before it. The directed stashes flip a copy word
only after the slot's memory write, which does not judge copy words, so
the stash's own read is the one that must count it.

Seeds 24, 25 and 101 used to stop on ``a_queues_no_overflow``. The
testbench then started an I/O write in the cycle right after the last beat
of the one before, which the I/O port cannot do, so the combined I/O queue
took an entry every cycle. In seed 24, beats for slots 36, 45, 45, 21 and
46 came in five consecutive cycles while bank 1's write stage was held,
and the fifth entry found the queue full. The testbench now leaves that
cycle empty, as does the line-write bench, which broke the same rule.

Seed 33 used to stop on ``bit flip at 24915c705aa never logged``, because
the testbench wanted every flip in the detail log at least once. An atomic
read a word with two flipped bits once, while bank 1's entry still held
the event that bank 1 had reported a cycle earlier, and its detail was
dropped as the design allows. The seed now passes and stays in the list.

The seed runs below used the binary that ``make unit_data`` builds, two
seeds at a time.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make unit_data``
     - the eleven fixed runs pass
   * - ``build/unit_data/full/tb_data +seed=N`` for N from 1 to 200
     - all 200 pass. Over the 200 runs 89,454 details were logged and
       2,457 events dropped behind a held entry, and each reset cut off
       one or two details. The longest wait for a detail was 10 cycles,
       in seeds 40, 63, 159 and 195.
   * - ``make unit_lw``
     - pass
   * - test_io, test_random_amo_io, test_io_recovery,
       test_io_recovery_dirty, test_stash, test_random_stash and
       test_cover_io on seed 1, and test_random_amo_io in the reduced build
     - not run on this tree. They passed on an earlier tree with the
       assertions on the I/O port's beats.

Cover points
------------

The cover points are covergroups and SVA cover properties in
``dv/tb/hn_cover.sv``. They are bound into pvh_top and read its ports and
the wires between its units, mostly the D3 decision and the pass and entry
that pvh_proto sees. The few that only a unit can see are bound into that
unit by its own signal names. Covergroup bins are plain, with explicit bins
and plain crosses, because Verilator ignores ``binsof`` and its
``get_coverage()`` returns 0. Hits are read from the Verilator coverage
files that the passing runs of ``make test`` leave, one a run, and
``make coverage`` fails while any bin or cover property has none.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Hit when
   * - ``cg_lookup``
     - a LOOKUP decision leaves D3 for each row of the agent-request table
       against I, S and P (an UPGRADE from a sharer and one whose requester
       was invalidated are separate bins, as are the ERROR rows of a
       request from the owner), each home operation against I, S and P,
       the four causes of a recovery and a bad address
   * - ``cg_resolve_owner``
     - a RESOLVE of GETS, GET_INSTR and an I/O read with each owner reply
       (ACCEPTS, PUTS, EJECT, PUTX)
   * - ``cg_resolve_home``
     - a RESOLVE of each home operation after a recall with and without
       dirty data or after invalidation acks, and both RECOVER outcomes
   * - ``cg_owner_reply``
     - each owner reply kind arrives for FWD_GETS and FWD_GET_INSTR, both
       before and after the requester's COMP_ACK
   * - ``c_early_owner_data``
     - WB_DATA of an owner reply arrives before its RSP
   * - ``cg_crossing``
     - PUTX and EJECT each cross FWD_GETS and FWD_GETX, in either order at
       the ports
   * - ``c_fwd_getx_owner_evicts_with_putx``
     - the new owner of a line taken by FWD_GETX later writes it back with
       PUTX (the dirty flag itself goes from agent to agent and is not
       seen by the home)
   * - ``cg_chain``
     - a tracker is allocated as the 1st, 2nd, 3rd, 4th to 7th, and 8th or
       later on one line
   * - ``c_tail_completes_at_match``
     - a tail completes in the cycle a new tracker matches it (pvh_tt)
   * - ``cg_credit``
     - RETRY and CRD_GRANT each go out in classes 0, 1 and 2 and for atomics
   * - ``c_grant_by_age_limit``, ``c_writeback_waits_at_head``
     - a grant is chosen by the age limit, and a PUTX or EJECT waits at its
       queue head for a tracker (pvh_req_in)
   * - ``c_free_with_retry``, ``c_free_with_grant_and_pick``
     - a tracker frees in the cycle of a RETRY decision, and in a cycle in
       which a grant and a pick are both decided from the registered room
       (pvh_req_in)
   * - ``c_park_fill``, ``c_park_way``, ``c_park_vcrd``, ``c_replay``
     - a pass parks for each reason, and a pass replays
   * - ``c_replay_on_fill``, ``c_replay_on_way``
     - the re-check before a park finds the fill installed or a victim
       candidate and replays (pvh_dcache)
   * - ``c_vcrd_wakes_parked_pass``
     - a victim-buffer credit frees while a pass is parked on PARK_VCRD
   * - ``c_victim_skips_protected_way``, ``c_write_buffer_hold``
     - a victim choice passes over a freshly filled, protected way, and D1
       holds because D3 writes the full write buffer of the bank that D1
       reads (pvh_dcache)
   * - ``c_post_entry_write``, ``c_resolve_posts``
     - an entry write is posted, and a RESOLVE posts because its block was
       evicted while the tracker held the line
   * - ``c_post_merged_into_victim``, ``c_post_on_its_own``,
       ``c_fill_waits_for_write``
     - a post merges into a victim or takes a buffer of its own, and a fill
       waits for a queued write of its block (pvh_dmem)
   * - ``c_inv_multicast_split``
     - an INV goes out in two or more parts for lack of credits
   * - ``c_atomic_to_ps_line``
     - an atomic request arrives for a line in PS
   * - ``c_stall_*``
     - FWD, RSP out, DATA out, AXI AW, W and AR of the memory master and R
       and B of the I/O slave each hold valid for a cycle with ready low
   * - ``c_io_two_writes_read_one_id``, ``c_io_two_writes_read_mixed_ids``
     - two writes and a read are open on one line with one ID, and with
       more than one ID
   * - ``cg_error``, ``c_err_first_overflow_read``,
       ``c_err_count_saturated_read``
     - every err_type_e is counted, and software reads ERR_FIRST with its
       overflow flag and an error count at its saturated value
   * - ``c_reset_*``
     - reset is asserted while each agent channel, each AXI channel of the
       memory master and each AXI channel of the I/O slave has valid high
   * - ``c_stash_data_sent``, ``c_stash_kept``, ``c_stash_dropped``
     - a DATA_STASH goes out, and a STASH_KEPT and a STASH_DROPPED come in
   * - ``cg_stash_hint``
     - a stashing write is accepted at AW with stashing on and its target
       in the build and unmasked, and with each refusal (stashing off, a
       target beyond AGENTS, a masked target), from the APB writes seen
   * - ``c_stash_target_request_outstanding``
     - DATA_STASH goes to an agent that has a request out for the line of
       a stashing write naming it
   * - ``c_stash_after_recall_from_target``
     - DATA_STASH goes to an agent that the write recalled the line from

The stashing points read the ports alone. A stashing write counts as open
from its AW to the next answer from its target, so with several open to
one agent the last two points may be credited to another of its writes.
With the stashing RTL in, the passing stashing tests hit every one of
these points.

Two cases happen inside the agents: a requester that collects its INV_ACKs
before its data, and a CRD_GRANT that overtakes its RETRY on the way to the
agent. The home sees neither at its ports, so they have no cover point
here; test_grant_before_retry checks the second.

Model runs
----------

``make model`` runs the two Murphi models with rumur. They are not part of
CI. Their configuration, cuts and results are in the design document,
except for the runs of the coarse sharer vector, which are below.

Coarse sharer vector
~~~~~~~~~~~~~~~~~~~~

The coarse mode was added to ``pvh_msg.m`` before its RTL, as a constant
(COARSE) beside the precise rules, so the three precise runs are the same
model as before. They explored the same numbers of states as before the
change. At 3 agents the groups hold 2 agents, so one group has agents 0
and 1 and the other agent 2 alone. That is the smallest size at which a
group mate can mark a group whose other member has just lost its copy, and
a third agent can invalidate or read the line meanwhile. Agents also send
GET_INSTR (the INSTR constant), which the precise runs leave out, because
it is the one way to an S entry without an owner.

The model keeps one mark per agent and sets or clears a whole group at
once, so a mark reads as its group's bit, and the INV targets and ack count
come out as in the RTL. An invariant checks that marks cover whole groups.
The checks are those of the precise runs, with directory coverage in the
coarse sense: every agent that holds the line is the owner or in a marked
group, and an agent in E or M is the recorded owner of a P or PS entry.
Data, single writer, tracker accounting, deadlock and the liveness property
are checked as before.

.. list-table:: Coarse runs (``make model``, 3 agents in groups of 2)
   :header-rows: 1
   :widths: 22 38 12 12 16

   * - Run
     - Size and cuts
     - States
     - Time
     - Result
   * - msg_coarse
     - 2 lines, GET_INSTR, no atomics, the cuts of the precise two-line run
     - 656,603
     - 152 to 230 s
     - no error
   * - msg_coarse_one_line
     - 1 line, GET_INSTR, atomics, flush, silent drops, at most 2 agents
       with requests outstanding
     - 622,547
     - 77 to 236 s
     - no error
   * - msg_coarse_upgrade
     - as msg_coarse_one_line without flush, with the precise UPGRADE
       rule, one thread
     - 269,491
     - 28 to 29 s
     - unexpected UPG_ACK, as required

The times are wall-clock times with 8 threads (one for
msg_coarse_upgrade) on the shared 8-core machine at a load average of 7 to
18, and most of each passing run is the liveness check.
msg_coarse_upgrade passes in ``make model`` only when the verifier stops on
an error and that error is the unexpected UPG_ACK, and fails otherwise.

Three larger runs took too long and were cut to the two above. Two lines
with GET_INSTR and atomics explored 2,141,772 states in 639 s with no
error. Two lines with atomics and without GET_INSTR reached about 1.22
million states, and one line with 3 agents active about 4.38 million, and
neither had finished its liveness check when we stopped it after 900 s. The
coarse runs therefore leave out the following:

* atomics across two lines, and so the operand store's retries and grants
  in the coarse mode (msg_coarse has none, msg_coarse_one_line has one
  line)
* three agents with requests outstanding at once
* silent drops and flush across two lines
* I/O writes and stashing, I/O reads and recovery. I/O writes send their
  INV to the home like a flush and an atomic, which msg_coarse_one_line
  has.
* groups of 4 and ack counts above 2, so the 6-bit count and a wait for 64
  replies are left to the 64-agent tests
* everything that the precise runs leave out, listed in the design
  document

With the precise UPGRADE rule the shortest trace (19 steps) is the case
for which the coarse build serves every UPGRADE in S as a GETX. Agent 1 gets DATA_S for GET_INSTR, so group
{0, 1} is marked, and sends UPGRADE. Agent 0's GETX is allocated first,
invalidates agent 1 and makes agent 0 the owner. Agent 2's GETS is
forwarded to agent 0, which answers ACCEPTS, and the entry resolves to S
with both groups marked. Agent 1's UPGRADE then finds its own group marked
and gets UPG_ACK with 2 acks while it holds nothing.

We also put two of the review's faults back, one at a time, and ran with
one thread. With the atomic's INV leaving out its requester,
msg_coarse_one_line fails directory coverage after 6 steps. Agent 1 holds S
after GET_INSTR and sends ATOMIC, the INV goes to agent 0 alone, and the
entry is I while agent 1 still holds S. With GETS in I recording
S{group(req)}, msg_coarse and msg_coarse_one_line both fail the ownership
check after 3 steps, because agent 1 gets DATA_E and holds E under an S
entry.

Decisions taken in the coarse model:

* An INV can reach an agent that holds E and waits for the WB_ACK of a
  served EJECT. The first coarse run stopped on this with the model's old
  check that no INV reaches an agent in E. Agent 1 held E and sent EJECT,
  the home served it, agent 0 of its group got DATA_S for GET_INSTR, and
  agent 2's GETX sent INV to both. The agent drops its dead copy and sends
  INV_ACK, as the agent rules allow. The interface and design documents
  state the case, and coarse_inv_after_eject below tests it.
* Every UPGRADE in S is served as GETX. An agent that still holds S when
  DATA_E comes takes the data in place of its copy.
* An EJECT or PUTX reply to FWD_GETS resolves PS to S{group(r)}, and
  ACCEPTS or PUTS to S{group(o), group(r)}.
* The ack count to a requester is the number of INV targets, which is the
  marked agents other than the requester.
* GET_INSTR to a line in P is forwarded as FWD_GETS, because owners answer
  FWD_GET_INSTR in the same way.
* Recovery is not modelled, as in the precise runs.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses in ``formal/`` at small
sizes and prints one line a run and a count. Each harness drives its unit
from free inputs held to the rules of the neighbouring units, and a model in
the harness follows the unit and states the property. In the k-induction
proofs, invariants named ``h_*`` tie the unit's registers to the model so
that the induction closes; the PDR runs find their own. A bounded check
covers every trace of its stated depth from reset. A run that ends
undecided, times out or errors counts as failed. The cover runs show that
the scenarios the proofs rely on are reached, so no proof passes vacuously.

.. list-table::
   :header-rows: 1
   :widths: 12 18 44 14 12

   * - Run
     - Unit and size
     - Property
     - Kind
     - Result
   * - fifo
     - pvh_fifo, depths 1, 3 and 4
     - count and flags, order, nothing lost or duplicated
     - unbounded (PDR)
     - pass, 3 s
   * - data_in
     - pvh_data_in, 4 slots
     - no memory or DATA in beat meets a full queue while both ports keep
       to their holds, whatever the pops
     - unbounded (PDR)
     - pass, 6 s
   * - axim_order
     - pvh_axim, 2 trackers, 2 reads, 2 writes
     - read-after-write and write-after-read order to one line, AW order
     - bounded, depth 15
     - pass, 138 s
   * - axim_flow
     - pvh_axim, 4 trackers, 4 reads, 4 writes
     - AXI IDs, reads and writes in flight, data routed to its tracker
     - bounded, depth 13
     - pass, 112 s
   * - axim_cover
     - as axim_flow
     - the scenarios both bounded checks rely on, including writes pushed
       behind an older read and an older write of their address and a
       write refused with the FIFO full
     - cover, depth 13
     - pass, 8 s
   * - req_in
     - pvh_req_in, 2 agents, 17 trackers, INT_PASS_GRANTS 4 (the builds
       take 4 × AGENTS)
     - credits, one decision per request in order, granted resends never
       retried, grants only where owed, reservations; at most AMO_CAP
       atomics in flight (holding a tracker or granted) and at most
       IO_TRK_CAP I/O trackers held, as the harness counts them from the
       picks, frees and grants; the allocation register repeats the pick,
       the free count never goes below zero, a granted resend at a queue
       head always finds a free tracker, and a waiting I/O or RAS request
       below its cap is passed by at most INT_PASS_GRANTS grants that take
       shared room
     - unbounded (k-induction, depth 3)
     - pass, 299 s
   * - req_in_cover
     - as req_in
     - retries, grants, granted resends, full reservations, 8 atomics in
       flight, 16 I/O trackers held
     - cover, depth 20
     - pass, 26 s
   * - tt
     - pvh_tt, 4 trackers, 2 agents, 2 lines
     - allocation and completion once each; nothing from the pipeline for a
       freed tracker; per-line order: a tracker is served only after every
       older tracker on its line completed, and one tracker a line at a
       time; a parked tracker has no pass anywhere, and the first matching
       wake-up makes it ask for exactly one replay; the last expected reply
       turns into a RESOLVE or RECOVER request in the next cycle; a
       tracker holds its address check's result and a bad one is never a
       chain tail; a stash reply is taken only from the target of a tracker
       that waits for one and is reported once; a tracker is freed only
       after its stash reply, the RESOLVE after a drop and its memory write
       hand-off; a WB_DATA beat dropped beside a clean reply was for the
       reply's tracker and from the reply's agent, from which that tracker
       takes no data in the cycle of the drop; a tracker whose reply carried
       data is freed, looks up again after a recovery or releases its I/O
       operation only with both WB_DATA beats in, in either order
     - unbounded (k-induction)
     - pass, 13 s (``make formal-tt``)
   * - tt_offer
     - as tt
     - a tracker at the head of its line is offered to D0 within
       8 × TRACKERS + 3 cycles in which D0 is ready (35 at 4 trackers)
     - bounded, depth 48
     - pass, 55 s
   * - tt_done
     - as tt
     - any pass request is offered to D0 within 8 × TRACKERS + 3 cycles in
       which D0 is ready; a tracker whose needs are all met is granted
       completion within TRACKERS cycles and freed in the next
     - bounded, depth 48
     - pass, 70 s
   * - tt_cover
     - as tt
     - a chained tracker served, a killed pass, a reused tracker, a woken
       tracker's replay let through D1, a last reply, a beat dropped beside
       a clean reply, a data reply met with both beats in after its beat 1
       came first
     - cover, depth 16
     - pass, 16 s (``make formal-tt_cover``)
   * - tt_stash_cover
     - as tt
     - a stash kept and one dropped up to the completion, a cancel, an I/O
       release while the stash reply is awaited
     - cover, depth 20
     - pass, 18 s
   * - proto
     - pvh_proto, 4 agents
     - every entry written: P has one owner inside the build and no sharer,
       PS the owner and at most one waiting sharer that is not the owner,
       S no owner and at least one sharer, I nobody; P is written only by a
       look-up that grants the requester the line exclusive (DATA_E,
       UPG_ACK or FWD_GETX); such a grant records the requester as the one
       owner and reaches every other holder with FWD_INV or FWD_GETX; a
       look-up drops no holder that its forward does not reach; DATA_STASH
       is sent only by the final pass of an I/O write whose hint the
       registers take, which records its target inside the build as the one
       owner where the same pass without the hint leaves I with no holder,
       writes memory as without the hint and displaces no other send job
       or memory read; a hint changes nothing else, a refused one is only
       flagged, and the RESOLVE after a drop writes I and asks for nothing
     - unbounded (combinational, every pass and entry)
     - pass, 2 s
   * - proto_cover
     - as proto
     - an upgrade with invalidations, an owner forwarded to, a PS waiter, a
       RESOLVE to two sharers, a recovery, a stash at the look-up with its
       memory read, stashes at the RESOLVE after INV_ACKs and after
       RECALL_DATA, a hint refused at RESOLVE, the RESOLVE after a drop
     - cover
     - pass, 2 s
   * - proto64
     - pvh_proto, 64 agents (coarse sharer vector)
     - every entry written: P has no sharer, PS at most one waiting group,
       S no owner and at least one group, I nobody; P is written only by a
       look-up that grants the requester the line exclusive or by a stash
       to its target; such a grant records the requester as the one owner
       and reaches every other agent of the marked groups with FWD_INV or
       FWD_GETX; after a look-up every copy that was kept or handed out
       lies with the owner or in a marked group, and after the RESOLVE of a
       read or an I/O read so do the reader and an owner that kept S; an
       atomic in S sends INV to every agent of every marked group, its
       requester included, with acks to the home; every UPGRADE in S gets a
       memory read and DATA_E, never UPG_ACK; a GETX or UPGRADE in S
       invalidates every agent of the marked groups but the requester and
       gives their number as the ack count; a read of a line in P(o) from
       another agent writes PS(o) with the requester's group as the one
       waiter and forwards to o, and its RESOLVE marks exactly the
       requester's group and, after ACCEPTS or PUTS, the owner's
     - unbounded (combinational, every pass and entry)
     - pass, 30 s
   * - proto64_cover
     - as proto64
     - an atomic whose requester is among more than 8 agents invalidated,
       an UPGRADE whose group is no longer marked and one to all 16 groups,
       an owner forwarded to, a PS waiter, a RESOLVE to two groups and one
       to the requester's group alone, an I/O read whose owner kept S, a
       read that leaves other copies in place, a stash
     - cover
     - pass, 12 s
   * - dcache_park
     - pvh_dcache_state, 2 trackers, 16 sets
     - a pass parks on a fill only while its install is still to be
       announced; every install is announced in its own cycle; the way a
       tracker is parked on stays pending, or protected from victim choice,
       until the tracker's next pass leaves D3; a way that stops being busy
       marks its set for a way-free wake-up, and only that wake-up clears
       the mark
     - unbounded (PDR)
     - pass, 134 s
   * - dcache_park_cover
     - as dcache_park
     - an install that wakes a parked tracker, a protection release, a
       way-free wake-up
     - cover, depth 12
     - pass, 7 s
   * - dcache_decide
     - pvh_dcache_decide, 4 agents, 16 sets
     - every tracker pass in D3 has exactly one outcome: a tag error
       replays, a bad address and a hit on a settled way go to pvh_proto,
       a hit on a way still pending parks on its fill and replays once it
       is installed, a look-up miss allocates its victim (taking a credit
       and buffer space for a dirty one) or parks on PARK_VCRD, a miss
       without a victim parks on PARK_WAY or replays when the re-check
       finds a candidate, and a blind write is served with a probe hit or
       a credit and parks on PARK_VCRD otherwise; the fill request, the
       credit, the park table, the tag write and the word write go with
       exactly these outcomes
     - unbounded (PDR)
     - pass, 2 s
   * - dcache_decide_cover
     - as dcache_decide
     - a served hit that writes its word, a dirty allocation, each park
       reason, both replays of the re-check, a posted entry
     - cover, depth 4
     - pass, 3 s

The times come from one ``make formal`` with three runs at a time, in the
``make check`` of a clean clone of this tree, which took 149 s in all. The
pvh_tt rows were changed for stashing and for the beat dropped beside a
clean reply since, and their times come from one run of those five proofs
with ``make -f formal/formal.mk -j2`` on the shared machine.

The req_in rows also changed after that run. At 4 trackers neither cap
could be reached (the atomic cap is 8 and the I/O cap 16), so
``a_amo_cap`` and ``a_io_cap`` could not fail whatever the intake's caps
were. The harness now has 17 trackers, one more than the I/O cap, so a
cap one too high can be passed. The atomic count includes the atomic
grants still in the response queue, because the intake claims the
operand entry when it queues the grant. The cap flags of pvh_req_in_pool
were taken out of the invariant ``h_room_flags``. A wrong cap flag broke
that invariant a cycle before the count passed its cap, so the proof
stopped there and never named the cap. Without them the induction needs
depth 3 rather than 2, since a clocked assertion is compared a step after
its expression. In two runs each on their own, at load averages of 17 to
27 on the shared machine, req_in passed in 271 s and 299 s and
req_in_cover in 51 s and 26 s. At 4 trackers and depth 2 req_in had taken
24 s at a load of about 6. The registered head flags of the source queues
added the invariant ``h_head_flags`` (one a source), which ties them to
the queue head. With it, req_in passed in 203 s and req_in_cover in 24 s,
the two run together on the shared machine.

The write-data FIFO changed pvh_axim after that run. The three axim runs
then passed on their own on a machine shared with other jobs: axim_order
in 231 s, axim_flow in 138 s and axim_cover in 45 s. Note that at a load
average of about 35 on 8 cores both bounded runs ran past their 560 s
limit, as the previous design's axim_order did under the same load, and
without the limit they passed in 894 s and 488 s.

The proto64 rows came last. Their times come from one run of the two with
``make -f formal/formal.mk -j2`` on the shared machine at a load average of
about 13. At a load of about 5 they had taken 11 s and 5 s. The harness expands
the groups with a loop of its own, not with the package's
``group_agents``, so a fault in the package's group functions shows as a
difference between the table and the harness. At 64 agents every 6-bit
agent id lies inside the build, so the harness needs no assumption on the
passes or the entries.

The proofs rest on these rules of the neighbouring units, each of which is
checked by an assertion in simulation, in the unit or in its simulation
form. A directory entry that pvh_proto
reads in P, without an uncorrectable error or the recovery mark, names an
owner inside the build. pvh_tt gets a decision only for a pass in flight,
no RESOLVE or RECOVER decision waits for replies, a park names one of the
three wake-ups, an atomic executes only after the trackers started it, and
the I/O port releases a slot only after its operation ended. The final
pass of a stashing write is a LOOKUP or RESOLVE of an I/O write that waits
for no replies, once per tracker, an I/O write never waits for an atomic,
the RESOLVE after a drop asks for nothing, and pvh_data cancels a
DATA_STASH only while its reply is awaited and never beside it. In
dcache_park, D3 works on the set that was in D2 a cycle earlier, parks a
pass on a pending way only when the re-check shows it pending, allocates
only a way that is neither pending, evicting nor protected, and the fill
path installs only a pending way, the one its fill buffer held a cycle
earlier. In dcache_decide, D1 reads the word of every tracker hit on a way
that is not pending.

The bound on a request is composed of the steps above. Once the last
expected reply is in, the tracker asks for its RESOLVE pass in the next
cycle, reaches D0 within 8 × TRACKERS + 3 cycles in which D0 is ready
(see "Pass scheduling" in the design), and,
once the jobs that the decision armed are done, completes within TRACKERS
cycles. How long the memory, the forwards and the agents take is not
bounded by the proofs. The way-free wake-up picks the lowest marked set
first, so the proofs show that a wake-up is never lost but give no bound on
when it goes out.

Each property is also written as concurrent SVA in ``dv/formal_sva/``, one
module a unit, bound into the unit and listed in ``dv/tb/tb.f``. Every
top-level build therefore carries them, in Verilator and in the simulator.
Where the proof counts cycles with helper state, the simulation form uses
an implication with a delay range or the same counter. dv-smoke-s1,
dv-random-s1 and dv-table_p-s1 passed with them in Verilator, and
sim-dv-smoke-s1, sim-dv-random-s1 and sim-dv-table_p-s1 in the simulator.
Since then the whole test list has run with them, in ``make test`` and
``make test-sim``, and passed. The simulation form of ``a_amo_cap`` now
takes in the atomic grants still in the response queue, as the
proof does, and dv-smoke-s1, dv-saturation-s1 and dv-atomic_retry-s1
passed with it in Verilator.

The simulation form of the intake properties also meets two cases that the
proof's agents never produce. A resend marked granted uses a grant only if
one of its kind is outstanding, counted from the cycle the grant is queued,
and is otherwise a new request that may be retried. RESERVE may change
while enabled, so ``a_reservations`` lets a raised reservation stay short
and checks instead that the claims of each cycle, taken without its frees,
never raise the claimed trackers and shortfalls above both TRACKERS and
their value before the cycle. With the fault of R08 (below) planted in a
copy of the tree, a run that raises RESERVE in saturated traffic stopped at
``a_reservations``.

The coarse properties of proto64 sit in a generate block of
``pvh_proto_sva`` that only a coarse build elaborates, so the 64-agent
testbench (``-DPVH_AGENTS64``) is the one that checks them. Its entry and
grant properties are those of proto, whose simulation form already reads
the sharer bits as groups in a coarse build. dv64-coarse_random-s1 passed
with them in Verilator, and with G10's fault (below) planted in a copy of
the tree the same test stopped at ``a_ps_resolve``, its first error. They
have not been run in the simulator.

What the runs read
~~~~~~~~~~~~~~~~~~

The formal front end (``read_slang``) defines ``SYNTHESIS`` unless it is
given ``--no-synthesis-define``, and every assertion block of the RTL sits
under ``ifndef SYNTHESIS``. Before this tree no run read an assertion of
the RTL, which is how a wrong implication written in the trackers' RTL
could pass the trackers' proof. Without the define the front end stops
with an error on every RTL file that holds a concurrent assertion, because
it takes no implication (``|->``, ``|=>``) and neither ``$stable`` nor
``$onehot0`` in a property. The concurrent assertions therefore cannot join
a proof as they are written. pvh_proto has immediate assertions only, so
proto and proto_cover now read it without the define. Of its 13, 12 are
proved. ``a_reply_data`` fails at once under the harness's free pass,
because it checks a rule of the trackers (the reply data flag of a RESOLVE
pass) that the harness does not model, so the two runs remove it. It is
checked in simulation only, as are pvh_axim_first's two immediate
assertions, which share a read with the concurrent ones of pvh_axim.

The counts are the assertion and cover cells left after each run's
``prep`` and ``chformal``, listed with Yosys. pvh_proto is placed twice in
its harness (with and without the stash hint), so each of its assertions
counts twice.

.. list-table::
   :header-rows: 1
   :widths: 20 46 34

   * - Run
     - What it reads
     - What it proves
   * - fifo
     - 14 harness assertions
     - all, unbounded
   * - data_in
     - 1 harness assertion (``a_no_overflow``)
     - all, unbounded
   * - axim_order
     - 4 harness assertions (``a_raw``, ``a_waw``, ``a_war``, ``a_aw_order``)
     - all, to depth 15
   * - axim_flow
     - the other 15 harness assertions
     - all, to depth 13
   * - req_in
     - 71 harness assertions, ``h_*`` invariants included
     - all, unbounded
   * - tt
     - 41 harness assertions (without ``a_head_offered`` and ``a_done_*``)
     - all, unbounded
   * - tt_offer, tt_done
     - 4 (``a_head_offered``) and 8 (``a_done_*``) harness assertions
     - all, to depth 48
   * - proto
     - 18 harness assertions and 24 of pvh_proto (12 in each instance)
     - all, unbounded
   * - proto64
     - 18 harness assertions and 15 of pvh_proto (of its 17 without
       ``a_reply_data``, ``a_owner`` and ``a_p_clean`` fold to true at 64
       agents)
     - all, unbounded
   * - dcache_park
     - 36 harness assertions
     - all, unbounded
   * - dcache_decide
     - 17 harness assertions
     - all, unbounded
   * - cover runs
     - their harness's covers (8 for req_in_cover), since SymbiYosys
       removes the assertions in cover mode (its preparation script runs
       ``chformal -live -fair -assert -remove``)
     - that each cover is reached

No run reads an RTL concurrent assertion. They are checked in simulation
only, in ``make test`` and ``make test-sim``.

Planted faults
~~~~~~~~~~~~~~

``formal/faults.tsv`` lists one-line faults, at least one for each
property the proof runs check (126 rows), and ``formal/faults.py`` plants
each in a copy of ``rtl/`` and ``formal/`` under the build folder and runs
the named proof once, two at a time (``make formal-faults``, or the script
with row ids or run names). A fault passes the check when its proof fails,
or for a k-induction proof ends undecided at an invariant. A fault whose
proof passes, errors or times out fails the script. The rows together take
far longer than ``make formal``, so the script is not part of ``make
check``.

One run of the script over all 91 rows was made on this tree, and the
four rows whose text the trackers' timing changes had moved (T02, T03,
T15, T16) were rewritten to the new lines and run again. 61 faults failed
their proof at a named assertion, and 28 ended a k-induction proof
undecided at an invariant (the tt and req_in rows, whose harness
invariants then no longer hold), which the script counts as stopping the
proof. Two faults were not caught: R10 raises the atomic cap of the
intake's pool by one and R11 raises its I/O cap by one, and the req_in
proof still passed on each, because its 4 trackers could not reach either
cap.

After the req_in harness moved to 17 trackers, its 14 rows were run again
(``python3 formal/faults.py req_in``, 213 s) and all of them stop the
proof. The other rows use harnesses that this change left alone.

The trackers' decoded D3 decision moved the text of T08 and T09, so both
rows were rewritten to the new lines and run again (``python3
formal/faults.py T08 T09``, 340 s). Both end the tt proof undecided at an
invariant, T08 at ``h_one_pass`` and T09 at ``h_stash``.

.. list-table::
   :header-rows: 1
   :widths: 10 36 54

   * - Fault
     - Row property
     - Result
   * - R01, R02, R03
     - ``a_req_credits``, ``a_rsp_credits``, ``a_dat_credits``
     - undecided at ``h_credits``
   * - R04
     - ``a_decided_once``
     - undecided at ``h_queue``
   * - R05
     - ``a_alloc_match`` or ``a_retry_match``
     - undecided at ``a_alloc_match``
   * - R06
     - ``a_never_retried``
     - undecided at ``h_retry_head``
   * - R07
     - ``a_grant_owed``
     - undecided at ``h_wait_queues``
   * - R08
     - ``a_reservations``
     - fails at ``h_room_flags``
   * - R09
     - ``a_ras_cap``
     - undecided at ``h_room_flags``
   * - R10
     - ``a_amo_cap``
     - undecided at ``a_amo_cap``
   * - R11
     - ``a_io_cap``
     - undecided at ``a_io_cap``
   * - R12
     - ``a_alloc_register``
     - undecided at ``a_alloc_register``
   * - R13
     - ``a_free_never_negative`` or ``a_free_no_wrap``
     - undecided at ``a_free_no_wrap``, ``h_free`` and ``h_room_flags``
   * - R14
     - ``a_granted_finds_tracker``
     - undecided at ``a_free_no_wrap``

The induction step of R10 and R11 starts from a state that the step
chooses, so we also ran the same harness from reset as a bounded check
with each fault planted and only its cap assertion kept. R10 fails
``a_amo_cap`` at step 15 with nine atomics in flight and R11 fails
``a_io_cap`` at step 20 with 17 I/O trackers held, so both faults break
their cap on a trace from reset.

T20, added with ``a_beat_drop_unwaited``, was run on its own and ends the
tt proof undecided at that assertion.

The set-aware pass scheduler moved T14 to the arbiter's new request line,
and T25 lets new lookups go ahead of a head that has waited HEAD_WAIT
cycles. All 25 tracker rows were then run again (``python3
formal/faults.py --jobs 1 tt tt_offer tt_done``, 979 s in all). T13, T14, T15
and T25 fail their proof at the row property, and the other 21 end the tt
proof undecided, so every one stops its proof. T05 ends it at ``h_cand``,
as it did before the change.

T26 to T28 plant faults in the trackers' flags for the two beats of a data
reply: beat 1 taken as the last beat, beat 1 setting both flags, and the
look-up after a recovery keeping them. They and the 18 other rows on
``pvh_tt.sv`` and ``pvh_tt_done.sv`` (T02 to T04, T06, T08 to T11 and T15
to T24) were run after the change (``python3 formal/faults.py --jobs 1``
with those ids, 364 s in all), and all 21 stop their proof. T15 fails
tt_done at ``a_done_freed``, and the others end the tt proof undecided,
T26 at ``a_relook_beats`` and T27 and T28 at ``h_beats``.

The coarse mode rewrote the lines of six transition-table rows (P02, P03,
P05, P09, P10 and P21), and the registered FIFO head moved F03's line. Each
was given the same fault on its new line, and F06 was added for the
registered head's next entry. All 25 proto rows and all six fifo rows were
then run (``python3 formal/faults.py proto`` and ``fifo``), and every one
stops its proof. The proto proof runs the 16-agent build, and the coarse
branch of the table is proved by proto64.

B01 to B03 were added with data_in. They count one beat fewer in the
hold, leave out the beat the open port may take, and never hold. Each
fails ``a_no_overflow`` (``python3 formal/faults.py --jobs 1 data_in``, 14
to 19 s each).

G01 to G19 were added with proto64, one for each of its 18 harness
properties and one (G19) that reads the group bits as single agents. They
were run one at a time (``python3 formal/faults.py --jobs 1 proto64``, 3 to
6 s each), and every one fails the proof with a counterexample at its row's
property. Most also fail other properties, for example G03 (the atomic's
INV leaves out its requester) fails ``a_atomic_inv``, ``a_covered`` and
pvh_proto's own ``a_inv_every_holder`` and ``a_reply_from``.

Gate level
----------

``make gls`` runs the reduced build's synthesized netlist in the
simulator's four-state mode, with the cell models of the kit (timing paths
and checks off) and the RAM macro models. Every register starts unknown.
It runs two benches, one after the other.

The reset check (``dv/gls/pvh_gls_tb.sv``) holds reset with idle inputs,
releases it and checks for 200 cycles that no handshake, credit or
interrupt output is unknown.

The top-level test (``make gls-test``, which needs the netlist but not the
layout) builds the reduced top-level testbench around the netlist's
pvh_top, with the agents, the memory model, the I/O master and the C model,
and runs test_smoke with seed 1. The test brings the home out of reset,
waits for the boot sweep (1,024 directory-block writes), reads the ID
register and sends one GETS to a line in I. The GETS misses the directory
cache, so the home fills the directory block from memory, then reads the
line and answers DATA_E. The model checks every message and the directory
entry, and the agents' checkers and the completion bound run as they do on
the RTL. The test passes only with its own PASS line and a zero exit. It
runs 3,506 cycles, and the build and run take about 20 seconds.
``GLS_TEST`` and ``GLS_SEED`` name another test. test_table_p, test_random
and test_reset_mid (seed 1) also passed on the netlist this way, in under a
minute each.

Some checks cannot reach into a flat netlist and are left out of the
gate-level build. The define ``PVH_GLS`` removes those in the testbench.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Left out
     - Reason
   * - Assertions inside the RTL modules
     - Synthesis drops them.
   * - SVA forms of the formal proofs (``dv/formal_sva/``)
     - They bind into units that the netlist no longer has, so their file
       list is not read.
   * - Cover points (``hn_cover*`` binds in ``tb_top``)
     - The same. Coverage is measured on the RTL.
   * - SRAM bit flips, row reads and the error-counter preset
       (``hn_sram_if``)
     - They name macro instances and registers by their RTL paths. In the
       netlist the macros keep their instance names only as flat escaped
       identifiers. A test that calls them stops with a fatal error, so the
       error-injection tests and the cover tests that use them run on the
       RTL only.

The testbench samples the ports at the rising clock edge. On the RTL the
registers change through nonblocking assignments, after that sample. The
netlist's flip-flop cells have no delay and change their outputs in the
same time step, so the gate-level run depends on the simulator running the
testbench's edge process before those changes reach the ports. We checked
that it does with one flip-flop cell and an inverter; another simulator
would need the same check.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 46 deliberate one-line faults, each with
its file, line, old text, new text and the test that should catch it.
``dv/mutants/draw.py`` draws lines with shuf from a fixed seed, half from
control logic and half from data logic, and gives each the first operator
of a fixed list that applies to it. A pool too small for its half leaves
the rest of the draw to the other. Draws only add rows, and a row follows
its text when a split or an edit moves it. The gaps in the numbering
(M05, M06, M11 and M14) are rows that left the table in its first days,
when their lines were rewritten or removed. A row whose text is gone now
stays, and the runner reports it as gone, which fails the run.

Thirty rows come from draws over the units' own files (``rtl/pvh_*.sv``),
13 in control logic and 17 in data logic. The shared cells and RAM
wrappers in ``rtl/common`` and ``rtl/ram`` are not drawn from. The latest
of these rows, M34, was drawn with every unit that has a unit test and the
top::

   python3 dv/mutants/draw.py --count 1 --units pvh_atomic=unit_atomic \
     pvh_axim=unit_axim pvh_data=unit_data pvh_dcache=unit_dcache \
     pvh_dmem=unit_dmem pvh_fwd=unit_fwd pvh_iocoh=unit_iocoh \
     pvh_proto=unit_proto pvh_ras=unit_ras pvh_req_in=unit_req_in \
     pvh_top=dv-random-s1 pvh_tt=unit_tt

Five rows, M35 to M39, come from the stashing lines. Stashing was built on
top of da8b20e, and we take a line as a stashing line when it was added or
changed since that revision and its own text, without its comment, names
stash in any case. The same command with ``--since da8b20e --match stash``
applies this rule. It is mechanical and misses stashing logic on lines
that do not name stash (a row of the transition table, for example), but
nobody picks the lines. The pool held 47 lines, only two of them data
logic, so the draw of five gave four rows, and a draw of one more took M39
from the control lines.

Five more rows, M40 to M44, come from the lines of the coarse sharer
vector. Its RTL was built on top of b81e53b, and since that revision
pvh_proto, pvh_dcache, pvh_dmem, pvh_tt and pvh_fwd have changed only for
the coarse mode. We take a line of these units as a coarse line when it
was added or changed since b81e53b and its own text names a sharer, a
mark, a group, an upgrade or the coarse mode, because those are what the
mode changes: the meaning of a sharer bit, the bits that a requester or a
replying owner marks, and the UPGRADE rule. The draw was::

   python3 dv/mutants/draw.py --count 5 --since b81e53b \
     --match 'shar|mark|group|upgrade|coarse' --units pvh_proto=unit_proto \
     pvh_dcache=unit_dcache pvh_dmem=unit_dmem pvh_tt=unit_tt pvh_fwd=unit_fwd

The match leaves out the five reply decodes of the RESOLVE pass, which the
same change only realigned. The pool held 13 lines, all in pvh_proto, two
of them control logic. pvh_tt and pvh_fwd changed only in assertions,
pvh_dcache and pvh_dmem only in their recovered-entry constants (and
pvh_dcache in an assertion), and the group functions of
pvh_pkg (group_agents, group_ack_count) are outside any module body, which
a draw over the units never reaches. Two data lines of the pool, M43's
among them, sit in the precise branch that the change rewrote. Every row names
unit_proto, which runs its 16-, 4- and 64-agent builds in turn. In the
64-agent build upgrade_kept is a constant 0, so M41 and M43 can only show
in the precise builds.

Six rows, M45 to M50, come from the function bodies of the package. With
``--functions`` the draw takes its lines from the body of every function
in ``rtl/pvh_pkg.sv`` and needs a test for each function that has a line
to draw, which we take as the unit test of a unit that calls it. The draw
was::

   python3 dv/mutants/draw.py --count 5 --functions wr_at=unit_ras \
     slice_bits=unit_ras dir_block_addr=unit_dmem prefix_or=unit_fwd \
     lowest_onehot=unit_req_in round_robin_onehot=unit_fwd \
     onehot_index=unit_fwd group_ack_count=unit_proto ack_count=unit_proto

The pool held 11 lines in nine functions, two of them data logic.
group_agents, agent_group, build_sharers and the other functions hold no
line that an operator of the list applies to, because their statements
only select bits, shift, cast or compare by size, so no draw can reach
them. The five rows fell on onehot_index (twice), prefix_or,
dir_block_addr and wr_at, and none on the coarse functions. We then drew one more row from the coarse lines of the
package by the rule of M40 to M44, with the same pairs and
``--count 1 --since b81e53b``. That pool was the two lines of
group_ack_count, and M50 took the sum of the marked groups.

.. list-table::
   :header-rows: 1
   :widths: 8 26 40 26

   * - Row
     - Line
     - Fault
     - Killed by
   * - M34
     - ``pvh_tt_timeout.sv`` 224
     - the timeout record's operand phase taken when no operand is owed
     - ``unit_tt`` (111 s)
   * - M35
     - ``pvh_ras.sv`` 480
     - a carry into the upper half of a stash counter in every cycle
     - ``unit_ras`` (assertion ``a_stash_split``, 11 s)
   * - M36
     - ``pvh_tt_timeout.sv`` 234
     - the stash phase taken by a timed-out tracker that owes no stash
     - ``unit_tt`` (111 s)
   * - M37
     - ``pvh_data_send.sv`` 96
     - every send but DATA_STASH taken as a stash send, and DATA_STASH as a plain one
     - ``unit_data`` (481 s)
   * - M38
     - ``pvh_tt_done.sv`` 95 (112 since the reply check became per tracker)
     - a stash reply expected from every agent but the target
     - ``unit_tt`` (122 s)
   * - M39
     - ``pvh_tt_done.sv`` 164
     - a tracker's stash taken as met before the target replies
     - ``unit_tt`` (85 s)
   * - M40
     - ``pvh_proto.sv`` 103
     - an UPGRADE in S of the coarse build answered with UPG_ACK, as if its
       group proved the copy
     - ``unit_proto`` (assertion ``a_coarse_no_upg_ack``, 64 agents, 52 s)
   * - M41
     - ``pvh_proto.sv`` 262
     - in a precise build, a GETX in S from a sharer answered with UPG_ACK
       and an UPGRADE from a sharer sent data
     - ``unit_proto`` (16 agents, 41 s)
   * - M42
     - ``pvh_proto.sv`` 457
     - after a PUTS to a forwarded GETS, only the bits common to owner and
       requester marked
     - ``unit_proto`` (16 agents, 46 s)
   * - M43
     - ``pvh_proto.sv`` 110
     - a precise build's UPGRADE in S kept when the requester is no longer
       a sharer, and turned into a GETX when it is
     - ``unit_proto`` (16 agents, 48 s)
   * - M44
     - ``pvh_proto.sv`` 96
     - every group of the 64-agent build taken as marked
     - ``unit_proto`` (64 agents, 57 s)
   * - M45
     - ``pvh_pkg.sv`` 691 (onehot_index)
     - each index bit taken from the positions where that bit is clear
     - ``unit_fwd`` (assertion ``a_fwd_cand_pending``, 130 s)
   * - M46
     - ``pvh_pkg.sv`` 670 (prefix_or)
     - the prefix OR built with AND, which gives zero for every vector
     - ``unit_fwd`` (assertion ``a_grant_requested``, 97 s)
   * - M47
     - ``pvh_pkg.sv`` 693 (onehot_index)
     - every index bit set, whatever the one-hot input
     - ``unit_fwd`` (assertion ``a_fwd_cand_pending``, 100 s)
   * - M48
     - ``pvh_pkg.sv`` 637 (dir_block_addr)
     - a directory block's address taken below DIR_BASE instead of above
     - ``unit_dmem`` (assertion ``a_sweep_address``, 74 s)
   * - M49
     - ``pvh_pkg.sv`` 577 (wr_at)
     - an APB write taken by every register except the one addressed
     - ``unit_ras`` (30 s)
   * - M50
     - ``pvh_pkg.sv`` 763 (group_ack_count)
     - the marked groups subtracted from the count instead of added
     - ``unit_proto`` (assertion ``a_ack_count``, 64 agents, 111 s)

``make mutants`` (``dv/mutants/run.py``) applies each fault to a copy of
the tree, builds the test without coverage and runs it. In these runs a
unit test stops at its first failed seed or size, and since each size is
built just before its first run, a row builds only the sizes it reaches.
Every row is a job of its own and runs beside the other rows, and in
``make check`` beside the other stages' jobs, within the same job slots.
The copies share one object cache, so a row compiles only the model files
that its fault changed since an earlier row of the same test. With it the
three unit_tt builds of a second fault took 119 s of compute against 530 s
for the first, on the shared machine. ``MUTANTS`` picks rows by id or by
test (``make mutants MUTANTS=M35``), and each row's time goes to
``build/mutants/times.tsv``. The test's own failure, an assertion or the
cycle watchdog kills a mutant. A build error or the 900-second wall-clock
limit does not. One row is waived with its reason in
``dv/mutants/waivers.tsv``: M21 sets a field of the LOOKUP pass that the
transition table reads only in RESOLVE and RECOVER passes. In the last
``make check`` before the coarse rows every other row was killed, none by
the wall-clock limit, and the 35 rows took 767 seconds with four at a
time. M40 to M44 were then run one at a time with ``make mutants
MUTANTS=<id>``, and each was killed with the time in the table above. M45
to M50 were run in the same way after their rows were committed, and each
was killed, so none needed a new test. Planted in the proto64 proof, M50
also fails ``a_getx_acks``. M37
was run again alone once sizes were built at their first run, with two job
slots on the shared machine. It was killed in 786 s, 485 s of them in the
run of seed 1, which goes on past its first error to the end of its
traffic (3,698 errors).

Status
------

These documents were first written against the models and the package,
before the RTL, and the model runs listed in the design document were run
and passed. The directed tests below were written later. On the design as
it ships every unit and top-level test passes in ``make test`` (Verilator)
and every top-level test in ``make test-sim`` (the simulator), except those
listed with their reason in ``dv/known_failures.txt``.

test_sink_held and test_sink_held_io_r pass on seeds 1 and 2 in the full
and reduced builds. In ``dv-sink_held-s1`` the 66 DATA in beats are taken
within 126 cycles of the release and written within 128 while every
outbound channel is held, and no DATA in or R beat waits on a low ready
for more than 3 cycles, against a bound of 38.

Of the stashing tests, test_stash, test_random_stash on seeds 2 and 3 and
in the reduced build, and test_stash_recovery first failed. test_stash and
the reduced test_random_stash failed in the testbench, which guessed a
stash's line from its data and took a cancelled write of an earlier round;
DATA_STASH now carries its line. test_random_stash on seeds 2 and 3 showed
two faults of the reference model: it gave a memory write to the first
request on the line that owed one rather than to the request on the
write's tracker, and it took the AxID of a write pushed before its tracker
completed as a second grant of that tracker. test_stash_recovery found a
fault of the design older than stashing: an I/O write whose look-up found
an uncorrectable entry never completed, because the look-up after the
recovery cleared the write's slot. The slot now keeps the write's own
bytes (test_io_recovery and test_io_recovery_dirty).
test_resolve_error first failed, because the home
dropped owner data that came before a clean reply and logged no error for
it; the trackers now take such a reply as the one that carries data.

test_clean_with_first_beat first failed at both sizes. For ACCEPTS, EJECT
and a flush's RECALL_ACK the home took the reply as clean, as specified,
but kept the first beat without an error and logged one PROTOCOL error
where the model expects two. For an atomic's RECALL_ACK the home used both
beats as the line, so the atomic returned the owner's data rather than
memory's, no memory read went out and no error was logged. A beat taken
beside the clean reply that ends its tracker's wait is now dropped from
the data buffer's port register a cycle later, and an atomic's slot takes
no owner beats after a clean RECALL_ACK. test_recall_ack_before_data,
added then, failed on the atomic with that slot rule as it was, and passes
now.

test_beat_before_clean_reply, test_beat_with_clean_reply and
test_beat_after_clean_reply first failed at both sizes. With the first beat
in the reply's cycle, ACCEPTS, EJECT and the RECALL_ACK of a flush or a
full-line I/O write got one PROTOCOL error where two are expected, a
partial I/O write to the upper beat sent beat 0 to memory with every strobe
set, and an atomic acted on the owner's data with no error. The beat beside
the reply is now logged and dropped, and all three pass.

test_atomic_poison_dirty, test_stray_operand, test_wb_data_wrong_source,
test_reset_outputs, test_io_ras_wait, test_granted_without_grant and
test_reserve_in_traffic first failed on the design or on its checkers, and
pass now, as do test_granted_other_source, test_granted_other_source_atomic,
test_granted_other_source_slow_memory, test_recall_ack_with_beat and
test_flush_ack_with_beat, which failed in all three builds before the
intake checked a granted resend against its own source's grants and a
beat beside its agent's clean reply was dropped by source.
test_read_bw_one_class_cold missed the read-bandwidth target (0.843 on
seeds 1 to 3) until a read that misses the directory cache read its line
ahead, and passes now (1.000 on seeds 1 to 8). test_err_count and the
trackers' unit bench were aimed again at what they test, because the read
ahead moved their timing. With the set-aware pass scheduler and the
completion that takes a COMP_ACK straight into its grant,
test_read_bw_walk measures 0.858 to 0.868 on seeds 1 to 8 and
test_read_bw_walk_all 0.855 to 0.865, and both pass.

Directed tests from the model findings
--------------------------------------

test_grant_before_retry
   Fill every class-0 tracker with reads that the memory model holds, with
   no request retried. Agent A sends a class-0 GETS, and the agent model
   holds the RETRY back on RSP out while one read returns, its tracker frees
   and the CRD_GRANT goes through. A must keep the grant and not resend for
   64 cycles, then resend once the RETRY arrives, retried exactly once, and
   complete with DATA_E. The test runs twice, with agents 0 and 1. No
   protocol error is logged, and a grant that is never used fails the test.

test_eject_then_remote_write
   A holds a line in E and sends EJECT. The agent model delays WB_ACK. B
   sends GETX, gets DATA_E and stores. A's model must make no load from the
   line while its EJECT is outstanding, and the data checker sees B's value
   on every later load. Every other round B runs an ATOMIC instead, as in
   the model's counterexample.

test_park_on_installed_fill
   Two trackers look up two lines of one uncached directory block, the second
   issued into D0 one cycle before the fill installs. The second pass must
   replay rather than park, and both requests complete within the bound.
   Repeat with the install one and two cycles later. The install is not
   seen at the ports, so the memory model holds the block fill while the
   first request parks, and each round moves the second REQ handshake by one
   cycle against the fill's last R beat, from 17 cycles before it to 11
   after. With D0 two cycles after the handshake, that puts D0 zero, one,
   two and three cycles before the install for any delay from the last beat
   to the install of up to 13 cycles. Both requests must complete within 440
   cycles of the last fill beat (two memory reads of 120 cycles and 200
   cycles of slack).

test_posted_write_stall
   Keep trackers holding lines in many directory blocks while a stride of
   other lines evicts those blocks, and hold AWREADY low so pvh_dmem fills.
   Then let the owners reply so every RESOLVE misses. Passes must park on
   PARK_VCRD and replay, no entry write is lost (the model and the coverage
   checker agree after AWREADY returns), and nothing hangs. Half the trackers
   hold a line in PS, one line in each of as many blocks, with the owners'
   replies held back. Twelve further blocks per set evict them while AWREADY
   and WREADY are low for 1,500 of every 2,000 cycles. With both then held
   low, four more blocks per set add dirty victims and the owners reply.
   After 4,000 cycles AWREADY returns, and every PS line is read again by an
   agent that does not hold it. It must get DATA_S, because a lost entry
   write would bring back the stale PS entry. The memory model also counts
   writes per block, so the test checks that every block holding a PS line
   was written back before its owner replied and got a strobed entry write
   afterwards. The parking itself cannot be seen at the ports.

test_atomic_retry
   Eight atomics hold the operand store while the memory keeps their reads
   back, and trackers are free. A further ATOMIC is retried, and once one
   atomic completes its source gets an atomic-only grant (amo 1), resends
   and completes. The test is repeated with two atomics waiting.

test_saturation
   Every agent sends 160 misses at once with no limit on requests in flight,
   with a 120-cycle memory, and resends a retried request ahead of its new
   ones. RETRY and CRD_GRANT are counted over 4,000 cycles while the
   trackers are full and reported as rates. Every request completes, every
   RETRY gets one grant, and no agent that has a retried request waits more
   than 1,024 cycles (four times the default AGE_LIMIT) for a grant. The
   agents fail the test when a resend made with a grant is answered with
   RETRY, and the model fails it when one tracker is named to two requests
   at once. Nothing may be logged, because a resend whose grant the home
   has lost would count as a protocol error. The longest time an agent
   completes nothing is reported as well.

test_bad_addr_chain
   A request for a bad line must never wait behind another bad request as
   if the line were ordinary, or an agent could read a directory block
   through a carve-out line and then write it back. With 4,096 blocks, the
   carve-out line chosen has its data where the directory block of lines
   592 to 607 sits, and the line past DIR_BLOCKS would meet line 600 if its
   index wrapped. Agents first hold lines of that block in E, M and S, and
   a stride of ten blocks through its set evicts the block, so the next
   look-up reads it from memory. Then, for each of the two bad lines, nine
   pairs of requests (GETS, GET_INSTR, GETX, UPGRADE, PUTX, EJECT and
   ATOMIC in turn) come from two agents with 0, 1 and 2 idle cycles
   between their REQ handshakes, three agents send at those spacings, and
   two agents send back to back while a bad I/O read or write is pushed
   from four cycles before to four cycles after them. The test checks the
   handshake spacing it asked for. Every request must get ERROR and no
   data, forward or memory write may go out. The line's two memory beats
   and those of the block its entry would sit in must not change, and the
   error log must show exactly one PROTOCOL event a request, the first
   recorded with the line's address and the rest in ERR_LOST. Afterwards
   the held lines are taken by other agents, with the owner data, acks
   and states that their history gives, and random traffic runs on the
   block with nothing logged.

test_fill_behind_writeback
   The model run with the fill ordering removed gave this counterexample.
   Agent 0 holds a line, so its directory block is dirty. With AWREADY and
   WREADY low, a stride of ten blocks through its set evicts the block, and
   its write-back waits in the home. Agent 1's GETS of the line misses the
   block and must not complete while AWREADY stays low for 1,000 cycles.
   Once AWREADY returns it must get owner data, because a fill read ahead of
   the write would bring back the entry in I. Four rounds, on four sets.

test_read_bw_evict_clean, test_read_bw_evict_dirty
   The warm read-bandwidth traffic, with at most 4 requests per agent, and
   an agent cache of four lines. After each miss the agent evicts its
   oldest line, clean (EJECT) after loads and dirty (PUTX) after stores, so
   every read is paired with an eviction. An L2 holds its evictions in a
   write-back buffer apart from its miss slots, so each agent here may
   also have 2 PUTX or EJECT in flight besides its 4 requests. The other
   tests keep evictions within the request limit. The tests have no
   target. Over the 8,000-cycle window they report the read beats a
   cycle, the requests accepted and retried a cycle, the evictions a
   cycle and the mean cycles from sending a miss to its completion at the
   agent. For the PUTX whose memory write is accepted in the window they
   report the mean cycles from the REQ handshake to the DBID, from the
   DBID to the last WB_DATA beat, from that beat to the AW handshake of
   the line's memory write (the hand-off as seen at the ports) and from
   the REQ to that AW, and for EJECT from the REQ to the WB_ACK. Probes
   inside the home add the passes entering D0 a cycle, the cycles in
   which a pass waits on a D1 hold, the PUTX tracker life (trackers held
   over trackers allocated), the mean cycles a ready line write waits for
   its push, the line writes a cycle, the cycles with the write-data FIFO
   full and the cycles in which W carries a beat. Besides the reference
   model's checks, each test fails when D1 holds take 10% of the window
   or more, the plan's bound for the directory cache not to limit the
   mix.

The stashing tests below were written before the stashing RTL. On a tree
without it they fail, because no DATA_STASH comes, the stashing registers
answer PSLVERR and the counters stay at zero. Each one keeps the agent
models' replies to DATA_STASH under test control: an agent keeps, drops or
keeps at random, and may take the beats or send its answer late, hold its
INV or RECALL back, or store to a kept line and evict it at once. Every
agent drops a stash while it has a request or an eviction out for the
line, retried requests included, and reports a DATA_STASH for a line it
still holds in S, E or M as an error.

An agent that keeps at random keeps a stash that no rule makes it drop
with a chance of 50%. ``+STASH_KEEP_PCT=<n>`` sets another chance for a
run, and a test may set its own (test_stash_wstall uses 60%). An agent
whose cache is full evicts one of its lines that has no request out to
make room, and drops the stash only when it has no such line.

The testbench matches each DATA_STASH to the oldest stashing write that
names its target and the line in its addr, fails one that no write of
the I/O master's matches or whose two beats name different lines, and
checks the copy against that line's last value. The model takes the line
from addr too. It fails a line other than that of the write its tracker
owes a stash, checks that the beats follow every acknowledgement and
leave only once the copy is whole and clean, and fails a DATA_STASH that
no write owes. Every other DATA message from the home must carry addr
zero, which the agents check. The testbench also fails
a forward of the line that reaches the target before the home has taken
the target's answer, and the cases compare STASH_KEPT and STASH_DROPPED
with the model's counts once the traffic has drained.

test_stash
   One write a row, to lines in I, S, P clean and P dirty, full and
   partial, naming a third agent or the sharer or owner itself, with the
   target keeping two rows in three. The target must hold E or nothing as
   its answer says, every other copy is gone, memory holds the line's last
   value, and the next GETS is forwarded to the target after a keep and
   served from memory after a drop. Hints refused for stashing off, a
   masked target and targets beyond the build (AGENTS and 63) send nothing
   and count a drop, and TARGET without STASH counts nothing. A partial
   write over dirty data with a poisoned beat sends nothing, counts a drop
   and leaves the poisoned line in memory for the next reader, while a
   full write over it stashes. A stash already sent when stashing is
   turned off goes on, and the next write is refused. A held answer gives
   a TIMEOUT record with phase 14, the write's operation (8 or 9), its
   tracker and line. The registers read their reset values, ignore
   reserved bits, clear the counters on any write, and 0x0AC answers
   PSLVERR. STASH_MASK_HI reads zero in a build of up to 16 agents.

test_stash_target_pending
   A stashing write to a line in I names agent B while B's GETS for the
   line is queued or retried, and the agent model must answer STASH_DROPPED.
   The GETS then completes with DATA_E and no ERROR, STASH_DROPPED counts
   one, and memory holds the written line. Repeat with B's GETX, with B's
   EJECT and PUTX of a line that the write recalls, and with the GETS
   resent after a CRD_GRANT.

test_stash_sharer_target
   A and C hold the line in S. A stashing write names A while the agent
   model holds A's INV back and lets DATA_STASH through at once if the home
   sends it. The home must send DATA_STASH only after both INV_ACKs. A keeps
   the stash, and a GETX from C then gets OWNER_DATA from A with the written
   line. Repeat with the line in P(A), clean and dirty, and the RECALL reply
   held back.

test_stash_chained_request
   A stashing write to a line in I names A, and the agent model holds A's
   STASH_KEPT for 200 cycles. C's GETS is allocated after the write and
   must not get its FWD_GETS to A before STASH_KEPT has arrived. C then gets
   OWNER_DATA with the written line. B of the write comes before the reply,
   and a second write of the same AWID to another line completes meanwhile.

test_stash_dropped_then_read
   A drops a stash, after a delay, and C's GETS waiting behind the write
   must then get DATA_E from memory with the written line. No forward goes
   to A. Repeat with the drop caused by a poisoned slot.

test_stash_wstall
   Stashing full and partial writes while the memory model holds AWREADY
   and WREADY low for 2,000 cycles and answers writes after 400 cycles,
   with the targets keeping and dropping at random. Other lines reuse the
   tracker ids, and a PUTX from a target that kept its line waits behind
   the write. Memory, the reference model and the data checker must agree
   on every line, and each stash tracker completes only after its write
   has been handed to the memory master. Sixteen writes to lines in I, S
   and P start together at the beginning of a stall, with 64 loads and
   stores of other lines beside them, and half the agents store to a kept
   line and evict it at once. Random traffic with stashing writes on the
   same lines follows. The hand-off itself is not seen at the ports, so
   the test relies on the model, which fails a tracker named by a new
   request while its stash still waits, and on the memory check of every
   line at the end.

test_stash_partial_bad_read
   A stashing partial write to a line in I, once with RUSER poison (a
   double-bit error in the memory model) and once with SLVERR on the memory
   read for the copy. Memory must hold
   the old bytes plus the written ones, no DATA_STASH is sent, STASH_DROPPED
   counts one, POISON is logged, and B is OKAY. The memory write carries no
   poison, and once the memory answers cleanly again a GETS gets the merged
   line unpoisoned.

test_stash_recovery, test_stash_reset_mid, test_random_stash
   As in the table above. The random test runs on seeds 1 to 3 in the full
   build and seed 1 in the reduced one. Its agents hold at most 24 lines,
   and they used to drop every stash that found the cache full, so a kept
   stash rarely met later traffic (seed 1 kept 13 of 83, and dropped 52
   for want of room). They now keep at the stated chance.

   The test and test_stash_bench print the agents' answers as METRIC
   lines: kept, dropped for a request or eviction out, dropped by chance,
   the evictions made for room and the forwards, INV and RECALL that
   found a kept line still held. The figures below are from one run of
   each, which passed. STASH_DROPPED also counts the hints that the home
   refused, so it is larger than the agents' drops.

   .. list-table::
      :header-rows: 1
      :widths: 30 10 10 16 12 12 10

      * - Run
        - Sent
        - Kept
        - Dropped (request out, chance)
        - STASH_DROPPED
        - Evictions for room
        - Forwards met
      * - dv-random_stash-s1
        - 100
        - 32
        - 68 (14, 54)
        - 93
        - 22
        - 35
      * - dv-random_stash-s2
        - 99
        - 51
        - 48 (9, 39)
        - 65
        - 44
        - 51
      * - dv-random_stash-s3
        - 76
        - 28
        - 48 (6, 42)
        - 73
        - 22
        - 33
      * - dvr-random_stash-s1
        - 54
        - 26
        - 28 (1, 27)
        - 113
        - 17
        - 17
      * - dv-stash_bench-s1
        - 5, by the testbench
        - 2
        - 3 (1, 0)
        - none
        - 0
        - 0

   test_stash_bench tells its agents to keep or drop, so two of its three
   drops were ordered, and its beats never come from the home. The reduced
   run of test_stash_bench gives the same figures. Seeds 1 to 5 of
   test_random_stash in the full build also passed with
   ``+STASH_KEEP_PCT=90`` and with 100.

test_stash_bench
   A check of the testbench alone, which passes with or without the
   stashing RTL. DATA_STASH beats for stashing writes that were never
   issued are handed to the fabric as if the home had sent them, and the
   answers are taken back before they leave. A kept line must be held in E
   with the beats' data, the beats of two lines for one target, interleaved
   and the later write's first, must each be matched to their own line by
   addr, a target with its own GETS held in its queue must drop
   although it is told to keep, and a held answer must stay in the agent
   for its cycles.

The tests below run in the 64-agent build, where groups hold 4 agents
(agent 5 is in group 1 with agents 4, 6 and 7, agent 9 in group 2). They
come from the coarse runs of the messages model. The first two are the
model's counterexamples, and the other two are its traces with a review
fault put back. Besides these, coarse_getx_all_groups (a GETX to a line
with all 16 groups marked gets DATA_E with 63 acks) and
coarse_flush_all_groups (a flush of such a line waits for 64 INV_ACKs)
cover the ack count, which no model run reaches. The reference model
predicts every message, no protocol error may be logged, and the agent
model fails any coarse test that sees an UPG_ACK. All four passed with
seed 1.

coarse_inv_after_eject
   Agent 4 gets DATA_E for a GETX to a line in I and sends EJECT, and the
   agent model holds its WB_ACK back once the home has sent it. Agent 5
   sends GET_INSTR and gets DATA_S, and the entry is S with group 1. Agent
   9 then sends GETX, and INV must reach exactly agents 4 to 7. Agent 4
   takes it in EVICT_E and sends INV_ACK to agent 9, which must get DATA_E
   with 4 acks and complete while agent 4's EJECT is still open. The EJECT
   then ends with WB_ACK, the line is I in agent 4, and its next GETS is
   answered by agent 9. A second round takes agent 4's E copy from a GETS
   to a line in I.

coarse_upgrade_regained_group
   Agent 5 gets DATA_S for a GET_INSTR to a line in I, and the agent model
   holds its INV. Agent 4 sends GETX, agent 9 sends GETS 20 cycles later,
   and 20 cycles after that agent 5 sends UPGRADE while it still holds S.
   Once the UPGRADE is on REQ, agent 5's INV is released. Agent 4 must get
   DATA_E with 3 acks (INV to agents 5 to 7), agent 9 OWNER_DATA from agent
   4, and agent 4 must answer ACCEPTS, so groups 1 and 2 are marked. Agent
   5's UPGRADE must then get DATA_E with 7 acks and INV to exactly agents
   4, 6, 7 and 8 to 11, and agent 5 ends in E with the line's current data.
   A second round has agent 4 store first, so it answers PUTS with the
   dirty line and agent 5's DATA_E from memory must carry that store.
   Unlike coarse_upgrade_regrouped, which keeps the UPGRADE in the agent
   until the entry is S again, here the UPGRADE waits at the home behind
   the GETX and the GETS.

coarse_atomic_sharer
   An ATOMIC ADD +1 from an agent that holds S in a group with other
   sharers (agent 5 with agents 4 and 6, and four other layouts, one with
   a requester that holds nothing in a marked group). INV must reach every
   agent of every marked group, the requester included, with one INV_ACK
   each to the home. ATOMIC_RESULT returns the old value and the line ends
   I in every agent. The requester's next GETS then gets DATA_E with the
   new value from memory, and a former holder reads the new value through
   it.

coarse_gets_then_readers
   Agent 5 gets DATA_E for a GETS to a line in I, the entry is P(5), and
   agent 5 stores silently. Agent 9's GETS is forwarded to agent 5 and gets
   the stored value, and the entry is S with groups 1 and 2. A GETX from
   agent 12 gets DATA_E with 8 acks, and later readers of agent 5's group
   and of another group see agent 12's store. Rounds with a reader of the
   owner's own group, a GETS in I after the owner's EJECT and a reader from
   memory after a write-back follow, then 30 random operations per agent,
   80% of them on 64 shared lines. The data checker checks every load and
   fill, and the ownership checker every E or M copy.

The two tests below come from the way-partitioning model (findings 10 and
11 of the design document). They need the class way masks, which are not
in the RTL yet. Set S below is one directory-cache set, and lines L and
L + 2,048 have their directory blocks in the same set.

test_waypart_claim
   Class 2's mask holds way 7 alone, and classes 0 and 1 keep all 8 ways.
   From reset, eight class-0 GETS to lines of eight blocks of set S fill
   ways 0 to 7 in order, and the memory model holds every one of their
   directory-block reads. A class-2 GETS to a ninth block of S then parks
   for want of a victim. The memory model releases the eighth read alone
   (way 7), and from a few cycles before that read returns, three agents
   send class-0 GETS to new blocks of S back to back, so a new class-0 miss
   is always ready for D0 when way 7 frees. The first directory-block read
   of set S after way 7's fill must be the class-2 request's, and that
   request must complete within the completion bound while the other seven
   reads are still held. The memory model then releases the rest, and every
   request completes. A second round keeps all masks at reset, where the
   same race exists among all 8 ways, and releases one held read at a time.
   The parked class-2 GETS must then be served by the first way that frees.

test_waypart_mask_write
   Class 2's mask holds way 7 alone. Class-0 GETS fill ways 0 to 7 of set
   S, and the memory model releases way 6's read so that way 6 is a
   candidate again and holds the others. A class-2 GETS to a new block of S
   misses and finds way 7 pending, and an APB write sets class 2's mask to
   way 6 alone. Each round starts from reset and moves the write by one
   cycle against the request's REQ handshake, from 4 cycles before it to 8
   after, which puts the write before D0, across D0 to D3 and after the
   park. In every round the class-2 request's directory-block read must be
   issued while way 7's read is still held, and the request must complete
   within the completion bound. A request that parks under the old mask
   waits for way 7 alone, and way 7 is no longer in its class's mask.
