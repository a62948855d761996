module lcc_store_timeout_proof #(
    parameter NUM_CONN  = 8,
    parameter NUM_PATHS = 2,
    parameter NUM_REQ   = 16,
    parameter MP_EN     = 1,
    // With REACH set the claims give way to one claim that no stale
    // operation reaches its result stage, 2 with a node of the other
    // incarnation, so that a failing trace shows that the claims are reached.
    parameter REACH     = 0
) (
    clk,
    open_insert_valid,
    open_insert_node,
    open_insert_tick,
    op_issue_in,
    profile_select,
    profile_buffer0,
    profile_buffer1,
    record_rd_data,
    queue_rd_data,
    pacing_rd_data,
    path_rd_data,
    step_ns
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"

  input wire clk;
  input wire open_insert_valid;
  input wire [NODE_WIDTH-1:0] open_insert_node;
  input wire [TIMER_TICK_WIDTH-1:0] open_insert_tick;
  input wire op_issue_in;
  input wire [NUM_CLASSES-1:0] profile_select;
  input wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer0;
  input wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer1;
  input wire [NUM_BANKS*RECORD_WIDTH-1:0] record_rd_data;
  input wire [NUM_BANKS*QUEUE_WIDTH-1:0] queue_rd_data;
  input wire [NUM_BANKS*PACING_WIDTH-1:0] pacing_rd_data;
  input wire [NUM_BANKS*ROW_WIDTH-1:0] path_rd_data;
  input wire [12:0] step_ns;

  localparam LATENCY = TIMEOUT_STAGE - DATA_STAGE;

  // Reset is the first cycle, so it is part of the model.
  reg started_reg = 1'b0;
  wire rst = !started_reg;

  // Time moves forward by a free step of up to 8 ticks, so that the wheel
  // fires within the depth.
  reg [63:0] now_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (rst) now_reg <= 64'h0000_0012_3400_0000;
    else now_reg <= now_reg + {51'd0, step_ns};
  end

  wire wheel_init_done;
  wire op_pending;
  wire [CONN_BITS-1:0] op_conn;
  // an operation issues only while it is pending
  wire op_issue = op_issue_in && op_pending;
  wire row_push;
  wire [BANK_WIDTH-1:0] row_bank;
  wire [ADDR_WIDTH-1:0] row_addr;
  wire [ROW_WIDTH-1:0] row_new;
  wire marks_push;
  wire [BANK_WIDTH-1:0] marks_bank;
  wire [ADDR_WIDTH-1:0] marks_addr;
  wire [TIMER_MARKS_WIDTH-1:0] marks_new;
  wire record_push;
  wire [BANK_WIDTH-1:0] record_bank;
  wire [ADDR_WIDTH-1:0] record_addr;
  wire [IDENT_WIDTH-1:0] ident_new;
  wire [MIN_WIDTH-1:0] min_new;
  wire [DELAY_WIDTH-1:0] delay_new;
  wire [DECREASE_WIDTH-1:0] decrease_new;
  wire [WINDOW_WIDTH-1:0] window_new;
  wire [SCHED_WIDTH-1:0] sched_new;
  wire [TIMER_WIDTH-1:0] timer_new;
  wire probe_push;
  wire probe_cancel;
  wire [TXGNT_WIDTH-1:0] probe_record;
  wire schedule_push;
  wire schedule_cancel;
  wire [NODE_WIDTH+TIME32_WIDTH+CLASS_WIDTH-1:0] schedule_data;
  wire count_timeout;
  wire count_probe;
  wire [PATH_COUNT_WIDTH-1:0] path_timeouts;
  wire in_flight;

  lcc_store_timeout #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ),
      .MP_EN    (MP_EN)
  ) u_timeout (
      .clk              (clk),
      .rst              (rst),
      .init_done        (started_reg),
      .wheel_init_done  (wheel_init_done),
      .now_ns           (now_reg),
      .profile_select   (profile_select),
      .profile_buffer0  (profile_buffer0),
      .profile_buffer1  (profile_buffer1),
      .open_insert_valid(open_insert_valid),
      .open_insert_node (open_insert_node),
      .open_insert_tick (open_insert_tick),
      .op_pending       (op_pending),
      .op_conn          (op_conn),
      .op_issue         (op_issue),
      .record_rd_data   (record_rd_data),
      .queue_rd_data    (queue_rd_data),
      .pacing_rd_data   (pacing_rd_data),
      .path_rd_data     (path_rd_data),
      .row_push         (row_push),
      .row_bank         (row_bank),
      .row_addr         (row_addr),
      .row_new          (row_new),
      .marks_push       (marks_push),
      .marks_bank       (marks_bank),
      .marks_addr       (marks_addr),
      .marks_new        (marks_new),
      .record_push      (record_push),
      .record_bank      (record_bank),
      .record_addr      (record_addr),
      .ident_new        (ident_new),
      .min_new          (min_new),
      .delay_new        (delay_new),
      .decrease_new     (decrease_new),
      .window_new       (window_new),
      .sched_new        (sched_new),
      .timer_new        (timer_new),
      .probe_push       (probe_push),
      .probe_cancel     (probe_cancel),
      .probe_record     (probe_record),
      .schedule_push    (schedule_push),
      .schedule_cancel  (schedule_cancel),
      .schedule_data    (schedule_data),
      .count_timeout    (count_timeout),
      .count_probe      (count_probe),
      .path_timeouts    (path_timeouts),
      .in_flight        (in_flight)
  );

  // The issued node's incarnation bit is not on a port, so it is taken from
  // the pending register, and the wheel's insert from the wires that feed it.
  wire [NODE_WIDTH-1:0] pending_node = u_timeout.pending_node_reg;
  wire wheel_insert_valid = u_timeout.timer_insert_valid;
  wire [NODE_WIDTH-1:0] wheel_insert_node = u_timeout.timer_insert_node;

  // issue to the data stage
  reg issue_valid_reg[1:DATA_STAGE];
  reg [NODE_WIDTH-1:0] issue_node_reg[1:DATA_STAGE];

  // the record the operation reads at its data stage
  wire [NODE_WIDTH-1:0] data_node = issue_node_reg[DATA_STAGE];
  wire [CONN_BITS-1:0] data_conn = data_node[CONN_BITS-1:0];
  wire data_incarnation = data_node[CONN_BITS];
  wire [RECORD_WIDTH-1:0] data_record = record_rd_data[data_conn[BANK_WIDTH-1:0]*RECORD_WIDTH+:RECORD_WIDTH];
  wire data_stale = !data_record[IDENT_LSB] || data_record[IDENT_LSB+12] != data_incarnation;

  // data stage to the result stage
  reg result_valid_reg[1:LATENCY];
  reg result_stale_reg[1:LATENCY];
  reg [NODE_WIDTH-1:0] result_node_reg[1:LATENCY];
  reg [RECORD_WIDTH-1:0] result_record_reg[1:LATENCY];
  reg open_valid_reg[1:LATENCY];
  reg [NODE_WIDTH-1:0] open_node_reg[1:LATENCY];

  always @(posedge clk) begin : l_stages
    integer stage;
    issue_valid_reg[1] <= op_issue;
    issue_node_reg[1]  <= pending_node;
    for (stage = 2; stage <= DATA_STAGE; stage = stage + 1) begin
      issue_valid_reg[stage] <= issue_valid_reg[stage-1];
      issue_node_reg[stage]  <= issue_node_reg[stage-1];
    end
    result_valid_reg[1] <= issue_valid_reg[DATA_STAGE];
    result_stale_reg[1] <= data_stale;
    result_node_reg[1] <= data_node;
    result_record_reg[1] <= data_record;
    open_valid_reg[1] <= open_insert_valid;
    open_node_reg[1] <= open_insert_node;
    for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
      result_valid_reg[stage]  <= result_valid_reg[stage-1];
      result_stale_reg[stage]  <= result_stale_reg[stage-1];
      result_node_reg[stage]   <= result_node_reg[stage-1];
      result_record_reg[stage] <= result_record_reg[stage-1];
      open_valid_reg[stage]    <= open_valid_reg[stage-1];
      open_node_reg[stage]     <= open_node_reg[stage-1];
    end
    if (rst) begin
      for (stage = 1; stage <= DATA_STAGE; stage = stage + 1) issue_valid_reg[stage] <= 1'b0;
      for (stage = 1; stage <= LATENCY; stage = stage + 1) begin
        result_valid_reg[stage] <= 1'b0;
        open_valid_reg[stage]   <= 1'b0;
      end
    end
  end

  // the stale operation at its result stage
  wire stale = result_valid_reg[LATENCY] && result_stale_reg[LATENCY];
  wire [NODE_WIDTH-1:0] stale_node = result_node_reg[LATENCY];
  wire [CONN_BITS-1:0] stale_conn = stale_node[CONN_BITS-1:0];
  wire stale_incarnation = stale_node[CONN_BITS];
  wire [RECORD_WIDTH-1:0] stale_record = result_record_reg[LATENCY];
  wire [TIMER_WIDTH-1:0] stale_timer = stale_record[TIMER_LSB+:TIMER_WIDTH];
  wire [TIMER_WIDTH-1:0] unlinked_timer =
      stale_timer & ~({{(TIMER_WIDTH - 1) {1'b0}}, 1'b1} << (TIMER_LINKED_LSB + stale_incarnation));

  // the claims, each one expression
  always @* begin : l_claim
    if (started_reg && REACH == 1) assert (!stale);
    if (started_reg && REACH == 2) assert (!(stale && stale_record[IDENT_LSB]));
    if (started_reg && REACH == 0) begin
      // the operation writes its connection
      if (stale) assert (record_push && {record_addr, record_bank} == stale_conn);
      // the node is not put back, and the wheel takes only an open's insert
      if (stale) assert (wheel_insert_valid == open_valid_reg[LATENCY]);
      if (stale && wheel_insert_valid) assert (wheel_insert_node == open_node_reg[LATENCY]);
      // its linked flag is cleared and nothing else changes
      if (stale) assert (timer_new == unlinked_timer);
      if (stale) assert (window_new == stale_record[WINDOW_LSB+:WINDOW_WIDTH]);
      if (stale) assert (sched_new == stale_record[SCHED_LSB+:SCHED_WIDTH]);
      if (stale) assert (ident_new == stale_record[IDENT_LSB+:IDENT_WIDTH]);
      if (stale) assert (!probe_push && !schedule_push && !count_timeout && !count_probe);
      if (stale) assert (path_timeouts == {PATH_COUNT_WIDTH{1'b0}});
    end
  end

  always @* begin
    if (started_reg) begin
      cover (stale);
      cover (stale && wheel_insert_valid);
      cover (result_valid_reg[LATENCY] && !result_stale_reg[LATENCY] && wheel_insert_valid);
    end
  end

endmodule
