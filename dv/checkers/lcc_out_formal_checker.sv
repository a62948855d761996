module lcc_out_formal_checker #(
    parameter DEPTH = 16
) (
    input wire       clk,
    input wire       rst,
    input wire       s0_valid,
    input wire       s0_ready,
    input wire [2:0] reserve,
    input wire [2:0] cancel,
    input wire [2:0] push,
    input wire [3:0] pop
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

  localparam int NUM_SOURCES = 4;

  int reserved[NUM_SOURCES];
  int held[NUM_SOURCES];

  wire [NUM_SOURCES-1:0] source_reserve = {reserve, s0_valid && s0_ready};
  wire [NUM_SOURCES-1:0] source_cancel = {cancel, 1'b0};
  wire [NUM_SOURCES-1:0] source_push = {push, s0_valid && s0_ready};

  // open reservations and buffered records by source
  always @(posedge clk) begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (rst) begin
        reserved[source] <= 0;
        held[source] <= 0;
      end else begin
        reserved[source] <= reserved[source] + int'(source_reserve[source]) -
            int'(source_push[source]) - int'(source_cancel[source]);
        held[source] <= held[source] + int'(source_push[source]) - int'(pop[source]);
      end
    end
  end

  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    credits_within_depth :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        reserved[source] >= 0 && held[source] >= 0 && reserved[source] + held[source] <= DEPTH)
    else
      $error(
          "source %0d has %0d reservations and %0d records, above %0d",
          source,
          reserved[source],
          held[source],
          DEPTH
      );
  end

endmodule

bind lcc_out lcc_out_formal_checker #(
    .DEPTH(DEPTH)
) u_lcc_out_formal_checker (
    .clk     (clk),
    .rst     (rst),
    .s0_valid(s0_valid),
    .s0_ready(s0_ready),
    .reserve (reserve),
    .cancel  (cancel),
    .push    (push),
    .pop     (pop)
);
