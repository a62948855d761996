`ifndef TB_FIND_SLOTS
`define TB_FIND_SLOTS 4096
`endif

// The occupancy hint against a reference search, with the bits held still
// for the four cycles of the pipeline: the first set position at or after
// the base, counted cyclically over the slots.
module tb_cal_find;
  localparam int SLOTS = `TB_FIND_SLOTS;
  localparam int EDGE_STEP = (SLOTS > 64) ? 63 : 1;

  logic clk = 1'b0;
  always #5 clk = !clk;

  logic             rst;
  logic [SLOTS-1:0] occupied;
  logic [     59:0] base;
  logic             found;
  logic [     59:0] first;
  int               errors;
  int               checks;

  lcc_cal_find #(
      .SLOTS     (SLOTS),
      .BASE_WIDTH(60)
  ) u_dut (
      .clk     (clk),
      .rst     (rst),
      .occupied(occupied),
      .base    (base),
      .found   (found),
      .first   (first)
  );

  function automatic longint expected_distance(logic [SLOTS-1:0] bits, int start);
    for (int step = 0; step < SLOTS; step++) if (bits[(start+step)%SLOTS]) return longint'(step);
    return -1;
  endfunction

  task automatic check(logic [SLOTS-1:0] bits, logic [59:0] where);
    longint distance;
    @(negedge clk);
    occupied = bits;
    base = where;
    repeat (5) @(negedge clk);
    distance = expected_distance(bits, int'(where % 60'(SLOTS)));
    checks++;
    if (distance < 0) begin
      if (found) begin
        errors++;
        if (errors <= 20) $display("error: found %0d in an empty map", first);
      end
    end else if (!found || first != where + 60'(distance)) begin
      errors++;
      if (errors <= 20)
        $display(
            "error: base %0d, found %0b first %0d, expected %0d",
            where,
            found,
            first,
            where + 60'(distance)
        );
    end
  endtask

  initial begin
    automatic logic [SLOTS-1:0] bits;
    rst = 1;
    occupied = '0;
    base = '0;
    repeat (3) @(negedge clk);
    rst = 0;
    // empty, full, single bits at group edges
    check('0, 60'd12345);
    check('1, 60'd77);
    for (int position = 0; position < SLOTS; position += EDGE_STEP) begin
      bits = '0;
      bits[position] = 1'b1;
      check(bits, 60'h0_1234_5678_9000 + 60'($urandom_range(SLOTS - 1)));
      check(bits, 60'h0_1234_5678_9000 + 60'(position));
      check(bits, 60'h0_1234_5678_9000 + 60'(position + 1) % 60'(SLOTS));
    end
    // random maps of every density
    for (int round = 0; round < 3000; round++) begin
      automatic int density = $urandom_range(12);
      bits = '0;
      for (int word = 0; word < (SLOTS + 31) / 32; word++) begin
        automatic logic [31:0] draw = $urandom;
        for (int shift = 0; shift < density; shift++) draw = draw & $urandom;
        for (int bit_index = 0; bit_index < 32; bit_index++)
        if (word * 32 + bit_index < SLOTS)
          bits[word*32+bit_index] = (density == 12) ? 1'b0 : draw[bit_index];
      end
      if ($urandom_range(3) == 0) begin
        bits = '0;
        bits[$urandom_range(SLOTS-1)] = 1'b1;
      end
      check(bits, 60'({$urandom, $urandom}));
    end
    $display("find: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
