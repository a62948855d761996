`include "dv/checkers/lcc_store_issue_latency.svh"

module lcc_store_issue_checker #(
    parameter CLIENT_DEPTH = 8,
    parameter COUNT_WIDTH  = 4,
    parameter CONN_BITS    = 10
) (
    input wire                     clk,
    input wire                     rst,
    input wire [4*COUNT_WIDTH-1:0] enq_counts,
    input wire [4*COUNT_WIDTH-1:0] rel_counts,
    // the feedback port and the intake skid's second entry
    input wire                     s_fb_valid,
    input wire                     s_fb_ready,
    input wire                     s_fb_behind,
    input wire [             15:0] fb_accept_sequence,
    // feedback candidates of the pick, oldest first: the queue and s_fb
    input wire [              2:0] fb_valid,
    input wire [              2:0] fb_ok,
    input wire [             15:0] fb_sequence0,
    input wire [             15:0] fb_sequence1,
    input wire [             15:0] fb_sequence2,
    input wire [              1:0] fb_bank0,
    input wire [              1:0] fb_bank1,
    input wire [              1:0] fb_bank2,
    // the candidate of the pick
    input wire                     fb_cand_ok,
    input wire                     fb_cand_lost,
    input wire                     fb_cand_late,
    input wire                     fb_cand_keeps,
    input wire                     fb_cand_yields,
    input wire                     fb_cand_loses,
    input wire [              1:0] fb_cand_bank,
    input wire [             15:0] fb_cand_sequence,
    input wire                     fb_stand_in_found,
    // the pick
    input wire                     fb_pick,
    input wire [              1:0] fb_pick_bank,
    input wire [             15:0] fb_pick_sequence,
    input wire                     enq_pick,
    input wire [              1:0] enq_pick_bank,
    input wire                     rel_pick,
    input wire [              1:0] rel_pick_bank,
    input wire [    CONN_BITS-1:0] rel_pick_conn,
    // the command candidate, and whether the intake still holds a request of
    // its connection taken before it
    input wire                     cmd_cand_valid,
    input wire [    CONN_BITS-1:0] cmd_cand_conn,
    input wire                     intake_earlier,
    input wire [              3:0] grant_needs,
    input wire [              3:0] grant_lost,
    input wire                     m_ok,
    input wire                     m_takes_fb,
    input wire [              1:0] m_bank,
    input wire                     m_issue,
    // maintenance candidates that could issue two cycles on
    input wire                     cmd_could,
    input wire                     tmo_could,
    // the ops issuing
    input wire                     fb_issue,
    input wire [             15:0] fb_issue_sequence,
    input wire                     cmd_issue,
    input wire                     tmo_issue,
    input wire                     scrub_issue,
    input wire [              1:0] fb_queue_count,
    input wire [    CONN_BITS-1:0] fb_queue_conn0,
    input wire [    CONN_BITS-1:0] fb_queue_conn1,
    input wire                     fb_hold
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

  // The bounds of the specification's Ordering section, as the store issue
  // proofs state them (doc/formal.rst, Store issue).
  localparam int PICK_BOUND = 3;
  localparam int MAINT_KEPT = 2;
  localparam int MAINT_ISSUE_CYCLES = 4;
  localparam int GRANT_LOSSES = 2;

  // banks that a feedback record that could issue wants
  wire [3:0] fb_wants = ({4{fb_ok[0]}} & (4'b1 << fb_bank0)) |
      ({4{fb_ok[1]}} & (4'b1 << fb_bank1)) | ({4{fb_ok[2]}} & (4'b1 << fb_bank2));
  wire maint_takes_cand = m_ok && m_takes_fb && m_bank == fb_cand_bank;
  wire stand_in = fb_pick && fb_pick_sequence != fb_cand_sequence;

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          enq_counts[COUNT_WIDTH*bank+:COUNT_WIDTH] <= CLIENT_DEPTH &&
          rel_counts[COUNT_WIDTH*bank+:COUNT_WIDTH] <= CLIENT_DEPTH)
      else $error("bank %0d client queue overflow", bank);

      // Grant work gets a bank that feedback wants in at least one of any
      // GRANT_LOSSES + 1 cycles in a row in which it needs it.
      grant_share :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          not (grant_needs[bank] && fb_wants[bank] &&
               !(enq_pick && enq_pick_bank == bank) && !(rel_pick && rel_pick_bank == bank))
              [* GRANT_LOSSES + 1])
      else $error("grant work lost bank %0d to feedback %0d cycles in a row", bank, GRANT_LOSSES + 1);
    end
  endgenerate

  // a bank that feedback gives up goes to grant work in the same pick
  fb_yield_to_grant :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      fb_cand_yields |->
      (enq_pick && enq_pick_bank == fb_cand_bank) || (rel_pick && rel_pick_bank == fb_cand_bank))
  else $error("feedback gave up bank %0d and no grant op took it", fb_cand_bank);

  // A record loses its bank once at most, to grant work or a maintenance op,
  // and only when the wait makes no record late. Once it has lost a cycle
  // it issues.
  fb_lose_once :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(fb_cand_loses && fb_cand_lost))
  else $error("feedback record lost bank %0d a second time", fb_cand_bank);
  fb_lose_in_time :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) fb_cand_loses |-> !fb_cand_late)
  else $error("feedback record lost bank %0d although a record would be late", fb_cand_bank);
  fb_lost_issues :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      fb_cand_ok && fb_cand_lost |->
      fb_pick && !stand_in && !(m_issue && m_bank == fb_cand_bank))
  else $error("feedback record left at issue after it had lost bank %0d", fb_cand_bank);

  // A stand-in issues only in place of a candidate that gives its bank up,
  // on a bank that grant work does not need and the maintenance op does not
  // take, which is never the candidate's bank.
  fb_stand_in_on_loss :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      stand_in |-> fb_cand_loses && fb_stand_in_found)
  else $error("feedback record %0d issued past the candidate %0d that kept its bank",
              fb_pick_sequence, fb_cand_sequence);
  fb_stand_in_bank :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      stand_in |-> fb_pick_bank != fb_cand_bank && !grant_needs[fb_pick_bank] &&
      !(m_ok && m_takes_fb && m_bank == fb_pick_bank))
  else $error("stand-in took bank %0d that another client needs", fb_pick_bank);
  fb_stand_in_used :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      fb_cand_loses && fb_stand_in_found |-> stand_in)
  else $error("candidate gave bank %0d up and its stand-in did not issue", fb_cand_bank);

  // The port stop follows, a cycle later, a candidate that kept a bank that
  // grant work or the maintenance op would otherwise have taken.
  wire owed_keep = fb_cand_ok && fb_cand_keeps &&
      ((grant_needs[fb_cand_bank] && grant_lost[fb_cand_bank]) || maint_takes_cand);
  fb_hold_after_owed :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) fb_hold == $past(owed_keep))
  else $error("feedback port stop does not follow a kept bank");

  // A command, a timeout operation or an urgent SCRUB takes its bank unless
  // the feedback candidate keeps it, and is kept from it in at most
  // MAINT_KEPT picks in a row. Another SCRUB leaves its bank to feedback.
  maint_takes :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_ok && m_takes_fb && !(fb_cand_keeps && fb_cand_bank == m_bank)
      |-> m_issue && !(fb_pick && fb_pick_bank == m_bank))
  else $error("maintenance op left bank %0d to feedback that does not keep it", m_bank);
  scrub_yields :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_ok && !m_takes_fb |-> m_issue == (!(fb_pick && fb_pick_bank == m_bank) &&
      !(enq_pick && enq_pick_bank == m_bank) && !(rel_pick && rel_pick_bank == m_bank)))
  else $error("SCRUB took bank %0d before it was urgent, or left it idle", m_bank);
  maint_kept :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_issue |-> m_ok)
  else $error("maintenance op issued that could not");
  maint_waits :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      not (m_ok && m_takes_fb && !m_issue) [* MAINT_KEPT + 1])
  else $error("maintenance op kept from bank %0d for %0d picks", m_bank, MAINT_KEPT + 1);
  // A command, and a timeout operation while no command could issue,
  // issues at the latest in the fourth of the cycles in a row in which it
  // could: chosen in the first, picked from the second and kept out at most
  // twice.
  cmd_issues :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      not (cmd_could [* MAINT_ISSUE_CYCLES + 1]))
  else $error("command could issue for %0d cycles in a row", MAINT_ISSUE_CYCLES + 1);
  tmo_issues :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      not ((tmo_could && !cmd_could) [* MAINT_ISSUE_CYCLES + 1]))
  else $error("timeout operation could issue for %0d cycles in a row", MAINT_ISSUE_CYCLES + 1);
  no_grant_on_maint :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_ok && m_takes_fb |->
      !(enq_pick && enq_pick_bank == m_bank) && !(rel_pick && rel_pick_bank == m_bank))
  else $error("grant work picked the maintenance op's bank %0d", m_bank);

  // one maintenance op a cycle
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $onehot0(
      {cmd_issue, tmo_issue, scrub_issue}
  ))
  else $error("more than one maintenance op issued");

  // A release passes a waiting command of its connection only while the
  // intake holds an earlier request of that connection, which may wait for
  // the pool node that the release frees.
  rel_behind_cmd :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      rel_pick && cmd_cand_valid && rel_pick_conn == cmd_cand_conn |-> intake_earlier)
  else $error("release of connection %0d picked past its waiting command", rel_pick_conn);

  // a release never passes queued feedback of its connection
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      rel_pick |->
      !(fb_queue_count > 0 && fb_queue_conn0 == rel_pick_conn) &&
      !(fb_queue_count > 1 && fb_queue_conn1 == rel_pick_conn))
  else $error("release of connection %0d picked past queued feedback", rel_pick_conn);

  // feedback latency
  logic issue_late;
  logic [15:0] issue_late_sequence;
  longint issue_latency;

  lcc_store_issue_latency #(
      .PICK_BOUND(PICK_BOUND)
  ) u_latency (
      .clk               (clk),
      .rst               (rst),
      .fb_valid          (fb_valid),
      .fb_ok             (fb_ok),
      .fb_sequence0      (fb_sequence0),
      .fb_sequence1      (fb_sequence1),
      .fb_sequence2      (fb_sequence2),
      .s_fb_valid        (s_fb_valid),
      .s_fb_ready        (s_fb_ready),
      .s_fb_behind       (s_fb_behind),
      .fb_accept_sequence(fb_accept_sequence),
      .fb_issue          (fb_issue),
      .fb_issue_sequence (fb_issue_sequence),
      .late              (issue_late),
      .late_sequence     (issue_late_sequence),
      .latency           (issue_latency)
  );

  // No record passes its s_axis_fb handshake while the port is stopped. A
  // record appears on s_fb or behind it in the cycle after its handshake.
  int fb_visible_last;
  bit fb_accepted_last;
  bit fb_hold_last;
  int fb_appeared;

  always @(posedge clk) begin : l_port_stop
    if (rst) begin
      fb_visible_last <= 0;
      fb_accepted_last <= 1'b0;
      fb_hold_last <= 1'b0;
    end else begin
      fb_appeared = int'(s_fb_valid) + int'(s_fb_behind) - fb_visible_last + int'(fb_accepted_last);
      fb_visible_last <= int'(s_fb_valid) + int'(s_fb_behind);
      fb_accepted_last <= s_fb_valid && s_fb_ready;
      fb_hold_last <= fb_hold;
      fb_no_handshake_held :
      assert (!reset_seen || !(fb_hold_last && fb_appeared != 0))
      else $error("feedback record passed its handshake while the port was stopped");
    end
  end

  fb_in_time :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !issue_late)
  else $error("feedback record %0d issued %0d cycles after its handshake", issue_late_sequence,
              issue_latency);

endmodule

bind lcc_store_issue lcc_store_issue_checker #(
    .CLIENT_DEPTH(CLIENT_DEPTH),
    .COUNT_WIDTH (CLIENT_COUNT_WIDTH),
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
    .s_fb_valid(s_fb_valid),
    .s_fb_ready(s_fb_ready),
    .s_fb_behind(s_fb_behind),
    .fb_accept_sequence(u_pick.fb_accept_count_reg),
    .fb_valid(u_pick.fb_valid),
    .fb_ok(u_pick.fb_ok),
    .fb_sequence0(u_pick.fb_sequence[0]),
    .fb_sequence1(u_pick.fb_sequence[1]),
    .fb_sequence2(u_pick.fb_sequence[2]),
    .fb_bank0(u_pick.fb_data[0][1:0]),
    .fb_bank1(u_pick.fb_data[1][1:0]),
    .fb_bank2(u_pick.fb_data[2][1:0]),
    .fb_cand_ok(u_pick.fb_cand_ok),
    .fb_cand_lost(u_pick.fb_cand_lost),
    .fb_cand_late(u_pick.fb_cand_late),
    .fb_cand_keeps(u_pick.fb_cand_keeps),
    .fb_cand_yields(u_pick.fb_cand_yields),
    .fb_cand_loses(u_pick.fb_cand_loses),
    .fb_cand_bank(u_pick.fb_cand_bank),
    .fb_cand_sequence(u_pick.fb_sequence[u_pick.fb_first]),
    .fb_stand_in_found(u_pick.fb_stand_in_found),
    .fb_pick(u_pick.fb_issue_next),
    .fb_pick_bank(u_pick.fb_bank_next),
    .fb_pick_sequence(u_pick.fb_sequence[u_pick.fb_pick]),
    .enq_pick(u_pick.enq_pick),
    .enq_pick_bank(u_pick.enq_pick_bank),
    .rel_pick(u_pick.rel_pick),
    .rel_pick_bank(u_pick.rel_pick_bank),
    .rel_pick_conn(u_pick.rel_head[u_pick.rel_pick_bank][$clog2(NUM_CONN)-1:0]),
    .cmd_cand_valid(u_pick.cmd_cand_valid),
    .cmd_cand_conn(u_pick.cmd_cand_conn),
    .intake_earlier(intake_earlier),
    .grant_needs(u_pick.grant_needs),
    .grant_lost(u_pick.grant_lost_reg),
    .m_ok(u_pick.m_ok),
    .m_takes_fb(u_pick.m_takes_fb),
    .m_bank(u_pick.m_bank),
    .m_issue(u_pick.m_issue),
    .cmd_could(u_maint.cmd_ok),
    .tmo_could(u_maint.tmo_ok),
    .fb_issue(fb_issue),
    .fb_issue_sequence(fb_issue_sequence),
    .cmd_issue(cmd_issue),
    .tmo_issue(tmo_issue),
    .scrub_issue(scrub_issue),
    .fb_queue_count(u_pick.fb_count_reg),
    .fb_queue_conn0(u_pick.fb_queue_reg[0][$clog2(NUM_CONN)-1:0]),
    .fb_queue_conn1(u_pick.fb_queue_reg[1][$clog2(NUM_CONN)-1:0]),
    .fb_hold(s_fb_hold)
);
