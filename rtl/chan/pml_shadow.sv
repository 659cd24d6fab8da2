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
    output logic [STATE_W-1:0] o_restore_state,

    input logic i_fence,

    output logic       o_restrobe,
    output logic       o_corrected,
    output logic       o_double,
    output logic [6:0] o_double_slice,
    output logic       o_restore_fail
);

  // Store every slice as {check, data}, one after the other
  localparam int SLICES = slice_count(STATE_W);
  localparam int SLICE_CHECK_W = word_check_w(SLICE_W);
  localparam int SLICE_CODE_W = SLICE_W + SLICE_CHECK_W;
  localparam int SYNDROME_W = snapshot_check_w(STATE_W);
  localparam int STORED_W = STATE_W + SYNDROME_W;

  // Split the ring into banks of at most ARRAY_MAX_BITS
  localparam int ARRAY_MAX_BITS = 4096;
  localparam int BANKS = (STORED_W * WINDOW + ARRAY_MAX_BITS - 1) / ARRAY_MAX_BITS;
  localparam int BANK_W = (STORED_W + BANKS - 1) / BANKS;
  localparam int SLOT_W = (WINDOW > 1) ? $clog2(WINDOW) : 1;

  logic [    SLOT_W-1:0] slot_r;
  logic [    SLOT_W-1:0] slot_nxt;
  logic [    SLOT_W-1:0] restore_slot;
  logic                  write_en;
  logic [  STORED_W-1:0] stored_wr;
  logic [  STORED_W-1:0] stored_rd;
  logic [    SLOT_W-1:0] read_slot;
  logic [   STATE_W-1:0] snapshot;
  logic [   STATE_W-1:0] repaired;
  logic [SYNDROME_W-1:0] syndrome;
  logic [    SLICES-1:0] slice_single;
  logic [    SLICES-1:0] slice_double;
  logic [    SLICES-1:0] slice_check_single;
  logic [    SLICES-1:0] slice_repair;
  logic                  restore_checked;
  logic [SYNDROME_W-1:0] presented_check;
  logic [SYNDROME_W-1:0] restored_check;
  logic [SYNDROME_W-1:0] restored_check_r;
  logic                  compare_r;
  logic                  restore_fail_r;

  logic [    SLOT_W-1:0] pending_slot_r;
  logic [SYNDROME_W-1:0] syndrome_r;
  logic                  pending_r;
  logic                  flagged_r;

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

  // Encode, check and repair each slice
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    localparam int LOW = slice * SLICE_W;
    localparam int WIDTH = (LOW + SLICE_W > STATE_W) ? STATE_W - LOW : SLICE_W;
    localparam int CHECK_W = word_check_w(WIDTH);
    localparam int CODE_LOW = slice * SLICE_CODE_W;
    localparam int CHECK_LOW = slice * SLICE_CHECK_W;

    logic [CHECK_W-1:0] check;
    logic [  WIDTH-1:0] flip;
    logic [CHECK_W-1:0] check_flip;
    logic [CHECK_W-1:0] live_check_flip;
    logic [  WIDTH-1:0] live_flip_unused;
    logic               live_single_unused;
    logic               live_double_unused;

    pml_word_enc #(
        .WIDTH(WIDTH)
    ) u_enc (
        .i_data (i_state[LOW+:WIDTH]),
        .o_check(check)
    );

    assign stored_wr[CODE_LOW+:WIDTH+CHECK_W]  = {check, i_state[LOW+:WIDTH]};
    assign presented_check[CHECK_LOW+:CHECK_W] = check;

    pml_word_syn #(
        .WIDTH(WIDTH)
    ) u_syn (
        .i_data    (stored_rd[CODE_LOW+:WIDTH]),
        .i_check   (stored_rd[CODE_LOW+WIDTH+:CHECK_W]),
        .o_syndrome(syndrome[CHECK_LOW+:CHECK_W])
    );

    // A double leaves the flip mask empty, so its slice passes raw.
    pml_word_fix #(
        .WIDTH(WIDTH)
    ) u_fix (
        .i_syndrome  (syndrome_r[CHECK_LOW+:CHECK_W]),
        .o_flip      (flip),
        .o_check_flip(check_flip),
        .o_single    (slice_single[slice]),
        .o_double    (slice_double[slice])
    );

    assign slice_check_single[slice] = |check_flip;

    // Mark the slices that need a re-strobe while the restore is read
    // Only the check-bit match of this classifier is used, so synthesis keeps
    // a small compare per slice ahead of the flag register.
    pml_word_fix #(
        .WIDTH(WIDTH)
    ) u_live_fix (
        .i_syndrome  (syndrome[CHECK_LOW+:CHECK_W]),
        .o_flip      (live_flip_unused),
        .o_check_flip(live_check_flip),
        .o_single    (live_single_unused),
        .o_double    (live_double_unused)
    );

    assign slice_repair[slice]  = (|syndrome[CHECK_LOW+:CHECK_W]) & ~(|live_check_flip);

    assign snapshot[LOW+:WIDTH] = stored_rd[CODE_LOW+:WIDTH];
    assign repaired[LOW+:WIDTH] = stored_rd[CODE_LOW+:WIDTH] ^ flip;

    // Take the check bits of the data that goes to the core. The stored
    // check bits with the syndrome give those of a raw restore, so that a
    // check-bit single, whose data is right, does not fail the check. A
    // re-strobe loads the corrected slices.
    always_comb begin
      if (i_rollback_valid) begin
        restored_check[CHECK_LOW+:CHECK_W] = stored_rd[CODE_LOW+WIDTH+:CHECK_W] ^
            syndrome[CHECK_LOW+:CHECK_W];
      end else begin
        restored_check[CHECK_LOW+:CHECK_W] = stored_rd[CODE_LOW+WIDTH+:CHECK_W] ^ check_flip;
      end
    end
  end

  // Read the pending row again when no new rollback comes
  assign read_slot = i_rollback_valid ? restore_slot : pending_slot_r;

  // Write a snapshot in every cycle that restores nothing
  assign write_en  = ~o_restore_valid;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam int LOW = bank * BANK_W;
    localparam int WIDTH = (bank == BANKS - 1) ? STORED_W - LOW : BANK_W;

    pml_ram_ar #(
        .WIDTH (WIDTH),
        .DEPTH (WINDOW),
        .READS (1),
        .WRITES(1)
    ) u_ring (
        .i_clk    (i_clk),
        .i_wr_en  (write_en),
        .i_wr_addr(slot_r),
        .i_wr_data(stored_wr[LOW+:WIDTH]),
        .i_rd_addr(read_slot),
        .o_rd_data(stored_rd[LOW+:WIDTH])
    );
  end

  // Hold the syndromes of a stored restore for one cycle
  // The re-strobe flag is registered so that the re-strobe, which stalls the
  // primary, comes from flops and not from an OR over every slice. A snapshot
  // whose only errors are check-bit singles restored the right state and
  // does not set it.
  assign restore_checked = i_rollback_valid & (i_rollback_distance != '0) & ~i_fence;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      flagged_r <= 1'b0;
    end else begin
      pending_r <= restore_checked;
      flagged_r <= restore_checked & (|slice_repair);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rollback_valid) begin
      pending_slot_r <= restore_slot;
      syndrome_r     <= syndrome;
    end
  end

  // Re-strobe unless a new rollback takes precedence
  assign o_restrobe      = flagged_r & ~i_rollback_valid;
  assign o_restore_valid = i_rollback_valid | o_restrobe;
  assign o_corrected     = pending_r & (|slice_single);
  assign o_double        = pending_r & (|slice_double);

  // Name the lowest slice with a double
  always_comb begin
    o_double_slice = '0;
    for (int slice = SLICES - 1; slice >= 0; slice--) begin
      if (slice_double[slice]) begin
        o_double_slice = 7'(slice);
      end
    end
  end

  // Check the state the core presents after each restore of a snapshot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compare_r <= 1'b0;
    end else begin
      compare_r <= restore_checked | o_restrobe;
    end
  end

  always_ff @(posedge i_clk) begin
    if (restore_checked || o_restrobe) begin
      restored_check_r <= restored_check;
    end
  end

  // Register the result of the check
  // The encoders on the state port and the compare fill the cycle, so the
  // report leaves from a flop one cycle after the check.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restore_fail_r <= 1'b0;
    end else begin
      restore_fail_r <= compare_r & (presented_check != restored_check_r);
    end
  end

  assign o_restore_fail = restore_fail_r;

  // Select the restore data
  always_comb begin
    if (!i_rollback_valid) begin
      o_restore_state = repaired;
    end else if (i_rollback_distance == '0) begin
      o_restore_state = i_state;
    end else begin
      o_restore_state = snapshot;
    end
  end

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

  logic restore_checked_d1_r;
  logic restrobe_d1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restore_checked_d1_r <= 1'b0;
      restrobe_d1_r        <= 1'b0;
    end else begin
      restore_checked_d1_r <= restore_checked;
      restrobe_d1_r        <= o_restrobe;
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

  a_restrobe_after_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_restrobe |-> restore_checked_d1_r)
  else $error("re-strobe without a restore of a stored snapshot in the cycle before");

  a_restrobe_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_restrobe |-> !restrobe_d1_r)
  else $error("re-strobe in two cycles in a row");

  a_no_write_on_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (i_rollback_valid || o_restrobe) |-> !write_en)
  else $error("snapshot written in a broadcast or re-strobe cycle");

  a_flag_matches_syndromes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    pending_r |-> flagged_r == |(slice_double | (slice_single & ~slice_check_single)))
  else $error("registered re-strobe flag disagrees with the registered syndromes");

  a_check_single_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    pending_r && (slice_check_single != '0) |-> o_corrected)
  else $error("check-bit single in a restored snapshot not counted");
`endif

endmodule
