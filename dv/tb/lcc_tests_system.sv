import lcc_tb_pkg::*;
import lcc_plant_pkg::*;

interface lcc_grant_probe_if;
  logic        rel_issue;
  logic [ 3:0] rel_waiting;
  logic [ 3:0] rel_can;
  logic        output_credit;
  logic        insert_credit;
  logic [ 3:0] fb_bank;
  logic [ 3:0] enq_bank;
  logic [ 3:0] cmd_bank;
  logic        rel_record;
  logic        rel_granted;
  logic        rel_parked;
  logic        calendar_ready;
  logic        release_ready;
  logic [31:0] calendar_nodes;
  logic [31:0] pool_free;
  logic        intake_blocked;
  logic        enq_issue;
  logic [ 3:0] enq_waiting;
  logic [ 3:0] enq_can;
  logic        arrival_credit;
  logic [ 3:0] rel_bank;
  logic        store_refused;
endinterface

typedef enum int {
  CAUSE_GRANTED,
  CAUSE_PARKED,
  CAUSE_REJECTED,
  CAUSE_BANK_FB,
  CAUSE_BANK_ENQ,
  CAUSE_BANK_CMD,
  CAUSE_OUTPUT_CREDIT,
  CAUSE_INSERT_CREDIT,
  CAUSE_HELD,
  CAUSE_REL_INPUT_FULL,
  CAUSE_CALENDAR_NOT_DUE,
  CAUSE_NOT_SCHEDULED,
  CAUSE_INTAKE_BACKPRESSURE,
  CAUSE_NO_REQUEST,
  CAUSE_OTHER,
  CAUSE_COUNT
} lcc_grant_cause_e;

typedef enum int {
  ARRIVAL_ISSUED,
  ARRIVAL_BANK_FB,
  ARRIVAL_BANK_REL,
  ARRIVAL_BANK_CMD,
  ARRIVAL_OUTPUT_CREDIT,
  ARRIVAL_INSERT_CREDIT,
  ARRIVAL_HELD,
  ARRIVAL_EMPTY,
  ARRIVAL_OTHER,
  ARRIVAL_COUNT
} lcc_arrival_cause_e;

// Sorts every cycle of the measured window by what the store's release
// issue did with it. A cycle whose release issued is counted when that
// release reaches its record stage, as a grant, a park or a reject. The
// arrival issue is sorted the same way, since every grant needs an arrival.
class lcc_grant_cause_meter extends lcc_observer;
  virtual lcc_grant_probe_if probe;
  lcc_env                    env;
  int                        window_first;
  int                        window_last;
  longint unsigned           causes                [  CAUSE_COUNT];
  bit                        issued_in_window      [            $];
  bit                        calendar_ready_before;
  bit                        release_ready_before;
  longint unsigned           pool_used_sum;
  longint unsigned           calendar_nodes_sum;
  longint unsigned           intake_blocked_cycles;
  longint unsigned           store_refused_cycles;
  longint unsigned           arrivals              [ARRIVAL_COUNT];
  longint unsigned           window_cycles;

  function new(lcc_env env, virtual lcc_grant_probe_if probe);
    this.env = env;
    this.probe = probe;
    window_first = 0;
    window_last = -1;
  endfunction

  function bit in_window(int cycle);
    return cycle >= window_first && cycle <= window_last;
  endfunction

  function lcc_grant_cause_e idle_cause();
    bit [3:0] blocked = probe.rel_can;
    if (blocked != 0) begin
      if ((blocked & probe.fb_bank) != 0) return CAUSE_BANK_FB;
      if ((blocked & probe.enq_bank) != 0) return CAUSE_BANK_ENQ;
      if ((blocked & probe.cmd_bank) != 0) return CAUSE_BANK_CMD;
      return CAUSE_OTHER;
    end
    if (probe.rel_waiting != 0) begin
      if (!probe.output_credit) return CAUSE_OUTPUT_CREDIT;
      if (!probe.insert_credit) return CAUSE_INSERT_CREDIT;
      return CAUSE_HELD;
    end
    if (calendar_ready_before) return release_ready_before ? CAUSE_OTHER : CAUSE_REL_INPUT_FULL;
    if (probe.calendar_nodes != 0) return CAUSE_CALENDAR_NOT_DUE;
    if (probe.pool_free != NUM_REQ) return CAUSE_NOT_SCHEDULED;
    if (probe.intake_blocked) return CAUSE_INTAKE_BACKPRESSURE;
    return CAUSE_NO_REQUEST;
  endfunction

  function lcc_arrival_cause_e arrival_cause();
    bit [3:0] blocked = probe.enq_can;
    if (probe.enq_issue) return ARRIVAL_ISSUED;
    if (blocked != 0) begin
      if ((blocked & probe.fb_bank) != 0) return ARRIVAL_BANK_FB;
      if ((blocked & probe.rel_bank) != 0) return ARRIVAL_BANK_REL;
      if ((blocked & probe.cmd_bank) != 0) return ARRIVAL_BANK_CMD;
      return ARRIVAL_OTHER;
    end
    if (probe.enq_waiting != 0) begin
      if (!probe.arrival_credit) return ARRIVAL_OUTPUT_CREDIT;
      if (!probe.insert_credit) return ARRIVAL_INSERT_CREDIT;
      return ARRIVAL_HELD;
    end
    return ARRIVAL_EMPTY;
  endfunction

  virtual function void on_cycle(int cycle);
    if (env.in_reset) begin
      issued_in_window.delete();
      return;
    end
    if (probe.rel_record && issued_in_window.size() != 0) begin
      if (issued_in_window.pop_front()) begin
        if (probe.rel_granted) causes[CAUSE_GRANTED]++;
        else if (probe.rel_parked) causes[CAUSE_PARKED]++;
        else causes[CAUSE_REJECTED]++;
      end
    end
    if (probe.rel_issue) issued_in_window.push_back(in_window(cycle));
    if (in_window(cycle)) begin
      window_cycles++;
      if (!probe.rel_issue) causes[idle_cause()]++;
      pool_used_sum += NUM_REQ - probe.pool_free;
      calendar_nodes_sum += probe.calendar_nodes;
      if (probe.intake_blocked) intake_blocked_cycles++;
      if (probe.store_refused) store_refused_cycles++;
      arrivals[arrival_cause()]++;
    end
    calendar_ready_before = probe.calendar_ready;
    release_ready_before  = probe.release_ready;
  endfunction

  function string label(lcc_grant_cause_e cause);
    case (cause)
      CAUSE_GRANTED: return "release issued and granted";
      CAUSE_PARKED: return "release issued, parked on its window";
      CAUSE_REJECTED: return "release issued, rejected or stale";
      CAUSE_BANK_FB: return "release ready, bank taken by feedback";
      CAUSE_BANK_ENQ: return "release ready, bank taken by arrival";
      CAUSE_BANK_CMD: return "release ready, bank taken by command";
      CAUSE_OUTPUT_CREDIT: return "release waiting, no output credit";
      CAUSE_INSERT_CREDIT: return "release waiting, no insert credit";
      CAUSE_HELD: return "release waiting, held behind its connection";
      CAUSE_REL_INPUT_FULL: return "calendar ready, a release bank queue full";
      CAUSE_CALENDAR_NOT_DUE: return "no ready node, calendar nodes not yet due";
      CAUSE_NOT_SCHEDULED: return "no node in the calendar, requests in the pool";
      CAUSE_INTAKE_BACKPRESSURE: return "no pending request, intake backpressure";
      CAUSE_NO_REQUEST: return "no pending request, none offered";
      default: return "other";
    endcase
  endfunction

  function string arrival_label(lcc_arrival_cause_e cause);
    case (cause)
      ARRIVAL_ISSUED: return "arrival issued";
      ARRIVAL_BANK_FB: return "arrival ready, bank taken by feedback";
      ARRIVAL_BANK_REL: return "arrival ready, bank taken by release";
      ARRIVAL_BANK_CMD: return "arrival ready, bank taken by command";
      ARRIVAL_OUTPUT_CREDIT: return "arrival waiting, no output credit";
      ARRIVAL_INSERT_CREDIT: return "arrival waiting, no insert credit";
      ARRIVAL_HELD: return "arrival waiting, held behind its connection";
      ARRIVAL_EMPTY: return "no arrival waiting in the store";
      default: return "other";
    endcase
  endfunction

  function void print();
    longint unsigned total = 0;
    $display("grant causes over %0d measured cycles:", window_cycles);
    for (int cause = 0; cause < CAUSE_COUNT; cause++) begin
      total += causes[cause];
      $display("  %-48s %8d  %6.2f%%", label(lcc_grant_cause_e'(cause)), causes[cause],
               100.0 * real'(causes[cause]) / real'(window_cycles));
    end
    $display("  %-48s %8d", "total", total);
    $display(
        "grant causes: pool %.1f of %0d nodes in use, %.1f nodes in the calendar, intake blocked in %0d cycles",
        real'(pool_used_sum) / real'(window_cycles), NUM_REQ,
        real'(calendar_nodes_sum) / real'(window_cycles), intake_blocked_cycles);
    $display("arrival causes over %0d measured cycles:", window_cycles);
    for (int cause = 0; cause < ARRIVAL_COUNT; cause++) begin
      $display("  %-48s %8d  %6.2f%%", arrival_label(lcc_arrival_cause_e'(cause)), arrivals[cause],
               100.0 * real'(arrivals[cause]) / real'(window_cycles));
    end
    $display("arrival causes: the store refused an arrival in %0d cycles", store_refused_cycles);
  endfunction
endclass

// System tests. The plant closes the loop from grants to feedback, or, in
// the open-loop measurements, every grant is acknowledged after a fixed
// delay. The scoreboard checks every answer in every test.

typedef struct {
  longint unsigned due;
  int              conn;
  int              slot;
  int              length;
  bit [31:0]       echo;
  int unsigned     order;
} lcc_open_ack;

class lcc_system_test extends lcc_base_test;
  lcc_plant                         plant;
  lcc_malformer                     malformer;
  lcc_transport                     transport;
  int                               malformed_reasons   [$];
  int                               malformed_percent;
  int                               bad_request_percent;
  int                               request_depth;
  int                               feedback_depth;
  bit                               traffic;
  bit                               closed_loop;
  int                               open_conns          [$];
  int                               class_of[int];
  int                               bad_unanswered[int];
  longint unsigned                  acks_sent[int];

  // open-loop acknowledgement of every grant after a fixed delay
  lcc_open_ack                      open_acks           [$];
  longint unsigned                  ack_delay_ns;
  bit                               harmless_fill;

  // counts over the measured window
  int                               window_first;
  int                               window_last;
  longint unsigned                  window_grants;
  longint unsigned                  window_feedback;
  longint unsigned                  window_requests;
  longint unsigned                  window_rejects;
  longint unsigned                  window_probes;

  // set by the harness before the test is built
  static virtual lcc_grant_probe_if grant_probe;

  function new(lcc_env env);
    super.new(env);
    plant = new();
    malformer = new();
    transport = new();
    malformed_percent = 0;
    bad_request_percent = 0;
    request_depth = 2;
    feedback_depth = 2;
    traffic = 0;
    closed_loop = 1;
    ack_delay_ns = 3000;
    harmless_fill = 0;
    window_first = 0;
    window_last = -1;
  endfunction

  function bit in_window(int cycle);
    return cycle >= window_first && cycle <= window_last;
  endfunction

  task apply_checked(int class_id, lcc_profile profile);
    bit refused;
    env.wait_apply_idle();
    env.apply_profile(class_id, profile, refused);
    check(!refused, $sformatf("apply of class %0d refused", class_id));
    env.wait_apply_idle();
  endtask

  task open_checked(int conn, int class_id);
    bit refused;
    env.open_connection(conn, class_id, refused);
    check(!refused, $sformatf("open of conn %0d refused", conn));
    if (!refused) begin
      plant.generation_step(conn);
      open_conns.push_back(conn);
      class_of[conn] = class_id;
    end
  endtask

  task close_checked(int conn);
    bit refused;
    env.close_connection(conn, refused);
    check(!refused, $sformatf("close of conn %0d refused", conn));
    if (!refused) plant.generation_step(conn);
  endtask

  // one feedback record into the input queue, malformed at the set rate
  function void offer_feedback(lcc_feedback feedback);
    int reason;
    if (malformed_reasons.size() != 0 && $urandom_range(99) < malformed_percent) begin
      reason = malformed_reasons[$urandom_range(malformed_reasons.size()-1)];
      // an outlier needs a minimum below a sixteenth of the horizon first
      if (reason == COUNT_RTT_OUTLIER && acks_sent[feedback.conn] < 8) reason = COUNT_FB_TYPE;
      if (malformer.drops_event(reason)) begin
        env.send_feedback(malformer.corrupt(reason, feedback, env.engine_time));
      end else begin
        feedback = malformer.corrupt(reason, feedback, env.engine_time);
      end
    end
    acks_sent[feedback.conn]++;
    env.send_feedback(feedback);
  endfunction

  // an ACK that passes validation and changes no byte count
  function lcc_feedback harmless_ack(int conn);
    return plant.make(13'(conn), $urandom_range(NUM_PATHS - 1), FB_TYPE_ACK, 0, 0, 0,
                      32'(env.engine_time - 3000));
  endfunction

  virtual function void open_loop_feedback();
    while (env.feedback_queue.size() < feedback_depth) begin
      if (open_acks.size() != 0 && open_acks[0].due <= env.engine_time) begin
        lcc_open_ack ack = open_acks.pop_front();
        offer_feedback(plant.make(13'(ack.conn), ack.slot, FB_TYPE_ACK, ack.length, 1, 0, ack.echo
                       ));
      end else if (harmless_fill) begin
        offer_feedback(harmless_ack(open_conns[$urandom_range(open_conns.size()-1)]));
      end else begin
        break;
      end
    end
  endfunction

  virtual function int oversize_conn();
    return -1;
  endfunction

  virtual function void queue_ack(lcc_open_ack ack);
    open_acks.push_back(ack);
  endfunction

  virtual function int acks_waiting();
    return open_acks.size();
  endfunction

  // requests that fail intake or the queue checks, each reason in turn
  function void bad_request();
    int conn = open_conns[$urandom_range(open_conns.size()-1)];
    case ($urandom_range(
        4
    ))
      0: begin
        if (NUM_CONN < (1 << CONN_FIELD_WIDTH)) begin
          conn = $urandom_range((1 << CONN_FIELD_WIDTH) - 1, NUM_CONN);
          void'(env.send_request(conn, $urandom_range(LENGTH_MAX, 1), 0));
        end else begin
          void'(env.send_request(conn, 0, class_of[conn]));
        end
      end
      1:
      void'(env.send_request(
          conn, $urandom_range(1) ? 0 : $urandom_range(16383, LENGTH_MAX + 1), class_of[conn]
      ));
      2: begin
        conn = malformer.closed_conn;
        void'(env.send_request(conn, $urandom_range(LENGTH_MAX, 1), 0));
      end
      3: void'(env.send_request(conn, $urandom_range(LENGTH_MAX, 1), (class_of[conn] + 1) % 8));
      default: begin
        // only a class whose CWND_MIN is below the largest length can see it
        conn = oversize_conn();
        if (conn < 0) return;
        void'(env.send_request(conn, LENGTH_MAX, class_of[conn]));
      end
    endcase
    bad_unanswered[conn]++;
  endfunction

  function void offer_requests();
    int conn;
    int length;
    int class_id;
    while (env.request_queue.size() < request_depth) begin
      if (bad_request_percent != 0 && $urandom_range(99) < bad_request_percent) begin
        bad_request();
        continue;
      end
      if (!transport.next(conn, length, class_id)) break;
      void'(env.send_request(conn, length, class_id));
    end
  endfunction

  virtual function void on_cycle(int cycle);
    lcc_feedback ready[$];
    if (env.in_reset) return;
    if (closed_loop) begin
      plant.collect(env.engine_time, ready);
      foreach (ready[i]) offer_feedback(ready[i]);
    end else if (traffic || acks_waiting() != 0) begin
      open_loop_feedback();
    end
    if (traffic) offer_requests();
  endfunction

  virtual function void on_output(lcc_output_record record);
    if (in_window(record.cycle)) begin
      if (record.kind == KIND_GRANT) window_grants++;
      else if (record.kind == KIND_PROBE) window_probes++;
      else window_rejects++;
    end
    // a probe answers no request
    if (record.kind == KIND_PROBE) begin
      if (closed_loop) plant.take_grant(record);
      return;
    end
    if (record.kind == KIND_GRANT) begin
      if (closed_loop) begin
        plant.take_grant(record);
      end else begin
        lcc_open_ack ack;
        longint unsigned release_ns;
        int epoch;
        if (!decode_entropy(record.conn, record.entropy, ack.slot, epoch))
          error($sformatf("grant entropy %h is not one of conn %0d's", record.entropy, record.conn
                ));
        ack.conn = record.conn;
        ack.length = record.length;
        release_ns = full_release_time(record.release_time, record.engine_time);
        ack.echo = release_ns[31:0];
        ack.due = max_u64(release_ns, record.engine_time) + ack_delay_ns;
        queue_ack(ack);
      end
    end
    if (record.kind == KIND_REJECT && record.reason <= REJECT_OVERSIZE && bad_unanswered.exists(
            record.conn
        ) && bad_unanswered[record.conn] > 0)
      bad_unanswered[record.conn]--;
    else transport.answered(record.conn);
  endfunction

  virtual function void on_feedback(lcc_feedback feedback);
    if (in_window(feedback.cycle)) window_feedback++;
  endfunction

  virtual function void on_request(lcc_request request);
    if (in_window(request.cycle)) window_requests++;
  endfunction

  // Stops new requests and lets the plant return feedback until every
  // request is answered.
  task drain(int limit = 100000);
    int start = env.cycle;
    transport.stop();
    bad_request_percent = 0;
    while (env.cycle - start < limit &&
           (env.scoreboard.outstanding() != 0 || env.request_queue.size() != 0 ||
            env.feedback_queue.size() != 0 || plant.pending.size() != 0 || acks_waiting() != 0))
      env.wait_cycles(1);
    traffic = 0;
    check(env.cycle - start < limit, $sformatf(
          "traffic not drained in %0d cycles: %0d requests unanswered, %0d feedback in the plant",
          limit,
          env.scoreboard.outstanding(),
          plant.pending.size()
          ));
  endtask

  function void report_window(string title);
    int cycles = window_last - window_first + 1;
    $display(
        "%s: %0d cycles, %0d grants (%.4f a cycle), %0d feedback (%.4f a cycle), %0d requests, %0d rejects, %0d probes",
        title, cycles, window_grants, real'(window_grants) / real'(cycles), window_feedback,
        real'(window_feedback) / real'(cycles), window_requests, window_rejects, window_probes);
  endfunction
endclass

// Grants and feedback events a cycle at full offered load on both streams,
// and the latency of every feedback event to its final window. The class
// pins the window and the pace, so that only the engine limits the grants.
class test_system_throughput extends lcc_system_test;
  localparam int MEASURE_CYCLES = 200000;
  localparam int SAME_CONN_PERCENT = 10;
  localparam int ACK_PACKETS_MAX = 32;
  localparam bit [21:0] WINDOW = 22'd1048576;
  // An acknowledgement sent this long after it fell due means the feedback
  // stream no longer keeps pace with the grants.
  localparam longint unsigned ACK_LAG_LIMIT_NS = 1000;
  // An acknowledgement more than this late is sent as one record, never
  // split. A receiver that falls behind coalesces its acknowledgements, and
  // a split pair would cost the port a record it cannot spare.
  localparam longint unsigned SPLIT_LAG_LIMIT_NS = 500;
  lcc_latency_meter meter;
  lcc_grant_cause_meter causes;
  int connections;
  int warmup_cycles;
  int last_request_conn;
  int split_percent;
  // The skew test offers every split and more acknowledging records than
  // the port takes, so its acknowledgements fall behind by design, and
  // their lag is reported, not bounded.
  bit split_when_late;
  lcc_open_ack acks_of[int][$];
  lcc_open_ack due_order[$];
  int unsigned next_sequence;
  int waiting_acks;
  longint unsigned ack_lag_max_ns;
  int previous_fb_conn;
  bit previous_fb_acked;
  longint unsigned window_granted_bytes;
  longint unsigned window_acked_bytes;
  longint unsigned window_ack_records;
  longint unsigned window_same_conn_acks;
  longint unsigned window_splits;
  longint unsigned window_splits_refused;

  function new(lcc_env env);
    super.new(env);
    meter = new();
    env.add_observer(meter);
    causes = new(env, grant_probe);
    env.add_observer(causes);
    connections = NUM_CONN / 2;
    warmup_cycles = 2000;
    closed_loop = 0;
    harmless_fill = 1;
    request_depth = 4;
    feedback_depth = 4;
    // a split record pair makes one record in ten repeat its connection
    split_percent = 100 * SAME_CONN_PERCENT / (100 - SAME_CONN_PERCENT);
    split_when_late = 0;
    previous_fb_conn = -1;
  endfunction

  virtual function void queue_ack(lcc_open_ack ack);
    ack.order = next_sequence++;
    acks_of[ack.conn].push_back(ack);
    due_order.push_back(ack);
    waiting_acks++;
  endfunction

  virtual function int acks_waiting();
    return waiting_acks;
  endfunction

  // an entry of due_order already acknowledged with an older one of its connection
  function bit acknowledged(lcc_open_ack ack);
    return acks_of[ack.conn].size() == 0 || acks_of[ack.conn][0].order > ack.order;
  endfunction

  // whether a due grant joins the record of an older due grant
  virtual function bit joins(lcc_open_ack older, lcc_open_ack newer);
    return 1;
  endfunction

  // One record acknowledges the due grants of the connection in order, up to
  // ACK_PACKETS_MAX packets and while each joins the one before. Some
  // records are split in two back to back, unless the acknowledgement is
  // late.
  function void acknowledge(int conn);
    lcc_open_ack newest;
    int bytes = 0;
    int packets = 0;
    longint unsigned lag_ns = env.engine_time - acks_of[conn][0].due;
    bit split;
    while (acks_of[conn].size() != 0 && acks_of[conn][0].due <= env.engine_time &&
           packets < ACK_PACKETS_MAX) begin
      if (packets != 0 && !joins(newest, acks_of[conn][0])) break;
      newest = acks_of[conn].pop_front();
      if (in_window(env.cycle) && env.engine_time - newest.due > ack_lag_max_ns)
        ack_lag_max_ns = env.engine_time - newest.due;
      bytes += newest.length;
      packets++;
      waiting_acks--;
    end
    split = $urandom_range(99) < split_percent;
    if (split && in_window(env.cycle)) begin
      if (lag_ns > SPLIT_LAG_LIMIT_NS && !split_when_late) window_splits_refused++;
      else window_splits++;
    end
    if (split && (lag_ns <= SPLIT_LAG_LIMIT_NS || split_when_late)) begin
      int first_bytes = bytes / 2;
      int first_packets = packets / 2;
      offer_feedback(plant.make(
                     13'(conn), newest.slot, FB_TYPE_ACK, first_bytes, first_packets, 0, newest.echo
                     ));
      offer_feedback(plant.make(
                     13'(conn),
                     newest.slot,
                     FB_TYPE_ACK,
                     bytes - first_bytes,
                     packets - first_packets,
                     0,
                     newest.echo
                     ));
    end else begin
      offer_feedback(plant.make(13'(conn), newest.slot, FB_TYPE_ACK, bytes, packets, 0, newest.echo
                     ));
    end
  endfunction

  virtual function void open_loop_feedback();
    while (env.feedback_queue.size() < feedback_depth) begin
      while (due_order.size() != 0 && acknowledged(due_order[0])) void'(due_order.pop_front());
      if (due_order.size() != 0 && due_order[0].due <= env.engine_time) begin
        acknowledge(due_order[0].conn);
      end else if (harmless_fill) begin
        offer_feedback(harmless_ack(open_conns[$urandom_range(open_conns.size()-1)]));
      end else begin
        break;
      end
    end
  endfunction

  virtual function void on_cycle(int cycle);
    super.on_cycle(cycle);
    if (env.in_reset || !traffic) return;
    while (env.request_queue.size() < request_depth) begin
      int conn;
      if ($urandom_range(99) < SAME_CONN_PERCENT) conn = last_request_conn;
      else conn = open_conns[$urandom_range(connections-1)];
      void'(env.send_request(conn, $urandom_range(LENGTH_MAX, 64), 0));
      last_request_conn = conn;
    end
  endfunction

  virtual function void on_output(lcc_output_record record);
    super.on_output(record);
    if (in_window(record.cycle) && record.kind == KIND_GRANT) window_granted_bytes += record.length;
  endfunction

  virtual function void on_feedback(lcc_feedback feedback);
    super.on_feedback(feedback);
    if (in_window(feedback.cycle) && feedback.acked_bytes != 0) begin
      window_ack_records++;
      window_acked_bytes += feedback.acked_bytes;
      if (previous_fb_acked && feedback.conn == previous_fb_conn) window_same_conn_acks++;
    end
    previous_fb_conn  = feedback.conn;
    previous_fb_acked = feedback.acked_bytes != 0;
  endfunction

  // a variant's changes to the class profile before it is applied
  virtual function void shape_profile(lcc_profile profile);
  endfunction

  // the connection opened in the given place of the open order
  virtual function int opened_conn(int index);
    return index;
  endfunction

  task body();
    lcc_profile profile = new();
    profile.cwnd_min  = WINDOW;
    profile.cwnd_max  = WINDOW;
    profile.cwnd_init = WINDOW;
    profile.pace_min  = 0;
    profile.pace_max  = 0;
    shape_profile(profile);
    apply_checked(0, profile);
    for (int index = 0; index < connections; index++) open_checked(opened_conn(index), 0);
    last_request_conn = 0;
    meter.reset();
    traffic = 1;
    env.wait_cycles(warmup_cycles);
    window_first = env.cycle + 1;
    window_last = window_first + MEASURE_CYCLES - 1;
    causes.window_first = window_first;
    causes.window_last = window_last;
    env.wait_cycles(MEASURE_CYCLES);
    traffic = 0;
    harmless_fill = 0;
    drain();
    env.wait_cycles(100);
    report_window("throughput");
    $display(
        "throughput: %0d of %0d granted bytes acknowledged in the window, %0d acknowledging records, %0d of them back to back on one connection (%.1f%%), acknowledgements at most %0d ns late",
        window_acked_bytes, window_granted_bytes, window_ack_records, window_same_conn_acks,
        100.0 * real'(window_same_conn_acks) / real'(window_ack_records), ack_lag_max_ns);
    $display(
        "throughput: %0d acknowledgements split in two, %0d more drawn for a split and sent whole because they were more than %0d ns late",
        window_splits, window_splits_refused, SPLIT_LAG_LIMIT_NS);
    causes.print();
    meter.latency.print();
    check(real'(window_grants) / MEASURE_CYCLES >= 0.95, $sformatf(
          "%0d grants in %0d cycles, below 0.95 a cycle", window_grants, MEASURE_CYCLES));
    check(real'(window_feedback) / MEASURE_CYCLES >= 0.95, $sformatf(
          "%0d feedback events in %0d cycles, below 0.95 a cycle", window_feedback, MEASURE_CYCLES
          ));
    if (!split_when_late)
      check(ack_lag_max_ns <= ACK_LAG_LIMIT_NS, $sformatf(
            "an acknowledgement went out %0d ns after it fell due, the feedback stream fell behind",
            ack_lag_max_ns
            ));
    check(meter.latency.samples != 0, "no feedback event reached the store probe");
    check(meter.latency.maximum <= 12, $sformatf(
          "feedback latency reaches %0d cycles, above 12", meter.latency.maximum));
    check(meter.unmatched == 0, $sformatf(
          "%0d store probe pulses matched no accepted feedback record", meter.unmatched));
    check(meter.waiting() == 0, $sformatf(
          "%0d valid feedback events never reached the store probe", meter.waiting()));
  endtask
endclass

// The throughput measurement with the timer of every open connection at
// the RTO_MIN floor for their number. The floor is taken with the 2.5 ns
// of engine time a cycle that this harness runs, so the fires come at the
// specified largest rate of one in 32 cycles.
class test_system_throughput_timers extends test_system_throughput;
  localparam int SAMPLES = 16;
  localparam int FIRE_SPACING_CYCLES = 32;
  int floor_ticks;
  bit [19:0] open_due[int];
  longint unsigned opened_at;

  function new(lcc_env env);
    super.new(env);
  endfunction

  virtual function void shape_profile(lcc_profile profile);
    floor_ticks = (connections * FIRE_SPACING_CYCLES * 25 + 10 * TICK_NS - 1) / (10 * TICK_NS);
    profile.rto_min = 16'(floor_ticks);
  endfunction

  task body();
    longint unsigned period_ns;
    opened_at = env.engine_time;
    super.body();
    period_ns = longint'(floor_ticks) * TICK_NS;
    $display("throughput: RTO_MIN %0d ticks over %0d connections, one fire in %.1f cycles",
             floor_ticks, connections, real'(period_ns) / (2.5 * connections));
    check(TIMERS_EN, "this build has no timeout tracker, so no timer fired");
    if (!TIMERS_EN) return;
    // sampled timers kept firing at their period through the run
    for (int i = 0; i < SAMPLES; i++) begin
      int conn = open_conns[i*(connections/SAMPLES)];
      lcc_conn_record record;
      longint unsigned advanced;
      env.read_connection(conn, record);
      env.scoreboard.compare_record(conn, record, env.engine_time);
      advanced = longint'(20'(record.due() - open_due[conn])) * TICK_NS;
      check(advanced + 2 * period_ns >= env.engine_time - opened_at, $sformatf(
            "conn %0d: due moved %0d ns in a run of %0d ns with a period of %0d ns",
            conn,
            advanced,
            env.engine_time - opened_at,
            period_ns
            ));
    end
  endtask

  virtual function void on_cycle(int cycle);
    super.on_cycle(cycle);
    if (open_due.size() == 0 && open_conns.size() == connections)
      foreach (open_conns[i]) begin
        lcc_conn_entry item = env.scoreboard.entry(open_conns[i]);
        open_due[open_conns[i]] = item.candidates[0].timer.due_low;
      end
  endfunction
endclass

// The measurement with every timer at the floor and the open connections
// crowded onto two store banks. Banks 0 and 2 open every connection they
// hold, and banks 1 and 3 an even spread of 21 for every 29 of those, so
// that banks 0 and 2 each carry 29% of the requests and the feedback.
class test_system_throughput_banks extends test_system_throughput_timers;
  localparam int BANKS = 4;
  localparam int BANK_CONNS = NUM_CONN / BANKS;
  localparam int LIGHT_BANK_CONNS = BANK_CONNS * 21 / 29;
  int chosen[$];
  longint unsigned window_fb_idle;
  longint unsigned window_fb_refused;

  function new(lcc_env env);
    super.new(env);
    warmup_cycles = 10000;
    for (int conn = 0; conn < NUM_CONN; conn++) begin
      int rank = conn / BANKS;
      if (conn % 2 == 0 || (rank + 1) * LIGHT_BANK_CONNS / BANK_CONNS !=
          rank * LIGHT_BANK_CONNS / BANK_CONNS)
        chosen.push_back(conn);
    end
    connections = chosen.size();
  endfunction

  virtual function int opened_conn(int index);
    return chosen[index];
  endfunction

  virtual function void on_cycle(int cycle);
    super.on_cycle(cycle);
    if (!in_window(cycle)) return;
    if (!env.fb_vif.tvalid) window_fb_idle++;
    else if (!env.fb_vif.tready) window_fb_refused++;
  endfunction

  task body();
    int per_bank[BANKS] = '{default: 0};
    super.body();
    foreach (open_conns[i]) per_bank[open_conns[i]%BANKS]++;
    $display("throughput: open connections by bank %0d, %0d, %0d and %0d", per_bank[0],
             per_bank[1], per_bank[2], per_bank[3]);
    $display(
        "throughput: s_axis_fb_tvalid low in %0d and s_axis_fb_tready low in %0d of %0d cycles",
        window_fb_idle, window_fb_refused, MEASURE_CYCLES);
    // an idle source would measure the test, not the port
    check(window_fb_idle == 0, $sformatf(
          "s_axis_fb_tvalid low in %0d measured cycles", window_fb_idle));
  endtask
endclass

// The bank measurement on 256 open connections, 75, 54, 74 and 53 of them
// on banks 0 to 3, with RTO_MIN at 20 ticks for one fire in 32 cycles.
// About one random draw of 256 connections in a hundred is this uneven.
// Connection 80 * j + 12 + b is the j-th one opened on bank b, so the set
// needs NUM_CONN above 5,934. The plusarg +open_by_bank=a,b,c,d opens other
// counts on banks 0 to 3. RTO_MIN stays at 20 ticks, so counts that do not
// add up to 256 change the fire rate.
class test_system_throughput_skew extends test_system_throughput_banks;
  localparam int RTO_MIN_TICKS = 20;
  localparam int BANK_STRIDE = 80;
  localparam int BANK_OFFSET = 12;
  int open_by_bank[BANKS] = '{75, 54, 74, 53};
  bit open_by_bank_valid = 1;

  function new(lcc_env env);
    string counts;
    int most = 0;
    super.new(env);
    if ($value$plusargs("open_by_bank=%s", counts))
      open_by_bank_valid = $sscanf(
          counts, "%d,%d,%d,%d", open_by_bank[0], open_by_bank[1], open_by_bank[2], open_by_bank[3]
      ) == BANKS;
    foreach (open_by_bank[bank]) begin
      if (open_by_bank[bank] < 0) open_by_bank_valid = 0;
      if (open_by_bank[bank] > most) most = open_by_bank[bank];
    end
    chosen.delete();
    for (int j = 0; j < most; j++)
      for (int bank = 0; bank < BANKS; bank++)
        if (j < open_by_bank[bank]) chosen.push_back(BANK_STRIDE * j + BANK_OFFSET + bank);
    connections = chosen.size();
    split_when_late = 1;
  endfunction

  virtual function void shape_profile(lcc_profile profile);
    floor_ticks = RTO_MIN_TICKS;
    profile.rto_min = 16'(RTO_MIN_TICKS);
    profile.rto_multiple = 4'd4;
    profile.backoff_max = 3'd6;
    profile.rto_max = 16'd65535;
  endfunction

  // one record for the due grants of one connection and slot
  virtual function bit joins(lcc_open_ack older, lcc_open_ack newer);
    return newer.slot == older.slot;
  endfunction

  task body();
    if (!open_by_bank_valid || chosen.size() == 0) begin
      error("+open_by_bank takes four counts of zero or more, not all zero, as in 75,54,74,53");
      return;
    end
    if (chosen[$] >= NUM_CONN) begin
      error($sformatf("connection %0d of the set is beyond NUM_CONN %0d", chosen[$], NUM_CONN));
      return;
    end
    super.body();
  endtask
endclass

// Pacing accuracy of backlogged connections at 80% grant load.
class test_system_pacing extends lcc_system_test;
  localparam int CONNECTIONS = 64;
  localparam int LENGTH = 4096;
  localparam int WARMUP_CYCLES = 5000;
  localparam int MEASURE_CYCLES = 60000;
  localparam int PACE = 3200;
  localparam int TOLERANCE_NS = 32;
  lcc_histogram    error_ns;
  lcc_histogram    field_ns;
  lcc_histogram    handshake_ns;
  longint unsigned scheduled[int];
  longint unsigned arrivals[int]  [$];
  longint unsigned model_disagree;
  longint unsigned late_requests;
  longint unsigned early_grants;
  longint unsigned field_differs;

  function new(lcc_env env);
    super.new(env);
    error_ns = new("paced release error, ns after the scheduled time");
    field_ns = new("release field, ns after the scheduled time");
    handshake_ns = new("grant handshake, ns after the scheduled time");
    closed_loop = 0;
    ack_delay_ns = 3000;
    feedback_depth = 2;
    request_depth = 2;
    transport.unanswered_limit = 8;
    transport.length_min = LENGTH;
    transport.length_max = LENGTH;
  endfunction

  virtual function void on_request(lcc_request request);
    super.on_request(request);
    arrivals[request.conn].push_back(request.engine_time);
  endfunction

  // The scheduled time of a connection's next grant is the model's
  // next_release after its last grant. A grant counts as paced when its
  // request was queued at least the decision latency before that time.
  virtual function void on_output(lcc_output_record record);
    longint unsigned release_ns;
    longint unsigned arrival;
    lcc_conn_entry item;
    bit [31:0] model_next;
    super.on_output(record);
    if (arrivals[record.conn].size() != 0) arrival = arrivals[record.conn].pop_front();
    if (record.kind != KIND_GRANT) return;
    release_ns = full_release_time(record.release_time, record.engine_time);
    if (in_window(record.cycle) && scheduled.exists(record.conn)) begin
      if (arrival + DECISION_LATENCY_NS <= scheduled[record.conn]) begin
        longint unsigned effective = max_u64(release_ns, record.engine_time);
        field_ns.add(int'(longint'(release_ns) - longint'(scheduled[record.conn])));
        if (release_ns != scheduled[record.conn]) begin
          field_differs++;
          if (field_differs <= 3)
            $display(
                "pacing: conn %0d next_release %0d, request at %0d, release field %0d, handshake at %0d",
                record.conn,
                scheduled[record.conn],
                arrival,
                release_ns,
                record.engine_time
            );
        end
        handshake_ns.add(int'(longint'(record.engine_time) - longint'(scheduled[record.conn])));
        if (effective < scheduled[record.conn]) begin
          early_grants++;
          error_ns.add(-int'(scheduled[record.conn] - effective));
        end else begin
          error_ns.add(int'(effective - scheduled[record.conn]));
        end
      end else begin
        late_requests++;
      end
    end
    item = env.scoreboard.entry(record.conn);
    model_next = item.candidates[0].next_release;
    foreach (item.candidates[i])
    if (item.candidates[i].next_release != model_next) model_disagree++;
    if (model_next != 32'(release_ns + ((LENGTH * PACE) >> 16))) model_disagree++;
    scheduled[record.conn] = full_time32(model_next, record.engine_time);
  endfunction

  task body();
    lcc_profile profile = new();
    bit [31:0] lead;
    env.read_register(REG_LEAD, lead);
    $display("pacing: LEAD %0d ns", lead);
    profile.cwnd_min  = 22'd1048576;
    profile.cwnd_max  = 22'd1048576;
    profile.cwnd_init = 22'd1048576;
    profile.pace_min  = PACE;
    profile.pace_max  = PACE;
    apply_checked(0, profile);
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      open_checked(conn, 0);
      transport.add(conn, 0, -1);
    end
    traffic = 1;
    env.wait_cycles(WARMUP_CYCLES);
    window_first = env.cycle + 1;
    window_last  = window_first + MEASURE_CYCLES - 1;
    env.wait_cycles(MEASURE_CYCLES);
    drain();
    report_window("pacing");
    error_ns.print(4);
    field_ns.print(16);
    handshake_ns.print(16);
    $display("pacing: 99th percentile %0d ns, %0d of %0d within %0d ns, %0d early, %0d not paced",
             error_ns.percentile(0.99), error_ns.at_most(TOLERANCE_NS), error_ns.samples,
             TOLERANCE_NS, early_grants, late_requests);
    check(error_ns.samples > MEASURE_CYCLES / 2, $sformatf(
          "only %0d paced releases measured", error_ns.samples));
    check(real'(error_ns.at_most(TOLERANCE_NS)) >= 0.99 * real'(error_ns.samples), $sformatf(
          "%0d of %0d paced releases within %0d ns, below 99%%",
          error_ns.at_most(
              TOLERANCE_NS
          ),
          error_ns.samples,
          TOLERANCE_NS
          ));
    // with the output unstalled the reset lead makes the field exact
    check(field_differs == 0, $sformatf(
          "%0d paced grants carry a release time other than their next_release", field_differs));
    check(early_grants == 0, $sformatf(
          "%0d grants released before their scheduled time", early_grants));
    check(model_disagree == 0, $sformatf(
          "model next_release differs from release plus length times pace %0d times", model_disagree
          ));
  endtask
endclass

// Connections sharing an emulated bottleneck through the plant, with
// jitter, reordering and malformed feedback.
class lcc_network_test extends lcc_system_test;
  localparam longint unsigned BASE_RTT_NS = 6000;
  localparam int CONNECTIONS = 16;
  localparam int BOTTLENECK_BYTES_PER_US = 100000;

  function new(lcc_env env);
    super.new(env);
    plant.set_capacity(BOTTLENECK_BYTES_PER_US);
    plant.one_way_ns = BASE_RTT_NS / 2;
    plant.jitter_ns = 2000;
    plant.reorder_percent = 2;
    plant.reorder_ns = 3000;
    malformed_percent = 5;
    void'($value$plusargs("MALFORMED=%d", malformed_percent));
    malformer.reasons(malformed_reasons);
    transport.unanswered_limit = 16;
  endfunction

  task wait_until(longint unsigned time_ns);
    while (env.engine_time < time_ns) env.wait_cycles(1);
  endtask

  function real fairness(longint unsigned first, longint unsigned last, output real gbps);
    real shares[$];
    longint unsigned total = 0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      longint unsigned bytes = plant.bytes_between(conn, first, last);
      shares.push_back(real'(bytes));
      total += bytes;
    end
    gbps = real'(total) * 8.0 / real'(last - first);
    begin
      string line = "";
      foreach (shares[i]) line = {line, $sformatf(" %0d", longint'(shares[i]) / 1000)};
      $display("network: kB a connection from %0d to %0d ns:%s", first, last, line);
    end
    return jain_index(shares);
  endfunction

  // every request answered, then feedback settled, then the model checks
  virtual task finish();
    drain();
    plant.print();
    malformer.print();
    super.finish();
  endtask
endclass

// The network tests' plant: eight network paths of 400 Gb/s into one
// shared 800 Gb/s bottleneck, and the dead path they watch.
class lcc_bottleneck_test extends lcc_network_test;
  localparam int PATH_BYTES_PER_US = 50000;
  localparam int DEAD_PATH = 3;
  localparam int WINDOW_RTTS = 5;
  // about 2.7 base RTTs; srtt times RTO_MULTIPLE sets the period above it
  localparam int RTO_MIN_TICKS = 16;
  longint unsigned origin;
  longint unsigned dead_at;
  longint unsigned timeout_ns;
  lcc_profile      timer_class;

  function new(lcc_env env);
    super.new(env);
    plant.set_bottleneck(BOTTLENECK_BYTES_PER_US, PATH_BYTES_PER_US);
  endfunction

  // class 0 with a timer floor near the RTT instead of the reset 1 ms
  task configure();
    timer_class = new();
    timer_class.rto_min = RTO_MIN_TICKS;
    apply_checked(0, timer_class);
  endtask

  // bytes through the bottleneck over its capacity in [first, last)
  function real utilization(longint unsigned first, longint unsigned last);
    longint unsigned total = 0;
    for (int conn = 0; conn < CONNECTIONS; conn++) total += plant.bytes_between(conn, first, last);
    return real'(total) * 1000.0 / (real'(BOTTLENECK_BYTES_PER_US) * real'(last - first));
  endfunction

  // The longest timer period of the open connections, from the model's
  // srtt and backoff and the timer fields this test applied. Three of them
  // bound the time to leave a dead path.
  function longint unsigned longest_timer_period();
    longint unsigned longest = 0;
    foreach (open_conns[i]) begin
      lcc_conn_entry item = env.scoreboard.entry(open_conns[i]);
      foreach (item.candidates[k])
      longest = max_u64(longest, lcc_timer_model::period_ns(item.candidates[k], timer_class));
    end
    return longest;
  endfunction

  function void blackhole();
    dead_at = env.engine_time;
    timeout_ns = longest_timer_period();
    plant.blackholed[DEAD_PATH] = 1;
    $display("network: path %0d blackholed at %0d ns, timer period %0d ns", DEAD_PATH,
             dead_at - origin, timeout_ns);
  endfunction

  // data packets and probes on the dead path from three timeouts after it
  // died until `last`
  function void check_dead_path(longint unsigned last);
    longint unsigned first = dead_at + 3 * timeout_ns;
    longint unsigned on_dead;
    longint unsigned probes;
    check(last >= first + WINDOW_RTTS * BASE_RTT_NS, $sformatf(
          "run ends %0d ns after the black hole, too soon to check three timeouts of %0d ns",
          last - dead_at,
          timeout_ns
          ));
    on_dead = plant.packets_between(DEAD_PATH, first, last);
    probes  = plant.probes_between(DEAD_PATH, first, last);
    $display("network: %0d packets and %0d probes on the dead path from %0d to %0d ns", on_dead,
             probes, first - origin, last - origin);
    check(on_dead == 0, $sformatf(
          "%0d packets sent on the dead path more than three timeouts after it died", on_dead));
  endfunction

  // Requests behind lost bytes wait for the timers, so the connections are
  // closed to flush whatever is still queued before the model checks.
  virtual task finish();
    transport.stop();
    env.wait_cycles(4 * BASE_RTT_NS / 2);
    for (int conn = 0; conn < CONNECTIONS; conn++) close_checked(conn);
    super.finish();
  endtask
endclass

// Fairness over the shared bottleneck with jitter, reordering, malformed
// feedback and a path that dies halfway through the run. Jain's index must
// reach 0.9 within FAIR_BY_RTTS of each disturbance, the start of the run
// and the black hole, and every later window must stay at or above it until
// the next disturbance or the end of the run. The windows between the black
// hole and the recovery are printed, not judged.
class test_system_noisy extends lcc_bottleneck_test;
  localparam int LATE_START_RTTS = 5;
  localparam int FAIR_BY_RTTS = 50;
  localparam int BLACKHOLE_RTTS = 50;
  localparam int TOTAL_RTTS = 110;
  localparam real FAIR_INDEX = 0.9;

  function new(lcc_env env);
    super.new(env);
    // the clamp zeroes inflight with packets still in the network, which the
    // plant cannot follow; the random tests cover it
    malformed_reasons = malformed_reasons.find(reason) with (reason != COUNT_FB_ACKED_CLAMP);
  endfunction

  task body();
    longint unsigned run_end;
    string names[2] = '{"start", "black hole"};
    int span_start[2];
    int span_end[2];
    int recovered_at[2] = '{-1, -1};
    int judged[2] = '{0, 0};
    int unfair[2] = '{0, 0};
    real lowest[2] = '{1.0, 1.0};
    configure();
    for (int conn = 0; conn < CONNECTIONS; conn++) open_checked(conn, 0);
    traffic = 1;
    origin  = env.engine_time;
    for (int conn = 0; conn < CONNECTIONS / 2; conn++) transport.add(conn, 0, -1);
    wait_until(origin + LATE_START_RTTS * BASE_RTT_NS);
    for (int conn = CONNECTIONS / 2; conn < CONNECTIONS; conn++) transport.add(conn, 0, -1);
    wait_until(origin + BLACKHOLE_RTTS * BASE_RTT_NS);
    blackhole();
    run_end = max_u64(origin + TOTAL_RTTS * BASE_RTT_NS,
                      dead_at + 3 * timeout_ns + 2 * WINDOW_RTTS * BASE_RTT_NS);
    run_end = origin + ((run_end - origin + WINDOW_RTTS * BASE_RTT_NS - 1) /
                        (WINDOW_RTTS * BASE_RTT_NS)) * (WINDOW_RTTS * BASE_RTT_NS);
    wait_until(run_end + 4 * BASE_RTT_NS);
    // spans in RTTs from the origin, the black hole at a window's start
    span_start[0] = 0;
    span_end[0] = BLACKHOLE_RTTS;
    span_start[1] = BLACKHOLE_RTTS;
    span_end[1] = int'((run_end - origin) / BASE_RTT_NS);
    for (
        longint unsigned w = LATE_START_RTTS;
        origin + (w + WINDOW_RTTS) * BASE_RTT_NS <= run_end;
        w += WINDOW_RTTS
    ) begin
      real gbps;
      longint unsigned first = origin + w * BASE_RTT_NS;
      longint unsigned last = first + WINDOW_RTTS * BASE_RTT_NS;
      real index = fairness(first, last, gbps);
      // the disturbance whose span the window lies in
      int span = (int'(w) >= span_start[1]) ? 1 : 0;
      string verdict;
      if (int'(w) + WINDOW_RTTS > span_end[span]) begin
        verdict = "across the black hole, not judged";
      end else if (recovered_at[span] < 0) begin
        if (index >= FAIR_INDEX) begin
          recovered_at[span] = int'(w) + WINDOW_RTTS - span_start[span];
          verdict = "recovered";
        end else begin
          verdict = "recovering, not judged";
        end
      end else begin
        judged[span]++;
        if (index < FAIR_INDEX) unfair[span]++;
        if (index < lowest[span]) lowest[span] = index;
        verdict = (index < FAIR_INDEX) ? "below 0.9" : "fair";
      end
      $display("noisy: RTTs %0d to %0d: Jain index %.4f, %.1f Gb/s, bottleneck %.1f%%, %s", w,
               w + WINDOW_RTTS, index, gbps, 100.0 * utilization(first, last), verdict);
    end
    for (int span = 0; span < 2; span++) begin
      $display(
          "noisy: recovery from the %s took %0d RTTs; lowest of the %0d later windows %.4f, %0d below 0.9",
          names[span], recovered_at[span], judged[span], lowest[span], unfair[span]);
      check(recovered_at[span] >= 0 && recovered_at[span] <= FAIR_BY_RTTS, $sformatf(
            "Jain index of 16 connections below 0.9 in every window ending within %0d RTTs of the %s",
            FAIR_BY_RTTS, names[span]));
      check(unfair[span] == 0, $sformatf(
            "%0d windows after the recovery from the %s have a Jain index below 0.9, lowest %.4f",
            unfair[span], names[span], lowest[span]));
    end
    $display("noisy: bottleneck %.1f%% from RTT %0d to %0d", 100.0 * utilization(
             origin + LATE_START_RTTS * BASE_RTT_NS, run_end), LATE_START_RTTS,
             (run_end - origin) / BASE_RTT_NS);
    check((run_end - origin) / BASE_RTT_NS >= 100, $sformatf(
          "run of %0d RTTs, shorter than 100", (run_end - origin) / BASE_RTT_NS));
    check_dead_path(run_end);
  endtask
endclass

// One network path turns into a black hole. Every slot on it must be left
// within three timeouts while the other paths keep carrying traffic.
class test_system_dead_path extends lcc_bottleneck_test;
  localparam int BLACKHOLE_RTTS = 10;
  localparam int CHECK_RTTS = 10;

  function new(lcc_env env);
    super.new(env);
    malformed_percent = 0;
  endfunction

  task body();
    longint unsigned check_from;
    longint unsigned check_to;
    real gbps;
    real live_share;
    configure();
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      open_checked(conn, 0);
      transport.add(conn, 0, -1);
    end
    traffic = 1;
    origin  = env.engine_time;
    wait_until(origin + BLACKHOLE_RTTS * BASE_RTT_NS);
    blackhole();
    check_from = dead_at + 3 * timeout_ns;
    check_to   = check_from + CHECK_RTTS * BASE_RTT_NS;
    wait_until(check_to + 2 * BASE_RTT_NS);
    void'(fairness(origin, dead_at, gbps));
    live_share = utilization(check_from, check_to);
    $display("dead path: %.1f Gb/s before the black hole, bottleneck %.1f%% after three timeouts",
             gbps, 100.0 * live_share);
    check_dead_path(check_to);
    check(live_share >= 0.5, $sformatf(
          "bottleneck %.1f%% busy after three timeouts, below half", 100.0 * live_share));
  endtask
endclass

// Random closed-loop traffic over two classes with output backpressure,
// malformed feedback of every reason the build can produce, bad requests,
// a close and reopen, and a reset in the middle of the traffic.
class test_system_random extends lcc_network_test;
  localparam int RUN_CYCLES = 30000;
  localparam int FIRST_CONN = 100;

  function new(lcc_env env);
    super.new(env);
    plant.ecn_threshold   = 16 * 1024;
    plant.trim_threshold  = TRIM_EN ? 64 * 1024 : 32'hffff_ffff;
    plant.reorder_percent = 5;
    malformer.reasons(malformed_reasons);
    bad_request_percent = 3;
    transport.unanswered_limit = 10;
    transport.length_min = 64;
    transport.length_max = 8192;
  endfunction

  // class 1 is narrower: four slots, a smaller window, a shorter queue
  function lcc_profile narrow_profile();
    lcc_profile profile = new();
    profile.cwnd_min = 22'd8192;
    profile.cwnd_max = 22'd262144;
    profile.cwnd_init = 22'd32768;
    profile.path_count = 5'd4;
    profile.pending_limit = 12'd8;
    profile.rtt_target = 20'd9000;
    profile.bad_limit = 3'd2;
    return profile;
  endfunction

  virtual function int oversize_conn();
    int narrow[$];
    foreach (open_conns[i]) if (class_of[open_conns[i]] == 1) narrow.push_back(open_conns[i]);
    if (narrow.size() == 0) return -1;
    return narrow[$urandom_range(narrow.size()-1)];
  endfunction

  task bring_up();
    open_conns.delete();
    transport.reset();
    apply_checked(1, narrow_profile());
    for (int i = 0; i < CONNECTIONS; i++) begin
      int conn = FIRST_CONN + 37 * i;
      int class_id = i % 2;
      open_checked(conn, class_id);
      transport.add(conn, class_id, -1);
    end
  endtask

  // Reset with traffic in flight. A request, a feedback record and a
  // register read wait at the ports so that each is taken in the first
  // cycle in which its port accepts it.
  task reset_in_traffic();
    bit [31:0] value;
    bit first_cycle_accept;
    traffic = 0;
    env.axil.lock.get();
    env.reset(reset_cycles);
    plant.reset();
    transport.reset();
    bad_unanswered.delete();
    acks_sent.delete();
    void'(env.send_request(FIRST_CONN, 1500, 0));
    env.send_feedback(plant.make(13'(FIRST_CONN), 0, FB_TYPE_ACK, 1500, 1, 0, 32'(env.engine_time)
                      ));
    env.axil_vif.arvalid = 1'b1;
    env.axil_vif.araddr  = REG_ID;
    env.axil_vif.rready  = 1'b1;
    @(posedge env.clock_vif.sample);
    first_cycle_accept = env.axil_vif.arready;
    while (!env.axil_vif.arready) @(posedge env.clock_vif.sample);
    @(negedge env.clock_vif.clk);
    env.axil_vif.arvalid = 1'b0;
    while (!env.axil_vif.rvalid) @(posedge env.clock_vif.sample);
    value = env.axil_vif.rdata;
    @(negedge env.clock_vif.clk);
    env.axil_vif.rready = 1'b0;
    env.axil.lock.put();
    check(first_cycle_accept, "register read not accepted in the first cycle after reset");
    check(value == ID_VALUE, $sformatf("ID reads %h right after reset", value));
    env.wait_init_done();
    env.wait_inputs_sent();
    bring_up();
    traffic = 1;
  endtask

  task body();
    int reset_at = RUN_CYCLES / 3 + $urandom_range(RUN_CYCLES / 3);
    int reopen_at = $urandom_range(RUN_CYCLES / 4);
    int start;
    env.ready_mode = READY_RANDOM;
    env.ready_percent = 70;
    bring_up();
    traffic = 1;
    start   = env.cycle;
    env.wait_cycles(reopen_at);
    begin
      int conn = open_conns[$urandom_range(open_conns.size()-1)];
      close_checked(conn);
      env.wait_cycles($urandom_range(40));
      open_checked(conn, class_of[conn]);
    end
    while (env.cycle - start < reset_at) env.wait_cycles(1);
    reset_in_traffic();
    start = env.cycle;
    env.wait_cycles(RUN_CYCLES - reset_at);
    env.ready_mode = READY_ALWAYS;
    drain();
    env.wait_cycles(200);
    foreach (open_conns[i]) env.check_connection(open_conns[i]);
    $display("random: %0d grants and %0d rejects checked", env.scoreboard.grants,
             env.scoreboard.rejects);
    check(env.scoreboard.grants > 1000, $sformatf("only %0d grants", env.scoreboard.grants));
  endtask
endclass

function automatic lcc_base_test lcc_create_system_test(string name, lcc_env env);
  case (name)
    "system_throughput": begin
      test_system_throughput item = new(env);
      return item;
    end
    "system_throughput_timers": begin
      test_system_throughput_timers item = new(env);
      return item;
    end
    "system_throughput_banks": begin
      test_system_throughput_banks item = new(env);
      return item;
    end
    "system_throughput_skew": begin
      test_system_throughput_skew item = new(env);
      return item;
    end
    "system_pacing": begin
      test_system_pacing item = new(env);
      return item;
    end
    "system_noisy": begin
      test_system_noisy item = new(env);
      return item;
    end
    "system_dead_path": begin
      test_system_dead_path item = new(env);
      return item;
    end
    "system_random": begin
      test_system_random item = new(env);
      return item;
    end
    default: return null;
  endcase
endfunction
