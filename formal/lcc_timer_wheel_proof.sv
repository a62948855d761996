module lcc_timer_wheel_proof #(
    parameter NUM_CONN      = 2,
    // Time starts at START_NOW. It runs at 2.2 ns a cycle, by 3, 2, 2, 2 and
    // 2 ns in turn, and with JUMPS set it also steps forward by JUMP_TICKS
    // ticks in every JUMP_PERIOD-th cycle once init_done is high, or, with a
    // JUMP_PERIOD of 0, by up to 2^JUMP_BITS - 1 ticks in any cycle. A node
    // held through a step is not held to the append bound.
    parameter JUMPS         = 0,
    parameter JUMP_BITS     = 11,
    parameter JUMP_TICKS    = 3,
    parameter JUMP_PERIOD   = 8,
    // With STEP_NS set, time runs by STEP_NS ns in every cycle in place of
    // the 2.2 ns line, so that the wheel turns within the depth.
    parameter STEP_NS       = 0,
    parameter START_NOW     = 64'h0000_0012_3400_0000 - 64'd80,
    // An insert tick is the present tick plus a signed offset of
    // OFFSET_BITS bits.
    parameter OFFSET_BITS   = 7,
    // The offset is raised by OFFSET_BIAS ticks.
    parameter OFFSET_BIAS   = 0,
    // Inserts are taken only in the first INSERT_WINDOW cycles after
    // init_done rises.
    parameter INSERT_WINDOW = 255,
    // With ALWAYS_TAKE set every fire is taken at once.
    parameter ALWAYS_TAKE   = 0,
    // With REACH set the claims give way to one claim that the tracked node
    // is never appended after an insert REACH or more ticks ahead, so that a
    // failing trace shows the first cycle in which it can be.
    parameter REACH         = 0
) (
    input wire                      clk,
    input wire                      s_insert_valid_in,
    input wire [$clog2(NUM_CONN):0] s_insert_node,
    input wire [   OFFSET_BITS-1:0] s_insert_offset,
    input wire                      m_fire_ready_in,
    input wire [     JUMP_BITS-1:0] jump_ticks,
    // the tracked node, a free value held constant from the first cycle
    input wire [$clog2(NUM_CONN):0] track
);

  localparam NODE_WIDTH = $clog2(NUM_CONN) + 1;
  localparam NUM_NODES = 1 << NODE_WIDTH;
  localparam TICK_WIDTH = 54;
  localparam COUNT_WIDTH = 8;
  localparam [2:0] STEADY_PHASES = 3'd5;

  // Reset is the first cycle, so it is part of the model rather than an
  // assumption on an input.
  reg                   started_reg = 1'b0;
  wire                  rst = !started_reg;
  reg  [NODE_WIDTH-1:0] track_reg;

  always @(posedge clk) track_reg <= track;

  reg [7:0] window_reg;
  wire m_fire_ready = ALWAYS_TAKE != 0 || m_fire_ready_in;
  wire s_insert_valid = s_insert_valid_in && window_reg < INSERT_WINDOW;
  wire init_done;
  wire s_insert_ready;
  wire m_fire_valid;
  wire [NODE_WIDTH-1:0] m_fire_node;
  wire [NODE_WIDTH:0] node_count;

  // time
  reg [63:0] now_reg;
  reg [2:0] phase_reg;
  wire [63:0] clock_step = (phase_reg == 3'd0) ? 64'd3 : 64'd2;
  wire [63:0] steady_step = STEP_NS != 0 ? STEP_NS : clock_step;
  reg [7:0] jump_count_reg;
  wire                  jump_now = JUMP_PERIOD == 0 ? jump_ticks != {JUMP_BITS{1'b0}} :
      jump_count_reg == JUMP_PERIOD - 1;
  wire jump = JUMPS != 0 && jump_now;
  wire [          63:0] jump_size = JUMP_PERIOD == 0 ?
      {{(54 - JUMP_BITS) {1'b0}}, jump_ticks, 10'd0} : {JUMP_TICKS, 10'd0};
  wire [63:0] time_step = steady_step + (jump ? jump_size : 64'd0);
  wire [TICK_WIDTH-1:0] now_tick = now_reg[63:10];
  wire [19:0] insert_ahead = {
    {(20 - OFFSET_BITS) {s_insert_offset[OFFSET_BITS-1]}}, s_insert_offset
  } + OFFSET_BIAS;
  wire [19:0] s_insert_tick = now_reg[29:10] + insert_ahead;

  always @(posedge clk) begin
    if (rst) begin
      now_reg <= START_NOW;
      phase_reg <= 3'd0;
      jump_count_reg <= 8'd0;
      window_reg <= 8'd0;
    end else begin
      if (init_done && window_reg != 8'hff) window_reg <= window_reg + 8'd1;
      jump_count_reg <= (!init_done || jump_count_reg == JUMP_PERIOD - 1) ? 8'd0 : jump_count_reg + 8'd1;
      now_reg <= now_reg + time_step;
      phase_reg <= (phase_reg == STEADY_PHASES - 3'd1) ? 3'd0 : phase_reg + 3'd1;
    end
  end

  lcc_timer_wheel #(
      .NUM_CONN(NUM_CONN)
  ) u_wheel (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .now_ns        (now_reg),
      .s_insert_valid(s_insert_valid),
      .s_insert_ready(s_insert_ready),
      .s_insert_node (s_insert_node),
      .s_insert_tick (s_insert_tick),
      .m_fire_valid  (m_fire_valid),
      .m_fire_ready  (m_fire_ready),
      .m_fire_node   (m_fire_node),
      .node_count    (node_count)
  );

  // The append to the fire list is taken from the two wires between the
  // drain and the fire list in lcc_timer_wheel, since the block has no port
  // for it.
  wire append_valid = u_wheel.release_valid;
  wire [NODE_WIDTH-1:0] append_node = u_wheel.release_node;

  wire accept = s_insert_valid && s_insert_ready;
  wire fire = m_fire_valid && m_fire_ready;
  wire insert_past = insert_ahead[19] || insert_ahead == 20'd0;
  wire [TICK_WIDTH-1:0] insert_slot = now_tick + (insert_past ? 54'd1 : {34'd0, insert_ahead});

  // every node held from insert to fire, for the insert rule and node_count
  reg [NUM_NODES-1:0] held_reg;
  reg [NODE_WIDTH:0] held_count;
  // nodes appended and not yet taken
  reg [NODE_WIDTH:0] listed_reg;

  always @* begin : l_count
    integer node;
    held_count = {(NODE_WIDTH + 1) {1'b0}};
    for (node = 0; node < NUM_NODES; node = node + 1) begin
      held_count = held_count + {{NODE_WIDTH{1'b0}}, held_reg[node]};
    end
  end

  // the tracked node
  wire t_insert = accept && s_insert_node == track;
  wire t_append = append_valid && append_node == track;
  wire t_fire = fire && m_fire_node == track;
  wire t_held;
  wire t_listed;
  wire t_waiting;
  wire t_bounded;
  wire [TICK_WIDTH-1:0] t_slot;
  wire [COUNT_WIDTH-1:0] t_wait;
  wire [COUNT_WIDTH-1:0] t_between;
  wire [NODE_WIDTH:0] t_ahead;
  wire t_due;
  wire t_within_bound;

  lcc_tracked_node #(
      .TIME_WIDTH (TICK_WIDTH),
      .TAG_WIDTH  (1),
      .LIST_WIDTH (NODE_WIDTH + 1),
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_track (
      .clk          (clk),
      .rst          (rst),
      .present      (now_tick),
      .insert       (t_insert),
      .insert_due   (insert_slot),
      .insert_tag   (1'b0),
      .unsteady     (jump),
      .release_valid(t_append),
      .other_release(append_valid && append_node != track),
      .list_length  (listed_reg - (fire ? 1'b1 : 1'b0)),
      .list_take    (fire && !t_fire),
      .take         (t_fire),
      .held         (t_held),
      .released     (t_listed),
      .waiting      (t_waiting),
      .bounded      (t_bounded),
      .due_time     (t_slot),
      .tag          (),
      .wait_count   (t_wait),
      .between      (t_between),
      .ahead        (t_ahead),
      .due_now      (t_due),
      .within_bound (t_within_bound)
  );

  reg [TICK_WIDTH-1:0] t_distance_reg;
  reg fire_held_reg;
  reg [NODE_WIDTH-1:0] fire_node_reg;

  // environment
  always @* begin : l_environment
    if (started_reg) assume (track == track_reg);
    if (accept) assume (!held_reg[s_insert_node]);
  end

  // the claims, each one expression
  always @* begin : l_claim
    if (started_reg && !rst && REACH != 0) assert (!(t_append && t_distance_reg >= REACH));
    if (started_reg && !rst && REACH == 0) begin
      // appended once for each insert, never before its due tick
      if (t_append) assert (t_held && !t_listed);
      if (t_append) assert (t_due);
      // never lost: waiting within the bound in every cycle
      assert (t_within_bound);
      // fired once, in the order of the fire list
      if (t_fire) assert (t_listed && t_ahead == 0);
      // the fire port holds its node until it is taken
      if (fire_held_reg) assert (m_fire_valid && m_fire_node == fire_node_reg);
      assert (m_fire_valid == (listed_reg != 0));
      assert (node_count == held_count);
    end
  end

  // reachability: the tracked node appended from the wheel and the overflow
  always @* begin
    if (started_reg && !rst) begin
      cover (t_append && t_distance_reg >= 54'd16);
      cover (t_append && t_distance_reg >= 54'd2);
      cover (t_append && t_distance_reg == 54'd1);
      cover (t_append && t_between != 0);
      cover (t_fire);
    end
  end

  always @(posedge clk) begin : l_track
    integer node;
    started_reg   <= 1'b1;
    fire_held_reg <= m_fire_valid && !m_fire_ready && !rst;
    fire_node_reg <= m_fire_node;
    if (rst) begin
      held_reg   <= {NUM_NODES{1'b0}};
      listed_reg <= {(NODE_WIDTH + 1) {1'b0}};
    end else begin
      for (node = 0; node < NUM_NODES; node = node + 1) begin
        if (fire && m_fire_node == node) held_reg[node] <= 1'b0;
        if (accept && s_insert_node == node) held_reg[node] <= 1'b1;
      end
      listed_reg <= listed_reg + (append_valid ? 1'b1 : 1'b0) - (fire ? 1'b1 : 1'b0);
      if (t_insert) t_distance_reg <= insert_slot - now_tick;
    end
  end

endmodule
