module lcc_release_time (
    input  wire [31:0] next_release_in,
    input  wire [31:0] now32,
    input  wire [29:0] product,
    output wire [31:0] release_time,
    output wire [31:0] next_release_out
);

  `include "lcc_defs.vh"

  localparam [TIME32_WIDTH-1:0] DECISION_LATENCY = DECISION_LATENCY_NS;
  localparam [TIME32_WIDTH-1:0] LATENCY_MINUS_ONE = DECISION_LATENCY_NS - 1;

  wire [TIME32_WIDTH-1:0] product_wide = {{(TIME32_WIDTH - 30) {1'b0}}, product};

  // Wrap-safe order: next_release is at or after now32 + 64 when
  // next_release - now32 - 64 is below 2^31. The difference is taken as
  // next_release + ~now32 - 63 so that it is a single three-input add.
  wire [TIME32_WIDTH-1:0] margin = next_release_in + ~now32 - LATENCY_MINUS_ONE;
  wire                    stored_later = !margin[TIME32_WIDTH-1];

  // both candidates in parallel
  wire [TIME32_WIDTH-1:0] earliest = now32 + DECISION_LATENCY;
  wire [TIME32_WIDTH-1:0] stored_next = next_release_in + product_wide;
  wire [TIME32_WIDTH-1:0] earliest_next = now32 + DECISION_LATENCY + product_wide;

  assign release_time     = stored_later ? next_release_in : earliest;
  assign next_release_out = stored_later ? stored_next : earliest_next;

endmodule
