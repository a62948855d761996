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
  // An entry is the four sub-list heads, the turn and a bit set once every
  // sub-list holds a node. Sub-list i is then non-empty when that bit is set
  // or i is below the turn, which takes three bits in place of four valid
  // bits and the turn.
  localparam HEADS_WIDTH = SUBLISTS * NODE_WIDTH;
  localparam TURN_LSB = HEADS_WIDTH;
  localparam FULL_BIT = TURN_LSB + TURN_WIDTH;
  localparam ENTRY_WIDTH = FULL_BIT + 1;

  // insert pipeline
  reg                      stage1_valid_reg;
  reg [POSITION_WIDTH-1:0] stage1_slot_reg;
  reg [    NODE_WIDTH-1:0] stage1_node_reg;
  reg                      stage1_occupied_reg;
  reg                      stage2_valid_reg;
  reg [POSITION_WIDTH-1:0] stage2_slot_reg;
  reg [    NODE_WIDTH-1:0] stage2_node_reg;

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
  end

  // The entry read two cycles ago misses the writes of the two inserts ahead,
  // so those are forwarded. They are forwarded even when the slot looked
  // empty, because the occupancy bit of a coarse slot is set by a rescan
  // placement in the same cycle in which an insert to that slot is sorted.
  wire [ENTRY_WIDTH-1:0] read_entry;
  reg last_valid_reg;
  reg [POSITION_WIDTH-1:0] last_slot_reg;
  reg [ENTRY_WIDTH-1:0] last_entry_reg;
  reg [ENTRY_WIDTH-1:0] older_entry_reg;

  // The source of the entry is chosen a cycle ahead, so that the write data
  // is only a push and a one-hot select deep. It reaches the macro rows
  // through the write stage of lcc_ram_1r1w, since with two copies it would
  // drive 64 of them.
  wire stage1_from_last = stage2_valid_reg && stage2_slot_reg == stage1_slot_reg;
  wire stage1_from_older = last_valid_reg && last_slot_reg == stage1_slot_reg;
  reg from_last_reg;
  reg from_older_reg;
  reg from_empty_reg;
  reg from_read_reg;

  always @(posedge clk) begin
    from_last_reg  <= stage1_from_last;
    from_older_reg <= !stage1_from_last && stage1_from_older;
    from_empty_reg <= !stage1_from_last && !stage1_from_older && !stage1_occupied_reg;
    from_read_reg  <= !stage1_from_last && !stage1_from_older && stage1_occupied_reg;
  end

  // push on the sub-list whose turn it is
  function automatic [ENTRY_WIDTH-1:0] push(input [ENTRY_WIDTH-1:0] entry,
                                            input [NODE_WIDTH-1:0] node);
    reg [TURN_WIDTH-1:0] entry_turn;
    integer sublist;
    begin
      entry_turn = entry[TURN_LSB+:TURN_WIDTH];
      push = entry;
      for (sublist = 0; sublist < SUBLISTS; sublist = sublist + 1) begin
        if (entry_turn == sublist[TURN_WIDTH-1:0]) begin
          push[sublist*NODE_WIDTH+:NODE_WIDTH] = node;
        end
      end
      push[TURN_LSB+:TURN_WIDTH] = entry_turn + 1'b1;
      push[FULL_BIT] = entry[FULL_BIT] || entry_turn == {TURN_WIDTH{1'b1}};
    end
  endfunction

  wire [ENTRY_WIDTH-1:0] current_entry =
      ({ENTRY_WIDTH{from_last_reg}} & last_entry_reg) |
      ({ENTRY_WIDTH{from_older_reg}} & older_entry_reg) |
      ({ENTRY_WIDTH{from_read_reg}} & read_entry);
  wire [ENTRY_WIDTH-1:0] last_pushed = push(last_entry_reg, stage2_node_reg);
  wire [ENTRY_WIDTH-1:0] older_pushed = push(older_entry_reg, stage2_node_reg);
  wire [ENTRY_WIDTH-1:0] empty_pushed = push({ENTRY_WIDTH{1'b0}}, stage2_node_reg);
  wire [ENTRY_WIDTH-1:0] read_pushed = push(read_entry, stage2_node_reg);
  wire [ENTRY_WIDTH-1:0] updated_entry =
      ({ENTRY_WIDTH{from_last_reg}} & last_pushed) |
      ({ENTRY_WIDTH{from_older_reg}} & older_pushed) |
      ({ENTRY_WIDTH{from_empty_reg}} & empty_pushed) |
      ({ENTRY_WIDTH{from_read_reg}} & read_pushed);
  wire [TURN_WIDTH-1:0] turn = current_entry[TURN_LSB+:TURN_WIDTH];
  wire [31:0] turn_index = {{(32 - TURN_WIDTH) {1'b0}}, turn};

  // the sub-list whose turn it is holds a node once every sub-list does
  assign link_valid = current_entry[FULL_BIT];
  assign link_node  = current_entry[turn_index*NODE_WIDTH+:NODE_WIDTH];

  always @(posedge clk) begin
    if (rst) begin
      last_valid_reg <= 1'b0;
    end else begin
      last_valid_reg <= stage2_valid_reg;
    end
    last_slot_reg   <= stage2_slot_reg;
    last_entry_reg  <= updated_entry;
    older_entry_reg <= last_entry_reg;
  end

  // valid sub-lists of a loaded entry
  function automatic [SUBLISTS-1:0] heads_valid(input [ENTRY_WIDTH-1:0] entry);
    integer sublist;
    begin
      for (sublist = 0; sublist < SUBLISTS; sublist = sublist + 1) begin
        heads_valid[sublist] = entry[FULL_BIT] || sublist[TURN_WIDTH-1:0] < entry[TURN_LSB+:TURN_WIDTH];
      end
    end
  endfunction

  generate
    if (COPIES == 2) begin : g_two_copies
      // The insert reads one copy and the slot load the other, so both can
      // read every cycle. The load copy keeps the whole entry, which is no
      // wider than its heads and four valid bits.
      wire [ENTRY_WIDTH-1:0] load_entry;

      lcc_ram_1r1w #(
          .DEPTH      (SLOTS),
          .WIDTH      (ENTRY_WIDTH),
          .WRITE_STAGE(1),
          .WIDE_LANES (1)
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
          .DEPTH      (SLOTS),
          .WIDTH      (ENTRY_WIDTH),
          .WRITE_STAGE(1),
          .WIDE_LANES (1)
      ) u_load_copy (
          .clk    (clk),
          .rd_en  (load_valid),
          .rd_addr(load_slot),
          .rd_data(load_entry),
          .wr_en  (stage2_valid_reg),
          .wr_addr(stage2_slot_reg),
          .wr_data(updated_entry)
      );

      assign load_heads_valid = heads_valid(load_entry);
      assign load_heads       = load_entry[HEADS_WIDTH-1:0];
    end else begin : g_one_copy
      // The owner keeps the insert read and the slot load apart in time. The
      // read address is chosen late in the cycle between the two, so it goes
      // through the read stage of lcc_ram_1r1w to a few flops in place of
      // every macro, and the read data then comes from the macros through
      // the row multiplexer.
      lcc_ram_1r1w #(
          .DEPTH      (SLOTS),
          .WIDTH      (ENTRY_WIDTH),
          .WRITE_STAGE(1),
          .READ_STAGE (1),
          .WIDE_LANES (1)
      ) u_table (
          .clk    (clk),
          .rd_en  (load_valid || (rmw_valid && rmw_occupied)),
          .rd_addr(load_valid ? load_slot : rmw_slot),
          .rd_data(read_entry),
          .wr_en  (stage2_valid_reg),
          .wr_addr(stage2_slot_reg),
          .wr_data(updated_entry)
      );

      assign load_heads_valid = heads_valid(read_entry);
      assign load_heads       = read_entry[HEADS_WIDTH-1:0];
    end
  endgenerate

endmodule
