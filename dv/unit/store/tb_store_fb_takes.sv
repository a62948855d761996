`timescale 1ns / 1ps

module tb_store_fb_takes;

  // Feedback and grant work crowd bank 1 while a command and an urgent SCRUB
  // wait to take it. The top's intake skid sits in front of s_fb, so that
  // latency counts from the s_axis_fb handshake.

  localparam NUM_CONN = 64;
  localparam NUM_PATHS = 4;
  localparam NUM_REQ = 64;
  localparam NUM_BANKS = 4;
  localparam BANK_ADDR_WIDTH = 4;
  localparam CONN_BITS = 6;
  localparam POOL_WIDTH = 6;
  localparam NODE_WIDTH = 7;
  localparam FB_ENTRY_WIDTH = 160;
  localparam LIMIT_CYCLES = 12;
  // picks in a row in which a maintenance op may be kept from its bank
  localparam KEPT_PICKS = 2;
  // cycles in a row in which a command, or a timeout operation while no
  // command can, may be able to issue without issuing
  localparam MAINT_RUN_CYCLES = 4;
  // cycles in a row in which grant work may lose a bank it needs to
  // feedback
  localparam GRANT_LOSSES = 2;
  // longer than any hold behind a command or a timeout operation
  localparam LOST_CYCLES = 400;
  localparam TRIAL_CYCLES = 140;
  localparam SCRUB_URGENT_WAIT = 32;
  // the walker's offer, which ends three cycles before its 64-cycle window
  localparam SCRUB_OFFER = 61;
  localparam bit [1:0] OP_OPEN = 2'd1;
  localparam bit [1:0] OP_READ = 2'd3;

  // every connection used is in bank 1, but for the feedback of +spread
  localparam CONN_COMMAND = 61;
  localparam CONN_SCRUB = 57;
  localparam int HOT_CONNS[6] = '{1, 5, 9, 13, 17, 21};
  // With +spread some feedback goes to banks 2 and 3, which grant work does
  // not use, so that a record there can stand in for one on bank 1.
  localparam int SPREAD_CONNS[4] = '{2, 6, 3, 7};

  bit clk;
  bit rst;
  always #1 clk = !clk;

  logic [63:0] now_ns;
  logic s_enq_valid;
  wire s_enq_ready;
  logic [12:0] s_enq_conn;
  logic [13:0] s_enq_length;
  logic [POOL_WIDTH-1:0] s_enq_node;
  logic s_axis_fb_valid;
  wire s_axis_fb_ready;
  wire fb_skid_ready;
  wire fb_behind;
  wire fb_hold;
  logic [FB_ENTRY_WIDTH-1:0] s_axis_fb_data;
  wire fb_valid;
  wire fb_ready;
  wire [FB_ENTRY_WIDTH-1:0] fb_data;
  logic s_rel_valid;
  wire s_rel_ready;
  logic [NODE_WIDTH-1:0] s_rel_node;
  logic s_cmd_valid;
  wire s_cmd_ready;
  logic [1:0] s_cmd_op;
  logic [12:0] s_cmd_conn;
  wire cmd_done;
  wire cmd_refused;
  logic [NUM_BANKS-1:0] scrub_valid;
  wire [NUM_BANKS-1:0] scrub_ready;
  logic [NUM_BANKS-1:0] scrub_urgent;
  wire m_insert_valid;
  wire [NODE_WIDTH-1:0] m_insert_node;
  wire [2:0] free_valid;
  wire [3*POOL_WIDTH-1:0] free_node;
  wire fb_window_valid;
  wire [15:0] fb_window_sequence;
  wire init_done;
  bit [342:0] profile;

  lcc_skid #(
      .WIDTH(FB_ENTRY_WIDTH)
  ) fb_skid (
      .clk    (clk),
      .rst    (rst),
      .enable (init_done),
      .s_valid(s_axis_fb_valid && !fb_hold),
      .s_ready(fb_skid_ready),
      .s_data (s_axis_fb_data),
      .m_valid(fb_valid),
      .m_ready(fb_ready),
      .m_data (fb_data),
      .behind (fb_behind)
  );

  assign s_axis_fb_ready = fb_skid_ready && !fb_hold;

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
      .profile_select    (8'd0),
      .profile_buffer0   ({8{profile}}),
      .profile_buffer1   ({8{profile}}),
      .s_enq_valid       (s_enq_valid),
      .s_enq_ready       (s_enq_ready),
      .s_enq_conn        (s_enq_conn),
      .s_enq_length      (s_enq_length),
      .s_enq_class       (3'd0),
      .s_enq_node        (s_enq_node),
      .s_enq_earlier     (1'b0),
      .intake_earlier    (1'b0),
      .s_fb_valid        (fb_valid),
      .s_fb_ready        (fb_ready),
      .s_fb_data         (fb_data),
      .s_fb_behind       (fb_behind),
      .s_fb_hold         (fb_hold),
      .s_rel_valid       (s_rel_valid),
      .s_rel_ready       (s_rel_ready),
      .s_rel_node        (s_rel_node),
      .s_cmd_valid       (s_cmd_valid),
      .s_cmd_ready       (s_cmd_ready),
      .s_cmd_op          (s_cmd_op),
      .s_cmd_conn        (s_cmd_conn),
      .s_cmd_class       (3'd0),
      .cmd_done          (cmd_done),
      .cmd_refused       (cmd_refused),
      .cmd_read_data     (),
      .s_scrub_valid     (scrub_valid),
      .s_scrub_ready     (scrub_ready),
      .s_scrub_urgent    (scrub_urgent),
      .s_scrub_addr      ({NUM_BANKS{BANK_ADDR_WIDTH'(CONN_SCRUB / NUM_BANKS)}}),
      .m_insert_valid    (m_insert_valid),
      .m_insert_ready    (1'b1),
      .m_insert_node     (m_insert_node),
      .m_insert_time     (),
      .m_insert_class    (),
      .out_reserve       (),
      .out_cancel        (),
      .out_push          (),
      .out_push_data     (),
      .out_credit_ok     (3'b111),
      .out_credit_two    (2'b11),
      .free_valid        (free_valid),
      .free_node         (free_node),
      .count_increment   (),
      .path_timeout_count(),
      .fb_window_valid   (fb_window_valid),
      .fb_window_sequence(fb_window_sequence)
  );

  int errors;
  int cycle;
  int node_pool[$];
  int calendar_node[$];
  int calendar_due[$];
  int handshake_cycle[int];
  int takes[int];
  int handshakes;
  int worst;
  int taken_records;
  int worst_taken;
  int kept_run;
  int worst_kept_run;
  int kept_picks;
  int cmd_run;
  int worst_cmd_run;
  int tmo_run;
  int worst_tmo_run;
  int grant_run[NUM_BANKS];
  int worst_grant_run;
  int grant_losses;
  int latency_count[int];
  int commands_done;
  int scrubs_issued;
  int timeouts_issued;
  int held;
  int worst_held;
  int timeout_hits;
  int time_step;
  int trials;
  int trial_cycle;
  int command_at;
  int feedback_percent;
  bit command_busy;
  bit spread;
  // records held at issue, still waiting or ever, and the last cycle in
  // which a held record issued
  bit held_waiting[int];
  bit ever_held[int];
  int held_issue_cycle = -1;
  int stand_ins;
  int port_stops;

  function automatic void error(string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic int rnd(int n);
    return $urandom % n;
  endfunction

  function automatic bit [FB_ENTRY_WIDTH-1:0] feedback(int conn);
    bit [FB_ENTRY_WIDTH-1:0] data = '0;
    data[0+:13]   = 13'(conn);
    data[13+:8]   = 8'd1;
    data[21+:4]   = 4'(rnd(NUM_PATHS));
    data[28+:20]  = 20'(500 + rnd(3000));
    data[48+:8]   = 8'd1;
    data[64+:32]  = now_ns[31:0] - 32'(2000 + rnd(4000));
    data[128+:32] = now_ns[31:0];
    return data;
  endfunction

  // Observation of the design, only to say how often the cases were
  // reached: a maintenance take of the bank of a waiting record, and the
  // picks in a row in which the feedback candidate kept its bank from a
  // maintenance op, which the issue checker bounds at 2.
  task automatic observe();
    bit [3:0] taken = {4{dut.u_issue.u_pick.m_takes}} & (4'b1 << dut.u_issue.u_pick.m_bank);
    bit hit = dut.u_issue.u_pick.fb_cand_ok && taken[dut.u_issue.u_pick.fb_cand_bank];
    bit kept = dut.u_issue.u_pick.m_ok && dut.u_issue.u_pick.m_takes_fb &&
        !dut.u_issue.u_pick.m_issue;
    if (kept) begin
      kept_picks++;
      kept_run++;
      if (kept_run > worst_kept_run) worst_kept_run = kept_run;
    end else begin
      kept_run = 0;
    end
    // cycles in a row in which a command, or a timeout operation while no
    // command, could issue, which the issue checker bounds at 4
    if (dut.u_issue.u_maint.cmd_ok) cmd_run++;
    else cmd_run = 0;
    if (dut.u_issue.u_maint.tmo_ok && !dut.u_issue.u_maint.cmd_ok) tmo_run++;
    else tmo_run = 0;
    if (cmd_run > worst_cmd_run) worst_cmd_run = cmd_run;
    if (tmo_run > worst_tmo_run) worst_tmo_run = tmo_run;
    // cycles in a row in which grant work needs a bank that feedback wants
    // and does not get it, which the issue checker bounds at 2
    for (int b = 0; b < NUM_BANKS; b++) begin
      bit contended = dut.u_issue.u_pick.grant_needs[b] &&
          dut.u_issue.u_store_issue_checker.fb_wants[b];
      bit gets = (dut.u_issue.u_pick.enq_pick && dut.u_issue.u_pick.enq_pick_bank == b) ||
          (dut.u_issue.u_pick.rel_pick && dut.u_issue.u_pick.rel_pick_bank == b);
      if (contended && !gets) begin
        grant_losses++;
        grant_run[b]++;
        if (grant_run[b] > worst_grant_run) worst_grant_run = grant_run[b];
      end else begin
        grant_run[b] = 0;
      end
    end
    for (int c = 0; c < 3; c++) begin
      if (dut.u_issue.u_pick.fb_valid[c] && !dut.u_issue.u_pick.fb_ok[c]) begin
        held_waiting[int'(dut.u_issue.u_pick.fb_sequence[c])] = 1'b1;
        ever_held[int'(dut.u_issue.u_pick.fb_sequence[c])] = 1'b1;
      end
    end
    if (dut.u_issue.fb_issue && held_waiting.exists(int'(dut.u_issue.fb_issue_sequence))) begin
      held_issue_cycle = cycle;
      held_waiting.delete(int'(dut.u_issue.fb_issue_sequence));
    end
    // a record that issues in place of a candidate that gave its bank up,
    // and a record kept from its s_axis_fb handshake by the port stop
    if (dut.u_issue.u_pick.fb_cand_loses && dut.u_issue.u_pick.fb_stand_in_found) stand_ins++;
    if (fb_hold && s_axis_fb_valid) port_stops++;
    if (hit && dut.u_issue.u_pick.m_kind == 2'd2) timeout_hits++;
    if (hit) takes[int'(dut.u_issue.u_pick.fb_sequence[dut.u_issue.u_pick.fb_first])]++;
    if (dut.scrub_issue) scrubs_issued++;
    if (dut.tmo_issue) timeouts_issued++;
  endtask

  task automatic check_latency();
    if (s_axis_fb_valid && s_axis_fb_ready) begin
      handshake_cycle[handshakes%65536] = cycle;
      handshakes++;
    end
    if (fb_window_valid) begin
      int latency = -1;
      int sequence_number = fb_window_sequence;
      bit held_older = 1'b0;
      if (!handshake_cycle.exists(sequence_number)) begin
        error($sformatf("window update of sequence %0d, which is not outstanding", sequence_number
              ));
      end else begin
        latency = cycle - handshake_cycle[sequence_number];
        // The specification leaves feedback held behind a command or a timeout
        // operation that has waited 64 cycles, and feedback behind such
        // records, without the bound. The issue stage holds records for
        // insert credit as well. A record is excused when it was held, or a
        // held record no younger than it issued after its handshake or is
        // still waiting.
        foreach (held_waiting[other]) begin
          if (16'(sequence_number - other) < 16'h8000) held_older = 1'b1;
        end
        if (ever_held.exists(sequence_number) || held_older ||
            held_issue_cycle >= handshake_cycle[sequence_number]) begin
          held++;
          if (latency > worst_held) worst_held = latency;
          takes.delete(sequence_number);
          latency = -1;
        end
        handshake_cycle.delete(sequence_number);
        ever_held.delete(sequence_number);
      end
      if (latency >= 0) begin
        latency_count[latency]++;
        if (latency > worst) worst = latency;
        if (takes.exists(sequence_number)) begin
          taken_records++;
          if (latency > worst_taken) worst_taken = latency;
        end
        takes.delete(sequence_number);
        if (latency > LIMIT_CYCLES)
          error($sformatf(
                "feedback %0d reached its window update %0d cycles after its handshake",
                sequence_number,
                latency
                ));
      end
    end
    foreach (handshake_cycle[sequence_number]) begin
      if (cycle - handshake_cycle[sequence_number] > LOST_CYCLES) begin
        error($sformatf("feedback %0d never reached its window update", sequence_number));
        handshake_cycle.delete(sequence_number);
      end
    end
  endtask

  // grant work, feedback, the command and the SCRUB of one trial cycle
  task automatic drive();
    if (!s_enq_valid || s_enq_ready) begin
      s_enq_valid <= 1'b0;
      if (node_pool.size() > 0) begin
        int index = rnd(node_pool.size());
        s_enq_valid  <= 1'b1;
        s_enq_conn   <= 13'(HOT_CONNS[rnd(6)]);
        s_enq_length <= 14'(64 + rnd(1400));
        s_enq_node   <= POOL_WIDTH'(node_pool[index]);
        node_pool.delete(index);
      end
    end
    if (!s_rel_valid || s_rel_ready) begin
      s_rel_valid <= 1'b0;
      foreach (calendar_due[i]) begin
        if (calendar_due[i] <= cycle) begin
          s_rel_valid <= 1'b1;
          s_rel_node  <= NODE_WIDTH'(calendar_node[i]);
          calendar_node.delete(i);
          calendar_due.delete(i);
          break;
        end
      end
    end
    if (!s_axis_fb_valid || s_axis_fb_ready) begin
      s_axis_fb_valid <= 1'b0;
      if (trial_cycle >= 16 && trial_cycle < 100 && rnd(100) < feedback_percent) begin
        s_axis_fb_valid <= 1'b1;
        s_axis_fb_data <= feedback(spread && rnd(3) == 0 ? SPREAD_CONNS[rnd(4)] :
                                   HOT_CONNS[rnd(6)]);
      end
    end
    if (s_cmd_valid && s_cmd_ready) s_cmd_valid <= 1'b0;
    if (trial_cycle == command_at) begin
      s_cmd_valid <= 1'b1;
      s_cmd_op <= OP_READ;
      s_cmd_conn <= 13'(CONN_COMMAND);
      command_busy = 1'b1;
    end
    // The walker's contract: urgent after 32 cycles, offered for 61.
    if (scrub_ready[1]) scrub_valid[1] <= 1'b0;
    if (trial_cycle == 0) scrub_valid[1] <= 1'b1;
    scrub_urgent[1] <= scrub_valid[1] && !scrub_ready[1] && trial_cycle + 1 >= SCRUB_URGENT_WAIT;
    if (trial_cycle + 1 == SCRUB_OFFER) begin
      scrub_valid[1]  <= 1'b0;
      scrub_urgent[1] <= 1'b0;
    end
  endtask

  task automatic command(bit [1:0] op, int conn);
    @(posedge clk);
    s_cmd_valid <= 1'b1;
    s_cmd_op <= op;
    s_cmd_conn <= 13'(conn);
    do @(posedge clk); while (!s_cmd_ready);
    s_cmd_valid <= 1'b0;
    do @(posedge clk); while (!cmd_done);
    if (cmd_refused) error($sformatf("command %0d on connection %0d refused", op, conn));
  endtask

  initial begin
    int seed = 1;
    int run_trials = 400;
    int rto_min = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("trials=%d", run_trials));
    spread = $test$plusargs("spread");
    void'($urandom(seed));
    profile = lcc_store_tb_profile_pkg::store_test_profile(NUM_PATHS);
    // With a short timer period and time running fast the timeout operations
    // of the crowded bank take it as well.
    if (!$value$plusargs("time_step=%d", time_step)) time_step = 2;
    if ($value$plusargs("rto_min=%d", rto_min)) begin
      profile[304+:16] = 16'(rto_min);
      profile[320+:4]  = 4'd1;
    end
    for (int i = 0; i < NUM_REQ; i++) node_pool.push_back(i);
    now_ns = 64'd5000;
    s_enq_valid = 1'b0;
    s_axis_fb_valid = 1'b0;
    s_rel_valid = 1'b0;
    s_cmd_valid = 1'b0;
    scrub_valid = '0;
    scrub_urgent = '0;
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    while (!init_done) @(posedge clk);
    foreach (HOT_CONNS[i]) command(OP_OPEN, HOT_CONNS[i]);
    if (spread) foreach (SPREAD_CONNS[i]) command(OP_OPEN, SPREAD_CONNS[i]);
    command(OP_OPEN, CONN_COMMAND);
    repeat (30) @(posedge clk);
    for (trials = 0; trials < run_trials; trials++) begin
      // The command starts its 16-cycle share count a few cycles after
      // s_cmd, so that its take falls either side of the SCRUB's urgent
      // point, and the urgent SCRUB can follow it at once.
      command_at = 4 + rnd(56);
      feedback_percent = 30 + rnd(70);
      for (trial_cycle = 0; trial_cycle < TRIAL_CYCLES; trial_cycle++) begin
        @(posedge clk);
        cycle++;
        now_ns <= now_ns + 64'(time_step);
        observe();
        check_latency();
        // the testbench stands in for the calendar
        if (m_insert_valid) begin
          calendar_node.push_back(m_insert_node);
          calendar_due.push_back(cycle + 2 + rnd(8));
        end
        for (int i = 0; i < 3; i++)
        if (free_valid[i]) node_pool.push_back(free_node[POOL_WIDTH*i+:POOL_WIDTH]);
        if (cmd_done) begin
          command_busy = 1'b0;
          commands_done++;
          if (cmd_refused) error("READ refused");
        end
        drive();
      end
      if (command_busy) error($sformatf("command of trial %0d did not complete", trials));
      command_busy = 1'b0;
    end
    repeat (50) @(posedge clk);
    if (handshake_cycle.size() != 0)
      error($sformatf("%0d feedback records without a window update", handshake_cycle.size()));
    $display("%0d trials, %0d records, %0d commands, %0d SCRUBs and %0d timeout operations issued",
             trials, handshakes, commands_done, scrubs_issued, timeouts_issued);
    $display("%0d timeout operations took the bank of a waiting record", timeout_hits);
    $display("%0d records held or behind a held one, worst %0d cycles", held, worst_held);
    $display("worst latency %0d cycles; %0d records lost their bank to a maintenance take, worst %0d cycles",
             worst, taken_records, worst_taken);
    $display("maintenance ops kept from their bank in %0d picks, at most %0d in a row",
             kept_picks, worst_kept_run);
    $display("could issue in a row: command %0d cycles, timeout operation %0d cycles",
             worst_cmd_run, worst_tmo_run);
    $display("grant work lost a bank it needed to feedback in %0d cycles, at most %0d in a row",
             grant_losses, worst_grant_run);
    $display("%0d stand-ins for a candidate that gave its bank up, %0d cycles of port stop",
             stand_ins, port_stops);
    foreach (latency_count[l]) $display("latency %0d: %0d", l, latency_count[l]);
    // the worst cases of both bounds are reached
    if (worst != LIMIT_CYCLES)
      error($sformatf("worst latency %0d cycles, short of the bound of %0d", worst, LIMIT_CYCLES));
    if (worst_kept_run != KEPT_PICKS)
      error($sformatf("a maintenance take was kept from its bank at most %0d picks in a row, not %0d",
                      worst_kept_run, KEPT_PICKS));
    if ($test$plusargs("require_runs") &&
        (worst_cmd_run != MAINT_RUN_CYCLES || worst_tmo_run != MAINT_RUN_CYCLES))
      error($sformatf("command and timeout operation could issue %0d and %0d cycles in a row, not %0d",
                      worst_cmd_run, worst_tmo_run, MAINT_RUN_CYCLES));
    if ($test$plusargs("require_grant_run") && worst_grant_run != GRANT_LOSSES)
      error($sformatf("grant work lost a bank to feedback at most %0d cycles in a row, not %0d",
                      worst_grant_run, GRANT_LOSSES));
    if ($test$plusargs("require_stand_in") && stand_ins == 0)
      error("no record stood in for a candidate that gave its bank up");
    if ($test$plusargs("require_port_stop") && port_stops == 0)
      error("the port stop never kept a record from its handshake");
    if (rto_min != 0 && timeout_hits == 0)
      error("no timeout operation took the bank of a waiting record");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
