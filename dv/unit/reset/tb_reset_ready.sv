`timescale 1ns / 1ps

module tb_reset_ready;
  localparam NUM_CONN = 64;
  localparam SWEEP_BOUND = 2 * NUM_CONN + 64;
  localparam READ_SLACK = 8;
  localparam bit [11:0] STATUS = 12'h008;

  bit clk;
  bit rst;
  always #1 clk = !clk;

  logic [63:0] time_ns;
  wire s_axis_txreq_tready;
  wire s_axis_fb_tready;
  wire m_axis_txgnt_tvalid;
  wire [63:0] m_axis_txgnt_tdata;
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  wire s_axil_arready;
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
      .s_axil_awvalid     (1'b0),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (12'd0),
      .s_axil_awprot      (3'd0),
      .s_axil_wvalid      (1'b0),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (32'd0),
      .s_axil_wstrb       (4'd0),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (1'b1),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (STATUS),
      .s_axil_arprot      (3'd0),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (1'b1),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp)
  );

  int errors;
  int cycle;
  int first_ready;
  int read_issue;
  int done_read;
  bit done_seen;

  function automatic void error(string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Each STATUS read that still finds init_done at 0 was issued during the
  // sweep, so both stream readies must have stayed low up to its issue.
  always @(posedge clk) begin
    if (!rst) begin
      cycle <= cycle + 1;
      if ((s_axis_txreq_tready || s_axis_fb_tready) && first_ready < 0) first_ready = cycle;
      if (s_axil_arvalid && s_axil_arready) begin
        read_issue = cycle;
        s_axil_arvalid <= 1'b0;
      end
      if (s_axil_rvalid) begin
        if (s_axil_rdata[0]) begin
          if (!done_seen) done_read = cycle;
          done_seen = 1'b1;
        end else begin
          if (done_seen) error("STATUS.init_done read 0 after it had read 1");
          if (first_ready >= 0 && first_ready < read_issue)
            error($sformatf(
                  "stream ready in cycle %0d, but STATUS.init_done read 0 in a read issued in cycle %0d",
                  first_ready,
                  read_issue
                  ));
        end
        s_axil_arvalid <= 1'b1;
      end
    end
  end

  initial begin
    time_ns = 64'd5000;
    rst = 1'b1;
    s_axil_arvalid = 1'b0;
    cycle = 0;
    first_ready = -1;
    read_issue = -1;
    done_read = -1;
    done_seen = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    s_axil_arvalid = 1'b1;
    repeat (SWEEP_BOUND + 4 * READ_SLACK) @(posedge clk);
    if (!done_seen) error($sformatf("STATUS.init_done still 0 after %0d cycles", cycle));
    else if (done_read > SWEEP_BOUND + READ_SLACK)
      error($sformatf("STATUS.init_done first read 1 in cycle %0d", done_read));
    if (!s_axis_txreq_tready || !s_axis_fb_tready) error("stream readies low after the sweep");
    $display("first stream ready in cycle %0d, STATUS.init_done first read 1 in cycle %0d",
             first_ready, done_read);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
