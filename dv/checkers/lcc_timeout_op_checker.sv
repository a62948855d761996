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
    input wire [            15:0] dormant,
    input wire [            15:0] probed_mask,
    input wire [NUM_PATHS*16-1:0] row_in,
    input wire [NUM_PATHS*16-1:0] row_out,
    input wire [NUM_PATHS*16-1:0] row_rested,
    input wire [            15:0] carried_out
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

  logic [15:0] sent;
  logic [15:0] probing_in;
  logic [15:0] probing_out;
  logic [15:0] dormant_out;
  logic [15:0] dormant_rested;
  logic [15:0] exposed_out;
  logic [15:0] exposed_rested;
  logic [15:0] heard_out;
  logic [15:0] heard_rested;
  logic [15:0] state_kept;
  logic [15:0] accused;
  logic [15:0] open_in;
  logic [15:0] newly_probing;
  logic [15:0] entry;
  logic [15:0] result;

  // per-slot view of the path check
  always_comb begin
    sent        = (carried | heard) & used;
    probing_in  = '0;
    probing_out = '0;
    dormant_out = '0;
    dormant_rested = '0;
    exposed_out = '0;
    exposed_rested = '0;
    heard_out = '0;
    heard_rested = '0;
    state_kept  = '0;
    for (int slot = 0; slot < NUM_PATHS; slot++) begin
      entry = row_in[16*slot+:16];
      result = row_out[16*slot+:16];
      probing_in[slot] = entry[15];
      probing_out[slot] = result[15];
      dormant_out[slot] = result[8];
      dormant_rested[slot] = row_rested[16*slot+8];
      exposed_out[slot] = result[9];
      exposed_rested[slot] = row_rested[16*slot+9];
      heard_out[slot] = result[10];
      heard_rested[slot] = row_rested[16*slot+10];
      state_kept[slot] = {result[14:11], result[7:0]} == {entry[14:11], entry[7:0]};
    end
    // evidence against a slot: an exposed grant or its own unanswered probe
    accused       = used & (exposed | (probed_mask & probing_in));
    open_in       = used & ~probing_in & ~exposed;
    newly_probing = used & ~probing_in & probing_out;
  end

  wire fire = op_valid && !stale && !idle;

  unaccused_slot_keeps_state :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) fire |-> (used & ~accused & ~state_kept) == 16'd0)
  else $error("path check changed score, epoch, trim or bad count of unaccused slots %h", used & ~accused & ~state_kept);

  heard_slot_stays_open :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) fire |-> (open_in & heard & probing_out) == 16'd0)
  else $error("path check took heard slots %h out of the draw", open_in & heard & probing_out);

  checked_slot_was_dormant :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      fire |-> (newly_probing & ~exposed & ~dormant) == 16'd0)
  else $error("path check took slots %h out of the draw without a dormant period", newly_probing & ~exposed & ~dormant);

  quiet_connection_keeps_draw :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      fire && sent == 16'd0 |-> (newly_probing & ~exposed) == 16'd0)
  else $error("path check took slots out of the draw of a connection that sent nothing");

  last_open_slot_kept :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      fire && open_in != 16'd0 |-> (open_in & ~probing_out) != 16'd0)
  else $error("path check took the last open slots %h out of the draw", open_in);

  dormant_only_idle :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      fire |-> (dormant_out & ~(open_in & ~carried & ~heard & ~probing_out)) == 16'd0)
  else $error("dormant marks %h on slots that were not idle in the draw", dormant_out);

  marks_cleared :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      op_valid && !stale |-> carried_out == 16'd0
          && (idle ? heard_rested | exposed_rested : heard_out) == 16'd0)
  else $error("fire left carried %h, heard %h or exposed %h", carried_out,
              idle ? heard_rested : heard_out, exposed_rested);

  exposed_follows_carried :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) fire |-> exposed_out == (carried & used))
  else $error("fire exposed slots %h after carried %h", exposed_out, carried & used);

  idle_fire_clears_dormant :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) op_valid && !stale && idle |-> dormant_rested == 16'd0)
  else $error("idle fire left dormant marks %h", dormant_rested);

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
    .dormant    (dormant),
    .probed_mask(probed_mask),
    .row_in     (s_row),
    .row_out    (row_checked),
    .row_rested (row_rested),
    .carried_out(timer_checked[TIMER_CARRIED_LSB+:SLOT_MASK_WIDTH])
);
