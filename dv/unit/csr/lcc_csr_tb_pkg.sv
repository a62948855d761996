package lcc_csr_tb_pkg;

  `include "lcc_defs.vh"

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  localparam bit [11:0] ID = 12'h000;
  localparam bit [11:0] CONFIG = 12'h004;
  localparam bit [11:0] STATUS = 12'h008;
  localparam bit [11:0] LEAD = 12'h010;
  localparam bit [11:0] RTT_HORIZON = 12'h014;
  localparam bit [11:0] CMD_CONN = 12'h020;
  localparam bit [11:0] CMD_CTRL = 12'h024;
  localparam bit [11:0] CMD_STATUS = 12'h028;
  localparam bit [11:0] CONN_DATA = 12'h040;
  localparam bit [11:0] APPLY = 12'h080;
  localparam bit [11:0] STAGING = 12'h100;
  localparam bit [11:0] ACTIVE = 12'h200;
  localparam bit [11:0] COUNTER = 12'h400;

  localparam int CWND_MIN = 0;
  localparam int CWND_MAX = 1;
  localparam int CWND_INIT = 2;
  localparam int AI_STEP = 3;
  localparam int RTT_FLOOR = 4;
  localparam int RTT_TARGET = 5;
  localparam int FILTER = 6;
  localparam int DECREASE = 7;
  localparam int GAIN = 8;
  localparam int MIN_WINDOW = 9;
  localparam int PACE_MIN = 10;
  localparam int PACE_MAX = 11;
  localparam int SCHED = 12;
  localparam int PATH = 13;
  localparam int RTO = 14;
  localparam int RTO_MAX = 15;

  localparam int STATUS_APPLY_BUSY = 2;
  localparam int STATUS_APPLY_REFUSED = 3;

  localparam int READ_DELAY = 40;
  localparam int FLIP_SPACING = APPLY_DRAIN_CYCLES + 1;

  typedef bit [31:0] profile_words_t[PROFILE_WORDS];
  typedef bit [PROFILE_WIDTH-1:0] packed_profile_t;

  int unsigned error_count = 0;
  int unsigned check_count = 0;

  function automatic void check(bit condition, string message);
    check_count++;
    if (!condition) begin
      error_count++;
      $display("ERROR: %s", message);
    end
  endfunction

  function automatic bit [31:0] strobe_merge(bit [31:0] current, bit [31:0] data, bit [3:0] strobe);
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (strobe[byte_index]) begin
        current[8*byte_index+:8] = data[8*byte_index+:8];
      end
    end
    return current;
  endfunction

  // writable bits of each profile register word
  function automatic bit [31:0] profile_mask(int index);
    case (index)
      CWND_MIN, CWND_MAX, CWND_INIT: return 32'h003F_FFFF;
      AI_STEP, MIN_WINDOW: return 32'h0000_FFFF;
      RTT_FLOOR, RTT_TARGET: return 32'h000F_FFFF;
      FILTER: return 32'h0000_0F77;
      DECREASE: return 32'h0000_FFFF;
      GAIN, PACE_MIN, PACE_MAX: return 32'hFFFF_FFFF;
      SCHED: return 32'h0FFF_1FFF;
      PATH: return 32'h0007_FFFF;
      RTO: return 32'h007F_FFFF;
      RTO_MAX: return 32'h0000_FFFF;
      default: return 32'h0;
    endcase
  endfunction

  // packed layout built field by field from the register table
  function automatic packed_profile_t pack_profile(profile_words_t words);
    packed_profile_t packed_profile = '0;
    packed_profile[PROFILE_CWND_MIN_LSB+:22] = words[CWND_MIN][21:0];
    packed_profile[PROFILE_CWND_MAX_LSB+:22] = words[CWND_MAX][21:0];
    packed_profile[PROFILE_CWND_INIT_LSB+:22] = words[CWND_INIT][21:0];
    packed_profile[PROFILE_AI_STEP_LSB+:16] = words[AI_STEP][15:0];
    packed_profile[PROFILE_RTT_FLOOR_LSB+:20] = words[RTT_FLOOR][19:0];
    packed_profile[PROFILE_RTT_TARGET_LSB+:20] = words[RTT_TARGET][19:0];
    packed_profile[PROFILE_SRTT_SHIFT_LSB+:3] = words[FILTER][2:0];
    packed_profile[PROFILE_ECN_SHIFT_LSB+:3] = words[FILTER][6:4];
    packed_profile[PROFILE_OUTLIER_LSB+:4] = words[FILTER][11:8];
    packed_profile[PROFILE_MD_MAX_LSB+:8] = words[DECREASE][7:0];
    packed_profile[PROFILE_TRIM_MD_LSB+:8] = words[DECREASE][15:8];
    packed_profile[PROFILE_GAIN_D_LSB+:16] = words[GAIN][15:0];
    packed_profile[PROFILE_GAIN_E_LSB+:16] = words[GAIN][31:16];
    packed_profile[PROFILE_MIN_WINDOW_LSB+:16] = words[MIN_WINDOW][15:0];
    packed_profile[PROFILE_PACE_MIN_LSB+:32] = words[PACE_MIN];
    packed_profile[PROFILE_PACE_MAX_LSB+:32] = words[PACE_MAX];
    packed_profile[PROFILE_WEIGHT_LSB+:8] = words[SCHED][7:0];
    packed_profile[PROFILE_PATH_COUNT_LSB+:5] = words[SCHED][12:8];
    packed_profile[PROFILE_PENDING_LIMIT_LSB+:12] = words[SCHED][27:16];
    packed_profile[PROFILE_SCORE_INIT_LSB+:4] = words[PATH][3:0];
    packed_profile[PROFILE_ACK_STEP_LSB+:4] = words[PATH][7:4];
    packed_profile[PROFILE_ECN_PENALTY_LSB+:4] = words[PATH][11:8];
    packed_profile[PROFILE_TRIM_PENALTY_LSB+:4] = words[PATH][15:12];
    packed_profile[PROFILE_BAD_LIMIT_LSB+:3] = words[PATH][18:16];
    packed_profile[PROFILE_RTO_MIN_LSB+:16] = words[RTO][15:0];
    packed_profile[PROFILE_RTO_MULTIPLE_LSB+:4] = words[RTO][19:16];
    packed_profile[PROFILE_BACKOFF_MAX_LSB+:3] = words[RTO][22:20];
    packed_profile[PROFILE_RTO_MAX_LSB+:16] = words[RTO_MAX][15:0];
    return packed_profile;
  endfunction

  class csr_model;
    int num_conn;
    int num_paths;
    int num_req;
    int mp_en;
    int trim_en;

    bit [31:0] lead;
    bit [31:0] rtt_horizon;
    bit [31:0] cmd_conn;
    profile_words_t staging;
    profile_words_t active[NUM_CLASSES];
    bit [31:0] counter[NUM_COUNTERS];
    bit [31:0] conn_data[CONN_DATA_WORDS];
    bit cmd_busy;
    bit cmd_done;
    bit cmd_refused;
    bit apply_refused;

    function new(int num_conn, int num_paths, int num_req, int mp_en, int trim_en);
      this.num_conn = num_conn;
      this.num_paths = num_paths;
      this.num_req = num_req;
      this.mp_en = mp_en;
      this.trim_en = trim_en;
      reset();
    endfunction

    function int path_limit();
      return mp_en != 0 ? num_paths : 1;
    endfunction

    function profile_words_t reset_profile();
      profile_words_t words;
      words[CWND_MIN] = 9216;
      words[CWND_MAX] = 4194303;
      words[CWND_INIT] = 65536;
      words[AI_STEP] = 4096;
      words[RTT_FLOOR] = 1000;
      words[RTT_TARGET] = 12000;
      words[FILTER] = 3 | (4 << 4) | (8 << 8);
      words[DECREASE] = 128 | (64 << 8);
      words[GAIN] = 262 | (32768 << 16);
      words[MIN_WINDOW] = 9766;
      words[PACE_MIN] = 328;
      words[PACE_MAX] = 6553600;
      words[SCHED] = 1 | (path_limit() << 8) | (64 << 16);
      words[PATH] = 8 | (1 << 4) | (2 << 8) | (4 << 12) | (3 << 16);
      words[RTO] = 977 | (4 << 16) | (6 << 20);
      words[RTO_MAX] = 65535;
      return words;
    endfunction

    function void reset();
      lead = 256;
      rtt_horizon = 500000;
      cmd_conn = 0;
      staging = reset_profile();
      foreach (active[class_index]) active[class_index] = reset_profile();
      foreach (counter[index]) counter[index] = 0;
      foreach (conn_data[index]) conn_data[index] = 0;
      cmd_busy = 0;
      cmd_done = 0;
      cmd_refused = 0;
      apply_refused = 0;
    endfunction

    function bit [31:0] config_value();
      return 32'($clog2(num_conn)) | (32'(num_paths) << 8) | (32'(mp_en != 0) << 16) |
          (32'(trim_en != 0) << 17) | (32'($clog2(num_req)) << 24);
    endfunction

    function bit profile_valid(profile_words_t words);
      if (words[SCHED][7:0] == 0) return 0;
      if (words[CWND_MIN][21:0] == 0) return 0;
      if (words[CWND_MIN][21:0] > words[CWND_MAX][21:0]) return 0;
      if (words[SCHED][12:8] == 0) return 0;
      if (int'(words[SCHED][12:8]) > path_limit()) return 0;
      if (words[SCHED][27:16] == 0) return 0;
      if (words[PACE_MIN] > words[PACE_MAX]) return 0;
      if (words[FILTER][11:8] < 2) return 0;
      if (words[FILTER][2:0] == 0) return 0;
      if (words[FILTER][6:4] == 0) return 0;
      if (words[RTO][15:0] == 0) return 0;
      if (words[RTO][19:16] == 0) return 0;
      if (words[RTO_MAX][15:0] < words[RTO][15:0]) return 0;
      return 1;
    endfunction

    function bit mapped(bit [11:0] address);
      bit [9:0] word = address[11:2];
      if (word inside {0, 1, 2, 4, 5, 8, 9, 10, 32}) return 1;
      if (word >= 16 && word < 16 + CONN_DATA_WORDS) return 1;
      if (word >= 64 && word < 64 + PROFILE_WORDS) return 1;
      if (word >= 128 && word < 256 && word[3:0] < PROFILE_WORDS) return 1;
      if (word >= 256 && word < 256 + NUM_COUNTERS) return 1;
      return 0;
    endfunction

    // expected read data, with STATUS built from the given live bits
    function bit [31:0] read(bit [11:0] address, bit init_done, bit apply_busy);
      bit [9:0] word = address[11:2];
      if (!mapped(address)) return 0;
      case (word)
        0: return 32'h4C43_0100;
        1: return config_value();
        2: return {28'd0, apply_refused, apply_busy, cmd_busy, init_done};
        4: return lead;
        5: return rtt_horizon;
        8: return cmd_conn;
        9: return 0;
        10: return {29'd0, cmd_refused, cmd_done, cmd_busy};
        32: return 0;
        default: ;
      endcase
      if (word >= 16 && word < 16 + CONN_DATA_WORDS) return conn_data[word-16];
      if (word >= 64 && word < 128) return staging[word-64];
      if (word >= 128 && word < 256) return active[word[6:4]][word[3:0]];
      return counter[word-256];
    endfunction

    // register effects of a write, except CMD_CTRL and APPLY
    function void write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe);
      bit [9:0] word = address[11:2];
      if (!mapped(address)) return;
      case (word)
        4: lead = strobe_merge(lead, data, strobe) & 32'h0000_FFFF;
        5: rtt_horizon = strobe_merge(rtt_horizon, data, strobe) & 32'h000F_FFFF;
        8: cmd_conn = strobe_merge(cmd_conn, data, strobe) & 32'h0007_1FFF;
        default: begin
          if (word >= 64 && word < 64 + PROFILE_WORDS) begin
            staging[word-64] = strobe_merge(staging[word-64], data, strobe) &
                profile_mask(word - 64);
          end else if (word >= 256 && word < 256 + NUM_COUNTERS) begin
            counter[word-256] = 0;
          end
        end
      endcase
    endfunction

    // a random profile that passes every apply check
    function profile_words_t random_valid_profile();
      profile_words_t words;
      bit [21:0] cwnd_min = 22'($urandom_range(1, 22'h3F_FFFF));
      bit [31:0] pace_min = $urandom;
      foreach (words[index]) words[index] = $urandom & profile_mask(index);
      words[CWND_MIN] = cwnd_min;
      words[CWND_MAX] = 32'($urandom_range(cwnd_min, 22'h3F_FFFF));
      if ($urandom_range(0, 9) == 0) words[CWND_MAX] = cwnd_min;
      words[FILTER][2:0] = 3'($urandom_range(1, 7));
      words[FILTER][6:4] = 3'($urandom_range(1, 7));
      words[FILTER][11:8] = 4'($urandom_range(2, 15));
      words[PACE_MIN] = pace_min;
      words[PACE_MAX] = pace_min + $urandom_range(0, ~pace_min);
      if ($urandom_range(0, 9) == 0) words[PACE_MAX] = pace_min;
      words[SCHED][7:0] = 8'($urandom_range(1, 255));
      words[SCHED][12:8] = 5'($urandom_range(1, path_limit()));
      words[SCHED][27:16] = 12'($urandom_range(1, 4095));
      words[RTO][15:0] = 16'($urandom_range(1, 16'hFFFF));
      words[RTO][19:16] = 4'($urandom_range(1, 15));
      words[RTO_MAX] = 32'($urandom_range(words[RTO][15:0], 16'hFFFF));
      if ($urandom_range(0, 9) == 0) words[RTO_MAX] = 32'(words[RTO][15:0]);
      return words;
    endfunction

    // a valid profile broken in one field, selected by reason
    function profile_words_t invalid_profile(int reason);
      profile_words_t words = random_valid_profile();
      case (reason)
        0:  words[SCHED][7:0] = 0;
        1:  words[CWND_MIN] = 0;
        2: begin
          words[CWND_MAX] = 32'($urandom_range(1, 22'h3F_FFFE));
          words[CWND_MIN] = 32'($urandom_range(words[CWND_MAX] + 1, 22'h3F_FFFF));
        end
        3:  words[SCHED][12:8] = 0;
        4:  words[SCHED][12:8] = 5'($urandom_range(path_limit() + 1, 31));
        5:  words[SCHED][27:16] = 0;
        6: begin
          words[PACE_MAX] = $urandom_range(0, 32'hFFFF_FFFE);
          words[PACE_MIN] = words[PACE_MAX] + $urandom_range(1, ~words[PACE_MAX]);
        end
        7:  words[FILTER][11:8] = 4'($urandom_range(0, 1));
        8:  words[FILTER][2:0] = 0;
        9:  words[FILTER][6:4] = 0;
        10: words[RTO][15:0] = 0;
        11: words[RTO][19:16] = 0;
        default: begin
          words[RTO][15:0] = 16'($urandom_range(1, 16'hFFFF));
          words[RTO_MAX]   = 32'($urandom_range(0, words[RTO][15:0] - 1));
        end
      endcase
      return words;
    endfunction
  endclass

  class axil_master;
    virtual lcc_csr_tb_if vif;
    int max_gap = 3;
    int write_stall_percent = 30;
    int read_stall_percent = 30;
    int unsigned last_write_handshake;
    int unsigned last_b_handshake;
    int unsigned last_ar_handshake;
    int unsigned last_r_handshake;

    function new(virtual lcc_csr_tb_if vif);
      this.vif = vif;
    endfunction

    task automatic idle_gap();
      repeat ($urandom_range(0, max_gap)) @(negedge vif.clk);
    endtask

    function bit ready_now(int stall_percent);
      return $urandom_range(0, 99) >= stall_percent;
    endfunction

    // Each channel waits only for its own ready, as a master must not wait
    // for AWREADY before WVALID or for WREADY before AWVALID. The readies
    // follow rst within the cycle, so they are sampled at the rising edge,
    // before the edge updates the port.
    task automatic send_address(bit [11:0] address);
      bit handshake;
      vif.awvalid = 1;
      vif.awaddr  = address;
      vif.awprot  = 3'($urandom);
      do begin
        @(posedge vif.clk);
        handshake = vif.awready;
        @(negedge vif.clk);
      end while (!handshake);
      vif.awvalid = 0;
      vif.awaddr  = 12'($urandom);
      if (vif.cycle > last_write_handshake) last_write_handshake = vif.cycle;
    endtask

    task automatic send_data(bit [31:0] data, bit [3:0] strobe);
      bit handshake;
      vif.wvalid = 1;
      vif.wdata  = data;
      vif.wstrb  = strobe;
      do begin
        @(posedge vif.clk);
        handshake = vif.wready;
        @(negedge vif.clk);
      end while (!handshake);
      vif.wvalid = 0;
      vif.wdata  = $urandom;
      vif.wstrb  = 4'($urandom);
      if (vif.cycle > last_write_handshake) last_write_handshake = vif.cycle;
    endtask

    // Handshake cycles are counted in rising edges: after the edge a task
    // waits for the next falling edge, where vif.cycle already names it.
    // The address and the data each follow their own random gap, so either
    // may arrive first or both together.
    task automatic write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
                         output bit [1:0] response);
      bit handshake;
      last_write_handshake = 0;
      fork
        begin
          idle_gap();
          send_address(address);
        end
        begin
          idle_gap();
          send_data(data, strobe);
        end
      join
      do begin
        vif.bready = ready_now(write_stall_percent);
        handshake  = vif.bready && vif.bvalid;
        response   = vif.bresp;
        @(negedge vif.clk);
      end while (!handshake);
      vif.bready = 0;
      last_b_handshake = vif.cycle;
    endtask

    task automatic send_read_address(bit [11:0] address);
      bit handshake;
      vif.arvalid = 1;
      vif.araddr  = address;
      vif.arprot  = 3'($urandom);
      do begin
        @(posedge vif.clk);
        handshake = vif.arready;
        @(negedge vif.clk);
      end while (!handshake);
      vif.arvalid = 0;
      vif.araddr = 12'($urandom);
      last_ar_handshake = vif.cycle;
    endtask

    task automatic read(bit [11:0] address, output bit [31:0] data, output bit [1:0] response);
      bit handshake;
      idle_gap();
      send_read_address(address);
      do begin
        vif.rready = ready_now(read_stall_percent);
        handshake  = vif.rready && vif.rvalid;
        data       = vif.rdata;
        response   = vif.rresp;
        @(negedge vif.clk);
      end while (!handshake);
      vif.rready = 0;
      last_r_handshake = vif.cycle;
    endtask
  endclass

  class mock_store;
    virtual lcc_csr_tb_if vif;
    int max_ready_delay = 10;
    int max_done_delay = 12;
    int refuse_percent = 0;
    bit hold = 0;
    bit ready_blocked = 0;
    bit release_on_write = 0;
    int unsigned received = 0;
    int unsigned completed = 0;
    bit [1:0] op;
    bit [12:0] conn;
    bit [2:0] class_field;
    bit refused;
    bit [CONN_DATA_WORDS*32-1:0] read_data;

    function new(virtual lcc_csr_tb_if vif);
      this.vif = vif;
    endfunction

    function bit [CONN_DATA_WORDS*32-1:0] random_data();
      bit [CONN_DATA_WORDS*32-1:0] data;
      for (int word = 0; word < CONN_DATA_WORDS; word++) data[32*word+:32] = $urandom;
      return data;
    endfunction

    task automatic run();
      bit handshake;
      forever begin
        vif.cmd_ready = $urandom_range(0, max_ready_delay) == 0 && !ready_blocked;
        vif.cmd_done = 0;
        vif.cmd_refused = 0;
        vif.cmd_read_data = random_data();
        handshake = vif.cmd_valid && vif.cmd_ready && !vif.rst;
        if (handshake) begin
          op = vif.cmd_op;
          conn = vif.cmd_conn;
          class_field = vif.cmd_class;
        end
        @(negedge vif.clk);
        if (handshake) begin
          received++;
          vif.cmd_ready   = 0;
          vif.cmd_refused = 0;
          repeat ($urandom_range(0, max_done_delay)) @(negedge vif.clk);
          while (hold && !(release_on_write && vif.write_commit_probe)) @(negedge vif.clk);
          refused = op != CMD_READ && $urandom_range(0, 99) < refuse_percent;
          read_data = random_data();
          vif.cmd_done = 1;
          vif.cmd_refused = refused;
          vif.cmd_read_data = read_data;
          @(negedge vif.clk);
          completed++;
        end
      end
    endtask
  endclass

  class profile_monitor;
    virtual lcc_csr_tb_if vif;
    csr_model model;
    packed_profile_t expected_active[NUM_CLASSES];
    bit [NUM_CLASSES-1:0] previous_select;
    int unsigned last_flip;
    bit flip_seen;
    int unsigned flips;
    int unsigned samples_checked;

    // the apply write in flight
    bit apply_open;
    int apply_class;
    profile_words_t apply_words;
    bit apply_flipped;
    int unsigned apply_flip;

    typedef struct {
      int unsigned issue;
      int class_index;
      bit select;
      packed_profile_t expected;
    } sample_t;
    sample_t samples[$];

    function new(virtual lcc_csr_tb_if vif, csr_model model);
      this.vif   = vif;
      this.model = model;
      reset();
    endfunction

    function void reset();
      foreach (expected_active[class_index]) begin
        expected_active[class_index] = pack_profile(model.active[class_index]);
      end
      previous_select = 0;
      flip_seen = 0;
      apply_open = 0;
      samples.delete();
    endfunction

    function void open_apply(int class_index, profile_words_t words);
      apply_open = 1;
      apply_class = class_index;
      apply_words = words;
      apply_flipped = 0;
    endfunction

    function packed_profile_t buffer(bit select, int class_index);
      return select ? vif.profile_buffer1[PROFILE_WIDTH*class_index+:PROFILE_WIDTH]
          : vif.profile_buffer0[PROFILE_WIDTH*class_index+:PROFILE_WIDTH];
    endfunction

    task automatic run();
      forever begin
        @(negedge vif.clk);
        if (vif.rst) begin
          reset();
          continue;
        end
        observe();
      end
    endtask

    function void observe();
      bit [NUM_CLASSES-1:0] select = vif.profile_select;
      bit [NUM_CLASSES-1:0] changed = select ^ previous_select;

      // flips
      if (changed != 0) begin
        check($onehot(changed), $sformatf("classes %b flipped together", changed));
        check(apply_open && !apply_flipped, "profile flipped without an apply in flight");
        check(!flip_seen || vif.cycle - last_flip >= FLIP_SPACING, $sformatf(
              "flip %0d cycles after the previous one", vif.cycle - last_flip));
        if (apply_open && !apply_flipped) begin
          check(changed == (1 << apply_class), $sformatf(
                "flip of classes %b for an apply of class %0d", changed, apply_class));
          check(model.profile_valid(apply_words), "invalid staging profile was applied");
          model.active[apply_class] = apply_words;
          expected_active[apply_class] = pack_profile(apply_words);
          apply_flipped = 1;
          apply_flip = vif.cycle;
        end
        last_flip = vif.cycle;
        flip_seen = 1;
        flips++;
      end

      // active buffers and weights
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        packed_profile_t active = buffer(select[class_index], class_index);
        check(active == expected_active[class_index], $sformatf(
              "class %0d active buffer differs from the applied profile", class_index));
        check(
            vif.class_weights[8*class_index+:8] == expected_active[class_index][PROFILE_WEIGHT_LSB+:8],
            $sformatf("class %0d weight %0d", class_index, vif.class_weights[8*class_index+:8]));
        samples.push_back('{vif.cycle, class_index, select[class_index],
                          expected_active[class_index]});
      end

      // delayed consumer reads
      while (samples.size() != 0 && samples[0].issue + READ_DELAY <= vif.cycle) begin
        sample_t sample = samples.pop_front();
        check(buffer(sample.select, sample.class_index) == sample.expected, $sformatf(
              "class %0d read %0d cycles after issue saw another profile",
              sample.class_index,
              READ_DELAY
              ));
        samples_checked++;
      end
      previous_select = select;
    endfunction
  endclass

endpackage
