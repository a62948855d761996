module lcc_engine_time_checker (
    input wire        clk,
    input wire        rst,
    input wire        bounded,
    input wire [63:0] time_ns,
    input wire [63:0] engine_time,
    input wire [63:0] engine_time_next,
    input wire [17:0] credit_reg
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

  localparam longint unsigned CREDIT_MAX = 64'h2_0000;

  never_backward :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) engine_time_next >= engine_time)
  else $error("engine time moves backward");

  never_ahead_of_input :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      engine_time_next == engine_time || engine_time_next <= time_ns)
  else $error("engine time %0d passes time_ns %0d", engine_time_next, time_ns);

  credit_bound :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) 64'(credit_reg) <= CREDIT_MAX)
  else $error("step credit %0d above its maximum", credit_reg);

  advance_within_credit :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      !bounded || engine_time_next - engine_time <= 64'(credit_reg))
  else
    $error("engine time advances %0d with credit %0d", engine_time_next - engine_time, credit_reg);

  follows_small_steps :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      time_ns < engine_time || time_ns - engine_time > 64'(credit_reg) ||
      engine_time_next == time_ns)
  else $error("engine time does not take up a step within its credit");

endmodule

bind lcc_engine_time lcc_engine_time_checker u_lcc_engine_time_checker (
    .clk             (clk),
    .rst             (rst),
    .bounded         (bounded),
    .time_ns         (time_ns),
    .engine_time     (engine_time),
    .engine_time_next(engine_time_next),
    .credit_reg      (credit_reg)
);
