// Commit buffer queue

module pml_commit_queue
  import pml_pkg::*;
#(
    parameter int WINDOW = 8,
    parameter int LANES = 0,
    parameter int FIELDS_W = 64,
    parameter int DEPTH = 16,
    parameter bit HOLD_BAD = 1'b1,
    localparam int WIDTH = LANES * TCM_DATA_W + FIELDS_W,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int COUNT_W = PTR_W + 1,
    localparam int SQUASH_W = $clog2(WINDOW + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,
    input logic              i_safe_state,

    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,

    input  logic             i_permit,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,
    output logic             o_lane_bad,
    output logic             o_field_bad,
    output logic             o_corrected,
    output logic             o_fault,
    output logic             o_shown,
    output logic             o_empty
);

  logic [   PTR_W-1:0] wr_ptr_r;
  logic [   PTR_W-1:0] wr_ptr_nxt;
  logic [   PTR_W-1:0] rd_ptr_r;
  logic [   PTR_W-1:0] rd_ptr_nxt;
  logic [ COUNT_W-1:0] count_r;
  logic [ COUNT_W-1:0] count_nxt;
  logic [ COUNT_W-1:0] count_step;
  logic [ COUNT_W-1:0] committed_r;
  logic [ COUNT_W-1:0] committed_nxt;
  logic                ready_r;
  logic                ready_nxt;
  logic                shown_r;
  logic                shown_nxt;

  // Monitor bit j is set when an entry was taken j cycles ago
  logic [    WINDOW:1] monitor_r;
  logic [    WINDOW:1] monitor_nxt;

  logic [    WINDOW:1] discard;
  logic [    WINDOW:1] squash_bits;
  logic [SQUASH_W-1:0] squash_count;
  logic                squash_any;
  logic                full_gate;
  logic                commit_in;
  logic                avail;
  logic                push;
  logic                pop;

  // Stored entries with their check bits
  localparam int STORE_W = LANES * TCM_CODE_W + FIELDS_W + ecc_check_w(FIELDS_W);

  logic [STORE_W-1:0]              word_in;
  logic [        2:0][  PTR_W-1:0] rd_addr;
  logic [        2:0][STORE_W-1:0] word_out;

  // Codewords of the next head and the entry behind it
  logic [        1:0][STORE_W-1:0] word_r;
  logic [        1:0][STORE_W-1:0] word_nxt;

  logic [        1:0][  WIDTH-1:0] entry_data;
  logic [        1:0]              entry_single;
  logic [        1:0]              entry_lane_bad;
  logic [        1:0]              entry_field_bad;
  logic                            entry_keep;
  logic                            head_bad;

  // Egress register, the decoded head
  logic [  WIDTH-1:0]              head_data_r;
  logic                            head_single_r;
  logic                            head_lane_bad_r;
  logic                            head_field_bad_r;

  // Decode the discarded cycles of a broadcast
  for (genvar age = 1; age <= WINDOW; age++) begin : g_discard
    assign discard[age] = i_rollback_valid & (i_rollback_distance >= DIST_W'(age));
  end

  assign full_gate   = i_rollback_valid & (i_rollback_distance == DIST_W'(WINDOW));

  // Count the squashed entries
  assign squash_bits = monitor_r & discard;
  assign squash_any  = |squash_bits;

  always_comb begin
    squash_count = '0;
    for (int age = 1; age <= WINDOW; age++) begin
      squash_count = squash_count + SQUASH_W'(squash_bits[age]);
    end
  end

  // Handshakes on both sides
  assign push = i_valid & ready_r & ~i_rollback_valid & ~i_safe_state;

  // The oldest uncommitted entry may go out in its first eligible cycle
  // unless a full-window broadcast discards it in that same cycle.
  assign commit_in = monitor_r[WINDOW] & ~full_gate;
  assign avail = (committed_r != '0) | commit_in;
  assign head_bad = head_lane_bad_r | head_field_bad_r;
  assign o_valid = shown_r | (avail & i_permit & ~i_safe_state & ~(HOLD_BAD & head_bad));
  assign pop = o_valid & i_ready;

  // A bad head is reported until the safe state drops it
  assign o_fault = avail & head_bad & ~shown_r & ~i_safe_state;

  assign shown_nxt = o_valid & ~i_ready;

  // Shift the monitor, dropping the discarded cycles
  always_comb begin
    monitor_nxt = '0;
    if (!i_safe_state) begin
      monitor_nxt[1] = push;
      for (int age = 2; age <= WINDOW; age++) begin
        monitor_nxt[age] = monitor_r[age-1] & ~discard[age-1];
      end
    end
  end

  // Move the pointers
  assign rd_ptr_nxt = rd_ptr_r + PTR_W'(pop);
  assign count_step = count_r + COUNT_W'(push) - COUNT_W'(pop);

  // Safe state keeps only the presented head
  always_comb begin
    if (i_safe_state) begin
      wr_ptr_nxt    = rd_ptr_r + PTR_W'(shown_r);
      count_nxt     = COUNT_W'(shown_r && !pop);
      committed_nxt = COUNT_W'(shown_r && !pop);
    end else begin
      wr_ptr_nxt    = wr_ptr_r + PTR_W'(push) - PTR_W'(squash_count);
      count_nxt     = count_step - COUNT_W'(squash_count);
      committed_nxt = committed_r + COUNT_W'(commit_in) - COUNT_W'(pop);
    end
  end

  // Ready from the next occupancy
  // A squash only lowers the occupancy, so a step that would fill the queue
  // leaves room whenever any entry is squashed.
  assign ready_nxt = ~i_safe_state & ~((count_step == COUNT_W'(DEPTH)) & ~squash_any);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      count_r     <= '0;
      committed_r <= '0;
      monitor_r   <= '0;
      ready_r     <= 1'b0;
      shown_r     <= 1'b0;
    end else begin
      wr_ptr_r    <= wr_ptr_nxt;
      rd_ptr_r    <= rd_ptr_nxt;
      count_r     <= count_nxt;
      committed_r <= committed_nxt;
      monitor_r   <= monitor_nxt;
      ready_r     <= ready_nxt;
      shown_r     <= shown_nxt;
    end
  end

  // Entry storage
  pml_held_enc #(
      .LANES   (LANES),
      .FIELDS_W(FIELDS_W)
  ) u_enc (
      .i_data(i_data),
      .o_word(word_in)
  );

  assign rd_addr[0] = rd_ptr_r;
  assign rd_addr[1] = rd_ptr_r + PTR_W'(1);
  assign rd_addr[2] = rd_ptr_r + PTR_W'(2);

  pml_ram_ar #(
      .WIDTH (STORE_W),
      .DEPTH (DEPTH),
      .READS (3),
      .WRITES(1)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(word_in),
      .i_rd_addr(rd_addr),
      .o_rd_data(word_out)
  );

  // Read the next head and the entry behind it
  // The row select and the decoder do not fit in one cycle, so the codewords
  // are registered a cycle before they are decoded. They keep their check
  // bits there, and no entry is read before the cycle after its write
  // because the window is at least three cycles.
  assign word_nxt[0] = pop ? word_out[1] : word_out[0];
  assign word_nxt[1] = pop ? word_out[2] : word_out[1];

  always_ff @(posedge i_clk) begin
    word_r <= word_nxt;
  end

  // Decode the head and the entry behind it
  for (genvar port = 0; port < 2; port++) begin : g_dec
    pml_held_dec #(
        .LANES   (LANES),
        .FIELDS_W(FIELDS_W)
    ) u_dec (
        .i_word     (word_r[port]),
        .o_data     (entry_data[port]),
        .o_single   (entry_single[port]),
        .o_lane_bad (entry_lane_bad[port]),
        .o_field_bad(entry_field_bad[port])
    );
  end

  // Load the entry presented next cycle
  // The register is reloaded every cycle, so an upset in it lasts one cycle.
  // Neither it nor the codeword registers need a reset, because an entry is
  // read two cycles before it can be presented. A presented entry whose
  // stored copy has gone bad keeps the payload already on the egress.
  assign entry_keep = shown_nxt & (entry_lane_bad[0] | entry_field_bad[0]);

  always_ff @(posedge i_clk) begin
    if (!entry_keep) begin
      head_data_r      <= entry_data[pop];
      head_single_r    <= entry_single[pop];
      head_lane_bad_r  <= entry_lane_bad[pop];
      head_field_bad_r <= entry_field_bad[pop];
    end
  end

  assign o_data = head_data_r;
  assign o_lane_bad = head_lane_bad_r;
  assign o_field_bad = head_field_bad_r;
  assign o_corrected = pop & head_single_r;
  assign o_ready = ready_r;
  assign o_shown = shown_r;
  assign o_empty = (count_r == '0);

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  if (DEPTH != (1 << PTR_W)) begin : g_depth_check
    $error("queue depth %0d is not a power of two", DEPTH);
  end

  if (DEPTH < WINDOW + 1) begin : g_window_check
    $error("queue depth %0d below window %0d plus one", DEPTH, WINDOW);
  end

  // The codeword registers read an entry one cycle after its write at the earliest
  if (WINDOW < 3) begin : g_lookahead_check
    $error("window %0d too short for the codeword registers", WINDOW);
  end

  // Cycle stamps kept for checking only
  logic [31:0] cycle_r;
  logic [31:0] stamp_r [DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1;
      if (push) begin
        stamp_r[wr_ptr_r] <= cycle_r;
      end
    end
  end

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) 32'(count_r) <= DEPTH)
  else $error("queue occupancy %0d above depth %0d", count_r, DEPTH);

  a_committed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) committed_r <= count_r)
  else $error("committed count %0d above occupancy %0d", committed_r, count_r);

  a_uncommitted_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || i_safe_state)
    32'(count_r - committed_r) == 32'($countones(
      monitor_r
  )))
  else
    $error(
        "uncommitted entries %0d differ from monitor count %0d",
        count_r - committed_r,
        $countones(
            monitor_r
        )
    );

  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    push |-> 32'(count_r) < DEPTH)
  else $error("entry taken into a full queue");

  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_valid && !i_ready |=> o_valid)
  else $error("egress valid dropped before its handshake");

  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_valid && !i_ready |=> $stable(
      o_data
  ))
  else $error("egress payload changed before its handshake");

  a_window_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    pop |-> cycle_r - stamp_r[rd_ptr_r] >= 32'(WINDOW))
  else $error("entry left %0d cycles after its handshake", cycle_r - stamp_r[rd_ptr_r]);

  if (HOLD_BAD) begin : g_hold_check
    a_bad_held_back :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_valid && !shown_r |-> !head_bad)
    else $error("uncorrectable entry presented");
  end

  a_valid_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_valid |-> count_r != '0)
  else $error("egress valid from an empty queue");
`endif

endmodule
