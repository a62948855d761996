module lcc_fb_validate_checker (
    input wire        drop_range,
    input wire        drop_type,
    input wire        drop_trim,
    input wire        event_drop,
    input wire        ts_future,
    input wire        ts_old,
    input wire        sample_valid,
    input wire [19:0] sample,
    input wire [19:0] rtt_horizon,
    input wire        event_valid,
    input wire        drop_inactive,
    input wire        drop_generation,
    input wire        drop_path,
    input wire        state_drop
);

  always_comb begin
    one_event_drop :
    assert final ($onehot0({drop_range, drop_type, drop_trim}))
    else $error("fb_validate: more than one event drop");
    event_drop_is_any :
    assert final (event_drop == (drop_range || drop_type || drop_trim))
    else $error("fb_validate: event_drop differs from its causes");
    one_sample_outcome :
    assert final ($onehot0({ts_future, ts_old, sample_valid}))
    else $error("fb_validate: sample both kept and dropped");
    no_sample_when_dropped :
    assert final (!(event_drop && (ts_future || ts_old || sample_valid)))
    else $error("fb_validate: sample outcome for a dropped event");
    sample_below_horizon :
    assert final (!sample_valid || sample < rtt_horizon)
    else $error("fb_validate: sample %0d not below horizon %0d", sample, rtt_horizon);
    one_state_drop :
    assert final ($onehot0({drop_inactive, drop_generation, drop_path}))
    else $error("fb_validate: more than one record drop");
    state_drop_is_any :
    assert final (state_drop == (drop_inactive || drop_generation || drop_path))
    else $error("fb_validate: state_drop differs from its causes");
    no_state_drop_without_event :
    assert final (event_valid || !state_drop)
    else $error("fb_validate: record drop without an event");
  end

endmodule

bind lcc_fb_validate lcc_fb_validate_checker u_lcc_fb_validate_checker (
    .drop_range     (drop_range),
    .drop_type      (drop_type),
    .drop_trim      (drop_trim),
    .event_drop     (event_drop),
    .ts_future      (ts_future),
    .ts_old         (ts_old),
    .sample_valid   (sample_valid),
    .sample         (sample),
    .rtt_horizon    (rtt_horizon),
    .event_valid    (event_valid),
    .drop_inactive  (drop_inactive),
    .drop_generation(drop_generation),
    .drop_path      (drop_path),
    .state_drop     (state_drop)
);
