interface wrr_bus (
    input logic clk
);
  logic        rst;
  logic [ 7:0] ready_nonempty;
  logic [63:0] weights;
  logic        enable;
  logic        pop_valid;
  logic [ 2:0] pop_class;
endinterface

// Reference round robin: a turn serves one class up to the weight it had
// when the turn began, while the class stays nonempty, and then passes to
// the next nonempty class in rotation.
class wrr_model;
  int current = 7;
  int served;
  int quota;

  function void reset();
    current = 7;
    served  = 0;
    quota   = 0;
  endfunction

  function int choose(bit [7:0] nonempty, bit [63:0] weights);
    if (nonempty[current] && served < quota) return current;
    for (int step = 1; step <= 8; step++) begin
      int candidate = (current + step) % 8;
      if (nonempty[candidate]) return candidate;
    end
    return -1;
  endfunction

  function void take(int chosen, bit [63:0] weights);
    if (chosen == current && served < quota) served++;
    else begin
      current = chosen;
      served  = 1;
      quota   = weights[8*chosen+:8];
    end
  endfunction
endclass

class wrr_test;
  virtual wrr_bus vif;
  wrr_model model = new();
  int errors;
  int pops;
  longint class_pops[8];

  function new(virtual wrr_bus vif);
    this.vif = vif;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 30) $display("error: %s", what);
  endfunction

  // One cycle: drive the inputs, let the combinational pop settle, check it
  // against the model and count it.
  task step(bit [7:0] nonempty, bit enable);
    int expected;
    @(negedge vif.clk);
    vif.ready_nonempty = nonempty;
    vif.enable = enable;
    #1;
    expected = (enable && nonempty != 0) ? model.choose(nonempty, vif.weights) : -1;
    if (vif.pop_valid != (expected >= 0))
      fail($sformatf("pop_valid %0b with nonempty %b enable %0b", vif.pop_valid, nonempty, enable));
    else if (expected >= 0) begin
      if (vif.pop_class != expected)
        fail($sformatf(
             "pop class %0d, expected %0d (nonempty %b)", vif.pop_class, expected, nonempty));
      if (!nonempty[vif.pop_class]) fail($sformatf("pop of empty class %0d", vif.pop_class));
      model.take(expected, vif.weights);
      pops++;
      class_pops[vif.pop_class]++;
    end
  endtask

  task reset();
    vif.rst = 1;
    vif.enable = 0;
    vif.ready_nonempty = 0;
    repeat (2) @(negedge vif.clk);
    vif.rst = 0;
    model.reset();
  endtask

  function void clear_counts();
    foreach (class_pops[index]) class_pops[index] = 0;
    pops = 0;
  endfunction

  // two always-busy classes
  task share(int first, int second, int first_weight, int second_weight, int total);
    bit [63:0] weights = {8{8'd1}};
    real expected_ratio = real'(first_weight) / real'(second_weight);
    real ratio;
    weights[8*first+:8] = first_weight;
    weights[8*second+:8] = second_weight;
    vif.weights = weights;
    reset();
    clear_counts();
    while (pops < total) step(8'(1 << first) | 8'(1 << second), 1'b1);
    ratio = real'(class_pops[first]) / real'(class_pops[second]);
    $display(
        "share: class %0d weight %0d got %0d, class %0d weight %0d got %0d, ratio %f expected %f",
        first, first_weight, class_pops[first], second, second_weight, class_pops[second], ratio,
        expected_ratio);
    if (ratio < expected_ratio * 0.98 || ratio > expected_ratio * 1.02)
      fail($sformatf("share ratio %f outside 2%% of %f", ratio, expected_ratio));
    if (class_pops[first] + class_pops[second] != total) fail("pops went to idle classes");
  endtask

  // every class busy, pops every cycle
  task all_busy(int cycles);
    bit [63:0] weights;
    longint weight_sum = 0;
    for (int index = 0; index < 8; index++) begin
      weights[8*index+:8] = 1 + $urandom_range(40);
      weight_sum += weights[8*index+:8];
    end
    vif.weights = weights;
    reset();
    clear_counts();
    repeat (cycles) step(8'hff, 1'b1);
    if (pops != cycles) fail($sformatf("%0d pops in %0d busy cycles", pops, cycles));
    for (int index = 0; index < 8; index++) begin
      real share = real'(class_pops[index]) / real'(pops);
      real expected = real'(weights[8*index+:8]) / real'(weight_sum);
      if (share < expected * 0.98 || share > expected * 1.02)
        fail($sformatf("class %0d share %f, expected %f", index, share, expected));
    end
  endtask

  // classes come and go, enable drops, weights change between runs
  task random_traffic(int cycles);
    bit [7:0] nonempty = 0;
    for (int index = 0; index < 8; index++) vif.weights[8*index+:8] = 1 + $urandom_range(6);
    reset();
    repeat (cycles) begin
      if ($urandom_range(9) == 0) nonempty = 8'($urandom);
      else if ($urandom_range(3) == 0) nonempty[$urandom_range(7)] ^= 1'b1;
      step(nonempty, $urandom_range(4) != 0);
      if ($urandom_range(999) == 0) begin
        int index = $urandom_range(7);
        // the change applies from the next turn of that class
        @(posedge vif.clk);
        vif.weights[8*index+:8] = 1 + $urandom_range(254);
      end
    end
  endtask
endclass

module tb_wrr;
  logic clk = 1'b0;
  always #5 clk = !clk;

  wrr_bus bus (.clk(clk));

  lcc_wrr u_dut (
      .clk           (clk),
      .rst           (bus.rst),
      .ready_nonempty(bus.ready_nonempty),
      .weights       (bus.weights),
      .enable        (bus.enable),
      .pop_valid     (bus.pop_valid),
      .pop_class     (bus.pop_class)
  );

  initial begin
    wrr_test test;
    test = new(bus);
    test.share(2, 5, 3, 7, 100000);
    test.share(0, 7, 255, 1, 100000);
    test.share(6, 1, 16, 15, 100000);
    test.all_busy(50000);
    test.random_traffic(200000);
    $display("wrr: %0d errors", test.errors);
    if (test.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
