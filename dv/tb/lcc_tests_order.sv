import lcc_tb_pkg::*;
import lcc_plant_pkg::*;

// Two PENDING rejects behind a held output, the second for a request of
// the same length as an earlier one that was queued. At each arrival the
// scoreboard cannot tell whether a release has made room. The first reject
// shows that the requests before it were queued, so the second answers the
// later request of that length.
class test_pending_same_length extends lcc_directed_test;
  localparam int CONN = 40;
  localparam int CLASS_ID = 1;

  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    apply_checked(CLASS_ID, fixed_window(6000, 2));
    open_checked(CONN, CLASS_ID);
    env.ready_mode = READY_LOW;
    // two grants fill 4000 of the 6000-byte window behind the held output
    void'(env.send_request(CONN, 2000, CLASS_ID));
    void'(env.send_request(CONN, 2000, CLASS_ID));
    env.wait_inputs_sent();
    env.wait_cycles(100);
    // queued, queued, then PENDING twice, the second with the first length
    void'(env.send_request(CONN, 3000, CLASS_ID));
    void'(env.send_request(CONN, 1700, CLASS_ID));
    void'(env.send_request(CONN, 2500, CLASS_ID));
    void'(env.send_request(CONN, 3000, CLASS_ID));
    env.wait_inputs_sent();
    env.wait_cycles(100);
    env.ready_mode = READY_ALWAYS;
    wait_outputs(CONN, KIND_GRANT, 2);
    env.wait_cycles(100);
    check(count_outputs(CONN, KIND_REJECT, REJECT_PENDING) == 2, $sformatf(
          "%0d PENDING rejects, expected 2", count_outputs(CONN, KIND_REJECT, REJECT_PENDING)));
    send_ack(CONN, 0, 4000, 5000);
    env.wait_answered();
    check(count_outputs(CONN, KIND_GRANT) == 4, $sformatf(
          "%0d grants, expected 4", count_outputs(CONN, KIND_GRANT)));
    env.check_connection(CONN);
    check_exact(CONN);
    expect_counter(COUNT_TX_PENDING, 2);
  endtask
endclass

// As above, but the PENDING reject follows two queued requests directly, so
// nothing tells at once which of the two requests of its length it
// answers. The grants that follow decide it.
class test_pending_equal_lengths extends lcc_directed_test;
  localparam int CONN = 42;
  localparam int CLASS_ID = 1;

  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    apply_checked(CLASS_ID, fixed_window(6000, 2));
    open_checked(CONN, CLASS_ID);
    env.ready_mode = READY_LOW;
    void'(env.send_request(CONN, 2000, CLASS_ID));
    void'(env.send_request(CONN, 2000, CLASS_ID));
    env.wait_inputs_sent();
    env.wait_cycles(100);
    // queued, queued, then PENDING with the first one's length
    void'(env.send_request(CONN, 3000, CLASS_ID));
    void'(env.send_request(CONN, 1700, CLASS_ID));
    void'(env.send_request(CONN, 3000, CLASS_ID));
    env.wait_inputs_sent();
    env.wait_cycles(100);
    env.ready_mode = READY_ALWAYS;
    wait_outputs(CONN, KIND_GRANT, 2);
    env.wait_cycles(100);
    check(count_outputs(CONN, KIND_REJECT, REJECT_PENDING) == 1, $sformatf(
          "%0d PENDING rejects, expected 1", count_outputs(CONN, KIND_REJECT, REJECT_PENDING)));
    send_ack(CONN, 0, 4000, 5000);
    env.wait_answered();
    check(count_outputs(CONN, KIND_GRANT) == 4, $sformatf(
          "%0d grants, expected 4", count_outputs(CONN, KIND_GRANT)));
    env.check_connection(CONN);
    check_exact(CONN);
    expect_counter(COUNT_TX_PENDING, 1);
  endtask
endclass

// Arrival checks held behind a stalled output meet a profile apply. Two
// requests fill the queue at PENDING_LIMIT 2 while nothing can be released,
// so the scoreboard knows the queue exactly. Eighteen requests to a closed
// connection in another bank and the first of three more requests fill the
// 19 places that arrival rejects have behind a stalled output (the merge's
// 16 for them, its output register and the two of the output skid buffer),
// so that first one is rejected PENDING and the arrival operations of the
// other two wait for a credit. The apply then lowers CWND_MIN below the second and raises
// PENDING_LIMIT to 3. Checked with the new profile, the second is rejected
// OVERSIZE, and the third is queued, since neither took a place.
class test_apply_held_arrivals extends lcc_directed_test;
  localparam int CONN = 44;
  localparam int CLASS_ID = 2;
  localparam int FILL_CONN = 46;
  localparam int FILL_REQUESTS = 18;
  localparam int LAST_ISSUED = 1500;
  localparam int HELD_LONG = 5500;
  localparam int HELD_SHORT = 700;

  function new(lcc_env env);
    super.new(env);
  endfunction

  function int granted_bytes();
    int total = 0;
    foreach (outputs[i])
    if (outputs[i].conn == CONN && outputs[i].kind == KIND_GRANT) total += outputs[i].length;
    return total;
  endfunction

  function bit answered(int length, int kind, int reason = 0);
    foreach (outputs[i])
    if (outputs[i].conn == CONN && outputs[i].length == length && outputs[i].kind == kind &&
        (kind == KIND_GRANT || outputs[i].reason == reason))
      return 1;
    return 0;
  endfunction

  task body();
    lcc_profile lowered = fixed_window(5000, 3);
    int acked = 0;
    apply_checked(CLASS_ID, fixed_window(6000, 2));
    open_checked(CONN, CLASS_ID);
    // two grants fill 4000 of the 6000-byte window and leave the output
    void'(env.send_request(CONN, 2000, CLASS_ID));
    void'(env.send_request(CONN, 2000, CLASS_ID));
    wait_outputs(CONN, KIND_GRANT, 2);
    env.ready_mode = READY_LOW;
    void'(env.send_request(CONN, 3000, CLASS_ID));
    void'(env.send_request(CONN, 3000, CLASS_ID));
    for (int i = 0; i < FILL_REQUESTS; i++) void'(env.send_request(FILL_CONN, 1000, CLASS_ID));
    void'(env.send_request(CONN, LAST_ISSUED, CLASS_ID));
    void'(env.send_request(CONN, HELD_LONG, CLASS_ID));
    void'(env.send_request(CONN, HELD_SHORT, CLASS_ID));
    env.wait_inputs_sent();
    env.wait_cycles(50);
    apply_checked(CLASS_ID, lowered);
    env.ready_mode = READY_ALWAYS;
    for (int round = 0; round < 8 && env.scoreboard.outstanding() != 0; round++) begin
      env.wait_cycles(200);
      if (granted_bytes() > acked) begin
        send_ack(CONN, 0, granted_bytes() - acked, 5000);
        acked = granted_bytes();
      end
    end
    env.wait_answered();
    check(answered(LAST_ISSUED, KIND_REJECT, REJECT_PENDING), $sformatf(
          "case not reached: request of %0d bytes not rejected PENDING", LAST_ISSUED));
    check(answered(HELD_LONG, KIND_REJECT, REJECT_OVERSIZE), $sformatf(
          "case not reached: request of %0d bytes not rejected OVERSIZE", HELD_LONG));
    check(answered(HELD_SHORT, KIND_GRANT), $sformatf(
          "case not reached: request of %0d bytes not granted", HELD_SHORT));
    expect_counter(COUNT_TX_OVERSIZE, 1);
    env.check_connection(CONN);
    check_exact(CONN);
  endtask
endclass

// A CLOSE meets an arrival operation of its connection held behind a
// stalled output. Requests to a closed connection in another bank fill the
// 19 places that arrival rejects have behind a stalled output, so the
// arrival operation of a valid request waits for a credit. The CLOSE is written more than 16 cycles
// after that request's handshake, so the request must be applied before the
// close, and it is granted or rejected CLOSED, never INACTIVE.
class test_close_held_arrival extends lcc_directed_test;
  localparam int CONN = 45;
  localparam int FILL_CONN = 46;
  localparam int FILL_REQUESTS = 20;
  localparam int HELD_LENGTH = 900;
  localparam int CLOSE_DELAY = 40;
  localparam int STALL_AFTER_CLOSE = 150;

  int held_cycle;

  function new(lcc_env env);
    super.new(env);
  endfunction

  virtual function void on_request(lcc_request request);
    if (request.conn == CONN && request.length == HELD_LENGTH) held_cycle = request.cycle;
  endfunction

  task body();
    int write_cycle;
    int gap;
    int answer_kind = -1;
    int answer_reason = 0;
    string answer;
    open_checked(CONN, 0);
    env.ready_mode = READY_LOW;
    for (int i = 0; i < FILL_REQUESTS; i++) void'(env.send_request(FILL_CONN, 1000, 0));
    void'(env.send_request(CONN, HELD_LENGTH, 0));
    env.wait_inputs_sent();
    env.wait_cycles(CLOSE_DELAY);
    // The close waits for the held request, so the output comes back while
    // the close is busy, after the 100 cycles of its start bound.
    fork
      close_checked(CONN);
      begin
        env.wait_cycles(STALL_AFTER_CLOSE);
        env.ready_mode = READY_ALWAYS;
      end
    join
    write_cycle = env.scoreboard.entry(CONN).command_cycle;
    env.wait_answered(5000);
    foreach (outputs[i])
      if (outputs[i].conn == CONN && outputs[i].length == HELD_LENGTH) begin
        answer_kind   = outputs[i].kind;
        answer_reason = outputs[i].reason;
      end
    gap = write_cycle - held_cycle;
    answer = answer_kind == KIND_GRANT ? "granted" : $sformatf("rejected %0d", answer_reason);
    $display("close held arrival: request %0d cycles before the CLOSE write, %s", gap, answer);
    check(gap > 16, $sformatf("case not reached: request only %0d cycles before the write", gap));
    check(
        answer_kind == KIND_GRANT || (answer_kind == KIND_REJECT && answer_reason == REJECT_CLOSED),
        $sformatf("request %0d cycles before the CLOSE write %s", gap, answer));
    env.check_connection(CONN);
  endtask
endclass

// A request of the wrong class meets a close of its connection. The
// request is offered at each offset from the start of the close, so its
// handshake falls before, with and after the CMD_CTRL write, and each one
// is rejected CLASS or INACTIVE.
class test_close_arrival_race extends lcc_directed_test;
  localparam int CONN = 41;
  localparam int OFFSETS = 16;

  int request_cycle;
  int answer_reason;

  function new(lcc_env env);
    super.new(env);
  endfunction

  virtual function void on_request(lcc_request request);
    if (request.conn == CONN) request_cycle = request.cycle;
  endfunction

  virtual function void on_output(lcc_output_record record);
    super.on_output(record);
    if (record.conn == CONN && record.kind == KIND_REJECT) answer_reason = record.reason;
  endfunction

  task body();
    int inactive_before_write = 0;
    int class_after_write = 0;
    for (int offset = 0; offset < OFFSETS; offset++) begin
      int write_cycle;
      open_checked(CONN, 0);
      answer_reason = 0;
      fork
        close_checked(CONN);
        begin
          env.wait_cycles(offset);
          void'(env.send_request(CONN, 1000, 3));
        end
      join
      env.wait_answered();
      write_cycle = env.scoreboard.entry(CONN).command_cycle;
      check(answer_reason == REJECT_CLASS || answer_reason == REJECT_INACTIVE, $sformatf(
            "offset %0d: request answered with reason %0d", offset, answer_reason));
      if (answer_reason == REJECT_INACTIVE && request_cycle <= write_cycle) inactive_before_write++;
      if (answer_reason == REJECT_CLASS && request_cycle > write_cycle) class_after_write++;
    end
    $display("close race: %0d INACTIVE at or before the write, %0d CLASS after it",
             inactive_before_write, class_after_write);
    expect_counter(COUNT_TX_CLASS, OFFSETS - count_outputs(CONN, KIND_REJECT, REJECT_INACTIVE));
    check(count_outputs(CONN, KIND_REJECT) == OFFSETS, $sformatf(
          "%0d rejects for %0d requests", count_outputs(CONN, KIND_REJECT), OFFSETS));
    env.check_connection(CONN);
  endtask
endclass

// Closed-loop random traffic with all eight classes open at once, each on
// its own random profile, and a new random profile applied to one class
// after another while the traffic runs. Malformed feedback, bad requests,
// output backpressure and a close and reopen come on top.
class test_random_classes extends lcc_network_test;
  localparam int RUN_CYCLES = 40000;
  localparam int FIRST_CONN = 100;
  localparam int CONNS_PER_CLASS = 3;

  int applies;

  function new(lcc_env env);
    super.new(env);
    plant.ecn_threshold = 16 * 1024;
    plant.trim_threshold = TRIM_EN ? 64 * 1024 : 32'hffff_ffff;
    plant.reorder_percent = 5;
    bad_request_percent = 3;
    transport.unanswered_limit = 10;
    transport.length_min = 64;
    transport.length_max = 8192;
  endfunction

  // CWND_MIN stays below the largest length, so a request of LENGTH_MAX is
  // always OVERSIZE, and PATH_COUNT never falls below `paths_at_least`, so
  // that acknowledgements in flight keep a valid path.
  function lcc_profile random_profile(int paths_at_least);
    lcc_profile profile = new();
    profile.cwnd_min = 22'($urandom_range(9000, 6000));
    profile.cwnd_max = 22'(profile.cwnd_min) << $urandom_range(8, 2);
    profile.cwnd_init = 22'($urandom_range(profile.cwnd_max, profile.cwnd_min));
    profile.ai_step = 16'($urandom_range(8192, 512));
    profile.rtt_target = 20'($urandom_range(16000, 6000));
    profile.srtt_shift = 3'($urandom_range(4, 2));
    profile.ecn_shift = 3'($urandom_range(5, 3));
    profile.outlier = 4'($urandom_range(12, 4));
    profile.md_max = 8'($urandom_range(192, 32));
    profile.trim_md = 8'($urandom_range(128, 16));
    profile.gain_d = 16'($urandom_range(1024, 64));
    profile.gain_e = 16'($urandom_range(65535, 4096));
    profile.min_window = 16'($urandom_range(20000, 50));
    profile.pace_min = 32'($urandom_range(2000, 200));
    profile.pace_max = 32'($urandom_range(6553600, 65536));
    profile.weight = 8'($urandom_range(8, 1));
    profile.path_count = 5'($urandom_range(NUM_PATHS, paths_at_least));
    profile.pending_limit = 12'($urandom_range(16, 3));
    profile.score_init = 4'($urandom_range(12, 2));
    profile.ack_step = 4'($urandom_range(3, 1));
    profile.ecn_penalty = 4'($urandom_range(4, 1));
    profile.trim_penalty = 4'($urandom_range(6, 1));
    profile.bad_limit = 3'($urandom_range(5, 2));
    return profile;
  endfunction

  virtual function int oversize_conn();
    return open_conns[$urandom_range(open_conns.size()-1)];
  endfunction

  task apply_random(int class_id);
    int paths = env.scoreboard.active_profile[class_id].used_paths();
    apply_checked(class_id, random_profile(paths));
    applies++;
  endtask

  task body();
    int start;
    int reopen_at = $urandom_range(RUN_CYCLES / 2, RUN_CYCLES / 8);
    bit reopened = 0;
    env.ready_mode = READY_RANDOM;
    env.ready_percent = 70;
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++) apply_random(class_id);
    for (int i = 0; i < NUM_CLASSES * CONNS_PER_CLASS; i++) begin
      int conn = FIRST_CONN + 29 * i;
      int class_id = i % NUM_CLASSES;
      open_checked(conn, class_id);
      transport.add(conn, class_id, -1);
    end
    traffic = 1;
    start   = env.cycle;
    while (env.cycle - start < RUN_CYCLES) begin
      env.wait_cycles($urandom_range(1500, 300));
      apply_random($urandom_range(NUM_CLASSES - 1));
      if (!reopened && env.cycle - start >= reopen_at) begin
        int conn = open_conns[$urandom_range(open_conns.size()-1)];
        close_checked(conn);
        env.wait_cycles($urandom_range(40));
        open_checked(conn, class_of[conn]);
        reopened = 1;
      end
    end
    env.ready_mode = READY_ALWAYS;
    drain();
    env.wait_cycles(200);
    foreach (open_conns[i]) env.check_connection(open_conns[i]);
    $display("random classes: %0d applies, %0d grants and %0d rejects checked", applies,
             env.scoreboard.grants, env.scoreboard.rejects);
    check(env.scoreboard.grants > 2000, $sformatf("only %0d grants", env.scoreboard.grants));
    check(applies > RUN_CYCLES / 2000, $sformatf("only %0d applies", applies));
  endtask
endclass

// A release more than the coarse wheel's 67.1 ms ahead. A fixed pace of
// 7500 ns a byte puts the second request of connection 50 about 67.5 ms
// after the first, so its pacing node waits in the overflow list. Engine
// time follows time_ns exactly while it advances at most 8 ns a cycle, the
// rate of the step credit, so time_ns runs at that rate to 50 us before the
// release and at the usual rate from there. The release lies only 0.4 ms
// beyond the wheel, since each further millisecond costs 125,000 cycles.
// Other connections are granted throughout and every grant is acknowledged,
// and the slow grant must leave at its next_release.
class test_release_beyond_horizon extends lcc_directed_test;
  localparam int SLOW_CONN = 50;
  localparam int SLOW_CLASS = 3;
  localparam int SLOW_LENGTH = 9000;
  localparam longint unsigned SLOW_PACE_NS = 7500;
  localparam int OTHER_FIRST = 56;
  localparam int OTHER_CONNS = 6;
  localparam longint unsigned APPROACH_NS = 50000;
  localparam int OTHER_LATENCY_CYCLES = 1000;
  localparam int FAST_STEP_NS = int'(STEP_CREDIT_RATE);
  localparam int ROUND_CYCLES = 10000;
  localparam int ACK_DELAY_NS = 1000;

  int request_cycle[int][$];
  int worst_other;
  int other_answers;
  lcc_output_record slow_grants[$];
  lcc_output_record pending_acks[$];

  function new(lcc_env env);
    super.new(env);
  endfunction

  virtual function void on_request(lcc_request request);
    request_cycle[request.conn].push_back(request.cycle);
  endfunction

  virtual function void on_output(lcc_output_record record);
    super.on_output(record);
    if (record.kind == KIND_GRANT) pending_acks.push_back(record);
    if (record.conn == SLOW_CONN) begin
      if (record.kind == KIND_GRANT) slow_grants.push_back(record);
    end else if (record.kind != KIND_PROBE && request_cycle.exists(
            record.conn
        ) && request_cycle[record.conn].size() != 0) begin
      int latency = record.cycle - request_cycle[record.conn].pop_front();
      if (latency > worst_other) worst_other = latency;
      other_answers++;
    end
  endfunction

  // every grant acknowledged on its slot ACK_DELAY_NS after it leaves
  virtual function void on_cycle(int cycle);
    super.on_cycle(cycle);
    while (pending_acks.size() != 0 &&
           longint'(pending_acks[0].engine_time) + ACK_DELAY_NS <= env.engine_time) begin
      lcc_output_record record = pending_acks.pop_front();
      bit [15:0] folded = record.entropy ^ 16'((32'(record.conn) * 40503) & 32'hFFFF);
      bit [18:0] difference = record.release_time - record.engine_time[18:0];
      longint signed offset = longint'(difference);
      bit [31:0] echo;
      if (difference[18]) offset -= longint'(1) << 19;
      echo = 32'(longint'(record.engine_time) + offset);
      env.send_feedback(env.make_feedback(
                        record.conn, int'(folded[3:0]), FB_TYPE_ACK, record.length, 1, 0, echo));
    end
  endfunction

  // a few requests on every other connection, each answered in time
  task other_traffic(int rounds);
    for (int round = 0; round < rounds; round++) begin
      for (int i = 0; i < OTHER_CONNS; i++)
      void'(env.send_request(OTHER_FIRST + i, 64 + $urandom_range(1400), 0));
      env.wait_inputs_sent();
      env.wait_cycles(200);
    end
  endtask

  task body();
    lcc_profile slow = new();
    lcc_conn_entry slow_entry;
    bit [31:0] due;
    longint unsigned ahead;
    longint unsigned release_at;
    int last_round;
    int last_report;
    slow.pace_min = 32'(SLOW_PACE_NS << 16);
    slow.pace_max = 32'(SLOW_PACE_NS << 16);
    apply_checked(SLOW_CLASS, slow);
    open_checked(SLOW_CONN, SLOW_CLASS);
    for (int i = 0; i < OTHER_CONNS; i++) open_checked(OTHER_FIRST + i, 0);
    void'(env.send_request(SLOW_CONN, SLOW_LENGTH, SLOW_CLASS));
    wait_outputs(SLOW_CONN, KIND_GRANT, 1);
    void'(env.send_request(SLOW_CONN, SLOW_LENGTH, SLOW_CLASS));
    env.wait_inputs_sent();
    env.wait_cycles(100);
    // the model's next_release after the first grant
    slow_entry = env.scoreboard.entry(SLOW_CONN);
    due = slow_entry.candidates[0].next_release;
    ahead = 64'(due - env.engine_time[31:0]);
    release_at = env.engine_time + ahead;
    $display("beyond horizon: next_release %0d, %0d ns ahead", due, ahead);
    check(ahead > 4096 * 16384, $sformatf("next_release only %0d ns ahead", ahead));
    other_traffic(8);
    check(slow_grants.size() == 1, "the slow connection granted before its time");

    // time at the credit's rate, with a round of other traffic now and then
    env.time_step_min = FAST_STEP_NS;
    env.time_step_max = FAST_STEP_NS;
    last_round = env.cycle;
    last_report = env.cycle;
    while (env.engine_time + APPROACH_NS < release_at && slow_grants.size() == 1) begin
      if (env.cycle - last_report >= 1000000) begin
        $display("beyond horizon: E %0d ns at cycle %0d", env.engine_time, env.cycle);
        $fflush();
        last_report = env.cycle;
      end
      if (env.cycle - last_round >= ROUND_CYCLES) begin
        other_traffic(1);
        last_round = env.cycle;
      end else begin
        env.wait_cycles(16);
      end
    end
    env.time_step_min = 2;
    env.time_step_max = 2;
    $display("beyond horizon: %0d ns before the release at cycle %0d, %0d other answers",
             release_at - env.engine_time, env.cycle, other_answers);
    check(slow_grants.size() == 1, $sformatf(
          "the slow connection granted %0d ns before its time", release_at - env.engine_time));
    other_traffic(4);
    while (slow_grants.size() < 2 && env.engine_time < release_at + 2 * APPROACH_NS)
      env.wait_cycles(16);
    check(slow_grants.size() == 2, "the release beyond the horizon never came");
    if (slow_grants.size() == 2) begin
      lcc_output_record grant = slow_grants[1];
      bit [31:0] left = due - grant.engine_time[31:0];
      $display("beyond horizon: grant %s left %0d ns before its release", grant.sprint(),
               $signed(left));
      check(grant.release_time == due[18:0], $sformatf(
            "release field %h, next_release %0d", grant.release_time, due));
      check(!left[31] && left <= 16 + env.scoreboard.lead, $sformatf(
            "grant left %0d ns before its release time", $signed(left)));
    end
    $display("beyond horizon: other connections answered within %0d cycles", worst_other);
    check(worst_other <= OTHER_LATENCY_CYCLES, $sformatf(
          "another connection waited %0d cycles for its answer", worst_other));
    env.wait_answered();
    env.check_connection(SLOW_CONN);
    for (int i = 0; i < OTHER_CONNS; i++) env.check_connection(OTHER_FIRST + i);
    check_exact(SLOW_CONN);
  endtask
endclass

// Feedback latency across profile applies. Connections of class 2 take
// grants and acknowledgements at full load on both streams while class 2
// flips between two profiles every few hundred cycles. Every feedback
// event's window must become final within 12 cycles of its handshake.
class test_apply_latency extends lcc_system_test;
  localparam int CONNECTIONS = 64;
  localparam int CLASS_ID = 2;
  localparam int RUN_CYCLES = 30000;
  localparam int LIMIT_CYCLES = 12;
  lcc_latency_meter meter;
  lcc_profile profiles[2];
  int applies;

  function new(lcc_env env);
    super.new(env);
    meter = new();
    env.add_observer(meter);
    closed_loop = 0;
    harmless_fill = 1;
    request_depth = 4;
    feedback_depth = 4;
    profiles[0] = new();
    profiles[1] = new();
    profiles[1].cwnd_max = 200000;
    profiles[1].cwnd_init = 32768;
    profiles[1].ai_step = 2048;
    profiles[1].rtt_target = 2500;
    profiles[1].md_max = 64;
    profiles[1].pace_min = 1000;
    profiles[1].pace_max = 3276800;
  endfunction

  virtual function void on_cycle(int cycle);
    super.on_cycle(cycle);
    if (env.in_reset || !traffic) return;
    while (env.request_queue.size() < request_depth)
    void'(env.send_request(
        open_conns[$urandom_range(CONNECTIONS-1)], $urandom_range(LENGTH_MAX, 64), CLASS_ID
    ));
  endfunction

  task body();
    int start;
    for (int conn = 0; conn < CONNECTIONS; conn++) open_checked(conn, CLASS_ID);
    meter.reset();
    traffic = 1;
    start   = env.cycle;
    while (env.cycle - start < RUN_CYCLES) begin
      env.wait_cycles($urandom_range(500, 100));
      apply_checked(CLASS_ID, profiles[(applies+1)%2]);
      applies++;
    end
    traffic = 0;
    harmless_fill = 0;
    drain();
    env.wait_cycles(100);
    meter.latency.print();
    $display("apply latency: %0d applies, %0d feedback events, worst %0d cycles", applies,
             meter.latency.samples, meter.latency.maximum);
    check(applies >= RUN_CYCLES / 1000, $sformatf("only %0d applies", applies));
    check(meter.latency.samples != 0, "no feedback event reached the store probe");
    check(meter.latency.maximum <= LIMIT_CYCLES, $sformatf(
          "feedback latency reaches %0d cycles, above %0d", meter.latency.maximum, LIMIT_CYCLES));
    check(meter.unmatched == 0, $sformatf(
          "%0d store probe pulses matched no accepted feedback record", meter.unmatched));
    check(meter.waiting() == 0, $sformatf(
          "%0d valid feedback events never reached the store probe", meter.waiting()));
    foreach (open_conns[i]) env.check_connection(open_conns[i]);
  endtask
endclass

// Two connections idle past the range of a stored time, last_decrease on
// one and min_start on the other, and feedback follows each idle. Each idle
// ends one range plus a little after the stored time, where a stored time
// compared within its range looks recent although it is not. next_release
// is left out: its stale age of 2^30 ns would take 2^27 cycles once engine
// time follows a step at 8 ns a cycle.
class test_idle_stored_times extends lcc_directed_test;
  localparam int DECREASE_CONN = 70;
  localparam int WINDOW_CONN = 71;
  localparam longint unsigned DECREASE_RANGE_NS = longint'(1) << 24;
  localparam longint unsigned WINDOW_RANGE_NS = longint'(1) << 26;
  localparam int SLOW_RTT_NS = 20000;
  localparam int FAST_RTT_NS = 5000;

  function new(lcc_env env);
    super.new(env);
  endfunction

  task idle_until(longint unsigned target);
    env.jump_time(target - env.engine_time);
    while (env.engine_time < target) env.wait_cycles(64);
    env.wait_cycles(8);
  endtask

  task body();
    longint unsigned decrease_time;
    longint unsigned window_start;
    open_checked(DECREASE_CONN, 0);
    open_checked(WINDOW_CONN, 0);
    // a sample above RTT_TARGET, then a decrease that sets last_decrease
    send_ack(DECREASE_CONN, 0, 0, SLOW_RTT_NS);
    send_ack(DECREASE_CONN, 0, 0, SLOW_RTT_NS);
    decrease_time = env.engine_time;
    // a minimum below RTT_TARGET, which starts its window
    send_ack(WINDOW_CONN, 0, 0, FAST_RTT_NS);
    window_start = env.engine_time;
    env.wait_cycles(40);
    env.check_connection(DECREASE_CONN);
    env.check_connection(WINDOW_CONN);
    // eligible again, although the low 24 bits say 2 us since the decrease
    idle_until(decrease_time + DECREASE_RANGE_NS + 2000);
    send_ack(DECREASE_CONN, 0, 0, SLOW_RTT_NS);
    env.wait_cycles(40);
    env.check_connection(DECREASE_CONN);
    // expired, although the low 16 bits of the units say a few units since
    // the window started; a READ shows min_rtt 0 before the next sample
    idle_until(window_start + WINDOW_RANGE_NS + 5000);
    env.check_connection(WINDOW_CONN);
    send_ack(WINDOW_CONN, 0, 0, FAST_RTT_NS + 3000);
    env.wait_cycles(40);
    env.check_connection(WINDOW_CONN);
    check_exact(DECREASE_CONN);
    check_exact(WINDOW_CONN);
  endtask
endclass

// Traffic on eight connections across a forward step of time_ns of 2^33
// ns, which leaves the low 32 bits of time unchanged. Every grant is
// acknowledged 20 us after its release, above RTT_TARGET. A ninth
// connection takes one grant before the step and stays quiet, and is read
// back after the step, then given a larger sample and read again, so that
// its minimum's window start is judged across the step.
class test_forward_step_traffic extends lcc_system_test;
  localparam int CONNECTIONS = 8;
  localparam int QUIET_CONN = CONNECTIONS;
  localparam longint unsigned STEP_NS = longint'(1) << 33;
  localparam int BEFORE_CYCLES = 12000;
  localparam int AFTER_CYCLES = 20000;
  int grants_after;
  bit stepped;

  function new(lcc_env env);
    super.new(env);
    closed_loop = 0;
    ack_delay_ns = 20000;
    transport.unanswered_limit = 6;
    transport.length_min = 64;
    transport.length_max = 9216;
  endfunction

  virtual function void on_output(lcc_output_record record);
    super.on_output(record);
    if (stepped && record.kind == KIND_GRANT) grants_after++;
  endfunction

  task body();
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      open_checked(conn, 0);
      transport.add(conn, 0, -1);
    end
    open_checked(QUIET_CONN, 0);
    void'(env.send_request(QUIET_CONN, 1000, 0));
    traffic = 1;
    env.wait_cycles(BEFORE_CYCLES);
    env.check_connection(QUIET_CONN);
    env.jump_time(STEP_NS);
    stepped = 1;
    env.wait_cycles(200);
    env.check_connection(QUIET_CONN);
    env.send_feedback(plant.make(13'(QUIET_CONN), 0, FB_TYPE_ACK, 0, 1, 0, env.echo_for_rtt(40000)
                      ));
    env.wait_cycles(200);
    env.check_connection(QUIET_CONN);
    env.wait_cycles(AFTER_CYCLES);
    drain();
    env.wait_cycles(100);
    foreach (open_conns[i]) env.check_connection(open_conns[i]);
    $display("forward step: %0d grants after the step", grants_after);
    check(grants_after > 100, $sformatf("only %0d grants after the step", grants_after));
  endtask
endclass

// Traffic across a backward step of time_ns of 5 us. Engine time holds
// until time_ns passes it again, and TIME_BACKWARD counts every cycle
// in between.
class test_backward_step_traffic extends lcc_system_test;
  localparam int CONNECTIONS = 8;
  localparam longint unsigned STEP_NS = 5000;
  localparam int BEFORE_CYCLES = 4000;
  localparam int AFTER_CYCLES = 12000;

  function new(lcc_env env);
    super.new(env);
    closed_loop = 0;
    transport.unanswered_limit = 6;
    transport.length_min = 64;
    transport.length_max = 9216;
  endfunction

  task body();
    int unsigned backward_before;
    bit [31:0] value;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      open_checked(conn, 0);
      transport.add(conn, 0, -1);
    end
    traffic = 1;
    env.wait_cycles(BEFORE_CYCLES);
    backward_before = env.time_backward_cycles;
    env.force_time(env.clock_vif.time_ns - STEP_NS);
    env.wait_cycles(AFTER_CYCLES);
    drain();
    env.wait_cycles(100);
    foreach (open_conns[i]) env.check_connection(open_conns[i]);
    env.read_counter(COUNT_TIME_BACKWARD, value);
    $display("backward step: TIME_BACKWARD %0d, %0d cycles behind engine time", value,
             env.time_backward_cycles - backward_before);
    check(env.time_backward_cycles - backward_before >= STEP_NS / 3, $sformatf(
          "only %0d cycles behind engine time", env.time_backward_cycles - backward_before));
    check(value == env.time_backward_cycles, $sformatf(
          "TIME_BACKWARD reads %0d, %0d cycles were behind", value, env.time_backward_cycles));
  endtask
endclass

// A close flushes a long queue while requests of the connection keep
// arriving, and the connection is opened again as soon as the close is
// done. Requests whose handshake precedes the OPEN write by more than 16
// cycles must be applied before the open and rejected INACTIVE.
class test_close_flush_reopen extends lcc_directed_test;
  localparam int CONN = 44;
  localparam int CLASS_ID = 2;
  localparam int QUEUED = 20;
  localparam int LATE_LENGTH = 100;
  localparam int OTHER_FIRST = 48;
  localparam int OTHERS = 16;

  int request_cycle[int];
  int granted_cycles[$];
  bit flushing;

  function new(lcc_env env);
    super.new(env);
  endfunction

  virtual function void on_request(lcc_request request);
    if (request.conn == CONN && request.length >= LATE_LENGTH && request.length < LATE_LENGTH + 64)
      request_cycle[request.length] = request.cycle;
  endfunction

  virtual function void on_output(lcc_output_record record);
    super.on_output(record);
    if (record.conn == CONN && record.kind == KIND_GRANT && request_cycle.exists(record.length))
      granted_cycles.push_back(request_cycle[record.length]);
  endfunction

  task body();
    int open_write;
    int stale = 0;
    apply_checked(CLASS_ID, fixed_window(9216));
    open_checked(CONN, CLASS_ID);
    for (int conn = OTHER_FIRST; conn < OTHER_FIRST + OTHERS; conn++) open_checked(conn, 0);
    for (int i = 0; i <= QUEUED; i++) void'(env.send_request(CONN, 9000 - i, CLASS_ID));
    wait_outputs(CONN, KIND_GRANT, 1);
    env.wait_cycles(100);
    flushing = 1;
    fork
      begin
        close_checked(CONN);
        flushing = 0;
      end
      for (int i = 0; flushing && i < 64; i++) begin
        void'(env.send_request(CONN, LATE_LENGTH + i, CLASS_ID));
        env.wait_cycles(2);
      end
      // feedback of other connections at full rate keeps the banks busy
      while (flushing) begin
        while (env.feedback_queue.size() < 4)
        env.send_feedback(env.make_feedback(
                          OTHER_FIRST + $urandom_range(
                              OTHERS - 1
                          ),
                          0,
                          FB_TYPE_ACK,
                          0,
                          1,
                          0,
                          env.echo_for_rtt(
                              5000)
                          ));
        env.wait_cycles(1);
      end
    join
    open_checked(CONN, CLASS_ID);
    open_write = env.scoreboard.entry(CONN).command_cycle;
    env.wait_answered();
    foreach (granted_cycles[i]) if (open_write - granted_cycles[i] > 16) stale++;
    $display("close flush reopen: %0d requests granted after the open, %0d of them %s",
             granted_cycles.size(), stale, "more than 16 cycles before its write");
    check(stale == 0, $sformatf(
          "%0d requests from more than 16 cycles before the OPEN write joined the new connection",
          stale
          ));
    env.check_connection(CONN);
  endtask
endclass

// Connection commands behind earlier requests of their connection that
// have not reached the store. CONN and OTHER share bank 2, and class 1 has
// a window fixed at one largest request, so CONN keeps the requests after a
// grant of the whole window parked and its pending count exact. A READ then
// shows every request taken more than 16 cycles before its write.
class lcc_command_order_test extends lcc_directed_test;
  localparam int CLASS_ID = 1;
  localparam int WINDOW = 9216;
  localparam int CONN = 810;
  localparam int OTHER = 202;
  localparam int CLOSED_CONN = 405;
  localparam int FILL_REQUESTS = 24;
  localparam int OTHER_REQUESTS = 17;
  localparam int CONN_REQUESTS = 3;
  localparam int CONN_LENGTH = 100;
  localparam int OTHER_LENGTH = 200;
  localparam int HOLD_CYCLES = 120;
  localparam int WRITE_DELAY = 40;
  localparam int RELEASE_DELAY = 40;
  localparam int SEND_CYCLES = 2000;
  localparam int ANSWER_CYCLES = 5000;
  localparam int RTT_NS = 5000;

  int other_class = CLASS_ID;
  int last_request_cycle;
  int write_cycle;
  // cycles in which s_axis_txreq_tready was low
  bit intake_full[int];

  function new(lcc_env env);
    super.new(env);
  endfunction

  virtual function void on_cycle(int cycle);
    if (!env.txreq_vif.tready) intake_full[cycle] = 1;
  endfunction

  virtual function void on_request(lcc_request request);
    if (request.conn == CONN && request.length >= CONN_LENGTH && request.length < CONN_LENGTH + 64)
      last_request_cycle = request.cycle;
  endfunction

  // A scoreboard that has lost the design waits here only briefly for the
  // answers it expects, so that a failing run ends in seconds.
  virtual task finish();
    env.ready_mode = READY_ALWAYS;
    env.wait_answered(ANSWER_CYCLES);
    env.finish_checks();
  endtask

  // a grant of the whole window, which parks the requests after it
  task fill_window(int conn, int class_id);
    int granted = count_outputs(conn, KIND_GRANT);
    void'(env.send_request(conn, WINDOW, class_id));
    wait_outputs(conn, KIND_GRANT, granted + 1);
  endtask

  task open_bank(bit open_conn, bit park_conn);
    apply_checked(CLASS_ID, fixed_window(WINDOW));
    open_checked(OTHER, other_class);
    if (open_conn) open_checked(CONN, CLASS_ID);
    if (park_conn) fill_window(CONN, CLASS_ID);
  endtask

  task send_conn_requests(int count);
    for (int i = 0; i < count; i++) void'(env.send_request(CONN, CONN_LENGTH + i, CLASS_ID));
  endtask

  // The INACTIVE rejects of CLOSED_CONN, in bank 1, fill the places that
  // arrival rejects have behind the held output, so that the arrival
  // operations of every bank then wait for an output place. Sixteen
  // requests of OTHER fill the queue of bank 2. The intake holds four
  // requests behind a full bank queue, so the next one of OTHER and those of
  // CONN fill it and stay there, with s_axis_txreq_tready low.
  task queue_behind_held_output();
    env.ready_mode = READY_LOW;
    for (int i = 0; i < FILL_REQUESTS; i++) void'(env.send_request(CLOSED_CONN, 1000, 0));
    env.wait_inputs_sent(SEND_CYCLES);
    env.wait_cycles(HOLD_CYCLES);
    for (int i = 0; i < OTHER_REQUESTS; i++)
      void'(env.send_request(OTHER, OTHER_LENGTH + i, CLASS_ID));
    send_conn_requests(CONN_REQUESTS);
    env.wait_inputs_sent(SEND_CYCLES);
    env.wait_cycles(WRITE_DELAY);
  endtask

  // The command on CONN, with the output let go RELEASE_DELAY cycles after
  // its write, while the command waits for the held requests. A READ also
  // reads CONN_DATA into `record`.
  task held_command(int op, output lcc_conn_record record);
    bit [31:0] status;
    record = new();
    fork
      if (op == CMD_READ) env.read_connection(CONN, record);
      else env.command(CONN, op, CLASS_ID, status);
      begin
        for (int i = 0; i < SEND_CYCLES && !env.scoreboard.command_busy; i++) env.wait_cycles(1);
        env.wait_cycles(RELEASE_DELAY);
        env.ready_mode = READY_ALWAYS;
      end
    join
    check(op == CMD_READ || !status[2], $sformatf("command %0d on conn %0d refused", op, CONN));
    note_write(op);
  endtask

  function void note_write(int op);
    lcc_conn_entry item = env.scoreboard.entry(CONN);
    int gap;
    write_cycle = (op == CMD_READ) ? item.read_cycle : item.command_cycle;
    gap = write_cycle - last_request_cycle;
    $display("%s: last request of conn %0d taken %0d cycles before the write of op %0d", name,
             CONN, gap, op);
    check(gap > COMMAND_WINDOW_CYCLES, $sformatf(
          "case not reached: last request only %0d cycles before the write", gap));
    check(intake_full.exists(write_cycle), "case not reached: intake not full at the write");
  endfunction

  // CONN_DATA against the model, with the pending count named apart
  function void check_read(lcc_conn_record record, int pending);
    $display("%s: READ shows pending %0d, expected %0d", name, record.pending(), pending);
    check(record.pending() == pending, $sformatf(
          "READ of conn %0d shows pending %0d, expected %0d", CONN, record.pending(), pending));
    env.scoreboard.compare_record(CONN, record, env.engine_time);
  endfunction

  // An acknowledgement of the whole window, which lets the parked requests
  // go. It does not wait for requests held at the port.
  function void release_window(int conn);
    env.send_feedback(env.make_feedback(conn, 0, FB_TYPE_ACK, WINDOW, 1, 0, env.echo_for_rtt(RTT_NS)
                      ));
  endfunction

  function int answer_cycle(int conn, int kind, int reason = 0);
    foreach (outputs[i])
    if (outputs[i].conn == conn && outputs[i].kind == kind &&
        (kind != KIND_REJECT || outputs[i].reason == reason))
      return outputs[i].cycle;
    return -1;
  endfunction
endclass

// A READ behind requests of its connection held by a stalled output shows
// every one of them pending.
class test_read_behind_stall extends lcc_command_order_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_conn_record record;
    open_bank(1, 1);
    queue_behind_held_output();
    held_command(CMD_READ, record);
    check_read(record, CONN_REQUESTS);
    release_window(CONN);
    env.wait_answered(ANSWER_CYCLES);
    check(count_outputs(CONN, KIND_GRANT) == CONN_REQUESTS + 1, $sformatf(
          "conn %0d: %0d grants, expected %0d",
          CONN,
          count_outputs(
              CONN, KIND_GRANT
          ),
          CONN_REQUESTS + 1
          ));
    env.check_connection(CONN);
    check_exact(CONN);
  endtask
endclass

// An OPEN of a closed connection behind its requests held by a stalled
// output. They reach the connection before the open, so they are rejected
// INACTIVE and none is granted.
class test_open_behind_stall extends lcc_command_order_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_conn_record record;
    int inactive;
    int granted;
    open_bank(0, 0);
    queue_behind_held_output();
    held_command(CMD_OPEN, record);
    env.wait_answered(ANSWER_CYCLES);
    inactive = count_outputs(CONN, KIND_REJECT, REJECT_INACTIVE);
    granted  = count_outputs(CONN, KIND_GRANT);
    $display("%s: conn %0d has %0d INACTIVE rejects and %0d grants", name, CONN, inactive, granted);
    check(inactive == CONN_REQUESTS, $sformatf(
          "conn %0d: %0d INACTIVE rejects, expected %0d", CONN, inactive, CONN_REQUESTS));
    check(granted == 0, $sformatf(
          "conn %0d: %0d requests from before the OPEN granted", CONN, granted));
    expect_counter(COUNT_TX_INACTIVE, FILL_REQUESTS + CONN_REQUESTS);
    env.check_connection(CONN);
    check_exact(CONN);
  endtask
endclass

// A CLOSE of a connection behind its requests held by a stalled output.
// They reach the connection before the close and are queued behind its full
// window, so the close flushes them CLOSED.
class test_close_behind_stall extends lcc_command_order_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_conn_record record;
    int closed;
    int inactive;
    open_bank(1, 1);
    queue_behind_held_output();
    held_command(CMD_CLOSE, record);
    env.wait_answered(ANSWER_CYCLES);
    closed   = count_outputs(CONN, KIND_REJECT, REJECT_CLOSED);
    inactive = count_outputs(CONN, KIND_REJECT, REJECT_INACTIVE);
    $display("%s: conn %0d has %0d CLOSED and %0d INACTIVE rejects", name, CONN, closed, inactive);
    check(closed == CONN_REQUESTS, $sformatf(
          "conn %0d: %0d CLOSED rejects, expected %0d", CONN, closed, CONN_REQUESTS));
    check(inactive == 0, $sformatf("conn %0d: %0d INACTIVE rejects", CONN, inactive));
    expect_counter(COUNT_TX_CLOSED, CONN_REQUESTS);
    expect_counter(COUNT_TX_INACTIVE, FILL_REQUESTS);
    env.check_connection(CONN);
    check_exact(CONN);
  endtask
endclass

// A READ behind requests of its connection whose arrival operations fall
// behind with the output always ready. OTHER, of class 3, gets feedback in
// nearly every cycle, so its first timer fire waits 64 cycles for that
// feedback, and a request of OTHER waits behind the fire at the head of the
// queue of bank 2. The requests of CONN that follow it wait behind it,
// fifteen in the bank's queue and the last four in the intake, which they
// fill. The request of OTHER is of the
// wrong class, so that it is rejected at arrival and the model of OTHER
// stays small under the stream of feedback.
class test_read_behind_feedback extends lcc_command_order_test;
  localparam int FEEDBACK_CLASS = 3;
  localparam int FIRE_TICKS = 4;
  localparam int BURST = 19;
  // The request of OTHER follows the start of the fire's due tick by this
  // many cycles, so that it reaches the store while the fire waits.
  localparam int FIRE_DELAY = 40;
  localparam int READ_DELAY = 20;

  bit streaming;

  function new(lcc_env env);
    super.new(env);
    other_class = FEEDBACK_CLASS;
  endfunction

  task stream_feedback();
    while (streaming) begin
      while (env.feedback_queue.size() < 4)
      env.send_feedback(env.make_feedback(OTHER, 0, FB_TYPE_ACK, 0, 1, 0, env.echo_for_rtt(RTT_NS)
                        ));
      env.wait_cycles(1);
    end
  endtask

  task body();
    lcc_conn_record record;
    lcc_profile profile = fixed_window(WINDOW);
    longint signed fire_start;
    int rejected;
    profile.rto_min = FIRE_TICKS;
    apply_checked(FEEDBACK_CLASS, profile);
    open_bank(1, 1);
    env.read_connection(OTHER, record);
    env.scoreboard.compare_record(OTHER, record, env.engine_time);
    fire_start = lcc_timer_model::tick_start(record.due(), env.engine_time);
    streaming  = 1;
    fork
      stream_feedback();
      begin
        while (env.engine_time < fire_start) env.wait_cycles(1);
        env.wait_cycles(FIRE_DELAY);
        void'(env.send_request(OTHER, OTHER_LENGTH, CLASS_ID));
        send_conn_requests(BURST);
        while (env.request_queue.size() != 0 || env.txreq_vif.tvalid) env.wait_cycles(1);
        env.wait_cycles(READ_DELAY);
        env.read_connection(CONN, record);
        streaming = 0;
      end
    join
    note_write(CMD_READ);
    rejected = answer_cycle(OTHER, KIND_REJECT, REJECT_CLASS);
    $display("%s: request of conn %0d rejected %0d cycles after the write", name, OTHER,
             rejected - write_cycle);
    check(rejected > write_cycle, $sformatf(
          "case not reached: request of conn %0d rejected %0d cycles before the write",
          OTHER,
          write_cycle - rejected
          ));
    check_read(record, BURST);
    env.wait_inputs_sent(SEND_CYCLES);
    release_window(CONN);
    env.wait_answered(ANSWER_CYCLES);
    check(count_outputs(CONN, KIND_GRANT) == BURST + 1, $sformatf(
          "conn %0d: %0d grants, expected %0d", CONN, count_outputs(CONN, KIND_GRANT), BURST + 1));
    expect_counter(COUNT_TX_CLASS, 1);
    env.check_connection(CONN);
    check_exact(CONN);
  endtask
endclass

// A READ behind a request of its connection that waits for a free node of
// the request pool. POOL_CONN, in bank 3 and class 2, holds every node with
// requests parked behind its full window, so the request of CONN is taken
// and then waits at intake, and requests of OTHER after it stay at the
// port. An acknowledgement of POOL_CONN after the READ's write lets one of
// its requests go, which frees a node.
class test_read_behind_pool extends lcc_command_order_test;
  localparam int POOL_CONN = 607;
  localparam int POOL_CLASS = 2;
  localparam int POOL_PENDING_LIMIT = 2 * NUM_REQ;
  localparam int ACK_DELAY = 8;

  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_conn_record record;
    int waiting;
    open_bank(1, 1);
    apply_checked(POOL_CLASS, fixed_window(WINDOW, POOL_PENDING_LIMIT));
    open_checked(POOL_CONN, POOL_CLASS);
    fill_window(POOL_CONN, POOL_CLASS);
    for (int i = 0; i < NUM_REQ; i++) void'(env.send_request(POOL_CONN, WINDOW, POOL_CLASS));
    send_conn_requests(1);
    for (int i = 0; i < OTHER_REQUESTS; i++)
      void'(env.send_request(OTHER, OTHER_LENGTH + i, CLASS_ID));
    for (int i = 0; i < 4 * NUM_REQ && last_request_cycle == 0; i++) env.wait_cycles(1);
    env.wait_cycles(WRITE_DELAY);
    waiting = env.request_queue.size();
    $display("%s: %0d requests of conn %0d wait at the port", name, waiting, OTHER);
    check(last_request_cycle != 0, "case not reached: the request of CONN was not taken");
    check(waiting > 0, "case not reached: every request after the one of CONN was taken");
    fork
      env.read_connection(CONN, record);
      begin
        for (int i = 0; i < SEND_CYCLES && !env.scoreboard.command_busy; i++) env.wait_cycles(1);
        env.wait_cycles(ACK_DELAY);
        release_window(POOL_CONN);
      end
    join
    note_write(CMD_READ);
    check_read(record, 1);
    close_checked(POOL_CONN);
    release_window(CONN);
    env.wait_answered(ANSWER_CYCLES);
    env.check_connection(CONN);
    check_exact(CONN);
  endtask
endclass

function automatic lcc_base_test lcc_create_order_test(string name, lcc_env env);
  case (name)
    "pending_same_length": begin
      test_pending_same_length item = new(env);
      return item;
    end
    "pending_equal_lengths": begin
      test_pending_equal_lengths item = new(env);
      return item;
    end
    "apply_held_arrivals": begin
      test_apply_held_arrivals item = new(env);
      return item;
    end
    "close_held_arrival": begin
      test_close_held_arrival item = new(env);
      return item;
    end
    "close_arrival_race": begin
      test_close_arrival_race item = new(env);
      return item;
    end
    "random_classes": begin
      test_random_classes item = new(env);
      return item;
    end
    "release_beyond_horizon": begin
      test_release_beyond_horizon item = new(env);
      return item;
    end
    "apply_latency": begin
      test_apply_latency item = new(env);
      return item;
    end
    "idle_stored_times": begin
      test_idle_stored_times item = new(env);
      return item;
    end
    "forward_step_traffic": begin
      test_forward_step_traffic item = new(env);
      return item;
    end
    "backward_step_traffic": begin
      test_backward_step_traffic item = new(env);
      return item;
    end
    "close_flush_reopen": begin
      test_close_flush_reopen item = new(env);
      return item;
    end
    "read_behind_stall": begin
      test_read_behind_stall item = new(env);
      return item;
    end
    "open_behind_stall": begin
      test_open_behind_stall item = new(env);
      return item;
    end
    "close_behind_stall": begin
      test_close_behind_stall item = new(env);
      return item;
    end
    "read_behind_feedback": begin
      test_read_behind_feedback item = new(env);
      return item;
    end
    "read_behind_pool": begin
      test_read_behind_pool item = new(env);
      return item;
    end
    default: return null;
  endcase
endfunction
