import lcc_fbmath_ref_pkg::*;

interface pace_bus (
    input logic clk
);
  logic        rst;
  logic        in_valid;
  logic [23:0] srtt;
  logic [21:0] cwnd;
  logic [31:0] pace_min;
  logic [31:0] pace_max;
  logic        out_valid;
  logic [31:0] pace;
endinterface

typedef struct {
  int state;
  longint srtt;
  longint cwnd;
  longint pace_min;
  longint pace_max;
} pace_input_t;

class pace_test extends unit_test;
  localparam int LATENCY = 9;

  virtual pace_bus vif;
  int cycle;
  // state 0 idle, 1 valid, 2 not known before the first reset edge
  pace_input_t sent[$];

  function new(virtual pace_bus vif);
    this.vif = vif;
  endfunction

  virtual function void fail(string what);
    errors++;
    if (errors <= 20) $display("cycle %0d: %s", cycle, what);
  endfunction

  function void classify(pace_input_t in, longint expect_pace);
    recip_t r;
    longint raw;
    if (in.srtt == 0) begin
      tally("srtt zero");
      return;
    end
    r   = reciprocal(in.cwnd);
    raw = (in.srtt * r.y1) >> (4 + r.k);
    if (raw > TWO32 - 1) tally("saturated");
    if (in.pace_min > in.pace_max) tally("crossed bounds");
    else if (expect_pace == in.pace_min && raw < in.pace_min) tally("at min");
    else if (expect_pace == in.pace_max && raw > in.pace_max) tally("at max");
    else tally("inside");
  endfunction

  task step(bit valid, longint srtt, longint cwnd, longint pace_min, longint pace_max, bit rst);
    pace_input_t in;
    longint expect_pace;
    @(negedge vif.clk);
    cycle++;
    if (sent.size() == LATENCY) begin
      in = sent.pop_front();
      if (in.state != 2 && vif.out_valid !== in.state[0])
        fail($sformatf("out_valid %b, expected %0d", vif.out_valid, in.state));
      if (in.state == 1) begin
        expect_pace = pace_value(in.srtt, in.cwnd, in.pace_min, in.pace_max);
        checked++;
        if (vif.pace !== expect_pace[31:0])
          fail($sformatf(
               "srtt %0d cwnd %0d bounds %0d %0d give pace %0d, expected %0d",
               in.srtt,
               in.cwnd,
               in.pace_min,
               in.pace_max,
               vif.pace,
               expect_pace
               ));
        classify(in, expect_pace);
      end
    end
    vif.rst = rst;
    vif.in_valid = valid;
    vif.srtt = srtt[23:0];
    vif.cwnd = cwnd[21:0];
    vif.pace_min = pace_min[31:0];
    vif.pace_max = pace_max[31:0];
    in = '{
        state: cycle == 1 ? 2 : int'(valid && !rst),
        srtt: srtt,
        cwnd: cwnd,
        pace_min: pace_min,
        pace_max: pace_max
    };
    sent.push_back(in);
  endtask

  task random_step(bit valid);
    longint srtt = pick(7) == 0 ? 0 : spread(24);
    longint cwnd = 1 + spread(22);
    longint pace_min;
    longint pace_max;
    if (cwnd >= (1 << 22)) cwnd = (1 << 22) - 1;
    case (pick(
        3
    ))
      0: begin
        pace_min = 328;
        pace_max = 6553600;
      end
      1: begin
        pace_min = 0;
        pace_max = TWO32 - 1;
      end
      2: begin
        pace_min = spread(32);
        pace_max = pace_min + spread(32);
        if (pace_max >= TWO32) pace_max = TWO32 - 1;
      end
      default: begin
        pace_min = spread(32);
        pace_max = spread(32);
      end
    endcase
    step(valid, srtt, cwnd, pace_min, pace_max, 0);
  endtask

  task run();
    string expected_outcomes[$] = '{
        "srtt zero",
        "saturated",
        "crossed bounds",
        "at min",
        "at max",
        "inside"
    };
    vif.rst = 1;
    vif.in_valid = 0;
    repeat (LATENCY) sent.push_back('{state: 2, default: 0});
    repeat (8) step(1, 1, 1, 0, 0, 1);
    // directed
    step(1, 0, 1, 328, 6553600, 0);
    step(1, 0, 1, 7, 3, 0);
    step(1, (1 << 24) - 1, 1, 0, TWO32 - 1, 0);
    step(1, (1 << 24) - 1, 1, 328, 6553600, 0);
    step(1, 16, (1 << 22) - 1, 0, TWO32 - 1, 0);
    step(1, 16, (1 << 22) - 1, 328, 6553600, 0);
    step(1, 16000 << 4, 65536, 328, 6553600, 0);
    step(1, 12000 << 4, 9216, 328, 6553600, 0);
    step(1, 1, 1, 0, TWO32 - 1, 0);
    step(1, 1 << 20, 1 << 21, 0, TWO32 - 1, 0);
    // a new input every cycle
    repeat (200000) random_step(1);
    // idle cycles between inputs
    repeat (20000) random_step(coin());
    repeat (LATENCY + 2) step(0, 0, 1, 0, 0, 0);
    finish($sformatf("pace: %0d results checked bit-exactly, %0d errors", checked, errors),
           expected_outcomes, 200000);
  endtask
endclass

module tb_pace;
  logic clk = 1'b0;
  always #1 clk = !clk;

  pace_bus bus (.clk(clk));

  lcc_pace u_dut (
      .clk      (clk),
      .rst      (bus.rst),
      .in_valid (bus.in_valid),
      .srtt     (bus.srtt),
      .cwnd     (bus.cwnd),
      .pace_min (bus.pace_min),
      .pace_max (bus.pace_max),
      .out_valid(bus.out_valid),
      .pace     (bus.pace)
  );

  // fault for showing that the bound checker fires
  initial begin
    if ($test$plusargs("inject_fault")) begin
      #100;
      force u_dut.out_valid = 1'b1;
    end
  end

  initial begin
    pace_test test;
    test = new(bus);
    test.run();
    $finish;
  end
endmodule
