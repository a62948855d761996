package lcc_fbmath_ref_pkg;

  localparam longint TWO32 = 64'd1 << 32;
  localparam longint TWO24 = 64'd1 << 24;
  localparam longint TWO16 = 64'd1 << 16;

  localparam longint TYPE_ACK = 0;
  localparam longint TYPE_ECN = 1;
  localparam longint TYPE_NACK = 2;

  function automatic longint min64(longint a, longint b);
    return a < b ? a : b;
  endfunction

  function automatic longint max64(longint a, longint b);
    return a > b ? a : b;
  endfunction

  // feedback validation, checks 1 to 5
  typedef struct {
    bit drop_range;
    bit drop_type;
    bit drop_trim;
    bit event_drop;
    bit ts_future;
    bit ts_old;
    bit sample_valid;
    longint sample;
  } front_checks_t;

  function automatic front_checks_t front_checks(bit [127:0] fb, longint now32, longint horizon,
                                                 longint num_conn, bit trim_en);
    front_checks_t result = '{default: 0};
    longint conn = longint'(fb[12:0]);
    longint fb_type = longint'(fb[27:25]);
    longint echo = longint'(fb[95:64]);
    longint d;
    if (conn >= num_conn) result.drop_range = 1;
    else if (fb_type > TYPE_NACK) result.drop_type = 1;
    else if (fb_type == TYPE_NACK && !trim_en) result.drop_trim = 1;
    result.event_drop = result.drop_range || result.drop_type || result.drop_trim;
    if (!result.event_drop && fb_type != TYPE_NACK) begin
      d = (now32 - echo + TWO32) % TWO32;
      if (d >= (TWO32 / 2)) result.ts_future = 1;
      else if (d >= horizon) result.ts_old = 1;
      else begin
        result.sample_valid = 1;
        result.sample = d;
      end
    end
    return result;
  endfunction

  // feedback validation, checks 6 to 8
  typedef struct {
    bit drop_inactive;
    bit drop_generation;
    bit drop_path;
    bit state_drop;
  } record_checks_t;

  function automatic record_checks_t record_checks(
      bit event_valid, bit active, longint rec_generation, longint path_count,
      longint fb_generation, longint fb_path, bit mp_en);
    record_checks_t result = '{default: 0};
    if (event_valid) begin
      if (!active) result.drop_inactive = 1;
      else if (rec_generation != fb_generation) result.drop_generation = 1;
      else if (mp_en ? fb_path >= path_count : fb_path != 0) result.drop_path = 1;
    end
    result.state_drop = result.drop_inactive || result.drop_generation || result.drop_path;
    return result;
  endfunction

  // delay estimator, steps 1 and 2 with the floor check
  typedef struct {
    bit floor_reject;
    bit sample_pass;
    longint min_rtt;
    longint min_start;
  } min_step_t;

  function automatic min_step_t min_step(bit sample_valid, longint r, longint rtt_floor, longint w,
                                         longint min_window, longint min_rtt, longint min_start);
    min_step_t result;
    bit expired;
    result.floor_reject = sample_valid && r < max64(rtt_floor, 1);
    result.sample_pass = sample_valid && !result.floor_reject;
    result.min_rtt = min_rtt;
    result.min_start = min_start;
    if (result.sample_pass) begin
      expired = min_rtt == 0 || ((w - min_start + TWO16) % TWO16) >= min_window;
      if (expired) begin
        result.min_rtt   = r;
        result.min_start = w;
      end else begin
        result.min_rtt = min64(min_rtt, r);
      end
    end
    return result;
  endfunction

  // delay estimator, step 3
  function automatic bit is_outlier(longint r, longint outlier_mult, longint min_rtt);
    return r > outlier_mult * min_rtt;
  endfunction

  // delay estimator, step 4
  function automatic longint srtt_update(longint srtt_eff, longint r, longint srtt_shift);
    if (srtt_eff == 0) return r << 4;
    return srtt_eff - (srtt_eff >> srtt_shift) + ((r << 4) >> srtt_shift);
  endfunction

  // ECN estimator
  typedef struct {
    bit sample_valid;
    longint sample;
    bit marked;
  } ecn_sample_t;

  function automatic ecn_sample_t ecn_sample(longint fb_type, longint p, longint ecn_count);
    ecn_sample_t result = '{default: 0};
    longint e;
    if (fb_type == TYPE_ACK || fb_type == TYPE_ECN) begin
      e = min64(ecn_count, p);
      if (fb_type == TYPE_ECN && e < 1) e = 1;
      result.marked = e > 0;
      if (p > 0) begin
        result.sample_valid = 1;
        result.sample = e * (65535 / p);
      end
    end
    return result;
  endfunction

  function automatic longint ecn_average(longint fraction, longint s, longint ecn_shift);
    return fraction - (fraction >> ecn_shift) + (s >> ecn_shift);
  endfunction

  // control law, step 1
  function automatic longint law_excess(longint srtt_pre, longint rtt_target);
    if (srtt_pre == 0) return 0;
    return min64(65535, max64(0, (srtt_pre >> 4) - rtt_target));
  endfunction

  function automatic bit law_below_target(longint srtt_pre, longint rtt_target);
    return srtt_pre == 0 || (srtt_pre >> 4) < rtt_target;
  endfunction

  // control law, step 2
  function automatic longint law_term_delay(longint excess, longint gain_d);
    return (excess * gain_d) >> 16;
  endfunction

  function automatic longint law_term_ecn(longint ecn_pre, longint gain_e);
    return (ecn_pre * gain_e) >> 24;
  endfunction

  // control law, steps 3 and 4
  function automatic longint law_cut(bit is_nack, bit marked, longint x_d, longint x_e,
                                     longint md_max, longint trim_md);
    if (is_nack) return trim_md;
    return marked ? min64(md_max, x_d + x_e) : min64(md_max, x_d);
  endfunction

  function automatic bit law_eligible(longint srtt_pre, longint now24, longint last_decrease);
    return srtt_pre == 0 || ((now24 - last_decrease + TWO24) % TWO24) >= (srtt_pre >> 4);
  endfunction

  // control law, steps 5 to 8
  typedef struct {
    bit clamp;
    longint cwnd;
    longint inflight;
    longint ai_count;
  } window_t;

  function automatic window_t law_window(
      bit is_nack, bit decrease, bit increase, longint x, longint acked_bytes, longint cwnd_eff,
      longint inflight, longint ai_count, longint cwnd_min, longint cwnd_max, longint ai_step);
    window_t result;
    longint  credit = min64(acked_bytes, inflight);
    longint  a;
    result.clamp = acked_bytes > inflight;
    result.inflight = inflight - credit;
    result.cwnd = cwnd_eff;
    result.ai_count = ai_count;
    if (decrease) begin
      result.cwnd = max64(cwnd_min, (cwnd_eff * (256 - x)) >> 8);
      result.ai_count = 0;
    end else if (increase && !is_nack) begin
      a = ai_count + credit;
      if (a >= cwnd_eff) begin
        result.cwnd = min64(cwnd_max, cwnd_eff + ai_step);
        result.ai_count = min64(a - cwnd_eff, (64'd1 << 22) - 1);
      end else begin
        result.ai_count = a;
      end
    end
    return result;
  endfunction

  // whole control law for one event
  typedef struct {
    longint x;
    bit decrease;
    bit increase;
    bit clamp;
    longint cwnd;
    longint inflight;
    longint ai_count;
    longint last_decrease;
  } law_t;

  function automatic law_t control_law(
      bit is_nack, bit marked, longint srtt_pre, longint ecn_pre, longint rtt_target,
      longint gain_d, longint gain_e, longint md_max, longint trim_md, longint now24,
      longint last_decrease, longint acked_bytes, longint cwnd_eff, longint inflight,
      longint ai_count, longint cwnd_min, longint cwnd_max, longint ai_step);
    law_t result;
    window_t window;
    longint excess = law_excess(srtt_pre, rtt_target);
    longint x_d = law_term_delay(excess, gain_d);
    longint x_e = law_term_ecn(ecn_pre, gain_e);
    bit eligible = law_eligible(srtt_pre, now24, last_decrease);
    result.x = law_cut(is_nack, marked, x_d, x_e, md_max, trim_md);
    result.decrease = eligible && result.x > 0;
    result.increase = !result.decrease && !is_nack && !marked && result.x == 0 &&
        law_below_target(srtt_pre, rtt_target);
    window = law_window(
        is_nack,
        result.decrease,
        result.increase,
        result.x,
        acked_bytes,
        cwnd_eff,
        inflight,
        ai_count,
        cwnd_min,
        cwnd_max,
        ai_step
    );
    result.clamp = window.clamp;
    result.cwnd = window.cwnd;
    result.inflight = window.inflight;
    result.ai_count = window.ai_count;
    result.last_decrease = result.decrease ? now24 : last_decrease;
    return result;
  endfunction

  // reciprocal
  typedef struct {
    longint y1;
    int k;
  } recip_t;

  function automatic recip_t reciprocal(longint c);
    recip_t result;
    longint m;
    longint i;
    longint y0;
    longint t;
    longint u;
    result.k = 0;
    for (int b = 0; b < 22; b++) if (c[b]) result.k = b;
    m = ((c << (21 - result.k)) >> 6) % TWO16;
    i = (m >> 8) % 128;
    y0 = (64'd1 << 31) / ((64'd1 << 15) + (64'd1 << 8) * i + (64'd1 << 7));
    t = m * y0;
    u = (TWO32 - t) >> 16;
    result.y1 = min64((y0 * u) >> 15, 65535);
    return result;
  endfunction

  function automatic real reciprocal_error(longint c, recip_t r);
    real value = real'(r.y1) * (2.0 ** (-(16 + r.k))) * real'(c);
    return value > 1.0 ? value - 1.0 : 1.0 - value;
  endfunction

  // pace
  function automatic longint pace_value(longint srtt, longint cwnd, longint pace_min,
                                        longint pace_max);
    recip_t r;
    if (srtt == 0) return pace_min;
    r = reciprocal(cwnd);
    return min64(pace_max, max64(pace_min, min64(TWO32 - 1, (srtt * r.y1) >> (4 + r.k))));
  endfunction

  // random operands for the unit benches
  virtual class random_draw;
    function longint pick(int unsigned high, int unsigned low = 0);
      return longint'($urandom_range(high, low));
    endfunction

    function longint jitter(int unsigned span);
      return longint'($urandom_range(2 * span)) - longint'(span);
    endfunction

    function bit coin();
      return bit'($urandom_range(1));
    endfunction

    function longint spread(int width);
      int bits = $urandom_range(width);
      longint value = {$urandom, $urandom};
      return bits == 0 ? 0 : value & ((64'd1 << bits) - 1);
    endfunction
  endclass

  // error count, outcome tally and verdict
  virtual class unit_test extends random_draw;
    int errors;
    int checked;
    int outcome_count[string];

    virtual function void fail(string what);
      errors++;
      if (errors <= 20) $display("error: %s", what);
    endfunction

    function void tally(string outcome);
      if (outcome_count.exists(outcome)) outcome_count[outcome]++;
      else outcome_count[outcome] = 1;
    endfunction

    // The test passes only with no error, every expected outcome reached and
    // more than min_checked results compared.
    function void finish(string summary, string expected_outcomes[$] = '{}, int min_checked = 0);
      string missing = "";
      foreach (expected_outcomes[i])
      if (!outcome_count.exists(expected_outcomes[i]))
        missing = {missing, " ", expected_outcomes[i]};
      $display("%s", summary);
      foreach (outcome_count[outcome]) $display("  %-20s %0d", outcome, outcome_count[outcome]);
      if (missing != "") $display("outcomes never reached:%s", missing);
      if (errors == 0 && missing == "" && checked > min_checked) $display("TEST PASSED");
      else $display("TEST FAILED");
    endfunction
  endclass

endpackage
