// Pumlumon-DCLS top level

module pml_top
  import pml_pkg::*;
#(
    parameter int XLEN = 64,
    parameter int ISSUE = 2,
    parameter int READ_PORTS = 4,
    parameter int WINDOW = 8,
    parameter int CSR_SLOTS = 2,
    parameter int STATE_W = 1024,
    parameter int AXI_DATA_W = 128,
    parameter int COP_PORTS = 2,
    parameter int COP_REACH = 4,
    parameter int RETRY_LIMIT = 2,
    parameter int SAFE_TIMEOUT = 1024,
    localparam int AXI_STRB_W = AXI_DATA_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Operating mode, sampled in core reset
    input logic i_split,
    input logic i_split_lead,

    // Primary channel: register file
    input  logic [     ISSUE-1:0]                 i_pri_rf_wr_valid,
    input  logic [     ISSUE-1:0][REG_ADDR_W-1:0] i_pri_rf_wr_addr,
    input  logic [     ISSUE-1:0][      XLEN-1:0] i_pri_rf_wr_data,
    input  logic [READ_PORTS-1:0][REG_ADDR_W-1:0] i_pri_rf_rd_addr,
    output logic [READ_PORTS-1:0][      XLEN-1:0] o_pri_rf_rd_data,

    // Primary channel: control registers
    input  logic                  i_pri_csr_wr_valid,
    output logic                  o_pri_csr_wr_ready,
    input  logic [CSR_ADDR_W-1:0] i_pri_csr_wr_addr,
    input  logic [      XLEN-1:0] i_pri_csr_wr_data,
    input  logic [CSR_ADDR_W-1:0] i_pri_csr_rd_addr,
    output logic [      XLEN-1:0] o_pri_csr_rd_data,

    // Primary channel: state list and core control
    input  logic [STATE_W-1:0] i_pri_state,
    output logic               o_pri_restore_valid,
    output logic [STATE_W-1:0] o_pri_restore_state,
    output logic               o_pri_rollback_valid,
    output logic [ DIST_W-1:0] o_pri_rollback_distance,
    output logic               o_pri_stall,

    // Primary channel: raw AXI4 manager
    input  logic                   i_pri_axi_awvalid,
    output logic                   o_pri_axi_awready,
    input  logic [   AXI_ID_W-1:0] i_pri_axi_awid,
    input  logic [ AXI_ADDR_W-1:0] i_pri_axi_awaddr,
    input  logic [  AXI_LEN_W-1:0] i_pri_axi_awlen,
    input  logic [ AXI_SIZE_W-1:0] i_pri_axi_awsize,
    input  logic [AXI_BURST_W-1:0] i_pri_axi_awburst,
    input  logic                   i_pri_axi_awlock,
    input  logic [AXI_CACHE_W-1:0] i_pri_axi_awcache,
    input  logic [ AXI_PROT_W-1:0] i_pri_axi_awprot,
    input  logic [  AXI_QOS_W-1:0] i_pri_axi_awqos,
    input  logic                   i_pri_axi_wvalid,
    output logic                   o_pri_axi_wready,
    input  logic [ AXI_DATA_W-1:0] i_pri_axi_wdata,
    input  logic [ AXI_STRB_W-1:0] i_pri_axi_wstrb,
    input  logic                   i_pri_axi_wlast,
    output logic                   o_pri_axi_bvalid,
    input  logic                   i_pri_axi_bready,
    output logic [   AXI_ID_W-1:0] o_pri_axi_bid,
    output logic [ AXI_RESP_W-1:0] o_pri_axi_bresp,
    input  logic                   i_pri_axi_arvalid,
    output logic                   o_pri_axi_arready,
    input  logic [   AXI_ID_W-1:0] i_pri_axi_arid,
    input  logic [ AXI_ADDR_W-1:0] i_pri_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] i_pri_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] i_pri_axi_arsize,
    input  logic [AXI_BURST_W-1:0] i_pri_axi_arburst,
    input  logic                   i_pri_axi_arlock,
    input  logic [AXI_CACHE_W-1:0] i_pri_axi_arcache,
    input  logic [ AXI_PROT_W-1:0] i_pri_axi_arprot,
    input  logic [  AXI_QOS_W-1:0] i_pri_axi_arqos,
    output logic                   o_pri_axi_rvalid,
    input  logic                   i_pri_axi_rready,
    output logic [   AXI_ID_W-1:0] o_pri_axi_rid,
    output logic [ AXI_DATA_W-1:0] o_pri_axi_rdata,
    output logic [ AXI_RESP_W-1:0] o_pri_axi_rresp,
    output logic                   o_pri_axi_rlast,

    // Primary channel: TCM read, interrupt and coprocessor
    input  logic                                 i_pri_tcm_req,
    input  logic [TCM_ADDR_W-1:0]                i_pri_tcm_addr,
    output logic [TCM_DATA_W-1:0]                o_pri_tcm_data,
    output logic                                 o_pri_tcm_poison,
    output logic                                 o_pri_irq_valid,
    output logic [  IRQ_ID_W-1:0]                o_pri_irq_id,
    input  logic                                 i_pri_irq_ack,
    input  logic [ COP_PORTS-1:0]                i_pri_cop_req_valid,
    output logic [ COP_PORTS-1:0]                o_pri_cop_req_ready,
    input  logic [ COP_PORTS-1:0][COP_REQ_W-1:0] i_pri_cop_req_data,
    output logic [ COP_PORTS-1:0]                o_pri_cop_rsp_valid,
    input  logic [ COP_PORTS-1:0]                i_pri_cop_rsp_ready,
    output logic [ COP_PORTS-1:0][COP_RSP_W-1:0] o_pri_cop_rsp_data,

    // Checker channel: register file
    input  logic [     ISSUE-1:0]                 i_chk_rf_wr_valid,
    input  logic [     ISSUE-1:0][REG_ADDR_W-1:0] i_chk_rf_wr_addr,
    input  logic [     ISSUE-1:0][      XLEN-1:0] i_chk_rf_wr_data,
    input  logic [READ_PORTS-1:0][REG_ADDR_W-1:0] i_chk_rf_rd_addr,
    output logic [READ_PORTS-1:0][      XLEN-1:0] o_chk_rf_rd_data,

    // Checker channel: control registers
    input  logic                  i_chk_csr_wr_valid,
    output logic                  o_chk_csr_wr_ready,
    input  logic [CSR_ADDR_W-1:0] i_chk_csr_wr_addr,
    input  logic [      XLEN-1:0] i_chk_csr_wr_data,
    input  logic [CSR_ADDR_W-1:0] i_chk_csr_rd_addr,
    output logic [      XLEN-1:0] o_chk_csr_rd_data,

    // Checker channel: state list and core control
    input  logic [STATE_W-1:0] i_chk_state,
    output logic               o_chk_restore_valid,
    output logic [STATE_W-1:0] o_chk_restore_state,
    output logic               o_chk_rollback_valid,
    output logic [ DIST_W-1:0] o_chk_rollback_distance,
    output logic               o_chk_stall,

    // Checker channel: raw AXI4 manager
    input  logic                   i_chk_axi_awvalid,
    output logic                   o_chk_axi_awready,
    input  logic [   AXI_ID_W-1:0] i_chk_axi_awid,
    input  logic [ AXI_ADDR_W-1:0] i_chk_axi_awaddr,
    input  logic [  AXI_LEN_W-1:0] i_chk_axi_awlen,
    input  logic [ AXI_SIZE_W-1:0] i_chk_axi_awsize,
    input  logic [AXI_BURST_W-1:0] i_chk_axi_awburst,
    input  logic                   i_chk_axi_awlock,
    input  logic [AXI_CACHE_W-1:0] i_chk_axi_awcache,
    input  logic [ AXI_PROT_W-1:0] i_chk_axi_awprot,
    input  logic [  AXI_QOS_W-1:0] i_chk_axi_awqos,
    input  logic                   i_chk_axi_wvalid,
    output logic                   o_chk_axi_wready,
    input  logic [ AXI_DATA_W-1:0] i_chk_axi_wdata,
    input  logic [ AXI_STRB_W-1:0] i_chk_axi_wstrb,
    input  logic                   i_chk_axi_wlast,
    output logic                   o_chk_axi_bvalid,
    input  logic                   i_chk_axi_bready,
    output logic [   AXI_ID_W-1:0] o_chk_axi_bid,
    output logic [ AXI_RESP_W-1:0] o_chk_axi_bresp,
    input  logic                   i_chk_axi_arvalid,
    output logic                   o_chk_axi_arready,
    input  logic [   AXI_ID_W-1:0] i_chk_axi_arid,
    input  logic [ AXI_ADDR_W-1:0] i_chk_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] i_chk_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] i_chk_axi_arsize,
    input  logic [AXI_BURST_W-1:0] i_chk_axi_arburst,
    input  logic                   i_chk_axi_arlock,
    input  logic [AXI_CACHE_W-1:0] i_chk_axi_arcache,
    input  logic [ AXI_PROT_W-1:0] i_chk_axi_arprot,
    input  logic [  AXI_QOS_W-1:0] i_chk_axi_arqos,
    output logic                   o_chk_axi_rvalid,
    input  logic                   i_chk_axi_rready,
    output logic [   AXI_ID_W-1:0] o_chk_axi_rid,
    output logic [ AXI_DATA_W-1:0] o_chk_axi_rdata,
    output logic [ AXI_RESP_W-1:0] o_chk_axi_rresp,
    output logic                   o_chk_axi_rlast,

    // Checker channel: TCM read, interrupt and coprocessor
    input  logic                                 i_chk_tcm_req,
    input  logic [TCM_ADDR_W-1:0]                i_chk_tcm_addr,
    output logic [TCM_DATA_W-1:0]                o_chk_tcm_data,
    output logic                                 o_chk_tcm_poison,
    output logic                                 o_chk_irq_valid,
    output logic [  IRQ_ID_W-1:0]                o_chk_irq_id,
    input  logic                                 i_chk_irq_ack,
    input  logic [ COP_PORTS-1:0]                i_chk_cop_req_valid,
    output logic [ COP_PORTS-1:0]                o_chk_cop_req_ready,
    input  logic [ COP_PORTS-1:0][COP_REQ_W-1:0] i_chk_cop_req_data,
    output logic [ COP_PORTS-1:0]                o_chk_cop_rsp_valid,
    input  logic [ COP_PORTS-1:0]                i_chk_cop_rsp_ready,
    output logic [ COP_PORTS-1:0][COP_RSP_W-1:0] o_chk_cop_rsp_data,

    // AXI4 egress manager
    output logic                   o_m_axi_awvalid,
    input  logic                   i_m_axi_awready,
    output logic [   AXI_ID_W-1:0] o_m_axi_awid,
    output logic [ AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] o_m_axi_awlen,
    output logic [ AXI_SIZE_W-1:0] o_m_axi_awsize,
    output logic [AXI_BURST_W-1:0] o_m_axi_awburst,
    output logic                   o_m_axi_awlock,
    output logic [AXI_CACHE_W-1:0] o_m_axi_awcache,
    output logic [ AXI_PROT_W-1:0] o_m_axi_awprot,
    output logic [  AXI_QOS_W-1:0] o_m_axi_awqos,
    output logic                   o_m_axi_wvalid,
    input  logic                   i_m_axi_wready,
    output logic [ AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [ AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic                   o_m_axi_wlast,
    input  logic                   i_m_axi_bvalid,
    output logic                   o_m_axi_bready,
    input  logic [   AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [ AXI_RESP_W-1:0] i_m_axi_bresp,
    output logic                   o_m_axi_arvalid,
    input  logic                   i_m_axi_arready,
    output logic [   AXI_ID_W-1:0] o_m_axi_arid,
    output logic [ AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic [  AXI_LEN_W-1:0] o_m_axi_arlen,
    output logic [ AXI_SIZE_W-1:0] o_m_axi_arsize,
    output logic [AXI_BURST_W-1:0] o_m_axi_arburst,
    output logic                   o_m_axi_arlock,
    output logic [AXI_CACHE_W-1:0] o_m_axi_arcache,
    output logic [ AXI_PROT_W-1:0] o_m_axi_arprot,
    output logic [  AXI_QOS_W-1:0] o_m_axi_arqos,
    input  logic                   i_m_axi_rvalid,
    output logic                   o_m_axi_rready,
    input  logic [   AXI_ID_W-1:0] i_m_axi_rid,
    input  logic [ AXI_DATA_W-1:0] i_m_axi_rdata,
    input  logic [ AXI_RESP_W-1:0] i_m_axi_rresp,
    input  logic                   i_m_axi_rlast,

    // TCM
    output logic                  o_tcm_req,
    output logic [TCM_ADDR_W-1:0] o_tcm_addr,
    input  logic [TCM_CODE_W-1:0] i_tcm_rdata,

    // Interrupt ingress
    input  logic                i_irq_valid,
    output logic                o_irq_ready,
    input  logic [IRQ_ID_W-1:0] i_irq_id,

    // Coprocessor ports, each in its own clock domain
    input  logic [COP_PORTS-1:0]                i_cop_clk,
    input  logic [COP_PORTS-1:0]                i_cop_rst_n,
    output logic [COP_PORTS-1:0]                o_cop_req_valid,
    input  logic [COP_PORTS-1:0]                i_cop_req_ready,
    output logic [COP_PORTS-1:0][COP_REQ_W-1:0] o_cop_req_data,
    input  logic [COP_PORTS-1:0]                i_cop_rsp_valid,
    output logic [COP_PORTS-1:0]                o_cop_rsp_ready,
    input  logic [COP_PORTS-1:0][COP_RSP_W-1:0] i_cop_rsp_data,
    output logic [COP_PORTS-1:0]                o_cop_rollback_valid,
    output logic [COP_PORTS-1:0][   DIST_W-1:0] o_cop_rollback_distance,
    input  logic [COP_PORTS-1:0]                i_cop_rollback_valid,
    input  logic [COP_PORTS-1:0][   DIST_W-1:0] i_cop_rollback_distance,

    // APB4 completer
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_STRB_W-1:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic                  o_apb_pready,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    // Interrupt and escalation outputs
    output logic o_irq,
    output logic o_safe_state_req,

    // Escalation record
    output logic [      2:0] o_escalate_cause,
    output logic [SIG_W-1:0] o_escalate_signature,
    output logic [      1:0] o_escalate_suspect,
    output logic             o_escalate_permanent
);

  localparam int SKEW_W = skew_w(AXI_DATA_W, COP_PORTS);
  localparam int R_WORD_W = r_word_w(AXI_DATA_W);
  localparam int RFW_W = rf_write_group_w(ISSUE, XLEN);
  localparam int CSRW_W = csr_write_group_w(XLEN);
  localparam int AXI_W = axi_group_w(AXI_DATA_W);
  localparam int COP_W = cop_group_w(COP_PORTS);
  localparam int RA_W = read_addr_group_w(READ_PORTS);

  // Core reset
  logic rst_n;

  pml_reset_sync u_reset_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  // Release the coordinator and the ports one cycle after the other units
  // Every registered ready has then settled before cycle 0, so an access in
  // the first unstalled cycle is accepted.
  logic late_rst_n;

  pml_reset_sync #(
      .STAGES(3)
  ) u_coord_reset_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(late_rst_n)
  );

  // Coordinator command
  logic                                                  rollback_valid;
  logic       [           DIST_W-1:0]                    rollback_distance;
  logic                                                  check_rollback_valid;
  logic       [           DIST_W-1:0]                    check_rollback_distance;
  logic                                                  coord_pri_stall;
  logic                                                  coord_chk_stall;
  logic                                                  lead_stall;
  logic                                                  safe_state;
  logic                                                  safe_request;

  // Mode and channel commands after the role selects
  mode_e                                                 mode;
  logic                                                  split;
  logic                                                  pri_fence;
  logic                                                  chk_fence;
  logic                                                  pri_rollback_valid;
  logic                                                  chk_rollback_valid;
  logic                                                  pri_restore_valid;
  logic                                                  chk_restore_valid;
  logic       [          STATE_W-1:0]                    pri_chan_restore_state;
  logic       [          STATE_W-1:0]                    chk_chan_restore_state;

  // Reports
  logic                                                  cmp_state_valid;
  logic                                                  cmp_output_valid;
  logic       [      GROUP_COUNT-1:0]                    cmp_groups;
  logic                                                  tree_fault;
  logic                                                  tcm_report_valid;
  logic       [            AGE_W-1:0]                    tcm_report_age;
  logic                                                  tcm_report_double;
  logic       [       TCM_ADDR_W-1:0]                    tcm_report_addr;
  logic       [      TCM_CHECK_W-1:0]                    tcm_report_syndrome;
  logic                                                  pri_overflow;
  logic                                                  chk_overflow;
  logic                                                  egress_idle;
  logic                                                  commit_uncorrectable;
  logic                                                  replay_uncorrectable;
  logic                                                  commit_corrected;
  logic                                                  replay_corrected;

  // Covered-state checks of each channel
  logic                                                  pri_store_report;
  logic                                                  chk_store_report;
  logic                                                  pri_store_tag_report;
  logic                                                  chk_store_tag_report;
  logic                                                  pri_store_corrected;
  logic                                                  chk_store_corrected;
  logic                                                  pri_store_double;
  logic                                                  chk_store_double;
  store_e                                                pri_store_where;
  store_e                                                chk_store_where;
  logic                                                  pri_restrobe;
  logic                                                  chk_restrobe;
  logic                                                  pri_restore_fail;
  logic                                                  chk_restore_fail;
  logic                                                  pri_repair_written;
  logic                                                  chk_repair_written;
  logic                                                  pri_csr_wr_ready;
  logic                                                  chk_csr_wr_ready;
  logic       [            SIG_W-1:0]                    pri_store_signature;
  logic       [            SIG_W-1:0]                    chk_store_signature;
  logic       [ SCRUB_INTERVAL_W-1:0]                    scrub_interval;
  logic       [    SCRUB_INDEX_W-1:0]                    pri_scrub_index;
  logic       [    SCRUB_SWEEP_W-1:0]                    pri_scrub_sweeps;
  logic       [    SCRUB_INDEX_W-1:0]                    chk_scrub_index;
  logic       [    SCRUB_SWEEP_W-1:0]                    chk_scrub_sweeps;

  // Error management and registers
  logic                                                  escalate_valid;
  escalate_e                                             escalate_cause;
  escalate_e                                             record_cause;
  signature_t                                            escalate_signature;
  suspect_e                                              escalate_suspect;
  logic                                                  escalate_permanent;
  logic       [            SIG_W-1:0]                    log_signature;
  logic       [          RETRY_W-1:0]                    retry_count;
  logic       [          RETRY_W-1:0]                    retry_limit;
  logic       [        TIMEOUT_W-1:0]                    safe_timeout;
  logic       [         PERIOD_W-1:0]                    selftest_period;
  logic                                                  cmp_selftest_valid;
  logic                                                  cmp_selftest_tree;
  group_e                                                cmp_selftest_group;
  logic                                                  cmp_selftest_done;
  logic                                                  cmp_selftest_pass;
  logic                                                  tcm_selftest_valid;
  logic       [       TCM_CODE_W-1:0]                    tcm_selftest_flip;
  logic                                                  tcm_selftest_done;
  logic                                                  tcm_selftest_pass;
  logic       [COUNT_INDEX_COUNT-1:0][ERROR_COUNT_W-1:0] error_count;
  logic       [      LOG_INDEX_W-1:0]                    log_index;
  logic       [            LOG_W-1:0]                    log_entry;
  logic       [        LOG_INDEX_W:0]                    log_fill;
  logic       [      LOG_INDEX_W-1:0]                    log_head;
  logic       [    COUNT_CLEAR_W-1:0]                    count_clear;
  logic                                                  log_read;
  logic       [        LOG_DEPTH-1:0]                    log_unread;
  logic       [    ERROR_COUNT_W-1:0]                    log_lost;
  logic                                                  event_rollback;
  logic                                                  event_escalate;
  logic                                                  event_latent;

  // Presentations to the lead before the role selects
  logic                                                  commit_awready;
  logic                                                  commit_wready;
  logic                                                  commit_arready;
  logic                                                  replay_bvalid;
  logic                                                  replay_rvalid;
  logic                                                  replay_irq_valid;
  logic       [         AXI_ID_W-1:0]                    replay_bid;
  logic       [       AXI_RESP_W-1:0]                    replay_bresp;
  logic       [         AXI_ID_W-1:0]                    replay_rid;
  logic       [       AXI_DATA_W-1:0]                    replay_rdata;
  logic       [       AXI_RESP_W-1:0]                    replay_rresp;
  logic                                                  replay_rlast;
  logic       [         IRQ_ID_W-1:0]                    replay_irq_id;
  logic       [         R_WORD_W-1:0]                    replay_r_word;
  logic       [         B_WORD_W-1:0]                    replay_b_word;
  logic       [       IRQ_WORD_W-1:0]                    replay_irq_word;
  logic       [       TCM_DATA_W-1:0]                    tcm_pri_data;
  logic                                                  tcm_pri_poison;
  logic       [       TCM_CODE_W-1:0]                    tcm_skew_code;
  logic                                                  tcm_skew_held;
  logic       [     TCM_POISON_W-1:0]                    tcm_skew_poison;
  logic                                                  tcm_held_corrected;
  logic                                                  tcm_held_fault;
  logic                                                  tcm_check_single;

  // Skew line
  logic       [           SKEW_W-1:0]                    pri_inputs;
  logic       [           SKEW_W-1:0]                    chk_inputs;

  // Comparator groups
  logic       [            RFW_W-1:0]                    pri_rf_write;
  logic       [            RFW_W-1:0]                    chk_rf_write;
  logic       [           CSRW_W-1:0]                    pri_csr_write;
  logic       [           CSRW_W-1:0]                    chk_csr_write;
  logic       [            AXI_W-1:0]                    pri_axi;
  logic       [            AXI_W-1:0]                    chk_axi;
  logic       [      TCM_GROUP_W-1:0]                    pri_tcm;
  logic       [      TCM_GROUP_W-1:0]                    chk_tcm;
  logic       [      IRQ_GROUP_W-1:0]                    pri_irq;
  logic       [      IRQ_GROUP_W-1:0]                    chk_irq;
  logic       [            COP_W-1:0]                    pri_cop;
  logic       [            COP_W-1:0]                    chk_cop;
  logic       [             RA_W-1:0]                    pri_read_addr;
  logic       [             RA_W-1:0]                    chk_read_addr;

  // Hold every SoC-side valid and ready low until cycle 0
  // The units clear their registers one edge after the synchronized reset
  // falls, so the reset itself gates the ports in that first cycle, and the
  // late release covers the settling cycle before cycle 0.
  logic                                                  tcm_req;
  logic                                                  egress_awvalid;
  logic                                                  egress_wvalid;
  logic                                                  egress_arvalid;
  logic                                                  replay_m_rready;
  logic                                                  replay_m_bready;
  logic                                                  replay_irq_ready;
  logic                                                  regs_pready;
  logic                                                  regs_pslverr;

  assign o_tcm_req = tcm_req & late_rst_n;
  assign o_m_axi_awvalid = egress_awvalid & late_rst_n;
  assign o_m_axi_wvalid = egress_wvalid & late_rst_n;
  assign o_m_axi_arvalid = egress_arvalid & late_rst_n;
  assign o_m_axi_rready = replay_m_rready & late_rst_n;
  assign o_m_axi_bready = replay_m_bready & late_rst_n;
  assign o_irq_ready = replay_irq_ready & late_rst_n;
  assign o_apb_pready = regs_pready;
  assign o_apb_pslverr = regs_pslverr;

  // Requests and covered-state reports of each channel
  typedef struct packed {
    logic                                awvalid;
    logic [AXI_ID_W-1:0]                 awid;
    logic [AXI_ADDR_W-1:0]               awaddr;
    logic [AXI_LEN_W-1:0]                awlen;
    logic [AXI_SIZE_W-1:0]               awsize;
    logic [AXI_BURST_W-1:0]              awburst;
    logic                                awlock;
    logic [AXI_CACHE_W-1:0]              awcache;
    logic [AXI_PROT_W-1:0]               awprot;
    logic [AXI_QOS_W-1:0]                awqos;
    logic                                wvalid;
    logic [AXI_DATA_W-1:0]               wdata;
    logic [AXI_STRB_W-1:0]               wstrb;
    logic                                wlast;
    logic                                bready;
    logic                                arvalid;
    logic [AXI_ID_W-1:0]                 arid;
    logic [AXI_ADDR_W-1:0]               araddr;
    logic [AXI_LEN_W-1:0]                arlen;
    logic [AXI_SIZE_W-1:0]               arsize;
    logic [AXI_BURST_W-1:0]              arburst;
    logic                                arlock;
    logic [AXI_CACHE_W-1:0]              arcache;
    logic [AXI_PROT_W-1:0]               arprot;
    logic [AXI_QOS_W-1:0]                arqos;
    logic                                rready;
    logic                                tcm_req;
    logic [TCM_ADDR_W-1:0]               tcm_addr;
    logic                                irq_ack;
    logic [COP_PORTS-1:0]                cop_req_valid;
    logic [COP_PORTS-1:0][COP_REQ_W-1:0] cop_req_data;
    logic [COP_PORTS-1:0]                cop_rsp_ready;
  } request_t;

  typedef struct packed {
    logic                     csr_overflow;
    logic                     restrobe;
    logic                     store_report;
    logic                     store_tag_report;
    logic                     store_corrected;
    logic                     store_double;
    store_e                   store_where;
    logic [SCRUB_INDEX_W-1:0] scrub_index;
    logic [SCRUB_SWEEP_W-1:0] scrub_sweeps;
    logic                     restore_fail;
    logic                     repair_written;
    signature_t               store_signature;
  } report_t;

  // Mark the request valids, which the lead raises only while unstalled
  localparam request_t REQUEST_VALIDS = '{
      awvalid: 1'b1,
      wvalid: 1'b1,
      arvalid: 1'b1,
      tcm_req: 1'b1,
      cop_req_valid: '1,
      default: '0
  };

  request_t pri_request;
  request_t chk_request;
  request_t lead_request;
  report_t  pri_report;
  report_t  chk_report;
  report_t  lead_report;
  report_t  check_report;
  report_t  pri_report_live;
  report_t  chk_report_live;

  assign pri_request = '{
          awvalid: i_pri_axi_awvalid,
          awid: i_pri_axi_awid,
          awaddr: i_pri_axi_awaddr,
          awlen: i_pri_axi_awlen,
          awsize: i_pri_axi_awsize,
          awburst: i_pri_axi_awburst,
          awlock: i_pri_axi_awlock,
          awcache: i_pri_axi_awcache,
          awprot: i_pri_axi_awprot,
          awqos: i_pri_axi_awqos,
          wvalid: i_pri_axi_wvalid,
          wdata: i_pri_axi_wdata,
          wstrb: i_pri_axi_wstrb,
          wlast: i_pri_axi_wlast,
          bready: i_pri_axi_bready,
          arvalid: i_pri_axi_arvalid,
          arid: i_pri_axi_arid,
          araddr: i_pri_axi_araddr,
          arlen: i_pri_axi_arlen,
          arsize: i_pri_axi_arsize,
          arburst: i_pri_axi_arburst,
          arlock: i_pri_axi_arlock,
          arcache: i_pri_axi_arcache,
          arprot: i_pri_axi_arprot,
          arqos: i_pri_axi_arqos,
          rready: i_pri_axi_rready,
          tcm_req: i_pri_tcm_req,
          tcm_addr: i_pri_tcm_addr,
          irq_ack: i_pri_irq_ack,
          cop_req_valid: i_pri_cop_req_valid,
          cop_req_data: i_pri_cop_req_data,
          cop_rsp_ready: i_pri_cop_rsp_ready
      };

  assign chk_request = '{
          awvalid: i_chk_axi_awvalid,
          awid: i_chk_axi_awid,
          awaddr: i_chk_axi_awaddr,
          awlen: i_chk_axi_awlen,
          awsize: i_chk_axi_awsize,
          awburst: i_chk_axi_awburst,
          awlock: i_chk_axi_awlock,
          awcache: i_chk_axi_awcache,
          awprot: i_chk_axi_awprot,
          awqos: i_chk_axi_awqos,
          wvalid: i_chk_axi_wvalid,
          wdata: i_chk_axi_wdata,
          wstrb: i_chk_axi_wstrb,
          wlast: i_chk_axi_wlast,
          bready: i_chk_axi_bready,
          arvalid: i_chk_axi_arvalid,
          arid: i_chk_axi_arid,
          araddr: i_chk_axi_araddr,
          arlen: i_chk_axi_arlen,
          arsize: i_chk_axi_arsize,
          arburst: i_chk_axi_arburst,
          arlock: i_chk_axi_arlock,
          arcache: i_chk_axi_arcache,
          arprot: i_chk_axi_arprot,
          arqos: i_chk_axi_arqos,
          rready: i_chk_axi_rready,
          tcm_req: i_chk_tcm_req,
          tcm_addr: i_chk_tcm_addr,
          irq_ack: i_chk_irq_ack,
          cop_req_valid: i_chk_cop_req_valid,
          cop_req_data: i_chk_cop_req_data,
          cop_rsp_ready: i_chk_cop_rsp_ready
      };

  assign pri_report = '{
          csr_overflow: pri_overflow,
          restrobe: pri_restrobe,
          store_report: pri_store_report,
          store_tag_report: pri_store_tag_report,
          store_corrected: pri_store_corrected,
          store_double: pri_store_double,
          store_where: pri_store_where,
          scrub_index: pri_scrub_index,
          scrub_sweeps: pri_scrub_sweeps,
          restore_fail: pri_restore_fail,
          repair_written: pri_repair_written,
          store_signature: pri_store_signature
      };

  assign chk_report = '{
          csr_overflow: chk_overflow,
          restrobe: chk_restrobe,
          store_report: chk_store_report,
          store_tag_report: chk_store_tag_report,
          store_corrected: chk_store_corrected,
          store_double: chk_store_double,
          store_where: chk_store_where,
          scrub_index: chk_scrub_index,
          scrub_sweeps: chk_scrub_sweeps,
          restore_fail: chk_restore_fail,
          repair_written: chk_repair_written,
          store_signature: chk_store_signature
      };

  // Coprocessor link reports and presentations
  logic [   COP_PORTS-1:0]                     link_valid;
  logic [   COP_PORTS-1:0][         AGE_W-1:0] link_age;
  logic [   COP_PORTS-1:0]                     link_req_ready;
  logic [   COP_PORTS-1:0]                     link_rsp_valid;
  logic [   COP_PORTS-1:0][     COP_RSP_W-1:0] link_rsp_data;
  logic [   COP_PORTS-1:0][COP_RSP_CODE_W-1:0] link_rsp_word;
  logic [   COP_PORTS-1:0]                     link_up_unused;
  logic [   COP_PORTS-1:0]                     link_data_fault;
  logic [   COP_PORTS-1:0]                     link_cut_wait;
  logic [   COP_PORTS-1:0]                     link_rsp_corrected;

  // Codewords at the end of the skew line
  logic [    R_WORD_W-1:0]                     chk_r_word;
  logic [    B_WORD_W-1:0]                     chk_b_word;
  logic [  IRQ_WORD_W-1:0]                     chk_irq_word;
  logic [   COP_PORTS-1:0][COP_RSP_CODE_W-1:0] chk_cop_rsp_word;
  logic [  TCM_CODE_W-1:0]                     chk_tcm_code;
  logic                                        chk_tcm_held;
  logic [TCM_POISON_W-1:0]                     chk_tcm_poison;

  // Checker's decoded copies
  logic [    AXI_ID_W-1:0]                     skew_rid;
  logic [  AXI_DATA_W-1:0]                     skew_rdata;
  logic [  AXI_RESP_W-1:0]                     skew_rresp;
  logic                                        skew_rlast;
  logic [    AXI_ID_W-1:0]                     skew_bid;
  logic [  AXI_RESP_W-1:0]                     skew_bresp;
  logic [    IRQ_ID_W-1:0]                     skew_irq_id;
  logic [  TCM_DATA_W-1:0]                     skew_tcm_data;
  logic                                        skew_tcm_poison;
  logic [   COP_PORTS-1:0][     COP_RSP_W-1:0] skew_cop_rsp_data;

  // Mode register, role selects and presentations
  pml_roles #(
      .CHANNELS      (2),
      .REQUEST_W     ($bits(request_t)),
      .REPORT_W      ($bits(report_t)),
      .STATE_W       (STATE_W),
      .AXI_DATA_W    (AXI_DATA_W),
      .COP_PORTS     (COP_PORTS),
      .REQUEST_VALIDS(REQUEST_VALIDS)
  ) u_roles (
      .i_clk                    (i_clk),
      .i_rst_n                  (rst_n),
      .i_late_rst_n             (late_rst_n),
      .i_split                  (i_split),
      .i_split_lead             (i_split_lead),
      .o_mode                   (mode),
      .o_split                  (split),
      .o_fence                  ({chk_fence, pri_fence}),
      .i_request                ({chk_request, pri_request}),
      .o_lead_request           (lead_request),
      .i_report                 ({chk_report, pri_report}),
      .o_lead_report            (lead_report),
      .o_check_report           (check_report),
      .o_report                 ({chk_report_live, pri_report_live}),
      .i_lead_rollback_valid    (rollback_valid),
      .i_lead_rollback_distance (rollback_distance),
      .i_lead_stall             (coord_pri_stall),
      .i_check_rollback_valid   (check_rollback_valid),
      .i_check_rollback_distance(check_rollback_distance),
      .i_check_stall            (coord_chk_stall),
      .o_lead_stall             (lead_stall),
      .o_rollback_valid         ({chk_rollback_valid, pri_rollback_valid}),
      .o_rollback_distance      ({o_chk_rollback_distance, o_pri_rollback_distance}),
      .o_stall                  ({o_chk_stall, o_pri_stall}),
      .o_core_rollback_valid    ({o_chk_rollback_valid, o_pri_rollback_valid}),
      .i_restore_valid          ({chk_restore_valid, pri_restore_valid}),
      .i_restore_state          ({chk_chan_restore_state, pri_chan_restore_state}),
      .o_restore_valid          ({o_chk_restore_valid, o_pri_restore_valid}),
      .o_restore_state          ({o_chk_restore_state, o_pri_restore_state}),
      .i_csr_wr_ready           ({chk_csr_wr_ready, pri_csr_wr_ready}),
      .i_axi_awready            (commit_awready),
      .i_axi_wready             (commit_wready),
      .i_axi_arready            (commit_arready),
      .i_axi_bvalid             (replay_bvalid),
      .i_axi_bid                (replay_bid),
      .i_axi_bresp              (replay_bresp),
      .i_axi_b_word             (replay_b_word),
      .i_axi_rvalid             (replay_rvalid),
      .i_axi_rid                (replay_rid),
      .i_axi_rdata              (replay_rdata),
      .i_axi_rresp              (replay_rresp),
      .i_axi_rlast              (replay_rlast),
      .i_axi_r_word             (replay_r_word),
      .i_tcm_data               (tcm_pri_data),
      .i_tcm_poison             (tcm_pri_poison),
      .i_tcm_code               (tcm_skew_code),
      .i_tcm_held               (tcm_skew_held),
      .i_tcm_poison_copies      (tcm_skew_poison),
      .i_irq_valid              (replay_irq_valid),
      .i_irq_id                 (replay_irq_id),
      .i_irq_word               (replay_irq_word),
      .i_cop_req_ready          (link_req_ready),
      .i_cop_rsp_valid          (link_rsp_valid),
      .i_cop_rsp_data           (link_rsp_data),
      .i_cop_rsp_word           (link_rsp_word),
      .o_skew_inputs            (pri_inputs),
      .i_skew_inputs            (chk_inputs),
      .o_check_r_word           (chk_r_word),
      .o_check_b_word           (chk_b_word),
      .o_check_irq_word         (chk_irq_word),
      .o_check_cop_rsp_word     (chk_cop_rsp_word),
      .o_check_tcm_code         (chk_tcm_code),
      .o_check_tcm_held         (chk_tcm_held),
      .o_check_tcm_poison_copies(chk_tcm_poison),
      .i_check_axi_rid          (skew_rid),
      .i_check_axi_rdata        (skew_rdata),
      .i_check_axi_rresp        (skew_rresp),
      .i_check_axi_rlast        (skew_rlast),
      .i_check_axi_bid          (skew_bid),
      .i_check_axi_bresp        (skew_bresp),
      .i_check_irq_id           (skew_irq_id),
      .i_check_tcm_data         (skew_tcm_data),
      .i_check_tcm_poison       (skew_tcm_poison),
      .i_check_cop_rsp_data     (skew_cop_rsp_data),
      .o_csr_wr_ready           ({o_chk_csr_wr_ready, o_pri_csr_wr_ready}),
      .o_axi_awready            ({o_chk_axi_awready, o_pri_axi_awready}),
      .o_axi_wready             ({o_chk_axi_wready, o_pri_axi_wready}),
      .o_axi_arready            ({o_chk_axi_arready, o_pri_axi_arready}),
      .o_axi_bvalid             ({o_chk_axi_bvalid, o_pri_axi_bvalid}),
      .o_axi_bid                ({o_chk_axi_bid, o_pri_axi_bid}),
      .o_axi_bresp              ({o_chk_axi_bresp, o_pri_axi_bresp}),
      .o_axi_rvalid             ({o_chk_axi_rvalid, o_pri_axi_rvalid}),
      .o_axi_rid                ({o_chk_axi_rid, o_pri_axi_rid}),
      .o_axi_rdata              ({o_chk_axi_rdata, o_pri_axi_rdata}),
      .o_axi_rresp              ({o_chk_axi_rresp, o_pri_axi_rresp}),
      .o_axi_rlast              ({o_chk_axi_rlast, o_pri_axi_rlast}),
      .o_tcm_data               ({o_chk_tcm_data, o_pri_tcm_data}),
      .o_tcm_poison             ({o_chk_tcm_poison, o_pri_tcm_poison}),
      .o_irq_valid              ({o_chk_irq_valid, o_pri_irq_valid}),
      .o_irq_id                 ({o_chk_irq_id, o_pri_irq_id}),
      .o_cop_req_ready          ({o_chk_cop_req_ready, o_pri_cop_req_ready}),
      .o_cop_rsp_valid          ({o_chk_cop_rsp_valid, o_pri_cop_rsp_valid}),
      .o_cop_rsp_data           ({o_chk_cop_rsp_data, o_pri_cop_rsp_data})
  );

  // Decode the checker's own copies
  pml_chk_present #(
      .AXI_DATA_W(AXI_DATA_W),
      .COP_PORTS (COP_PORTS)
  ) u_chk_present (
      .i_r_word      (chk_r_word),
      .i_b_word      (chk_b_word),
      .i_irq_word    (chk_irq_word),
      .i_cop_rsp_word(chk_cop_rsp_word),
      .i_tcm_code    (chk_tcm_code),
      .i_tcm_held    (chk_tcm_held),
      .i_tcm_poison  (chk_tcm_poison),
      .o_axi_rid     (skew_rid),
      .o_axi_rdata   (skew_rdata),
      .o_axi_rresp   (skew_rresp),
      .o_axi_rlast   (skew_rlast),
      .o_axi_bid     (skew_bid),
      .o_axi_bresp   (skew_bresp),
      .o_irq_id      (skew_irq_id),
      .o_tcm_data    (skew_tcm_data),
      .o_tcm_poison  (skew_tcm_poison),
      .o_cop_rsp_data(skew_cop_rsp_data)
  );

  // Primary covered state
  pml_chan #(
      .XLEN      (XLEN),
      .ISSUE     (ISSUE),
      .READ_PORTS(READ_PORTS),
      .WINDOW    (WINDOW),
      .CSR_SLOTS (CSR_SLOTS),
      .STATE_W   (STATE_W)
  ) u_pri_chan (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_fence            (pri_fence),
      .i_rollback_valid   (pri_rollback_valid),
      .i_rollback_distance(o_pri_rollback_distance),
      .i_hold             (o_pri_stall),
      .i_rf_wr_valid      (i_pri_rf_wr_valid),
      .i_rf_wr_addr       (i_pri_rf_wr_addr),
      .i_rf_wr_data       (i_pri_rf_wr_data),
      .i_rf_rd_addr       (i_pri_rf_rd_addr),
      .o_rf_rd_data       (o_pri_rf_rd_data),
      .i_csr_wr_valid     (i_pri_csr_wr_valid),
      .i_csr_wr_grant     (o_pri_csr_wr_ready),
      .o_csr_wr_ready     (pri_csr_wr_ready),
      .i_csr_wr_addr      (i_pri_csr_wr_addr),
      .i_csr_wr_data      (i_pri_csr_wr_data),
      .i_csr_rd_addr      (i_pri_csr_rd_addr),
      .o_csr_rd_data      (o_pri_csr_rd_data),
      .i_state            (i_pri_state),
      .o_restore_valid    (pri_restore_valid),
      .o_restore_state    (pri_chan_restore_state),
      .o_csr_overflow     (pri_overflow),
      .i_scrub_interval   (scrub_interval),
      .o_scrub_index      (pri_scrub_index),
      .o_scrub_sweeps     (pri_scrub_sweeps),
      .o_store_report     (pri_store_report),
      .o_store_tag_report (pri_store_tag_report),
      .o_store_corrected  (pri_store_corrected),
      .o_store_double     (pri_store_double),
      .o_store_where      (pri_store_where),
      .o_restrobe         (pri_restrobe),
      .o_restore_fail     (pri_restore_fail),
      .o_repair_written   (pri_repair_written),
      .o_store_signature  (pri_store_signature)
  );

  // Checker covered state
  // In lockstep the checker's own control-write ready is unused: it is
  // granted the primary's ready of two cycles earlier, and a disagreement
  // shows up as an overflow. Its re-strobe falls in the stall that follows
  // every broadcast, and its scrubber steps with the primary's, so neither
  // leaves the channel unless the checker leads.

  pml_chan #(
      .XLEN      (XLEN),
      .ISSUE     (ISSUE),
      .READ_PORTS(READ_PORTS),
      .WINDOW    (WINDOW),
      .CSR_SLOTS (CSR_SLOTS),
      .STATE_W   (STATE_W),
      .CHECKER   (1'b1)
  ) u_chk_chan (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_fence            (chk_fence),
      .i_rollback_valid   (chk_rollback_valid),
      .i_rollback_distance(o_chk_rollback_distance),
      .i_hold             (o_chk_stall),
      .i_rf_wr_valid      (i_chk_rf_wr_valid),
      .i_rf_wr_addr       (i_chk_rf_wr_addr),
      .i_rf_wr_data       (i_chk_rf_wr_data),
      .i_rf_rd_addr       (i_chk_rf_rd_addr),
      .o_rf_rd_data       (o_chk_rf_rd_data),
      .i_csr_wr_valid     (i_chk_csr_wr_valid),
      .i_csr_wr_grant     (o_chk_csr_wr_ready),
      .o_csr_wr_ready     (chk_csr_wr_ready),
      .i_csr_wr_addr      (i_chk_csr_wr_addr),
      .i_csr_wr_data      (i_chk_csr_wr_data),
      .i_csr_rd_addr      (i_chk_csr_rd_addr),
      .o_csr_rd_data      (o_chk_csr_rd_data),
      .i_state            (i_chk_state),
      .o_restore_valid    (chk_restore_valid),
      .o_restore_state    (chk_chan_restore_state),
      .o_csr_overflow     (chk_overflow),
      .i_scrub_interval   (scrub_interval),
      .o_scrub_index      (chk_scrub_index),
      .o_scrub_sweeps     (chk_scrub_sweeps),
      .o_store_report     (chk_store_report),
      .o_store_tag_report (chk_store_tag_report),
      .o_store_corrected  (chk_store_corrected),
      .o_store_double     (chk_store_double),
      .o_store_where      (chk_store_where),
      .o_restrobe         (chk_restrobe),
      .o_restore_fail     (chk_restore_fail),
      .o_repair_written   (chk_repair_written),
      .o_store_signature  (chk_store_signature)
  );

  // Output bundles
  pml_bundle #(
      .XLEN      (XLEN),
      .ISSUE     (ISSUE),
      .READ_PORTS(READ_PORTS),
      .AXI_DATA_W(AXI_DATA_W),
      .COP_PORTS (COP_PORTS)
  ) u_pri_bundle (
      .i_rf_wr_valid  (i_pri_rf_wr_valid),
      .i_rf_wr_addr   (i_pri_rf_wr_addr),
      .i_rf_wr_data   (i_pri_rf_wr_data),
      .i_rf_rd_addr   (i_pri_rf_rd_addr),
      .i_csr_wr_valid (i_pri_csr_wr_valid),
      .i_csr_wr_addr  (i_pri_csr_wr_addr),
      .i_csr_wr_data  (i_pri_csr_wr_data),
      .i_csr_rd_addr  (i_pri_csr_rd_addr),
      .i_axi_awvalid  (i_pri_axi_awvalid),
      .i_axi_awid     (i_pri_axi_awid),
      .i_axi_awaddr   (i_pri_axi_awaddr),
      .i_axi_awlen    (i_pri_axi_awlen),
      .i_axi_awsize   (i_pri_axi_awsize),
      .i_axi_awburst  (i_pri_axi_awburst),
      .i_axi_awlock   (i_pri_axi_awlock),
      .i_axi_awcache  (i_pri_axi_awcache),
      .i_axi_awprot   (i_pri_axi_awprot),
      .i_axi_awqos    (i_pri_axi_awqos),
      .i_axi_wvalid   (i_pri_axi_wvalid),
      .i_axi_wdata    (i_pri_axi_wdata),
      .i_axi_wstrb    (i_pri_axi_wstrb),
      .i_axi_wlast    (i_pri_axi_wlast),
      .i_axi_bready   (i_pri_axi_bready),
      .i_axi_arvalid  (i_pri_axi_arvalid),
      .i_axi_arid     (i_pri_axi_arid),
      .i_axi_araddr   (i_pri_axi_araddr),
      .i_axi_arlen    (i_pri_axi_arlen),
      .i_axi_arsize   (i_pri_axi_arsize),
      .i_axi_arburst  (i_pri_axi_arburst),
      .i_axi_arlock   (i_pri_axi_arlock),
      .i_axi_arcache  (i_pri_axi_arcache),
      .i_axi_arprot   (i_pri_axi_arprot),
      .i_axi_arqos    (i_pri_axi_arqos),
      .i_axi_rready   (i_pri_axi_rready),
      .i_tcm_req      (i_pri_tcm_req),
      .i_tcm_addr     (i_pri_tcm_addr),
      .i_irq_ack      (i_pri_irq_ack),
      .i_cop_req_valid(i_pri_cop_req_valid),
      .i_cop_req_data (i_pri_cop_req_data),
      .i_cop_rsp_ready(i_pri_cop_rsp_ready),
      .o_rf_write     (pri_rf_write),
      .o_csr_write    (pri_csr_write),
      .o_axi          (pri_axi),
      .o_tcm          (pri_tcm),
      .o_irq          (pri_irq),
      .o_cop          (pri_cop),
      .o_read_addr    (pri_read_addr)
  );

  pml_bundle #(
      .XLEN      (XLEN),
      .ISSUE     (ISSUE),
      .READ_PORTS(READ_PORTS),
      .AXI_DATA_W(AXI_DATA_W),
      .COP_PORTS (COP_PORTS)
  ) u_chk_bundle (
      .i_rf_wr_valid  (i_chk_rf_wr_valid),
      .i_rf_wr_addr   (i_chk_rf_wr_addr),
      .i_rf_wr_data   (i_chk_rf_wr_data),
      .i_rf_rd_addr   (i_chk_rf_rd_addr),
      .i_csr_wr_valid (i_chk_csr_wr_valid),
      .i_csr_wr_addr  (i_chk_csr_wr_addr),
      .i_csr_wr_data  (i_chk_csr_wr_data),
      .i_csr_rd_addr  (i_chk_csr_rd_addr),
      .i_axi_awvalid  (i_chk_axi_awvalid),
      .i_axi_awid     (i_chk_axi_awid),
      .i_axi_awaddr   (i_chk_axi_awaddr),
      .i_axi_awlen    (i_chk_axi_awlen),
      .i_axi_awsize   (i_chk_axi_awsize),
      .i_axi_awburst  (i_chk_axi_awburst),
      .i_axi_awlock   (i_chk_axi_awlock),
      .i_axi_awcache  (i_chk_axi_awcache),
      .i_axi_awprot   (i_chk_axi_awprot),
      .i_axi_awqos    (i_chk_axi_awqos),
      .i_axi_wvalid   (i_chk_axi_wvalid),
      .i_axi_wdata    (i_chk_axi_wdata),
      .i_axi_wstrb    (i_chk_axi_wstrb),
      .i_axi_wlast    (i_chk_axi_wlast),
      .i_axi_bready   (i_chk_axi_bready),
      .i_axi_arvalid  (i_chk_axi_arvalid),
      .i_axi_arid     (i_chk_axi_arid),
      .i_axi_araddr   (i_chk_axi_araddr),
      .i_axi_arlen    (i_chk_axi_arlen),
      .i_axi_arsize   (i_chk_axi_arsize),
      .i_axi_arburst  (i_chk_axi_arburst),
      .i_axi_arlock   (i_chk_axi_arlock),
      .i_axi_arcache  (i_chk_axi_arcache),
      .i_axi_arprot   (i_chk_axi_arprot),
      .i_axi_arqos    (i_chk_axi_arqos),
      .i_axi_rready   (i_chk_axi_rready),
      .i_tcm_req      (i_chk_tcm_req),
      .i_tcm_addr     (i_chk_tcm_addr),
      .i_irq_ack      (i_chk_irq_ack),
      .i_cop_req_valid(i_chk_cop_req_valid),
      .i_cop_req_data (i_chk_cop_req_data),
      .i_cop_rsp_ready(i_chk_cop_rsp_ready),
      .o_rf_write     (chk_rf_write),
      .o_csr_write    (chk_csr_write),
      .o_axi          (chk_axi),
      .o_tcm          (chk_tcm),
      .o_irq          (chk_irq),
      .o_cop          (chk_cop),
      .o_read_addr    (chk_read_addr)
  );

  // Mark the codeword fields of the skew line
  // The fields follow the order in which u_roles packs them. Their check bits
  // and the comparator cover them end to end, so the skew line's own
  // assertion leaves them out and tests can upset them.
  localparam logic [SKEW_W-1:0] SKEW_CODEWORDS = {
    {5{1'b0}},
    {B_WORD_W{1'b1}},
    1'b0,
    {R_WORD_W{1'b1}},
    {(TCM_CODE_W + 1 + TCM_POISON_W) {1'b1}},
    1'b0,
    {IRQ_WORD_W{1'b1}},
    {(2 * COP_PORTS) {1'b0}},
    {(COP_PORTS * COP_RSP_CODE_W) {1'b1}}
  };

  // Skew line and duplex comparator
  pml_lockstep #(
      .STATE_W(STATE_W),
      .SKEW_W (SKEW_W),
      .SKEW_CODEWORDS(SKEW_CODEWORDS),
      .RFW_W  (RFW_W),
      .CSRW_W (CSRW_W),
      .AXI_W  (AXI_W),
      .TCM_W  (TCM_GROUP_W),
      .IRQ_W  (IRQ_GROUP_W),
      .COP_W  (COP_W),
      .RA_W   (RA_W),
      .WINDOW (WINDOW)
  ) u_lockstep (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_rollback_valid   (rollback_valid),
      .i_rollback_distance(rollback_distance),
      .i_split            (split),
      .i_pri_valid        (~o_pri_stall),
      .i_chk_valid        (~o_chk_stall),
      .i_pri_inputs       (pri_inputs),
      .o_chk_inputs       (chk_inputs),
      .i_pri_state        (i_pri_state),
      .i_chk_state        (i_chk_state),
      .i_pri_rf_write     (pri_rf_write),
      .i_chk_rf_write     (chk_rf_write),
      .i_pri_csr_write    (pri_csr_write),
      .i_chk_csr_write    (chk_csr_write),
      .i_pri_axi          (pri_axi),
      .i_chk_axi          (chk_axi),
      .i_pri_tcm          (pri_tcm),
      .i_chk_tcm          (chk_tcm),
      .i_pri_irq          (pri_irq),
      .i_chk_irq          (chk_irq),
      .i_pri_cop          (pri_cop),
      .i_chk_cop          (chk_cop),
      .i_pri_read_addr    (pri_read_addr),
      .i_chk_read_addr    (chk_read_addr),
      .i_selftest_valid   (cmp_selftest_valid),
      .i_selftest_tree    (cmp_selftest_tree),
      .i_selftest_group   (cmp_selftest_group),
      .o_report_state     (cmp_state_valid),
      .o_report_output    (cmp_output_valid),
      .o_report_groups    (cmp_groups),
      .o_tree_fault       (tree_fault),
      .o_selftest_done    (cmp_selftest_done),
      .o_selftest_pass    (cmp_selftest_pass)
  );

  // TCM checker
  pml_tcm #(
      .WINDOW(WINDOW)
  ) u_tcm (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_rollback_valid   (rollback_valid),
      .i_rollback_distance(rollback_distance),
      .i_restrobe         (lead_report.restrobe),
      .i_pri_req          (lead_request.tcm_req),
      .i_pri_addr         (lead_request.tcm_addr),
      .o_tcm_req          (tcm_req),
      .o_tcm_addr         (o_tcm_addr),
      .i_tcm_rdata        (i_tcm_rdata),
      .o_pri_data         (tcm_pri_data),
      .o_pri_poison       (tcm_pri_poison),
      .o_skew_code        (tcm_skew_code),
      .o_skew_held        (tcm_skew_held),
      .o_skew_poison      (tcm_skew_poison),
      .o_held_corrected   (tcm_held_corrected),
      .o_held_fault       (tcm_held_fault),
      .o_check_single     (tcm_check_single),
      .o_report_valid     (tcm_report_valid),
      .o_report_age       (tcm_report_age),
      .o_report_double    (tcm_report_double),
      .o_report_addr      (tcm_report_addr),
      .o_report_syndrome  (tcm_report_syndrome),
      .i_selftest_valid   (tcm_selftest_valid),
      .i_selftest_flip    (tcm_selftest_flip),
      .o_selftest_done    (tcm_selftest_done),
      .o_selftest_pass    (tcm_selftest_pass)
  );

  // Rollback coordinator
  pml_coord #(
      .WINDOW      (WINDOW),
      .LINK_PORTS  (COP_PORTS),
      .RETRY_LIMIT (RETRY_LIMIT),
      .SAFE_TIMEOUT(SAFE_TIMEOUT)
  ) u_coord (
      .i_clk(i_clk),
      .i_rst_n(late_rst_n),
      .i_cmp_state_valid(cmp_state_valid),
      .i_cmp_output_valid(cmp_output_valid),
      .i_cmp_groups(cmp_groups),
      .i_tcm_valid(tcm_report_valid),
      .i_tcm_age(tcm_report_age),
      .i_tcm_addr(tcm_report_addr),
      .i_link_valid(link_valid),
      .i_link_age(link_age),
      .i_overflow(lead_report.csr_overflow | check_report.csr_overflow),
      .i_data_fault(commit_uncorrectable | replay_uncorrectable | tcm_held_fault | |link_data_fault),
      .i_pri_store_valid(lead_report.store_report),
      .i_pri_store_tag(lead_report.store_tag_report),
      .i_chk_store_valid(check_report.store_report),
      .i_chk_store_tag(check_report.store_tag_report),
      .i_store_fault(lead_report.store_double | check_report.store_double),
      .i_lead_restore_fail(lead_report.restore_fail),
      .i_check_restore_fail(check_report.restore_fail),
      .i_lead_store_signature(lead_report.store_signature),
      .i_check_store_signature(check_report.store_signature),
      .i_lead_store_double(lead_report.store_double),
      .i_check_store_double(check_report.store_double),
      .i_lead_repair_written(lead_report.repair_written),
      .i_check_repair_written(check_report.repair_written),
      .i_restrobe(lead_report.restrobe),
      .i_link_wait(|link_cut_wait),
      .i_retry_limit(retry_limit),
      .i_safe_timeout(safe_timeout),
      .i_egress_idle(egress_idle),
      .o_rollback_valid(rollback_valid),
      .o_rollback_distance(rollback_distance),
      .o_chk_rollback_valid(check_rollback_valid),
      .o_chk_rollback_distance(check_rollback_distance),
      .o_pri_stall(coord_pri_stall),
      .o_chk_stall(coord_chk_stall),
      .o_safe_state(safe_state),
      .o_safe_request(safe_request),
      .o_escalate_valid(escalate_valid),
      .o_escalate_cause(escalate_cause),
      .o_retry_count(retry_count),
      .o_record_cause(record_cause),
      .o_escalate_signature(escalate_signature),
      .o_escalate_suspect(escalate_suspect),
      .o_escalate_permanent(escalate_permanent)
  );

  assign o_safe_state_req = safe_request;
  assign o_escalate_cause = record_cause;
  assign o_escalate_signature = escalate_signature;
  assign o_escalate_suspect = escalate_suspect;
  assign o_escalate_permanent = escalate_permanent;

  // Commit buffer and egress
  pml_commit #(
      .WINDOW    (WINDOW),
      .AXI_DATA_W(AXI_DATA_W)
  ) u_commit (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_rollback_valid   (rollback_valid),
      .i_rollback_distance(rollback_distance),
      .i_safe_state       (safe_state),
      .i_axi_awvalid      (lead_request.awvalid),
      .o_axi_awready      (commit_awready),
      .i_axi_awid         (lead_request.awid),
      .i_axi_awaddr       (lead_request.awaddr),
      .i_axi_awlen        (lead_request.awlen),
      .i_axi_awsize       (lead_request.awsize),
      .i_axi_awburst      (lead_request.awburst),
      .i_axi_awlock       (lead_request.awlock),
      .i_axi_awcache      (lead_request.awcache),
      .i_axi_awprot       (lead_request.awprot),
      .i_axi_awqos        (lead_request.awqos),
      .i_axi_wvalid       (lead_request.wvalid),
      .o_axi_wready       (commit_wready),
      .i_axi_wdata        (lead_request.wdata),
      .i_axi_wstrb        (lead_request.wstrb),
      .i_axi_wlast        (lead_request.wlast),
      .i_axi_arvalid      (lead_request.arvalid),
      .o_axi_arready      (commit_arready),
      .i_axi_arid         (lead_request.arid),
      .i_axi_araddr       (lead_request.araddr),
      .i_axi_arlen        (lead_request.arlen),
      .i_axi_arsize       (lead_request.arsize),
      .i_axi_arburst      (lead_request.arburst),
      .i_axi_arlock       (lead_request.arlock),
      .i_axi_arcache      (lead_request.arcache),
      .i_axi_arprot       (lead_request.arprot),
      .i_axi_arqos        (lead_request.arqos),
      .o_m_axi_awvalid    (egress_awvalid),
      .i_m_axi_awready    (i_m_axi_awready),
      .o_m_axi_awid       (o_m_axi_awid),
      .o_m_axi_awaddr     (o_m_axi_awaddr),
      .o_m_axi_awlen      (o_m_axi_awlen),
      .o_m_axi_awsize     (o_m_axi_awsize),
      .o_m_axi_awburst    (o_m_axi_awburst),
      .o_m_axi_awlock     (o_m_axi_awlock),
      .o_m_axi_awcache    (o_m_axi_awcache),
      .o_m_axi_awprot     (o_m_axi_awprot),
      .o_m_axi_awqos      (o_m_axi_awqos),
      .o_m_axi_wvalid     (egress_wvalid),
      .i_m_axi_wready     (i_m_axi_wready),
      .o_m_axi_wdata      (o_m_axi_wdata),
      .o_m_axi_wstrb      (o_m_axi_wstrb),
      .o_m_axi_wlast      (o_m_axi_wlast),
      .o_m_axi_arvalid    (egress_arvalid),
      .i_m_axi_arready    (i_m_axi_arready),
      .o_m_axi_arid       (o_m_axi_arid),
      .o_m_axi_araddr     (o_m_axi_araddr),
      .o_m_axi_arlen      (o_m_axi_arlen),
      .o_m_axi_arsize     (o_m_axi_arsize),
      .o_m_axi_arburst    (o_m_axi_arburst),
      .o_m_axi_arlock     (o_m_axi_arlock),
      .o_m_axi_arcache    (o_m_axi_arcache),
      .o_m_axi_arprot     (o_m_axi_arprot),
      .o_m_axi_arqos      (o_m_axi_arqos),
      .i_m_axi_bvalid     (i_m_axi_bvalid),
      .i_m_axi_bready     (o_m_axi_bready),
      .i_m_axi_rvalid     (i_m_axi_rvalid),
      .i_m_axi_rready     (o_m_axi_rready),
      .i_m_axi_rlast      (i_m_axi_rlast),
      .o_idle             (egress_idle),
      .o_uncorrectable    (commit_uncorrectable),
      .o_corrected        (commit_corrected)
  );

  // Replay buffer
  pml_replay #(
      .WINDOW    (WINDOW),
      .AXI_DATA_W(AXI_DATA_W)
  ) u_replay (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_rollback_valid   (rollback_valid),
      .i_rollback_distance(rollback_distance),
      .i_hold             (lead_stall),
      .i_safe_state       (safe_state),
      .i_m_axi_rvalid     (i_m_axi_rvalid),
      .o_m_axi_rready     (replay_m_rready),
      .i_m_axi_rid        (i_m_axi_rid),
      .i_m_axi_rdata      (i_m_axi_rdata),
      .i_m_axi_rresp      (i_m_axi_rresp),
      .i_m_axi_rlast      (i_m_axi_rlast),
      .i_m_axi_bvalid     (i_m_axi_bvalid),
      .o_m_axi_bready     (replay_m_bready),
      .i_m_axi_bid        (i_m_axi_bid),
      .i_m_axi_bresp      (i_m_axi_bresp),
      .i_irq_valid        (i_irq_valid),
      .o_irq_ready        (replay_irq_ready),
      .i_irq_id           (i_irq_id),
      .o_axi_rvalid       (replay_rvalid),
      .i_axi_rready       (lead_request.rready),
      .o_axi_rid          (replay_rid),
      .o_axi_rdata        (replay_rdata),
      .o_axi_rresp        (replay_rresp),
      .o_axi_rlast        (replay_rlast),
      .o_axi_r_word       (replay_r_word),
      .o_axi_bvalid       (replay_bvalid),
      .i_axi_bready       (lead_request.bready),
      .o_axi_bid          (replay_bid),
      .o_axi_bresp        (replay_bresp),
      .o_axi_b_word       (replay_b_word),
      .o_irq_valid        (replay_irq_valid),
      .o_irq_id           (replay_irq_id),
      .o_irq_word         (replay_irq_word),
      .i_irq_ack          (lead_request.irq_ack),
      .o_uncorrectable    (replay_uncorrectable),
      .o_corrected        (replay_corrected)
  );

  // Coprocessor links
  for (genvar port = 0; port < COP_PORTS; port++) begin : g_link
    pml_xdom #(
        .WINDOW(WINDOW),
        .REACH (COP_REACH)
    ) u_xdom (
        .i_clk                  (i_clk),
        .i_rst_n                (rst_n),
        .i_rollback_valid       (rollback_valid),
        .i_rollback_distance    (rollback_distance),
        .i_hold                 (lead_stall),
        .i_safe_state           (safe_state),
        .i_req_valid            (lead_request.cop_req_valid[port]),
        .o_req_ready            (link_req_ready[port]),
        .i_req_data             (lead_request.cop_req_data[port]),
        .o_rsp_valid            (link_rsp_valid[port]),
        .i_rsp_ready            (lead_request.cop_rsp_ready[port]),
        .o_rsp_data             (link_rsp_data[port]),
        .o_rsp_word             (link_rsp_word[port]),
        .o_report_valid         (link_valid[port]),
        .o_report_age           (link_age[port]),
        .o_link_up              (link_up_unused[port]),
        .o_data_fault           (link_data_fault[port]),
        .o_cut_wait             (link_cut_wait[port]),
        .o_rsp_corrected        (link_rsp_corrected[port]),
        .i_port_clk             (i_cop_clk[port]),
        .i_port_rst_n           (i_cop_rst_n[port]),
        .o_cop_req_valid        (o_cop_req_valid[port]),
        .i_cop_req_ready        (i_cop_req_ready[port]),
        .o_cop_req_data         (o_cop_req_data[port]),
        .i_cop_rsp_valid        (i_cop_rsp_valid[port]),
        .o_cop_rsp_ready        (o_cop_rsp_ready[port]),
        .i_cop_rsp_data         (i_cop_rsp_data[port]),
        .o_cop_rollback_valid   (o_cop_rollback_valid[port]),
        .o_cop_rollback_distance(o_cop_rollback_distance[port]),
        .i_cop_rollback_valid   (i_cop_rollback_valid[port]),
        .i_cop_rollback_distance(i_cop_rollback_distance[port])
    );
  end

  // Error management unit
  // It counts covered-state reports by physical channel, so a fenced
  // channel's reports are dropped but the roles are not applied.
  store_e live_store_where;

  assign live_store_where = pri_report_live.store_double ? pri_report_live.store_where
      : chk_report_live.store_where;

  pml_emu u_emu (
      .i_clk                (i_clk),
      .i_rst_n              (late_rst_n),
      .i_split              (split),
      .i_rollback_valid     (rollback_valid),
      .i_rollback_distance  (rollback_distance),
      .i_escalate_valid     (escalate_valid),
      .i_escalate_cause     (escalate_cause),
      .i_escalate_signature (escalate_signature),
      .i_escalate_suspect   (escalate_suspect),
      .i_escalate_permanent (escalate_permanent),
      .i_safe_state         (safe_state),
      .i_cmp_state_valid    (cmp_state_valid),
      .i_cmp_output_valid   (cmp_output_valid),
      .i_cmp_groups         (cmp_groups),
      .i_tcm_valid          (tcm_report_valid),
      .i_tcm_double         (tcm_report_double),
      .i_tcm_addr           (tcm_report_addr),
      .i_tcm_syndrome       (tcm_report_syndrome),
      .i_tcm_check_single   (tcm_check_single),
      .i_link_valid         (|link_valid),
      .i_tree_fault         (tree_fault),
      .i_pri_store_valid    (pri_report_live.store_report),
      .i_chk_store_valid    (chk_report_live.store_report),
      .i_store_double       (pri_report_live.store_double | chk_report_live.store_double),
      .i_store_double_chk   (chk_report_live.store_double & ~pri_report_live.store_double),
      .i_store_where        (live_store_where),
      .i_pri_store_corrected(pri_report_live.store_corrected),
      .i_chk_store_corrected(chk_report_live.store_corrected),
      .i_held_corrected     (commit_corrected | replay_corrected | tcm_held_corrected),
      .i_link_corrected     (|link_rsp_corrected),
      .i_selftest_period    (selftest_period),
      .o_cmp_selftest_valid (cmp_selftest_valid),
      .o_cmp_selftest_tree  (cmp_selftest_tree),
      .o_cmp_selftest_group (cmp_selftest_group),
      .i_cmp_selftest_done  (cmp_selftest_done),
      .i_cmp_selftest_pass  (cmp_selftest_pass),
      .o_tcm_selftest_valid (tcm_selftest_valid),
      .o_tcm_selftest_flip  (tcm_selftest_flip),
      .i_tcm_selftest_done  (tcm_selftest_done),
      .i_tcm_selftest_pass  (tcm_selftest_pass),
      .o_count              (error_count),
      .i_count_clear        (count_clear),
      .i_log_index          (log_index),
      .i_log_read           (log_read),
      .o_log_entry          (log_entry),
      .o_log_signature      (log_signature),
      .o_log_fill           (log_fill),
      .o_log_head           (log_head),
      .o_log_unread         (log_unread),
      .o_log_lost           (log_lost),
      .o_event_rollback     (event_rollback),
      .o_event_escalate     (event_escalate),
      .o_event_latent       (event_latent)
  );

  // APB4 register block
  pml_regs #(
      .XLEN        (XLEN),
      .ISSUE       (ISSUE),
      .READ_PORTS  (READ_PORTS),
      .WINDOW      (WINDOW),
      .CSR_SLOTS   (CSR_SLOTS),
      .COP_PORTS   (COP_PORTS),
      .RETRY_LIMIT (RETRY_LIMIT),
      .SAFE_TIMEOUT(SAFE_TIMEOUT)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_psel           (i_apb_psel),
      .i_penable        (i_apb_penable),
      .i_pwrite         (i_apb_pwrite),
      .i_paddr          (i_apb_paddr),
      .i_pwdata         (i_apb_pwdata),
      .i_ready          (late_rst_n),
      .i_pstrb          (i_apb_pstrb),
      .o_pready         (regs_pready),
      .o_prdata         (o_apb_prdata),
      .o_pslverr        (regs_pslverr),
      .o_retry_limit    (retry_limit),
      .o_safe_timeout   (safe_timeout),
      .o_selftest_period(selftest_period),
      .o_scrub_interval (scrub_interval),
      .i_scrub_index    (lead_report.scrub_index),
      .i_scrub_sweeps   (lead_report.scrub_sweeps),
      .i_mode           (mode),
      .i_safe_state     (safe_state),
      .i_safe_request   (safe_request),
      .i_retry_count    (retry_count),
      .i_escalate_valid (escalate_valid),
      .i_escalate_cause (escalate_cause),
      .i_escalate_signature(escalate_signature),
      .i_escalate_suspect(escalate_suspect),
      .i_escalate_permanent(escalate_permanent),
      .i_count          (error_count),
      .o_count_clear    (count_clear),
      .o_log_index      (log_index),
      .o_log_read       (log_read),
      .i_log_entry      (log_entry),
      .i_log_signature  (log_signature),
      .i_log_fill       (log_fill),
      .i_log_head       (log_head),
      .i_log_unread     (log_unread),
      .i_log_lost       (log_lost),
      .i_event_rollback (event_rollback),
      .i_event_escalate (event_escalate),
      .i_event_latent   (event_latent),
      .o_irq            (o_irq)
  );

  // Unused inputs and outputs
  logic unused_inputs;
  assign unused_inputs = ^{
    link_up_unused,
    i_apb_pprot,
    check_report.restrobe,
    check_report.store_corrected,
    check_report.store_where,
    check_report.scrub_index,
    check_report.scrub_sweeps,
    lead_report.store_corrected,
    lead_report.store_where,
    pri_report_live,
    chk_report_live
  };

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(late_rst_n),
      .o_on   (checks_on)
  );

  a_reset_quiet :
  assert property (@(posedge i_clk) disable iff (!checks_on) late_rst_n === 1'b0 |-> o_pri_stall && o_chk_stall && !o_m_axi_awvalid
      && !o_m_axi_wvalid && !o_m_axi_arvalid && !o_pri_axi_awready && !o_pri_axi_wready
      && !o_pri_axi_arready && !o_pri_csr_wr_ready && !o_apb_pready && !o_m_axi_rready
      && !o_m_axi_bready && !o_irq_ready && !o_pri_rollback_valid && !o_chk_rollback_valid
      && !o_pri_restore_valid && !o_chk_restore_valid);
  a_no_broadcast_in_safe_state :
  assert property (@(posedge i_clk) disable iff (!rst_n || !checks_on)
      safe_state |-> !rollback_valid);
`endif

endmodule
