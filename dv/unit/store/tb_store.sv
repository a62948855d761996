`timescale 1ns / 1ps

class store_model;
  int num_conn;
  int num_paths;
  int trim_en;
  int mp_en;
  bit [342:0] profile;

  bit active[];
  bit [7:0] generation[];
  bit [2:0] class_index[];
  bit incarnation[];
  bit [1:0] state[];
  bit [1:0] linked[];
  int unsigned pending[];
  bit [21:0] cwnd[];
  bit [21:0] inflight[];
  bit [21:0] ai_count[];
  bit [23:0] srtt[];
  bit [19:0] min_rtt[];
  bit [15:0] min_start[];
  bit [15:0] ecn_fraction[];
  bit [13:0] last_decrease[];
  bit [31:0] next_release[];
  bit [31:0] pace[];
  bit [15:0] slots[][];
  int queue_node[][$];
  int queue_length[][$];
  bit [21:0] inflight_old[];
  bit [31:0] boundary[];
  bit [31:0] boundary_old[];
  bit [1:0] fire_count[];
  bit [19:0] due[];
  bit [2:0] backoff[];
  bit progress[];
  bit [3:0] probe_next[];
  bit [15:0] carried[];
  bit [15:0] exposed[];
  bit [15:0] heard[];
  bit [15:0] dormant[];
  bit probed[];
  bit [1:0] timer_linked[];
  int counts[30];
  // timed-out fires that found the stored backoff above BACKOFF_MAX
  int backoff_capped;

  // Grants set their slot's carried mark once the grant record shows the slot.
  // A feedback event applied after the grant and before the record clears the
  // mark first, so each slot keeps the order of its last clearing event.
  longint order;
  longint cleared[][];
  int mark_conn[$];
  longint mark_order[$];
  // position of an expected wheel insert: cycle of its push and source
  longint insert_key;
  longint insert_keys[$];

  // expected outputs
  bit [63:0] expect_record[3][$];
  bit [48:0] expect_insert[$];
  int expect_free[3][$];

  function new(int conns, int paths, int trim, int mp, bit [342:0] prof);
    num_conn = conns;
    num_paths = paths;
    trim_en = trim;
    mp_en = mp;
    profile = prof;
    active = new[conns];
    generation = new[conns];
    class_index = new[conns];
    incarnation = new[conns];
    state = new[conns];
    linked = new[conns];
    pending = new[conns];
    cwnd = new[conns];
    inflight = new[conns];
    ai_count = new[conns];
    srtt = new[conns];
    min_rtt = new[conns];
    min_start = new[conns];
    ecn_fraction = new[conns];
    last_decrease = new[conns];
    next_release = new[conns];
    pace = new[conns];
    slots = new[conns];
    queue_node = new[conns];
    queue_length = new[conns];
    inflight_old = new[conns];
    boundary = new[conns];
    boundary_old = new[conns];
    fire_count = new[conns];
    due = new[conns];
    backoff = new[conns];
    progress = new[conns];
    probe_next = new[conns];
    carried = new[conns];
    exposed = new[conns];
    heard = new[conns];
    dormant = new[conns];
    probed = new[conns];
    timer_linked = new[conns];
    cleared = new[conns];
    foreach (slots[c]) slots[c] = new[paths];
    foreach (cleared[c]) cleared[c] = new[paths];
  endfunction

  function bit [31:0] field(int lsb, int width);
    return 32'(profile >> lsb) & ((64'd1 << width) - 1);
  endfunction

  function bit [21:0] cwnd_eff(int c);
    bit [21:0] v = cwnd[c];
    if (v < field(0, 22)) v = field(0, 22);
    if (v > field(22, 22)) v = field(22, 22);
    return v;
  endfunction

  function bit [31:0] pace_eff(int c);
    bit [31:0] v = pace[c];
    if (v < field(196, 32)) v = field(196, 32);
    if (v > field(228, 32)) v = field(228, 32);
    return v;
  endfunction

  function bit [23:0] srtt_eff(int c);
    bit [19:0] f = field(82, 20);
    if (f == 0) f = 1;
    if (srtt[c] != 0 && srtt[c] < {f, 4'd0}) return {f, 4'd0};
    return srtt[c];
  endfunction

  function bit [31:0] later(bit [31:0] stored, bit [31:0] now);
    bit [31:0] d = stored - now;
    return d[31] ? now : stored;
  endfunction

  function bit wake(int c);
    return inflight[c] == 0 || (inflight[c] + queue_length[c][0] <= cwnd_eff(c));
  endfunction

  function bit [63:0] record(bit [1:0] kind, int c, bit [15:0] entropy, int length, bit [18:0] rel);
    return {rel, 14'(length), entropy, 13'(c), kind};
  endfunction

  // Inserts leave in the order of their push into the insert queue, so an
  // insert is placed by the key the testbench gives the operation.
  function void add_insert(int c, bit inc, bit [31:0] t);
    int position = expect_insert.size();
    while (position > 0 && insert_keys[position-1] > insert_key) position--;
    expect_insert.insert(position, {class_index[c], t, inc, 13'(c)});
    insert_keys.insert(position, insert_key);
    linked[c][inc] = 1'b1;
  endfunction

  function int used_paths();
    return mp_en ? ((field(268, 5) < num_paths) ? field(268, 5) : num_paths) : 1;
  endfunction

  function bit [15:0] entropy(int c, int slot, bit [3:0] epoch);
    return 16'(c * 40503) ^ {epoch, 4'(slot), epoch, 4'(slot)};
  endfunction

  function bit [19:0] tick(bit [31:0] t);
    return t[29:10];
  endfunction

  function void mark_grant(int slot);
    int c = mark_conn.pop_front();
    longint granted = mark_order.pop_front();
    if (cleared[c][slot] < granted) carried[c][slot] = 1'b1;
  endfunction

  function bit marks_pending(int c);
    foreach (mark_conn[i]) if (mark_conn[i] == c) return 1;
    return 0;
  endfunction

  function bit [19:0] period(int c);
    bit [23:0] product = 24'((srtt_eff(c) >> 4) * field(320, 4));
    longint unsigned base = product >> 10;
    longint unsigned value;
    if (base < field(304, 16)) base = field(304, 16);
    value = base << backoff[c];
    if (value > field(327, 16)) value = field(327, 16);
    return 20'(value);
  endfunction

  // timeout operation of node (c, inc) at time now
  function void timeout(int c, bit inc, bit [31:0] now);
    int used = used_paths();
    bit timed_out = 0;
    int target = -1;
    bit [19:0] next;
    bit [15:0] was_sent;
    order++;
    if (!active[c] || inc != incarnation[c]) begin
      timer_linked[c][inc] = 1'b0;
      return;
    end
    if (inflight[c] == 0) begin
      fire_count[c] = 0;
      carried[c] = 0;
      exposed[c] = 0;
      heard[c] = 0;
      dormant[c] = 0;
    end else begin
      inflight[c] -= inflight_old[c];
      inflight_old[c] = inflight[c];
      boundary_old[c] = boundary[c];
      boundary[c] = now + 32'd64;
      if (fire_count[c] != 2) fire_count[c]++;
      // path check: a slot is charged only for an exposed grant or its own
      // unanswered probe, and a dormant slot without feedback is checked
      begin
        bit [15:0] open_slots = 0;
        bit [15:0] candidate = 0;
        bit [15:0] idle_slots = 0;
        bit [15:0] next_dormant = 0;
        bit sent = 0;
        int probed_slot = (probe_next[c] + 15) % 16;
        for (int i = 0; i < used; i++) sent |= carried[c][i] || heard[c][i];
        for (int i = 0; i < used; i++) begin
          bit [15:0] slot = slots[c][i];
          bit charged = 0;
          if (!slot[15] && !exposed[c][i]) begin
            open_slots[i] = 1'b1;
            if (!heard[c][i] && dormant[c][i] && sent) candidate[i] = 1'b1;
            if (!heard[c][i] && !carried[c][i]) idle_slots[i] = 1'b1;
          end
          if (exposed[c][i]) begin
            slot[3:0] = 0;
            slot[15]  = 1'b1;
            charged   = 1;
            counts[24]++;
          end else if (probed[c] && i == probed_slot && slot[15]) charged = 1;
          if (charged) begin
            if (slot[14:12] != 7) slot[14:12] = slot[14:12] + 1;
            if (slot[14:12] >= field(301, 3)) begin
              slot[7:4] = slot[7:4] + 1;
              slot[3:0] = 0;
              slot[14:12] = 0;
              slot[11:8] = 0;
              slot[15] = 1'b1;
            end
          end
          slots[c][i] = slot;
        end
        if ((open_slots & ~candidate) == 0) candidate = 0;
        for (int i = 0; i < used; i++) begin
          if (candidate[i]) slots[c][i][15] = 1'b1;
          next_dormant[i] = idle_slots[i] && !candidate[i] && (sent || dormant[c][i]);
        end
        dormant[c] = next_dormant;
      end
      was_sent = carried[c] | heard[c];
      exposed[c] = 0;
      for (int i = 0; i < used; i++) exposed[c][i] = carried[c][i];
      carried[c] = 0;
      heard[c]   = 0;
      // connection check
      if (!progress[c]) begin
        timed_out = 1;
        cwnd[c] = field(0, 22);
        ai_count[c] = 0;
        if (backoff[c] > field(324, 3)) backoff_capped++;
        if (backoff[c] < field(324, 3)) backoff[c]++;
        else backoff[c] = 3'(field(324, 3));
        counts[23]++;
      end
      progress[c] = 0;
      // probe
      if (timed_out) begin
        for (int i = 0; i < used; i++)
        if (!slots[c][i][15] && (target < 0 || slots[c][i][3:0] > slots[c][target][3:0]))
          target = i;
      end
      probed[c] = 0;
      if (target < 0) begin
        bit every_probing = 1;
        for (int i = 0; i < used; i++) if (!slots[c][i][15]) every_probing = 0;
        for (int k = 0; k < 16; k++) begin
          int i = (probe_next[c] + k) % 16;
          if (i < used && slots[c][i][15] && (every_probing || !was_sent[i])) begin
            target = i;
            probe_next[c] = 4'(i + 1);
            probed[c] = 1;
            break;
          end
        end
      end
      if (target >= 0) begin
        bit [31:0] sent = now + 32'd64;
        expect_record[2].push_back(record(
                                   1, c, entropy(c, target, slots[c][target][7:4]), 0, sent[18:0]));
        counts[25]++;
      end
      // wake
      if (state[c] == 2 && (timed_out || wake(c))) begin
        state[c] = 1;
        add_insert(c, incarnation[c], later(next_release[c], now));
      end
    end
    // next fire
    next = due[c] + period(c);
    if (next == tick(now) || 20'(next - tick(now)) >= 20'h80000) next = tick(now) + period(c);
    due[c] = next;
  endfunction

  function void enq(int c, int length, bit [2:0] cls, int node, bit [31:0] now);
    bit [7:0] reason = 0;
    if (!active[c]) reason = 3;
    else if (cls != class_index[c]) reason = 4;
    else if (length > field(0, 22)) reason = 5;
    else if (pending[c] >= field(273, 12)) reason = 6;
    if (reason != 0) begin
      expect_record[0].push_back(record(2, c, {8'd0, reason}, length, 0));
      expect_free[1].push_back(node);
      counts[reason-1]++;
      return;
    end
    queue_node[c].push_back(node);
    queue_length[c].push_back(length);
    pending[c]++;
    if (state[c] == 0) begin
      if (wake(c)) begin
        state[c] = 1;
        add_insert(c, incarnation[c], later(next_release[c], now));
      end else begin
        state[c] = 2;
      end
    end
  endfunction

  function void rel(int c, bit inc, bit [31:0] now);
    int length;
    order++;
    if (!active[c] || inc != incarnation[c]) begin
      counts[19]++;
      linked[c][inc] = 1'b0;
      return;
    end
    linked[c][inc] = 1'b0;
    length = queue_length[c][0];
    if (inflight[c] + length <= cwnd_eff(c)) begin
      bit [31:0] release_time = later(next_release[c], now + 64);
      bit [31:0] product = 32'((64'(length) * pace_eff(c)) >> 16);
      if (inflight[c] == 0) progress[c] = 1'b1;
      mark_conn.push_back(c);
      mark_order.push_back(order);
      inflight[c] += length;
      next_release[c] = release_time + product;
      expect_record[1].push_back(record(0, c, 16'hxxxx, length, release_time[18:0]));
    end else if (inflight[c] == 0) begin
      expect_record[1].push_back(record(2, c, 16'd7, length, 0));
      counts[6]++;
    end else begin
      state[c] = 2;
      return;
    end
    expect_free[0].push_back(queue_node[c].pop_front());
    void'(queue_length[c].pop_front());
    pending[c]--;
    if (pending[c] == 0) state[c] = 0;
    else if (wake(c)) begin
      state[c] = 1;
      add_insert(c, incarnation[c], next_release[c]);
    end else state[c] = 2;
  endfunction

  function bit [31:0] pace_of(bit [23:0] s, bit [21:0] c);
    int k;
    bit [15:0] m;
    bit [6:0] i;
    longint unsigned y0;
    longint unsigned t;
    longint unsigned u;
    longint unsigned y1;
    longint unsigned p;
    if (s == 0) return field(196, 32);
    k  = $clog2(64'(c) + 1) - 1;
    m  = 16'(((64'(c) << (21 - k)) >> 6));
    i  = m[14:8];
    y0 = (64'd1 << 31) / ((64'd1 << 15) + 256 * i + 128);
    t  = m * y0;
    u  = ((64'd1 << 32) - t) >> 16;
    y1 = (y0 * u) >> 15;
    if (y1 > 65535) y1 = 65535;
    p = (64'(s) * y1) >> (4 + k);
    if (p > 64'hffffffff) p = 64'hffffffff;
    if (p < field(196, 32)) p = field(196, 32);
    if (p > field(228, 32)) p = field(228, 32);
    return 32'(p);
  endfunction

  function void fb(bit [127:0] r, bit [31:0] now, bit [19:0] horizon);
    int c = r[12:0];
    bit [31:0] echo = r[95:64];
    int bucket;
    bit [21:0] remainder;
    bit [2:0] kind = r[27:25];
    int path = r[24:21];
    bit [19:0] acked = r[47:28];
    int packets = r[55:48];
    int marks = r[63:56];
    bit [31:0] d = now - r[95:64];
    bit sample_ok;
    bit [19:0] sample;
    bit [23:0] srtt_pre;
    bit [15:0] ecn_pre;
    bit [21:0] ce;
    bit [21:0] credit;
    int x;
    bit [15:0] slot;
    int e;
    if (c >= num_conn) begin
      counts[8]++;
      return;
    end
    if (kind > 2) begin
      counts[9]++;
      return;
    end
    if (kind == 2 && !trim_en) begin
      counts[10]++;
      return;
    end
    sample_ok = 0;
    if (kind != 2) begin
      if (d[31]) counts[11]++;
      else if (d >= horizon) counts[12]++;
      else begin
        sample_ok = 1;
        sample = d[19:0];
      end
    end
    if (!active[c]) begin
      counts[13]++;
      return;
    end
    if (r[20:13] != generation[c]) begin
      counts[14]++;
      return;
    end
    if (path >= (mp_en ? field(268, 5) : 1)) begin
      counts[15]++;
      return;
    end
    order++;
    // bucket by echo: 0 new, 1 old, 2 written off
    if (fire_count[c] == 0 || !(32'(echo - boundary[c]) >> 31)) bucket = 0;
    else if (fire_count[c] == 1 || !(32'(echo - boundary_old[c]) >> 31)) bucket = 1;
    else bucket = 2;
    remainder = bucket == 0 ? inflight[c] - inflight_old[c] : bucket == 1 ? inflight_old[c] : 0;
    // path marks, by the period of the answered grant
    if (bucket == 0) begin
      carried[c][path] = 1'b0;
      heard[c][path]   = 1'b1;
      cleared[c][path] = order;
    end
    if (fire_count[c] < 2 || !(32'(echo - boundary_old[c]) >> 31)) exposed[c][path] = 1'b0;
    srtt_pre = srtt_eff(c);
    ecn_pre  = ecn_fraction[c];
    // delay
    if (sample_ok) begin
      bit [19:0] f = field(82, 20);
      if (f == 0) f = 1;
      if (sample < f) begin
        counts[17]++;
        sample_ok = 0;
      end
    end
    if (sample_ok) begin
      bit [15:0] w = now[25:10];
      if (min_rtt[c] == 0 || 16'(w - min_start[c]) >= field(180, 16)) begin
        min_rtt[c]   = sample;
        min_start[c] = w;
      end else if (sample < min_rtt[c]) min_rtt[c] = sample;
      if (64'(sample) > 64'(field(128, 4)) * min_rtt[c]) counts[18]++;
      else if (srtt[c] == 0) srtt[c] = {sample, 4'd0};
      else srtt[c] = srtt_pre - (srtt_pre >> field(122, 3)) + ({sample, 4'd0} >> field(122, 3));
    end
    // ecn
    e = marks < packets ? marks : packets;
    if (kind == 1 && e == 0) e = 1;
    if (kind != 2 && packets > 0) begin
      int s = e * (65535 / packets);
      ecn_fraction[c] = ecn_fraction[c] - (ecn_fraction[c] >> field(125, 3)) +
          16'(s >> field(125, 3));
    end
    // path slot
    slot = slots[c][path];
    begin
      int score = slot[3:0];
      int bad = slot[14:12];
      bit probing = slot[15];
      bit penalty_event = (kind == 2) || e > 0;
      int used = used_paths();
      int others_live = 0;
      for (int i = 0; i < used; i++) if (i != path && !slots[c][i][15]) others_live++;
      if (!penalty_event && probing) begin
        // only the probe of the last active fire is acknowledged
        if (echo == boundary[c]) begin
          if (score < field(285, 4)) score = field(285, 4);
          bad     = 0;
          probing = 0;
        end
      end else if (!penalty_event) begin
        score = score + field(289, 4);
        if (score > 15) score = 15;
        bad = 0;
      end else begin
        score = score - (kind == 2 ? field(297, 4) : field(293, 4));
        if (score < 0) score = 0;
        if (kind == 2 && bad < 7) bad++;
        // a marked answer to the probe ends probing as well
        if (kind != 2 && probing && echo == boundary[c]) probing = 0;
      end
      if (kind == 2 && bad >= field(301, 3) && !(used > 1 && !probing && others_live == 0)) begin
        slot[7:4] = slot[7:4] + 1;
        score = 0;
        bad = 0;
        probing = 1;
      end
      slot[15] = probing;
      slot[3:0] = score;
      slot[14:12] = bad;
      slots[c][path] = slot;
    end
    // law
    begin
      int excess;
      int xd;
      int xe;
      bit eligible;
      bit decrease;
      bit below;
      bit marked;
      excess = 0;
      if (srtt_pre != 0) begin
        excess = int'(srtt_pre >> 4) - int'(field(102, 20));
        if (excess < 0) excess = 0;
        if (excess > 65535) excess = 65535;
      end
      below = srtt_pre == 0 || (srtt_pre >> 4) < field(102, 20);
      xd = (excess * longint'(field(148, 16))) >> 16;
      xe = (longint'(ecn_pre) * field(164, 16)) >> 24;
      marked = kind != 2 && e > 0;
      if (kind == 2) x = field(140, 8);
      else begin
        x = marked ? xd + xe : xd;
        if (x > field(132, 8)) x = field(132, 8);
      end
      eligible = srtt_pre == 0 || 24'(now[23:0] - {last_decrease[c], 10'd0}) >= (srtt_pre >> 4) + 1023;
      ce = cwnd_eff(c);
      credit = acked < remainder ? acked : remainder;
      if (bucket == 2) counts[26]++;
      else if (acked > remainder) counts[16]++;
      inflight[c] -= credit;
      if (bucket == 1) inflight_old[c] -= credit;
      if (kind != 2 && credit > 0) begin
        progress[c] = 1'b1;
        backoff[c]  = 0;
      end
      decrease = eligible && x > 0;
      if (decrease) begin
        longint unsigned v = (longint'(ce) * (256 - x)) >> 8;
        if (v < field(0, 22)) v = field(0, 22);
        cwnd[c] = 22'(v);
        ai_count[c] = 0;
        last_decrease[c] = now[23:10];
      end else if (kind != 2 && !marked && x == 0 && below) begin
        longint unsigned a = longint'(ai_count[c]) + credit;
        if (a >= ce) begin
          longint unsigned n = longint'(ce) + field(66, 16);
          if (n > field(22, 22)) n = field(22, 22);
          cwnd[c] = 22'(n);
          a = a - ce;
          if (a > 22'h3fffff) a = 22'h3fffff;
          ai_count[c] = 22'(a);
        end else begin
          cwnd[c] = ce;
          ai_count[c] = 22'(a);
        end
      end else cwnd[c] = ce;
    end
    pace[c] = pace_of(srtt_eff(c), cwnd[c]);
    if (state[c] == 2 && pending[c] > 0 && wake(c)) begin
      state[c] = 1;
      add_insert(c, incarnation[c], later(next_release[c], now));
    end
  endfunction

  function bit cmd(bit [1:0] op, int c, bit [2:0] cls, bit [31:0] now, output bit [447:0] data);
    order++;
    if (op == 3) begin
      data = {
        12'd0,
        due[c],
        boundary_old[c],
        boundary[c],
        exposed[c],
        carried[c],
        heard[c],
        4'd0,
        timer_linked[c],
        probe_next[c],
        fire_count[c],
        progress[c],
        backoff[c],
        10'd0,
        inflight_old[c],
        next_release[c],
        pace_eff(c),
        ai_count[c][15:0],
        ecn_fraction[c],
        12'd0,
        min_rtt[c],
        8'd0,
        srtt_eff(c),
        10'd0,
        inflight[c],
        10'd0,
        cwnd_eff(c),
        4'd0,
        12'(pending[c]),
        1'b0,
        state[c],
        incarnation[c],
        class_index[c],
        generation[c],
        active[c]
      };
      return 1;
    end
    if (op == 1) begin
      if (active[c] || linked[c][!incarnation[c]]) return 0;
      active[c] = 1;
      generation[c]++;
      class_index[c] = cls;
      incarnation[c] = !incarnation[c];
      state[c] = 0;
      cwnd[c] = field(44, 22);
      cwnd[c] = cwnd_eff(c);
      inflight[c] = 0;
      ai_count[c] = 0;
      srtt[c] = 0;
      min_rtt[c] = 0;
      min_start[c] = 0;
      ecn_fraction[c] = 0;
      last_decrease[c] = now[23:10] - 14'h2000;
      next_release[c] = now;
      pace[c] = field(196, 32);
      foreach (slots[c][i]) slots[c][i] = {12'd0, 4'(field(285, 4))};
      pending[c] = 0;
      inflight_old[c] = 0;
      boundary[c] = 0;
      boundary_old[c] = 0;
      fire_count[c] = 0;
      backoff[c] = 0;
      progress[c] = 0;
      probe_next[c] = 0;
      carried[c] = 0;
      exposed[c] = 0;
      heard[c] = 0;
      dormant[c] = 0;
      probed[c] = 0;
      due[c] = tick(now) + 20'(field(304, 16));
      timer_linked[c][incarnation[c]] = 1'b1;
      return 1;
    end
    if (op == 2) begin
      if (!active[c]) return 0;
      active[c] = 0;
      generation[c]++;
      state[c] = 0;
      while (queue_node[c].size() > 0) begin
        expect_record[2].push_back(record(2, c, 16'd8, queue_length[c].pop_front(), 0));
        expect_free[2].push_back(queue_node[c].pop_front());
        counts[7]++;
      end
      pending[c] = 0;
      return 1;
    end
    return 0;
  endfunction
endclass

module tb_store;
`ifdef STORE_FULL_SIZE
  localparam NUM_CONN = 8192;
  localparam NUM_PATHS = 16;
  localparam NUM_REQ = 4096;
`elsif STORE_MID_SIZE
  localparam NUM_CONN = 1024;
  localparam NUM_PATHS = 4;
  localparam NUM_REQ = 512;
`else
  localparam NUM_CONN = 64;
  localparam NUM_PATHS = 4;
  localparam NUM_REQ = 64;
`endif
  localparam CONN_BITS = $clog2(NUM_CONN);
  localparam POOL_WIDTH = $clog2(NUM_REQ);
  localparam NODE_WIDTH = CONN_BITS + 1;
  localparam HORIZON = 20'd500000;
  // A command starts within 100 cycles of its CMD_CTRL write, and the CSR
  // block hands it to s_cmd 2 cycles after the write handshake.
  localparam CMD_START_BOUND = 98;

  bit clk;
  bit rst;
  always #1 clk = !clk;

  logic [63:0] now_ns;
  logic s_enq_valid;
  wire s_enq_ready;
  logic [12:0] s_enq_conn;
  logic [13:0] s_enq_length;
  logic [2:0] s_enq_class;
  logic [POOL_WIDTH-1:0] s_enq_node;
  logic s_fb_valid;
  wire s_fb_ready;
  wire s_fb_hold;
  logic [159:0] s_fb_data;
  logic s_rel_valid;
  wire s_rel_ready;
  logic [NODE_WIDTH-1:0] s_rel_node;
  logic s_cmd_valid;
  wire s_cmd_ready;
  logic [1:0] s_cmd_op;
  logic [12:0] s_cmd_conn;
  logic [2:0] s_cmd_class;
  wire cmd_done;
  wire cmd_refused;
  wire [14*32-1:0] cmd_read_data;
  wire m_insert_valid;
  logic m_insert_ready;
  wire [NODE_WIDTH-1:0] m_insert_node;
  wire [31:0] m_insert_time;
  wire [2:0] m_insert_class;
  wire [2:0] out_reserve;
  wire [2:0] out_cancel;
  wire [2:0] out_push;
  wire [191:0] out_push_data;
  logic [2:0] out_credit_ok;
  logic [1:0] out_credit_two;
  wire [2:0] free_valid;
  wire [3*POOL_WIDTH-1:0] free_node;
  wire [29:0] count_increment;
  wire [4:0] path_timeout_count;
  wire fb_window_valid;
  wire [15:0] fb_window_sequence;
  wire init_done;
  bit [342:0] profile;
  // the profile of every class after BACKOFF_MAX is lowered
  bit [342:0] profile_lowered;
  logic [7:0] profile_select;
  // With +intake_earlier an intake stands in front of s_enq during the random
  // traffic: a command's handshake marks the next zero to three arrivals as
  // taken before it, and the intake reports a request of the command's
  // connection among them until they have all arrived, whichever connection
  // they turn out to be of. Outside that traffic it drops them, as intake
  // rejects would leave. With +intake_own as well, the arrivals it marks are
  // of the command's connection.
  bit intake_emulated;
  bit intake_own;
  bit intake_traffic;
  logic [1:0] earlier_left;
  logic [CONN_BITS-1:0] intake_conn;
  wire intake_earlier = earlier_left != 2'd0;

  always @(posedge clk) begin
    if (rst || !intake_traffic) earlier_left <= 2'd0;
    else if (s_cmd_valid && s_cmd_ready) earlier_left <= 2'($urandom_range(3));
    else if (s_enq_valid && s_enq_ready && intake_earlier) earlier_left <= earlier_left - 2'd1;
    if (s_cmd_valid && s_cmd_ready) intake_conn <= s_cmd_conn[CONN_BITS-1:0];
  end

  lcc_conn_store #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .init_done         (init_done),
      .now_ns            (now_ns),
      .rtt_horizon       (HORIZON),
      .profile_select    (profile_select),
      .profile_buffer0   ({8{profile}}),
      .profile_buffer1   ({8{profile_lowered}}),
      .s_enq_valid       (s_enq_valid),
      .s_enq_ready       (s_enq_ready),
      .s_enq_conn        (s_enq_conn),
      .s_enq_length      (s_enq_length),
      .s_enq_class       (s_enq_class),
      .s_enq_node        (s_enq_node),
      .s_enq_earlier     (intake_earlier),
      .intake_earlier    (intake_earlier),
      .s_fb_valid        (s_fb_valid),
      .s_fb_ready        (s_fb_ready),
      .s_fb_data         (s_fb_data),
      .s_fb_behind       (1'b0),
      .s_fb_hold         (s_fb_hold),
      .s_rel_valid       (s_rel_valid),
      .s_rel_ready       (s_rel_ready),
      .s_rel_node        (s_rel_node),
      .s_cmd_valid       (s_cmd_valid),
      .s_cmd_ready       (s_cmd_ready),
      .s_cmd_op          (s_cmd_op),
      .s_cmd_conn        (s_cmd_conn),
      .s_cmd_class       (s_cmd_class),
      .cmd_done          (cmd_done),
      .cmd_refused       (cmd_refused),
      .cmd_read_data     (cmd_read_data),
      .s_scrub_valid     ('0),
      .s_scrub_ready     (),
      .s_scrub_urgent    ('0),
      .s_scrub_addr      ('0),
      .m_insert_valid    (m_insert_valid),
      .m_insert_ready    (m_insert_ready),
      .m_insert_node     (m_insert_node),
      .m_insert_time     (m_insert_time),
      .m_insert_class    (m_insert_class),
      .out_reserve       (out_reserve),
      .out_cancel        (out_cancel),
      .out_push          (out_push),
      .out_push_data     (out_push_data),
      .out_credit_ok     (out_credit_ok),
      .out_credit_two    (out_credit_two),
      .free_valid        (free_valid),
      .free_node         (free_node),
      .count_increment   (count_increment),
      .path_timeout_count(path_timeout_count),
      .fb_window_valid   (fb_window_valid),
      .fb_window_sequence(fb_window_sequence)
  );

  store_model model;
  int errors;
  int cycle;
  int checked[string];
  int dut_counts[30];
  int node_pool[$];
  int calendar_node[$];
  int calendar_due[$];
  bit expect_cmd_refused[$];
  bit expect_cmd_read[$];
  bit [447:0] expect_cmd_data[$];
  bit [255:0] expect_row[$];
  int fb_accept_cycle[int];
  int fb_accept_held[int];
  int fb_accept_conn[int];
  int fb_latency_max;
  int fb_latency_hist[int];
  int hot[8];
  int run_cycles;
  int credit_mode;
  bit [31:0] seed;
  int focus;
  int focus_arrival[$];
  bit focus_feedback;
  int hold_node;
  bit reopen_held;
  int close_accept;
  int open_accept;
  int cmd_accept;
  int cmd_held_conn;
  int cmd_held_cycles[int];
  int cmd_wait_max;
  int cmd_done_cycle;
  bit cmd_done_refused;
  bit check_command_wait;
  int rto_min;
  int rto_multiple;
  int rto_max;
  int backoff_low;
  int lower_cycle;
  int quiet_conns;
  bit release_turns;
  bit hold_calendar;
  bit last_live;
  bit feedback_held;

  function automatic void error(string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic int rnd(int n);
    return $urandom % n;
  endfunction

  function automatic int pick_conn();
    if (rnd(10) < 8) return hot[rnd(8)];
    return rnd(NUM_CONN);
  endfunction

  // stimulus and checks, sampled at the clock edge before it updates the design
  // Every open connection's timer fires within FIRE_SLACK ticks of its due
  // tick. The slack covers the wheel's append bound, the TMOs ahead of it
  // and a stretch of 500 cycles without output credits.
  localparam bit [19:0] FIRE_SLACK = 20'd8;

  // output reservations not yet taken by a push or a cancel, by source
  int reserved[3];

  function automatic void check_fire_times();
    bit [19:0] late;
    for (int c = 0; c < NUM_CONN; c++) begin
      late = model.tick(now_ns[31:0]) - model.due[c];
      if (model.active[c] && model.timer_linked[c][model.incarnation[c]] && late > FIRE_SLACK &&
          late < 20'h80000)
        error($sformatf(
              "timer of connection %0d not fired %0d ticks after its due tick %0d",
              c,
              late,
              model.due[c]
              ));
    end
  endfunction

  // Every class switches to the profile with the lower BACKOFF_MAX. An
  // operation takes the profile selection of its issue cycle, so the model
  // changes its profile after the operations issued in this cycle.
  task automatic lower_backoff_max();
    int above = 0;
    for (int c = 0; c < NUM_CONN; c++)
      if (model.active[c] && model.backoff[c] > backoff_low) above++;
    $display("BACKOFF_MAX lowered to %0d in cycle %0d, %0d connections above it", backoff_low,
             cycle, above);
    profile_select <= 8'hff;
    model.profile = profile_lowered;
  endtask

  task automatic step_checks();
    bit [447:0] data;
    if (cycle % 64 == 0) check_fire_times();
    // Cycles in which feedback of a waiting command's connection may wait at
    // issue, and those in which an earlier arrival holds the command back,
    // come from the store checker, which tracks the arrivals ahead of it.
    if (dut.u_conn_store_checker.fb_held_now) cmd_held_cycles[cmd_held_conn]++;
    // the same for a timeout operation that has waited 64 cycles with its credits
    if (dut.u_issue.u_maint.tmo_holds_fb) cmd_held_cycles[int'(dut.tmo_conn)]++;
    // model application in issue order; inserts of FB, ENQ and REL are pushed
    // at stage 10 and those of a timeout operation at stage 6
    if (dut.fb_issue) begin
      model.insert_key = 4 * longint'(cycle + 10);
      model.fb(dut.fb_issue_data[127:0], dut.fb_issue_data[159:128], HORIZON);
    end
    if (dut.enq_issue) begin
      bit [CONN_BITS-2+14+3+POOL_WIDTH-1:0] e = dut.enq_issue_entry;
      model.insert_key = 4 * longint'(cycle + 10) + 1;
      if ({e[CONN_BITS-3:0], dut.enq_issue_bank} == focus) begin
        int arrival = focus_arrival.pop_front();
        if (close_accept >= 0 && open_accept < 0 && arrival > close_accept + 16 && model.active[focus])
          error($sformatf(
                "request of cycle %0d issued before the close of cycle %0d", arrival, close_accept
                ));
      end
      model.enq({e[CONN_BITS-3:0], dut.enq_issue_bank}, e[CONN_BITS-2+:14], e[CONN_BITS+12+:3],
                e[CONN_BITS+15+:POOL_WIDTH], now_ns[31:0]);
    end
    if (dut.rel_issue) begin
      int c = dut.rel_issue_node[CONN_BITS-1:0];
      int count_before = model.expect_record[1].size();
      bit [255:0] row = '0;
      model.insert_key = 4 * longint'(cycle + 10) + 2;
      for (int i = 0; i < NUM_PATHS; i++) row[16*i+:16] = model.slots[c][i];
      model.rel(c, dut.rel_issue_node[CONN_BITS], now_ns[31:0]);
      if (model.expect_record[1].size() > count_before) expect_row.push_back(row);
    end
    if (dut.tmo_issue) begin
      int c = dut.tmo_conn;
      if (model.marks_pending(c))
        error($sformatf("timeout operation of connection %0d before its grant records", c));
      model.insert_key = 4 * longint'(cycle + 6) + 3;
      model.timeout(c, dut.u_timeout.pending_node_reg[CONN_BITS], now_ns[31:0]);
      checked["timeout"]++;
    end
    if (dut.cmd_issue) begin
      bit ok;
      if (model.marks_pending(dut.u_maint.cmd_conn_reg))
        error($sformatf(
              "command on connection %0d before its grant records", dut.u_maint.cmd_conn_reg));
      if (cycle - cmd_accept > cmd_wait_max) cmd_wait_max = cycle - cmd_accept;
      if (check_command_wait &&
          cycle - cmd_accept - dut.u_conn_store_checker.cmd_held_back_cycles > CMD_START_BOUND)
        error($sformatf(
              "command accepted in cycle %0d issued after %0d cycles, %0d of them with an earlier arrival held back",
              cmd_accept,
              cycle - cmd_accept,
              dut.u_conn_store_checker.cmd_held_back_cycles
              ));
      ok = model.cmd(
          dut.u_maint.cmd_op_reg,
          dut.u_maint.cmd_conn_reg,
          dut.u_maint.cmd_class_reg,
          dut.u_maint.cmd_time_reg,
          data
      );
      expect_cmd_refused.push_back(!ok);
      expect_cmd_read.push_back(dut.u_maint.cmd_op_reg == 3);
      expect_cmd_data.push_back(data);
    end
    // each push or cancel of a source takes one of its reservations
    for (int i = 0; i < 3; i++) begin
      reserved[i] += out_reserve[i];
      if (out_push[i] || out_cancel[i]) begin
        if (reserved[i] == 0)
          error($sformatf("record pushed or cancelled on source %0d without a reservation", i + 1));
        else reserved[i]--;
      end
    end
    // records
    for (int i = 0; i < 3; i++) begin
      if (out_push[i]) begin
        bit [63:0] got = out_push_data[64*i+:64];
        if (model.expect_record[i].size() == 0)
          error($sformatf("unexpected record on source %0d: %h", i + 1, got));
        else begin
          bit [63:0] want = model.expect_record[i].pop_front();
          if (i == 1 && want[1:0] == 0) begin
            bit [255:0] row = expect_row.pop_front();
            bit [15:0] entropy = got[30:15] ^ 16'(got[14:2] * 40503);
            int slot = entropy[3:0];
            int used = model.used_paths();
            int weight[16];
            int total = 0;
            int live = 0;
            // selection weights: score, 0 while probing, then 1 for the
            // live slots, then 1 for every used slot
            for (int k = 0; k < used; k++) begin
              weight[k] = row[16*k+15] ? 0 : row[16*k+:4];
              total += weight[k];
              live += !row[16*k+15];
            end
            for (int k = 0; k < used; k++) if (total == 0) weight[k] = live == 0 || !row[16*k+15];
            if (entropy[7:0] != entropy[15:8] || slot >= used || entropy[7:4] != row[16*slot+4+:4] ||
                weight[slot] == 0)
              error($sformatf("grant entropy %h names no usable slot (row %h)", got[30:15], row));
            else model.mark_grant(slot);
            want[30:15] = got[30:15];
            checked["grant"]++;
          end
          if (got !== want) error($sformatf("source %0d record %h, expected %h", i + 1, got, want));
          checked["record"]++;
        end
      end
      if (free_valid[i]) begin
        int node = free_node[POOL_WIDTH*i+:POOL_WIDTH];
        if (model.expect_free[i].size() == 0)
          error($sformatf("unexpected free %0d on port %0d", node, i));
        else if (model.expect_free[i].pop_front() != node)
          error($sformatf("free port %0d node %0d", i, node));
        node_pool.push_back(node);
        checked["free"]++;
      end
    end
    // wheel inserts
    if (m_insert_valid && m_insert_ready) begin
      bit [48:0] got = {
        m_insert_class, m_insert_time, m_insert_node[CONN_BITS], 13'(m_insert_node[CONN_BITS-1:0])
      };
      if (model.expect_insert.size() == 0) error("unexpected insert");
      else begin
        bit [48:0] want = model.expect_insert.pop_front();
        void'(model.insert_keys.pop_front());
        if (got != want) error($sformatf("insert %h, expected %h", got, want));
      end
      calendar_node.push_back(m_insert_node);
      calendar_due.push_back(cycle + 2 + rnd(40));
      checked["insert"]++;
    end
    // commands
    if (cmd_refused && !cmd_done) error("command refused without done");
    if (s_cmd_valid && s_cmd_ready) begin
      cmd_accept = cycle;
      cmd_held_conn = s_cmd_conn;
    end
    if (s_enq_valid && s_enq_ready && s_enq_conn == focus) focus_arrival.push_back(cycle);
    if (s_enq_valid && s_enq_ready && intake_earlier && s_enq_conn == 13'(intake_conn))
      checked["own earlier arrival"]++;
    if (cmd_done) begin
      cmd_done_cycle   = cycle;
      cmd_done_refused = cmd_refused;
      if (expect_cmd_refused.size() == 0) begin
        if (!cmd_refused) error("unexpected command completion");
      end else begin
        bit want_refused = expect_cmd_refused.pop_front();
        bit want_read = expect_cmd_read.pop_front();
        bit [447:0] want_data = expect_cmd_data.pop_front();
        if (cmd_refused != want_refused)
          error($sformatf("command refused %0d, expected %0d", cmd_refused, want_refused));
        if (want_read && cmd_done && cmd_read_data != want_data)
          error($sformatf("READ data\n  got  %h\n  want %h", cmd_read_data, want_data));
        checked["command"]++;
      end
    end
    for (int i = 0; i < 30; i++) dut_counts[i] += count_increment[i];
    dut_counts[24] += path_timeout_count;
    if (cycle == lower_cycle) lower_backoff_max();
    // feedback latency from the handshake on s_fb
    if (s_fb_valid && s_fb_ready) begin
      fb_accept_cycle[dut.u_issue.u_pick.fb_accept_count_reg] = cycle;
      fb_accept_held[dut.u_issue.u_pick.fb_accept_count_reg] = cmd_held_cycles[int'(s_fb_data[12:0])];
      fb_accept_conn[dut.u_issue.u_pick.fb_accept_count_reg] = s_fb_data[12:0];
    end
    if (fb_window_valid) begin
      int latency = cycle - fb_accept_cycle[fb_window_sequence];
      int budget = 11 + cmd_held_cycles[fb_accept_conn[fb_window_sequence]] -
          fb_accept_held[fb_window_sequence];
      fb_latency_hist[latency]++;
      if (latency > fb_latency_max) fb_latency_max = latency;
      if (latency > budget)
        error($sformatf(
              "feedback %0d of connection %0d took %0d cycles to its window update",
              fb_window_sequence,
              fb_accept_conn[fb_window_sequence],
              latency
              ));
    end
  endtask

  task automatic drive(bit traffic, bit commands);
    // arrival client
    if (!s_enq_valid || s_enq_ready) begin
      s_enq_valid <= 0;
      if ((traffic || focus >= 0) && rnd(10) < 5 && node_pool.size() > 0) begin
        int c = focus >= 0 ? focus : pick_conn();
        int idx = rnd(node_pool.size());
        // the next arrival of an intake that held the command's connection
        if (intake_own && focus < 0) begin
          if (s_cmd_valid && s_cmd_ready) c = int'(s_cmd_conn);
          else if (intake_earlier) c = int'(intake_conn);
        end
        s_enq_valid <= 1;
        s_enq_conn <= 13'(c);
        s_enq_length <= 14'(focus >= 0 ? 4096 + rnd(
            4096
        ) : rnd(
            10
        ) == 0 ? 8193 + rnd(
            1000
        ) : 64 + rnd(
            9000
        ));
        s_enq_class <= rnd(20) == 0 ? 3'(rnd(8)) : model.class_index[c];
        s_enq_node <= POOL_WIDTH'(node_pool[idx]);
        node_pool.delete(idx);
      end
    end
    // feedback client
    if (!feedback_held && (!s_fb_valid || s_fb_ready)) begin
      s_fb_valid <= 0;
      // a record shown now passed its handshake in the cycle before
      if ((traffic || focus_feedback) && !s_fb_hold && rnd(10) < 6) begin
        int c = focus_feedback ? focus : pick_conn();
        bit [127:0] r;
        int kind;
        // the last quiet_conns connections get no feedback, so their fires time out
        while (!focus_feedback && c >= NUM_CONN - quiet_conns) c = rnd(NUM_CONN - quiet_conns);
        kind = rnd(100);
        r = '0;
        r[12:0] = 13'(rnd(50) == 0 ? NUM_CONN + rnd(100) : c);
        r[20:13] = rnd(10) == 0 ? 8'(rnd(256)) : model.generation[c];
        r[24:21] = rnd(20) == 0 ? 4'(rnd(16)) : 4'(rnd(NUM_PATHS));
        r[27:25] = kind < 70 ? 0 : kind < 85 ? 1 : kind < 97 ? 2 : 3'(3 + rnd(5));
        r[47:28] = 20'(rnd(12000));
        r[55:48] = 8'(rnd(9));
        r[63:56] = 8'(rnd(4) == 0 ? rnd(10) : 0);
        r[95:64] = now_ns[31:0] + 1 - 32'(rnd(20) == 0 ? rnd(800000) : 500 + rnd(30000)) +
            (rnd(40) == 0 ? 32'd40000 : 32'd0);
        s_fb_valid <= 1;
        s_fb_data  <= {now_ns[31:0] + 32'd1, r};
      end
    end
    // release client: the testbench stands in for the calendar
    if (!s_rel_valid || s_rel_ready) begin
      s_rel_valid <= 0;
      foreach (calendar_due[i]) begin
        if (hold_calendar) break;
        if (calendar_due[i] <= cycle && calendar_node[i] != hold_node && rnd(4) != 0) begin
          s_rel_valid <= 1;
          s_rel_node  <= NODE_WIDTH'(calendar_node[i]);
          calendar_node.delete(i);
          calendar_due.delete(i);
          break;
        end
      end
    end
    // maintenance client
    if (!s_cmd_valid || s_cmd_ready) begin
      s_cmd_valid <= 0;
      if (commands && rnd(60) == 0) begin
        int c = pick_conn();
        int op = rnd(10);
        s_cmd_valid <= 1;
        s_cmd_op <= op < 3 ? 2'd2 : op < 7 ? 2'd1 : 2'd3;
        s_cmd_conn <= 13'(c);
        s_cmd_class <= 3'(rnd(8));
      end
    end
    m_insert_ready <= rnd(20) != 0;
    // credits: long stretches low, then restored
    if (cycle % 500 == 0) credit_mode = focus >= 0 ? 3 : rnd(4);
    // room for two records only where there is room for one
    case (credit_mode)
      0: begin
        out_credit_ok  <= 3'b111;
        out_credit_two <= 2'b11;
      end
      1: begin
        bit [2:0] credit = 3'(rnd(8));
        out_credit_ok  <= credit;
        out_credit_two <= credit[1:0] & 2'(rnd(4));
      end
      2: begin
        out_credit_ok  <= 3'b000;
        out_credit_two <= 2'b00;
      end
      default: begin
        bit [2:0] credit = {rnd(4) != 0, rnd(4) != 0, rnd(4) != 0};
        out_credit_ok  <= credit;
        out_credit_two <= credit[1:0] & {rnd(3) != 0, rnd(3) != 0};
      end
    endcase
  endtask

  // A port that stays busy ends the run, since a command that never completes
  // would otherwise hold the test until its wall-clock limit.
  task automatic command(bit [1:0] op, int c, bit [2:0] cls);
    int start;
    @(posedge clk);
    start = cycle;
    while (!s_cmd_ready) begin
      @(posedge clk);
      if (cycle > start + 2000) $fatal(1, "maintenance port busy for 2000 cycles");
    end
    s_cmd_valid <= 1;
    s_cmd_op <= op;
    s_cmd_conn <= 13'(c);
    s_cmd_class <= cls;
  endtask

  task automatic focus_command(bit [1:0] op, bit [2:0] cls, output int accepted);
    int start = cycle;
    do begin
      @(posedge clk);
      drive(0, 0);
    end while (!s_cmd_ready && cycle < start + 2000);
    if (!s_cmd_ready) error("maintenance port busy for 2000 cycles");
    s_cmd_valid <= 1;
    s_cmd_op <= op;
    s_cmd_conn <= 13'(focus);
    s_cmd_class <= cls;
    accepted = cycle + 1;
    cmd_done_cycle = -1;
    do begin
      @(posedge clk);
      drive(0, 0);
    end while (cmd_done_cycle < 0 && cycle < accepted + 2000);
    if (cmd_done_cycle < 0)
      error($sformatf("command %0d of cycle %0d never completed", op, accepted));
  endtask

  // close of a parked connection with a full queue and random output credits, then open
  task automatic close_full_queue();
    int accepted;
    int close_done;
    close_accept = -1;
    open_accept = -1;
    focus = hot[1];
    credit_mode = 3;
    if (model.active[focus]) focus_command(2, 0, accepted);
    focus_command(1, 3'd1, accepted);
    if (cmd_done_refused) begin
      repeat (200) begin
        @(posedge clk);
        drive(0, 0);
      end
      focus_command(1, 3'd1, accepted);
    end
    if (cmd_done_refused || !model.active[focus]) error("focus connection did not open");
    while (model.pending[focus] < model.field(
        273, 12
    ) || model.state[focus] != 2) begin
      @(posedge clk);
      drive(0, 0);
      if (cycle > accepted + 5000) begin
        error("focus connection did not fill its queue");
        break;
      end
    end
    repeat (100) begin
      @(posedge clk);
      drive(0, 0);
    end
    $display("focus connection %0d: %0d pending, inflight %0d, cwnd %0d", focus,
             model.pending[focus], model.inflight[focus], model.cwnd[focus]);
    focus_command(2, 0, close_accept);
    close_done = cmd_done_cycle;
    if (close_done - close_accept > 120)
      error($sformatf("close took %0d cycles", close_done - close_accept));
    open_accept = cycle;
    focus_command(1, 3'd1, open_accept);
    $display("close took %0d cycles, open took %0d cycles", close_done - close_accept,
             cmd_done_cycle - open_accept);
    if (cmd_done_cycle - open_accept > 64)
      error($sformatf("open took %0d cycles", cmd_done_cycle - open_accept));
    focus = -1;
    repeat (100) begin
      @(posedge clk);
      drive(0, 0);
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      drive(0, 0);
    end
  endtask

  task automatic open_focus();
    int accepted;
    focus_command(1, 3'd1, accepted);
    if (cmd_done_refused) begin
      idle(200);
      focus_command(1, 3'd1, accepted);
    end
    if (cmd_done_refused || !model.active[focus]) error("focus connection did not open");
  endtask

  // An open is refused while the pacing node of the incarnation it would use
  // is held, whatever feedback the connection had since the node was linked.
  // The testbench holds the focus connection's node in its calendar through
  // feedback, a close and open, more feedback, and a second close and open.
  task automatic reopen_held_node();
    int accepted;
    bit held;
    int start;
    focus = hot[2];
    if (model.active[focus]) focus_command(2, 0, accepted);
    open_focus();
    hold_node = int'(model.incarnation[focus]) << CONN_BITS | focus;
    start = cycle;
    do begin
      @(posedge clk);
      drive(0, 0);
      held = 0;
      foreach (calendar_node[i]) if (calendar_node[i] == hold_node) held = 1;
    end while (!held && cycle < start + 2000);
    if (!held) error("focus connection's pacing node never reached the calendar");
    focus_feedback = 1;
    idle(200);
    focus_feedback = 0;
    idle(50);
    focus_command(2, 0, accepted);
    open_focus();
    focus_feedback = 1;
    idle(200);
    focus_feedback = 0;
    idle(50);
    focus_command(2, 0, accepted);
    focus_command(1, 3'd1, accepted);
    if (!cmd_done_refused)
      error($sformatf("open of connection %0d taken while its node %0d is held", focus, hold_node));
    $display("reopen with node %0d held: %0s", hold_node, cmd_done_refused ? "refused" : "taken");
    hold_node = -1;
    idle(200);
    if (!model.active[focus]) open_focus();
    focus = -1;
    idle(100);
  endtask

  // feedback records from the testbench, one a handshake, the other clients
  // driven as usual
  task automatic send_feedback(bit [127:0] records[$]);
    bit taken;
    feedback_held = 1;
    foreach (records[i]) begin
      while (s_fb_hold) begin
        s_fb_valid <= 0;
        @(posedge clk);
        drive(0, 0);
      end
      s_fb_valid <= 1;
      s_fb_data  <= {now_ns[31:0] + 32'd1, records[i]};
      do begin
        @(posedge clk);
        taken = s_fb_ready;
        drive(0, 0);
      end while (!taken);
    end
    s_fb_valid <= 0;
    feedback_held = 0;
  endtask

  // A NACK that would recycle the last used slot not probing leaves the slot
  // as it is while two or more slots are used. NACKs send every other slot
  // of the focus connection probing first, and a READ then shows each slot.
  task automatic last_live_slot();
    int accepted;
    bit [127:0] nacks[$];
    int bad_limit = model.field(301, 3);
    focus = hot[3];
    if (model.active[focus]) focus_command(2, 0, accepted);
    open_focus();
    focus = -1;
    idle(20);
    for (int p = model.used_paths() - 1; p >= 0; p--) begin
      repeat (p == 0 ? bad_limit + 2 : bad_limit) begin
        bit [127:0] r = '0;
        r[12:0]  = 13'(hot[3]);
        r[20:13] = model.generation[hot[3]];
        r[24:21] = 4'(p);
        r[27:25] = 3'd2;
        r[47:28] = 20'd4000;
        r[55:48] = 8'd1;
        r[95:64] = now_ns[31:0] - 32'd2000;
        nacks.push_back(r);
      end
    end
    send_feedback(nacks);
    idle(50);
    $display("last live slot of connection %0d: %h", hot[3], model.slots[hot[3]][0]);
    focus = hot[3];
    focus_command(3, 0, accepted);
    focus = -1;
    idle(50);
  endtask

  // The reset LEAD of 256 ns covers the 64 ns decision latency and the time
  // from a pacing node's drain to the issue of its release, with the output
  // unstalled, so a release issues at most 192 ns after the store accepts it.
  // Releases of one bank that follow each other in every cycle must not hold
  // a release of another bank back beyond that. Each connection gets one
  // request, so its grant carries the issue time plus 64 ns.
  localparam RELEASE_TURN_CONNS = NUM_CONN / 4 - 8;
  localparam RELEASE_ISSUE_BOUND_NS = 192;
  localparam RELEASE_BACKLOG = 5;

  task automatic release_turn_check();
    int conns[$];
    int nodes[$];
    bit [63:0] accept_ns[int];
    int granted;
    int start;
    int worst;
    hold_calendar = 1;
    out_credit_ok <= 3'b111;
    out_credit_two <= 2'b11;
    m_insert_ready <= 1;
    s_fb_valid <= 0;
    s_cmd_valid <= 0;
    for (int k = 1; k <= RELEASE_TURN_CONNS; k++) conns.push_back(4 * k);
    conns.insert(RELEASE_BACKLOG - 1, 2);
    foreach (conns[i]) begin
      s_enq_valid  <= 1;
      s_enq_conn   <= 13'(conns[i]);
      s_enq_length <= 14'd64;
      s_enq_class  <= model.class_index[conns[i]];
      s_enq_node   <= POOL_WIDTH'(node_pool.pop_front());
      do @(posedge clk); while (!s_enq_ready);
    end
    s_enq_valid <= 0;
    // wait for every pacing node
    start = cycle;
    while (nodes.size() < conns.size() && cycle < start + 2000) begin
      @(posedge clk);
      nodes.delete();
      foreach (conns[i]) begin
        foreach (calendar_node[j]) begin
          if (calendar_node[j] % NUM_CONN == conns[i]) nodes.push_back(calendar_node[j]);
        end
      end
    end
    if (nodes.size() < conns.size()) begin
      error($sformatf("%0d of %0d pacing nodes reached the calendar", nodes.size(), conns.size()));
      hold_calendar = 0;
      return;
    end
    foreach (nodes[i]) begin
      foreach (calendar_node[j]) begin
        if (calendar_node[j] == nodes[i]) begin
          calendar_node.delete(j);
          calendar_due.delete(j);
          break;
        end
      end
    end
    // Four releases of bank 0 and then the one of bank 2 wait while the output
    // has no credit for grants, so that bank 0 keeps a backlog when the
    // output is unstalled and one release of bank 0 follows in every cycle.
    // A release taken while the output was stalled counts from the first
    // cycle in which it is not.
    granted = 0;
    worst   = 0;
    fork
      begin
        out_credit_ok  <= 3'b101;
        out_credit_two <= 2'b01;
        foreach (nodes[i]) begin
          if (i == RELEASE_BACKLOG) begin
            s_rel_valid <= 0;
            out_credit_ok <= 3'b111;
            out_credit_two <= 2'b11;
            @(posedge clk);
            foreach (accept_ns[c]) accept_ns[c] = now_ns;
          end
          s_rel_valid <= 1;
          s_rel_node  <= NODE_WIDTH'(nodes[i]);
          do @(posedge clk); while (!s_rel_ready);
          accept_ns[nodes[i]%NUM_CONN] = now_ns;
        end
        s_rel_valid <= 0;
      end
      begin
        start = cycle;
        while (granted < conns.size() && cycle < start + 4000) begin
          int c;
          @(posedge clk);
          c = int'(out_push_data[78:66]);
          if (out_push[1] && out_push_data[65:64] == 2'd0 && accept_ns.exists(c)) begin
            bit [18:0] issue = out_push_data[127:109] - 19'd64;
            bit [18:0] wait_ns = issue - accept_ns[c][18:0];
            if (wait_ns > worst) worst = wait_ns;
            if (wait_ns > RELEASE_ISSUE_BOUND_NS)
              error($sformatf(
                    "release of connection %0d issued %0d ns after it was accepted", c, wait_ns));
            accept_ns.delete(c);
            granted++;
          end
        end
      end
    join
    if (granted < conns.size())
      error($sformatf("%0d of %0d releases granted", granted, conns.size()));
    $display("release turns: %0d releases, longest wait %0d ns", granted, worst);
    hold_calendar = 0;
  endtask

  initial begin
    profile = lcc_store_tb_profile_pkg::store_test_profile(NUM_PATHS);
    // a short timer period, so that fires come every few thousand cycles
    if ($value$plusargs("rto_min=%d", rto_min)) profile[304+:16] = 16'(rto_min);
    if ($value$plusargs("rto_multiple=%d", rto_multiple)) profile[320+:4] = 4'(rto_multiple);
    if ($value$plusargs("rto_max=%d", rto_max)) profile[327+:16] = 16'(rto_max);
    // BACKOFF_MAX lowered in the given cycle of the random traffic
    if (!$value$plusargs("lower_cycle=%d", lower_cycle)) lower_cycle = -1;
    if (!$value$plusargs("backoff_low=%d", backoff_low)) backoff_low = 0;
    profile_lowered = profile;
    profile_lowered[324+:3] = 3'(backoff_low);
    profile_select = 8'd0;
    if (!$value$plusargs("quiet_conns=%d", quiet_conns)) quiet_conns = 0;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    check_command_wait = $test$plusargs("check_command_wait");
    intake_emulated = $test$plusargs("intake_earlier");
    intake_own = $test$plusargs("intake_own");
    intake_traffic = 0;
    reopen_held = $test$plusargs("reopen_held");
    release_turns = $test$plusargs("release_turns");
    last_live = $test$plusargs("last_live");
    feedback_held = 0;
    hold_calendar = 0;
    focus = -1;
    focus_feedback = 0;
    hold_node = -1;
    cmd_accept = 0;
    cmd_held_conn = -1;
    cmd_wait_max = 0;
    close_accept = -1;
    open_accept = -1;
    model = new(NUM_CONN, NUM_PATHS, 1, 1, profile);
    for (int i = 0; i < NUM_REQ; i++) node_pool.push_back(i);
    // hot connections share bank 1
    for (int i = 0; i < 8; i++) hot[i] = (i < 5) ? 4 * i + 1 : rnd(NUM_CONN);
    s_enq_valid = 0;
    s_fb_valid = 0;
    s_rel_valid = 0;
    s_cmd_valid = 0;
    m_insert_ready = 1;
    out_credit_ok = 3'b111;
    out_credit_two = 2'b11;
    now_ns = 64'd5000;
    rst = 1;
    repeat (4) @(posedge clk);
    rst <= 0;
    @(posedge clk);
    while (!init_done) begin
      @(posedge clk);
      cycle++;
      if (cycle > 2 * NUM_CONN + 64) $fatal(1, "reset sweep too long");
    end
    $display("sweep finished after %0d cycles", cycle);
    fork
      begin
        forever begin
          @(posedge clk);
          cycle++;
          now_ns <= now_ns + 64'(rnd(5));
          step_checks();
          if (s_cmd_valid && s_cmd_ready) s_cmd_valid <= 0;
        end
      end
    join_none
    // open every connection
    for (int c = 0; c < NUM_CONN; c++) command(1, c, 3'(rnd(8)));
    @(posedge clk);
    s_cmd_valid <= 0;
    repeat (30) @(posedge clk);
    if (release_turns) release_turn_check();
    // random traffic
    intake_traffic = intake_emulated;
    repeat (run_cycles) begin
      @(posedge clk);
      drive(1, 1);
    end
    intake_traffic = 0;
    // drain: stop arrivals and feedback, keep releasing
    repeat (3000) begin
      @(posedge clk);
      drive(0, 0);
    end
    close_full_queue();
    if (reopen_held) reopen_held_node();
    if (last_live) last_live_slot();
    repeat (3000) begin
      @(posedge clk);
      drive(0, 0);
    end
    s_rel_valid <= 0;
    repeat (50) @(posedge clk);
    // final contents through READ
    for (int c = 0; c < NUM_CONN; c++) command(3, c, 0);
    @(posedge clk);
    s_cmd_valid <= 0;
    repeat (60) @(posedge clk);
    for (int i = 0; i < 27; i++) begin
      if (i != 0 && i != 1 && (i < 20 || i >= 23) && dut_counts[i] != model.counts[i])
        error($sformatf("counter %0d is %0d, expected %0d", i, dut_counts[i], model.counts[i]));
    end
    for (int i = 0; i < 3; i++)
    if (model.expect_record[i].size() != 0)
      error($sformatf("%0d records missing on source %0d", model.expect_record[i].size(), i + 1));
    if (expect_cmd_refused.size() != 0) error("commands not completed");
    $display(
        "checked: %0d records, %0d grants, %0d frees, %0d inserts, %0d commands, %0d timeout operations; fb latency max %0d; command wait max %0d",
        checked["record"], checked["grant"], checked["free"], checked["insert"],
        checked["command"], checked["timeout"], fb_latency_max, cmd_wait_max);
    $write("counters:");
    for (int i = 2; i < 27; i++) if (i < 20 || i >= 23) $write(" %0d", dut_counts[i]);
    $display("");
    foreach (fb_latency_hist[l]) $display("fb latency %0d: %0d", l, fb_latency_hist[l]);
    if (intake_own) begin
      $display("%0d arrivals taken before a command of their connection",
               checked["own earlier arrival"]);
      if (checked["own earlier arrival"] == 0)
        error("no arrival taken before a command of its connection");
    end
    if (lower_cycle >= 0) begin
      $display("%0d timed-out fires found the backoff above BACKOFF_MAX", model.backoff_capped);
      if (model.backoff_capped == 0) error("no timed-out fire found the backoff above BACKOFF_MAX");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
