// APB4 register block

module pml_regs
  import pml_pkg::*;
#(
    parameter int XLEN = 64,
    parameter int ISSUE = 2,
    parameter int READ_PORTS = 4,
    parameter int WINDOW = 8,
    parameter int CSR_SLOTS = 2,
    parameter int COP_PORTS = 2,
    parameter int RETRY_LIMIT = 2,
    parameter int SAFE_TIMEOUT = 1024,
    parameter int CHANNELS = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 completer
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_STRB_W-1:0] i_pstrb,
    input  logic                  i_ready,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // Control
    output logic [RETRY_W-1:0] o_retry_limit,
    output logic [TIMEOUT_W-1:0] o_safe_timeout,
    output logic [PERIOD_W-1:0] o_selftest_period,
    output logic [PERIOD_W-1:0] o_selftest_last,
    output logic [SCRUB_INTERVAL_W-1:0] o_scrub_interval,
    output logic o_degrade_enable,

    // Status
    input logic                           i_safe_state,
    input logic                           i_safe_request,
    input logic       [              3:0] i_retry_count,
    input logic                           i_escalate_valid,
    input escalate_e                      i_escalate_cause,
    input signature_t                     i_escalate_signature,
    input suspect_e                       i_escalate_suspect,
    input logic                           i_escalate_permanent,
    input logic                           i_degrade_valid,
    input chan_e                          i_degrade_channel,
    input escalate_e                      i_degrade_cause,
    input signature_t                     i_degrade_signature,
    input roles_t                         i_roles,
    input logic       [SCRUB_INDEX_W-1:0] i_scrub_index,
    input logic       [SCRUB_SWEEP_W-1:0] i_scrub_sweeps,

    // Error management unit
    input  logic        [COUNT_INDEX_COUNT-1:0][ERROR_COUNT_W-1:0] i_count,
    output logic        [    COUNT_CLEAR_W-1:0]                    o_count_clear,
    output logic        [      LOG_INDEX_W-1:0]                    o_log_index,
    output logic                                                   o_log_read,
    input  log_entry_t                                             i_log_entry,
    input  record_reg_t                                            i_log_record,
    input  logic        [        LOG_INDEX_W:0]                    i_log_fill,
    input  logic        [      LOG_INDEX_W-1:0]                    i_log_head,
    input  logic        [        LOG_DEPTH-1:0]                    i_log_unread,
    input  logic        [    ERROR_COUNT_W-1:0]                    i_log_lost,
    input  logic                                                   i_event_rollback,
    input  logic                                                   i_event_escalate,
    input  logic                                                   i_event_latent,
    input  logic                                                   i_event_degrade,

    output logic o_irq
);

  localparam config_reg_t CONFIG_VALUE = '{
      reserved: '0,
      channels: CHANNEL_FIELD_W'(CHANNELS),
      xlen: XLEN_FIELD_W'(XLEN),
      cop_ports: FIELD_W'(COP_PORTS),
      read_ports: FIELD_W'(READ_PORTS),
      issue: FIELD_W'(ISSUE),
      csr_slots: FIELD_W'(CSR_SLOTS),
      window: FIELD_W'(WINDOW)
  };

  localparam int FIRST_COUNT = 9;
  localparam int VOTING_COUNT_FIRST = 13;
  localparam int MORE_COUNT = COUNT_INDEX_COUNT - FIRST_COUNT;
  localparam int WORD_W = 32;
  localparam int BYTE_W = 8;
  localparam int SWEEP_LSB = 16;
  localparam int SELFTEST_MIN = 4;

  // COUNT_CLEAR bits as software sees them
  // LOG_LOST keeps bit 9, so counters 9 on sit one bit above their index.
  localparam int CLEAR_LOST_BIT = FIRST_COUNT;
  localparam int CLEAR_MORE_LSB = FIRST_COUNT + 1;

  // Access phases
  // Read data is captured in every cycle of a selected access until it
  // completes, so an access held across a reset sees the registers after it.
  logic capture;
  logic write_access;
  logic [APB_DATA_W-1:0] write_mask;

  assign capture = i_psel & ~(i_penable & i_ready);
  assign write_access = i_psel & i_penable & i_ready & i_pwrite;

  for (genvar lane = 0; lane < APB_STRB_W; lane++) begin : g_mask
    assign write_mask[lane*BYTE_W+:BYTE_W] = {BYTE_W{i_pstrb[lane]}};
  end

  // Address decode
  // Every register lies in the first 256 bytes, so reads and their errors are
  // looked up by word index, with the upper address bits and the byte offset
  // checked beside the lookup. This keeps range compares and index arithmetic
  // off the path from the setup-phase address to prdata_r.
  localparam int WORD_INDEX_W = 6;
  localparam int WORDS = 2 ** WORD_INDEX_W;

  function automatic int word_of(input logic [APB_ADDR_W-1:0] address);
    return int'(address) >> 2;
  endfunction

  function automatic logic [APB_ADDR_W-1:0] count_address(input int index);
    if (index >= VOTING_COUNT_FIRST) begin
      return REG_COUNT_VOTING_BASE + APB_ADDR_W'(4 * (index - VOTING_COUNT_FIRST));
    end else if (index >= FIRST_COUNT) begin
      return REG_COUNT_MORE_BASE + APB_ADDR_W'(4 * (index - FIRST_COUNT));
    end
    return REG_COUNT_BASE + APB_ADDR_W'(4 * index);
  endfunction

  function automatic logic [WORDS-1:0] writable_words();
    logic [WORDS-1:0] mask;
    mask = '0;
    mask[word_of(REG_CONTROL)] = 1'b1;
    mask[word_of(REG_SAFE_TIMEOUT)] = 1'b1;
    mask[word_of(REG_SELFTEST_PERIOD)] = 1'b1;
    mask[word_of(REG_IRQ_STATUS)] = 1'b1;
    mask[word_of(REG_IRQ_ENABLE)] = 1'b1;
    mask[word_of(REG_LOG_INDEX)] = 1'b1;
    mask[word_of(REG_COUNT_CLEAR)] = 1'b1;
    mask[word_of(REG_SCRUB_INTERVAL)] = 1'b1;
    return mask;
  endfunction

  function automatic logic [WORDS-1:0] readable_words();
    logic [WORDS-1:0] mask;
    mask = writable_words();
    mask[word_of(REG_ID)] = 1'b1;
    mask[word_of(REG_CONFIG)] = 1'b1;
    mask[word_of(REG_STATUS)] = 1'b1;
    mask[word_of(REG_LOG_STATUS)] = 1'b1;
    mask[word_of(REG_LOG_DATA0)] = 1'b1;
    mask[word_of(REG_LOG_DATA1)] = 1'b1;
    mask[word_of(REG_LOG_DATA2)] = 1'b1;
    mask[word_of(REG_LOG_DATA3)] = 1'b1;
    mask[word_of(REG_LOG_UNREAD)] = 1'b1;
    mask[word_of(REG_LOG_LOST)] = 1'b1;
    mask[word_of(REG_SCRUB_PROGRESS)] = 1'b1;
    mask[word_of(REG_ESCALATION_SIGNATURE)] = 1'b1;
    mask[word_of(REG_DEGRADATION)] = 1'b1;
    for (int index = 0; index < COUNT_INDEX_COUNT; index++) begin
      mask[word_of(count_address(index))] = 1'b1;
    end
    return mask;
  endfunction

  localparam int LAST_WORD = word_of(count_address(COUNT_INDEX_COUNT - 1));

  if (LAST_WORD >= WORDS || word_of(REG_DEGRADATION) >= WORDS) begin : g_page_check
    $error("a register lies outside the first %0d words", WORDS);
  end

  localparam logic [WORDS-1:0] WRITABLE_WORDS = writable_words();
  localparam logic [WORDS-1:0] READABLE_WORDS = readable_words();

  logic                    in_page;
  logic [WORD_INDEX_W-1:0] word_index;
  logic                    writable;
  logic                    readable;

  assign in_page = (i_paddr[APB_ADDR_W-1:WORD_INDEX_W+2] == '0) && (i_paddr[1:0] == 2'b00);
  assign word_index = i_paddr[WORD_INDEX_W+1:2];
  assign writable = in_page & WRITABLE_WORDS[word_index];
  assign readable = in_page & READABLE_WORDS[word_index];

  // Control registers
  logic       [         RETRY_W-1:0] retry_limit_r;
  logic                              degrade_enable_r;
  logic       [       TIMEOUT_W-1:0] safe_timeout_r;
  logic       [        PERIOD_W-1:0] selftest_period_r;
  logic       [       IRQ_COUNT-1:0] irq_status_r;
  logic       [       IRQ_COUNT-1:0] irq_enable_r;
  logic       [     LOG_INDEX_W-1:0] log_index_r;
  logic       [SCRUB_INTERVAL_W-1:0] scrub_interval_r;
  escalate_e                         escalate_cause_r;
  signature_t                        escalate_signature_r;
  suspect_e                          escalate_suspect_r;
  logic                              escalate_permanent_r;
  logic       [       IRQ_COUNT-1:0] irq_event;
  logic       [       IRQ_COUNT-1:0] irq_clear;

  assign irq_event[IRQ_ROLLBACK] = i_event_rollback;
  assign irq_event[IRQ_ESCALATE] = i_event_escalate;
  assign irq_event[IRQ_LATENT] = i_event_latent;
  assign irq_event[IRQ_DEGRADE] = i_event_degrade;
  assign irq_clear = (write_access && i_paddr == REG_IRQ_STATUS) ?
      IRQ_COUNT'(i_pwdata & write_mask) : '0;

  // Merge a CONTROL write into its old value by byte
  control_reg_t             control_value;
  logic         [RETRY_W:0] control_write;

  assign control_value = '{
          degrade_enable: degrade_enable_r,
          retry_limit: retry_limit_r,
          default: '0
      };
  assign control_write = (RETRY_W + 1)'((i_pwdata & write_mask) | (control_value & ~write_mask));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_limit_r    <= RETRY_W'(RETRY_LIMIT);
      degrade_enable_r <= 1'b1;
      safe_timeout_r   <= TIMEOUT_W'(SAFE_TIMEOUT);
      irq_enable_r     <= '0;
      log_index_r      <= '0;
      scrub_interval_r <= SCRUB_INTERVAL_W'(SCRUB_RESET_INTERVAL);
    end else if (write_access) begin
      unique case (i_paddr)
        REG_CONTROL: begin
          retry_limit_r <= control_write[RETRY_W-1:0];
          degrade_enable_r <= control_write[RETRY_W];
        end
        REG_SAFE_TIMEOUT:
        safe_timeout_r <= TIMEOUT_W'((i_pwdata & write_mask) | (APB_DATA_W'(safe_timeout_r) & ~write_mask));
        REG_IRQ_ENABLE:
        irq_enable_r <= IRQ_COUNT'((i_pwdata & write_mask) | (APB_DATA_W'(irq_enable_r) & ~write_mask));
        REG_LOG_INDEX:
        log_index_r <= LOG_INDEX_W'((i_pwdata & write_mask) | (APB_DATA_W'(log_index_r) & ~write_mask));
        REG_SCRUB_INTERVAL:
        scrub_interval_r <= SCRUB_INTERVAL_W'((i_pwdata & write_mask) | (APB_DATA_W'(scrub_interval_r) & ~write_mask));
        default: ;
      endcase
    end
  end

  // Keep the self-test period and the scheduler's last count
  // The last count is the period stretched to at least four cycles, less
  // one. It is registered from the period's next value, so that the stretch
  // and the subtraction stay off the path from the scheduler's count through
  // the comparator's self-test into the coordinator.
  logic [PERIOD_W-1:0] selftest_period_nxt;
  logic [PERIOD_W-1:0] selftest_last_r;

  assign selftest_period_nxt = (write_access && i_paddr == REG_SELFTEST_PERIOD) ?
      PERIOD_W'((i_pwdata & write_mask) | (APB_DATA_W'(selftest_period_r) & ~write_mask)) :
      selftest_period_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      selftest_period_r <= '0;
      selftest_last_r   <= PERIOD_W'(SELFTEST_MIN - 1);
    end else begin
      selftest_period_r <= selftest_period_nxt;
      selftest_last_r <= (selftest_period_nxt < PERIOD_W'(SELFTEST_MIN)) ?
          PERIOD_W'(SELFTEST_MIN - 1) : selftest_period_nxt - PERIOD_W'(1);
    end
  end

  // Interrupt status, set wins over clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) irq_status_r <= '0;
    else irq_status_r <= (irq_status_r & ~irq_clear) | irq_event;
  end

  // Mark the cycle in which the record arrives
  // The record comes a cycle after the escalation pulse.
  logic record_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) record_valid_r <= 1'b0;
    else record_valid_r <= i_escalate_valid;
  end

  // Keep the escalation cause and record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      escalate_cause_r     <= ESC_NONE;
      escalate_signature_r <= '0;
      escalate_suspect_r   <= SUSPECT_NONE;
      escalate_permanent_r <= 1'b0;
    end else if (record_valid_r) begin
      escalate_cause_r     <= i_escalate_cause;
      escalate_signature_r <= i_escalate_signature;
      escalate_suspect_r   <= i_escalate_suspect;
      escalate_permanent_r <= i_escalate_permanent;
    end
  end

  // Keep the degradation record
  // Take it in its valid cycle, so that software sees it from the cycle after.
  logic        degraded_r;
  record_reg_t degradation_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      degraded_r    <= 1'b0;
      degradation_r <= '0;
    end else if (i_degrade_valid) begin
      degraded_r <= 1'b1;
      degradation_r <= '{
          degrade_cause: i_degrade_cause,
          degrade_channel: i_degrade_channel,
          signature: i_degrade_signature,
          default: '0
      };
    end
  end

  // Counter clears
  // The unit takes counters 0 to 18 in order and LOG_LOST on top.
  logic [APB_DATA_W-1:0] clear_bits;

  assign clear_bits = (write_access && i_paddr == REG_COUNT_CLEAR) ? i_pwdata & write_mask : '0;
  assign o_count_clear = {
    clear_bits[CLEAR_LOST_BIT], clear_bits[CLEAR_MORE_LSB+:MORE_COUNT], clear_bits[FIRST_COUNT-1:0]
  };

  // Log reads
  // A read of LOG_DATA0 takes the entry in its capture cycle and keeps the
  // upper words and the record, so that every word of one read belongs to one
  // entry.
  logic                           log_read;
  logic        [LOG_W-WORD_W-1:0] log_copy_r;
  record_reg_t                    log_record_copy_r;

  assign log_read = capture & ~i_pwrite & (i_paddr == REG_LOG_DATA0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_copy_r        <= '0;
      log_record_copy_r <= '0;
    end else if (log_read) begin
      log_copy_r        <= i_log_entry[LOG_W-1:WORD_W];
      log_record_copy_r <= i_log_record;
    end
  end

  assign o_log_read = log_read;

  assign o_retry_limit = retry_limit_r;
  assign o_safe_timeout = safe_timeout_r;
  assign o_selftest_period = selftest_period_r;
  assign o_selftest_last = selftest_last_r;
  assign o_log_index = log_index_r;
  assign o_scrub_interval = scrub_interval_r;
  assign o_degrade_enable = degrade_enable_r;
  assign o_irq = |(irq_status_r & irq_enable_r);

  // Show the roles of the build's channels only
  localparam logic [CHANNELS_MAX-1:0] BUILD_CHANNELS = CHANNELS_MAX'((1 << CHANNELS) - 1);

  roles_t roles;

  always_comb begin
    roles = i_roles;
    roles.running = i_roles.running & BUILD_CHANNELS;
    roles.fenced = i_roles.fenced & BUILD_CHANNELS;
  end

  // Status words
  status_reg_t     status_value;
  log_status_reg_t log_status_value;

  assign status_value = '{
          reserved_high: '0,
          permanent: escalate_permanent_r,
          suspect: escalate_suspect_r,
          roles: roles,
          cause: escalate_cause_r,
          retry_count: i_retry_count,
          reserved_low: '0,
          degraded: degraded_r,
          safe_request: i_safe_request,
          safe_state: i_safe_state
      };
  assign log_status_value = '{
          head: LOG_FIELD_W'(i_log_head),
          fill: LOG_FIELD_W'(i_log_fill),
          default: '0
      };

  // Read data, one word for each register and zero elsewhere
  logic [     WORDS-1:0][APB_DATA_W-1:0] words;
  logic [APB_DATA_W-1:0]                 read_data;
  logic [APB_DATA_W-1:0]                 prdata_r;
  logic                                  pslverr_r;

  always_comb begin
    words = '0;
    words[word_of(REG_ID)] = BLOCK_ID;
    words[word_of(REG_CONFIG)] = CONFIG_VALUE;
    words[word_of(REG_CONTROL)] = control_value;
    words[word_of(REG_SAFE_TIMEOUT)] = APB_DATA_W'(safe_timeout_r);
    words[word_of(REG_SELFTEST_PERIOD)] = APB_DATA_W'(selftest_period_r);
    words[word_of(REG_STATUS)] = status_value;
    words[word_of(REG_IRQ_STATUS)] = APB_DATA_W'(irq_status_r);
    words[word_of(REG_IRQ_ENABLE)] = APB_DATA_W'(irq_enable_r);
    words[word_of(REG_LOG_STATUS)] = log_status_value;
    words[word_of(REG_LOG_INDEX)] = APB_DATA_W'(log_index_r);
    words[word_of(REG_LOG_DATA0)] = i_log_entry[0*WORD_W+:WORD_W];
    words[word_of(REG_LOG_DATA1)] = log_copy_r[0*WORD_W+:WORD_W];
    words[word_of(REG_LOG_DATA2)] = log_copy_r[1*WORD_W+:WORD_W];
    words[word_of(REG_LOG_DATA3)] = log_record_copy_r;
    words[word_of(REG_LOG_UNREAD)] = APB_DATA_W'(i_log_unread);
    words[word_of(REG_LOG_LOST)] = APB_DATA_W'(i_log_lost);
    words[word_of(REG_SCRUB_INTERVAL)] = APB_DATA_W'(scrub_interval_r);
    words[word_of(REG_SCRUB_PROGRESS)] = (APB_DATA_W'(i_scrub_sweeps) << SWEEP_LSB) |
        APB_DATA_W'(i_scrub_index);
    words[word_of(REG_ESCALATION_SIGNATURE)] = APB_DATA_W'(escalate_signature_r);
    words[word_of(REG_DEGRADATION)] = degradation_r;
    for (int index = 0; index < COUNT_INDEX_COUNT; index++) begin
      words[word_of(count_address(index))] = APB_DATA_W'(i_count[index]);
    end
  end

  assign read_data = in_page ? words[word_index] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else if (capture) begin
      prdata_r  <= i_pwrite ? '0 : read_data;
      pslverr_r <= i_pwrite ? ~writable : ~readable;
    end
  end

  assign o_pready  = i_ready;
  assign o_prdata  = prdata_r;
  assign o_pslverr = i_psel & i_penable & i_ready & pslverr_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_irq_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (irq_clear != '0) && (irq_event == '0) |=> (irq_status_r & $past(
      irq_clear
  )) == '0)
  else $error("interrupt status bit survived its clear");

  a_selftest_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      selftest_last_r == ((selftest_period_r < PERIOD_W'(SELFTEST_MIN)) ?
      PERIOD_W'(SELFTEST_MIN - 1) : selftest_period_r - PERIOD_W'(1)))
  else $error("self-test last count does not follow the period");

  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_psel && !i_penable |=> i_penable)
  else $error("APB setup phase not followed by an access phase");

  a_error_only_on_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_pslverr |-> i_psel && i_penable && o_pready)
  else $error("PSLVERR outside a completing access phase");

  a_clear_only_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_count_clear != '0 |-> write_access)
  else $error("counter cleared outside a completing write");
`endif

endmodule
