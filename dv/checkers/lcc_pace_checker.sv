module lcc_pace_checker #(
    parameter LATENCY = 9
) (
    input wire        clk,
    input wire        rst,
    input wire        in_valid,
    input wire [23:0] srtt,
    input wire [31:0] pace_min,
    input wire [31:0] pace_max,
    input wire        out_valid,
    input wire [31:0] pace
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
  else $error("pace: out_valid %b does not follow in_valid %0d cycles earlier", out_valid, LATENCY);

  zero_srtt_gives_min :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) out_valid && $past(
      srtt, LATENCY
  ) == 0 |-> pace == $past(
      pace_min, LATENCY
  ))
  else $error("pace: %0d for srtt 0", pace);

  pace_within_bounds :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) out_valid && $past(
      pace_min, LATENCY
  ) <= $past(
      pace_max, LATENCY
  ) |-> pace >= $past(
      pace_min, LATENCY
  ) && pace <= $past(
      pace_max, LATENCY
  ))
  else $error("pace: %0d outside its bounds", pace);

endmodule

bind lcc_pace lcc_pace_checker #(
    .LATENCY(PACE_LATENCY)
) u_lcc_pace_checker (
    .clk      (clk),
    .rst      (rst),
    .in_valid (in_valid),
    .srtt     (srtt),
    .pace_min (pace_min),
    .pace_max (pace_max),
    .out_valid(out_valid),
    .pace     (pace)
);
