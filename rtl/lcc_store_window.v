module lcc_store_window #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096
) (
    clk,
    rst,
    marks_value,
    echo_3,
    probe_echo,
    answers_period,
    answers_exposed,
    srtt_pre_4,
    profile_4,
    below_target,
    ecn_pre_5,
    profile_5,
    event_6,
    nack_6,
    marked_6,
    below_target_6,
    profile_6,
    time_6,
    srtt_pre_6,
    bank_6,
    addr_6,
    decrease_value,
    last_decrease_new,
    event_7,
    nack_7,
    acked_bytes_7,
    bank_7,
    addr_7,
    profile_7,
    window_value,
    live_value,
    valid_8,
    event_8,
    bank_8,
    addr_8,
    acknowledge_8,
    acked_any_8,
    path_8,
    rel_valid,
    rel_bank,
    rel_addr,
    rel_window_new,
    rel_live_new,
    cwnd_new,
    inflight_new,
    ai_new,
    live_new,
    inflight_old_9,
    count_acked_clamp,
    count_written_off
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"

  input wire clk;
  input wire rst;
  input wire [TIMER_MARKS_WIDTH-1:0] marks_value;
  input wire [31:0] echo_3;
  output reg probe_echo;
  output reg answers_period;
  output reg answers_exposed;
  input wire [SRTT_WIDTH-1:0] srtt_pre_4;
  input wire [PW-1:0] profile_4;
  output wire below_target;
  input wire [ECN_FRACTION_WIDTH-1:0] ecn_pre_5;
  input wire [PW-1:0] profile_5;
  input wire event_6;
  input wire nack_6;
  input wire marked_6;
  input wire below_target_6;
  input wire [PW-1:0] profile_6;
  input wire [LAST_DECREASE_WIDTH-1:0] time_6;
  input wire [SRTT_WIDTH-1:0] srtt_pre_6;
  input wire [BANK_WIDTH-1:0] bank_6;
  input wire [ADDR_WIDTH-1:0] addr_6;
  input wire [DECREASE_WIDTH-1:0] decrease_value;
  output wire [DECREASE_WIDTH-1:0] last_decrease_new;
  input wire event_7;
  input wire nack_7;
  input wire [ACKED_BYTES_WIDTH-1:0] acked_bytes_7;
  input wire [BANK_WIDTH-1:0] bank_7;
  input wire [ADDR_WIDTH-1:0] addr_7;
  input wire [PW-1:0] profile_7;
  input wire [WINDOW_WIDTH+CWND_WIDTH-1:0] window_value;
  input wire [TIMER_LIVE_WIDTH-1:0] live_value;
  input wire valid_8;
  input wire event_8;
  input wire [BANK_WIDTH-1:0] bank_8;
  input wire [ADDR_WIDTH-1:0] addr_8;
  input wire acknowledge_8;
  input wire acked_any_8;
  input wire [PATH_FIELD_WIDTH-1:0] path_8;
  input wire rel_valid;
  input wire [BANK_WIDTH-1:0] rel_bank;
  input wire [ADDR_WIDTH-1:0] rel_addr;
  input wire [WINDOW_WIDTH-1:0] rel_window_new;
  input wire [TIMER_LIVE_WIDTH-1:0] rel_live_new;
  output wire [CWND_WIDTH-1:0] cwnd_new;
  output wire [CWND_WIDTH-1:0] inflight_new;
  output wire [CWND_WIDTH-1:0] ai_new;
  output reg [TIMER_LIVE_WIDTH-1:0] live_new;
  output reg [CWND_WIDTH-1:0] inflight_old_9;
  output reg count_acked_clamp;
  output reg count_written_off;

  localparam WINDOW_INFLIGHT_LSB = CWND_WIDTH;
  localparam WINDOW_AI_LSB = 2 * CWND_WIDTH;

  // timer buckets, marks and progress
  // An echo is at or after a boundary when it lies less than 2^31 ns past it.
  localparam MARKS_BOUNDARY_LSB = 0;
  localparam MARKS_BOUNDARY_OLD_LSB = TIMER_BOUNDARY_OLD_LSB - TIMER_BOUNDARY_LSB;
  localparam MARKS_FIRE_COUNT_LSB = TIMER_FIRE_COUNT_LSB - TIMER_BOUNDARY_LSB;

  reg [31:0] boundary_3_reg;
  reg [31:0] boundary_old_3_reg;
  reg [FIRE_COUNT_WIDTH-1:0] fire_count_3_reg;
  reg bucket_old_reg[4:APPLY_STAGE];
  reg written_off_reg[4:APPLY_STAGE];

  wire [31:0] after_boundary = echo_3 - boundary_3_reg;
  // only the sign of the distance is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] after_boundary_old = echo_3 - boundary_old_3_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire echo_new = fire_count_3_reg == 2'd0 || !after_boundary[31];
  wire echo_old = fire_count_3_reg == 2'd1 || !after_boundary_old[31];
  wire exposed_answered = fire_count_3_reg < 2'd2 || !after_boundary_old[31];

  always @(posedge clk) begin : l_buckets
    integer s;
    boundary_3_reg <= marks_value[MARKS_BOUNDARY_LSB+:32];
    boundary_old_3_reg <= marks_value[MARKS_BOUNDARY_OLD_LSB+:32];
    fire_count_3_reg <= marks_value[MARKS_FIRE_COUNT_LSB+:FIRE_COUNT_WIDTH];
    bucket_old_reg[4] <= !echo_new && echo_old;
    written_off_reg[4] <= !echo_new && !echo_old;
    answers_period <= echo_new;
    answers_exposed <= exposed_answered;
    probe_echo <= after_boundary == 32'd0;
    for (s = 5; s <= APPLY_STAGE; s = s + 1) begin
      bucket_old_reg[s] <= bucket_old_reg[s-1];
      written_off_reg[s] <= written_off_reg[s-1];
    end
  end

  // control law
  // The law registers the operands of its terms, decide and apply steps,
  // so each step's operands are given in the stage before it. The decrease
  // group is searched at stage 6, and an event of the same connection one
  // stage ahead, which writes last_decrease at the end of the cycle, gives
  // its value in place of the search. ENQ and REL there pass on the value
  // they read.
  wire decide_chain = event_7 && bank_7 == bank_6 &&
      addr_7 == addr_6;

  // last_decrease keeps the tick of the decrease, whose start the law
  // tests with the threshold raised by the rest of the tick
  localparam DECREASE_ROUNDING = (1 << TIMER_TICK_SHIFT) - 1;
  wire [15:0] excess;
  wire [15:0] term_delay;
  wire [7:0] term_ecn;
  wire decrease;
  wire increase_allowed;
  wire [8:0] factor;
  // only the tick of the law's last decrease is stored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LAST_DECREASE_WIDTH-1:0] law_decrease;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [21:0] cwnd_operand;
  wire [21:0] inflight_operand;
  wire [21:0] ai_operand;
  wire [21:0] cwnd_out;
  wire [21:0] inflight_out;
  wire [21:0] ai_out;
  wire acked_clamp;

  assign last_decrease_new = law_decrease[TIMER_TICK_SHIFT+:DECREASE_WIDTH];

  lcc_ctrl_law #(
      .DECREASE_ROUNDING(DECREASE_ROUNDING)
  ) u_law (
      .clk                (clk),
      .srtt_pre           (srtt_pre_4),
      .rtt_target         (profile_4[PROFILE_RTT_TARGET_LSB+:RTT_WIDTH]),
      .excess             (excess),
      .below_target       (below_target),
      .ecn_pre            (ecn_pre_5),
      .gain_d             (profile_5[PROFILE_GAIN_D_LSB+:GAIN_WIDTH]),
      .gain_e             (profile_5[PROFILE_GAIN_E_LSB+:GAIN_WIDTH]),
      .excess_in          (excess),
      .term_delay         (term_delay),
      .term_ecn           (term_ecn),
      .event_valid        (event_6),
      .is_nack            (nack_6),
      .decide_marked      (marked_6),
      .term_delay_in      (term_delay),
      .term_ecn_in        (term_ecn),
      .below_target_in    (below_target_6),
      .md_max             (profile_6[PROFILE_MD_MAX_LSB+:FACTOR_WIDTH]),
      .trim_md            (profile_6[PROFILE_TRIM_MD_LSB+:FACTOR_WIDTH]),
      .now24              (time_6),
      .last_decrease_in   ({decide_chain ? last_decrease_new : decrease_value, {TIMER_TICK_SHIFT{1'b0}}}),
      .decide_srtt_pre    (srtt_pre_6),
      .decrease           (decrease),
      .increase_allowed   (increase_allowed),
      .factor             (factor),
      .last_decrease_out  (law_decrease),
      .apply_valid        (event_7),
      .apply_nack         (nack_7),
      .acked_bytes        (acked_bytes_7),
      .decrease_in        (decrease),
      .increase_allowed_in(increase_allowed),
      .factor_in          (factor),
      .cwnd_in            (cwnd_operand),
      .inflight_in        (inflight_operand),
      .ai_in              (ai_operand),
      .cwnd_min           (profile_7[PROFILE_CWND_MIN_LSB+:CWND_WIDTH]),
      .cwnd_max           (profile_7[PROFILE_CWND_MAX_LSB+:CWND_WIDTH]),
      .ai_step            (profile_7[PROFILE_AI_STEP_LSB+:16]),
      .cwnd_out           (cwnd_out),
      .inflight_out       (inflight_out),
      .ai_out             (ai_out),
      .acked_clamp        (acked_clamp)
  );

  // stage 7: window and live fields of the event
  // The group search of stage 7 misses only the operation one stage ahead
  // in the same bank, which writes the window at the end of this cycle. When
  // that is a feedback event or a REL of the same connection, its new
  // values are taken here instead. An ENQ there passes on the value it read,
  // which the search already holds.
  localparam APPLY_OPERAND_STAGE = APPLY_STAGE - 1;

  wire chain_event = event_8 && bank_8 == bank_7 && addr_8 == addr_7;
  wire chain_release = rel_valid && rel_bank == bank_7 && rel_addr == addr_7;

  wire [WINDOW_WIDTH-1:0] window_7 = chain_event ? {ai_new, inflight_new, cwnd_new} :
      chain_release ? rel_window_new : window_value[0+:WINDOW_WIDTH];
  wire [TIMER_LIVE_WIDTH-1:0] live_7 = chain_event ? live_new :
      chain_release ? rel_live_new : live_value;

  // Each candidate is bounded through the event's own profile before the
  // pick, as the group bounds its slots.
  assign cwnd_operand = chain_event ? clamp_cwnd(cwnd_new, profile_7) :
      chain_release ? clamp_cwnd(rel_window_new[0+:CWND_WIDTH], profile_7) :
      window_value[WINDOW_WIDTH+:CWND_WIDTH];
  assign inflight_operand = written_off_reg[APPLY_OPERAND_STAGE] ? {CWND_WIDTH{1'b0}} :
      bucket_old_reg[APPLY_OPERAND_STAGE] ? live_7[TIMER_INFLIGHT_OLD_LSB+:CWND_WIDTH] :
      window_7[WINDOW_INFLIGHT_LSB+:CWND_WIDTH];
  assign ai_operand = window_7[WINDOW_AI_LSB+:CWND_WIDTH];

  // Only inflight is used from the window register. The store checker
  // compares the whole applied window with the last one written, and
  // synthesis drops the other bits.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WINDOW_WIDTH-1:0] window_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [TIMER_LIVE_WIDTH-1:0] live_reg;

  always @(posedge clk) begin
    window_reg <= window_7;
    live_reg   <= live_7;
  end

  // stage 8: bucket update and marks
  wire [CWND_WIDTH-1:0] inflight_in = window_reg[WINDOW_INFLIGHT_LSB+:CWND_WIDTH];
  wire [CWND_WIDTH-1:0] old_in = live_reg[TIMER_INFLIGHT_OLD_LSB+:CWND_WIDTH];
  wire old_bucket = bucket_old_reg[APPLY_STAGE];
  wire written_off = written_off_reg[APPLY_STAGE];
  wire carried_answered = !old_bucket && !written_off;
  wire [CWND_WIDTH-1:0] bucket_old_out = old_bucket ? inflight_out : old_in;

  assign cwnd_new = cwnd_out;
  assign ai_new = ai_out;
  assign inflight_new = (old_bucket || written_off) ? inflight_in : inflight_out;

  // The law's inflight leaves its input exactly when an applied event
  // credits bytes to a remainder above zero. Testing that on the operands
  // keeps the subtract out of the progress mark.
  wire remainder_any = !written_off && (old_bucket ? old_in != 0 : inflight_in != 0);
  wire progress = acknowledge_8 && event_8 && acked_any_8 && remainder_any;

  always @* begin
    live_new = live_reg;
    live_new[TIMER_INFLIGHT_OLD_LSB+:CWND_WIDTH] = bucket_old_out;
    if (progress) begin
      live_new[TIMER_PROGRESS_BIT] = 1'b1;
      live_new[TIMER_BACKOFF_LSB+:BACKOFF_WIDTH] = {BACKOFF_WIDTH{1'b0}};
    end

    // carried mark, by the period of the answered grant
    if (carried_answered) begin
      live_new[TIMER_CARRIED_LSB+{28'd0, path_8}] = 1'b0;
    end
  end

  always @(posedge clk) begin
    inflight_old_9 <= bucket_old_out;
  end

  // The counts are registered, because the clamp is decided on the
  // forwarded window and the counter's increment follows it.
  always @(posedge clk) begin
    if (rst) begin
      count_acked_clamp <= 1'b0;
      count_written_off <= 1'b0;
    end else begin
      count_acked_clamp <= valid_8 && event_8 && acked_clamp && !written_off;
      count_written_off <= valid_8 && event_8 && written_off;
    end
  end

endmodule
