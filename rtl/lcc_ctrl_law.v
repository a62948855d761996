module lcc_ctrl_law #(
    parameter DECREASE_ROUNDING = 0
) (
    input  wire        clk,
    input  wire [23:0] srtt_pre,
    input  wire [19:0] rtt_target,
    output wire [15:0] excess,
    output wire        below_target,
    input  wire [15:0] ecn_pre,
    input  wire [15:0] gain_d,
    input  wire [15:0] gain_e,
    input  wire [15:0] excess_in,
    output wire [15:0] term_delay,
    output wire [ 7:0] term_ecn,
    input  wire        event_valid,
    input  wire        is_nack,
    input  wire        decide_marked,
    input  wire [15:0] term_delay_in,
    input  wire [ 7:0] term_ecn_in,
    input  wire        below_target_in,
    input  wire [ 7:0] md_max,
    input  wire [ 7:0] trim_md,
    input  wire [23:0] now24,
    input  wire [23:0] last_decrease_in,
    input  wire [23:0] decide_srtt_pre,
    output wire        decrease,
    output wire        increase_allowed,
    output wire [ 8:0] factor,
    output wire [23:0] last_decrease_out,
    input  wire        apply_valid,
    input  wire        apply_nack,
    input  wire [19:0] acked_bytes,
    input  wire        decrease_in,
    input  wire        increase_allowed_in,
    input  wire [ 8:0] factor_in,
    input  wire [21:0] cwnd_in,
    input  wire [21:0] inflight_in,
    input  wire [21:0] ai_in,
    input  wire [21:0] cwnd_min,
    input  wire [21:0] cwnd_max,
    input  wire [15:0] ai_step,
    output wire [21:0] cwnd_out,
    output wire [21:0] inflight_out,
    output wire [21:0] ai_out,
    output wire        acked_clamp
);

  `include "lcc_defs.vh"

  localparam RTT_DIFF_WIDTH = RTT_WIDTH + 1;
  localparam EXCESS_WIDTH = GAIN_WIDTH;
  localparam [EXCESS_WIDTH-1:0] EXCESS_MAX = {EXCESS_WIDTH{1'b1}};
  localparam TERM_ECN_WIDTH = FACTOR_WIDTH;
  localparam GAIN_PRODUCT_WIDTH = 2 * GAIN_WIDTH;
  localparam CUT_WIDTH = FACTOR_WIDTH + 1;
  localparam CUT_SUM_WIDTH = EXCESS_WIDTH + 2;
  localparam [CUT_SUM_WIDTH-1:0] CUT_UNITY = 1 << FACTOR_WIDTH;
  localparam AGE_SUM_WIDTH = LAST_DECREASE_WIDTH + 2;
  localparam SHRINK_WIDTH = CWND_WIDTH + FACTOR_WIDTH;
  localparam GROW_WIDTH = CWND_WIDTH + 2;
  localparam [CWND_WIDTH-1:0] AI_LIMIT = {CWND_WIDTH{1'b1}};
  localparam [AGE_SUM_WIDTH-1:0] AGE_ROUNDING = DECREASE_ROUNDING[AGE_SUM_WIDTH-1:0];

  // step input registers
  // Each step starts from registers loaded with its operands in the stage
  // before, so that no step runs from another step's logic or from a port
  // in one cycle.
  reg [SRTT_WIDTH-1:0] srtt_pre_reg;
  reg [RTT_WIDTH-1:0] rtt_target_reg;
  reg [EXCESS_WIDTH-1:0] excess_reg;
  reg [GAIN_WIDTH-1:0] ecn_pre_reg;
  reg [GAIN_WIDTH-1:0] gain_d_reg;
  reg [GAIN_WIDTH-1:0] gain_e_reg;
  reg event_valid_reg;
  reg is_nack_reg;
  reg marked_reg;
  reg [EXCESS_WIDTH-1:0] term_delay_reg;
  reg [TERM_ECN_WIDTH-1:0] term_ecn_reg;
  reg below_target_reg;
  reg [FACTOR_WIDTH-1:0] md_max_reg;
  reg [FACTOR_WIDTH-1:0] trim_md_reg;
  reg [LAST_DECREASE_WIDTH-1:0] now24_reg;
  reg [LAST_DECREASE_WIDTH-1:0] last_decrease_reg;
  reg [SRTT_WIDTH-1:0] decide_srtt_pre_reg;
  reg apply_valid_reg;
  reg apply_nack_reg;
  reg [ACKED_BYTES_WIDTH-1:0] acked_bytes_reg;
  reg decrease_reg;
  reg increase_allowed_reg;
  reg [CUT_WIDTH-1:0] factor_reg;
  reg [CUT_WIDTH-1:0] factor_inverted_reg;
  reg [CWND_WIDTH-1:0] cwnd_reg;
  reg [CWND_WIDTH-1:0] inflight_reg;
  reg [CWND_WIDTH-1:0] ai_reg;
  reg [CWND_WIDTH-1:0] cwnd_min_reg;
  reg [CWND_WIDTH-1:0] cwnd_max_reg;
  reg [GAIN_WIDTH-1:0] ai_step_reg;

  always @(posedge clk) begin
    srtt_pre_reg         <= srtt_pre;
    rtt_target_reg       <= rtt_target;
    excess_reg           <= excess_in;
    ecn_pre_reg          <= ecn_pre;
    gain_d_reg           <= gain_d;
    gain_e_reg           <= gain_e;
    event_valid_reg      <= event_valid;
    is_nack_reg          <= is_nack;
    marked_reg           <= decide_marked;
    term_delay_reg       <= term_delay_in;
    term_ecn_reg         <= term_ecn_in;
    below_target_reg     <= below_target_in;
    md_max_reg           <= md_max;
    trim_md_reg          <= trim_md;
    now24_reg            <= now24;
    last_decrease_reg    <= last_decrease_in;
    decide_srtt_pre_reg  <= decide_srtt_pre;
    apply_valid_reg      <= apply_valid;
    apply_nack_reg       <= apply_nack;
    acked_bytes_reg      <= acked_bytes;
    decrease_reg         <= decrease_in;
    increase_allowed_reg <= increase_allowed_in;
    factor_reg           <= factor_in;
    factor_inverted_reg  <= ~factor_in;
    cwnd_reg             <= cwnd_in;
    inflight_reg         <= inflight_in;
    ai_reg               <= ai_in;
    cwnd_min_reg         <= cwnd_min;
    cwnd_max_reg         <= cwnd_max;
    ai_step_reg          <= ai_step;
  end

  // excess step
  wire [RTT_WIDTH-1:0] srtt_whole = srtt_pre_reg[SRTT_WIDTH-1:SRTT_FRACTION_BITS];
  wire [RTT_DIFF_WIDTH-1:0] rtt_over = {1'b0, srtt_whole} - {1'b0, rtt_target_reg};
  wire srtt_absent = srtt_pre_reg == {SRTT_WIDTH{1'b0}};
  wire rtt_under = rtt_over[RTT_DIFF_WIDTH-1];
  wire rtt_over_max = rtt_over[RTT_DIFF_WIDTH-2:EXCESS_WIDTH] != {(RTT_DIFF_WIDTH - 1 - EXCESS_WIDTH) {1'b0}};

  assign excess = srtt_absent || rtt_under ? {EXCESS_WIDTH{1'b0}} :
                  rtt_over_max ? EXCESS_MAX : rtt_over[EXCESS_WIDTH-1:0];
  assign below_target = srtt_absent || rtt_under;

  // terms step
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GAIN_PRODUCT_WIDTH-1:0] delay_product = excess_reg * gain_d_reg;
  wire [GAIN_PRODUCT_WIDTH-1:0] ecn_product = ecn_pre_reg * gain_e_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign term_delay = delay_product[GAIN_PRODUCT_WIDTH-1:GAIN_WIDTH];
  assign term_ecn   = ecn_product[GAIN_PRODUCT_WIDTH-1:GAIN_PRODUCT_WIDTH-TERM_ECN_WIDTH];

  // decide step
  // The cut min(MD_MAX, x_d + x_e) and the factor 256 - x come from parallel
  // three-input sums, so no add waits for another. An unmarked event masks
  // x_e with one gate ahead of the sums.
  wire [TERM_ECN_WIDTH-1:0] term_ecn_used = marked_reg ? term_ecn_reg : {TERM_ECN_WIDTH{1'b0}};
  wire [CUT_SUM_WIDTH-1:0] cut_room = {{(CUT_SUM_WIDTH - FACTOR_WIDTH) {1'b0}}, md_max_reg} - {2'b00, term_delay_reg} - {{(CUT_SUM_WIDTH - TERM_ECN_WIDTH) {1'b0}}, term_ecn_used};
  wire [CUT_WIDTH-1:0] sum_factor = CUT_UNITY[CUT_WIDTH-1:0] - term_delay_reg[CUT_WIDTH-1:0] - {1'b0, term_ecn_used};
  wire [CUT_WIDTH-1:0] max_factor = CUT_UNITY[CUT_WIDTH-1:0] - {1'b0, md_max_reg};
  wire [CUT_WIDTH-1:0] trim_factor = CUT_UNITY[CUT_WIDTH-1:0] - {1'b0, trim_md_reg};
  wire cut_capped = cut_room[CUT_SUM_WIDTH-1];
  wire terms_zero = term_delay_reg == {EXCESS_WIDTH{1'b0}} && term_ecn_used == {TERM_ECN_WIDTH{1'b0}};
  wire cut_zero = is_nack_reg ? trim_md_reg == {FACTOR_WIDTH{1'b0}} : md_max_reg == {FACTOR_WIDTH{1'b0}} || terms_zero;

  // eligibility
  wire [RTT_WIDTH-1:0] decide_srtt_whole = decide_srtt_pre_reg[SRTT_WIDTH-1:SRTT_FRACTION_BITS];
  wire decide_srtt_absent = decide_srtt_pre_reg == {SRTT_WIDTH{1'b0}};
  // Same unwrapped-sum compare as the rtt window: T - last_decrease - srtt/16
  // decides the wrapped age against the threshold in one add.
  // A stored last_decrease that lies up to DECREASE_ROUNDING ns before the
  // decrease it stands for raises the threshold by as much, so a decrease
  // never follows the last one sooner than srtt/16.
  wire [AGE_SUM_WIDTH-1:0] age_sum = {2'b00, now24_reg} - {2'b00, last_decrease_reg} - {{(AGE_SUM_WIDTH - RTT_WIDTH) {1'b0}}, decide_srtt_whole} - AGE_ROUNDING;
  wire age_wrapped = now24_reg < last_decrease_reg;
  wire age_done = age_wrapped ? age_sum[LAST_DECREASE_WIDTH] : !age_sum[LAST_DECREASE_WIDTH+1];
  wire eligible = decide_srtt_absent || age_done;

  assign decrease = event_valid_reg && eligible && !cut_zero;
  assign increase_allowed = event_valid_reg && !is_nack_reg && !marked_reg && cut_zero && below_target_reg;
  assign factor = is_nack_reg ? trim_factor : cut_capped ? max_factor : sum_factor;
  assign last_decrease_out = decrease ? now24_reg : last_decrease_reg;

  // apply step
  // Every candidate is formed from the inputs in parallel and a final mux
  // picks one.
  // depth: 22x9 tree with the CWND_MIN row (5 carry-save levels), 31-bit add, 2 muxes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SHRINK_WIDTH-1:0] shrink_product = cwnd_reg * factor_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  // The clamp's product takes the factor from a copy of its own, kept
  // inverted so that synthesis does not merge it with factor_reg, which
  // halves the load on each factor register.
  wire [CUT_WIDTH-1:0] factor_copy = ~factor_inverted_reg;
  wire [SHRINK_WIDTH:0] shrink_room = cwnd_reg * factor_copy - {cwnd_min_reg, {FACTOR_WIDTH{1'b0}}};
  wire [CWND_WIDTH-1:0] cwnd_shrunk = shrink_room[SHRINK_WIDTH] ? cwnd_min_reg : shrink_product[SHRINK_WIDTH-1:FACTOR_WIDTH];

  wire [GROW_WIDTH-1:0] grow_room = {2'b00, cwnd_max_reg} - {2'b00, cwnd_reg} - {{(GROW_WIDTH - GAIN_WIDTH) {1'b0}}, ai_step_reg};
  wire [CWND_WIDTH-1:0] cwnd_grown = grow_room[GROW_WIDTH-1] ? cwnd_max_reg : cwnd_reg + {{(CWND_WIDTH - GAIN_WIDTH) {1'b0}}, ai_step_reg};

  wire [GROW_WIDTH-1:0] inflight_left = {2'b00, inflight_reg} - {{(GROW_WIDTH - ACKED_BYTES_WIDTH) {1'b0}}, acked_bytes_reg};
  wire clamp = inflight_left[GROW_WIDTH-1];

  wire [CWND_WIDTH-1:0] ai_acked = ai_reg + {{(CWND_WIDTH - ACKED_BYTES_WIDTH) {1'b0}}, acked_bytes_reg};
  wire [CWND_WIDTH-1:0] ai_inflight = ai_reg + inflight_reg;
  wire [GROW_WIDTH-1:0] ai_acked_over = {2'b00, ai_reg} + {{(GROW_WIDTH - ACKED_BYTES_WIDTH) {1'b0}}, acked_bytes_reg} - {2'b00, cwnd_reg};
  wire [GROW_WIDTH-1:0] ai_inflight_over = {2'b00, ai_reg} + {2'b00, inflight_reg} - {2'b00, cwnd_reg};
  // The clamp and ai_full picks are written as gates, not multiplexers, so
  // that synthesis does not share one adder behind the late select.
  wire [CWND_WIDTH-1:0] ai_sum = ({CWND_WIDTH{clamp}} & ai_inflight) | ({CWND_WIDTH{!clamp}} & ai_acked);
  wire [GROW_WIDTH-2:0] ai_over = ({(GROW_WIDTH - 1) {clamp}} & ai_inflight_over[GROW_WIDTH-2:0])
      | ({(GROW_WIDTH - 1) {!clamp}} & ai_acked_over[GROW_WIDTH-2:0]);
  wire ai_full = clamp ? !ai_inflight_over[GROW_WIDTH-1] : !ai_acked_over[GROW_WIDTH-1];
  wire ai_over_limit = ai_over[GROW_WIDTH-2:CWND_WIDTH] != 1'b0;
  wire [CWND_WIDTH-1:0] ai_carried = ai_over_limit ? AI_LIMIT : ai_over[CWND_WIDTH-1:0];

  wire shrink = apply_valid_reg && decrease_reg;
  wire grow = apply_valid_reg && !decrease_reg && increase_allowed_reg && !apply_nack_reg;
  wire grow_full = grow && ai_full;
  wire grow_short = grow && !ai_full;

  assign cwnd_out = ({CWND_WIDTH{shrink}} & cwnd_shrunk) | ({CWND_WIDTH{grow_full}} & cwnd_grown)
      | ({CWND_WIDTH{!shrink && !grow_full}} & cwnd_reg);
  assign ai_out = ({CWND_WIDTH{grow_full}} & ai_carried) | ({CWND_WIDTH{grow_short}} & ai_sum)
      | ({CWND_WIDTH{!shrink && !grow}} & ai_reg);
  assign inflight_out = !apply_valid_reg ? inflight_reg : clamp ? {CWND_WIDTH{1'b0}} : inflight_left[CWND_WIDTH-1:0];
  assign acked_clamp = apply_valid_reg && clamp;

endmodule
