import lcc_tb_pkg::*;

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

function automatic lcc_base_test lcc_create_order_test(string name, lcc_env env);
  case (name)
    "pending_same_length": begin
      test_pending_same_length item = new(env);
      return item;
    end
    "close_arrival_race": begin
      test_close_arrival_race item = new(env);
      return item;
    end
    default: return null;
  endcase
endfunction
