module lcc_out_checker #(
    parameter DEPTH = 16
) (
    input wire         clk,
    input wire         rst,
    input wire         s0_valid,
    input wire         s0_ready,
    input wire [ 63:0] s0_data,
    input wire [  2:0] reserve,
    input wire [  2:0] cancel,
    input wire [  2:0] push,
    input wire [191:0] push_data,
    input wire [  3:0] credit_ok,
    input wire         m_valid,
    input wire         m_ready,
    input wire [ 63:0] m_data,
    input wire [  3:0] pop
);

  localparam int NUM_SOURCES = 4;

  logic [63:0] held_q[NUM_SOURCES][$];
  logic [63:0] loaded_q[$];
  int reserved[NUM_SOURCES];
  bit reset_seen = 1'b0;
  bit credit_settled = 1'b0;

  wire [NUM_SOURCES-1:0] source_reserve = {reserve, s0_valid && s0_ready};
  wire [NUM_SOURCES-1:0] source_cancel = {cancel, 1'b0};
  wire [NUM_SOURCES-1:0] source_push = {push, s0_valid && s0_ready};
  wire [NUM_SOURCES*64-1:0] source_data = {push_data, s0_data};

  lcc_axis_checker #(
      .WIDTH(64)
  ) u_source0 (
      .clk  (clk),
      .rst  (rst),
      .valid(s0_valid),
      .ready(s0_ready),
      .data (s0_data)
  );

  lcc_axis_checker #(
      .WIDTH(64)
  ) u_merged (
      .clk  (clk),
      .rst  (rst),
      .valid(m_valid),
      .ready(m_ready),
      .data (m_data)
  );

  reset_quiet :
  assert property (@(posedge clk) rst |=> !m_valid && credit_ok == '0)
  else $error("output merge not empty after reset");

  one_pop_a_cycle :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $onehot0(pop))
  else $error("output merge took %b sources in one cycle", pop);

  for (genvar source = 1; source < NUM_SOURCES; source++) begin : g_store_source
    reserve_with_credit :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) reserve[source-1] |-> credit_ok[source])
    else $error("source %0d reserved without a credit", source);
  end

  // credit scoreboard
  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
      credit_settled <= 1'b0;
      foreach (held_q[source]) held_q[source].delete();
      loaded_q.delete();
      foreach (reserved[source]) reserved[source] = 0;
    end else if (reset_seen) begin
      credit_settled <= 1'b1;
      if (m_valid && m_ready) begin
        merged_in_order :
        assert (loaded_q.size() != 0 && m_data == loaded_q[0])
        else $error("merged record %h out of order", m_data);
        if (loaded_q.size() != 0) void'(loaded_q.pop_front());
      end
      for (int source = 0; source < NUM_SOURCES; source++) begin
        automatic int available = reserved[source] + int'(source_reserve[source]);
        automatic int consumed = int'(source_push[source]) + int'(source_cancel[source]);
        // The credit counts reserves a cycle late inside the merge, so it is
        // checked against the records and reservations held here, from the
        // second cycle after reset.
        credit_exact :
        assert (!credit_settled ||
                credit_ok[source] == (held_q[source].size() + reserved[source] < DEPTH))
        else
          $error(
              "source %0d credit %0b with %0d records and %0d reservations held",
              source,
              credit_ok[source],
              held_q[source].size(),
              reserved[source]
          );
        no_push_without_reservation :
        assert (consumed <= available)
        else $error("source %0d pushed or cancelled without a reservation", source);
        reserved[source] = available - consumed;
        if (pop[source]) begin
          popped_in_order :
          assert (held_q[source].size() != 0)
          else $error("source %0d popped while empty", source);
          if (held_q[source].size() != 0) loaded_q.push_back(held_q[source].pop_front());
        end
        if (source_push[source]) held_q[source].push_back(source_data[source*64+:64]);
        reservations_within_depth :
        assert (held_q[source].size() + reserved[source] <= DEPTH)
        else
          $error(
              "source %0d holds %0d records and %0d reservations, above %0d",
              source,
              held_q[source].size(),
              reserved[source],
              DEPTH
          );
      end
    end
  end

  final begin
    reset_seen_by_end :
    assert (reset_seen)
    else $error("no reset seen, so nothing was checked");
  end

endmodule

bind lcc_out lcc_out_checker #(
    .DEPTH(DEPTH)
) u_lcc_out_checker (
    .clk      (clk),
    .rst      (rst),
    .s0_valid (s0_valid),
    .s0_ready (s0_ready),
    .s0_data  (s0_data),
    .reserve  (reserve),
    .cancel   (cancel),
    .push     (push),
    .push_data(push_data),
    .credit_ok(credit_ok),
    .m_valid  (m_valid),
    .m_ready  (m_ready),
    .m_data   (m_data),
    .pop      (pop)
);
