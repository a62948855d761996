module lcc_recip (
    input  wire        clk,
    input  wire        rst,
    input  wire        in_valid,
    input  wire [21:0] in_value,
    output wire        out_valid,
    output wire [15:0] out_mantissa,
    output wire [ 4:0] out_shift
);

  `include "lcc_defs.vh"

  localparam RECIP_LATENCY = 5;
  localparam VALUE_WIDTH = CWND_WIDTH;
  localparam EXPONENT_WIDTH = 5;
  localparam MANTISSA_WIDTH = 16;
  localparam INDEX_WIDTH = 7;
  localparam TABLE_SIZE = 1 << INDEX_WIDTH;
  localparam PRODUCT_WIDTH = 2 * MANTISSA_WIDTH;
  localparam RESIDUAL_SHIFT = 16;
  localparam SCALE_SHIFT = 15;
  localparam [EXPONENT_WIDTH-1:0] TOP_BIT = VALUE_WIDTH - 1;

  reg [ RECIP_LATENCY-1:0] valid_reg;

  // stage 1, normalize
  reg [   VALUE_WIDTH-1:0] normal;
  reg [EXPONENT_WIDTH-1:0] lead;
  reg [MANTISSA_WIDTH-1:0] m1_reg;
  reg [EXPONENT_WIDTH-1:0] lead1_reg;

  always @* begin
    normal = in_value;
    lead   = {EXPONENT_WIDTH{1'b0}};
    if (normal[VALUE_WIDTH-1-:16] == 16'd0) begin
      normal  = normal << 16;
      lead[4] = 1'b1;
    end
    if (normal[VALUE_WIDTH-1-:8] == 8'd0) begin
      normal  = normal << 8;
      lead[3] = 1'b1;
    end
    if (normal[VALUE_WIDTH-1-:4] == 4'd0) begin
      normal  = normal << 4;
      lead[2] = 1'b1;
    end
    if (normal[VALUE_WIDTH-1-:2] == 2'd0) begin
      normal  = normal << 2;
      lead[1] = 1'b1;
    end
    if (!normal[VALUE_WIDTH-1]) begin
      normal  = normal << 1;
      lead[0] = 1'b1;
    end
  end

  always @(posedge clk) begin
    m1_reg    <= normal[VALUE_WIDTH-1-:MANTISSA_WIDTH];
    lead1_reg <= lead;
  end

  // stage 2, seed lookup
  // Entry i is y0 = floor(2^31 / (2^15 + 2^8 * i + 2^7)), the reciprocal of
  // the middle of the interval of m that selects it.
  wire [MANTISSA_WIDTH-1:0] seed_table[0:TABLE_SIZE-1];

  genvar index;
  generate
    for (index = 0; index < TABLE_SIZE; index = index + 1) begin : g_seed
      localparam [63:0] SEED = (64'd1 << 31) / (64'd32768 + 64'd256 * index + 64'd128);
      assign seed_table[index] = SEED[MANTISSA_WIDTH-1:0];
    end
  endgenerate

  reg [MANTISSA_WIDTH-1:0] m2_reg;
  reg [MANTISSA_WIDTH-1:0] y0_2_reg;
  reg [EXPONENT_WIDTH-1:0] k2_reg;

  always @(posedge clk) begin
    m2_reg   <= m1_reg;
    y0_2_reg <= seed_table[m1_reg[MANTISSA_WIDTH-2-:INDEX_WIDTH]];
    k2_reg   <= TOP_BIT - lead1_reg;
  end

  // stage 3, t = m * y0
  reg [ PRODUCT_WIDTH-1:0] t3_reg;
  reg [MANTISSA_WIDTH-1:0] y0_3_reg;
  reg [EXPONENT_WIDTH-1:0] k3_reg;

  always @(posedge clk) begin
    t3_reg   <= m2_reg * y0_2_reg;
    y0_3_reg <= y0_2_reg;
    k3_reg   <= k2_reg;
  end

  // stage 4, u = (2^32 - t) >> 16
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ PRODUCT_WIDTH-1:0] residual = {PRODUCT_WIDTH{1'b0}} - t3_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [MANTISSA_WIDTH-1:0] u4_reg;
  reg  [MANTISSA_WIDTH-1:0] y0_4_reg;
  reg  [EXPONENT_WIDTH-1:0] k4_reg;

  always @(posedge clk) begin
    u4_reg   <= residual[PRODUCT_WIDTH-1:RESIDUAL_SHIFT];
    y0_4_reg <= y0_3_reg;
    k4_reg   <= k3_reg;
  end

  // stage 5, y1 = min((y0 * u) >> 15, 65535)
  wire [PRODUCT_WIDTH-1:0] refined = y0_4_reg * u4_reg;
  wire refined_over = refined[PRODUCT_WIDTH-1];
  reg [MANTISSA_WIDTH-1:0] y1_5_reg;
  reg [EXPONENT_WIDTH-1:0] k5_reg;

  always @(posedge clk) begin
    y1_5_reg <= refined_over ? {MANTISSA_WIDTH{1'b1}} : refined[SCALE_SHIFT+:MANTISSA_WIDTH];
    k5_reg   <= k4_reg;
  end

  // valid pipeline
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {RECIP_LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[RECIP_LATENCY-2:0], in_valid};
    end
  end

  assign out_valid    = valid_reg[RECIP_LATENCY-1];
  assign out_mantissa = y1_5_reg;
  assign out_shift    = k5_reg;

endmodule
