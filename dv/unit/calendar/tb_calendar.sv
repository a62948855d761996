`ifndef TB_NUM_CONN
`define TB_NUM_CONN 8192
`endif

localparam int TB_NODE_WIDTH = $clog2(`TB_NUM_CONN) + 1;
localparam int TB_NODES = 1 << TB_NODE_WIDTH;

interface calendar_bus (
    input logic clk
);
  logic                     rst;
  logic                     init_done;
  logic [             63:0] now_ns;
  logic [             15:0] lead_ns;
  logic                     insert_valid;
  logic                     insert_ready;
  logic [TB_NODE_WIDTH-1:0] insert_node;
  logic [             31:0] insert_time;
  logic [              2:0] insert_class;
  logic [              7:0] ready_nonempty;
  logic                     pop_valid;
  logic [              2:0] pop_class;
  logic [TB_NODE_WIDTH-1:0] pop_node;
  logic [  TB_NODE_WIDTH:0] node_count;
  logic                     release_valid;
  logic [TB_NODE_WIDTH-1:0] release_node;
  logic [              2:0] release_class;
  logic [             59:0] drain_slot;
  logic [             59:0] drain_limit;
  logic [             49:0] cascade_slot;
  logic                     tracked_held;
  logic [TB_NODE_WIDTH-1:0] tracked_node;
endinterface

// Reference model and scoreboard. A node is held from its insert to its pop.
// Its slot start is its absolute time rounded down to 16 ns, and it is due in
// the first cycle since its insert in which now + lead reaches that start,
// with the lead of that cycle, so that a lower lead leaves it due. Releases
// are seen where the drain appends to the ready lists, and each class's ready
// list is modelled as a queue in release order.
class calendar_model;
  longint time_abs[TB_NODES];
  int node_class[TB_NODES];
  bit held[TB_NODES];
  bit released[TB_NODES];
  longint insert_cycle[TB_NODES];
  longint release_cycle[TB_NODES];
  bit relaxed[TB_NODES];
  int ready_queue[8][$];
  longint now_at[$];
  longint horizon_at[$];
  // cycles whose now + lead lies below that of the cycle before
  longint drops[$];
  longint releases_at[$];
  longint lead;
  int held_count;
  longint release_total;
  int errors;

  // release bound: a due node waits at most RELEASE_FIXED cycles plus
  // RELEASE_PER_NODE cycles for each node released while it waited
  longint release_fixed = 48;
  longint release_per_node = 6;
  // Bound after a time jump or while time runs faster than the clock: the
  // wheels are swept once, each occupied coarse slot and fine slot costing a
  // few cycles, and every node is moved at most three times.
  longint occupied_bound = (TB_NODES < 4096) ? longint'(TB_NODES) : 64'd4096;
  longint relaxed_bound = 18 * occupied_bound + 3 * TB_NODES + 4000;
  bit relaxed_mode;

  longint worst_latency;
  longint worst_excess;
  longint worst_relaxed;
  longint inserts;
  longint pops;
  // releases of nodes that only a higher LEAD of an earlier cycle made due
  longint released_under_higher_lead;

  function void fail(string what);
    errors++;
    if (errors <= 40) $display("error: %s", what);
  endfunction

  function void reset();
    foreach (held[index]) begin
      held[index] = 0;
      released[index] = 0;
    end
    foreach (ready_queue[index]) ready_queue[index].delete();
    now_at.delete();
    horizon_at.delete();
    drops.delete();
    releases_at.delete();
    held_count = 0;
    release_total = 0;
  endfunction

  function longint slot_start(int node);
    return time_abs[node] & ~longint'(15);
  endfunction

  // first cycle from low to high whose now + lead reaches start, where
  // now + lead does not drop
  function longint first_reaching(longint low, longint high, longint start);
    while (low < high) begin
      longint middle = (low + high) / 2;
      if (horizon_at[middle] >= start) high = middle;
      else low = middle + 1;
    end
    return low;
  endfunction

  // first cycle at or after from whose now + lead reaches the slot start
  function longint due_cycle(int node, longint from);
    longint low = from;
    longint start = slot_start(node);
    foreach (drops[index]) begin
      if (drops[index] <= low) continue;
      if (horizon_at[drops[index]-1] >= start) return first_reaching(low, drops[index] - 1, start);
      low = drops[index];
    end
    if (horizon_at[cycle()] < start) return -1;
    return first_reaching(low, cycle(), start);
  endfunction

  function void new_cycle(longint now);
    if (horizon_at.size() != 0 && now + lead < horizon_at[horizon_at.size()-1])
      drops.push_back(horizon_at.size());
    now_at.push_back(now);
    horizon_at.push_back(now + lead);
    releases_at.push_back(release_total);
  endfunction

  function longint cycle();
    return longint'(now_at.size()) - 1;
  endfunction

  function void insert(int node, longint abs_time, int klass);
    if (held[node]) fail($sformatf("node %0d inserted while held", node));
    held[node] = 1;
    released[node] = 0;
    relaxed[node] = relaxed_mode;
    time_abs[node] = abs_time;
    node_class[node] = klass;
    insert_cycle[node] = cycle();
    held_count++;
    inserts++;
  endfunction

  function void note_release(int node, int klass);
    longint now = now_at[cycle()];
    longint due;
    longint start;
    longint latency;
    longint between;
    if (!held[node] || released[node]) begin
      fail($sformatf("node %0d released while not held", node));
      return;
    end
    if (klass != node_class[node])
      fail($sformatf(
           "node %0d released in class %0d, inserted in %0d", node, klass, node_class[node]));
    if (due_cycle(node, insert_cycle[node]) < 0)
      fail($sformatf(
           "node %0d released at %0d ns, slot starts at %0d ns with lead %0d",
           node,
           now,
           slot_start(
               node
           ),
           lead
           ));
    else if (horizon_at[cycle()] < slot_start(node)) released_under_higher_lead++;
    released[node] = 1;
    release_cycle[node] = cycle();
    ready_queue[klass].push_back(node);
    release_total++;
    due = due_cycle(node, insert_cycle[node]);
    if (due < 0) return;
    start   = due;
    latency = cycle() - start;
    if (relaxed[node] || relaxed_mode) begin
      if (latency > worst_relaxed) worst_relaxed = latency;
      if (latency > relaxed_bound)
        fail($sformatf(
             "node %0d released %0d cycles after due, relaxed bound %0d",
             node,
             latency,
             relaxed_bound
             ));
    end else begin
      between = releases_at[cycle()] - releases_at[start];
      if (latency > worst_latency) worst_latency = latency;
      if (latency - release_per_node * between > worst_excess)
        worst_excess = latency - release_per_node * between;
      if (latency > release_fixed + release_per_node * between)
        fail($sformatf(
             "node %0d released %0d cycles after due with %0d releases between (slot %0d)",
             node,
             latency,
             between,
             slot_start(
                 node
             ) >> 4
             ));
    end
  endfunction

  function bit due_unreleased(int node);
    return held[node] && !released[node] && due_cycle(node, insert_cycle[node]) >= 0;
  endfunction

  function void pop(int klass, int node);
    if (ready_queue[klass].size() == 0) begin
      fail($sformatf("pop of class %0d with nothing released", klass));
      return;
    end
    if (ready_queue[klass][0] != node)
      fail($sformatf("class %0d popped node %0d, expected %0d", klass, node, ready_queue[klass][0]
           ));
    void'(ready_queue[klass].pop_front());
    if (!held[node]) fail($sformatf("node %0d popped while not held", node));
    else if (due_cycle(node, insert_cycle[node]) < 0)
      fail($sformatf("node %0d popped before its slot start minus lead", node));
    held[node] = 0;
    held_count--;
    pops++;
  endfunction

  function void check_ready(bit [7:0] nonempty);
    for (int index = 0; index < 8; index++) begin
      if (nonempty[index] != (ready_queue[index].size() != 0))
        fail($sformatf(
             "class %0d ready %0b with %0d released",
             index,
             nonempty[index],
             ready_queue[index].size()
             ));
    end
  endfunction
endclass

class calendar_test;
  virtual calendar_bus vif;
  calendar_model model = new();
  longint now;
  int step_phase;
  longint step_ns;
  int free_nodes[$];
  // weighted round robin pop driver
  int weights[8];
  int pop_current;
  int pop_left;
  int pop_percent = 100;
  // insert driver
  int insert_percent;
  int watchdog;
  bit released_now;
  bit popped_now;
  int popped_node;
  // lead written at the start of the next cycle, none while negative
  int lead_next = -1;
  bit fault_pop_empty = $test$plusargs("fault_pop_empty");

  function new(virtual calendar_bus vif);
    this.vif = vif;
  endfunction

  function int random_node();
    int pick = $urandom_range(free_nodes.size() - 1);
    int node = free_nodes[pick];
    free_nodes[pick] = free_nodes[free_nodes.size()-1];
    void'(free_nodes.pop_back());
    return node;
  endfunction

  task reset(int lead);
    vif.rst = 1;
    vif.insert_valid = 0;
    vif.pop_valid = 0;
    vif.insert_node = 0;
    vif.insert_time = 0;
    vif.insert_class = 0;
    vif.pop_class = 0;
    vif.lead_ns = 16'(lead);
    now = 64'h0000_0012_3400_0000 + longint'($urandom);
    vif.now_ns = now;
    step_ns = 0;
    model.reset();
    model.lead = longint'(lead);
    model.relaxed_mode = 0;
    free_nodes.delete();
    for (int node = 0; node < TB_NODES; node++) free_nodes.push_back(node);
    for (int index = 0; index < 8; index++) weights[index] = 1 + $urandom_range(3);
    pop_current = 0;
    pop_left = 0;
    pop_percent = 100;
    insert_percent = 0;
    repeat (4) @(negedge vif.clk);
    vif.rst = 0;
    while (!vif.init_done) begin
      @(negedge vif.clk);
      now += 2;
      vif.now_ns = now;
    end
  endtask

  // time advances 2.2 ns a cycle, or step_ns when set
  function void advance();
    if (step_ns != 0) now += step_ns;
    else begin
      now += (step_phase == 0) ? 3 : 2;
      step_phase = (step_phase + 1) % 5;
    end
  endfunction

  function int choose_pop(bit [7:0] nonempty);
    if (nonempty == 0 || $urandom_range(99) >= pop_percent) return -1;
    if (nonempty[pop_current] && pop_left > 0) begin
      pop_left--;
      return pop_current;
    end
    for (int step = 1; step <= 8; step++) begin
      int candidate = (pop_current + step) % 8;
      if (nonempty[candidate]) begin
        pop_current = candidate;
        pop_left = weights[candidate] - 1;
        return candidate;
      end
    end
    return -1;
  endfunction

  // One cycle. Outputs are sampled in the middle of the cycle, inputs are
  // driven for it, and the handshakes take effect at its end.
  task cycle(int insert_node = -1, longint insert_abs = 0, int insert_class = 0);
    int pop_choice;
    bit release_seen;
    int release_node;
    int release_class;
    @(negedge vif.clk);
    advance();
    vif.now_ns = now;
    if (lead_next >= 0) begin
      vif.lead_ns = 16'(lead_next);
      model.lead  = longint'(lead_next);
      lead_next   = -1;
    end
    model.new_cycle(now);
    if (int'(vif.node_count) != model.held_count)
      model.fail($sformatf("node_count %0d, model holds %0d", vif.node_count, model.held_count));
    model.check_ready(vif.ready_nonempty);
    release_seen = vif.release_valid;
    release_node = int'(vif.release_node);
    release_class = int'(vif.release_class);
    pop_choice = choose_pop(vif.ready_nonempty);
    // a pop of an empty class, which the bound checker must catch
    if (fault_pop_empty && model.cycle() == 1000 && vif.ready_nonempty != 8'hff) begin
      pop_choice = 0;
      while (vif.ready_nonempty[pop_choice]) pop_choice++;
    end
    vif.pop_valid = pop_choice >= 0;
    vif.pop_class = 3'(pop_choice);
    vif.insert_valid = insert_node >= 0;
    vif.insert_node = TB_NODE_WIDTH'(insert_node);
    vif.insert_time = insert_abs[31:0];
    vif.insert_class = 3'(insert_class);
    #1;
    released_now = release_seen;
    popped_now   = pop_choice >= 0;
    popped_node  = int'(vif.pop_node);
    if (pop_choice >= 0) begin
      model.pop(pop_choice, int'(vif.pop_node));
      free_nodes.push_back(int'(vif.pop_node));
    end
    if (release_seen) model.note_release(release_node, release_class);
    if (insert_node >= 0) begin
      if (!vif.insert_ready) model.fail("insert not ready after init");
      model.insert(insert_node, insert_abs, insert_class);
    end
    watchdog--;
    if (watchdog == 0) begin
      model.fail($sformatf(
                 "watchdog expired: %0d held, %0d released, drain slot %0d, limit %0d, cascade slot %0d",
                 model.held_count,
                 model.release_total,
                 vif.drain_slot,
                 vif.drain_limit,
                 vif.cascade_slot
                 ));
      $display("TEST FAILED");
      $finish;
    end
  endtask

  task idle(int cycles);
    repeat (cycles) cycle();
  endtask

  // insert with the given probability from the given time generator
  function longint random_time(int profile);
    int draw = $urandom_range(999);
    case (profile)
      // mostly near, some coarse, a few beyond the coarse horizon
      0: begin
        if (draw < 20) return now - longint'($urandom_range(200000));
        if (draw < 30) return now;
        if (draw < 650) return now + longint'($urandom_range(20000));
        if (draw < 900) return now + 20000 + longint'($urandom_range(180000));
        if (draw < 985) return now + 200000 + longint'($urandom_range(3000000));
        if (draw < 995) return now + 3000000 + longint'($urandom_range(80000000));
        return now + 67200000 + longint'($urandom_range(32'h7fff_ffff - 67200000));
      end
      // near only, so nodes cycle fast
      1: return now + longint'($urandom_range(2000));
      // past, present and far past
      default: begin
        if (draw < 300) return now - longint'($urandom_range(32'h7fff_ffff));
        if (draw < 600) return now - longint'($urandom_range(100));
        if (draw < 700) return now;
        return now + longint'($urandom_range(5000));
      end
    endcase
  endfunction

  task traffic(int cycles, int profile, int percent);
    repeat (cycles) begin
      if (free_nodes.size() != 0 && $urandom_range(99) < percent) begin
        int node = random_node();
        cycle(node, random_time(profile), $urandom_range(7));
      end else cycle();
    end
  endtask

  // Stop inserting, move time past every held node and pop them all.
  task drain_all(string name);
    longint latest = now;
    longint start_cycle = model.cycle();
    for (int node = 0; node < TB_NODES; node++)
      if (model.held[node] && model.time_abs[node] > latest) latest = model.time_abs[node];
    if (latest > now + 1000000) begin
      now = latest + 1000;
      model.relaxed_mode = 1;
    end
    while (model.held_count != 0 && model.cycle() - start_cycle < model.relaxed_bound + 20000)
      cycle();
    if (model.held_count != 0)
      model.fail($sformatf("%s: %0d nodes never popped", name, model.held_count));
    idle(50);
    if (vif.node_count != 0)
      model.fail($sformatf("%s: node_count %0d after drain", name, vif.node_count));
  endtask

  function void report(string name);
    $display(
        "%s: cycle %0d, inserts %0d, pops %0d, worst latency %0d, worst excess %0d, worst relaxed %0d, errors %0d",
        name, model.cycle(), model.inserts, model.pops, model.worst_latency, model.worst_excess,
        model.worst_relaxed, model.errors);
  endfunction

  // hundreds of nodes in one fine slot, drained and popped one a cycle
  task crowded(longint count);
    longint slot_time;
    longint first_release = -1;
    longint last_release;
    longint first_pop = -1;
    longint last_pop;
    longint release_mark;
    reset(200);
    watchdog  = 200000;
    slot_time = (now + 12000) & ~longint'(15);
    // two classes, the first with weight 8, so that it is popped back to back
    foreach (weights[index]) weights[index] = 1;
    weights[3]  = 8;
    pop_percent = 0;
    for (longint index = 0; index < count; index++) begin
      int node = random_node();
      cycle(node, slot_time + longint'($urandom_range(15)), (index % 5 == 0) ? 6 : 3);
    end
    release_mark = model.release_total;
    while (model.release_total - release_mark < count) begin
      cycle();
      if (released_now) begin
        if (first_release < 0) first_release = model.cycle();
        last_release = model.cycle();
      end
    end
    $display("crowded: %0d nodes released over %0d cycles", count,
             last_release - first_release + 1);
    if (last_release - first_release + 1 > count + 8)
      model.fail(
          $sformatf(
          "crowded slot of %0d released over %0d cycles", count, last_release - first_release + 1));
    pop_percent = 100;
    while (model.pops < count) begin
      cycle();
      if (popped_now) begin
        if (first_pop < 0) first_pop = model.cycle();
        last_pop = model.cycle();
      end
    end
    $display("crowded: %0d nodes popped over %0d cycles", count, last_pop - first_pop + 1);
    if (last_pop - first_pop + 1 != count)
      model.fail($sformatf("%0d pops took %0d cycles", count, last_pop - first_pop + 1));
    drain_all("crowded");
    report("crowded");
  endtask

  // One coarse slot holds most nodes while the rest cycle through near
  // slots at full insert and pop rate.
  task crowded_coarse(int count, int cycles);
    longint coarse_start;
    int background = 0;
    reset(200);
    watchdog = 2000000;
    coarse_start = ((now >> 14) + 7) << 14;
    for (int index = 0; index < count; index++) begin
      int node = random_node();
      // half in one fine slot, half spread over the coarse slot
      longint when = (index % 2 == 0) ? coarse_start + 5000 : coarse_start + longint'($urandom_range(
          16383
      ));
      cycle(node, when, $urandom_range(7));
    end
    repeat (cycles) begin
      if (free_nodes.size() != 0 && now < coarse_start + 16384 + 20000) begin
        int node = random_node();
        cycle(node, random_time(1), $urandom_range(7));
        background++;
      end else cycle();
    end
    $display("crowded_coarse: %0d nodes in one coarse slot, %0d near inserts alongside", count,
             background);
    drain_all("crowded_coarse");
    report("crowded_coarse");
  endtask

  // times beyond the coarse horizon, with time running 4 us a cycle
  task overflow(int count);
    reset(200);
    watchdog = 3000000;
    for (int index = 0; index < count; index++) begin
      int node = random_node();
      longint ahead;
      case (index % 4)
        0: ahead = 67108864 + longint'($urandom_range(1000000));
        1: ahead = 67108864 - 16384 + longint'($urandom_range(32768));
        2: ahead = 64'h7fff_ffff - longint'($urandom_range(1000));
        default: ahead = 70000000 + longint'($urandom_range(32'h7fff_ffff - 70000000));
      endcase
      cycle(node, now + ahead, $urandom_range(7));
    end
    model.relaxed_mode = 1;
    step_ns = 4096;
    traffic(600000, 0, 30);
    step_ns = 0;
    drain_all("overflow");
    overflow_on_time(16);
    report("overflow");
  endtask

  // Insert nodes eight coarse slots beyond the coarse wheel, run time fast up
  // to 50 us before the first of them and then at the clock. A node still on
  // the overflow list when it falls due is released late and breaks the
  // steady bound.
  task overflow_on_time(int count);
    longint first_start;
    longint start_cycle;
    watchdog = 3000000;
    model.relaxed_mode = 0;
    first_start = ((now >> 14) + 4096 + 8) << 14;
    for (int index = 0; index < count; index++) begin
      int node = random_node();
      longint when = first_start + longint'(index / 4) * 16384 + longint'(index % 4) * 4096;
      cycle(node, when + longint'($urandom_range(15)), $urandom_range(7));
    end
    step_ns = 4096;
    while (now + step_ns + model.lead < first_start - 50000) cycle();
    step_ns = 0;
    start_cycle = model.cycle();
    while (model.held_count != 0 && model.cycle() - start_cycle < 100000) cycle();
    if (model.held_count != 0)
      model.fail($sformatf("overflow on time: %0d nodes never popped", model.held_count));
  endtask

  // a forward jump of seconds with nodes everywhere, then normal traffic
  task jump(longint seconds_ns);
    longint jump_cycle;
    reset(300);
    watchdog = 3000000;
    traffic(60000, 0, 95);
    jump_cycle = model.cycle();
    model.relaxed_mode = 1;
    now += seconds_ns;
    traffic(int'(model.relaxed_bound), 0, 50);
    model.relaxed_mode = 0;
    traffic(60000, 0, 95);
    drain_all("jump");
    report("jump");
  endtask

  // inserts in the past and at the present
  task past(int cycles);
    reset(100);
    watchdog = 2000000;
    traffic(cycles, 2, 95);
    drain_all("past");
    report("past");
  endtask

  // ready lists fill up, then weighted pops with long same-class runs
  task pops(int cycles);
    reset(150);
    watchdog = 2000000;
    pop_percent = 10;
    traffic(cycles / 2, 1, 95);
    foreach (weights[index]) weights[index] = 1 + $urandom_range(15);
    pop_percent = 100;
    traffic(cycles / 2, 1, 60);
    drain_all("pops");
    report("pops");
  endtask

  // Sixteen paced connections keep one pacing node each on the calendar, as
  // the store does for a connection with requests queued. A popped node
  // comes back at the connection's next release time, at 1 ns a byte. Pops
  // are offered in about 7 cycles of 8. LEAD starts between 2,000 and
  // 10,000 ns and is lowered in a cycle in which the node that the checker's
  // tracked node monitor follows is due and not yet released, so that it is
  // released after the write under the lower LEAD.
  task lead_lowered(int lead_low, int cycles);
    int nodes[16];
    longint next_release[16];
    int connection_of[int];
    int returning[$];
    bit lowered = 0;
    reset(2000 + $urandom_range(8000));
    watchdog = 3000000;
    pop_percent = 87;
    foreach (nodes[index]) begin
      nodes[index] = random_node();
      connection_of[nodes[index]] = index;
      next_release[index] = now + longint'($urandom_range(2000));
      returning.push_back(index);
    end
    for (int phase = 0; phase < 2; phase++) begin
      int left = cycles;
      while (left > 0) begin
        bit tracked_due = vif.tracked_held && model.due_unreleased(int'(vif.tracked_node));
        if (phase == 1 && !lowered && tracked_due) begin
          $display("lead_lowered: lead %0d lowered to %0d in cycle %0d", model.lead, lead_low,
                   model.cycle() + 1);
          lead_next = lead_low;
          model.relaxed_mode = 1;
          lowered = 1;
        end
        if (phase == 0 || lowered) left--;
        if (returning.size() != 0) begin
          int connection = returning.pop_front();
          foreach (free_nodes[index]) begin
            if (free_nodes[index] == nodes[connection]) begin
              free_nodes.delete(index);
              break;
            end
          end
          cycle(nodes[connection], next_release[connection], connection % 8);
        end else cycle();
        if (popped_now) begin
          int connection = connection_of[popped_node];
          if (next_release[connection] < now + 64) next_release[connection] = now + 64;
          next_release[connection] += 64 + longint'($urandom_range(8936));
          returning.push_back(connection);
        end
      end
    end
    drain_all("lead_lowered");
    $display("lead_lowered: %0d nodes released beyond the lower LEAD",
             model.released_under_higher_lead);
    if (model.released_under_higher_lead == 0)
      model.fail("no node drained under the higher LEAD was released after the write");
    report("lead_lowered");
  endtask

  // one insert a cycle at 0.95 load over the mixed time profile
  task random_load(int cycles);
    reset(256);
    watchdog = cycles + 3000000;
    traffic(cycles, 0, 95);
    drain_all("random");
    report("random");
  endtask
endclass

module tb_calendar;
  logic clk = 1'b0;
  always #5 clk = !clk;

  calendar_bus bus (.clk(clk));

  lcc_calendar #(
      .NUM_CONN(`TB_NUM_CONN)
  ) u_dut (
      .clk           (clk),
      .rst           (bus.rst),
      .init_done     (bus.init_done),
      .now_ns        (bus.now_ns),
      .lead_ns       (bus.lead_ns),
      .s_insert_valid(bus.insert_valid),
      .s_insert_ready(bus.insert_ready),
      .s_insert_node (bus.insert_node),
      .s_insert_time (bus.insert_time),
      .s_insert_class(bus.insert_class),
      .ready_nonempty(bus.ready_nonempty),
      .pop_valid     (bus.pop_valid),
      .pop_class     (bus.pop_class),
      .pop_node      (bus.pop_node),
      .node_count    (bus.node_count)
  );

  assign bus.release_valid = u_dut.release_valid;
  assign bus.release_node  = u_dut.release_node;
  assign bus.release_class = u_dut.release_class;
  assign bus.drain_slot    = u_dut.drain_slot_reg;
  assign bus.drain_limit   = u_dut.drain_limit;
  assign bus.cascade_slot  = u_dut.cascade_slot_reg;
  assign bus.tracked_held  = u_dut.u_lcc_calendar_formal_checker.track_held;
  assign bus.tracked_node  = u_dut.u_lcc_calendar_formal_checker.track_reg;

  initial begin
    calendar_test test;
    string name;
    int scale;
    test = new(bus);
    if (!$value$plusargs("calendar_test=%s", name)) name = "all";
    scale = $test$plusargs("long") ? 10 : 1;
    if (name == "crowded" || name == "all") test.crowded(longint'(TB_NODES) / 24);
    if (name == "crowded_coarse" || name == "all") test.crowded_coarse(TB_NODES * 3 / 4, 60000);
    if (name == "overflow" || name == "all") test.overflow(TB_NODES / 8);
    if (name == "jump" || name == "all") test.jump(64'd3_000_000_000);
    if (name == "jump_far" || name == "all") test.jump(64'd40_000_000_000);
    if (name == "past" || name == "all") test.past(40000 * scale);
    if (name == "pops" || name == "all") test.pops(60000 * scale);
    if (name == "random" || name == "all") test.random_load(200000 * scale);
    if (name == "lead_lowered" || name == "all") begin
      int lead_low;
      if (!$value$plusargs("lead_low=%d", lead_low)) lead_low = 0;
      test.lead_lowered(lead_low, 20000);
    end
    $display("calendar %s: %0d errors", name, test.model.errors);
    if (test.model.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
