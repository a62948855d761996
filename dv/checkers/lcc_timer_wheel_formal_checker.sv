`include "dv/checkers/lcc_tracked_node.svh"

module lcc_timer_wheel_formal_checker #(
    parameter NODE_WIDTH = 14
) (
    input wire                  clk,
    input wire                  rst,
    input wire [          63:0] now_ns,
    input wire                  s_insert_valid,
    input wire                  s_insert_ready,
    input wire [NODE_WIDTH-1:0] s_insert_node,
    input wire [          19:0] s_insert_tick,
    input wire                  append_valid,
    input wire [NODE_WIDTH-1:0] append_node,
    input wire                  m_fire_valid,
    input wire                  m_fire_ready,
    input wire [NODE_WIDTH-1:0] m_fire_node,
    input wire [  NODE_WIDTH:0] node_count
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
  localparam longint APPEND_FIXED = 48;
  localparam longint APPEND_PER_NODE = 6;
  localparam longint STEADY_STEP_NS = 3;
  localparam longint CATCH_UP_CYCLES = 18 * ((NUM_NODES < 4096) ? NUM_NODES : 4096) +
      3 * NUM_NODES + 4000;

  logic [NUM_NODES-1:0] held;
  logic [NUM_NODES-1:0] listed;
  logic [53:0] due_tick[NUM_NODES];
  int held_count;
  // the fire list in append order
  logic [NODE_WIDTH-1:0] fire_list[$];
  // A node waits from the later of its insert and the start of its due tick.
  // Its key is its start cycle less six times the appends before it, so the
  // node with the least key is the one closest to its bound.
  logic [NUM_NODES-1:0] waiting;
  logic [NUM_NODES-1:0] bounded;
  longint wait_key[NUM_NODES];
  int unsigned keys_held[longint];
  int due_later[logic [53:0]][$];

  longint cycle;
  longint appends;
  longint last_fast_cycle;
  logic [63:0] last_now;

  wire accept = s_insert_valid && s_insert_ready;
  wire fire = m_fire_valid && m_fire_ready;
  wire [53:0] now_tick = now_ns[63:10];
  wire [19:0] insert_ahead = s_insert_tick - now_ns[29:10];
  wire insert_past = insert_ahead[19] || insert_ahead == 20'd0;
  wire [53:0] insert_tick = now_tick + (insert_past ? 54'd1 : {34'd0, insert_ahead});
  wire fast_step = now_ns < last_now || now_ns - last_now > STEADY_STEP_NS;
  wire steady = !fast_step && cycle - last_fast_cycle >= CATCH_UP_CYCLES;
  longint progress;
  longint worst_key;

  always_comb begin
    progress  = cycle - APPEND_PER_NODE * appends;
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
    if (due_later.exists(due_tick[node])) begin
      foreach (due_later[due_tick[node]][index]) begin
        if (due_later[due_tick[node]][index] == node) begin
          due_later[due_tick[node]].delete(index);
          break;
        end
      end
      if (due_later[due_tick[node]].size() == 0) due_later.delete(due_tick[node]);
    end
  endfunction

  // Bookkeeping is blocking and in cycle order. The assertions sample the
  // values from before the clock edge.
  always @(posedge clk) begin
    if (rst) begin
      held = '0;
      listed = '0;
      waiting = '0;
      bounded = '0;
      held_count = 0;
      fire_list.delete();
      keys_held.delete();
      due_later.delete();
      cycle = 0;
      appends = 0;
      last_fast_cycle = -CATCH_UP_CYCLES;
      last_now = now_ns;
    end else begin
      automatic logic [53:0] tick;
      automatic logic bound_now = steady;
      automatic longint progress_now = progress;
      if (fast_step) begin
        last_fast_cycle = cycle;
        keys_held.delete();
        bounded = '0;
      end
      // nodes whose due tick starts
      while (due_later.first(
          tick
      ) && tick <= now_tick) begin
        foreach (due_later[tick][index])
        start_wait(due_later[tick][index], bound_now, progress_now);
        due_later.delete(tick);
      end
      if (fire) begin
        held[m_fire_node]   = 1'b0;
        listed[m_fire_node] = 1'b0;
        held_count--;
        if (fire_list.size() != 0) void'(fire_list.pop_front());
      end
      if (append_valid) begin
        end_wait(int'(append_node));
        forget_due(int'(append_node));
        listed[append_node] = 1'b1;
        fire_list.push_back(append_node);
        appends++;
      end
      if (accept) begin
        held[s_insert_node]   = 1'b1;
        listed[s_insert_node] = 1'b0;
        held_count++;
        due_tick[s_insert_node] = insert_tick;
        due_later[insert_tick].push_back(int'(s_insert_node));
      end
      last_now = now_ns;
      cycle++;
    end
  end

  // The tracked node monitor of the proof follows one node at a time, the
  // first one inserted while it holds none, and its claims are restated
  // below as in the proof.
  logic [NODE_WIDTH-1:0] track_reg;
  logic [NODE_WIDTH:0] listed_reg;
  logic started_reg;
  logic [63:0] previous_now_reg;
  longint quiet_reg;
  wire track_held;
  wire track_listed;
  wire [NODE_WIDTH:0] track_ahead;
  wire track_due;
  wire track_within_bound;
  wire track_insert = accept && !track_held;
  wire track_append = append_valid && append_node == track_reg;
  wire track_fire = fire && m_fire_node == track_reg;
  wire track_fast = started_reg && (now_ns < previous_now_reg ||
      now_ns - previous_now_reg > STEADY_STEP_NS);

  always_ff @(posedge clk) begin
    if (rst) begin
      started_reg <= 1'b0;
      quiet_reg   <= CATCH_UP_CYCLES;
      listed_reg  <= '0;
    end else begin
      started_reg <= 1'b1;
      quiet_reg   <= track_fast ? 0 : (quiet_reg < CATCH_UP_CYCLES ? quiet_reg + 1 : quiet_reg);
      listed_reg  <= listed_reg + (append_valid ? 1'b1 : 1'b0) - (fire ? 1'b1 : 1'b0);
    end
    previous_now_reg <= now_ns;
    if (track_insert) track_reg <= s_insert_node;
  end

  lcc_tracked_node #(
      .TIME_WIDTH (54),
      .TAG_WIDTH  (1),
      .LIST_WIDTH (NODE_WIDTH + 1),
      .COUNT_WIDTH(20)
  ) u_track (
      .clk          (clk),
      .rst          (rst),
      .present      (now_tick),
      .insert       (track_insert),
      .insert_due   (insert_tick),
      .insert_tag   (1'b0),
      .unsteady     (track_fast || quiet_reg < CATCH_UP_CYCLES),
      .release_valid(track_append),
      .other_release(append_valid && append_node != track_reg),
      .list_length  (listed_reg - (fire ? 1'b1 : 1'b0)),
      .list_take    (fire && !track_fire),
      .take         (track_fire),
      .held         (track_held),
      .released     (track_listed),
      .waiting      (),
      .bounded      (),
      .due_time     (),
      .tag          (),
      .wait_count   (),
      .between      (),
      .ahead        (track_ahead),
      .due_now      (track_due),
      .within_bound (track_within_bound)
  );

  tracked_append_once :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) track_append |-> track_held && !track_listed)
  else
    $error("timer wheel appended tracked node %0d that is not held or already listed", track_reg);

  tracked_append_not_early :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) track_append |-> track_due)
  else $error("timer wheel appended tracked node %0d before its due tick", track_reg);

  tracked_within_bound :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) track_within_bound)
  else $error("timer wheel holds tracked node %0d beyond its append bound", track_reg);

  tracked_fire_in_order :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) track_fire |-> track_listed && track_ahead == 0)
  else $error("timer wheel fired tracked node %0d out of the order of its fire list", track_reg);

  append_once :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      append_valid |-> held[append_node] && !listed[append_node])
  else $error("timer wheel appended node %0d that is not held or already listed", append_node);

  append_not_early :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) append_valid |-> now_tick >= due_tick[append_node])
  else $error("timer wheel appended node %0d before the start of its due tick", append_node);

  append_within_bound :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      append_valid && waiting[append_node] && bounded[append_node] |->
      progress - wait_key[append_node] <= APPEND_FIXED)
  else $error("timer wheel appended node %0d after its bound", append_node);

  waiting_within_bound :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) progress - worst_key <= APPEND_FIXED)
  else
    $error(
        "timer wheel holds a due node %0d cycles beyond its bound",
        progress - worst_key - APPEND_FIXED
    );

  fire_in_order :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      fire |-> listed[m_fire_node] && fire_list.size() != 0 && fire_list[0] == m_fire_node)
  else $error("timer wheel fired node %0d out of the order of its fire list", m_fire_node);

  fire_held_until_taken :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_fire_valid && !m_fire_ready |=> m_fire_valid && $stable(
      m_fire_node
  ))
  else $error("timer wheel dropped or changed a fire before it was taken");

  fire_valid_exact :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_fire_valid == (fire_list.size() != 0))
  else $error("timer wheel m_fire_valid %0b with %0d nodes listed", m_fire_valid, fire_list.size());

  node_count_exact :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) node_count == held_count)
  else $error("timer wheel node_count %0d, inserts less fires %0d", node_count, held_count);

endmodule

bind lcc_timer_wheel lcc_timer_wheel_formal_checker #(
    .NODE_WIDTH(NODE_WIDTH)
) u_lcc_timer_wheel_formal_checker (
    .clk           (clk),
    .rst           (rst),
    .now_ns        (now_ns),
    .s_insert_valid(s_insert_valid),
    .s_insert_ready(s_insert_ready),
    .s_insert_node (s_insert_node),
    .s_insert_tick (s_insert_tick),
    .append_valid  (release_valid),
    .append_node   (release_node),
    .m_fire_valid  (m_fire_valid),
    .m_fire_ready  (m_fire_ready),
    .m_fire_node   (m_fire_node),
    .node_count    (node_count)
);
