module lcc_store_issue_held_wait #(
    parameter NUM_CONN = 8,
    parameter CLAIMS   = 16
) (
    input wire                        clk,
    input wire                        s_enq_valid,
    input wire [$clog2(NUM_CONN)-1:0] s_enq_conn_in,
    input wire                        s_axis_fb_valid,
    input wire [$clog2(NUM_CONN)-1:0] s_axis_fb_conn,
    input wire                        s_rel_valid,
    input wire [  $clog2(NUM_CONN):0] s_rel_node,
    input wire                        cmd_start,
    input wire [$clog2(NUM_CONN)-1:0] cmd_conn_in,
    input wire                        tmo_start,
    input wire [$clog2(NUM_CONN)-1:0] tmo_conn_in,
    input wire                        tmo_credit_ok,
    input wire [                 3:0] scrub_start,
    input wire [$clog2(NUM_CONN)-3:0] scrub_addr_in,
    input wire [                 1:0] out_credit_ok,
    input wire [                 1:0] out_credit_two_in,
    input wire [                 6:0] insert_free_in,
    input wire                        track_now
);

  localparam CONN_BITS = $clog2(NUM_CONN);
  localparam [CONN_BITS-1:0] HELD_CONN = 1;
  // The command becomes pending in cycle 5 behind an arrival of its
  // connection, which insert credit keeps from issuing, and holds the
  // feedback of its connection from cycle 70, after 64 counted cycles.
  // The inputs are free from then on.
  localparam [7:0] FREE = 8'd70;

  reg [7:0] cycle_reg = 8'd0;

  always @(posedge clk) begin
    if (cycle_reg != 8'hff) cycle_reg <= cycle_reg + 8'd1;
  end

  wire free = cycle_reg >= FREE;

  lcc_store_issue_proof #(
      .NUM_CONN  (NUM_CONN),
      .CLAIMS    (CLAIMS),
      .INVARIANTS(0)
  ) u_proof (
      .clk              (clk),
      .s_enq_valid      (free ? s_enq_valid : cycle_reg == 8'd3),
      .s_enq_conn_in    (free ? s_enq_conn_in : HELD_CONN),
      .s_axis_fb_valid  (free && s_axis_fb_valid),
      .s_axis_fb_conn   (s_axis_fb_conn),
      .s_rel_valid      (free && s_rel_valid),
      .s_rel_node       (s_rel_node),
      .cmd_start        (free ? cmd_start : cycle_reg == 8'd4),
      .cmd_conn_in      (free ? cmd_conn_in : HELD_CONN),
      .tmo_start        (free && tmo_start),
      .tmo_conn_in      (tmo_conn_in),
      .tmo_credit_ok    (tmo_credit_ok),
      .scrub_start      (free ? scrub_start : 4'd0),
      .scrub_addr_in    (scrub_addr_in),
      .out_credit_ok    (free ? out_credit_ok : 2'b11),
      .out_credit_two_in(free ? out_credit_two_in : 2'b11),
      .insert_free_in   (free ? insert_free_in : 7'd10),
      .track_now        (free && track_now)
  );

endmodule
