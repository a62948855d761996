interface ram_bus #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input logic clk
);
  logic                     rd_en;
  logic [$clog2(DEPTH)-1:0] rd_addr;
  logic [        WIDTH-1:0] rd_data;
  logic                     wr_en;
  logic [$clog2(DEPTH)-1:0] wr_addr;
  logic [        WIDTH-1:0] wr_data;
endinterface

class ram_test #(
    int DEPTH = 128,
    int WIDTH = 64,
    int INPUT_STAGE = 0,
    int WRITE_STAGE = 0,
    int READ_STAGE = 0,
    int WIDE_LANES = 0
);
  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int WORDS = (WIDTH + 31) / 32;
  localparam int LATENCY = INPUT_STAGE ? 3 : 2;
  localparam int HOT_ADDRESSES = 4;
  // A packed tiled array keeps up to four entries in one macro word, those
  // whose addresses differ only in their two low bits, and with WIDE_LANES
  // up to 128 side by side in a macro row, which these groups of 32 reach
  // into.
  localparam int GROUP_BITS = WIDE_LANES ? 5 : 2;

  virtual ram_bus #(DEPTH, WIDTH) vif;
  string name;
  bit [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit [ADDR_WIDTH-1:0] hot[HOT_ADDRESSES];

  // expected read data by issue cycle
  bit pending_valid[LATENCY+1];
  bit pending_read[LATENCY+1];
  bit [WIDTH-1:0] pending_data[LATENCY+1];

  int errors;
  int cycle;
  int reads_checked;
  int idle_checked;
  int same_cycle_collisions;
  int next_cycle_reads;
  int neighbour_writes;
  int reads_between_neighbour_writes;
  bit [ADDR_WIDTH-1:0] last_wr_addr;
  bit last_wr_en;

  function new(virtual ram_bus #(DEPTH, WIDTH) vif, string name);
    this.vif  = vif;
    this.name = name;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 10) $display("%s cycle %0d: %s", name, cycle, what);
  endfunction

  function bit [WIDTH-1:0] random_data();
    bit [WORDS*32-1:0] wide;
    for (int word = 0; word < WORDS; word++) wide[word*32+:32] = $urandom;
    return wide[WIDTH-1:0];
  endfunction

  // Half the addresses fall in a few groups of neighbouring entries.
  function bit [ADDR_WIDTH-1:0] random_address();
    int address;
    if ($urandom_range(1) == 0) begin
      address = int'(hot[$urandom_range(HOT_ADDRESSES-1)]) + $urandom_range((1 << GROUP_BITS) - 1);
      if (address < DEPTH) return ADDR_WIDTH'(address);
      return hot[0];
    end
    return ADDR_WIDTH'($urandom_range(DEPTH - 1));
  endfunction

  function bit neighbours(bit [ADDR_WIDTH-1:0] first, bit [ADDR_WIDTH-1:0] second);
    return first != second && (first >> GROUP_BITS) == (second >> GROUP_BITS);
  endfunction

  // One cycle: check the read issued LATENCY cycles ago, then drive this
  // cycle and record what its read must return.
  task step(bit rd_en, bit [ADDR_WIDTH-1:0] rd_addr, bit wr_en, bit [ADDR_WIDTH-1:0] wr_addr,
            bit [WIDTH-1:0] wr_data);
    @(negedge vif.clk);
    cycle++;
    if (pending_valid[LATENCY]) begin
      reads_checked++;
      if (vif.rd_data !== pending_data[LATENCY])
        fail($sformatf("rd_data %h expected %h", vif.rd_data, pending_data[LATENCY]));
    end
    // With the read stage, a cycle not two after a read gives zero. The
    // wrapper has no reset, so the first cycles, before the harness has
    // driven rd_en for LATENCY cycles, are not checked.
    if (READ_STAGE && cycle > LATENCY && !pending_read[LATENCY]) begin
      idle_checked++;
      if (vif.rd_data !== '0)
        fail($sformatf("rd_data %h without a read, expected zero", vif.rd_data));
    end
    for (int stage = LATENCY; stage > 0; stage--) begin
      pending_valid[stage] = pending_valid[stage-1];
      pending_read[stage]  = pending_read[stage-1];
      pending_data[stage]  = pending_data[stage-1];
    end

    vif.rd_en = rd_en;
    vif.rd_addr = rd_addr;
    vif.wr_en = wr_en;
    vif.wr_addr = wr_addr;
    vif.wr_data = wr_data;

    // the read sees every earlier write and not the one of this cycle
    pending_valid[1] = rd_en && written[rd_addr];
    pending_read[1] = rd_en;
    pending_data[1] = model[rd_addr];
    if (rd_en && wr_en && rd_addr == wr_addr && written[rd_addr]) same_cycle_collisions++;
    if (rd_en && last_wr_en && rd_addr == last_wr_addr) next_cycle_reads++;
    if (wr_en && last_wr_en && neighbours(wr_addr, last_wr_addr)) begin
      neighbour_writes++;
      if (rd_en && rd_addr == last_wr_addr) reads_between_neighbour_writes++;
    end
    if (wr_en) begin
      model[wr_addr]   = wr_data;
      written[wr_addr] = 1'b1;
    end
    last_wr_en   = wr_en;
    last_wr_addr = wr_addr;
  endtask

  task run(int random_cycles);
    foreach (hot[index])
      hot[index] = ADDR_WIDTH'($urandom_range(DEPTH - 1) >> GROUP_BITS << GROUP_BITS);
    step(1'b0, '0, 1'b0, '0, '0);

    // write every word, reading back the one written the cycle before
    for (int address = 0; address < DEPTH; address++)
      step(address > 0, ADDR_WIDTH'(address > 0 ? address - 1 : 0), 1'b1, ADDR_WIDTH'(address),
           random_data());

    // read every word back to back
    for (int address = 0; address < DEPTH; address++)
      step(1'b1, ADDR_WIDTH'(address), 1'b0, '0, '0);

    // random traffic around a few hot words
    repeat (random_cycles)
      step($urandom_range(99) < 70, random_address(), $urandom_range(99) < 60, random_address(),
           random_data());
    repeat (LATENCY + 1) step(1'b0, '0, 1'b0, '0, '0);

    if (same_cycle_collisions == 0) fail("no read met a write of the same word in one cycle");
    if (next_cycle_reads == 0) fail("no read followed a write of the same word");
    if (neighbour_writes == 0) fail("no write followed a write of a neighbouring word");
    if (reads_between_neighbour_writes == 0)
      fail("no read of a word met the write of its neighbour in the next cycle");
    if (READ_STAGE && idle_checked == 0) fail("no cycle without a read was checked");
    $display(
        "%s: %0d reads checked, %0d same-cycle collisions, %0d reads right after a write, %0d neighbour writes, %0d reads between them, %0d errors",
        name, reads_checked, same_cycle_collisions, next_cycle_reads, neighbour_writes,
        reads_between_neighbour_writes, errors);
  endtask
endclass

module ram_harness #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    parameter int INPUT_STAGE = 0,
    parameter int WRITE_STAGE = 0,
    parameter int READ_STAGE = 0,
    parameter int WIDE_LANES = 0,
    parameter int RANDOM_CYCLES = 20000
) (
    input  logic clk,
    output int   errors,
    output int   reads_checked,
    output logic done
);
  ram_bus #(DEPTH, WIDTH) bus (.clk(clk));

  lcc_ram_1r1w #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .INPUT_STAGE(INPUT_STAGE),
      .WRITE_STAGE(WRITE_STAGE),
      .READ_STAGE (READ_STAGE),
      .WIDE_LANES (WIDE_LANES)
  ) u_dut (
      .clk    (clk),
      .rd_en  (bus.rd_en),
      .rd_addr(bus.rd_addr),
      .rd_data(bus.rd_data),
      .wr_en  (bus.wr_en),
      .wr_addr(bus.wr_addr),
      .wr_data(bus.wr_data)
  );

  initial begin
    ram_test #(DEPTH, WIDTH, INPUT_STAGE, WRITE_STAGE, READ_STAGE, WIDE_LANES) test = new(
        bus,
        $sformatf(
            "%0dx%0d%s%s%s%s",
            DEPTH,
            WIDTH,
            INPUT_STAGE ? " staged" : "",
            WRITE_STAGE ? " write staged" : "",
            READ_STAGE ? " read staged" : "",
            WIDE_LANES ? " wide lanes" : ""
        )
    );
    done = 1'b0;
    test.run(RANDOM_CYCLES);
    errors = test.errors;
    reads_checked = test.reads_checked;
    done = 1'b1;
  end
endmodule

module tb_ram;
  localparam int SIZES = 47;
  localparam int DEPTHS[SIZES] = '{
      8192,
      8192,
      8192,
      8192,
      4096,
      16384,
      300,
      64,
      16,
      128,
      16384,
      4096,
      2048,
      300,
      128,
      2048,
      2048,
      4096,
      300,
      16,
      2048,
      2048,
      2048,
      300,
      16,
      1500,
      1500,
      1500,
      1500,
      1000,
      1000,
      1000,
      1000,
      9000,
      9000,
      9000,
      9000,
      400,
      400,
      16384,
      16384,
      2048,
      4096,
      2048,
      4096,
      1000,
      1500
  };
  localparam int WIDTHS[SIZES] = '{
      176,
      50,
      256,
      64,
      38,
      64,
      20,
      128,
      300,
      32,
      50,
      62,
      349,
      20,
      32,
      349,
      64,
      62,
      20,
      32,
      349,
      50,
      256,
      20,
      32,
      14,
      14,
      14,
      14,
      18,
      18,
      18,
      18,
      14,
      14,
      14,
      14,
      11,
      11,
      18,
      47,
      11,
      62,
      50,
      62,
      18,
      14
  };
  localparam int STAGES[SIZES] = '{
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      1,
      1,
      1,
      1,
      1,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      1,
      0,
      0,
      0,
      1,
      0,
      0,
      0,
      1,
      0,
      0,
      0,
      0,
      1,
      1,
      1,
      0,
      0,
      0,
      0,
      1
  };
  localparam int WRITE_STAGES[SIZES] = '{
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      1,
      1,
      1,
      1,
      1,
      1,
      1,
      1,
      1,
      1,
      0,
      0,
      1,
      1,
      0,
      0,
      1,
      1,
      0,
      0,
      1,
      1,
      0,
      1,
      0,
      0,
      0,
      1,
      1,
      1,
      1,
      0
  };
  localparam int READ_STAGES[SIZES] = '{
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      1,
      1,
      1,
      1,
      1,
      0,
      0,
      0,
      1,
      0,
      0,
      0,
      1,
      0,
      0,
      0,
      1,
      0,
      1,
      0,
      0,
      0,
      1,
      1,
      0,
      0,
      0
  };
  localparam int WIDE[SIZES] = '{
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      1,
      1,
      1,
      1,
      1,
      1,
      1,
      1
  };

  logic clk = 1'b0;
  always #1 clk = !clk;

  int   errors       [SIZES];
  int   reads_checked[SIZES];
  logic done         [SIZES];

  for (genvar index = 0; index < SIZES; index++) begin : g_size
    ram_harness #(
        .DEPTH      (DEPTHS[index]),
        .WIDTH      (WIDTHS[index]),
        .INPUT_STAGE(STAGES[index]),
        .WRITE_STAGE(WRITE_STAGES[index]),
        .READ_STAGE (READ_STAGES[index]),
        .WIDE_LANES (WIDE[index])
    ) u_harness (
        .clk          (clk),
        .errors       (errors[index]),
        .reads_checked(reads_checked[index]),
        .done         (done[index])
    );
  end

  initial begin
    int total_errors = 0;
    int too_few = 0;
    @(posedge clk);
    wait (done.and() == 1'b1);
    foreach (errors[index]) begin
      total_errors += errors[index];
      if (reads_checked[index] < DEPTHS[index]) too_few++;
    end
`ifdef LCC_RAM_MACRO
    $display("built from platform macro models");
`else
    $display("built from behavioural arrays");
`endif
    if (total_errors == 0 && too_few == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
