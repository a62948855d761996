module lcc_store_maint #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096
) (
    clk,
    rst,
    init_done,
    now_ns,
    profile_select,
    profile_buffer0,
    profile_buffer1,
    s_cmd_valid,
    s_cmd_ready,
    s_cmd_op,
    s_cmd_conn,
    s_cmd_class,
    cmd_done,
    cmd_refused,
    cmd_read_data,
    op_pending,
    op_conn,
    op_issue,
    scrub_issue,
    scrub_issue_bank,
    scrub_issue_addr,
    count_raised,
    record_rd_data,
    queue_rd_data,
    pacing_rd_data,
    path_rd_data,
    write_record,
    write_queue,
    write_pacing,
    write_row,
    write_bank,
    write_addr,
    ident_new,
    min_new,
    delay_new,
    decrease_new,
    window_new,
    sched_new,
    head_new,
    tail_new,
    pace_new,
    release_new,
    row_new,
    timer_new,
    open_insert_valid,
    open_insert_node,
    open_insert_tick,
    link_busy,
    link_rd_data,
    flush_credit_ok,
    walk_read,
    walk_data,
    walk_node,
    walk_conn,
    walk_length,
    walk_busy
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"

  input wire clk;
  input wire rst;
  input wire init_done;
  input wire [31:0] now_ns;
  input wire [NUM_CLASSES-1:0] profile_select;
  input wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer0;
  input wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer1;
  input wire s_cmd_valid;
  output wire s_cmd_ready;
  input wire [1:0] s_cmd_op;
  input wire [CONN_FIELD_WIDTH-1:0] s_cmd_conn;
  input wire [CLASS_WIDTH-1:0] s_cmd_class;
  output wire cmd_done;
  output wire cmd_refused;
  output wire [CONN_DATA_WORDS*32-1:0] cmd_read_data;
  output wire op_pending;
  output wire [CONN_BITS-1:0] op_conn;
  input wire op_issue;
  input wire scrub_issue;
  input wire [BANK_WIDTH-1:0] scrub_issue_bank;
  input wire [ADDR_WIDTH-1:0] scrub_issue_addr;
  output wire count_raised;
  input wire [NUM_BANKS*RECORD_WIDTH-1:0] record_rd_data;
  input wire [NUM_BANKS*QUEUE_WIDTH-1:0] queue_rd_data;
  input wire [NUM_BANKS*PACING_WIDTH-1:0] pacing_rd_data;
  input wire [NUM_BANKS*ROW_WIDTH-1:0] path_rd_data;
  output wire write_record;
  output wire write_queue;
  output wire write_pacing;
  output wire write_row;
  output wire [BANK_WIDTH-1:0] write_bank;
  output wire [ADDR_WIDTH-1:0] write_addr;
  output wire [IDENT_WIDTH-1:0] ident_new;
  output wire [MIN_WIDTH-1:0] min_new;
  output wire [DELAY_WIDTH-1:0] delay_new;
  output wire [DECREASE_WIDTH-1:0] decrease_new;
  output wire [WINDOW_WIDTH-1:0] window_new;
  output wire [SCHED_WIDTH-1:0] sched_new;
  output wire [HEAD_WIDTH-1:0] head_new;
  output wire [POOL_WIDTH-1:0] tail_new;
  output wire [PACE_WIDTH-1:0] pace_new;
  output wire [31:0] release_new;
  output reg [ROW_WIDTH-1:0] row_new;
  output wire [TIMER_WIDTH-1:0] timer_new;
  output wire open_insert_valid;
  output wire [NODE_WIDTH-1:0] open_insert_node;
  output wire [TIMER_TICK_WIDTH-1:0] open_insert_tick;
  input wire link_busy;
  input wire [LINK_WIDTH-1:0] link_rd_data;
  input wire flush_credit_ok;
  output wire walk_read;
  output wire walk_data;
  output wire [POOL_WIDTH-1:0] walk_node;
  output wire [CONN_BITS-1:0] walk_conn;
  output wire [LENGTH_WIDTH-1:0] walk_length;
  output wire walk_busy;

  // command intake
  reg cmd_busy_reg;
  reg cmd_pending_reg;
  reg [1:0] cmd_op_reg;
  reg [CONN_BITS-1:0] cmd_conn_reg;
  reg [2:0] cmd_class_reg;
  reg [31:0] cmd_time_reg;

  assign s_cmd_ready = !cmd_busy_reg && init_done;
  assign op_pending  = cmd_pending_reg;
  assign op_conn     = cmd_conn_reg;

  wire cmd_accept_in = s_cmd_valid && s_cmd_ready;
  wire cmd_in_range = {1'b0, s_cmd_conn} < NUM_CONN[CONN_FIELD_WIDTH:0];

  always @(posedge clk) begin
    if (rst) begin
      cmd_busy_reg    <= 1'b0;
      cmd_pending_reg <= 1'b0;
    end else begin
      if (cmd_accept_in && cmd_in_range) begin
        cmd_pending_reg <= 1'b1;
      end else if (op_issue) begin
        cmd_pending_reg <= 1'b0;
      end
      if (cmd_accept_in) cmd_busy_reg <= 1'b1;
      else if (cmd_done || cmd_refused) cmd_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cmd_accept_in) begin
      cmd_op_reg    <= s_cmd_op;
      cmd_conn_reg  <= s_cmd_conn[CONN_BITS-1:0];
      cmd_class_reg <= s_cmd_class;
      cmd_time_reg  <= now_ns[31:0];
    end
  end

  localparam [31:0] RELEASE_SCRUB_AGE = 32'h4000_0000;
  localparam [DECREASE_WIDTH-1:0] DECREASE_SCRUB_AGE = 14'h1000;
  localparam [DECREASE_WIDTH-1:0] DECREASE_OPEN_AGE = 14'h2000;
  localparam WINDOW_AHEAD_BITS = 8;

  // stages
  reg cmd_valid_reg[1:3];
  reg [1:0] cmd_stage_op_reg[1:3];
  reg cmd_refuse_reg;
  reg [CONN_DATA_WORDS*32-1:0] cmd_read_reg;

  // scrub stages
  reg scrub_valid_reg[1:2];
  reg [BANK_WIDTH-1:0] scrub_bank_reg[1:2];
  reg [ADDR_WIDTH-1:0] scrub_addr_reg[1:2];
  reg [31:0] scrub_time_reg[1:2];
  reg scrub_raised_reg;

  always @(posedge clk) begin
    scrub_valid_reg[1] <= scrub_issue;
    scrub_valid_reg[2] <= scrub_valid_reg[1];
    scrub_bank_reg[1]  <= scrub_issue_bank;
    scrub_bank_reg[2]  <= scrub_bank_reg[1];
    scrub_addr_reg[1]  <= scrub_issue_addr;
    scrub_addr_reg[2]  <= scrub_addr_reg[1];
    scrub_time_reg[1]  <= now_ns;
    scrub_time_reg[2]  <= scrub_time_reg[1];
    if (rst) begin
      scrub_valid_reg[1] <= 1'b0;
      scrub_valid_reg[2] <= 1'b0;
    end
  end

  // the stage 2 op is a command or a SCRUB, never both
  wire scrub_at_data = scrub_valid_reg[2];
  wire [BANK_WIDTH-1:0] cmd_stage_bank = scrub_at_data ? scrub_bank_reg[2] :
      cmd_conn_reg[BANK_WIDTH-1:0];
  wire [ADDR_WIDTH-1:0] cmd_stage_addr = scrub_at_data ? scrub_addr_reg[2] :
      cmd_conn_reg[CONN_BITS-1:BANK_WIDTH];
  wire [RECORD_WIDTH-1:0] cmd_rd_record = record_rd_data[cmd_stage_bank*RECORD_WIDTH+:RECORD_WIDTH];
  wire [QUEUE_WIDTH-1:0] cmd_rd_queue = queue_rd_data[cmd_stage_bank*QUEUE_WIDTH+:QUEUE_WIDTH];
  wire [PACING_WIDTH-1:0] cmd_rd_pacing = pacing_rd_data[cmd_stage_bank*PACING_WIDTH+:PACING_WIDTH];
  wire [ROW_WIDTH-1:0] cmd_rd_row = path_rd_data[cmd_stage_bank*ROW_WIDTH+:ROW_WIDTH];
  wire [PW-1:0] cmd_profile = profile_of(
      cmd_class_reg, profile_select, profile_buffer0, profile_buffer1
  );

  // stage 2 decision
  wire [RECORD_WIDTH-1:0] cmd_rec = cmd_rd_record;
  wire cmd_active = cmd_rec[0];
  wire [7:0] cmd_generation = cmd_rec[8:1];
  wire cmd_incarnation = cmd_rec[12];
  wire [1:0] cmd_linked = cmd_rec[SCHED_LSB+2+:2];
  wire [COUNT_WIDTH-1:0] cmd_pending = cmd_rd_queue[2*POOL_WIDTH+LENGTH_WIDTH+:COUNT_WIDTH];
  wire cmd_at_data = cmd_valid_reg[2];
  wire cmd_is_open = cmd_stage_op_reg[2] == CMD_OPEN;
  wire cmd_is_close = cmd_stage_op_reg[2] == CMD_CLOSE;
  wire cmd_open_ok = cmd_is_open && !cmd_active && !cmd_linked[!cmd_incarnation];
  wire cmd_close_ok = cmd_is_close && cmd_active;
  wire cmd_refuse_2 = cmd_at_data && ((cmd_is_open && !cmd_open_ok) || (cmd_is_close && !cmd_close_ok) ||
      cmd_stage_op_reg[2] == CMD_NONE);
  wire [21:0] cmd_cwnd_init = clamp_cwnd(
      cmd_profile[PROFILE_CWND_INIT_LSB+:CWND_WIDTH], cmd_profile
  );
  wire [31:0] cmd_pace_min = cmd_profile[PROFILE_PACE_MIN_LSB+:PACE_WIDTH];
  wire [DECREASE_WIDTH-1:0] cmd_last_decrease =
      cmd_time_reg[TIMER_TICK_SHIFT+:DECREASE_WIDTH] - DECREASE_OPEN_AGE;
  wire [IDENT_WIDTH-1:0] cmd_ident_new = cmd_is_open ?
      {!cmd_incarnation, cmd_class_reg, cmd_generation + 8'd1, 1'b1} :
      {cmd_incarnation, cmd_rec[9+:3], cmd_generation + 8'd1, 1'b0};

  always @* begin : l_cmd_row
    integer slot_index;
    row_new = {ROW_WIDTH{1'b0}};
    for (slot_index = 0; slot_index < NUM_PATHS; slot_index = slot_index + 1) begin
      row_new[slot_index*SLOT_WIDTH+SLOT_SCORE_LSB+:SCORE_WIDTH] =
          cmd_profile[PROFILE_SCORE_INIT_LSB+:SCORE_WIDTH];
    end
  end

  // values written by an open or a close
  wire cmd_write_record = cmd_at_data && (cmd_open_ok || cmd_close_ok);
  wire cmd_write_all = cmd_at_data && cmd_open_ok;
  wire [MIN_WIDTH-1:0] cmd_min_new = cmd_is_open ? {MIN_WIDTH{1'b0}} : cmd_rec[MIN_LSB+:MIN_WIDTH];
  wire [DELAY_WIDTH-1:0] cmd_delay_new = cmd_is_open ? {DELAY_WIDTH{1'b0}} :
      cmd_rec[DELAY_LSB+:DELAY_WIDTH];
  wire [DECREASE_WIDTH-1:0] cmd_decrease_new = cmd_is_open ? cmd_last_decrease :
      cmd_rec[DECREASE_LSB+:DECREASE_WIDTH];
  wire [WINDOW_WIDTH-1:0] cmd_window_new = cmd_is_open ? {44'd0, cmd_cwnd_init} :
      cmd_rec[WINDOW_LSB+:WINDOW_WIDTH];

  // Stored times as a SCRUB leaves them. A READ returns them the same way,
  // at its own time, without writing them.
  wire [31:0] scrub_time = scrub_at_data ? scrub_time_reg[2] : cmd_time_reg;
  wire [31:0] stored_release = cmd_rd_pacing[32+:32];
  wire [31:0] stored_pace = cmd_rd_pacing[0+:32];
  wire [DECREASE_WIDTH-1:0] stored_decrease = cmd_rec[DECREASE_LSB+:DECREASE_WIDTH];
  wire [RTT_WIDTH-1:0] stored_min_rtt = cmd_rec[MIN_LSB+:RTT_WIDTH];
  wire [MIN_START_WIDTH-1:0] stored_min_start = cmd_rec[MIN_LSB+RTT_WIDTH+:MIN_START_WIDTH];
  wire [31:0] release_age = scrub_time - stored_release;
  wire [DECREASE_WIDTH-1:0] scrub_tick = scrub_time[TIMER_TICK_SHIFT+:DECREASE_WIDTH];
  wire [DECREASE_WIDTH-1:0] decrease_age = scrub_tick - stored_decrease;
  wire [MIN_START_WIDTH-1:0] window_age =
      scrub_time[MIN_START_SHIFT+:MIN_START_WIDTH] - stored_min_start;
  wire release_stale = cmd_active && release_age >= RELEASE_SCRUB_AGE &&
      release_age < 2 * RELEASE_SCRUB_AGE;
  wire decrease_stale = cmd_active && decrease_age >= DECREASE_SCRUB_AGE;
  // A READ's time can precede that of feedback applied before it, so a window
  // that starts up to 256 units after the READ's time reads as current.
  wire window_ahead = &window_age[MIN_START_WIDTH-1-:WINDOW_AHEAD_BITS];
  wire window_stale = cmd_active && stored_min_rtt != {RTT_WIDTH{1'b0}} &&
      window_age[MIN_START_WIDTH-1] && !window_ahead;
  wire scrub_write = scrub_at_data && (release_stale || decrease_stale || window_stale);

  wire [31:0] scrub_release = release_stale ? scrub_time - RELEASE_SCRUB_AGE : stored_release;
  wire [DECREASE_WIDTH-1:0] scrub_decrease = decrease_stale ?
      scrub_tick - DECREASE_SCRUB_AGE : stored_decrease;
  wire [MIN_WIDTH-1:0] scrub_min = {
    stored_min_start, window_stale ? {RTT_WIDTH{1'b0}} : stored_min_rtt
  };

  always @(posedge clk) begin
    scrub_raised_reg <= scrub_write;
    if (rst) scrub_raised_reg <= 1'b0;
  end

  assign count_raised = scrub_raised_reg;

  // values of the op at stage 2
  assign write_record = cmd_write_record || scrub_write;
  assign write_queue = cmd_write_record;
  assign write_pacing = cmd_write_all || scrub_write;
  assign write_row = cmd_write_all;
  assign write_bank = cmd_stage_bank;
  assign write_addr = cmd_stage_addr;
  assign ident_new = scrub_at_data ? cmd_rec[IDENT_LSB+:IDENT_WIDTH] : cmd_ident_new;
  assign min_new = scrub_at_data ? scrub_min : cmd_min_new;
  assign delay_new = scrub_at_data ? cmd_rec[DELAY_LSB+:DELAY_WIDTH] : cmd_delay_new;
  assign decrease_new = scrub_at_data ? scrub_decrease : cmd_decrease_new;
  assign window_new = scrub_at_data ? cmd_rec[WINDOW_LSB+:WINDOW_WIDTH] : cmd_window_new;
  assign sched_new = scrub_at_data ? cmd_rec[SCHED_LSB+:SCHED_WIDTH] : {cmd_linked, STATE_IDLE};
  assign head_new = cmd_rd_queue[0+:HEAD_WIDTH];
  assign tail_new = cmd_rd_queue[HEAD_WIDTH+:POOL_WIDTH];
  assign pace_new = scrub_at_data ? stored_pace : cmd_pace_min;
  assign release_new = scrub_at_data ? scrub_release : cmd_time_reg;

  // An open starts the timer fields afresh and puts the timer node of the
  // new incarnation in the wheel, unless that node is still held, in which
  // case its next fire serves the new connection.
  wire [TIMER_WIDTH-1:0] cmd_timer = cmd_rec[TIMER_LSB+:TIMER_WIDTH];
  wire [1:0] cmd_timer_linked = cmd_timer[TIMER_LINKED_LSB+:2];
  wire [TIMER_TICK_WIDTH-1:0] cmd_first_due = cmd_time_reg[TIMER_TICK_SHIFT+:TIMER_TICK_WIDTH] + {
    {(TIMER_TICK_WIDTH - RTO_WIDTH) {1'b0}}, cmd_profile[PROFILE_RTO_MIN_LSB+:RTO_WIDTH]
  };
  reg [TIMER_WIDTH-1:0] cmd_timer_open;

  always @* begin
    cmd_timer_open = {TIMER_WIDTH{1'b0}};
    cmd_timer_open[TIMER_DUE_LSB+:TIMER_TICK_WIDTH] = cmd_first_due;
    cmd_timer_open[TIMER_LINKED_LSB+:2] = cmd_timer_linked | (2'b01 << !cmd_incarnation);
  end

  assign timer_new = cmd_write_all ? cmd_timer_open : cmd_timer;
  assign open_insert_valid = cmd_write_all && !cmd_timer_linked[!cmd_incarnation];
  assign open_insert_node = {!cmd_incarnation, cmd_conn_reg};
  assign open_insert_tick = cmd_first_due;

  // read result
  wire [31:0] cmd_word0 = {4'd0, cmd_pending, 1'b0, cmd_rec[SCHED_LSB+:2], cmd_rec[12:0]};
  wire [PW-1:0] cmd_conn_profile = profile_of(
      cmd_rec[9+:3], profile_select, profile_buffer0, profile_buffer1
  );
  wire [TIMER_WIDTH-1:0] cmd_read_timer = cmd_rec[TIMER_LSB+:TIMER_WIDTH];
  reg [SLOT_MASK_WIDTH-1:0] cmd_read_exposed;
  reg [SLOT_MASK_WIDTH-1:0] cmd_read_heard;

  // slot marks kept in the path row
  always @* begin : l_read_marks
    integer slot;
    cmd_read_exposed = {SLOT_MASK_WIDTH{1'b0}};
    cmd_read_heard   = {SLOT_MASK_WIDTH{1'b0}};
    for (slot = 0; slot < NUM_PATHS; slot = slot + 1) begin
      cmd_read_exposed[slot] = cmd_rd_row[slot*SLOT_WIDTH+SLOT_EXPOSED_BIT];
      cmd_read_heard[slot]   = cmd_rd_row[slot*SLOT_WIDTH+SLOT_HEARD_BIT];
    end
  end

  wire [CONN_DATA_WORDS*32-1:0] cmd_read_value = {
    12'd0,
    cmd_read_timer[TIMER_DUE_LSB+:TIMER_TICK_WIDTH],
    cmd_read_timer[TIMER_BOUNDARY_OLD_LSB+:32],
    cmd_read_timer[TIMER_BOUNDARY_LSB+:32],
    cmd_read_exposed,
    cmd_read_timer[TIMER_CARRIED_LSB+:SLOT_MASK_WIDTH],
    cmd_read_heard,
    4'd0,
    cmd_read_timer[TIMER_LINKED_LSB+:2],
    cmd_read_timer[TIMER_PROBE_NEXT_LSB+:4],
    cmd_read_timer[TIMER_FIRE_COUNT_LSB+:FIRE_COUNT_WIDTH],
    cmd_read_timer[TIMER_PROGRESS_BIT],
    cmd_read_timer[TIMER_BACKOFF_LSB+:BACKOFF_WIDTH],
    10'd0,
    cmd_read_timer[TIMER_INFLIGHT_OLD_LSB+:CWND_WIDTH],
    scrub_release,
    clamp_pace(cmd_rd_pacing[0+:32], cmd_conn_profile),
    cmd_rec[WINDOW_LSB+44+:16],
    cmd_rec[DELAY_LSB+24+:16],
    12'd0,
    scrub_min[0+:RTT_WIDTH],
    8'd0,
    clamp_srtt(cmd_rec[DELAY_LSB+:24], cmd_conn_profile),
    10'd0,
    cmd_rec[WINDOW_LSB+22+:22] + cmd_read_timer[TIMER_INFLIGHT_OLD_LSB+:CWND_WIDTH],
    10'd0,
    clamp_cwnd(cmd_rec[WINDOW_LSB+:22], cmd_conn_profile),
    cmd_word0
  };

  always @(posedge clk) begin
    cmd_valid_reg[1]    <= op_issue;
    cmd_valid_reg[2]    <= cmd_valid_reg[1];
    cmd_valid_reg[3]    <= cmd_valid_reg[2];
    cmd_stage_op_reg[1] <= cmd_op_reg;
    cmd_stage_op_reg[2] <= cmd_stage_op_reg[1];
    cmd_stage_op_reg[3] <= cmd_stage_op_reg[2];
    cmd_refuse_reg      <= (cmd_accept_in && !cmd_in_range) || cmd_refuse_2;
    if (cmd_valid_reg[2]) cmd_read_reg <= cmd_read_value;
    if (rst) begin
      cmd_valid_reg[1] <= 1'b0;
      cmd_valid_reg[2] <= 1'b0;
      cmd_valid_reg[3] <= 1'b0;
      cmd_refuse_reg   <= 1'b0;
    end
  end

  // close flush walker
  reg                     walk_active_reg;
  reg  [   CONN_BITS-1:0] walk_conn_reg;
  reg  [  POOL_WIDTH-1:0] walk_node_reg;
  reg  [LENGTH_WIDTH-1:0] walk_length_reg;
  reg  [ COUNT_WIDTH-1:0] walk_remaining_reg;
  reg  [             1:0] walk_wait_reg;
  reg                     walk_done_reg;
  reg                     cmd_close_done_reg;
  wire                    walk_start = cmd_at_data && cmd_close_ok && cmd_pending != 0;

  // The walker reads the link array only in a cycle that REL leaves free.
  assign walk_read = walk_active_reg && walk_wait_reg == 2'd0 && !link_busy && flush_credit_ok;
  assign walk_data = walk_wait_reg == 2'd2;
  assign walk_node = walk_node_reg;
  assign walk_conn = walk_conn_reg;
  assign walk_length = walk_length_reg;
  // A close at stage 1 or 2 counts as busy too, since a timeout operation
  // issued then would put its probe ahead of the close's rejects.
  assign walk_busy = walk_active_reg || (cmd_valid_reg[1] && cmd_stage_op_reg[1] == CMD_CLOSE) ||
      (cmd_valid_reg[2] && cmd_stage_op_reg[2] == CMD_CLOSE);

  always @(posedge clk) begin
    walk_done_reg <= 1'b0;
    if (rst) begin
      walk_active_reg <= 1'b0;
      walk_wait_reg   <= 2'd0;
    end else if (walk_start) begin
      walk_active_reg    <= 1'b1;
      walk_conn_reg      <= cmd_conn_reg;
      walk_node_reg      <= cmd_rd_queue[0+:POOL_WIDTH];
      walk_length_reg    <= cmd_rd_queue[POOL_WIDTH+:LENGTH_WIDTH];
      walk_remaining_reg <= cmd_pending;
      walk_wait_reg      <= 2'd0;
    end else if (walk_active_reg) begin
      if (walk_read) begin
        walk_wait_reg <= 2'd1;
      end else if (walk_wait_reg == 2'd1) begin
        walk_wait_reg <= 2'd2;
      end else if (walk_data) begin
        walk_wait_reg      <= 2'd0;
        walk_node_reg      <= link_rd_data[0+:POOL_WIDTH];
        walk_length_reg    <= link_rd_data[POOL_WIDTH+:LENGTH_WIDTH];
        walk_remaining_reg <= walk_remaining_reg - 1'b1;
        if (walk_remaining_reg == 1) begin
          walk_active_reg <= 1'b0;
          walk_done_reg   <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    cmd_close_done_reg <= cmd_at_data && cmd_close_ok && cmd_pending == 0;
    if (rst) cmd_close_done_reg <= 1'b0;
  end

  // a refused command completes with done and refused together
  assign cmd_done = (cmd_valid_reg[3] && cmd_stage_op_reg[3] != CMD_CLOSE) || cmd_refuse_reg ||
      cmd_close_done_reg || walk_done_reg;
  assign cmd_refused = cmd_refuse_reg;
  assign cmd_read_data = cmd_read_reg;

endmodule
