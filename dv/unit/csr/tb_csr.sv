`ifndef CSR_NUM_CONN
`define CSR_NUM_CONN 8192
`endif
`ifndef CSR_NUM_PATHS
`define CSR_NUM_PATHS 16
`endif
`ifndef CSR_NUM_REQ
`define CSR_NUM_REQ 4096
`endif
`ifndef CSR_MP_EN
`define CSR_MP_EN 1
`endif
`ifndef CSR_TRIM_EN
`define CSR_TRIM_EN 1
`endif

module tb_csr;
  import lcc_csr_tb_pkg::*;

  localparam int NUM_CONN = `CSR_NUM_CONN;
  localparam int NUM_PATHS = `CSR_NUM_PATHS;
  localparam int NUM_REQ = `CSR_NUM_REQ;
  localparam int MP_EN = `CSR_MP_EN;
  localparam int TRIM_EN = `CSR_TRIM_EN;
  localparam int WATCHDOG_CYCLES = 4_000_000;

  logic clk = 0;
  always #1 clk = !clk;

  lcc_csr_tb_if bus (.clk(clk));

  always @(posedge clk) bus.cycle <= bus.cycle + 1;

  assign bus.write_commit_probe = dut.write_commit;

  lcc_csr #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ),
      .MP_EN    (MP_EN),
      .TRIM_EN  (TRIM_EN)
  ) dut (
      .clk               (clk),
      .rst               (bus.rst),
      .port_rst          (bus.rst),
      .s_axil_awvalid    (bus.awvalid),
      .s_axil_awready    (bus.awready),
      .s_axil_awaddr     (bus.awaddr),
      .s_axil_awprot     (bus.awprot),
      .s_axil_wvalid     (bus.wvalid),
      .s_axil_wready     (bus.wready),
      .s_axil_wdata      (bus.wdata),
      .s_axil_wstrb      (bus.wstrb),
      .s_axil_bvalid     (bus.bvalid),
      .s_axil_bready     (bus.bready),
      .s_axil_bresp      (bus.bresp),
      .s_axil_arvalid    (bus.arvalid),
      .s_axil_arready    (bus.arready),
      .s_axil_araddr     (bus.araddr),
      .s_axil_arprot     (bus.arprot),
      .s_axil_rvalid     (bus.rvalid),
      .s_axil_rready     (bus.rready),
      .s_axil_rdata      (bus.rdata),
      .s_axil_rresp      (bus.rresp),
      .init_done         (bus.init_done),
      .lead_ns           (bus.lead_ns),
      .rtt_horizon       (bus.rtt_horizon),
      .profile_select    (bus.profile_select),
      .profile_buffer0   (bus.profile_buffer0),
      .profile_buffer1   (bus.profile_buffer1),
      .class_weights     (bus.class_weights),
      .cmd_valid         (bus.cmd_valid),
      .cmd_ready         (bus.cmd_ready),
      .cmd_op            (bus.cmd_op),
      .cmd_conn          (bus.cmd_conn),
      .cmd_class         (bus.cmd_class),
      .cmd_done          (bus.cmd_done),
      .cmd_refused       (bus.cmd_refused),
      .cmd_read_data     (bus.cmd_read_data),
      .count_increment   (bus.count_increment),
      .path_timeout_count(bus.path_timeout_count)
  );

  csr_model model;
  axil_master master;
  mock_store store;
  profile_monitor monitor;
  string test_name;

  // PATH_TIMEOUT counts slots, so its event carries an amount
  int path_amount = 1;
  assign bus.path_timeout_count =
      bus.count_increment[COUNT_PATH_TIMEOUT] ? PATH_COUNT_WIDTH'(path_amount) : '0;

  // counter preset, for saturation without 2^32 increments
  int preset_index = -1;
  bit [31:0] preset_value;
  event preset_event;

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : preset
    always @(preset_event) begin
      if (preset_index == index) begin
        force dut.u_counters.error_counter[index].count_reg = preset_value;
        #0 release dut.u_counters.error_counter[index].count_reg;
      end
    end
  end

  // The register map's write timing, sampled at the rising edge. The readies
  // rise in the cycle after one in which both valids are high, no handshake
  // takes place and the previous write has been made, in that cycle or
  // before. A write is made in the cycle after the later of its handshake
  // and the response handshake of the write before it. A reset drops the
  // write in flight, and the readies follow the valids through it.
  bit write_ready_expected = 0;
  bit write_waiting = 0;
  bit write_response_owed = 0;

  always @(posedge clk) begin
    bit handshake;
    bit made;
    if (bus.rst) begin
      write_ready_expected = bus.awvalid && bus.wvalid;
      write_waiting = 0;
      write_response_owed = 0;
    end else begin
      handshake = bus.awvalid && bus.awready && bus.wvalid && bus.wready;
      made = write_waiting && !write_response_owed;
      if (bus.awvalid || bus.wvalid || bus.awready || bus.wready || write_ready_expected
          || write_waiting || bus.write_commit_probe) begin
        check(bus.awready == write_ready_expected && bus.wready == write_ready_expected, $sformatf(
              "cycle %0d: awready %0d wready %0d, expected %0d",
              bus.cycle,
              bus.awready,
              bus.wready,
              write_ready_expected
              ));
        check(bus.write_commit_probe == made, $sformatf(
              "cycle %0d: write made %0d, expected %0d", bus.cycle, bus.write_commit_probe, made));
      end
      write_ready_expected = bus.awvalid && bus.wvalid && !handshake && (!write_waiting || made);
      if (made) begin
        write_waiting = 0;
        write_response_owed = 1;
      end
      if (handshake) write_waiting = 1;
      if (bus.bvalid && bus.bready) write_response_owed = 0;
    end
  end

  // helpers
  task automatic write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe = 4'hF);
    bit [1:0] response;
    master.write(address, data, strobe, response);
    check(response == (model.mapped(address) ? RESP_OKAY : RESP_SLVERR), $sformatf(
          "write %03h response %0d", address, response));
    model.write(address, data, strobe);
  endtask

  task automatic read(bit [11:0] address, output bit [31:0] data);
    bit [1:0] response;
    master.read(address, data, response);
    check(response == (model.mapped(address) ? RESP_OKAY : RESP_SLVERR), $sformatf(
          "read %03h response %0d", address, response));
  endtask

  // reads a register whose value does not depend on timing
  task automatic read_check(bit [11:0] address);
    bit [31:0] data;
    bit [31:0] expected;
    read(address, data);
    expected = model.read(address, bus.init_done, 1'b0);
    if (address[11:2] == STATUS[11:2]) begin
      data[STATUS_APPLY_BUSY] = 0;
    end
    check(data == expected, $sformatf("read %03h gave %08h, expected %08h", address, data, expected
          ));
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_dut();
    bus.rst = 1;
    wait_cycles(4);
    bus.rst = 0;
    model.reset();
    monitor.reset();
  endtask

  function automatic bit [11:0] random_address();
    int unsigned kind = $urandom_range(0, 9);
    bit [11:0] address = 12'($urandom);
    case (kind)
      0: address = 12'($urandom_range(0, 12'h0FF));
      1, 2: address = STAGING + 12'(4 * $urandom_range(0, 15));
      3: address = ACTIVE + 12'(4 * $urandom_range(0, 127));
      4: address = COUNTER + 12'(4 * $urandom_range(0, 31));
      5: address = 12'(4 * $urandom_range(0, 11));
      default: ;
    endcase
    return address;
  endfunction

  // The first write of a word may leave the low address bits set: they do
  // not select anything.
  function automatic bit [11:0] with_offset(bit [11:0] address);
    return {address[11:2], 2'($urandom)};
  endfunction

  // every address, reset values and access types
  task automatic test_reset_values();
    for (int word = 0; word < 1024; word++) begin
      read_check(12'(4 * word));
    end
  endtask

  task automatic test_register_access();
    bit [31:0] data;
    bit [11:0] address;

    // write every word, then read every word
    for (int word = 0; word < 1024; word++) begin
      address = 12'(4 * word);
      if (address == CMD_CTRL || address == APPLY) continue;
      write(with_offset(address), $urandom, 4'($urandom));
    end
    for (int word = 0; word < 1024; word++) begin
      read_check(with_offset(12'(4 * word)));
    end

    // random writes, each read back at once
    for (int iteration = 0; iteration < 3000; iteration++) begin
      address = random_address();
      if (address[11:2] == CMD_CTRL[11:2] || address[11:2] == APPLY[11:2]) continue;
      write(address, $urandom, 4'($urandom));
      read_check(address);
      if ($urandom_range(0, 3) == 0) read_check(random_address());
    end

    // outputs follow their registers
    write(LEAD, $urandom);
    write(RTT_HORIZON, $urandom);
    check(bus.lead_ns == model.lead[15:0], "lead_ns does not follow LEAD");
    check(bus.rtt_horizon == model.rtt_horizon[19:0], "rtt_horizon does not follow RTT_HORIZON");
  endtask

  // read and write threads together, with channel stalls
  task automatic test_concurrent_channels();
    bit [11:0] stable_addresses[$] = '{ID, CONFIG, CMD_STATUS, CMD_CTRL, APPLY};
    bit write_finished = 0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      for (int index = 0; index < PROFILE_WORDS; index++) begin
        stable_addresses.push_back(ACTIVE + 12'(64 * class_index + 4 * index));
      end
    end
    for (int index = 0; index < 8; index++) stable_addresses.push_back(CONN_DATA + 12'(4 * index));
    for (int index = 0; index < NUM_COUNTERS; index++)
      stable_addresses.push_back(COUNTER + 12'(4 * index));
    stable_addresses.push_back(12'h00C);
    stable_addresses.push_back(12'h3FC);

    master.write_stall_percent = 60;
    master.read_stall_percent = 60;
    master.max_gap = 8;
    fork
      begin
        bit [11:0] address;
        for (int iteration = 0; iteration < 1500; iteration++) begin
          case ($urandom_range(
              0, 3
          ))
            0: address = LEAD;
            1: address = RTT_HORIZON;
            2: address = CMD_CONN;
            default: address = STAGING + 12'(4 * $urandom_range(0, PROFILE_WORDS - 1));
          endcase
          if ($urandom_range(0, 4) == 0)
            address = stable_addresses[$urandom_range(0, stable_addresses.size()-1)];
          if (address == CMD_CTRL || address == APPLY) address = ID;
          write(address, $urandom, 4'($urandom));
        end
        write_finished = 1;
      end
      begin
        while (!write_finished) begin
          read_check(stable_addresses[$urandom_range(0, stable_addresses.size()-1)]);
        end
      end
    join

    // a stalled write response does not hold up reads
    master.max_gap = 3;
    master.read_stall_percent = 0;
    fork
      begin
        bit [1:0] response;
        master.write_stall_percent = 100;
        fork
          master.write(LEAD, 32'h1234, 4'hF, response);
          begin
            wait_cycles(300);
            master.write_stall_percent = 0;
          end
        join
        check(response == RESP_OKAY, "stalled LEAD write response");
        model.write(LEAD, 32'h1234, 4'hF);
      end
      begin
        wait_cycles(5);
        for (int iteration = 0; iteration < 20; iteration++) read_check(ID);
        check(bus.bvalid && !bus.bready, "write response not stalled during the reads");
      end
    join
    read_check(LEAD);

    // a stalled read response does not hold up writes
    fork
      begin
        bit [31:0] data;
        bit [ 1:0] response;
        master.read_stall_percent = 100;
        fork
          master.read(CONFIG, data, response);
          begin
            wait_cycles(300);
            master.read_stall_percent = 0;
          end
        join
        check(data == model.config_value(), "stalled CONFIG read");
      end
      begin
        wait_cycles(5);
        for (int iteration = 0; iteration < 10; iteration++) write(RTT_HORIZON, $urandom);
        check(bus.rvalid && !bus.rready, "read response not stalled during the writes");
      end
    join
    read_check(RTT_HORIZON);

    // write data long before its address, and an address long before its data
    for (int order = 0; order < 2; order++) begin
      bit data_first = order == 0;
      bit [31:0] data = data_first ? 32'h55AA : 32'hA55A;
      fork
        if (data_first) master.send_data(data, 4'h3);
        else master.send_address(LEAD);
        begin
          for (int cycle = 0; cycle < 40; cycle++) begin
            wait_cycles(1);
            check(!bus.awready && !bus.wready, "half of a write taken");
          end
          if (data_first) master.send_address(LEAD);
          else master.send_data(data, 4'h3);
        end
        begin
          wait_cycles(10);
          read_check(LEAD);
        end
      join
      while (!bus.bvalid) wait_cycles(1);
      check(bus.bresp == RESP_OKAY, "late write response");
      bus.bready = 1;
      wait_cycles(1);
      bus.bready = 0;
      model.write(LEAD, data, 4'h3);
      read_check(LEAD);
    end
    master.write_stall_percent = 30;
    master.read_stall_percent = 30;
    master.max_gap = 3;
  endtask

  // a reset while a write response and a read response wait for their readies
  task automatic test_reset_with_responses();
    fork
      master.send_address(LEAD);
      master.send_data($urandom, 4'hF);
      master.send_read_address(ID);
    join
    while (!bus.bvalid || !bus.rvalid) wait_cycles(1);
    bus.bready = 1;
    bus.rready = 1;
    fork
      reset_dut();
      repeat (4) begin
        @(posedge clk);
        check(!bus.bvalid && !bus.rvalid, $sformatf(
              "response valid while rst is high, b %0d r %0d", bus.bvalid, bus.rvalid));
      end
    join
    bus.bready = 0;
    bus.rready = 0;
  endtask

  // error counters
  task automatic drive_increments(int cycles, int percent);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      path_amount = $urandom_range(1, 16);
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        longint unsigned sum;
        bus.count_increment[index] = $urandom_range(0, 99) < percent;
        sum = longint'(model.counter[index]) + (!bus.count_increment[index] ? 0 :
            index == COUNT_PATH_TIMEOUT ? path_amount : 1);
        model.counter[index] = sum > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(sum);
      end
      @(negedge clk);
    end
    bus.count_increment = '0;
    path_amount = 1;
  endtask

  // The checker sees the preset as a counter change without an event, so
  // assertions are off for the cycle of the preset.
  task automatic preset_counter(int index, bit [31:0] value);
    $assertoff;
    preset_index = index;
    preset_value = value;
    ->preset_event;
    @(negedge clk);
    @(negedge clk);
    $asserton;
    model.counter[index] = value;
  endtask

  task automatic test_counters();
    bit [31:0] data;
    int index;

    // increments
    drive_increments(3000, 50);
    for (index = 0; index < NUM_COUNTERS; index++) read_check(COUNTER + 12'(4 * index));
    drive_increments(500, 5);
    for (index = 0; index < NUM_COUNTERS; index++) read_check(COUNTER + 12'(4 * index));

    // clear by any write, whatever the strobes
    for (index = 0; index < NUM_COUNTERS; index++) begin
      write(COUNTER + 12'(4 * index), $urandom, 4'($urandom));
      read_check(COUNTER + 12'(4 * index));
      read_check(COUNTER + 12'(4 * ((index + 1) % NUM_COUNTERS)));
    end

    // saturation
    for (index = 0; index < NUM_COUNTERS; index++)
      preset_counter(index, 32'hFFFF_FFF0 + 32'(index % 4));
    drive_increments(40, 60);
    for (index = 0; index < NUM_COUNTERS; index++) begin
      read(COUNTER + 12'(4 * index), data);
      check(data == 32'hFFFF_FFFF, $sformatf("counter %0d reads %08h after saturating", index, data
            ));
      read_check(COUNTER + 12'(4 * index));
    end
    preset_counter(5, 32'hFFFF_FFFE);
    bus.count_increment[5] = 1;
    @(negedge clk);
    bus.count_increment[5] = 0;
    read(COUNTER + 12'(4 * 5), data);
    check(data == 32'hFFFF_FFFF, "counter did not reach the maximum by one increment");
    model.counter[5] = 32'hFFFF_FFFF;
    for (index = 0; index < NUM_COUNTERS; index++) write(COUNTER + 12'(4 * index), 0, 4'h0);
    for (index = 0; index < NUM_COUNTERS; index++) read_check(COUNTER + 12'(4 * index));

    // clear and increment in the clearing cycle give 0
    for (int iteration = 0; iteration < 40; iteration++) begin
      bit [1:0] response;
      index = $urandom_range(0, NUM_COUNTERS - 1);
      drive_increments(5, 100);
      fork
        master.write(COUNTER + 12'(4 * index), $urandom, 4'($urandom), response);
        begin
          while (!dut.counter_clear[index]) @(negedge clk);
          bus.count_increment[index] = 1;
          @(negedge clk);
          bus.count_increment[index] = 0;
        end
      join
      model.counter[index] = 0;
      read_check(COUNTER + 12'(4 * index));
    end

    // clear while increments run on every cycle of the write
    for (int iteration = 0; iteration < 40; iteration++) begin
      bit [1:0] response;
      index = $urandom_range(0, NUM_COUNTERS - 1);
      bus.count_increment[index] = 1;
      master.write(COUNTER + 12'(4 * index), $urandom, 4'($urandom), response);
      bus.count_increment[index] = 0;
      read(COUNTER + 12'(4 * index), data);
      check(data <= master.last_b_handshake - master.last_write_handshake - 1, $sformatf(
            "counter %0d reads %0d after a clear %0d cycles before the response",
            index,
            data,
            master.last_b_handshake - master.last_write_handshake
            ));
      write(COUNTER + 12'(4 * index), 0);
    end
  endtask

  // connection commands
  task automatic issue_command(bit [1:0] op);
    write(CMD_CTRL, {30'($urandom), op});
  endtask

  task automatic expect_refusal_by_block(bit [1:0] op, string reason);
    int unsigned received_before = store.received;
    model.counter[COUNT_CMD_REFUSED]++;
    issue_command(op);
    if (!model.cmd_busy) begin
      model.cmd_done = 1;
      model.cmd_refused = 1;
    end
    read_check(CMD_STATUS);
    read_check(STATUS);
    read_check(COUNTER + 12'(4 * COUNT_CMD_REFUSED));
    check(store.received == received_before, {"a refused command reached the store: ", reason});
  endtask

  task automatic wait_command_done();
    bit [31:0] data;
    int polls = 0;
    do begin
      read(CMD_STATUS, data);
      polls++;
      if (data[0]) begin
        check(data[2:1] == 2'b00, $sformatf("CMD_STATUS %03b while busy", data[2:0]));
      end
    end while (data[0] && polls < 1000);
    check(!data[0], "command never completed");
  endtask

  task automatic run_command(bit [1:0] op, bit [12:0] conn, bit [2:0] class_field, bit busy_probe);
    int unsigned received_before = store.received;
    write(CMD_CONN, {13'($urandom), class_field, 3'($urandom), conn});
    store.hold = busy_probe;
    issue_command(op);
    model.cmd_busy = 1;
    model.cmd_done = 0;
    model.cmd_refused = 0;
    if (busy_probe) begin
      write(CMD_CONN, $urandom);
      while (store.received == received_before) @(negedge clk);
      check(store.op == op && store.conn == conn && store.class_field == class_field, $sformatf(
            "store saw op %0d conn %0d class %0d, expected %0d %0d %0d",
            store.op,
            store.conn,
            store.class_field,
            op,
            conn,
            class_field
            ));
      read_check(CMD_STATUS);
      read_check(STATUS);
      expect_refusal_by_block(2'($urandom_range(0, 3)), "busy");
      read_check(CMD_CONN);
      store.hold = 0;
    end
    wait_command_done();
    check(store.received == received_before + 1, "command not received exactly once");
    if (!busy_probe) begin
      check(store.op == op && store.conn == conn && store.class_field == class_field, $sformatf(
            "store saw op %0d conn %0d class %0d, expected %0d %0d %0d",
            store.op,
            store.conn,
            store.class_field,
            op,
            conn,
            class_field
            ));
    end
    model.cmd_busy = 0;
    model.cmd_done = 1;
    if (store.refused) begin
      model.cmd_refused = 1;
      model.counter[COUNT_CMD_REFUSED]++;
    end
    if (op == CMD_READ) begin
      for (int word = 0; word < CONN_DATA_WORDS; word++)
      model.conn_data[word] = store.read_data[32*word+:32];
    end
    read_check(CMD_STATUS);
    read_check(STATUS);
    for (int word = 0; word < CONN_DATA_WORDS; word++) read_check(CONN_DATA + 12'(4 * word));
  endtask

  task automatic test_commands();
    bit [12:0] conn;

    // before the sweep ends
    bus.init_done = 0;
    read_check(STATUS);
    write(CMD_CONN, 5);
    expect_refusal_by_block(CMD_OPEN, "init_done low");
    expect_refusal_by_block(CMD_READ, "init_done low");
    wait_cycles(10);
    bus.init_done = 1;
    read_check(STATUS);

    // op 0 and range
    expect_refusal_by_block(CMD_NONE, "op 0");
    if (NUM_CONN < 8192) begin
      write(CMD_CONN, 32'(NUM_CONN));
      expect_refusal_by_block(CMD_OPEN, "connection out of range");
      write(CMD_CONN, 32'h1FFF);
      expect_refusal_by_block(CMD_READ, "connection out of range");
    end
    model.counter[COUNT_CMD_REFUSED] = 0;
    write(COUNTER + 12'(4 * COUNT_CMD_REFUSED), 0);

    // accepted commands, with a busy probe on some
    store.refuse_percent = 30;
    for (int iteration = 0; iteration < 300; iteration++) begin
      conn = 13'($urandom_range(0, NUM_CONN - 1));
      if (iteration == 0) conn = 13'(NUM_CONN - 1);
      run_command(2'($urandom_range(1, 3)), conn, 3'($urandom), $urandom_range(0, 2) == 0);
      if ($urandom_range(0, 9) == 0) begin
        expect_refusal_by_block(CMD_NONE, "op 0");
      end
    end
    read_check(COUNTER + 12'(4 * COUNT_CMD_REFUSED));

    // a busy refusal in the cycle in which the store refuses the running command
    store.refuse_percent = 100;
    store.max_done_delay = 0;
    for (int iteration = 0; iteration < 5; iteration++) begin
      int unsigned received_before = store.received;
      store.hold = 1;
      store.release_on_write = 1;
      write(CMD_CONN, {13'd0, 3'($urandom), 3'd0, 13'($urandom_range(0, NUM_CONN - 1))});
      issue_command(CMD_OPEN);
      while (store.received == received_before) @(negedge clk);
      issue_command(CMD_CLOSE);
      wait_command_done();
      check(store.completed == received_before + 1, "store did not complete the held command");
      store.hold = 0;
      store.release_on_write = 0;
      model.cmd_busy = 0;
      model.cmd_done = 1;
      model.cmd_refused = 1;
      model.counter[COUNT_CMD_REFUSED] += 2;
      read_check(CMD_STATUS);
      read_check(COUNTER + 12'(4 * COUNT_CMD_REFUSED));
    end
    store.refuse_percent = 0;
    store.max_done_delay = 12;
  endtask

  // profile applies
  task automatic write_staging(profile_words_t words);
    for (int index = 0; index < PROFILE_WORDS; index++) begin
      if (words[index] != model.staging[index] || $urandom_range(0, 3) == 0) begin
        write(STAGING + 12'(4 * index), words[index] | ($urandom & ~profile_mask(index)));
      end
    end
  endtask

  // an apply with the outcome checked against the drain window
  task automatic apply(int class_index, output bit accepted);
    bit valid = model.profile_valid(model.staging);
    bit flip_seen = monitor.flip_seen;
    int unsigned previous_flip = monitor.last_flip;
    int unsigned since_flip;
    monitor.open_apply(class_index, model.staging);
    write(APPLY, {29'($urandom), 3'(class_index)});
    // The monitor samples at the falling edge as well. Waiting half a cycle
    // lets it record a flip at the response edge, and a later flip finds no
    // apply in flight.
    @(posedge clk);
    accepted = monitor.apply_flipped;
    monitor.apply_open = 0;
    since_flip = flip_seen ? master.last_write_handshake - previous_flip : 1000;
    if (accepted) begin
      check(monitor.apply_flip > master.last_write_handshake,
            "profile flipped before the apply write was taken");
    end else begin
      model.counter[COUNT_APPLY_REFUSED]++;
      check(!valid || since_flip <= APPLY_DRAIN_CYCLES, $sformatf(
            "valid apply refused %0d cycles after the last flip", since_flip));
    end
    if (valid && since_flip >= APPLY_DRAIN_CYCLES + 2) begin
      check(accepted, $sformatf("valid apply refused %0d cycles after the last flip", since_flip));
    end
    if (!valid) check(!accepted, "invalid profile accepted");
    model.apply_refused = !accepted;
    @(negedge clk);
  endtask

  task automatic wait_apply_idle();
    bit [31:0] data;
    do read(STATUS, data); while (data[STATUS_APPLY_BUSY]);
  endtask

  task automatic read_active(int class_index);
    for (int index = 0; index < PROFILE_WORDS; index++) begin
      read_check(ACTIVE + 12'(64 * class_index + 4 * index));
    end
  endtask

  // A read returns the registers of one cycle, a fixed number of cycles
  // after its address handshake. The offset is found from STATUS.init_done,
  // which the testbench drives, and is then used to time STATUS.apply_busy.
  int read_offset = -1;

  task automatic calibrate_read_offset();
    int low = 0;
    int high = 16;
    bit saved = bus.init_done;
    for (int trial = 0; trial < 80; trial++) begin
      bit level = trial[0];
      bit [31:0] data;
      int toggle;
      bus.init_done = !level;
      wait_cycles($urandom_range(1, 4));
      fork
        begin
          wait_cycles($urandom_range(0, 5));
          bus.init_done = level;
          toggle = bus.cycle;
        end
        begin
          bit [1:0] response;
          master.read(STATUS, data, response);
        end
      join
      if (data[0] == level) begin
        if (toggle - int'(master.last_ar_handshake) > low) low = toggle - master.last_ar_handshake;
      end else begin
        if (toggle - int'(master.last_ar_handshake) < high)
          high = toggle - master.last_ar_handshake;
      end
    end
    bus.init_done = saved;
    check(low + 1 == high, $sformatf("read offset not fixed, between %0d and %0d", low, high - 1));
    read_offset = low;
    $display("read offset %0d cycles after the address handshake", read_offset);
  endtask

  task automatic test_apply();
    bit accepted;
    bit [31:0] data;
    int class_index;
    int unsigned busy_reads;
    int unsigned idle_reads;
    int drain_targets[] = '{8, 16, 32, 48, 60, 61, 62, 63, 64, 65, 66};

    // each invalid field, then the boundary cases that pass
    for (int reason = 0; reason < 13; reason++) begin
      for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
        wait_apply_idle();
        write_staging(model.invalid_profile(reason));
        check(!model.profile_valid(model.staging), $sformatf(
              "reason %0d left a valid profile", reason));
        apply($urandom_range(0, NUM_CLASSES - 1), accepted);
        check(!accepted, $sformatf("apply with invalid field %0d accepted", reason));
        read_check(STATUS);
        read_check(COUNTER + 12'(4 * COUNT_APPLY_REFUSED));
      end
    end
    begin
      profile_words_t words = model.random_valid_profile();
      words[CWND_MAX] = words[CWND_MIN];
      words[PACE_MAX] = words[PACE_MIN];
      words[FILTER][11:8] = 2;
      words[SCHED][12:8] = 5'(model.path_limit());
      words[RTO][19:16] = 1;
      words[RTO_MAX] = 32'(words[RTO][15:0]);
      wait_apply_idle();
      write_staging(words);
      class_index = $urandom_range(0, NUM_CLASSES - 1);
      apply(class_index, accepted);
      check(accepted, "apply of a boundary profile refused");
      read_check(STATUS);
      read_active(class_index);
    end
    if (MP_EN == 0) begin
      profile_words_t words = model.random_valid_profile();
      words[SCHED][12:8] = 2;
      wait_apply_idle();
      write_staging(words);
      apply(0, accepted);
      check(!accepted, "PATH_COUNT 2 accepted without multipath");
    end

    // busy refusal and the drain length
    calibrate_read_offset();
    wait_apply_idle();
    write_staging(model.random_valid_profile());
    apply(3, accepted);
    check(accepted, "apply after the drain refused");
    apply(4, accepted);
    check(!accepted, "apply during the drain accepted");
    read_check(STATUS);
    busy_reads = 0;
    idle_reads = 0;
    while (idle_reads < 3) begin
      int unsigned flip = monitor.last_flip;
      int unsigned sample;
      read(STATUS, data);
      sample = master.last_ar_handshake + read_offset;
      check(data[STATUS_APPLY_BUSY] == (sample >= flip && sample < flip + APPLY_DRAIN_CYCLES),
            $sformatf(
            "apply_busy %0d in the cycle %0d after the flip", data[STATUS_APPLY_BUSY], sample - flip
            ));
      if (data[STATUS_APPLY_BUSY]) busy_reads++;
      else idle_reads++;
    end
    check(busy_reads > 3, "apply_busy seen in too few reads");

    // reads aimed at the edges of the drain window
    foreach (drain_targets[target_index]) begin
      int unsigned flip;
      int unsigned sample;
      wait_apply_idle();
      apply(target_index % NUM_CLASSES, accepted);
      check(accepted, "apply after the drain refused");
      flip = monitor.last_flip;
      master.max_gap = 0;
      while (bus.cycle + 1 + read_offset < flip + drain_targets[target_index]) @(negedge clk);
      read(STATUS, data);
      master.max_gap = 3;
      sample = master.last_ar_handshake + read_offset;
      check(data[STATUS_APPLY_BUSY] == (sample < flip + APPLY_DRAIN_CYCLES), $sformatf(
            "apply_busy %0d in the cycle %0d after the flip", data[STATUS_APPLY_BUSY], sample - flip
            ));
    end
    apply(4, accepted);
    check(accepted, "apply after the drain refused");
    read_active(4);
    read_active(3);
  endtask

  // applies at full rate while a consumer checks every class every cycle
  task automatic test_atomicity(int applies);
    bit accepted;
    int unsigned accepted_count = 0;
    int unsigned refused_count = 0;
    int class_index;
    master.max_gap = 1;
    master.write_stall_percent = 10;
    master.read_stall_percent = 10;
    for (int iteration = 0; iteration < applies; iteration++) begin
      if ($urandom_range(0, 4) == 0) begin
        write_staging(model.invalid_profile($urandom_range(0, 12)));
      end else if ($urandom_range(0, 1) == 0) begin
        write_staging(model.random_valid_profile());
      end
      class_index = $urandom_range(0, NUM_CLASSES - 1);
      apply(class_index, accepted);
      if (accepted) accepted_count++;
      else refused_count++;
      if ($urandom_range(0, 1) == 0) read_check(STATUS);
      if ($urandom_range(0, 9) == 0) read_active(class_index);
      if ($urandom_range(0, 9) == 0) wait_cycles($urandom_range(0, 100));
    end
    read_check(COUNTER + 12'(4 * COUNT_APPLY_REFUSED));
    for (class_index = 0; class_index < NUM_CLASSES; class_index++) read_active(class_index);
    $display("atomicity: %0d applies accepted, %0d refused, %0d consumer reads checked",
             accepted_count, refused_count, monitor.samples_checked);
    check(accepted_count > applies / 10, "too few applies accepted to exercise the buffers");
    master.max_gap = 3;
    master.write_stall_percent = 30;
    master.read_stall_percent = 30;
  endtask

  // faults the bound checker must catch
  task automatic fault_command_drop();
    bus.init_done = 1;
    store.ready_blocked = 1;
    write(CMD_CONN, 7);
    issue_command(CMD_OPEN);
    while (!bus.cmd_valid) @(negedge clk);
    wait_cycles(2);
    force dut.u_commands.cmd_valid_reg = 1'b0;
    wait_cycles(1);
    release dut.u_commands.cmd_valid_reg;
    wait_cycles(5);
  endtask

  task automatic fault_active_write();
    bit [NUM_CLASSES*PROFILE_WIDTH-1:0] value = bus.profile_buffer0 ^ 1;
    wait_cycles(5);
    force dut.u_profiles.profile_buffer0_reg = value;
    wait_cycles(1);
    release dut.u_profiles.profile_buffer0_reg;
    wait_cycles(5);
  endtask

  task automatic fault_spurious_done();
    bus.init_done = 1;
    wait_cycles(5);
    force bus.cmd_done = 1'b1;
    wait_cycles(1);
    release bus.cmd_done;
    wait_cycles(5);
  endtask

  task automatic fault_counter_jump();
    wait_cycles(5);
    preset_index = 9;
    preset_value = 32'h0000_1000;
    ->preset_event;
    wait_cycles(5);
  endtask

  initial begin
    bus.rst = 1;
    bus.cycle = 0;
    bus.awvalid = 0;
    bus.awaddr = 0;
    bus.awprot = 0;
    bus.wvalid = 0;
    bus.wdata = 0;
    bus.wstrb = 0;
    bus.bready = 0;
    bus.arvalid = 0;
    bus.araddr = 0;
    bus.arprot = 0;
    bus.rready = 0;
    bus.init_done = 0;
    bus.cmd_ready = 0;
    bus.cmd_done = 0;
    bus.cmd_refused = 0;
    bus.cmd_read_data = 0;
    bus.count_increment = 0;
    if (!$value$plusargs("csr_test=%s", test_name)) test_name = "all";
    model   = new(NUM_CONN, NUM_PATHS, NUM_REQ, MP_EN, TRIM_EN);
    master  = new(bus);
    store   = new(bus);
    monitor = new(bus, model);
    @(negedge clk);
    fork
      store.run();
      monitor.run();
    join_none
    reset_dut();

    case (test_name)
      "registers": begin
        test_reset_values();
        bus.init_done = 1;
        test_register_access();
        test_concurrent_channels();
        test_reset_with_responses();
        test_reset_values();
      end
      "counters": begin
        bus.init_done = 1;
        test_counters();
      end
      "commands": begin
        test_commands();
      end
      "apply": begin
        bus.init_done = 1;
        test_apply();
        test_atomicity(400);
      end
      "all": begin
        test_reset_values();
        test_commands();
        test_register_access();
        test_counters();
        test_apply();
        test_atomicity(150);
        test_reset_with_responses();
        test_reset_values();
      end
      "fault_command_drop": fault_command_drop();
      "fault_active_write": fault_active_write();
      "fault_spurious_done": fault_spurious_done();
      "fault_counter_jump": fault_counter_jump();
      default: check(0, {"unknown test ", test_name});
    endcase

    wait_cycles(50);
    $display("%0d checks, %0d errors, %0d cycles", check_count, error_count, bus.cycle);
    if (error_count == 0 && check_count > 1000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    wait (bus.cycle == WATCHDOG_CYCLES);
    $display("watchdog expired at cycle %0d", bus.cycle);
    $display("TEST FAILED");
    $finish;
  end

endmodule
