interface path_bus (
    input logic clk
);
  logic         rst;
  logic         in_valid;
  logic [255:0] in_row;
  logic [  4:0] in_path_count;
  logic [ 12:0] in_conn;
  logic         out_valid;
  logic [  3:0] out_slot;
  logic [ 15:0] out_entropy;
  logic         update_valid;
  logic [ 15:0] update_slot_in;
  logic [  2:0] update_type;
  logic         update_marked;
  logic         update_probe_echo;
  logic         update_last_live;
  logic [  3:0] ack_step;
  logic [  3:0] ecn_penalty;
  logic [  3:0] trim_penalty;
  logic [  2:0] bad_limit;
  logic [  3:0] score_init;
  logic [ 15:0] update_slot_out;
  logic         update_recycled;
  logic [ 12:0] entropy_conn;
  logic [  3:0] entropy_slot;
  logic [  3:0] entropy_epoch;
  logic [ 15:0] entropy_value;
endinterface

// Reference for the rules of the Paths section.
class path_model;
  bit [15:0] lfsr = 16'hACE1;

  static function bit [15:0] entropy(int conn, int slot, int epoch);
    bit [15:0] hash = 16'(conn * 40503);
    bit [ 7:0] tag = {4'(epoch), 4'(slot)};
    return hash ^ {tag, tag};
  endfunction

  // A probing slot has weight 0 while a used slot does not probe.
  static function int weight_of(bit [255:0] row, int slot, int used, bit any_scored, bit any_live);
    if (slot >= used) return 0;
    if (any_scored) return row[16*slot+15] ? 0 : int'(row[16*slot+:4]);
    if (any_live) return row[16*slot+15] ? 0 : 1;
    return 1;
  endfunction

  static function void row_flags(bit [255:0] row, int used, output bit any_scored,
                                 output bit any_live);
    any_scored = 0;
    any_live   = 0;
    for (int slot = 0; slot < used; slot++) begin
      if (!row[16*slot+15]) any_live = 1;
      if (!row[16*slot+15] && row[16*slot+:4] != 0) any_scored = 1;
    end
  endfunction

  // The draw uses the LFSR value before its step.
  function int select(bit [255:0] row, int path_count, int num_paths, bit mp_en);
    int weight[16];
    int total = 0;
    int running = 0;
    bit any_scored;
    bit any_live;
    int used = mp_en ? ((path_count < num_paths) ? path_count : num_paths) : 1;
    bit [15:0] draw;
    int point;
    row_flags(row, used, any_scored, any_live);
    for (int slot = 0; slot < 16; slot++) begin
      weight[slot] = weight_of(row, slot, used, any_scored, any_live);
      total += weight[slot];
    end
    if (!mp_en) return 0;
    draw  = lfsr;
    lfsr  = (lfsr >> 1) ^ (lfsr[0] ? 16'hB400 : 16'h0000);
    point = (int'(draw) * total) >> 16;
    for (int slot = 0; slot < 16; slot++) begin
      running += weight[slot];
      if (running > point) return slot;
    end
    return 0;
  endfunction

  // Only the probe's echo ends probing, marked or not, an ECN mark costs
  // score only, and the last live slot of several is not recycled.
  static function bit [15:0] update(bit [15:0] slot_in, int kind, bit marked, bit probe_echo,
                                    bit last_live, int ack_step, int ecn_penalty, int trim_penalty,
                                    int bad_limit, int score_init, output bit recycled);
    int score = slot_in[3:0];
    int epoch = slot_in[7:4];
    bit [3:0] middle = slot_in[11:8];
    int bad = slot_in[14:12];
    bit bad_event = 0;
    bit good = 0;
    recycled = 0;
    if (kind == 1) marked = 1;
    if (kind == 0 || kind == 1) begin
      good = slot_in[15] && probe_echo;
      if (!marked && slot_in[15]) begin
        if (probe_echo) begin
          score = (score < score_init) ? score_init : score;
          bad   = 0;
        end
      end else if (!marked) begin
        score = (score + ack_step > 15) ? 15 : score + ack_step;
        bad   = 0;
      end else begin
        score = (score < ecn_penalty) ? 0 : score - ecn_penalty;
      end
    end else if (kind == 2) begin
      score = (score < trim_penalty) ? 0 : score - trim_penalty;
      bad_event = 1;
    end
    if (bad_event) begin
      bad = (bad == 7) ? 7 : bad + 1;
      if (bad >= bad_limit && !last_live) begin
        recycled = 1;
        epoch = (epoch + 1) % 16;
        score = 0;
        bad = 0;
        middle[0] = 0;
      end
    end
    return {recycled || (slot_in[15] && !good), 3'(bad), middle, 4'(epoch), 4'(score)};
  endfunction
endclass

class path_test;
  virtual path_bus vif;
  int num_paths;
  bit mp_en;
  string name;
  path_model model = new();
  int errors;
  int cycle;
  int selections;
  int expected_slot_q[$];
  bit [15:0] expected_entropy_q[$];
  int expected_cycle_q[$];
  int slot_hits[16];

  function new(virtual path_bus vif, int num_paths, bit mp_en, string name);
    this.vif = vif;
    vif.rst = 1;
    vif.in_valid = 0;
    vif.update_valid = 0;
    this.num_paths = num_paths;
    this.mp_en = mp_en;
    this.name = name;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 30) $display("%s cycle %0d: %s", name, cycle, what);
  endfunction

  function bit [255:0] random_row(int zero_percent);
    bit [255:0] row;
    for (int slot = 0; slot < 16; slot++) begin
      row[16*slot+:16] = $urandom;
      if ($urandom_range(99) < zero_percent) row[16*slot+:4] = 0;
    end
    return row;
  endfunction

  // One cycle of the selection pipeline.
  task step(bit valid, bit [255:0] row, int path_count, int conn);
    @(negedge vif.clk);
    cycle++;
    if (vif.out_valid) begin
      if (expected_slot_q.size() == 0) fail("selection out of nothing");
      else begin
        int slot = expected_slot_q.pop_front();
        bit [15:0] entropy = expected_entropy_q.pop_front();
        int start = expected_cycle_q.pop_front();
        if (cycle - start != 3) fail($sformatf("selection latency %0d", cycle - start));
        if (vif.out_slot != slot) fail($sformatf("slot %0d, expected %0d", vif.out_slot, slot));
        if (vif.out_entropy != entropy)
          fail($sformatf("entropy %h, expected %h", vif.out_entropy, entropy));
        slot_hits[vif.out_slot]++;
        selections++;
      end
    end else if (expected_cycle_q.size() != 0 && cycle - expected_cycle_q[0] >= 3) begin
      fail("selection missing");
      void'(expected_slot_q.pop_front());
      void'(expected_entropy_q.pop_front());
      void'(expected_cycle_q.pop_front());
    end
    vif.in_valid = valid;
    vif.in_row = row;
    vif.in_path_count = 5'(path_count);
    vif.in_conn = 13'(conn);
    if (valid) begin
      int slot = model.select(row, path_count, num_paths, mp_en);
      int used = mp_en ? ((path_count < num_paths) ? path_count : num_paths) : 1;
      bit any_scored;
      bit any_live;
      path_model::row_flags(row, used, any_scored, any_live);
      if (slot >= used) fail($sformatf("model chose unused slot %0d", slot));
      if (any_scored && (row[16*slot+:4] == 0 || row[16*slot+15]))
        fail($sformatf("model chose score-0 or probing slot %0d", slot));
      expected_slot_q.push_back(slot);
      expected_entropy_q.push_back(path_model::entropy(conn, slot, row[16*slot+4+:4]));
      expected_cycle_q.push_back(cycle);
    end
  endtask

  task reset();
    vif.rst = 1;
    vif.in_valid = 0;
    vif.update_valid = 0;
    repeat (3) @(negedge vif.clk);
    vif.rst = 0;
    model.lfsr = 16'hACE1;
    expected_slot_q.delete();
    expected_entropy_q.delete();
    expected_cycle_q.delete();
  endtask

  task drain();
    repeat (4) step(0, '0, 0, 0);
    if (expected_slot_q.size() != 0)
      fail($sformatf("%0d selections never came out", expected_slot_q.size()));
  endtask

  // one fixed row, many draws, frequencies against the scores
  task statistics(bit [255:0] row, int path_count, int draws);
    int used = mp_en ? ((path_count < num_paths) ? path_count : num_paths) : 1;
    int total = 0;
    bit any_scored;
    bit any_live;
    foreach (slot_hits[slot]) slot_hits[slot] = 0;
    path_model::row_flags(row, used, any_scored, any_live);
    for (int slot = 0; slot < used; slot++)
      total += path_model::weight_of(row, slot, used, any_scored, any_live);
    for (int draw = 0; draw < draws; draw++) step(1, row, path_count, draw % 8192);
    drain();
    for (int slot = 0; slot < 16; slot++) begin
      int  weight = path_model::weight_of(row, slot, used, any_scored, any_live);
      real expected = real'(weight) / real'(total);
      real observed = real'(slot_hits[slot]) / real'(draws);
      if (weight == 0 && slot_hits[slot] != 0)
        fail($sformatf("slot %0d of weight 0 chosen %0d times", slot, slot_hits[slot]));
      if (weight != 0 && slot_hits[slot] == 0)
        fail($sformatf("slot %0d of weight %0d never chosen", slot, weight));
      if (observed < expected - 0.01 || observed > expected + 0.01)
        fail($sformatf("slot %0d chosen %f of draws, weight share %f", slot, observed, expected));
    end
    $display("%s: %0d draws over %0d used slots, total weight %0d", name, draws, used, total);
  endtask

  task random_selections(int count);
    for (int index = 0; index < count; index++) begin
      int path_count = ($urandom_range(9) == 0) ? num_paths : 1 + $urandom_range(num_paths - 1);
      step($urandom_range(3) != 0, random_row(($urandom_range(4) == 0) ? 100 : 40), path_count,
           $urandom_range(8191));
    end
    drain();
  endtask

  task check_entropy(int conn);
    bit seen[bit [15:0]];
    for (int slot = 0; slot < 16; slot++) begin
      for (int epoch = 0; epoch < 16; epoch++) begin
        bit [15:0] expected = path_model::entropy(conn, slot, epoch);
        vif.entropy_conn  = 13'(conn);
        vif.entropy_slot  = 4'(slot);
        vif.entropy_epoch = 4'(epoch);
        #1;
        if (vif.entropy_value != expected)
          fail($sformatf(
               "entropy of %0d slot %0d epoch %0d is %h, expected %h",
               conn,
               slot,
               epoch,
               vif.entropy_value,
               expected
               ));
        if (seen.exists(vif.entropy_value))
          fail($sformatf("entropy %h repeats for connection %0d", vif.entropy_value, conn));
        seen[vif.entropy_value] = 1;
      end
    end
  endtask

  task check_updates(int count);
    repeat (count) begin
      bit recycled;
      bit [15:0] expected;
      int kind = ($urandom_range(9) == 0) ? $urandom_range(7) : $urandom_range(2);
      vif.update_valid = $urandom_range(9) != 0;
      // bits 11:9 of a stored slot are always 0
      vif.update_slot_in = $urandom & 16'hF1FF;
      vif.update_type = 3'(kind);
      vif.update_marked = $urandom_range(1);
      vif.update_probe_echo = $urandom_range(1);
      vif.update_last_live = $urandom_range(3) == 0;
      vif.ack_step = $urandom;
      vif.ecn_penalty = $urandom;
      vif.trim_penalty = $urandom;
      vif.bad_limit = $urandom;
      vif.score_init = $urandom;
      #1;
      if (vif.update_valid)
        expected = path_model::update(
            vif.update_slot_in,
            kind,
            vif.update_marked,
            vif.update_probe_echo,
            vif.update_last_live,
            vif.ack_step,
            vif.ecn_penalty,
            vif.trim_penalty,
            vif.bad_limit,
            vif.score_init,
            recycled
        );
      else begin
        expected = vif.update_slot_in;
        recycled = 0;
      end
      if (vif.update_slot_out != expected || vif.update_recycled != recycled)
        fail($sformatf(
             "update of %h type %0d marked %0b: %h %0b, expected %h %0b",
             vif.update_slot_in,
             kind,
             vif.update_marked,
             vif.update_slot_out,
             vif.update_recycled,
             expected,
             recycled
             ));
    end
  endtask

  // bad events at the default limit recycle on the third
  task check_recycle_sequence(bit [15:0] slot, bit last_live);
    for (int event_index = 1; event_index <= 3; event_index++) begin
      vif.update_valid = 1;
      vif.update_slot_in = slot;
      vif.update_type = 3'd2;
      vif.update_marked = 0;
      vif.update_probe_echo = 0;
      vif.update_last_live = last_live;
      vif.ack_step = 1;
      vif.ecn_penalty = 2;
      vif.trim_penalty = 4;
      vif.bad_limit = 3;
      vif.score_init = 8;
      #1;
      if (vif.update_recycled != (event_index == 3 && !last_live))
        fail($sformatf("trim %0d recycled %0b", event_index, vif.update_recycled));
      slot = vif.update_slot_out;
    end
    // the last live slot keeps its epoch with its penalties
    if (last_live) begin
      if (slot != 16'h3000)
        fail($sformatf("last live slot after three trims %h, expected 3000", slot));
      vif.update_valid = 0;
      return;
    end
    // the new epoch waits for its probe at score 0
    if (slot != 16'h8010) fail($sformatf("slot after recycle %h, expected 8010", slot));
    vif.update_slot_in = slot;
    vif.update_type = 3'd0;
    #1;
    if (vif.update_slot_out != 16'h8010)
      fail($sformatf(
           "slot after an ACK without the probe's echo %h, expected 8010", vif.update_slot_out));
    vif.update_probe_echo = 1;
    #1;
    if (vif.update_slot_out != 16'h0018)
      fail($sformatf("slot after its probe acknowledgement %h, expected 0018", vif.update_slot_out
           ));
    vif.update_valid = 0;
  endtask

  // A checked slot's probe acknowledgement keeps a score above SCORE_INIT
  // and ends probing even when marked.
  task check_probe_answers();
    bit [15:0] cases[4][2] = '{
        '{16'hA05C, 16'h005C},
        '{16'hA153, 16'h0158},
        '{16'hA05C, 16'h205A},
        '{16'hA051, 16'h2050}
    };
    foreach (cases[index]) begin
      vif.update_valid = 1;
      vif.update_slot_in = cases[index][0];
      vif.update_type = 3'd0;
      vif.update_marked = index >= 2;
      vif.update_probe_echo = 1;
      vif.update_last_live = 0;
      vif.ack_step = 1;
      vif.ecn_penalty = 2;
      vif.trim_penalty = 4;
      vif.bad_limit = 3;
      vif.score_init = 8;
      #1;
      if (vif.update_slot_out != cases[index][1] || vif.update_recycled)
        fail($sformatf(
             "probe answer %0d on %h gave %h, expected %h",
             index,
             cases[index][0],
             vif.update_slot_out,
             cases[index][1]
             ));
      vif.update_probe_echo = 0;
      #1;
      if (vif.update_slot_out[15] != 1'b1)
        fail($sformatf("answer without the probe's echo on %h ended probing", cases[index][0]));
    end
    vif.update_valid = 0;
  endtask
endclass

module tb_path_sel;
  localparam int NUM_DUTS = 3;
  localparam int PATHS[NUM_DUTS] = '{16, 8, 1};
  localparam int MP[NUM_DUTS] = '{1, 1, 0};

  logic clk = 1'b0;
  always #5 clk = !clk;

  path_bus bus[NUM_DUTS] (.clk(clk));

  for (genvar index = 0; index < NUM_DUTS; index++) begin : g_dut
    localparam int NUM_PATHS = PATHS[index];
    lcc_path_sel #(
        .NUM_PATHS(NUM_PATHS),
        .MP_EN    (MP[index])
    ) u_dut (
        .clk              (clk),
        .rst              (bus[index].rst),
        .in_valid         (bus[index].in_valid),
        .in_row           (bus[index].in_row[NUM_PATHS*16-1:0]),
        .in_path_count    (bus[index].in_path_count),
        .in_conn          (bus[index].in_conn),
        .out_valid        (bus[index].out_valid),
        .out_slot         (bus[index].out_slot),
        .out_entropy      (bus[index].out_entropy),
        .update_valid     (bus[index].update_valid),
        .update_slot_in   (bus[index].update_slot_in),
        .update_type      (bus[index].update_type),
        .update_marked    (bus[index].update_marked),
        .update_probe_echo(bus[index].update_probe_echo),
        .update_last_live (bus[index].update_last_live),
        .ack_step         (bus[index].ack_step),
        .ecn_penalty      (bus[index].ecn_penalty),
        .trim_penalty     (bus[index].trim_penalty),
        .bad_limit        (bus[index].bad_limit),
        .score_init       (bus[index].score_init),
        .update_slot_out  (bus[index].update_slot_out),
        .update_recycled  (bus[index].update_recycled),
        .entropy_conn     (bus[index].entropy_conn),
        .entropy_slot     (bus[index].entropy_slot),
        .entropy_epoch    (bus[index].entropy_epoch),
        .entropy_value    (bus[index].entropy_value)
    );
  end

  initial begin
    path_test tests[NUM_DUTS];
    int errors;
    bit [255:0] row;
    tests[0] = new(bus[0], 16, 1, "16 paths");
    tests[1] = new(bus[1], 8, 1, "8 paths");
    tests[2] = new(bus[2], 1, 0, "single path");
    fork
      tests[0].reset();
      tests[1].reset();
      tests[2].reset();
    join

    // scores 0 to 15 over sixteen slots, with gaps
    for (int slot = 0; slot < 16; slot++) row[16*slot+:16] = {12'(slot * 97), 4'((slot * 7) % 16)};
    row[16*3+:4] = 0;
    row[16*9+:4] = 0;
    tests[0].statistics(row, 16, 65535);
    tests[0].statistics(row, 11, 30000);
    tests[1].statistics(row, 8, 30000);
    // every used score 0: uniform over the used slots
    for (int slot = 0; slot < 16; slot++) row[16*slot+:4] = 0;
    tests[0].statistics(row, 5, 30000);
    tests[1].statistics(row, 8, 30000);
    tests[2].statistics(row, 1, 2000);

    fork
      tests[0].random_selections(40000);
      tests[1].random_selections(40000);
      tests[2].random_selections(10000);
    join

    foreach (tests[index]) begin
      tests[index].check_updates(100000);
      tests[index].check_recycle_sequence(16'h0008, 0);
      tests[index].check_recycle_sequence(16'h8008, 0);
      tests[index].check_recycle_sequence(16'h0008, 1);
      tests[index].check_probe_answers();
    end
    for (int sample = 0; sample < 48; sample ++) begin
      tests[0].check_entropy(
          (sample < 8) ? sample * 1171 % 8192 : (sample < 12) ? 8191 - sample : $urandom_range(8191
          ));
    end

    errors = 0;
    foreach (tests[index]) begin
      $display("%s: %0d selections, %0d errors", tests[index].name, tests[index].selections,
               tests[index].errors);
      errors += tests[index].errors;
    end
    if (errors == 0 && tests[0].selections > 150000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
