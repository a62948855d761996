interface sched_bus;
  logic        enq_active;
  logic [ 2:0] enq_conn_class;
  logic [ 2:0] enq_class;
  logic [13:0] enq_length;
  logic [21:0] enq_cwnd_min;
  logic [11:0] enq_pending;
  logic [11:0] enq_pending_limit;
  logic        enq_accept;
  logic [ 7:0] enq_reason;
  logic [ 1:0] sched_state_in;
  logic [21:0] sched_inflight;
  logic [21:0] sched_inflight_old;
  logic [21:0] sched_cwnd;
  logic [13:0] sched_length;
  logic [ 1:0] sched_state_out;
  logic        sched_insert;
  logic [21:0] rel_inflight_in;
  logic [21:0] rel_inflight_old;
  logic [21:0] rel_cwnd;
  logic [13:0] rel_head_length;
  logic [11:0] rel_pending_in;
  logic [13:0] rel_next_length;
  logic        rel_grant;
  logic        rel_reject_window;
  logic        rel_park;
  logic        rel_pop;
  logic [21:0] rel_inflight_out;
  logic [11:0] rel_pending_out;
  logic [ 1:0] rel_state_out;
  logic        rel_insert;
  logic [ 1:0] wake_state_in;
  logic [11:0] wake_pending;
  logic [21:0] wake_inflight;
  logic [21:0] wake_inflight_old;
  logic [21:0] wake_cwnd;
  logic [13:0] wake_head_length;
  logic [ 1:0] wake_state_out;
  logic        wake_insert;
  logic [31:0] next_release_in;
  logic [31:0] now32;
  logic [29:0] product;
  logic [31:0] release_time;
  logic [31:0] next_release_out;
endinterface

interface product_bus (
    input logic clk
);
  logic        rst;
  logic        in_valid;
  logic [13:0] length;
  logic [31:0] pace;
  logic        out_valid;
  logic [29:0] product;
endinterface

// Reference decisions written from the scheduling and window rules.
class sched_model;
  localparam int IDLE = 0;
  localparam int SCHEDULED = 1;
  localparam int PARKED = 2;

  static function int enq_reason(bit active, int conn_class, int request_class, int length,
                                 int cwnd_min, int pending, int pending_limit);
    if (!active) return 3;
    if (conn_class != request_class) return 4;
    if (length > cwnd_min) return 5;
    if (pending >= pending_limit) return 6;
    return 0;
  endfunction

  static function bit wake(longint inflight, longint cwnd, longint head);
    return inflight + head <= cwnd || inflight == 0;
  endfunction
endclass

class sched_test;
  virtual sched_bus vif;
  virtual product_bus pif;
  int errors;
  int checks;

  function new(virtual sched_bus vif, virtual product_bus pif);
    this.vif = vif;
    this.pif = pif;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 30) $display("error: %s", what);
  endfunction

  // values near the edges come up often
  function int pick(int limit, int target);
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return limit;
      2: return (target > limit) ? limit : target;
      3: return (target > 0) ? target - 1 : 0;
      4: return (target < limit) ? target + 1 : limit;
      default: return $urandom_range(limit);
    endcase
  endfunction

  task check_enqueue(int rounds);
    repeat (rounds) begin
      int cwnd_min = pick(22'h3fffff, $urandom_range(9216));
      int length = pick(16383, cwnd_min);
      int limit = pick(4095, $urandom_range(64));
      int pending = pick(4095, limit);
      int expected;
      vif.enq_active = $urandom_range(4) != 0;
      vif.enq_conn_class = $urandom_range(7);
      vif.enq_class = ($urandom_range(3) == 0) ? $urandom_range(7) : vif.enq_conn_class;
      vif.enq_length = length;
      vif.enq_cwnd_min = cwnd_min;
      vif.enq_pending = pending;
      vif.enq_pending_limit = limit;
      #1;
      expected = sched_model::enq_reason(vif.enq_active, vif.enq_conn_class, vif.enq_class, length,
                                         cwnd_min, pending, limit);
      checks++;
      if (vif.enq_reason != expected || vif.enq_accept != (expected == 0))
        fail($sformatf(
             "enqueue check active %0b class %0d/%0d length %0d cwnd_min %0d pending %0d/%0d: reason %0d accept %0b, expected %0d",
             vif.enq_active,
             vif.enq_conn_class,
             vif.enq_class,
             length,
             cwnd_min,
             pending,
             limit,
             vif.enq_reason,
             vif.enq_accept,
             expected
             ));
    end
  endtask

  // Inflight reaches the block in its two timer buckets. The new bucket
  // holds the rest, and a release adds its length to the new bucket only.
  function int split_old(int inflight);
    case ($urandom_range(
        3
    ))
      0: return 0;
      1: return inflight;
      default: return $urandom_range(inflight);
    endcase
  endfunction

  task check_schedule(int rounds);
    repeat (rounds) begin
      int cwnd = pick(22'h3fffff, $urandom_range(22'h3fffff));
      int length = pick(16383, $urandom_range(9216));
      int inflight = pick(22'h3fffff, (cwnd > length) ? cwnd - length : 0);
      int state = $urandom_range(2);
      int expected_state = state;
      bit expected_insert = 0;
      int old = split_old(inflight);
      vif.sched_state_in = state;
      vif.sched_inflight = inflight - old;
      vif.sched_inflight_old = old;
      vif.sched_cwnd = cwnd;
      vif.sched_length = length;
      #1;
      if (state == sched_model::IDLE) begin
        expected_insert = sched_model::wake(inflight, cwnd, length);
        expected_state  = expected_insert ? sched_model::SCHEDULED : sched_model::PARKED;
      end
      checks++;
      if (vif.sched_state_out != expected_state || vif.sched_insert != expected_insert)
        fail($sformatf(
             "schedule state %0d inflight %0d cwnd %0d length %0d: state %0d insert %0b, expected %0d %0b",
             state,
             inflight,
             cwnd,
             length,
             vif.sched_state_out,
             vif.sched_insert,
             expected_state,
             expected_insert
             ));
    end
  endtask

  task check_release(int rounds);
    repeat (rounds) begin
      int cwnd = pick(22'h3fffff, $urandom_range(22'h3fffff));
      int head = pick(16383, $urandom_range(9216));
      int next = pick(16383, $urandom_range(9216));
      int inflight_edge = (cwnd > head) ? cwnd - head : 0;
      int inflight = ($urandom_range(
          1
      ) == 0) ? pick(
          22'h3fffff, inflight_edge
      ) : pick(
          22'h3fffff, (inflight_edge > next) ? inflight_edge - next : 0
      );
      int pending = ($urandom_range(2) == 0) ? 1 : pick(4095, 2);
      bit grant, reject, park, pop, insert;
      int inflight_out, pending_out, state_out;
      int old = split_old(inflight);
      if (pending == 0) pending = 1;
      vif.rel_inflight_in = inflight - old;
      vif.rel_inflight_old = old;
      vif.rel_cwnd = cwnd;
      vif.rel_head_length = head;
      vif.rel_pending_in = pending;
      vif.rel_next_length = next;
      #1;
      grant = longint'(inflight) + head <= cwnd;
      reject = !grant && inflight == 0;
      park = !grant && !reject;
      pop = grant || reject;
      inflight_out = grant ? inflight + head : inflight;
      pending_out = pop ? pending - 1 : pending;
      insert = 0;
      if (park) state_out = sched_model::PARKED;
      else if (pending_out == 0) state_out = sched_model::IDLE;
      else if (sched_model::wake(inflight_out, cwnd, next)) begin
        state_out = sched_model::SCHEDULED;
        insert = 1;
      end else state_out = sched_model::PARKED;
      checks++;
      if (vif.rel_grant != grant || vif.rel_reject_window != reject || vif.rel_park != park || vif.rel_pop != pop
          || vif.rel_inflight_out != inflight_out - old || vif.rel_pending_out != pending_out
          || vif.rel_state_out != state_out || vif.rel_insert != insert)
        fail($sformatf(
             "release inflight %0d cwnd %0d head %0d next %0d pending %0d: got %0b%0b%0b%0b %0d %0d %0d %0b, expected %0b%0b%0b%0b %0d %0d %0d %0b",
             inflight,
             cwnd,
             head,
             next,
             pending,
             vif.rel_grant,
             vif.rel_reject_window,
             vif.rel_park,
             vif.rel_pop,
             vif.rel_inflight_out,
             vif.rel_pending_out,
             vif.rel_state_out,
             vif.rel_insert,
             grant,
             reject,
             park,
             pop,
             inflight_out,
             pending_out,
             state_out,
             insert
             ));
    end
  endtask

  task check_wake(int rounds);
    repeat (rounds) begin
      int cwnd = pick(22'h3fffff, $urandom_range(22'h3fffff));
      int head = pick(16383, $urandom_range(9216));
      int inflight = pick(22'h3fffff, (cwnd > head) ? cwnd - head : 0);
      int state = $urandom_range(2);
      int pending = ($urandom_range(7) == 0) ? 0 : pick(4095, 1);
      int expected_state = state;
      bit expected_insert = 0;
      int old = split_old(inflight);
      vif.wake_state_in = state;
      vif.wake_pending = pending;
      vif.wake_inflight = inflight - old;
      vif.wake_inflight_old = old;
      vif.wake_cwnd = cwnd;
      vif.wake_head_length = head;
      #1;
      if (state == sched_model::PARKED && pending != 0 && sched_model::wake(
              inflight, cwnd, head
          )) begin
        expected_state  = sched_model::SCHEDULED;
        expected_insert = 1;
      end
      checks++;
      if (vif.wake_state_out != expected_state || vif.wake_insert != expected_insert)
        fail($sformatf(
             "wake state %0d pending %0d inflight %0d cwnd %0d head %0d: state %0d insert %0b, expected %0d %0b",
             state,
             pending,
             inflight,
             cwnd,
             head,
             vif.wake_state_out,
             vif.wake_insert,
             expected_state,
             expected_insert
             ));
    end
  endtask

  // The time and product are registered a cycle before the forwarded
  // next_release meets them, so each round drives the pair for the next
  // cycle beside the next_release of the pair registered at the last edge.
  task check_release_time(int rounds);
    bit [31:0] now = 0;
    bit [29:0] product = 0;
    @(negedge pif.clk);
    for (int round = 0; round <= rounds; round++) begin
      bit [31:0] earliest = now + 32'd64;
      bit [31:0] next;
      bit [31:0] expected_release;
      bit [31:0] distance;
      case ($urandom_range(
          4
      ))
        0: next = earliest + $urandom_range(3) - 1;
        1: next = earliest + 32'h7fff_ffff - $urandom_range(2);
        2: next = earliest + 32'h8000_0000 + $urandom_range(2);
        3: next = now + $urandom_range(128);
        default: next = $urandom;
      endcase
      vif.next_release_in = next;
      vif.now32 = ($urandom_range(3) == 0) ? 32'hffff_ffff - $urandom_range(200) : $urandom;
      vif.product = ($urandom_range(3) == 0) ? 30'h3fff_ffff - $urandom_range(10) : $urandom;
      #1;
      distance = next - earliest;
      expected_release = (distance < 32'h8000_0000) ? next : earliest;
      if (round > 0) begin
        checks++;
        if (vif.release_time != expected_release ||
            vif.next_release_out != expected_release + product)
          fail($sformatf(
               "release time next %h now %h product %h: %h %h, expected %h %h",
               next,
               now,
               product,
               vif.release_time,
               vif.next_release_out,
               expected_release,
               expected_release + product
               ));
      end
      now = vif.now32;
      product = vif.product;
      @(negedge pif.clk);
    end
  endtask

  task check_product(int rounds);
    bit [29:0] expected_q[$];
    int in_flight[$];
    int cycle = 0;
    pif.rst = 1;
    pif.in_valid = 0;
    repeat (3) @(negedge pif.clk);
    pif.rst = 0;
    for (int round = 0; round < rounds + 4; round++) begin
      @(negedge pif.clk);
      cycle++;
      if (pif.out_valid) begin
        checks++;
        if (in_flight.size() == 0) fail("product valid without a request");
        else begin
          int start = in_flight.pop_front();
          bit [29:0] expected = expected_q.pop_front();
          if (cycle - start != 2) fail($sformatf("product latency %0d", cycle - start));
          if (pif.product != expected)
            fail($sformatf("product %h expected %h", pif.product, expected));
        end
      end
      pif.in_valid = (round < rounds) && $urandom_range(3) != 0;
      pif.length = ($urandom_range(3) == 0) ? 14'h3fff - $urandom_range(2) : $urandom_range(9216);
      pif.pace = ($urandom_range(3) == 0) ? 32'hffff_ffff - $urandom_range(2) : $urandom;
      if (pif.in_valid) begin
        longint unsigned full = longint'(pif.length) * longint'(pif.pace);
        expected_q.push_back(30'(full >> 16));
        in_flight.push_back(cycle);
      end
    end
    if (in_flight.size() != 0) fail($sformatf("%0d products never came out", in_flight.size()));
  endtask
endclass

module tb_sched;

  logic clk = 1'b0;
  always #5 clk = !clk;

  sched_bus bus ();
  product_bus pbus (.clk(clk));

  lcc_sched u_sched (
      .enq_active        (bus.enq_active),
      .enq_conn_class    (bus.enq_conn_class),
      .enq_class         (bus.enq_class),
      .enq_length        (bus.enq_length),
      .enq_cwnd_min      (bus.enq_cwnd_min),
      .enq_pending       (bus.enq_pending),
      .enq_pending_limit (bus.enq_pending_limit),
      .enq_accept        (bus.enq_accept),
      .enq_reason        (bus.enq_reason),
      .sched_state_in    (bus.sched_state_in),
      .sched_inflight    (bus.sched_inflight),
      .sched_inflight_old(bus.sched_inflight_old),
      .sched_cwnd        (bus.sched_cwnd),
      .sched_length      (bus.sched_length),
      .sched_state_out   (bus.sched_state_out),
      .sched_insert      (bus.sched_insert),
      .rel_inflight_in   (bus.rel_inflight_in),
      .rel_inflight_old  (bus.rel_inflight_old),
      .rel_cwnd          (bus.rel_cwnd),
      .rel_head_length   (bus.rel_head_length),
      .rel_pending_in    (bus.rel_pending_in),
      .rel_next_length   (bus.rel_next_length),
      .rel_grant         (bus.rel_grant),
      .rel_reject_window (bus.rel_reject_window),
      .rel_park          (bus.rel_park),
      .rel_pop           (bus.rel_pop),
      .rel_inflight_out  (bus.rel_inflight_out),
      .rel_pending_out   (bus.rel_pending_out),
      .rel_state_out     (bus.rel_state_out),
      .rel_insert        (bus.rel_insert),
      .wake_state_in     (bus.wake_state_in),
      .wake_pending      (bus.wake_pending),
      .wake_inflight     (bus.wake_inflight),
      .wake_inflight_old (bus.wake_inflight_old),
      .wake_cwnd         (bus.wake_cwnd),
      .wake_head_length  (bus.wake_head_length),
      .wake_state_out    (bus.wake_state_out),
      .wake_insert       (bus.wake_insert)
  );

  lcc_release_time u_release_time (
      .clk             (clk),
      .early_now32     (bus.now32),
      .early_product   (bus.product),
      .next_release_in (bus.next_release_in),
      .release_time    (bus.release_time),
      .next_release_out(bus.next_release_out)
  );

  lcc_release_product u_release_product (
      .clk      (clk),
      .rst      (pbus.rst),
      .in_valid (pbus.in_valid),
      .length   (pbus.length),
      .pace     (pbus.pace),
      .out_valid(pbus.out_valid),
      .product  (pbus.product)
  );

  initial begin
    sched_test test;
    test = new(bus, pbus);
    test.check_enqueue(20000);
    test.check_schedule(20000);
    test.check_release(40000);
    test.check_wake(20000);
    test.check_release_time(40000);
    test.check_product(20000);
    $display("sched: %0d checks, %0d errors", test.checks, test.errors);
    if (test.errors == 0 && test.checks > 150000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
