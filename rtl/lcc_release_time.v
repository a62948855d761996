module lcc_release_time (
    input  wire        clk,
    input  wire [31:0] early_now32,
    input  wire [29:0] early_product,
    input  wire [31:0] next_release_in,
    output wire [31:0] release_time,
    output wire [31:0] next_release_out
);

  `include "lcc_defs.vh"

  localparam [TIME32_WIDTH-1:0] DECISION_LATENCY = DECISION_LATENCY_NS;
  localparam [TIME32_WIDTH-1:0] LATENCY_MINUS_ONE = DECISION_LATENCY_NS - 1;

  reg [TIME32_WIDTH-1:0] earliest_reg;
  reg [TIME32_WIDTH-1:0] earliest_next_reg;
  reg [TIME32_WIDTH-1:0] earliest_negated_reg;
  reg [29:0] product_reg;

  wire [TIME32_WIDTH-1:0] early_product_wide = {{(TIME32_WIDTH - 30) {1'b0}}, early_product};
  wire [TIME32_WIDTH-1:0] product_wide = {{(TIME32_WIDTH - 30) {1'b0}}, product_reg};

  // The candidates that do not need next_release are summed from the time
  // and product of the stage before and registered, so that the forwarded
  // next_release meets only one compare and one add in its own stage.
  always @(posedge clk) begin
    earliest_reg         <= early_now32 + DECISION_LATENCY;
    earliest_next_reg    <= early_now32 + DECISION_LATENCY + early_product_wide;
    earliest_negated_reg <= ~early_now32 - LATENCY_MINUS_ONE;
    product_reg          <= early_product;
  end

  // Wrap-safe order: next_release is at or after now32 + 64 when
  // next_release - now32 - 64 is below 2^31.
  wire [TIME32_WIDTH-1:0] margin = next_release_in + earliest_negated_reg;
  wire                    stored_later = !margin[TIME32_WIDTH-1];
  wire [TIME32_WIDTH-1:0] stored_next = next_release_in + product_wide;

  assign release_time     = stored_later ? next_release_in : earliest_reg;
  assign next_release_out = stored_later ? stored_next : earliest_next_reg;

endmodule
