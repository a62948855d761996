module lcc_wrr_checker (
    input wire       clk,
    input wire       rst,
    input wire [7:0] ready_nonempty,
    input wire       enable,
    input wire       pop_valid,
    input wire [2:0] pop_class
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

  pop_when_work :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) pop_valid == (enable && ready_nonempty != 8'd0))
  else
    $error(
        "round robin pop_valid %0b with enable %0b and nonempty %b",
        pop_valid,
        enable,
        ready_nonempty
    );

  pop_from_nonempty :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) pop_valid |-> ready_nonempty[pop_class])
  else $error("round robin popped empty class %0d", pop_class);

endmodule

bind lcc_wrr lcc_wrr_checker u_lcc_wrr_checker (
    .clk           (clk),
    .rst           (rst),
    .ready_nonempty(ready_nonempty),
    .enable        (enable),
    .pop_valid     (pop_valid),
    .pop_class     (pop_class)
);
