module lcc_timeout_op #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter MP_EN     = 1
) (
    clk,
    rst,
    s_valid,
    s_conn,
    s_node_incarnation,
    s_time,
    s_profile,
    s_active,
    s_incarnation,
    s_cwnd,
    s_inflight,
    s_ai_count,
    s_srtt,
    s_state,
    s_pending,
    s_head_length,
    s_next_release,
    s_row,
    s_timer,
    m_marks,
    m_valid,
    m_conn,
    m_cwnd,
    m_inflight,
    m_ai_count,
    m_state,
    m_row_valid,
    m_row,
    m_timer,
    m_probe_valid,
    m_probe_record,
    m_schedule_valid,
    m_schedule_time,
    m_insert_valid,
    m_insert_node,
    m_insert_tick,
    m_count_timeout,
    m_count_probe,
    m_path_timeouts
);

  `include "lcc_defs.vh"

  localparam CONN_BITS = $clog2(NUM_CONN);
  localparam SLOT_INDEX_WIDTH = PATH_FIELD_WIDTH;
  localparam PRODUCT_WIDTH = RTT_WIDTH + MULTIPLE_WIDTH;
  localparam SHIFTED_WIDTH = RTO_WIDTH + (1 << BACKOFF_WIDTH) - 1;
  localparam [TIME32_WIDTH-1:0] BOUNDARY_OFFSET = DECISION_LATENCY_NS;
  localparam [TIMER_TICK_WIDTH-1:0] HALF_TICKS = 1 << (TIMER_TICK_WIDTH - 1);
  localparam [FIRE_COUNT_WIDTH-1:0] FIRE_COUNT_MAX = 2'd2;
  localparam integer USED_BOUND = (MP_EN != 0) ? NUM_PATHS : 1;

  input wire clk;
  input wire rst;
  input wire s_valid;
  input wire [$clog2(NUM_CONN)-1:0] s_conn;
  input wire s_node_incarnation;
  input wire [31:0] s_time;
  // A class profile is passed whole, and only the window, path and timer fields are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PROFILE_WIDTH-1:0] s_profile;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_active;
  input wire s_incarnation;
  input wire [CWND_WIDTH-1:0] s_cwnd;
  input wire [CWND_WIDTH-1:0] s_inflight;
  input wire [CWND_WIDTH-1:0] s_ai_count;
  input wire [SRTT_WIDTH-1:0] s_srtt;
  input wire [STATE_WIDTH-1:0] s_state;
  input wire [COUNT_WIDTH-1:0] s_pending;
  input wire [LENGTH_WIDTH-1:0] s_head_length;
  input wire [TIME32_WIDTH-1:0] s_next_release;
  input wire [NUM_PATHS*SLOT_WIDTH-1:0] s_row;
  input wire [TIMER_WIDTH-1:0] s_timer;
  // the timer marks of the operation, at its input stage
  output wire [TIMER_MARKS_WIDTH-1:0] m_marks;
  output wire m_valid;
  output wire [$clog2(NUM_CONN)-1:0] m_conn;
  output wire [CWND_WIDTH-1:0] m_cwnd;
  output wire [CWND_WIDTH-1:0] m_inflight;
  output wire [CWND_WIDTH-1:0] m_ai_count;
  output wire [STATE_WIDTH-1:0] m_state;
  // the checked path row, one cycle after the data stage
  output wire m_row_valid;
  output wire [NUM_PATHS*SLOT_WIDTH-1:0] m_row;
  output wire [TIMER_WIDTH-1:0] m_timer;
  output wire m_probe_valid;
  output wire [TXGNT_WIDTH-1:0] m_probe_record;
  output wire m_schedule_valid;
  output wire [TIME32_WIDTH-1:0] m_schedule_time;
  output wire m_insert_valid;
  output wire [$clog2(NUM_CONN):0] m_insert_node;
  output wire [TIMER_TICK_WIDTH-1:0] m_insert_tick;
  output wire m_count_timeout;
  output wire m_count_probe;
  output wire [PATH_COUNT_WIDTH-1:0] m_path_timeouts;

  // srtt_eff, as every operation bounds it
  function automatic [SRTT_WIDTH-1:0] srtt_bounded;
    input [SRTT_WIDTH-1:0] srtt_value;
    input [RTT_WIDTH-1:0] floor_value;
    reg [SRTT_WIDTH-1:0] low;
    begin
      low = {
        (floor_value == 0) ? {{(RTT_WIDTH - 1) {1'b0}}, 1'b1} : floor_value,
        {SRTT_FRACTION_BITS{1'b0}}
      };
      srtt_bounded = (srtt_value != 0 && srtt_value < low) ? low : srtt_value;
    end
  endfunction

  // profile fields
  wire [CWND_WIDTH-1:0] cwnd_min = s_profile[PROFILE_CWND_MIN_LSB+:CWND_WIDTH];
  wire [CWND_WIDTH-1:0] cwnd_max = s_profile[PROFILE_CWND_MAX_LSB+:CWND_WIDTH];
  wire [RTT_WIDTH-1:0] rtt_floor = s_profile[PROFILE_RTT_FLOOR_LSB+:RTT_WIDTH];
  wire [PATH_COUNT_WIDTH-1:0] path_count = s_profile[PROFILE_PATH_COUNT_LSB+:PATH_COUNT_WIDTH];
  wire [BAD_COUNT_WIDTH-1:0] bad_limit = s_profile[PROFILE_BAD_LIMIT_LSB+:BAD_COUNT_WIDTH];
  wire [RTO_WIDTH-1:0] rto_min = s_profile[PROFILE_RTO_MIN_LSB+:RTO_WIDTH];
  wire [MULTIPLE_WIDTH-1:0] rto_multiple = s_profile[PROFILE_RTO_MULTIPLE_LSB+:MULTIPLE_WIDTH];
  wire [BACKOFF_WIDTH-1:0] backoff_max = s_profile[PROFILE_BACKOFF_MAX_LSB+:BACKOFF_WIDTH];
  wire [RTO_WIDTH-1:0] rto_max = s_profile[PROFILE_RTO_MAX_LSB+:RTO_WIDTH];

  // timer fields
  wire [CWND_WIDTH-1:0] inflight_old = s_timer[TIMER_INFLIGHT_OLD_LSB+:CWND_WIDTH];
  wire [TIME32_WIDTH-1:0] boundary = s_timer[TIMER_BOUNDARY_LSB+:TIME32_WIDTH];
  wire [FIRE_COUNT_WIDTH-1:0] fire_count = s_timer[TIMER_FIRE_COUNT_LSB+:FIRE_COUNT_WIDTH];
  wire [BACKOFF_WIDTH-1:0] backoff = s_timer[TIMER_BACKOFF_LSB+:BACKOFF_WIDTH];
  wire progress = s_timer[TIMER_PROGRESS_BIT];
  wire [SLOT_MASK_WIDTH-1:0] carried = s_timer[TIMER_CARRIED_LSB+:SLOT_MASK_WIDTH];
  reg [SLOT_MASK_WIDTH-1:0] exposed;
  reg [SLOT_MASK_WIDTH-1:0] heard;
  reg [SLOT_MASK_WIDTH-1:0] dormant;
  wire probed = s_timer[TIMER_PROBED_BIT];
  wire [PATH_FIELD_WIDTH-1:0] probed_slot = s_timer[TIMER_PROBE_NEXT_LSB+:PATH_FIELD_WIDTH] - 1'b1;
  wire [SLOT_MASK_WIDTH-1:0] probed_mask = {{(SLOT_MASK_WIDTH - 1) {1'b0}}, probed} << probed_slot;

  // step 0 and 1, stale and idle fires
  wire stale = !s_active || s_incarnation != s_node_incarnation;
  // The store keeps the new bucket as inflight and the old one apart.
  wire idle = s_inflight == {CWND_WIDTH{1'b0}} && inflight_old == {CWND_WIDTH{1'b0}};
  wire timed_out = !stale && !idle && !progress;

  // used slots
  reg [SLOT_MASK_WIDTH-1:0] used;
  integer used_index;

  always @* begin
    used = {SLOT_MASK_WIDTH{1'b0}};
    for (used_index = 0; used_index < NUM_PATHS; used_index = used_index + 1) begin
      used[used_index] = used_index < USED_BOUND && used_index < path_count;
    end
  end

  // step 3, path check
  reg [NUM_PATHS*SLOT_WIDTH-1:0] row_checked;
  reg [NUM_PATHS*SLOT_WIDTH-1:0] row_rested;
  reg [SLOT_MASK_WIDTH-1:0] probing_in;
  reg [SLOT_MASK_WIDTH-1:0] slot_timed_out;
  reg [SLOT_MASK_WIDTH-1:0] slot_charged;
  reg [SLOT_MASK_WIDTH-1:0] slot_recycled;
  reg [SLOT_MASK_WIDTH-1:0] slot_probing;
  reg [BAD_COUNT_WIDTH-1:0] bad_charged[0:NUM_PATHS-1];

  // A slot is checked only while the connection sent in the period, so that
  // a connection that sent nothing keeps its slots in the draw.
  wire some_slot_sent = ((carried | heard) & used) != {SLOT_MASK_WIDTH{1'b0}};
  wire [SLOT_MASK_WIDTH-1:0] slot_open = used & ~probing_in & ~exposed;
  wire [SLOT_MASK_WIDTH-1:0] slot_unheard = slot_open & ~heard;
  wire [SLOT_MASK_WIDTH-1:0] slot_idle = slot_unheard & ~carried;
  wire [SLOT_MASK_WIDTH-1:0] slot_candidate = {SLOT_MASK_WIDTH{some_slot_sent}} & slot_unheard & dormant;
  // the last open slots are not checked all at once
  wire keep_open = (slot_open & ~slot_candidate) == {SLOT_MASK_WIDTH{1'b0}};
  wire [SLOT_MASK_WIDTH-1:0] slot_checked = keep_open ? {SLOT_MASK_WIDTH{1'b0}} : slot_candidate;
  wire [SLOT_MASK_WIDTH-1:0] dormant_next = slot_idle & ~slot_checked
      & ({SLOT_MASK_WIDTH{some_slot_sent}} | dormant);

  always @* begin : path_check
    integer slot;
    reg [BAD_COUNT_WIDTH-1:0] bad;
    slot_timed_out = {SLOT_MASK_WIDTH{1'b0}};
    slot_charged   = {SLOT_MASK_WIDTH{1'b0}};
    slot_recycled  = {SLOT_MASK_WIDTH{1'b0}};
    for (slot = 0; slot < SLOT_MASK_WIDTH; slot = slot + 1) begin
      probing_in[slot] = slot < NUM_PATHS && s_row[(slot%NUM_PATHS)*SLOT_WIDTH+SLOT_PROBING_BIT];
      dormant[slot] = slot < NUM_PATHS && s_row[(slot%NUM_PATHS)*SLOT_WIDTH+SLOT_DORMANT_BIT];
      exposed[slot] = slot < NUM_PATHS && s_row[(slot%NUM_PATHS)*SLOT_WIDTH+SLOT_EXPOSED_BIT];
      heard[slot] = slot < NUM_PATHS && s_row[(slot%NUM_PATHS)*SLOT_WIDTH+SLOT_HEARD_BIT];
    end
    for (slot = 0; slot < NUM_PATHS; slot = slot + 1) begin
      bad = s_row[slot*SLOT_WIDTH+SLOT_BAD_LSB+:BAD_COUNT_WIDTH];
      slot_timed_out[slot] = used[slot] && exposed[slot];
      // the probe of the last active fire went unanswered
      slot_charged[slot] = slot_timed_out[slot]
          || (probed_mask[slot] && used[slot] && probing_in[slot]);
      if (slot_charged[slot] && bad != {BAD_COUNT_WIDTH{1'b1}}) begin
        bad = bad + 1'b1;
      end
      bad_charged[slot] = bad;
      slot_recycled[slot] = slot_charged[slot] && bad >= bad_limit;
    end
  end

  always @* begin : path_result
    integer slot;
    row_checked  = s_row;
    row_rested   = s_row;
    slot_probing = {SLOT_MASK_WIDTH{1'b0}};
    for (slot = 0; slot < NUM_PATHS; slot = slot + 1) begin
      row_rested[slot*SLOT_WIDTH+SLOT_DORMANT_BIT] = 1'b0;
      row_rested[slot*SLOT_WIDTH+SLOT_EXPOSED_BIT] = 1'b0;
      row_rested[slot*SLOT_WIDTH+SLOT_HEARD_BIT] = 1'b0;
      if (slot_timed_out[slot]) begin
        row_checked[slot*SLOT_WIDTH+SLOT_SCORE_LSB+:SCORE_WIDTH] = {SCORE_WIDTH{1'b0}};
        row_checked[slot*SLOT_WIDTH+SLOT_PROBING_BIT] = 1'b1;
      end
      if (slot_charged[slot]) begin
        row_checked[slot*SLOT_WIDTH+SLOT_BAD_LSB+:BAD_COUNT_WIDTH] = bad_charged[slot];
      end
      if (slot_recycled[slot]) begin
        row_checked[slot*SLOT_WIDTH+SLOT_EPOCH_LSB+:EPOCH_WIDTH] =
            s_row[slot*SLOT_WIDTH+SLOT_EPOCH_LSB+:EPOCH_WIDTH] + 1'b1;
        row_checked[slot*SLOT_WIDTH+SLOT_SCORE_LSB+:SCORE_WIDTH] = {SCORE_WIDTH{1'b0}};
        row_checked[slot*SLOT_WIDTH+SLOT_BAD_LSB+:BAD_COUNT_WIDTH] = {BAD_COUNT_WIDTH{1'b0}};
        row_checked[slot*SLOT_WIDTH+SLOT_PROBING_BIT] = 1'b1;
      end
      if (slot_checked[slot]) begin
        row_checked[slot*SLOT_WIDTH+SLOT_PROBING_BIT] = 1'b1;
      end
      row_checked[slot*SLOT_WIDTH+SLOT_DORMANT_BIT] = dormant_next[slot];
      row_checked[slot*SLOT_WIDTH+SLOT_EXPOSED_BIT] = carried[slot] && used[slot];
      row_checked[slot*SLOT_WIDTH+SLOT_HEARD_BIT] = 1'b0;
      slot_probing[slot] = used[slot] && row_checked[slot*SLOT_WIDTH+SLOT_PROBING_BIT];
    end
  end

  // A slot whose grants of the period are still to be judged waits a fire
  // for its probe, unless every used slot probes.
  wire every_slot_probing = (used & ~slot_probing) == {SLOT_MASK_WIDTH{1'b0}};
  wire [SLOT_MASK_WIDTH-1:0] slot_due = slot_probing
      & (~(carried | heard) | {SLOT_MASK_WIDTH{every_slot_probing}});

  // stage 1
  reg a_valid_reg;
  reg a_stale_reg;
  reg a_idle_reg;
  reg a_timed_out_reg;
  reg [CONN_BITS-1:0] a_conn_reg;
  reg a_node_incarnation_reg;
  reg [TIME32_WIDTH-1:0] a_time_reg;
  reg [CWND_WIDTH-1:0] a_cwnd_reg;
  reg [CWND_WIDTH-1:0] a_cwnd_bounded_reg;
  reg [CWND_WIDTH-1:0] a_inflight_reg;
  reg [CWND_WIDTH-1:0] a_total_reg;
  reg [CWND_WIDTH-1:0] a_ai_count_reg;
  reg [STATE_WIDTH-1:0] a_state_reg;
  reg [COUNT_WIDTH-1:0] a_pending_reg;
  reg [LENGTH_WIDTH-1:0] a_head_length_reg;
  reg [TIME32_WIDTH-1:0] a_next_release_reg;
  reg [NUM_PATHS*SLOT_WIDTH-1:0] a_row_reg;
  reg [SLOT_MASK_WIDTH-1:0] a_timed_out_slots_reg;
  reg [SLOT_MASK_WIDTH-1:0] a_probing_reg;
  reg [SLOT_MASK_WIDTH-1:0] a_due_reg;
  reg [SLOT_MASK_WIDTH-1:0] a_used_reg;
  reg [TIMER_WIDTH-1:0] a_timer_reg;
  reg [ENTROPY_WIDTH-1:0] a_hash_reg;
  // the period drops the fraction of a tick
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PRODUCT_WIDTH-1:0] a_product_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [RTO_WIDTH-1:0] a_rto_min_reg;
  reg [RTO_WIDTH-1:0] a_rto_max_reg;

  wire [CWND_WIDTH-1:0] cwnd_low = s_cwnd < cwnd_min ? cwnd_min : s_cwnd;
  wire [CWND_WIDTH-1:0] cwnd_bounded = cwnd_low > cwnd_max ? cwnd_max : cwnd_low;
  // the period uses whole nanoseconds of srtt
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SRTT_WIDTH-1:0] srtt_eff = srtt_bounded(s_srtt, rtt_floor);
  /* verilator lint_on UNUSEDSIGNAL */
  // A time-out also brings a stored backoff above a lowered BACKOFF_MAX down
  // to it, while a fire with progress keeps it.
  wire [BACKOFF_WIDTH-1:0] backoff_next = !timed_out ? backoff
      : (backoff < backoff_max) ? backoff + 1'b1 : backoff_max;
  reg [TIMER_WIDTH-1:0] timer_checked;

  always @* begin
    timer_checked = s_timer;
    if (stale) begin
      timer_checked[TIMER_LINKED_LSB+s_node_incarnation] = 1'b0;
    end else begin
      timer_checked[TIMER_CARRIED_LSB+:SLOT_MASK_WIDTH] = {SLOT_MASK_WIDTH{1'b0}};
      if (idle) begin
        timer_checked[TIMER_FIRE_COUNT_LSB+:FIRE_COUNT_WIDTH] = {FIRE_COUNT_WIDTH{1'b0}};
      end else begin
        timer_checked[TIMER_INFLIGHT_OLD_LSB+:CWND_WIDTH] = s_inflight;
        timer_checked[TIMER_BOUNDARY_OLD_LSB+:TIME32_WIDTH] = boundary;
        timer_checked[TIMER_BOUNDARY_LSB+:TIME32_WIDTH] = s_time + BOUNDARY_OFFSET;
        if (fire_count != FIRE_COUNT_MAX) begin
          timer_checked[TIMER_FIRE_COUNT_LSB+:FIRE_COUNT_WIDTH] = fire_count + 1'b1;
        end
        timer_checked[TIMER_BACKOFF_LSB+:BACKOFF_WIDTH] = backoff_next;
        timer_checked[TIMER_PROGRESS_BIT] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= s_valid;
    end
    a_stale_reg            <= stale;
    a_idle_reg             <= idle;
    a_timed_out_reg        <= timed_out;
    a_conn_reg             <= s_conn;
    a_node_incarnation_reg <= s_node_incarnation;
    a_time_reg             <= s_time;
    a_cwnd_reg             <= timed_out ? cwnd_min : s_cwnd;
    a_cwnd_bounded_reg     <= timed_out ? cwnd_min : cwnd_bounded;
    a_inflight_reg         <= (stale || idle) ? s_inflight : {CWND_WIDTH{1'b0}};
    a_total_reg            <= s_inflight;
    a_ai_count_reg         <= timed_out ? {CWND_WIDTH{1'b0}} : s_ai_count;
    a_state_reg            <= s_state;
    a_pending_reg          <= s_pending;
    a_head_length_reg      <= s_head_length;
    a_next_release_reg     <= s_next_release;
    a_row_reg              <= stale ? s_row : idle ? row_rested : row_checked;
    a_timed_out_slots_reg  <= (stale || idle) ? {SLOT_MASK_WIDTH{1'b0}} : slot_timed_out;
    a_probing_reg          <= slot_probing;
    a_due_reg              <= slot_due;
    a_used_reg             <= used;
    a_timer_reg            <= timer_checked;
    a_hash_reg             <= {{(ENTROPY_WIDTH - CONN_BITS) {1'b0}}, s_conn} * ENTROPY_MULTIPLIER;
    a_product_reg          <= srtt_eff[SRTT_FRACTION_BITS+:RTT_WIDTH] * rto_multiple;
    a_rto_min_reg          <= rto_min;
    a_rto_max_reg          <= rto_max;
  end

  // step 5, probe target
  localparam ENTRY_WIDTH = 1 + SCORE_WIDTH + SLOT_INDEX_WIDTH;

  // the better of two slots, the left one on equal scores
  function automatic [ENTRY_WIDTH-1:0] better;
    input [ENTRY_WIDTH-1:0] left;
    input [ENTRY_WIDTH-1:0] right;
    begin
      better = (right[ENTRY_WIDTH-1] && (!left[ENTRY_WIDTH-1]
          || right[SLOT_INDEX_WIDTH+:SCORE_WIDTH] > left[SLOT_INDEX_WIDTH+:SCORE_WIDTH])) ? right : left;
    end
  endfunction

  wire [SLOT_MASK_WIDTH-1:0] live = a_used_reg & ~a_probing_reg;
  wire [SLOT_INDEX_WIDTH-1:0] probe_next = a_timer_reg[TIMER_PROBE_NEXT_LSB+:SLOT_INDEX_WIDTH];
  wire [2*SLOT_MASK_WIDTH-1:0] due_twice = {a_due_reg, a_due_reg};
  wire [SLOT_MASK_WIDTH-1:0] due_rotated = due_twice[{1'b0, probe_next}+:SLOT_MASK_WIDTH];
  reg [ENTRY_WIDTH-1:0] best_tier[0:SLOT_MASK_WIDTH-1];
  reg [ENTRY_WIDTH-1:0] first_tier[0:SLOT_MASK_WIDTH-1];
  reg [PATH_COUNT_WIDTH-1:0] count_tier[0:SLOT_MASK_WIDTH-1];
  integer candidate;
  integer tier_width;

  // Each search is a tree of pairs, four levels for sixteen slots.
  always @* begin
    for (candidate = 0; candidate < SLOT_MASK_WIDTH; candidate = candidate + 1) begin
      best_tier[candidate] = {
        live[candidate],
        candidate < NUM_PATHS ? a_row_reg[(candidate%NUM_PATHS)*SLOT_WIDTH+SLOT_SCORE_LSB+:SCORE_WIDTH]
            : {SCORE_WIDTH{1'b0}},
        candidate[SLOT_INDEX_WIDTH-1:0]
      };
      first_tier[candidate] = {
        due_rotated[candidate], {SCORE_WIDTH{1'b0}}, candidate[SLOT_INDEX_WIDTH-1:0]
      };
      count_tier[candidate] = {{(PATH_COUNT_WIDTH - 1) {1'b0}}, a_timed_out_slots_reg[candidate]};
    end
    for (tier_width = SLOT_MASK_WIDTH / 2; tier_width >= 1; tier_width = tier_width / 2) begin
      for (candidate = 0; candidate < tier_width; candidate = candidate + 1) begin
        best_tier[candidate]  = better(best_tier[2*candidate], best_tier[2*candidate+1]);
        first_tier[candidate] = better(first_tier[2*candidate], first_tier[2*candidate+1]);
        count_tier[candidate] = count_tier[2*candidate] + count_tier[2*candidate+1];
      end
    end
  end

  wire best_found = best_tier[0][ENTRY_WIDTH-1];
  wire [SLOT_INDEX_WIDTH-1:0] best_slot = best_tier[0][SLOT_INDEX_WIDTH-1:0];
  wire probing_found = first_tier[0][ENTRY_WIDTH-1];
  wire [SLOT_INDEX_WIDTH-1:0] probing_slot = probe_next + first_tier[0][SLOT_INDEX_WIDTH-1:0];
  wire [PATH_COUNT_WIDTH-1:0] timed_out_total = count_tier[0];

  wire [RTO_WIDTH-1:0] product_ticks = {
    {(RTO_WIDTH + TIMER_TICK_SHIFT - PRODUCT_WIDTH) {1'b0}},
    a_product_reg[PRODUCT_WIDTH-1:TIMER_TICK_SHIFT]
  };
  wire [RTO_WIDTH-1:0] period_base = product_ticks > a_rto_min_reg ? product_ticks : a_rto_min_reg;
  wire [TIME32_WIDTH-1:0] release_ahead = a_next_release_reg - a_time_reg;
  wire schedule_late = release_ahead[TIME32_WIDTH-1];
  // wake, the head fits or nothing is in flight
  wire [CWND_WIDTH:0] wake_need = {1'b0, a_total_reg}
      + {{(CWND_WIDTH + 1 - LENGTH_WIDTH) {1'b0}}, a_head_length_reg};
  wire wake_insert = a_state_reg == STATE_PARKED && a_pending_reg != {COUNT_WIDTH{1'b0}}
      && (a_total_reg == {CWND_WIDTH{1'b0}} || wake_need <= {1'b0, a_cwnd_bounded_reg});

  // stage 2
  reg b_valid_reg;
  reg b_stale_reg;
  reg b_active_reg;
  reg b_timed_out_reg;
  reg [CONN_BITS-1:0] b_conn_reg;
  reg b_node_incarnation_reg;
  reg [TIME32_WIDTH-1:0] b_time_reg;
  reg [CWND_WIDTH-1:0] b_cwnd_reg;
  reg [CWND_WIDTH-1:0] b_inflight_reg;
  reg [CWND_WIDTH-1:0] b_ai_count_reg;
  reg [STATE_WIDTH-1:0] b_state_reg;
  reg [NUM_PATHS*SLOT_WIDTH-1:0] b_row_reg;
  reg [TIMER_WIDTH-1:0] b_timer_reg;
  reg [ENTROPY_WIDTH-1:0] b_hash_reg;
  reg b_probe_reg;
  reg b_probe_advances_reg;
  reg [SLOT_INDEX_WIDTH-1:0] b_target_reg;
  reg b_schedule_reg;
  reg [TIME32_WIDTH-1:0] b_schedule_time_reg;
  reg [RTO_WIDTH-1:0] b_base_reg;
  reg [RTO_WIDTH-1:0] b_rto_max_reg;
  reg [PATH_COUNT_WIDTH-1:0] b_path_timeouts_reg;

  wire probe_best = a_timed_out_reg && best_found;
  wire probe_probing = !a_stale_reg && !a_idle_reg && !probe_best && probing_found;

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
    b_stale_reg <= a_stale_reg;
    b_active_reg <= !a_stale_reg && !a_idle_reg;
    b_timed_out_reg <= a_timed_out_reg;
    b_conn_reg <= a_conn_reg;
    b_node_incarnation_reg <= a_node_incarnation_reg;
    b_time_reg <= a_time_reg;
    b_cwnd_reg <= a_cwnd_reg;
    b_inflight_reg <= a_inflight_reg;
    b_ai_count_reg <= a_ai_count_reg;
    b_state_reg <= a_state_reg;
    b_row_reg <= a_row_reg;
    b_timer_reg <= a_timer_reg;
    b_hash_reg <= a_hash_reg;
    b_probe_reg <= probe_best || probe_probing;
    b_probe_advances_reg <= probe_probing;
    b_target_reg <= probe_best ? best_slot : probing_slot;
    b_schedule_reg <= !a_stale_reg && !a_idle_reg && a_state_reg == STATE_PARKED
        && (a_timed_out_reg || wake_insert);
    b_schedule_time_reg <= schedule_late ? a_time_reg : a_next_release_reg;
    b_base_reg <= period_base;
    b_rto_max_reg <= a_rto_max_reg;
    b_path_timeouts_reg <= timed_out_total;
  end

  // probe record and the period
  wire [EPOCH_WIDTH-1:0] target_epoch = b_row_reg[b_target_reg*SLOT_WIDTH+SLOT_EPOCH_LSB+:EPOCH_WIDTH];
  wire [ENTROPY_WIDTH-1:0] probe_entropy = b_hash_reg
      ^ {target_epoch, b_target_reg, target_epoch, b_target_reg};
  // the release time field carries the low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TIME32_WIDTH-1:0] probe_time = b_time_reg + BOUNDARY_OFFSET;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BACKOFF_WIDTH-1:0] backoff_after = b_timer_reg[TIMER_BACKOFF_LSB+:BACKOFF_WIDTH];
  wire [SHIFTED_WIDTH-1:0] period_shifted = {{(SHIFTED_WIDTH - RTO_WIDTH) {1'b0}}, b_base_reg}
      << backoff_after;
  wire [RTO_WIDTH-1:0] period = period_shifted > {{(SHIFTED_WIDTH - RTO_WIDTH) {1'b0}}, b_rto_max_reg}
      ? b_rto_max_reg : period_shifted[RTO_WIDTH-1:0];
  reg [TIMER_WIDTH-1:0] timer_probed;

  always @* begin
    timer_probed = b_timer_reg;
    if (b_probe_advances_reg) begin
      timer_probed[TIMER_PROBE_NEXT_LSB+:SLOT_INDEX_WIDTH] = b_target_reg + 1'b1;
    end
    if (b_active_reg) begin
      timer_probed[TIMER_PROBED_BIT] = b_probe_advances_reg;
    end
  end

  // stage 3
  reg c_valid_reg;
  reg c_stale_reg;
  reg c_timed_out_reg;
  reg [CONN_BITS-1:0] c_conn_reg;
  reg c_node_incarnation_reg;
  reg [TIMER_TICK_WIDTH-1:0] c_tick_reg;
  reg [CWND_WIDTH-1:0] c_cwnd_reg;
  reg [CWND_WIDTH-1:0] c_inflight_reg;
  reg [CWND_WIDTH-1:0] c_ai_count_reg;
  reg [STATE_WIDTH-1:0] c_state_reg;
  reg [TIMER_WIDTH-1:0] c_timer_reg;
  reg c_probe_reg;
  reg [TXGNT_WIDTH-1:0] c_probe_record_reg;
  reg c_schedule_reg;
  reg [TIME32_WIDTH-1:0] c_schedule_time_reg;
  reg [RTO_WIDTH-1:0] c_period_reg;
  reg [PATH_COUNT_WIDTH-1:0] c_path_timeouts_reg;

  always @(posedge clk) begin
    if (rst) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
    c_stale_reg <= b_stale_reg;
    c_timed_out_reg <= b_timed_out_reg;
    c_conn_reg <= b_conn_reg;
    c_node_incarnation_reg <= b_node_incarnation_reg;
    c_tick_reg <= b_time_reg[TIMER_TICK_SHIFT+:TIMER_TICK_WIDTH];
    c_cwnd_reg <= b_cwnd_reg;
    c_inflight_reg <= b_inflight_reg;
    c_ai_count_reg <= b_ai_count_reg;
    c_state_reg <= b_schedule_reg ? STATE_SCHEDULED : b_state_reg;
    c_timer_reg <= timer_probed;
    c_probe_reg <= b_probe_reg;
    c_probe_record_reg <= {
      probe_time[RELEASE_FIELD_WIDTH-1:0],
      {LENGTH_WIDTH{1'b0}},
      probe_entropy,
      {{(CONN_FIELD_WIDTH - CONN_BITS) {1'b0}}, b_conn_reg},
      KIND_PROBE
    };
    c_schedule_reg <= b_schedule_reg;
    c_schedule_time_reg <= b_schedule_time_reg;
    c_period_reg <= period;
    c_path_timeouts_reg <= b_path_timeouts_reg;
  end

  // step 7, next fire
  wire [TIMER_TICK_WIDTH-1:0] due = c_timer_reg[TIMER_DUE_LSB+:TIMER_TICK_WIDTH];
  wire [TIMER_TICK_WIDTH-1:0] period_ticks = {
    {(TIMER_TICK_WIDTH - RTO_WIDTH) {1'b0}}, c_period_reg
  };
  wire [TIMER_TICK_WIDTH-1:0] due_next = due + period_ticks;
  wire [TIMER_TICK_WIDTH-1:0] now_next = c_tick_reg + period_ticks;
  wire [TIMER_TICK_WIDTH-1:0] due_ahead = due_next - c_tick_reg;
  wire due_future = due_ahead != {TIMER_TICK_WIDTH{1'b0}} && due_ahead < HALF_TICKS;
  wire [TIMER_TICK_WIDTH-1:0] fire_next = due_future ? due_next : now_next;
  reg [TIMER_WIDTH-1:0] timer_final;

  always @* begin
    timer_final = c_timer_reg;
    if (!c_stale_reg) begin
      timer_final[TIMER_DUE_LSB+:TIMER_TICK_WIDTH] = fire_next;
    end
  end

  // stage 4, results
  reg d_valid_reg;
  reg d_stale_reg;
  reg d_timed_out_reg;
  reg [CONN_BITS-1:0] d_conn_reg;
  reg d_node_incarnation_reg;
  reg [CWND_WIDTH-1:0] d_cwnd_reg;
  reg [CWND_WIDTH-1:0] d_inflight_reg;
  reg [CWND_WIDTH-1:0] d_ai_count_reg;
  reg [STATE_WIDTH-1:0] d_state_reg;
  reg [TIMER_WIDTH-1:0] d_timer_reg;
  reg d_probe_reg;
  reg [TXGNT_WIDTH-1:0] d_probe_record_reg;
  reg d_schedule_reg;
  reg [TIME32_WIDTH-1:0] d_schedule_time_reg;
  reg [TIMER_TICK_WIDTH-1:0] d_fire_reg;
  reg [PATH_COUNT_WIDTH-1:0] d_path_timeouts_reg;

  always @(posedge clk) begin
    if (rst) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= c_valid_reg;
    end
    d_stale_reg            <= c_stale_reg;
    d_timed_out_reg        <= c_timed_out_reg;
    d_conn_reg             <= c_conn_reg;
    d_node_incarnation_reg <= c_node_incarnation_reg;
    d_cwnd_reg             <= c_cwnd_reg;
    d_inflight_reg         <= c_inflight_reg;
    d_ai_count_reg         <= c_ai_count_reg;
    d_state_reg            <= c_state_reg;
    d_timer_reg            <= timer_final;
    d_probe_reg            <= c_probe_reg;
    d_probe_record_reg     <= c_probe_record_reg;
    d_schedule_reg         <= c_schedule_reg;
    d_schedule_time_reg    <= c_schedule_time_reg;
    d_fire_reg             <= fire_next;
    d_path_timeouts_reg    <= c_path_timeouts_reg;
  end

  assign m_marks          = timer_checked[TIMER_BOUNDARY_LSB+:TIMER_MARKS_WIDTH];
  assign m_valid          = d_valid_reg;
  assign m_conn           = d_conn_reg;
  assign m_cwnd           = d_cwnd_reg;
  assign m_inflight       = d_inflight_reg;
  assign m_ai_count       = d_ai_count_reg;
  assign m_state          = d_state_reg;
  assign m_row_valid      = a_valid_reg;
  assign m_row            = a_row_reg;
  assign m_timer          = d_timer_reg;
  assign m_probe_valid    = d_valid_reg && d_probe_reg;
  assign m_probe_record   = d_probe_record_reg;
  assign m_schedule_valid = d_valid_reg && d_schedule_reg;
  assign m_schedule_time  = d_schedule_time_reg;
  assign m_insert_valid   = d_valid_reg && !d_stale_reg;
  assign m_insert_node    = {d_node_incarnation_reg, d_conn_reg};
  assign m_insert_tick    = d_fire_reg;
  assign m_count_timeout  = d_valid_reg && d_timed_out_reg;
  assign m_count_probe    = d_valid_reg && d_probe_reg;
  assign m_path_timeouts  = d_valid_reg ? d_path_timeouts_reg : {PATH_COUNT_WIDTH{1'b0}};

endmodule
