Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could show.
A second set of cases came from a later reading of the plan, a third (E)
from a review of the later work on per-channel decoding and on check bits in
covered state, a fourth (S) from a review of split mode, write-time
encoding and the TCM history codewords, and a fifth (V) from a review of
three-channel voting mode. Each fault below was fixed in the
plan, and the last column names the test or run that covers it. The faults
D1 and D2 were found in the design after it was built, and were fixed in the
specification and the RTL. The rules themselves are in the interface
specification.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A TCM single error reported with age 1 restores the data cycle, so the
       replay never reissues the read and takes the word requested in the
       discarded broadcast cycle instead.
     - Silent data corruption
     - TCM reports name the request cycle (age 2, C = 3).
     - ``test_tcm`` (single flip with another address requested in the
       broadcast cycle), TCM unit test
   * - R2
     - With the egress stalled and a beat per cycle from the core, the commit
       queue fills with uncommitted entries while ready stays high.
     - Lost transfer
     - Core-side ready from registered total occupancy. Each queue holds at
       least N + 1 entries plus the egress slack.
     - ``test_egress`` (stalled egress), commit unit test
   * - R3
     - A control-register write made in the broadcast cycle survives the
       rollback, because the invalidate-write counter only counts the earlier
       cycles.
     - Data corruption
     - Every unit ignores the channels' writes and handshakes in the broadcast
       cycle. At C = N the entry leaving the window is dropped.
     - Control-file unit test (write in the broadcast cycle for C = 1, 2, N)
   * - R4
     - A coprocessor response to a voided request is consumed before the
       response cut arrives, and the later cut forces the hub back beyond its
       restore.
     - Cascade to the safe state, or a duplicated response
     - The port answers every request cut, and the hub delivers nothing from
       that port until the answer arrives.
     - Link unit test (hub rollback with requests in flight), ``test_links``,
       link protocol model (``make model``)
   * - R5
     - A cut and the replayed request cross in one port cycle, and the port
       voids the new request.
     - Lost transfer, hang
     - Cuts are ordered against the stream they cut. The link protocol model
       covers the crossing.
     - Link unit test (replay right after the broadcast at every clock
       phase), link protocol model (``make model``)
   * - R6
     - With a full replay log, an entry is freed in the cycle that a rollback
       of N rewinds to it, and a new arrival overwrites it.
     - Silent corruption, duplicated response
     - The free is gated by the broadcast, and the monitor bits of discarded
       cycles are cleared.
     - ``test_replay`` (rollback of N with a full log, then a second error),
       replay unit test
   * - R7
     - Escalation during a write burst drops its remaining beats, so WLAST never
       comes. Read bursts cannot finish because the core stops taking data.
     - Hang
     - A begun burst is completed with all-zero strobes. Responses are accepted
       and discarded. The safe-state request follows egress idle or a timeout.
     - ``test_safe_state``, commit unit test
   * - R8
     - In the Small build a same-cycle compare of every group cannot close at
       400 MHz, and a register stage would push C past N.
     - Timing closure, needless escalation
     - The state group, from flops, is compared in the cycle it arrives. The
       other groups are registered once. C = 4 for every comparator report.
     - ``make synth`` (compare-to-coordinator path), ``test_rollback``
       (measured C per group)
   * - R9
     - A coprocessor rollback of two port cycles in the Small build voids a
       response consumed three core cycles before the cut arrives, giving C of
       5 to 6 against N = 4.
     - Missed target, safe state on a correctable error
     - The coprocessor's reach is stated, and the hub holds each response for
       a guard computed from the reach and the synchronizer latency.
     - Link unit test (coprocessor rollback at the full reach), ``test_links``,
       link protocol model (``make model``)
   * - R10
     - Control-register writes at a rate of one in four stall 14% of cycles
       with M = 2, N = 8.
     - Missed target
     - M is sized by the real control-register write rate. The test plan states
       the write mix before the throttle is measured.
     - ``test_throttle``
   * - R11
     - A state mismatch in cycle 0 names cycle -1, which has no snapshot. A
       mismatch in the first cycle after a restore is dropped as evidence from
       the discarded broadcast cycle.
     - Unknown restore data, needless escalation
     - A target before cycle 0 escalates. A state mismatch right after a restore
       names the cycle before the snapshot and is kept.
     - ``test_lockstep``, coordinator unit test
   * - R12
     - An upset in a retired register-file word is restored unchanged by every
       rollback, so the error repeats.
     - Safe state on a likely upset site
     - Not fixed in this release (correcting stored state belongs with ECC on
       the stored arrays). The specification lists it as a limitation.
     - ``test_lockstep`` (repeating fault escalates after exactly the retry
       limit)
   * - S1
     - A rollback between a TCM request and its data lets the replayed cycle
       take the result of the discarded broadcast cycle's request. The checker
       sees the same wrong word, so nothing mismatches.
     - Silent data corruption
     - The TCM checker keeps the words delivered in the last N cycles and
       presents the one of cycle k - C in cycle k + 1.
     - ``test_tcm`` (rollback between request and data), TCM unit test
   * - S2
     - A cut queued in-band behind the requests it voids waits for a busy
       coprocessor, so the link rollback exceeds 8 port cycles or deadlocks
       when the response path fills.
     - Hang, missed target
     - Cuts travel in a separate channel, with epochs on the stream entries.
     - Link unit test, link protocol model (``make model``)
   * - S3
     - In the Small build a persistent upset re-reports every five cycles,
       while the retry count clears after four error-free cycles, so the core
       loops forever. In either build the same happens when the replay waits
       for a coprocessor port that answers the hub's cut slowly.
     - Hang
     - A broadcast within N + 1 counted cycles of the previous one is a retry,
       and the count clears only after N + 1 counted cycles without a
       broadcast. A cycle in which a link awaits the answer to a hub cut is
       not counted.
     - Coordinator unit test and its proof (``make formal``),
       ``test_lockstep`` (Small build), ``test_retry`` (fast and slow answer,
       both builds)
   * - S4
     - A TCM correction entry whose read is never replayed stays live, and a
       later read of that address, after a write through the egress, returns
       the old corrected word.
     - Silent data corruption
     - Every entry expires N cycles after its rollback, read or not.
     - ``test_tcm`` (expiry), TCM unit test
   * - S5
     - A single upset in a beat held in the commit buffer or the replay log
       leaves with no report, since these buffers exist once.
     - Silent data corruption
     - Every field held in the commit queues, the burst lengths and the
       replay logs carries SECDED check bits, the (72,64) code on each data
       lane and one extended Hamming codeword over the other fields. A single
       upset is corrected where the entry is used. A double upset escalates
       with the held-data cause. An AW or AR that carries it is never
       presented, a W beat leaves with no strobes and with WLAST counted from
       its burst length, and each delivery of an R, B or interrupt entry
       reports. The shadow ring stays unprotected, which the specification
       lists as a limitation.
     - Commit unit test (``test_upset_single``, ``test_upset_double_address``,
       ``test_upset_double_w``, ``test_upset_burst_length``), replay unit test
       (``test_upset_correction``, ``test_upset_double``), ``test_held_data``
   * - S6
     - A W beat leaves the egress before its AW, the block then escalates and
       drops the uncommitted AW, and the fabric holds data with no address.
     - Data corruption or hang after reset
     - The first W beat of a burst is presented only after its AW. In the safe
       state an AW already presented is held until accepted and its burst
       completed.
     - ``test_safe_state``, commit unit test
   * - S7
     - An upset in a request, response or cut held by a coprocessor link, in
       an async FIFO or a replay log on either side, reaches the coprocessor
       or the primary with no report. A flipped sequence number, epoch or cut
       field voids or replays the wrong entries.
     - Silent data corruption, lost transfer
     - Every link entry carries SECDED check bits from its write to its use.
       The header, the payload and the cut each have their own code, and the
       replay log keeps the payload's check bits. A single upset is corrected
       where the entry is used. An uncorrectable entry escalates with cause 6
       (held data). The port never presents it, and the hub presents a bad
       response as the replay buffer does, ahead of the safe state.
     - Link unit test (single and double upsets in every field class of
       every store)
   * - E1
     - An R beat is decoded once and the one decoded value goes to both
       channels. An upset after that decoder, or a stuck correction term,
       reaches the primary and, two cycles later, the checker alike, so the
       comparator sees equal channels and writes built from the beat leave
       the egress. An uncorrectable entry is presented before the escalation,
       so a coprocessor request built from it can leave first.
     - Silent data corruption
     - Presented R, B, interrupt and coprocessor response entries cross the
       skew line as stored codewords, and each channel decodes its own copy.
       The primary's side keeps the valid low for an uncorrectable entry,
       which escalates with cause 6 and is never presented. The port side
       never presents an uncorrectable request payload, including an odd
       flip count that names no position.
     - ``test_presented`` (double flips never presented in both builds, flips
       after the primary's decoder and forced correction terms on either side
       give a comparator report and a re-delivery), ``test_held_data``,
       replay and link unit tests
   * - E2
     - A delayed-write entry for x5 has tag bit 3 flipped two cycles after
       its write. A read of x5 misses it and returns the file's older word,
       whose codeword is clean. The comparator's rollback restores the cycle
       of that read, the entry survives and retires into x13, and the retry
       limit escalates. A flipped sparse-buffer tag or ring valid bit does
       the same.
     - Needless escalation, wrong register retired
     - Every entry's valid bit and tag form a codeword that is decoded in
       every cycle. A single is corrected at once and reported with C = 2,
       retires use the corrected tag, and a double escalates with cause 7.
     - ``test_store`` (``test_single_upsets``: flipped tag and valid of a
       ring and a sparse-buffer entry in each channel, read in the next
       cycle; ``test_double_upsets``), register-file and control-register
       unit tests
   * - E3
     - Decoding the restored snapshot on the restore path leaves no margin
       at 2.5 ns, and a fallback read a cycle early waits on the coordinator
       and cannot serve the checker's target at C = 2.
     - Missed clock or restore target
     - The restore path stays raw. Each channel registers the snapshot's
       syndromes and, only when one is non-zero, re-strobes the corrected
       snapshot in the next cycle, with the primary stalled for that cycle
       and the checker's skew kept. A double escalates.
     - ``test_store`` (``test_restored_snapshot``: a single in each channel's
       restored snapshot at C = 2, 3, 4 and N, and a double), shadow,
       coordinator and TCM unit tests, ``make synth``
   * - E4
     - An upset in the stored entry or in the value being encoded, in the
       cycle between the write and the encoding, becomes a valid codeword,
       so no check ever sees it and the comparator's rollbacks repeat to the
       retry limit.
     - Needless escalation
     - Closed by construction: data, tag and valid are encoded in the cycle
       of the write and stored with their check bits at the same edge, so no
       entry is ever held without them. The registered write copies and their
       compare, first used as the fix, were removed because they kept the
       sparse buffer over its area target.
     - ``test_store`` (``test_write_compare``: a data flip in a ring entry and
       a sparse-buffer entry in the cycle after its write, read in that
       cycle, and a tag flip there, in each channel, each corrected with no
       escalation), register-file and control-register unit tests
   * - E5
     - A single found in a ring entry read in its retire cycle is repaired
       into the ring after the entry has left it, and a repair registered in
       the cycle before a broadcast is squashed by that broadcast. Either
       way the replay reads the bad word again.
     - Needless retry, or escalation on a single upset
     - A repair is never squashed by the rollback that its finding causes and
       lands by the end of that broadcast cycle. A repair aimed at an entry
       that retires follows it into the file word it retired into.
     - ``test_store`` (``test_races``: a ring entry read in its retire cycle
       and a file word read before another rollback's broadcast),
       register-file unit test (``ring_word_single``), the repair property
       of ``make formal``
   * - S1
     - One bit of the checker's restore path is stuck. Every restore loads
       the checker's state wrong, the state compare retargets past the
       window and the block escalates after every reset. A stuck checker flop
       escalates with cause 4 and a stuck syndrome bit with cause 7, and
       nothing tells the system controller that the fault is permanent.
     - Needless escalation after every reset
     - A restore check per channel compares the check bits of the state
       presented after each restore with those of the state the restore
       loaded, and reports naming the channel. Every escalation leaves a
       record (cause, signature, suspect channel, permanent mark) on outputs
       beside the safe-state request, in ``STATUS`` and in the log, and the
       specification gives the system controller's rule.
     - ``test_permanent`` (``test_stuck_restore_path``: a stuck bit in each
       channel's restore path; ``test_record_causes``: the record for causes
       1, 4, 6 and 7; ``test_stuck_words``: a reset into split mode with the
       other channel leading), ``test_regs`` (record registers and log),
       shadow, channel and coordinator unit tests
   * - S2
     - In split mode a tag flipped early in the first cycle after a broadcast
       is reported naming the discarded broadcast cycle and dropped, and the
       replayed read takes an older word with no comparator to catch it.
     - Silent data corruption in split mode
     - A tag or valid report whose named cycle is discarded names its own
       cycle (C = 1 in the primary, C = 3 in the checker) and is kept. It is
       dropped only when its channel was stalled in that cycle too.
     - ``test_store`` (``test_tag_after_broadcast``: a tag flip in the first
       cycle after a broadcast and after a re-strobe, in each channel, with
       one rollback and the model's egress, and ``test_tag_before_start``: a
       tag flip in the primary's cycle 0 and in the checker's first cycles
       after reset), coordinator unit tests
       (``store_tag_reports``, ``store_tag_after_restrobe``) and the report
       filter properties of ``make formal``
   * - S3
     - Check bit 2 of a register word sticks. Every read returns the right
       data, but each read check reports, the replays repeat and the retry
       limit escalates, which in split mode would fence a healthy channel.
     - Needless rollbacks and escalation
     - A single whose syndrome names a check bit is repaired or corrected and
       counted with no report and no re-strobe, in every covered structure,
       tag codewords and snapshots included, and in a live TCM read.
     - ``test_store`` (``test_check_bits``: a check-bit flip in each structure
       of each channel; ``test_stuck_check_bit``: 60 reads of a word with a
       stuck check bit; ``test_check_bit_after_read``), ``test_tcm``
       (``tcm_check_bit_flip``), register-file, control-register, shadow and
       TCM unit tests
   * - S4
     - When a stuck register bit and a comparator mismatch report in one
       cycle, keeping only the report that set C names no channel, and a
       transient TCM report in one broadcast of a stuck-word run makes the
       run look transient.
     - Needless escalation, or no suspect channel
     - Every kept report's signature is kept for each broadcast of a retry
       run, and one present in every broadcast and in the escalating cycle
       marks the escalation permanent. A covered-state word counts as
       repeated only after its repair was written, and a covered-state
       signature names the suspect before a comparator one.
     - ``test_permanent`` (``test_stuck_words``: a stuck register-file and
       control-file word in each channel, the checker's word reported by its
       read check and the comparator in one cycle; ``test_transient_tcm_in_run``;
       ``test_transient_run``: different transients not marked;
       ``test_stuck_state_bit``: channel unknown), coordinator unit tests
       (``permanent_runs``, ``escalation_records``)
   * - S5
     - A poison entry holds the double it was read with. One more upset makes
       three wrong bits, which decode as a single, poison falls and both
       channels take the same wrong word. A correction entry hit by one
       upset poisons a word that the TCM can still correct.
     - Silent data corruption, needless poison
     - The history and the entries hold the decoder's corrected codeword,
       never encoded again, with poison as three voted copies. A held word is
       decoded on the primary's presentation path, and the skew line carries
       the codeword so that the checker decodes its own copy. A held word
       that is uncorrectable with its poison voted low is delivered poisoned
       and escalates with cause 6.
     - ``test_tcm`` (``test_tcm_held_upsets``: one flip in a correction
       entry, a poison entry, a poison copy and a history word;
       ``test_tcm_history_double``; ``test_tcm_held_one_side``: a forced
       correction term on either side; ``test_tcm_skew_line``), TCM,
       skew-line and checker-presentation unit tests
   * - V1
     - The broadcast of cycle 100 with C = 4 fences the lead, and the mid
       channel leads from cycle 102. A link report in cycle 101 names the
       lead's cycle 95, so the broadcast of cycle 102 has C = 7. With its new
       skew of 0 the former mid channel restores its own cycle 95, the start
       of the lead's cycle 94, repeats a cycle and sends its requests into
       the commit buffer twice. A mid channel that moves to skew 2, the
       delayed-write invalidation, the invalidate-write count and the drop
       at the full window go wrong in the same way.
     - Wrong restore of one channel, duplicated requests, retries to
       escalation
     - The roles unit keeps each channel's skew for the last N + 4 cycles.
       Every restore, invalidation, count and drop of a channel for a target
       T of the lead uses the channel's own cycle T + s(T), so its distance
       is C - s(T). A comparator state report names a cycle before the fence
       only through its retarget, which gives C = C' + 5 after a check fence
       and C' + 6 after a lead fence, where C' is the distance of the fence's
       broadcast and the lead void acts as a re-strobe. In
       the Large build that is within N only after a lead fence with C' = 2,
       from a lead double found by a read check. The fence of cycle 100 then
       has the target 98, cycle 101 is the lead void, and the state report
       of 104 names 97, so C = 8. After a check fence C' is at least 4 (the
       check channel's read report or the comparator), so the report of
       k + 3 gives C = 9, and a smaller C' comes only from a report aged from
       a broadcast in k - C' - 1, which the retarget then names. Such a
       report escalates by distance, as the interface specification
       requires under Coordinator.
     - ``test_voting_faults`` (``test_fence_lead_then_old_target``: a lead fence
       with C = 2 followed by a link report and by a state report of k + 4,
       each naming a cycle before the fence, restores the model's state in
       every running channel with no escalation;
       ``test_fence_check_then_old_target``: a check fence followed by a
       link report in k + 1 that names k - 5, C = 7, does the same, and a
       state report of k + 3 escalates by distance), coordinator unit test
       (``fence_then_old_state_report``)
   * - V2
     - A bit of the skew line's first stage (a commit-buffer ready) sticks
       at 1. The mid and check channels both see it and agree, so the lead
       is odd at every replay, the retry limit fences the healthy lead, and
       the two channels left still read through the stuck stage and
       escalate. A stuck bit in the second stage, in a comparator delay stage
       or in a role select in front of the compare trees does the same to
       the check channel or the lead.
     - Healthy channel fenced and the wrong channel recorded, then
       escalation
     - In voting mode every delay stage outside one channel, and every role
       select in front of the compare trees, carries even parity over its
       fields that no channel decodes. A parity error is a report that names
       no channel, a comparator report in the same report cycle names none
       either, and a parity candidate blocks the degradation.
     - ``test_voting_faults`` (``test_stuck_shared_stage``: a bit held stuck at
       each parity check point ends with no channel fenced and an escalation
       whose record names no channel; ``test_shared_stage_flip``: a single
       flip at each check point rolls back once with the C of its check
       point)
   * - V3
     - The broadcast of cycle k fences the lead, whose snapshot decode in k
       found a single. The re-strobe rule and the fence rule each stall the
       check channel once more, so it replays the first cycle in k + 5 while
       the new lead replays it in k + 2.
     - Skew of 3 after the degradation, then mismatches and escalation
     - A re-strobe of a channel fenced in the same cycle is void, with no
       strobe and no stall anywhere, and the fence rule alone sets the
       others' stalls.
     - ``test_voting_faults`` (``test_fence_lead_with_restrobe``: a single in the
       lead's restored snapshot in the broadcast that fences it ends with
       the model's egress and no escalation)
   * - V4
     - The degrading broadcast is the retry above the limit. A TCM single
       within N cycles of its restore is another retry above the limit for
       the two channels left, and the run's stored signatures belong to the
       fenced channel.
     - Needless escalation
     - The fence clears the retry count and the run's candidates, and the
       next broadcast starts a new run.
     - ``test_voting_faults`` (``test_tcm_after_degradation``: a TCM single in the
       first N cycles after a degradation rolls back once with no
       escalation)
   * - D1
     - Large build, lockstep. A comparator rollback of C = 4 in cycle k
       restores the primary, and its core loads the restore with one bit
       wrong. The restore check reports in k + 2 and broadcasts C = 7 in
       k + 3. The comparator's state report of k + 3 on the wrong state is
       retargeted to the cycle before the snapshot, k - 5, which that
       broadcast does not discard, so C = 9 escalates. In voting mode the
       same case escalates instead of fencing the channel.
     - Needless escalation
     - A retargeted state report is dropped once a later restore has gone
       back to the snapshot's cycle, because that restore replaced the
       state.
     - ``test_restore_load`` (a bad load of either channel with either
       lead), ``test_voting_restore`` (every role and lead, with and
       without degradation), ``test_voting_faults``
       (``test_stuck_restore_after_comparator``), coordinator unit test
       (``restore_check_drops_state_report``)
   * - D2
     - Two synchronizers sample ``i_rst_n``, one for the units and a longer
       one for the coordinator and the port gates. A release near an edge
       can be taken by their first stages at different edges, so cycle 0
       begins while the commit queues' readies are still in reset (an
       access in cycle 0 is refused) or one edge late.
     - Lost access in cycle 0
     - One synchronizer decides the release. The late reset is a register
       behind the synchronized reset, and asserts with it.
     - ``test_reset`` (``test_release_one_edge_late``: the units'
       synchronizer takes the release one edge late)
