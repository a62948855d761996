module lcc_slot_occupancy #(
    parameter SLOTS          = 4096,
    parameter POSITION_WIDTH = 12,
    parameter COUNT_WIDTH    = 14
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      clear_valid,
    input  wire [POSITION_WIDTH-1:0] clear_position,
    input  wire                      insert_valid,
    input  wire [POSITION_WIDTH-1:0] insert_position,
    input  wire                      place_valid,
    input  wire [POSITION_WIDTH-1:0] place_position,
    input  wire                      node_in,
    input  wire                      node_out,
    output wire [         SLOTS-1:0] insert_occupied,
    output wire [         SLOTS-1:0] place_occupied,
    output wire [   COUNT_WIDTH-1:0] node_count
);

  // one bit a slot for the inserted and the placed lists
  reg [SLOTS-1:0] insert_occupied_reg;
  reg [SLOTS-1:0] place_occupied_reg;

  always @(posedge clk) begin
    if (rst) begin
      insert_occupied_reg <= {SLOTS{1'b0}};
      place_occupied_reg  <= {SLOTS{1'b0}};
    end else begin
      if (clear_valid) begin
        insert_occupied_reg[clear_position] <= 1'b0;
        place_occupied_reg[clear_position]  <= 1'b0;
      end
      if (insert_valid) begin
        insert_occupied_reg[insert_position] <= 1'b1;
      end
      if (place_valid) begin
        place_occupied_reg[place_position] <= 1'b1;
      end
    end
  end

  // nodes held
  reg [COUNT_WIDTH-1:0] node_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      node_count_reg <= {COUNT_WIDTH{1'b0}};
    end else if (node_in && !node_out) begin
      node_count_reg <= node_count_reg + 1'b1;
    end else if (node_out && !node_in) begin
      node_count_reg <= node_count_reg - 1'b1;
    end
  end

  assign insert_occupied = insert_occupied_reg;
  assign place_occupied = place_occupied_reg;
  assign node_count = node_count_reg;

endmodule
