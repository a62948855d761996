`timescale 1ns / 1ps

module tb_reset_axil;
  localparam NUM_CONN = 64;
  localparam RESPONSE_LIMIT = 60;
  localparam SETTLE_CYCLES = 8;
  localparam LONGEST_RESET = 6;
  localparam bit [11:0] ID = 12'h000;
  localparam bit [11:0] LEAD = 12'h010;
  localparam bit [31:0] ID_VALUE = 32'h4C43_0100;
  localparam bit [31:0] LEAD_WRITTEN = 300;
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

  int errors;
  int cycle;
  string round;
  // cycles of the handshakes of the access in flight, -1 until seen
  int read_taken;
  int address_taken;
  int data_taken;
  int read_answered;
  int write_answered;
  logic [31:0] read_data;
  logic [1:0] read_response;
  logic [1:0] write_response;

  function automatic void error(string text);
    errors++;
    if (errors < 40) $display("ERROR cycle %0d, %s: %s", cycle, round, text);
  endfunction

  // The master is never reset. Its handshakes and the readies are sampled at
  // the rising edge, before the design's registers change.
  task automatic clock();
    @(posedge clk);
    if (rst) begin
      if (s_axil_arready || s_axil_awready || s_axil_wready)
        error($sformatf(
              "readies ar %0d aw %0d w %0d while rst is high",
              s_axil_arready,
              s_axil_awready,
              s_axil_wready
              ));
      if (s_axis_txreq_tready || s_axis_fb_tready)
        error($sformatf(
              "stream readies txreq %0d fb %0d while rst is high",
              s_axis_txreq_tready,
              s_axis_fb_tready
              ));
    end
    if (s_axil_arvalid && s_axil_arready) read_taken = cycle;
    if (s_axil_awvalid && s_axil_awready) address_taken = cycle;
    if (s_axil_wvalid && s_axil_wready) data_taken = cycle;
    if (s_axil_rvalid && !rst) begin
      if (read_answered >= 0 || read_taken < 0) error("read data without a read in flight");
      read_answered = cycle;
      read_data = s_axil_rdata;
      read_response = s_axil_rresp;
    end
    if (s_axil_bvalid && !rst) begin
      if (write_answered >= 0 || address_taken < 0 || data_taken < 0)
        error("write response without a write in flight");
      write_answered = cycle;
      write_response = s_axil_bresp;
    end
    cycle++;
    @(negedge clk);
    if (read_taken >= 0) s_axil_arvalid = 1'b0;
    if (address_taken >= 0) s_axil_awvalid = 1'b0;
    if (data_taken >= 0) s_axil_wvalid = 1'b0;
  endtask

  task automatic present(logic read, logic write);
    read_taken = -1;
    address_taken = -1;
    data_taken = -1;
    read_answered = -1;
    write_answered = -1;
    s_axil_arvalid = read;
    s_axil_araddr = ID;
    s_axil_awvalid = write;
    s_axil_wvalid = write;
    s_axil_awaddr = LEAD;
    s_axil_wdata = LEAD_WRITTEN;
  endtask

  // A read of ID and a write of LEAD, presented together, must be taken in
  // cycles `read_first` and `write_first` and answered.
  task automatic expect_answers(int read_first, int write_first);
    for (int k = 0; k < RESPONSE_LIMIT && (read_answered < 0 || write_answered < 0); k++) clock();
    $display("%s: rst low from cycle %0d, taken ar %0d aw %0d w %0d, answered r %0d b %0d", round,
             read_first, read_taken, address_taken, data_taken, read_answered, write_answered);
    if (read_taken != read_first || address_taken != write_first || data_taken != write_first)
      error($sformatf(
            "taken in cycles ar %0d aw %0d w %0d, expected ar %0d and aw, w %0d",
            read_taken,
            address_taken,
            data_taken,
            read_first,
            write_first
            ));
    if (read_answered < 0)
      error($sformatf("no read data %0d cycles after rst fell", RESPONSE_LIMIT));
    else if (read_data != ID_VALUE || read_response != OKAY)
      error($sformatf("ID reads %h with response %0d", read_data, read_response));
    if (write_answered < 0)
      error($sformatf("no write response %0d cycles after rst fell", RESPONSE_LIMIT));
    else if (write_response != OKAY) error($sformatf("LEAD write answered %0d", write_response));
  endtask

  task automatic expect_lead(logic [31:0] expected);
    present(1'b1, 1'b0);
    s_axil_araddr = LEAD;
    for (int k = 0; k < RESPONSE_LIMIT && read_answered < 0; k++) clock();
    if (read_answered < 0) error("no read data for LEAD");
    else if (read_data != expected || read_response != OKAY)
      error($sformatf(
            "LEAD reads %0d with response %0d, expected %0d", read_data, read_response, expected));
  endtask

  // rst high for `length` cycles, with the read and write presented in reset
  // cycle `present_at`, or in the first cycle after it when that is negative.
  // Both are taken in the first cycle after the reset, except a write first
  // presented in that cycle, whose readies rise in the cycle after.
  task automatic reset_round(int length, int present_at);
    int first;
    if (present_at < 0) round = $sformatf("reset length %0d, access after it", length);
    else round = $sformatf("reset length %0d, access from its cycle %0d", length, present_at + 1);
    rst = 1'b1;
    for (int k = 0; k < length; k++) begin
      if (k == present_at) present(1'b1, 1'b1);
      clock();
    end
    rst   = 1'b0;
    first = cycle;
    if (present_at < 0) present(1'b1, 1'b1);
    expect_answers(first, (present_at < 0) ? first + 1 : first);
    expect_lead(LEAD_WRITTEN);
    s_axil_arvalid = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    repeat (SETTLE_CYCLES) clock();
  endtask

  initial begin
    time_ns = 64'd5000;
    rst = 1'b1;
    s_axil_arvalid = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_araddr = ID;
    s_axil_awaddr = LEAD;
    s_axil_wdata = 32'd0;
    round = "bring-up";
    repeat (4) clock();
    rst = 1'b0;
    repeat (SETTLE_CYCLES) clock();
    for (int length = 1; length <= LONGEST_RESET; length++) begin
      reset_round(length, (length == 1) ? 0 : 1);
    end
    reset_round(LONGEST_RESET, 0);
    for (int length = 1; length <= 3; length++) reset_round(length, -1);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
