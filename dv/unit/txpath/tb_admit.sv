interface admit_bus #(
    parameter int POOL_WIDTH = 12
) (
    input logic clk
);
  logic                    rst;
  logic                    init_done;
  logic                    s_req_valid;
  logic                    s_req_ready;
  logic                    s_req_behind;
  logic [            63:0] s_req_behind_data;
  logic [            63:0] s_req_data;
  logic                    m_enq_valid;
  logic                    m_enq_ready;
  logic [            12:0] m_enq_conn;
  logic [            13:0] m_enq_length;
  logic [             2:0] m_enq_class;
  logic [  POOL_WIDTH-1:0] m_enq_node;
  logic                    cmd_start;
  logic [            12:0] cmd_conn;
  logic                    m_enq_earlier;
  logic                    intake_earlier;
  logic                    m_reject_valid;
  logic                    m_reject_ready;
  logic [            63:0] m_reject_data;
  logic                    count_range;
  logic                    count_length;
  logic [             2:0] free_valid;
  logic [3*POOL_WIDTH-1:0] free_node;
  logic [    POOL_WIDTH:0] free_count;
endinterface

// Intake rules of the Records section: RANGE before LENGTH, a node for
// every request that passes, none for a reject.
class admit_model;
  static function int reason(int num_conn, bit [63:0] request);
    int conn = request[12:0];
    int length = request[26:13];
    if (conn >= num_conn) return 1;
    if (length == 0 || length > 9216) return 2;
    return 0;
  endfunction

  static function bit [63:0] reject_record(bit [63:0] request, int code);
    return {19'd0, request[26:13], 8'd0, 8'(code), request[12:0], 2'd2};
  endfunction
endclass

class admit_test #(
    parameter int NUM_CONN = 8192,
    parameter int NUM_REQ = 4096,
    parameter int POOL_WIDTH = 12
);
  virtual admit_bus #(POOL_WIDTH) vif;
  string name;
  int errors;
  int cycle;
  bit last_rst = 1'b1;
  bit offer_taken;
  bit fault_double_free;

  // store side: nodes it holds, in the order it received them
  int held_q[$];
  bit held[int];
  bit [63:0] arrival_q[$];
  bit [63:0] reject_q[$];
  int range_pulses_due;
  int length_pulses_due;
  int accepted;
  int rejected;
  int arrivals;
  int frees;
  int ready_low_cycles;
  // Requests taken before the last command start that are still offered
  // or in the ENQ buffer, front first, each marked when it is of the
  // command's connection. The offer may stand for a skid holding a second
  // request behind it, which is offered next once the first is taken.
  bit earlier_offered[$];
  bit earlier_buffered[$];
  int command_starts;
  int earlier_arrivals;
  int own_cycles;

  function new(virtual admit_bus #(POOL_WIDTH) vif, string name);
    this.vif = vif;
    this.name = name;
    fault_double_free = $test$plusargs("fault_double_free");
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 30) $display("%s cycle %0d: %s", name, cycle, what);
  endfunction

  function bit [63:0] random_request(int bad_percent);
    bit [63:0] request = {$urandom, $urandom};
    int length = 1 + $urandom_range(9215);
    int conn = $urandom_range(NUM_CONN - 1);
    if ($urandom_range(99) < bad_percent) begin
      case ($urandom_range(
          4
      ))
        0: conn = NUM_CONN + $urandom_range(8191 - NUM_CONN + 1);
        1: length = 0;
        2: length = ($urandom_range(1) == 0) ? 9217 : 9217 + $urandom_range(16383 - 9217);
        3: begin
          conn   = NUM_CONN + $urandom_range(8191 - NUM_CONN + 1);
          length = ($urandom_range(1) == 0) ? 0 : 16383;
        end
        default: length = 9216;
      endcase
    end
    request[12:0]  = 13'(conn);
    request[26:13] = 14'(length);
    return request;
  endfunction

  // One cycle: check at the falling edge, then drive the coming edge.
  task step(int request_percent, int bad_percent, int enq_ready_percent, int reject_ready_percent,
            int free_percent, bit rst);
    @(negedge vif.clk);
    cycle++;
    if (!last_rst) begin
      if (vif.count_range != (range_pulses_due > 0))
        fail($sformatf("count_range %0b", vif.count_range));
      if (vif.count_length != (length_pulses_due > 0))
        fail($sformatf("count_length %0b", vif.count_length));
      if (!vif.s_req_ready) ready_low_cycles++;
      if (vif.s_req_ready && !vif.init_done) fail("ready before init_done");
      if (vif.m_enq_earlier != (earlier_buffered.size() > 0) ||
          vif.intake_earlier != (1'b1 inside {earlier_offered, earlier_buffered}))
        fail($sformatf(
             "earlier flags %0b/%0b with %p offered and %p buffered",
             vif.m_enq_earlier,
             vif.intake_earlier,
             earlier_offered,
             earlier_buffered
             ));
      if (vif.intake_earlier) own_cycles++;
    end
    range_pulses_due  = 0;
    length_pulses_due = 0;

    if (rst || !vif.s_req_valid || offer_taken) begin
      if (!rst && offer_taken && vif.s_req_behind) begin
        vif.s_req_valid = 1'b1;
        vif.s_req_data  = vif.s_req_behind_data;
      end else begin
        vif.s_req_valid = !rst && $urandom_range(99) < request_percent;
        vif.s_req_data  = random_request(bad_percent);
      end
      vif.s_req_behind = vif.s_req_valid && $urandom_range(99) < 30;
      vif.s_req_behind_data = random_request(bad_percent);
    end
    // commands mostly of a connection the intake holds
    vif.cmd_start = !rst && $urandom_range(99) < 3;
    case ($urandom_range(
        3
    ))
      0: vif.cmd_conn = vif.s_req_data[12:0];
      1: vif.cmd_conn = vif.s_req_behind_data[12:0];
      2: vif.cmd_conn = arrival_q.size() != 0 ? arrival_q[$][12:0] : 13'd0;
      default: vif.cmd_conn = 13'($urandom_range(NUM_CONN - 1));
    endcase
    vif.m_enq_ready = $urandom_range(99) < enq_ready_percent;
    vif.m_reject_ready = $urandom_range(99) < reject_ready_percent;

    // up to three frees, any held nodes
    vif.free_valid = 0;
    vif.free_node = 0;
    for (int slot = 0; slot < 3; slot++) begin
      if (!rst && held_q.size() != 0 && $urandom_range(99) < free_percent) begin
        int pick = $urandom_range(held_q.size() - 1);
        int node = held_q[pick];
        held_q.delete(pick);
        held.delete(node);
        vif.free_valid[slot] = 1;
        vif.free_node[slot*POOL_WIDTH+:POOL_WIDTH] = POOL_WIDTH'(node);
        frees++;
        if (fault_double_free && frees == 200 && slot < 2) begin
          vif.free_valid[slot+1] = 1;
          vif.free_node[(slot+1)*POOL_WIDTH+:POOL_WIDTH] = POOL_WIDTH'(node);
          break;
        end
      end
    end
    vif.rst = rst;

    // transfers of the coming edge
    if (rst) begin
      held_q.delete();
      held.delete();
      arrival_q.delete();
      reject_q.delete();
      earlier_offered.delete();
      earlier_buffered.delete();
    end else begin
      if (vif.m_enq_valid && vif.m_enq_ready && earlier_buffered.size() > 0) begin
        void'(earlier_buffered.pop_front());
        earlier_arrivals++;
      end
      if (vif.s_req_valid && vif.s_req_ready && earlier_offered.size() > 0) begin
        bit own = earlier_offered.pop_front();
        if (admit_model::reason(NUM_CONN, vif.s_req_data) == 0) earlier_buffered.push_back(own);
      end
      if (vif.m_enq_valid && vif.m_enq_ready) begin
        bit [63:0] expected;
        int node = vif.m_enq_node;
        arrivals++;
        if (arrival_q.size() == 0) fail("arrival without a request");
        else begin
          expected = arrival_q.pop_front();
          if (vif.m_enq_conn != expected[12:0] || vif.m_enq_length != expected[26:13]
              || vif.m_enq_class != expected[29:27])
            fail($sformatf(
                 "arrival %0d/%0d/%0d, expected %0d/%0d/%0d",
                 vif.m_enq_conn,
                 vif.m_enq_length,
                 vif.m_enq_class,
                 expected[12:0],
                 expected[26:13],
                 expected[29:27]
                 ));
        end
        if (node >= NUM_REQ) fail($sformatf("node %0d outside the pool", node));
        if (held.exists(node)) fail($sformatf("node %0d handed out while held", node));
        held[node] = 1;
        held_q.push_back(node);
      end
      if (vif.m_reject_valid && vif.m_reject_ready) begin
        if (reject_q.size() == 0) fail("reject without a request");
        else begin
          bit [63:0] expected = reject_q.pop_front();
          if (vif.m_reject_data != expected)
            fail($sformatf("reject %h, expected %h", vif.m_reject_data, expected));
        end
      end
      if (vif.s_req_valid && vif.s_req_ready) begin
        int code = admit_model::reason(NUM_CONN, vif.s_req_data);
        if (code == 0) begin
          arrival_q.push_back(vif.s_req_data);
          accepted++;
        end else begin
          reject_q.push_back(admit_model::reject_record(vif.s_req_data, code));
          rejected++;
          if (code == 1) range_pulses_due = 1;
          else length_pulses_due = 1;
        end
      end
    end
    offer_taken = vif.s_req_valid && vif.s_req_ready;
    if (!rst && vif.cmd_start) begin
      command_starts++;
      earlier_offered.delete();
      earlier_buffered.delete();
      if (vif.s_req_valid && !offer_taken)
        earlier_offered.push_back(vif.s_req_data[12:0] == vif.cmd_conn);
      if (vif.s_req_behind) earlier_offered.push_back(vif.s_req_behind_data[12:0] == vif.cmd_conn);
      foreach (arrival_q[i]) earlier_buffered.push_back(arrival_q[i][12:0] == vif.cmd_conn);
    end
    last_rst = rst;
  endtask

  task run();
    int start;
    vif.s_req_valid = 0;
    vif.s_req_behind = 0;
    vif.s_req_behind_data = 0;
    vif.cmd_start = 0;
    vif.cmd_conn = 0;
    vif.m_enq_ready = 0;
    vif.m_reject_ready = 0;
    vif.free_valid = 0;
    repeat (3) step(0, 0, 0, 0, 0, 1'b1);

    // init_done soon after reset, with every node free
    begin
      int wait_cycles = 0;
      while (!vif.init_done && wait_cycles < 32) begin
        step(0, 0, 100, 100, 0, 1'b0);
        wait_cycles++;
      end
      if (!vif.init_done) fail("init_done did not rise");
      if (vif.free_count != NUM_REQ) fail($sformatf("free_count %0d after reset", vif.free_count));
      $display("%s: init_done %0d cycles after reset", name, wait_cycles);
    end

    // one request a cycle with nodes coming back
    start = accepted + rejected;
    repeat (4000) step(100, 10, 100, 100, 40, 1'b0);
    if (accepted + rejected - start < 3990)
      fail($sformatf("%0d requests taken in 4000 full-rate cycles", accepted + rejected - start));

    // exhaustion: nothing is freed, so every node ends up held
    repeat (NUM_REQ + 200) step(100, 5, 100, 100, 0, 1'b0);
    if (held_q.size() != NUM_REQ)
      fail($sformatf("%0d of %0d nodes held after exhaustion", held_q.size(), NUM_REQ));
    ready_low_cycles = 0;
    repeat (500) step(100, 50, 100, 100, 0, 1'b0);
    if (ready_low_cycles != 500)
      fail($sformatf("ready high %0d cycles with the pool empty", 500 - ready_low_cycles));
    if (vif.free_count != 0) fail($sformatf("free_count %0d with the pool empty", vif.free_count));

    // three frees a cycle bring it back
    start = accepted;
    repeat (NUM_REQ / 2) step(100, 0, 100, 100, 100, 1'b0);
    if (accepted - start < NUM_REQ / 2 - 8)
      fail($sformatf("%0d accepted while freeing three a cycle", accepted - start));

    // stalled outputs
    repeat (300) step(100, 30, 0, 0, 20, 1'b0);
    repeat (300) step(100, 30, 0, 100, 20, 1'b0);
    repeat (300) step(100, 30, 100, 0, 20, 1'b0);

    // random mixes
    for (int phase = 0; phase < 6; phase++) begin
      repeat (6000) step(40 + 10 * phase, 15, 30 + 12 * phase, 50, 10 + 5 * phase, 1'b0);
    end

    // reset with nodes held, then run again
    repeat (2) step(100, 10, 100, 100, 0, 1'b1);
    repeat (3000) step(70, 10, 80, 80, 30, 1'b0);

    // return everything
    repeat (NUM_REQ + 100) step(0, 0, 100, 100, 100, 1'b0);
    if (held_q.size() != 0 || arrival_q.size() != 0 || reject_q.size() != 0)
      fail($sformatf(
           "left over: %0d held, %0d arrivals, %0d rejects",
           held_q.size(),
           arrival_q.size(),
           reject_q.size()
           ));
    if (vif.free_count != NUM_REQ)
      fail($sformatf("free_count %0d after all frees", vif.free_count));
    if (earlier_arrivals < command_starts / 4 || own_cycles < command_starts / 8)
      fail($sformatf(
           "%0d earlier arrivals and %0d cycles with one of the command's connection after %0d command starts",
           earlier_arrivals,
           own_cycles,
           command_starts
           ));
    $display("%s: %0d accepted, %0d rejected, %0d frees, %0d earlier arrivals, errors %0d", name,
             accepted, rejected, frees, earlier_arrivals, errors);
  endtask
endclass

module tb_admit;
  logic clk = 1'b0;
  always #5 clk = !clk;

  admit_bus #(.POOL_WIDTH(6)) small_bus (.clk(clk));
  admit_bus #(.POOL_WIDTH(12)) full_bus (.clk(clk));

  lcc_admit #(
      .NUM_CONN(1024),
      .NUM_REQ (64)
  ) u_small (
      .clk           (clk),
      .rst           (small_bus.rst),
      .init_done     (small_bus.init_done),
      .s_req_valid   (small_bus.s_req_valid),
      .s_req_ready   (small_bus.s_req_ready),
      .s_req_data    (small_bus.s_req_data),
      .s_req_behind  (small_bus.s_req_behind),
      .s_behind_conn (small_bus.s_req_behind_data[12:0]),
      .m_enq_valid   (small_bus.m_enq_valid),
      .m_enq_ready   (small_bus.m_enq_ready),
      .m_enq_conn    (small_bus.m_enq_conn),
      .m_enq_length  (small_bus.m_enq_length),
      .m_enq_class   (small_bus.m_enq_class),
      .m_enq_node    (small_bus.m_enq_node),
      .cmd_start     (small_bus.cmd_start),
      .cmd_conn      (small_bus.cmd_conn),
      .m_enq_earlier (small_bus.m_enq_earlier),
      .intake_earlier(small_bus.intake_earlier),
      .m_reject_valid(small_bus.m_reject_valid),
      .m_reject_ready(small_bus.m_reject_ready),
      .m_reject_data (small_bus.m_reject_data),
      .count_range   (small_bus.count_range),
      .count_length  (small_bus.count_length),
      .free_valid    (small_bus.free_valid),
      .free_node     (small_bus.free_node),
      .free_count    (small_bus.free_count)
  );

  lcc_admit #(
      .NUM_CONN(8192),
      .NUM_REQ (4096)
  ) u_full (
      .clk           (clk),
      .rst           (full_bus.rst),
      .init_done     (full_bus.init_done),
      .s_req_valid   (full_bus.s_req_valid),
      .s_req_ready   (full_bus.s_req_ready),
      .s_req_data    (full_bus.s_req_data),
      .s_req_behind  (full_bus.s_req_behind),
      .s_behind_conn (full_bus.s_req_behind_data[12:0]),
      .m_enq_valid   (full_bus.m_enq_valid),
      .m_enq_ready   (full_bus.m_enq_ready),
      .m_enq_conn    (full_bus.m_enq_conn),
      .m_enq_length  (full_bus.m_enq_length),
      .m_enq_class   (full_bus.m_enq_class),
      .m_enq_node    (full_bus.m_enq_node),
      .cmd_start     (full_bus.cmd_start),
      .cmd_conn      (full_bus.cmd_conn),
      .m_enq_earlier (full_bus.m_enq_earlier),
      .intake_earlier(full_bus.intake_earlier),
      .m_reject_valid(full_bus.m_reject_valid),
      .m_reject_ready(full_bus.m_reject_ready),
      .m_reject_data (full_bus.m_reject_data),
      .count_range   (full_bus.count_range),
      .count_length  (full_bus.count_length),
      .free_valid    (full_bus.free_valid),
      .free_node     (full_bus.free_node),
      .free_count    (full_bus.free_count)
  );

  initial begin
    admit_test #(1024, 64, 6) small_test;
    admit_test #(8192, 4096, 12) full_test;
    small_test = new(small_bus, "64 nodes");
    full_test = new(full_bus, "4096 nodes");
    small_bus.rst = 1;
    full_bus.rst = 1;
    fork
      small_test.run();
      full_test.run();
    join
    if (small_test.errors == 0 && full_test.errors == 0 && small_test.accepted > 10000 && full_test.accepted > 20000)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
