Design review
=============

The plan of the block was reviewed before design work by reviewers who had
no part in it and who were given only the requirements and the plan. They
worked concrete cases through it and reported faults that they could show.
A second reading of the plan and the requirements added rows R14 to R19.
Two later changes, the reset register at the top level and the wait of a
connection command for earlier requests still in the intake, were given
in the same way to a reviewer who had no part in them, which added rows
R20 to R25. Nothing was run for any review; the cases were worked by hand.

Each row gives the failing case, its severity, the fix (or why there is
none yet) and the test or run that covers it. A row whose test does not
exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - Every connection in flight with a 40 us RTO: timer nodes fired about 0.45 a cycle and each took a pacing-drain slot, so grants and feedback fell to about 0.55 a cycle.
     - high
     - Timers have their own wheel (lcc_timer_wheel) and run as timeout operations on the store's maintenance client, which takes idle bank cycles and after 14 cycles takes its bank. The specification states the largest timer rate, one fire in 32 cycles, and the RTO_MIN floor at each NUM_CONN.
     - system_throughput_timers, with every timer armed at the floor. It fails, as the README's known issues say.
   * - R2
     - A connection idles 3 s, or engine time steps forward 3 s. Stored 32-bit times then look 1.3 s in the future and the next grant waits that long.
     - high
     - SCRUB operations visit every connection once in 16 x NUM_CONN cycles and raise a stale next_release or last_decrease, or clear an expired minimum window. Engine time follows a forward step with a credit of 2^17 ns that grows by 8 ns a cycle, so it advances at most 1,180,152 ns between two visits at 8,192 connections.
     - store_scrub (each rule at its stale age, READ of stale values, a busy connection skipped), top_time_forward_step (a 2^32 ns step followed through the credit, TIME_STEP_LIMITED), top_idle_stored_times and top_forward_step_traffic (idle connections and a 2^33 ns step under traffic, against the reference model), top_backward_step_traffic.
   * - R3
     - A profile apply lowers the minimum window below a queued request, or the maximum window. The stored cwnd stays out of bounds and a connection with nothing in flight parks forever.
     - high
     - Every operation clamps the cwnd, pace and srtt it reads to its profile. REL rejects a head longer than cwnd when inflight is 0 (WINDOW).
     - top_profile_swap, top_reject_window
   * - R4
     - A class weight of 0, or a full per-class ready FIFO, stalled the drain for every class. Under overload the weights had no effect.
     - high
     - Per-class ready lists linked through a ready-link array in the calendar. An apply of weight 0 is refused.
     - txpath_wrr (shares of two oversubscribed classes), calendar_pops, csr_apply (weight 0 refused)
   * - R5
     - Close then open while the pacing node is 1.3 ms ahead. Re-using the linked node delays the new connection; clearing the flag relinks a node still in a list.
     - medium
     - Two pacing nodes per connection, picked by an incarnation bit. A stale node is dropped when due. Open is refused only while the node it would use is held.
     - top_close_reopen_stale, store unit test
   * - R6
     - Calendar arrays at 1R1W had no bandwidth to cascade a crowded coarse slot, and the fine head table needed about 1.9 reads a cycle.
     - high
     - Per-array port budget for one insert, one release and the cascade each cycle, heads of the current and next slot in registers.
     - calendar_crowded_coarse, calendar_random (release bound asserted in the calendar checker)
   * - R7
     - The 12-cycle feedback-to-window budget had no room for a lost issue cycle or a same-connection hold.
     - high
     - Stateless checks in the skid stage, the law beside the estimators on pre-event values, 9 cycles without waiting.
     - system_throughput (maximum latency over every event)
   * - R8
     - The record as first listed needed over 300 bits plus a 256-bit path row.
     - medium
     - Record of at most 192 bits, with the queue entry, path row and pacing words in separate arrays read in the same op slot.
     - Record layout in the architecture manual. The timeout tracker's fields take the record to 350 bits, over the budget of 256, as the README's known issues say. The record table is in the connection store manual.
   * - R9
     - With a registered RAM output, a slot's list drains at one node every two cycles.
     - high
     - Slots split into sub-lists by node index, drained in rotation.
     - calendar_crowded
   * - R10
     - ENQ of B and REL of head A one cycle apart: REL reads A's stale link, B is lost and another node is granted twice.
     - high
     - ENQ writes the pool link at a fixed early stage that precedes every read of it by a later REL.
     - top_back_to_back, store unit test. The formal proof of the forwarding slots (make formal) does not cover the pool link array, whose ordering holds by construction.
   * - R11
     - A blackholed slot at score 0 is skipped, so it is never charged again and never recycled.
     - medium
     - A slot is charged for a grant that stays exposed and for each of its own probes that goes unanswered, whatever its score, so a blackholed slot is timed out, probed on its epoch and recycled after BAD_LIMIT charges. A timed-out or checked slot is marked probing at once and carries no data until the probe of a later fire is acknowledged. A slot that carries no grant for a period becomes dormant and is checked at the next fire unless it has had feedback since, so a dead slot first drawn late leaves the draw by the third fire.
     - top_timer_recycled_probe, top_timer_timed_out_slot, top_timer_silent_slot and top_timer_late_ack_marks, and system_dead_path and system_noisy for the whole loop.
   * - R12
     - A grant sent just before a timer fire times out a healthy slot.
     - medium
     - A slot times out only for a grant placed before the previous fire and not acknowledged since. Such a grant is at least one period old, which is at least one srtt unless RTO_MAX caps the period. A slot that carries no grant is checked by a probe on its own entropy and keeps its epoch while the probe is answered.
     - top_timer_path_check, top_timer_lossless_rates
   * - R13
     - The 19-bit release time wraps when the output is stalled for more than 2^18 ns.
     - low
     - The specification states that the field holds low bits and when it is ambiguous. After a forward time step the field also lags the transport's clock by the part of the step that engine time has not yet followed (Engine time).
     - top_long_backpressure. No test yet holds a release across the lag after a forward step.
   * - R14
     - Bytes lost without any feedback stay in inflight while other paths keep ACKing, so the window shrinks for good.
     - high
     - Inflight kept in two timer-period buckets, the older written off at each fire.
     - top_timer_lost_bytes, top_timer_late_ack
   * - R15
     - A parked connection whose head exceeds a lowered window when inflight reaches 0 is never released.
     - high
     - ENQ, REL and FB schedule a connection whenever requests are pending and inflight is 0; REL then grants or rejects WINDOW.
     - top_reject_window
   * - R16
     - One near-zero RTT sample becomes the windowed minimum, and the outlier filter then rejects every genuine sample.
     - high
     - A sample below the floor is dropped and counted without touching the minimum or srtt.
     - top_rtt_floor, fbmath_delay
   * - R17
     - An ECN mark below the delay target enlarges the window, because the delay excess was negative.
     - high
     - The delay excess is max(0, srtt - target), and an event that decreases makes no increase.
     - top_ecn_decrease, fbmath_law
   * - R18
     - Recycled slots put traffic back on a dead path, since a new entropy can lead there again.
     - medium
     - A slot recycled by the timer or by NACKs restarts at score 0 with its probing mark and gets its initial score only from an unmarked ACK whose echo is the release time of the last active fire's probe, so a late ACK of an older epoch does not count. ECN marks lower the score but do not recycle, and the last live slot of several is not recycled, so data is not spread over unverified epochs.
     - top_timer_recycled_probe, top_timer_nack_recycle, system_dead_path
   * - R19
     - A run of same-connection feedback records exceeds 12 cycles through two-cycle holds and bank waits.
     - high
     - No same-connection hold for feedback: every field that feedback updates is a one-cycle recurrence forwarded stage to stage, and feedback is accepted only while at most one record waits for its bank.
     - system_throughput (maximum latency over every event)
   * - R20
     - A connection holds every request pool node, and a further request of its own waits in the intake for one. A READ or CLOSE of that connection waits for the request, and the command held every release of its connection, so no node was ever freed and the intake stayed blocked for every connection.
     - high
     - Releases of the command's connection wait behind it only once no earlier request of its connection is left in the intake, so its releases free the node that the request waits for.
     - top_command_intake (holding case)
   * - R21
     - A counted request that moves from the request skid into the ENQ buffer, for instance once a pool node is freed, must stay counted, or an OPEN issues ahead of a request sent while its connection was closed.
     - high
     - The intake counts the skid and the ENQ buffer apart, with a flag per entry for the command's connection, and moves a counted request with its flag from the skid to the buffer. Only an intake reject or an arrival in a client queue leaves the count.
     - top_read_behind_pool, top_command_intake (pool case), txpath_admit
   * - R22
     - With the output held, another connection's requests fill the intake. A READ of an idle connection waited for them, far past the 100-cycle start bound that excuses only its own connection's held requests.
     - medium
     - The command waits only while a request of its own connection, compared on every connection bit, is still in the intake.
     - top_command_intake (idle case)
   * - R23
     - A request leaves the skid or the ENQ buffer, or leaves as an intake reject, in the cycle of the command's handshake. Counted from the occupancy before that cycle, the count stays at one with the intake empty, and the command never issues.
     - medium
     - The count is loaded from the entries that remain after the moves of the handshake cycle, and an arrival that enters its client queue in that cycle is counted by the store itself.
     - txpath_admit (counts against the bench's model), store_command_intake
   * - R24
     - An AXI4-Lite write whose address is taken in the cycle before rst rises and whose data comes after it. The reset dropped the address, the port took the data alone and paired it with the next write's address, and the master waited for a response that never came.
     - medium
     - The port takes a write's address and data only together, in a cycle in which both valids are high and rst is low, so a write is never half taken.
     - reset_axil_split, csr_registers
   * - R25
     - BVALID and RVALID are registers, so a response stayed valid in the cycle in which rst rose, and a master could complete it while the block was in reset.
     - low
     - Both valids are gated with rst like the readies.
     - reset_axil_split, csr_registers (reset with responses waiting)
