Boundary tests
--------------

The boundary tests check the block where it meets modules that cannot roll
back: the commit buffer on the AXI4 egress, the replay buffer for R beats, B
responses and SoC interrupts, and the TCM checker. They run at the top level of
both builds, each on a fixed seed, and every check is made at the ports against
the rules of the interface specification.

Testbench
~~~~~~~~~

The primary channel is driven by a scripted core. It works through lists of
AW, W and AR requests and TCM reads, each released at a program step, and it
takes responses and interrupts with a seeded readiness per step. Its state is
the program step and its position in each list. It saves that state every cycle
and goes back to the state of cycle k - C on a broadcast, so the replay repeats
the first pass. The checker is given exactly what the primary presented two
cycles earlier. A fault is injected by changing that copy in one cycle, which
the comparator reports like a real mismatch.

The SoC side is a cocotbext-axi subordinate on the egress with a memory behind
it, an interrupt source and a TCM model. The subordinate gets a seeded random
pause on every ready and on the B and R valids, which also gives a random
response latency. The TCM holds 64-bit words with their check bits, computed by
the testbench's own (72,64) encoder, and answers each request in the next
cycle. Writes to the TCM window of the egress (0x4000_0000, eight bytes a word)
change the TCM words. The coprocessor ports are held idle with their clocks
running at 250 MHz and their resets released, and APB is idle apart from
diagnostic reads.

The boundary model is the reference for everything the tests check. It reads
the ports every cycle and predicts each egress transfer from the primary's
handshakes and the broadcasts, each delivery to the primary from the SoC-side
arrivals, and each TCM word from the codeword and the correction entries.

.. list-table:: Rules checked by the boundary model
   :header-rows: 1

   * - Area
     - Rule
   * - Egress
     - Each AW, W and AR leaves in handshake order with its payload, never
       before h + N, and exactly in h + N when it is at the head of its queue
       (a broadcast in h + N may withhold it). A valid stays high with a
       stable payload until accepted. A rolled-back entry never leaves. The
       first beat of a burst follows its AW.
   * - Core-side readies
     - A core-side ready is low only when its queue holds N + 1 entries or
       more.
   * - Replay
     - Each presentation is the oldest undelivered log entry and arrived at
       least a cycle earlier. A rollback presents the deliveries of
       k - C to k - 1 again, in order. An entry is presented in every cycle,
       other than a broadcast, in which it is the oldest undelivered one and
       arrived at least a cycle earlier. An uncorrectable entry is never
       presented, and it is found in every cycle in which its log would
       present it. In a broadcast cycle the entry before the rewind and the
       one after it both count. A SoC-side ready is low only with the log at
       the highest occupancy seen in the test.
   * - Checker inputs
     - Every AXI, TCM and interrupt presentation to the checker equals the
       primary's of two cycles earlier, apart from the bits that a test forces
       on one side.
   * - TCM
     - The request passes straight through. The data is the raw word, the
       corrected word on a hit of a correction entry, or a poisoned word on a
       hit of a poison entry. In k + 1 the primary gets the word of k - C. An
       error in a read that is not discarded is followed by a broadcast with
       C of at least 3. An entry is hit by requests up to cycle b + N - 1,
       where b is the broadcast that followed its report, and never from
       b + N + 1 on.
   * - Safe state
     - No new AW or AR is presented. A burst whose AW was presented ends with
       all-zero beats through WLAST. Nothing is presented to either channel.
       ``o_safe_state_req`` rises within two cycles of the egress going idle,
       or of the timeout, never earlier, and stays high.
   * - Reset
     - Readies and valids are low from the third edge of a reset, and nothing
       from before the reset appears on the egress or at the core.

Causing rollbacks
~~~~~~~~~~~~~~~~~

You cause every rollback from stimulus, so the test knows the broadcast cycle
and the distance in advance.

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Broadcast
   * - Checker state changed in its copy of primary cycle t
     - t + 3, C = 4
   * - Checker read address changed in its copy of primary cycle t
     - t + 4, C = 4
   * - One or two codeword bits flipped on a TCM read requested in cycle q
     - q + 3, C = 3
   * - Checker state changed in its copy of cycle k + 1 after a TCM rollback
     - k + 4, C = 8 (exactly N in Large)
   * - Read address changed in every cycle
     - Retries, then escalation

The random tests place faults at least 2N + 8 cycles apart and wait for each
rollback before the next fault, so that no random fault makes a retry or lands
on a restored state.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it does
   * - ``egress_sustained``
     - Sends 48 four-beat bursts with the egress always ready. Measures one
       beat per cycle at the core and on the egress and an added latency of
       exactly N for every beat, and checks that no core-side ready falls.
   * - ``egress_address_ahead``
     - Sends 24 AWs back to back ahead of their data and checks each AW at
       exactly h + N.
   * - ``egress_backpressure_rollbacks``
     - Random writes, reads and TCM reads under 30 % backpressure on every
       egress channel, with random rollbacks of 3 and 4.
   * - ``egress_stalled``
     - Holds the egress AW and W channels while the core sends a beat per
       cycle, reports the occupancy at which the ready falls, then releases
       the egress and checks that every beat leaves.
   * - ``replay_full_log_rollback_n``
     - Fills the R log until the SoC-side ready falls, takes one beat in cycle
       d, rolls back exactly N in cycle d + N and again during the replay,
       with a write beat per cycle across both rollbacks.
   * - ``replay_exactly_once``
     - Random R, B and interrupt traffic with seeded core readiness and random
       rollbacks. The responses and interrupts consumed in the committed
       execution must equal the SoC's, in order.
   * - ``tcm_single_flip``, ``tcm_double_flip``
     - Flip a data bit or two bits on one read, with another address
       requested in the broadcast cycle. The replayed read gets the corrected
       or poisoned word in both channels, and a read after the word is
       rewritten through the egress gets the new word.
   * - ``tcm_check_bit_flip``
     - Flips a check bit on one read. The primary gets the word as read, with
       no report, no rollback and no entry, and ``COUNT[2]`` reads 1.
   * - ``tcm_rollback_between_request_and_data``
     - Rolls back to the data cycle of a read after the word has changed in
       the TCM, and checks that the replayed cycle gets the original word.
   * - ``tcm_entry_expiry``
     - Steers the replay away from the flipped address, then reads it in
       k + N + 1 after a change behind the block and again after a write
       through the egress. Both reads get the new word.
   * - ``safe_state_write_burst``
     - Holds the egress W channel three beats into a 16-beat burst and
       escalates. The burst and the next one whose AW left end with zero
       beats through WLAST, and the write responses are taken.
   * - ``safe_state_read_burst``
     - Escalates during a 16-beat read burst on a slow R channel. The
       remaining beats are taken and dropped before the safe-state request.
   * - ``safe_state_timeout``
     - Withholds the write response after escalation, so the safe-state
       request comes from the timeout of 1024 cycles.
   * - ``reset_with_uncommitted_writes``
     - Resets the core domain under a beat per cycle of writes, then presents
       an AW, a W, an AR and a TCM read in cycle 0. The AW must leave in
       cycle N.
   * - ``test_commit_upsets``
     - Holds two write bursts of four beats and two reads behind a stalled
       egress, flips one or two bits of the AW or AR entry behind the
       presented one, or of the third W beat, and releases the egress. Every
       field class is hit: address, length, identifier, data of each lane,
       strobes, WLAST and the check bits of each codeword, and one beat gets
       single flips in two codewords. An uncorrectable strobe and WLAST
       codeword in the last beat must still end the burst. Two flips in the
       AW and the W beat that are being presented must change nothing on the
       egress.
   * - ``test_burst_length_upsets``
     - Lets two AWs leave and holds the first W beat, then flips the held
       length of the first burst: one length bit (two cases) or one check
       bit, which must leave the egress unchanged, and two check bits or two
       length bits, which escalate. Two flipped check bits leave the length
       read for the safe state's zero beats as the burst's own. Two flipped
       length bits (0 and 2) make it read 6 instead of 3, so the first burst
       must end with WLAST on its seventh beat, as the specification's
       limitation for an uncorrectable length says.
   * - ``test_replay_upsets``
     - Holds two R bursts of two beats, two B responses and three interrupts
       in their logs with the core not ready, flips one or two bits of the
       second entry of a log, and lets the core take them. Two last cases keep
       the core from taking anything for 60 cycles, one with the oldest B
       response uncorrectable and one with the second R beat uncorrectable.
   * - ``test_replay_upset_rewound``
     - Lets the core take the oldest of four R beats, flips two bits of it in
       the R log and rolls back over its delivery (C = 4, broadcast k). The
       rewound beat must never be presented again, and the safe state must
       begin in k + 2 or k + 3 with cause 6, whichever cycle the log takes as
       the first to present it.

Held-data upsets
~~~~~~~~~~~~~~~~

The held-data tests in ``test_held_data`` flip stored bits from outside, at
the storage and slot that the specification's boundary storage table gives,
while the entry is held and before it is presented. Each case starts from a
core reset with the same program. The boundary model expects the original
payload for a correctable flip. For an uncorrectable W beat it expects the
data as read with all strobes low and the burst's own WLAST, and it expects
an uncorrectable log entry never to be presented to either channel. A
correctable flip must leave the traffic as the model gives it, with no
rollback and no escalation. An uncorrectable one must start the safe state
two cycles after the finding, with ``STATUS`` giving cause 6. A commit entry
is found in the cycle after the entry ahead of it leaves, and a burst length
in the first cycle that holds the flip. A log entry is found in the first
cycle in which its log would present it, which is the cycle after the entry
ahead of it is delivered, or the cycle of the flip when it is the oldest
undelivered entry, whether the core is ready or not. An uncorrectable AW or
AR must never be presented, and an uncorrectable log entry never delivered.

The commit and replay unit tests flip the same storage at unit level, one
flip and then two in every field class of every structure, and compare each
egress transfer, each presentation and the held-data flag with the unit's
model in every cycle. Before each flip they check the stored entry against
their own encoders of the two codes, so a layout or code that differs from
the specification's storage table fails there. The two flips of a case always
fall in one codeword, and single flips in different codewords of one entry
are covered by the correction cases.

Presented entries
~~~~~~~~~~~~~~~~~

Every R, B, interrupt and coprocessor response presentation is decoded twice,
by the primary's decoder and, from the codeword that crosses the skew line, by
the checker's own. The tests in ``test_presented`` change what one side sees,
or make a held payload uncorrectable, and check the outcome at the ports.

A one-side fault is one data bit of a net in the specification's table of
presentation decoders, forced to its inverse for one cycle. The primary's
decoded payload and the correction net of the primary's decoder are forced in
the cycle t in which the primary takes the entry, and the correction net of
the checker's decoder in cycle t + 2, when the checker takes it. Each force is
applied 200 ps after the edge that begins the cycle, well before the channels
sample, and released 100 ps after the edge that ends it. The simulator
ignores a force on one element of a packed array, so an element such as
``link_rsp_data[0]`` is forced as its slice of the whole vector.

The channel core folds each R beat, B response and interrupt it takes into
its state list, so an entry that differs between the channels shows as a
state mismatch. The link
testbench does not use the response data, so ``test_presented`` adds the
same dependence: a response that the checker takes with other data than the
primary took two cycles earlier flips a trace bit of the checker's next
state. In both cases the state group of cycle t + 1 differs, and the
specification gives a broadcast in t + 4 with C = 4, which discards the
delivery of cycle t.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Test
     - Stimulus
     - Rule checked
   * - ``test_r_one_side``
     - Random traffic with 10 % egress backpressure. One rdata bit is forced
       after the primary's decoder (``replay_rdata``), then in the correction
       net of the primary's decoder, then in that of the checker's decoder,
       each on a later R delivery.
     - A one-side fault is reported by the comparator: a broadcast in t + 4
       with C = 4, the same R entry delivered again after it, no escalation,
       and the egress traffic and final state of the golden run.
   * - ``test_b_irq_one_side``
     - Random traffic with interrupts. One bid bit is forced after the
       primary's decoder (``replay_bid``), then in the correction net of the
       checker's B decoder, and one interrupt identifier bit in the
       correction net of the primary's decoder, then after it
       (``replay_irq_id``).
     - As above for B responses and interrupts.
   * - ``test_cop_one_side``
     - Port 0 traffic. One response bit is forced after the primary's
       decoder (``link_rsp_data[0]``), then in the correction net of the
       link's stream decoder, then in that of its replay-log decoder on the
       first delivery after a hub rollback that voids a delivered response,
       then in that of the checker's decoder.
     - As above for a coprocessor response, which is delivered again as the
       coprocessor sent it. The committed requests and responses of every
       port are each taken exactly once, in order.
   * - ``test_r_uncorrectable``
     - Random traffic. Two rdata bits of the R beat waiting behind the
       presented one are flipped in the R log.
     - An uncorrectable R beat is never presented to a core whose state
       depends on it, it is found in the first cycle in which the log would
       present it, and the safe state follows two cycles later with cause 6.
       The boundary model's safe-state rules then keep anything built after
       the finding off the egress.
   * - ``test_cop_response_double``
     - Two payload bits of the response two places behind the head of the
       response stream FIFO, flipped while the primary takes no response.
     - An uncorrectable response is never presented to either channel, as
       stored or as read, and the safe state follows with cause 6.
   * - ``test_cop_response_three_flips``
     - As above with three payload bits whose Hamming positions give a
       syndrome above 71, which names no position.
     - As above for an odd count that names no position.
   * - ``test_cop_request_three_flips``
     - The same kind of three flips in the request two places behind the
       head of the request stream FIFO, flipped while the coprocessor is
       busy.
     - An uncorrectable request, an odd count that names no position
       included, is never presented to the coprocessor, and the safe state
       follows with cause 6.
   * - ``test_r_skew_line``
     - Random traffic. In the cycle in which the checker takes an R beat,
       one data bit, one ``rresp`` bit, one check bit of lane 0 and then two
       data bits of lane 0 of the R codeword are flipped in
       ``u_lockstep.skew_d2_r``, one beat at a time.
     - A single flip in the skew line is corrected with no report. An
       uncorrectable codeword is presented to the checker as read, is not
       reported by the log, and is reported by the comparator with a
       broadcast in t + 4, C = 4, after which the egress traffic and final
       state are those of the golden run.
   * - ``test_cop_skew_line``
     - As above for the response codeword of port 0 (one payload bit, one
       check bit, then two payload bits).
     - As above for a coprocessor response, with every response taken
       exactly once in the committed execution.

The single flips of ``test_held_data`` check that a correctable entry is still
corrected on both sides with no report.

Held TCM words
~~~~~~~~~~~~~~

The TCM checker keeps a history of the words it delivered and two correction
entries, all as (72,64) codewords with three poison copies, and a held word is
decoded once for each channel. The tests in ``test_tcm`` whose names begin
with ``test_tcm_`` run the pseudo-core of the lockstep tests, which folds every
TCM word it takes into its state, so a word that differs between the channels
reaches the comparator and a wrong word in both reaches the egress. The
boundary model follows each stored codeword and its poison copies, mirrors
every flip the test makes, and predicts the word and poison flag of each
delivery, the ``COUNT[11]`` steps and any held-data finding.

An entry is flipped in the broadcast cycle k of its report, after it is
written and before the replayed read hits it in k + 1, and found by its
stored codeword in ``u_tcm.entry_code_r``. A history word is flipped in the
broadcast cycle of a rollback of C = 4 that an output fault in the data cycle
d of a read causes, in the slot that ``u_tcm.wptr_r`` gives for cycle d, and
the slot must hold the codeword the model expects before the flip.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Test
     - Stimulus
     - Rule checked
   * - ``test_tcm_held_upsets``
     - One flip each in a correction entry's codeword (a data bit, then a
       check bit), in a poison entry's codeword, in one poison copy of a
       poison entry and of a clean entry, and in a clean history word (a data
       bit, then a check bit).
     - Each word is delivered corrected, or poisoned where the copies vote
       high, in both channels, with no report beyond the rollback that made
       the entry and no escalation. ``COUNT[11]`` steps as the model counts
       the corrected singles the primary receives, and the egress and final
       state are those of the golden run.
   * - ``test_tcm_history_double``
     - Two data bits of a clean history word.
     - The replayed cycle k + 1 gets poison in both channels, and the safe
       state begins in k + 3 with ``STATUS`` giving cause 6.
   * - ``test_tcm_held_one_side``
     - Bit 6 of the ``correction`` net of ``u_tcm.u_held_dec`` forced in the
       cycle d = k + 2 in which the primary takes an entry's word, then that
       of ``u_chk_present.u_tcm_dec`` in d + 2, when the checker takes it.
     - A broadcast in d + 4 with C = 4 and no escalation, then the egress
       traffic and final state of the golden run.
   * - ``test_tcm_skew_line``
     - In the cycle the checker takes an entry's word, a data bit, a check
       bit and then two data bits of the TCM codeword are flipped in
       ``u_lockstep.skew_d2_r``.
     - A single flip is corrected with no report. Two flips give the checker
       the data as read with poison, which the comparator reports with a
       broadcast in d + 4, C = 4, and the log raises no held-data finding.

Forces run under the simulator only, as in ``test_presented``.

Cover points
~~~~~~~~~~~~

Each cover point is printed by the test named beside it, which fails if the
point is not reached.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - One write beat per cycle for 192 cycles with latency N
     - ``egress_sustained``
   * - Core-side ready falls with the egress stalled
     - ``egress_stalled``
   * - AW, W and AR entries squashed by a rollback
     - ``egress_backpressure_rollbacks``
   * - Write beat squashed in its cycle h + N by a rollback of N
     - ``replay_full_log_rollback_n``
   * - SoC-side R ready low with the log full
     - ``replay_full_log_rollback_n``
   * - Delivery rewound in the cycle it would have been freed
     - ``replay_full_log_rollback_n``
   * - R, B and interrupt deliveries presented again after a rollback
     - ``replay_exactly_once``
   * - Single and double TCM errors, each with C = 3
     - ``tcm_single_flip``, ``tcm_double_flip``
   * - Check-bit single in a live TCM read counted with no report
     - ``tcm_check_bit_flip``
   * - Word of cycle k - C presented in k + 1
     - ``tcm_rollback_between_request_and_data``
   * - Correction entry expired without a replayed read
     - ``tcm_entry_expiry``
   * - Zero-strobe completion of a begun burst in the safe state
     - ``safe_state_write_burst``
   * - Safe-state request after the egress goes idle, and after the timeout
     - ``safe_state_read_burst``, ``safe_state_timeout``
   * - Uncommitted writes dropped by a core reset
     - ``reset_with_uncommitted_writes``
   * - Single upset in data and check bits corrected, in each structure
     - ``test_commit_upsets``, ``test_burst_length_upsets``,
       ``test_replay_upsets``
   * - Uncorrectable held entry escalated with the held-data cause, in each
       structure
     - ``test_commit_upsets``, ``test_burst_length_upsets``,
       ``test_replay_upsets``
   * - Uncorrectable log entry found at the head of its log, with the core
       ready or not
     - ``test_replay_upsets``
   * - Single flip corrected in every field class of each commit structure
     - Commit unit test (``test_upset_single``)
   * - AW and AR held back for two flips in each field class
     - Commit unit test (``test_upset_double_address``)
   * - Presented entry unchanged after two flips in its stored copy
     - Commit unit test (``test_upset_double_address``)
   * - Uncorrectable W beat with WLAST counted from its burst length
     - Commit unit test (``test_upset_double_w``)
   * - Zero beats framed by corrected and by uncorrectable burst lengths
     - Commit unit test (``test_upset_burst_length``)
   * - Single flip corrected in every field class of each replay log
     - Replay unit test (``test_upset_correction``)
   * - Uncorrectable R, B and interrupt entries held back and found every
       cycle
     - Replay unit test (``test_upset_double``)
   * - Uncorrectable entry found in a held cycle and in a broadcast cycle
     - Replay unit test (``test_upset_double``)
   * - Upset after a decoder or stuck correction term on one side, rolled
       back and delivered again (R, B and interrupt, coprocessor response)
     - ``test_r_one_side``, ``test_b_irq_one_side``, ``test_cop_one_side``
   * - Skew-line upset of an R codeword and of a response codeword: single
       corrected, double reported by the comparator
     - ``test_r_skew_line``, ``test_cop_skew_line``
   * - Uncorrectable log entry found once a rollback rewinds it
     - ``test_replay_upset_rewound``
   * - Uncorrectable R beat never presented to a core that uses it
     - ``test_r_uncorrectable``
   * - Uncorrectable link payload never presented (two flips, three flips
       that name no position)
     - ``test_cop_response_double``, ``test_cop_response_three_flips``,
       ``test_cop_request_three_flips``
   * - Held TCM word upset in an entry's codeword or poison copies, or in a
       history word, corrected or poisoned
     - ``test_tcm_held_upsets``
   * - Uncorrectable history word with its poison voted low delivered
       poisoned and escalated
     - ``test_tcm_history_double``
   * - Held TCM word decoder with a stuck correction term on one side,
       rolled back
     - ``test_tcm_held_one_side``
   * - Skew-line upset of a held TCM codeword: single corrected, double
       reported
     - ``test_tcm_skew_line``

Running and debugging
~~~~~~~~~~~~~~~~~~~~~

``make test`` runs each test module in both builds. Each test prints its
progress and stops with a watchdog error if it runs past its cycle limit. A
model mismatch is reported as the cycle, the rule, the expected value and the
value seen. If you set ``PML_TRACE=1`` in the environment, the testbench also
prints one line per cycle with the broadcasts, stalls, handshakes on both
sides and the TCM traffic.

The seeds are fixed at the top of each test module. To try another seed,
change it there. The tests whose failures are open are in the known-issues
list with their reasons.
