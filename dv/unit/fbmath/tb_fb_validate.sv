`ifndef TB_NUM_CONN
`define TB_NUM_CONN 8192
`endif
`ifndef TB_NUM_PATHS
`define TB_NUM_PATHS 16
`endif
`ifndef TB_MP_EN
`define TB_MP_EN 1
`endif
`ifndef TB_TRIM_EN
`define TB_TRIM_EN 1
`endif

import lcc_fbmath_ref_pkg::*;

interface fb_validate_bus;
  logic [127:0] fb_data;
  logic [ 31:0] now32;
  logic [ 19:0] rtt_horizon;
  logic         drop_range;
  logic         drop_type;
  logic         drop_trim;
  logic         event_drop;
  logic         ts_future;
  logic         ts_old;
  logic         sample_valid;
  logic [ 19:0] sample;
  logic         event_valid;
  logic         rec_active;
  logic [  7:0] rec_generation;
  logic [  4:0] path_count;
  logic [  7:0] fb_generation;
  logic [  3:0] fb_path;
  logic         drop_inactive;
  logic         drop_generation;
  logic         drop_path;
  logic         state_drop;
endinterface

class fb_validate_test extends unit_test;
  virtual fb_validate_bus vif;
  longint num_conn;
  longint num_paths;
  bit mp_en;
  bit trim_en;
  int front_checked;
  int record_checked;

  function new(virtual fb_validate_bus vif, longint num_conn, longint num_paths, bit mp_en,
               bit trim_en);
    this.vif = vif;
    this.num_conn = num_conn;
    this.num_paths = num_paths;
    this.mp_en = mp_en;
    this.trim_en = trim_en;
  endfunction

  function bit [127:0] make_fb(longint conn, longint fb_type, longint echo);
    bit [127:0] fb = {$urandom, $urandom, $urandom, $urandom};
    fb[12:0]  = conn[12:0];
    fb[27:25] = fb_type[2:0];
    fb[95:64] = echo[31:0];
    return fb;
  endfunction

  // random value of a random bit length, so small and large values both occur

  task check_front(bit [127:0] fb, longint now32, longint horizon, string label);
    front_checks_t expect_value = front_checks(fb, now32, horizon, num_conn, trim_en);
    vif.fb_data = fb;
    vif.now32 = now32[31:0];
    vif.rtt_horizon = horizon[19:0];
    #1;
    front_checked++;
    if (vif.drop_range !== expect_value.drop_range || vif.drop_type !== expect_value.drop_type ||
        vif.drop_trim !== expect_value.drop_trim || vif.event_drop !== expect_value.event_drop ||
        vif.ts_future !== expect_value.ts_future || vif.ts_old !== expect_value.ts_old ||
        vif.sample_valid !== expect_value.sample_valid ||
        (expect_value.sample_valid && vif.sample !== expect_value.sample[19:0]))
      fail($sformatf(
           "%s: fb %h now %h horizon %0d gives range %b type %b trim %b drop %b future %b old %b sample %b %0d, expected %b %b %b %b %b %b %b %0d",
           label,
           fb,
           now32,
           horizon,
           vif.drop_range,
           vif.drop_type,
           vif.drop_trim,
           vif.event_drop,
           vif.ts_future,
           vif.ts_old,
           vif.sample_valid,
           vif.sample,
           expect_value.drop_range,
           expect_value.drop_type,
           expect_value.drop_trim,
           expect_value.event_drop,
           expect_value.ts_future,
           expect_value.ts_old,
           expect_value.sample_valid,
           expect_value.sample
           ));
    if (expect_value.drop_range) tally("range");
    else if (expect_value.drop_type) tally("type");
    else if (expect_value.drop_trim) tally("trim");
    else if (expect_value.ts_future) tally("future");
    else if (expect_value.ts_old) tally("old");
    else if (expect_value.sample_valid) tally("sample");
    else tally("nack");
  endtask

  task check_record(bit event_valid, bit active, longint rec_generation, longint path_count,
                    longint fb_generation, longint fb_path, string label);
    record_checks_t expect_value = record_checks(
        event_valid, active, rec_generation, path_count, fb_generation, fb_path, mp_en
    );
    vif.event_valid = event_valid;
    vif.rec_active = active;
    vif.rec_generation = rec_generation[7:0];
    vif.path_count = path_count[4:0];
    vif.fb_generation = fb_generation[7:0];
    vif.fb_path = fb_path[3:0];
    #1;
    record_checked++;
    if (vif.drop_inactive !== expect_value.drop_inactive ||
        vif.drop_generation !== expect_value.drop_generation ||
        vif.drop_path !== expect_value.drop_path || vif.state_drop !== expect_value.state_drop)
      fail($sformatf(
           "%s: valid %b active %b generation %0d/%0d path %0d of %0d gives %b %b %b %b, expected %b %b %b %b",
           label,
           event_valid,
           active,
           rec_generation,
           fb_generation,
           fb_path,
           path_count,
           vif.drop_inactive,
           vif.drop_generation,
           vif.drop_path,
           vif.state_drop,
           expect_value.drop_inactive,
           expect_value.drop_generation,
           expect_value.drop_path,
           expect_value.state_drop
           ));
    if (expect_value.drop_inactive) tally("inactive");
    else if (expect_value.drop_generation) tally("generation");
    else if (expect_value.drop_path) tally("path");
    else if (event_valid) tally("record pass");
  endtask

  task run_directed();
    longint top = num_conn - 1;
    // connection range edges
    check_front(make_fb(top, TYPE_ACK, 100), 200, 500000, "last connection");
    check_front(make_fb(num_conn % 8192, TYPE_ACK, 100), 200, 500000, "first out of range");
    check_front(make_fb(8191, 5, 100), 200, 500000, "range before type");
    // type and trim
    for (longint t = 0; t < 8; t++) check_front(make_fb(0, t, 100), 200, 500000, "each type");
    // timestamp wrap: echo near 2^32, now just past 0
    check_front(make_fb(1, TYPE_ACK, TWO32 - 100), 50, 500000, "echo wrap");
    check_front(make_fb(1, TYPE_ECN, TWO32 - 1), 0, 500000, "echo wrap by one");
    // future by 1 ns and the 2^31 edge
    check_front(make_fb(1, TYPE_ACK, 1001), 1000, 500000, "future by 1 ns");
    check_front(make_fb(1, TYPE_ACK, 0), TWO32 / 2, (1 << 20) - 1, "d at 2^31");
    check_front(make_fb(1, TYPE_ACK, 1), TWO32 / 2, (1 << 20) - 1, "d below 2^31");
    check_front(make_fb(1, TYPE_ACK, 5), 4, 500000, "future at wrap");
    // d against the horizon
    check_front(make_fb(1, TYPE_ACK, 1000), 501000, 500000, "d equal to horizon");
    check_front(make_fb(1, TYPE_ACK, 1001), 501000, 500000, "d below horizon");
    check_front(make_fb(1, TYPE_ECN, TWO32 - 10), 499990, 500000, "horizon across wrap");
    check_front(make_fb(1, TYPE_ACK, 77), 77, 0, "zero horizon");
    check_front(make_fb(1, TYPE_ACK, 77), 77, 1, "zero d");
    check_front(make_fb(1, TYPE_ACK, 0), (1 << 20) - 2, (1 << 20) - 1, "largest sample");
    check_front(make_fb(1, TYPE_ACK, 0), (1 << 20) - 1, (1 << 20) - 1, "largest horizon");
    check_front(make_fb(1, TYPE_NACK, 0), TWO32 - 1, 10, "nack carries no sample");
    // record checks
    for (int v = 0; v < 2; v++)
      for (int a = 0; a < 2; a++) begin
        check_record(bit'(v), bit'(a), 5, 4, 5, 3, "last path");
        check_record(bit'(v), bit'(a), 5, 4, 5, 4, "path at count");
        check_record(bit'(v), bit'(a), 5, 4, 6, 9, "generation before path");
        check_record(bit'(v), bit'(a), 255, num_paths, 0, 0, "generation wrap");
        check_record(bit'(v), bit'(a), 0, num_paths, 0, 15, "path 15");
        check_record(bit'(v), bit'(a), 0, 0, 0, 0, "count 0");
        check_record(bit'(v), bit'(a), 0, 1, 0, 0, "count 1");
      end
  endtask

  task run_random(int count);
    for (int n = 0; n < count; n++) begin
      longint now = longint'($urandom);
      longint horizon = pick(3) == 0 ? 500000 : spread(20);
      longint conn = coin() ? pick(int'(num_conn - 1)) : spread(13);
      longint fb_type = pick(9) < 8 ? pick(2) : pick(7);
      longint echo;
      case (pick(
          4
      ))
        0: echo = now - spread(20);
        1: echo = now - horizon + jitter(2);
        2: echo = now - (TWO32 / 2) + jitter(2);
        3: echo = now + pick(3);
        default: echo = longint'($urandom);
      endcase
      check_front(make_fb(conn, fb_type, (echo + TWO32) % TWO32), now, horizon, "random front");
    end
    for (int n = 0; n < count; n++) begin
      longint generation = pick(255);
      check_record(pick(7) != 0, pick(7) != 0, generation, pick(int'(num_paths)), pick(3
                   ) == 0 ? pick(255) : generation, pick(15), "random record");
    end
  endtask

  task run();
    string expected_outcomes[$] = '{
        "type",
        "future",
        "old",
        "sample",
        "inactive",
        "generation",
        "path",
        "record pass"
    };
    if (num_conn < 8192) expected_outcomes.push_back("range");
    if (!trim_en) expected_outcomes.push_back("trim");
    else expected_outcomes.push_back("nack");
    run_directed();
    run_random(200000);
    checked = front_checked + record_checked;
    finish($sformatf(
           "fb_validate NUM_CONN %0d NUM_PATHS %0d MP_EN %0d TRIM_EN %0d: %0d front and %0d record vectors, %0d errors",
           num_conn,
           num_paths,
           mp_en,
           trim_en,
           front_checked,
           record_checked,
           errors
           ), expected_outcomes);
  endtask
endclass

module tb_fb_validate;
  fb_validate_bus bus ();

  lcc_fb_validate #(
      .NUM_CONN (`TB_NUM_CONN),
      .NUM_PATHS(`TB_NUM_PATHS),
      .MP_EN    (`TB_MP_EN),
      .TRIM_EN  (`TB_TRIM_EN)
  ) u_dut (
      .fb_data        (bus.fb_data),
      .now32          (bus.now32),
      .rtt_horizon    (bus.rtt_horizon),
      .drop_range     (bus.drop_range),
      .drop_type      (bus.drop_type),
      .drop_trim      (bus.drop_trim),
      .event_drop     (bus.event_drop),
      .ts_future      (bus.ts_future),
      .ts_old         (bus.ts_old),
      .sample_valid   (bus.sample_valid),
      .sample         (bus.sample),
      .event_valid    (bus.event_valid),
      .rec_active     (bus.rec_active),
      .rec_generation (bus.rec_generation),
      .path_count     (bus.path_count),
      .fb_generation  (bus.fb_generation),
      .fb_path        (bus.fb_path),
      .drop_inactive  (bus.drop_inactive),
      .drop_generation(bus.drop_generation),
      .drop_path      (bus.drop_path),
      .state_drop     (bus.state_drop)
  );

  // fault for showing that the bound checker fires
  initial begin
    if ($test$plusargs("inject_fault")) begin
      force u_dut.event_drop = 1'b1;
    end
  end

  initial begin
    fb_validate_test test;
    test = new(bus, `TB_NUM_CONN, `TB_NUM_PATHS, `TB_MP_EN, `TB_TRIM_EN);
    test.run();
    $finish;
  end
endmodule
