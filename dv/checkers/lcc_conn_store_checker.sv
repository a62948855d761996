module lcc_conn_store_checker #(
    parameter NUM_CONN     = 64,
    parameter INSERT_DEPTH = 32
) (
    input wire                               clk,
    input wire                               rst,
    input wire [                        3:0] issue_fb,
    input wire [                        3:0] issue_enq,
    input wire [                        3:0] issue_rel,
    input wire [                        3:0] issue_cmd,
    input wire [                        3:0] record_write,
    input wire [                       27:0] aux_write,
    input wire [                        3:0] queue_write,
    input wire [                        3:0] pacing_write,
    input wire [                        3:0] pacing_aux_write,
    input wire [ 4*($clog2(NUM_CONN)-2)-1:0] record_write_addr,
    input wire [28*($clog2(NUM_CONN)-2)-1:0] aux_write_addr,
    input wire [ 4*($clog2(NUM_CONN)-2)-1:0] queue_write_addr,
    input wire [ 4*($clog2(NUM_CONN)-2)-1:0] pacing_write_addr,
    input wire [ 4*($clog2(NUM_CONN)-2)-1:0] pacing_aux_write_addr,
    input wire [     $clog2(INSERT_DEPTH):0] insert_count,
    input wire [     $clog2(INSERT_DEPTH):0] insert_free,
    input wire [     $clog2(INSERT_DEPTH):0] insert_free_held,
    input wire [     $clog2(INSERT_DEPTH):0] insert_issued,
    input wire                               timeout_pending,
    input wire                               timeout_next,
    input wire                               timeout_issue,
    input wire [                        4:0] window_push_valid,
    input wire [                        9:0] window_push_bank,
    input wire [ 5*($clog2(NUM_CONN)-2)-1:0] window_push_addr,
    input wire [                      329:0] window_push_data,
    input wire [                        2:0] window_search_valid,
    input wire [                        5:0] window_search_bank,
    input wire [ 3*($clog2(NUM_CONN)-2)-1:0] window_search_addr,
    input wire [                      263:0] window_search_data,
    input wire                               fb_valid,
    input wire                               fb_behind,
    input wire                               fb_accept,
    input wire [                       15:0] fb_accept_sequence,
    input wire [       $clog2(NUM_CONN)-1:0] fb_accept_conn,
    input wire                               fb_accept_in_range,
    input wire                               fb_issue,
    input wire [       $clog2(NUM_CONN)-1:0] fb_issue_conn,
    input wire                               fb_issue_in_range,
    input wire [                       15:0] fb_issue_sequence,
    input wire                               cmd_accept,
    input wire [       $clog2(NUM_CONN)-1:0] cmd_conn,
    input wire                               cmd_issue,
    input wire                               tmo_issue,
    input wire [       $clog2(NUM_CONN)-1:0] tmo_conn,
    input wire                               tmo_holds_fb,
    input wire                               tmo_pending,
    input wire                               enq_accept,
    input wire [       $clog2(NUM_CONN)-1:0] enq_accept_conn,
    input wire                               enq_accept_earlier,
    input wire                               intake_earlier,
    input wire [       $clog2(NUM_CONN)-1:0] enq_issue_conn,
    input wire                               arrival_credit_ok,
    input wire                               fb_window_valid,
    input wire [                       15:0] fb_window_sequence
);

  // nothing is checked before the first reset
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  final begin
    reset_seen_by_end :
    assert (reset_seen)
    else $error("no reset seen, so nothing was checked");
  end

  localparam ADDR_WIDTH = $clog2(NUM_CONN) - 2;
  localparam CONN_BITS = $clog2(NUM_CONN);
  // The record is picked in the cycle it reaches s_fb, or in the next cycle
  // when it loses its bank once, and issues in the cycle after its pick.
  localparam FB_WINDOW_BUDGET = 10;
  // from the s_axis_fb handshake, in front of the intake skid
  localparam FB_HANDSHAKE_BUDGET = 12;
  localparam CMD_FB_HOLD_WAIT = 64;
  localparam CMD_SEEN_CYCLES = 2;
  // the issue cycle and the two feedback records of the connection that the
  // queue can hold ahead of a record
  localparam TIMEOUT_HOLD = 3;
  localparam CMD_START_BOUND = 98;

  // one op per bank and cycle, so each bank array sees at most one read
  genvar bank;
  genvar group;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      assert property (@(posedge clk) disable iff (rst || !reset_seen) $onehot0(
          {issue_fb[bank], issue_enq[bank], issue_rel[bank], issue_cmd[bank]}
      ))
      else $error("bank %0d issued two ops in one cycle", bank);
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          aux_write[bank] == record_write[bank] && aux_write[4+bank] == record_write[bank] &&
          aux_write[8+bank] == record_write[bank] && aux_write[12+bank] == record_write[bank] &&
          aux_write[16+bank] == record_write[bank])
      else $error("bank %0d record fields not final together at the write stage", bank);
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          aux_write[20+bank] == queue_write[bank] && aux_write[24+bank] == queue_write[bank])
      else $error("bank %0d queue fields not final together at the write stage", bank);
      assert property (@(posedge clk) disable iff (rst || !reset_seen) pacing_aux_write[bank] == pacing_write[bank])
      else $error("bank %0d pacing fields not final together at the write stage", bank);
      for (group = 0; group < 7; group = group + 1) begin : g_group
        assert property (@(posedge clk) disable iff (rst || !reset_seen)
            aux_write[4*group+bank] |->
            aux_write_addr[(4*group+bank)*ADDR_WIDTH+:ADDR_WIDTH] ==
            (group < 5 ? record_write_addr[bank*ADDR_WIDTH+:ADDR_WIDTH] :
                         queue_write_addr[bank*ADDR_WIDTH+:ADDR_WIDTH]))
        else $error("bank %0d field group %0d writes another entry than its array", bank, group);
      end
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          pacing_aux_write[bank] |->
          pacing_aux_write_addr[bank*ADDR_WIDTH+:ADDR_WIDTH] ==
          pacing_write_addr[bank*ADDR_WIDTH+:ADDR_WIDTH])
      else $error("bank %0d release field writes another entry than the pacing array", bank);
    end
  endgenerate

  // credits
  assert property (@(posedge clk) disable iff (rst || !reset_seen) insert_count + insert_free <= INSERT_DEPTH)
  else $error("insert credits negative: %0d queued, %0d free", insert_count, insert_free);
  // The held free count still includes the last cycle's issues, which it
  // subtracts a cycle later.
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      insert_issued <= insert_free_held && insert_free == insert_free_held - insert_issued)
  else
    $error(
        "insert credits: %0d held, %0d issued last cycle, %0d free",
        insert_free_held,
        insert_issued,
        insert_free
    );
  assert property (@(posedge clk) disable iff (rst || !reset_seen) timeout_next |-> timeout_pending)
  else $error("fired node waits in the next place with none pending");
  assert property (@(posedge clk) disable iff (rst || !reset_seen) timeout_issue |-> timeout_pending)
  else $error("timeout operation issued with no fired node pending");
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      timeout_pending && !timeout_issue |=> timeout_pending)
  else $error("fired node dropped before its timeout operation issued");

  // forwarding invariant on the window fields: a reader's merged value equals the last
  // value pushed for its connection
  reg [65:0] window_shadow[0:NUM_CONN-1];
  integer port;
  integer index;
  reg accept_in_range[0:65535];

  // A feedback record beyond NUM_CONN reads the entry of its low connection
  // bits, but it is dropped and no operation waits for it, so the value it
  // merges is not used and not checked.
  always @(posedge clk) begin
    if (rst) begin
      for (index = 0; index < NUM_CONN; index = index + 1) window_shadow[index] <= 66'd0;
    end else if (reset_seen) begin
      for (port = 0; port < 3; port = port + 1) begin
        if (window_search_valid[port] &&
            !(port == 0 && fb_window_valid && !accept_in_range[fb_window_sequence])) begin
          index = {window_search_addr[port*ADDR_WIDTH+:ADDR_WIDTH], window_search_bank[2*port+:2]};
          assert (window_search_data[88*port+:66] == window_shadow[index])
          else
            $error(
                "reader %0d of connection %0d merged window %h, last written %h",
                port,
                index,
                window_search_data[88*port+:66],
                window_shadow[index]
            );
        end
      end
      // pushers FB, ENQ, REL, CMD and the timeout operation
      for (port = 0; port < 5; port = port + 1) begin
        if (window_push_valid[port]) begin
          window_shadow[{
            window_push_addr[port*ADDR_WIDTH+:ADDR_WIDTH], window_push_bank[2*port+:2]
          }] <= window_push_data[66*port+:66];
        end
      end
    end
  end

  // Feedback of a command's connection may wait at issue once the command
  // has waited 64 counted cycles, counted from the second cycle after its
  // s_cmd handshake, in which the issue logic first sees it, until the
  // cycle in which it issues, and only in counted cycles. The issue logic
  // picks the ops of a cycle in the cycle before, so a record that issues
  // is checked against the hold of the cycle before. The CSR block adds 2
  // cycles from the CMD_CTRL write handshake to s_cmd, which leaves 98 of
  // the 100 cycles for the start. A cycle does not count while the command
  // waits for an arrival of its connection queued before it and either
  // arrival operations have no output place or the head arrival of its bank
  // waits behind a timeout operation. Nor does a cycle in which the intake
  // still holds a request of its connection taken before the command's
  // handshake. The requests taken before it that reach s_enq while it waits
  // come marked as earlier, and it waits for those of its connection as for
  // the ones queued before it.
  integer accept_cycle[0:65535];
  integer accept_held[0:65535];
  reg [CONN_BITS-1:0] accept_conn[0:65535];
  integer cycle;
  integer cmd_accept_cycle;
  integer held_cycles[0:NUM_CONN-1];
  integer conn_index;
  reg cmd_waiting;
  reg [CONN_BITS-1:0] cmd_conn_reg;
  integer arrival_queue[0:3][$];
  integer cmd_older;
  integer cmd_held_back_cycles;
  integer issued_conn;
  integer older_count;
  reg cmd_held_back;
  reg fb_held_sampled;
  reg fb_held_picked;
  reg tmo_holds_fb_last;
  // the timeout operation as the issue logic sees it, a cycle after the
  // timeout unit offers it
  reg tmo_seen;
  reg [CONN_BITS-1:0] tmo_seen_conn;
  wire cmd_seen = cmd_waiting && cycle - cmd_accept_cycle >= CMD_SEEN_CYCLES;
  always @* begin
    cmd_held_back = cmd_seen && intake_earlier;
    if (cmd_seen && cmd_older != 0) begin
      if (!arrival_credit_ok) cmd_held_back = 1'b1;
      if (tmo_seen && tmo_seen_conn[1:0] == cmd_conn_reg[1:0] &&
          arrival_queue[cmd_conn_reg[1:0]].size() != 0 &&
          arrival_queue[cmd_conn_reg[1:0]][0] == tmo_seen_conn)
        cmd_held_back = 1'b1;
    end
  end
  wire fb_held_now = cmd_seen && !cmd_issue && !cmd_held_back &&
      cycle - cmd_accept_cycle - CMD_SEEN_CYCLES - cmd_held_back_cycles >= CMD_FB_HOLD_WAIT;

  // A command starts only once the intake holds no request of its connection
  // taken before it.
  cmd_after_intake :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cmd_issue |-> !intake_earlier)
  else
    $error("command of connection %0d started with an earlier request in the intake", cmd_conn_reg);

  integer window_budget;

  // a record accepted this cycle is not yet in accept_conn
  function automatic [CONN_BITS-1:0] accept_conn_now(integer sequence_number);
    if (fb_accept && sequence_number == fb_accept_sequence) return fb_accept_conn;
    return accept_conn[sequence_number];
  endfunction
  function automatic bit in_range_now(integer sequence_number);
    if (fb_accept && sequence_number == fb_accept_sequence) return fb_accept_in_range;
    return accept_in_range[sequence_number];
  endfunction
  // Feedback of a connection also waits behind its timeout operation once
  // that has waited 64 cycles, and the records held then issue one a cycle
  // after it. Feedback does not wait behind a timeout operation in flight.
  integer timeout_hold_left;
  reg [CONN_BITS-1:0] timeout_hold_conn;
  // A record issues within a cycle of s_fb unless another record goes
  // first: an older one, or a younger one that stands in for an older one
  // that gave its bank up. Each cycle in which an older record issues while
  // the record waits at issue is credited to it, and so is each cycle in
  // which a younger one issues while its connection is not held.
  integer ahead[0:65535];
  integer passed[0:65535];
  reg waiting_held;
  integer waiting[$];
  integer waiting_index;
  integer issued_sequence;
  integer waiting_age;
  // Handshake cycles are told by the records that appear on s_fb and behind
  // it, since the intake skid shows a record the cycle after its handshake.
  // Records that passed the handshake while a held record was queued, or
  // before one issued, wait behind the hold and are not held to the
  // handshake bound. A held record that is still queued at a record's window
  // update, or issues in that cycle, issues after that record's handshake.
  integer handshake_queue[$];
  integer handshake_of[0:65535];
  integer visible_last;
  integer accepted_last;
  integer appeared;
  integer held_issue_last;
  reg record_held[0:65535];
  reg hold_conn_now;
  reg held_queued;

  always @(posedge clk) begin
    if (rst) begin
      cycle <= 0;
      for (conn_index = 0; conn_index < NUM_CONN; conn_index = conn_index + 1) begin
        held_cycles[conn_index] <= 0;
      end
      cmd_waiting <= 1'b0;
      fb_held_picked <= 1'b0;
      tmo_holds_fb_last <= 1'b0;
      tmo_seen <= 1'b0;
      timeout_hold_left <= 0;
      waiting.delete();
      handshake_queue.delete();
      visible_last <= 0;
      accepted_last <= 0;
      held_issue_last <= -1;
      for (conn_index = 0; conn_index < 4; conn_index = conn_index + 1) begin
        arrival_queue[conn_index].delete();
      end
    end else if (reset_seen) begin
      // sampled before the arrival queues below change
      fb_held_sampled = fb_held_now;
      fb_held_picked <= fb_held_now;
      tmo_holds_fb_last <= tmo_holds_fb;
      tmo_seen <= tmo_pending && !tmo_issue;
      tmo_seen_conn <= tmo_conn;
      cycle <= cycle + 1;
      if (fb_held_now) held_cycles[cmd_conn_reg] <= held_cycles[cmd_conn_reg] + 1;
      if (tmo_holds_fb || tmo_issue) held_cycles[tmo_conn] <= held_cycles[tmo_conn] + 1;
      if (timeout_hold_left != 0)
        held_cycles[timeout_hold_conn] <= held_cycles[timeout_hold_conn] + 1;
      if (tmo_issue && tmo_holds_fb_last) begin
        timeout_hold_left <= TIMEOUT_HOLD - 1;
        timeout_hold_conn <= tmo_conn;
      end else if (timeout_hold_left != 0) begin
        timeout_hold_left <= timeout_hold_left - 1;
      end
      // arrivals queued at issue, in order within a bank
      if (cmd_held_back) cmd_held_back_cycles <= cmd_held_back_cycles + 1;
      if (issue_enq != 4'd0) begin
        if (arrival_queue[enq_issue_conn[1:0]].size() == 0) begin
          $error("arrival of connection %0d issued with none queued", enq_issue_conn);
        end else begin
          issued_conn = arrival_queue[enq_issue_conn[1:0]].pop_front();
          assert (issued_conn == enq_issue_conn)
          else
            $error(
                "arrival of connection %0d issued ahead of one of connection %0d",
                enq_issue_conn,
                issued_conn
            );
        end
      end
      if (cmd_waiting && !cmd_accept) begin
        older_count = cmd_older;
        if (issue_enq != 4'd0 && enq_issue_conn == cmd_conn_reg && older_count != 0)
          older_count = older_count - 1;
        if (enq_accept && enq_accept_earlier && enq_accept_conn == cmd_conn_reg)
          older_count = older_count + 1;
        cmd_older <= older_count;
      end
      if (enq_accept) arrival_queue[enq_accept_conn[1:0]].push_back(enq_accept_conn);
      if (cmd_accept) begin
        cmd_waiting <= 1'b1;
        cmd_accept_cycle <= cycle;
        cmd_conn_reg <= cmd_conn;
        cmd_held_back_cycles <= 0;
        older_count = 0;
        foreach (arrival_queue[cmd_conn[1:0]][position]) begin
          if (arrival_queue[cmd_conn[1:0]][position] == cmd_conn) older_count = older_count + 1;
        end
        cmd_older <= older_count;
      end else if (cmd_issue) begin
        cmd_waiting <= 1'b0;
      end
      if (cmd_issue) begin
        assert (cmd_waiting && cycle - cmd_accept_cycle - cmd_held_back_cycles <= CMD_START_BOUND)
        else
          $error(
              "command started %0d cycles after its handshake, %0d of them with an earlier arrival held back",
              cycle - cmd_accept_cycle,
              cmd_held_back_cycles
          );
        assert (cmd_older == 0)
        else $error("command of connection %0d issued ahead of an earlier arrival", cmd_conn_reg);
      end
      if (fb_issue) begin
        assert (!(fb_held_picked && fb_issue_in_range && fb_issue_conn == cmd_conn_reg))
        else $error("feedback of connection %0d issued past a long-waiting command", fb_issue_conn);
      end
      // handshakes of the records that appear this cycle
      appeared = fb_valid + fb_behind - visible_last + accepted_last;
      visible_last  <= fb_valid + fb_behind;
      accepted_last <= fb_accept;
      assert (appeared >= 0 && appeared <= 1)
      else $error("%0d feedback records appeared at s_fb in one cycle", appeared);
      if (appeared == 1) handshake_queue.push_back(cycle - 1);
      // A record that issues now was picked in the cycle before, so it went
      // ahead of the records waiting then, but not of one accepted now.
      if (fb_issue) begin
        issued_sequence = fb_issue_sequence;
        if (record_held[issued_sequence]) held_issue_last <= cycle;
        for (
            waiting_index = waiting.size() - 1;
            waiting_index >= 0;
            waiting_index = waiting_index - 1
        ) begin
          waiting_age = 16'(waiting[waiting_index] - issued_sequence);
          waiting_held = (fb_held_sampled &&
                          accept_conn_now(waiting[waiting_index]) == cmd_conn_reg) ||
              (tmo_holds_fb && accept_conn_now(waiting[waiting_index]) == tmo_conn);
          if (waiting_age == 0) waiting.delete(waiting_index);
          else if (waiting_age < 32768)
            ahead[waiting[waiting_index]] = ahead[waiting[waiting_index]] + 1;
          else if (!waiting_held)
            passed[waiting[waiting_index]] = passed[waiting[waiting_index]] + 1;
        end
      end
      if (fb_accept) begin
        accept_cycle[fb_accept_sequence] <= cycle;
        accept_held[fb_accept_sequence] <= held_cycles[fb_accept_conn];
        accept_conn[fb_accept_sequence] <= fb_accept_conn;
        accept_in_range[fb_accept_sequence] <= fb_accept_in_range;
        ahead[fb_accept_sequence] = 0;
        passed[fb_accept_sequence] = 0;
        record_held[fb_accept_sequence] = 1'b0;
        if (handshake_queue.size() == 0) begin
          $error("feedback %0d accepted on s_fb with no handshake before it", fb_accept_sequence);
          handshake_of[fb_accept_sequence] = cycle - 1;
        end else begin
          handshake_of[fb_accept_sequence] = handshake_queue.pop_front();
        end
        waiting.push_back(fb_accept_sequence);
      end
      // Records of a held connection, including one accepted this cycle,
      // are marked, and so is the cycle in which one of them issues.
      foreach (waiting[position]) begin
        hold_conn_now = (fb_held_sampled && accept_conn_now(waiting[position]) == cmd_conn_reg) ||
            (tmo_holds_fb && accept_conn_now(waiting[position]) == tmo_conn);
        if (in_range_now(waiting[position]) && hold_conn_now) record_held[waiting[position]] = 1'b1;
      end
      if (fb_window_valid) begin
        held_queued = fb_issue && record_held[issued_sequence] &&
            16'(fb_window_sequence - issued_sequence) < 16'h8000;
        foreach (waiting[position]) begin
          if (record_held[waiting[position]] &&
              16'(fb_window_sequence - waiting[position]) < 16'h8000)
            held_queued = 1'b1;
        end
        // a record beyond NUM_CONN belongs to no connection and is never held
        window_budget = FB_WINDOW_BUDGET + ahead[fb_window_sequence] + passed[fb_window_sequence];
        if (accept_in_range[fb_window_sequence])
          window_budget = window_budget + held_cycles[accept_conn[fb_window_sequence]] -
              accept_held[fb_window_sequence];
        assert (cycle - accept_cycle[fb_window_sequence] <= window_budget)
        else
          $error(
              "feedback %0d reached its window update after %0d cycles",
              fb_window_sequence,
              cycle - accept_cycle[fb_window_sequence]
          );
        if (held_issue_last < handshake_of[fb_window_sequence] && ahead[fb_window_sequence] == 0 &&
            !record_held[fb_window_sequence] && !held_queued) begin
          assert (cycle - handshake_of[fb_window_sequence] <= FB_HANDSHAKE_BUDGET)
          else
            $error(
                "feedback %0d reached its window update %0d cycles after its handshake",
                fb_window_sequence,
                cycle - handshake_of[fb_window_sequence]
            );
        end
      end
    end
  end

endmodule

bind lcc_conn_store lcc_conn_store_checker #(
    .NUM_CONN    (NUM_CONN),
    .INSERT_DEPTH(INSERT_DEPTH)
) u_conn_store_checker (
    .clk(clk),
    .rst(rst),
    .issue_fb({4{fb_issue}} & (4'b1 << fb_issue_bank)),
    .issue_enq({4{enq_issue}} & (4'b1 << enq_issue_bank)),
    .issue_rel({4{rel_issue}} & (4'b1 << rel_issue_bank)),
    .issue_cmd(({4{cmd_issue}} & (4'b1 << cmd_conn[1:0])) |
               ({4{tmo_issue}} & (4'b1 << tmo_conn[1:0])) |
               ({4{scrub_issue}} & (4'b1 << scrub_issue_bank))),
    .record_write(u_datapath.record_wr_valid),
    .aux_write({
      u_datapath.u_queue_fields.aux_write_valid, u_datapath.u_record_fields.aux_write_valid
    }),
    .queue_write(u_datapath.queue_wr_valid),
    .pacing_write(u_datapath.pacing_wr_valid),
    .pacing_aux_write(u_datapath.u_queue_fields.pacing_aux_valid),
    .record_write_addr(u_datapath.record_wr_addr),
    .aux_write_addr({
      u_datapath.u_queue_fields.aux_write_addr, u_datapath.u_record_fields.aux_write_addr
    }),
    .queue_write_addr(u_datapath.queue_wr_addr),
    .pacing_write_addr(u_datapath.pacing_wr_addr),
    .pacing_aux_write_addr(u_datapath.u_queue_fields.pacing_aux_addr),
    .insert_count(u_insert.insert_count_reg),
    .insert_free(u_insert.free_count),
    .insert_free_held(u_insert.insert_free_reg),
    .insert_issued(u_insert.issued_count + u_insert.issuing_count),
    .timeout_pending(u_timeout.pending_reg),
    .timeout_next(u_timeout.next_reg),
    .timeout_issue(tmo_issue),
    .window_push_valid(u_datapath.u_record_fields.u_window.push_valid),
    .window_push_bank(u_datapath.u_record_fields.u_window.push_bank),
    .window_push_addr(u_datapath.u_record_fields.u_window.push_addr),
    .window_push_data(u_datapath.u_record_fields.u_window.push_data),
    // Feedback is checked on the window it applies at stage 8, which joins
    // its stage-7 search with the value of the operation one stage ahead.
    .window_search_valid({
      u_datapath.u_record_fields.rel_valid[8],
      u_datapath.u_record_fields.enq_valid[8],
      u_datapath.u_feedback_pipeline.fb_valid_reg[8]
    }),
    .window_search_bank({
      u_datapath.u_record_fields.rel_bank[8],
      u_datapath.u_record_fields.enq_bank[8],
      u_datapath.u_record_fields.fb_bank[8]
    }),
    .window_search_addr({
      u_datapath.u_record_fields.rel_addr[8],
      u_datapath.u_record_fields.enq_addr[8],
      u_datapath.u_record_fields.fb_addr[8]
    }),
    .window_search_data({
      u_datapath.window_value[88+:176], 22'd0, u_datapath.u_feedback_pipeline.u_window.window_reg
    }),
    .fb_valid(s_fb_valid),
    .fb_behind(s_fb_behind),
    .fb_accept(u_issue.u_pick.fb_accept_in),
    .fb_accept_sequence(u_issue.u_pick.fb_accept_count_reg),
    .fb_accept_conn(s_fb_data[CONN_BITS-1:0]),
    .fb_accept_in_range({1'b0, s_fb_data[CONN_FIELD_WIDTH-1:0]} < NUM_CONN),
    .fb_issue(fb_issue),
    .fb_issue_conn(fb_issue_data[CONN_BITS-1:0]),
    .fb_issue_in_range({1'b0, fb_issue_data[CONN_FIELD_WIDTH-1:0]} < NUM_CONN),
    .fb_issue_sequence(fb_issue_sequence),
    .cmd_accept(u_maint.cmd_accept_in && u_maint.cmd_in_range),
    .cmd_conn(s_cmd_conn[CONN_BITS-1:0]),
    .cmd_issue(cmd_issue),
    .tmo_issue(tmo_issue),
    .tmo_conn(tmo_conn),
    .tmo_holds_fb(u_issue.u_maint.tmo_holds_fb),
    .tmo_pending(tmo_pending),
    .enq_accept(s_enq_valid && s_enq_ready),
    .enq_accept_conn(s_enq_conn[CONN_BITS-1:0]),
    .enq_accept_earlier(s_enq_earlier),
    .intake_earlier(intake_earlier),
    .enq_issue_conn({enq_issue_entry[CONN_BITS-3:0], enq_issue_bank}),
    .arrival_credit_ok(out_credit_ok[0]),
    .fb_window_valid(fb_window_valid),
    .fb_window_sequence(fb_window_sequence)
);
