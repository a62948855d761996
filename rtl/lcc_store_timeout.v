module lcc_store_timeout #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096,
    parameter MP_EN     = 1
) (
    clk,
    rst,
    init_done,
    wheel_init_done,
    now_ns,
    profile_select,
    profile_buffer0,
    profile_buffer1,
    open_insert_valid,
    open_insert_node,
    open_insert_tick,
    op_pending,
    op_conn,
    op_issue,
    record_rd_data,
    queue_rd_data,
    pacing_rd_data,
    path_rd_data,
    row_push,
    row_bank,
    row_addr,
    row_new,
    marks_push,
    marks_bank,
    marks_addr,
    marks_new,
    record_push,
    record_bank,
    record_addr,
    ident_new,
    min_new,
    delay_new,
    decrease_new,
    window_new,
    sched_new,
    timer_new,
    probe_push,
    probe_cancel,
    probe_record,
    schedule_push,
    schedule_cancel,
    schedule_data,
    count_timeout,
    count_probe,
    path_timeouts,
    in_flight
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"

  localparam SCHEDULE_WIDTH = NODE_WIDTH + TIME32_WIDTH + CLASS_WIDTH;

  input wire clk;
  input wire rst;
  input wire init_done;
  output wire wheel_init_done;
  input wire [63:0] now_ns;
  input wire [NUM_CLASSES-1:0] profile_select;
  input wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer0;
  input wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer1;
  input wire open_insert_valid;
  input wire [NODE_WIDTH-1:0] open_insert_node;
  input wire [TIMER_TICK_WIDTH-1:0] open_insert_tick;
  output wire op_pending;
  output wire [CONN_BITS-1:0] op_conn;
  input wire op_issue;
  input wire [NUM_BANKS*RECORD_WIDTH-1:0] record_rd_data;
  input wire [NUM_BANKS*QUEUE_WIDTH-1:0] queue_rd_data;
  input wire [NUM_BANKS*PACING_WIDTH-1:0] pacing_rd_data;
  input wire [NUM_BANKS*ROW_WIDTH-1:0] path_rd_data;
  output wire row_push;
  output wire [BANK_WIDTH-1:0] row_bank;
  output wire [ADDR_WIDTH-1:0] row_addr;
  output wire [ROW_WIDTH-1:0] row_new;
  output wire marks_push;
  output wire [BANK_WIDTH-1:0] marks_bank;
  output wire [ADDR_WIDTH-1:0] marks_addr;
  output wire [TIMER_MARKS_WIDTH-1:0] marks_new;
  output wire record_push;
  output wire [BANK_WIDTH-1:0] record_bank;
  output wire [ADDR_WIDTH-1:0] record_addr;
  output wire [IDENT_WIDTH-1:0] ident_new;
  output wire [MIN_WIDTH-1:0] min_new;
  output wire [DELAY_WIDTH-1:0] delay_new;
  output wire [DECREASE_WIDTH-1:0] decrease_new;
  output wire [WINDOW_WIDTH-1:0] window_new;
  output wire [SCHED_WIDTH-1:0] sched_new;
  output wire [TIMER_WIDTH-1:0] timer_new;
  output wire probe_push;
  output wire probe_cancel;
  output wire [TXGNT_WIDTH-1:0] probe_record;
  output wire schedule_push;
  output wire schedule_cancel;
  output wire [SCHEDULE_WIDTH-1:0] schedule_data;
  output wire count_timeout;
  output wire count_probe;
  output wire [PATH_COUNT_WIDTH-1:0] path_timeouts;
  output wire in_flight;

  localparam TIMEOUT_LATENCY = TIMEOUT_STAGE - DATA_STAGE;

  // timer wheel
  wire fire_valid;
  wire fire_ready;
  wire [NODE_WIDTH-1:0] fire_node;
  wire timer_insert_valid;
  wire [NODE_WIDTH-1:0] timer_insert_node;
  wire [TIMER_TICK_WIDTH-1:0] timer_insert_tick;

  /* verilator lint_off PINCONNECTEMPTY */
  lcc_timer_wheel #(
      .NUM_CONN(NUM_CONN)
  ) u_wheel (
      .clk           (clk),
      .rst           (rst),
      .init_done     (wheel_init_done),
      .now_ns        (now_ns),
      .s_insert_valid(timer_insert_valid),
      .s_insert_ready(),
      .s_insert_node (timer_insert_node),
      .s_insert_tick (timer_insert_tick),
      .m_fire_valid  (fire_valid),
      .m_fire_ready  (fire_ready),
      .m_fire_node   (fire_node),
      .node_count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // fired node waiting for its issue, and the next one
  // The issue comes late in the cycle, so the fire list pops into the next
  // place whenever it is empty and does not wait for the issue. A node
  // therefore waits in the next place only while the pending one waits.
  reg pending_reg;
  reg [NODE_WIDTH-1:0] pending_node_reg;
  reg next_reg;
  reg [NODE_WIDTH-1:0] next_node_reg;
  wire fire_take = fire_ready && fire_valid;

  assign fire_ready = init_done && !next_reg;
  assign op_pending = pending_reg;
  assign op_conn = pending_node_reg[CONN_BITS-1:0];

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= 1'b0;
      next_reg    <= 1'b0;
    end else if (!pending_reg || op_issue) begin
      pending_reg <= next_reg || fire_take;
      next_reg    <= 1'b0;
    end else if (fire_take) begin
      next_reg <= 1'b1;
    end
    if (next_reg && op_issue) begin
      pending_node_reg <= next_node_reg;
    end else if (fire_take && (!pending_reg || op_issue)) begin
      pending_node_reg <= fire_node;
    end
    if (fire_take && pending_reg && !op_issue) begin
      next_node_reg <= fire_node;
    end
  end

  // stages up to the data stage
  reg valid_reg[1:DATA_STAGE];
  reg [NODE_WIDTH-1:0] node_reg[1:DATA_STAGE];
  reg [7:0] select_reg[1:DATA_STAGE];
  reg [31:0] time_reg[1:DATA_STAGE];

  always @(posedge clk) begin : l_issue_stages
    integer stage;
    valid_reg[1]  <= op_issue;
    node_reg[1]   <= pending_node_reg;
    select_reg[1] <= profile_select;
    time_reg[1]   <= now_ns[31:0];
    for (stage = 2; stage <= DATA_STAGE; stage = stage + 1) begin
      valid_reg[stage]  <= valid_reg[stage-1];
      node_reg[stage]   <= node_reg[stage-1];
      select_reg[stage] <= select_reg[stage-1];
      time_reg[stage]   <= time_reg[stage-1];
    end
    if (rst) begin
      for (stage = 1; stage <= DATA_STAGE; stage = stage + 1) begin
        valid_reg[stage] <= 1'b0;
      end
    end
  end

  // data stage view, read from the arrays, since the operation issued after
  // every older operation of its connection had written them
  wire [CONN_BITS-1:0] data_conn = node_reg[DATA_STAGE][CONN_BITS-1:0];
  wire [BANK_WIDTH-1:0] data_bank = data_conn[BANK_WIDTH-1:0];
  wire [RECORD_WIDTH-1:0] record = record_rd_data[data_bank*RECORD_WIDTH+:RECORD_WIDTH];
  // the operation reads the pending count, the head length and next_release
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_WIDTH-1:0] queue = queue_rd_data[data_bank*QUEUE_WIDTH+:QUEUE_WIDTH];
  wire [PACING_WIDTH-1:0] pacing = pacing_rd_data[data_bank*PACING_WIDTH+:PACING_WIDTH];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_WIDTH-1:0] row = path_rd_data[data_bank*ROW_WIDTH+:ROW_WIDTH];
  wire [PW-1:0] class_profile = profile_of(
      record[IDENT_LSB+9+:CLASS_WIDTH], select_reg[DATA_STAGE], profile_buffer0, profile_buffer1
  );

  wire op_valid;
  wire [CONN_BITS-1:0] op_conn_out;
  wire [CWND_WIDTH-1:0] op_cwnd;
  wire [CWND_WIDTH-1:0] op_inflight;
  wire [CWND_WIDTH-1:0] op_ai_count;
  wire [STATE_WIDTH-1:0] op_state;
  wire row_valid;
  wire [ROW_WIDTH-1:0] row_checked;
  wire [TIMER_WIDTH-1:0] op_timer;
  wire op_probe;
  wire op_schedule;
  wire [TIME32_WIDTH-1:0] op_schedule_time;
  wire op_insert;
  wire [NODE_WIDTH-1:0] op_insert_node;
  wire [TIMER_TICK_WIDTH-1:0] op_insert_tick;

  lcc_timeout_op #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .MP_EN    (MP_EN)
  ) u_op (
      .clk               (clk),
      .rst               (rst),
      .s_valid           (valid_reg[DATA_STAGE]),
      .s_conn            (data_conn),
      .s_node_incarnation(node_reg[DATA_STAGE][CONN_BITS]),
      .s_time            (time_reg[DATA_STAGE]),
      .s_profile         (class_profile),
      .s_active          (record[IDENT_LSB]),
      .s_incarnation     (record[IDENT_LSB+12]),
      .s_cwnd            (record[WINDOW_LSB+:CWND_WIDTH]),
      .s_inflight        (record[WINDOW_LSB+CWND_WIDTH+:CWND_WIDTH]),
      .s_ai_count        (record[WINDOW_LSB+2*CWND_WIDTH+:CWND_WIDTH]),
      .s_srtt            (record[DELAY_LSB+:SRTT_WIDTH]),
      .s_state           (record[SCHED_LSB+:STATE_WIDTH]),
      .s_pending         (queue[2*POOL_WIDTH+LENGTH_WIDTH+:COUNT_WIDTH]),
      .s_head_length     (queue[POOL_WIDTH+:LENGTH_WIDTH]),
      .s_next_release    (pacing[32+:TIME32_WIDTH]),
      .s_row             (row),
      .s_timer           (record[TIMER_LSB+:TIMER_WIDTH]),
      .m_marks           (marks_new),
      .m_row_valid       (row_valid),
      .m_row             (row_checked),
      .m_valid           (op_valid),
      .m_conn            (op_conn_out),
      .m_cwnd            (op_cwnd),
      .m_inflight        (op_inflight),
      .m_ai_count        (op_ai_count),
      .m_state           (op_state),
      .m_timer           (op_timer),
      .m_probe_valid     (op_probe),
      .m_probe_record    (probe_record),
      .m_schedule_valid  (op_schedule),
      .m_schedule_time   (op_schedule_time),
      .m_insert_valid    (op_insert),
      .m_insert_node     (op_insert_node),
      .m_insert_tick     (op_insert_tick),
      .m_count_timeout   (count_timeout),
      .m_count_probe     (count_probe),
      .m_path_timeouts   (path_timeouts)
  );

  // the record groups a timeout operation passes through
  reg [IDENT_WIDTH-1:0] ident_reg[1:TIMEOUT_LATENCY];
  reg [MIN_WIDTH-1:0] min_reg[1:TIMEOUT_LATENCY];
  reg [DELAY_WIDTH-1:0] delay_reg[1:TIMEOUT_LATENCY];
  reg [DECREASE_WIDTH-1:0] decrease_reg[1:TIMEOUT_LATENCY];
  reg [1:0] linked_reg[1:TIMEOUT_LATENCY];
  reg [CLASS_WIDTH-1:0] class_reg[1:TIMEOUT_LATENCY];
  reg open_valid_reg[1:TIMEOUT_LATENCY];
  reg [NODE_WIDTH-1:0] open_node_reg[1:TIMEOUT_LATENCY];
  reg [TIMER_TICK_WIDTH-1:0] open_tick_reg[1:TIMEOUT_LATENCY];
  reg in_flight_reg[1:TIMEOUT_LATENCY];

  always @(posedge clk) begin : l_result_stages
    integer stage;
    ident_reg[1] <= record[IDENT_LSB+:IDENT_WIDTH];
    min_reg[1] <= record[MIN_LSB+:MIN_WIDTH];
    delay_reg[1] <= record[DELAY_LSB+:DELAY_WIDTH];
    decrease_reg[1] <= record[DECREASE_LSB+:DECREASE_WIDTH];
    linked_reg[1] <= record[SCHED_LSB+STATE_WIDTH+:2];
    class_reg[1] <= record[IDENT_LSB+9+:CLASS_WIDTH];
    open_valid_reg[1] <= open_insert_valid;
    open_node_reg[1] <= open_insert_node;
    open_tick_reg[1] <= open_insert_tick;
    in_flight_reg[1] <= valid_reg[DATA_STAGE];
    for (stage = 2; stage <= TIMEOUT_LATENCY; stage = stage + 1) begin
      ident_reg[stage] <= ident_reg[stage-1];
      min_reg[stage] <= min_reg[stage-1];
      delay_reg[stage] <= delay_reg[stage-1];
      decrease_reg[stage] <= decrease_reg[stage-1];
      linked_reg[stage] <= linked_reg[stage-1];
      class_reg[stage] <= class_reg[stage-1];
      open_valid_reg[stage] <= open_valid_reg[stage-1];
      open_node_reg[stage] <= open_node_reg[stage-1];
      open_tick_reg[stage] <= open_tick_reg[stage-1];
      in_flight_reg[stage] <= in_flight_reg[stage-1];
    end
    if (rst) begin
      for (stage = 1; stage <= TIMEOUT_LATENCY; stage = stage + 1) begin
        open_valid_reg[stage] <= 1'b0;
        in_flight_reg[stage]  <= 1'b0;
      end
    end
  end

  wire [CONN_BITS-1:0] row_conn;
  reg  [CONN_BITS-1:0] row_conn_reg;

  always @(posedge clk) row_conn_reg <= data_conn;

  assign row_conn = row_conn_reg;
  assign row_push = row_valid;
  assign row_bank = row_conn[BANK_WIDTH-1:0];
  assign row_addr = row_conn[CONN_BITS-1:BANK_WIDTH];
  assign row_new = row_checked;

  // Boundary, boundary_old and fire_count are final at the data stage. They
  // are pushed there so that feedback issued right behind the operation reads
  // them at its own data stage.
  assign marks_push = valid_reg[DATA_STAGE];
  assign marks_bank = data_bank;
  assign marks_addr = data_conn[CONN_BITS-1:BANK_WIDTH];

  // results at stage 6
  wire incarnation = ident_reg[TIMEOUT_LATENCY][12];

  assign record_push = op_valid;
  assign record_bank = op_conn_out[BANK_WIDTH-1:0];
  assign record_addr = op_conn_out[CONN_BITS-1:BANK_WIDTH];
  assign ident_new = ident_reg[TIMEOUT_LATENCY];
  assign min_new = min_reg[TIMEOUT_LATENCY];
  assign delay_new = delay_reg[TIMEOUT_LATENCY];
  assign decrease_new = decrease_reg[TIMEOUT_LATENCY];
  assign window_new = {op_ai_count, op_inflight, op_cwnd};
  assign sched_new = {linked_reg[TIMEOUT_LATENCY] | ({1'b0, op_schedule} << incarnation), op_state};
  assign timer_new = op_timer;

  assign probe_push = op_probe;
  assign probe_cancel = op_valid && !op_probe;
  assign schedule_push = op_schedule;
  assign schedule_cancel = op_valid && !op_schedule;
  assign schedule_data = {class_reg[TIMEOUT_LATENCY], op_schedule_time, incarnation, op_conn_out};
  assign in_flight = in_flight_reg[1] || in_flight_reg[2] || in_flight_reg[3] || in_flight_reg[4]
      || valid_reg[1] || valid_reg[DATA_STAGE];

  // An open's first insert is delayed to the stage of the timeout
  // operations' inserts, so that the wheel takes one insert a cycle.
  assign timer_insert_valid = op_insert || open_valid_reg[TIMEOUT_LATENCY];
  assign timer_insert_node = op_insert ? op_insert_node : open_node_reg[TIMEOUT_LATENCY];
  assign timer_insert_tick = op_insert ? op_insert_tick : open_tick_reg[TIMEOUT_LATENCY];

endmodule
