module lcc_axis_checker #(
    parameter WIDTH = 64
) (
    input wire             clk,
    input wire             rst,
    input wire             valid,
    input wire             ready,
    input wire [WIDTH-1:0] data
);

  // Values before the first reset are not checked.
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
    end
  end

  valid_known :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$isunknown(valid))
  else $error("stream valid is unknown after reset");

  ready_known :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$isunknown(ready))
  else $error("stream ready is unknown after reset");

  data_known :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) valid |-> !$isunknown(data))
  else $error("stream data is unknown while valid");

  // A reset in the cycle after a stall ends the transfer. The consequent
  // names the reset as well, so that this holds however a simulator applies
  // disable iff to a check already started.
  valid_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) valid && !ready |=> valid || rst)
  else $error("stream valid dropped before ready");

  data_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) valid && !ready |=> $stable(
      data
  ) || rst)
  else $error("stream data changed while stalled");

  final begin
    reset_seen_by_end :
    assert (reset_seen)
    else $error("no reset seen, so nothing was checked");
  end

endmodule
