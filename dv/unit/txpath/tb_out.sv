interface out_bus (
    input logic clk
);
  logic         rst;
  logic         s0_valid;
  logic         s0_ready;
  logic [ 63:0] s0_data;
  logic [  2:0] reserve;
  logic [  2:0] cancel;
  logic [  2:0] push;
  logic [191:0] push_data;
  logic [  3:0] credit_ok;
  logic         m_valid;
  logic         m_ready;
  logic [ 63:0] m_data;
endinterface

// Records carry their source in bits 63:62 and a sequence number below, so
// the scoreboard can tell order per source.
class out_test;
  localparam int NUM_SOURCES = 4;

  virtual out_bus vif;
  int depth;
  int errors;
  int cycle;
  bit fault_unreserved_push;

  // store side model of sources 1 to 3
  int reservations[NUM_SOURCES];
  int due_q[NUM_SOURCES][$];
  int sequence_sent[NUM_SOURCES];
  int sequence_seen[NUM_SOURCES];
  bit [63:0] expected_q[NUM_SOURCES][$];
  int delivered;
  int delivered_from[NUM_SOURCES];
  int exhausted_cycles[NUM_SOURCES];
  bit offer_taken;
  bit last_rst = 1'b1;

  function new(virtual out_bus vif, int depth);
    this.vif = vif;
    this.depth = depth;
    fault_unreserved_push = $test$plusargs("fault_unreserved_push");
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 30) $display("out cycle %0d: %s", cycle, what);
  endfunction

  function bit [63:0] record(int source);
    sequence_sent[source]++;
    return {2'(source), 30'($urandom), 32'(sequence_sent[source])};
  endfunction

  // One cycle. Outputs are checked at the falling edge, then the inputs of
  // the coming rising edge are driven and its transfers recorded.
  task step(int source0_percent, int reserve_percent, int cancel_percent, int ready_percent,
            bit rst);
    @(negedge vif.clk);
    cycle++;
    if (!last_rst) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        // the record in the output register no longer holds a credit
        int held = expected_q[source].size() - int'(vif.m_valid && vif.m_data[63:62] == source);
        bit expected_credit = held + reservations[source] < depth;
        if (vif.credit_ok[source] != expected_credit)
          fail($sformatf(
               "source %0d credit %0b with %0d held and %0d reserved",
               source,
               vif.credit_ok[source],
               held,
               reservations[source]
               ));
        if (!expected_credit) exhausted_cycles[source]++;
      end
      if (vif.s0_ready != vif.credit_ok[0]) fail("source 0 ready differs from its credit");
    end

    // source 0 stream, held until taken
    if (rst || !vif.s0_valid || offer_taken) begin
      vif.s0_valid = !rst && $urandom_range(99) < source0_percent;
      vif.s0_data  = vif.s0_valid ? record(0) : 64'd0;
    end

    // store sources: due records push, some reservations end without one
    vif.reserve = 0;
    vif.cancel  = 0;
    vif.push    = 0;
    for (int source = 1; source < NUM_SOURCES; source++) begin
      int lane = source - 1;
      if (due_q[source].size() != 0 && due_q[source][0] <= cycle) begin
        void'(due_q[source].pop_front());
        if ($urandom_range(99) < cancel_percent) vif.cancel[lane] = 1;
        else begin
          vif.push[lane] = 1;
          vif.push_data[64*lane+:64] = record(source);
        end
      end
      if (!rst && vif.credit_ok[source] && $urandom_range(99) < reserve_percent) begin
        vif.reserve[lane] = 1;
        due_q[source].push_back(cycle + $urandom_range(12));
      end
      if (fault_unreserved_push && cycle > 500 && source == 2 && !vif.push[lane] && !vif.reserve[lane]
          && reservations[source] == 0) begin
        vif.push[lane] = 1;
        vif.push_data[64*lane+:64] = record(source);
        fault_unreserved_push = 0;
      end
    end
    vif.m_ready = $urandom_range(99) < ready_percent;
    vif.rst = rst;

    // transfers of the coming edge
    if (rst) begin
      foreach (reservations[source]) begin
        reservations[source] = 0;
        due_q[source].delete();
        expected_q[source].delete();
      end
    end else begin
      if (vif.m_valid && vif.m_ready) begin
        int source = vif.m_data[63:62];
        int sequence_number = vif.m_data[31:0];
        delivered++;
        delivered_from[source]++;
        if (expected_q[source].size() == 0)
          fail($sformatf("record %h from an empty source", vif.m_data));
        else begin
          bit [63:0] expected = expected_q[source].pop_front();
          if (vif.m_data != expected)
            fail($sformatf("record %h, expected %h", vif.m_data, expected));
        end
        if (sequence_number <= sequence_seen[source])
          fail($sformatf("source %0d out of order", source));
        sequence_seen[source] = sequence_number;
      end
      if (vif.s0_valid && vif.s0_ready) begin
        expected_q[0].push_back(vif.s0_data);
      end
      for (int source = 1; source < NUM_SOURCES; source++) begin
        int lane = source - 1;
        reservations[source] += int'(vif.reserve[lane]) - int'(vif.cancel[lane]) - int'(vif.push[lane]);
        if (vif.push[lane]) begin
          expected_q[source].push_back(vif.push_data[64*lane+:64]);
        end
      end
    end
    offer_taken = vif.s0_valid && vif.s0_ready;
    last_rst = rst;
  endtask

  task run();
    vif.s0_valid = 0;
    vif.reserve = 0;
    vif.cancel = 0;
    vif.push = 0;
    vif.push_data = '0;
    vif.m_ready = 0;
    repeat (3) step(0, 0, 0, 0, 1'b1);

    // full rate, every source busy
    begin
      int start = delivered;
      repeat (4000) step(100, 100, 0, 100, 1'b0);
      if (delivered - start < 3990)
        fail($sformatf("%0d records in 4000 busy cycles", delivered - start));
      for (int source = 0; source < NUM_SOURCES; source++)
      if (delivered_from[source] < 900)
        fail($sformatf("source %0d got %0d turns", source, delivered_from[source]));
    end

    // output stalled for a long time: credits run out and stay out
    foreach (exhausted_cycles[source]) exhausted_cycles[source] = 0;
    repeat (20000) step(80, 80, 10, 0, 1'b0);
    foreach (exhausted_cycles[source])
      if (exhausted_cycles[source] < 19000)
        fail($sformatf(
             "source %0d exhausted only %0d of 20000 stalled cycles",
             source,
             exhausted_cycles[source]
             ));

    // released: credits come back
    foreach (exhausted_cycles[source]) exhausted_cycles[source] = 0;
    repeat (200) step(0, 0, 0, 100, 1'b0);
    foreach (exhausted_cycles[source])
      if (exhausted_cycles[source] > 2 * depth * NUM_SOURCES)
        fail($sformatf(
             "source %0d stayed exhausted %0d cycles after the release",
             source,
             exhausted_cycles[source]
             ));
    foreach (due_q[source])
      if (due_q[source].size() != 0 || reservations[source] != 0)
        fail($sformatf("source %0d still holds reservations", source));

    // random mixes
    for (int phase = 0; phase < 9; phase++) begin
      int ready_percent = (phase % 3 == 0) ? 20 : (phase % 3 == 1) ? 60 : 100;
      repeat (8000) step(30 + 10 * phase, 50, 25, ready_percent, 1'b0);
    end

    // reset with records inside
    repeat (2) step(100, 100, 0, 0, 1'b1);
    repeat (5000) step(50, 50, 20, 70, 1'b0);

    // drain
    repeat (400) step(0, 0, 0, 100, 1'b0);
    for (int source = 0; source < NUM_SOURCES; source++)
      if (expected_q[source].size() != 0)
        fail($sformatf("source %0d kept %0d records", source, expected_q[source].size()));
    $display("out: %0d records delivered, from each source %0d %0d %0d %0d, errors %0d", delivered,
             delivered_from[0], delivered_from[1], delivered_from[2], delivered_from[3], errors);
  endtask
endclass

module tb_out;
  localparam int DEPTH = 16;

  logic clk = 1'b0;
  always #5 clk = !clk;

  out_bus bus (.clk(clk));

  lcc_out #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst      (bus.rst),
      .s0_valid (bus.s0_valid),
      .s0_ready (bus.s0_ready),
      .s0_data  (bus.s0_data),
      .reserve  (bus.reserve),
      .cancel   (bus.cancel),
      .push     (bus.push),
      .push_data(bus.push_data),
      .credit_ok(bus.credit_ok),
      .m_valid  (bus.m_valid),
      .m_ready  (bus.m_ready),
      .m_data   (bus.m_data)
  );

  initial begin
    out_test test;
    test = new(bus, DEPTH);
    test.run();
    if (test.errors == 0 && test.delivered > 50000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
