module lcc_calendar_proof #(
    parameter NUM_CONN     = 4,
    parameter FINE_SLOTS   = 16,
    parameter COARSE_SLOTS = 16,
    // Time runs at 2.2 ns a cycle from START_NOW. Without STEADY it also steps
    // forward by JUMP_NS every JUMP_PERIOD cycles, and the release bound is
    // not claimed. Time is fixed rather than free because the solver does not
    // get past the first releases with a free start time or lead.
    parameter STEADY       = 1,
    parameter JUMP_NS      = 160,
    parameter JUMP_PERIOD  = 4,
    parameter START_NOW    = 64'h0000_0012_3400_0000,
    parameter LEAD_NS      = 200
) (
    input wire                      clk,
    input wire                      rst,
    input wire                      s_insert_valid,
    input wire [$clog2(NUM_CONN):0] s_insert_node,
    input wire [              31:0] s_insert_time,
    input wire [               2:0] s_insert_class,
    input wire                      pop_valid,
    input wire [               2:0] pop_class
);

  localparam NODE_WIDTH = $clog2(NUM_CONN) + 1;
  localparam NUM_NODES = 1 << NODE_WIDTH;
  localparam CLASS_WIDTH = 3;
  localparam NUM_CLASSES = 8;
  localparam SLOT_WIDTH = 60;
  localparam COUNT_WIDTH = 8;
  localparam BOUND_WIDTH = COUNT_WIDTH + 4;
  localparam [BOUND_WIDTH-1:0] RELEASE_FIXED = 48;
  localparam [BOUND_WIDTH-1:0] RELEASE_PER_NODE = 6;
  localparam [COUNT_WIDTH-1:0] COUNT_MAX = {COUNT_WIDTH{1'b1}};
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;
  localparam [NODE_WIDTH:0] HELD_ONE = 1;
  localparam [2:0] STEADY_PHASES = 3'd5;
  localparam OFFSET_WIDTH = $clog2(FINE_SLOTS) - 2;

  reg                   started_reg = 1'b0;

  wire                  init_done;
  wire                  s_insert_ready;
  wire [           7:0] ready_nonempty;
  wire [NODE_WIDTH-1:0] pop_node;
  wire [  NODE_WIDTH:0] node_count;

  // time
  reg  [          63:0] now_reg;
  reg  [          15:0] lead_reg;
  reg  [           2:0] phase_reg;
  reg  [           7:0] jump_count_reg;
  wire [          63:0] now_ns = now_reg;
  wire [          63:0] steady_step = (phase_reg == 3'd0) ? 64'd3 : 64'd2;
  wire                  jump = !STEADY && jump_count_reg == JUMP_PERIOD - 1;
  wire [          63:0] time_step = jump ? steady_step + JUMP_NS : steady_step;
  wire [SLOT_WIDTH-1:0] horizon_slot = (now_reg + {48'd0, lead_reg}) >> 4;

  always @(posedge clk) begin
    if (rst) begin
      now_reg        <= START_NOW;
      lead_reg       <= LEAD_NS;
      phase_reg      <= 3'd0;
      jump_count_reg <= 8'd0;
    end else begin
      now_reg        <= now_reg + time_step;
      phase_reg      <= (phase_reg == STEADY_PHASES - 3'd1) ? 3'd0 : phase_reg + 3'd1;
      jump_count_reg <= (!init_done || jump) ? 8'd0 : jump_count_reg + 8'd1;
    end
  end

  lcc_calendar #(
      .NUM_CONN    (NUM_CONN),
      .FINE_SLOTS  (FINE_SLOTS),
      .COARSE_SLOTS(COARSE_SLOTS)
  ) u_calendar (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .now_ns        (now_ns),
      .lead_ns       (lead_reg),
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

  // The append to the ready lists is the release. It is taken from inside
  // the calendar because the block has no port for it.
  wire release_valid = u_calendar.release_valid;
  wire [NODE_WIDTH-1:0] release_node = u_calendar.release_node;
  wire [CLASS_WIDTH-1:0] release_class = u_calendar.release_class;

  // reference state per node
  reg held_reg[0:NUM_NODES-1];
  reg released_reg[0:NUM_NODES-1];
  reg [CLASS_WIDTH-1:0] class_reg[0:NUM_NODES-1];
  reg [SLOT_WIDTH-1:0] slot_reg[0:NUM_NODES-1];
  reg [NODE_WIDTH-1:0] ahead_reg[0:NUM_NODES-1];
  reg waiting_reg[0:NUM_NODES-1];
  reg [COUNT_WIDTH-1:0] wait_reg[0:NUM_NODES-1];
  reg [COUNT_WIDTH-1:0] between_reg[0:NUM_NODES-1];
  reg beyond_fine_reg[0:NUM_NODES-1];
  reg [NODE_WIDTH:0] held_count_reg;
  reg [SLOT_WIDTH-1:0] first_horizon_reg;
  reg first_horizon_valid_reg;

  wire accept = s_insert_valid && s_insert_ready;
  wire [31:0] insert_ahead = s_insert_time - now_reg[31:0];
  wire [63:0] insert_abs = now_reg + {{32{insert_ahead[31]}}, insert_ahead};
  wire [SLOT_WIDTH-1:0] insert_slot = insert_abs[63:4];
  wire insert_due = insert_slot <= horizon_slot;
  // the first slot beyond the fine wheel when the cascade slot is three
  // coarse slots ahead of the present
  wire [SLOT_WIDTH-1:0] fine_wheel_end = ((horizon_slot >> OFFSET_WIDTH) + 4) << OFFSET_WIDTH;

  function automatic [BOUND_WIDTH-1:0] release_bound(input [COUNT_WIDTH-1:0] between);
    release_bound = RELEASE_FIXED + RELEASE_PER_NODE * {{(BOUND_WIDTH - COUNT_WIDTH) {1'b0}}, between};
  endfunction

  function automatic [BOUND_WIDTH-1:0] widen(input [COUNT_WIDTH-1:0] count);
    widen = {{(BOUND_WIDTH - COUNT_WIDTH) {1'b0}}, count};
  endfunction

  function automatic [COUNT_WIDTH-1:0] count_up(input [COUNT_WIDTH-1:0] count, input increment);
    count_up = (increment && count != COUNT_MAX) ? count + COUNT_ONE : count;
  endfunction

  // environment
  always @* begin : l_environment
    assume (rst == !started_reg);
    if (accept) assume (!held_reg[s_insert_node]);
    if (pop_valid) assume (ready_nonempty[pop_class]);
  end

  reg [NUM_CLASSES-1:0] class_ready;
  reg [NODE_WIDTH:0] class_released[0:NUM_CLASSES-1];

  always @* begin : l_summary
    integer node;
    integer klass;
    for (klass = 0; klass < NUM_CLASSES; klass = klass + 1) begin
      class_ready[klass] = 1'b0;
      class_released[klass] = {(NODE_WIDTH + 1) {1'b0}};
    end
    for (node = 0; node < NUM_NODES; node = node + 1) begin
      if (released_reg[node]) begin
        class_ready[class_reg[node]] = 1'b1;
        class_released[class_reg[node]] = class_released[class_reg[node]] + 1'b1;
      end
    end
  end

  // the claims
  always @* begin : l_claim
    integer node;
    if (started_reg && !rst) begin
      assert (node_count == held_count_reg);
      assert (ready_nonempty == class_ready);
      if (release_valid) begin
        // released once, only after an insert, in its class, never early
        assert (held_reg[release_node] && !released_reg[release_node]);
        assert (release_class == class_reg[release_node]);
        assert (slot_reg[release_node] <= horizon_slot);
        if (STEADY && waiting_reg[release_node]) begin
          assert (widen(wait_reg[release_node]) <= release_bound(between_reg[release_node]));
        end
      end
      if (pop_valid) begin
        // popped once, first in first out within its class
        assert (released_reg[pop_node] && class_reg[pop_node] == pop_class);
        assert (ahead_reg[pop_node] == {NODE_WIDTH{1'b0}});
      end
      if (STEADY) begin
        for (node = 0; node < NUM_NODES; node = node + 1) begin
          if (held_reg[node] && !released_reg[node] && waiting_reg[node]) begin
            assert (widen(wait_reg[node]) <= release_bound(between_reg[node]));
          end
        end
      end
    end
  end

  // reachability of a full fine-wheel turn and of a cascade
  always @* begin
    if (started_reg && !rst) begin
      cover (release_valid && first_horizon_valid_reg &&
             slot_reg[release_node] >= first_horizon_reg + FINE_SLOTS);
      cover (u_calendar.u_engine.commit_cascade);
      cover (release_valid && beyond_fine_reg[release_node]);
    end
  end

  always @(posedge clk) begin : l_track
    integer node;
    started_reg <= 1'b1;
    if (rst) begin
      held_count_reg <= {(NODE_WIDTH + 1) {1'b0}};
      first_horizon_valid_reg <= 1'b0;
      for (node = 0; node < NUM_NODES; node = node + 1) begin
        held_reg[node]     <= 1'b0;
        released_reg[node] <= 1'b0;
        waiting_reg[node]  <= 1'b0;
      end
    end else begin
      held_count_reg <= held_count_reg + (accept ? HELD_ONE : {(NODE_WIDTH + 1) {1'b0}})
          - (pop_valid ? HELD_ONE : {(NODE_WIDTH + 1) {1'b0}});
      if (init_done && !first_horizon_valid_reg) begin
        first_horizon_valid_reg <= 1'b1;
        first_horizon_reg <= horizon_slot;
      end
      for (node = 0; node < NUM_NODES; node = node + 1) begin
        // release bound bookkeeping
        if (held_reg[node] && !released_reg[node]) begin
          if (waiting_reg[node]) begin
            wait_reg[node] <= count_up(wait_reg[node], 1'b1);
            between_reg[node] <= count_up(between_reg[node], release_valid && release_node != node);
          end else if (slot_reg[node] <= horizon_slot) begin
            waiting_reg[node] <= 1'b1;
            wait_reg[node] <= COUNT_ONE;
            between_reg[node] <= (release_valid && release_node != node) ? COUNT_ONE : {COUNT_WIDTH{1'b0}};
          end
        end
        if (release_valid && release_node == node) begin
          released_reg[node] <= 1'b1;
          waiting_reg[node] <= 1'b0;
          ahead_reg[node] <= class_released[release_class] -
              ((pop_valid && pop_class == release_class) ? 1'b1 : 1'b0);
        end
        if (pop_valid && released_reg[node] && class_reg[node] == pop_class && node != pop_node) begin
          ahead_reg[node] <= ahead_reg[node] - 1'b1;
        end
        if (pop_valid && pop_node == node) begin
          held_reg[node] <= 1'b0;
          released_reg[node] <= 1'b0;
        end
        if (accept && s_insert_node == node) begin
          held_reg[node] <= 1'b1;
          released_reg[node] <= 1'b0;
          class_reg[node] <= s_insert_class;
          slot_reg[node] <= insert_slot;
          waiting_reg[node] <= insert_due;
          wait_reg[node] <= COUNT_ONE;
          between_reg[node] <= release_valid ? COUNT_ONE : {COUNT_WIDTH{1'b0}};
          beyond_fine_reg[node] <= insert_slot >= fine_wheel_end;
        end
      end
    end
  end

endmodule
