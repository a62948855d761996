module lcc_cal_drain #(
    parameter NODE_WIDTH  = 14,
    // With STORE_CLASS clear the links keep no class, and every release is
    // of class zero. The timer wheel has one class only.
    parameter STORE_CLASS = 1
) (
    input  wire                    clk,
    input  wire                    rst,
    output wire                    load_ready,
    input  wire                    load_valid,
    input  wire                    load_direct,
    input  wire                    load_cascade,
    input  wire                    load_due,
    output wire                    due_waiting,
    input  wire [             3:0] direct_heads_valid,
    input  wire [4*NODE_WIDTH-1:0] direct_heads,
    input  wire [             3:0] cascade_heads_valid,
    input  wire [4*NODE_WIDTH-1:0] cascade_heads,
    input  wire                    direct_write_valid,
    input  wire                    direct_write_due,
    input  wire [  NODE_WIDTH-1:0] direct_write_node,
    input  wire [  NODE_WIDTH+3:0] direct_write_link,
    input  wire                    cascade_write_valid,
    input  wire                    cascade_write_due,
    input  wire [  NODE_WIDTH-1:0] cascade_write_node,
    input  wire [  NODE_WIDTH+3:0] cascade_write_link,
    output wire                    release_valid,
    output wire [  NODE_WIDTH-1:0] release_node,
    output wire [             2:0] release_class,
    // The engine side's link array belongs to the owner, which may share it
    // with a list of its own. While cascade_hold is high no engine-side lane
    // issues, so the owner can read the array in that cycle.
    input  wire                    cascade_hold,
    output wire                    cascade_link_rd_en,
    output wire [  NODE_WIDTH-1:0] cascade_link_rd_addr,
    input  wire [NODE_WIDTH+(STORE_CLASS != 0 ? 3 : 0):0] cascade_link_rd_data,
    output wire                    cascade_link_wr_en,
    output wire [  NODE_WIDTH-1:0] cascade_link_wr_addr,
    output wire [NODE_WIDTH+(STORE_CLASS != 0 ? 3 : 0):0] cascade_link_wr_data
);

  `include "lcc_defs.vh"

  localparam NUM_NODES = 1 << NODE_WIDTH;
  // A port link is valid, next and class. The arrays keep the class only
  // with STORE_CLASS set.
  localparam PORT_LINK_WIDTH = NODE_WIDTH + 1 + CLASS_WIDTH;
  localparam STORED_CLASS_WIDTH = (STORE_CLASS != 0) ? CLASS_WIDTH : 0;
  localparam LINK_WIDTH = NODE_WIDTH + 1 + STORED_CLASS_WIDTH;
  localparam LINK_NEXT_LSB = STORED_CLASS_WIDTH;
  localparam LINK_VALID_BIT = STORED_CLASS_WIDTH + NODE_WIDTH;
  localparam SUBLISTS = 4;
  localparam BANK_LANES = 2 * SUBLISTS;
  localparam BANKS = 8;
  localparam BANK_WIDTH = 3;
  localparam LANES = BANKS * BANK_LANES;
  localparam PICK_WIDTH = 3;
  localparam LANE_WIDTH = BANK_WIDTH + PICK_WIDTH;
  localparam [BANK_WIDTH-1:0] BANK_ONE = 1;

  function [PICK_WIDTH-1:0] lowest_set;
    input [BANK_LANES-1:0] word;
    integer bit_index;
    begin
      lowest_set = {PICK_WIDTH{1'b0}};
      for (bit_index = BANK_LANES - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (word[bit_index]) lowest_set = bit_index[PICK_WIDTH-1:0];
      end
    end
  endfunction

  // Eight banks of eight lanes, one slot each, loaded in rotation. Lanes 0 to
  // 3 of a bank follow the direct sub-lists, lanes 4 to 7 the cascade
  // sub-lists. A bank is busy for the load, its nodes and the last link read,
  // which the input stage of the link arrays makes a cycle longer, so with
  // fewer banks a run of slots of a few nodes each would leave the drain idle
  // between slots.
  reg  [     LANES-1:0] lane_valid_reg;
  reg  [     LANES-1:0] lane_busy_reg;
  reg  [NODE_WIDTH-1:0] lane_head_reg                                [0:LANES-1];
  reg  [     BANKS-1:0] bank_reserved_reg;
  reg  [BANK_WIDTH-1:0] oldest_bank_reg;
  reg  [BANK_WIDTH-1:0] load_bank_reg;
  reg  [PICK_WIDTH-1:0] bank_turn_reg                                [0:BANKS-1];
  // lanes 4 to 7 of every bank follow the engine side
  localparam [BANK_LANES-1:0] CASCADE_BANK_LANES = {{SUBLISTS{1'b1}}, {SUBLISTS{1'b0}}};
  localparam [LANES-1:0] CASCADE_LANES = {BANKS{CASCADE_BANK_LANES}};
  wire [     LANES-1:0] lane_held = CASCADE_LANES & {LANES{cascade_hold}};
  wire [     LANES-1:0] lane_ready = lane_valid_reg & ~lane_busy_reg & ~lane_held;
  reg  [     BANKS-1:0] bank_free;
  reg  [     BANKS-1:0] bank_any_ready;

  always @* begin : bank_summary
    integer bank_index;
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      bank_free[bank_index] = !bank_reserved_reg[bank_index]
          && ~|(lane_valid_reg[bank_index*BANK_LANES+:BANK_LANES]
                | lane_busy_reg[bank_index*BANK_LANES+:BANK_LANES]);
      bank_any_ready[bank_index] = |lane_ready[bank_index*BANK_LANES+:BANK_LANES];
    end
  end

  // A load decided now is issued next cycle, after the one issued now.
  assign load_ready = load_valid ? bank_free[load_bank_reg+BANK_ONE] : bank_free[load_bank_reg];

  // round robin inside the oldest bank with a ready lane
  reg issue;
  reg [BANK_WIDTH-1:0] pick_bank;
  reg [BANK_WIDTH-1:0] age_bank;
  integer age;

  always @* begin
    issue     = 1'b0;
    pick_bank = oldest_bank_reg;
    for (age = BANKS - 1; age >= 0; age = age - 1) begin
      age_bank = oldest_bank_reg + age[BANK_WIDTH-1:0];
      if (bank_any_ready[age_bank]) begin
        issue     = 1'b1;
        pick_bank = age_bank;
      end
    end
  end

  wire [BANK_LANES-1:0] pick_ready = lane_ready[pick_bank*BANK_LANES+:BANK_LANES];
  wire [PICK_WIDTH-1:0] pick_turn = bank_turn_reg[pick_bank];
  wire [2*BANK_LANES-1:0] pick_twice = {pick_ready, pick_ready};
  wire [BANK_LANES-1:0] pick_rotated = pick_twice[{1'b0, pick_turn}+:BANK_LANES];
  wire [PICK_WIDTH-1:0] pick_lane = pick_turn + lowest_set(pick_rotated);
  wire [LANE_WIDTH-1:0] pick_index = {pick_bank, pick_lane};
  wire pick_cascade = pick_lane[2];
  wire [NODE_WIDTH-1:0] pick_node = lane_head_reg[pick_index];

  // Nodes found due while the first future slot is beyond the fine wheel go
  // on the due lists, whose heads are in registers. A due load takes both
  // lists into a bank like a slot.
  reg [SUBLISTS-1:0] due_direct_valid_reg;
  reg [NODE_WIDTH-1:0] due_direct_head_reg[0:SUBLISTS-1];
  reg [1:0] due_direct_turn_reg;
  reg [SUBLISTS-1:0] due_cascade_valid_reg;
  reg [NODE_WIDTH-1:0] due_cascade_head_reg[0:SUBLISTS-1];
  reg [1:0] due_cascade_turn_reg;
  wire take_due = load_valid && load_due;
  wire direct_due_push = direct_write_valid && direct_write_due;
  wire cascade_due_push = cascade_write_valid && cascade_write_due;
  wire [PORT_LINK_WIDTH-1:0] direct_due_link = {
    due_direct_valid_reg[due_direct_turn_reg] && !take_due,
    due_direct_head_reg[due_direct_turn_reg],
    direct_write_link[CLASS_WIDTH-1:0]
  };
  wire [PORT_LINK_WIDTH-1:0] cascade_due_link = {
    due_cascade_valid_reg[due_cascade_turn_reg] && !take_due,
    due_cascade_head_reg[due_cascade_turn_reg],
    cascade_write_link[CLASS_WIDTH-1:0]
  };
  integer sublist;

  assign due_waiting = (|due_direct_valid_reg) || (|due_cascade_valid_reg);

  always @(posedge clk) begin
    if (rst) begin
      due_direct_valid_reg  <= {SUBLISTS{1'b0}};
      due_direct_turn_reg   <= 2'd0;
      due_cascade_valid_reg <= {SUBLISTS{1'b0}};
      due_cascade_turn_reg  <= 2'd0;
    end else begin
      if (take_due) begin
        due_direct_valid_reg  <= {SUBLISTS{1'b0}};
        due_cascade_valid_reg <= {SUBLISTS{1'b0}};
      end
      if (direct_due_push) begin
        due_direct_valid_reg[due_direct_turn_reg] <= 1'b1;
        due_direct_head_reg[due_direct_turn_reg] <= direct_write_node;
        due_direct_turn_reg <= due_direct_turn_reg + 2'd1;
      end
      if (cascade_due_push) begin
        due_cascade_valid_reg[due_cascade_turn_reg] <= 1'b1;
        due_cascade_head_reg[due_cascade_turn_reg] <= cascade_write_node;
        due_cascade_turn_reg <= due_cascade_turn_reg + 2'd1;
      end
    end
  end

  // Link reads go through the input stage of the link arrays, so a read
  // returns three cycles after it is issued. The direct side's array is
  // kept here.
  // Without STORE_CLASS the class bits of the port links have no load.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PORT_LINK_WIDTH-1:0] direct_port_link = direct_write_due ? direct_due_link : direct_write_link;
  wire [PORT_LINK_WIDTH-1:0] cascade_port_link =
      cascade_write_due ? cascade_due_link : cascade_write_link;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LINK_WIDTH-1:0] direct_link;
  wire [LINK_WIDTH-1:0] cascade_link;

  lcc_ram_1r1w #(
      .DEPTH      (NUM_NODES),
      .WIDTH      (LINK_WIDTH),
      .INPUT_STAGE(1),
      .WIDE_LANES (1)
  ) u_direct_links (
      .clk    (clk),
      .rd_en  (issue && !pick_cascade),
      .rd_addr(pick_node),
      .rd_data(direct_link),
      .wr_en  (direct_write_valid),
      .wr_addr(direct_write_node),
      .wr_data(direct_port_link[PORT_LINK_WIDTH-1-:LINK_WIDTH])
  );

  assign cascade_link_rd_en   = issue && pick_cascade;
  assign cascade_link_rd_addr = pick_node;
  assign cascade_link         = cascade_link_rd_data;
  assign cascade_link_wr_en   = cascade_write_valid;
  assign cascade_link_wr_addr = cascade_write_node;
  assign cascade_link_wr_data = cascade_port_link[PORT_LINK_WIDTH-1-:LINK_WIDTH];

  reg                  read1_valid_reg;
  reg [LANE_WIDTH-1:0] read1_lane_reg;
  reg [NODE_WIDTH-1:0] read1_node_reg;
  reg                  read2_valid_reg;
  reg [LANE_WIDTH-1:0] read2_lane_reg;
  reg [NODE_WIDTH-1:0] read2_node_reg;
  reg                  read3_valid_reg;
  reg [LANE_WIDTH-1:0] read3_lane_reg;
  reg [NODE_WIDTH-1:0] read3_node_reg;

  always @(posedge clk) begin
    if (rst) begin
      read1_valid_reg <= 1'b0;
      read2_valid_reg <= 1'b0;
      read3_valid_reg <= 1'b0;
    end else begin
      read1_valid_reg <= issue;
      read2_valid_reg <= read1_valid_reg;
      read3_valid_reg <= read2_valid_reg;
    end
    read1_lane_reg <= pick_index;
    read1_node_reg <= pick_node;
    read2_lane_reg <= read1_lane_reg;
    read2_node_reg <= read1_node_reg;
    read3_lane_reg <= read2_lane_reg;
    read3_node_reg <= read2_node_reg;
  end

  wire [           LINK_WIDTH-1:0] read_link = read3_lane_reg[2] ? cascade_link : direct_link;

  // slot loads
  reg                              load1_valid_reg;
  reg  [           BANK_WIDTH-1:0] load1_bank_reg;
  reg  [                      1:0] load1_sources_reg;
  reg                              load1_due_reg;
  reg  [           BANK_LANES-1:0] load1_due_valid_reg;
  reg  [BANK_LANES*NODE_WIDTH-1:0] load1_due_heads_reg;
  reg                              load2_valid_reg;
  reg  [           BANK_WIDTH-1:0] load2_bank_reg;
  reg  [                      1:0] load2_sources_reg;
  reg                              load2_due_reg;
  reg  [           BANK_LANES-1:0] load2_due_valid_reg;
  reg  [BANK_LANES*NODE_WIDTH-1:0] load2_due_heads_reg;

  always @(posedge clk) begin
    if (rst) begin
      load1_valid_reg <= 1'b0;
      load2_valid_reg <= 1'b0;
    end else begin
      load1_valid_reg <= load_valid;
      load2_valid_reg <= load1_valid_reg;
    end
    load1_bank_reg      <= load_bank_reg;
    load1_sources_reg   <= {load_cascade, load_direct};
    load1_due_reg       <= load_due;
    load1_due_valid_reg <= {due_cascade_valid_reg, due_direct_valid_reg};
    for (sublist = 0; sublist < SUBLISTS; sublist = sublist + 1) begin
      load1_due_heads_reg[sublist*NODE_WIDTH+:NODE_WIDTH] <= due_direct_head_reg[sublist];
      load1_due_heads_reg[(SUBLISTS+sublist)*NODE_WIDTH+:NODE_WIDTH] <= due_cascade_head_reg[sublist];
    end
    load2_bank_reg      <= load1_bank_reg;
    load2_sources_reg   <= load1_sources_reg;
    load2_due_reg       <= load1_due_reg;
    load2_due_valid_reg <= load1_due_valid_reg;
    load2_due_heads_reg <= load1_due_heads_reg;
  end

  wire [BANK_LANES-1:0] loaded_valid = load2_due_reg ? load2_due_valid_reg : {
    cascade_heads_valid & {SUBLISTS{load2_sources_reg[1]}},
    direct_heads_valid & {SUBLISTS{load2_sources_reg[0]}}
  };
  wire [BANK_LANES*NODE_WIDTH-1:0] loaded_heads = load2_due_reg ? load2_due_heads_reg : {cascade_heads, direct_heads};
  integer lane;

  // lane state
  always @(posedge clk) begin
    if (rst) begin
      lane_valid_reg    <= {LANES{1'b0}};
      lane_busy_reg     <= {LANES{1'b0}};
      bank_reserved_reg <= {BANKS{1'b0}};
      oldest_bank_reg   <= {BANK_WIDTH{1'b0}};
      load_bank_reg     <= {BANK_WIDTH{1'b0}};
      begin : turn_reset
        integer bank_index;
        for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
          bank_turn_reg[bank_index] <= {PICK_WIDTH{1'b0}};
        end
      end
    end else begin
      if (issue) begin
        lane_busy_reg[pick_index] <= 1'b1;
        bank_turn_reg[pick_bank]  <= pick_lane + 3'd1;
      end
      if (read3_valid_reg) begin
        lane_busy_reg[read3_lane_reg]  <= 1'b0;
        lane_valid_reg[read3_lane_reg] <= read_link[LINK_VALID_BIT];
        lane_head_reg[read3_lane_reg]  <= read_link[LINK_NEXT_LSB+:NODE_WIDTH];
      end
      if (load_valid) begin
        bank_reserved_reg[load_bank_reg] <= 1'b1;
        load_bank_reg <= load_bank_reg + BANK_ONE;
      end
      if (load2_valid_reg) begin
        bank_reserved_reg[load2_bank_reg] <= 1'b0;
        for (lane = 0; lane < BANK_LANES; lane = lane + 1) begin
          lane_valid_reg[{load2_bank_reg, lane[PICK_WIDTH-1:0]}] <= loaded_valid[lane];
          lane_head_reg[{
            load2_bank_reg, lane[PICK_WIDTH-1:0]
          }] <= loaded_heads[lane*NODE_WIDTH+:NODE_WIDTH];
        end
      end
      // Banks are loaded in rotation, so the oldest moves on once it is free
      // and a later bank holds a slot.
      if (bank_free[oldest_bank_reg] && oldest_bank_reg != load_bank_reg) begin
        oldest_bank_reg <= oldest_bank_reg + BANK_ONE;
      end
    end
  end

  // release
  reg                   release_valid_reg;
  reg [ NODE_WIDTH-1:0] release_node_reg;
  reg [CLASS_WIDTH-1:0] release_class_reg;

  always @(posedge clk) begin
    if (rst) begin
      release_valid_reg <= 1'b0;
    end else begin
      release_valid_reg <= read3_valid_reg;
    end
    release_node_reg  <= read3_node_reg;
  end

  if (STORE_CLASS != 0) begin : g_release_class
    always @(posedge clk) begin
      release_class_reg <= read_link[CLASS_WIDTH-1:0];
    end
  end else begin : g_class_zero
    always @(posedge clk) begin
      release_class_reg <= {CLASS_WIDTH{1'b0}};
    end
  end

  assign release_valid = release_valid_reg;
  assign release_node  = release_node_reg;
  assign release_class = release_class_reg;

endmodule
