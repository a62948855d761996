module lcc_store_feedback #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096,
    parameter MP_EN     = 1,
    parameter TRIM_EN   = 1
) (
    clk,
    rst,
    rtt_horizon,
    profile_select,
    profile_buffer0,
    profile_buffer1,
    issue,
    issue_bank,
    issue_data,
    issue_sequence,
    stage_event,
    stage_bank,
    stage_addr,
    profile_4,
    profile_7,
    ident_value,
    min_value,
    delay_value,
    decrease_value,
    window_value,
    sched_value,
    head_length,
    pending_value,
    release_value,
    path_value,
    timer_live_value,
    timer_marks_value,
    rel_valid,
    rel_bank,
    rel_addr,
    rel_window_new,
    rel_live_new,
    min_rtt_new,
    min_start_new,
    srtt_raw_new,
    fraction_new,
    last_decrease_new,
    cwnd_new,
    ai_new,
    inflight_new,
    live_new,
    linked_new,
    state_new,
    row_new,
    pace_valid,
    pace,
    insert_push,
    insert_cancel,
    insert_data,
    count_increment,
    window_valid,
    window_sequence
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"

  input wire clk;
  input wire rst;
  input wire [RTT_WIDTH-1:0] rtt_horizon;
  input wire [NUM_CLASSES-1:0] profile_select;
  input wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer0;
  input wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer1;
  input wire issue;
  input wire [BANK_WIDTH-1:0] issue_bank;
  input wire [159:0] issue_data;
  input wire [15:0] issue_sequence;
  output wire [LAST_STAGE-2:0] stage_event;
  output wire [LAST_STAGE*BANK_WIDTH-1:0] stage_bank;
  output wire [LAST_STAGE*ADDR_WIDTH-1:0] stage_addr;
  output wire [PW-1:0] profile_4;
  output wire [PW-1:0] profile_7;
  input wire [IDENT_WIDTH-1:0] ident_value;
  input wire [MIN_WIDTH-1:0] min_value;
  input wire [63:0] delay_value;
  input wire [DECREASE_WIDTH-1:0] decrease_value;
  input wire [87:0] window_value;
  input wire [SCHED_WIDTH-1:0] sched_value;
  input wire [LENGTH_WIDTH-1:0] head_length;
  input wire [COUNT_WIDTH-1:0] pending_value;
  input wire [31:0] release_value;
  input wire [ROW_WIDTH-1:0] path_value;
  input wire [TIMER_LIVE_WIDTH-1:0] timer_live_value;
  input wire [TIMER_MARKS_WIDTH-1:0] timer_marks_value;
  input wire rel_valid;
  input wire [BANK_WIDTH-1:0] rel_bank;
  input wire [ADDR_WIDTH-1:0] rel_addr;
  input wire [WINDOW_WIDTH-1:0] rel_window_new;
  input wire [TIMER_LIVE_WIDTH-1:0] rel_live_new;
  output wire [19:0] min_rtt_new;
  output wire [15:0] min_start_new;
  output wire [23:0] srtt_raw_new;
  output wire [15:0] fraction_new;
  output wire [DECREASE_WIDTH-1:0] last_decrease_new;
  output wire [21:0] cwnd_new;
  output wire [21:0] ai_new;
  output wire [CWND_WIDTH-1:0] inflight_new;
  output wire [TIMER_LIVE_WIDTH-1:0] live_new;
  output wire [1:0] linked_new;
  output wire [1:0] state_new;
  output wire [ROW_WIDTH-1:0] row_new;
  output wire pace_valid;
  output wire [31:0] pace;
  output wire insert_push;
  output wire insert_cancel;
  output wire [INSERT_ENTRY_WIDTH-1:0] insert_data;
  output reg [NUM_COUNTERS-1:0] count_increment;
  output wire window_valid;
  output wire [15:0] window_sequence;

  // pipeline stage registers
  reg fb_valid_reg[1:LAST_STAGE];
  reg [BANK_WIDTH-1:0] fb_bank_reg[1:LAST_STAGE];
  reg [ADDR_WIDTH-1:0] fb_addr_reg[1:LAST_STAGE];
  reg [127:0] fb_record_reg[1:LAST_STAGE];
  reg [31:0] fb_time_reg[1:LAST_STAGE];
  reg [7:0] fb_select_reg[1:LAST_STAGE];
  reg [15:0] fb_sequence_reg[1:LAST_STAGE];
  reg fb_ok_reg[2:LAST_STAGE];
  reg fb_sample_valid_reg[2:LAST_STAGE];
  reg [19:0] fb_sample_reg[2:LAST_STAGE];
  reg fb_ecn_valid_reg[2:LAST_STAGE];
  reg [15:0] fb_ecn_sample_reg[2:LAST_STAGE];
  reg fb_marked_reg[2:LAST_STAGE];
  reg fb_event_reg[3:LAST_STAGE];
  reg [2:0] fb_class_reg[3:LAST_STAGE];
  reg fb_incarnation_reg[3:LAST_STAGE];
  reg [19:0] fb_min_reg[4:LAST_STAGE];
  reg fb_pass_reg[4:LAST_STAGE];
  reg fb_srtt_valid_reg[5:LAST_STAGE];
  reg fb_below_reg[6:LAST_STAGE];
  reg [23:0] fb_srtt_pre_reg[6:LAST_STAGE];
  reg [23:0] fb_srtt_new_reg[6:LAST_STAGE];
  reg [21:0] fb_cwnd_new_reg[9:LAST_STAGE];
  reg [21:0] fb_inflight_new_reg[9:LAST_STAGE];
  reg fb_insert_reg[10:LAST_STAGE];
  reg [31:0] fb_next_release_reg[10:LAST_STAGE];

  // FB stage 1: stateless validation and ECN sample
  wire fb_drop_range;
  wire fb_drop_type;
  wire fb_drop_trim;
  wire fb_event_drop;
  wire fb_ts_future;
  wire fb_ts_old;
  wire fb_sample_valid;
  wire [19:0] fb_sample;
  wire fb_drop_inactive;
  wire fb_drop_generation;
  wire fb_drop_path;
  wire fb_state_drop;
  wire fb_ecn_sample_valid;
  wire [15:0] fb_ecn_sample;
  wire fb_marked;

  wire [PW-1:0] fb_profile_2 = profile_of(
      ident_value[IDENT_LSB+9+:3], fb_select_reg[2], profile_buffer0, profile_buffer1
  );
  wire fb_rec_active = ident_value[0];
  wire [7:0] fb_rec_generation = ident_value[8:1];

  lcc_fb_validate #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .MP_EN    (MP_EN),
      .TRIM_EN  (TRIM_EN)
  ) u_fb_validate (
      .fb_data        (fb_record_reg[1]),
      .now32          (fb_time_reg[1]),
      .rtt_horizon    (rtt_horizon),
      .drop_range     (fb_drop_range),
      .drop_type      (fb_drop_type),
      .drop_trim      (fb_drop_trim),
      .event_drop     (fb_event_drop),
      .ts_future      (fb_ts_future),
      .ts_old         (fb_ts_old),
      .sample_valid   (fb_sample_valid),
      .sample         (fb_sample),
      .event_valid    (fb_valid_reg[2] && fb_ok_reg[2]),
      .rec_active     (fb_rec_active),
      .rec_generation (fb_rec_generation),
      .path_count     (fb_profile_2[PROFILE_PATH_COUNT_LSB+:PATH_COUNT_WIDTH]),
      .fb_generation  (fb_record_reg[2][FB_GENERATION_LSB+:GENERATION_WIDTH]),
      .fb_path        (fb_record_reg[2][FB_PATH_LSB+:PATH_FIELD_WIDTH]),
      .drop_inactive  (fb_drop_inactive),
      .drop_generation(fb_drop_generation),
      .drop_path      (fb_drop_path),
      .state_drop     (fb_state_drop)
  );

  // class profiles a stage ahead
  // From stage 3 on, each stage's profile is looked up in the stage before.
  // Stage 8 needs none, since the apply step takes its bounds at stage 7.
  localparam NUM_PROFILES = 6;
  wire [NUM_PROFILES*PW-1:0] fb_profiles;

  lcc_store_profiles #(
      .NUM_CONN  (NUM_CONN),
      .NUM_PATHS (NUM_PATHS),
      .NUM_REQ   (NUM_REQ),
      .NUM_LOOKUP(NUM_PROFILES)
  ) u_profiles (
      .clk            (clk),
      .profile_buffer0(profile_buffer0),
      .profile_buffer1(profile_buffer1),
      .lookup_class   ({
        fb_class_reg[8],
        fb_class_reg[6],
        fb_class_reg[5],
        fb_class_reg[4],
        fb_class_reg[3],
        ident_value[IDENT_LSB+9+:3]
      }),
      .lookup_select  ({
        fb_select_reg[8],
        fb_select_reg[6],
        fb_select_reg[5],
        fb_select_reg[4],
        fb_select_reg[3],
        fb_select_reg[2]
      }),
      .lookup_profile (fb_profiles)
  );

  wire [PW-1:0] fb_profile_3 = fb_profiles[0*PW+:PW];
  wire [PW-1:0] fb_profile_4 = fb_profiles[1*PW+:PW];
  wire [PW-1:0] fb_profile_5 = fb_profiles[2*PW+:PW];
  wire [PW-1:0] fb_profile_6 = fb_profiles[3*PW+:PW];
  wire [PW-1:0] fb_profile_7 = fb_profiles[4*PW+:PW];
  wire [PW-1:0] fb_profile_9 = fb_profiles[5*PW+:PW];

  // FB stage 4: delay group
  // The delay group is searched at stage 4 and registered. An event of the
  // same connection one stage ahead writes srtt and the ECN fraction at the
  // end of the cycle, so its values, with srtt bounded through this event's
  // profile, are taken in place of the search. ENQ, REL and timeout
  // operations there pass the group on as they read it.
  wire fb_delay_chain = fb_event_reg[5] && fb_bank_reg[5] == fb_bank_reg[4] &&
      fb_addr_reg[5] == fb_addr_reg[4];
  wire [63:0] fb_delay_4 = fb_delay_chain ?
      {clamp_srtt(srtt_raw_new, fb_profile_4), fraction_new, srtt_raw_new} : delay_value;
  reg [63:0] fb_delay_reg;

  always @(posedge clk) begin
    fb_delay_reg <= fb_delay_4;
  end

  // The estimator registers the operands of both its steps, so the sample
  // step takes the record of stage 0 and the average the values of stage 4.
  lcc_ecn_est u_ecn_est (
      .clk             (clk),
      .fb_type         (issue_data[FB_TYPE_LSB+:FB_TYPE_WIDTH]),
      .acked_packets   (issue_data[FB_ACKED_PACKETS_LSB+:ACKED_PACKETS_WIDTH]),
      .ecn_count       (issue_data[FB_ECN_COUNT_LSB+:ECN_COUNT_WIDTH]),
      .ecn_sample_valid(fb_ecn_sample_valid),
      .ecn_sample      (fb_ecn_sample),
      .marked          (fb_marked),
      .average_valid   (fb_event_reg[4] && fb_ecn_valid_reg[4]),
      .average_sample  (fb_ecn_sample_reg[4]),
      .fraction_in     (fb_delay_4[24+:16]),
      .ecn_shift       (fb_profile_4[PROFILE_ECN_SHIFT_LSB+:SHIFT_WIDTH]),
      .fraction_out    (fraction_new)
  );

  wire fb_event_2 = fb_valid_reg[2] && fb_ok_reg[2] && !fb_state_drop;

  // FB stages 3 to 5: delay estimator and path slot
  wire fb_floor_reject;
  wire fb_sample_pass;
  wire fb_outlier;
  wire fb_srtt_sample_valid;
  wire [23:0] fb_srtt_out;

  lcc_delay_est u_delay_est (
      .sample_valid     (fb_event_reg[3] && fb_sample_valid_reg[3]),
      .sample           (fb_sample_reg[3]),
      .rtt_floor        (fb_profile_3[PROFILE_RTT_FLOOR_LSB+:RTT_WIDTH]),
      .now_window       (fb_time_reg[3][25:10]),
      .min_window       (fb_profile_3[PROFILE_MIN_WINDOW_LSB+:WINDOW_TIME_WIDTH]),
      .min_rtt_in       (min_value[0+:20]),
      .min_start_in     (min_value[20+:16]),
      .floor_reject     (fb_floor_reject),
      .sample_pass      (fb_sample_pass),
      .min_rtt_out      (min_rtt_new),
      .min_start_out    (min_start_new),
      .outlier_valid    (fb_pass_reg[4]),
      .outlier_sample   (fb_sample_reg[4]),
      .outlier_min      (fb_min_reg[4]),
      .outlier_mult     (fb_profile_4[PROFILE_OUTLIER_LSB+:MULTIPLE_WIDTH]),
      .outlier          (fb_outlier),
      .srtt_sample_valid(fb_srtt_sample_valid),
      .srtt_valid       (fb_srtt_valid_reg[5]),
      .srtt_sample      (fb_sample_reg[5]),
      .srtt_in          (fb_delay_reg[40+:24]),
      .srtt_shift       (fb_profile_5[PROFILE_SRTT_SHIFT_LSB+:SHIFT_WIDTH]),
      .srtt_out         (fb_srtt_out)
  );

  // FB stage 4: path slot update
  wire fb_probe_echo;
  wire fb_answers_period;
  wire fb_answers_exposed;

  lcc_store_path_update #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ),
      .MP_EN    (MP_EN)
  ) u_path_update (
      .clk            (clk),
      .rst            (rst),
      .event_4        (fb_event_reg[4]),
      .path_4         (fb_record_reg[4][FB_PATH_LSB+:PATH_FIELD_WIDTH]),
      .type_4         (fb_record_reg[4][FB_TYPE_LSB+:FB_TYPE_WIDTH]),
      .marked_4       (fb_marked_reg[4]),
      .probe_echo     (fb_probe_echo),
      .answers_period (fb_answers_period),
      .answers_exposed(fb_answers_exposed),
      .profile_4      (fb_profile_4),
      .row_in         (path_value),
      .row_new        (row_new)
  );

  wire [23:0] fb_srtt_pre = fb_delay_reg[40+:24];
  assign srtt_raw_new = fb_srtt_valid_reg[5] ? fb_srtt_out : fb_delay_reg[0+:24];
  wire [23:0] fb_srtt_eff_new = fb_srtt_valid_reg[5] ? fb_srtt_out : fb_srtt_pre;

  // FB stages 3 to 8: control law, window update, timer buckets and marks
  wire fb_below_target;
  wire [CWND_WIDTH-1:0] fb_old_9;
  wire fb_acked_clamp_count;
  wire fb_written_off_count;

  lcc_store_window #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ)
  ) u_window (
      .clk              (clk),
      .rst              (rst),
      .marks_value      (timer_marks_value),
      .echo_3           (fb_record_reg[3][FB_ECHO_LSB+:ECHO_WIDTH]),
      .probe_echo       (fb_probe_echo),
      .answers_period   (fb_answers_period),
      .answers_exposed  (fb_answers_exposed),
      .srtt_pre_4       (fb_delay_4[40+:24]),
      .profile_4        (fb_profile_4),
      .below_target     (fb_below_target),
      .ecn_pre_5        (fb_delay_reg[24+:16]),
      .profile_5        (fb_profile_5),
      .event_6          (fb_event_reg[6]),
      .nack_6           (fb_record_reg[6][FB_TYPE_LSB+:FB_TYPE_WIDTH] == FB_TYPE_NACK),
      .marked_6         (fb_marked_reg[6]),
      .below_target_6   (fb_below_reg[6]),
      .profile_6        (fb_profile_6),
      .time_6           (fb_time_reg[6][23:0]),
      .srtt_pre_6       (fb_srtt_pre_reg[6]),
      .bank_6           (fb_bank_reg[6]),
      .addr_6           (fb_addr_reg[6]),
      .decrease_value   (decrease_value),
      .last_decrease_new(last_decrease_new),
      .event_7          (fb_event_reg[7]),
      .nack_7           (fb_record_reg[7][FB_TYPE_LSB+:FB_TYPE_WIDTH] == FB_TYPE_NACK),
      .acked_bytes_7    (fb_record_reg[7][FB_ACKED_BYTES_LSB+:ACKED_BYTES_WIDTH]),
      .bank_7           (fb_bank_reg[7]),
      .addr_7           (fb_addr_reg[7]),
      .profile_7        (fb_profile_7),
      .window_value     (window_value),
      .live_value       (timer_live_value),
      .valid_8          (fb_valid_reg[APPLY_STAGE]),
      .event_8          (fb_event_reg[APPLY_STAGE]),
      .bank_8           (fb_bank_reg[APPLY_STAGE]),
      .addr_8           (fb_addr_reg[APPLY_STAGE]),
      .acknowledge_8    (fb_record_reg[APPLY_STAGE][FB_TYPE_LSB+:FB_TYPE_WIDTH] != FB_TYPE_NACK),
      .acked_any_8      (fb_record_reg[APPLY_STAGE][FB_ACKED_BYTES_LSB+:ACKED_BYTES_WIDTH] != 0),
      .path_8           (fb_record_reg[APPLY_STAGE][FB_PATH_LSB+:PATH_FIELD_WIDTH]),
      .rel_valid        (rel_valid),
      .rel_bank         (rel_bank),
      .rel_addr         (rel_addr),
      .rel_window_new   (rel_window_new),
      .rel_live_new     (rel_live_new),
      .cwnd_new         (cwnd_new),
      .inflight_new     (inflight_new),
      .ai_new           (ai_new),
      .live_new         (live_new),
      .inflight_old_9   (fb_old_9),
      .count_acked_clamp(fb_acked_clamp_count),
      .count_written_off(fb_written_off_count)
  );

  // wake step
  wire fb_insert;

  /* verilator lint_off PINCONNECTEMPTY */
  lcc_sched u_wake (
      .enq_active        (1'b0),
      .enq_conn_class    (3'd0),
      .enq_class         (3'd0),
      .enq_length        (14'd0),
      .enq_cwnd_min      (22'd0),
      .enq_pending       (12'd0),
      .enq_pending_limit (12'd0),
      .enq_accept        (),
      .enq_reason        (),
      .sched_state_in    (2'd0),
      .sched_inflight    (22'd0),
      .sched_inflight_old(22'd0),
      .sched_cwnd        (22'd0),
      .sched_length      (14'd0),
      .sched_state_out   (),
      .sched_insert      (),
      .rel_inflight_in   (22'd0),
      .rel_inflight_old  (22'd0),
      .rel_cwnd          (22'd0),
      .rel_head_length   (14'd0),
      .rel_pending_in    (12'd0),
      .rel_next_length   (14'd0),
      .rel_grant         (),
      .rel_reject_window (),
      .rel_park          (),
      .rel_pop           (),
      .rel_inflight_out  (),
      .rel_pending_out   (),
      .rel_state_out     (),
      .rel_insert        (),
      .wake_state_in     (sched_value[0+:2]),
      .wake_pending      (pending_value),
      .wake_inflight     (fb_inflight_new_reg[9]),
      .wake_inflight_old (fb_old_9),
      .wake_cwnd         (fb_cwnd_new_reg[9]),
      .wake_head_length  (head_length),
      .wake_state_out    (state_new),
      .wake_insert       (fb_insert)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign linked_new = sched_value[2+:2] | ({1'b0, fb_insert} << fb_incarnation_reg[9]);

  // FB pace
  lcc_pace u_pace (
      .clk      (clk),
      .rst      (rst),
      .in_valid (fb_valid_reg[SCHED_STAGE] && fb_event_reg[SCHED_STAGE]),
      .srtt     (fb_srtt_new_reg[SCHED_STAGE]),
      .cwnd     (fb_cwnd_new_reg[SCHED_STAGE]),
      .pace_min (fb_profile_9[PROFILE_PACE_MIN_LSB+:PACE_WIDTH]),
      .pace_max (fb_profile_9[PROFILE_PACE_MAX_LSB+:PACE_WIDTH]),
      .out_valid(pace_valid),
      .pace     (pace)
  );

  // stage positions seen by the field groups
  genvar g;
  generate
    for (g = 1; g <= LAST_STAGE; g = g + 1) begin : g_stage
      assign stage_bank[(g-1)*BANK_WIDTH+:BANK_WIDTH] = fb_bank_reg[g];
      assign stage_addr[(g-1)*ADDR_WIDTH+:ADDR_WIDTH] = fb_addr_reg[g];
    end
    for (g = 3; g <= LAST_STAGE; g = g + 1) begin : g_event
      assign stage_event[g-2] = fb_event_reg[g];
    end
  endgenerate
  assign stage_event[0] = fb_event_2;

  // profiles of the bounded stored values
  assign profile_4 = fb_profile_4;
  assign profile_7 = fb_profile_7;

  // pipeline registers
  always @(posedge clk) begin : l_pipeline
    integer s;
    for (s = LAST_STAGE; s >= 2; s = s - 1) begin
      fb_valid_reg[s]    <= fb_valid_reg[s-1];
      fb_bank_reg[s]     <= fb_bank_reg[s-1];
      fb_addr_reg[s]     <= fb_addr_reg[s-1];
      fb_record_reg[s]   <= fb_record_reg[s-1];
      fb_time_reg[s]     <= fb_time_reg[s-1];
      fb_select_reg[s]   <= fb_select_reg[s-1];
      fb_sequence_reg[s] <= fb_sequence_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 3; s = s - 1) begin
      fb_ok_reg[s]           <= fb_ok_reg[s-1];
      fb_sample_valid_reg[s] <= fb_sample_valid_reg[s-1];
      fb_sample_reg[s]       <= fb_sample_reg[s-1];
      fb_ecn_valid_reg[s]    <= fb_ecn_valid_reg[s-1];
      fb_ecn_sample_reg[s]   <= fb_ecn_sample_reg[s-1];
      fb_marked_reg[s]       <= fb_marked_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 4; s = s - 1) begin
      fb_event_reg[s]       <= fb_event_reg[s-1];
      fb_class_reg[s]       <= fb_class_reg[s-1];
      fb_incarnation_reg[s] <= fb_incarnation_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 5; s = s - 1) begin
      fb_min_reg[s]  <= fb_min_reg[s-1];
      fb_pass_reg[s] <= fb_pass_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 6; s = s - 1) begin
      fb_srtt_valid_reg[s] <= fb_srtt_valid_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 7; s = s - 1) begin
      fb_below_reg[s]    <= fb_below_reg[s-1];
      fb_srtt_pre_reg[s] <= fb_srtt_pre_reg[s-1];
      fb_srtt_new_reg[s] <= fb_srtt_new_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 10; s = s - 1) begin
      fb_cwnd_new_reg[s]     <= fb_cwnd_new_reg[s-1];
      fb_inflight_new_reg[s] <= fb_inflight_new_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 11; s = s - 1) begin
      fb_insert_reg[s]       <= fb_insert_reg[s-1];
      fb_next_release_reg[s] <= fb_next_release_reg[s-1];
    end

    // stage 1
    fb_valid_reg[1]         <= issue;
    fb_bank_reg[1]          <= issue_bank;
    fb_addr_reg[1]          <= issue_data[BANK_WIDTH+:ADDR_WIDTH];
    fb_record_reg[1]        <= issue_data[127:0];
    fb_time_reg[1]          <= issue_data[159:128];
    fb_select_reg[1]        <= profile_select;
    fb_sequence_reg[1]      <= issue_sequence;

    // stage 1 results
    fb_ok_reg[2]            <= !fb_event_drop;
    fb_sample_valid_reg[2]  <= fb_sample_valid;
    fb_sample_reg[2]        <= fb_sample;
    fb_ecn_valid_reg[2]     <= fb_ecn_sample_valid;
    fb_ecn_sample_reg[2]    <= fb_ecn_sample;
    fb_marked_reg[2]        <= fb_marked;

    // stage 2 results
    fb_event_reg[3]         <= fb_event_2;
    fb_class_reg[3]         <= ident_value[9+:3];
    fb_incarnation_reg[3]   <= ident_value[12];

    fb_min_reg[4]           <= min_rtt_new;
    fb_pass_reg[4]          <= fb_sample_pass;
    fb_srtt_valid_reg[5]    <= fb_srtt_sample_valid;
    fb_below_reg[6]         <= fb_below_target;
    fb_srtt_pre_reg[6]      <= fb_srtt_pre;
    fb_srtt_new_reg[6]      <= fb_srtt_eff_new;
    fb_cwnd_new_reg[9]      <= cwnd_new;
    fb_inflight_new_reg[9]  <= inflight_new;
    fb_insert_reg[10]       <= fb_event_reg[9] && fb_insert;
    fb_next_release_reg[10] <= release_value;

    if (rst) begin
      for (s = 1; s <= LAST_STAGE; s = s + 1) begin
        fb_valid_reg[s] <= 1'b0;
      end
      for (s = 3; s <= LAST_STAGE; s = s + 1) begin
        fb_event_reg[s] <= 1'b0;
      end
    end
  end

  // wheel insert
  assign insert_push = fb_valid_reg[INSERT_STAGE] && fb_insert_reg[INSERT_STAGE];
  assign insert_cancel = fb_valid_reg[INSERT_STAGE] && !fb_insert_reg[INSERT_STAGE];
  assign insert_data = {
    fb_class_reg[INSERT_STAGE],
    later_time(fb_next_release_reg[INSERT_STAGE], fb_time_reg[INSERT_STAGE]),
    fb_incarnation_reg[INSERT_STAGE],
    fb_addr_reg[INSERT_STAGE],
    fb_bank_reg[INSERT_STAGE]
  };

  // stateless drop flags
  reg fb_drop_range_reg;
  reg fb_drop_type_reg;
  reg fb_drop_trim_reg;
  reg fb_ts_future_reg;
  reg fb_ts_old_reg;

  always @(posedge clk) begin
    fb_drop_range_reg <= fb_drop_range;
    fb_drop_type_reg  <= fb_drop_type;
    fb_drop_trim_reg  <= fb_drop_trim;
    fb_ts_future_reg  <= fb_ts_future;
    fb_ts_old_reg     <= fb_ts_old;
  end

  // error counters
  always @* begin
    count_increment = {NUM_COUNTERS{1'b0}};
    count_increment[COUNT_FB_RANGE] = fb_valid_reg[2] && fb_drop_range_reg;
    count_increment[COUNT_FB_TYPE] = fb_valid_reg[2] && fb_drop_type_reg;
    count_increment[COUNT_FB_TRIM_DISABLED] = fb_valid_reg[2] && fb_drop_trim_reg;
    count_increment[COUNT_FB_TS_FUTURE] = fb_valid_reg[2] && fb_ts_future_reg;
    count_increment[COUNT_FB_TS_OLD] = fb_valid_reg[2] && fb_ts_old_reg;
    count_increment[COUNT_FB_INACTIVE] = fb_valid_reg[2] && fb_drop_inactive;
    count_increment[COUNT_FB_GENERATION] = fb_valid_reg[2] && fb_drop_generation;
    count_increment[COUNT_FB_PATH] = fb_valid_reg[2] && fb_drop_path;
    count_increment[COUNT_RTT_FLOOR] = fb_valid_reg[3] && fb_floor_reject;
    count_increment[COUNT_RTT_OUTLIER] = fb_valid_reg[4] && fb_outlier;
    count_increment[COUNT_FB_ACKED_CLAMP] = fb_acked_clamp_count;
    count_increment[COUNT_FB_WRITTEN_OFF] = fb_written_off_count;
  end

  assign window_valid = fb_valid_reg[APPLY_STAGE];
  assign window_sequence = fb_sequence_reg[APPLY_STAGE];

endmodule
