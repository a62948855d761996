module lcc_skid_checker #(
    parameter WIDTH = 64
) (
    input wire             clk,
    input wire             rst,
    input wire             enable,
    input wire             s_valid,
    input wire             s_ready,
    input wire [WIDTH-1:0] s_data,
    input wire             m_valid,
    input wire             m_ready,
    input wire [WIDTH-1:0] m_data,
    input wire             behind,
    input wire [WIDTH-1:0] behind_data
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

  localparam ENTRIES = 2;

  logic [WIDTH-1:0] held_q[$];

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
  assert property (@(posedge clk) rst |=> !s_ready && !m_valid)
  else $error("skid not empty and not ready low after reset");

  disable_blocks_input :
  assert property (@(posedge clk) !enable |=> !s_ready)
  else $error("skid ready while disabled");

  full_throughput :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) enable && m_ready |=> s_ready)
  else $error("skid not ready although the output drained");

  output_valid_when_holding :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_valid == (held_q.size() != 0))
  else $error("skid output valid does not match its occupancy");

  occupancy_bound :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) held_q.size() <= ENTRIES)
  else $error("skid holds more than two entries");

  behind_counts_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) behind == (held_q.size() == ENTRIES))
  else $error("skid behind flag disagrees with %0d records held", held_q.size());

  behind_data_second :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) behind |-> behind_data == held_q[ENTRIES-1])
  else $error("skid second entry does not hold the second record");

  // order scoreboard
  always @(posedge clk) begin
    if (rst) begin
      held_q.delete();
    end else if (reset_seen) begin
      if (m_valid && m_ready) begin
        data_in_order :
        assert (held_q.size() != 0 && m_data == held_q[0])
        else $error("skid output %h out of order", m_data);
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

bind lcc_skid lcc_skid_checker #(
    .WIDTH(WIDTH)
) u_lcc_skid_checker (
    .clk        (clk),
    .rst        (rst),
    .enable     (enable),
    .s_valid    (s_valid),
    .s_ready    (s_ready),
    .s_data     (s_data),
    .m_valid    (m_valid),
    .m_ready    (m_ready),
    .m_data     (m_data),
    .behind     (behind),
    .behind_data(behind_data)
);
