module lcc_calendar #(
    parameter NUM_CONN     = 8192,
    parameter NODE_WIDTH   = $clog2(NUM_CONN) + 1,
    parameter FINE_SLOTS   = 4096,
    parameter COARSE_SLOTS = 4096
) (
    input  wire                  clk,
    input  wire                  rst,
    output wire                  init_done,
    input  wire [          63:0] now_ns,
    input  wire [          15:0] lead_ns,
    input  wire                  s_insert_valid,
    output wire                  s_insert_ready,
    input  wire [NODE_WIDTH-1:0] s_insert_node,
    input  wire [          31:0] s_insert_time,
    input  wire [           2:0] s_insert_class,
    output wire [           7:0] ready_nonempty,
    input  wire                  pop_valid,
    input  wire [           2:0] pop_class,
    output wire [NODE_WIDTH-1:0] pop_node,
    output wire [  NODE_WIDTH:0] node_count
);

  `include "lcc_defs.vh"

  // A coarse slot spans a quarter of the fine wheel.
  localparam FINE_POSITION_WIDTH = $clog2(FINE_SLOTS);
  localparam COARSE_POSITION_WIDTH = $clog2(COARSE_SLOTS);
  localparam OFFSET_WIDTH = FINE_POSITION_WIDTH - 2;
  localparam FINE_WIDTH = 60;
  localparam COARSE_WIDTH = FINE_WIDTH - OFFSET_WIDTH;
  localparam SLOT_LOW_WIDTH = 32;
  localparam FINE_LINK_WIDTH = NODE_WIDTH + 1 + CLASS_WIDTH;
  localparam SUBLISTS = 4;
  localparam [COARSE_WIDTH-1:0] ONE_COARSE = 1;
  localparam [FINE_WIDTH-1:0] ONE_FINE = 1;
  localparam [COARSE_WIDTH-1:0] FINE_SPAN_COARSE = 3;
  localparam [COARSE_WIDTH-1:0] COARSE_SPAN = {
    {(COARSE_WIDTH - COARSE_POSITION_WIDTH - 1) {1'b0}}, COARSE_SLOTS[COARSE_POSITION_WIDTH:0]
  };
  localparam [COARSE_WIDTH-1:0] RESCAN_MARGIN = COARSE_SPAN >> 1;
  localparam [COARSE_WIDTH-1:0] NO_SLOT = {COARSE_WIDTH{1'b1}};
  localparam [OFFSET_WIDTH-1:0] SLOT_START = {OFFSET_WIDTH{1'b0}};

  // Placements never target a slot below the first future slot of the cycle
  // they are sorted in. The drain may load or pass a slot only once the first
  // future slot of DUE_DELAY cycles earlier is beyond it. That covers the
  // three cycles from sorting to the head write and the six cycles by which
  // the occupancy hint and the jump target trail the occupancy bits, so the
  // drain never touches a slot with a placement in flight.
  localparam DUE_DELAY = 8;
  // A coarse slot is loaded, or passed as empty, no sooner than this many
  // cycles after it became the cascade slot. The bounds follow the slot one
  // cycle later, and an insert sorted against the old bounds writes its head
  // three cycles after it was sorted.
  localparam [2:0] CASCADE_SETTLE = 3'd4;
  localparam [5:0] INIT_CYCLES = 6'd32;

  // init
  reg [5:0] init_count_reg;
  reg init_done_reg;

  // Nothing in RAM needs clearing, since every entry is qualified by reset
  // state. Inserts wait only until the time pipeline is full and the wheel
  // pointers have moved up to the present.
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
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] horizon = now_ns + {48'd0, lead_ns};
  /* verilator lint_on UNUSEDSIGNAL */
  reg [FINE_WIDTH-1:0] horizon_reg;
  reg [FINE_WIDTH-1:0] due_slot_reg;
  reg [FINE_WIDTH-1:0] first_future_reg;
  reg [FINE_WIDTH-1:0] future_delay_reg[0:DUE_DELAY-1];
  integer delay;

  always @(posedge clk) begin
    if (rst) begin
      horizon_reg      <= {FINE_WIDTH{1'b0}};
      due_slot_reg     <= {FINE_WIDTH{1'b0}};
      first_future_reg <= {FINE_WIDTH{1'b0}};
      for (delay = 0; delay < DUE_DELAY; delay = delay + 1) begin
        future_delay_reg[delay] <= {FINE_WIDTH{1'b0}};
      end
    end else begin
      horizon_reg <= horizon[63:4];
      // a lower lead never moves the due slot back
      if (horizon_reg > due_slot_reg) begin
        due_slot_reg <= horizon_reg;
      end
      first_future_reg <= due_slot_reg + ONE_FINE;
      future_delay_reg[0] <= first_future_reg;
      for (delay = 1; delay < DUE_DELAY; delay = delay + 1) begin
        future_delay_reg[delay] <= future_delay_reg[delay-1];
      end
    end
  end

  wire [FINE_WIDTH-1:0] drain_limit = future_delay_reg[DUE_DELAY-1];

  // wheel pointers, declared here for the insert pipeline
  reg [FINE_WIDTH-1:0] drain_slot_reg;
  reg [COARSE_WIDTH-1:0] cascade_slot_reg;
  reg [FINE_WIDTH-1:0] fine_bound_reg;
  reg [COARSE_WIDTH-1:0] coarse_bound_reg;
  reg [COARSE_WIDTH-1:0] rescan_bound_reg;

  // occupancy, one bit a slot for each head table
  wire [FINE_SLOTS-1:0] fine_direct;
  wire [FINE_SLOTS-1:0] fine_cascade;
  reg [COARSE_SLOTS-1:0] coarse_reg;

  // insert accept
  wire accept = s_insert_valid && init_done_reg;
  reg insert1_valid_reg;
  reg [NODE_WIDTH-1:0] insert1_node_reg;
  reg [CLASS_WIDTH-1:0] insert1_class_reg;
  reg [31:0] insert1_ahead_reg;
  reg [63:0] insert1_now_reg;

  always @(posedge clk) begin
    if (rst) begin
      insert1_valid_reg <= 1'b0;
    end else begin
      insert1_valid_reg <= accept;
    end
    insert1_node_reg  <= s_insert_node;
    insert1_class_reg <= s_insert_class;
    insert1_ahead_reg <= s_insert_time - now_ns[31:0];
    insert1_now_reg   <= now_ns;
  end

  // absolute slot
  reg insert2_valid_reg;
  reg [NODE_WIDTH-1:0] insert2_node_reg;
  reg [CLASS_WIDTH-1:0] insert2_class_reg;
  reg [FINE_WIDTH-1:0] insert2_slot_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] insert1_time = insert1_now_reg + {{32{insert1_ahead_reg[31]}}, insert1_ahead_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      insert2_valid_reg <= 1'b0;
    end else begin
      insert2_valid_reg <= insert1_valid_reg;
    end
    insert2_node_reg  <= insert1_node_reg;
    insert2_class_reg <= insert1_class_reg;
    insert2_slot_reg  <= insert1_time[63:4];
  end

  // A due node goes to the first future slot, or to the due list when that
  // slot is beyond the fine wheel. Other nodes go by distance.
  wire insert_before_future = insert2_slot_reg < first_future_reg;
  wire insert_slot_fine = insert2_slot_reg < fine_bound_reg;
  wire insert_slot_coarse = insert2_slot_reg[FINE_WIDTH-1:OFFSET_WIDTH] < coarse_bound_reg;
  wire future_fine = first_future_reg < fine_bound_reg;
  wire [FINE_WIDTH-1:0] insert_target = insert_before_future ? first_future_reg : insert2_slot_reg;
  wire insert_due = insert_before_future && !future_fine;
  wire insert_fine = insert_before_future ? future_fine : insert_slot_fine;
  wire insert_coarse = !insert_before_future && !insert_slot_fine && insert_slot_coarse;
  wire [FINE_POSITION_WIDTH-1:0] insert_fine_position = insert_target[FINE_POSITION_WIDTH-1:0];
  wire [COARSE_POSITION_WIDTH-1:0] insert_coarse_position =
      insert_target[OFFSET_WIDTH+:COARSE_POSITION_WIDTH];
  wire insert_occupied = insert_fine ? fine_direct[insert_fine_position] :
      coarse_reg[insert_coarse_position];
  wire insert_fine_set = insert2_valid_reg && insert_fine;
  wire insert_coarse_set = insert2_valid_reg && insert_coarse;

  reg insert3_valid_reg;
  reg [1:0] insert3_target_reg;
  reg insert3_occupied_reg;
  reg [NODE_WIDTH-1:0] insert3_node_reg;
  reg [CLASS_WIDTH-1:0] insert3_class_reg;
  reg [FINE_WIDTH-1:0] insert3_slot_reg;
  reg insert4_valid_reg;
  reg [1:0] insert4_target_reg;
  reg [NODE_WIDTH-1:0] insert4_node_reg;
  reg [CLASS_WIDTH-1:0] insert4_class_reg;
  reg [FINE_WIDTH-1:0] insert4_slot_reg;
  reg insert5_valid_reg;
  reg [1:0] insert5_target_reg;
  reg [NODE_WIDTH-1:0] insert5_node_reg;
  reg [CLASS_WIDTH-1:0] insert5_class_reg;
  reg [FINE_WIDTH-1:0] insert5_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      insert3_valid_reg <= 1'b0;
      insert4_valid_reg <= 1'b0;
      insert5_valid_reg <= 1'b0;
    end else begin
      insert3_valid_reg <= insert2_valid_reg;
      insert4_valid_reg <= insert3_valid_reg;
      insert5_valid_reg <= insert4_valid_reg;
    end
    insert3_target_reg   <= {insert_coarse || insert_due, insert_fine || insert_due};
    insert3_occupied_reg <= insert_occupied;
    insert3_node_reg     <= insert2_node_reg;
    insert3_class_reg    <= insert2_class_reg;
    insert3_slot_reg     <= insert_target;
    insert4_target_reg   <= insert3_target_reg;
    insert4_node_reg     <= insert3_node_reg;
    insert4_class_reg    <= insert3_class_reg;
    insert4_slot_reg     <= insert3_slot_reg;
    insert5_target_reg   <= insert4_target_reg;
    insert5_node_reg     <= insert4_node_reg;
    insert5_class_reg    <= insert4_class_reg;
    insert5_slot_reg     <= insert4_slot_reg;
  end

  wire insert3_fine = insert3_valid_reg && insert3_target_reg == 2'b01;
  wire insert3_coarse = insert3_valid_reg && insert3_target_reg == 2'b10;
  wire insert3_overflow = insert3_valid_reg && insert3_target_reg == 2'b00;
  wire insert_coarse_read = insert3_coarse && insert3_occupied_reg;
  wire insert3_far = insert3_coarse || insert3_overflow;
  wire insert5_fine = insert5_valid_reg && insert5_target_reg == 2'b01;
  wire insert5_coarse = insert5_valid_reg && insert5_target_reg == 2'b10;
  wire insert5_due = insert5_valid_reg && insert5_target_reg == 2'b11;
  wire insert5_overflow = insert5_valid_reg && insert5_target_reg == 2'b00;

  // head tables
  wire direct_fine_link_valid;
  wire [NODE_WIDTH-1:0] direct_fine_link_node;
  wire coarse_link_valid;
  wire [NODE_WIDTH-1:0] coarse_link_node;
  wire cascade_fine_link_valid;
  wire [NODE_WIDTH-1:0] cascade_fine_link_node;
  wire [SUBLISTS-1:0] fine_direct_heads_valid;
  wire [SUBLISTS*NODE_WIDTH-1:0] fine_direct_heads;
  wire [SUBLISTS-1:0] fine_cascade_heads_valid;
  wire [SUBLISTS*NODE_WIDTH-1:0] fine_cascade_heads;
  wire [SUBLISTS-1:0] coarse_heads_valid;
  wire [SUBLISTS*NODE_WIDTH-1:0] coarse_heads;

  reg drain_load_reg;
  reg drain_load_due_reg;
  reg [FINE_POSITION_WIDTH-1:0] drain_load_position_reg;
  reg drain_load_direct_reg;
  reg drain_load_cascade_reg;
  wire cascade_load;
  wire [COARSE_POSITION_WIDTH-1:0] cascade_position = cascade_slot_reg[COARSE_POSITION_WIDTH-1:0];
  wire engine_place_fine;
  wire engine_place_coarse;
  wire [FINE_POSITION_WIDTH-1:0] engine_fine_position;
  wire [COARSE_POSITION_WIDTH-1:0] engine_coarse_position;
  wire [NODE_WIDTH-1:0] engine_fine_node;
  wire [NODE_WIDTH-1:0] engine_coarse_node;

  lcc_cal_heads #(
      .NODE_WIDTH(NODE_WIDTH),
      .SLOTS     (FINE_SLOTS),
      .COPIES    (2)
  ) u_fine_direct_heads (
      .clk             (clk),
      .rst             (rst),
      .rmw_valid       (insert3_fine),
      .rmw_slot        (insert3_slot_reg[FINE_POSITION_WIDTH-1:0]),
      .rmw_node        (insert3_node_reg),
      .rmw_occupied    (insert3_occupied_reg),
      .link_valid      (direct_fine_link_valid),
      .link_node       (direct_fine_link_node),
      .load_valid      (drain_load_reg && !drain_load_due_reg && drain_load_direct_reg),
      .load_slot       (drain_load_position_reg),
      .load_heads_valid(fine_direct_heads_valid),
      .load_heads      (fine_direct_heads)
  );

  lcc_cal_heads #(
      .NODE_WIDTH(NODE_WIDTH),
      .SLOTS     (FINE_SLOTS),
      .COPIES    (1)
  ) u_fine_cascade_heads (
      .clk             (clk),
      .rst             (rst),
      .rmw_valid       (engine_place_fine),
      .rmw_slot        (engine_fine_position),
      .rmw_node        (engine_fine_node),
      .rmw_occupied    (fine_cascade[engine_fine_position]),
      .link_valid      (cascade_fine_link_valid),
      .link_node       (cascade_fine_link_node),
      .load_valid      (drain_load_reg && !drain_load_due_reg && drain_load_cascade_reg),
      .load_slot       (drain_load_position_reg),
      .load_heads_valid(fine_cascade_heads_valid),
      .load_heads      (fine_cascade_heads)
  );

  // Inserts and rescan placements share the coarse head table. The engine
  // holds a placement back while an insert is at this stage.
  wire coarse_rmw_insert = insert3_coarse;
  wire coarse_rmw_valid = insert3_coarse || engine_place_coarse;
  wire [COARSE_POSITION_WIDTH-1:0] coarse_rmw_slot =
      coarse_rmw_insert ? insert3_slot_reg[OFFSET_WIDTH+:COARSE_POSITION_WIDTH] : engine_coarse_position;
  wire [NODE_WIDTH-1:0] coarse_rmw_node = coarse_rmw_insert ? insert3_node_reg : engine_coarse_node;
  wire coarse_rmw_occupied = coarse_rmw_insert ? insert3_occupied_reg : coarse_reg[engine_coarse_position];

  lcc_cal_heads #(
      .NODE_WIDTH(NODE_WIDTH),
      .SLOTS     (COARSE_SLOTS),
      .COPIES    (1)
  ) u_coarse_heads (
      .clk             (clk),
      .rst             (rst),
      .rmw_valid       (coarse_rmw_valid),
      .rmw_slot        (coarse_rmw_slot),
      .rmw_node        (coarse_rmw_node),
      .rmw_occupied    (coarse_rmw_occupied),
      .link_valid      (coarse_link_valid),
      .link_node       (coarse_link_node),
      .load_valid      (cascade_load),
      .load_slot       (cascade_position),
      .load_heads_valid(coarse_heads_valid),
      .load_heads      (coarse_heads)
  );

  // drain
  wire drain_load_ready;
  wire drain_due_waiting;
  wire cascade_write_due;
  wire release_valid;
  wire [NODE_WIDTH-1:0] release_node;
  wire [CLASS_WIDTH-1:0] release_class;
  wire cascade_link_rd_en;
  wire [NODE_WIDTH-1:0] cascade_link_rd_addr;
  wire [FINE_LINK_WIDTH-1:0] cascade_link_rd_data;
  wire cascade_link_wr_en;
  wire [NODE_WIDTH-1:0] cascade_link_wr_addr;
  wire [FINE_LINK_WIDTH-1:0] cascade_link_wr_data;
  wire cascade_write_valid;
  wire [NODE_WIDTH-1:0] cascade_write_node;
  wire [FINE_LINK_WIDTH-1:0] cascade_write_link;

  lcc_cal_drain #(
      .NODE_WIDTH(NODE_WIDTH)
  ) u_drain (
      .clk                (clk),
      .rst                (rst),
      .load_ready         (drain_load_ready),
      .load_valid         (drain_load_reg),
      .load_direct        (drain_load_direct_reg),
      .load_cascade       (drain_load_cascade_reg),
      .load_due           (drain_load_due_reg),
      .due_waiting        (drain_due_waiting),
      .direct_heads_valid (fine_direct_heads_valid),
      .direct_heads       (fine_direct_heads),
      .cascade_heads_valid(fine_cascade_heads_valid),
      .cascade_heads      (fine_cascade_heads),
      .direct_write_valid (insert5_fine || insert5_due),
      .direct_write_due   (insert5_due),
      .direct_write_node  (insert5_node_reg),
      .direct_write_link  ({direct_fine_link_valid, direct_fine_link_node, insert5_class_reg}),
      .cascade_write_valid(cascade_write_valid),
      .cascade_write_due  (cascade_write_due),
      .cascade_write_node (cascade_write_node),
      .cascade_write_link (cascade_write_link),
      .release_valid      (release_valid),
      .release_node       (release_node),
      .release_class      (release_class),
      .cascade_hold       (1'b0),
      .cascade_link_rd_en (cascade_link_rd_en),
      .cascade_link_rd_addr(cascade_link_rd_addr),
      .cascade_link_rd_data(cascade_link_rd_data),
      .cascade_link_wr_en (cascade_link_wr_en),
      .cascade_link_wr_addr(cascade_link_wr_addr),
      .cascade_link_wr_data(cascade_link_wr_data)
  );

  // The engine side's fine links, which the drain reads and the engine's
  // placements write through the drain, with the input stage of the drain's
  // own direct links.
  lcc_ram_1r1w #(
      .DEPTH      (1 << NODE_WIDTH),
      .WIDTH      (FINE_LINK_WIDTH),
      .INPUT_STAGE(1),
      .WIDE_LANES (1)
  ) u_fine_cascade_links (
      .clk    (clk),
      .rd_en  (cascade_link_rd_en),
      .rd_addr(cascade_link_rd_addr),
      .rd_data(cascade_link_rd_data),
      .wr_en  (cascade_link_wr_en),
      .wr_addr(cascade_link_wr_addr),
      .wr_data(cascade_link_wr_data)
  );

  // cascade and rescan
  wire engine_load_ready;
  wire engine_cascade_busy;
  wire overflow_any;
  wire [COARSE_WIDTH-1:0] overflow_min;

  lcc_cal_engine #(
      .NODE_WIDTH  (NODE_WIDTH),
      .FINE_SLOTS  (FINE_SLOTS),
      .COARSE_SLOTS(COARSE_SLOTS)
  ) u_engine (
      .clk(clk),
      .rst(rst),
      .cascade_slot(cascade_slot_reg),
      .first_future(first_future_reg),
      .fine_bound(fine_bound_reg),
      .coarse_bound(coarse_bound_reg),
      .rescan_bound(rescan_bound_reg),
      .load_ready(engine_load_ready),
      .load_valid(cascade_load),
      .heads_valid(coarse_heads_valid),
      .heads(coarse_heads),
      .cascade_busy(engine_cascade_busy),
      .coarse_write_valid(insert5_coarse),
      .coarse_write_node(insert5_node_reg),
      .coarse_write_link({
        coarse_link_valid, coarse_link_node, insert5_class_reg, insert5_slot_reg[SLOT_LOW_WIDTH-1:0]
      }),
      .insert_soon(insert3_far),
      .push_valid(insert5_overflow),
      .push_node(insert5_node_reg),
      .push_class(insert5_class_reg),
      .push_slot(insert5_slot_reg),
      .fine_read_taken(drain_load_reg && !drain_load_due_reg && drain_load_cascade_reg),
      .place_fine(engine_place_fine),
      .place_coarse(engine_place_coarse),
      .place_fine_position(engine_fine_position),
      .place_coarse_position(engine_coarse_position),
      .place_fine_node(engine_fine_node),
      .place_coarse_node(engine_coarse_node),
      .fine_link_valid(cascade_fine_link_valid),
      .fine_link_node(cascade_fine_link_node),
      .coarse_link_valid(coarse_link_valid),
      .coarse_link_node(coarse_link_node),
      .fine_write_valid(cascade_write_valid),
      .fine_write_due(cascade_write_due),
      .fine_write_node(cascade_write_node),
      .fine_write_link(cascade_write_link),
      .overflow_any(overflow_any),
      .overflow_min(overflow_min)
  );

  // ready lists
  lcc_cal_ready #(
      .NODE_WIDTH(NODE_WIDTH)
  ) u_ready (
      .clk           (clk),
      .rst           (rst),
      .append_valid  (release_valid),
      .append_node   (release_node),
      .append_class  (release_class),
      .ready_nonempty(ready_nonempty),
      .pop_valid     (pop_valid),
      .pop_class     (pop_class),
      .pop_node      (pop_node)
  );

  // occupancy hints
  wire fine_found;
  wire [FINE_WIDTH-1:0] fine_first;
  wire coarse_found;
  wire [COARSE_WIDTH-1:0] coarse_first;

  lcc_cal_find #(
      .SLOTS     (FINE_SLOTS),
      .BASE_WIDTH(FINE_WIDTH)
  ) u_fine_find (
      .clk     (clk),
      .rst     (rst),
      .occupied(fine_direct | fine_cascade),
      .base    (drain_slot_reg),
      .found   (fine_found),
      .first   (fine_first)
  );

  lcc_cal_find #(
      .SLOTS     (COARSE_SLOTS),
      .BASE_WIDTH(COARSE_WIDTH)
  ) u_coarse_find (
      .clk     (clk),
      .rst     (rst),
      .occupied(coarse_reg),
      .base    (cascade_slot_reg + ONE_COARSE),
      .found   (coarse_found),
      .first   (coarse_first)
  );

  // drain pointer
  reg [FINE_WIDTH-1:0] drain_cap_reg;
  wire [FINE_POSITION_WIDTH-1:0] drain_position = drain_slot_reg[FINE_POSITION_WIDTH-1:0];
  wire drain_has_direct = fine_direct[drain_position];
  wire drain_has_cascade = fine_cascade[drain_position];
  wire drain_due = drain_slot_reg < drain_cap_reg;
  // Due lists and due slots take turns for the banks.
  reg due_turn_reg;
  wire drain_wheel_ready = drain_due && (drain_has_direct || drain_has_cascade);
  wire drain_take_due = drain_due_waiting && drain_load_ready && (due_turn_reg || !drain_wheel_ready);
  wire drain_load_next = drain_wheel_ready && drain_load_ready && !drain_take_due;
  wire drain_skip = drain_due && !drain_has_direct && !drain_has_cascade;
  // A hint behind the pointer is stale, so the pointer steps by one. With no
  // occupied slot at all it goes straight to the cap.
  wire drain_hint_stale = fine_found && fine_first <= drain_slot_reg;
  wire drain_hint_capped = !fine_found || fine_first >= drain_cap_reg;
  wire [FINE_WIDTH-1:0] drain_step = drain_slot_reg + ONE_FINE;
  wire [FINE_WIDTH-1:0] drain_skip_target =
      drain_hint_stale ? drain_step : drain_hint_capped ? drain_cap_reg : fine_first;

  // cascade pointer
  reg cascade_loaded_reg;
  reg cascade_done_reg;
  reg [2:0] cascade_age_reg;
  reg [COARSE_WIDTH-1:0] drain_coarse_reg;
  reg [COARSE_WIDTH-1:0] cascade_limit_reg;
  reg [COARSE_WIDTH-1:0] jump_far_reg;
  reg [COARSE_WIDTH-1:0] jump_near_reg;
  reg [COARSE_WIDTH-1:0] jump_target_reg;
  wire cascade_settled = cascade_age_reg == CASCADE_SETTLE;
  wire cascade_occupied = coarse_reg[cascade_position];

  assign cascade_load = !cascade_loaded_reg && cascade_settled && cascade_occupied && engine_load_ready
      && !insert_coarse_read;

  wire cascade_finished = cascade_done_reg || (!cascade_loaded_reg && cascade_settled && !cascade_occupied);
  wire cascade_step = cascade_finished && cascade_slot_reg < cascade_limit_reg;
  // The drain has passed every fine slot below the cascade slot, so the two
  // pointers may move together over empty slots.
  wire at_boundary = drain_slot_reg == {cascade_slot_reg, SLOT_START};
  wire cascade_jump = cascade_finished && at_boundary && jump_target_reg > cascade_slot_reg;
  wire cascade_move = cascade_jump || cascade_step;
  wire [COARSE_WIDTH-1:0] cascade_next = cascade_jump ? jump_target_reg : cascade_slot_reg + ONE_COARSE;

  assign caught_up = fine_bound_reg > drain_limit;

  // The cascade slot may pass overflow nodes only where they are already
  // due, since the rescan then places them in the first future slot.
  reg  [COARSE_WIDTH-1:0] overflow_cap_reg;
  wire [COARSE_WIDTH-1:0] limit_coarse = drain_limit[FINE_WIDTH-1:OFFSET_WIDTH];
  wire [COARSE_WIDTH-1:0] coarse_hint = coarse_found ? coarse_first : NO_SLOT;
  wire [COARSE_WIDTH-1:0] fine_hint = fine_found ? fine_first[FINE_WIDTH-1:OFFSET_WIDTH] : NO_SLOT;

  always @(posedge clk) begin
    if (rst) begin
      drain_slot_reg          <= {FINE_WIDTH{1'b0}};
      drain_cap_reg           <= {FINE_WIDTH{1'b0}};
      drain_load_reg          <= 1'b0;
      drain_load_due_reg      <= 1'b0;
      due_turn_reg            <= 1'b0;
      drain_load_position_reg <= {FINE_POSITION_WIDTH{1'b0}};
      drain_load_direct_reg   <= 1'b0;
      drain_load_cascade_reg  <= 1'b0;
      cascade_slot_reg        <= {COARSE_WIDTH{1'b0}};
      cascade_loaded_reg      <= 1'b0;
      cascade_done_reg        <= 1'b0;
      cascade_age_reg         <= 3'd0;
      fine_bound_reg          <= {ONE_COARSE, SLOT_START};
      coarse_bound_reg        <= COARSE_SPAN;
      rescan_bound_reg        <= RESCAN_MARGIN;
      drain_coarse_reg        <= FINE_SPAN_COARSE;
      overflow_cap_reg        <= NO_SLOT;
      cascade_limit_reg       <= {COARSE_WIDTH{1'b0}};
      jump_far_reg            <= {COARSE_WIDTH{1'b0}};
      jump_near_reg           <= {COARSE_WIDTH{1'b0}};
      jump_target_reg         <= {COARSE_WIDTH{1'b0}};
    end else begin
      // drain
      drain_cap_reg <= (drain_limit < {cascade_slot_reg, SLOT_START}) ? drain_limit : {cascade_slot_reg, SLOT_START};
      drain_load_reg <= drain_load_next || drain_take_due;
      drain_load_due_reg <= drain_take_due;
      if (drain_load_next) begin
        due_turn_reg <= 1'b1;
      end else if (drain_take_due) begin
        due_turn_reg <= 1'b0;
      end
      drain_load_position_reg <= drain_position;
      drain_load_direct_reg   <= drain_has_direct;
      drain_load_cascade_reg  <= drain_has_cascade;
      if (cascade_jump) begin
        drain_slot_reg <= {jump_target_reg, SLOT_START};
      end else if (drain_load_next) begin
        drain_slot_reg <= drain_step;
      end else if (drain_skip) begin
        drain_slot_reg <= drain_skip_target;
      end

      // cascade
      if (cascade_move) begin
        cascade_slot_reg   <= cascade_next;
        cascade_loaded_reg <= 1'b0;
        cascade_done_reg   <= 1'b0;
        cascade_age_reg    <= 3'd0;
      end else begin
        if (cascade_load) begin
          cascade_loaded_reg <= 1'b1;
        end
        cascade_done_reg <= cascade_loaded_reg && !engine_cascade_busy;
        if (!cascade_settled) begin
          cascade_age_reg <= cascade_age_reg + 3'd1;
        end
      end
      fine_bound_reg <= {cascade_slot_reg + ONE_COARSE, SLOT_START};
      coarse_bound_reg <= cascade_slot_reg + COARSE_SPAN;
      rescan_bound_reg <= cascade_slot_reg + RESCAN_MARGIN;
      drain_coarse_reg <= drain_slot_reg[FINE_WIDTH-1:OFFSET_WIDTH] + FINE_SPAN_COARSE;
      overflow_cap_reg  <= !overflow_any ? NO_SLOT : (overflow_min > limit_coarse) ? overflow_min : limit_coarse;
      cascade_limit_reg <= (overflow_cap_reg < drain_coarse_reg) ? overflow_cap_reg : drain_coarse_reg;
      jump_far_reg <= limit_coarse;
      jump_near_reg <= (fine_hint < coarse_hint) ? fine_hint : coarse_hint;
      jump_target_reg <= (jump_near_reg < jump_far_reg) ? jump_near_reg : jump_far_reg;
    end
  end

  // fine occupancy and nodes held
  lcc_slot_occupancy #(
      .SLOTS         (FINE_SLOTS),
      .POSITION_WIDTH(FINE_POSITION_WIDTH),
      .COUNT_WIDTH   (NODE_WIDTH + 1)
  ) u_occupancy (
      .clk            (clk),
      .rst            (rst),
      .clear_valid    (drain_load_next),
      .clear_position (drain_position),
      .insert_valid   (insert_fine_set),
      .insert_position(insert_fine_position),
      .place_valid    (engine_place_fine),
      .place_position (engine_fine_position),
      .node_in        (accept),
      .node_out       (pop_valid),
      .insert_occupied(fine_direct),
      .place_occupied (fine_cascade),
      .node_count     (node_count)
  );

  // coarse occupancy
  always @(posedge clk) begin
    if (rst) begin
      coarse_reg <= {COARSE_SLOTS{1'b0}};
    end else begin
      if (cascade_load) begin
        coarse_reg[cascade_position] <= 1'b0;
      end
      if (insert_coarse_set) begin
        coarse_reg[insert_coarse_position] <= 1'b1;
      end
      if (engine_place_coarse) begin
        coarse_reg[engine_coarse_position] <= 1'b1;
      end
    end
  end

endmodule
