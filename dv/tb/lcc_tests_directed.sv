import lcc_tb_pkg::*;

// Directed tests. Each is short and checks its own expectation on top of
// the scoreboard, which checks every answer against the reference model.

class lcc_directed_test extends lcc_base_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task open_checked(int conn, int class_id);
    bit refused;
    env.open_connection(conn, class_id, refused);
    check(!refused, $sformatf("open of conn %0d refused", conn));
  endtask

  task close_checked(int conn);
    bit refused;
    env.close_connection(conn, refused);
    check(!refused, $sformatf("close of conn %0d refused", conn));
  endtask

  task expect_counter(int index, int value);
    bit [31:0] seen;
    env.read_counter(index, seen);
    check(seen == value, $sformatf("counter %0d reads %0d, expected %0d", index, seen, value));
  endtask

  // one feedback event whose RTT sample is `rtt` ns at handshake time;
  // the echo is taken from the time the record is presented, so an
  // immediate handshake gives the exact sample
  task send_ack(int conn, int path, int acked_bytes, int rtt, int fb_type = FB_TYPE_ACK,
                int packets = 1, int ecn = 0);
    lcc_feedback feedback;
    env.wait_inputs_sent();
    feedback = env.make_feedback(conn, path, fb_type, acked_bytes, packets, ecn, 0);
    feedback.echo = 32'(env.clock_vif.time_ns + env.time_step_max - rtt);
    env.send_feedback(feedback);
    env.wait_inputs_sent();
  endtask


  task apply_checked(int class_id, lcc_profile profile);
    bit refused;
    env.wait_apply_idle();
    env.apply_profile(class_id, profile, refused);
    check(!refused, $sformatf("apply of class %0d refused", class_id));
  endtask

  // a profile whose window is fixed at `window` bytes
  function lcc_profile fixed_window(int window, int pending_limit = 64);
    lcc_profile profile = new();
    profile.cwnd_min = 22'(window);
    profile.cwnd_max = 22'(window);
    profile.cwnd_init = 22'(window);
    profile.pending_limit = 12'(pending_limit);
    return profile;
  endfunction

  task wait_outputs(int conn, int kind, int total, int limit = 20000);
    int start = env.cycle;
    while (count_outputs(conn, kind) < total && env.cycle - start < limit) env.wait_cycles(1);
    check(count_outputs(conn, kind) >= total, $sformatf(
          "conn %0d: %0d records of kind %0d, expected %0d",
          conn,
          count_outputs(
              conn, kind
          ),
          kind,
          total
          ));
  endtask

  function void check_exact(int conn);
    check(!env.scoreboard.entry(conn).loose, $sformatf("conn %0d left bit-exact checking", conn));
  endfunction

  virtual task start();
    super.start();
    env.time_step_min = 2;
    env.time_step_max = 2;
    env.scoreboard.exact_paced_release = 1;
  endtask

  // the last grant seen of a connection
  lcc_output_record last_grant[int];
  lcc_output_record outputs[$];

  virtual function void on_output(lcc_output_record record);
    outputs.push_back(record);
    if (record.kind == KIND_GRANT) last_grant[record.conn] = record;
  endfunction

  function int count_outputs(int conn, int kind, int reason = -1);
    int total = 0;
    foreach (outputs[i])
    if (outputs[i].conn == conn && outputs[i].kind == kind &&
        (reason < 0 || outputs[i].reason == reason))
      total++;
    return total;
  endfunction
endclass

// reset values and register access through the top level
class test_reset_values extends lcc_directed_test;
  int reset_conns[] = '{0, 1, 2, 3, NUM_CONN - 4, NUM_CONN - 3, NUM_CONN - 2, NUM_CONN - 1};

  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] value;
    bit [1:0] response;
    bit [31:0] words[PROFILE_WORDS];
    lcc_profile defaults = new();
    lcc_conn_record record;
    env.read_register(REG_ID, value);
    check(value == ID_VALUE, $sformatf("ID reads %h", value));
    env.read_register(REG_CONFIG, value);
    check(value[4:0] == log2_of(NUM_CONN
          ) && value[12:8] == NUM_PATHS && value[16] == MP_EN && value[17] == TRIM_EN &&
              value[28:24] == log2_of(
          NUM_REQ), $sformatf("CONFIG reads %h", value));
    env.read_register(REG_STATUS, value);
    check(value[3:0] == 4'b0001, $sformatf("STATUS reads %h after the sweep", value));
    env.read_register(REG_LEAD, value);
    check(value == LEAD_RESET, $sformatf("LEAD reads %0d", value));
    env.read_register(REG_RTT_HORIZON, value);
    check(value == HORIZON_RESET, $sformatf("RTT_HORIZON reads %0d", value));
    env.read_register(REG_CMD_STATUS, value);
    check(value[2:0] == 0, $sformatf("CMD_STATUS reads %h", value));
    env.read_register(REG_CMD_CTRL, value);
    check(value == 0, $sformatf("CMD_CTRL reads %h", value));

    // profiles: staging and every class's active copy
    defaults.to_words_array(words);
    for (int i = 0; i < PROFILE_WORDS; i++) begin
      env.read_register(REG_STAGING + 12'(4 * i), value);
      check(value == words[i], $sformatf(
            "staging word %0d reads %h, expected %h", i, value, words[i]));
      for (int c = 0; c < NUM_CLASSES; c++) begin
        env.read_register(REG_ACTIVE + 12'(64 * c + 4 * i), value);
        check(value == words[i], $sformatf(
              "class %0d active word %0d reads %h, expected %h", c, i, value, words[i]));
      end
    end
    for (int i = 0; i < NUM_COUNTERS; i++) expect_counter(i, 0);

    // the first and last record of each bank, as the sweep left them
    foreach (reset_conns[i]) begin
      env.read_connection(reset_conns[i], record);
      check(
          record.data[0] == 0 && record.cwnd() == defaults.cwnd_min && record.inflight() == 0 &&
                record.srtt() == 0 && record.pace() == defaults.pace_min &&
                record.next_release() == 0,
          $sformatf("conn %0d after reset reads %s", reset_conns[i], record.sprint()));
      env.scoreboard.compare_record(reset_conns[i], record, env.engine_time);
    end

    // read-write registers keep their field bits and honour strobes
    env.write_register(REG_LEAD, 32'hFFFF_FFFF);
    env.read_register(REG_LEAD, value);
    check(value == 32'h0000_FFFF, $sformatf("LEAD after all ones reads %h", value));
    env.write_register(REG_LEAD, 32'h0000_1234, 4'b0010);
    env.read_register(REG_LEAD, value);
    check(value == 32'h0000_12FF, $sformatf("LEAD after a byte write reads %h", value));
    // address bits 1:0 are ignored
    env.write_register(REG_LEAD + 12'd2, 32'd100);
    env.read_register(REG_LEAD + 12'd1, value);
    check(value == 100, $sformatf("LEAD through unaligned addresses reads %0d", value));
    env.write_register(REG_LEAD, LEAD_RESET);
    env.write_register(REG_STAGING + 12'h8, 32'hFFFF_FFFF);
    env.read_register(REG_STAGING + 12'h8, value);
    check(value == 32'h003F_FFFF, $sformatf("CWND_INIT after all ones reads %h", value));
    env.write_register(REG_STAGING + 12'h8, words[2]);

    // read-only and unlisted addresses
    env.axil.write(REG_ID, 32'h0, response);
    check(response == RESP_OKAY, $sformatf("write to ID answered %0d", response));
    env.read_register(REG_ID, value);
    check(value == ID_VALUE, "ID changed by a write");
    env.axil.read(12'h00C, value, response);
    check(response == RESP_SLVERR && value == 0, $sformatf(
          "unlisted 0x00C read answered %0d data %h", response, value));
    env.axil.write(12'h00C, 32'h1, response);
    check(response == RESP_SLVERR, $sformatf("unlisted 0x00C write answered %0d", response));
    env.axil.read(REG_COUNTER + 12'(4 * NUM_COUNTERS), value, response);
    check(response == RESP_SLVERR, "read past the last counter not answered SLVERR");
  endtask
endclass


// open, read, close and the refused commands
class test_open_close_read extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    bit refused;
    bit [31:0] status;
    lcc_conn_record record;
    lcc_profile defaults = new();
    int expected_refused = 0;
    // a closed connection reads its stored zeros through the class bounds
    env.read_connection(5, record);
    check(
        record.data[0] == 0 && record.cwnd() == defaults.cwnd_min && record.inflight() == 0 &&
              record.srtt() == 0 && record.pace() == defaults.pace_min &&
              record.next_release() == 0,
        $sformatf("closed conn after reset reads %s", record.sprint()));
    env.check_connection(5);
    open_checked(5, 3);
    env.read_connection(5, record);
    check(
        record.active() && record.generation() == 1 && record.class_id() == 3 &&
              record.incarnation() && record.state() == STATE_IDLE && record.cwnd() == 65536 &&
              record.pace() == 328,
        $sformatf("open conn reads %s", record.sprint()));
    env.check_connection(5);

    // refusals by the store
    env.open_connection(5, 3, refused);
    check(refused, "open of an open connection not refused");
    expected_refused++;
    close_checked(5);
    env.close_connection(5, refused);
    check(refused, "close of a closed connection not refused");
    expected_refused++;
    env.check_connection(5);
    open_checked(5, 6);
    env.read_connection(5, record);
    check(record.generation() == 3 && record.class_id() == 6 && !record.incarnation(), $sformatf(
          "reopened conn reads %s", record.sprint()));
    env.check_connection(5);

    // refusals at the write: op 0 and a connection out of range
    env.command(5, CMD_NONE, 0, status);
    check(status[2:0] == 3'b110, $sformatf("op 0 gives CMD_STATUS %h", status));
    expected_refused++;
    if (NUM_CONN < 8192) begin
      env.open_connection(NUM_CONN, 0, refused);
      check(refused, "open out of range not refused");
      env.read_connection(NUM_CONN, record);
      expected_refused += 2;
    end

    // a write while a close is flushing 63 requests only counts
    apply_checked(2, fixed_window(9216));
    open_checked(9, 2);
    for (int i = 0; i < 64; i++) void'(env.send_request(9, 9000 - i, 2));
    wait_outputs(9, KIND_GRANT, 1);
    env.wait_inputs_sent();
    env.wait_cycles(50);
    env.write_register(REG_CMD_CONN, 32'd9);
    env.write_register(REG_CMD_CTRL, CMD_CLOSE);
    env.write_register(REG_CMD_CTRL, CMD_READ);
    expected_refused++;
    env.read_register(REG_CMD_STATUS, status);
    check(!status[2], $sformatf("write while busy changed CMD_STATUS to %h", status));
    do env.read_register(REG_CMD_STATUS, status); while (status[0]);
    check(status[2:0] == 3'b010, $sformatf("close ends with CMD_STATUS %h", status));
    env.scoreboard.command_done(9, CMD_CLOSE, status[2], env.cycle, env.engine_time);
    env.wait_answered();
    check(count_outputs(9, KIND_REJECT, REJECT_CLOSED) == 63, $sformatf(
          "%0d CLOSED rejects, expected 63", count_outputs(9, KIND_REJECT, REJECT_CLOSED)));
    env.check_connection(9);
    expect_counter(COUNT_CMD_REFUSED, expected_refused);
  endtask
endclass

// RANGE, LENGTH, INACTIVE, CLASS and OVERSIZE
class test_reject_intake extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_profile small_min = new();
    small_min.cwnd_min = 4000;
    apply_checked(3, small_min);
    open_checked(1, 0);
    open_checked(2, 3);
    if (NUM_CONN < 8192) void'(env.send_request(NUM_CONN, 100, 0));
    void'(env.send_request(1, 0, 0));
    void'(env.send_request(1, LENGTH_MAX + 1, 0));
    void'(env.send_request(1, 16383, 0));
    void'(env.send_request(7, 100, 0));
    void'(env.send_request(1, 100, 4));
    void'(env.send_request(2, 4001, 3));
    void'(env.send_request(2, 4000, 3));
    void'(env.send_request(1, LENGTH_MAX, 0));
    env.wait_answered();
    if (NUM_CONN < 8192)
      check(count_outputs(NUM_CONN % 8192, KIND_REJECT, REJECT_RANGE) == 1, "no RANGE reject");
    check(count_outputs(1, KIND_REJECT, REJECT_LENGTH) == 3, "LENGTH rejects missing");
    check(count_outputs(7, KIND_REJECT, REJECT_INACTIVE) == 1, "INACTIVE reject missing");
    check(count_outputs(1, KIND_REJECT, REJECT_CLASS) == 1, "CLASS reject missing");
    check(count_outputs(2, KIND_REJECT, REJECT_OVERSIZE) == 1, "OVERSIZE reject missing");
    check(count_outputs(2, KIND_GRANT) == 1 && count_outputs(1, KIND_GRANT) == 1, "grants missing");
    expect_counter(COUNT_TX_RANGE, (NUM_CONN < 8192) ? 1 : 0);
    expect_counter(COUNT_TX_LENGTH, 3);
    expect_counter(COUNT_TX_INACTIVE, 1);
    expect_counter(COUNT_TX_CLASS, 1);
    expect_counter(COUNT_TX_OVERSIZE, 1);
  endtask
endclass

// PENDING on a parked connection, then the queue drains by feedback
class test_reject_pending extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    apply_checked(2, fixed_window(9216, 4));
    open_checked(3, 2);
    void'(env.send_request(3, 9000, 2));
    env.wait_answered();
    for (int i = 0; i < 6; i++) void'(env.send_request(3, 9000 - i, 2));
    env.wait_inputs_sent();
    env.wait_cycles(200);
    check(count_outputs(3, KIND_REJECT, REJECT_PENDING) == 2, $sformatf(
          "%0d PENDING rejects, expected 2", count_outputs(3, KIND_REJECT, REJECT_PENDING)));
    env.check_connection(3);
    for (int i = 0; i < 4; i++) begin
      send_ack(3, 0, 9000 - (i == 0 ? 0 : i - 1), 5000);
      wait_outputs(3, KIND_GRANT, i + 2);
    end
    send_ack(3, 0, 9000 - 3, 5000);
    env.wait_answered();
    env.check_connection(3);
    check_exact(3);
    expect_counter(COUNT_TX_PENDING, 2);
  endtask
endclass

// a parked head longer than a lowered window is rejected WINDOW once
// nothing is in flight
class test_reject_window extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_profile lowered = new();
    apply_checked(1, fixed_window(20000));
    open_checked(4, 1);
    for (int i = 0; i < 4; i++) void'(env.send_request(4, 9000, 1));
    wait_outputs(4, KIND_GRANT, 2);
    env.wait_cycles(100);
    check(count_outputs(4, KIND_GRANT) == 2, "more than two grants in a 20000-byte window");
    lowered.cwnd_min = 4000;
    lowered.cwnd_max = 8000;
    apply_checked(1, lowered);
    send_ack(4, 0, 9000, 5000);
    env.wait_cycles(100);
    check(count_outputs(4, KIND_REJECT) == 0, "reject while bytes are in flight");
    send_ack(4, 0, 9000, 5000);
    env.wait_answered();
    check(count_outputs(4, KIND_REJECT, REJECT_WINDOW) == 2, $sformatf(
          "%0d WINDOW rejects, expected 2", count_outputs(4, KIND_REJECT, REJECT_WINDOW)));
    env.check_connection(4);
    check_exact(4);
    expect_counter(COUNT_TX_WINDOW, 2);
  endtask
endclass

// close flushes the queue with CLOSED in request order
class test_reject_closed extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    apply_checked(2, fixed_window(9216));
    open_checked(6, 2);
    for (int i = 0; i < 5; i++) void'(env.send_request(6, 9000 - 10 * i, 2));
    wait_outputs(6, KIND_GRANT, 1);
    env.wait_cycles(100);
    close_checked(6);
    env.wait_answered();
    check(count_outputs(6, KIND_REJECT, REJECT_CLOSED) == 4, "CLOSED rejects missing");
    for (int i = 0, n = 0; i < outputs.size(); i++) begin
      if (outputs[i].conn == 6 && outputs[i].kind == KIND_REJECT) begin
        check(outputs[i].length == 9000 - 10 * (n + 1), "CLOSED rejects out of request order");
        n++;
      end
    end
    void'(env.send_request(6, 100, 2));
    env.wait_answered();
    check(count_outputs(6, KIND_REJECT, REJECT_INACTIVE) == 1, "request after close not INACTIVE");
    env.check_connection(6);
    expect_counter(COUNT_TX_CLOSED, 4);
  endtask
endclass

// feedback validation checks 1 to 9 on an open connection
class test_fb_validation extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_feedback feedback;
    lcc_profile two_paths = new();
    bit [31:0] value;
    bit [7:0] old_generation;
    two_paths.path_count = (NUM_PATHS >= 2) ? 2 : 1;
    apply_checked(5, two_paths);
    open_checked(10, 5);
    open_checked(11, 5);
    void'(env.send_request(10, 3000, 5));
    env.wait_answered();
    // 1 range, 2 reserved types
    if (NUM_CONN < 8192) send_ack(NUM_CONN, 0, 100, 5000);
    for (int t = 3; t < 8; t++) send_ack(10, 0, 100, 5000, t);
    // 4 future timestamp, 5 at and past the horizon
    send_ack(10, 0, 100, -5);
    env.write_register(REG_RTT_HORIZON, 100000);
    send_ack(10, 0, 100, 100000);
    send_ack(10, 0, 100, 100001);
    send_ack(10, 0, 100, 99999);
    env.write_register(REG_RTT_HORIZON, HORIZON_RESET);
    // 6 inactive, 7 stale generation, 8 path
    send_ack(12, 0, 100, 5000);
    old_generation = env.scoreboard.generation_of(11);
    close_checked(11);
    open_checked(11, 5);
    feedback = env.make_feedback(11, 0, FB_TYPE_ACK, 100, 1, 0, env.echo_for_rtt(5000));
    feedback.generation = old_generation;
    env.send_feedback(feedback);
    env.wait_inputs_sent();
    send_ack(11, two_paths.used_paths(), 100, 5000);
    send_ack(11, 15, 100, 5000);
    // 9 acked above inflight, the RTT sample still counts
    send_ack(10, 0, 5000, 7000);
    env.wait_cycles(40);
    env.read_counter(COUNT_FB_ACKED_CLAMP, value);
    check(value >= 1, "FB_ACKED_CLAMP not counted");
    env.check_connection(10);
    env.check_connection(11);
    check_exact(10);
    expect_counter(COUNT_FB_RANGE, (NUM_CONN < 8192) ? 1 : 0);
    expect_counter(COUNT_FB_TYPE, 5);
    expect_counter(COUNT_FB_TS_FUTURE, 1);
    expect_counter(COUNT_FB_INACTIVE, 1);
    expect_counter(COUNT_FB_GENERATION, 1);
    expect_counter(COUNT_FB_PATH, 2);
    expect_counter(COUNT_FB_TS_OLD, 2);
  endtask
endclass

// echo taken earlier E32 wraps, event after: a valid sample
class test_fb_timestamp_wrap extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  // time_ns starts just below 2^32 before reset, so the one large step of
  // E falls in the sweep, and none follows the open
  virtual task start();
    env.clock_vif.time_ns = 64'hFFFF_C000;
    env.time_step_min = 2;
    env.time_step_max = 2;
    env.scoreboard.exact_paced_release = 1;
    env.run();
    env.reset(reset_cycles);
    env.wait_init_done();
  endtask

  task body();
    lcc_conn_record record;
    open_checked(20, 0);
    void'(env.send_request(20, 2000, 0));
    env.wait_answered();
    env.force_time(64'h1_0000_0800);
    env.wait_cycles(4);
    send_ack(20, 0, 2000, 6000);
    env.wait_cycles(40);
    env.read_connection(20, record);
    check(record.min_rtt() >= 5990 && record.min_rtt() <= 6010, $sformatf(
          "min_rtt %0d across the wrap", record.min_rtt()));
    env.check_connection(20);
    check_exact(20);
    expect_counter(COUNT_FB_TS_FUTURE, 0);
    expect_counter(COUNT_FB_TS_OLD, 0);
  endtask
endclass

// a large forward step of time_ns between open and request
class test_time_forward_step extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    open_checked(19, 0);
    env.force_time(64'hFFFF_F000);
    env.wait_cycles(4);
    open_checked(18, 0);
    void'(env.send_request(18, 2000, 0));
    env.wait_answered(20000);
    check(count_outputs(18, KIND_GRANT) == 1, "no grant after a forward step of 2^32 ns");
    env.check_connection(18);
  endtask
endclass

// zero and sub-floor samples are dropped and counted
class test_rtt_floor extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_conn_record earlier, after;
    open_checked(21, 0);
    void'(env.send_request(21, 3000, 0));
    env.wait_answered();
    send_ack(21, 0, 1000, 4000);
    env.wait_cycles(40);
    env.read_connection(21, earlier);
    send_ack(21, 0, 1000, 0);
    send_ack(21, 0, 1000, 500);
    env.wait_cycles(40);
    env.read_connection(21, after);
    check(after.min_rtt() == earlier.min_rtt() && after.srtt() == earlier.srtt(), $sformatf(
          "floor samples changed the estimator: %s", after.sprint()));
    env.check_connection(21);
    check_exact(21);
    expect_counter(COUNT_RTT_FLOOR, 2);
  endtask
endclass

// a sample above OUTLIER times the minimum leaves srtt
class test_rtt_outlier extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_conn_record earlier, after;
    open_checked(22, 0);
    void'(env.send_request(22, 3000, 0));
    env.wait_answered();
    send_ack(22, 0, 500, 2000);
    env.wait_cycles(40);
    env.read_connection(22, earlier);
    send_ack(22, 0, 500, 17000);
    env.wait_cycles(40);
    env.read_connection(22, after);
    check(after.srtt() == earlier.srtt() && after.min_rtt() == earlier.min_rtt(), $sformatf(
          "outlier changed the estimator: %s", after.sprint()));
    send_ack(22, 0, 500, 15000);
    env.check_connection(22);
    check_exact(22);
    expect_counter(COUNT_RTT_OUTLIER, 1);
  endtask
endclass

// ECN marks below the delay target shrink the window, once per srtt
class test_ecn_decrease extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_conn_record first, second, third;
    open_checked(23, 0);
    for (int i = 0; i < 4; i++) void'(env.send_request(23, 8000, 0));
    env.wait_answered();
    send_ack(23, 0, 1000, 3000);
    send_ack(23, 0, 1000, 3000, FB_TYPE_ECN, 1, 1);
    env.wait_cycles(40);
    env.read_connection(23, first);
    check(first.ecn_fraction() != 0 && first.cwnd() == 65536, $sformatf(
          "first mark: %s", first.sprint()));
    send_ack(23, 0, 1000, 3000, FB_TYPE_ECN, 2, 2);
    env.wait_cycles(40);
    env.read_connection(23, second);
    check(second.cwnd() < first.cwnd(), $sformatf(
          "no decrease below the target: %s", second.sprint()));
    // within one srtt, no second cut
    send_ack(23, 0, 1000, 3000, FB_TYPE_ECN, 2, 2);
    env.wait_cycles(20);
    env.read_connection(23, third);
    check(third.cwnd() == second.cwnd(), $sformatf("second cut within one srtt: %s", third.sprint()
          ));
    env.jump_time(20000);
    env.wait_cycles(4);
    send_ack(23, 0, 1000, 3000, FB_TYPE_ECN, 2, 2);
    env.wait_cycles(40);
    env.read_connection(23, third);
    check(third.cwnd() < second.cwnd(), $sformatf("no cut after one srtt: %s", third.sprint()));
    env.check_connection(23);
    check_exact(23);
  endtask
endclass

// acknowledged bytes of one window add AI_STEP
class test_additive_increase extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_profile profile = new();
    lcc_conn_record record;
    profile.cwnd_init = 20000;
    apply_checked(0, profile);
    open_checked(24, 0);
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < 2; i++) void'(env.send_request(24, 9000, 0));
      env.wait_answered();
      for (int i = 0; i < 2; i++) send_ack(24, 0, 9000, 2000);
      env.wait_cycles(40);
      env.check_connection(24);
    end
    env.read_connection(24, record);
    check(record.cwnd() == 20000 + 4096, $sformatf(
          "cwnd %0d after 36000 acknowledged bytes", record.cwnd()));
    check_exact(24);
  endtask
endclass

// grants of one connection spaced by its pace, bit-exact
class test_pace_spacing extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  bit [31:0] releases[$];

  virtual function void on_output(lcc_output_record record);
    super.on_output(record);
    if (record.conn == 25 && record.kind == KIND_GRANT) releases.push_back(record.release_time);
  endfunction

  task body();
    lcc_conn_record record;
    open_checked(25, 0);
    void'(env.send_request(25, 1000, 0));
    env.wait_answered();
    send_ack(25, 0, 1000, 40000);
    env.wait_cycles(40);
    env.read_connection(25, record);
    check(record.pace() > 328, $sformatf("pace %0d after a 40 us sample", record.pace()));
    releases.delete();
    for (int i = 0; i < 8; i++) void'(env.send_request(25, 9000, 0));
    wait_outputs(25, KIND_GRANT, 8, 60000);
    env.wait_cycles(3000);
    check(releases.size() == 7, $sformatf("%0d grants in a 65536-byte window", releases.size()));
    for (int i = 1; i < releases.size(); i++) begin
      bit [18:0] step = 19'(releases[i] - releases[i-1]);
      bit [18:0] expected = 19'((64'd9000 * record.pace()) >> 16);
      check(step == expected, $sformatf("grant %0d spaced %0d ns, expected %0d", i, step, expected
            ));
    end
    for (int i = 0; i < 7; i++) send_ack(25, 0, 9000, 2000);
    env.wait_answered();
    env.check_connection(25);
    check_exact(25);
  endtask
endclass

// a parked connection is woken by feedback
class test_parked_wake extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_conn_record record;
    apply_checked(1, fixed_window(20000));
    open_checked(26, 1);
    for (int i = 0; i < 3; i++) void'(env.send_request(26, 9000, 1));
    wait_outputs(26, KIND_GRANT, 2);
    env.wait_cycles(200);
    check(count_outputs(26, KIND_GRANT) == 2, "third request granted above the window");
    env.read_connection(26, record);
    check(record.state() == STATE_PARKED, $sformatf("not parked: %s", record.sprint()));
    env.check_connection(26);
    send_ack(26, 0, 9000, 3000);
    env.wait_answered();
    check(count_outputs(26, KIND_GRANT) == 3, "parked request not woken by feedback");
    env.check_connection(26);
    check_exact(26);
  endtask
endclass

// requests arriving back to back on one connection while it releases
class test_back_to_back extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    open_checked(27, 0);
    open_checked(28, 0);
    for (int i = 0; i < 40; i++) begin
      void'(env.send_request(27, 64 + i, 0));
      if (i % 4 == 0) void'(env.send_request(28, 100 + i, 0));
    end
    env.wait_answered();
    for (int i = 0; i < 40; i++) send_ack(27, 0, 64 + i, 3000);
    env.wait_answered();
    env.check_connection(27);
    env.check_connection(28);
    check(count_outputs(27, KIND_GRANT) == 40, "grants missing on the busy connection");
  endtask
endclass

// feedback and grants of one connection in one cycle
class test_fb_grant_same_cycle extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  int same_cycle;
  int last_feedback_cycle = -1;
  bit sweeping;
  int request_cycles[$];
  int feedback_cycles[$];
  int grant_cycles[$];

  virtual function void on_request(lcc_request request);
    if (sweeping && request.conn == 29) request_cycles.push_back(request.cycle);
  endfunction

  virtual function void on_feedback(lcc_feedback feedback);
    if (feedback.conn != 29) return;
    last_feedback_cycle = feedback.cycle;
    if (sweeping) feedback_cycles.push_back(feedback.cycle);
  endfunction

  virtual function void on_output(lcc_output_record record);
    super.on_output(record);
    if (record.conn != 29 || record.kind != KIND_GRANT) return;
    if (record.cycle == last_feedback_cycle) same_cycle++;
    if (sweeping) grant_cycles.push_back(record.cycle);
  endfunction

  task send_ack_now();
    lcc_feedback feedback;
    feedback = env.make_feedback(29, 0, FB_TYPE_ACK, 1000, 1, 0, env.echo_for_rtt(3000));
    env.send_feedback(feedback);
  endtask

  task wait_held_grant(int round);
    lcc_output_record head = new();
    int start = env.cycle;
    bit held = 0;
    while (!held && env.cycle - start < 4000) begin
      env.wait_cycles(1);
      head.unpack(env.txgnt_vif.tdata);
      held = env.txgnt_vif.tvalid && !env.txgnt_vif.tready && head.kind == KIND_GRANT &&
          head.conn == 29;
    end
    check(held, $sformatf("round %0d: no grant waiting on the held output", round));
  endtask

  // The grant waits on the output with tready low. The feedback record is
  // then presented and tready rises only in the cycle that takes it.
  task held_rounds(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int grants = count_outputs(29, KIND_GRANT);
      int earlier = same_cycle;
      int start;
      env.ready_mode = READY_LOW;
      void'(env.send_request(29, 1000, 0));
      wait_held_grant(round);
      env.wait_cycles(round % 4);
      env.ready_mode = READY_WITH_FEEDBACK;
      send_ack_now();
      env.wait_inputs_sent();
      start = env.cycle;
      while (count_outputs(29, KIND_GRANT) == grants && env.cycle - start < 8) env.wait_cycles(1);
      check(count_outputs(29, KIND_GRANT) == grants + 1 && same_cycle == earlier + 1, $sformatf(
            "round %0d: held grant not taken in the feedback cycle", round));
    end
    env.ready_mode = READY_ALWAYS;
  endtask

  // Each round waits for its grant, so every request meets the same
  // release latency, measured first. Feedback is then presented from 40
  // cycles before that grant time to 8 after it and must land at every
  // offset of the last 32 cycles, where it meets the release decision in
  // the store. Feedback may delay the grant, so offsets are counted from
  // the request's handshake.
  task sweep_rounds(int rounds, int offsets);
    int latency;
    int first;
    int after_grant = 0;
    bit hit[int];
    sweeping = 1;
    void'(env.send_request(29, 1000, 0));
    env.wait_answered();
    latency = grant_cycles[0] - request_cycles[0];
    first   = latency > offsets - 8 ? latency - (offsets - 8) : 0;
    request_cycles.delete();
    grant_cycles.delete();
    for (int round = 0; round < rounds; round++) begin
      void'(env.send_request(29, 1000, 0));
      env.wait_inputs_sent();
      env.wait_cycles(first + round % offsets);
      send_ack_now();
      env.wait_answered();
    end
    sweeping = 0;
    check(
        grant_cycles.size() == rounds && feedback_cycles.size() == rounds &&
              request_cycles.size() == rounds,
        $sformatf(
        "sweep: %0d requests, %0d feedback records, %0d grants",
        request_cycles.size(),
        feedback_cycles.size(),
        grant_cycles.size()
        ));
    if (grant_cycles.size() != rounds || request_cycles.size() != rounds ||
        feedback_cycles.size() != rounds)
      return;
    foreach (grant_cycles[i]) begin
      $display("sweep round %0d: feedback %0d cycles and grant %0d cycles after the request", i,
               feedback_cycles[i] - request_cycles[i], grant_cycles[i] - request_cycles[i]);
      hit[feedback_cycles[i]-request_cycles[i]] = 1;
      if (feedback_cycles[i] > grant_cycles[i]) after_grant++;
    end
    $display("sweep: grant %0d cycles after an undisturbed request, feedback after it %0d times",
             latency, after_grant);
    for (int offset = latency - (offsets - 16); offset <= latency; offset++)
      check(hit.exists(offset), $sformatf("sweep: no feedback %0d cycles after its request", offset
            ));
    check(after_grant > 0, "sweep: no feedback after its grant");
  endtask

  task body();
    open_checked(29, 0);
    void'(env.send_request(29, 1000, 0));
    env.wait_answered();
    held_rounds(32);
    env.wait_answered();
    sweep_rounds(96, 48);
    $display("feedback and grant in the same cycle %0d times", same_cycle);
    check(same_cycle >= 32, "held grants did not meet their feedback records");
    env.check_connection(29);
    check_exact(29);
  endtask
endclass

// close with a scheduled node, reopen at once on the other node
class test_close_reopen_stale extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_profile slow = new();
    bit [31:0] value;
    longint unsigned reopen_time;
    slow.pace_min = 32'd6553600;
    slow.pace_max = 32'd6553600;
    apply_checked(4, slow);
    open_checked(30, 4);
    for (int i = 0; i < 3; i++) void'(env.send_request(30, 1000, 4));
    wait_outputs(30, KIND_GRANT, 1);
    env.wait_cycles(50);
    close_checked(30);
    wait_outputs(30, KIND_REJECT, 2);
    open_checked(30, 4);
    reopen_time = env.engine_time;
    void'(env.send_request(30, 1000, 4));
    wait_outputs(30, KIND_GRANT, 2);
    check(last_grant[30].engine_time < reopen_time + 2000,
          "reopened connection delayed by the old node");
    env.read_counter(COUNT_STALE_NODE, value);
    check(value == 0, "stale node counted earlier it is due");
    env.jump_time(200000);
    env.wait_cycles(400);
    env.read_counter(COUNT_STALE_NODE, value);
    check(value == 1, $sformatf("STALE_NODE %0d after the old node came due", value));
    env.wait_answered();
    env.check_connection(30);
  endtask
endclass

// a profile swap lowers the window of open connections
class test_profile_swap extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_profile lowered = new();
    int grants_before;
    open_checked(31, 0);
    open_checked(32, 0);
    for (int i = 0; i < 4; i++) begin
      void'(env.send_request(31, 9000, 0));
      void'(env.send_request(32, 9000, 0));
    end
    env.wait_answered();
    lowered.cwnd_min = 9216;
    lowered.cwnd_max = 40000;
    apply_checked(0, lowered);
    for (int i = 0; i < 2; i++) void'(env.send_request(31, 9000, 0));
    env.wait_cycles(300);
    check(count_outputs(31, KIND_GRANT) == 4, "grant above the lowered window");
    for (int i = 0; i < 4; i++) send_ack(31, 0, 9000, 3000);
    env.wait_answered();
    for (int i = 0; i < 4; i++) send_ack(32, 0, 9000, 3000);
    env.wait_cycles(40);
    env.check_connection(31);
    env.check_connection(32);
  endtask
endclass

// the output held low for long: records intact, release field low bits
class test_long_backpressure extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    open_checked(33, 0);
    open_checked(34, 0);
    env.ready_mode = READY_LOW;
    for (int i = 0; i < 6; i++) begin
      void'(env.send_request(33, 1000 + i, 0));
      void'(env.send_request(34, 2000 + i, 0));
    end
    void'(env.send_request(35, 10, 0));
    env.wait_inputs_sent();
    env.wait_cycles(3000);
    env.jump_time(300000);
    env.wait_cycles(3000);
    env.ready_mode = READY_RANDOM;
    env.ready_percent = 30;
    env.wait_answered();
    check(count_outputs(33, KIND_GRANT) == 6 && count_outputs(34, KIND_GRANT) == 6,
          "grants lost behind the stalled output");
    env.check_connection(33);
    env.check_connection(34);
  endtask
endclass

// Connection commands against earlier requests of their connection that
// still wait in the intake: behind arrival operations stopped by a stalled
// output, for a free node of the request pool, and behind arrival
// operations that feedback on their bank slows down. A request taken more
// than 16 cycles before the CMD_CTRL write must be applied before the
// command, so a READ counts it, an OPEN follows its INACTIVE reject and a
// CLOSE rejects it CLOSED. READs taken while operations of the connection
// are in flight are judged here, and the scoreboard compares each
// connection once it is quiet.
class test_command_intake extends lcc_directed_test;
  localparam int OPEN_CLASS = 1;
  localparam int PACED_CLASS = 2;
  // Connections of bank 2, the paced one of bank 3, and a closed one of
  // bank 1 whose INACTIVE rejects fill the output merge.
  localparam int OTHER_CONN = 178;
  localparam int READ_CONN = 810;
  localparam int OPEN_CONN = 814;
  localparam int CLOSE_CONN = 818;
  localparam int POOL_CONN = 822;
  localparam int FEEDBACK_CONN = 826;
  localparam int STREAM_CONN = 830;
  localparam int IDLE_CONN = 834;
  localparam int PACED_CONN = 827;
  localparam int HOLDING_CONN = 831;
  localparam int FILL_CONN = 405;
  localparam int FILL_REQUESTS = 24;
  localparam int OTHER_REQUESTS = 17;
  localparam int CONN_REQUESTS = 3;
  localparam int FILL_SETTLE = 120;
  localparam int COMMAND_DELAY = 40;
  localparam int STALL_AFTER_WRITE = 40;
  // 100 bytes at this pace are 12,800 ns apart, so the paced connection
  // frees one node in about 6,400 cycles
  localparam int PACE_SLOW = 1 << 23;
  localparam int STREAM_REQUESTS = 400;
  localparam int PACED_CYCLES = 6400;
  localparam int CLIENT_DEPTH = 16;
  // the start bound and 32 cycles for the command's own run and the
  // polling read that sees it done
  localparam int COMMAND_CYCLES = 132;
  localparam int STREAM_LENGTH = 100;

  int request_cycles[int][$];
  // s_axis_txreq_tready by cycle while a stalled case runs
  bit request_ready[int];
  bit watch_ready;

  function new(lcc_env env);
    super.new(env);
  endfunction

  virtual function void on_request(lcc_request request);
    request_cycles[request.conn].push_back(request.cycle);
  endfunction

  virtual function void on_cycle(int cycle);
    if (watch_ready) request_ready[cycle] = env.txreq_vif.tready;
  endfunction

  function bit intake_full(int cycle);
    return request_ready.exists(cycle) && !request_ready[cycle];
  endfunction

  function lcc_profile open_window(int pace, int pending_limit);
    lcc_profile profile = new();
    profile.cwnd_min = 9216;
    profile.cwnd_max = 1048576;
    profile.cwnd_init = 1048576;
    profile.pace_min = 32'(pace);
    profile.pace_max = 32'(pace);
    profile.pending_limit = 12'(pending_limit);
    return profile;
  endfunction

  // the command's write cycle, as the scoreboard took it
  function int write_cycle(int conn, int op);
    lcc_conn_entry item = env.scoreboard.entry(conn);
    return op == CMD_READ ? item.read_cycle : item.command_cycle;
  endfunction

  // requests of the connection taken before the given cycle
  function int taken_before(int conn, int cycle);
    int total = 0;
    foreach (request_cycles[conn][i]) if (request_cycles[conn][i] < cycle) total++;
    return total;
  endfunction

  function int last_taken(int conn);
    return request_cycles[conn][$];
  endfunction

  // The requests of the connection wait in the intake behind sixteen
  // arrival operations of its bank, which wait for the output. The intake
  // holds four requests once a bank queue is full, so with one more request
  // of the bank they fill it, and s_axis_txreq_tready is low at the write.
  task stalled_case(int conn, int op);
    lcc_conn_record record;
    int ready_cycle;
    int gap;
    int inactive;
    int closed;
    watch_ready = 1;
    env.ready_mode = READY_LOW;
    for (int i = 0; i < FILL_REQUESTS; i++) void'(env.send_request(FILL_CONN, 100, OPEN_CLASS));
    env.wait_inputs_sent();
    env.wait_cycles(FILL_SETTLE);
    for (int i = 0; i < OTHER_REQUESTS; i++)
      void'(env.send_request(OTHER_CONN, 100 + i, OPEN_CLASS));
    for (int i = 0; i < CONN_REQUESTS; i++) void'(env.send_request(conn, 120 + i, OPEN_CLASS));
    env.wait_inputs_sent();
    env.wait_cycles(COMMAND_DELAY);
    fork
      case (op)
        CMD_READ: env.read_connection(conn, record);
        CMD_OPEN: open_checked(conn, OPEN_CLASS);
        default:  close_checked(conn);
      endcase
      begin
        env.wait_cycles(COMMAND_DELAY + STALL_AFTER_WRITE);
        ready_cycle = env.cycle;
        env.ready_mode = READY_ALWAYS;
      end
    join
    watch_ready = 0;
    gap = write_cycle(conn, op) - last_taken(conn);
    check(gap > 16 && write_cycle(conn, op) < ready_cycle, $sformatf(
          "command %0d case not reached: request %0d cycles before the write", op, gap));
    check(intake_full(write_cycle(conn, op)), $sformatf(
          "command %0d case not reached: intake not full at the write", op));
    env.wait_answered();
    inactive = count_outputs(conn, KIND_REJECT, REJECT_INACTIVE);
    closed   = count_outputs(conn, KIND_REJECT, REJECT_CLOSED);
    case (op)
      CMD_READ:
      check(record.pending() == CONN_REQUESTS, $sformatf(
            "READ after %0d requests reads pending %0d", CONN_REQUESTS, record.pending()));
      CMD_OPEN:
      check(inactive == CONN_REQUESTS, $sformatf(
            "%0d of %0d requests before the OPEN rejected INACTIVE", inactive, CONN_REQUESTS));
      default:
      check(closed == CONN_REQUESTS, $sformatf(
            "%0d of %0d requests before the CLOSE rejected CLOSED", closed, CONN_REQUESTS));
    endcase
    env.check_connection(conn);
    env.check_connection(OTHER_CONN);
  endtask

  // Every node of the pool is held by requests of the paced connection, so
  // the request of the READ's connection waits for the node that the next
  // paced release frees, some 6,400 cycles on. A request with a node would
  // be granted long before the write.
  task pool_case();
    lcc_conn_record record;
    int written;
    int gap;
    int answered = -1;
    for (int i = 0; i <= NUM_REQ; i++) void'(env.send_request(PACED_CONN, 100, PACED_CLASS));
    env.wait_inputs_sent();
    void'(env.send_request(POOL_CONN, 110, OPEN_CLASS));
    env.wait_inputs_sent();
    env.wait_cycles(COMMAND_DELAY);
    env.read_connection(POOL_CONN, record);
    close_checked(PACED_CONN);
    env.wait_answered();
    foreach (outputs[i]) if (outputs[i].conn == POOL_CONN) answered = outputs[i].cycle;
    written = write_cycle(POOL_CONN, CMD_READ);
    gap = written - last_taken(POOL_CONN);
    check(gap > 16 && answered > written, $sformatf(
          "pool case not reached: request %0d cycles before the write, answered %0d after it",
          gap,
          answered - written
          ));
    check(record.pending() == 1, $sformatf(
          "READ after a request waiting for a node reads pending %0d", record.pending()));
    env.check_connection(POOL_CONN);
    env.check_connection(PACED_CONN);
  endtask

  // A request of the READ's connection and a feedback record of another
  // connection of its bank come in every cycle, so the bank's arrival
  // operations fall behind the requests while the output is always ready.
  // Each request is granted, with no feedback of its own, so inflight and
  // pending count the requests applied before the READ.
  task feedback_case();
    lcc_conn_record record;
    int written;
    int applied;
    int low;
    int high;
    for (int i = 0; i < STREAM_REQUESTS; i++) begin
      env.send_feedback(env.make_feedback(FEEDBACK_CONN, 0, FB_TYPE_ACK, 0, 1, 0, 0));
      void'(env.send_request(STREAM_CONN, STREAM_LENGTH, OPEN_CLASS));
    end
    env.wait_cycles(STREAM_REQUESTS / 2);
    env.read_connection(STREAM_CONN, record);
    written = write_cycle(STREAM_CONN, CMD_READ);
    applied = record.inflight() / STREAM_LENGTH + record.pending();
    low = taken_before(STREAM_CONN, written - 16);
    high = taken_before(STREAM_CONN, written + 17);
    $display("command intake: READ counts %0d of %0d requests, %0d to %0d allowed", applied,
             request_cycles[STREAM_CONN].size(), low, high);
    check(applied >= low && applied <= high, $sformatf(
          "READ counts %0d requests, %0d taken more than 16 cycles before its write, %0d up to 16 after",
          applied,
          low,
          high
          ));
    env.wait_answered();
    env.check_connection(STREAM_CONN);
    env.check_connection(FEEDBACK_CONN);
  endtask

  // +intake_case=read, open, close, pool or stream runs one case alone
  // The connection holds every node of the pool, and a request of its own
  // waits for one. A READ and then a CLOSE wait for that request, which the
  // next paced release of the connection lets in, and both complete.
  task holding_case();
    lcc_conn_record record;
    int written;
    int waited;
    for (int i = 0; i <= NUM_REQ; i++) void'(env.send_request(HOLDING_CONN, 100, PACED_CLASS));
    env.wait_inputs_sent();
    void'(env.send_request(HOLDING_CONN, 110, PACED_CLASS));
    env.wait_inputs_sent();
    env.wait_cycles(COMMAND_DELAY);
    env.read_connection(HOLDING_CONN, record);
    written = write_cycle(HOLDING_CONN, CMD_READ);
    waited  = env.cycle - written;
    check(written - last_taken(HOLDING_CONN) > 16 && waited > PACED_CYCLES / 2, $sformatf(
          "holding case not reached: READ done %0d cycles after its write", waited));
    void'(env.send_request(HOLDING_CONN, 120, PACED_CLASS));
    env.wait_inputs_sent();
    env.wait_cycles(COMMAND_DELAY);
    close_checked(HOLDING_CONN);
    env.wait_answered();
    check(count_outputs(HOLDING_CONN, KIND_REJECT, REJECT_CLOSED) >= NUM_REQ - 2, $sformatf(
          "%0d requests rejected CLOSED", count_outputs(HOLDING_CONN, KIND_REJECT, REJECT_CLOSED)));
    env.check_connection(HOLDING_CONN);
  endtask

  // With the output held, requests of another connection fill its bank's
  // queue and the intake. A READ and a CLOSE of idle connections wait for
  // none of them and finish while the output is still held.
  task idle_case();
    int written;
    env.ready_mode = READY_LOW;
    for (int i = 0; i < FILL_REQUESTS; i++) void'(env.send_request(FILL_CONN, 100, OPEN_CLASS));
    env.wait_inputs_sent();
    env.wait_cycles(FILL_SETTLE);
    for (int i = 0; i < 2 * CLIENT_DEPTH; i++) void'(env.send_request(OTHER_CONN, 100, OPEN_CLASS));
    env.wait_cycles(COMMAND_DELAY);
    env.check_connection(FEEDBACK_CONN);
    written = write_cycle(FEEDBACK_CONN, CMD_READ);
    check(env.cycle - written <= COMMAND_CYCLES, $sformatf(
          "READ of an idle connection done %0d cycles after its write", env.cycle - written));
    close_checked(IDLE_CONN);
    written = write_cycle(IDLE_CONN, CMD_CLOSE);
    check(env.cycle - written <= COMMAND_CYCLES, $sformatf(
          "CLOSE of an idle connection done %0d cycles after its write", env.cycle - written));
    check(env.txreq_vif.tvalid && !env.txreq_vif.tready && env.txgnt_vif.tvalid,
          "idle case not reached: intake not full behind the held output");
    env.ready_mode = READY_ALWAYS;
    env.wait_answered();
    env.check_connection(OTHER_CONN);
  endtask

  task body();
    int opened[] = '{OTHER_CONN, READ_CONN, CLOSE_CONN, POOL_CONN, FEEDBACK_CONN};
    string only = "";
    void'($value$plusargs("intake_case=%s", only));
    apply_checked(OPEN_CLASS, open_window(0, 4095));
    apply_checked(PACED_CLASS, open_window(PACE_SLOW, 4095));
    foreach (opened[i]) open_checked(opened[i], OPEN_CLASS);
    open_checked(STREAM_CONN, OPEN_CLASS);
    open_checked(IDLE_CONN, OPEN_CLASS);
    open_checked(PACED_CONN, PACED_CLASS);
    open_checked(HOLDING_CONN, PACED_CLASS);
    if (only == "" || only == "read") stalled_case(READ_CONN, CMD_READ);
    if (only == "" || only == "open") stalled_case(OPEN_CONN, CMD_OPEN);
    if (only == "" || only == "close") stalled_case(CLOSE_CONN, CMD_CLOSE);
    if (only == "" || only == "pool") pool_case();
    if (only == "" || only == "stream") feedback_case();
    if (only == "" || only == "holding") holding_case();
    if (only == "" || only == "idle") idle_case();
  endtask
endclass

// transfers in the first accepted cycle after reset, and reset mid-traffic
class test_reset_traffic extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  int first_request_cycle = -1;

  virtual function void on_request(lcc_request request);
    if (first_request_cycle < 0) first_request_cycle = request.cycle;
  endfunction

  // no sweep wait: the first transfers are presented during the sweep
  virtual task start();
    env.clock_vif.time_ns = 64'd1000;
    env.time_step_min = 2;
    env.time_step_max = 2;
    env.run();
    env.reset(reset_cycles);
  endtask

  task body();
    bit [31:0] status;
    bit [1:0] response;
    int first_ready = -1;
    int done_cycle = -1;
    int last_zero_cycle = -1;
    lcc_conn_record record;
    // the AXI4-Lite port answers from the first cycle, commands are refused
    env.axil.write(REG_CMD_CTRL, CMD_READ, response);
    env.read_register(REG_CMD_STATUS, status);
    check(status[2], "command during the sweep not refused");
    void'(env.send_request(0, 100, 0));
    env.send_feedback(env.make_feedback(0, 0, FB_TYPE_ACK, 0, 0, 0, 0));
    fork
      begin
        while (first_ready < 0) begin
          @(posedge env.clock_vif.sample);
          if (env.txreq_vif.tready === 1'b1) first_ready = env.cycle + 1;
        end
      end
      begin
        do begin
          env.axil.read(REG_STATUS, status, response);
          if (!status[0]) last_zero_cycle = env.cycle;
        end while (!status[0]);
        done_cycle = env.cycle;
        env.scoreboard.init_done = 1;
      end
    join
    env.wait_answered();
    check(first_ready >= 0 && first_ready <= done_cycle + 2, $sformatf(
          "tready first high in cycle %0d, init_done read in %0d", first_ready, done_cycle));
    check(first_ready > last_zero_cycle, $sformatf(
          "tready high in cycle %0d, init_done read 0 in %0d", first_ready, last_zero_cycle));
    check(first_request_cycle == first_ready, $sformatf(
          "request taken in cycle %0d, tready first high in %0d", first_request_cycle, first_ready
          ));
    check(count_outputs(0, KIND_REJECT, REJECT_INACTIVE) == 1, "first request not answered");
    // reset in the middle of traffic
    open_checked(40, 0);
    for (int i = 0; i < 30; i++) void'(env.send_request(40, 500, 0));
    env.ready_mode = READY_RANDOM;
    env.ready_percent = 50;
    env.wait_cycles(20);
    env.reset(reset_cycles);
    outputs.delete();
    env.wait_init_done();
    env.ready_mode = READY_ALWAYS;
    env.read_connection(40, record);
    check(!record.active() && record.generation() == 0, "connection survived reset");
    env.scoreboard.compare_record(40, record, env.engine_time);
    for (int conn = 0; conn < 4; conn++) env.check_connection(conn);
    open_checked(40, 0);
    for (int i = 0; i < 5; i++) void'(env.send_request(40, 500, 0));
    env.wait_answered();
    check(count_outputs(40, KIND_GRANT) == 5, "traffic after reset");
    env.check_connection(40);
  endtask
endclass

// with TRIM_EN = 0 a NACK is dropped by check 3
class test_trim_disabled extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    open_checked(41, 0);
    void'(env.send_request(41, 3000, 0));
    env.wait_answered();
    send_ack(41, 0, 3000, 0, FB_TYPE_NACK);
    env.wait_cycles(40);
    env.check_connection(41);
    check_exact(41);
    expect_counter(COUNT_FB_TRIM_DISABLED, TRIM_EN ? 0 : 1);
  endtask
endclass

// NACK and the path scores: trims recycle a slot to a new epoch
class test_trim_recycle extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_profile one_path = new();
    one_path.path_count = 1;
    apply_checked(7, one_path);
    open_checked(42, 7);
    for (int i = 0; i < 4; i++) begin
      void'(env.send_request(42, 2000, 7));
      env.wait_answered();
      check(last_grant[42].entropy == lcc_ref_model::entropy(42, 0, i), $sformatf(
            "grant %0d entropy %h, expected epoch %0d", i, last_grant[42].entropy, i));
      for (int k = 0; k < 3; k++) send_ack(42, 0, (k == 0) ? 2000 : 0, 0, FB_TYPE_NACK);
      env.wait_cycles(20);
    end
    env.check_connection(42);
    check_exact(42);
  endtask
endclass

// refused applies, the apply_refused bit and a counter cleared by a write
class test_apply_refused extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    lcc_profile profile;
    bit [31:0] status;
    bit refused;

    // invalid staging profiles
    env.wait_apply_idle();
    profile = new();
    profile.rto_min = 0;
    env.apply_profile(1, profile, refused);
    check(refused, "apply with RTO_MIN 0 not refused");
    profile = new();
    profile.outlier = 1;
    env.apply_profile(2, profile, refused);
    check(refused, "apply with OUTLIER 1 not refused");
    expect_counter(COUNT_APPLY_REFUSED, 2);

    // an accepted apply clears the bit, and the next one within its drain is refused
    profile = new();
    apply_checked(3, profile);
    env.write_register(REG_APPLY, 32'd4);
    env.read_register(REG_STATUS, status);
    check(status[3], "apply during the drain of the previous apply not refused");
    expect_counter(COUNT_APPLY_REFUSED, 3);

    // any write clears a counter
    env.clear_counter(COUNT_APPLY_REFUSED);
    expect_counter(COUNT_APPLY_REFUSED, 0);
    env.wait_apply_idle();
    apply_checked(5, profile);
    expect_counter(COUNT_APPLY_REFUSED, 0);
  endtask
endclass

// Feedback accepted in every cycle for two scrub passes keeps one
// connection in flight, so its SCRUB never finds it idle and is dropped.
class test_scrub_busy extends lcc_directed_test;
  localparam int CONN = 40;

  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] skipped;
    int start;
    open_checked(CONN, 0);
    void'(env.send_request(CONN, 3000, 0));
    env.wait_answered();
    send_ack(CONN, 0, 3000, 4000);

    // feedback back to back, made a few at a time so that each echo is fresh
    env.feedback_gap_percent = 0;
    start = env.cycle;
    while (env.cycle - start < 2 * 16 * NUM_CONN) begin
      if (env.feedback_queue.size() < 4)
        env.send_feedback(env.make_feedback(CONN, 0, FB_TYPE_ACK, 0, 1, 0, env.echo_for_rtt(4000)));
      else env.wait_cycles(1);
    end
    env.wait_inputs_sent();

    env.read_counter(COUNT_SCRUB_SKIPPED, skipped);
    check(skipped >= 1, "no SCRUB dropped while feedback kept its connection in flight");
    env.check_connection(CONN);
    check_exact(CONN);
  endtask
endclass

// A window of a few bytes and an RTT sample of 400 us put srtt / cwnd above
// 65,536 ns a byte, so the pace before its bounds passes 2^32 - 1 and
// saturates there. The stored pace is then PACE_MAX, the reset value first
// and then 2^32 - 1.
class test_pace_ceiling extends lcc_directed_test;
  localparam int CONN = 26;
  localparam int CLASS_ID = 2;
  localparam int WINDOW = 4;
  localparam int RTT_NS = 400000;

  function new(lcc_env env);
    super.new(env);
  endfunction

  task one_sample(bit [31:0] pace_max);
    lcc_conn_record record;
    void'(env.send_request(CONN, WINDOW, CLASS_ID));
    wait_outputs(CONN, KIND_GRANT, count_outputs(CONN, KIND_GRANT) + 1);
    send_ack(CONN, 0, WINDOW, RTT_NS);
    env.wait_cycles(40);
    env.read_connection(CONN, record);
    $display("pace ceiling: srtt %0d ns, cwnd %0d, pace %0d, PACE_MAX %0d", record.srtt() >> 4,
             record.cwnd(), record.pace(), pace_max);
    check(record.srtt() >> 4 == RTT_NS && record.pace() == pace_max, $sformatf(
          "srtt %0d ns and pace %0d after a %0d ns sample on a %0d-byte window, expected pace %0d",
          record.srtt() >> 4,
          record.pace(),
          RTT_NS,
          WINDOW,
          pace_max
          ));
    env.check_connection(CONN);
  endtask

  task body();
    lcc_profile profile = fixed_window(WINDOW);
    apply_checked(CLASS_ID, profile);
    open_checked(CONN, CLASS_ID);
    one_sample(profile.pace_max);
    profile = profile.copy();
    profile.pace_max = 32'hFFFF_FFFF;
    apply_checked(CLASS_ID, profile);
    one_sample(profile.pace_max);
    check_exact(CONN);
  endtask
endclass

// the reciprocal recipe against double precision over every window value
class test_reciprocal_bound extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    real worst = 0.0;
    int  worst_cwnd = 0;
    for (int c = 1; c < (1 << CWND_WIDTH); c++) begin
      real error_value = lcc_ref_model::reciprocal_error(22'(c));
      if (error_value > worst) begin
        worst = error_value;
        worst_cwnd = c;
      end
    end
    $display("reciprocal: worst relative error %g at cwnd %0d", worst, worst_cwnd);
    check(worst < 2.0 ** -12, "reciprocal recipe above 2^-12");
  endtask
endclass

// Random traffic over 64 connections with the scoreboard on: random gaps,
// random output backpressure, malformed feedback of every validator reason
// and a profile apply half way.
class test_random extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  localparam int CONNS = 64;
  localparam int REQUESTS = 3000;
  localparam int STALE_CONNS = 8;

  typedef enum int {
    BAD_RANGE,
    BAD_TYPE,
    BAD_TRIM_DISABLED,
    BAD_TS_FUTURE,
    BAD_TS_OLD,
    BAD_INACTIVE,
    BAD_GENERATION,
    BAD_PATH,
    BAD_ACKED_CLAMP,
    BAD_RTT_FLOOR,
    BAD_RTT_OUTLIER,
    BAD_KINDS
  } bad_kind_e;

  // acknowledgements waiting for their return time
  lcc_feedback waiting        [        $];
  int          due_cycle      [        $];
  int          bad_sent       [BAD_KINDS];
  int          feedback_total;
  bit          sending;

  function int class_of(int conn);
    return conn % 4;
  endfunction

  function int used_paths(int conn);
    return env.scoreboard.active_profile[class_of(conn)].used_paths();
  endfunction

  // slot of a granted entropy, by search over the slots and epochs
  function int slot_of(int conn, bit [15:0] entropy);
    for (int i = 0; i < NUM_PATHS; i++)
    for (int epoch = 0; epoch < 16; epoch++)
    if (lcc_ref_model::entropy(conn, i, epoch) == entropy) return i;
    return 0;
  endfunction

  function void schedule(lcc_feedback feedback, int delay);
    waiting.push_back(feedback);
    due_cycle.push_back(env.cycle + delay);
  endfunction

  function lcc_feedback malformed(bad_kind_e kind);
    int conn = $urandom_range(CONNS - 1);
    lcc_feedback feedback = env.make_feedback(
        conn, 0, FB_TYPE_ACK, 0, 1, 0, env.echo_for_rtt(3000)
    );
    case (kind)
      BAD_RANGE: feedback.conn = 13'(NUM_CONN + $urandom_range(8191 - NUM_CONN));
      BAD_TYPE: feedback.fb_type = 3'($urandom_range(7, 3));
      BAD_TRIM_DISABLED: feedback.fb_type = FB_TYPE_NACK;
      BAD_TS_FUTURE: feedback.echo = 32'(env.engine_time + 1000 + $urandom_range(100000));
      BAD_TS_OLD: feedback.echo = env.echo_for_rtt(HORIZON_RESET + 1000 + $urandom_range(100000));
      BAD_INACTIVE: begin
        feedback.conn = 13'(CONNS + $urandom_range(63));
        feedback.generation = 0;
      end
      BAD_GENERATION: begin
        feedback.conn = 13'($urandom_range(STALE_CONNS - 1));
        feedback.generation = env.scoreboard.generation_of(feedback.conn) -
            8'($urandom_range(2, 1));
      end
      BAD_PATH: feedback.path = 4'($urandom_range(15, used_paths(feedback.conn)));
      BAD_ACKED_CLAMP: feedback.acked_bytes = 20'(1000000 + $urandom_range(40000));
      BAD_RTT_FLOOR: feedback.echo = env.echo_for_rtt($urandom_range(999));
      default: feedback.echo = env.echo_for_rtt(400000 + $urandom_range(90000));
    endcase
    return feedback;
  endfunction

  function bad_kind_e pick_bad();
    bad_kind_e kind;
    do
    kind = bad_kind_e'($urandom_range(BAD_KINDS - 1));
    while ((kind == BAD_RANGE && NUM_CONN == 8192) || (kind == BAD_TRIM_DISABLED && TRIM_EN) ||
           (kind == BAD_PATH && NUM_PATHS >= 16));
    return kind;
  endfunction

  // each grant is acknowledged after a random round trip
  virtual function void on_output(lcc_output_record record);
    lcc_feedback feedback;
    int roll = $urandom_range(99);
    int fb_type = FB_TYPE_ACK;
    int packets = 1 + $urandom_range(3);
    int ecn = 0;
    int rtt = 2000 + $urandom_range(10000);
    super.on_output(record);
    if (record.kind != KIND_GRANT) return;
    if (roll < 10) begin
      fb_type = FB_TYPE_ECN;
      ecn = $urandom_range(packets);
    end else if (roll < 15 && TRIM_EN) begin
      fb_type = FB_TYPE_NACK;
    end else if (roll < 20) begin
      ecn = 1 + $urandom_range(packets - 1);
    end
    feedback = env.make_feedback(
        record.conn,
        slot_of(
            record.conn, record.entropy
        ),
        fb_type,
        record.length,
        packets,
        ecn,
        32'(env.engine_time)
    );
    schedule(feedback, rtt / 2 + $urandom_range(20));
    if ($urandom_range(99) < 5) begin
      bad_kind_e kind = pick_bad();
      bad_sent[kind]++;
      schedule(malformed(kind), $urandom_range(200));
    end
  endfunction

  // release the acknowledgements that are due, echo kept from the grant
  virtual function void on_cycle(int cycle);
    for (int i = 0; i < waiting.size();) begin
      if (due_cycle[i] <= cycle) begin
        env.send_feedback(waiting[i]);
        feedback_total++;
        waiting.delete(i);
        due_cycle.delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  task open_all();
    bit refused;
    for (int conn = 0; conn < CONNS; conn++) open_checked(conn, class_of(conn));
    // older generations for check 7
    for (int conn = 0; conn < STALE_CONNS; conn++) begin
      close_checked(conn);
      open_checked(conn, class_of(conn));
    end
  endtask

  task random_requests(int total);
    for (int sent = 0; sent < total;) begin
      if (env.request_queue.size() < 4) begin
        int conn = $urandom_range(CONNS - 1);
        int length = 64 + $urandom_range(LENGTH_MAX - 64);
        int class_id = class_of(conn);
        int roll = $urandom_range(199);
        if (sent % 500 == 0) begin
          $display("random: %0d requests sent by cycle %0d, %0d grants", sent, env.cycle,
                   env.scoreboard.grants);
          env.request_gap_percent  = $urandom_range(60);
          env.feedback_gap_percent = $urandom_range(60);
          if ($urandom_range(2) == 0) begin
            env.ready_mode = READY_ALWAYS;
          end else begin
            env.ready_mode = READY_RANDOM;
            env.ready_percent = 20 + $urandom_range(80);
          end
        end
        if (roll == 0) length = 0;
        else if (roll == 1) class_id = (class_id + 1) % NUM_CLASSES;
        else if (roll == 2) conn = CONNS + $urandom_range(63);
        void'(env.send_request(conn, length, class_id));
        sent++;
      end
      env.wait_cycles(1);
    end
  endtask

  task body();
    lcc_profile changed = new();
    int start;
    open_all();
    random_requests(REQUESTS / 2);
    changed.cwnd_max = 131072;
    changed.rtt_target = 8000;
    changed.ai_step = 2048;
    changed.path_count = (NUM_PATHS >= 4) ? 4 : NUM_PATHS;
    changed.pending_limit = 32;
    changed.score_init = 6;
    changed.pace_max = 3276800;
    apply_checked(1, changed);
    random_requests(REQUESTS - REQUESTS / 2);
    // drain: every request answered and every acknowledgement returned
    env.ready_mode = READY_ALWAYS;
    start = env.cycle;
    while ((env.scoreboard.outstanding() != 0 || waiting.size() != 0 ||
            env.request_queue.size() != 0 || env.feedback_queue.size() != 0) &&
           env.cycle - start < 400000) begin
      env.wait_cycles(16);
      // Acknowledgements on slots that the apply took from class 1 are
      // dropped by check 8, so their bytes stay in flight. Return them.
      if (waiting.size() == 0 && env.feedback_queue.size() == 0 &&
          env.cycle - env.last_progress_cycle > 2000)
        for (int conn = 0; conn < CONNS; conn++)
        env.send_feedback(env.make_feedback(
                          conn, 0, FB_TYPE_ACK, 1000000, 1, 0, env.echo_for_rtt(4000)));
    end
    check(waiting.size() == 0 && env.scoreboard.outstanding() == 0, $sformatf(
          "not drained: %0d requests unanswered, %0d acknowledgements waiting",
          env.scoreboard.outstanding(),
          waiting.size()
          ));
    env.wait_cycles(100);
    for (int conn = 0; conn < CONNS; conn++) env.check_connection(conn);
    for (int conn = 0; conn < CONNS; conn++) check_exact(conn);
    for (int kind = 0; kind < BAD_KINDS; kind++)
      $display("malformed kind %0d: %0d records", kind, bad_sent[kind]);
    $display("random: %0d requests, %0d feedback records, %0d grants, %0d rejects", REQUESTS,
             feedback_total, env.scoreboard.grants, env.scoreboard.rejects);
    check(env.scoreboard.grants > REQUESTS / 2, "too few grants");
  endtask
endclass

// Reset in the middle of full traffic on connections that the random test
// after it never uses, so that any record of theirs seen after the reset
// comes from before it. Odd connections get no acknowledgement, so that
// their timers fire, time out and probe.
class test_reset_mid_traffic extends test_random;
  function new(lcc_env env);
    super.new(env);
  endfunction

  localparam int OLD_FIRST = 256;
  localparam int OLD_CONNS = 32;
  localparam int OLD_CLASS = 5;
  localparam int APPLY_CLASS = 6;
  localparam int OLD_PROBES = 8;

  bit               after_reset;
  bit               feeding;
  bit               inject_stale;
  int               probes_before;
  int               grants_before;
  lcc_output_record stale_grant;

  function bit old_conn(int conn);
    return conn >= OLD_FIRST && conn < OLD_FIRST + OLD_CONNS;
  endfunction

  virtual function void on_output(lcc_output_record record);
    if (after_reset) begin
      if (old_conn(record.conn)) error($sformatf("record after reset: %s", record.sprint()));
    end else begin
      if (record.kind == KIND_PROBE) probes_before++;
      if (record.kind == KIND_GRANT) begin
        grants_before++;
        stale_grant = record;
        // blackholed
        if (old_conn(record.conn) && record.conn % 2 == 1) return;
      end
    end
    super.on_output(record);
  endfunction

  task old_requests();
    while (feeding) begin
      if (env.request_queue.size() < 4)
        void'(env.send_request(OLD_FIRST + $urandom_range(OLD_CONNS - 1),
                               64 + $urandom_range(LENGTH_MAX - 64), OLD_CLASS));
      env.wait_cycles(1);
    end
  endtask

  task body();
    bit [31:0] status;
    bit [31:0] words[PROFILE_WORDS];
    int start;
    lcc_conn_record record;
    lcc_profile timed = new();
    lcc_profile changed = new();
    inject_stale = $test$plusargs("inject_stale");
    // traffic with short timers
    timed.rto_min = 4;
    timed.rto_multiple = 1;
    apply_checked(OLD_CLASS, timed);
    for (int conn = OLD_FIRST; conn < OLD_FIRST + OLD_CONNS; conn++)
      open_checked(conn, OLD_CLASS);
    env.ready_mode = READY_RANDOM;
    env.ready_percent = 60;
    env.request_gap_percent = 10;
    env.feedback_gap_percent = 10;
    feeding = 1'b1;
    fork
      old_requests();
    join_none
    start = env.cycle;
    while (probes_before < OLD_PROBES && env.cycle - start < 40000) env.wait_cycles(16);
    // an apply and a close behind a full pending queue, both in flight
    changed.cwnd_init = 32768;
    changed.to_words_array(words);
    for (int i = 0; i < PROFILE_WORDS; i++)
      env.write_register(REG_STAGING + 12'(4 * i), words[i]);
    env.write_register(REG_APPLY, APPLY_CLASS);
    env.write_register(REG_CMD_CONN, OLD_FIRST + 1);
    env.write_register(REG_CMD_CTRL, CMD_CLOSE);
    env.read_register(REG_STATUS, status);
    check(status[1], "no command in flight at the reset");
    check(status[2], "no apply in flight at the reset");
    check(env.scoreboard.outstanding() != 0, "no request in flight at the reset");
    check(waiting.size() != 0 || env.feedback_queue.size() != 0,
          "no feedback in flight at the reset");
    check(probes_before >= OLD_PROBES, "too few probes before the reset");
    $display("reset at cycle %0d: %0d grants and %0d probes before, %0d requests unanswered",
             env.cycle, grants_before, probes_before, env.scoreboard.outstanding());
    feeding = 1'b0;
    // The reset starts at a clock edge, so that the inputs drop with rst at
    // the next falling edge and not a cycle before it.
    env.wait_cycles(1);
    env.reset(reset_cycles);
    waiting.delete();
    due_cycle.delete();
    after_reset = 1'b1;
    env.scoreboard.grants  = 0;
    env.scoreboard.rejects = 0;
    env.wait_init_done();
    env.read_connection(OLD_FIRST + 1, record);
    check(!record.active() && record.generation() == 0, "connection survived the reset");
    // a grant from before the reset, given to the scoreboard, must be flagged
    if (inject_stale) begin
      env.scoreboard.output_record(stale_grant);
      // the expected-error run passes only on a failing exit status
      if (env.scoreboard.errors != 0) $fatal(1, "scoreboard flagged the stale grant");
      return;
    end
    super.body();
  endtask
endclass

// The store's window probe follows each accepted feedback record within
// 12 cycles, in order, at a moderate load.
class test_latency_probe extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  localparam int CONNS = 16;
  localparam int LIMIT_CYCLES = 12;

  // handshake cycle of each outstanding record by its sequence number
  int          handshake_cycle[int];
  int unsigned accepted;
  int unsigned finals;
  int          worst;
  int          latency_count        [LIMIT_CYCLES+2];

  virtual function void on_feedback(lcc_feedback feedback);
    handshake_cycle[accepted%65536] = feedback.cycle;
    accepted++;
  endfunction

  // Records of different connections may become final out of order.
  virtual function void on_window_final(int cycle, bit [15:0] fb_sequence);
    int latency;
    if (!handshake_cycle.exists(fb_sequence)) begin
      error($sformatf("window final for sequence %0d, which is not outstanding", fb_sequence));
      return;
    end
    latency = cycle - handshake_cycle[fb_sequence];
    handshake_cycle.delete(fb_sequence);
    finals++;
    if (latency > worst) worst = latency;
    latency_count[(latency>LIMIT_CYCLES)?LIMIT_CYCLES+1 : latency]++;
    if (latency > LIMIT_CYCLES)
      error($sformatf("feedback %0d final %0d cycles after its handshake", fb_sequence, latency));
  endfunction

  virtual function void on_cycle(int cycle);
    int late[$];
    foreach (handshake_cycle[sequence_number])
    if (cycle - handshake_cycle[sequence_number] > LIMIT_CYCLES + 20)
      late.push_back(sequence_number);
    foreach (late[i]) begin
      error($sformatf("feedback %0d never became final", late[i]));
      handshake_cycle.delete(late[i]);
    end
  endfunction

  task compare_clamps(string when);
    bit [31:0] value;
    env.wait_cycles(40);
    env.read_counter(COUNT_FB_ACKED_CLAMP, value);
    $display("latency probe: FB_ACKED_CLAMP %0d %s", value, when);
    env.scoreboard.compare_counter(COUNT_FB_ACKED_CLAMP, value);
  endtask

  task body();
    for (int conn = 0; conn < CONNS; conn++) open_checked(conn, 0);
    env.request_gap_percent  = 60;
    env.feedback_gap_percent = 50;
    for (int round = 0; round < 200; round++) begin
      for (int i = 0; i < 4; i++) begin
        int conn = $urandom_range(CONNS - 1);
        int path = $urandom_range(NUM_PATHS - 1);
        void'(env.send_request(conn, 64 + $urandom_range(2000), 0));
        env.send_feedback(env.make_feedback(
                          conn,
                          path,
                          ($urandom_range(
                              9
                          ) == 0) ? FB_TYPE_ECN : FB_TYPE_ACK,
                          $urandom_range(
                              1500
                          ),
                          1,
                          0,
                          env.echo_for_rtt(
                              3000 + $urandom_range(5000))
                          ));
      end
      env.wait_cycles(8 + $urandom_range(8));
    end
    env.wait_inputs_sent();
    compare_clamps("after the random phase");
    // runs of one connection's records back to back, then two alternating
    env.feedback_gap_percent = 0;
    for (int i = 0; i < 128; i++)
      env.send_feedback(env.make_feedback(
                        (i < 64) ? 0 : (i % 2), 0, FB_TYPE_ACK, 100, 1, 0, env.echo_for_rtt(4000)));
    env.wait_inputs_sent();
    compare_clamps("after the runs");
    env.wait_cycles(LIMIT_CYCLES + 40);
    $display("latency probe: %0d records accepted, %0d finals, worst %0d cycles", accepted, finals,
             worst);
    foreach (latency_count[i])
      if (latency_count[i] != 0) $display("  %0d cycles: %0d", i, latency_count[i]);
    check(accepted == 928 && finals == accepted, $sformatf(
          "%0d records accepted and %0d finals", accepted, finals));
    // return every byte in flight so that the parked requests drain
    for (int pass = 0; pass < 50 && env.scoreboard.outstanding() != 0; pass++) begin
      for (int conn = 0; conn < CONNS; conn++)
      env.send_feedback(env.make_feedback(
                        conn, 0, FB_TYPE_ACK, 1000000, 1, 0, env.echo_for_rtt(4000)));
      env.wait_inputs_sent();
      env.wait_cycles(200);
    end
    compare_clamps("after the drain");
    for (int conn = 0; conn < CONNS; conn++) env.check_connection(conn);
    for (int conn = 0; conn < CONNS; conn++) check_exact(conn);
  endtask
endclass

// LEAD written under paced traffic. Sixteen connections paced at 1 ns a
// byte keep requests queued while LEAD moves between values of 2,000 to
// 10,000 ns and 0 or 256, with the output ready in 7 cycles of 8. A node
// drained under the larger LEAD may be released after a write that lowers
// it. Every grant must match the model and keep its connection's pace. A
// grant whose node went in well before its next_release, within one phase of
// a large LEAD, must carry that next_release exactly.
class test_lead_lowered extends lcc_directed_test;
  localparam int FIRST_CONN = 80;
  localparam int CONNS = 16;
  localparam int CLASS_ID = 1;
  localparam bit [31:0] PACE_ONE_NS_PER_BYTE = 32'h0001_0000;
  localparam int REQUESTS = 24;
  localparam int SHORTEST = 500;
  localparam int LONGEST = 1500;
  localparam int LARGE_LEAD_MIN = 2000;
  localparam int LARGE_LEAD_MAX = 10000;
  localparam int PHASE_CYCLES_MIN = 200;
  localparam int PHASE_CYCLES_MAX = 800;
  // A written LEAD is taken to hold from this long after the write's
  // response, and the one before it up to the start of the write.
  localparam int WRITE_SETTLE_NS = 200;
  // Room from a grant's handshake, which follows the insert of the next
  // node, to that node's next_release. Under a large LEAD it leaves far more
  // than the drain to issue latency, so the release is exact.
  localparam int EXACT_ROOM_NS = 1000;

  int low_leads[] = '{0, 256};
  longint unsigned phase_start[$];
  longint unsigned phase_end[$];
  int phase_lead[$];
  lcc_output_record conn_grants[int][$];

  function new(lcc_env env);
    super.new(env);
  endfunction

  virtual function void on_output(lcc_output_record record);
    super.on_output(record);
    if (record.kind == KIND_GRANT) conn_grants[record.conn].push_back(record);
  endfunction

  task write_lead(int value);
    if (phase_end.size() < phase_start.size()) phase_end.push_back(env.engine_time);
    env.write_register(REG_LEAD, 32'(value));
    phase_start.push_back(env.engine_time + WRITE_SETTLE_NS);
    phase_lead.push_back(value);
  endtask

  // the phase of one LEAD value that holds `time_ns`, or -1 around a write
  function int phase_of(longint unsigned time_ns);
    foreach (phase_start[i])
    if (time_ns >= phase_start[i] && (i >= phase_end.size() || time_ns < phase_end[i])) return i;
    return -1;
  endfunction

  // full release time of a grant, from the low bits next to its handshake
  function longint unsigned release_of(lcc_output_record record);
    bit [18:0] difference = record.release_time - record.engine_time[18:0];
    longint signed offset = longint'(difference);
    if (difference[18]) offset -= longint'(1) << RELEASE_FIELD_WIDTH;
    return longint'(record.engine_time) + offset;
  endfunction

  task check_grants(int conn);
    lcc_output_record grants[$] = conn_grants[conn];
    int exact = 0;
    int expected_exact = 0;
    check(grants.size() == REQUESTS, $sformatf(
          "conn %0d: %0d grants, expected %0d", conn, grants.size(), REQUESTS));
    for (int i = 1; i < grants.size(); i++) begin
      lcc_output_record earlier = grants[i-1];
      lcc_output_record later = grants[i];
      longint unsigned next_release = release_of(earlier) + earlier.length;
      longint signed step = longint'(release_of(later)) - longint'(release_of(earlier));
      int phase = phase_of(earlier.engine_time);
      bit under_large = phase >= 0 && phase_lead[phase] >= LARGE_LEAD_MIN;
      check(step >= earlier.length, $sformatf(
            "conn %0d: grant %0d released %0d ns after one of %0d bytes",
            conn,
            i,
            step,
            earlier.length
            ));
      if (step == earlier.length) exact++;
      if (under_large && phase_of(later.engine_time) == phase &&
          next_release >= earlier.engine_time + EXACT_ROOM_NS) begin
        expected_exact++;
        check(step == earlier.length, $sformatf(
              "conn %0d: grant %0d released %0d ns after one of %0d bytes under LEAD %0d",
              conn,
              i,
              step,
              earlier.length,
              phase_lead[phase]
              ));
      end
    end
    $display("conn %0d: %0d grants, %0d of %0d steps exact, %0d of them expected", conn,
             grants.size(), exact, grants.size() - 1, expected_exact);
    check(expected_exact > 0, $sformatf("conn %0d: no grant expected exact", conn));
  endtask

  function int large_lead();
    return $urandom_range(LARGE_LEAD_MAX, LARGE_LEAD_MIN);
  endfunction

  task body();
    lcc_profile profile = new();
    profile.pace_min = PACE_ONE_NS_PER_BYTE;
    profile.pace_max = PACE_ONE_NS_PER_BYTE;
    apply_checked(CLASS_ID, profile);
    write_lead(large_lead());
    for (int i = 0; i < CONNS; i++) open_checked(FIRST_CONN + i, CLASS_ID);
    env.ready_mode   = READY_PERIODIC;
    env.ready_period = 8;
    for (int r = 0; r < REQUESTS; r++) begin
      for (int i = 0; i < CONNS; i++)
        void'(env.send_request(FIRST_CONN + i, $urandom_range(LONGEST, SHORTEST), CLASS_ID));
    end

    // lower LEAD while nodes wait, and raise it again
    for (int k = 0; env.scoreboard.outstanding() != 0 || env.request_queue.size() != 0; k++) begin
      env.wait_cycles($urandom_range(PHASE_CYCLES_MAX, PHASE_CYCLES_MIN));
      write_lead(low_leads[k%2]);
      env.wait_cycles($urandom_range(PHASE_CYCLES_MAX, PHASE_CYCLES_MIN));
      write_lead(large_lead());
    end
    env.wait_answered();
    phase_end.push_back(env.engine_time);
    foreach (phase_lead[i])
      $display("LEAD %0d from %0d ns to %0d ns", phase_lead[i], phase_start[i], phase_end[i]);
    for (int i = 0; i < CONNS; i++) begin
      check_grants(FIRST_CONN + i);
      env.check_connection(FIRST_CONN + i);
      check_exact(FIRST_CONN + i);
    end
  endtask
endclass

function automatic lcc_base_test lcc_create_directed_test(string name, lcc_env env);
  lcc_directed_test test;
  case (name)
    "reset_values": begin
      test_reset_values item = new(env);
      return item;
    end
    "open_close_read": begin
      test_open_close_read item = new(env);
      return item;
    end
    "reject_intake": begin
      test_reject_intake item = new(env);
      return item;
    end
    "reject_pending": begin
      test_reject_pending item = new(env);
      return item;
    end
    "reject_window": begin
      test_reject_window item = new(env);
      return item;
    end
    "reject_closed": begin
      test_reject_closed item = new(env);
      return item;
    end
    "fb_validation": begin
      test_fb_validation item = new(env);
      return item;
    end
    "fb_timestamp_wrap": begin
      test_fb_timestamp_wrap item = new(env);
      return item;
    end
    "time_forward_step": begin
      test_time_forward_step item = new(env);
      return item;
    end
    "rtt_floor": begin
      test_rtt_floor item = new(env);
      return item;
    end
    "rtt_outlier": begin
      test_rtt_outlier item = new(env);
      return item;
    end
    "ecn_decrease": begin
      test_ecn_decrease item = new(env);
      return item;
    end
    "additive_increase": begin
      test_additive_increase item = new(env);
      return item;
    end
    "pace_spacing": begin
      test_pace_spacing item = new(env);
      return item;
    end
    "parked_wake": begin
      test_parked_wake item = new(env);
      return item;
    end
    "back_to_back": begin
      test_back_to_back item = new(env);
      return item;
    end
    "fb_grant_same_cycle": begin
      test_fb_grant_same_cycle item = new(env);
      return item;
    end
    "close_reopen_stale": begin
      test_close_reopen_stale item = new(env);
      return item;
    end
    "profile_swap": begin
      test_profile_swap item = new(env);
      return item;
    end
    "long_backpressure": begin
      test_long_backpressure item = new(env);
      return item;
    end
    "reset_traffic": begin
      test_reset_traffic item = new(env);
      return item;
    end
    "trim_disabled": begin
      test_trim_disabled item = new(env);
      return item;
    end
    "trim_recycle": begin
      test_trim_recycle item = new(env);
      return item;
    end
    "apply_refused": begin
      test_apply_refused item = new(env);
      return item;
    end
    "scrub_busy": begin
      test_scrub_busy item = new(env);
      return item;
    end
    "pace_ceiling": begin
      test_pace_ceiling item = new(env);
      return item;
    end
    "reciprocal_bound": begin
      test_reciprocal_bound item = new(env);
      return item;
    end
    "random": begin
      test_random item = new(env);
      return item;
    end
    "reset_mid_traffic": begin
      test_reset_mid_traffic item = new(env);
      return item;
    end
    "latency_probe": begin
      test_latency_probe item = new(env);
      return item;
    end
    "lead_lowered": begin
      test_lead_lowered item = new(env);
      return item;
    end
    "command_intake": begin
      test_command_intake item = new(env);
      return item;
    end
    default: return null;
  endcase
endfunction
