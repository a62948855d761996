module lcc_axil_checker #(
    parameter ADDR_WIDTH = 16,
    parameter DATA_WIDTH = 32
) (
    input wire                      clk,
    input wire                      rst,
    input wire                      awvalid,
    input wire                      awready,
    input wire [    ADDR_WIDTH-1:0] awaddr,
    input wire                      wvalid,
    input wire                      wready,
    input wire [    DATA_WIDTH-1:0] wdata,
    input wire [(DATA_WIDTH/8)-1:0] wstrb,
    input wire                      bvalid,
    input wire                      bready,
    input wire [               1:0] bresp,
    input wire                      arvalid,
    input wire                      arready,
    input wire [    ADDR_WIDTH-1:0] araddr,
    input wire                      rvalid,
    input wire                      rready,
    input wire [    DATA_WIDTH-1:0] rdata,
    input wire [               1:0] rresp
);

  // nothing is checked before the first reset
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  final begin
    reset_seen_by_end :
    assert (reset_seen)
    else $error("no reset seen, so nothing was checked");
  end

  localparam STRB_WIDTH = DATA_WIDTH / 8;

  int unsigned write_address_pending;
  int unsigned write_data_pending;
  int unsigned read_address_pending;

  lcc_axis_checker #(
      .WIDTH(ADDR_WIDTH)
  ) u_write_address (
      .clk  (clk),
      .rst  (rst),
      .valid(awvalid),
      .ready(awready),
      .data (awaddr)
  );

  lcc_axis_checker #(
      .WIDTH(DATA_WIDTH + STRB_WIDTH)
  ) u_write_data (
      .clk  (clk),
      .rst  (rst),
      .valid(wvalid),
      .ready(wready),
      .data ({wdata, wstrb})
  );

  lcc_axis_checker #(
      .WIDTH(2)
  ) u_write_response (
      .clk  (clk),
      .rst  (rst),
      .valid(bvalid),
      .ready(bready),
      .data (bresp)
  );

  lcc_axis_checker #(
      .WIDTH(ADDR_WIDTH)
  ) u_read_address (
      .clk  (clk),
      .rst  (rst),
      .valid(arvalid),
      .ready(arready),
      .data (araddr)
  );

  lcc_axis_checker #(
      .WIDTH(DATA_WIDTH + 2)
  ) u_read_data (
      .clk  (clk),
      .rst  (rst),
      .valid(rvalid),
      .ready(rready),
      .data ({rdata, rresp})
  );

  // outstanding transfers
  always @(posedge clk) begin
    if (rst) begin
      write_address_pending <= 0;
      write_data_pending    <= 0;
      read_address_pending  <= 0;
    end else begin
      write_address_pending <= write_address_pending + 32'(awvalid && awready)
          - 32'(bvalid && bready);
      write_data_pending <= write_data_pending + 32'(wvalid && wready) - 32'(bvalid && bready);
      read_address_pending <= read_address_pending + 32'(arvalid && arready)
          - 32'(rvalid && rready);
    end
  end

  response_after_write_address :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) bvalid |-> write_address_pending != 0)
  else $error("write response without an accepted write address");

  response_after_write_data :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) bvalid |-> write_data_pending != 0)
  else $error("write response without accepted write data");

  read_data_after_read_address :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) rvalid |-> read_address_pending != 0)
  else $error("read data without an accepted read address");

endmodule
