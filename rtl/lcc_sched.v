module lcc_sched (
    // enqueue check
    input  wire        enq_active,
    input  wire [ 2:0] enq_conn_class,
    input  wire [ 2:0] enq_class,
    input  wire [13:0] enq_length,
    input  wire [21:0] enq_cwnd_min,
    input  wire [11:0] enq_pending,
    input  wire [11:0] enq_pending_limit,
    output wire        enq_accept,
    output reg  [ 7:0] enq_reason,

    // enqueue schedule
    input  wire [ 1:0] sched_state_in,
    input  wire [21:0] sched_inflight,
    input  wire [21:0] sched_inflight_old,
    input  wire [21:0] sched_cwnd,
    input  wire [13:0] sched_length,
    output wire [ 1:0] sched_state_out,
    output wire        sched_insert,

    // release window
    input  wire [21:0] rel_inflight_in,
    input  wire [21:0] rel_inflight_old,
    input  wire [21:0] rel_cwnd,
    input  wire [13:0] rel_head_length,
    input  wire [11:0] rel_pending_in,
    input  wire [13:0] rel_next_length,
    output wire        rel_grant,
    output wire        rel_reject_window,
    output wire        rel_park,
    output wire        rel_pop,
    output wire [21:0] rel_inflight_out,
    output wire [11:0] rel_pending_out,
    output reg  [ 1:0] rel_state_out,
    output wire        rel_insert,

    // feedback wake
    input  wire [ 1:0] wake_state_in,
    input  wire [11:0] wake_pending,
    input  wire [21:0] wake_inflight,
    input  wire [21:0] wake_inflight_old,
    input  wire [21:0] wake_cwnd,
    input  wire [13:0] wake_head_length,
    output wire [ 1:0] wake_state_out,
    output wire        wake_insert
);

  `include "lcc_defs.vh"

  // Every fit test a + b <= c is the sign of a + b + ~c, carry-save layers
  // and a single carry-propagate add. Inflight comes in its two timer
  // buckets, and the width leaves room for both, the window and two lengths.
  localparam FIT_WIDTH = CWND_WIDTH + 3;
  localparam REASON_NONE = 8'd0;

  function fits;
    input [CWND_WIDTH-1:0] inflight;
    input [CWND_WIDTH-1:0] inflight_old;
    input [LENGTH_WIDTH-1:0] first_length;
    input [LENGTH_WIDTH-1:0] second_length;
    input [CWND_WIDTH-1:0] cwnd;
    reg [FIT_WIDTH-1:0] margin;
    begin
      margin = {{(FIT_WIDTH - CWND_WIDTH) {1'b0}}, inflight}
          + {{(FIT_WIDTH - CWND_WIDTH) {1'b0}}, inflight_old}
          + {{(FIT_WIDTH - LENGTH_WIDTH) {1'b0}}, first_length}
          + {{(FIT_WIDTH - LENGTH_WIDTH) {1'b0}}, second_length}
          + ~{{(FIT_WIDTH - CWND_WIDTH) {1'b0}}, cwnd};
      fits = margin[FIT_WIDTH-1];
    end
  endfunction

  localparam [LENGTH_WIDTH-1:0] NO_LENGTH = {LENGTH_WIDTH{1'b0}};
  localparam [COUNT_WIDTH-1:0] ONE_PENDING = 1;

  // enqueue check
  wire enq_inactive = !enq_active;
  wire enq_class_mismatch = enq_class != enq_conn_class;
  wire enq_oversize = {{(CWND_WIDTH - LENGTH_WIDTH) {1'b0}}, enq_length} > enq_cwnd_min;
  wire enq_full = enq_pending >= enq_pending_limit;

  assign enq_accept = !enq_inactive && !enq_class_mismatch && !enq_oversize && !enq_full;

  always @* begin
    if (enq_inactive) begin
      enq_reason = REJECT_INACTIVE;
    end else if (enq_class_mismatch) begin
      enq_reason = REJECT_CLASS;
    end else if (enq_oversize) begin
      enq_reason = REJECT_OVERSIZE;
    end else if (enq_full) begin
      enq_reason = REJECT_PENDING;
    end else begin
      enq_reason = REASON_NONE;
    end
  end

  // enqueue schedule
  wire sched_idle = sched_state_in == STATE_IDLE;
  wire sched_wake = fits(
      sched_inflight, sched_inflight_old, sched_length, NO_LENGTH, sched_cwnd
  ) || (sched_inflight == {CWND_WIDTH{1'b0}} && sched_inflight_old == {CWND_WIDTH{1'b0}});

  assign sched_insert = sched_idle && sched_wake;
  assign sched_state_out = !sched_idle ? sched_state_in : sched_wake ? STATE_SCHEDULED : STATE_PARKED;

  // release window
  wire rel_nothing_inflight = rel_inflight_in == {CWND_WIDTH{1'b0}}
      && rel_inflight_old == {CWND_WIDTH{1'b0}};
  wire rel_head_fits = fits(
      rel_inflight_in, rel_inflight_old, rel_head_length, NO_LENGTH, rel_cwnd
  );
  wire rel_both_fit = fits(
      rel_inflight_in, rel_inflight_old, rel_head_length, rel_next_length, rel_cwnd
  );
  wire rel_last = rel_pending_in == ONE_PENDING;
  wire rel_next_wake;

  assign rel_grant = rel_head_fits;
  assign rel_reject_window = !rel_head_fits && rel_nothing_inflight;
  assign rel_park = !rel_head_fits && !rel_nothing_inflight;
  assign rel_pop = !rel_park;
  // The window test arrives last, so it makes the final choice of the new
  // inflight and count. Both are AND-OR selects on purpose, since synthesis
  // folds a plain select of a sum into the adder's input and would then put
  // the window test in front of the carry chain.
  wire [CWND_WIDTH-1:0] rel_inflight_granted =
      rel_inflight_in + {{(CWND_WIDTH - LENGTH_WIDTH) {1'b0}}, rel_head_length};
  wire [COUNT_WIDTH-1:0] rel_pending_popped = rel_pending_in - ONE_PENDING;
  wire [COUNT_WIDTH-1:0] rel_pending_unfit = rel_nothing_inflight ? rel_pending_popped : rel_pending_in;

  assign rel_inflight_out = ({CWND_WIDTH{rel_grant}} & rel_inflight_granted)
      | ({CWND_WIDTH{!rel_grant}} & rel_inflight_in);
  assign rel_pending_out = ({COUNT_WIDTH{rel_head_fits}} & rel_pending_popped)
      | ({COUNT_WIDTH{!rel_head_fits}} & rel_pending_unfit);

  // A reject leaves nothing in flight, so the new head always wakes. Every
  // wake pops the head, and two requests that fit imply that the head fits,
  // so the two-request test, the last to settle, is applied last.
  wire rel_other_wake = rel_reject_window || (rel_nothing_inflight && rel_head_length == NO_LENGTH);
  reg [1:0] rel_state_other;

  assign rel_next_wake = rel_both_fit || rel_other_wake;
  assign rel_insert = !rel_last && rel_next_wake;

  always @* begin
    if (rel_park) begin
      rel_state_other = STATE_PARKED;
    end else if (rel_last) begin
      rel_state_other = STATE_IDLE;
    end else if (rel_other_wake) begin
      rel_state_other = STATE_SCHEDULED;
    end else begin
      rel_state_other = STATE_PARKED;
    end
    if (rel_both_fit) begin
      rel_state_out = rel_last ? STATE_IDLE : STATE_SCHEDULED;
    end else begin
      rel_state_out = rel_state_other;
    end
  end

  // feedback wake
  wire wake_parked = wake_state_in == STATE_PARKED && wake_pending != {COUNT_WIDTH{1'b0}};
  wire wake_fits = fits(
      wake_inflight, wake_inflight_old, wake_head_length, NO_LENGTH, wake_cwnd
  ) || (wake_inflight == {CWND_WIDTH{1'b0}} && wake_inflight_old == {CWND_WIDTH{1'b0}});

  assign wake_insert = wake_parked && wake_fits;
  assign wake_state_out = wake_insert ? STATE_SCHEDULED : wake_state_in;

endmodule
