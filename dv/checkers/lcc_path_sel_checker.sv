module lcc_path_sel_checker #(
    parameter NUM_PATHS = 16,
    parameter MP_EN     = 1
) (
    input wire                    clk,
    input wire                    rst,
    input wire                    in_valid,
    input wire [NUM_PATHS*16-1:0] in_row,
    input wire [             4:0] in_path_count,
    input wire                    out_valid,
    input wire [             3:0] out_slot,
    input wire [            15:0] update_slot_in,
    input wire [            15:0] update_slot_out,
    input wire                    update_recycled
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

  localparam int LATENCY = 3;

  logic [NUM_PATHS*16-1:0] row_q[LATENCY];
  logic [4:0] count_q[LATENCY];
  logic [LATENCY-1:0] valid_q;
  int used;
  bit any_scored;

  always @(posedge clk) begin
    if (rst) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
    row_q[0]   <= in_row;
    count_q[0] <= in_path_count;
    for (int stage = 1; stage < LATENCY; stage++) begin
      row_q[stage]   <= row_q[stage-1];
      count_q[stage] <= count_q[stage-1];
    end
  end

  always_comb begin
    used = (MP_EN == 0) ? 1 : (int'(count_q[LATENCY-1]) < NUM_PATHS) ? int'(count_q[LATENCY-1]) : NUM_PATHS;
    any_scored = 1'b0;
    for (int slot = 0; slot < NUM_PATHS; slot++) begin
      if (slot < used && !row_q[LATENCY-1][16*slot+15] && row_q[LATENCY-1][16*slot+:4] != 4'd0)
        any_scored = 1'b1;
    end
  end

  fixed_latency :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) out_valid == valid_q[LATENCY-1])
  else $error("path selection out of step with its requests");

  slot_in_use :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) out_valid && used != 0 |-> int'(out_slot) < used)
  else $error("path selection chose slot %0d of %0d", out_slot, used);

  slot_scored :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      out_valid && any_scored && int'(out_slot) < NUM_PATHS |->
      row_q[LATENCY-1][16*out_slot+:4] != 4'd0 && !row_q[LATENCY-1][16*out_slot+15])
  else $error("path selection chose slot %0d with score 0 or probing", out_slot);

  recycled_waits_for_probe :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      update_recycled |-> update_slot_out ==
          {1'b1, 3'd0, 1'b0, update_slot_in[10:9], 1'b0, 4'(update_slot_in[7:4] + 4'd1), 4'd0})
  else
    $error(
        "recycled slot %h became %h, expected the next epoch probing at score 0",
        update_slot_in,
        update_slot_out
    );

endmodule

bind lcc_path_sel lcc_path_sel_checker #(
    .NUM_PATHS(NUM_PATHS),
    .MP_EN    (MP_EN)
) u_lcc_path_sel_checker (
    .clk            (clk),
    .rst            (rst),
    .in_valid       (in_valid),
    .in_row         (in_row),
    .in_path_count  (in_path_count),
    .out_valid      (out_valid),
    .out_slot       (out_slot),
    .update_slot_in (update_slot_in),
    .update_slot_out(update_slot_out),
    .update_recycled(update_recycled)
);
