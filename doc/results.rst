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

The figures below were measured with ``make test`` on the committed tree
that this document ships with, at the seeds of the make targets.

Results
-------

======================  ===========  ==============================  ====  ===============================
Measurement             Target       Measured                        Met   Make target
======================  ===========  ==============================  ====  ===============================
grants a cycle          0.95         0.997 (199,333 in 200,000)      yes   ``system_throughput``
feedback events a       0.95         0.999 (199,752 in 200,000)      yes   ``system_throughput``
cycle
feedback latency        12 cycles    12 cycles over 203,108 events   yes   ``system_throughput``
(maximum)
grants a cycle, full    0.95         0.998 (199,611 in 200,000)      yes   ``system_throughput_full_size``
size
feedback events a       0.95         0.999 (199,835 in 200,000)      yes   ``system_throughput_full_size``
cycle, full size
feedback latency, full  12 cycles    12 cycles over 203,182 events   yes   ``system_throughput_full_size``
size (maximum)
grants a cycle, every   0.95         0.991 (198,215 in 200,000)      yes   ``system_throughput_timers``
timer at the floor
feedback events a       0.95         0.998 (199,552 in 200,000)      yes   ``system_throughput_timers``
cycle, every timer at
the floor
feedback latency,       12 cycles    12 cycles over 203,285 events   yes   ``system_throughput_timers``
every timer at the
floor (maximum)
acknowledgement lag,    1 us, the    544 ns                          yes   ``system_throughput_timers``
every timer at the      test's
floor (maximum)         limit
grants a cycle, two     0.95         0.969 (193,757 in 200,000)      yes   ``system_throughput_banks``
heavy banks
feedback events a       0.95         0.980 (195,938 in 200,000)      yes   ``system_throughput_banks``
cycle, two heavy banks
feedback latency, two   12 cycles    12 cycles over 207,159 events   yes   ``system_throughput_banks``
heavy banks (maximum)
grants a cycle, 256     0.95         0.960 (191,966 in 200,000)      yes   ``system_throughput_skew``
connections on two
heavy banks
feedback events a       0.95         0.985 (197,016 in 200,000)      yes   ``system_throughput_skew``
cycle, 256 connections
on two heavy banks
feedback latency, 256   12 cycles    12 cycles over 211,018 events   yes   ``system_throughput_skew``
connections on two
heavy banks (maximum)
grants a cycle, 84 of   0.95         0.909 (181,726 in 200,000)      no    ``system_throughput_one_bank``
256 connections on one
bank
feedback events a       0.95         0.964 (192,721 in 200,000)      yes   ``system_throughput_one_bank``
cycle, 84 of 256
connections on one
bank
feedback latency, 84    12 cycles    12 cycles over 206,528 events   yes   ``system_throughput_one_bank``
of 256 connections on
one bank (maximum)
paced releases within   99%          100% (47,980 of 47,980), 99th   yes   ``system_pacing``
32 ns                                percentile 0 ns
paced release time      every one    every one of 47,980             yes   ``system_pacing``
equal to next_release
Jain's index by         0.9          0.9681 at RTTs 5 to 10          yes   ``system_noisy``
50 RTTs of the start
Jain's index in every   0.9          0.9229 lowest                   yes   ``system_noisy``
later window to the
black hole
Jain's index by         0.9          0.9001 at RTTs 50 to 55         yes   ``system_noisy``
50 RTTs of the black
hole
Jain's index in every   0.9          0.8189 at RTTs 55 to 60, 1 of   no    ``system_noisy``
later window                         11 windows below 0.9
dead path left within   0 packets    0 packets, 11 probes            yes   ``system_noisy``
three timeouts
bottleneck utilization  reported     68% to 98% by window, RTT 5     n/a   ``system_noisy``
                                     to 110
dead path left within   0 packets    0 packets, 7 probes             yes   ``system_dead_path``
three timeouts
random traffic with     no error     none for seeds 11 and 12, and   yes   ``system_random_seed1``,
the scoreboard                       for seed 13 with TRIM_EN = 0          ``system_random_seed2``,
                                                                           ``system_random_trim_off``
======================  ===========  ==============================  ====  ===============================

Throughput and feedback latency
-------------------------------

``system_throughput`` opens half of the connections, 512 in the default
build, in class 0. The class pins the window at 1 MiB (CWND_MIN, CWND_MAX
and CWND_INIT) and the pace at 0 (PACE_MIN and PACE_MAX), so that neither
the window nor the pace can hold a request back and the figures measure the
engine alone. Both input streams are offered a record in every cycle. A
request goes to a random open connection, except that one in ten repeats the
connection of the previous request. Lengths are uniform from 64 bytes to
LENGTH_MAX.

Every grant is acknowledged 3 us after its release. A feedback record
acknowledges every due grant of one connection, at most 32 packets, with
the newest release time as its echo, so a backlog of due grants is absorbed
in fewer records and acknowledged bytes keep pace with granted bytes. One
acknowledgement in nine is split into two records sent back to back, so one
acknowledging record in ten repeats the connection of the record before it
and carries real bytes. An acknowledgement that goes out more than 500 ns
after its oldest grant fell due is sent as one record and never split,
because a receiver that falls behind coalesces its acknowledgements and a
split pair would cost the port a record that it cannot spare. The test
reports how many acknowledgements it split and how many it sent whole for
that reason. When no grant is due, the test sends an ACK of 0 bytes for a
random open connection, which passes validation and changes no byte count.
After 2,000 cycles of warm-up the test counts the grant and feedback
handshakes over 200,000 cycles. It fails if an acknowledgement goes out
more than 1 us after it fell due, since the stream would then no longer
keep pace.

The latency of a feedback event runs from the cycle of its handshake on
``s_axis_fb`` to the cycle in which the store probe ``fb_window_valid``
pulses with the event's sequence number. Every event of the test is
measured, from the warm-up to the drain, and every accepted event must
reach the probe exactly once.

The test also sorts every measured cycle by what the store's release issue
did in it. A cycle in which a release issued counts as granted, parked or
rejected, according to that release's outcome at its record stage. Any
other cycle counts under the first cause that applies, in the order of the
grant cause table in Throughput figures, and under other when none does.
The arrival issue is sorted in the same way, since every grant needs an
arrival operation. The test reads these signals through hierarchical
references in the harness: the store's release and arrival issue, its
arrival and release queue counts, the candidates and output and insert
credits of both clients, the bank each other client issued to, the release
outcome at its record stage, the calendar's ready lists and node count,
and the intake's free node count.

In each measured cycle the test also counts whether the intake refused a
request at ``s_axis_txreq`` and whether the store refused an arrival that
the intake offered it, and it averages the request pool nodes in use and
the calendar's nodes over the measured cycles. The store takes no request
from the intake while the arrival queue of any bank is full, so one bank's
full queue of sixteen entries stops the intake for all four banks.

``system_throughput_full_size`` runs the same test at NUM_CONN = 8192,
NUM_PATHS = 16 and NUM_REQ = 4096, with 4,096 connections open.

Throughput with every timer armed
---------------------------------

``system_throughput_timers`` runs the same measurement with RTO_MIN at the
floor for its 512 open connections, 40 ticks at the harness's 2.5 ns of
engine time a cycle, so that fires come at the specified rate of one in 32
cycles. After the run it reads 16 of the connections back and requires
their stored due tick to have advanced by the run's length within two
timer periods.

The output carries one grant, probe or reject a cycle, and a fire sends at
most one probe. At one fire in 32 cycles the probes therefore leave at
least 31 output cycles in 32, 0.969 a cycle, for grants. This arithmetic
sets the largest timer rate in the interface specification (Timer rate and
RTO_MIN floor).

The acknowledgement lag is the engine time from a grant's due time, 3 us
after its release, to the cycle in which the test builds the record that
acknowledges it. It measures the backlog of the test's feedback source, not
the late answer of one grant.

Throughput with the connections on two banks
--------------------------------------------

``system_throughput_banks`` runs the measurement of
``system_throughput_timers`` on a set of open connections that loads two
store banks more than the other two. The store bank of a connection is
bits 1:0 of its number. The test opens all 256 connections of banks 0 and
2 and 185 of the 256 of banks 1 and 3, spread evenly over their numbers,
so 29% of the 882 open connections sit on each of banks 0 and 2 and 21% on
each of the others. Requests and the 0-byte ACKs that fill the feedback
stream go to random open connections, so each bank carries its share of
grant work and feedback. RTO_MIN is 69 ticks, so that the 882
connections at 2.5 ns a cycle give one fire in 32.04 cycles. The
test warms up for 10,000 cycles before the 200,000 counted cycles and has
the targets of ``system_throughput``: 0.95 grants and 0.95 feedback events
a cycle, and at most 12 cycles from each feedback handshake to its final
window. It also requires ``s_axis_fb_tvalid`` high in every counted cycle,
and it reports the cycles in which ``s_axis_fb_tready`` was low and the
open connections of each bank.

``system_throughput_skew`` makes the same measurement at the default
parameters, NUM_CONN = 8192, NUM_PATHS = 16 and NUM_REQ = 4096, on 256
open connections, 75, 54, 74 and 53 of them on banks 0 to 3. The j-th
connection of bank b is ``80 * j + 12 + b``, so 29% of the open connections
sit on each of banks 0 and 2. RTO_MIN is 20 ticks, which gives one fire in
32 cycles. A record acknowledges the due grants of one connection and one
slot, and one record in nine is split in two however late it is. The
acknowledgements therefore fall behind, and their lag is reported, not
bounded. The test otherwise has the targets and the checks of
``system_throughput_banks`` and prints the same figures. ``SEED`` on the
make command line, 1 by default, sets its stimulus seed as well as the
random initial values. The plusarg ``+open_by_bank=<a>,<b>,<c>,<d>``
opens other counts on banks 0 to 3 with the same RTO_MIN.

``system_throughput_one_bank`` runs the test of ``system_throughput_skew``
with ``+open_by_bank=57,84,58,57``, so that 84 of the 256 open connections
sit on bank 1. It is a known failure on its grant figure (Bank skew). Its
log names the test it runs, ``system_throughput_skew``, in its error line.

Throughput figures
------------------

The tables of this section are from one run of each throughput make
target on this tree, each over 200,000 measured cycles. Their
columns are the runs of ``make test T=system_throughput`` (default),
``T=system_throughput_full_size`` (full size),
``T=system_throughput_timers`` (timers), ``T=system_throughput_banks``
(banks), ``T=system_throughput_skew`` (skew) and
``T=system_throughput_one_bank`` (one bank). Grants, feedback events and
the largest feedback latency of each run are in Results.

=============================================  =======  =========  =======  =======  =======  ========
Figure                                         default  full size  timers   banks    skew     one bank
=============================================  =======  =========  =======  =======  =======  ========
open connections                               512      4,096      512      882      256      256
requests taken at ``s_axis_txreq``             199,339  199,613    198,555  193,789  194,566  184,265
rejects                                        0        0          0        0        0        0
probes                                         0        0          1,045    350      5,974    6,045
cycles the intake refused a request            661      387        1,445    6,211    5,434    15,735
cycles the store refused an arrival            661      387        1,445    6,211    5,433    15,735
request pool nodes                             1,024    4,096      1,024    1,024    4,096    4,096
pool nodes in use, average                     95.2     92.1       222.2    147.6    1,292.9  1,345.2
calendar nodes, average                        28.6     29.0       97.6     67.9     167.2    181.5
acknowledgements split in two                  19,665   19,765     17,153   19,287   19,342   18,868
acknowledgements sent whole, over 500 ns late  0        0          2,793    0        0        0
acknowledging records back to back             19,666   19,765     17,154   19,288   19,341   18,868
their share of the acknowledging records       9.8%     9.9%       8.6%     9.8%     9.8%     9.8%
acknowledgement lag, maximum (ns)              216      328        544      471      2,625    849
``s_axis_fb_tready`` low, cycles               not      not        not      4,062    2,984    7,279
                                               counted  counted    counted
most scoreboard states of one connection       16       5          871      297      1,584    972
processor time of the run (s)                  69.9     166.8      250.3    131.3    181.5    168.0
=============================================  =======  =========  =======  =======  =======  ========

Every feedback event took 10 to 12 cycles from its handshake to its final
window. The events of each run, warm-up and drain included, fell as below.
The last column is ``make test T=top_apply_latency``, which measures the
same latency on 64 connections of class 2 at full load on both streams
for 30,000 cycles while the class switches between two profiles every 100
to 500 cycles. It made 64 applies.

======  =======  =========  =======  =======  =======  ========  =================
Cycles  default  full size  timers   banks    skew     one bank  top_apply_latency
======  =======  =========  =======  =======  =======  ========  =================
10      32,978   25,831     34,125   52,265   48,208   49,708    7,337
11      169,379  176,882    167,344  148,137  157,098  142,402   20,985
12      751      469        1,816    6,757    5,712    14,418    2,622
======  =======  =========  =======  =======  =======  ========  =================

The measured cycles fell by grant cause as below. A release parked on its
window, a release rejected or stale, a command taking the bank of a ready
release, a release waiting for an output credit, a full release queue
under a ready calendar node, requests in the pool with no node in the
calendar, intake backpressure and no request offered each counted 0
cycles in every run. The table counts a release in the cycle in which it
issued, and the grant count of Results counts the handshake at the
output, so the two differ by a few grants at the edges of the window.

===========================================  =======  =========  =======  =======  =======  ========
Cycle                                        default  full size  timers   banks    skew     one bank
===========================================  =======  =========  =======  =======  =======  ========
release issued and granted                   199,333  199,611    198,215  193,757  191,968  181,729
release ready, bank taken by feedback        608      364        1,603    5,407    6,781    12,993
release ready, bank taken by arrival         39       24         72       672      1,057    4,362
release waiting, no insert credit            0        0          9        1        0        0
release waiting, held behind its connection  2        0          5        42       36       288
no ready node, calendar nodes not yet due    0        0          0        2        0        0
other                                        18       1          96       119      158      628
===========================================  =======  =========  =======  =======  =======  ========

The arrival issue fell by cause as below. A command taking the bank of a
waiting arrival, an arrival waiting for an output credit and no arrival
waiting in the store each counted 0 cycles in every run.

===========================================  =======  =========  =======  =======  =======  ========
Cycle                                        default  full size  timers   banks    skew     one bank
===========================================  =======  =========  =======  =======  =======  ========
arrival issued                               199,338  199,612    198,556  193,793  194,567  184,267
arrival ready, bank taken by feedback        594      368        1,295    5,355    4,503    11,602
arrival ready, bank taken by release         34       19         33       650      513      2,623
arrival waiting, no insert credit            0        0          9        1        0        0
arrival waiting, held behind its connection  20       1          12       62       233      884
other                                        14       0          95       139      184      624
===========================================  =======  =========  =======  =======  =======  ========

In the default and full-size runs a release issued in all but 667 and 389
of the measured cycles, and feedback took the bank of the ready release in
most of the others. Every record that the port took in the measured window
of any run acknowledged bytes, so the feedback source always had a due
acknowledgement and the port, not the source, set the feedback figure.
Acknowledged bytes kept pace with granted bytes, 924,778,516 of 924,894,654
in the default run.

With every timer armed the output also carried 1,045 probes, so grants and
probes took 199,260 of the 200,000 output cycles. The pool held more than
twice as many requests as in the default run and the calendar more than
three times as many nodes. The source's lag passed 500 ns at times, so it
sent 2,793 acknowledgements whole in place of splitting them, and 8.6% of
the acknowledging records repeated the connection of the record before
them. The worst acknowledgement went out 544 ns after it fell due, within
the test's limit of 1 us. The scoreboard checked every answer, except that
three of the READs of the sampled connections did not check ai_count,
whose list of candidate values the scoreboard had dropped.

On the crowded banks feedback and arrival took the bank of a ready release
in 3.0% of the measured cycles of the banks run, 3.9% of the skew run and
8.7% of the one-bank run, against 0.3% in the default run. The intake
refused a request in 6,211, 5,434 and 15,735 cycles, about as many as
those in which the store refused it an arrival, because a full arrival
queue of a crowded bank stops the intake for every bank.
``s_axis_fb_tvalid`` was high in every measured cycle, and
``s_axis_fb_tready`` was low in 4,062, 2,984 and 7,279 of them. The port
lowers it in the cycle after a feedback record kept a bank that grant work
or a maintenance operation would otherwise have taken (interface
specification, Ordering). In the skew and one-bank runs the intake took
2,600 and 2,539 more requests than the output granted, and the pool held
1,292.9 and 1,345.2 requests on average. Their acknowledgement lag, which
these two tests report without a bound, reached 2,625 ns and 849 ns.

Bank skew
---------

A store bank carries one operation a cycle, shared by feedback, the
arrival and release operations and the maintenance operations (interface
specification, Ordering). Each grant costs its connection's bank an arrival
and a release operation beside its feedback, and the scrub takes one cycle
in 64 of every bank. With requests and feedback spread over random open
connections, a bank that holds a fraction f of the open connections
therefore carries about

``f * (0.95 + 0.95 + 0.95 + 1/32) + 1/64``

operations a cycle at the targets of 0.95 grants and 0.95 feedback events a
cycle and one fire in 32 cycles. The three terms of 0.95 are the arrival,
the release and the feedback, and 1/32 is the timeout operations. The load
reaches one operation a cycle at 87.5 of 256 connections on one bank.

The set of ``system_throughput_skew`` splits 149 of its 256 connections
onto banks 0 and 2 and 107 onto banks 1 and 3. About one random set of 256
of the 8,192 connections in a hundred splits as unevenly between banks 0
and 2 and banks 1 and 3, and one in 37 puts as many on some two banks. The
set of ``system_throughput_one_bank`` is as uneven by its largest bank, 84
connections, as about one random set in a hundred. These probabilities are
exact tails of the multivariate hypergeometric draw of 256 connections,
computed outside the make targets.

The table gives the runs of the skew test on other sets. The heaviest-bank
load is that of the formula above. The runs were made by hand, not by a
make target, with the test's model run directly and ``+open_by_bank`` at
seed 1. The default set ran at seeds 2 and 3 in the same way, without the
plusarg. The row of the default set at seed 1 is the run of ``make test
T=system_throughput_skew``, and the row with 84 connections on bank 1
gives the figures of ``make test T=system_throughput_one_bank``, which runs
the same set at the same seed.

======================  ====  ===========  =========  ================  ================  ========  =======  ====
Set                     Seed  Open by      Heaviest   Grants a cycle    Feedback events   Latency   Intake   Both
                              bank         bank load                    a cycle           maximum   refused  met
                              0/1/2/3                                                     (cycles)  cycles
======================  ====  ===========  =========  ================  ================  ========  =======  ====
default                 1     75/54/74/53  0.860      0.9598 (191,966)  0.9851 (197,016)  12        5,434    yes
default                 2     75/54/74/53  0.860      0.9597 (191,941)  0.9863 (197,254)  12        5,104    yes
default                 3     75/54/74/53  0.860      0.9605 (192,094)  0.9856 (197,119)  12        5,418    yes
heavy banks 0 and 1     1     75/74/54/53  0.860      0.9596 (191,926)  0.9862 (197,239)  12        5,077    yes
three heavy, one light  1     45/70/71/70  0.815      0.9682 (193,631)  0.9936 (198,726)  12        2,262    yes
one heavy bank of 75    1     75/61/60/60  0.860      0.9628 (192,565)  0.9913 (198,255)  12        3,744    yes
one heavy bank of 77    1     77/60/60/59  0.882      0.9536 (190,722)  0.9851 (197,026)  12        6,471    yes
one heavy bank of 78    1     78/60/59/59  0.894      0.9479 (189,572)  0.9820 (196,396)  12        8,079    no
one heavy bank of 79    1     79/59/59/59  0.905      0.9436 (188,711)  0.9799 (195,975)  12        9,256    no
two heavy, unequal      1     53/82/69/52  0.939      0.9252 (185,035)  0.9678 (193,560)  12        12,926   no
one heavy, one light    1     82/64/47/63  0.939      0.9247 (184,934)  0.9685 (193,707)  12        13,894   no
one heavy bank of 84    1     57/84/58/57  0.961      0.9086 (181,726)  0.9636 (192,721)  12        15,735   no
======================  ====  ===========  =========  ================  ================  ========  =======  ====

Every run kept feedback above 0.95 events a cycle and every event within
12 cycles, and every set that missed failed on grants alone. With one heavy
bank and three equal ones, both figures are met with 77 connections on the
heavy bank and the grant figure is missed with 78, at loads of 0.882 and
0.894, below the one operation a cycle that the bank carries. The margin
at 77 is 0.0036 grants a cycle, and the default set moved by at most
0.0008 over seeds 1 to 3. Sets with 78 or more connections on one bank
miss the grant figure, and every such set run here did. A random set of
256 connections puts 78 or more on one bank with probability 0.102, so
about one random set in ten has such a bank. Sets with a bank of 78 or
more whose other banks are unequal were run only at 82 and 84
connections. This limit is the known issue "Grant throughput with one
heavily loaded bank" in Known issues of the README.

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

In the run of ``make test T=system_pacing``, with LEAD at its reset value
of 256 ns, the output carried 47,980 grants in 60,000 measured cycles,
0.80 a cycle. Every one of them was paced, every one carried exactly its
scheduled time, and the release error was 0 ns for each. Every grant's
handshake came at least 60 and at most 191 ns before its scheduled time,
as below in bins of 16 ns.

============================  ======
ns before the scheduled time  Grants
============================  ======
176 to 191                    3,277
160 to 175                    22,830
144 to 159                    15,606
128 to 143                    2,561
112 to 127                    1,003
96 to 111                     1,867
80 to 95                      751
64 to 79                      82
60 to 63                      3
============================  ======

Shared bottleneck
-----------------

``system_noisy`` runs 16 connections of class 0 through the plant. Each
packet leaves on the network path that its entropy hashes to, one of eight
paths of 400 Gb/s, and every path then feeds one shared egress queue of
800 Gb/s, the bottleneck. Either queue marks ECN above 48 KiB and trims the
packet to a NACK above 192 KiB. The base RTT is 6 us, the return path adds
a uniform jitter of plus or minus 2 us, and 2% of the packets are held up
to a further 3 us, which reorders them. Five percent of the feedback
records are malformed, spread over the validation checks this build can
produce except the acked-bytes clamp. A malformed record that would drop
its event is sent next to the real one. A malformed record that drops only
the RTT sample replaces the real one. Connections 0 to 7 start at once and
connections 8 to 15 join after five RTTs. Class 0 runs with an RTO_MIN of
16 ticks, so that the timer period is set by the srtt, at about 28 us.

At RTT 50 the plant drops every packet on network path 3 without feedback.
Three timer periods after that, no data packet may use the path. Probes
are counted and reported apart, since a probe on a new entropy may still
hash to the dead path. The run lasts 110 RTTs.

Jain's index is taken over the bytes each connection passed through the
bottleneck in windows of five RTTs, and the utilization is the bottleneck's
bytes over its capacity in the same window. The test requires an index of
0.9 in some window ending by RTT 50, and 0.9 in every window after that one
to the end of the run.

==========  ==========  ===========  ===========
RTTs        Jain index  Throughput   Utilization
==========  ==========  ===========  ===========
5 to 10     0.9681      711.1 Gb/s   88.9%
10 to 15    0.9657      783.2 Gb/s   97.9%
15 to 20    0.9513      766.8 Gb/s   95.8%
20 to 25    0.9229      641.2 Gb/s   80.1%
25 to 30    0.9614      782.1 Gb/s   97.8%
30 to 35    0.9566      642.3 Gb/s   80.3%
35 to 40    0.9797      759.1 Gb/s   94.9%
40 to 45    0.9602      685.9 Gb/s   85.7%
45 to 50    0.9757      731.8 Gb/s   91.5%
50 to 55    0.9001      540.7 Gb/s   67.6%
55 to 60    0.8189      679.4 Gb/s   84.9%
60 to 65    0.9141      701.2 Gb/s   87.7%
65 to 70    0.9530      777.7 Gb/s   97.2%
70 to 75    0.9513      634.6 Gb/s   79.3%
75 to 80    0.9643      767.9 Gb/s   96.0%
80 to 85    0.9638      680.5 Gb/s   85.1%
85 to 90    0.9688      706.7 Gb/s   88.3%
90 to 95    0.9558      711.1 Gb/s   88.9%
95 to 100   0.9667      723.1 Gb/s   90.4%
100 to 105  0.9683      747.1 Gb/s   93.4%
105 to 110  0.9766      651.0 Gb/s   81.4%
==========  ==========  ===========  ===========

The table is from the run of ``system_noisy`` at its seed, 3, in the local
CI run of commit 7aff621, on the coverage build of ``make ci``. No data
packet went to the dead path more than three timer periods after it died,
and 11 probes did. The index reached 0.9 in the first window and stayed
between 0.92 and 0.98 until the black hole. The window of RTTs 50 to 55
after it was at 0.9001, so recovery took one window, but the next fell to
0.8189 when the bytes left on the dead path were written off, two fires
after they were sent, so the test fails. The reference model agreed with
the RTL on every operation.

The five seeds below ran on the tree with the present path rules and
before this round's changes to the issue stage, the feedback pipeline and
the wheels, with ``make test T="system_noisy system_dead_path" SEED=n``.
The columns give the RTTs from the start and from the black hole to the
first window at or above 0.9, and the lowest later window of each span.

====  ==================  ==================  =========  ================
Seed  From the start      From the black      Dead path  system_dead_path
                          hole                packets    packets
====  ==================  ==================  =========  ================
3     10 RTTs, 0.9452     5 RTTs, 0.9090      0          0
4     10 RTTs, 0.9309     5 RTTs, 0.8752      0          0
5     10 RTTs, 0.9403     5 RTTs, 0.9377      0          0
6     10 RTTs, 0.9277     5 RTTs, 0.8484      0          0
7     10 RTTs, 0.9573     15 RTTs, 0.9571     0          0
====  ==================  ==================  =========  ================

Seeds 4 and 6 failed the index in the same way as seed 3 on this tree, and
every seed passed the dead-path check in both tests. The silent-slot rule
before the present rules gave lowest later windows of 0.8004, 0.7790 and
0.8764 at seeds 3, 5 and 6.

Dead path
---------

``system_dead_path`` uses the same plant and class without malformed
feedback. After ten RTTs network path 3 becomes a black hole. The test
then requires, over the ten RTTs that start three timer periods later, that
no data packet is sent on that path and that the bottleneck stays at least
half busy. In a run of ``make test T=system_dead_path`` on this tree no
data packet and 7 probes went to the dead path in that window, the
bottleneck was 86.6% busy, and the test passed.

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

In the last full run all three seeds passed. Their earlier PENDING
rejects came from the scoreboard, which matched an arrival reject to the
oldest queued request of the same length. The specification now states that
the arrival rejects of one connection leave in request order, and the
directed tests top_pending_same_length, top_pending_equal_lengths and
top_close_arrival_race keep the reduced cases.

Synthesis
---------

``make synth`` runs the stock OpenROAD-flow-scripts synthesis of
``lcc_top`` for ASAP7 from ``syn/config.mk`` and then times the netlist
with OpenSTA through ``syn/synth_timing.tcl``. The timing uses the slow
corner libraries and the 2.2 ns clock of ``syn/constraint.sdc``. Every
path is timed, the reset among them. The ``rst`` input drives only the
reset register, the skid resets and the AXI4-Lite port, and is timed like
any input. The nets of the reset register (``reset_reg``), and the nets
that it drives through inverters and buffers, have no buffer tree before
placement, so each is timed as if its driver fed a tree of eight-way
buffers, 60 ps for the driver and for each level, with a 40 ps slew at its
loads, in place of its unbuffered load. The report's first line counts
those nets and their loads. The report ``build/orfs/reports/asap7/lcc/full/lcc_timing.rpt`` gives WNS,
TNS, the ten worst endpoints with their start points and logic depth, the
cell area, flop count, macro count and macro RAM bits of each top-level
instance, every RAM wrapper left in flops with its flop count, and the ten
paths in full. The target fails when WNS, TNS, one of the ten path lines,
the unit table or the RAM wrapper count is missing. Synthesis is
hierarchical (``SYNTH_HIERARCHICAL``), so ABC maps each module above the
platform's keep size on its own. ``make synth
SYNTH_VARIANT=pnr`` does the same at 1,024 connections with 8 paths and
writes its report under ``pnr`` in place of ``full``. ``make synth
SYNTH_TOP=lcc_cal_engine`` synthesizes and times that one module alone at
its default parameters, which are the full size, and writes its report
under the module's name.

The flow stops on any inferred memory of more than 4,096 bits. Before
``--no-implicit-memories`` was set, ``make synth`` stopped there, because
Yosys inferred 156 memories from register arrays and eight of them exceeded
the limit.

==========================================  =============  ======
Array                                       Shape          Bits
==========================================  =============  ======
store forwarding slots, path rows           4 x 2,304      9,216
store FB pipeline, raw path rows            8 x 1,024      8,192
store REL pipeline, raw path rows           8 x 1,024      8,192
store forwarding slots, window              4 x 1,584      6,336
store FB, ENQ and REL pipelines, records    2 x 2,928      5,856 each
store forwarding slots, pace                4 x 1,408      5,632
==========================================  =============  ======

All eight are pipeline registers or forwarding slots. They are read at
constant indices, every slot or stage at once, so a one-port RAM cannot
hold them and they stay in flops. The frontend therefore runs with
``--no-implicit-memories``, which turns no register array into a memory,
and the limit stays at 4,096 bits as a check. With it, the full-size
``make synth`` passes the memory check.

Every RAM is an ``lcc_ram_1r1w`` of more than 4,096 bits at both sizes.
A Yosys elaboration of ``rtl/lcc.f`` and ``rtl/lcc_pnr.f`` with
``SYNTHESIS`` defined, run by hand in the way ``make elab`` reads them,
tiles all 37 wrapper instances from ``fakeregfile_128x64`` macros, 1,536 at
full size and 320 at the place and route size, as the RAM budget in the
Architecture manual gives.

The full-size ``make synth`` finished once, of the tree before the store
was split into its ``lcc_store_*`` modules, after 137 minutes. ABC mapped
its flat netlist of 635,277 nodes with the flow's speed script in about 130
of them. Its ``synth_stat.txt`` gives 641,211 cells and 508,627 um2, of
which 1,536 ``fakeregfile_128x64`` macros take 422,689 um2 and 90,046 flops
take 32,822 um2. Its OpenSTA report, run with ``syn/synth_timing.tcl`` on that netlist,
gives WNS -13,252.3 ps and TNS -122,170,008 ps at 2.2 ns. The worst paths
all start at ``u_calendar.u_engine.lane_turn_reg[0]`` and end at
``u_calendar.u_engine.read1_node_reg`` (logic depth 15 to 18) or at the
read address of the coarse link macros (-10,906.1 ps, depth 18). Before
placement that register drives all 256 macro rows without buffers, so part
of the delay is fanout. The netlist is flat, so the unit table gives flops
and macros by unit but puts every unnamed gate under ``lcc_top``.

==============  =======  =====  ==========
Unit            Flops    RAMs   RAM bits
==============  =======  =====  ==========
store           52,250   608    4,980,736
calendar        24,179   928    7,602,176
CSR             6,213    0      0
intake          4,347    0      0
output merge    2,527    0      0
skids, WRR      464      0      0
top level       66       0      0
==============  =======  =====  ==========

``make synth SYNTH_VARIANT=pnr SYNTH_HIERARCHICAL=1``, which maps each
module above the platform's keep size on its own, mapped the intake and
the calendar's submodules within eight minutes and then spent more than
twelve minutes on ``lcc_calendar`` itself, whose own logic came to 167,565
nodes, without finishing. The calendar's four slot bitmaps of 4,096 bits
each, and their set, clear and search logic, do not shrink at the place and
route size. Before elaboration drops unused bits, the full-size block holds
about 112,800 flop bits, among them those four bitmaps, the intake's free
map of 4,096 bits and the store's pipeline registers and forwarding slots.

A full-size ``make synth`` of commit d3512a8, the tree before the fixes
below, ran out of memory in ABC after 74 minutes on a machine shared with
other jobs, and gave no report.

``make synth SYNTH_VARIANT=pnr`` of commit d3512a8, the tree before the
link read fixes below, finished after 3 hours 14 minutes on a shared
machine, most of it in flat ABC. It gives 710,236 cells and 215,454 um2, of
which 440 ``fakeregfile_128x64`` macros take about 121,000 um2, so every RAM
maps to the platform's register file macros at that size too. Its OpenSTA
report gives WNS -2,199.0 ps and TNS -11,786,166 ps at 2.2 ns. The worst
paths run from the calendar's ``insert5_slot_reg`` to ``last_entry_reg`` of
the fine head table (logic depth 13), and from the timer wheel's insert
stage to its own head table, the same head table write that fails by 226 ps
when the module is timed alone.

=============  ==========  ======  ======  ==========
Unit, pnr      Area (um2)  Flops   Macros  RAM bits
=============  ==========  ======  ======  ==========
store          94,015.3    70,696  248     2,031,616
calendar       59,856.7    19,261  192     1,572,864
CSR            2,666.0     7,314   0       0
output merge   1,090.2     2,991   0       0
intake         457.4       1,255   0       0
other units    227.0       623     0       0
top level      57,141.7    2       0       0
=============  ==========  ======  ======  ==========

The netlist is flat, so gates that lost their hierarchy count under the top
level. A full-size run of the tree with the link read fixes was still in ABC
after 100 minutes, with no report yet.

The hierarchical runs below are OpenSTA reports of ``syn/synth_timing.tcl``
on a clean clone of the commit named, on a machine shared with tests and
other synthesis runs.

==================  ============  ===========  ==============  =========
Run                 Commit        Wall time    WNS (ps)        TNS (ps)
==================  ============  ===========  ==============  =========
full size           087efde       62 min       -8,205.8        -24,929,981.1
1,024 connections   087efde       47 min       -1,091.8        -1,262,433.2
full size           81cee36       88 min       -457.1          -487,837.6
full size           e80ba5c       150 min      -35.1           -2,007.2
1,024 connections   e80ba5c       129 min      -95.4           -7,314.0
full size           f6a4cf0       122 min      2.7             0.0
1,024 connections   f6a4cf0       106 min      190.4           0.0
full size           ab9588e       66 min       177.3           0.0
1,024 connections   ab9588e       54 min       194.6           0.0
full size           96fbfae       58 min       115.1           0.0
full size           544d7e7       58 min       79.6            0.0
full size           296a94d       62 min       79.6            0.0
1,024 connections   296a94d       54 min       160.2           0.0
full size           20d9efb       88 min       79.6            0.0
full size           2a1cd74       52 min       139.6           0.0
1,024 connections   2a1cd74       42 min       196.8           0.0
==================  ============  ===========  ==============  =========

The runs before commit ab9588e left every path from ``rst`` untimed, by a
false path, and ``rst`` then reached every unit's reset unregistered from
the port. Commit ab9588e resets the units from ``reset_reg`` and is the
first tree whose runs time the reset. Its worst reset paths start at
``reset_reg`` and end at the bank read address of the issue pick
(``u_store/u_issue.u_pick/bank_rd_addr``), with 771.9 ps of slack at full
size and 776.3 ps at 1,024 connections, and from the ``rst`` port, whose
skid reset reaches the same registers through the feedback skid's ready and
the store's feedback-behind flag, 544.8 ps and 549.3 ps. At full size the
estimate covers 4,191 nets with 41,988 loads, and 3,828 nets with 38,362
loads at 1,024 connections. The ten worst paths of both runs start at a
stage address register of the release pipeline
(``u_store/u_datapath.u_release_pipeline/rel_stage_addr``) and end at the
control law's registered inflight operand, at a logic depth of 39 to 43.
The pool link array's write address, the worst path of f6a4cf0 at full
size, is no longer among them.

Commit 96fbfae adds the command's wait for the intake, the AXI4-Lite port
that takes a write whole and gates its response valids, and the backoff
rule. The next commit, ac07d0d, reads the connection of a skid's second
entry from the skid in place of two shadow registers, and this run is not
of it. At full size its ten worst
paths run from the control law's ``cwnd_reg[2]`` back to ``cwnd_reg``, at a
logic depth of 45, with 115.1 to 119.2 ps of slack. Its worst reset paths
have 793.9 ps from ``reset_reg`` and 672.2 ps from ``rst``, which now
reaches ``s_axil_wready`` through the write handshake. The estimate covers
4,253 nets with 42,618 loads. No 1,024-connection run was made of it.

Commit 296a94d drives the AXI4-Lite write readies from a register. Its RTL differs from that of 544d7e7 (the
RTL of ac07d0d) only in that port, and both full-size runs give the same
ten worst paths, from the control law's ``cwnd_reg[1]`` back to
``cwnd_reg``, at a logic depth of 44, with 79.6 to 82.6 ps of slack. The
run of 96fbfae had 35.5 ps more slack on the same loop, although the law
is the same in the three trees, so the loop's margin moves by that much
from one run to another. At 1,024 connections the worst paths of 296a94d
start at the release pipeline's stage address register
(``u_store.u_datapath.u_release_pipeline/rel_stage_addr[58]``) and end at
the window's ``live_reg`` and the control law's inflight operand, at a
logic depth of 41, with 160.2 to 167.7 ps. The estimate of the reset tree
covers 4,189 nets with 41,973 loads at full size and 3,808 nets with 38,165
loads at 1,024 connections. The block takes 1,268 macros at full size
(calendar 320, store 948) and 264 at 1,024 connections (calendar 119,
store 145). The full-size runs of 544d7e7 and 296a94d overlapped, and
both runs of 296a94d ran beside the tests of other work.

Commit 20d9efb has the RTL of 296a94d, and its full-size run gives the
same worst paths and slack. The runs of 2a1cd74 are of the issue stage
with the feedback stand-in and the port stop. Their RTL was taken from the
work tree before the commit and differs from the commit's in one comment
of ``lcc_issue_pick.v``. At full size the worst path starts at a read data
output of a bank's record macro
(``u_store/u_datapath.u_banks/g_bank[3].u_record``) and ends at the
timeout operation's product register (``u_store/u_timeout/u_op/a_product_reg``),
at a logic depth of 41, and the ten worst paths have 139.6 to 157.0 ps of
slack. The control law's ``cwnd_reg`` loop is not among them, although
the law is the same as in 296a94d, so that loop's margin moves by more
than 60 ps from one run to another. At 1,024 connections the worst paths
start at the release pipeline's stage address register and end at the
window's ``live_reg`` and the control law's inflight operand, at a logic
depth of 39 to 43, with 196.8 to 216.4 ps. The estimate of the reset tree
covers 4,189 nets with 41,973 loads at full size and 3,811 nets with 38,198
loads at 1,024 connections. The macros are those of 296a94d, 1,268 and
264. Both runs of 2a1cd74 and the run of 20d9efb ran beside the tests of
other work.

Commit 087efde is the tree before the read stage of the RAM wrapper. In
both of its runs the worst paths ran from the maintenance operation's
connection register (``u_store.u_maint/op_conn``) through the issue logic
of ``lcc_store_issue`` to the bank read address, which reached every macro
of a bank without a register, and the next groups started at the class
registers of the feedback and release pipelines and went through the
profile lookup. Commit 81cee36 has the bank arrays' read stage, the profiles
looked up a stage ahead, the head tables' read stage and the rule that a
feedback record loses its bank once at most. Its worst path runs from the
same register through the issue decisions into the timer wheel's fire list
(logic depth 54). Later commits took the issue results into the fire list,
the insert credits, the output merge and the scrub walker from registers,
which only the whole-store run of Timing by unit measured.

Commit e80ba5c has the pipelined issue stage, the feedback pipeline's
group searches a stage early and the control law and ECN estimator on
registered operands. Both of its runs fail on one path group alone. Every
one of the ten worst paths starts at the release pipeline's stage-8 bank
register (``u_store.u_release_pipeline/rel_stage_bank[14]``) and ends at
the control law's registered inflight operand
(``u_store.u_feedback_pipeline/u_window/u_law/inflight_reg``), at a logic
depth of 47 to 50. The path takes the bank through a buffer tree of about
500 ps into the window group's search for the release, through the grant
decision of ``lcc_sched`` to the release's new window, and into the
feedback event that takes the window of a release of its connection one
stage ahead. The release pipeline's own paths, which failed when it was
mapped alone, were fixed after this commit, and ``make synth
SYNTH_TOP=lcc_conn_store`` of that fix still fails on this group by
167.6 ps (Timing by unit). The forwarding search now takes the reader's
bank only at its last select (store manual, Arrays). With that change, at
commit 324a6b7, the whole store alone gives WNS 182.7 ps and TNS 0, and its
worst path is the control law's loop from ``factor_reg`` to ``cwnd_reg``
at a logic depth of 40.

Commit f6a4cf0 meets 2.2 ns at both sizes, with a TNS of 0. At full size
the margin is 2.7 ps, and each of the ten worst paths starts at the ENQ
stage address register of the release pipeline
(``u_store/u_release_pipeline/enq_stage_addr[12]``), goes through the
address compares of the tail group's forwarding select and ends at a write
address pin (``waddr_in[6]``) of one macro row of the pool link array
(``u_store/u_release_pipeline/u_link``), at a logic depth of 12, one row
per path. The select's last gate, an AOI221x1, drives that pin on every row
of the array and takes 1,527.8 ps, since no buffer tree exists before
placement. The array's write address leaves this select rather than a
register, so the margin depends on the buffering that placement adds. At
1,024 connections the margin is 190.4 ps, on these paths.

=======  =====  ==============================================================
Slack    Depth  Start to end, 1,024 connections
=======  =====  ==============================================================
190.4    40     ``u_store.u_insert/issued_reg[2]`` to
                ``u_store.u_issue.u_pick/op_valid[2]``
195.7    39     the same start to ``u_pick/op_timeout[0]``
195.8    39     the same start to ``u_pick/op_timeout[2]``
203.6    40     the same start to ``u_pick/rel_first_reg``
206.7    40     ``u_store.u_feedback_pipeline/u_window/u_law/cwnd_reg[1]`` to
                ``cwnd_reg[17]``
206.7    40     the same start to ``cwnd_reg[7]``
209.2    40     ``u_store.u_insert/issued_reg[2]`` to ``u_pick/bank_rd_addr[9]``
212.3    39     the same start to ``u_pick/op_timeout[1]``
212.3    39     the same start to ``u_pick/op_timeout[3]``
212.3    39     the same start to ``u_pick/tmo_issue``
=======  =====  ==============================================================

The first path starts at the insert credit count and runs through the
credit check into the issue pick's decisions. The control law's loop from
``cwnd_reg`` back to itself is the worst path of the whole store alone at
commit 324a6b7 as well.

============  ==========  ===========  ============  =========  ==========  ===========
Unit          Area, full  Flops, full  Macros, full  Area, pnr  Flops, pnr  Macros, pnr
============  ==========  ===========  ============  =========  ==========  ===========
store         366,106.0   94,016       948           131,327.9  80,118      145
calendar      115,734.0   24,847       320           56,869.6   20,791      119
CSR           5,947.3     7,433        0             6,746.8    7,433       0
intake        5,039.9     4,360        0             1,429.8    1,272       0
output merge  3,130.8     4,249        0             3,128.3    4,249       0
other units   504.3       781          0             498.8      766         0
top level     257.6       2            0             294.7      2           0
============  ==========  ===========  ============  =========  ==========  ===========

Areas are in um2, from the unit table of each run at commit f6a4cf0. The
other units are the engine time, the three skids, the scrub walker and the
weighted round robin. The macros are 1,268 at full size and 264 at 1,024
connections, against 1,024 and 256 (README, Known issues). Thirty RAM
wrappers map to macros at each size and none is left in flops.

Paths in this section are named as the report of each run names them.
After commit f6a4cf0 the bank arrays, the three pipelines and the two field
groups moved, unchanged, into ``lcc_store_datapath``, so their registers
are now found under ``u_store.u_datapath``. A Yosys equivalence check of
``lcc_conn_store`` before and after the move, with the unchanged
submodules as black boxes, proved all 16,032 of its equivalence cells, and
eqy proved the two other changes of that tidy-up, in ``lcc_issue_pick``
and ``lcc_store_forward``, equivalent to the logic of f6a4cf0. Neither
check is a make target, and no synthesis has run on the tree after it.

==============  ==========  =======  ======  ==========  ==========  =======  ======
Unit, e80ba5c   Area full   Flops    Macros  RAM bits    Area pnr    Flops    Macros
                (um2)       full     full    full        (um2)       pnr      pnr
==============  ==========  =======  ======  ==========  ==========  =======  ======
store           379,323.6   97,593   1,012   8,290,304   128,170.3   83,711   153
calendar        115,489.9   24,847   320     2,621,440   56,709.7    20,791   119
CSR             6,640.3     7,433    0       0           6,310.1     7,433    0
intake          5,048.3     4,360    0       0           1,429.8     1,272    0
output merge    3,145.8     4,249    0       0           3,130.3     4,249    0
other units     504.3       781      0       0           498.8       766      0
top level       257.6       2        0       0           299.6       2        0
whole block     510,409.9   139,265  1,332   10,911,744  196,548.8   118,224  272
==============  ==========  =======  ======  ==========  ==========  =======  ======

The whole block is therefore 308 macros over its budget of 1,024 at full
size and 16 over 256 at 1,024 connections, on the tree before the record
was narrowed. The store's 1,012 full-size macros are its bank arrays (768),
the timer wheel (212) and the pool links (32).

==============================================  ==========  =========
Failing group of 81cee36, start to end          Endpoints   Worst (ps)
==============================================  ==========  =========
maintenance operation to the timer wheel        786         -457.1
feedback pipeline to the error counters         32          -453.1
inside the release pipeline                     29          -433.2
feedback pipeline to the record fields          280         -427.0
maintenance operation to the insert credits     7           -294.3
inside the feedback pipeline                    39          -240.1
maintenance operation to the bank arrays        1,040       -204.5
maintenance operation to the output merge       4           -51.0
maintenance operation to the scrub walker       7           -34.9
release pipeline to the queue fields            80          -25.6
==============================================  ==========  =========

The groups were listed by an OpenSTA run on the same netlist that reports
every failing endpoint with its worst path, grouped by the units of its
start and end points. That script is not a make target.

==============  ==========  =======  ======  ==========  ==========  =======  ======
Unit            Area full   Flops    Macros  RAM bits    Area pnr    Flops    Macros
                (um2)       full     full    full        (um2)       pnr      pnr
==============  ==========  =======  ======  ==========  ==========  =======  ======
store           482,022.3   96,877   1,408   11,534,336  151,237.6   83,672   248
calendar        203,828.1   25,427   640     5,242,880   77,273.2    21,140   192
CSR             6,640.3     7,433    0       0           6,310.1     7,433    0
intake          5,091.0     4,360    0       0           1,429.8     1,272    0
output merge    3,102.7     4,239    0       0           3,119.7     4,239    0
other units     500.3       770      0       0           494.8       755      0
top level       259.5       2        0       0           264.2       2        0
whole block     701,444.2   139,108  2,048   16,777,216  240,129.4   118,513  440
==============  ==========  =======  ======  ==========  ==========  =======  ======

The full-size figures are of 81cee36 and those at 1,024 connections of
087efde. The areas include the macros, 275.2 um2 each. The store's macros
are its bank arrays (768 at full size), the timer wheel (608) and the pool
links (32). At both sizes every one of the 32 RAM wrappers maps to
``fakeregfile_128x64`` macros, and none is left in flops.

Since then the record has shrunk from 350 to 308 bits, still five macro
words. The table below gives the macros of the store's bank arrays from a
Yosys elaboration of ``lcc_store_banks`` alone with ``SYNTHESIS`` defined,
on this tree and on the tree before the change. That elaboration is not a
make target, and no synthesis of the whole block has run since.

==============  =======  ==============  =======  ==============
Array           Width    Macros, full    Width    Macros, pnr
                full     before / now    pnr      before / now
==============  =======  ==============  =======  ==============
record          308      384 / 320       308      48 / 40
queue           50       64 / 64         46       8 / 8
pacing          64       64 / 64         64       8 / 8
path            256      256 / 256       128      16 / 16
four arrays              768 / 704                80 / 72
==============  =======  ==============  =======  ==============

Timing by unit
--------------

``make synth SYNTH_TOP=<module>`` maps one module alone at its default
parameters, which are the full size, through the same flow and timing
script as the whole block. A calendar submodule takes one to four minutes
and the intake about fourteen. The module's ports carry the same input and
output delays of 30 percent of the cycle as the block's ports, so a path
from port to port is only a guide to the module's place in the block. The
table gives the WNS of each run. Before is the module's source at commit
d3512a8, or at 087efde for ``lcc_store_banks`` and ``lcc_store_issue`` and
at fca6981 for the feedback pipeline's units, and after is the
commit that changed it.

==================  ==========  ==========  =======  ==============================================
Module              Before      After       Commit   Worst path before
==================  ==========  ==========  =======  ==============================================
lcc_cal_engine      -3,190.1    286.6       fdd4866  link read issue to ``read1_node_reg`` and the
                                                     link array address, 128 macro rows
lcc_cal_ready       -3,347.0    327.9       b00dccb  ``append_class`` to the link array write
                                                     address, 128 macro rows
lcc_cal_drain       -8,879.8    568.1       f43ed2f  lane pick to ``read1_node_reg`` and the two
                                                     link array addresses, 128 macro rows each
lcc_cal_heads       -225.7      579.7       1c7c6cb  entry update to ``last_entry_reg`` and the
                                                     write data of 32 macro rows
lcc_sched           -3.0        10.9        7b209e1  ``rel_inflight_in`` to ``rel_pending_out``
lcc_store_banks     855.2       1,176.5     cd7db65  ``bank_rd_en`` to the row select registers
                                                     of a path array, depth 4
lcc_store_issue     -1,223.3    234.6       01f0c57  ``cmd_conn`` through the issue decisions to
                                                     ``bank_rd_addr``, port to port
lcc_store_issue     163.9       351.7       f1ae1ee  ``out_credit_ok`` through the grant picks
                                                     to ``rel_issue_node``, port to register
lcc_issue_pick      new         242.5       01f0c57  none, new module
lcc_issue_pick      225.6       264.0       f1ae1ee  ``m_bank`` through the pick to
                                                     ``rel_first_reg``, port to register
lcc_issue_queues    new         353.7       01f0c57  none, new module
lcc_issue_history   new         429.4       01f0c57  none, new module
lcc_issue_maint     new         744.4       01f0c57  none, new module
lcc_cal_find        764.5       764.5       none     none failing
lcc_admit           909.4       909.4       none     none failing
lcc_out             1,073.2     1,073.2     none     none failing
lcc_wrr             399.9       399.9       none     none failing
lcc_path_sel        136.8       136.8       none     none failing
lcc_timer_wheel     442.7       255.3       92f60df  none failing, the drain's lane pick
lcc_calendar        364.6       386.7       92f60df  none failing
lcc_timeout_op      142.7       135.4       1860622  none failing, ``s_time`` to ``m_marks``
lcc_store_feedback  -310.7      139.8       689ff7b  ``timer_live_value`` through the apply step's
                                                     clamp to ``cwnd_new``, port to port
lcc_ctrl_law        -178.1      376.1       689ff7b  ``gain_e`` through the terms step's product
                                                     to ``term_ecn``, port to port
lcc_ecn_est         -203.3      297.2       6ff6c18  ``acked_packets`` through the share table
                                                     and product to ``ecn_sample``, port to port
lcc_delay_est       120.6       120.6       none     none failing
lcc_recip           693.4       693.4       none     none failing
lcc_pace            671.0       671.0       none     none failing
lcc_store_window    new         156.2       689ff7b  none, new module
lcc_store_release   -54.8       48.5        4bac20b  ``rel_live_in`` through the grant decision to
                                                     ``rel_live_new``, port to port
lcc_release_time    not run     121.8       4bac20b  none, not run before
==================  ==========  ==========  =======  ==============================================

The first issue stage figures are of a snapshot taken before the last two
changes to its SCRUB rules, which add a few gates after the pick. Mapped
again at commit e80ba5c, before the fix of its starvation bounds on branch
issuefix, ``lcc_store_issue`` gave 163.9 ps and ``lcc_issue_pick`` 225.6 ps.
The fix takes the check of the arrival and release queue heads against the
feedback record's entry out of the conflict decision and adds the excused
and waited marks of the feedback records, and gave 351.7 ps and 264.0 ps.
``lcc_issue_maint`` (744.4 ps), ``lcc_issue_queues`` and
``lcc_issue_history`` are unchanged by it. The wheels' figures are with wide
lanes (320 and 212 macros), and the timer wheel's worst path now runs from
the walk state through the hold on the drain's rescan lanes to an address
copy of the overflow links, at a logic depth of 40.

``lcc_store_path_update``, ``lcc_store_profiles`` and
``lcc_store_release_records``, new in commits db27664, d7c6b4a and
689ff7b, gave 73.6 ps, 1,169.4 ps and 475.8 ps. ``lcc_store_release`` was
first timed alone on commit 689ff7b, whose changes to it, the shared profile
lookups and the records split, do not touch its failing paths. Before is
the tree at e80ba5c, where it gave a TNS of -1,799.3 ps. Its ten worst
paths ran from ``rel_live_in`` through the grant decision of ``u_sched`` to
the carried marks of ``rel_live_new``. The next_release recurrence of stage
9, from the pacing group's search through the release time to
``rel_release_new``, failed by 50.6 ps, where 135.4 ps had been recorded
for 689ff7b. The head and the inflight that REL pushes at stage 8 failed by
35.7 ps and 19.5 ps, through the same decision. All four are port to port.

Commit 4bac20b closes these paths without moving a read or write stage or
changing the forwarding. ``lcc_release_time`` sums the earliest release
time, its next release and the negated earliest time in stage 8, from the
engine time and product of that stage, and registers them. The forwarded
next_release then meets one compare and one add in stage 9, and a paced
grant's release time is still its next_release. The release pipeline
decodes the carried mark of the selected slot in stage 7, so the grant
meets one AND-OR gate on its way to the marks. A REL that is not live gives
the schedule step a head length of zero, so its inflight passes through
unchanged and the window it pushes needs no select after the decision. The
pop flag and its complement, the park flag, each select one of the two
heads and share the head's fanout.

After the change the module gives 48.5 ps and no failing path. Its worst
path runs from ``rel_window_in`` through the grant decision to
``rel_head_new``, at a logic depth of 18. The timer marks have 70.8 ps, the
next_release path 59.2 ps and the pushed inflight 95.8 ps. The slacks by
output were read with OpenSTA from the netlist of the run, which is not a
make target. ``lcc_release_time`` alone gives 121.8 ps, worst from
``next_release_in`` to ``next_release_out``, port to port.

``make synth SYNTH_TOP=lcc_conn_store NUM_CORES=2`` of commit 4bac20b took
55 minutes and gave a WNS of -167.6 ps and a TNS of -19,014.9 ps, against
-836.7 ps at commit c539370. Its ten worst paths, below, start at the bank
register of REL stage 8 and run through the slot search of the window and
live timer groups, the grant decision, and the feedback pipeline's take of
the new window and marks of a REL one stage ahead of it into the operands
of its apply step. That take is in ``lcc_store_window``, and no path from
the issue logic is among the ten.
Read from the same netlist with OpenSTA, the worst path through REL's
next_release push has 498.3 ps, while the head and pending count that REL
pushes at stage 8 fail by 63.5 ps and 78.8 ps, from the same bank register
through the grant decision into the write data of the queue groups.

=========  =====  ==============================================================
Slack      Depth  Start to end
=========  =====  ==============================================================
-167.6     52     ``u_release_pipeline/rel_stage_bank[14]`` to
                  ``u_feedback_pipeline/u_window/u_law/inflight_reg[8]``
-167.6     52     the same start to ``inflight_reg[9]``
-167.6     52     the same start to ``inflight_reg[5]``
-167.6     52     the same start to ``inflight_reg[7]``
-167.6     52     the same start to ``inflight_reg[4]``
-167.6     52     the same start to ``inflight_reg[6]``
-166.0     52     the same start to ``inflight_reg[19]``
-162.0     52     the same start to ``inflight_reg[0]``
-160.5     51     the same start to ``live_reg[25]`` of ``u_window``
-152.5     52     the same start to ``inflight_reg[17]``
=========  =====  ==============================================================

Figures are in ps. ``lcc_timer_wheel`` was first timed on the tree at
73d0a82, after the head table fix, so it has no before figure. Its worst
path is the drain's, from a lane's busy flag through the lane pick to a read
select of the link arrays' input stage, at a logic depth of 34. The run took
33 minutes. With the read stage in its rescan heads, at commit 5d3ac47 and
mapped hierarchically as ``syn/config.mk`` now sets, it gave 442.7 ps in 10
minutes, worst again in the drain's lane pick, at a logic depth of 35, and
608 macros with 4,980,736 bits. The engine, the ready list and the drain meet 2.2 ns through the
input stage of ``lcc_ram_1r1w``. The drain also has eight banks of lanes in
place of four, since the stage keeps each bank busy a cycle longer. The
drain's worst path runs from a lane's busy flag through the lane pick to an
address register of the input stage, at a logic depth of 29.

The release pipeline is timed in the store, since its failing paths ran
into the field modules and a module alone has ideal ports. In the
whole-block runs of commit 763f1fc its worst path ran from the class
register of REL stage 3 through the class profile multiplexer, the pace
bound and the forwarding pick of the pace group into the partial products
of the release product, with a slack of -777.3 ps at the place and route
size and -866.0 ps at full size. The paths from the class register of
stage 8 through the cwnd bound and the schedule step to the head and
pending writes and the timer marks failed by up to 149.9 ps. Two changes
split these paths. Each profile is looked up a stage before its use and
registered (commit c7aff86), and REL registers pace_eff before the product,
which therefore starts in stage 4 (commit 03eacf1). ``make synth
SYNTH_TOP=lcc_conn_store`` of commit 03eacf1 with the store's read stage and
the registered profiles (commits 94ad77e to f8560a0) applied took 33
minutes and gave the slacks below, each read from that netlist with
OpenSTA.

=================================================  ==========
Endpoints in the store, full size                  Worst slack
=================================================  ==========
partial products of the release product            820.8 ps
registered pace_eff                                863.7 ps
registered profiles                                862.7 ps
grant, pop, state and insert flags of stage 9      145.5 ps
path selection                                     255.4 ps
queue group writes from the release pipeline       15.1 ps
record and timer mark writes from the pipeline     88.1 ps
=================================================  ==========

The last two now start at the stage 8 bank register, which selects the
forwarding slots of every group that REL reads in that stage. The worst
path into the release pipeline, -92.6 ps, starts at ``op_conn`` of the
maintenance pipeline and ends at an ENQ stage 1 register. The store's WNS
is -1,242.8 ps, from the ``s_scrub_addr`` port to a write address register
of the timer wheel's fire list.

The output merge's credit count and the scrub walker's age counters were
the ends of paths that start in the store's issue logic, whose reserve and
ready outputs reached them after about 2.1 ns in the place and route size
run. The merge then counted and compared both outcomes of a reserve before
the reserve picked one, and the walker's age counts on in the cycle its
SCRUB is taken, which no output shows, since the age is read only while the
SCRUB is pending. The table gives OpenSTA on the netlists of ``make synth
SYNTH_TOP=<module>`` with those inputs arriving as late as in that run,
2,157 ps for ``reserve`` and 2,123 ps for ``m_scrub_ready``. Before is
commit 763f1fc. With the flow's own port delays the WNS of the merge went
from 1,073.2 to 1,063.8 ps and that of the walker from 1,284.2 to
1,289.4 ps, neither failing.

==============  =============  ==========  ==========  ============================
Module          Late input     Before      After       Worst endpoint after
==============  =============  ==========  ==========  ============================
lcc_out         reserve        -254.0 ps   -169.1 ps   ``used_reg``
lcc_scrub_walk  m_scrub_ready  -141.9 ps   -59.5 ps    ``count_skipped_reg``
==============  =============  ==========  ==========  ============================

ABC folds the reserve back into the sum, so the merge keeps four gates
after it. Both remaining paths close only with an earlier reserve and ready
from the issue logic.

In the whole-block full-size run of the tree before commit 1a4d58b, the
paths from ``op_conn`` of the maintenance pipeline through the store's
issue decisions failed at five kinds of endpoint. They ended at the fire
list of the timer wheel through its pop (-732.6 ps, 802 endpoints), at the
insert queue's free count (-565.3 ps), at the output merge's credits
(-324.8 ps), at the scrub walker's age, pending and skip registers (down to
-262.6 ps) and at the issue history (-155.1 ps). Commits 1a4d58b, 7c4acfc
and c539370 take the issue results into the first four a cycle later. The
insert queue registers the four issue flags and subtracts them from its
held count in the next cycle. The timeout tracker holds a second fired node,
so that the fire list pops whenever that place is empty. The output merge
registers each reserve, and the walker registers ``m_scrub_ready``. Every
credit and SCRUB keeps the cycle it had, and every fired node becomes the
pending timeout operation in the cycle it did before (Connection store
manual, Timeout operations and Issue and credits), so no bound changes. The issue
history is written in the issue module itself and still ends those paths.
``make synth SYNTH_TOP=lcc_conn_store`` of commit c539370 took 45 minutes
and gave a WNS of -836.7 ps, against -1,242.8 ps at commit 03eacf1. Its
worst paths run from the ``s_scrub_addr`` port through the issue decisions
to the ``s_scrub_ready`` and ``out_reserve`` ports, port to port, and then
to the read address registers of the bank arrays' input stage (-577.2 ps).
No endpoint in the timer wheel is among its ten worst. The output merge and
the walker are outside the store and were not timed again.

The head table chooses the source of an insert's entry a cycle ahead and
pushes the node on each source at once, so its write data is a push and a
select away from registers, in the same cycle as before. With that change
alone, at commit 0d6fac3, the WNS was 383.3 ps, the write data had 786.8 ps
of slack and the worst path ran from the ``load_valid`` port to the read
address. In the whole calendar, however, the fine direct heads keep two
copies, and the same select then drives the write data of 64 macro rows,
which failed by 628.3 ps (second table below). From commit 1c7c6cb the head
tables' arrays also have the write stage of ``lcc_ram_1r1w`` (architecture
manual, RAM budget), and the table gives the WNS with it. The worst path
then ran from the ``load_valid`` port through the stage's address compare.
The stage keeps the cycles in which the tables' writes land and their reads
return, so no bound or proof changes. An earlier change that wrote each
entry a cycle after its update also reached 383.3 ps, but the
``calendar_jump`` proof then ran past its 600 s limit. That change was not
kept, and its proof run was not examined.

The module's default build is the table with one copy, which from commit
5d3ac47 also has the read stage (Pacing calendar manual, Arrays and port
use). ``make synth SYNTH_TOP=lcc_cal_heads`` then gave 846.4 ps, worst from
a macro's read data through the row multiplexer and the sub-list select to
the ``link_node`` port.

``lcc_sched`` is combinational, and its paths run from port to port through
both port delays. The window tests now make the last select of the new
inflight, pending count, state and insert flag. The selects of inflight and
count are written as AND-OR terms, because Yosys otherwise folds the select
of a sum into the adder's input and the window test then passes through the
carry chain. A Yosys SAT check of the old and new module found them
equivalent. The worst path now runs from ``rel_inflight_old`` to
``rel_inflight_out``.

In ``lcc_store_banks`` the reset sweep's select drove the write address of
all 96 macros of a record array from one gate, which gave -1,594.4 ps at
commit 5519c33. The write stage of ``lcc_ram_1r1w`` (architecture manual,
RAM budget) on every bank array brought that to 854.8 ps at 5d98d33, and
added 6,872 flops and 4,073.2 um2 over the four banks. Timed alone, a port
is an ideal driver, so the read address, which reached every macro of a
bank's four arrays, showed no failing path. In the block it comes from the
issue logic of ``lcc_store_issue`` without a register in between. An STA
check of the bank arrays with each data port driven by a
``DFFHQNx1_ASAP7_75t_R`` flop and no input delay gave -5,905.9 ps on that
address at commit 087efde, from ``bank_rd_addr`` to the bypass compare of a
path array. The check is an OpenSTA run on the netlist of
``make synth SYNTH_TOP=lcc_store_banks`` and is not a make target.

Every bank array now also has the read stage of ``lcc_ram_1r1w``, which
registers the read address and row selects in copies of about eight macros
each and drops the output register and the write bypass. The same check
then gave 1,872.6 ps on the read address, which ends at a read address
copy. The module's worst path, at 1,176.5 ps, runs from a row select
register through the row multiplexer to ``path_rd_data``, whose output
delay stands for the stage-2 logic of the store. The flops of the four banks
fell from 9,953 to 4,785 and the area from 221,562.7 to 218,334.8 um2, since
the output registers and the bypass data registers are gone. With a
``DFFHQx4_ASAP7_75t_R`` flop as driver the check gave 13.6 ps before and
1,895.9 ps after.

``lcc_store_issue`` decides every bank's operation in the cycle in which
its inputs arrive, and ``bank_rd_addr`` is an output of that decision.
The rule that a feedback record keeps its bank after losing it once
(commit 39b30e2) made the WNS -1,515.8 ps. The arrival, release and
maintenance picks are now made for each bank that feedback may take, in
parallel with the feedback decision, and a Yosys ``equiv_simple`` and
``equiv_induct`` check at 64 connections found the module unchanged at its
ports and registers. OpenSTA run by hand on the netlists of
``make synth SYNTH_TOP=lcc_store_issue``, one path group at a time, gave a
worst path between two registers of -285.7 ps before this change and
18.7 ps after it. Every failing path now starts or ends at a port, from
input to output at -1,166.2 ps, from input to register at -536.7 ps and
from register to output at -610.8 ps. A port to port path has 880 ps after
the two port delays, and the feedback record on ``s_fb`` and the
maintenance operations' inputs decide the read address in the same cycle,
so the module cannot meet these delays without a cycle more at issue.

The feedback pipeline was timed because three failing groups of the
whole-block run at 1,024 connections start in it. They hold 480 endpoints
in the window, delay and timer groups of ``lcc_store_record_fields`` with a
worst slack of -760.2 ps, 81 in the pipeline's own stage registers with
-601.7 ps, and 32 in the error counters with -529.4 ps. The full-size run
has the same three groups. OpenSTA on the netlist at 1,024 connections gave
the causes. The worst paths of the first two start at a
stage's class register and spend about 480 ps in the class profile lookup
and its fanout, about 1,130 ps in the window group's bounds and search, and
about 1,030 ps in the control law's apply step before the window group's
push. The third starts at the bank register of stage 8, which drives the
window group's search through a chain of 24 buffers (about 1,060 ps), and
runs through the apply step's clamp compare to the carry chain of the
FB_ACKED_CLAMP counter. The same bank chain starts the failing paths into
the timer group, worst -418.9 ps, through the subtract and 22-bit compare of
the progress mark. The class register of stage 5 starts those into the
delay group, worst -399.6 ps, through the profile lookup and the srtt bounds.

Commit c7aff86 looks up the profile of stages 3 to 9 a stage early and
registers it. On top of it, the two counts of the apply stage come from a
register, so their increments no longer go on through a counter's carry
chain in the cycle of the apply. With these changes the module mapped alone
has 856 more flops. The progress mark tests the operands of the apply step,
an acknowledgement that credits bytes to a remainder above zero, in place of
comparing the step's result with its input. The apply step picks its
results with gates after the adders, as ``lcc_sched`` does. A Yosys SAT
check found the new progress condition equal to the old one for every
inflight and acked value, and the new ``lcc_ctrl_law`` equivalent to the
old one. Mapped
alone, the worst port-to-port path from the window and timer values to
their new values went from 1,487.4 ps to 1,259.3 ps, and ``lcc_ctrl_law``
alone from 1,121.4 ps to 1,033.2 ps from a late input to an output
(OpenSTA on the netlists of ``make synth SYNTH_TOP=lcc_store_feedback`` and
``make synth SYNTH_TOP=lcc_ctrl_law``). The worst path of ``lcc_ctrl_law``
after the change is the terms step's 16 by 16 product, from ``gain_e`` to
``term_ecn``, which in the pipeline runs from registers to registers.

In the block the apply step follows the window group's search in the same
cycle, because consecutive events of one connection update cwnd in
consecutive cycles. The search and the apply step together take more than
2.2 ns, so the window group's endpoints are not expected to meet the cycle
from these changes alone, and the block has not been timed with them.
In the runs of the module alone the 22-bit compare that sets the clamp maps
as a chain of 16 MAJ cells, about 750 ps. The flow's ABC script sets no
delay target.

The feedback pipeline now searches each group it updates in a one-cycle
recurrence a stage before the step that uses it, the delay group at stage
4, the decrease group at stage 6 and the window and live timer groups at
stage 7, and registers the result (Connection store manual, Forwarding).
The search misses only the operation one stage ahead in its bank, whose new
values are taken from that operation itself when it is a feedback event or,
for the window and live groups, a REL of the same connection. The control
law and the ECN estimator register the operands of each of their steps. So
the path from ``stage_bank`` through the window group's search ends at the
law's operand registers, and the recurrence that remains runs from those
registers through the apply step, the bound of cwnd and the pick of the
operation ahead back to them. The window is still final at stage 8, so the
latency from the handshake is unchanged. Mapped alone, the worst path of
``lcc_store_window`` is that recurrence, at 156.2 ps and a logic depth of
44, and the worst of ``lcc_store_feedback`` runs from ``head_length``
through the wake step to ``state_new`` at 139.8 ps. The whole store and the
block were not synthesized with these changes.

The whole calendar was first timed on the tree of commit 7b209e1, before
the head tables had the write stage. The run took about 90 minutes, 75 of
them in ABC, on a shared machine. All of its 1,105 failing endpoints are in
the fine direct heads. The timer wheel uses the same head table module and
was timed after the write stage (table above).

The whole block's ``make synth`` and ``make synth SYNTH_VARIANT=pnr``, run
hierarchically on the tree with the write stage, each failed in the
calendar at only two endpoints. Both were the write stage's bypass compare
in a head table with one read port, the coarse heads by 380.1 ps at full
size and 397.3 ps at the place-and-route size, and the fine engine heads by
224.3 ps and 221.1 ps. These tables choose their read address late in the
cycle, between a slot load and a placement or insert, and in those netlists
the address reached the 32 macro rows on one net of 160.9 fF without a
buffer, which took about 1,060 ps. From commit 5d3ac47 those two tables and the timer
wheel's rescan heads have the read stage of ``lcc_ram_1r1w`` (Pacing
calendar manual, Arrays and port use), and the address reaches only the
stage's copies. ``make synth SYNTH_TOP=lcc_calendar``, which maps the
calendar's modules hierarchically, then met 2.2 ns. The run took 44 minutes
on a shared machine. Its worst path runs from port to port through the
ready list, and its worst inside the calendar from a drain lane's busy flag
to a read address copy of the drain's link arrays, with 399.6 ps. An
OpenSTA report of the same netlist gives the read stage's copies 401.0 ps
of slack in the fine engine heads and 818.4 ps in the coarse heads.

===============  ==========  =======  ==============================================
Module           WNS         Commit   Worst path
===============  ==========  =======  ==============================================
lcc_calendar     -628.3      7b209e1  fine direct heads, ``from_read_reg`` to
                                      ``last_entry_reg`` and the write data of the
                                      two copies, 64 macro rows
lcc_calendar     364.6       5d3ac47  ``pop_class`` to ``pop_node`` through the
                                      ready list, both port delays
lcc_conn_store   -1,276.2    7c8c8f6  ``s_scrub_addr`` port through the issue logic
                                      to the timer wheel's fire list link input
                                      stage, depth 59
lcc_conn_store   -1,242.8    f8560a0  the same, depth 58
===============  ==========  =======  ==============================================

The calendar holds 640 macros with 5,242,880 bits at full size and 192
with 1,572,864 bits at the place-and-route size, and the timer wheel 608
with 4,980,736 bits and 160 with 1,310,720 bits. The calendar's figures
are its unit rows in the reports of ``make synth`` and ``make synth
SYNTH_VARIANT=pnr``. The timer wheel is part of the store's row there, so
its figures are the macro instances under ``u_store.u_timeout.u_wheel`` in
the same two netlists. Both runs were of the tree before the read stage,
which adds flops but no macro.

The whole store was timed twice with
``make synth SYNTH_TOP=lcc_conn_store SYNTH_HIERARCHICAL=1``, after the bank
arrays had the read stage. The first run took 34 minutes and the second 67
on a shared machine, each with a peak of 2.4 GB. TNS was -2,317,608.7 ps and
-1,950,390.7 ps. Both ran on the flow's constraints, in which each port has
an input or output delay of 30 percent of the cycle, so a path from a port
is only a guide. An OpenSTA run on each netlist with the same constraints
listed every failing endpoint with its worst path and every path from the
768 bank macros. No path from a bank macro fails. The worst, at 248.7 ps in
both runs, runs from a record macro's read data to the product register of
the timeout operation. The stage-2 readers of every pipeline therefore meet
2.2 ns with the read data taken straight from the macros.

In the first run 2,840 register-to-register endpoints failed. Of those in
the store's pipeline modules, the worst ran from the class register of a
stage through ``profile_of`` to the bounds of a forwarding group and on into
the release product (-807.3 ps), the feedback window slots (-657.0 ps) and
the control law's new cwnd (-522.0 ps). Each profile is now looked up a
stage ahead (Connection store manual, Forwarding), and the forwarding groups
take a slot's data by pick and bank decode. In the second run 2,347
register-to-register endpoints failed, and no path from a class register is
among them. In the store's own pipeline modules the worst left are these.
The release path spends about 1.3 ns in the pace group's search and bounded view and the
rest in the release product.

====================================  ======  =================================
Path, second run                      Slack   Through
====================================  ======  =================================
``rel_stage_bank`` to the release     -394.2  the pace group's bounded view,
product's partial products                    picked by bank and stage
FB ``stage_bank`` to the              -343.3  the window group search and the
``count_increment`` output port               control law, with the port's
                                              output delay
FB ``stage_bank`` to the window       -303.9  the window group search, the
group's slots (185 endpoints)                 control law and the slot push
FB ``stage_bank`` to                  -168.8  the same search and the law
``fb_cwnd_new_reg``
====================================  ======  =================================

The other 2,050 failing register-to-register endpoints of the second run
all have their worst path from ``u_maint/op_conn``, the maintenance
operation's connection, into ``lcc_store_issue``. They end in the timer
wheel's fire list (-851.4 ps at its link input stage), the insert credit
count (-615.2 ps), the read address copies and row select registers of the
bank arrays (-488.6 ps) and the issue's own history (-248.3 ps). The one
traced gate by gate, to the fire list in the first run, spent about 2.2 ns
in the issue logic. The worst port paths, from ``s_scrub_addr``, also enter
the issue logic. None of these was changed here.

===================  ==========  ======  ======  ==========
Module, after        Area (um2)  Flops   Macros  RAM bits
===================  ==========  ======  ======  ==========
lcc_cal_engine       38,212.7    3,426   128     1,048,576
lcc_cal_ready        36,753.1    1,856   128     1,048,576
lcc_cal_drain        72,941.5    3,349   256     2,097,152
lcc_cal_heads        9,354.8     550     32      262,144
lcc_cal_find         1,894.6     481     0       0
lcc_admit            5,063.0     4,360   0       0
lcc_out              3,119.0     4,239   0       0
lcc_path_sel         486.8       446     0       0
lcc_wrr              43.5        11      0       0
lcc_sched            167.3       0       0       0
lcc_store_banks      218,334.8   4,785   768     6,291,456
lcc_store_feedback   5,424.6     2,720   0       0
lcc_ctrl_law         818.9       0       0       0
===================  ==========  ======  ======  ==========

The areas include the macros. The input stage adds 1,280 flops and
467 um2 to the engine's link array and 704 flops and 257 um2 to the ready
list's. The drain's two input stages and its four added banks raise it
from 1,258 flops and 71,727.8 um2 to 3,349 flops and 72,941.5 um2.

Packed link arrays
------------------

The tiled build of ``lcc_ram_1r1w`` keeps two or four entries in each macro
word of an array with a stage whose entries are narrow enough (Architecture
manual, RAM budget). The table gives the arrays that gain, with their macro
counts with one entry a word and with the lanes the wrapper chooses. The
counts are computed from the wrapper's cost model at each array's depth
and width. A Yosys elaboration of ``rtl/lcc.f`` and ``rtl/lcc_pnr.f`` with
``SYNTHESIS`` defined, run by hand as ``make elab`` reads them, holds the
same register-file instances, and the same elaboration of the tree before
the lanes holds the one-lane counts. No synthesis of the calendar or of the
whole block was run with the lanes.

=============================  =============  =====  ========  ==========  ==================  =====  ========  ==========
Array                          Depth x width  Lanes  One lane  With lanes  Depth x width, pnr  Lanes  One lane  With lanes
=============================  =============  =====  ========  ==========  ==================  =====  ========  ==========
calendar fine direct links     16,384 x 18    2      128       64          2,048 x 15          4      16        4
calendar fine engine links     16,384 x 18    2      128       64          2,048 x 15          4      16        4
calendar ready links           16,384 x 14    4      128       32          2,048 x 11          4      16        4
timer wheel fine direct links  16,384 x 18    2      128       64          2,048 x 15          4      16        4
timer wheel fine engine links  16,384 x 18    2      128       64          2,048 x 15          4      16        4
timer wheel fire list          16,384 x 14    4      128       32          2,048 x 11          4      16        4
=============================  =============  =====  ========  ==========  ==================  =====  ========  ==========

The pacing calendar goes from 640 macros to 416 at full size and from 192
to 156 at the place-and-route size, and the timer wheel from 608 to 384 and
from 160 to 124. The whole block goes from 2,048 to 1,600 macros at full
size and from 440 to 368 at the place-and-route size. The head tables, the
coarse and overflow links, the timer wheel's overflow links and the store
banks keep one lane, as their entries are wider than 32 bits. The store's
pool links, at 26 bits, would fit two to a word but have no stage, so they
keep one lane too.

The wrapper was mapped alone at two packed sizes with ``make synth
SYNTH_TOP=lcc_ram_1r1w NUM_CORES=2 VERILOG_TOP_PARAMS="<parameters>"``, at
commit 1a91ce3 and at 267c953, which has no lanes. Each run
started without results of an earlier one under ``build/orfs``, since the
flow does not redo synthesis when only the parameters change. The ports
take the flow's input and output delays of 30 percent of the cycle.

==============================================  ==================  ========  ==========  =====  ======
Parameters                                      Commit              WNS (ps)  Area (um2)  Flops  Macros
==============================================  ==================  ========  ==========  =====  ======
DEPTH 2048 WIDTH 14 WRITE_STAGE 1 READ_STAGE 1  267c953, one lane   1,180.7   4,469.4     90     16
                                                1a91ce3, 4 lanes    1,180.7   1,158.3     72     4
DEPTH 16384 WIDTH 18 INPUT_STAGE 1              267c953, one lane   1,199.9   35,911.1    914    128
                                                1a91ce3, 2 lanes    1,253.8   18,163.0    660    64
==============================================  ==================  ========  ==========  =====  ======

The read-stage array of 2,048 x 14 has four rows of four lanes, and its
row multiplexer has the sixteen inputs of the sixteen rows of one lane
before. Its read data path runs from a macro's output through one AO22 and
two OR4 gates to ``rd_data`` in 359.3 ps in both builds, so the lane adds
no gate after the macros. No read-stage array of the design has lanes
today. In the input-stage array of 16,384 x 18 each macro row has a lane
register of its own that drives the 18 mask bits of one entry, where one
register for each copy of eight rows would drive 144 mask pins. OpenSTA on
that run's netlist, with a script outside the repository, gives the worst
path to a mask pin 248.4 ps from such a register, with 1,901.6 ps of slack.
The worst path of both builds runs from the ``wr_addr`` port to the copies
of the input stage.

Layout
------

The block at 1,024 connections and 8 paths has 1,011,879 cells in the
netlist of ``make synth SYNTH_VARIANT=pnr``, far more than one layout on a
24 GB machine can take, so ``make pnr`` lays it out unit by unit. It runs
that synthesis first, and ``syn/pnr_units.py`` then splits the
hierarchical netlist into layout units. Starting from ``lcc_top``, a
module whose cells, with those of the submodules it keeps, number more
than 40,000 has its largest submodules cut out one at a time, each
becoming a unit of its own that is split in the same way, until the rest
fits. A submodule of fewer than 1,000 cells is never cut out. A module
that alone has more than 40,000 cells cannot be split along the hierarchy
and is one unit. The script checks that every cell of the netlist lies in
exactly one unit.

A unit keeps the ports of its module that its own cells read or drive. A
net between its cells and a submodule cut out of it becomes a port, an
input where the submodule drives the net and an output where it reads
it. Nets that only pass through the module, from one cut submodule to
another or from a port to a cut submodule, hold none of its logic and are
left out. Each unit is then laid out alone by the stock
OpenROAD-flow-scripts flow on ASAP7, from ``syn/config.mk`` and
``syn/constraint.sdc``: floorplan, placement, CTS, global route, detailed
route and the final report, at 2.2 ns with the slow (WC) and fast (BC)
corners. The flow's synthesis step only copies the unit's netlist. The
SDC gives every input other than the clock and every output a maximum
delay of 30 percent of the cycle and a minimum of 20 ps and 0 ps, as in
synthesis, and this holds for the ports cut from the rest of the block
too. A path that crosses a cut is therefore timed as two paths, each with
70 percent of the cycle, and no layout times it whole. ``make synth``
times such paths whole, before placement.

A unit whose port bits would take more than 60 percent of the pin
positions on M4 and M5, two tracks apart, around a die at 30 percent
utilization places pins on M6 and M7 as well. Where 60 percent of the four
layers' positions is still too few, its core grows until the edge holds
the pins, at a lower utilization. ``make pnr PNR_TOP=<module>`` instead
lays out one module alone at its default parameters, the full size, from
the netlist of ``make synth SYNTH_TOP=<module>``.

The flow's own hooks run four scripts of ``syn/``. Before the floorplan
``pnr_reset_untimed.tcl`` takes the paths from ``rst`` out of timing, as
``synth_timing.tcl`` does, because the reset net has no buffer tree before
placement. After the floorplan ``pnr_corners.tcl`` times them again, so
the SDC of every later stage is the SDC given. Before CTS
``pnr_port_reference.tcl`` prepares the port timing of the built tree,
described below. After the floorplan, detailed placement, CTS, global
route, detailed route and final report ``pnr_corners.tcl`` writes
``lcc_<stage>_corners.rpt`` with setup WNS and TNS and hold WNS and TNS at
each corner and the worst setup path of each corner, since the flow's
reports and metrics give only the worst over both, and from CTS on the
clock tree's earliest and latest register clock arrival at each corner.
After detailed routing it extracts parasitics as the final report does and
adds the timing and area metrics that the flow leaves out at that stage.
After detailed routing and at the final report it also writes the count of
unrouted nets, those with two or more pins and no wire, which the flow's
own ``design_is_routed`` check looks for.

``syn/pnr_report.py`` then prints, for each of floorplan, place, cts, grt,
route and finish, whether the stage was reached and, if so, the stage's
wall time and peak memory, setup WNS and TNS and hold WNS and TNS at each
corner and the flow's worst over both, cell area, instance count, core area
and utilization, macro count and area, a DRC count, the unrouted nets at
route and finish and the worst setup path of each corner. A stage counts
as reached only if its result is newer than that of the stage before,
since the flow leaves the later results of an earlier run in place. The
DRC count is placement violations up to CTS,
global route overflow and antenna violations at grt, the detailed router's
violations at route, and the violations in the detailed router's DRC report
of the final routing at finish. The flow's KLayout DRC of the final GDS
(``make drc`` in the flow) is not part of the target, for the reason given
under KLayout DRC below, and the report gives no figure from it. The target
fails if a stage was not reached or a reached stage lacks one of the
figures. It also fails when the last stage reached has a negative setup or
hold WNS or TNS at either corner, global route overflow when that stage is
grt, detailed routing violations when it is route or finish, or an unrouted
net. The figures of earlier stages do not decide, since later stages repair
timing and route what global routing left congested. Each unit's report
is written to ``lcc_pnr.rpt`` among the flow's reports of its variant,
``pnr_<unit>``. ``syn/pnr_summary.py`` then prints one line per unit, with
the last stage reached, the setup and hold WNS at each corner there and the
report's verdict, and ``make pnr`` fails unless every unit's report
passes. A unit whose flow stopped is reported and fails like any other.
``PNR_JOBS=n`` lays out n units at once, each with ``NUM_CORES`` threads,
and ``PNR_UNIT="<unit> ..."`` lays out only those units. ``make
pnr_report`` prints the summary of results already there, and
``PNR_WORK=<dir>`` reads another tree's ``build/orfs``.

Port timing after CTS
~~~~~~~~~~~~~~~~~~~~~

The SDC times every port from the ideal clock edge, which holds for
synthesis, the floorplan and placement, where the clock is ideal. Once the
tree is built, the registers see the clock up to the tree's insertion
delay after that edge while the ports stay at it, so every register loaded
straight from an input fails hold by about the insertion delay and every
output loses it from its setup. The registers behind the ports hang on
the same clock tree in the chip, so their clock arrives no earlier than
this block's earliest register and no later than its latest, at the same
corner.

``pnr_port_reference.tcl`` wraps the flow's timing repair of the CTS step.
Between the tree's build and the repair, it takes each port delay of the
SDC onto the clock pin of one register of the tree as its reference pin,
and widens it by an early and a late margin to the tree's earliest and
latest register at both corners. The reference is the earliest register of
one corner, whichever needs the smaller early margin at the other, and each
margin is raised to the next multiple of 5 ps. The delays then stand as
below, and the later stages read them from the flow's SDC of the CTS step.

==============  ===============================  ============================
Check           Clock arrival at the reference   Port delay
==============  ===============================  ============================
Input hold      early                            20 ps less the early margin
Input setup     late                             660 ps plus the late margin
Output setup    early                            660 ps plus the early margin
Output hold     late                             0 ps less the late margin
==============  ===============================  ============================

An input thus launches at the tree's earliest register for hold and at its
latest for setup, and an output is captured at the earliest for setup and
at the latest for hold, so no port check is easier than a register pair of
the tree. From CTS on the report prints the tree's earliest and latest
clock arrival at each corner beside the span the ports are timed at, and
fails a stage whose tree has moved outside that span. The clock period,
the corners, the delays written in the SDC and the flow's hold repair
limits are unchanged. Synthesis reads the SDC alone, whose commands did not
change, and ``make synth SYNTH_TOP=lcc_ctrl_law NUM_CORES=2`` gives WNS
320.4 ps with the same ten worst paths before and after.

Units of the block
~~~~~~~~~~~~~~~~~~

The split of the netlist of this tree's RTL gives the 40 units below,
1,011,879 cells in all. ``make synth SYNTH_VARIANT=pnr`` gives WNS 201.5 ps
and TNS 0 for this RTL, the figure in the README. On commit 819ffca the
split took 4.4 minutes, most of it in Yosys, whose JSON copy of the
netlist peaked at 9.3 GB. Util. is the core
utilization the split gives the unit, and Layers the pin layers, 2 for M4
and M5 and 4 with M6 and M7. A unit with macros gets a larger core from
``syn/pnr_floorplan.tcl`` at the floorplan, as described below.

=========================================  ===========================  ======  ======  =========  ======  =====  ============
Unit                                       Module                       Cells   Macros  Port bits  Layers  Util.  Result
=========================================  ===========================  ======  ======  =========  ======  =====  ============
store_datapath_record_fields_window        ``lcc_store_forward``        58,971       0      1,311       2    30%  not run
store_datapath_record_fields_delay         ``lcc_store_forward``        56,358       0        939       2    30%  not run
store_datapath_record_fields_timer_fixed   ``lcc_store_forward``        25,831       0      1,518       2    30%  not run
store_datapath_record_fields_timer_live    ``lcc_store_forward``        14,199       0        753       2    30%  fails, setup
store_datapath_record_fields_min           ``lcc_store_forward``        11,731       0        663       2    30%  not run
store_datapath_record_fields               ``lcc_store_record_fields``  33,057       0      2,935       2    30%  not run
calendar_occupancy                         ``lcc_slot_occupancy``       35,822       0      8,247       4    15%  not run
calendar_fine_find                         ``lcc_cal_find``             21,002       0      4,219       4    21%  not run
calendar_coarse_find                       ``lcc_cal_find``             19,126       0      4,199       4    20%  not run
calendar_engine                            ``lcc_cal_engine``           12,079      12        610       2    30%  not run
calendar_drain                             ``lcc_cal_drain``             7,000       4        230       2    30%  fails, setup
calendar_ready                             ``lcc_cal_ready``             6,524       3         40       2    30%  fails, hold
calendar_fine_direct_heads                 ``lcc_cal_heads``             5,180      48        100       2    30%  not run
calendar_coarse_heads                      ``lcc_cal_heads``             2,358      24        100       2    30%  not run
calendar_fine_cascade_heads                ``lcc_cal_heads``             2,358      24        100       2    30%  not run
calendar                                   ``lcc_calendar``             83,599       4     17,305       4     6%  not run
store_timeout_wheel_occupancy              ``lcc_slot_occupancy``       36,191       0      8,247       4    15%  not run
store_timeout_wheel_find                   ``lcc_cal_find``             19,603       0      4,207       4    20%  not run
store_timeout_wheel_fire_list              ``lcc_cal_ready``             7,124       3         40       2    30%  not run
store_timeout_wheel_drain                  ``lcc_cal_drain``             6,927       3        218       2    30%  not run
store_timeout_wheel_insert_heads           ``lcc_cal_heads``             2,358      24        100       2    30%  not run
store_timeout_wheel_rescan_heads           ``lcc_cal_heads``             2,358      24        100       2    30%  not run
store_timeout_wheel_overflow_links         ``lcc_ram_1r1w``              1,207      11        113       2    30%  not run
store_timeout_wheel                        ``lcc_timer_wheel``          48,695       0     12,753       4     5%  not run
store_timeout                              ``lcc_store_timeout``        18,990       0      8,253       4     6%  not run
store_datapath_queue_fields_pace_value     ``lcc_store_forward``        45,054       0        465       2    30%  not run
store_datapath_queue_fields_release        ``lcc_store_forward``        18,633       0        517       2    30%  not run
store_datapath_queue_fields                ``lcc_store_queue_fields``   38,940       0      2,820       2    30%  not run
store_datapath_feedback_pipeline_profiles  ``lcc_store_profiles``       64,493       0      7,613       4    21%  not run
store_datapath_feedback_pipeline           ``lcc_store_feedback``       28,790       0      3,187       4    30%  not run
store_datapath_release_pipeline_profiles   ``lcc_store_profiles``       74,818       0      7,967       4    23%  not run
store_datapath_release_pipeline            ``lcc_store_release``        10,804       8      1,940       2    30%  not run
csr_profiles                               ``lcc_csr_profiles``         40,619       0      5,709       4    30%  not run
csr                                        ``lcc_csr``                  10,556       0        794       2    30%  pass
store_insert                               ``lcc_store_insert``         32,435       0        253       2    30%  not run
out                                        ``lcc_out``                  21,698       0        341       2    30%  pass
store_maint                                ``lcc_store_maint``          15,280       0      5,636       4     9%  fails, setup
store_issue_queues                         ``lcc_issue_queues``         27,794       0        468       2    30%  pass
store_datapath_banks                       ``lcc_store_banks``          13,404      72      4,551       2    30%  not run
top                                        ``lcc_top``                  29,913       0      1,658       2    30%  pass
=========================================  ===========================  ======  ======  =========  ======  =====  ============

Eight units hold more than 40,000 cells each and cannot be split along the
hierarchy. They are the calendar's own logic (83,599 cells), the two
profile tables of the store's pipelines (74,818 and 64,493), the record
field forwarding of the window and delay fields (58,971 and 56,358), the
timer wheel's own logic (48,695), the pacing value forwarding (45,054) and
the CSR profile table (40,619). Thirteen units need M6 and M7 for their
pins, and eleven of them a core below 30 percent, the calendar's and the
timer wheel's own logic at 6 and 5 percent, since their cuts from the
occupancy bitmaps and the find trees carry thousands of port bits.

``store_issue_queues`` and ``top`` were laid out on this tree's RTL with
``make pnr PNR_UNIT="store_issue_queues top" PNR_JOBS=2 NUM_CORES=3`` on a
clean clone, two at a time on the 8-core machine. The other six units
below were laid out with ``make pnr PNR_UNIT=<units> PNR_JOBS=<n>
NUM_CORES=2`` on a clone of commit 819ffca, before the macro settings of
commit 71d385f, three to five at a time beside other work. Their modules
and cell counts are the same on this tree, and they were not laid out
again. The macro settings change nothing in a unit without macros, so
the four such units stand for this tree. ``calendar_ready`` and
``calendar_drain`` have macros and were not laid out again with the
settings. Seven units whose modules did not change have new cell counts
from synthesis alone, the delay, fixed timer and minimum record field
forwarding units and their parent ``store_datapath_record_fields``, the
pacing value forwarding, ``store_timeout_wheel`` and
``store_datapath_queue_fields``. None of them
has been laid out. Slacks are in
ps, from the report's last stage reached.

==================  =========  =========  ========  ========  =======  =======  ===  =================
Unit                Last       Instances  Setup WC  Setup BC  Hold WC  Hold BC  DRC  Route time, peak
==================  =========  =========  ========  ========  =======  =======  ===  =================
csr                 finish     11,496     600.7     739.7     23.0     17.1     0    30.1 min, 4.4 GB
store_issue_queues  finish     28,071     29.1      440.2     65.8     29.2     0    56.6 min, 9.3 GB
calendar_ready      finish     6,942      31.3      428.4     40.4     -2.1     0    33.2 min, 3.2 GB
store_maint         grt        23,042     -521.6    121.5     6.1      9.6      n/a  stopped at 9.7 GB
out                 finish     22,101     717.8     1,134.7   22.7     14.8     0    81.5 min, 8.2 GB
calendar_drain      finish     8,546      -557.3    164.0     30.5     -1.6     0    32.1 min, 4.0 GB
timer_live          finish     15,884     -2.6      413.7     19.5     11.9     0    55.7 min, 6.3 GB
top                 finish     32,172     45.6      561.9     19.3     1.4      0    65.0 min, 11.0 GB
==================  =========  =========  ========  ========  =======  =======  ===  =================

Here ``timer_live`` stands for ``store_datapath_record_fields_timer_live``.
``csr``, ``store_issue_queues``, ``out`` and ``top`` pass, with TNS 0
everywhere, no violation in the detailed router's DRC report and no
unrouted net. The worst WC setup path of ``store_issue_queues`` runs from
the ``rel_pop_bank`` input to the ``rel_next`` output, from one cut to
another, and that of ``top`` from the timeout unit's ``wheel_init_done``
input to a valid register of the issue pick.
``calendar_ready`` fails on a BC hold WNS of -2.1 ps (TNS -10.6 ps), and
its routed clock tree at WC reaches 146.1 ps, earlier than the 149.8 ps
that its ports were referenced to at CTS, which the report also fails.
``store_maint``, with 5,636 port bits on four layers at 12.1 percent,
fails setup at WC from global placement on, by -521.6 ps after global
route, on paths from the ``profile_select`` input to the ``window_new``
output. Such a path runs between two cuts, so it has 40 percent of the
cycle, and the low utilization spreads its ports over a 131 um die. The
detailed router then grew to 9.7 GB and its process was ended by signal
9 after 15 minutes, while the machine ran four other layouts, so route and
finish were not reached. ``store_datapath_record_fields_timer_live``
fails WC setup by -2.6 ps (TNS -3.6 ps) from the ``search_addr`` input to
the ``search_data`` output, and ``calendar_drain`` by -557.3 ps (TNS
-6,349.2 ps) from the ``cascade_hold`` input to the
``cascade_link_rd_addr`` outputs, the read address of the link array that
stays in the calendar's own unit, with BC hold at -1.6 ps as well. So
every setup failure so far is on a path from one cut to another, which has
40 percent of the cycle in its unit, while ``make synth`` times the same
paths whole from register to register with WNS 201.5 ps. The units
``store_datapath_record_fields_min`` and
``store_datapath_queue_fields_release`` were stopped in global route and
CTS to free the machine for a CI run, and are counted as not run. No other unit has been
laid out, so ``make pnr`` has not been run to the end.

Macro units
~~~~~~~~~~~

With the flow's 2 um halo, macro placement packed the RAM macros 4 to 6
um apart, so every channel between them was all halo or a row fragment
of 1.67 um, and CTS could not legalize a clock buffer placed over a macro
(DPL-0036 in ``make pnr PNR_TOP=lcc_cal_heads``, 30 macros). A macro's 211
pins lie on one long side, so ``syn/config.mk`` now gives macros a halo of
10 um at the sides and 2 um at the ends, which leaves 20 um channels with
rows beside the pins. ``syn/pnr_floorplan.tcl`` sizes the core of a unit
with macros so that its cells keep the given utilization and the macros
with their halos fill 75 percent of the rest, and CTS gives each macro a
clock buffer of its own (``-macro_clustering_size 4
-macro_clustering_max_diameter 10``), since the default clusters of up to
four macro clock pins across 67 um failed hold at the ports after CTS.
With these settings ``make pnr PNR_TOP=lcc_cal_heads NUM_CORES=2`` at
full size got through CTS and global route with no negative slack (WC
setup 322.8 ps, BC 814.0 ps, hold 0.0 ps and 6.3 ps, no overflow), but its
detailed routing grew by about 0.55 GB per percent of its first iteration
and was stopped at 5.9 GB, so route was not reached. ``make pnr
PNR_TOP=lcc_cal_ready`` at full size (28 macros) fails at CTS with them, at
WC setup -1.5 ps and hold -134.8 ps at WC and -92.8 ps at BC, since its tree
of 28 macro buffers has one branching level whose buffer drives 16 loads
with a 567 ps slew. An unbalance ratio of 0.5 repaired hold there but left
setup at -15.5 ps and was not kept.

Modules laid out alone at full size
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below are of commit 6021204 (``lcc_ctrl_law``) and commit
7457269 (``lcc_store_window``), whose RTL is that of f6a4cf0, each a
``make pnr PNR_TOP=<module> NUM_CORES=2`` that ran every stage from
synthesis on. They ran one at a time on the shared 8-core machine of
24 GB at a load average of 15 to 25. Wall time and peak memory are those of
the whole ``make pnr`` from ``/usr/bin/time -v``. Slacks are in ps and are
those of the report's finish stage, after extraction of the routed design.

==================  =========  ==========  ===========  =========  =========  =======  =======  ===  =======  =======
Module              Instances  Area (um2)  Utilization  Setup WC   Setup BC   Hold WC  Hold BC  DRC  Wall     Peak
                                                                                                     time     memory
==================  =========  ==========  ===========  =========  =========  =======  =======  ===  =======  =======
lcc_ctrl_law        9,033      1,041.9     33.2%        104.8      867.0      5.0      7.3      0    37 min   3.1 GB
lcc_store_window    10,988     1,283.4     32.6%        70.1       745.2      2.1      7.3      0    30 min   3.7 GB
==================  =========  ==========  ===========  =========  =========  =======  =======  ===  =======  =======

TNS is 0.0 ps for setup and hold at both corners in both units, and the DRC
column is the count of the detailed router's DRC report of the final
routing. Neither unit has a macro. ``make pnr PNR_TOP=lcc_ctrl_law``
passes: every stage is reached with every figure. The law's worst setup
path at finish runs from ``cwnd_reg[2]`` through the apply step to
``cwnd_out[19]`` at WC. With the ports taken from the tree, CTS found 339
hold endpoints, worst at -33.4 ps with TNS -6,494.1 ps, and the resizer
met hold with 637 buffers. The global route stage took 17.1 minutes, of
which the pin access took 16.3 on a load average of 20, and detailed
routing 18.3 minutes at 3.1 GB.

The clock tree's register clock arrival and the span the ports were timed
at, from the report's CTS and finish stages, in ps:

==================  ======  ===============  ===============  ===============
Module              Stage   Tree, WC         Ports, WC        Tree, BC
==================  ======  ===============  ===============  ===============
lcc_ctrl_law        CTS     130.3 to 178.6   125.3 to 181.5   77.8 to 121.8
lcc_ctrl_law        finish  111.9 to 141.7   106.9 to 162.3   60.6 to 83.8
lcc_store_window    CTS     130.2 to 169.4   125.2 to 171.1   79.6 to 115.3
lcc_store_window    finish  111.4 to 134.8   106.4 to 150.8   62.0 to 80.3
==================  ======  ===============  ===============  ===============

The law's ports take ``ai_reg[5]`` as reference with margins of 5 ps early
and 40 ps late, and at BC they span 72.8 to 123.8 ps at CTS and 55.6 to
105.7 ps at finish. Those of ``lcc_store_window`` take
``u_law/cwnd_min_reg[1]`` with 5 ps and 30 ps, and span 74.6 to 115.7 ps
and 57.0 to 96.9 ps at BC. The tree's arrivals are lower at finish than at
CTS, since CTS times the tree with estimated wires and finish with the
extracted routing, and the margins fixed at CTS still cover them.

``make pnr PNR_TOP=lcc_store_window`` passes as well. Its worst setup path
at WC is the law's own loop, from ``u_law/cwnd_reg[2]`` through the apply
step and the window's forwarding back to ``u_law/cwnd_reg[14]``, at -39.2
ps with TNS -397.4 ps at place, where the clock is ideal, 5.5 ps after the
repair of the CTS step and 70.1 ps at finish. At BC the worst path runs
from the ``event_8`` input to the ``live_new[23]`` output. CTS found 231
hold endpoints, worst at -24.0 ps, and met hold with 320 buffers. Global
route took 3.4 minutes and detailed routing 17.9 minutes at 3.7 GB.

KLayout DRC
~~~~~~~~~~~

The flow's ``make drc`` runs KLayout 0.30.8 with the platform's ASAP7 rule
deck on the final GDS, which holds the standard cells' own layout as well
as the routing. It was run by hand on the final GDS of ``lcc_ctrl_law``
above, with the flow's command line held to two cores by ``taskset``. The
deck's well and fin rules and its first gate rules took under 10 minutes.
The next rule, GATE.ACTIVE.S.4, which spaces gates from the active regions
inside the cells, had not finished 14 minutes later, when KLayout held 6.8
GB and the machine had 2 GB left, so the run was stopped after 24 minutes
without a result. The rules it had not reached include every metal and via
rule, which the router's own check covers. A check that had not finished
on the smallest unit after two thirds of the time of the unit's whole
layout, at twice its memory, is not made a step of ``make pnr``. The report
keeps the count of the detailed router's DRC report of the final routing,
names it as such, and gives no KLayout figure.

``syn/config.mk`` lists ``lcc_store_feedback`` among the units whose port
bits outnumber the pin positions of their die on M4 and M5, and such a
unit places pins on M6 and M7 as well, at the same 30 percent utilization.
``make pnr PNR_TOP=lcc_store_feedback NUM_CORES=2`` on commit 7457269 then
placed its 8,126 pins in 10,792 positions and went on through CTS and
global route, meeting 2.2 ns at both corners with TNS 0. It was stopped in
detailed routing, so route and finish were not reached and the target
failed. Its figures by stage, with slacks in ps:

=========  =========  ==========  ===========  ========  ========  =======  =======  ========  ===========
Stage      Instances  Area (um2)  Utilization  Setup WC  Setup BC  Hold WC  Hold BC  Time      Peak memory
=========  =========  ==========  ===========  ========  ========  =======  =======  ========  ===========
floorplan  56,377     6,545.7     30.1%        154.0     535.4     2.6      12.1     0.9 min   0.6 GB
place      60,637     6,766.9     31.1%        30.3      449.4     27.6     23.4     12.5 min  1.2 GB
cts        61,495     6,973.1     32.0%        0.0       388.9     1.0      0.1      6.7 min   1.0 GB
grt        61,510     6,975.0     32.0%        0.2       373.2     2.6      0.4      15.4 min  1.8 GB
=========  =========  ==========  ===========  ========  ========  =======  =======  ========  ===========

Synthesis took 2 minutes. The unit's tree is deeper than the law's, with
register clock arrivals of 365.8 to 432.4 ps at WC and 246.9 to 304.8 ps
at BC after CTS, so its ports take ``fb_class_reg[65]`` as reference with
margins of 5 ps and 55 ps. The worst setup paths from CTS on run from an
input straight to an output, ``path_value[240]`` to ``row_new[98]`` after
CTS and ``min_value[23]`` to ``min_rtt_new[1]`` after global route. Such a
path is launched at the tree's latest register and captured at its
earliest, so it carries the tree's whole spread, and the resizer brought
it from -31.4 ps to 0.0 ps in the CTS step. CTS met hold on 296 endpoints
with 325 buffers, and global route ended with no overflow and no antenna
violation. Detailed routing had reached 12.4 GB 12 minutes in, a fifth of
the way through its first iteration with no violation so far, when the
machine had 7 GB left, and the run was stopped there, since its memory
was still growing and at that rate the routing would have taken well over
the hour left for it.

Earlier runs
~~~~~~~~~~~~

The runs below are of the RTL of commit fca6981 with ``NUM_CORES=2``, on
an 8-core machine of 24 GB that ran the whole-block layout below, a CI run
and other synthesis runs at the same time, at a load average of 25 to 40,
so the wall times are long. Each figure is from the finish stage of the
report of ``make pnr PNR_TOP=<module> NUM_CORES=2``. Slacks are in ps.

=============  =========  ==========  ===========  ========  ========  =======  ====  ========  =======
Module         Instances  Area (um2)  Utilization  Setup WC  Setup BC  Hold BC  DRC   Wall      Peak
                                                                                       time      memory
=============  =========  ==========  ===========  ========  ========  =======  ====  ========  =======
lcc_ctrl_law   10,400     1,067.8     39.2%        -217.2    361.9     53.6     0     34 min    1.7 GB
lcc_pace       9,419      1,237.8     32.9%        256.4     994.2     20.4     0     80 min    3.7 GB
lcc_out        25,026     3,428.4     33.1%        665.4     1,148.4   28.1     n/a   stopped   8.4 GB
=============  =========  ==========  ===========  ========  ========  =======  ====  ========  =======

The figures of ``lcc_out`` are of global route, the last stage it reached
(below). None of the three has a macro. At finish the hold slack at WC is 88.9 ps
in ``lcc_ctrl_law`` and 49.4 ps in ``lcc_pace``, and no hold or BC setup
endpoint fails at any stage of the three. The wall time is the sum of the
report's stages with synthesis, the peak memory the largest of its steps,
in detailed routing each time.

``lcc_pace``, which holds ``lcc_recip``, is the largest unit run to the end,
and ``make pnr PNR_TOP=lcc_pace`` passes: every stage is reached with every
figure, no endpoint fails at either corner, and the detailed router ends
with no violation. Its worst setup path at every stage runs from the
``cwnd`` input, with its 660 ps input delay, into the reciprocal's
``u_recip/m1_reg``. Setup WNS at WC by stage:

============  =========  ========  ========  ========  ========  ========
Module        Floorplan  Place     CTS       GRT       Route     Finish
============  =========  ========  ========  ========  ========  ========
lcc_pace      671.0      244.3     307.2     210.8     256.4     256.4
lcc_ctrl_law  -153.1     -280.3    -223.6    -251.6    -217.2    -217.2
lcc_out       1,088.8    780.5     749.5     665.4     --        --
============  =========  ========  ========  ========  ========  ========

``lcc_ctrl_law`` is combinational, so its SDC's clock has no source and its
paths run from port to port through 880 ps between the two 660 ps port
delays. It passes ``make pnr PNR_TOP=lcc_ctrl_law`` as a flow, every stage
with every figure, but misses 2.2 ns at WC by 217.2 ps with TNS
-14,624.0 ps. The worst path runs from ``cwnd_in[1]`` through the apply
step's window add and clamp to ``cwnd_out[3]``, 27 cells and 1,097 ps after
the input delay. Seven of the cells are buffers of the flow's resizer, 261
ps with the port buffers. Mapped alone in synthesis the module failed by
178.1 ps. In the block the apply step
runs after the window group's search in the same cycle, so the port delays
here are only a guide. Nothing was relaxed.

``lcc_out`` (the output merge, 21,626 cells after synthesis) met 2.2 ns at
both corners through global route. Its detailed routing had 7,014
violations after the first of its iterations and had reached 8.4 GB after
59 minutes, in its second iteration, when the machine had 1.1 GB left with
the whole-block run at 4.3 GB beside it, so it was stopped there. So
``make pnr PNR_TOP=lcc_out`` failed with route and finish not reached, and
printed the four stages before. ``lcc_store_feedback``, which holds
``lcc_ctrl_law``, ``lcc_pace`` and the feedback pipeline's other units, has
55,669 cells after ``make synth SYNTH_TOP=lcc_store_feedback`` (10.5
minutes, WNS -310.7 ps against its 30 percent port delays, from
``timer_live_value`` to ``cwnd_new``). Earlier ASAP7 runs took about an
hour to route 30,000 cells and 18 GB for 60,000, and ``lcc_out`` had
reached 8.4 GB with 25,026 instances, so at about 18 GB and two hours it
was not laid out beside the whole block.

Control law after its pipelining
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Since the runs above, the control law registers the operands of each of
its steps, so its paths run from those registers to the ports and no
longer from port to port. The runs below are of the RTL of commit e80ba5c, with
``make synth SYNTH_TOP=<module> NUM_CORES=2`` and then ``make pnr
PNR_TOP=<module> NUM_CORES=2``, on the shared 8-core machine with at least 9
GB left. Each figure is from the report that ``make pnr`` printed. Slacks
are in ps, and setup and hold at place use the ideal clock.

==================  =========  =========  ============  ============  ==========  ==========
Module              Synthesis  Instances  Setup WC,     Setup BC,     Hold WC,    Last stage
                    WNS                   place         place         BC, place   reached
==================  =========  =========  ============  ============  ==========  ==========
lcc_ctrl_law        376.1      8,443      131.0         875.2         27.6, 23.4  place
lcc_store_window    156.2      10,715     -20.5         730.6         27.6, 23.4  place
lcc_store_feedback  139.8      56,587     --            --            --          floorplan
==================  =========  =========  ============  ============  ==========  ==========

``lcc_ctrl_law`` and ``lcc_store_window``, which holds the law and the
forwarding of its operands, both stopped in CTS on the hold repair, in 0.4 and
4.4 minutes at under 0.5 GB. Once the clock tree is built, every register
loaded straight from an input port fails hold, since the SDC's 20 ps
minimum input delay is taken from the ideal clock edge. The flow's log
gives 383 such endpoints in the law, worst at -186.7 ps, and 496 in
``lcc_store_window``, worst at -150.9 ps. The resizer inserted 1,702 and
2,174 hold buffers, the 20 percent of the instances that it allows,
reached -88.7 ps and -80.9 ps, and ended the step with RSZ-0060, so no
later stage ran. The law's tree before the repair, saved by the flow with
``CTS_SNAPSHOTS=1`` and read with OpenSTA outside the make targets, brings
the clock to the registers 206 ps after the ideal edge at WC and 146 ps
after it at BC, where the worst hold slack is -126.0 ps. Setup after the tree at WC was -43.1 ps in the law and
-138.8 ps in ``lcc_store_window``, on paths from a law register through the
apply step to a window output, which carry the clock's insertion delay at
the launch and none at the output's 660 ps delay. The repair before the
hold repair brought these to 2.3 ps and -29.8 ps.

The hold failure comes from taking the law's registers as loaded from ports
with 20 ps of delay after an ideal clock. In the block those registers are
loaded from the window's search and forwarding and from the store's stage
registers, which see the same clock tree. Registering the law's results
instead of its operands would give the same cycle at its ports, but would
put the group search of the window's stage 7 and the apply step in one
cycle, which is the path the pipelining took apart. The law's registers
therefore stay at its operands. In those runs the port delays were
still taken from the ideal clock edge after CTS. The port timing described
above takes them from the tree, and with it both units pass CTS (Units
laid out alone).

In ``lcc_store_window`` the worst path at place is the law's own loop: from
``u_law/factor_reg[2]`` through the apply step's shrink product, the
window's bound of the forwarded cwnd by the next event's profile and the
chain multiplexer, back into ``u_law/cwnd_reg[8]``, 2,210.6 ps against
2,190.2 ps. The first 286 ps are the factor register and the two buffers
that spread its 13 and more loads over the product's partial products.
A version of the apply step that read the factor as five radix-4 digits
from -2 to 2, so that the shrink product summed five rows of the window in
place of nine, passed the law's unit tests but mapped worse: ``make synth
SYNTH_TOP=lcc_store_window`` gave -203.7 ps on the same loop, 51 cells deep,
against 156.2 ps and 44 cells for the multiply. It was not kept, and its
layout was stopped in the floorplan.

The law now gives the clamp's product, the shrink product less the
CWND_MIN row, a factor register of its own. The copy holds the inverted
factor so that synthesis keeps it apart from ``factor_reg``, and each of
the two registers drives one product. On the RTL of commit aaf4c1e the same
two runs of ``lcc_store_window`` give the figures below, against those of
e80ba5c in the first table. The run stopped in CTS as before, with 495 hold
endpoints, -151.2 ps before and -60.5 ps after 2,277 hold buffers. The
``lcc_ctrl_law`` figures of the first table are of e80ba5c, and the law
alone was not laid out again. Its ``make synth SYNTH_TOP=lcc_ctrl_law`` on
aaf4c1e gives 299.1 ps with 388 flops, against 376.1 ps with 383, worst now
on the terms step's delay product, which the change does not touch.

==================  =========  =========  ============  ============  ====================
Run of              Synthesis  Instances  Setup WC,     Setup BC,     Setup WC, CTS, after
lcc_store_window    WNS                   place         place         its setup repair
==================  =========  =========  ============  ============  ====================
e80ba5c             156.2      10,715     -20.5         730.6         -29.8
aaf4c1e             257.4      11,278     25.2          750.9         -0.2
==================  =========  =========  ============  ============  ====================

At place the worst path of aaf4c1e runs from ``u_law/cwnd_reg[0]`` back to
itself, and hold is 27.6 ps at WC and 23.4 ps at BC. The CTS figure is that
of the window's ``cwnd_new`` outputs, which carry the tree's insertion
delay at the launch only.

``lcc_store_feedback`` stopped at the placement of its pins. Its 8,242
port bits, 5,488 of them the two buffers of the eight class profiles,
needed more positions than the 6,192 of a die at 30 percent utilization on
M4 and M5, and the flow's PPL-0024 asked for a perimeter of 791.2 um in
place of 600.3 um. The limit was the pin count of the unit alone, not
memory or time, since the floorplan took 3.1 minutes at 0.6 GB. The unit
now also places pins on M6 and M7 (Units laid out alone).

Gate-level reset check
~~~~~~~~~~~~~~~~~~~~~~

``make gate_reset`` simulates the netlist of ``make synth
SYNTH_TOP=lcc_store_feedback`` in Icarus Verilog 13 with the platform's
``*RVT*.v`` and ``empty.v`` cell models, in which every flop starts at X.
``syn/gate_reset.py`` writes the testbench from the netlist's ports: it
holds ``rst`` for 16 cycles with every other input at 0, then checks in
each of the next 16 cycles that no control output has an X or Z bit. On
the netlist above it passes: ``stage_event`` (27 bits),
``count_increment`` (30 bits), ``pace_valid``, ``insert_push``,
``insert_cancel`` and ``window_valid`` are all 0 after reset. Without the
reset cycles the same testbench fails, with 24 of the ``stage_event`` bits,
``pace_valid``, ``insert_cancel``, ``window_valid`` and five
``count_increment`` bits at X. ``GATE_TOP`` and ``GATE_CONTROL`` choose
another unit and its control outputs.

Whole block in one layout
~~~~~~~~~~~~~~~~~~~~~~~~~

Before the split into units, ``make pnr`` laid out the whole block at
1,024 connections in one flow. On commit 044f288 that target stopped in
the floorplan's macro placement step after 41 minutes of synthesis and
19.4 minutes of floorplan, on an 8-core machine. That run's logs were not
available here and its cause was not looked into further, since the runs
below had already shown that the whole block does not get through
placement on a 24 GB machine. The runs below are of that earlier target.

The whole block ran once, on the tree of commit fca6981
before the hooks above, so its report has no figures by corner. Synthesis
took 2 hours 9 minutes at a peak of 3.4 GB and gave 879,954 cells of
215,774 um2, with 116,036 flops and 368 ``fakeregfile_128x64`` macros. The
floorplan then read 786,422 instances of 208,202 um2 into a core of
693,851 um2 at 30 percent utilization. Its timing repair started from a
setup WNS of -342.8 ps and endpoint TNS of -143,096.5 ps over 684 failing
endpoints, worst in the store's bank write stages and window record slots,
and after 2,190 passes in 62 minutes at 4.3 GB had reached -275.4 ps and
-74,734.5 ps, when the run was stopped from outside the flow. The
floorplan was therefore not reached, and ``make pnr_report
PNR_WORK=<tree>/build/orfs`` of that run prints every stage as not reached.
The limit met was time, with the machine at a load average of 25 to 40.
Memory had not been reached in the floorplan, but at the 8.4 GB that the
detailed routing of 25,026 instances took here, routing 786,422 instances
would need far more than the machine's 24 GB, so the whole block is not
expected to route on it.

The tree of commit f6a4cf0, which meets 2.2 ns in synthesis, went through
``make synth SYNTH_VARIANT=pnr`` and then ``make pnr`` on a clean clone,
started before the hook that moves the port delays onto the clock tree was
merged. Synthesis took 106 minutes at a peak of 3.7 GB. The floorplan was
reached after 31.8 minutes at a peak of 4.7 GB, with 836,042 instances of
184,647.0 um2 in a core of 614,400.0 um2 at 30.1% utilization and 264
macros. ``make pnr_report`` of that run gives a floorplan setup WNS of
190.4 ps at WC and 1,048.7 ps at BC with TNS 0, worst from the insert
credit count into the issue pick as in synthesis, and a hold WNS of
-2.3 ps (TNS -64.7 ps) at BC on the ideal clock, which CTS repairs. Macro
placement took 8.6 minutes. Global placement without the pins took 11.4
minutes at 3.3 GB, and global placement itself was still running after 55
minutes at 12.1 GB, in its routability passes, when this was written. So
place is the last stage started, and the report shows place and every
later stage as not reached. Without the hook, CTS of this run would stop
on input hold as the units did before it.
