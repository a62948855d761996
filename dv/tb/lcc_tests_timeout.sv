import lcc_tb_pkg::*;
import lcc_plant_pkg::*;

// Directed tests of the timeout tracker. The scoreboard applies every fire
// of the model and matches every probe record; each test adds its own
// expectation on top.

class lcc_timeout_test extends lcc_directed_test;
  lcc_output_record probes      [$];
  lcc_output_record grants      [$];
  // grants not yet acknowledged, by connection
  lcc_output_record unacked[int]    [$];
  bit               feeding;

  function new(lcc_env env);
    super.new(env);
  endfunction

  // a class with a short timer and a window that only the timer closes
  function lcc_profile timer_profile(int rto_min, int rto_multiple = 1, int backoff_max = 6);
    lcc_profile profile = new();
    profile.rto_min = 16'(rto_min);
    profile.rto_multiple = 4'(rto_multiple);
    profile.backoff_max = 3'(backoff_max);
    return profile;
  endfunction

  function void fixed_cwnd(lcc_profile profile, int window);
    profile.cwnd_min  = 22'(window);
    profile.cwnd_max  = 22'(window);
    profile.cwnd_init = 22'(window);
  endfunction

  // requests spaced `spacing` ns apart once released
  function void fixed_pace(lcc_profile profile, int length, int spacing);
    bit [31:0] pace = 32'((longint'(spacing) << 16) / length);
    profile.pace_min = pace;
    profile.pace_max = pace;
  endfunction

  virtual function void on_output(lcc_output_record record);
    super.on_output(record);
    if (record.kind == KIND_PROBE) probes.push_back(record);
    if (record.kind == KIND_GRANT) begin
      grants.push_back(record);
      unacked[record.conn].push_back(record);
    end
  endfunction

  function int probe_count(int conn);
    int total = 0;
    foreach (probes[i]) if (probes[i].conn == conn) total++;
    return total;
  endfunction

  task wait_probes(int conn, int total, int limit);
    int start = env.cycle;
    while (probe_count(conn) < total && env.cycle - start < limit) env.wait_cycles(1);
    check(probe_count(conn) >= total, $sformatf(
          "conn %0d: %0d probes in %0d cycles, expected %0d", conn, probe_count(conn), limit, total
          ));
  endtask

  // slot of a record's entropy, and its epoch
  function int slot_of(lcc_output_record record, output int epoch);
    bit [15:0] folded = record.entropy ^ 16'((32'(record.conn) * 40503) & 32'hFFFF);
    epoch = folded[7:4];
    return int'(folded[3:0]);
  endfunction

  // full release time of a grant or probe
  function longint unsigned release_of(lcc_output_record record);
    bit [18:0] difference = record.release_time - record.engine_time[18:0];
    longint signed offset = longint'(difference);
    if (difference[18]) offset -= longint'(1) << 19;
    return longint'(record.engine_time) + offset;
  endfunction

  // acknowledges a grant or probe on its own slot with its release time
  // as echo
  task ack_record(lcc_output_record record, int acked_bytes = -1);
    int epoch;
    int slot = slot_of(record, epoch);
    lcc_feedback feedback;
    bit [31:0] echo;
    longint unsigned release_ns = release_of(record);
    echo = release_ns[31:0];
    env.wait_inputs_sent();
    feedback = env.make_feedback(
        record.conn,
        slot,
        FB_TYPE_ACK,
        (acked_bytes < 0) ? int'(record.length) : acked_bytes,
        1,
        0,
        echo
    );
    env.send_feedback(feedback);
    env.wait_inputs_sent();
  endtask

  // keeps `depth` requests of one connection waiting while `feeding`
  task feed(int conn, int class_id, int length, int depth);
    feeding = 1;
    fork
      begin
        while (feeding) begin
          if (env.scoreboard.entry(conn).queue.size() < depth && env.request_queue.size() == 0)
            void'(env.send_request(conn, length, class_id));
          env.wait_cycles(20);
        end
      end
    join_none
  endtask

  function lcc_conn_state model_state(int conn);
    lcc_conn_entry item = env.scoreboard.entry(conn);
    return item.candidates[0];
  endfunction

  // start of the tick in which the timer of `conn` is next due, by the model
  function longint unsigned next_due_ns(int conn);
    lcc_conn_state state = model_state(conn);
    longint signed start = lcc_timer_model::tick_start(state.timer.due_low, env.engine_time);
    return (start < 0) ? 0 : longint'(start);
  endfunction

  task wait_until(longint unsigned time_ns);
    while (env.engine_time < time_ns) env.wait_cycles(1);
  endtask

  task expect_counter_at_least(int index, int value);
    bit [31:0] seen;
    env.read_counter(index, seen);
    check(seen >= value, $sformatf(
          "counter %0d reads %0d, expected at least %0d", index, seen, value));
  endtask

  // stop the feeder and flush what is left
  task close_all(int conn);
    feeding = 0;
    env.wait_cycles(40);
    env.wait_inputs_sent();
    close_checked(conn);
  endtask
endclass

// Without any acknowledgement every active fire times the connection out.
// The period doubles with each timeout up to BACKOFF_MAX, and an ACK that
// credits bytes starts it again from RTO_MIN.
class test_timer_backoff extends lcc_timeout_test;
  localparam int CONN = 40;
  localparam int CLASS_ID = 1;
  localparam int RTO_TICKS = 4;
  localparam int CAP = 3;
  localparam int LENGTH = 1000;
  // two periods of grants at 2 us apart stay far below the window
  localparam int WINDOW = 200000;
  localparam int SPACING_NS = 2000;
  localparam int TOLERANCE_NS = 512;

  function new(lcc_env env);
    super.new(env);
  endfunction

  function longint signed interval(int first);
    return longint'(release_of(probes[first+1])) - longint'(release_of(probes[first]));
  endfunction

  task body();
    lcc_profile profile = timer_profile(RTO_TICKS, 1, CAP);
    lcc_conn_record record;
    bit [31:0] timeouts;
    fixed_cwnd(profile, WINDOW);
    fixed_pace(profile, LENGTH, SPACING_NS);
    apply_checked(CLASS_ID, profile);
    open_checked(CONN, CLASS_ID);
    feed(CONN, CLASS_ID, LENGTH, 8);

    // timeouts from the second active fire on, backoff 1, 2, 3, 3, 3
    wait_probes(CONN, CAP + 3, 200000);
    if (probe_count(CONN) < CAP + 3) begin
      close_all(CONN);
      return;
    end
    for (int k = 0; k + 1 < CAP + 3; k++) begin
      int shift = (k + 1 < CAP) ? k + 1 : CAP;
      longint signed expected = longint'(RTO_TICKS << shift) * TICK_NS;
      longint signed seen = interval(k);
      check(seen >= expected - TOLERANCE_NS && seen <= expected + TOLERANCE_NS, $sformatf(
            "probes %0d and %0d are %0d ns apart, expected %0d", k, k + 1, seen, expected));
    end
    env.read_connection(CONN, record);
    check(record.backoff() == CAP, $sformatf(
          "backoff %0d at the cap, expected %0d", record.backoff(), CAP));
    env.check_connection(CONN);

    // a crediting ACK of the newest grant clears the backoff
    ack_record(last_grant[CONN]);
    env.wait_cycles(40);
    env.read_connection(CONN, record);
    check(record.backoff() == 0 && record.progress(), $sformatf(
          "after an ACK backoff %0d progress %0d", record.backoff(), record.progress()));
    env.check_connection(CONN);

    // the next timeout starts the doubling again
    env.read_counter(COUNTER_TIMEOUT, timeouts);
    begin
      bit [31:0] now_count = timeouts;
      int start = env.cycle;
      while (now_count == timeouts && env.cycle - start < 100000) begin
        env.wait_cycles(500);
        env.read_counter(COUNTER_TIMEOUT, now_count);
      end
      check(now_count == timeouts + 1, $sformatf(
            "TIMEOUT went from %0d to %0d after the ACK", timeouts, now_count));
    end
    env.read_connection(CONN, record);
    check(record.backoff() == 1, $sformatf(
          "backoff %0d after the first timeout that follows the ACK", record.backoff()));
    env.check_connection(CONN);
    close_all(CONN);
    expect_counter_at_least(COUNTER_TIMEOUT, CAP + 4);
    check_exact(CONN);
  endtask
endclass

// The probe of a connection timeout: kind 1, length 0, the entropy of the
// best live slot, and T + 64 of its fire in the release field, within the
// steady fire bound of the due tick.
class test_timer_probe_format extends lcc_timeout_test;
  localparam int CONN = 41;
  localparam int CLASS_ID = 2;
  localparam int RTO_TICKS = 4;
  localparam int LENGTH = 1500;

  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_profile profile = timer_profile(RTO_TICKS);
    lcc_conn_record record;
    lcc_output_record probe;
    int epoch;
    int grant_slot;
    int best;
    longint unsigned fire_start;
    longint unsigned fire_time;
    longint signed latency;
    apply_checked(CLASS_ID, profile);
    open_checked(CONN, CLASS_ID);
    void'(env.send_request(CONN, LENGTH, CLASS_ID));
    wait_outputs(CONN, KIND_GRANT, 1);
    grant_slot = slot_of(last_grant[CONN], epoch);

    // the first fire only moves the bucket, the second times out
    wait_probes(CONN, 1, 40000);
    if (probes.size() == 0) return;
    probe = probes[0];
    best  = (grant_slot == 0) ? 1 : 0;
    check(probe.kind == KIND_PROBE && probe.conn == CONN && probe.length == 0, $sformatf(
          "probe record %s", probe.sprint()));
    check(probe.entropy == lcc_ref_model::entropy(CONN, best, 0), $sformatf(
          "probe entropy %h, expected slot %0d's %h",
          probe.entropy,
          best,
          lcc_ref_model::entropy(
              CONN, best, 0
          )
          ));

    // the fire after the timeout runs at backoff 1, so the stored due is
    // the fire's own tick plus twice RTO_MIN
    env.read_connection(CONN, record);
    fire_start =
        longint'(lcc_timer_model::tick_start(record.due() - 20'(2 * RTO_TICKS), env.engine_time));
    fire_time = release_of(probe) - DECISION_LATENCY_NS;
    latency = longint'(fire_time) - longint'(fire_start);
    $display("probe: fire issued %0d ns after its due tick began", latency);
    check(
        latency >= 0 && latency <= TIMER_FIRE_CYCLES * env.time_step_max, $sformatf(
        "fire issued %0d ns after its due tick began, bound %0d cycles", latency, TIMER_FIRE_CYCLES
        ));
    check(record.inflight() == 0 && record.cwnd() == profile.cwnd_min, $sformatf(
          "after the timeout: %s", record.sprint()));
    env.check_connection(CONN);
    expect_counter(COUNTER_TIMEOUT, 1);
    expect_counter(COUNTER_PATH_TIMEOUT, 1);
    expect_counter(COUNTER_PROBE, 1);

    // the probe's acknowledgement credits nothing and counts no clamp
    ack_record(probe);
    env.wait_cycles(40);
    env.check_connection(CONN);
    expect_counter(COUNT_FB_ACKED_CLAMP, 0);
    check_exact(CONN);
  endtask
endclass

// One slot loses every packet without feedback while the others are
// acknowledged 2 us after release. No byte may stay in inflight for more
// than two periods plus the fire bound.
class test_timer_lost_bytes extends lcc_timeout_test;
  localparam int CONN = 42;
  localparam int CLASS_ID = 3;
  localparam int RTO_TICKS = 8;
  localparam int LOST_SLOT = 2;
  localparam int LENGTH = 1000;
  localparam int SPACING_NS = 500;
  localparam int ACK_DELAY_NS = 2000;
  localparam int TRAFFIC_NS = 80000;
  lcc_output_record pending_acks[$];
  // engine time of each acknowledgement, by the grant's release time
  longint unsigned acked_at[longint unsigned];
  int lost;

  function new(lcc_env env);
    super.new(env);
  endfunction

  // the network: the lost slot's first entropy is a black hole
  virtual function void on_output(lcc_output_record record);
    int epoch;
    int slot;
    super.on_output(record);
    if (record.kind != KIND_GRANT && record.kind != KIND_PROBE) return;
    slot = slot_of(record, epoch);
    if (slot == LOST_SLOT && epoch == 0) begin
      if (record.kind == KIND_GRANT) lost++;
      return;
    end
    pending_acks.push_back(record);
  endfunction

  virtual function void on_cycle(int cycle);
    int epoch;
    super.on_cycle(cycle);
    while (pending_acks.size() != 0 && release_of(
        pending_acks[0]
    ) + ACK_DELAY_NS <= env.engine_time) begin
      lcc_output_record record = pending_acks.pop_front();
      longint unsigned  release_ns = release_of(record);
      env.send_feedback(
          env.make_feedback(
          record.conn, slot_of(record, epoch), FB_TYPE_ACK, record.length, 1, 0, release_ns[31:0]));
      acked_at[release_ns] = env.engine_time;
    end
  endfunction

  // Bytes that may still be in inflight at `now`: grants not yet
  // acknowledged that were released within two periods and the bound.
  function longint unsigned allowed_inflight(longint unsigned now, longint unsigned period);
    longint unsigned total = 0;
    longint unsigned horizon = 2 * period + 2 * TIMER_LATE_CYCLES * env.time_step_max;
    foreach (grants[i]) begin
      longint unsigned release_ns = release_of(grants[i]);
      if (acked_at.exists(release_ns) && acked_at[release_ns] + 200 < now) continue;
      if (release_ns + horizon >= now) total += grants[i].length;
    end
    return total;
  endfunction

  task read_and_bound(longint unsigned period);
    lcc_conn_record  record;
    longint unsigned allowed;
    env.read_connection(CONN, record);
    allowed = allowed_inflight(env.engine_time, period);
    $display("lost bytes: inflight %0d, allowed %0d, %0d grants lost so far", record.inflight(),
             allowed, lost);
    check(record.inflight() <= allowed, $sformatf(
          "inflight %0d holds bytes older than two periods, at most %0d allowed",
          record.inflight(),
          allowed
          ));
  endtask

  task body();
    lcc_profile profile = timer_profile(RTO_TICKS);
    longint unsigned start;
    longint unsigned period = RTO_TICKS * TICK_NS;
    lcc_conn_record record;
    fixed_cwnd(profile, 200000);
    fixed_pace(profile, LENGTH, SPACING_NS);
    apply_checked(CLASS_ID, profile);
    open_checked(CONN, CLASS_ID);
    start = env.engine_time;
    feed(CONN, CLASS_ID, LENGTH, 8);
    for (int k = 1; k <= 4; k++) begin
      wait_until(start + k * TRAFFIC_NS / 4);
      read_and_bound(period);
    end
    expect_counter(COUNTER_TIMEOUT, 0);
    feeding = 0;
    env.wait_cycles(2 * ACK_DELAY_NS);
    wait_until(env.engine_time + 2 * period + 2 * TIMER_LATE_CYCLES * env.time_step_max);
    env.read_connection(CONN, record);
    check(record.inflight() == 0, $sformatf(
          "inflight %0d two periods after the last grant, with %0d grants lost",
          record.inflight(),
          lost
          ));
    check(lost > 0, "no grant went to the lost slot");
    env.check_connection(CONN);
    expect_counter_at_least(COUNTER_PATH_TIMEOUT, 1);
    close_all(CONN);
  endtask
endclass

// An ACK for bytes already written off credits nothing, leaves the bytes
// of the new bucket alone and counts FB_WRITTEN_OFF.
class test_timer_late_ack extends lcc_timeout_test;
  localparam int CONN = 43;
  localparam int CLASS_ID = 4;
  localparam int RTO_TICKS = 6;

  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_conn_record   record;
    lcc_output_record first;
    lcc_output_record second;
    apply_checked(CLASS_ID, timer_profile(RTO_TICKS));
    open_checked(CONN, CLASS_ID);
    void'(env.send_request(CONN, 3000, CLASS_ID));
    wait_outputs(CONN, KIND_GRANT, 1);
    first = last_grant[CONN];

    // the second active fire writes the first grant off and times out
    wait_probes(CONN, 1, 60000);
    env.read_connection(CONN, record);
    check(record.inflight() == 0 && record.fire_count() == 2, $sformatf(
          "after two active fires: %s fire_count %0d", record.sprint(), record.fire_count()));
    void'(env.send_request(CONN, 2000, CLASS_ID));
    wait_outputs(CONN, KIND_GRANT, 2);
    second = last_grant[CONN];

    ack_record(first);
    env.wait_cycles(40);
    env.read_connection(CONN, record);
    check(record.inflight() == 2000, $sformatf(
          "late ACK of 3000 written-off bytes left inflight %0d, expected 2000", record.inflight()
          ));
    env.check_connection(CONN);
    expect_counter(COUNTER_FB_WRITTEN_OFF, 1);
    expect_counter(COUNT_FB_ACKED_CLAMP, 0);

    ack_record(second);
    env.wait_cycles(40);
    env.read_connection(CONN, record);
    check(record.inflight() == 0, $sformatf(
          "inflight %0d after the ACK of the new bucket", record.inflight()));
    env.check_connection(CONN);
    check_exact(CONN);
  endtask
endclass

// A dead slot is timed out by the timer and charged at each active fire
// that follows one of its unanswered probes, and the charge that reaches
// BAD_LIMIT recycles it. It restarts at score 0 with its probing mark,
// carries its probe on the new epoch and no grant until the probe is
// acknowledged, and grants return to it afterwards.
class test_timer_recycled_probe extends lcc_timeout_test;
  localparam int CONN = 44;
  localparam int CLASS_ID = 5;
  localparam int RTO_TICKS = 8;
  localparam int DEAD_SLOT = 1;
  localparam int LENGTH = 1000;
  localparam int SPACING_NS = 1000;
  localparam int ACK_DELAY_NS = 2000;
  localparam int PROBE_HOLD_NS = 4000;
  lcc_output_record pending_acks[$];
  lcc_output_record slot_probe;
  bit probe_acked;
  int grants_while_probing;
  int grants_after_ack;

  function new(lcc_env env);
    super.new(env);
  endfunction

  virtual function void on_output(lcc_output_record record);
    int epoch;
    int slot;
    super.on_output(record);
    if (record.kind != KIND_GRANT && record.kind != KIND_PROBE) return;
    slot = slot_of(record, epoch);
    if (slot == DEAD_SLOT) begin
      if (record.kind == KIND_PROBE && epoch != 0 && slot_probe == null) slot_probe = record;
      if (record.kind == KIND_GRANT && slot_probe != null && !probe_acked) grants_while_probing++;
      if (record.kind == KIND_GRANT && probe_acked) grants_after_ack++;
      if (epoch == 0 || record.kind == KIND_PROBE) return;
    end
    pending_acks.push_back(record);
  endfunction

  virtual function void on_cycle(int cycle);
    int epoch;
    super.on_cycle(cycle);
    while (pending_acks.size() != 0 && release_of(
        pending_acks[0]
    ) + ACK_DELAY_NS <= env.engine_time) begin
      lcc_output_record record = pending_acks.pop_front();
      longint unsigned  release_ns = release_of(record);
      env.send_feedback(
          env.make_feedback(
          record.conn, slot_of(record, epoch), FB_TYPE_ACK, record.length, 1, 0, release_ns[31:0]));
    end
  endfunction

  task body();
    lcc_profile profile = timer_profile(RTO_TICKS);
    int limit = 400000;
    int start;
    profile.path_count = 2;
    fixed_cwnd(profile, 200000);
    fixed_pace(profile, LENGTH, SPACING_NS);
    apply_checked(CLASS_ID, profile);
    open_checked(CONN, CLASS_ID);
    feed(CONN, CLASS_ID, LENGTH, 8);
    start = env.cycle;
    while (slot_probe == null && env.cycle - start < limit) env.wait_cycles(1);
    check(slot_probe != null, "no probe on the recycled slot");
    if (slot_probe == null) begin
      close_all(CONN);
      return;
    end
    wait_until(release_of(slot_probe) + PROBE_HOLD_NS);
    check(grants_while_probing == 0, $sformatf(
          "%0d grants on the recycled slot before its probe was acknowledged", grants_while_probing
          ));
    ack_record(slot_probe);
    probe_acked = 1;
    env.wait_cycles(20000);
    check(grants_after_ack > 0, "no grant on the slot after its probe was acknowledged");
    env.check_connection(CONN);
    close_all(CONN);
  endtask
endclass

// Close and reopen with timer nodes in the wheel. The node of the other
// incarnation is dropped when it fires, and a node still held for the
// incarnation an open reuses acts for the new connection.
class test_timer_close_reopen extends lcc_timeout_test;
  localparam int CONN = 45;
  localparam int CLASS_ID = 6;
  localparam int RTO_TICKS = 8;

  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_conn_record record;
    lcc_feedback stale;
    longint unsigned reopened;
    apply_checked(CLASS_ID, timer_profile(RTO_TICKS));
    open_checked(CONN, CLASS_ID);
    void'(env.send_request(CONN, 1200, CLASS_ID));
    wait_outputs(CONN, KIND_GRANT, 1);
    stale = env.make_feedback(CONN, 0, FB_TYPE_ACK, 1200, 1, 0, 32'(release_of(last_grant[CONN])));

    // two more opens inside one period: incarnation 1, 0, then 1 again
    close_checked(CONN);
    open_checked(CONN, CLASS_ID);
    close_checked(CONN);
    open_checked(CONN, CLASS_ID);
    reopened = env.engine_time;
    env.read_connection(CONN, record);
    check(record.timer_linked() == 2'b11, $sformatf(
          "timer linked %b with both nodes held", record.timer_linked()));
    env.check_connection(CONN);
    env.send_feedback(stale);
    void'(env.send_request(CONN, 1300, CLASS_ID));
    wait_outputs(CONN, KIND_GRANT, 2);

    // the node of incarnation 0 fires stale, the kept node acts, and the
    // second active fire without feedback times the connection out
    wait_probes(CONN, 1, 80000);
    env.read_connection(CONN, record);
    check(record.timer_linked() == 2'b10, $sformatf(
          "timer linked %b after the stale node fired", record.timer_linked()));
    check(probes.size() != 0 && release_of(probes[0]) > reopened + RTO_TICKS * TICK_NS,
          "probe before the reopened connection's first period ended");
    env.check_connection(CONN);
    expect_counter(COUNT_FB_GENERATION, 1);
    expect_counter(COUNTER_TIMEOUT, 1);
    check_exact(CONN);
  endtask
endclass

// A parked connection that gets no feedback is woken by its connection
// timeout and granted at CWND_MIN.
class test_timer_parked_timeout extends lcc_timeout_test;
  localparam int CONN = 46;
  localparam int CLASS_ID = 7;
  localparam int RTO_TICKS = 6;
  localparam int LENGTH = 9000;

  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_profile profile = timer_profile(RTO_TICKS);
    lcc_conn_record record;
    fixed_cwnd(profile, 9216);
    apply_checked(CLASS_ID, profile);
    open_checked(CONN, CLASS_ID);
    void'(env.send_request(CONN, LENGTH, CLASS_ID));
    void'(env.send_request(CONN, LENGTH, CLASS_ID));
    wait_outputs(CONN, KIND_GRANT, 1);
    env.wait_cycles(200);
    env.read_connection(CONN, record);
    check(record.state() == STATE_PARKED, $sformatf("not parked: %s", record.sprint()));
    check(count_outputs(CONN, KIND_GRANT) == 1, "second request granted above the window");
    env.check_connection(CONN);
    wait_probes(CONN, 1, 60000);
    if (probes.size() == 0) begin
      close_checked(CONN);
      return;
    end
    check(count_outputs(CONN, KIND_GRANT) == 1, "second request granted before the timeout");
    wait_outputs(CONN, KIND_GRANT, 2, 400);
    check(last_grant[CONN].engine_time >= release_of(probes[0]) - DECISION_LATENCY_NS,
          "second grant before the fire that timed the connection out");
    env.wait_answered();
    env.check_connection(CONN);
    expect_counter(COUNTER_TIMEOUT, 1);
    check_exact(CONN);
  endtask
endclass

// Grants released just before a fire and acknowledged within the next
// period leave their slot untouched: a slot is timed out only for a grant
// before the last fire with no feedback since. The class uses 16 slots, so
// one grant a period leaves the others idle. Those become dormant and are
// checked by probes, one a fire, which the network answers 2 us after
// their release like the grants, so no slot is timed out or recycled and
// every grant and probe keeps epoch 0.
class test_timer_path_check extends lcc_timeout_test;
  localparam int CONN = 47;
  localparam int CLASS_ID = 1;
  localparam int RTO_TICKS = 8;
  localparam int ROUNDS = 6;
  localparam int SLOTS = 16;
  localparam int ACK_DELAY_NS = 3000;
  localparam int PROBE_ACK_DELAY_NS = 2000;
  lcc_output_record probe_acks[$];
  int other_epoch;

  function new(lcc_env env);
    super.new(env);
  endfunction

  virtual function void on_output(lcc_output_record record);
    int epoch;
    super.on_output(record);
    if (record.conn != CONN || record.kind == KIND_REJECT) return;
    void'(slot_of(record, epoch));
    if (epoch != 0) other_epoch++;
    if (record.kind == KIND_PROBE) probe_acks.push_back(record);
  endfunction

  virtual function void on_cycle(int cycle);
    int epoch;
    super.on_cycle(cycle);
    while (probe_acks.size() != 0 &&
           release_of(probe_acks[0]) + PROBE_ACK_DELAY_NS <= env.engine_time) begin
      lcc_output_record record = probe_acks.pop_front();
      longint unsigned release_ns = release_of(record);
      env.send_feedback(env.make_feedback(CONN, slot_of(record, epoch), FB_TYPE_ACK, 0, 1, 0,
                                          release_ns[31:0]));
    end
  endfunction

  task body();
    lcc_profile profile = timer_profile(RTO_TICKS);
    lcc_conn_record record;
    check(NUM_PATHS >= SLOTS, $sformatf("the build has %0d path slots, the test needs %0d",
                                        NUM_PATHS, SLOTS));
    profile.path_count = SLOTS;
    apply_checked(CLASS_ID, profile);
    open_checked(CONN, CLASS_ID);
    for (int round = 0; round < ROUNDS; round++) begin
      lcc_output_record grant;
      longint unsigned  fire_start = next_due_ns(CONN);
      // the release lands about 300 ns before the due tick starts
      wait_until(fire_start - 400);
      void'(env.send_request(CONN, 1000 + round, CLASS_ID));
      wait_outputs(CONN, KIND_GRANT, round + 1);
      grant = last_grant[CONN];
      check(release_of(grant) < fire_start, $sformatf(
            "round %0d: grant released at %0d, not before the fire at %0d",
            round,
            release_of(
                grant
            ),
            fire_start
            ));
      wait_until(release_of(grant) + ACK_DELAY_NS);
      ack_record(grant);
    end
    wait_until(next_due_ns(CONN) + 2000);
    wait_until(env.engine_time + 2 * PROBE_ACK_DELAY_NS);
    env.read_connection(CONN, record);
    check(record.exposed() == 0 && record.inflight() == 0, $sformatf(
          "exposed %h inflight %0d after every grant was acknowledged",
          record.exposed(),
          record.inflight()
          ));
    env.check_connection(CONN);
    $display("path check: %0d probes in %0d rounds", probe_count(CONN), ROUNDS);
    check(other_epoch == 0, $sformatf("%0d grants or probes not on epoch 0", other_epoch));
    check(probe_count(CONN) <= ROUNDS, $sformatf(
          "%0d probes, more than one a fire over %0d rounds", probe_count(CONN), ROUNDS));
    expect_counter(COUNTER_PATH_TIMEOUT, 0);
    expect_counter(COUNTER_TIMEOUT, 0);
    expect_counter(COUNTER_PROBE, probe_count(CONN));
    check_exact(CONN);
  endtask
endclass

// Acknowledges each record put on `pending_acks` on its own slot,
// ACK_DELAY_NS after its release, with its release time as echo.
class lcc_timeout_network_test extends lcc_timeout_test;
  localparam int ACK_DELAY_NS = 2000;
  localparam int HOLD_ATTEMPTS = 40;
  lcc_output_record pending_acks[$];
  // grants held without feedback, by slot
  lcc_output_record held[int][$];

  function new(lcc_env env);
    super.new(env);
  endfunction

  // Sends requests one at a time until `count` grants have used `slot`.
  // Those are held and every other grant is acknowledged once released.
  task hold_grants(int conn, int class_id, int length, int slot, int count);
    int epoch;
    int first = count_outputs(conn, KIND_GRANT);
    for (int k = 1; k <= HOLD_ATTEMPTS && held[slot].size() < count; k++) begin
      lcc_output_record grant;
      void'(env.send_request(conn, length, class_id));
      wait_outputs(conn, KIND_GRANT, first + k);
      grant = last_grant[conn];
      wait_until(release_of(grant) + 500);
      if (slot_of(grant, epoch) == slot) held[slot].push_back(grant);
      else ack_record(grant);
    end
    check(held[slot].size() == count, $sformatf(
          "%0d of %0d grants used slot %0d, expected %0d",
          held[slot].size(),
          HOLD_ATTEMPTS,
          slot,
          count
          ));
  endtask

  // NACKs for the first `count` grants held on `slot`, back to back
  task trim_held(int conn, int slot, int count);
    for (int i = 0; i < count && i < held[slot].size(); i++) begin
      longint unsigned release_ns = release_of(held[slot][i]);
      env.send_feedback(env.make_feedback(
                        conn, slot, FB_TYPE_NACK, held[slot][i].length, 1, 0, release_ns[31:0]));
    end
    env.wait_inputs_sent();
    env.wait_cycles(40);
  endtask

  virtual function void on_cycle(int cycle);
    int epoch;
    super.on_cycle(cycle);
    while (pending_acks.size() != 0 && release_of(
        pending_acks[0]
    ) + ACK_DELAY_NS <= env.engine_time) begin
      lcc_output_record record = pending_acks.pop_front();
      longint unsigned  release_ns = release_of(record);
      env.send_feedback(
          env.make_feedback(
          record.conn, slot_of(record, epoch), FB_TYPE_ACK, record.length, 1, 0, release_ns[31:0]));
    end
  endfunction
endclass

// A slot timed out by a fire carries no data grant from that fire on until
// its probe is acknowledged, and the acknowledgement gives it SCORE_INIT.
// The live slot is held at score 0 without the probing mark, so that only
// the mark keeps grants off the timed-out slot. With SCORE_INIT and
// ECN_PENALTY of 1, the restored slot alone carries grants until one marked
// event takes it back to 0.
class test_timer_timed_out_slot extends lcc_timeout_network_test;
  localparam int CONN = 48;
  localparam int CLASS_ID = 2;
  localparam int RTO_TICKS = 8;
  localparam int LIVE_SLOT = 0;
  localparam int TIMED_SLOT = 1;
  localparam int LENGTH = 1000;
  localparam int SPACING_NS = 1000;
  localparam int PROBE_HOLD_NS = 4000;
  localparam int WINDOW_NS = 8000;
  // A grant decided just before the fire may leave this long after it.
  localparam int GUARD_NS = 200;
  bit dead = 1;
  longint unsigned fire_time;
  lcc_output_record slot_probe;
  bit probe_acked;
  int early_grants;
  int window_grants[2];

  function new(lcc_env env);
    super.new(env);
  endfunction

  // the network: data on the timed slot is lost while `dead`
  virtual function void on_output(lcc_output_record record);
    int epoch;
    int slot;
    super.on_output(record);
    if (record.conn != CONN || record.kind == KIND_REJECT) return;
    slot = slot_of(record, epoch);
    if (record.kind == KIND_PROBE) begin
      if (fire_time == 0) fire_time = release_of(record) - DECISION_LATENCY_NS;
      if (slot == TIMED_SLOT) begin
        if (slot_probe == null) slot_probe = record;
        return;
      end
    end else begin
      if (slot < 2) window_grants[slot]++;
      if (slot == TIMED_SLOT && fire_time != 0 && !probe_acked &&
          record.engine_time >= fire_time + GUARD_NS)
        early_grants++;
      if (slot == TIMED_SLOT && dead) return;
    end
    pending_acks.push_back(record);
  endfunction

  task count_window(output int live, output int timed);
    window_grants = '{0, 0};
    wait_until(env.engine_time + WINDOW_NS);
    live  = window_grants[LIVE_SLOT];
    timed = window_grants[TIMED_SLOT];
    $display("timed-out slot: %0d grants on the live slot and %0d on the timed slot", live, timed);
  endtask

  task body();
    lcc_profile profile = timer_profile(RTO_TICKS);
    int start;
    int live;
    int timed;
    int epoch;
    profile.path_count = 2;
    profile.score_init = 1;
    profile.ack_step = 0;
    profile.ecn_penalty = 1;
    profile.bad_limit = 7;
    fixed_cwnd(profile, 200000);
    fixed_pace(profile, LENGTH, SPACING_NS);
    apply_checked(CLASS_ID, profile);
    open_checked(CONN, CLASS_ID);

    // one marked event takes the live slot to score 0
    send_ack(CONN, LIVE_SLOT, 0, 0, FB_TYPE_ECN, 1, 1);
    env.wait_cycles(40);
    feed(CONN, CLASS_ID, LENGTH, 8);

    // The second active fire times the slot and the connection out, and its
    // probe goes to the live slot. This fire is the first to count either.
    start = env.cycle;
    while (fire_time == 0 && env.cycle - start < 40000) env.wait_cycles(1);
    check(fire_time != 0, "no fire timed the connection out");
    if (fire_time == 0) begin
      close_all(CONN);
      return;
    end
    expect_counter(COUNTER_TIMEOUT, 1);
    expect_counter(COUNTER_PATH_TIMEOUT, 1);

    // the timed-out slot's probe leaves at the next active fire
    while (slot_probe == null && env.cycle - start < 80000) env.wait_cycles(1);
    check(slot_probe != null, "no probe on the timed-out slot");
    if (slot_probe == null) begin
      check(early_grants == 0, $sformatf(
            "%0d grants on the timed-out slot after the fire at %0d, and no probe",
            early_grants,
            fire_time
            ));
      close_all(CONN);
      return;
    end
    void'(slot_of(slot_probe, epoch));
    check(epoch == 0, $sformatf("probe of the timed-out slot on epoch %0d, expected 0", epoch));
    wait_until(release_of(slot_probe) + PROBE_HOLD_NS);
    check(early_grants == 0, $sformatf(
          "%0d grants on the timed-out slot between the fire at %0d and its probe's acknowledgement",
          early_grants,
          fire_time
          ));

    // acknowledged, the slot is at SCORE_INIT and alone has weight
    dead = 0;
    ack_record(slot_probe);
    probe_acked = 1;
    env.wait_cycles(40);
    count_window(live, timed);
    check(timed > 0 && live == 0, $sformatf(
          "after the probe's acknowledgement %0d grants on the live slot and %0d on the timed slot, expected only the timed slot",
          live,
          timed
          ));

    // one ECN_PENALTY takes it to 0, and both slots weigh 1 again
    send_ack(CONN, TIMED_SLOT, 0, 0, FB_TYPE_ECN, 1, 1);
    env.wait_cycles(40);
    count_window(live, timed);
    check(live > 0, $sformatf(
          "no grant on the live slot after one penalty on a slot restored to SCORE_INIT %0d",
          profile.score_init
          ));
    env.check_connection(CONN);
    close_all(CONN);
    check_exact(CONN);
  endtask
endclass

// Three NACKs recycle a slot to its next epoch. The slot then carries no
// data, its probe leaves on the new entropy, and grants return to it once
// the probe is acknowledged. The trims answer grants sent since the last
// fire, so they leave the slot heard, and a slot heard in the period that a
// fire ends is not due a probe there. The probe therefore leaves at the
// second active fire after the trims.
class test_timer_nack_recycle extends lcc_timeout_network_test;
  localparam int CONN = 49;
  localparam int CLASS_ID = 3;
  localparam int RTO_TICKS = 32;
  localparam int TRIMMED_SLOT = 1;
  localparam int LENGTH = 1000;
  localparam int SPACING_NS = 1000;
  localparam int PROBE_HOLD_NS = 4000;
  localparam int WINDOW_NS = 20000;
  lcc_output_record slot_probe;
  bit stale_ack;
  bit recycled;
  bit probe_acked;
  longint unsigned first_grant_time;
  int other_probes;
  int early_grants;
  int later_grants;

  function new(lcc_env env);
    super.new(env);
  endfunction

  // the network after the recycle: everything arrives
  virtual function void on_output(lcc_output_record record);
    int epoch;
    int slot;
    super.on_output(record);
    if (!recycled || record.conn != CONN || record.kind == KIND_REJECT) return;
    slot = slot_of(record, epoch);
    if (record.kind == KIND_PROBE) begin
      if (slot == TRIMMED_SLOT && slot_probe == null) begin
        slot_probe = record;
        return;
      end
      if (slot_probe == null) other_probes++;
    end else begin
      if (first_grant_time == 0) first_grant_time = record.engine_time;
      if (slot == TRIMMED_SLOT && !probe_acked) early_grants++;
      if (slot == TRIMMED_SLOT && probe_acked && epoch == 1) later_grants++;
    end
    pending_acks.push_back(record);
  endfunction

  task body();
    lcc_profile profile = timer_profile(RTO_TICKS);
    int start;
    int epoch;
    longint unsigned fire_time;
    longint unsigned latest;
    profile.path_count = 2;
    fixed_cwnd(profile, 200000);
    fixed_pace(profile, LENGTH, SPACING_NS);
    apply_checked(CLASS_ID, profile);
    open_checked(CONN, CLASS_ID);

    // three grants held on the trimmed slot, and a fourth for a late ACK
    hold_grants(CONN, CLASS_ID, LENGTH, TRIMMED_SLOT, stale_ack ? 4 : 3);
    if (held[TRIMMED_SLOT].size() < (stale_ack ? 4 : 3)) begin
      close_all(CONN);
      return;
    end

    // the three trims, back to back, reach BAD_LIMIT on the third
    trim_held(CONN, TRIMMED_SLOT, 3);
    if (stale_ack) begin
      ack_record(held[TRIMMED_SLOT][3]);
      env.wait_cycles(40);
    end
    recycled = 1;
    feed(CONN, CLASS_ID, LENGTH, 8);

    start = env.cycle;
    while (slot_probe == null && env.cycle - start < 60000) env.wait_cycles(1);
    check(slot_probe != null, "no probe on the recycled slot");
    if (slot_probe == null) begin
      check(early_grants == 0, $sformatf(
            "%0d grants on the recycled slot, which sent no probe", early_grants));
      close_all(CONN);
      return;
    end
    check(slot_probe.entropy == lcc_ref_model::entropy(CONN, TRIMMED_SLOT, 1), $sformatf(
          "probe entropy %h, expected %h of slot %0d epoch 1",
          slot_probe.entropy,
          lcc_ref_model::entropy(
              CONN, TRIMMED_SLOT, 1
          ),
          TRIMMED_SLOT
          ));
    check(other_probes == 0, $sformatf("%0d probes before the recycled slot's", other_probes));

    // the second fire with bytes in flight sends it
    fire_time = release_of(slot_probe) - DECISION_LATENCY_NS;
    latest = first_grant_time + 2 * RTO_TICKS * TICK_NS + TIMER_LATE_CYCLES * env.time_step_max;
    $display("recycled slot: first grant at %0d, probe's fire at %0d", first_grant_time, fire_time);
    check(fire_time <= latest, $sformatf(
          "probe's fire at %0d, more than two periods after the first grant at %0d",
          fire_time,
          first_grant_time
          ));

    wait_until(release_of(slot_probe) + PROBE_HOLD_NS);
    check(early_grants == 0, $sformatf(
          "%0d grants on the recycled slot before its probe was acknowledged", early_grants));
    ack_record(slot_probe);
    probe_acked = 1;
    wait_until(env.engine_time + WINDOW_NS);
    check(later_grants > 0, "no grant on the new epoch after the probe was acknowledged");
    env.check_connection(CONN);
    close_all(CONN);
    check_exact(CONN);
  endtask
endclass

// As above, with a late ACK of data sent on the old epoch arriving on the
// slot right after the recycle. Its echo is not the boundary of the last
// active fire, so the slot stays probing until its own probe is
// acknowledged.
class test_timer_stale_ack extends test_timer_nack_recycle;
  function new(lcc_env env);
    super.new(env);
    stale_ack = 1;
  endfunction
endclass

// Three NACKs recycle slot 0, and three more reach BAD_LIMIT on slot 1,
// which is then the last slot not probing. It keeps its epoch and carries
// every grant, while slot 0 waits for a probe that is never acknowledged.
class test_timer_last_live_slot extends lcc_timeout_network_test;
  localparam int CONN = 50;
  localparam int CLASS_ID = 4;
  localparam int RTO_TICKS = 32;
  localparam int RECYCLED_SLOT = 0;
  localparam int LIVE_SLOT = 1;
  localparam int LENGTH = 1000;
  localparam int SPACING_NS = 1000;
  localparam int WINDOW_NS = 60000;
  bit watching;
  int live_grants;
  int other_grants;

  function new(lcc_env env);
    super.new(env);
  endfunction

  // the network while watching: data arrives, probes are lost
  virtual function void on_output(lcc_output_record record);
    int epoch;
    int slot;
    super.on_output(record);
    if (!watching || record.conn != CONN || record.kind != KIND_GRANT) return;
    slot = slot_of(record, epoch);
    if (slot == LIVE_SLOT && epoch == 0) live_grants++;
    else other_grants++;
    pending_acks.push_back(record);
  endfunction

  task body();
    lcc_profile profile = timer_profile(RTO_TICKS);
    profile.path_count = 2;
    fixed_cwnd(profile, 200000);
    fixed_pace(profile, LENGTH, SPACING_NS);
    apply_checked(CLASS_ID, profile);
    open_checked(CONN, CLASS_ID);

    hold_grants(CONN, CLASS_ID, LENGTH, RECYCLED_SLOT, 3);
    trim_held(CONN, RECYCLED_SLOT, 3);
    // with slot 0 probing, every grant uses slot 1
    hold_grants(CONN, CLASS_ID, LENGTH, LIVE_SLOT, 3);
    if (held[RECYCLED_SLOT].size() < 3 || held[LIVE_SLOT].size() < 3) begin
      close_all(CONN);
      return;
    end
    trim_held(CONN, LIVE_SLOT, 3);

    watching = 1;
    feed(CONN, CLASS_ID, LENGTH, 8);
    wait_until(env.engine_time + WINDOW_NS);
    watching = 0;
    $display("last live slot: %0d grants on slot %0d epoch 0, %0d elsewhere", live_grants,
             LIVE_SLOT, other_grants);
    check(live_grants > 0 && other_grants == 0, $sformatf(
          "%0d grants on the last live slot's epoch 0 and %0d on another entropy",
          live_grants,
          other_grants
          ));
    env.check_connection(CONN);
    close_all(CONN);
    check_exact(CONN);
  endtask
endclass

// A fire held past a whole period by a stalled output starts its period
// again from its own tick. The output is held while a CLOSE of another
// connection flushes its queue, so that the flush fills the output's
// buffer and no timeout operation can take an output credit.
class test_timer_late_fire extends lcc_timeout_test;
  localparam int CONN = 48;
  localparam int CLASS_ID = 1;
  localparam int FLUSH_CONN = 49;
  localparam int FLUSH_CLASS_ID = 2;
  localparam int RTO_TICKS = 8;
  localparam int FLUSH_LENGTH = 9000;
  localparam int FLUSH_QUEUED = 40;
  localparam int HOLD_MARGIN_NS = 2000;

  bit closed;

  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_profile profile = timer_profile(RTO_TICKS);
    lcc_profile flush_profile = new();
    lcc_conn_record record;
    bit [19:0] first_due;
    bit [19:0] fire_tick;
    bit [19:0] expected_due;
    bit [19:0] period_ahead;
    longint unsigned hold_start;
    longint unsigned fire_time;
    longint unsigned late_start;
    apply_checked(CLASS_ID, profile);
    fixed_cwnd(flush_profile, 9216);
    apply_checked(FLUSH_CLASS_ID, flush_profile);

    // a parked connection with a long queue to flush
    open_checked(FLUSH_CONN, FLUSH_CLASS_ID);
    for (int i = 0; i <= FLUSH_QUEUED; i++)
      void'(env.send_request(FLUSH_CONN, FLUSH_LENGTH - i, FLUSH_CLASS_ID));
    wait_outputs(FLUSH_CONN, KIND_GRANT, 1);
    env.wait_inputs_sent();

    // the timed connection carries one unacknowledged grant
    open_checked(CONN, CLASS_ID);
    void'(env.send_request(CONN, 1000, CLASS_ID));
    wait_outputs(CONN, KIND_GRANT, 1);
    env.read_connection(CONN, record);
    first_due = record.due();
    check(record.fire_count() == 0, $sformatf(
          "fire_count %0d before the first fire", record.fire_count()));

    // hold the output and flush
    env.ready_mode = READY_LOW;
    hold_start = env.engine_time;
    fork
      begin
        close_checked(FLUSH_CONN);
        closed = 1;
      end
    join_none
    late_start = lcc_timer_model::tick_start(first_due + 20'(RTO_TICKS), env.engine_time);
    check(hold_start + 1000 < lcc_timer_model::tick_start(first_due, env.engine_time), $sformatf(
          "output held at %0d ns, too close to the due tick at %0d ns",
          hold_start,
          lcc_timer_model::tick_start(
              first_due, env.engine_time
          )
          ));
    wait_until(late_start + HOLD_MARGIN_NS);
    env.ready_mode = READY_ALWAYS;
    while (!closed) env.wait_cycles(1);

    // one fire, later than a period after its due tick
    env.read_connection(CONN, record);
    fire_time = longint'(record.boundary() - 32'd64);
    fire_tick = lcc_timer_model::tick(fire_time);
    $display("late fire: due tick %0d, fire in tick %0d, stored due %0d", first_due, fire_tick,
             record.due());
    check(record.fire_count() == 1, $sformatf(
          "fire_count %0d less than a period after the held fire", record.fire_count()));
    check(lcc_timer_model::tick_reached(first_due + 20'(RTO_TICKS), fire_tick), $sformatf(
          "fire in tick %0d was not held a period past its due tick %0d", fire_tick, first_due));
    period_ahead = first_due + 20'(RTO_TICKS) - fire_tick;
    expected_due = (period_ahead == 0 || period_ahead[19]) ? fire_tick + 20'(RTO_TICKS) :
        first_due + 20'(RTO_TICKS);
    check(record.due() == expected_due, $sformatf(
          "due %0d after a fire in tick %0d, expected %0d", record.due(), fire_tick, expected_due));
    env.check_connection(CONN);

    // the next fire times the connection out no earlier than its new due
    wait_probes(CONN, 1, 40000);
    if (probes.size() != 0) begin
      longint unsigned due_start = lcc_timer_model::tick_start(expected_due, env.engine_time);
      check(release_of(probes[0]) - DECISION_LATENCY_NS >= due_start, $sformatf(
            "probe fired at %0d ns, before its due tick began at %0d ns",
            release_of(
                probes[0]
            ) - DECISION_LATENCY_NS,
            due_start
            ));
    end
    expect_counter(COUNTER_TIMEOUT, 1);
    check_exact(CONN);
  endtask
endclass

// A period longer than the timer wheel's 4,096 slots puts the node on the
// wheel's overflow list at the open, and the rescans bring it back to its
// slot. The fire must come in its own due tick, not before and not a turn
// later. Engine time runs at 8 ns a cycle, the most that keeps the step
// credit full, so the due tick comes after about 540,000 cycles.
class test_timer_far_due extends lcc_timeout_test;
  localparam int CONN = 54;
  localparam int CLASS_ID = 5;
  localparam int FAR_TICKS = 4200;
  localparam int TIME_STEP_NS = 8;
  localparam int READ_EVERY_TICKS = 256;
  localparam int READ_MARGIN_TICKS = 8;

  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_conn_record record;
    bit [19:0] open_tick;
    bit [19:0] first_due;
    longint unsigned due_start;
    longint unsigned fire_time;
    longint unsigned fire_latest;
    int reads = 0;
    apply_checked(CLASS_ID, timer_profile(FAR_TICKS));
    env.time_step_min = TIME_STEP_NS;
    env.time_step_max = TIME_STEP_NS;
    open_tick = lcc_timer_model::tick(env.engine_time);
    open_checked(CONN, CLASS_ID);
    void'(env.send_request(CONN, 1000, CLASS_ID));
    wait_outputs(CONN, KIND_GRANT, 1);
    env.read_connection(CONN, record);
    first_due = record.due();
    check(20'(first_due - open_tick) >= FAR_TICKS && 20'(first_due - open_tick) <= FAR_TICKS + 1,
          $sformatf(
          "due tick %0d after an open in tick %0d, expected %0d ticks later",
          first_due,
          open_tick,
          FAR_TICKS
          ));
    env.check_connection(CONN);
    due_start = lcc_timer_model::tick_start(first_due, env.engine_time);

    // no fire while the node waits on the overflow list and in its slot
    while (env.engine_time + (READ_EVERY_TICKS + READ_MARGIN_TICKS) * TICK_NS < due_start) begin
      wait_until(env.engine_time + READ_EVERY_TICKS * TICK_NS);
      env.read_connection(CONN, record);
      check(record.fire_count() == 0 && record.due() == first_due, $sformatf(
            "fire_count %0d and due %0d in tick %0d, before the due tick %0d",
            record.fire_count(),
            record.due(),
            lcc_timer_model::tick(
                env.engine_time
            ),
            first_due
            ));
      env.check_connection(CONN);
      reads++;
    end

    // one active fire in the due tick, within the fire bound
    fire_latest = due_start + TIMER_FIRE_CYCLES * TIME_STEP_NS;
    wait_until(fire_latest + READ_MARGIN_TICKS * TICK_NS);
    env.read_connection(CONN, record);
    fire_time = longint'(record.boundary() - 32'd64);
    $display("far due: due tick %0d, %0d reads before it, fire at %0d ns, tick start %0d ns",
             first_due, reads, record.fire_count() != 0 ? fire_time : 0, due_start);
    check(record.fire_count() == 1, $sformatf(
          "fire_count %0d after the due tick %0d", record.fire_count(), first_due));
    check(record.fire_count() == 0 || (fire_time >= due_start && fire_time <= fire_latest),
          $sformatf("fire at %0d ns, expected from %0d to %0d ns", fire_time, due_start, fire_latest
          ));
    check(record.due() == first_due + 20'(FAR_TICKS), $sformatf(
          "due %0d after the fire, expected %0d", record.due(), first_due + 20'(FAR_TICKS)));
    env.check_connection(CONN);
    env.time_step_min = 2;
    env.time_step_max = 2;
    ack_record(last_grant[CONN]);
    expect_counter(COUNTER_TIMEOUT, 0);
    check_exact(CONN);
  endtask
endclass

// Eight idle connections opened within a few ticks fire in the same ticks
// while the output is held low and full of INACTIVE rejects. Every timeout
// operation waits for an output credit, so their nodes queue between the
// wheel and the store. When the output is released each of them must fire,
// and each due tick must lie within a period ahead of engine time three
// periods later.
class test_timer_held_fires extends lcc_timeout_test;
  localparam int FIRST_CONN = 60;
  localparam int CONNS = 8;
  localparam int CLASS_ID = 6;
  localparam int RTO_TICKS = 8;
  localparam int HOLD_PERIODS = 3;
  localparam int CLOSED_CONN = 100;
  localparam int REJECTS = 256;

  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_conn_record record;
    bit [19:0] first_due[CONNS];
    bit [19:0] now_tick;
    bit [19:0] ahead;
    longint unsigned hold_end;
    apply_checked(CLASS_ID, timer_profile(RTO_TICKS));
    for (int i = 0; i < CONNS; i++) open_checked(FIRST_CONN + i, CLASS_ID);
    for (int i = 0; i < CONNS; i++) begin
      env.read_connection(FIRST_CONN + i, record);
      first_due[i] = record.due();
    end

    // hold the output from before the first due tick to well after the last
    env.ready_mode = READY_LOW;
    for (int i = 0; i < REJECTS; i++) void'(env.send_request(CLOSED_CONN, 100, 0));
    check(env.engine_time < lcc_timer_model::tick_start(first_due[0], env.engine_time), $sformatf(
          "output held in tick %0d, after the first due tick %0d",
          lcc_timer_model::tick(
              env.engine_time
          ),
          first_due[0]
          ));
    hold_end = lcc_timer_model::tick_start(first_due[CONNS-1], env.engine_time) +
        HOLD_PERIODS * RTO_TICKS * TICK_NS;
    wait_until(hold_end);
    env.ready_mode = READY_ALWAYS;

    // three periods later every connection has fired again on its own
    wait_until(env.engine_time + HOLD_PERIODS * RTO_TICKS * TICK_NS);
    for (int i = 0; i < CONNS; i++) begin
      env.read_connection(FIRST_CONN + i, record);
      now_tick = lcc_timer_model::tick(env.engine_time);
      ahead = record.due() - now_tick;
      check(ahead != 0 && ahead <= RTO_TICKS + 1, $sformatf(
            "conn %0d due tick %0d in tick %0d, first due %0d: a fire was lost",
            FIRST_CONN + i,
            record.due(),
            now_tick,
            first_due[i]
            ));
      env.scoreboard.compare_record(FIRST_CONN + i, record, env.engine_time);
    end
    for (int i = 0; i < CONNS; i++) check_exact(FIRST_CONN + i);
    check(count_outputs(CLOSED_CONN, KIND_REJECT, REJECT_INACTIVE) == REJECTS, $sformatf(
          "%0d INACTIVE rejects, expected %0d",
          count_outputs(
              CLOSED_CONN, KIND_REJECT, REJECT_INACTIVE
          ),
          REJECTS
          ));
  endtask
endclass

// While time_ns lies behind engine time the step credit grows to its
// maximum, so a forward step within 2^17 ns right after is taken at once.
class test_time_backward_credit extends lcc_directed_test;
  localparam int CONN = 50;
  localparam longint unsigned BACK_NS = 30000;
  localparam int BEHIND_CYCLES = 8000;
  localparam longint unsigned STEP_NS = 120000;

  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    longint unsigned target;
    int unsigned backward_before;
    bit [31:0] value;
    open_checked(CONN, 0);
    void'(env.send_request(CONN, 2000, 0));
    wait_outputs(CONN, KIND_GRANT, 1);
    while (env.engine_time < 2 * BACK_NS) env.wait_cycles(100);
    backward_before = env.time_backward_cycles;
    env.force_time(env.engine_time - BACK_NS);
    env.wait_cycles(BEHIND_CYCLES);
    check(env.clock_vif.time_ns < env.engine_time, "time_ns caught up before the forward step");
    check(env.time_backward_cycles - backward_before >= BEHIND_CYCLES - 2, $sformatf(
          "only %0d cycles behind engine time", env.time_backward_cycles - backward_before));
    target = env.engine_time + STEP_NS;
    env.force_time(target);
    env.wait_cycles(4);
    void'(env.send_request(CONN, 3000, 0));
    wait_outputs(CONN, KIND_GRANT, 2);
    env.check_connection(CONN);
    expect_counter(COUNT_TIME_STEP_LIMITED, 0);
    env.read_counter(COUNT_TIME_BACKWARD, value);
    check(value == env.time_backward_cycles, $sformatf(
          "TIME_BACKWARD reads %0d, %0d cycles were behind", value, env.time_backward_cycles));
    check_exact(CONN);
  endtask
endclass

// Scripts the grants and answers of each timer period. Fire k is due k
// periods after the due tick that a READ shows at the start, and every
// step of a period must end before the next fire's due tick starts.
class lcc_timer_period_test extends lcc_timeout_network_test;
  // A grant decided just before a fire may leave this long after it.
  localparam int GUARD_NS = 200;
  localparam int STEP_MARGIN_NS = 500;
  localparam int RELEASE_WAIT_NS = 500;
  bit [19:0] first_due;
  int        period_ticks;
  // the connection that the network answers while `network` is set
  int        run_conn      = -1;
  bit        network;
  bit        broken;

  function new(lcc_env env);
    super.new(env);
  endfunction

  // the network never answers a record for which this holds
  virtual function bit lost(lcc_output_record record);
    return 0;
  endfunction

  virtual function void on_output(lcc_output_record record);
    super.on_output(record);
    if (network && record.conn == run_conn && record.kind != KIND_REJECT && !lost(record))
      pending_acks.push_back(record);
  endfunction

  task sync_fires(int conn, int period);
    lcc_conn_record record;
    read_checked(conn, record);
    first_due = record.due();
    period_ticks = period;
  endtask

  task read_checked(int conn, output lcc_conn_record record);
    env.read_connection(conn, record);
    env.scoreboard.compare_record(conn, record, env.engine_time);
  endtask

  function longint unsigned fire_start(int k);
    longint signed start = lcc_timer_model::tick_start(
        first_due + 20'(k * period_ticks), env.engine_time
    );
    return (start < 0) ? 0 : longint'(start);
  endfunction

  // latest issue of fire k
  function longint unsigned fire_latest(int k);
    return fire_start(k) + TIMER_FIRE_CYCLES * env.time_step_max;
  endfunction

  // Waits out the model's own bound for fire k, which allows for
  // maintenance operations ahead of it, so that no candidate state still
  // holds the fire open.
  task wait_fire(int k);
    wait_until(fire_start(k) + TIMER_LATE_CYCLES * env.time_step_max + GUARD_NS);
  endtask

  function void check_before(int k, string step);
    if (env.engine_time + STEP_MARGIN_NS < fire_start(k)) return;
    broken = 1;
    check(0, $sformatf(
          "%s ended at %0d ns, too close to fire %0d due at %0d ns",
          step,
          env.engine_time,
          k,
          fire_start(
              k
          )
          ));
  endfunction

  // Two slots and a period of RTO_MIN. Answers 500 ns after release fall
  // below the reset RTT_FLOOR, so the floor is lowered. Otherwise only the
  // answers held over a fire give samples, and srtt grows until it sets a
  // period above RTO_MIN.
  function lcc_profile period_profile(int rto_ticks, int length, int spacing);
    lcc_profile profile = timer_profile(rto_ticks);
    profile.path_count = 2;
    profile.rtt_floor  = 100;
    fixed_cwnd(profile, 200000);
    fixed_pace(profile, length, spacing);
    return profile;
  endfunction

  // one request and its grant, once its release has passed
  task grant_one(int conn, int class_id, int length, output lcc_output_record grant);
    int earlier = count_outputs(conn, KIND_GRANT);
    grant = null;
    if (broken) return;
    void'(env.send_request(conn, length, class_id));
    wait_outputs(conn, KIND_GRANT, earlier + 1);
    if (count_outputs(conn, KIND_GRANT) <= earlier) begin
      broken = 1;
      return;
    end
    grant = last_grant[conn];
    wait_until(release_of(grant) + RELEASE_WAIT_NS);
  endtask

  // Grants one request at a time until one uses `slot`. Each grant on
  // another slot is answered at once unless the network loses it.
  task grant_on(int conn, int class_id, int length, int slot, output lcc_output_record grant);
    int epoch;
    grant = null;
    for (int k = 0; k < HOLD_ATTEMPTS && grant == null && !broken; k++) begin
      lcc_output_record record;
      grant_one(conn, class_id, length, record);
      if (record == null) break;
      if (slot_of(record, epoch) == slot) grant = record;
      else if (!lost(record)) ack_record(record);
    end
    if (grant == null && !broken) begin
      broken = 1;
      check(0, $sformatf("no grant on slot %0d in %0d requests", slot, HOLD_ATTEMPTS));
    end
  endtask

  // the release of a probe less the decision latency, the time of its fire
  function bit probe_of_fire(lcc_output_record probe, int k);
    longint unsigned fire_time = release_of(probe) - DECISION_LATENCY_NS;
    return fire_time >= fire_start(k) && fire_time <= fire_latest(k);
  endfunction
endclass

// One path of a connection over two slots dies while its slot's score is
// low. The last grant on the slot before the black hole is answered after
// it with an ECN mark that takes the score from 15 to 2, so that the slot
// is heard at the first fire and does not become dormant there. The rest
// of that period and the next carry only the grants that keep the live
// slot in use, so the low-score slot is seldom drawn before steady traffic
// starts at the second fire. If it carried no grant by then it becomes
// dormant at the second fire, and the third finds it unheard, whether it
// was first drawn in between or not, and checks it. If it carried a grant
// it is exposed at the second fire and timed out at the third. Either way
// no data grant uses the dead entropy after the third fire, which is due
// at most three periods after the black hole. Four connections run it in
// turn.
class test_timer_silent_slot extends lcc_timer_period_test;
  localparam int FIRST_CONN = 60;
  localparam int RUNS = 4;
  localparam int CLASS_ID = 5;
  localparam int RTO_TICKS = 8;
  localparam int LIVE_SLOT = 0;
  localparam int DEAD_SLOT = 1;
  localparam int LENGTH = 1000;
  localparam int SPACING_NS = 250;
  localparam int LAST_FIRE = 5;
  // one slot, and a timer that does not fire within the test
  localparam int FILLER_CONN = 70;
  localparam int FILLER_CLASS = 4;
  localparam int FILLER_RTO_TICKS = 60000;
  localparam int FILLER_STEPS = 8;
  longint unsigned dead_at;
  longint unsigned late_from;
  int dead_grants;
  int late_grants;

  function new(lcc_env env);
    super.new(env);
  endfunction

  virtual function bit lost(lcc_output_record record);
    int epoch;
    if (dead_at == 0 || record.conn != run_conn || record.engine_time < dead_at) return 0;
    return slot_of(record, epoch) == DEAD_SLOT && epoch == 0;
  endfunction

  virtual function void on_output(lcc_output_record record);
    super.on_output(record);
    if (record.kind != KIND_GRANT || !lost(record)) return;
    dead_grants++;
    if (record.engine_time > late_from) late_grants++;
  endfunction

  // The selection LFSR steps once per release, and the Galois shift ties
  // each value closely to the one before. Releases of another connection
  // therefore stand between the last grant on the dead slot and the next
  // draw, which would otherwise favour the dead slot again.
  task step_selection(int count);
    int granted = count_outputs(FILLER_CONN, KIND_GRANT);
    for (int k = 0; k < count; k++) void'(env.send_request(FILLER_CONN, LENGTH, FILLER_CLASS));
    wait_outputs(FILLER_CONN, KIND_GRANT, granted + count);
  endtask

  task run_one(int conn, int run);
    lcc_output_record answered;
    lcc_output_record held;
    lcc_output_record last_before;
    longint unsigned  release_ns;
    run_conn = conn;
    dead_at = 0;
    dead_grants = 0;
    late_grants = 0;
    open_checked(conn, CLASS_ID);
    sync_fires(conn, RTO_TICKS);
    late_from = fire_latest(3) + GUARD_NS;

    // fire 0: both slots answered, a live grant held over it
    grant_on(conn, CLASS_ID, LENGTH, DEAD_SLOT, answered);
    if (answered != null) ack_record(answered);
    grant_on(conn, CLASS_ID, LENGTH, LIVE_SLOT, held);
    check_before(0, "first period");
    wait_fire(0);

    // fire 1: a live grant held over it, then the last grant on the dead
    // slot before the black hole and its marked answer after it
    if (held != null) ack_record(held);
    grant_on(conn, CLASS_ID, LENGTH, LIVE_SLOT, held);
    grant_on(conn, CLASS_ID, LENGTH, DEAD_SLOT, last_before);
    dead_at = env.engine_time;
    if (last_before != null) begin
      release_ns = release_of(last_before);
      env.send_feedback(env.make_feedback(
                        conn, DEAD_SLOT, FB_TYPE_ECN, LENGTH, 1, 1, release_ns[31:0]));
      env.wait_inputs_sent();
    end
    step_selection(FILLER_STEPS + 3 * run);
    check_before(1, "period of the black hole");
    wait_fire(1);

    // fire 2: only the grants that keep the live slot in use
    if (held != null) ack_record(held);
    grant_on(conn, CLASS_ID, LENGTH, LIVE_SLOT, held);
    check_before(2, "quiet period");
    wait_fire(2);

    // steady traffic, answered by the network
    if (held != null) ack_record(held);
    network = 1;
    if (!broken) begin
      feed(conn, CLASS_ID, LENGTH, 8);
      wait_until(fire_latest(LAST_FIRE) + GUARD_NS);
    end
    feeding = 0;
    env.wait_cycles(40);
    env.wait_inputs_sent();
    wait_until(env.engine_time + 2 * ACK_DELAY_NS);
    network = 0;
    $display(
        "silent slot: conn %0d, black hole at %0d ns, fire 3 due at %0d ns, %0d dead grants, %0d after fire 3",
        conn, dead_at, fire_start(3), dead_grants, late_grants);
    check(late_grants == 0, $sformatf(
          "conn %0d: %0d data grants on the dead slot after fire 3 at %0d ns, black hole at %0d ns",
          conn,
          late_grants,
          fire_start(
              3
          ),
          dead_at
          ));
    env.check_connection(conn);
    close_checked(conn);
    check_exact(conn);
  endtask

  task body();
    lcc_profile profile = period_profile(RTO_TICKS, LENGTH, SPACING_NS);
    lcc_profile filler = timer_profile(FILLER_RTO_TICKS);
    profile.score_init = 15;
    profile.ack_step = 0;
    profile.ecn_penalty = 13;
    apply_checked(CLASS_ID, profile);
    filler.path_count = 1;
    fixed_cwnd(filler, 200000);
    fixed_pace(filler, LENGTH, 16);
    apply_checked(FILLER_CLASS, filler);
    open_checked(FILLER_CONN, FILLER_CLASS);
    for (int run = 0; run < RUNS && !broken; run++) run_one(FIRST_CONN + run, run);
    close_checked(FILLER_CONN);
  endtask
endclass

// A late answer to a grant sent before the black hole arrives after a later
// grant on the same slot. Its echo lies between the last two fires, so it
// clears the slot's exposed mark, leaves the carried mark of the later
// grant and does not set heard. The slot is therefore not timed out at the
// next fire, fire 2, but at fire 3, whose probe goes to it, and it carries
// no grant from then on.
class test_timer_late_ack_marks extends lcc_timer_period_test;
  localparam int CONN = 51;
  localparam int CLASS_ID = 6;
  localparam int RTO_TICKS = 16;
  localparam int LIVE_SLOT = 0;
  localparam int DEAD_SLOT = 1;
  localparam int LENGTH = 1000;
  localparam int SPACING_NS = 1000;
  localparam int AFTER_GRANTS = 4;
  longint unsigned dead_at;

  function new(lcc_env env);
    super.new(env);
  endfunction

  virtual function bit lost(lcc_output_record record);
    int epoch;
    if (dead_at == 0 || record.conn != CONN || record.engine_time < dead_at) return 0;
    return slot_of(record, epoch) == DEAD_SLOT && epoch == 0;
  endfunction

  task body();
    lcc_profile              profile = period_profile(RTO_TICKS, LENGTH, SPACING_NS);
    lcc_conn_record          record;
    lcc_output_record        answered;
    lcc_output_record        held;
    lcc_output_record        early;
    lcc_output_record        later;
    bit               [15:0] carried;
    bit               [15:0] exposed;
    bit               [15:0] heard;
    int                      epoch;
    apply_checked(CLASS_ID, profile);
    open_checked(CONN, CLASS_ID);
    run_conn = CONN;
    sync_fires(CONN, RTO_TICKS);

    // fire 0: both slots answered, a live grant held over it
    grant_on(CONN, CLASS_ID, LENGTH, DEAD_SLOT, answered);
    if (answered != null) ack_record(answered);
    grant_on(CONN, CLASS_ID, LENGTH, LIVE_SLOT, held);
    check_before(0, "first period");
    wait_fire(0);

    // fire 1: the early grant is the last on the dead slot before it
    if (held != null) ack_record(held);
    grant_on(CONN, CLASS_ID, LENGTH, LIVE_SLOT, answered);
    if (answered != null) ack_record(answered);
    grant_on(CONN, CLASS_ID, LENGTH, DEAD_SLOT, early);
    check_before(1, "period of the early grant");
    wait_fire(1);

    // the path dies, a later grant uses it, and then the early grant's
    // answer arrives
    dead_at = env.engine_time;
    grant_on(CONN, CLASS_ID, LENGTH, DEAD_SLOT, later);
    grant_on(CONN, CLASS_ID, LENGTH, LIVE_SLOT, answered);
    if (answered != null) ack_record(answered);
    if (early != null) ack_record(early);
    read_checked(CONN, record);
    carried = record.carried();
    exposed = record.exposed();
    heard   = record.heard();
    check(carried[DEAD_SLOT] && !exposed[DEAD_SLOT] && !heard[DEAD_SLOT] && heard[LIVE_SLOT],
          $sformatf(
          "after the late answer carried %h exposed %h heard %h, expected slot %0d carried only and slot %0d heard",
          record.carried(),
          record.exposed(),
          record.heard(),
          DEAD_SLOT,
          LIVE_SLOT
          ));
    check_before(2, "period of the late answer");
    wait_fire(2);
    expect_counter(COUNTER_PATH_TIMEOUT, 0);
    check(probe_count(CONN) == 0, $sformatf("%0d probes by fire 2", probe_count(CONN)));

    // fire 3 times the slot out
    grant_on(CONN, CLASS_ID, LENGTH, LIVE_SLOT, answered);
    if (answered != null) ack_record(answered);
    check_before(3, "period before the time-out");
    wait_fire(3);
    expect_counter(COUNTER_PATH_TIMEOUT, 1);
    expect_counter(COUNTER_TIMEOUT, 0);
    check(probe_count(CONN) == 1, $sformatf("%0d probes by fire 3, expected 1", probe_count(CONN)));
    if (probe_count(CONN) == 1) begin
      check(slot_of(probes[0], epoch) == DEAD_SLOT && epoch == 0 && probe_of_fire(probes[0], 3),
            $sformatf(
            "probe %s, expected slot %0d epoch 0 from fire 3 due at %0d ns",
            probes[0].sprint(),
            DEAD_SLOT,
            fire_start(
                3
            )
            ));
    end

    // the timed-out slot has weight 0
    for (int k = 0; k < AFTER_GRANTS && !broken; k++) begin
      grant_one(CONN, CLASS_ID, LENGTH, answered);
      if (answered == null) break;
      check(slot_of(answered, epoch) == LIVE_SLOT, $sformatf(
            "grant %s on slot %0d after the time-out", answered.sprint(), slot_of(answered, epoch)
            ));
      if (!lost(answered)) ack_record(answered);
    end
    env.check_connection(CONN);
    close_checked(CONN);
    check_exact(CONN);
  endtask
endclass

// A slot that carries no grant through a period in which the connection
// sends becomes dormant at the fire that ends it, and keeps its score and
// its place in the draw. One ECN mark with an ECN_PENALTY of 15 takes the
// silent slot to score 0 before fire 0, so that the busy slot takes every
// grant from then on. Fire 1 makes the silent slot dormant and sends no
// probe. Fire 2 finds it unheard again, checks it and probes it on epoch 0.
// Once the probe is answered and one ECN mark takes the busy slot to 0,
// every grant uses the silent slot on epoch 0, which the answer raised to
// SCORE_INIT. No slot is timed out, charged or recycled.
class test_timer_silent_probe extends lcc_timer_period_test;
  localparam int CONN = 52;
  localparam int CLASS_ID = 7;
  localparam int RTO_TICKS = 16;
  localparam int LENGTH = 1000;
  localparam int HALF = LENGTH / 2;
  localparam int SPACING_NS = 1000;
  localparam int BUSY_GRANTS = 5;
  localparam int RETURN_GRANTS = 4;
  localparam int BUSY = 0;
  localparam int SILENT = 1;
  bit late_ack;
  // the last warm-up grant of each slot, answered for half its bytes
  lcc_output_record warm[2];
  lcc_output_record held;

  function new(lcc_env env);
    super.new(env);
  endfunction

  // grants of one period, each on the busy slot, the last held over the fire
  task busy_period(string step);
    lcc_output_record grant;
    int epoch;
    for (int k = 0; k < BUSY_GRANTS && !broken; k++) begin
      grant_one(CONN, CLASS_ID, LENGTH, grant);
      if (grant == null) break;
      check(slot_of(grant, epoch) == BUSY && epoch == 0, $sformatf(
            "%s: grant %s on slot %0d epoch %0d, expected only the busy slot %0d",
            step,
            grant.sprint(),
            slot_of(
                grant, epoch
            ),
            epoch,
            BUSY
            ));
      if (k + 1 < BUSY_GRANTS) ack_record(grant);
      else held = grant;
    end
  endtask

  // every grant uses the silent slot on epoch 0
  task expect_return(string how);
    lcc_output_record grant;
    int epoch;
    send_ack(CONN, BUSY, 0, 1000, FB_TYPE_ECN, 1, 1);
    env.wait_cycles(40);
    for (int k = 0; k < RETURN_GRANTS && !broken; k++) begin
      grant_one(CONN, CLASS_ID, LENGTH, grant);
      if (grant == null) break;
      check(slot_of(grant, epoch) == SILENT && epoch == 0, $sformatf(
            "after %s: grant %s on slot %0d epoch %0d, expected slot %0d epoch 0",
            how,
            grant.sprint(),
            slot_of(
                grant, epoch
            ),
            epoch,
            SILENT
            ));
      ack_record(grant);
    end
  endtask

  task body();
    lcc_profile profile = period_profile(RTO_TICKS, LENGTH, SPACING_NS);
    lcc_conn_record record;
    lcc_output_record grant;
    int epoch;
    profile.ecn_penalty = 15;
    apply_checked(CLASS_ID, profile);
    open_checked(CONN, CLASS_ID);
    run_conn = CONN;
    sync_fires(CONN, RTO_TICKS);

    // fire 0: each slot carries a grant answered for half its bytes, and
    // the silent slot is marked down to score 0
    for (int k = 0; k < HOLD_ATTEMPTS && !broken && (warm[0] == null || warm[1] == null); k++) begin
      grant_one(CONN, CLASS_ID, LENGTH, grant);
      if (grant == null) break;
      warm[slot_of(grant, epoch)] = grant;
      ack_record(grant, HALF);
    end
    check(warm[0] != null && warm[1] != null, "no warm-up grant on one of the two slots");
    if (warm[0] == null || warm[1] == null) broken = 1;
    send_ack(CONN, SILENT, 0, 1000, FB_TYPE_ECN, 1, 1);
    check_before(0, "warm-up period");
    wait_fire(0);

    // fire 1: the busy slot alone carries grants, and the silent slot
    // becomes dormant
    if (!broken) ack_record(warm[BUSY], LENGTH - HALF);
    busy_period("period after fire 0");
    check_before(1, "first busy period");
    wait_fire(1);
    check(probe_count(CONN) == 0, $sformatf("%0d probes by fire 1", probe_count(CONN)));
    if (held != null) ack_record(held);
    if (!broken) begin
      read_checked(CONN, record);
      check(record.carried() == 0 && record.exposed() == 0, $sformatf(
            "after the held grant's answer carried %h exposed %h, expected none",
            record.carried(),
            record.exposed()
            ));
    end
    if (late_ack) begin
      // The late answer raises the dormant slot by ACK_STEP. The grants
      // that follow it, answered within the period, make it heard, so fire
      // 2 does not check it.
      if (!broken) ack_record(warm[SILENT], LENGTH - HALF);
      expect_return("the late answer");
      check_before(2, "period of the late answer");
      wait_fire(2);
      check(probe_count(CONN) == 0, $sformatf("%0d probes by fire 2, expected none",
                                               probe_count(CONN)));
      expect_counter(COUNTER_FB_WRITTEN_OFF, 1);
      expect_counter(COUNTER_PROBE, 0);
    end else begin
      // fire 2 checks the silent slot and probes it on its own epoch
      busy_period("period after fire 1");
      check_before(2, "second busy period");
      wait_fire(2);
      check(probe_count(CONN) == 1, $sformatf("%0d probes by fire 2, expected 1",
                                               probe_count(CONN)));
      if (held != null) ack_record(held);
      if (!broken && probe_count(CONN) == 1) begin
        check(slot_of(probes[0], epoch) == SILENT && epoch == 0 && probe_of_fire(probes[0], 2),
              $sformatf(
              "probe %s, expected slot %0d epoch 0 from fire 2 due at %0d ns",
              probes[0].sprint(),
              SILENT,
              fire_start(
                  2
              )
              ));
        ack_record(probes[0]);
        expect_return("the probe's answer");
      end
      expect_counter(COUNTER_PROBE, 1);
    end
    expect_counter(COUNTER_PATH_TIMEOUT, 0);
    expect_counter(COUNTER_TIMEOUT, 0);
    env.check_connection(CONN);
    close_checked(CONN);
    check_exact(CONN);
  endtask
endclass

// As above, but the dormant slot is brought back before its check by a
// late answer to its warm-up grant, whose echo lies before both
// boundaries. The answer credits nothing and counts FB_WRITTEN_OFF, and it
// raises the slot's score by ACK_STEP, so that the slot carries the
// following grants. Their answers within the period keep fire 2 from
// checking it, and no probe is sent.
class test_timer_silent_late_ack extends test_timer_silent_probe;
  function new(lcc_env env);
    super.new(env);
    late_ack = 1;
  endfunction
endclass

// A period with bytes in flight but no grant and no answer marks no slot
// as carried or heard, so the connection did not send in it, and no slot
// becomes dormant or is checked at the fire that ends it. The slot holding
// the unanswered grant is timed out there, the connection times out, and
// its probe goes to the best live slot, the one of the two others with the
// higher score. Were the other two checked, neither would be live, and the
// probe would go to a probing slot instead.
class test_timer_quiet_period extends lcc_timer_period_test;
  localparam int CONN = 53;
  localparam int CLASS_ID = 2;
  localparam int RTO_TICKS = 16;
  localparam int LENGTH = 1000;
  localparam int SPACING_NS = 1000;
  localparam int HELD_SLOT = 0;
  localparam int MARKED_SLOT = 1;
  localparam int BEST_SLOT = 2;

  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_profile profile = period_profile(RTO_TICKS, LENGTH, SPACING_NS);
    lcc_output_record answered;
    lcc_output_record held;
    int epoch;
    profile.path_count = 3;
    profile.ack_step = 0;
    profile.ecn_penalty = 4;
    apply_checked(CLASS_ID, profile);
    open_checked(CONN, CLASS_ID);
    run_conn = CONN;
    sync_fires(CONN, RTO_TICKS);

    // fire 0: scores 8, 4 and 8, and one grant held
    grant_on(CONN, CLASS_ID, LENGTH, MARKED_SLOT, answered);
    if (answered != null) ack_record(answered);
    grant_on(CONN, CLASS_ID, LENGTH, BEST_SLOT, answered);
    if (answered != null) ack_record(answered);
    send_ack(CONN, MARKED_SLOT, 0, 1000, FB_TYPE_ECN, 1, 1);
    env.wait_cycles(40);
    grant_on(CONN, CLASS_ID, LENGTH, HELD_SLOT, held);
    check_before(0, "first period");
    wait_fire(0);

    // fire 1 ends a period without grants or answers
    check(probe_count(CONN) == 0, $sformatf("%0d probes by fire 0", probe_count(CONN)));
    check_before(1, "quiet period");
    wait_fire(1);
    expect_counter(COUNTER_PATH_TIMEOUT, 1);
    expect_counter(COUNTER_TIMEOUT, 1);
    check(probe_count(CONN) == 1, $sformatf("%0d probes by fire 1, expected 1", probe_count(CONN)));
    if (probe_count(CONN) == 1)
      check(slot_of(probes[0], epoch) == BEST_SLOT && epoch == 0 && probe_of_fire(probes[0], 1),
            $sformatf(
            "probe %s, expected slot %0d epoch 0 from fire 1 due at %0d ns",
            probes[0].sprint(),
            BEST_SLOT,
            fire_start(
                1
            )
            ));
    env.check_connection(CONN);
    close_checked(CONN);
    check_exact(CONN);
  endtask
endclass

// Four connections on 16 used slots over the plant's 8 network paths, which
// lose nothing, making about 1, 4, 16 and 64 grants a timer period for 100
// periods. Each request is placed at a random point of its share of the
// period, so that grants fall at every phase of the fires, some just before
// a fire and answered after it. On a network that loses nothing no slot may
// be timed out or recycled: PATH_TIMEOUT and TIMEOUT stay 0 and every grant
// and probe carries epoch 0. A probe may check an idle slot, at most one a
// fire, so two probes of a connection are at least a period less the late
// fire bound apart, and every probe is matched by the scoreboard to an
// active fire of the model. The probes of each connection are printed. The
// busy connection's grants spread over its 16 slots by weight: with nothing
// lost every slot's score rises to 15 and stays there, so the weights are
// equal, and the largest count of grants on one slot is at most
// SPREAD_BOUND times the smallest.
class test_timer_lossless_rates extends lcc_timeout_test;
  localparam int FIRST_CONN = 80;
  localparam int CONNS = 4;
  localparam int CLASS_ID = 3;
  localparam int RTO_TICKS = 16;
  localparam int PERIODS = 100;
  localparam int LENGTH = 1000;
  localparam int SLOTS = 16;
  localparam int RATES[CONNS] = '{1, 4, 16, 64};
  localparam real SPREAD_BOUND = 1.5;
  localparam int FIRE_QUIET_BEFORE_NS = 400;
  localparam int FIRE_QUIET_AFTER_NS = 1000;
  lcc_plant plant;
  bit [19:0] first_due;
  int moved;
  longint unsigned period_ns;
  longint unsigned run_start;
  longint unsigned run_end;
  int grant_count[CONNS];
  int probe_total[CONNS];
  int slot_grants[CONNS][SLOTS];
  int slot_probes[CONNS][SLOTS];
  int other_epoch[CONNS];
  longint unsigned last_probe[CONNS];

  function new(lcc_env env);
    super.new(env);
    plant = new();
    // every path far above the offered load, so nothing queues or marks
    plant.set_capacity(800000);
    plant.one_way_ns = 1500;
    plant.jitter_ns = 500;
    plant.reorder_percent = 0;
  endfunction

  virtual function void on_output(lcc_output_record record);
    int slot;
    int epoch;
    int index = int'(record.conn) - FIRST_CONN;
    super.on_output(record);
    if (record.kind == KIND_REJECT || index < 0 || index >= CONNS) return;
    plant.take_grant(record);
    if (!decode_entropy(record.conn, record.entropy, slot, epoch) || slot >= SLOTS) begin
      error($sformatf("%s: entropy of no used slot", record.sprint()));
      return;
    end
    if (epoch != 0) begin
      if (other_epoch[index] == 0)
        error($sformatf("%s: slot %0d epoch %0d, every slot must keep epoch 0 on a lossless network",
                        record.sprint(), slot, epoch));
      other_epoch[index]++;
    end
    if (record.kind == KIND_GRANT) begin
      grant_count[index]++;
      slot_grants[index][slot]++;
    end else begin
      longint unsigned release_ns = release_of(record);
      probe_total[index]++;
      slot_probes[index][slot]++;
      if (last_probe[index] != 0 &&
          release_ns < last_probe[index] + period_ns - TIMER_LATE_CYCLES * env.time_step_max)
        error($sformatf("conn %0d: probes released at %0d and %0d ns, closer than one period of %0d ns",
                        record.conn, last_probe[index], release_ns, period_ns));
      last_probe[index] = release_ns;
    end
  endfunction

  virtual function void on_cycle(int cycle);
    lcc_feedback ready[$];
    super.on_cycle(cycle);
    if (env.in_reset) return;
    plant.collect(env.engine_time, ready);
    foreach (ready[i]) env.send_feedback(ready[i]);
  endfunction

  // The busy connection moves its requests out of the time around its own
  // fires. The model knows a fire's time only within the fire bound, and
  // every grant released inside it splits the candidate states, which at
  // one grant in 256 ns come near the scoreboard's limit.
  function longint unsigned clear_of_fire(longint unsigned time_ns);
    longint signed start = lcc_timer_model::tick_start(first_due, env.engine_time);
    longint signed offset;
    if (start < 0) return time_ns;
    offset = (longint'(time_ns) - start) % longint'(period_ns);
    if (offset < 0) offset += longint'(period_ns);
    if (offset < FIRE_QUIET_AFTER_NS) return time_ns + longint'(FIRE_QUIET_AFTER_NS - offset);
    if (offset > longint'(period_ns) - FIRE_QUIET_BEFORE_NS)
      return time_ns + longint'(period_ns) - longint'(offset) + FIRE_QUIET_AFTER_NS;
    return time_ns;
  endfunction

  // one request at a random point of each of its shares of the period
  task offer(int index);
    longint unsigned interval = period_ns / RATES[index];
    for (int k = 0; run_start + k * interval < run_end; k++) begin
      longint unsigned at = run_start + k * interval + $urandom_range(int'(interval) - 1);
      if (index == CONNS - 1 && clear_of_fire(at) != at) begin
        at = clear_of_fire(at);
        moved++;
      end
      wait_until(at);
      void'(env.send_request(FIRST_CONN + index, LENGTH, CLASS_ID));
    end
  endtask

  task body();
    lcc_profile profile = timer_profile(RTO_TICKS);
    bit [31:0] path_timeouts;
    bit [31:0] timeouts;
    bit [31:0] probes_counted;
    profile.path_count = SLOTS;
    // a fixed window, so that the orders of feedback and fires the model
    // allows do not leave candidate states that differ only in cwnd
    fixed_cwnd(profile, 200000);
    check(NUM_PATHS >= SLOTS, $sformatf("the build has %0d path slots, the test needs %0d",
                                        NUM_PATHS, SLOTS));
    apply_checked(CLASS_ID, profile);
    for (int i = 0; i < CONNS; i++) begin
      string line = "";
      open_checked(FIRST_CONN + i, CLASS_ID);
      plant.generation_step(FIRST_CONN + i);
      for (int slot = 0; slot < SLOTS; slot++)
        line = {line, $sformatf(" %0d", network_path(lcc_ref_model::entropy(FIRST_CONN + i, slot, 0)))};
      $display("lossless: conn %0d, %0d grants a period, network path of slots 0 to 15:%s",
               FIRST_CONN + i, RATES[i], line);
    end
    period_ns = longint'(RTO_TICKS) * TICK_NS;
    begin
      lcc_conn_record record;
      env.read_connection(FIRST_CONN + CONNS - 1, record);
      env.scoreboard.compare_record(FIRST_CONN + CONNS - 1, record, env.engine_time);
      first_due = record.due();
    end
    run_start = env.engine_time + 1000;
    run_end = run_start + PERIODS * period_ns;
    fork
      offer(0);
      offer(1);
      offer(2);
      offer(3);
    join
    for (int p = 0; p < 4; p++) begin
      env.wait_answered();
      wait_until(env.engine_time + 4 * plant.one_way_ns);
    end
    // every grant answered, and the fires of the last period seen
    wait_until(env.engine_time + 2 * period_ns);

    env.read_counter(COUNTER_PATH_TIMEOUT, path_timeouts);
    env.read_counter(COUNTER_TIMEOUT, timeouts);
    env.read_counter(COUNTER_PROBE, probes_counted);
    $display("lossless: %0d periods of %0d ns, PATH_TIMEOUT %0d, TIMEOUT %0d, PROBE %0d",
             PERIODS, period_ns, path_timeouts, timeouts, probes_counted);
    $display("lossless: conn %0d moved %0d requests out of the time near its fires",
             FIRST_CONN + CONNS - 1, moved);
    check(path_timeouts == 0, $sformatf("PATH_TIMEOUT reads %0d on a lossless network", path_timeouts));
    check(timeouts == 0, $sformatf("TIMEOUT reads %0d on a lossless network", timeouts));
    for (int i = 0; i < CONNS; i++) begin
      string grants_line = "";
      string probes_line = "";
      lcc_conn_entry item = env.scoreboard.entry(FIRST_CONN + i);
      for (int slot = 0; slot < SLOTS; slot++) begin
        grants_line = {grants_line, $sformatf(" %0d", slot_grants[i][slot])};
        probes_line = {probes_line, $sformatf(" %0d", slot_probes[i][slot])};
      end
      $display("lossless: conn %0d (%0d a period): %0d grants, %0d probes in %0d periods, %0d records not on epoch 0",
               FIRST_CONN + i, RATES[i], grant_count[i], probe_total[i], PERIODS, other_epoch[i]);
      $display("lossless: conn %0d grants by slot:%s", FIRST_CONN + i, grants_line);
      $display("lossless: conn %0d probes by slot:%s", FIRST_CONN + i, probes_line);
      check(probe_total[i] <= PERIODS + 3, $sformatf(
            "conn %0d: %0d probes in %0d periods, more than one a fire", FIRST_CONN + i,
            probe_total[i], PERIODS));
      begin
        string moved = "";
        for (int slot = 0; slot < SLOTS; slot++)
        if (item.candidates[0].slot[slot][MODEL_EPOCH_LSB+:4] != 0)
          moved = {moved, $sformatf(" %0d:%0d", slot, item.candidates[0].slot[slot][MODEL_EPOCH_LSB+:4])};
        check(moved == "", $sformatf("conn %0d: the model ends with slots on another epoch (slot:epoch)%s",
                                     FIRST_CONN + i, moved));
      end
    end
    begin
      int busy = CONNS - 1;
      int most = 0;
      int least = slot_grants[busy][0];
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_grants[busy][slot] > most) most = slot_grants[busy][slot];
        if (slot_grants[busy][slot] < least) least = slot_grants[busy][slot];
      end
      $display("lossless: conn %0d spread: largest slot %0d grants, smallest %0d, ratio %.3f, bound %.2f",
               FIRST_CONN + busy, most, least, (least == 0) ? 999.0 : real'(most) / real'(least),
               SPREAD_BOUND);
      check(least > 0 && real'(most) <= SPREAD_BOUND * real'(least), $sformatf(
            "conn %0d: slot grants from %0d to %0d, largest over smallest above %.2f",
            FIRST_CONN + busy, least, most, SPREAD_BOUND));
    end
    for (int i = 0; i < CONNS; i++) begin
      env.check_connection(FIRST_CONN + i);
      close_checked(FIRST_CONN + i);
      check_exact(FIRST_CONN + i);
    end
  endtask
endclass

// An apply that lowers BACKOFF_MAX below a stored backoff takes effect at
// the next fire that times the connection out, which leaves the new maximum
// and sets the next fire one period at that backoff later. Each case climbs
// to backoff 3 on its own connection of class 0 with a grant every 300
// cycles and no feedback, and then lowers BACKOFF_MAX to 0 or 1.
class test_timer_backoff_lowered extends lcc_timeout_test;
  localparam int FIRST_CONN = 70;
  localparam int CLASS_ID = 0;
  localparam int RTO_TICKS = 4;
  localparam int CLIMB_MAX = 5;
  localparam int CLIMB_TIMEOUTS = 3;
  // 300 cycles apart, the grants of the two periods before a fire stay below
  // CWND_MIN, so the window never parks the connection and its inflight
  // never falls to 0, which would let the next grant set progress
  localparam int LENGTH = 100;
  localparam int GRANT_CYCLES = 300;
  localparam int FIRE_LIMIT_CYCLES = 60000;

  int lowered_max[] = '{0, 1};

  function new(lcc_env env);
    super.new(env);
  endfunction

  // A grant every GRANT_CYCLES until TIMEOUT reaches `total`. The last grant
  // is out before it returns, so a READ then meets no release in flight.
  task grant_until_timeouts(int conn, int total);
    bit [31:0] timeouts;
    int start = env.cycle;
    do begin
      void'(env.send_request(conn, LENGTH, CLASS_ID));
      env.wait_cycles(GRANT_CYCLES);
      env.read_counter(COUNTER_TIMEOUT, timeouts);
    end while (timeouts < total && env.cycle - start < FIRE_LIMIT_CYCLES);
    check(timeouts == total, $sformatf(
          "conn %0d: TIMEOUT reads %0d, expected %0d", conn, timeouts, total));
  endtask

  task lower_backoff(int conn, int backoff_max);
    lcc_profile profile = timer_profile(RTO_TICKS, 1, CLIMB_MAX);
    lcc_conn_record record;
    bit [31:0] timeouts;
    bit [19:0] climbed_due;
    int expected_backoff = (backoff_max < CLIMB_TIMEOUTS + 1) ? backoff_max : CLIMB_TIMEOUTS + 1;
    bit [19:0] expected_due;
    apply_checked(CLASS_ID, profile);
    env.read_counter(COUNTER_TIMEOUT, timeouts);
    open_checked(conn, CLASS_ID);

    // the first fire finds progress from the first grant, the next three
    // time out
    grant_until_timeouts(conn, timeouts + CLIMB_TIMEOUTS);
    env.read_connection(conn, record);
    climbed_due = record.due();
    check(record.backoff() == CLIMB_TIMEOUTS, $sformatf(
          "conn %0d: backoff %0d after %0d timeouts", conn, record.backoff(), CLIMB_TIMEOUTS));
    env.scoreboard.compare_record(conn, record, env.engine_time);

    profile.backoff_max = 3'(backoff_max);
    apply_checked(CLASS_ID, profile);
    grant_until_timeouts(conn, timeouts + CLIMB_TIMEOUTS + 1);
    env.read_connection(conn, record);
    expected_due = climbed_due + 20'(RTO_TICKS << expected_backoff);
    $display("BACKOFF_MAX %0d: due %0d before the fire, backoff %0d and due %0d after it",
             backoff_max, climbed_due, record.backoff(), record.due());
    check(record.backoff() == expected_backoff, $sformatf(
          "conn %0d: backoff %0d after a timeout with BACKOFF_MAX %0d, expected %0d",
          conn,
          record.backoff(),
          backoff_max,
          expected_backoff
          ));
    check(record.due() == expected_due, $sformatf(
          "conn %0d: due %0d after the fire due in tick %0d, expected %0d",
          conn,
          record.due(),
          climbed_due,
          expected_due
          ));
    env.scoreboard.compare_record(conn, record, env.engine_time);
    env.wait_answered();
    close_checked(conn);
    check_exact(conn);
  endtask

  task body();
    foreach (lowered_max[i]) lower_backoff(FIRST_CONN + i, lowered_max[i]);
  endtask
endclass

function automatic lcc_base_test lcc_create_timeout_test(string name, lcc_env env);
  case (name)
    "timer_backoff": begin
      test_timer_backoff item = new(env);
      return item;
    end
    "timer_probe_format": begin
      test_timer_probe_format item = new(env);
      return item;
    end
    "timer_lost_bytes": begin
      test_timer_lost_bytes item = new(env);
      return item;
    end
    "timer_late_ack": begin
      test_timer_late_ack item = new(env);
      return item;
    end
    "timer_recycled_probe": begin
      test_timer_recycled_probe item = new(env);
      return item;
    end
    "timer_close_reopen": begin
      test_timer_close_reopen item = new(env);
      return item;
    end
    "timer_path_check": begin
      test_timer_path_check item = new(env);
      return item;
    end
    "timer_parked_timeout": begin
      test_timer_parked_timeout item = new(env);
      return item;
    end
    "timer_timed_out_slot": begin
      test_timer_timed_out_slot item = new(env);
      return item;
    end
    "timer_nack_recycle": begin
      test_timer_nack_recycle item = new(env);
      return item;
    end
    "timer_stale_ack": begin
      test_timer_stale_ack item = new(env);
      return item;
    end
    "timer_last_live_slot": begin
      test_timer_last_live_slot item = new(env);
      return item;
    end
    "timer_late_fire": begin
      test_timer_late_fire item = new(env);
      return item;
    end
    "timer_silent_slot": begin
      test_timer_silent_slot item = new(env);
      return item;
    end
    "timer_late_ack_marks": begin
      test_timer_late_ack_marks item = new(env);
      return item;
    end
    "timer_silent_probe": begin
      test_timer_silent_probe item = new(env);
      return item;
    end
    "timer_silent_late_ack": begin
      test_timer_silent_late_ack item = new(env);
      return item;
    end
    "timer_quiet_period": begin
      test_timer_quiet_period item = new(env);
      return item;
    end
    "timer_lossless_rates": begin
      test_timer_lossless_rates item = new(env);
      return item;
    end
    "time_backward_credit": begin
      test_time_backward_credit item = new(env);
      return item;
    end
    "timer_held_fires": begin
      test_timer_held_fires item = new(env);
      return item;
    end
    "timer_far_due": begin
      test_timer_far_due item = new(env);
      return item;
    end
    "timer_backoff_lowered": begin
      test_timer_backoff_lowered item = new(env);
      return item;
    end
    default: return null;
  endcase
endfunction
