module lcc_cal_engine #(
    parameter NODE_WIDTH            = 14,
    parameter FINE_SLOTS            = 4096,
    parameter COARSE_SLOTS          = 4096,
    parameter FINE_POSITION_WIDTH   = $clog2(FINE_SLOTS),
    parameter COARSE_POSITION_WIDTH = $clog2(COARSE_SLOTS),
    parameter OFFSET_WIDTH          = FINE_POSITION_WIDTH - 2,
    parameter COARSE_WIDTH          = 60 - OFFSET_WIDTH
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire [         COARSE_WIDTH-1:0] cascade_slot,
    input  wire [                     59:0] first_future,
    input  wire [                     59:0] fine_bound,
    input  wire [         COARSE_WIDTH-1:0] coarse_bound,
    input  wire [         COARSE_WIDTH-1:0] rescan_bound,
    output wire                             load_ready,
    input  wire                             load_valid,
    input  wire [                      3:0] heads_valid,
    input  wire [         4*NODE_WIDTH-1:0] heads,
    output wire                             cascade_busy,
    input  wire                             coarse_write_valid,
    input  wire [           NODE_WIDTH-1:0] coarse_write_node,
    input  wire [          NODE_WIDTH+35:0] coarse_write_link,
    input  wire                             insert_soon,
    input  wire                             push_valid,
    input  wire [           NODE_WIDTH-1:0] push_node,
    input  wire [                      2:0] push_class,
    input  wire [                     59:0] push_slot,
    input  wire                             fine_read_taken,
    output wire                             place_fine,
    output wire                             place_coarse,
    output wire [  FINE_POSITION_WIDTH-1:0] place_fine_position,
    output wire [COARSE_POSITION_WIDTH-1:0] place_coarse_position,
    output wire [           NODE_WIDTH-1:0] place_fine_node,
    output wire [           NODE_WIDTH-1:0] place_coarse_node,
    input  wire                             fine_link_valid,
    input  wire [           NODE_WIDTH-1:0] fine_link_node,
    input  wire                             coarse_link_valid,
    input  wire [           NODE_WIDTH-1:0] coarse_link_node,
    output wire                             fine_write_valid,
    output wire                             fine_write_due,
    output wire [           NODE_WIDTH-1:0] fine_write_node,
    output wire [           NODE_WIDTH+3:0] fine_write_link,
    output wire                             overflow_any,
    output wire [         COARSE_WIDTH-1:0] overflow_min
);

  `include "lcc_defs.vh"

  localparam NUM_NODES = 1 << NODE_WIDTH;
  localparam SLOT_WIDTH60 = 60;
  localparam SLOT_LOW_WIDTH = 32;
  localparam SLOT_HIGH_WIDTH = SLOT_WIDTH60 - SLOT_LOW_WIDTH;
  localparam SUBLISTS = 4;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_INDEX_WIDTH = 3;
  localparam TALLY_WIDTH = NODE_WIDTH + 1;
  localparam [COARSE_WIDTH-1:0] NO_SLOT = {COARSE_WIDTH{1'b1}};
  localparam [TALLY_WIDTH-1:0] ONE = 1;
  localparam [SLOT_HIGH_WIDTH-1:0] ONE_HIGH = 1;
  localparam [FIFO_INDEX_WIDTH:0] ONE_ENTRY = 1;
  localparam [FIFO_INDEX_WIDTH:0] NO_ENTRY = 0;

  // Coarse slot lists and the overflow list share one link array. A link
  // holds valid, next, class and the low 32 bits of the fine slot. A
  // cascade takes the upper bits from the cascade slot, and a rescan from
  // the earliest coarse slot of the list it scans.
  localparam LINK_WIDTH = NODE_WIDTH + 1 + CLASS_WIDTH + SLOT_LOW_WIDTH;
  localparam LINK_CLASS_LSB = SLOT_LOW_WIDTH;
  localparam LINK_NEXT_LSB = SLOT_LOW_WIDTH + CLASS_WIDTH;
  localparam LINK_VALID_BIT = LINK_NEXT_LSB + NODE_WIDTH;

  // placement entry of node, class and slot
  localparam ENTRY_WIDTH = NODE_WIDTH + CLASS_WIDTH + SLOT_WIDTH60;
  localparam ENTRY_CLASS_LSB = SLOT_WIDTH60;
  localparam ENTRY_NODE_LSB = SLOT_WIDTH60 + CLASS_WIDTH;

  function [1:0] lowest_of_four;
    input [SUBLISTS-1:0] word;
    begin
      lowest_of_four = word[0] ? 2'd0 : word[1] ? 2'd1 : word[2] ? 2'd2 : word[3] ? 2'd3 : 2'd0;
    end
  endfunction

  // one lane for each sub-list of the coarse slot
  reg [SUBLISTS-1:0] lane_valid_reg;
  reg [SUBLISTS-1:0] lane_busy_reg;
  reg [NODE_WIDTH-1:0] lane_head_reg[0:SUBLISTS-1];
  reg [1:0] lane_turn_reg;
  // The overflow list is four sub-lists filled in rotation, so that a rescan
  // reads one node a cycle.
  reg scan_active_reg;
  reg [SUBLISTS-1:0] scan_valid_reg;
  reg [SUBLISTS-1:0] scan_busy_reg;
  reg [NODE_WIDTH-1:0] scan_head_reg[0:SUBLISTS-1];
  reg [1:0] scan_turn_reg;
  reg [COARSE_WIDTH-1:0] scan_min_reg;
  reg [SLOT_LOW_WIDTH-1:0] scan_low_reg;
  reg [SLOT_HIGH_WIDTH-1:0] scan_high_reg;
  reg [SLOT_HIGH_WIDTH-1:0] scan_high_next_reg;
  reg [SUBLISTS-1:0] fill_valid_reg;
  reg [NODE_WIDTH-1:0] fill_head_reg[0:SUBLISTS-1];
  reg [1:0] fill_turn_reg;
  reg [COARSE_WIDTH-1:0] fill_min_reg;
  reg [FIFO_INDEX_WIDTH:0] cascade_pending_reg;
  reg [FIFO_INDEX_WIDTH:0] rescan_pending_reg;
  reg [TALLY_WIDTH-1:0] cascade_count_reg;
  reg [TALLY_WIDTH-1:0] rescan_count_reg;
  reg load1_valid_reg;
  reg load2_valid_reg;

  // read issue
  wire [SUBLISTS-1:0] lane_ready = lane_valid_reg & ~lane_busy_reg;
  wire issue_lane = cascade_pending_reg < FIFO_DEPTH && (|lane_ready);
  wire [SUBLISTS-1:0] scan_ready = scan_valid_reg & ~scan_busy_reg;
  wire issue_scan = rescan_pending_reg < FIFO_DEPTH && !issue_lane && (|scan_ready);
  wire [2*SUBLISTS-1:0] scan_twice = {scan_ready, scan_ready};
  wire [SUBLISTS-1:0] scan_rotated = scan_twice[{1'b0, scan_turn_reg}+:SUBLISTS];
  wire [1:0] pick_scan = scan_turn_reg + lowest_of_four(scan_rotated);
  wire [2*SUBLISTS-1:0] lane_twice = {lane_ready, lane_ready};
  wire [SUBLISTS-1:0] lane_rotated = lane_twice[{1'b0, lane_turn_reg}+:SUBLISTS];
  wire [1:0] pick_lane = lane_turn_reg + lowest_of_four(lane_rotated);
  wire [NODE_WIDTH-1:0] issue_node = issue_lane ? lane_head_reg[pick_lane] : scan_head_reg[pick_scan];

  reg read1_valid_reg;
  reg read1_scan_reg;
  reg [1:0] read1_lane_reg;
  reg [NODE_WIDTH-1:0] read1_node_reg;
  reg read2_valid_reg;
  reg read2_scan_reg;
  reg [1:0] read2_lane_reg;
  reg [NODE_WIDTH-1:0] read2_node_reg;
  reg read3_valid_reg;
  reg read3_scan_reg;
  reg [1:0] read3_lane_reg;
  reg [NODE_WIDTH-1:0] read3_node_reg;

  always @(posedge clk) begin
    if (rst) begin
      read1_valid_reg <= 1'b0;
      read2_valid_reg <= 1'b0;
      read3_valid_reg <= 1'b0;
    end else begin
      read1_valid_reg <= issue_lane || issue_scan;
      read2_valid_reg <= read1_valid_reg;
      read3_valid_reg <= read2_valid_reg;
    end
    read1_scan_reg <= issue_scan;
    read1_lane_reg <= issue_lane ? pick_lane : pick_scan;
    read1_node_reg <= issue_node;
    read2_scan_reg <= read1_scan_reg;
    read2_lane_reg <= read1_lane_reg;
    read2_node_reg <= read1_node_reg;
    read3_scan_reg <= read2_scan_reg;
    read3_lane_reg <= read2_lane_reg;
    read3_node_reg <= read2_node_reg;
  end

  // The link array has a register stage in front, since its address and
  // write data would otherwise drive every macro row straight from logic.
  wire [LINK_WIDTH-1:0] link;
  reg                   link_write_valid;
  reg  [NODE_WIDTH-1:0] link_write_node;
  reg  [LINK_WIDTH-1:0] link_write_data;

  lcc_ram_1r1w #(
      .DEPTH      (NUM_NODES),
      .WIDTH      (LINK_WIDTH),
      .INPUT_STAGE(1),
      .WIDE_LANES (1)
  ) u_links (
      .clk    (clk),
      .rd_en  (issue_lane || issue_scan),
      .rd_addr(issue_node),
      .rd_data(link),
      .wr_en  (link_write_valid),
      .wr_addr(link_write_node),
      .wr_data(link_write_data)
  );

  wire read_next_valid = link[LINK_VALID_BIT];
  wire [NODE_WIDTH-1:0] read_next = link[LINK_NEXT_LSB+:NODE_WIDTH];
  wire [CLASS_WIDTH-1:0] read_class = link[LINK_CLASS_LSB+:CLASS_WIDTH];
  wire [SLOT_LOW_WIDTH-1:0] read_low = link[SLOT_LOW_WIDTH-1:0];
  // Every node of a scanned list is at or after its earliest coarse slot,
  // and less than 2^32 fine slots after it.
  wire [SLOT_HIGH_WIDTH-1:0] scan_high = (read_low < scan_low_reg) ? scan_high_next_reg : scan_high_reg;
  wire [SLOT_WIDTH60-1:0] read_slot = read3_scan_reg ? {scan_high, read_low} :
      {cascade_slot, read_low[OFFSET_WIDTH-1:0]};

  // Cascaded and rescanned nodes wait in separate placement queues. A
  // cascaded node always goes to the fine wheel, and it has the fine side
  // first. A rescanned node bound for the coarse wheel or the overflow list
  // is placed in the same cycle when those arrays are free of inserts.
  reg [ENTRY_WIDTH-1:0] cascade_entry_reg[0:FIFO_DEPTH-1];
  reg [FIFO_INDEX_WIDTH-1:0] cascade_read_reg;
  reg [FIFO_INDEX_WIDTH-1:0] cascade_write_reg;
  reg [FIFO_INDEX_WIDTH:0] cascade_queued_reg;
  reg [ENTRY_WIDTH-1:0] rescan_entry_reg[0:FIFO_DEPTH-1];
  reg [FIFO_INDEX_WIDTH-1:0] rescan_read_reg;
  reg [FIFO_INDEX_WIDTH-1:0] rescan_write_reg;
  reg [FIFO_INDEX_WIDTH:0] rescan_queued_reg;
  wire cascade_any = cascade_queued_reg != 0;
  wire rescan_any = rescan_queued_reg != 0;
  wire [ENTRY_WIDTH-1:0] cascade_head = cascade_entry_reg[cascade_read_reg];
  wire [ENTRY_WIDTH-1:0] rescan_head = rescan_entry_reg[rescan_read_reg];
  wire [SLOT_WIDTH60-1:0] cascade_head_slot = cascade_head[SLOT_WIDTH60-1:0];
  wire [SLOT_WIDTH60-1:0] rescan_head_slot = rescan_head[SLOT_WIDTH60-1:0];

  // A node whose slot is already due is placed in the first future slot.
  wire future_fine = first_future < fine_bound;
  wire cascade_before = cascade_head_slot < first_future;
  wire rescan_before = rescan_head_slot < first_future;
  wire rescan_slot_fine = rescan_head_slot < fine_bound;
  wire rescan_slot_coarse = rescan_head_slot[SLOT_WIDTH60-1:OFFSET_WIDTH] < coarse_bound;
  wire rescan_near = rescan_before || rescan_slot_fine;
  wire rescan_coarse = !rescan_near && rescan_slot_coarse;

  // fine side, the cascade head or a rescanned node due soon
  wire near_rescan = !cascade_any;
  wire near_valid = cascade_any || (rescan_any && rescan_near);
  wire [NODE_WIDTH-1:0] near_node = near_rescan ? rescan_head[ENTRY_NODE_LSB+:NODE_WIDTH] :
      cascade_head[ENTRY_NODE_LSB+:NODE_WIDTH];
  wire [CLASS_WIDTH-1:0] near_class = near_rescan ? rescan_head[ENTRY_CLASS_LSB+:CLASS_WIDTH] :
      cascade_head[ENTRY_CLASS_LSB+:CLASS_WIDTH];
  wire [FINE_POSITION_WIDTH-1:0] near_offset = near_rescan ? rescan_head_slot[FINE_POSITION_WIDTH-1:0] :
      cascade_head_slot[FINE_POSITION_WIDTH-1:0];
  wire near_before = near_rescan ? rescan_before : cascade_before;
  wire [FINE_POSITION_WIDTH-1:0] near_position = near_before ? first_future[FINE_POSITION_WIDTH-1:0] :
      near_offset;
  wire near_due = near_before && !future_fine;
  wire near_commit = near_valid && !(!near_due && fine_read_taken);

  // The coarse head table and the link array each take one insert a cycle,
  // and inserts come first. A slot load comes before a placement.
  wire far_commit = rescan_any && !rescan_near && !insert_soon && !(rescan_coarse && load_valid);

  wire commit_cascade = near_commit && !near_rescan;
  wire commit_rescan = (near_commit && near_rescan) || far_commit;

  assign place_fine            = near_commit && !near_due;
  assign place_coarse          = far_commit && rescan_coarse;
  assign place_fine_position   = near_position;
  assign place_coarse_position = rescan_head_slot[OFFSET_WIDTH+:COARSE_POSITION_WIDTH];
  assign place_fine_node       = near_node;
  assign place_coarse_node     = rescan_head[ENTRY_NODE_LSB+:NODE_WIDTH];

  reg                    near1_valid_reg;
  reg                    near1_due_reg;
  reg                    near1_rescan_reg;
  reg [  NODE_WIDTH-1:0] near1_node_reg;
  reg [ CLASS_WIDTH-1:0] near1_class_reg;
  reg                    near2_valid_reg;
  reg                    near2_due_reg;
  reg                    near2_rescan_reg;
  reg [  NODE_WIDTH-1:0] near2_node_reg;
  reg [ CLASS_WIDTH-1:0] near2_class_reg;
  reg                    far1_valid_reg;
  reg                    far1_overflow_reg;
  reg [  NODE_WIDTH-1:0] far1_node_reg;
  reg [ CLASS_WIDTH-1:0] far1_class_reg;
  reg [SLOT_WIDTH60-1:0] far1_slot_reg;
  reg                    far2_valid_reg;
  reg                    far2_overflow_reg;
  reg [  NODE_WIDTH-1:0] far2_node_reg;
  reg [ CLASS_WIDTH-1:0] far2_class_reg;
  reg [SLOT_WIDTH60-1:0] far2_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      near1_valid_reg <= 1'b0;
      near2_valid_reg <= 1'b0;
      far1_valid_reg  <= 1'b0;
      far2_valid_reg  <= 1'b0;
    end else begin
      near1_valid_reg <= near_commit;
      near2_valid_reg <= near1_valid_reg;
      far1_valid_reg  <= far_commit;
      far2_valid_reg  <= far1_valid_reg;
    end
    near1_due_reg     <= near_due;
    near1_rescan_reg  <= near_rescan;
    near1_node_reg    <= near_node;
    near1_class_reg   <= near_class;
    near2_due_reg     <= near1_due_reg;
    near2_rescan_reg  <= near1_rescan_reg;
    near2_node_reg    <= near1_node_reg;
    near2_class_reg   <= near1_class_reg;
    far1_overflow_reg <= !rescan_coarse;
    far1_node_reg     <= rescan_head[ENTRY_NODE_LSB+:NODE_WIDTH];
    far1_class_reg    <= rescan_head[ENTRY_CLASS_LSB+:CLASS_WIDTH];
    far1_slot_reg     <= rescan_head_slot;
    far2_overflow_reg <= far1_overflow_reg;
    far2_node_reg     <= far1_node_reg;
    far2_class_reg    <= far1_class_reg;
    far2_slot_reg     <= far1_slot_reg;
  end

  wire far2_coarse = far2_valid_reg && !far2_overflow_reg;
  wire far2_overflow = far2_valid_reg && far2_overflow_reg;

  assign fine_write_valid = near2_valid_reg;
  assign fine_write_due   = near2_due_reg;
  assign fine_write_node  = near2_node_reg;
  assign fine_write_link  = {fine_link_valid, fine_link_node, near2_class_reg};

  // overflow list pushes
  wire push_any = push_valid || far2_overflow;
  wire [NODE_WIDTH-1:0] push_any_node = push_valid ? push_node : far2_node_reg;
  wire [COARSE_WIDTH-1:0] push_any_coarse = push_valid ? push_slot[SLOT_WIDTH60-1:OFFSET_WIDTH] :
      far2_slot_reg[SLOT_WIDTH60-1:OFFSET_WIDTH];
  wire fill_any = |fill_valid_reg;
  wire push_lower = !fill_any || push_any_coarse < fill_min_reg;
  wire fill_turn_valid = fill_valid_reg[fill_turn_reg];
  wire [NODE_WIDTH-1:0] fill_turn_head = fill_head_reg[fill_turn_reg];

  always @* begin
    link_write_valid = coarse_write_valid || push_any || far2_coarse;
    if (coarse_write_valid) begin
      link_write_node = coarse_write_node;
      link_write_data = coarse_write_link;
    end else if (push_valid) begin
      link_write_node = push_node;
      link_write_data = {
        fill_turn_valid, fill_turn_head, push_class, push_slot[SLOT_LOW_WIDTH-1:0]
      };
    end else if (far2_overflow) begin
      link_write_node = far2_node_reg;
      link_write_data = {
        fill_turn_valid, fill_turn_head, far2_class_reg, far2_slot_reg[SLOT_LOW_WIDTH-1:0]
      };
    end else begin
      link_write_node = far2_node_reg;
      link_write_data = {
        coarse_link_valid, coarse_link_node, far2_class_reg, far2_slot_reg[SLOT_LOW_WIDTH-1:0]
      };
    end
  end

  // A rescan takes the whole overflow list and sorts each node again. It
  // starts once the earliest overflow node is due or within half a coarse
  // turn of the cascade slot.
  wire scan_start = !scan_active_reg && fill_any && !push_any
      && (fill_min_reg < rescan_bound || fill_min_reg < first_future[SLOT_WIDTH60-1:OFFSET_WIDTH]);
  wire scan_end = scan_active_reg && !(|scan_valid_reg) && !(|scan_busy_reg) && rescan_count_reg == 0;
  wire read3_done = read3_valid_reg;

  // counts
  wire [FIFO_INDEX_WIDTH:0] cascade_issued = issue_lane ? ONE_ENTRY : NO_ENTRY;
  wire [FIFO_INDEX_WIDTH:0] cascade_placed = commit_cascade ? ONE_ENTRY : NO_ENTRY;
  wire [FIFO_INDEX_WIDTH:0] cascade_returned = (read3_done && !read3_scan_reg) ? ONE_ENTRY : NO_ENTRY;
  wire [FIFO_INDEX_WIDTH:0] rescan_issued = issue_scan ? ONE_ENTRY : NO_ENTRY;
  wire [FIFO_INDEX_WIDTH:0] rescan_placed = commit_rescan ? ONE_ENTRY : NO_ENTRY;
  wire [FIFO_INDEX_WIDTH:0] rescan_returned = (read3_done && read3_scan_reg) ? ONE_ENTRY : NO_ENTRY;
  wire [TALLY_WIDTH-1:0] cascade_up = issue_lane ? ONE : {TALLY_WIDTH{1'b0}};
  wire [TALLY_WIDTH-1:0] cascade_down = (near2_valid_reg && !near2_rescan_reg) ? ONE : {TALLY_WIDTH{1'b0}};
  wire [TALLY_WIDTH-1:0] rescan_up = issue_scan ? ONE : {TALLY_WIDTH{1'b0}};
  wire [TALLY_WIDTH-1:0] rescan_down = ((near2_valid_reg && near2_rescan_reg) || far2_valid_reg) ? ONE :
      {TALLY_WIDTH{1'b0}};

  integer lane;

  always @(posedge clk) begin
    if (rst) begin
      lane_valid_reg      <= {SUBLISTS{1'b0}};
      lane_busy_reg       <= {SUBLISTS{1'b0}};
      lane_turn_reg       <= 2'd0;
      scan_active_reg     <= 1'b0;
      scan_valid_reg      <= {SUBLISTS{1'b0}};
      scan_busy_reg       <= {SUBLISTS{1'b0}};
      scan_turn_reg       <= 2'd0;
      fill_valid_reg      <= {SUBLISTS{1'b0}};
      fill_turn_reg       <= 2'd0;
      fill_min_reg        <= NO_SLOT;
      scan_min_reg        <= NO_SLOT;
      cascade_pending_reg <= NO_ENTRY;
      rescan_pending_reg  <= NO_ENTRY;
      cascade_count_reg   <= {TALLY_WIDTH{1'b0}};
      rescan_count_reg    <= {TALLY_WIDTH{1'b0}};
      cascade_read_reg    <= {FIFO_INDEX_WIDTH{1'b0}};
      cascade_write_reg   <= {FIFO_INDEX_WIDTH{1'b0}};
      cascade_queued_reg  <= NO_ENTRY;
      rescan_read_reg     <= {FIFO_INDEX_WIDTH{1'b0}};
      rescan_write_reg    <= {FIFO_INDEX_WIDTH{1'b0}};
      rescan_queued_reg   <= NO_ENTRY;
      load1_valid_reg     <= 1'b0;
      load2_valid_reg     <= 1'b0;
    end else begin
      cascade_pending_reg <= cascade_pending_reg + cascade_issued - cascade_placed;
      rescan_pending_reg <= rescan_pending_reg + rescan_issued - rescan_placed;
      cascade_count_reg <= cascade_count_reg + cascade_up - cascade_down;
      rescan_count_reg <= rescan_count_reg + rescan_up - rescan_down;

      // issue
      if (issue_lane) begin
        lane_busy_reg[pick_lane] <= 1'b1;
        lane_turn_reg <= pick_lane + 2'd1;
      end
      if (issue_scan) begin
        scan_busy_reg[pick_scan] <= 1'b1;
        scan_turn_reg <= pick_scan + 2'd1;
      end

      // link returns
      if (read3_done) begin
        if (read3_scan_reg) begin
          scan_busy_reg[read3_lane_reg[1:0]]  <= 1'b0;
          scan_valid_reg[read3_lane_reg[1:0]] <= read_next_valid;
          scan_head_reg[read3_lane_reg[1:0]]  <= read_next;
        end else begin
          lane_busy_reg[read3_lane_reg]  <= 1'b0;
          lane_valid_reg[read3_lane_reg] <= read_next_valid;
          lane_head_reg[read3_lane_reg]  <= read_next;
        end
        if (read3_scan_reg) begin
          rescan_entry_reg[rescan_write_reg] <= {read3_node_reg, read_class, read_slot};
          rescan_write_reg <= rescan_write_reg + 3'd1;
        end else begin
          cascade_entry_reg[cascade_write_reg] <= {read3_node_reg, read_class, read_slot};
          cascade_write_reg <= cascade_write_reg + 3'd1;
        end
      end
      if (commit_cascade) begin
        cascade_read_reg <= cascade_read_reg + 3'd1;
      end
      if (commit_rescan) begin
        rescan_read_reg <= rescan_read_reg + 3'd1;
      end
      cascade_queued_reg <= cascade_queued_reg + cascade_returned - cascade_placed;
      rescan_queued_reg <= rescan_queued_reg + rescan_returned - rescan_placed;

      // slot load
      load1_valid_reg <= load_valid;
      load2_valid_reg <= load1_valid_reg;
      if (load2_valid_reg) begin
        for (lane = 0; lane < SUBLISTS; lane = lane + 1) begin
          lane_valid_reg[lane] <= heads_valid[lane];
          lane_head_reg[lane]  <= heads[lane*NODE_WIDTH+:NODE_WIDTH];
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
        scan_low_reg    <= {fill_min_reg[SLOT_LOW_WIDTH-OFFSET_WIDTH-1:0], {OFFSET_WIDTH{1'b0}}};
        scan_high_reg   <= fill_min_reg[COARSE_WIDTH-1:SLOT_LOW_WIDTH-OFFSET_WIDTH];
        scan_high_next_reg <= fill_min_reg[COARSE_WIDTH-1:SLOT_LOW_WIDTH-OFFSET_WIDTH] + ONE_HIGH;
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
