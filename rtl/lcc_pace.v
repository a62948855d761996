module lcc_pace (
    input  wire        clk,
    input  wire        rst,
    input  wire        in_valid,
    input  wire [23:0] srtt,
    input  wire [21:0] cwnd,
    input  wire [31:0] pace_min,
    input  wire [31:0] pace_max,
    output wire        out_valid,
    output wire [31:0] pace
);

  `include "lcc_defs.vh"

  localparam RECIP_LATENCY = 5;
  localparam PACE_LATENCY = RECIP_LATENCY + 4;
  localparam MANTISSA_WIDTH = 16;
  localparam EXPONENT_WIDTH = 5;
  localparam LOW_WIDTH = 16;
  localparam HIGH_WIDTH = SRTT_WIDTH - LOW_WIDTH;
  localparam PRODUCT_WIDTH = SRTT_WIDTH + MANTISSA_WIDTH;
  localparam LOW_PRODUCT_WIDTH = LOW_WIDTH + MANTISSA_WIDTH;
  localparam HIGH_PRODUCT_WIDTH = HIGH_WIDTH + MANTISSA_WIDTH;
  localparam SCALE_WIDTH = EXPONENT_WIDTH + 1;
  localparam [SCALE_WIDTH-1:0] FRACTION_SHIFT = SRTT_FRACTION_BITS;
  localparam TAIL_LATENCY = PACE_LATENCY - RECIP_LATENCY;

  reg  [  TAIL_LATENCY-1:0] valid_reg;

  // operands held beside the reciprocal
  reg  [    SRTT_WIDTH-1:0] srtt_delay_reg    [0:RECIP_LATENCY-1];
  reg  [    PACE_WIDTH-1:0] pace_min_delay_reg[0:RECIP_LATENCY-1];
  reg  [    PACE_WIDTH-1:0] pace_max_delay_reg[0:RECIP_LATENCY-1];

  wire                      recip_valid;
  wire [MANTISSA_WIDTH-1:0] y1;
  wire [EXPONENT_WIDTH-1:0] k;

  lcc_recip u_recip (
      .clk         (clk),
      .rst         (rst),
      .in_valid    (in_valid),
      .in_value    (cwnd),
      .out_valid   (recip_valid),
      .out_mantissa(y1),
      .out_shift   (k)
  );

  integer stage;

  always @(posedge clk) begin
    srtt_delay_reg[0]     <= srtt;
    pace_min_delay_reg[0] <= pace_min;
    pace_max_delay_reg[0] <= pace_max;
    for (stage = 1; stage < RECIP_LATENCY; stage = stage + 1) begin
      srtt_delay_reg[stage]     <= srtt_delay_reg[stage-1];
      pace_min_delay_reg[stage] <= pace_min_delay_reg[stage-1];
      pace_max_delay_reg[stage] <= pace_max_delay_reg[stage-1];
    end
  end

  wire [        SRTT_WIDTH-1:0] srtt5 = srtt_delay_reg[RECIP_LATENCY-1];
  wire [        PACE_WIDTH-1:0] pace_min5 = pace_min_delay_reg[RECIP_LATENCY-1];
  wire [        PACE_WIDTH-1:0] pace_max5 = pace_max_delay_reg[RECIP_LATENCY-1];

  // stage 6, partial products
  reg  [ LOW_PRODUCT_WIDTH-1:0] low_product6_reg;
  reg  [HIGH_PRODUCT_WIDTH-1:0] high_product6_reg;
  reg  [    EXPONENT_WIDTH-1:0] k6_reg;
  reg                           srtt_zero6_reg;
  reg  [        PACE_WIDTH-1:0] pace_min6_reg;
  reg  [        PACE_WIDTH-1:0] pace_max6_reg;

  always @(posedge clk) begin
    low_product6_reg  <= srtt5[LOW_WIDTH-1:0] * y1;
    high_product6_reg <= srtt5[SRTT_WIDTH-1:LOW_WIDTH] * y1;
    k6_reg            <= k;
    srtt_zero6_reg    <= srtt5 == {SRTT_WIDTH{1'b0}};
    pace_min6_reg     <= pace_min5;
    pace_max6_reg     <= pace_max5;
  end

  // stage 7, srtt * y1
  reg [PRODUCT_WIDTH-1:0] product7_reg;
  reg [  SCALE_WIDTH-1:0] scale7_reg;
  reg                     srtt_zero7_reg;
  reg [   PACE_WIDTH-1:0] pace_min7_reg;
  reg [   PACE_WIDTH-1:0] pace_max7_reg;

  always @(posedge clk) begin
    product7_reg   <= {high_product6_reg, {LOW_WIDTH{1'b0}}} + {{(PRODUCT_WIDTH - LOW_PRODUCT_WIDTH) {1'b0}}, low_product6_reg};
    scale7_reg <= FRACTION_SHIFT + {1'b0, k6_reg};
    srtt_zero7_reg <= srtt_zero6_reg;
    pace_min7_reg <= pace_min6_reg;
    pace_max7_reg <= pace_max6_reg;
  end

  // stage 8, shift by 4 + k and saturate
  wire [PRODUCT_WIDTH-1:0] scaled = product7_reg >> scale7_reg;
  wire scaled_over = scaled[PRODUCT_WIDTH-1:PACE_WIDTH] != {(PRODUCT_WIDTH - PACE_WIDTH) {1'b0}};
  reg [PACE_WIDTH-1:0] rate8_reg;
  reg srtt_zero8_reg;
  reg [PACE_WIDTH-1:0] pace_min8_reg;
  reg [PACE_WIDTH-1:0] pace_max8_reg;

  always @(posedge clk) begin
    rate8_reg      <= scaled_over ? {PACE_WIDTH{1'b1}} : scaled[PACE_WIDTH-1:0];
    srtt_zero8_reg <= srtt_zero7_reg;
    pace_min8_reg  <= pace_min7_reg;
    pace_max8_reg  <= pace_max7_reg;
  end

  // stage 9, clamp
  // The three compares run in parallel, so the order min(PACE_MAX,
  // max(PACE_MIN, rate)) holds even for bounds that cross.
  wire below_min = rate8_reg < pace_min8_reg;
  wire above_max = rate8_reg > pace_max8_reg;
  wire bounds_cross = pace_min8_reg > pace_max8_reg;
  reg [PACE_WIDTH-1:0] pace9_reg;

  always @(posedge clk) begin
    if (srtt_zero8_reg) begin
      pace9_reg <= pace_min8_reg;
    end else if (below_min) begin
      pace9_reg <= bounds_cross ? pace_max8_reg : pace_min8_reg;
    end else if (above_max) begin
      pace9_reg <= pace_max8_reg;
    end else begin
      pace9_reg <= rate8_reg;
    end
  end

  // valid pipeline
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {TAIL_LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[TAIL_LATENCY-2:0], recip_valid};
    end
  end

  assign out_valid = valid_reg[TAIL_LATENCY-1];
  assign pace      = pace9_reg;

endmodule
