module lcc_cal_drain_quiet_proof (
    input wire        clk,
    input wire        rst,
    input wire        load_valid,
    input wire        load_direct,
    input wire        load_cascade,
    input wire        load_due,
    input wire [ 3:0] direct_heads_valid,
    input wire [11:0] direct_heads,
    input wire [ 3:0] cascade_heads_valid,
    input wire [11:0] cascade_heads,
    input wire        direct_write_valid,
    input wire        direct_write_due,
    input wire [ 2:0] direct_write_node,
    input wire [ 6:0] direct_write_link,
    input wire        cascade_write_valid,
    input wire        cascade_write_due,
    input wire [ 2:0] cascade_write_node,
    input wire [ 6:0] cascade_write_link
);

  localparam NODE_WIDTH = 3;

  wire                  load_ready;
  wire                  due_waiting;
  wire                  release_valid;
  wire [NODE_WIDTH-1:0] release_node;
  wire [           2:0] release_class;

  lcc_cal_drain #(
      .NODE_WIDTH(NODE_WIDTH)
  ) u_drain (
      .clk                (clk),
      .rst                (rst),
      .load_ready         (load_ready),
      .load_valid         (load_valid),
      .load_direct        (load_direct),
      .load_cascade       (load_cascade),
      .load_due           (load_due),
      .due_waiting        (due_waiting),
      .direct_heads_valid (direct_heads_valid),
      .direct_heads       (direct_heads),
      .cascade_heads_valid(cascade_heads_valid),
      .cascade_heads      (cascade_heads),
      .direct_write_valid (direct_write_valid),
      .direct_write_due   (direct_write_due),
      .direct_write_node  (direct_write_node),
      .direct_write_link  (direct_write_link),
      .cascade_write_valid(cascade_write_valid),
      .cascade_write_due  (cascade_write_due),
      .cascade_write_node (cascade_write_node),
      .cascade_write_link (cascade_write_link),
      .release_valid      (release_valid),
      .release_node       (release_node),
      .release_class      (release_class)
  );

  // cycles since the last reset, saturating
  reg [1:0] after_reset_reg = 2'd3;

  always @(posedge clk) begin
    if (rst) begin
      after_reset_reg <= 2'd0;
    end else if (after_reset_reg != 2'd3) begin
      after_reset_reg <= after_reset_reg + 2'd1;
    end
  end

  // no release, which appends to a ready list, in the two cycles after a reset
  always @* begin
    if (after_reset_reg <= 2'd1) assert (!release_valid);
  end

endmodule
