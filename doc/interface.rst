Lermano-CC interface specification
==================================

Lermano-CC is a congestion-control and pacing engine that sits beside a NIC's
reliable transport. The transport offers one request per packet on
``s_axis_txreq``. The engine queues each request in its connection's FIFO,
admits it when the connection's window has room, releases it at its pacing
time on a path chosen for the connection, and answers with a grant record on
``m_axis_txgnt``. Feedback records on ``s_axis_fb`` update the connection's
delay, ECN and window state and its per-path scores. A request that cannot be
served is answered by a reject record on the same output, so every accepted
request is answered exactly once.

This document is the contract seen at the ports and registers. It is complete
enough to write a transaction-level reference model from it. The
microarchitecture is described in the architecture manual.

Parameters
----------

=============  =======  ================================================
Parameter      Default  Meaning
=============  =======  ================================================
NUM_CONN       8192     connections, a power of two from 64 to 8192
NUM_PATHS      16       path slots a connection, 1 to 16 (1 if MP_EN=0)
NUM_REQ        4096     request pool nodes, a power of two from 64 to 4096
MP_EN          1        multipath spraying and path selection
TRIM_EN        1        trim (NACK) handling
=============  =======  ================================================

The place-and-route build uses NUM_CONN = 1024, NUM_PATHS = 8 and
NUM_REQ = 1024.

Ports
-----

All ports are synchronous to ``clk``. Streams follow the AXI4-Stream valid and
ready rules: a source holds ``tvalid`` and ``tdata`` stable until ``tready``.

==========================  ===  =====  =======================================
Port                        Dir  Width  Description
==========================  ===  =====  =======================================
clk                         in   1      clock, 2.2 ns
rst                         in   1      synchronous reset, active high
time_ns                     in   64     NIC time in nanoseconds
s_axis_txreq_tvalid         in   1      request valid
s_axis_txreq_tready         out  1      request ready
s_axis_txreq_tdata          in   64     request record
m_axis_txgnt_tvalid         out  1      grant valid
m_axis_txgnt_tready         in   1      grant ready (may be held low)
m_axis_txgnt_tdata          out  64     grant, probe or reject record
s_axis_fb_tvalid            in   1      feedback valid
s_axis_fb_tready            out  1      feedback ready
s_axis_fb_tdata             in   128    feedback record
s_axil_awvalid              in   1      AXI4-Lite write address valid
s_axil_awready              out  1      AXI4-Lite write address ready
s_axil_awaddr               in   12     byte address
s_axil_awprot               in   3      ignored
s_axil_wvalid               in   1      write data valid
s_axil_wready               out  1      write data ready
s_axil_wdata                in   32     write data
s_axil_wstrb                in   4      byte strobes
s_axil_bvalid               out  1      write response valid
s_axil_bready               in   1      write response ready
s_axil_bresp                out  2      write response
s_axil_arvalid              in   1      read address valid
s_axil_arready              out  1      read address ready
s_axil_araddr               in   12     byte address
s_axil_arprot               in   3      ignored
s_axil_rvalid               out  1      read data valid
s_axil_rready               in   1      read data ready
s_axil_rdata                out  32     read data
s_axil_rresp                out  2      read response
==========================  ===  =====  =======================================

Engine time
-----------

Engine time ``E`` is the block's own copy of ``time_ns``. It never moves
backward, and it follows a large forward step of ``time_ns`` in bounded
increments, so that the scrub can keep the stored times of every connection
within range (see Scrub). The increments are limited by a step credit ``K``
of at most 2^17 ns, which grows by 8 ns in every cycle and is spent by every
advance of ``E``.

After reset ``E`` is 0 and ``K`` is 2^17. In every later cycle ``t``, with
``s = time_ns(t-1) - E(t-1)``:

1. If ``time_ns(t-1)`` is less than ``E(t-1)``, then ``E(t) = E(t-1)``,
   ``K(t) = min(2^17, K(t-1) + 8)`` and TIME_BACKWARD increments.
2. Otherwise, if the step is unbounded in cycle ``t-1`` (below), then
   ``E(t) = time_ns(t-1)`` and ``K(t) = K(t-1)``.
3. Otherwise the advance is ``a = min(s, K(t-1))``, ``E(t) = E(t-1) + a``
   and ``K(t) = min(2^17, K(t-1) - a + 8)``. TIME_STEP_LIMITED increments
   when ``a`` is less than ``s``.

The step is unbounded in every cycle before the first cycle after reset in
which ``s_axis_fb_tready`` is 1, so ``E`` takes up the NIC's time at once
during the reset sweep, when no connection is open. The bound applies from
that first cycle on, whatever ``s_axis_fb_tready`` does later. ``E32``
denotes the low 32 bits of ``E``.

While ``time_ns`` advances by less than 8 ns a cycle, ``K`` stays at 2^17
and ``E(t)`` equals ``time_ns(t-1)``. A forward step of ``S`` ns is taken
up to 2^17 ns at once, and the rest at 8 ns a cycle, so ``E`` trails
``time_ns`` until the difference is made up. At 2.2 ns a cycle the gap
closes by about 5.8 ns a cycle, and a step of one second is followed in
about 0.38 s. Meanwhile every operation uses ``E`` as its time:

- Echoed timestamps taken from the NIC's clock after the step lie ahead of
  ``E``, so their samples are dropped with FB_TS_FUTURE until ``E`` has
  caught up.
- Grants carry release times of ``E``, so the release time field lags the
  transport's clock by the remaining gap, and it is ambiguous once that gap
  exceeds 2^18 ns (see Grant).
- Pacing follows ``E``, which runs up to 8 / 2.2 times as fast as the
  NIC's clock while it catches up, so paced connections send faster than
  their pace by that factor meanwhile.

Each operation takes ``E`` at a fixed point as its time ``T``:

==========  ==========================================================
Operation   Time ``T``
==========  ==========================================================
FB          ``E`` in the cycle after the ``s_axis_fb`` handshake
ENQ         ``E`` in the cycle in which the arrival operation issues,
            at the earliest in the fourth cycle after the
            ``s_axis_txreq`` handshake, with no upper bound (see Request
            arrival)
REL         ``E`` in the cycle in which the release operation issues,
            which lies between the moment its pacing node became due and
            the grant's handshake on ``m_axis_txgnt``
CMD         ``E`` in the cycle after the CMD_CTRL write that starts it
SCRUB       ``E`` in the cycle in which the SCRUB operation issues
==========  ==========================================================

Records
-------

Request (``s_axis_txreq_tdata``, 64 bits)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

=====  ==========  ======================================================
Bits   Field       Meaning
=====  ==========  ======================================================
12:0   connection  connection index
26:13  length      packet length in bytes
29:27  class       traffic class, must equal the connection's class
63:30  reserved    ignored
=====  ==========  ======================================================

Grant (``m_axis_txgnt_tdata``, 64 bits)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

=====  ============  ====================================================
Bits   Field         Meaning
=====  ============  ====================================================
1:0    kind          0 grant, 1 probe, 2 reject (3 is never sent)
14:2   connection    connection index of the request
30:15  entropy       path entropy for a grant or probe; for a reject, bits
                     22:15 hold the reason code and bits 30:23 are zero
44:31  length        length of the request
63:45  release time  low 19 bits of the release time in ns; zero in a
                     reject
=====  ============  ====================================================

The release time field carries only low bits. A grant that waits more than
2^18 ns behind a stalled output therefore cannot be told from one that is
2^19 ns later. The transport resolves the field against its own clock, which
is correct while the output is stalled for less than 2^18 ns.

A probe record tests a path slot for the timeout tracker. It carries length
0, the entropy of the slot, and in its release time field the low bits of
``T + 64`` of the timeout operation that sent it (see Timeout tracker).

Reject reasons
^^^^^^^^^^^^^^

====  =========  ===========================================================
Code  Name       Cause
====  =========  ===========================================================
1     RANGE      connection index at or above NUM_CONN
2     LENGTH     length 0 or above 9,216 bytes
3     INACTIVE   connection not open when the request reaches its queue
4     CLASS      request class differs from the connection's class
5     OVERSIZE   length above the class's minimum window (CWND_MIN)
6     PENDING    the connection already holds PENDING_LIMIT requests
7     WINDOW     head request longer than cwnd while nothing is in flight
8     CLOSED     request flushed by a close command
====  =========  ===========================================================

RANGE and LENGTH are decided at intake, RANGE first. The others are decided
in the connection's queue in the order INACTIVE, CLASS, OVERSIZE, PENDING.
Each reason increments its own error counter.

Feedback (``s_axis_fb_tdata``, 128 bits)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

========  =============  =================================================
Bits      Field          Meaning
========  =============  =================================================
12:0      connection     connection index
20:13     generation     generation echoed from the grant's connection
24:21     path           path slot the acknowledged packets used
27:25     type           0 ACK, 1 ECN-echo, 2 NACK (trim), 3 to 7 reserved
47:28     acked bytes    bytes acknowledged (ACK, ECN) or trimmed (NACK)
55:48     acked packets  packets acknowledged
63:56     ECN count      packets among them that carried an ECN mark
95:64     echo           echoed transmit timestamp, ns, 32 bits
127:96    reserved       ignored
========  =============  =================================================

An ECN-echo record is processed as an ACK whose ECN count is at least 1.
It therefore always counts as marked for the path score, even with 0 acked
packets, when it gives no ECN sample.
A NACK reports trimmed bytes. They leave inflight, but they are not
acknowledged, so they give no additive increase, no RTT sample and no ECN
sample.

Feedback validation
-------------------

Checks run in this order. A check marked *event* drops the whole event. A
check marked *sample* drops only the RTT sample, and the rest of the event
proceeds. Every failed check increments its own counter.

==  ================  =======  ==============================================
#   Counter           Drops    Condition
==  ================  =======  ==============================================
1   FB_RANGE          event    connection at or above NUM_CONN
2   FB_TYPE           event    type 3 to 7
3   FB_TRIM_DISABLED  event    type NACK when TRIM_EN is 0
4   FB_TS_FUTURE      sample   ``d = (E32 - echo) mod 2^32`` is 2^31 or more
5   FB_TS_OLD         sample   otherwise, ``d`` at or above RTT_HORIZON
6   FB_INACTIVE       event    connection not open
7   FB_GENERATION     event    generation differs from the connection's
8   FB_PATH           event    path at or above the class's PATH_COUNT (with
                               MP_EN = 0, any path other than 0)
9   FB_ACKED_CLAMP    none     acked bytes above inflight: clamped to inflight
10  RTT_FLOOR         sample   ``d`` below ``max(RTT_FLOOR, 1)``
11  RTT_OUTLIER       sample   ``d`` above OUTLIER times the windowed minimum
==  ================  =======  ==============================================

Checks 4 and 5 apply only to ACK and ECN types, since a NACK carries no
sample. Checks 4 and 5 are made once an event is known not to fail 1 to 3,
and checks 6 to 11 once it is known not to fail 1 to 8. A sample dropped by 4
or 5 is not tested again by 10 or 11. A sample of 0 is always below the
floor.

Connection state
----------------

Each connection holds the state below. The reference model keeps exactly
these fields. The CSR block reads them back through the READ command.

==============  =====  ===================================================
Field           Bits   Meaning
==============  =====  ===================================================
active          1      connection is open
generation      8      incremented by every open and every close
class           3      traffic class
incarnation     1      flipped by every open
state           2      0 IDLE, 1 SCHEDULED, 2 PARKED
pending         12     queued requests
cwnd            22     window in bytes
inflight        22     granted bytes not yet acknowledged or trimmed
ai_count        22     bytes counted towards the next additive increase
srtt            24     smoothed RTT, unsigned Q20.4 ns; 0 means no sample
min_rtt         20     windowed minimum RTT in ns; 0 means no sample
min_start       16     bits 25:10 of ``E`` when the minimum window started
ecn_fraction    16     marked fraction, Q0.16
last_decrease   14     bits 23:10 of ``E`` at the last decrease, in ticks
                       of 1,024 ns
next_release    32     bits 31:0 of the earliest next release time, ns
pace            32     pacing interval, unsigned Q16.16 ns per byte
path slot i     16     score 4, epoch 4, dormant 1, exposed 1, heard 1,
                       one unused bit that stays 0, bad count 3,
                       probing 1, for i below NUM_PATHS
==============  =====  ===================================================

The timeout tracker adds these fields, 135 bits in all beside the
``dormant``, ``exposed`` and ``heard`` marks, which are bits 8, 9 and 10 of
each path slot. READ returns all of them except ``probed`` and
``dormant``, with ``exposed`` and ``heard`` gathered from the path slots.

==============  =====  ===================================================
Field           Bits   Meaning
==============  =====  ===================================================
inflight_old    22     inflight bytes in the old bucket
boundary        32     ``T[31:0] + 64`` of the last active fire
boundary_old    32     ``boundary`` of the active fire before it
fire_count      2      active fires since open or the last idle fire,
                       saturating at 2
due             20     tick of the next fire
backoff         3      timer backoff exponent
progress        1      bytes acknowledged since the last fire
probe_next      4      first slot looked at for the next slot probe
carried         16     per slot, a grant since the last fire
exposed         1      per slot, in bit 9 of the path slot, a grant
                       before the last fire and no feedback on it since
heard           1      per slot, in bit 10 of the path slot, feedback
                       since the last fire on a grant sent since that
                       fire
probed          1      the last active fire probed slot
                       ``probe_next - 1`` by rule 5b
timer linked    2      per incarnation, the timer node is in the wheel or
                       on its way to a timeout operation
==============  =====  ===================================================

All connections are closed after reset, with generation 0 and every other
field 0.

Bounds seen by an operation
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every operation first reads the stored values through its class's active
profile, so a profile change takes effect at the next operation:

- ``cwnd_eff = min(CWND_MAX, max(CWND_MIN, cwnd))``
- ``pace_eff = min(PACE_MAX, max(PACE_MIN, pace))``
- ``srtt_eff = srtt`` if srtt is 0, else ``max(srtt, 16 * max(RTT_FLOOR, 1))``

Operations below use only these values. An operation that writes cwnd, pace
or srtt writes its result, which is itself within the bounds.

Scrub
^^^^^

Stored times hold only low bits of engine time, so a stored time that falls
too far behind ``E`` would compare as if it lay in the future. The scrub
prevents this by visiting every connection once per pass with a maintenance
operation (SCRUB) that raises each stale stored time to the oldest value
that still compares correctly.

The scrub starts at connection 0 when the reset sweep ends. The SCRUB of
connection ``c`` becomes pending ``16 * c`` cycles after the start of a
pass, and a pass lasts ``16 * NUM_CONN`` cycles, after which the next pass
starts at connection 0. A pending SCRUB issues when no operation of its
connection is in flight, in the same sense as a connection command, and when
the maintenance client is free, which commands and timeout operations take
first (see Timer rate and RTO_MIN floor). A CLOSE that has closed its
connection does not hold the SCRUB while it flushes its rejects. A pending
SCRUB holds no other operation. It takes its bank when no other operation
does, and once it has been pending for 32 cycles it takes it from grant work
and feedback, except that a feedback record can keep the bank from it in at
most two cycles in a row (see Ordering). It can start to issue until 61
cycles after it became pending, and then issues at most 3 cycles later. A
SCRUB that has not issued 64 cycles after it became pending is dropped,
SCRUB_SKIPPED counts it, and the connection is next visited one pass later.
A SCRUB whose connection has no operation in flight during its 64 cycles is
never dropped while the timer rate is within its limit.

A SCRUB runs at time ``T`` and changes nothing in a closed connection. In
an open connection it applies these rules, each to the stored value before
the SCRUB:

==================  ===============================  ==================  =============================
Field               Age ``a``                        Stale when          Change
==================  ===============================  ==================  =============================
next_release        ``(T[31:0] - next_release)``     ``2^30 <= a``       ``next_release =``
                    ``mod 2^32``                     ``< 2^31``          ``(T[31:0] - 2^30) mod 2^32``
last_decrease       ``(T[23:10] - last_decrease)``   ``a >= 2^12``       ``last_decrease =``
                    ``mod 2^14``                                         ``(T[23:10] - 2^12) mod 2^14``
min_rtt             ``(T[25:10] - min_start)``       min_rtt above 0     ``min_rtt = 0``
                    ``mod 2^16``                     and ``2^15 <= a``
                                                     ``< 2^16 - 2^8``
==================  ===============================  ==================  =============================

Every other field, and every field not stale, keeps its value. A SCRUB that
changes at least one field increments SCRUB_RAISED. Since OPEN sets
last_decrease 2^13 ticks in the past, the first visit after an OPEN raises
it, and so does every visit to a connection that has not decreased its
window in the last 2^12 ticks.

No operation's result depends on the scrub while the limits below hold. A
raised next_release still lies before the time of every later operation, so
``max(next_release, T)`` and ``max(next_release, T + 64)`` give ``T`` and
``T + 64`` as they would with the stale value. A raised last_decrease is
still at least 2^22 ns old by the age of the control law, which exceeds
``(srtt_pre >> 4) + 1023``, so the connection stays eligible for a
decrease. A
window of 2^15 units or more has expired for every MIN_WINDOW of at most
2^15, and min_rtt 0 expires it as well. A model can therefore keep
next_release, last_decrease and min_start as untruncated times,
last_decrease as a multiple of 1,024 ns, compare them without wrap, and
leave the scrub out.

A READ at time ``T`` of an open connection applies the same rules to the
values it returns, without storing them. A READ of a closed connection
returns its stored next_release and min_rtt. With untruncated times,
next_release therefore reads as ``(T[31:0] - 2^30) mod 2^32`` when it lies
2^30 ns or more before ``T``, and min_rtt reads as 0 when its window started
2^15 units or more before ``T``, whether or not the scrub has visited the
connection since. A window that started after ``T`` reads as current. This
happens when feedback whose handshake follows the CMD_CTRL write of a READ
is applied before the READ, and its window then starts at most 2^8 units
after ``T`` within the limits below.

The scrub issues one SCRUB every 16 cycles, which is one cycle in 64 of each
bank (1.6%). Two visits of one connection lie at most
``16 * NUM_CONN + 63`` cycles apart (131,135 cycles, about 288 us, at 8,192
connections), and with the step credit ``E`` advances by at most
``2^17 + 8 * (16 * NUM_CONN + 63)`` ns between them (1,180,152 ns at 8,192
connections). At that size next_release and last_decrease stay within half
their range of ``E`` even when two visits in a row are dropped.

Scheduling and the window rule
------------------------------

A connection is IDLE when it has no pending request, SCHEDULED when its
pacing node is in the pacing calendar or a ready list, and PARKED when its
head request is waiting for window. The head fits when
``inflight + head_length <= cwnd_eff``. A connection with nothing in flight
is always scheduled when a request is pending, even if the head does not fit,
so that the release can grant it or reject it.

The rule ``wake`` below reads: the head fits, or inflight is 0.

Request arrival (ENQ)
^^^^^^^^^^^^^^^^^^^^^

A request that passes intake is checked against the connection (INACTIVE,
CLASS, OVERSIZE, PENDING) and otherwise appended to the queue. If the
connection was IDLE, it becomes SCHEDULED with its pacing node due at
``max(next_release, T)`` when ``wake`` holds, and PARKED otherwise.

No bound limits the time from a request's handshake to its arrival
operation, even while the output has places and the pool has free nodes. A
request waits at the intake while the queue of any bank is full, and in its
bank's queue behind every earlier request of that bank (see Connection
commands). A request at the head of that queue can wait behind a command or
a timeout operation of its own connection, and for the bank cycles that
feedback and maintenance operations take (see Ordering).

Release (REL)
^^^^^^^^^^^^^

The pacing node of a SCHEDULED connection becomes due, and the release
operation then runs at time ``T``:

1. If the head fits, it is granted. ``release = max(next_release, T + 64)``
   (64 ns is the fixed decision latency), inflight grows by its length, the
   path is selected, and
   ``next_release = (release + ((length * pace_eff) >> 16)) mod 2^32``.
   The grant carries ``release`` in its release time field.
2. Otherwise, if inflight is 0, the head is rejected with WINDOW and
   next_release is unchanged.
3. Otherwise the connection becomes PARKED and nothing is popped.

After 1 or 2 the head is popped. The connection becomes IDLE if the queue is
empty, SCHEDULED with its node due at ``next_release`` if ``wake`` holds for
the new head, and PARKED otherwise.

A pacing node whose connection is closed, or whose incarnation differs from
the connection's, is dropped when it comes due, and STALE_NODE counts it.

Feedback (FB)
^^^^^^^^^^^^^

An event that passes validation updates the delay estimator, the ECN
estimator, the control law, the pace and the path slot, in that order of
definition, all from the state before the event. Afterwards, a PARKED
connection for which ``wake`` holds becomes SCHEDULED with its node due at
``max(next_release, T)``.

A feedback event's new cwnd and inflight are final, and used by any later
release of its connection, within 12 cycles of its ``s_axis_fb`` handshake.
The one exception is feedback held behind a connection command (see
Connection commands).

Delay estimator
---------------

The sample is ``r = d`` from the validation table, 20 bits, present when the
event is an ACK or ECN and the sample was not dropped. With a sample:

1. ``w = E[25:10]``. The window has expired when min_rtt is 0 or
   ``(w - min_start) mod 2^16 >= MIN_WINDOW``.
2. If expired, ``min_rtt = r`` and ``min_start = w``. Otherwise
   ``min_rtt = min(min_rtt, r)``.
3. The sample is an outlier when ``r > OUTLIER * min_rtt`` (with the
   min_rtt of step 2). An outlier increments RTT_OUTLIER.
4. Otherwise, if srtt is 0, ``srtt = r << 4``. Else
   ``srtt = srtt_eff - (srtt_eff >> SRTT_SHIFT) + ((r << 4) >> SRTT_SHIFT)``.

A sample below the floor changes neither min_rtt nor srtt. An event
without a kept sample, because it has none, its sample was dropped or it is
an outlier, leaves the stored srtt unchanged, and its new srtt for the pace
is srtt_eff.

ECN estimator
-------------

An ACK or ECN event with acked packets ``p`` above 0 gives a sample. Let
``e = min(ecn_count, p)``, raised to 1 for an ECN-echo record. With the
constant table ``R[p] = floor(65535 / p)``, the sample is ``s = e * R[p]``
(at most 65535) and

``ecn_fraction = ecn_fraction - (ecn_fraction >> ECN_SHIFT) + (s >> ECN_SHIFT)``.

Control law
-----------

The law uses ``srtt_pre`` and ``ecn_pre``, the srtt_eff and ecn_fraction
from before the event, and ``T`` the event time.

1. ``excess = 0`` if srtt_pre is 0, else
   ``min(65535, max(0, (srtt_pre >> 4) - RTT_TARGET))``.
2. ``x_d = (excess * GAIN_D) >> 16`` and ``x_e = (ecn_pre * GAIN_E) >> 24``.
3. ``x = min(MD_MAX, x_d + x_e)`` for a marked ACK or ECN event (``e``
   above 0, see ECN estimator), ``x = min(MD_MAX, x_d)`` for an unmarked
   one, and ``x = TRIM_MD`` for NACK. x is the cut in units of 1/256.
4. ``eligible`` holds when srtt_pre is 0 or
   ``(T[23:0] - 1024 * last_decrease) mod 2^24 >= (srtt_pre >> 4) + 1023``.
   The stored tick starts up to 1,023 ns before the last decrease, so the
   threshold is that much higher and two decreases lie at least
   ``srtt_pre >> 4`` apart.
5. ``credit = min(acked_bytes, inflight)`` and
   ``inflight = inflight - credit``. FB_ACKED_CLAMP counts acked bytes above
   inflight.
6. Decrease, when eligible and x is above 0:
   ``cwnd = max(CWND_MIN, (cwnd_eff * (256 - x)) >> 8)``, ``ai_count = 0``
   and ``last_decrease = T[23:10]``.
7. Otherwise, increase, for an unmarked ACK or ECN event with x equal to 0
   and srtt_pre either 0 or with ``srtt_pre >> 4`` below RTT_TARGET:
   ``a = ai_count + credit``. If ``a >= cwnd_eff``, then
   ``cwnd = min(CWND_MAX, cwnd_eff + AI_STEP)`` and
   ``ai_count = min(a - cwnd_eff, 2^22 - 1)``. Otherwise ``cwnd = cwnd_eff``
   and ``ai_count = a``.
8. Otherwise ``cwnd = cwnd_eff`` and ai_count is unchanged.

An event that decreases never increases. The delay excess is never negative,
so an ECN mark below the delay target can only shrink the window. The ECN
fraction scales the cut of a marked event but does not cut by itself, so
after a marking episode unmarked acknowledgements grow the window again
while the fraction decays, and every connection is cut only on its own
marks, at most once per srtt. A decrease may come up to 1,023 ns later
than one srtt after the last, since last_decrease keeps only its tick.

Reciprocal and pace
-------------------

After the law, ``pace = PACE_MIN`` if the new srtt is 0, and otherwise

``pace = min(PACE_MAX, max(PACE_MIN, min(2^32 - 1, (srtt * y1) >> (4 + k))))``

where srtt is the new srtt and ``y1, k`` is the reciprocal of the new cwnd
``c`` (at least 1):

1. ``k`` is the index of the most significant 1 of c, 0 to 21.
2. ``m = ((c << (21 - k)) >> 6) mod 2^16``, so ``2^15 <= m < 2^16``.
3. ``i = m[14:8]`` and ``y0 = floor(2^31 / (2^15 + 2^8 * i + 2^7))``.
4. ``t = m * y0`` and ``u = (2^32 - t) >> 16``.
5. ``y1 = min((y0 * u) >> 15, 65535)``.

``y1 * 2^-(16 + k)`` approximates ``1 / c`` with a relative error below
2^-12 over the whole range of c.

Paths
-----

A connection uses slots 0 to ``PATH_COUNT - 1`` of its class (slot 0 alone
when MP_EN is 0). The entropy of slot ``i`` with epoch ``p`` is

``entropy = ((connection * 40503) mod 2^16) xor {p, i, p, i}``

where ``{p, i}`` is the 8-bit concatenation of the 4-bit epoch and slot. The
slots and epochs of one connection never share an entropy value.

Selection
^^^^^^^^^

A grant picks a slot by weighted random selection. The weight of slot i is
its score. If every used slot has score 0, every used slot has weight 1.
With total weight ``W`` and a 16-bit value ``L`` from the selection LFSR,
the draw is ``r = (L * W) >> 16`` and the slot is the first whose running
weight sum exceeds r. The LFSR is a 16-bit Galois LFSR with taps 16, 14, 13
and 11, seeded 0xACE1 by reset and stepped once per release operation,
whether or not it grants, and by the drop of a stale pacing node. A draw
uses the LFSR value before its step, so the first draw after reset uses
0xACE1. A model may check only that the slot is in use and has a nonzero
score unless all are 0.

Score update
^^^^^^^^^^^^

A valid feedback event updates the slot named by its path field:

- ACK or ECN with ``e`` equal to 0: ``score = min(15, score + ACK_STEP)``
  and bad count 0.
- ACK or ECN with ``e`` above 0: ``score = max(0, score - ECN_PENALTY)``,
  and the bad count is unchanged.
- NACK: ``score = max(0, score - TRIM_PENALTY)`` and bad count plus 1.

A slot keeps no count of its trims, since no rule and no register reads
one.

An ECN mark lowers the score but is not a bad event. Marks from a shared
bottleneck reach every path, and a recycle on them would leave most slots
waiting for probes. The bad count saturates at 7. When a NACK raises the
bad count to BAD_LIMIT or above, the slot is recycled. Its epoch advances
by 1 modulo 16, its score and bad count become 0, its ``dormant`` mark is
cleared and its ``probing`` mark is set, so that it waits for a probe as given under Timeout tracker. A slot is not
recycled while it is the last used slot with ``probing = 0`` and at least
two slots are used. It then keeps its epoch, penalty and bad count, so that
data keeps a path that is known to deliver.

Timeout tracker
---------------

Every open connection has a retransmission timer. Its node sits in the timer
wheel and comes back as a timeout operation (TMO) on the connection, which
does the checks below and puts the node back one period later. Time for
timers is counted in ticks of 1,024 ns, and ``tick(x)`` is ``x[29:10]``, a
20-bit tick number that wraps.

A fire with inflight above 0 is active and does the checks. A fire with
inflight 0 is idle. It only resets the bucket history and the path marks and
sets the next fire, so for the user the timer is armed while bytes are in
flight.

A slot's epoch, and so its entropy, changes only on evidence against that
slot: a grant it carried or a probe sent on it that goes unanswered for a
period, or NACKs on it. A slot that merely carries no grant for a while is
taken out of the data draw and checked by a probe on its current entropy,
and it keeps its score, bad count and epoch while it waits. On a network
that loses nothing, and whose feedback comes within a period of its grant
or probe, no slot is timed out or recycled and no epoch changes, whatever
the connection's rate.

Period
^^^^^^

The period in ticks uses srtt_eff and the profile of the connection's class:

1. ``base = max(RTO_MIN, ((srtt_eff >> 4) * RTO_MULTIPLE) >> 10)``
2. ``P = min(RTO_MAX, base << backoff)``

The product has 24 bits, both shifts truncate, and P is at least 1 because
an apply with RTO_MIN 0 is refused. A fire computes P from the srtt_eff and
backoff that it leaves behind.

The connection stores the tick ``due`` of its next fire. A fire at time
``T`` sets ``n = (due + P) mod 2^20`` from the stored ``due``. If
``(n - tick(T)) mod 2^20`` is 0 or at least 2^19, so that ``n`` is not in
the future, it sets ``n = (tick(T) + P) mod 2^20`` instead. The node goes
back into the wheel with due tick ``n``, and ``due = n``. In steady
operation fires therefore keep a fixed phase and do not drift by their
latency.

Timer state
^^^^^^^^^^^

Each connection holds the timer fields listed under Connection state. The
inflight bytes are split into two buckets. The new bucket holds
``inflight - inflight_old`` and the old bucket holds ``inflight_old``.
``boundary`` is ``T[31:0] + 64`` of the last active fire and
``boundary_old`` that of the fire before it. ``fire_count`` counts active
fires since the open or since the last idle fire, saturating at 2, and says
how many of the two boundaries are valid.

Each used path slot has five marks. ``carried`` is set for a slot that
carried a grant since the last fire. ``exposed`` is set for a slot that
carried a grant before the last fire. Feedback on the slot clears either
mark only when its echo shows that it answers a grant no older than the
period that the mark stands for (see Changes to other operations).
``heard`` is set for a slot that had feedback since the last fire on a grant
sent since that fire, so a slot with neither ``carried`` nor ``heard``
carried no grant since the last fire. ``exposed`` and ``heard`` are bits 9
and 10 of the path slot, since only feedback and timeout operations change
them, and ``carried`` is a 16-bit field of the connection, since releases
set it and do not write the path slots. The path slot's bit 8, ``dormant``,
is set by an active fire for a slot that stayed in the draw through the
period that the fire ends without carrying a grant (see Timeout
operation), and only timeout operations and a recycle by a NACK change
it. The path slot's bit 15, ``probing``, marks a slot
that was timed out, recycled or checked and waits for its probe to be
acknowledged. A probing slot has weight 0 in the draw (see Changes to
other operations). ``probed`` is set by an active fire that sends a probe
by rule 5b, whose target is then ``(probe_next - 1) mod 16``, and cleared
by an active fire that sends none or one by rule 5a.

A slot is used when its index is below the class's PATH_COUNT. With
MP_EN = 0 only slot 0 is used.

Timeout operation
^^^^^^^^^^^^^^^^^

A TMO for node ``(c, i)``, where ``i`` is the incarnation bit above the
connection number ``c``, runs at the time ``T`` of its issue. It reads the
connection through its class profile, like any operation, and applies the
steps below in this order, each step on the results of the steps before.

0. Stale node. If the connection is closed or its incarnation differs from
   ``i``, the node is dropped. The node's linked flag is cleared, nothing
   else changes, and the node is not put back.
1. Idle fire. If inflight is 0, ``fire_count = 0`` and ``carried``,
   ``exposed``, ``heard`` and ``dormant`` are cleared for every slot, and
   the operation goes to step 7. ``probed`` and the path slots are
   unchanged.
2. Write-off. ``inflight = inflight - inflight_old``, then
   ``inflight_old = inflight``. ``boundary_old = boundary``,
   ``boundary = (T[31:0] + 64) mod 2^32`` and
   ``fire_count = min(2, fire_count + 1)``.
   The old bucket is dropped and the new bucket becomes the old one.
3. Path check, on every used slot at once, with the path slots, the marks
   and ``probed`` read at the start of the step. The connection *sent* in
   the period when some used slot has ``carried`` or ``heard`` set.

   a. Time-out. A slot with ``exposed`` set is timed out. Its score
      becomes 0, ``probing = 1``, PATH_TIMEOUT counts it and it keeps its
      epoch. It is charged.
   b. Unanswered probe. When ``probed`` is 1, the slot
      ``q = (probe_next - 1) mod 16`` is used, has ``probing = 1`` and is
      not timed out, its probe went unanswered and it is charged.
   c. Charge and recycle. A charged slot's bad count rises by 1,
      saturating at 7. A charged slot whose bad count is then at or above
      BAD_LIMIT is recycled. Its epoch advances by 1 modulo 16, its score,
      bad count become 0 and ``probing = 1``. No other slot
      is charged, whatever its score.
   d. Check. A used slot with ``probing = 0``, ``exposed`` clear and
      ``heard`` clear is *unheard*, and *idle* when ``carried`` is clear as
      well. When the connection sent, an unheard slot with ``dormant`` set
      is a candidate. Every candidate is checked, unless every used slot
      that has ``probing = 0`` and ``exposed`` clear is a candidate, in
      which case none is. A checked slot gets ``probing = 1`` and keeps its
      score, bad count and epoch. No counter counts it.
   e. Marks. ``dormant = 1`` for every idle slot that is not checked and
      for which the connection sent or ``dormant`` was set, and
      ``dormant = 0`` for every other slot. Then ``exposed = carried`` for
      every used slot, ``exposed = 0`` for the others, and ``carried = 0``
      and ``heard = 0`` for every slot.

4. Connection check. If ``progress`` is 0 the connection has timed out:
   ``cwnd = CWND_MIN``, ``ai_count = 0``,
   ``backoff = min(BACKOFF_MAX, backoff + 1)``, and TIMEOUT counts it. In
   every case ``progress = 0`` afterwards.
5. Probe. The target slot is, in this order of choice:

   a. when the connection timed out in step 4 and a used slot has
      ``probing = 0``, the best live slot, which is the used slot with
      ``probing = 0`` and the highest score, the lowest index among equal
      scores;
   b. when a used slot is *due a probe*, the first such slot at or after
      ``probe_next`` in the order ``probe_next``, ``probe_next + 1``, up to
      15 and on from 0, and then ``probe_next = (slot + 1) mod 16`` and
      ``probed = 1``. A used slot is due a probe when it has
      ``probing = 1`` after step 3 and either had neither ``carried`` nor
      ``heard`` set at the start of step 3, or every used slot has
      ``probing = 1`` after step 3;
   c. otherwise there is no probe.

   ``probed = 0`` unless rule b sends the probe.

   A probe record has kind 1, the connection, the entropy of the target slot
   with its epoch after step 3, length 0 and the release time
   ``(T + 64)[18:0]``. PROBE counts it.
6. Wake. A PARKED connection becomes SCHEDULED, with its pacing node due at
   ``max(next_release, T)``, when it timed out in step 4 or when ``wake``
   holds with the cwnd and inflight after step 4.
7. Next fire. The node goes back into the wheel as given under Period.

Scores, epochs and counters change only in steps 3 to 5. Score and bad
counts are those of the Score update section, saturating at 15 and 7. A
slot is charged only on evidence against it: a grant that it carried and
that was not answered within the period after the fire that exposed it
(3a), or its own probe, not acknowledged by the next active fire (3b).
With the reset BAD_LIMIT of 3, a timed-out slot is therefore recycled when
its time-out is followed by two unanswered probes, and a recycled slot's
probe uses the new epoch. A probe on a slot (5b) uses its current epoch,
so a checked slot whose probe is acknowledged comes back with its entropy,
its bad count cleared and its score raised to at least SCORE_INIT (see
Probe acknowledgement). A slot at score 0 with ``probing = 0`` has weight
0 while some other used slot has ``probing = 0`` and a score above 0 (see
Selection), so it carries no grant, becomes dormant, is checked and comes
back through its probe.

A slot that carried no grant for a whole period in which the connection
sent becomes dormant and stays in the draw. It is checked at the next
active fire if by then it has had no feedback on a grant sent in the new
period, either because it again carried no grant or because its grants of
the new period are not yet answered. A slot that carries a grant that is
answered within the period, or whose probe is acknowledged, is heard and
not dormant. A period in which the connection sent nothing does not count:
its idle slots keep their ``dormant`` marks as they are. The last used
slots with ``probing = 0`` are not checked all at once, so that data keeps
a path that is known to deliver.

On a network that loses nothing, no grant stays exposed and no probe goes
unanswered, so no slot is timed out, charged or recycled, and every
checked slot is back in the draw at the next active fire after its probe.
A connection whose used slots all carried a grant in the period has no
slot due a probe by rule 5b and sends no probe, and one that carries a
grant on every used slot in every two periods, with its grants of the
second period answered by its end, checks no slot. Checks take slots out
of the draw no faster than probes bring them back for such a connection. A
connection that makes fewer grants in two periods than it has used slots
necessarily leaves some of them without a grant, checks them, and brings
one back with each active fire, so it keeps a share of its slots out of
the draw and probes at every active fire; this is the probe traffic given
under Timer rate. With ``G`` grants a period drawn by weight, a slot with a
share ``w`` of the weight goes two periods without a grant with
probability about ``exp(-2 * G * w)``; with ``N`` used slots of equal
score, fewer than one slot a fire becomes a candidate on average once
``G`` exceeds ``N * ln(N) / 2``, 23 grants a period for 16 slots, and the
draw then spreads the traffic over every used slot by its score, with at
most one slot out of the draw at a time on average.

The worst case for a path that dies at time ``B`` is as follows. Let F1,
F2 and F3 be the first three fires of a connection after ``B``, all of them
active. Assume that every grant sent before ``B`` is answered before F2,
which holds when feedback comes within a period of its grant, and that some
other used slot keeps ``probing = 0`` and a score above 0 and carries a
grant in every period that is answered within it, so that the connection
sends in every period and that slot is heard and never a candidate. No
feedback answers a grant or probe sent on the dead slot from ``B`` on. A late answer to a
grant sent before ``B`` can still clear the ``carried`` mark of a later
grant until F1, and its ``exposed`` mark until F2, because the boundary
that the mark needs is before ``B`` until then. From F1 on ``boundary`` is
after ``B``, so nothing sets ``heard`` on the slot, clears a ``carried``
mark set after F1 or acknowledges a probe on it, and from F2 on
``boundary_old`` is after ``B``, so nothing clears an ``exposed`` mark set
at F2. Take the slot at F2 with ``probing = 0``, since a probing slot
carries no data. If it is exposed at F2 it is timed out there. If it
carried a grant since F1, that grant is unanswered, so it is exposed at F2
and timed out at F3. If it carried no grant since F1, it is idle at F2: it
is checked there if it was dormant, and otherwise becomes dormant at F2.
A dormant slot has no feedback between F2 and F3 on a grant sent after F2,
whether it is first drawn in that period or not, so it is unheard and
checked at F3. This is the case of a slot with a low score that is first
drawn late, up to three periods after ``B``: it is out of the draw at the
third fire. From F3 on the slot therefore has ``probing = 1``, and only
the acknowledgement of a probe sent on it could clear that, so it carries
no data after F3. Its later probes go unanswered, so it is charged at every
active fire that follows one of them and recycled when its bad count
reaches BAD_LIMIT. F1 is at most one period plus the fire bound (Limits)
after ``B``, so the dead path carries no data later than three periods
plus the fire bound after ``B``.

``heard`` is set only on an echo at or after ``boundary``, not
``boundary_old``. With ``boundary_old``, a late answer after F1 to a grant
sent just before ``B`` would set ``heard`` at F2, a slot that carried no
grant between F1 and F2 would then not become dormant, and a grant between
F2 and F3 would keep it in selection until F4. Because the bound above
holds, an exposed slot keeps its weight until it is timed out.

A probe carries no data and leaves inflight unchanged. Its acknowledgement
is an ACK on the probed slot with the probe's release time as echo.

Changes to other operations
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The timeout tracker adds the following to the rules of the release and
feedback operations. Nothing else in them changes.

Release. A grant on slot ``s`` sets ``carried[s]``. A grant on a connection
whose inflight was 0 before it sets ``progress``, so that a connection that
starts sending again is not timed out at the next fire.

Selection. A slot with ``probing = 1`` has weight 0. If every used slot then
has weight 0, each used slot with ``probing = 0`` has weight 1, and if every
used slot has ``probing = 1``, each used slot has weight 1.

Feedback bucket. After checks 1 to 8, an ACK, ECN-echo or NACK event is
given to a bucket by its echo. The echo is at or after a boundary ``b``
when ``(echo - b) mod 2^32`` is below 2^31. The first row that holds
decides.

================================================  ===========
Condition                                         Bucket
================================================  ===========
``fire_count`` is 0                               new
echo at or after ``boundary``                     new
``fire_count`` is 1                               old
echo at or after ``boundary_old``                 old
otherwise                                         written off
================================================  ===========

The remainder of the bucket takes the place of inflight in check 9 and in
step 5 of the control law. ``credit = min(acked_bytes, remainder)``,
inflight falls by ``credit``, and ``inflight_old`` falls by ``credit`` too
when the bucket is the old one. FB_ACKED_CLAMP counts acked bytes above the
remainder of a new or old bucket. A written-off event has a remainder of 0,
credits nothing, increments FB_WRITTEN_OFF instead of FB_ACKED_CLAMP and
otherwise proceeds as any event with a credit of 0. Until the first active
fire of a connection every event goes to the new bucket, whose remainder is
then the whole inflight, so the rules of check 9 and the control law are
unchanged.

Progress. An ACK or ECN-echo event with a credit above 0 sets ``progress``
and clears ``backoff``.

Path marks. An event that passes check 8, NACK included, updates the marks
of its path slot by its echo, with the test of at or after given under
Feedback bucket:

- ``carried`` is cleared when ``fire_count`` is 0 or the echo is at or after
  ``boundary``, so that the event answers a grant sent since the last fire;
- ``exposed`` is cleared when ``fire_count`` is below 2 or the echo is at or
  after ``boundary_old``, so that the event answers a grant sent since the
  fire before the last;
- ``heard`` is set under the same condition as ``carried`` is cleared.

A late answer to a grant sent before the last fire therefore leaves the
``carried`` mark of a later grant in place, and a late answer to a grant
sent before the fire before the last leaves its ``exposed`` mark.

Probe acknowledgement. An ACK or ECN-echo event with an echo equal to
``boundary`` on a slot with ``probing = 1`` acknowledges the probe of the
last active fire and sets ``probing`` to 0. With ``e`` equal to 0 (see ECN
estimator) it sets the score to ``max(score, SCORE_INIT)`` and the bad
count to 0, in place of the ACK_STEP increase, so a checked slot keeps the
score it had and a timed-out or recycled one starts at SCORE_INIT. With
``e`` above 0 it takes the ECN penalty as usual and leaves the bad count
unchanged: the path delivered the probe, and a mark is not evidence against
it. Any other ACK or ECN-echo event leaves ``probing`` set, because
feedback names the slot and not its epoch, and a late ACK of data sent on
an older epoch must not end the probing of the new one; an unmarked one
leaves the probing slot unchanged, and a marked one takes its penalty. A
probe acknowledged after the next active fire is therefore ignored, its
probe counts as unanswered (step 3b), and the slot waits for a later
probe. A NACK on a probing slot takes its penalty as usual and the slot
stays probing. A recycle by a NACK also sets ``probing``, so the new epoch
carries only its probe until that probe is acknowledged. The NACKs that
recycle a slot mark it heard when they answer grants of the current
period, and step 5b then skips it at the next active fire, so its probe
leaves at the active fire after that.

Timer rate and RTO_MIN floor
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The timer rate is the number of fires a cycle, the sum of ``1 / P`` over
the open connections with P in cycles. It is at most the number of open
connections divided by RTO_MIN. The block is specified to carry a timer rate
of one fire in 32 cycles together with 0.95 grants and 0.95 feedback events
a cycle, with random connections.

The rate is set by the output. The output carries one grant, probe or
reject a cycle, and a fire sends at most one probe. At one fire in 32
cycles the probes take at most one output cycle in 32, which leaves 31 in
32 (0.969) for grants. At one fire in 20 cycles, with every fire sending
a probe, grants could take exactly 0.95 and the output would have no cycle
to spare.

On a network that loses nothing, probes check slots that carried no grant
(see Timeout operation). A connection whose used slots all carry a grant
in every period sends none, and one that makes fewer grants in two periods
than it has used slots keeps some slots checked and sends one probe at
every active fire, which is the most any connection sends. At the RTO_MIN
floor, with every connection open and firing at one fire in 32 cycles,
lossless probe traffic is therefore at most one output cycle in 32, 3.1%
of the output, and exactly that when every connection is of the second
kind; it leaves 0.969 of the output for grants.

Timeout operations, connection commands and the scrub share one
maintenance client, which issues at most one operation a cycle. Of the
operations that can issue, a command goes first, then a timeout operation,
then a scrub operation. A command or timeout operation takes its bank from
grant work and feedback, and so does a scrub operation once it has been
pending for 32 cycles (see Scrub), except that a feedback record can keep
the bank from it in at most two cycles in a row (see Ordering). A scrub
operation pending for less takes its bank only when no other operation
does. A timeout operation that can issue
while no command can therefore issues at the latest in the fourth cycle in
a row in which it can, and timeout operations issue at least once in 6
cycles while fires wait and no command runs. Between two timeout operations
the client is free for a scrub operation. At one fire in 32 cycles fires do
not back up, and the bank cycles that timeout operations take from grant
work and feedback are at most one in 32.

With every connection open, RTO_MIN must therefore be at least
``ceil(NUM_CONN * 32 * 2.2 / 1024)`` ticks.

==========  ======================  ==============
NUM_CONN    RTO_MIN floor (ticks)   About
==========  ======================  ==============
64          5                       5.1 us
128         9                       9.2 us
256         18                      18.4 us
512         36                      36.9 us
1024        71                      72.7 us
2048        141                     144.4 us
4096        282                     288.8 us
8192        564                     577.5 us
==========  ======================  ==============

The reset RTO_MIN of 977 ticks (1.0 ms) is above the floor at every size.
With fewer open connections the floor scales with their number. An apply
does not check the floor, since it depends on how many connections are
open. Above this rate, fires wait in the wheel's fire list in order.

Fire time
^^^^^^^^^

A node with due tick ``d`` is due once ``E`` reaches the start of tick
``d``. The wheel appends it to its fire list within ``48 + 6 * a`` cycles
of the later of that moment and its insert, where ``a`` is the number of
timer nodes appended meanwhile. The fire list feeds the maintenance client
in order. A TMO issues as a connection command does (see Connection
commands and Ordering), within 93 cycles of reaching the head of the
maintenance client. Each maintenance operation ahead of it adds up to 93
cycles more. With time following the clock, the output not stalled and no
other fire or command pending, a TMO therefore issues within 141 cycles,
about 310 ns, of the start of its due tick.

Every TMO issues only with an output credit, since it may emit a probe, so
a stalled output delays fires without bound. After a forward step of ``E``
the wheel catches up as the pacing calendar does, and every node held is on
the fire list within ``18 * min(4096, N) + 3 * N + 4000`` cycles for N held
nodes.

Timer wheel
^^^^^^^^^^^

``lcc_timer_wheel`` holds the timer nodes, ``2 * NUM_CONN`` of them, until
they are due, and then hands them on through a fire list in the order in
which they were appended to it.
A node index is the connection number with the incarnation bit above it.
The wheel has 4,096 slots of one tick, a span of 4.19 ms, and an overflow
list for later ticks. It accepts one insert and hands on one node every
cycle, both at once.

=====================  ===  ==========  ============================================
Port                   Dir  Width       Description
=====================  ===  ==========  ============================================
clk                    in   1           clock
rst                    in   1           synchronous reset
init_done              out  1           ready for inserts
now_ns                 in   64          engine time ``E``
s_insert_valid         in   1           insert valid
s_insert_ready         out  1           insert ready, equal to init_done
s_insert_node          in   NODE_WIDTH  node index
s_insert_tick          in   20          due tick
m_fire_valid           out  1           a due node waits
m_fire_ready           in   1           the node is taken
m_fire_node            out  NODE_WIDTH  the oldest due node
node_count             out  NODE_WIDTH  nodes held, inserted and not yet taken
                            + 1
=====================  ===  ==========  ============================================

NODE_WIDTH is ``log2(NUM_CONN) + 1``. The insert tick is resolved against
``tick(now_ns)`` as the tick whose signed 20-bit distance from it is
``s_insert_tick - tick(now_ns)``, so it must lie within 2^19 ticks, 537 ms,
of the present. A node whose tick is at or before the present is placed in
the next tick and is due at its start. The timeout tracker always inserts
a tick at least one ahead of the present. A node must not be inserted
again while it is held.

An insert is taken in every cycle in which ``s_insert_valid`` and
``s_insert_ready`` are both high. ``s_insert_ready`` rises 32 cycles after
reset with ``init_done`` and then stays high. The fire port follows the
AXI4-Stream rules. ``m_fire_valid`` is high exactly when a due node has been
appended to the fire list and not taken, from the cycle after its append,
and ``m_fire_node`` is then the oldest such node and holds until it is
taken in a cycle with ``m_fire_ready`` high. Nodes can be taken one a cycle.

In steady operation, with ``now_ns`` following the clock, a node is
appended to the fire list no later than 48 cycles plus 6 cycles for each
node appended meanwhile, counted from the later of its insert and the start
of its due tick. A node is never appended before the start of its due tick.

The wheel reuses the pacing calendar's slot head tables, sub-lists,
occupancy search, drain lanes and ready list. Each slot keeps four
sub-lists filled by inserts and four filled by the rescan. The overflow list
holds nodes 4,096 or more ticks ahead of the drain, with a 32-bit tick. It
is rescanned whenever the drain tick reaches a new multiple of 2,048. The
rescan walks the list one node every five cycles or so, in cycles that the
drain and the inserts leave it, moves every node due within 4,096 ticks of
the drain to its slot, and every node already due after a forward step of
time to a due list that the drain takes in turns with due slots, and puts
the others on a new overflow list. A rescan
of all 16,384 nodes therefore ends within about 82,000 cycles, long before
the 2,048 ticks (about 954,000 cycles) in which its nodes become due.

==================  ===================  ===================  ==================
Array               Size                 Write                Read
==================  ===================  ===================  ==================
insert heads        4,096 x (4W+6)       insert               insert
insert heads, copy  4,096 x (4W+4)       insert               drain load
rescan heads        4,096 x (4W+6)       rescan placement     drain load, else
                                                              rescan placement
insert links        N x (W+4)            insert               drain
rescan links        N x (W+4)            rescan placement     drain
overflow links      N x (W+33)           insert, else rescan  rescan
fire links          N x W                drain append         fire pop
==================  ===================  ===================  ==================

W is NODE_WIDTH and N is ``2 * NUM_CONN``.

Connection commands
-------------------

Software writes CMD_CONN and then CMD_CTRL. A command takes the
connection and class that CMD_CONN holds at its CMD_CTRL write. The command
runs as a maintenance operation on the connection and sets CMD_STATUS.busy
until it completes. A write to CMD_CTRL while busy, or before the reset
sweep ends, is refused.

A command waits until the operations of its connection that are already in
flight have finished, and until the earlier requests of its connection have
been applied (see Ordering). Requests of the connection that arrive
meanwhile wait behind it. Releases of the connection that arrive meanwhile
wait behind it once no earlier request of the connection is left between
``s_axis_txreq`` and the store's queue of its bank. Until then they may be
applied before the command, since a release can free the pool node that
such a request waits for.

Requests pass the intake one at a time in their order, and each request that
the intake does not reject takes a free request pool node there. Requests of
connections with the same ``conn[1:0]`` then share the queue of one bank,
which holds sixteen requests, and are applied in their order. The store takes
no request from the intake while the queue of any bank is full. A command
waits for the earlier requests of its connection wherever they are between
``s_axis_txreq`` and the connection store, whether at the intake, waiting
for a free pool node, or in the queue of their bank. It also waits for an
earlier request of its connection that the intake then rejects for its
length (LENGTH), until that request has left the intake. The arrival operation
of a request needs an output place, since it may produce a reject, so while
``m_axis_txgnt`` is stalled, or while the pool has no free node, a command
can wait for an earlier request for as long as that lasts.

A command starts when its operation issues on the connection store, within
100 cycles of the CMD_CTRL write, not counting the cycles in which an
earlier request that it waits for is held back. A cycle does not count when
the command waits for a request of its connection that came before it, and
in that cycle

- the request waits for a free request pool node,
- the request waits at the intake while the queue of any bank is full,
- arrival operations have no output place, or
- the request at the head of the queue of its bank, of whichever
  connection, waits behind a timeout operation of its own connection (see
  Timer fires in Ordering).

Feedback of the connection keeps flowing until the command has waited 64
counted cycles. From then on it waits too, except in the cycles that do not
count. Such feedback could neither free an output place, a pool node or a
queue place nor speed a timeout operation, and a hold through a stalled
output would stop ``s_axis_fb`` for every connection. Feedback held this way
is the one case in which a window update can take longer than 12 cycles.
While it is held, feedback records of other connections can wait at
``s_axis_fb`` behind it for the rest of the command's start bound, up to 34
counted cycles.

======  ===================================================================
Op      Effect
======  ===================================================================
OPEN    Refused if the connection is out of range or open, or if the pacing
        node of the incarnation it would use is still held by the calendar.
        Otherwise active = 1, generation + 1, class from CMD_CONN,
        incarnation flipped, state IDLE, cwnd = CWND_INIT clamped to the
        class bounds, inflight, ai_count, srtt, min_rtt, min_start and
        ecn_fraction 0, last_decrease = ``(T[23:10] - 2^13) mod 2^14``,
        next_release = ``T[31:0]``, pace = PACE_MIN, every path slot score
        SCORE_INIT with epoch, dormant, exposed, heard, bad and probing 0.
        The timer fields are all 0 except
        ``due = (tick(T) + RTO_MIN) mod 2^20``, the linked flag of the new
        incarnation, which is set, and that of the other incarnation,
        which is kept. The timer node of the
        new incarnation is inserted with tick ``due`` if its linked flag
        was clear. If the node is still held from an earlier open, it stays
        where it is and its next fire acts on the new connection.
CLOSE   Refused if the connection is not open. Otherwise active = 0,
        generation + 1, state IDLE, and every pending request is rejected
        with CLOSED in request order. The command completes after the last
        reject is queued for the output. The timer fields are unchanged,
        and the timer node is dropped when it fires.
READ    Copies the connection's state into CONN_DATA0 to CONN_DATA13.
        These registers change only on a READ and read 0 after reset.
======  ===================================================================

A command refused by the connection store (the conditions in the table)
completes with CMD_STATUS.done and CMD_STATUS.refused both set and
increments CMD_REFUSED. A write to CMD_CTRL while a command is busy
increments CMD_REFUSED and changes nothing else, whatever its op or
connection, so CMD_STATUS keeps describing the running command. A write
before the reset sweep ends, with op 0, or with a connection at or above
NUM_CONN sets done and refused in the cycle after the write and increments
CMD_REFUSED.

An OPEN, a READ and a command refused by the connection store complete in
the fourth cycle after they start, when CMD_STATUS.done is set and busy
clears. A CLOSE that rejects ``n`` pending requests queues one CLOSED reject
every three cycles and completes ``4 + 3 * n`` cycles after its start. Its
flush takes one cycle more for each cycle in which the output has no place
for its next reject, at most one more for each release operation of any
connection that issues meanwhile, and up to three more when a timeout
operation started in one of the three cycles before the CLOSE.

READ returns the values as an operation of the connection reads them:
cwnd_eff, srtt_eff and pace_eff with the connection's class profile, and
the other fields as stored. The bounds apply to a closed connection too, so
a connection never opened reads cwnd CWND_MIN and pace PACE_MIN of class 0
with the reset profile.

Profiles
--------

Each of the eight classes has an active profile. Software writes the staging
profile and then writes APPLY with a class. The apply is refused, with
STATUS.apply_refused set and APPLY_REFUSED incremented, when an earlier
apply is still draining or when the staging profile is invalid: WEIGHT 0,
CWND_MIN 0, CWND_MIN above CWND_MAX, PATH_COUNT 0 or above NUM_PATHS,
PENDING_LIMIT 0, PACE_MIN above PACE_MAX, OUTLIER below 2, or SRTT_SHIFT or
ECN_SHIFT 0. An apply is accepted during the reset sweep. An accepted apply
makes the staging copy the class's active profile before the APPLY write's
response, for every operation that issues from then on. Operations already
in flight finish with the old profile. STATUS.apply_busy is set for the 64
cycles starting with the first cycle in which the new profile is active, and
another apply is accepted after that.

Register map
------------

Addresses are byte offsets, and bits 1:0 of an address are ignored. The
address and data handshakes of a write happen in the same cycle. The port
raises AWREADY and WREADY together for one cycle, in the cycle after one in
which AWVALID and WVALID are both high, no write handshake takes place and
the write before has been made or dropped by a reset, in that cycle or
earlier. A master must therefore raise both valids without waiting for
either ready. A write is made in the cycle after the later of its handshake
and the response handshake of the write before it. When the write before has
been made and answered, a write is thus made two cycles after the first
cycle in which both its valids are high. Every effect of a register write,
counters and STATUS included, is visible to a read whose address is accepted
after the write's response. Unlisted addresses answer SLVERR, and reads of
them return 0. Writes to read-only registers are ignored with OKAY. Write
strobes are honoured byte by byte on read-write registers, and a write to a
counter or a command register (CMD_CTRL and APPLY) acts whatever the
strobes.

=======  ===============  ====  ===============================================
Offset   Name             Type  Fields
=======  ===============  ====  ===============================================
0x000    ID               RO    0x4C43_0100
0x004    CONFIG           RO    [4:0] log2 NUM_CONN, [12:8] NUM_PATHS,
                                [16] MP_EN, [17] TRIM_EN, [28:24] log2 NUM_REQ
0x008    STATUS           RO    [0] init_done, [1] cmd_busy, [2] apply_busy,
                                [3] apply_refused (cleared by the next
                                accepted apply)
0x010    LEAD             RW    [15:0] pacing drain lead in ns, reset 256
0x014    RTT_HORIZON      RW    [19:0] ns, reset 500000
0x020    CMD_CONN         RW    [12:0] connection, [18:16] class for OPEN
0x024    CMD_CTRL         WO    [1:0] op: 1 OPEN, 2 CLOSE, 3 READ; reads 0
0x028    CMD_STATUS       RO    [0] busy, [1] done, [2] refused; done and
                                refused clear at a CMD_CTRL write that is
                                not refused
0x040    CONN_DATA0       RO    [0] active, [8:1] generation, [11:9] class,
                                [12] incarnation, [14:13] state,
                                [27:16] pending
0x044    CONN_DATA1       RO    [21:0] cwnd
0x048    CONN_DATA2       RO    [21:0] inflight
0x04C    CONN_DATA3       RO    [23:0] srtt
0x050    CONN_DATA4       RO    [19:0] min_rtt, [31:20] zero
0x054    CONN_DATA5       RO    [15:0] ecn_fraction, [31:16] ai_count[15:0]
0x058    CONN_DATA6       RO    pace
0x05C    CONN_DATA7       RO    next_release
0x060    CONN_DATA8       RO    [21:0] inflight_old
0x064    CONN_DATA9       RO    [2:0] backoff, [3] progress, [5:4] fire_count,
                                [9:6] probe_next, [11:10] timer linked
                                (bit 10 incarnation 0), [31:16] heard
0x068    CONN_DATA10      RO    [15:0] carried, [31:16] exposed
0x06C    CONN_DATA11      RO    boundary
0x070    CONN_DATA12      RO    boundary_old
0x074    CONN_DATA13      RO    [19:0] due
0x080    APPLY            WO    [2:0] class; a write applies staging
0x100    CWND_MIN         RW    [21:0] bytes
0x104    CWND_MAX         RW    [21:0] bytes
0x108    CWND_INIT        RW    [21:0] bytes
0x10C    AI_STEP          RW    [15:0] bytes
0x110    RTT_FLOOR        RW    [19:0] ns
0x114    RTT_TARGET       RW    [19:0] ns
0x118    FILTER           RW    [2:0] SRTT_SHIFT, [6:4] ECN_SHIFT,
                                [11:8] OUTLIER
0x11C    DECREASE         RW    [7:0] MD_MAX, [15:8] TRIM_MD (units of 1/256)
0x120    GAIN             RW    [15:0] GAIN_D, [31:16] GAIN_E
0x124    MIN_WINDOW       RW    [15:0] units of 1,024 ns
0x128    PACE_MIN         RW    Q16.16 ns per byte
0x12C    PACE_MAX         RW    Q16.16 ns per byte
0x130    SCHED            RW    [7:0] WEIGHT, [12:8] PATH_COUNT,
                                [27:16] PENDING_LIMIT
0x134    PATH             RW    [3:0] SCORE_INIT, [7:4] ACK_STEP,
                                [11:8] ECN_PENALTY, [15:12] TRIM_PENALTY,
                                [18:16] BAD_LIMIT
0x138    RTO              RW    [15:0] RTO_MIN (ticks of 1,024 ns),
                                [19:16] RTO_MULTIPLE, [22:20] BACKOFF_MAX
0x13C    RTO_MAX          RW    [15:0] ticks of 1,024 ns
0x200    ACTIVE           RO    class c's active profile at 0x200 + 0x40 * c
                                plus the staging offset minus 0x100
0x400    COUNTER          RW    counter n at 0x400 + 4 * n, 32 bits,
                                saturating; any write clears it
=======  ===============  ====  ===============================================

The staging registers and every class's active profile reset to these
values:

==============  ==================  ===========================
Field           Reset value         Meaning
==============  ==================  ===========================
CWND_MIN        9216                one largest request
CWND_MAX        4194303             the stored maximum
CWND_INIT       65536
AI_STEP         4096
RTT_FLOOR       1000                1 us
RTT_TARGET      12000               12 us
SRTT_SHIFT      3                   gain 1/8
ECN_SHIFT       4                   gain 1/16
OUTLIER         8
MD_MAX          128                 cut of at most 1/2
TRIM_MD         64                  cut of 1/4 on trim
GAIN_D          262                 about 1/64 a microsecond
GAIN_E          32768               1/2
MIN_WINDOW      9766                about 10 ms
PACE_MIN        328                 about 0.005 ns a byte
PACE_MAX        6553600             100 ns a byte
WEIGHT          1
PATH_COUNT      NUM_PATHS
PENDING_LIMIT   64
SCORE_INIT      8
ACK_STEP        1
ECN_PENALTY     2
TRIM_PENALTY    4
BAD_LIMIT       3
RTO_MIN         977                 about 1 ms
RTO_MULTIPLE    4
BACKOFF_MAX     6
RTO_MAX         65535               about 67.1 ms
==============  ==================  ===========================

An apply is also refused when the staging RTO_MIN or RTO_MULTIPLE is 0 or
RTO_MAX is below RTO_MIN.

Error counters
^^^^^^^^^^^^^^

==  ==================  ==================================================
n   Name                Counts
==  ==================  ==================================================
0   TX_RANGE            requests rejected RANGE
1   TX_LENGTH           requests rejected LENGTH
2   TX_INACTIVE         requests rejected INACTIVE
3   TX_CLASS            requests rejected CLASS
4   TX_OVERSIZE         requests rejected OVERSIZE
5   TX_PENDING          requests rejected PENDING
6   TX_WINDOW           requests rejected WINDOW
7   TX_CLOSED           requests rejected CLOSED
8   FB_RANGE            feedback validation check 1
9   FB_TYPE             check 2
10  FB_TRIM_DISABLED    check 3
11  FB_TS_FUTURE        check 4
12  FB_TS_OLD           check 5
13  FB_INACTIVE         check 6
14  FB_GENERATION       check 7
15  FB_PATH             check 8
16  FB_ACKED_CLAMP      check 9
17  RTT_FLOOR           check 10
18  RTT_OUTLIER         check 11
19  STALE_NODE          pacing nodes dropped when due
20  TIME_BACKWARD       cycles in which time_ns stepped backwards
21  CMD_REFUSED         refused connection commands
22  APPLY_REFUSED       refused profile applies
23  TIMEOUT             connection timeouts (timeout operation, step 4)
24  PATH_TIMEOUT        path slots timed out (step 3), one per slot
25  PROBE               probe records sent
26  FB_WRITTEN_OFF      feedback events given to a written-off bucket
27  TIME_STEP_LIMITED   cycles in which the step credit held E below
                        time_ns (see Engine time)
28  SCRUB_RAISED        SCRUB operations that changed a stored time
29  SCRUB_SKIPPED       SCRUB operations dropped unissued (see Scrub)
==  ==================  ==================================================

Reset
-----

The block has one clock domain and one synchronous reset, and a reset of one
cycle is enough. Reset clears every control register, the error counters,
the engine time and the output, and restores the profiles and registers to
their reset values. No stream transfer is accepted while ``rst`` is high.
The AXI4-Lite port accepts no transfer and gives no response while ``rst``
is high, with its readies, ``s_axil_bvalid`` and ``s_axil_rvalid`` low. It
accepts a read address from the first cycle after ``rst`` falls. The write
readies follow the write valids through a reset as at any other time, so a
write whose address and data are both presented in the last cycle of a
reset is taken whole in the first cycle after ``rst`` falls. A reset drops
an AXI4-Lite access that has been accepted and not answered, and gives no
response for it.

After reset the engine clears its RAMs with a sweep. While it runs,
``s_axis_txreq_tready`` and ``s_axis_fb_tready`` are low, STATUS.init_done
is 0 and connection commands are refused. The sweep ends at most
``2 * NUM_CONN + 64`` cycles after ``rst`` falls. ``s_axis_txreq_tready``
and ``s_axis_fb_tready`` stay low until the sweep ends and rise within two
cycles of the first cycle in which STATUS.init_done reads 1. A transfer
presented in the first cycle in which ``tready`` is high is accepted.
``m_axis_txgnt_tvalid`` is low from reset until the first record.

Ordering
--------

Grants and WINDOW rejects of one connection leave in request order, and so
do its CLOSED rejects among themselves. A CLOSED reject can leave before the
grant or WINDOW reject of an earlier request. A record carries no request
tag, so the transport pairs records with its requests by these rules. A
reject decided when the request arrives (RANGE, LENGTH, INACTIVE, CLASS,
OVERSIZE, PENDING) is answered at once and may overtake requests of the same
connection that are still queued. The rejects of one connection decided in
its queue on arrival (INACTIVE, CLASS, OVERSIZE and PENDING) leave in
request order among themselves. A request of the connection that is still
unanswered when such a reject of a later request leaves was therefore
queued, unless intake rejected it. Records of different connections are not
ordered. Each connection's operations are applied atomically in the order in
which they reach the connection store. Where two operations of one
connection can reach it together, the outcome is stated here.

- Feedback and a release of one connection. The feedback event is applied
  before any release operation that issues 12 or more cycles after the
  feedback handshake, and after any release whose grant handshake precedes
  the feedback handshake. Between those two points the order is free, and
  either order's result is correct. Several releases may fall between those
  points, and the event may be applied after any number of them.
- Feedback and a request of one connection. The order is free in the same
  window, measured from the two handshakes.
- Close with a scheduled pacing node. The node stays in the calendar and is
  dropped when due (STALE_NODE). Requests pending at the close are rejected
  CLOSED. A request whose handshake follows the start of the close by fewer
  than 16 cycles may be rejected CLOSED or INACTIVE; later ones are
  rejected INACTIVE.
- Close then open of a connection while its old pacing node is held. The
  new incarnation uses the other node, so the old node is dropped when due
  and the new connection is not delayed. Open is refused only while the node
  of the incarnation it would use is still held.
- Profile apply with operations in flight. Each operation uses entirely the
  old or entirely the new profile. An operation of a feedback event whose
  handshake precedes the APPLY write's response by fewer than 16 cycles may
  use either. So may the arrival checks of any request whose handshake
  precedes the response (OVERSIZE against CWND_MIN and PENDING against
  PENDING_LIMIT), because they are made when the request's arrival
  operation issues, and that operation waits for an output credit when the
  output is stalled. Operations of one connection keep
  their order across an apply. An operation with the new profile reads the
  values that the operations before it left, whichever profile those used,
  through the new profile (see Bounds seen by an operation), and an apply
  does not delay any operation, so the 12-cycle window update bound holds
  across it.
- Timer fires. A timeout operation waits, as a command does, until the
  operations of its connection already in flight have finished. Requests
  and releases of the connection wait behind it, and its feedback keeps
  flowing until it has waited 64 cycles. Requests and releases of the
  connection that reach the store while it is in flight wait up to 4
  cycles for its writes. Feedback of the connection does not wait for
  them. Feedback held behind a timeout operation that has waited 64 cycles
  is a further case in which a window update can take longer than 12
  cycles. Feedback and releases of the connection near a fire may be
  applied before or after it, within the fire time bound of the timeout
  tracker.
- Probe records are not ordered with the grants of their connection.
- Close then open with a timer node held. A node whose incarnation is not
  the connection's is dropped when it fires. A node of the incarnation
  that the open uses is kept and acts for the new connection.
- Feedback for a closed, or closed and reopened, connection is dropped by
  check 6 or 7.
- A request of a connection whose handshake is within 16 cycles of the
  CMD_CTRL write that starts a command on that connection may be applied
  before or after the command. A request whose handshake precedes the write
  by more than 16 cycles is applied before the command, however long the
  output, the pool or a full bank queue holds it back, and the command
  waits for it.
  Feedback of the connection whose handshake falls between that write and
  the command's completion may be applied before or after the command.
- Feedback, grant work and maintenance on one bank. Feedback records, the
  arrival and release operations and the maintenance operations (commands,
  timeout operations and scrub operations) share the four banks of the
  connection store by ``conn[1:0]``, one operation a bank and cycle. Where
  a feedback record and grant work need the same bank in a cycle, the side
  that lost the last such conflict on that bank wins. A command, a timeout
  operation or a scrub operation pending for 32 cycles takes its bank from
  grant work and feedback (see Scrub and Timer rate and RTO_MIN floor).
  Feedback records that have reached the store issue in their order,
  passing held ones. The oldest one that can issue gives its bank up, to
  grant work or to a maintenance operation, only when it has not lost a
  cycle at issue before and no later record would then reach the store's
  pick more than 3 cycles after its ``s_axis_fb`` handshake. Otherwise it
  keeps its bank against every client. When it gives its bank up, the
  oldest other record that can issue on a bank that grant work does not
  need and the maintenance operation does not take issues in its place. A
  record is excused from the bound when a feedback record no later than it
  that was held at issue (the held cases of Connection commands and Timer
  fires) issues after its handshake or has yet to issue. In the cycle after
  a feedback record kept a bank that grant work or a maintenance operation
  would otherwise have taken, ``s_axis_fb_tready`` is low. A feedback record
  therefore gives its bank up at most once, and its window update comes
  within the 12-cycle bound unless it is excused. A maintenance operation is
  kept from its bank by feedback in at most two cycles in a row, so a
  command, and a timeout operation while no command can issue, issues at the
  latest in the fourth cycle in a row in which it can. Grant work gets a bank in at least one of
  any three cycles in a row in which it needs the bank and feedback wants
  it; a cycle in which a maintenance operation takes the bank is not such a
  cycle.
- Pacing lead. A pacing node is drained LEAD ns before the start of its
  16 ns slot. The release operation of a node due at next_release issues
  before ``next_release - 64`` when LEAD covers the decision latency of
  64 ns plus the time from the drain to the issue of the release, which
  the reset value of 256 does with the output unstalled and the calendar
  within its release bound, so a paced grant's release time then equals
  its next_release. A node drained before a LEAD write is released as
  drained, and the new LEAD applies to slots not yet drained.

Limits
------

====================================  ========================================
Limit                                 Value
====================================  ========================================
stored next_release                   32 bits, kept by the scrub within 2^31
                                      ns of E
stored last_decrease                  14 bits of 1,024 ns, kept by the scrub
                                      within 2^13 ticks of E
stored min_start                      16 bits of 1,024 ns, min_rtt cleared
                                      by the scrub at 2^15 units
MIN_WINDOW for the exact window rule  at most 2^15 units (see note)
RTT sample and srtt                   below 2^20 ns
cwnd, inflight                        below 2^22 bytes
forward time step                     any size, followed 2^17 ns at once and
                                      then 8 ns a cycle (see Engine time)
E advance in n cycles                 at most ``2^17 + 8 * n`` ns once the
                                      reset sweep has ended
scrub pass                            ``16 * NUM_CONN`` cycles, one SCRUB
                                      every 16 cycles
scrub share of a bank                 one cycle in 64
E advance between two visits          at most ``2^17 + 8 * (16 * NUM_CONN
                                      + 63)`` ns, 1,180,152 ns at 8,192
                                      connections
largest timer rate                    one fire in 32 cycles
RTO_MIN floor                         ``ceil(NUM_CONN * 70.4 / 1024)`` ticks,
                                      564 at 8,192 connections
timer period                          1 to 65,535 ticks of 1,024 ns
stored boundary, boundary_old         32 bits, compared within 2^31 ns
stored due, timer wheel insert tick   20 bits of ticks, within 2^19 ticks
timer fire bound, steady operation    141 cycles after the due tick starts
calendar release bound                48 cycles plus 6 for each node made
                                      ready meanwhile, from the later of the
                                      node's insert and its drain time
calendar catch-up after a time step   ``18 * min(4096, N) + 3 * N + 4000``
                                      cycles for N held nodes
calendar overflow node time           low 32 bits of its 16 ns slot, within
                                      2^32 slots of its list's earliest
connection record                     308 bits with 135 of timer fields,
                                      plus 50 queue, 64 pacing and 16 per
                                      path slot, against a budget of 256
RAM macros (128 x 64), full size      736 store and pool, 212 timer wheel,
                                      320 calendar
RAM macros, place-and-route size      80 store and pool, 65 timer wheel,
                                      119 calendar
====================================  ========================================

The scrub leaves the timer's stored times as they are, and they need no
scrub. Every open connection fires at least once every RTO_MAX ticks plus
the fire bound, and an idle fire sets ``fire_count`` to 0, so a boundary is
compared only while it is at most two periods old.

A MIN_WINDOW above 2^15 units is accepted, but the scrub then ends a window
at the first visit at which it is 2^15 units old, so such a window lasts
between 2^15 units and 2^15 units plus one pass, and the exact rule no
longer holds. A connection whose SCRUB is dropped in many passes in a row
(at 8,192 connections, 11 for last_decrease and more for the other times),
which needs operations of it in flight through each of those windows, can
misjudge a stored time once. The effects are bounded: a late next_release delays the next grant by
up to 2^31 ns, a stale last_decrease blocks one decrease for up to one srtt,
and a stale min_start keeps a minimum for up to one window.

A pacing node put on the calendar's overflow list after a forward step of
more than 64 s, while the list already holds an earlier node, can be
released up to 2^31 ns early. The drain time of a pacing node is LEAD ns
before the start of its 16 ns slot.
