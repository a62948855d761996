module lcc_delay_est (
    input  wire        sample_valid,
    input  wire [19:0] sample,
    input  wire [19:0] rtt_floor,
    input  wire [15:0] now_window,
    input  wire [15:0] min_window,
    input  wire [19:0] min_rtt_in,
    input  wire [15:0] min_start_in,
    output wire        floor_reject,
    output wire        sample_pass,
    output wire [19:0] min_rtt_out,
    output wire [15:0] min_start_out,
    input  wire        outlier_valid,
    input  wire [19:0] outlier_sample,
    input  wire [19:0] outlier_min,
    input  wire [ 3:0] outlier_mult,
    output wire        outlier,
    output wire        srtt_sample_valid,
    input  wire        srtt_valid,
    input  wire [19:0] srtt_sample,
    input  wire [23:0] srtt_in,
    input  wire [ 2:0] srtt_shift,
    output wire [23:0] srtt_out
);

  `include "lcc_defs.vh"

  localparam WINDOW_SUM_WIDTH = MIN_START_WIDTH + 2;
  localparam MARGIN_WIDTH = RTT_WIDTH + MULTIPLE_WIDTH + 1;

  // floor
  wire below_floor = sample == {RTT_WIDTH{1'b0}} || sample < rtt_floor;

  assign floor_reject = sample_valid && below_floor;
  assign sample_pass  = sample_valid && !below_floor;

  // window expiry
  // The wrapped age is compared through the unwrapped sum w - min_start -
  // MIN_WINDOW, so one add decides it. The window has run when that sum is
  // not negative, or at least -2^16 when w has wrapped past min_start.
  wire [WINDOW_SUM_WIDTH-1:0] window_sum = {2'b00, now_window} - {2'b00, min_start_in} - {2'b00, min_window};
  wire window_wrapped = now_window < min_start_in;
  wire window_done = window_wrapped ? window_sum[MIN_START_WIDTH] : !window_sum[MIN_START_WIDTH+1];
  wire expired = min_rtt_in == {RTT_WIDTH{1'b0}} || window_done;
  wire new_minimum = sample < min_rtt_in;

  assign min_rtt_out   = sample_pass && (expired || new_minimum) ? sample : min_rtt_in;
  assign min_start_out = sample_pass && expired ? now_window : min_start_in;

  // outlier
  // The sign of OUTLIER * min - sample comes out of the multiplier's own
  // final add.
  wire [MARGIN_WIDTH-1:0] outlier_margin = outlier_mult * outlier_min - {{(MARGIN_WIDTH - RTT_WIDTH) {1'b0}}, outlier_sample};

  assign outlier           = outlier_valid && outlier_margin[MARGIN_WIDTH-1];
  assign srtt_sample_valid = outlier_valid && !outlier_margin[MARGIN_WIDTH-1];

  // smoothed rtt
  wire [SRTT_WIDTH-1:0] sample_scaled = {srtt_sample, {SRTT_FRACTION_BITS{1'b0}}};
  wire [SRTT_WIDTH-1:0] srtt_blend = srtt_in - (srtt_in >> srtt_shift) + (sample_scaled >> srtt_shift);

  assign srtt_out = !srtt_valid ? srtt_in : srtt_in == {SRTT_WIDTH{1'b0}} ? sample_scaled : srtt_blend;

endmodule
