module lcc_skid_formal_checker (
    input wire clk,
    input wire rst,
    input wire s_valid,
    input wire s_ready,
    input wire m_valid,
    input wire m_ready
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

  localparam int CAPACITY = 2;

  int held = 0;

  always @(posedge clk) begin
    if (rst) held <= 0;
    else held <= held + int'(s_valid && s_ready) - int'(m_valid && m_ready);
  end

  held_within_capacity :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) held >= 0 && held <= CAPACITY)
  else $error("skid holds %0d records", held);

  valid_when_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_valid == (held != 0))
  else $error("skid output valid %b with %0d records held", m_valid, held);

  no_overrun :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !s_ready || held < CAPACITY || m_ready)
  else $error("skid ready while full and not draining");

endmodule

bind lcc_skid lcc_skid_formal_checker u_lcc_skid_formal_checker (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready)
);
