module lcc_timer_wheel #(
    parameter NUM_CONN   = 8192,
    parameter NODE_WIDTH = $clog2(NUM_CONN) + 1
) (
    input  wire                  clk,
    input  wire                  rst,
    output wire                  init_done,
    // ticks are 1,024 ns, so the low bits of the time are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          63:0] now_ns,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                  s_insert_valid,
    output wire                  s_insert_ready,
    input  wire [NODE_WIDTH-1:0] s_insert_node,
    input  wire [          19:0] s_insert_tick,
    output wire                  m_fire_valid,
    input  wire                  m_fire_ready,
    output wire [NODE_WIDTH-1:0] m_fire_node,
    output wire [  NODE_WIDTH:0] node_count
);

  `include "lcc_defs.vh"

  localparam SLOTS = 4096;
  localparam POSITION_WIDTH = 12;
  localparam TICK_SLOT_WIDTH = 64 - TIMER_TICK_SHIFT;
  localparam PERIOD_LSB = 11;
  localparam STORED_WIDTH = 32;
  localparam LINK_WIDTH = NODE_WIDTH + 1;
  localparam OVERFLOW_WIDTH = LINK_WIDTH + STORED_WIDTH;
  localparam [TICK_SLOT_WIDTH-1:0] ONE_TICK_SLOT = 1;
  localparam [TICK_SLOT_WIDTH-1:0] WHEEL_SPAN = SLOTS;
  localparam [CLASS_WIDTH-1:0] FIRE_CLASS = 0;
  // Placements never target a slot below the first future slot of the cycle
  // they are sorted in, and finish their writes three cycles later. The drain
  // only passes slots below the first future slot of DUE_DELAY cycles ago,
  // the same margin as in the pacing calendar.
  localparam DUE_DELAY = 8;
  localparam [5:0] INIT_CYCLES = 6'd32;

  // init
  reg [5:0] init_count_reg;
  reg init_done_reg;
  wire caught_up;

  always @(posedge clk) begin
    if (rst) begin
      init_count_reg <= 6'd0;
      init_done_reg  <= 1'b0;
    end else if (!init_done_reg) begin
      if (init_count_reg != INIT_CYCLES) begin
        init_count_reg <= init_count_reg + 6'd1;
      end
      init_done_reg <= init_count_reg == INIT_CYCLES && caught_up;
    end
  end

  assign init_done = init_done_reg;
  assign s_insert_ready = init_done_reg;

  // time
  reg [TICK_SLOT_WIDTH-1:0] tick_reg;
  reg [TICK_SLOT_WIDTH-1:0] due_slot_reg;
  reg [TICK_SLOT_WIDTH-1:0] first_future_reg;
  reg [TICK_SLOT_WIDTH-1:0] future_delay_reg[0:DUE_DELAY-1];
  integer delay;

  always @(posedge clk) begin
    if (rst) begin
      tick_reg         <= {TICK_SLOT_WIDTH{1'b0}};
      due_slot_reg     <= {TICK_SLOT_WIDTH{1'b0}};
      first_future_reg <= {TICK_SLOT_WIDTH{1'b0}};
      for (delay = 0; delay < DUE_DELAY; delay = delay + 1) begin
        future_delay_reg[delay] <= {TICK_SLOT_WIDTH{1'b0}};
      end
    end else begin
      tick_reg <= now_ns[63:TIMER_TICK_SHIFT];
      if (tick_reg > due_slot_reg) begin
        due_slot_reg <= tick_reg;
      end
      first_future_reg <= due_slot_reg + ONE_TICK_SLOT;
      future_delay_reg[0] <= first_future_reg;
      for (delay = 1; delay < DUE_DELAY; delay = delay + 1) begin
        future_delay_reg[delay] <= future_delay_reg[delay-1];
      end
    end
  end

  wire [TICK_SLOT_WIDTH-1:0] drain_limit = future_delay_reg[DUE_DELAY-1];

  reg [TICK_SLOT_WIDTH-1:0] drain_slot_reg;
  reg [TICK_SLOT_WIDTH-1:0] wheel_bound_reg;
  wire [SLOTS-1:0] insert_occupied;
  wire [SLOTS-1:0] rescan_occupied;

  assign caught_up = wheel_bound_reg > drain_limit;

  // insert accept
  wire accept = s_insert_valid && init_done_reg;
  reg insert1_valid_reg;
  reg [NODE_WIDTH-1:0] insert1_node_reg;
  reg [TIMER_TICK_WIDTH-1:0] insert1_ahead_reg;
  reg [TICK_SLOT_WIDTH-1:0] insert1_now_reg;

  always @(posedge clk) begin
    if (rst) begin
      insert1_valid_reg <= 1'b0;
    end else begin
      insert1_valid_reg <= accept;
    end
    insert1_node_reg  <= s_insert_node;
    insert1_ahead_reg <= s_insert_tick - now_ns[TIMER_TICK_SHIFT+:TIMER_TICK_WIDTH];
    insert1_now_reg   <= now_ns[63:TIMER_TICK_SHIFT];
  end

  // absolute slot
  wire insert1_past = insert1_ahead_reg[TIMER_TICK_WIDTH-1]
      || insert1_ahead_reg == {TIMER_TICK_WIDTH{1'b0}};
  reg insert2_valid_reg;
  reg [NODE_WIDTH-1:0] insert2_node_reg;
  reg [TICK_SLOT_WIDTH-1:0] insert2_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      insert2_valid_reg <= 1'b0;
    end else begin
      insert2_valid_reg <= insert1_valid_reg;
    end
    insert2_node_reg <= insert1_node_reg;
    // A tick at or before the present becomes the next tick, whatever the
    // first future slot, which trails the time by a few cycles.
    insert2_slot_reg <= insert1_now_reg + (insert1_past ? ONE_TICK_SLOT : {
      {(TICK_SLOT_WIDTH - TIMER_TICK_WIDTH) {insert1_ahead_reg[TIMER_TICK_WIDTH-1]}}, insert1_ahead_reg
    });
  end

  // A due node goes to the first future slot, or to the due list when that
  // slot is beyond the wheel. Later nodes go to their slot or to overflow.
  wire insert_before_future = insert2_slot_reg < first_future_reg;
  wire future_in_wheel = first_future_reg < wheel_bound_reg;
  wire insert_slot_in_wheel = insert2_slot_reg < wheel_bound_reg;
  wire insert_due = insert_before_future && !future_in_wheel;
  wire insert_wheel = insert_before_future ? future_in_wheel : insert_slot_in_wheel;
  wire [POSITION_WIDTH-1:0] insert_position = insert_before_future ?
      first_future_reg[POSITION_WIDTH-1:0] : insert2_slot_reg[POSITION_WIDTH-1:0];
  wire insert_wheel_set = insert2_valid_reg && insert_wheel;

  reg insert3_valid_reg;
  reg [1:0] insert3_target_reg;
  reg insert3_occupied_reg;
  reg insert3_rescan_occupied_reg;
  reg [NODE_WIDTH-1:0] insert3_node_reg;
  reg [POSITION_WIDTH-1:0] insert3_position_reg;
  reg [STORED_WIDTH-1:0] insert3_stored_reg;
  reg insert4_valid_reg;
  reg [1:0] insert4_target_reg;
  reg [NODE_WIDTH-1:0] insert4_node_reg;
  reg [STORED_WIDTH-1:0] insert4_stored_reg;
  reg insert5_valid_reg;
  reg [1:0] insert5_target_reg;
  reg [NODE_WIDTH-1:0] insert5_node_reg;
  reg [STORED_WIDTH-1:0] insert5_stored_reg;
  reg insert4_divert_reg;
  reg insert5_divert_reg;
  wire insert_divert;

  always @(posedge clk) begin
    if (rst) begin
      insert3_valid_reg  <= 1'b0;
      insert4_valid_reg  <= 1'b0;
      insert5_valid_reg  <= 1'b0;
      insert4_divert_reg <= 1'b0;
      insert5_divert_reg <= 1'b0;
    end else begin
      insert3_valid_reg  <= insert2_valid_reg;
      insert4_valid_reg  <= insert3_valid_reg;
      insert5_valid_reg  <= insert4_valid_reg;
      insert4_divert_reg <= insert_divert;
      insert5_divert_reg <= insert4_divert_reg;
    end
    insert3_target_reg   <= {insert_due, insert_wheel || insert_due};
    insert3_occupied_reg <= insert_occupied[insert_position];
    insert3_rescan_occupied_reg <= rescan_occupied[insert_position];
    insert3_node_reg     <= insert2_node_reg;
    insert3_position_reg <= insert_position;
    insert3_stored_reg   <= insert2_slot_reg[STORED_WIDTH-1:0];
    insert4_target_reg   <= insert3_target_reg;
    insert4_node_reg     <= insert3_node_reg;
    insert4_stored_reg   <= insert3_stored_reg;
    insert5_target_reg   <= insert4_target_reg;
    insert5_node_reg     <= insert4_node_reg;
    insert5_stored_reg   <= insert4_stored_reg;
  end

  wire insert3_wheel = insert3_valid_reg && insert3_target_reg == 2'b01;
  wire insert3_overflow = insert3_valid_reg && insert3_target_reg == 2'b00;
  wire insert5_wheel = insert5_valid_reg && insert5_target_reg == 2'b01 && !insert5_divert_reg;
  wire insert5_due = insert5_valid_reg && insert5_target_reg == 2'b11;
  wire insert5_overflow = insert5_valid_reg && insert5_target_reg == 2'b00;
  // An insert writes the overflow links in its fifth stage, either pushing
  // its node on the overflow list or, diverted, linking it into a rescan
  // sub-list.
  wire insert5_links_write = insert5_overflow || insert5_divert_reg;

  // head tables
  reg drain_load_reg;
  reg drain_load_due_reg;
  reg [POSITION_WIDTH-1:0] drain_load_position_reg;
  reg drain_load_insert_reg;
  reg drain_load_rescan_reg;
  wire insert_heads_loaded = drain_load_reg && !drain_load_due_reg && drain_load_insert_reg;
  wire rescan_heads_loaded = drain_load_reg && !drain_load_due_reg && drain_load_rescan_reg;
  wire insert_link_valid;
  wire [NODE_WIDTH-1:0] insert_link_node;
  wire rescan_link_valid;
  wire [NODE_WIDTH-1:0] rescan_link_node;
  wire [3:0] insert_heads_valid;
  wire [4*NODE_WIDTH-1:0] insert_heads;
  wire [3:0] rescan_heads_valid;
  wire [4*NODE_WIDTH-1:0] rescan_heads;
  wire place_wheel;
  wire [POSITION_WIDTH-1:0] place_position;
  wire [NODE_WIDTH-1:0] place_node;

  // Each head table has one read port. The drain loads one table a cycle,
  // and an insert whose slot read meets a load of the insert heads goes to
  // the rescan heads instead. The rescan holds its placement back that
  // cycle, as it does for a load of its own table, so the insert never
  // waits and neither table is read twice in a cycle.
  assign insert_divert = insert3_wheel && insert3_occupied_reg && insert_heads_loaded;
  wire rescan_rmw_valid = place_wheel || insert_divert;
  wire [POSITION_WIDTH-1:0] rescan_rmw_slot = insert_divert ? insert3_position_reg : place_position;
  wire [NODE_WIDTH-1:0] rescan_rmw_node = insert_divert ? insert3_node_reg : place_node;
  wire rescan_rmw_occupied = insert_divert ? insert3_rescan_occupied_reg :
      rescan_occupied[place_position];

  lcc_cal_heads #(
      .NODE_WIDTH(NODE_WIDTH)
  ) u_insert_heads (
      .clk             (clk),
      .rst             (rst),
      .rmw_valid       (insert3_wheel && !insert_divert),
      .rmw_slot        (insert3_position_reg),
      .rmw_node        (insert3_node_reg),
      .rmw_occupied    (insert3_occupied_reg),
      .link_valid      (insert_link_valid),
      .link_node       (insert_link_node),
      .load_valid      (insert_heads_loaded),
      .load_slot       (drain_load_position_reg),
      .load_heads_valid(insert_heads_valid),
      .load_heads      (insert_heads)
  );

  lcc_cal_heads #(
      .NODE_WIDTH(NODE_WIDTH)
  ) u_rescan_heads (
      .clk             (clk),
      .rst             (rst),
      .rmw_valid       (rescan_rmw_valid),
      .rmw_slot        (rescan_rmw_slot),
      .rmw_node        (rescan_rmw_node),
      .rmw_occupied    (rescan_rmw_occupied),
      .link_valid      (rescan_link_valid),
      .link_node       (rescan_link_node),
      .load_valid      (rescan_heads_loaded),
      .load_slot       (drain_load_position_reg),
      .load_heads_valid(rescan_heads_valid),
      .load_heads      (rescan_heads)
  );

  // overflow list
  reg overflow_valid_reg;
  reg [NODE_WIDTH-1:0] overflow_head_reg;
  wire rescan_start;
  wire repush;
  wire [NODE_WIDTH-1:0] repush_node;
  wire [STORED_WIDTH-1:0] repush_stored;
  wire push = insert5_overflow || repush;
  wire [NODE_WIDTH-1:0] push_node = insert5_overflow ? insert5_node_reg : repush_node;
  wire [STORED_WIDTH-1:0] push_stored = insert5_overflow ? insert5_stored_reg : repush_stored;
  wire walk_read;
  wire [NODE_WIDTH-1:0] walk_read_node;
  wire [OVERFLOW_WIDTH-1:0] walk_link;
  wire walk_hold;
  wire rescan_link_rd_en;
  wire [NODE_WIDTH-1:0] rescan_link_rd_addr;
  wire rescan_link_wr_en;
  wire [NODE_WIDTH-1:0] rescan_link_wr_addr;
  wire [LINK_WIDTH-1:0] rescan_link_wr_data;

  // One array keeps the links of the overflow list and of the rescan
  // sub-lists, since a node is on one list at a time. A link of a rescan
  // sub-list is valid and next in the upper bits of the word. The walk
  // reads only in cycles in which it holds the drain's rescan lanes, and
  // every write comes from one of three writers that never meet: an insert
  // in its fifth stage, a repush, which waits for that stage to be free, and
  // a placement's link two cycles on, which waits for an insert in its third
  // stage bound for the overflow list or diverted. The array has an input
  // stage, so the walk issues each read in the cycle before WALK_READ, with
  // the node it moves to.
  lcc_ram_1r1w #(
      .DEPTH      (1 << NODE_WIDTH),
      .WIDTH      (OVERFLOW_WIDTH),
      .INPUT_STAGE(1),
      .WIDE_LANES (1)
  ) u_overflow_links (
      .clk    (clk),
      .rd_en  (walk_read || rescan_link_rd_en),
      .rd_addr(walk_hold ? walk_read_node : rescan_link_rd_addr),
      .rd_data(walk_link),
      .wr_en  (push || rescan_link_wr_en),
      .wr_addr(push ? push_node : rescan_link_wr_addr),
      .wr_data(push ? {overflow_valid_reg && !rescan_start, overflow_head_reg, push_stored} :
          {rescan_link_wr_data, {STORED_WIDTH{1'b0}}})
  );

  // The rescan takes the whole list when it starts, so a push in that cycle
  // begins the new list.
  always @(posedge clk) begin
    if (rst) begin
      overflow_valid_reg <= 1'b0;
    end else if (push) begin
      overflow_valid_reg <= 1'b1;
    end else if (rescan_start) begin
      overflow_valid_reg <= 1'b0;
    end
    if (push) begin
      overflow_head_reg <= push_node;
    end
  end

  // rescan walk
  localparam WALK_STATE_WIDTH = 3;
  localparam [WALK_STATE_WIDTH-1:0] WALK_IDLE = 3'd0;
  localparam [WALK_STATE_WIDTH-1:0] WALK_READ = 3'd1;
  localparam [WALK_STATE_WIDTH-1:0] WALK_WAIT = 3'd2;
  localparam [WALK_STATE_WIDTH-1:0] WALK_OFFSET = 3'd3;
  localparam [WALK_STATE_WIDTH-1:0] WALK_ABSOLUTE = 3'd4;
  localparam [WALK_STATE_WIDTH-1:0] WALK_PLACE = 3'd5;

  reg [WALK_STATE_WIDTH-1:0] walk_state_reg;
  reg rescan_wanted_reg;
  reg [TICK_SLOT_WIDTH-PERIOD_LSB-1:0] rescan_period_reg;
  reg [NODE_WIDTH-1:0] walk_node_reg;
  reg walk_next_valid_reg;
  reg [NODE_WIDTH-1:0] walk_next_reg;
  reg [STORED_WIDTH-1:0] walk_stored_reg;
  reg [STORED_WIDTH-1:0] walk_offset_reg;
  reg [TICK_SLOT_WIDTH-1:0] walk_base_reg;
  reg [TICK_SLOT_WIDTH-1:0] walk_slot_reg;

  assign rescan_start = rescan_wanted_reg && walk_state_reg == WALK_IDLE;

  // An overflow node that fell due during a forward step of time goes to a
  // due list, so that it leaves without waiting for the next tick.
  wire place_due_wanted = walk_slot_reg < first_future_reg;
  wire place_wheel_wanted = !place_due_wanted && walk_slot_reg < wheel_bound_reg;
  wire walk_placing = walk_state_reg == WALK_PLACE;
  // The rescan head table has one read port, which a drain load takes first,
  // and the overflow list takes one push a cycle, inserts first.
  // A diverted insert takes the rescan heads and the rescan side's link
  // write, so no placement is made in its cycle.
  // A placement's link write two cycles on also waits for an insert bound
  // for the overflow list, whose push comes in that cycle.
  wire place_link_free = !insert_divert && !insert3_overflow;
  assign place_wheel = walk_placing && place_wheel_wanted && !rescan_heads_loaded && place_link_free;
  wire place_due = walk_placing && place_due_wanted && place_link_free;
  assign repush = walk_placing && !place_wheel_wanted && !place_due_wanted && !insert5_links_write;
  wire placed = place_wheel || place_due || repush;
  wire walk_first = rescan_start && overflow_valid_reg;
  wire walk_onward = walk_placing && placed && walk_next_valid_reg;
  assign walk_read = walk_first || walk_onward;
  assign walk_read_node = walk_first ? overflow_head_reg : walk_next_reg;
  // The walk may read in the cycle of a rescan start and in every placing
  // cycle, so the drain's rescan lanes wait in those cycles.
  assign walk_hold = rescan_start || walk_placing;
  assign place_position = walk_slot_reg[POSITION_WIDTH-1:0];
  assign place_node = walk_node_reg;
  assign repush_node = walk_node_reg;
  assign repush_stored = walk_stored_reg;

  always @(posedge clk) begin
    if (rst) begin
      walk_state_reg    <= WALK_IDLE;
      rescan_wanted_reg <= 1'b0;
      rescan_period_reg <= {(TICK_SLOT_WIDTH - PERIOD_LSB) {1'b0}};
    end else begin
      rescan_period_reg <= drain_slot_reg[TICK_SLOT_WIDTH-1:PERIOD_LSB];
      if (drain_slot_reg[TICK_SLOT_WIDTH-1:PERIOD_LSB] != rescan_period_reg) begin
        rescan_wanted_reg <= 1'b1;
      end else if (rescan_start) begin
        rescan_wanted_reg <= 1'b0;
      end
      case (walk_state_reg)
        WALK_IDLE: begin
          if (rescan_start && overflow_valid_reg) begin
            walk_state_reg <= WALK_READ;
          end
        end
        WALK_READ: walk_state_reg <= WALK_WAIT;
        WALK_WAIT: walk_state_reg <= WALK_OFFSET;
        WALK_OFFSET: walk_state_reg <= WALK_ABSOLUTE;
        WALK_ABSOLUTE: walk_state_reg <= WALK_PLACE;
        WALK_PLACE: begin
          if (placed) begin
            walk_state_reg <= walk_next_valid_reg ? WALK_READ : WALK_IDLE;
          end
        end
        default: walk_state_reg <= WALK_IDLE;
      endcase
    end
    if (rescan_start) begin
      walk_node_reg <= overflow_head_reg;
    end else if (walk_placing && placed) begin
      walk_node_reg <= walk_next_reg;
    end
    // resolve the stored tick against the drain slot
    if (walk_state_reg == WALK_OFFSET) begin
      walk_next_valid_reg <= walk_link[OVERFLOW_WIDTH-1];
      walk_next_reg       <= walk_link[STORED_WIDTH+:NODE_WIDTH];
      walk_stored_reg     <= walk_link[STORED_WIDTH-1:0];
      walk_offset_reg     <= walk_link[STORED_WIDTH-1:0] - drain_slot_reg[STORED_WIDTH-1:0];
      walk_base_reg       <= drain_slot_reg;
    end
    if (walk_state_reg == WALK_ABSOLUTE) begin
      walk_slot_reg <= walk_base_reg + {
        {(TICK_SLOT_WIDTH - STORED_WIDTH) {walk_offset_reg[STORED_WIDTH-1]}}, walk_offset_reg
      };
    end
  end

  reg place1_valid_reg;
  reg place1_due_reg;
  reg [NODE_WIDTH-1:0] place1_node_reg;
  reg place2_valid_reg;
  reg place2_due_reg;
  reg [NODE_WIDTH-1:0] place2_node_reg;

  always @(posedge clk) begin
    if (rst) begin
      place1_valid_reg <= 1'b0;
      place2_valid_reg <= 1'b0;
    end else begin
      place1_valid_reg <= place_wheel || place_due;
      place2_valid_reg <= place1_valid_reg;
    end
    place1_due_reg  <= place_due;
    place1_node_reg <= walk_node_reg;
    place2_due_reg  <= place1_due_reg;
    place2_node_reg <= place1_node_reg;
  end

  // drain
  wire drain_load_ready;
  wire drain_due_waiting;
  wire release_valid;
  wire [NODE_WIDTH-1:0] release_node;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CLASS_WIDTH-1:0] release_class;
  /* verilator lint_on UNUSEDSIGNAL */

  // A diverted insert links its node into the rescan side's array, two
  // cycles after the placement it held back.
  wire rescan_link_write = place2_valid_reg || insert5_divert_reg;
  wire rescan_link_due = place2_due_reg && !insert5_divert_reg;
  wire [NODE_WIDTH-1:0] rescan_link_write_node = insert5_divert_reg ? insert5_node_reg : place2_node_reg;

  lcc_cal_drain #(
      .NODE_WIDTH (NODE_WIDTH),
      .STORE_CLASS(0)
  ) u_drain (
      .clk                (clk),
      .rst                (rst),
      .load_ready         (drain_load_ready),
      .load_valid         (drain_load_reg),
      .load_direct        (drain_load_insert_reg),
      .load_cascade       (drain_load_rescan_reg),
      .load_due           (drain_load_due_reg),
      .due_waiting        (drain_due_waiting),
      .direct_heads_valid (insert_heads_valid),
      .direct_heads       (insert_heads),
      .cascade_heads_valid(rescan_heads_valid),
      .cascade_heads      (rescan_heads),
      .direct_write_valid (insert5_wheel || insert5_due),
      .direct_write_due   (insert5_due),
      .direct_write_node  (insert5_node_reg),
      .direct_write_link  ({insert_link_valid, insert_link_node, FIRE_CLASS}),
      .cascade_write_valid(rescan_link_write),
      .cascade_write_due  (rescan_link_due),
      .cascade_write_node (rescan_link_write_node),
      .cascade_write_link ({rescan_link_valid, rescan_link_node, FIRE_CLASS}),
      .release_valid      (release_valid),
      .release_node       (release_node),
      .release_class      (release_class),
      .cascade_hold       (walk_hold),
      .cascade_link_rd_en (rescan_link_rd_en),
      .cascade_link_rd_addr(rescan_link_rd_addr),
      .cascade_link_rd_data(walk_link[OVERFLOW_WIDTH-1-:LINK_WIDTH]),
      .cascade_link_wr_en (rescan_link_wr_en),
      .cascade_link_wr_addr(rescan_link_wr_addr),
      .cascade_link_wr_data(rescan_link_wr_data)
  );

  // fire list
  wire [NUM_CLASSES-1:0] fire_nonempty;
  wire fire_pop = m_fire_valid && m_fire_ready;

  lcc_cal_ready #(
      .NODE_WIDTH(NODE_WIDTH)
  ) u_fire_list (
      .clk           (clk),
      .rst           (rst),
      .append_valid  (release_valid),
      .append_node   (release_node),
      .append_class  (FIRE_CLASS),
      .ready_nonempty(fire_nonempty),
      .pop_valid     (fire_pop),
      .pop_class     (FIRE_CLASS),
      .pop_node      (m_fire_node)
  );

  assign m_fire_valid = fire_nonempty[FIRE_CLASS];

  // occupancy hint
  wire slot_found;
  wire [TICK_SLOT_WIDTH-1:0] slot_first;

  lcc_cal_find #(
      .BASE_WIDTH(TICK_SLOT_WIDTH)
  ) u_find (
      .clk     (clk),
      .rst     (rst),
      .occupied(insert_occupied | rescan_occupied),
      .base    (drain_slot_reg),
      .found   (slot_found),
      .first   (slot_first)
  );

  // drain pointer
  reg [TICK_SLOT_WIDTH-1:0] drain_cap_reg;
  reg due_turn_reg;
  wire [POSITION_WIDTH-1:0] drain_position = drain_slot_reg[POSITION_WIDTH-1:0];
  // A slot with nodes on both sides is loaded in two parts, the rescan side
  // first, since the drain reads one head table a cycle. The drain slot
  // moves on with the last part, which also clears both occupancy bits.
  reg drain_half_reg;
  wire drain_has_insert = insert_occupied[drain_position];
  wire drain_has_rescan = rescan_occupied[drain_position] && !drain_half_reg;
  wire drain_due = drain_slot_reg < drain_cap_reg;
  // Due lists and due slots take turns for the drain banks.
  wire drain_wheel_ready = drain_due && (drain_has_insert || drain_has_rescan);
  wire drain_take_due = drain_due_waiting && drain_load_ready && (due_turn_reg || !drain_wheel_ready);
  wire drain_load_next = drain_wheel_ready && drain_load_ready && !drain_take_due;
  wire drain_skip = drain_due && !drain_has_insert && !drain_has_rescan;
  wire drain_load_both = drain_has_insert && drain_has_rescan;
  wire drain_slot_done = drain_load_next && !drain_load_both;
  // A hint behind the pointer is stale, so the pointer steps by one. With no
  // occupied slot at all it goes straight to the cap.
  wire drain_hint_stale = slot_found && slot_first <= drain_slot_reg;
  wire drain_hint_capped = !slot_found || slot_first >= drain_cap_reg;
  wire [TICK_SLOT_WIDTH-1:0] drain_step = drain_slot_reg + ONE_TICK_SLOT;
  wire [TICK_SLOT_WIDTH-1:0] drain_skip_target =
      drain_hint_stale ? drain_step : drain_hint_capped ? drain_cap_reg : slot_first;

  always @(posedge clk) begin
    if (rst) begin
      drain_slot_reg          <= {TICK_SLOT_WIDTH{1'b0}};
      drain_cap_reg           <= {TICK_SLOT_WIDTH{1'b0}};
      wheel_bound_reg         <= WHEEL_SPAN;
      drain_load_reg          <= 1'b0;
      drain_load_due_reg      <= 1'b0;
      due_turn_reg            <= 1'b0;
      drain_load_position_reg <= {POSITION_WIDTH{1'b0}};
      drain_load_insert_reg   <= 1'b0;
      drain_load_rescan_reg   <= 1'b0;
      drain_half_reg          <= 1'b0;
    end else begin
      drain_cap_reg <= drain_limit;
      wheel_bound_reg <= drain_slot_reg + WHEEL_SPAN;
      drain_load_reg <= drain_load_next || drain_take_due;
      drain_load_due_reg <= drain_take_due;
      if (drain_load_next) begin
        due_turn_reg <= 1'b1;
      end else if (drain_take_due) begin
        due_turn_reg <= 1'b0;
      end
      drain_load_position_reg <= drain_position;
      drain_load_insert_reg   <= drain_has_insert && !drain_has_rescan;
      drain_load_rescan_reg   <= drain_has_rescan;
      drain_half_reg          <= (drain_half_reg || (drain_load_next && drain_load_both))
          && !drain_slot_done && !drain_skip;
      if (drain_slot_done) begin
        drain_slot_reg <= drain_step;
      end else if (drain_skip) begin
        drain_slot_reg <= drain_skip_target;
      end
    end
  end

  // occupancy and nodes held
  lcc_slot_occupancy #(
      .SLOTS         (SLOTS),
      .POSITION_WIDTH(POSITION_WIDTH),
      .COUNT_WIDTH   (NODE_WIDTH + 1)
  ) u_occupancy (
      .clk            (clk),
      .rst            (rst),
      .clear_valid    (drain_slot_done),
      .clear_position (drain_position),
      .insert_valid   (insert_wheel_set),
      .insert_position(insert_position),
      .place_valid    (rescan_rmw_valid),
      .place_position (rescan_rmw_slot),
      .node_in        (accept),
      .node_out       (fire_pop),
      .insert_occupied(insert_occupied),
      .place_occupied (rescan_occupied),
      .node_count     (node_count)
  );

endmodule
