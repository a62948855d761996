module lcc_skid_proof #(
    parameter WIDTH = 3
) (
    input wire clk,
    input wire rst,
    input wire enable,
    input wire s_valid,
    input wire m_ready
);

  localparam CAPACITY = 2;

  reg  [WIDTH-1:0] in_count_reg = {WIDTH{1'b0}};
  reg  [WIDTH-1:0] out_count_reg = {WIDTH{1'b0}};
  reg              started_reg = 1'b0;
  wire [WIDTH-1:0] held = in_count_reg - out_count_reg;
  wire             s_ready;
  wire             m_valid;
  wire [WIDTH-1:0] m_data;

  // Each input carries the number of its transfer, so the output must show
  // the numbers in sequence.
  lcc_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk(clk),
      .rst(rst),
      .enable(enable),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data(in_count_reg),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data(m_data)
  );

  always @* begin
    if (!started_reg) assume (rst);
    if (started_reg && !rst) begin
      assert (held <= CAPACITY);
      assert (m_valid == (held != 0));
      assert (!m_valid || m_data == out_count_reg);
      assert (!s_ready || held < CAPACITY || m_ready);
    end
  end

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (rst) begin
      in_count_reg  <= {WIDTH{1'b0}};
      out_count_reg <= {WIDTH{1'b0}};
    end else begin
      if (s_valid && s_ready) in_count_reg <= in_count_reg + 1'b1;
      if (m_valid && m_ready) out_count_reg <= out_count_reg + 1'b1;
    end
  end

endmodule
