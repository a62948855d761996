module lcc_skid_formal_checker (
    input wire clk,
    input wire rst,
    input wire s_valid,
    input wire s_ready,
    input wire m_valid,
    input wire m_ready
);

  localparam int CAPACITY = 2;

  int held = 0;

  always @(posedge clk) begin
    if (rst) held <= 0;
    else held <= held + int'(s_valid && s_ready) - int'(m_valid && m_ready);
  end

  held_within_capacity :
  assert property (@(posedge clk) disable iff (rst) held >= 0 && held <= CAPACITY)
  else $error("skid holds %0d records", held);

  valid_when_held :
  assert property (@(posedge clk) disable iff (rst) m_valid == (held != 0))
  else $error("skid output valid %b with %0d records held", m_valid, held);

  no_overrun :
  assert property (@(posedge clk) disable iff (rst) !s_ready || held < CAPACITY || m_ready)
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
