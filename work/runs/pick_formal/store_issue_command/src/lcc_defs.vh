// Included inside a module body. Localparams only, so each module gets its own copy.
// Each module uses only some of them, so unused ones are not reported.
/* verilator lint_off UNUSEDPARAM */

// record widths
localparam TXREQ_WIDTH = 64;
localparam TXGNT_WIDTH = 64;
localparam FB_WIDTH = 128;

// common field widths
localparam CONN_FIELD_WIDTH = 13;
localparam LENGTH_WIDTH = 14;
localparam CLASS_WIDTH = 3;
localparam NUM_CLASSES = 8;
localparam GENERATION_WIDTH = 8;
localparam PATH_FIELD_WIDTH = 4;
localparam FB_TYPE_WIDTH = 3;
localparam ACKED_BYTES_WIDTH = 20;
localparam ACKED_PACKETS_WIDTH = 8;
localparam ECN_COUNT_WIDTH = 8;
localparam ECHO_WIDTH = 32;
localparam KIND_WIDTH = 2;
localparam ENTROPY_WIDTH = 16;
localparam REASON_WIDTH = 8;
localparam RELEASE_FIELD_WIDTH = 19;

// txreq layout
localparam TXREQ_CONN_LSB = 0;
localparam TXREQ_LENGTH_LSB = 13;
localparam TXREQ_CLASS_LSB = 27;
localparam TXREQ_RESERVED_LSB = 30;

// txgnt layout
localparam TXGNT_KIND_LSB = 0;
localparam TXGNT_CONN_LSB = 2;
localparam TXGNT_ENTROPY_LSB = 15;
localparam TXGNT_LENGTH_LSB = 31;
localparam TXGNT_RELEASE_LSB = 45;

// txgnt kinds
localparam KIND_GRANT = 2'd0;
localparam KIND_PROBE = 2'd1;
localparam KIND_REJECT = 2'd2;

// reject reasons, carried in the low byte of the entropy field
localparam REJECT_RANGE = 8'd1;
localparam REJECT_LENGTH = 8'd2;
localparam REJECT_INACTIVE = 8'd3;
localparam REJECT_CLASS = 8'd4;
localparam REJECT_OVERSIZE = 8'd5;
localparam REJECT_PENDING = 8'd6;
localparam REJECT_WINDOW = 8'd7;
localparam REJECT_CLOSED = 8'd8;

// fb layout
localparam FB_CONN_LSB = 0;
localparam FB_GENERATION_LSB = 13;
localparam FB_PATH_LSB = 21;
localparam FB_TYPE_LSB = 25;
localparam FB_ACKED_BYTES_LSB = 28;
localparam FB_ACKED_PACKETS_LSB = 48;
localparam FB_ECN_COUNT_LSB = 56;
localparam FB_ECHO_LSB = 64;
localparam FB_RESERVED_LSB = 96;

// fb types
localparam FB_TYPE_ACK = 3'd0;
localparam FB_TYPE_ECN = 3'd1;
localparam FB_TYPE_NACK = 3'd2;

// request length bounds
localparam LENGTH_MAX = 9216;

// error counter indices
localparam COUNT_TX_RANGE = 5'd0;
localparam COUNT_TX_LENGTH = 5'd1;
localparam COUNT_TX_INACTIVE = 5'd2;
localparam COUNT_TX_CLASS = 5'd3;
localparam COUNT_TX_OVERSIZE = 5'd4;
localparam COUNT_TX_PENDING = 5'd5;
localparam COUNT_TX_WINDOW = 5'd6;
localparam COUNT_TX_CLOSED = 5'd7;
localparam COUNT_FB_RANGE = 5'd8;
localparam COUNT_FB_TYPE = 5'd9;
localparam COUNT_FB_TRIM_DISABLED = 5'd10;
localparam COUNT_FB_TS_FUTURE = 5'd11;
localparam COUNT_FB_TS_OLD = 5'd12;
localparam COUNT_FB_INACTIVE = 5'd13;
localparam COUNT_FB_GENERATION = 5'd14;
localparam COUNT_FB_PATH = 5'd15;
localparam COUNT_FB_ACKED_CLAMP = 5'd16;
localparam COUNT_RTT_FLOOR = 5'd17;
localparam COUNT_RTT_OUTLIER = 5'd18;
localparam COUNT_STALE_NODE = 5'd19;
localparam COUNT_TIME_BACKWARD = 5'd20;
localparam COUNT_CMD_REFUSED = 5'd21;
localparam COUNT_APPLY_REFUSED = 5'd22;
localparam COUNT_TIMEOUT = 5'd23;
localparam COUNT_PATH_TIMEOUT = 5'd24;
localparam COUNT_PROBE = 5'd25;
localparam COUNT_FB_WRITTEN_OFF = 5'd26;
localparam COUNT_TIME_STEP_LIMITED = 5'd27;
localparam COUNT_SCRUB_RAISED = 5'd28;
localparam COUNT_SCRUB_SKIPPED = 5'd29;
localparam NUM_COUNTERS = 30;

// connection state widths
localparam CWND_WIDTH = 22;
localparam SRTT_WIDTH = 24;
localparam SRTT_FRACTION_BITS = 4;
localparam RTT_WIDTH = 20;
localparam MIN_START_WIDTH = 16;
localparam MIN_START_SHIFT = 10;
localparam ECN_FRACTION_WIDTH = 16;
localparam LAST_DECREASE_WIDTH = 24;
localparam TIME32_WIDTH = 32;
localparam PACE_WIDTH = 32;
localparam PACE_FRACTION_BITS = 16;
localparam COUNT_WIDTH = 12;

// scheduling states
localparam STATE_WIDTH = 2;
localparam STATE_IDLE = 2'd0;
localparam STATE_SCHEDULED = 2'd1;
localparam STATE_PARKED = 2'd2;

// path slot layout, 16 bits a slot, bit 11 unused
localparam SLOT_WIDTH = 16;
localparam SLOT_SCORE_LSB = 0;
localparam SLOT_EPOCH_LSB = 4;
localparam SLOT_DORMANT_BIT = 8;
localparam SLOT_EXPOSED_BIT = 9;
localparam SLOT_HEARD_BIT = 10;
localparam SLOT_BAD_LSB = 12;
localparam SLOT_PROBING_BIT = 15;
localparam SCORE_WIDTH = 4;
localparam EPOCH_WIDTH = 4;
localparam BAD_COUNT_WIDTH = 3;
localparam SCORE_MAX = 15;

// fixed latencies and timing constants
localparam DECISION_LATENCY_NS = 64;
localparam TIMER_TICK_SHIFT = 10;
localparam TIMER_TICK_WIDTH = 20;
localparam APPLY_DRAIN_CYCLES = 64;

// timer state of a connection, the part that feedback and releases write
// and the part that only timeout operations and commands write
localparam TIMER_INFLIGHT_OLD_LSB = 0;
localparam TIMER_BACKOFF_LSB = 22;
localparam TIMER_PROGRESS_BIT = 25;
localparam TIMER_CARRIED_LSB = 26;
localparam TIMER_LIVE_WIDTH = 42;
localparam TIMER_BOUNDARY_LSB = 42;
localparam TIMER_BOUNDARY_OLD_LSB = 74;
localparam TIMER_FIRE_COUNT_LSB = 106;
localparam TIMER_DUE_LSB = 108;
localparam TIMER_PROBE_NEXT_LSB = 128;
localparam TIMER_LINKED_LSB = 132;
localparam TIMER_PROBED_BIT = 134;
localparam TIMER_WIDTH = 135;
localparam TIMER_FIXED_WIDTH = TIMER_WIDTH - TIMER_LIVE_WIDTH;
localparam FIRE_COUNT_WIDTH = 2;
// boundary, boundary_old and fire_count, which a timeout operation fixes early
localparam TIMER_MARKS_WIDTH = TIMER_DUE_LSB - TIMER_BOUNDARY_LSB;
localparam SLOT_MASK_WIDTH = 16;

// connection read data, CONN_DATA0 to CONN_DATA13
localparam CONN_DATA_WORDS = 14;

// connection commands
localparam CMD_NONE = 2'd0;
localparam CMD_OPEN = 2'd1;
localparam CMD_CLOSE = 2'd2;
localparam CMD_READ = 2'd3;

// profile field widths
localparam PROFILE_WORDS = 16;
localparam WEIGHT_WIDTH = 8;
localparam GAIN_WIDTH = 16;
localparam FACTOR_WIDTH = 8;
localparam SHIFT_WIDTH = 3;
localparam MULTIPLE_WIDTH = 4;
localparam WINDOW_TIME_WIDTH = 16;
localparam PATH_COUNT_WIDTH = 5;
localparam RTO_WIDTH = 16;
localparam BACKOFF_WIDTH = 3;

// packed profile, one class, as driven from the CSR block to the datapath
localparam PROFILE_CWND_MIN_LSB = 0;
localparam PROFILE_CWND_MAX_LSB = 22;
localparam PROFILE_CWND_INIT_LSB = 44;
localparam PROFILE_AI_STEP_LSB = 66;
localparam PROFILE_RTT_FLOOR_LSB = 82;
localparam PROFILE_RTT_TARGET_LSB = 102;
localparam PROFILE_SRTT_SHIFT_LSB = 122;
localparam PROFILE_ECN_SHIFT_LSB = 125;
localparam PROFILE_OUTLIER_LSB = 128;
localparam PROFILE_MD_MAX_LSB = 132;
localparam PROFILE_TRIM_MD_LSB = 140;
localparam PROFILE_GAIN_D_LSB = 148;
localparam PROFILE_GAIN_E_LSB = 164;
localparam PROFILE_MIN_WINDOW_LSB = 180;
localparam PROFILE_PACE_MIN_LSB = 196;
localparam PROFILE_PACE_MAX_LSB = 228;
localparam PROFILE_WEIGHT_LSB = 260;
localparam PROFILE_PATH_COUNT_LSB = 268;
localparam PROFILE_PENDING_LIMIT_LSB = 273;
localparam PROFILE_SCORE_INIT_LSB = 285;
localparam PROFILE_ACK_STEP_LSB = 289;
localparam PROFILE_ECN_PENALTY_LSB = 293;
localparam PROFILE_TRIM_PENALTY_LSB = 297;
localparam PROFILE_BAD_LIMIT_LSB = 301;
localparam PROFILE_RTO_MIN_LSB = 304;
localparam PROFILE_RTO_MULTIPLE_LSB = 320;
localparam PROFILE_BACKOFF_MAX_LSB = 324;
localparam PROFILE_RTO_MAX_LSB = 327;
localparam PROFILE_WIDTH = 343;

// path selection
localparam PATH_SELECT_LATENCY = 3;
localparam RELEASE_PRODUCT_LATENCY = 2;
localparam [15:0] ENTROPY_MULTIPLIER = 16'd40503;
localparam [15:0] LFSR_SEED = 16'hACE1;
localparam [15:0] LFSR_TAPS = 16'hB400;
/* verilator lint_on UNUSEDPARAM */
