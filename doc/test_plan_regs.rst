Register and error management tests
-----------------------------------

The register tests check the error management unit and the APB4 register
block at the ports of both builds: the register map and its reset values, the
detector counters, the error log, the interrupt, escalation as software sees
it, and the latent-fault self-tests. They run on the top-level testbench
described above, with both channel models, the SoC agents and the reference
model, and add an APB4 host. Every expected value comes from the interface
specification or from the reference model, never from the block.

Testbench
~~~~~~~~~

The APB4 host is the cocotbext-apb host on the ``i_apb_`` and ``o_apb_``
ports. A watcher takes ``o_apb_prdata``, ``o_apb_pslverr`` and the number of
wait states in the middle of each access phase, so every access is checked
for PSLVERR and for no wait state, including the ones that must be refused.
An ordinary access takes three cycles: setup, access and one idle cycle. When
a test needs an access phase in an exact cycle, it queues the access in the
middle of the cycle two before.

You cause every fault as in the other top-level tests, so the broadcast cycle
k and the distance are known in advance. The expected step of each counter is
the number of detector reports of that kind that the reference model saw. The
expected report bits and comparator groups of a log entry are those of the
reports in the report cycle r = k - 1. The expected TCM syndrome is computed
by the testbench's own (72,64) code from the codeword that was read.
``o_irq`` and ``o_safe_state_req`` are sampled in every cycle.

Where the interface specification leaves room, the tests check the reading
given here.

.. list-table:: Readings of the specification
   :header-rows: 1
   :widths: 22 78

   * - Point
     - Reading the tests check
   * - Unlisted bits
     - Bits outside a register's fields read as zero and ignore writes.
   * - Counters
     - Every detector report counts, also one that the coordinator drops
       because it names a discarded cycle. A state-list upset that is still
       present in the broadcast cycle therefore counts two state reports.
   * - TCM check-bit singles
     - A live TCM read whose only error is in a check bit counts in
       ``COUNT[2]`` with no report. One whose request is discarded or
       stalled, or hits a correction entry, is accepted counted or not.
   * - Log report bits
     - Bit 21 is set for every TCM report and bit 22 as well for a double
       error. A report cycle without a TCM report sets neither, whatever
       ``i_tcm_rdata`` carries in a cycle with no request.
   * - Log TCM fields
     - The word address and syndrome are checked in entries with a TCM report
       only. The log data after reset is not checked, because no reset value
       is given.
   * - Cycle stamp
     - An entry's stamp may lie from r - 4 to r + 5, because the count may
       start at the release of reset. Successive rollback entries must differ
       by exactly the distance between their broadcasts, and an escalation
       entry by that distance or one less.
   * - Interrupt events
     - The rollback event is in the broadcast cycle k, so ``o_irq`` with bit 0
       enabled rises in k + 1. A clearing write in k or earlier leaves bit 0
       set and one in k + 1 or later clears it. The escalation event is the
       cycle before ``o_irq`` rises with bit 1 enabled, and it must be the
       report cycle or the next.
   * - Safe-state timeout
     - With the egress held, ``o_safe_state_req`` rises exactly
       ``SAFE_TIMEOUT`` cycles after the escalation event.
   * - Self-test rate
     - Over a span of cycles, the self-test count steps by the span divided by
       the period, give or take one. The span starts a few periods after the
       period is written, because the delay to the first self-test is not
       given.
   * - Counter events
     - A detector report is an event of its report cycle r, and a rollback
       an event of its broadcast cycle k = r + 1.
   * - Covered-state counters
     - ``COUNT[9]`` and ``COUNT[10]`` step once in a cycle whatever the
       number of singles that channel found in it. A read single and the
       repair of the same word count once, in the cycle of the read check.
   * - Covered-state log fields
     - Bits [18:12] are checked in every entry. Bits [14:12] read 0 in an
       entry without a double, and bit 15 is set only with bit 16.
   * - Covered-state doubles
     - A double is not a report, so the escalation entry of a double alone
       has bits 18 and 17 clear. The safe state begins in the cycle after the
       check that finds the double: the cycle after the flip for a tag, two
       cycles after the read for a word. A double found by the re-strobe
       check may show its stall from the re-strobe cycle on.
   * - Scrubber timing
     - The first scrub read may fall in cycle 0 or one interval later, so
       ``SCRUB_PROGRESS`` reads 0 or 1 right after reset. A new interval may
       wait for the running count to end, so the steps are checked from the
       first step seen after the write, against one fixed phase.
   * - Latent faults under faults
     - A comparator self-test whose flipped bit holds an injected mismatch in
       the cycle it is compared cannot see its flip, which counts as a latent
       fault. The self-test schedule is not visible at the ports, so under
       faults a latent fault is expected exactly when its event, the cycle
       before ``o_irq`` rises, is the report cycle of an injected output
       mismatch. In one-bit groups such as the interrupt acknowledge this
       happens about once in 64 faults.

Tests
~~~~~

The tests are in the module ``test_regs``. Each runs on a fixed seed and ends
by running the channel program to its end, so the golden run also checks that
register traffic left the channels' work unchanged.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it does
   * - ``test_reset_values``
     - Reads every register after the power-up reset, after a reset in the
       safe state with every writable register changed and the log, counters,
       ``STATUS`` and ``IRQ_STATUS`` set, and after a reset under traffic.
       After each reset a write, its read-back and an ``ID`` read run back to
       back from the first cycle out of reset. One reset sets up the first
       access in cycle 0, the others in the cycle before, when the units have
       left reset and the port is still held quiet. A last reset has a write
       presented all through it, which must wait and be taken in cycle 0.
   * - ``test_access_errors``
     - Reads and writes 20 unmapped offsets, among them aliases of writable
       registers above 0x400, and writes ones and zeros to every read-only
       register. Each access must get PSLVERR, and no register may change,
       with the log, counters and ``IRQ_STATUS`` set by a rollback. Then
       walks byte strobes over every writable register and the
       write-one-to-clear ``IRQ_STATUS``.
   * - ``test_comparator_rollback``
     - Five rollbacks of C = 4 from state-list and output upsets in both
       channels, under 10 % backpressure and random SoC interrupts. After
       each it checks all nine counters, ``LOG_STATUS``, the new entry,
       ``IRQ_STATUS``, ``o_irq`` against every ``IRQ_ENABLE`` setting and
       write-one-to-clear. A second error during a replay then makes a retry,
       and ``STATUS`` must show a retry count of 1 right after it and 0 once
       N + 1 cycles pass.
   * - ``test_irq_clear_same_cycle``
     - Places a clearing write of ``IRQ_STATUS`` bit 0 in k - 2, k - 1, k,
       k + 1 and k + 2 around a rollback, and checks the bit, ``o_irq`` and
       the cycle in which ``o_irq`` rises.
   * - ``test_tcm_flip``
     - Flips data bit 17, data bits 3 and 40, data bit 0, and check bits 70
       and 71 on the next TCM read. Each must roll back with C = 3, step the
       single or the double counter, and log the word address and the
       syndrome. Check bit 66 and check bit 71 flipped alone must step
       ``COUNT[2]`` by one, with no rollback, no log entry and no other
       counter moving.
   * - ``test_escalation``
     - A wrong ALU result at one program point escalates after three
       rollbacks at the default retry limit, and after one with ``CONTROL``
       at 0. ``STATUS`` (safe state, request, cause 2), ``IRQ_STATUS``,
       ``o_irq``, the counters and every log entry are checked. Two more
       runs clear ``IRQ_STATUS`` bit 1 in the escalation event cycle and in
       the cycle after. Last, with ``SAFE_TIMEOUT`` at 48 and the egress held
       with a request presented, repeated checker faults escalate and the
       safe-state request must come from the timeout.
   * - ``test_log_wrap``
     - Ten rollbacks of mixed causes: comparator state and output groups in
       both channels and two TCM single errors. ``LOG_STATUS`` is read after
       each, then all eight entries in a scrambled ``LOG_INDEX`` order. Each
       slot must hold the newest rollback of its index.
   * - ``test_selftest``
     - Periods of 4 and 16 under traffic, with no rollback, no latent fault
       and no other counter moving. Four faults (an output, a TCM single
       error, a checker state and a checker AXI output) while the self-tests
       run must be handled as usual. The period is then lowered from 16 to 4
       about ten cycles after a self-test, and a period of 0 stops them.
   * - ``test_scrub_registers``
     - Reads ``SCRUB_PROGRESS`` and ``SCRUB_INTERVAL`` (256) after reset,
       then ``SCRUB_PROGRESS`` back to back at intervals of 1, 0 and 3. At 1
       the position (sweeps times 96 plus the index) must step once a cycle
       through word 95 and on to word 0 of the second sweep. At 0 it must
       not move for 300 cycles, and at 3 every read must fit one step every
       third cycle.
   * - ``test_store_counts_clear``
     - Counts one primary and one checker register-file single and one held
       AW single, then writes ``COUNT_CLEAR`` with bits [9:0], zero data,
       byte 1 masked and no strobe, which must leave ``COUNT[9]`` to
       ``COUNT[12]`` alone, and with bits 10 to 13 one at a time, each of
       which must clear its own counter only.
   * - ``test_store_double``
     - Places a double in a primary register-file word and a primary
       control-file word that are then read, in a checker control-file word
       that the scrubber then reads, in a primary ring tag, in the checker's
       sparse-buffer tag, and in the checker snapshot that a rollback
       restores, one per reset. ``STATUS`` must show cause 7, ``COUNT[6]``
       must read 1, and the escalation's entry must have bit 16, bit 15 for
       the checker and the structure in [14:12].
   * - ``test_header``
     - Reads ``sw/pml_regs.h`` and evaluates its macros. Every register
       offset, the offset and clearing bit of every counter, cause 7, the
       ``ID`` value, the channel, suspect and flag fields of ``STATUS``,
       the fields of ``SCRUB_PROGRESS``, the log entry's suspect and odd
       channel and its covered-state fields must be given.

The module ``test_counters`` checks the clearable counters and the unread
log, and the module ``test_selftest`` the comparator self-test sweep. They
use the same testbench, except that ``test_sweep_idle`` holds every channel
at one constant state with no traffic, so that a whole sweep (65,536 cycles
in Small and 131,072 in Large at a period of 4) runs in one or two minutes.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it does
   * - ``test_count_clear``
     - Reads ``COUNT_CLEAR``, ``LOG_UNREAD``, ``LOG_LOST`` and the
       ``LOG_DATA1`` and ``LOG_DATA2`` copy after reset. Writes to
       ``COUNT_CLEAR`` with zero data and with the strobe of the data's byte
       low must change nothing, and a set bit clears its counter alone. Then
       the clearing write of ``COUNT[1]`` and ``COUNT[5]`` is placed from
       r - 1 to r + 3 around an output report in r and its broadcast in
       r + 1. Each counter must read 1 when its event falls in w - 1 or later
       and 0 when it falls in w - 2 or earlier.
   * - ``test_count_clear_self_tests``
     - Writes a period of 2, which acts as 4, so self-tests end in two fixed
       cycles of every eight. The test finds them from nine reads of
       ``COUNT[8]``, which fails if the period is not stretched, then clears
       the counter once with a self-test ending in w - 1, which must leave 1,
       and once with one ending in w - 2, which must leave 0.
   * - ``test_log_unread_and_lost``
     - Ten rollbacks with no read give ``LOG_UNREAD`` and ``LOG_LOST`` after
       each (two entries lost). Reads entry 2, then ``LOG_DATA1`` and
       ``LOG_DATA2`` with ``LOG_INDEX`` moved, which must still show entry 2.
       Overwrites the read entry 2 without a loss, reads entry 3 with its
       setup phase in the broadcast cycle that overwrites it (old entry
       returned, no loss, new flag set), and reads entry 6 in the cycle
       that overwrites unread entry 4 (one loss). Then drains the log from
       the next index as software would, clears ``LOG_LOST`` through bit 9
       and checks what a reset clears.
   * - ``test_store_singles``
     - Deposits one flipped data bit into register-file and control-file
       words of both channels that the core then reads once. Each must roll
       back with C = 2 (primary) or C = 4 (checker), return the raw word in
       the read cycle and the right one in the replay, leave the stored word
       repaired, step ``COUNT[9]`` or ``COUNT[10]`` by one and log bit 18 or
       17. A tag bit of an idle ring and sparse-buffer entry of each channel
       must do the same. A flipped check bit of a word that is read, or of a
       tag codeword, must leave the word repaired or the tag corrected and
       step the count, with no rollback and no log entry, and so must an
       unread word that the scrubber repairs.
   * - ``test_held_singles``
     - A single in a held AW, W and AR entry waiting at a stalled egress,
       and in a logged R beat, must step ``COUNT[11]`` by one when the
       entry leaves, with no rollback.
   * - ``test_link_single``
     - A payload single in the response stream FIFO of port 0 must step
       ``COUNT[12]`` by one once the primary takes the response.
   * - ``test_sweep_idle``
     - Runs 32 times ``STATE_W`` periods at a period of 4 with idle channels,
       which is 16 times ``STATE_W`` comparator self-tests, one sweep over
       every bit of every group in both trees. No latent fault, rollback,
       stall, interrupt or log entry may appear, ``STATUS`` must hold only
       the roles of the default mode, which the mode inputs tied to zero
       select, and the self-test count must follow the period.
   * - ``test_sweep_under_traffic``
     - A 32nd of a sweep at a period of 4 under traffic, backpressure
       and SoC interrupts, with a fault every 150 to 300 cycles taken in turn
       from the list of ``test_selftest_under_faults``. Every fault must roll
       back alone, and no latent fault may appear other than the ones the
       reading above allows. With ``PML_LONG=1`` in the
       environment it runs a whole sweep, which takes about 10 minutes in
       Small and 16 in Large, so ``TEST_TIMEOUT`` must be raised.
   * - ``test_selftest_under_faults``
     - Periods of 2 (acting as 4) and 5 under traffic, backpressure and SoC
       interrupts, with eleven faults each: state and output groups of both
       channels and TCM data-bit single errors. Every fault must roll back
       alone with its distance (4, or 3 for the TCM), the counters must step
       by the reference model's reports, the self-test count must follow the
       period, and no latent fault may appear other than the ones the reading
       above allows. After ``SELFTEST_PERIOD`` is cleared the count may step
       for four more cycles and then not at all.

Cover points
~~~~~~~~~~~~

Each cover point is printed by its test, which fails if the point is not
reached.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - Access phases in cycles 0 and 1 after reset
     - ``test_reset_values``
   * - Write presented through a reset, taken in cycle 0
     - ``test_reset_values``
   * - PSLVERR on unmapped reads and writes and on read-only writes
     - ``test_access_errors``
   * - Comparator state and output rollbacks of both channels logged
     - ``test_comparator_rollback``
   * - ``STATUS`` read during a retry
     - ``test_comparator_rollback``
   * - Clearing write in the broadcast cycle
     - ``test_irq_clear_same_cycle``
   * - TCM data-bit and double errors logged with C = 3, check-bit singles
       counted with no rollback
     - ``test_tcm_flip``
   * - Escalations by the retry limit at 2 and at 0
     - ``test_escalation``
   * - Clearing write in the escalation event cycle
     - ``test_escalation``
   * - Safe-state request from a ``SAFE_TIMEOUT``
     - ``test_escalation``
   * - Log written past eight entries, next index wrapped
     - ``test_log_wrap``
   * - Rollbacks while self-tests run
     - ``test_selftest``
   * - ``SELFTEST_PERIOD`` lowered between two self-tests
     - ``test_selftest``
   * - Reads and idle cycles with data on the bus, for every writable register
     - ``test_stray_bus_values``
   * - Clearing write in the cycle a counter steps, for a report and for a rollback
     - ``test_count_clear``
   * - Log overwritten past eight unread entries, ``LOG_LOST`` stepping
     - ``test_log_unread_and_lost``
   * - ``LOG_DATA0`` read in the cycle its entry, and another entry, is written
     - ``test_log_unread_and_lost``
   * - Clearing write in the cycle after a self-test ends, and two cycles
       after
     - ``test_count_clear_self_tests``
   * - Every compare bit flipped in both trees by one comparator self-test
       sweep
     - ``test_sweep_idle``
   * - Rollbacks of every fault kind while self-tests run at a short period
     - ``test_selftest_under_faults``
   * - Covered-state singles of both channels counted: word reads, check
       bits, tags and scrub reads
     - ``test_store_singles``
   * - Held-data singles counted as their AW, W, AR and R entries leave
     - ``test_held_singles``
   * - Link response single counted as the primary takes the response
     - ``test_link_single``
   * - Escalation with cause 7 from every structure, in either channel
     - ``test_store_double``
   * - ``SCRUB_PROGRESS`` through word 95 and back to word 0 with one sweep
       counted
     - ``test_scrub_registers``

Limits
~~~~~~

- The latent-fault counter and ``IRQ_STATUS`` bit 2 are only checked to stay
  at zero, apart from the self-tests that an injected mismatch hides. A
  latent fault of a broken compare tree or decoder cannot be made from the
  ports.
- Counter saturation at 0xFFFFFFFF is not reached at the top level. The unit
  test of the error management unit reaches it by loading the counters close
  to it.
- Link reports are checked only to stay at zero here. The link tests cover
  them. Escalation causes other than the retry limit are checked through
  ``STATUS`` by the lockstep tests.
- ``i_apb_pprot`` is held at zero, since the specification gives it no
  meaning.
- The registers of voting mode (``DEGRADATION``, ``COUNT[13]`` to
  ``COUNT[18]``, ``STATUS`` [2], the log entry's bits [7:2] and
  ``LOG_DATA3`` [28:24]) are checked at zero here, where no test runs the
  third channel, and against the reference model by ``test_voting``. The
  reset value of ``STATUS`` is that of the mode's roles.
- The covered-state tests run on the scripted core of the boundary tests,
  which writes and reads registers on its program steps and takes no
  notice of the read data, so no comparator report follows an upset read.
  Snapshot singles (the re-strobe), held B and interrupt singles and a
  clearing write placed on the cycle a new counter steps are not covered
  here.
- Double TCM errors are placed only on reads whose word the program does not
  read again. The golden run treats a word that once read as a double error
  as poisoned for the rest of the run, so a later clean read of it would show
  as a false mismatch.

Running
~~~~~~~

``make job JOB=top/large/test_regs`` runs the module in the Large build (use
``top/small/test_regs`` for the Small one), and ``FILTER=test_selftest`` runs
one test. A failed check prints the cycle, the rule, the expected value and
the value seen, and the test goes on so that one run shows every difference.
