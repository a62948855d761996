module lcc_calendar_proof #(
    parameter NUM_CONN      = 2,
    parameter FINE_SLOTS    = 8,
    parameter COARSE_SLOTS  = 4,
    // Time starts at START_NOW. It runs at 2.2 ns a cycle, by 3, 2, 2, 2 and
    // 2 ns in turn, and with JUMPS set it also steps forward by JUMP_NS in
    // every JUMP_PERIOD-th cycle once init_done is high, or, with a
    // JUMP_PERIOD of 0, by any amount below 256 ns in any cycle. A node held
    // through a step is not held to the release bound.
    parameter JUMPS         = 0,
    parameter JUMP_NS       = 96,
    parameter JUMP_PERIOD   = 8,
    // With STEP_NS set, time runs by STEP_NS ns in every cycle in place of
    // the 2.2 ns line, so that the wheels turn within the depth.
    parameter STEP_NS       = 0,
    parameter START_NOW     = 64'h0000_0012_3400_0000,
    parameter LEAD_NS       = 64,
    // An insert time is the present plus a signed offset of OFFSET_BITS
    // bits, so it lies within 2^(OFFSET_BITS-1) ns of the present, which
    // spans every destination at this size.
    parameter OFFSET_BITS   = 11,
    // With SLOT_OFFSETS set the offset counts whole 16 ns slots, so a node
    // lands exactly that many slots from the present one.
    parameter SLOT_OFFSETS  = 0,
    // The offset is raised by OFFSET_BIAS, in the same unit, so that its
    // range can start at the present and reach further ahead.
    parameter OFFSET_BIAS   = 0,
    // Classes 0 to 2^CLASS_BITS - 1 are used.
    parameter CLASS_BITS    = 3,
    // With POPS clear nothing is popped, so every node is inserted at most
    // once.
    parameter POPS          = 1,
    // Inserts are taken only in the first INSERT_WINDOW cycles after
    // init_done rises, none for a window of 0.
    parameter INSERT_WINDOW = 255,
    // claims checked: 1 release once, 2 release bound, 4 pops, 8 ready
    // flags and node count, 16 release class, 32 release not early
    parameter CLAIMS        = 63,
    // With REACH set the claims give way to one claim that the event REACH
    // never happens, so that a failing trace shows the first cycle in which
    // it can: 1 a release of a node inserted to a coarse slot, 2 of a node
    // inserted to the overflow list, 3 of a node inserted to the due list
    parameter REACH         = 0
) (
    input wire                      clk,
    input wire                      s_insert_valid_in,
    input wire [$clog2(NUM_CONN):0] s_insert_node,
    input wire [   OFFSET_BITS-1:0] s_insert_offset,
    input wire [    CLASS_BITS-1:0] insert_class_in,
    input wire                      pop_valid_in,
    input wire [    CLASS_BITS-1:0] pop_class_in,
    input wire [               7:0] jump_ns,
    // the tracked node, free in the first cycle and held from then on
    input wire [$clog2(NUM_CONN):0] track
);

  localparam NODE_WIDTH = $clog2(NUM_CONN) + 1;
  localparam NUM_NODES = 1 << NODE_WIDTH;
  localparam NUM_CLASSES = 8;
  localparam SLOT_WIDTH = 60;
  localparam COUNT_WIDTH = 8;
  localparam [2:0] STEADY_PHASES = 3'd5;

  // Reset is the first cycle, so it is part of the model rather than an
  // assumption on an input, and every reset register is a constant from
  // then on.
  reg                   started_reg = 1'b0;
  wire                  rst = !started_reg;
  reg  [NODE_WIDTH-1:0] track_reg;

  always @(posedge clk) track_reg <= track;

  wire [2:0] s_insert_class = {{(3 - CLASS_BITS) {1'b0}}, insert_class_in};
  wire [2:0] pop_class = {{(3 - CLASS_BITS) {1'b0}}, pop_class_in};
  wire pop_valid = POPS != 0 && pop_valid_in;
  reg [7:0] window_reg;
  wire s_insert_valid = s_insert_valid_in && window_reg < INSERT_WINDOW;

  wire init_done;
  wire s_insert_ready;
  wire [7:0] ready_nonempty;
  wire [NODE_WIDTH-1:0] pop_node;
  wire [NODE_WIDTH:0] node_count;

  // time
  reg [63:0] now_reg;
  reg [2:0] phase_reg;
  wire [15:0] lead = LEAD_NS;
  wire [63:0] clock_step = (phase_reg == 3'd0) ? 64'd3 : 64'd2;
  wire [63:0] steady_step = STEP_NS != 0 ? STEP_NS : clock_step;
  reg [7:0] jump_count_reg;
  wire jump_now = JUMP_PERIOD == 0 ? jump_ns != 8'd0 : jump_count_reg == JUMP_PERIOD - 1;
  wire jump = JUMPS != 0 && jump_now;
  wire [63:0] jump_size = JUMP_PERIOD == 0 ? {56'd0, jump_ns} : JUMP_NS;
  wire [63:0] time_step = steady_step + (jump ? jump_size : 64'd0);
  wire [SLOT_WIDTH-1:0] horizon_slot = (now_reg + {48'd0, lead}) >> 4;

  always @(posedge clk) begin
    if (rst) begin
      now_reg <= START_NOW;
      phase_reg <= 3'd0;
      window_reg <= 8'd0;
      jump_count_reg <= 8'd0;
    end else begin
      jump_count_reg <= (!init_done || jump_count_reg == JUMP_PERIOD - 1) ? 8'd0 : jump_count_reg + 8'd1;
      if (init_done && window_reg != 8'hff) window_reg <= window_reg + 8'd1;
      now_reg   <= now_reg + time_step;
      phase_reg <= (phase_reg == STEADY_PHASES - 3'd1) ? 3'd0 : phase_reg + 3'd1;
    end
  end

  wire [31:0] offset_wide = {
    {(32 - OFFSET_BITS) {s_insert_offset[OFFSET_BITS-1]}}, s_insert_offset
  } + OFFSET_BIAS;
  wire [31:0] insert_ahead = SLOT_OFFSETS != 0 ? offset_wide << 4 : offset_wide;
  wire [31:0] s_insert_time = now_reg[31:0] + insert_ahead;

  lcc_calendar #(
      .NUM_CONN    (NUM_CONN),
      .FINE_SLOTS  (FINE_SLOTS),
      .COARSE_SLOTS(COARSE_SLOTS)
  ) u_calendar (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .now_ns        (now_reg),
      .lead_ns       (lead),
      .s_insert_valid(s_insert_valid),
      .s_insert_ready(s_insert_ready),
      .s_insert_node (s_insert_node),
      .s_insert_time (s_insert_time),
      .s_insert_class(s_insert_class),
      .ready_nonempty(ready_nonempty),
      .pop_valid     (pop_valid),
      .pop_class     (pop_class),
      .pop_node      (pop_node),
      .node_count    (node_count)
  );

  // The append to a ready list is the release. The block has no port for
  // it, so it is taken from the three wires between the drain and the ready
  // lists in lcc_calendar.
  wire release_valid = u_calendar.release_valid;
  wire [NODE_WIDTH-1:0] release_node = u_calendar.release_node;
  wire [2:0] release_class = u_calendar.release_class;

  wire accept = s_insert_valid && s_insert_ready;
  wire [63:0] insert_abs = now_reg + {{32{insert_ahead[31]}}, insert_ahead};
  wire [SLOT_WIDTH-1:0] insert_slot = insert_abs[63:4];

  // every node: held from insert to pop, for the insert rule and node_count
  reg [NUM_NODES-1:0] held_reg;
  reg [NODE_WIDTH:0] held_count;
  // every class: nodes released and not popped
  reg [NODE_WIDTH:0] class_count_reg[0:NUM_CLASSES-1];

  always @* begin : l_count
    integer node;
    held_count = {(NODE_WIDTH + 1) {1'b0}};
    for (node = 0; node < NUM_NODES; node = node + 1) begin
      held_count = held_count + {{NODE_WIDTH{1'b0}}, held_reg[node]};
    end
  end

  // the tracked node
  wire t_insert = accept && s_insert_node == track;
  wire t_release = release_valid && release_node == track;
  wire t_pop = pop_valid && pop_node == track;
  wire t_held;
  wire t_released;
  wire t_waiting;
  wire t_bounded;
  wire [SLOT_WIDTH-1:0] t_slot;
  wire [2:0] t_class;
  wire [COUNT_WIDTH-1:0] t_wait;
  wire [COUNT_WIDTH-1:0] t_between;
  wire [NODE_WIDTH:0] t_ahead;
  wire t_due;
  wire t_within_bound;
  wire [NODE_WIDTH:0] class_before = class_count_reg[release_class] -
      ((pop_valid && pop_class == release_class) ? 1'b1 : 1'b0);

  lcc_tracked_node #(
      .TIME_WIDTH (SLOT_WIDTH),
      .TAG_WIDTH  (3),
      .LIST_WIDTH (NODE_WIDTH + 1),
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_track (
      .clk          (clk),
      .rst          (rst),
      .present      (horizon_slot),
      .insert       (t_insert),
      .insert_due   (insert_slot),
      .insert_tag   (s_insert_class),
      .unsteady     (jump),
      .release_valid(t_release),
      .other_release(release_valid && release_node != track),
      .list_length  (class_before),
      .list_take    (pop_valid && pop_class == t_class && !t_pop),
      .take         (t_pop),
      .held         (t_held),
      .released     (t_released),
      .waiting      (t_waiting),
      .bounded      (t_bounded),
      .due_time     (t_slot),
      .tag          (t_class),
      .wait_count   (t_wait),
      .between      (t_between),
      .ahead        (t_ahead),
      .due_now      (t_due),
      .within_bound (t_within_bound)
  );

  // where the tracked node was inserted, in slots beyond the horizon, and
  // whether its insert went to a coarse slot or the overflow list
  reg [SLOT_WIDTH-1:0] t_distance_reg;
  reg t_coarse_reg;
  reg t_overflow_reg;
  reg t_due_list_reg;
  wire insert5_valid = u_calendar.insert5_valid_reg && u_calendar.insert5_node_reg == track;
  wire reached = REACH == 1 ? t_coarse_reg : REACH == 2 ? t_overflow_reg : t_due_list_reg;

  // environment
  always @* begin : l_environment
    if (started_reg) assume (track == track_reg);
    if (accept) assume (!held_reg[s_insert_node]);
    if (pop_valid) assume (ready_nonempty[pop_class]);
  end

  // the claims, each one expression
  always @* begin : l_claim
    integer klass;
    if (started_reg && !rst && REACH != 0) assert (!(t_release && reached));
    if (started_reg && !rst && REACH == 0) begin
      // released once, only after an insert, in its class, never early
      if (CLAIMS & 1) begin
        if (t_release) assert (t_held && !t_released);
      end
      if (CLAIMS & 16) begin
        if (t_release) assert (release_class == t_class);
      end
      if (CLAIMS & 32) begin
        if (t_release) assert (t_due);
      end
      // never lost: waiting within the bound in every cycle
      if (CLAIMS & 2) assert (t_within_bound);
      // popped once, first in first out within its class
      if (CLAIMS & 4) begin
        if (t_pop) assert (t_released && t_class == pop_class && t_ahead == 0);
      end
      if (CLAIMS & 8) begin
        for (klass = 0; klass < NUM_CLASSES; klass = klass + 1) begin
          assert (ready_nonempty[klass] == (class_count_reg[klass] != 0));
        end
        assert (node_count == held_count);
      end
    end
  end

  // reachability: the tracked node released from every destination
  always @* begin
    if (started_reg && !rst) begin
      cover (t_release && t_overflow_reg);
      cover (t_release && t_coarse_reg);
      cover (t_release && t_distance_reg >= FINE_SLOTS);
      cover (t_release && t_distance_reg == 0);
      cover (t_release && t_between != 0);
    end
  end

  always @(posedge clk) begin : l_track
    integer node;
    integer klass;
    started_reg <= 1'b1;
    if (rst) begin
      held_reg <= {NUM_NODES{1'b0}};
      for (klass = 0; klass < NUM_CLASSES; klass = klass + 1) begin
        class_count_reg[klass] <= {(NODE_WIDTH + 1) {1'b0}};
      end
      t_coarse_reg   <= 1'b0;
      t_overflow_reg <= 1'b0;
      t_due_list_reg <= 1'b0;
    end else begin
      for (node = 0; node < NUM_NODES; node = node + 1) begin
        if (pop_valid && pop_node == node) held_reg[node] <= 1'b0;
        if (accept && s_insert_node == node) held_reg[node] <= 1'b1;
      end
      for (klass = 0; klass < NUM_CLASSES; klass = klass + 1) begin
        class_count_reg[klass] <= class_count_reg[klass] +
            ((release_valid && release_class == klass) ? 1'b1 : 1'b0) -
            ((pop_valid && pop_class == klass) ? 1'b1 : 1'b0);
      end
      if (insert5_valid) begin
        t_coarse_reg   <= u_calendar.insert5_coarse;
        t_overflow_reg <= u_calendar.insert5_overflow;
        t_due_list_reg <= u_calendar.insert5_due;
      end
      if (t_insert) begin
        t_distance_reg <= (insert_slot > horizon_slot) ? insert_slot - horizon_slot : {SLOT_WIDTH{1'b0}};
      end
    end
  end

endmodule
