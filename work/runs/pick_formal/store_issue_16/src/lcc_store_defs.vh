// Included inside a store module body after lcc_defs.vh, in a module with the
// parameters NUM_CONN, NUM_PATHS and NUM_REQ. Each module uses only some of the
// localparams, so unused ones are not reported.
/* verilator lint_off UNUSEDPARAM */

localparam CONN_BITS = $clog2(NUM_CONN);
localparam NODE_WIDTH = CONN_BITS + 1;
localparam POOL_WIDTH = $clog2(NUM_REQ);
localparam NUM_BANKS = 4;
localparam BANK_WIDTH = 2;
localparam ADDR_WIDTH = CONN_BITS - BANK_WIDTH;
localparam BANK_DEPTH = NUM_CONN / NUM_BANKS;
localparam ROW_WIDTH = NUM_PATHS * SLOT_WIDTH;
localparam PW = PROFILE_WIDTH;

// stage plan
localparam DATA_STAGE = 2;
localparam PACE_LATENCY = 9;
localparam APPLY_STAGE = 8;
localparam SCHED_STAGE = 9;
localparam INSERT_STAGE = 10;
localparam FB_PACE_STAGE = SCHED_STAGE + PACE_LATENCY;
localparam REL_PACE_STAGE = 3;
localparam REL_PATH_STAGE = 4;
localparam ENQ_RECORD_STAGE = 3;
localparam RECORD_WRITE_STAGE = 10;
localparam QUEUE_WRITE_STAGE = 9;
localparam PACING_WRITE_STAGE = FB_PACE_STAGE + 1;
localparam PATH_WRITE_STAGE = 5;
// A timeout operation writes the path row at stage 3 and the rest at stage 6.
localparam TIMEOUT_ROW_STAGE = 3;
localparam TIMEOUT_STAGE = 6;
localparam LAST_STAGE = SCHED_STAGE + PACING_WRITE_STAGE;

localparam TYPE_FB = 2'd0;
localparam TYPE_ENQ = 2'd1;
localparam TYPE_REL = 2'd2;
localparam TYPE_CMD = 2'd3;

// record layout
localparam IDENT_WIDTH = 13;
localparam MIN_WIDTH = 36;
localparam DELAY_WIDTH = 40;
localparam DECREASE_WIDTH = LAST_DECREASE_WIDTH - TIMER_TICK_SHIFT;
localparam WINDOW_WIDTH = 66;
localparam SCHED_WIDTH = 4;
localparam IDENT_LSB = 0;
localparam MIN_LSB = IDENT_LSB + IDENT_WIDTH;
localparam DELAY_LSB = MIN_LSB + MIN_WIDTH;
localparam DECREASE_LSB = DELAY_LSB + DELAY_WIDTH;
localparam WINDOW_LSB = DECREASE_LSB + DECREASE_WIDTH;
localparam SCHED_LSB = WINDOW_LSB + WINDOW_WIDTH;
localparam TIMER_LIVE_LSB = SCHED_LSB + SCHED_WIDTH;
localparam TIMER_FIXED_LSB = TIMER_LIVE_LSB + TIMER_LIVE_WIDTH;
localparam TIMER_LSB = TIMER_LIVE_LSB;
localparam RECORD_WIDTH = TIMER_FIXED_LSB + TIMER_FIXED_WIDTH;
localparam HEAD_WIDTH = POOL_WIDTH + LENGTH_WIDTH;
localparam QUEUE_WIDTH = HEAD_WIDTH + POOL_WIDTH + COUNT_WIDTH;
localparam PACING_WIDTH = 64;
localparam LINK_WIDTH = POOL_WIDTH + LENGTH_WIDTH;
localparam ENQ_ENTRY_WIDTH = ADDR_WIDTH + LENGTH_WIDTH + CLASS_WIDTH + POOL_WIDTH;
localparam INSERT_ENTRY_WIDTH = NODE_WIDTH + 32 + 3;

// class profile from the active buffer of its class
function automatic [PW-1:0] profile_of;
  input [CLASS_WIDTH-1:0] class_index;
  input [NUM_CLASSES-1:0] select;
  input [NUM_CLASSES*PW-1:0] buffer0;
  input [NUM_CLASSES*PW-1:0] buffer1;
  begin
    profile_of = select[class_index] ? buffer1[class_index*PW+:PW] : buffer0[class_index*PW+:PW];
  end
endfunction

// stored values bounded through a profile
function automatic [21:0] clamp_cwnd;
  input [21:0] value;
  input [PW-1:0] profile;
  reg [21:0] low;
  reg [21:0] high;
  begin
    low = profile[PROFILE_CWND_MIN_LSB+:CWND_WIDTH];
    high = profile[PROFILE_CWND_MAX_LSB+:CWND_WIDTH];
    clamp_cwnd = value < low ? low : value;
    if (clamp_cwnd > high) clamp_cwnd = high;
  end
endfunction

function automatic [31:0] clamp_pace;
  input [31:0] value;
  input [PW-1:0] profile;
  reg [31:0] low;
  reg [31:0] high;
  begin
    low = profile[PROFILE_PACE_MIN_LSB+:PACE_WIDTH];
    high = profile[PROFILE_PACE_MAX_LSB+:PACE_WIDTH];
    clamp_pace = value < low ? low : value;
    if (clamp_pace > high) clamp_pace = high;
  end
endfunction

function automatic [23:0] clamp_srtt;
  input [23:0] value;
  input [PW-1:0] profile;
  reg [19:0] floor_value;
  reg [23:0] low;
  begin
    floor_value = profile[PROFILE_RTT_FLOOR_LSB+:RTT_WIDTH];
    if (floor_value == 0) floor_value = 20'd1;
    low = {floor_value, 4'd0};
    clamp_srtt = (value != 0 && value < low) ? low : value;
  end
endfunction

// wrap-safe later of two 32-bit times
function automatic [31:0] later_time;
  input [31:0] stored;
  input [31:0] now;
  begin
    later_time = $signed(stored - now) < 0 ? now : stored;
  end
endfunction

// grant and reject records of the output merge
function automatic [63:0] grant_record;
  input [1:0] kind;
  input [CONN_BITS-1:0] conn;
  input [15:0] entropy;
  input [13:0] length;
  input [18:0] release_field;
  begin
    grant_record = {release_field, length, entropy, {(13 - CONN_BITS) {1'b0}}, conn, kind};
  end
endfunction
