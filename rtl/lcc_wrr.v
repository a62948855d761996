module lcc_wrr (
    input  wire        clk,
    input  wire        rst,
    input  wire [ 7:0] ready_nonempty,
    input  wire [63:0] weights,
    input  wire        enable,
    output wire        pop_valid,
    output wire [ 2:0] pop_class
);

  `include "lcc_defs.vh"

  localparam [CLASS_WIDTH-1:0] LAST_CLASS = {CLASS_WIDTH{1'b1}};
  localparam [WEIGHT_WIDTH-1:0] ONE_POP = 1;

  reg [CLASS_WIDTH-1:0] current_reg;
  reg [WEIGHT_WIDTH-1:0] remaining_reg;
  reg [CLASS_WIDTH-1:0] next_class;
  reg next_found;
  reg [CLASS_WIDTH-1:0] candidate;
  integer step;

  wire stay = ready_nonempty[current_reg] && remaining_reg != {WEIGHT_WIDTH{1'b0}};
  wire [WEIGHT_WIDTH-1:0] next_weight = weights[next_class*WEIGHT_WIDTH+:WEIGHT_WIDTH];

  assign pop_valid = enable && (|ready_nonempty);
  assign pop_class = stay ? current_reg : next_class;

  // next nonempty class in rotation, the current class last
  always @* begin
    next_class = current_reg;
    next_found = 1'b0;
    for (step = 1; step <= NUM_CLASSES; step = step + 1) begin
      candidate = current_reg + step[CLASS_WIDTH-1:0];
      if (!next_found && ready_nonempty[candidate]) begin
        next_class = candidate;
        next_found = 1'b1;
      end
    end
  end

  // turn state
  always @(posedge clk) begin
    if (rst) begin
      current_reg   <= LAST_CLASS;
      remaining_reg <= {WEIGHT_WIDTH{1'b0}};
    end else if (pop_valid) begin
      if (stay) begin
        remaining_reg <= remaining_reg - ONE_POP;
      end else begin
        current_reg   <= next_class;
        remaining_reg <= next_weight - ONE_POP;
      end
    end
  end

endmodule
