`ifndef TB_NUM_CONN
`define TB_NUM_CONN 1024
`endif

// The timer wheel against a model of held nodes. A node is held from its
// insert to the cycle it is taken from the fire port. It must be taken
// exactly once, never before the start of its due tick, and, while time
// follows the clock and the fire port is always ready, within the append
// bound of 48 cycles plus 6 for each node handed on meanwhile.
module tb_timer_wheel;
  localparam int NODE_WIDTH = $clog2(`TB_NUM_CONN) + 1;
  localparam int NODES = 1 << NODE_WIDTH;
  localparam int TICK_NS = 1024;
  localparam int SLOTS = 4096;
  localparam int READY_CYCLES = 32;
  localparam int APPEND_FIXED = 48;
  localparam int APPEND_PER_NODE = 6;

  logic clk = 1'b0;
  always #5 clk = !clk;

  logic                  rst;
  logic                  init_done;
  logic [          63:0] now_ns;
  logic                  insert_valid;
  logic                  insert_ready;
  logic [NODE_WIDTH-1:0] insert_node;
  logic [          19:0] insert_tick;
  logic                  fire_valid;
  logic                  fire_ready;
  logic [NODE_WIDTH-1:0] fire_node;
  logic [  NODE_WIDTH:0] node_count;

  lcc_timer_wheel #(
      .NUM_CONN(`TB_NUM_CONN)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .now_ns        (now_ns),
      .s_insert_valid(insert_valid),
      .s_insert_ready(insert_ready),
      .s_insert_node (insert_node),
      .s_insert_tick (insert_tick),
      .m_fire_valid  (fire_valid),
      .m_fire_ready  (fire_ready),
      .m_fire_node   (fire_node),
      .node_count    (node_count)
  );

  // model
  bit     held               [NODES];
  longint due_start          [NODES];
  longint reference_cycle    [NODES];
  longint fired_before       [NODES];
  int     held_count;
  longint cycle;
  longint fired_total;
  longint inserts;
  int     errors;
  longint worst_latency;
  longint worst_excess;
  bit     bound_checked;

  // stimulus knobs
  int     insert_percent;
  int     ready_percent;
  int     tick_ahead_min;
  int     tick_ahead_max;
  bit     time_follows_clock;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("error cycle %0d now %0d: %s", cycle, now_ns, text);
  endfunction

  function automatic bit [19:0] tick_of(longint unsigned time_ns);
    return time_ns[29:10];
  endfunction

  // engine time at which `tick` starts, resolved within 2^19 ticks of now
  function automatic longint start_of(bit [19:0] tick);
    bit [19:0] distance = tick - tick_of(now_ns);
    longint offset = longint'(distance);
    if (distance[19]) offset -= longint'(1) << 20;
    return (longint'(now_ns >> 10) + offset) * TICK_NS;
  endfunction

  // a tick at or before the present is placed in the next tick
  function automatic void note_insert(int node, bit [19:0] tick);
    if (held[node]) fail($sformatf("node %0d inserted while held", node));
    held[node] = 1;
    due_start[node] = start_of(tick);
    if (due_start[node] <= longint'(now_ns))
      due_start[node] = longint'(now_ns >> 10) * TICK_NS + TICK_NS;
    reference_cycle[node] = -1;
    fired_before[node] = fired_total;
    if (due_start[node] <= longint'(now_ns)) begin
      reference_cycle[node] = cycle;
      fired_before[node] = fired_total;
    end
    held_count++;
    inserts++;
  endfunction

  function automatic void note_fire(int node);
    longint latency;
    longint between;
    if (!held[node]) begin
      fail($sformatf("node %0d handed on while not held", node));
      return;
    end
    if (longint'(now_ns) < due_start[node])
      fail($sformatf(
           "node %0d handed on at %0d ns, its tick starts at %0d ns", node, now_ns, due_start[node]
           ));
    if (reference_cycle[node] >= 0 && time_follows_clock && bound_checked) begin
      latency = cycle - reference_cycle[node];
      between = fired_total - fired_before[node];
      if (latency > worst_latency) worst_latency = latency;
      if (latency - APPEND_PER_NODE * between > worst_excess)
        worst_excess = latency - APPEND_PER_NODE * between;
      // one cycle more for the fire port's register after the append
      if (latency > APPEND_FIXED + APPEND_PER_NODE * between + 1)
        fail($sformatf(
             "node %0d handed on %0d cycles after it was due, %0d nodes between",
             node,
             latency,
             between
             ));
    end
    held[node] = 0;
    held_count--;
    fired_total++;
  endfunction

  // nodes whose tick started in this cycle start their bound now
  bit [19:0] last_tick;
  function automatic void note_due();
    if (tick_of(now_ns) == last_tick) return;
    last_tick = tick_of(now_ns);
    for (int node = 0; node < NODES; node++)
    if (held[node] && reference_cycle[node] < 0 && due_start[node] <= longint'(now_ns)) begin
      reference_cycle[node] = cycle;
      fired_before[node] = fired_total;
    end
  endfunction

  function automatic int free_node();
    int start = $urandom_range(NODES - 1);
    for (int step = 0; step < NODES; step++) begin
      int node = (start + step) % NODES;
      if (!held[node]) return node;
    end
    return -1;
  endfunction

  // One cycle: the handshakes are taken at the clock edge with the values
  // from before it, and the next cycle's inputs are driven just after it.
  task automatic step();
    bit [19:0] tick;
    int node;
    bit inserted;
    bit fired;
    @(posedge clk);
    cycle++;
    if (node_count != held_count)
      fail($sformatf("node_count %0d, model holds %0d", node_count, held_count));
    if (insert_ready !== init_done) fail("s_insert_ready differs from init_done");
    inserted = insert_valid && insert_ready;
    fired = fire_valid && fire_ready;
    if (inserted) note_insert(int'(insert_node), insert_tick);
    if (fired) note_fire(int'(fire_node));
    #1;

    // time
    if (time_follows_clock) now_ns = now_ns + ((cycle % 5 == 0) ? 64'd3 : 64'd2);
    note_due();

    // next insert
    insert_valid = 1'b0;
    if (init_done && $urandom_range(99) < insert_percent) begin
      node = free_node();
      if (node >= 0) begin
        // $urandom_range is unsigned, so the offset is drawn from 0 up
        tick = tick_of(now_ns) +
            20'(tick_ahead_min + int'($urandom_range(tick_ahead_max - tick_ahead_min)));
        insert_valid = 1'b1;
        insert_node = NODE_WIDTH'(node);
        insert_tick = tick;
      end
    end
    fire_ready = ($urandom_range(99) < ready_percent);
  endtask

  task automatic reset_wheel();
    rst = 1'b1;
    insert_valid = 1'b0;
    fire_ready = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst = 1'b0;
    foreach (held[node]) held[node] = 0;
    held_count = 0;
    for (int i = 0; i < READY_CYCLES + 8 && !init_done; i++) step();
    if (!init_done) fail($sformatf("init_done low %0d cycles after reset", READY_CYCLES + 8));
  endtask

  // runs until every held node is handed on or the limit passes
  task automatic drain(longint limit);
    longint start = cycle;
    insert_percent = 0;
    ready_percent  = 100;
    while (held_count != 0 && cycle - start < limit) step();
    if (held_count != 0)
      fail($sformatf("%0d nodes still held after %0d cycles", held_count, limit));
  endtask

  // random inserts over the next 300 ticks with a random fire port
  task automatic test_random(longint cycles);
    time_follows_clock = 1;
    bound_checked = 0;
    insert_percent = 20;
    ready_percent = 70;
    tick_ahead_min = -4;
    tick_ahead_max = 300;
    repeat (cycles) step();
    drain((tick_ahead_max + 2) * TICK_NS / 2 + 1000);
  endtask

  // the fire port always ready, so every node is checked against the bound
  task automatic test_bound(longint cycles);
    time_follows_clock = 1;
    bound_checked = 1;
    insert_percent = 30;
    ready_percent = 100;
    tick_ahead_min = 0;
    tick_ahead_max = 40;
    repeat (cycles) step();
    drain((tick_ahead_max + 2) * TICK_NS / 2 + 1000);
    bound_checked = 0;
  endtask

  // Nodes beyond the 4,096 slots go to the overflow list. Time then steps
  // forward 1,024 ticks at a time, and after each step every node due by
  // then must come out within the catch-up bound.
  task automatic test_overflow();
    int count = 0;
    longint bound;
    time_follows_clock = 0;
    bound_checked = 0;
    ready_percent = 100;
    insert_percent = 0;
    for (int i = 0; i < NODES / 2; i++) begin
      int node = free_node();
      @(negedge clk);
      insert_valid = 1'b1;
      insert_node  = NODE_WIDTH'(node);
      insert_tick  = tick_of(now_ns) + 20'($urandom_range(5 * SLOTS, 8));
      step();
      count++;
    end
    insert_valid = 1'b0;
    bound = 18 * ((held_count < 4096) ? held_count : 4096) + 3 * held_count + 4000;
    for (int jump = 0; jump < 6 * SLOTS / 1024; jump++) begin
      longint start = cycle;
      now_ns = now_ns + 1024 * TICK_NS;
      while (cycle - start < bound) begin
        bit late = 0;
        step();
        foreach (held[node]) if (held[node] && due_start[node] <= longint'(now_ns)) late = 1;
        if (!late) break;
      end
      foreach (held[node])
      if (held[node] && due_start[node] <= longint'(now_ns))
        fail($sformatf(
             "node %0d due at %0d ns still held %0d cycles after a step to %0d ns",
             node,
             due_start[node],
             bound,
             now_ns
             ));
    end
    if (held_count != 0) fail($sformatf("%0d overflow nodes never handed on", held_count));
  endtask

  // Both nodes of one connection held at once, each taken and inserted
  // again as soon as it comes out, as close and reopen do.
  task automatic test_reopen(longint cycles);
    int conn_count = NODES / 2;
    time_follows_clock = 1;
    bound_checked = 1;
    ready_percent = 100;
    insert_percent = 0;
    for (longint c = 0; c < cycles; c++) begin
      int conn = $urandom_range(7);
      int incarnation = $urandom_range(1);
      int node = incarnation * conn_count + conn;
      @(negedge clk);
      insert_valid = 1'b0;
      if (!held[node] && $urandom_range(3) == 0) begin
        insert_valid = 1'b1;
        insert_node  = NODE_WIDTH'(node);
        insert_tick  = tick_of(now_ns) + 20'($urandom_range(3));
      end
      step();
    end
    insert_valid = 1'b0;
    drain(5 * TICK_NS / 2 + 1000);
    bound_checked = 0;
  endtask

  initial begin
    string name;
    rst = 1'b1;
    now_ns = 64'd5000;
    insert_valid = 1'b0;
    insert_node = '0;
    insert_tick = '0;
    fire_ready = 1'b0;
    if (!$value$plusargs("wheel_test=%s", name)) name = "random";
    reset_wheel();
    case (name)
      "random": test_random(300000);
      "bound": test_bound(300000);
      "overflow": test_overflow();
      "reopen": test_reopen(200000);
      default: fail($sformatf("unknown test %s", name));
    endcase
    $display(
        "timer wheel %s: %0d inserts, %0d handed on, worst latency %0d cycles, worst excess %0d",
        name, inserts, fired_total, worst_latency, worst_excess);
    if (inserts == 0 || fired_total != inserts)
      fail($sformatf("%0d inserts and %0d nodes handed on", inserts, fired_total));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
