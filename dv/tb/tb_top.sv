`timescale 1ns / 1ps

module tb_top;
  import lcc_tb_pkg::*;

  lcc_clock_if clock_bus ();
  lcc_txreq_if txreq_bus ();
  lcc_txgnt_if txgnt_bus ();
  lcc_fb_if fb_bus ();
  lcc_axil_if axil_bus ();

  // 2.2 ns clock, sample point 0.1 ns before each rising edge
  initial begin
    clock_bus.clk = 1'b0;
    clock_bus.sample = 1'b0;
    clock_bus.rst = 1'b1;
    clock_bus.time_ns = 64'd0;
    txreq_bus.tvalid = 1'b0;
    txreq_bus.tdata = '0;
    txgnt_bus.tready = 1'b0;
    fb_bus.tvalid = 1'b0;
    fb_bus.tdata = '0;
    forever begin
      #1.0;
      clock_bus.sample = 1'b1;
      #0.1;
      clock_bus.clk = 1'b1;
      #1.0;
      clock_bus.sample = 1'b0;
      #0.1;
      clock_bus.clk = 1'b0;
    end
  end

  lcc_top #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ),
      .MP_EN    (MP_EN),
      .TRIM_EN  (TRIM_EN)
  ) dut (
      .clk                (clock_bus.clk),
      .rst                (clock_bus.rst),
      .time_ns            (clock_bus.time_ns),
      .s_axis_txreq_tvalid(txreq_bus.tvalid),
      .s_axis_txreq_tready(txreq_bus.tready),
      .s_axis_txreq_tdata (txreq_bus.tdata),
      .m_axis_txgnt_tvalid(txgnt_bus.tvalid),
      .m_axis_txgnt_tready(txgnt_bus.tready),
      .m_axis_txgnt_tdata (txgnt_bus.tdata),
      .s_axis_fb_tvalid   (fb_bus.tvalid),
      .s_axis_fb_tready   (fb_bus.tready),
      .s_axis_fb_tdata    (fb_bus.tdata),
      .s_axil_awvalid     (axil_bus.awvalid),
      .s_axil_awready     (axil_bus.awready),
      .s_axil_awaddr      (axil_bus.awaddr),
      .s_axil_awprot      (axil_bus.awprot),
      .s_axil_wvalid      (axil_bus.wvalid),
      .s_axil_wready      (axil_bus.wready),
      .s_axil_wdata       (axil_bus.wdata),
      .s_axil_wstrb       (axil_bus.wstrb),
      .s_axil_bvalid      (axil_bus.bvalid),
      .s_axil_bready      (axil_bus.bready),
      .s_axil_bresp       (axil_bus.bresp),
      .s_axil_arvalid     (axil_bus.arvalid),
      .s_axil_arready     (axil_bus.arready),
      .s_axil_araddr      (axil_bus.araddr),
      .s_axil_arprot      (axil_bus.arprot),
      .s_axil_rvalid      (axil_bus.rvalid),
      .s_axil_rready      (axil_bus.rready),
      .s_axil_rdata       (axil_bus.rdata),
      .s_axil_rresp       (axil_bus.rresp)
  );

  lcc_axis_checker #(
      .WIDTH(64)
  ) u_txreq_protocol (
      .clk  (clock_bus.clk),
      .rst  (clock_bus.rst),
      .valid(txreq_bus.tvalid),
      .ready(txreq_bus.tready),
      .data (txreq_bus.tdata)
  );

  lcc_axis_checker #(
      .WIDTH(64)
  ) u_txgnt_protocol (
      .clk  (clock_bus.clk),
      .rst  (clock_bus.rst),
      .valid(txgnt_bus.tvalid),
      .ready(txgnt_bus.tready),
      .data (txgnt_bus.tdata)
  );

  lcc_axis_checker #(
      .WIDTH(128)
  ) u_fb_protocol (
      .clk  (clock_bus.clk),
      .rst  (clock_bus.rst),
      .valid(fb_bus.tvalid),
      .ready(fb_bus.tready),
      .data (fb_bus.tdata)
  );

  lcc_axil_checker #(
      .ADDR_WIDTH(12),
      .DATA_WIDTH(32)
  ) u_axil_protocol (
      .clk    (clock_bus.clk),
      .rst    (clock_bus.rst),
      .awvalid(axil_bus.awvalid),
      .awready(axil_bus.awready),
      .awaddr (axil_bus.awaddr),
      .wvalid (axil_bus.wvalid),
      .wready (axil_bus.wready),
      .wdata  (axil_bus.wdata),
      .wstrb  (axil_bus.wstrb),
      .bvalid (axil_bus.bvalid),
      .bready (axil_bus.bready),
      .bresp  (axil_bus.bresp),
      .arvalid(axil_bus.arvalid),
      .arready(axil_bus.arready),
      .araddr (axil_bus.araddr),
      .rvalid (axil_bus.rvalid),
      .rready (axil_bus.rready),
      .rdata  (axil_bus.rdata),
      .rresp  (axil_bus.rresp)
  );

  // store probe, for measurement only
`ifdef LCC_NO_STORE_PROBE
  assign clock_bus.probe_valid = 1'b0;
  assign clock_bus.probe_sequence = '0;
`else
  assign clock_bus.probe_valid = dut.u_store.fb_window_valid;
  assign clock_bus.probe_sequence = dut.u_store.fb_window_sequence[15:0];
`endif

`ifdef LCC_SYSTEM_TESTS
  // Grant cause probe of the system throughput test. It reads the store's
  // release and arrival issue, its release record stage, the calendar's
  // ready lists and node count, and the intake's free node count.
  lcc_grant_probe_if grant_probe ();

  for (genvar bank = 0; bank < 4; bank++) begin : g_grant_probe_bank
    assign grant_probe.rel_waiting[bank] = dut.u_store.u_issue.u_queues.rel_count_reg[bank] != 0;
    assign grant_probe.fb_bank[bank] = dut.u_store.fb_issue && dut.u_store.fb_issue_bank == bank;
    assign grant_probe.enq_bank[bank] = dut.u_store.enq_issue && dut.u_store.enq_issue_bank == bank;
    assign grant_probe.cmd_bank[bank] = dut.u_store.cmd_issue && dut.u_store.cmd_conn[1:0] == bank;
    assign grant_probe.rel_bank[bank] = dut.u_store.rel_issue && dut.u_store.rel_issue_bank == bank;
    assign grant_probe.enq_waiting[bank] = dut.u_store.u_issue.u_queues.enq_count_reg[bank] != 0;
  end
  assign grant_probe.rel_issue = dut.u_store.rel_issue;
  assign grant_probe.rel_can = dut.u_store.u_issue.u_pick.rel_ok;
  assign grant_probe.output_credit = dut.u_store.out_credit_ok[1];
  assign grant_probe.insert_credit = dut.u_store.u_issue.u_pick.insert_ok_grant;
  assign grant_probe.rel_record = dut.u_store.u_datapath.u_release_pipeline.u_records.rel_at_record;
  assign grant_probe.rel_granted = dut.u_store.u_datapath.u_release_pipeline.rel_grant_reg[10];
  assign grant_probe.rel_parked = !dut.u_store.u_datapath.u_release_pipeline.rel_stale_reg[10] &&
      !dut.u_store.u_datapath.u_release_pipeline.rel_pop_reg[10];
  assign grant_probe.calendar_ready = |dut.ready_nonempty;
  assign grant_probe.release_ready = dut.release_ready;
  assign grant_probe.calendar_nodes = 32'(dut.u_calendar.node_count);
  assign grant_probe.pool_free = 32'(dut.u_admit.free_count_reg);
  assign grant_probe.intake_blocked = txreq_bus.tvalid && !txreq_bus.tready;
  assign grant_probe.enq_issue = dut.u_store.enq_issue;
  assign grant_probe.enq_can = dut.u_store.u_issue.u_pick.enq_ok;
  assign grant_probe.arrival_credit = dut.u_store.out_credit_ok[0];
  assign grant_probe.store_refused = dut.enq_valid && !dut.enq_ready;
`endif

  initial begin
    string test_name;
    lcc_base_test test;
    lcc_env env;
    env = new(clock_bus, txreq_bus, txgnt_bus, fb_bus, axil_bus);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset_values";
    test = lcc_create_directed_test(test_name, env);
`ifdef LCC_SYSTEM_TESTS
    lcc_system_test::grant_probe = grant_probe;
    if (test == null) test = lcc_create_system_test(test_name, env);
`endif
`ifdef LCC_ORDER_TESTS
    if (test == null) test = lcc_create_order_test(test_name, env);
`endif
`ifdef LCC_TIMEOUT_TESTS
    if (test == null) test = lcc_create_timeout_test(test_name, env);
`endif
`ifdef LCC_CONTENTION_TESTS
    if (test == null) test = lcc_create_contention_test(test_name, env);
`endif
    if (test == null) begin
      $display("unknown test %s", test_name);
      $display("TEST FAILED");
      $finish;
    end
    test.name = test_name;
    test.run();
    $finish;
  end
endmodule
