// Pumlumon-DCLS shared types

package pml_pkg;

  // Covered register files
  localparam int REG_COUNT = 32;
  localparam int REG_ADDR_W = 5;
  localparam int CSR_COUNT = 64;
  localparam int CSR_ADDR_W = 6;

  // Rollback distance and report ages
  // Ages can exceed the window before the coordinator range-checks them.
  localparam int DIST_W = 4;
  localparam int AGE_W = 5;

  // History depth of the coordinator's discarded-cycle map, N + 4 at most
  localparam int MAP_MAX = 16;

  // TCM read port
  localparam int TCM_DATA_W = 64;
  localparam int TCM_CHECK_W = 8;
  localparam int TCM_CODE_W = TCM_DATA_W + TCM_CHECK_W;
  localparam int TCM_ADDR_W = 16;
  localparam int TCM_POISON_W = 3;

  // AXI4 fields other than data
  localparam int AXI_ADDR_W = 32;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_SIZE_W = 3;
  localparam int AXI_BURST_W = 2;
  localparam int AXI_CACHE_W = 4;
  localparam int AXI_PROT_W = 3;
  localparam int AXI_QOS_W = 4;
  localparam int AXI_RESP_W = 2;

  // Interrupts and coprocessor links
  localparam int IRQ_ID_W = 8;
  localparam int COP_REQ_W = 64;
  localparam int COP_RSP_W = 64;

  // APB4 completer
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Comparator groups
  typedef enum logic [2:0] {
    GRP_STATE     = 3'd0,
    GRP_RF_WRITE  = 3'd1,
    GRP_CSR_WRITE = 3'd2,
    GRP_AXI       = 3'd3,
    GRP_TCM       = 3'd4,
    GRP_IRQ       = 3'd5,
    GRP_COP       = 3'd6,
    GRP_READ_ADDR = 3'd7
  } group_e;
  localparam int GROUP_COUNT = 8;

  // Comparator report ages, fixed by the compare pipeline
  localparam int CMP_AGE = 3;
  localparam int TCM_AGE = 2;

  // Comparator group widths of one channel's output bundle
  localparam int AXI_ADDR_CH_W = AXI_ID_W + AXI_ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W + 1
      + AXI_CACHE_W + AXI_PROT_W + AXI_QOS_W;

  function automatic int rf_write_group_w(input int issue, input int xlen);
    return issue * (1 + REG_ADDR_W + xlen);
  endfunction

  function automatic int csr_write_group_w(input int xlen);
    return 1 + CSR_ADDR_W + xlen;
  endfunction

  function automatic int axi_group_w(input int data_w);
    return 2 * (1 + AXI_ADDR_CH_W) + (1 + data_w + data_w / 8 + 1) + 2;
  endfunction

  localparam int TCM_GROUP_W = 1 + TCM_ADDR_W;
  localparam int IRQ_GROUP_W = 1;

  function automatic int cop_group_w(input int ports);
    return ports * (1 + COP_REQ_W + 1);
  endfunction

  function automatic int read_addr_group_w(input int read_ports);
    return read_ports * REG_ADDR_W + CSR_ADDR_W;
  endfunction

  // Error management widths
  localparam int RETRY_W = 4;
  localparam int TIMEOUT_W = 16;
  localparam int PERIOD_W = 16;
  localparam int ERROR_COUNT_W = 32;
  localparam int LOG_W = 96;
  localparam int LOG_DEPTH = 8;
  localparam int LOG_INDEX_W = $clog2(LOG_DEPTH);
  localparam int APB_STRB_W = APB_DATA_W / 8;

  // Error counters
  localparam int COUNT_CMP_STATE = 0;
  localparam int COUNT_CMP_OUTPUT = 1;
  localparam int COUNT_TCM_SINGLE = 2;
  localparam int COUNT_TCM_DOUBLE = 3;
  localparam int COUNT_LINK = 4;
  localparam int COUNT_ROLLBACK = 5;
  localparam int COUNT_ESCALATE = 6;
  localparam int COUNT_LATENT = 7;
  localparam int COUNT_SELFTEST = 8;
  localparam int COUNT_PRI_STORE = 9;
  localparam int COUNT_CHK_STORE = 10;
  localparam int COUNT_HELD = 11;
  localparam int COUNT_LINK_SINGLE = 12;
  localparam int COUNT_THIRD_STORE = 13;
  localparam int COUNT_PARITY = 14;
  localparam int COUNT_DEGRADE = 15;
  localparam int COUNT_ODD_PRI = 16;
  localparam int COUNT_ODD_CHK = 17;
  localparam int COUNT_ODD_THIRD = 18;
  localparam int COUNT_INDEX_COUNT = 19;
  localparam int COUNT_CLEAR_W = COUNT_INDEX_COUNT + 1;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CONTROL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_SAFE_TIMEOUT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_SELFTEST_PERIOD = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_INDEX = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_DATA0 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_DATA1 = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_DATA2 = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_DATA3 = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_BASE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_CLEAR = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_UNREAD = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_LOST = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_INTERVAL = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_PROGRESS = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_MORE_BASE = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_ESCALATION_SIGNATURE = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_DEGRADATION = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_VOTING_BASE = 12'h0B0;
  localparam logic [31:0] BLOCK_ID = 32'h504D_4C02;

  // Interrupt status bits
  localparam int IRQ_ROLLBACK = 0;
  localparam int IRQ_ESCALATE = 1;
  localparam int IRQ_LATENT = 2;
  localparam int IRQ_DEGRADE = 3;
  localparam int IRQ_COUNT = 4;

  // Escalation causes
  typedef enum logic [2:0] {
    ESC_NONE     = 3'd0,
    ESC_DISTANCE = 3'd1,
    ESC_RETRY    = 3'd2,
    ESC_OVERFLOW = 3'd3,
    ESC_RESET    = 3'd4,
    ESC_LINK     = 3'd5,
    ESC_DATA     = 3'd6,
    ESC_STORE    = 3'd7
  } escalate_e;

  // Single-error-correcting, double-error-detecting (72,64) code
  // Hsiao odd-weight columns: the 56 weight-three patterns, then the first
  // eight weight-five patterns in counting order. A single data error gives an
  // odd syndrome of weight three or five, a check-bit error a weight-one
  // syndrome, and any double error an even, non-zero one.
  function automatic logic [TCM_CHECK_W-1:0] secded_column(input int unsigned bit_index);
    logic [TCM_CHECK_W-1:0] column;
    int unsigned count;
    column = '0;
    count  = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned pattern = 0; pattern < (1 << TCM_CHECK_W); pattern++) begin
        if ($countones(pattern[TCM_CHECK_W-1:0]) == weight) begin
          if (count == bit_index) column = pattern[TCM_CHECK_W-1:0];
          count++;
        end
      end
    end
    return column;
  endfunction

  // Rows of the parity-check matrix: check bit j covers the data bits set in
  // row j. Fixed at elaboration, so that an encoder is eight masked parities.
  typedef logic [TCM_CHECK_W-1:0][TCM_DATA_W-1:0] secded_rows_t;

  function automatic secded_rows_t secded_rows();
    secded_rows_t                   rows;
    logic         [TCM_CHECK_W-1:0] column;
    rows = '0;
    for (int unsigned i = 0; i < TCM_DATA_W; i++) begin
      column = secded_column(i);
      for (int unsigned j = 0; j < TCM_CHECK_W; j++) rows[j][i] = column[j];
    end
    return rows;
  endfunction

  localparam secded_rows_t SECDED_ROWS = secded_rows();

  function automatic logic [TCM_CHECK_W-1:0] secded_check(input logic [TCM_DATA_W-1:0] data);
    logic [TCM_CHECK_W-1:0] check;
    for (int unsigned j = 0; j < TCM_CHECK_W; j++) check[j] = ^(data & SECDED_ROWS[j]);
    return check;
  endfunction

  // Extended Hamming code over a held field of any width
  // Data bit i sits at the i-th Hamming position that is not a power of two,
  // and the top check bit is the parity of the whole stored word.
  function automatic int ecc_check_w(input int width);
    int hamming;
    hamming = 0;
    for (int r = 11; r >= 1; r--) begin
      if ((1 << r) >= width + r + 1) hamming = r;
    end
    return hamming + 1;
  endfunction

  function automatic int unsigned ecc_position(input int unsigned bit_index);
    int unsigned position;
    position = 2;
    for (int unsigned count = 0; count <= bit_index; count++) begin
      position++;
      if ((position & (position - 1)) == 0) position++;
    end
    return position;
  endfunction

  // Check bits of covered stored state: the (72,64) code on 64-bit words, the
  // extended Hamming code on any other width
  function automatic int word_check_w(input int width);
    return (width == TCM_DATA_W) ? TCM_CHECK_W : ecc_check_w(width);
  endfunction

  // Valid bit and tag of a delayed-write or sparse-buffer entry, one codeword
  localparam int RF_TAG_W = 1 + REG_ADDR_W;
  localparam int RF_TAG_CODE_W = RF_TAG_W + ecc_check_w(RF_TAG_W);
  localparam int CSR_TAG_W = 1 + CSR_ADDR_W;
  localparam int CSR_TAG_CODE_W = CSR_TAG_W + ecc_check_w(CSR_TAG_W);

  // Slices of a snapshot, each one codeword
  localparam int SLICE_W = 64;

  function automatic int slice_count(input int state_w);
    return (state_w + SLICE_W - 1) / SLICE_W;
  endfunction

  function automatic int snapshot_check_w(input int state_w);
    int full_checks;
    int rest;
    full_checks = (state_w / SLICE_W) * word_check_w(SLICE_W);
    rest = state_w % SLICE_W;
    return (rest != 0) ? full_checks + word_check_w(rest) : full_checks;
  endfunction

  // Scrubber
  localparam int SCRUB_INTERVAL_W = 16;
  localparam int SCRUB_RESET_INTERVAL = 256;
  localparam int SCRUB_WORDS = REG_COUNT + CSR_COUNT;
  localparam int SCRUB_INDEX_W = $clog2(SCRUB_WORDS);
  localparam int SCRUB_SWEEP_W = 16;

  // Structures named by a stored-state log entry
  typedef enum logic [2:0] {
    STORE_RF_WORD  = 3'd0,
    STORE_RF_TAG   = 3'd1,
    STORE_CSR_WORD = 3'd2,
    STORE_CSR_TAG  = 3'd3,
    STORE_SCRUB    = 3'd4,
    STORE_SNAPSHOT = 3'd5
  } store_e;

  // Coprocessor response payload with its check bits
  localparam int COP_RSP_CODE_W = COP_RSP_W + ecc_check_w(COP_RSP_W);

  // Report signatures
  localparam int SIG_W = 24;
  localparam int SIG_LOCATION_W = 21;

  typedef enum logic [2:0] {
    SIG_NONE        = 3'd0,
    SIG_CMP         = 3'd1,
    SIG_PRI_STORE   = 3'd2,
    SIG_CHK_STORE   = 3'd3,
    SIG_TCM         = 3'd4,
    SIG_LINK        = 3'd5,
    SIG_THIRD_STORE = 3'd6,
    SIG_PARITY      = 3'd7
  } sig_source_e;

  // Covered-state structures of a signature, extending store_e
  typedef enum logic [3:0] {
    SIG_RF_WORD  = 4'd0,
    SIG_RF_TAG   = 4'd1,
    SIG_CSR_WORD = 4'd2,
    SIG_CSR_TAG  = 4'd3,
    SIG_SCRUB    = 4'd4,
    SIG_SNAPSHOT = 4'd5,
    SIG_RF_DATA  = 4'd6,
    SIG_CSR_DATA = 4'd7,
    SIG_RESTORE  = 4'd8
  } sig_store_e;

  typedef struct packed {
    sig_source_e               source;
    logic [SIG_LOCATION_W-1:0] location;
  } signature_t;

  // Suspect channel of an escalation
  typedef enum logic [2:0] {
    SUSPECT_NONE    = 3'd0,
    SUSPECT_PRI     = 3'd1,
    SUSPECT_CHK     = 3'd2,
    SUSPECT_THIRD   = 3'd3,
    SUSPECT_UNKNOWN = 3'd7
  } suspect_e;

  // Channels and roles
  // A channel's code is its index plus one, so that zero names none.
  localparam int CHANNELS_MAX = 3;
  typedef enum logic [1:0] {
    CHAN_NONE  = 2'd0,
    CHAN_PRI   = 2'd1,
    CHAN_CHK   = 2'd2,
    CHAN_THIRD = 2'd3
  } chan_e;

  localparam int SKEW_CODE_W = 2;
  localparam logic [SKEW_CODE_W-1:0] SKEW_FENCED = 2'd3;

  typedef struct packed {
    logic [CHANNELS_MAX-1:0] fenced;
    chan_e                   check;
    chan_e                   mid;
    chan_e                   lead;
    logic [CHANNELS_MAX-1:0] running;
  } roles_t;

  // Register layouts
  localparam int FIELD_W = 4;
  localparam int XLEN_FIELD_W = 8;
  localparam int LOG_FIELD_W = 8;
  localparam int CHANNEL_FIELD_W = 2;

  typedef struct packed {
    logic [CHANNEL_FIELD_W-1:0] reserved;
    logic [CHANNEL_FIELD_W-1:0] channels;
    logic [XLEN_FIELD_W-1:0]    xlen;
    logic [FIELD_W-1:0]         cop_ports;
    logic [FIELD_W-1:0]         read_ports;
    logic [FIELD_W-1:0]         issue;
    logic [FIELD_W-1:0]         csr_slots;
    logic [FIELD_W-1:0]         window;
  } config_reg_t;

  typedef struct packed {
    logic [26:0]        reserved;
    logic               degrade_enable;
    logic [RETRY_W-1:0] retry_limit;
  } control_reg_t;

  typedef struct packed {
    logic [4:0]         reserved_high;
    logic               permanent;
    suspect_e           suspect;
    roles_t             roles;
    escalate_e          cause;
    logic [RETRY_W-1:0] retry_count;
    logic               reserved_low;
    logic               degraded;
    logic               safe_request;
    logic               safe_state;
  } status_reg_t;

  typedef struct packed {
    logic [APB_DATA_W-2*LOG_FIELD_W-1:0] reserved;
    logic [LOG_FIELD_W-1:0]              head;
    logic [LOG_FIELD_W-1:0]              fill;
  } log_status_reg_t;

  // DEGRADATION, and LOG_DATA3 for the copied log entry
  typedef struct packed {
    logic [2:0] reserved;
    escalate_e  degrade_cause;
    chan_e      degrade_channel;
    signature_t signature;
  } record_reg_t;

  // Log entry, LOG_DATA2 down to LOG_DATA0
  typedef struct packed {
    logic [31:0]            stamp;
    logic [TCM_ADDR_W-1:0]  tcm_addr;
    logic [TCM_CHECK_W-1:0] tcm_syndrome;
    logic [GROUP_COUNT-1:0] cmp_groups;
    escalate_e              cause;
    logic                   escalate;
    logic [DIST_W-1:0]      distance;
    logic                   link;
    logic                   tcm_double;
    logic                   tcm;
    logic                   cmp_output;
    logic                   cmp_state;
    logic                   pri_store;
    logic                   chk_store;
    logic                   store_double;
    logic                   store_double_chk;
    store_e                 store_where;
    logic                   permanent;
    suspect_e               suspect;
    logic                   third_store;
    logic                   store_double_third;
    logic                   parity;
    chan_e                  odd_channel;
    logic                   fence;
    logic [1:0]             reserved;
  } log_entry_t;

  // Stored replay entries: 64-bit lanes, then the other fields, then check bits
  localparam int R_FIELDS_W = AXI_ID_W + AXI_RESP_W + 1;
  localparam int B_FIELDS_W = AXI_ID_W + AXI_RESP_W;

  function automatic int held_word_w(input int lanes, input int fields_w);
    return lanes * TCM_CODE_W + fields_w + ecc_check_w(fields_w);
  endfunction

  function automatic int r_word_w(input int data_w);
    return held_word_w(data_w / TCM_DATA_W, R_FIELDS_W);
  endfunction

  localparam int B_WORD_W = held_word_w(0, B_FIELDS_W);
  localparam int IRQ_WORD_W = held_word_w(0, IRQ_ID_W);

  // Primary inputs that the skew line repeats to the checker
  // Presented entries travel as stored codewords, which the checker decodes.
  // The TCM word goes as its codeword, a held flag and the poison copies.
  function automatic int skew_w(input int data_w, input int ports);
    return 1 + 3 + (1 + B_WORD_W) + (1 + r_word_w(data_w)) + (TCM_CODE_W + 1 + TCM_POISON_W) +
        (1 + IRQ_WORD_W) + ports * (2 + COP_RSP_CODE_W);
  endfunction

  // Delay-stage parity check points, numbered as a parity signature names them
  typedef enum logic [2:0] {
    PARITY_TAP1  = 3'd0,
    PARITY_TAP2  = 3'd1,
    PARITY_LEAD  = 3'd2,
    PARITY_MID   = 3'd3,
    PARITY_CHECK = 3'd4
  } parity_point_e;

  // Comparator operands that carry parity: lead, mid and check
  localparam int PARITY_OPERANDS = 3;

endpackage
