module lcc_cal_heads #(
    parameter NODE_WIDTH = 14,
    parameter SLOTS = 4096,
    parameter COPIES = 1
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     rmw_valid,
    input  wire [$clog2(SLOTS)-1:0] rmw_slot,
    input  wire [   NODE_WIDTH-1:0] rmw_node,
    input  wire                     rmw_occupied,
    output wire                     link_valid,
    output wire [   NODE_WIDTH-1:0] link_node,
    input  wire                     load_valid,
    input  wire [$clog2(SLOTS)-1:0] load_slot,
    output wire [              3:0] load_heads_valid,
    output wire [ 4*NODE_WIDTH-1:0] load_heads
);

  localparam POSITION_WIDTH = $clog2(SLOTS);
  localparam SUBLISTS = 4;
  localparam TURN_WIDTH = 2;
  localparam HEADS_WIDTH = SUBLISTS * NODE_WIDTH;
  localparam VALID_LSB = HEADS_WIDTH;
  localparam TURN_LSB = HEADS_WIDTH + SUBLISTS;
  localparam ENTRY_WIDTH = TURN_LSB + TURN_WIDTH;
  localparam LOAD_WIDTH = HEADS_WIDTH + SUBLISTS;

  // insert pipeline
  reg                      stage1_valid_reg;
  reg [POSITION_WIDTH-1:0] stage1_slot_reg;
  reg [    NODE_WIDTH-1:0] stage1_node_reg;
  reg                      stage1_occupied_reg;
  reg                      stage2_valid_reg;
  reg [POSITION_WIDTH-1:0] stage2_slot_reg;
  reg [    NODE_WIDTH-1:0] stage2_node_reg;
  reg                      stage2_occupied_reg;

  always @(posedge clk) begin
    if (rst) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= rmw_valid;
      stage2_valid_reg <= stage1_valid_reg;
    end
    stage1_slot_reg     <= rmw_slot;
    stage1_node_reg     <= rmw_node;
    stage1_occupied_reg <= rmw_occupied;
    stage2_slot_reg     <= stage1_slot_reg;
    stage2_node_reg     <= stage1_node_reg;
    stage2_occupied_reg <= stage1_occupied_reg;
  end

  // The entry read two cycles ago misses the writes of the two inserts ahead,
  // so those are forwarded. They are forwarded even when the slot looked
  // empty, because the occupancy bit of a coarse slot is set by a rescan
  // placement in the same cycle in which an insert to that slot is sorted.
  wire [   ENTRY_WIDTH-1:0] read_entry;
  reg                       last_valid_reg;
  reg  [POSITION_WIDTH-1:0] last_slot_reg;
  reg  [   ENTRY_WIDTH-1:0] last_entry_reg;
  reg                       older_valid_reg;
  reg  [POSITION_WIDTH-1:0] older_slot_reg;
  reg  [   ENTRY_WIDTH-1:0] older_entry_reg;
  reg  [   ENTRY_WIDTH-1:0] current_entry;

  always @* begin
    if (last_valid_reg && last_slot_reg == stage2_slot_reg) begin
      current_entry = last_entry_reg;
    end else if (older_valid_reg && older_slot_reg == stage2_slot_reg) begin
      current_entry = older_entry_reg;
    end else if (!stage2_occupied_reg) begin
      current_entry = {ENTRY_WIDTH{1'b0}};
    end else begin
      current_entry = read_entry;
    end
  end

  // push on the sub-list whose turn it is
  wire [TURN_WIDTH-1:0] turn = current_entry[TURN_LSB+:TURN_WIDTH];
  wire [31:0] turn_index = {{(32 - TURN_WIDTH) {1'b0}}, turn};
  reg [ENTRY_WIDTH-1:0] updated_entry;

  always @* begin
    updated_entry = current_entry;
    updated_entry[turn_index*NODE_WIDTH+:NODE_WIDTH] = stage2_node_reg;
    updated_entry[VALID_LSB+turn_index] = 1'b1;
    updated_entry[TURN_LSB+:TURN_WIDTH] = turn + 2'd1;
  end

  assign link_valid = current_entry[VALID_LSB+turn_index];
  assign link_node  = current_entry[turn_index*NODE_WIDTH+:NODE_WIDTH];

  always @(posedge clk) begin
    if (rst) begin
      last_valid_reg  <= 1'b0;
      older_valid_reg <= 1'b0;
    end else begin
      last_valid_reg  <= stage2_valid_reg;
      older_valid_reg <= last_valid_reg;
    end
    last_slot_reg   <= stage2_slot_reg;
    last_entry_reg  <= updated_entry;
    older_slot_reg  <= last_slot_reg;
    older_entry_reg <= last_entry_reg;
  end

  generate
    if (COPIES == 2) begin : g_two_copies
      // The insert reads one copy and the slot load the other, so both can
      // read every cycle.
      wire [LOAD_WIDTH-1:0] load_entry;

      lcc_ram_1r1w #(
          .DEPTH(SLOTS),
          .WIDTH(ENTRY_WIDTH)
      ) u_insert_copy (
          .clk    (clk),
          .rd_en  (rmw_valid && rmw_occupied),
          .rd_addr(rmw_slot),
          .rd_data(read_entry),
          .wr_en  (stage2_valid_reg),
          .wr_addr(stage2_slot_reg),
          .wr_data(updated_entry)
      );

      lcc_ram_1r1w #(
          .DEPTH(SLOTS),
          .WIDTH(LOAD_WIDTH)
      ) u_load_copy (
          .clk    (clk),
          .rd_en  (load_valid),
          .rd_addr(load_slot),
          .rd_data(load_entry),
          .wr_en  (stage2_valid_reg),
          .wr_addr(stage2_slot_reg),
          .wr_data(updated_entry[LOAD_WIDTH-1:0])
      );

      assign load_heads_valid = load_entry[VALID_LSB+:SUBLISTS];
      assign load_heads       = load_entry[HEADS_WIDTH-1:0];
    end else begin : g_one_copy
      // The owner keeps the insert read and the slot load apart in time.
      lcc_ram_1r1w #(
          .DEPTH(SLOTS),
          .WIDTH(ENTRY_WIDTH)
      ) u_table (
          .clk    (clk),
          .rd_en  (load_valid || (rmw_valid && rmw_occupied)),
          .rd_addr(load_valid ? load_slot : rmw_slot),
          .rd_data(read_entry),
          .wr_en  (stage2_valid_reg),
          .wr_addr(stage2_slot_reg),
          .wr_data(updated_entry)
      );

      assign load_heads_valid = read_entry[VALID_LSB+:SUBLISTS];
      assign load_heads       = read_entry[HEADS_WIDTH-1:0];
    end
  endgenerate

endmodule
