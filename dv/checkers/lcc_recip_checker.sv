module lcc_recip_checker #(
    parameter LATENCY = 5
) (
    input wire       clk,
    input wire       rst,
    input wire       in_valid,
    input wire       out_valid,
    input wire [4:0] out_shift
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

  int settled_count;

  // cycles since reset, up to the latency
  always @(posedge clk) begin
    if (rst) settled_count <= 0;
    else if (settled_count < LATENCY) settled_count <= settled_count + 1;
  end

  fixed_latency :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) settled_count >= LATENCY |-> out_valid == $past(
      in_valid, LATENCY
  ))
  else
    $error("recip: out_valid %b does not follow in_valid %0d cycles earlier", out_valid, LATENCY);

  no_result_after_reset :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) settled_count < LATENCY |-> !out_valid)
  else $error("recip: out_valid without an input after reset");

  shift_in_range :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) out_valid |-> out_shift <= 21)
  else $error("recip: shift %0d above 21", out_shift);

endmodule

bind lcc_recip lcc_recip_checker #(
    .LATENCY(RECIP_LATENCY)
) u_lcc_recip_checker (
    .clk      (clk),
    .rst      (rst),
    .in_valid (in_valid),
    .out_valid(out_valid),
    .out_shift(out_shift)
);
