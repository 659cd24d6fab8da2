// Shadow-state bank

module pml_shadow
  import pml_pkg::*;
#(
    parameter int STATE_W = 1024,
    parameter int WINDOW  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,

    input  logic [STATE_W-1:0] i_state,
    output logic               o_restore_valid,
    output logic [STATE_W-1:0] o_restore_state
);

  // Split the ring into banks of at most ARRAY_MAX_BITS
  localparam int ARRAY_MAX_BITS = 4096;
  localparam int BANKS = (STATE_W * WINDOW + ARRAY_MAX_BITS - 1) / ARRAY_MAX_BITS;
  localparam int BANK_W = (STATE_W + BANKS - 1) / BANKS;
  localparam int SLOT_W = (WINDOW > 1) ? $clog2(WINDOW) : 1;

  logic [ SLOT_W-1:0] slot_r;
  logic [ SLOT_W-1:0] slot_nxt;
  logic [ SLOT_W-1:0] restore_slot;
  logic [STATE_W-1:0] snapshot;

  // Advance the write pointer every cycle
  always_comb begin
    slot_nxt = slot_r + 1'b1;
    if (slot_r == SLOT_W'(WINDOW - 1)) begin
      slot_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot_nxt;
    end
  end

  // Step back by the distance. At the full window this is the slot being
  // overwritten, which still reads its old snapshot.
  always_comb begin
    logic [SLOT_W:0] back;
    back = {1'b0, slot_r} - (SLOT_W + 1)'(i_rollback_distance);
    if (back[SLOT_W]) begin
      back = back + (SLOT_W + 1)'(WINDOW);
    end
    restore_slot = back[SLOT_W-1:0];
  end

  // Write a snapshot every cycle
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam int LOW = bank * BANK_W;
    localparam int WIDTH = (bank == BANKS - 1) ? STATE_W - LOW : BANK_W;

    pml_ram_ar #(
        .WIDTH (WIDTH),
        .DEPTH (WINDOW),
        .READS (1),
        .WRITES(1)
    ) u_ring (
        .i_clk    (i_clk),
        .i_wr_en  (1'b1),
        .i_wr_addr(slot_r),
        .i_wr_data(i_state[LOW+:WIDTH]),
        .i_rd_addr(restore_slot),
        .o_rd_data(snapshot[LOW+:WIDTH])
    );
  end

  // Restore the current state at distance 0
  assign o_restore_valid = i_rollback_valid;
  assign o_restore_state = (i_rollback_distance == '0) ? i_state : snapshot;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  if (BANK_W * WINDOW > ARRAY_MAX_BITS) begin : g_bad_bank
    $error("bank of %0d bits exceeds %0d", BANK_W * WINDOW, ARRAY_MAX_BITS);
  end

  logic [SLOT_W:0] filled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= '0;
    end else if (32'(filled_r) < WINDOW) begin
      filled_r <= filled_r + 1'b1;
    end
  end

  a_distance_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_rollback_valid |-> 32'(i_rollback_distance) <= WINDOW)
  else $error("rollback distance %0d beyond window %0d", i_rollback_distance, WINDOW);

  a_snapshot_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_rollback_valid |-> 32'(i_rollback_distance) <= 32'(filled_r))
  else $error("restore of a snapshot not taken since reset");
`endif

endmodule
