module lcc_conn_store #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096,
    parameter MP_EN     = 1,
    parameter TRIM_EN   = 1
) (
    clk,
    rst,
    init_done,
    now_ns,
    rtt_horizon,
    profile_select,
    profile_buffer0,
    profile_buffer1,
    s_enq_valid,
    s_enq_ready,
    s_enq_conn,
    s_enq_length,
    s_enq_class,
    s_enq_node,
    s_fb_valid,
    s_fb_ready,
    s_fb_data,
    s_rel_valid,
    s_rel_ready,
    s_rel_node,
    s_cmd_valid,
    s_cmd_ready,
    s_cmd_op,
    s_cmd_conn,
    s_cmd_class,
    cmd_done,
    cmd_refused,
    cmd_read_data,
    s_scrub_valid,
    s_scrub_ready,
    s_scrub_urgent,
    s_scrub_addr,
    m_insert_valid,
    m_insert_ready,
    m_insert_node,
    m_insert_time,
    m_insert_class,
    out_reserve,
    out_cancel,
    out_push,
    out_push_data,
    out_credit_ok,
    free_valid,
    free_node,
    count_increment,
    path_timeout_count,
    fb_window_valid,
    fb_window_sequence
);

  `include "lcc_defs.vh"

  input wire clk;
  input wire rst;
  output wire init_done;
  input wire [63:0] now_ns;
  input wire [RTT_WIDTH-1:0] rtt_horizon;
  input wire [NUM_CLASSES-1:0] profile_select;
  input wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer0;
  input wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer1;
  input wire s_enq_valid;
  output wire s_enq_ready;
  input wire [CONN_FIELD_WIDTH-1:0] s_enq_conn;
  input wire [LENGTH_WIDTH-1:0] s_enq_length;
  input wire [CLASS_WIDTH-1:0] s_enq_class;
  input wire [$clog2(NUM_REQ)-1:0] s_enq_node;
  input wire s_fb_valid;
  output wire s_fb_ready;
  input wire [159:0] s_fb_data;
  input wire s_rel_valid;
  output wire s_rel_ready;
  input wire [$clog2(NUM_CONN):0] s_rel_node;
  input wire s_cmd_valid;
  output wire s_cmd_ready;
  input wire [1:0] s_cmd_op;
  input wire [CONN_FIELD_WIDTH-1:0] s_cmd_conn;
  input wire [CLASS_WIDTH-1:0] s_cmd_class;
  output wire cmd_done;
  output wire cmd_refused;
  output wire [CONN_DATA_WORDS*32-1:0] cmd_read_data;
  output wire m_insert_valid;
  input wire m_insert_ready;
  output wire [$clog2(NUM_CONN):0] m_insert_node;
  output wire [31:0] m_insert_time;
  output wire [CLASS_WIDTH-1:0] m_insert_class;
  output wire [2:0] out_reserve;
  output wire [2:0] out_cancel;
  output wire [2:0] out_push;
  output wire [191:0] out_push_data;
  input wire [2:0] out_credit_ok;
  output wire [2:0] free_valid;
  output wire [3*$clog2(NUM_REQ)-1:0] free_node;
  output wire [NUM_COUNTERS-1:0] count_increment;
  output wire [PATH_COUNT_WIDTH-1:0] path_timeout_count;
  output wire fb_window_valid;
  output wire [15:0] fb_window_sequence;

  `include "lcc_store_defs.vh"

  input wire [NUM_BANKS-1:0] s_scrub_valid;
  output wire [NUM_BANKS-1:0] s_scrub_ready;
  input wire [NUM_BANKS-1:0] s_scrub_urgent;
  input wire [NUM_BANKS*ADDR_WIDTH-1:0] s_scrub_addr;

  localparam INSERT_DEPTH = 64;
  // A timeout operation needs at most one insert, like feedback, and issues
  // with the credits feedback needs, so that grant work at full rate cannot
  // starve it of them.
  localparam TIMEOUT_INSERT_FREE = 3;

  // bank arrays
  wire [NUM_BANKS*RECORD_WIDTH-1:0] record_rd_data;
  wire [NUM_BANKS*QUEUE_WIDTH-1:0] queue_rd_data;
  wire [NUM_BANKS*PACING_WIDTH-1:0] pacing_rd_data;
  wire [NUM_BANKS*ROW_WIDTH-1:0] path_rd_data;
  wire [NUM_BANKS-1:0] record_wr_valid;
  wire [NUM_BANKS*ADDR_WIDTH-1:0] record_wr_addr;
  wire [NUM_BANKS*RECORD_WIDTH-1:0] record_wr_data;
  wire [NUM_BANKS-1:0] queue_wr_valid;
  wire [NUM_BANKS*ADDR_WIDTH-1:0] queue_wr_addr;
  wire [NUM_BANKS*QUEUE_WIDTH-1:0] queue_wr_data;
  wire [NUM_BANKS-1:0] pacing_wr_valid;
  wire [NUM_BANKS*ADDR_WIDTH-1:0] pacing_wr_addr;
  wire [NUM_BANKS*PACING_WIDTH-1:0] pacing_wr_data;
  wire [NUM_BANKS-1:0] path_wr_valid;
  wire [NUM_BANKS*ADDR_WIDTH-1:0] path_wr_addr;
  wire [NUM_BANKS*ROW_WIDTH-1:0] path_wr_data;

  wire banks_init_done;
  wire wheel_init_done;

  assign init_done = banks_init_done && wheel_init_done;

  // issue and arbitration
  wire tmo_pending;
  wire [CONN_BITS-1:0] tmo_conn;
  wire tmo_issue;
  wire tmo_in_flight;
  wire walk_busy;
  wire cmd_pending;
  wire [CONN_BITS-1:0] cmd_conn;
  wire [$clog2(INSERT_DEPTH):0] insert_free;
  wire fb_issue;
  wire [BANK_WIDTH-1:0] fb_issue_bank;
  wire [159:0] fb_issue_data;
  wire [15:0] fb_issue_sequence;
  wire enq_issue;
  wire [BANK_WIDTH-1:0] enq_issue_bank;
  wire [ENQ_ENTRY_WIDTH-1:0] enq_issue_entry;
  wire rel_issue;
  wire [BANK_WIDTH-1:0] rel_issue_bank;
  wire [NODE_WIDTH-1:0] rel_issue_node;
  wire cmd_issue;
  wire scrub_issue;
  wire [BANK_WIDTH-1:0] scrub_issue_bank;
  wire [ADDR_WIDTH-1:0] scrub_issue_addr;
  wire [NUM_BANKS-1:0] bank_rd_en;
  wire [NUM_BANKS*ADDR_WIDTH-1:0] bank_rd_addr;

  lcc_store_issue #(
      .NUM_CONN    (NUM_CONN),
      .NUM_PATHS   (NUM_PATHS),
      .NUM_REQ     (NUM_REQ),
      .INSERT_DEPTH(INSERT_DEPTH)
  ) u_issue (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done),
      .profile_select   (profile_select),
      .s_enq_valid      (s_enq_valid),
      .s_enq_ready      (s_enq_ready),
      .s_enq_conn       (s_enq_conn),
      .s_enq_length     (s_enq_length),
      .s_enq_class      (s_enq_class),
      .s_enq_node       (s_enq_node),
      .s_fb_valid       (s_fb_valid),
      .s_fb_ready       (s_fb_ready),
      .s_fb_data        (s_fb_data),
      .s_rel_valid      (s_rel_valid),
      .s_rel_ready      (s_rel_ready),
      .s_rel_node       (s_rel_node),
      .cmd_pending      (cmd_pending),
      .cmd_conn         (cmd_conn),
      .tmo_pending      (tmo_pending),
      .tmo_conn         (tmo_conn),
      .tmo_credit_ok    (out_credit_ok[2] && insert_free >= TIMEOUT_INSERT_FREE && !walk_busy),
      .s_scrub_valid    (s_scrub_valid),
      .s_scrub_ready    (s_scrub_ready),
      .s_scrub_urgent   (s_scrub_urgent),
      .s_scrub_addr     (s_scrub_addr),
      .out_credit_ok    (out_credit_ok[1:0]),
      .insert_free      (insert_free),
      .fb_issue         (fb_issue),
      .fb_issue_bank    (fb_issue_bank),
      .fb_issue_data    (fb_issue_data),
      .fb_issue_sequence(fb_issue_sequence),
      .enq_issue        (enq_issue),
      .enq_issue_bank   (enq_issue_bank),
      .enq_issue_entry  (enq_issue_entry),
      .rel_issue        (rel_issue),
      .rel_issue_bank   (rel_issue_bank),
      .rel_issue_node   (rel_issue_node),
      .cmd_issue        (cmd_issue),
      .tmo_issue        (tmo_issue),
      .scrub_issue      (scrub_issue),
      .scrub_issue_bank (scrub_issue_bank),
      .scrub_issue_addr (scrub_issue_addr),
      .bank_rd_en       (bank_rd_en),
      .bank_rd_addr     (bank_rd_addr)
  );

  lcc_store_banks #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ)
  ) u_banks (
      .clk            (clk),
      .rst            (rst),
      .init_done      (banks_init_done),
      .bank_rd_en     (bank_rd_en),
      .bank_rd_addr   (bank_rd_addr),
      .record_rd_data (record_rd_data),
      .queue_rd_data  (queue_rd_data),
      .pacing_rd_data (pacing_rd_data),
      .path_rd_data   (path_rd_data),
      .record_wr_valid(record_wr_valid),
      .record_wr_addr (record_wr_addr),
      .record_wr_data (record_wr_data),
      .queue_wr_valid (queue_wr_valid),
      .queue_wr_addr  (queue_wr_addr),
      .queue_wr_data  (queue_wr_data),
      .pacing_wr_valid(pacing_wr_valid),
      .pacing_wr_addr (pacing_wr_addr),
      .pacing_wr_data (pacing_wr_data),
      .path_wr_valid  (path_wr_valid),
      .path_wr_addr   (path_wr_addr),
      .path_wr_data   (path_wr_data)
  );

  // profile lookup
  function automatic [PW-1:0] profile_of;
    input [2:0] class_index;
    input [7:0] select;
    begin
      profile_of = select[class_index] ? profile_buffer1[class_index*PW+:PW] :
          profile_buffer0[class_index*PW+:PW];
    end
  endfunction

  // wrap-safe later of two 32-bit times
  function automatic [31:0] later_time;
    input [31:0] stored;
    input [31:0] now;
    begin
      later_time = $signed(stored - now) < 0 ? now : stored;
    end
  endfunction

  // pipeline stage registers
  reg fb_valid_reg[1:LAST_STAGE];
  reg [BANK_WIDTH-1:0] fb_bank_reg[1:LAST_STAGE];
  reg [ADDR_WIDTH-1:0] fb_addr_reg[1:LAST_STAGE];
  reg [127:0] fb_record_reg[1:LAST_STAGE];
  reg [31:0] fb_time_reg[1:LAST_STAGE];
  reg [7:0] fb_select_reg[1:LAST_STAGE];
  reg [15:0] fb_sequence_reg[1:LAST_STAGE];
  reg fb_ok_reg[2:LAST_STAGE];
  reg fb_sample_valid_reg[2:LAST_STAGE];
  reg [19:0] fb_sample_reg[2:LAST_STAGE];
  reg fb_ecn_valid_reg[2:LAST_STAGE];
  reg [15:0] fb_ecn_sample_reg[2:LAST_STAGE];
  reg fb_marked_reg[2:LAST_STAGE];
  reg fb_event_reg[3:LAST_STAGE];
  reg [2:0] fb_class_reg[3:LAST_STAGE];
  reg fb_incarnation_reg[3:LAST_STAGE];
  reg [RECORD_WIDTH-1:0] fb_raw_record_reg[3:LAST_STAGE];
  reg [QUEUE_WIDTH-1:0] fb_raw_queue_reg[3:LAST_STAGE];
  reg [PACING_WIDTH-1:0] fb_raw_pacing_reg[3:LAST_STAGE];
  reg [ROW_WIDTH-1:0] fb_raw_path_reg[3:LAST_STAGE];
  reg [19:0] fb_min_reg[4:LAST_STAGE];
  reg fb_pass_reg[4:LAST_STAGE];
  reg fb_srtt_valid_reg[5:LAST_STAGE];
  reg [15:0] fb_excess_reg[6:LAST_STAGE];
  reg fb_below_reg[6:LAST_STAGE];
  reg [23:0] fb_srtt_pre_reg[6:LAST_STAGE];
  reg [15:0] fb_ecn_pre_reg[6:LAST_STAGE];
  reg [23:0] fb_srtt_new_reg[6:LAST_STAGE];
  reg [15:0] fb_term_delay_reg[7:LAST_STAGE];
  reg [7:0] fb_term_ecn_reg[7:LAST_STAGE];
  reg fb_decrease_reg[8:LAST_STAGE];
  reg fb_increase_reg[8:LAST_STAGE];
  reg [8:0] fb_factor_reg[8:LAST_STAGE];
  reg [21:0] fb_cwnd_new_reg[9:LAST_STAGE];
  reg [21:0] fb_inflight_new_reg[9:LAST_STAGE];
  reg fb_insert_reg[10:LAST_STAGE];
  reg [31:0] fb_next_release_reg[10:LAST_STAGE];

  reg enq_valid_reg[1:LAST_STAGE];
  reg [BANK_WIDTH-1:0] enq_bank_reg[1:LAST_STAGE];
  reg [ADDR_WIDTH-1:0] enq_addr_reg[1:LAST_STAGE];
  reg [LENGTH_WIDTH-1:0] enq_length_reg[1:LAST_STAGE];
  reg [2:0] enq_class_reg[1:LAST_STAGE];
  reg [POOL_WIDTH-1:0] enq_node_reg[1:LAST_STAGE];
  reg [31:0] enq_time_reg[1:LAST_STAGE];
  reg [7:0] enq_select_reg[1:LAST_STAGE];
  reg enq_accept_reg[3:LAST_STAGE];
  reg [7:0] enq_reason_reg[3:LAST_STAGE];
  reg enq_incarnation_reg[3:LAST_STAGE];
  reg enq_was_empty_reg[3:LAST_STAGE];
  reg [RECORD_WIDTH-1:0] enq_raw_record_reg[3:LAST_STAGE];
  reg [PACING_WIDTH-1:0] enq_raw_pacing_reg[3:LAST_STAGE];
  reg [21:0] enq_cwnd_eff_reg[9:LAST_STAGE];
  reg [21:0] enq_inflight_reg[9:LAST_STAGE];
  reg enq_insert_reg[10:LAST_STAGE];
  reg [31:0] enq_next_release_reg[10:LAST_STAGE];

  reg rel_valid_reg[1:LAST_STAGE];
  reg [BANK_WIDTH-1:0] rel_bank_reg[1:LAST_STAGE];
  reg [ADDR_WIDTH-1:0] rel_addr_reg[1:LAST_STAGE];
  reg rel_node_incarnation_reg[1:LAST_STAGE];
  reg [31:0] rel_time_reg[1:LAST_STAGE];
  reg [7:0] rel_select_reg[1:LAST_STAGE];
  reg rel_stale_reg[3:LAST_STAGE];
  reg [2:0] rel_class_reg[3:LAST_STAGE];
  reg [HEAD_WIDTH-1:0] rel_head_reg[3:LAST_STAGE];
  reg [RECORD_WIDTH-1:0] rel_raw_record_reg[3:LAST_STAGE];
  reg [QUEUE_WIDTH-1:0] rel_raw_queue_reg[3:LAST_STAGE];
  reg [PACING_WIDTH-1:0] rel_raw_pacing_reg[3:LAST_STAGE];
  reg [ROW_WIDTH-1:0] rel_raw_path_reg[3:LAST_STAGE];
  reg [LINK_WIDTH-1:0] rel_link_reg[5:LAST_STAGE];
  reg [29:0] rel_product_reg[6:LAST_STAGE];
  reg [15:0] rel_entropy_reg[8:LAST_STAGE];
  reg rel_grant_reg[9:LAST_STAGE];
  reg rel_reject_reg[9:LAST_STAGE];
  reg rel_pop_reg[9:LAST_STAGE];
  reg rel_insert_reg[9:LAST_STAGE];
  reg [1:0] rel_state_reg[9:LAST_STAGE];
  reg [31:0] rel_release_reg[10:LAST_STAGE];
  reg [31:0] rel_next_release_reg[10:LAST_STAGE];


  // bank read data by pipeline
  wire [RECORD_WIDTH-1:0] fb_rd_record = record_rd_data[fb_bank_reg[2]*RECORD_WIDTH+:RECORD_WIDTH];
  wire [QUEUE_WIDTH-1:0] fb_rd_queue = queue_rd_data[fb_bank_reg[2]*QUEUE_WIDTH+:QUEUE_WIDTH];
  wire [PACING_WIDTH-1:0] fb_rd_pacing = pacing_rd_data[fb_bank_reg[2]*PACING_WIDTH+:PACING_WIDTH];
  wire [ROW_WIDTH-1:0] fb_rd_path = path_rd_data[fb_bank_reg[2]*ROW_WIDTH+:ROW_WIDTH];
  wire [RECORD_WIDTH-1:0] enq_rd_record = record_rd_data[enq_bank_reg[2]*RECORD_WIDTH+:RECORD_WIDTH];
  wire [QUEUE_WIDTH-1:0] enq_rd_queue = queue_rd_data[enq_bank_reg[2]*QUEUE_WIDTH+:QUEUE_WIDTH];
  wire [PACING_WIDTH-1:0] enq_rd_pacing = pacing_rd_data[enq_bank_reg[2]*PACING_WIDTH+:PACING_WIDTH];
  wire [RECORD_WIDTH-1:0] rel_rd_record = record_rd_data[rel_bank_reg[2]*RECORD_WIDTH+:RECORD_WIDTH];
  wire [QUEUE_WIDTH-1:0] rel_rd_queue = queue_rd_data[rel_bank_reg[2]*QUEUE_WIDTH+:QUEUE_WIDTH];
  wire [PACING_WIDTH-1:0] rel_rd_pacing = pacing_rd_data[rel_bank_reg[2]*PACING_WIDTH+:PACING_WIDTH];
  wire [ROW_WIDTH-1:0] rel_rd_path = path_rd_data[rel_bank_reg[2]*ROW_WIDTH+:ROW_WIDTH];

  // forwarding groups
  localparam [31:0] STAGES_2222 = {8'd2, 8'd2, 8'd2, 8'd2};
  localparam [31:0] STAGES_3332 = {8'd2, 8'd3, 8'd3, 8'd3};
  localparam [31:0] STAGES_5552 = {8'd2, 8'd5, 8'd5, 8'd5};
  localparam [31:0] STAGES_7772 = {8'd2, 8'd7, 8'd7, 8'd7};
  localparam [31:0] STAGES_8882 = {8'd2, 8'd8, 8'd8, 8'd8};
  localparam [31:0] STAGES_9992 = {8'd2, 8'd9, 8'd9, 8'd9};
  // Feedback reads the fixed timer group where a timeout operation issued a
  // cycle before it has already pushed it, so feedback need not wait behind
  // the timeout operation of its connection.
  localparam FB_FIXED_STAGE = TIMEOUT_STAGE;

  wire [3*IDENT_WIDTH-1:0] ident_value;
  wire [3*MIN_WIDTH-1:0] min_value;
  wire [3*64-1:0] delay_value;
  wire [3*DECREASE_WIDTH-1:0] decrease_value;
  wire [3*88-1:0] window_value;
  wire [3*SCHED_WIDTH-1:0] sched_value;
  wire [3*HEAD_WIDTH-1:0] head_value;
  wire [2*POOL_WIDTH-1:0] tail_value;
  wire [3*COUNT_WIDTH-1:0] pending_value;
  wire [63:0] pace_value;
  wire [3*32-1:0] release_value;
  wire [2*ROW_WIDTH-1:0] path_value;

  // FB stage 1: stateless validation and ECN sample
  wire fb_drop_range;
  wire fb_drop_type;
  wire fb_drop_trim;
  wire fb_event_drop;
  wire fb_ts_future;
  wire fb_ts_old;
  wire fb_sample_valid;
  wire [19:0] fb_sample;
  wire fb_drop_inactive;
  wire fb_drop_generation;
  wire fb_drop_path;
  wire fb_state_drop;
  wire fb_ecn_sample_valid;
  wire [15:0] fb_ecn_sample;
  wire fb_marked;
  wire [15:0] fb_fraction_out;

  wire [PW-1:0] fb_profile_2 = profile_of(ident_value[IDENT_LSB+9+:3], fb_select_reg[2]);
  wire fb_rec_active = ident_value[0];
  wire [7:0] fb_rec_generation = ident_value[8:1];

  lcc_fb_validate #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .MP_EN    (MP_EN),
      .TRIM_EN  (TRIM_EN)
  ) u_fb_validate (
      .fb_data        (fb_record_reg[1]),
      .now32          (fb_time_reg[1]),
      .rtt_horizon    (rtt_horizon),
      .drop_range     (fb_drop_range),
      .drop_type      (fb_drop_type),
      .drop_trim      (fb_drop_trim),
      .event_drop     (fb_event_drop),
      .ts_future      (fb_ts_future),
      .ts_old         (fb_ts_old),
      .sample_valid   (fb_sample_valid),
      .sample         (fb_sample),
      .event_valid    (fb_valid_reg[2] && fb_ok_reg[2]),
      .rec_active     (fb_rec_active),
      .rec_generation (fb_rec_generation),
      .path_count     (fb_profile_2[PROFILE_PATH_COUNT_LSB+:PATH_COUNT_WIDTH]),
      .fb_generation  (fb_record_reg[2][FB_GENERATION_LSB+:GENERATION_WIDTH]),
      .fb_path        (fb_record_reg[2][FB_PATH_LSB+:PATH_FIELD_WIDTH]),
      .drop_inactive  (fb_drop_inactive),
      .drop_generation(fb_drop_generation),
      .drop_path      (fb_drop_path),
      .state_drop     (fb_state_drop)
  );

  wire [PW-1:0] fb_profile_5 = profile_of(fb_class_reg[5], fb_select_reg[5]);

  lcc_ecn_est u_ecn_est (
      .fb_type         (fb_record_reg[1][FB_TYPE_LSB+:FB_TYPE_WIDTH]),
      .acked_packets   (fb_record_reg[1][FB_ACKED_PACKETS_LSB+:ACKED_PACKETS_WIDTH]),
      .ecn_count       (fb_record_reg[1][FB_ECN_COUNT_LSB+:ECN_COUNT_WIDTH]),
      .ecn_sample_valid(fb_ecn_sample_valid),
      .ecn_sample      (fb_ecn_sample),
      .marked          (fb_marked),
      .average_valid   (fb_event_reg[5] && fb_ecn_valid_reg[5]),
      .average_sample  (fb_ecn_sample_reg[5]),
      .fraction_in     (delay_value[24+:16]),
      .ecn_shift       (fb_profile_5[PROFILE_ECN_SHIFT_LSB+:SHIFT_WIDTH]),
      .fraction_out    (fb_fraction_out)
  );

  wire fb_event_2 = fb_valid_reg[2] && fb_ok_reg[2] && !fb_state_drop;

  // FB stages 3 to 5: delay estimator and path slot
  wire [PW-1:0] fb_profile_3 = profile_of(fb_class_reg[3], fb_select_reg[3]);
  wire [PW-1:0] fb_profile_4 = profile_of(fb_class_reg[4], fb_select_reg[4]);
  wire fb_floor_reject;
  wire fb_sample_pass;
  wire [19:0] fb_min_out;
  wire [15:0] fb_min_start_out;
  wire fb_outlier;
  wire fb_srtt_sample_valid;
  wire [23:0] fb_srtt_out;

  lcc_delay_est u_delay_est (
      .sample_valid     (fb_event_reg[3] && fb_sample_valid_reg[3]),
      .sample           (fb_sample_reg[3]),
      .rtt_floor        (fb_profile_3[PROFILE_RTT_FLOOR_LSB+:RTT_WIDTH]),
      .now_window       (fb_time_reg[3][25:10]),
      .min_window       (fb_profile_3[PROFILE_MIN_WINDOW_LSB+:WINDOW_TIME_WIDTH]),
      .min_rtt_in       (min_value[0+:20]),
      .min_start_in     (min_value[20+:16]),
      .floor_reject     (fb_floor_reject),
      .sample_pass      (fb_sample_pass),
      .min_rtt_out      (fb_min_out),
      .min_start_out    (fb_min_start_out),
      .outlier_valid    (fb_pass_reg[4]),
      .outlier_sample   (fb_sample_reg[4]),
      .outlier_min      (fb_min_reg[4]),
      .outlier_mult     (fb_profile_4[PROFILE_OUTLIER_LSB+:MULTIPLE_WIDTH]),
      .outlier          (fb_outlier),
      .srtt_sample_valid(fb_srtt_sample_valid),
      .srtt_valid       (fb_srtt_valid_reg[5]),
      .srtt_sample      (fb_sample_reg[5]),
      .srtt_in          (delay_value[40+:24]),
      .srtt_shift       (fb_profile_5[PROFILE_SRTT_SHIFT_LSB+:SHIFT_WIDTH]),
      .srtt_out         (fb_srtt_out)
  );

  wire [3:0] fb_path_index = fb_record_reg[4][FB_PATH_LSB+:PATH_FIELD_WIDTH];
  wire [ROW_WIDTH-1:0] fb_row_in = path_value[0+:ROW_WIDTH];
  wire [15:0] fb_slot_in = fb_row_in[fb_path_index*SLOT_WIDTH+:SLOT_WIDTH];
  wire [15:0] fb_slot_out;
  reg [ROW_WIDTH-1:0] fb_row_out;

  always @* begin
    fb_row_out = fb_row_in;
    fb_row_out[fb_path_index*SLOT_WIDTH+:SLOT_WIDTH] = fb_slot_out;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  lcc_path_sel #(
      .NUM_PATHS(NUM_PATHS),
      .MP_EN    (MP_EN)
  ) u_fb_path (
      .clk            (clk),
      .rst            (rst),
      .in_valid       (1'b0),
      .in_row         ({ROW_WIDTH{1'b0}}),
      .in_path_count  (5'd0),
      .in_conn        (13'd0),
      .out_valid      (),
      .out_slot       (),
      .out_entropy    (),
      .update_valid   (fb_event_reg[4]),
      .update_slot_in (fb_slot_in),
      .update_type    (fb_record_reg[4][FB_TYPE_LSB+:FB_TYPE_WIDTH]),
      .update_marked  (fb_marked_reg[4]),
      .ack_step       (fb_profile_4[PROFILE_ACK_STEP_LSB+:4]),
      .ecn_penalty    (fb_profile_4[PROFILE_ECN_PENALTY_LSB+:4]),
      .trim_penalty   (fb_profile_4[PROFILE_TRIM_PENALTY_LSB+:4]),
      .bad_limit      (fb_profile_4[PROFILE_BAD_LIMIT_LSB+:3]),
      .score_init     (fb_profile_4[PROFILE_SCORE_INIT_LSB+:4]),
      .update_slot_out(fb_slot_out),
      .update_recycled(),
      .entropy_conn   (13'd0),
      .entropy_slot   (4'd0),
      .entropy_epoch  (4'd0),
      .entropy_value  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [23:0] fb_srtt_pre = delay_value[40+:24];
  wire [23:0] fb_srtt_raw_new = fb_srtt_valid_reg[5] ? fb_srtt_out : delay_value[0+:24];
  wire [23:0] fb_srtt_eff_new = fb_srtt_valid_reg[5] ? fb_srtt_out : fb_srtt_pre;

  // FB stages 5 to 8: control law
  wire [PW-1:0] fb_profile_6 = profile_of(fb_class_reg[6], fb_select_reg[6]);
  wire [PW-1:0] fb_profile_7 = profile_of(fb_class_reg[7], fb_select_reg[7]);
  wire [PW-1:0] fb_profile_8 = profile_of(fb_class_reg[8], fb_select_reg[8]);
  wire [PW-1:0] fb_profile_9 = profile_of(fb_class_reg[9], fb_select_reg[9]);
  wire [15:0] fb_excess;
  wire fb_below_target;
  wire [15:0] fb_term_delay;
  wire [7:0] fb_term_ecn;
  wire fb_decrease;
  wire fb_increase_allowed;
  wire [8:0] fb_factor;
  wire [23:0] fb_last_decrease_out;
  wire [21:0] fb_cwnd_out;
  wire [21:0] fb_inflight_out;
  wire [21:0] fb_ai_out;
  wire fb_acked_clamp;

  // timer buckets, marks and progress
  wire [3*TIMER_LIVE_WIDTH-1:0] timer_live_value;
  wire [3*TIMER_FIXED_WIDTH-1:0] timer_fixed_value;
  reg [31:0] fb_boundary_reg;
  reg [31:0] fb_boundary_old_reg;
  reg [FIRE_COUNT_WIDTH-1:0] fb_fire_count_reg;
  reg fb_bucket_old_reg;
  reg fb_written_off_reg;
  reg [CWND_WIDTH-1:0] fb_old_9_reg;
  reg [CWND_WIDTH-1:0] enq_old_9_reg;
  reg [PATH_FIELD_WIDTH-1:0] rel_slot_8_reg;
  wire [PATH_FIELD_WIDTH-1:0] rel_select_slot;

  // An echo is at or after a boundary when it lies less than 2^31 ns past it.
  localparam FIXED_BOUNDARY_LSB = TIMER_BOUNDARY_LSB - TIMER_LIVE_WIDTH;
  localparam FIXED_BOUNDARY_OLD_LSB = TIMER_BOUNDARY_OLD_LSB - TIMER_LIVE_WIDTH;
  localparam FIXED_FIRE_COUNT_LSB = TIMER_FIRE_COUNT_LSB - TIMER_LIVE_WIDTH;
  wire [31:0] fb_echo_7 = fb_record_reg[FB_FIXED_STAGE+1][FB_ECHO_LSB+:ECHO_WIDTH];
  // only the sign of each distance is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] fb_after_boundary = fb_echo_7 - fb_boundary_reg;
  wire [31:0] fb_after_boundary_old = fb_echo_7 - fb_boundary_old_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fb_echo_new = fb_fire_count_reg == 2'd0 || !fb_after_boundary[31];
  wire fb_echo_old = fb_fire_count_reg == 2'd1 || !fb_after_boundary_old[31];

  wire [TIMER_LIVE_WIDTH-1:0] rel_live_in = timer_live_value[2*TIMER_LIVE_WIDTH+:TIMER_LIVE_WIDTH];
  wire [TIMER_LIVE_WIDTH-1:0] fb_live_in = timer_live_value[0+:TIMER_LIVE_WIDTH];
  wire [CWND_WIDTH-1:0] fb_old_in = fb_live_in[TIMER_INFLIGHT_OLD_LSB+:CWND_WIDTH];
  wire fb_old_bucket = fb_bucket_old_reg;
  wire fb_written_off = fb_written_off_reg;
  wire [CWND_WIDTH-1:0] fb_remainder = fb_written_off ? {CWND_WIDTH{1'b0}} :
      fb_old_bucket ? fb_old_in : window_value[22+:22];
  wire [CWND_WIDTH-1:0] fb_bucket_new_out = (fb_old_bucket || fb_written_off) ?
      window_value[22+:22] : fb_inflight_out;
  wire [CWND_WIDTH-1:0] fb_bucket_old_out = fb_old_bucket ? fb_inflight_out : fb_old_in;
  wire fb_acknowledge_8 = fb_record_reg[8][FB_TYPE_LSB+:FB_TYPE_WIDTH] != FB_TYPE_NACK;
  wire [PATH_FIELD_WIDTH-1:0] fb_path_8 = fb_record_reg[8][FB_PATH_LSB+:PATH_FIELD_WIDTH];
  reg [TIMER_LIVE_WIDTH-1:0] fb_live_out;

  always @* begin
    fb_live_out = fb_live_in;
    fb_live_out[TIMER_INFLIGHT_OLD_LSB+:CWND_WIDTH] = fb_bucket_old_out;
    if (fb_acknowledge_8 && fb_inflight_out != fb_remainder) begin
      fb_live_out[TIMER_PROGRESS_BIT] = 1'b1;
      fb_live_out[TIMER_BACKOFF_LSB+:BACKOFF_WIDTH] = {BACKOFF_WIDTH{1'b0}};
    end
    fb_live_out[TIMER_CARRIED_LSB+{28'd0, fb_path_8}] = 1'b0;
    fb_live_out[TIMER_EXPOSED_LSB+{28'd0, fb_path_8}] = 1'b0;
  end

  always @(posedge clk) begin
    fb_boundary_reg <= timer_fixed_value[FIXED_BOUNDARY_LSB+:32];
    fb_boundary_old_reg <= timer_fixed_value[FIXED_BOUNDARY_OLD_LSB+:32];
    fb_fire_count_reg <= timer_fixed_value[FIXED_FIRE_COUNT_LSB+:FIRE_COUNT_WIDTH];
    fb_bucket_old_reg <= !fb_echo_new && fb_echo_old;
    fb_written_off_reg <= !fb_echo_new && !fb_echo_old;
    fb_old_9_reg <= fb_bucket_old_out;
    enq_old_9_reg <= timer_live_value[TIMER_LIVE_WIDTH+TIMER_INFLIGHT_OLD_LSB+:CWND_WIDTH];
    rel_slot_8_reg <= rel_select_slot;
  end

  lcc_ctrl_law u_law (
      .srtt_pre           (fb_srtt_pre),
      .rtt_target         (fb_profile_5[PROFILE_RTT_TARGET_LSB+:RTT_WIDTH]),
      .excess             (fb_excess),
      .below_target       (fb_below_target),
      .ecn_pre            (fb_ecn_pre_reg[6]),
      .gain_d             (fb_profile_6[PROFILE_GAIN_D_LSB+:GAIN_WIDTH]),
      .gain_e             (fb_profile_6[PROFILE_GAIN_E_LSB+:GAIN_WIDTH]),
      .excess_in          (fb_excess_reg[6]),
      .term_delay         (fb_term_delay),
      .term_ecn           (fb_term_ecn),
      .event_valid        (fb_event_reg[7]),
      .is_nack            (fb_record_reg[7][FB_TYPE_LSB+:FB_TYPE_WIDTH] == FB_TYPE_NACK),
      .decide_marked      (fb_marked_reg[7]),
      .term_delay_in      (fb_term_delay_reg[7]),
      .term_ecn_in        (fb_term_ecn_reg[7]),
      .below_target_in    (fb_below_reg[7]),
      .md_max             (fb_profile_7[PROFILE_MD_MAX_LSB+:FACTOR_WIDTH]),
      .trim_md            (fb_profile_7[PROFILE_TRIM_MD_LSB+:FACTOR_WIDTH]),
      .now24              (fb_time_reg[7][23:0]),
      .last_decrease_in   (decrease_value[0+:24]),
      .decide_srtt_pre    (fb_srtt_pre_reg[7]),
      .decrease           (fb_decrease),
      .increase_allowed   (fb_increase_allowed),
      .factor             (fb_factor),
      .last_decrease_out  (fb_last_decrease_out),
      .apply_valid        (fb_event_reg[8]),
      .apply_nack         (fb_record_reg[8][FB_TYPE_LSB+:FB_TYPE_WIDTH] == FB_TYPE_NACK),
      .acked_bytes        (fb_record_reg[8][FB_ACKED_BYTES_LSB+:ACKED_BYTES_WIDTH]),
      .decrease_in        (fb_decrease_reg[8]),
      .increase_allowed_in(fb_increase_reg[8]),
      .factor_in          (fb_factor_reg[8]),
      .cwnd_in            (window_value[66+:22]),
      .inflight_in        (fb_remainder),
      .ai_in              (window_value[44+:22]),
      .cwnd_min           (fb_profile_8[PROFILE_CWND_MIN_LSB+:CWND_WIDTH]),
      .cwnd_max           (fb_profile_8[PROFILE_CWND_MAX_LSB+:CWND_WIDTH]),
      .ai_step            (fb_profile_8[PROFILE_AI_STEP_LSB+:16]),
      .cwnd_out           (fb_cwnd_out),
      .inflight_out       (fb_inflight_out),
      .ai_out             (fb_ai_out),
      .acked_clamp        (fb_acked_clamp)
  );

  // scheduling steps for ENQ, REL and FB
  wire [PW-1:0] enq_profile_2 = profile_of(enq_class_reg[2], enq_select_reg[2]);
  wire [PW-1:0] rel_profile_3 = profile_of(rel_class_reg[3], rel_select_reg[3]);
  wire [PW-1:0] rel_profile_4 = profile_of(rel_class_reg[4], rel_select_reg[4]);
  wire [PW-1:0] rel_profile_8 = profile_of(rel_class_reg[8], rel_select_reg[8]);
  wire [IDENT_WIDTH-1:0] enq_ident = ident_value[IDENT_WIDTH+:IDENT_WIDTH];
  wire [IDENT_WIDTH-1:0] rel_ident = ident_value[2*IDENT_WIDTH+:IDENT_WIDTH];
  wire [HEAD_WIDTH-1:0] enq_head_now = head_value[0+:HEAD_WIDTH];
  wire [POOL_WIDTH-1:0] enq_tail_now = tail_value[0+:POOL_WIDTH];
  wire [COUNT_WIDTH-1:0] enq_pending_now = pending_value[0+:COUNT_WIDTH];
  wire enq_accept;
  wire [7:0] enq_reason;
  wire [1:0] enq_state_out;
  wire enq_insert;
  wire rel_grant;
  wire rel_reject_window;
  wire rel_pop;
  wire [21:0] rel_inflight_out;
  wire [11:0] rel_pending_out;
  wire [1:0] rel_state_out;
  wire rel_insert;
  wire [1:0] fb_state_out;
  wire fb_insert;

  /* verilator lint_off PINCONNECTEMPTY */
  lcc_sched u_sched (
      .enq_active        (enq_ident[0]),
      .enq_conn_class    (enq_ident[9+:3]),
      .enq_class         (enq_class_reg[2]),
      .enq_length        (enq_length_reg[2]),
      .enq_cwnd_min      (enq_profile_2[PROFILE_CWND_MIN_LSB+:CWND_WIDTH]),
      .enq_pending       (enq_pending_now),
      .enq_pending_limit (enq_profile_2[PROFILE_PENDING_LIMIT_LSB+:COUNT_WIDTH]),
      .enq_accept        (enq_accept),
      .enq_reason        (enq_reason),
      .sched_state_in    (sched_value[SCHED_WIDTH+:2]),
      .sched_inflight    (enq_inflight_reg[9]),
      .sched_inflight_old(enq_old_9_reg),
      .sched_cwnd        (enq_cwnd_eff_reg[9]),
      .sched_length      (enq_length_reg[9]),
      .sched_state_out   (enq_state_out),
      .sched_insert      (enq_insert),
      .rel_inflight_in   (window_value[2*88+22+:22]),
      .rel_inflight_old  (rel_live_in[TIMER_INFLIGHT_OLD_LSB+:CWND_WIDTH]),
      .rel_cwnd          (window_value[2*88+66+:22]),
      .rel_head_length   (rel_head_reg[8][POOL_WIDTH+:LENGTH_WIDTH]),
      .rel_pending_in    (pending_value[COUNT_WIDTH+:COUNT_WIDTH]),
      .rel_next_length   (rel_link_reg[8][POOL_WIDTH+:LENGTH_WIDTH]),
      .rel_grant         (rel_grant),
      .rel_reject_window (rel_reject_window),
      .rel_park          (),
      .rel_pop           (rel_pop),
      .rel_inflight_out  (rel_inflight_out),
      .rel_pending_out   (rel_pending_out),
      .rel_state_out     (rel_state_out),
      .rel_insert        (rel_insert),
      .wake_state_in     (sched_value[0+:2]),
      .wake_pending      (pending_value[2*COUNT_WIDTH+:COUNT_WIDTH]),
      .wake_inflight     (fb_inflight_new_reg[9]),
      .wake_inflight_old (fb_old_9_reg),
      .wake_cwnd         (fb_cwnd_new_reg[9]),
      .wake_head_length  (head_value[2*HEAD_WIDTH+POOL_WIDTH+:LENGTH_WIDTH]),
      .wake_state_out    (fb_state_out),
      .wake_insert       (fb_insert)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // FB pace
  wire fb_pace_valid;
  wire [31:0] fb_pace;

  lcc_pace u_pace (
      .clk      (clk),
      .rst      (rst),
      .in_valid (fb_valid_reg[SCHED_STAGE] && fb_event_reg[SCHED_STAGE]),
      .srtt     (fb_srtt_new_reg[SCHED_STAGE]),
      .cwnd     (fb_cwnd_new_reg[SCHED_STAGE]),
      .pace_min (fb_profile_9[PROFILE_PACE_MIN_LSB+:PACE_WIDTH]),
      .pace_max (fb_profile_9[PROFILE_PACE_MAX_LSB+:PACE_WIDTH]),
      .out_valid(fb_pace_valid),
      .pace     (fb_pace)
  );

  // REL: release product, path selection, release time
  wire rel_stale_2 = !rel_ident[0] || rel_ident[12] != rel_node_incarnation_reg[2];
  wire [HEAD_WIDTH-1:0] rel_head_now = head_value[HEAD_WIDTH+:HEAD_WIDTH];
  wire [29:0] rel_product;
  wire [15:0] rel_select_entropy;
  wire [31:0] rel_release_time;
  wire [31:0] rel_next_release_out;

  /* verilator lint_off PINCONNECTEMPTY */
  lcc_release_product u_release_product (
      .clk      (clk),
      .rst      (rst),
      .in_valid (rel_valid_reg[REL_PACE_STAGE]),
      .length   (rel_head_reg[REL_PACE_STAGE][POOL_WIDTH+:LENGTH_WIDTH]),
      .pace     (pace_value[32+:32]),
      .out_valid(),
      .product  (rel_product)
  );

  lcc_path_sel #(
      .NUM_PATHS(NUM_PATHS),
      .MP_EN    (MP_EN)
  ) u_rel_path (
      .clk(clk),
      .rst(rst),
      .in_valid(rel_valid_reg[REL_PATH_STAGE]),
      .in_row(path_value[ROW_WIDTH+:ROW_WIDTH]),
      .in_path_count(rel_profile_4[PROFILE_PATH_COUNT_LSB+:PATH_COUNT_WIDTH]),
      .in_conn({
        {(13 - CONN_BITS) {1'b0}}, rel_addr_reg[REL_PATH_STAGE], rel_bank_reg[REL_PATH_STAGE]
      }),
      .out_valid(),
      .out_slot(rel_select_slot),
      .out_entropy(rel_select_entropy),
      .update_valid(1'b0),
      .update_slot_in(16'd0),
      .update_type(3'd0),
      .update_marked(1'b0),
      .ack_step(4'd0),
      .ecn_penalty(4'd0),
      .trim_penalty(4'd0),
      .bad_limit(3'd0),
      .score_init(4'd0),
      .update_slot_out(),
      .update_recycled(),
      .entropy_conn(13'd0),
      .entropy_slot(4'd0),
      .entropy_epoch(4'd0),
      .entropy_value()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  lcc_release_time u_release_time (
      .next_release_in (release_value[32+:32]),
      .now32           (rel_time_reg[SCHED_STAGE]),
      .product         (rel_product_reg[SCHED_STAGE]),
      .release_time    (rel_release_time),
      .next_release_out(rel_next_release_out)
  );

  // pool link array
  wire link_wr_en = enq_valid_reg[2] && enq_accept && enq_pending_now != 0;
  wire walk_read;
  wire walk_data;
  wire [POOL_WIDTH-1:0] walk_node;
  wire [CONN_BITS-1:0] walk_conn;
  wire [LENGTH_WIDTH-1:0] walk_length;
  wire link_rd_en = (rel_valid_reg[2] && !rel_stale_2) || walk_read;
  wire [POOL_WIDTH-1:0] link_rd_addr = rel_valid_reg[2] ? rel_head_now[0+:POOL_WIDTH] : walk_node;
  wire [LINK_WIDTH-1:0] link_rd_data;

  lcc_ram_1r1w #(
      .DEPTH(NUM_REQ),
      .WIDTH(LINK_WIDTH)
  ) u_link (
      .clk    (clk),
      .rd_en  (link_rd_en),
      .rd_addr(link_rd_addr),
      .rd_data(link_rd_data),
      .wr_en  (link_wr_en),
      .wr_addr(enq_tail_now),
      .wr_data({enq_length_reg[2], enq_node_reg[2]})
  );

  // maintenance pipeline
  wire cmd_write_record;
  wire cmd_write_queue;
  wire cmd_write_pacing;
  wire cmd_write_row;
  wire scrub_count_raised;
  wire [BANK_WIDTH-1:0] cmd_stage_bank;
  wire [ADDR_WIDTH-1:0] cmd_stage_addr;
  wire [IDENT_WIDTH-1:0] cmd_ident_new;
  wire [MIN_WIDTH-1:0] cmd_min_new;
  wire [63:0] cmd_delay_new;
  wire [DECREASE_WIDTH-1:0] cmd_decrease_new;
  wire [87:0] cmd_window_new;
  wire [SCHED_WIDTH-1:0] cmd_sched_new;
  wire [HEAD_WIDTH-1:0] cmd_head_new;
  wire [POOL_WIDTH-1:0] cmd_tail_new;
  wire [63:0] cmd_pace_new;
  wire [31:0] cmd_release_new;
  wire [ROW_WIDTH-1:0] cmd_row;
  wire [TIMER_WIDTH-1:0] cmd_timer_new;
  wire open_insert_valid;
  wire [NODE_WIDTH-1:0] open_insert_node;
  wire [TIMER_TICK_WIDTH-1:0] open_insert_tick;

  lcc_store_maint #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ)
  ) u_maint (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done),
      .now_ns           (now_ns[31:0]),
      .profile_select   (profile_select),
      .profile_buffer0  (profile_buffer0),
      .profile_buffer1  (profile_buffer1),
      .s_cmd_valid      (s_cmd_valid),
      .s_cmd_ready      (s_cmd_ready),
      .s_cmd_op         (s_cmd_op),
      .s_cmd_conn       (s_cmd_conn),
      .s_cmd_class      (s_cmd_class),
      .cmd_done         (cmd_done),
      .cmd_refused      (cmd_refused),
      .cmd_read_data    (cmd_read_data),
      .op_pending       (cmd_pending),
      .op_conn          (cmd_conn),
      .op_issue         (cmd_issue),
      .scrub_issue      (scrub_issue),
      .scrub_issue_bank (scrub_issue_bank),
      .scrub_issue_addr (scrub_issue_addr),
      .count_raised     (scrub_count_raised),
      .record_rd_data   (record_rd_data),
      .queue_rd_data    (queue_rd_data),
      .pacing_rd_data   (pacing_rd_data),
      .write_record     (cmd_write_record),
      .write_queue      (cmd_write_queue),
      .write_pacing     (cmd_write_pacing),
      .write_row        (cmd_write_row),
      .write_bank       (cmd_stage_bank),
      .write_addr       (cmd_stage_addr),
      .ident_new        (cmd_ident_new),
      .min_new          (cmd_min_new),
      .delay_new        (cmd_delay_new),
      .decrease_new     (cmd_decrease_new),
      .window_new       (cmd_window_new),
      .sched_new        (cmd_sched_new),
      .head_new         (cmd_head_new),
      .tail_new         (cmd_tail_new),
      .pace_new         (cmd_pace_new),
      .release_new      (cmd_release_new),
      .row_new          (cmd_row),
      .timer_new        (cmd_timer_new),
      .open_insert_valid(open_insert_valid),
      .open_insert_node (open_insert_node),
      .open_insert_tick (open_insert_tick),
      .link_busy        (rel_valid_reg[2]),
      .link_rd_data     (link_rd_data),
      .flush_credit_ok  (out_credit_ok[2] && !tmo_in_flight),
      .walk_read        (walk_read),
      .walk_data        (walk_data),
      .walk_node        (walk_node),
      .walk_conn        (walk_conn),
      .walk_length      (walk_length),
      .walk_busy        (walk_busy)
  );

  // timeout operations
  wire tmo_row_push;
  wire [BANK_WIDTH-1:0] tmo_row_bank;
  wire [ADDR_WIDTH-1:0] tmo_row_addr;
  wire [ROW_WIDTH-1:0] tmo_row;
  wire tmo_record_push;
  wire [BANK_WIDTH-1:0] tmo_bank;
  wire [ADDR_WIDTH-1:0] tmo_addr;
  wire [IDENT_WIDTH-1:0] tmo_ident_new;
  wire [MIN_WIDTH-1:0] tmo_min_new;
  wire [63:0] tmo_delay_new;
  wire [DECREASE_WIDTH-1:0] tmo_decrease_new;
  wire [87:0] tmo_window_new;
  wire [SCHED_WIDTH-1:0] tmo_sched_new;
  wire [TIMER_WIDTH-1:0] tmo_timer_new;
  wire tmo_probe_push;
  wire tmo_probe_cancel;
  wire [63:0] tmo_probe_record;
  wire tmo_schedule_push;
  wire tmo_schedule_cancel;
  wire [NODE_WIDTH+32+3-1:0] tmo_schedule_data;
  wire tmo_count_timeout;
  wire tmo_count_probe;

  lcc_store_timeout #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ),
      .MP_EN    (MP_EN)
  ) u_timeout (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done),
      .wheel_init_done  (wheel_init_done),
      .now_ns           (now_ns),
      .profile_select   (profile_select),
      .profile_buffer0  (profile_buffer0),
      .profile_buffer1  (profile_buffer1),
      .open_insert_valid(open_insert_valid),
      .open_insert_node (open_insert_node),
      .open_insert_tick (open_insert_tick),
      .op_pending       (tmo_pending),
      .op_conn          (tmo_conn),
      .op_issue         (tmo_issue),
      .record_rd_data   (record_rd_data),
      .queue_rd_data    (queue_rd_data),
      .pacing_rd_data   (pacing_rd_data),
      .path_rd_data     (path_rd_data),
      .row_push         (tmo_row_push),
      .row_bank         (tmo_row_bank),
      .row_addr         (tmo_row_addr),
      .row_new          (tmo_row),
      .record_push      (tmo_record_push),
      .record_bank      (tmo_bank),
      .record_addr      (tmo_addr),
      .ident_new        (tmo_ident_new),
      .min_new          (tmo_min_new),
      .delay_new        (tmo_delay_new),
      .decrease_new     (tmo_decrease_new),
      .window_new       (tmo_window_new),
      .sched_new        (tmo_sched_new),
      .timer_new        (tmo_timer_new),
      .probe_push       (tmo_probe_push),
      .probe_cancel     (tmo_probe_cancel),
      .probe_record     (tmo_probe_record),
      .schedule_push    (tmo_schedule_push),
      .schedule_cancel  (tmo_schedule_cancel),
      .schedule_data    (tmo_schedule_data),
      .count_timeout    (tmo_count_timeout),
      .count_probe      (tmo_count_probe),
      .path_timeouts    (path_timeout_count),
      .in_flight        (tmo_in_flight)
  );

  // stored values seen by each reader, bounded through the reader's profile
  wire [PW-1:0] enq_profile_5 = profile_of(enq_class_reg[5], enq_select_reg[5]);
  wire [PW-1:0] rel_profile_5 = profile_of(rel_class_reg[5], rel_select_reg[5]);
  wire [PW-1:0] enq_profile_8 = profile_of(enq_class_reg[8], enq_select_reg[8]);

  function automatic [63:0] delay_view;
    input [DELAY_WIDTH-1:0] delay;
    input [PW-1:0] profile;
    begin
      delay_view = {clamp_srtt(delay[0+:24], profile), delay};
    end
  endfunction

  function automatic [87:0] window_view;
    input [WINDOW_WIDTH-1:0] window;
    input [PW-1:0] profile;
    begin
      window_view = {clamp_cwnd(window[0+:22], profile), window};
    end
  endfunction

  // final values pushed by each op
  wire [1:0] fb_linked_new = sched_value[2+:2] | ({1'b0, fb_insert} << fb_incarnation_reg[9]);
  wire [1:0] enq_linked_new = sched_value[SCHED_WIDTH+2+:2] | ({1'b0, enq_insert} << enq_incarnation_reg[9]);
  wire rel_stale_9 = rel_stale_reg[9];
  wire [1:0] rel_linked_cleared = sched_value[2*SCHED_WIDTH+2+:2] &
      ~(2'b01 << rel_node_incarnation_reg[9]);
  wire [1:0] rel_linked_new = rel_linked_cleared |
      ({1'b0, rel_insert_reg[9] && !rel_stale_9} << rel_node_incarnation_reg[9]);
  wire [1:0] rel_state_new = rel_stale_9 ? sched_value[2*SCHED_WIDTH+:2] : rel_state_reg[9];
  wire enq_push_2 = enq_valid_reg[2] && enq_accept;
  wire [HEAD_WIDTH-1:0] enq_head_new = enq_pending_now == 0 ? {enq_length_reg[2], enq_node_reg[2]} : enq_head_now;
  wire rel_live_8 = rel_valid_reg[8] && !rel_stale_reg[8];
  wire [87:0] rel_window_new = {
    window_value[2*88+44+:44],
    rel_stale_reg[8] ? window_value[2*88+22+:22] : rel_inflight_out,
    window_value[2*88+:22]
  };
  wire [HEAD_WIDTH-1:0] rel_head_new = rel_pop ? rel_link_reg[8] : rel_head_reg[8];
  wire [31:0] rel_release_new = rel_grant_reg[9] ? rel_next_release_out : release_value[32+:32];

  wire rel_from_idle = window_value[2*88+22+:22] == {CWND_WIDTH{1'b0}}
      && rel_live_in[TIMER_INFLIGHT_OLD_LSB+:CWND_WIDTH] == {CWND_WIDTH{1'b0}};
  reg [TIMER_LIVE_WIDTH-1:0] rel_live_out;

  always @* begin
    rel_live_out = rel_live_in;
    if (rel_live_8 && rel_grant) begin
      rel_live_out[TIMER_CARRIED_LSB+{28'd0, rel_slot_8_reg}] = 1'b1;
      if (rel_from_idle) begin
        rel_live_out[TIMER_PROGRESS_BIT] = 1'b1;
      end
    end
  end

  wire [NUM_BANKS*IDENT_WIDTH-1:0] ident_write;
  wire [NUM_BANKS*MIN_WIDTH-1:0] min_write;
  wire [NUM_BANKS*64-1:0] delay_write;
  wire [NUM_BANKS*DECREASE_WIDTH-1:0] decrease_write;
  wire [NUM_BANKS*88-1:0] window_write;
  wire [NUM_BANKS*SCHED_WIDTH-1:0] sched_write;
  wire [NUM_BANKS*HEAD_WIDTH-1:0] head_write;
  wire [NUM_BANKS*POOL_WIDTH-1:0] tail_write;
  wire [NUM_BANKS*COUNT_WIDTH-1:0] pending_write;
  wire [NUM_BANKS*64-1:0] pace_write;
  wire [NUM_BANKS*32-1:0] release_write;
  wire [4*7-1:0] aux_write_valid;
  wire [4*7*ADDR_WIDTH-1:0] aux_write_addr;

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(IDENT_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(2 + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_2222}),
      .SEARCH_STAGES(STAGES_2222[23:0])
  ) u_ident (
      .clk(clk),
      .rst(rst),
      .push_valid({tmo_record_push, cmd_write_record, rel_valid_reg[2], enq_push_2, fb_event_2}),
      .push_bank({tmo_bank, cmd_stage_bank, rel_bank_reg[2], enq_bank_reg[2], fb_bank_reg[2]}),
      .push_addr({tmo_addr, cmd_stage_addr, rel_addr_reg[2], enq_addr_reg[2], fb_addr_reg[2]}),
      .push_data({tmo_ident_new, cmd_ident_new, rel_ident, enq_ident, ident_value[0+:IDENT_WIDTH]}),
      .search_bank({rel_bank_reg[2], enq_bank_reg[2], fb_bank_reg[2]}),
      .search_addr({rel_addr_reg[2], enq_addr_reg[2], fb_addr_reg[2]}),
      .search_stored({
        rel_rd_record[0+:IDENT_WIDTH], enq_rd_record[0+:IDENT_WIDTH], fb_rd_record[0+:IDENT_WIDTH]
      }),
      .search_data(ident_value),
      .write_valid(record_wr_valid),
      .write_addr(record_wr_addr),
      .write_data(ident_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(MIN_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(3 + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_3332}),
      .SEARCH_STAGES(STAGES_3332[23:0])
  ) u_min (
      .clk(clk),
      .rst(rst),
      .push_valid({
        tmo_record_push,
        cmd_write_record,
        rel_valid_reg[3],
        enq_valid_reg[3] && enq_accept_reg[3],
        fb_event_reg[3]
      }),
      .push_bank({tmo_bank, cmd_stage_bank, rel_bank_reg[3], enq_bank_reg[3], fb_bank_reg[3]}),
      .push_addr({tmo_addr, cmd_stage_addr, rel_addr_reg[3], enq_addr_reg[3], fb_addr_reg[3]}),
      .push_data({
        tmo_min_new,
        cmd_min_new,
        min_value[2*MIN_WIDTH+:MIN_WIDTH],
        min_value[MIN_WIDTH+:MIN_WIDTH],
        fb_min_start_out,
        fb_min_out
      }),
      .search_bank({rel_bank_reg[3], enq_bank_reg[3], fb_bank_reg[3]}),
      .search_addr({rel_addr_reg[3], enq_addr_reg[3], fb_addr_reg[3]}),
      .search_stored({
        rel_raw_record_reg[3][MIN_LSB+:MIN_WIDTH],
        enq_raw_record_reg[3][MIN_LSB+:MIN_WIDTH],
        fb_raw_record_reg[3][MIN_LSB+:MIN_WIDTH]
      }),
      .search_data(min_value),
      .write_valid(aux_write_valid[0+:4]),
      .write_addr(aux_write_addr[0+:4*ADDR_WIDTH]),
      .write_data(min_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(64),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(5 + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_5552}),
      .SEARCH_STAGES(STAGES_5552[23:0])
  ) u_delay (
      .clk(clk),
      .rst(rst),
      .push_valid({
        tmo_record_push,
        cmd_write_record,
        rel_valid_reg[5],
        enq_valid_reg[5] && enq_accept_reg[5],
        fb_event_reg[5]
      }),
      .push_bank({tmo_bank, cmd_stage_bank, rel_bank_reg[5], enq_bank_reg[5], fb_bank_reg[5]}),
      .push_addr({tmo_addr, cmd_stage_addr, rel_addr_reg[5], enq_addr_reg[5], fb_addr_reg[5]}),
      .push_data({
        tmo_delay_new,
        cmd_delay_new,
        delay_value[2*64+:64],
        delay_value[64+:64],
        fb_srtt_eff_new,
        fb_fraction_out,
        fb_srtt_raw_new
      }),
      .search_bank({rel_bank_reg[5], enq_bank_reg[5], fb_bank_reg[5]}),
      .search_addr({rel_addr_reg[5], enq_addr_reg[5], fb_addr_reg[5]}),
      .search_stored({
        delay_view(rel_raw_record_reg[5][DELAY_LSB+:DELAY_WIDTH], rel_profile_5),
        delay_view(enq_raw_record_reg[5][DELAY_LSB+:DELAY_WIDTH], enq_profile_5),
        delay_view(fb_raw_record_reg[5][DELAY_LSB+:DELAY_WIDTH], fb_profile_5)
      }),
      .search_data(delay_value),
      .write_valid(aux_write_valid[4+:4]),
      .write_addr(aux_write_addr[4*ADDR_WIDTH+:4*ADDR_WIDTH]),
      .write_data(delay_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(DECREASE_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(7 + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_7772}),
      .SEARCH_STAGES(STAGES_7772[23:0])
  ) u_decrease (
      .clk(clk),
      .rst(rst),
      .push_valid({
        tmo_record_push,
        cmd_write_record,
        rel_valid_reg[7],
        enq_valid_reg[7] && enq_accept_reg[7],
        fb_event_reg[7]
      }),
      .push_bank({tmo_bank, cmd_stage_bank, rel_bank_reg[7], enq_bank_reg[7], fb_bank_reg[7]}),
      .push_addr({tmo_addr, cmd_stage_addr, rel_addr_reg[7], enq_addr_reg[7], fb_addr_reg[7]}),
      .push_data({
        tmo_decrease_new,
        cmd_decrease_new,
        decrease_value[2*DECREASE_WIDTH+:DECREASE_WIDTH],
        decrease_value[DECREASE_WIDTH+:DECREASE_WIDTH],
        fb_last_decrease_out
      }),
      .search_bank({rel_bank_reg[7], enq_bank_reg[7], fb_bank_reg[7]}),
      .search_addr({rel_addr_reg[7], enq_addr_reg[7], fb_addr_reg[7]}),
      .search_stored({
        rel_raw_record_reg[7][DECREASE_LSB+:DECREASE_WIDTH],
        enq_raw_record_reg[7][DECREASE_LSB+:DECREASE_WIDTH],
        fb_raw_record_reg[7][DECREASE_LSB+:DECREASE_WIDTH]
      }),
      .search_data(decrease_value),
      .write_valid(aux_write_valid[8+:4]),
      .write_addr(aux_write_addr[8*ADDR_WIDTH+:4*ADDR_WIDTH]),
      .write_data(decrease_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(88),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(8 + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_8882}),
      .SEARCH_STAGES(STAGES_8882[23:0])
  ) u_window (
      .clk(clk),
      .rst(rst),
      .push_valid({
        tmo_record_push,
        cmd_write_record,
        rel_valid_reg[8],
        enq_valid_reg[8] && enq_accept_reg[8],
        fb_event_reg[8]
      }),
      .push_bank({tmo_bank, cmd_stage_bank, rel_bank_reg[8], enq_bank_reg[8], fb_bank_reg[8]}),
      .push_addr({tmo_addr, cmd_stage_addr, rel_addr_reg[8], enq_addr_reg[8], fb_addr_reg[8]}),
      .push_data({
        tmo_window_new,
        cmd_window_new,
        rel_window_new,
        window_value[88+:88],
        fb_cwnd_out,
        fb_ai_out,
        fb_bucket_new_out,
        fb_cwnd_out
      }),
      .search_bank({rel_bank_reg[8], enq_bank_reg[8], fb_bank_reg[8]}),
      .search_addr({rel_addr_reg[8], enq_addr_reg[8], fb_addr_reg[8]}),
      .search_stored({
        window_view(rel_raw_record_reg[8][WINDOW_LSB+:WINDOW_WIDTH], rel_profile_8),
        window_view(enq_raw_record_reg[8][WINDOW_LSB+:WINDOW_WIDTH], enq_profile_8),
        window_view(fb_raw_record_reg[8][WINDOW_LSB+:WINDOW_WIDTH], fb_profile_8)
      }),
      .search_data(window_value),
      .write_valid(aux_write_valid[12+:4]),
      .write_addr(aux_write_addr[12*ADDR_WIDTH+:4*ADDR_WIDTH]),
      .write_data(window_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(SCHED_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(9 + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_9992}),
      .SEARCH_STAGES(STAGES_9992[23:0])
  ) u_sched_state (
      .clk(clk),
      .rst(rst),
      .push_valid({
        tmo_record_push,
        cmd_write_record,
        rel_valid_reg[9],
        enq_valid_reg[9] && enq_accept_reg[9],
        fb_event_reg[9]
      }),
      .push_bank({tmo_bank, cmd_stage_bank, rel_bank_reg[9], enq_bank_reg[9], fb_bank_reg[9]}),
      .push_addr({tmo_addr, cmd_stage_addr, rel_addr_reg[9], enq_addr_reg[9], fb_addr_reg[9]}),
      .push_data({
        tmo_sched_new,
        cmd_sched_new,
        rel_linked_new,
        rel_state_new,
        enq_linked_new,
        enq_state_out,
        fb_linked_new,
        fb_state_out
      }),
      .search_bank({rel_bank_reg[9], enq_bank_reg[9], fb_bank_reg[9]}),
      .search_addr({rel_addr_reg[9], enq_addr_reg[9], fb_addr_reg[9]}),
      .search_stored({
        rel_raw_record_reg[9][SCHED_LSB+:SCHED_WIDTH],
        enq_raw_record_reg[9][SCHED_LSB+:SCHED_WIDTH],
        fb_raw_record_reg[9][SCHED_LSB+:SCHED_WIDTH]
      }),
      .search_data(sched_value),
      .write_valid(aux_write_valid[16+:4]),
      .write_addr(aux_write_addr[16*ADDR_WIDTH+:4*ADDR_WIDTH]),
      .write_data(sched_write)
  );
  wire [NUM_BANKS*TIMER_LIVE_WIDTH-1:0] timer_live_write;
  wire [NUM_BANKS*TIMER_FIXED_WIDTH-1:0] timer_fixed_write;
  wire [2*NUM_BANKS-1:0] timer_aux_write_valid;
  wire [2*NUM_BANKS*ADDR_WIDTH-1:0] timer_aux_write_addr;

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(TIMER_LIVE_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(APPLY_STAGE + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_8882}),
      .SEARCH_STAGES(STAGES_8882[23:0])
  ) u_timer_live (
      .clk(clk),
      .rst(rst),
      .push_valid({
        tmo_record_push,
        cmd_write_record,
        rel_valid_reg[8],
        enq_valid_reg[8] && enq_accept_reg[8],
        fb_event_reg[8]
      }),
      .push_bank({tmo_bank, cmd_stage_bank, rel_bank_reg[8], enq_bank_reg[8], fb_bank_reg[8]}),
      .push_addr({tmo_addr, cmd_stage_addr, rel_addr_reg[8], enq_addr_reg[8], fb_addr_reg[8]}),
      .push_data({
        tmo_timer_new[0+:TIMER_LIVE_WIDTH],
        cmd_timer_new[0+:TIMER_LIVE_WIDTH],
        rel_live_out,
        timer_live_value[TIMER_LIVE_WIDTH+:TIMER_LIVE_WIDTH],
        fb_live_out
      }),
      .search_bank({rel_bank_reg[8], enq_bank_reg[8], fb_bank_reg[8]}),
      .search_addr({rel_addr_reg[8], enq_addr_reg[8], fb_addr_reg[8]}),
      .search_stored({
        rel_raw_record_reg[8][TIMER_LIVE_LSB+:TIMER_LIVE_WIDTH],
        enq_raw_record_reg[8][TIMER_LIVE_LSB+:TIMER_LIVE_WIDTH],
        fb_raw_record_reg[8][TIMER_LIVE_LSB+:TIMER_LIVE_WIDTH]
      }),
      .search_data(timer_live_value),
      .write_valid(timer_aux_write_valid[0+:NUM_BANKS]),
      .write_addr(timer_aux_write_addr[0+:NUM_BANKS*ADDR_WIDTH]),
      .write_data(timer_live_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(TIMER_FIXED_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(FB_FIXED_STAGE + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_2222[31:8], FB_FIXED_STAGE[7:0]}),
      .SEARCH_STAGES({STAGES_2222[23:8], FB_FIXED_STAGE[7:0]})
  ) u_timer_fixed (
      .clk(clk),
      .rst(rst),
      .push_valid({
        tmo_record_push,
        cmd_write_record,
        rel_valid_reg[2],
        enq_push_2,
        fb_event_reg[FB_FIXED_STAGE]
      }),
      .push_bank({
        tmo_bank, cmd_stage_bank, rel_bank_reg[2], enq_bank_reg[2], fb_bank_reg[FB_FIXED_STAGE]
      }),
      .push_addr({
        tmo_addr, cmd_stage_addr, rel_addr_reg[2], enq_addr_reg[2], fb_addr_reg[FB_FIXED_STAGE]
      }),
      .push_data({
        tmo_timer_new[TIMER_LIVE_WIDTH+:TIMER_FIXED_WIDTH],
        cmd_timer_new[TIMER_LIVE_WIDTH+:TIMER_FIXED_WIDTH],
        timer_fixed_value
      }),
      .search_bank({rel_bank_reg[2], enq_bank_reg[2], fb_bank_reg[FB_FIXED_STAGE]}),
      .search_addr({rel_addr_reg[2], enq_addr_reg[2], fb_addr_reg[FB_FIXED_STAGE]}),
      .search_stored({
        rel_rd_record[TIMER_FIXED_LSB+:TIMER_FIXED_WIDTH],
        enq_rd_record[TIMER_FIXED_LSB+:TIMER_FIXED_WIDTH],
        fb_raw_record_reg[FB_FIXED_STAGE][TIMER_FIXED_LSB+:TIMER_FIXED_WIDTH]
      }),
      .search_data(timer_fixed_value),
      .write_valid(timer_aux_write_valid[NUM_BANKS+:NUM_BANKS]),
      .write_addr(timer_aux_write_addr[NUM_BANKS*ADDR_WIDTH+:NUM_BANKS*ADDR_WIDTH]),
      .write_data(timer_fixed_write)
  );


  // queue groups, ports ENQ, REL, CMD
  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(HEAD_WIDTH),
      .WRITE_STAGE(QUEUE_WRITE_STAGE),
      .LAST_STAGE(9 + QUEUE_WRITE_STAGE),
      .NUM_PUSH(3),
      .NUM_SEARCH(3),
      .PUSH_STAGES({8'd2, 8'd8, 8'd2}),
      .SEARCH_STAGES({8'd9, 8'd2, 8'd2})
  ) u_head (
      .clk(clk),
      .rst(rst),
      .push_valid({cmd_write_queue, rel_live_8, enq_push_2}),
      .push_bank({cmd_stage_bank, rel_bank_reg[8], enq_bank_reg[2]}),
      .push_addr({cmd_stage_addr, rel_addr_reg[8], enq_addr_reg[2]}),
      .push_data({cmd_head_new, rel_head_new, enq_head_new}),
      .search_bank({fb_bank_reg[9], rel_bank_reg[2], enq_bank_reg[2]}),
      .search_addr({fb_addr_reg[9], rel_addr_reg[2], enq_addr_reg[2]}),
      .search_stored({
        fb_raw_queue_reg[9][0+:HEAD_WIDTH], rel_rd_queue[0+:HEAD_WIDTH], enq_rd_queue[0+:HEAD_WIDTH]
      }),
      .search_data(head_value),
      .write_valid(queue_wr_valid),
      .write_addr(queue_wr_addr),
      .write_data(head_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(POOL_WIDTH),
      .WRITE_STAGE(QUEUE_WRITE_STAGE),
      .LAST_STAGE(8 + QUEUE_WRITE_STAGE),
      .NUM_PUSH(3),
      .NUM_SEARCH(2),
      .PUSH_STAGES({8'd2, 8'd8, 8'd2}),
      .SEARCH_STAGES({8'd8, 8'd2})
  ) u_tail (
      .clk(clk),
      .rst(rst),
      .push_valid({cmd_write_queue, rel_live_8, enq_push_2}),
      .push_bank({cmd_stage_bank, rel_bank_reg[8], enq_bank_reg[2]}),
      .push_addr({cmd_stage_addr, rel_addr_reg[8], enq_addr_reg[2]}),
      .push_data({cmd_tail_new, tail_value[POOL_WIDTH+:POOL_WIDTH], enq_node_reg[2]}),
      .search_bank({rel_bank_reg[8], enq_bank_reg[2]}),
      .search_addr({rel_addr_reg[8], enq_addr_reg[2]}),
      .search_stored({
        rel_raw_queue_reg[8][HEAD_WIDTH+:POOL_WIDTH], enq_rd_queue[HEAD_WIDTH+:POOL_WIDTH]
      }),
      .search_data(tail_value),
      .write_valid(aux_write_valid[20+:4]),
      .write_addr(aux_write_addr[20*ADDR_WIDTH+:4*ADDR_WIDTH]),
      .write_data(tail_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(COUNT_WIDTH),
      .WRITE_STAGE(QUEUE_WRITE_STAGE),
      .LAST_STAGE(9 + QUEUE_WRITE_STAGE),
      .NUM_PUSH(3),
      .NUM_SEARCH(3),
      .PUSH_STAGES({8'd2, 8'd8, 8'd2}),
      .SEARCH_STAGES({8'd9, 8'd8, 8'd2})
  ) u_pending (
      .clk(clk),
      .rst(rst),
      .push_valid({cmd_write_queue, rel_live_8, enq_push_2}),
      .push_bank({cmd_stage_bank, rel_bank_reg[8], enq_bank_reg[2]}),
      .push_addr({cmd_stage_addr, rel_addr_reg[8], enq_addr_reg[2]}),
      .push_data({{COUNT_WIDTH{1'b0}}, rel_pending_out, enq_pending_now + 1'b1}),
      .search_bank({fb_bank_reg[9], rel_bank_reg[8], enq_bank_reg[2]}),
      .search_addr({fb_addr_reg[9], rel_addr_reg[8], enq_addr_reg[2]}),
      .search_stored({
        fb_raw_queue_reg[9][HEAD_WIDTH+POOL_WIDTH+:COUNT_WIDTH],
        rel_raw_queue_reg[8][HEAD_WIDTH+POOL_WIDTH+:COUNT_WIDTH],
        enq_rd_queue[HEAD_WIDTH+POOL_WIDTH+:COUNT_WIDTH]
      }),
      .search_data(pending_value),
      .write_valid(aux_write_valid[24+:4]),
      .write_addr(aux_write_addr[24*ADDR_WIDTH+:4*ADDR_WIDTH]),
      .write_data(pending_write)
  );

  // pacing groups, ports FB, REL, CMD
  wire [3:0] pacing_aux_valid;
  wire [4*ADDR_WIDTH-1:0] pacing_aux_addr;

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(64),
      .WRITE_STAGE(PACING_WRITE_STAGE),
      .LAST_STAGE(REL_PACE_STAGE + PACING_WRITE_STAGE),
      .NUM_PUSH(3),
      .NUM_SEARCH(1),
      .PUSH_STAGES({8'd2, 8'd3, FB_PACE_STAGE[7:0]}),
      .SEARCH_STAGES(8'd3)
  ) u_pace_value (
      .clk(clk),
      .rst(rst),
      .push_valid({cmd_write_pacing, rel_valid_reg[3] && !rel_stale_reg[3], fb_pace_valid}),
      .push_bank({cmd_stage_bank, rel_bank_reg[3], fb_bank_reg[FB_PACE_STAGE]}),
      .push_addr({cmd_stage_addr, rel_addr_reg[3], fb_addr_reg[FB_PACE_STAGE]}),
      .push_data({cmd_pace_new, pace_value, fb_pace, fb_pace}),
      .search_bank(rel_bank_reg[3]),
      .search_addr(rel_addr_reg[3]),
      .search_stored({
        clamp_pace(rel_raw_pacing_reg[3][0+:32], rel_profile_3), rel_raw_pacing_reg[3][0+:32]
      }),
      .search_data(pace_value),
      .write_valid(pacing_wr_valid),
      .write_addr(pacing_wr_addr),
      .write_data(pace_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(32),
      .WRITE_STAGE(PACING_WRITE_STAGE),
      .LAST_STAGE(SCHED_STAGE + PACING_WRITE_STAGE),
      .NUM_PUSH(3),
      .NUM_SEARCH(3),
      .PUSH_STAGES({8'd2, 8'd9, 8'd9}),
      .SEARCH_STAGES({8'd9, 8'd9, 8'd9})
  ) u_release (
      .clk(clk),
      .rst(rst),
      .push_valid({cmd_write_pacing, rel_valid_reg[9] && !rel_stale_9, fb_event_reg[9]}),
      .push_bank({cmd_stage_bank, rel_bank_reg[9], fb_bank_reg[9]}),
      .push_addr({cmd_stage_addr, rel_addr_reg[9], fb_addr_reg[9]}),
      .push_data({cmd_release_new, rel_release_new, release_value[0+:32]}),
      .search_bank({enq_bank_reg[9], rel_bank_reg[9], fb_bank_reg[9]}),
      .search_addr({enq_addr_reg[9], rel_addr_reg[9], fb_addr_reg[9]}),
      .search_stored({
        enq_raw_pacing_reg[9][32+:32], rel_raw_pacing_reg[9][32+:32], fb_raw_pacing_reg[9][32+:32]
      }),
      .search_data(release_value),
      .write_valid(pacing_aux_valid),
      .write_addr(pacing_aux_addr),
      .write_data(release_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(ROW_WIDTH),
      .WRITE_STAGE(PATH_WRITE_STAGE),
      .LAST_STAGE(4 + PATH_WRITE_STAGE),
      .NUM_PUSH(3),
      .NUM_SEARCH(2),
      .PUSH_STAGES({TIMEOUT_ROW_STAGE[7:0], 8'd2, 8'd4}),
      .SEARCH_STAGES({8'd4, 8'd4})
  ) u_path_row (
      .clk(clk),
      .rst(rst),
      .push_valid({tmo_row_push, cmd_write_row, fb_event_reg[4]}),
      .push_bank({tmo_row_bank, cmd_stage_bank, fb_bank_reg[4]}),
      .push_addr({tmo_row_addr, cmd_stage_addr, fb_addr_reg[4]}),
      .push_data({tmo_row, cmd_row, fb_row_out}),
      .search_bank({rel_bank_reg[4], fb_bank_reg[4]}),
      .search_addr({rel_addr_reg[4], fb_addr_reg[4]}),
      .search_stored({rel_raw_path_reg[4], fb_raw_path_reg[4]}),
      .search_data(path_value),
      .write_valid(path_wr_valid),
      .write_addr(path_wr_addr),
      .write_data(path_wr_data)
  );

  // array write data
  genvar g;
  generate
    for (g = 0; g < NUM_BANKS; g = g + 1) begin : g_gather
      assign record_wr_data[g*RECORD_WIDTH+:RECORD_WIDTH] = {
        timer_fixed_write[g*TIMER_FIXED_WIDTH+:TIMER_FIXED_WIDTH],
        timer_live_write[g*TIMER_LIVE_WIDTH+:TIMER_LIVE_WIDTH],
        sched_write[g*SCHED_WIDTH+:SCHED_WIDTH],
        window_write[g*88+:WINDOW_WIDTH],
        decrease_write[g*DECREASE_WIDTH+:DECREASE_WIDTH],
        delay_write[g*64+:DELAY_WIDTH],
        min_write[g*MIN_WIDTH+:MIN_WIDTH],
        ident_write[g*IDENT_WIDTH+:IDENT_WIDTH]
      };
      assign queue_wr_data[g*QUEUE_WIDTH+:QUEUE_WIDTH] = {
        pending_write[g*COUNT_WIDTH+:COUNT_WIDTH],
        tail_write[g*POOL_WIDTH+:POOL_WIDTH],
        head_write[g*HEAD_WIDTH+:HEAD_WIDTH]
      };
      assign pacing_wr_data[g*PACING_WIDTH+:PACING_WIDTH] = {
        release_write[g*32+:32], pace_write[g*64+:32]
      };
    end
  endgenerate

  // pipeline registers
  always @(posedge clk) begin : l_pipeline
    integer s;
    for (s = LAST_STAGE; s >= 2; s = s - 1) begin
      fb_valid_reg[s]             <= fb_valid_reg[s-1];
      fb_bank_reg[s]              <= fb_bank_reg[s-1];
      fb_addr_reg[s]              <= fb_addr_reg[s-1];
      fb_record_reg[s]            <= fb_record_reg[s-1];
      fb_time_reg[s]              <= fb_time_reg[s-1];
      fb_select_reg[s]            <= fb_select_reg[s-1];
      fb_sequence_reg[s]          <= fb_sequence_reg[s-1];
      enq_valid_reg[s]            <= enq_valid_reg[s-1];
      enq_bank_reg[s]             <= enq_bank_reg[s-1];
      enq_addr_reg[s]             <= enq_addr_reg[s-1];
      enq_length_reg[s]           <= enq_length_reg[s-1];
      enq_class_reg[s]            <= enq_class_reg[s-1];
      enq_node_reg[s]             <= enq_node_reg[s-1];
      enq_time_reg[s]             <= enq_time_reg[s-1];
      enq_select_reg[s]           <= enq_select_reg[s-1];
      rel_valid_reg[s]            <= rel_valid_reg[s-1];
      rel_bank_reg[s]             <= rel_bank_reg[s-1];
      rel_addr_reg[s]             <= rel_addr_reg[s-1];
      rel_node_incarnation_reg[s] <= rel_node_incarnation_reg[s-1];
      rel_time_reg[s]             <= rel_time_reg[s-1];
      rel_select_reg[s]           <= rel_select_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 3; s = s - 1) begin
      fb_ok_reg[s]           <= fb_ok_reg[s-1];
      fb_sample_valid_reg[s] <= fb_sample_valid_reg[s-1];
      fb_sample_reg[s]       <= fb_sample_reg[s-1];
      fb_ecn_valid_reg[s]    <= fb_ecn_valid_reg[s-1];
      fb_ecn_sample_reg[s]   <= fb_ecn_sample_reg[s-1];
      fb_marked_reg[s]       <= fb_marked_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 4; s = s - 1) begin
      fb_event_reg[s]        <= fb_event_reg[s-1];
      fb_class_reg[s]        <= fb_class_reg[s-1];
      fb_incarnation_reg[s]  <= fb_incarnation_reg[s-1];
      fb_raw_record_reg[s]   <= fb_raw_record_reg[s-1];
      fb_raw_queue_reg[s]    <= fb_raw_queue_reg[s-1];
      fb_raw_pacing_reg[s]   <= fb_raw_pacing_reg[s-1];
      fb_raw_path_reg[s]     <= fb_raw_path_reg[s-1];
      enq_accept_reg[s]      <= enq_accept_reg[s-1];
      enq_reason_reg[s]      <= enq_reason_reg[s-1];
      enq_incarnation_reg[s] <= enq_incarnation_reg[s-1];
      enq_was_empty_reg[s]   <= enq_was_empty_reg[s-1];
      enq_raw_record_reg[s]  <= enq_raw_record_reg[s-1];
      enq_raw_pacing_reg[s]  <= enq_raw_pacing_reg[s-1];
      rel_stale_reg[s]       <= rel_stale_reg[s-1];
      rel_class_reg[s]       <= rel_class_reg[s-1];
      rel_head_reg[s]        <= rel_head_reg[s-1];
      rel_raw_record_reg[s]  <= rel_raw_record_reg[s-1];
      rel_raw_queue_reg[s]   <= rel_raw_queue_reg[s-1];
      rel_raw_pacing_reg[s]  <= rel_raw_pacing_reg[s-1];
      rel_raw_path_reg[s]    <= rel_raw_path_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 5; s = s - 1) begin
      fb_min_reg[s]  <= fb_min_reg[s-1];
      fb_pass_reg[s] <= fb_pass_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 6; s = s - 1) begin
      fb_srtt_valid_reg[s] <= fb_srtt_valid_reg[s-1];
      rel_link_reg[s]      <= rel_link_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 7; s = s - 1) begin
      fb_excess_reg[s]   <= fb_excess_reg[s-1];
      fb_below_reg[s]    <= fb_below_reg[s-1];
      fb_srtt_pre_reg[s] <= fb_srtt_pre_reg[s-1];
      fb_ecn_pre_reg[s]  <= fb_ecn_pre_reg[s-1];
      fb_srtt_new_reg[s] <= fb_srtt_new_reg[s-1];
      rel_product_reg[s] <= rel_product_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 8; s = s - 1) begin
      fb_term_delay_reg[s] <= fb_term_delay_reg[s-1];
      fb_term_ecn_reg[s]   <= fb_term_ecn_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 9; s = s - 1) begin
      fb_decrease_reg[s] <= fb_decrease_reg[s-1];
      fb_increase_reg[s] <= fb_increase_reg[s-1];
      fb_factor_reg[s]   <= fb_factor_reg[s-1];
      rel_entropy_reg[s] <= rel_entropy_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 10; s = s - 1) begin
      fb_cwnd_new_reg[s]     <= fb_cwnd_new_reg[s-1];
      fb_inflight_new_reg[s] <= fb_inflight_new_reg[s-1];
      enq_cwnd_eff_reg[s]    <= enq_cwnd_eff_reg[s-1];
      enq_inflight_reg[s]    <= enq_inflight_reg[s-1];
      rel_grant_reg[s]       <= rel_grant_reg[s-1];
      rel_reject_reg[s]      <= rel_reject_reg[s-1];
      rel_pop_reg[s]         <= rel_pop_reg[s-1];
      rel_insert_reg[s]      <= rel_insert_reg[s-1];
      rel_state_reg[s]       <= rel_state_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 11; s = s - 1) begin
      fb_insert_reg[s]        <= fb_insert_reg[s-1];
      fb_next_release_reg[s]  <= fb_next_release_reg[s-1];
      enq_insert_reg[s]       <= enq_insert_reg[s-1];
      enq_next_release_reg[s] <= enq_next_release_reg[s-1];
      rel_release_reg[s]      <= rel_release_reg[s-1];
      rel_next_release_reg[s] <= rel_next_release_reg[s-1];
    end

    // stage 1
    fb_valid_reg[1]             <= fb_issue;
    fb_bank_reg[1]              <= fb_issue_bank;
    fb_addr_reg[1]              <= fb_issue_data[BANK_WIDTH+:ADDR_WIDTH];
    fb_record_reg[1]            <= fb_issue_data[127:0];
    fb_time_reg[1]              <= fb_issue_data[159:128];
    fb_select_reg[1]            <= profile_select;
    fb_sequence_reg[1]          <= fb_issue_sequence;
    enq_valid_reg[1]            <= enq_issue;
    enq_bank_reg[1]             <= enq_issue_bank;
    enq_addr_reg[1]             <= enq_issue_entry[0+:ADDR_WIDTH];
    enq_length_reg[1]           <= enq_issue_entry[ADDR_WIDTH+:LENGTH_WIDTH];
    enq_class_reg[1]            <= enq_issue_entry[ADDR_WIDTH+LENGTH_WIDTH+:CLASS_WIDTH];
    enq_node_reg[1]             <= enq_issue_entry[ADDR_WIDTH+LENGTH_WIDTH+CLASS_WIDTH+:POOL_WIDTH];
    enq_time_reg[1]             <= now_ns[31:0];
    enq_select_reg[1]           <= profile_select;
    rel_valid_reg[1]            <= rel_issue;
    rel_bank_reg[1]             <= rel_issue_bank;
    rel_addr_reg[1]             <= rel_issue_node[BANK_WIDTH+:ADDR_WIDTH];
    rel_node_incarnation_reg[1] <= rel_issue_node[CONN_BITS];
    rel_time_reg[1]             <= now_ns[31:0];
    rel_select_reg[1]           <= profile_select;

    // FB stage 1 results
    fb_ok_reg[2]                <= !fb_event_drop;
    fb_sample_valid_reg[2]      <= fb_sample_valid;
    fb_sample_reg[2]            <= fb_sample;
    fb_ecn_valid_reg[2]         <= fb_ecn_sample_valid;
    fb_ecn_sample_reg[2]        <= fb_ecn_sample;
    fb_marked_reg[2]            <= fb_marked;

    // stage 2 results
    fb_event_reg[3]             <= fb_event_2;
    fb_class_reg[3]             <= ident_value[9+:3];
    fb_incarnation_reg[3]       <= ident_value[12];
    fb_raw_record_reg[3]        <= fb_rd_record;
    fb_raw_queue_reg[3]         <= fb_rd_queue;
    fb_raw_pacing_reg[3]        <= fb_rd_pacing;
    fb_raw_path_reg[3]          <= fb_rd_path;
    enq_accept_reg[3]           <= enq_accept;
    enq_reason_reg[3]           <= enq_reason;
    enq_incarnation_reg[3]      <= enq_ident[12];
    enq_was_empty_reg[3]        <= enq_pending_now == 0;
    enq_raw_record_reg[3]       <= enq_rd_record;
    enq_raw_pacing_reg[3]       <= enq_rd_pacing;
    rel_stale_reg[3]            <= rel_stale_2;
    rel_class_reg[3]            <= rel_ident[9+:3];
    rel_head_reg[3]             <= rel_head_now;
    rel_raw_record_reg[3]       <= rel_rd_record;
    rel_raw_queue_reg[3]        <= rel_rd_queue;
    rel_raw_pacing_reg[3]       <= rel_rd_pacing;
    rel_raw_path_reg[3]         <= rel_rd_path;

    fb_min_reg[4]               <= fb_min_out;
    fb_pass_reg[4]              <= fb_sample_pass;
    fb_srtt_valid_reg[5]        <= fb_srtt_sample_valid;
    rel_link_reg[5]             <= link_rd_data;
    fb_excess_reg[6]            <= fb_excess;
    fb_below_reg[6]             <= fb_below_target;
    fb_srtt_pre_reg[6]          <= fb_srtt_pre;
    fb_ecn_pre_reg[6]           <= delay_value[24+:16];
    fb_srtt_new_reg[6]          <= fb_srtt_eff_new;
    rel_product_reg[6]          <= rel_product;
    fb_term_delay_reg[7]        <= fb_term_delay;
    fb_term_ecn_reg[7]          <= fb_term_ecn;
    fb_decrease_reg[8]          <= fb_decrease;
    fb_increase_reg[8]          <= fb_increase_allowed;
    fb_factor_reg[8]            <= fb_factor;
    rel_entropy_reg[8]          <= rel_select_entropy;
    fb_cwnd_new_reg[9]          <= fb_cwnd_out;
    fb_inflight_new_reg[9]      <= fb_bucket_new_out;
    enq_cwnd_eff_reg[9]         <= window_value[88+66+:22];
    enq_inflight_reg[9]         <= window_value[88+22+:22];
    rel_grant_reg[9]            <= rel_live_8 && rel_grant;
    rel_reject_reg[9]           <= rel_live_8 && rel_reject_window;
    rel_pop_reg[9]              <= rel_live_8 && rel_pop;
    rel_insert_reg[9]           <= rel_live_8 && rel_insert;
    rel_state_reg[9]            <= rel_state_out;
    fb_insert_reg[10]           <= fb_event_reg[9] && fb_insert;
    fb_next_release_reg[10]     <= release_value[0+:32];
    enq_insert_reg[10]          <= enq_accept_reg[9] && enq_insert;
    enq_next_release_reg[10]    <= release_value[64+:32];
    rel_release_reg[10]         <= rel_release_time;
    rel_next_release_reg[10]    <= rel_release_new;

    if (rst) begin
      for (s = 1; s <= LAST_STAGE; s = s + 1) begin
        fb_valid_reg[s]  <= 1'b0;
        enq_valid_reg[s] <= 1'b0;
        rel_valid_reg[s] <= 1'b0;
      end
      for (s = 3; s <= LAST_STAGE; s = s + 1) begin
        fb_event_reg[s] <= 1'b0;
      end
    end
  end

  // records
  function automatic [63:0] grant_record;
    input [1:0] kind;
    input [CONN_BITS-1:0] conn;
    input [15:0] entropy;
    input [13:0] length;
    input [18:0] release_field;
    begin
      grant_record = {release_field, length, entropy, {(13 - CONN_BITS) {1'b0}}, conn, kind};
    end
  endfunction

  wire enq_at_record = enq_valid_reg[ENQ_RECORD_STAGE];
  wire enq_reject = enq_at_record && !enq_accept_reg[ENQ_RECORD_STAGE];
  wire [CONN_BITS-1:0] enq_record_conn = {
    enq_addr_reg[ENQ_RECORD_STAGE], enq_bank_reg[ENQ_RECORD_STAGE]
  };
  wire rel_at_record = rel_valid_reg[INSERT_STAGE];
  wire rel_record = rel_at_record && (rel_grant_reg[INSERT_STAGE] || rel_reject_reg[INSERT_STAGE]);
  wire [CONN_BITS-1:0] rel_record_conn = {rel_addr_reg[INSERT_STAGE], rel_bank_reg[INSERT_STAGE]};
  wire [LENGTH_WIDTH-1:0] rel_record_length = rel_head_reg[INSERT_STAGE][POOL_WIDTH+:LENGTH_WIDTH];

  // Close rejects and probes share source 3. A timeout operation issues only
  // while no flush runs, and the flush reads no link while a timeout
  // operation is in flight, so they never reserve or push together.
  assign out_reserve = {walk_read || tmo_issue, rel_issue, enq_issue};
  assign out_cancel = {
    tmo_probe_cancel, rel_at_record && !rel_record, enq_at_record && !enq_reject
  };
  assign out_push = {walk_data || tmo_probe_push, rel_record, enq_reject};
  assign out_push_data = {
    tmo_probe_push ? tmo_probe_record : grant_record(
        KIND_REJECT, walk_conn, {8'd0, REJECT_CLOSED}, walk_length, 19'd0
    ),
    rel_grant_reg[INSERT_STAGE] ? grant_record(
        KIND_GRANT,
        rel_record_conn,
        rel_entropy_reg[INSERT_STAGE],
        rel_record_length,
        rel_release_reg[INSERT_STAGE][18:0]
    ) : grant_record(
        KIND_REJECT, rel_record_conn, {8'd0, REJECT_WINDOW}, rel_record_length, 19'd0
    ),
    grant_record(
        KIND_REJECT,
        enq_record_conn,
        {
          8'd0, enq_reason_reg[ENQ_RECORD_STAGE]
        },
        enq_length_reg[ENQ_RECORD_STAGE],
        19'd0
    )
  };

  // pool nodes returned
  assign free_valid = {walk_data, enq_reject, rel_at_record && rel_pop_reg[INSERT_STAGE]};
  assign free_node = {
    walk_node, enq_node_reg[ENQ_RECORD_STAGE], rel_head_reg[INSERT_STAGE][0+:POOL_WIDTH]
  };

  // stateless drop flags
  reg fb_drop_range_reg;
  reg fb_drop_type_reg;
  reg fb_drop_trim_reg;
  reg fb_ts_future_reg;
  reg fb_ts_old_reg;

  always @(posedge clk) begin
    fb_drop_range_reg <= fb_drop_range;
    fb_drop_type_reg  <= fb_drop_type;
    fb_drop_trim_reg  <= fb_drop_trim;
    fb_ts_future_reg  <= fb_ts_future;
    fb_ts_old_reg     <= fb_ts_old;
  end

  // error counters
  reg [NUM_COUNTERS-1:0] count_reg;

  always @* begin
    count_reg = {NUM_COUNTERS{1'b0}};
    if (enq_reject) begin
      count_reg[COUNT_TX_INACTIVE] = enq_reason_reg[ENQ_RECORD_STAGE] == REJECT_INACTIVE;
      count_reg[COUNT_TX_CLASS]    = enq_reason_reg[ENQ_RECORD_STAGE] == REJECT_CLASS;
      count_reg[COUNT_TX_OVERSIZE] = enq_reason_reg[ENQ_RECORD_STAGE] == REJECT_OVERSIZE;
      count_reg[COUNT_TX_PENDING]  = enq_reason_reg[ENQ_RECORD_STAGE] == REJECT_PENDING;
    end
    count_reg[COUNT_TX_WINDOW] = rel_at_record && rel_reject_reg[INSERT_STAGE];
    count_reg[COUNT_TX_CLOSED] = walk_data;
    count_reg[COUNT_STALE_NODE] = rel_at_record && rel_stale_reg[INSERT_STAGE];
    count_reg[COUNT_FB_RANGE] = fb_valid_reg[2] && fb_drop_range_reg;
    count_reg[COUNT_FB_TYPE] = fb_valid_reg[2] && fb_drop_type_reg;
    count_reg[COUNT_FB_TRIM_DISABLED] = fb_valid_reg[2] && fb_drop_trim_reg;
    count_reg[COUNT_FB_TS_FUTURE] = fb_valid_reg[2] && fb_ts_future_reg;
    count_reg[COUNT_FB_TS_OLD] = fb_valid_reg[2] && fb_ts_old_reg;
    count_reg[COUNT_FB_INACTIVE] = fb_valid_reg[2] && fb_drop_inactive;
    count_reg[COUNT_FB_GENERATION] = fb_valid_reg[2] && fb_drop_generation;
    count_reg[COUNT_FB_PATH] = fb_valid_reg[2] && fb_drop_path;
    count_reg[COUNT_RTT_FLOOR] = fb_valid_reg[3] && fb_floor_reject;
    count_reg[COUNT_RTT_OUTLIER] = fb_valid_reg[4] && fb_outlier;
    count_reg[COUNT_FB_ACKED_CLAMP] = fb_valid_reg[8] && fb_event_reg[8] && fb_acked_clamp &&
        !fb_written_off;
    count_reg[COUNT_FB_WRITTEN_OFF] = fb_valid_reg[8] && fb_event_reg[8] && fb_written_off;
    count_reg[COUNT_TIMEOUT] = tmo_count_timeout;
    count_reg[COUNT_PROBE] = tmo_count_probe;
    count_reg[COUNT_SCRUB_RAISED] = scrub_count_raised;
  end

  assign count_increment = count_reg;
  assign fb_window_valid = fb_valid_reg[APPLY_STAGE];
  assign fb_window_sequence = fb_sequence_reg[APPLY_STAGE];

  // wheel insert merge
  localparam INSERT_ENTRY_WIDTH = NODE_WIDTH + 32 + 3;
  wire [3:0] insert_push = {
    tmo_schedule_push,
    rel_at_record && rel_insert_reg[INSERT_STAGE],
    enq_valid_reg[INSERT_STAGE] && enq_insert_reg[INSERT_STAGE],
    fb_valid_reg[INSERT_STAGE] && fb_insert_reg[INSERT_STAGE]
  };
  wire [3:0] insert_cancel = {
    tmo_schedule_cancel,
    rel_at_record && !rel_insert_reg[INSERT_STAGE],
    enq_valid_reg[INSERT_STAGE] && !enq_insert_reg[INSERT_STAGE],
    fb_valid_reg[INSERT_STAGE] && !fb_insert_reg[INSERT_STAGE]
  };
  wire [4*INSERT_ENTRY_WIDTH-1:0] insert_data = {
    tmo_schedule_data,
    rel_class_reg[INSERT_STAGE],
    rel_next_release_reg[INSERT_STAGE],
    rel_node_incarnation_reg[INSERT_STAGE],
    rel_addr_reg[INSERT_STAGE],
    rel_bank_reg[INSERT_STAGE],
    enq_class_reg[INSERT_STAGE],
    later_time(enq_next_release_reg[INSERT_STAGE], enq_time_reg[INSERT_STAGE]),
    enq_incarnation_reg[INSERT_STAGE],
    enq_addr_reg[INSERT_STAGE],
    enq_bank_reg[INSERT_STAGE],
    fb_class_reg[INSERT_STAGE],
    later_time(fb_next_release_reg[INSERT_STAGE], fb_time_reg[INSERT_STAGE]),
    fb_incarnation_reg[INSERT_STAGE],
    fb_addr_reg[INSERT_STAGE],
    fb_bank_reg[INSERT_STAGE]
  };

  lcc_store_insert #(
      .NODE_WIDTH  (NODE_WIDTH),
      .INSERT_DEPTH(INSERT_DEPTH)
  ) u_insert (
      .clk           (clk),
      .rst           (rst),
      .insert_push   (insert_push),
      .insert_cancel (insert_cancel),
      .insert_data   (insert_data),
      .issue_fb      (fb_issue),
      .issue_enq     (enq_issue),
      .issue_rel     (rel_issue),
      .issue_timeout (tmo_issue),
      .free_count    (insert_free),
      .m_insert_valid(m_insert_valid),
      .m_insert_ready(m_insert_ready),
      .m_insert_node (m_insert_node),
      .m_insert_time (m_insert_time),
      .m_insert_class(m_insert_class)
  );

endmodule
