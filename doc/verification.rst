Lermano-CC verification plan
============================

The top-level environment drives ``lcc_top`` through its ports alone and
checks every answer against a transaction-level reference model written from
the interface specification. This document lists the environment, the checks
that run in every test and the directed tests, with the feature or corner
case each one covers.

Environment
-----------

The harness ``tb_top`` generates a 2.2 ns clock, drives ``time_ns`` and binds
the stream and AXI4-Lite protocol checkers to the four ports. Stimulus
changes at the falling edge. Every handshake is taken 0.1 ns before the
rising edge, when ready and valid have settled, and the environment keeps
the engine time ``E`` itself from the values it drove.

==================  ==========================================================
Class               Role
==================  ==========================================================
lcc_env             drivers and monitor in one cycle loop, AXI4-Lite helpers,
                    connection commands, profile apply, counter reads,
                    watchdog
lcc_ref_model       integer recipes of the specification: bounds, reciprocal
                    and pace, delay and ECN estimators, control law, path
                    score update, entropy, LFSR step
lcc_scoreboard      per-connection candidate states, expected answers,
                    counter ranges, READ comparison
lcc_base_test       reset, sweep, body, drain and end-of-test checks, with
                    one hook per request, feedback, output record, store
                    probe pulse and cycle
==================  ==========================================================

Requests and feedback records wait in queues in the environment and are
presented with a random gap. The grant output is always ready, randomly
ready, or held low. A test selects itself with ``+TEST=<name>`` and the seed
with ``+SEED=<n>``. Every simulation starts from a random initial state
(``+verilator+rand+reset+2``) with assertions enabled.

Ordering freedom in the model
-----------------------------

The specification lets some operations of one connection reach the store in
either order. The scoreboard keeps every state that an allowed order can
produce and removes those that an output record or a READ contradicts.

- A feedback event that arrives while a release of its connection may be in
  flight produces two candidates, one with the event applied and one with
  the event held until after that release. The held event is applied when
  the next grant or WINDOW reject of the connection is seen, or once the
  output path can no longer hold such a release.
- A request that reaches a connection while a command on it is running, or
  within 16 cycles of a close, may be rejected INACTIVE or CLOSED or be
  queued, and either answer is accepted.
- A request that meets a full queue while releases of the connection may be
  in flight may be rejected PENDING or queued.
- An operation near a profile apply is tried with both profiles.
- A feedback event within 16 cycles of a command or an apply on its
  connection stops bit-exact checking of that connection for the rest of
  the test, and the feedback counters it could touch get a wider range. The
  affected connection is reported in the log.

Release times are checked against the model's next_release. A grant's
release equals next_release, or equals ``T + 64`` for a decision time ``T``
between the request's arrival and the grant's handshake. The model then
advances next_release bit-exactly with the connection's pace.

Checks in every test
--------------------

==========================================  ==================================
Check                                       Where
==========================================  ==================================
every request answered exactly once         scoreboard, end of test
grants, WINDOW and CLOSED in request order  scoreboard, each record
with the request's length
immediate rejects with an allowed reason    scoreboard, each record
no grant above cwnd_eff at its decision     scoreboard, each grant
release time against next_release and the   scoreboard, each grant
decision window
entropy from a used slot with a score and   scoreboard, each grant
its epoch
zero release and reason byte in rejects     scoreboard, each reject
no probe and no kind 3                      scoreboard, each record
model cwnd, pace and srtt inside the        scoreboard, each feedback event
profile's bounds
READ record equal to the model              ``check_connection``
all 23 error counters within the model's    end of test
range
stream and AXI4-Lite handshake rules        bound checkers, every cycle
no record moved for the watchdog period     environment, every cycle
while requests are unanswered
==========================================  ==================================

Directed tests
--------------

Each test is registered as ``top_<name>`` in the default build (NUM_CONN
1024, NUM_PATHS 8, NUM_REQ 1024, MP_EN 1, TRIM_EN 1) unless another build is
named.

======================  =====================================================
Test                    Feature or corner case
======================  =====================================================
reset_values            ID, CONFIG, STATUS, LEAD, RTT_HORIZON, staging and
                        active profiles and counters after reset, field masks,
                        byte strobes, read-only writes, SLVERR on unlisted
                        addresses
open_close_read         OPEN, CLOSE and READ results, refusals (open twice,
                        out of range, close closed, command while busy)
reject_intake           RANGE, LENGTH (0, 9217, 16383), INACTIVE, CLASS,
                        OVERSIZE after a lowered CWND_MIN
reject_pending          PENDING on a parked connection, drain by feedback
reject_window           parked head longer than a lowered window, rejected
                        WINDOW when inflight reaches 0, no hang
reject_closed           CLOSED in request order, INACTIVE after the close
fb_validation           checks 1, 2, 4 to 9: range, reserved types, future
                        timestamp, timestamp at and past the horizon,
                        inactive, stale generation after close and reopen,
                        path outside the class set, acked above inflight with
                        the RTT sample still taken
fb_timestamp_wrap       echo before E32 wraps, event after: valid sample
time_forward_step       a request after a forward step of 2^32 ns is granted
rtt_floor               zero and sub-floor samples counted, minimum and srtt
                        unchanged
rtt_outlier             outlier counted, srtt and minimum unchanged
ecn_decrease            ECN marks below the delay target shrink the window,
                        at most one decrease per srtt
additive_increase       one AI_STEP per window of acknowledged bytes
pace_spacing            grant spacing equal to ``(length * pace) >> 16``
parked_wake             parked connection woken by feedback
back_to_back            back-to-back ENQ and REL on one connection
fb_grant_same_cycle     feedback and grant of one connection in one cycle
close_reopen_stale      close with a scheduled node, reopen without delay on
                        the other node, STALE_NODE when the old node is due
profile_swap            apply that lowers the window of open connections
long_backpressure       output held low across a 300 us time step, records
                        intact, release field low bits
reset_traffic           command refused during the sweep, first request and
                        feedback accepted in the first ready cycle, ready
                        within two cycles of init_done, reset mid-traffic
trim_recycle            NACK penalties recycle a slot to the next epoch and
                        the grant entropy follows it
reciprocal_bound        reciprocal recipe within 2^-12 of 1/c for every c
trim_disabled           NACK dropped by check 3 (build TRIM_EN = 0)
mp_disabled_*           fb_validation and trim_recycle with MP_EN = 0 and one
                        path
full_size_*             open_close_read at NUM_CONN 8192, NUM_PATHS 16,
                        NUM_REQ 4096
======================  =====================================================

Not covered
-----------

The model does not predict the slot chosen by the selection LFSR. It checks
only that the slot is used and has a score. The order of feedback and a
command or an apply on the same connection is not specified, so those
connections leave bit-exact checking, as described above. The
``fb_window_valid`` probe is passed to the hooks and is not checked here.
