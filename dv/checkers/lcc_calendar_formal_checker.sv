`include "dv/checkers/lcc_tracked_node.svh"

module lcc_calendar_formal_checker #(
    parameter NODE_WIDTH = 14
) (
    input wire                  clk,
    input wire                  rst,
    input wire [          63:0] now_ns,
    input wire [          15:0] lead_ns,
    input wire                  s_insert_valid,
    input wire                  s_insert_ready,
    input wire [NODE_WIDTH-1:0] s_insert_node,
    input wire [          31:0] s_insert_time,
    input wire [           2:0] s_insert_class,
    input wire                  release_valid,
    input wire [NODE_WIDTH-1:0] release_node,
    input wire [           2:0] release_class,
    input wire [           7:0] ready_nonempty,
    input wire                  pop_valid,
    input wire [           2:0] pop_class,
    input wire [NODE_WIDTH-1:0] pop_node
);

  // nothing is checked before the first reset
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  final begin
    reset_seen_by_end :
    assert (reset_seen)
    else $error("no reset seen, so nothing was checked");
  end

  localparam int NUM_NODES = 1 << NODE_WIDTH;
  localparam int NUM_CLASSES = 8;
  localparam longint RELEASE_FIXED = 48;
  localparam longint RELEASE_PER_NODE = 6;
  localparam longint STEADY_STEP_NS = 3;
  // After a forward step of time, or a faster clock, the steady bound is
  // claimed again once the catch-up bound has passed.
  localparam longint CATCH_UP_CYCLES = 18 * ((NUM_NODES < 4096) ? NUM_NODES : 4096) +
      3 * NUM_NODES + 4000;

  logic [NUM_NODES-1:0] held;
  logic [NUM_NODES-1:0] released;
  logic [2:0] node_class[NUM_NODES];
  logic [59:0] node_slot[NUM_NODES];
  // Releases and pops of each class are numbered, so a pop must take the
  // node whose release number equals the class's pop number.
  longint release_number[NUM_NODES];
  longint class_released[NUM_CLASSES];
  longint class_popped[NUM_CLASSES];
  // A node is waiting from the later of its insert and its drain time, the
  // first cycle in which now_ns plus the LEAD of that cycle reaches its slot,
  // and stays waiting when LEAD is lowered. Its key is its start cycle less
  // six times the releases before it, so that the node with the least key is
  // the one closest to its bound.
  logic [NUM_NODES-1:0] waiting;
  logic [NUM_NODES-1:0] bounded;
  longint wait_key[NUM_NODES];
  int unsigned keys_held[longint];
  int due_later[logic [59:0]][$];

  longint cycle;
  longint releases;
  longint last_fast_cycle;
  logic [63:0] last_now;
  logic [15:0] last_lead;

  wire accept = s_insert_valid && s_insert_ready;
  wire [31:0] insert_ahead = s_insert_time - now_ns[31:0];
  wire [63:0] insert_abs = now_ns + {{32{insert_ahead[31]}}, insert_ahead};
  wire [59:0] insert_slot = insert_abs[63:4];
  wire [63:0] horizon = now_ns + {48'd0, lead_ns};
  wire [59:0] horizon_slot = horizon[63:4];
  wire fast_step = now_ns < last_now || now_ns - last_now > STEADY_STEP_NS || lead_ns != last_lead;
  wire steady = !fast_step && cycle - last_fast_cycle >= CATCH_UP_CYCLES;
  wire [NUM_CLASSES-1:0] class_ready;
  longint progress;
  longint worst_key;

  for (genvar klass = 0; klass < NUM_CLASSES; klass++) begin : g_class_ready
    assign class_ready[klass] = class_released[klass] != class_popped[klass];
  end

  always_comb begin
    progress  = cycle - RELEASE_PER_NODE * releases;
    worst_key = progress;
    if (keys_held.num() != 0) void'(keys_held.first(worst_key));
  end

  function automatic void start_wait(int node, logic bound_now, longint progress_now);
    waiting[node] = 1'b1;
    bounded[node] = bound_now;
    if (bound_now) begin
      wait_key[node] = progress_now;
      keys_held[progress_now]++;
    end
  endfunction

  function automatic void end_wait(int node);
    if (waiting[node] && bounded[node]) begin
      keys_held[wait_key[node]]--;
      if (keys_held[wait_key[node]] == 0) keys_held.delete(wait_key[node]);
    end
    waiting[node] = 1'b0;
  endfunction

  function automatic void forget_due(int node);
    if (due_later.exists(node_slot[node])) begin
      foreach (due_later[node_slot[node]][index]) begin
        if (due_later[node_slot[node]][index] == node) begin
          due_later[node_slot[node]].delete(index);
          break;
        end
      end
      if (due_later[node_slot[node]].size() == 0) due_later.delete(node_slot[node]);
    end
  endfunction

  // Bookkeeping is blocking and in cycle order. The assertions sample the
  // values from before the clock edge.
  always @(posedge clk) begin
    if (rst) begin
      held = '0;
      released = '0;
      waiting = '0;
      bounded = '0;
      keys_held.delete();
      due_later.delete();
      foreach (class_released[klass]) begin
        class_released[klass] = 0;
        class_popped[klass]   = 0;
      end
      cycle = 0;
      releases = 0;
      last_fast_cycle = -CATCH_UP_CYCLES;
      last_now = now_ns;
      last_lead = lead_ns;
    end else begin
      automatic logic [59:0] slot;
      automatic logic fast = fast_step;
      automatic logic bound_now = steady;
      automatic longint progress_now = progress;
      // Any faster step ends the bound of every waiting node.
      if (fast) begin
        last_fast_cycle = cycle;
        keys_held.delete();
        bounded = '0;
      end
      // nodes reaching their drain time
      while (due_later.first(
          slot
      ) && slot <= horizon_slot) begin
        foreach (due_later[slot][index])
        start_wait(due_later[slot][index], bound_now, progress_now);
        due_later.delete(slot);
      end
      if (pop_valid) begin
        held[pop_node] = 1'b0;
        released[pop_node] = 1'b0;
        class_popped[pop_class]++;
      end
      if (release_valid) begin
        end_wait(int'(release_node));
        forget_due(int'(release_node));
        released[release_node] = 1'b1;
        release_number[release_node] = class_released[release_class];
        class_released[release_class]++;
        releases++;
      end
      if (accept) begin
        held[s_insert_node] = 1'b1;
        released[s_insert_node] = 1'b0;
        node_class[s_insert_node] = s_insert_class;
        node_slot[s_insert_node] = insert_slot;
        if (insert_slot <= horizon_slot) start_wait(int'(s_insert_node), bound_now, progress_now);
        else due_later[insert_slot].push_back(int'(s_insert_node));
      end
      last_now  = now_ns;
      last_lead = lead_ns;
      cycle++;
    end
  end

  // The tracked node monitor of the proof follows one node at a time, the
  // first one inserted while it holds none, and its claims are restated
  // below as in the proof.
  logic [NODE_WIDTH-1:0] track_reg;
  logic [NODE_WIDTH:0] class_count_reg[NUM_CLASSES];
  logic started_reg;
  logic [63:0] previous_now_reg;
  logic [15:0] previous_lead_reg;
  longint quiet_reg;
  wire track_held;
  wire track_released;
  wire track_waiting;
  wire [2:0] track_class;
  wire [NODE_WIDTH:0] track_ahead;
  wire track_due;
  wire track_within_bound;
  wire track_insert = accept && !track_held;
  wire track_release = release_valid && release_node == track_reg;
  wire track_pop = pop_valid && pop_node == track_reg;
  wire track_fast = started_reg && (now_ns < previous_now_reg ||
      now_ns - previous_now_reg > STEADY_STEP_NS || lead_ns != previous_lead_reg);
  wire [NODE_WIDTH:0] class_before = class_count_reg[release_class] -
      ((pop_valid && pop_class == release_class) ? 1'b1 : 1'b0);

  always_ff @(posedge clk) begin
    if (rst) begin
      started_reg <= 1'b0;
      quiet_reg   <= CATCH_UP_CYCLES;
      foreach (class_count_reg[klass]) class_count_reg[klass] <= '0;
    end else begin
      started_reg <= 1'b1;
      quiet_reg   <= track_fast ? 0 : (quiet_reg < CATCH_UP_CYCLES ? quiet_reg + 1 : quiet_reg);
      foreach (class_count_reg[klass]) begin
        class_count_reg[klass] <= class_count_reg[klass] +
            ((release_valid && release_class == klass) ? 1'b1 : 1'b0) -
            ((pop_valid && pop_class == klass) ? 1'b1 : 1'b0);
      end
    end
    previous_now_reg  <= now_ns;
    previous_lead_reg <= lead_ns;
    if (track_insert) track_reg <= s_insert_node;
  end

  lcc_tracked_node #(
      .TIME_WIDTH (60),
      .TAG_WIDTH  (3),
      .LIST_WIDTH (NODE_WIDTH + 1),
      .COUNT_WIDTH(20)
  ) u_track (
      .clk          (clk),
      .rst          (rst),
      .present      (horizon_slot),
      .insert       (track_insert),
      .insert_due   (insert_slot),
      .insert_tag   (s_insert_class),
      .unsteady     (track_fast || quiet_reg < CATCH_UP_CYCLES),
      .release_valid(track_release),
      .other_release(release_valid && release_node != track_reg),
      .list_length  (class_before),
      .list_take    (pop_valid && pop_class == track_class && !track_pop),
      .take         (track_pop),
      .held         (track_held),
      .released     (track_released),
      .waiting      (track_waiting),
      .bounded      (),
      .due_time     (),
      .tag          (track_class),
      .wait_count   (),
      .between      (),
      .ahead        (track_ahead),
      .due_now      (track_due),
      .within_bound (track_within_bound)
  );

  tracked_release_once :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) track_release |-> track_held && !track_released)
  else $error("calendar released tracked node %0d that is not held or already released", track_reg);

  tracked_release_in_class :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) track_release |-> release_class == track_class)
  else $error("calendar released tracked node %0d in class %0d", track_reg, release_class);

  // A node drained under a higher LEAD may be released after LEAD is lowered.
  tracked_release_not_early :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) track_release |-> track_due || track_waiting)
  else $error("calendar released tracked node %0d before its drain time", track_reg);

  tracked_within_bound :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) track_within_bound)
  else $error("calendar holds tracked node %0d beyond its release bound", track_reg);

  tracked_pop_in_order :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      track_pop |-> track_released && track_class == pop_class && track_ahead == 0)
  else $error("calendar popped tracked node %0d out of its class order", track_reg);

  release_once :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      release_valid |-> held[release_node] && !released[release_node])
  else $error("calendar released node %0d that is not held or already released", release_node);

  release_in_class :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      release_valid |-> release_class == node_class[release_node])
  else $error("calendar released node %0d in class %0d", release_node, release_class);

  release_not_early :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      release_valid |-> waiting[release_node] || node_slot[release_node] <= horizon_slot)
  else $error("calendar released node %0d before its drain time", release_node);

  release_within_bound :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      release_valid && waiting[release_node] && bounded[release_node] |->
      progress - wait_key[release_node] <= RELEASE_FIXED)
  else $error("calendar released node %0d after its bound", release_node);

  waiting_within_bound :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) progress - worst_key <= RELEASE_FIXED)
  else
    $error(
        "calendar holds a due node %0d cycles beyond its bound",
        progress - worst_key - RELEASE_FIXED
    );

  pop_once_in_order :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      pop_valid |-> released[pop_node] && node_class[pop_node] == pop_class &&
      release_number[pop_node] == class_popped[pop_class])
  else $error("calendar popped node %0d out of its class %0d order", pop_node, pop_class);

  ready_exact :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) ready_nonempty == class_ready)
  else $error("calendar ready_nonempty %b, released classes %b", ready_nonempty, class_ready);

endmodule

bind lcc_calendar lcc_calendar_formal_checker #(
    .NODE_WIDTH(NODE_WIDTH)
) u_lcc_calendar_formal_checker (
    .clk           (clk),
    .rst           (rst),
    .now_ns        (now_ns),
    .lead_ns       (lead_ns),
    .s_insert_valid(s_insert_valid),
    .s_insert_ready(s_insert_ready),
    .s_insert_node (s_insert_node),
    .s_insert_time (s_insert_time),
    .s_insert_class(s_insert_class),
    .release_valid (release_valid),
    .release_node  (release_node),
    .release_class (release_class),
    .ready_nonempty(ready_nonempty),
    .pop_valid     (pop_valid),
    .pop_class     (pop_class),
    .pop_node      (pop_node)
);
