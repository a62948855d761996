module lcc_fifo_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input wire                       clk,
    input wire                       rst,
    input wire                       s_valid,
    input wire                       s_ready,
    input wire [          WIDTH-1:0] s_data,
    input wire                       m_valid,
    input wire                       m_ready,
    input wire [          WIDTH-1:0] m_data,
    input wire [$clog2(DEPTH+1)-1:0] count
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

  logic [WIDTH-1:0] held_q       [$];
  logic             rst_q = 1'b1;

  always @(posedge clk) begin
    rst_q <= rst;
  end

  lcc_axis_checker #(
      .WIDTH(WIDTH)
  ) u_output (
      .clk  (clk),
      .rst  (rst),
      .valid(m_valid),
      .ready(m_ready),
      .data (m_data)
  );

  reset_empties :
  assert property (@(posedge clk) rst |=> count == 0 && !m_valid && !s_ready)
  else $error("fifo not empty after reset");

  no_push_when_full :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) s_valid && s_ready |-> count < DEPTH)
  else $error("fifo accepted a push while full");

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_valid && m_ready |-> count > 0)
  else $error("fifo delivered a pop while empty");

  count_in_range :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) count <= DEPTH)
  else $error("fifo count %0d above depth", count);

  count_matches_transfers :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) count == held_q.size())
  else $error("fifo count %0d but %0d entries were written and not read", count, held_q.size());

  valid_when_not_empty :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_valid == (count != 0))
  else $error("fifo output valid does not match count");

  ready_when_not_full :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !rst_q |-> s_ready == (count != DEPTH))
  else $error("fifo input ready does not match count");

  // order scoreboard
  always @(posedge clk) begin
    if (rst) begin
      held_q.delete();
    end else if (reset_seen) begin
      if (m_valid && m_ready) begin
        data_in_order :
        assert (held_q.size() != 0 && m_data == held_q[0])
        else $error("fifo output %h out of order", m_data);
        if (held_q.size() != 0) begin
          void'(held_q.pop_front());
        end
      end
      if (s_valid && s_ready) begin
        held_q.push_back(s_data);
      end
    end
  end

endmodule

bind lcc_fifo lcc_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_lcc_fifo_checker (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
