module lcc_engine_time (
    input  wire        clk,
    input  wire        rst,
    input  wire        bounded,
    input  wire [63:0] time_ns,
    output wire [63:0] engine_time,
    output wire [31:0] engine_time_next_low,
    output wire        count_backward,
    output wire        count_limited
);

  localparam TIME_WIDTH = 64;
  localparam CREDIT_WIDTH = 18;
  localparam [CREDIT_WIDTH-1:0] CREDIT_MAX = 18'h2_0000;
  localparam [CREDIT_WIDTH-1:0] CREDIT_RATE = 18'd8;

  reg  [  TIME_WIDTH-1:0] engine_time_reg;
  reg  [CREDIT_WIDTH-1:0] credit_reg;
  reg                     count_backward_reg;
  reg                     count_limited_reg;

  // step and its sign
  wire [    TIME_WIDTH:0] difference = {1'b0, time_ns} - {1'b0, engine_time_reg};
  wire                    backward = difference[TIME_WIDTH];
  wire [CREDIT_WIDTH-1:0] step_low = difference[CREDIT_WIDTH-1:0];
  wire                    step_small = ~|difference[TIME_WIDTH-1:CREDIT_WIDTH];
  wire                    within_credit = step_small && step_low <= credit_reg;
  wire                    limited = bounded && !backward && !within_credit;

  // The credit left after a step within it is computed from the low bits
  // alone, which is exact because such a step is below 2^18.
  wire [CREDIT_WIDTH-1:0] credit_spent = credit_reg - step_low + CREDIT_RATE;
  wire [CREDIT_WIDTH-1:0] credit_idle = credit_reg + CREDIT_RATE;
  wire [CREDIT_WIDTH-1:0] credit_after = backward ? credit_idle : credit_spent;
  reg  [CREDIT_WIDTH-1:0] credit_next;

  always @* begin
    if (!bounded && !backward) begin
      credit_next = credit_reg;
    end else if (limited) begin
      credit_next = CREDIT_RATE;
    end else if (credit_after > CREDIT_MAX) begin
      credit_next = CREDIT_MAX;
    end else begin
      credit_next = credit_after;
    end
  end

  // next engine time
  wire [TIME_WIDTH-1:0] credit_wide = {{(TIME_WIDTH - CREDIT_WIDTH) {1'b0}}, credit_reg};
  wire [TIME_WIDTH-1:0] limited_time = engine_time_reg + credit_wide;

  wire [TIME_WIDTH-1:0] engine_time_next = backward ? engine_time_reg : limited ? limited_time : time_ns;

  always @(posedge clk) begin
    if (rst) begin
      engine_time_reg    <= {TIME_WIDTH{1'b0}};
      credit_reg         <= CREDIT_MAX;
      count_backward_reg <= 1'b0;
      count_limited_reg  <= 1'b0;
    end else begin
      engine_time_reg    <= engine_time_next;
      credit_reg         <= credit_next;
      count_backward_reg <= backward;
      count_limited_reg  <= limited;
    end
  end

  assign engine_time    = engine_time_reg;
  assign engine_time_next_low = engine_time_next[31:0];
  assign count_backward = count_backward_reg;
  assign count_limited  = count_limited_reg;

endmodule
