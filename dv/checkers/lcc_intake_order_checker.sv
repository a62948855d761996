module lcc_intake_order_checker #(
    parameter ADDR_WIDTH = 11
) (
    input wire                  clk,
    input wire                  rst,
    // requests at the port, at the intake checks and into the store
    input wire                  request_taken,
    input wire [          12:0] request_conn,
    input wire                  request_decided,
    input wire                  request_rejected,
    input wire                  enq_taken,
    input wire [          12:0] enq_conn,
    input wire                  enq_earlier,
    input wire                  intake_earlier,
    // arrival operations leaving the client queues
    input wire                  enq_issue,
    input wire [           1:0] enq_issue_bank,
    input wire [ADDR_WIDTH-1:0] enq_issue_addr,
    // commands, from their s_cmd handshake to their issue
    input wire                  cmd_taken,
    input wire [          12:0] cmd_conn,
    input wire                  cmd_issue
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

  // The s_cmd handshake falls in the cycle after the CMD_CTRL write, and a
  // request taken up to 16 cycles before the write may go either way.
  localparam int WRITE_TO_HANDSHAKE = 1;
  localparam int COMMAND_WINDOW = 16;

  typedef struct {
    int conn;
    int cycle;
    bit decided;
    // in the intake at the last command's handshake, and of its connection
    bit present;
    bit own;
    // of that command's connection and taken before its window
    bit earlier;
  } request_t;

  request_t intake[$];
  request_t queued[4][$];
  int cycle;
  int earlier_in_intake;
  int earlier_in_queues;
  int own_in_intake;
  int command_conn;

  always @(posedge clk) begin : l_model
    request_t entry;
    int position;
    if (rst) begin
      intake.delete();
      foreach (queued[b]) queued[b].delete();
      cycle <= 0;
    end else if (reset_seen) begin
      cycle <= cycle + 1;
      // The intake is a queue in which the checks drop rejects, and a bank's
      // client queue is one too.
      if (enq_issue) begin
        if (queued[enq_issue_bank].size() == 0) begin
          $error("arrival of bank %0d issued with no request queued", enq_issue_bank);
        end else begin
          entry = queued[enq_issue_bank].pop_front();
          assert (entry.conn == {enq_issue_addr, enq_issue_bank})
          else
            $error(
                "arrival of connection %0d issued ahead of %0d",
                {
                  enq_issue_addr, enq_issue_bank
                },
                entry.conn
            );
        end
      end
      if (enq_taken) begin
        if (intake.size() == 0 || !intake[0].decided) begin
          $error("arrival of connection %0d reached the store with no request checked", enq_conn);
        end else begin
          entry = intake.pop_front();
          assert (entry.conn == enq_conn)
          else
            $error(
                "arrival of connection %0d reached the store ahead of %0d", enq_conn, entry.conn
            );
          assert (enq_earlier == entry.present)
          else
            $error(
                "arrival of connection %0d marked earlier %0b, taken %0s the last command",
                enq_conn,
                enq_earlier,
                entry.present ? "before" : "after"
            );
          queued[enq_conn[1:0]].push_back(entry);
        end
      end
      if (request_decided) begin
        position = -1;
        foreach (intake[i]) if (position < 0 && !intake[i].decided) position = i;
        if (position < 0) $error("intake checked a request that it did not take");
        else if (request_rejected) intake.delete(position);
        else intake[position].decided = 1'b1;
      end
      if (cmd_issue) begin
        foreach (intake[i]) intake[i].earlier = 1'b0;
        foreach (queued[b, i]) queued[b][i].earlier = 1'b0;
      end
      if (cmd_taken) begin
        command_conn <= cmd_conn;
        foreach (intake[i]) begin
          intake[i].present = 1'b1;
          intake[i].own = intake[i].conn == cmd_conn;
          intake[i].earlier = intake[i].conn == cmd_conn &&
              cycle - intake[i].cycle > COMMAND_WINDOW + WRITE_TO_HANDSHAKE;
        end
        foreach (queued[b, i]) begin
          queued[b][i].earlier = queued[b][i].conn == cmd_conn &&
              cycle - queued[b][i].cycle > COMMAND_WINDOW + WRITE_TO_HANDSHAKE;
        end
      end
      if (request_taken) begin
        entry.conn = request_conn;
        entry.cycle = cycle;
        entry.decided = 1'b0;
        entry.present = 1'b0;
        entry.own = 1'b0;
        entry.earlier = 1'b0;
        intake.push_back(entry);
      end
    end
    earlier_in_intake = 0;
    own_in_intake = 0;
    foreach (intake[i]) begin
      if (intake[i].earlier) earlier_in_intake++;
      if (intake[i].present && intake[i].own) own_in_intake++;
    end
    earlier_in_queues = 0;
    foreach (queued[b, i]) if (queued[b][i].earlier) earlier_in_queues++;
  end

  // A command does not start while a request of its connection taken more
  // than 16 cycles before its CMD_CTRL write is still in the intake or in
  // its bank's client queue.
  cmd_after_intake :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cmd_issue |-> earlier_in_intake == 0)
  else
    $error(
        "command of connection %0d started with %0d earlier requests in the intake",
        command_conn,
        earlier_in_intake
    );
  cmd_after_queue :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cmd_issue |-> earlier_in_queues == 0)
  else
    $error(
        "command of connection %0d started with %0d earlier requests queued",
        command_conn,
        earlier_in_queues
    );

  // the intake's own account of the requests it held at the last handshake
  intake_earlier_own :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) intake_earlier == (own_in_intake != 0))
  else
    $error(
        "intake says %0b with %0d requests of connection %0d from before its command",
        intake_earlier,
        own_in_intake,
        command_conn
    );

endmodule

bind lcc_top lcc_intake_order_checker #(
    .ADDR_WIDTH($clog2(NUM_CONN) - 2)
) u_intake_order_checker (
    .clk             (clk),
    .rst             (skid_reset),
    .request_taken   (s_axis_txreq_tvalid && s_axis_txreq_tready),
    .request_conn    (s_axis_txreq_tdata[12:0]),
    .request_decided (request_valid && request_ready),
    .request_rejected(u_admit.to_reject),
    .enq_taken       (enq_valid && enq_ready),
    .enq_conn        (enq_conn),
    .enq_earlier     (enq_earlier),
    .intake_earlier  (intake_earlier),
    .enq_issue       (u_store.enq_issue),
    .enq_issue_bank  (u_store.enq_issue_bank),
    .enq_issue_addr  (u_store.enq_issue_entry[$clog2(NUM_CONN)-3:0]),
    .cmd_taken       (cmd_start),
    .cmd_conn        (cmd_conn),
    .cmd_issue       (u_store.cmd_issue)
);
