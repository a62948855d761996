interface fifo_bus (
    input logic clk
);
  logic        rst;
  logic        s_valid;
  logic        s_ready;
  logic [31:0] s_data;
  logic        m_valid;
  logic        m_ready;
  logic [31:0] m_data;
  logic [ 7:0] count;
endinterface

class fifo_test;
  virtual fifo_bus vif;
  int depth;
  string name;
  bit [31:0] expected_q[$];
  int errors;
  int cycle;
  int delivered;
  int full_cycles;
  bit last_rst;
  bit offer_taken;

  function new(virtual fifo_bus vif, int depth, string name);
    this.vif   = vif;
    this.depth = depth;
    this.name  = name;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 20) $display("%s cycle %0d: %s", name, cycle, what);
  endfunction

  // One cycle. At the falling edge the outputs already show the coming
  // rising edge, so they are checked first, then the inputs are driven and
  // the transfers of this cycle are taken from both.
  task step(int valid_percent, int ready_percent, bit rst);
    @(negedge vif.clk);
    cycle++;
    if (last_rst) begin
      if (vif.s_ready || vif.m_valid || vif.count != 0)
        fail($sformatf(
             "not empty after a reset edge: ready %0b valid %0b count %0d",
             vif.s_ready,
             vif.m_valid,
             vif.count
             ));
    end else begin
      if (vif.count != expected_q.size())
        fail($sformatf("count %0d with %0d entries held", vif.count, expected_q.size()));
      if (vif.m_valid != (expected_q.size() != 0))
        fail($sformatf("m_valid %0b with %0d entries held", vif.m_valid, expected_q.size()));
      if (vif.s_ready != (expected_q.size() < depth))
        fail($sformatf("s_ready %0b with %0d entries held", vif.s_ready, expected_q.size()));
      if (vif.m_valid && expected_q.size() != 0 && vif.m_data != expected_q[0])
        fail($sformatf("m_data %h expected %h", vif.m_data, expected_q[0]));
      if (expected_q.size() == depth) full_cycles++;
    end

    // an offered transfer stays until it is taken
    if (rst || !vif.s_valid || offer_taken) begin
      vif.s_valid = ($urandom_range(99) < valid_percent) && !rst;
      vif.s_data  = $urandom;
    end
    vif.m_ready = ($urandom_range(99) < ready_percent);
    vif.rst     = rst;

    // transfers of this cycle
    if (rst) begin
      expected_q.delete();
    end else begin
      if (vif.m_valid && vif.m_ready) begin
        if (expected_q.size() != 0) void'(expected_q.pop_front());
        delivered++;
      end
      if (vif.s_valid && vif.s_ready) expected_q.push_back(vif.s_data);
    end
    offer_taken = vif.s_valid && vif.s_ready;
    last_rst = rst;
  endtask

  task run();
    vif.s_valid = 1'b0;
    vif.s_data  = '0;
    vif.m_ready = 1'b0;
    vif.rst     = 1'b1;
    last_rst    = 1'b1;
    offer_taken = 1'b0;
    @(posedge vif.clk);
    repeat (4) step(0, 0, 1'b1);

    // fill, then stream at full rate
    repeat (depth + 4) step(100, 0, 1'b0);
    if (expected_q.size() != depth)
      fail($sformatf("filled to %0d of %0d", expected_q.size(), depth));
    begin
      int start = delivered;
      repeat (1000) step(100, 100, 1'b0);
      if (delivered - start != 1000)
        fail($sformatf("%0d pops in 1000 full-rate cycles", delivered - start));
    end

    // random traffic
    for (int phase = 0; phase < 6; phase++) begin
      int valid_percent = (phase % 3 == 0) ? 50 : (phase % 3 == 1) ? 90 : 20;
      int ready_percent = (phase % 3 == 0) ? 50 : (phase % 3 == 1) ? 20 : 90;
      repeat (3000) step(valid_percent, ready_percent, 1'b0);
    end

    // reset while full
    repeat (depth + 4) step(100, 0, 1'b0);
    repeat (2) step(100, 0, 1'b1);
    repeat (2000) step(60, 60, 1'b0);

    // drain
    repeat (depth + 4) step(0, 100, 1'b0);
    if (expected_q.size() != 0) fail($sformatf("%0d entries left after drain", expected_q.size()));
    $display("%s: delivered %0d, %0d cycles full, errors %0d", name, delivered, full_cycles,
             errors);
  endtask
endclass

module tb_fifo;
  localparam int DEPTHS[3] = '{2, 4, 16};

  logic clk = 1'b0;
  always #1 clk = !clk;

  fifo_bus bus[3] (.clk(clk));

  for (genvar index = 0; index < 3; index++) begin : g_dut
    localparam int DEPTH = DEPTHS[index];
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
    wire [COUNT_WIDTH-1:0] count;

    assign bus[index].count = 8'(count);

    lcc_fifo #(
        .WIDTH(32),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk    (clk),
        .rst    (bus[index].rst),
        .s_valid(bus[index].s_valid),
        .s_ready(bus[index].s_ready),
        .s_data (bus[index].s_data),
        .m_valid(bus[index].m_valid),
        .m_ready(bus[index].m_ready),
        .m_data (bus[index].m_data),
        .count  (count)
    );

    lcc_axis_checker #(
        .WIDTH(32)
    ) u_input_protocol (
        .clk  (clk),
        .rst  (bus[index].rst),
        .valid(bus[index].s_valid),
        .ready(bus[index].s_ready),
        .data (bus[index].s_data)
    );
  end

  initial begin
    fifo_test tests[3];
    int errors = 0;
    int full_cycles = 0;
    tests[0] = new(bus[0], DEPTHS[0], "depth 2");
    tests[1] = new(bus[1], DEPTHS[1], "depth 4");
    tests[2] = new(bus[2], DEPTHS[2], "depth 16");
    fork
      tests[0].run();
      tests[1].run();
      tests[2].run();
    join
    foreach (tests[index]) begin
      errors += tests[index].errors;
      full_cycles += (tests[index].full_cycles > 100) ? 0 : 1;
    end
    if (errors == 0 && full_cycles == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
