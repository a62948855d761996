module lcc_ecn_est_checker (
    input wire        ecn_sample_valid,
    input wire [15:0] ecn_sample,
    input wire        marked,
    input wire        average_valid,
    input wire [15:0] average_sample,
    input wire [15:0] fraction_in,
    input wire [15:0] fraction_out
);

  wire [15:0] blend_low = fraction_in < average_sample ? fraction_in : average_sample;
  wire [15:0] blend_high = fraction_in < average_sample ? average_sample : fraction_in;

  always_comb begin
    sample_nonzero_when_marked :
    assert final (!ecn_sample_valid || (ecn_sample != 0) == marked)
    else $error("ecn_est: sample %0d with marked %b", ecn_sample, marked);
    fraction_kept_without_sample :
    assert final (average_valid || fraction_out == fraction_in)
    else $error("ecn_est: fraction changed without a sample");
    fraction_between_old_and_sample :
    assert final (!average_valid || (fraction_out >= blend_low && fraction_out <= blend_high))
    else $error("ecn_est: fraction %0d outside %0d to %0d", fraction_out, blend_low, blend_high);
  end

endmodule

bind lcc_ecn_est lcc_ecn_est_checker u_lcc_ecn_est_checker (
    .ecn_sample_valid(ecn_sample_valid),
    .ecn_sample      (ecn_sample),
    .marked          (marked),
    .average_valid   (average_valid_reg),
    .average_sample  (average_sample_reg),
    .fraction_in     (fraction_reg),
    .fraction_out    (fraction_out)
);
