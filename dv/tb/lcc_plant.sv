package lcc_plant_pkg;
  import lcc_tb_pkg::*;

  localparam int PLANT_PATHS = 8;
  localparam longint unsigned PICOSECONDS = 1000;

  // feedback validation reasons, numbered as their error counters
  localparam int MALFORMED_REASONS[11] = '{
      int'(COUNT_FB_RANGE),
      int'(COUNT_FB_TYPE),
      int'(COUNT_FB_TRIM_DISABLED),
      int'(COUNT_FB_TS_FUTURE),
      int'(COUNT_FB_TS_OLD),
      int'(COUNT_FB_INACTIVE),
      int'(COUNT_FB_GENERATION),
      int'(COUNT_FB_PATH),
      int'(COUNT_FB_ACKED_CLAMP),
      int'(COUNT_RTT_FLOOR),
      int'(COUNT_RTT_OUTLIER)
  };

  // The release field holds 19 bits. A grant leaves within 2^18 ns of its
  // release time, so the value nearest the engine time is the right one.
  function automatic longint unsigned full_release_time(bit [18:0] field,
                                                        longint unsigned engine_time);
    bit [18:0] difference;
    longint signed offset;
    difference = field - engine_time[18:0];
    offset = longint'(difference);
    if (difference[18]) offset -= longint'(1) << 19;
    return longint'(engine_time) + offset;
  endfunction

  // 32-bit stored time placed next to the engine time
  function automatic longint unsigned full_time32(bit [31:0] value, longint unsigned engine_time);
    bit [31:0] difference;
    longint signed offset;
    difference = value - engine_time[31:0];
    offset = longint'(difference);
    if (difference[31]) offset -= longint'(1) << 32;
    return longint'(engine_time) + offset;
  endfunction

  // slot and epoch of a grant's entropy; 0 when the entropy is not one of
  // the connection's values
  function automatic bit decode_entropy(bit [12:0] conn, bit [15:0] entropy, output int slot,
                                        output int epoch);
    bit [15:0] folded;
    folded = entropy ^ 16'((32'(conn) * 40503) & 32'hffff);
    slot   = int'(folded[3:0]);
    epoch  = int'(folded[7:4]);
    return folded[15:8] == folded[7:0];
  endfunction

  // ECMP hash of the entropy onto a network path. Every bit is mixed in, so
  // a new epoch can move a slot to another path.
  function automatic int network_path(bit [15:0] entropy);
    bit [31:0] mixed;
    mixed = 32'(entropy) * 32'h9e37_79b1;
    return int'(mixed[31:29]);
  endfunction

  function automatic real jain_index(real values[$]);
    real sum;
    real squares;
    sum = 0.0;
    squares = 0.0;
    foreach (values[i]) begin
      sum += values[i];
      squares += values[i] * values[i];
    end
    if (squares == 0.0) return 0.0;
    return (sum * sum) / (real'(values.size()) * squares);
  endfunction

  class lcc_plant_item;
    longint unsigned due;
    lcc_feedback     feedback;
  endclass

  // Switch queues between the NIC and the receivers, one a network path,
  // and the return path that carries ACK, ECN-echo and NACK records. With
  // a bottleneck rate set, every path then feeds one shared egress queue.
  class lcc_plant;
    int unsigned           path_rate                              [PLANT_PATHS];
    longint unsigned       path_free_ps                           [PLANT_PATHS];
    bit                    blackholed                             [PLANT_PATHS];
    int unsigned           bottleneck_rate;
    longint unsigned       bottleneck_free_ps;
    int unsigned           bottleneck_peak;
    longint unsigned       one_way_ns;
    int unsigned           jitter_ns;
    int unsigned           reorder_percent;
    int unsigned           reorder_ns;
    int unsigned           ecn_threshold;
    int unsigned           trim_threshold;
    int unsigned           ecn_echo_percent;
    longint unsigned       bin_ns;

    bit              [7:0] generation[int];
    lcc_plant_item         pending                                [          $];

    // statistics
    longint unsigned       sent_packets;
    longint unsigned       marked_packets;
    longint unsigned       trimmed_packets;
    longint unsigned       dropped_packets;
    longint unsigned       entropy_errors;
    longint unsigned       delivered_bytes[int][longint unsigned];
    longint unsigned       path_packets                           [PLANT_PATHS][longint unsigned];
    longint unsigned       path_probes                            [PLANT_PATHS][longint unsigned];
    int unsigned           peak_depth                             [PLANT_PATHS];
    longint unsigned       probe_packets;
    longint unsigned       probe_bad_entropy;

    function new();
      one_way_ns = 3000;
      jitter_ns = 2000;
      reorder_percent = 0;
      reorder_ns = 0;
      ecn_threshold = 48 * 1024;
      trim_threshold = 192 * 1024;
      ecn_echo_percent = 50;
      bin_ns = 1000;
      bottleneck_rate = 0;
      set_capacity(100000);
      reset();
    endfunction

    // after a DUT reset every connection is closed with generation 0
    function void reset();
      foreach (path_free_ps[p]) begin
        path_free_ps[p] = 0;
        blackholed[p]   = 0;
      end
      bottleneck_free_ps = 0;
      generation.delete();
      pending.delete();
    endfunction

    // total bottleneck in bytes a microsecond, spread evenly over the paths
    function void set_capacity(int unsigned bytes_per_us);
      foreach (path_rate[p]) path_rate[p] = bytes_per_us / PLANT_PATHS;
    endfunction

    // one egress queue of `bytes_per_us` shared by every path, which each
    // carry `path_bytes_per_us`
    function void set_bottleneck(int unsigned bytes_per_us, int unsigned path_bytes_per_us);
      bottleneck_rate = bytes_per_us;
      foreach (path_rate[p]) path_rate[p] = path_bytes_per_us;
    endfunction

    // every open and every close increments the generation
    function void generation_step(int conn);
      if (!generation.exists(conn)) generation[conn] = 0;
      generation[conn] = generation[conn] + 8'd1;
    endfunction

    function int unsigned queue_depth(int path, longint unsigned now_ps);
      if (path_free_ps[path] <= now_ps) return 0;
      return int'(((path_free_ps[path] - now_ps) * path_rate[path]) / (1000 * PICOSECONDS));
    endfunction

    function int unsigned bottleneck_depth(longint unsigned now_ps);
      if (bottleneck_free_ps <= now_ps) return 0;
      return int'(((bottleneck_free_ps - now_ps) * bottleneck_rate) / (1000 * PICOSECONDS));
    endfunction

    function void schedule(longint unsigned due, lcc_feedback feedback);
      lcc_plant_item item = new();
      int low = 0;
      int high = pending.size();
      item.due = due;
      item.feedback = feedback;
      while (low < high) begin
        int middle = (low + high) / 2;
        if (pending[middle].due <= due) low = middle + 1;
        else high = middle;
      end
      pending.insert(low, item);
    endfunction

    function longint unsigned return_delay();
      longint unsigned delay = one_way_ns;
      if (jitter_ns != 0) delay = delay + $urandom_range(2 * jitter_ns) - jitter_ns;
      if (reorder_percent != 0 && $urandom_range(99) < reorder_percent)
        delay += $urandom_range(reorder_ns);
      return delay;
    endfunction

    function lcc_feedback make(bit [12:0] conn, int slot, bit [2:0] fb_type, int bytes, int packets,
                               int ecn, bit [31:0] echo);
      lcc_feedback feedback = new();
      if (!generation.exists(conn)) generation[conn] = 0;
      feedback.conn = conn;
      feedback.generation = generation[conn];
      feedback.path = 4'(slot);
      feedback.fb_type = fb_type;
      feedback.acked_bytes = 20'(bytes);
      feedback.acked_packets = 8'(packets);
      feedback.ecn_count = 8'(ecn);
      feedback.echo = echo;
      return feedback;
    endfunction

    // A grant becomes a packet that leaves the NIC at its release time, or
    // at once when the grant arrives after it. A probe is a packet of its
    // length on its own entropy, acknowledged like a grant.
    function void take_grant(lcc_output_record grant);
      longint unsigned release_ns;
      longint unsigned departure;
      longint unsigned arrival_ps;
      longint unsigned done_ps;
      int slot;
      int epoch;
      int path;
      int unsigned depth;
      bit marked;
      bit trimmed;
      if (grant.kind != KIND_GRANT && grant.kind != KIND_PROBE) return;
      if (!decode_entropy(grant.conn, grant.entropy, slot, epoch)) begin
        if (grant.kind == KIND_PROBE) probe_bad_entropy++;
        else entropy_errors++;
      end
      release_ns = full_release_time(grant.release_time, grant.engine_time);
      departure = max_u64(release_ns, grant.engine_time);
      path = network_path(grant.entropy);
      if (grant.kind == KIND_PROBE) begin
        probe_packets++;
        path_probes[path][departure/bin_ns]++;
      end else begin
        sent_packets++;
        path_packets[path][departure/bin_ns]++;
      end
      if (blackholed[path]) begin
        dropped_packets++;
        return;
      end

      // network path queue
      arrival_ps = (departure + one_way_ns / 2) * PICOSECONDS;
      depth = queue_depth(path, arrival_ps);
      if (depth > peak_depth[path]) peak_depth[path] = depth;
      trimmed = depth > trim_threshold;
      marked  = depth > ecn_threshold;
      done_ps = arrival_ps;
      if (!trimmed) begin
        done_ps = max_u64(path_free_ps[path], arrival_ps) +
            (longint'(grant.length) * 1000 * PICOSECONDS) / path_rate[path];
        path_free_ps[path] = done_ps;
      end

      // shared bottleneck
      if (!trimmed && bottleneck_rate != 0) begin
        depth = bottleneck_depth(done_ps);
        if (depth > bottleneck_peak) bottleneck_peak = depth;
        trimmed = depth > trim_threshold;
        marked  = marked || depth > ecn_threshold;
        if (!trimmed) begin
          done_ps = max_u64(bottleneck_free_ps, done_ps) +
              (longint'(grant.length) * 1000 * PICOSECONDS) / bottleneck_rate;
          bottleneck_free_ps = done_ps;
        end
      end

      if (trimmed) begin
        trimmed_packets++;
        schedule(done_ps / PICOSECONDS + one_way_ns / 2 + return_delay(), make(
                 grant.conn, slot, FB_TYPE_NACK, grant.length, 1, 0, release_ns[31:0]));
        return;
      end
      if (marked) marked_packets++;
      if (grant.kind == KIND_GRANT)
        delivered_bytes[grant.conn][(done_ps/PICOSECONDS)/bin_ns] += grant.length;
      if (marked && $urandom_range(99) < ecn_echo_percent)
        schedule(done_ps / PICOSECONDS + one_way_ns / 2 + return_delay(), make(
                 grant.conn, slot, FB_TYPE_ECN, grant.length, 1, 1, release_ns[31:0]));
      else
        schedule(done_ps / PICOSECONDS + one_way_ns / 2 + return_delay(), make(
                 grant.conn, slot, FB_TYPE_ACK, grant.length, 1, marked, release_ns[31:0]));
    endfunction

    // feedback whose time has come, oldest first
    function void collect(longint unsigned now_ns, ref lcc_feedback ready[$]);
      while (pending.size() != 0 && pending[0].due <= now_ns) begin
        lcc_plant_item item = pending.pop_front();
        ready.push_back(item.feedback);
      end
    endfunction

    // bytes of a connection that left the bottleneck in [first, last) ns
    function longint unsigned bytes_between(int conn, longint unsigned first,
                                            longint unsigned last);
      longint unsigned total = 0;
      if (!delivered_bytes.exists(conn)) return 0;
      for (longint unsigned b = first / bin_ns; b < last / bin_ns; b++)
      if (delivered_bytes[conn].exists(b)) total += delivered_bytes[conn][b];
      return total;
    endfunction

    // packets sent on a network path in [first, last) ns
    function longint unsigned packets_between(int path, longint unsigned first,
                                              longint unsigned last);
      longint unsigned total = 0;
      for (longint unsigned b = first / bin_ns; b < last / bin_ns; b++)
      if (path_packets[path].exists(b)) total += path_packets[path][b];
      return total;
    endfunction

    function longint unsigned probes_between(int path, longint unsigned first,
                                             longint unsigned last);
      longint unsigned total = 0;
      for (longint unsigned b = first / bin_ns; b < last / bin_ns; b++)
      if (path_probes[path].exists(b)) total += path_probes[path][b];
      return total;
    endfunction

    function void print();
      $display("plant: %0d packets sent, %0d marked, %0d trimmed, %0d blackholed, %0d bad entropy",
               sent_packets, marked_packets, trimmed_packets, dropped_packets, entropy_errors);
      $display("plant: %0d probes sent, %0d on an entropy not of their connection", probe_packets,
               probe_bad_entropy);
      foreach (peak_depth[p]) $display("plant: path %0d peak queue %0d bytes", p, peak_depth[p]);
      if (bottleneck_rate != 0) $display("plant: bottleneck peak queue %0d bytes", bottleneck_peak);
    endfunction
  endclass

  // Turns a valid feedback record into one that fails a chosen validation
  // check and passes every earlier one.
  class lcc_malformer;
    int unsigned     rtt_horizon;
    int unsigned     rtt_floor;
    int              closed_conn;
    int              path_count;
    longint unsigned made[int];

    function new();
      rtt_horizon = HORIZON_RESET;
      rtt_floor   = 1000;
      closed_conn = NUM_CONN - 1;
      path_count  = NUM_PATHS;
    endfunction

    // reasons this build can produce
    function void reasons(output int list[$]);
      list.delete();
      foreach (MALFORMED_REASONS[i]) begin
        if (MALFORMED_REASONS[i] == COUNT_FB_RANGE && NUM_CONN >= (1 << CONN_FIELD_WIDTH)) continue;
        if (MALFORMED_REASONS[i] == COUNT_FB_TRIM_DISABLED && TRIM_EN) continue;
        if (MALFORMED_REASONS[i] == COUNT_FB_PATH && path_count >= (1 << PATH_FIELD_WIDTH))
          continue;
        list.push_back(MALFORMED_REASONS[i]);
      end
    endfunction

    // Reasons that drop the whole event get a record of their own, sent next
    // to the real one.
    function bit drops_event(int reason);
      return reason == COUNT_FB_RANGE || reason == COUNT_FB_TYPE ||
          reason == COUNT_FB_TRIM_DISABLED || reason == COUNT_FB_INACTIVE ||
          reason == COUNT_FB_GENERATION || reason == COUNT_FB_PATH;
    endfunction

    // A copy of `feedback` that fails check `reason`. The sample reasons
    // rewrite the echo of a real ACK so that its bytes still leave inflight.
    // The floor echo leaves half the floor for the wait in the input queue.
    // The outlier echo lies half the horizon back, an outlier once the
    // connection's minimum is below a sixteenth of the horizon.
    function lcc_feedback corrupt(int reason, lcc_feedback feedback, longint unsigned engine_time);
      lcc_feedback bad = new();
      bit [31:0] now32 = engine_time[31:0];
      bad.conn = feedback.conn;
      bad.generation = feedback.generation;
      bad.path = feedback.path;
      bad.fb_type = feedback.fb_type;
      bad.acked_bytes = feedback.acked_bytes;
      bad.acked_packets = feedback.acked_packets;
      bad.ecn_count = feedback.ecn_count;
      bad.echo = feedback.echo;
      bad.reserved = $urandom;
      made[reason]++;
      case (reason)
        COUNT_FB_RANGE: bad.conn = 13'($urandom_range((1 << CONN_FIELD_WIDTH) - 1, NUM_CONN));
        COUNT_FB_TYPE: bad.fb_type = 3'($urandom_range(7, 3));
        COUNT_FB_TRIM_DISABLED: bad.fb_type = FB_TYPE_NACK;
        COUNT_FB_TS_FUTURE: begin
          if (bad.fb_type == FB_TYPE_NACK) bad.fb_type = FB_TYPE_ACK;
          bad.echo = now32 + 32'($urandom_range(32'h7ff0_0000, 32'h0010_0000));
        end
        COUNT_FB_TS_OLD: begin
          if (bad.fb_type == FB_TYPE_NACK) bad.fb_type = FB_TYPE_ACK;
          bad.echo = now32 - rtt_horizon - 32'($urandom_range(1 << 20));
        end
        COUNT_FB_INACTIVE: bad.conn = 13'(closed_conn);
        COUNT_FB_GENERATION: bad.generation = feedback.generation + 8'($urandom_range(255, 1));
        COUNT_FB_PATH: bad.path = 4'($urandom_range((1 << PATH_FIELD_WIDTH) - 1, path_count));
        COUNT_FB_ACKED_CLAMP: bad.acked_bytes = 20'hf_ffff;
        COUNT_RTT_FLOOR: begin
          if (bad.fb_type == FB_TYPE_NACK) bad.fb_type = FB_TYPE_ACK;
          bad.echo = now32 - 32'($urandom_range(rtt_floor / 2));
        end
        COUNT_RTT_OUTLIER: begin
          if (bad.fb_type == FB_TYPE_NACK) bad.fb_type = FB_TYPE_ACK;
          bad.echo = now32 - rtt_horizon / 2;
        end
        default: ;
      endcase
      return bad;
    endfunction

    function void print();
      foreach (made[reason])
      $display("malformed feedback: reason %0d made %0d", reason, made[reason]);
    endfunction
  endclass

  // The transport: a backlog of packets per connection, offered one request
  // at a time while the connection has fewer than a limit unanswered.
  class lcc_transport;
    int              connections      [$];
    int              class_of[int];
    longint signed   backlog[int];
    int              unanswered[int];
    int              unanswered_limit;
    int              length_min;
    int              length_max;
    int              next_index;
    longint unsigned offered;

    function new();
      unanswered_limit = 16;
      length_min = 4096;
      length_max = 4096;
      next_index = 0;
      offered = 0;
    endfunction

    function void reset();
      connections.delete();
      class_of.delete();
      backlog.delete();
      unanswered.delete();
      next_index = 0;
    endfunction

    // a backlog below 0 never runs out
    function void add(int conn, int class_id, longint signed packets);
      connections.push_back(conn);
      class_of[conn] = class_id;
      backlog[conn] = packets;
      unanswered[conn] = 0;
    endfunction

    function void stop();
      foreach (backlog[conn]) backlog[conn] = 0;
    endfunction

    function bit next(output int conn, output int length, output int class_id);
      for (int tried = 0; tried < connections.size(); tried++) begin
        int candidate = connections[next_index];
        next_index = (next_index + 1) % connections.size();
        if (backlog[candidate] != 0 && unanswered[candidate] < unanswered_limit) begin
          if (backlog[candidate] > 0) backlog[candidate]--;
          unanswered[candidate]++;
          offered++;
          conn = candidate;
          length = $urandom_range(length_max, length_min);
          class_id = class_of[candidate];
          return 1;
        end
      end
      return 0;
    endfunction

    function void answered(int conn);
      if (unanswered.exists(conn) && unanswered[conn] > 0) unanswered[conn]--;
    endfunction
  endclass

  // counts of a value, printed as a histogram
  class lcc_histogram;
    string           title;
    longint unsigned counts[int];
    longint unsigned samples;
    int              maximum;

    function new(string title);
      this.title = title;
      samples = 0;
      maximum = 0;
    endfunction

    function void add(int value);
      counts[value]++;
      if (samples == 0 || value > maximum) maximum = value;
      samples++;
    endfunction

    // smallest value at or above which lies no more than 1 - fraction
    function int percentile(real fraction);
      longint unsigned running = 0;
      foreach (counts[value]) begin
        running += counts[value];
        if (real'(running) >= fraction * real'(samples)) return value;
      end
      return maximum;
    endfunction

    function longint unsigned at_most(int limit);
      longint unsigned total = 0;
      foreach (counts[value]) if (value <= limit) total += counts[value];
      return total;
    endfunction

    function void print(int bucket = 1);
      longint unsigned grouped[int];
      $display("%s: %0d samples, maximum %0d", title, samples, maximum);
      foreach (counts[value]) grouped[(value/bucket)*bucket] += counts[value];
      foreach (grouped[value]) $display("  %8d  %0d", value, grouped[value]);
    endfunction
  endclass

  // Latency from a feedback handshake to the store probe of the same
  // event, matched by the event's index among the accepted records.
  class lcc_latency_meter extends lcc_observer;
    lcc_histogram    latency;
    int              handshake_cycle[int];
    int unsigned     accepted;
    longint unsigned unmatched;
    bit              enabled;

    function new();
      latency = new("feedback latency, cycles from handshake to window final");
      reset();
    endfunction

    function void reset();
      handshake_cycle.delete();
      accepted  = 0;
      unmatched = 0;
      enabled   = 1'b1;
    endfunction

    virtual function void on_feedback(lcc_feedback feedback);
      if (handshake_cycle.exists(int'(accepted[15:0]))) unmatched++;
      handshake_cycle[int'(accepted[15:0])] = feedback.cycle;
      accepted++;
    endfunction

    virtual function void on_window_final(int cycle, bit [15:0] fb_sequence);
      if (!handshake_cycle.exists(int'(fb_sequence))) begin
        unmatched++;
        return;
      end
      if (enabled) latency.add(cycle - handshake_cycle[int'(fb_sequence)]);
      handshake_cycle.delete(int'(fb_sequence));
    endfunction

    function int waiting();
      return handshake_cycle.size();
    endfunction
  endclass

endpackage
