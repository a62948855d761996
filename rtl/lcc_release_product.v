module lcc_release_product (
    input  wire        clk,
    input  wire        rst,
    input  wire        in_valid,
    input  wire [13:0] length,
    input  wire [31:0] pace,
    output wire        out_valid,
    output wire [29:0] product
);

  `include "lcc_defs.vh"

  localparam PRODUCT_LATENCY = 2;
  localparam HALF_WIDTH = PACE_WIDTH / 2;
  localparam PARTIAL_WIDTH = LENGTH_WIDTH + HALF_WIDTH;
  localparam PRODUCT_WIDTH = LENGTH_WIDTH + PACE_WIDTH - PACE_FRACTION_BITS;

  reg [PRODUCT_LATENCY-1:0] valid_reg;
  reg [PARTIAL_WIDTH-1:0] partial_high_reg;
  reg [PARTIAL_WIDTH-1:0] partial_low_reg;
  reg [PRODUCT_WIDTH-1:0] product_reg;

  // The high partial is already aligned, the low one keeps its integer bits.
  wire [  PRODUCT_WIDTH-1:0] product_next = partial_high_reg + (partial_low_reg >> PACE_FRACTION_BITS);

  assign out_valid = valid_reg[PRODUCT_LATENCY-1];
  assign product   = product_reg;

  // valid pipeline
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {PRODUCT_LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[PRODUCT_LATENCY-2:0], in_valid};
    end
  end

  // two half multiplies, then the aligned sum
  always @(posedge clk) begin
    partial_high_reg <= length * pace[PACE_WIDTH-1:HALF_WIDTH];
    partial_low_reg  <= length * pace[HALF_WIDTH-1:0];
    product_reg      <= product_next;
  end

endmodule
