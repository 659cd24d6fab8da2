Test plan
=========

The top-level testbench drives both channels of ``pml_top_large`` and
``pml_top_small`` with a deterministic pseudo-core, surrounds the block with
SoC agents, and checks every port against a transaction-level reference model
written from the interface specification. Faults are stimulus only: a flipped
state-list bit, a flipped output bit, a wrong restore, a value that is wrong on
every replay, or a flipped TCM bit. The block must undo each of them, and both
channels must end with exactly the registers and state of a fault-free run.

Testbench
---------

Channel model
~~~~~~~~~~~~~

Each channel is driven by the same pseudo-core, seeded identically, so the
checker is the primary's program fed two cycles later. The core keeps nothing
outside its state list. Its register file and control registers are the
block's, read through the read ports. In every cycle it presents its state
list and read addresses first, waits for the combinational read data, and then
computes its writes, requests and readies from its state, its read data and
what the block presents. It loads ``o_X_restore_state`` in a restore cycle and
holds everything in a stall cycle.

The state list holds a program counter, LFSRs for the choice of operation and
for data, the pending AW, W and AR requests, counters of outstanding beats and
responses, accumulators of the R, B, TCM and interrupt data it consumed, and a
trace of operation results that fills the rest of ``STATE_W``. Its operations
are register writes on every write port (including two writes to one register
in one cycle and rewrites within the window), control-register bursts, AXI4
stores and loads with bursts of one to four beats, TCM reads, fences that wait
for every response and write the accumulators to a register, and idle cycles.
The content of each request depends only on the program's progress, never on
when a ready came, so a rollback and its replay give the same values as a run
without faults. After its program the core drains its traffic and reads back
all 32 registers and 64 control registers through the read ports.

.. list-table:: Fault stimulus
   :header-rows: 1

   * - Fault
     - How it is applied
   * - State-list upset
     - One bit of one channel's state list flips and stays flipped, as a flop
       upset does, until the core overwrites it or a restore replaces it.
   * - Output upset
     - One bit of one output group is wrong for one cycle. The core keeps the
       right value. A payload bit whose valid is low is replaced by the valid
       itself, so the comparator always sees the flip.
   * - Restore mismatch
     - One channel loads its restore, or its re-strobe, with one bit flipped.
   * - Persistent fault
     - One channel computes a wrong value at one program point, on the first
       pass and on every replay, as a stuck bit in the core would make it.
   * - Stored-state upset
     - One or two bits flip in a flop of one channel's covered state (a
       snapshot slice, a delayed-write or sparse-buffer entry with its tag
       and valid, or a register-file or control-file word), in data or check
       bits. The
       test deposits the flip from outside right after a clock edge, so it is
       present for the whole cycle, and tells the reference model where it
       lies.
   * - TCM upset
     - One or two codeword bits flip on the next TCM read.
   * - Write-monitor upset
     - One bit of the primary's sparse-buffer write monitor (``u_csr.monitor_r``)
       is set for a cycle that accepted no write. The model counts it as a
       write of that cycle, for the throttle and for the writes that a
       rollback drops.

Reference model
~~~~~~~~~~~~~~~

The reference model follows both channels cycle by cycle. It keeps its own copy
of every covered register and its history, its own comparator (pairing the
primary's cycle t with the checker's cycle t + 2 and applying the group rules)
and its own coordinator (report ages, discarded cycles, the restore rule for a
state mismatch right after a restore, retries and escalation). The boundary
part of the model, described under boundary tests, covers the egress, the
replay logs and the TCM.

.. list-table:: Checks made in every cycle
   :header-rows: 1

   * - Check
     - Expected value
   * - Broadcast
     - ``o_pri_rollback_valid`` and the distance exactly when the model's
       coordinator decided a rollback in the previous cycle.
   * - Restore
     - ``o_pri_restore_state`` equal to ``i_pri_state`` of cycle k - C, the
       checker's own state of k - C + 2 with distance C - 2, and each
       channel presenting that state in k + 1.
   * - Re-strobe
     - After a restore from an upset snapshot, the restore strobe again in
       k + 1 with the corrected snapshot, and each channel presenting it in
       k + 2.
   * - Stalls
     - ``o_pri_stall`` low except in a re-strobe cycle, ``o_chk_stall`` high
       only in cycles 0 and 1, in k + 1 and k + 2 after each broadcast and in
       k + 3 after a primary re-strobe, both high from the cycle after an
       escalation.
   * - Read data
     - Every register and control-register read equal to the model's value at
       the start of the cycle, in both channels. Once stored bits have been
       flipped in a channel, the expected value is the raw stored word.
   * - Throttle
     - ``o_pri_csr_wr_ready`` low exactly when M writes were accepted in the
       N - 1 cycles before. Writes discarded by a rollback no longer count.
   * - Skew
     - Every input of the checker equal to the primary's of two cycles earlier.
   * - Safe state
     - ``o_safe_state_req`` low until an escalation, high within
       ``SAFE_TIMEOUT`` cycles of it, and held.

After a rollback of C, the model's copy of every covered register is its value
C cycles earlier, and the read checks then hold that invariant against the
block.

The model also keeps each channel's stored covered state as the block holds it:
the delayed-write entries by write cycle and port, the sparse-buffer entries,
the file words and the flipped snapshot slices. For every entry and word it
keeps the raw bits and the bits that its check bits encode, so it knows what a
read returns and what each decoder finds. An entry's check bits are those of
its write, so an entry is checked from the cycle after its write. From the
flips that a test deposits the model predicts the read, tag and restore checks
with their report cycles and ages, the repairs, the re-strobes, the
escalations with cause 7 and the cycles that ``COUNT[9]`` and ``COUNT[10]``
count. A single in a check bit is repaired or corrected and counted with no
report and no re-strobe. A tag report whose named cycle is discarded names the
next cycle, and is dropped only when that cycle is discarded too. A write of
cycle s is taken to retire at the end of cycle s + N. The model follows the
scrubbers only once a test names the next word and the cycle of an interval
write (``scrub_start``), and then decodes each scrub read in the next cycle.
The specification leaves open whether the first read after the interval leaves
0 comes that many cycles after the write or one cycle later, so a scrub double
may escalate in either of two cycles. Elsewhere the scrub tests check the
scrubber's outcome instead. Set ``store_strict`` on the model to
compare its stored state with its covered registers in every read of a run
without flips. For each rollback the model counts the registers that are read back
before they are written again, and the tests print the count.

At the end of each program the model runs a golden copy of the channel: the
same pseudo-core against an ideal block with no faults, no throttle and no
waits, fed with the R beats, B responses and interrupts that the SoC side
actually sent and with the TCM words decoded by the testbench's own (72,64)
decoder. Its AW, W and AR requests must equal the egress traffic in order, and
its final state list, registers and control registers must equal what both
channels read back.

Running the tests
-----------------

``make test`` runs every top-level test module on both builds, each test on a
fixed seed, from a random initial state, with assertions on. Each test prints
its progress and stops with a failure when it exceeds its cycle budget. A test
listed in the known-issues list still runs and is reported as known.

The throttle measurement plays the control-register write mix twenty times
faster than stated, so that a run of 4,000 cycles sees enough bursts. Bursts
are then still hundreds of cycles apart, so each burst costs the same wait as at
the stated rate and the throttle grows in proportion to the write rate. The
pseudo-core draws the mix per operation, not per cycle, so the test scales the
measured throttle by the ratio of the mix's write rate to the write rate that
the run achieved. Bursts that overlap at the faster rate only add waits, so the
scaled figure is an upper bound of the figure at the mix. Set ``PML_LONG=1`` to
play the mix as stated for 200,000 cycles instead.

Control-register write mix
--------------------------

The mix is that of the flight software of a satellite on-board computer running
a partitioned real-time operating system at 400 MHz, taken at a busy peak. It
was fixed before the throttle was first measured and is not changed to suit the
result.

.. list-table::
   :header-rows: 1
   :widths: 18 10 12 12 48

   * - Event
     - Writes back to back
     - Events per second
     - Events per core cycle
     - Basis
   * - Trap entry
     - 4
     - 60,000
     - 1.5e-4
     - Exception PC, cause, trap value and status are written on every
       interrupt and system call. A 1 kHz scheduler tick, MIL-STD-1553, CAN
       and SpaceWire message interrupts, UARTs, timers and DMA completions
       give up to about 50,000 interrupts a second on a busy bus schedule,
       and system calls add the rest.
   * - Trap return
     - 2
     - 60,000
     - 1.5e-4
     - Status and exception PC are restored on return, as handlers that
       allow nesting do.
   * - Context switch
     - 12
     - 2,000
     - 5e-6
     - Status, exception PC, scratch, address-space identifier and eight
       memory-protection entries, reprogrammed at every partition switch. The
       tick and event-driven switches give about 2,000 a second.
   * - Configuration
     - 1
     - 4,000
     - 1e-5
     - Timer compare at every tick and interrupt-enable changes.
   * - Floating-point control
     - 1
     - 20,000
     - 5e-5
     - Rounding-mode changes in numeric code such as attitude determination.

On average this is 1.02 control-register writes per thousand core cycles.
Only bursts longer than M within N - 1 cycles can wait on the throttle. The
rest of the program is register operations, loads, stores, TCM reads and idle
cycles.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 16 26 58

   * - Module
     - Test
     - What passes
   * - ``test_rollback``
     - ``test_flips_under_traffic``
     - Two state-list flips and one flip in each output group, in each
       channel, at random cycles under random traffic, SoC backpressure and
       interrupts: each gives exactly one broadcast in the cycle the
       specification gives, with C = 4, and both channels end equal to the
       golden run. The measured C per group is printed.
   * - ``test_rollback``
     - ``test_rollback_of_exactly_n``
     - Small: comparator rollbacks of C = N = 4. Both builds: a TCM single
       error (C = 3) whose restore is flipped in one bit is found by the
       restore check in k + 1 and reported in k + 2, naming the target
       k - 3. That is an escalation by distance from k + 3 in Small. In
       Large it is a rollback of C = 6 in k + 3 and nothing more. The
       checker runs in k + 3, so the state group also sees the bad restore
       there, but that rollback reloads the snapshot of k - 3 and the state
       report is dropped. Large: a restore flip of four bits that leaves
       the check bits unchanged passes the restore check, and the state
       group alone names the cycle before the snapshot, a rollback of
       exactly 8 = N in k + 4.
   * - ``test_rollback``
     - ``test_register_written_twice``
     - A register written twice within the window (in Large also by both
       write ports in one cycle) reads back its right value after rollbacks
       to before both writes, between them and after them, in both channels.
   * - ``test_lockstep``
     - ``test_second_error_during_replay``
     - A second error during a replay, from the same and from another group
       and channel, gives a second rollback and no corruption.
   * - ``test_lockstep``
     - ``test_two_reports_in_one_cycle``
     - Two output groups of one cycle, and an output group with the state
       group of the next cycle, give one broadcast.
   * - ``test_lockstep``
     - ``test_errors_after_reset``
     - A wrong state in cycle 0 of either channel escalates (target before
       cycle 0). Errors that name cycle 0 roll back to it.
   * - ``test_lockstep``
     - ``test_restored_state_mismatch``
     - A restore flipped in one bit, in either channel, after a comparator
       rollback (C = 4) is found by that channel's restore check in k + 1,
       reported in k + 2 and naming k - 4. C = 7 escalates from k + 3 in
       Small. In Large it is a rollback of C = 7 in k + 3. The checker runs
       there and the state group sees the bad restore, but the rollback
       reloads the snapshot of k - 4, so the state report is dropped and
       the run goes on with no escalation. A restore flipped in four bits
       that leave the check bits unchanged passes the restore check. The
       state group then names the cycle before the snapshot, k - 5, C = 9
       escalates, the block stalls from k + 4, and ``STATUS`` gives the
       distance cause.
   * - ``test_lockstep``
     - ``test_retry_limit``
     - A value that is wrong on every replay, in either channel, gives exactly
       ``RETRY_LIMIT`` + 1 rollbacks five cycles apart and then escalates, with
       ``STATUS`` giving the retry cause.
   * - ``test_lockstep``
     - ``test_retired_word_upset``
     - A register-file word flipped in the cycle a channel reads it gives one
       rollback (C = 2 for the primary, 4 for the checker) and no escalation,
       and with two flipped bits the block escalates with cause 7.
   * - ``test_lockstep``
     - ``test_checker_skew``
     - After each of a dozen rollbacks the checker is stalled in k + 1 and
       k + 2 only, and its state in k + 3 is the primary's of k + 1.
   * - ``test_restore_load``
     - ``test_primary_load_primary_leading``,
       ``test_checker_load_primary_leading``,
       ``test_checker_load_checker_leading``,
       ``test_primary_load_checker_leading``
     - One channel loads the restore of a comparator rollback (C = 4) with
       one bit flipped, in lockstep with the primary or the checker
       leading, under traffic, backpressure and interrupts. Each test takes
       one channel and one lead, and flips five bits spread from the bottom
       to the top of the state list, with the mismatch presented by either
       channel. In Large the restore check reports in k + 2 naming k - 4,
       and the rollback of C = 7 in k + 3 drops the state report of that
       cycle. No escalation follows, and the program runs to its end with
       the registers, the egress and the replay checked against the model
       and the golden run. In Small the restore check escalates by distance
       from k + 3, and the record names that channel's restore check and
       the channel as the suspect, on the outputs in every cycle and in
       ``STATUS``.
   * - ``test_restore_load``
     - ``test_lead_restrobe_load``
     - With each channel leading, a data single is placed in the lead's
       snapshot that a comparator rollback (C = 4) restores, so the lead
       re-strobes in k + 1, and the lead loads the re-strobe with one bit
       flipped, three times at bits spread over the state list. The
       restore check of the re-strobe reports in k + 3 naming k - 4. In
       Large the rollback of C = 8 in k + 4 drops the state report of that
       cycle, which names the re-strobe cycle, and the program runs to its
       end against the golden run. In Small C = 8 escalates from k + 4 with
       the lead's restore-check record.
   * - ``test_restore_load``
     - ``test_check_restrobe_load``
     - The same with the check channel's snapshot and re-strobe. The check
       channel is not stalled in k + 3, so its state report comes there,
       names the broadcast cycle k and is retargeted to k - 5 before the
       restore check's rollback is presented. C = 9 escalates from k + 4 in
       both builds, with the check channel's restore-check record.
   * - ``test_store``
     - ``test_single_upsets``
     - One flipped bit in a register-file word, a delayed-write entry, a
       control-file word and a sparse-buffer entry, each read in the cycle of
       the flip, and one flipped tag and valid bit in a delayed-write and a
       sparse-buffer entry, in each channel. Each gives one broadcast in the
       cycle the model predicts, C = 2 for the primary and 4 for the checker,
       the word read back after the repair is the original one, no retry and
       no escalation follow, ``COUNT[9]`` and ``COUNT[10]`` equal the model's
       counts, and both channels end equal to the golden run.
   * - ``test_store``
     - ``test_double_upsets``
     - Two flipped bits in each of the same structures escalate with cause 7
       in the cycle after the finding, and the log entry names the channel
       and the structure.
   * - ``test_store``
     - ``test_write_compare``
     - A data bit flipped in a delayed-write and a sparse-buffer entry in the
       cycle after its write, with a read of the entry in that cycle, and a
       tag bit flipped in such an entry, in each channel. Each gives one
       report with C = 2 (checker C = 4) and no retry or escalation, and the
       read word is repaired.
   * - ``test_store``
     - ``test_check_bits``
     - One check bit flipped in a delayed-write entry, a sparse-buffer entry,
       a register-file word and a control-file word, each read in that cycle,
       in the tag codeword of a delayed-write and a sparse-buffer entry, and
       in a snapshot slice that a rollback of C = 4 restores, in each
       channel. No broadcast, re-strobe or escalation follows, the stored
       codeword reads back corrected, and ``COUNT[9]`` or ``COUNT[10]`` steps
       as the model counts.
   * - ``test_store``
     - ``test_check_bit_after_read``
     - A check bit flipped in the cycle after a register-file word or a
       delayed-write entry was read is found by that read's check, repaired
       and counted with no rollback. The same flip in a control-file word
       after its read is left to a later read or the scrubber, because the
       control read port registers its whole codeword.
   * - ``test_store``
     - ``test_stuck_check_bit``
     - A check bit of register x6 is flipped again whenever the model has seen
       it repaired, while the program reads x6 on every port in 60 cycles in
       a row, in each channel. No rollback or escalation follows, and the
       single count grows with the reads as the model counts.
   * - ``test_store``
     - ``test_tag_after_broadcast``
     - A tag bit of a delayed-write entry flipped in the first cycle that a
       channel executes after a rollback of C = 4, and after one whose
       restored snapshot was upset (a re-strobe), gives exactly one further
       rollback, C = 1 for the primary and C = 3 for the checker, and both
       channels end equal to the golden run with the model's egress.
   * - ``test_store``
     - ``test_tag_before_start``
     - After a fresh reset each time, a tag bit of a cleared delayed-write
       entry is flipped in the primary in cycle 0 and in the checker in
       cycles 0, 1 and 2. The primary's flip gives one rollback with C = 1,
       the checker's flip in cycle 2 one with C = 3, and its flips in cycles 0
       and 1 none. No case escalates, ``COUNT[9]`` and ``COUNT[10]`` equal the
       model's counts, and both channels end equal to the golden run with the
       model's egress.
   * - ``test_store``
     - ``test_restored_snapshot``
     - A single in the snapshot that a rollback of C = 2, 3, 4 and N restores
       (C = 3 from a TCM single, C = N in Large from a TCM single and a
       restore flip that leaves the check bits unchanged, which the state
       group finds) gives a re-strobe in k + 1, and each channel presents
       the right state in k + 2. A double escalates in k + 1. The checker has
       no case at C = 2, where it restores its current state.
   * - ``test_store``
     - ``test_races``
     - A ring entry read in its retire cycle, a file word read in the cycle
       before another rollback's broadcast, two words with a single read in
       one cycle (two rollbacks) and a single read during a replay, all as
       the model predicts.
   * - ``test_store``
     - ``test_scrub``
     - Once the program has ended, a single in an unread word of each file is
       repaired by the scrubber with no broadcast and steps only its
       channel's single counter. A reset in the middle of a scrub repair
       leaves a clean run, and a double found by the scrubber escalates with
       cause 7.
   * - ``test_store``
     - ``test_error_free``
     - Without flips, no single is counted, no broadcast happens, neither
       channel stalls after cycle 1 and the throttle stays under 1%.
   * - ``test_retry``
     - ``test_retry_limit_slow_answer``
     - Every delivery of one coprocessor response, on the first pass and on
       each replay, is followed by a checker fault, so every replay waits for
       the cut answer before the fault comes back. With the port clock at
       10 MHz each wait lasts over a hundred cycles, and the block must still
       give exactly ``RETRY_LIMIT`` + 1 rollbacks and escalate with the retry
       cause at the next report.
   * - ``test_retry``
     - ``test_retry_limit_fast_answer``
     - The same with the port clock at 250 MHz, where the re-delivery also
       comes later than N + 1 cycles after the broadcast.
   * - ``test_retry``
     - ``test_retry_count_held_by_wait``
     - Two faulted deliveries and a clean third. ``STATUS`` read 19 cycles
       after the retry, while the link still waits, must show a retry count
       of 1, and read after the clean replay must show 0.
   * - ``test_reset``
     - ``test_reset_mid_traffic``
     - Core-domain resets during an egress write burst, two cycles into a
       replay, and right after a core-side AW handshake. From the first cycle
       after the first edge of reset until cycle 0, every valid and ready the
       block drives is low and every channel's stall is high, the third
       channel's included in the Large build. The run after the last
       reset ends equal to the golden run, so nothing from before a reset
       reached the egress or the core.
   * - ``test_reset``
     - ``test_access_in_first_cycle``
     - AW, W and AR handshakes, a register, control-register or TCM access,
       an interrupt arrival and an APB read of ``ID``, all in cycle 0, are
       taken in that cycle.
   * - ``test_reset``
     - ``test_release_one_edge_late``
     - A release of ``i_rst_n`` taken at its usual edge, then one that the
       units' reset synchronizer (``u_reset_sync``) takes one edge late,
       because its first stage is cleared right after the edge that took the
       release. In both, the lead's stall falls one edge after the units
       leave reset and not before, valids and readies stay low until then,
       an AW, a W beat and an AR presented in cycle 0 are taken in cycle 0,
       and the run ends equal to the golden run.
   * - ``test_throttle``
     - ``test_no_error_free_stalls``
     - Without faults and with the egress always ready, no stall, no
       rollback and no core-side AXI4 ready low in the whole run, and the
       throttle takes under 1% of cycles at the mix above. The figure is
       printed for each build.
   * - ``test_throttle``
     - ``test_csr_write_in_broadcast_cycle``
     - A control-register burst that is being written in a broadcast cycle is
       refused there and replayed, and the control registers end equal to the
       golden run.

The retry tests drive the coprocessor ports as the link tests do. The ports
do not show when the hub applies the answer to its cut, so the reference
model takes each wait to last from the cycle after the broadcast until the
cycle before the hub first offers a response or takes a request again on
every port. The fault of a replay is reported three cycles after the response
is delivered again, so in the Small build the next broadcast is a retry only
if the hub offers the response in the first cycle after it applies the
answer.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Cover point
     - Test
   * - Rollback from each comparator group, in each channel
     - ``test_flips_under_traffic``
   * - Rollback of C = 3 (TCM) and of C = N
     - ``test_rollback_of_exactly_n``
   * - Register written twice in the window, by two ports in one cycle
     - ``test_register_written_twice``
   * - Second error in a replay, same group and other group
     - ``test_second_error_during_replay``
   * - Two reports in one cycle
     - ``test_two_reports_in_one_cycle``
   * - Escalation by distance, by retry limit and by a target before cycle 0
     - ``test_restored_state_mismatch``, ``test_retry_limit``,
       ``test_errors_after_reset``
   * - Retry count reaching the limit
     - ``test_retry_limit``
   * - Bad restore found by the restore check, and by the state group when
       the check bits agree
     - ``test_restored_state_mismatch``
   * - Wrong restore load after a comparator rollback, rolled back with
       C = 7 in Large and escalated in Small
     - ``test_primary_load_primary_leading``,
       ``test_checker_load_primary_leading``,
       ``test_checker_load_checker_leading``,
       ``test_primary_load_checker_leading``
   * - Wrong re-strobe load after a comparator rollback, the lead's rolled
       back with C = 8 in Large and the check channel's escalated
     - ``test_lead_restrobe_load``, ``test_check_restrobe_load``
   * - Retry window held while a link awaits the answer to a hub cut, to the
       limit and past it, with a fast and a slow port clock
     - ``test_retry_limit_fast_answer``, ``test_retry_limit_slow_answer``,
       ``test_retry_count_held_by_wait``
   * - Last retry and cleared count for every placement of a link wait
       around the retry window
     - Coordinator unit test (``retry_window_edges``)
   * - Retry after a link wait longer than the retry window
     - ``test_retry_limit_slow_answer``
   * - ``STATUS`` read while a link awaits the answer after a retry
     - ``test_retry_count_held_by_wait``
   * - Comparator self-test flip walked past bit 0 of a group, with the two
       trees tested in random order
     - Lockstep unit test (``selftest_walk_order``)
   * - Control-register write refused by the throttle, and in a broadcast
       cycle
     - ``test_no_error_free_stalls``, ``test_csr_write_in_broadcast_cycle``
   * - Reset with an open egress burst, in a replay, with uncommitted writes
     - ``test_reset_mid_traffic``
   * - Access on each port in cycle 0
     - ``test_access_in_first_cycle``
   * - Release taken one edge late by the units' synchronizer
     - ``test_release_one_edge_late``
   * - Retired-word upset corrected, and escalated with cause 7 when double
     - ``test_retired_word_upset``
   * - Single upset corrected in every covered structure of each channel
     - ``test_single_upsets``
   * - Double upset escalated with cause 7 in every covered structure of each
       channel
     - ``test_double_upsets``
   * - Flip in an entry read in the cycle after its write, in each channel
     - ``test_write_compare``
   * - Check-bit single in every covered structure of each channel, no
       rollback
     - ``test_check_bits``
   * - Check bit stuck in a register-file word read many times
     - ``test_stuck_check_bit``
   * - Tag single after a broadcast and after a re-strobe, in each channel
     - ``test_tag_after_broadcast``
   * - Tag single before the checker starts and in the primary's cycle 0
     - ``test_tag_before_start``
   * - Single restored snapshot at C = 2, 3, 4 and N, re-strobed
     - ``test_restored_snapshot``
   * - Two singles read in one cycle, two rollbacks
     - ``test_races``
   * - Scrub repair of an unread word, scrubbed double, reset in a repair
     - ``test_scrub``
   * - Error-free run with no covered-state finding and no stall
     - ``test_error_free``

A rollback of C = 2, with the checker's distance of 0, follows every primary
covered-state report, so the tests of ``test_store`` reach it. A rollback of
C = 1 comes from the coprocessor links and from a primary tag report in the
first cycle after a broadcast or a re-strobe, which ``test_tag_after_broadcast``
reaches, or in cycle 0, which ``test_tag_before_start`` reaches.

Modes
-----

The testbench presents the mode inputs ``i_mode_run`` and ``i_mode_lead``
through every core reset and takes the roles from them, lockstep of the
primary and the checker unless a test asks for another mode, so every other
test runs in that mode unchanged. A test changes the mode with
``env.reset(mode=...)``, where the mode is a running set with its lead (the
names ``lockstep``, ``primary``, ``checker``, ``third`` and ``voting`` cover
the common ones), or with ``env.reset(raw=(run, lead))``, which presents the
two values as they are and expects the mode that the sampling rules give. In
the Large build there is a channel model on the third channel's ports too,
the same pseudo-core seeded identically.
The idle bench of ``test_sweep_idle`` and the scripted bench of the boundary
and register tests tie both inputs to zero, which selects the default mode,
and hold the third channel's inputs constant.

The channel model of the lead takes the primary's role everywhere: it is fed
directly with no skew, the reference model checks it with every rule of the
primary, the boundary model samples its ports, and the covered-state deposits
go into its own ``pml_chan``. The check channel takes the checker's role with
skew 2, and in voting mode the mid channel is checked against the lead's
presentations of one cycle earlier. Every channel that does not run is
fenced. In every cycle the testbench drives each input port of a fenced
channel with random values (writes, reads, state list, AXI4 requests and
readies, TCM request, interrupt acknowledge and coprocessor traffic), and
from cycle 0 on it checks that the fenced channel's stall is high and that
every other output of that channel is zero. In the Large build this includes
the third channel in lockstep. Failures name the channel's own ports.
``STATUS`` [22:11] must give the running, lead, mid, check and fenced
channels of the mode in every read.

Split mode
~~~~~~~~~~

In split mode no channel takes the check role, so the model runs no
comparator and expects no stall of a second channel.

The stress bench runs in split mode with only the faults that the lead's own
checks can find: TCM flips, coprocessor rollbacks, held-data and link
entries, and covered-state singles of the lead. A flip of the lead's state or
outputs is not injected, because no comparator would find it.

.. list-table:: Split-mode tests (``test_split``)
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test_split_traffic``
     - In each split mode, traffic with interrupts and backpressure to the
       end of the program against the golden run, a TCM single and a TCM
       double error each rolled back as in lockstep, ``STATUS`` [22:11], and
       ``COUNT[0]``, ``COUNT[1]`` and ``COUNT[7]`` at zero with the self-tests
       running every 5 cycles.
   * - ``test_split_covered_state``
     - In each split mode, singles in a lead register-file word, a sparse
       buffer entry and a ring tag, each rolled back with C = 2, then a double
       in a ring entry escalated with cause 7 and named in the log by the
       channel that leads.
   * - ``test_split_targets``
     - With the checker leading: egress W beats with exactly N cycles added
       and no core-side ready low, no broadcast and no stall of the lead
       without errors, the throttle under 1% at the control-register write
       mix (measured as in lockstep), and the broadcast of a TCM report in
       the cycle after the report.
   * - ``test_split_stress_primary``, ``test_split_stress_checker``
     - 1,200 cycles of random stress in each split mode, with core resets,
       port resets, counter and ``STATUS`` reads.
   * - ``test_split_mode_change``
     - A core reset in mid-traffic from lockstep into split mode with the
       checker leading, a control-register write in cycle 0 after it, and the
       mode inputs changed in running cycles with no effect on ``STATUS`` or
       on the checks.
   * - ``test_split_scrub_progress``
     - ``SCRUB_PROGRESS`` with a lead other than the primary: split mode and
       lockstep with the checker leading and, in the Large build, split mode
       with the third channel leading and voting mode with the checker and
       with the third channel leading. In each mode the sweeps and next word
       must be 0 after reset and one word on after the scrub read of cycle
       255. At an interval of 1, every read must be one word further for each
       cycle after the write's own, with the same read latency throughout (0
       or 1 cycle, because the specification gives none). The walker held by
       an interval of 0 must stay, over more than an interval of 256, at the
       count that the scrub rule gives for the cycles of the two writes,
       which is past two sweeps.

The cross-domain bound with the checker leading is measured by
``test_link_hub_phases_checker_250`` and
``test_link_crossing_phases_checker_250``, which are described in the
coprocessor link tests, section "Clock phases and port frequencies". They run
the lockstep phase sweeps at 250 MHz with a ring tag flip of the lead in place
of the state-list flip.

Cover points
^^^^^^^^^^^^

.. list-table:: Split-mode cover points
   :header-rows: 1
   :widths: 60 40

   * - Cover point
     - Test
   * - Split mode, each lead: traffic to the end of the program against the
       golden run
     - ``test_split_traffic``
   * - Split mode, each lead: TCM single and double errors rolled back
     - ``test_split_traffic``
   * - Split mode, each lead: covered-state singles rolled back and doubles
       escalated
     - ``test_split_covered_state``
   * - Checker leading: write beats with exactly N added and no error-free
       stall
     - ``test_split_targets``
   * - Checker leading: throttle under 1% and restore in the cycle after the
       report
     - ``test_split_targets``
   * - Split mode, random stress run with each lead
     - ``test_split_stress_primary``, ``test_split_stress_checker``
   * - Mode changed by a core reset in mid-traffic, inputs outside reset
       ignored
     - ``test_split_mode_change``
   * - SCRUB_PROGRESS gives the lead's scrubber with the checker leading in
       split mode
     - ``test_split_scrub_progress``
   * - SCRUB_PROGRESS gives the lead's scrubber in voting mode with the
       checker or the third channel leading
     - ``test_split_scrub_progress``

Voting mode
~~~~~~~~~~~

In voting mode the reference model keys every channel by its physical name
and keeps, for each cycle, the roles and skews that the mode and any fence
give. From them it predicts every stall by the one stall rule, every
channel's own distance C - s(T) for a broadcast with target T, the restore
state and the invalidations of each channel in its own cycles, and the
channel at each operand of the compare point. It runs the three compare trees
on the channels' own outputs, works out the odd channel of each report cycle
and counts a group in which one pair differs alone as a latent fault. With
the self-tests running it also accepts an odd channel of none, because a
report in the cycle of a comparator self-test names no channel and the
self-test phase is not visible at the ports. Covered-state reports are aged by
the reporting channel's skew. Delay-stage parity errors are stimulus that the
test describes to the model (the check point, the cycle in which the stage
holds the error and, for an operand, the groups), together with the
presentations or operands that the flipped bit changes. The model reports a
skew-line tap only in a cycle in which the channel at the tap takes its
presentations (voting mode, running and not stalled), and an operand only in
a cycle in which it takes part in a compare of the group. The pairs whose
cycles were worked before an escalation are still compared in the first
cycle of the safe state, and their comparator and parity reports are
counted. Every comparator report counts in ``COUNT[16]`` to ``COUNT[18]`` by
its odd channel, also one that the coordinator drops.

The coordinator of the model defers a retry-limit or stored-state escalation
to a broadcast while degradation is enabled, decides the verdict in the
broadcast cycle from the run's candidates or the channel of the doubles, and
then either fences the channel from the next cycle, with its record on
``o_degrade_channel``, ``o_degrade_cause`` and ``o_degrade_signature``, in
``DEGRADATION`` and in ``STATUS``, or escalates a cycle later with the record
of the report cycle. A comparator state report on the state that a restore
of C' loaded in cycle x is dropped when a later restore up to the report
cycle (a broadcast, a lead re-strobe or the lead void, each with its own C)
has gone back to cycle x - C' or earlier. Otherwise it names x - C' - 1 and
escalates when that cycle is itself a restore cycle. While degradation is enabled, a kept restore-check
report of exactly one channel in a report cycle is taken as a double in that
channel's state, with the restore check's signature, so a stuck restore path
degrades with cause 7. Reports of two or more channels' restore checks in one
cycle stay ordinary reports. In the degrading broadcast cycle a double of the
channel that the verdict fences is dropped with the fence, and a double of
any other channel escalates at once. Outside that cycle, a double whose named
cycle an earlier broadcast has discarded is not deferred and escalates at
once with its own record, as in lockstep. The named cycle of a tag double
moves to the channel's own cycle as that of a tag single does, and a double
in a restored snapshot is discarded only by a broadcast in the cycle after
the restore. The environment takes the roles left by the fence from
the model in the cycle after the degrading broadcast, so the fenced channel
is driven at random and checked from then on (its read data excepted), and
the boundary model samples the new lead.

The timing rules of the model are checked without a simulator by
``pytest dv/tests/model``: the roles and sampling tables, the rollback, fence
and stall tables of the specification, the example of a report older than a
lead fence, the odd-channel table and the verdict, and runs of the model
against an ideal block that follows its predictions, with an upset in each
role and a stuck output in each role ending in the expected degradation.

The tests are in four modules, each a job of its own that took 35 s to
113 s in the last runs, two jobs at a time on a shared machine:
``test_voting`` (traffic, upsets, modes and stress),
``test_voting_faults`` (degradation and the design review cases),
``test_voting_restore`` (a restore loaded wrong after a comparator
rollback) and ``test_voting_targets``. The other three import their helpers
from ``test_voting``.

.. list-table:: Voting-mode tests (Large build)
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test_voting_traffic``
     - Traffic with interrupts, backpressure and self-tests every 5 cycles
       with each lead, one lead state flip rolled back, the end of the
       program against the golden run, ``COUNT[7]`` at zero and
       ``COUNT[13]`` to ``COUNT[18]`` against the model.
   * - ``test_single_upsets``
     - With each lead, a state flip, an output flip and a register-file word
       single in the lead, the mid and the check channel, each rolled back
       once (C = 4, and C = 2 + s for the word) with the odd channel in the
       log entry.
   * - ``test_odd_channel_signature``
     - With each lead, a state bit and a core output of the lead, the mid
       and the check channel made wrong at every arrival at one program
       point. The first broadcast falls in the cycle that the comparator
       timing gives, with C = 4, and its log entry names the odd channel.
       The retry run ends in a degradation whose signature on
       ``o_degrade_signature``, in ``DEGRADATION`` and in ``LOG_DATA3`` has
       the comparator in [23:21], the odd channel in [9:8] and the upset's
       group in [7:0]. With degradation disabled, each channel in each role
       once (the kinds taken in turn) escalates with cause 2, marked
       permanent, with the same signature, the odd channel as the suspect
       and the escalation's log entry naming it.
   * - ``test_three_differ``
     - The state of one lead cycle flipped in all three channels: one
       rollback that names no channel.
   * - ``test_permanent_faults_degrade``
     - A stuck core output, a stuck register-file word and a stuck restore
       data bit in the lead, the mid and the check channel, each ending in a
       degradation that fences that channel (cause 2 for the output and the
       word, cause 7 for the restore path), with the record in the
       registers and the fence's log entry, and traffic to the end of the
       program. The restore path is first reached by rollbacks of C = 3
       from a single that the mid channel reads, so the restore check's
       rollback has C = 6. After each check-channel case a stuck output in
       the new lead escalates with a permanent retry-limit record.
   * - ``test_stuck_restore_after_comparator``
     - A restore data bit held by a simulator force in the lead, the mid and
       the check channel, first reached by a comparator rollback (C = 4) in
       cycle k from a state flip of another role. The block must broadcast
       (k, 4) and (k + 3, 7). The restore check's report of k + 2 counts as a
       double of the channel and is deferred into the broadcast of k + 3,
       which drops the comparator's report on the wrongly restored state.
       The channel is fenced from k + 4 with cause 7 and the restore check's
       signature, the record is checked in the registers and in the fence's
       log entry, and traffic goes on to the end of the program. The
       coverage run skips this test, because Verilator does not apply a
       force from the testbench.
   * - ``test_double_degrades``
     - A double in a register-file word of each role, read once, fenced with
       cause 7.
   * - ``test_double_read_twice_degrades``
     - A double in register-file word x6 of each role, deposited once the
       scripted program reads x6 in every operation, so that it is found
       again in the degrading broadcast cycle, fenced with cause 7 and no
       escalation.
   * - ``test_double_in_discarded_cycle``
     - In each role, a single in register-file word x6, which the scripted
       program reads in every operation, and a second single in the same
       word at the start of the first one's broadcast cycle, ahead of its
       repair. The read of that cycle finds a double whose named cycle the
       broadcast discards, so it is not a kept report. It escalates in its
       report cycle with cause 7 and the double's own record (the
       covered-state signature of x6 and the channel as the suspect), with
       no deferral and no channel fenced. The record is checked on the
       outputs, in ``STATUS``, ``ESCALATION_SIGNATURE`` and the
       escalation's log entry.
   * - ``test_degradation_in_flight``
     - A degradation of the mid channel with W beats held back on the
       egress, replay deliveries pending, a TCM correction entry live and
       coprocessor traffic on both ports. The program reads the TCM at the
       point after the stuck output, and the read of the replay after the
       run's second broadcast takes a single, so that its correction entry
       serves the requests of the fence's first cycle.
   * - ``test_degradation_disabled``
     - ``CONTROL`` [4] cleared: a stuck output escalates with cause 2 and no
       channel is fenced.
   * - ``test_reset_in_degradation``
     - A core reset in the cycle of the degrading broadcast, accesses from
       the first cycle out of reset, voting mode again with ``DEGRADATION``
       at zero.
   * - ``test_every_mode``
     - Every running set and lead of the Large build through reset (lockstep
       of the checker and the third channel and split mode of the third
       included), with traffic, one rollback where a comparator runs, and
       the fenced channels driven at random. Each mode, the first included,
       is entered by a core reset, and its ``STATUS`` roles are checked
       against the mode as well as against the model.
   * - ``test_mode_inputs``
     - Both builds: raw mode inputs sampled by the rules (a missing channel
       dropped, the default for an empty set or a lead outside it), and the
       inputs changed in running cycles with no effect.
   * - ``test_fenced_at_random``
     - A check-channel degradation with the fenced channel driven at random
       to the end of the program.
   * - ``test_fence_lead_then_old_target``
     - Design review V1, lead fence. A double in x6 of the lead, found by its
       read check, fences it in the broadcast of cycle k with C = 2. In the
       first case one coprocessor response is delivered to the lead in cycle
       k - 5 and voided by the coprocessor's own rollback at the full reach,
       so that the hub reports in the lead void k + 1 and the broadcast of
       k + 2 has C = 7. The cycle of the hub's report depends on the phase of
       the port clock, so this case is tried up to eight times, each after a
       core reset and one cycle later, and only an attempt that gives exactly
       these broadcasts counts for its cover point. In the second case, after
       a core reset, the check channel's state is flipped in its first
       replayed cycle k + 4, and the state report of k + 4 names k - 3
       (C = 8). In both cases every running channel must roll back by the
       model's own distance C - s(k - C) to its own cycle T + s(T), with no
       escalation, and the program must end equal to the golden run.
   * - ``test_fence_check_then_old_target``
     - Design review V1, check fence. A double in x6 of the check channel
       fences it in the broadcast of cycle k with C = 4. A response
       delivered in k - 5 and voided as above gives a link report in k + 1
       and the broadcast of k + 2 with C = 7, restored as above. After a
       core reset, a state flip of the new check channel in its first
       replayed cycle k + 3 gives a state report that names k - 5 through
       its retarget. It must escalate in k + 4 with cause 1 and no
       broadcast after the fence.
   * - ``test_stuck_shared_stage``
     - Design review V2: a bit held at each parity check point (a commit
       buffer ready in each skew-line stage, a state bit of the lead and mid
       delay stages and of the check operand's select), ending with no
       channel fenced and a record with a delay-stage parity signature and
       no suspect. The check operand's select is forced after the falling
       edge, once the cycle's state lists are driven, so that the forced
       value is that of the cycle.
   * - ``test_shared_stage_flip``
     - Design review V2: one flip at each check point, one rollback with
       C = 3 at tap 1 and C = 4 elsewhere.
   * - ``test_fence_lead_with_restrobe``
     - Design review V3: a single in the lead's restored snapshot in the
       broadcast that fences it, with the egress checked and no escalation.
   * - ``test_tcm_after_degradation``
     - Design review V4: the program reads the TCM at the point after the
       stuck output, and a single armed in the fence's first cycle is taken
       by the replay's read. Its report falls within N cycles of the fence,
       and it gives one broadcast with C = 3 in the cycle after the report
       and no escalation.
   * - ``test_wrong_restore_degrades``
     - With the primary leading, a state flip of one role gives a comparator
       rollback (C = 4) in cycle k, and the core of another role (the lead,
       the mid and the check channel in turn) loads that restore with one
       bit flipped below the trace. The block must broadcast (k, 4) and
       (k + 3, 7) and fence that channel from k + 4 with cause 7 and the
       restore check's signature (structure 8), because the broadcast of
       k + 3 drops the state report of k + 3 on the wrong state. Every
       running channel's restore in k + 3, the roles that the fence table
       leaves, ``STATUS``, ``DEGRADATION``, ``ESCALATION_SIGNATURE`` at
       zero, ``IRQ_STATUS`` [3], the fence's log entry, ``COUNT[13]`` to
       ``COUNT[18]`` and the traffic to the end of the program are checked
       against the model and the golden run.
   * - ``test_wrong_restore_degrades_other_leads``
     - The cases of ``test_wrong_restore_degrades`` with the checker and
       with the third channel leading.
   * - ``test_wrong_restore_degradation_disabled``
     - The same faults with each lead and role and ``CONTROL`` [4] clear.
       The rollback of C = 7 in k + 3 restores every channel, no channel is
       fenced, nothing escalates, and the program ends equal to the golden
       run.
   * - ``test_voting_targets``
     - Error-free runs with each lead (W latency exactly N, no core-side
       ready low, stalls only in the mid's cycle 0 and the check's cycles 0
       and 1), and the throttle under 1% on a 3,000-operation program at 20
       times the write mix, scaled back to the mix.
   * - ``test_voting_fence_targets``
     - A fence of the lead, the mid and the check channel in turn, each by a
       stuck output at program point 300 on a 2,000-operation program at 20
       times the write mix. Before the fence and after it, the broadcast of
       a TCM single falls in the cycle after its report. The stall output of
       every running channel in the five cycles after the degrading
       broadcast k is checked against the cycles that the fence table of the
       specification gives (Degradation, in Voting mode), and it may hold at
       most one stall beyond those of an ordinary rollback in the role that
       the channel held before. From the quiet point after the
       fence to the end of the program, the W latency is exactly N, no
       core-side ready is low, no channel stalls and the new lead's throttle
       at the mix is under 1%.
   * - ``test_voting_cross_domain``
     - The hub-rollback phase sweep of the coprocessor link tests in voting
       mode, every second phase, 250 MHz.
   * - ``test_voting_cross_domain_lead_fenced``,
       ``test_voting_cross_domain_mid_fenced``,
       ``test_voting_cross_domain_check_fenced``
     - The same sweep after a stuck output at program point 150 has fenced
       the lead, the mid or the check channel, with the degradation record
       checked first.
   * - ``test_voting_stress_1``, ``test_voting_stress_2``
     - Spaced random upsets (state, outputs, covered state, TCM) in every
       role at 20 times the write mix, fixed seeds, until a 900-operation
       program ends (about 1,330 cycles). The 2,500-cycle cap is not
       reached. After each upset the test waits for the read that takes a
       TCM flip and then N + 4 cycles, so that the upset's broadcast has
       happened, and places the next upset in a calm cycle 2N + 2 to
       2N + 20 cycles after the last broadcast. No broadcast is then a
       retry, so an escalation is a failure.
   * - ``test_voting_campaign``
     - The long form of the stress run, outside CI, below.

Every test but ``test_mode_inputs`` skips itself in the Small build, and
each module logs why.

Cover points
^^^^^^^^^^^^

.. list-table:: Voting-mode cover points
   :header-rows: 1
   :widths: 60 40

   * - Cover point
     - Test
   * - Voting traffic with self-tests to the end of the program, each lead
     - ``test_voting_traffic``
   * - Single upsets in every role rolled back once with the odd channel
     - ``test_single_upsets``
   * - Three channels differing in one group: one rollback naming no channel
     - ``test_three_differ``
   * - Degradation fencing the faulty channel, for a stuck core output,
       covered-state word and restore path in each role
     - ``test_permanent_faults_degrade``
   * - Second permanent fault after a degradation escalates with its record
     - ``test_permanent_faults_degrade``
   * - Degradation fencing a channel whose stuck restore path a comparator
       rollback reaches, in each role
     - ``test_stuck_restore_after_comparator``
   * - Restore loaded wrong after a comparator rollback, degrading, each
       lead and role
     - ``test_wrong_restore_degrades``,
       ``test_wrong_restore_degrades_other_leads``
   * - Restore loaded wrong after a comparator rollback, rolled back with
       degradation disabled, each lead and role
     - ``test_wrong_restore_degradation_disabled``
   * - Covered-state double degrading each role
     - ``test_double_degrades``
   * - Covered-state double found in the degrading broadcast too, each role
     - ``test_double_read_twice_degrades``
   * - Covered-state double naming a discarded cycle escalates at once,
       each role
     - ``test_double_in_discarded_cycle``
   * - Degradation with a burst, a re-delivery, a TCM entry and a cut in
       flight
     - ``test_degradation_in_flight``
   * - Degradation disabled: a permanent fault escalates
     - ``test_degradation_disabled``
   * - Core reset in mid-degradation, voting mode again from cycle 0
     - ``test_reset_in_degradation``
   * - Every running set and lead through reset
     - ``test_every_mode``
   * - Mode inputs sampled in reset and ignored outside it, each build
     - ``test_mode_inputs``
   * - Degraded channel driven at random to the end of the program
     - ``test_fenced_at_random``
   * - A restore to a target before a lead fence in every running channel,
       by a link report
     - ``test_fence_lead_then_old_target``
   * - A restore to a target before a lead fence in every running channel,
       by a state report
     - ``test_fence_lead_then_old_target``
   * - A restore to a target before a check fence in every running channel,
       by a link report
     - ``test_fence_check_then_old_target``
   * - A state report naming a cycle before a check fence escalates by
       distance
     - ``test_fence_check_then_old_target``
   * - Stuck delay-stage bit escalating with no channel named, each check
       point
     - ``test_stuck_shared_stage``
   * - Lead fenced in the broadcast whose snapshot re-strobes, no escalation
     - ``test_fence_lead_with_restrobe``
   * - TCM single within N cycles of a degradation rolled back once
     - ``test_tcm_after_degradation``
   * - Voting stress with upsets in every role
     - ``test_voting_stress_1``, ``test_voting_stress_2``
   * - Degradation signature naming the odd channel, each kind in each
       channel and role
     - ``test_odd_channel_signature``
   * - Escalation signature and suspect naming the odd channel, each channel
       in each role
     - ``test_odd_channel_signature``

Voting-mode campaign
~~~~~~~~~~~~~~~~~~~~

The long campaign is ``test_voting_campaign``, the stress run of
``test_voting_stress_1`` with a cycle count and seed from the environment. It
runs only when ``VOTING_STRESS_CYCLES`` gives the cycle count, so it stays out
of CI. The seed is ``VOTING_STRESS_SEED`` when that is set, and otherwise the
job seed times 1,000 plus 700. The program has as many operations as the run
has cycles, so the cycle count ends the stress and the rest of the program
then runs to the golden check. To run one seed in a build folder of its own:

.. code-block:: sh

   export PATH=$PWD/build/venv/bin:$PATH
   VOTING_STRESS_CYCLES=20000 make job JOB=top/large/test_voting SEED=1 \
     FILTER=test_voting_campaign TEST_TIMEOUT=3000 BUILD=$PWD/build/campaign/s1

To run a failing seed again with a shorter run, set ``VOTING_STRESS_SEED`` to
the seed in the log and ``VOTING_STRESS_CYCLES`` to a little more than the
failing cycle. A failing run logs its last eight upsets, its last eight
broadcasts and the model's reports of its last 40 cycles.

The campaign was run in the Large build with the job seeds 1 to 8 (seeds
1,700 to 8,700), 20,000 cycles each, two jobs at a time.

.. list-table:: Voting-mode campaign, 20,000 cycles per seed
   :header-rows: 1

   * - Run
     - Seeds
     - Upsets
     - Broadcasts
     - Escalations
     - Programs checked at their end
     - Seeds failed
   * - First
     - 8
     - not counted
     - not counted
     - 7
     - 1
     - 7
   * - Second, with the spacing below
     - 8
     - 4,843
     - 4,752
     - 0
     - 8
     - 0
   * - Third, on the design with the degradation rules of restore checks
       and verdict-cycle doubles, the tap checks and the coordinator's early
       ages
     - 8
     - 4,843
     - 4,752
     - 0
     - 8
     - 0
   * - Fourth, on the design that drops a state report about a restore
       once a later restore has reached its snapshot, job seeds 11 to 14
     - 4
     - 1,865
     - 1,821
     - 1
     - 3
     - 1

Every failure of the first run came from the stimulus, and each stopped the
run at its first escalation:

- In six seeds (2 to 7) a covered-state single was placed in a word that
  its channel read in the broadcast cycle of a single placed two cycles
  before in the same word, ahead of that single's repair. The read found a
  double whose named cycle the broadcast had discarded. The model of that
  run deferred it and the design escalated at once with cause 7, which is
  what the specification now requires (Degradation, in Voting mode). The
  model has since been changed to match, and
  ``test_double_in_discarded_cycle`` covers the case directly.
- In seed 1 three TCM flips were armed within 12 cycles, because a TCM flip
  waits for the next TCM read and gives no broadcast before it. Their
  reports, with those of an output upset and a register-file single placed
  between them, gave four broadcasts each within
  N + 1 cycles of the one before, and the retry limit escalated with the
  TCM signature. The model predicted the same escalation.

The stress run now waits for each upset's broadcast before it looks for the
next calm cycle (see ``test_voting_stress_1`` above), and every seed of the
second run passed. The Small build has no voting mode and was not run.

The failure of the fourth run (seed 13,700, cycle 1,321) also comes from the
stimulus. An output upset of the mid channel in cycle 1,318 gave that
channel a control-register write that its sparse buffer could not hold, and
the overflow escalated with cause 3 in the cycle after the comparator's
broadcast. The model predicted the same escalation, and the specification
requires it, but the stress run takes every escalation as a failure. The
seed fails in the same way on the design before that run's change. It is
listed as a known issue.

Undecided cases
~~~~~~~~~~~~~~~

The specification does not decide the cases below. The model takes the
reading given, and a failure in one of them is a question for the
specification before it is one for the design.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Reading taken by the model
   * - Read data of a channel fenced by a degradation, where delayed writes
       were pending at the fence
     - Not checked.
   * - The lead's control-register ready in the first N cycles after a lead
       fence
     - From the new lead's accepted writes, counted in its own cycles.
   * - A re-strobe of the new lead in the lead void
     - The strobe is given, with no stall beyond the void.
   * - Doubles in one report cycle together with a retry-limit escalation
     - The verdict follows cause 7, the first in the order of causes.
   * - A double in two channels in one report cycle while degradation is
       enabled
     - Deferred like any cause 7, then escalated in k + 1 for want of a
       verdict.
   * - Presentations to a trailing channel in its stalled cycles, and what
       a new lead is shown in the lead void
     - Checked only in cycles in which the channel is not stalled. In
       lockstep and split mode the boundary model still checks the check
       channel's AXI4, TCM and interrupt fields in every cycle.
   * - A restore-check report of one channel that a later broadcast has
       discarded, while degradation is enabled
     - Dropped like any restore-check report, so it is not taken as a
       double.
   * - The log entry of a restore-check report taken as a double
     - Marks the channel's report in [18], [17] or [7] and no double in
       [16], because [14:12] has no code for the restore check.

Permanent faults
----------------

The reference model follows every report to its signature and every retry
run to its end, and gives the escalation record that the block must show. It
runs the restore check of each running channel in the first cycle after each
restore strobe, comparing the check bits of the state list presented in that
cycle with those of the restored snapshot, and it adds a difference as a
covered-state report of that channel in the next cycle, naming the restore
target. The record (cause, signature, suspect channel and permanent mark) is checked on
``o_escalate_cause``, ``o_escalate_signature``, ``o_escalate_suspect`` and
``o_escalate_permanent`` at the end of every cycle: zero before the
escalation and in the escalation cycle, the record from the second cycle of
the safe state on, and zero again after the core reset. While it waits for an
escalation the test reads ``STATUS`` and ``ESCALATION_SIGNATURE`` back to
back, with one idle cycle in five so that both parities of the setup cycle
occur. ``STATUS`` [26:23] and the signature must be zero in every read set up
before the third cycle of the safe state and give the record from then on.
After each escalation the test reads ``STATUS``, ``ESCALATION_SIGNATURE``, the
escalation's log entry with ``LOG_DATA3``, and the log entry before it, which
must carry no record.

A stuck bit is held from outside through the fault-injection points of the
specification. At the start of every cycle the test puts the bit back in the
design wherever a write or a repair has changed it, and it tells the model
only where the model's copy differs, so that the two stay in step whatever
repaired the word. The scrubbers are stopped in these tests, except for the
scrub cases of ``test_record_structures``, which start them at a known word
and tell the model. A stuck restore bit is a simulator force on the
channel's restore data output in every cycle in which its restore strobe is
high. Verilator does not apply such forces, so the coverage run skips that
test.

.. list-table:: Permanent-fault tests (``test_permanent``)
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test_stuck_words``
     - A data bit stuck in register x6 and then in control register 12 of
       each channel, while every operation reads that word. The read single
       comes back after each repair, and the run ends with the retry limit,
       marked permanent, with the channel of the word as the suspect and its
       file word in the signature. For the checker this is also the case of
       a read report and a comparator report in the same report cycle. After
       each pass a core reset starts split mode with the other channel
       leading, and the program runs to its end against the golden run with
       the egress checked.
   * - ``test_stuck_snapshot``
     - A snapshot bit stuck in one slot of each channel's shadow ring, with
       four comparator rollbacks timed so that the channel restores from that
       slot. Every such restore is re-strobed, the restore check of the
       re-strobe finds the state right, and no report or escalation follows.
   * - ``test_stuck_restore_path``
     - A bit of ``o_pri_restore_state`` and then of ``o_chk_restore_state``
       held at a value in every restore cycle after a TCM rollback (C = 3).
       The restore check reports the channel, in Small with C = 6 above N.
       In Large it gives a rollback of C = 6, which drops the state report
       of its own cycle, and the restore check of that rollback gives
       C = 9, so the escalation by distance names that channel in both
       builds.
   * - ``test_stuck_state_bit``
     - Bit 7 of the program counter in one channel's ``i_X_state``, driven at
       0 by the testbench, in each channel. The program first sets the bit at
       operation 128, so every restore target still agrees with the stuck
       input and the restore check stays quiet. The comparator state report
       repeats on every replay, and the retry-limit escalation is marked
       permanent with the channel unknown.
   * - ``test_transient_tcm_in_run``
     - A stuck register-file word of the checker, read by every operation,
       with one TCM single error on the primary's request two cycles after a
       broadcast of the run, so that its report falls in the report cycle of
       the checker's next read report. The TCM report does not end the
       checker's candidate, and the escalation stays marked permanent.
   * - ``test_transient_run``
     - One single in each of the words that the read ports read together, so
       that each rollback repairs one of them. With the retry limit two below
       the read ports, the run reaches the limit with a different signature
       in each report cycle and is not marked permanent.
   * - ``test_record_causes``
     - The record of an escalation by distance (a restore flip on every
       rollback after a comparator report), by a target before cycle 0 (the primary's
       state of cycle 0 differs), by a double in a register-file word and by
       held data (two address bits of an AR entry waiting behind a presented
       one), each held through the safe state until the core reset.
   * - ``test_restrobe_check_of_checker_with_c1``
     - The checker's restored snapshot holds a single, so the checker
       re-strobes in k + 1, and it loads the re-strobe with one bit flipped.
       A primary tag flip in k + 1 gives a broadcast of C = 1 in k + 2,
       before the restore-check report in k + 3, which must still name the
       target k - C. The case runs after a comparator rollback (C = 4) and
       after a TCM rollback (C = 3). In Large it ends in a rollback of
       C + 4 in k + 4, and in Small in an escalation by distance from
       k + 4 whose record names the checker's restore check.
   * - ``test_restrobe_check_of_lead_with_c1``
     - The same with the primary's own re-strobe after a comparator
       rollback. The primary is stalled in k + 1, so its tag flip in k + 2
       gives the broadcast of C = 1 in k + 3, the cycle of the report.
   * - ``test_restore_check_of_checker_with_c1``,
       ``test_restore_check_of_lead_with_c1``
     - The restore of a comparator rollback loaded with one bit flipped, in
       each channel, with no re-strobe. The restore check reports in k + 2,
       in the cycle of the broadcast of C = 1, and gives a rollback of
       C + 3 in k + 3 in Large and an escalation by distance in Small.
   * - ``test_restrobe_check_checker_leading_with_c1``,
       ``test_restore_check_checker_leading_with_c1``
     - Both lead cases in split mode with the checker leading, after a TCM
       rollback (C = 3).
   * - ``test_restore_check_in_log``
     - The log entry of a restore-check report marks the physical channel
       that reported it in [18:17], for each role in lockstep and with the
       checker leading.
   * - ``test_record_overflow``
     - A control-register burst leaves M writes in the cycles a - 1 to a + 2
       around its first write a, and a checker output flip rolls the primary
       back over them with C = 4. The primary's write monitor is given a write
       in cycle a - 1 before the report, so the rollback drops M + 1 writes
       from a buffer of M. The record is cause 3 with no signature and no
       suspect, twice per build. The monitor upset breaks the control file's
       assertions, which the test holds off in the primary's channel alone
       (``u_csr.u_checks_on``) from the upset to the core reset.
   * - ``test_record_structures``
     - A double in a ring tag, a sparse-buffer tag, ring entry data and
       sparse-buffer entry data, each read or checked in the cycle of the
       flip, and in a register-file word and a control-file word that only
       the scrubber reads after the program has ended, in each channel. The
       record is cause 7 with that channel as the suspect and the
       structure's signature: the ring slot times ``ISSUE`` plus the port
       (slot from ``u_irf.slot_r``), the sparse-buffer entry (from
       ``u_csr.head_r``), and the file address for a scrub read. The log
       entry's bits [18:12] are checked as well.
   * - ``test_record_link``
     - Under stores and loads, a coprocessor rolls back by its full reach
       exactly the reach after a response handshake, on a port clock slowed
       from 250 MHz by steps that each add about one core cycle to the reach.
       The first steps give hub rollbacks of C up to N. The first step whose
       broadcast would have to reach more than N cycles back to the
       primary's consumption of the voided response escalates instead, with
       cause 5, the port's link signature and no suspect, on each port. The
       egress entries that were never presented stay off the egress.

The tests of a restore check next to a broadcast of C = 1 check the
re-strobe on the channel's restore port, the cycles of the tag report and of
the restore check in the model, every broadcast against the distances of the
specification, and the cycle stamp, C and cause of the case's three log
entries, so a run that misses a step fails. The program then runs to its end
against the golden run.

The escalation record of a retry-limit escalation is also checked by
``test_escalation`` of ``test_regs``, where a persistent fault gives the same
comparator signature on every replay, and that of a covered-state double by
``test_store_double``, where the log entry and ``LOG_DATA3`` name the channel
of the double.

The link escalation of ``test_record_link`` lies outside the link's contract,
because the guard covers the reach at 250 MHz only. The hub asserts that no
link report reaches beyond the window, which holds within the contract, so the
test holds off the assertions of the hub of the port under test while the
port clock is slowed, as ``test_record_overflow`` does for the control file.

Cover points
~~~~~~~~~~~~

.. list-table:: Permanent-fault cover points
   :header-rows: 1
   :widths: 60 40

   * - Cover point
     - Test
   * - Retry-limit escalation marked permanent with each channel as the
       suspect, for a register-file and a control-file word
     - ``test_stuck_words``
   * - Core reset into split mode with each channel leading after a
       permanent fault, clean run with the egress checked
     - ``test_stuck_words``
   * - Stuck shadow-ring bit re-strobed on restore, in each channel
     - ``test_stuck_snapshot``
   * - Stuck restore data bit named by the restore check, in each channel
     - ``test_stuck_restore_path``
   * - Stuck state-list input bit, permanent with the channel unknown
     - ``test_stuck_state_bit``
   * - Transient TCM report inside a permanent run
     - ``test_transient_tcm_in_run``
   * - Retry limit reached by different words, not marked
     - ``test_transient_run``
   * - Record of causes 1, 4, 6 and 7 held until reset
     - ``test_record_causes``
   * - Restore check of the checker's re-strobe followed at once by a
       broadcast of C = 1
     - ``test_restrobe_check_of_checker_with_c1``
   * - Restore check of the lead's re-strobe followed at once by a broadcast
       of C = 1
     - ``test_restrobe_check_of_lead_with_c1``,
       ``test_restrobe_check_checker_leading_with_c1``
   * - Restore check without a re-strobe followed at once by a broadcast of
       C = 1
     - ``test_restore_check_of_checker_with_c1``,
       ``test_restore_check_of_lead_with_c1``,
       ``test_restore_check_checker_leading_with_c1``
   * - Record of a sparse-buffer overflow (cause 3) from a write-monitor upset
     - ``test_record_overflow``
   * - Record of a double in a ring tag, a sparse-buffer tag, a scrub read,
       ring entry data and sparse-buffer entry data
     - ``test_record_structures``
   * - Record of a link escalation (cause 5) for a response consumed too far
       back, on each port, with uncommitted egress entries held back
     - ``test_record_link``

Random error stress
-------------------

``test_stress`` throws errors at the block the way a radiation environment
does, without waiting for quiet between them. It drives both channels with the
pseudo-core, the SoC agents and the coprocessor agents of the link tests, and
it is checked only by the reference model and the invariants below. Each of its
three tests (``test_stress_0`` to ``test_stress_2``) runs on its own seed (the
job seed times 1000, plus 0, 1 or 2) for
``STRESS_CYCLES`` core cycles, 7,000 unless you set the variable in the
environment, and prints its cycle, injection and broadcast counts every 1,000
cycles. Set ``STRESS_TRACE=1`` to log every injection, broadcast, TCM transfer
and change of the link readies as well. A run fails on any model mismatch,
invariant failure or watchdog, and a cycle watchdog stops it at three times
its cycle count plus 20,000.

A run is a string of programs. Each program starts at a core reset with a new
program seed, 350 to 800 operations at the control-register write mix as
stated or twenty times faster, and its own backpressure on every SoC-side
channel, interrupt rate and coprocessor speed. A program ends in one of three
ways:

- It reaches its end. Both channels are compared with the golden run, the
  links are drained and the transaction counts of both sides compared.
- The model predicts an escalation. The test checks the safe state, waits for
  ``o_safe_state_req``, checks the cause in ``STATUS`` and resets the core.
- A planned core reset arrives in mid-traffic, at any cycle, right after a
  core-side AW handshake, or within three cycles of a broadcast.

.. list-table:: Stress stimulus
   :header-rows: 1
   :widths: 30 70

   * - Stimulus
     - How it is applied
   * - Gaps between injections
     - From 0 cycles (two sources in one cycle) up to 260. A program is calm
       (mostly 10 to 260 cycles) or a storm (0 to 2N cycles), which drives the
       retry count to its limit.
   * - Comparator faults
     - State-list flips and every output group of either channel, as in the
       fault table above. A coprocessor-group flip inverts one response ready
       at the channel's port. One predicted broadcast cycle in four gets a
       fault of its own.
   * - Escalating faults
     - A wrong restore, a value that is wrong on every replay, a checker state
       flip in cycle 2 (target before cycle 0), and two flipped bits in one
       codeword of a held AW, AR, R, B or interrupt entry, or in the payload
       of the entry behind the head of a link's stream FIFO (held-data cause,
       which must follow within 80 cycles).
   * - TCM
     - One or two flipped codeword bits on the next read, at most two armed at
       a time.
   * - Coprocessor
     - Own rollbacks of 1 to the reach on either port, some placed within a
       few port cycles of a hub broadcast. Requests and responses with random
       readies on both sides, at most two requests outstanding per port.
   * - Held entries
     - One flipped bit in a random slot of every boundary and link store,
       deposited in mid-cycle, never twice in one slot within 400 cycles.
   * - Covered state
     - One flipped bit, deposited at the start of a cycle and reported to the
       reference model, in a register-file or control-file word, a ring or
       sparse-buffer entry's data or tag (the entry of the cycle before
       included), or a snapshot slice of either channel. Four flips in ten
       hit a check bit. A codeword is flipped at most once in a program, and
       the scrubber is stopped, because the model does not follow it.
   * - Resets
     - Core resets as above, and port resets of 4 to 40 cycles with requests
       in flight.
   * - Self-tests
     - ``SELFTEST_PERIOD`` of 5, 37 or 200 cycles in three programs of five.
   * - Counter clearing
     - A write of all ones to ``COUNT_CLEAR`` in mid-traffic in half of the
       programs.

.. list-table:: Invariants
   :header-rows: 1
   :widths: 40 60

   * - Invariant
     - How it is checked
   * - After a rollback of C, every covered register equals its value C
       cycles earlier
     - The restore checks and the read checks of every cycle against the
       model's covered state.
   * - Nothing leaves the commit buffer before its window closes, and nothing
       rolled back ever leaves
     - The boundary model's egress checks in every cycle, and the golden run
       against the egress traffic at the end of each program.
   * - The transaction counts across each link agree on both sides
     - At the end of each program, the committed requests and responses of
       the hub and of the coprocessor, since the last reset of either side.
   * - Every R beat, B response and interrupt is delivered exactly once in
       the committed execution
     - At the end of each program, the deliveries outside discarded cycles
       name every log entry once, in order.
   * - The block counts every detector report, rollback, escalation and
       latent fault
     - ``COUNT[0]`` to ``COUNT[7]`` at the end of each program and after each
       escalation, for the events since reset or since cycle w - 1 of the last
       clear. The report, rollback and escalation counts must equal the
       model's, and the link and latent-fault counts must lie within the
       bounds given below.
   * - Every covered-state single is counted once in the cycle it is found,
       and a corrected held or link entry counts only when it leaves
     - ``COUNT[9]`` and ``COUNT[10]`` must equal the number of cycles in
       which the model finds a single in that channel.
       ``COUNT[11]`` and ``COUNT[12]`` must not exceed the number of held or
       link singles deposited in the program times one more than its
       broadcasts, because a rollback can deliver a corrected entry again.
   * - ``STATUS`` shows the retry count of the retry window and no
       escalation
     - ``STATUS`` read in traffic every 15 to 200 cycles, within N + 3 cycles
       of two broadcasts in five, and at the end of each program. The retry
       count must be one that the model allows in the setup cycle of the read,
       and every other field must be zero.

The ports do not show when the hub applies the answer to a cut, so the model
takes each link wait to end one cycle either side of the cycle before
``o_pri_cop_req_ready`` rises again, and accepts either outcome of a retry
decision that falls in that margin. It accepts a broadcast that it did not
predict only when its target is a cycle in which the primary took a response
that a coprocessor rollback voided, and an escalation that it did not predict
only after such a rollback or after an uncorrectable link entry.

The counters are read with these allowances:

- A link report that names a discarded cycle, or a younger cycle than another
  report of its cycle, leaves no trace at the ports. The link count must
  therefore lie between the number of broadcasts and escalations that the
  model took from link reports and the number of own coprocessor rollbacks,
  because each own rollback sends one cut and the hub makes at most one report
  when it applies it.
- The latent-fault count must be zero in a program without self-tests. With
  self-tests, a self-test whose flipped bit meets a real mismatch, or whose
  decoder sees a flipped TCM codeword, misses its flip, so the count may reach
  the number of cycles with a detector report or a flipped TCM read.
- An output report registered in the cycle before an escalation, and the
  reports of TCM reads from two cycles before it on, fall in the safe
  state, where the model stops. They are accepted counted or not.
- ``COUNT[2]`` also counts a flipped check bit of a live TCM read, which
  raises no report. One whose request is discarded or stalled, or hits a
  correction entry, is accepted counted or not.
- The retry count of a broadcast may be registered at the end of the report
  cycle or of the broadcast cycle, so both are accepted for a read set up in
  the broadcast cycle. The count must clear as the retry window states, with
  the link waits taken as above. A read in traffic whose access phase falls
  in the safe state is not checked, because the escalation check reads
  ``STATUS`` itself and the specification gives the retry count of the safe
  state no value.

The stress test prints these points after its last run of each build, and
the test plan reads them from its log. ``make coverage`` does not judge this
table, because it names builds rather than tests and one point is required
in the Large build only.

.. list-table:: Stress cover points, each reached on the CI seed
   :header-rows: 1
   :widths: 70 30

   * - Cover point
     - Builds
   * - Two injections in one cycle
     - Large, Small
   * - An error reported during the replay of a rollback
     - Large, Small
   * - An error in a broadcast cycle
     - Large, Small
   * - A rollback after a TCM single error
     - Large, Small
   * - A rollback after a TCM double error
     - Large, Small
   * - A rollback of exactly N
     - Large, Small
   * - A retry that does not escalate
     - Large, Small
   * - Escalation by distance
     - Large, Small
   * - Escalation by the retry limit
     - Large, Small
   * - Escalation by a target before reset
     - Large, Small
   * - A coprocessor rollback voiding a consumed response
     - Large
   * - A hub broadcast and a coprocessor rollback within 3 port cycles
     - Large, Small
   * - A core reset with uncommitted writes in the egress
     - Large, Small
   * - A core reset within 3 cycles of a broadcast
     - Large, Small
   * - A port reset with requests outstanding
     - Large, Small
   * - A control-register write refused in a broadcast cycle
     - Large, Small
   * - A single upset in a held entry, corrected
     - Large, Small
   * - A single upset in a link entry, corrected
     - Large, Small
   * - A single upset in covered state
     - Large, Small
   * - A check-bit upset in covered state
     - Large, Small
   * - Escalation by an uncorrectable held entry
     - Large, Small
   * - Escalation by an uncorrectable link entry
     - Large, Small
   * - Counters cleared in mid-traffic
     - Large, Small
   * - A retry count above 0 read in ``STATUS``
     - Large, Small
   * - A program run to its end and checked against the golden run
     - Large, Small

In the Small build the guard outlasts the reach in almost every case, so the
cover point of a voided consumed response is required in Large only. The long
campaign below saw it in Small 3 and 11 times in 30 seeds, and 6 times in 15.

.. list-table:: Stress runs on seed 1, three tests per build
   :header-rows: 1

   * - Build
     - Cycles per test
     - Injections per test
     - Programs checked at their end
     - Escalations
     - Wall clock of the job
   * - Large
     - 7,793, 7,259, 8,000
     - 186, 91, 142
     - 15
     - 40
     - 210 to 244 s
   * - Small
     - 7,249, 7,673, 7,100
     - 143, 143, 169
     - 19
     - 44
     - 92 to 139 s

The wall clock depends on the load of the machine, because every job runs on
one core. These runs shared the machine with four other simulations and the
layout flow. The counter and ``STATUS`` checks add about 5% to the simulated
time of a stress cycle.

Two directed tests of the module keep cases that the stress found.
``test_link_up_after_escalation`` checks that every link comes up after a core
reset that follows crossing rollbacks and an escalation, and
``test_tcm_copy_of_a_copy`` checks the TCM word of cycle k + 1 when cycle k - C
itself followed a broadcast. Each takes a few seconds.

Two more tests of the module flip covered state with the scrubber running.
They run on the scripted core of the boundary tests, not on the pseudo-core,
because the reference model does not follow the scrubber, and they check the
end state instead.
``test_stress_covered_singles`` scripts 1,500 steps of random register and
control-register writes with random reads on every port (set
``COVERED_STEPS`` for more), runs the scrubber at an interval of 5, and
flips one bit every 40 to 160 cycles in a random codeword of a random
channel: file words, ring data, check bits and tags, and sparse-buffer data,
check bits and tags. A codeword is not flipped again within 1,500 cycles. The
run must end with no escalation, every rollback must have C = 1 to 4 (1 and 3
for a tag flip seen first after a broadcast), ``COUNT[0]`` to ``COUNT[4]``
must stay at zero,
``COUNT[5]`` must equal the broadcasts, and a final read of every register
and control register must return its last write.
``test_stress_covered_doubles``, on its own seed, flips two bits of one tag
or settled file word in each of three programs, with the scrubber at an
interval of 1 for a file word. Each must end in the safe state with cause 7,
and the log entry must name the channel and the structure (a file word may
be found by a read or by the scrubber). Snapshot upsets are left out of both,
because the boundary model takes the re-strobe stall for the safe state.

Long campaign
~~~~~~~~~~~~~

The long campaign is not part of CI. It runs ten jobs per build on the job
seeds 11 to 20, which gives 30 stress seeds per build, with 20,000 cycles per
seed and four jobs at a time. Only the three stress tests run, and the job
time limit is raised:

.. code-block:: sh

   export PATH=$PWD/build/venv/bin:$PATH
   for build in large small; do for seed in $(seq 11 20); do echo $build $seed; done; done |
     xargs -P 4 -L 1 sh -c 'STRESS_CYCLES=20000 make job JOB=top/$0/test_stress SEED=$1 \
       FILTER="test_stress_[012]" TEST_TIMEOUT=3000 BUILD=$PWD/build/campaign/$0/s$1'

A job of three seeds takes 3 to 11 minutes, depending on the load. The
campaign ran five times. The first run used the stress test before the
counter and ``STATUS`` checks, on the design before uncorrectable replay
entries and link payloads were held back. The second used the counter checks
on the design with both held back, on the job seeds 21 to 30. The third ran
the test as described here on the job seeds 31 to 35, before check bits on
covered state. The fourth ran on the design with check bits on covered state,
on the job seeds 36 to 40, two jobs at a time beside the layouts. Its jobs
started with the stress test before the four fixes described below its table,
except the last Small jobs, which had the first.

The fifth run was made on the design that holds the TCM history and
correction entries as codewords with voted poison. It used the job seeds 41 to
55 in Large and 41 to 58 in Small, two jobs at a time (one per build), each job
in a build folder of its own:

.. code-block:: sh

   export PATH=$PWD/build/venv/bin:$PATH
   STRESS_CYCLES=20000 make job JOB=top/small/test_stress SEED=41 \
     FILTER="test_stress_[012]" TEST_TIMEOUT=3000 BUILD=$PWD/build/campaign/41

Its jobs took 2.3 to 5 minutes each. The jobs up to Large seed 50 and Small
seed 53 ran with the stress test before the fix described below the table,
and the later ones had it.

.. list-table:: Long campaign, 20,000 cycles per seed
   :header-rows: 1

   * - Run
     - Build
     - Seeds
     - Cycles
     - Injections
     - Broadcasts, from link reports
     - Escalations
     - Programs checked at their end
     - Seeds failed
   * - First
     - Large
     - 30
     - 614,744
     - 12,375
     - 6,564, 161
     - 1,038
     - 411
     - 0
   * - First
     - Small
     - 30
     - 612,983
     - 13,382
     - 6,449, 3
     - 1,132
     - 439
     - 3
   * - Second
     - Large
     - 30
     - 616,911
     - 12,998
     - 6,922, 161
     - 1,108
     - 452
     - 0
   * - Second
     - Small
     - 30
     - 610,905
     - 13,590
     - 6,545, 11
     - 1,122
     - 464
     - 1
   * - Third
     - Large
     - 15
     - 307,971
     - 6,161
     - 3,256, 84
     - 521
     - 208
     - 0
   * - Third
     - Small
     - 15
     - 307,722
     - 6,479
     - 3,216, 6
     - 513
     - 233
     - 1
   * - Fourth
     - Large
     - 15
     - 306,446
     - 6,141
     - 3,199, 78
     - 472
     - 234
     - 3
   * - Fourth
     - Small
     - 15
     - 308,287
     - 7,142
     - 3,337, 0
     - 546
     - 228
     - 3
   * - Fifth
     - Large
     - 45
     - 919,908
     - 18,809
     - 9,431, 201
     - 1,502
     - 653
     - 0
   * - Fifth
     - Small
     - 54
     - 1,102,594
     - 25,345
     - 11,669, 16
     - 1,926
     - 813
     - 1

The three failures of the first run (Small, seeds 12,002, 15,002 and 18,001)
were one case. In each, an uncorrectable link or held entry had been placed a
few cycles before a broadcast k, and a state report in the first cycle after
the restore escalated by distance in cycle k + 3, as the model predicted.
``STATUS`` then showed cause 6 (held data) where the model expected cause 1
(distance). On seed 12,002 the log entry of that escalation also gives cause
6 together with a comparator state report, so the entry was found in cycle
k + 2 and both causes arrived in one decision. The interface specification
now ranks the causes of one cycle, with held data above distance, and the
test accepts cause 6 whenever an uncorrectable entry is pending at an
escalation.

The failure of the second run (Small, seed 26,002) was a latent fault counted
26 cycles into the safe state, with a self-test period of 5 and no detector
report near it. In that safe state the stalled channels differed in the AXI4
ready group, the read addresses and 119 state bits, so a comparator self-test
whose flipped bit fell on such a difference could not see its flip. The
block now starts no self-test in the safe state and counts no comparator
latent fault there, as the interface specification states, and the
reproduction (``STRESS_CYCLES=7100``, seed 26, third test of the job, Small)
passes.

The failure of the third run (Small, seed 33,001) was an uncorrectable link
payload placed three cycles before a port reset. The test had dropped the
entry when it asserted the port reset, but the link found the entry before it
went down and the block escalated with cause 6 two cycles later. The test now
keeps such an entry for six cycles after the port reset.

The six failures of the fourth run were faults of the testbench, in four
cases:

- A check bit of a register word flipped in the cycle after a read of that
  word (Small seed 36,000, Large seed 40,001). The register read port fetches
  the check bits a cycle after the read, so the block found the single one
  cycle after the flip and five cycles before the model did. The model now
  decodes a register read with the data as read and the check bits of the
  next cycle, and ``test_check_bit_after_read`` covers the case.
- The checker's sparse-buffer copy valid bit set in a cycle after no write
  (Large seeds 36,002 and 39,002). The block compares such a copy with the
  slot the write would have used and reports the disagreement. The model
  expected nothing. The specification then stated the case and the model
  followed it. The write copies have since been removed from the
  specification.
- A single and a double upset placed in one link request entry in the same
  cycle (Small seed 37,002). The three flipped bits were miscorrected, so no
  escalation followed within 80 cycles. The double upset now leaves an entry
  that a single upset reached.
- A tag single counted in the safe state (Small seed 38,002). An upset write
  copy in the first cycles after reset escalated, as the specification's
  limitations state, and the entry kept the check bits encoded from the upset
  copy, so the tag check found a single there. The checks go on in the safe
  state, as the specification now states, and the test no longer bounds the
  single counts from above once the block has escalated.

Each failing test of the fourth run passes when run again with these fixes
(``STRESS_CYCLES=20000``, same seed and test).

Sixth run: lockstep and both split modes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The sixth run was made on the design with the commit queues' early codeword
registers and the per-channel restore-check ages. Besides the three stress
tests in lockstep, it runs the two split-mode stress tests of ``test_split``,
one with each channel leading, for 20,000 cycles each
(``SPLIT_STRESS_CYCLES``). It used the job seeds 61 to 64 in both builds,
three jobs at a time beside the layouts, each job in a build folder of its
own:

.. code-block:: sh

   export PATH=$PWD/build/venv/bin:$PATH
   STRESS_CYCLES=20000 make job JOB=top/large/test_stress SEED=61 \
     FILTER="test_stress_[012]" TEST_TIMEOUT=3000 BUILD=$PWD/build/campaign/lock_large/s61
   SPLIT_STRESS_CYCLES=20000 make job JOB=top/large/test_split SEED=61 \
     FILTER="test_split_stress" TEST_TIMEOUT=3000 BUILD=$PWD/build/campaign/split_large/s61

.. list-table:: Sixth run, 20,000 cycles per seed
   :header-rows: 1

   * - Mode
     - Build
     - Seeds
     - Cycles
     - Injections
     - Broadcasts, from link reports
     - Escalations
     - Programs checked at their end
     - Seeds failed
   * - Lockstep
     - Large
     - 12
     - 244,995
     - 5,247
     - 2,645, 63
     - 425
     - 172
     - 0
   * - Lockstep
     - Small
     - 12
     - 245,291
     - 5,301
     - 2,479, 3
     - 377
     - 181
     - 1
   * - Split, each lead
     - Large
     - 8
     - 163,314
     - 2,964
     - 784, 97
     - 276
     - 99
     - 0
   * - Split, each lead
     - Small
     - 8
     - 164,044
     - 3,904
     - 780, 6
     - 300
     - 123
     - 1

The run was first started on the design before the fix below, and stopped
after its first jobs had shown two faults, which were fixed before it was
started again:

- A fault of the design (Large split mode with the primary leading, seed
  61,500). From a random start the mode register is loaded only once the
  synchronized reset reaches it, so in the first reset cycles it held no mode
  at all, and the checker's stall, which is built from the mode register's
  role terms, was low while the reset was asserted. The assertion that every
  stall is high in reset failed. The checker's stall now also takes the late
  reset, as the lead's always did, and the seed passes.
- A fault of the testbench (Large split mode with the checker leading, seed
  61,501). The stress test compared the model's single counts, which are kept
  by role, with ``COUNT[9]`` and ``COUNT[10]``, which count by physical
  channel. The test now maps the roles to the channels.

The run in the table then failed on two seeds, both faults of the testbench:

- A fault of the testbench (Small split mode with the checker leading, seed
  61,501). The stress test read ``STATUS`` by driving the APB pins while the
  register writes that follow each reset were still on the bus, so it read
  zero. It now waits for those writes. The job passes when run again.
- A fault of the testbench (Small lockstep, seed 64,000). A snapshot upset
  was deposited in the cycle after a restore had read that snapshot, and the
  model took the flip as part of what the core had loaded. The injector now
  places no snapshot upset within two cycles after a broadcast, and the test
  passes when run again.

The failure of the fifth run (Small, seed 51,000, cycle 264 of its 45th
program) was a fault of the testbench. Port 0 went into reset two cycles after
broadcast 254 with a request outstanding, and a report in cycle 262 led to
broadcast 263. ``STATUS`` read in cycle 264 showed a retry count of 1 where
the model allowed only 0. Nine cycles apart, broadcast 263 is a retry only
when at least four of the cycles 254 to 261 were not counted. The retry window
leaves out the cycles in which the link awaited the answer to the cut of
broadcast 254, from cycle 255 until the hub saw the port reset through its
synchronizer, so the count of 1 follows the specification. The test took a
link that was down when the model asked as one that had carried no cut, and
counted every cycle. It now keeps the cycles in which each link was up and
takes the cut of broadcast k on every link that was up in cycle k or went down
within eight cycles before it. Because the ports do not show when the hub sees
a port reset, the cycles from k + 1 until the link is up again are then
possible waits. The job passes when run again with the fix, with all three
seeds, and so do both CI jobs of ``test_stress`` at their default length.

The fifth run checked the counters 4,894 times and read ``STATUS`` in traffic
23,835 times. It saw the voided consumed response in Small 16 times in 54
seeds. The stress places no upsets in the TCM history or correction entries,
so this run reached their codewords only through flipped TCM reads, and their
own upsets are left to the directed TCM tests.

The second and third runs checked the counters 4,621 times and read
``STATUS`` in traffic 22,083 times. No run showed a coprocessor that took none
of the requests that the hub accepted.

Seventh run: lockstep, after the change to restored-state reports
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The seventh run was made on the design that drops a state report about a
restore once a later restore has reached that restore's snapshot, and takes
the late core reset from the one reset synchronizer. It ran the three
stress tests in lockstep on the job seeds 71 and 72 in both builds, with
the commands of the sixth run, four jobs at a time beside the voting
campaign. The split-mode stress tests were not run again.

.. list-table:: Seventh run, 20,000 cycles per seed
   :header-rows: 1

   * - Mode
     - Build
     - Seeds
     - Cycles
     - Injections, of them restore flips
     - Broadcasts, from link reports
     - Escalations
     - Programs checked at their end
     - Seeds failed
   * - Lockstep
     - Large
     - 6
     - 122,865
     - 2,597, 26
     - 1,314, 25
     - 188
     - 87
     - 0
   * - Lockstep
     - Small
     - 6
     - 122,078
     - 2,569, 24
     - 1,194, 0
     - 185
     - 94
     - 0

Results
-------

.. list-table:: Throttle at the control-register write mix, seed 41
   :header-rows: 1

   * - Build
     - Run
     - Cycles
     - Writes per 1000 cycles
     - Throttled cycles
     - At the mix
   * - Large
     - 20 times the mix
     - 4,357
     - 21.12
     - 2.96%
     - 0.14%
   * - Large
     - ``PML_LONG=1``
     - 205,914
     - 0.74
     - 0.073%
     - 0.10%
   * - Small
     - 20 times the mix
     - 4,303
     - 21.38
     - 4.53%
     - 0.22%
   * - Small
     - ``PML_LONG=1``
     - 200,627
     - 0.76
     - 0.14%
     - 0.19%

In every run neither channel stalled outside cycles 0 and 1, no rollback
happened and no core-side AXI4 ready fell.

.. include:: test_plan_boundary.rst

.. include:: test_plan_regs.rst

.. include:: test_plan_links.rst
