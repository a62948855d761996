module lcc_timer_wheel_proof #(
    parameter NUM_CONN    = 2,
    // Time starts at START_NOW. It runs at 2.2 ns a cycle, by 3, 2, 2, 2 and
    // 2 ns in turn, and with JUMPS set it also steps forward by JUMP_TICKS
    // ticks in every JUMP_PERIOD-th cycle once init_done is high, or, with a
    // JUMP_PERIOD of 0, by up to 2^JUMP_BITS - 1 ticks in any cycle. After a
    // step the append bound gives way to the catch-up allowance.
    parameter JUMPS       = 0,
    parameter JUMP_BITS   = 11,
    parameter JUMP_TICKS  = 3,
    parameter JUMP_PERIOD = 8,
    parameter START_NOW   = 64'h0000_0012_3400_0000 - 64'd80,
    // An insert tick is the present tick plus a signed offset of
    // OFFSET_BITS bits.
    parameter OFFSET_BITS = 7,
    parameter CATCH_UP    = 64,
    // With REACH set the claims give way to one claim that the tracked node
    // is never appended after an insert REACH or more ticks ahead, so that a
    // failing trace shows the first cycle in which it can be.
    parameter REACH       = 0
) (
    input wire                      clk,
    input wire                      s_insert_valid,
    input wire [$clog2(NUM_CONN):0] s_insert_node,
    input wire [   OFFSET_BITS-1:0] s_insert_offset,
    input wire                      m_fire_ready,
    input wire [     JUMP_BITS-1:0] jump_ticks,
    // the tracked node, a free value held constant from the first cycle
    input wire [$clog2(NUM_CONN):0] track
);

  localparam NODE_WIDTH = $clog2(NUM_CONN) + 1;
  localparam NUM_NODES = 1 << NODE_WIDTH;
  localparam TICK_WIDTH = 54;
  localparam COUNT_WIDTH = 8;
  localparam BOUND_WIDTH = COUNT_WIDTH + 4;
  localparam [BOUND_WIDTH-1:0] APPEND_FIXED = 48;
  localparam [BOUND_WIDTH-1:0] APPEND_PER_NODE = 6;
  localparam [COUNT_WIDTH-1:0] COUNT_MAX = {COUNT_WIDTH{1'b1}};
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;
  localparam [2:0] STEADY_PHASES = 3'd5;

  // Reset is the first cycle, so it is part of the model rather than an
  // assumption on an input.
  reg                   started_reg = 1'b0;
  wire                  rst = !started_reg;
  reg  [NODE_WIDTH-1:0] track_reg;

  always @(posedge clk) track_reg <= track;

  wire init_done;
  wire s_insert_ready;
  wire m_fire_valid;
  wire [NODE_WIDTH-1:0] m_fire_node;
  wire [NODE_WIDTH:0] node_count;

  // time
  reg [63:0] now_reg;
  reg [2:0] phase_reg;
  wire [63:0] steady_step = (phase_reg == 3'd0) ? 64'd3 : 64'd2;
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
  };
  wire [19:0] s_insert_tick = now_reg[29:10] + insert_ahead;

  always @(posedge clk) begin
    if (rst) begin
      now_reg <= START_NOW;
      phase_reg <= 3'd0;
      jump_count_reg <= 8'd0;
    end else begin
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
  reg t_held_reg;
  reg t_listed_reg;
  reg [TICK_WIDTH-1:0] t_slot_reg;
  reg [TICK_WIDTH-1:0] t_distance_reg;
  reg [NODE_WIDTH:0] t_ahead_reg;
  reg t_waiting_reg;
  reg [COUNT_WIDTH-1:0] t_wait_reg;
  reg [COUNT_WIDTH-1:0] t_between_reg;
  reg t_jumped_reg;
  reg t_after_jump_reg;
  reg fire_held_reg;
  reg [NODE_WIDTH-1:0] fire_node_reg;

  wire t_insert = accept && s_insert_node == track;
  wire t_append = append_valid && append_node == track;
  wire t_fire = fire && m_fire_node == track;
  wire other_append = append_valid && append_node != track;
  wire t_due = now_tick >= t_slot_reg;

  function automatic [BOUND_WIDTH-1:0] widen(input [COUNT_WIDTH-1:0] count);
    widen = {{(BOUND_WIDTH - COUNT_WIDTH) {1'b0}}, count};
  endfunction

  function automatic [COUNT_WIDTH-1:0] count_up(input [COUNT_WIDTH-1:0] count, input increment);
    count_up = (increment && count != COUNT_MAX) ? count + COUNT_ONE : count;
  endfunction

  wire [BOUND_WIDTH-1:0] t_bound = APPEND_FIXED + APPEND_PER_NODE * widen(
      t_between_reg
  ) + (t_after_jump_reg ? CATCH_UP[BOUND_WIDTH-1:0] : {BOUND_WIDTH{1'b0}});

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
      if (t_append) assert (t_held_reg && !t_listed_reg);
      if (t_append) assert (t_due);
      // never lost: waiting within the bound in every cycle
      if (t_held_reg && !t_listed_reg && t_waiting_reg) assert (widen(t_wait_reg) <= t_bound);
      // fired once, in the order of the fire list
      if (t_fire) assert (t_listed_reg && t_ahead_reg == 0);
      // the fire port holds its node until it is taken
      if (fire_held_reg) assert (m_fire_valid && m_fire_node == fire_node_reg);
      assert (m_fire_valid == (listed_reg != 0));
      assert (node_count == held_count);
    end
  end

  // reachability: the tracked node appended from the wheel and the overflow
  always @* begin
    if (started_reg && !rst) begin
      cover (t_append && t_distance_reg >= 54'd4096);
      cover (t_append && t_distance_reg >= 54'd2);
      cover (t_append && t_distance_reg == 54'd1);
      cover (t_append && t_between_reg != 0);
      cover (t_fire);
    end
  end

  always @(posedge clk) begin : l_track
    integer node;
    started_reg   <= 1'b1;
    fire_held_reg <= m_fire_valid && !m_fire_ready && !rst;
    fire_node_reg <= m_fire_node;
    if (rst) begin
      held_reg <= {NUM_NODES{1'b0}};
      listed_reg <= {(NODE_WIDTH + 1) {1'b0}};
      t_held_reg <= 1'b0;
      t_listed_reg <= 1'b0;
      t_waiting_reg <= 1'b0;
    end else begin
      for (node = 0; node < NUM_NODES; node = node + 1) begin
        if (fire && m_fire_node == node) held_reg[node] <= 1'b0;
        if (accept && s_insert_node == node) held_reg[node] <= 1'b1;
      end
      listed_reg <= listed_reg + (append_valid ? 1'b1 : 1'b0) - (fire ? 1'b1 : 1'b0);
      if (t_held_reg && !t_listed_reg) begin
        if (t_waiting_reg) begin
          t_wait_reg <= count_up(t_wait_reg, 1'b1);
          t_between_reg <= count_up(t_between_reg, other_append);
          if (jump) t_after_jump_reg <= 1'b1;
        end else if (t_due) begin
          t_waiting_reg <= 1'b1;
          t_wait_reg <= COUNT_ONE;
          t_between_reg <= other_append ? COUNT_ONE : {COUNT_WIDTH{1'b0}};
          t_after_jump_reg <= jump || t_jumped_reg;
        end else if (jump) begin
          t_jumped_reg <= 1'b1;
        end
      end
      if (t_append) begin
        t_listed_reg  <= 1'b1;
        t_waiting_reg <= 1'b0;
        t_ahead_reg   <= listed_reg - (fire ? 1'b1 : 1'b0);
      end
      if (fire && t_listed_reg && !t_fire) t_ahead_reg <= t_ahead_reg - 1'b1;
      if (t_fire) begin
        t_held_reg   <= 1'b0;
        t_listed_reg <= 1'b0;
      end
      if (t_insert) begin
        t_held_reg <= 1'b1;
        t_listed_reg <= 1'b0;
        t_slot_reg <= insert_slot;
        t_distance_reg <= insert_slot - now_tick;
        t_waiting_reg <= 1'b0;
        t_after_jump_reg <= jump;
        t_jumped_reg <= jump;
      end
    end
  end

endmodule
