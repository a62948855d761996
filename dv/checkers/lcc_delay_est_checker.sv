module lcc_delay_est_checker (
    input wire        sample_valid,
    input wire [19:0] sample,
    input wire [19:0] min_rtt_in,
    input wire [15:0] min_start_in,
    input wire        floor_reject,
    input wire        sample_pass,
    input wire [19:0] min_rtt_out,
    input wire [15:0] min_start_out,
    input wire        outlier_valid,
    input wire        outlier,
    input wire        srtt_sample_valid,
    input wire        srtt_valid,
    input wire [19:0] srtt_sample,
    input wire [23:0] srtt_in,
    input wire [23:0] srtt_out
);

  wire [23:0] sample_scaled = {srtt_sample, 4'd0};
  wire [23:0] blend_low = srtt_in < sample_scaled ? srtt_in : sample_scaled;
  wire [23:0] blend_high = srtt_in < sample_scaled ? sample_scaled : srtt_in;

  always_comb begin
    floor_outcome :
    assert final (!(floor_reject && sample_pass) && (floor_reject || sample_pass) == sample_valid)
    else $error("delay_est: sample neither passed nor rejected once");
    passed_sample_bounds_minimum :
    assert final (!sample_pass || (min_rtt_out != 0 && min_rtt_out <= sample))
    else $error("delay_est: minimum %0d after sample %0d", min_rtt_out, sample);
    minimum_kept_without_sample :
    assert final (sample_pass || (min_rtt_out == min_rtt_in && min_start_out == min_start_in))
    else $error("delay_est: minimum changed without a passing sample");
    outlier_outcome :
    assert final (!(outlier && srtt_sample_valid) && (outlier || srtt_sample_valid) == outlier_valid)
    else $error("delay_est: sample neither outlier nor kept once");
    srtt_kept_without_sample :
    assert final (srtt_valid || srtt_out == srtt_in)
    else $error("delay_est: srtt changed without a sample");
    srtt_between_old_and_sample :
    assert final (!srtt_valid || srtt_in == 0 || (srtt_out >= blend_low && srtt_out <= blend_high))
    else $error("delay_est: srtt %0d outside %0d to %0d", srtt_out, blend_low, blend_high);
  end

endmodule

bind lcc_delay_est lcc_delay_est_checker u_lcc_delay_est_checker (
    .sample_valid     (sample_valid),
    .sample           (sample),
    .min_rtt_in       (min_rtt_in),
    .min_start_in     (min_start_in),
    .floor_reject     (floor_reject),
    .sample_pass      (sample_pass),
    .min_rtt_out      (min_rtt_out),
    .min_start_out    (min_start_out),
    .outlier_valid    (outlier_valid),
    .outlier          (outlier),
    .srtt_sample_valid(srtt_sample_valid),
    .srtt_valid       (srtt_valid),
    .srtt_sample      (srtt_sample),
    .srtt_in          (srtt_in),
    .srtt_out         (srtt_out)
);
