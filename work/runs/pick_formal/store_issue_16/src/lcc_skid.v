module lcc_skid #(
    parameter WIDTH = 64
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             enable,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire             behind,
    output wire [WIDTH-1:0] behind_data
);

  reg              s_ready_reg;
  reg              s_ready_next;
  reg              m_valid_reg;
  reg              m_valid_next;
  reg  [WIDTH-1:0] m_data_reg;
  reg  [WIDTH-1:0] m_data_next;
  reg              skid_valid_reg;
  reg              skid_valid_next;
  reg  [WIDTH-1:0] skid_data_reg;
  reg  [WIDTH-1:0] skid_data_next;

  wire             s_fire = s_valid && s_ready_reg;

  // Gating with reset keeps a ready left high by the last cycle before reset from
  // taking a transfer that the reset then drops.
  assign s_ready = s_ready_reg && !rst;
  assign m_valid = m_valid_reg;
  assign m_data = m_data_reg;
  assign behind = skid_valid_reg;
  assign behind_data = skid_data_reg;

  always @* begin
    m_valid_next    = m_valid_reg;
    m_data_next     = m_data_reg;
    skid_valid_next = skid_valid_reg;
    skid_data_next  = skid_data_reg;

    // output register free or draining this cycle
    if (!m_valid_reg || m_ready) begin
      if (skid_valid_reg) begin
        m_valid_next    = 1'b1;
        m_data_next     = skid_data_reg;
        skid_valid_next = 1'b0;
      end else begin
        m_valid_next = s_fire;
        if (s_fire) begin
          m_data_next = s_data;
        end
      end
    end else if (s_fire) begin
      skid_valid_next = 1'b1;
      skid_data_next  = s_data;
    end

    // ready only while the skid entry stays empty
    s_ready_next = enable && !skid_valid_next;
  end

  // control state
  always @(posedge clk) begin
    if (rst) begin
      s_ready_reg    <= 1'b0;
      m_valid_reg    <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      s_ready_reg    <= s_ready_next;
      m_valid_reg    <= m_valid_next;
      skid_valid_reg <= skid_valid_next;
    end
  end

  // payload
  always @(posedge clk) begin
    m_data_reg    <= m_data_next;
    skid_data_reg <= skid_data_next;
  end

endmodule
