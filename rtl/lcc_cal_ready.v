module lcc_cal_ready #(
    parameter NODE_WIDTH = 14
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  append_valid,
    input  wire [NODE_WIDTH-1:0] append_node,
    input  wire [           2:0] append_class,
    output wire [           7:0] ready_nonempty,
    input  wire                  pop_valid,
    input  wire [           2:0] pop_class,
    output wire [NODE_WIDTH-1:0] pop_node
);

  `include "lcc_defs.vh"

  localparam NUM_NODES = 1 << NODE_WIDTH;
  localparam TURN_WIDTH = 2;
  localparam LIST_WIDTH = CLASS_WIDTH + TURN_WIDTH;
  localparam NUM_LISTS = 1 << LIST_WIDTH;

  // Each class is four sub-lists, appended and popped in the same rotation,
  // so that a pop can wait three cycles for the next link of its sub-list.
  reg [NUM_LISTS-1:0] has_reg;
  reg [NUM_LISTS-1:0] fetch_reg;
  reg [NODE_WIDTH-1:0] head_reg[0:NUM_LISTS-1];
  reg [NODE_WIDTH-1:0] tail_reg[0:NUM_LISTS-1];
  reg [TURN_WIDTH-1:0] append_turn_reg[0:NUM_CLASSES-1];
  reg [TURN_WIDTH-1:0] pop_turn_reg[0:NUM_CLASSES-1];
  integer class_index;
  integer reset_index;

  wire [LIST_WIDTH-1:0] append_list = {append_class, append_turn_reg[append_class]};
  wire [LIST_WIDTH-1:0] pop_list = {pop_class, pop_turn_reg[pop_class]};
  wire pop_last = head_reg[pop_list] == tail_reg[pop_list];
  wire same_list = append_valid && pop_valid && append_list == pop_list;
  wire append_to_empty = !has_reg[append_list] || (same_list && pop_last);
  wire fetch_next = pop_valid && !pop_last;

  reg [NUM_CLASSES-1:0] ready;

  always @* begin
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin
      ready[class_index] = has_reg[{class_index[CLASS_WIDTH-1:0], pop_turn_reg[class_index]}]
          && !fetch_reg[{class_index[CLASS_WIDTH-1:0], pop_turn_reg[class_index]}];
    end
  end

  assign ready_nonempty = ready;
  assign pop_node = head_reg[pop_list];

  // link fetch after a pop
  reg                   fetch1_valid_reg;
  reg  [LIST_WIDTH-1:0] fetch1_list_reg;
  reg                   fetch2_valid_reg;
  reg  [LIST_WIDTH-1:0] fetch2_list_reg;
  reg                   fetch3_valid_reg;
  reg  [LIST_WIDTH-1:0] fetch3_list_reg;
  wire [NODE_WIDTH-1:0] fetched_node;

  always @(posedge clk) begin
    if (rst) begin
      fetch1_valid_reg <= 1'b0;
      fetch2_valid_reg <= 1'b0;
      fetch3_valid_reg <= 1'b0;
    end else begin
      fetch1_valid_reg <= fetch_next;
      fetch2_valid_reg <= fetch1_valid_reg;
      fetch3_valid_reg <= fetch2_valid_reg;
    end
    fetch1_list_reg <= pop_list;
    fetch2_list_reg <= fetch1_list_reg;
    fetch3_list_reg <= fetch2_list_reg;
  end

  // The input stage of the link array takes the place of the first fetch
  // register, so the next head still arrives three cycles after the pop.
  // An append now writes one cycle later. No fetch reads that link in the
  // meantime, because a pop fetches only when its head is not the tail that
  // the append links.
  lcc_ram_1r1w #(
      .DEPTH      (NUM_NODES),
      .WIDTH      (NODE_WIDTH),
      .INPUT_STAGE(1),
      .WIDE_LANES (1)
  ) u_links (
      .clk    (clk),
      .rd_en  (fetch_next),
      .rd_addr(head_reg[pop_list]),
      .rd_data(fetched_node),
      .wr_en  (append_valid && !append_to_empty),
      .wr_addr(tail_reg[append_list]),
      .wr_data(append_node)
  );

  // list state
  always @(posedge clk) begin
    if (rst) begin
      has_reg   <= {NUM_LISTS{1'b0}};
      fetch_reg <= {NUM_LISTS{1'b0}};
      for (reset_index = 0; reset_index < NUM_CLASSES; reset_index = reset_index + 1) begin
        append_turn_reg[reset_index] <= {TURN_WIDTH{1'b0}};
        pop_turn_reg[reset_index]    <= {TURN_WIDTH{1'b0}};
      end
    end else begin
      if (fetch3_valid_reg) begin
        fetch_reg[fetch3_list_reg] <= 1'b0;
        head_reg[fetch3_list_reg]  <= fetched_node;
      end
      if (pop_valid) begin
        pop_turn_reg[pop_class] <= pop_turn_reg[pop_class] + 2'd1;
        if (pop_last) begin
          has_reg[pop_list] <= 1'b0;
        end else begin
          fetch_reg[pop_list] <= 1'b1;
        end
      end
      if (append_valid) begin
        append_turn_reg[append_class] <= append_turn_reg[append_class] + 2'd1;
        tail_reg[append_list] <= append_node;
        if (append_to_empty) begin
          has_reg[append_list]  <= 1'b1;
          head_reg[append_list] <= append_node;
        end
      end
    end
  end

endmodule
