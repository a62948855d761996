module lcc_csr_checker #(
    parameter NUM_CLASSES = 8,
    parameter PROFILE_WIDTH = 304,
    parameter NUM_COUNTERS = 23,
    parameter CONN_FIELD_WIDTH = 13,
    parameter CLASS_WIDTH = 3,
    parameter DRAIN_CYCLES = 64,
    parameter DRAIN_WIDTH = 7,
    parameter PATH_COUNTER = 24,
    parameter AMOUNT_WIDTH = 5
) (
    input wire                                 clk,
    input wire                                 rst,
    input wire                                 port_rst,
    input wire                                 s_axil_awvalid,
    input wire                                 s_axil_awready,
    input wire [                         11:0] s_axil_awaddr,
    input wire                                 s_axil_wvalid,
    input wire                                 s_axil_wready,
    input wire [                         31:0] s_axil_wdata,
    input wire [                          3:0] s_axil_wstrb,
    input wire                                 s_axil_bvalid,
    input wire                                 s_axil_bready,
    input wire [                          1:0] s_axil_bresp,
    input wire                                 s_axil_arvalid,
    input wire                                 s_axil_arready,
    input wire [                         11:0] s_axil_araddr,
    input wire                                 s_axil_rvalid,
    input wire                                 s_axil_rready,
    input wire [                         31:0] s_axil_rdata,
    input wire [                          1:0] s_axil_rresp,
    input wire [              NUM_CLASSES-1:0] profile_select,
    input wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer0,
    input wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer1,
    input wire                                 cmd_valid,
    input wire                                 cmd_ready,
    input wire [                          1:0] cmd_op,
    input wire [         CONN_FIELD_WIDTH-1:0] cmd_conn,
    input wire [              CLASS_WIDTH-1:0] cmd_class,
    input wire                                 cmd_done,
    input wire                                 cmd_refused,
    input wire [             NUM_COUNTERS-1:0] count_increment,
    input wire [             AMOUNT_WIDTH-1:0] path_timeout_count,
    input wire                                 cmd_busy,
    input wire [              DRAIN_WIDTH-1:0] apply_drain,
    input wire [          NUM_COUNTERS*32-1:0] counter_values,
    input wire [             NUM_COUNTERS-1:0] counter_clear,
    input wire [             NUM_COUNTERS-1:0] internal_increment
);

  localparam [31:0] COUNTER_MAX = 32'hFFFF_FFFF;

  bit reset_seen = 1'b0;
  bit command_accepted;
  int unsigned cycles_since_flip;
  logic [NUM_CLASSES-1:0] previous_select;
  logic previous_rst;
  logic [NUM_CLASSES*PROFILE_WIDTH-1:0] previous_buffer0;
  logic [NUM_CLASSES*PROFILE_WIDTH-1:0] previous_buffer1;
  wire [NUM_CLASSES-1:0] flipped;

  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
    end
  end

  lcc_axil_checker #(
      .ADDR_WIDTH(12),
      .DATA_WIDTH(32)
  ) u_axil (
      .clk    (clk),
      .rst    (port_rst),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  // no transfer taken in reset
  axil_idle_in_reset :
  assert property (@(posedge clk) port_rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("AXI4-Lite ready high while rst is high");

  axil_no_response_in_reset :
  assert property (@(posedge clk) port_rst |-> !s_axil_bvalid && !s_axil_rvalid)
  else $error("AXI4-Lite response valid high while rst is high");

  // write address and data taken together
  write_readies_equal :
  assert property (@(posedge clk) s_axil_awready == s_axil_wready)
  else $error("AWREADY and WREADY differ");

  write_handshakes_together :
  assert property (@(posedge clk)
      (s_axil_awvalid && s_axil_awready) == (s_axil_wvalid && s_axil_wready))
  else $error("write address and data taken in different cycles");

  // write readies registered from the valids
  write_readies_after_valids :
  assert property (@(posedge clk) disable iff (port_rst) reset_seen && s_axil_awready |-> $past(
      s_axil_awvalid && s_axil_wvalid
  ))
  else $error("write readies high after a cycle without both write valids");

  write_readies_single :
  assert property (@(posedge clk) disable iff (port_rst)
      s_axil_awvalid && s_axil_awready |=> !s_axil_awready)
  else $error("write readies high in the cycle after a write handshake");

  // command handshake
  command_valid_known :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$isunknown(cmd_valid))
  else $error("cmd_valid is unknown after reset");

  command_valid_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cmd_valid && !cmd_ready |=> cmd_valid)
  else $error("cmd_valid dropped before cmd_ready");

  command_payload_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cmd_valid && !cmd_ready |=> $stable(
      {cmd_op, cmd_conn, cmd_class}
  ))
  else $error("command payload changed while stalled");

  command_op_known :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cmd_valid |-> cmd_op != 2'd0)
  else $error("command issued with op 0");

  command_valid_only_when_busy :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cmd_valid |-> cmd_busy)
  else $error("cmd_valid while no command is running");

  always @(posedge clk) begin
    if (rst) begin
      command_accepted <= 1'b0;
    end else if (cmd_done) begin
      command_accepted <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      command_accepted <= 1'b1;
    end
  end

  // store side of the command contract
  command_done_after_accept :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      cmd_done |-> cmd_busy && (command_accepted || (cmd_valid && cmd_ready)))
  else $error("cmd_done without an accepted command");

  command_refused_with_done :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) cmd_refused |-> cmd_done)
  else $error("cmd_refused without cmd_done");

  // apply drain
  always @(posedge clk) begin
    previous_select <= profile_select;
    previous_rst <= rst;
    previous_buffer0 <= profile_buffer0;
    previous_buffer1 <= profile_buffer1;
    if (rst) begin
      cycles_since_flip <= DRAIN_CYCLES;
    end else if (flipped != 0) begin
      cycles_since_flip <= 0;
    end else if (cycles_since_flip < DRAIN_CYCLES) begin
      cycles_since_flip <= cycles_since_flip + 1;
    end
  end

  assign flipped = previous_rst ? '0 : profile_select ^ previous_select;

  drain_bound :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) apply_drain <= DRAIN_CYCLES)
  else $error("apply drain count %0d out of range", apply_drain);

  one_class_flips :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $onehot0(flipped))
  else $error("classes %b flipped in one cycle", flipped);

  flip_after_drain :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      flipped != 0 |-> cycles_since_flip >= DRAIN_CYCLES)
  else $error("profile flipped %0d cycles after the previous flip", cycles_since_flip + 1);

  busy_after_flip :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) flipped != 0 |-> apply_drain == DRAIN_CYCLES)
  else $error("apply drain not started by a flip");

  // double buffers
  // The loops below index the port vectors directly. A net declared inside
  // such a loop is sampled from another iteration by the assertions of this
  // simulator release.
  genvar class_index;
  generate
    for (class_index = 0; class_index < NUM_CLASSES; class_index++) begin : class_check
      active_buffer0_stable :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          !previous_rst && !previous_select[class_index]
          |-> profile_buffer0[PROFILE_WIDTH*class_index+:PROFILE_WIDTH]
          == previous_buffer0[PROFILE_WIDTH*class_index+:PROFILE_WIDTH])
      else $error("class %0d buffer 0 changed while active", class_index);

      active_buffer1_stable :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          !previous_rst && previous_select[class_index]
          |-> profile_buffer1[PROFILE_WIDTH*class_index+:PROFILE_WIDTH]
          == previous_buffer1[PROFILE_WIDTH*class_index+:PROFILE_WIDTH])
      else $error("class %0d buffer 1 changed while active", class_index);

      inactive_written_at_flip :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          !previous_rst
          && (profile_buffer0[PROFILE_WIDTH*class_index+:PROFILE_WIDTH]
          != previous_buffer0[PROFILE_WIDTH*class_index+:PROFILE_WIDTH]
          || profile_buffer1[PROFILE_WIDTH*class_index+:PROFILE_WIDTH]
          != previous_buffer1[PROFILE_WIDTH*class_index+:PROFILE_WIDTH])
          |-> flipped[class_index])
      else $error("class %0d buffer changed without a flip", class_index);
    end
  endgenerate

  // error counters
  genvar counter_index;
  generate
    for (counter_index = 0; counter_index < NUM_COUNTERS; counter_index++) begin : counter_check
      wire [32:0] amount = counter_index == PATH_COUNTER ? {28'd0, path_timeout_count}
          : {32'd0, count_increment[counter_index] || internal_increment[counter_index]};
      wire [32:0] sum = {1'b0, counter_values[32*counter_index+:32]} + amount;
      wire [31:0] expected = sum[32] ? COUNTER_MAX : sum[31:0];
      // The expected value is kept in a register, since $past of this
      // derived wire read the later cycle's amount in Verilator.
      reg [31:0] expected_reg;

      always @(posedge clk) expected_reg <= expected;

      clear_wins :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          counter_clear[counter_index] |=> counter_values[32*counter_index+:32] == 0)
      else $error("counter %0d not zero after a clear", counter_index);

      increments_by_amount :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          !counter_clear[counter_index] && amount != 0
          && counter_values[32*counter_index+:32] != COUNTER_MAX
          |=> counter_values[32*counter_index+:32] == expected_reg)
      else $error("counter %0d missed an increment", counter_index);

      holds_without_event :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          !counter_clear[counter_index]
          && (amount == 0 || counter_values[32*counter_index+:32] == COUNTER_MAX)
          |=> $stable(
          counter_values[32*counter_index+:32]
      ))
      else $error("counter %0d changed without an event", counter_index);
    end
  endgenerate

  final begin
    reset_seen_by_end :
    assert (reset_seen)
    else $error("no reset seen, so nothing was checked");
  end

endmodule

bind lcc_csr lcc_csr_checker #(
    .NUM_CLASSES(NUM_CLASSES),
    .PROFILE_WIDTH(PROFILE_WIDTH),
    .NUM_COUNTERS(NUM_COUNTERS),
    .CONN_FIELD_WIDTH(CONN_FIELD_WIDTH),
    .CLASS_WIDTH(CLASS_WIDTH),
    .DRAIN_CYCLES(APPLY_DRAIN_CYCLES),
    .DRAIN_WIDTH(DRAIN_WIDTH),
    .PATH_COUNTER(COUNT_PATH_TIMEOUT),
    .AMOUNT_WIDTH(PATH_COUNT_WIDTH)
) u_lcc_csr_checker (
    .clk               (clk),
    .rst               (rst),
    .port_rst          (port_rst),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_awaddr     (s_axil_awaddr),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_wdata      (s_axil_wdata),
    .s_axil_wstrb      (s_axil_wstrb),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_araddr     (s_axil_araddr),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .profile_select    (profile_select),
    .profile_buffer0   (profile_buffer0),
    .profile_buffer1   (profile_buffer1),
    .cmd_valid         (cmd_valid),
    .cmd_ready         (cmd_ready),
    .cmd_op            (cmd_op),
    .cmd_conn          (cmd_conn),
    .cmd_class         (cmd_class),
    .cmd_done          (cmd_done),
    .cmd_refused       (cmd_refused),
    .count_increment   (count_increment),
    .path_timeout_count(path_timeout_count),
    .cmd_busy          (cmd_busy),
    .apply_drain       (u_profiles.apply_drain_reg),
    .counter_values    (counter_values),
    .counter_clear     (counter_clear),
    .internal_increment(internal_increment)
);
