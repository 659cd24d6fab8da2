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
    parameter int LOG_DEPTH = 8,
    localparam int LOG_INDEX_W = $clog2(LOG_DEPTH),
    localparam int COUNT_W = 16,
    localparam int LOG_W = 96
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 completer
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // Control
    output logic [ 3:0] o_retry_limit,
    output logic [15:0] o_safe_timeout,
    output logic [15:0] o_selftest_period,

    // Status
    input logic            i_safe_state,
    input logic            i_safe_request,
    input logic      [3:0] i_retry_count,
    input logic            i_escalate_valid,
    input escalate_e       i_escalate_cause,

    // Error management unit
    input  logic [COUNT_INDEX_COUNT-1:0][COUNT_W-1:0] i_count,
    output logic [      LOG_INDEX_W-1:0]              o_log_index,
    input  logic [            LOG_W-1:0]              i_log_entry,
    input  logic [        LOG_INDEX_W:0]              i_log_fill,
    input  logic [      LOG_INDEX_W-1:0]              i_log_head,
    input  logic                                      i_event_rollback,
    input  logic                                      i_event_escalate,
    input  logic                                      i_event_latent,

    output logic o_irq
);

  localparam logic [31:0] CONFIG_VALUE = {
    4'd0, 8'(XLEN), 4'(COP_PORTS), 4'(READ_PORTS), 4'(ISSUE), 4'(CSR_SLOTS), 4'(WINDOW)
  };

  // Access phases
  logic setup;
  logic write_access;
  logic [APB_DATA_W-1:0] write_mask;

  assign setup = i_psel & ~i_penable;
  assign write_access = i_psel & i_penable & i_pwrite;

  for (genvar lane = 0; lane < 4; lane++) begin : g_mask
    assign write_mask[lane*8+:8] = {8{i_pstrb[lane]}};
  end

  // Address decode
  logic                                 count_hit;
  logic [$clog2(COUNT_INDEX_COUNT)-1:0] count_index;
  logic                                 writable;
  logic                                 readable;

  assign count_hit = (i_paddr >= REG_COUNT_BASE)
      && (i_paddr < REG_COUNT_BASE + APB_ADDR_W'(4 * COUNT_INDEX_COUNT)) && (i_paddr[1:0] == 2'b00);
  assign count_index = ($clog2(COUNT_INDEX_COUNT))'((i_paddr - REG_COUNT_BASE) >> 2);

  always_comb begin
    unique case (i_paddr)
      REG_CONTROL, REG_SAFE_TIMEOUT, REG_SELFTEST_PERIOD, REG_IRQ_STATUS, REG_IRQ_ENABLE,
          REG_LOG_INDEX:
      writable = 1'b1;
      default: writable = 1'b0;
    endcase
  end

  always_comb begin
    unique case (i_paddr)
      REG_ID, REG_CONFIG, REG_CONTROL, REG_SAFE_TIMEOUT, REG_SELFTEST_PERIOD, REG_STATUS,
          REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_LOG_STATUS, REG_LOG_INDEX, REG_LOG_DATA0,
          REG_LOG_DATA1, REG_LOG_DATA2:
      readable = 1'b1;
      default: readable = count_hit;
    endcase
  end

  // Control registers
  logic [            3:0] retry_limit_r;
  logic [           15:0] safe_timeout_r;
  logic [           15:0] selftest_period_r;
  logic [  IRQ_COUNT-1:0] irq_status_r;
  logic [  IRQ_COUNT-1:0] irq_enable_r;
  logic [LOG_INDEX_W-1:0] log_index_r;
  logic [            2:0] escalate_cause_r;
  logic [  IRQ_COUNT-1:0] irq_event;
  logic [  IRQ_COUNT-1:0] irq_clear;

  assign irq_event[IRQ_ROLLBACK] = i_event_rollback;
  assign irq_event[IRQ_ESCALATE] = i_event_escalate;
  assign irq_event[IRQ_LATENT] = i_event_latent;
  assign irq_clear = (write_access && i_paddr == REG_IRQ_STATUS) ?
      IRQ_COUNT'(i_pwdata & write_mask) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_limit_r     <= 4'(RETRY_LIMIT);
      safe_timeout_r    <= 16'(SAFE_TIMEOUT);
      selftest_period_r <= '0;
      irq_enable_r      <= '0;
      log_index_r       <= '0;
    end else if (write_access) begin
      unique case (i_paddr)
        REG_CONTROL:
        retry_limit_r <= 4'((i_pwdata & write_mask) | (32'(retry_limit_r) & ~write_mask));
        REG_SAFE_TIMEOUT:
        safe_timeout_r <= 16'((i_pwdata & write_mask) | (32'(safe_timeout_r) & ~write_mask));
        REG_SELFTEST_PERIOD:
        selftest_period_r <= 16'((i_pwdata & write_mask) | (32'(selftest_period_r) & ~write_mask));
        REG_IRQ_ENABLE:
        irq_enable_r <= IRQ_COUNT'((i_pwdata & write_mask) | (32'(irq_enable_r) & ~write_mask));
        REG_LOG_INDEX:
        log_index_r <= LOG_INDEX_W'((i_pwdata & write_mask) | (32'(log_index_r) & ~write_mask));
        default: ;
      endcase
    end
  end

  // Interrupt status, set wins over clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) irq_status_r <= '0;
    else irq_status_r <= (irq_status_r & ~irq_clear) | irq_event;
  end

  // Escalation cause
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) escalate_cause_r <= 3'(ESC_NONE);
    else if (i_escalate_valid) escalate_cause_r <= 3'(i_escalate_cause);
  end

  assign o_retry_limit = retry_limit_r;
  assign o_safe_timeout = safe_timeout_r;
  assign o_selftest_period = selftest_period_r;
  assign o_log_index = log_index_r;
  assign o_irq = |(irq_status_r & irq_enable_r);

  // Read data, registered in the setup phase
  logic [APB_DATA_W-1:0] read_data;
  logic [APB_DATA_W-1:0] prdata_r;
  logic                  pslverr_r;

  always_comb begin
    read_data = '0;
    unique case (i_paddr)
      REG_ID: read_data = BLOCK_ID;
      REG_CONFIG: read_data = CONFIG_VALUE;
      REG_CONTROL: read_data = 32'(retry_limit_r);
      REG_SAFE_TIMEOUT: read_data = 32'(safe_timeout_r);
      REG_SELFTEST_PERIOD: read_data = 32'(selftest_period_r);
      REG_STATUS:
      read_data = {21'd0, escalate_cause_r, i_retry_count, 2'd0, i_safe_request, i_safe_state};
      REG_IRQ_STATUS: read_data = 32'(irq_status_r);
      REG_IRQ_ENABLE: read_data = 32'(irq_enable_r);
      REG_LOG_STATUS: read_data = {16'd0, 8'(i_log_head), 8'(i_log_fill)};
      REG_LOG_INDEX: read_data = 32'(log_index_r);
      REG_LOG_DATA0: read_data = i_log_entry[31:0];
      REG_LOG_DATA1: read_data = i_log_entry[63:32];
      REG_LOG_DATA2: read_data = i_log_entry[95:64];
      default: if (count_hit) read_data = 32'(i_count[count_index]);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else if (setup) begin
      prdata_r  <= i_pwrite ? '0 : read_data;
      pslverr_r <= i_pwrite ? ~writable : ~readable;
    end
  end

  assign o_pready  = 1'b1;
  assign o_prdata  = prdata_r;
  assign o_pslverr = i_psel & i_penable & pslverr_r;

  // Assertions
`ifndef SYNTHESIS
  a_irq_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (irq_clear != '0) && (irq_event == '0) |=> (irq_status_r & $past(
      irq_clear
  )) == '0);
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> i_penable || !i_psel);
`endif

endmodule
