package lcc_plant_pkg;

  `include "lcc_defs.vh"

  localparam int PLANT_PATHS = 8;
  localparam longint unsigned PICOSECONDS = 1000;

  // Feedback validation reasons, numbered as their error counters.
  localparam int REASON_NONE = -1;
  localparam int MALFORMED_REASONS[11] = '{
      COUNT_FB_RANGE,
      COUNT_FB_TYPE,
      COUNT_FB_TRIM_DISABLED,
      COUNT_FB_TS_FUTURE,
      COUNT_FB_TS_OLD,
      COUNT_FB_INACTIVE,
      COUNT_FB_GENERATION,
      COUNT_FB_PATH,
      COUNT_FB_ACKED_CLAMP,
      COUNT_RTT_FLOOR,
      COUNT_RTT_OUTLIER
  };

  typedef struct {
    int unsigned connection;
    int unsigned slot;
    int unsigned epoch;
    int unsigned length;
    longint unsigned release_ns;
  } lcc_grant_info;

  typedef struct {
    longint unsigned due;
    bit [FB_WIDTH-1:0] record;
    int unsigned connection;
    int unsigned length;
  } lcc_plant_feedback;

  function automatic bit [FB_WIDTH-1:0] feedback_record(
      int unsigned connection, int unsigned generation, int unsigned slot, int unsigned kind,
      int unsigned acked_bytes, int unsigned acked_packets, int unsigned ecn_count,
      bit [31:0] echo);
    bit [FB_WIDTH-1:0] record;
    record = '0;
    record[FB_CONN_LSB+:CONN_FIELD_WIDTH] = connection[CONN_FIELD_WIDTH-1:0];
    record[FB_GENERATION_LSB+:GENERATION_WIDTH] = generation[GENERATION_WIDTH-1:0];
    record[FB_PATH_LSB+:PATH_FIELD_WIDTH] = slot[PATH_FIELD_WIDTH-1:0];
    record[FB_TYPE_LSB+:FB_TYPE_WIDTH] = kind[FB_TYPE_WIDTH-1:0];
    record[FB_ACKED_BYTES_LSB+:ACKED_BYTES_WIDTH] = acked_bytes[ACKED_BYTES_WIDTH-1:0];
    record[FB_ACKED_PACKETS_LSB+:ACKED_PACKETS_WIDTH] = acked_packets[ACKED_PACKETS_WIDTH-1:0];
    record[FB_ECN_COUNT_LSB+:ECN_COUNT_WIDTH] = ecn_count[ECN_COUNT_WIDTH-1:0];
    record[FB_ECHO_LSB+:ECHO_WIDTH] = echo;
    return record;
  endfunction

  function automatic bit [TXREQ_WIDTH-1:0] request_record(
      int unsigned connection, int unsigned length, int unsigned traffic_class);
    bit [TXREQ_WIDTH-1:0] record;
    record = '0;
    record[TXREQ_CONN_LSB+:CONN_FIELD_WIDTH] = connection[CONN_FIELD_WIDTH-1:0];
    record[TXREQ_LENGTH_LSB+:LENGTH_WIDTH] = length[LENGTH_WIDTH-1:0];
    record[TXREQ_CLASS_LSB+:CLASS_WIDTH] = traffic_class[CLASS_WIDTH-1:0];
    return record;
  endfunction

  // The release field holds 19 bits. The grant leaves within 2^18 ns of its
  // release time, so the nearest value to the engine time is the right one.
  function automatic longint unsigned release_time(bit [TXGNT_WIDTH-1:0] grant,
                                                   longint unsigned engine_time);
    bit [RELEASE_FIELD_WIDTH-1:0] difference;
    longint signed offset;
    difference = grant[TXGNT_RELEASE_LSB+:RELEASE_FIELD_WIDTH] -
        engine_time[RELEASE_FIELD_WIDTH-1:0];
    offset = longint'(difference);
    if (difference[RELEASE_FIELD_WIDTH-1]) offset -= longint'(1) << RELEASE_FIELD_WIDTH;
    return longint'(engine_time) + offset;
  endfunction

  function automatic int unsigned entropy_base(int unsigned connection);
    return (connection * 40503) & 16'hffff;
  endfunction

  // slot and epoch from a grant's entropy, or 0 when it is not one of the
  // connection's entropy values
  function automatic bit decode_entropy(bit [TXGNT_WIDTH-1:0] grant, output lcc_grant_info info);
    bit [15:0] folded;
    info.connection = grant[TXGNT_CONN_LSB+:CONN_FIELD_WIDTH];
    info.length = grant[TXGNT_LENGTH_LSB+:LENGTH_WIDTH];
    folded = grant[TXGNT_ENTROPY_LSB+:ENTROPY_WIDTH] ^ entropy_base(info.connection);
    info.slot = folded[3:0];
    info.epoch = folded[7:4];
    info.release_ns = 0;
    return folded[15:8] == folded[7:0];
  endfunction

  // ECMP hash of the entropy onto a network path, mixing every bit so that a
  // new epoch can move a slot to another path.
  function automatic int unsigned network_path(bit [15:0] entropy);
    bit [31:0] mixed;
    mixed = entropy * 32'h9e37_79b1;
    return mixed[31:29];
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
    return (sum * sum) / (values.size() * squares);
  endfunction

  // Switch queues between the NIC and the receivers, one a network path, and
  // the return path carrying ACK, ECN-echo and NACK records.
  class lcc_plant;
    int unsigned path_rate[PLANT_PATHS];
    longint unsigned path_free_ps[PLANT_PATHS];
    bit blackholed[PLANT_PATHS];
    longint unsigned one_way_ns;
    int unsigned jitter_ns;
    int unsigned reorder_percent;
    int unsigned reorder_ns;
    int unsigned ecn_threshold;
    int unsigned trim_threshold;
    int unsigned ecn_echo_percent;
    int unsigned bin_ns;

    int unsigned generation[int unsigned];
    lcc_plant_feedback pending[$];

    // statistics
    longint unsigned sent_packets;
    longint unsigned marked_packets;
    longint unsigned trimmed_packets;
    longint unsigned dropped_packets;
    longint unsigned entropy_errors;
    longint unsigned delivered_bytes[int unsigned][int unsigned];
    longint unsigned path_packets[PLANT_PATHS][int unsigned];
    int unsigned peak_depth[PLANT_PATHS];

    function new();
      foreach (path_rate[p]) begin
        path_rate[p] = 12500;
        path_free_ps[p] = 0;
        blackholed[p] = 0;
        peak_depth[p] = 0;
      end
      one_way_ns = 3000;
      jitter_ns = 2000;
      reorder_percent = 0;
      reorder_ns = 0;
      ecn_threshold = 48 * 1024;
      trim_threshold = 192 * 1024;
      ecn_echo_percent = 50;
      bin_ns = 1000;
    endfunction

    // total bottleneck in bytes a microsecond, spread evenly over the paths
    function void set_capacity(int unsigned bytes_per_us);
      foreach (path_rate[p]) path_rate[p] = bytes_per_us / PLANT_PATHS;
    endfunction

    function void connection_opened(int unsigned connection);
      if (!generation.exists(connection)) generation[connection] = 0;
      generation[connection] = (generation[connection] + 1) & 8'hff;
    endfunction

    function void connection_closed(int unsigned connection);
      connection_opened(connection);
    endfunction

    function int unsigned queue_depth(int unsigned path, longint unsigned now_ps);
      if (path_free_ps[path] <= now_ps) return 0;
      return int'(((path_free_ps[path] - now_ps) * path_rate[path]) / (1000 * PICOSECONDS));
    endfunction

    function void schedule(lcc_plant_feedback item);
      int low;
      int high;
      int middle;
      low  = 0;
      high = pending.size();
      while (low < high) begin
        middle = (low + high) / 2;
        if (pending[middle].due <= item.due) low = middle + 1;
        else high = middle;
      end
      pending.insert(low, item);
    endfunction

    function longint signed return_delay();
      longint signed delay;
      delay = longint'(one_way_ns);
      if (jitter_ns != 0) delay += longint'($urandom_range(2 * jitter_ns)) - longint'(jitter_ns);
      if (reorder_percent != 0 && $urandom_range(99) < reorder_percent)
        delay += longint'($urandom_range(reorder_ns));
      return delay;
    endfunction

    // A grant becomes a packet that leaves the NIC at its release time, or at
    // once when the grant arrives after it.
    function void take_grant(bit [TXGNT_WIDTH-1:0] grant, longint unsigned now_ns);
      lcc_grant_info info;
      lcc_plant_feedback item;
      longint unsigned departure;
      longint unsigned arrival_ps;
      longint unsigned done_ps;
      int unsigned path;
      int unsigned depth;
      bit marked;
      bit [31:0] echo;
      if (grant[TXGNT_KIND_LSB+:KIND_WIDTH] != KIND_GRANT) return;
      if (!decode_entropy(grant, info)) entropy_errors++;
      info.release_ns = release_time(grant, now_ns);
      echo = info.release_ns[31:0];
      departure = info.release_ns > now_ns ? info.release_ns : now_ns;
      path = network_path(grant[TXGNT_ENTROPY_LSB+:ENTROPY_WIDTH]);
      sent_packets++;
      path_packets[path][departure/bin_ns]++;
      if (blackholed[path]) begin
        dropped_packets++;
        return;
      end
      arrival_ps = (departure + one_way_ns / 2) * PICOSECONDS;
      depth = queue_depth(path, arrival_ps);
      if (depth > peak_depth[path]) peak_depth[path] = depth;
      item.connection = info.connection;
      item.length = info.length;
      if (depth > trim_threshold) begin
        trimmed_packets++;
        item.due = arrival_ps / PICOSECONDS + one_way_ns / 2 + return_delay();
        item.record = feedback_record(
            info.connection,
            generation[info.connection],
            info.slot,
            FB_TYPE_NACK,
            info.length,
            1,
            0,
            echo
        );
        schedule(item);
        return;
      end
      marked = depth > ecn_threshold;
      if (marked) marked_packets++;
      done_ps = (path_free_ps[path] > arrival_ps ? path_free_ps[path] : arrival_ps) +
          (longint'(info.length) * 1000 * PICOSECONDS) / path_rate[path];
      path_free_ps[path] = done_ps;
      delivered_bytes[info.connection][(done_ps/PICOSECONDS)/bin_ns] += info.length;
      item.due = done_ps / PICOSECONDS + one_way_ns / 2 + return_delay();
      if (marked && $urandom_range(99) < ecn_echo_percent)
        item.record = feedback_record(
            info.connection,
            generation[info.connection],
            info.slot,
            FB_TYPE_ECN,
            info.length,
            1,
            1,
            echo
        );
      else
        item.record = feedback_record(
            info.connection,
            generation[info.connection],
            info.slot,
            FB_TYPE_ACK,
            info.length,
            1,
            marked,
            echo
        );
      schedule(item);
    endfunction

    // feedback whose time has come, oldest first
    function void collect(longint unsigned now_ns, ref bit [FB_WIDTH-1:0] ready[$]);
      while (pending.size() != 0 && pending[0].due <= now_ns) begin
        ready.push_back(pending[0].record);
        void'(pending.pop_front());
      end
    endfunction

    function longint unsigned bytes_in(int unsigned connection, int unsigned first_bin,
                                       int unsigned last_bin);
      longint unsigned total;
      total = 0;
      if (!delivered_bytes.exists(connection)) return 0;
      for (int unsigned b = first_bin; b < last_bin; b++)
      if (delivered_bytes[connection].exists(b)) total += delivered_bytes[connection][b];
      return total;
    endfunction

    function longint unsigned packets_on(int unsigned path, int unsigned first_bin,
                                         int unsigned last_bin);
      longint unsigned total;
      total = 0;
      for (int unsigned b = first_bin; b < last_bin; b++)
      if (path_packets[path].exists(b)) total += path_packets[path][b];
      return total;
    endfunction
  endclass

  // Turns a valid feedback record into one that fails a chosen validation
  // check and passes every earlier one.
  class lcc_malformer;
    int unsigned num_conn;
    bit trim_enable;
    int unsigned path_count;
    int unsigned rtt_horizon;
    int unsigned rtt_floor;
    int unsigned outlier;
    int unsigned closed_connection;
    longint unsigned made[int];

    function new(int unsigned num_conn, bit trim_enable, int unsigned path_count);
      this.num_conn = num_conn;
      this.trim_enable = trim_enable;
      this.path_count = path_count;
      rtt_horizon = 500000;
      rtt_floor = 1000;
      outlier = 8;
      closed_connection = num_conn - 1;
    endfunction

    // reasons this build can produce
    function void reasons(output int list[$]);
      list.delete();
      foreach (MALFORMED_REASONS[i]) begin
        if (MALFORMED_REASONS[i] == COUNT_FB_RANGE && num_conn >= (1 << CONN_FIELD_WIDTH)) continue;
        if (MALFORMED_REASONS[i] == COUNT_FB_TRIM_DISABLED && trim_enable) continue;
        if (MALFORMED_REASONS[i] == COUNT_FB_PATH && path_count >= (1 << PATH_FIELD_WIDTH))
          continue;
        list.push_back(MALFORMED_REASONS[i]);
      end
    endfunction

    // Reasons that drop the whole event make a record of their own. Reasons
    // that drop only the sample rewrite the echo of a real ACK, so that the
    // acknowledged bytes still leave inflight. The clamp needs bytes above
    // inflight and is made from a real ACK with its bytes raised.
    function bit [FB_WIDTH-1:0] corrupt(int reason, bit [FB_WIDTH-1:0] record,
                                        bit [31:0] engine_time32);
      bit [FB_WIDTH-1:0] bad;
      bit [31:0] distance;
      bad = record;
      made[reason]++;
      case (reason)
        COUNT_FB_RANGE:
        bad[FB_CONN_LSB+:CONN_FIELD_WIDTH] =
            CONN_FIELD_WIDTH'(num_conn + $urandom_range((1 << CONN_FIELD_WIDTH) - 1 - num_conn));
        COUNT_FB_TYPE: bad[FB_TYPE_LSB+:FB_TYPE_WIDTH] = FB_TYPE_WIDTH'($urandom_range(7, 3));
        COUNT_FB_TRIM_DISABLED: bad[FB_TYPE_LSB+:FB_TYPE_WIDTH] = FB_TYPE_NACK;
        COUNT_FB_TS_FUTURE: begin
          distance = 32'h8000_0000 + $urandom_range(32'h7fff_ffff);
          bad[FB_TYPE_LSB+:FB_TYPE_WIDTH] = FB_TYPE_ACK;
          bad[FB_ECHO_LSB+:ECHO_WIDTH] = engine_time32 - distance;
        end
        COUNT_FB_TS_OLD: begin
          distance = rtt_horizon + $urandom_range(1 << 20);
          bad[FB_TYPE_LSB+:FB_TYPE_WIDTH] = FB_TYPE_ACK;
          bad[FB_ECHO_LSB+:ECHO_WIDTH] = engine_time32 - distance;
        end
        COUNT_FB_INACTIVE: bad[FB_CONN_LSB+:CONN_FIELD_WIDTH] = closed_connection;
        COUNT_FB_GENERATION:
        bad[FB_GENERATION_LSB+:GENERATION_WIDTH] = record[FB_GENERATION_LSB+:GENERATION_WIDTH] +
            GENERATION_WIDTH'($urandom_range(255, 1));
        COUNT_FB_PATH:
        bad[FB_PATH_LSB+:PATH_FIELD_WIDTH] = PATH_FIELD_WIDTH
            '(path_count + $urandom_range((1 << PATH_FIELD_WIDTH) - 1 - path_count));
        COUNT_FB_ACKED_CLAMP: bad[FB_ACKED_BYTES_LSB+:ACKED_BYTES_WIDTH] = '1;
        COUNT_RTT_FLOOR: begin
          bad[FB_TYPE_LSB+:FB_TYPE_WIDTH] = FB_TYPE_ACK;
          bad[FB_ECHO_LSB+:ECHO_WIDTH] = engine_time32 - $urandom_range(rtt_floor - 1);
        end
        COUNT_RTT_OUTLIER: begin
          bad[FB_TYPE_LSB+:FB_TYPE_WIDTH] = FB_TYPE_ACK;
          bad[FB_ECHO_LSB+:ECHO_WIDTH] = engine_time32 - (rtt_horizon - 1);
        end
        default: ;
      endcase
      return bad;
    endfunction

    // whether a reason drops the event, so the record is sent in addition to
    // the real one
    function bit drops_event(int reason);
      return reason inside {COUNT_FB_RANGE, COUNT_FB_TYPE, COUNT_FB_TRIM_DISABLED,
                            COUNT_FB_INACTIVE, COUNT_FB_GENERATION, COUNT_FB_PATH};
    endfunction
  endclass

  // Requests a connection at a time, keeping each connection's queue in the
  // engine topped up while its backlog lasts.
  class lcc_transport;
    int unsigned connections[$];
    int unsigned traffic_class[int unsigned];
    longint signed backlog[int unsigned];
    int unsigned outstanding[int unsigned];
    int unsigned outstanding_limit;
    int unsigned length_min;
    int unsigned length_max;
    int unsigned next_index;
    longint unsigned requested;
    longint unsigned answered;

    function new();
      outstanding_limit = 32;
      length_min = 4096;
      length_max = 4096;
      next_index = 0;
    endfunction

    // a backlog below 0 never runs out
    function void add(int unsigned connection, int unsigned traffic_class_value,
                      longint signed packets);
      connections.push_back(connection);
      traffic_class[connection] = traffic_class_value;
      backlog[connection] = packets;
      outstanding[connection] = 0;
    endfunction

    function bit next_request(output bit [TXREQ_WIDTH-1:0] record);
      int unsigned connection;
      for (int tried = 0; tried < connections.size(); tried++) begin
        connection = connections[next_index];
        next_index = (next_index + 1) % connections.size();
        if (backlog[connection] != 0 && outstanding[connection] < outstanding_limit) begin
          if (backlog[connection] > 0) backlog[connection]--;
          outstanding[connection]++;
          requested++;
          record = request_record(connection, $urandom_range(length_max, length_min),
                                  traffic_class[connection]);
          return 1;
        end
      end
      return 0;
    endfunction

    function void answer(bit [TXGNT_WIDTH-1:0] record);
      int unsigned connection;
      connection = record[TXGNT_CONN_LSB+:CONN_FIELD_WIDTH];
      if (outstanding.exists(connection) && outstanding[connection] != 0) begin
        outstanding[connection]--;
        answered++;
      end
    endfunction
  endclass

  // counts of a value, printed as a histogram
  class lcc_histogram;
    string name;
    longint unsigned counts[int];
    longint unsigned samples;
    int maximum;

    function new(string name);
      this.name = name;
      maximum   = 0;
      samples   = 0;
    endfunction

    function void add(int value);
      counts[value]++;
      samples++;
      if (samples == 1 || value > maximum) maximum = value;
    endfunction

    function int percentile(real fraction);
      longint unsigned running;
      running = 0;
      foreach (counts[v]) begin
        running += counts[v];
        if (real'(running) >= fraction * real'(samples)) return v;
      end
      return maximum;
    endfunction

    function void print();
      $display("%s: %0d samples, maximum %0d", name, samples, maximum);
      foreach (counts[v]) $display("  %6d  %0d", v, counts[v]);
    endfunction
  endclass

endpackage
