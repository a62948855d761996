module lcc_csr_profiles #(
    parameter NUM_PATHS = 16,
    parameter MP_EN     = 1
) (
    clk,
    rst,
    staging_write,
    staging_index,
    staging_word,
    staging_current,
    apply_write,
    apply_class,
    read_index,
    read_class,
    staging_read_word,
    active_read_word,
    apply_busy,
    apply_refused_flag,
    apply_refusal_pulse,
    profile_select,
    profile_buffer0,
    profile_buffer1,
    class_weights
);

  `include "lcc_defs.vh"
  `include "lcc_csr_defs.vh"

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

  // register reset values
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

  localparam [DRAIN_WIDTH-1:0] DRAIN_START = APPLY_DRAIN_CYCLES;
  localparam [DRAIN_WIDTH-1:0] DRAIN_ONE = 1;

  input wire clk;
  input wire rst;
  input wire staging_write;
  input wire [PROFILE_INDEX_WIDTH-1:0] staging_index;
  input wire [DATA_WIDTH-1:0] staging_word;
  output wire [DATA_WIDTH-1:0] staging_current;
  input wire apply_write;
  input wire [CLASS_WIDTH-1:0] apply_class;
  input wire [PROFILE_INDEX_WIDTH-1:0] read_index;
  input wire [CLASS_WIDTH-1:0] read_class;
  output wire [DATA_WIDTH-1:0] staging_read_word;
  output wire [DATA_WIDTH-1:0] active_read_word;
  output wire apply_busy;
  output wire apply_refused_flag;
  output wire apply_refusal_pulse;
  output wire [NUM_CLASSES-1:0] profile_select;
  output wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer0;
  output wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer1;
  output wire [NUM_CLASSES*WEIGHT_WIDTH-1:0] class_weights;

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

  reg [PROFILE_WIDTH-1:0] staging_reg;

  // apply state
  reg apply_request_reg;
  reg [CLASS_WIDTH-1:0] apply_class_reg;
  reg [DRAIN_WIDTH-1:0] apply_drain_reg;
  reg apply_refused_flag_reg;
  reg apply_refusal_pulse_reg;
  reg [NUM_CLASSES-1:0] profile_select_reg;
  reg [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer0_reg;
  reg [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer1_reg;

  wire [NUM_CLASSES*PROFILE_WIDTH-1:0] active_profiles;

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
  assign apply_busy = apply_drain_reg != 0;
  wire apply_accept = apply_request_reg && !apply_busy && !staging_invalid;
  wire apply_refusal = apply_request_reg && (apply_busy || staging_invalid);

  assign staging_current = profile_word(staging_reg, staging_index);
  assign staging_read_word = profile_word(staging_reg, read_index);
  assign active_read_word = profile_word(
      active_profiles[PROFILE_WIDTH*read_class+:PROFILE_WIDTH], read_index
  );
  assign apply_refused_flag = apply_refused_flag_reg;
  assign apply_refusal_pulse = apply_refusal_pulse_reg;
  assign profile_select = profile_select_reg;
  assign profile_buffer0 = profile_buffer0_reg;
  assign profile_buffer1 = profile_buffer1_reg;

  // staging profile
  always @(posedge clk) begin
    if (rst) begin
      staging_reg <= PROFILE_RESET;
    end else if (staging_write) begin
      staging_reg <= profile_with_word(staging_reg, staging_index, staging_word);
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
      apply_request_reg       <= apply_write;
      apply_refusal_pulse_reg <= apply_refusal;
      if (apply_write) begin
        apply_class_reg <= apply_class;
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

endmodule
