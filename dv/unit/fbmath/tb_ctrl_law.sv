import lcc_fbmath_ref_pkg::*;

interface ctrl_law_bus;
  logic        clk;
  logic [23:0] srtt_pre;
  logic [19:0] rtt_target;
  logic [15:0] excess;
  logic        below_target;
  logic [15:0] ecn_pre;
  logic [15:0] gain_d;
  logic [15:0] gain_e;
  logic [15:0] excess_in;
  logic [15:0] term_delay;
  logic [ 7:0] term_ecn;
  logic        event_valid;
  logic        is_nack;
  logic        decide_marked;
  logic [15:0] term_delay_in;
  logic [ 7:0] term_ecn_in;
  logic        below_target_in;
  logic [ 7:0] md_max;
  logic [ 7:0] trim_md;
  logic [23:0] now24;
  logic [23:0] last_decrease_in;
  logic [23:0] decide_srtt_pre;
  logic        decrease;
  logic        increase_allowed;
  logic [ 8:0] factor;
  logic [23:0] last_decrease_out;
  logic        apply_valid;
  logic        apply_nack;
  logic [19:0] acked_bytes;
  logic        decrease_in;
  logic        increase_allowed_in;
  logic [ 8:0] factor_in;
  logic [21:0] cwnd_in;
  logic [21:0] inflight_in;
  logic [21:0] ai_in;
  logic [21:0] cwnd_min;
  logic [21:0] cwnd_max;
  logic [15:0] ai_step;
  logic [21:0] cwnd_out;
  logic [21:0] inflight_out;
  logic [21:0] ai_out;
  logic        acked_clamp;
endinterface

// one event's operands, as the law sees them
class law_event extends random_draw;
  bit is_nack;
  bit marked;
  longint srtt_pre;
  longint ecn_pre;
  longint rtt_target;
  longint gain_d;
  longint gain_e;
  longint md_max;
  longint trim_md;
  longint now24;
  longint last_decrease;
  longint acked_bytes;
  longint cwnd;
  longint inflight;
  longint ai_count;
  longint cwnd_min;
  longint cwnd_max;
  longint ai_step;

  // Operands stay inside the contract of the store: cwnd already bounded,
  // CWND_MIN at least 1 and at most CWND_MAX, srtt either 0 or at least 16.
  function void randomize_event();
    is_nack = pick(4) == 0;
    marked = coin();
    rtt_target = pick(3) == 0 ? 12000 : spread(20);
    case (pick(
        3
    ))
      0: srtt_pre = 0;
      1: srtt_pre = ((rtt_target + jitter(2)) << 4) + pick(15);
      2: srtt_pre = ((rtt_target + 65535 + jitter(2)) << 4);
      default: srtt_pre = spread(24);
    endcase
    if (srtt_pre < 0 || srtt_pre >= (1 << 24)) srtt_pre = spread(24);
    if (srtt_pre != 0 && srtt_pre < 16) srtt_pre = 16;
    ecn_pre = coin() ? 0 : spread(16);
    gain_d = pick(3) == 0 ? 262 : spread(16);
    gain_e = pick(3) == 0 ? 32768 : spread(16);
    md_max = pick(3) == 0 ? 128 : pick(255);
    trim_md = pick(3) == 0 ? 64 : pick(255);
    now24 = pick((1 << 24) - 1);
    last_decrease = coin() ?
        pick((1 << 24) - 1) : (now24 - (srtt_pre >> 4) + jitter(2) + 2 * TWO24) % TWO24;
    cwnd_min = pick(3) == 0 ? 9216 : 1 + spread(21);
    cwnd_max = pick(3) == 0 ? (1 << 22) - 1 : cwnd_min + spread(22);
    if (cwnd_max >= (1 << 22)) cwnd_max = (1 << 22) - 1;
    case (pick(
        3
    ))
      0: cwnd = cwnd_min;
      1: cwnd = cwnd_max;
      default: cwnd = cwnd_min + ({$urandom, $urandom} & 64'h7fff_ffff) % (cwnd_max - cwnd_min + 1);
    endcase
    ai_step = pick(3) == 0 ? 4096 : spread(16);
    if (pick(3) == 0) cwnd = cwnd_max - ai_step + jitter(1);
    if (cwnd < cwnd_min) cwnd = cwnd_min;
    if (cwnd > cwnd_max) cwnd = cwnd_max;
    inflight = spread(22);
    acked_bytes = pick(3) == 0 ? inflight + jitter(1) : spread(20);
    if (acked_bytes < 0) acked_bytes = 0;
    if (acked_bytes >= (1 << 20)) acked_bytes = (1 << 20) - 1;
    case (pick(
        3
    ))
      0: ai_count = cwnd - acked_bytes + jitter(1);
      1: ai_count = (1 << 22) - 1 - pick(3);
      default: ai_count = spread(22);
    endcase
    if (ai_count < 0) ai_count = 0;
    if (ai_count >= (1 << 22)) ai_count = (1 << 22) - 1;
  endfunction
endclass

class ctrl_law_test extends unit_test;
  virtual ctrl_law_bus vif;

  function new(virtual ctrl_law_bus vif);
    this.vif = vif;
  endfunction

  // The terms, decide and apply steps register their operands, so each is
  // driven and clocked once before its outputs are read.
  task tick();
    vif.clk = 1'b1;
    #1;
    vif.clk = 1'b0;
    #1;
  endtask

  task check_excess(longint srtt_pre, longint rtt_target, string label);
    longint expect_excess = law_excess(srtt_pre, rtt_target);
    bit expect_below = law_below_target(srtt_pre, rtt_target);
    vif.srtt_pre   = srtt_pre[23:0];
    vif.rtt_target = rtt_target[19:0];
    tick();
    checked++;
    if (vif.excess !== expect_excess[15:0] || vif.below_target !== expect_below)
      fail($sformatf(
           "%s: srtt %0d target %0d gives excess %0d below %b, expected %0d %b",
           label,
           srtt_pre,
           rtt_target,
           vif.excess,
           vif.below_target,
           expect_excess,
           expect_below
           ));
    if (expect_excess == 65535) tally("excess clamp");
  endtask

  task check_terms(longint excess, longint ecn_pre, longint gain_d, longint gain_e, string label);
    longint expect_delay = law_term_delay(excess, gain_d);
    longint expect_ecn = law_term_ecn(ecn_pre, gain_e);
    vif.excess_in = excess[15:0];
    vif.ecn_pre = ecn_pre[15:0];
    vif.gain_d = gain_d[15:0];
    vif.gain_e = gain_e[15:0];
    tick();
    checked++;
    if (vif.term_delay !== expect_delay[15:0] || vif.term_ecn !== expect_ecn[7:0])
      fail($sformatf(
           "%s: excess %0d ecn %0d gains %0d %0d give %0d %0d, expected %0d %0d",
           label,
           excess,
           ecn_pre,
           gain_d,
           gain_e,
           vif.term_delay,
           vif.term_ecn,
           expect_delay,
           expect_ecn
           ));
  endtask

  task check_decide(bit valid, bit is_nack, bit marked, longint x_d, longint x_e, bit below,
                    longint md_max, longint trim_md, longint now24, longint last_decrease,
                    longint srtt_pre, string label);
    longint x = law_cut(is_nack, marked, x_d, x_e, md_max, trim_md);
    bit eligible = law_eligible(srtt_pre, now24, last_decrease);
    bit expect_decrease = valid && eligible && x > 0;
    bit expect_increase = valid && !is_nack && !marked && x == 0 && below;
    longint expect_last = expect_decrease ? now24 : last_decrease;
    vif.event_valid = valid;
    vif.is_nack = is_nack;
    vif.decide_marked = marked;
    vif.term_delay_in = x_d[15:0];
    vif.term_ecn_in = x_e[7:0];
    vif.below_target_in = below;
    vif.md_max = md_max[7:0];
    vif.trim_md = trim_md[7:0];
    vif.now24 = now24[23:0];
    vif.last_decrease_in = last_decrease[23:0];
    vif.decide_srtt_pre = srtt_pre[23:0];
    // The excess input is driven apart so that a decide step reading it is caught.
    vif.srtt_pre = ~srtt_pre[23:0];
    tick();
    checked++;
    if (vif.decrease !== expect_decrease || vif.increase_allowed !== expect_increase ||
        vif.factor !== 9'(256 - x) || vif.last_decrease_out !== expect_last[23:0])
      fail($sformatf(
           "%s: valid %b nack %b marked %b x_d %0d x_e %0d below %b md %0d trim %0d T %h last %h srtt %0d gives decrease %b increase %b factor %0d last %h, expected %b %b %0d %h",
           label,
           valid,
           is_nack,
           marked,
           x_d,
           x_e,
           below,
           md_max,
           trim_md,
           now24,
           last_decrease,
           srtt_pre,
           vif.decrease,
           vif.increase_allowed,
           vif.factor,
           vif.last_decrease_out,
           expect_decrease,
           expect_increase,
           256 - x,
           expect_last
           ));
    if (valid && !is_nack && marked && x_d + x_e > md_max) tally("cut at md_max");
    if (valid && !is_nack && !marked && x_e > 0 && x_d == 0 && expect_increase)
      tally("unmarked ecn increase");
    if (valid && !is_nack && marked && x_e > 0 && x_d == 0 && expect_decrease)
      tally("marked ecn decrease");
    if (valid && is_nack && expect_decrease) tally("trim decrease");
    if (valid && x > 0 && !eligible) tally("not eligible");
    if (valid && eligible && srtt_pre != 0 && now24 < last_decrease) tally("eligible across wrap");
  endtask

  task check_apply(bit valid, bit is_nack, longint acked_bytes, bit decrease, bit increase,
                   longint factor, longint cwnd, longint inflight, longint ai_count,
                   longint cwnd_min, longint cwnd_max, longint ai_step, string label);
    window_t expect_value;
    if (valid) begin
      expect_value = law_window(
          is_nack,
          decrease,
          increase,
          256 - factor,
          acked_bytes,
          cwnd,
          inflight,
          ai_count,
          cwnd_min,
          cwnd_max,
          ai_step
      );
    end else begin
      expect_value = '{clamp: 0, cwnd: cwnd, inflight: inflight, ai_count: ai_count};
    end
    vif.apply_valid = valid;
    vif.apply_nack = is_nack;
    vif.acked_bytes = acked_bytes[19:0];
    vif.decrease_in = decrease;
    vif.increase_allowed_in = increase;
    vif.factor_in = factor[8:0];
    vif.cwnd_in = cwnd[21:0];
    vif.inflight_in = inflight[21:0];
    vif.ai_in = ai_count[21:0];
    vif.cwnd_min = cwnd_min[21:0];
    vif.cwnd_max = cwnd_max[21:0];
    vif.ai_step = ai_step[15:0];
    tick();
    checked++;
    if (vif.cwnd_out !== expect_value.cwnd[21:0] ||
        vif.inflight_out !== expect_value.inflight[21:0] ||
        vif.ai_out !== expect_value.ai_count[21:0] || vif.acked_clamp !== expect_value.clamp)
      fail($sformatf(
           "%s: valid %b nack %b acked %0d dec %b inc %b factor %0d cwnd %0d inflight %0d ai %0d bounds %0d %0d step %0d gives cwnd %0d inflight %0d ai %0d clamp %b, expected %0d %0d %0d %b",
           label,
           valid,
           is_nack,
           acked_bytes,
           decrease,
           increase,
           factor,
           cwnd,
           inflight,
           ai_count,
           cwnd_min,
           cwnd_max,
           ai_step,
           vif.cwnd_out,
           vif.inflight_out,
           vif.ai_out,
           vif.acked_clamp,
           expect_value.cwnd,
           expect_value.inflight,
           expect_value.ai_count,
           expect_value.clamp
           ));
    if (valid) begin
      if (decrease && expect_value.cwnd == cwnd_min && (cwnd * factor) >> 8 < cwnd_min)
        tally("decrease clamp");
      else if (decrease) tally("decrease");
      if (increase && !decrease && expect_value.cwnd == cwnd_max && cwnd + ai_step > cwnd_max)
        tally("increase clamp");
      else if (increase && !decrease && expect_value.cwnd != cwnd) tally("increase");
      if (increase && !decrease && expect_value.ai_count == (1 << 22) - 1 &&
          ai_count + (acked_bytes < inflight ? acked_bytes : inflight) - cwnd > (1 << 22) - 1)
        tally("ai saturation");
      if (expect_value.clamp) tally("acked clamp");
    end
  endtask

  // the four steps chained through the DUT against the whole law
  task check_event(law_event ev, string label);
    law_t expect_value = control_law(
        ev.is_nack,
        ev.marked,
        ev.srtt_pre,
        ev.ecn_pre,
        ev.rtt_target,
        ev.gain_d,
        ev.gain_e,
        ev.md_max,
        ev.trim_md,
        ev.now24,
        ev.last_decrease,
        ev.acked_bytes,
        ev.cwnd,
        ev.inflight,
        ev.ai_count,
        ev.cwnd_min,
        ev.cwnd_max,
        ev.ai_step
    );
    check_excess(ev.srtt_pre, ev.rtt_target, {label, ", excess"});
    check_terms(longint'(vif.excess), ev.ecn_pre, ev.gain_d, ev.gain_e, {label, ", terms"});
    check_decide(1, ev.is_nack, ev.marked, longint'(vif.term_delay), longint'(vif.term_ecn),
                 vif.below_target, ev.md_max, ev.trim_md, ev.now24, ev.last_decrease, ev.srtt_pre, {
                 label, ", decide"});
    check_apply(1, ev.is_nack, ev.acked_bytes, vif.decrease, vif.increase_allowed,
                longint'(vif.factor), ev.cwnd, ev.inflight, ev.ai_count, ev.cwnd_min, ev.cwnd_max,
                ev.ai_step, {label, ", apply"});
    if (vif.cwnd_out !== expect_value.cwnd[21:0] ||
        vif.inflight_out !== expect_value.inflight[21:0] ||
        vif.ai_out !== expect_value.ai_count[21:0] ||
        vif.last_decrease_out !== expect_value.last_decrease[23:0] ||
        vif.acked_clamp !== expect_value.clamp)
      fail($sformatf(
           "%s: event gives cwnd %0d inflight %0d ai %0d last %h clamp %b, expected %0d %0d %0d %h %b",
           label,
           vif.cwnd_out,
           vif.inflight_out,
           vif.ai_out,
           vif.last_decrease_out,
           vif.acked_clamp,
           expect_value.cwnd,
           expect_value.inflight,
           expect_value.ai_count,
           expect_value.last_decrease,
           expect_value.clamp
           ));
    if (expect_value.cwnd < ev.cwnd_min || expect_value.cwnd > ev.cwnd_max)
      fail($sformatf("%s: reference cwnd %0d outside bounds", label, expect_value.cwnd));
    if (expect_value.decrease) tally("event decrease");
    else if (expect_value.increase) tally("event increase");
    else tally("event hold");
  endtask

  task run_directed();
    law_event ev = new();
    // excess
    check_excess(0, 0, "srtt zero, target zero");
    check_excess(0, 12000, "srtt zero");
    check_excess(12000 << 4, 12000, "at target");
    check_excess((12000 << 4) - 1, 12000, "just below target");
    check_excess((12000 + 65535) << 4, 12000, "excess exactly 65535");
    check_excess((12000 + 65536) << 4, 12000, "excess 65536 clamps");
    check_excess((1 << 24) - 1, 0, "largest excess clamps");
    check_excess(16, 1, "smallest srtt");
    // terms
    check_terms(65535, 65535, 65535, 65535, "largest terms");
    check_terms(65535, 0, 262, 0, "default delay gain");
    check_terms(0, 65535, 0, 32768, "default ecn gain");
    check_terms(255, 511, 256, 32768, "terms below one");
    // cut: x above MD_MAX and the NACK trim factor
    check_decide(1, 0, 1, 200, 100, 0, 128, 64, 5000, 0, 0, "x above md_max");
    check_decide(1, 0, 1, 100, 28, 0, 128, 64, 5000, 0, 0, "x at md_max");
    check_decide(1, 0, 1, 100, 27, 0, 128, 64, 5000, 0, 0, "x below md_max");
    check_decide(1, 0, 1, 65535, 255, 0, 255, 64, 5000, 0, 0, "largest terms");
    check_decide(1, 0, 1, 65535, 255, 0, 0, 64, 5000, 0, 0, "md_max zero");
    check_decide(1, 1, 1, 65535, 255, 1, 128, 64, 5000, 0, 0, "nack trim factor");
    check_decide(1, 1, 0, 0, 0, 1, 128, 0, 5000, 0, 0, "nack with trim zero");
    check_decide(1, 1, 1, 0, 0, 1, 128, 255, 5000, 0, 0, "nack with trim 255");
    check_decide(1, 0, 0, 0, 0, 1, 128, 64, 5000, 0, 16000, "no cut, below target");
    check_decide(1, 0, 1, 0, 0, 0, 128, 64, 5000, 0, 16000, "no cut, above target");
    check_decide(0, 0, 1, 10, 0, 0, 128, 64, 5000, 0, 0, "not valid");
    // the ECN term applies to marked events only
    check_decide(1, 0, 0, 0, 100, 1, 128, 64, 5000, 0, 0, "unmarked, ecn term ignored");
    check_decide(1, 0, 1, 0, 100, 1, 128, 64, 5000, 0, 0, "marked, ecn term cuts");
    check_decide(1, 0, 0, 50, 100, 0, 128, 64, 5000, 0, 0, "unmarked, delay term alone");
    check_decide(1, 0, 0, 200, 255, 0, 128, 64, 5000, 0, 0, "unmarked, delay above md_max");
    check_decide(1, 0, 0, 128, 255, 0, 128, 64, 5000, 0, 0, "unmarked, delay at md_max");
    check_decide(1, 0, 1, 0, 0, 1, 128, 64, 5000, 0, 0, "marked, no terms, no increase");
    check_decide(1, 0, 1, 0, 100, 1, 128, 64, 'h000100, 'h0000f0, 'h11 << 4,
                 "marked, not eligible, no increase");
    check_decide(1, 0, 0, 0, 100, 1, 128, 64, 'h000100, 'h0000f0, 'h11 << 4,
                 "unmarked, not eligible, increase");
    check_decide(1, 0, 0, 0, 255, 1, 0, 64, 5000, 0, 0, "unmarked, md_max zero");
    check_decide(1, 1, 0, 0, 255, 1, 128, 64, 5000, 0, 0, "unmarked nack trims");
    check_decide(0, 0, 0, 0, 100, 1, 128, 64, 5000, 0, 0, "unmarked, not valid");
    // eligibility with 24-bit wrap
    check_decide(1, 0, 1, 10, 0, 0, 128, 64, 'h000010, 'hfffff0, 'h20 << 4, "wrapped age equal");
    check_decide(1, 0, 1, 10, 0, 0, 128, 64, 'h000010, 'hfffff0, 'h21 << 4, "wrapped age short");
    check_decide(1, 0, 1, 10, 0, 0, 128, 64, 'h000100, 'h0000f0, 'h10 << 4, "age equal");
    check_decide(1, 0, 1, 10, 0, 0, 128, 64, 'h000100, 'h0000f0, 'h11 << 4, "age short");
    check_decide(1, 0, 1, 10, 0, 0, 128, 64, 'h7fffff, 'h800000, (1 << 24) - 1, "largest age");
    check_decide(1, 0, 1, 10, 0, 0, 128, 64, 'h800000, 'h800000, 0, "srtt zero always eligible");
    check_decide(1, 0, 1, 10, 0, 0, 128, 64, 'h800000, 'h800000, 16, "age zero");
    // decrease clamp at CWND_MIN
    check_apply(1, 0, 100, 1, 0, 128, 10000, 5000, 700, 9216, 100000, 4096, "decrease to min");
    check_apply(1, 0, 100, 1, 0, 128, 18432, 5000, 700, 9216, 100000, 4096,
                "decrease to min exactly");
    check_apply(1, 0, 100, 1, 0, 128, 18433, 5000, 700, 9216, 100000, 4096, "decrease above min");
    check_apply(1, 1, 100, 1, 0, 1, (1 << 22) - 1, 5000, 700, 1, (1 << 22) - 1, 4096,
                "deepest cut");
    check_apply(1, 0, 100, 1, 0, 255, (1 << 22) - 1, 5000, 700, 1, (1 << 22) - 1, 4096,
                "shallowest cut");
    // increase clamp at CWND_MAX
    check_apply(1, 0, 6000, 0, 1, 256, 10000, 6000, 4000, 9216, 12000, 4096, "increase to max");
    check_apply(1, 0, 6000, 0, 1, 256, 10000, 6000, 4000, 9216, 14096, 4096,
                "increase to max exactly");
    check_apply(1, 0, 6000, 0, 1, 256, 10000, 6000, 4000, 9216, 14097, 4096, "increase below max");
    check_apply(1, 0, 5999, 0, 1, 256, 10000, 6000, 4000, 9216, 14097, 4096, "a one below cwnd");
    check_apply(1, 0, 0, 0, 1, 256, (1 << 22) - 1, 0, (1 << 22) - 1, 1, (1 << 22) - 1, 65535,
                "a equal to largest cwnd");
    // ai saturation
    check_apply(1, 0, (1 << 20) - 1, 0, 1, 256, 1, (1 << 22) - 1, (1 << 22) - 1, 1, 1, 4096,
                "ai saturates");
    check_apply(1, 0, 3, 0, 1, 256, 1, 3, (1 << 22) - 3, 1, 1, 4096, "ai one above limit");
    check_apply(1, 0, 2, 0, 1, 256, 1, 3, (1 << 22) - 3, 1, 1, 4096, "ai at limit");
    // acked above inflight
    check_apply(1, 0, 5001, 0, 1, 256, 10000, 5000, 0, 9216, 100000, 4096, "acked above inflight");
    check_apply(1, 0, 5000, 0, 1, 256, 10000, 5000, 0, 9216, 100000, 4096,
                "acked equal to inflight");
    check_apply(1, 1, 5001, 0, 0, 256, 10000, 5000, 0, 9216, 100000, 4096,
                "trimmed above inflight");
    check_apply(1, 1, 100, 0, 1, 256, 10000, 5000, 9000, 9216, 100000, 4096,
                "nack never increases");
    check_apply(1, 0, 100, 0, 0, 256, 10000, 5000, 9000, 9216, 100000, 4096, "hold");
    check_apply(0, 0, 100, 1, 1, 128, 10000, 5000, 9000, 9216, 100000, 4096, "not valid");
    // whole events from the reset profile
    ev.randomize_event();
    ev.rtt_target = 12000;
    ev.gain_d = 262;
    ev.gain_e = 32768;
    ev.md_max = 128;
    ev.trim_md = 64;
    ev.cwnd_min = 9216;
    ev.cwnd_max = (1 << 22) - 1;
    ev.ai_step = 4096;
    ev.cwnd = 65536;
    ev.inflight = 30000;
    ev.ai_count = 60000;
    ev.acked_bytes = 9000;
    ev.is_nack = 0;
    ev.marked = 0;
    ev.ecn_pre = 0;
    ev.srtt_pre = 0;
    check_event(ev, "first ack");
    ev.ecn_pre = 40000;
    ev.srtt_pre = 10000 << 4;
    ev.last_decrease = ev.now24;
    check_event(ev, "unmarked ack after marks");
    ev.last_decrease = (ev.now24 - 10000 + TWO24) % TWO24;
    ev.marked = 1;
    check_event(ev, "marked ack");
    ev.marked = 0;
    ev.ecn_pre = 0;
    ev.srtt_pre = 20000 << 4;
    ev.last_decrease = (ev.now24 - 20000 + TWO24) % TWO24;
    check_event(ev, "delay above target");
    ev.is_nack = 1;
    check_event(ev, "trim");
  endtask

  task run_random(int count);
    law_event ev = new();
    for (int n = 0; n < count; n++) begin
      ev.randomize_event();
      check_event(ev, "random event");
    end
    // apply step alone, including factors the decide step does not make
    for (int n = 0; n < count; n++) begin
      bit decrease;
      ev.randomize_event();
      decrease = pick(2) == 0;
      check_apply(pick(7) != 0, ev.is_nack, ev.acked_bytes, decrease, !decrease && coin(),
                  decrease ? 1 + pick(254) : 256, ev.cwnd, ev.inflight, ev.ai_count, ev.cwnd_min,
                  ev.cwnd_max, ev.ai_step, "random apply");
    end
  endtask

  task run();
    string expected_outcomes[$] = '{
        "excess clamp",
        "cut at md_max",
        "unmarked ecn increase",
        "marked ecn decrease",
        "trim decrease",
        "not eligible",
        "eligible across wrap",
        "decrease clamp",
        "decrease",
        "increase clamp",
        "increase",
        "ai saturation",
        "acked clamp",
        "event decrease",
        "event increase",
        "event hold"
    };
    run_directed();
    run_random(100000);
    finish($sformatf("ctrl_law: %0d step vectors, %0d errors", checked, errors), expected_outcomes);
  endtask
endclass

module tb_ctrl_law;
  ctrl_law_bus bus ();

  lcc_ctrl_law u_dut (
      .clk                (bus.clk),
      .srtt_pre           (bus.srtt_pre),
      .rtt_target         (bus.rtt_target),
      .excess             (bus.excess),
      .below_target       (bus.below_target),
      .ecn_pre            (bus.ecn_pre),
      .gain_d             (bus.gain_d),
      .gain_e             (bus.gain_e),
      .excess_in          (bus.excess_in),
      .term_delay         (bus.term_delay),
      .term_ecn           (bus.term_ecn),
      .event_valid        (bus.event_valid),
      .is_nack            (bus.is_nack),
      .decide_marked      (bus.decide_marked),
      .term_delay_in      (bus.term_delay_in),
      .term_ecn_in        (bus.term_ecn_in),
      .below_target_in    (bus.below_target_in),
      .md_max             (bus.md_max),
      .trim_md            (bus.trim_md),
      .now24              (bus.now24),
      .last_decrease_in   (bus.last_decrease_in),
      .decide_srtt_pre    (bus.decide_srtt_pre),
      .decrease           (bus.decrease),
      .increase_allowed   (bus.increase_allowed),
      .factor             (bus.factor),
      .last_decrease_out  (bus.last_decrease_out),
      .apply_valid        (bus.apply_valid),
      .apply_nack         (bus.apply_nack),
      .acked_bytes        (bus.acked_bytes),
      .decrease_in        (bus.decrease_in),
      .increase_allowed_in(bus.increase_allowed_in),
      .factor_in          (bus.factor_in),
      .cwnd_in            (bus.cwnd_in),
      .inflight_in        (bus.inflight_in),
      .ai_in              (bus.ai_in),
      .cwnd_min           (bus.cwnd_min),
      .cwnd_max           (bus.cwnd_max),
      .ai_step            (bus.ai_step),
      .cwnd_out           (bus.cwnd_out),
      .inflight_out       (bus.inflight_out),
      .ai_out             (bus.ai_out),
      .acked_clamp        (bus.acked_clamp)
  );

  // fault for showing that the bound checker fires
  initial begin
    if ($test$plusargs("inject_fault")) begin
      force u_dut.increase_allowed = u_dut.decrease;
    end
  end

  initial begin
    ctrl_law_test test;
    bus.clk = 1'b0;
    test = new(bus);
    test.run();
    $finish;
  end
endmodule
