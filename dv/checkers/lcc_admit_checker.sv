module lcc_admit_checker #(
    parameter NUM_CONN   = 8192,
    parameter NUM_REQ    = 4096,
    parameter POOL_WIDTH = $clog2(NUM_REQ)
) (
    input wire                    clk,
    input wire                    rst,
    input wire                    init_done,
    input wire                    s_req_valid,
    input wire                    s_req_ready,
    input wire [            63:0] s_req_data,
    input wire                    m_enq_valid,
    input wire                    m_enq_ready,
    input wire [            12:0] m_enq_conn,
    input wire [            13:0] m_enq_length,
    input wire [             2:0] m_enq_class,
    input wire [  POOL_WIDTH-1:0] m_enq_node,
    input wire                    m_reject_valid,
    input wire                    m_reject_ready,
    input wire [            63:0] m_reject_data,
    input wire [             2:0] free_valid,
    input wire [3*POOL_WIDTH-1:0] free_node,
    input wire [    POOL_WIDTH:0] free_count,
    input wire                    prefetch_push,
    input wire [  POOL_WIDTH-1:0] prefetch_node,
    input wire [     NUM_REQ-1:0] free_map,
    // requests from before the last command start, in the request skid and
    // in the ENQ buffer, and which of them are of its connection
    input wire                    s_req_behind,
    input wire                    enq_behind,
    input wire [             1:0] earlier_skid,
    input wire [             1:0] earlier_enq,
    input wire [             1:0] own_skid,
    input wire [             1:0] own_enq
);

  localparam int LENGTH_MAX = 9216;

  bit shadow[NUM_REQ];
  int expected_free;
  int frees_last_cycle;
  bit reset_seen = 1'b0;

  wire [12:0] request_conn = s_req_data[12:0];
  wire [13:0] request_length = s_req_data[26:13];
  wire request_kept = request_conn < NUM_CONN && request_length != 0 && request_length <= LENGTH_MAX;

  lcc_axis_checker #(
      .WIDTH(64)
  ) u_requests (
      .clk  (clk),
      .rst  (rst),
      .valid(s_req_valid),
      .ready(s_req_ready),
      .data (s_req_data)
  );

  lcc_axis_checker #(
      .WIDTH(13 + 14 + 3 + POOL_WIDTH)
  ) u_arrivals (
      .clk  (clk),
      .rst  (rst),
      .valid(m_enq_valid),
      .ready(m_enq_ready),
      .data ({m_enq_conn, m_enq_length, m_enq_class, m_enq_node})
  );

  lcc_axis_checker #(
      .WIDTH(64)
  ) u_rejects (
      .clk  (clk),
      .rst  (rst),
      .valid(m_reject_valid),
      .ready(m_reject_ready),
      .data (m_reject_data)
  );

  reset_quiet :
  assert property (@(posedge clk) rst |=> !s_req_ready && !m_enq_valid && !m_reject_valid && !init_done)
  else $error("intake not quiet after reset");

  ready_after_init :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) s_req_ready |-> init_done)
  else $error("intake ready before init_done");

  ready_needs_node :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) s_req_ready |-> free_count != 0)
  else $error("intake ready with no free node");

  prefetch_takes_free_node :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) prefetch_push |-> free_map[prefetch_node])
  else $error("node %0d prefetched while not free", prefetch_node);

  // The requests from before a command start are among those held, front
  // first, so the intake counts none of them once it is empty.
  earlier_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      earlier_skid <= s_req_valid + s_req_behind && earlier_enq <= m_enq_valid + enq_behind)
  else
    $error(
        "%0d and %0d requests from before the command counted with fewer held",
        earlier_skid,
        earlier_enq
    );
  own_among_earlier :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      (own_skid >> earlier_skid) == 2'd0 && (own_enq >> earlier_enq) == 2'd0)
  else $error("request of the command's connection flagged beyond those counted");

  // shadow of the nodes held by requests
  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
      foreach (shadow[node]) shadow[node] = 1'b0;
      expected_free = NUM_REQ;
      frees_last_cycle = 0;
    end else if (reset_seen) begin
      free_count_matches :
      assert (free_count == expected_free)
      else $error("free_count %0d, expected %0d", free_count, expected_free);
      if (m_enq_valid && m_enq_ready) begin
        node_allocated_once :
        assert (!shadow[m_enq_node])
        else $error("node %0d allocated twice", m_enq_node);
        shadow[m_enq_node] = 1'b1;
      end
      for (int slot = 0; slot < 3; slot++) begin
        if (free_valid[slot]) begin
          node_freed_once :
          assert (shadow[free_node[slot*POOL_WIDTH+:POOL_WIDTH]])
          else $error("node %0d freed while not allocated", free_node[slot*POOL_WIDTH+:POOL_WIDTH]);
          shadow[free_node[slot*POOL_WIDTH+:POOL_WIDTH]] = 1'b0;
        end
      end
      expected_free = expected_free + frees_last_cycle - int'(s_req_valid && s_req_ready && request_kept);
      frees_last_cycle = $countones(free_valid);
    end
  end

  final begin
    reset_seen_by_end :
    assert (reset_seen)
    else $error("no reset seen, so nothing was checked");
  end

endmodule

bind lcc_admit lcc_admit_checker #(
    .NUM_CONN  (NUM_CONN),
    .NUM_REQ   (NUM_REQ),
    .POOL_WIDTH(POOL_WIDTH)
) u_lcc_admit_checker (
    .clk           (clk),
    .rst           (rst),
    .init_done     (init_done),
    .s_req_valid   (s_req_valid),
    .s_req_ready   (s_req_ready),
    .s_req_data    (s_req_data),
    .m_enq_valid   (m_enq_valid),
    .m_enq_ready   (m_enq_ready),
    .m_enq_conn    (m_enq_conn),
    .m_enq_length  (m_enq_length),
    .m_enq_class   (m_enq_class),
    .m_enq_node    (m_enq_node),
    .m_reject_valid(m_reject_valid),
    .m_reject_ready(m_reject_ready),
    .m_reject_data (m_reject_data),
    .free_valid    (free_valid),
    .free_node     (free_node),
    .free_count    (free_count),
    .prefetch_push (prefetch_push),
    .prefetch_node (prefetch_in_node),
    .free_map      (free_map_reg),
    .s_req_behind  (s_req_behind),
    .enq_behind    (enq_behind),
    .earlier_skid  (earlier_skid_reg),
    .earlier_enq   (earlier_enq_reg),
    .own_skid      (own_skid_reg),
    .own_enq       (own_enq_reg)
);
