module lcc_calendar_checker #(
    parameter NODE_WIDTH            = 14,
    parameter FINE_POSITION_WIDTH   = 12,
    parameter COARSE_POSITION_WIDTH = 12,
    parameter OFFSET_WIDTH          = 10,
    parameter COARSE_WIDTH          = 50
) (
    input wire                             clk,
    input wire                             rst,
    input wire                             init_done,
    input wire                             s_insert_valid,
    input wire                             s_insert_ready,
    input wire [                      7:0] ready_nonempty,
    input wire                             pop_valid,
    input wire [                      2:0] pop_class,
    input wire [             NODE_WIDTH:0] node_count,
    input wire [                     59:0] drain_slot,
    input wire [                     59:0] drain_limit,
    input wire [         COARSE_WIDTH-1:0] cascade_slot,
    input wire                             overflow_any,
    input wire [         COARSE_WIDTH-1:0] overflow_min,
    input wire                             drain_load,
    input wire                             drain_load_cascade,
    input wire [  FINE_POSITION_WIDTH-1:0] drain_position,
    input wire                             insert_fine_set,
    input wire [  FINE_POSITION_WIDTH-1:0] insert_fine_position,
    input wire                             insert_coarse_set,
    input wire [COARSE_POSITION_WIDTH-1:0] insert_coarse_position,
    input wire                             insert_coarse_read,
    input wire                             engine_place_fine,
    input wire [  FINE_POSITION_WIDTH-1:0] engine_fine_position,
    input wire                             engine_fine_occupied,
    input wire                             engine_place_coarse,
    input wire [COARSE_POSITION_WIDTH-1:0] engine_coarse_position,
    input wire                             engine_coarse_occupied,
    input wire                             cascade_load,
    input wire [COARSE_POSITION_WIDTH-1:0] cascade_position,
    input wire                             insert_coarse_rmw,
    input wire                             insert_link_write,
    input wire                             engine_link_write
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

  // nodes held, counted from the ports
  logic [NODE_WIDTH:0] held;

  always_ff @(posedge clk) begin
    if (rst) held <= '0;
    else
      held <= held + (NODE_WIDTH + 1)'(s_insert_valid && s_insert_ready) - (NODE_WIDTH + 1)'(pop_valid);
  end

  insert_ready_follows_init :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) s_insert_ready == init_done)
  else $error("calendar insert ready %0b with init_done %0b", s_insert_ready, init_done);

  node_count_conserved :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) node_count == held)
  else $error("calendar node_count %0d, inserts minus pops %0d", node_count, held);

  pop_from_nonempty :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) pop_valid |-> ready_nonempty[pop_class])
  else $error("calendar popped empty class %0d", pop_class);

  no_pop_beyond_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) pop_valid |-> held != '0)
  else $error("calendar pop with no node held");

  // wheel pointers
  drain_not_ahead_of_time :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) drain_slot <= drain_limit)
  else $error("calendar drain slot %0d beyond the limit %0d", drain_slot, drain_limit);

  drain_below_cascade :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) drain_slot <= {cascade_slot, {OFFSET_WIDTH{1'b0}}})
  else $error("calendar drain slot %0d beyond cascade slot %0d", drain_slot, cascade_slot);

  cascade_within_fine_wheel :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cascade_slot <= drain_slot[59:OFFSET_WIDTH] + 3)
  else
    $error(
        "calendar cascade slot %0d more than three ahead of drain slot %0d",
        cascade_slot,
        drain_slot
    );

  cascade_not_past_overflow :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      overflow_any |-> cascade_slot <= overflow_min || cascade_slot <= drain_limit[59:OFFSET_WIDTH])
  else
    $error(
        "calendar cascade slot %0d passed overflow slot %0d before it was due",
        cascade_slot,
        overflow_min
    );

  load_only_due :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) drain_load |-> drain_slot < drain_limit)
  else $error("calendar loaded slot %0d not below the limit %0d", drain_slot, drain_limit);

  // shared head table read ports
  fine_cascade_heads_one_read :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(drain_load_cascade && engine_place_fine && engine_fine_occupied))
  else $error("calendar cascade fine heads read twice in a cycle");

  coarse_heads_one_read :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      !(cascade_load && (insert_coarse_read || (engine_place_coarse && engine_coarse_occupied))))
  else $error("calendar coarse heads read twice in a cycle");

  coarse_heads_one_update :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(insert_coarse_rmw && engine_place_coarse))
  else $error("calendar coarse heads updated twice in a cycle");

  coarse_links_one_write :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(insert_link_write && engine_link_write))
  else $error("calendar coarse and overflow links written twice in a cycle");

  // a slot is never placed into while it is loaded
  fine_set_not_loaded :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      drain_load |-> !(insert_fine_set && insert_fine_position == drain_position)
                     && !(engine_place_fine && engine_fine_position == drain_position))
  else $error("calendar fine slot %0d placed into while loaded", drain_position);

  coarse_set_not_loaded :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      cascade_load |-> !(insert_coarse_set && insert_coarse_position == cascade_position)
                       && !(engine_place_coarse && engine_coarse_position == cascade_position))
  else $error("calendar coarse slot %0d placed into while loaded", cascade_position);

endmodule

bind lcc_calendar lcc_calendar_checker #(
    .NODE_WIDTH           (NODE_WIDTH),
    .FINE_POSITION_WIDTH  (FINE_POSITION_WIDTH),
    .COARSE_POSITION_WIDTH(COARSE_POSITION_WIDTH),
    .OFFSET_WIDTH         (OFFSET_WIDTH),
    .COARSE_WIDTH         (COARSE_WIDTH)
) u_lcc_calendar_checker (
    .clk                   (clk),
    .rst                   (rst),
    .init_done             (init_done),
    .s_insert_valid        (s_insert_valid),
    .s_insert_ready        (s_insert_ready),
    .ready_nonempty        (ready_nonempty),
    .pop_valid             (pop_valid),
    .pop_class             (pop_class),
    .node_count            (node_count),
    .drain_slot            (drain_slot_reg),
    .drain_limit           (drain_limit),
    .cascade_slot          (cascade_slot_reg),
    .overflow_any          (overflow_any),
    .overflow_min          (overflow_min),
    .drain_load            (drain_load_next),
    .drain_load_cascade    (drain_load_reg && !drain_load_due_reg && drain_load_cascade_reg),
    .drain_position        (drain_position),
    .insert_fine_set       (insert_fine_set),
    .insert_fine_position  (insert_fine_position),
    .insert_coarse_set     (insert_coarse_set),
    .insert_coarse_position(insert_coarse_position),
    .insert_coarse_read    (insert_coarse_read),
    .engine_place_fine     (engine_place_fine),
    .engine_fine_position  (engine_fine_position),
    .engine_fine_occupied  (fine_cascade[engine_fine_position]),
    .engine_place_coarse   (engine_place_coarse),
    .engine_coarse_position(engine_coarse_position),
    .engine_coarse_occupied(coarse_reg[engine_coarse_position]),
    .cascade_load          (cascade_load),
    .cascade_position      (cascade_position),
    .insert_coarse_rmw     (insert3_coarse),
    .insert_link_write     (insert5_coarse || insert5_overflow),
    .engine_link_write     (u_engine.far2_valid_reg)
);

module lcc_cal_heads_checker #(
    parameter POSITION_WIDTH = 12,
    parameter COPIES = 1
) (
    input wire                      clk,
    input wire                      rst,
    input wire                      rmw_valid,
    input wire [POSITION_WIDTH-1:0] rmw_slot,
    input wire                      rmw_occupied,
    input wire                      stage1_valid,
    input wire [POSITION_WIDTH-1:0] stage1_slot,
    input wire                      stage2_valid,
    input wire [POSITION_WIDTH-1:0] stage2_slot,
    input wire                      load_valid,
    input wire [POSITION_WIDTH-1:0] load_slot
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

  // a load must see every insert to its slot and must not race a new one
  load_after_inserts :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      load_valid |-> !(rmw_valid && rmw_slot == load_slot) && !(stage1_valid && stage1_slot == load_slot)
                     && !(stage2_valid && stage2_slot == load_slot))
  else $error("calendar head table slot %0d loaded with an insert in flight", load_slot);

  one_read_a_cycle :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      COPIES == 1 |-> !(load_valid && rmw_valid && rmw_occupied))
  else $error("calendar head table read twice in a cycle");

endmodule

bind lcc_cal_heads lcc_cal_heads_checker #(
    .POSITION_WIDTH(POSITION_WIDTH),
    .COPIES        (COPIES)
) u_lcc_cal_heads_checker (
    .clk         (clk),
    .rst         (rst),
    .rmw_valid   (rmw_valid),
    .rmw_slot    (rmw_slot),
    .rmw_occupied(rmw_occupied),
    .stage1_valid(stage1_valid_reg),
    .stage1_slot (stage1_slot_reg),
    .stage2_valid(stage2_valid_reg),
    .stage2_slot (stage2_slot_reg),
    .load_valid  (load_valid),
    .load_slot   (load_slot)
);

module lcc_cal_engine_checker #(
    parameter DEPTH = 8
) (
    input wire       clk,
    input wire       rst,
    input wire [3:0] cascade_queued,
    input wire [3:0] cascade_pending,
    input wire [3:0] rescan_queued,
    input wire [3:0] rescan_pending,
    input wire       read_return,
    input wire       read_scan,
    input wire       commit_cascade,
    input wire       commit_rescan,
    input wire       cascade_waiting,
    input wire       cascade_head_near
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

  wire cascade_return = read_return && !read_scan;
  wire rescan_return = read_return && read_scan;

  // placement queues
  cascade_queue_bounded :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      cascade_queued <= cascade_pending && cascade_pending <= DEPTH)
  else $error("calendar cascade queue holds %0d of %0d pending", cascade_queued, cascade_pending);

  rescan_queue_bounded :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      rescan_queued <= rescan_pending && rescan_pending <= DEPTH)
  else $error("calendar rescan queue holds %0d of %0d pending", rescan_queued, rescan_pending);

  cascade_queue_no_overrun :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      cascade_return && !commit_cascade |-> cascade_queued < DEPTH)
  else $error("calendar cascade queue written while full");

  rescan_queue_no_overrun :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      rescan_return && !commit_rescan |-> rescan_queued < DEPTH)
  else $error("calendar rescan queue written while full");

  // a cascaded node belongs to the fine wheel
  cascade_stays_fine :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cascade_waiting |-> cascade_head_near)
  else $error("calendar cascaded node beyond the fine wheel");

endmodule

bind lcc_cal_engine lcc_cal_engine_checker #(
    .DEPTH(FIFO_DEPTH)
) u_lcc_cal_engine_checker (
    .clk              (clk),
    .rst              (rst),
    .cascade_queued   (cascade_queued_reg),
    .cascade_pending  (cascade_pending_reg),
    .rescan_queued    (rescan_queued_reg),
    .rescan_pending   (rescan_pending_reg),
    .read_return      (read3_valid_reg),
    .read_scan        (read3_scan_reg),
    .commit_cascade   (commit_cascade),
    .commit_rescan    (commit_rescan),
    .cascade_waiting  (cascade_any),
    .cascade_head_near(cascade_before || cascade_head_slot < fine_bound)
);
