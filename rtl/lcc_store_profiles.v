module lcc_store_profiles #(
    parameter NUM_CONN   = 8192,
    parameter NUM_PATHS  = 16,
    parameter NUM_REQ    = 4096,
    parameter NUM_LOOKUP = 1
) (
    clk,
    profile_buffer0,
    profile_buffer1,
    lookup_class,
    lookup_select,
    lookup_profile
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"

  input wire clk;
  input wire [NUM_CLASSES*PW-1:0] profile_buffer0;
  input wire [NUM_CLASSES*PW-1:0] profile_buffer1;
  input wire [NUM_LOOKUP*CLASS_WIDTH-1:0] lookup_class;
  input wire [NUM_LOOKUP*NUM_CLASSES-1:0] lookup_select;
  output reg [NUM_LOOKUP*PW-1:0] lookup_profile;

  // Each lookup is made in the stage before the profile's use and
  // registered, which keeps the class multiplexer out of the stage that uses
  // it. The profile of an operation in flight cannot change meanwhile,
  // because an apply writes only the buffer that no operation in flight
  // selects.
  always @(posedge clk) begin : l_lookup
    integer lookup;
    for (lookup = 0; lookup < NUM_LOOKUP; lookup = lookup + 1) begin
      lookup_profile[lookup*PW+:PW] <= profile_of(
          lookup_class[lookup*CLASS_WIDTH+:CLASS_WIDTH],
          lookup_select[lookup*NUM_CLASSES+:NUM_CLASSES],
          profile_buffer0,
          profile_buffer1
      );
    end
  end

endmodule
