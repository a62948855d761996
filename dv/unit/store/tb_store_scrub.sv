`timescale 1ns / 1ps

module tb_store_scrub;

  localparam NUM_CONN = 64;
  localparam NUM_PATHS = 4;
  localparam NUM_REQ = 64;
  localparam NUM_BANKS = 4;
  localparam BANK_ADDR_WIDTH = 4;
  localparam POOL_WIDTH = 6;
  localparam NODE_WIDTH = 7;
  localparam NUM_COUNTERS = 30;
  localparam COUNT_FB_GENERATION = 14;
  localparam COUNT_SCRUB_RAISED = 28;
  localparam PASS_CYCLES = 16 * NUM_CONN;
  localparam bit [31:0] RELEASE_AGE = 32'h4000_0000;
  localparam bit [63:0] WINDOW_AGE_NS = 64'h0200_0000;
  localparam int CUT_RTT = 20000;
  localparam int FLOOR_RTT = 2000;
  localparam int RAISED_FLOOR = 5000;
  localparam int RAISED_RTT = 6000;
  localparam bit [1:0] OP_OPEN = 2'd1;
  localparam bit [1:0] OP_READ = 2'd3;

  // connections: two idle ones, one fed with feedback, one never opened
  localparam CONN_IDLE = 5;
  localparam CONN_SAMPLED = 6;
  localparam CONN_BUSY = 9;
  localparam CONN_CLOSED = 7;

  bit clk;
  bit rst;
  always #1 clk = !clk;

  logic [63:0] now_ns;
  logic s_cmd_valid;
  wire s_cmd_ready;
  logic [1:0] s_cmd_op;
  logic [12:0] s_cmd_conn;
  logic s_fb_valid;
  wire s_fb_ready;
  wire s_fb_hold;
  logic s_fb_hold_last = 1'b0;

  always @(posedge clk) s_fb_hold_last <= s_fb_hold;
  logic [159:0] s_fb_data;
  wire cmd_done;
  wire cmd_refused;
  wire [14*32-1:0] cmd_read_data;
  wire [NUM_COUNTERS-1:0] count_increment;
  wire init_done;
  bit [342:0] profile;
  bit [342:0] profile_raised;
  logic [7:0] profile_select;
  wire [NUM_BANKS-1:0] scrub_valid;
  wire [NUM_BANKS-1:0] scrub_ready;
  wire [NUM_BANKS-1:0] scrub_urgent;
  wire [NUM_BANKS*BANK_ADDR_WIDTH-1:0] scrub_addr;
  wire scrub_skipped;
  wire m_insert_valid;
  wire [NODE_WIDTH-1:0] m_insert_node;
  wire [31:0] m_insert_time;
  wire [2:0] m_insert_class;
  wire [2:0] out_reserve;
  wire [2:0] out_cancel;
  wire [2:0] out_push;
  wire [191:0] out_push_data;
  wire [2:0] free_valid;
  wire [3*POOL_WIDTH-1:0] free_node;

  int errors;
  int raised;
  int skipped;
  bit [31:0] command_time;

  lcc_scrub_walk #(
      .NUM_CONN  (NUM_CONN),
      .NUM_BANKS (NUM_BANKS),
      .ADDR_WIDTH(BANK_ADDR_WIDTH)
  ) walk (
      .clk           (clk),
      .rst           (rst),
      .enable        (init_done),
      .m_scrub_valid (scrub_valid),
      .m_scrub_ready (scrub_ready),
      .m_scrub_urgent(scrub_urgent),
      .m_scrub_addr  (scrub_addr),
      .count_skipped (scrub_skipped)
  );

  lcc_conn_store #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .init_done         (init_done),
      .now_ns            (now_ns),
      .rtt_horizon       (20'd500000),
      .profile_select    (profile_select),
      .profile_buffer0   ({8{profile}}),
      .profile_buffer1   ({8{profile_raised}}),
      .s_enq_valid       (1'b0),
      .s_enq_ready       (),
      .s_enq_conn        ('0),
      .s_enq_length      ('0),
      .s_enq_class       ('0),
      .s_enq_node        ('0),
      .s_enq_earlier     (1'b0),
      .intake_earlier    (1'b0),
      .s_fb_valid        (s_fb_valid),
      .s_fb_ready        (s_fb_ready),
      .s_fb_data         (s_fb_data),
      .s_fb_behind       (1'b0),
      .s_fb_hold         (s_fb_hold),
      .s_rel_valid       (1'b0),
      .s_rel_ready       (),
      .s_rel_node        ('0),
      .s_cmd_valid       (s_cmd_valid),
      .s_cmd_ready       (s_cmd_ready),
      .s_cmd_op          (s_cmd_op),
      .s_cmd_conn        (s_cmd_conn),
      .s_cmd_class       (3'd0),
      .cmd_done          (cmd_done),
      .cmd_refused       (cmd_refused),
      .cmd_read_data     (cmd_read_data),
      .s_scrub_valid     (scrub_valid),
      .s_scrub_ready     (scrub_ready),
      .s_scrub_urgent    (scrub_urgent),
      .s_scrub_addr      (scrub_addr),
      .m_insert_valid    (m_insert_valid),
      .m_insert_ready    (1'b1),
      .m_insert_node     (m_insert_node),
      .m_insert_time     (m_insert_time),
      .m_insert_class    (m_insert_class),
      .out_reserve       (out_reserve),
      .out_cancel        (out_cancel),
      .out_push          (out_push),
      .out_push_data     (out_push_data),
      .out_credit_ok     (3'b111),
      .out_credit_two    (2'b11),
      .free_valid        (free_valid),
      .free_node         (free_node),
      .count_increment   (count_increment),
      .path_timeout_count(),
      .fb_window_valid   (),
      .fb_window_sequence()
  );

  always @(posedge clk) begin
    if (!rst) now_ns <= now_ns + 2;
    if (count_increment[COUNT_SCRUB_RAISED]) raised++;
    if (!rst && scrub_skipped) skipped++;
  end

  function void check(bit condition, string text);
    if (!condition) begin
      errors++;
      $display("ERROR: %s", text);
    end
  endfunction

  // one command; command_time is the time the store takes for it
  task command(input bit [1:0] op, input int conn, output bit [255:0] data);
    @(negedge clk);
    s_cmd_valid = 1'b1;
    s_cmd_op = op;
    s_cmd_conn = 13'(conn);
    do @(posedge clk); while (!s_cmd_ready);
    command_time = now_ns[31:0];
    @(negedge clk);
    s_cmd_valid = 1'b0;
    do @(posedge clk); while (!cmd_done);
    data = cmd_read_data[255:0];
    check(!cmd_refused, $sformatf("op %0d on conn %0d refused", op, conn));
  endtask

  task read_times(input int conn, output bit [31:0] next_release, output bit [19:0] min_rtt);
    bit [255:0] data;
    command(OP_READ, conn, data);
    next_release = data[224+:32];
    min_rtt = data[128+:20];
  endtask

  // feedback record of `conn` with the given generation and RTT sample
  task send_feedback(input int conn, input int generation, input int rtt);
    @(negedge clk);
    s_fb_data = '0;
    s_fb_data[0+:13] = 13'(conn);
    s_fb_data[13+:8] = 8'(generation);
    s_fb_data[48+:8] = 8'd1;
    s_fb_data[64+:32] = now_ns[31:0] - 32'(rtt);
    s_fb_data[128+:32] = now_ns[31:0];
    // a record shown now passed its handshake in the cycle before
    while (s_fb_hold_last) @(negedge clk);
    s_fb_valid = 1'b1;
    do @(posedge clk); while (!s_fb_ready);
    @(negedge clk);
    s_fb_valid = 1'b0;
  endtask

  // NACK (trim) record of `conn`, with no bytes
  task send_trim(input int conn, input int generation);
    @(negedge clk);
    s_fb_data = '0;
    s_fb_data[0+:13] = 13'(conn);
    s_fb_data[13+:8] = 8'(generation);
    s_fb_data[25+:3] = 3'd2;
    s_fb_data[128+:32] = now_ns[31:0];
    // a record shown now passed its handshake in the cycle before
    while (s_fb_hold_last) @(negedge clk);
    s_fb_valid = 1'b1;
    do @(posedge clk); while (!s_fb_ready);
    @(negedge clk);
    s_fb_valid = 1'b0;
  endtask

  // The SCRUB of CONN_BUSY waits while feedback of its connection is in
  // flight. Feedback in every cycle until the SCRUB's age reaches last_age
  // holds it until its hold ends a fixed number of cycles later. Returns the
  // age at which it was taken, the cycles since the walker last offered it,
  // or -1 when it was dropped.
  task offer_edge(input int last_age, output int taken_age, output int since_offer);
    localparam int BUSY_BANK = CONN_BUSY % NUM_BANKS;
    taken_age = -1;
    since_offer = -1;
    // wait for the start of the SCRUB of CONN_BUSY
    do @(posedge clk);
    while (!(walk.start_mask[BUSY_BANK] && walk.conn_reg == CONN_BUSY));
    @(negedge clk);
    s_fb_data = '0;
    s_fb_data[0+:13] = 13'(CONN_BUSY);
    s_fb_data[48+:8] = 8'd1;
    s_fb_valid = 1'b1;
    while (walk.age_reg[BUSY_BANK] < last_age || !walk.offered_reg[BUSY_BANK]) begin
      s_fb_data[64+:32] = now_ns[31:0] - 32'd1000;
      s_fb_data[128+:32] = now_ns[31:0];
      @(negedge clk);
    end
    s_fb_valid = 1'b0;
    // taken, or dropped when the bank's next SCRUB starts
    forever begin
      @(posedge clk);
      if (scrub_ready[BUSY_BANK]) begin
        taken_age = walk.age_reg[BUSY_BANK];
        since_offer = walk.u_lcc_scrub_walk_checker.g_bank[BUSY_BANK].since_offer;
        break;
      end
      if (walk.start_mask[BUSY_BANK]) break;
    end
  endtask

  task step_time(input bit [63:0] amount);
    @(negedge clk);
    now_ns = now_ns + amount;
  endtask

  initial begin
    bit [255:0] data;
    bit [31:0] next_release;
    bit [19:0] min_rtt;
    bit [31:0] open_time;
    int raised_before;
    time busy_start;

    profile = lcc_store_tb_profile_pkg::store_test_profile(NUM_PATHS);
    profile_raised = profile;
    profile_raised[82+:20] = RAISED_FLOOR;
    profile_select = 8'd0;
    now_ns = 64'h1_0000_0000;
    s_cmd_valid = 1'b0;
    s_fb_valid = 1'b0;
    rst = 1'b1;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    while (!init_done) @(posedge clk);

    // The walker offers a SCRUB for 61 cycles and the store takes it at most
    // 3 cycles after its last offer, within the 64-cycle window. Feedback
    // that holds the SCRUB to later and later ages finds the last age at
    // which it is still taken: the take then falls exactly 3 cycles after the
    // offer ended, and one cycle more of feedback drops it.
    if ($test$plusargs("offer_edge")) begin
      int taken_age;
      int since_offer;
      int last_taken = -1;
      int edge_since = -1;
      bit dropped_after = 1'b0;
      command(OP_OPEN, CONN_BUSY, data);
      for (int age = 30; age < 60; age++) begin
        offer_edge(age, taken_age, since_offer);
        $display("feedback to age %0d: SCRUB taken at age %0d, %0d cycles after its offer", age,
                 taken_age, since_offer);
        if (taken_age >= 0) begin
          last_taken = age;
          edge_since = since_offer;
        end else if (last_taken == age - 1) begin
          dropped_after = 1'b1;
        end
      end
      check(last_taken >= 0 && edge_since == 3 && dropped_after, $sformatf(
            "last SCRUB taken with feedback to age %0d, %0d cycles after its offer, then %0s",
            last_taken, edge_since, dropped_after ? "dropped" : "not dropped"));
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end

    // A NACK cuts the window and sets last_decrease to T, which no visit in
    // the next 2^22 ns finds stale, so a second NACK within srtt >> 4 of the
    // cut leaves cwnd as it is. Time first moves 3 * 2^20 ns into the range
    // of last_decrease, away from 0 and 2^23.
    if ($test$plusargs("decrease_scrub")) begin
      bit [21:0] cwnd_min;
      bit [21:0] cwnd_init;
      bit [ 7:0] trim_md;
      bit [21:0] cwnd_cut;
      bit [31:0] cut_time;
      cwnd_min  = profile[0+:22];
      cwnd_init = profile[44+:22];
      trim_md   = profile[140+:8];
      cwnd_cut  = 22'((32'(cwnd_init) * (256 - trim_md)) >> 8);
      if (cwnd_cut < cwnd_min) cwnd_cut = cwnd_min;
      step_time(64'h30_0000);
      command(OP_OPEN, CONN_SAMPLED, data);
      // the first visit raises the last_decrease that OPEN sets
      repeat (PASS_CYCLES) @(posedge clk);
      send_feedback(CONN_SAMPLED, 1, CUT_RTT);
      send_trim(CONN_SAMPLED, 1);
      cut_time = now_ns[31:0];
      repeat (40) @(posedge clk);
      command(OP_READ, CONN_SAMPLED, data);
      check(data[32+:22] == cwnd_cut, $sformatf(
            "cwnd %0d after a NACK, expected %0d", data[32+:22], cwnd_cut));
      check(data[96+:24] == 24'(CUT_RTT << 4), $sformatf(
            "srtt %0d after one sample of %0d ns", data[96+:24], CUT_RTT));
      raised_before = raised;
      repeat (2 * PASS_CYCLES) @(posedge clk);
      check(raised == raised_before, $sformatf(
            "%0d SCRUBs raised a field in two passes after the cut", raised - raised_before));
      send_trim(CONN_SAMPLED, 1);
      check(now_ns[31:0] - cut_time < CUT_RTT, "second NACK too late");
      repeat (40) @(posedge clk);
      command(OP_READ, CONN_SAMPLED, data);
      check(data[32+:22] == cwnd_cut, $sformatf(
            "cwnd %0d after a second NACK %0d ns after the cut, expected %0d",
            data[32+:22],
            now_ns[31:0] - cut_time,
            cwnd_cut
            ));
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end

    // A profile that raises RTT_FLOOR above srtt >> 4 raises srtt_eff to
    // 16 * RTT_FLOOR, and the next sample moves srtt from there.
    if ($test$plusargs("floor_raise")) begin
      bit [ 2:0] srtt_shift;
      bit [23:0] srtt_floor;
      bit [23:0] srtt_next;
      srtt_shift = profile[122+:3];
      srtt_floor = 24'(16 * RAISED_FLOOR);
      srtt_next  = srtt_floor - (srtt_floor >> srtt_shift) + 24'((RAISED_RTT << 4) >> srtt_shift);
      command(OP_OPEN, CONN_SAMPLED, data);
      send_feedback(CONN_SAMPLED, 1, FLOOR_RTT);
      repeat (40) @(posedge clk);
      command(OP_READ, CONN_SAMPLED, data);
      check(data[96+:24] == 24'(FLOOR_RTT << 4), $sformatf(
            "srtt %0d after one sample of %0d ns", data[96+:24], FLOOR_RTT));
      @(negedge clk);
      profile_select = 8'd1;
      repeat (40) @(posedge clk);
      command(OP_READ, CONN_SAMPLED, data);
      check(data[96+:24] == srtt_floor, $sformatf(
            "srtt %0d under RTT_FLOOR %0d, expected %0d", data[96+:24], RAISED_FLOOR, srtt_floor));
      send_feedback(CONN_SAMPLED, 1, RAISED_RTT);
      repeat (40) @(posedge clk);
      command(OP_READ, CONN_SAMPLED, data);
      check(data[96+:24] == srtt_next, $sformatf(
            "srtt %0d after a sample of %0d ns under RTT_FLOOR %0d, expected %0d",
            data[96+:24],
            RAISED_RTT,
            RAISED_FLOOR,
            srtt_next
            ));
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end

    // open three connections and give one a minimum of 5000 ns
    command(OP_OPEN, CONN_IDLE, data);
    open_time = command_time;
    command(OP_OPEN, CONN_SAMPLED, data);
    command(OP_OPEN, CONN_BUSY, data);
    send_feedback(CONN_SAMPLED, 1, 5000);
    repeat (40) @(posedge clk);
    read_times(CONN_SAMPLED, next_release, min_rtt);
    check(min_rtt == 5000, $sformatf("min_rtt %0d after a sample of 5000", min_rtt));

    // every open connection's last_decrease is raised once a pass
    repeat (PASS_CYCLES) @(posedge clk);
    raised_before = raised;
    repeat (PASS_CYCLES) @(posedge clk);
    check(raised - raised_before == 3, $sformatf(
          "%0d raised in one pass with three open connections", raised - raised_before));
    check(skipped == 0, $sformatf("%0d SCRUBs skipped without traffic", skipped));

    // a young next_release reads as stored
    read_times(CONN_IDLE, next_release, min_rtt);
    check(next_release == open_time, $sformatf(
          "next_release %0d, opened at %0d", next_release, open_time));

    // a window 2^15 units old reads 0, and stays 0 after its age wraps
    step_time(WINDOW_AGE_NS + 64'h10_0000);
    read_times(CONN_SAMPLED, next_release, min_rtt);
    check(min_rtt == 0, $sformatf("min_rtt %0d of an expired window", min_rtt));
    repeat (PASS_CYCLES + 100) @(posedge clk);
    step_time(WINDOW_AGE_NS + 64'h10_0000);
    read_times(CONN_SAMPLED, next_release, min_rtt);
    check(min_rtt == 0, $sformatf("min_rtt %0d after its window age wrapped", min_rtt));

    // next_release 2^30 old reads as T - 2^30, and after a visit it stays
    // within range through a step that would carry the stored value past
    // 2^31 without it
    step_time(64'(RELEASE_AGE) + 64'h10_0000);
    read_times(CONN_IDLE, next_release, min_rtt);
    check(next_release == command_time - RELEASE_AGE, $sformatf(
          "stale next_release reads %0d at %0d", next_release, command_time));
    repeat (PASS_CYCLES + 100) @(posedge clk);
    step_time(64'(RELEASE_AGE) - 64'h8_0000);
    read_times(CONN_IDLE, next_release, min_rtt);
    check(next_release == command_time - RELEASE_AGE, $sformatf(
          "raised next_release reads %0d at %0d", next_release, command_time));

    // a closed connection is left as it is
    read_times(CONN_CLOSED, next_release, min_rtt);
    check(next_release == 0 && min_rtt == 0, $sformatf(
          "closed connection reads next_release %0d min_rtt %0d", next_release, min_rtt));

    // feedback in every cycle keeps a connection in flight, so its SCRUB is
    // skipped and the others still issue
    skipped = 0;
    raised_before = raised;
    busy_start = $time;
    while ($time - busy_start < 2 * 2 * PASS_CYCLES) send_feedback(CONN_BUSY, 0, 1000);
    check(skipped >= 2 && skipped <= 3, $sformatf(
          "%0d SCRUBs skipped in two passes of a busy connection", skipped));
    check(raised - raised_before >= 4, $sformatf(
          "%0d raised in two passes with two idle connections", raised - raised_before));

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
