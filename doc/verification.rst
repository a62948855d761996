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
presented with a random gap. The grant output is always ready, randomly ready,
held low, low in one cycle of every few, or ready only in the cycles that take
a feedback record. A test selects itself with ``+TEST=<name>`` and the seed
with ``+SEED=<n>``. Every simulation starts from a random initial state
(``+verilator+rand+reset+2``) with assertions enabled. The environment stops a
run with ``$fatal`` once it and the scoreboard have reported 200 errors, since
a scoreboard that has lost the design can repeat an error every cycle while
the test waits out its own limits.

Ordering freedom in the model
-----------------------------

The specification lets some operations of one connection reach the store in
either order. The scoreboard keeps every state that an allowed order can
produce and removes those that an output record or a READ contradicts.

- A feedback event that arrives while a release of its connection may be in
  flight produces two candidates, one with the event applied and one with
  the event held until after that release. At each grant or WINDOW reject
  of the connection the held event is tried both applied after that record
  and still held, since several releases can issue before it is applied. It
  is applied for good once the output path can no longer hold such a
  release.
- Each connection keeps a history of its last 20 cycles of operations, with
  the candidate states before each feedback event. Feedback that precedes a
  command's write is applied before the command. Feedback from the write
  until the environment sees the command done in CMD_STATUS, or within 16
  cycles after the write, is applied both to the states with the command
  and to the states without it, which then take the command.
- A READ is compared with the current states and with the states before
  each feedback event between its write and its completion.
- A command's write is made in the cycle after the later of its AXI4-Lite
  address and data handshakes, and its windows count from that cycle. A
  request whose handshake precedes the write by more than 16 cycles is
  decided on the states before the command, however long its arrival
  operation waits. A request within 16 cycles of an OPEN or CLOSE write may
  be rejected INACTIVE or be queued, and a request queued within 16 cycles
  before a CLOSE may be rejected INACTIVE or CLOSED. A request rejected on
  arrival (CLASS, OVERSIZE, PENDING) within 16 cycles before a CLOSE may
  instead be rejected INACTIVE.
- A request that meets a full queue while releases of the connection may be
  in flight may be rejected PENDING or queued.
- Rejects decided on arrival leave in request order, so such a reject shows
  that every older request still unanswered was queued. When the reject
  fits several queued requests of the same length, it stays unplaced until
  a grant passes one of them or only as many remain as unplaced rejects.
- An operation whose handshake precedes the APPLY write's response may use
  either profile. Feedback in the 20 cycles before the APPLY write is
  replayed with each event free to take either profile. After the response
  every new operation uses the new profile. A release may use the old
  profile when its request arrived before the response. Any request still
  unanswered at the APPLY write may meet the new CWND_MIN and PENDING_LIMIT
  on arrival. Such a request expected to be rejected on arrival may then be
  rejected OVERSIZE when it is longer than the new CWND_MIN, and may be
  queued when fewer older requests than the new PENDING_LIMIT are certain
  to be queued.
- A request's arrival checks run when its arrival operation issues, which
  can wait for an output credit. A PENDING reject still unanswered when a
  release of its connection pops the queue may therefore have been queued
  instead, also when either profile would have rejected it OVERSIZE.
- A request whose handshake follows feedback of its connection by 12 cycles
  or fewer may be enqueued and released ahead of that feedback. Each
  trailing run of such feedback is also tried held behind the release.
- A timer fire may fall before or after each operation of its connection
  from the start of its due tick until 327 cycles later (the steady fire
  bound of 141 cycles plus two maintenance operations of 93 cycles),
  counted without the cycles in which the output stalls. Before each
  feedback event, release, command, probe and READ of the connection, every
  candidate whose fire may have happened gets a copy with the fire applied.
  A candidate whose fire is still open at the end of that window takes it.
- The issue time ``T`` of a fire is known only within its window, so each
  candidate keeps ``boundary``, ``boundary_old`` and ``due`` as ranges. A
  feedback event whose echo falls inside a boundary range splits the
  candidate at the echo. An unmarked ACK on a probing slot, which ends
  probing only when its echo equals ``boundary``, also splits off the
  candidate whose boundary is exactly the echo. A probe record pins
  ``T + 64`` of its fire, and a READ pins the stored values.
- A fire that sends a probe leaves the candidate owing that probe. A
  candidate whose probe has not appeared 300 cycles after the fire, not
  counting stalls, is dropped.
- Probe records are not ordered with grants, so a grant whose release
  operation issued before a fire can leave after that fire's probe. The
  store applies a release and a fire in the order of their issue, and
  their records show the issue time ``T`` of each as ``T + 64``, the
  grant's only when it is not paced. When a probe appears while requests
  of its connection are unanswered, the connection keeps the candidates
  that had not applied its fire, together with the feedback events seen
  after the probe, which the store applies after the fire. A grant whose
  release field lies before the probe's is decided before the fire. It is
  applied to those kept states only, the fire is applied after it at the
  time that the probe shows and must send the same probe, and the feedback
  is replayed on the result. A paced grant, whose field shows only that its
  release issued between its node's drain, LEAD ns before the start of its
  16 ns slot, and ``next_release - 64``, an unpaced grant whose field
  equals the probe's, issued at the fire's engine time, and a WINDOW
  reject, which shows no time, are tried on both sides of the fire. The
  side before it needs a decision time and a drain not later than the
  fire. Any other
  grant is applied after the fire, and the kept states are dropped at the
  first grant that the side before the fire cannot take, when the queue
  empties or at a command on the connection.
- Candidates that differ only in the error counts they charged or in
  ai_count are merged. The counts are kept as a range and the ai_count
  values as a list, since only a READ and an increase below CWND_MAX show
  ai_count. An event whose acked bytes could take one of the values to
  cwnd_eff below CWND_MAX first splits the candidate into one for each
  value. A list that would hold more than 2,048 values is dropped, where
  the same states kept apart would have left exact checking (below), and a
  READ then does not check that candidate's ai_count. The scoreboard counts
  such READs at the end of the test. Duplicates are found through a 64-bit
  digest of the compared fields, so merging takes time in proportion to the
  number of candidates.
- A connection whose candidates exceed 2,048 leaves bit-exact checking for
  the rest of the test and is reported in the log. Its window-dependent
  counters (FB_ACKED_CLAMP, RTT_FLOOR, RTT_OUTLIER) are then no longer
  bounded. ``check_exact`` in a
  directed test fails when that happens.

The model keeps last_decrease, as a multiple of 1,024 ns, and min_start as
untruncated times, and a READ shows min_rtt as 0 once its window started
2^15 units of 1,024 ns before the READ. This is what the scrub of stored times makes of them, so
that an idle connection or a forward time step beyond a stored time's range
is judged as if the time were never truncated. next_release is still kept
in 32 bits and compared within 2^31 ns.

Release times are checked against the model's next_release. A grant's
release equals next_release, or equals ``T + 64`` for a decision time ``T``
between the request's arrival and the grant's handshake. When that span is
longer than the release field's 2^19 ns, the earliest decision time that
fits the field and lies past next_release is taken. The model then
advances next_release bit-exactly with the connection's pace. Directed and
random tests also require a paced grant to carry exactly next_release, as
the Pacing lead rule states. A grant counts as paced when LEAD has its reset
value, the output has not stalled in the 2 us before its node's latest
possible insert, and that insert lies at least 386 ns before next_release.
The 386 ns are the decision latency, the calendar's release bound of 48
cycles with no other node ready, one 16 ns slot and 200 ns for the insert,
which the specification does not bound. The latest possible
insert is the latest of the head's arrival, the connection's last feedback
and its previous grant's handshake.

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
its epoch, and from a probing slot only
when every slot has weight 0
zero release and reason byte in rejects     scoreboard, each reject
no kind 3, and each probe the probe of a    scoreboard, each record
fire of the model, with length 0, the
target slot's entropy and a release field
in the fire's range
model cwnd, pace and srtt inside the        scoreboard, each feedback event
profile's bounds
READ record equal to the model, with cwnd,  ``check_connection``
srtt and pace through the class bounds,
and the six timer words
all 27 error counters within the model's    end of test
range
stream and AXI4-Lite handshake rules        bound checkers, every cycle
no record moved for the watchdog period     environment, every cycle
while requests are unanswered
command completion sets CMD_STATUS done     ``lcc_env::command``
and refused as the model predicts
command start within 98 counted cycles of   connection store checker
``s_cmd``, after every arrival of its
connection that reached the store before
it or arrived marked as earlier, with
arrivals issued in queue order
no command start while a request of its     intake order checker
connection taken more than 16 cycles
before its write is in the intake or in
its bank's queue, and the intake's marks
of the requests it held at each command
handshake
a release passes a waiting command of its   issue checker, every cycle
connection only while the intake holds an
earlier request of that connection
window update within 10 cycles of ``s_fb``  connection store checker, each
plus the cycles spent held or behind an     feedback event
older record, and within 12 of the
``s_axis_fb`` handshake unless the record
was held, or a held record no younger
than it issued after that handshake or
has yet to issue
a feedback record loses its bank once at    issue checker, every cycle
most, never after it waited at issue nor
with a younger record behind it that is
not excused, and is picked in the next
cycle
a feedback record issues within 4 cycles    issue checker, each feedback
of its ``s_axis_fb`` handshake unless a     record
held record no younger than it issued
since or has yet to issue
a maintenance operation is kept from its    issue checker, every cycle
bank in at most two picks in a row, and a
command, or a TMO while no command can,
issues by the fourth cycle in a row in
which it can
grant work gets a bank that it needs and    issue checker, every cycle
feedback wants in at least one of any
three cycles in a row
a SCRUB is offered for at most 61 cycles    scrub walker checker, every cycle
and taken at most 3 cycles after its offer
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
                        active profiles and counters after reset, READ of
                        the first and last four connections against the
                        model, field masks, byte strobes, read-only writes,
                        SLVERR on unlisted addresses
open_close_read         OPEN, CLOSE and READ results, READ of a closed
                        connection through the class bounds, refusals by the
                        store (open twice, close closed), at the write (op 0,
                        out of range) and a write while a CLOSE flushes 63
                        requests, which counts and leaves CMD_STATUS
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
pace_spacing            grant spacing equal to ``(length * pace) >> 16`` and
                        each paced release equal to next_release
parked_wake             parked connection woken by feedback
back_to_back            back-to-back ENQ and REL on one connection
fb_grant_same_cycle     a grant held on the output is taken in the cycle of a
                        feedback handshake of its connection, 32 times, then
                        feedback swept over every cycle from a request's
                        handshake to its grant's handshake and past it
close_reopen_stale      close with a scheduled node, reopen without delay on
                        the other node, STALE_NODE when the old node is due
profile_swap            apply that lowers the window of open connections
long_backpressure       output held low across a 300 us time step, records
                        intact, release field low bits
command_intake          READ, OPEN and CLOSE written more than 16 cycles
                        after the last request of their connection, which
                        waits in the intake, full behind sixteen arrival
                        operations of its bank stopped by a stalled output
                        and with tready low at the write: READ counts
                        it pending, the OPEN follows its INACTIVE reject,
                        the CLOSE rejects it CLOSED; a READ whose request
                        waits for a pool node held by a paced connection;
                        a READ counted by its grants and pending requests
                        while feedback of another connection of its bank
                        comes in every cycle; a READ and a CLOSE of a paced
                        connection that holds every pool node while its own
                        request waits for one, both done; a READ and a CLOSE
                        of idle connections done within 132 cycles while the
                        held output keeps another connection's requests in
                        the intake; ``+intake_case`` runs one case alone
reset_traffic           command refused during the sweep, first request and
                        feedback accepted in the first ready cycle, ready
                        within two cycles of init_done, reset mid-traffic
                        and READ of connections 0 to 3 and 40 after it
reset_mid_traffic       reset asserted in full traffic on 32 connections of a
                        class with RTO_MIN 4, half of them acknowledged and
                        half timing out with probes, with requests and
                        acknowledgements in flight and an apply and a CLOSE
                        of a connection with a pending queue both busy in
                        STATUS, then the random test on other connections
                        against the restarted scoreboard, which flags any
                        record of a connection known before the reset that
                        has had no request since;
                        ``top_reset_mid_traffic_stale`` gives the scoreboard
                        a grant taken before the reset and expects it flagged
trim_recycle            NACK penalties recycle a slot to the next epoch and
                        the grant entropy follows it
reciprocal_bound        reciprocal recipe within 2^-12 of 1/c for every c
pace_ceiling            a window fixed at 4 bytes and a 400 us sample, which
                        takes the pace past 2^32 - 1 before its bounds: pace
                        reads PACE_MAX, at its reset value and at 2^32 - 1
apply_refused           applies refused for RTO_MIN 0, for OUTLIER 1 and
                        during the drain of the previous apply, each setting
                        STATUS.apply_refused and counting APPLY_REFUSED, the
                        counter cleared by a write, and the next apply
                        accepted
scrub_busy              feedback of one connection in every cycle for two
                        scrub passes, so that its SCRUB is dropped and
                        SCRUB_SKIPPED is above 0
lead_lowered            16 connections paced at 1 ns a byte with 24 requests
                        queued on each, the output ready in 7 cycles of 8,
                        and LEAD written every 200 to 800 cycles, between
                        2,000 to 10,000 ns and 0 or 256, under the bound
                        checkers: every grant, each release at least the
                        earlier grant's length after the one before, and
                        exact under a large LEAD when the node went in at
                        least 1,000 ns before its next_release
trim_disabled           NACK dropped by check 3 (build TRIM_EN = 0)
mp_disabled_*           fb_validation, trim_recycle and
                        timer_backoff_lowered with MP_EN = 0 and one path
full_size_*             open_close_read at NUM_CONN 8192, NUM_PATHS 16,
                        NUM_REQ 4096
random_*                3,000 random requests over 64 connections of four
                        classes with 1.5% malformed requests, random valid
                        gaps and output backpressure, each grant
                        acknowledged (ACK, ECN, NACK) after 2 to 12 us, 5%
                        extra feedback of every validator reason, an apply
                        on class 1 half way, every connection read back at
                        the end; seeds 1 and 2 in the default build and seed
                        3 with TRIM_EN = 0, where NACK records are malformed
                        by check 3
latency_probe           ``fb_window_valid`` within 12 cycles of each of 928
                        accepted feedback records, in order, at a moderate
                        load and in runs of one connection back to back
pending_same_length     PENDING rejects behind a held output, one of them for
                        a request of the same length as an earlier queued one
pending_equal_lengths   a PENDING reject that fits two queued requests of one
                        length, decided by the grants that follow
apply_held_arrivals     two arrival operations held behind a stalled output
                        and a full queue meet an apply that lowers CWND_MIN
                        and raises PENDING_LIMIT, so the first is rejected
                        OVERSIZE and the second is queued
close_held_arrival      an arrival operation held behind a stalled output
                        when a CLOSE of its connection is written 48 cycles
                        after the request, with the output back 150 cycles
                        later, answered CLOSED or granted
close_arrival_race      a CLASS reject offered at 16 offsets around a CLOSE
                        write, answered CLASS or INACTIVE
close_flush_reopen      requests arriving while a CLOSE flushes 20 queued
                        requests under feedback load, and an OPEN as soon as
                        the close is done; none from more than 16 cycles
                        before the OPEN write may join the new connection
read_behind_stall       a READ written 50 cycles after three requests of its
                        connection, which wait in the full intake with the
                        output held, behind seventeen requests of another
                        connection of the bank, and the output back 40
                        cycles after the write; the READ shows all three
                        pending and the rest of CONN_DATA as the model does
open_behind_stall       an OPEN of a closed connection in the same place;
                        the three requests are rejected INACTIVE and none is
                        granted
close_behind_stall      a CLOSE of a connection with a full window in the
                        same place; the three requests are queued and then
                        flushed CLOSED
read_behind_feedback    a READ written 30 cycles after nineteen requests of
                        its connection, with the output always ready, which
                        wait in the bank's queue and the full intake behind
                        a request of another connection of the bank whose
                        first timer fire waits 64 cycles for its feedback in
                        nearly every cycle; the READ shows all nineteen
                        pending
read_behind_pool        a READ written 50 cycles after a request of its
                        connection taken while the request pool has no free
                        node, and an acknowledgement after the write that
                        frees one; the READ shows the request pending
random_classes_*        closed-loop traffic on 24 connections of all eight
                        classes, each class on a random profile, a random
                        class given a new random profile every 300 to 1,500
                        cycles, malformed feedback, bad requests, output
                        backpressure, a close and reopen; seeds 21 and 22
release_beyond_horizon  a paced release 67.5 ms ahead, past the coarse
                        wheel's 67.1 ms, with ``time_ns`` advancing 8 ns a
                        cycle, the step credit's rate, to 50 us before it,
                        and other connections granted and acknowledged
                        meanwhile; about 8.4 million cycles
apply_latency           feedback window latency of every event at full load
                        on both streams while class 2 flips between two
                        profiles every 100 to 500 cycles
idle_stored_times       a connection idle for 2^24 ns plus 2 us after a
                        decrease, then a decrease due, and another idle for
                        2^26 ns plus 5 us after its minimum's window started,
                        then a READ and a larger sample
forward_step_traffic    traffic on eight connections across a forward step of
                        2^33 ns, and a quiet connection read before and after
                        it and given a larger sample
backward_step_traffic   traffic across a backward step of 5 us, TIME_BACKWARD
                        equal to the cycles spent behind engine time
bank_contention         feedback offered in every cycle for 64 connections
                        of bank 0, a request in every cycle, OPEN, READ and
                        CLOSE on eight idle connections of the bank and
                        every timer at the RTO_MIN floor, against the bounds
                        of the Ordering section (Bank contention tests)
bank_stalls             bank_contention with the output held low for up to
                        100 cycles every 4,000 to 7,000 cycles;
                        ``top_bank_long_stalls`` holds it for up to 300
bank_one_conn           bank_contention with runs of 8 to 64 feedback
                        records for one connection back to back
======================  =====================================================

The block test ``reset_axil`` (``dv/unit/reset``) resets the block alone for
1 to 6 cycles while its AXI4-Lite master keeps running. The master presents
a read of ID and a write of 300 to LEAD in reset, or first in the cycle
after it. Every AXI4-Lite and stream ready must be low while rst is high.
Both transfers must be taken in the first cycle after rst falls, except a
write first presented in that cycle, which must be taken in the cycle after.
Both must be answered, with ID read right and LEAD then reading 300.

The block test ``reset_axil_split`` (``dv/unit/reset``) resets the block
alone across AXI4-Lite accesses of its running master. First a read of LEAD
and a write of RTT_HORIZON are presented together, and rst rises for one or
three cycles at every cycle from the one after them to the one after the
later response is due, so that it rises in the cycle of the read data and in
that of the write response. An access taken before the reset must be
answered before it or never, and both registers must then read their reset
values. Then the master presents the address of a write to LEAD two cycles
before a reset of one or three cycles and its data from each reset cycle or
from the first cycle after the reset, and the same with the data of a write
to RTT_HORIZON first. The write must be taken whole in the first cycle after
the reset, or in the second when its second half comes after the reset, and
answered once. The register must read its data, and a following write of the
other register must be made with its own data. In every cycle AWREADY must
equal WREADY and be high only while AWVALID and WVALID both are and after a
cycle in which both were. While rst is high every AXI4-Lite ready and both
BVALID and RVALID must be low.

The block test ``axil_no_comb_path`` (``dv/unit/axil``) takes the AXI4-Lite
port through fifteen idle, half-presented, waiting, held-response,
back-to-back and reset states, and in every cycle inverts each AXI4-Lite
input alone between the clock edges and restores it before the rising edge.
Every AXI4-Lite output must keep its value through each flip, and every one
of the fifteen states must be reached.

Timeout tracker tests
---------------------

These tests are registered as ``top_<name>`` in ``dv/tests/top_timeout.mk``
with the default build, from ``dv/tb/lcc_tests_timeout.sv``. Each timer
test sets a class with an RTO_MIN of 4 to 8 ticks and an RTO_MULTIPLE of 1,
so that the period is RTO_MIN while the RTT samples stay below it. The last
test of the table checks the engine time's step credit and keeps the reset
profile.

======================  =====================================================
Test                    Feature or corner case
======================  =====================================================
timer_backoff           paced grants without any ACK: a timeout at every
                        active fire from the second on, probes 8, 16, 32
                        and 32 ticks apart with a BACKOFF_MAX of 3, READ
                        backoff 3, then an ACK that credits bytes clears the
                        backoff and the next timeout sets it to 1
timer_probe_format      probe of the first connection timeout: kind 1,
                        length 0, entropy of the best live slot, release
                        field ``T + 64`` within 141 cycles of the due tick,
                        TIMEOUT, PATH_TIMEOUT and PROBE at 1, cwnd CWND_MIN
timer_lost_bytes        one slot's first entropy loses every packet while
                        the others are acknowledged 2 us after release:
                        inflight never holds a byte older than two periods
                        plus the fire bound, and is 0 two periods after the
                        last grant, with no connection timeout
timer_late_ack          ACK of a grant written off by the second active fire:
                        no credit, the new bucket's 2,000 bytes stay,
                        FB_WRITTEN_OFF 1 and FB_ACKED_CLAMP 0
timer_recycled_probe    a dead slot is timed out, charged for its
                        unanswered probes and recycled by the timer, gets
                        no grant until its probe on the new epoch is
                        acknowledged 4 us later, and grants again
                        afterwards
timer_close_reopen      three opens inside one period: both nodes linked,
                        the other incarnation's node dropped when it fires,
                        the kept node acting for the new connection, stale
                        feedback counted FB_GENERATION
timer_parked_timeout    a parked connection without feedback granted after
                        the connection timeout of its second active fire
timer_path_check        six grants on 16 used slots, on the full size
                        build, each released about 300 ns before a fire and
                        acknowledged 3 us later, and the probes of the idle
                        slots acknowledged 2 us after release: no path
                        timeout, no connection timeout, at most one probe a
                        fire and every grant and probe on epoch 0
timer_timed_out_slot    a lost slot at a SCORE_INIT of 1 beside a live slot
                        held at score 0 by an ECN mark: no grant on the lost
                        slot from the fire that times it out until its probe
                        on the same epoch is acknowledged, then grants on it
                        alone, and on both slots after one ECN_PENALTY of 1
timer_nack_recycle      three NACKs recycle a slot: no grant on it, its
                        probe on epoch 1 by the second active fire after the
                        recycle, since the trims leave it heard, and grants
                        on the new epoch once the probe is acknowledged
timer_stale_ack         timer_nack_recycle with a late ACK of data sent on
                        the old epoch right after the recycle, which leaves
                        the slot probing
timer_last_live_slot    three NACKs recycle slot 0, and three more on slot 1,
                        then the last slot not probing, leave it on epoch 0
                        carrying every grant for 60 us
timer_late_fire         output held while a CLOSE of another connection
                        flushes 40 requests, so that the first active fire
                        comes more than a period after its due tick: fire
                        count 1, due set to the fire's own tick plus the
                        period, and the next probe not before that tick
timer_held_fires        eight idle connections opened within a few ticks
                        with RTO_MIN 8, their fires due while the output is
                        held low for three periods behind 256 INACTIVE
                        rejects, so that their timeout operations wait for
                        an output credit: three periods after the release
                        every due tick lies within a period ahead
timer_far_due           RTO_MIN of 4,200 ticks, which puts the timer node
                        on the wheel's overflow list at the open, with one
                        grant unacknowledged and engine time at 8 ns a
                        cycle: READs every 256 ticks show no fire before
                        the due tick, and the one active fire comes within
                        141 cycles of its start, with due a period later
timer_lossless_rates    four connections on 16 used slots over the plant's
                        eight network paths, which lose nothing, making 1,
                        4, 16 and 64 grants a period of 16 ticks at random
                        points of it, for 100 periods, on the full size
                        build, the busy one moving its requests out of the
                        1.4 us around each of its fires: PATH_TIMEOUT and
                        TIMEOUT 0, every grant and probe and the model's
                        slots on epoch 0, two probes of a connection at least a
                        period less the late fire bound apart, and the
                        probes of each connection printed. The 64-grant
                        connection's slots all sit at score 15, and the
                        largest count of its grants on one slot must be at
                        most 1.5 times the smallest.
timer_silent_slot       a path dies under a low-score slot whose last grant
                        is answered after the black hole with an ECN mark:
                        no data grant on the dead entropy after the third
                        fire, for four connections in turn
timer_late_ack_marks    a late answer to a grant before a fire leaves the
                        carried mark of a later grant on a dead slot, which
                        is timed out at the third fire and probed on epoch 0
timer_silent_probe      a slot at score 0 carries no grant while the other
                        takes them all: dormant at fire 1 with no probe,
                        checked and probed on epoch 0 at fire 2, and every
                        grant on it once the probe is answered and the
                        busy slot is marked to 0; no time-out, no recycle
timer_silent_late_ack   timer_silent_probe with a late answer to the dormant
                        slot's warm-up grant after fire 1: FB_WRITTEN_OFF 1,
                        the slot takes the grants, answered within the
                        period, and fire 2 sends no probe
timer_quiet_period      a period with bytes in flight but no grant and no
                        answer: no slot dormant or checked, the held slot
                        timed out, and the connection timeout's probe on the
                        best live slot
timer_backoff_lowered   a grant every 300 cycles without any ACK on a class
                        with BACKOFF_MAX 5: READ backoff 3 after three
                        timeouts, then an apply with BACKOFF_MAX 0, and on a
                        second connection 1, after which the next timeout
                        leaves backoff 0 and due 4 ticks on (1 and 8 ticks);
                        also on the MP_EN = 0 build
time_backward_credit    ``time_ns`` held 8,000 cycles behind engine time,
                        then a forward step of 120 us: taken at once with
                        the full credit, TIME_STEP_LIMITED 0, TIME_BACKWARD
                        equal to the cycles spent behind, and a grant after
                        the step checked against the model
======================  =====================================================

``system_throughput_timers`` repeats ``system_throughput`` with RTO_MIN at
the floor for its 512 open connections, taken with the harness's 2.5 ns of
engine time a cycle, which makes one fire in 32 cycles. It also reads 16
connections back and requires their stored due tick to have advanced by
the run's length within two periods.

``system_throughput_banks`` repeats ``system_throughput_timers`` with the
open connections crowded onto two of the four store banks, which bits 1:0
of the connection number select. It opens every connection of banks 0 and
2 and an even spread of 185 of the 256 connections of banks 1 and 3, 882
in all, so that banks 0 and 2 each hold 29% of the open connections and
carry that share of the requests and the feedback. RTO_MIN is 69 ticks,
so that the 882 connections at the harness's 2.5 ns a cycle make one fire
in 32.04 cycles. The test warms up for 10,000 cycles and has the
targets of the other throughput tests. It also requires
``s_axis_fb_tvalid`` high in every measured cycle, so that the feedback
figure measures the port and not the test's source.

``system_throughput_skew`` repeats ``system_throughput_banks`` at the
default parameters, 8,192 connections and 16 paths, with 256 open
connections of which 75, 54, 74 and 53 sit on banks 0 to 3. The j-th
connection of bank b is ``80 * j + 12 + b``. About one random set of 256
connections in a hundred splits as unevenly between banks 0 and 2 and
banks 1 and 3, and one in 37 puts as many on some two banks. The plusarg
``+open_by_bank=<a>,<b>,<c>,<d>`` replaces the four counts, so that the
test can be run on other sets by hand. RTO_MIN is
20 ticks, one fire in 32 cycles at 2.5 ns a cycle, and RTO_MULTIPLE,
BACKOFF_MAX and RTO_MAX keep their reset values of 4, 6 and 65,535. A
record acknowledges due grants of one connection and one slot, and one
record in nine is split in two however late it is. The acknowledging
records then outnumber what the port takes, so they fall behind the grants
by design, and the test reports their lag without bounding it. The test
offers a request and a feedback record in every cycle and otherwise has the
targets and checks of ``system_throughput_banks``. ``SEED`` on the make command
line sets its stimulus seed as well as the random initial values.

``system_throughput_one_bank`` runs ``system_throughput_skew`` with
``+open_by_bank=57,84,58,57``, so that 84 of the 256 open connections sit
on bank 1. It is a known failure on its grant figure (system results, Bank
skew).

The throughput tests acknowledge every grant 3 us after its release. One
record acknowledges every due grant of a connection, with the newest
release time as its echo, and one acknowledgement in nine is split into two
records back to back on the connection. An acknowledgement that goes out
more than 500 ns after its oldest grant fell due is never split, so that a
source that falls behind coalesces its records as a receiver would. Every
acknowledgement must go out within 1 us of falling due. With every timer at
the floor the engine's request pool grows, the source falls more than
500 ns behind at times and sends some acknowledgements whole, and fewer
records repeat their connection than in ``system_throughput`` (system
results, Throughput figures).

The timer wheel has a unit testbench, ``dv/unit/timer_wheel``, that drives
``lcc_timer_wheel`` through its ports against a model of held nodes. Every
node must be taken exactly once and never before the start of its due tick,
``node_count`` must equal the held nodes and ``s_insert_ready`` must equal
``init_done``.

========================  =====================================================
Test                      Stimulus and extra check
========================  =====================================================
timer_wheel_random        inserts in 20% of the cycles, 4 ticks back to 300
                          ahead, fire port ready 70% of the cycles
timer_wheel_bound         inserts 0 to 40 ticks ahead, fire port always ready,
                          each node taken within 48 cycles plus 6 for each
                          node taken meanwhile, plus one for the port register
timer_wheel_overflow      1,024 nodes up to 20,480 ticks ahead, then forward
                          steps of 1,024 ticks, each node due taken within the
                          catch-up bound, the next step once all are out
timer_wheel_reopen        both nodes of eight connections inserted again as
                          soon as they are taken, with the append bound
timer_wheel_small         the random test with NUM_CONN 64
timer_wheel_full_size     the random test with NUM_CONN 8192
timer_wheel_small_macro   the small test on the tiled arrays and the platform
                          macro models, whose read data is unknown after a
                          cycle without a read
========================  =====================================================

``calendar_all_pnr_macro`` runs the calendar's ``all`` unit test at 1,024
connections in the same way, on the tiled arrays and the macro models. The
head tables with the wrapper's read stage return the macros' data through
the row multiplexer, which gives zero in any cycle that does not follow a
read by two. A reader that took a head table's data in another cycle would
see zero there in these two tests.

Bank contention tests
---------------------

The Ordering section bounds how feedback records, arrival and release
operations and maintenance operations share a bank of the connection
store. These tests put the whole load of a run on bank 0, so that every
operation needs it, and check at the ports what those bounds promise. They
are registered in ``dv/tests/top_contention.mk`` with the default build,
from ``dv/tb/lcc_tests_contention.sv``.

Every open connection has ``conn[1:0] = 0``. 64 connections carry traffic
and eight others take the commands. Class 1 has a window from 131,072 to
1,048,576 bytes that starts at 262,144, pace 0, an RTT_TARGET of 6 us, so
that the samples of 2 to 10 us both raise and cut the window, a
PENDING_LIMIT of 1,024, an RTO_MULTIPLE of 1 and an RTO_MIN at the floor
for 72 open connections. Engine time runs 6 ns a cycle, so the floor is 14
ticks, one fire in 32 cycles, and about five fires share a tick. At the
harness's usual 2 to 3 ns a dozen share one, and the last of them then
issues close to the end of the scoreboard's fire window.

==============  ==========================================================
Stimulus        Content
==============  ==========================================================
requests        one offered in every cycle, 64 to 9,216 bytes, for a
                random traffic connection
feedback        one offered in every cycle; each grant acknowledged 600 to
                1,600 cycles after its handshake in one to three records
                that together carry its length, with its release time as
                echo, a tenth of them ECN-echo; each probe acknowledged the
                same way with no bytes; the cycles left carry an ACK of no
                bytes with an RTT of 2 to 6 us for a random traffic
                connection
commands        OPEN, READ and CLOSE in turn on the eight idle
                connections, one every 150 to 400 cycles, each READ
                compared with the model
run             4,000 cycles of warm-up and 40,000 measured, then a drain,
                a READ of every eighth traffic connection and the counters
==============  ==========================================================

bank_stalls holds the output low for up to 100 cycles every 4,000 to 7,000
cycles and measures 24,000 cycles. ``top_bank_long_stalls`` runs it with
stalls of up to 300 cycles. bank_one_conn measures 30,000 cycles and sends
the leftover feedback in runs of 8 to 64 records, six runs in ten of them
to connection 0, which takes no requests. With requests of its own, its
releases beside runs of its own feedback left the scoreboard more
candidate states, one for each order of a release and the records near
it, than it can follow.

==========================================  ==================================
Check                                       Bound
==========================================  ==================================
every grant, reject and probe               the scoreboard, as in every test
window update of every feedback record,     12 cycles from the handshake, but
seen through ``fb_window_valid``            see below for records held behind
                                            a timeout operation
command done in CMD_STATUS, from the        132 cycles, the start bound of
cycle of its CMD_CTRL write                 100 and 32 for the command's own
                                            run, its status and the polling
                                            read, which the specification
                                            does not bound
arrival and release operations in each      the one-in-three rule, below
window of 2,048 cycles
issue of the fire that each probe reports   ``48 + 6(n - 1) + 93(n + 1)``
                                            cycles after its due tick began,
                                            without output stall cycles, for
                                            ``n`` nodes due in that tick
==========================================  ==================================

A timeout operation that has waited 64 cycles holds its connection's
feedback, and records accepted behind a held record wait with it. A record
of a connection whose timer node the model has had due for 64 cycles or
more, without having placed its fire, may therefore take until 12 cycles
after the fire bound of that tick, and a record accepted while such a
record waits may take until 12 cycles after that record's update. Every
other record must be final within 12 cycles. The model places a fire only
through a probe, a READ or the end of its window, so this allowance covers
a record whenever its connection's fire window is open past 64 cycles, a
tenth or so of the time. On this tree only bank_one_conn needed it.

The grant check counts each grant as an arrival and a release operation and
each reject as an arrival. A window is judged when the output was ready in
it and in the 512 cycles before it and a request waited at
``s_axis_txreq`` in every one of its cycles. The rule gives grant work one
bank cycle in three in every run of cycles that no maintenance operation
breaks, so each maintenance operation costs a window its own cycle and two
of the run that it breaks, and a command counts as four operations. A
window of ``W`` cycles charges ``s`` scrubs, ``W / 64`` plus two, ``c``
commands, those that ran in it plus one, and ``f`` timer nodes, those of
every tick that began no more than ``48 + 12n + 132`` cycles before the
window's start (the append bound, one timeout operation in 6 cycles while
fires wait, and one command ahead) and before its end. It must then hold
at least ``(W - 3s - 12c - 3f) / 3 - 64`` operations, where the 64 are
operations whose records leave after the window's end.

The probe's release field gives ``T + 64`` of its fire, and the model's
next due tick less one period gives the tick that the fire served. A probe
that the model cannot place this way is counted and not judged.

bank_stalls widens the scoreboard's fire window from 327 to 630 cycles,
the fire bound for five nodes due in one tick. After a stall the fires wait
for output credits. With the window of 327 cycles the scoreboard reported
after stalls a probe that never came, or an FB_ACKED_CLAMP count of 0
where the model required at least 3. With the wider window and stalls of up
to 100 cycles neither came back.

Results
^^^^^^^

The four tests ran with ``make -j1 test T="top_bank_contention
top_bank_stalls top_bank_one_conn top_bank_long_stalls"`` among others on
the plain build, on the tree with the fix of the issue stage's starvation
bounds. Processor times are those of the simulation alone. All four pass.

=====================  ======  ===============================================
Test                   Result  Figures
=====================  ======  ===============================================
top_bank_contention    pass    0.141 grants and 0.669 feedback records a
                               cycle, 19 windows with at least 568
                               operations against 488 required, 202 commands
                               done within 15 cycles, 799 fires placed with
                               the latest 169 cycles after its due tick,
                               every feedback record final within 12 cycles,
                               11.9 s
top_bank_stalls        pass    0.141 and 0.670 a cycle, 274 stall cycles, 5
                               windows judged with at least 560 against 488,
                               commands within 19 cycles, the latest of 524
                               fires at 189 cycles, latency within 12, 9.0 s
top_bank_one_conn      pass    0.142 and 0.668 a cycle, 14 windows with at
                               least 568 against 483, commands within 15
                               cycles, the latest of 662 fires at 138 cycles,
                               13 records of connection 0 held behind its
                               timeout operation and 9 accepted behind them
                               final 13 to 31 cycles after their handshake,
                               every other record within 12, 6.0 s
top_bank_long_stalls   pass    as top_bank_stalls, 1,166 stall cycles, 10
                               windows with at least 574 against 490, the
                               latest of 719 fires at 173 cycles, 4 grants
                               after the probe of a later fire of their
                               connection, 29.6 s
=====================  ======  ===============================================

The row of ``top_bank_long_stalls`` is from ``make test
T=top_bank_long_stalls`` on the tree with the registered AXI4-Lite write
readies and the scoreboard's rule for grants that leave after a probe
(Ordering freedom in the model).

Before the latency checks excused a record behind a held record that has
yet to issue, the issue checker stopped ``top_bank_one_conn`` after
37,762 ns. Record 10397 of connection 0 lost its bank to grant work in the
cycle before its timeout operation, which had waited 64 cycles, began to
hold the connection's feedback, and it then waited 19 cycles at issue
behind that operation. The records of other connections of bank 0 accepted
meanwhile issued past it, as the Ordering section allows, and being
excused, each of 10399 to 10406 gave its bank up once, to grant work or,
for 10406, to the timeout operation. Record 10401 entered the second entry
of the intake skid while 10400 waited on ``s_fb`` after such a loss. It was
accepted 3 cycles after its handshake, gave its bank to grant work, issued
5 cycles after the handshake and reached its window update after 13. The
specification excuses it, since the held record 10397 issued 12 cycles
after it. The issue checker excused a record only once such a held record had
issued, and the store checker did the same at the window update, so each
stopped the test in turn. Both now also excuse a record while a held record
no younger than it has yet to issue, and the test's own latency check,
which had never run, passes. The design did not change. A copy of
``lcc_issue_pick`` that excuses every record on ``s_fb`` and in the skid
was stopped by the issue checker at 3,490 ns in ``top_bank_contention`` and
``top_bank_one_conn``, on record 5, 5 cycles after its handshake.

On the coverage build, with ``make coverage`` and the same ``T``, the four
took 16.7, 26.4, 11.9 and 16.3 s of processor time.
The coverage check of that selection alone fails, since four tests reach
only part of the RTL.

In every run bank 0 gave feedback about two cycles in three and grant work
about one in three, 0.28 arrival and release operations a cycle, so the
design runs at the rule's limit and each window holds only 14% to 16% more
operations than required. The check therefore catches grant work that
starves, but not a rule broken in a few cycles, such as grant work that
now and then loses three conflicts in a row, which costs a window a few
operations. In the same way the ports show when a command completes and
when a fire issues, not how many picks in a row feedback kept from them,
so the bounds on maintenance picks that the known issues list as failing
proofs are not seen here: no command took more than 31 cycles and no fire more
than 181.

Planted issue-stage faults
^^^^^^^^^^^^^^^^^^^^^^^^^^

Each test was run against copies of the tree under
``build/broken/<copy>``, each with one line of ``rtl/lcc_issue_pick.v``
changed by sed and with every bound checker of ``dv/checkers`` removed but
the stream and AXI4-Lite checkers and the cover points, so that only the
ports and the model judge. The copies were run with ``make test T="..."``
in the copy.

=======  ==================================  =================================
Copy     Change                              Result
=======  ==================================  =================================
grant    feedback never yields a bank to     all four fail: every window holds
         grant work (the last term of        0 to 30 operations against 475
         ``fb_cand_yields`` is 0)            to 499 required, with 0 to 56
                                             grants in a whole run
maint    every feedback record keeps its     all four fail: the first OPEN of
         bank against maintenance            an idle connection is done 983
         (``fb_cand_ok`` in place of         to 1,035 cycles after its write,
         ``fb_cand_keeps`` in ``m_takes``)   later commands never complete,
                                             feedback records take up to 635
                                             cycles, the scoreboard misses
                                             probes and READs differ, and the
                                             grant windows fall to 0
latency  no record keeps its bank            all four fail: feedback records
         (``fb_cand_keeps`` is 0)            take up to 17 cycles, thousands
                                             of them above 12 that no held
                                             timeout operation explains
=======  ==================================  =================================

No copy delays timer fires alone, so the fire check has not been seen to
fail. In the maint copy grants stop as well, no connection has bytes in
flight at a fire and no probe is sent.


Issue stage bounds
------------------

Each bound of the issue stage in the specification's Ordering section is
asserted in every test by the issue checker, and a store unit test reaches
it exactly and fails unless it does. The formal proofs hold the bound that a
record loses its bank once in every reachable state and the 12-cycle
bound to 30 cycles, and refute the
maintenance, command and grant work bounds at 16 connections, where a
command's hold of feedback ends while a record that passed the held one can
issue (formal proofs manual, Store issue). Whether a test makes that case
has not been checked.

======================================  ============================  =======================
Bound                                   Test                          Reached
======================================  ============================  =======================
window update 12 cycles after the       ``store_fb_takes``            12, 608 records that
``s_axis_fb`` handshake, one wait at                                  lost their bank
issue for each record
maintenance op kept from its bank in    ``store_fb_takes``            2
at most 2 picks in a row
command, and TMO while no command can,  ``store_maint_takes``         4 and 4
could issue in at most 4 cycles in a
row
grant work loses a bank it needs to     ``store_grant_share``         2
feedback in at most 2 cycles in a row
======================================  ============================  =======================

Each of them ran on a copy of the tree under ``build/`` whose
``lcc_issue_pick.v`` has the bound one less, and each failed. In the copy
in which a record never loses its bank, ``store_fb_takes`` ran to its end
with the issue checker left out and failed on a worst latency of 10 cycles
and a maintenance operation kept from its bank in 81 picks in a row; with
the checker the grant work bound stopped it. In the copy in which a
maintenance operation takes its bank after one pick in which feedback kept
it, ``store_fb_takes`` and ``store_maint_takes`` were stopped by the issue
checker, on a record that lost its bank with another behind it, and without
it by the store checker, on a record 13 cycles from its handshake to its
window update. In the copy in which grant work wins every conflict in which
it lost the one before, ``store_grant_share`` was stopped by the issue
checker in the same way, and without it by the store checker, on a record
11 cycles from ``s_fb`` to its window update. The bounds hold one another
up: with one of them tightened a feedback record misses its own bound.

Test runs
---------

Each test is registered in a ``test.mk`` of ``dv/unit`` or in
``dv/tests``. Tests with the same top module, source files and defines
share one Verilator model, which make builds once as a target of its own.
Every top-level test class is compiled into the harness, so the top-level
tests need one model for each build they use: the default build, TRIM_EN 0,
MP_EN 0 with one path, and full size. The models, the test results, each
proof of ``make formal`` and each row of ``make mutants`` are separate
targets, so that a parallel make runs them side by side. ``make test``
builds the models of the selected tests first and then runs the tests, the
longest first, since a parallel make passes over a test whose model is
still building and comes back to it only at the end of its list. ``make -j4
formal`` runs four proofs at a time, and ``make mutants`` alone runs
``MUTANT_JOBS`` rows at a time, four unless set.

``.ci/run`` runs ``make -k -j<cores> --output-sync=target ci``. The ``ci``
target builds every model, then starts the longest tests, the planted
faults that build the whole block, the proofs, lint and elaboration, the
system tests, the other planted faults and the remaining tests, in that
order, so that the run does not end on a long job. The top-level tests run
on the coverage build (see Coverage). It prints the summaries of the tests,
the coverage, the proofs and the planted faults at the end and fails if any
check fails.

The two longest directed tests are bound by engine time.
``top_release_beyond_horizon`` must carry engine time past the coarse
wheel's 67.1 ms and ``top_idle_stored_times`` past the 2^26 ns range of
min_start. Since engine time advances by at most ``2^17 + 8 * n`` ns in
``n`` cycles (specification, Limits), each needs at least 8.4 million
cycles, and both move engine time at that rate. A 40 s profile of the
first showed three quarters of its time in the evaluation of the RTL model,
2% in the test classes and the rest in the simulator's runtime and memory
copies. A model compiled at -O2 ran its first million cycles only 5% faster
than the -O1 build, which does not repay its longer compile.

Random initial values
^^^^^^^^^^^^^^^^^^^^^

``mk/run_test`` starts every simulation with ``+verilator+rand+reset+2``,
so that each register without a reset and each RAM entry starts from a
random value, and ``+verilator+seed+$(SEED)`` picks those values, 1 unless
``SEED`` is set. The test's own stimulus seed is its ``+SEED`` plusarg and
does not change with it. All 68 top-level tests ran once more at each of
two other seeds of the initial values, on the RTL of commit e80ba5c, on the
shared machine at a load of about 20, in directories of their own::

    make test T="<the 68 top_ tests>" SEED=2 TEST_DIR=build/seed2
    make test T="<the 68 top_ tests>" SEED=3 TEST_DIR=build/seed3

=====  ======  ======  ==================================================
Seed   Passed  Failed  Not finished
=====  ======  ======  ==================================================
2      66      0       ``top_release_beyond_horizon`` and
                       ``top_idle_stored_times``, stopped at their limit
                       of 1,800 s of wall time
3      66      0       ``top_release_beyond_horizon``, stopped at 1,800 s,
                       and ``top_timer_lossless_rates``, stopped at 900 s
=====  ======  ======  ==================================================

A test stopped at its wall-clock limit gives no result. Those four ran
again with ``TEST_TIMEOUT=5400``. At seed 2 ``top_release_beyond_horizon``
passed in 3,401 s and ``top_idle_stored_times`` in 3,325 s, so every test
passed at that seed. The two of seed 3 ran again with the same limit on
the tree at f6a4cf0, whose issue stage, release pipeline, forwarding search
and record differ from those of e80ba5c. ``top_release_beyond_horizon``
passed in 3,304 s and ``top_timer_lossless_rates`` in 600 s, so every test
passed at seed 3 as well, though not all on one tree. Before this run, 60
default-build tests had passed at both seeds on an older tree.

Planted faults
--------------

A planted fault is a deliberate test bug. Each row of
``dv/mutants/table.tsv`` changes one operator on one RTL line, and
``dv/mutants/run.sh`` applies it to a copy of the files git tracks under
``build/mutants``, never to the tree itself, and runs the row's tests in
order until one fails, which kills the fault. A row whose line no longer
reads as drawn is reported GONE, and a row whose test leaves no result, as
when the copy lacks a file that is not yet added to git, is reported
NOT-RUN. ``MUTANTS`` selects rows and ``MUTANT_JOBS`` sets how many run at
a time.

The table has eight columns.

==============  ===========================================================
Column          Content
==============  ===========================================================
id              M and a number, never reused
file, line      the RTL file and the line the row changes
kind            control or data
old, new        the line as drawn, without its comment, and the line with
                the fault
tests           the unit tests that reach the file, or the top-level tests
                for a file without a unit testbench
top-level       the top-level tests that reach the file's unit, broad ones
tests           first, or ``-`` when no top-level build contains the file
==============  ===========================================================

Drawing the rows
^^^^^^^^^^^^^^^^

``dv/mutants/draw.py`` draws every row. It takes candidate lines (an
assignment, a condition or a net declared with its driver) from each RTL
file, sorts them into control and data lines, picks among them with
``shuf`` from a source seeded by a fixed seed, and changes the first
operator of a fixed list that the line holds. Rows are never chosen by
hand, and a later draw only adds rows, numbered after the last one.

``draw.py --fill SEED`` brings every RTL file with candidate lines up to its
quota of rows whose line still reads as drawn. The quota is two rows, one
control and one data line where the file has both, and four rows for each
file of the store (``lcc_conn_store`` and ``lcc_store_*``), the calendar
(``lcc_calendar`` and ``lcc_cal_*``), the timer (``lcc_timer_wheel`` and
``lcc_timeout_op``) and path selection (``lcc_path_sel``). A file with too
few lines of one kind takes the rest of its rows from the other kind, and a
file with fewer candidates than its quota gives all of them. The draw skips
lines whose text the table already holds in that file. It is idempotent on
an unchanged tree, so after RTL changes move or remove drawn lines, a fill
with a new seed tops up only the files that fell below their quota::

    python3 dv/mutants/draw.py --fill 7 >>dv/mutants/table.tsv

``draw.py --repoint`` moves a row whose line moved to the one line of its
file that reads as drawn, since its text and fault stay those drawn, and
drops a row whose line is gone or reads the same in several places. A row
that does not build leaves the table too. A row whose line kept its fault
but was rewritten around it (a signal renamed, a statement moved to a new
module) was moved by hand to the new text: M06, M13 and M23 to the issue
modules, M33 to ``lcc_store_release_records`` and M36 to the scrub
walker's new urgent flag. Commit the table before running the new rows.

=================  ====================================  ====================
Rows               Drawn with                            Files
=================  ====================================  ====================
M01 to M33         ``draw.py 1``, 15 control and 15      feedback arithmetic,
                   data lines over the units then in     transmit path, CSR,
                   the table                             skid buffer, FIFO,
                                                         RAM, store, calendar
M34 to M43         ``draw.py --add 5 2``, two rows a     engine time, scrub
                   file                                  walker, store timeout
                                                         glue, timeout
                                                         operation, timer
                                                         wheel
M44 to M121        ``draw.py --fill 6``                  every RTL file below
                                                         its quota
M122 to M153       ``draw.py --fill 7``, after the       the issue modules,
                   issue stage, feedback pipeline and    the new store
                   wheels were changed and nine rows     modules and the files
                   had been dropped                      that lost rows
=================  ====================================  ====================

After ``--repoint`` dropped M65, M66, M68, M69, M75, M76, M95, M100 and
M102 and the fill added 32 rows, the table held 141 rows. The changes to
the issue pick, the release pipeline, the record and the forwarding search
and the split of the CSR block then moved 32 rows. ``--repoint`` now
follows a line into another unit file when a module is split, as it did
M21 into ``lcc_csr_port.v``. M10 and M119 left the table when their lines
went, with the AXI4-Lite port's separate data handshake and the feedback
skid's second-entry flag at the top level. ``draw.py --add 2026-12-23 8``
then drew M170 to M177 from the files that the reset register, the
AXI4-Lite port, the command's intake wait and the backoff rule changed.
M83, M84, M98, M105 and M135 were dropped because their lines are gone,
and ``draw.py --fill 8``, ``--fill 9`` and ``--fill 10`` drew M154 to
M169 for the four new CSR files, the release time, the maintenance stage,
the path update, the issue pick and the forwarding search. M159, one of the rows for ``lcc_csr_counters``,
inverts the bound of a loop whose header Verible had wrapped onto a line of
its own, so the copy has no counter registers and the CSR testbench, which
presets them, does not build. It was dropped, and ``draw.py`` now skips such
a header. The table holds 151 rows.
``lcc_conn_store``, ``lcc_store_record_fields``,
``lcc_store_queue_fields`` and ``lcc_release_product`` have fewer candidate
lines than their quota and give all of them.

A row's tests column may gain a test written for it after a run, placed
first when it is the only test that can tell the fault, as
``store_release_turns`` is for M136 and ``store_last_live`` for M145.
``draw.py`` lists the tests of later rows in the same way: the scrub bench's
``store_scrub_decrease`` and ``store_scrub`` for ``lcc_store_maint``,
``store_scrub_floor`` for ``lcc_store_record_fields``, ``store_scrub`` for
``lcc_store_issue``, whose scrub port only the scrub bench drives, and the
block test ``reset_ready`` for ``lcc_top``.

Runs and kill rates
^^^^^^^^^^^^^^^^^^^

``make mutants`` runs every row against the tests of its tests column.
``make mutants-top`` runs every row against its top-level tests, in a copy
of its own under ``build/mutants/top``, and is not run in CI. The runner's
summary gives two kill rates over the rows selected: that of the unit tests
and that of the top-level suite alone, each over the rows that ran against
it, since the top-level suite guards the units' integration. ``make
mutants`` fails on any row that is not killed by its tests unless the row is
waived, and ``make mutants-top`` fails only on a row that did not run, since
a fault that the unit tests kill need not reach the ports.

CI runs only the forty rows of ``MUTANT_CI_ROWS`` in ``mk/mutants.mk`` (M01
to M43) against their tests, as before the table grew, and no top-level
run, since CI must stay within its time budget. ``make mutants`` and
``make mutants-top`` run every row unless ``MUTANTS`` selects some.

Waivers
^^^^^^^

A surviving row is waived only when a proof shows that the planted copy
cannot be told from the original. ``dv/mutants/waived.tsv`` names each
waived row, its proof and its reason. ``run.sh --prove ID`` writes the
planted copy of the file with its module renamed ``<module>_planted`` into
the copy's ``formal`` directory and runs the named SymbiYosys file there,
and ``make mutants`` runs the proof of every waived row it selects. A
waiver holds while its proof, where it ran, passes. CI does not run the
proofs.

=====  ======================================================================
Row    Proof
=====  ======================================================================
M15    ``formal/cal_ready_planted.sby``. Task miter runs the planted ready
       list against the original (NODE_WIDTH 3) from one arbitrary common
       state through a reset, with pops only of classes that are not empty,
       as the calendar's port contract and the timer wheel's fire list make
       them, and shows by induction that ready_nonempty and every pop_node
       that a pop may read agree, with the list state, the link array and
       its stages. Task quiet shows by PDR that the drain's release, the
       only append, is low in the two cycles after a reset, which the
       miter assumes.
M59    The same file. M59 sets fetch1_valid_reg at reset in place of
       fetch2_valid_reg, so its stray fetch lands a cycle later, in the
       window that the same assumptions cover.
M132   ``formal/issue_maint_tmo_planted.sby``. The miter runs the planted
       maintenance pick (``lcc_issue_maint``, 64 connections) against the
       original from a reset, with free inputs, and shows by k-induction
       that the planted wait of a timeout operation reads ``128 - w``
       where the original reads ``w`` (0 where it reads 0), that every
       other register agrees and that every output agrees.
M133   ``formal/issue_maint_cmd_planted.sby``, the same miter with the
       command's wait planted. Run on the copy of M133, the file of M132
       fails its base case, so each proof tells the two apart.
=====  ======================================================================

The miter fails on a planted copy that differs at the ports. Run with M60,
which turns the append rotation of a class backwards, it fails an
assertion at step 4.

Results
^^^^^^^

Every row of the table ran against its unit tests on the RTL of commit
f6a4cf0, which the commits after it leave unchanged. Each row ran by its
verdict target, as ``make mutants`` runs it, two rows at a time, and the
proof of each waived row ran after its row::

    make build/mutants/<id>.verdict
    make build/mutants/proof/<id>.verdict

The rows never run before (M137, M138 and M141 to M169) went first, then
the rows of the files changed since commit e80ba5c, then the rest. With ``OBJCACHE=ccache`` set, the
compiler calls of Verilator's makefile go through ccache, so each copy
reuses the objects of the modules it shares with the others. A store row
then took about a minute instead of four, on a machine shared at a load of
13 to 22 on its 8 cores. The tests were those of f6a4cf0 and the two store
tests written for M136 and M145 (below), which change no other test. M145
ran again once its test was written.

=================================  =====  =======  ======  ===========
Rows                               Rows   Killed   Waived  Not killed
=================================  =====  =======  ======  ===========
never run before                   31     30       0       1, dropped
of files changed since e80ba5c     30     30       0       0
run before, files unchanged        91     85       4       2
all rows of the table              151    145      4       2
=================================  =====  =======  ======  ===========

The runner's summary over every row, ``make mutant-summary`` (with the
verdicts of these runs under ``build/mutants``), gave::

    mutants (unit tests): 145 killed, 4 waived, 2 not killed
    kill rate, unit tests: 145 of 151 rows killed (96.0%), 0 not run, 0 not reached

which meets the 95% wanted. A waived row counts as not killed. The tests
column of a row may hold top-level tests, and five kills came from them:
M34 and M35 of ``lcc_engine_time`` and M119 of ``lcc_top``, which have no
unit testbench, and M41 and M116 of the timeout operation, which survived
``store`` and ``store_timers`` and were killed by ``top_timer_late_fire``.
Both change the next due tick of a late fire, which the store tests do
not tell apart. Without those five, 140 rows (92.7%) were
killed by unit benches alone. M38 to M41 were drawn before
``store_timers`` existed, and their columns now list it where ``draw.py``
does. M39, which had survived ``store`` and ``store_scrub`` and was killed
by ``top_timer_backoff``, ran again and is killed by ``store_timers``.
M58, which the run on an older tree left alive as a change of order, is
now killed by ``calendar_random``, whose checker finds a node released
before its drain time.

After these runs the store's bank arrays, pipelines and field groups moved
into ``lcc_store_datapath``, the issue pick lost an alias and the
forwarding search took its first hit by assignment. ``draw.py --repoint``
moved M06, M62 to M64, M134, M136 and M168 to their new lines, and those
rows with the four of ``lcc_store_forward.v`` (M03, M96, M97 and M169) ran
again on commit fdc5df0 with ``make mutants MUTANTS="..."``. All eleven were
killed.

Three rows survived their first tests and a fourth did not build.

=====  ==========================  ==============================================
Row    Change                      Outcome
=====  ==========================  ==============================================
M143   scrub port's ready raised   survived the four store tests, none of which
       on every bank but the one   drives the scrub port. Its column now lists
       issued                      ``store_scrub`` first, as ``draw.py`` does for
                                   ``lcc_store_issue``. Killed by it, whose
                                   walker checker sees a ready without a pending
                                   SCRUB
M145   last-live test of the path  every NACK may recycle the last used slot
       update inverted             that is not probing, which the
                                   specification forbids while two or more
                                   slots are used. No connection of the four
                                   store tests got there. The new test
                                   ``store_last_live`` sends the other slots of
                                   one connection probing with NACKs, NACKs the
                                   last one past BAD_LIMIT and reads the
                                   connection back against the model. Killed
                                   by it
M136   release bank rotation of    the copy starts each release pick at bank
       the issue pick turned       ``-pointer``, so after bank 0 it tries bank 3
                                   and then bank 0 again, and a release of bank
                                   1 or 2 waits while bank 0 or 3 has releases.
                                   The reset LEAD of 256 ns covers the 64 ns
                                   decision latency and the time from drain to
                                   issue with the output unstalled, so the
                                   store may take at most 192 ns of it. The new
                                   test ``store_release_turns`` builds the store
                                   at 1,024 connections, gives 248 connections
                                   of bank 0 and one of bank 2 a request each,
                                   takes four releases of bank 0 and then the
                                   one of bank 2 behind an output stall and the
                                   rest of bank 0 one a cycle, and checks each
                                   grant's release time. The RTL's longest wait
                                   was 19 ns, the copy's 487 ns. Killed by it
M159   bound of the counter loop   the copy has no counter registers and the
       inverted                    CSR testbench does not build. Dropped (see
                                   Drawing the rows)
=====  ==========================  ==============================================

Each new test takes its expected values from the interface specification
or the reference model, passes on the RTL (``make test
T="store_release_turns store_last_live"``) and fails on the planted copy.
``store_last_live`` runs 2,000 cycles of random traffic at seed 6 before
its sequence, on the store of 64 connections.

Earlier runs led to the tests below, which still kill their rows.

=====  ==========================  ==============================================
Row    Change                      Outcome
=====  ==========================  ==============================================
M94    feedback's linked flags     an insert by feedback leaves its node's
       ANDed with the insert       linked flag clear, and any feedback clears
                                   both flags, which only an open can show.
                                   The test ``store_reopen_held`` holds the
                                   focus connection's node in the testbench's
                                   calendar through feedback, a close and open,
                                   more feedback and a second close and open,
                                   which must be refused. Killed by it
M111   arrival's linked flags      the same fault on the arrival path, killed
       ANDed with the insert       by ``store_reopen_held``
M109   zero RTT_FLOOR test         the test ``store_scrub_floor`` switches the
       inverted in the readers'    class to a profile with RTT_FLOOR 5,000 ns
       srtt bounds                 after a sample of 2,000 ns and checks srtt
                                   after the next sample. Killed by it
M120   block's init_done register  the stream readies rise for one cycle right
       set at reset                after reset. The block test
                                   ``reset_ready`` reads STATUS from the first
                                   cycle after reset and checks that no ready
                                   was high before a read that still found
                                   init_done 0. Killed by it
M103   CLOSE alone completes a     the store testbench stops after 2,000
       command                     cycles of a busy port, so the row no longer
                                   runs into the wall-clock limit. Killed by
                                   ``store``
=====  ==========================  ==============================================

``store_scrub_decrease`` was written for M105, whose line is gone.
``store_reopen_held`` runs 2,000 cycles of random traffic at seed 4 before
its sequence, and ``reset_ready`` builds the block at 64 connections with
no checkers (``dv/unit/reset``).

M173 inverts the connection match of an arrival marked as earlier in the
cycle in which the arrival joins the queue of the command's bank. For that
one cycle the command's flag misses an arrival of its own connection and is
set by an arrival of another connection. The queue's search sets the flag
again from the next cycle, but by then the maintenance pick may have chosen
the command, which can then issue before the arrival. The intake bench of
``store_command_intake`` marks the arrivals that follow a command's
handshake whatever their connection, so few of them are of the command's
own. ``store_command_intake_own`` runs the same bench at seed 7 with
``+intake_own``, which draws the marked arrivals from the command's
connection, and fails if none arrives (286 do). On the planted copy the
store checker's order check stops it when a command issues ahead of such an
arrival. No test checks the other half of the fault, a command held for a
cycle after a marked arrival of another connection.

The rows not killed stay in the table with their reasons. Every proof of
a waived row ran on this tree and held.

=====  ==========================  ==============================================
Row    Change                      Reason
=====  ==========================  ==============================================
M15    ready list fetch flag set   waived on the miter of ``formal/
       at reset                    cal_ready_planted.sby``, proven
M59    the same for the first      waived on the same miter, proven
       fetch stage
M132   timeout operation's wait    survived the five store tests. Waived on
       counted down                the miter of
                                   ``formal/issue_maint_tmo_planted.sby``,
                                   proven
M133   command's wait counted      the same, for a command. Waived on
       down                        ``formal/issue_maint_cmd_planted.sby``,
                                   proven
M46    drain's oldest bank moves   a due bank of a later slot can go before an
       backwards                   earlier one when the pointer meets the load
                                   pointer. The release bound counts every
                                   node appended meanwhile, and the
                                   specification leaves the order of due nodes
                                   free, so no test from it can tell. The copy
                                   releases in another order, so no proof can
                                   waive it
M92    bank sweep counts down      the sweep clears every entry in the other
                                   order and sets init_done two cycles later,
                                   within the specification's sweep bound of
                                   ``2 * NUM_CONN + 64`` cycles
=====  ==========================  ==============================================

Rows of files that other work changes
"""""""""""""""""""""""""""""""""""""

The connection store is being split, and the issue pick and the
forwarding search tidied. The rows of those files were killed on this
tree as the table below gives. Their lines may move when that work is
merged, and such rows are re-pointed with ``draw.py --repoint`` and run
again then.

==========================  ===================================================
File                        Rows and results on this tree
==========================  ===================================================
``lcc_conn_store``          M62 killed by ``store_timers``, M63 and M64 by
                            ``store``
``lcc_issue_pick``          M06 and M134 killed by ``store``, M136 by
                            ``store_release_turns``, M178 by
                            ``store_stand_in``, M180 by ``store_port_stop``.
                            M168, the stand-in's lateness rule, and M179,
                            the lateness threshold a cycle later, survived
``lcc_store_issue``         M143 killed by ``store_scrub``
``lcc_top``                 M120 killed by ``reset_ready``
``lcc_store_forward``       M03, M96, M97 and M169 killed by ``store``
==========================  ===================================================

Top-level suite
"""""""""""""""

The top-level suite guards the integration of the units, so its kill rate
is measured on its own, beside the unit tests' rate given above. ``make
mutants-top`` first ran on every thirtieth row of the table in table order
(M33, M63, M101 and M132), after the unit runs, and killed three of the
four, with M132 waived as equivalent.

The second sample takes every fifth row of the table in table order,
starting at the second, which gives 31 rows: M02, M07, M13, M19, M24, M29,
M35, M40, M45, M50, M55, M60, M67, M74, M81, M88, M93, M101, M108, M113,
M118, M123, M128, M133, M139, M144, M149, M154, M159, M164 and M169. Of
the five offsets of that stride, this one reaches the most RTL files, 29
of the 52. The every-tenth rows among them (M02, M13, M24 and so on) ran
first, with two rows at a time, and the rest with one, from a clone of
commit f6a4cf0 under ``build/``::

    make mutants-top MUTANT_JOBS=2 MUTANTS="<rows>"

The 14 rows of the first batch took 51.7 minutes two at a time and the 13
of the second 51.1 minutes one at a time, on the shared machine at a load
of 13 to 20, most of it the builds of the whole block in the copies. A
row that survives runs all of its four to seven tests. The runner's
summary of the 31 rows gave::

    mutants (top tests): 23 killed, 1 waived, 7 not killed
    kill rate, top-level suite: 23 of 31 rows killed (74.1%), 0 not run, 0 not reached

M29 ran into the wall-clock limit of ``top_random_seed1``. The planted
copy stops answering requests, and the environment's watchdog reported it
at cycle 203,320 and the scoreboard at cycle 1,001,026, but the test went
on waiting out its own limits until the simulation was stopped at 900 s.
The environment now stops a run at 200 errors of its own and of the
scoreboard, and ``top_random_seed1`` then fails in 154 s. The survivors
were analysed from the specification, each new test passed on the
unplanted tree, and the rows ran again through the runner on the tree
with the tests.

=====  ==========================  ==============================================
Row    Change                      Outcome
=====  ==========================  ==============================================
M29    the insert credit of a      the copy hangs, see above. Killed by
       cancel taken off the        ``top_random_seed1`` with the stop at 200
       returns                     errors
M74    pace that saturates above   the pace takes PACE_MIN in place of
       2^32 - 1 set to 0           PACE_MAX once ``(srtt * y1) >> (4 + k)``
                                   passes 2^32 - 1, which needs srtt / cwnd
                                   above 65,536 ns a byte and so a window
                                   below the reset CWND_MIN. The new test
                                   ``top_pace_ceiling`` fixes the window at 4
                                   bytes and gives a 400 us sample. Killed by
                                   it, pace 328 against 6,553,600
M113   the store's timer port      a fire is taken while the one before it
       takes a fire while it       still waits to issue, and one of them is
       holds one                   lost with its node, so that connection
                                   never fires again. The timer tests have one
                                   timed connection each. The new test
                                   ``top_timer_held_fires`` lets the fires of
                                   eight connections queue behind a held
                                   output. Killed by it, with due ticks that
                                   stayed 49 ticks behind engine time
M118   timer wheel rescan places   only a node on the wheel's overflow list,
       a node due later on the     4,096 ticks or more ahead, reaches the
       due list                    rescan, and the timer tests use periods of
                                   4 to 16 ticks. The new test
                                   ``top_timer_far_due`` opens a connection
                                   with RTO_MIN 4,200 ticks. Killed by it,
                                   stopped by the timer wheel checker when
                                   the first rescan appended the node, about
                                   half way to its due tick
M144   the last live slot test     grants and probes leave on slots and
       of the path update          epochs that the model does not hold after
       inverted                    NACKs. The table gave the path update only
                                   the store's top-level tests. Killed by
                                   ``top_timer_last_live_slot`` and by
                                   ``top_timer_nack_recycle``, which now head
                                   and end its top-level tests
M50    calendar rescan count       the count belongs to the calendar's
       takes its returns off       overflow list, which holds only pacing
                                   nodes more than the coarse wheel's 67.1 ms
                                   ahead. Of the top-level tests only
                                   ``top_release_beyond_horizon`` puts a node
                                   there, and it runs under ``make
                                   test-long``. Killed by it, stopped by the
                                   calendar checker on a rescan queue that
                                   counted 15 nodes with 1 pending, at
                                   cycle 4.24 million, and it now heads the
                                   row's tests
M81    release product's valid     not killed, and not visible at the ports.
       bits set at reset           The product pipeline offers results of
                                   nothing in the first cycles after reset,
                                   while the sweep runs, no release is in
                                   flight and the store takes no operation.
                                   ``top_reset_values`` and
                                   ``top_reset_traffic`` now read the first
                                   connections of each bank back after a
                                   reset, and pass on the copy
M133   command's wait counted      waived, proven equivalent by
       down                        ``formal/issue_maint_cmd_planted.sby``,
                                   which ran with the row
=====  ==========================  ==============================================

M29 and M118 ran again on commit f6a3f95, M74, M113 and M144 on commit
6be052d and M50 on commit 8b953d9, with ``make mutants-top MUTANT_JOBS=1
MUTANTS="<rows>"``. With the first results of the other rows,
``dv/mutants/run.sh --top --summary`` over the 31 rows gave::

    mutants (top tests): 29 killed, 1 waived, 1 not killed
    kill rate, top-level suite: 29 of 31 rows killed (93.5%), 0 not run, 0 not reached

The 118 rows in neither sample have not run against the top-level suite.

The top-level tests of a row now include the new test where it is the
only one that tells the fault, and ``draw.py`` gives it to later rows of
the same file. The three new tests run in CI. On the coverage build, on
which CI runs them, ``top_timer_far_due``, ``top_timer_held_fires`` and
``top_pace_ceiling`` took 76.4, 4.2 and 0.2 s of processor time (``make
coverage T="top_timer_far_due top_timer_held_fires top_pace_ceiling"``),
and on the plain build 44.0, 2.4 and 0.1 s (``make test T=...``), which
adds about 1.4 processor-minutes to CI. ``top_timer_far_due`` needs
about 540,000 cycles, since engine time can follow ``time_ns`` at no more
than 8 ns a cycle for long and the wheel's overflow list starts 4,096
ticks ahead.

Coverage
--------

The top-level tests, every test on the ``tb_top`` harness, measure the
RTL's line and branch coverage and the test plan's cover points. CI runs
each of them once, on a coverage build, in place of its plain run. CI
leaves out top_release_beyond_horizon, top_idle_stored_times,
system_throughput_full_size, system_throughput_banks,
system_throughput_skew, system_throughput_timers,
top_timer_lossless_rates, store_long and the known failures
system_throughput_one_bank and system_noisy (``LCC_CI_LEFT_OUT`` in
``mk/test_run.mk``) to stay within its processor-time budget. The first two
need about 8.4 million cycles each, the full-size and bank-skew throughput
tests simulate 8,192 connections against the model, and the others take
two to seven minutes each on the coverage build. ``make test-long`` runs
those ten on the plain build, and the system results give their last
figures.
``coverage-summary`` checks the coverage of the tests that CI ran.
``make coverage`` runs every top-level test, those ten included, and the
same check under ``build/coverage``, and ``make coverage T="..."`` runs a
selection of them. ``make test``
keeps the plain build and runs every test. A test that passes on an
expected error, such as ``top_reset_mid_traffic_stale``, stops before the
simulator writes its coverage file, so the check leaves it out.

The coverage build adds ``--coverage-line``, ``--coverage-user`` and
``dv/coverage/coverage.vlt``, which turns line coverage off for the files
under ``dv/``, so that only the RTL's lines and the cover properties are
counted. ``LCC_COVERAGE_TOGGLE=1`` adds toggle coverage. Each test writes
``coverage.dat`` in its own directory. ``coverage-summary`` merges the files
of the selected tests with ``verilator_coverage`` into
``coverage_report/merged.dat`` in the test directory and writes the
annotated sources to ``coverage_report/annotated``. ``mk/coverage_table``
then writes the table by RTL file, the exclusions, the cover points and the
verdict to ``coverage_report/summary.txt``, and every line and branch point
not hit to ``coverage_report/missed.txt``.

Verilator's line coverage gives each point a type. The table takes the
points of type ``line`` as line points and those of type ``branch`` as
branch points, in the files under ``rtl/``. In this RTL a line point is the
body of an always block, the item of a case statement, or an arm of an if
statement that Verilator counts as a block (labelled ``block``, ``case``,
``if``, ``elsif`` and ``else``). A branch point is one of the two arms,
taken and not taken, of any other if statement or of a conditional
operator (``if``, ``else``, ``cond_then`` and ``cond_else``). Each build and
each parameter set of a module has its own copy of a point, so the table
counts the copies at one file, line, column and arm as one point, hit when
any copy's count is above 0. The line figure is the share of line points
hit among those not excluded, and the branch figure is formed the same way.

The check fails when either figure is below ``COVERAGE_MIN`` (90%), when a
selected test left no coverage file (as a test that times out does), on a
stale exclusion, on an excluded point that a test hit, and on a cover point
that no test hit.

Exclusions
^^^^^^^^^^

``dv/coverage/exclusions.tsv`` lists the points that no input can reach,
one row each, with a header row. Only such points are excluded. A point
that the tests miss but that an input could reach stays counted.

=======  ==================================================================
Column   Meaning
=======  ==================================================================
file     RTL file
kind     ``line`` or ``branch``
arm      the point's label (``case``, ``else``, ``cond_then`` and so on),
         or ``*`` for every point of that kind on the line
text     text that occurs on exactly one line of the file, which names the
         line
reason   why no input reaches the point
=======  ==================================================================

An exclusion is stale, and fails the check, when its text is missing from
the file or occurs on more than one line, or when the line holds no point
of that kind and arm. The three exclusions are the default items of the
two case statements over the 16 profile words in ``lcc_csr_profiles.v``,
whose 4-bit index takes no other value, and the default item of the timer
wheel's walk state case, whose 3-bit state register holds only its six
named states after reset.

Cover points
^^^^^^^^^^^^

``dv/checkers/lcc_top_cover.sv`` holds the test plan's cover points as
``cover property`` statements and is bound to ``lcc_top``. It sees only
the block's ports. It pairs each AXI4-Lite write address with its data and
each read address with its data in order, so that it can name the register
of an access. The summary lists every cover point with its hits summed over
the builds.

======================================  ======================================  ==============================
Cover point                             Seen at the ports                       Reached by
======================================  ======================================  ==============================
grant_record, probe_record              a grant or probe record taken           random_*, timer_probe_format
reject_range to reject_closed           a reject record with each of the        reject_intake, reject_pending,
                                        eight reasons                           reject_window, reject_closed
grant_output_stalled                    grant output valid and not ready        random_*, long_backpressure
time_step_while_stalled                 ``time_ns`` steps forward by more than  long_backpressure
                                        2^17 ns while the output is stalled
request_stalled, feedback_stalled       request or feedback valid and not       random_*, system tests
                                        ready after the first ready cycle
request_in_first_ready_cycle,           a request or feedback taken in the      reset_traffic
feedback_in_first_ready_cycle           first ready cycle after reset
reset_with_requests_unanswered          reset asserted while requests are       reset_traffic
                                        unanswered
requests_back_to_back                   two requests of one connection taken    back_to_back, system tests
                                        in consecutive cycles
feedback_ack, feedback_ecn,             feedback of each type, of a reserved    random_*, ecn_decrease,
feedback_nack, feedback_reserved_type,  type, and for a connection at or above  trim_recycle, fb_validation
feedback_range                          NUM_CONN
feedback_with_grant_same_connection     feedback and a grant of one connection  fb_grant_same_cycle
                                        taken in the same cycle
feedback_echo_before_wrap               an echo above ``time_ns[31:0]`` less    fb_timestamp_wrap
                                        than 2^31 ns old, so taken before the
                                        low 32 bits wrapped
feedback_echo_future                    an echo 2^31 ns or more old, which is   fb_validation
                                        ahead of the time
feedback_echo_now                       an echo equal to ``time_ns[31:0]``,     rtt_floor
                                        a zero RTT sample
time_forward_step, time_backward        ``time_ns`` steps forward by more than  time_forward_step,
                                        2^17 ns, or backward, after the first   time_backward_credit
                                        ready cycle
command_open, command_close,            CMD_CTRL written with each op           open_close_read
command_read, command_op_zero
command_refused                         CMD_STATUS read with refused set        open_close_read
profile_apply, profile_apply_refused    APPLY written, STATUS read with         profile_swap, apply_refused
                                        apply_refused set
write_partial_strobes, write_read_only  a write with some strobes low, a write  reset_values
                                        to ID, CONFIG or STATUS
write_error_response,                   SLVERR on a write or a read             reset_values
read_error_response
counter_clear                           a write to a counter                    apply_refused
read_parked_connection                  CONN_DATA0 read of an open PARKED       parked_wake, reject_pending
                                        connection
read_timer_backoff                      CONN_DATA9 read with a backoff above 0  timer_backoff
counter_tx_range to                     each of the 30 error counters read      the end-of-test counter check;
counter_scrub_skipped                   above 0                                 SCRUB_SKIPPED in scrub_busy
======================================  ======================================  ==============================

Several conditions of the plan cannot be seen at the ports, and the cover
points do not claim them. The release time field carries only the low 19
bits of the release, so a release beyond the coarse wheel
(release_beyond_horizon) and the calendar's overflow list are not seen. A
close with a scheduled node is seen only through STALE_NODE. The
feedback window latency (latency_probe) is an internal strobe, a
back-to-back ENQ and REL reaches the store from two request handshakes that
the ports show only as requests_back_to_back, and a late timer fire, the
timer wheel's overflow walk and the reciprocal's error are inside the block.
These are checked by the tests named in the tables above and by the unit
testbenches.

Results
^^^^^^^

The last ``make -j2 coverage`` ran every top-level test on the present
tree, the two longest in a second run with ``T`` set to them.
system_noisy failed as it does without coverage (known failures), and its
coverage is counted. After the three excluded line points, 435 of 442 line
points (98.4%) and 889 of 916 branch points (97.1%) were hit, and each of
the 73 cover points was hit at least once. Without
top_release_beyond_horizon and top_idle_stored_times the figures were 98.0% and 94.9%, since the first
alone reaches the calendar's overflow list and cascade. Before
top_apply_refused and top_scrub_busy were added, profile_apply_refused,
counter_apply_refused, counter_clear and counter_scrub_skipped were never
hit.

=============================  =====  ============  ============
Unit                           Files  Lines         Branches
=============================  =====  ============  ============
pacing calendar                7      66/67 99%     225/232 97%
timeout tracker                3      47/52 90%     122/134 91%
connection store               11     128/128 100%  243/248 98%
feedback arithmetic            6      18/18 100%    76/78 97%
transmit path                  7      73/73 100%    88/88 100%
CSR                            1      72/73 99%     77/78 99%
engine time and scrub          2      15/15 100%    18/18 100%
skid, FIFO, RAM wrapper, top   5      16/16 100%    40/40 100%
=============================  =====  ============  ============

``lcc_timer_wheel.v`` is lowest. It has 19 of 24 line points and 44 of 56
branch points, because the walk of its overflow list never runs in a top-level test. The timer wheel's unit
testbench places nodes beyond the wheel's span (timer_wheel_overflow), but
unit tests are not part of this measurement. Among the other points missed
are a read of CMD_CONN, a saturated error counter, a profile with an
RTT_FLOOR of 0 or a CWND_MIN below 64, and three arms of the calendar
engine's search for the lowest set bit of four. The first four need inputs
that no top-level test makes. No missed point is excluded, since none was
shown unreachable. Every point missed is listed in ``missed.txt``.

Run time
^^^^^^^^

On the coverage build the top-level tests take more time than on the plain
build. top_release_beyond_horizon took 1,448 s and top_idle_stored_times
1,405 s of processor time on the present tree (1,057 s and 993 s before
the last store changes), against 638 s and 473 s for plain runs of the same
tests on the shared machine before those changes, and top_random_seed1 took 27 s against 21 s of
wall time. A test on the coverage build therefore gets twice its time-out.

One CI run, ``make -k -j6 --output-sync=target ci`` with every top-level
test on the coverage build, took 69.9 minutes of wall time and 120 minutes
of processor time, on a machine shared with other builds and two synthesis
runs at a load of 15 to 23. In it top_release_beyond_horizon and
top_idle_stored_times timed out at 1,800 s, before the time-out on the
coverage build was doubled. The other 72 top-level tests gave 97.9% of line
points and 94.8% of branch points and hit every cover point. CI therefore
runs those two tests on the plain build, and its coverage check takes the
other top-level tests, which pass it without them (Results).

Known failures
--------------

system_noisy judges Jain's index twice, from the start of the run and from
the black hole. Each time the index must reach 0.9 in a window that ends
within 50 RTTs, and every later window must stay at or above 0.9 until the
black hole or the end of the run. The windows between the black hole and
the recovery are printed with their index and the bottleneck's use and are
not judged. ``make test T=system_noisy SEED=n`` and ``make test
T=system_dead_path SEED=n`` run the network tests with seed n in place of
their own.

With the dormant slot checks, system_noisy passes at its own seed, 3, and
at seeds 5 and 7, and fails at seeds 4 and 6, where the window of RTTs 55
to 60 falls to 0.8752 and 0.8484 after a first window at 0.9360 and 0.9391
had counted as the recovery.
system_dead_path passes at seeds 3 to 7 with no data packet on the dead
path after three timer periods.

Design review coverage
----------------------

Each row of the design review is covered at the top level by the test
below, or is not built in this release.

===  ==============================================================
Row  Top-level test
===  ==============================================================
R1   system_throughput_timers
R2   top_time_forward_step, top_idle_stored_times,
     top_forward_step_traffic; each scrub rule at its stale age in the
     store unit test store_scrub
R3   top_profile_swap, top_reject_window, top_random_* (apply with
     traffic)
R4   not built at the top level (no class weight test)
R5   top_close_reopen_stale
R6   not built at the top level (no crowded slot test)
R7   top_latency_probe
R8   not built (a layout fact, no test)
R9   not built at the top level (no crowded slot test)
R10  top_back_to_back
R11  system_dead_path, system_noisy (see the known failures)
R12  top_timer_path_check
R13  top_long_backpressure
R14  top_timer_lost_bytes
R15  top_reject_window
R16  top_rtt_floor
R17  top_ecn_decrease
R18  top_timer_recycled_probe, top_timer_timed_out_slot,
     top_timer_nack_recycle, top_timer_stale_ack
R19  top_latency_probe (runs of one connection back to back)
===  ==============================================================

Not covered
-----------

The model does not predict the slot chosen by the selection LFSR. It checks
only that the slot is used and has a score. The exact paced release is not
required while the output has stalled, and its 200 ns insert allowance is
the environment's choice, since the specification gives no bound.
