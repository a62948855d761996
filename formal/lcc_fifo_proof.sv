module lcc_fifo_proof #(
    parameter DEPTH = 4,
    parameter WIDTH = 4
) (
    input wire clk,
    input wire rst,
    input wire s_valid,
    input wire m_ready
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);

  reg  [      WIDTH-1:0] in_count_reg = {WIDTH{1'b0}};
  reg  [      WIDTH-1:0] out_count_reg = {WIDTH{1'b0}};
  reg                    started_reg = 1'b0;
  reg                    rst_past_reg = 1'b1;
  wire [      WIDTH-1:0] held = in_count_reg - out_count_reg;
  wire                   s_ready;
  wire                   m_valid;
  wire [      WIDTH-1:0] m_data;
  wire [COUNT_WIDTH-1:0] count;

  // Each input carries the number of its transfer, so the output must show
  // the numbers in sequence.
  lcc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data(in_count_reg),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data(m_data),
      .count(count)
  );

  always @* begin
    if (!started_reg) assume (rst);
    if (started_reg && !rst) begin
      assert (held <= DEPTH);
      assert ({{(WIDTH - COUNT_WIDTH) {1'b0}}, count} == held);
      assert (m_valid == (held != 0));
      assert (!m_valid || m_data == out_count_reg);
      assert (rst_past_reg || s_ready == (held != DEPTH));
    end
  end

  always @(posedge clk) begin
    started_reg  <= 1'b1;
    rst_past_reg <= rst;
    if (rst) begin
      in_count_reg  <= {WIDTH{1'b0}};
      out_count_reg <= {WIDTH{1'b0}};
    end else begin
      if (s_valid && s_ready) in_count_reg <= in_count_reg + 1'b1;
      if (m_valid && m_ready) out_count_reg <= out_count_reg + 1'b1;
    end
  end

endmodule
