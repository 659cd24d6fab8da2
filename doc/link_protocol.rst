Coprocessor link protocol
=========================

Each coprocessor port is joined to the core domain by a pair of transducers,
one on each side of the asynchronous boundary, in the sense of the
micro-rollback reference paper, section 4.1. The hub side runs on the core
clock next to the rollback coordinator. The port side runs on the port clock
next to the coprocessor. Each side keeps transaction monitors of what it sent
and what it consumed, a cycles-to-transactions unit (CTU) and a
transactions-to-cycles unit (TCU). The coordinator is the root of a tree of
links (the paper's section 4.2), and this protocol makes sure that a rollback
spreads outward from whichever side starts it and never comes back.

Four asynchronous FIFOs join the two sides:

* the request stream, hub to port
* the response stream, port to hub
* the request cut FIFO, hub to port
* the response cut FIFO, port to hub.

Stream entries are transactions. A cut tells the consumer of a stream which
entries its sender has voided. Cuts travel beside the stream, never inside it,
so a cut never waits behind an entry that the consumer cannot take.

Every request gets exactly one response, and the coprocessor answers requests
in order. A response therefore carries the sequence number of its request.

This document describes the protocol that the transducers (``pml_xdom``)
implement, and the rumur models of ``make model`` check that protocol.

Messages
--------

.. list-table:: Stream entry (request or response)
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Meaning
   * - ``seq``
     - ``SEQ_BITS``
     - Sequence number. Consecutive in the sender's surviving history, and
       reused after a cut for the entries that replace the voided ones.
   * - ``epoch``
     - 2
     - Count of cuts that the sender had written when it wrote the entry,
       modulo 4. An entry written in the same cycle as a cut takes that
       cut's epoch.
   * - payload
     - port width
     - Request or response data as defined by the coprocessor interface.

.. list-table:: Cut (both directions)
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Meaning
   * - ``last``
     - ``SEQ_BITS``
     - Sequence number of the last surviving entry. Every entry that the
       sender wrote ahead of the cut with a later number is void.
   * - ``wptr``
     - FIFO pointer width
     - The sender's stream FIFO write pointer when the cut was written. Entries
       below it are old, entries at or above it were written after the cut.
   * - ``epoch``
     - 2
     - Count of cuts written by this sender, modulo 4. The consumer checks that
       each cut follows the one before.
   * - ``asks``
     - 1
     - The other side must answer the cut.
   * - ``answers``
     - 2
     - Number of the other side's asking cuts that this cut answers.

``SEQ_BITS`` is 6. It must satisfy 2^(``SEQ_BITS`` - 1) > stream FIFO depth +
replay log entries (32 > 8 + 8), so that every comparison made below is
unambiguous.

The check bits that each entry and cut carry across the FIFOs are described
in the interface specification, section "Link check bits". They do not change
the messages above. An uncorrectable header, cut or payload stops the side
that finds it, which then delivers, drops and applies nothing until the link
goes down, so neither the coprocessor nor the primary is presented a request
or response that the code cannot correct.

State
-----

.. list-table:: State kept by each side, per link
   :header-rows: 1
   :widths: 28 72

   * - State
     - Use
   * - next sequence number to send
     - ``seq`` of the next stream entry; moves back by the number of own
       entries that a rollback voids
   * - cut epoch, pending cut
     - a cut waiting to be written, with its ``asks`` flag and ``answers``
       count; later events merge into it
   * - unanswered count
     - own asking cuts not yet answered; the side holds while it is not zero
       or while the pending cut asks
   * - sent monitor
     - one bit per own cycle, 1 when an entry was written; read by the CTU
   * - next expected sequence number
     - ``seq`` of the next entry the consumer expects from the stream FIFO
   * - applied epoch, old count
     - epoch of the last applied cut, and how many entries ahead of the read
       pointer were written before it
   * - void bits
     - one per stream FIFO slot; set when a cut voids an old entry
   * - replay log
     - consumed entries still inside the side's rollback reach, with a
       delivery pointer that a rollback moves back
   * - consumption monitor
     - one bit per own cycle, 1 when an entry was delivered; read by the TCU
   * - guard stage (hub only)
     - holds each response for ``GUARD`` core cycles after it becomes visible

Each monitor and replay log covers N cycles on the hub and 8 port cycles on
the port side.

Normal operation
----------------

The core's request is written into the request stream with the next sequence
number and the current epoch, and the sent monitor records the cycle. The
port side delivers each visible request to the coprocessor in order, logs it
and records the cycle in its consumption monitor. The coprocessor's response
goes back the same way. The hub side takes each visible response into its
guard stage and delivers it to the core ``GUARD`` core cycles later at the
earliest. Entries leave a replay log when they leave the consumer's rollback
reach.

An entry that is not old (see "On a cut") is delivered only when its epoch
equals the applied epoch. An entry written after a cut therefore waits at the
head of the FIFO until that cut has been applied.

A side holds the link while it waits for an answer to its own cut. A holding
side delivers nothing from the other stream, re-deliveries from its replay log
included, and writes nothing into its own stream. A side with a pending cut
also writes nothing into its stream. The hub holds request ready low to the
core while it holds, so the core sees an ordinary stall.

Local rollback
--------------

On the hub a local rollback is any broadcast (valid, C) from the coordinator,
including one that the hub's own link report caused. C can be any distance
from 1 to N (interface specification, section "Timing conventions"). On the
port side it is the coprocessor's own rollback of C port cycles, or a
rollback that the port side commands (see "On a cut"). The broadcast cycle is
k, and the work of cycles k - C to k is discarded.

In cycle k the side does the following:

#. Its CTU counts the own entries written in cycles k - C to k - 1. The next
   sequence number moves back by that count, and the entry presented in
   cycle k is refused.
#. Entries that it consumed in those cycles go back to its replay log, and
   the consumption monitor bits of those cycles are cleared.
#. If the count is not zero, it writes a cut at the end of cycle k. Every
   hub cut that voids requests asks for an answer, whatever caused the
   broadcast. A port cut asks only when the coprocessor's own rollback is in
   cycle k. An asking side holds from cycle k + 1 on. If the count is zero,
   no cut is sent and the rollback stays local.

The hub sends a cut on every port that it voids a request on, and on no
other.

On a cut
--------

The consumer applies the cut at the head of its cut FIFO once its
synchronized write pointer of the stream has reached ``wptr``, so that every
old entry is visible. The completion bound below includes this wait. The cycle
in which a cut is applied is the cut cycle r (q on the port side). The side
delivers nothing in a cut cycle. A cut is also applied in a broadcast cycle,
after the broadcast's own undo. A cut that becomes the head when the cut
ahead of it is applied can be applied in the next cycle, so a side can apply
cuts in consecutive cycles.

#. If ``epoch`` is not the applied epoch plus 1, or ``answers`` exceeds the
   unanswered count, the side reports a protocol error.
#. If ``last`` lies at or after the last entry the consumer has taken, the old
   entries past ``last`` are marked void and are dropped as they reach the head
   of the FIFO, whether or not the core or the coprocessor is ready.
#. Otherwise every old entry is void, and the replay log entries past
   ``last`` are dropped. If any void entry was already consumed, the TCU finds
   the cycle x of the earliest void consumption from the consumption monitor,
   and the void consumptions leave the monitor. The two sides then differ, as
   described below.
#. The next expected sequence number becomes ``last`` + 1 where it was later,
   the old count becomes ``wptr`` minus the read pointer, and the applied
   epoch becomes ``epoch``.
#. If the cut asks, the side answers it with a cut that carries the side's
   own ``last`` and ``answers`` = 1. The answer is written at the end of the
   cut cycle, except on the hub after a void consumption.

After a void consumption the port side commands the coprocessor back by
q - x + 1 port cycles in port cycle q + 1. In the cut cycle the CTU already
counts the own responses of the command's span, the response presented in
cycle q is refused, and the cut written at the end of cycle q names those
responses together with the answer. The command therefore finds nothing more
to void and needs no cut of its own. A commanded rollback never asks.

After a void consumption the hub reports age r - x + 1 to the coordinator in
cycle r + 1, and the coordinator broadcasts C = r - x + 2 in cycle r + 2. The
hub holds its answer back until that broadcast and writes it at the end of
the broadcast cycle, merged with the cut of the broadcast's own voids. The
answer therefore asks whenever the broadcast voids a request, and the port
answers it in turn. In cycle r + 1 the hub writes no request, because its
answer is pending, but it can deliver a response, which the broadcast then
undoes.

A hub report whose distance would exceed N escalates to the safe state. On the
port side, a command deeper than the coprocessor's rollback depth is a fatal
port error and takes the link down.

On an answer
------------

The answer is applied as a cut. It decrements the unanswered count by
``answers``, and the side stops holding when the count reaches zero and no
asking cut is pending. Re-deliveries from the replay log then resume, void
entries having been dropped by the answer itself.

Because the holding side consumed nothing from the other stream after its own
rollback, an answer never voids an entry that the holding side consumed in a
cycle that survived its rollback. A cut therefore never makes the side that
sent it roll back further. The hub's rollback after a report asks for an
answer, but it voids only requests that the port consumed before the
coprocessor's own rollback, which that rollback has already undone. The port
answers it without a rollback of its own, so every rollback chain has at most
two steps: the side that started it, then the other side. When cuts cross,
each side answers the other's asking cut as above, and each rollback still
has at most those two steps.

Pending cuts
------------

If the cut FIFO is full when a cut is due, the cut stays pending. Later voids
and answers merge into it, and its ``last``, ``wptr`` and ``epoch`` are taken
when it is written. A side with a pending cut writes no stream entry, so the
pointer stays correct. A pending cut that asks holds its side from the cycle
after the void, as a written one does, and the hub's cut wait covers it.

Guard and coprocessor depth
---------------------------

The coprocessor must present a rollback that voids a response no later than
``REACH`` port cycles after the response's handshake (4 in Large, 2 in Small).
The hub holds each response for a guard so that its distance for a void
response never exceeds N. With two-flop synchronizers a pointer change becomes
visible between just over one and three destination cycles after it is
written, the third cycle allowing for a late metastable resolution. The
response is therefore seen at most two core cycles earlier, relative to its
cut, than the cut's own delay. The report register and the broadcast add two
cycles, C = a + 2 for a void consumption a cycles before the cut cycle:

  ``GUARD`` = floor(``REACH`` x T_port / T_core) + 4 - N

In the same way, a hub rollback of N voids requests that the port side can
have consumed up to this many port cycles before it applies the cut:

  ``PORT_DEPTH`` = floor(N x T_core / T_port) + 3

The port side commands up to its monitor depth plus 1, which is 9 port cycles
in both builds, so a coprocessor must accept a command of 9.

.. list-table:: Guard and depth
   :header-rows: 1
   :widths: 40 15 15

   * - Value
     - Large
     - Small
   * - N (core cycles)
     - 8
     - 4
   * - ``REACH`` (port cycles)
     - 4
     - 2
   * - ``GUARD`` (core cycles)
     - 2
     - 3
   * - ``PORT_DEPTH``, deepest command the models find (port cycles)
     - 8
     - 5
   * - Command a coprocessor must accept (port cycles)
     - 9
     - 9

T_core is 2.5 ns and T_port is 4.0 ns. The pipeline model fails with a guard
one cycle shorter in both builds.

Completion bound
----------------

A cross-domain rollback starts at the first broadcast cycle of the side that
starts it and completes at the end of the cycle in which that side applies the
answer to its cut. The other side's forced rollback lies inside that span. The
hub's rollback after a report is timed in the same way, from its broadcast to
the answer from the port. Every rollback must complete within 8 port cycles
(32 ns) in both builds, crossing rollbacks included, as the pipeline model
checks.

In the runs of ``make model`` the longest rollback takes exactly 32 ns in
both builds, so the bound has no margin. It is a rollback of the coprocessor
that voids a response the core has consumed, with both cut pointers resolving
late: the hub's answer waits two core cycles for the broadcast that its report
brings.

A crossing can bring two cuts to the port back to back. A hub broadcast in
the cycle in which the hub applies the port's cut can keep the core's
consumption of the voided response, so the hub's own asking cut and its late
answer reach the port together. The port applies them in consecutive cycles,
and the port-started rollback stays within 32 ns. With one idle cycle between
the two, it takes longer than 32 ns (``answer_behind_crossing_cut`` among the
link counterexamples), in Large after a TCM rollback (C = 3) and in Small
after a broadcast of C = 1 or 2.

Reset of one side
-----------------

Each side's link logic is reset by its own domain reset. The other side sees
the reset through a two-flop synchronizer, of the resetting side's link-ready
level or, on the hub side, of the port's reset pin, and goes down when the
synchronized level falls. The side still up can therefore deliver and apply
cuts for up to three of its own cycles after the other side went down. It is
always down before it sees the other side's pointers clear, which takes two
edges of the resetting side after its ready falls, because its own link-up
level follows the synchronized ready with no register between them.

On link down, each side voids its link state. Stream and cut FIFOs are
emptied, the monitors, replay logs and pending cuts are cleared, and sequence
numbers and epochs return to 0. Transfers are refused while the link is down
(request ready low to the core, request valid low to the coprocessor). The
hub completes every request that the core has outstanding on the port with an
error response, in order, so the core is never left waiting. The port side
accepts and discards the coprocessor's responses to requests it had taken.

Each side raises its link-ready level once it is out of reset, has finished
these error responses or discards, and has emptied its state. A side takes
part in the link again once it sees the other side's level through its
synchronizer. The first transfer after both levels are seen carries sequence
number 0 on both streams. A reset of the domain that was already in reset
restarts this sequence.

Models
------

You run both rumur models with ``make model`` at the top, or ``make`` in
``model/``. The message model covers the protocol above without time. The
pipeline model covers the cycle-by-cycle behaviour of both transducers,
including the two presentation registers of each side and the link going
down. They run outside CI. A run that stops, times out (300 s) or finds an
error fails the target.

.. list-table:: What the models check
   :header-rows: 1
   :widths: 30 70

   * - Model
     - Properties
   * - message (``link_msg``)
     - Transaction counts agree whenever the link is quiescent. No void entry
       is deliverable once its cut is applied (checked on every cut), and none
       is consumed when the link is quiescent. Sequence numbers arrive in order
       with no gap or repeat, and every cut follows the one before in epoch
       (a protocol error otherwise). A forced rollback comes only from an
       entry voided by a local rollback of the other side. No transfer
       happens while a side's link is down. Liveness: from every state, once
       faults and new requests stop, the link can drain to quiescence with
       the core owed no response.
   * - pipeline (``link_pipe``, Small and Large)
     - The hub's distance for a void response never exceeds N. The port's
       command never exceeds 9. Every rollback that asks for an answer
       completes within 32 ns. A forced rollback never comes back to the side
       that started it. A cut never names a surviving entry, and a commanded
       rollback never finds a response that the answer did not name. The cut
       FIFOs never overflow. In every cycle in which a side offers an entry,
       the presentation register of the entry's source holds it, whether the
       source is the stream head or a re-delivery from the replay log.
   * - pipeline with the link going down (``link_pipe_small_down``)
     - As the Small pipeline model. In addition, a side is down by the time
       it sees the other side's pointer clear, so it never offers an entry
       past the cleared pointer.

The pipeline model tracks which entry each presentation register holds, not
its payload. At the end of every cycle the stream register loads the head of
the FIFO, or the entry behind it after a pop, and the log register loads the
log head, rewound by the cycle's own broadcast, or the entry behind it after
a re-delivery. A side whose enable falls (a domain reset or the safe state)
is down from the next cycle, clears its pointers two of its own cycles later,
and the other side goes down once it sees the falling ready through its
two-flop synchronizer. Until then that side still delivers and applies what it
sees. Each synchronizer can resolve one edge late. The new checks were seen to
fail on changed copies of the model: with either presentation register loaded
a cycle late, and with the pointers cleared one cycle after the ready instead
of two.

The sizes are the smallest at which requests collide: two entries in each
FIFO, so that a cut can void one entry and keep another, two window actions
per side, so that a rollback can meet a crossing cut, and, in the pipeline
model, one tracked entry per stream with one local rollback per side and at
most one link-down.

.. list-table:: Model sizes and results
   :header-rows: 1
   :widths: 24 46 15 15

   * - Model
     - Size
     - States
     - Time
   * - message
     - stream FIFOs 2 deep, cut FIFOs 2 deep, sequence numbers 4 bits,
       epochs 2 bits, window of 2 actions per side, 2 requests outstanding
       at the core, 2 requests pending in the coprocessor, any number of
       local rollbacks and resets
     - 467,004
     - 28 s
   * - pipeline, Small
     - N = 4, reach 2, guard 3, port monitor 8, hub broadcasts of 1 to N,
       one request and one response, one local rollback per side, crossing
       allowed, any clock phase, link always up
     - 2,443,073
     - 88 s
   * - pipeline, Large
     - N = 8, reach 4, guard 2, as Small but without crossing rollbacks
     - 1,466,254
     - 77 s
   * - pipeline, Small with link down
     - as Small, without crossing rollbacks, with one link-down started by
       either side at any edge
     - 715,959
     - 94 s

The table gives the results of ``make model``. Times are wall clock on 2
threads of a machine shared with other jobs, and they vary with its load.
The message model's sequence numbers keep the rule above at its sizes
(8 > 2 + 2). With 3-bit sequence numbers it reaches the same states, so its
sizes never come near the wrap-around.

Larger runs were made once and are not part of ``make model``, because they
take longer than five minutes. All found no error:

.. list-table:: Runs outside ``make model``
   :header-rows: 1
   :widths: 40 20 15

   * - Run
     - States
     - Time
   * - pipeline, Large with crossing rollbacks
     - 11,719,193
     - 619 s
   * - pipeline, Large with link down, without crossing rollbacks
     - 1,786,113
     - 366 s
   * - pipeline, Small with crossing rollbacks and link down
     - 2,793,016
     - 376 s

You run the first in ``model/`` with
``make run MODELS=link_pipe_large_crossing TIME_LIMIT=2400``. The other two
are ``link_pipe.m`` with the Large constants and ``CROSSING`` false, and
``link_pipe.m`` as it stands. Before the cut behind the head was decoded, the
Large run with crossing rollbacks failed with ``answer_behind_crossing_cut``
(5,094,562 states, 517 s). The message model with a window of 3 actions per
side and 3 outstanding requests explored about 15.7 million states in 1,345 s
with no safety error, but its liveness check did not finish and was stopped.

The models leave out the following:

* Payload values and check bits. The message model tracks identity and order
  only, and the pipeline model tracks which entry each presentation register
  holds. A corrected upset in an entry's header can delay that entry by one
  cycle, which the models do not cover.
* The entry behind the head in the pipeline model. Each stream carries one
  tracked transaction, so a pop never loads a tracked entry into the stream
  register, and the register's load from behind the head is not checked.
* The coordinator's retry-window pause while a hub cut waits for its answer.
  It delays nothing in the link.
* Time in the message model. It assumes that every cut reaches the consumer
  while the voided entries are inside its window. The pipeline model checks
  that assumption as the distance and depth bounds.
* In the message model, a cut applied in the cycle between a hub report and
  its broadcast. The hub's other actions in that cycle, a delivery, a send or
  a local rollback that merges with the broadcast, are covered.
* Cut FIFO full in the pipeline model. It holds two cuts per direction, which
  its one tracked transaction per stream never exceeds.
* Re-sent entries after a rollback in the pipeline model. Each stream carries
  one tracked transaction, which is not sent again.
* In the pipeline model, a local rollback in a cycle that applies a cut or
  follows a report, where the coordinator or the port takes the larger
  distance and merges the cuts.
* Crossing rollbacks in the Large run of ``make model``, and link-down in
  the Small and Large runs, because with them the runs take longer than five
  minutes. The runs above cover them once.
* Bringing the link up again in the pipeline model. It also drops the sends,
  local rollbacks and cuts of a side whose peer is already down, which reach
  nothing. The message model covers the link coming back up.
* The hub's synchronizer of the port's reset pin, which can only take the hub
  down sooner than the port's falling ready.
* The read pointers' synchronizers. They decide when a FIFO is full, not when
  an entry or a cut is seen. The clear of a read pointer is left out for the
  same reason.

Decisions
---------

The following were decided while the models were written:

* Cuts go through their own FIFOs. In-band cut markers hang when the hub
  holds responses and the coprocessor stops taking requests.
* Stream entries carry an epoch, and a newer-epoch entry waits for its cut. A
  side that waits for an answer writes no stream entries, and a cut that does
  not ask is always an answer, which the receiver waits for. In neither model
  does the epoch hold back an entry that could otherwise be delivered. Without
  the send stall, a replayed request overtakes its cut
  (``replayed_request_ahead_of_cut`` among the link counterexamples). Note
  also that the simple rule "void old-epoch entries past the latest cut" is
  ambiguous once two cuts have passed one entry, which is why the cut carries
  ``wptr`` (this was worked through by hand, not modelled).
* The cut carries the write pointer, and the consumer classifies the old
  entries with per-slot void bits once they are visible.
* Both sides hold after their own asking cut, not only the hub. The rule in
  which only the hub holds and every request cut is answered also passes the
  message model (1,867,468 states), with the port taking at most one further
  step. Its port-started chain has three steps (port, hub, port), which by the
  latencies above needs about 10 port cycles. The pipeline model was not run
  on that rule.
* The port writes its answer at the end of the cut cycle with the CTU count of
  the coming command, and a cut is applied in a broadcast cycle as well. With
  the port's answer written after the command's cycle, or the cut waiting
  behind a local broadcast, the pipeline model found rollbacks that took
  longer than 8 port cycles (``port_answer_behind_command`` among the link
  counterexamples).
* The hub writes its answer after the broadcast that its report brings, and
  the broadcast asks like every hub rollback, because the hub does not know
  which broadcasts its own reports caused. The guard is one core cycle longer
  than without the report register, and the port-started rollback then takes
  up the whole 32 ns.
* Each side decodes the head cut into a register to meet its clock, and it
  decodes the cut behind the head as well, which the register loads when the
  head is applied. With the head alone decoded, a cut that followed another
  directly was applied a cycle late, and a crossing in Large took longer than
  32 ns (``answer_behind_crossing_cut`` among the link counterexamples).
* One request, one response, in order. The hub needs this to complete
  outstanding requests with error responses when the link goes down.
