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
    s_fb_behind,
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
  input wire s_fb_behind;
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
      .s_enq_valid      (s_enq_valid),
      .s_enq_ready      (s_enq_ready),
      .s_enq_conn       (s_enq_conn),
      .s_enq_length     (s_enq_length),
      .s_enq_class      (s_enq_class),
      .s_enq_node       (s_enq_node),
      .s_fb_valid       (s_fb_valid),
      .s_fb_ready       (s_fb_ready),
      .s_fb_data        (s_fb_data),
      .s_fb_behind      (s_fb_behind),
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

  // stage positions of the FB, ENQ and REL pipelines
  wire [LAST_STAGE-2:0] fb_stage_event;
  wire [LAST_STAGE*BANK_WIDTH-1:0] fb_stage_bank;
  wire [LAST_STAGE*ADDR_WIDTH-1:0] fb_stage_addr;
  wire [LAST_STAGE-1:0] enq_stage_valid;
  wire [LAST_STAGE-2:0] enq_stage_accept;
  wire [LAST_STAGE*BANK_WIDTH-1:0] enq_stage_bank;
  wire [LAST_STAGE*ADDR_WIDTH-1:0] enq_stage_addr;
  wire [LAST_STAGE-1:0] rel_stage_valid;
  wire [LAST_STAGE-2:0] rel_stage_stale;
  wire [LAST_STAGE*BANK_WIDTH-1:0] rel_stage_bank;
  wire [LAST_STAGE*ADDR_WIDTH-1:0] rel_stage_addr;
  wire fb_event[2:LAST_STAGE];
  wire [BANK_WIDTH-1:0] fb_bank[1:LAST_STAGE];
  wire [ADDR_WIDTH-1:0] fb_addr[1:LAST_STAGE];
  wire enq_valid[1:LAST_STAGE];
  wire enq_accept[2:LAST_STAGE];
  wire [BANK_WIDTH-1:0] enq_bank[1:LAST_STAGE];
  wire [ADDR_WIDTH-1:0] enq_addr[1:LAST_STAGE];
  wire rel_valid[1:LAST_STAGE];
  wire rel_stale[2:LAST_STAGE];
  wire [BANK_WIDTH-1:0] rel_bank[1:LAST_STAGE];
  wire [ADDR_WIDTH-1:0] rel_addr[1:LAST_STAGE];

  genvar stage;
  generate
    for (stage = 1; stage <= LAST_STAGE; stage = stage + 1) begin : g_stage
      assign fb_bank[stage]   = fb_stage_bank[(stage-1)*BANK_WIDTH+:BANK_WIDTH];
      assign fb_addr[stage]   = fb_stage_addr[(stage-1)*ADDR_WIDTH+:ADDR_WIDTH];
      assign enq_valid[stage] = enq_stage_valid[stage-1];
      assign enq_bank[stage]  = enq_stage_bank[(stage-1)*BANK_WIDTH+:BANK_WIDTH];
      assign enq_addr[stage]  = enq_stage_addr[(stage-1)*ADDR_WIDTH+:ADDR_WIDTH];
      assign rel_valid[stage] = rel_stage_valid[stage-1];
      assign rel_bank[stage]  = rel_stage_bank[(stage-1)*BANK_WIDTH+:BANK_WIDTH];
      assign rel_addr[stage]  = rel_stage_addr[(stage-1)*ADDR_WIDTH+:ADDR_WIDTH];
    end
    for (stage = 2; stage <= LAST_STAGE; stage = stage + 1) begin : g_decision
      assign fb_event[stage]   = fb_stage_event[stage-2];
      assign enq_accept[stage] = enq_stage_accept[stage-2];
      assign rel_stale[stage]  = rel_stage_stale[stage-2];
    end
  endgenerate

  wire enq_push_2 = enq_valid[2] && enq_accept[2];
  wire rel_live_8 = rel_valid[8] && !rel_stale[8];

  // forwarding groups
  localparam [31:0] STAGES_2222 = {8'd2, 8'd2, 8'd2, 8'd2};
  localparam [31:0] STAGES_3332 = {8'd2, 8'd3, 8'd3, 8'd3};
  localparam [31:0] STAGES_5552 = {8'd2, 8'd5, 8'd5, 8'd5};
  localparam [31:0] STAGES_7772 = {8'd2, 8'd7, 8'd7, 8'd7};
  localparam [31:0] STAGES_8882 = {8'd2, 8'd8, 8'd8, 8'd8};
  localparam [31:0] STAGES_9992 = {8'd2, 8'd9, 8'd9, 8'd9};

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
  wire [3*TIMER_LIVE_WIDTH-1:0] timer_live_value;
  wire [3*TIMER_FIXED_WIDTH-1:0] timer_fixed_value;
  wire [TIMER_MARKS_WIDTH-1:0] timer_marks_value;

  wire [IDENT_WIDTH-1:0] enq_ident = ident_value[IDENT_WIDTH+:IDENT_WIDTH];
  wire [IDENT_WIDTH-1:0] rel_ident = ident_value[2*IDENT_WIDTH+:IDENT_WIDTH];

  // FB pipeline
  wire [PW-1:0] fb_profile_5;
  wire [PW-1:0] fb_profile_8;
  wire [19:0] fb_min_out;
  wire [15:0] fb_min_start_out;
  wire [23:0] fb_srtt_raw_new;
  wire [15:0] fb_fraction_out;
  wire [23:0] fb_last_decrease_out;
  wire [21:0] fb_cwnd_out;
  wire [21:0] fb_ai_out;
  wire [CWND_WIDTH-1:0] fb_bucket_new_out;
  wire [TIMER_LIVE_WIDTH-1:0] fb_live_out;
  wire [1:0] fb_linked_new;
  wire [1:0] fb_state_out;
  wire [ROW_WIDTH-1:0] fb_row_out;
  wire fb_pace_valid;
  wire [31:0] fb_pace;
  wire fb_insert_push;
  wire fb_insert_cancel;
  wire [INSERT_ENTRY_WIDTH-1:0] fb_insert_data;
  wire [NUM_COUNTERS-1:0] fb_count;

  lcc_store_feedback #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ),
      .MP_EN    (MP_EN),
      .TRIM_EN  (TRIM_EN)
  ) u_feedback_pipeline (
      .clk              (clk),
      .rst              (rst),
      .rtt_horizon      (rtt_horizon),
      .profile_select   (profile_select),
      .profile_buffer0  (profile_buffer0),
      .profile_buffer1  (profile_buffer1),
      .issue            (fb_issue),
      .issue_bank       (fb_issue_bank),
      .issue_data       (fb_issue_data),
      .issue_sequence   (fb_issue_sequence),
      .stage_event      (fb_stage_event),
      .stage_bank       (fb_stage_bank),
      .stage_addr       (fb_stage_addr),
      .profile_5        (fb_profile_5),
      .profile_8        (fb_profile_8),
      .ident_value      (ident_value[0+:IDENT_WIDTH]),
      .min_value        (min_value[0+:MIN_WIDTH]),
      .delay_value      (delay_value[0+:64]),
      .decrease_value   (decrease_value[0+:DECREASE_WIDTH]),
      .window_value     (window_value[0+:88]),
      .sched_value      (sched_value[0+:SCHED_WIDTH]),
      .head_length      (head_value[2*HEAD_WIDTH+POOL_WIDTH+:LENGTH_WIDTH]),
      .pending_value    (pending_value[2*COUNT_WIDTH+:COUNT_WIDTH]),
      .release_value    (release_value[0+:32]),
      .path_value       (path_value[0+:ROW_WIDTH]),
      .timer_live_value (timer_live_value[0+:TIMER_LIVE_WIDTH]),
      .timer_marks_value(timer_marks_value),
      .min_rtt_new      (fb_min_out),
      .min_start_new    (fb_min_start_out),
      .srtt_raw_new     (fb_srtt_raw_new),
      .fraction_new     (fb_fraction_out),
      .last_decrease_new(fb_last_decrease_out),
      .cwnd_new         (fb_cwnd_out),
      .ai_new           (fb_ai_out),
      .inflight_new     (fb_bucket_new_out),
      .live_new         (fb_live_out),
      .linked_new       (fb_linked_new),
      .state_new        (fb_state_out),
      .row_new          (fb_row_out),
      .pace_valid       (fb_pace_valid),
      .pace             (fb_pace),
      .insert_push      (fb_insert_push),
      .insert_cancel    (fb_insert_cancel),
      .insert_data      (fb_insert_data),
      .count_increment  (fb_count),
      .window_valid     (fb_window_valid),
      .window_sequence  (fb_window_sequence)
  );

  // ENQ and REL pipelines
  wire [PW-1:0] enq_profile_5;
  wire [PW-1:0] enq_profile_8;
  wire [PW-1:0] rel_profile_3;
  wire [PW-1:0] rel_profile_5;
  wire [PW-1:0] rel_profile_8;
  wire [HEAD_WIDTH-1:0] enq_head_new;
  wire [POOL_WIDTH-1:0] enq_tail_new;
  wire [COUNT_WIDTH-1:0] enq_pending_new;
  wire [1:0] enq_linked_new;
  wire [1:0] enq_state_out;
  wire [WINDOW_WIDTH-1:0] rel_window_new;
  wire [1:0] rel_linked_new;
  wire [1:0] rel_state_new;
  wire [TIMER_LIVE_WIDTH-1:0] rel_live_out;
  wire [HEAD_WIDTH-1:0] rel_head_new;
  wire [11:0] rel_pending_out;
  wire [31:0] rel_release_new;
  wire walk_read;
  wire walk_data;
  wire [POOL_WIDTH-1:0] walk_node;
  wire [CONN_BITS-1:0] walk_conn;
  wire [LENGTH_WIDTH-1:0] walk_length;
  wire [LINK_WIDTH-1:0] link_rd_data;
  wire [1:0] release_out_cancel;
  wire [1:0] release_out_push;
  wire [127:0] release_out_push_data;
  wire [1:0] release_free_valid;
  wire [2*POOL_WIDTH-1:0] release_free_node;
  wire [1:0] release_insert_push;
  wire [1:0] release_insert_cancel;
  wire [2*INSERT_ENTRY_WIDTH-1:0] release_insert_data;
  wire [NUM_COUNTERS-1:0] release_count;

  lcc_store_release #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ),
      .MP_EN    (MP_EN)
  ) u_release_pipeline (
      .clk             (clk),
      .rst             (rst),
      .now_ns          (now_ns[31:0]),
      .profile_select  (profile_select),
      .profile_buffer0 (profile_buffer0),
      .profile_buffer1 (profile_buffer1),
      .enq_issue       (enq_issue),
      .enq_issue_bank  (enq_issue_bank),
      .enq_issue_entry (enq_issue_entry),
      .rel_issue       (rel_issue),
      .rel_issue_bank  (rel_issue_bank),
      .rel_issue_node  (rel_issue_node),
      .enq_stage_valid (enq_stage_valid),
      .enq_stage_accept(enq_stage_accept),
      .enq_stage_bank  (enq_stage_bank),
      .enq_stage_addr  (enq_stage_addr),
      .rel_stage_valid (rel_stage_valid),
      .rel_stage_stale (rel_stage_stale),
      .rel_stage_bank  (rel_stage_bank),
      .rel_stage_addr  (rel_stage_addr),
      .enq_profile_5   (enq_profile_5),
      .enq_profile_8   (enq_profile_8),
      .rel_profile_3   (rel_profile_3),
      .rel_profile_5   (rel_profile_5),
      .rel_profile_8   (rel_profile_8),
      .enq_ident       (enq_ident),
      .enq_head_now    (head_value[0+:HEAD_WIDTH]),
      .enq_tail_now    (tail_value[0+:POOL_WIDTH]),
      .enq_pending_now (pending_value[0+:COUNT_WIDTH]),
      .enq_window_in   (window_value[88+:88]),
      .enq_sched_in    (sched_value[SCHED_WIDTH+:SCHED_WIDTH]),
      .enq_live_in     (timer_live_value[TIMER_LIVE_WIDTH+:TIMER_LIVE_WIDTH]),
      .enq_release_in  (release_value[64+:32]),
      .rel_ident       (rel_ident),
      .rel_head_now    (head_value[HEAD_WIDTH+:HEAD_WIDTH]),
      .rel_pending_in  (pending_value[COUNT_WIDTH+:COUNT_WIDTH]),
      .rel_window_in   (window_value[2*88+:88]),
      .rel_sched_in    (sched_value[2*SCHED_WIDTH+:SCHED_WIDTH]),
      .rel_live_in     (timer_live_value[2*TIMER_LIVE_WIDTH+:TIMER_LIVE_WIDTH]),
      .rel_pace_in     (pace_value),
      .rel_release_in  (release_value[32+:32]),
      .rel_row_in      (path_value[ROW_WIDTH+:ROW_WIDTH]),
      .enq_head_new    (enq_head_new),
      .enq_tail_new    (enq_tail_new),
      .enq_pending_new (enq_pending_new),
      .enq_linked_new  (enq_linked_new),
      .enq_state_new   (enq_state_out),
      .rel_window_new  (rel_window_new),
      .rel_linked_new  (rel_linked_new),
      .rel_state_new   (rel_state_new),
      .rel_live_new    (rel_live_out),
      .rel_head_new    (rel_head_new),
      .rel_pending_new (rel_pending_out),
      .rel_release_new (rel_release_new),
      .walk_read       (walk_read),
      .walk_node       (walk_node),
      .link_rd_data    (link_rd_data),
      .out_cancel      (release_out_cancel),
      .out_push        (release_out_push),
      .out_push_data   (release_out_push_data),
      .free_valid      (release_free_valid),
      .free_node       (release_free_node),
      .insert_push     (release_insert_push),
      .insert_cancel   (release_insert_cancel),
      .insert_data     (release_insert_data),
      .count_increment (release_count)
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
  wire [DELAY_WIDTH-1:0] cmd_delay_new;
  wire [DECREASE_WIDTH-1:0] cmd_decrease_new;
  wire [WINDOW_WIDTH-1:0] cmd_window_new;
  wire [SCHED_WIDTH-1:0] cmd_sched_new;
  wire [HEAD_WIDTH-1:0] cmd_head_new;
  wire [POOL_WIDTH-1:0] cmd_tail_new;
  wire [PACE_WIDTH-1:0] cmd_pace_new;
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
      .link_busy        (rel_valid[2]),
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
  wire tmo_marks_push;
  wire [BANK_WIDTH-1:0] tmo_marks_bank;
  wire [ADDR_WIDTH-1:0] tmo_marks_addr;
  wire [TIMER_MARKS_WIDTH-1:0] tmo_marks;
  wire tmo_record_push;
  wire [BANK_WIDTH-1:0] tmo_bank;
  wire [ADDR_WIDTH-1:0] tmo_addr;
  wire [IDENT_WIDTH-1:0] tmo_ident_new;
  wire [MIN_WIDTH-1:0] tmo_min_new;
  wire [DELAY_WIDTH-1:0] tmo_delay_new;
  wire [DECREASE_WIDTH-1:0] tmo_decrease_new;
  wire [WINDOW_WIDTH-1:0] tmo_window_new;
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
      .marks_push       (tmo_marks_push),
      .marks_bank       (tmo_marks_bank),
      .marks_addr       (tmo_marks_addr),
      .marks_new        (tmo_marks),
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

  // bounds of the values each reader sees, from its own profile
  function automatic [2*SRTT_WIDTH-1:0] srtt_bounds;
    input [PW-1:0] profile;
    reg [RTT_WIDTH-1:0] floor_value;
    begin
      floor_value = profile[PROFILE_RTT_FLOOR_LSB+:RTT_WIDTH];
      if (floor_value == {RTT_WIDTH{1'b0}}) floor_value = {{(RTT_WIDTH - 1) {1'b0}}, 1'b1};
      srtt_bounds = {{SRTT_WIDTH{1'b1}}, floor_value, {SRTT_FRACTION_BITS{1'b0}}};
    end
  endfunction

  function automatic [2*CWND_WIDTH-1:0] cwnd_bounds;
    input [PW-1:0] profile;
    begin
      cwnd_bounds = {
        profile[PROFILE_CWND_MAX_LSB+:CWND_WIDTH], profile[PROFILE_CWND_MIN_LSB+:CWND_WIDTH]
      };
    end
  endfunction

  function automatic [2*PACE_WIDTH-1:0] pace_bounds;
    input [PW-1:0] profile;
    begin
      pace_bounds = {
        profile[PROFILE_PACE_MAX_LSB+:PACE_WIDTH], profile[PROFILE_PACE_MIN_LSB+:PACE_WIDTH]
      };
    end
  endfunction


  // stored values by reader stage
  wire [RECORD_WIDTH-1:0] fb_rd_record = record_rd_data[fb_bank[2]*RECORD_WIDTH+:RECORD_WIDTH];
  wire [QUEUE_WIDTH-1:0] fb_rd_queue = queue_rd_data[fb_bank[2]*QUEUE_WIDTH+:QUEUE_WIDTH];
  wire [PACING_WIDTH-1:0] fb_rd_pacing = pacing_rd_data[fb_bank[2]*PACING_WIDTH+:PACING_WIDTH];
  wire [ROW_WIDTH-1:0] fb_rd_path = path_rd_data[fb_bank[2]*ROW_WIDTH+:ROW_WIDTH];
  wire [RECORD_WIDTH-1:0] enq_rd_record = record_rd_data[enq_bank[2]*RECORD_WIDTH+:RECORD_WIDTH];
  wire [QUEUE_WIDTH-1:0] enq_rd_queue = queue_rd_data[enq_bank[2]*QUEUE_WIDTH+:QUEUE_WIDTH];
  wire [PACING_WIDTH-1:0] enq_rd_pacing = pacing_rd_data[enq_bank[2]*PACING_WIDTH+:PACING_WIDTH];
  wire [RECORD_WIDTH-1:0] rel_rd_record = record_rd_data[rel_bank[2]*RECORD_WIDTH+:RECORD_WIDTH];
  wire [QUEUE_WIDTH-1:0] rel_rd_queue = queue_rd_data[rel_bank[2]*QUEUE_WIDTH+:QUEUE_WIDTH];
  wire [PACING_WIDTH-1:0] rel_rd_pacing = pacing_rd_data[rel_bank[2]*PACING_WIDTH+:PACING_WIDTH];
  wire [ROW_WIDTH-1:0] rel_rd_path = path_rd_data[rel_bank[2]*ROW_WIDTH+:ROW_WIDTH];
  reg [RECORD_WIDTH-1:0] fb_raw_record_reg[3:LAST_STAGE];
  reg [QUEUE_WIDTH-1:0] fb_raw_queue_reg[3:LAST_STAGE];
  reg [PACING_WIDTH-1:0] fb_raw_pacing_reg[3:LAST_STAGE];
  reg [ROW_WIDTH-1:0] fb_raw_path_reg[3:LAST_STAGE];
  reg [RECORD_WIDTH-1:0] enq_raw_record_reg[3:LAST_STAGE];
  reg [PACING_WIDTH-1:0] enq_raw_pacing_reg[3:LAST_STAGE];
  reg [RECORD_WIDTH-1:0] rel_raw_record_reg[3:LAST_STAGE];
  reg [QUEUE_WIDTH-1:0] rel_raw_queue_reg[3:LAST_STAGE];
  reg [PACING_WIDTH-1:0] rel_raw_pacing_reg[3:LAST_STAGE];
  reg [ROW_WIDTH-1:0] rel_raw_path_reg[3:LAST_STAGE];

  always @(posedge clk) begin : l_stored
    integer s;
    for (s = LAST_STAGE; s >= 4; s = s - 1) begin
      fb_raw_record_reg[s]  <= fb_raw_record_reg[s-1];
      fb_raw_queue_reg[s]   <= fb_raw_queue_reg[s-1];
      fb_raw_pacing_reg[s]  <= fb_raw_pacing_reg[s-1];
      fb_raw_path_reg[s]    <= fb_raw_path_reg[s-1];
      enq_raw_record_reg[s] <= enq_raw_record_reg[s-1];
      enq_raw_pacing_reg[s] <= enq_raw_pacing_reg[s-1];
      rel_raw_record_reg[s] <= rel_raw_record_reg[s-1];
      rel_raw_queue_reg[s]  <= rel_raw_queue_reg[s-1];
      rel_raw_pacing_reg[s] <= rel_raw_pacing_reg[s-1];
      rel_raw_path_reg[s]   <= rel_raw_path_reg[s-1];
    end
    fb_raw_record_reg[3]  <= fb_rd_record;
    fb_raw_queue_reg[3]   <= fb_rd_queue;
    fb_raw_pacing_reg[3]  <= fb_rd_pacing;
    fb_raw_path_reg[3]    <= fb_rd_path;
    enq_raw_record_reg[3] <= enq_rd_record;
    enq_raw_pacing_reg[3] <= enq_rd_pacing;
    rel_raw_record_reg[3] <= rel_rd_record;
    rel_raw_queue_reg[3]  <= rel_rd_queue;
    rel_raw_pacing_reg[3] <= rel_rd_pacing;
    rel_raw_path_reg[3]   <= rel_rd_path;
  end


  wire [NUM_BANKS*IDENT_WIDTH-1:0] ident_write;
  wire [NUM_BANKS*MIN_WIDTH-1:0] min_write;
  wire [NUM_BANKS*DELAY_WIDTH-1:0] delay_write;
  wire [NUM_BANKS*DECREASE_WIDTH-1:0] decrease_write;
  wire [NUM_BANKS*WINDOW_WIDTH-1:0] window_write;
  wire [NUM_BANKS*SCHED_WIDTH-1:0] sched_write;
  wire [NUM_BANKS*HEAD_WIDTH-1:0] head_write;
  wire [NUM_BANKS*POOL_WIDTH-1:0] tail_write;
  wire [NUM_BANKS*COUNT_WIDTH-1:0] pending_write;
  wire [NUM_BANKS*PACE_WIDTH-1:0] pace_write;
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
      .push_valid({tmo_record_push, cmd_write_record, rel_valid[2], enq_push_2, fb_event[2]}),
      .push_bank({tmo_bank, cmd_stage_bank, rel_bank[2], enq_bank[2], fb_bank[2]}),
      .push_addr({tmo_addr, cmd_stage_addr, rel_addr[2], enq_addr[2], fb_addr[2]}),
      .push_data({tmo_ident_new, cmd_ident_new, rel_ident, enq_ident, ident_value[0+:IDENT_WIDTH]}),
      .search_bank({rel_bank[2], enq_bank[2], fb_bank[2]}),
      .search_addr({rel_addr[2], enq_addr[2], fb_addr[2]}),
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
        tmo_record_push, cmd_write_record, rel_valid[3], enq_valid[3] && enq_accept[3], fb_event[3]
      }),
      .push_bank({tmo_bank, cmd_stage_bank, rel_bank[3], enq_bank[3], fb_bank[3]}),
      .push_addr({tmo_addr, cmd_stage_addr, rel_addr[3], enq_addr[3], fb_addr[3]}),
      .push_data({
        tmo_min_new,
        cmd_min_new,
        min_value[2*MIN_WIDTH+:MIN_WIDTH],
        min_value[MIN_WIDTH+:MIN_WIDTH],
        fb_min_start_out,
        fb_min_out
      }),
      .search_bank({rel_bank[3], enq_bank[3], fb_bank[3]}),
      .search_addr({rel_addr[3], enq_addr[3], fb_addr[3]}),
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
      .WIDTH(DELAY_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(5 + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_5552}),
      .SEARCH_STAGES(STAGES_5552[23:0]),
      .VIEW_WIDTH(SRTT_WIDTH),
      .VIEW_KEEP_ZERO(1)
  ) u_delay (
      .clk(clk),
      .rst(rst),
      .push_valid({
        tmo_record_push, cmd_write_record, rel_valid[5], enq_valid[5] && enq_accept[5], fb_event[5]
      }),
      .push_bank({tmo_bank, cmd_stage_bank, rel_bank[5], enq_bank[5], fb_bank[5]}),
      .push_addr({tmo_addr, cmd_stage_addr, rel_addr[5], enq_addr[5], fb_addr[5]}),
      .push_data({
        tmo_delay_new,
        cmd_delay_new,
        delay_value[2*64+:DELAY_WIDTH],
        delay_value[64+:DELAY_WIDTH],
        fb_fraction_out,
        fb_srtt_raw_new
      }),
      .search_bank({rel_bank[5], enq_bank[5], fb_bank[5]}),
      .search_addr({rel_addr[5], enq_addr[5], fb_addr[5]}),
      .search_stored({
        srtt_bounds(rel_profile_5),
        rel_raw_record_reg[5][DELAY_LSB+:DELAY_WIDTH],
        srtt_bounds(enq_profile_5),
        enq_raw_record_reg[5][DELAY_LSB+:DELAY_WIDTH],
        srtt_bounds(fb_profile_5),
        fb_raw_record_reg[5][DELAY_LSB+:DELAY_WIDTH]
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
        tmo_record_push, cmd_write_record, rel_valid[7], enq_valid[7] && enq_accept[7], fb_event[7]
      }),
      .push_bank({tmo_bank, cmd_stage_bank, rel_bank[7], enq_bank[7], fb_bank[7]}),
      .push_addr({tmo_addr, cmd_stage_addr, rel_addr[7], enq_addr[7], fb_addr[7]}),
      .push_data({
        tmo_decrease_new,
        cmd_decrease_new,
        decrease_value[2*DECREASE_WIDTH+:DECREASE_WIDTH],
        decrease_value[DECREASE_WIDTH+:DECREASE_WIDTH],
        fb_last_decrease_out
      }),
      .search_bank({rel_bank[7], enq_bank[7], fb_bank[7]}),
      .search_addr({rel_addr[7], enq_addr[7], fb_addr[7]}),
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
      .WIDTH(WINDOW_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(8 + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_8882}),
      .SEARCH_STAGES(STAGES_8882[23:0]),
      .VIEW_WIDTH(CWND_WIDTH)
  ) u_window (
      .clk(clk),
      .rst(rst),
      .push_valid({
        tmo_record_push, cmd_write_record, rel_valid[8], enq_valid[8] && enq_accept[8], fb_event[8]
      }),
      .push_bank({tmo_bank, cmd_stage_bank, rel_bank[8], enq_bank[8], fb_bank[8]}),
      .push_addr({tmo_addr, cmd_stage_addr, rel_addr[8], enq_addr[8], fb_addr[8]}),
      .push_data({
        tmo_window_new,
        cmd_window_new,
        rel_window_new,
        window_value[88+:WINDOW_WIDTH],
        fb_ai_out,
        fb_bucket_new_out,
        fb_cwnd_out
      }),
      .search_bank({rel_bank[8], enq_bank[8], fb_bank[8]}),
      .search_addr({rel_addr[8], enq_addr[8], fb_addr[8]}),
      .search_stored({
        cwnd_bounds(rel_profile_8),
        rel_raw_record_reg[8][WINDOW_LSB+:WINDOW_WIDTH],
        cwnd_bounds(enq_profile_8),
        enq_raw_record_reg[8][WINDOW_LSB+:WINDOW_WIDTH],
        cwnd_bounds(fb_profile_8),
        fb_raw_record_reg[8][WINDOW_LSB+:WINDOW_WIDTH]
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
        tmo_record_push, cmd_write_record, rel_valid[9], enq_valid[9] && enq_accept[9], fb_event[9]
      }),
      .push_bank({tmo_bank, cmd_stage_bank, rel_bank[9], enq_bank[9], fb_bank[9]}),
      .push_addr({tmo_addr, cmd_stage_addr, rel_addr[9], enq_addr[9], fb_addr[9]}),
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
      .search_bank({rel_bank[9], enq_bank[9], fb_bank[9]}),
      .search_addr({rel_addr[9], enq_addr[9], fb_addr[9]}),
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
        tmo_record_push, cmd_write_record, rel_valid[8], enq_valid[8] && enq_accept[8], fb_event[8]
      }),
      .push_bank({tmo_bank, cmd_stage_bank, rel_bank[8], enq_bank[8], fb_bank[8]}),
      .push_addr({tmo_addr, cmd_stage_addr, rel_addr[8], enq_addr[8], fb_addr[8]}),
      .push_data({
        tmo_timer_new[0+:TIMER_LIVE_WIDTH],
        cmd_timer_new[0+:TIMER_LIVE_WIDTH],
        rel_live_out,
        timer_live_value[TIMER_LIVE_WIDTH+:TIMER_LIVE_WIDTH],
        fb_live_out
      }),
      .search_bank({rel_bank[8], enq_bank[8], fb_bank[8]}),
      .search_addr({rel_addr[8], enq_addr[8], fb_addr[8]}),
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

  // Feedback reads the fixed timer group where a timeout operation issued a
  // cycle before it has pushed it, so that feedback never writes back a copy
  // older than that operation's.
  localparam FB_FIXED_STAGE = TIMEOUT_STAGE;
  localparam MARKS_FIXED_LSB = TIMER_BOUNDARY_LSB - TIMER_LIVE_WIDTH;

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
        tmo_record_push, cmd_write_record, rel_valid[2], enq_push_2, fb_event[FB_FIXED_STAGE]
      }),
      .push_bank({tmo_bank, cmd_stage_bank, rel_bank[2], enq_bank[2], fb_bank[FB_FIXED_STAGE]}),
      .push_addr({tmo_addr, cmd_stage_addr, rel_addr[2], enq_addr[2], fb_addr[FB_FIXED_STAGE]}),
      .push_data({
        tmo_timer_new[TIMER_LIVE_WIDTH+:TIMER_FIXED_WIDTH],
        cmd_timer_new[TIMER_LIVE_WIDTH+:TIMER_FIXED_WIDTH],
        timer_fixed_value
      }),
      .search_bank({rel_bank[2], enq_bank[2], fb_bank[FB_FIXED_STAGE]}),
      .search_addr({rel_addr[2], enq_addr[2], fb_addr[FB_FIXED_STAGE]}),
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

  // Feedback reads boundary, boundary_old and fire_count at stage 2 for the
  // probe echo. A timeout operation pushes them at its stage 2 and a command
  // at its own, so this group only forwards them. The arrays take the values
  // from the fixed timer group, so its write port is left open.
  /* verilator lint_off PINCONNECTEMPTY */
  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(TIMER_MARKS_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(DATA_STAGE + RECORD_WRITE_STAGE),
      .NUM_PUSH(2),
      .NUM_SEARCH(1),
      .PUSH_STAGES({16'd0, DATA_STAGE[7:0], STAGES_2222[7:0]}),
      .SEARCH_STAGES({16'd0, DATA_STAGE[7:0]})
  ) u_timer_marks (
      .clk(clk),
      .rst(rst),
      .push_valid({tmo_marks_push, cmd_write_record}),
      .push_bank({tmo_marks_bank, cmd_stage_bank}),
      .push_addr({tmo_marks_addr, cmd_stage_addr}),
      .push_data({tmo_marks, cmd_timer_new[TIMER_BOUNDARY_LSB+:TIMER_MARKS_WIDTH]}),
      .search_bank(fb_bank[2]),
      .search_addr(fb_addr[2]),
      .search_stored(fb_rd_record[TIMER_FIXED_LSB+MARKS_FIXED_LSB+:TIMER_MARKS_WIDTH]),
      .search_data(timer_marks_value),
      .write_valid(),
      .write_addr(),
      .write_data()
  );
  /* verilator lint_on PINCONNECTEMPTY */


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
      .push_bank({cmd_stage_bank, rel_bank[8], enq_bank[2]}),
      .push_addr({cmd_stage_addr, rel_addr[8], enq_addr[2]}),
      .push_data({cmd_head_new, rel_head_new, enq_head_new}),
      .search_bank({fb_bank[9], rel_bank[2], enq_bank[2]}),
      .search_addr({fb_addr[9], rel_addr[2], enq_addr[2]}),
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
      .push_bank({cmd_stage_bank, rel_bank[8], enq_bank[2]}),
      .push_addr({cmd_stage_addr, rel_addr[8], enq_addr[2]}),
      .push_data({cmd_tail_new, tail_value[POOL_WIDTH+:POOL_WIDTH], enq_tail_new}),
      .search_bank({rel_bank[8], enq_bank[2]}),
      .search_addr({rel_addr[8], enq_addr[2]}),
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
      .push_bank({cmd_stage_bank, rel_bank[8], enq_bank[2]}),
      .push_addr({cmd_stage_addr, rel_addr[8], enq_addr[2]}),
      .push_data({{COUNT_WIDTH{1'b0}}, rel_pending_out, enq_pending_new}),
      .search_bank({fb_bank[9], rel_bank[8], enq_bank[2]}),
      .search_addr({fb_addr[9], rel_addr[8], enq_addr[2]}),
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
      .WIDTH(PACE_WIDTH),
      .WRITE_STAGE(PACING_WRITE_STAGE),
      .LAST_STAGE(REL_PACE_STAGE + PACING_WRITE_STAGE),
      .NUM_PUSH(3),
      .NUM_SEARCH(1),
      .PUSH_STAGES({8'd2, 8'd3, FB_PACE_STAGE[7:0]}),
      .SEARCH_STAGES(8'd3),
      .VIEW_WIDTH(PACE_WIDTH)
  ) u_pace_value (
      .clk(clk),
      .rst(rst),
      .push_valid({cmd_write_pacing, rel_valid[3] && !rel_stale[3], fb_pace_valid}),
      .push_bank({cmd_stage_bank, rel_bank[3], fb_bank[FB_PACE_STAGE]}),
      .push_addr({cmd_stage_addr, rel_addr[3], fb_addr[FB_PACE_STAGE]}),
      .push_data({cmd_pace_new, pace_value[0+:PACE_WIDTH], fb_pace}),
      .search_bank(rel_bank[3]),
      .search_addr(rel_addr[3]),
      .search_stored({pace_bounds(rel_profile_3), rel_raw_pacing_reg[3][0+:PACE_WIDTH]}),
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
      .push_valid({cmd_write_pacing, rel_valid[9] && !rel_stale[9], fb_event[9]}),
      .push_bank({cmd_stage_bank, rel_bank[9], fb_bank[9]}),
      .push_addr({cmd_stage_addr, rel_addr[9], fb_addr[9]}),
      .push_data({cmd_release_new, rel_release_new, release_value[0+:32]}),
      .search_bank({enq_bank[9], rel_bank[9], fb_bank[9]}),
      .search_addr({enq_addr[9], rel_addr[9], fb_addr[9]}),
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
      .push_valid({tmo_row_push, cmd_write_row, fb_event[4]}),
      .push_bank({tmo_row_bank, cmd_stage_bank, fb_bank[4]}),
      .push_addr({tmo_row_addr, cmd_stage_addr, fb_addr[4]}),
      .push_data({tmo_row, cmd_row, fb_row_out}),
      .search_bank({rel_bank[4], fb_bank[4]}),
      .search_addr({rel_addr[4], fb_addr[4]}),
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
        window_write[g*WINDOW_WIDTH+:WINDOW_WIDTH],
        decrease_write[g*DECREASE_WIDTH+:DECREASE_WIDTH],
        delay_write[g*DELAY_WIDTH+:DELAY_WIDTH],
        min_write[g*MIN_WIDTH+:MIN_WIDTH],
        ident_write[g*IDENT_WIDTH+:IDENT_WIDTH]
      };
      assign queue_wr_data[g*QUEUE_WIDTH+:QUEUE_WIDTH] = {
        pending_write[g*COUNT_WIDTH+:COUNT_WIDTH],
        tail_write[g*POOL_WIDTH+:POOL_WIDTH],
        head_write[g*HEAD_WIDTH+:HEAD_WIDTH]
      };
      assign pacing_wr_data[g*PACING_WIDTH+:PACING_WIDTH] = {
        release_write[g*32+:32], pace_write[g*PACE_WIDTH+:PACE_WIDTH]
      };
    end
  endgenerate

  // Close rejects and probes share source 3. A timeout operation issues only
  // while no flush runs, and the flush reads no link while a timeout
  // operation is in flight, so they never reserve or push together.
  assign out_reserve = {walk_read || tmo_issue, rel_issue, enq_issue};
  assign out_cancel = {tmo_probe_cancel, release_out_cancel};
  assign out_push = {walk_data || tmo_probe_push, release_out_push};
  assign out_push_data = {
    tmo_probe_push ? tmo_probe_record : grant_record(
        KIND_REJECT, walk_conn, {8'd0, REJECT_CLOSED}, walk_length, 19'd0
    ),
    release_out_push_data
  };

  // pool nodes returned
  assign free_valid = {walk_data, release_free_valid};
  assign free_node = {walk_node, release_free_node};

  // error counters
  reg [NUM_COUNTERS-1:0] count_maint;

  always @* begin
    count_maint = {NUM_COUNTERS{1'b0}};
    count_maint[COUNT_TX_CLOSED] = walk_data;
    count_maint[COUNT_TIMEOUT] = tmo_count_timeout;
    count_maint[COUNT_PROBE] = tmo_count_probe;
    count_maint[COUNT_SCRUB_RAISED] = scrub_count_raised;
  end

  assign count_increment = count_maint | fb_count | release_count;

  // wheel insert merge
  wire [3:0] insert_push = {tmo_schedule_push, release_insert_push, fb_insert_push};
  wire [3:0] insert_cancel = {tmo_schedule_cancel, release_insert_cancel, fb_insert_cancel};
  wire [4*INSERT_ENTRY_WIDTH-1:0] insert_data = {
    tmo_schedule_data, release_insert_data, fb_insert_data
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
