`timescale 1ns / 1ps

module tb_reset_axil_split;
  localparam NUM_CONN = 64;
  localparam RESPONSE_LIMIT = 60;
  localparam QUIET_CYCLES = 40;
  localparam SETTLE_CYCLES = 8;
  localparam FIRST_HALF_LEAD = 2;
  localparam int RESET_LENGTHS[2] = '{1, 3};
  localparam bit [11:0] LEAD = 12'h010;
  localparam bit [11:0] RTT_HORIZON = 12'h014;
  localparam bit [31:0] LEAD_RESET = 256;
  localparam bit [31:0] RTT_HORIZON_RESET = 500000;
  localparam bit [31:0] LEAD_BASE = 1000;
  localparam bit [31:0] RTT_HORIZON_BASE = 300000;
  localparam bit [1:0] OKAY = 2'b00;

  bit clk;
  bit rst;
  always #1 clk = !clk;

  logic [63:0] time_ns;
  wire s_axis_txreq_tready;
  wire s_axis_fb_tready;
  wire m_axis_txgnt_tvalid;
  wire [63:0] m_axis_txgnt_tdata;
  logic s_axil_awvalid;
  wire s_axil_awready;
  logic [11:0] s_axil_awaddr;
  logic s_axil_wvalid;
  wire s_axil_wready;
  logic [31:0] s_axil_wdata;
  wire s_axil_bvalid;
  wire [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  wire s_axil_arready;
  logic [11:0] s_axil_araddr;
  wire s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;

  lcc_top #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(4),
      .NUM_REQ  (64)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .time_ns            (time_ns),
      .s_axis_txreq_tvalid(1'b0),
      .s_axis_txreq_tready(s_axis_txreq_tready),
      .s_axis_txreq_tdata (64'd0),
      .m_axis_txgnt_tvalid(m_axis_txgnt_tvalid),
      .m_axis_txgnt_tready(1'b1),
      .m_axis_txgnt_tdata (m_axis_txgnt_tdata),
      .s_axis_fb_tvalid   (1'b0),
      .s_axis_fb_tready   (s_axis_fb_tready),
      .s_axis_fb_tdata    (128'd0),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (3'd0),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (4'hF),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (1'b1),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (3'd0),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (1'b1),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp)
  );

  typedef enum int {
    READIES_DIFFER,
    READY_WITHOUT_VALIDS,
    READY_BEFORE_VALIDS,
    READY_IN_RESET,
    VALID_IN_RESET,
    INVARIANTS
  } invariant_t;

  int errors;
  int shown;
  int cycle;
  int serial;
  string round;
  bit reported[INVARIANTS];
  // both write valids high at the last rising edge
  bit write_valids_before;
  // cycles of the handshakes of the access in flight, -1 until seen
  int read_taken;
  int address_taken;
  int data_taken;
  int read_answered;
  int write_answered;
  // halves accepted since the last reset cycle and not yet answered
  bit read_open;
  bit address_open;
  bit data_open;
  logic [31:0] read_data;
  logic [1:0] read_response;
  logic [1:0] write_response;
  // cycles from the presentation of the pair to each response, without a reset
  int read_due;
  int write_due;
  int resets_on_read_due;
  int resets_on_write_due;

  function automatic void error(string text);
    errors++;
    shown++;
    if (shown < 200) $display("ERROR cycle %0d, %s: %s", cycle, round, text);
  endfunction

  // A broken invariant tends to hold for many cycles, so only its first
  // cycle in each round is shown. Every cycle still counts as an error.
  function automatic void violation(invariant_t invariant, string text);
    if (!reported[invariant]) begin
      reported[invariant] = 1'b1;
      error($sformatf("%s (first such cycle of the round)", text));
    end else errors++;
  endfunction

  function automatic void start_round(string name);
    round = name;
    foreach (reported[i]) reported[i] = 1'b0;
  endfunction

  function automatic string register_name(logic [11:0] address);
    return (address == LEAD) ? "LEAD" : "RTT_HORIZON";
  endfunction

  // a value that no earlier write of the run has used
  function automatic logic [31:0] fresh_value(logic [11:0] address);
    serial++;
    return ((address == LEAD) ? LEAD_BASE : RTT_HORIZON_BASE) + serial;
  endfunction

  // The master is never reset. Handshakes, responses and readies are sampled
  // at the rising edge, before the design's registers change. A response is
  // accounted before the handshakes of its cycle, so that a response in the
  // cycle of its own handshake counts as one without an access. A reset cycle
  // drops every access in flight, and a later response to it is an error.
  task automatic clock();
    @(posedge clk);
    if (s_axil_awready != s_axil_wready)
      violation(READIES_DIFFER, $sformatf(
                "awready %0d differs from wready %0d", s_axil_awready, s_axil_wready));
    if ((s_axil_awready || s_axil_wready) && !(s_axil_awvalid && s_axil_wvalid))
      violation(READY_WITHOUT_VALIDS, $sformatf(
                "awready %0d wready %0d with awvalid %0d wvalid %0d",
                s_axil_awready,
                s_axil_wready,
                s_axil_awvalid,
                s_axil_wvalid
                ));
    if ((s_axil_awready || s_axil_wready) && !write_valids_before)
      violation(READY_BEFORE_VALIDS, $sformatf(
                "awready %0d wready %0d after a cycle without both write valids",
                s_axil_awready,
                s_axil_wready
                ));
    write_valids_before = s_axil_awvalid && s_axil_wvalid;
    if (rst) begin
      if (s_axil_arready || s_axil_awready || s_axil_wready)
        violation(READY_IN_RESET, $sformatf(
                  "readies ar %0d aw %0d w %0d while rst is high",
                  s_axil_arready,
                  s_axil_awready,
                  s_axil_wready
                  ));
      if (s_axil_rvalid || s_axil_bvalid)
        violation(VALID_IN_RESET, $sformatf(
                  "rvalid %0d bvalid %0d while rst is high", s_axil_rvalid, s_axil_bvalid));
      read_open = 1'b0;
      address_open = 1'b0;
      data_open = 1'b0;
    end else begin
      if (s_axil_rvalid) begin
        if (!read_open) error("read data without a read in flight");
        else begin
          read_answered = cycle;
          read_data = s_axil_rdata;
          read_response = s_axil_rresp;
        end
        read_open = 1'b0;
      end
      if (s_axil_bvalid) begin
        if (!address_open || !data_open)
          error($sformatf(
                "write response with address %0s and data %0s in flight",
                address_open ? "" : "not",
                data_open ? "" : "not"
                ));
        else begin
          write_answered = cycle;
          write_response = s_axil_bresp;
        end
        address_open = 1'b0;
        data_open = 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        read_taken = cycle;
        read_open  = 1'b1;
      end
      if (s_axil_awvalid && s_axil_awready) begin
        address_taken = cycle;
        address_open  = 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        data_taken = cycle;
        data_open  = 1'b1;
      end
    end
    cycle++;
    @(negedge clk);
    if (read_taken >= 0) s_axil_arvalid = 1'b0;
    if (address_taken >= 0) s_axil_awvalid = 1'b0;
    if (data_taken >= 0) s_axil_wvalid = 1'b0;
  endtask

  task automatic begin_access();
    read_taken = -1;
    address_taken = -1;
    data_taken = -1;
    read_answered = -1;
    write_answered = -1;
  endtask

  task automatic idle();
    s_axil_arvalid = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
  endtask

  task automatic present_address(logic [11:0] address);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = address;
  endtask

  task automatic present_data(logic [31:0] data);
    s_axil_wvalid = 1'b1;
    s_axil_wdata  = data;
  endtask

  task automatic present_read(logic [11:0] address);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = address;
  endtask

  task automatic wait_write();
    for (int k = 0; k < RESPONSE_LIMIT && write_answered < 0; k++) clock();
  endtask

  task automatic wait_read();
    for (int k = 0; k < RESPONSE_LIMIT && read_answered < 0; k++) clock();
  endtask

  // The write in flight must have been taken whole, address and data in one
  // cycle no earlier than `first`, and answered OKAY.
  task automatic check_write(string what, int first);
    if (address_taken < 0 || data_taken < 0)
      error($sformatf(
            "%s not taken, address in cycle %0d and data in cycle %0d",
            what,
            address_taken,
            data_taken
            ));
    else if (address_taken != data_taken)
      error($sformatf(
            "%s split, address taken in cycle %0d and data in cycle %0d",
            what,
            address_taken,
            data_taken
            ));
    else if (address_taken < first)
      error($sformatf("%s taken in cycle %0d, before cycle %0d", what, address_taken, first));
    if (write_answered < 0) error($sformatf("no write response for %s", what));
    else if (write_response != OKAY) error($sformatf("%s answered %0d", what, write_response));
  endtask

  task automatic write_register(logic [11:0] address, logic [31:0] value);
    string what = $sformatf("write of %0d to %s", value, register_name(address));
    begin_access();
    present_address(address);
    present_data(value);
    wait_write();
    check_write(what, 0);
    idle();
  endtask

  task automatic expect_register(logic [11:0] address, logic [31:0] expected);
    string name = register_name(address);
    begin_access();
    present_read(address);
    wait_read();
    if (read_answered < 0) error($sformatf("no read data for %s", name));
    else if (read_data != expected || read_response != OKAY)
      error($sformatf(
            "%s reads %0d with response %0d, expected %0d", name, read_data, read_response, expected
            ));
    idle();
  endtask

  // One half of a write to `target` is presented FIRST_HALF_LEAD cycles
  // before rst rises, the other one from reset cycle `second_at`, counted
  // from 0, or from the first cycle after the reset when that equals
  // `length`. The write must be taken whole in the first cycle after the
  // reset, or in the cycle after that when its second half is first
  // presented after the reset. Then a write of the other register follows.
  task automatic split_round(bit address_first, int length, int second_at);
    logic [11:0] target = address_first ? LEAD : RTT_HORIZON;
    logic [11:0] other = address_first ? RTT_HORIZON : LEAD;
    logic [31:0] value = fresh_value(target);
    logic [31:0] other_value = fresh_value(other);
    int first;
    int taken_expected;
    string first_half = address_first ? "address" : "data";
    string second_half = address_first ? "data" : "address";
    string target_name = register_name(target);
    string second_from = "the cycle after it";
    if (second_at < length) second_from = $sformatf("its cycle %0d", second_at + 1);
    start_round($sformatf(
                "%s first to %s, reset length %0d, %s from %s",
                first_half,
                target_name,
                length,
                second_half,
                second_from
                ));
    begin_access();
    if (address_first) present_address(target);
    else present_data(value);
    repeat (FIRST_HALF_LEAD) clock();
    rst = 1'b1;
    for (int k = 0; k < length; k++) begin
      if (k == second_at) begin
        if (address_first) present_data(value);
        else present_address(target);
      end
      clock();
    end
    rst = 1'b0;
    first = cycle;
    taken_expected = (second_at >= length) ? first + 1 : first;
    if (second_at >= length) begin
      if (address_first) present_data(value);
      else present_address(target);
    end
    wait_write();
    $display("%s: rst low from cycle %0d, taken aw %0d w %0d, answered b %0d", round, first,
             address_taken, data_taken, write_answered);
    check_write($sformatf("write of %0d to %s", value, target_name), first);
    if (address_taken == data_taken && address_taken != taken_expected)
      error($sformatf(
            "write taken in cycle %0d, expected %0d, rst low from cycle %0d",
            address_taken,
            taken_expected,
            first
            ));
    idle();
    expect_register(target, value);
    write_register(other, other_value);
    expect_register(other, other_value);
    expect_register(target, value);
    repeat (SETTLE_CYCLES) clock();
  endtask

  task automatic present_pair(logic [31:0] horizon_value, output int presented);
    begin_access();
    present_read(LEAD);
    present_address(RTT_HORIZON);
    present_data(horizon_value);
    presented = cycle;
  endtask

  // the cycles from the presentation of a read of LEAD and a write of
  // RTT_HORIZON to their responses
  task automatic measure_due();
    logic [31:0] lead_value = fresh_value(LEAD);
    logic [31:0] horizon_value = fresh_value(RTT_HORIZON);
    int presented;
    start_round("pair without reset");
    write_register(LEAD, lead_value);
    present_pair(horizon_value, presented);
    for (int k = 0; k < RESPONSE_LIMIT && (read_answered < 0 || write_answered < 0); k++) clock();
    idle();
    $display("%s: presented in cycle %0d, taken ar %0d aw %0d w %0d, answered r %0d b %0d", round,
             presented, read_taken, address_taken, data_taken, read_answered, write_answered);
    check_write($sformatf("write of %0d to RTT_HORIZON", horizon_value), presented);
    if (read_answered < 0) error("no read data for LEAD");
    else if (read_data != lead_value || read_response != OKAY)
      error($sformatf("LEAD reads %0d with response %0d", read_data, read_response));
    read_due  = (read_answered < 0) ? 0 : read_answered - presented;
    write_due = (write_answered < 0) ? 0 : write_answered - presented;
    repeat (SETTLE_CYCLES) clock();
  endtask

  // The pair is presented and rst rises `delay` cycles later for `length`
  // cycles. An access taken before the reset is answered before it or never,
  // and one taken after it is answered. LEAD and RTT_HORIZON then read their
  // reset values unless the write was taken after the reset.
  task automatic pending_round(int delay, int length);
    logic [31:0] lead_value = fresh_value(LEAD);
    logic [31:0] horizon_value = fresh_value(RTT_HORIZON);
    logic [31:0] horizon_expected;
    int presented;
    int rise;
    int fell;
    start_round($sformatf("pair, rst high from %0d cycles later for %0d", delay, length));
    write_register(LEAD, lead_value);
    present_pair(horizon_value, presented);
    repeat (delay) clock();
    rst  = 1'b1;
    rise = cycle;
    if (read_taken >= 0 && rise == presented + read_due) resets_on_read_due++;
    if (data_taken >= 0 && address_taken >= 0 && rise == presented + write_due)
      resets_on_write_due++;
    repeat (length) clock();
    rst  = 1'b0;
    fell = cycle;
    repeat (QUIET_CYCLES) clock();
    idle();
    $display(
        "%s: presented %0d, rst high %0d to %0d, taken ar %0d aw %0d w %0d, answered r %0d b %0d",
        round, presented, rise, fell - 1, read_taken, address_taken, data_taken, read_answered,
        write_answered);
    if (read_taken < 0) error("read of LEAD not taken");
    else if (read_taken >= fell && read_answered < 0)
      error("no read data for a read taken after the reset");
    if (read_answered >= 0 && (read_data != lead_value || read_response != OKAY))
      error($sformatf("LEAD reads %0d with response %0d", read_data, read_response));
    if (address_taken < 0 || data_taken < 0 || address_taken != data_taken)
      error($sformatf(
            "write of RTT_HORIZON taken with address in cycle %0d and data in cycle %0d",
            address_taken,
            data_taken
            ));
    else if (address_taken >= fell && write_answered < 0)
      error("no write response for a write taken after the reset");
    if (write_answered >= 0 && write_response != OKAY)
      error($sformatf("RTT_HORIZON write answered %0d", write_response));
    horizon_expected = (address_taken >= fell) ? horizon_value : RTT_HORIZON_RESET;
    expect_register(LEAD, LEAD_RESET);
    expect_register(RTT_HORIZON, horizon_expected);
    horizon_value = fresh_value(RTT_HORIZON);
    write_register(RTT_HORIZON, horizon_value);
    expect_register(RTT_HORIZON, horizon_value);
    repeat (SETTLE_CYCLES) clock();
  endtask

  initial begin
    time_ns = 64'd5000;
    rst = 1'b1;
    idle();
    s_axil_araddr = LEAD;
    s_axil_awaddr = LEAD;
    s_axil_wdata  = 32'd0;
    start_round("bring-up");
    begin_access();
    repeat (4) clock();
    rst = 1'b0;
    repeat (SETTLE_CYCLES) clock();
    measure_due();
    for (int delay = 1; delay <= read_due + 1 || delay <= write_due + 1; delay++) begin
      foreach (RESET_LENGTHS[i]) pending_round(delay, RESET_LENGTHS[i]);
    end
    for (int address_first = 1; address_first >= 0; address_first--) begin
      foreach (RESET_LENGTHS[i]) begin
        for (int second_at = 0; second_at <= RESET_LENGTHS[i]; second_at++) begin
          split_round(address_first[0], RESET_LENGTHS[i], second_at);
        end
      end
    end
    start_round("coverage");
    if (resets_on_read_due == 0) error("rst never rose in the cycle of due read data");
    if (resets_on_write_due == 0) error("rst never rose in the cycle of a due write response");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
