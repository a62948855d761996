module lcc_timeout_op_checker #(
    parameter NUM_PATHS = 16
) (
    input wire                    clk,
    input wire                    rst,
    input wire                    op_valid,
    input wire                    stale,
    input wire                    idle,
    input wire [            15:0] used,
    input wire [            15:0] carried,
    input wire [            15:0] exposed,
    input wire [            15:0] heard,
    input wire [NUM_PATHS*16-1:0] row_in,
    input wire [NUM_PATHS*16-1:0] row_out,
    input wire [            15:0] carried_out,
    input wire [            15:0] heard_out
);

  logic [15:0] sent;
  logic [15:0] score_kept;
  logic [15:0] silent;
  logic [15:0] silenced;
  logic [15:0] state_kept;
  logic [15:0] entry;
  logic [15:0] result;

  // per-slot view of the path check
  always_comb begin
    sent       = (carried | heard) & used;
    score_kept = '0;
    silent     = '0;
    silenced   = '0;
    state_kept = '0;
    for (int slot = 0; slot < NUM_PATHS; slot++) begin
      entry = row_in[16*slot+:16];
      result = row_out[16*slot+:16];
      score_kept[slot] = result[3:0] == entry[3:0];
      silent[slot] = used[slot] && !exposed[slot] && !carried[slot] && !heard[slot]
          && !entry[15] && entry[3:0] != 4'd0 && sent != 16'd0;
      silenced[slot] = result[3:0] == 4'd0;
      state_kept[slot] = result[15:4] == entry[15:4];
    end
  end

  wire fire = op_valid && !stale && !idle;

  sending_slot_keeps_score :
  assert property (@(posedge clk) disable iff (rst)
      fire |-> ((sent & ~exposed) & ~score_kept) == 16'd0)
  else $error("path check changed the score of a slot that carried or heard (mask %h)", sent);

  silent_slot_to_zero :
  assert property (@(posedge clk) disable iff (rst) fire |-> (silent & ~silenced) == 16'd0)
  else $error("silent slots %h kept a score above 0", silent & ~silenced);

  silent_slot_keeps_state :
  assert property (@(posedge clk) disable iff (rst) fire |-> (silent & ~state_kept) == 16'd0)
  else $error("silent slots %h changed epoch, trim, bad count or probing", silent & ~state_kept);

  quiet_connection_keeps_scores :
  assert property (@(posedge clk) disable iff (rst)
      fire && sent == 16'd0 |-> ((used & ~exposed) & ~score_kept) == 16'd0)
  else $error("path check changed a score of a connection that sent nothing for a period");

  marks_cleared :
  assert property (@(posedge clk) disable iff (rst)
      op_valid && !stale |-> carried_out == 16'd0 && heard_out == 16'd0)
  else $error("fire left carried %h or heard %h", carried_out, heard_out);

endmodule

bind lcc_timeout_op lcc_timeout_op_checker #(
    .NUM_PATHS(NUM_PATHS)
) u_lcc_timeout_op_checker (
    .clk        (clk),
    .rst        (rst),
    .op_valid   (s_valid),
    .stale      (stale),
    .idle       (idle),
    .used       (used),
    .carried    (carried),
    .exposed    (exposed),
    .heard      (heard),
    .row_in     (s_row),
    .row_out    (row_checked),
    .carried_out(timer_checked[TIMER_CARRIED_LSB+:SLOT_MASK_WIDTH]),
    .heard_out  (timer_checked[TIMER_HEARD_LSB+:SLOT_MASK_WIDTH])
);
