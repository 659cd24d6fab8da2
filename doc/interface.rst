Pumlumon-DCLS interface specification
=====================================

Pumlumon-DCLS sits between two copies of a core and the rest of the SoC. The
primary channel drives the SoC. The checker channel runs the same program two
cycles later and is fed exactly what the primary saw. The block keeps each
channel's covered state (the integer register file, 64 control registers and
the state list) together with the history needed to undo the last N cycles.
Detectors (the duplex comparator and the TCM checker) report errors with an
age. The rollback coordinator turns the reports into a distance C and, in the
next cycle, every unit restores the state it had C cycles earlier and the work
is replayed. Traffic to the SoC is held in the commit buffer until it can no
longer be rolled back, and traffic from the SoC is logged in the replay buffer
so that it can be delivered again.

The mechanisms follow *Micro Rollback in Multi-Module VLSI Systems* (the
micro-rollback reference paper): section 2 for the delayed-write buffer, the
shadow registers and the commit and replay boundary, section 3 for the sparse
buffer, and section 4 for the transducers and the tree topology.

This document states every rule that a testbench needs. Where two requests meet
on one register, entry or queue, the outcome is given, or the order is stated
to be free.

Builds
------

One RTL source serves both builds. The wrappers ``pml_top_large`` and
``pml_top_small`` set the parameters of ``pml_top``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
     - Large
     - Small
   * - ``XLEN``
     - Register and control-register width
     - 64
     - 32
   * - ``ISSUE``
     - Register-file write ports
     - 2
     - 1
   * - ``READ_PORTS``
     - Register-file read ports
     - 4
     - 2
   * - ``WINDOW`` (N)
     - Rollback window in core cycles
     - 8
     - 4
   * - ``CSR_SLOTS`` (M)
     - Sparse-buffer entries
     - 2
     - 1
   * - ``STATE_W``
     - State-list bits
     - 1024
     - 512
   * - ``AXI_DATA_W``
     - AXI4 data width, core side and egress
     - 128
     - 64
   * - ``COP_PORTS``
     - Coprocessor ports
     - 2
     - 1
   * - ``RETRY_LIMIT``
     - Retries before escalation
     - 2
     - 2
   * - ``SAFE_TIMEOUT``
     - Cycles from escalation to the safe-state request at the latest
     - 1024
     - 1024

The delayed-write buffer holds N times ``ISSUE`` entries (16 in Large, 4 in
Small). The TCM word is 64 data bits and 8 check bits in both builds. Fixed
field widths are in the package ``pml_pkg``: 5-bit register addresses, 6-bit
control-register addresses, 16-bit TCM word addresses, 32-bit AXI addresses,
4-bit AXI IDs, 8-bit interrupt identifiers, 64-bit coprocessor requests and
responses, and a 4-bit rollback distance.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Frequency
   * - Core (both channels, SoC AXI4, TCM, interrupts, APB)
     - ``i_clk``
     - ``i_rst_n``
     - 400 MHz
   * - Coprocessor port p
     - ``i_cop_clk[p]``
     - ``i_cop_rst_n[p]``
     - 250 MHz

Every reset is active low and asynchronous to its clock at the pins. Inside the
block each one passes through a reset synchronizer and is then used
synchronously. In the core domain the units leave reset at the second rising
edge at which ``i_rst_n`` is sampled high, and the coordinator and the port
gates one edge later, so cycle 0 begins at the third such edge.

Cycle 0 is the first core cycle in which ``o_pri_stall`` is low. From the first
rising edge at which ``i_rst_n`` is sampled low until cycle 0, both stalls are
high and every core-domain valid and ready that the block drives is low
(``o_apb_pready`` included), so no core-domain port accepts a transfer. The
coprocessor ports follow their own resets and the link rules below. An access presented in cycle 0 is
accepted. The checker is stalled in
cycles 0 and 1, because it executes the primary's cycle 0 in cycle 2.

A core-domain reset drops every uncommitted egress entry and every replay-log
entry. A write burst never leaves in part because of a reset: a burst whose
first beat has not been presented is dropped, and the egress valids are low
from the first cycle of reset. Note that a burst already on the egress when the
reset arrives is cut, so the SoC interconnect must be reset with the core
domain. The coprocessor-port resets are described with the links.

Ports
-----

Each channel has the same core-facing ports, with the prefix ``pri`` for the
primary and ``chk`` for the checker. Directions are seen from the block.

.. list-table:: Per-channel ports (``X`` is ``pri`` or ``chk``)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_X_rf_wr_valid``
     - in
     - ``ISSUE``
     - Register write enables, one per write port
   * - ``i_X_rf_wr_addr``
     - in
     - ``ISSUE`` x 5
     - Register write addresses
   * - ``i_X_rf_wr_data``
     - in
     - ``ISSUE`` x ``XLEN``
     - Register write data
   * - ``i_X_rf_rd_addr``
     - in
     - ``READ_PORTS`` x 5
     - Register read addresses
   * - ``o_X_rf_rd_data``
     - out
     - ``READ_PORTS`` x ``XLEN``
     - Register read data, combinational in the same cycle
   * - ``i_X_csr_wr_valid``, ``o_X_csr_wr_ready``
     - in, out
     - 1, 1
     - Control-register write handshake
   * - ``i_X_csr_wr_addr``, ``i_X_csr_wr_data``
     - in
     - 6, ``XLEN``
     - Control-register write address and data
   * - ``i_X_csr_rd_addr``, ``o_X_csr_rd_data``
     - in, out
     - 6, ``XLEN``
     - Control-register read, combinational in the same cycle
   * - ``i_X_state``
     - in
     - ``STATE_W``
     - The core's state list, from its flops, every cycle
   * - ``o_X_restore_valid``, ``o_X_restore_state``
     - out
     - 1, ``STATE_W``
     - Restore strobe and the state to load at the end of the cycle
   * - ``o_X_rollback_valid``, ``o_X_rollback_distance``
     - out
     - 1, 4
     - Rollback command of the broadcast cycle
   * - ``o_X_stall``
     - out
     - 1
     - Hold all state, present nothing new
   * - ``i_X_axi_aw*``, ``i_X_axi_w*``, ``i_X_axi_ar*``
     - in
     - AXI4
     - Raw AXI4 manager requests (``awid``, ``awaddr``, ``awlen``, ``awsize``,
       ``awburst``, ``awlock``, ``awcache``, ``awprot``, ``awqos``, likewise
       for AR, and ``wdata``, ``wstrb``, ``wlast``)
   * - ``o_X_axi_awready``, ``o_X_axi_wready``, ``o_X_axi_arready``
     - out
     - 1 each
     - Request readies
   * - ``o_X_axi_b*``, ``i_X_axi_bready``
     - out, in
     - AXI4
     - Write responses (``bvalid``, ``bid``, ``bresp``)
   * - ``o_X_axi_r*``, ``i_X_axi_rready``
     - out, in
     - AXI4
     - Read data (``rvalid``, ``rid``, ``rdata``, ``rresp``, ``rlast``)
   * - ``i_X_tcm_req``, ``i_X_tcm_addr``
     - in
     - 1, 16
     - TCM read request and word address
   * - ``o_X_tcm_data``, ``o_X_tcm_poison``
     - out
     - 64, 1
     - TCM read data and poison flag, in the cycle after the request
   * - ``o_X_irq_valid``, ``o_X_irq_id``, ``i_X_irq_ack``
     - out, out, in
     - 1, 8, 1
     - Interrupt presentation and acknowledge
   * - ``i_X_cop_req_valid``, ``o_X_cop_req_ready``, ``i_X_cop_req_data``
     - in, out, in
     - per port: 1, 1, 64
     - Coprocessor requests
   * - ``o_X_cop_rsp_valid``, ``i_X_cop_rsp_ready``, ``o_X_cop_rsp_data``
     - out, in, out
     - per port: 1, 1, 64
     - Coprocessor responses

.. list-table:: SoC-facing ports
   :header-rows: 1

   * - Port
     - Dir
     - Function
   * - ``o_m_axi_*``, ``i_m_axi_*``
     - out, in
     - AXI4 egress manager, ``AXI_DATA_W`` data, committed traffic only
   * - ``o_tcm_req``, ``o_tcm_addr``
     - out
     - TCM read request and word address
   * - ``i_tcm_rdata``
     - in
     - 72-bit codeword (check bits in [71:64]) in the cycle after the request
   * - ``i_irq_valid``, ``o_irq_ready``, ``i_irq_id``
     - in, out, in
     - Interrupt ingress
   * - ``i_cop_clk``, ``i_cop_rst_n``
     - in
     - Coprocessor port clocks and resets
   * - ``o_cop_req_*``, ``i_cop_req_ready``, ``i_cop_rsp_*``, ``o_cop_rsp_ready``
     - out, in
     - Coprocessor request and response channels, in each port's clock
   * - ``o_cop_rollback_valid``, ``o_cop_rollback_distance``
     - out
     - Rollback command to the coprocessor, in port cycles
   * - ``i_cop_rollback_valid``, ``i_cop_rollback_distance``
     - in
     - Rollback report from the coprocessor, in port cycles
   * - ``i_apb_*``, ``o_apb_*``
     - in, out
     - APB4 completer
   * - ``o_irq``
     - out
     - Error interrupt
   * - ``o_safe_state_req``
     - out
     - Escalation to the safe state, held until core reset

Multi-dimensional ports are packed with element 0 in the least significant bits.

Core contract
-------------

The core's register file and control registers live in the block. Everything
else that the core must restore is in its state list, which it presents on
``i_X_state`` every cycle straight from its flops. A core must meet these rules:

- Its outputs and next state are a function of its state list, the read data it
  gets from the block in the same cycle, and its inputs from the block. It holds
  no hidden state outside the state list.
- Read data is combinational: the read addresses must come early enough in the
  cycle for the register-file read path to complete.
- In a cycle with ``o_X_restore_valid`` it loads ``o_X_restore_state`` into its
  state flops at the end of the cycle, whatever else it computed. The block
  ignores every write and handshake it presents in that cycle.
- In a cycle with ``o_X_stall`` it holds every flop. The block ignores every
  write and handshake it presents in that cycle.
- It does not rely on the value of a ready or of a presented valid in a cycle
  that the block ignores.

Timing conventions
------------------

Cycles are numbered in the primary's timeline. The checker executes the
primary's cycle x in cycle x + 2, and every input of the checker is the
primary's input of two cycles earlier. This includes the AXI4 readies, the R,
B and interrupt presentations, the control-register write ready, the TCM data
and poison flag, and the coprocessor traffic. Only the register-file,
control-register and restore data come from the checker's own copies.

A detector presents a report in cycle r with an age a. The age names cycle
r - a, the oldest cycle whose work may have used suspect data. The state at the
start of that cycle is the restore target. The coordinator registers its
decision at the end of cycle r and the next cycle, k = r + 1, is the broadcast
cycle. The distance is C = a + 1, and C runs from 1 to N.

In the broadcast cycle:

- the primary sees ``o_pri_rollback_valid`` with ``o_pri_rollback_distance`` =
  C, and ``o_pri_restore_valid`` with ``o_pri_restore_state`` equal to the
  ``i_pri_state`` it presented in cycle k - C;
- at the end of the cycle every covered register (register file, control
  registers, state list) is loaded with its value at the start of cycle k - C;
- the work of cycles k - C to k is discarded, and every unit ignores the writes
  and handshakes that either channel presents in cycle k;
- for C of 2 or more the checker sees its own rollback with distance C - 2 and
  its own state of cycle k - C + 2 (for C = 2 that is its current state); for
  C = 1 it sees no rollback and completes cycle k normally;
- the checker is then stalled in cycles k + 1 and k + 2, and in cycle k + 3 it
  executes the replayed cycle with the inputs that the primary received in
  cycle k + 1.

A distance of 0, seen only by the checker, discards the current cycle's writes
and handshakes and restores the current state.

The example below shows a comparator report for the primary's cycle 10 with
N = 8. Cycles 10 to 14 are discarded and cycle 15 replays cycle 10.

.. list-table:: Rollback of C = 4 after an output mismatch in cycle 10
   :header-rows: 1

   * - Cycle
     - Primary
     - Checker
     - Block
   * - 10
     - executes 10 (bad output)
     - executes 8
     -
   * - 12
     - executes 12
     - executes 10
     - compares the outputs of 10
   * - 13
     - executes 13
     - executes 11
     - report r = 13, age 3, registered
   * - 14
     - restore strobe, state of 10
     - rollback C - 2 = 2, state of 12 (its cycle 10)
     - broadcast k = 14, C = 4
   * - 15
     - replays 10
     - stalled
     -
   * - 16
     - replays 11
     - stalled
     -
   * - 17
     - replays 12
     - replays 10 with the primary's inputs of 15
     -

Every history structure works in wall-clock cycles, so a discarded cycle leaves
a hole that is never a restore target.

Detectors and distances
-----------------------

.. list-table::
   :header-rows: 1

   * - Source
     - Report cycle
     - Age
     - C (both builds)
   * - Comparator, output groups of primary cycle t
     - t + 3 (compared in t + 2, registered once)
     - 3
     - 4
   * - Comparator, state group of primary cycle t
     - t + 2 (compared in the cycle the checker's state arrives)
     - 3 (names t - 1, whose work produced the state)
     - 4
   * - TCM single or double error, request in cycle q
     - q + 2 (codeword in q + 1, registered and decoded in q + 2)
     - 2 (names the request cycle)
     - 3
   * - Coprocessor link
     - see the link protocol
     - up to N - 1
     - up to N

The comparator groups are the state list, register writes, control-register
writes, AXI4 requests and readies, TCM requests, the interrupt acknowledge,
coprocessor traffic, and read addresses. A payload is compared only when its
valid is high. Readies, the acknowledge and read addresses are always compared.
Output groups are compared only for primary cycles that were neither stalled
nor discarded, and only when the checker is not stalled. The state group is
compared whenever neither side is stalled.

Coordinator
-----------

In cycle r the coordinator takes every valid report. Each report names cycle
x = r - a. A cycle is discarded when a broadcast k with distance C satisfies
k - C <= x <= k, including the broadcast being presented in cycle r itself.

- An output-group, TCM or link report whose named cycle is discarded is
  dropped, because its evidence came from discarded work.
- A state-group report names x = r - 3 and concerns the state at the start of
  cycle x + 1. If x is a broadcast cycle, the state was produced by that
  restore from the snapshot of cycle x - C', so the report names x - C' - 1
  instead, and escalates if that cycle is itself a broadcast cycle. Otherwise,
  if x is discarded, the report is dropped.
- The kept report that names the oldest cycle sets C = r + 1 - x.
- A state report in the first cycle after a restore of C' therefore gives
  C = C' + 5. That is within N only after a TCM rollback in the Large build, so
  such a report almost always escalates. A retargeted report whose new target
  a later broadcast has already discarded is dropped.
- A C above N escalates. A named cycle before cycle 0 escalates.
- A broadcast at most N + 1 cycles after the previous broadcast is a retry.
  The retry count clears when N + 1 cycles pass without a broadcast. A rollback
  that would take the count above ``RETRY_LIMIT`` escalates instead, so with
  the default limit of 2 the fourth rollback in a row escalates.
- A sparse-buffer overflow escalates, and so does a double upset in the W or
  R data held at the boundary. The overflow is registered, so the escalation is
  decided in the cycle after the write that caused it.

Retries are counted across N + 1 cycles, not N, because a fault that repeats on
every replay is reported five cycles after each broadcast. In the Small build a
count that cleared after N error-free cycles would then never reach the limit.

Safe state
~~~~~~~~~~

On escalation the coordinator enters the safe state at the end of the cycle and
never broadcasts again until core reset. In the safe state:

- both stalls are high;
- every egress entry that has not been presented is dropped, and no new AW or
  AR is presented (one already presented stays valid until accepted, as AXI4
  requires);
- each write burst whose AW has been presented is completed with beats whose
  data and strobes are all zero, through WLAST;
- R and B responses from the SoC are accepted and discarded, and nothing is
  presented to either channel;
- ``o_safe_state_req`` rises once the egress is idle (no burst in progress and
  no transaction outstanding) or ``SAFE_TIMEOUT`` cycles after escalation,
  whichever comes first, and stays high until core reset. The escalation
  cycle is the first cycle of the safe state, the cycle after the report
  cycle, and the log entry of the escalation is written in it.

Covered state
-------------

Register file
~~~~~~~~~~~~~

Each channel has 32 registers of ``XLEN`` bits, all ordinary (the block does
not know the ISA), reset to zero. Writes enter a delayed-write buffer of N
cycle slots and reach the register file N cycles later.

- A read returns the value before the same cycle's writes. A write is visible
  to reads from the next cycle on.
- Two write ports writing one register in one cycle: the higher port wins.
- A register written several times within the window reads as its youngest
  write.
- A rollback of C in cycle k drops the writes of cycles k - C to k.

Control registers
~~~~~~~~~~~~~~~~~

Each channel has 64 control registers of ``XLEN`` bits, reset to zero, with one
write port and one read port. Reads follow the register-file rules.

A write is accepted when ``i_X_csr_wr_valid`` and ``o_X_csr_wr_ready`` are both
high in a cycle that is neither a broadcast nor stalled. The checker's ready is
the primary's ready of two cycles earlier. The sparse buffer holds at most M
accepted writes of the last N cycles. The ready depends on registered state
only: it is low in cycle x exactly when M writes were accepted in cycles
x - N + 1 to x - 1. Writes discarded by a rollback no longer count. A write refused by the ready waits in the core, which is the
only stall the block imposes on error-free work. A write offered in a broadcast
cycle is not accepted. An accepted write that the buffer cannot hold (only
possible if the checker's state differs from the primary's) is an overflow and
escalates.

State list
~~~~~~~~~~

The state list is recorded every cycle in a ring of N snapshots. The restore
data of the broadcast cycle is the snapshot of cycle k - C, read directly from
the ring, so the core loads it in the same cycle.

Egress
------

The primary's AW, W and AR handshakes enter three queues. The checker's
requests go only to the comparator.

- An entry handshaked in cycle h is presented on the egress no earlier than
  cycle h + N, and exactly in cycle h + N when no entry is ahead of it and the
  queue's egress ready allows. With the egress always ready, one write beat per
  cycle is sustained with exactly N cycles of added latency.
- In cycle h + N the entry's valid is gated by the broadcast, because a rollback
  of C = N discards it. Once a valid is presented it stays high with a stable
  payload until accepted.
- A rollback of C in cycle k removes the entries handshaked in cycles k - C to
  k - 1. Nothing rolled back ever leaves.
- The order within each of the AW, W and AR queues is the handshake order. The
  order between the queues is free: a read handshaked after a write to the
  same address may be presented first when the write address channel is
  stalled. A core that needs a read to see its write must wait for the write
  response.
- The first W beat of a burst is not presented before the AW of that burst has
  been presented. W beats may still be handshaked on the core side before their
  AW.
- At most Q presented AWs may still owe W beats on the egress, where Q is the
  queue depth (16 in Large, 8 in Small), and at most 255 writes and 255 reads
  may be outstanding. A further AW or AR waits, so its latency then exceeds N.
- Each queue's core-side ready comes from its registered occupancy. Each queue
  holds Q entries, at least N + 1 plus the egress slack, so the ready never falls
  while the egress accepts a beat every cycle. With the egress stalled, the
  ready falls when the queue is full, and nothing is lost.

Replay
------

R beats, B responses and SoC interrupts each enter a log and are presented to
the primary from it. The checker gets each presentation two cycles later.

- An arrival accepted from the SoC in cycle a is presented from cycle a + 1 on.
- A delivery is a handshake with the primary (valid with ``rready``, ``bready``
  or ``irq_ack``) in a cycle that is neither a broadcast nor stalled.
- After a rollback of C in cycle k, the deliveries of cycles k - C to k - 1 are
  presented again, exactly once each and in their original order, before any
  newer arrival.
- An entry is freed N cycles after its delivery, unless a rollback discards
  that delivery first. A re-delivery starts the entry's window again.
- The SoC-side ready of a log falls only when the log is full.
- Each log keeps its own order. The order between R, B and interrupts is free.

TCM
---

The TCM port carries reads only. Writes to TCM addresses leave through the
egress like every other write, so they are committed first. Ordering a TCM read
behind an earlier write to the same address is the core's job, which it does by
waiting for the write response.

- The primary's request passes straight to ``o_tcm_req`` and ``o_tcm_addr``.
  The codeword arrives in the next cycle and its 64 data bits go to the
  primary in that cycle without correction.
- The codeword is registered and decoded in the following cycle. A single error
  allocates a correction entry (address and corrected word). A double error
  allocates a poison entry. Either reports with age 2, so the rollback restores
  the cycle of the request and the replay issues it again.
- A request whose address hits a live entry gets the corrected word, or the raw
  word with ``o_pri_tcm_poison`` high for a poison entry.
- In cycle k + 1 after a broadcast, the primary receives the word and poison
  flag that it received in cycle k - C, corrected if its decode found a single
  error, because the replayed cycle must see its original input. Live data
  flows again from cycle k + 2.
- An entry expires N cycles after the broadcast that followed its report,
  whether or not it was read again. A read of a word that is still bad starts
  a new correction. With every entry live, a new error replaces the oldest.
- A request in a discarded cycle still reaches the TCM, but its result makes no
  report and no entry.
- A request that hits a live entry makes no report, because it gets a good
  word. An entry allocated from a report whose broadcast is cycle k serves the
  requests of cycles k to k + N - 1. A request in the cycle in which an entry is
  replaced does not hit that entry. If two live entries ever hold one address,
  the lower-numbered one answers. There are two entries.
- The report fields (double, address, syndrome) mean something only with the
  report's valid. ``o_pri_tcm_poison`` is low in a cycle that carries no data.
- A decoder self-test takes a flip of one or two bits, checks the decoder that
  is not serving, and gives its result three cycles later. The decoders swap
  roles after every test.

Coprocessor links
-----------------

Each coprocessor port has a link: a hub-side transducer in the core domain and
a port-side transducer in the port's clock domain, joined by an async FIFO for
requests, one for responses, and a small cut FIFO in each direction. The
primary's requests enter the link. The checker's requests go only to the
comparator, and the checker receives the primary's response presentations two
cycles later like every other input.

- A request is accepted when ``i_pri_cop_req_valid`` and
  ``o_pri_cop_req_ready`` are high in a cycle that is neither a broadcast nor
  stalled. A response is delivered when ``o_pri_cop_rsp_valid`` and
  ``i_pri_cop_rsp_ready`` are high in such a cycle.
- ``o_pri_cop_rsp_data`` is zero while the link offers no response, so the
  presentation is stable within the core cycle.
- On the port side the usual valid and ready rules hold on ``o_cop_req_*`` and
  ``i_cop_rsp_*``.
- A hub rollback sends a cut to every port. From that cycle until the port's
  answer arrives, the hub delivers no response from that port and accepts no
  request.
- A hub rollback that voids requests the coprocessor has already taken makes
  the port command a coprocessor rollback on ``o_cop_rollback_valid`` with a
  distance in port cycles. A coprocessor must be able to roll back up to 9 port
  cycles on command.
- A coprocessor that rolls back on its own reports it on
  ``i_cop_rollback_valid`` with a distance in port cycles of at most the reach
  (4 in Large, 2 in Small), no later than that many port cycles after the
  response it voids. A rollback of D in port cycle p discards the work of
  cycles p - D to p, including the handshakes of cycle p. If a voided response
  was already delivered, the link reports to the coordinator, which rolls the
  hub back. Each response is held for a guard of 2 core cycles in Large and 3
  in Small before delivery, so that the distance of such a report stays within
  N.
- A cross-domain rollback completes within 8 port cycles.
- When either side of a link is in reset, or the block is in the safe state,
  the link is down. The hub answers every request still outstanding with a
  response whose data is all ones, accepts no new request, and the port side
  accepts and discards the coprocessor's late responses. The link comes up
  again once both sides have left reset and nothing is owed.

The messages, the state each side keeps and the rules of the protocol are
specified in the link protocol document, ``doc/link_protocol.rst``.

Error management and registers
------------------------------

The error management unit counts every detector report, logs every rollback
and escalation, and runs the latent-fault self-tests. Software reaches it
through the APB4 completer, which answers every access with no wait state.
Read data is taken in the setup phase. An access to an unmapped offset, or a
write to a read-only register, completes with ``o_apb_pslverr`` high and
changes nothing. ``i_apb_pstrb`` masks writes by byte. The offsets and fields
are also in the C header ``sw/pml_regs.h``.

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 66

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x504D4C01
   * - 0x004
     - ``CONFIG``
     - RO
     - [3:0] N, [7:4] M, [11:8] ``ISSUE``, [15:12] ``READ_PORTS``,
       [19:16] ``COP_PORTS``, [27:20] ``XLEN``
   * - 0x008
     - ``CONTROL``
     - RW
     - [3:0] retry limit, reset to ``RETRY_LIMIT``
   * - 0x00C
     - ``SAFE_TIMEOUT``
     - RW
     - [15:0] cycles from escalation to the safe-state request at the latest,
       reset to ``SAFE_TIMEOUT``
   * - 0x010
     - ``SELFTEST_PERIOD``
     - RW
     - [15:0] cycles between self-tests, 0 (the reset value) turns them off
   * - 0x014
     - ``STATUS``
     - RO
     - [0] safe state, [1] safe-state request, [7:4] retry count,
       [10:8] cause of the escalation (0 none, 1 distance, 2 retry limit,
       3 overflow, 4 target before reset, 5 link, 6 held data)
   * - 0x018
     - ``IRQ_STATUS``
     - W1C
     - [0] rollback, [1] escalation, [2] latent fault. An event in the same
       cycle as the clearing write keeps its bit set.
   * - 0x01C
     - ``IRQ_ENABLE``
     - RW
     - Same bits. ``o_irq`` is the OR of the enabled status bits.
   * - 0x020
     - ``LOG_STATUS``
     - RO
     - [7:0] entries written, saturating at 8, [15:8] index of the next entry
   * - 0x024
     - ``LOG_INDEX``
     - RW
     - [2:0] log entry shown in ``LOG_DATA0`` to ``LOG_DATA2``
   * - 0x028 to 0x030
     - ``LOG_DATA0`` to ``LOG_DATA2``
     - RO
     - The selected 96-bit log entry, low word first
   * - 0x040 + 4i
     - ``COUNT[i]``
     - RO
     - [15:0] saturating counter i, from 0 to 8: comparator state reports,
       comparator output reports, TCM single errors, TCM double errors, link
       reports, rollbacks, escalations, latent faults, self-tests run

The log is a ring of eight entries. An entry is written in every broadcast
cycle and in the cycle an escalation is signalled, and holds the evidence of the
report cycle.

.. list-table:: Log entry
   :header-rows: 1

   * - Bits
     - Field
   * - [95:64]
     - Cycle stamp: the number of the cycle in which the entry is written,
       counted from cycle 0
   * - [63:48]
     - TCM word address of the TCM report
   * - [47:40]
     - TCM syndrome
   * - [39:32]
     - Comparator groups that mismatched, bit i for group i in the order of
       the comparator table
   * - [31:29]
     - Escalation cause
   * - [28]
     - Escalation
   * - [27:24]
     - Rollback distance C
   * - [23:19]
     - Reports of the report cycle: [23] link, [22] TCM double, [21] TCM,
       [20] comparator output, [19] comparator state
   * - [18:0]
     - Zero

When ``SELFTEST_PERIOD`` is not zero, a self-test runs every that many cycles,
alternating between the comparator and the TCM decoders. A comparator self-test
flips one bit of one group's operand in one of the two compare trees for one
cycle, walking through the groups and trees, while the other tree carries the
traffic. A TCM self-test flips one or two codeword bits in the decoder that is
not serving. Neither changes what the channels see. A self-test that does not
see its flip, or a disagreement between the two compare trees in normal
operation, is a latent fault. It is counted and raises ``IRQ_STATUS`` bit 2,
and it never causes a rollback. A comparator self-test ends one cycle after it
starts and a TCM self-test three cycles after. Every counter steps one cycle
after its event, so a self-test started just before ``SELFTEST_PERIOD`` is
cleared is still counted up to four cycles later.

Limitations
-----------

- An upset in a word already retired into the register file or the control
  file is seen by the comparator when the word is read, but the rollback
  restores the same word. The error repeats on every replay until the retry
  limit escalates it. This release does not correct stored state.
- The W data held in the commit buffer and the R data held in the replay log
  carry SECDED check bits on every 64-bit lane. A single upset is corrected as
  the beat leaves. A double upset escalates, and the W beat that carries it
  leaves with all strobes low. The other held fields (AW and AR requests,
  strobes, WLAST, R and B identifiers and responses, interrupt identifiers)
  and the shadow ring hold no check bits, so an upset there is not detected.
