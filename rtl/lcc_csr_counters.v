module lcc_csr_counters (
    clk,
    rst,
    increment,
    path_timeout_count,
    clear,
    counter_values
);

  `include "lcc_defs.vh"
  `include "lcc_csr_defs.vh"

  localparam [COUNTER_WIDTH-1:0] COUNTER_MAX = {COUNTER_WIDTH{1'b1}};

  input wire clk;
  input wire rst;
  input wire [NUM_COUNTERS-1:0] increment;
  input wire [PATH_COUNT_WIDTH-1:0] path_timeout_count;
  input wire [NUM_COUNTERS-1:0] clear;
  output wire [NUM_COUNTERS*COUNTER_WIDTH-1:0] counter_values;

  genvar counter_index;
  generate
    for (
        counter_index = 0; counter_index < NUM_COUNTERS; counter_index = counter_index + 1
    ) begin : error_counter
      reg [COUNTER_WIDTH-1:0] count_reg;
      // a timeout operation can time out every path slot at once
      wire [PATH_COUNT_WIDTH-1:0] amount = counter_index == COUNT_PATH_TIMEOUT ?
          path_timeout_count : {{(PATH_COUNT_WIDTH - 1) {1'b0}}, increment[counter_index]};
      wire [COUNTER_WIDTH:0] count_sum = {1'b0, count_reg}
          + {{(COUNTER_WIDTH + 1 - PATH_COUNT_WIDTH) {1'b0}}, amount};

      always @(posedge clk) begin
        if (rst || clear[counter_index]) begin
          count_reg <= {COUNTER_WIDTH{1'b0}};
        end else begin
          count_reg <= count_sum[COUNTER_WIDTH] ? COUNTER_MAX : count_sum[COUNTER_WIDTH-1:0];
        end
      end

      assign counter_values[COUNTER_WIDTH*counter_index+:COUNTER_WIDTH] = count_reg;
    end
  endgenerate

endmodule
