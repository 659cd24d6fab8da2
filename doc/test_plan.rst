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
     - One channel loads its restore with one bit flipped.
   * - Retired-word upset
     - One channel computes a wrong value at one program point, on the first
       pass and on every replay, as a flipped word already in the register
       file would make it.
   * - TCM upset
     - One or two codeword bits flip on the next TCM read.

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
   * - Stalls
     - ``o_pri_stall`` low, ``o_chk_stall`` high only in cycles 0 and 1 and
       in k + 1 and k + 2 after each broadcast, both high from the cycle after
       an escalation.
   * - Read data
     - Every register and control-register read equal to the model's value at
       the start of the cycle, in both channels.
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
block. For each rollback the model counts the registers that are read back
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
       error (C = 3) whose restore is flipped names the cycle before the
       snapshot, which is a rollback of exactly 8 = N in Large and an
       escalation in Small.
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
     - A wrong restore in either channel names the cycle before the snapshot,
       C = 9 escalates, the block stalls from the next cycle, and ``STATUS``
       gives the distance cause.
   * - ``test_lockstep``
     - ``test_retry_limit``
     - A value that is wrong on every replay, in either channel, gives exactly
       ``RETRY_LIMIT`` + 1 rollbacks five cycles apart and then escalates, with
       ``STATUS`` giving the retry cause.
   * - ``test_lockstep``
     - ``test_checker_skew``
     - After each of a dozen rollbacks the checker is stalled in k + 1 and
       k + 2 only, and its state in k + 3 is the primary's of k + 1.
   * - ``test_reset``
     - ``test_reset_mid_traffic``
     - Core-domain resets during an egress write burst, two cycles into a
       replay, and right after a core-side AW handshake. From the first cycle
       after the first edge of reset until cycle 0, every valid and ready the
       block drives is low and both stalls are high. The run after the last
       reset ends equal to the golden run, so nothing from before a reset
       reached the egress or the core.
   * - ``test_reset``
     - ``test_access_in_first_cycle``
     - AW, W and AR handshakes, a register, control-register or TCM access,
       an interrupt arrival and an APB read of ``ID``, all in cycle 0, are
       taken in that cycle.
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
   * - Control-register write refused by the throttle, and in a broadcast
       cycle
     - ``test_no_error_free_stalls``, ``test_csr_write_in_broadcast_cycle``
   * - Reset with an open egress burst, in a replay, with uncommitted writes
     - ``test_reset_mid_traffic``
   * - Access on each port in cycle 0
     - ``test_access_in_first_cycle``

Rollbacks of C = 1 and C = 2 and the checker's distance of 0 come only from
the coprocessor links, which are not built in this release, so no test reaches
them yet.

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
