module lcc_ctrl_law_checker (
    input wire [15:0] excess,
    input wire        below_target,
    input wire        event_valid,
    input wire        decide_marked,
    input wire        decrease,
    input wire        increase_allowed,
    input wire [ 8:0] factor,
    input wire [23:0] last_decrease_in,
    input wire [23:0] last_decrease_out,
    input wire        apply_valid,
    input wire        decrease_in,
    input wire [ 8:0] factor_in,
    input wire [21:0] cwnd_in,
    input wire [21:0] inflight_in,
    input wire [21:0] ai_in,
    input wire [21:0] cwnd_min,
    input wire [21:0] cwnd_max,
    input wire [21:0] cwnd_out,
    input wire [21:0] inflight_out,
    input wire [21:0] ai_out,
    input wire        acked_clamp
);

  wire bounded_input = cwnd_min != 0 && cwnd_min <= cwnd_max && cwnd_in >= cwnd_min && cwnd_in <= cwnd_max;

  always_comb begin
    no_excess_below_target :
    assert final (!below_target || excess == 0)
    else $error("ctrl_law: excess %0d below target", excess);
    decrease_or_increase :
    assert final (!(decrease && increase_allowed))
    else $error("ctrl_law: decrease and increase in one event");
    marked_never_increases :
    assert final (!(decide_marked && increase_allowed))
    else $error("ctrl_law: increase on a marked event");
    decide_idle :
    assert final (event_valid || (!decrease && !increase_allowed && last_decrease_out == last_decrease_in))
    else $error("ctrl_law: decision without an event");
    decrease_cuts :
    assert final (!decrease || (factor >= 1 && factor <= 255))
    else $error("ctrl_law: decrease with factor %0d", factor);
    apply_idle :
    assert final (apply_valid || (cwnd_out == cwnd_in && inflight_out == inflight_in && ai_out == ai_in && !acked_clamp))
    else $error("ctrl_law: state changed without an event");
    inflight_never_grows :
    assert final (inflight_out <= inflight_in && (!acked_clamp || inflight_out == 0))
    else $error("ctrl_law: inflight %0d from %0d", inflight_out, inflight_in);
    cwnd_within_bounds :
    assert final (!bounded_input || (cwnd_out >= cwnd_min && cwnd_out <= cwnd_max))
    else $error("ctrl_law: cwnd %0d outside %0d to %0d", cwnd_out, cwnd_min, cwnd_max);
    decrease_never_grows :
    assert final (!(apply_valid && decrease_in && factor_in <= 256 && bounded_input) || (cwnd_out <= cwnd_in && ai_out == 0))
    else $error("ctrl_law: decrease from %0d gave %0d", cwnd_in, cwnd_out);
  end

endmodule

// The decide and apply steps are checked on their operand registers.
bind lcc_ctrl_law lcc_ctrl_law_checker u_lcc_ctrl_law_checker (
    .excess           (excess),
    .below_target     (below_target),
    .event_valid      (event_valid_reg),
    .decide_marked    (marked_reg),
    .decrease         (decrease),
    .increase_allowed (increase_allowed),
    .factor           (factor),
    .last_decrease_in (last_decrease_reg),
    .last_decrease_out(last_decrease_out),
    .apply_valid      (apply_valid_reg),
    .decrease_in      (decrease_reg),
    .factor_in        (factor_reg),
    .cwnd_in          (cwnd_reg),
    .inflight_in      (inflight_reg),
    .ai_in            (ai_reg),
    .cwnd_min         (cwnd_min_reg),
    .cwnd_max         (cwnd_max_reg),
    .cwnd_out         (cwnd_out),
    .inflight_out     (inflight_out),
    .ai_out           (ai_out),
    .acked_clamp      (acked_clamp)
);
