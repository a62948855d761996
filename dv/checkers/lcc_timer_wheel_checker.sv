module lcc_timer_wheel_checker #(
    parameter NODE_WIDTH = 14
) (
    input wire                  clk,
    input wire                  rst,
    input wire                  init_done,
    input wire [          63:0] now_ns,
    input wire                  s_insert_valid,
    input wire                  s_insert_ready,
    input wire [NODE_WIDTH-1:0] s_insert_node,
    input wire [          19:0] s_insert_tick,
    input wire                  m_fire_valid,
    input wire                  m_fire_ready,
    input wire [NODE_WIDTH-1:0] m_fire_node,
    input wire [  NODE_WIDTH:0] node_count,
    input wire [          53:0] drain_slot,
    input wire [          53:0] drain_limit,
    input wire                  drain_load,
    input wire [          11:0] drain_position,
    input wire                  insert_set,
    input wire [          11:0] insert_position,
    input wire                  place_wheel,
    input wire [          11:0] place_position,
    input wire                  place_occupied,
    input wire                  rescan_heads_loaded,
    input wire                  insert_heads_loaded,
    input wire                  insert_divert_write,
    input wire                  place_write,
    input wire                  links_walk_read,
    input wire                  links_drain_read,
    input wire                  links_push,
    input wire                  links_drain_write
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

  localparam NUM_NODES = 1 << NODE_WIDTH;

  wire insert = s_insert_valid && s_insert_ready;
  wire fire = m_fire_valid && m_fire_ready;

  // nodes held, counted from the ports
  logic [NODE_WIDTH:0] held;

  always_ff @(posedge clk) begin
    if (rst) held <= '0;
    else held <= held + (NODE_WIDTH + 1)'(insert) - (NODE_WIDTH + 1)'(fire);
  end

  insert_ready_follows_init :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) s_insert_ready == init_done)
  else $error("timer wheel insert ready %0b with init_done %0b", s_insert_ready, init_done);

  node_count_conserved :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) node_count == held)
  else $error("timer wheel node_count %0d, inserts minus fires %0d", node_count, held);

  fire_held_until_taken :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_fire_valid && !m_fire_ready |=> m_fire_valid && $stable(m_fire_node))
  else $error("timer wheel dropped or changed a fire before it was taken");

  no_fire_beyond_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_fire_valid |-> held != '0)
  else $error("timer wheel offers a fire with no node held");

  // wheel pointer and shared ports
  drain_not_ahead_of_time :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) drain_slot <= drain_limit)
  else $error("timer wheel drain slot %0d beyond the limit %0d", drain_slot, drain_limit);

  load_only_due :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) drain_load |-> drain_slot < drain_limit)
  else $error("timer wheel loaded slot %0d not below the limit %0d", drain_slot, drain_limit);

  rescan_heads_one_read :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      !(rescan_heads_loaded && place_wheel && place_occupied))
  else $error("timer wheel rescan heads read twice in a cycle");

  drain_loads_one_table :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(insert_heads_loaded && rescan_heads_loaded))
  else $error("timer wheel drain loaded both head tables in one cycle");

  rescan_links_one_write :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(insert_divert_write && place_write))
  else $error("timer wheel rescan links written by a diverted insert and a placement");

  // the overflow links serve the walk and the drain's rescan lanes
  overflow_links_one_read :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(links_walk_read && links_drain_read))
  else $error("timer wheel overflow links read by the walk and the drain in one cycle");

  overflow_links_one_write :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(links_push && links_drain_write))
  else $error("timer wheel overflow links written by a push and a rescan link in one cycle");

  slot_set_not_loaded :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      drain_load |-> !(insert_set && insert_position == drain_position)
                     && !(place_wheel && place_position == drain_position))
  else $error("timer wheel slot %0d placed into while loaded", drain_position);

  // Each node is held at most once and leaves no earlier than the start of
  // its due tick, resolved as the wheel specification resolves it.
  bit held_node[NUM_NODES];
  longint unsigned due_tick[NUM_NODES];

  always @(posedge clk) begin
    if (rst) begin
      foreach (held_node[node]) held_node[node] = 1'b0;
    end else if (reset_seen) begin
      if (fire) begin
        if (!held_node[m_fire_node]) $error("timer wheel fired node %0d, which it does not hold", m_fire_node);
        else if ((now_ns >> 10) < due_tick[m_fire_node])
          $error("timer wheel fired node %0d at tick %0d, due at %0d", m_fire_node, now_ns >> 10,
                 due_tick[m_fire_node]);
        held_node[m_fire_node] = 1'b0;
      end
      if (insert) begin
        logic [19:0] ahead;
        ahead = s_insert_tick - now_ns[29:10];
        if (held_node[s_insert_node]) $error("timer wheel node %0d inserted while held", s_insert_node);
        held_node[s_insert_node] = 1'b1;
        due_tick[s_insert_node] = (now_ns >> 10) + longint'(signed'(ahead));
      end
    end
  end

endmodule

bind lcc_timer_wheel lcc_timer_wheel_checker #(
    .NODE_WIDTH(NODE_WIDTH)
) u_lcc_timer_wheel_checker (
    .clk                (clk),
    .rst                (rst),
    .init_done          (init_done),
    .now_ns             (now_ns),
    .s_insert_valid     (s_insert_valid),
    .s_insert_ready     (s_insert_ready),
    .s_insert_node      (s_insert_node),
    .s_insert_tick      (s_insert_tick),
    .m_fire_valid       (m_fire_valid),
    .m_fire_ready       (m_fire_ready),
    .m_fire_node        (m_fire_node),
    .node_count         (node_count),
    .drain_slot         (drain_slot_reg),
    .drain_limit        (drain_limit),
    .drain_load         (drain_load_next),
    .drain_position     (drain_position),
    .insert_set         (insert_wheel_set),
    .insert_position    (insert_position),
    .place_wheel        (rescan_rmw_valid),
    .place_position     (rescan_rmw_slot),
    .place_occupied     (rescan_rmw_occupied),
    .rescan_heads_loaded(rescan_heads_loaded),
    .insert_heads_loaded(insert_heads_loaded),
    .insert_divert_write(insert5_divert_reg),
    .place_write        (place2_valid_reg),
    .links_walk_read    (walk_read),
    .links_drain_read   (rescan_link_rd_en),
    .links_push         (push),
    .links_drain_write  (rescan_link_wr_en)
);
