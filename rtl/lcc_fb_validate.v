module lcc_fb_validate #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter MP_EN     = 1,
    parameter TRIM_EN   = 1
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [127:0] fb_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 31:0] now32,
    input  wire [ 19:0] rtt_horizon,
    output wire         drop_range,
    output wire         drop_type,
    output wire         drop_trim,
    output wire         event_drop,
    output wire         ts_future,
    output wire         ts_old,
    output wire         sample_valid,
    output wire [ 19:0] sample,
    input  wire         event_valid,
    input  wire         rec_active,
    input  wire [  7:0] rec_generation,
    input  wire [  4:0] path_count,
    input  wire [  7:0] fb_generation,
    input  wire [  3:0] fb_path,
    output wire         drop_inactive,
    output wire         drop_generation,
    output wire         drop_path,
    output wire         state_drop
);

  `include "lcc_defs.vh"

  localparam [CONN_FIELD_WIDTH:0] CONN_LIMIT = NUM_CONN[CONN_FIELD_WIDTH:0];
  localparam [PATH_FIELD_WIDTH:0] PATH_LIMIT = NUM_PATHS[PATH_FIELD_WIDTH:0];
  localparam DIFF_WIDTH = TIME32_WIDTH;

  wire [CONN_FIELD_WIDTH-1:0] conn = fb_data[FB_CONN_LSB+:CONN_FIELD_WIDTH];
  wire [FB_TYPE_WIDTH-1:0] fb_type = fb_data[FB_TYPE_LSB+:FB_TYPE_WIDTH];
  wire [ECHO_WIDTH-1:0] echo = fb_data[FB_ECHO_LSB+:ECHO_WIDTH];

  // event checks in priority order
  wire range_bad = {1'b0, conn} >= CONN_LIMIT;
  wire type_bad = fb_type != FB_TYPE_ACK && fb_type != FB_TYPE_ECN && fb_type != FB_TYPE_NACK;
  wire trim_bad = fb_type == FB_TYPE_NACK && TRIM_EN == 0;

  assign drop_range = range_bad;
  assign drop_type  = !range_bad && type_bad;
  assign drop_trim  = !range_bad && !type_bad && trim_bad;
  assign event_drop = range_bad || type_bad || trim_bad;

  // sample age
  // d minus the horizon is a three-input sum beside d itself, so neither add
  // waits for the other. Its bit 31 is the sign because d is below 2^31
  // whenever it is tested and the horizon is below 2^20.
  wire [DIFF_WIDTH-1:0] age = now32 - echo;
  wire [DIFF_WIDTH-1:0] age_past_horizon = now32 - echo - {{(DIFF_WIDTH - RTT_WIDTH) {1'b0}}, rtt_horizon};
  wire has_sample = !event_drop && (fb_type == FB_TYPE_ACK || fb_type == FB_TYPE_ECN);
  wire future = age[DIFF_WIDTH-1];
  wire old = !age_past_horizon[DIFF_WIDTH-1];

  assign ts_future    = has_sample && future;
  assign ts_old       = has_sample && !future && old;
  assign sample_valid = has_sample && !future && !old;
  assign sample       = age[RTT_WIDTH-1:0];

  // record checks in priority order
  wire generation_bad = rec_generation != fb_generation;
  wire path_bad;

  generate
    if (MP_EN != 0) begin : g_multipath
      assign path_bad = {1'b0, fb_path} >= path_count || {1'b0, fb_path} >= PATH_LIMIT;
    end else begin : g_single_path
      // A single-path build has one valid path whatever the class's count.
      wire unused_path_count = |path_count;
      assign path_bad = fb_path != {PATH_FIELD_WIDTH{1'b0}};
    end
  endgenerate

  assign drop_inactive   = event_valid && !rec_active;
  assign drop_generation = event_valid && rec_active && generation_bad;
  assign drop_path       = event_valid && rec_active && !generation_bad && path_bad;
  assign state_drop      = event_valid && (!rec_active || generation_bad || path_bad);

endmodule
