Coprocessor link tests
======================

The link tests drive every coprocessor port of the top level from both ends.
On the port side, each port has a coprocessor model in the port's 250 MHz
clock. It is pipelined and deterministic: each response is a function of its
request and of an accumulator over every request taken before, so a response
that is computed again after a rollback comes out the same. The model keeps a
snapshot of its state at the start of every port cycle. On
``o_cop_rollback_valid`` with a distance D it restores the snapshot of D cycles
earlier, and it can roll back on its own by driving ``i_cop_rollback_valid``.
It can be busy on the request side and slow on the response side.

On the core side, the channel model does not drive the coprocessor ports, so
the tests drive ``i_pri_cop_*`` themselves and give the checker the same
values two cycles later, as the comparator requires. The core-side state of
each port (requests accepted, responses delivered, a request held) is
snapshotted every core cycle and restored on a broadcast, as it would be if it
were in the core's state list. Both agents keep a record of every handshake,
and a rollback removes the handshakes that it discards, which leaves the
committed execution of each side.

Running the tests
-----------------

The tests are in ``dv/tests/test_links.py`` and run on both builds with fixed
seeds. You run one build with::

    make job JOB=top/large/test_links

Each test prints its progress and its measurements, and the environment's
cycle budget acts as the watchdog. A full run takes under ten seconds of
simulation per build.

Checks
------

Every test ends with the same checks on every port, once all traffic has been
answered:

- The primary's committed requests are the request stream in order, with no
  gap and no repeat.
- The coprocessor's committed requests equal the primary's, in order.
- The primary's committed responses equal the coprocessor's committed
  responses, in order.
- Whenever the primary is presented a response, the checker is presented the
  same valid and data two cycles later, and the same request ready.
- The reference model of the environment reports no other mismatch. Its
  broadcasts caused by link reports are expected by the test instead, and
  its comparison of response data under a low valid is left to
  ``test_link_checker_inputs``, so that it is reported once.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the common ones
   * - ``test_link_traffic``
     - 120 requests per port with random readies on both sides, a busy and
       slow coprocessor
     - No broadcast without a fault
   * - ``test_link_checker_inputs``
     - 60 requests per port as above
     - The checker's response data equals the primary's of two cycles
       earlier in every cycle, whatever the valid
   * - ``test_link_hub_rollback``
     - Six state-list flips in the primary with requests in flight to a
       coprocessor of 6 cycles latency. In Large, a TCM single error followed
       by a restore flip that leaves the check bits unchanged gives C = 3 and
       then, from the state group, C = N.
     - The broadcast the specification gives and no second one. A coprocessor
       that had taken a voided request is commanded to roll back. The command
       and the reopening of the link come within 8 port cycles of the
       broadcast.
   * - ``test_link_cop_rollback_reach``
     - The coprocessor rolls back by the full reach (4 port cycles in Large, 2
       in Small) exactly the reach after a response handshake, so the
       rollback voids that response
     - If the primary consumed the response, exactly one hub rollback with C
       at most N that discards the consumption
   * - ``test_link_crossing_rollbacks``
     - A state-list flip, and a coprocessor rollback placed from 3 port cycles
       before to 3 port cycles after the expected broadcast
     - The expected broadcast is seen, and the block never escalates
   * - ``test_link_port_reset``
     - Reset of port 0 alone for 30 core cycles, with requests outstanding and
       the primary presenting a request throughout
     - The hub accepts no request on the port during its reset. Every
       outstanding request is answered, by a late real response or by one
       whose data is all ones. The request held at the release is accepted
       and answered by the freshly reset coprocessor. The other port keeps
       running.
   * - ``test_link_core_reset``
     - Core-domain reset with responses pending in the coprocessors, and a
       request presented on every port in cycle 0
     - The port side presents no request after its synchronizer (3 port
       edges) until cycle 0. Every response pending at the reset is taken
       and dropped before the first new request. The cycle-0 request is
       accepted and answered in order.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where it is printed
   * - A hub rollback voids a request that the coprocessor had already taken
     - ``test_link_hub_rollback``, ``test_link_cop_rollback_reach``
   * - A coprocessor rollback voids a response that the primary has consumed
     - ``test_link_cop_rollback_reach``
   * - A hub rollback and a coprocessor rollback within 3 port cycles
     - ``test_link_crossing_rollbacks``
   * - Outstanding requests answered with all ones
     - ``test_link_port_reset``
   * - A request in the first cycle after each reset
     - ``test_link_port_reset``, ``test_link_core_reset``
   * - A single upset corrected in every field class of every link store
     - link unit test, ``check_bits_single_upsets``
   * - A double upset in every field class of every link store, held back
       and reported
     - link unit test, ``check_bits_double_upsets``
   * - Three flipped payload bits that name no position, in every link store
       of payloads, held back and reported
     - link unit test, ``check_bits_odd_upsets``
   * - The hub waits for the answer to its cut, checked cycle by cycle
     - link unit test, ``cut_wait_timing``
   * - The hub's asking cut waits for room in a full request cut FIFO with no
       other cut open (Large), checked cycle by cycle
     - link unit test, ``cut_wait_full_cut_fifo``
   * - A port held in reset with its clock stopped leaves the link down
     - link unit test, ``port_clock_stopped_in_reset``
   * - Link entry upsets: single corrected, double escalated with the
       held-data cause
     - ``test_link_request_fifo``, ``test_link_response_fifo``,
       ``test_link_cut_fifo``, ``test_link_answer_fifo``,
       ``test_link_hub_log``, ``test_link_port_log``

Note that in Small the response guard and the crossing take longer than the
reach of 2 port cycles, so the primary has not consumed the voided response
when the report arrives, and the second cover point is reached in Large only.

Check bits and cut wait
-----------------------

The link unit test flips stored bits from outside, at the storage that the
specification's link storage table gives. A FIFO entry is flipped in the
falling edge after its write, before the consumer can see it, and a
replay-log entry in the cycle before its side presents it again, so that the
flip reaches the presentation register. The test first checks every fresh
FIFO entry against its own SECDED model, and flips only entries that its
model finds clean. Three flipped bits are drawn again until the model finds
that they name no position.

In every check-bit test, each payload presented on either side is decoded by
the model from the raw codeword (``o_rsp_word`` on the hub side, the port
end's ``o_deliver_word`` on the port side). The presented data must equal the
model's decode, and no presented codeword may be one that the model finds
uncorrectable.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``check_bits_single_upsets``
     - Hub and coprocessor rollbacks as in ``crossing_rollbacks``, with one
       flipped bit in 40% of the entries written or waiting, taking the field
       classes (payload, payload check bits, header, header check bits, cut,
       cut check bits) in turn
     - The core and coprocessor models see every payload unchanged and in
       order, ``o_data_fault`` never rises, every presented payload matches
       the model, and every field class of every store was hit
   * - ``check_bits_double_upsets``
     - One case per field class of every store, with two flipped bits in one
       entry
     - ``o_data_fault`` rises, the FIFO never pops the entry, no
       uncorrectable payload is presented, and the consumer is presented
       nothing more until the safe state takes the link down. A replay-log
       entry flipped in core cycle t raises the fault at the start of cycle
       t + 2 on the hub side. On the port side, an entry flipped in port cycle
       p is checked at the end of p, found in p + 1, and the fault rises two
       or three core edges after the end of p + 1.
   * - ``check_bits_odd_upsets``
     - As above, with three flipped payload bits that name no position, in
       the request FIFO, the port's replay log, the response FIFO and the
       hub's replay log
     - As above. In particular the coprocessor never receives the request
       and the primary is never presented the response.
   * - ``cut_wait_timing``
     - Hub rollbacks with requests in flight, as in ``hub_rollback_in_flight``,
       then the safe state while a cut waits
     - Every broadcast that voids a sent request writes an asking cut at its
       end. In every core cycle ``o_cut_wait`` equals whether the hub side is
       up and more asking cuts have been written than answers applied, where
       an answer written at a port edge is applied in the core cycle that the
       second core edge after it begins.
   * - ``cut_wait_full_cut_fifo``
     - At eight phases of the two clocks, the coprocessor rolls back on its
       own over its last two responses (Large) or its last one (Small), and
       the port clock is stopped once its asking cuts are written. The hub's
       answers then fill the request cut FIFO (2 slots) in Large and half of
       it in Small. Hub rollbacks, newest request first, then leave an asking
       cut waiting for room: in Large with no other cut open, in Small behind
       an open one. After 20 core cycles the port clock runs again.
     - In every core cycle ``o_cut_wait`` follows the specification's rule:
       high from the cycle after each broadcast that voids a request the hub
       has sent and not yet voided, whether its cut is written or waiting,
       up to and including the cycle that applies the answer to the last
       written asking cut, and low while the hub side is down. Answers are
       placed as in ``cut_wait_timing``, and exactly the planned broadcasts
       void a request.

Note that in Small the asking cut can wait for room only behind an open cut
of its own, because the coprocessor's reach of 2 port cycles allows one
answer in the FIFO at a time. A cut wait that ignores a waiting cut is
therefore caught in Large only.

A deliberate test bug was run to show that ``cut_wait_full_cut_fifo`` catches
a cut wait that ignores a waiting cut. In a copy of ``rtl/`` and ``dv/``, one
line of ``rtl/xdom/pml_xdom_end.sv`` was changed from
``held_nxt = (unanswered_nxt != '0) | (pend_nxt & pend_asks_nxt);`` to
``held_nxt = (unanswered_nxt != '0);``, and the test was run on the copy
with::

    make -f Makefile SRC=<copy> BUILD=<folder> \
        <folder>/test/unit/xdom/test_pml_xdom/large/rc FILTER=cut_wait_full_cut_fifo

It failed in Large with ``cut wait 0 at 100000.0 ps, 1 expected``, the first
cycle after the broadcast, and passed in Small, as expected above. On the
unchanged source it passes in both builds.

At the top level, the module ``test_held_data`` flips the link storage of
port 0 in the same way, on the testbench of the link tests. Each test first
makes single flips, each followed by the usual checks of the committed
traffic on every port and by a check that no rollback and no escalation
followed, and ends with one uncorrectable flip. The reference model is told
to expect the escalation only after that flip, and ``STATUS`` must then show
cause 6.

.. list-table::
   :header-rows: 1

   * - Test
     - How an entry is held and flipped
   * - ``test_link_request_fifo``
     - The coprocessor stops taking requests until the request stream FIFO
       holds four entries, and the entry two behind the head is flipped in
       its payload, payload check bits, header and header check bits, then
       in two payload bits. The coprocessor must never take the bad request.
   * - ``test_link_response_fifo``
     - The primary stops taking responses, and the response stream FIFO is
       flipped in the same way, ending with two header bits. The primary
       must never take the bad response.
   * - ``test_link_cut_fifo``
     - With the port clock at 10 MHz, the hub is rolled back to the cycle in
       which it accepted a request, and its cut is
       flipped in the request cut FIFO at the end of the broadcast cycle, in
       ``last``, ``answers`` and a check bit, then in two bits of ``last``.
   * - ``test_link_answer_fifo``
     - As above, but the port's answer is flipped in the response cut FIFO
       in the first core cycle that holds it, before the hub can apply it.
   * - ``test_link_hub_log``
     - With the port clock at 10 MHz, the hub is rolled back to the cycle in
       which it delivered a response, and the response is
       flipped in the hub's replay log at the end of the broadcast cycle,
       once in the payload, once in the check bits and once in two payload
       bits. The response is next to present from k + 1, so the safe state
       must begin in k + 2 or k + 3.
   * - ``test_link_port_log``
     - The coprocessor rolls back by one port cycle right after it takes a
       request, and the request is flipped in the port's replay log once the
       port side has moved it back, with the primary taking no response
       meanwhile so that no consumed response is voided.

Clock phases and port frequencies
---------------------------------

The module ``test_link_phases`` times cross-domain rollbacks at many phases of
the port clock against the core clock, with the port clock at 250, 240 and
260 MHz (periods of 4,000, 4,167 and 3,846 ps). It runs on the testbench of
the link tests, with one test per kind of rollback and frequency, such as
``test_link_crossing_phases_240``. Before each rollback the test delays one
low phase of the port clock so that the rollback starts at the planned phase,
and afterwards it checks the phase that it measured against the plan. Every
rollback must complete within 8 cycles of the port clock in use.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and phases
     - Time measured
   * - ``test_link_hub_phases_<MHz>``
     - A state-list flip in the primary with requests in flight, both cut
       pointers resolving late. The first port edge after the start of the
       broadcast cycle comes i/16 of a port cycle later, for i from 0 to 15.
       Each phase is tried up to six times, until the coprocessor has taken
       a voided request.
     - From the start of the broadcast cycle until the hub presents on the
       port again (request ready or response valid)
   * - ``test_link_crossing_phases_<MHz>``
     - A coprocessor rollback at the full reach after a response handshake,
       and a state-list flip injected 0 to 8 core cycles after the handshake
       is seen, both cut pointers resolving late. The port edge that starts
       the coprocessor rollback comes i/16 of a core cycle before a core
       edge, for i from 0 to 15.
     - From the start of the coprocessor rollback until the port stops
       holding for the answer, and from the start of each broadcast that
       sent an asking cut until the hub stops holding, the broadcast of the
       hub's link report included
   * - ``test_link_hub_phases_checker_250``
     - As ``test_link_hub_phases_250`` in split mode with the checker
       leading. The hub rollback comes from a flipped tag bit of a held ring
       entry of the lead (C = 2), because split mode has no comparator. As
       in lockstep, the hub sends a request in half of the core cycles,
       which is below the coprocessor's rate of one request per port cycle.
       A faster stream backs up in the request FIFO, and the two voided
       cycles of requests then never reach the coprocessor ahead of the cut.
     - As above
   * - ``test_link_crossing_phases_checker_250``
     - As ``test_link_crossing_phases_250`` in split mode with the checker
       leading, at every second phase (i even), with a ring tag flip of the
       lead in place of the state-list flip. The flip is made 2 cycles
       later than the state-list flip, so that its broadcast falls in the
       same cycle.
     - As above

You run both builds with ``make test``, or one build with::

    make job JOB=top/large/test_link_phases

A run takes about 60 seconds in Small and 95 seconds in Large. At 250 MHz the
hub phases include the eight of ``test_link_port_answer_behind_command``. With
``PML_LINK_PHASES=full`` in the environment, the hub tests take 32 phases and
the crossing tests 40, which include the five of
``test_link_answer_behind_crossing_cut``, and the run time grows with the
number of phases. Each test prints a row for every rollback, the worst figure
per phase, and a table of the worst figure of each kind for every build and
frequency run so far. A rollback over the limit is reported with its build,
frequency, phase, seeds and cycle.

The port figures count port edges and the hub figures core edges, so they
move in whole cycles of those clocks.

A flip 5 or more core cycles after the handshake can come too late to discard
the primary's consumption of the voided response. The hub then reports the
consumption, and a broadcast follows that restores the start of its cycle. The
crossing tests give the reference model a link hook that expects this
broadcast, with the earliest consumption of a voided response that no
broadcast has discarded as its target, and the model checks every broadcast of
the sweep with it. A link report in the same cycle as the flip's report takes
the larger C. A link rollback that discards the flipped cycle restores the
state from before the flip, so the flip's report is dropped and no broadcast
of its own is expected. A flip that would fall in the first cycle after a
broadcast is moved one cycle later, because a state report there escalates
(interface specification, section "Coordinator").

Counterexample cases
--------------------

Each counterexample that the link protocol models found is a named directed
test in the link unit test, run in both builds at several phases of the two
clocks: ``inband_cut_behind_busy_request``,
``inband_answer_behind_held_responses``, ``replayed_request_ahead_of_cut``,
``cut_applied_before_entry_visible``, ``open_cuts_unbounded``,
``small_guard_too_short`` (Small only), ``large_guard_zero`` (Large only),
``answer_after_coprocessor_rollback_too_late``,
``coprocessor_command_depth`` and ``port_answer_behind_command``. The cases
themselves are in ``dv/tests/cases/link_counterexamples.txt``.
