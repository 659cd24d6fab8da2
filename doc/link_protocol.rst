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
     - The cut reports a rollback that the sender started itself, and the
       other side must answer it.
   * - ``answers``
     - 2
     - Number of the other side's asking cuts that this cut answers.

``SEQ_BITS`` is 5. It must satisfy 2^(SEQ_BITS - 1) > stream FIFO depth +
replay log entries, so that every comparison made below is unambiguous.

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
     - a cut waiting for room in the cut FIFO, with its ``asks`` flag and
       ``answers`` count; later events merge into it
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

The hub's replay log holds at least N + ``GUARD`` responses. The port's
replay log holds at least as many requests as the coprocessor's rollback
depth in port cycles (see below).

Normal operation
----------------

The core's request is written into the request stream with the next sequence
number, and the sent monitor records the cycle. The port side delivers each
visible request to the coprocessor in order, logs it and records the cycle in
its consumption monitor. The coprocessor's response goes back the same way.
The hub side takes each visible response into its guard stage and delivers it
to the core ``GUARD`` core cycles later at the earliest. Entries leave a replay
log when they leave the consumer's rollback reach.

A side holds the link while it waits for an answer to its own cut. A holding
side delivers nothing from the other stream, re-deliveries from its replay log
included, and writes nothing into its own stream. The hub holds request
ready low to the core while it holds, so the core sees an ordinary stall.

Local rollback
--------------

A local rollback is the hub's broadcast of (valid, C) from the coordinator, or
the coprocessor's own rollback of C port cycles presented to the port side.
The broadcast cycle is k, and the work of cycles k - C to k is discarded.

In cycle k the side does the following:

#. Its CTU counts the own entries written in cycles k - C to k - 1. The next
   sequence number moves back by that count, and the entry presented in
   cycle k is refused.
#. Entries that it consumed in those cycles go back to its replay log, and
   the consumption monitor bits of those cycles are cleared.
#. If the count is not zero, it writes a cut with ``asks`` set at the end of
   cycle k and holds from cycle k on. If the count is zero, no cut is sent and
   the rollback stays local.

The hub sends a cut on every port that it voids a request on, and on no
other.

On a cut
--------

The consumer applies the cut at the head of its cut FIFO once its
synchronized write pointer of the stream has reached ``wptr``, so that every
old entry is visible. The completion bound below includes this wait. The cycle in which
a cut is applied is the cut cycle. The side neither delivers nor sends in a cut
cycle. A cut is also applied in a broadcast cycle, after the broadcast's own
undo.

#. If ``epoch`` is not the applied epoch plus 1, or ``answers`` exceeds the
   unanswered count, the side reports a protocol error.
#. If ``last`` lies at or after the last entry the consumer has taken, the old
   entries past ``last`` are marked void and are dropped as they reach the head
   of the FIFO, whether or not the core or the coprocessor is ready.
#. Otherwise every old entry is void, and the replay log entries past
   ``last`` are dropped. If any void entry was already consumed, the TCU finds
   the cycle x of the earliest void consumption from the consumption monitor.
   The hub reports age r - x to the coordinator (so C = r - x + 1 in the next
   cycle). The port side commands the coprocessor back by q - x + 1 port cycles
   in the next port cycle. The CTU counts the own entries written in that
   coming rollback's cycles, and the cut written below names them, so the
   forced rollback never needs a cut of its own.
#. The next expected sequence number becomes ``last`` + 1 where it was later,
   the old count becomes ``wptr`` minus the read pointer, and the applied
   epoch becomes ``epoch``.
#. If the cut asks, the side writes its answer at the end of the cut cycle.
   The answer carries the side's own ``last`` and ``answers`` = 1, and merges
   any voids found by the TCU. A forced rollback never asks.

A cut whose TCU rollback would exceed N on the hub escalates to the safe
state. On the port side, a command deeper than the coprocessor's rollback
depth is a fatal port error and takes the link down.

On an answer
------------

The answer is applied as a cut. It decrements the unanswered count by
``answers``, and the side stops holding when the count reaches zero and no
asking cut is pending. Re-deliveries from the replay log then resume, void
entries having been dropped by the answer itself.

Because the holding side consumed nothing from the other stream after its own
rollback, an answer never voids an entry that the holding side consumed in a
cycle that survived its rollback. A cut therefore never makes the side that
sent it roll back further. A forced rollback follows only from an asking cut,
so every rollback chain has at most two steps: the side that started it, then
the other side. When cuts cross, each side answers the other's asking cut as
above, and each rollback still has at most those two steps.

Pending cuts
------------

If the cut FIFO is full when a cut is due, the cut stays pending. Later voids
and answers merge into it, and its ``last``, ``wptr`` and ``epoch`` are taken
when it is written. A side with a pending cut writes no stream entry, so the
pointer stays correct.

Guard and coprocessor depth
---------------------------

The coprocessor must present a rollback that voids a response no later than
``REACH`` port cycles after the response's handshake (4 in Large, 2 in Small).
The hub holds each response for a guard so that its distance for a void
response never exceeds N. With two-flop synchronizers a pointer change becomes
visible between just over one and three destination cycles after it is
written, the third cycle allowing for a late metastable resolution. The
response is therefore seen at most two core cycles earlier, relative to its
cut, than the cut's own delay, and one cycle more is added by C = a + 1:

  ``GUARD`` = floor(``REACH`` x T_port / T_core) + 3 - N

In the same way, a hub rollback of N voids requests that the port side can
have consumed up to this many port cycles before it applies the cut:

  ``PORT_DEPTH`` = floor(N x T_core / T_port) + 3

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
     - 1
     - 2
   * - ``PORT_DEPTH``, deepest coprocessor command (port cycles)
     - 8
     - 5

T_core is 2.5 ns and T_port is 4.0 ns. The pipeline model fails with a guard
one cycle shorter, or with a coprocessor depth one cycle smaller, in both
builds.

Completion bound
----------------

A cross-domain rollback starts at the first broadcast cycle of the side that
starts it and completes at the end of the cycle in which that side applies the
answer to its cut. The other side's forced rollback lies inside that span. It
completes within 8 port cycles (32 ns) in both builds, crossing rollbacks
included, as the pipeline model checks. The longest rollback the model finds
takes 28 ns in both builds, so the bound has one port cycle to spare.

Reset of one side
-----------------

Each side's link logic is reset by its own domain reset or by the other
domain's, so that a reset of either side takes the link down in both domains
at once. The link reset is asserted asynchronously and released through each
domain's reset synchronizer.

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

``make model`` runs two rumur models. The message model covers the protocol
above without time. The pipeline model covers the cycle-by-cycle behaviour of
both transducers. They run outside CI.

.. list-table:: What the models check
   :header-rows: 1
   :widths: 30 70

   * - Model
     - Properties
   * - message (``link_msg``)
     - Transaction counts agree whenever the link is quiescent. No void entry
       is deliverable once its cut is applied (checked on every cut), and none
       is consumed when the link is quiescent. Sequence numbers arrive in order
       with no gap or repeat (a protocol error otherwise). A forced rollback
       comes only from an entry voided by a local rollback of the other side.
       No transfer happens while a side's link is down. Liveness: from every
       state, once faults and new requests stop, the link can drain to
       quiescence with the core owed no response.
   * - pipeline (``link_pipe``, Small and Large)
     - The hub's distance for a void response never exceeds N. The port's
       command never exceeds ``PORT_DEPTH``. Every cross-domain rollback
       completes within 32 ns. A forced rollback never comes back to the side
       that started it. A cut never names a surviving entry.

.. list-table:: Model sizes and results
   :header-rows: 1
   :widths: 24 46 15 15

   * - Model
     - Size
     - States
     - Time
   * - message
     - stream FIFOs 2 deep, cut FIFOs 2 deep, sequence numbers 3 bits,
       epochs 2 bits, window of 2 actions per side, 2 requests outstanding
       at the core, 2 requests pending in the coprocessor, any number of
       local rollbacks and resets
     - 451,940
     - 23 s
   * - pipeline, Small
     - N = 4, reach 2, guard 2, depth 5, one request and one response, one
       local rollback per side, crossing allowed, any clock phase
     - 1,341,137
     - 12 s
   * - pipeline, Large
     - N = 8, reach 4, guard 1, depth 8, as Small but without crossing
       rollbacks
     - 1,457,079
     - 18 s

Times are wall clock on 8 threads. Two larger runs were made once and are not
part of ``make model``, because they take close to or over five minutes: the
message model with a window of 3 actions per side and 3 outstanding requests
(2,815,290 states, 194 s, no error), and the Large pipeline model with
crossing rollbacks (9,644,806 states, 321 s, no error).

The models leave out the following:

* Payload values. The message model tracks identity and order only.
* Time in the message model. It assumes that every cut reaches the consumer
  while the voided entries are inside its window. The pipeline model checks
  that assumption as the distance and depth bounds.
* Cut FIFO full in the pipeline model. It holds two cuts per direction, which
  its one tracked transaction per stream never exceeds.
* Re-sent entries after a rollback in the pipeline model. Each stream carries
  one tracked transaction, which is not sent again.
* A local report arriving in the same cycle as a TCU report. The coordinator
  takes the larger distance, and the extra voids then need an asking cut of
  their own. Neither model covers this merge.
* Crossing rollbacks in Large, which the Small run covers with the same logic.
* The read pointers' synchronizers. They decide when a FIFO is full, not when
  an entry or a cut is seen.

Decisions
---------

The following were decided while the models were written:

* Cuts go through their own FIFOs. In-band cut markers hang when the hub
  holds responses and the coprocessor stops taking requests.
* Stream entries carry no epoch. A side that waits for an answer writes no
  stream entries, and a cut that does not ask is always an answer, which the
  receiver waits for. No entry can therefore overtake its cut. The message
  model was first run with a 2-bit epoch on every entry and a hold on
  newer-epoch entries, and the hold never changed the reachable states, so
  the field was removed. Without the send stall, a replayed request overtakes
  its cut (a counterexample below). Note also that the simple rule "void
  old-epoch entries past the latest cut" is ambiguous once two cuts have
  passed one entry, which is why the cut carries ``wptr`` (this was worked
  through by hand, not modelled).
* The cut carries the write pointer, and the consumer classifies the old
  entries with per-slot void bits once they are visible.
* Both sides hold after their own asking cut, not only the hub. The rule in
  which only the hub holds and every request cut is answered also passes the
  message model (1,867,468 states), with the port taking at most one further
  step. Its port-started chain has three steps (port, hub, port), which by the
  latencies above needs about 10 port cycles. The pipeline model was not run
  on that rule.
* The answer is written at the end of the cut cycle with the CTU count of the
  coming forced rollback, and a cut is applied in a broadcast cycle as well.
  With the answer written after the forced rollback's broadcast cycle, and
  the cut waiting behind a local broadcast, the pipeline model found
  rollbacks that took longer than 8 port cycles.
* One request, one response, in order. The hub needs this to complete
  outstanding requests with error responses when the link goes down.

Transducers in this release
---------------------------

The link RTL (``pml_xdom``) was written alongside the models and departs from
the protocol above in the points below. The departures keep the protocol's
outcomes at the ports, which the link unit test and the top-level link tests
check, but the RTL itself has not been model-checked.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Item
     - Protocol above
     - Transducers
   * - Stream entries
     - no epoch
     - a 2-bit epoch on every entry, and newer-epoch entries wait for their
       cut
   * - ``SEQ_BITS``
     - 5
     - 6
   * - ``GUARD`` (core cycles)
     - 1 in Large, 2 in Small
     - 2 in Large, 3 in Small, one cycle above the minimum
   * - Deepest coprocessor command (port cycles)
     - 8 in Large, 5 in Small
     - up to 9 in both builds, so the coprocessor must accept 9
   * - Which cuts ask for an answer
     - every cut that voids consumed entries
     - every hub cut, answered even when nothing was voided
   * - A hub report from a response cut
     - answered at the end of the cut cycle
     - answered after the broadcast that the report causes, two cycles later
