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
    s_enq_earlier,
    intake_earlier,
    s_fb_valid,
    s_fb_ready,
    s_fb_data,
    s_fb_behind,
    s_fb_hold,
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
    out_credit_two,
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
  // the arrival was taken before the pending command started, and a request
  // of its connection taken before it is still in the intake
  input wire s_enq_earlier;
  input wire intake_earlier;
  input wire s_fb_valid;
  output wire s_fb_ready;
  input wire [159:0] s_fb_data;
  input wire s_fb_behind;
  output wire s_fb_hold;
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
  // room for two ENQ and two REL records, for an op picked beside one
  // that reserves
  input wire [1:0] out_credit_two;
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

  // bank reads
  wire [NUM_BANKS*RECORD_WIDTH-1:0] record_rd_data;
  wire [NUM_BANKS*QUEUE_WIDTH-1:0] queue_rd_data;
  wire [NUM_BANKS*PACING_WIDTH-1:0] pacing_rd_data;
  wire [NUM_BANKS*ROW_WIDTH-1:0] path_rd_data;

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
      .s_enq_earlier    (s_enq_earlier),
      .intake_earlier   (intake_earlier),
      .s_fb_valid       (s_fb_valid),
      .s_fb_ready       (s_fb_ready),
      .s_fb_data        (s_fb_data),
      .s_fb_behind      (s_fb_behind),
      .s_fb_hold        (s_fb_hold),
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
      .out_credit_two   (out_credit_two),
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
  wire walk_read;
  wire walk_data;
  wire [POOL_WIDTH-1:0] walk_node;
  wire [CONN_BITS-1:0] walk_conn;
  wire [LENGTH_WIDTH-1:0] walk_length;
  wire [LINK_WIDTH-1:0] link_rd_data;
  wire link_busy;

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
      .path_rd_data     (path_rd_data),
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
      .link_busy        (link_busy),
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

  // bank arrays, FB, ENQ and REL pipelines and field groups
  wire fb_insert_push;
  wire fb_insert_cancel;
  wire [INSERT_ENTRY_WIDTH-1:0] fb_insert_data;
  wire [NUM_COUNTERS-1:0] fb_count;
  wire [1:0] release_out_cancel;
  wire [1:0] release_out_push;
  wire [127:0] release_out_push_data;
  wire [1:0] release_free_valid;
  wire [2*POOL_WIDTH-1:0] release_free_node;
  wire [1:0] release_insert_push;
  wire [1:0] release_insert_cancel;
  wire [2*INSERT_ENTRY_WIDTH-1:0] release_insert_data;
  wire [NUM_COUNTERS-1:0] release_count;

  lcc_store_datapath #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ),
      .MP_EN    (MP_EN),
      .TRIM_EN  (TRIM_EN)
  ) u_datapath (
      .clk                  (clk),
      .rst                  (rst),
      .init_done            (banks_init_done),
      .now_ns               (now_ns[31:0]),
      .rtt_horizon          (rtt_horizon),
      .profile_select       (profile_select),
      .profile_buffer0      (profile_buffer0),
      .profile_buffer1      (profile_buffer1),
      .bank_rd_en           (bank_rd_en),
      .bank_rd_addr         (bank_rd_addr),
      .record_rd_data       (record_rd_data),
      .queue_rd_data        (queue_rd_data),
      .pacing_rd_data       (pacing_rd_data),
      .path_rd_data         (path_rd_data),
      .fb_issue             (fb_issue),
      .fb_issue_bank        (fb_issue_bank),
      .fb_issue_data        (fb_issue_data),
      .fb_issue_sequence    (fb_issue_sequence),
      .enq_issue            (enq_issue),
      .enq_issue_bank       (enq_issue_bank),
      .enq_issue_entry      (enq_issue_entry),
      .rel_issue            (rel_issue),
      .rel_issue_bank       (rel_issue_bank),
      .rel_issue_node       (rel_issue_node),
      .link_busy            (link_busy),
      .walk_read            (walk_read),
      .walk_node            (walk_node),
      .link_rd_data         (link_rd_data),
      .cmd_write_record     (cmd_write_record),
      .cmd_write_queue      (cmd_write_queue),
      .cmd_write_pacing     (cmd_write_pacing),
      .cmd_write_row        (cmd_write_row),
      .cmd_stage_bank       (cmd_stage_bank),
      .cmd_stage_addr       (cmd_stage_addr),
      .cmd_ident_new        (cmd_ident_new),
      .cmd_min_new          (cmd_min_new),
      .cmd_delay_new        (cmd_delay_new),
      .cmd_decrease_new     (cmd_decrease_new),
      .cmd_window_new       (cmd_window_new),
      .cmd_sched_new        (cmd_sched_new),
      .cmd_head_new         (cmd_head_new),
      .cmd_tail_new         (cmd_tail_new),
      .cmd_pace_new         (cmd_pace_new),
      .cmd_release_new      (cmd_release_new),
      .cmd_row              (cmd_row),
      .cmd_timer_new        (cmd_timer_new),
      .tmo_row_push         (tmo_row_push),
      .tmo_row_bank         (tmo_row_bank),
      .tmo_row_addr         (tmo_row_addr),
      .tmo_row              (tmo_row),
      .tmo_marks_push       (tmo_marks_push),
      .tmo_marks_bank       (tmo_marks_bank),
      .tmo_marks_addr       (tmo_marks_addr),
      .tmo_marks            (tmo_marks),
      .tmo_record_push      (tmo_record_push),
      .tmo_bank             (tmo_bank),
      .tmo_addr             (tmo_addr),
      .tmo_ident_new        (tmo_ident_new),
      .tmo_min_new          (tmo_min_new),
      .tmo_delay_new        (tmo_delay_new),
      .tmo_decrease_new     (tmo_decrease_new),
      .tmo_window_new       (tmo_window_new),
      .tmo_sched_new        (tmo_sched_new),
      .tmo_timer_new        (tmo_timer_new),
      .fb_insert_push       (fb_insert_push),
      .fb_insert_cancel     (fb_insert_cancel),
      .fb_insert_data       (fb_insert_data),
      .fb_count             (fb_count),
      .fb_window_valid      (fb_window_valid),
      .fb_window_sequence   (fb_window_sequence),
      .release_out_cancel   (release_out_cancel),
      .release_out_push     (release_out_push),
      .release_out_push_data(release_out_push_data),
      .release_free_valid   (release_free_valid),
      .release_free_node    (release_free_node),
      .release_insert_push  (release_insert_push),
      .release_insert_cancel(release_insert_cancel),
      .release_insert_data  (release_insert_data),
      .release_count        (release_count)
  );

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
