// Replay log properties

module pml_replay_log_check
  import pml_pkg::*;
#(
    parameter  int WINDOW  = 8,
    parameter  int WIDTH   = 64,
    parameter  int WORD_W  = 72,
    parameter  int DEPTH   = 16,
    localparam int PTR_W   = $clog2(DEPTH) + 1,
    localparam int COUNT_W = $clog2(DEPTH) + 2,
    localparam int AGE_W   = $clog2(WINDOW + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,
    input logic              i_hold,
    input logic              i_safe_state,

    input logic             i_in_valid,
    input logic             o_in_ready,
    input logic [WIDTH-1:0] i_in_data,

    input logic              o_out_valid,
    input logic              i_out_ready,
    input logic [ WIDTH-1:0] o_out_data,
    input logic [WORD_W-1:0] o_out_word,
    input logic              o_out_bad,

    input logic [PTR_W-1:0] wr_ptr_r,
    input logic [PTR_W-1:0] deliver_ptr_r,
    input logic [PTR_W-1:0] free_ptr_r,
    input logic [PTR_W-1:0] count_r
);

  // Choose the tracked arrival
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
  logic [   WINDOW:1] delivered_r;
  logic [COUNT_W-1:0] held_r;
  logic [COUNT_W-1:0] pending_r;

  logic               accept;
  logic               deliver;
  logic               free;
  logic [   WINDOW:1] discard;
  logic [   WINDOW:1] rewound;
  logic [COUNT_W-1:0] rewind_count;
  logic [  PTR_W-1:0] held_pointers;
  logic [  PTR_W-1:0] delivered_pointers;

  // Track one arrival
  logic               track_r;
  logic [  WIDTH-1:0] track_data_r;
  logic [COUNT_W-1:0] track_ahead_r;
  logic               track_done_r;
  logic [  AGE_W-1:0] track_age_r;
  logic               track_next;
  logic               track_rewind;
  logic [COUNT_W-1:0] track_older;

  // Decode arrivals, deliveries and the discarded cycles
  assign accept  = i_in_valid & o_in_ready & ~i_safe_state;
  assign deliver = o_out_valid & i_out_ready & ~i_rollback_valid & ~i_hold;

  for (genvar age = 1; age <= WINDOW; age++) begin : g_discard
    assign discard[age] = i_rollback_valid & (32'(i_rollback_distance) >= age);
  end

  assign rewound = delivered_r & discard;
  assign free    = delivered_r[WINDOW] & ~discard[WINDOW];

  always_comb begin
    rewind_count = '0;
    for (int age = 1; age <= WINDOW; age++) rewind_count += COUNT_W'(rewound[age]);
  end

  // Count held and undelivered entries
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      live_r      <= 1'b0;
      safe_seen_r <= 1'b0;
      delivered_r <= '0;
      held_r      <= '0;
      pending_r   <= '0;
    end else begin
      live_r         <= 1'b1;
      safe_seen_r    <= safe_seen_r | i_safe_state;
      delivered_r[1] <= deliver;
      for (int age = 2; age <= WINDOW; age++) begin
        delivered_r[age] <= delivered_r[age-1] & ~discard[age-1];
      end
      held_r    <= held_r + COUNT_W'(accept) - COUNT_W'(free);
      pending_r <= pending_r + COUNT_W'(accept) - COUNT_W'(deliver) + rewind_count;
    end
  end

  // Follow the tracked arrival through deliveries and rewinds
  assign track_next = track_r & ~track_done_r & (track_ahead_r == '0);
  assign track_rewind = track_r & track_done_r & i_rollback_valid
      & (32'(track_age_r) <= 32'(i_rollback_distance));

  always_comb begin
    track_older = '0;
    for (int age = 1; age <= WINDOW; age++) begin
      if (age > 32'(track_age_r)) track_older += COUNT_W'(rewound[age]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_safe_state) begin
      track_r <= 1'b0;
    end else if (!track_r) begin
      if (accept && pick) begin
        track_r       <= 1'b1;
        track_data_r  <= i_in_data;
        track_ahead_r <= pending_r - COUNT_W'(deliver) + rewind_count;
        track_done_r  <= 1'b0;
      end
    end else if (!track_done_r) begin
      if (deliver && track_next) begin
        track_done_r <= 1'b1;
        track_age_r  <= AGE_W'(1);
      end else begin
        track_ahead_r <= track_ahead_r - COUNT_W'(deliver) + rewind_count;
      end
    end else if (track_rewind) begin
      track_done_r  <= 1'b0;
      track_ahead_r <= track_older;
    end else if (32'(track_age_r) == WINDOW) begin
      track_r <= 1'b0;
    end else begin
      track_age_r <= track_age_r + AGE_W'(1);
    end
  end

  assign held_pointers      = wr_ptr_r - free_ptr_r;
  assign delivered_pointers = deliver_ptr_r - free_ptr_r;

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
  assert property (@(posedge i_clk) !i_rst_n || 32'(held_r) <= DEPTH);
  a_count_match :
  assert property (@(posedge i_clk) !i_rst_n || COUNT_W'(count_r) == held_r);
  a_pending_bound :
  assert property (@(posedge i_clk) !i_rst_n || pending_r <= held_r);
  a_free_behind_delivery :
  assert property (@(posedge i_clk) !i_rst_n || delivered_pointers <= held_pointers);
  a_pointers_match :
  assert property (@(posedge i_clk)
      !i_rst_n || COUNT_W'(held_pointers - delivered_pointers) == pending_r);
  a_ready_full :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || o_in_ready || 32'(held_r) == DEPTH);

  // Presentation and delivery order
  a_present_pending :
  assert property (@(posedge i_clk) !i_rst_n || o_out_valid == (pending_r != '0 && !i_safe_state));
  a_track_data :
  assert property (@(posedge i_clk)
      !i_rst_n || !(track_next && o_out_valid) || o_out_data == track_data_r);
  a_track_word :
  assert property (@(posedge i_clk)
      !i_rst_n || !(track_next && o_out_valid) || o_out_word[WIDTH-1:0] == track_data_r);

  // Check bits of entries written here never report
  a_no_false_bad :
  assert property (@(posedge i_clk) !i_rst_n || !o_out_bad);
`else
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) 32'(held_r) <= DEPTH)
  else $error("log holds %0d entries, above depth", held_r);

  a_count_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      COUNT_W'(count_r) == held_r)
  else $error("occupancy %0d, expected %0d", count_r, held_r);

  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) pending_r <= held_r)
  else $error("more entries to deliver than held");

  a_free_behind_delivery :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      delivered_pointers <= held_pointers)
  else $error("free pointer passed the delivery pointer");

  a_pointers_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      COUNT_W'(held_pointers - delivered_pointers) == pending_r)
  else $error("delivery pointer %0d entries short of the model", pending_r);

  a_ready_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !o_in_ready && live_r |-> 32'(held_r) == DEPTH)
  else $error("arrival ready low with %0d entries", held_r);

  a_present_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_out_valid == (pending_r != '0 && !i_safe_state))
  else $error("presentation valid disagrees with %0d entries to deliver", pending_r);

  a_track_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      track_next && o_out_valid |-> o_out_data == track_data_r)
  else $error("presentation out of order");

  a_track_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      track_next && o_out_valid |-> o_out_word[WIDTH-1:0] == track_data_r)
  else $error("stored codeword of the presentation out of order");

  a_no_false_bad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !o_out_bad)
  else $error("entry found bad without upsets");
`endif

endmodule

bind pml_replay_log pml_replay_log_check #(
    .WINDOW(WINDOW),
    .WIDTH (WIDTH),
    .WORD_W(STORE_W),
    .DEPTH (DEPTH)
) u_check (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_rollback_valid   (i_rollback_valid),
    .i_rollback_distance(i_rollback_distance),
    .i_hold             (i_hold),
    .i_safe_state       (i_safe_state),
    .i_in_valid         (i_in_valid),
    .o_in_ready         (o_in_ready),
    .i_in_data          (i_in_data),
    .o_out_valid        (o_out_valid),
    .i_out_ready        (i_out_ready),
    .o_out_data         (o_out_data),
    .o_out_word         (o_out_word),
    .o_out_bad          (o_out_bad),
    .wr_ptr_r           (wr_ptr_r),
    .deliver_ptr_r      (deliver_ptr_r),
    .free_ptr_r         (free_ptr_r),
    .count_r            (count_r)
);
