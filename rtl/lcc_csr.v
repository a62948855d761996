module lcc_csr #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096,
    parameter MP_EN     = 1,
    parameter TRIM_EN   = 1
) (
    clk,
    rst,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    init_done,
    lead_ns,
    rtt_horizon,
    profile_select,
    profile_buffer0,
    profile_buffer1,
    class_weights,
    cmd_valid,
    cmd_ready,
    cmd_op,
    cmd_conn,
    cmd_class,
    cmd_done,
    cmd_refused,
    cmd_read_data,
    count_increment,
    path_timeout_count
);

  `include "lcc_defs.vh"

  localparam ADDR_WIDTH = 12;
  localparam DATA_WIDTH = 32;
  localparam STRB_WIDTH = DATA_WIDTH / 8;
  localparam WORD_ADDR_WIDTH = ADDR_WIDTH - 2;
  localparam PROT_WIDTH = 3;
  localparam RESP_WIDTH = 2;
  localparam LEAD_WIDTH = 16;
  localparam CONN_DATA_WIDTH = CONN_DATA_WORDS * DATA_WIDTH;
  localparam CONN_DATA_INDEX_WIDTH = 4;
  localparam PROFILE_INDEX_WIDTH = 4;
  localparam COUNTER_WIDTH = 32;
  localparam DRAIN_WIDTH = 7;
  localparam OP_WIDTH = 2;

  localparam [RESP_WIDTH-1:0] RESP_OKAY = 2'b00;
  localparam [RESP_WIDTH-1:0] RESP_SLVERR = 2'b10;

  // register offsets
  localparam [ADDR_WIDTH-1:0] ADDRESS_ID = 12'h000;
  localparam [ADDR_WIDTH-1:0] ADDRESS_CONFIG = 12'h004;
  localparam [ADDR_WIDTH-1:0] ADDRESS_STATUS = 12'h008;
  localparam [ADDR_WIDTH-1:0] ADDRESS_LEAD = 12'h010;
  localparam [ADDR_WIDTH-1:0] ADDRESS_RTT_HORIZON = 12'h014;
  localparam [ADDR_WIDTH-1:0] ADDRESS_CMD_CONN = 12'h020;
  localparam [ADDR_WIDTH-1:0] ADDRESS_CMD_CTRL = 12'h024;
  localparam [ADDR_WIDTH-1:0] ADDRESS_CMD_STATUS = 12'h028;
  localparam [ADDR_WIDTH-1:0] ADDRESS_CONN_DATA = 12'h040;
  localparam [ADDR_WIDTH-1:0] ADDRESS_APPLY = 12'h080;
  localparam [ADDR_WIDTH-1:0] ADDRESS_STAGING = 12'h100;
  localparam [ADDR_WIDTH-1:0] ADDRESS_ACTIVE = 12'h200;
  localparam [ADDR_WIDTH-1:0] ADDRESS_COUNTER = 12'h400;

  // profile register words
  localparam [PROFILE_INDEX_WIDTH-1:0] WORD_CWND_MIN = 4'd0;
  localparam [PROFILE_INDEX_WIDTH-1:0] WORD_CWND_MAX = 4'd1;
  localparam [PROFILE_INDEX_WIDTH-1:0] WORD_CWND_INIT = 4'd2;
  localparam [PROFILE_INDEX_WIDTH-1:0] WORD_AI_STEP = 4'd3;
  localparam [PROFILE_INDEX_WIDTH-1:0] WORD_RTT_FLOOR = 4'd4;
  localparam [PROFILE_INDEX_WIDTH-1:0] WORD_RTT_TARGET = 4'd5;
  localparam [PROFILE_INDEX_WIDTH-1:0] WORD_FILTER = 4'd6;
  localparam [PROFILE_INDEX_WIDTH-1:0] WORD_DECREASE = 4'd7;
  localparam [PROFILE_INDEX_WIDTH-1:0] WORD_GAIN = 4'd8;
  localparam [PROFILE_INDEX_WIDTH-1:0] WORD_MIN_WINDOW = 4'd9;
  localparam [PROFILE_INDEX_WIDTH-1:0] WORD_PACE_MIN = 4'd10;
  localparam [PROFILE_INDEX_WIDTH-1:0] WORD_PACE_MAX = 4'd11;
  localparam [PROFILE_INDEX_WIDTH-1:0] WORD_SCHED = 4'd12;
  localparam [PROFILE_INDEX_WIDTH-1:0] WORD_PATH = 4'd13;
  localparam [PROFILE_INDEX_WIDTH-1:0] WORD_RTO = 4'd14;
  localparam [PROFILE_INDEX_WIDTH-1:0] WORD_RTO_MAX = 4'd15;

  // profile field widths
  localparam AI_STEP_WIDTH = PROFILE_RTT_FLOOR_LSB - PROFILE_AI_STEP_LSB;
  localparam PENDING_LIMIT_WIDTH = PROFILE_SCORE_INIT_LSB - PROFILE_PENDING_LIMIT_LSB;

  // register field positions
  localparam FILTER_ECN_SHIFT_LSB = 4;
  localparam FILTER_OUTLIER_LSB = 8;
  localparam DECREASE_TRIM_MD_LSB = 8;
  localparam GAIN_E_LSB = 16;
  localparam SCHED_PATH_COUNT_LSB = 8;
  localparam SCHED_PENDING_LIMIT_LSB = 16;
  localparam PATH_ACK_STEP_LSB = 4;
  localparam PATH_ECN_PENALTY_LSB = 8;
  localparam PATH_TRIM_PENALTY_LSB = 12;
  localparam PATH_BAD_LIMIT_LSB = 16;
  localparam RTO_MULTIPLE_LSB = 16;
  localparam RTO_BACKOFF_MAX_LSB = 20;
  localparam CMD_CONN_CLASS_LSB = 16;
  localparam CONFIG_PATHS_LSB = 8;
  localparam CONFIG_MP_EN_BIT = 16;
  localparam CONFIG_TRIM_EN_BIT = 17;
  localparam CONFIG_REQ_LSB = 24;
  localparam STATUS_INIT_DONE_BIT = 0;
  localparam STATUS_CMD_BUSY_BIT = 1;
  localparam STATUS_APPLY_BUSY_BIT = 2;
  localparam STATUS_APPLY_REFUSED_BIT = 3;
  localparam CMD_STATUS_BUSY_BIT = 0;
  localparam CMD_STATUS_DONE_BIT = 1;
  localparam CMD_STATUS_REFUSED_BIT = 2;
  localparam ACTIVE_CLASS_LSB = PROFILE_INDEX_WIDTH;
  localparam COUNTER_INDEX_WIDTH = $clog2(NUM_COUNTERS);
  localparam COUNTER_SLOTS = 1 << COUNTER_INDEX_WIDTH;
  localparam COUNTER_BLOCK_LSB = 8;
  localparam DECODE_WIDTH = 5;
  localparam DECODE_MAPPED = 0;
  localparam DECODE_CONN_DATA = 1;
  localparam DECODE_STAGING = 2;
  localparam DECODE_ACTIVE = 3;
  localparam DECODE_COUNTER = 4;

  localparam [DATA_WIDTH-1:0] ID_VALUE = 32'h4C43_0100;
  localparam [DATA_WIDTH-1:0] CONFIG_VALUE = (($clog2(
      NUM_REQ
  ) % 32) << CONFIG_REQ_LSB) | ((TRIM_EN != 0 ? 1 : 0) << CONFIG_TRIM_EN_BIT) |
      ((MP_EN != 0 ? 1 : 0) << CONFIG_MP_EN_BIT) | ((NUM_PATHS % 32) << CONFIG_PATHS_LSB) | ($clog2(
      NUM_CONN
  ) % 32);

  // register reset values
  localparam [LEAD_WIDTH-1:0] LEAD_RESET = 16'd256;
  localparam [RTT_WIDTH-1:0] RTT_HORIZON_RESET = 20'd500000;
  localparam integer PATH_COUNT_BOUND = (MP_EN != 0) ? NUM_PATHS : 1;
  localparam [PATH_COUNT_WIDTH-1:0] PATH_COUNT_LIMIT = PATH_COUNT_BOUND[PATH_COUNT_WIDTH-1:0];
  localparam [PROFILE_WIDTH-1:0] PROFILE_RESET =
      ({{(PROFILE_WIDTH - CWND_WIDTH) {1'b0}}, 22'd9216} << PROFILE_CWND_MIN_LSB)
      | ({{(PROFILE_WIDTH - CWND_WIDTH) {1'b0}}, 22'd4194303} << PROFILE_CWND_MAX_LSB)
      | ({{(PROFILE_WIDTH - CWND_WIDTH) {1'b0}}, 22'd65536} << PROFILE_CWND_INIT_LSB)
      | ({{(PROFILE_WIDTH - AI_STEP_WIDTH) {1'b0}}, 16'd4096} << PROFILE_AI_STEP_LSB)
      | ({{(PROFILE_WIDTH - RTT_WIDTH) {1'b0}}, 20'd1000} << PROFILE_RTT_FLOOR_LSB)
      | ({{(PROFILE_WIDTH - RTT_WIDTH) {1'b0}}, 20'd12000} << PROFILE_RTT_TARGET_LSB)
      | ({{(PROFILE_WIDTH - SHIFT_WIDTH) {1'b0}}, 3'd3} << PROFILE_SRTT_SHIFT_LSB)
      | ({{(PROFILE_WIDTH - SHIFT_WIDTH) {1'b0}}, 3'd4} << PROFILE_ECN_SHIFT_LSB)
      | ({{(PROFILE_WIDTH - MULTIPLE_WIDTH) {1'b0}}, 4'd8} << PROFILE_OUTLIER_LSB)
      | ({{(PROFILE_WIDTH - FACTOR_WIDTH) {1'b0}}, 8'd128} << PROFILE_MD_MAX_LSB)
      | ({{(PROFILE_WIDTH - FACTOR_WIDTH) {1'b0}}, 8'd64} << PROFILE_TRIM_MD_LSB)
      | ({{(PROFILE_WIDTH - GAIN_WIDTH) {1'b0}}, 16'd262} << PROFILE_GAIN_D_LSB)
      | ({{(PROFILE_WIDTH - GAIN_WIDTH) {1'b0}}, 16'd32768} << PROFILE_GAIN_E_LSB)
      | ({{(PROFILE_WIDTH - WINDOW_TIME_WIDTH) {1'b0}}, 16'd9766} << PROFILE_MIN_WINDOW_LSB)
      | ({{(PROFILE_WIDTH - PACE_WIDTH) {1'b0}}, 32'd328} << PROFILE_PACE_MIN_LSB)
      | ({{(PROFILE_WIDTH - PACE_WIDTH) {1'b0}}, 32'd6553600} << PROFILE_PACE_MAX_LSB)
      | ({{(PROFILE_WIDTH - WEIGHT_WIDTH) {1'b0}}, 8'd1} << PROFILE_WEIGHT_LSB)
      | ({{(PROFILE_WIDTH - PATH_COUNT_WIDTH) {1'b0}}, PATH_COUNT_LIMIT} << PROFILE_PATH_COUNT_LSB)
      | ({{(PROFILE_WIDTH - PENDING_LIMIT_WIDTH) {1'b0}}, 12'd64} << PROFILE_PENDING_LIMIT_LSB)
      | ({{(PROFILE_WIDTH - SCORE_WIDTH) {1'b0}}, 4'd8} << PROFILE_SCORE_INIT_LSB)
      | ({{(PROFILE_WIDTH - SCORE_WIDTH) {1'b0}}, 4'd1} << PROFILE_ACK_STEP_LSB)
      | ({{(PROFILE_WIDTH - SCORE_WIDTH) {1'b0}}, 4'd2} << PROFILE_ECN_PENALTY_LSB)
      | ({{(PROFILE_WIDTH - SCORE_WIDTH) {1'b0}}, 4'd4} << PROFILE_TRIM_PENALTY_LSB)
      | ({{(PROFILE_WIDTH - BAD_COUNT_WIDTH) {1'b0}}, 3'd3} << PROFILE_BAD_LIMIT_LSB)
      | ({{(PROFILE_WIDTH - RTO_WIDTH) {1'b0}}, 16'd977} << PROFILE_RTO_MIN_LSB)
      | ({{(PROFILE_WIDTH - MULTIPLE_WIDTH) {1'b0}}, 4'd4} << PROFILE_RTO_MULTIPLE_LSB)
      | ({{(PROFILE_WIDTH - BACKOFF_WIDTH) {1'b0}}, 3'd6} << PROFILE_BACKOFF_MAX_LSB)
      | ({{(PROFILE_WIDTH - RTO_WIDTH) {1'b0}}, 16'd65535} << PROFILE_RTO_MAX_LSB);

  localparam [COUNTER_WIDTH-1:0] COUNTER_MAX = {COUNTER_WIDTH{1'b1}};
  localparam [DRAIN_WIDTH-1:0] DRAIN_START = APPLY_DRAIN_CYCLES;
  localparam [DRAIN_WIDTH-1:0] DRAIN_ONE = 1;
  localparam integer CONN_BOUND = NUM_CONN;
  localparam [CONN_FIELD_WIDTH:0] CONN_LIMIT = CONN_BOUND[CONN_FIELD_WIDTH:0];

  input wire clk;
  input wire rst;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [ADDR_WIDTH-1:0] s_axil_awaddr;
  input wire [PROT_WIDTH-1:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [DATA_WIDTH-1:0] s_axil_wdata;
  input wire [STRB_WIDTH-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [RESP_WIDTH-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [ADDR_WIDTH-1:0] s_axil_araddr;
  input wire [PROT_WIDTH-1:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [DATA_WIDTH-1:0] s_axil_rdata;
  output wire [RESP_WIDTH-1:0] s_axil_rresp;
  input wire init_done;
  output wire [LEAD_WIDTH-1:0] lead_ns;
  output wire [RTT_WIDTH-1:0] rtt_horizon;
  output wire [NUM_CLASSES-1:0] profile_select;
  output wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer0;
  output wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer1;
  output wire [NUM_CLASSES*WEIGHT_WIDTH-1:0] class_weights;
  output wire cmd_valid;
  input wire cmd_ready;
  output wire [OP_WIDTH-1:0] cmd_op;
  output wire [CONN_FIELD_WIDTH-1:0] cmd_conn;
  output wire [CLASS_WIDTH-1:0] cmd_class;
  input wire cmd_done;
  input wire cmd_refused;
  input wire [CONN_DATA_WIDTH-1:0] cmd_read_data;
  input wire [NUM_COUNTERS-1:0] count_increment;
  input wire [PATH_COUNT_WIDTH-1:0] path_timeout_count;

  // readback of one profile register word
  function automatic [DATA_WIDTH-1:0] profile_word;
    input [PROFILE_WIDTH-1:0] profile;
    input [PROFILE_INDEX_WIDTH-1:0] index;
    begin
      profile_word = {DATA_WIDTH{1'b0}};
      case (index)
        WORD_CWND_MIN: profile_word[CWND_WIDTH-1:0] = profile[PROFILE_CWND_MIN_LSB+:CWND_WIDTH];
        WORD_CWND_MAX: profile_word[CWND_WIDTH-1:0] = profile[PROFILE_CWND_MAX_LSB+:CWND_WIDTH];
        WORD_CWND_INIT: profile_word[CWND_WIDTH-1:0] = profile[PROFILE_CWND_INIT_LSB+:CWND_WIDTH];
        WORD_AI_STEP: profile_word[AI_STEP_WIDTH-1:0] = profile[PROFILE_AI_STEP_LSB+:AI_STEP_WIDTH];
        WORD_RTT_FLOOR: profile_word[RTT_WIDTH-1:0] = profile[PROFILE_RTT_FLOOR_LSB+:RTT_WIDTH];
        WORD_RTT_TARGET: profile_word[RTT_WIDTH-1:0] = profile[PROFILE_RTT_TARGET_LSB+:RTT_WIDTH];
        WORD_FILTER: begin
          profile_word[SHIFT_WIDTH-1:0] = profile[PROFILE_SRTT_SHIFT_LSB+:SHIFT_WIDTH];
          profile_word[FILTER_ECN_SHIFT_LSB+:SHIFT_WIDTH] =
              profile[PROFILE_ECN_SHIFT_LSB+:SHIFT_WIDTH];
          profile_word[FILTER_OUTLIER_LSB+:MULTIPLE_WIDTH] =
              profile[PROFILE_OUTLIER_LSB+:MULTIPLE_WIDTH];
        end
        WORD_DECREASE: begin
          profile_word[FACTOR_WIDTH-1:0] = profile[PROFILE_MD_MAX_LSB+:FACTOR_WIDTH];
          profile_word[DECREASE_TRIM_MD_LSB+:FACTOR_WIDTH] =
              profile[PROFILE_TRIM_MD_LSB+:FACTOR_WIDTH];
        end
        WORD_GAIN: begin
          profile_word[GAIN_WIDTH-1:0] = profile[PROFILE_GAIN_D_LSB+:GAIN_WIDTH];
          profile_word[GAIN_E_LSB+:GAIN_WIDTH] = profile[PROFILE_GAIN_E_LSB+:GAIN_WIDTH];
        end
        WORD_MIN_WINDOW:
        profile_word[WINDOW_TIME_WIDTH-1:0] = profile[PROFILE_MIN_WINDOW_LSB+:WINDOW_TIME_WIDTH];
        WORD_PACE_MIN: profile_word = profile[PROFILE_PACE_MIN_LSB+:PACE_WIDTH];
        WORD_PACE_MAX: profile_word = profile[PROFILE_PACE_MAX_LSB+:PACE_WIDTH];
        WORD_SCHED: begin
          profile_word[WEIGHT_WIDTH-1:0] = profile[PROFILE_WEIGHT_LSB+:WEIGHT_WIDTH];
          profile_word[SCHED_PATH_COUNT_LSB+:PATH_COUNT_WIDTH] =
              profile[PROFILE_PATH_COUNT_LSB+:PATH_COUNT_WIDTH];
          profile_word[SCHED_PENDING_LIMIT_LSB+:PENDING_LIMIT_WIDTH] =
              profile[PROFILE_PENDING_LIMIT_LSB+:PENDING_LIMIT_WIDTH];
        end
        WORD_PATH: begin
          profile_word[SCORE_WIDTH-1:0] = profile[PROFILE_SCORE_INIT_LSB+:SCORE_WIDTH];
          profile_word[PATH_ACK_STEP_LSB+:SCORE_WIDTH] = profile[PROFILE_ACK_STEP_LSB+:SCORE_WIDTH];
          profile_word[PATH_ECN_PENALTY_LSB+:SCORE_WIDTH] =
              profile[PROFILE_ECN_PENALTY_LSB+:SCORE_WIDTH];
          profile_word[PATH_TRIM_PENALTY_LSB+:SCORE_WIDTH] =
              profile[PROFILE_TRIM_PENALTY_LSB+:SCORE_WIDTH];
          profile_word[PATH_BAD_LIMIT_LSB+:BAD_COUNT_WIDTH] =
              profile[PROFILE_BAD_LIMIT_LSB+:BAD_COUNT_WIDTH];
        end
        WORD_RTO: begin
          profile_word[RTO_WIDTH-1:0] = profile[PROFILE_RTO_MIN_LSB+:RTO_WIDTH];
          profile_word[RTO_MULTIPLE_LSB+:MULTIPLE_WIDTH] =
              profile[PROFILE_RTO_MULTIPLE_LSB+:MULTIPLE_WIDTH];
          profile_word[RTO_BACKOFF_MAX_LSB+:BACKOFF_WIDTH] =
              profile[PROFILE_BACKOFF_MAX_LSB+:BACKOFF_WIDTH];
        end
        WORD_RTO_MAX: profile_word[RTO_WIDTH-1:0] = profile[PROFILE_RTO_MAX_LSB+:RTO_WIDTH];
        default: profile_word = {DATA_WIDTH{1'b0}};
      endcase
    end
  endfunction

  // profile with one register word replaced
  function automatic [PROFILE_WIDTH-1:0] profile_with_word;
    input [PROFILE_WIDTH-1:0] profile;
    input [PROFILE_INDEX_WIDTH-1:0] index;
    input [DATA_WIDTH-1:0] word;
    begin
      profile_with_word = profile;
      case (index)
        WORD_CWND_MIN: profile_with_word[PROFILE_CWND_MIN_LSB+:CWND_WIDTH] = word[CWND_WIDTH-1:0];
        WORD_CWND_MAX: profile_with_word[PROFILE_CWND_MAX_LSB+:CWND_WIDTH] = word[CWND_WIDTH-1:0];
        WORD_CWND_INIT: profile_with_word[PROFILE_CWND_INIT_LSB+:CWND_WIDTH] = word[CWND_WIDTH-1:0];
        WORD_AI_STEP:
        profile_with_word[PROFILE_AI_STEP_LSB+:AI_STEP_WIDTH] = word[AI_STEP_WIDTH-1:0];
        WORD_RTT_FLOOR: profile_with_word[PROFILE_RTT_FLOOR_LSB+:RTT_WIDTH] = word[RTT_WIDTH-1:0];
        WORD_RTT_TARGET: profile_with_word[PROFILE_RTT_TARGET_LSB+:RTT_WIDTH] = word[RTT_WIDTH-1:0];
        WORD_FILTER: begin
          profile_with_word[PROFILE_SRTT_SHIFT_LSB+:SHIFT_WIDTH] = word[SHIFT_WIDTH-1:0];
          profile_with_word[PROFILE_ECN_SHIFT_LSB+:SHIFT_WIDTH] =
              word[FILTER_ECN_SHIFT_LSB+:SHIFT_WIDTH];
          profile_with_word[PROFILE_OUTLIER_LSB+:MULTIPLE_WIDTH] =
              word[FILTER_OUTLIER_LSB+:MULTIPLE_WIDTH];
        end
        WORD_DECREASE: begin
          profile_with_word[PROFILE_MD_MAX_LSB+:FACTOR_WIDTH] = word[FACTOR_WIDTH-1:0];
          profile_with_word[PROFILE_TRIM_MD_LSB+:FACTOR_WIDTH] =
              word[DECREASE_TRIM_MD_LSB+:FACTOR_WIDTH];
        end
        WORD_GAIN: begin
          profile_with_word[PROFILE_GAIN_D_LSB+:GAIN_WIDTH] = word[GAIN_WIDTH-1:0];
          profile_with_word[PROFILE_GAIN_E_LSB+:GAIN_WIDTH] = word[GAIN_E_LSB+:GAIN_WIDTH];
        end
        WORD_MIN_WINDOW:
        profile_with_word[PROFILE_MIN_WINDOW_LSB+:WINDOW_TIME_WIDTH] = word[WINDOW_TIME_WIDTH-1:0];
        WORD_PACE_MIN: profile_with_word[PROFILE_PACE_MIN_LSB+:PACE_WIDTH] = word;
        WORD_PACE_MAX: profile_with_word[PROFILE_PACE_MAX_LSB+:PACE_WIDTH] = word;
        WORD_SCHED: begin
          profile_with_word[PROFILE_WEIGHT_LSB+:WEIGHT_WIDTH] = word[WEIGHT_WIDTH-1:0];
          profile_with_word[PROFILE_PATH_COUNT_LSB+:PATH_COUNT_WIDTH] =
              word[SCHED_PATH_COUNT_LSB+:PATH_COUNT_WIDTH];
          profile_with_word[PROFILE_PENDING_LIMIT_LSB+:PENDING_LIMIT_WIDTH] =
              word[SCHED_PENDING_LIMIT_LSB+:PENDING_LIMIT_WIDTH];
        end
        WORD_PATH: begin
          profile_with_word[PROFILE_SCORE_INIT_LSB+:SCORE_WIDTH] = word[SCORE_WIDTH-1:0];
          profile_with_word[PROFILE_ACK_STEP_LSB+:SCORE_WIDTH] = word[PATH_ACK_STEP_LSB+:SCORE_WIDTH];
          profile_with_word[PROFILE_ECN_PENALTY_LSB+:SCORE_WIDTH] =
              word[PATH_ECN_PENALTY_LSB+:SCORE_WIDTH];
          profile_with_word[PROFILE_TRIM_PENALTY_LSB+:SCORE_WIDTH] =
              word[PATH_TRIM_PENALTY_LSB+:SCORE_WIDTH];
          profile_with_word[PROFILE_BAD_LIMIT_LSB+:BAD_COUNT_WIDTH] =
              word[PATH_BAD_LIMIT_LSB+:BAD_COUNT_WIDTH];
        end
        WORD_RTO: begin
          profile_with_word[PROFILE_RTO_MIN_LSB+:RTO_WIDTH] = word[RTO_WIDTH-1:0];
          profile_with_word[PROFILE_RTO_MULTIPLE_LSB+:MULTIPLE_WIDTH] =
              word[RTO_MULTIPLE_LSB+:MULTIPLE_WIDTH];
          profile_with_word[PROFILE_BACKOFF_MAX_LSB+:BACKOFF_WIDTH] =
              word[RTO_BACKOFF_MAX_LSB+:BACKOFF_WIDTH];
        end
        WORD_RTO_MAX: profile_with_word[PROFILE_RTO_MAX_LSB+:RTO_WIDTH] = word[RTO_WIDTH-1:0];
        default: profile_with_word = profile;
      endcase
    end
  endfunction

  // address decode of a word address
  function automatic [DECODE_WIDTH-1:0] word_decode;
    input [WORD_ADDR_WIDTH-1:0] word;
    reg single;
    reg conn_data;
    reg staging;
    reg active;
    reg counter;
    begin
      case (word)
        ADDRESS_ID[ADDR_WIDTH-1:2], ADDRESS_CONFIG[ADDR_WIDTH-1:2], ADDRESS_STATUS[ADDR_WIDTH-1:2],
            ADDRESS_LEAD[ADDR_WIDTH-1:2], ADDRESS_RTT_HORIZON[ADDR_WIDTH-1:2],
            ADDRESS_CMD_CONN[ADDR_WIDTH-1:2], ADDRESS_CMD_CTRL[ADDR_WIDTH-1:2],
            ADDRESS_CMD_STATUS[ADDR_WIDTH-1:2], ADDRESS_APPLY[ADDR_WIDTH-1:2]:
        single = 1'b1;
        default: single = 1'b0;
      endcase
      conn_data = word[WORD_ADDR_WIDTH-1:CONN_DATA_INDEX_WIDTH]
          == ADDRESS_CONN_DATA[ADDR_WIDTH-1:CONN_DATA_INDEX_WIDTH+2]
          && {1'b0, word[CONN_DATA_INDEX_WIDTH-1:0]} < CONN_DATA_WORDS;
      staging = word[WORD_ADDR_WIDTH-1:PROFILE_INDEX_WIDTH]
          == ADDRESS_STAGING[ADDR_WIDTH-1:PROFILE_INDEX_WIDTH+2]
          && {1'b0, word[PROFILE_INDEX_WIDTH-1:0]} < PROFILE_WORDS;
      active = word[WORD_ADDR_WIDTH-1:ACTIVE_CLASS_LSB+CLASS_WIDTH]
          == ADDRESS_ACTIVE[ADDR_WIDTH-1:ACTIVE_CLASS_LSB+CLASS_WIDTH+2]
          && {1'b0, word[PROFILE_INDEX_WIDTH-1:0]} < PROFILE_WORDS;
      counter = word[WORD_ADDR_WIDTH-1:COUNTER_BLOCK_LSB] == ADDRESS_COUNTER[ADDR_WIDTH-1:COUNTER_BLOCK_LSB+2]
          && word[COUNTER_BLOCK_LSB-1:0] < NUM_COUNTERS;
      word_decode[DECODE_MAPPED] = single || conn_data || staging || active || counter;
      word_decode[DECODE_CONN_DATA] = conn_data;
      word_decode[DECODE_STAGING] = staging;
      word_decode[DECODE_ACTIVE] = active;
      word_decode[DECODE_COUNTER] = counter;
    end
  endfunction

  // byte strobes applied to a register word
  function automatic [DATA_WIDTH-1:0] strobe_merge;
    input [DATA_WIDTH-1:0] current;
    input [DATA_WIDTH-1:0] data;
    input [STRB_WIDTH-1:0] strobe;
    integer byte_index;
    begin
      strobe_merge = current;
      for (byte_index = 0; byte_index < STRB_WIDTH; byte_index = byte_index + 1) begin
        if (strobe[byte_index]) begin
          strobe_merge[8*byte_index+:8] = data[8*byte_index+:8];
        end
      end
    end
  endfunction

  // write channel state
  reg write_address_ready_reg;
  reg [WORD_ADDR_WIDTH-1:0] write_word_reg;
  reg write_data_ready_reg;
  reg [DATA_WIDTH-1:0] write_data_reg;
  reg [STRB_WIDTH-1:0] write_strobe_reg;
  reg write_stage_reg;
  reg [RESP_WIDTH-1:0] write_resp_reg;
  reg bvalid_reg;
  reg [RESP_WIDTH-1:0] bresp_reg;

  // read channel state
  reg read_address_ready_reg;
  reg [WORD_ADDR_WIDTH-1:0] read_word_reg;
  reg rvalid_reg;
  reg [DATA_WIDTH-1:0] rdata_reg;
  reg [RESP_WIDTH-1:0] rresp_reg;

  // registers
  reg [LEAD_WIDTH-1:0] lead_reg;
  reg [RTT_WIDTH-1:0] rtt_horizon_reg;
  reg [CONN_FIELD_WIDTH-1:0] cmd_conn_field_reg;
  reg [CLASS_WIDTH-1:0] cmd_class_field_reg;
  reg [PROFILE_WIDTH-1:0] staging_reg;
  reg [CONN_DATA_WIDTH-1:0] conn_data_reg;

  // command state
  reg cmd_busy_reg;
  reg cmd_done_flag_reg;
  reg cmd_refused_flag_reg;
  reg cmd_valid_reg;
  reg [OP_WIDTH-1:0] cmd_op_reg;
  reg [CONN_FIELD_WIDTH-1:0] cmd_conn_reg;
  reg [CLASS_WIDTH-1:0] cmd_class_reg;
  reg cmd_refusal_pulse_reg;
  reg cmd_refusal_pending_reg;

  // apply state
  reg apply_request_reg;
  reg [CLASS_WIDTH-1:0] apply_class_reg;
  reg [DRAIN_WIDTH-1:0] apply_drain_reg;
  reg apply_refused_flag_reg;
  reg apply_refusal_pulse_reg;
  reg [NUM_CLASSES-1:0] profile_select_reg;
  reg [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer0_reg;
  reg [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer1_reg;

  wire [NUM_COUNTERS*COUNTER_WIDTH-1:0] counter_values;
  wire [COUNTER_SLOTS*COUNTER_WIDTH-1:0] counter_space;
  wire [NUM_COUNTERS-1:0] counter_clear;
  wire [NUM_COUNTERS-1:0] internal_increment;
  wire [NUM_CLASSES*PROFILE_WIDTH-1:0] active_profiles;

  // write decode
  wire [DECODE_WIDTH-1:0] write_decode = word_decode(write_word_reg);
  wire [PROFILE_INDEX_WIDTH-1:0] write_profile_index = write_word_reg[PROFILE_INDEX_WIDTH-1:0];
  wire write_commit = !write_address_ready_reg && !write_data_ready_reg && !write_stage_reg
      && !bvalid_reg;
  wire write_lead = write_word_reg == ADDRESS_LEAD[ADDR_WIDTH-1:2];
  wire write_rtt_horizon = write_word_reg == ADDRESS_RTT_HORIZON[ADDR_WIDTH-1:2];
  wire write_cmd_conn = write_word_reg == ADDRESS_CMD_CONN[ADDR_WIDTH-1:2];
  wire write_cmd_ctrl = write_word_reg == ADDRESS_CMD_CTRL[ADDR_WIDTH-1:2];
  wire write_apply = write_word_reg == ADDRESS_APPLY[ADDR_WIDTH-1:2];
  wire write_staging = write_decode[DECODE_STAGING];
  wire write_counter = write_decode[DECODE_COUNTER];
  reg [DATA_WIDTH-1:0] write_current_word;
  wire [DATA_WIDTH-1:0] write_register_word = strobe_merge(
      write_current_word, write_data_reg, write_strobe_reg
  );

  // command start and refusal
  wire [OP_WIDTH-1:0] write_op = write_data_reg[OP_WIDTH-1:0];
  wire conn_in_range = {1'b0, cmd_conn_field_reg} < CONN_LIMIT;
  wire cmd_write = write_commit && write_cmd_ctrl;
  wire cmd_start = cmd_write && !cmd_busy_reg && init_done && write_op != CMD_NONE && conn_in_range;
  wire cmd_refusal = cmd_write && !cmd_start;
  wire cmd_finish = cmd_busy_reg && cmd_done;
  wire store_refusal = cmd_finish && cmd_refused;

  // apply decision
  wire staging_invalid =
      staging_reg[PROFILE_WEIGHT_LSB+:WEIGHT_WIDTH] == 0
      || staging_reg[PROFILE_CWND_MIN_LSB+:CWND_WIDTH] == 0
      || staging_reg[PROFILE_CWND_MIN_LSB+:CWND_WIDTH]
      > staging_reg[PROFILE_CWND_MAX_LSB+:CWND_WIDTH]
      || staging_reg[PROFILE_PATH_COUNT_LSB+:PATH_COUNT_WIDTH] == 0
      || staging_reg[PROFILE_PATH_COUNT_LSB+:PATH_COUNT_WIDTH] > PATH_COUNT_LIMIT
      || staging_reg[PROFILE_PENDING_LIMIT_LSB+:PENDING_LIMIT_WIDTH] == 0
      || staging_reg[PROFILE_PACE_MIN_LSB+:PACE_WIDTH]
      > staging_reg[PROFILE_PACE_MAX_LSB+:PACE_WIDTH]
      || staging_reg[PROFILE_OUTLIER_LSB+:MULTIPLE_WIDTH] < 2
      || staging_reg[PROFILE_SRTT_SHIFT_LSB+:SHIFT_WIDTH] == 0
      || staging_reg[PROFILE_ECN_SHIFT_LSB+:SHIFT_WIDTH] == 0
      || staging_reg[PROFILE_RTO_MIN_LSB+:RTO_WIDTH] == 0
      || staging_reg[PROFILE_RTO_MULTIPLE_LSB+:MULTIPLE_WIDTH] == 0
      || staging_reg[PROFILE_RTO_MAX_LSB+:RTO_WIDTH] < staging_reg[PROFILE_RTO_MIN_LSB+:RTO_WIDTH];
  wire apply_busy = apply_drain_reg != 0;
  wire apply_accept = apply_request_reg && !apply_busy && !staging_invalid;
  wire apply_refusal = apply_request_reg && (apply_busy || staging_invalid);

  // read decode
  wire [DECODE_WIDTH-1:0] read_decode = word_decode(read_word_reg);
  wire read_issue = !read_address_ready_reg && !rvalid_reg;
  reg [DATA_WIDTH-1:0] read_value;

  // Byte offsets inside a word are ignored, and the protection attributes
  // carry no meaning for these registers.
  wire unused_address_fields = ^{
    s_axil_awaddr[1:0], s_axil_araddr[1:0], s_axil_awprot, s_axil_arprot
  };

  assign s_axil_awready = write_address_ready_reg;
  assign s_axil_wready = write_data_ready_reg;
  assign s_axil_bvalid = bvalid_reg;
  assign s_axil_bresp = bresp_reg;
  assign s_axil_arready = read_address_ready_reg;
  assign s_axil_rvalid = rvalid_reg;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = rresp_reg;

  assign lead_ns = lead_reg;
  assign rtt_horizon = rtt_horizon_reg;
  assign profile_select = profile_select_reg;
  assign profile_buffer0 = profile_buffer0_reg;
  assign profile_buffer1 = profile_buffer1_reg;
  assign cmd_valid = cmd_valid_reg;
  assign cmd_op = cmd_op_reg;
  assign cmd_conn = cmd_conn_reg;
  assign cmd_class = cmd_class_reg;

  // write channels
  always @(posedge clk) begin
    if (rst) begin
      write_address_ready_reg <= 1'b1;
      write_data_ready_reg    <= 1'b1;
      write_stage_reg         <= 1'b0;
      bvalid_reg              <= 1'b0;
    end else begin
      if (s_axil_awvalid && write_address_ready_reg) begin
        write_address_ready_reg <= 1'b0;
      end else if (write_commit) begin
        write_address_ready_reg <= 1'b1;
      end
      if (s_axil_wvalid && write_data_ready_reg) begin
        write_data_ready_reg <= 1'b0;
      end else if (write_commit) begin
        write_data_ready_reg <= 1'b1;
      end
      write_stage_reg <= write_commit;
      if (write_stage_reg) begin
        bvalid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_awvalid && write_address_ready_reg) begin
      write_word_reg <= s_axil_awaddr[ADDR_WIDTH-1:2];
    end
    if (s_axil_wvalid && write_data_ready_reg) begin
      write_data_reg   <= s_axil_wdata;
      write_strobe_reg <= s_axil_wstrb;
    end
    if (write_commit) begin
      write_resp_reg <= write_decode[DECODE_MAPPED] ? RESP_OKAY : RESP_SLVERR;
    end
    if (write_stage_reg) begin
      bresp_reg <= write_resp_reg;
    end
  end

  // read data
  always @* begin
    read_value = {DATA_WIDTH{1'b0}};
    case (read_word_reg)
      ADDRESS_ID[ADDR_WIDTH-1:2]: read_value = ID_VALUE;
      ADDRESS_CONFIG[ADDR_WIDTH-1:2]: read_value = CONFIG_VALUE;
      ADDRESS_STATUS[ADDR_WIDTH-1:2]: begin
        read_value[STATUS_INIT_DONE_BIT] = init_done;
        read_value[STATUS_CMD_BUSY_BIT] = cmd_busy_reg;
        read_value[STATUS_APPLY_BUSY_BIT] = apply_busy;
        read_value[STATUS_APPLY_REFUSED_BIT] = apply_refused_flag_reg;
      end
      ADDRESS_LEAD[ADDR_WIDTH-1:2]: read_value[LEAD_WIDTH-1:0] = lead_reg;
      ADDRESS_RTT_HORIZON[ADDR_WIDTH-1:2]: read_value[RTT_WIDTH-1:0] = rtt_horizon_reg;
      ADDRESS_CMD_CONN[ADDR_WIDTH-1:2]: begin
        read_value[CONN_FIELD_WIDTH-1:0] = cmd_conn_field_reg;
        read_value[CMD_CONN_CLASS_LSB+:CLASS_WIDTH] = cmd_class_field_reg;
      end
      ADDRESS_CMD_STATUS[ADDR_WIDTH-1:2]: begin
        read_value[CMD_STATUS_BUSY_BIT] = cmd_busy_reg;
        read_value[CMD_STATUS_DONE_BIT] = cmd_done_flag_reg;
        read_value[CMD_STATUS_REFUSED_BIT] = cmd_refused_flag_reg;
      end
      default: begin
        if (read_decode[DECODE_CONN_DATA]) begin
          read_value = conn_data_reg[DATA_WIDTH*read_word_reg[CONN_DATA_INDEX_WIDTH-1:0]+:DATA_WIDTH];
        end else if (read_decode[DECODE_STAGING]) begin
          read_value = profile_word(staging_reg, read_word_reg[PROFILE_INDEX_WIDTH-1:0]);
        end else if (read_decode[DECODE_ACTIVE]) begin
          read_value = profile_word(
            active_profiles[PROFILE_WIDTH*read_word_reg[ACTIVE_CLASS_LSB+:CLASS_WIDTH]+:PROFILE_WIDTH],
            read_word_reg[PROFILE_INDEX_WIDTH-1:0]
          );
        end else if (read_decode[DECODE_COUNTER]) begin
          read_value = counter_space[COUNTER_WIDTH*read_word_reg[COUNTER_INDEX_WIDTH-1:0]+:COUNTER_WIDTH];
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      read_address_ready_reg <= 1'b1;
      rvalid_reg             <= 1'b0;
    end else begin
      if (s_axil_arvalid && read_address_ready_reg) begin
        read_address_ready_reg <= 1'b0;
      end else if (read_issue) begin
        read_address_ready_reg <= 1'b1;
      end
      if (read_issue) begin
        rvalid_reg <= 1'b1;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_arvalid && read_address_ready_reg) begin
      read_word_reg <= s_axil_araddr[ADDR_WIDTH-1:2];
    end
    if (read_issue) begin
      rdata_reg <= read_value;
      rresp_reg <= read_decode[DECODE_MAPPED] ? RESP_OKAY : RESP_SLVERR;
    end
  end

  // current value of the addressed read-write register
  always @* begin
    write_current_word = {DATA_WIDTH{1'b0}};
    case (write_word_reg)
      ADDRESS_LEAD[ADDR_WIDTH-1:2]: write_current_word[LEAD_WIDTH-1:0] = lead_reg;
      ADDRESS_RTT_HORIZON[ADDR_WIDTH-1:2]: write_current_word[RTT_WIDTH-1:0] = rtt_horizon_reg;
      ADDRESS_CMD_CONN[ADDR_WIDTH-1:2]: begin
        write_current_word[CONN_FIELD_WIDTH-1:0] = cmd_conn_field_reg;
        write_current_word[CMD_CONN_CLASS_LSB+:CLASS_WIDTH] = cmd_class_field_reg;
      end
      default: write_current_word = profile_word(staging_reg, write_profile_index);
    endcase
  end

  // read-write registers
  always @(posedge clk) begin
    if (rst) begin
      lead_reg            <= LEAD_RESET;
      rtt_horizon_reg     <= RTT_HORIZON_RESET;
      cmd_conn_field_reg  <= {CONN_FIELD_WIDTH{1'b0}};
      cmd_class_field_reg <= {CLASS_WIDTH{1'b0}};
      staging_reg         <= PROFILE_RESET;
    end else if (write_commit) begin
      if (write_lead) begin
        lead_reg <= write_register_word[LEAD_WIDTH-1:0];
      end
      if (write_rtt_horizon) begin
        rtt_horizon_reg <= write_register_word[RTT_WIDTH-1:0];
      end
      if (write_cmd_conn) begin
        cmd_conn_field_reg  <= write_register_word[CONN_FIELD_WIDTH-1:0];
        cmd_class_field_reg <= write_register_word[CMD_CONN_CLASS_LSB+:CLASS_WIDTH];
      end
      if (write_staging) begin
        staging_reg <= profile_with_word(staging_reg, write_profile_index, write_register_word);
      end
    end
  end

  // connection commands
  always @(posedge clk) begin
    if (rst) begin
      cmd_busy_reg            <= 1'b0;
      cmd_done_flag_reg       <= 1'b0;
      cmd_refused_flag_reg    <= 1'b0;
      cmd_valid_reg           <= 1'b0;
      cmd_op_reg              <= CMD_NONE;
      cmd_conn_reg            <= {CONN_FIELD_WIDTH{1'b0}};
      cmd_class_reg           <= {CLASS_WIDTH{1'b0}};
      cmd_refusal_pulse_reg   <= 1'b0;
      cmd_refusal_pending_reg <= 1'b0;
      conn_data_reg           <= {CONN_DATA_WIDTH{1'b0}};
    end else begin
      // A refusal while busy can meet the store's refusal of the running
      // command in one cycle. The second count is taken in the next cycle,
      // in which neither kind of refusal can occur.
      cmd_refusal_pulse_reg   <= cmd_refusal || store_refusal || cmd_refusal_pending_reg;
      cmd_refusal_pending_reg <= cmd_refusal && store_refusal;
      if (cmd_valid_reg && cmd_ready) begin
        cmd_valid_reg <= 1'b0;
      end
      if (cmd_start) begin
        cmd_busy_reg         <= 1'b1;
        cmd_done_flag_reg    <= 1'b0;
        cmd_refused_flag_reg <= 1'b0;
        cmd_valid_reg        <= 1'b1;
        cmd_op_reg           <= write_op;
        cmd_conn_reg         <= cmd_conn_field_reg;
        cmd_class_reg        <= cmd_class_field_reg;
      end else begin
        // A refusal while busy only counts, so that CMD_STATUS keeps
        // describing the running command.
        if (cmd_finish) begin
          cmd_busy_reg      <= 1'b0;
          cmd_done_flag_reg <= 1'b1;
        end else if (cmd_refusal && !cmd_busy_reg) begin
          cmd_done_flag_reg <= 1'b1;
        end
        if ((cmd_refusal && !cmd_busy_reg) || store_refusal) begin
          cmd_refused_flag_reg <= 1'b1;
        end
      end
      if (cmd_finish && cmd_op_reg == CMD_READ && !cmd_refused) begin
        conn_data_reg <= cmd_read_data;
      end
    end
  end

  // profile apply
  always @(posedge clk) begin
    if (rst) begin
      apply_request_reg       <= 1'b0;
      apply_class_reg         <= {CLASS_WIDTH{1'b0}};
      apply_drain_reg         <= {DRAIN_WIDTH{1'b0}};
      apply_refused_flag_reg  <= 1'b0;
      apply_refusal_pulse_reg <= 1'b0;
    end else begin
      apply_request_reg       <= write_commit && write_apply;
      apply_refusal_pulse_reg <= apply_refusal;
      if (write_commit && write_apply) begin
        apply_class_reg <= write_data_reg[CLASS_WIDTH-1:0];
      end
      if (apply_accept) begin
        apply_drain_reg        <= DRAIN_START;
        apply_refused_flag_reg <= 1'b0;
      end else begin
        if (apply_busy) begin
          apply_drain_reg <= apply_drain_reg - DRAIN_ONE;
        end
        if (apply_refusal) begin
          apply_refused_flag_reg <= 1'b1;
        end
      end
    end
  end

  // double-buffered class profiles
  genvar class_index;
  generate
    for (
        class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1
    ) begin : profile_class
      wire class_apply = apply_accept && apply_class_reg == class_index;

      always @(posedge clk) begin
        if (rst) begin
          profile_select_reg[class_index] <= 1'b0;
          profile_buffer0_reg[PROFILE_WIDTH*class_index+:PROFILE_WIDTH] <= PROFILE_RESET;
          profile_buffer1_reg[PROFILE_WIDTH*class_index+:PROFILE_WIDTH] <= PROFILE_RESET;
        end else if (class_apply) begin
          profile_select_reg[class_index] <= !profile_select_reg[class_index];
          if (profile_select_reg[class_index]) begin
            profile_buffer0_reg[PROFILE_WIDTH*class_index+:PROFILE_WIDTH] <= staging_reg;
          end else begin
            profile_buffer1_reg[PROFILE_WIDTH*class_index+:PROFILE_WIDTH] <= staging_reg;
          end
        end
      end

      assign active_profiles[PROFILE_WIDTH*class_index+:PROFILE_WIDTH] =
          profile_select_reg[class_index]
          ? profile_buffer1_reg[PROFILE_WIDTH*class_index+:PROFILE_WIDTH]
          : profile_buffer0_reg[PROFILE_WIDTH*class_index+:PROFILE_WIDTH];
      assign class_weights[WEIGHT_WIDTH*class_index+:WEIGHT_WIDTH] =
          active_profiles[PROFILE_WIDTH*class_index+PROFILE_WEIGHT_LSB+:WEIGHT_WIDTH];
    end
  endgenerate

  // error counters
  assign counter_space = {
    {((COUNTER_SLOTS - NUM_COUNTERS) * COUNTER_WIDTH) {1'b0}}, counter_values
  };
  assign internal_increment = ({{(NUM_COUNTERS - 1) {1'b0}}, cmd_refusal_pulse_reg}
      << COUNT_CMD_REFUSED) | ({{(NUM_COUNTERS - 1) {1'b0}}, apply_refusal_pulse_reg}
      << COUNT_APPLY_REFUSED);

  genvar counter_index;
  generate
    for (
        counter_index = 0; counter_index < NUM_COUNTERS; counter_index = counter_index + 1
    ) begin : error_counter
      reg [COUNTER_WIDTH-1:0] count_reg;
      wire increment = count_increment[counter_index] || internal_increment[counter_index];
      // a timeout operation can time out every path slot at once
      wire [PATH_COUNT_WIDTH-1:0] amount = counter_index == COUNT_PATH_TIMEOUT ?
          path_timeout_count : {{(PATH_COUNT_WIDTH - 1) {1'b0}}, increment};
      wire [COUNTER_WIDTH:0] count_sum = {1'b0, count_reg}
          + {{(COUNTER_WIDTH + 1 - PATH_COUNT_WIDTH) {1'b0}}, amount};

      assign counter_clear[counter_index] = write_commit && write_counter
          && write_word_reg[COUNTER_INDEX_WIDTH-1:0] == counter_index;

      always @(posedge clk) begin
        if (rst || counter_clear[counter_index]) begin
          count_reg <= {COUNTER_WIDTH{1'b0}};
        end else begin
          count_reg <= count_sum[COUNTER_WIDTH] ? COUNTER_MAX : count_sum[COUNTER_WIDTH-1:0];
        end
      end

      assign counter_values[COUNTER_WIDTH*counter_index+:COUNTER_WIDTH] = count_reg;
    end
  endgenerate

endmodule
