interface skid_bus (
    input logic clk
);
  logic        rst;
  logic        enable;
  logic        s_valid;
  logic        s_ready;
  logic [39:0] s_data;
  logic        m_valid;
  logic        m_ready;
  logic [39:0] m_data;
  logic        s_ready_taken;
endinterface

class skid_test;
  virtual skid_bus vif;
  bit [39:0] expected_q[$];
  int errors;
  int cycle;
  int accepted;
  int delivered;
  bit last_rst;
  bit last_enable;
  bit last_m_ready;

  function new(virtual skid_bus vif);
    this.vif = vif;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 20) $display("cycle %0d: %s", cycle, what);
  endfunction

  function bit [39:0] random_data();
    return {8'($urandom), $urandom};
  endfunction

  // One cycle. At the falling edge the outputs already show the coming
  // rising edge, so they are checked first, then the inputs are driven and
  // the transfers of this cycle are taken from both.
  task step(int valid_percent, int ready_percent, bit enable, bit rst);
    @(negedge vif.clk);
    cycle++;
    if (last_rst) begin
      if (vif.s_ready || vif.m_valid) fail("ready or valid high after a reset edge");
    end else begin
      if (vif.m_valid != (expected_q.size() != 0))
        fail($sformatf("m_valid %0b with %0d entries held", vif.m_valid, expected_q.size()));
      if (last_enable && last_m_ready && !vif.s_ready)
        fail("s_ready low after a cycle with the output draining");
    end
    if (!last_enable && vif.s_ready) fail("s_ready high one cycle after enable low");

    // an offered transfer stays until it is taken
    if (rst || !vif.s_valid || vif.s_ready_taken) begin
      vif.s_valid = ($urandom_range(99) < valid_percent) && !rst;
      vif.s_data  = random_data();
    end
    vif.m_ready = ($urandom_range(99) < ready_percent);
    vif.enable  = enable;
    vif.rst     = rst;

    // transfers of this cycle
    if (rst) begin
      expected_q.delete();
    end else begin
      if (vif.m_valid && vif.m_ready) begin
        if (expected_q.size() == 0) fail("output without input");
        else begin
          if (vif.m_data != expected_q[0])
            fail($sformatf("m_data %h expected %h", vif.m_data, expected_q[0]));
          void'(expected_q.pop_front());
        end
        delivered++;
      end
      if (vif.s_valid && vif.s_ready) begin
        expected_q.push_back(vif.s_data);
        accepted++;
      end
      if (expected_q.size() > 2) fail($sformatf("%0d entries held", expected_q.size()));
    end
    vif.s_ready_taken = vif.s_valid && vif.s_ready;
    last_rst = rst;
    last_enable = enable;
    last_m_ready = vif.m_ready;
  endtask

  task run();
    int start_count;
    int streamed;
    vif.s_valid       = 1'b0;
    vif.s_data        = '0;
    vif.m_ready       = 1'b0;
    vif.enable        = 1'b1;
    vif.rst           = 1'b1;
    vif.s_ready_taken = 1'b0;
    last_rst          = 1'b1;
    last_enable       = 1'b1;
    @(posedge vif.clk);
    repeat (5) step(0, 0, 1'b1, 1'b1);

    // full rate
    repeat (4) step(100, 100, 1'b1, 1'b0);
    start_count = delivered;
    repeat (2000) step(100, 100, 1'b1, 1'b0);
    streamed = delivered - start_count;
    if (streamed != 2000) fail($sformatf("%0d transfers in 2000 full-rate cycles", streamed));
    else $display("full rate: 2000 transfers in 2000 cycles");

    // random traffic
    for (int phase = 0; phase < 8; phase++) begin
      int valid_percent = (phase % 4 == 0) ? 50 : (phase % 4 == 1) ? 90 : (phase % 4 == 2) ? 30 : 100;
      int ready_percent = (phase % 4 == 0) ? 50 : (phase % 4 == 1) ? 30 : (phase % 4 == 2) ? 90 : 70;
      repeat (3000) step(valid_percent, ready_percent, 1'b1, 1'b0);
    end

    // enable toggling
    begin
      bit enable = 1'b1;
      repeat (4000) begin
        if ($urandom_range(99) < 10) enable = !enable;
        step(80, 60, enable, 1'b0);
      end
    end

    // reset in the middle of traffic
    repeat (100) step(90, 40, 1'b1, 1'b0);
    repeat (3) step(90, 40, 1'b1, 1'b1);
    repeat (2000) step(70, 70, 1'b1, 1'b0);

    // drain
    repeat (10) step(0, 100, 1'b1, 1'b0);
    if (expected_q.size() != 0) fail($sformatf("%0d entries left after drain", expected_q.size()));
    $display("accepted %0d delivered %0d errors %0d", accepted, delivered, errors);
  endtask
endclass

module tb_skid;
  logic clk = 1'b0;
  always #1 clk = !clk;

  skid_bus bus (.clk(clk));

  lcc_skid #(
      .WIDTH(40)
  ) u_dut (
      .clk    (clk),
      .rst    (bus.rst),
      .enable (bus.enable),
      .s_valid(bus.s_valid),
      .s_ready(bus.s_ready),
      .s_data (bus.s_data),
      .m_valid(bus.m_valid),
      .m_ready(bus.m_ready),
      .m_data (bus.m_data)
  );

  lcc_axis_checker #(
      .WIDTH(40)
  ) u_input_protocol (
      .clk  (clk),
      .rst  (bus.rst),
      .valid(bus.s_valid),
      .ready(bus.s_ready),
      .data (bus.s_data)
  );

  initial begin
    skid_test test = new(bus);
    test.run();
    if (test.errors == 0 && test.delivered > 10000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
