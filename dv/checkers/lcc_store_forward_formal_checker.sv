module lcc_store_forward_formal_checker #(
    parameter NUM_BANKS      = 4,
    parameter ADDR_WIDTH     = 4,
    parameter WIDTH          = 8,
    parameter WRITE_STAGE    = 10,
    parameter NUM_PUSH       = 4,
    parameter NUM_SEARCH     = 3,
    parameter PUSH_STAGES    = 32'h02020202,
    parameter SEARCH_STAGES  = 24'h020202,
    parameter VIEW_LSB       = 0,
    parameter VIEW_WIDTH     = 0,
    parameter VIEW_KEEP_ZERO = 0
) (
    input wire                                       clk,
    input wire                                       rst,
    input wire [                       NUM_PUSH-1:0] push_valid,
    input wire [     NUM_PUSH*$clog2(NUM_BANKS)-1:0] push_bank,
    input wire [            NUM_PUSH*ADDR_WIDTH-1:0] push_addr,
    input wire [                 NUM_PUSH*WIDTH-1:0] push_data,
    input wire [   NUM_SEARCH*$clog2(NUM_BANKS)-1:0] search_bank,
    input wire [          NUM_SEARCH*ADDR_WIDTH-1:0] search_addr,
    input wire [NUM_SEARCH*(WIDTH+2*VIEW_WIDTH)-1:0] search_stored,
    input wire [  NUM_SEARCH*(WIDTH+VIEW_WIDTH)-1:0] search_data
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

  localparam int BANK_WIDTH = $clog2(NUM_BANKS);
  localparam int STAGE_WIDTH = 8;
  localparam int KEEP_CYCLES = 64;
  localparam int STORED_WIDTH = WIDTH + 2 * VIEW_WIDTH;
  localparam int DATA_WIDTH = WIDTH + VIEW_WIDTH;

  typedef struct {
    longint issue;
    logic [WIDTH-1:0] data;
  } write_t;

  // pushes by connection, each with the issue cycle of its operation
  write_t written[int][$];
  longint cycle = 0;
  logic [NUM_SEARCH*WIDTH-1:0] expected;
  logic [NUM_SEARCH-1:0] expected_valid;

  function automatic int conn(input logic [BANK_WIDTH-1:0] bank, input logic [ADDR_WIDTH-1:0] addr);
    return int'({addr, bank});
  endfunction

  // The expected value of a reader is the push of the youngest operation that
  // issued before it and at most WRITE_STAGE cycles before it. Older pushes
  // have reached the bank array before the reader's array read, so the
  // stored value is expected then.
  always_comb begin
    for (int reader = 0; reader < NUM_SEARCH; reader++) begin
      automatic
      longint
      reader_issue = cycle - longint'(SEARCH_STAGES[reader*STAGE_WIDTH+:STAGE_WIDTH]);
      automatic longint best = -1;
      automatic
      int
      key = conn(
          search_bank[reader*BANK_WIDTH+:BANK_WIDTH], search_addr[reader*ADDR_WIDTH+:ADDR_WIDTH]
      );
      expected[reader*WIDTH+:WIDTH] = search_stored[reader*STORED_WIDTH+:WIDTH];
      if (written.exists(key)) begin
        foreach (written[key][entry]) begin
          if (written[key][entry].issue < reader_issue &&
              written[key][entry].issue >= reader_issue - WRITE_STAGE &&
              written[key][entry].issue > best) begin
            best = written[key][entry].issue;
            expected[reader*WIDTH+:WIDTH] = written[key][entry].data;
          end
        end
      end
      expected_valid[reader] = best >= 0;
    end
  end

  // record pushes in issue order
  always @(posedge clk) begin
    if (rst) begin
      written.delete();
    end else begin
      for (int port = 0; port < NUM_PUSH; port++) begin
        if (push_valid[port]) begin
          automatic
          int
          key = conn(
              push_bank[port*BANK_WIDTH+:BANK_WIDTH], push_addr[port*ADDR_WIDTH+:ADDR_WIDTH]
          );
          written[key].push_back('{cycle - longint'(PUSH_STAGES[port*STAGE_WIDTH+:STAGE_WIDTH]),
                                 push_data[port*WIDTH+:WIDTH]});
          while (written[key][0].issue < cycle - KEEP_CYCLES) void'(written[key].pop_front());
        end
      end
    end
    cycle <= cycle + 1;
  end

  for (genvar reader = 0; reader < NUM_SEARCH; reader++) begin : g_reader
    youngest_older_writer :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        search_data[reader*DATA_WIDTH+:WIDTH] == expected[reader*WIDTH+:WIDTH])
    else
      $error(
          "forwarding reader %0d got %h, expected %h (%s)",
          reader,
          search_data[reader*DATA_WIDTH+:WIDTH],
          expected[reader*WIDTH+:WIDTH],
          expected_valid[reader] ? "youngest older writer in flight" : "array value"
      );
    // The bounded field is the expected value's field through the reader's
    // own bounds, whichever operation wrote it.
    if (VIEW_WIDTH > 0) begin : g_view
      logic [VIEW_WIDTH-1:0] field;
      logic [VIEW_WIDTH-1:0] low;
      logic [VIEW_WIDTH-1:0] high;
      logic [VIEW_WIDTH-1:0] bounded;
      always_comb begin
        field = expected[reader*WIDTH+VIEW_LSB+:VIEW_WIDTH];
        low = search_stored[reader*STORED_WIDTH+WIDTH+:VIEW_WIDTH];
        high = search_stored[reader*STORED_WIDTH+WIDTH+VIEW_WIDTH+:VIEW_WIDTH];
        bounded = field;
        if (VIEW_KEEP_ZERO == 0 || field != '0) begin
          if (bounded < low) bounded = low;
          if (bounded > high) bounded = high;
        end
      end
      bounded_by_reader :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          search_data[reader*DATA_WIDTH+WIDTH+:VIEW_WIDTH] == bounded)
      else
        $error(
            "forwarding reader %0d got bounded field %h, expected %h from %h within %h to %h",
            reader,
            search_data[reader*DATA_WIDTH+WIDTH+:VIEW_WIDTH],
            bounded,
            field,
            low,
            high
        );
    end
  end

endmodule

bind lcc_store_forward lcc_store_forward_formal_checker #(
    .NUM_BANKS(NUM_BANKS),
    .ADDR_WIDTH(ADDR_WIDTH),
    .WIDTH(WIDTH),
    .WRITE_STAGE(WRITE_STAGE),
    .NUM_PUSH(NUM_PUSH),
    .NUM_SEARCH(NUM_SEARCH),
    .PUSH_STAGES(PUSH_STAGES),
    .SEARCH_STAGES(SEARCH_STAGES),
    .VIEW_LSB(VIEW_LSB),
    .VIEW_WIDTH(VIEW_WIDTH),
    .VIEW_KEEP_ZERO(VIEW_KEEP_ZERO)
) u_lcc_store_forward_formal_checker (
    .clk          (clk),
    .rst          (rst),
    .push_valid   (push_valid),
    .push_bank    (push_bank),
    .push_addr    (push_addr),
    .push_data    (push_data),
    .search_bank  (search_bank),
    .search_addr  (search_addr),
    .search_stored(search_stored),
    .search_data  (search_data)
);
