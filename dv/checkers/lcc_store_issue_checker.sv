module lcc_store_issue_checker #(
    parameter CLIENT_DEPTH = 8,
    parameter COUNT_WIDTH  = 4,
    parameter CONN_BITS    = 10
) (
    input wire                     clk,
    input wire                     rst,
    input wire [4*COUNT_WIDTH-1:0] enq_counts,
    input wire [4*COUNT_WIDTH-1:0] rel_counts,
    // feedback candidate of the pick
    input wire                     fb_cand_ok,
    input wire                     fb_cand_lost,
    input wire                     fb_cand_alone,
    input wire                     fb_cand_yields,
    input wire                     fb_cand_loses,
    input wire [              1:0] fb_cand_bank,
    input wire                     fb_cand_is_first,
    // the pick
    input wire                     fb_pick,
    input wire [              1:0] fb_pick_bank,
    input wire                     enq_pick,
    input wire [              1:0] enq_pick_bank,
    input wire                     rel_pick,
    input wire [              1:0] rel_pick_bank,
    input wire [    CONN_BITS-1:0] rel_pick_conn,
    input wire                     m_ok,
    input wire                     m_takes_fb,
    input wire [              1:0] m_bank,
    input wire                     m_issue,
    // maintenance candidates that could issue two cycles on
    input wire                     cmd_could,
    input wire                     tmo_could,
    // the ops issuing
    input wire                     cmd_issue,
    input wire                     tmo_issue,
    input wire                     scrub_issue,
    input wire [              1:0] fb_queue_count,
    input wire [    CONN_BITS-1:0] fb_queue_conn0,
    input wire [    CONN_BITS-1:0] fb_queue_conn1
);

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      assert property (@(posedge clk) disable iff (rst)
          enq_counts[COUNT_WIDTH*bank+:COUNT_WIDTH] <= CLIENT_DEPTH &&
          rel_counts[COUNT_WIDTH*bank+:COUNT_WIDTH] <= CLIENT_DEPTH)
      else $error("bank %0d client queue overflow", bank);
    end
  endgenerate

  // a bank that feedback gives up goes to grant work in the same pick
  fb_yield_to_grant :
  assert property (@(posedge clk) disable iff (rst)
      fb_cand_yields |->
      (enq_pick && enq_pick_bank == fb_cand_bank) || (rel_pick && rel_pick_bank == fb_cand_bank))
  else $error("feedback gave up bank %0d and no grant op took it", fb_cand_bank);

  // A record loses its bank once at most, to grant work or a maintenance op,
  // and never while a younger record past its handshake waits behind it.
  fb_lose_once :
  assert property (@(posedge clk) disable iff (rst) !(fb_cand_loses && fb_cand_lost))
  else $error("feedback record lost bank %0d a second time", fb_cand_bank);
  fb_lose_alone :
  assert property (@(posedge clk) disable iff (rst) fb_cand_loses |-> fb_cand_alone)
  else $error("feedback record lost bank %0d with a record waiting behind it", fb_cand_bank);
  fb_lost_issues :
  assert property (@(posedge clk) disable iff (rst)
      fb_cand_ok && fb_cand_lost |-> fb_pick && fb_cand_is_first && !(m_issue && m_bank == fb_cand_bank))
  else $error("feedback record left at issue after it lost bank %0d once", fb_cand_bank);

  // A command, a timeout operation or an urgent SCRUB takes its bank unless
  // the feedback candidate keeps it, and is kept from it in at most two
  // picks in a row. Another SCRUB leaves its bank to feedback.
  maint_takes :
  assert property (@(posedge clk) disable iff (rst)
      m_ok && m_takes_fb &&
      !(fb_cand_ok && fb_cand_bank == m_bank && (fb_cand_lost || !fb_cand_alone))
      |-> m_issue && !(fb_pick && fb_pick_bank == m_bank))
  else $error("maintenance op left bank %0d to feedback that does not keep it", m_bank);
  scrub_yields :
  assert property (@(posedge clk) disable iff (rst)
      m_ok && !m_takes_fb |-> m_issue == (!(fb_pick && fb_pick_bank == m_bank) &&
      !(enq_pick && enq_pick_bank == m_bank) && !(rel_pick && rel_pick_bank == m_bank)))
  else $error("SCRUB took bank %0d before it was urgent, or left it idle", m_bank);
  maint_kept :
  assert property (@(posedge clk) disable iff (rst) m_issue |-> m_ok)
  else $error("maintenance op issued that could not");
  maint_waits :
  assert property (@(posedge clk) disable iff (rst)
      not (m_ok && m_takes_fb && !m_issue) [* 3])
  else $error("maintenance op kept from bank %0d for three picks", m_bank);
  // A command, and a timeout operation while no command could issue,
  // issues at the latest in the fourth of the cycles in a row in which it
  // could: chosen in the first, picked from the second and kept out at most
  // twice.
  localparam MAINT_ISSUE_CYCLES = 4;
  cmd_issues :
  assert property (@(posedge clk) disable iff (rst)
      not (cmd_could [* MAINT_ISSUE_CYCLES + 1]))
  else $error("command could issue for %0d cycles in a row", MAINT_ISSUE_CYCLES + 1);
  tmo_issues :
  assert property (@(posedge clk) disable iff (rst)
      not ((tmo_could && !cmd_could) [* MAINT_ISSUE_CYCLES + 1]))
  else $error("timeout operation could issue for %0d cycles in a row", MAINT_ISSUE_CYCLES + 1);
  no_grant_on_maint :
  assert property (@(posedge clk) disable iff (rst)
      m_ok && m_takes_fb |->
      !(enq_pick && enq_pick_bank == m_bank) && !(rel_pick && rel_pick_bank == m_bank))
  else $error("grant work picked the maintenance op's bank %0d", m_bank);

  // one maintenance op a cycle
  assert property (@(posedge clk) disable iff (rst) $onehot0({cmd_issue, tmo_issue, scrub_issue}))
  else $error("more than one maintenance op issued");

  // a release never passes queued feedback of its connection
  assert property (@(posedge clk) disable iff (rst)
      rel_pick |->
      !(fb_queue_count > 0 && fb_queue_conn0 == rel_pick_conn) &&
      !(fb_queue_count > 1 && fb_queue_conn1 == rel_pick_conn))
  else $error("release of connection %0d picked past queued feedback", rel_pick_conn);

endmodule

bind lcc_store_issue lcc_store_issue_checker #(
    .CLIENT_DEPTH(8),
    .COUNT_WIDTH (4),
    .CONN_BITS   ($clog2(NUM_CONN))
) u_store_issue_checker (
    .clk(clk),
    .rst(rst),
    .enq_counts({
      u_queues.enq_count_reg[3],
      u_queues.enq_count_reg[2],
      u_queues.enq_count_reg[1],
      u_queues.enq_count_reg[0]
    }),
    .rel_counts({
      u_queues.rel_count_reg[3],
      u_queues.rel_count_reg[2],
      u_queues.rel_count_reg[1],
      u_queues.rel_count_reg[0]
    }),
    .fb_cand_ok(u_pick.fb_cand_ok),
    .fb_cand_lost(u_pick.fb_cand_lost),
    .fb_cand_alone(u_pick.fb_cand_alone),
    .fb_cand_yields(u_pick.fb_cand_yields),
    .fb_cand_loses(u_pick.fb_cand_loses),
    .fb_cand_bank(u_pick.fb_cand_bank),
    .fb_cand_is_first(u_pick.fb_pick == u_pick.fb_first),
    .fb_pick(u_pick.fb_issue_next),
    .fb_pick_bank(u_pick.fb_bank_next),
    .enq_pick(u_pick.enq_pick),
    .enq_pick_bank(u_pick.enq_pick_bank),
    .rel_pick(u_pick.rel_pick),
    .rel_pick_bank(u_pick.rel_pick_bank),
    .rel_pick_conn(u_pick.rel_head[u_pick.rel_pick_bank][$clog2(NUM_CONN)-1:0]),
    .m_ok(u_pick.m_ok),
    .m_takes_fb(u_pick.m_takes_fb),
    .m_bank(u_pick.m_bank),
    .m_issue(u_pick.m_issue),
    .cmd_could(u_maint.cmd_ok),
    .tmo_could(u_maint.tmo_ok),
    .cmd_issue(cmd_issue),
    .tmo_issue(tmo_issue),
    .scrub_issue(scrub_issue),
    .fb_queue_count(u_pick.fb_count_reg),
    .fb_queue_conn0(u_pick.fb_queue_reg[0][$clog2(NUM_CONN)-1:0]),
    .fb_queue_conn1(u_pick.fb_queue_reg[1][$clog2(NUM_CONN)-1:0])
);
