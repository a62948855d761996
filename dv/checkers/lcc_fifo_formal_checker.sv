module lcc_fifo_formal_checker #(
    parameter DEPTH = 4
) (
    input wire                       clk,
    input wire                       rst,
    input wire                       s_valid,
    input wire                       s_ready,
    input wire                       m_valid,
    input wire                       m_ready,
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

  int held = 0;
  bit rst_past = 1'b1;

  always @(posedge clk) begin
    rst_past <= rst;
    if (rst) held <= 0;
    else held <= held + int'(s_valid && s_ready) - int'(m_valid && m_ready);
  end

  held_within_depth :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) held >= 0 && held <= DEPTH)
  else $error("fifo holds %0d records", held);

  count_is_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) int'(count) == held)
  else $error("fifo count %0d with %0d records held", count, held);

  valid_when_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_valid == (held != 0))
  else $error("fifo output valid %b with %0d records held", m_valid, held);

  ready_when_room :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) rst_past || s_ready == (held != DEPTH))
  else $error("fifo ready %b with %0d records held", s_ready, held);

endmodule

bind lcc_fifo lcc_fifo_formal_checker #(
    .DEPTH(DEPTH)
) u_lcc_fifo_formal_checker (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .count  (count)
);
