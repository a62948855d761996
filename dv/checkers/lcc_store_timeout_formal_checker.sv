module lcc_store_timeout_formal_checker #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096
) (
    clk,
    rst,
    op_issue,
    pending_node,
    record_rd_data,
    open_insert_valid,
    open_insert_node,
    wheel_insert_valid,
    wheel_insert_node,
    record_push,
    record_bank,
    record_addr,
    ident_new,
    window_new,
    sched_new,
    timer_new,
    probe_push,
    schedule_push,
    count_timeout,
    count_probe,
    path_timeouts
);

  // nothing is checked before the first reset
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  final begin
    reset_seen_by_end :
    assert (reset_seen)
    else $error("no reset seen, so nothing was checked");
  end

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"

  localparam LATENCY = TIMEOUT_STAGE - DATA_STAGE;

  input wire clk;
  input wire rst;
  input wire op_issue;
  input wire [NODE_WIDTH-1:0] pending_node;
  input wire [NUM_BANKS*RECORD_WIDTH-1:0] record_rd_data;
  input wire open_insert_valid;
  input wire [NODE_WIDTH-1:0] open_insert_node;
  input wire wheel_insert_valid;
  input wire [NODE_WIDTH-1:0] wheel_insert_node;
  input wire record_push;
  input wire [BANK_WIDTH-1:0] record_bank;
  input wire [ADDR_WIDTH-1:0] record_addr;
  input wire [IDENT_WIDTH-1:0] ident_new;
  input wire [WINDOW_WIDTH-1:0] window_new;
  input wire [SCHED_WIDTH-1:0] sched_new;
  input wire [TIMER_WIDTH-1:0] timer_new;
  input wire probe_push;
  input wire schedule_push;
  input wire count_timeout;
  input wire count_probe;
  input wire [PATH_COUNT_WIDTH-1:0] path_timeouts;

  // issue to the data stage
  logic issue_valid_reg[1:DATA_STAGE];
  logic [NODE_WIDTH-1:0] issue_node_reg[1:DATA_STAGE];

  // the record the operation reads at its data stage
  wire [NODE_WIDTH-1:0] data_node = issue_node_reg[DATA_STAGE];
  wire [CONN_BITS-1:0] data_conn = data_node[CONN_BITS-1:0];
  wire [RECORD_WIDTH-1:0] data_record =
      record_rd_data[data_conn[BANK_WIDTH-1:0]*RECORD_WIDTH+:RECORD_WIDTH];
  wire data_stale = !data_record[IDENT_LSB] || data_record[IDENT_LSB+12] != data_node[CONN_BITS];

  // data stage to the result stage
  logic result_valid_reg[1:LATENCY];
  logic result_stale_reg[1:LATENCY];
  logic [NODE_WIDTH-1:0] result_node_reg[1:LATENCY];
  logic [RECORD_WIDTH-1:0] result_record_reg[1:LATENCY];
  logic open_valid_reg[1:LATENCY];
  logic [NODE_WIDTH-1:0] open_node_reg[1:LATENCY];

  always_ff @(posedge clk) begin
    issue_valid_reg[1] <= op_issue;
    issue_node_reg[1]  <= pending_node;
    for (int stage = 2; stage <= DATA_STAGE; stage++) begin
      issue_valid_reg[stage] <= issue_valid_reg[stage-1];
      issue_node_reg[stage]  <= issue_node_reg[stage-1];
    end
    result_valid_reg[1]  <= issue_valid_reg[DATA_STAGE];
    result_stale_reg[1]  <= data_stale;
    result_node_reg[1]   <= data_node;
    result_record_reg[1] <= data_record;
    open_valid_reg[1]    <= open_insert_valid;
    open_node_reg[1]     <= open_insert_node;
    for (int stage = 2; stage <= LATENCY; stage++) begin
      result_valid_reg[stage]  <= result_valid_reg[stage-1];
      result_stale_reg[stage]  <= result_stale_reg[stage-1];
      result_node_reg[stage]   <= result_node_reg[stage-1];
      result_record_reg[stage] <= result_record_reg[stage-1];
      open_valid_reg[stage]    <= open_valid_reg[stage-1];
      open_node_reg[stage]     <= open_node_reg[stage-1];
    end
    if (rst) begin
      for (int stage = 1; stage <= DATA_STAGE; stage++) issue_valid_reg[stage] <= 1'b0;
      for (int stage = 1; stage <= LATENCY; stage++) begin
        result_valid_reg[stage] <= 1'b0;
        open_valid_reg[stage]   <= 1'b0;
      end
    end
  end

  // the stale operation at its result stage
  wire stale = result_valid_reg[LATENCY] && result_stale_reg[LATENCY];
  wire [NODE_WIDTH-1:0] stale_node = result_node_reg[LATENCY];
  wire [RECORD_WIDTH-1:0] stale_record = result_record_reg[LATENCY];
  wire [TIMER_WIDTH-1:0] stale_timer = stale_record[TIMER_LSB+:TIMER_WIDTH];
  wire [TIMER_WIDTH-1:0] unlinked_timer =
      stale_timer & ~({{(TIMER_WIDTH - 1) {1'b0}}, 1'b1} << (TIMER_LINKED_LSB + stale_node[CONN_BITS]));

  stale_written :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      stale |-> record_push && {record_addr, record_bank} == stale_node[CONN_BITS-1:0])
  else $error("stale timeout operation of node %0d wrote no record or another one", stale_node);

  stale_not_reinserted :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      stale |-> wheel_insert_valid == open_valid_reg[LATENCY] &&
      (!wheel_insert_valid || wheel_insert_node == open_node_reg[LATENCY]))
  else $error("stale timeout operation of node %0d put a node back in the wheel", stale_node);

  stale_unlinked :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) stale |-> timer_new == unlinked_timer)
  else
    $error(
        "stale timeout operation of node %0d changed its timer beyond the linked flag", stale_node
    );

  stale_unchanged :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      stale |-> window_new == stale_record[WINDOW_LSB+:WINDOW_WIDTH] &&
      sched_new == stale_record[SCHED_LSB+:SCHED_WIDTH] &&
      ident_new == stale_record[IDENT_LSB+:IDENT_WIDTH])
  else $error("stale timeout operation of node %0d changed its record", stale_node);

  stale_silent :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      stale |-> !probe_push && !schedule_push && !count_timeout && !count_probe &&
      path_timeouts == '0)
  else $error("stale timeout operation of node %0d probed, scheduled or counted", stale_node);

endmodule

bind lcc_store_timeout lcc_store_timeout_formal_checker #(
    .NUM_CONN (NUM_CONN),
    .NUM_PATHS(NUM_PATHS),
    .NUM_REQ  (NUM_REQ)
) u_lcc_store_timeout_formal_checker (
    .clk               (clk),
    .rst               (rst),
    .op_issue          (op_issue),
    .pending_node      (pending_node_reg),
    .record_rd_data    (record_rd_data),
    .open_insert_valid (open_insert_valid),
    .open_insert_node  (open_insert_node),
    .wheel_insert_valid(timer_insert_valid),
    .wheel_insert_node (timer_insert_node),
    .record_push       (record_push),
    .record_bank       (record_bank),
    .record_addr       (record_addr),
    .ident_new         (ident_new),
    .window_new        (window_new),
    .sched_new         (sched_new),
    .timer_new         (timer_new),
    .probe_push        (probe_push),
    .schedule_push     (schedule_push),
    .count_timeout     (count_timeout),
    .count_probe       (count_probe),
    .path_timeouts     (path_timeouts)
);
