// Commit queue properties

module pml_commit_queue_check
  import pml_pkg::*;
#(
    parameter  int WINDOW  = 8,
    parameter  int WIDTH   = 64,
    parameter  int DEPTH   = 16,
    localparam int COUNT_W = $clog2(DEPTH) + 2,
    localparam int AGE_W   = $clog2(WINDOW + 2)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,
    input logic              i_safe_state,

    input logic             i_valid,
    input logic             o_ready,
    input logic [WIDTH-1:0] i_data,

    input logic             i_permit,
    input logic             o_valid,
    input logic             i_ready,
    input logic [WIDTH-1:0] o_data,
    input logic             o_fault,

    input logic [COUNT_W-2:0] count_r
);

  // Choose the tracked entry
`ifdef FORMAL
  // Leave undriven, so that the proof takes a free value every cycle
  (* anyseq *) logic pick;
`else
  logic pick;
  always_ff @(posedge i_clk) pick <= 1'($urandom_range(0, 3) == 0);
`endif

  logic               first_r = 1'b1;
  logic               live_r;
  logic               safe_seen_r;
  logic               shown_r;
  logic [  WIDTH-1:0] shown_data_r;
  logic [   WINDOW:1] pushed_r;
  logic [COUNT_W-1:0] count_model_r;

  logic               push;
  logic               pop;
  logic [   WINDOW:1] discard;
  logic [   WINDOW:1] squashed;
  logic [COUNT_W-1:0] squash_count;

  // Track one entry
  logic               track_r;
  logic [  WIDTH-1:0] track_data_r;
  logic [COUNT_W-1:0] track_ahead_r;
  logic [  AGE_W-1:0] track_age_r;
  logic               track_shown_r;
  logic               track_head;
  logic               track_squash;
  logic               track_leave;

  // Decode the handshakes and the discarded cycles
  assign push = i_valid & o_ready & ~i_rollback_valid & ~i_safe_state;
  assign pop  = o_valid & i_ready;

  for (genvar age = 1; age <= WINDOW; age++) begin : g_discard
    assign discard[age] = i_rollback_valid & (32'(i_rollback_distance) >= age);
  end

  assign squashed = pushed_r & discard;

  always_comb begin
    squash_count = '0;
    for (int age = 1; age <= WINDOW; age++) squash_count += COUNT_W'(squashed[age]);
  end

  // Count the live entries
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      live_r        <= 1'b0;
      safe_seen_r   <= 1'b0;
      shown_r       <= 1'b0;
      pushed_r      <= '0;
      count_model_r <= '0;
    end else begin
      live_r       <= 1'b1;
      safe_seen_r  <= safe_seen_r | i_safe_state;
      shown_r      <= o_valid & ~i_ready;
      shown_data_r <= o_data;
      pushed_r     <= '0;
      if (i_safe_state) begin
        count_model_r <= COUNT_W'(shown_r & ~pop);
      end else begin
        pushed_r[1] <= push;
        for (int age = 2; age <= WINDOW; age++) begin
          pushed_r[age] <= pushed_r[age-1] & ~discard[age-1];
        end
        count_model_r <= count_model_r + COUNT_W'(push) - COUNT_W'(pop) - squash_count;
      end
    end
  end

  // Follow the tracked entry to the head
  assign track_head = track_r & (track_ahead_r == '0);
  assign track_squash = track_r & i_rollback_valid & (32'(track_age_r) <= 32'(i_rollback_distance));
  assign track_leave = track_head & pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
    end else if (!track_r) begin
      if (push && pick) begin
        track_r       <= 1'b1;
        track_data_r  <= i_data;
        track_ahead_r <= count_model_r - COUNT_W'(pop);
        track_age_r   <= AGE_W'(1);
        track_shown_r <= 1'b0;
      end
    end else begin
      if (track_leave || track_squash || (i_safe_state && !track_shown_r)) begin
        track_r <= 1'b0;
      end
      if (pop && !track_head) track_ahead_r <= track_ahead_r - COUNT_W'(1);
      if (32'(track_age_r) <= WINDOW) track_age_r <= track_age_r + AGE_W'(1);
      track_shown_r <= track_head & o_valid & ~i_ready;
    end
  end

  // Constrain the inputs
`ifdef FORMAL
  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (i_rollback_valid) assume (i_rollback_distance >= 1 && 32'(i_rollback_distance) <= WINDOW);
    if (safe_seen_r && i_rst_n) assume (i_safe_state);
    if (i_safe_state) assume (!i_rollback_valid);
  end

  // Occupancy and flow control
  a_count_bound :
  assert property (@(posedge i_clk) !i_rst_n || 32'(count_model_r) <= DEPTH);
  a_count_match :
  assert property (@(posedge i_clk) !i_rst_n || COUNT_W'(count_r) == count_model_r);
  a_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || !push || 32'(count_model_r) < DEPTH);
  a_ready_full :
  assert property (@(posedge i_clk)
      !i_rst_n || !live_r || safe_seen_r || o_ready || 32'(count_model_r) == DEPTH);
  a_valid_has_entry :
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || count_model_r != '0);

  // Egress handshake
  a_valid_held :
  assert property (@(posedge i_clk) !i_rst_n || !shown_r || o_valid);
  a_data_held :
  assert property (@(posedge i_clk) !i_rst_n || !shown_r || o_data == shown_data_r);
  a_safe_shown_only :
  assert property (@(posedge i_clk) !i_rst_n || !i_safe_state || o_valid == shown_r);

  // Order and window of the tracked entry
  a_track_data :
  assert property (@(posedge i_clk) !i_rst_n || !(track_head && o_valid) || o_data == track_data_r);

  // Check bits of entries written here never report
  a_no_false_fault :
  assert property (@(posedge i_clk) !i_rst_n || !o_fault);
  a_track_window :
  assert property (@(posedge i_clk) !i_rst_n || !(track_head && o_valid) || 32'(track_age_r) >= WINDOW);
  a_track_on_time :
  assert property (@(posedge i_clk)
      !i_rst_n || !(track_head && 32'(track_age_r) >= WINDOW && i_permit && !i_safe_state
      && !track_squash) || o_valid);
`else
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      32'(count_model_r) <= DEPTH)
  else $error("occupancy %0d above depth", count_model_r);

  a_count_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      COUNT_W'(count_r) == count_model_r)
  else $error("occupancy %0d, expected %0d", count_r, count_model_r);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      push |-> 32'(count_model_r) < DEPTH)
  else $error("entry taken into a full queue");

  a_ready_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !o_ready && live_r && !safe_seen_r |-> 32'(count_model_r) == DEPTH)
  else $error("ready low with %0d entries", count_model_r);

  a_valid_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_valid |-> count_model_r != '0)
  else $error("egress valid from an empty queue");

  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("egress valid or payload changed before its handshake");

  a_safe_shown_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_safe_state |-> o_valid == shown_r)
  else $error("safe state presents an entry that was not shown");

  a_track_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      track_head && o_valid |-> o_data == track_data_r && 32'(track_age_r) >= WINDOW)
  else $error("head entry out of order or early, age %0d", track_age_r);

  a_track_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      track_head && 32'(track_age_r) >= WINDOW && i_permit && !i_safe_state && !track_squash
      |-> o_valid)
  else $error("eligible head entry not presented");

  a_no_false_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !o_fault)
  else $error("held-data fault from an entry written without upsets");
`endif

endmodule

bind pml_commit_queue pml_commit_queue_check #(
    .WINDOW(WINDOW),
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
) u_check (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_rollback_valid   (i_rollback_valid),
    .i_rollback_distance(i_rollback_distance),
    .i_safe_state       (i_safe_state),
    .i_valid            (i_valid),
    .o_ready            (o_ready),
    .i_data             (i_data),
    .i_permit           (i_permit),
    .o_valid            (o_valid),
    .i_ready            (i_ready),
    .o_data             (o_data),
    .o_fault            (o_fault),
    .count_r            (count_r)
);
