import lcc_fbmath_ref_pkg::*;

interface ecn_est_bus;
  logic        clk;
  logic [ 2:0] fb_type;
  logic [ 7:0] acked_packets;
  logic [ 7:0] ecn_count;
  logic        ecn_sample_valid;
  logic [15:0] ecn_sample;
  logic        marked;
  logic        average_valid;
  logic [15:0] average_sample;
  logic [15:0] fraction_in;
  logic [ 2:0] ecn_shift;
  logic [15:0] fraction_out;
endinterface

class ecn_est_test extends unit_test;
  virtual ecn_est_bus vif;

  function new(virtual ecn_est_bus vif);
    this.vif = vif;
  endfunction

  // Both steps register their operands, so each is driven and clocked once
  // before its outputs are read.
  task tick();
    vif.clk = 1'b1;
    #1;
    vif.clk = 1'b0;
    #1;
  endtask

  task check_sample(longint fb_type, longint p, longint ecn_count, string label);
    ecn_sample_t expect_value = ecn_sample(fb_type, p, ecn_count);
    vif.fb_type = fb_type[2:0];
    vif.acked_packets = p[7:0];
    vif.ecn_count = ecn_count[7:0];
    tick();
    checked++;
    if (expect_value.sample > 65535)
      fail($sformatf("%s: reference sample %0d above 65535", label, expect_value.sample));
    if (vif.ecn_sample_valid !== expect_value.sample_valid ||
        vif.marked !== expect_value.marked ||
        (expect_value.sample_valid && vif.ecn_sample !== expect_value.sample[15:0]))
      fail($sformatf(
           "%s: type %0d p %0d count %0d gives valid %b sample %0d marked %b, expected %b %0d %b",
           label,
           fb_type,
           p,
           ecn_count,
           vif.ecn_sample_valid,
           vif.ecn_sample,
           vif.marked,
           expect_value.sample_valid,
           expect_value.sample,
           expect_value.marked
           ));
    if (!expect_value.sample_valid) tally("no sample");
    else if (expect_value.sample == 0) tally("unmarked");
    else if (ecn_count >= p) tally("all marked");
    else tally("part marked");
  endtask

  task check_average(bit valid, longint s, longint fraction, longint shift, string label);
    longint expect_fraction = valid ? ecn_average(fraction, s, shift) : fraction;
    vif.average_valid = valid;
    vif.average_sample = s[15:0];
    vif.fraction_in = fraction[15:0];
    vif.ecn_shift = shift[2:0];
    tick();
    checked++;
    if (expect_fraction > 65535)
      fail($sformatf("%s: reference fraction %0d above 65535", label, expect_fraction));
    if (vif.fraction_out !== expect_fraction[15:0])
      fail($sformatf(
           "%s: valid %b s %0d fraction %0d shift %0d gives %0d, expected %0d",
           label,
           valid,
           s,
           fraction,
           shift,
           vif.fraction_out,
           expect_fraction
           ));
    if (valid) tally("average");
  endtask

  task run_directed();
    // every p against the table, with no marks, some and all
    for (longint p = 0; p < 256; p++) begin
      check_sample(TYPE_ACK, p, 0, "table, no marks");
      check_sample(TYPE_ACK, p, p, "table, all marked");
      check_sample(TYPE_ACK, p, p / 2, "table, half marked");
      check_sample(TYPE_ECN, p, 0, "table, echo without count");
      check_sample(TYPE_ACK, p, 255, "table, count 255");
    end
    check_sample(TYPE_ACK, 0, 5, "p zero");
    check_sample(TYPE_ECN, 0, 0, "echo with p zero");
    check_sample(TYPE_ECN, 0, 9, "echo with p zero and a count");
    check_sample(TYPE_ACK, 3, 200, "e above p");
    check_sample(TYPE_ECN, 1, 0, "echo, one packet, count zero");
    check_sample(TYPE_NACK, 10, 10, "nack");
    for (longint t = 3; t < 8; t++) check_sample(t, 10, 10, "reserved type");
    check_average(1, 65535, 65535, 1, "full stays full");
    check_average(1, 0, 65535, 7, "decay");
    check_average(1, 65535, 0, 4, "rise");
    check_average(1, 65535, 0, 0, "shift zero");
    check_average(0, 65535, 1234, 4, "no sample");
  endtask

  task run_random(int count);
    for (int n = 0; n < count; n++) begin
      longint fb_type = pick(9) < 8 ? pick(2) : pick(7);
      longint p = pick(3) == 0 ? pick(4) : pick(255);
      longint ecn_count = pick(3) == 0 ? pick(255) : pick(int'(p));
      check_sample(fb_type, p, ecn_count, "random sample");
    end
    for (int n = 0; n < count; n++) begin
      check_average(pick(7) != 0, pick(65535), pick(65535), pick(7), "random average");
    end
  endtask

  task run();
    string expected_outcomes[$] = '{
        "no sample",
        "unmarked",
        "all marked",
        "part marked",
        "average"
    };
    run_directed();
    run_random(200000);
    finish($sformatf("ecn_est: %0d vectors, %0d errors", checked, errors), expected_outcomes);
  endtask
endclass

module tb_ecn_est;
  ecn_est_bus bus ();

  lcc_ecn_est u_dut (
      .clk             (bus.clk),
      .fb_type         (bus.fb_type),
      .acked_packets   (bus.acked_packets),
      .ecn_count       (bus.ecn_count),
      .ecn_sample_valid(bus.ecn_sample_valid),
      .ecn_sample      (bus.ecn_sample),
      .marked          (bus.marked),
      .average_valid   (bus.average_valid),
      .average_sample  (bus.average_sample),
      .fraction_in     (bus.fraction_in),
      .ecn_shift       (bus.ecn_shift),
      .fraction_out    (bus.fraction_out)
  );

  // fault for showing that the bound checker fires
  initial begin
    if ($test$plusargs("inject_fault")) begin
      force u_dut.marked = 1'b0;
    end
  end

  initial begin
    ecn_est_test test;
    bus.clk = 1'b0;
    test = new(bus);
    test.run();
    $finish;
  end
endmodule
