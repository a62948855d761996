module lcc_cal_engine #(
    parameter NODE_WIDTH = 14
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [            49:0] cascade_slot,
    input  wire [            59:0] first_future,
    input  wire [            59:0] fine_bound,
    input  wire [            49:0] coarse_bound,
    input  wire [            49:0] rescan_bound,
    output wire                    load_ready,
    input  wire                    load_valid,
    input  wire                    load_direct,
    input  wire                    load_rescan,
    input  wire [             3:0] direct_heads_valid,
    input  wire [4*NODE_WIDTH-1:0] direct_heads,
    input  wire [             3:0] rescan_heads_valid,
    input  wire [4*NODE_WIDTH-1:0] rescan_heads,
    output wire                    cascade_busy,
    input  wire                    coarse_write_valid,
    input  wire [  NODE_WIDTH-1:0] coarse_write_node,
    input  wire [ NODE_WIDTH+13:0] coarse_write_link,
    input  wire                    push_soon,
    input  wire                    push_valid,
    input  wire [  NODE_WIDTH-1:0] push_node,
    input  wire [             2:0] push_class,
    input  wire [            59:0] push_slot,
    input  wire                    fine_read_taken,
    output wire                    place_fine,
    output wire                    place_coarse,
    output wire [            11:0] place_fine_position,
    output wire [            11:0] place_coarse_position,
    output wire [  NODE_WIDTH-1:0] place_node,
    input  wire                    fine_link_valid,
    input  wire [  NODE_WIDTH-1:0] fine_link_node,
    input  wire                    coarse_link_valid,
    input  wire [  NODE_WIDTH-1:0] coarse_link_node,
    output wire                    fine_write_valid,
    output wire                    fine_write_due,
    output wire [  NODE_WIDTH-1:0] fine_write_node,
    output wire [  NODE_WIDTH+3:0] fine_write_link,
    output wire                    overflow_any,
    output wire [            49:0] overflow_min
);

  `include "lcc_defs.vh"

  localparam NUM_NODES = 1 << NODE_WIDTH;
  localparam SLOT_WIDTH60 = 60;
  localparam COARSE_WIDTH = 50;
  localparam OFFSET_WIDTH = 10;
  localparam SUBLISTS = 4;
  localparam LANES = 2 * SUBLISTS;
  localparam PICK_WIDTH = 3;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_INDEX_WIDTH = 3;
  localparam TALLY_WIDTH = NODE_WIDTH + 1;
  localparam [COARSE_WIDTH-1:0] NO_SLOT = {COARSE_WIDTH{1'b1}};
  localparam [TALLY_WIDTH-1:0] ONE = 1;

  // direct coarse link of valid, next, class and fine offset
  localparam COARSE_LINK_WIDTH = NODE_WIDTH + 1 + CLASS_WIDTH + OFFSET_WIDTH;
  localparam COARSE_CLASS_LSB = OFFSET_WIDTH;
  localparam COARSE_NEXT_LSB = OFFSET_WIDTH + CLASS_WIDTH;
  localparam COARSE_VALID_BIT = COARSE_NEXT_LSB + NODE_WIDTH;

  // overflow link of valid, next, class and slot, also for rescanned lists
  localparam OVERFLOW_LINK_WIDTH = NODE_WIDTH + 1 + CLASS_WIDTH + SLOT_WIDTH60;
  localparam OVERFLOW_CLASS_LSB = SLOT_WIDTH60;
  localparam OVERFLOW_NEXT_LSB = SLOT_WIDTH60 + CLASS_WIDTH;
  localparam OVERFLOW_VALID_BIT = OVERFLOW_NEXT_LSB + NODE_WIDTH;

  // placement entry of rescan flag, node, class and slot
  localparam ENTRY_WIDTH = 1 + NODE_WIDTH + CLASS_WIDTH + SLOT_WIDTH60;
  localparam ENTRY_CLASS_LSB = SLOT_WIDTH60;
  localparam ENTRY_NODE_LSB = SLOT_WIDTH60 + CLASS_WIDTH;
  localparam ENTRY_RESCAN_BIT = ENTRY_NODE_LSB + NODE_WIDTH;

  function [PICK_WIDTH-1:0] lowest_set;
    input [LANES-1:0] word;
    integer bit_index;
    begin
      lowest_set = {PICK_WIDTH{1'b0}};
      for (bit_index = LANES - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (word[bit_index]) lowest_set = bit_index[PICK_WIDTH-1:0];
      end
    end
  endfunction

  function [1:0] lowest_of_four;
    input [SUBLISTS-1:0] word;
    begin
      lowest_of_four = word[0] ? 2'd0 : word[1] ? 2'd1 : word[2] ? 2'd2 : word[3] ? 2'd3 : 2'd0;
    end
  endfunction

  // Lanes 0 to 3 follow the direct sub-lists of the coarse slot, lanes 4 to
  // 7 the rescanned sub-lists, whose links are in the overflow array.
  reg [LANES-1:0] lane_valid_reg;
  reg [LANES-1:0] lane_busy_reg;
  reg [NODE_WIDTH-1:0] lane_head_reg[0:LANES-1];
  reg [PICK_WIDTH-1:0] lane_turn_reg;
  // The overflow list is four sub-lists filled in rotation, so that a rescan
  // reads one node a cycle.
  reg scan_active_reg;
  reg [SUBLISTS-1:0] scan_valid_reg;
  reg [SUBLISTS-1:0] scan_busy_reg;
  reg [NODE_WIDTH-1:0] scan_head_reg[0:SUBLISTS-1];
  reg [1:0] scan_turn_reg;
  reg [COARSE_WIDTH-1:0] scan_min_reg;
  reg [SUBLISTS-1:0] fill_valid_reg;
  reg [NODE_WIDTH-1:0] fill_head_reg[0:SUBLISTS-1];
  reg [1:0] fill_turn_reg;
  reg [COARSE_WIDTH-1:0] fill_min_reg;
  reg [FIFO_INDEX_WIDTH:0] pending_reg;
  reg [TALLY_WIDTH-1:0] cascade_count_reg;
  reg [TALLY_WIDTH-1:0] rescan_count_reg;
  reg load1_valid_reg;
  reg [1:0] load1_sources_reg;
  reg load2_valid_reg;
  reg [1:0] load2_sources_reg;

  // read issue
  wire [LANES-1:0] lane_ready = lane_valid_reg & ~lane_busy_reg;
  wire credit = pending_reg < FIFO_DEPTH;
  wire issue_lane = credit && (|lane_ready);
  wire [SUBLISTS-1:0] scan_ready = scan_valid_reg & ~scan_busy_reg;
  wire issue_scan = credit && !(|lane_ready) && (|scan_ready);
  wire [2*SUBLISTS-1:0] scan_twice = {scan_ready, scan_ready};
  wire [SUBLISTS-1:0] scan_rotated = scan_twice[{1'b0, scan_turn_reg}+:SUBLISTS];
  wire [1:0] pick_scan = scan_turn_reg + lowest_of_four(scan_rotated);
  wire [2*LANES-1:0] lane_twice = {lane_ready, lane_ready};
  wire [LANES-1:0] lane_rotated = lane_twice[{1'b0, lane_turn_reg}+:LANES];
  wire [PICK_WIDTH-1:0] pick_lane = lane_turn_reg + lowest_set(lane_rotated);
  wire pick_overflow = pick_lane[2];
  wire [NODE_WIDTH-1:0] issue_node = issue_lane ? lane_head_reg[pick_lane] : scan_head_reg[pick_scan];
  wire read_direct = issue_lane && !pick_overflow;
  wire read_overflow = (issue_lane && pick_overflow) || issue_scan;

  reg read1_valid_reg;
  reg read1_scan_reg;
  reg [PICK_WIDTH-1:0] read1_lane_reg;
  reg [NODE_WIDTH-1:0] read1_node_reg;
  reg read2_valid_reg;
  reg read2_scan_reg;
  reg [PICK_WIDTH-1:0] read2_lane_reg;
  reg [NODE_WIDTH-1:0] read2_node_reg;

  always @(posedge clk) begin
    if (rst) begin
      read1_valid_reg <= 1'b0;
      read2_valid_reg <= 1'b0;
    end else begin
      read1_valid_reg <= issue_lane || issue_scan;
      read2_valid_reg <= read1_valid_reg;
    end
    read1_scan_reg <= issue_scan;
    read1_lane_reg <= issue_lane ? pick_lane : {1'b0, pick_scan};
    read1_node_reg <= issue_node;
    read2_scan_reg <= read1_scan_reg;
    read2_lane_reg <= read1_lane_reg;
    read2_node_reg <= read1_node_reg;
  end

  // link arrays
  wire [  COARSE_LINK_WIDTH-1:0] coarse_link;
  wire [OVERFLOW_LINK_WIDTH-1:0] overflow_link;
  reg                            overflow_write_valid;
  reg  [         NODE_WIDTH-1:0] overflow_write_node;
  reg  [OVERFLOW_LINK_WIDTH-1:0] overflow_write_link;

  lcc_ram_1r1w #(
      .DEPTH(NUM_NODES),
      .WIDTH(COARSE_LINK_WIDTH)
  ) u_coarse_links (
      .clk    (clk),
      .rd_en  (read_direct),
      .rd_addr(issue_node),
      .rd_data(coarse_link),
      .wr_en  (coarse_write_valid),
      .wr_addr(coarse_write_node),
      .wr_data(coarse_write_link)
  );

  lcc_ram_1r1w #(
      .DEPTH(NUM_NODES),
      .WIDTH(OVERFLOW_LINK_WIDTH)
  ) u_overflow_links (
      .clk    (clk),
      .rd_en  (read_overflow),
      .rd_addr(issue_node),
      .rd_data(overflow_link),
      .wr_en  (overflow_write_valid),
      .wr_addr(overflow_write_node),
      .wr_data(overflow_write_link)
  );

  wire read_from_overflow = read2_scan_reg || read2_lane_reg[2];
  wire read_next_valid = read_from_overflow ? overflow_link[OVERFLOW_VALID_BIT] : coarse_link[COARSE_VALID_BIT];
  wire [NODE_WIDTH-1:0] read_next = read_from_overflow ?
      overflow_link[OVERFLOW_NEXT_LSB+:NODE_WIDTH] : coarse_link[COARSE_NEXT_LSB+:NODE_WIDTH];
  wire [CLASS_WIDTH-1:0] read_class = read_from_overflow ?
      overflow_link[OVERFLOW_CLASS_LSB+:CLASS_WIDTH] : coarse_link[COARSE_CLASS_LSB+:CLASS_WIDTH];
  wire [SLOT_WIDTH60-1:0] read_slot = read_from_overflow ? overflow_link[SLOT_WIDTH60-1:0] :
      {cascade_slot, coarse_link[OFFSET_WIDTH-1:0]};

  // placement queue
  reg [ENTRY_WIDTH-1:0] fifo_entry_reg[0:FIFO_DEPTH-1];
  reg [FIFO_INDEX_WIDTH-1:0] fifo_read_reg;
  reg [FIFO_INDEX_WIDTH-1:0] fifo_write_reg;
  reg [FIFO_INDEX_WIDTH:0] fifo_count_reg;
  wire [ENTRY_WIDTH-1:0] head_entry = fifo_entry_reg[fifo_read_reg];
  wire head_rescan = head_entry[ENTRY_RESCAN_BIT];
  wire [NODE_WIDTH-1:0] head_node = head_entry[ENTRY_NODE_LSB+:NODE_WIDTH];
  wire [CLASS_WIDTH-1:0] head_class = head_entry[ENTRY_CLASS_LSB+:CLASS_WIDTH];
  wire [SLOT_WIDTH60-1:0] head_slot = head_entry[SLOT_WIDTH60-1:0];

  // A node whose slot is already due is placed in the first future slot.
  wire before_future = head_slot < first_future;
  wire slot_fine = head_slot < fine_bound;
  wire slot_coarse = head_slot[59:10] < coarse_bound;
  wire future_fine = first_future < fine_bound;
  wire [SLOT_WIDTH60-1:0] target_slot = before_future ? first_future : head_slot;
  wire target_due = before_future && !future_fine;
  wire target_fine = before_future ? future_fine : slot_fine;
  wire target_coarse = !before_future && !slot_fine && slot_coarse;
  wire target_overflow = !before_future && !slot_fine && !slot_coarse;

  // The overflow array has one write port, and direct pushes come first.
  wire stall = (target_fine && fine_read_taken) || (target_coarse && load_valid && load_rescan)
      || ((target_coarse || target_overflow) && push_soon);
  wire commit = fifo_count_reg != 0 && !stall;

  assign place_fine            = commit && target_fine;
  assign place_coarse          = commit && target_coarse;
  assign place_fine_position   = target_slot[11:0];
  assign place_coarse_position = target_slot[21:10];
  assign place_node            = head_node;

  reg                    place1_valid_reg;
  reg                    place1_rescan_reg;
  reg [             1:0] place1_target_reg;
  reg [  NODE_WIDTH-1:0] place1_node_reg;
  reg [ CLASS_WIDTH-1:0] place1_class_reg;
  reg [SLOT_WIDTH60-1:0] place1_slot_reg;
  reg                    place2_valid_reg;
  reg                    place2_rescan_reg;
  reg [             1:0] place2_target_reg;
  reg [  NODE_WIDTH-1:0] place2_node_reg;
  reg [ CLASS_WIDTH-1:0] place2_class_reg;
  reg [SLOT_WIDTH60-1:0] place2_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      place1_valid_reg <= 1'b0;
      place2_valid_reg <= 1'b0;
    end else begin
      place1_valid_reg <= commit;
      place2_valid_reg <= place1_valid_reg;
    end
    place1_rescan_reg <= head_rescan;
    place1_target_reg <= {target_coarse || target_due, target_fine || target_due};
    place1_node_reg   <= head_node;
    place1_class_reg  <= head_class;
    place1_slot_reg   <= target_slot;
    place2_rescan_reg <= place1_rescan_reg;
    place2_target_reg <= place1_target_reg;
    place2_node_reg   <= place1_node_reg;
    place2_class_reg  <= place1_class_reg;
    place2_slot_reg   <= place1_slot_reg;
  end

  wire place2_fine = place2_valid_reg && place2_target_reg == 2'b01;
  wire place2_coarse = place2_valid_reg && place2_target_reg == 2'b10;
  wire place2_due = place2_valid_reg && place2_target_reg == 2'b11;
  wire place2_overflow = place2_valid_reg && place2_target_reg == 2'b00;

  assign fine_write_valid = place2_fine || place2_due;
  assign fine_write_due   = place2_due;
  assign fine_write_node  = place2_node_reg;
  assign fine_write_link  = {fine_link_valid, fine_link_node, place2_class_reg};

  // overflow list pushes
  wire push_any = push_valid || place2_overflow;
  wire [NODE_WIDTH-1:0] push_any_node = push_valid ? push_node : place2_node_reg;
  wire [COARSE_WIDTH-1:0] push_any_coarse = push_valid ? push_slot[59:10] : place2_slot_reg[59:10];
  wire fill_any = |fill_valid_reg;
  wire push_lower = !fill_any || push_any_coarse < fill_min_reg;
  wire fill_turn_valid = fill_valid_reg[fill_turn_reg];
  wire [NODE_WIDTH-1:0] fill_turn_head = fill_head_reg[fill_turn_reg];

  always @* begin
    overflow_write_valid = push_any || place2_coarse;
    if (push_valid) begin
      overflow_write_node = push_node;
      overflow_write_link = {fill_turn_valid, fill_turn_head, push_class, push_slot};
    end else if (place2_overflow) begin
      overflow_write_node = place2_node_reg;
      overflow_write_link = {fill_turn_valid, fill_turn_head, place2_class_reg, place2_slot_reg};
    end else begin
      overflow_write_node = place2_node_reg;
      overflow_write_link = {
        coarse_link_valid, coarse_link_node, place2_class_reg, place2_slot_reg
      };
    end
  end

  // A rescan takes the whole overflow list and sorts each node again. It
  // starts once the earliest overflow node is due or within half a coarse
  // turn of the cascade slot.
  wire scan_start = !scan_active_reg && fill_any && !push_any
      && (fill_min_reg < rescan_bound || fill_min_reg < first_future[59:10]);
  wire scan_end = scan_active_reg && !(|scan_valid_reg) && !(|scan_busy_reg) && rescan_count_reg == 0;
  wire read2_done = read2_valid_reg;
  wire place2_done = place2_valid_reg;

  // counts
  wire [FIFO_INDEX_WIDTH:0] pending_up = {{FIFO_INDEX_WIDTH{1'b0}}, issue_lane || issue_scan};
  wire [FIFO_INDEX_WIDTH:0] pending_down = {{FIFO_INDEX_WIDTH{1'b0}}, commit};
  wire [TALLY_WIDTH-1:0] cascade_up = issue_lane ? ONE : {TALLY_WIDTH{1'b0}};
  wire [TALLY_WIDTH-1:0] cascade_down = (place2_done && !place2_rescan_reg) ? ONE : {TALLY_WIDTH{1'b0}};
  wire [TALLY_WIDTH-1:0] rescan_up = issue_scan ? ONE : {TALLY_WIDTH{1'b0}};
  wire [TALLY_WIDTH-1:0] rescan_down = (place2_done && place2_rescan_reg) ? ONE : {TALLY_WIDTH{1'b0}};

  integer lane;

  always @(posedge clk) begin
    if (rst) begin
      lane_valid_reg    <= {LANES{1'b0}};
      lane_busy_reg     <= {LANES{1'b0}};
      lane_turn_reg     <= {PICK_WIDTH{1'b0}};
      scan_active_reg   <= 1'b0;
      scan_valid_reg    <= {SUBLISTS{1'b0}};
      scan_busy_reg     <= {SUBLISTS{1'b0}};
      scan_turn_reg     <= 2'd0;
      fill_valid_reg    <= {SUBLISTS{1'b0}};
      fill_turn_reg     <= 2'd0;
      fill_min_reg      <= NO_SLOT;
      scan_min_reg      <= NO_SLOT;
      pending_reg       <= {(FIFO_INDEX_WIDTH + 1) {1'b0}};
      cascade_count_reg <= {TALLY_WIDTH{1'b0}};
      rescan_count_reg  <= {TALLY_WIDTH{1'b0}};
      fifo_read_reg     <= {FIFO_INDEX_WIDTH{1'b0}};
      fifo_write_reg    <= {FIFO_INDEX_WIDTH{1'b0}};
      fifo_count_reg    <= {(FIFO_INDEX_WIDTH + 1) {1'b0}};
      load1_valid_reg   <= 1'b0;
      load2_valid_reg   <= 1'b0;
    end else begin
      pending_reg       <= pending_reg + pending_up - pending_down;
      cascade_count_reg <= cascade_count_reg + cascade_up - cascade_down;
      rescan_count_reg  <= rescan_count_reg + rescan_up - rescan_down;

      // issue
      if (issue_lane) begin
        lane_busy_reg[pick_lane] <= 1'b1;
        lane_turn_reg <= pick_lane + 3'd1;
      end
      if (issue_scan) begin
        scan_busy_reg[pick_scan] <= 1'b1;
        scan_turn_reg <= pick_scan + 2'd1;
      end

      // link returns
      if (read2_done) begin
        if (read2_scan_reg) begin
          scan_busy_reg[read2_lane_reg[1:0]]  <= 1'b0;
          scan_valid_reg[read2_lane_reg[1:0]] <= read_next_valid;
          scan_head_reg[read2_lane_reg[1:0]]  <= read_next;
        end else begin
          lane_busy_reg[read2_lane_reg]  <= 1'b0;
          lane_valid_reg[read2_lane_reg] <= read_next_valid;
          lane_head_reg[read2_lane_reg]  <= read_next;
        end
        fifo_entry_reg[fifo_write_reg] <= {read2_scan_reg, read2_node_reg, read_class, read_slot};
        fifo_write_reg <= fifo_write_reg + 3'd1;
      end
      if (commit) begin
        fifo_read_reg <= fifo_read_reg + 3'd1;
      end
      fifo_count_reg <= fifo_count_reg + {{FIFO_INDEX_WIDTH{1'b0}}, read2_done} - {{FIFO_INDEX_WIDTH{1'b0}}, commit};

      // slot load
      load1_valid_reg <= load_valid;
      load1_sources_reg <= {load_rescan, load_direct};
      load2_valid_reg <= load1_valid_reg;
      load2_sources_reg <= load1_sources_reg;
      if (load2_valid_reg) begin
        for (lane = 0; lane < SUBLISTS; lane = lane + 1) begin
          lane_valid_reg[lane] <= direct_heads_valid[lane] && load2_sources_reg[0];
          lane_head_reg[lane] <= direct_heads[lane*NODE_WIDTH+:NODE_WIDTH];
          lane_valid_reg[SUBLISTS+lane] <= rescan_heads_valid[lane] && load2_sources_reg[1];
          lane_head_reg[SUBLISTS+lane] <= rescan_heads[lane*NODE_WIDTH+:NODE_WIDTH];
        end
      end

      // overflow lists
      if (push_any) begin
        fill_valid_reg[fill_turn_reg] <= 1'b1;
        fill_head_reg[fill_turn_reg] <= push_any_node;
        fill_turn_reg <= fill_turn_reg + 2'd1;
        if (push_lower) begin
          fill_min_reg <= push_any_coarse;
        end
      end
      if (scan_start) begin
        scan_active_reg <= 1'b1;
        scan_valid_reg  <= fill_valid_reg;
        scan_min_reg    <= fill_min_reg;
        fill_valid_reg  <= {SUBLISTS{1'b0}};
        fill_min_reg    <= NO_SLOT;
        for (lane = 0; lane < SUBLISTS; lane = lane + 1) begin
          scan_head_reg[lane] <= fill_head_reg[lane];
        end
      end
      if (scan_end) begin
        scan_active_reg <= 1'b0;
        scan_min_reg    <= NO_SLOT;
      end
    end
  end

  // overflow summary for the cascade pointer
  reg overflow_any_reg;
  reg [COARSE_WIDTH-1:0] overflow_min_reg;

  always @(posedge clk) begin
    if (rst) begin
      overflow_any_reg <= 1'b0;
      overflow_min_reg <= NO_SLOT;
    end else begin
      overflow_any_reg <= fill_any || scan_active_reg;
      overflow_min_reg <= (scan_active_reg && scan_min_reg < fill_min_reg) ? scan_min_reg : fill_min_reg;
    end
  end

  assign overflow_any = overflow_any_reg;
  assign overflow_min = overflow_min_reg;
  assign load_ready = !cascade_busy;
  assign cascade_busy = (|lane_valid_reg) || (|lane_busy_reg) || load1_valid_reg || load2_valid_reg
      || cascade_count_reg != 0;

endmodule
