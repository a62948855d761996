module tb_stream_violation;
  logic         clk = 1'b0;
  logic         rst;
  logic         valid;
  logic         ready;
  logic  [15:0] data;
  logic         bvalid;
  string        violation;

  always #1 clk = !clk;

  lcc_axis_checker #(
      .WIDTH(16)
  ) u_stream (
      .clk  (clk),
      .rst  (rst),
      .valid(valid),
      .ready(ready),
      .data (data)
  );

  lcc_axil_checker #(
      .ADDR_WIDTH(12),
      .DATA_WIDTH(32)
  ) u_axil (
      .clk    (clk),
      .rst    (rst),
      .awvalid(1'b0),
      .awready(1'b1),
      .awaddr (12'd0),
      .wvalid (1'b0),
      .wready (1'b1),
      .wdata  (32'd0),
      .wstrb  (4'd0),
      .bvalid (bvalid),
      .bready (1'b1),
      .bresp  (2'd0),
      .arvalid(1'b0),
      .arready(1'b1),
      .araddr (12'd0),
      .rvalid (1'b0),
      .rready (1'b1),
      .rdata  (32'd0),
      .rresp  (2'd0)
  );

  // legal traffic first, then the violation chosen by +VIOLATION=
  initial begin
    if (!$value$plusargs("VIOLATION=%s", violation)) violation = "none";
    rst    = 1'b1;
    valid  = 1'b0;
    ready  = 1'b0;
    data   = 16'h0;
    bvalid = 1'b0;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    repeat (20) begin
      @(negedge clk);
      if (!valid || ready) begin
        valid = $urandom_range(1);
        data  = 16'($urandom);
      end
      ready = $urandom_range(1);
    end
    @(negedge clk);
    valid = 1'b1;
    ready = 1'b0;
    data  = 16'h1234;
    @(negedge clk);
    case (violation)
      "valid_drop": valid = 1'b0;
      "data_change": data = 16'h4321;
      "early_response": bvalid = 1'b1;
      default: ;
    endcase
    repeat (3) @(negedge clk);
    if (violation == "none") begin
      $display("TEST PASSED");
    end else begin
      $display("no checker fired for violation %s", violation);
      $display("TEST FAILED");
    end
    $finish;
  end
endmodule
