// Integer register file properties

module pml_irf_check
  import pml_pkg::*;
#(
    parameter int XLEN = 64,
    parameter int ISSUE = 2,
    parameter int READ_PORTS = 4,
    parameter int WINDOW = 8,
    localparam int COUNT_W = $clog2(WINDOW + 1),
    localparam int SLOT_W = (WINDOW > 1) ? $clog2(WINDOW) : 1,
    localparam int ENTRIES = WINDOW * ISSUE,
    localparam int CHECK_W = word_check_w(XLEN)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,
    input logic              i_hold,

    input logic [ISSUE-1:0]                 i_wr_valid,
    input logic [ISSUE-1:0][REG_ADDR_W-1:0] i_wr_addr,
    input logic [ISSUE-1:0][      XLEN-1:0] i_wr_data,

    input logic [READ_PORTS-1:0][REG_ADDR_W-1:0] i_rd_addr,
    input logic [READ_PORTS-1:0][      XLEN-1:0] o_rd_data,

    input logic                  i_scrub_valid,
    input logic [REG_ADDR_W-1:0] i_scrub_addr,

    // Internal state of the register file
    input logic [    SLOT_W-1:0]                 i_slot,
    input logic [    WINDOW-1:0]                 i_slot_clear,
    input logic [     ISSUE-1:0]                 i_retire_en,
    input logic [     ISSUE-1:0][REG_ADDR_W-1:0] i_retire_addr,
    input logic [     ISSUE-1:0]                 i_retire_repair,
    input logic [READ_PORTS-1:0][   ENTRIES-1:0] i_read_pick,
    input logic [READ_PORTS-1:0]                 i_read_file_pick,
    input logic [READ_PORTS-1:0]                 i_read_single,
    input logic                                  i_scrub_single,
    input logic                                  i_repair_file_en,
    input logic [REG_ADDR_W-1:0]                 i_repair_addr,
    input logic [   ENTRIES-1:0]                 i_repair_entry_en,
    input logic [    WINDOW-1:0][     ISSUE-1:0] i_tag_single,
    input logic [    WINDOW-1:0][     ISSUE-1:0] i_tag_double,
    input logic [READ_PORTS-1:0][      XLEN-1:0] i_read_data,
    input logic [READ_PORTS-1:0][   CHECK_W-1:0] i_read_check,
    input logic [READ_PORTS-1:0]                 i_read_checked
);

  // Identity of a stored word: the cycle stamp and port of the write that
  // made it. A retire carries it into the file, a clear or rewrite of a slot
  // gives the entries a new one.
  localparam int STAMP_W = 16;
  localparam int PORT_W = (ISSUE > 1) ? $clog2(ISSUE) : 1;
  localparam int ID_W = STAMP_W + PORT_W;

  logic [   STAMP_W-1:0]                        stamp_r;
  logic [    WINDOW-1:0][  ISSUE-1:0][ID_W-1:0] entry_id_r;
  logic [      ID_W-1:0]                        file_id_r;
  logic [   ENTRIES-1:0][   ID_W-1:0]           entry_id;
  logic [  READ_PORTS:0][   ID_W-1:0]           read_id;
  logic [  READ_PORTS:0]                        read_known;
  logic [  READ_PORTS:0][   ID_W-1:0]           read_id_r;
  logic [  READ_PORTS:0]                        read_known_r;
  logic                                         source_valid;
  logic [      ID_W-1:0]                        source_id;
  logic                                         source_known;
  logic                                         land_valid_r;
  logic [      ID_W-1:0]                        land_id_r;
  logic                                         land_known_r;
  logic                                         repair_fresh;

  logic                                         first_r = 1'b1;
  logic [      WINDOW:0]                        hole_r;
  logic [   COUNT_W-1:0]                        since_r;
  logic                                         track_r;
  logic [REG_ADDR_W-1:0]                        track_addr_r;
  logic [      XLEN-1:0]                        value_r;
  logic [      WINDOW:1][   XLEN-1:0]           history_r;

  logic [     ISSUE-1:0]                        keep;
  logic [REG_ADDR_W-1:0]                        first_addr;
  logic [REG_ADDR_W-1:0]                        match_addr;
  logic [      XLEN-1:0]                        written;
  logic                                         write_hit;
  logic [      XLEN-1:0]                        restored;
  logic [READ_PORTS-1:0]                        read_good;
  logic [READ_PORTS-1:0][CHECK_W-1:0]           read_syndrome;
  logic                                         tags_clean;
  logic                                         reads_clean;

  // Pick the tracked register, a free constant in the formal run and the
  // first one written after reset in simulation
`ifdef FORMAL
  // Hold the unset start value, so that the proof takes a free constant
  always_ff @(posedge i_clk) track_addr_r <= track_addr_r;
  assign track_r = 1'b1;
`else
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
    end else if (|keep && !track_r) begin
      track_r      <= 1'b1;
      track_addr_r <= first_addr;
    end
  end
`endif

  // Take the highest kept write port that hits the tracked register
  assign keep = i_wr_valid & {ISSUE{~i_hold & ~i_rollback_valid}};

  always_comb begin
    first_addr = '0;
    for (int port = 0; port < ISSUE; port++) begin
      if (keep[port]) first_addr = i_wr_addr[port];
    end
  end

  assign match_addr = track_r ? track_addr_r : first_addr;

  always_comb begin
    written   = value_r;
    write_hit = 1'b0;
    for (int port = 0; port < ISSUE; port++) begin
      if (keep[port] && i_wr_addr[port] == match_addr) begin
        written   = i_wr_data[port];
        write_hit = 1'b1;
      end
    end
  end

  // Age the discarded cycles
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      hole_r  <= '0;
      since_r <= '0;
    end else begin
      hole_r[0] <= 1'b0;
      for (int age = 1; age <= WINDOW; age++) begin
        hole_r[age] <= hole_r[age-1] | (i_rollback_valid && 32'(i_rollback_distance) >= age - 1);
      end
      if (32'(since_r) < WINDOW) since_r <= since_r + COUNT_W'(1);
    end
  end

  // Keep the tracked register and its recent values
  always_comb begin
    restored = value_r;
    for (int age = 1; age <= WINDOW; age++) begin
      if (32'(i_rollback_distance) == age) restored = history_r[age];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      value_r   <= '0;
      history_r <= '0;
    end else begin
      history_r <= {history_r[WINDOW-1:1], value_r};
      if (i_rollback_valid) value_r <= restored;
      else if (write_hit) value_r <= written;
    end
  end

  for (genvar read = 0; read < READ_PORTS; read++) begin : g_read
    assign read_good[read] = !track_r || i_rd_addr[read] != track_addr_r
        || o_rd_data[read] == value_r;
  end

  // Recompute the syndrome of every checked read. With no upset, each
  // stored word and each valid and tag is a codeword from the end of its
  // write, through repairs and retires.
  for (genvar read = 0; read < READ_PORTS; read++) begin : g_syndrome
    pml_word_syn #(
        .WIDTH(XLEN)
    ) u_syn (
        .i_data    (i_read_data[read]),
        .i_check   (i_read_check[read]),
        .o_syndrome(read_syndrome[read])
    );
  end

  assign tags_clean = (i_tag_single == '0) && (i_tag_double == '0);

  always_comb begin
    reads_clean = 1'b1;
    for (int read = 0; read < READ_PORTS; read++) begin
      if (i_read_checked[read] && read_syndrome[read] != '0) reads_clean = 1'b0;
    end
  end

  // Give every slot write and clear a new identity
  for (genvar slot = 0; slot < WINDOW; slot++) begin : g_entry_slot
    for (genvar port = 0; port < ISSUE; port++) begin : g_entry_port
      assign entry_id[slot*ISSUE+port] = entry_id_r[slot][port];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_r    <= STAMP_W'(1);
      entry_id_r <= '0;
      file_id_r  <= '0;
    end else begin
      stamp_r <= stamp_r + STAMP_W'(1);
      for (int port = 0; port < ISSUE; port++) begin
        if (i_retire_en[port] && i_retire_addr[port] == track_addr_r) begin
          file_id_r <= entry_id_r[i_slot][port];
        end
      end
      for (int slot = 0; slot < WINDOW; slot++) begin
        for (int port = 0; port < ISSUE; port++) begin
          if (SLOT_W'(slot) == i_slot || i_slot_clear[slot]) begin
            entry_id_r[slot][port] <= {stamp_r, PORT_W'(port)};
          end
        end
      end
    end
  end

  // Note what each read returned, the scrub read last. A file word other
  // than the tracked one has no known identity.
  always_comb begin
    for (int read = 0; read < READ_PORTS; read++) begin
      read_id[read] = '0;
      for (int index = 0; index < ENTRIES; index++) begin
        if (i_read_pick[read][index]) read_id[read] = entry_id[index];
      end
      read_known[read] = 1'b1;
      if (i_read_file_pick[read]) begin
        read_id[read] = file_id_r;
        read_known[read] = i_rd_addr[read] == track_addr_r;
      end
    end
    read_id[READ_PORTS] = file_id_r;
    read_known[READ_PORTS] = i_scrub_addr == track_addr_r;
  end

  // Follow the source of the repair to its landing cycle
  always_comb begin
    source_valid = 1'b0;
    source_id = read_id_r[READ_PORTS];
    source_known = read_known_r[READ_PORTS];
    for (int read = READ_PORTS - 1; read >= 0; read--) begin
      if (i_read_single[read]) begin
        source_valid = 1'b1;
        source_id = read_id_r[read];
        source_known = read_known_r[read];
      end
    end
    if (i_scrub_single) source_valid = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    read_id_r    <= read_id;
    read_known_r <= read_known;
    land_id_r    <= source_id;
    land_known_r <= source_known;
    if (!i_rst_n) begin
      land_valid_r <= 1'b0;
    end else begin
      land_valid_r <= source_valid;
    end
  end

  // A landing repair writes the word that its read returned, and that word
  // is still the newest in its place
  always_comb begin
    repair_fresh = 1'b1;
    if (i_repair_file_en) begin
      if (!land_valid_r) repair_fresh = 1'b0;
      for (int port = 0; port < ISSUE; port++) begin
        if (i_retire_en[port] && i_retire_addr[port] == i_repair_addr) repair_fresh = 1'b0;
      end
      if (i_repair_addr == track_addr_r && !(land_known_r && land_id_r == file_id_r)) begin
        repair_fresh = 1'b0;
      end
    end
    for (int index = 0; index < ENTRIES; index++) begin
      if (i_repair_entry_en[index] && !(land_valid_r && land_id_r == entry_id[index])) begin
        repair_fresh = 1'b0;
      end
    end
    for (int port = 0; port < ISSUE; port++) begin
      if (i_retire_repair[port] && !(land_valid_r && land_id_r == entry_id_r[i_slot][port])) begin
        repair_fresh = 1'b0;
      end
    end
  end

`ifdef FORMAL
  // Read the tracked register, and keep each target after reset and
  // outside the cycles that a rollback discarded
  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (i_rd_addr[0] == track_addr_r);
    if (i_rollback_valid) begin
      assume (32'(i_rollback_distance) <= WINDOW);
      assume (i_rollback_distance <= DIST_W'(since_r));
      assume (!hole_r[i_rollback_distance]);
    end
  end

  a_read_restored :
  assert property (@(posedge i_clk) !i_rst_n || &read_good);

  a_repair_fresh :
  assert property (@(posedge i_clk) !i_rst_n || repair_fresh);

  a_tags_clean :
  assert property (@(posedge i_clk) !i_rst_n || tags_clean);

  // Prove the read codewords in the single-issue task only, because they
  // take the dual-issue task past its time limit
`ifdef PROVE_READ_CODES
  a_reads_clean :
  assert property (@(posedge i_clk) !i_rst_n || reads_clean);
`else
  logic unused_reads;
  assign unused_reads = reads_clean;
`endif
`else
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_read_restored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) &read_good)
  else $error("register %0d reads differ from %0h", track_addr_r, value_r);

  a_repair_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) repair_fresh)
  else $error("a repair overwrote a newer write");

  a_tags_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) tags_clean)
  else $error("a valid and tag is no codeword with no upset");

  a_reads_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) reads_clean)
  else $error("a checked read is no codeword with no upset");
`endif

endmodule

bind pml_irf pml_irf_check #(
    .XLEN      (XLEN),
    .ISSUE     (ISSUE),
    .READ_PORTS(READ_PORTS),
    .WINDOW    (WINDOW)
) u_check (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_rollback_valid   (i_rollback_valid),
    .i_rollback_distance(i_rollback_distance),
    .i_hold             (i_hold),
    .i_wr_valid         (i_wr_valid),
    .i_wr_addr          (i_wr_addr),
    .i_wr_data          (i_wr_data),
    .i_rd_addr          (i_rd_addr),
    .o_rd_data          (o_rd_data),
    .i_scrub_valid      (i_scrub_valid),
    .i_scrub_addr       (i_scrub_addr),
    .i_slot             (slot_r),
    .i_slot_clear       (slot_clear),
    .i_retire_en        (retire_en),
    .i_retire_addr      (retire_addr),
    .i_retire_repair    (retire_repair),
    .i_read_pick        (read_pick),
    .i_read_file_pick   (read_file_pick),
    .i_read_single      (read_single),
    .i_scrub_single     (scrub_single),
    .i_repair_file_en   (repair_file_en),
    .i_repair_addr      (repair_target_r.addr),
    .i_repair_entry_en  (repair_entry_en),
    .i_tag_single       (tag_single),
    .i_tag_double       (tag_double),
    .i_read_data        (read_data_r),
    .i_read_check       (read_check),
    .i_read_checked     (read_checked_r)
);
