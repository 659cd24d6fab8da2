// Replay log with rewinding delivery

module pml_replay_log
  import pml_pkg::*;
#(
    parameter  int WINDOW   = 8,
    parameter  int LANES    = 0,
    parameter  int FIELDS_W  = 64,
    parameter  int DEPTH    = 16,
    localparam int WIDTH    = LANES * TCM_DATA_W + FIELDS_W,
    localparam int STORE_W  = held_word_w(LANES, FIELDS_W),
    localparam int PTR_W    = $clog2(DEPTH),
    localparam int COUNT_W  = PTR_W + 1,
    localparam int REWIND_W = $clog2(WINDOW + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,
    input logic              i_hold,
    input logic              i_safe_state,

    input  logic             i_in_valid,
    output logic             o_in_ready,
    input  logic [WIDTH-1:0] i_in_data,

    output logic               o_out_valid,
    input  logic               i_out_ready,
    output logic [  WIDTH-1:0] o_out_data,
    output logic [STORE_W-1:0] o_out_word,
    output logic               o_out_bad,
    output logic               o_out_corrected
);

  // Pointers carry a wrap bit
  logic [ COUNT_W-1:0] wr_ptr_r;
  logic [ COUNT_W-1:0] deliver_ptr_r;
  logic [ COUNT_W-1:0] deliver_ptr_nxt;
  logic [ COUNT_W-1:0] free_ptr_r;
  logic [ COUNT_W-1:0] count_r;
  logic [ COUNT_W-1:0] count_nxt;
  logic                ready_r;

  // Monitor bit j is set when an entry was delivered j cycles ago
  logic [    WINDOW:1] monitor_r;
  logic [    WINDOW:1] monitor_nxt;

  logic [    WINDOW:1] discard;
  logic [    WINDOW:1] rewind_bits;
  logic [REWIND_W-1:0] rewind_count;
  logic                full_gate;
  logic                pending;
  logic                accept;
  logic                deliver;
  logic                free;

  // Stored entries with their check bits
  logic [ STORE_W-1:0] word_in;
  logic [ STORE_W-1:0] word_out;
  logic                out_single;
  logic                out_lane_bad;
  logic                out_field_bad;
  logic                out_uncorrectable;

  // Decode the discarded cycles of a broadcast
  for (genvar age = 1; age <= WINDOW; age++) begin : g_discard
    assign discard[age] = i_rollback_valid & (i_rollback_distance >= DIST_W'(age));
  end

  assign full_gate   = i_rollback_valid & (i_rollback_distance == DIST_W'(WINDOW));

  // Count the deliveries to present again
  assign rewind_bits = monitor_r & discard;

  always_comb begin
    rewind_count = '0;
    for (int age = 1; age <= WINDOW; age++) begin
      rewind_count = rewind_count + REWIND_W'(rewind_bits[age]);
    end
  end

  // Arrivals are dropped in the safe state
  assign accept = i_in_valid & ready_r & ~i_safe_state;

  // Present the entry at the delivery pointer unless it is uncorrectable
  assign pending = (deliver_ptr_r != wr_ptr_r) & ~i_safe_state;
  assign o_out_valid = pending & ~out_uncorrectable;
  assign o_out_bad = pending & out_uncorrectable;
  assign deliver = o_out_valid & i_out_ready & ~i_rollback_valid & ~i_hold;

  // Free the delivery leaving the window unless this broadcast rewinds it
  assign free = monitor_r[WINDOW] & ~full_gate;

  // Shift the monitor, dropping the discarded cycles
  always_comb begin
    monitor_nxt[1] = deliver;
    for (int age = 2; age <= WINDOW; age++) begin
      monitor_nxt[age] = monitor_r[age-1] & ~discard[age-1];
    end
  end

  assign deliver_ptr_nxt = deliver_ptr_r + COUNT_W'(deliver) - COUNT_W'(rewind_count);
  assign count_nxt = count_r + COUNT_W'(accept) - COUNT_W'(free);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r      <= '0;
      deliver_ptr_r <= '0;
      free_ptr_r    <= '0;
      count_r       <= '0;
      monitor_r     <= '0;
      ready_r       <= 1'b0;
    end else begin
      wr_ptr_r      <= wr_ptr_r + COUNT_W'(accept);
      deliver_ptr_r <= deliver_ptr_nxt;
      free_ptr_r    <= free_ptr_r + COUNT_W'(free);
      count_r       <= count_nxt;
      monitor_r     <= monitor_nxt;
      ready_r       <= i_safe_state | (count_nxt != COUNT_W'(DEPTH));
    end
  end

  // Entry storage
  pml_held_enc #(
      .LANES   (LANES),
      .FIELDS_W(FIELDS_W)
  ) u_enc (
      .i_data(i_in_data),
      .o_word(word_in)
  );

  pml_ram_ar #(
      .WIDTH (STORE_W),
      .DEPTH (DEPTH),
      .READS (1),
      .WRITES(1)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (accept),
      .i_wr_addr(wr_ptr_r[PTR_W-1:0]),
      .i_wr_data(word_in),
      .i_rd_addr(deliver_ptr_r[PTR_W-1:0]),
      .o_rd_data(word_out)
  );

  // Correct the presented entry
  pml_held_dec #(
      .LANES   (LANES),
      .FIELDS_W(FIELDS_W)
  ) u_dec (
      .i_word     (word_out),
      .o_data     (o_out_data),
      .o_single   (out_single),
      .o_lane_bad (out_lane_bad),
      .o_field_bad(out_field_bad)
  );

  assign out_uncorrectable = out_lane_bad | out_field_bad;
  assign o_out_word = word_out;
  assign o_out_corrected = deliver & out_single;

  assign o_in_ready = ready_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  if (DEPTH != (1 << PTR_W)) begin : g_depth_check
    $error("log depth %0d is not a power of two", DEPTH);
  end

  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] delivered;

  assign held = wr_ptr_r - free_ptr_r;
  assign delivered = deliver_ptr_r - free_ptr_r;

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) 32'(count_r) <= DEPTH)
  else $error("log occupancy %0d above depth %0d", count_r, DEPTH);

  a_count_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) count_r == held)
  else $error("log occupancy %0d differs from pointers %0d", count_r, held);

  a_free_behind_delivery :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) delivered <= held)
  else $error("delivery pointer beyond write pointer");

  a_delivered_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    32'(delivered) == 32'($countones(
      monitor_r
  )))
  else
    $error("delivered entries %0d differ from monitor count %0d", delivered, $countones(monitor_r));

  a_no_accept_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    accept |-> 32'(count_r) < DEPTH)
  else $error("arrival taken into a full log");

  a_ready_only_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    !o_in_ready |-> 32'(count_r) == DEPTH || $past(
      !i_rst_n
  ))
  else $error("arrival ready low with room in the log");

  // Check the presented value with a decoder of its own
  // Fault-injection tests force the correction term of u_dec, which must
  // reach the core without tripping this check.
  logic [WIDTH-1:0] check_data;
  logic             check_single;
  logic             check_lane_bad;
  logic             check_field_bad;

  pml_held_dec #(
      .LANES   (LANES),
      .FIELDS_W(FIELDS_W)
  ) u_check_dec (
      .i_word     (word_out),
      .o_data     (check_data),
      .o_single   (check_single),
      .o_lane_bad (check_lane_bad),
      .o_field_bad(check_field_bad)
  );

  a_presentation_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_out_valid && !i_out_ready && !i_rollback_valid && !i_safe_state
    |=> i_safe_state || o_out_bad || (o_out_valid && $stable(
      check_data
  )))
  else $error("presentation dropped or changed before its handshake");

  a_uncorrectable_hidden :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_out_valid |-> !check_lane_bad && !check_field_bad)
  else $error("uncorrectable entry presented");

  a_corrected_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_out_corrected |-> check_single)
  else $error("corrected delivery flagged without a single error");

  a_hold_no_delivery :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_hold |-> !deliver)
  else $error("delivery counted while held");
`endif

endmodule
