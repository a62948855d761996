import lcc_tb_pkg::*;
import lcc_plant_pkg::*;

// one acknowledgement record waiting for its send cycle
class lcc_bank_ack;
  int conn;
  int slot;
  int bytes;
  int packets;
  bit marked;
  bit [31:0] echo;
endclass

// Feedback, grant work and maintenance on bank 0 of the connection store.
// Every open connection has conn[1:0] = 0. A feedback record and a request
// are offered in every cycle, commands run one after another on idle
// connections of the bank, and every timer is armed at the RTO_MIN floor
// for the open connections. The scoreboard checks every
// record; the test adds the bounds of the Ordering section that the ports
// show.
class lcc_contention_test extends lcc_base_test;
  localparam int BANK_STRIDE = 4;
  localparam int ACTIVE = 64;
  localparam int QUIET = 8;
  localparam int CLASS_ID = 1;
  localparam int WARMUP_CYCLES = 4000;
  localparam int WINDOW_CYCLES = 2048;
  localparam int LATENCY_LIMIT = 12;
  localparam int HOLD_WAIT_CYCLES = 64;
  localparam int COMMAND_START_CYCLES = 100;
  // The specification bounds a command's start, not its own run, its
  // CMD_STATUS update or the polling read that sees it. The test allows
  // this much for those.
  localparam int COMMAND_RUN_CYCLES = 32;
  localparam int FIRE_SPACING_CYCLES = 32;
  localparam int APPEND_CYCLES = 48;
  localparam int APPEND_STEP_CYCLES = 6;
  // Bank cycles a window loses to each maintenance operation, its own and
  // two of the rule's run of three that it breaks. A command is counted as
  // four operations. The 4 cycles in which a timeout operation holds its
  // own connection's grant work cost nothing, since other connections of
  // the bank have releases waiting.
  localparam int LOST_PER_SCRUB = 3;
  localparam int LOST_PER_COMMAND = 12;
  localparam int LOST_PER_FIRE = 3;
  // arrival and release operations whose records leave the window's edges
  localparam int WINDOW_EDGE_OPS = 64;
  // cycles after an output stall before a window is judged again
  localparam int STALL_GUARD_CYCLES = 512;
  localparam int ACK_DELAY_MIN = 600;
  localparam int ACK_DELAY_MAX = 1600;
  localparam int FEEDBACK_DEPTH = 4;
  localparam int REQUEST_DEPTH = 4;
  // Engine time runs 6 ns a cycle, so that a tick of 1,024 ns holds about
  // 171 cycles and about five fires at the floor share one. At 2.5 ns a
  // cycle a dozen share a tick, and the last of them issues close to the
  // end of the scoreboard's fire window.
  localparam int TIME_STEP_NS = 6;

  // knobs of the variants
  int run_cycles = 40000;
  bit stall_bursts;
  int one_conn_fill_percent;
  int stall_longest = 100;

  lcc_latency_meter meter;
  lcc_profile profile;
  int floor_ticks;
  int active_conns[$];
  int quiet_conns[$];
  bit quiet_open[int];
  bit traffic;
  bit commands_running;
  bit commands_stopped;
  lcc_bank_ack acks_due[int][$];
  lcc_bank_ack acks_ready[$];
  int last_slot[int];
  longint unsigned last_probe[int];
  int probes_overtaking;
  bit fill_one;
  int fill_left;
  int stall_change_cycle;

  // engine time and output stalls by cycle, from the first measured cycle
  int first_cycle;
  longint unsigned time_at[$];
  int stalls_before[$];
  int stall_total;
  int last_stall_cycle;
  // timer nodes due in each tick, and the cycle the tick began
  bit [19:0] current_tick;
  int due_count[int];
  int tick_cycle[int];

  // command intervals, from the CMD_CTRL write to the read that saw done
  int command_first[$];
  int command_last[$];
  int command_worst;
  int commands_done;

  // grant windows
  int window_start;
  int window_ops;
  int window_grants;
  bit window_clean;
  int windows_judged;
  int windows_skipped;
  real window_worst_ratio;
  int window_worst_ops;
  int window_worst_required;
  longint unsigned grants_total;
  longint unsigned feedback_total;
  int measure_start;

  // fires seen through probes
  int fires_checked;
  int fires_unplaced;
  int fire_worst;
  int fire_worst_bound;
  int probe_wait_worst;

  // Feedback latency by accepted record: handshake, window final, and the
  // latest window final allowed when a timeout operation of its connection
  // may have waited 64 cycles and holds it, or -1.
  int accepted;
  int accept_of[int];
  int latency_handshake[$];
  int latency_final[$];
  int latency_held_limit[$];
  int latency_conn[$];

  function new(lcc_env env);
    super.new(env);
    meter = new();
    env.add_observer(meter);
    window_worst_ratio = 1.0e9;
    last_stall_cycle   = -1000000;
  endfunction

  function int conn_of(int index);
    return BANK_STRIDE * index;
  endfunction

  // the compositional fire bound for a node due with `due` nodes in its tick
  function int fire_bound(int due);
    return APPEND_CYCLES + APPEND_STEP_CYCLES * (due - 1) + MAINTENANCE_CYCLES * (due + 1);
  endfunction

  // The cycles after its start by which every fire of a tick has issued,
  // from the append bound, one timeout operation in 6 cycles while fires
  // wait, and one command ahead.
  function int fire_horizon(int due);
    return APPEND_CYCLES + 2 * APPEND_STEP_CYCLES * due + COMMAND_START_CYCLES + COMMAND_RUN_CYCLES;
  endfunction

  // first measured cycle whose engine time reaches `value`
  function int cycle_at(longint unsigned value);
    int low = 0;
    int high = time_at.size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (time_at[middle] < value) low = middle + 1;
      else high = middle;
    end
    return (low < time_at.size()) ? low : time_at.size() - 1;
  endfunction

  task timed_command(int conn, int op, output bit [31:0] status);
    lcc_conn_entry item;
    int written;
    int taken;
    env.write_register(REG_CMD_CONN, {13'd0, 3'(CLASS_ID), 3'd0, 13'(conn)});
    env.write_register(REG_CMD_CTRL, 32'(op));
    item = env.scoreboard.entry(conn);
    written = (op == CMD_READ) ? item.read_cycle : item.command_cycle;
    do env.read_register(REG_CMD_STATUS, status); while (status[0] && env.cycle - written < 20000);
    env.scoreboard.command_done(conn, op, status[2], env.cycle, env.engine_time);
    taken = env.cycle - written;
    command_first.push_back(written);
    command_last.push_back(env.cycle);
    commands_done++;
    if (taken > command_worst) command_worst = taken;
    check(!status[0], $sformatf("command %0d on conn %0d still busy", op, conn));
    check(status[1] && !status[2], $sformatf(
          "command %0d on conn %0d ended with CMD_STATUS %h", op, conn, status));
    check(taken <= COMMAND_START_CYCLES + COMMAND_RUN_CYCLES, $sformatf(
          "command %0d on conn %0d done %0d cycles after its CMD_CTRL write, above %0d",
          op,
          conn,
          taken,
          COMMAND_START_CYCLES + COMMAND_RUN_CYCLES
          ));
  endtask

  // OPEN, READ and CLOSE in turn on the idle connections of the bank
  task command_loop();
    int turn = 0;
    while (commands_running) begin
      int conn = quiet_conns[turn%QUIET];
      bit [31:0] status;
      env.wait_cycles($urandom_range(400, 150));
      if (!commands_running) break;
      if (!quiet_open[conn]) begin
        timed_command(conn, CMD_OPEN, status);
        quiet_open[conn] = 1;
      end else if ($urandom_range(3) != 0) begin
        lcc_conn_record record = new();
        timed_command(conn, CMD_READ, status);
        for (int i = 0; i < CONN_READ_WORDS; i++)
        env.read_register(REG_CONN_DATA0 + 12'(4 * i), record.data[i]);
        env.scoreboard.compare_record(conn, record, env.engine_time);
      end else begin
        timed_command(conn, CMD_CLOSE, status);
        quiet_open[conn] = 0;
      end
      turn++;
    end
    commands_stopped = 1;
  endtask

  function void queue_ack(int conn, int slot, int bytes, int packets, bit marked, bit [31:0] echo,
                          int due);
    lcc_bank_ack ack = new();
    ack.conn = conn;
    ack.slot = slot;
    ack.bytes = bytes;
    ack.packets = packets;
    ack.marked = marked;
    ack.echo = echo;
    acks_due[due].push_back(ack);
  endfunction

  // every grant acknowledged in one to three records, a tenth of them
  // marked, and every probe acknowledged
  virtual function void on_output(lcc_output_record record);
    int slot;
    int epoch;
    int due = record.cycle + $urandom_range(ACK_DELAY_MAX, ACK_DELAY_MIN);
    longint unsigned release_ns;
    if (record.kind == KIND_REJECT) begin
      if (in_measure(record.cycle)) window_ops++;
      return;
    end
    if (!decode_entropy(record.conn, record.entropy, slot, epoch)) return;
    release_ns = full_release_time(record.release_time, record.engine_time);
    if (record.kind == KIND_PROBE) begin
      last_probe[record.conn] = release_ns;
      queue_ack(record.conn, slot, 0, 1, 0, release_ns[31:0], due);
      check_probe_fire(record, release_ns);
      return;
    end
    last_slot[record.conn] = slot;
    // Probe records are not ordered with grants, so a probe can leave ahead
    // of a grant decided before its fire.
    if (last_probe.exists(record.conn) && release_ns < last_probe[record.conn]) begin
      probes_overtaking++;
      $display(
          "NOTE cycle %0d: conn %0d: grant released at %0d left after the probe of a fire at %0d",
          env.cycle, record.conn, release_ns, last_probe[record.conn] - 64);
    end
    if (in_measure(record.cycle)) begin
      window_ops += 2;
      window_grants++;
      grants_total++;
    end
    begin
      int pieces = $urandom_range(3, 1);
      int left = record.length;
      for (int i = 0; i < pieces; i++) begin
        int bytes = (i == pieces - 1) ? left : $urandom_range(left, 0);
        left -= bytes;
        queue_ack(record.conn, slot, bytes, 1, $urandom_range(9) == 0, release_ns[31:0], due + i);
      end
    end
  endfunction

  // The probe carries T + 64 of its fire. The fire served the due tick one
  // period before the connection's next one.
  function void check_probe_fire(lcc_output_record record, longint unsigned release_ns);
    lcc_conn_entry item = env.scoreboard.entry(record.conn);
    lcc_conn_state state;
    bit [19:0] due_tick;
    longint signed start;
    int issued;
    int began;
    int left;
    int delay;
    int due;
    int bound;
    if (item.loose || item.candidates.size() == 0 || time_at.size() == 0 ||
        release_ns < time_at[0] + 64)
      return;
    issued = cycle_at(release_ns - 64);
    left   = time_at.size() - 1 - issued - (stall_total - stalls_before[issued]);
    if (left > probe_wait_worst) probe_wait_worst = left;
    if (left > PROBE_OUTPUT_CYCLES)
      $display(
          "NOTE cycle %0d: conn %0d: probe left %0d cycles without a stall after its fire",
          env.cycle,
          record.conn,
          left
      );
    state = item.candidates[0];
    due_tick = state.timer.due_high -
        20'(lcc_timer_model::period_ticks(state, env.scoreboard.active_profile[state.class_id]));
    start = lcc_timer_model::tick_start(due_tick, env.engine_time);
    if (start < 0 || longint'(start) > release_ns - 64 ||
        longint'(start) < longint'(time_at[0])) begin
      fires_unplaced++;
      return;
    end
    began = cycle_at(longint'(start));
    delay = issued - began - (stalls_before[issued] - stalls_before[began]);
    due   = due_count.exists(int'(due_tick)) ? due_count[int'(due_tick)] : ACTIVE + QUIET;
    bound = fire_bound(due);
    fires_checked++;
    if (delay > TIMER_LATE_CYCLES)
      $display(
          "NOTE cycle %0d: conn %0d: probe of a fire issued %0d cycles after its due tick %0d began, %0d nodes due then",
          env.cycle,
          record.conn,
          delay,
          due_tick,
          due
      );
    if (delay > fire_worst) begin
      fire_worst = delay;
      fire_worst_bound = bound;
    end
    check(delay <= bound, $sformatf(
          "conn %0d: probe of a fire %0d cycles after its due tick %0d began, above %0d for %0d nodes due",
          record.conn,
          delay,
          due_tick,
          bound,
          due
          ));
  endfunction

  function bit in_measure(int cycle);
    return traffic && measure_start != 0 && cycle >= measure_start &&
        cycle < measure_start + run_cycles;
  endfunction

  function lcc_feedback make_ack(lcc_bank_ack ack);
    lcc_feedback feedback;
    if (ack.marked)
      feedback = env.make_feedback(
          ack.conn, ack.slot, FB_TYPE_ECN, ack.bytes, ack.packets, ack.packets, ack.echo
      );
    else
      feedback = env.make_feedback(
          ack.conn, ack.slot, FB_TYPE_ACK, ack.bytes, ack.packets, 0, ack.echo
      );
    return feedback;
  endfunction

  // An acknowledgement of no bytes with a recent echo fills the cycles that
  // no grant's acknowledgement takes. Some variants send these in runs on
  // connection 0.
  function lcc_feedback fill_ack();
    int conn;
    if (fill_left == 0) begin
      fill_left = $urandom_range(64, 8);
      fill_one  = $urandom_range(99) < one_conn_fill_percent;
    end
    fill_left--;
    conn = fill_one ? active_conns[0] : active_conns[$urandom_range(ACTIVE-1)];
    return env.make_feedback(
        conn,
        last_slot.exists(
            conn
        ) ? last_slot[conn] : 0,
        FB_TYPE_ACK,
        0,
        0,
        0,
        env.echo_for_rtt(
            $urandom_range(6000, 2000))
    );
  endfunction

  function void offer_requests();
    int first = (one_conn_fill_percent != 0) ? 1 : 0;
    while (env.request_queue.size() < REQUEST_DEPTH) begin
      int conn = active_conns[$urandom_range(ACTIVE-1, first)];
      void'(env.send_request(conn, $urandom_range(LENGTH_MAX, 64), CLASS_ID));
    end
  endfunction

  // nodes due in the tick that has just begun, by the model
  function void count_due(bit [19:0] tick_value);
    int total = 0;
    foreach (env.scoreboard.entries[conn]) begin
      lcc_conn_entry  item = env.scoreboard.entries[conn];
      lcc_timer_state timer;
      if (item.candidates.size() == 0) continue;
      timer = item.candidates[0].timer;
      for (int node = 0; node < 2; node++)
      if (timer.linked[node] && 20'(tick_value - timer.node_low[node]) <=
          20'(timer.node_high[node] - timer.node_low[node]))
        total++;
    end
    due_count[int'(tick_value)]  = total;
    tick_cycle[int'(tick_value)] = env.cycle;
  endfunction

  // maintenance bank cycles that may fall in the window, and the grant work
  // that the one-in-three rule then leaves
  function int required_ops(int first, int last);
    int fires = 0;
    int commands = 0;
    int scrubs = (last - first + 1) / SCRUB_INTERVAL / BANK_STRIDE + 2;
    int lost;
    foreach (tick_cycle[t])
    if (tick_cycle[t] <= last && tick_cycle[t] + fire_horizon(due_count[t]) >= first)
      fires += due_count[t];
    // and the command running now, if any
    commands = 1;
    foreach (command_first[i]) if (command_first[i] <= last && command_last[i] >= first) commands++;
    lost = LOST_PER_SCRUB * scrubs + LOST_PER_COMMAND * commands + LOST_PER_FIRE * fires;
    return (last - first + 1 - lost) / 3 - WINDOW_EDGE_OPS;
  endfunction

  function void close_window(int cycle);
    int required;
    if (window_clean) begin
      required = required_ops(window_start, cycle);
      windows_judged++;
      if (required > 0 && real'(window_ops) / real'(required) < window_worst_ratio) begin
        window_worst_ratio = real'(window_ops) / real'(required);
        window_worst_ops = window_ops;
        window_worst_required = required;
      end
      check(window_ops >= required, $sformatf(
            "cycles %0d to %0d: grant work of %0d arrival and release operations (%0d grants), the rule allows no fewer than %0d",
            window_start,
            cycle,
            window_ops,
            window_grants,
            required
            ));
    end else begin
      windows_skipped++;
    end
    window_start = cycle + 1;
    window_ops = 0;
    window_grants = 0;
    window_clean = 1;
  endfunction

  // output ready for 4,000 to 7,000 cycles, then held low for up to 100
  function void drive_stalls(int cycle);
    if (!stall_bursts || cycle < stall_change_cycle) return;
    if (env.ready_mode == READY_ALWAYS) begin
      env.ready_mode = READY_LOW;
      stall_change_cycle = cycle + $urandom_range(stall_longest, stall_longest / 6);
    end else begin
      env.ready_mode = READY_ALWAYS;
      stall_change_cycle = cycle + $urandom_range(7000, 4000);
    end
  endfunction

  virtual function void on_feedback(lcc_feedback feedback);
    if (in_measure(feedback.cycle)) feedback_total++;
    accept_of[int'(accepted[15:0])] = accepted;
    latency_handshake.push_back(feedback.cycle);
    latency_final.push_back(-1);
    latency_held_limit.push_back(held_limit(feedback.conn, feedback.cycle));
    latency_conn.push_back(feedback.conn);
    accepted++;
  endfunction

  virtual function void on_window_final(int cycle, bit [15:0] fb_sequence);
    if (accept_of.exists(int'(fb_sequence))) begin
      latency_final[accept_of[int'(fb_sequence)]] = cycle;
      accept_of.delete(int'(fb_sequence));
    end
  endfunction

  // A timeout operation that has waited 64 cycles holds its connection's
  // feedback until it issues, within the fire bound of its tick.
  function int held_limit(int conn, int cycle);
    lcc_conn_entry item = env.scoreboard.entry(conn);
    int limit = -1;
    foreach (item.candidates[i])
    for (int node = 0; node < 2; node++) begin
      lcc_timer_state timer = item.candidates[i].timer;
      int tick_value = int'(timer.node_low[node]);
      int due = due_count.exists(tick_value) ? due_count[tick_value] : ACTIVE + QUIET;
      if (timer.linked[node] && timer.open_cycle[node] >= 0 &&
          cycle - timer.open_cycle[node] >= HOLD_WAIT_CYCLES)
        limit = max_int(limit, timer.open_cycle[node] + fire_bound(due) + LATENCY_LIMIT);
    end
    return limit;
  endfunction

  function int max_int(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Every record's window is final within 12 cycles of its handshake,
  // except a record held behind a timeout operation and a record accepted
  // behind it while it is held, which may wait until 12 cycles after the
  // held record's final.
  function void check_latency();
    int behind_until = -1;
    int worst = 0;
    int held = 0;
    int behind = 0;
    foreach (latency_handshake[i]) begin
      int latency = latency_final[i] - latency_handshake[i];
      int limit = latency_handshake[i] + LATENCY_LIMIT;
      if (latency_final[i] < 0) continue;
      if (latency_held_limit[i] >= 0 && latency > LATENCY_LIMIT) begin
        limit = max_int(limit, latency_held_limit[i]);
        held++;
      end else if (latency_handshake[i] <= behind_until && latency > LATENCY_LIMIT) begin
        limit = max_int(limit, behind_until + LATENCY_LIMIT);
        behind++;
      end else if (latency > worst) begin
        worst = latency;
      end
      check(latency_final[i] <= limit, $sformatf(
            "feedback record %0d of conn %0d accepted in cycle %0d: window final %0d cycles later, limit %0d",
            i,
            latency_conn[i],
            latency_handshake[i],
            latency,
            limit - latency_handshake[i]
            ));
      if (latency_held_limit[i] >= 0 && latency > LATENCY_LIMIT)
        behind_until = max_int(behind_until, latency_final[i]);
    end
    $display(
        "contention: feedback latency at most %0d cycles, %0d records held behind a timeout operation, %0d accepted behind them",
        worst, held, behind);
  endfunction

  virtual function void on_cycle(int cycle);
    bit stalled;
    bit [19:0] now_tick;
    if (env.in_reset || first_cycle == 0) return;
    stalled = env.txgnt_vif.tvalid && !env.txgnt_vif.tready;
    if (env.txgnt_vif.tready !== 1'b1) last_stall_cycle = cycle;
    stalls_before.push_back(stall_total);
    if (stalled) stall_total++;
    time_at.push_back(env.engine_time);
    now_tick = lcc_timer_model::tick(env.engine_time);
    if (now_tick != current_tick) begin
      current_tick = now_tick;
      count_due(now_tick);
    end
    if (acks_due.exists(cycle)) begin
      foreach (acks_due[cycle][i]) acks_ready.push_back(acks_due[cycle][i]);
      acks_due.delete(cycle);
    end
    while (env.feedback_queue.size() < FEEDBACK_DEPTH) begin
      if (acks_ready.size() != 0) env.send_feedback(make_ack(acks_ready.pop_front()));
      else if (traffic) env.send_feedback(fill_ack());
      else break;
    end
    if (!traffic) return;
    offer_requests();
    drive_stalls(cycle);
    if (!in_measure(cycle)) return;
    if (cycle - last_stall_cycle < STALL_GUARD_CYCLES) window_clean = 0;
    if (env.request_queue.size() == 0 || !env.txreq_vif.tvalid) window_clean = 0;
    if (cycle - window_start + 1 == WINDOW_CYCLES) close_window(cycle);
  endfunction

  virtual task start();
    super.start();
    env.request_gap_percent = 0;
    env.feedback_gap_percent = 0;
    env.time_step_min = TIME_STEP_NS;
    env.time_step_max = TIME_STEP_NS;
  endtask

  task body();
    bit refused;
    profile = new();
    profile.cwnd_min = 131072;
    profile.cwnd_max = 1048576;
    profile.cwnd_init = 262144;
    profile.pace_min = 0;
    profile.pace_max = 0;
    profile.rtt_target = 6000;
    profile.pending_limit = 1024;
    profile.rto_multiple = 1;
    // the floor for the open connections at the test's engine time a cycle
    floor_ticks = ((ACTIVE + QUIET) * FIRE_SPACING_CYCLES * TIME_STEP_NS + TICK_NS - 1) / TICK_NS;
    profile.rto_min = 16'(floor_ticks);
    env.apply_profile(CLASS_ID, profile, refused);
    check(!refused, "apply refused");
    env.wait_apply_idle();
    for (int i = 0; i < ACTIVE; i++) active_conns.push_back(conn_of(i));
    for (int i = 0; i < QUIET; i++) begin
      quiet_conns.push_back(conn_of(ACTIVE + i));
      quiet_open[conn_of(ACTIVE+i)] = 0;
    end
    foreach (active_conns[i]) begin
      bit [31:0] status;
      timed_command(active_conns[i], CMD_OPEN, status);
    end
    command_worst = 0;
    first_cycle   = env.cycle;
    current_tick  = lcc_timer_model::tick(env.engine_time);
    count_due(current_tick);
    meter.reset();
    traffic = 1;
    commands_running = 1;
    fork
      command_loop();
    join_none
    env.wait_cycles(WARMUP_CYCLES);
    measure_start = env.cycle + 1;
    window_start = measure_start;
    window_clean = 1;
    window_ops = 0;
    window_grants = 0;
    env.wait_cycles(run_cycles);
    commands_running = 0;
    while (!commands_stopped) env.wait_cycles(1);
    traffic = 0;
    env.ready_mode = READY_ALWAYS;
    report();
  endtask

  function void report();
    $display("contention: RTO_MIN %0d ticks over %0d connections of bank 0", floor_ticks,
             ACTIVE + QUIET);
    $display(
        "contention: %0d cycles, %0d grants (%.3f a cycle), %0d feedback (%.3f a cycle), %0d output stall cycles",
        run_cycles, grants_total, real'(grants_total) / run_cycles, feedback_total,
        real'(feedback_total) / run_cycles, stall_total);
    $display(
        "contention: %0d windows of %0d cycles judged, %0d skipped, lowest grant work %0d against %0d allowed (%.2f times)",
        windows_judged, WINDOW_CYCLES, windows_skipped, window_worst_ops, window_worst_required,
        window_worst_ratio);
    $display("contention: %0d commands, slowest %0d cycles from CMD_CTRL to done (bound %0d)",
             commands_done, command_worst, COMMAND_START_CYCLES + COMMAND_RUN_CYCLES);
    $display(
        "contention: %0d fires placed by their probes, %0d not placed, latest %0d cycles after its due tick (bound there %0d)",
        fires_checked, fires_unplaced, fire_worst, fire_worst_bound);
    $display("contention: a probe left at most %0d cycles without a stall after its fire",
             probe_wait_worst);
    $display("contention: %0d grants left after the probe of a later fire of their connection",
             probes_overtaking);
  endfunction

  // Every request answered and every acknowledgement sent before the
  // READs and the counters.
  virtual task finish();
    int start;
    env.ready_mode = READY_ALWAYS;
    env.wait_answered();
    start = env.cycle;
    while ((acks_due.size() != 0 || acks_ready.size() != 0 || env.feedback_queue.size() != 0) &&
           env.cycle - start < 40000)
      env.wait_cycles(1);
    check(acks_due.size() == 0 && acks_ready.size() == 0, "acknowledgements still waiting");
    env.wait_inputs_sent();
    env.wait_cycles(40);
    for (int i = 0; i < ACTIVE; i += 8) env.check_connection(active_conns[i]);
    env.finish_checks();
    meter.latency.print();
    check(meter.latency.samples != 0, "no feedback event reached the store probe");
    check_latency();
    check(meter.unmatched == 0, $sformatf(
          "%0d store probe pulses matched no accepted feedback record", meter.unmatched));
    check(meter.waiting() == 0, $sformatf(
          "%0d valid feedback events never reached the store probe", meter.waiting()));
    check(windows_judged >= 4, $sformatf("only %0d grant windows judged", windows_judged));
    check(commands_done >= 20, $sformatf("only %0d commands ran", commands_done));
    check(fires_checked != 0, "no probe placed a fire");
  endtask
endclass

// The output held low for up to 100 cycles every 4,000 to 7,000 cycles.
// The scoreboard's fire window of 327 cycles allows one other maintenance
// operation ahead of a fire. After a stall the fires wait for output
// credits, and a release issued before a fire can then leave after that
// window. With about five fires due in a tick the fire bound is
// 48 + 6 * 4 + 93 * 6 = 630 cycles, so this test widens the window to that.
class test_bank_stalls extends lcc_contention_test;
  localparam int FIRE_WINDOW_EXTRA = 303;

  function new(lcc_env env);
    super.new(env);
    stall_bursts = 1;
    run_cycles   = 24000;
    void'($value$plusargs("stall_longest=%d", stall_longest));
    void'($value$plusargs("run_cycles=%d", run_cycles));
  endfunction

  virtual task start();
    super.start();
    env.scoreboard.timer_late_extra = FIRE_WINDOW_EXTRA;
  endtask
endclass

// Runs of 8 to 64 feedback records for connection 0 back to back. The
// connection takes no requests, since the scoreboard keeps a candidate
// state for each order of a release and the feedback records around it,
// and runs of them beside its releases grew past its limit.
class test_bank_one_conn extends lcc_contention_test;
  function new(lcc_env env);
    super.new(env);
    one_conn_fill_percent = 60;
    run_cycles = 30000;
  endfunction
endclass

function automatic lcc_base_test lcc_create_contention_test(string name, lcc_env env);
  case (name)
    "bank_contention": begin
      lcc_contention_test item = new(env);
      return item;
    end
    "bank_stalls": begin
      test_bank_stalls item = new(env);
      return item;
    end
    "bank_one_conn": begin
      test_bank_one_conn item = new(env);
      return item;
    end
    default: return null;
  endcase
endfunction
