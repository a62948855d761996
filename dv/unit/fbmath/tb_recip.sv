import lcc_fbmath_ref_pkg::*;

interface recip_bus (
    input logic clk
);
  logic        rst;
  logic        in_valid;
  logic [21:0] in_value;
  logic        out_valid;
  logic [15:0] out_mantissa;
  logic [ 4:0] out_shift;
endinterface

class recip_test extends unit_test;
  localparam int LATENCY = 5;
  localparam real ERROR_BOUND = 2.0 ** -12;

  virtual recip_bus vif;
  int cycle;
  // 0 idle, 1 valid, 2 not known before the first reset edge
  int sent_state[$];
  longint sent_value[$];
  real worst_error;
  longint worst_value;
  longint worst_mantissa;
  int worst_shift;

  function new(virtual recip_bus vif);
    this.vif = vif;
  endfunction

  virtual function void fail(string what);
    errors++;
    if (errors <= 20) $display("cycle %0d: %s", cycle, what);
  endfunction

  // Outputs are checked at the falling edge against what was offered
  // LATENCY edges earlier, then the next input is driven.
  task step(bit valid, longint value, bit rst);
    int expect_state;
    longint c;
    recip_t expect_value;
    real error;
    @(negedge vif.clk);
    cycle++;
    if (sent_state.size() == LATENCY) begin
      expect_state = sent_state.pop_front();
      c = sent_value.pop_front();
      if (expect_state != 2 && vif.out_valid !== expect_state[0])
        fail($sformatf("out_valid %b, expected %0d", vif.out_valid, expect_state));
      if (expect_state == 1) begin
        expect_value = reciprocal(c);
        checked++;
        if (vif.out_mantissa !== expect_value.y1[15:0] || vif.out_shift !== expect_value.k[4:0])
          fail($sformatf(
               "c %0d gives y1 %0d k %0d, expected %0d %0d",
               c,
               vif.out_mantissa,
               vif.out_shift,
               expect_value.y1,
               expect_value.k
               ));
        error = reciprocal_error(c, '{y1: longint'(vif.out_mantissa), k: int'(vif.out_shift)});
        if (!(error <= ERROR_BOUND))
          fail($sformatf(
               "c %0d gives y1 %0d k %0d, relative error %e above 2^-12",
               c,
               vif.out_mantissa,
               vif.out_shift,
               error
               ));
        if (error > worst_error) begin
          worst_error = error;
          worst_value = c;
          worst_mantissa = longint'(vif.out_mantissa);
          worst_shift = int'(vif.out_shift);
        end
      end
    end
    vif.rst = rst;
    vif.in_valid = valid;
    vif.in_value = value[21:0];
    sent_state.push_back(cycle == 1 ? 2 : int'(valid && !rst));
    sent_value.push_back(value);
  endtask

  task run();
    longint sweep_top;
    vif.rst = 1;
    vif.in_valid = 0;
    vif.in_value = 0;
    repeat (LATENCY) begin
      sent_state.push_back(2);
      sent_value.push_back(0);
    end
    repeat (8) step(1, 1, 1);
    // every c up to 2^16, or up to 2^22 - 1 when asked
    sweep_top = $test$plusargs("exhaustive") ? (64'd1 << 22) - 1 : 65536;
    for (longint c = 1; c <= sweep_top; c++) step(1, c, 0);
    // windows around each power of two up to 2^22 - 1
    for (int b = 17; b <= 22; b++) begin
      for (longint c = (64'd1 << b) - 4096; c < (64'd1 << b) + 4096; c++) begin
        if (c < (64'd1 << 22)) step(1, c, 0);
      end
    end
    // random c, with idle cycles in the second half
    for (int n = 0; n < 100000; n++) begin
      longint c = pick((1 << 22) - 1, 1);
      if (n % 4 == 0) c = pick((1 << pick(22, 1)) - 1, 1);
      step(n < 50000 || pick(2) != 0, c, 0);
    end
    repeat (LATENCY + 2) step(0, 0, 0);
    finish($sformatf(
           "recip: %0d results checked bit-exactly and against 2^-12, %0d errors, worst relative error %e (%.3f of 2^-12) at c %0d (y1 %0d, k %0d)",
           checked,
           errors,
           worst_error,
           worst_error / ERROR_BOUND,
           worst_value,
           worst_mantissa,
           worst_shift
           ), '{}, 150000);
  endtask
endclass

module tb_recip;
  logic clk = 1'b0;
  always #1 clk = !clk;

  recip_bus bus (.clk(clk));

  lcc_recip u_dut (
      .clk         (clk),
      .rst         (bus.rst),
      .in_valid    (bus.in_valid),
      .in_value    (bus.in_value),
      .out_valid   (bus.out_valid),
      .out_mantissa(bus.out_mantissa),
      .out_shift   (bus.out_shift)
  );

  // fault for showing that the bound checker fires
  initial begin
    if ($test$plusargs("inject_fault")) begin
      #100;
      force u_dut.out_valid = 1'b0;
    end
  end

  initial begin
    recip_test test;
    test = new(bus);
    test.run();
    $finish;
  end
endmodule
