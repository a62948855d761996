module lcc_store_issue_chain #(
    // 1 makes grant work lose a bank in three cycles in a row, 2 keeps a
    // timeout operation from its bank in three picks in a row
    parameter CHAIN  = 1,
    parameter CLAIMS = 2
) (
    input wire clk
);

  localparam NUM_CONN = 16;
  localparam CONN_BITS = 4;

  // connections of bank 1
  localparam [CONN_BITS-1:0] HELD_CONN = 4'd1;
  localparam [CONN_BITS-1:0] PASSING_CONN = 4'd5;
  localparam [CONN_BITS-1:0] RELEASE_CONN = 4'd9;
  localparam [CONN_BITS-1:0] TIMEOUT_CONN = 4'd13;

  // The command becomes pending in cycle 5 behind an arrival of its
  // connection, which insert credit keeps from issuing, and holds the
  // feedback of its connection from cycle 70, after 64 counted cycles.
  // The held record's handshake falls in cycle HELD.
  localparam [7:0] HELD = CHAIN == 1 ? 8'd73 : 8'd74;
  localparam [7:0] CREDIT_GAP = CHAIN == 1 ? HELD + 8'd3 : HELD + 8'd5;
  localparam [7:0] CREDIT_LAST = CHAIN == 1 ? HELD + 8'd4 : HELD + 8'd5;

  reg [7:0] cycle_reg = 8'd0;

  always @(posedge clk) begin
    if (cycle_reg != 8'hff) cycle_reg <= cycle_reg + 8'd1;
  end

  // feedback: the held record, then records of another connection of the
  // bank that pass it
  wire fb_valid = cycle_reg == HELD || cycle_reg == HELD + 8'd1 || cycle_reg == HELD + 8'd2 ||
      (CHAIN == 2 && cycle_reg == HELD + 8'd4);
  wire [CONN_BITS-1:0] fb_conn = cycle_reg == HELD ? HELD_CONN : PASSING_CONN;
  // Arrival credit goes for a cycle or two, which ends the command's hold.
  wire [1:0] credit = cycle_reg >= CREDIT_GAP && cycle_reg <= CREDIT_LAST ? 2'b10 : 2'b11;
  // Grant work can issue once insert credit reaches 15.
  wire [6:0] insert_free = cycle_reg < HELD + 8'd2 ? 7'd10 : 7'd20;

  lcc_store_issue_proof #(
      .NUM_CONN  (NUM_CONN),
      .CLAIMS    (CLAIMS),
      .INVARIANTS(0)
  ) u_proof (
      .clk              (clk),
      .s_enq_valid      (cycle_reg == 8'd3),
      .s_enq_conn_in    (HELD_CONN),
      .s_enq_earlier    (1'b0),
      .intake_earlier   (1'b0),
      .s_axis_fb_valid  (fb_valid),
      .s_axis_fb_conn   (fb_conn),
      .s_rel_valid      (cycle_reg == 8'd3 || (CHAIN == 2 && cycle_reg == 8'd4)),
      .s_rel_node       ({1'b0, RELEASE_CONN}),
      .cmd_start        (cycle_reg == 8'd4),
      .cmd_conn_in      (HELD_CONN),
      .tmo_start        (CHAIN == 2 && cycle_reg == HELD + 8'd1),
      .tmo_conn_in      (TIMEOUT_CONN),
      .tmo_credit_ok    (1'b1),
      .scrub_start      (4'd0),
      .scrub_addr_in    (2'd0),
      .out_credit_ok    (credit),
      .out_credit_two_in(2'b11),
      .insert_free_in   (insert_free),
      .track_now        (1'b0)
  );

endmodule
