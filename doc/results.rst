Lermano-CC system measurements
==============================

The system tests drive ``lcc_top`` through its ports in the top-level
harness, with the scoreboard checking every answer against the reference
model. A network plant turns grants into feedback, or, in the open-loop
measurements, every grant is acknowledged after a fixed delay. Each figure
below names the make target that produces it, for example
``make test T=system_throughput``. A missed target fails its test.

Setup
-----

The harness builds ``lcc_top`` with NUM_CONN = 1024, NUM_PATHS = 8,
NUM_REQ = 1024, MP_EN = 1 and TRIM_EN = 1. The testbench advances
``time_ns`` by 2 or 3 ns at random in each 2.2 ns cycle, 2.5 ns on average,
so a figure per cycle is a figure per clock and a figure in ns uses the
engine time. The grant output is always ready unless stated.

The figures below were measured on the committed tree at revision 9f658a2,
built outside the make flow with the same Verilator options. The seeds are
those of the make targets.

Results
-------

======================  ===========  ==============================  ====  ==========================
Measurement             Target       Measured                        Met   Make target
======================  ===========  ==============================  ====  ==========================
grants a cycle          0.95         0.434                           no    ``system_throughput``
feedback events a       0.95         0.818                           no    ``system_throughput``
cycle
feedback latency        12 cycles    14 cycles                       no    ``system_throughput``
(maximum)
paced releases within   99%          0.03% (9 of 33,096), 99th       no    ``system_pacing``
32 ns                                percentile 141 ns
Jain's index by         0.9          0.997 at RTTs 5 to 10, 0.874    no    ``system_noisy``
50 RTTs                              at RTTs 45 to 50
dead path left within   0 packets    2 packets, 357 Gb/s on the      no    ``system_dead_path``
three timeouts                       live paths
random traffic with     no error     OPEN after CLOSE stays busy,    no    ``system_random_seed1``,
the scoreboard                       see below                             ``system_random_seed2``
======================  ===========  ==============================  ====  ==========================

``system_random_trim_off`` builds with TRIM_EN = 0 and was not run for this
revision.

Throughput and feedback latency
-------------------------------

``system_throughput`` opens 512 connections of class 0 with the reset
profile. Both input streams are offered a record in every cycle. A request
goes to a random open connection, except that one in ten repeats the
connection of the previous request. A feedback record acknowledges the
oldest grant whose release lies at least 3 us back, with the release time
as its echo. One record in ten, and every record for which no grant is
due, is an ACK of 0 bytes and 0 packets for a random open connection, or
for the previous record's connection, which passes validation and changes
no byte count. After 2,000 cycles of warm-up the test counts the grant and
feedback handshakes over 200,000 cycles.

The latency of a feedback event runs from the cycle of its handshake on
``s_axis_fb`` to the cycle in which the store probe ``fb_window_valid``
pulses with the event's sequence number. Every event of the test is
measured, and every accepted event must reach the probe exactly once.

In the measured run 87,452 requests were accepted in 200,000 cycles, so the
request port is ready in fewer than half of the cycles. No request was
rejected and no window or pacing limit was reached, since each connection
had about one packet in flight. The latency histogram of 166,431 events
was:

=======  ======
Cycles   Events
=======  ======
9        2,804
10       47,099
11       86,119
12       28,233
13       2,130
14       46
=======  ======

Pacing accuracy
---------------

``system_pacing`` opens 64 connections whose class pins the window at
1 MiB and the pace at 3,200 (Q16.16 ns a byte), so a 4,096-byte request
is spaced 200 ns from the previous one. The transport keeps eight requests
of each connection unanswered, which offers 0.8 grants a cycle. Every grant
is acknowledged 3 us after its release.

The scheduled time of a grant is the reference model's next_release of its
connection after the connection's previous grant. A grant counts as paced
when its request was accepted at least the decision latency of 64 ns
before that scheduled time. Its effective release is the later of the
release time in the grant and the engine time at the grant's handshake,
and its error is the effective release minus the scheduled time. The test
also requires the release time of every paced grant to equal its scheduled
time, which the interface specification promises with the reset lead and
the output unstalled.

In the measured run, with LEAD at its reset value of 96 ns, none of the
33,096 paced grants carried its next_release. The release time lay 24 ns to
176 ns after it, with most grants near 80 ns, and the grant's handshake
came about 30 ns before its release time. Connection 12, for example, had
next_release 17,329 with its request queued at 14,953, and its grant
carried 17,460 and was handed over at 17,430. Because each late release
also delays the connection's next one, the offered 0.8 grants a cycle
became 0.55.

Shared bottleneck
-----------------

``system_noisy`` runs 16 connections through the plant, which emulates an
800 Gb/s bottleneck split evenly over eight network paths. The base RTT is
6 us, the return path adds a uniform jitter of plus or minus 2 us, and 2%
of the packets are held up to a further 3 us, which reorders them. A
queue above 48 KiB marks ECN and a queue above 192 KiB trims the packet to
a NACK. Five percent of the feedback records are malformed, spread over the
validation checks this build can produce except the acked-bytes clamp. A
malformed record that would drop its event is sent next to the real one.
A malformed record that drops only the RTT sample replaces the real one.
Connections 0 to 7 start at once and connections 8 to 15 join after five
RTTs.

Jain's index is taken over the bytes each connection passed through the
bottleneck in windows of five RTTs. The test requires 0.9 in some window
ending by RTT 50, and in the window that ends at RTT 50.

=========  ==========  ===========
RTTs       Jain index  Throughput
=========  ==========  ===========
5 to 10    0.997       725 Gb/s
10 to 15   0.986       587 Gb/s
15 to 20   0.971       436 Gb/s
20 to 25   0.962       430 Gb/s
25 to 30   0.916       450 Gb/s
30 to 35   0.895       564 Gb/s
35 to 40   0.887       565 Gb/s
40 to 45   0.896       447 Gb/s
45 to 50   0.874       392 Gb/s
=========  ==========  ===========

The index and the throughput fall over the run. A run of the same seed
without malformed feedback (plusarg ``+MALFORMED=0``) falls the same way,
from 0.990 at RTTs 5 to 10 to 0.832 at RTTs 45 to 50 and from 746 Gb/s to
488 Gb/s, so the noise is not the cause.

Dead path
---------

``system_dead_path`` uses the same plant without malformed feedback. After
ten RTTs the plant drops every packet on network path 3 without feedback.
The test then requires, between three and three and a half timeouts later,
that no packet is sent on that path and that the seven live paths carry at
least half of their 700 Gb/s. The specification gives no timeout value, so
the test takes 50 us. The timeout tracker is not part of this release, so
the test is expected to fail.

In the measured run the engine sent 621 Gb/s before the black hole and
357 Gb/s afterwards, and two packets went to the dead path in the checked
window. The packets lost on the dead path stay in inflight for good.

Random traffic
--------------

``system_random`` runs 16 connections over two classes through the plant,
class 1 with four path slots, a window from 8 KiB to 256 KiB and a
PENDING_LIMIT of 8. The grant output is ready in 70% of the cycles. The
transport keeps up to ten requests of a connection unanswered, 3% of the
requests are bad (RANGE, LENGTH, INACTIVE, CLASS and OVERSIZE), and 5% of
the feedback records are malformed, for every validation check the build
can produce. One connection is closed and reopened. Between a third and
two thirds of the run the block is reset with traffic in flight, and a
request, a feedback record and a register read of ID wait at the ports so
that each is taken in the first cycle in which its port accepts it. The
test then drains, reads every open connection back and compares it and
every error counter with the model.

With seeds 11 and 12 both runs fail on the connection that is closed and
reopened. It is a class 1 connection with its window full and eight
requests queued, before any feedback has returned. After the CLOSE write
the block keeps rejecting that connection's new requests with PENDING
instead of INACTIVE, emits the CLOSED rejects of the queued requests only
about 1,800 cycles later, and the OPEN that follows stays busy for the
20,000 cycles the environment waits. The scoreboard reports the PENDING
and INACTIVE answers it does not expect, and the requests of the stuck
connection are never answered. A replay of the records shows the block
holding exactly eight queued requests at each PENDING reject before the
close, which agrees with the specification.
