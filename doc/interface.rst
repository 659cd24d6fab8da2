Pumlumon-DCLS interface specification
=====================================

Pumlumon-DCLS sits between two copies of a core, or three in the Large build,
and the rest of the SoC. The primary channel drives the SoC. The checker
channel runs the same program two cycles later and is fed exactly what the
primary saw. A third channel, when it runs, takes the middle place one cycle
behind the primary, so that the comparator can tell which channel is wrong
(see Voting mode). The block keeps each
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
   * - ``CHANNELS``
     - Core-facing channels
     - 3
     - 2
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

The Small build keeps two channels because it is the build sized for area. A
third channel would add a full set of covered state (register file, control
file, shadow ring and their check bits), a set of presentation decoders, a
compare tree and a skew-line tap, which is the area the Small build exists
to save. Nothing in the boundary
units, the links or the TCM checker is copied for the third channel of the
Large build.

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
   * - Core (every channel, SoC AXI4, TCM, interrupts, APB)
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

Cycle 0 is the first core cycle in which the lead's stall is low (see Modes).
From the first rising edge at which ``i_rst_n`` is sampled low until cycle 0,
every channel's stall is high and every core-domain valid and ready that the
block drives is low
(``o_apb_pready`` included), so no core-domain port accepts a transfer.
``o_safe_state_req``, the escalation record (``o_escalate_*``) and the
degradation record (``o_degrade_*``) are zero from the second rising edge at
which ``i_rst_n`` is sampled low. The coprocessor ports follow their own
resets and the link rules below. An access presented in cycle 0 is accepted.
A channel of skew s is stalled in cycles 0 to s - 1, because it executes the
lead's cycle 0 in cycle s, so the checker in lockstep is stalled in cycles 0
and 1.

A core-domain reset drops every uncommitted egress entry and every replay-log
entry. A write burst never leaves in part because of a reset: a burst whose
first beat has not been presented is dropped, and the egress valids are low
from the first cycle of reset. Note that a burst already on the egress when the
reset arrives is cut, so the SoC interconnect must be reset with the core
domain. The coprocessor-port resets are described with the links.

Ports
-----

Each channel has the same core-facing ports, with the prefix ``pri`` for the
primary (channel 0), ``chk`` for the checker (channel 1) and ``third`` for the
third channel (channel 2), which only the Large build has. Directions are seen
from the block.

.. list-table:: Per-channel ports (``X`` is ``pri``, ``chk`` or ``third``)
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
   * - ``o_escalate_cause``, ``o_escalate_signature``,
       ``o_escalate_suspect``, ``o_escalate_permanent``
     - out
     - Escalation record (see Escalation record), held until core reset
   * - ``o_degrade_channel``, ``o_degrade_cause``, ``o_degrade_signature``
     - out
     - Degradation record (see Degradation), held until core reset. Zero in
       the Small build.
   * - ``i_mode_run``, ``i_mode_lead``
     - in
     - Running channels (3 bits, bit i for channel i) and lead channel
       (2 bits), sampled in core reset (see Modes)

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
- Register and control-register write valids, addresses and data must arrive
  within the input budget of the constraints (20% of the period after the
  driving core's clock tree), because the block encodes their check bits in
  the same cycle.
- In a cycle with ``o_X_restore_valid`` it loads ``o_X_restore_state`` into its
  state flops at the end of the cycle, whatever else it computed. The block
  ignores every write and handshake it presents in that cycle.
- In a cycle with ``o_X_stall`` it holds every flop. The block ignores every
  write and handshake it presents in that cycle. A restore strobe takes
  precedence: in a cycle with both (a re-strobe, see Check bits on covered
  state) it loads the restore state.
- It does not rely on the value of a ready or of a presented valid in a cycle
  that the block ignores.
- It accepts that a presented R, B, interrupt or coprocessor response valid
  falls before its handshake when the stored copy of that entry becomes
  uncorrectable while it waits. The held-data escalation follows, and the
  safe state begins two cycles later.

Timing conventions
------------------

Every running channel has a skew, the number of cycles by which it trails the
lead: 0 for the lead, 2 for the check channel and, in voting mode, 1 for the
mid channel (see Modes). Cycles are numbered in the lead's timeline. A channel
of skew s executes the lead's cycle x in cycle x + s, and every input of it is
the lead's input of s cycles earlier. This includes the AXI4 readies, the R, B
and interrupt presentations, the control-register write ready, the TCM data
and poison flag, and the coprocessor traffic. Only the register-file,
control-register and restore data come from the channel's own copies. In the
default mode, lockstep with the primary leading, the primary has skew 0 and
the checker skew 2, and most of this document is written for that case.
Modes gives the rule by which it applies to every other channel and role.

The R, B, interrupt and coprocessor response payloads, and every TCM word
that comes from the TCM checker's history or correction entries, cross the
skew line as stored codewords with their check bits, next to the valids and
flags that the lead was shown. The skew line is tapped after one cycle for
the mid channel and after two for the check channel. Each channel that does
not lead decodes its own copy from its tap with its own decoders, so its
payload never passes through the lead's decoder.

A detector presents a report in cycle r with an age a. The age names cycle
r - a, the oldest cycle whose work may have used suspect data. The state at the
start of that cycle is the restore target. The coordinator registers its
decision at the end of cycle r and the next cycle, k = r + 1, is the broadcast
cycle. The distance is C = a + 1, and C runs from 1 to N.

In the broadcast cycle:

- the lead sees its rollback valid (``o_pri_rollback_valid`` in the default
  mode) with distance C, and its restore valid with the restore state equal
  to the state list it presented in cycle k - C;
- at the end of the cycle every covered register of the lead (register file,
  control registers, state list) is loaded with its value at the start of
  cycle k - C;
- the work of cycles k - C to k is discarded, and every unit ignores the writes
  and handshakes that a rolled-back channel presents in cycle k;
- a channel of skew s is restored to its own state of cycle k - C + s, which
  is its state at the start of the lead's cycle k - C. For C above s it sees
  its own rollback with distance C - s. For C = s it sees a rollback with
  distance 0, which keeps its current state. For C below s it sees no
  rollback and completes cycle k normally. The checker in lockstep therefore
  gets distance C - 2, distance 0 for C = 2 and no rollback for C = 1;
- the channel of skew s is then stalled in cycles k + 1 to k + s, and in
  cycle k + s + 1 it executes the replayed cycle with the inputs that the lead
  received in cycle k + 1.

A distance of 0, seen only by a channel that does not lead, discards the
current cycle's writes and handshakes and restores the current state.

The stalls of the channels that do not lead follow from one rule. Outside
reset and the safe state, which stall every channel, a running channel of
skew s is stalled in cycle w exactly when a broadcast fell in one of the
cycles w - s to w - 1, or the lead was stalled in cycle w - s (cycles before
cycle 0 count as stalled). Apart from reset and the safe state, the lead
itself is stalled only in its re-strobe cycles (see Restore) and in the lead
void, the first cycle after a degradation that fences the lead (see
Degradation).

A channel's skew changes only when a degradation fences another channel, from
the first cycle after the degrading broadcast (see Degradation). Let s(x) be
the skew that a channel has in cycle x. The channel then executes the lead's
cycle T in its own cycle T + s(T), and the rules above hold as follows:

- a broadcast in cycle k with distance C restores every running channel, a
  new lead included, to its own state of cycle k - C + s(k - C), with
  distance C - s(k - C), and every rule that works back in the channel's own
  cycles uses that distance: the
  invalidation of delayed-write and sparse-buffer entries, the
  invalidate-write count and the drop of the entry that leaves the window,
  which happens when the channel's own distance is N;
- the stall rule takes s(w), the skew in the cycle of the stall.

The boundary units keep working with C in the lead's timeline. The roles
unit keeps each channel's skew for the last N + 4 cycles for the first rule.
Degradation gives an example.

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
   * - Comparator, output groups of the lead's cycle t
     - t + 3 (compared in t + 2, registered once)
     - 3
     - 4
   * - Comparator, state group of the lead's cycle t
     - t + 2 (compared in the cycle the check channel's state arrives)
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
   * - Covered-state check of a channel of skew s, in its own cycles: read
       of cycle t, tag in cycle r
     - t + 1, r
     - 1 + s, as the channel's cycle x is the lead's x - s (s for a tag
       report whose named cycle is discarded)
     - 2 + s (1 + s)
   * - Lead covered-state check (s = 0)
     - t + 1, r
     - 1 (0)
     - 2 (1)
   * - Mid covered-state check, voting mode (s = 1)
     - t + 1, r
     - 2 (1)
     - 3 (2)
   * - Check covered-state check (s = 2), the checker in lockstep
     - t + 1, r
     - 3 (2)
     - 4 (3)
   * - Restore check of any channel, restore in cycle k with distance C
     - k + 2 (k + 3 after a re-strobe)
     - C + 2 (C + 3), naming the restore's target k - C
     - C + 3 (C + 4)
   * - Skew-line parity at tap 1, voting mode, found in cycle w
     - w + 1
     - 2 (names w - 1, the mid's cycle in w)
     - 3
   * - Skew-line parity at tap 2, voting mode, found in cycle w
     - w + 1
     - 3 (names w - 2, the check's cycle in w)
     - 4
   * - Comparator operand parity, voting mode, group of the lead's cycle t
     - as the comparator report of that group
     - 3
     - 4

The comparator groups are the state list, register writes, control-register
writes, AXI4 requests and readies, TCM requests, the interrupt acknowledge,
coprocessor traffic, and read addresses. A payload is compared only when its
valid is high. Readies, the acknowledge and read addresses are always compared.
In lockstep the comparator compares the lead with the check channel, and in
voting mode it compares every pair of the three (see Voter). The lead's
outputs are taken two cycles late and the check channel's as they come, so
both sides of a compare in cycle t + 2 belong to the lead's cycle t. Output
groups are compared only for lead cycles that were neither stalled nor
discarded, and only when the other channel of the pair is not stalled. The
state group is compared whenever neither side is stalled. The parity rows
apply in voting mode only (see Delay-stage parity).

Coordinator
-----------

In cycle r the coordinator takes every valid report. Each report names cycle
x = r - a. A cycle is discarded when a broadcast k with distance C satisfies
k - C <= x <= k, including the broadcast being presented in cycle r itself.

- An output-group, TCM or link report whose named cycle is discarded is
  dropped, because its evidence came from discarded work.
- A state-group report names x = r - 3 and concerns the state at the start of
  cycle x + 1. If x is a restore cycle, the state was produced by that restore
  from the snapshot of cycle x - C'. A lead re-strobe in x, or the lead void
  after a lead fence, is a restore with C' one above its broadcast's
  distance (see Restore and Degradation). The report is dropped if a
  later restore, up to the broadcast presented in cycle r, has gone back to
  cycle x - C' or earlier, because that restore replaced the state.
  Otherwise it names x - C' - 1 instead, and escalates if that cycle is
  itself a restore cycle. If x is not a restore cycle but is discarded, the
  report is dropped.
- A covered-state report of a channel concerns the reads of its own cycle
  w = r - 1 and names the lead's cycle x = w - s(w), with s(w) the channel's
  skew in that cycle. With a steady skew s that is x = r - 1 - s: r - 1 for
  the lead, r - 2 for the mid and r - 3 for the check channel. When x is
  discarded, a read report is dropped like an output report. A tag report
  (see Tag checks) names instead the lead's cycle r - s(r) of the channel's
  own cycle r (x + 1 with a steady skew), the cycle that its channel was
  executing, because the reads of that cycle used the flipped tag. It is
  dropped only when that cycle is discarded too, which happens only in a
  cycle in which the reporting channel is stalled and does no work (the
  lead's re-strobe cycle, the stalled cycles of another channel after a
  broadcast). A lead tag report in the first cycle after a broadcast or a
  re-strobe therefore gives C = 1. For a tag report, a cycle before cycle 0
  counts as discarded: a tag report of a channel of skew s in cycle s gives
  C = 1 + s (C = 1 for the lead in cycle 0, C = 3 for the checker in cycle
  2), and one in an earlier cycle, before the channel has started, is
  dropped.
- A restore-check report names the target k - C of the restore it checks
  (see Restore check), and is dropped like an output report if a later
  broadcast has discarded that cycle. In voting mode with degradation
  enabled, a kept restore-check report of one channel alone also counts as a
  double in that channel's state (see Degradation).
- In voting mode a skew-line parity report names x = r - 2 (tap 1) or
  x = r - 3 (tap 2) and is dropped like an output report when x is
  discarded. A parity report of a comparator operand is kept, dropped and
  retargeted exactly as a comparator report of the same group and cycle
  would be (see Delay-stage parity).
- The kept report that names the oldest cycle sets C = r + 1 - x.
- A state report in the first cycle after a restore of C' therefore gives
  C = C' + 5, which is within N only after a TCM rollback in the Large build.
  A restore that loaded wrong check bits is found first by its restore
  check (see Restore check). Where C' + 3 is within N, that broadcast is
  presented in the state report's cycle, redoes the restore and drops the
  report, and above N the restore check escalates.
- A C above N escalates. A named cycle before cycle 0 escalates.
- A broadcast that follows the previous one within the retry window below is
  a retry. A rollback that would take the count above ``RETRY_LIMIT``
  escalates instead, so with the default limit of 2 the fourth rollback in a
  row escalates.
- A sparse-buffer overflow escalates, and so does an uncorrectable entry in
  the commit or replay buffer (see Held-data protection) or in a link (see
  Link check bits), and a double error in covered state (see Check bits on
  covered state) or a restore-check report counted as one. The overflow is
  registered, so the escalation is decided in the cycle after the write that
  caused it.
- In voting mode with degradation enabled, an escalation with cause 2 (retry
  limit) or 7 (stored state) becomes a broadcast, and the next cycle decides
  between a degradation and the escalation (see Degradation).

Retry window
~~~~~~~~~~~~

The retry window is measured in counted cycles. Every cycle is counted except
one in which a link awaits the answer to a hub cut. A link awaits the answer
from the cycle after the broadcast whose cut it carries up to and including
the cycle in which the hub applies the port's answer, so the answer counts as
arrived at the end of that cycle. A link that goes down awaits nothing from
then on.

Let k be the last broadcast cycle and let a report in cycle r lead to a
broadcast in cycle r + 1.

- The broadcast is a retry when fewer than N + 1 of the cycles k to r - 1 were
  counted. Its retry count is then the previous count plus 1, otherwise it
  is 0. The first broadcast after reset is not a retry, and neither is the
  first broadcast after a degradation, because the fence clears the count
  and the window (see Degradation).
- The retry-limit check uses the same window. The report escalates with
  cause 2 (retry limit) when the broadcast would be a retry and the count
  already equals the limit or exceeds it. The other escalation causes do not
  depend on the window.
- When N + 1 of the cycles k to r - 1 were counted and cycle r decides no
  broadcast, the count clears at the end of cycle r.

With no link waiting, a broadcast at most N + 1 cycles after the previous one
is a retry, and the count clears after N + 1 cycles without a broadcast. As an
example, in the Small build (N = 4) a broadcast in cycle 100 whose link awaits
the answer in cycles 101 to 108 is followed by a retry up to cycle 113, where
105 would be the last without the wait. A count that no broadcast uses reads 0
from cycle 114.

The window is N + 1 cycles, not N, because a fault that repeats on every
replay is reported five cycles after each broadcast. In the Small build a
count that cleared after N error-free cycles would then never reach the limit.
The wait is left out because a replay that needs the coprocessor stalls until
the answer arrives, and a slow answer could otherwise clear the count between
two reports of the same fault.

Safe state
~~~~~~~~~~

On escalation the coordinator enters the safe state at the end of the cycle and
never broadcasts again until core reset. In the safe state:

- every channel's stall is high;
- every egress entry that has not been presented is dropped, and no new AW or
  AR is presented (one already presented stays valid until accepted, as AXI4
  requires);
- each write burst whose AW has been presented is completed with beats whose
  data and strobes are all zero, through WLAST, which comes from the held
  burst length;
- R and B responses from the SoC are accepted and discarded, and nothing is
  presented to any channel;
- ``o_safe_state_req`` rises once the egress is idle (no burst in progress and
  no transaction outstanding) or ``SAFE_TIMEOUT`` cycles after escalation,
  whichever comes first, and stays high until core reset. The escalation
  cycle is the first cycle of the safe state, the cycle after the report
  cycle, and the log entry of the escalation is written in it.

Escalation record
~~~~~~~~~~~~~~~~~

Every escalation leaves a record for the system controller: the cause, a
signature of the fault, the suspect channel and a permanent mark. It is on
the outputs below from the second cycle of the safe state until core reset,
so it is there before ``o_safe_state_req`` can rise, and zero before. It is in
``STATUS``, ``ESCALATION_SIGNATURE`` and the escalation's log entry from the
cycle after. The record is worked out a cycle after the escalation is
decided, to keep the classification off the coordinator's decision path. An
escalation deferred in voting mode (see Degradation) begins its safe state a
cycle later, and the same timing holds from that first cycle.

.. list-table::
   :header-rows: 1

   * - Output
     - Bits
     - Contents
   * - ``o_escalate_cause``
     - 3
     - cause, as in ``STATUS``
   * - ``o_escalate_signature``
     - 24
     - signature of the fault, below
   * - ``o_escalate_suspect``
     - 3
     - 0 none, 1 primary, 2 checker, 3 third, 7 unknown
   * - ``o_escalate_permanent``
     - 1
     - the fault repeated in every broadcast of the retry run

Every report has a signature. Bits [23:21] name the detector (0 none,
1 comparator, 2 primary covered state, 3 checker covered state, 4 TCM, 5 link,
6 third channel's covered state, 7 delay-stage parity) and [20:0] the
location, with every bit not listed zero:

.. list-table::
   :header-rows: 1

   * - Detector
     - Location
   * - Comparator
     - [7:0] the groups that mismatched in the report cycle, bit i for group i
       in the order of the comparator groups, [9:8] the odd channel (0 none,
       1 primary, 2 checker, 3 third; always 0 outside voting mode). The
       state and output reports of one cycle share one signature.
   * - Covered state
     - [11:8] structure (0 register-file word, 1 ring tag, 2 control-file
       word, 3 sparse-buffer tag, 4 scrub read, 5 snapshot slice, 6 ring
       entry data, 7 sparse-buffer entry data, 8 restore check), [6:0] word
       (register or control-register address, ring entry slot x ISSUE +
       port, sparse-buffer entry, slice, 0 for the restore check)
   * - TCM
     - [15:0] word address
   * - Link
     - [0] port
   * - Delay-stage parity
     - [10:8] check point (0 skew-line tap 1, 1 skew-line tap 2, 2 lead
       operand, 3 mid operand, 4 check operand), [7:0] the groups with a
       parity error at that check point, bit i for comparator group i (0 for
       the skew-line taps). With several check points in one report cycle,
       the first in this order gives the signature.

A covered-state signature names the physical channel, whatever its role. Each
channel gives at most one per cycle, for the first of its findings in this
order: a double in any structure, the register file's read reports from the
lowest read port, its tag reports from the lowest entry, the control file's
read report, its tag reports from the lowest entry, the restore check.

A retry run begins with a broadcast that is not a retry. The signatures of
every report kept in its report cycle are the run's candidates, at most one
for each detector (the comparator, the covered state of each running
channel, the TCM, each link port and, in voting mode, the delay-stage
parity). At each later
broadcast of the run, and in the report cycle that escalates with cause 2,
a candidate stays only if the same detector has a kept report with the same
signature in that report cycle. A covered-state word (structures 0, 2, 4, 6
and 7) counts as repeated only if its channel wrote the repair of a read
report since the candidate's previous report, so that a word whose repair
was dropped is not taken for a stuck one. A retry-limit escalation with a
candidate left is marked permanent.

The record's signature is the first candidate left, in the order primary
covered state, checker covered state, third channel's covered state,
delay-stage parity, comparator, TCM, link (lowest port). For every other
escalation, and for a retry-limit escalation with no candidate left, it is the
first signature in the same order among the reports of the escalating report
cycle. A covered-state double gives its own signature, and an escalation with
no report (an overflow or a held-data fault) gives 0. The suspect channel
follows from the signature: the channel of a covered-state signature, the odd
channel of a comparator signature that names one, unknown for a comparator
signature that names none, and none otherwise. A delay-stage parity signature
names no channel, because the stage lies outside every channel.

The system controller should treat as a permanent fault an escalation marked
permanent, or two escalations in a row with the same cause and signature. One
escalation of another cause cannot tell a permanent fault from a transient
one, which is why the second rule exists: a stuck bit in a channel's restore
path, for example, escalates by distance after every reset with the same
restore-check signature. In voting mode with degradation enabled, a
restore-check report of one channel counts as a double instead, so it fences
that channel (see Degradation). For a permanent fault, restart the block with a core
reset and the running channels below, and hold every core that does not run
in reset or stop its clock. A channel fenced by an earlier degradation stays
out of the running set unless the table under Degradation says otherwise.

.. list-table:: Restart after a permanent fault
   :header-rows: 1
   :widths: 35 65

   * - Record
     - Running channels after the restart
   * - Suspect channel c
     - Every channel that ran, except c: lockstep of the other two after
       voting mode, split mode with the other channel leading after
       lockstep.
   * - Suspect unknown
     - Run each channel that ran alone, in split mode, while the core's own
       self-test library runs, and restart with the channels that pass it.
   * - Suspect none, TCM or link signature
     - The same channels as before, because the fault lies outside the
       channels.
   * - Suspect none, delay-stage parity signature
     - Lockstep of any two healthy channels for check point 3 (the mid
       operand, used only in voting mode), and otherwise split mode with any
       healthy channel leading, because every mode with two or more running
       channels uses the other stages.

Modes
-----

The block runs one, two or three of its channels. With three running, which
only the Large build can do, it is in voting mode, with two in lockstep and
with one in split mode. One running channel is the lead. It drives the
boundary units and has skew 0. In lockstep the other running channel is the
check channel, with skew 2. In voting mode the other two are the mid channel,
with skew 1, and the check channel, with skew 2. A channel that does not run
is fenced. The default is lockstep of the primary and the checker with the
primary leading, which is the mode that the rest of this document describes,
and the third channel is then fenced.

.. list-table:: Mode inputs
   :header-rows: 1
   :widths: 20 10 70

   * - Input
     - Bits
     - Meaning
   * - ``i_mode_run``
     - 3
     - Running channels, bit i for channel i (0 primary, 1 checker, 2 third)
   * - ``i_mode_lead``
     - 2
     - Number of the lead channel

The mode changes only through a core reset. ``i_mode_run`` and
``i_mode_lead`` are sampled in every cycle in which the synchronized core
reset is asserted, and the mode register holds the value of the last such
cycle until the next core reset, so cycle 0 runs in the new mode. A change of
the inputs outside reset has no effect. The APB registers are reset with the
core, so the system controller must hold the inputs across the reset. The
sampled value is taken as follows:

- a bit of ``i_mode_run`` for a channel that the build lacks (bit 2 in the
  Small build) is dropped;
- when no bit is left, or ``i_mode_lead`` names a channel outside the set
  that is left (3 always does), the default applies: channels 0 and 1 run and
  channel 0 leads;
- every other running set and lead is taken as it is, lockstep with the
  checker leading, lockstep of the checker and the third channel and split
  mode of the third channel included.

Inputs tied to zero therefore select the default in either build.

.. list-table:: Roles
   :header-rows: 1

   * - Running channels
     - Lead (skew 0)
     - Mid (skew 1)
     - Check (skew 2)
     - Mode
   * - 0, 1 and 2
     - 0
     - 1
     - 2
     - voting
   * - 0, 1 and 2
     - 1
     - 2
     - 0
     - voting
   * - 0, 1 and 2
     - 2
     - 0
     - 1
     - voting
   * - any two
     - either of them
     - none
     - the other
     - lockstep
   * - any one
     - that channel
     - none
     - none
     - split

In voting mode the mid channel is the first running channel after the lead in
the order lead + 1, lead + 2 (modulo 3), and the check channel is the other.

Registers, outputs, signatures and log entries name a channel by its code: 0
none, 1 primary, 2 checker, 3 third. The suspect channel of an escalation
adds 7 for unknown. ``STATUS`` shows the running channels, the lead, mid and
check channels and the fenced channels (see Error management and
registers).

Every rule of this document that names the primary belongs to the lead, and
every rule that names the checker belongs to the check channel. Where a rule
gives the checker something two cycles after the primary, a channel of skew s
gets it s cycles after the lead, so the mid channel gets it one cycle after.
Counters, log fields, signatures and the suspect channel name the physical
channel whatever its role (``COUNT[9]`` counts the primary channel's singles
in every mode, for example). Any channel that leads behaves exactly as the
primary does in the default mode. It gets its readies, its R, B, interrupt
and coprocessor presentations, its TCM data and poison flag and its
control-write ready directly, with no skew, it gets the rollback command with
distance C and the restore of C cycles back, it is not stalled after a
broadcast, it is stalled for its own re-strobe, and its covered-state reports
have age 1 (C = 2). The boundary units (commit buffer, replay buffer, TCM
checker and links) take the lead's requests: its AW, W and AR channels, its
TCM request, its interrupt acknowledge, its coprocessor requests and response
readies and its control-register writes. The requests of every other channel
go only to the comparator.

The roles are registered, so each role select adds one gate level: one in
front of each boundary unit's request inputs, one in front of each channel's
presentations (the lead's own presentations, the skew line after one or two
cycles, or zero) and one in front of each operand of the comparator.

A fenced channel is stalled from the first cycle after reset, or from its
fence (see Degradation), until the next core reset. Every valid presented to
it is low, every data field presented to it is zero (restore state and
rollback distance included, and its register-file and control-register read
data, because its files take no write), it gets no rollback and no restore,
and everything it drives is ignored. A channel fenced by a degradation is the
exception for read data: its read ports go on returning what its files held
at the fence, because a gate there would lengthen the register read path. Its covered-state checks, scrubber and
reports are off, so it raises no report and no count. In split mode the
comparator is off, so no comparator report, compare-tree disagreement or
latent-fault count can arise, and the self-tests are TCM decoder self-tests
only, one every period. Hold a fenced core in reset, or stop its clock, as
well.

Every target of the block (restore in the cycle after the error is registered,
no error-free stalls, the throttle, one egress beat per cycle with exactly N
added, the cross-domain bound) holds with any channel leading, in every mode.

Split mode
~~~~~~~~~~

In split mode one channel runs alone. Split mode gives up the duplex
comparison and keeps every check that one channel's own detectors make (TCM
SECDED, check bits on covered state, held-data codes, link cuts), with
micro-rollback for each of them. It is meant for a block whose other
channels have a permanent fault (see Escalation record).

Split mode detects no permanent fault in the lead's own logic, in its core or
in the block's decoders of its channel, because only the duplex comparison
could. A permanent fault in the lead escalates as in lockstep, and there is no
further mode to fall back to. The core's own periodic self-test and the TCM
decoder self-tests remain.

Voting mode
-----------

In voting mode the three channels of the Large build run, with the roles and
skews given under Modes. Transient errors are rolled back exactly as in
lockstep, and every detector keeps its distance. The comparator compares
every pair of channels, so when one channel differs from the two others it
can name that channel, the odd channel. A permanent fault in one channel,
which in lockstep escalates at the retry limit, here fences that channel
without a reset, and the block carries on in lockstep with the other two.
This is a degradation. A second permanent fault after it escalates with its
record, as in lockstep.

The mid channel follows every rule of a channel of skew 1. Its inputs and
presentations are the lead's of one cycle earlier, from tap 1 of the skew
line. Its covered-state read reports have C = 3, and its tag reports C = 2
when the named cycle is discarded. A broadcast in k restores it to its own
state of cycle k - C + 1 with distance C - 1 (distance 0 for C = 1). It is
stalled in cycle k + 1 after every broadcast, and in cycle k + 2 as well when
the lead re-strobes in k + 1. Its requests go only to the comparator.

.. list-table:: Rollback of C = 4 in voting mode, lead 0, after an output
   mismatch in cycle 10
   :header-rows: 1

   * - Cycle
     - Lead (channel 0)
     - Mid (channel 1)
     - Check (channel 2)
     - Block
   * - 10
     - executes 10 (bad output)
     - executes 9
     - executes 8
     -
   * - 12
     - executes 12
     - executes 11
     - executes 10
     - compares the outputs of 10, the lead's from two cycles back and the
       mid's from one
   * - 13
     - executes 13
     - executes 12
     - executes 11
     - report r = 13, age 3, registered
   * - 14
     - restore strobe, state of 10
     - rollback C - 1 = 3, state of 11 (its cycle 10)
     - rollback C - 2 = 2, state of 12 (its cycle 10)
     - broadcast k = 14, C = 4, odd channel 0 known
   * - 15
     - replays 10
     - stalled
     - stalled
     -
   * - 16
     - replays 11
     - replays 10 with the lead's inputs of 15
     - stalled
     -
   * - 17
     - replays 12
     - replays 11
     - replays 10 with the lead's inputs of 15
     -

Voter
~~~~~

The Large build has three compare trees and the Small build two. In voting
mode tree 0 compares the lead with the check channel, tree 1 the lead with
the mid channel and tree 2 the mid channel with the check channel. In
lockstep trees 0 and 1 both compare the lead with the check channel, as the
two trees of the Small build do, and tree 2 is idle. Every tree compares the
comparator groups at the one compare point: the lead's outputs and state list
delayed by two cycles, the mid channel's by one and the check channel's as
they come. Every comparator report therefore has C = 4, whichever pair
reports.

A pair is compared in cycle t + 2 for the lead's cycle t. Its output groups
are compared when the lead was not stalled in t, t has not been discarded,
and neither channel of the pair was stalled in its own cycle t + s. Its state
group is compared when the lead was not stalled in t and neither channel of
the pair was stalled in t + s. A pair with a fenced channel is never
compared. Payloads follow the rules of Detectors and distances.

A group is reported when any pair compared in that cycle differs in it.
Every comparator report rolls back every running channel, with C = 4, because
a channel that trails the lead can only be brought level with the others by
restoring all of them.

.. list-table:: Odd channel of one group
   :header-rows: 1

   * - Lead and mid
     - Lead and check
     - Mid and check
     - The group names
   * - differ
     - differ
     - agree
     - the lead
   * - differ
     - agree
     - differ
     - the mid channel
   * - agree
     - differ
     - differ
     - the check channel
   * - differ
     - differ
     - differ
     - no channel
   * - differ
     - agree
     - agree
     - no channel, and a latent comparator fault
   * - agree
     - differ
     - agree
     - no channel, and a latent comparator fault
   * - agree
     - agree
     - differ
     - no channel, and a latent comparator fault

A report names an odd channel only when every group reported in its report
cycle (the state group compared in that cycle and the output groups compared
in the cycle before) names the same channel. It names none when two groups
name different channels or any group names none, when the report cycle also
has a delay-stage parity report, kept or not, and when a reported group was
compared in a cycle in which one of its trees was under self-test, because
that group has only two pair results then. The odd channel is worked out from
registered pair results in the cycle after the report, off the path that sets
C. It goes into the report's signature (see Escalation record), the log entry
and ``COUNT[16]`` to ``COUNT[18]``, by physical channel.

One pair that differs while the other two agree is a set of results that no
single odd channel explains, so one of the three trees is wrong. It is a
latent comparator fault, counted in ``COUNT[7]`` and raising ``IRQ_STATUS``
bit 2 at most once a cycle, as a disagreement of the two trees is in
lockstep. The group is still reported, because the tree that differs may be
the one that is right. The group under self-test is left out of this check in
the cycle of the test. In voting mode the comparator self-test walks the
three trees (see Error management and registers).

Delay-stage parity
~~~~~~~~~~~~~~~~~~

A delay stage that is not inside one channel lies outside every channel's
fault region, yet in voting mode it feeds two channels or serves whichever
channel holds a role. A stuck bit there makes two channels agree against a
healthy third, and the vote would fence the healthy one. Such stages are the
two stages of the skew line and the comparator's delay stages, together with
the role selects in front of the comparator's operands. In voting mode each
of them carries even parity, and a parity error is a report that names no
channel.

Stage 1 of the skew line (``skew_d1_r``) holds the lead's presentations of
the cycle before and feeds the mid channel (tap 1) and stage 2. Stage 2
(``skew_d2_r``) feeds the check channel (tap 2). One parity bit covers the
fields of a stage that no channel decodes: every valid and ready
(``csr_wr_ready``, ``awready``, ``wready``, ``arready``, ``bvalid``,
``rvalid``, ``irq_valid``, and ``cop_req_ready`` and ``cop_rsp_valid`` of each
port), the TCM held flag, the three poison copies and the TCM codeword, 87
bits in all. The TCM codeword has check bits, but every channel takes a live
word raw, so they protect nothing on the way. The R, B, interrupt and
coprocessor response codewords are left out, because each channel decodes and
corrects its own copy. The bit is computed from the lead's presentations as
they enter stage 1 and moves with them into stage 2. The output of each stage
is checked in every cycle in which the channel at its tap takes the tap's
presentations, that is while the block is in voting mode and that channel
runs and is not stalled. Stage 1 is therefore checked when the mid channel
is not stalled, and stage 2 when the check channel is not stalled. The
result is registered, so a parity error found in cycle w is reported in
w + 1. A stalled channel takes nothing from its tap, and a report from its
stall would name a cycle that it never executed (before cycle 0 in the
first cycles after reset, where it would escalate with cause 4).

For the comparator, each channel computes the even parity of each comparator
group of its own outputs and state list, one bit a group, before any role
select. The bits travel with the channel's operand through the role select
and the delay stages (two for the lead, one for the mid channel, none for the
check channel) and are checked where each operand enters the compare trees,
for every group in every cycle in which the operand takes part in a compare
of that group. The parity covers every bit of the group, payloads whose valid
is low included, and is checked on the operand before a self-test flip goes
in. The state group's result is reported with the state report of that
compare and the output groups' results are registered with theirs.

.. list-table:: Parity check points
   :header-rows: 1

   * - Code
     - Check point
     - Covers
     - Report
     - Age, C
   * - 0
     - Skew-line tap 1
     - stage 1
     - w + 1, found in w, where the mid channel used the lead's cycle w - 1
     - 2, 3
   * - 1
     - Skew-line tap 2
     - stages 1 and 2
     - w + 1, found in w, where the check channel used the lead's cycle
       w - 2
     - 3, 4
   * - 2
     - Lead operand
     - role select, two delay stages
     - as a comparator report of the same group and cycle
     - 3, 4
   * - 3
     - Mid operand
     - role select, one delay stage
     - as a comparator report of the same group and cycle
     - 3, 4
   * - 4
     - Check operand
     - role select
     - as a comparator report of the same group and cycle
     - 3, 4

A parity report of an operand is kept, dropped and retargeted exactly as a
comparator report of the same group and cycle would be. A comparator report
in a report cycle with any parity report names no odd channel. At tap 2 and
at the operands, the parity report and the comparator report that the same
fault causes fall in the same report cycle. At tap 1 the comparator report
would come a cycle later, and the rollback that the parity report sets has
discarded its cycle by then, so it is dropped. A fault in stage 1 is also
found at tap 2 a cycle after tap 1, in a cycle that the same rollback has
discarded.

Parity is checked only while three channels run. In lockstep and split mode,
in either build, no parity is checked and the block behaves exactly as the
rest of this document describes. That is enough, because with two channels
the comparator never names a channel. A stuck bit in a stage reaches one side
of the one compare, shows as a mismatch that names no channel, and at the
retry limit escalates with the suspect unknown, so it never fences a channel.

Degradation
~~~~~~~~~~~

A degradation fences a channel without a reset. It happens only in voting
mode, and only while bit 4 of ``CONTROL`` is set, which it is after reset.
With the bit clear, voting mode escalates as lockstep does. Two escalations
can become a degradation:

- A retry-limit escalation (cause 2) whose run the classifier marks permanent
  with a verdict that names one channel c: every candidate left that names a
  channel names c, at least one does, and no delay-stage parity candidate is
  left. A covered-state candidate (the restore check included) names its
  channel, and a comparator candidate its odd channel.
- A stored-state escalation (cause 7) whose doubles, in the report cycle, are
  all in channel c's state. While degradation is enabled in voting mode, a
  double is also a report of its channel. A double found by a read or tag
  check has the age that a single found there would have, one found by the
  scrubber the age of a read report of the scrub read's cycle, and one in a
  restored snapshot, found in the cycle after the restore, names the restore's
  target, as a restore check does. A double whose named cycle an earlier
  broadcast has discarded is not a kept report and sets no distance, so it
  escalates at once with cause 7 and its own record, as in lockstep, and is
  not deferred. A kept restore-check report of channel c,
  with no other channel's restore-check report kept in its report cycle, is
  also counted as a double of c. It keeps its own distance (C + 3, or C + 4
  after a re-strobe), and its signature is the restore check's (structure 8)
  even when c has another finding in that cycle.

The restore-check rule exists because a stuck restore path cannot reach the
retry limit. Each retry restores again, and its restore-check report gives a
distance 3 above that of the retry, so the second report passes N and
escalates with cause 1 before the limit is reached. Restore-check reports of two or more channels in one
report cycle stay ordinary reports, because a fault that reaches several
restores lies outside the channels. A restore-check report counted as a
double that cannot broadcast, for example with C + 3 above N, escalates with
cause 7, which ranks above cause 1.

Where the block would escalate with cause 2 or 7 in report cycle r, it
broadcasts the rollback instead, as an ordinary retry in k = r + 1, with C
set by the kept reports as usual. It does so only when the report cycle has
no cause of escalation but these two and its kept reports allow a broadcast
(C at most N, no cycle before cycle 0 named). The classifier works on report
cycle r in cycle k, as it does for every record, and its verdict takes effect
in k + 1:

- with a verdict naming channel c, c is fenced from cycle k + 1 until the
  next core reset, and the block carries on in lockstep with the other two;
- without one, the block escalates in k + 1, the first cycle of the safe
  state, with the record that it would have had in r (cause, signature,
  suspect channel and permanent mark), one cycle later than lockstep would.
  No broadcast is given in k + 1, even when a report of cycle k asked for
  one.

The broadcast in k counts as a retry like any other, so after a retry-limit
deferral without a verdict the retry count reads one above the limit in the
safe state.

Cycle k decides its own reports as usual, with two exceptions. The retry
limit does not apply to them, because the verdict of the same cycle either
fences a channel, which starts a new run, or escalates. A double found in k,
a restore-check report counted as one included, is not a report of k:

- a double of the channel that the verdict of k fences is dropped with the
  fence and does not escalate, so that a word read in two consecutive cycles,
  whose second read finds the double again in k, fences its channel;
- a double of any other channel escalates at once with cause 7 and is not
  deferred again.

An escalation decided in k takes precedence over the verdict: no channel is
fenced, the record is that of cycle k, and every double of k counts for it,
that of the channel the verdict named included. A broadcast decided in k
falls in k + 1, together with the fence, and is the first broadcast of the
new run.

.. list-table:: Fence from cycle k + 1
   :header-rows: 1
   :widths: 12 63 25

   * - Fenced
     - Change
     - Cost beyond the rollback
   * - Mid
     - Nothing else changes.
     - none
   * - Check
     - The mid channel becomes the check channel, with skew 2. By the stall
       rule it is stalled in k + 2 as well as in k + 1, and in k + 3 it
       replays the lead's cycle k + 1 from tap 2.
     - one stall of the new check channel, none of the lead
   * - Lead
     - The mid channel becomes the lead. The old lead's work in k + 1 is
       discarded as in a lead re-strobe, so k + 1 is a lead cycle without
       work, the lead void. The boundary units see a stalled lead in it, and
       the coordinator treats it as a lead re-strobe. The new lead is stalled
       in k + 1, which is its ordinary stall as the mid channel, replays cycle
       k - C in k + 2 with no skew and takes its presentations directly from
       then on. The check channel is stalled in k + 1 to k + 3, one more
       cycle by the stall rule, and replays in k + 4.
     - one lead cycle, as a lead re-strobe costs

A degradation therefore costs at most one stall beyond its rollback. A
re-strobe in cycle k + 1 is handled as follows:

- a re-strobe of the channel fenced in k + 1 is void: no strobe is given and
  no channel is stalled for it, so the fence rule alone sets the others'
  stalls;
- after a lead fence, a re-strobe of the new lead in k + 1 falls in the lead
  void and adds nothing;
- a re-strobe of a lead that is not fenced adds its cycle as usual, and the
  stall rule gives the other channel its extra stall (after a check fence the
  new check channel is then stalled in k + 1 to k + 3);
- a broadcast in k + 1 takes precedence over the lead void, as it does over a
  re-strobe. The new lead then takes that broadcast with its own distance, no
  cycle is void, and the stalls follow from the broadcast.

The fence ends the retry run. It clears the retry count, the retry window
and the run's candidates, so the first broadcast from k + 1 on starts a new
run and is not a retry, and the two channels left have the whole retry limit
for their own errors. The
restore target, the replay logs, the commit buffer, the TCM checker and the
links work in the lead's timeline and see nothing of the fence but the lead
void.

.. list-table:: Lead fenced by the broadcast of cycle 14, C = 4, lead 0
   :header-rows: 1

   * - Cycle
     - Channel 0
     - Channel 1
     - Channel 2
     - Block
   * - 14
     - restore strobe, state of 10
     - rollback 3, state of 11 (its cycle 10)
     - rollback 2, state of 12 (its cycle 10)
     - broadcast k = 14, C = 4, verdict names channel 0
   * - 15
     - fenced
     - stalled, now the lead
     - stalled
     - lead void
   * - 16
     - fenced
     - replays 10
     - stalled
     -
   * - 17
     - fenced
     - replays 11
     - stalled
     -
   * - 18
     - fenced
     - replays 12
     - replays 10 with channel 1's inputs of 16
     -

.. list-table:: Check channel fenced by the broadcast of cycle 14, C = 4,
   lead 0
   :header-rows: 1

   * - Cycle
     - Channel 0
     - Channel 1
     - Channel 2
     - Block
   * - 14
     - restore strobe, state of 10
     - rollback 3, state of 11 (its cycle 10)
     - rollback 2, state of 12 (its cycle 10)
     - broadcast k = 14, C = 4, verdict names channel 2
   * - 15
     - replays 10
     - stalled
     - fenced
     -
   * - 16
     - replays 11
     - stalled, now the check channel
     - fenced
     -
   * - 17
     - replays 12
     - replays 10 with the lead's inputs of 15
     - fenced
     -

The channel that changes its role at a fence changes its skew, from 1 to 0 or
from 1 to 2, and a later rollback to a target before the fence uses its old
skew (see Timing conventions). In the Large build, the broadcast of cycle 100
with C = 4 fences the lead, channel 0, and channel 1 leads from cycle 102. In
cycle 101 a link report names the lead's cycle 95, which is older than the
fence's target 96, so the broadcast of cycle 102 has C = 7. Channel 1 had
skew 1 in cycle 95, so it goes back to its own cycle 96 with distance 6, and
channel 2, with skew 2, to its own cycle 97 with distance 5. With the new
skew of 0, channel 1 would restore its own cycle 95, which is the start of
the lead's cycle 94, and would send the requests of cycle 94 into the commit
buffer a second time.

.. list-table:: A report older than the fence, C = 7 after a lead fence
   :header-rows: 1

   * - Cycle
     - Channel 1
     - Channel 2
     - Block
   * - 100
     - rollback 3, its state of 97
     - rollback 2, its state of 98
     - broadcast k = 100, C = 4, verdict names channel 0
   * - 101
     - stalled, now the lead
     - stalled
     - lead void, link report naming 95
   * - 102
     - rollback 6 (7 - s(95) = 7 - 1), its state of 96
     - rollback 5 (7 - 2), its state of 97
     - broadcast k = 102, C = 7
   * - 103
     - replays 95
     - stalled
     -
   * - 104
     - replays 96
     - stalled
     -
   * - 105
     - replays 97
     - replays 95 with channel 1's inputs of 103
     -

The invalidations of the delayed-write ring and the sparse buffer, the
invalidate-write count and the drop at the full window of both channels use
the same distances.

Each degradation leaves a record: the fenced channel, the cause that it
replaced (2 or 7) and the signature that named the channel, which is the
record's signature of the retry-limit escalation or the covered-state
signature of the double (the restore check's, for a restore-check report
counted as a double). It is on the outputs below from cycle k + 1 until
core reset, and zero before. It is in ``DEGRADATION`` and ``STATUS`` from the
cycle after, the log writes an entry in k + 1, and ``IRQ_STATUS`` bit 3 is
set.

.. list-table::
   :header-rows: 1

   * - Output
     - Bits
     - Contents
   * - ``o_degrade_channel``
     - 2
     - the fenced channel's code, 0 until a degradation
   * - ``o_degrade_cause``
     - 3
     - the cause that the degradation replaced, 2 (retry limit) or 7
       (stored state)
   * - ``o_degrade_signature``
     - 24
     - the signature that named the channel, laid out as under Escalation
       record

The block needs nothing from the system controller to carry on after a
degradation. The system controller should stop the fenced core's clock or
hold it in reset, and should leave the channel out of the running set at
later core resets after a cause-2 degradation, which marks a permanent
fault. A cause-7 degradation can come from two upsets in one word, so the
channel may run again after the next core reset. A second cause-7
degradation of the same channel with the same signature is a permanent
fault.

Targets and timing
~~~~~~~~~~~~~~~~~~

In voting mode, and after each kind of degradation, the block meets the
targets of lockstep: restore in the cycle after the error is registered, no
error-free stalls, the throttle under 1%, one egress beat per cycle with
exactly N added, and the cross-domain bound. A degradation costs at most one
stall beyond its rollback, as the fence table gives.

The 3:1 role selects add one gate level to the path from the lead's request
ports to the boundary units. In both builds the check channel's state operand
passes one role select before the compare trees, and in the Large build the
OR of the pairs' results adds one more level to the path from the check
channel's state list to the coordinator. The vote and the classifier's
verdict stay a cycle behind the decision.

Fault injection in voting mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tests deposit or force bits in these places from outside, below
``pml_top_large.u_top``. The third channel's covered state has the paths of
Fault-injection points below ``g_third.u_third_chan``, and its presentation
decoders those of the checker's decoders below ``g_third.u_third_present``.
The third channel's instances sit in the generate block ``g_third``, which
only the Large build elaborates.

.. list-table:: Voting-mode storage
   :header-rows: 1
   :widths: 30 35 35

   * - Storage
     - Path
     - Layout
   * - Skew line, stages 1 and 2
     - ``u_lockstep.skew_d1_r``, ``u_lockstep.skew_d2_r``
     - as in Skew line fields
   * - Skew-line parity
     - ``u_lockstep.skew_d1_parity_r``, ``u_lockstep.skew_d2_parity_r``
     - one bit each, moving with its stage
   * - Lead operand, state list
     - ``u_lockstep.lead_state_d1_r``, ``u_lockstep.lead_state_d2_r``
     - ``STATE_W`` bits
   * - Lead operand, output groups
     - ``u_lockstep.lead_outputs_d1_r``, ``u_lockstep.lead_outputs_d2_r``
     - the output groups packed from the top in comparator order, register
       writes highest and read addresses lowest
   * - Lead operand parity
     - ``u_lockstep.lead_parity_d1_r``, ``u_lockstep.lead_parity_d2_r``
     - 8 bits, bit i for group i
   * - Mid operand
     - ``u_lockstep.mid_state_d1_r``, ``u_lockstep.mid_outputs_d1_r``,
       ``u_lockstep.mid_parity_d1_r``
     - as the lead operand
   * - Group parity of each channel (a net, for a force)
     - ``u_pri_bundle.o_parity``, ``u_chk_bundle.o_parity``,
       ``g_third.u_third_bundle.o_parity``
     - 8 bits, bit i for group i
   * - Outputs of the operand role selects (nets, for a force)
     - ``u_lockstep.lead_select``, ``u_lockstep.mid_select``,
       ``u_lockstep.check_select``
     - the state list in the top ``STATE_W`` bits, then the output groups as
       above

Each stage is loaded at every clock edge. A flip deposited into a stage in
cycle t is seen by the stage's own consumer in cycle t and moves into the
next stage at the end of t. A flip in ``skew_d1_r`` therefore reaches the mid
channel in t and the check channel in t + 1, one in a first lead stage
reaches the compare in t + 1, and one in ``skew_d2_r``, a second lead stage
or a mid stage is seen in t only. A parity bit moves with its stage.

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
high in a cycle that is neither a broadcast nor stalled. A channel of skew s
gets the lead's ready of s cycles earlier. The sparse buffer holds at most M
accepted writes of the last N cycles. The ready depends on registered state
only: outside a stalled cycle, it is low in cycle x exactly when M writes
were accepted in cycles x - N + 1 to x - 1. Like every ready to the primary,
it is low in a stalled cycle. Writes discarded by a rollback no longer count. A write refused by the ready waits in the core, which is the
only stall the block imposes on error-free work. A write offered in a broadcast
cycle is not accepted. An accepted write that the buffer cannot hold (only
possible in a channel whose state differs from the lead's) is an overflow and
escalates, in voting mode too. What the control file holds after such a write
is free.

State list
~~~~~~~~~~

The state list is recorded every cycle in a ring of N snapshots. The restore
data of the broadcast cycle is the snapshot of cycle k - C, read directly from
the ring, so the core loads it in the same cycle.

Check bits on covered state
---------------------------

Every covered stored word of each channel carries check bits, so that no
single upset in covered state leads to an escalation and no double upset goes
unreported. The covered stored state is the shadow ring, the delayed-write
ring, the sparse buffer, the register file and the control file.

Codes
~~~~~

- A 64-bit word or snapshot slice uses the (72,64) code of the TCM (see
  TCM). A word of any other width, the 32-bit registers of the Small
  build included, uses the extended Hamming code of the held data (see
  Held-data protection): 7 check bits on 32 bits.
- The valid bit and the tag of each delayed-write entry form one codeword:
  data ``{valid, tag}`` (6 bits, valid on top) with 5 check bits. A
  sparse-buffer entry's ``{valid, tag}`` is 7 bits with 5 check bits.
- A snapshot is cut into 64-bit slices from bit 0; a last slice narrower than
  64 bits uses the extended Hamming code. Both builds have whole slices: 16 in
  Large and 8 in Small.
- A cleared entry is the all-zero codeword: valid 0, tag 0, check bits 0.

A single error is one flipped bit of a codeword, data or check bits. A double
error is any non-zero syndrome that names no single bit, which includes every
two-bit error; three or more flips can look like a single and be miscorrected.

Where the check bits are made
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The state list comes straight from the core's flops, so each slice is encoded
in the cycle it arrives and the snapshot is written with its check bits. The
snapshot of a cycle is written at its end, except in a broadcast cycle and in
a re-strobe cycle (below), whose work is discarded; those slots keep their
older contents and are never a restore target.

Register and control-register writes are encoded in the cycle of the write as
well. The check bits of the data and of ``{valid, tag}`` are computed from the
write port's inputs and written at the end of the write cycle s, at the same
edge as the data and the tag, into check arrays beside the data. The encoders
sit on the write side, so the read path still takes the raw word. From the end
of s the entry is an ordinary codeword: the tag check of s + 1 covers it, and so
does the read check of a read in s + 1. An upset can never meet an entry
without its check bits.

A retire moves the stored data with its check bits into the file word named
by the corrected tag, so the word is protected end to end and is never
encoded again. A repair writes the corrected codeword as its decoder gives
it, so no word is encoded anywhere but at its write. An entry that a rollback
or a retire clears becomes the all-zero codeword.

Read checks
~~~~~~~~~~~

The read data path is unchanged: a read port returns the raw word in the same
cycle, with no decode and no check bits on the way. Each register-file read
port registers, at the end of read cycle t, the word it returned with its
source (a file word by address, or a buffer entry by slot and port), and in
t + 1 it fetches that word's check bits through a read of its own. An entry's
check bits change only at its write and by a repair of the same word, so
they still belong to the word returned. The one exception is an entry that
retires at the end of t while its ring slot is written again: its check bits
are fetched in t + 1 from the file word it retired into. A register-file
word that a retire replaces at the end of t is not checked, because its check
bits are gone. The control-register read port, which is not on a critical
path, registers the whole codeword in t, so it checks such a word too, and
only its repair is dropped (see Repairs). A read of a file word that was never
written returns zero and is not checked, and neither is a read that returns
no word, or a read of an entry whose tag
check finds an error in its valid bit or tag in t (its data may never have
been written, and the tag report covers the read). A read of an entry whose
tag check finds only a check-bit single is checked as usual. In t + 1 a decoder per read port checks the codeword:

- a single error in a data bit is a report in cycle t + 1 with age 1 in the
  channel's own cycles (C = 2 for the lead, and C = 2 + s for a channel of
  skew s, whose report is aged in the lead's timeline), and the corrected
  codeword is written back through the repair port;
- a single error in a check bit means that the word the core read was right.
  It raises no report, and the corrected codeword is written back and counted
  in the same way. A check bit stuck in one word is therefore repaired on
  every read of it and never rolls back;
- a double error escalates with cause 7 (stored state), or in voting mode
  can fence the channel instead (see Degradation).

Reads are checked in every cycle out of reset, stalled or not. A report whose
named cycle is discarded is dropped by the coordinator like any other, but its
repair still lands.

Tag checks
~~~~~~~~~~

A flipped tag or valid bit misdirects reads and retires without any read
seeing a bad codeword. Every entry of the delayed-write ring and the sparse
buffer therefore has its ``{valid, tag}`` codeword decoded in every cycle r, an
entry written in r - 1 included:

- a single in the valid bit or the tag is corrected at the end of r (the
  entry's own flops) and is a tag report in cycle r with age 1 in the
  channel's own cycles, because the reads of r - 1 may already have used the
  flipped bit. When cycle r - 1 is
  discarded the report names cycle r instead (see Coordinator), because the
  reads of r used the flipped bit too;
- a single in a check bit is corrected at the end of r and counted, with no
  report, because the valid bit and tag that were used are right;
- a retire in r uses the corrected valid bit and tag;
- a double escalates with cause 7.

Reads in cycle r use the raw tags, so the tag decoders stay off the read path.
A clear or a new write of the entry at the end of r wins over the correction.

Repairs
~~~~~~~

Each channel's register file with its delayed-write ring has one repair port,
and so has its control file with its sparse buffer. A repair writes the
corrected codeword, data and check bits, as the decoder of the read or scrub
check gave it.

- A single found in cycle t + 1 by the read of cycle t lands at the end of
  t + 2, which is the broadcast cycle of its report. The broadcast never
  squashes it: it clears only the entries of cycles t and later, and the repair
  targets an older entry or a file word. The replay therefore reads good data.
- A repair aimed at a buffer entry follows the entry: if the entry retires at
  the end of t or t + 1, the repair goes to the file word it retired into; if
  it retires at the end of t + 2, the retire writes the repaired word into the
  file. A repair aimed at an entry that a rollback clears is dropped.
- A repair aimed at a file word is dropped when a retire writes that word at
  the end of t, t + 1 or t + 2, because the newer write wins.
- When several read-port singles are found in one cycle, the lowest-numbered
  read port's word is repaired, then the scrubber's. The others are still
  reported, and the replay finds them again and repairs them one per
  rollback, so each further distinct upset word read in the same cycle adds
  one rollback, counted as a retry. Tag singles are corrected all at once, and
  they do not use the repair port.

Restore
~~~~~~~

The restore data of the broadcast cycle k is unchanged: the raw slices of the
snapshot of cycle k - C go to the core, with no decode on the path. In
parallel each channel computes every slice's syndrome and registers it at the
end of k with the snapshot's slot. In cycle k + 1:

- if every syndrome is zero, nothing more happens, which is the normal case;
- if every single error is in a check bit and no slice holds a double, the
  state the core loaded was right. Nothing more happens, and the singles are
  counted;
- otherwise the channel gives its restore strobe again, with the same
  snapshot read again from the ring and every single-error slice corrected,
  and the core loads it at the end of k + 1. This is a re-strobe. A double in
  any slice escalates with cause 7 (the re-strobe is still given);
- a broadcast in k + 1 takes precedence: it restores its own snapshot and no
  re-strobe is given for the earlier one, but a double found in the earlier
  snapshot still escalates.

A broadcast in k + 1 always has a distance of 2 or more, because every report
of cycle k that could give C = 1 names cycle k, which the broadcast in k
discards. It therefore rolls back every running channel that does not lead as
well, and no channel re-strobes in k + 1.

A re-strobe of the lead stalls the lead in cycle k + 1 (``o_pri_stall`` high
with ``o_pri_restore_valid`` in the default mode), and cycle k + 1 becomes a
discarded cycle: no report may name it and no unit keeps its work. The lead
replays cycle k - C in cycle k + 2 instead of k + 1, and every presentation
that the lead would have received in k + 1 moves to k + 2 (the TCM history
word of cycle k - C among them). Every other running channel, of skew s, is
stalled in k + 1 to k + s after every broadcast and, by the stall rule, also
in k + 1 + s, so it replays in k + 2 + s with the inputs of the lead's cycle
k + 2 and the skew is kept. The checker in lockstep is therefore stalled in
k + 1 to k + 3 and replays in k + 4. A re-strobe of a channel that does not
lead falls in its stall and changes nothing else, and a re-strobe of a
channel fenced in k + 1 is void (see Degradation). For the coordinator the
re-strobe cycle acts as the restore cycle: a state report about the state of
k + 2 names the cycle before the snapshot's cycle, as for the first cycle
after a restore.

A restore from an upset snapshot therefore takes one more cycle than a clean
one. A channel rolled back by distance 0 restores its current state, which is
not stored and not checked.

Restore check
~~~~~~~~~~~~~

A restore can also fail on its way to the core, in the block's restore path or
in the core's load. In the first cycle after each restore strobe that a
running channel gets (cycle k + 1 after the broadcast in k, k + 2 after a
re-strobe in k + 1), the channel encodes the state list it presents and
compares the check bits with those of the state the restore loaded,
registered in the restore or re-strobe cycle. The result is registered, so a
difference is reported in the cycle after the check (k + 2, or k + 3 after a
re-strobe), because the encoder on the state port and the coordinator's
decision do not fit in one cycle. These are the stored check bits
corrected by the slice's syndrome, so a check-bit single in the snapshot, or a
data single about to be re-strobed, raises nothing, and after a re-strobe
they are the corrected slices' check bits. Any difference is a
restore-check report of that channel. It names the lead's cycle k - C, the
target of the restore it checks, for every channel whatever its skew, so it
gives a distance of C + 3 after a broadcast and C + 4 after a re-strobe, and
above N it escalates with cause 1 like any other report. In voting mode with
degradation enabled, a restore-check report of one channel alone is instead
counted as a double of that channel, so that a stuck restore path fences its
channel (see Degradation). A channel rolled back by distance 0, or not rolled
back (C below its skew), has no restore to check. In split mode the restore check is the only check of the restore
path.

Scrubbing
~~~~~~~~~

Words in the register file and the control file can stay unread for a long
time, so a scrubber in each channel walks them through a read port of its
own: register-file words 0 to 31, then control-file words 0 to 63, then again.
It reads one word every ``SCRUB_INTERVAL`` cycles (the register, reset value
256, so a sweep of 96 words takes 24,576 cycles, 61 us at 400 MHz); 0 stops it
where it is. The scrub read of cycle t is decoded in t + 1: a single is
repaired through the repair port at the end of t + 2, with the lowest
priority, and is dropped if the word is written at the end of t, t + 1 or
t + 2 or if the port is taken; a double escalates with cause 7. A scrub
single raises no report, because no work used the word. A dropped scrub
repair is found again in the next sweep, or by a read. The scrubbers of all
running channels step in the same cycles. ``SCRUB_PROGRESS`` gives the lead's
next word and the number of sweeps completed.

The first scrub read after reset is in cycle ``SCRUB_INTERVAL`` - 1, counted
from cycle 0, and the reads follow every ``SCRUB_INTERVAL`` cycles. An
interval written below the cycles counted since the last read reads in the
next cycle. An interval of 0 holds the walker and clears its count, so the
first read after the interval leaves 0 comes that many cycles later.

The shadow ring, the delayed-write ring and the sparse buffer are rewritten
within N cycles, so they are not scrubbed; their tags are checked every cycle
instead.

Counting and logging
~~~~~~~~~~~~~~~~~~~~

``COUNT[9]``, ``COUNT[10]`` and ``COUNT[13]`` count the cycles in which the
primary, the checker and the third channel, respectively, found at least one
single error in their covered state
(read, tag or scrub check, or the decode of a restored snapshot), check-bit
singles included. A restore-check report is not a single error and is not
counted there. The checks go on in the safe state and their singles are still
counted.

``COUNT[11]`` counts the cycles in which an entry with a corrected single
error leaves a boundary buffer (an egress handshake of an AW, W or AR entry,
or the primary's handshake of an R, B or interrupt entry), and the cycles in
which the primary receives a TCM history or correction-entry word with a
corrected single (see TCM). An entry delivered again after a rollback counts
again, and a corrected burst length, which leaves with no entry of its own, is
not counted. ``COUNT[12]`` counts the cycles in which the primary takes a
coprocessor response with a corrected single error. Request payloads are
corrected in the port's clock domain and are not counted.

Every double error in covered state escalates with cause 7, and the
escalation's log entry names the channel and the structure. In voting mode a
double confined to one channel fences that channel instead, and a
restore-check report of one channel counts as such a double (see
Degradation).

What each upset does
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Upset (one channel of skew s)
     - Single
     - Double
   * - Snapshot slice, restored
     - re-strobe in k + 1, one more cycle, no report (nothing for a check
       bit)
     - escalation, cause 7, in k + 1
   * - Snapshot slice, never restored
     - overwritten within N cycles, nothing
     - nothing
   * - Ring or sparse-buffer data, read
     - report, C = 2 + s, repair
     - escalation
   * - Ring or sparse-buffer data, not read
     - retired with it into the file, found there
     - same
   * - Ring or sparse-buffer valid or tag
     - report, C = 2 + s, corrected at once; C = 1 + s when the cycle before
       is discarded
     - escalation
   * - Entry in the cycle after its write, read in that cycle
     - report, C = 2 + s, repair
     - escalation
   * - A check bit of any covered codeword
     - no report, repaired or corrected, counted
     - escalation, as a double in the data
   * - Register-file or control-file word, read
     - report, C = 2 + s, repair
     - escalation
   * - Register-file or control-file word, not read
     - repaired by the scrubber
     - escalation when scrubbed
   * - Two words read in one cycle, one single each
     - two rollbacks, the second a retry
     -

Fault-injection points
~~~~~~~~~~~~~~~~~~~~~~

Tests deposit flips into these flops from outside, below ``u_pri_chan``,
``u_chk_chan`` and, in the Large build, ``g_third.u_third_chan``; the design
has no injection hook. The delayed-write ring writes slot ``u_irf.slot_r`` at
the end of the current cycle and the shadow ring slot ``u_shadow.slot_r``; the
slot of the cycle before is one lower, modulo N.

.. list-table::
   :header-rows: 1

   * - Storage
     - Path
     - Layout
   * - Ring entry data, port p, slot s
     - ``u_irf.g_port[p].u_data.mem_r[s]``
     - ``XLEN`` data bits
   * - Ring entry check bits
     - ``u_irf.g_port[p].u_check.mem_r[s]``
     - 8 (Large) or 7 (Small) check bits
   * - Ring entry valid and tag
     - ``u_irf.tag_code_r[s][p]``
     - ``{check[4:0], valid, tag[4:0]}``
   * - Register file word a
     - ``u_irf.u_file.mem_r[a]``
     - ``{check, data}``
   * - Sparse-buffer entry data, entry e
     - ``u_csr.u_data.mem_r[e]``
     - ``XLEN`` data bits
   * - Sparse-buffer entry check bits
     - ``u_csr.u_check.mem_r[e]``
     - check bits
   * - Sparse-buffer valid and tag
     - ``u_csr.tag_code_r[e]``
     - ``{check[4:0], valid, tag[5:0]}``
   * - Control file word a
     - ``u_csr.u_file.mem_r[a]`` and ``u_csr.u_file_check.mem_r[a]``
     - data, and its check bits, in two arrays of at most 4,096 bits
   * - Snapshot of slot s
     - ``u_shadow.g_bank[b].u_ring.mem_r[s]``
     - the stored snapshot is the slices' codewords ``{check_i, slice_i}``
       placed one after the other from bit 0 (72 bits each), cut into banks
       of ``ceil(width / banks)`` bits from bit 0; Large has 3 banks of 384
       bits, Small 1 bank of 576

The sparse buffer writes entry ``u_csr.tail_r`` on the next accepted write
and retires entry ``u_csr.head_r``.

Egress
------

The primary's AW, W and AR handshakes enter three queues. The checker's
requests go only to the comparator.

- An entry handshaked in cycle h is presented on the egress no earlier than
  cycle h + N, and exactly in cycle h + N when no entry is ahead of it and the
  queue's egress ready allows. With the egress always ready, one write beat per
  cycle is sustained with exactly N cycles of added latency.
- In cycle h + N the entry's valid is gated by a broadcast of C = N, which
  discards the entry. A broadcast of smaller C does not delay it. Once a valid
  is presented it stays high with a stable payload until accepted.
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
- The SoC-side ready of a log falls only when the log is full. In both builds
  the logs hold 16 R beats, 8 B responses and 4 interrupts.
- Each log keeps its own order. The order between R, B and interrupts is free.

Held-data protection
--------------------

Every entry that the commit buffer or the replay buffer holds carries check
bits from the cycle it is written until it leaves. W and R data use the
(72,64) code of the TCM on each 64-bit lane. Every other field group is one
codeword of the extended Hamming code described under Link check bits.

.. list-table:: Boundary fields and their codes
   :header-rows: 1

   * - Structure
     - Codeword
     - Data bits (Large, Small)
     - Check bits (Large, Small)
   * - AW queue, AR queue
     - id, addr, len, size, burst, lock, cache, prot, qos
     - 61, 61
     - 8, 8
   * - W queue
     - Each 64-bit lane of wdata
     - 64, 64
     - 8, 8
   * - W queue
     - wstrb and wlast
     - 17, 9
     - 6, 5
   * - Burst lengths
     - awlen of a presented AW whose WLAST has not left
     - 8, 8
     - 5, 5
   * - R log
     - Each 64-bit lane of rdata
     - 64, 64
     - 8, 8
   * - R log
     - rid, rresp and rlast
     - 7, 7
     - 5, 5
   * - B log
     - bid and bresp
     - 6, 6
     - 5, 5
   * - Interrupt log
     - Interrupt identifier
     - 8, 8
     - 5, 5

A single flipped bit in a codeword, in data or check bits, is corrected where
the entry is used, and nothing is reported. Flips in two different codewords of
one entry are two single errors and are both corrected. The stored copy is
never rewritten. A codeword with two flipped bits, or an odd count that names
no position, is uncorrectable, and the escalation that follows is the held-data
escalation of the coordinator (cause 6). The commit buffer keeps such an entry
off the egress, and the replay buffer never presents it to the core.

Commit buffer
~~~~~~~~~~~~~

Each queue decodes the entry it will present next one cycle ahead, into an
egress register that drives the payload. The codewords that the decoder takes
(the next head and the entry behind it) are read from storage a cycle earlier
into registers that keep their check bits. The presentation cycles, the
latency of exactly N and the rate of one write beat per cycle are unchanged.

- An uncorrectable AW or AR is never presented, and neither is any entry
  behind it in its queue. The W beats of such a write are never presented
  either, because the first beat of a burst waits for its AW.
- An uncorrectable W beat is presented in its turn with all strobes low.
  When a data lane is uncorrectable, the data leaves as read. When the strobe
  and WLAST codeword is uncorrectable, WLAST is taken from the held length of
  the burst (the beat is the last when awlen beats of the burst have already
  been accepted), so the burst framing never depends on a corrupt field.
- The held burst length is read only to frame the zero beats of the safe
  state and the beats whose WLAST is uncorrectable. An uncorrectable length is
  used as read.
- An entry is found bad in every cycle in which it is at the head of its queue,
  was handshaked N or more cycles earlier and is not discarded by a broadcast
  in that cycle, has not been presented, and the block is not in the safe
  state. A burst length is found bad in every cycle in which
  its burst is the oldest one whose WLAST has not left.
- A finding in cycle t raises the coordinator's held-data input in cycle t + 1.
  The coordinator escalates at the end of that cycle, and the safe state, which
  begins in cycle t + 2, drops the entry with everything else that has not been
  presented.
- An entry that has been presented keeps its payload until the handshake. Its
  egress register is reloaded with the corrected entry every cycle, and is
  left unchanged when the stored copy has become uncorrectable. That case is
  not reported, because the payload on the egress is still good.

Replay buffer
~~~~~~~~~~~~~

Each log reads the entry that it would present from its storage in the cycle
of the presentation and passes it on in two forms: decoded, to the primary,
and as the stored codeword with its check bits, to the skew line. An arrival
accepted in cycle a is still presented from cycle a + 1, and delivery, rewind
and free follow the rules under Replay.

- A log would present an entry in every cycle in which it holds an entry that
  has not been delivered and the block is not in the safe state. The entry is
  the oldest such one. The deliveries that a broadcast in cycle k discards are
  undone at the end of that cycle, so in cycle k the log would still present
  the entry it would have presented without the broadcast, and the oldest
  rewound entry from cycle k + 1.
- An uncorrectable entry is found in every cycle in which it is the entry that
  its log would present, whether or not the core is stalled, a broadcast is
  under way or the core is ready. The primary's valid is low in such a cycle,
  so the entry is never presented and never delivered, and no newer entry of
  that log is presented either.
- A finding in cycle t raises the coordinator's held-data input in cycle
  t + 1. The coordinator escalates at the end of that cycle with cause 6, and
  the safe state begins in cycle t + 2.
- A single flipped bit is corrected on each side, and nothing is reported.

The checker receives the codeword and the primary's valid two cycles later and
decodes the codeword with its own decoder. With the checker's valid high, an
uncorrectable word there can only come from an upset in the skew line. It is
presented to the checker as read and is not reported by the log. The checker's outputs then differ from
the primary's, the comparator reports it, and the log delivers the entry again
after the rollback. An upset after either decoder, or a stuck correction term,
reaches one channel only and is reported by the comparator in the same way.

The SoC therefore never receives a request built from a corrupt field. An
upset in the storage of a log is corrected or escalated by the log before
any channel can use the entry, so the comparator does not report it.

The response of each coprocessor port crosses the skew line in the same way,
as the codeword of the response that the hub presents (payload in [63:0],
check bits in [71:64]), and is zero while the link offers no response. A
checker-side decoder for each port drives ``o_chk_cop_rsp_data``.

The coprocessor links protect their FIFO entries, cuts and replay logs in the
same way, as described under Link check bits. An uncorrectable link entry is
never presented, and it raises the same held-data input.

Fault injection
~~~~~~~~~~~~~~~

The table below gives the storage of each protected structure, for tests that
flip stored bits from outside. Paths are below ``pml_top_large.u_top`` or
``pml_top_small.u_top``. Bits not listed in an entry do not exist. Each field
keeps its AXI4 bit order.

.. list-table:: Boundary storage
   :header-rows: 1

   * - Structure
     - Storage
     - Slots (Large, Small)
     - Entry bits
   * - AW queue
     - ``u_commit.u_aw.u_ram.mem_r[s]``
     - 16, 8
     - [3:0] qos, [6:4] prot, [10:7] cache, [11] lock, [13:12] burst,
       [16:14] size, [24:17] len, [56:25] addr, [60:57] id, [68:61] check
       bits over [60:0]
   * - AR queue
     - ``u_commit.u_ar.u_ram.mem_r[s]``
     - 16, 8
     - as the AW queue
   * - W queue, Large
     - ``u_commit.u_w.u_ram.mem_r[s]``
     - 16
     - [127:0] wdata, [128] wlast, [144:129] wstrb, [152:145] check bits of
       lane 0 ([63:0]), [160:153] check bits of lane 1 ([127:64]), [166:161]
       check bits over [144:128]
   * - W queue, Small
     - ``u_commit.u_w.u_ram.mem_r[s]``
     - 8
     - [63:0] wdata, [64] wlast, [72:65] wstrb, [80:73] lane check bits,
       [85:81] check bits over [72:64]
   * - Burst lengths
     - ``u_commit.u_burst.mem_r[s]``
     - 16, 8
     - [7:0] awlen, [12:8] check bits over [7:0]
   * - R log, Large
     - ``u_replay.u_r.u_ram.mem_r[s]``
     - 16
     - [127:0] rdata, [128] rlast, [130:129] rresp, [134:131] rid, [142:135]
       check bits of lane 0, [150:143] check bits of lane 1, [155:151] check
       bits over [134:128]
   * - R log, Small
     - ``u_replay.u_r.u_ram.mem_r[s]``
     - 16
     - [63:0] rdata, [64] rlast, [66:65] rresp, [70:67] rid, [78:71] lane
       check bits, [83:79] check bits over [70:64]
   * - B log
     - ``u_replay.u_b.u_ram.mem_r[s]``
     - 8
     - [1:0] bresp, [5:2] bid, [10:6] check bits over [5:0]
   * - Interrupt log
     - ``u_replay.u_irq.u_ram.mem_r[s]``
     - 4
     - [7:0] identifier, [12:8] check bits over [7:0]

To find an entry's slot:

- In each commit queue, the entry handshaked in cycle h is written at the end
  of cycle h into slot ``wr_ptr_r`` of the queue (``u_commit.u_aw``,
  ``u_commit.u_w`` or ``u_commit.u_ar``), read in cycle h. The oldest entry is
  in slot ``rd_ptr_r`` and the i-th one behind it in slot ``rd_ptr_r`` + i
  modulo the slot count. A rollback moves ``wr_ptr_r`` back, so the slots of
  discarded entries are written again.
- The codeword registers of a commit queue take the stored words at the end
  of every cycle, and the egress register decodes them at the end of the
  next, so a flip deposited in cycle t is first seen on the egress, and first
  found, in cycle t + 2. A flip
  deposited in cycle t into the slot of an entry that is presented by cycle
  t + 1 never reaches the egress, because that payload is kept until the
  handshake.
- The length of a presented AW is written into slot ``burst_wr_ptr_r`` of
  ``u_commit`` at the end of the cycle in which the AW is first presented. The
  burst whose W beats are leaving, or are next to leave, is in slot
  ``burst_rd_ptr_r``, decoded in the same cycle.
- In each replay log (``u_replay.u_r``, ``u_replay.u_b``, ``u_replay.u_irq``),
  the arrival accepted in cycle a is written at the end of cycle a into slot
  ``wr_ptr_r`` modulo the slot count. The presented entry is in slot
  ``deliver_ptr_r`` modulo the slot count. Both counters carry a wrap bit above
  the slot index. An entry keeps its slot until it is freed, N cycles after its
  last delivery. A flip deposited into the presented entry is seen in the same
  cycle.

Each presentation is decoded once for each running channel, by the decoders
in the table below. Every decoder has a net ``correction`` as wide as its data,
and its output is the received data XOR ``correction``, so a testbench can
force a wrong or stuck correction term. The decoded payload net of the primary
lies after its decoder and feeds only the primary's ports, so forcing one of
its bits models an upset after the decoder. A force in cycle t changes what
the primary or the checker sees in cycle t. The checker's cycle t carries the
primary's presentation of cycle t - 2. The bits of each ``correction`` net are
those of the entry's data, listed under Boundary storage, and those of a
coprocessor response are the 64 payload bits. The primary's decoders in the
table below serve whichever channel leads. Every channel also has its own set
of the checker's decoders, used whenever it does not lead: ``u_pri_present``
for the primary, ``u_chk_present`` for the checker and, in the Large build,
``g_third.u_third_present`` for the third channel, each fed from its own
select of the skew line's taps.

.. list-table:: Presentation decoders
   :header-rows: 1

   * - Presentation
     - Primary's decoder
     - Checker's decoder
     - Primary's decoded payload
   * - R
     - ``u_replay.u_r.u_dec``
     - ``u_chk_present.u_r_dec``
     - ``replay_rid``, ``replay_rdata``, ``replay_rresp``, ``replay_rlast``
   * - B
     - ``u_replay.u_b.u_dec``
     - ``u_chk_present.u_b_dec``
     - ``replay_bid``, ``replay_bresp``
   * - Interrupt
     - ``u_replay.u_irq.u_dec``
     - ``u_chk_present.u_irq_dec``
     - ``replay_irq_id``
   * - TCM history or correction-entry word
     - ``u_tcm.u_held_dec``
     - ``u_chk_present.u_tcm_dec``
     - ``tcm_pri_data``
   * - Coprocessor response, port p
     - ``g_link[p].u_xdom.u_hub.u_end.u_check.g_offer[s].u_dec``, s = 0 for
       a stream entry and 1 for a re-delivery from the replay log
     - ``u_chk_present.g_cop[p].u_dec``
     - ``link_rsp_data[p]``

The skew line holds the lead's presentations in two registers,
``u_lockstep.skew_d1_r`` and ``u_lockstep.skew_d2_r``. Each is loaded at every
clock edge. The check channel decodes ``skew_d2_r`` in the cycle that
follows, and in voting mode the mid channel decodes ``skew_d1_r``. A flip
deposited into ``skew_d2_r`` is seen by the check channel until the next
clock edge, and one deposited into ``skew_d1_r`` is seen by the mid channel
until then and by the check channel in the next cycle.
Each codeword keeps the bit order of its stored entry, and a response
codeword has its payload in [63:0] and its check bits in [71:64]. The TCM codeword has its data in [63:0] and its
check bits in [71:64] as well.

.. list-table:: Skew line fields
   :header-rows: 1

   * - Field
     - Large
     - Small
   * - Response codeword of port p
     - [72p+71:72p], p = 0, 1
     - [71:0]
   * - ``cop_rsp_valid``, ``cop_req_ready``
     - [145:144], [147:146]
     - [72], [73]
   * - Interrupt codeword, ``irq_valid``
     - [160:148], [161]
     - [86:74], [87]
   * - TCM poison copies, held flag
     - [164:162], [165]
     - [90:88], [91]
   * - TCM codeword
     - [237:166]
     - [163:92]
   * - R codeword, ``rvalid``
     - [393:238], [394]
     - [247:164], [248]
   * - B codeword, ``bvalid``
     - [405:395], [406]
     - [259:249], [260]
   * - ``arready``, ``wready``, ``awready``, ``csr_wr_ready``
     - [407], [408], [409], [410]
     - [261], [262], [263], [264]

TCM
---

The TCM port carries reads only. Writes to TCM addresses leave through the
egress like every other write, so they are committed first. Ordering a TCM read
behind an earlier write to the same address is the core's job, which it does by
waiting for the write response.

The word on ``i_tcm_rdata`` is a codeword of the (72,64) Hsiao code. Data bits 0
to 55 take the 8-bit columns of weight 3 in increasing order, data bits 56 to 63
the first eight columns of weight 5 in increasing order, and check bit j
(codeword bit 64 + j) the column with bit j alone set.

- The primary's request passes straight to ``o_tcm_req`` and ``o_tcm_addr``.
  The codeword arrives in the next cycle and its 64 data bits go to the
  primary in that cycle without correction. This is a live word.
- The codeword is registered and decoded in the following cycle. A single
  error in a data bit allocates a correction entry. A double error allocates
  a poison entry. Either reports with age 2, so the rollback restores the
  cycle of the request and the replay issues it again.
- A single error in a check bit means that the primary received the right
  data. It raises no report and allocates no entry, and it is counted in
  ``COUNT[2]``.
- A request whose address hits a live entry gets the entry's word instead of
  the live word.
- In cycle k + 1 after a broadcast, the primary receives the word and poison
  flag that it received in cycle k - C, because the replayed cycle must see
  its original input. The word comes from a history of the last N delivered
  words, corrected where its decode found a single error. Live data flows
  again from cycle k + 2.
- An entry expires N cycles after the broadcast that followed its report,
  whether or not it was read again. A read of a word that is still bad starts
  a new correction. With every entry live, a new error replaces the oldest.
- A request in a discarded cycle still reaches the TCM, but its result makes no
  report and no entry. Whether that result, or the result of a request in the
  safe state, is counted in ``COUNT[2]`` or ``COUNT[3]`` is free.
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

The history and the correction entries hold (72,64) codewords, never decoded
words. A live word that the serving decoder has checked is stored as the
decoder gives it: a single corrected, data or check bit, and a double left as
read with its poison set. Its cycle is always discarded by the TCM report, so
that record is never replayed. Every other delivered word is stored as it was
delivered: an entry's word and a replayed history word as they were held, with
their poison copies, and the raw word of a request in a discarded cycle. A
cycle that delivered no word is stored as the zero codeword. Nothing is
encoded again. Poison is a flag of its own, kept as three copies beside each
codeword (three ones for a double).

A word from the history or an entry is a held word. It is decoded on the
primary's presentation path, and the skew line carries the codeword, a held
flag and the three poison copies, so the checker decodes its own copy of the
same codeword. Each side delivers:

- the corrected data of the held codeword;
- poison high when at least two of the three copies are set, or when its
  decoder finds the codeword uncorrectable.

A single upset in a held codeword is therefore corrected on both sides and
counted in ``COUNT[11]``. An upset in one poison copy is outvoted. A held
codeword that the primary's decoder finds uncorrectable while its poison
copies vote low was a good word hit by two upsets. It is delivered with poison
high, so no wrong word reaches any channel, and it escalates with cause 6
(held data) as an uncorrectable held entry does: the finding is in the cycle
of the delivery and the safe state begins two cycles later. An upset on one
side's decode path reaches one channel only and is found by the comparator.

.. list-table:: TCM storage for fault injection
   :header-rows: 1

   * - Storage
     - Path
     - Layout
   * - History slot s
     - ``u_tcm.u_history.mem_r[s]``
     - [63:0] data, [71:64] check bits, [74:72] poison copies
   * - Correction entry e, codeword
     - ``u_tcm.entry_code_r[e]``
     - [63:0] data, [71:64] check bits
   * - Correction entry e, poison copies
     - ``u_tcm.entry_poison_r[e]``
     - three copies

The word delivered to the primary in cycle d is written at the end of cycle
d + 1 into the history slot that ``u_tcm.wptr_r`` names in cycle d + 1, except
in a re-strobe cycle. The history has N slots, and ``wptr_r`` steps by one
every cycle, modulo N.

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
  presentation is stable within the core cycle. While the lead is stalled, its
  valid is low and the data is that of the response the link offers, or zero.
  In the safe state the data is free.
- On the port side the usual valid and ready rules hold on ``o_cop_req_*`` and
  ``i_cop_rsp_*``, with three exceptions in which ``o_cop_req_valid`` falls
  before its handshake: in the port cycle in which a cut is applied, when the
  link goes down, and when the stored copy of the presented request becomes
  uncorrectable while it waits. The last is found and escalates.
- A hub rollback that voids requests the hub has sent on a port sends that
  port a cut that asks for an answer. From the broadcast until the hub applies
  the port's answer, the hub delivers no response from that port and accepts
  no request. A rollback that voids no request on a port sends it no cut, and
  the hub presents again from the next cycle, replayed responses first. The
  retry window's wait follows this rule.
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
- The hub watches each port's reset pin through a synchronizer and keeps
  the link down while it is asserted, so a port whose reset is held leaves
  the block quiet whether or not its clock runs. The port side itself is
  reset synchronously, so its clock must run for at least three rising edges
  before its reset is released. An unused port can therefore have its clock
  stopped and its reset held.

The messages, the state each side keeps and the rules of the protocol are
specified in the link protocol document, ``doc/link_protocol.rst``.

Link check bits
~~~~~~~~~~~~~~~

Every entry that a link stores carries SECDED check bits from the cycle it is
written until it is used. The sender encodes each stream entry and each cut as
it writes them into the async FIFO. The consumer decodes the header of the
stream entry and the cut at the head of their FIFOs. At the end of every cycle
it loads the payloads that will head the FIFO and the replay log in the next
cycle into two presentation registers, with their check bits, and checks and
corrects the one it presents from there. The replay log keeps the payload with
the check bits it arrived with, so nothing is stored without them.

.. list-table:: Link fields and their codes
   :header-rows: 1

   * - Field
     - Data bits
     - Check bits
   * - Stream entry header (sequence number and epoch)
     - 8
     - 5
   * - Stream entry payload, request or response
     - 64
     - 8
   * - Cut
     - 15
     - 6
   * - Replay-log entry (payload)
     - 64
     - 8, those of the stream entry

Each code is the extended Hamming code of the held-field encoder
(``pml_ecc_enc``). Data bit i takes the i-th Hamming position that is not a
power of two, counting from position 3. Check bit j, below the top one, is the
XOR of the data bits whose position has bit j set, and the top check bit is the
parity of the data bits and the other check bits.

A single flipped bit in an entry, in data or check bits, is corrected where the
entry is used. The primary and the coprocessor see the original payload, the
protocol runs as if there had been no upset, and nothing is reported. The
stored copy is not rewritten, so a second upset in the same entry makes it
uncorrectable.

An uncorrectable entry has two flipped bits, or an odd count that names no
position. The side that holds it finds it as follows:

- A header while its entry is at the head of the stream FIFO, from the first
  cycle in which the entry is visible there, or from the second if the entry
  became the head by a pop.
- A payload while its entry is the next re-delivery of the replay log, or,
  with nothing to re-deliver, while its entry is visible at the head of the
  stream FIFO. The second case includes the guard, a side held by an
  unanswered cut and an entry that waits for the cut of its epoch. The copy
  checked is the one in its presentation register.
- A cut while it is at the head of its FIFO, from the first cycle in which it
  is visible there, also when it became the head by a pop.

A finding raises the link's data fault, and the coordinator escalates with
cause 6 (held data). The safe state takes the link down, and the port then
drains the coprocessor as on any link down. Until then:

- After a bad header or a bad cut, the side delivers, drops and applies
  nothing. The primary sees ``o_pri_cop_rsp_valid`` low on that port, or the
  coprocessor sees ``o_cop_req_valid`` low. Requests and responses are still
  accepted.
- After a bad payload the side stops in the same way. A bad request payload
  never reaches the coprocessor, and a bad response payload is never presented
  to the primary, from the stream or from the replay log, so it is never
  delivered. This holds for an odd count of three or more flips that names no
  position as well.
- The payload of an entry that a cut has voided is checked like any other,
  but the entry can be dropped before its header is checked, and while the
  side re-delivers from its replay log it can be dropped before its payload
  is checked.

.. list-table:: Link outputs to the coordinator (core domain)
   :header-rows: 1

   * - Output
     - Timing
   * - ``o_data_fault``
     - A hub-side finding in core cycle t raises it in cycle t + 1. A port-side
       finding in port cycle p is registered at the end of p and passes a
       two-flop synchronizer, so it rises at the second or third core edge
       after that, and counts only while the hub side of the link is up. It
       stays high while the bad entry is the one found, until the link goes
       down. A rollback that moves the side's next presentation off a bad
       payload can lower it a cycle later while that entry still waits, which
       changes nothing at the top level, because the coordinator escalates on
       the first cycle in which it is high.
   * - ``o_cut_wait``
     - Registered. High from the cycle after a broadcast that voids requests
       the hub has sent, for which the hub writes or queues an asking cut, up
       to and including the cycle in which the hub applies the port's answer
       to its last open cut. Low while the link is down, from the first such
       cycle.

The top level ORs the data faults of every link into the coordinator's held-data
input and gives the cut-wait lines to the coordinator's retry window.

The table below gives the storage of each protected structure, for tests that
flip stored bits from outside. Paths are below ``pml_top_large.u_top`` or
``pml_top_small.u_top``, and ``L`` stands for ``g_link[p].u_xdom`` of port p.
Bits not listed in an entry do not exist.

.. list-table:: Link storage
   :header-rows: 1

   * - Structure
     - Storage
     - Slots
     - Entry bits
   * - Request stream FIFO
     - ``L.u_req_fifo.u_ram.mem_r[s]``
     - 8
     - [63:0] payload, [71:64] payload check bits, [73:72] epoch,
       [79:74] sequence number, [84:80] header check bits over [79:72]
   * - Response stream FIFO
     - ``L.u_rsp_fifo.u_ram.mem_r[s]``
     - 8
     - as the request stream FIFO
   * - Request cut FIFO
     - ``L.u_req_cut_fifo.u_ram.mem_r[s]``
     - 2
     - [0] ``asks``, [2:1] ``answers``, [6:3] ``wptr``, [8:7] ``epoch``,
       [14:9] ``last``, [20:15] check bits over [14:0]
   * - Response cut FIFO
     - ``L.u_rsp_cut_fifo.u_ram.mem_r[s]``
     - 2
     - as the request cut FIFO
   * - Hub replay log (responses)
     - ``L.u_hub.u_end.u_log.mem_r[s]``
     - N
     - [63:0] payload, [71:64] payload check bits
   * - Port replay log (requests)
     - ``L.u_port.u_end.u_log.mem_r[s]``
     - 8
     - as the hub replay log

To find an entry's slot:

- In each FIFO, the n-th entry written since the link last came up, counting
  from 0, is in slot n modulo the slot count. The write and read counters are
  ``wr_bin_r`` and ``rd_bin_r`` of the FIFO, and the entry at the head is in
  slot ``rd_bin_r`` modulo the slot count. An entry stays in its slot from the
  write until the read side pops it.
- Each replay log writes the entry that its side takes from the stream into
  slot ``tail_r`` modulo the slot count of its ``u_end``, in the cycle of the
  delivery, and presents re-deliveries from slot ``head_r`` modulo the slot
  count. Until a cut voids an entry that the side has taken, the n-th entry
  taken from the stream since the link last came up is in slot n modulo the
  slot count. A logged entry is presented again only after a rollback of its
  side.
- The presentation registers (``u_check.offer_words_r[0]`` for the stream
  and ``u_check.offer_words_r[1]`` for the replay log, in each ``u_end``) are
  loaded at the end of every cycle, so a flip deposited in cycle t into the
  entry that the side presents next is first presented, and first found, in
  cycle t + 1. A flip deposited into an entry in the cycle in which it is
  delivered does not reach the primary or the coprocessor. After a rollback
  in cycle k, the first re-delivery is loaded at the end of cycle k.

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
     - 0x504D4C02, the layout of this document
   * - 0x004
     - ``CONFIG``
     - RO
     - [3:0] N, [7:4] M, [11:8] ``ISSUE``, [15:12] ``READ_PORTS``,
       [19:16] ``COP_PORTS``, [27:20] ``XLEN``, [29:28] ``CHANNELS``
   * - 0x008
     - ``CONTROL``
     - RW
     - [3:0] retry limit, reset to ``RETRY_LIMIT``, [4] degradation enable
       (see Degradation), reset to 1, with no effect in the Small build
   * - 0x00C
     - ``SAFE_TIMEOUT``
     - RW
     - [15:0] cycles from escalation to the safe-state request at the latest,
       reset to ``SAFE_TIMEOUT``
   * - 0x010
     - ``SELFTEST_PERIOD``
     - RW
     - [15:0] cycles between self-tests, 0 (the reset value) turns them off.
       Values from 1 to 3 act as 4, so that a self-test never starts before
       the previous one has ended. Reads return the value written.
   * - 0x014
     - ``STATUS``
     - RO
     - [0] safe state, [1] safe-state request, [2] a channel has been fenced
       by a degradation, [7:4] retry count, [10:8] cause of the escalation
       (0 none, 1 distance, 2 retry limit, 3 overflow, 4 target before
       reset, 5 link, 6 held data, 7 stored state), [13:11] running
       channels (bit i for channel i), [15:14] lead channel, [17:16] mid
       channel, [19:18] check channel, [22:20] fenced channels (bit i for
       a channel of the build that does not run), [25:23] suspect channel of
       the escalation (0 none, 1 primary, 2 checker, 3 third, 7 unknown),
       [26] the escalation is marked permanent. Channels in [19:14] are
       codes (0 none, 1 primary, 2 checker, 3 third). When several causes
       arrive in one cycle, the first of overflow, held data, stored state,
       target before reset, distance, link and retry limit is given. The
       channel fields change from the first cycle of a fence on.
   * - 0x018
     - ``IRQ_STATUS``
     - W1C
     - [0] rollback, [1] escalation, [2] latent fault, [3] degradation. An
       event in the same cycle as the clearing write keeps its bit set. The
       cycle of a rollback, escalation or degradation is the one in which its
       log entry is written, and the cycle of a write is its access phase.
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
     - [2:0] log entry that a read of ``LOG_DATA0`` takes
   * - 0x028
     - ``LOG_DATA0``
     - RO
     - [31:0] of the log entry that ``LOG_INDEX`` selects. A read marks the
       entry as read and copies the rest of it for ``LOG_DATA1`` and
       ``LOG_DATA2``.
   * - 0x02C, 0x030
     - ``LOG_DATA1``, ``LOG_DATA2``
     - RO
     - [63:32] and [95:64] of the entry copied by the last read of
       ``LOG_DATA0``, 0 after reset
   * - 0x034
     - ``LOG_DATA3``
     - RO
     - [23:0] the escalation or degradation signature of the entry copied by
       the last read of ``LOG_DATA0`` (0 for an entry that records neither),
       [25:24] the code of the channel that the entry's degradation fenced,
       [28:26] the cause that it replaced (0 for an entry without a
       degradation), 0 after reset
   * - 0x040 + 4i
     - ``COUNT[i]``
     - RO
     - [31:0] saturating counter i, from 0 to 8: comparator state reports,
       comparator output reports, TCM single errors (reports, and check-bit
       singles, which raise none), TCM double errors, link
       reports, rollbacks, escalations, latent faults, self-tests run
   * - 0x070
     - ``COUNT_CLEAR``
     - WO
     - [8:0] write 1 to clear ``COUNT[i]``, [9] write 1 to clear
       ``LOG_LOST``, [13:10] write 1 to clear ``COUNT[9]`` to ``COUNT[12]``,
       [19:14] write 1 to clear ``COUNT[13]`` to ``COUNT[18]``. Reads
       return 0.
   * - 0x074
     - ``LOG_UNREAD``
     - RO
     - [7:0] unread flag of log entry i
   * - 0x078
     - ``LOG_LOST``
     - RO
     - [31:0] saturating count of entries overwritten while unread
   * - 0x080
     - ``SCRUB_INTERVAL``
     - RW
     - [15:0] cycles between two scrub reads, reset to 256; 0 stops the
       scrubbers
   * - 0x084
     - ``SCRUB_PROGRESS``
     - RO
     - [6:0] the lead scrubber's next word (0 to 31 register file, 32 to 95
       control file), [31:16] sweeps completed since reset, wrapping
   * - 0x0A0
     - ``ESCALATION_SIGNATURE``
     - RO
     - [23:0] signature of the escalation record, 0 until an escalation
   * - 0x0A4
     - ``DEGRADATION``
     - RO
     - [23:0] signature of the degradation record, [25:24] code of the
       fenced channel, [28:26] the cause that the degradation replaced (2
       retry limit, 7 stored state), 0 until a degradation
   * - 0x090 + 4(i - 9)
     - ``COUNT[i]``
     - RO
     - [31:0] saturating counter i, from 9 to 12: primary covered-state
       singles, checker covered-state singles, boundary held-data singles,
       link response singles (see Check bits on covered state)
   * - 0x0B0 + 4(i - 13)
     - ``COUNT[i]``
     - RO
     - [31:0] saturating counter i, from 13 to 18: third channel's
       covered-state singles, delay-stage parity reports, degradations,
       comparator reports that name the primary, the checker and the third
       channel as the odd channel (see Voting mode). Each counts cycles with
       at least one such event, and all stay 0 in the Small build.

The log is a ring of eight entries. An entry is written in every broadcast
cycle, in the cycle an escalation is signalled and in the first cycle of a
fence, one entry for whatever falls in one cycle, and holds the evidence of
the cycle before it, the report cycle. The fence and an escalation deferred
in voting mode (see Degradation) therefore write their entry in k + 1 with
the evidence of cycle k, and the evidence of report cycle r is in the entry
of the broadcast in k.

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
   * - [18:12]
     - Covered state of the report cycle: [18] primary report, [17] checker
       report (a read, tag or restore-check report), [16] double error, [15] the double is the checker's, [14:12]
       structure of the double (0 register-file word, 1 ring tag, 2
       control-file word, 3 sparse-buffer tag, 4 scrub read, 5 snapshot).
       With doubles in several channels the first of primary, checker and
       third channel is named. A restore-check report that counts as a
       double in voting mode sets its channel's report bit and leaves [16:12]
       clear, and the record's signature names the restore check.
   * - [11]
     - The escalation is marked permanent (0 in other entries)
   * - [10:8]
     - Suspect channel of the escalation, as in ``STATUS`` (0 in other
       entries)
   * - [7]
     - Third channel's covered-state report
   * - [6]
     - The double is the third channel's
   * - [5]
     - Delay-stage parity report
   * - [4:3]
     - Odd channel of the comparator reports, as a channel code
   * - [2]
     - A channel was fenced in this cycle (see ``LOG_DATA3`` for which)
   * - [1:0]
     - Zero

Every counter holds 32 bits and stops at 0xFFFFFFFF. A counter steps one cycle
after its event, so an event of cycle t is first seen by a read whose setup
phase is in cycle t + 2. A write whose access phase completes in cycle w with
bit i of ``COUNT_CLEAR`` set (bit 9 for ``LOG_LOST``) restarts the counter from
the events of cycle w - 1, whose step falls in the clearing cycle. A single
such event leaves the counter at 1, and two latent faults in that cycle (a
disagreement of the compare trees and a failed TCM self-test) leave
``COUNT[7]`` at 2. Events of cycle w - 2 and earlier are cleared
and events from cycle w on are counted as usual, so no event is lost. A bit
written as 0, or in a byte whose strobe is low, leaves its counter alone.
The event of ``COUNT[16]`` to ``COUNT[18]`` is the cycle after the report,
in which the odd channel is known, so they step a cycle after the comparator
counters for the same report.
Note that the read of a counter and its clearing write are two accesses, so
events counted between them never reach software. Where every event matters,
keep the last value read and take differences instead of clearing. At a
thousand events a day a counter takes over 10,000 years to saturate.

Every log entry has an unread flag in ``LOG_UNREAD``. The flag is set when the
entry is written and cleared when the entry is read. An entry is read when a
read of ``LOG_DATA0`` takes its data, in the setup phase, with ``LOG_INDEX``
selecting the entry. The same read copies bits [95:32] of the entry for
``LOG_DATA1`` and ``LOG_DATA2``, so the three words belong to one entry even
when the log is written between the reads. The same read copies the entry's
escalation signature for ``LOG_DATA3``. No other access changes a flag.
Overwriting an entry whose flag is set loses it, and ``LOG_LOST`` steps.

When a read and a write of the log fall in the same cycle:

- If both are for the same entry, the read returns the old entry, which counts
  as read and is not lost. The new entry's flag is set.
- Otherwise the written entry's flag is set and the read entry's flag is
  cleared, and ``LOG_LOST`` steps if the written entry was unread.

``o_apb_pready`` is low only while the error management unit is held in reset,
so a running unit returns every read that takes an entry. Reset clears the
counters, ``LOG_LOST``, the flags, ``LOG_STATUS`` and the copy. To drain the
log, read ``LOG_UNREAD`` and, for every set flag from the entry at the next
index of ``LOG_STATUS`` on, write ``LOG_INDEX`` and read ``LOG_DATA0`` to
``LOG_DATA2``. ``LOG_LOST`` then gives the number of entries lost since it was
last cleared.

When ``SELFTEST_PERIOD`` is not zero, a self-test runs every that many cycles,
alternating between the comparator and the TCM decoders. In split mode every
self-test is a TCM decoder self-test. A comparator self-test
flips one bit of one group's operand in one of the two compare trees for one
cycle, while the other tree carries the traffic. The tests take the groups in
the order in which "Detectors and distances" lists the comparator groups, first
in tree 0 and then in tree 1. Each group's flipped bit starts at bit 0 after
reset and moves up by one once that bit has been tested in both trees, and it
returns to bit 0 after the group's top bit. Any 16 times ``STATE_W``
consecutive comparator self-tests (16,384 in Large, 8,192 in Small) therefore
test every bit of every group in both trees, the narrower groups several times
over. With a comparator self-test every second period, such a sweep takes 32
times ``STATE_W`` periods (32,768 periods in Large and 16,384 in Small), where
a period is ``SELFTEST_PERIOD`` cycles and at least 4. A TCM self-test flips
one or two codeword bits in the decoder that is not serving. Neither changes
what the channels see. A self-test that does not see its flip, or a
disagreement between the two compare trees in normal operation, is a latent
fault. It is counted and raises ``IRQ_STATUS`` bit 2, and it never causes a
rollback. Note that a real mismatch in the flipped bit, in the cycle of the
test, cancels the flip, so the tested tree sees no difference and a latent
fault is counted, while the other tree still reports the mismatch and the
rollback follows. A latent fault whose event is the report cycle of a
comparator rollback can therefore come from a healthy tree, and software
should look for a repeat before it treats a tree as broken. No self-test
starts in the safe state, and a comparator self-test that ends there counts
no latent fault, because the stalled channels can differ in the flipped bit.
A comparator self-test ends one cycle after it starts and a TCM self-test
three cycles after. Every counter steps one cycle after its event, so
a self-test started just before ``SELFTEST_PERIOD`` is cleared is still counted
up to four cycles later.

In voting mode the comparator self-tests walk the three trees: the groups in
order in tree 0, then in tree 1, then in tree 2. Each group's flipped bit
moves up once it has been tested in all three trees. The flip goes into the
lead's delayed operand for trees 0 and 1 and into the mid channel's delayed
operand for tree 2, while the other two trees carry the traffic and report.
Any 24 times ``STATE_W`` consecutive comparator self-tests (24,576) therefore
test every bit of every group in every pair, which takes 48 times ``STATE_W``
periods (49,152) with a comparator self-test every second period. A latent
fault in voting mode is a self-test that does not see its flip, or a group in
which one pair differs alone (see Voter). After a degradation the next
comparator self-test starts the lockstep order again from tree 0 and group 0,
and each group keeps its flipped bit and forgets in which trees it has been
tested.

Limitations
-----------

- The restore check compares check bits, so a restore error that leaves them
  unchanged (an even number of flips in one slice whose code columns cancel)
  passes it. In lockstep the state comparison still finds it, with the earlier
  distance plus 5, and in split mode nothing does.
- A re-strobe that a channel other than the lead loads wrong is reported by
  its restore check in k + 3 and broadcast in k + 4, while the comparator's
  report on the wrong state comes in k + 3. After a broadcast of C, that
  report names k - C - 1 and is not dropped, so after a comparator rollback it
  escalates by distance even in the Large build.
- A bit stuck in one snapshot slot is corrected by the re-strobe on every
  restore from that slot, so it never escalates and is never marked
  permanent. Only the channel's single-error counter (``COUNT[9]``,
  ``COUNT[10]`` or ``COUNT[13]``) shows it.

- Covered state is protected word by word: three or more flips in one
  codeword can be miscorrected, and two words of one channel with a single
  each, read in the same cycle, take one rollback each.
- The per-channel stored-state decoders are not self-tested. Each serves one
  channel, so a decoder that misses or invents an error leaves the comparator
  to find the mismatch, as before check bits, and cannot corrupt data
  silently.
- The read-port codeword registers and the repair registers hold no check
  bits of their own. An upset in them is caught by the read check or by the
  comparator.
- The egress register of each commit queue, which holds one decoded entry, is
  reloaded from the protected storage every cycle. An upset in it is presented
  until the next clock edge, and leaves if the SoC accepts the entry in that
  cycle.
- An uncorrectable held burst length escalates, but the zero beats of the safe
  state use it as read, so that burst can end early or late on the egress.
- Two upsets in one TCM history or correction-entry codeword deliver poison
  and escalate. Three can be miscorrected on both sides alike.
- The port side of a link has one channel, so its request decoder serves the
  coprocessor alone. An upset after that decoder, or a stuck correction term
  in it, reaches the coprocessor, and the response built from it reaches both
  channels alike.
- Single errors corrected in a link's request payload, on the port side, are
  not counted. The control state of the boundary buffers (pointers,
  occupancy counts and monitors) and of the links (pointers, void marks,
  monitors, pending cuts and the guard stage) holds no check bits.
- The lead's requests pass the lead select on their way to the boundary
  units, which encode them, and the comparator takes each channel's requests
  from its ports. A fault in the select or before the encoders is not
  compared, in any mode.
- The decoders that present to the lead (the primary's decoders under
  Presentation decoders) serve whichever channel leads and carry no parity.
  In voting mode a fault in them makes the lead odd, the block fences a
  healthy lead, and the fault then escalates in the channels left with a
  comparator signature that names no channel, so the degradation record
  names the wrong channel.
- Two faults in one R, B, interrupt or coprocessor response codeword of a
  skew-line stage reach the mid and check channels alike, and the lead is
  then taken for the odd channel. Delay-stage parity finds an odd number of
  flips in a group; an even number passes.
- A double in a snapshot restored with C = N - 1 or N names a target more
  than N cycles back, so in voting mode it escalates with cause 7 as in
  lockstep.
- A comparator report whose group was compared while one of its trees was
  under self-test names no channel. If that happens in a report cycle of a
  retry run, the run loses its comparator candidate and escalates instead of
  degrading. With a self-test period of P cycles, a run of n report cycles
  meets this with a chance of at most n / P.
- Only causes 2 and 7 can degrade. An overflow, held-data or link
  escalation in voting mode escalates as in lockstep, even when one
  channel's state caused it.
- A fenced core keeps running until the system controller stops it or holds
  it in reset. The block ignores it.
