// Transaction monitor with cycle and transaction counts

module pml_xdom_monitor
  import pml_pkg::*;
#(
    parameter  int WINDOW  = 8,
    localparam int TALLY_W = $clog2(WINDOW + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_event,

    input  logic               i_rollback_valid,
    input  logic [ DIST_W-1:0] i_rollback_distance,
    output logic [TALLY_W-1:0] o_rewind_count,

    input  logic [TALLY_W-1:0] i_find_count,
    output logic               o_find_ok,
    output logic [ DIST_W-1:0] o_find_age,

    input logic              i_trim_valid,
    input logic [DIST_W-1:0] i_trim_age,

    // Transactions in the last 0 to WINDOW cycles
    output logic [WINDOW:0][TALLY_W-1:0] o_counts,

    output logic o_empty
);

  // Bit j is set when a transaction was made j cycles ago
  logic [WINDOW:1] monitor_r;
  logic [WINDOW:1] monitor_nxt;
  logic [WINDOW:1] kept;
  logic [WINDOW:1] discard;
  logic [WINDOW:1] trim;
  logic [WINDOW:1] found;
  logic [TALLY_W-1:0] prefix[WINDOW+1];

  // Decode the discarded and trimmed cycles
  for (genvar age = 1; age <= WINDOW; age++) begin : g_mask
    assign discard[age] = i_rollback_valid & (i_rollback_distance >= DIST_W'(age));
    assign trim[age]    = i_trim_valid & (i_trim_age >= DIST_W'(age));
  end

  // Count the transactions of the discarded cycles
  always_comb begin
    o_rewind_count = '0;
    for (int age = 1; age <= WINDOW; age++) begin
      o_rewind_count = o_rewind_count + TALLY_W'(monitor_r[age] & discard[age]);
    end
  end

  // Find the cycle of the transaction i_find_count back from now
  assign prefix[0] = '0;
  for (genvar age = 1; age <= WINDOW; age++) begin : g_find
    assign prefix[age] = prefix[age-1] + TALLY_W'(monitor_r[age]);
    assign found[age]  = monitor_r[age] & (prefix[age] == i_find_count);
  end

  always_comb begin
    o_find_age = '0;
    for (int age = 1; age <= WINDOW; age++) begin
      if (found[age]) o_find_age = DIST_W'(age);
    end
  end

  assign o_find_ok = |found;

  for (genvar age = 0; age <= WINDOW; age++) begin : g_counts
    assign o_counts[age] = prefix[age];
  end

  // Shift, dropping the discarded and trimmed cycles
  assign kept = monitor_r & ~discard & ~trim;

  always_comb begin
    monitor_nxt[1] = i_event;
    for (int age = 2; age <= WINDOW; age++) begin
      monitor_nxt[age] = kept[age-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      monitor_r <= '0;
    end else begin
      monitor_r <= monitor_nxt;
    end
  end

  assign o_empty = monitor_r == '0;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_no_trim_in_rollback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !(i_rollback_valid && i_trim_valid))
  else $error("trim in a rollback cycle");

  a_found_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(found))
  else $error("monitor found %0d matches", $countones(found));

  a_no_event_in_rollback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_rollback_valid |-> !i_event)
  else $error("transaction counted in a rollback cycle");
`endif

endmodule
