module lcc_store_datapath #(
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
    bank_rd_en,
    bank_rd_addr,
    record_rd_data,
    queue_rd_data,
    pacing_rd_data,
    path_rd_data,
    fb_issue,
    fb_issue_bank,
    fb_issue_data,
    fb_issue_sequence,
    enq_issue,
    enq_issue_bank,
    enq_issue_entry,
    rel_issue,
    rel_issue_bank,
    rel_issue_node,
    link_busy,
    walk_read,
    walk_node,
    link_rd_data,
    cmd_write_record,
    cmd_write_queue,
    cmd_write_pacing,
    cmd_write_row,
    cmd_stage_bank,
    cmd_stage_addr,
    cmd_ident_new,
    cmd_min_new,
    cmd_delay_new,
    cmd_decrease_new,
    cmd_window_new,
    cmd_sched_new,
    cmd_head_new,
    cmd_tail_new,
    cmd_pace_new,
    cmd_release_new,
    cmd_row,
    cmd_timer_new,
    tmo_row_push,
    tmo_row_bank,
    tmo_row_addr,
    tmo_row,
    tmo_marks_push,
    tmo_marks_bank,
    tmo_marks_addr,
    tmo_marks,
    tmo_record_push,
    tmo_bank,
    tmo_addr,
    tmo_ident_new,
    tmo_min_new,
    tmo_delay_new,
    tmo_decrease_new,
    tmo_window_new,
    tmo_sched_new,
    tmo_timer_new,
    fb_insert_push,
    fb_insert_cancel,
    fb_insert_data,
    fb_count,
    fb_window_valid,
    fb_window_sequence,
    release_out_cancel,
    release_out_push,
    release_out_push_data,
    release_free_valid,
    release_free_node,
    release_insert_push,
    release_insert_cancel,
    release_insert_data,
    release_count
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"

  input wire clk;
  input wire rst;
  output wire init_done;
  input wire [31:0] now_ns;
  input wire [RTT_WIDTH-1:0] rtt_horizon;
  input wire [NUM_CLASSES-1:0] profile_select;
  input wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer0;
  input wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer1;
  input wire [NUM_BANKS-1:0] bank_rd_en;
  input wire [NUM_BANKS*ADDR_WIDTH-1:0] bank_rd_addr;
  output wire [NUM_BANKS*RECORD_WIDTH-1:0] record_rd_data;
  output wire [NUM_BANKS*QUEUE_WIDTH-1:0] queue_rd_data;
  output wire [NUM_BANKS*PACING_WIDTH-1:0] pacing_rd_data;
  output wire [NUM_BANKS*ROW_WIDTH-1:0] path_rd_data;
  input wire fb_issue;
  input wire [BANK_WIDTH-1:0] fb_issue_bank;
  input wire [159:0] fb_issue_data;
  input wire [15:0] fb_issue_sequence;
  input wire enq_issue;
  input wire [BANK_WIDTH-1:0] enq_issue_bank;
  input wire [ENQ_ENTRY_WIDTH-1:0] enq_issue_entry;
  input wire rel_issue;
  input wire [BANK_WIDTH-1:0] rel_issue_bank;
  input wire [NODE_WIDTH-1:0] rel_issue_node;
  output wire link_busy;
  input wire walk_read;
  input wire [POOL_WIDTH-1:0] walk_node;
  output wire [LINK_WIDTH-1:0] link_rd_data;
  input wire cmd_write_record;
  input wire cmd_write_queue;
  input wire cmd_write_pacing;
  input wire cmd_write_row;
  input wire [BANK_WIDTH-1:0] cmd_stage_bank;
  input wire [ADDR_WIDTH-1:0] cmd_stage_addr;
  input wire [IDENT_WIDTH-1:0] cmd_ident_new;
  input wire [MIN_WIDTH-1:0] cmd_min_new;
  input wire [DELAY_WIDTH-1:0] cmd_delay_new;
  input wire [DECREASE_WIDTH-1:0] cmd_decrease_new;
  input wire [WINDOW_WIDTH-1:0] cmd_window_new;
  input wire [SCHED_WIDTH-1:0] cmd_sched_new;
  input wire [HEAD_WIDTH-1:0] cmd_head_new;
  input wire [POOL_WIDTH-1:0] cmd_tail_new;
  input wire [PACE_WIDTH-1:0] cmd_pace_new;
  input wire [31:0] cmd_release_new;
  input wire [ROW_WIDTH-1:0] cmd_row;
  input wire [TIMER_WIDTH-1:0] cmd_timer_new;
  input wire tmo_row_push;
  input wire [BANK_WIDTH-1:0] tmo_row_bank;
  input wire [ADDR_WIDTH-1:0] tmo_row_addr;
  input wire [ROW_WIDTH-1:0] tmo_row;
  input wire tmo_marks_push;
  input wire [BANK_WIDTH-1:0] tmo_marks_bank;
  input wire [ADDR_WIDTH-1:0] tmo_marks_addr;
  input wire [TIMER_MARKS_WIDTH-1:0] tmo_marks;
  input wire tmo_record_push;
  input wire [BANK_WIDTH-1:0] tmo_bank;
  input wire [ADDR_WIDTH-1:0] tmo_addr;
  input wire [IDENT_WIDTH-1:0] tmo_ident_new;
  input wire [MIN_WIDTH-1:0] tmo_min_new;
  input wire [DELAY_WIDTH-1:0] tmo_delay_new;
  input wire [DECREASE_WIDTH-1:0] tmo_decrease_new;
  input wire [WINDOW_WIDTH-1:0] tmo_window_new;
  input wire [SCHED_WIDTH-1:0] tmo_sched_new;
  input wire [TIMER_WIDTH-1:0] tmo_timer_new;
  output wire fb_insert_push;
  output wire fb_insert_cancel;
  output wire [INSERT_ENTRY_WIDTH-1:0] fb_insert_data;
  output wire [NUM_COUNTERS-1:0] fb_count;
  output wire fb_window_valid;
  output wire [15:0] fb_window_sequence;
  output wire [1:0] release_out_cancel;
  output wire [1:0] release_out_push;
  output wire [127:0] release_out_push_data;
  output wire [1:0] release_free_valid;
  output wire [2*POOL_WIDTH-1:0] release_free_node;
  output wire [1:0] release_insert_push;
  output wire [1:0] release_insert_cancel;
  output wire [2*INSERT_ENTRY_WIDTH-1:0] release_insert_data;
  output wire [NUM_COUNTERS-1:0] release_count;

  // bank array writes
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

  lcc_store_banks #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ)
  ) u_banks (
      .clk            (clk),
      .rst            (rst),
      .init_done      (init_done),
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

  // values of the field groups seen by each reader
  wire [3*IDENT_WIDTH-1:0] ident_value;
  wire [MIN_WIDTH-1:0] fb_min_value;
  wire [63:0] fb_delay_value;
  wire [DECREASE_WIDTH-1:0] fb_decrease_value;
  wire [3*88-1:0] window_value;
  wire [3*SCHED_WIDTH-1:0] sched_value;
  wire [3*HEAD_WIDTH-1:0] head_value;
  wire [POOL_WIDTH-1:0] enq_tail_value;
  wire [3*COUNT_WIDTH-1:0] pending_value;
  wire [63:0] pace_value;
  wire [3*32-1:0] release_value;
  wire [2*ROW_WIDTH-1:0] path_value;
  wire [3*TIMER_LIVE_WIDTH-1:0] timer_live_value;
  wire [TIMER_MARKS_WIDTH-1:0] timer_marks_value;

  wire [IDENT_WIDTH-1:0] enq_ident = ident_value[IDENT_WIDTH+:IDENT_WIDTH];
  wire [IDENT_WIDTH-1:0] rel_ident = ident_value[2*IDENT_WIDTH+:IDENT_WIDTH];

  // FB pipeline
  wire [PW-1:0] fb_profile_4;
  wire [PW-1:0] fb_profile_7;
  wire [19:0] fb_min_out;
  wire [15:0] fb_min_start_out;
  wire [23:0] fb_srtt_raw_new;
  wire [15:0] fb_fraction_out;
  wire [DECREASE_WIDTH-1:0] fb_last_decrease_out;
  wire [21:0] fb_cwnd_out;
  wire [21:0] fb_ai_out;
  wire [CWND_WIDTH-1:0] fb_bucket_new_out;
  wire [TIMER_LIVE_WIDTH-1:0] fb_live_out;
  wire [1:0] fb_linked_new;
  wire [1:0] fb_state_out;
  wire [ROW_WIDTH-1:0] fb_row_out;
  wire fb_pace_valid;
  wire [31:0] fb_pace;
  wire [WINDOW_WIDTH-1:0] rel_window_new;
  wire [TIMER_LIVE_WIDTH-1:0] rel_live_out;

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
      .profile_4        (fb_profile_4),
      .profile_7        (fb_profile_7),
      .ident_value      (ident_value[0+:IDENT_WIDTH]),
      .min_value        (fb_min_value),
      .delay_value      (fb_delay_value),
      .decrease_value   (fb_decrease_value),
      .window_value     (window_value[0+:88]),
      .sched_value      (sched_value[0+:SCHED_WIDTH]),
      .head_length      (head_value[2*HEAD_WIDTH+POOL_WIDTH+:LENGTH_WIDTH]),
      .pending_value    (pending_value[2*COUNT_WIDTH+:COUNT_WIDTH]),
      .release_value    (release_value[0+:32]),
      .path_value       (path_value[0+:ROW_WIDTH]),
      .timer_live_value (timer_live_value[0+:TIMER_LIVE_WIDTH]),
      .timer_marks_value(timer_marks_value),
      .rel_valid        (rel_stage_valid[APPLY_STAGE-1]),
      .rel_bank         (rel_stage_bank[(APPLY_STAGE-1)*BANK_WIDTH+:BANK_WIDTH]),
      .rel_addr         (rel_stage_addr[(APPLY_STAGE-1)*ADDR_WIDTH+:ADDR_WIDTH]),
      .rel_window_new   (rel_window_new),
      .rel_live_new     (rel_live_out),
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
  wire [1:0] rel_linked_new;
  wire [1:0] rel_state_new;
  wire [HEAD_WIDTH-1:0] rel_head_new;
  wire [11:0] rel_pending_out;
  wire [31:0] rel_release_new;

  lcc_store_release #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ),
      .MP_EN    (MP_EN)
  ) u_release_pipeline (
      .clk             (clk),
      .rst             (rst),
      .now_ns          (now_ns),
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
      .enq_tail_now    (enq_tail_value),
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

  assign link_busy = rel_stage_valid[DATA_STAGE-1];

  // field groups
  lcc_store_record_fields #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ)
  ) u_record_fields (
      .clk                 (clk),
      .rst                 (rst),
      .fb_stage_event      (fb_stage_event),
      .fb_stage_bank       (fb_stage_bank),
      .fb_stage_addr       (fb_stage_addr),
      .enq_stage_valid     (enq_stage_valid),
      .enq_stage_accept    (enq_stage_accept),
      .enq_stage_bank      (enq_stage_bank),
      .enq_stage_addr      (enq_stage_addr),
      .rel_stage_valid     (rel_stage_valid),
      .rel_stage_bank      (rel_stage_bank),
      .rel_stage_addr      (rel_stage_addr),
      .fb_profile_4        (fb_profile_4),
      .fb_profile_7        (fb_profile_7),
      .enq_profile_5       (enq_profile_5),
      .enq_profile_8       (enq_profile_8),
      .rel_profile_5       (rel_profile_5),
      .rel_profile_8       (rel_profile_8),
      .record_rd_data      (record_rd_data),
      .fb_min_rtt_new      (fb_min_out),
      .fb_min_start_new    (fb_min_start_out),
      .fb_srtt_raw_new     (fb_srtt_raw_new),
      .fb_fraction_new     (fb_fraction_out),
      .fb_last_decrease_new(fb_last_decrease_out),
      .fb_cwnd_new         (fb_cwnd_out),
      .fb_ai_new           (fb_ai_out),
      .fb_inflight_new     (fb_bucket_new_out),
      .fb_live_new         (fb_live_out),
      .fb_linked_new       (fb_linked_new),
      .fb_state_new        (fb_state_out),
      .enq_linked_new      (enq_linked_new),
      .enq_state_new       (enq_state_out),
      .rel_window_new      (rel_window_new),
      .rel_linked_new      (rel_linked_new),
      .rel_state_new       (rel_state_new),
      .rel_live_new        (rel_live_out),
      .cmd_write           (cmd_write_record),
      .cmd_bank            (cmd_stage_bank),
      .cmd_addr            (cmd_stage_addr),
      .cmd_ident_new       (cmd_ident_new),
      .cmd_min_new         (cmd_min_new),
      .cmd_delay_new       (cmd_delay_new),
      .cmd_decrease_new    (cmd_decrease_new),
      .cmd_window_new      (cmd_window_new),
      .cmd_sched_new       (cmd_sched_new),
      .cmd_timer_new       (cmd_timer_new),
      .tmo_write           (tmo_record_push),
      .tmo_bank            (tmo_bank),
      .tmo_addr            (tmo_addr),
      .tmo_ident_new       (tmo_ident_new),
      .tmo_min_new         (tmo_min_new),
      .tmo_delay_new       (tmo_delay_new),
      .tmo_decrease_new    (tmo_decrease_new),
      .tmo_window_new      (tmo_window_new),
      .tmo_sched_new       (tmo_sched_new),
      .tmo_timer_new       (tmo_timer_new),
      .tmo_marks_push      (tmo_marks_push),
      .tmo_marks_bank      (tmo_marks_bank),
      .tmo_marks_addr      (tmo_marks_addr),
      .tmo_marks_new       (tmo_marks),
      .ident_value         (ident_value),
      .fb_min_value        (fb_min_value),
      .fb_delay_value      (fb_delay_value),
      .fb_decrease_value   (fb_decrease_value),
      .window_value        (window_value),
      .sched_value         (sched_value),
      .timer_live_value    (timer_live_value),
      .timer_marks_value   (timer_marks_value),
      .record_wr_valid     (record_wr_valid),
      .record_wr_addr      (record_wr_addr),
      .record_wr_data      (record_wr_data)
  );

  lcc_store_queue_fields #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ)
  ) u_queue_fields (
      .clk             (clk),
      .rst             (rst),
      .fb_stage_event  (fb_stage_event),
      .fb_stage_bank   (fb_stage_bank),
      .fb_stage_addr   (fb_stage_addr),
      .enq_stage_valid (enq_stage_valid),
      .enq_stage_accept(enq_stage_accept),
      .enq_stage_bank  (enq_stage_bank),
      .enq_stage_addr  (enq_stage_addr),
      .rel_stage_valid (rel_stage_valid),
      .rel_stage_stale (rel_stage_stale),
      .rel_stage_bank  (rel_stage_bank),
      .rel_stage_addr  (rel_stage_addr),
      .rel_profile_3   (rel_profile_3),
      .queue_rd_data   (queue_rd_data),
      .pacing_rd_data  (pacing_rd_data),
      .path_rd_data    (path_rd_data),
      .fb_pace_valid   (fb_pace_valid),
      .fb_pace_new     (fb_pace),
      .fb_row_new      (fb_row_out),
      .enq_head_new    (enq_head_new),
      .enq_tail_new    (enq_tail_new),
      .enq_pending_new (enq_pending_new),
      .rel_head_new    (rel_head_new),
      .rel_pending_new (rel_pending_out),
      .rel_release_new (rel_release_new),
      .cmd_write_queue (cmd_write_queue),
      .cmd_write_pacing(cmd_write_pacing),
      .cmd_write_row   (cmd_write_row),
      .cmd_bank        (cmd_stage_bank),
      .cmd_addr        (cmd_stage_addr),
      .cmd_head_new    (cmd_head_new),
      .cmd_tail_new    (cmd_tail_new),
      .cmd_pace_new    (cmd_pace_new),
      .cmd_release_new (cmd_release_new),
      .cmd_row_new     (cmd_row),
      .tmo_row_push    (tmo_row_push),
      .tmo_row_bank    (tmo_row_bank),
      .tmo_row_addr    (tmo_row_addr),
      .tmo_row_new     (tmo_row),
      .head_value      (head_value),
      .enq_tail_value  (enq_tail_value),
      .pending_value   (pending_value),
      .pace_value      (pace_value),
      .release_value   (release_value),
      .path_value      (path_value),
      .queue_wr_valid  (queue_wr_valid),
      .queue_wr_addr   (queue_wr_addr),
      .queue_wr_data   (queue_wr_data),
      .pacing_wr_valid (pacing_wr_valid),
      .pacing_wr_addr  (pacing_wr_addr),
      .pacing_wr_data  (pacing_wr_data),
      .path_wr_valid   (path_wr_valid),
      .path_wr_addr    (path_wr_addr),
      .path_wr_data    (path_wr_data)
  );

endmodule
