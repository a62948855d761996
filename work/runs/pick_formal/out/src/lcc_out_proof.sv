module lcc_out_proof #(
    parameter DEPTH = 2
) (
    input wire       clk,
    input wire       rst,
    input wire       s0_valid,
    input wire [2:0] reserve,
    input wire [2:0] cancel,
    input wire [2:0] push,
    input wire       m_ready
);

  localparam NUM_SOURCES = 4;
  localparam SOURCE_WIDTH = 2;
  localparam RECORD_WIDTH = 64;
  localparam SEQ_WIDTH = 3;
  localparam COUNT_WIDTH = 4;

  reg  [     SEQ_WIDTH-1:0] in_seq_reg                                [0:NUM_SOURCES-1];
  reg  [     SEQ_WIDTH-1:0] out_seq_reg                               [0:NUM_SOURCES-1];
  reg  [   COUNT_WIDTH-1:0] reserved_reg                              [0:NUM_SOURCES-1];
  reg                       started_reg = 1'b0;

  wire                      s0_ready;
  wire [               3:0] credit_ok;
  wire                      m_valid;
  wire [  RECORD_WIDTH-1:0] m_data;
  reg  [  RECORD_WIDTH-1:0] s0_data;
  reg  [3*RECORD_WIDTH-1:0] push_data;
  reg  [   NUM_SOURCES-1:0] source_reserve;
  reg  [   NUM_SOURCES-1:0] source_cancel;
  reg  [   NUM_SOURCES-1:0] source_push;
  wire [  SOURCE_WIDTH-1:0] out_source = m_data[SOURCE_WIDTH-1:0];
  wire [     SEQ_WIDTH-1:0] out_seq = m_data[SOURCE_WIDTH+:SEQ_WIDTH];

  // Each record carries its source and its number within the source.
  always @* begin : l_records
    integer source;
    s0_data = {RECORD_WIDTH{1'b0}};
    s0_data[SOURCE_WIDTH+:SEQ_WIDTH] = in_seq_reg[0];
    push_data = {3 * RECORD_WIDTH{1'b0}};
    for (source = 1; source < NUM_SOURCES; source = source + 1) begin
      push_data[(source-1)*RECORD_WIDTH+:SOURCE_WIDTH] = source[SOURCE_WIDTH-1:0];
      push_data[(source-1)*RECORD_WIDTH+SOURCE_WIDTH+:SEQ_WIDTH] = in_seq_reg[source];
    end
    source_push    = {push, s0_valid && s0_ready};
    source_reserve = {reserve, s0_valid && s0_ready};
    source_cancel  = {cancel, 1'b0};
  end

  lcc_out #(
      .DEPTH(DEPTH)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .s0_valid(s0_valid),
      .s0_ready(s0_ready),
      .s0_data(s0_data),
      .reserve(reserve),
      .cancel(cancel),
      .push(push),
      .push_data(push_data),
      .credit_ok(credit_ok),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data(m_data)
  );

  // Sources reserve only with a credit, and push or cancel only what they
  // reserved in an earlier cycle.
  always @* begin : l_sources
    integer source;
    if (!started_reg) assume (rst);
    for (source = 1; source < NUM_SOURCES; source = source + 1) begin
      assume (!source_reserve[source] || credit_ok[source]);
      assume ({3'b000, source_push[source]} + {3'b000, source_cancel[source]} <=
              reserved_reg[source]);
    end
  end

  // the claim
  always @* begin : l_claim
    integer source;
    if (started_reg && !rst) begin
      for (source = 0; source < NUM_SOURCES; source = source + 1) begin
        // The record in the output register has left its source's buffer.
        assert (reserved_reg[source] + {1'b0, in_seq_reg[source] - out_seq_reg[source]} -
                {3'b000, m_valid && out_source == source} <= DEPTH);
      end
      if (m_valid) begin
        assert (in_seq_reg[out_source] != out_seq_reg[out_source]);
        assert (out_seq == out_seq_reg[out_source]);
      end
    end
  end

  always @(posedge clk) begin : l_count
    integer source;
    started_reg <= 1'b1;
    for (source = 0; source < NUM_SOURCES; source = source + 1) begin
      if (rst) begin
        in_seq_reg[source]   <= {SEQ_WIDTH{1'b0}};
        out_seq_reg[source]  <= {SEQ_WIDTH{1'b0}};
        reserved_reg[source] <= {COUNT_WIDTH{1'b0}};
      end else begin
        if (source_push[source]) in_seq_reg[source] <= in_seq_reg[source] + 1'b1;
        if (m_valid && m_ready && out_source == source) begin
          out_seq_reg[source] <= out_seq_reg[source] + 1'b1;
        end
        if (source != 0) begin
          reserved_reg[source] <= reserved_reg[source] + {3'b000, source_reserve[source]} -
              {3'b000, source_push[source]} - {3'b000, source_cancel[source]};
        end
      end
    end
  end

endmodule
