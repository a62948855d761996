module lcc_store_issue_checker #(
    parameter CLIENT_DEPTH = 8,
    parameter COUNT_WIDTH  = 4,
    parameter CONN_BITS    = 10
) (
    input wire                     clk,
    input wire                     rst,
    input wire [4*COUNT_WIDTH-1:0] enq_counts,
    input wire [4*COUNT_WIDTH-1:0] rel_counts,
    input wire                     fb_cand_ok,
    input wire                     fb_cand_lost,
    input wire                     fb_cand_yields,
    input wire                     fb_cand_loses,
    input wire [              3:0] fb_keeps,
    input wire                     fb_waits_behind,
    input wire [              1:0] fb_cand_bank,
    input wire [              3:0] cmd_taken,
    input wire                     fb_issue,
    input wire                     enq_issue,
    input wire [              1:0] enq_issue_bank,
    input wire                     rel_issue,
    input wire [              1:0] rel_issue_bank,
    input wire                     cmd_issue,
    input wire                     tmo_issue,
    input wire                     scrub_issue,
    input wire                     tmo_takes,
    input wire                     scrub_takes,
    input wire                     tmo_kept_out,
    input wire                     maint_contest,
    input wire                     scrub_first,
    input wire [    CONN_BITS-1:0] rel_issue_conn,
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

  // a bank that feedback gives up goes to grant work in the same cycle
  assert property (@(posedge clk) disable iff (rst)
      fb_cand_yields |->
      (enq_issue && enq_issue_bank == fb_cand_bank) || (rel_issue && rel_issue_bank == fb_cand_bank))
  else $error("feedback gave up bank %0d and no grant op took it", fb_cand_bank);

  // a record loses its bank once at most, to grant work or a forced take
  assert property (@(posedge clk) disable iff (rst) !(fb_cand_loses && fb_cand_lost))
  else $error("feedback record lost bank %0d a second time", fb_cand_bank);

  // nor while a record past the handshake waits behind it
  assert property (@(posedge clk) disable iff (rst) !(fb_cand_yields && fb_waits_behind))
  else $error("feedback record gave up bank %0d with a record waiting behind it", fb_cand_bank);
  assert property (@(posedge clk) disable iff (rst)
      fb_cand_ok && fb_cand_lost |-> fb_issue && !cmd_taken[fb_cand_bank])
  else $error("feedback record left at issue after it lost bank %0d once", fb_cand_bank);

  // no forced maintenance op takes a bank that a record keeps
  assert property (@(posedge clk) disable iff (rst) (cmd_taken & fb_keeps) == 4'd0)
  else $error("forced maintenance op took bank %0d from a record that keeps it", fb_cand_bank);

  // one maintenance op a cycle
  assert property (@(posedge clk) disable iff (rst) $onehot0({cmd_issue, tmo_issue, scrub_issue}))
  else $error("more than one maintenance op issued");
  assert property (@(posedge clk) disable iff (rst) !(tmo_takes && scrub_takes))
  else $error("timeout operation and SCRUB both took a bank");

  // timeout and scrub take turns
  assert property (@(posedge clk) disable iff (rst)
      maint_contest && !tmo_kept_out |->
      (tmo_takes || (!scrub_takes && !scrub_first) ? tmo_issue : scrub_issue))
  else $error("maintenance contest not won by the side that took its bank or lost the last one");
  assert property (@(posedge clk) disable iff (rst) tmo_kept_out |-> !tmo_issue)
  else $error("timeout operation issued on a bank that a feedback record keeps");
  assert property (@(posedge clk) disable iff (rst) maint_contest |=> scrub_first == $past(
      tmo_issue
  ))
  else $error("maintenance turn not handed to the side that lost");

  // a release never passes queued feedback of its connection
  assert property (@(posedge clk) disable iff (rst)
      rel_issue |->
      !(fb_queue_count > 0 && fb_queue_conn0 == rel_issue_conn) &&
      !(fb_queue_count > 1 && fb_queue_conn1 == rel_issue_conn))
  else $error("release of connection %0d issued past queued feedback", rel_issue_conn);

endmodule

bind lcc_store_issue lcc_store_issue_checker #(
    .CLIENT_DEPTH(CLIENT_DEPTH),
    .COUNT_WIDTH ($clog2(CLIENT_DEPTH) + 1),
    .CONN_BITS   (CONN_BITS)
) u_store_issue_checker (
    .clk(clk),
    .rst(rst),
    .enq_counts({enq_count_reg[3], enq_count_reg[2], enq_count_reg[1], enq_count_reg[0]}),
    .rel_counts({rel_count_reg[3], rel_count_reg[2], rel_count_reg[1], rel_count_reg[0]}),
    .fb_cand_ok(fb_cand_ok),
    .fb_cand_lost(fb_cand_lost),
    .fb_cand_yields(fb_cand_yields),
    .fb_cand_loses(fb_cand_loses),
    .fb_keeps(fb_keeps),
    .fb_waits_behind(fb_waits_behind),
    .fb_cand_bank(fb_cand_bank),
    .cmd_taken(cmd_taken),
    .fb_issue(fb_issue),
    .enq_issue(enq_issue),
    .enq_issue_bank(enq_issue_bank),
    .rel_issue(rel_issue),
    .rel_issue_bank(rel_issue_bank),
    .cmd_issue(cmd_issue),
    .tmo_issue(tmo_issue),
    .scrub_issue(scrub_issue),
    .tmo_takes(tmo_takes),
    .scrub_takes(scrub_takes),
    .tmo_kept_out(tmo_due && fb_keeps[tmo_bank]),
    .maint_contest(maint_contest),
    .scrub_first(scrub_first_reg),
    .rel_issue_conn(rel_issue_node[CONN_BITS-1:0]),
    .fb_queue_count(fb_count_reg),
    .fb_queue_conn0(fb_queue_reg[0][CONN_BITS-1:0]),
    .fb_queue_conn1(fb_queue_reg[1][CONN_BITS-1:0])
);
