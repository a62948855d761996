import lcc_fbmath_ref_pkg::*;

interface delay_est_bus;
  logic        sample_valid;
  logic [19:0] sample;
  logic [19:0] rtt_floor;
  logic [15:0] now_window;
  logic [15:0] min_window;
  logic [19:0] min_rtt_in;
  logic [15:0] min_start_in;
  logic        floor_reject;
  logic        sample_pass;
  logic [19:0] min_rtt_out;
  logic [15:0] min_start_out;
  logic        outlier_valid;
  logic [19:0] outlier_sample;
  logic [19:0] outlier_min;
  logic [ 3:0] outlier_mult;
  logic        outlier;
  logic        srtt_sample_valid;
  logic        srtt_valid;
  logic [19:0] srtt_sample;
  logic [23:0] srtt_in;
  logic [ 2:0] srtt_shift;
  logic [23:0] srtt_out;
endinterface

class delay_est_test extends unit_test;
  virtual delay_est_bus vif;

  function new(virtual delay_est_bus vif);
    this.vif = vif;
  endfunction

  task check_min(bit valid, longint r, longint rtt_floor, longint w, longint min_window,
                 longint min_rtt, longint min_start, string label);
    min_step_t expect_value = min_step(valid, r, rtt_floor, w, min_window, min_rtt, min_start);
    vif.sample_valid = valid;
    vif.sample = r[19:0];
    vif.rtt_floor = rtt_floor[19:0];
    vif.now_window = w[15:0];
    vif.min_window = min_window[15:0];
    vif.min_rtt_in = min_rtt[19:0];
    vif.min_start_in = min_start[15:0];
    #1;
    checked++;
    if (vif.floor_reject !== expect_value.floor_reject ||
        vif.sample_pass !== expect_value.sample_pass ||
        vif.min_rtt_out !== expect_value.min_rtt[19:0] ||
        vif.min_start_out !== expect_value.min_start[15:0])
      fail($sformatf(
           "%s: valid %b r %0d floor %0d w %h window %h min %0d start %h gives reject %b pass %b min %0d start %h, expected %b %b %0d %h",
           label,
           valid,
           r,
           rtt_floor,
           w,
           min_window,
           min_rtt,
           min_start,
           vif.floor_reject,
           vif.sample_pass,
           vif.min_rtt_out,
           vif.min_start_out,
           expect_value.floor_reject,
           expect_value.sample_pass,
           expect_value.min_rtt,
           expect_value.min_start
           ));
    if (expect_value.floor_reject) tally("floor");
    else if (expect_value.sample_pass && expect_value.min_start != min_start) tally("expired");
    else if (expect_value.sample_pass && expect_value.min_rtt != min_rtt) tally("new minimum");
    else if (expect_value.sample_pass) tally("minimum kept");
  endtask

  task check_outlier(bit valid, longint r, longint min_rtt, longint mult, string label);
    bit expect_outlier = valid && is_outlier(r, mult, min_rtt);
    vif.outlier_valid = valid;
    vif.outlier_sample = r[19:0];
    vif.outlier_min = min_rtt[19:0];
    vif.outlier_mult = mult[3:0];
    #1;
    checked++;
    if (vif.outlier !== expect_outlier || vif.srtt_sample_valid !== (valid && !expect_outlier))
      fail($sformatf(
           "%s: valid %b r %0d min %0d mult %0d gives outlier %b srtt sample %b, expected %b",
           label,
           valid,
           r,
           min_rtt,
           mult,
           vif.outlier,
           vif.srtt_sample_valid,
           expect_outlier
           ));
    if (expect_outlier) tally("outlier");
    else if (valid) tally("inlier");
  endtask

  task check_srtt(bit valid, longint r, longint srtt, longint shift, string label);
    longint expect_srtt = valid ? srtt_update(srtt, r, shift) : srtt;
    vif.srtt_valid = valid;
    vif.srtt_sample = r[19:0];
    vif.srtt_in = srtt[23:0];
    vif.srtt_shift = shift[2:0];
    #1;
    checked++;
    if (expect_srtt >= (64'd1 << 24))
      fail($sformatf("%s: reference srtt %0d overflows", label, expect_srtt));
    if (vif.srtt_out !== expect_srtt[23:0])
      fail($sformatf(
           "%s: valid %b r %0d srtt %0d shift %0d gives %0d, expected %0d",
           label,
           valid,
           r,
           srtt,
           shift,
           vif.srtt_out,
           expect_srtt
           ));
    if (valid && srtt == 0) tally("first srtt");
    else if (valid) tally("srtt blend");
  endtask

  task run_directed();
    // floor
    check_min(1, 999, 1000, 5, 100, 0, 0, "below floor");
    check_min(1, 1000, 1000, 5, 100, 0, 0, "at floor");
    check_min(1, 0, 0, 5, 100, 0, 0, "zero sample zero floor");
    check_min(1, 0, 1000, 5, 100, 0, 0, "zero sample");
    check_min(1, 1, 0, 5, 100, 0, 0, "one with zero floor");
    check_min(0, 5, 1000, 5, 100, 300, 2, "no sample");
    // window expiry, also across the 16-bit wrap
    check_min(1, 5000, 1000, 105, 100, 3000, 5, "age equal to window");
    check_min(1, 5000, 1000, 104, 100, 3000, 5, "age below window");
    check_min(1, 2000, 1000, 104, 100, 3000, 5, "new minimum in window");
    check_min(1, 5000, 1000, 'h0010, 'h0020, 3000, 'hfff0, "wrapped age equal to window");
    check_min(1, 5000, 1000, 'h0010, 'h0021, 3000, 'hfff0, "wrapped age below window");
    check_min(1, 5000, 1000, 'h7fff, 'hffff, 3000, 'h8000, "largest wrapped age");
    check_min(1, 5000, 1000, 'h8000, 'hffff, 3000, 'h8000, "age zero, largest window");
    check_min(1, 5000, 1000, 'h8000, 0, 3000, 'h8000, "zero window");
    check_min(1, 5000, 1000, 'h8000, 'hffff, 0, 'h8000, "no minimum yet");
    // outlier at exactly OUTLIER times the minimum
    check_outlier(1, 8000, 1000, 8, "at outlier bound");
    check_outlier(1, 8001, 1000, 8, "above outlier bound");
    check_outlier(1, 7999, 1000, 8, "below outlier bound");
    check_outlier(1, (1 << 20) - 1, (1 << 20) - 1, 15, "largest minimum");
    check_outlier(1, (1 << 20) - 1, 1, 15, "smallest minimum");
    check_outlier(1, 1, 1, 0, "zero multiple");
    check_outlier(0, 9000, 1000, 8, "no sample");
    // srtt
    check_srtt(1, 1000, 0, 3, "first sample loads srtt");
    check_srtt(1, (1 << 20) - 1, 0, 3, "first sample largest");
    check_srtt(1, (1 << 20) - 1, (1 << 24) - 1, 1, "largest blend");
    check_srtt(1, 0, (1 << 24) - 1, 7, "zero sample blend");
    check_srtt(1, 1234, 16000, 0, "shift zero");
    check_srtt(0, 1234, 16000, 3, "no sample");
  endtask

  task run_random(int count);
    for (int n = 0; n < count; n++) begin
      longint w = pick(65535);
      longint min_window = pick(3) == 0 ? 9766 : spread(16);
      longint min_start;
      longint min_rtt = pick(7) == 0 ? 0 : spread(20);
      longint r = pick(3) == 0 ? min_rtt + jitter(2) : spread(20);
      longint rtt_floor = pick(3) == 0 ? 1000 : spread(20);
      case (pick(
          2
      ))
        0: min_start = (w - min_window + jitter(2) + 2 * TWO16) % TWO16;
        1: min_start = (w - spread(16) + TWO16) % TWO16;
        default: min_start = pick(65535);
      endcase
      check_min(pick(7) != 0, (r + (1 << 20)) % (1 << 20), rtt_floor, w, min_window, min_rtt,
                min_start, "random min");
    end
    for (int n = 0; n < count; n++) begin
      longint min_rtt = spread(20);
      longint mult = pick(15);
      longint r = coin() ? mult * min_rtt + jitter(2) : spread(20);
      if (r < 0) r = 0;
      if (r >= (1 << 20)) r = (1 << 20) - 1;
      check_outlier(pick(7) != 0, r, min_rtt, mult, "random outlier");
    end
    for (int n = 0; n < count; n++) begin
      check_srtt(pick(7) != 0, spread(20), pick(7) == 0 ? 0 : spread(24), pick(7), "random srtt");
    end
  endtask

  task run();
    string expected_outcomes[$] = '{
        "floor",
        "expired",
        "new minimum",
        "minimum kept",
        "outlier",
        "inlier",
        "first srtt",
        "srtt blend"
    };
    run_directed();
    run_random(200000);
    finish($sformatf("delay_est: %0d vectors, %0d errors", checked, errors), expected_outcomes);
  endtask
endclass

module tb_delay_est;
  delay_est_bus bus ();

  lcc_delay_est u_dut (
      .sample_valid     (bus.sample_valid),
      .sample           (bus.sample),
      .rtt_floor        (bus.rtt_floor),
      .now_window       (bus.now_window),
      .min_window       (bus.min_window),
      .min_rtt_in       (bus.min_rtt_in),
      .min_start_in     (bus.min_start_in),
      .floor_reject     (bus.floor_reject),
      .sample_pass      (bus.sample_pass),
      .min_rtt_out      (bus.min_rtt_out),
      .min_start_out    (bus.min_start_out),
      .outlier_valid    (bus.outlier_valid),
      .outlier_sample   (bus.outlier_sample),
      .outlier_min      (bus.outlier_min),
      .outlier_mult     (bus.outlier_mult),
      .outlier          (bus.outlier),
      .srtt_sample_valid(bus.srtt_sample_valid),
      .srtt_valid       (bus.srtt_valid),
      .srtt_sample      (bus.srtt_sample),
      .srtt_in          (bus.srtt_in),
      .srtt_shift       (bus.srtt_shift),
      .srtt_out         (bus.srtt_out)
  );

  // fault for showing that the bound checker fires
  initial begin
    if ($test$plusargs("inject_fault")) begin
      force u_dut.srtt_out = 24'd0;
    end
  end

  initial begin
    delay_est_test test;
    test = new(bus);
    test.run();
    $finish;
  end
endmodule
