`ifndef LCC_NUM_CONN
`define LCC_NUM_CONN 1024
`endif
`ifndef LCC_NUM_PATHS
`define LCC_NUM_PATHS 8
`endif
`ifndef LCC_NUM_REQ
`define LCC_NUM_REQ 1024
`endif
`ifndef LCC_MP_EN
`define LCC_MP_EN 1
`endif
`ifndef LCC_TRIM_EN
`define LCC_TRIM_EN 1
`endif

interface lcc_clock_if;
  logic        clk;
  logic        sample;
  logic        rst;
  logic [63:0] time_ns;
  logic        probe_valid;
  logic [15:0] probe_sequence;
endinterface

interface lcc_txreq_if;
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
endinterface

interface lcc_txgnt_if;
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
endinterface

interface lcc_fb_if;
  logic         tvalid;
  logic         tready;
  logic [127:0] tdata;
endinterface

interface lcc_axil_if;
  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
endinterface

// Stimulus is driven at the falling edge. Every handshake is taken at the
// rising edge of `sample`, 0.1 ns before the clock edge, when combinational
// ready and valid have settled.
package lcc_tb_pkg;

  `include "lcc_defs.vh"

  localparam int NUM_CONN = `LCC_NUM_CONN;
  localparam int NUM_PATHS = `LCC_NUM_PATHS;
  localparam int NUM_REQ = `LCC_NUM_REQ;
  localparam bit MP_EN = `LCC_MP_EN;
  localparam bit TRIM_EN = `LCC_TRIM_EN;

  // The timeout tracker adds the RTO and RTO_MAX profile words. A build
  // without them runs with the timer model switched off.
  localparam bit TIMERS_EN = PROFILE_WORDS > 14;
  localparam int COUNTER_TIMEOUT = 23;
  localparam int COUNTER_PATH_TIMEOUT = 24;
  localparam int COUNTER_PROBE = 25;
  localparam int COUNTER_FB_WRITTEN_OFF = 26;
  localparam int TIMER_COUNTERS = 4;
  localparam int TICK_NS = 1024;
  localparam int TICK_BITS = 20;
  localparam int TIMER_FIRE_CYCLES = 141;
  localparam int MAINTENANCE_CYCLES = 93;
  // A fire may issue this long after its due tick starts, with one other
  // maintenance operation ahead of it, before the model applies it anyway.
  localparam int TIMER_LATE_CYCLES = TIMER_FIRE_CYCLES + 2 * MAINTENANCE_CYCLES;
  localparam int PROBE_OUTPUT_CYCLES = 300;
  // errors of the environment and the scoreboard that stop a run
  localparam int ERROR_STOP_COUNT = 200;
  // The model's path slot layout: score 3:0, epoch 7:4, dormant 8, bad
  // count 14:12 and probing 15, as in the connection state table. The model
  // keeps the exposed and heard marks in the timer state with carried, and
  // bits 11:9 of its slots stay 0. No register reads a slot, so the model
  // keeps its own copy of the layout rather than the RTL's.
  localparam int MODEL_SCORE_LSB = 0;
  localparam int MODEL_EPOCH_LSB = 4;
  localparam int DORMANT_MARK_BIT = 8;
  localparam int MODEL_BAD_LSB = 12;
  localparam int PROBING_MARK_BIT = 15;
  localparam int CONN_READ_WORDS = TIMERS_EN ? 14 : 8;
  localparam int TIMER_PROFILE_WORDS = 16;

  // register offsets
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CONFIG = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_LEAD = 12'h010;
  localparam bit [11:0] REG_RTT_HORIZON = 12'h014;
  localparam bit [11:0] REG_CMD_CONN = 12'h020;
  localparam bit [11:0] REG_CMD_CTRL = 12'h024;
  localparam bit [11:0] REG_CMD_STATUS = 12'h028;
  localparam bit [11:0] REG_CONN_DATA0 = 12'h040;
  localparam bit [11:0] REG_APPLY = 12'h080;
  localparam bit [11:0] REG_STAGING = 12'h100;
  localparam bit [11:0] REG_ACTIVE = 12'h200;
  localparam bit [11:0] REG_COUNTER = 12'h400;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  localparam int ID_VALUE = 32'h4C43_0100;
  localparam int HORIZON_RESET = 500000;
  localparam int LEAD_RESET = 256;

  // engine time step credit and the scrub's issue interval
  localparam longint unsigned STEP_CREDIT_MAX = 64'h2_0000;
  localparam longint unsigned STEP_CREDIT_RATE = 8;
  localparam int SCRUB_INTERVAL = 16;
  // cycles from a counted event to its counter in the CSR block
  localparam int COUNTER_LAG_CYCLES = 4;

  // A feedback event and a release of one connection are ordered freely
  // within this many cycles of the feedback handshake.
  localparam int FB_ORDER_CYCLES = 12;
  localparam int CLOSE_WINDOW_CYCLES = 16;
  localparam int APPLY_WINDOW_CYCLES = 16;
  localparam int COMMAND_WINDOW_CYCLES = 16;
  // reject reasons decided in the connection's queue when a request arrives
  localparam bit [15:0] ARRIVAL_REJECTS = (16'(1) << REJECT_INACTIVE) | (16'(1) << REJECT_CLASS) |
      (16'(1) << REJECT_OVERSIZE) | (16'(1) << REJECT_PENDING);
  // candidate states kept per connection before it leaves bit-exact checking
  localparam int MAX_CANDIDATES = 2048;
  // candidate count above which states that differ only in adjoining
  // boundary ranges are joined
  localparam int RANGE_MERGE_FROM = 4;

  // A paced grant must carry exactly next_release when its node was
  // inserted at least this long before next_release. The figure is the
  // decision latency, the calendar's release bound of 48 cycles with no
  // other node ready, one 16 ns slot and 200 ns for the insert itself,
  // which the specification does not bound.
  localparam int PACED_MARGIN_NS = 64 + 106 + 16 + 200;
  // stall-free time before the insert that an exact paced grant needs
  localparam int PACED_QUIET_NS = 2000;

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_LOW,
    READY_WITH_FEEDBACK,
    READY_PERIODIC
  } ready_mode_e;

  function automatic int log2_of(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  function automatic longint unsigned max_u64(longint unsigned a, longint unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint unsigned min_u64(longint unsigned a, longint unsigned b);
    return (a < b) ? a : b;
  endfunction

  // modular maximum of two 32-bit times within 2^31 of each other
  function automatic bit [31:0] max_time32(bit [31:0] a, bit [31:0] b);
    bit [31:0] difference = a - b;
    return difference[31] ? b : a;
  endfunction

  // one step of a 64-bit FNV-1a style digest
  function automatic longint unsigned digest_step(longint unsigned digest, longint unsigned value);
    longint unsigned product = (digest ^ value) * 64'h0000_0100_0000_01B3;
    return product ^ (product >> 29);
  endfunction

  class lcc_request;
    int unsigned            id;
    bit              [12:0] conn;
    bit              [13:0] length;
    bit              [ 2:0] class_id;
    bit              [33:0] reserved;
    int                     cycle;
    longint unsigned        engine_time;

    function new(bit [12:0] conn = 0, bit [13:0] length = 0, bit [2:0] class_id = 0);
      this.conn = conn;
      this.length = length;
      this.class_id = class_id;
    endfunction

    function bit [63:0] pack();
      return {reserved, class_id, length, conn};
    endfunction

    function string sprint();
      return $sformatf("request %0d conn %0d length %0d class %0d", id, conn, length, class_id);
    endfunction
  endclass

  class lcc_output_record;
    bit              [ 1:0] kind;
    bit              [12:0] conn;
    bit              [15:0] entropy;
    bit              [ 7:0] reason;
    bit              [13:0] length;
    bit              [18:0] release_time;
    bit              [63:0] raw;
    int                     cycle;
    longint unsigned        engine_time;

    function void unpack(bit [63:0] data);
      raw = data;
      kind = data[TXGNT_KIND_LSB+:KIND_WIDTH];
      conn = data[TXGNT_CONN_LSB+:CONN_FIELD_WIDTH];
      entropy = data[TXGNT_ENTROPY_LSB+:ENTROPY_WIDTH];
      reason = entropy[7:0];
      length = data[TXGNT_LENGTH_LSB+:LENGTH_WIDTH];
      release_time = data[TXGNT_RELEASE_LSB+:RELEASE_FIELD_WIDTH];
    endfunction

    function string sprint();
      if (kind == KIND_REJECT)
        return $sformatf("reject conn %0d reason %0d length %0d", conn, reason, length);
      return $sformatf(
          "kind %0d conn %0d entropy %h length %0d release %h",
          kind,
          conn,
          entropy,
          length,
          release_time
      );
    endfunction
  endclass

  class lcc_feedback;
    bit              [12:0] conn;
    bit              [ 7:0] generation;
    bit              [ 3:0] path;
    bit              [ 2:0] fb_type;
    bit              [19:0] acked_bytes;
    bit              [ 7:0] acked_packets;
    bit              [ 7:0] ecn_count;
    bit              [31:0] echo;
    bit              [31:0] reserved;
    int unsigned            id;
    int                     cycle;
    longint unsigned        engine_time;

    function bit [127:0] pack();
      return {
        reserved, echo, ecn_count, acked_packets, acked_bytes, fb_type, path, generation, conn
      };
    endfunction

    function string sprint();
      return $sformatf(
          "feedback %0d conn %0d gen %0d path %0d type %0d bytes %0d packets %0d ecn %0d echo %0d",
          id,
          conn,
          generation,
          path,
          fb_type,
          acked_bytes,
          acked_packets,
          ecn_count,
          echo
      );
    endfunction
  endclass

  class lcc_profile;
    bit [21:0] cwnd_min = 9216;
    bit [21:0] cwnd_max = 4194303;
    bit [21:0] cwnd_init = 65536;
    bit [15:0] ai_step = 4096;
    bit [19:0] rtt_floor = 1000;
    bit [19:0] rtt_target = 12000;
    bit [2:0] srtt_shift = 3;
    bit [2:0] ecn_shift = 4;
    bit [3:0] outlier = 8;
    bit [7:0] md_max = 128;
    bit [7:0] trim_md = 64;
    bit [15:0] gain_d = 262;
    bit [15:0] gain_e = 32768;
    bit [15:0] min_window = 9766;
    bit [31:0] pace_min = 328;
    bit [31:0] pace_max = 6553600;
    bit [7:0] weight = 1;
    bit [4:0] path_count = NUM_PATHS;
    bit [11:0] pending_limit = 64;
    bit [3:0] score_init = 8;
    bit [3:0] ack_step = 1;
    bit [3:0] ecn_penalty = 2;
    bit [3:0] trim_penalty = 4;
    bit [2:0] bad_limit = 3;
    bit [15:0] rto_min = 977;
    bit [3:0] rto_multiple = 4;
    bit [2:0] backoff_max = 6;
    bit [15:0] rto_max = 65535;

    function lcc_profile copy();
      lcc_profile other = new();
      other.from_words(to_words());
      return other;
    endfunction

    // register images, staging offsets 0x100 to 0x134, and 0x13C with
    // the timeout tracker
    function void to_words_array(output bit [31:0] words[PROFILE_WORDS]);
      bit [31:0] all_words[TIMER_PROFILE_WORDS];
      all_words_array(all_words);
      for (int i = 0; i < PROFILE_WORDS; i++) words[i] = all_words[i];
    endfunction

    function void all_words_array(output bit [31:0] words[TIMER_PROFILE_WORDS]);
      words[0]  = 32'(cwnd_min);
      words[1]  = 32'(cwnd_max);
      words[2]  = 32'(cwnd_init);
      words[3]  = 32'(ai_step);
      words[4]  = 32'(rtt_floor);
      words[5]  = 32'(rtt_target);
      words[6]  = {20'd0, outlier, 1'b0, ecn_shift, 1'b0, srtt_shift};
      words[7]  = {16'd0, trim_md, md_max};
      words[8]  = {gain_e, gain_d};
      words[9]  = 32'(min_window);
      words[10] = pace_min;
      words[11] = pace_max;
      words[12] = {4'd0, pending_limit, 3'd0, path_count, weight};
      words[13] = {13'd0, bad_limit, trim_penalty, ecn_penalty, ack_step, score_init};
      words[14] = {9'd0, backoff_max, rto_multiple, rto_min};
      words[15] = 32'(rto_max);
    endfunction

    function bit [PROFILE_WORDS*32-1:0] to_words();
      bit [31:0] words[PROFILE_WORDS];
      bit [PROFILE_WORDS*32-1:0] flat;
      to_words_array(words);
      for (int i = 0; i < PROFILE_WORDS; i++) flat[i*32+:32] = words[i];
      return flat;
    endfunction

    function void from_words(bit [PROFILE_WORDS*32-1:0] flat);
      bit [31:0] word;
      cwnd_min = flat[0*32+:22];
      cwnd_max = flat[1*32+:22];
      cwnd_init = flat[2*32+:22];
      ai_step = flat[3*32+:16];
      rtt_floor = flat[4*32+:20];
      rtt_target = flat[5*32+:20];
      word = flat[6*32+:32];
      srtt_shift = word[2:0];
      ecn_shift = word[6:4];
      outlier = word[11:8];
      word = flat[7*32+:32];
      md_max = word[7:0];
      trim_md = word[15:8];
      word = flat[8*32+:32];
      gain_d = word[15:0];
      gain_e = word[31:16];
      min_window = flat[9*32+:16];
      pace_min = flat[10*32+:32];
      pace_max = flat[11*32+:32];
      word = flat[12*32+:32];
      weight = word[7:0];
      path_count = word[12:8];
      pending_limit = word[27:16];
      word = flat[13*32+:32];
      score_init = word[3:0];
      ack_step = word[7:4];
      ecn_penalty = word[11:8];
      trim_penalty = word[15:12];
      bad_limit = word[18:16];
      for (int i = 14; i < PROFILE_WORDS; i++) begin
        word = flat[i*32+:32];
        if (i == 14) begin
          rto_min = word[15:0];
          rto_multiple = word[19:16];
          backoff_max = word[22:20];
        end else if (i == 15) begin
          rto_max = word[15:0];
        end
      end
    endfunction

    // readable mask of each staging word
    static function bit [31:0] word_mask(int index);
      case (index)
        0, 1, 2: return 32'h003F_FFFF;
        3: return 32'h0000_FFFF;
        4, 5: return 32'h000F_FFFF;
        6: return 32'h0000_0F77;
        7: return 32'h0000_FFFF;
        8: return 32'hFFFF_FFFF;
        9: return 32'h0000_FFFF;
        10, 11: return 32'hFFFF_FFFF;
        12: return 32'h0FFF_1FFF;
        13: return 32'h0007_FFFF;
        14: return 32'h007F_FFFF;
        15: return 32'h0000_FFFF;
        default: return 0;
      endcase
    endfunction

    function bit valid();
      return weight != 0 && cwnd_min != 0 && cwnd_min <= cwnd_max && path_count != 0 &&
          path_count <= NUM_PATHS && pending_limit != 0 && pace_min <= pace_max && outlier >= 2 &&
          srtt_shift != 0 && ecn_shift != 0 &&
          (!TIMERS_EN || (rto_min != 0 && rto_multiple != 0 && rto_max >= rto_min));
    endfunction

    // slots a connection of this class uses
    function int used_paths();
      if (!MP_EN) return 1;
      return (path_count > NUM_PATHS) ? NUM_PATHS : int'(path_count);
    endfunction
  endclass

  // connection record as read back through READ
  class lcc_conn_record;
    bit [31:0] data[14];

    function bit active();
      return data[0][0];
    endfunction
    function bit [7:0] generation();
      return data[0][8:1];
    endfunction
    function bit [2:0] class_id();
      return data[0][11:9];
    endfunction
    function bit incarnation();
      return data[0][12];
    endfunction
    function bit [1:0] state();
      return data[0][14:13];
    endfunction
    function bit [11:0] pending();
      return data[0][27:16];
    endfunction
    function bit [21:0] cwnd();
      return data[1][21:0];
    endfunction
    function bit [21:0] inflight();
      return data[2][21:0];
    endfunction
    function bit [23:0] srtt();
      return data[3][23:0];
    endfunction
    function bit [19:0] min_rtt();
      return data[4][19:0];
    endfunction
    function bit [15:0] ecn_fraction();
      return data[5][15:0];
    endfunction
    function bit [15:0] ai_count_low();
      return data[5][31:16];
    endfunction
    function bit [31:0] pace();
      return data[6];
    endfunction
    function bit [31:0] next_release();
      return data[7];
    endfunction
    function bit [21:0] inflight_old();
      return data[8][21:0];
    endfunction
    function bit [2:0] backoff();
      return data[9][2:0];
    endfunction
    function bit progress();
      return data[9][3];
    endfunction
    function bit [1:0] fire_count();
      return data[9][5:4];
    endfunction
    function bit [3:0] probe_next();
      return data[9][9:6];
    endfunction
    function bit [1:0] timer_linked();
      return data[9][11:10];
    endfunction
    function bit [15:0] heard();
      return data[9][31:16];
    endfunction
    function bit [15:0] carried();
      return data[10][15:0];
    endfunction
    function bit [15:0] exposed();
      return data[10][31:16];
    endfunction
    function bit [31:0] boundary();
      return data[11];
    endfunction
    function bit [31:0] boundary_old();
      return data[12];
    endfunction
    function bit [19:0] due();
      return data[13][19:0];
    endfunction

    function string sprint();
      return $sformatf(
          "active %0d gen %0d class %0d inc %0d state %0d pending %0d cwnd %0d inflight %0d srtt %0d min_rtt %0d ecn %0d ai %0d pace %0d next_release %0d",
          active(),
          generation(),
          class_id(),
          incarnation(),
          state(),
          pending(),
          cwnd(),
          inflight(),
          srtt(),
          min_rtt(),
          ecn_fraction(),
          ai_count_low(),
          pace(),
          next_release()
      );
    endfunction
  endclass

  // Hooks called by the environment. A test overrides the ones it needs.
  virtual class lcc_observer;
    // a request handshake on s_axis_txreq
    virtual function void on_request(lcc_request request);
    endfunction
    // a feedback handshake on s_axis_fb, with the event time set
    virtual function void on_feedback(lcc_feedback feedback);
    endfunction
    // a grant, probe or reject handshake on m_axis_txgnt
    virtual function void on_output(lcc_output_record record);
    endfunction
    // the store probe: a feedback event's window became final in the
    // cycle ending at this sample point
    virtual function void on_window_final(int cycle, bit [15:0] fb_sequence);
    endfunction
    // once per cycle after all handshakes of the cycle were taken
    virtual function void on_cycle(int cycle);
    endfunction
  endclass

  // feedback event as applied to one connection
  class lcc_fb_event;
    lcc_feedback            feedback;
    longint unsigned        event_time;
    lcc_profile             profile;
    bit                     sample_valid;
    bit              [31:0] sample;
    int                     stall_at_handshake;
    // the connection's queue at the handshake, for the release ordering
    bit                     queued;
    int                     head_length;

    function lcc_fb_event with_profile(lcc_profile profile);
      lcc_fb_event other = new();
      other.feedback = feedback;
      other.event_time = event_time;
      other.profile = profile;
      other.sample_valid = sample_valid;
      other.sample = sample;
      other.stall_at_handshake = stall_at_handshake;
      other.queued = queued;
      other.head_length = head_length;
      return other;
    endfunction
  endclass

  // a probe record a fire has sent and the output has not shown yet
  class lcc_owed_probe;
    bit [15:0] entropy;
    // T + 64 of the fire, somewhere in [time_low, time_high]
    bit [31:0] time_low;
    bit [31:0] time_high;
    // in cycles without an output stall
    int        deadline;
  endclass

  // Timeout tracker fields of one candidate state. Boundaries, the stored
  // due tick and the due ticks of the two timer nodes are kept as ranges,
  // since the issue time of a fire is known only within its bound until a
  // probe or a READ shows it.
  class lcc_timer_state;
    bit            [21:0] inflight_old;
    bit            [31:0] boundary_low;
    bit            [31:0] boundary_high;
    bit            [31:0] boundary_old_low;
    bit            [31:0] boundary_old_high;
    bit            [ 1:0] fire_count;
    bit            [19:0] due_low;
    bit            [19:0] due_high;
    bit            [ 2:0] backoff;
    bit                   progress;
    bit            [ 3:0] probe_next;
    bit            [15:0] carried;
    bit            [15:0] exposed;
    bit            [15:0] heard;
    // the last active fire probed slot probe_next - 1 by rule 5b
    bit                   probed;
    // node of the fire a held state has not applied yet
    int                   hold_node;
    bit            [ 1:0] linked;
    bit            [19:0] node_low          [             2];
    bit            [19:0] node_high         [             2];
    // cycle in which the node's first and last possible due tick began,
    // and the stall count then; -1 while ahead
    int                   open_cycle        [             2];
    int                   late_cycle        [             2];
    int                   late_stall        [             2];
    lcc_owed_probe        owed              [             $];
    int unsigned          counts            [TIMER_COUNTERS];
    int unsigned          spread            [TIMER_COUNTERS];

    function new();
      foreach (open_cycle[i]) begin
        open_cycle[i] = -1;
        late_cycle[i] = -1;
        late_stall[i] = 0;
      end
    endfunction

    function lcc_timer_state copy();
      lcc_timer_state other = new();
      other.inflight_old = inflight_old;
      other.boundary_low = boundary_low;
      other.boundary_high = boundary_high;
      other.boundary_old_low = boundary_old_low;
      other.boundary_old_high = boundary_old_high;
      other.fire_count = fire_count;
      other.due_low = due_low;
      other.due_high = due_high;
      other.backoff = backoff;
      other.progress = progress;
      other.probe_next = probe_next;
      other.carried = carried;
      other.exposed = exposed;
      other.heard = heard;
      other.probed = probed;
      other.hold_node = hold_node;
      other.linked = linked;
      other.node_low = node_low;
      other.node_high = node_high;
      other.open_cycle = open_cycle;
      other.late_cycle = late_cycle;
      other.late_stall = late_stall;
      foreach (owed[i]) begin
        lcc_owed_probe probe = new();
        probe.entropy   = owed[i].entropy;
        probe.time_low  = owed[i].time_low;
        probe.time_high = owed[i].time_high;
        probe.deadline  = owed[i].deadline;
        other.owed.push_back(probe);
      end
      other.counts = counts;
      other.spread = spread;
      return other;
    endfunction

    // `skip` 0 leaves the boundary range out of the comparison, 1 the old
    // boundary's range
    function bit same(lcc_timer_state other, int skip = -1);
      if (skip != 0 && (boundary_low != other.boundary_low ||
                        boundary_high != other.boundary_high))
        return 0;
      if (skip != 1 && (boundary_old_low != other.boundary_old_low ||
                        boundary_old_high != other.boundary_old_high))
        return 0;
      if (inflight_old != other.inflight_old || fire_count != other.fire_count ||
          due_low != other.due_low || due_high != other.due_high || backoff != other.backoff ||
          progress != other.progress || probe_next != other.probe_next ||
          carried != other.carried || exposed != other.exposed || heard != other.heard ||
          probed != other.probed || hold_node != other.hold_node || linked != other.linked ||
          node_low != other.node_low || node_high != other.node_high ||
          open_cycle != other.open_cycle || owed.size() != other.owed.size())
        return 0;
      foreach (owed[i])
      if (owed[i].entropy != other.owed[i].entropy || owed[i].time_low != other.owed[i].time_low ||
          owed[i].time_high != other.owed[i].time_high)
        return 0;
      return 1;
    endfunction

    // equal for states that `same` finds equal
    function longint unsigned digest(longint unsigned value, int skip = -1);
      bit [31:0] low = (skip == 0) ? 0 : boundary_low;
      bit [31:0] high = (skip == 0) ? 0 : boundary_high;
      bit [31:0] old_low = (skip == 1) ? 0 : boundary_old_low;
      bit [31:0] old_high = (skip == 1) ? 0 : boundary_old_high;
      value = digest_step(value, 64'({inflight_old, low, fire_count, backoff, progress}));
      value = digest_step(value, 64'({high, old_low}));
      value = digest_step(value, 64'({old_high, due_low, probe_next}));
      value = digest_step(value, 64'({due_high, carried, exposed, linked}));
      value = digest_step(value, 64'({probed, heard}));
      foreach (node_low[i]) value = digest_step(value, 64'({node_low[i], node_high[i]}));
      foreach (open_cycle[i]) value = digest_step(value, longint'(open_cycle[i]));
      foreach (owed[i]) value = digest_step(value, 64'({owed[i].entropy, owed[i].time_low}));
      return digest_step(value, 64'(owed.size()));
    endfunction

    function string sprint();
      return $sformatf(
          "inflight_old %0d boundary %0d+%0d old %0d+%0d fires %0d due %0d+%0d backoff %0d progress %0d probe_next %0d probed %0d carried %h exposed %h heard %h linked %b nodes %0d,%0d owed %0d",
          inflight_old,
          boundary_low,
          boundary_high - boundary_low,
          boundary_old_low,
          boundary_old_high - boundary_old_low,
          fire_count,
          due_low,
          due_high - due_low,
          backoff,
          progress,
          probe_next,
          probed,
          carried,
          exposed,
          heard,
          linked,
          node_low[0],
          node_low[1],
          owed.size()
      );
    endfunction
  endclass

  // One candidate state of a connection, the fields of the spec's
  // connection state table plus the bookkeeping of this candidate.
  class lcc_conn_state;
    bit                     active;
    bit              [ 7:0] generation;
    bit              [ 2:0] class_id;
    bit                     incarnation;
    bit              [21:0] cwnd;
    bit              [21:0] inflight;
    bit              [21:0] ai_count;
    bit              [23:0] srtt;
    bit              [19:0] min_rtt;
    // untruncated, in units of 1,024 ns
    longint                 min_start;
    bit              [15:0] ecn_fraction;
    // untruncated, ns
    longint                 last_decrease;
    bit              [31:0] next_release;
    bit              [31:0] pace;
    bit              [15:0] slot               [16];

    // window of next_release values left by OPEN, whose time is known
    // only between the write handshake and the observed completion
    bit                     next_release_loose;
    bit              [31:0] next_release_low;
    bit              [31:0] next_release_high;
    // lower bound of the next release decision time
    longint unsigned        release_lower;
    // feedback events this candidate orders after a release in flight
    lcc_fb_event            deferred           [ $];
    // feedback counters 13 to 18 charged by this candidate
    int unsigned            fb_counts          [ 6];
    // counts of merged candidates that reached this state range over
    // fb_counts to fb_counts + fb_spread
    int unsigned            fb_spread          [ 6];
    // Other values of ai_count that merged candidates reached, ascending.
    // Only a READ and an increase below CWND_MAX show ai_count, so
    // candidates that differ in it alone are kept as one. Past
    // MAX_CANDIDATES values the list is dropped and ai_open set, and
    // ai_count may then hold any value until a decrease, time-out or open.
    bit              [21:0] ai_more            [ $];
    bit                     ai_open;
    lcc_timer_state         timer;

    function new();
      timer = new();
    endfunction

    function lcc_conn_state copy();
      lcc_conn_state other = new();
      other.active = active;
      other.generation = generation;
      other.class_id = class_id;
      other.incarnation = incarnation;
      other.cwnd = cwnd;
      other.inflight = inflight;
      other.ai_count = ai_count;
      other.srtt = srtt;
      other.min_rtt = min_rtt;
      other.min_start = min_start;
      other.ecn_fraction = ecn_fraction;
      other.last_decrease = last_decrease;
      other.next_release = next_release;
      other.pace = pace;
      other.slot = slot;
      other.next_release_loose = next_release_loose;
      other.next_release_low = next_release_low;
      other.next_release_high = next_release_high;
      other.release_lower = release_lower;
      other.deferred = deferred;
      other.fb_counts = fb_counts;
      other.fb_spread = fb_spread;
      other.ai_more = ai_more;
      other.ai_open = ai_open;
      other.timer = timer.copy();
      return other;
    endfunction

    function void set_ai_count(bit [21:0] value);
      ai_count = value;
      ai_more.delete();
      ai_open = 0;
    endfunction

    // ai_count and every other value the candidate stands for
    function void ai_values(output bit [21:0] values[$]);
      values = ai_more;
      values.push_front(ai_count);
    endfunction

    // Sorts ai_more and drops repeats and ai_count from it. The list is
    // usually two ascending runs, after a wrap past cwnd or a merge, which
    // are merged in one pass.
    function void tidy_ai_more();
      bit [21:0] values[$] = ai_more;
      int second = values.size();
      int first = 0;
      int runs = 1;
      for (int i = 1; i < values.size(); i++)
      if (values[i] < values[i-1]) begin
        runs++;
        second = i;
      end
      if (runs > 2) begin
        values.sort();
        second = values.size();
      end
      ai_more.delete();
      for (int end_first = second; first < end_first || second < values.size();) begin
        bit [21:0] value;
        if (second >= values.size() || (first < end_first && values[first] <= values[second]))
          value = values[first++];
        else value = values[second++];
        if (value != ai_count && (ai_more.size() == 0 || ai_more[$] != value))
          ai_more.push_back(value);
      end
      if (ai_more.size() >= MAX_CANDIDATES) begin
        ai_more.delete();
        ai_open = 1;
      end
    endfunction

    function void add_ai_values(lcc_conn_state other);
      bit [21:0] values[$];
      if (other.ai_open) ai_open = 1;
      if (ai_open) begin
        ai_more.delete();
        return;
      end
      if (other.ai_count == ai_count && other.ai_more.size() == 0) return;
      other.ai_values(values);
      values.sort();
      ai_more = {ai_more, values};
      tidy_ai_more();
    endfunction

    function bit shows_ai_low(bit [15:0] low);
      bit [21:0] values[$];
      if (ai_open) return 1;
      ai_values(values);
      foreach (values[i]) if (values[i][15:0] == low) return 1;
      return 0;
    endfunction

    // keeps the values whose low 16 bits a READ shows
    function void keep_ai_low(bit [15:0] low);
      bit [21:0] values[$];
      if (ai_open) return;
      ai_values(values);
      ai_more.delete();
      foreach (values[i]) begin
        if (values[i][15:0] != low) continue;
        if (ai_count[15:0] != low) ai_count = values[i];
        else if (values[i] != ai_count) ai_more.push_back(values[i]);
      end
    endfunction

    // equal in every field but ai_count, and with `skip` as for the timer
    function bit same(lcc_conn_state other, int skip = -1);
      if (active != other.active || generation != other.generation ||
          class_id != other.class_id || incarnation != other.incarnation || cwnd != other.cwnd ||
          inflight != other.inflight || srtt != other.srtt ||
          min_rtt != other.min_rtt || min_start != other.min_start ||
          ecn_fraction != other.ecn_fraction || last_decrease != other.last_decrease ||
          next_release != other.next_release || pace != other.pace ||
          next_release_loose != other.next_release_loose || slot != other.slot ||
          deferred.size() != other.deferred.size() || !timer.same(
              other.timer, skip
          ))
        return 0;
      foreach (deferred[i]) if (deferred[i] != other.deferred[i]) return 0;
      return 1;
    endfunction

    // equal for states that `same` finds equal
    function longint unsigned digest(int skip = -1);
      longint unsigned value = 64'hCBF2_9CE4_8422_2325;
      value = digest_step(value, 64'({active, generation, class_id, incarnation, cwnd, inflight}));
      value = digest_step(value, 64'({srtt, min_rtt, ecn_fraction}));
      value = digest_step(value, min_start);
      value = digest_step(value, last_decrease);
      value = digest_step(value, 64'({next_release, pace}));
      foreach (slot[i]) value = digest_step(value, 64'(slot[i]));
      value = digest_step(value, 64'({next_release_loose, deferred.size()}));
      foreach (deferred[i]) value = digest_step(value, 64'(deferred[i].feedback.cycle));
      return timer.digest(value, skip);
    endfunction

    function string sprint();
      return $sformatf(
          "active %0d gen %0d class %0d inc %0d cwnd %0d inflight %0d ai %0d and %0d more open %0d srtt %0d min_rtt %0d min_start %0d ecn %0d last_dec %0d next_release %0d pace %0d deferred %0d",
          active,
          generation,
          class_id,
          incarnation,
          cwnd,
          inflight,
          ai_count,
          ai_more.size(),
          ai_open,
          srtt,
          min_rtt,
          min_start,
          ecn_fraction,
          last_decrease,
          next_release,
          pace,
          deferred.size()
      );
    endfunction
  endclass

  typedef class lcc_ref_model;

  // The timeout tracker's rules on one candidate state.
  class lcc_timer_model;

    static function bit [19:0] tick(longint unsigned time_ns);
      return time_ns[29:10];
    endfunction

    // engine time at which tick `value` starts, placed next to `now`
    static function longint signed tick_start(bit [19:0] value, longint unsigned now);
      bit [19:0] distance = value - tick(now);
      longint signed offset = longint'(distance);
      if (distance[19]) offset -= longint'(1) << TICK_BITS;
      return (longint'(now >> 10) + offset) <<< 10;
    endfunction

    // the tick is not in the future of `now_tick`
    static function bit tick_reached(bit [19:0] value, bit [19:0] now_tick);
      bit [19:0] distance = value - now_tick;
      return distance == 0 || distance[19];
    endfunction

    // `echo` at or after boundary `b`
    static function bit at_or_after(bit [31:0] echo, bit [31:0] b);
      bit [31:0] difference = echo - b;
      return !difference[31];
    endfunction

    static function int period_ticks(lcc_conn_state state, lcc_profile profile);
      longint unsigned product;
      longint unsigned base;
      longint unsigned value;
      product = ((longint'(lcc_ref_model::srtt_eff(state, profile)) >> 4) *
                 longint'(profile.rto_multiple)) & 64'hFF_FFFF;
      base = max_u64(profile.rto_min, product >> 10);
      value = base << state.timer.backoff;
      return int'(min_u64(profile.rto_max, value));
    endfunction

    static function longint unsigned period_ns(lcc_conn_state state, lcc_profile profile);
      return longint'(period_ticks(state, profile)) * TICK_NS;
    endfunction

    // Splits a state so that each part decides the bucket of `echo` alike.
    static function void split_for_echo(lcc_conn_state state, bit [31:0] echo,
                                        output lcc_conn_state parts[$]);
      lcc_conn_state work[$];
      parts.delete();
      work.push_back(state);
      if (state.timer.fire_count >= 1) split_range(work, echo, 0);
      if (state.timer.fire_count >= 2) split_range(work, echo, 1);
      parts = work;
    endfunction

    static function void split_range(ref lcc_conn_state work[$], input bit [31:0] echo,
                                     input bit old);
      lcc_conn_state next[$];
      foreach (work[i]) begin
        lcc_timer_state timer = work[i].timer;
        bit [31:0] low = old ? timer.boundary_old_low : timer.boundary_low;
        bit [31:0] high = old ? timer.boundary_old_high : timer.boundary_high;
        if (at_or_after(echo, low) == at_or_after(echo, high)) begin
          next.push_back(work[i]);
        end else begin
          lcc_conn_state prior = work[i].copy();
          lcc_conn_state later = work[i].copy();
          // boundaries up to the echo leave it at or after them
          if (old) begin
            later.timer.boundary_old_high = echo;
            prior.timer.boundary_old_low  = echo + 1;
          end else begin
            later.timer.boundary_high = echo;
            prior.timer.boundary_low  = echo + 1;
          end
          next.push_back(later);
          next.push_back(prior);
        end
      end
      work = next;
    endfunction

    // 0 new, 1 old, 2 written off; the boundary ranges must decide it
    static function int bucket(lcc_timer_state timer, bit [31:0] echo);
      if (timer.fire_count == 0) return 0;
      if (at_or_after(echo, timer.boundary_low)) return 0;
      if (timer.fire_count == 1) return 1;
      if (at_or_after(echo, timer.boundary_old_low)) return 1;
      return 2;
    endfunction

    // `echo` equals the boundary; split_for_probe must have decided it
    static function bit is_boundary(lcc_timer_state timer, bit [31:0] echo);
      return timer.boundary_low == echo && timer.boundary_high == echo;
    endfunction

    // Splits a state whose boundary range holds `echo` into the part where
    // the boundary is `echo` and the parts where it is not, when the event
    // is an ACK or ECN-echo on a probing slot, which ends probing only on
    // an echo equal to the boundary.
    static function void split_for_probe(ref lcc_conn_state work[$], input lcc_feedback feedback);
      lcc_conn_state next[$];
      if (feedback.fb_type != FB_TYPE_ACK && feedback.fb_type != FB_TYPE_ECN) return;
      foreach (work[i]) begin
        lcc_timer_state timer = work[i].timer;
        bit [31:0] offset = feedback.echo - timer.boundary_low;
        if (!work[i].slot[feedback.path][PROBING_MARK_BIT] ||
            timer.boundary_low == timer.boundary_high ||
            offset > timer.boundary_high - timer.boundary_low) begin
          next.push_back(work[i]);
        end else begin
          lcc_conn_state equal = work[i].copy();
          equal.timer.boundary_low  = feedback.echo;
          equal.timer.boundary_high = feedback.echo;
          next.push_back(equal);
          if (offset != 0) begin
            lcc_conn_state lower = work[i].copy();
            lower.timer.boundary_high = feedback.echo - 1;
            next.push_back(lower);
          end
          if (feedback.echo != timer.boundary_high) begin
            lcc_conn_state upper = work[i].copy();
            upper.timer.boundary_low = feedback.echo + 1;
            next.push_back(upper);
          end
        end
      end
      work = next;
    endfunction

    // With two used slots or more, `slot_index` is the only one not probing
    static function bit last_live(lcc_conn_state state, lcc_profile profile, int slot_index);
      int used = profile.used_paths();
      if (used < 2 || state.slot[slot_index][PROBING_MARK_BIT]) return 0;
      for (int i = 0; i < used; i++)
      if (i != slot_index && !state.slot[i][PROBING_MARK_BIT]) return 0;
      return 1;
    endfunction

    static function void open_connection(lcc_conn_state state, lcc_profile profile,
                                         longint unsigned time_low, longint unsigned time_high);
      lcc_timer_state timer = state.timer;
      int node = state.incarnation;
      timer.inflight_old = 0;
      timer.boundary_low = 0;
      timer.boundary_high = 0;
      timer.boundary_old_low = 0;
      timer.boundary_old_high = 0;
      timer.fire_count = 0;
      timer.backoff = 0;
      timer.progress = 0;
      timer.probe_next = 0;
      timer.probed = 0;
      timer.carried = 0;
      timer.exposed = 0;
      timer.heard = 0;
      timer.due_low = tick(time_low) + 20'(profile.rto_min);
      timer.due_high = tick(time_high) + 20'(profile.rto_min);
      if (!timer.linked[node]) begin
        timer.node_low[node]   = timer.due_low;
        timer.node_high[node]  = timer.due_high;
        timer.open_cycle[node] = -1;
        timer.late_cycle[node] = -1;
      end
      timer.linked[node] = 1'b1;
    endfunction

    // the slot a grant's entropy names among the used slots, or -1
    static function int slot_of(int conn, lcc_conn_state state, lcc_profile profile,
                                bit [15:0] entropy);
      for (int i = 0; i < profile.used_paths(); i++)
      if (lcc_ref_model::entropy(conn, i, state.slot[i][MODEL_EPOCH_LSB+:4]) == entropy) return i;
      return -1;
    endfunction

    static function void grant(lcc_conn_state state, int slot_index, bit [21:0] inflight_before);
      if (slot_index >= 0) state.timer.carried[slot_index] = 1'b1;
      if (inflight_before == 0) state.timer.progress = 1'b1;
    endfunction

    // Fire of node `node` issued at some T in [time_low, time_high].
    // `cycle` counts the cycles without an output stall, for the deadline
    // of its probe.
    static function void fire(int conn, lcc_conn_state state, lcc_profile profile, int node,
                              longint unsigned time_low, longint unsigned time_high, int cycle);
      lcc_timer_state timer = state.timer;
      int used = profile.used_paths();
      bit timed_out = 0;
      bit [15:0] due_probe;
      int target = -1;
      int period;
      bit [19:0] next_low;
      bit [19:0] next_high;
      timer.open_cycle[node] = -1;
      timer.late_cycle[node] = -1;

      // stale node
      if (!state.active || state.incarnation != node) begin
        timer.linked[node] = 1'b0;
        return;
      end

      if (state.inflight == 0) begin
        // idle fire
        timer.fire_count = 0;
        timer.carried = 0;
        timer.exposed = 0;
        timer.heard = 0;
        foreach (state.slot[i]) state.slot[i][DORMANT_MARK_BIT] = 1'b0;
      end else begin
        bit [15:0] slot_value;
        // write-off
        state.inflight = state.inflight - timer.inflight_old;
        timer.inflight_old = state.inflight;
        timer.boundary_old_low = timer.boundary_low;
        timer.boundary_old_high = timer.boundary_high;
        timer.boundary_low = time_low[31:0] + 32'd64;
        timer.boundary_high = time_high[31:0] + 32'd64;
        if (timer.fire_count != 2) timer.fire_count++;

        // path check, on the slots and marks at the start of the step
        begin
          bit [15:0] probing_before = 0;
          bit [15:0] dormant_before = 0;
          bit [15:0] timed = 0;
          bit [15:0] charged = 0;
          bit [15:0] unheard = 0;
          bit [15:0] idle = 0;
          bit [15:0] candidate = 0;
          bit [15:0] eligible = 0;
          bit sent = 0;
          int q = (int'(timer.probe_next) + 15) % 16;
          for (int i = 0; i < used; i++) begin
            probing_before[i] = state.slot[i][PROBING_MARK_BIT];
            dormant_before[i] = state.slot[i][DORMANT_MARK_BIT];
            if (timer.carried[i] || timer.heard[i]) sent = 1;
          end
          // a: time-outs
          for (int i = 0; i < used; i++)
          if (timer.exposed[i]) begin
            timed[i] = 1'b1;
            charged[i] = 1'b1;
            state.slot[i][MODEL_SCORE_LSB+:4] = 0;
            state.slot[i][PROBING_MARK_BIT] = 1'b1;
            timer.counts[COUNTER_PATH_TIMEOUT-COUNTER_TIMEOUT]++;
          end
          // b: the probe of the last active fire went unanswered
          if (timer.probed && q < used && probing_before[q] && !timed[q]) charged[q] = 1'b1;
          // c: charges and recycles
          for (int i = 0; i < used; i++)
          if (charged[i]) begin
            bit [2:0] bad = state.slot[i][MODEL_BAD_LSB+:3];
            if (bad != 3'd7) bad = bad + 1;
            state.slot[i][MODEL_BAD_LSB+:3] = bad;
            if (bad >= profile.bad_limit) begin
              state.slot[i][MODEL_EPOCH_LSB+:4] = state.slot[i][MODEL_EPOCH_LSB+:4] + 4'd1;
              state.slot[i][MODEL_SCORE_LSB+:4] = 0;
              state.slot[i][MODEL_BAD_LSB+:3] = 0;
              state.slot[i][PROBING_MARK_BIT] = 1'b1;
            end
          end
          // d: checks of unheard dormant slots, unless they are all the
          // slots still in the draw
          for (int i = 0; i < used; i++) begin
            if (probing_before[i] || timer.exposed[i]) continue;
            eligible[i] = 1'b1;
            if (timer.heard[i]) continue;
            unheard[i] = 1'b1;
            if (!timer.carried[i]) idle[i] = 1'b1;
            if (sent && dormant_before[i]) candidate[i] = 1'b1;
          end
          if (candidate != 0 && candidate != eligible) begin
            for (int i = 0; i < used; i++)
            if (candidate[i]) state.slot[i][PROBING_MARK_BIT] = 1'b1;
          end else begin
            candidate = 0;
          end
          // e: marks
          for (int i = 0; i < 16; i++)
            state.slot[i][DORMANT_MARK_BIT] = i < used && idle[i] && !candidate[i] &&
                (sent || dormant_before[i]);
          // slots due a probe by rule 5b
          due_probe = 0;
          begin
            bit all_probing = used > 0;
            for (int i = 0; i < used; i++) if (!state.slot[i][PROBING_MARK_BIT]) all_probing = 0;
            for (int i = 0; i < used; i++)
            if (state.slot[i][PROBING_MARK_BIT] &&
                ((!timer.carried[i] && !timer.heard[i]) || all_probing))
              due_probe[i] = 1'b1;
          end
        end
        timer.exposed = 0;
        for (int i = 0; i < used; i++) timer.exposed[i] = timer.carried[i];
        timer.carried = 0;
        timer.heard   = 0;

        // connection check
        if (!timer.progress) begin
          timed_out  = 1;
          state.cwnd = profile.cwnd_min;
          state.set_ai_count(0);
          if (timer.backoff < profile.backoff_max) timer.backoff++;
          else timer.backoff = profile.backoff_max;
          timer.counts[0]++;
        end
        timer.progress = 0;

        // probe
        if (timed_out) begin
          int best_score = -1;
          for (int i = 0; i < used; i++)
          if (!state.slot[i][PROBING_MARK_BIT] && int'(state.slot[i][3:0]) > best_score) begin
            best_score = int'(state.slot[i][3:0]);
            target = i;
          end
        end
        timer.probed = 0;
        if (target < 0) begin
          for (int k = 0; k < 16 && target < 0; k++) begin
            int i = (int'(timer.probe_next) + k) % 16;
            if (i < used && due_probe[i]) target = i;
          end
          if (target >= 0) begin
            timer.probe_next = 4'(target + 1);
            timer.probed = 1'b1;
          end
        end
        if (target >= 0) begin
          lcc_owed_probe probe = new();
          probe.entropy   = lcc_ref_model::entropy(conn, target, state.slot[target][7:4]);
          probe.time_low  = time_low[31:0] + 32'd64;
          probe.time_high = time_high[31:0] + 32'd64;
          probe.deadline  = cycle + PROBE_OUTPUT_CYCLES;
          timer.owed.push_back(probe);
          timer.counts[COUNTER_PROBE-COUNTER_TIMEOUT]++;
        end
      end

      // next fire
      period = period_ticks(state, profile);
      next_low = timer.due_low + 20'(period);
      next_high = timer.due_high + 20'(period);
      if (tick_reached(next_low, tick(time_low)) || tick_reached(next_high, tick(time_high))) begin
        // a late fire starts the period again from its own tick
        bit [19:0] from_time_low = tick(time_low) + 20'(period);
        bit [19:0] from_time_high = tick(time_high) + 20'(period);
        if (tick_reached(next_high, tick(time_low))) begin
          next_low  = from_time_low;
          next_high = from_time_high;
        end else begin
          next_high = from_time_high;
        end
      end
      timer.due_low = next_low;
      timer.due_high = next_high;
      timer.node_low[node] = next_low;
      timer.node_high[node] = next_high;
    endfunction
  endclass

  // Transaction-level reference model: the integer recipes of the spec.
  class lcc_ref_model;

    static function bit [21:0] cwnd_eff(lcc_conn_state state, lcc_profile profile);
      bit [21:0] value = state.cwnd;
      if (value < profile.cwnd_min) value = profile.cwnd_min;
      if (value > profile.cwnd_max) value = profile.cwnd_max;
      return value;
    endfunction

    static function bit [31:0] pace_eff(lcc_conn_state state, lcc_profile profile);
      bit [31:0] value = state.pace;
      if (value < profile.pace_min) value = profile.pace_min;
      if (value > profile.pace_max) value = profile.pace_max;
      return value;
    endfunction

    static function bit [19:0] rtt_floor(lcc_profile profile);
      return (profile.rtt_floor == 0) ? 20'd1 : profile.rtt_floor;
    endfunction

    static function bit [23:0] srtt_eff(lcc_conn_state state, lcc_profile profile);
      longint unsigned floor16 = 16 * longint'(rtt_floor(profile));
      if (state.srtt == 0) return 0;
      return (state.srtt < floor16) ? 24'(floor16) : state.srtt;
    endfunction

    static function bit fits(lcc_conn_state state, lcc_profile profile, int length);
      return longint'(state.inflight) + length <= longint'(cwnd_eff(state, profile));
    endfunction

    // wake: the head fits, or nothing is in flight
    static function bit wake(lcc_conn_state state, lcc_profile profile, int head_length);
      return state.inflight == 0 || fits(state, profile, head_length);
    endfunction

    // reciprocal of c as y1 and k, y1 * 2^-(16 + k) close to 1 / c
    static function void reciprocal(bit [21:0] cwnd, output bit [15:0] y1, output int k);
      longint unsigned c = (cwnd == 0) ? 1 : cwnd;
      longint unsigned m, i, y0, t, u, y;
      k = 0;
      for (int b = 0; b < 22; b++) if (c[b]) k = b;
      m  = ((c << (21 - k)) >> 6) & 64'hFFFF;
      i  = (m >> 8) & 64'h7F;
      y0 = (64'd1 << 31) / ((64'd1 << 15) + (i << 8) + 64'd128);
      t  = m * y0;
      u  = ((64'd1 << 32) - t) >> 16;
      y  = (y0 * u) >> 15;
      y1 = (y > 65535) ? 16'hFFFF : 16'(y);
    endfunction

    // relative error of the reciprocal recipe, in double precision
    static function real reciprocal_error(bit [21:0] cwnd);
      bit [15:0] y1;
      int k;
      real approximate, exact;
      reciprocal(cwnd, y1, k);
      approximate = real'(y1) / (2.0 ** (16 + k));
      exact = 1.0 / real'((cwnd == 0) ? 1 : cwnd);
      return (approximate > exact) ? (approximate - exact) / exact : (exact - approximate) / exact;
    endfunction

    static function bit reciprocal_within_bound(bit [21:0] cwnd);
      return reciprocal_error(cwnd) < 2.0 ** -12;
    endfunction

    static function bit [31:0] pace_for(bit [23:0] srtt, bit [21:0] cwnd, lcc_profile profile);
      bit [15:0] y1;
      int k;
      longint unsigned value;
      if (srtt == 0) return profile.pace_min;
      reciprocal(cwnd, y1, k);
      value = (longint'(srtt) * longint'(y1)) >> (4 + k);
      if (value > 64'hFFFF_FFFF) value = 64'hFFFF_FFFF;
      if (value < profile.pace_min) value = profile.pace_min;
      if (value > profile.pace_max) value = profile.pace_max;
      return 32'(value);
    endfunction

    static function bit [15:0] entropy(int conn, int slot_index, int epoch);
      bit [15:0] base = 16'((conn * 40503) & 32'hFFFF);
      bit [ 7:0] pair = {4'(epoch), 4'(slot_index)};
      return base ^ {pair, pair};
    endfunction

    static function bit [15:0] lfsr_step(bit [15:0] value);
      bit out = value[0];
      value = value >> 1;
      if (out) value = value ^ 16'hB400;
      return value;
    endfunction

    // validation checks 4 and 5, connection independent
    static function void sample_check(lcc_feedback feedback, longint unsigned event_time,
                                      bit [19:0] horizon, output bit future, output bit old,
                                      output bit [31:0] sample);
      bit [31:0] e32 = event_time[31:0];
      sample = e32 - feedback.echo;
      future = sample[31];
      old = !future && sample >= horizon;
    endfunction

    // connection checks 6 to 8; returns 1 when the event proceeds
    static function bit connection_checks(lcc_conn_state state, lcc_feedback feedback,
                                          lcc_profile profile);
      if (!state.active) begin
        state.fb_counts[COUNT_FB_INACTIVE-13]++;
        return 0;
      end
      if (feedback.generation != state.generation) begin
        state.fb_counts[COUNT_FB_GENERATION-13]++;
        return 0;
      end
      if (feedback.path >= profile.used_paths()) begin
        state.fb_counts[COUNT_FB_PATH-13]++;
        return 0;
      end
      return 1;
    endfunction

    // Applies a feedback event that passed checks 1 to 3. Returns 1 when
    // the event proceeded past check 8.
    static function bit apply_feedback(lcc_conn_state state, lcc_fb_event event_item);
      lcc_feedback feedback = event_item.feedback;
      lcc_profile profile = event_item.profile;
      bit is_ack = feedback.fb_type != FB_TYPE_NACK;
      bit is_ecn = feedback.fb_type == FB_TYPE_ECN;
      bit [23:0] srtt_pre;
      bit [15:0] ecn_pre;
      bit [21:0] cwnd_pre;
      bit [23:0] srtt_new;
      bit [19:0] min_rtt_new;
      longint min_start_new;
      bit [15:0] ecn_new;
      bit [21:0] cwnd_new;
      bit [21:0] ai_new;
      longint last_decrease_new;
      bit [21:0] credit;
      longint unsigned excess, x_d, x_e, x, e, p, a;
      bit eligible;
      bit marked;
      longint window_now;
      bit [15:0] slot_value;
      int slot_index;
      bit [3:0] score, epoch;
      bit [2:0] bad;
      bit probing;
      bit dormant;
      int bucket;
      bit [21:0] remainder;

      if (!connection_checks(state, feedback, profile)) return 0;
      bucket = lcc_timer_model::bucket(state.timer, feedback.echo);
      case (bucket)
        0: remainder = state.inflight - state.timer.inflight_old;
        1: remainder = state.timer.inflight_old;
        default: remainder = 0;
      endcase

      srtt_pre = srtt_eff(state, profile);
      ecn_pre = state.ecn_fraction;
      cwnd_pre = cwnd_eff(state, profile);

      // delay estimator
      srtt_new = srtt_pre;
      min_rtt_new = state.min_rtt;
      min_start_new = state.min_start;
      if (is_ack && event_item.sample_valid) begin
        bit [19:0] r = 20'(event_item.sample);
        if (event_item.sample < rtt_floor(profile)) begin
          state.fb_counts[COUNT_RTT_FLOOR-13]++;
        end else begin
          window_now = longint'(event_item.event_time >> 10);
          if (state.min_rtt == 0 || window_now - state.min_start >= longint'(profile.min_window)) begin
            min_rtt_new   = r;
            min_start_new = window_now;
          end else if (r < state.min_rtt) begin
            min_rtt_new = r;
          end
          if (longint'(r) > longint'(profile.outlier) * longint'(min_rtt_new)) begin
            state.fb_counts[COUNT_RTT_OUTLIER-13]++;
          end else if (state.srtt == 0) begin
            srtt_new = {r, 4'd0};
          end else begin
            srtt_new = srtt_pre - (srtt_pre >> profile.srtt_shift) +
                ({r, 4'd0} >> profile.srtt_shift);
          end
        end
      end

      // ECN estimator
      p = feedback.acked_packets;
      e = (feedback.ecn_count < p) ? feedback.ecn_count : p;
      if (is_ecn && e == 0) e = 1;
      ecn_new = ecn_pre;
      if (is_ack && p > 0) begin
        longint unsigned sample_value = e * (65535 / p);
        ecn_new = ecn_pre - (ecn_pre >> profile.ecn_shift) + 16'(sample_value >> profile.ecn_shift);
      end

      // control law
      if (srtt_pre == 0) excess = 0;
      else if ((srtt_pre >> 4) <= profile.rtt_target) excess = 0;
      else excess = min_u64((srtt_pre >> 4) - profile.rtt_target, 65535);
      x_d = (excess * profile.gain_d) >> 16;
      x_e = (longint'(ecn_pre) * profile.gain_e) >> 24;
      marked = is_ack && e > 0;
      if (!is_ack) x = profile.trim_md;
      else if (marked) x = min_u64(profile.md_max, x_d + x_e);
      else x = min_u64(profile.md_max, x_d);
      // the stored tick starts up to 1,023 ns before the last decrease
      eligible = srtt_pre == 0 ||
          longint'(event_item.event_time) - (state.last_decrease + 1023) >= longint'(srtt_pre >> 4);
      if (bucket == 2) begin
        state.timer.counts[COUNTER_FB_WRITTEN_OFF-COUNTER_TIMEOUT]++;
        credit = 0;
      end else if (feedback.acked_bytes > remainder) begin
        state.fb_counts[COUNT_FB_ACKED_CLAMP-13]++;
        credit = remainder;
      end else begin
        credit = 22'(feedback.acked_bytes);
      end
      ai_new = state.ai_count;
      last_decrease_new = state.last_decrease;
      if (eligible && x > 0) begin
        longint unsigned cut = (longint'(cwnd_pre) * (256 - x)) >> 8;
        cwnd_new = 22'(max_u64(profile.cwnd_min, cut));
        ai_new = 0;
        last_decrease_new = longint'(event_item.event_time) & ~longint'(1023);
        state.set_ai_count(0);
      end else if (is_ack && !marked && x == 0 &&
                   (srtt_pre == 0 || (srtt_pre >> 4) < profile.rtt_target)) begin
        a = longint'(state.ai_count) + credit;
        if (a >= cwnd_pre) begin
          cwnd_new = 22'(min_u64(profile.cwnd_max, longint'(cwnd_pre) + profile.ai_step));
          ai_new   = 22'(min_u64(a - cwnd_pre, (1 << 22) - 1));
        end else begin
          cwnd_new = cwnd_pre;
          ai_new   = 22'(a);
        end
        // The scoreboard splits off every value whose increase could give
        // another cwnd before it applies the event, so only ai_count differs.
        foreach (state.ai_more[i]) begin
          longint unsigned sum = longint'(state.ai_more[i]) + credit;
          state.ai_more[i] = (sum >= cwnd_pre) ? 22'(min_u64(sum - cwnd_pre, (1 << 22) - 1)) :
              22'(sum);
        end
      end else begin
        cwnd_new = cwnd_pre;
      end

      // path slot
      slot_index = feedback.path;
      slot_value = state.slot[slot_index];
      score = slot_value[MODEL_SCORE_LSB+:4];
      epoch = slot_value[MODEL_EPOCH_LSB+:4];
      bad = slot_value[MODEL_BAD_LSB+:3];
      probing = slot_value[PROBING_MARK_BIT];
      dormant = slot_value[DORMANT_MARK_BIT];
      if (is_ack && probing && lcc_timer_model::is_boundary(state.timer, feedback.echo)) begin
        // the acknowledgement of the last active fire's probe
        probing = 0;
        if (e == 0) begin
          if (score < profile.score_init) score = profile.score_init;
          bad = 0;
        end else begin
          score = (score > profile.ecn_penalty) ? score - profile.ecn_penalty : 4'd0;
        end
      end else if (is_ack && e == 0 && probing) begin
        // a late answer leaves a probing slot as it is
      end else if (is_ack && e == 0) begin
        score = 4'(min_u64(15, longint'(score) + profile.ack_step));
        bad   = 0;
      end else if (is_ack) begin
        score = (score > profile.ecn_penalty) ? score - profile.ecn_penalty : 4'd0;
      end else begin
        score = (score > profile.trim_penalty) ? score - profile.trim_penalty : 4'd0;
        if (bad != 3'd7) bad = bad + 1;
        if (bad >= profile.bad_limit && !lcc_timer_model::last_live(
                state, profile, slot_index
            )) begin
          epoch = epoch + 1;
          score = 0;
          bad = 0;
          dormant = 0;
          probing = 1;
        end
      end
      slot_value[PROBING_MARK_BIT] = probing;
      slot_value[DORMANT_MARK_BIT] = dormant;
      slot_value[MODEL_SCORE_LSB+:4] = score;
      slot_value[MODEL_EPOCH_LSB+:4] = epoch;
      slot_value[MODEL_BAD_LSB+:3] = bad;
      state.slot[slot_index] = slot_value;

      state.inflight = state.inflight - credit;
      if (bucket == 1) state.timer.inflight_old = state.timer.inflight_old - credit;
      if (is_ack && credit != 0) begin
        state.timer.progress = 1'b1;
        state.timer.backoff  = 0;
      end
      // path marks by the period of the grant the echo answers
      if (state.timer.fire_count == 0 || lcc_timer_model::at_or_after(
              feedback.echo, state.timer.boundary_low
          )) begin
        state.timer.carried[slot_index] = 1'b0;
        state.timer.heard[slot_index]   = 1'b1;
      end
      if (state.timer.fire_count < 2 || lcc_timer_model::at_or_after(
              feedback.echo, state.timer.boundary_old_low
          ))
        state.timer.exposed[slot_index] = 1'b0;
      state.srtt = srtt_new;
      state.min_rtt = min_rtt_new;
      state.min_start = min_start_new;
      state.ecn_fraction = ecn_new;
      state.cwnd = cwnd_new;
      state.ai_count = ai_new;
      if (state.ai_more.size() != 0) state.tidy_ai_more();
      state.last_decrease = last_decrease_new;
      state.pace = pace_for(srtt_new, cwnd_new, profile);
      return 1;
    endfunction

    // Release of a head of `length` granted with release time `release_time`.
    static function void apply_grant(lcc_conn_state state, lcc_profile profile, int length,
                                     bit [31:0] release_time);
      longint unsigned step = (longint'(length) * pace_eff(state, profile)) >> 16;
      state.inflight = state.inflight + 22'(length);
      state.next_release = release_time + 32'(step);
      state.next_release_loose = 1'b0;
    endfunction

    static function void open_connection(lcc_conn_state state, int class_id, lcc_profile profile,
                                         longint unsigned command_time);
      bit [21:0] init = profile.cwnd_init;
      if (init < profile.cwnd_min) init = profile.cwnd_min;
      if (init > profile.cwnd_max) init = profile.cwnd_max;
      state.active = 1'b1;
      state.generation++;
      state.class_id = 3'(class_id);
      state.incarnation = !state.incarnation;
      state.cwnd = init;
      state.inflight = 0;
      state.set_ai_count(0);
      state.srtt = 0;
      state.min_rtt = 0;
      state.min_start = 0;
      state.ecn_fraction = 0;
      state.last_decrease = (longint'(command_time) & ~longint'(1023)) - (longint'(1) << 23);
      state.next_release = command_time[31:0];
      state.pace = profile.pace_min;
      foreach (state.slot[i]) state.slot[i] = 16'(profile.score_init);
      lcc_timer_model::open_connection(state, profile, command_time, command_time);
    endfunction
  endclass

  // expected answer of one request
  class lcc_expected;
    lcc_request             request;
    // immediate reasons it may be rejected with, as a bit mask by code
    bit              [15:0] reject_mask;
    // it may instead sit in the queue and be answered in order
    bit                     may_queue;
    // engine time of its arrival
    longint unsigned        arrival_time;
  endclass

  typedef enum int {
    HISTORY_FEEDBACK,
    HISTORY_RELEASE,
    HISTORY_COMMAND
  } history_kind_e;

  // One operation of a connection, kept for a few cycles so that a command
  // or an apply can be tried at each place the ordering rules allow.
  class lcc_history_item;
    history_kind_e    kind;
    int               cycle;
    lcc_fb_event      event_item;
    lcc_output_record record;
    lcc_expected      head;
    int               op;
    int               class_id;
    longint unsigned  command_time;
    // candidate states before a feedback or a command
    lcc_conn_state    states_before[$];
  endclass

  class lcc_conn_entry;
    int               conn;
    lcc_conn_state    candidates             [$];
    lcc_expected      queue                  [$];
    lcc_expected      immediate              [$];
    // arrival rejects seen whose request is one of several queued ones
    lcc_output_record unplaced               [$];
    bit               closing;
    int               close_cycle;
    int               command_cycle;
    int               command_done_cycle;
    bit               loose;
    int               last_feedback_cycle;
    longint unsigned  last_feedback_time;
    longint unsigned  last_release_time;
    longint unsigned  last_release_handshake;
    bit               has_release;
    lcc_history_item  history                [$];
    // states without the running command while its window is open
    lcc_history_item  command_item;
    lcc_conn_state    command_pre            [$];
    // states a READ may show besides the current ones
    bit               read_open;
    int               read_cycle;
    longint unsigned  read_time;
    lcc_conn_state    read_alternatives      [$];
    // States from before the fire whose probe left last, while a grant
    // decided before that fire can still follow the probe, and the
    // feedback seen since, which the store applies after the fire.
    bit               hold_open;
    int unsigned      hold_entropy;
    int unsigned      hold_boundary;
    longint unsigned  hold_fire_time;
    lcc_conn_state    hold_states            [$];
    lcc_fb_event      hold_events            [$];
  endclass

  function automatic void copy_states(lcc_conn_state from[$], output lcc_conn_state to[$]);
    to.delete();
    foreach (from[i]) to.push_back(from[i].copy());
  endfunction

  // Scoreboard around the reference model. It keeps, per connection, the
  // candidate states that the spec's free orderings allow, prunes them by
  // what the outputs and READ show, and checks every answer.
  class lcc_scoreboard;
    int                     cycle;
    longint unsigned        engine_time;
    int                     errors;
    int                     warnings;

    lcc_conn_entry          entries[int];
    lcc_profile             staging;
    lcc_profile             active_profile            [  NUM_CLASSES];
    lcc_profile             previous_profile          [  NUM_CLASSES];
    int                     apply_cycle               [  NUM_CLASSES];
    // cycle of the APPLY write's response, or the largest int until it comes
    int                     apply_response_cycle      [  NUM_CLASSES];
    bit                     apply_waiting;
    bit              [ 2:0] apply_waiting_class;
    int                     last_apply_accept_cycle;
    bit                     apply_written;
    bit              [ 2:0] apply_written_class;
    bit              [31:0] lead;
    bit              [31:0] horizon;
    bit              [31:0] staging_words             [PROFILE_WORDS];

    // error counters as a range of allowed values
    longint unsigned        count_low                 [ NUM_COUNTERS];
    longint unsigned        count_high                [ NUM_COUNTERS];

    // command in progress
    bit                     command_busy;
    bit                     init_done;
    int                     command_conn;
    int                     command_op;
    bit              [31:0] command_conn_register;
    lcc_conn_state          command_saved             [            $];
    bit                     command_predicted_refused;
    bit                     command_refusal_loose;
    bit                     command_immediate;
    longint unsigned        command_time;

    // paced grants must carry next_release exactly when this is set
    bit                     exact_paced_release;
    // set by try_release when the grant fits the model but is not exact
    bit                     trial_late;
    string                  late_text;
    int unsigned            paced_late;
    bit                     stalled_ever;
    longint unsigned        last_stall_time;

    int                     stall_cycles;
    int                     outstanding_count;
    int unsigned            grants;
    int unsigned            rejects;
    int unsigned            max_candidates;
    // READs matched by a candidate whose ai_count list was dropped
    int unsigned            ai_open_reads;
    // connections known before the last reset and without a request since
    bit                     before_reset              [int];

    function new();
      staging = new();
      reset();
    endfunction

    function void error(string text);
      errors++;
      if (errors <= 40) $display("SCOREBOARD ERROR cycle %0d E %0d: %s", cycle, engine_time, text);
    endfunction

    function void reset();
      foreach (entries[conn]) before_reset[conn] = 1'b1;
      entries.delete();
      staging = new();
      staging.to_words_array(staging_words);
      foreach (active_profile[i]) begin
        active_profile[i] = new();
        previous_profile[i] = active_profile[i];
        apply_cycle[i] = -1000;
        apply_response_cycle[i] = -1000;
      end
      last_apply_accept_cycle = -1000;
      apply_waiting = 1'b0;
      lead = LEAD_RESET;
      horizon = HORIZON_RESET;
      foreach (count_low[i]) begin
        count_low[i]  = 0;
        count_high[i] = 0;
      end
      count_high[COUNT_SCRUB_RAISED] = 1;
      count_high[COUNT_SCRUB_SKIPPED] = 1;
      command_busy = 1'b0;
      command_immediate = 1'b0;
      init_done = 1'b0;
      stalled_ever = 1'b0;
      command_conn_register = 0;
      outstanding_count = 0;
      apply_written = 1'b0;
      timer_next_ns = 0;
      timer_dirty = 1'b1;
      timer_watch.delete();
    endfunction

    function lcc_conn_entry entry(int conn);
      if (!entries.exists(conn)) begin
        lcc_conn_entry item = new();
        lcc_conn_state state = new();
        item.conn = conn;
        item.candidates.push_back(state);
        item.command_cycle = -1000;
        item.command_done_cycle = -1000;
        item.close_cycle = -1000;
        item.last_feedback_cycle = -1000;
        item.read_cycle = -1000;
        entries[conn] = item;
      end
      return entries[conn];
    endfunction

    function bit [7:0] generation_of(int conn);
      lcc_conn_entry item = entry(conn);
      return item.candidates[0].generation;
    endfunction

    function int outstanding();
      return outstanding_count;
    endfunction

    function void count(int index, int amount = 1);
      count_low[index] += amount;
      count_high[index] += amount;
    endfunction

    // profiles an operation of this class may use, issued in the cycles
    // from `first_cycle` on
    function void profiles_for(int class_id, int first_cycle, output lcc_profile list[$]);
      list.delete();
      list.push_back(active_profile[class_id]);
      if (first_cycle <= apply_response_cycle[class_id] &&
          previous_profile[class_id] != active_profile[class_id])
        list.push_back(previous_profile[class_id]);
    endfunction

    // Merges candidates that agree in every field but ai_count. Candidates
    // are looked up by a digest of those fields, since a connection can
    // hold thousands of them.
    // one state for `state` and `other`, with the counts of both as a range
    function void absorb(lcc_conn_state state, lcc_conn_state other);
      state.add_ai_values(other);
      foreach (other.fb_counts[c]) begin
        longint unsigned low = min_u64(state.fb_counts[c], other.fb_counts[c]);
        longint unsigned high = max_u64(
            state.fb_counts[c] + state.fb_spread[c], other.fb_counts[c] + other.fb_spread[c]
        );
        state.fb_counts[c] = 32'(low);
        state.fb_spread[c] = 32'(high - low);
      end
      foreach (other.timer.counts[c]) begin
        lcc_timer_state timer = state.timer;
        longint unsigned low = min_u64(timer.counts[c], other.timer.counts[c]);
        longint unsigned high = max_u64(
            timer.counts[c] + timer.spread[c], other.timer.counts[c] + other.timer.spread[c]
        );
        timer.counts[c] = 32'(low);
        timer.spread[c] = 32'(high - low);
      end
    endfunction

    // Joins states equal but for adjoining ranges of the boundary (`which`
    // 0) or the old boundary (1). A state that owes a probe keeps its range,
    // since the probe's time range is matched to it.
    function void merge_ranges(ref lcc_conn_state states[$], input int which);
      int groups[longint unsigned][$];
      bit gone[int];
      lcc_conn_state kept[$];
      foreach (states[i])
      if (states[i].timer.owed.size() == 0) groups[states[i].digest(which)].push_back(i);
      foreach (groups[key]) begin
        int members[$] = groups[key];
        if (members.size() < 2) continue;
        // join repeatedly until no two members adjoin
        for (bit joined = 1; joined;) begin
          joined = 0;
          foreach (members[a]) begin
            lcc_timer_state first;
            if (gone.exists(members[a])) continue;
            first = states[members[a]].timer;
            foreach (members[b]) begin
              lcc_timer_state second;
              bit [31:0] first_low, first_high, second_low, second_high;
              if (a == b || gone.exists(members[b])) continue;
              second = states[members[b]].timer;
              first_low = which ? first.boundary_old_low : first.boundary_low;
              first_high = which ? first.boundary_old_high : first.boundary_high;
              second_low = which ? second.boundary_old_low : second.boundary_low;
              second_high = which ? second.boundary_old_high : second.boundary_high;
              if (second_low != first_high + 1) continue;
              // the joined range stays below 2^31
              if (second_high - first_low >= 32'h4000_0000) continue;
              if (!states[members[a]].same(states[members[b]], which)) continue;
              absorb(states[members[a]], states[members[b]]);
              if (which) first.boundary_old_high = second_high;
              else first.boundary_high = second_high;
              gone[members[b]] = 1;
              joined = 1;
            end
          end
        end
      end
      if (gone.size() == 0) return;
      foreach (states[i]) if (!gone.exists(i)) kept.push_back(states[i]);
      states = kept;
    endfunction

    function void prune_duplicates(lcc_conn_entry item);
      prune_states(item, item.candidates);
      // the next timer scan opens and times its fire windows
      if (TIMERS_EN) timer_watch[item.conn] = 1;
    endfunction

    function void prune_states(lcc_conn_entry item, ref lcc_conn_state states[$]);
      lcc_conn_state kept[$];
      int by_digest[longint unsigned][$];
      foreach (states[i]) begin
        lcc_conn_state state = states[i];
        longint unsigned key = state.digest();
        bit duplicate = 0;
        if (by_digest.exists(key))
          foreach (by_digest[key][k]) begin
            int j = by_digest[key][k];
            if (!duplicate && kept[j].same(state)) begin
              duplicate = 1;
              absorb(kept[j], state);
            end
          end
        if (!duplicate) begin
          by_digest[key].push_back(kept.size());
          kept.push_back(state);
        end
      end
      // Candidates that differ only in adjoining ranges of a boundary stand
      // for the states of the range that covers both. Every echo inside a
      // fire's range splits it, so without this a connection that grants
      // every few hundred ns while no probe or READ pins its fire times
      // keeps a product of such parts over two fires.
      if (kept.size() > RANGE_MERGE_FROM) begin
        merge_ranges(kept, 0);
        merge_ranges(kept, 1);
      end
      if (kept.size() > MAX_CANDIDATES) begin
        loosen(item, $sformatf("more than %0d candidate states", MAX_CANDIDATES));
        while (kept.size() > MAX_CANDIDATES) void'(kept.pop_back());
      end
      if (kept.size() > max_candidates) max_candidates = kept.size();
      states = kept;
    endfunction

    // A deferred feedback event can only stay deferred while a release
    // issued before its ordering window can still be in the output path.
    function void expire_deferred(lcc_conn_entry item, bit force_all);
      lcc_conn_state kept[$];
      foreach (item.candidates[i]) begin
        lcc_conn_state state = item.candidates[i];
        if (state.deferred.size() != 0 && (force_all ||
            cycle - state.deferred[0].feedback.cycle - (stall_cycles - state.deferred[0].stall_at_handshake) >
            FB_ORDER_CYCLES + 64)) begin
          lcc_conn_state parts[$];
          apply_deferred(state, parts);
          foreach (parts[k]) kept.push_back(parts[k]);
        end else begin
          kept.push_back(state);
        end
      end
      item.candidates = kept;
      prune_duplicates(item);
    endfunction

    // A feedback event on a state, split where the timer boundaries leave
    // its bucket open.
    function void apply_split(lcc_conn_state state, lcc_fb_event event_item,
                              output lcc_conn_state parts[$]);
      lcc_timer_model::split_for_echo(state, event_item.feedback.echo, parts);
      lcc_timer_model::split_for_probe(parts, event_item.feedback);
      split_for_increase(parts, event_item);
      foreach (parts[k]) void'(lcc_ref_model::apply_feedback(parts[k], event_item));
    endfunction

    // Gives each ai_count value of a state its own state when the event's
    // acked bytes could take one of them to cwnd_eff below CWND_MAX, where
    // the increase would leave another cwnd. A state whose ai_count is open
    // is tried at 0 and at the largest value, which cover both outcomes.
    function void split_for_increase(ref lcc_conn_state work[$], input lcc_fb_event event_item);
      lcc_conn_state next[$];
      lcc_profile profile = event_item.profile;
      foreach (work[i]) begin
        lcc_conn_state state = work[i];
        bit [21:0] cwnd_pre = lcc_ref_model::cwnd_eff(state, profile);
        bit [21:0] values[$];
        bit reaches = 0;
        if ((state.ai_more.size() == 0 && !state.ai_open) || cwnd_pre >= profile.cwnd_max) begin
          next.push_back(state);
          continue;
        end
        if (state.ai_open) begin
          lcc_conn_state top = state.copy();
          state.ai_count = 0;
          top.ai_count   = 22'h3F_FFFF;
          next.push_back(state);
          next.push_back(top);
          continue;
        end
        state.ai_values(values);
        foreach (values[k])
        if (longint'(values[k]) + event_item.feedback.acked_bytes >= cwnd_pre) reaches = 1;
        if (!reaches) begin
          next.push_back(state);
          continue;
        end
        foreach (values[k]) begin
          lcc_conn_state part = state.copy();
          part.set_ai_count(values[k]);
          next.push_back(part);
        end
      end
      work = next;
    endfunction

    // the state's deferred feedback applied in order
    function void apply_deferred(lcc_conn_state state, output lcc_conn_state parts[$]);
      lcc_fb_event   events[$] = state.deferred;
      lcc_conn_state work  [$];
      state.deferred.delete();
      work.push_back(state);
      foreach (events[j]) begin
        lcc_conn_state next[$];
        foreach (work[k]) begin
          lcc_conn_state split[$];
          apply_split(work[k], events[j], split);
          foreach (split[m]) next.push_back(split[m]);
        end
        work = next;
      end
      parts = work;
    endfunction

    // per-cycle housekeeping
    function void tick(bit time_backward, bit time_limited, bit output_stalled);
      if (time_backward) count(COUNT_TIME_BACKWARD);
      if (time_limited) count(COUNT_TIME_STEP_LIMITED);
      // at most one SCRUB becomes pending every 16 cycles
      if (cycle % SCRUB_INTERVAL == 0) begin
        count_high[COUNT_SCRUB_RAISED]++;
        count_high[COUNT_SCRUB_SKIPPED]++;
      end
      if (output_stalled) begin
        stall_cycles++;
        stalled_ever = 1'b1;
        last_stall_time = engine_time;
      end
      if (TIMERS_EN) timer_scan();
    endfunction

    // Drops history entries that no ordering window can reach any more.
    function void trim_history(lcc_conn_entry item);
      bit running;
      while (item.history.size() != 0 && (item.history[0].kind != HISTORY_FEEDBACK ||
                                          cycle - item.history[0].cycle > APPLY_WINDOW_CYCLES + 4))
      void'(item.history.pop_front());
      // feedback may pass a command until the command completes
      running = command_busy && entries.exists(command_conn) && entries[command_conn] == item;
      if (item.command_item != null && cycle - item.command_item.cycle > COMMAND_WINDOW_CYCLES &&
          !running) begin
        item.command_item = null;
        item.command_pre.delete();
      end
    endfunction

    // index of the first feedback in the history at or after `first_cycle`
    function int history_from(lcc_conn_entry item, int first_cycle);
      foreach (item.history[k])
      if (item.history[k].kind == HISTORY_FEEDBACK && item.history[k].cycle >= first_cycle)
        return k;
      return -1;
    endfunction

    // Replays the history from entry `first`.
    function void replay(lcc_conn_entry item, int first, output lcc_conn_state result[$]);
      lcc_conn_state states[$];
      lcc_conn_state next[$];
      string reasons[$];
      copy_states(item.history[first].states_before, states);
      for (int k = first; k < item.history.size(); k++) begin
        lcc_history_item step = item.history[k];
        case (step.kind)
          HISTORY_FEEDBACK: feedback_states(states, step.event_item, next);
          HISTORY_RELEASE: release_states(states, step.record, step.head, next, reasons, 0);
          default: command_states(step, states, next);
        endcase
        states = next;
      end
      result = states;
    endfunction

    // requests

    function void request(lcc_request request);
      lcc_expected expected = new();
      lcc_conn_entry item;
      bit queued_possible = 0;
      bit [15:0] mask = 0;
      lcc_profile profiles[$];
      expected.request = request;
      expected.arrival_time = request.engine_time;
      outstanding_count++;
      before_reset.delete(request.conn);
      if (request.conn >= NUM_CONN) begin
        expected.reject_mask = 16'(1) << REJECT_RANGE;
        entry(request.conn).immediate.push_back(expected);
        return;
      end
      if (request.length == 0 || request.length > LENGTH_MAX) begin
        expected.reject_mask = 16'(1) << REJECT_LENGTH;
        entry(request.conn).immediate.push_back(expected);
        return;
      end
      item = entry(request.conn);
      expire_deferred(item, 0);
      foreach (item.candidates[i]) begin
        lcc_conn_state state = item.candidates[i];
        bit active_possible = state.active;
        bit inactive_possible = !state.active;
        // a command written within the window may or may not have run
        if (cycle - item.command_cycle <= COMMAND_WINDOW_CYCLES) begin
          active_possible   = 1;
          inactive_possible = 1;
        end
        if (item.closing && cycle - item.close_cycle < CLOSE_WINDOW_CYCLES) begin
          mask[REJECT_CLOSED] = 1;
          queued_possible = 1;
        end
        if (inactive_possible) mask[REJECT_INACTIVE] = 1;
        if (!active_possible) continue;
        profiles_for(state.class_id, cycle, profiles);
        if (request.class_id != state.class_id) begin
          mask[REJECT_CLASS] = 1;
          continue;
        end
        foreach (profiles[p]) begin
          bit pending_low, pending_high;
          if (request.length > profiles[p].cwnd_min) begin
            mask[REJECT_OVERSIZE] = 1;
            continue;
          end
          pending_high = queued_count(item) >= profiles[p].pending_limit;
          // releases the output has not shown yet may have emptied the queue
          pending_low  = pending_high && !exact_pending(item, profiles[p]);
          if (pending_high) mask[REJECT_PENDING] = 1;
          if (!pending_high || pending_low) queued_possible = 1;
        end
      end
      if (!queued_possible) begin
        expected.reject_mask = mask;
        item.immediate.push_back(expected);
        return;
      end
      expected.reject_mask = mask;
      expected.may_queue   = 1;
      if (queued_count(item) == 0) begin
        defer_recent_feedback(item);
        foreach (item.candidates[i])
        if (item.candidates[i].release_lower < request.engine_time)
          item.candidates[i].release_lower = request.engine_time;
      end
      item.queue.push_back(expected);
    endfunction

    // A request whose handshake follows feedback of its connection within
    // the ordering window may be enqueued and released ahead of it. Each
    // trailing run of such feedback is tried held behind that release.
    function void defer_recent_feedback(lcc_conn_entry item);
      int first;
      trim_history(item);
      first = item.history.size();
      while (first > 0 && item.history[first-1].kind == HISTORY_FEEDBACK &&
             cycle - item.history[first-1].cycle <= FB_ORDER_CYCLES)
      first--;
      for (int j = first; j < item.history.size(); j++) begin
        lcc_conn_state states[$];
        copy_states(item.history[j].states_before, states);
        for (int k = j; k < item.history.size(); k++) begin
          lcc_conn_state next[$];
          defer_states(states, item.history[k].event_item, next);
          states = next;
        end
        foreach (states[i]) item.candidates.push_back(states[i]);
      end
      prune_duplicates(item);
    endfunction

    function void defer_states(lcc_conn_state states[$], lcc_fb_event event_item,
                               output lcc_conn_state next[$]);
      lcc_profile profiles[$];
      next.delete();
      foreach (states[i]) begin
        profiles_for(states[i].class_id, event_item.feedback.cycle, profiles);
        foreach (profiles[p]) begin
          lcc_conn_state later = states[i].copy();
          later.deferred.push_back(event_item.with_profile(profiles[p]));
          next.push_back(later);
        end
      end
    endfunction

    // the DUT's pending count equals the model's when no release can pop
    function bit exact_pending(lcc_conn_entry item, lcc_profile profile);
      if (item.queue.size() == 0) return 1;
      foreach (item.queue[i]) if (item.queue[i].reject_mask != 0) return 0;
      foreach (item.candidates[i])
      if (lcc_ref_model::wake(item.candidates[i], profile, item.queue[0].request.length)) return 0;
      return 1;
    endfunction

    // feedback

    function void feedback(lcc_feedback feedback);
      lcc_fb_event event_item = new();
      bit future, old;
      bit [31:0] sample;
      lcc_conn_entry item;
      lcc_history_item history;
      lcc_conn_state next[$];
      event_item.feedback = feedback;
      event_item.event_time = feedback.engine_time;
      event_item.stall_at_handshake = stall_cycles;
      if (feedback.conn >= NUM_CONN) begin
        count(COUNT_FB_RANGE);
        return;
      end
      if (feedback.fb_type > FB_TYPE_NACK) begin
        count(COUNT_FB_TYPE);
        return;
      end
      if (feedback.fb_type == FB_TYPE_NACK && !TRIM_EN) begin
        count(COUNT_FB_TRIM_DISABLED);
        return;
      end
      if (feedback.fb_type != FB_TYPE_NACK) begin
        lcc_ref_model::sample_check(feedback, feedback.engine_time, 20'(horizon), future, old,
                                    sample);
        if (future) count(COUNT_FB_TS_FUTURE);
        if (old) count(COUNT_FB_TS_OLD);
        event_item.sample_valid = !future && !old;
        event_item.sample = sample;
      end
      item = entry(feedback.conn);
      expire_deferred(item, 0);
      trim_history(item);
      timer_branch(item, feedback.conn);
      event_item.queued = item.queue.size() != 0;
      if (event_item.queued) event_item.head_length = item.queue[0].request.length;
      if (item.read_open && (cycle - item.read_cycle <= COMMAND_WINDOW_CYCLES || command_busy))
        foreach (item.candidates[i]) item.read_alternatives.push_back(item.candidates[i].copy());
      history = new();
      history.kind = HISTORY_FEEDBACK;
      history.cycle = cycle;
      history.event_item = event_item;
      copy_states(item.candidates, history.states_before);
      feedback_states(item.candidates, event_item, next);
      // the running command may follow this event
      if (item.command_item != null) begin
        lcc_conn_state pre_next[$];
        lcc_conn_state swapped [$];
        feedback_states(item.command_pre, event_item, pre_next);
        command_states(item.command_item, pre_next, swapped);
        foreach (swapped[i]) next.push_back(swapped[i]);
        item.command_pre = pre_next;
      end
      item.history.push_back(history);
      if (item.hold_open) item.hold_events.push_back(event_item);
      item.last_feedback_cycle = cycle;
      item.last_feedback_time = event_item.event_time;
      item.candidates = next;
      prune_duplicates(item);
    endfunction

    // A feedback event applied to each state, with each profile it may use,
    // and held behind a release that may be in flight.
    function void feedback_states(lcc_conn_state states[$], lcc_fb_event event_item,
                                  output lcc_conn_state next[$]);
      lcc_profile profiles[$];
      next.delete();
      foreach (states[i]) begin
        lcc_conn_state state = states[i];
        profiles_for(state.class_id, event_item.feedback.cycle, profiles);
        foreach (profiles[p]) begin
          lcc_fb_event use_item = event_item.with_profile(profiles[p]);
          if (event_item.queued && (state.deferred.size() != 0 || lcc_ref_model::wake(
                  state, profiles[p], event_item.head_length
              ))) begin
            lcc_conn_state later = state.copy();
            later.deferred.push_back(use_item);
            next.push_back(later);
          end
          if (state.deferred.size() == 0) begin
            lcc_conn_state parts[$];
            lcc_timer_model::split_for_echo(state.copy(), use_item.feedback.echo, parts);
            lcc_timer_model::split_for_probe(parts, use_item.feedback);
            split_for_increase(parts, use_item);
            foreach (parts[k]) begin
              // a dropped event leaves cwnd and pace as stored, which the bounds
              // of a newer profile need not contain
              if (lcc_ref_model::apply_feedback(parts[k], use_item))
                check_bounds(parts[k], profiles[p], "feedback");
              next.push_back(parts[k]);
            end
          end
        end
      end
    endfunction

    function void check_bounds(lcc_conn_state state, lcc_profile profile, string where);
      if (!state.active) return;
      if (state.cwnd < profile.cwnd_min || state.cwnd > profile.cwnd_max)
        error($sformatf("model cwnd %0d outside bounds after %s", state.cwnd, where));
      if (state.pace < profile.pace_min || state.pace > profile.pace_max)
        error($sformatf("model pace %0d outside bounds after %s", state.pace, where));
      if (state.srtt != 0 && state.srtt < 16 * lcc_ref_model::rtt_floor(profile))
        error($sformatf("model srtt %0d below the floor after %s", state.srtt, where));
    endfunction

    function void loosen(lcc_conn_entry item, string why);
      if (!item.loose) begin
        warnings++;
        if (warnings <= 10) $display("NOTE cycle %0d: conn %0d: connection checks relaxed: %s", cycle, item.conn, why);
      end
      item.loose = 1;
    endfunction

    // outputs

    function void output_record(lcc_output_record record);
      lcc_conn_entry item;
      if (record.kind == 2'd3 || (record.kind == KIND_PROBE && !TIMERS_EN)) begin
        error($sformatf("unexpected record %s", record.sprint()));
        return;
      end
      if (before_reset.exists(record.conn)) begin
        error($sformatf("record of a request from before reset: %s", record.sprint()));
        return;
      end
      item = entry(record.conn);
      expire_deferred(item, 0);
      if (record.kind == KIND_PROBE) begin
        probe_record(item, record);
        return;
      end
      if (record.kind == KIND_REJECT) begin
        rejects++;
        if (record.release_time != 0 || record.entropy[15:8] != 0)
          error($sformatf("reject with nonzero release or entropy high byte: %s", record.sprint()));
        if (record.reason >= REJECT_RANGE && record.reason <= REJECT_CLOSED)
          count(COUNT_TX_RANGE + int'(record.reason) - 1);
        case (record.reason)
          REJECT_RANGE, REJECT_LENGTH, REJECT_INACTIVE, REJECT_CLASS, REJECT_OVERSIZE,
            REJECT_PENDING:
          match_immediate(item, record);
          REJECT_WINDOW: release_head(item, record);
          REJECT_CLOSED: begin
            drop_unplaced_heads(item, record.length);
            if (item.queue.size() != 0 && item.closing && item.queue[0].may_queue &&
                item.queue[0].request.length == record.length)
              pop_queue(item);
            else match_immediate(item, record);
          end
          default: error($sformatf("unknown reject reason: %s", record.sprint()));
        endcase
      end else begin
        grants++;
        release_head(item, record);
      end
    endfunction

    function void pop_queue(lcc_conn_entry item);
      void'(item.queue.pop_front());
      outstanding_count--;
    endfunction

    function void match_immediate(lcc_conn_entry item, lcc_output_record record);
      if (ARRIVAL_REJECTS[record.reason]) begin
        match_arrival(item, record);
        return;
      end
      foreach (item.immediate[i]) begin
        if (item.immediate[i].reject_mask[record.reason] &&
            item.immediate[i].request.length == record.length) begin
          item.immediate.delete(i);
          outstanding_count--;
          return;
        end
      end
      foreach (item.queue[i]) begin
        if (item.queue[i].reject_mask[record.reason] &&
            item.queue[i].request.length == record.length) begin
          item.queue.delete(i);
          outstanding_count--;
          return;
        end
      end
      error($sformatf("no request expects %s", record.sprint()));
    endfunction

    // Rejects decided in the queue at arrival leave in request order, so
    // every request older than the one a record answers and still waiting
    // in the queue was queued. When the oldest request that allows the
    // record is a definite reject, the record answers it. When several
    // queued requests allow it, the record stays unplaced until the grants
    // or later rejects leave only as many of them as records.
    function void match_arrival(lcc_conn_entry item, lcc_output_record record);
      int immediate_index = -1;
      int queue_index = -1;
      int queue_matches = 0;
      int unsigned answered_id;
      foreach (item.immediate[i]) begin
        if (immediate_index < 0 && item.immediate[i].reject_mask[record.reason] &&
            item.immediate[i].request.length == record.length)
          immediate_index = i;
      end
      foreach (item.queue[i]) begin
        if (item.queue[i].reject_mask[record.reason] &&
            item.queue[i].request.length == record.length) begin
          if (queue_index < 0) queue_index = i;
          queue_matches++;
        end
      end
      if (immediate_index < 0 && queue_index < 0) begin
        error($sformatf("no request expects %s", record.sprint()));
        return;
      end
      outstanding_count--;
      if (queue_index < 0 || (immediate_index >= 0 && item.immediate[immediate_index].request.id <
                                                       item.queue[queue_index].request.id)) begin
        answered_id = item.immediate[immediate_index].request.id;
        item.immediate.delete(immediate_index);
      end else begin
        answered_id = item.queue[queue_index].request.id;
        item.unplaced.push_back(record);
        if (queue_matches > 1) answered_id = item.queue[queue_index].request.id - 1;
        place_rejects(item);
      end
      foreach (item.queue[i])
      if (item.queue[i].request.id < answered_id && !unplaced_allows(item, item.queue[i]))
        item.queue[i].reject_mask = item.queue[i].reject_mask & ~ARRIVAL_REJECTS;
      foreach (item.immediate[i]) begin
        lcc_expected older = item.immediate[i];
        if (older.request.id < answered_id && older.reject_mask != 0 &&
            (older.reject_mask & ~ARRIVAL_REJECTS) == 0)
          error($sformatf(
                "%s leaves before the reject of earlier %s", record.sprint(), older.request.sprint()
                ));
      end
    endfunction

    function bit unplaced_allows(lcc_conn_entry item, lcc_expected expected);
      foreach (item.unplaced[k])
      if (expected.reject_mask[item.unplaced[k].reason] &&
          expected.request.length == item.unplaced[k].length)
        return 1;
      return 0;
    endfunction

    // An unplaced reject answers its queued requests once no more of them
    // are left than such rejects.
    function void place_rejects(lcc_conn_entry item);
      for (int k = 0; k < item.unplaced.size();) begin
        lcc_output_record record = item.unplaced[k];
        int records = 0;
        int requests = 0;
        foreach (item.unplaced[j])
        if (item.unplaced[j].reason == record.reason && item.unplaced[j].length == record.length)
          records++;
        foreach (item.queue[i])
        if (item.queue[i].reject_mask[record.reason] && item.queue[i].request.length == record.length)
          requests++;
        if (requests > records) begin
          k++;
          continue;
        end
        if (requests < records)
          error($sformatf(
                "%0d requests left for %0d rejects like %s", requests, records, record.sprint()));
        for (int i = item.queue.size() - 1; i >= 0; i--)
        if (item.queue[i].reject_mask[record.reason] && item.queue[i].request.length == record.length)
          item.queue.delete(i);
        for (int j = item.unplaced.size() - 1; j >= 0; j--)
        if (item.unplaced[j].reason == record.reason && item.unplaced[j].length == record.length)
          item.unplaced.delete(j);
        k = 0;
      end
    endfunction

    // A queued request that allows an unplaced reject and is passed over by
    // a later answer of its connection is the one that reject answered.
    function bit take_unplaced(lcc_conn_entry item, lcc_expected expected);
      foreach (item.unplaced[k]) begin
        if (expected.reject_mask[item.unplaced[k].reason] &&
            expected.request.length == item.unplaced[k].length) begin
          item.unplaced.delete(k);
          return 1;
        end
      end
      return 0;
    endfunction

    // Queued requests ahead of an answer of another length that unplaced
    // rejects answered.
    function void drop_unplaced_heads(lcc_conn_entry item, int length);
      while (item.queue.size() != 0 && item.queue[0].request.length != length &&
             take_unplaced(item, item.queue[0])) void'(item.queue.pop_front());
    endfunction

    // requests the connection holds, without those unplaced rejects answered
    function int queued_count(lcc_conn_entry item);
      return item.queue.size() - item.unplaced.size();
    endfunction

    // A grant or WINDOW reject answers the head of the connection's queue.
    function void release_head(lcc_conn_entry item, lcc_output_record record);
      lcc_expected head;
      lcc_conn_state next[$];
      string reasons[$];
      if (record.conn >= NUM_CONN) begin
        error($sformatf("record for a connection out of range: %s", record.sprint()));
        return;
      end
      // heads that may have been rejected at once do not block the order
      while (item.queue.size() != 0 && item.queue[0].reject_mask != 0 &&
             item.queue[0].request.length != record.length) begin
        lcc_expected moved = item.queue.pop_front();
        if (take_unplaced(item, moved)) continue;
        moved.may_queue = 0;
        item.immediate.push_back(moved);
      end
      if (item.queue.size() == 0) begin
        error($sformatf("%s with nothing queued on the connection", record.sprint()));
        return;
      end
      head = item.queue[0];
      if (head.request.length != record.length) begin
        error($sformatf("%s out of order: head is %s", record.sprint(), head.request.sprint()));
        pop_queue(item);
        return;
      end
      if (!head.may_queue) error($sformatf("%s for a request rejected at once", record.sprint()));
      pop_queue(item);
      requeue_pending(item);
      place_rejects(item);
      if (item.loose) return;
      trim_history(item);
      timer_branch(item, record.conn);
      if (item.hold_open) hold_release(item, record, head, next, reasons);
      else release_states(item.candidates, record, head, next, reasons);
      if (item.command_item != null) begin
        lcc_conn_state pre_next[$];
        string pre_reasons[$];
        release_states(item.command_pre, record, head, pre_next, pre_reasons, 0);
        item.command_pre = pre_next;
      end
      if (item.history.size() != 0) begin
        lcc_history_item history = new();
        history.kind   = HISTORY_RELEASE;
        history.cycle  = cycle;
        history.record = record;
        history.head   = head;
        item.history.push_back(history);
      end
      entries[record.conn].last_release_handshake = record.engine_time;
      if (next.size() == 0) begin
        error($sformatf(
              "%s does not match the model: %s (state %s)",
              record.sprint(),
              reasons[0],
              item.candidates[0].sprint()
              ));
        return;
      end
      item.candidates = next;
      prune_duplicates(item);
    endfunction

    // A grant or WINDOW reject applied to each state and profile that allow it.
    function void release_states(lcc_conn_state states[$], lcc_output_record record,
                                 lcc_expected head, output lcc_conn_state next[$],
                                 output string reasons[$], input bit report_late = 1);
      lcc_profile profiles[$];
      bit all_late = 1;
      next.delete();
      reasons.delete();
      foreach (states[i]) begin
        lcc_conn_state state = states[i];
        // the decision may lie anywhere from the head's arrival on
        profiles_for(state.class_id, head.request.cycle, profiles);
        foreach (profiles[p]) begin
          lcc_conn_state trial = state.copy();
          string why;
          trial_late = 0;
          if (try_release(trial, profiles[p], record, head, why)) begin
            lcc_conn_state parts[$];
            if (!trial_late) all_late = 0;
            // feedback held behind this release may follow later ones too
            if (trial.deferred.size() != 0) next.push_back(trial.copy());
            apply_deferred(trial, parts);
            foreach (parts[k]) next.push_back(parts[k]);
          end else begin
            reasons.push_back(why);
          end
        end
      end
      // The model goes on with the late grant, so one late release is
      // one error and does not derail later checks.
      if (next.size() != 0 && all_late && report_late) begin
        paced_late++;
        error(late_text);
      end
    endfunction

    function bit try_release(lcc_conn_state state, lcc_profile profile, lcc_output_record record,
                             lcc_expected head, output string why);
      bit fit = lcc_ref_model::fits(state, profile, record.length);
      longint unsigned low = max_u64(state.release_lower, head.arrival_time);
      longint unsigned high = record.engine_time;
      bit closing_allowed = entries[record.conn].closing;
      if (!state.active && !closing_allowed) begin
        why = "connection closed";
        return 0;
      end
      if (record.kind == KIND_REJECT) begin
        if (fit || state.inflight != 0) begin
          why = $sformatf(
              "WINDOW reject with fit %0d inflight %0d cwnd_eff %0d",
              fit,
              state.inflight,
              lcc_ref_model::cwnd_eff(
                  state, profile
              )
          );
          return 0;
        end
        return 1;
      end
      if (!fit) begin
        why = $sformatf(
            "grant above the window: inflight %0d length %0d cwnd_eff %0d",
            state.inflight,
            record.length,
            lcc_ref_model::cwnd_eff(
                state, profile
            )
        );
        return 0;
      end
      if (!entropy_ok(record.conn, state, profile, record.entropy)) begin
        why = $sformatf("entropy %h matches no used slot with a score", record.entropy);
        return 0;
      end
      begin
        bit [31:0] release_time;
        bit [31:0] next_release = state.next_release;
        bit found = 0;
        // release equal to next_release, when it is not below the earliest T + 64
        if (state.next_release_loose) begin
          // OPEN time known only within a window: next_release lies in it
          next_release = state.next_release_high;
        end else if (exact_paced_release && lead == LEAD_RESET) begin
          // the node went in no later than these, so it was drained in time
          longint unsigned insert_time = max_u64(
              low,
              max_u64(
                  entries[record.conn].last_feedback_time,
                  entries[record.conn].last_release_handshake)
          );
          bit [31:0] room = next_release - 32'(insert_time);
          bit quiet = !stalled_ever || last_stall_time + PACED_QUIET_NS < insert_time;
          if (!room[31] && room >= PACED_MARGIN_NS && quiet &&
              record.release_time != next_release[18:0]) begin
            trial_late = 1;
            late_text = $sformatf(
                "paced %s released at %h, next_release %0d (%0d ns after the insert)",
                record.sprint(),
                record.release_time,
                next_release,
                room
            );
          end
        end
        if (record.release_time == next_release[18:0] && max_time32(
                next_release, 32'(low + DECISION_LATENCY_NS)
            ) == next_release) begin
          release_time = next_release;
          found = 1;
        end else begin
          longint unsigned base = low + DECISION_LATENCY_NS;
          longint unsigned offset = 19'(record.release_time - base[18:0]);
          // a window longer than the field's range holds one decision time
          // every 2^19 ns, and the earliest one past next_release is taken
          for (
              longint unsigned decision = low + offset;
              !found && decision <= high;
              decision += longint'(1) << RELEASE_FIELD_WIDTH
          ) begin
            if (max_time32(
                    next_release, 32'(decision + DECISION_LATENCY_NS)
                ) == 32'(decision + DECISION_LATENCY_NS)) begin
              release_time = 32'(decision + DECISION_LATENCY_NS);
              found = 1;
              state.release_lower = decision;
            end
          end
        end
        if (!found) begin
          why = $sformatf(
              "release field %h: next_release %0d, decision window %0d to %0d",
              record.release_time,
              next_release,
              low,
              high
          );
          return 0;
        end
        if (state.release_lower < low) state.release_lower = low;
        begin
          bit [21:0] inflight_before = state.inflight;
          lcc_ref_model::apply_grant(state, profile, record.length, release_time);
          lcc_timer_model::grant(state, lcc_timer_model::slot_of(
                                 record.conn, state, profile, record.entropy), inflight_before);
        end
        entries[record.conn].last_release_time = release_time;
        entries[record.conn].has_release = 1;
      end
      return 1;
    endfunction

    // A probing slot has weight 0. With every weight 0 each slot not
    // probing has weight 1, or each used slot when all are probing.
    function bit entropy_ok(int conn, lcc_conn_state state, lcc_profile profile,
                            bit [15:0] entropy);
      int used = profile.used_paths();
      bit any_score = 0;
      bit any_live = 0;
      for (int i = 0; i < used; i++) begin
        if (!state.slot[i][PROBING_MARK_BIT]) any_live = 1;
        if (!state.slot[i][PROBING_MARK_BIT] && state.slot[i][3:0] != 0) any_score = 1;
      end
      for (int i = 0; i < used; i++) begin
        bit probing = state.slot[i][PROBING_MARK_BIT];
        if (any_score && (probing || state.slot[i][3:0] == 0)) continue;
        if (!any_score && any_live && probing) continue;
        if (lcc_ref_model::entropy(conn, i, state.slot[i][7:4]) == entropy) return 1;
      end
      return 0;
    endfunction

    // timeout tracker

    // engine time after which timer_scan must look at every connection
    longint unsigned timer_next_ns;
    bit              timer_dirty;

    // Adds, for every candidate whose timer node may have fired already,
    // a copy with that fire applied. Called before each operation of the
    // connection, so the fire falls at every place between them.
    function void timer_branch(lcc_conn_entry item, int conn);
      lcc_conn_state added[$];
      if (!TIMERS_EN || item.loose) return;
      foreach (item.candidates[i]) begin
        lcc_conn_state work[$];
        work.push_back(item.candidates[i]);
        for (int node = 0; node < 2; node++) begin
          lcc_conn_state more[$];
          foreach (work[k]) begin
            lcc_timer_state timer = work[k].timer;
            if (timer.linked[node] && timer.open_cycle[node] >= 0) begin
              lcc_conn_state fired = work[k].copy();
              fire_now(conn, fired, node, engine_time + 32);
              more.push_back(fired);
            end
          end
          foreach (more[k]) begin
            work.push_back(more[k]);
            added.push_back(more[k]);
          end
        end
      end
      foreach (added[i]) item.candidates.push_back(added[i]);
      if (added.size() != 0) prune_duplicates(item);
    endfunction

    // applies the fire of `node`, issued by `latest` at the latest
    function void fire_now(int conn, lcc_conn_state state, int node, longint unsigned latest);
      lcc_profile profile = active_profile[state.class_id];
      longint signed start = lcc_timer_model::tick_start(state.timer.node_low[node], engine_time);
      longint unsigned earliest = (start < 0) ? 0 : longint'(start);
      if (earliest > latest) earliest = latest;
      lcc_timer_model::fire(conn, state, profile, node, earliest, latest, cycle - stall_cycles);
      check_bounds(state, profile, "timeout");
    endfunction

    // connections with an open fire window or an owed probe
    bit timer_watch[int];
    // cycles a test adds to the fire window, for fires that share their
    // tick with many others
    int timer_late_extra;

    // Opens the fire window of every node whose due tick has come, applies
    // the fires that can wait no longer, and drops candidates whose probe
    // never came. Only watched connections are visited until the next due
    // tick starts or a fire or open changes a due tick.
    function void timer_scan();
      bit [19:0] now_tick = lcc_timer_model::tick(engine_time);
      bit full = timer_dirty || engine_time >= timer_next_ns;
      int visit[$];
      if (!full && timer_watch.size() == 0) return;
      if (full) begin
        timer_dirty   = 0;
        timer_next_ns = 64'hFFFF_FFFF_FFFF_FFFF;
        timer_watch.delete();
        foreach (entries[conn]) visit.push_back(conn);
      end else begin
        foreach (timer_watch[conn]) visit.push_back(conn);
      end
      foreach (visit[v]) begin
        if (timer_scan_entry(visit[v], now_tick)) timer_watch[visit[v]] = 1;
        else if (timer_watch.exists(visit[v])) timer_watch.delete(visit[v]);
      end
    endfunction

    // one connection of timer_scan; returns 1 while it needs watching
    function bit timer_scan_entry(int conn, bit [19:0] now_tick);
      lcc_conn_entry item = entries[conn];
      lcc_conn_state kept[$];
      bit changed = 0;
      bit watch = 0;
      if (item.loose) return 0;
      foreach (item.candidates[i]) begin
        lcc_conn_state state = item.candidates[i];
        lcc_timer_state timer = state.timer;
        bit missing = 0;
        for (int node = 0; node < 2; node++) begin
          if (!timer.linked[node]) continue;
          if (timer.open_cycle[node] < 0) begin
            if (lcc_timer_model::tick_reached(timer.node_low[node], now_tick)) begin
              timer.open_cycle[node] = cycle;
              changed = 1;
            end else begin
              longint signed start = lcc_timer_model::tick_start(timer.node_low[node], engine_time);
              if (start >= 0 && longint'(start) < timer_next_ns) timer_next_ns = longint'(start);
            end
          end
          if (timer.open_cycle[node] >= 0 && timer.late_cycle[node] < 0 &&
              lcc_timer_model::tick_reached(
                  timer.node_high[node], now_tick
              )) begin
            timer.late_cycle[node] = cycle;
            timer.late_stall[node] = stall_cycles;
          end
          if (timer.late_cycle[node] >= 0 && cycle - timer.late_cycle[node] -
              (stall_cycles - timer.late_stall[node]) >
              TIMER_LATE_CYCLES + timer_late_extra) begin
            fire_now(conn, state, node, engine_time);
            changed = 1;
          end
          if (timer.open_cycle[node] >= 0 || changed) watch = 1;
        end
        foreach (timer.owed[k]) begin
          watch = 1;
          if (cycle - stall_cycles > timer.owed[k].deadline) missing = 1;
        end
        if (missing) changed = 1;
        else kept.push_back(state);
      end
      if (changed) begin
        if (kept.size() == 0)
          error($sformatf(
                "conn %0d: no probe record for the fire of the model (%s)",
                conn,
                item.candidates[0].timer.sprint()
                ));
        else item.candidates = kept;
        prune_duplicates(item);
      end
      return watch;
    endfunction

    // A probe record must be the probe of a fire in some candidate, applied
    // already or still open.
    function void probe_record(lcc_conn_entry item, lcc_output_record record);
      lcc_conn_state kept[$];
      if (record.length != 0)
        error($sformatf("probe with length %0d: %s", record.length, record.sprint()));
      if (item.loose) return;
      timer_branch(item, record.conn);
      close_hold(item);
      foreach (item.candidates[i]) begin
        lcc_timer_state timer = item.candidates[i].timer;
        foreach (timer.owed[k]) begin
          lcc_owed_probe probe = timer.owed[k];
          bit [31:0] offset = 32'(19'(record.release_time - probe.time_low[18:0]));
          bit [31:0] value = probe.time_low + offset;
          if (probe.entropy == record.entropy && offset <= probe.time_high - probe.time_low) begin
            lcc_conn_state state = item.candidates[i].copy();
            pin_fire_time(state.timer, probe, value);
            state.timer.owed.delete(k);
            kept.push_back(state);
            if (!item.hold_open) begin
              item.hold_open = 1;
              item.hold_entropy = record.entropy;
              item.hold_boundary = value;
              item.hold_fire_time = engine_time - longint'(32'(engine_time[31:0] - (value - 32'd64)));
            end
            break;
          end
        end
      end
      if (kept.size() == 0) begin
        error($sformatf(
              "%s matches no probe of the model (%s)",
              record.sprint(),
              item.candidates[0].timer.sprint()
              ));
        return;
      end
      open_hold(item);
      item.candidates = kept;
      prune_duplicates(item);
    endfunction

    // Keeps the candidates that have not applied the fire of the probe just
    // seen, when a grant of the connection may still be on its way out.
    // Such a grant may have been decided before the fire.
    function void open_hold(lcc_conn_entry item);
      bit [19:0] fire_tick = lcc_timer_model::tick(item.hold_fire_time);
      if (!item.hold_open) return;
      if (item.queue.size() != 0) begin
        foreach (item.candidates[i]) begin
          lcc_timer_state timer = item.candidates[i].timer;
          if (timer.owed.size() != 0) continue;
          for (int node = 0; node < 2; node++)
          if (timer.linked[node] && timer.open_cycle[node] >= 0 && lcc_timer_model::tick_reached(
                  timer.node_low[node], fire_tick
              )) begin
            lcc_conn_state state = item.candidates[i].copy();
            state.timer.hold_node = node;
            item.hold_states.push_back(state);
          end
        end
      end
      if (item.hold_states.size() == 0) close_hold(item);
      else prune_states(item, item.hold_states);
    endfunction

    function void close_hold(lcc_conn_entry item);
      item.hold_open = 0;
      item.hold_states.delete();
      item.hold_events.delete();
    endfunction

    // Applies the held fire to a state from before it, at the time its
    // probe showed. The fire must send that probe again.
    function bit refire(lcc_conn_entry item, lcc_conn_state state);
      lcc_timer_state timer = state.timer;
      lcc_profile profile = active_profile[state.class_id];
      lcc_timer_model::fire(item.conn, state, profile, timer.hold_node, item.hold_fire_time,
                            item.hold_fire_time, cycle - stall_cycles);
      check_bounds(state, profile, "timeout");
      if (timer.owed.size() != 1 || timer.owed[0].entropy != item.hold_entropy ||
          timer.owed[0].time_low != item.hold_boundary)
        return 0;
      timer.owed.delete();
      return 1;
    endfunction

    // A grant or WINDOW reject while a hold is open. The store applies a
    // release before a fire when its operation issued first, at a smaller
    // engine time. A release field below the probe's T + 64 therefore puts
    // the release before the fire, and only the held states may take it.
    // A paced grant's field is its next_release and shows only that the
    // release issued between its node's drain, LEAD ns before the start of
    // its 16 ns slot, and next_release - 64, and an unpaced one with the
    // field equal to T + 64 issued at the fire's engine time. Either is
    // tried on both sides of the fire, as long as the earliest time it can
    // have issued is not after the fire. A WINDOW reject shows no time and
    // is tried on both sides too.
    function void hold_release(lcc_conn_entry item, lcc_output_record record, lcc_expected head,
                               output lcc_conn_state next[$], output string reasons[$]);
      lcc_conn_state earlier[$];
      lcc_conn_state held[$];
      string earlier_reasons[$];
      bit [18:0] distance = record.release_time - item.hold_boundary[18:0];
      bit ahead = record.kind != KIND_REJECT && distance[18];
      next.delete();
      reasons.delete();
      if (!ahead) release_states(item.candidates, record, head, next, reasons);
      release_states(item.hold_states, record, head, earlier, earlier_reasons, ahead);
      foreach (earlier[i]) begin
        bit [31:0] release_time = item.hold_boundary + {{13{distance[18]}}, distance};
        bit [31:0] drain_time = {release_time[31:4], 4'd0} - lead;
        bit paced = 32'(earlier[i].release_lower) + 32'd64 != release_time;
        bit issued_before = earlier[i].release_lower <= item.hold_fire_time;
        // a paced release issues after its node's drain
        if (paced && lcc_timer_model::at_or_after(drain_time, item.hold_boundary - 32'd63))
          issued_before = 0;
        if (record.kind == KIND_REJECT || issued_before) held.push_back(earlier[i]);
      end
      foreach (held[i]) begin
        lcc_conn_state state = held[i].copy();
        lcc_conn_state states[$];
        if (!refire(item, state)) continue;
        states.push_back(state);
        foreach (item.hold_events[k]) begin
          lcc_conn_state after[$];
          feedback_states(states, item.hold_events[k], after);
          states = after;
        end
        foreach (states[k]) next.push_back(states[k]);
      end
      if (ahead) reasons = earlier_reasons;
      if (next.size() == 0)
        reasons.push_back($sformatf(
                          "no state from before the fire at %0d takes it and sends probe %h",
                          item.hold_fire_time,
                          item.hold_entropy
                          ));
      item.hold_states = held;
      if (held.size() == 0 || item.queue.size() == 0) close_hold(item);
      else prune_states(item, item.hold_states);
    endfunction

    // The probe shows T + 64 of its fire, which is the boundary it set.
    function void pin_fire_time(lcc_timer_state timer, lcc_owed_probe probe, bit [31:0] value);
      if (timer.boundary_low == probe.time_low && timer.boundary_high == probe.time_high) begin
        timer.boundary_low  = value;
        timer.boundary_high = value;
      end else if (timer.boundary_old_low == probe.time_low &&
                   timer.boundary_old_high == probe.time_high) begin
        timer.boundary_old_low  = value;
        timer.boundary_old_high = value;
      end
    endfunction

    function string timer_words(lcc_conn_record record);
      return $sformatf(
          "inflight_old %0d boundary %0d old %0d fires %0d due %0d backoff %0d progress %0d probe_next %0d carried %h exposed %h heard %h linked %b",
          record.inflight_old(),
          record.boundary(),
          record.boundary_old(),
          record.fire_count(),
          record.due(),
          record.backoff(),
          record.progress(),
          record.probe_next(),
          record.carried(),
          record.exposed(),
          record.heard(),
          record.timer_linked()
      );
    endfunction

    function string timer_difference(lcc_timer_state timer, lcc_conn_record record);
      bit [31:0] offset;
      if (record.inflight_old() != timer.inflight_old) return "inflight_old";
      if (record.backoff() != timer.backoff) return "backoff";
      if (record.progress() != timer.progress) return "progress";
      if (record.fire_count() != timer.fire_count) return "fire_count";
      if (record.probe_next() != timer.probe_next) return "probe_next";
      if (record.timer_linked() != timer.linked) return "timer linked";
      if (record.carried() != timer.carried) return "carried";
      if (record.exposed() != timer.exposed) return "exposed";
      if (record.heard() != timer.heard) return "heard";
      offset = record.boundary() - timer.boundary_low;
      if (offset > timer.boundary_high - timer.boundary_low) return "boundary";
      offset = record.boundary_old() - timer.boundary_old_low;
      if (offset > timer.boundary_old_high - timer.boundary_old_low) return "boundary_old";
      if (20'(record.due() - timer.due_low) > 20'(timer.due_high - timer.due_low)) return "due";
      if (record.data[13][31:20] != 0) return "CONN_DATA13 upper bits";
      return "";
    endfunction

    // a READ shows the stored boundaries and due exactly
    function void pin_timer(lcc_timer_state timer, lcc_conn_record record);
      bit [19:0] due_offset = record.due() - timer.due_low;
      for (int node = 0; node < 2; node++)
      if (timer.node_low[node] == timer.due_low && timer.node_high[node] == timer.due_high) begin
        timer.node_low[node]  = record.due();
        timer.node_high[node] = record.due();
      end
      timer.boundary_low = record.boundary();
      timer.boundary_high = record.boundary();
      timer.boundary_old_low = record.boundary_old();
      timer.boundary_old_high = record.boundary_old();
      if (due_offset <= 20'(timer.due_high - timer.due_low)) begin
        timer.due_low  = record.due();
        timer.due_high = record.due();
      end
    endfunction

    // registers and commands

    function void register_write(bit [11:0] byte_address, bit [31:0] data, bit [3:0] strobes);
      bit [31:0] merged;
      bit [11:0] address = {byte_address[11:2], 2'b00};
      if (address >= REG_STAGING && address < REG_STAGING + 4 * PROFILE_WORDS &&
          address[1:0] == 0) begin
        int index = (address - REG_STAGING) / 4;
        merged = staging_words[index];
        for (int b = 0; b < 4; b++) if (strobes[b]) merged[b*8+:8] = data[b*8+:8];
        staging_words[index] = merged & lcc_profile::word_mask(index);
        return;
      end
      if (address >= REG_COUNTER && address < REG_COUNTER + 4 * NUM_COUNTERS &&
          address[1:0] == 0) begin
        forget_counter((address - REG_COUNTER) / 4);
        return;
      end
      case (address)
        REG_LEAD: for (int b = 0; b < 2; b++) if (strobes[b]) lead[b*8+:8] = data[b*8+:8];
        REG_RTT_HORIZON: begin
          for (int b = 0; b < 3; b++) if (strobes[b]) horizon[b*8+:8] = data[b*8+:8];
          horizon[31:20] = 0;
        end
        REG_CMD_CONN: begin
          for (int b = 0; b < 3; b++) if (strobes[b]) command_conn_register[b*8+:8] = data[b*8+:8];
          command_conn_register = command_conn_register & 32'h0007_1FFF;
        end
        REG_CMD_CTRL: start_command(data[1:0]);
        REG_APPLY: apply(data[2:0]);
        default: ;
      endcase
    endfunction

    function void write_response();
      if (apply_waiting) apply_response_cycle[apply_waiting_class] = cycle;
      apply_waiting = 1'b0;
    endfunction

    function void apply(bit [2:0] class_id);
      bit [PROFILE_WORDS*32-1:0] flat;
      lcc_profile candidate = new();
      for (int i = 0; i < PROFILE_WORDS; i++) flat[i*32+:32] = staging_words[i];
      candidate.from_words(flat);
      if (!candidate.valid() || cycle - last_apply_accept_cycle < APPLY_DRAIN_CYCLES) begin
        count(COUNT_APPLY_REFUSED);
        return;
      end
      last_apply_accept_cycle = cycle;
      previous_profile[class_id] = active_profile[class_id];
      active_profile[class_id] = candidate;
      apply_cycle[class_id] = cycle;
      apply_response_cycle[class_id] = 32'h7FFF_FFFF;
      apply_waiting = 1'b1;
      apply_waiting_class = class_id;
      // Feedback shortly before the write response may use either profile.
      // Its history is replayed, where each event may take either.
      foreach (entries[conn]) begin
        lcc_conn_entry item = entries[conn];
        int first;
        lcc_conn_state others[$];
        if (item.candidates.size() == 0 || item.candidates[0].class_id != class_id || item.loose)
          continue;
        trim_history(item);
        first = history_from(item, cycle - APPLY_WINDOW_CYCLES - 4);
        if (first < 0) continue;
        replay(item, first, others);
        foreach (others[i]) item.candidates.push_back(others[i]);
        prune_duplicates(item);
      end
      foreach (entries[conn]) begin
        lcc_conn_entry item = entries[conn];
        if (item.candidates.size() != 0 && item.candidates[0].class_id == class_id)
          reconsider_arrivals(item, previous_profile[class_id], candidate);
      end
    endfunction

    // Queue places before a request, and those of them certain to hold a
    // place. Older requests that may still be rejected need not hold one.
    function void count_older(lcc_conn_entry item, int unsigned id, output int position,
                             output int queued);
      position = 0;
      queued = 0;
      foreach (item.queue[j])
      if (item.queue[j].request.id < id) begin
        position++;
        if (item.queue[j].reject_mask == 0) queued++;
      end
    endfunction

    // A request's arrival checks run when its arrival operation issues,
    // which can wait for an output credit. A release that pops the queue
    // before then leaves room, so an unanswered PENDING reject may instead
    // have been queued.
    function void requeue_pending(lcc_conn_entry item);
      bit [15:0] queue_decided = (16'(1) << REJECT_OVERSIZE) | (16'(1) << REJECT_PENDING);
      lcc_expected kept[$];
      if (item.candidates.size() == 0) return;
      foreach (item.immediate[i]) begin
        lcc_expected expected = item.immediate[i];
        lcc_profile profiles[$];
        int position;
        int queued;
        bit fits = 0;
        count_older(item, expected.request.id, position, queued);
        profiles_for(item.candidates[0].class_id, expected.request.cycle, profiles);
        foreach (profiles[p])
        if (queued < profiles[p].pending_limit && expected.request.length <= profiles[p].cwnd_min)
          fits = 1;
        if (expected.reject_mask[REJECT_PENDING] && (expected.reject_mask & ~queue_decided) == 0 &&
            fits) begin
          expected.may_queue = 1;
          item.queue.insert(position, expected);
        end else begin
          kept.push_back(expected);
        end
      end
      item.immediate = kept;
    endfunction

    // Any request still unanswered when the write comes may be checked on
    // arrival with the new profile instead of the old one, since its arrival
    // operation can wait behind a stalled output.
    function void reconsider_arrivals(lcc_conn_entry item, lcc_profile old_profile,
                                      lcc_profile new_profile);
      bit [15:0] queue_decided = (16'(1) << REJECT_OVERSIZE) | (16'(1) << REJECT_PENDING);
      lcc_expected kept[$];
      foreach (item.queue[i]) begin
        lcc_expected expected = item.queue[i];
        if (expected.request.length > new_profile.cwnd_min)
          expected.reject_mask[REJECT_OVERSIZE] = 1;
        else if (new_profile.pending_limit < old_profile.pending_limit)
          expected.reject_mask[REJECT_PENDING] = 1;
      end
      foreach (item.immediate[i]) begin
        lcc_expected expected = item.immediate[i];
        int position;
        int queued;
        count_older(item, expected.request.id, position, queued);
        if (expected.reject_mask == 0 || (expected.reject_mask & ~queue_decided) != 0) begin
          kept.push_back(expected);
        end else if (expected.request.length > new_profile.cwnd_min) begin
          expected.reject_mask[REJECT_OVERSIZE] = 1;
          kept.push_back(expected);
        end else if (queued < new_profile.pending_limit) begin
          if (position >= new_profile.pending_limit) expected.reject_mask[REJECT_PENDING] = 1;
          expected.may_queue = 1;
          item.queue.insert(position, expected);
        end else begin
          expected.reject_mask[REJECT_PENDING] = 1;
          kept.push_back(expected);
        end
      end
      item.immediate = kept;
    endfunction

    // The effect of an OPEN or CLOSE on each state.
    function void command_states(lcc_history_item command_item, lcc_conn_state states[$],
                                 output lcc_conn_state next[$]);
      lcc_profile profile = active_profile[command_item.class_id];
      next.delete();
      foreach (states[i]) begin
        lcc_conn_state state = states[i].copy();
        if (command_item.op == CMD_OPEN) begin
          lcc_ref_model::open_connection(state, command_item.class_id, profile,
                                         command_item.command_time);
          state.next_release_loose = 1;
          state.next_release_low = command_item.command_time[31:0];
          state.next_release_high = command_item.command_time[31:0];
          state.release_lower = command_item.command_time;
        end else begin
          state.active = 0;
          state.generation++;
        end
        next.push_back(state);
      end
    endfunction

    function void start_command(bit [1:0] op);
      int conn = command_conn_register[12:0];
      int class_id = command_conn_register[18:16];
      // the write is made in the cycle after its handshakes
      int write_cycle = cycle + 1;
      lcc_conn_entry item;
      lcc_history_item command_item;
      lcc_conn_state next[$];
      // a write while busy only counts
      if (command_busy) begin
        count(COUNT_CMD_REFUSED);
        return;
      end
      command_op = op;
      command_conn = conn;
      command_time = engine_time;
      command_refusal_loose = 0;
      command_predicted_refused = 0;
      command_immediate = 0;
      if (!init_done || op == CMD_NONE || conn >= NUM_CONN) begin
        count(COUNT_CMD_REFUSED);
        command_predicted_refused = 1;
        command_immediate = 1;
        return;
      end
      command_busy = 1;
      item = entry(conn);
      close_hold(item);
      expire_deferred(item, 0);
      trim_history(item);
      timer_branch(item, conn);
      if (op == CMD_READ) begin
        // the READ may come before feedback that follows its write
        item.read_open  = 1;
        item.read_cycle = write_cycle;
        item.read_time  = engine_time;
        item.read_alternatives.delete();
        // and before a fire that the model applies while it runs
        if (TIMERS_EN)
          foreach (item.candidates[i]) item.read_alternatives.push_back(item.candidates[i].copy());
        return;
      end
      command_saved.delete();
      foreach (item.candidates[i]) command_saved.push_back(item.candidates[i].copy());
      if (op == CMD_OPEN && item.candidates[0].active) begin
        count(COUNT_CMD_REFUSED);
        command_predicted_refused = 1;
        return;
      end
      if (op == CMD_CLOSE && !item.candidates[0].active) begin
        count(COUNT_CMD_REFUSED);
        command_predicted_refused = 1;
        return;
      end
      item.command_cycle = write_cycle;
      command_item = new();
      command_item.kind = HISTORY_COMMAND;
      command_item.cycle = cycle;
      command_item.op = op;
      command_item.class_id = class_id;
      command_item.command_time = engine_time;
      copy_states(item.candidates, command_item.states_before);
      command_states(command_item, item.candidates, next);
      item.candidates = next;
      prune_duplicates(item);
      if (item.history.size() != 0) item.history.push_back(command_item);
      item.command_item = command_item;
      copy_states(command_item.states_before, item.command_pre);
      if (op == CMD_OPEN) begin
        lcc_expected kept[$];
        // the node of the incarnation it would use may still be held
        if (item.closing && item.has_release) command_refusal_loose = 1;
        item.closing = 0;
        // requests of the window rejected INACTIVE may instead follow the open
        foreach (item.immediate[i]) begin
          lcc_expected expected = item.immediate[i];
          if (expected.reject_mask[REJECT_INACTIVE] &&
              write_cycle - expected.request.cycle <= COMMAND_WINDOW_CYCLES) begin
            expected.may_queue = 1;
            item.queue.push_back(expected);
          end else begin
            kept.push_back(expected);
          end
        end
        item.immediate = kept;
      end else begin
        // the pacing node, if any, is dropped when due
        if (item.queue.size() != 0) count_high[COUNT_STALE_NODE]++;
        // queued requests of the window may follow the close
        foreach (item.queue[i])
        if (write_cycle - item.queue[i].request.cycle <= COMMAND_WINDOW_CYCLES)
          item.queue[i].reject_mask[REJECT_INACTIVE] = 1;
        // and so may requests of the window rejected at arrival
        foreach (item.immediate[i])
        if (write_cycle - item.immediate[i].request.cycle <= COMMAND_WINDOW_CYCLES &&
            (item.immediate[i].reject_mask & ARRIVAL_REJECTS) != 0)
          item.immediate[i].reject_mask[REJECT_INACTIVE] = 1;
        item.closing = 1;
        item.close_cycle = write_cycle;
      end
    endfunction

    // Called by the environment when CMD_STATUS shows the command done.
    function void command_done(int conn, int op, bit refused, int done_cycle,
                               longint unsigned done_time);
      lcc_conn_entry item;
      if (command_immediate) begin
        command_immediate = 0;
        if (!refused)
          error($sformatf("command %0d on conn %0d not refused, model refuses it", op, conn));
        return;
      end
      command_busy = 0;
      if (op == CMD_READ) begin
        if (refused) error($sformatf("READ of conn %0d refused", conn));
        return;
      end
      item = entry(conn);
      item.command_done_cycle = done_cycle;
      if (op == CMD_OPEN && !command_predicted_refused) begin
        foreach (item.candidates[i])
        if (item.candidates[i].next_release_loose) begin
          lcc_timer_state timer = item.candidates[i].timer;
          bit [19:0] due_high = lcc_timer_model::tick(
              done_time
          ) + 20'(active_profile[item.candidates[i].class_id].rto_min);
          item.candidates[i].next_release_high = done_time[31:0];
          for (int node = 0; node < 2; node++)
          if (timer.linked[node] && timer.node_low[node] == timer.due_low &&
              timer.node_high[node] == timer.due_high)
            timer.node_high[node] = due_high;
          timer.due_high = due_high;
        end
        timer_dirty = 1;
      end
      if (refused != command_predicted_refused) begin
        if (command_refusal_loose && op == CMD_OPEN && refused) begin
          // node still held: undo the predicted open
          item.candidates   = command_saved;
          item.command_item = null;
          item.command_pre.delete();
          item.history.delete();
          item.command_cycle = -1000;
          item.closing = 1;
          count(COUNT_CMD_REFUSED);
        end else begin
          error($sformatf(
                "command %0d on conn %0d refused %0d, model %0d",
                op,
                conn,
                refused,
                command_predicted_refused
                ));
        end
      end
    endfunction

    // comparisons with the design

    function void compare_record(int conn, lcc_conn_record record, longint unsigned now);
      lcc_conn_entry item = entry(conn);
      lcc_conn_state kept[$];
      string first_difference;
      bit other_order = 0;
      expire_deferred(item, 1);
      item.read_open = 0;
      if (item.loose) begin
        item.read_alternatives.delete();
        return;
      end
      foreach (item.candidates[i]) begin
        string difference = record_difference(conn, item, item.candidates[i], record);
        if (difference == "") kept.push_back(item.candidates[i]);
        else if (first_difference == "") first_difference = difference;
      end
      // a READ placed before feedback of its window shows an earlier state
      if (kept.size() == 0)
        foreach (item.read_alternatives[i]) begin
          lcc_conn_state parts[$];
          apply_deferred(item.read_alternatives[i], parts);
          foreach (parts[k])
          if (record_difference(conn, item, parts[k], record) == "") other_order = 1;
        end
      item.read_alternatives.delete();
      if (other_order) return;
      if (kept.size() == 0) begin
        error($sformatf(
              "conn %0d read back differs from the model: %s\n  read  %s%s\n  model %s%s",
              conn,
              first_difference,
              record.sprint(),
              TIMERS_EN ? {"\n  read  ", timer_words(
                  record
              )} : "",
              item.candidates[0].sprint(),
              TIMERS_EN ? {"\n  model ", item.candidates[0].timer.sprint()} : ""
              ));
        return;
      end
      item.candidates = kept;
      foreach (item.candidates[i])
      if (item.candidates[i].ai_open) begin
        ai_open_reads++;
        break;
      end
      foreach (item.candidates[i]) begin
        lcc_conn_state state = item.candidates[i];
        state.keep_ai_low(record.ai_count_low());
        if (state.next_release_loose) begin
          state.next_release_loose = 0;
          state.next_release = record.next_release();
        end
        if (TIMERS_EN) pin_timer(state.timer, record);
      end
      prune_duplicates(item);
    endfunction

    // A READ shows min_rtt 0 once its window started 2^15 units before it.
    function bit [19:0] read_min_rtt(lcc_conn_state state, longint unsigned read_time);
      if (state.min_rtt != 0 && longint'(read_time >> 10) - state.min_start >= (longint'(1) << 15))
        return 0;
      return state.min_rtt;
    endfunction

    function string record_difference(int conn, lcc_conn_entry item, lcc_conn_state state,
                                      lcc_conn_record record);
      lcc_profile profiles[$];
      lcc_profile profile = active_profile[state.class_id];
      int pending = queued_count(item);
      bit bounded_match = 0;
      bit [1:0] state_low, state_high;
      if (record.active() != state.active) return "active";
      if (record.generation() != state.generation) return "generation";
      if (record.active() && record.class_id() != state.class_id) return "class";
      if (record.incarnation() != state.incarnation) return "incarnation";
      if (record.pending() != pending) return "pending";
      if (pending == 0) begin
        state_low  = STATE_IDLE;
        state_high = STATE_IDLE;
      end else if (lcc_ref_model::wake(state, profile, item.queue[0].request.length)) begin
        state_low  = STATE_SCHEDULED;
        state_high = STATE_SCHEDULED;
      end else begin
        state_low  = STATE_SCHEDULED;
        state_high = STATE_PARKED;
      end
      if (record.state() < state_low || record.state() > state_high) return "state";
      // READ shows cwnd, srtt and pace through the profile of its issue
      profiles_for(state.class_id, item.read_cycle, profiles);
      foreach (profiles[p])
      if (record.cwnd() == lcc_ref_model::cwnd_eff(
              state, profiles[p]
          ) && record.srtt() == lcc_ref_model::srtt_eff(
              state, profiles[p]
          ) && record.pace() == lcc_ref_model::pace_eff(
              state, profiles[p]
          ))
        bounded_match = 1;
      if (!bounded_match) begin
        if (record.cwnd() != lcc_ref_model::cwnd_eff(state, profile)) return "cwnd";
        if (record.srtt() != lcc_ref_model::srtt_eff(state, profile)) return "srtt";
        return "pace";
      end
      if (record.inflight() != state.inflight) return "inflight";
      if (record.min_rtt() != read_min_rtt(state, item.read_time)) return "min_rtt";
      if (record.data[4][31:20] != 0) return "CONN_DATA4 upper bits";
      if (record.ecn_fraction() != state.ecn_fraction) return "ecn_fraction";
      if (!state.shows_ai_low(record.ai_count_low())) return "ai_count";
      if (state.next_release_loose) begin
        bit [31:0] offset = record.next_release() - state.next_release_low;
        if (offset > state.next_release_high - state.next_release_low) return "next_release";
      end else if (record.next_release() != state.next_release) begin
        return "next_release";
      end
      if (TIMERS_EN) return timer_difference(state.timer, record);
      return "";
    endfunction

    function void compare_counter(int index, bit [31:0] value);
      longint unsigned low = count_low[index];
      longint unsigned high = count_high[index];
      if (index >= COUNT_FB_INACTIVE && index <= COUNT_RTT_OUTLIER) begin
        foreach (entries[conn]) begin
          longint unsigned entry_low = 64'hFFFF_FFFF;
          longint unsigned entry_high = 0;
          foreach (entries[conn].candidates[i]) begin
            lcc_conn_state state = entries[conn].candidates[i];
            entry_low = min_u64(entry_low, state.fb_counts[index-13]);
            entry_high = max_u64(entry_high, state.fb_counts[index-13] + state.fb_spread[index-13]);
          end
          // a loose connection no longer follows its window, so the
          // counts that depend on it are unknown
          if (entries[conn].loose && index >= COUNT_FB_ACKED_CLAMP) begin
            entry_low  = 0;
            entry_high = 64'hFFFF_FFFF;
          end
          if (entries[conn].candidates.size() != 0) begin
            low += entry_low;
            high += entry_high;
          end
        end
      end
      if (index >= COUNTER_TIMEOUT && index < COUNTER_TIMEOUT + TIMER_COUNTERS) begin
        foreach (entries[conn]) begin
          longint unsigned entry_low = 64'hFFFF_FFFF;
          longint unsigned entry_high = 0;
          foreach (entries[conn].candidates[i]) begin
            lcc_timer_state timer = entries[conn].candidates[i].timer;
            entry_low = min_u64(entry_low, timer.counts[index-COUNTER_TIMEOUT]);
            entry_high = max_u64(
                entry_high,
                timer.counts[index-COUNTER_TIMEOUT] + timer.spread[index-COUNTER_TIMEOUT]
            );
          end
          if (entries[conn].loose) begin
            entry_low  = 0;
            entry_high = 64'hFFFF_FFFF;
          end
          if (entries[conn].candidates.size() != 0) begin
            low += entry_low;
            high += entry_high;
          end
        end
      end
      if (low > 64'hFFFF_FFFF) low = 64'hFFFF_FFFF;
      if (high > 64'hFFFF_FFFF) high = 64'hFFFF_FFFF;
      if (value < low || value > high)
        error($sformatf("counter %0d reads %0d, model %0d to %0d", index, value, low, high));
    endfunction

    // A counter that can count in every cycle of its own read: the value
    // read lies between the count a few cycles before the read started
    // and the count now.
    function void compare_running_counter(int index, bit [31:0] value, longint unsigned earlier);
      longint unsigned low = earlier > COUNTER_LAG_CYCLES ? earlier - COUNTER_LAG_CYCLES : 0;
      longint unsigned high = count_high[index];
      if (low > 64'hFFFF_FFFF) low = 64'hFFFF_FFFF;
      if (high > 64'hFFFF_FFFF) high = 64'hFFFF_FFFF;
      if (value < low || value > high)
        error($sformatf("counter %0d reads %0d, model %0d to %0d", index, value, low, high));
    endfunction

    // A counter the test clears: forget what the candidates charged.
    function void forget_counter(int index);
      count_low[index]  = 0;
      count_high[index] = (index == COUNT_SCRUB_RAISED || index == COUNT_SCRUB_SKIPPED) ? 1 : 0;
      if (index >= COUNT_FB_INACTIVE && index <= COUNT_RTT_OUTLIER)
        foreach (entries[conn])
        foreach (entries[conn].candidates[i]) begin
          entries[conn].candidates[i].fb_counts[index-13] = 0;
          entries[conn].candidates[i].fb_spread[index-13] = 0;
        end
      if (index >= COUNTER_TIMEOUT && index < COUNTER_TIMEOUT + TIMER_COUNTERS)
        foreach (entries[conn])
        foreach (entries[conn].candidates[i]) begin
          entries[conn].candidates[i].timer.counts[index-COUNTER_TIMEOUT] = 0;
          entries[conn].candidates[i].timer.spread[index-COUNTER_TIMEOUT] = 0;
        end
    endfunction

    function void final_checks();
      foreach (entries[conn]) begin
        if (entries[conn].queue.size() != 0 || entries[conn].immediate.size() != 0 ||
            entries[conn].unplaced.size() != 0)
          error($sformatf(
                "conn %0d: %0d queued and %0d immediate answers missing",
                conn,
                entries[conn].queue.size(),
                entries[conn].immediate.size()
                ));
        if (entries[conn].candidates.size() == 0)
          error($sformatf("conn %0d: no model state", conn));
      end
      $display("scoreboard: %0d grants, %0d rejects, at most %0d candidate states", grants,
               rejects, max_candidates);
      if (paced_late != 0) $display("scoreboard: %0d paced grants not exact", paced_late);
      if (ai_open_reads != 0)
        $display(
            "scoreboard: %0d READs did not check ai_count, whose list was dropped", ai_open_reads
        );
    endfunction
  endclass

  class lcc_axil_driver;
    virtual lcc_clock_if clock_vif;
    virtual lcc_axil_if  axil_vif;
    semaphore            lock;

    function new(virtual lcc_clock_if clock_vif, virtual lcc_axil_if axil_vif);
      this.clock_vif = clock_vif;
      this.axil_vif = axil_vif;
      lock = new(1);
    endfunction

    task idle();
      axil_vif.awvalid = 1'b0;
      axil_vif.awaddr  = '0;
      axil_vif.awprot  = '0;
      axil_vif.wvalid  = 1'b0;
      axil_vif.wdata   = '0;
      axil_vif.wstrb   = '0;
      axil_vif.bready  = 1'b0;
      axil_vif.arvalid = 1'b0;
      axil_vif.araddr  = '0;
      axil_vif.arprot  = '0;
      axil_vif.rready  = 1'b0;
    endtask

    task write(bit [11:0] address, bit [31:0] data, output bit [1:0] response,
               input bit [3:0] strobes = 4'hF);
      bit address_done = 1'b0;
      bit data_done = 1'b0;
      bit response_done = 1'b0;
      lock.get();
      @(negedge clock_vif.clk);
      axil_vif.awvalid = 1'b1;
      axil_vif.awaddr  = address;
      axil_vif.awprot  = 3'($urandom);
      axil_vif.wvalid  = 1'b1;
      axil_vif.wdata   = data;
      axil_vif.wstrb   = strobes;
      axil_vif.bready  = 1'b1;
      while (!response_done) begin
        @(posedge clock_vif.sample);
        if (axil_vif.awvalid && axil_vif.awready) address_done = 1'b1;
        if (axil_vif.wvalid && axil_vif.wready) data_done = 1'b1;
        if (axil_vif.bvalid && axil_vif.bready) begin
          response = axil_vif.bresp;
          response_done = 1'b1;
        end
        @(negedge clock_vif.clk);
        if (address_done) axil_vif.awvalid = 1'b0;
        if (data_done) axil_vif.wvalid = 1'b0;
        if (response_done) axil_vif.bready = 1'b0;
      end
      lock.put();
    endtask

    task read(bit [11:0] address, output bit [31:0] data, output bit [1:0] response);
      bit address_done = 1'b0;
      bit data_done = 1'b0;
      lock.get();
      @(negedge clock_vif.clk);
      axil_vif.arvalid = 1'b1;
      axil_vif.araddr  = address;
      axil_vif.arprot  = 3'($urandom);
      axil_vif.rready  = 1'b1;
      while (!data_done) begin
        @(posedge clock_vif.sample);
        if (axil_vif.arvalid && axil_vif.arready) address_done = 1'b1;
        if (axil_vif.rvalid && axil_vif.rready) begin
          data = axil_vif.rdata;
          response = axil_vif.rresp;
          data_done = 1'b1;
        end
        @(negedge clock_vif.clk);
        if (address_done) axil_vif.arvalid = 1'b0;
        if (data_done) axil_vif.rready = 1'b0;
      end
      lock.put();
    endtask
  endclass

  class lcc_env;
    virtual lcc_clock_if        clock_vif;
    virtual lcc_txreq_if        txreq_vif;
    virtual lcc_txgnt_if        txgnt_vif;
    virtual lcc_fb_if           fb_vif;
    virtual lcc_axil_if         axil_vif;

    lcc_axil_driver             axil;
    lcc_scoreboard              scoreboard;
    lcc_observer                observers            [$];

    // cycles since the start, counted at each sample point
    int                         cycle;
    // engine time E after the coming clock edge, and before it
    longint unsigned            engine_time;
    longint unsigned            engine_time_before;
    int unsigned                time_backward_cycles;
    // step credit of engine time, and whether the bound applies yet
    longint unsigned            step_credit;
    bit                         time_bounded;
    bit                         time_limited;

    // stimulus queues and knobs
    lcc_request                 request_queue        [$];
    lcc_feedback                feedback_queue       [$];
    int                         request_gap_percent       = 0;
    int                         feedback_gap_percent      = 0;
    ready_mode_e                ready_mode                = READY_ALWAYS;
    int                         ready_percent             = 100;
    // READY_PERIODIC holds tready low in one cycle of every ready_period
    int                         ready_period              = 8;
    int                         time_step_min             = 2;
    int                         time_step_max             = 3;
    longint unsigned            time_jump;
    bit                         time_override_valid;
    longint unsigned            time_override;
    int                         watchdog_cycles           = 200000;
    bit                         in_reset;

    // counts of transfers
    int unsigned                requests_sent;
    int unsigned                feedback_sent;
    int unsigned                outputs_seen;
    int unsigned                next_request_id;
    int unsigned                next_feedback_id;
    int                         last_progress_cycle;
    bit                         request_taken;
    bit                         feedback_taken;

    // AXI4-Lite write in progress, seen by the monitor
    bit                         write_address_seen;
    bit                         write_data_seen;
    bit                  [11:0] write_address;
    bit                  [31:0] write_data;
    bit                  [ 3:0] write_strobes;

    int                         errors;
    bit                         stopped;

    function new(virtual lcc_clock_if clock_vif, virtual lcc_txreq_if txreq_vif,
                 virtual lcc_txgnt_if txgnt_vif, virtual lcc_fb_if fb_vif,
                 virtual lcc_axil_if axil_vif);
      this.clock_vif = clock_vif;
      this.txreq_vif = txreq_vif;
      this.txgnt_vif = txgnt_vif;
      this.fb_vif = fb_vif;
      this.axil_vif = axil_vif;
      axil = new(clock_vif, axil_vif);
      scoreboard = new();
    endfunction

    function void error(string text);
      errors++;
      if (errors <= 30) $display("ERROR cycle %0d E %0d: %s", cycle, engine_time, text);
    endfunction

    function void add_observer(lcc_observer observer);
      observers.push_back(observer);
    endfunction

    // stimulus

    function lcc_request send_request(int conn, int length, int class_id, bit [33:0] reserved = 0);
      lcc_request request = new(13'(conn), 14'(length), 3'(class_id));
      request.reserved = reserved;
      request.id = next_request_id++;
      request_queue.push_back(request);
      return request;
    endfunction

    function void send_feedback(lcc_feedback feedback);
      feedback.id = next_feedback_id++;
      feedback_queue.push_back(feedback);
    endfunction

    function lcc_feedback make_feedback(int conn, int path, int fb_type, int acked_bytes,
                                        int acked_packets, int ecn_count, bit [31:0] echo);
      lcc_feedback feedback = new();
      feedback.conn = 13'(conn);
      feedback.generation = scoreboard.generation_of(conn);
      feedback.path = 4'(path);
      feedback.fb_type = 3'(fb_type);
      feedback.acked_bytes = 20'(acked_bytes);
      feedback.acked_packets = 8'(acked_packets);
      feedback.ecn_count = 8'(ecn_count);
      feedback.echo = echo;
      return feedback;
    endfunction

    // echo for an RTT sample of `rtt` ns at the current engine time
    function bit [31:0] echo_for_rtt(longint unsigned rtt);
      return 32'(engine_time - rtt);
    endfunction

    function void jump_time(longint unsigned delta);
      time_jump += delta;
    endfunction

    function void force_time(longint unsigned value);
      time_override_valid = 1'b1;
      time_override = value;
    endfunction

    task wait_cycles(int count);
      repeat (count) @(posedge clock_vif.sample);
    endtask

    task wait_inputs_sent(int limit = 100000);
      int start = cycle;
      while ((request_queue.size() != 0 || feedback_queue.size() != 0 ||
              txreq_vif.tvalid || fb_vif.tvalid) && cycle - start < limit)
        @(posedge clock_vif.sample);
      if (cycle - start >= limit) error("inputs not accepted in time");
    endtask

    // Waits until every request is answered, or the limit passes.
    task wait_answered(int limit = 200000);
      int start = cycle;
      wait_inputs_sent(limit);
      while (scoreboard.outstanding() != 0 && cycle - start < limit) @(posedge clock_vif.sample);
      if (scoreboard.outstanding() != 0)
        error($sformatf(
              "%0d requests unanswered after %0d cycles", scoreboard.outstanding(), cycle - start));
      // let the store settle
      wait_cycles(40);
    endtask

    // reset and sweep

    task reset(int cycles = 8);
      in_reset = 1'b1;
      @(negedge clock_vif.clk);
      clock_vif.rst = 1'b1;
      txreq_vif.tvalid = 1'b0;
      fb_vif.tvalid = 1'b0;
      request_queue.delete();
      feedback_queue.delete();
      axil.idle();
      repeat (cycles) @(negedge clock_vif.clk);
      clock_vif.rst = 1'b0;
      in_reset = 1'b0;
      scoreboard.reset();
      last_progress_cycle = cycle;
    endtask

    task wait_init_done(int limit = 2 * NUM_CONN + 200);
      bit [31:0] status;
      bit [1:0] response;
      int start = cycle;
      do begin
        axil.read(REG_STATUS, status, response);
      end while (!status[0] && cycle - start < limit);
      if (!status[0]) error($sformatf("init_done not set %0d cycles after reset", cycle - start));
      scoreboard.init_done = status[0];
    endtask

    // registers

    task write_register(bit [11:0] address, bit [31:0] data, bit [3:0] strobes = 4'hF);
      bit [1:0] response;
      axil.write(address, data, response, strobes);
      if (response != RESP_OKAY) error($sformatf("write %h answered %0d", address, response));
    endtask

    task read_register(bit [11:0] address, output bit [31:0] data);
      bit [1:0] response;
      axil.read(address, data, response);
      if (response != RESP_OKAY) error($sformatf("read %h answered %0d", address, response));
    endtask

    task read_counter(int index, output bit [31:0] value);
      read_register(REG_COUNTER + 12'(4 * index), value);
    endtask

    task clear_counter(int index);
      write_register(REG_COUNTER + 12'(4 * index), 0);
    endtask

    // Writes the staging profile and applies it. refused returns the
    // status bit read after the write.
    task apply_profile(int class_id, lcc_profile profile, output bit refused);
      bit [31:0] words  [PROFILE_WORDS];
      bit [31:0] status;
      profile.to_words_array(words);
      for (int i = 0; i < PROFILE_WORDS; i++) write_register(REG_STAGING + 12'(4 * i), words[i]);
      write_register(REG_APPLY, 32'(class_id));
      read_register(REG_STATUS, status);
      refused = status[3];
    endtask

    task wait_apply_idle(int limit = 400);
      bit [31:0] status;
      int start = cycle;
      do read_register(REG_STATUS, status); while (status[2] && cycle - start < limit);
      if (status[2]) error("apply_busy stuck");
    endtask

    // Runs a connection command and waits for it to complete. status is
    // CMD_STATUS at completion.
    task command(int conn, int op, int class_id, output bit [31:0] status, input int limit = 20000);
      int start;
      write_register(REG_CMD_CONN, {13'd0, 3'(class_id), 3'd0, 13'(conn)});
      write_register(REG_CMD_CTRL, 32'(op));
      start = cycle;
      do read_register(REG_CMD_STATUS, status); while (status[0] && cycle - start < limit);
      if (status[0]) error($sformatf("command %0d on conn %0d still busy", op, conn));
      else if (!status[1]) error($sformatf("command %0d on conn %0d ended without done", op, conn));
      scoreboard.command_done(conn, op, status[2], cycle, engine_time);
    endtask

    task open_connection(int conn, int class_id, output bit refused);
      bit [31:0] status;
      command(conn, CMD_OPEN, class_id, status);
      refused = status[2];
    endtask

    task close_connection(int conn, output bit refused);
      bit [31:0] status;
      command(conn, CMD_CLOSE, 0, status);
      refused = status[2];
    endtask

    task read_connection(int conn, output lcc_conn_record record);
      bit [31:0] status;
      record = new();
      command(conn, CMD_READ, 0, status);
      for (int i = 0; i < CONN_READ_WORDS; i++)
        read_register(REG_CONN_DATA0 + 12'(4 * i), record.data[i]);
    endtask

    // Reads a connection and compares it with the model. Call it only when
    // no operation of the connection is in flight.
    task check_connection(int conn);
      lcc_conn_record record;
      read_connection(conn, record);
      scoreboard.compare_record(conn, record, engine_time);
    endtask

    // Reads every error counter and compares it with the model.
    task check_counters();
      bit [31:0] value;
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        longint unsigned earlier = scoreboard.count_low[i];
        read_counter(i, value);
        if (i == COUNT_TIME_STEP_LIMITED) scoreboard.compare_running_counter(i, value, earlier);
        else scoreboard.compare_counter(i, value);
      end
    endtask

    // monitor and drivers, one thread

    task run();
      fork
        forever begin
          @(posedge clock_vif.sample);
          observe();
          @(negedge clock_vif.clk);
          drive();
        end
      join_none
    endtask

    function void observe();
      bit request_handshake;
      bit feedback_handshake;
      bit output_handshake;
      cycle++;
      scoreboard.cycle = cycle;
      engine_time_before = engine_time;
      time_limited = 1'b0;
      if (clock_vif.rst) begin
        engine_time = 0;
        step_credit = STEP_CREDIT_MAX;
        time_bounded = 1'b0;
        time_backward_cycles = 0;
      end else begin
        if (fb_vif.tready) time_bounded = 1'b1;
        if (clock_vif.time_ns < engine_time) begin
          time_backward_cycles++;
          step_credit = min_u64(STEP_CREDIT_MAX, step_credit + STEP_CREDIT_RATE);
        end else if (!time_bounded) begin
          engine_time = clock_vif.time_ns;
        end else begin
          longint unsigned step = clock_vif.time_ns - engine_time;
          longint unsigned advance = min_u64(step, step_credit);
          time_limited = advance < step;
          engine_time += advance;
          step_credit = min_u64(STEP_CREDIT_MAX, step_credit - advance + STEP_CREDIT_RATE);
        end
      end
      scoreboard.engine_time = engine_time;
      if (clock_vif.rst) return;

      request_handshake = txreq_vif.tvalid && txreq_vif.tready;
      feedback_handshake = fb_vif.tvalid && fb_vif.tready;
      output_handshake = txgnt_vif.tvalid && txgnt_vif.tready;
      request_taken = request_handshake;
      feedback_taken = feedback_handshake;

      // feedback first, then outputs, then requests, see the ordering notes
      // in the scoreboard
      if (feedback_handshake) begin
        lcc_feedback feedback = feedback_queue[0];
        feedback.cycle = cycle;
        feedback.engine_time = engine_time;
        if (feedback.pack() != fb_vif.tdata) error("feedback data differs from the queued record");
        scoreboard.feedback(feedback);
        foreach (observers[i]) observers[i].on_feedback(feedback);
        feedback_sent++;
      end
      if (output_handshake) begin
        lcc_output_record record = new();
        record.unpack(txgnt_vif.tdata);
        record.cycle = cycle;
        record.engine_time = engine_time_before;
        scoreboard.output_record(record);
        foreach (observers[i]) observers[i].on_output(record);
        outputs_seen++;
      end
      if (request_handshake) begin
        lcc_request request = request_queue[0];
        request.cycle = cycle;
        request.engine_time = engine_time;
        if (request.pack() != txreq_vif.tdata) error("request data differs from the queued record");
        scoreboard.request(request);
        foreach (observers[i]) observers[i].on_request(request);
        requests_sent++;
      end
      if (request_handshake || feedback_handshake || output_handshake) last_progress_cycle = cycle;
      observe_axil();
      if (clock_vif.probe_valid === 1'b1)
        foreach (observers[i]) observers[i].on_window_final(cycle, clock_vif.probe_sequence);
      scoreboard.tick(clock_vif.time_ns < engine_time_before, time_limited,
                      txgnt_vif.tvalid && !txgnt_vif.tready);
      foreach (observers[i]) observers[i].on_cycle(cycle);

      // watchdog: held-low output is the test's choice, not a hang
      if (ready_mode == READY_LOW || ready_mode == READY_WITH_FEEDBACK) last_progress_cycle = cycle;
      if (scoreboard.outstanding() == 0 && request_queue.size() == 0 && feedback_queue.size() == 0)
        last_progress_cycle = cycle;
      // A scoreboard that has lost the design can repeat its error every
      // cycle while the test waits out its limits, which may take longer
      // than the wall-clock limit, so the run stops here.
      if (total_errors() >= ERROR_STOP_COUNT)
        $fatal(1, "TEST FAILED (stopped after %0d errors)", total_errors());
      if (cycle - last_progress_cycle > watchdog_cycles && !stopped) begin
        error($sformatf(
              "watchdog: no record moved for %0d cycles with %0d requests unanswered",
              watchdog_cycles,
              scoreboard.outstanding()
              ));
        stopped = 1'b1;
      end
    endfunction

    function void observe_axil();
      if (axil_vif.awvalid && axil_vif.awready) begin
        write_address_seen = 1'b1;
        write_address = axil_vif.awaddr;
      end
      if (axil_vif.wvalid && axil_vif.wready) begin
        write_data_seen = 1'b1;
        write_data = axil_vif.wdata;
        write_strobes = axil_vif.wstrb;
      end
      if (write_address_seen && write_data_seen) begin
        scoreboard.register_write(write_address, write_data, write_strobes);
        write_address_seen = 1'b0;
        write_data_seen = 1'b0;
      end
      if (axil_vif.bvalid && axil_vif.bready) scoreboard.write_response();
    endfunction

    function void drive();
      longint unsigned next_time;
      if (in_reset) begin
        txreq_vif.tvalid = 1'b0;
        fb_vif.tvalid = 1'b0;
      end else begin
        if (request_taken) begin
          void'(request_queue.pop_front());
          txreq_vif.tvalid = 1'b0;
        end
        if (!txreq_vif.tvalid && request_queue.size() != 0 && $urandom_range(
                99
            ) >= request_gap_percent) begin
          txreq_vif.tvalid = 1'b1;
          txreq_vif.tdata  = request_queue[0].pack();
        end
        if (feedback_taken) begin
          void'(feedback_queue.pop_front());
          fb_vif.tvalid = 1'b0;
        end
        if (!fb_vif.tvalid && feedback_queue.size() != 0 && $urandom_range(
                99
            ) >= feedback_gap_percent) begin
          fb_vif.tvalid = 1'b1;
          fb_vif.tdata  = feedback_queue[0].pack();
        end
      end
      request_taken  = 1'b0;
      feedback_taken = 1'b0;
      case (ready_mode)
        READY_ALWAYS: txgnt_vif.tready = 1'b1;
        READY_RANDOM: txgnt_vif.tready = ($urandom_range(99) < ready_percent);
        // high only in the cycles that take a feedback record; s_axis_fb_tready
        // is read after the rising edge, so this holds while it does not
        // depend on tvalid in the same cycle
        READY_WITH_FEEDBACK: txgnt_vif.tready = fb_vif.tvalid && fb_vif.tready;
        READY_PERIODIC: txgnt_vif.tready = cycle % ready_period != 0;
        default: txgnt_vif.tready = 1'b0;
      endcase

      // time
      if (time_override_valid) begin
        next_time = time_override;
        time_override_valid = 1'b0;
      end else begin
        next_time = clock_vif.time_ns + longint'($urandom_range(time_step_max, time_step_min)) +
            time_jump;
      end
      time_jump = 0;
      clock_vif.time_ns = next_time;
    endfunction

    // checks at the end of a test
    task finish_checks();
      scoreboard.final_checks();
      check_counters();
    endtask

    function int total_errors();
      return errors + scoreboard.errors;
    endfunction
  endclass

  // Base test. A test overrides body() and the observer hooks it needs.
  class lcc_base_test extends lcc_observer;
    lcc_env env;
    string  name         = "base";
    int     errors;
    int     seed         = 1;
    int     reset_cycles = 8;

    function new(lcc_env env);
      this.env = env;
      env.add_observer(this);
      void'($value$plusargs("SEED=%d", seed));
    endfunction

    function void error(string text);
      errors++;
      if (errors <= 30) $display("ERROR cycle %0d: %s: %s", env.cycle, name, text);
    endfunction

    function void check(bit condition, string text);
      if (!condition) error(text);
    endfunction

    // reset, sweep and the default bring-up
    virtual task start();
      env.clock_vif.time_ns = 64'd1000;
      env.run();
      env.reset(reset_cycles);
      env.wait_init_done();
    endtask

    virtual task body();
    endtask

    // drain and end-of-test checks
    virtual task finish();
      env.ready_mode = READY_ALWAYS;
      env.wait_answered();
      env.finish_checks();
    endtask

    task run();
      process::self().srandom(seed);
      void'($urandom(seed));
      start();
      body();
      finish();
      if (errors == 0 && env.total_errors() == 0) $display("TEST PASSED");
      else
        $display(
            "TEST FAILED (%0d test errors, %0d env errors, %0d scoreboard errors)",
            errors,
            env.errors,
            env.scoreboard.errors
        );
    endtask
  endclass

endpackage
