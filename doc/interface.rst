=====================================
Islander-TSN Interface Specification
=====================================

1 Overview
==========

Islander-TSN receives four 25 Gb/s ports through 64-bit 25GMII-style
interfaces, timestamps every mPacket at the time of its first data octet with a
resolution of 0.32 ns, and writes one record for it into a ring in host memory
through an AXI4 write master. Records from the four ports reach the ring in
timestamp order. Software configures the block and posts host buffers through
an AXI4-Lite slave.

This document specifies what is seen at the ports and registers. The capture
path of this release carries frames, fragments, errors and line events from the
receivers to the ring.

2 Top-Level Ports
=================

The top module is ``isl_tsn_analyzer``. Port ``p`` of a per-port bus occupies
bits ``[p*W +: W]``, where ``W`` is the width of one port's field.

The following table lists the clock, reset and receive ports.

===============  =========  ======  ===========================================
Port             Direction  Width   Description
===============  =========  ======  ===========================================
``core_clk``     in         1       core clock, 390.625 MHz
``core_rst_n``   in         1       core reset, active low, asynchronous
``rx_clk``       in         4       receive clock of each port, 390.625 MHz
``rx_rst_n``     in         4       receive reset of each port, active low
``rx_data``      in         4 x 64  receive data, lane 0 in bits [7:0]
``rx_ctrl``      in         4 x 8   receive lane control, bit i for lane i
===============  =========  ======  ===========================================

The following table lists the host write master. It is an AXI4 master with
write channels only, on ``core_clk``. Every burst is INCR with 64-octet beats.

=================  =========  ======  =========================================
Port               Direction  Width   Description
=================  =========  ======  =========================================
``m_axi_awid``     out        2       0 for data, 1 for completions
``m_axi_awaddr``   out        64      burst address
``m_axi_awlen``    out        8       beats minus one, at most 63
``m_axi_awsize``   out        3       always 6 (64 octets)
``m_axi_awburst``  out        2       always 1 (INCR)
``m_axi_awlock``   out        1       always 0
``m_axi_awcache``  out        4       always 4'b0011
``m_axi_awprot``   out        3       always 3'b000
``m_axi_awvalid``  out        1
``m_axi_awready``  in         1
``m_axi_wdata``    out        512
``m_axi_wstrb``    out        64
``m_axi_wlast``    out        1
``m_axi_wvalid``   out        1
``m_axi_wready``   in         1
``m_axi_bid``      in         2
``m_axi_bresp``    in         2       OKAY or EXOKAY is success, else error
``m_axi_bvalid``   in         1
``m_axi_bready``   out        1
=================  =========  ======  =========================================

The register slave is AXI4-Lite with 20-bit addresses and 32-bit data, on
``core_clk``. Its ports are ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``,
``s_axil_ar*`` and ``s_axil_r*`` with the usual names and widths.

The following table lists the remaining ports.

=============  =========  =====  ==============================================
Port           Direction  Width  Description
=============  =========  =====  ==============================================
``pps_in``     in         1      1PPS input, asynchronous
``pps_out``    out        1      1PPS output, on ``core_clk``
``trig_in``    in         4      trigger inputs, asynchronous, a rising edge
                                 is a trigger-input event (18.3)
``trig_out``   out        4      trigger outputs of the four sequencers, on
                                 ``core_clk``, asserted at the fire time
                                 (19.2.4)
``irq``        out        1      interrupt, level, active high
=============  =========  =====  ==============================================

3 Clocks and Resets
===================

3.1 Clock domains
-----------------

The block has five clock domains, one core domain and one receive domain per
port. The following table lists them.

==============  ===========  =================================================
Clock           Frequency    Logic
==============  ===========  =================================================
``core_clk``    390.625 MHz  time base, capture path, DMA, registers
``rx_clk[p]``   390.625 MHz  receiver of port p and its port time counter,
                within       write side of its receive FIFO
                +/-100 ppm
                of core
==============  ===========  =================================================

The receive clocks are not related to ``core_clk`` or to each other. Every
crossing between domains is made by a synchronizer, the receive FIFO, or the
configuration and servo handshakes, so no other phase relation is assumed.
``pps_in`` and ``trig_in`` are asynchronous to every clock.

3.2 Resets
----------

Each domain has its own active-low reset input. The reset is asserted
asynchronously and released within the domain three clock edges after the
input rises, and all logic of the domain resets synchronously while it is
asserted. The domains can be reset together or alone, in any order, and a
receive clock must run while its reset is released. The following table gives the effect
of each reset alone.

=================  ======================================================================
Reset              Effect
=================  ======================================================================
``core_rst_n``     Every core unit, the registers and both AXI interfaces return to
                   their reset state. The monotonic time restarts from 0, with epoch 0
                   and offset 0, and any pending step, scheduled action or register
                   access is dropped. The receivers discard what they receive until
                   their receive FIFOs reopen (3.3), and resume at the next ``/S/``.
                   Each receiver is disabled from the closing of its FIFO until
                   software applies a configuration (5.8).
                   The port time counters keep running, and the servo acquires them
                   again (section 4.7). The port registers return to their reset
                   values, so capture stays off until software sets it up again.
``rx_rst_n[p]``    The receiver and the port time counter of port p stop and return
                   to reset. An mPacket whose start had crossed to the core is closed
                   there as truncated, so it still appears exactly once. The servo of
                   the port restarts, and the port's records carry the time-unlocked
                   flag until it locks again. The other ports are not affected.
=================  ======================================================================

No interface accepts a transfer while the logic behind it is in reset. A
register access presented in the first cycle after a core reset ends is served,
and an mPacket whose ``/S/`` word is at the pins in the first cycle after a
reset of its receive domain ends is received (5.9). After a core reset alone
the receivers take mPackets only from the next ``/S/`` after their receive
FIFOs reopen (3.3), so an mPacket at the pins in the first cycles after a core
reset ends is not received and takes no sequence number.

3.3 Receive FIFO
----------------

Each port's receive FIFO carries its receive entries from the receive domain to
the core. Entries in the FIFO when either side is reset are discarded, and the
pointers of both sides restart from zero, so no entry is read twice and no
entry older than the reset is read. The receiver discards its input while the
write side is closed and resumes at the next ``/S/``. Every entry carries a
2-bit tag of the apply whose configuration word the receiver used for it, and
the entries of an mPacket carry the tag of its START.

Each reset reaches the other side through a reset synchronizer and two more
flops of that side's clock, and a side's own reset passes the same two flops.
A side therefore closes two or three of its own clock edges after either reset
is asserted and clears its pointer at the next edge. After its own reset a side
opens only once it has seen that the other side has cleared its pointer since
that reset. With both clocks running, the sides open again as the following
table gives. Edges are counted from the first edge at which the reset reads
released.

========================  ================================  ==========================
Reset                     Write side accepts entries from   Read side presents entries
========================  ================================  ==========================
``rx_rst_n[p]`` alone     the third receive clock edge      the sixth core clock edge
``core_rst_n`` alone      the sixth receive clock edge      the fifth core clock edge
========================  ================================  ==========================

A receive clock can also stop without a reset (a cut). The FIFO stays open,
and every entry written before the stop reaches the core, because the write
pointer crosses on the edge that writes the entry. Words still in the
receiver's pipeline are written when the clock returns. The record builder
closes the mPacket in progress as truncated once 2,305 core cycles pass
without an entry of it (6.7), and the receiver ends it at the first ``/I/`` or
``/S/`` after the clock returns (5.2).

A core reset during a cut discards the FIFO's entries as any reset does, and
the port stays closed for as long as its receive clock is stopped, because the
write side can clear its pointer only on its own clock edges. When the clock
returns, the write side closes at its second edge, and the entries it takes in
its first two edges are discarded. It accepts entries again from the sixth
receive clock edge after the clock returns, and the receiver resumes at the
next ``/S/``. No entry from before the reset is presented to the core.

Entries that the write side takes after a reset is asserted and before it
closes are discarded with the reset. The record builder is told of a port
reset from the second core clock edge after it is asserted (or the third) until
the fifth core clock edge after it ends, and it closes an open mPacket as
truncated (section 6.7). Every reset reaches the FIFO from a reset synchronizer
and lasts at least three clock edges of its own domain.

3.4 Time counters and the unlocked flag
---------------------------------------

Each port time counter runs in its receive domain and is kept equal to the core
monotonic time by the servo (section 4.7). The receiver stamps every mPacket
with the port time, and sets the time-unlocked flag on every mPacket that
starts while the port's servo is not locked. The flag is carried into the
record header.

Until the servo has acquired a port again, its first-octet times can be far
from the core time. After a core reset alone the port time runs ahead, after
a port reset it restarts from 0, and after a receive clock cut (3.3) it lies
behind by the length of the cut. The record builder replaces the times of the
first two cases as section 6.9 describes, so the port's records stay in
non-decreasing time. After a cut, the servo acquires the port again within 64
receive cycles (two sample periods, section 4.7) after the clock returns. An
mPacket that starts before then keeps a time that lags by the length of the
cut, and its UNLOCKED flag shows the lock as it stood before the cut, because
the acquisition clears it. The record lane raises such a time and sets LATE
(7.5) when later records have left. The lock state of every port is readable in
the STATUS register (section 10.5) and SRV_STATUS (section 11.6).

4 Time
======

4.1 Time forms
--------------

The time base runs on ``core_clk`` and keeps one counter, the monotonic time.
Every other form is derived from it. The following table lists the forms.

==========  ===============================================  =======================================
Form        Encoding                                         Use
==========  ===============================================  =======================================
monotonic   ns [63:0] and fraction [15:0] in 2^-16 ns,       every time inside the core, ordering
            80 bits                                          of records, activation keys
linear      monotonic time plus the offset, same encoding    record headers in the ring
PTP         seconds [47:0] and nanoseconds [29:0]            registers, 1PPS
==========  ===============================================  =======================================

``core_time`` in a core cycle is the monotonic time of the rising edge of
``core_clk`` that opens that cycle. The monotonic time is 0 at the seventh
rising edge of ``core_clk`` after ``core_rst_n`` rises (the fourth after the
synchronized reset is released, the counter being a pipeline of skewed chunks),
so ``core_time`` reads 0 up to and including the cycle that this edge opens,
and advances at every later edge by the increment, an integer number of
nanoseconds [7:0] with a 32-bit fraction. The fraction is carried to 2^-32 ns
inside the counter and shown to 2^-16 ns. The reset increment is
0x2_8F5C28F6, which is 2.56 ns for the nominal 390.625 MHz clock. The
monotonic time never steps and never runs backwards.

The offset is a signed whole number of nanoseconds. The linear time is the
monotonic time plus the offset, and the PTP form is the linear time split into
seconds and nanoseconds (``sec = linear / 10^9``, ``ns = linear mod 10^9``). A
linear time below 0 is not supported.

4.2 Epochs and steps
--------------------

A step changes the offset at one instant. It never changes the monotonic time,
so the records stay in order across any step. Each step increments the 4-bit
step epoch, which wraps. The epoch and the offset start at 0 when the core
reset ends.

A scheduled step has a time T in PTP form and a signed offset D in ns. Its
instant is the monotonic time ``M = T - O``, where T is taken as linear
nanoseconds and O is the offset at the time of the request. The step takes
effect in the first core cycle whose monotonic time is at or after M, and from
that cycle the offset is ``O + D``. A set (section 11.3) is a step whose instant
the time base chooses and whose new offset makes the written time the linear
time of that instant.

The time base hands every step to the capture path, which writes a time-step
marker into the ring. The following table lists the hand-over signals. They are
valid and stable while ``step_pending`` is high, which is from the end of the
conversion until the step has taken effect and the capture path has
acknowledged it.

================  ======  ========================================================
Signal            Width   Description
================  ======  ========================================================
``step_pending``  1       a step is converted and not yet acknowledged
``step_time``     80      monotonic instant M, fraction 0
``step_epoch``    4       epoch in force from the step on
``step_offset``   80      offset in force from the step on, signed, fraction 0
``step_ack``      1       one-cycle pulse from the capture path
================  ======  ========================================================

The acknowledge normally comes after the step has taken effect. For a step
whose instant had already passed when it was converted, it can come earlier,
and it is then held until the step takes effect.

A record carries linear time and the epoch of its own monotonic time. Records
below M carry the old offset and epoch, and records at or after M the new ones,
and the marker sits between them (section 7). Only one step is pending at a
time, and a set or step requested while one is pending is refused (section
11.3).

4.3 Scheduled actions
---------------------

The register block asks the time base for the activation key of an action at a
PTP time T, or at once. The key is the monotonic time of the first instant at
which the PTP time is at or after T. The time base answers within 24 core
cycles with a one-cycle ``act_valid`` and the key on ``act_key``, as follows.

=========================================================  ==================================
Case                                                       Key (fraction 0 unless stated)
=========================================================  ==================================
at once                                                    ``core_time`` of the request
                                                           cycle, with its fraction
no step pending, or T before the pending step's linear     T - O
time ``M + O``
T at or after ``M + O + D`` (a step is pending)            T - (O + D)
T in ``[M + O, M + O + D)``, a forward step jumps over T   M
=========================================================  ==================================

The key uses the step that is pending (``step_pending`` high) in the cycle in
which the conversion of T ends. A step still being converted then, or requested
later, does not change the key. A new request must not be made before the
previous one has been answered.

4.4 Time read and set
---------------------

A read of TIME_NS latches the monotonic time, the offset and the epoch of the
cycle in which the read reaches the time base, converts the linear time, and
returns the nanoseconds. TIME_SEC_LO, TIME_SEC_HI, TIME_FRAC, TIME_MONO_LO,
TIME_MONO_HI and TIME_EPOCH then read that latched value. The set is described
in section 11.3.

4.5 Increment and slew
----------------------

Cycle numbers below count from the cycle in which the register write reaches
the time base (cycle c), and the advance of ``core_time`` from one cycle to the
next is called a step.

A write of INC_NS changes every step from the one between cycles c+7 and c+8
on. A SLEW command changes exactly SLEW_CYCLES steps, starting with the one
between cycles c+6 and c+7. Each of them is the increment plus SLEW_DELTA, or 0
where that sum is negative. SLEW_STOP ends a slew in the same way, from the step
between cycles c+6 and c+7. The port time counters follow every change of the
core increment by feed-forward within two servo samples (section 4.7).

4.6 1PPS
--------

The output is described in section 11.5. Outside a search for the next second,
its rise is exact to the core cycle. ``pps_out`` is low during a core reset and
stays low until the output is enabled.

``pps_in`` passes through a two-flop synchronizer, and each rising edge that
arrives while PPS_IN_EN is set is captured. The capture is the core time of the
cycle in which the edge is seen, minus one and a half increments, with the
offset of that cycle. Because the edge can fall anywhere within one core period
before the first flop samples it, the capture is within half an increment
(1.28 ns) of the true time of the edge. The input must stay high and low for at
least two core cycles each.

4.7 Port time and servo
-----------------------

Each port keeps its own copy of the monotonic time in its receive clock domain.
The port time shown in a receive cycle is the monotonic time of the rising edge
of ``rx_clk[p]`` that opens that cycle, in the same way as ``core_time``. It
advances in every receive cycle by a per-port increment and never steps. The
servo in the time base keeps it equal to the core monotonic time, and it
applies every correction at the port's next sample instant. After a port reset
the counter starts from 0 with the nominal increment and is unlocked. Until the
servo acquires it, about 100 receive cycles after the port or the core leaves
reset, the port time is not related to the core time.

Every 32 receive cycles the port samples its time and sends a mark across. The
time base catches the mark on both edges of ``core_clk``, so it knows the core
time of the sample instant to within half a core period. As the two clocks
drift, the sample instant slides past the core clock edges, and the edge that
catches the mark changes from rising to falling or back. This change is a beat
flip. At a beat flip the sample instant lies on a core clock edge, so the phase
error is known there to within the drift of one sample. The servo works as
follows:

1. On the second sample after the port leaves reset, it sets the port time from
   the core time (acquisition), which leaves an error of at most a quarter core
   period.
2. At the first beat flip it corrects the phase, leaving it a quarter period
   behind the way the phase drifts.
3. At every later beat flip it corrects the phase to 0 and trims the port
   increment by the phase drift since the previous flip, divided by the cycles
   between the two flips.

A beat flip comes every ``1.28 ns / |f_rx / f_core - 1|`` of time, so 12.8 us at
100 ppm and 25.6 us at 50 ppm. Until the rate is known the error stays within a
quarter core period, because the phase drifts from one quarter to the other
between the first two flips. Clock jitter can make the catching edge change
back and forth for a few samples around a flip, so a flip within 32 samples of
the previous one is ignored. A port whose sampled error exceeds 4 ns (clock
lost, or a core reset alone) is acquired again. A correction that waits at the
port, or is still crossing to it, is dropped when a core reset reaches the
receive domain, also while the receive clock is stopped. After a core reset the
port time and ``time_locked`` therefore change only with corrections sent after
it. The lock flag ``port_locked``, and ``time_locked`` in the receive domain, is
set at the second beat flip, or 4,096 samples (335 us) after acquisition when
no second flip has come. It is cleared by a port reset and by acquisition. The
receiver marks every mPacket that starts while ``time_locked`` is low (section
3.4). The lock reaches ``time_locked`` with a later correction, up to two
sample periods (64 receive cycles) after ``port_locked`` is set, so an mPacket
that starts in that time is still marked.

Below about 25 ppm less than two beat flips fit in 100 us, and at 0 ppm none
ever comes. A static phase smaller than half a core period cannot be observed
by synchronous logic, so such a port keeps an error of up to a quarter core
period until its second flip.

4.8 Servo accuracy
------------------

The accuracy was measured with ``make test-unit-time_base`` on seeds 1, 2 and
3. The testbench runs the time base with four port time counters, each on its
own receive clock at the offset below, with a random phase and a random jitter
of up to 3 ps on every edge. After each port leaves reset it settles for 100 us,
and the port time is then compared with the ideal core time at every receive
clock edge for 60 us. The ideal core time is interpolated from the real time of
the core clock edges. The table gives the worst error over the three seeds.

=========================================  ===========  ============  ==========
Case                                       Offset       Worst error   Locked
=========================================  ===========  ============  ==========
after a port reset                         +/-100 ppm   0.016 ns      yes
after a port reset                         +/-50 ppm    0.013 ns      yes
other ports while one port resets          +/-100 ppm   0.020 ns      yes
core slewed by +/-95 ppm                   +/-100 ppm   0.028 ns      yes
core slewed by +/-95 ppm                   +/-50 ppm    0.033 ns      yes
after a core reset alone                   +/-100 ppm   0.019 ns      yes
after a core reset alone                   +/-50 ppm    0.016 ns      yes
after a port reset                         +/-25 ppm    0.017 ns      yes
after a port reset                         +10 ppm      0.643 ns      not always
after a port reset                         -10 ppm      0.420 ns      no
after a port reset                         +/-5 ppm     0.644 ns      no
after a port reset                         +1 ppm       0.527 ns      no
after a port reset                         0 ppm        0.438 ns      no
=========================================  ===========  ============  ==========

From 25 ppm up, each port stays within 0.035 ns of the core time, so two ports
agree within 0.07 ns plus the 0.32 ns lane quantization. Below about 25 ppm the
error is bounded by a quarter core period (0.64 ns) and is not reduced until the
second beat flip, which can take up to 256 us after acquisition at 10 ppm and
never comes at 0 ppm. Two such ports can disagree by up to 1.28 ns plus the lane
quantization, which misses the 1.0 ns target. This is a known limit of sampling
with synchronous logic.

5 Receive Interface
===================

Each port receives one 64-bit 25GMII word and its eight control bits in every
cycle of its receive clock. Octet lane ``i`` is ``rx_data[8i+7:8i]`` and
``rx_ctrl[i]`` is high when that lane holds a control character. Lane 0 is the
first octet on the wire. The receiver delineates mPackets, classifies them,
checks their CRC, timestamps their first data octet and reports errors and line
events. Nothing on the receive interface can be refused or delayed, and the
receiver keeps up with a word in every cycle.

5.1 Control Characters
----------------------

The following table lists the control characters that the receiver
distinguishes. Any other octet with its control bit set is an unexpected
control character.

==========  ======  ====================================================
Character   Code    Use
==========  ======  ====================================================
``/I/``     0x07    idle
``/S/``     0xFB    start of an mPacket, on any lane
``/T/``     0xFD    end of an mPacket
``/E/``     0xFE    error
``/Q/``     0x9C    first octet of a sequence ordered set, lane 0 or 4
==========  ======  ====================================================

5.2 mPacket Delineation
-----------------------

An mPacket begins with ``/S/`` on any lane. Its header is always eight octets,
the ``/S/`` and the seven octets after it, so that its first data octet is the
eighth octet after the ``/S/``. The data octets run up to the character that
ends the mPacket, which is the first ``/T/``, ``/S/`` or ``/I/`` after the
header. The header is not searched for them. The last four data octets are
the check octets, and the length of an mPacket is its number of data octets,
check octets included.

The header layout depends on the kind of mPacket, as the following table
shows. Octet 0 is the ``/S/``.

===================================  =============  ============  ============
mPacket                              Octets 1 to 5  Octet 6       Octet 7
===================================  =============  ============  ============
express, start, verify, respond      0x55           0x55          SMD
continuation                         0x55           SMD-C         fragment
                                                                  count
===================================  =============  ============  ============

Back-to-back mPackets are received with any gap of one word boundary or more,
that is with the ``/T/`` in one word and the next ``/S/`` in a later word, on
any lanes.

An ``/I/`` among the data octets also ends an mPacket, at its lane, with the
code error flag. This is what the receiver sees when its receive clock stopped
inside an mPacket (a cut) and the PCS resumed with idles, so the cut mPacket
ends at the first idle after the clock returns and the next ``/S/`` starts a new
mPacket. Other control characters inside the data do not end an mPacket.

A ``/S/`` that lies in the same word as the end of the preceding mPacket A,
after it, is accepted when that end is on a lane below the lane of A's own
``/S/``. The end of A is the lane of its ending ``/T/``, ``/S/`` or ``/I/``, or
for a giant the lane of the first octet after the cut (5.6). When a ``/S/``
inside an mPacket ends it, that ``/S/`` starts the next mPacket under the same
rule. A ``/S/`` at or after the end of A in that word that is not accepted
still starts an mPacket B, which is received without data. B takes its header
from the eight octets at its ``/S/`` and its timestamp from its own lane, as
any mPacket. It ends at once with length 0 and the code error flag. The two
words after the word of B's ``/S/`` are B's delivery words, in whose cycles the
receiver hands B over (5.10). The receiver discards the octets after B's header
up to the next ``/T/`` or ``/S/``.

Every word is searched for that ``/T/`` or ``/S/``, the delivery words
included, from the octet after B's header. A ``/T/`` ends the discard. A
``/S/`` found in a delivery word cannot begin at once, so it also starts an
mPacket received without data. That mPacket waits, and its delivery words are
the two words after the last delivery word in progress. A ``/S/`` found after
the last delivery word starts an mPacket with its data. The first ``/S/`` after
a cut therefore always takes a sequence number (6.3) and becomes a record or a
counted drop, and so does every later ``/S/`` but the rare one below, which is
counted.

The receiver writes at most one entry per cycle, so one mPacket can wait at a
time. A ``/S/`` found while another waits is not a start, and its octets are
discarded with the data. This happens only when the waiting mPacket is shorter
than 16 octets from its ``/S/`` to the next one. The word after the last
delivery word of a chain in which such a ``/S/`` was found is a further
delivery word, in which the receiver reports them as one error line event. The
event has the lane and the word of the first of them, the latency compensation
in use when it is handed over, and their number as its ordered-set data. A
``/S/`` found in that word waits as in a delivery word.

5.3 Classification
------------------

The SMD octet (octet 7) and, for a continuation, the SMD-C octet (octet 6) and
the fragment-count octet (octet 7) are classified through the port's code
table of 16 octets. The following table gives its entries and their reset
values, which are the values of IEEE 802.3br.

==========  ========================  ======================
Entry       Meaning                   Reset value
==========  ========================  ======================
0           SMD-E                     0xD5
1 to 4      SMD-S0 to SMD-S3          0xE6, 0x4C, 0x7F, 0xB3
5 to 8      SMD-C0 to SMD-C3          0x61, 0x52, 0x9E, 0x2A
9           SMD-V                     0x07
10          SMD-R                     0x19
11 to 14    fragment count 0 to 3     0xE6, 0x4C, 0x7F, 0xB3
15          unused                    0x00
==========  ========================  ======================

With preemption handling off, an mPacket is express when octet 7 equals entry
0, and bad SMD otherwise.

With preemption handling on, the receiver compares in the following order, and
where several entries of one group match, the lowest entry wins.

#. Octet 6 against entries 5 to 8. On a match the mPacket is a continuation
   with frame number 0 to 3 from the entry. Its fragment count is 0 to 3 from
   the match of octet 7 against entries 11 to 14. A continuation whose octet 7
   matches none of them is bad SMD.
#. Octet 7 against entry 0 (express), entries 1 to 4 (start, frame number 0 to
   3 from the entry), entry 9 (verify) and entry 10 (respond), in that order.
#. Otherwise the mPacket is bad SMD.

The frame number and fragment count are reported as 0 where the kind does not
define them. Octets 1 to 6 of every mPacket that is not a continuation, and
octets 1 to 5 of a continuation, must be 0x55, or the mPacket is flagged bad
preamble. It is still delivered. A header octet with its control bit set is
classified by its code and also sets the code error flag (5.6).

5.4 Check Octets and CRC
------------------------

The CRC is CRC-32 of IEEE 802.3, reflected, with an initial value of all ones
and a final inversion, so that ``crc(x)`` equals zlib's ``crc32(x)``. The check
octets are read as a little-endian 32-bit number ``C`` (the first check octet
is bits 7:0). With ``X`` the covered octets, the check result of an mPacket is
as follows.

==========  =============================================================
Result      Condition
==========  =============================================================
FCS         ``C == crc(X)``
mCRC        ``C == crc(X) ^ 0x0000FFFF``
bad         neither
none        fewer than four data octets (no check possible)
==========  =============================================================

For an express, verify, respond or bad-SMD mPacket, ``X`` is its own data
octets without the check octets. For a preemptable frame, ``X`` is every data
octet of the frame so far, that is the data octets of its start fragment and of
each continuation, without the check octets of any of them. The receiver keeps
one open preemptable frame with its frame number, its expected fragment count
and its running CRC, and updates it at the end of every start and continuation
mPacket, as follows.

* A start or continuation that ends with result mCRC leaves its frame open,
  with its own frame number. The expected fragment count becomes 0 after a
  start and ``(count + 1) mod 4`` after a continuation.
* Any other result closes the open frame.
* A start always begins a new frame, so a frame that was open is abandoned.

A continuation resumes the open frame when one is open, its frame number
matches and its fragment count equals the expected count. Otherwise it is
flagged fragment break, and its ``X`` is its own data octets alone. Express,
verify, respond and bad-SMD mPackets between fragments leave the open frame as
it is. An mPacket that adopts a configuration with preemption handling off
closes the open frame.

5.5 Timestamps
--------------

A word at the receive pins stands for the rising edge of ``rx_clk[p]`` that
samples it, which is the edge that ends the receive cycle in which the word is
at the pins. Octet lane ``i`` of the word stands for that instant plus
``i x 0.32 ns``.

The timestamp of an mPacket is the time of its first data octet in port time,
as an 80-bit value of 64-bit nanoseconds and a 16-bit fraction in units of
2^-16 ns. With ``T`` the port time (``time_ns``, ``time_frac``) shown in the
receive cycle that follows the one in which the word holding the ``/S/`` is at
the pins, ``L`` the ``/S/`` lane and ``K`` the latency compensation, it is as
follows.

``timestamp = T + O[L + 8] - K``

``O[p]`` is ``p x 0.32 ns`` rounded to the nearest 2^-16 ns, as the following
table lists. The arithmetic is exact on 80 bits, modulo 2^80.

===  =======  ===  =======  ===  =======  ===  =======
p    O[p]     p    O[p]     p    O[p]     p    O[p]
===  =======  ===  =======  ===  =======  ===  =======
0    0        4    83886    8    167772   12   251658
1    20972    5    104858   9    188744   13   272630
2    41943    6    125829   10   209715   14   293601
3    62915    7    146801   11   230687   15   314573
===  =======  ===  =======  ===  =======  ===  =======

With ``K`` at 0 and the servo locked, the timestamp therefore equals the
monotonic time at which the first data octet is sampled, to within the servo
error of section 4.8 and the lane rounding. The mPacket is flagged time
unlocked when ``time_locked`` is low in the cycle whose port time is ``T``.

5.6 Errors
----------

The following table lists the flags reported at the end of every mPacket. They
are independent of each other and of the check result.

================  ==============================================================
Flag              Condition
================  ==============================================================
runt              length below 64
giant             more data octets than the maximum length
code error        a control character among header octets 1 to 7 or among the
                  delivered data octets, including ``/E/``, or the mPacket
                  ended with a ``/S/`` or an ``/I/``, or it is a ``/S/``
                  received without data (5.2)
bad SMD           kind bad SMD (5.3)
bad preamble      a preamble octet other than 0x55 (5.3)
fragment break    a continuation that does not resume the open frame (5.4)
================  ==============================================================

A giant is cut at exactly the maximum length, which is then its length. Its
last four delivered octets are its check octets. The receiver discards the
rest of it up to the next ``/T/`` or ``/S/``, and that ``/S/`` starts a new
mPacket. A ``/T/`` or ``/S/`` after the cut does not set the code error flag.
The maximum length takes values from 64 to 16,383, and a programmed value
below 64 acts as 64.

Besides the flags at the end of an mPacket, the receiver marks code errors
where they occur. A START entry carries CODE_ERR when a header octet 1 to 7
holds a control character. A DATA entry carries WCODE when one of its own
delivered data octets holds a control character, and WCODE_OCT gives the
position (0 to 7) of the first such octet in the entry. An ending ``/S/`` or
``/I/`` and octets after a giant's cut are not delivered octets and set neither.

5.7 Line Events
---------------

A word is examined for line events when the receiver is between mPackets at
its first lane and the word holds no ``/S/``. Every other word ends a run. An
examined word is classified as follows, lanes 0 to 3 and lanes 4 to 7 being
its two halves.

* A half is an ordered set when its first lane holds ``/Q/`` and its other
  three lanes hold data octets.
* The word is an error word when it holds a control character other than
  ``/I/``, ``/T/`` or the ``/Q/`` of an ordered set. The event lane is the
  lowest such lane.
* Otherwise, when it holds an ordered set, its kind follows from the first one
  (lane 0 before lane 4). The ordered-set data is lane 1 in bits 7:0, lane 2
  in bits 15:8 and lane 3 in bits 23:16, counted from the ``/Q/``. Data
  0x010000 is a local fault, 0x020000 a remote fault, and any other data is
  another ordered set. The event lane is the lane of the ``/Q/``.
* Otherwise the word is neutral, and it ends a run.

A run starts at an error or ordered-set word whose kind and data differ from
those of the run in progress, if any. The receiver reports one line event at the
start of every run, with its kind, the ordered-set data (zero for an error run)
and the time ``T + O[lane] - K``, where ``T`` is the port time of section 5.5
for the word of the event and ``lane`` is its event lane. Words of the same kind
and data continue the run silently. Delivery words (5.2) are not examined and
end a run. The error line event of discarded starts (5.2) stands apart from
the runs.

A line event is compensated with, and reported under the enable bit of, the
configuration word that its own time selects by the rule of 5.8. The error line
event of discarded starts uses the word in force when it is handed over.

5.8 Port Configuration
----------------------

The following table lists the fields of the port configuration that the
receiver uses.

=======================  ======================================================
Field                    Use
=======================  ======================================================
enable                   when clear, the port reports nothing
preemption               preemption handling (5.3)
maximum length           giant threshold in octets (5.6)
latency compensation     ``K``, unsigned 16.16 ns
code table               16 octets, entry 0 in the lowest octet (5.3)
key                      activation time, ns
=======================  ======================================================

A port whose enable bit is clear reports nothing but still receives, so its
open preemptable frame, its line-event runs and the adoption of new words go on
as described here.

A new configuration word is delivered to the receive domain with a pulse. The
receiver holds it as pending. Every mPacket and line event whose time in ns,
computed with the pending word's own latency compensation, is at or above the
key takes the whole pending word, which is then in force for it and every later
one. A port without traffic takes the word no more than 10 receive cycles after
the first word at its pins whose time, compensated in the same way, is at or
above the key, so an idle port changes its configuration at the key. The whole
mPacket uses the word of its START, and its entries carry that word's tag
(3.3).

Each mPacket is judged against the word pending four cycles after its ``/S/``
word was at the pins. For a word delivered in cycle ``r``, an mPacket whose
``/S/`` word is at the pins in cycle ``r - 3`` or later is judged against it. An
mPacket received without data (5.2) is judged four cycles after its first
delivery word. A new word replaces a pending word, which then never comes into
force. With applies the settling time apart (10.7) that happens only when words
are delivered again after a reset or while a receive clock is cut.

After a reset of the receive domain the port is disabled, with preemption off,
a maximum length of 9,216, no latency compensation and the code table at its
reset values, until the first configuration word arrives. That word is taken
whatever its key, for every mPacket judged against it and without traffic two
cycles after it arrives, because the port time restarts from 0 and is not
related to the core time until the servo acquires it. Later words are taken by
their keys. After a reset of the receive domain alone, the last word delivered
before the reset is delivered again in the second receive cycle after it ends
(``r`` = 1), so an mPacket in the first cycle after the reset is received with
the configuration that was in use. The newest word follows when the
crossing has completed, and is taken by its key. A core reset returns the
receiver to the reset configuration when its receive FIFO closes and drops a
pending word. The crossing then delivers only the newest word, which carries
the register reset values (section 10.4), so the port stays disabled until
software applies its configuration again.

5.9 Resets and Flushes
----------------------

A reset of the receive domain abandons the mPacket in progress, closes the open
preemptable frame and ends any line-event run. An mPacket whose ``/S/`` word is
at the pins in the first cycle after the reset ends is received normally.

While the receive FIFO is closed (during a reset of either domain, section 3.3),
the receiver writes nothing. An mPacket that was not whole when the
FIFO closed delivers nothing more, and the core side closes it as truncated.
An mPacket that started while the FIFO was closed is not delivered at all, and
reception resumes with the next mPacket. The receiver keeps its open
preemptable frame through a flush, and a core reset returns its configuration
to the reset values (5.8).

5.10 Latency
------------

The receiver hands the start of an mPacket to the core side six receive cycles
after its ``/S/`` word is at the pins, and the end of an mPacket, with its
check result and flags, at most six receive cycles after the word that holds
its last octet or its ending character. A line event follows its word by six
receive cycles. An mPacket received without data (5.2) is handed over six
receive cycles after its first delivery word, and its end one cycle later. A
start refused by the same-word rule is therefore handed over seven cycles after
its ``/S/`` word, and the START entries of a chain follow each other by two
cycles. The error line event of discarded starts follows its delivery word by
six receive cycles.

6 Capture Records
=================

6.1 Record format
-----------------

Every mPacket, every line event and every drop marker becomes one record. A
record is a 32-octet header followed by captured data octets, padded with zero
octets to a multiple of 8 octets. Records are placed at 8-octet alignment. The
header is four 64-bit words in little-endian order, so bit 0 of word ``n`` is bit
0 of octet ``8n``. Data octet ``i`` of the mPacket (the first octet after the SMD
or fragment count is octet 0) is record octet ``32 + i``.

The following table gives header word 0, which every record carries.

=======  ========  ==========================================================
Bits     Field     Description
=======  ========  ==========================================================
15:0     LEN       record length in octets, header and padded data
19:16    TYPE      record type (6.2)
21:20    PORT      receive port
25:22    EPOCH     step epoch of the time in word 1, set by the packer
26       LATE      released behind the lane's last time (section 7)
27       UNLOCKED  port time was not locked to the time base at the START
31:28    SOURCE    drop source of a drop marker, LEFT_EXP of a FRAME
                   record (6.3), else 0
45:32    CAPLEN    captured data octets
47:46    LEFT_MAN  LEFT_MAN of a FRAME record (6.3), else 0
63:48    FRAC      fraction of the record time, in 2^-16 ns
=======  ========  ==========================================================

Word 1 holds the nanoseconds of the record time as a 64-bit count. In the ring
it is linear time (section 4). Words 2 and 3 depend on the record type. Word 3
is zero in every record type that gives it no use.

6.2 Record types
----------------

The following table lists the record types and the time each one carries.

=====  ===========  =====================================================
TYPE   Record       Record time
=====  ===========  =====================================================
0      FRAME        time of the mPacket's first data octet
1      LINE         time of the first word of the line-event run
2      DROP         time of the last record that the marker counts
3      STEP         step instant (section 8)
4      TRIGGER      section 8
5      STOPPED      section 8
15     PAD          section 8
=====  ===========  =====================================================

The following table lists the drop sources of a DROP record.

======  ==========  ===================================================
SOURCE  Name        Records counted
======  ==========  ===================================================
0       RECBUF      dropped by the record builder of port PORT (6.6)
1       STAGING     dropped for lack of staging space (section 8)
2       DMA_ERROR   lost to an AXI error response (section 9)
3       STOPPED     arriving after a triggered stop (section 8)
======  ==========  ===================================================

6.3 Frame records
-----------------

A FRAME record is written for every mPacket that the record builder keeps,
whatever its kind and errors. CAPLEN is the smaller of the wire length and the
port's snap length (SNAP_LEN, limited to 16,344), and the record carries the
first CAPLEN data octets, check octets included when they fall within it. LEN is
``32 + 8 * ceil(CAPLEN / 8)``.

A START whose apply the core units no longer hold, after a receive clock cut or
port reset that spans two or more applies, is handled with the newest applied
values and has UNLOCKED set in its record.

The following table gives word 2 of a FRAME record.

=======  ==========  ========================================================
Bits     Field       Description
=======  ==========  ========================================================
13:0     WIRELEN     data octets received, check octets included
15:14    CHECK       check result: 0 bad, 1 FCS good, 2 mCRC good, 3 none
18:16    KIND        0 express, 1 start fragment, 2 continuation, 3 verify,
                     4 respond, 5 bad SMD
20:19    FRAME       frame number of a start or continuation fragment
22:21    FRAG        fragment count of a continuation fragment
23       CODE_ERR    control character or ``/E/`` inside the mPacket
24       GIANT       closed at the port's maximum length
25       RUNT        shorter than the minimum for its kind
26       FRAG_BREAK  fragment count out of sequence
27       BAD_PRE     preamble octet other than 0x55
28       TRUNC       closed early (6.7), CHECK is then 3
29       PT_SEQ      SMD sequence error: a start while a frame was open, a
                     continuation with no open frame, or one of another frame
30       PT_SHORT    non-final or final fragment below its minimum size
31       FRAME_END   the mPacket completes a frame (express, verify, respond
                     or final fragment)
63:32    SEQ         mPacket sequence number of the port
=======  ==========  ========================================================

The sequence number counts START entries on the port from 0 after a core reset,
modulo 2^32. Every mPacket takes one, including those that are dropped,
filtered or truncated, so a gap in SEQ between two frame records of a port is
the number of mPackets not written between them.

The following table gives word 3 of a FRAME record. It holds the results of
the header parser, the gate mirror and the preemption tracker for the
mPacket. For a fragment of a preemptable frame the parser fields describe the
frame as far as it has been received.

=======  ===========  =======================================================
Bits     Field        Description
=======  ===========  =======================================================
15:0     CMP          comparators that matched, bit n for comparator n
27:16    HANDLE       stream handle, valid when HIT is set
28       HIT          the stream key was found in the stream table
31:29    TC           traffic class
47:32    RSEQ         R-TAG sequence number when RTAG is set, else the PTP
                      sequence id when PTP is set, else 0
48       RTAG         the frame carries an R-TAG
50:49    VLANS        VLAN tags, 0 to 2
52:51    L3           0 none, 1 IPv4, 2 IPv6
53       UDP          the frame carries UDP
54       PTP          the frame is a PTP message (event or general)
58:55    PTP_TYPE     PTP message type, valid when PTP is set
59       GATE_FIRST   gate of the frame's class open at the first data octet
60       GATE_LAST    gate of the frame's class open at the last data octet
61       GATE_CLOSED  the frame was received while its gate was closed
62       GUARD        the frame ran into the guard band before a close
63       PT_GATE      the gate of the preempted frame's class closed during
                      the preemption, or a continuation resumed while it was
                      closed
=======  ===========  =======================================================

A truncated record (TRUNC set) carries 0 in bits 31:29 of word 2, in all of
word 3 and in LEFT_EXP and LEFT_MAN, because its mPacket has no end for the
analysis units to report on.

6.3.1 Time left in the window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A FRAME record carries the gate mirror's time left (LEFT in 16.5.1) as a 6-bit
code with a 4-bit exponent LEFT_EXP (word 0, bits 31:28) and a 2-bit mantissa
LEFT_MAN (word 0, bits 47:46). LEFT is measured from the time of the first
data octet, as received and before any replacement (6.9), to the close of the
gate of the class that GATE_FIRST describes. It already takes a pending step
or change into account. The value of a code is:

* ``LEFT_MAN x 8`` ns when LEFT_EXP is 0;
* ``(4 + LEFT_MAN) x 2^(LEFT_EXP + 2)`` ns otherwise.

The code written is the largest one whose value does not exceed LEFT, so the
value is rounded down, by less than a quarter of the value above 32 ns and by
less than 8 ns below it.

The largest code (LEFT_EXP 15, LEFT_MAN 3) has the value 917,504 ns and
saturates. It is written for every LEFT of 917,504 ns or more, for a gate that
never closes (LEFT 0xFFFFFFFF) and while no list is running and no step or
change is pending. A class that is
closed at the first data octet has LEFT 0 and code 0.

6.4 Line-event records
----------------------

A LINE record is 32 octets long and has CAPLEN 0. It is written for every run of
errors or ordered sets that the receiver reports between mPackets, and the
capture filter never removes it. Bits 1:0 of word 2 hold the line-event kind (0
error run, 1 local fault, 2 remote fault, 3 other ordered set), and bits 31:8
hold the ordered-set data that the receiver reports for the run (section 5).
Other bits of words 2 and 3 are 0.

6.5 Drop markers of the record builder
--------------------------------------

A drop marker with SOURCE 0 counts records that the record builder of port PORT
could not write. It is 32 octets long, with CAPLEN 0 and UNLOCKED 0.

The following table gives words 2 and 3 of this marker.

=====  =======  ===========================================================
Word   Bits     Description
=====  =======  ===========================================================
2      31:0     records dropped
2      63:32    octets dropped, the sum of the dropped records' WIRELEN
3      31:0     SEQ of the first dropped mPacket, or for a line event the
                SEQ that the next mPacket takes
3      63:32    nanoseconds from the first dropped record's time to the
                last one's, saturating at 2^32 - 1
=====  =======  ===========================================================

6.6 Record buffer and drops
---------------------------

Each port's records wait for the record lane in a record buffer of 4,096 words
of 8 octets. Records are placed one after the other in the order of their START
entries and wrap from the last word to word 0. A record's space is freed when
the capture packer has copied it to staging, and a record that is not kept after
all (filtered, or dropped at its end) gives its space back at once.

The free space ``F`` counts the words from the next free word up to the start of
the 8-word line that holds the oldest word not yet freed. With ``H`` the
position of the next free word and ``T`` the position of the oldest word not yet
freed, both counted in words since the core reset, ``F = 4096 - (H - T) - (T mod
8)``, or 0 when that is negative. With ``S`` the snap length in effect (at most
16,344), a record of the current snap length needs at most ``N = 4 + ceil(S /
8)`` words.

The builder handles every receive entry ``ISL_ANL_LAT`` (13) core cycles after
it has been taken from the receive FIFO, when every analysis result of an
mPacket that ends with that entry has arrived. The cycles named in this
section and in 6.7 are the cycles in which the builder handles an entry. The
time checks of 6.9 are made when the entry is taken.

The builder keeps or drops each item by the following rules.

* An mPacket is kept at its START entry when no drop marker is pending and
  ``F >= N + 4``. The 4 words are the space kept free for a drop marker.
* A line event is kept when no drop marker is pending, the descriptor queue
  has room and ``F >= 8``.
* A kept mPacket is dropped at its end if the descriptor queue is full then.
  The queue holds four descriptors that wait for their lines to be written or
  for the record lane.
* A dropped record is counted into the pending drop marker, which collects the
  number of records, their WIRELEN, the first SEQ and the first and last
  record times. WIRELEN of an mPacket dropped at its START is added when the
  mPacket ends.

The pending marker is written when ``F >= N + 8`` and the descriptor queue has
room, in a core cycle that either has no mPacket in progress and no entry, or
ends a dropped mPacket (whose WIRELEN the marker then includes). It is not
written earlier than the third core cycle after the last drop. Its time is the
last dropped record's time, so it falls in time order among the port's records.
While a marker is pending, every new mPacket and line event is dropped.

6.7 Truncation, filter and configuration
----------------------------------------

An mPacket is closed as truncated, with TRUNC set and CHECK 3, when its port is
reset while it is in progress, or when 2,305 core cycles pass without an entry
of it (16,384 octets at 8 octets per cycle plus a margin). Its record carries
the octets received until then, so it still appears exactly once. CODE_ERR,
GIANT and RUNT are 0 in a truncated record. Entries of an mPacket that arrive
after it was closed, such as the rest of a cut mPacket when its receive clock
returns (5.2), are discarded, and the next START is handled as usual.

When the port's filter is enabled (FILTER_EN), an mPacket is kept only if it
has at least one error class set in FILTER_MASK or at least one comparator set
in FILTER_CMP that matched (CMP in word 3), and otherwise it is counted as
filtered and its space is reused. A truncated mPacket matches no comparator.
Line events are never filtered. The following table gives the error classes.

=====  ===========  ===============================================
Bit    Class        Condition
=====  ===========  ===============================================
0      CHK_BAD      CHECK is 0
1      CODE_ERR     CODE_ERR set
2      GIANT        GIANT set
3      RUNT         RUNT set
4      FRAG_BREAK   FRAG_BREAK set
5      BAD_PRE      BAD_PRE set
6      TRUNC        TRUNC set
7      BAD_SMD      KIND is 5
=====  ===========  ===============================================

The filter acts after the space decision, so an mPacket dropped for space is
counted as dropped even when the filter would have removed it.

The snap length, FILTER_EN, FILTER_MASK and FILTER_CMP of a port are
applied as section 10 describes. The builder, the port's header parser and its
preemption tracker use for an mPacket the values of the apply whose
configuration word the receiver used for its START (5.8), which the tag of its
entries names. A filter therefore always acts on comparator results computed
with the comparator settings of the same apply. After a core reset the reset
values are in effect until the first apply.

6.8 Builder counters
--------------------

Each port's record builder keeps the counters below, 32 bits wide and wrapping.

==============  ==========================================================
Counter         Counts
==============  ==========================================================
BLD_RECORDS     records handed to the record lane, drop markers included
BLD_DROPS       records dropped by the builder
BLD_DROP_OCT    WIRELEN of the dropped records, summed
BLD_FILTERED    mPackets removed by the filter
BLD_TRUNCATED   mPackets closed as truncated, kept or not
==============  ==========================================================

Every mPacket and line event that reaches the builder is exactly one of the
following: a record handed to the lane, a dropped record, or a filtered
mPacket.

6.9 Replaced record times
-------------------------

The record builder checks the time of every START and line-event entry of its
port. The time is replaced when either of the following holds:

* Its nanoseconds exceed those of ``T`` by more than the lead bound. This
  happens when the port time has not been acquired since a core reset
  (section 3.4).
* It is below ``P``, comparing all 80 bits. This happens when the port time
  restarted after a port reset, or when a raised LATCOMP moves the stamps of
  later mPackets back.

``P`` is the time that the port's previous START or line event took in the
builder after this rule, whether its record was kept or dropped, and 0 after a
core reset. ``T`` is ``core_time`` in the core cycle before the one in which the
builder takes the entry from the receive FIFO. The replacement time is

``R = max(P, T - A - C)``

where ``T - A - C`` counts as 0 when it is negative. ``C`` is the port's
latency compensation as given to the record lane (section 10.7), as it was two
core cycles before the cycle in which the entry is taken. A replaced START sets
UNLOCKED in its record. The replaced time is used for the record, for a drop
marker that counts it and for the port's bound (section 7).

The following table gives the constants of the rule.

==============  =========  ===================================================
Constant        Value      Reason
==============  =========  ===================================================
Lead bound      1,024 ns   larger than any servo error of an acquired port
``A``           32 ns      above the receive latency from the first octet at
                           the pins to the builder's time check, measured at
                           15.7 to 20.5 ns with LATCOMP 0
==============  =========  ===================================================

A model at the pins can bound ``R`` without the FIFO timing. For an mPacket
whose first data octet is at the pins at core monotonic time ``t``, ``T - A -
C`` lies between ``t - C - 21.5 ns`` and ``t - C - 16.6 ns``, with core time
advancing 2.56 ns per cycle. A replaced time is therefore below the time of
every later mPacket of the port, so an mPacket whose stamp is correct is never
replaced because of an earlier replacement, and the first one after the port
time is acquired again carries its own time. ``R`` is also above the bound of
section 7 for an idle port, so a replaced item is never late.

7 Record Ordering
=================

7.1 Order of the ring
---------------------

Records from the four ports enter the ring in order of their key. The key of a
record is its monotonic time (section 4) followed by its port number, so records
never decrease in monotonic time and records with equal times are placed in
ascending port order. Within one step epoch the linear time written in the
record header differs from the monotonic time by a constant, so the ring is also
non-decreasing in linear time between two time-step markers.

A time-step marker has the key of the step instant in monotonic time, placed
ahead of port 0. It therefore follows every record whose monotonic time is below
the step instant and precedes every record at or above it. Exactly one marker is
written for each step.

The order is fixed by the keys alone, with the one exception of late items
(7.5). Two records of one port can have equal times (a drop marker takes the
time of the last record it counts), and they keep the order in which the port
delivered them.

7.2 Release rule
----------------

The record lane keeps one descriptor queue per port, in arrival order. The
descriptors of one port arrive in non-decreasing time. At each decision the lane
takes the item with the lowest key among the queue heads and the pending step,
and releases it once both of the following hold:

1. The delayed core time is at or after the item's time plus ``D_rec``.
2. Every port without a queued descriptor has a bound above the item's key. A
   bound ``B`` is above the key ``(t, p)`` when ``B > t``, or when ``B = t`` and
   the port's number is above ``p``. A step is ahead of every port, so for a
   step ``B >= t`` is enough.

A port's bound is a strict lower bound on the time of every descriptor the port
will still deliver. While the port is receiving an mPacket, or holds a record
not yet handed over, the bound is the first-octet time of that mPacket. When the
port is idle, the bound is the delayed core time minus the port's lag. A
descriptor that is handed over reaches the head of its queue in the next cycle,
unless older descriptors are queued ahead of it.

The delayed core time is ``core_time`` as it was five core cycles before the
cycle in which the item is presented. It is monotonic, because ``core_time``
never steps. The lag of port ``p`` is its latency compensation (unsigned 16.16
ns) plus ``L_pipe`` and ``L_servo``. The latency compensation is the port's
applied LATCOMP, except while an apply settles, when it is the larger of the old
and the new LATCOMP (section 10.7). The bound therefore stays below every
mPacket that the port stamped with the old value.

The following table gives the constants of the release rule.

==============  ============  ================================================
Constant        Value         Reason
==============  ============  ================================================
``D_rec``       192 ns        event lane latency to the packer (section 18)
                              with margin, so trigger and marker notices
                              reach the packer first
``L_pipe``      64 ns         receive pins to the record builder (18 core
                              cycles, 46.08 ns) with margin
``L_servo``     16 ns         port time error against core time, locked or
                              not yet locked
Core delay      5 cycles      delayed core time behind ``core_time``
Queue depth     1,024         descriptors per port, plus two at the head
Rate            1 per 2       items per core cycle, sustained
==============  ============  ================================================

``D_rec`` covers the event lane while LATCOMP stays at or below the limit that
section 18.6 gives, because the compensation moves an event's time back from
its arrival at the pins.

The queue holds as many descriptors as the smallest possible records (32
octets) fill in the 32 KiB record buffer, so it fills no earlier than the
buffer. A record that finds the queue full is dropped and counted in the port's
BLD_DROPS (section 10), like a record that finds the buffer full.

7.3 Wait
--------

The wait of an item is the time from its own time to the first cycle in which
it is presented to the capture packer. An item waits at least ``D_rec``. It waits longer only while
another port is receiving an mPacket that started before it, until that
mPacket's descriptor is handed over, or while an idle port's bound is below it,
which lasts at most that port's lag.

With the packer ready and no backlog in the lane, the wait is at most
``D_rec`` + ``T_max`` + ``L_max`` + 8 core cycles. ``T_max`` is the duration of
one maximum-length mPacket (9,216 octets, 2,949.12 ns from first to last octet)
and ``L_max`` is the largest lag of the four ports. A silent port never holds
the lane for longer than its lag. With LATCOMP at zero its lag (80 ns) is below
``D_rec``, so it adds no wait at all.

The lane also passes the trigger notice at the head of the packer's queue
(8.11). Its key is its event time, behind a STEP item at that time and ahead of
every record at it. The lane passes the notice once every queue head and the
pending step lie at or after that key and every port without a queued
descriptor has a bound at or above the event time. ``D_rec``
does not apply to a notice. With the packer ready and no backlog, the TRIGGER
record of a notice that reached the packer within ``D_rec`` of its event is
formed within ``D_rec`` + ``T_max`` + ``L_max`` + 12 core cycles of the event
time, also while every port is idle.

7.4 Steps
---------

For every step that the time base applies (section 4), the lane inserts one
STEP item whose time is the step instant in monotonic time. The packer writes
the time-step marker when it takes the item. The item is released by the rule
of 7.2 with the key of 7.1. A step scheduled after its own instant has passed
can find its key already below the lane's last key (7.5). Its STEP item is then
released at once as a late item, and the marker follows records at or above the
step instant.

7.5 Late items
--------------

The lane's last key is the key of the last item released that was not late,
or the key of a trigger notice that the lane passed after that item when the
notice's key is the higher. It is zero after reset. An item whose key is below
the last key is late. A late item is released at once, ahead of the checks of
7.2, with its time raised to the time of the last key and the late flag of its
record header (section 6) set. The last key is not changed by a late item, and
the ring stays non-decreasing in time.

A descriptor is late only when its port broke its bound, for example while its
time servo is not yet locked or just after a receive clock cut (3.4). Such a
descriptor that arrives after a notice was passed is raised to at least the
notice's time, so it follows the TRIGGER record. An apply that lowers or raises
LATCOMP makes no descriptor late. The late counter MERGE_LATE (section 10)
counts every late item, records and steps
alike. It is 32 bits wide, wraps, and is cleared by the core reset. In normal
operation it stays at zero.

7.6 Reset
---------

A core reset empties every queue and clears the last key and the late counter.
The records waiting in the lane at that moment are lost together with the
record buffers and the counters, and a STEP item not yet released is dropped.
The lane accepts no descriptor during the reset and accepts one in the first
cycle after it.

8 Host Buffers and Markers
==========================

8.1 Packing
-----------

The capture packer takes records from the record lane in lane order (section 7)
and places them one after the other in host buffers. Every host buffer of the
ring has the same size, ``B`` = BUF_SIZE x 4,096 octets (BUF_SIZE 1 to 256,
section 12). Records start at a multiple of 8 octets from the start of the
buffer and follow each other with no gap. A record is never split and never
crosses the end of a buffer. Records are counted in 8-octet words below, and a
64-octet line is 8 words.

As a record is copied, the packer writes three header fields and leaves the
rest of the record as the builder wrote it:

* EPOCH is the packer's current step epoch (8.5).
* LATE is the late flag of the lane item (section 7).
* Word 1 and FRAC hold the record time converted to linear time, which is the
  item's monotonic time plus the current step offset, both as
  ``{ns[63:0], frac[15:0]}`` and added modulo 2^80.

The record time used is the lane item's time, so a late record carries the
raised time that the lane gave it.

The packer also writes records of its own, which are listed in 8.3. Each record
that the packer writes or copies has a time, and the close of a buffer (8.2)
reports the linear nanoseconds of the first and last of them. PAD records have
no time and are not counted as records anywhere.

The packer reads each record from its record buffer by 64-octet line, one line
per core cycle, and writes staging at 64 octets per core cycle. Records of 104
octets are therefore placed at up to 0.4 per core cycle (130 Gb/s), against the
0.375 per cycle that four ports of 65-octet frames with a 128-octet snap need.

8.2 Buffer close
----------------

A buffer is open from its first record until it is closed. It is closed in the
following cases, checked in this order before each record is placed:

1. Capture stops (8.6) while the buffer is open.
2. The close timer expires. The timer starts when the first record is placed in
   the buffer and expires CLOSE_TIMEOUT core cycles later (section 12).
   CLOSE_TIMEOUT 0 disables the timer. The buffer is closed before the next
   record is placed, and a pending staging drop marker is placed ahead of the
   close when 8.4 allows it. While no record arrives and the close can be made
   (8.4), the close reaches the DMA between CLOSE_TIMEOUT and
   CLOSE_TIMEOUT + 16 core cycles after the record lane handed over the
   buffer's first record.
3. The buffer is full (exactly ``B`` octets used).
4. The next record to be placed, marker or copied record, does not fit in the
   rest of the buffer.

To close a buffer, the packer writes a PAD record from the end of the last
record to the end of its 64-octet line, unless that record already ends on a
line boundary. The buffer then holds ``n`` whole lines, and its close reports
the values in the following table to the DMA, which writes exactly these ``n``
lines to the host buffer and nothing beyond them. The next buffer starts on the
next staging line, so no host buffer is padded to its end.

==========  ===================================================================
Value       Description
==========  ===================================================================
lines       ``n``, the lines used, 1 to ``B`` / 64
octets      64 x ``n``
records     records in the buffer, PAD records excluded
first       linear time of the first record, ns
last        linear time of the last record, ns
flags       bit 0: closed by the timer, bit 1: closed because capture stopped,
            bits 3:2: 0
==========  ===================================================================

An empty buffer is never closed. A close caused by the timer has flag bit 0
set even when the next record would not have fitted either.

8.3 Records written by the packer
---------------------------------

The packer writes PAD records, staging drop markers, stop and DMA error drop
markers, time-step markers, and the TRIGGER and STOPPED records of section
19.6. Word 0 follows 6.1 with PORT 0, LATE 0, UNLOCKED 0 and CAPLEN 0, except
where section 19.6 gives PORT and LATE. Every marker is 32 octets long.

The following table gives the PAD record.

======  =====================================================================
Word    Content
======  =====================================================================
0       LEN = 8 x the number of words to the end of the line (8 to 56), TYPE
        15, every other bit 0
1 to 6  0, as many words as LEN gives
======  =====================================================================

The following table gives the drop marker written by the packer (TYPE 2). Its
time is the last counted record's time, and EPOCH is that record's epoch.

======  =======  ============================================================
Word    Bits     Content
======  =======  ============================================================
0       31:28    SOURCE: 1 staging, 2 DMA error, 3 stopped
0       63:48    FRAC of the last counted record's linear time
1       63:0     linear time of the last counted record, ns
2       31:0     records counted (8.4)
2       63:32    octets counted, the sum of the counted records' LEN (8.4)
3       63:0     linear time of the first counted record, ns
======  =======  ============================================================

The following table gives the time-step marker (TYPE 3). EPOCH is the new
epoch.

======  =======  ============================================================
Word    Bits     Content
======  =======  ============================================================
0       63:48    FRAC of the step instant in linear time of the new epoch
1       63:0     step instant in linear time of the new epoch, ns (the STEP
                 item's monotonic time plus the new offset)
2       63:0     offset change, new offset minus old offset, in signed ns
                 (bits 79:16 of the 80-bit difference)
3       63:0     0
======  =======  ============================================================

8.4 Staging, closes and drops
-----------------------------

Staging holds 4,096 lines. The DMA frees lines as it writes them. With ``U``
the staging lines from the DMA's free pointer up to and including the line that
holds the last word placed, a record of ``L`` words is admitted to staging when

    ``U + ceil(L / 8) + 1 + m <= 4,095``

where ``m`` is 1 while a drop marker is pending and 0 otherwise. The term 1
keeps one line for a drop marker. ``U`` is
taken with the DMA's free pointer as it stood one core cycle before the
decision.

The packer keeps the record count, octets and first time of every buffer that
is closed and whose completion has not been written, so that a DMA error can
count them (8.6). This close table holds 64 buffers. At most one close is on
its way to the DMA, so a close can be made only when the close table has room
and the DMA has taken the previous close. A close that cannot be made is
blocked when the close table holds 64 buffers, or when the previous close was
made more than 512 core cycles before the decision and the DMA has still not
taken it.

A record needs a close when the open buffer must be closed before the record
is placed (8.2). This is the case when capture has stopped, the close timer
has expired or the buffer is full, and when the record does not fit in the
rest of the buffer, counting the 4 words of a pending staging marker that
would be written ahead of it.

A record is dropped whole when any of the following holds at its decision:

* The record is longer than ``B``.
* Staging does not admit it.
* It needs a close and the close is blocked.
* Capture has stopped or the DMA has reported an error (8.6).

A record that needs a close which cannot be made, but is not blocked, waits in
the record lane, at the latest until 513 core cycles after the previous close
was made. A buffer that is due to close is closed at the first
decision at which the close can be made, whether or not a record is waiting.
A record is never dropped for lack of a posted host buffer, because buffers
are posted and written after their data is in staging.

A dropped record has its record buffer space freed in order as if it had been
copied, and is counted into the pending drop marker, which collects the count,
the octets, the time of the first and of the last dropped record and a source.
A dropped record counts as one record of its LEN octets, with one exception. A
drop marker of a record builder (SOURCE 0, section 6.5) counts as the records
and octets that it counts itself (its word 2), so the frames it stands for are
never hidden. Its time is its own record time. Every drop in this section
counts with SOURCE 1 unless capture has stopped or the DMA has reported an
error. A time-step marker is admitted, waits and is dropped like a copied
record of 4 words.

A pending staging marker (SOURCE 1) is placed under the rules of 8.1 and 8.2
at the first decision at which one of the following holds:

* The lane item is a record that staging admits with the marker pending and
  that is placed, not dropped and not waiting. The marker is placed just
  before it.
* No buffer is open, and staging admits the marker as a record of 4 words
  with ``m`` = 0.
* The open buffer is due to close by its timer, the close can be made, the
  marker fits in the rest of the buffer and ``U + 1 <= 4,095``. The marker
  takes the line kept for it and is placed just before the close.

A pending staging marker that does not fit in the rest of the open buffer
closes it (case 4 of 8.2) at the first decision at which the close can be made.
A marker of any source is not placed while the count of a dropped builder
marker is still being read from its record buffer, which ends within 1,500
core cycles of the drop. An open buffer reaches the host only when it is
closed, so a marker waits in it for the next record that is placed or for the
close. While the lane keeps presenting records that are dropped, the marker
keeps counting them, so a run of drops makes one marker.

With CLOSE_TIMEOUT above 0, and while staging admits the marker and closes can
be made, a staging drop marker reaches the DMA in a buffer close at most
CLOSE_TIMEOUT + 1,500 core cycles after the decision that dropped its first
record, which is CLOSE_TIMEOUT x 2.56 ns + 3.84 us at the nominal clock. With
CLOSE_TIMEOUT 0 it is placed by the same rules, but its buffer is closed only
when it is full or the next record does not fit (8.2), so no bound applies.

8.5 Time steps
--------------

A STEP item from the record lane makes the packer take the new epoch and offset
from the time base and acknowledge the step once. Every record after the STEP
item in lane order carries the new epoch and is converted with the new offset.
The time-step marker is placed in lane order, after every record below the step
instant and before every record at or above it.

8.6 Capture stop and DMA errors
-------------------------------

Capture runs while the capture enable (CAPTURE_CTRL bit 0, section 10) is set
and the DMA is running (section 9). When
it stops, the open buffer is closed with flag bit 1, and every record that
arrives is dropped into the pending marker with SOURCE 3. When that close
cannot be made at once (8.4), records that arrive meanwhile are dropped in
the same way, and the close is made as soon as it can be. A pending staging
marker is merged into this marker. When capture runs again, the marker is
written at once as the first record of the next buffer, before any later
record.

A stop that ends before the close could be made (for example while the
packer's operation queue is full) still closes the open buffer with flag bit 1,
and nothing more is placed in that buffer. A marker with SOURCE 2 or 3 is
therefore always the first record of its buffer and never closes one.

An AXI error response (section 9) stops the DMA. The packer then counts every
record of every buffer whose completion has not been written, and every record
of the open buffer, as dropped with SOURCE 2. It stops committing lines, takes
no more records into staging, and drops every arriving record into the same
marker. Once the DMA has freed every committed line and the records placed
before the error have been copied, staging restarts at the first line after
them with no buffer open. Records that keep arriving and are dropped do not
delay the restart. When capture runs again, the marker
is written as the first record of the new buffer. A merged marker carries
SOURCE 2 if any of its records was lost to an error, else 3 if any was dropped
while stopped, else 1.

A drop marker that is lost to the error counts in this marker as the records
and octets of its own word 2, whatever its source, so the records it stood for
are never hidden. This holds for a record builder's marker that was copied to
staging and for a marker that the packer wrote itself. Every other lost record
counts as one record of its LEN. PK_DROPS and PK_DROP_OCTETS add the same
amounts, except for the packer's own markers (SOURCE 1 to 3), which add
nothing there because the records they count were added when they were
dropped. The following table gives an example of one lost buffer, with the
records and octets that each of its records adds.

=======================================  ====  ==============  ===============
Lost record                              LEN   Error marker    PK_DROPS and
                                               adds            PK_DROP_OCTETS
                                                               add
=======================================  ====  ==============  ===============
FRAME record                             104   1, 104          1, 104
builder marker (60 records, 9,000 oct)   32    60, 9,000       60, 9,000
staging marker (40 records, 4,160 oct)   32    40, 4,160       0, 0
TRIGGER record                           32    1, 32           1, 32
=======================================  ====  ==============  ===============

8.7 Modes
---------

The following table gives the capture modes (CAPTURE_CTRL bits 5:4, section
10).

=====  ==================  ==============================================
MODE   Name                Behaviour in this release
=====  ==================  ==============================================
0      continuous ring     as described in this section
1      triggered stop      as continuous until a stop trigger, then the
                           post-trigger count and the stop of 19.6.3
2      filtered            as continuous. The record builders filter the
                           ports whose FILTER_EN is set, in this and every
                           other mode (6.7)
3      reserved            as continuous
=====  ==================  ==============================================

8.8 Counters
------------

The packer keeps the 32-bit wrapping counters in the following table. They are
read at the offsets given in section 10.

=================  ============================================================
Counter            Counts
=================  ============================================================
PK_RECORDS         records placed in staging, copied and markers, PAD excluded,
                   including those later lost to a DMA error
PK_DROPS           records dropped (8.4, 8.6), DMA error losses and lost
                   trigger notices (8.11) included, a dropped or lost builder
                   drop marker counted as the records it counts (8.4, 8.6),
                   a lost marker of the packer not counted again (8.6)
PK_DROP_OCTETS     LEN of the same records, a builder drop marker counted as
                   the octets it counts, 32 for each lost trigger notice
PK_MARKERS         drop, time-step, TRIGGER and STOPPED markers placed
=================  ============================================================

Every record dropped under 8.4 or 8.6 is also counted in a drop marker. A lost
trigger notice is counted in PK_DROPS and PK_DROP_OCTETS only. PK_DROPS
therefore equals the sum of the record counts of the packer's drop markers
(SOURCE 1 to 3) that reach the ring, plus the notices lost.

8.9 Order where events meet
---------------------------

Lane items are handled one at a time in lane order. Before each item, the
packer first closes the open buffer if capture has stopped or the timer has
expired or the buffer is full or a pending staging marker does not fit in it,
placing a pending staging marker ahead of a timer close as 8.4 gives. It then
writes a pending stop or DMA error marker, or a pending staging marker that 8.4
lets it place, then decides on the item. When a due close cannot be made, the item is dropped
if the close is blocked and waits otherwise (8.4). A close, a pad and a marker
take one decision each, so they are placed in that order ahead of the item. A
change of the capture enable, BUF_SIZE or CLOSE_TIMEOUT takes effect at the
next decision, and BUF_SIZE must only be changed while capture is stopped and
no buffer is open.

8.10 Reset
----------

A core reset empties staging and discards every pending marker, count and
buffer close. The packer then starts at epoch 0 and offset 0 with no buffer
open, and its counters read 0. It takes no lane item while in reset, and takes
one in the first core cycle after the reset ends. The receive resets do not
reach the packer.

8.11 Trigger notice queue
-------------------------

The packer holds up to eight trigger notices that wait for their place in lane
order. The notice at the head leaves the queue when its TRIGGER record is
formed. This happens once a lane item at or after its event time has reached
the packer's intake stage, or once the record lane has passed the notice (7.3)
and no lane item is in the intake stage or waiting to enter it. A notice that
no lane item follows, for example while every port is idle, therefore waits no
longer than the bound of 7.3. Eight firings that come faster than the lane
passes them fill the queue.

A notice presented while eight notices wait is lost. It places no TRIGGER
record and starts no triggered stop. The packer counts it as a dropped record
of 32 octets, adding 1 to PK_DROPS and 32 to PK_DROP_OCTETS in the third core
cycle after the notice was presented. A notice presented in the cycle in which
the queue head leaves is lost as well, because the queue is judged full before
the head leaves. When a loss and a record drop or a DMA error count fall in the
same cycle, both are counted.

The notices still waiting are placed as usual. Software can compare the
trigger sequencers' FIRES with the TRIGGER records in the ring and with the
difference named in 8.8.

9 Host Ring, Descriptors and Completions
========================================

9.1 Buffers and descriptors
---------------------------

Records reach host memory in buffers. Every buffer of the ring has the size set
in BUF_SIZE (section 12), a multiple of 4 KiB from 4 KiB to 1 MiB. The capture
packer decides where each buffer ends, and the DMA writes exactly the 64-octet
lines that the packer filled for it, from the start of the buffer. A buffer that
closes early (close timer, capture stop, or a record that does not fit) is
therefore written only up to its last line used, and the rest of the host
buffer is left as it was.

Software posts buffers through an on-chip ring of 256 descriptors. A descriptor
holds the 64-bit host address of one buffer, which must be 4 KiB aligned.
Descriptors are written through the indirect window of section 12 and posted by
advancing the producer index DESC_PROD. The DMA takes descriptors in ring order
and advances the consumer index DESC_CONS by one as it takes each. Both indices
count modulo 512, and the ring index is the value modulo 256, so 256 posted
descriptors can be told from none. The number of posted descriptors not yet
taken is (DESC_PROD - DESC_CONS) mod 512, and it must never exceed 256.

A descriptor is taken when the first data burst of a buffer is issued, so the
buffer's data waits in staging until a descriptor is posted. While data waits,
the packer keeps filling staging and drops records when staging is full. A
descriptor should be written before it is posted. A write to a posted descriptor
that has not been taken yet gives the DMA either the old or the new address.

With OVERWRITE set in CTRL, the DMA ignores DESC_PROD and takes the descriptors
in ring order from DESC_CONS without waiting for software, wrapping from index
255 to index 0. Software must therefore write all 256 entries before it sets
OVERWRITE (entries may repeat an address). OVERWRITE is sampled each time a
descriptor is taken, and it also lets completions overwrite entries that
software has not consumed (9.4).

9.2 Data transfer
-----------------

Every write of the DMA is an INCR burst of 64-octet beats (``awsize`` 6) with
``awcache`` 4'b0011, ``awprot`` 0 and ``awlock`` 0. Data bursts use ``awid`` 0
and completion bursts ``awid`` 1.

Line ``k`` of a buffer (counting from 0) is written at the descriptor address
plus 64 x ``k``, with every strobe bit set (for beats after an error response,
see 9.6). A data burst covers one 4 KiB page of
the buffer, lines 64 x ``j`` to 64 x ``j`` + 63, so it never crosses a 4 KiB
boundary. The last burst of a buffer is shorter when the buffer ends inside a
page. A burst is issued when its whole page is committed in staging, or, for
the last page, when the buffer's close is known and its last line is committed.
At most 16 data bursts are outstanding (address issued, response not yet
received). Because every data burst uses one ID, their responses return in
order. While a descriptor is posted, the write address channel is free and no
other burst waits to be issued, the address of a buffer's last burst is
presented at most 5 core cycles after the buffer's close reaches the DMA.

W beats follow the order of the write addresses. The DMA may present a burst's
W beats before the slave accepts its address, and it presents one beat in every
cycle in which the slave asserts ``wready`` while data is at hand.

9.3 Completions
---------------

When every data burst of a buffer has received an OKAY or EXOKAY response, the
buffer is complete, and a 32-octet completion entry is written for it to the
completion ring in host memory. The ring starts at CMPL_BASE (64-octet aligned)
and holds CMPL_SIZE entries, a power of two from 2 to 32,768. Entry ``i`` is at
CMPL_BASE + 32 x ``i``.

The following table gives the layout of one entry. Offsets are in octets, and
multi-octet fields are little endian.

======  =====  ========  ==========================================================
Offset  Bits   Field     Description
======  =====  ========  ==========================================================
0       20:0   OCTETS    octets used in the buffer, from the packer's close
4       31:0   RECORDS   records in the buffer, from the packer's close
8       63:0   FIRST     linear time of the first record, ns
16      63:0   LAST      linear time of the last record, ns
24      7:0    DESC      ring index of the buffer's descriptor
24      8      ERROR     the buffer was stopped by an error response (9.6)
24      9      TIMER     the buffer was closed by the close timer (section 8.2)
24      12:10  CLOSE     close flags 3 to 1 of section 8.2 (bit 10: capture stopped)
24      31     PHASE     1 on the first pass of the ring, toggling on each pass
28      31:0   --        0
======  =====  ========  ==========================================================

Bits not listed are written as 0. TIMER and CLOSE copy the four close flags of
the buffer as section 8.2 gives them.

Completion entries are written in the order in which the buffers were taken,
which is descriptor order. One completion burst carries every complete buffer
whose entry was not yet written, up to 16 entries, and it is split where the
ring wraps and at a 4 KiB boundary. A beat that holds only one entry of the
burst has the strobes of the other half low. At most four completion bursts are
outstanding.

9.4 Completion ring indices
---------------------------

CMPL_PROD and CMPL_CONS count entries modulo 2 x CMPL_SIZE, and the entry index
is the count modulo CMPL_SIZE. The entry written at count ``c`` has PHASE = 1
when ``c`` < CMPL_SIZE and PHASE = 0 otherwise. Software clears the ring memory
to zero before it starts the DMA, and then expects PHASE = 1 for the first pass.

CMPL_PROD advances by the number of entries of a completion burst when the
burst's OKAY response is received. Software advances CMPL_CONS as it consumes
entries. Without OVERWRITE, the DMA writes no entry at a count ``c`` for which
``c`` - CMPL_CONS (mod 2 x CMPL_SIZE) is CMPL_SIZE or more, so complete buffers
wait until software consumes entries. With OVERWRITE set, CMPL_CONS is ignored
and the ring is overwritten in order.

A buffer holds one of 32 places in the DMA from its close or its first burst,
whichever comes first, until its entry has been sent. While all 32 are in use,
no further close is taken, so new data waits in staging.

9.5 Ordering guarantees
-----------------------

Data responses and completion responses may interleave in any order. Software
can rely on the following:

- A completion burst is issued only after the responses of every data burst of
  every buffer it carries have been received, so a buffer's data is in host
  memory when its entry is visible.
- Entries are written in ring order, and each entry lies in one beat, so an
  entry whose PHASE matches the pass is complete.
- Every entry below CMPL_PROD has been acknowledged by the slave. An entry
  beyond CMPL_PROD may already be visible by its PHASE.
- ``dma_buf_done`` and the completion count of the moderation (12.6) follow the
  completion burst's response, never its issue.
- Data of a later buffer may reach host memory before the entry of an earlier
  buffer is written.

9.6 Errors
----------

A data burst whose response is SLVERR or DECERR stops the DMA. In the cycle
after the response, STATUS.ERROR and IRQ_STATUS.ERROR are set, STATUS.ERROR_RESP
holds the response code, and ``dma_running`` is low. The cycle in which the
response is taken is called the error cycle below. No further data burst is issued. The W beats
still owed for bursts already issued are sent. A data beat first presented
after the error cycle carries ``wstrb`` 0, while a beat already presented keeps
its payload until it is accepted. Every outstanding response is awaited.

The buffer of the failed burst is called the failed buffer. Buffers before it
are complete and get their normal entries. The failed buffer gets one entry with
ERROR set, DESC as usual, OCTETS = 4,096 x the number of its data bursts that
preceded the failed burst (whole pages, all acknowledged with OKAY), and every
other field 0. This holds whether or not the failed buffer's close had been
taken. Buffers after the failed buffer get no
entry. A buffer with ERROR set counts as not done. The packer counts every
record of it, and of every later buffer, as dropped, and the drop marker that
follows the restart covers them. Software must therefore take no record from a
buffer whose entry has ERROR set, and OCTETS only shows how much of it reached
host memory.

A completion burst whose response is an error also stops the DMA, with
STATUS.ERROR_CMPL set. No further completion burst is issued, CMPL_PROD stops,
and the responses of bursts still outstanding are awaited and ignored. Entries
at and after CMPL_PROD are not valid even where their PHASE matches, so
software must clear the ring memory and issue CLEAR before it restarts.

Once every response has been received, every owed W beat sent, every entry up
to the failed buffer written (or completions stopped by a completion error) and
every ``dma_buf_done`` pulse given, the DMA pulses ``dma_error`` once.
STATUS.HALTED is set in the next cycle. DESC_CONS is then set back to
the descriptor after the last buffer whose entry was acknowledged, so every
descriptor below DESC_CONS has exactly one acknowledged entry. While HALTED is set, the
DMA frees every committed staging line without writing it and takes and
discards every buffer close. A later error response
leaves ERROR_RESP and ERROR_CMPL as they are. A data burst that fails after the
first error changes nothing, and a completion burst that fails then is not
acknowledged and stops further completion bursts.

RESTART (CTRL bit 8) is obeyed only while HALTED is set. It clears ERROR,
ERROR_CMPL and HALTED, and ``dma_running`` rises again in the next cycle if RUN
is set. The next buffer takes the descriptor at DESC_CONS.

9.7 Stopping
------------

Clearing RUN lowers ``dma_running`` in the next cycle, and the packer closes its
open buffer (section 8.2). The DMA keeps writing every committed line and every
buffer close it receives, as long as descriptors are posted, so no committed
record is lost. STATUS.IDLE is set when staging holds no committed line, no
buffer is in progress, no burst or entry is outstanding and no ``dma_buf_done``
pulse is owed. A buffer is in progress from its first burst, or from its close
when that comes first, until its completion is written. While RUN is set,
records of an open buffer that do not yet fill a 64-octet line are not
committed, so IDLE can be 1 while they wait.

While RUN is 0, IDLE also waits for the packer. The packer drives ``buf_open``
high from the cycle after it places the first record of a buffer until the
cycle after the DMA takes that buffer's close, and IDLE is 0 while RUN is 0 and
``buf_open`` is 1. When RUN is cleared while a buffer is open, or while the
packer places a record in the cycle in which the write of CTRL is taken, IDLE
is therefore 0 from the next cycle until the completion of that buffer has been
written. RUN 0 with IDLE 1 means that nothing more will be written to host
memory. After a DMA error the open buffer is lost (8.6), so ``buf_open`` falls
in the cycle after the ``dma_error`` pulse, or, while a close is owed, in the
cycle after that close is taken or staging restarts, whichever comes first.

9.8 Reset
---------

A core reset clears every register of section 12 to its reset value and
abandons every burst in flight. The AXI interconnect shares the core reset.
From the first clock edge with reset asserted until reset ends,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, the staging read request
and the register acknowledge are low, and no buffer close is taken. The
descriptor ring memory is not cleared, and its entries must be written again. A
register access or a buffer close presented in the first cycle after reset ends
is served.

9.9 Throughput
--------------

The DMA presents one W beat in every cycle in which ``wready`` is high while
staging data is at hand, and it issues the next data burst without waiting for
earlier responses, up to the limit of 16. Completion bursts take a few W beats
between data bursts.

The following table gives the figures measured by the unit testbench on seeds
1 to 3, with 4 KiB buffers filled to the end, a slave that accepts 80% of
address and data beats, and every write response returned 2 us after the
burst's last beat.

================================================  ====================
Measurement                                       Result
================================================  ====================
data written, staging offering a line per cycle   157.6 to 158.8 Gb/s
buffers completed                                 4.80 to 4.83 M/s
data bursts outstanding, highest                  16
staging-full cycles at 114 Gb/s offered           0
================================================  ====================

10 Registers
============

10.1 Address map
----------------

Software reaches every register through the AXI4-Lite slave, which decodes a
1 MiB space with 32-bit registers on 4-octet boundaries. Address bits [1:0] are
ignored, and ``awprot`` and ``arprot`` are not used.

The space is divided into the following windows.

=================  =====================  ===============================================
Range              Window                 Served by
=================  =====================  ===============================================
0x00000-0x00FFF    global and port        register block (this section)
0x01000-0x01FFF    time base              time base (section 11)
0x02000-0x02FFF    DMA                    DMA (section 12)
0x03000-0x03FFF    header parser          parser of port p at 0x03000 + 0x400 x p
0x04000-0x04FFF    stream table           stream identification
0x05000-0x05FFF    preemption tracker     tracker of port p at 0x05000 + 0x400 x p
0x06000-0x06FFF    events and triggers    event lane (0x06000-0x060FF) and trigger
                                          sequencers (0x06100-0x06FFF)
0x07000-0x07FFF    FRER analyzer          FRER (section 20)
0x08000-0x08FFF    statistics             statistics (section 21)
0x09000-0x09FFF    latency correlator     correlator (section 22)
0x0A000-0x0FFFF    reserved               nobody, every access is refused
0x10000-0x13FFF    gate mirror            gate mirror of port p at 0x10000 + 0x1000 x p
0x14000-0xFFFFF    reserved               nobody, every access is refused
=================  =====================  ===============================================

Offsets in this section are relative to the start of the space.

10.2 Access rules
-----------------

The following table gives the response and the effect of every kind of access.

=====================================  ========  ==========  ======================================
Access                                 Response  Read data   Effect
=====================================  ========  ==========  ======================================
register in 0x00000-0x00FFF            OKAY      register    as the register's type gives
RO register written                    OKAY      n/a         none
word in 0x00000-0x00FFF with no        SLVERR    0           none
register
read in a unit window                  OKAY      from unit   forwarded to the unit
write in a unit window,                OKAY      n/a         forwarded to the unit
``wstrb`` = 4'b1111
write in a unit window,                SLVERR    n/a         none, the write is not forwarded
any other ``wstrb``
any access in a reserved range         SLVERR    0           none
=====================================  ========  ==========  ======================================

The register types are as follows. RW registers are written byte by byte, and a
byte lane whose ``wstrb`` bit is low keeps its value. A W1C bit is cleared by
writing 1 to it with its byte lane enabled, and a write of 0 leaves it alone. A
WO register takes the write and reads as 0. Bits outside the fields listed below
read as 0 and ignore writes. No read has a side effect.

10.3 Transfers and ordering
---------------------------

The slave holds at most one write and one read. It accepts a write address and
write data in either order or in the same cycle, and raises ``awready`` and
``wready`` again only after the write's response has been taken. It raises
``arready`` again only after the read data has been taken. ``bready`` and
``rready`` can be held low for any time without a deadlock.

A write is complete in the cycle in which the later of its address and data
handshakes takes place, and a read is complete in the cycle of its address
handshake. Complete accesses are executed one at a time in the order in which
they became complete. When a read and a write become complete in the same cycle,
the write is executed first, so a read of the same address returns the written
value. An access to the time base or DMA window occupies the slave until the
unit acknowledges it, and an access that becomes complete meanwhile waits.

With the slave idle, an access in the global window is executed in the cycle after
it becomes complete, and ``bvalid`` or ``rvalid`` rises in the cycle after
that. A write takes effect at the end of its execution cycle. A read of a
register that follows a status input (STATUS, IRQ_STATUS and the counters)
returns the input's value in the execution cycle. The time base and DMA
receive the full byte address of the access, with bits [1:0] zero.

10.4 Reset
----------

While the register block is in reset, ``awready``, ``wready``, ``arready``,
``bvalid`` and ``rvalid`` are low, and the internal bus requests to the time base
and DMA are dropped. An access whose response had not been taken when reset was
asserted is lost, and the master must be reset with the block. An access
presented in the first cycle after reset ends is accepted in that cycle.

Every register takes its reset value, and the reset values of the port
registers count as applied. Within two cycles after reset ends, the block issues
one configuration apply with key 0 to the ports and core units, which therefore
start from the reset values. This apply sets no bit of APPLY_STATUS or
IRQ_STATUS and starts no settling.

10.5 Global registers
---------------------

The following table lists the global registers.

=======  ===============  ====  ============  =============================================
Offset   Name             Type  Reset         Description
=======  ===============  ====  ============  =============================================
0x000    ID               RO    0x49534C54    block identifier, "ISLT"
0x004    VERSION          RO    0x00010000    [31:16] major, [15:0] minor
0x008    STATUS           RO    see text      port state, live
0x00C    FIFO_OVERFLOW    W1C   0x00000000    [3:0] receive FIFO overflow, one bit a port
0x010    CAPTURE_CTRL     RW    0x00000000    capture enable and mode
0x014    CLOSE_TIMEOUT    RW    0x0005F5E1    buffer close timeout in core cycles
0x018    ROLE_STATUS      RO    0x00000000    tap pair state, from the applied port roles
0x020    IRQ_STATUS       see   0x00000000    interrupt sources
0x024    IRQ_ENABLE       RW    0x00000000    [3:0] enable, one bit a source of IRQ_STATUS
0x040    APPLY_CMD        WO    0x00000000    apply command
0x044    APPLY_STATUS     see   0x00000000    apply state
0x048    APPLY_NS         RW    0x00000000    activation time, nanoseconds [31:0]
0x04C    APPLY_SEC_LO     RW    0x00000000    activation time, seconds [31:0]
0x050    APPLY_SEC_HI     RW    0x00000000    [15:0] activation time, seconds [47:32]
0x058    APPLY_KEY_LO     RO    0x00000000    key of the last activation, ns [31:0]
0x05C    APPLY_KEY_HI     RO    0x00000000    key of the last activation, ns [63:32]
=======  ===============  ====  ============  =============================================

The STATUS register holds ``port_up`` in bits [3:0] and ``port_locked`` in bits
[7:4], bit ``p`` or ``4+p`` for port ``p``. A FIFO_OVERFLOW bit is set by the
first overflow of the port's receive FIFO after that port's reset, a few core
cycles after it. Later overflows before the next port reset do not set it again.
When a set and a W1C clear of one bit meet in a cycle, the bit stays set. The
rates of the receive interface never fill the FIFO, so the bit flags a fault.

CAPTURE_CTRL has the capture enable in bit 0 and the capture mode in bits [5:4]
(0 continuous ring, 1 triggered stop, 2 filtered, 3 reserved and passed on as
written). CAPTURE_CTRL and CLOSE_TIMEOUT are not shadowed. They drive
``cfg_capture_en``, ``cfg_mode`` and ``cfg_close_timeout`` from the cycle after
the write. The reset value of CLOSE_TIMEOUT is 390,625 cycles (1 ms).

ROLE_STATUS follows the applied port roles (10.6). Bit ``n`` (n = 0, 1) is set
when tap pair ``n`` is valid, which means that exactly one port is its ingress
and exactly one port is its egress. Bit ``2 + n`` is set when more than one port
claims the ingress or the egress of pair ``n``. A pair that is not valid is not
used, and its ports are treated as independent. A role of 3 counts as
independent.

10.6 Port registers
-------------------

Each port has one group of shadow registers at 0x100 + 0x40 x p (p = 0 to 3).
The same group at 0x900 + 0x40 x p is the applied view, which is RO and shows the
values in use. Writes go to the shadow copies only, and an apply (10.7) copies
every shadow register of every port into the applied copies at once.

The following table lists the registers of one port group.

=======  ============  ====  ============  ===============================================
Offset   Name          Type  Reset         Description
=======  ============  ====  ============  ===============================================
+0x00    PORT_CTRL     RW    0x00000000    [0] enable, [1] preemption handling,
                                           [2] capture filter enable, [5:4] role,
                                           [6] tap pair
+0x04    MAX_LEN       RW    0x00002400    [13:0] maximum mPacket length in octets
+0x08    LATCOMP       RW    0x00000000    latency compensation, unsigned 16.16 ns
+0x0C    SNAP_LEN      RW    0x00000080    [13:0] snap length in data octets
+0x10    FILTER_MASK   RW    0x00000000    [7:0] error-class mask
+0x14    FILTER_CMP    RW    0x00000000    [15:0] comparator mask of the filter
+0x20    CODE_0        RW    0x7F4CE6D5    code table entries 0 to 3
+0x24    CODE_1        RW    0x9E5261B3    code table entries 4 to 7
+0x28    CODE_2        RW    0xE619072A    code table entries 8 to 11
+0x2C    CODE_3        RW    0x00B37F4C    code table entries 12 to 15
=======  ============  ====  ============  ===============================================

Entry ``4k+i`` of the code table is held in bits [8i+7:8i] of CODE_k. The
entries are SMD-E (0), SMD-S0 to SMD-S3 (1 to 4), SMD-C0 to SMD-C3 (5 to 8), SMD-V
(9), SMD-R (10) and fragment counts 0 to 3 (11 to 14). Entry 15 is not used.

The following table gives the bits of FILTER_MASK, one error class each.

===  ==========================================
Bit  Error class
===  ==========================================
0    check octets bad (FCS or mCRC)
1    code error
2    giant
3    runt
4    fragment-count break
5    bad preamble
6    truncated
7    bad SMD
===  ==========================================

The role field of PORT_CTRL is 0 for an independent port, 1 for the ingress and
2 for the egress of the tap pair given by bit 6. FILTER_CMP selects comparators
of the port's header parser. With the filter enabled, an mPacket is kept when it
has an error class set in FILTER_MASK or a comparator set in FILTER_CMP that
matched (section 6.7).

10.7 Apply
----------

An apply is started by writing APPLY_CMD with bit 0 (GO) set. Bit 1 (AT_TIME)
selects activation at the PTP time in APPLY_SEC_HI, APPLY_SEC_LO and APPLY_NS
when set, and activation at once when clear. A write with GO clear does nothing.

When the command is accepted, the block passes the request to the time base
with the activation time read from the APPLY registers at that moment, and sets
PENDING. When the time base reports the activation, the block copies every
shadow register into its applied copy, stores the activation key (monotonic ns)
in APPLY_KEY, clears PENDING, sets IRQ_STATUS bit 3 and starts settling. In the
next cycle it pulses ``cfg_apply`` and ``pcfg_apply`` with the key, and the
outputs and the applied view show the new values from that cycle on. An
activation reported while no apply is pending is ignored.

Settling lasts until the core monotonic time reaches the later of the key and
the activation time, plus 262,144 ns. The margin exceeds the largest latency
compensation (65,536 ns), the pipeline delay and the lag of the event lane
(section 18.4.2), so no item of the apply before the previous one is still in
flight when new values arrive. Every core unit holds the values of the current
and the previous apply. BUSY clears no more than four cycles after the core time reaches that
point. A GO command executed while BUSY is set is refused. It sets REFUSED and
changes nothing else.

The LATCOMP value that the block gives the record lane (``cfg_latcomp``, used
for the port's lag in section 7) follows the applied view except while an apply
settles. From the cycle after the activation until the cycle in which BUSY
clears, it is, for each port, the larger of the LATCOMP applied before the
activation and the one applied by it. The receivers stamp every mPacket that
starts before the key with the old value, so a lowered LATCOMP reaches the lag
only once settling has ended, while a raised one reaches it at the activation.

The following table lists the bits of APPLY_STATUS.

===  ========  ====  ====================================================
Bit  Name      Type  Description
===  ========  ====  ====================================================
0    BUSY      RO    PENDING, or settling after the last activation
1    PENDING   RO    request sent, activation not yet reported
2    REFUSED   W1C   a GO command was refused because BUSY was set
===  ========  ====  ====================================================

Shadow registers written while PENDING is set are taken by the pending apply if
the write executes before the activation cycle. Software should not write them
until PENDING has cleared, because the outcome then depends on timing. A shadow
write executed in the activation cycle itself is not taken.

10.8 Counters
-------------

The counters are RO and show the live 32-bit values of the units that keep
them. The following table gives their offsets.

=====================  ==================  ========================================
Offset                 Name                Source
=====================  ==================  ========================================
0x400 + 0x20p + 0x00   BLD_RECORDS(p)      record builder of port p, records
0x400 + 0x20p + 0x04   BLD_DROPS(p)        records dropped
0x400 + 0x20p + 0x08   BLD_DROP_OCTETS(p)  octets dropped
0x400 + 0x20p + 0x0C   BLD_FILTERED(p)     mPackets filtered
0x400 + 0x20p + 0x10   BLD_TRUNCATED(p)    records closed as truncated
0x480                  MERGE_LATE          late items in the record lane
0x4C0                  PK_RECORDS          capture packer, records written
0x4C4                  PK_DROPS            records dropped, lost trigger notices
                                           included
0x4C8                  PK_DROP_OCTETS      octets dropped, 32 per lost notice
0x4CC                  PK_MARKERS          marker records written
=====================  ==================  ========================================

11 Time Base Registers
======================

11.1 Register map
-----------------

The time base registers occupy 0x01000-0x01FFF. Every register is 32 bits wide
and reaches the time base only as a full-word write (section 10.2). Addresses in
the window that hold no register read as 0 and ignore writes. An access is
acknowledged in the cycle after it reaches the time base, including an access in
the first cycle after reset, except a read of TIME_NS or PPS_IN_NS, which
converts a time to PTP form and is acknowledged within 80 cycles.

The following table lists the registers. Offsets are from the start of the
register space. Times in PTP form are split into nanoseconds (0 to 999,999,999),
seconds [31:0] and seconds [47:32]. A written nanosecond value of 10^9 or more
is added to the seconds as it is.

=======  ==============  ====  ==========  ==============================================
Offset   Name            Type  Reset       Description
=======  ==============  ====  ==========  ==============================================
0x01000  CTRL            RW    0x00000000  enables (11.2)
0x01004  STATUS          see   0x00000000  state, epoch and port lock (11.2)
0x01008  COMMAND         WO    0x00000000  set, step and slew commands (11.2)
0x01010  TIME_NS         RO    0x00000000  a read latches the time, returns nanoseconds
0x01014  TIME_SEC_LO     RO    0x00000000  latched seconds [31:0]
0x01018  TIME_SEC_HI     RO    0x00000000  [15:0] latched seconds [47:32]
0x0101C  TIME_FRAC       RO    0x00000000  [15:0] latched fraction, 2^-16 ns
0x01020  TIME_MONO_LO    RO    0x00000000  latched monotonic time, ns [31:0]
0x01024  TIME_MONO_HI    RO    0x00000000  latched monotonic time, ns [63:32]
0x01028  TIME_EPOCH      RO    0x00000000  [3:0] latched epoch
0x01030  SET_NS          RW    0x00000000  [29:0] time to set, nanoseconds
0x01034  SET_SEC_LO      RW    0x00000000  time to set, seconds [31:0]
0x01038  SET_SEC_HI      RW    0x00000000  [15:0] time to set, seconds [47:32]
0x01040  INC_FRAC        RW    0x8F5C28F6  increment fraction, 2^-32 ns
0x01044  INC_NS          RW    0x00000002  [7:0] increment nanoseconds, a write loads
                                           the increment (11.4)
0x01050  STEP_NS         RW    0x00000000  [29:0] step time, nanoseconds
0x01054  STEP_SEC_LO     RW    0x00000000  step time, seconds [31:0]
0x01058  STEP_SEC_HI     RW    0x00000000  [15:0] step time, seconds [47:32]
0x0105C  STEP_OFFSET_LO  RW    0x00000000  step offset, signed ns [31:0]
0x01060  STEP_OFFSET_HI  RW    0x00000000  step offset, signed ns [63:32]
0x01070  SLEW_DELTA      RW    0x00000000  slew delta, signed, 2^-32 ns per cycle
0x01074  SLEW_CYCLES     RW    0x00000000  slew length in core cycles
0x01078  SLEW_REMAIN     RO    0x00000000  core cycles of the slew still to run
0x01080  PPS_OFFSET      RW    0x00000000  [29:0] 1PPS output phase, ns after the second
0x01084  PPS_WIDTH       RW    0x05F5E100  [29:0] 1PPS output pulse width, ns
0x01090  PPS_IN_NS       RO    0x00000000  a read converts the last 1PPS capture,
                                           returns nanoseconds
0x01094  PPS_IN_SEC_LO   RO    0x00000000  converted capture, seconds [31:0]
0x01098  PPS_IN_SEC_HI   RO    0x00000000  [15:0] converted capture, seconds [47:32]
0x0109C  PPS_IN_COUNT    RO    0x00000000  [15:0] number of 1PPS captures, wraps
0x010A0  OFFSET_LO       RO    0x00000000  linear minus monotonic time, signed ns [31:0]
0x010A4  OFFSET_HI       RO    0x00000000  linear minus monotonic time, signed ns [63:32]
0x01100  SRV_STATUS(p)   RO    0x00000000  servo state of port p (11.6), at 0x01100 + 0x10p
0x01104  SRV_PHASE(p)    RO    0x00000000  phase error at the last beat flip, signed,
                                           2^-16 ns
0x01108  SRV_RATE(p)     RO    0x00000000  rate trim, signed, 2^-32 ns per receive cycle
0x0110C  SRV_ERROR(p)    RO    0x00000000  last sampled error, signed, 2^-16 ns,
                                           saturated
=======  ==============  ====  ==========  ==============================================

11.2 Control, status and commands
---------------------------------

The following table lists the bits of CTRL.

===  =============  ===========================================================
Bit  Name           Description
===  =============  ===========================================================
0    PPS_OUT_EN     ``pps_out`` generation enabled, ``pps_out`` low when clear
1    PPS_IN_EN      rising edges of ``pps_in`` are captured
2    PPS_IN_IRQ_EN  a capture sets STATUS.PPS_IN, which is the TIME source
                    of IRQ_STATUS (13.1)
===  =============  ===========================================================

The following table lists the bits of STATUS.

=====  ===========  ====  ======================================================
Bit    Name         Type  Description
=====  ===========  ====  ======================================================
0      STEP_BUSY    RO    a set or step is being converted, or is pending until
                          the capture path acknowledges it
1      REFUSED      W1C   a SET or STEP command was refused: STEP_BUSY was set,
                          or the step lay within the step lead (11.3)
2      PPS_IN       W1C   a 1PPS capture took place with PPS_IN_IRQ_EN set, and
                          the TIME bit of IRQ_STATUS is set while this bit is
                          set
3      SLEW_ACTIVE  RO    SLEW_REMAIN is not 0
4      PPS_SYNC     RO    the 1PPS output is finding its next second (11.5)
11:8   EPOCH        RO    current step epoch
19:16  LOCKED       RO    ``port_locked``, bit 16 + p for port p
=====  ===========  ====  ======================================================

When a capture and a W1C clear of PPS_IN meet in one cycle, the bit stays set.
The same holds for REFUSED and a refused command.

The following table lists the bits of COMMAND. A write with several bits set
carries out SET alone if bit 0 is set, and otherwise every bit that is set.

===  ==========  ==============================================================
Bit  Name        Description
===  ==========  ==============================================================
0    SET         set the time to SET_SEC and SET_NS (11.3)
1    STEP        schedule a step at STEP_SEC and STEP_NS by STEP_OFFSET (11.3)
2    SLEW        start a slew of SLEW_DELTA for SLEW_CYCLES cycles (11.4)
3    SLEW_STOP   end the slew in progress
===  ==========  ==============================================================

11.3 Set and step
-----------------

A STEP command takes the step time and offset from the STEP registers as they
are in the cycle of the write, converts the step time to monotonic time and sets
STEP_BUSY. The step takes effect in the first core cycle whose monotonic time is
at or after the step's monotonic time. A step whose monotonic time lies less than 1,024 ns (the step lead) after the
end of its conversion is refused. It sets REFUSED, and nothing is handed over.
The lead gives the gate mirrors time to compute their list phase for the step
instant (section 16). From that cycle on, the linear and PTP time are the monotonic
time plus the new offset, and EPOCH holds the new epoch. STEP_BUSY clears when
the capture path acknowledges the step, which is after it took effect.

A SET command is a step with the step instant chosen by the time base. It takes
the SET registers as they are in the cycle of the write. The instant is the
monotonic time (whole ns) of the cycle in which the conversion ends plus
1,024 ns,
and the conversion ends at most 24 cycles after the command. The new offset is
the written time minus that instant, so the written time is the linear time of
the instant, and a time read afterwards is the written time plus the time
elapsed since then.

A SET or STEP command written while STEP_BUSY is set is refused. It sets
REFUSED and changes nothing else.

11.4 Increment and slew
-----------------------

A write to INC_NS loads the increment {INC_NS, INC_FRAC}. INC_FRAC alone changes
nothing until INC_NS is written. An increment of 0 stops the time.

A SLEW command loads SLEW_REMAIN from SLEW_CYCLES. While SLEW_REMAIN is not 0,
the time advances by the increment plus SLEW_DELTA, and SLEW_REMAIN counts down
by one each cycle. A sum below 0 is taken as 0, so time never runs backwards. A
SLEW command during a slew restarts it with the new values, and SLEW_STOP sets
SLEW_REMAIN to 0. The exact cycles are given in section 4.5.

11.5 1PPS
---------

``pps_out`` rises in the first core cycle whose PTP time is at or after a whole
second plus PPS_OFFSET (the pulse instant). It falls in the first cycle whose
monotonic time is at or after the monotonic time of the pulse instant plus
PPS_WIDTH. PPS_WIDTH must be from 16 to 999,999,999. While PPS_OUT_EN is clear,
``pps_out`` is low.

The generator searches for the next pulse instant when PPS_OUT_EN is set, when
PPS_OFFSET is written, and when a step or set takes effect. The search starts
from the current time, or from the step's new time at its instant, and finds
the first pulse instant at or after it. It takes at most 80 cycles and shows as
STATUS.PPS_SYNC, and a pulse instant that falls within the search is pulsed at
its end. A forward step therefore produces no pulse for an instant that it jumps
over, and a backward step pulses an instant again when the time reaches it
again. A pulse in progress always completes.

A read of PPS_IN_NS converts the time of the last capture to PTP form and
latches PPS_IN_SEC_LO and PPS_IN_SEC_HI. The capture itself is described in
section 4.6.

11.6 Servo status
-----------------

The following table lists the bits of SRV_STATUS(p).

=====  ==========  ==============================================================
Bit    Name        Description
=====  ==========  ==============================================================
0      LOCKED      ``port_locked``: the servo has measured two beat flips, or has
                   run for 4,096 samples after acquisition without them
1      ACQUIRED    the port time has been set from the core time
2      RATE_VALID  the rate trim has been measured
15:8   FLIPS       beat flips seen since acquisition, saturating at 255
=====  ==========  ==============================================================

SRV_PHASE holds the phase error measured at the last beat flip before its
correction. SRV_RATE holds the port increment minus the core increment. The
servo and these values are described in section 4.7.

12 DMA Registers
================

12.1 Register map
-----------------

The DMA registers occupy 0x02000-0x02FFF. Every register is 32 bits wide and
reaches the DMA only as a full-word write (section 10.2). Addresses in the
window that hold no register read as 0 and ignore writes. Every access is
acknowledged in the cycle after it reaches the DMA, including an access in the
first cycle after reset.

The following table lists the registers. Offsets are from the start of the
register space.

=======  ============  ====  ==========  ==============================================
Offset   Name          Type  Reset       Description
=======  ============  ====  ==========  ==============================================
0x02000  CTRL          see   0x00000000  run, overwrite and commands (12.2)
0x02004  STATUS        RO    0x00000020  state and error (12.2)
0x02008  BUF_SIZE      RW    0x00000001  [8:0] buffer size in 4 KiB units, 1 to 256
0x02010  DESC_INDEX    RW    0x00000000  [7:0] descriptor ring index
0x02014  DESC_ADDR_LO  RW    0x00000000  [31:12] descriptor address bits 31:12
0x02018  DESC_ADDR_HI  RW    0x00000000  descriptor address bits 63:32
0x0201C  DESC_CMD      see   0x00000000  descriptor command and busy flag (12.3)
0x02020  DESC_PROD     RW    0x00000000  [8:0] descriptor producer index
0x02024  DESC_CONS     RO    0x00000000  [8:0] descriptor consumer index
0x02030  CMPL_BASE_LO  RW    0x00000000  [31:6] completion ring base bits 31:6
0x02034  CMPL_BASE_HI  RW    0x00000000  completion ring base bits 63:32
0x02038  CMPL_SIZE     RW    0x00000100  [15:0] completion ring entries
0x0203C  CMPL_PROD     RO    0x00000000  [16:0] completion producer count
0x02040  CMPL_CONS     RW    0x00000000  [16:0] completion consumer count
0x02050  IRQ_STATUS    W1C   0x00000000  [0] CMPL, [1] ERROR
0x02054  IRQ_ENABLE    RW    0x00000000  [0] CMPL, [1] ERROR
0x02058  IRQ_COUNT     RW    0x00000001  [15:0] completion count threshold
0x0205C  IRQ_TIMER     RW    0x00000000  [30:0] completion timer in ns, 0 is off
=======  ============  ====  ==========  ==============================================

Fields that hold an index or count (DESC_PROD, CMPL_PROD, CMPL_CONS) are used
modulo their ring's count range (section 9), and the bits above that range are
written as given and ignored.

12.2 Control and status
-----------------------

The following table lists the bits of CTRL.

===  =========  ====  ==============================================================
Bit  Name       Type  Description
===  =========  ====  ==============================================================
0    RUN        RW    the DMA accepts data (``dma_running``)
1    OVERWRITE  RW    reuse descriptors and completion entries without software
8    RESTART    WO    leave the error stop, obeyed only while STATUS.HALTED is set
9    CLEAR      WO    zero the ring indices, obeyed only while stopped
===  =========  ====  ==============================================================

The DMA is stopped while RUN is 0 and STATUS.IDLE is 1, or while STATUS.HALTED
is 1. CLEAR sets DESC_PROD, DESC_CONS, CMPL_PROD, CMPL_CONS and the moderation
count (12.6) to 0 and drops any fetched descriptor. A RESTART or CLEAR that is
not obeyed has no effect, and the write of RUN and OVERWRITE in the same access
takes effect in every case.

The following table lists the bits of STATUS.

=====  ==========  ==============================================================
Bit    Name        Description
=====  ==========  ==============================================================
0      RUNNING     ``dma_running``: RUN is set and ERROR is clear
1      ERROR       an error response stopped the DMA (9.6)
3:2    ERROR_RESP  response code of the first error response
4      ERROR_CMPL  the first error response was to a completion burst
5      IDLE        no committed line, no buffer in progress, nothing outstanding,
                   and with RUN 0 the packer's ``buf_open`` low (9.7)
6      HALTED      error drain finished, ``dma_error`` has pulsed
=====  ==========  ==============================================================

12.3 Descriptor window
----------------------

A descriptor is written by setting DESC_INDEX, DESC_ADDR_LO and DESC_ADDR_HI and
then writing DESC_CMD with bit 0 (WRITE) set. It is read back by setting
DESC_INDEX and writing DESC_CMD with bit 1 (READ) set, after which DESC_ADDR_LO
and DESC_ADDR_HI hold the entry. With both bits set, only WRITE is done.

A command sets BUSY (DESC_CMD bit 31, RO) and is carried out in the next cycle in
which the DMA does not read the descriptor memory itself, at most two cycles
later. BUSY then clears. While BUSY is set, a new command and writes to
DESC_INDEX, DESC_ADDR_LO and DESC_ADDR_HI are ignored. Commands are obeyed while
the DMA runs. Bits 11:0 of the address are not stored and read as 0.

12.4 Buffer size and completion ring
------------------------------------

BUF_SIZE drives ``cfg_buf_size`` to the packer. CMPL_BASE_LO, CMPL_BASE_HI,
CMPL_SIZE and BUF_SIZE can only be written while the DMA is stopped, and a write
at any other time is ignored. A BUF_SIZE value of 0 or above 256 is ignored, and
so is a CMPL_SIZE value that is not a power of two from 2 to 32,768.

12.5 Indices
------------

DESC_PROD and CMPL_CONS are written by software at any time. DESC_CONS and
CMPL_PROD are kept by the DMA. When a software write to CMPL_CONS meets an
update of the DMA on another register in one cycle, both take effect.

12.6 Interrupt
--------------

The ``irq`` output is a registered level, high while any bit of IRQ_STATUS is set
with its IRQ_ENABLE bit, and it drives the DMA bit of the global IRQ_STATUS
(section 13). IRQ_STATUS.ERROR is set in the cycle after the first error
response (9.6). IRQ_STATUS.CMPL is set by the moderation below. When a
set and a W1C clear of one bit meet in a cycle, the bit stays set.

The moderation count holds the entries acknowledged since IRQ_STATUS.CMPL was
last set by the moderation. When a completion burst of ``n`` entries receives
its OKAY response, the count grows by ``n``. When the count reaches IRQ_COUNT
(a value of 0 acts as 1), CMPL is set and the count returns to 0. The timer
starts when the count leaves 0, at the core time of that cycle. When IRQ_TIMER
is not 0 and the core time has advanced by IRQ_TIMER ns or more since the
timer started while the count is still above 0, CMPL is set and the count
returns to 0. The timer decision may lag the core time by up to two cycles.
The failed buffer's error entry counts like any other entry.

13 Interrupts
=============

13.1 Sources
------------

The ``irq`` output is a level, active high. It is asserted while any source bit
of IRQ_STATUS (0x020) is set together with its bit in IRQ_ENABLE (0x024). The
output is registered and follows a change of either register or of a source one
cycle later. Every enable bit resets to 0.

The following table lists the bits of IRQ_STATUS.

===  ============  ====  ========================================================
Bit  Name          Type  Set by
===  ============  ====  ========================================================
0    TIME          RO    the time base interrupt, live (cleared in section 11)
1    DMA           RO    the DMA interrupt, live (cleared in section 12)
2    OVERFLOW      RO    OR of the FIFO_OVERFLOW bits (cleared there, by W1C)
3    APPLY_DONE    W1C   an apply was activated (10.7)
===  ============  ====  ========================================================

13.2 Clearing
-------------

The TIME and DMA bits follow their units and are cleared in the registers of
sections 11 and 12. OVERFLOW clears when every FIFO_OVERFLOW bit has been cleared.
APPLY_DONE is cleared by writing 1 to it. When an activation and a clear of
APPLY_DONE meet in one cycle, the bit stays set, so no event is lost.

14 Header Parser
================

14.1 Design
-----------

Each port has one header parser (``isl_hdr_parser``) on the core clock. It
takes the port's receive entries beside the record builder, one entry per cycle
and never stalled, and reports for every entry the field comparators that
matched in it, for every mPacket the traffic class and the parsed headers, and
for every frame at most one stream lookup. The parser keeps two contexts, one
for express frames and one for the open preemptable frame, so that headers that
cross a fragment boundary are parsed across the continuation while an express
frame in between is parsed in its own context.

The parser never searches a frame. The octets of each entry are written into a
header buffer that holds the first 128 frame octets of each context, and the
headers are recognized from fixed and computed positions in that buffer.
Comparators and the signature work on octet positions.

14.2 Operation
--------------

14.2.1 Frame data
~~~~~~~~~~~~~~~~~

The parser works on frame data. The frame data of a frame are the data octets
of its mPackets in order, without the four check octets of every mPacket whose
check result is mCRC and that belongs to the preemptable context. The FCS of a
final fragment or of an express frame is frame data, so a minimum frame has 64
frame octets. Octet positions below count frame octets from 0, the first octet
of the destination address.

The receiver marks the check octets only on the last entry of an mPacket, and
when that entry holds fewer than four octets the check octets begin in the
entry before it. The parser therefore releases the octets of each entry as
follows.

=====================  ==========================================================
Entry                  Octets released
=====================  ==========================================================
START, LINE            none
DATA, not last         the upper four octets of the previous DATA entry of the
                       mPacket, if any, then its own octets 0 to 3
DATA, last (END)       the held upper four octets of the previous entry, then all
                       its own octets, less the last four octets of the
                       mPacket when they are an mCRC
=====================  ==========================================================

A released octet from the previous entry is said to be released at octet 0 of
the releasing entry. An octet of the entry itself is released at its own lane.
An mPacket with fewer than four data octets and an mCRC result releases
nothing.

14.2.2 Contexts
~~~~~~~~~~~~~~~

The START entry selects the context. Start and continuation mPackets use the
preemptable context, and every other kind (express, verify, respond and bad
SMD) uses the express context as a frame of its own. The following table gives
the effect of each START entry.

=================================================  ==============================
START entry                                        Effect
=================================================  ==============================
express, verify, respond, bad SMD                  new express frame
start                                              new preemptable frame, open
continuation, frame open, no fragment break        resumes the preemptable frame
continuation with fragment break, or no frame      new orphan frame, open
open
=================================================  ==============================

The preemptable frame closes at the END of an mPacket of that context whose
check result is not mCRC, and at a core reset. An orphan frame releases no
octets, so its results show no header, no comparator match, no key and the
default class. A later continuation that resumes an orphan frame is also
orphan. A START entry without an END of the previous mPacket abandons the
previous mPacket.

14.2.3 Headers
~~~~~~~~~~~~~~

A header is present once all of its octets have been released. Until then, and
when the frame ends before it, the header is absent. The EtherType fields are
read as follows, with ``TPID0``, ``TPID1``, ``RTAG_TYPE``, ``PTP_TYPE``,
``IPV4_TYPE`` and ``IPV6_TYPE`` from the registers.

#. The field at 12 is a tag when it equals ``TPID0`` or ``TPID1``. The first
   tag is present when octets 12 to 15 are released.
#. After a present first tag, the field at 16 is a second tag under the same
   rule, present when octets 16 to 19 are released. A third tag is not
   recognized, and its TPID is read as the EtherType.
#. The field after the tags (at 12, 16 or 20) is an R-TAG when it equals
   ``RTAG_TYPE``. The R-TAG is six octets (type, two reserved octets, 16-bit
   sequence number), and the EtherType follows it.
#. The EtherType is the field after the tags and the R-TAG. Layer 2 is complete
   when it is released, and the layer 3 anchor ``L3`` is the octet after it
   (14, 18, 20, 22, 24 or 28).

Layer 3 and above are recognized as follows. Multi-octet fields are big-endian.

=============  ===============================================================
Header         Recognized when
=============  ===============================================================
IPv4           EtherType ``IPV4_TYPE``, version 4 and IHL of 5 or more at ``L3``.
               ``L4 = L3 + 4 x IHL``. Present when octets up to ``L4 - 1`` are
               released.
IPv6           EtherType ``IPV6_TYPE`` and version 6 at ``L3``. ``L4 = L3 + 40``.
               Extension headers are not parsed. Present when 40 octets are
               released.
UDP            IPv4 protocol 17 with fragment offset 0, or IPv6 next header 17.
               Present when the IP header and the 8 octets at ``L4`` are
               released. The payload anchor is ``L4 + 8``.
PTP            EtherType equal to ``PTP_TYPE`` (header at ``L3``), or a present
               UDP header whose destination port equals ``PTP_EVENT`` or
               ``PTP_GENERAL`` (header at ``L4 + 8``). Present when the 34
               octets of the common header are released.
=============  ===============================================================

The PTP result gives the message type (low nibble of header octet 0), the
domain (octet 4) and the sequence ID (octets 30 and 31) of every PTP message,
event or general. Every header lies below octet 130.

14.2.4 Traffic class
~~~~~~~~~~~~~~~~~~~~

When the first tag is present, the class is ``PCP_MAP[PCP]`` with the PCP of
the first tag (octet 14, bits 7:5). Otherwise it is ``DEFAULT_CLASS``. A frame
whose first tag has not been released yet takes the default class.

The class is settled when the first tag is present, or when octets 12 and
13 are released and are not ``TPID0`` or ``TPID1``. A settled class does not
change within the mPacket, because every entry of an mPacket is processed
with the settings of its own START. A continuation evaluates the frame's
released octets again with its own settings at its START.

14.2.5 Comparators
~~~~~~~~~~~~~~~~~~

Each of the 16 comparators compares the four frame octets at ``A + OFFSET`` to
``A + OFFSET + 3``, as a big-endian 32-bit word, with ``VALUE`` under
``MASK`` (a mask bit of 1 compares that bit). ``A`` is the anchor, as the
following table gives.

========  =======  ==============================================================
Anchor    Code     Position, and when the frame has it
========  =======  ==============================================================
L2        0        0, always
L3        1        ``L3``, when layer 2 is complete
L4        2        ``L4``, for a recognized IPv4 or IPv6 header
payload   3        ``L4 + 8``, when the IP header carries UDP (14.2.3)
========  =======  ==============================================================

A comparator is decided in the entry that releases the field's last octet (at
``A + OFFSET + 3``). It matches when it is enabled, the frame has its anchor,
and all four octets agree under the mask. The match appears in ``pw_cmp`` of
that entry, and ``pw_oct`` gives the largest release octet (14.2.1) of the
comparators that matched in it, or 0 when none did. A field that lies past the
frame's end, or whose anchor the frame does not have, never matches, and a
field that spans fragments is decided in the continuation that completes it.
The octets of one field are compared with the settings of the mPacket that
releases them.

14.2.6 Signature
~~~~~~~~~~~~~~~~

The signature is the CRC-64/XZ of frame octets 0 to 63: polynomial
0x42F0E1EBA9EA3693, input and output reflected, initial value all ones, final
value inverted, so that the check value of ``123456789`` is
0x995DC9BBDF1939FA. ``SIG_VALID`` is 1 when at least 64 frame octets have been
released. Otherwise ``SIG_VALID`` is 0 and ``SIG`` is 0. A runt therefore
never has a signature.

14.2.7 Stream identification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The method and the IP key fields come from register ``SID``. The key is
complete, and the frame's request is made, in the entry in which the following
condition first holds. Key bits not listed are 0, and ``m_sid_key[97:96]`` is
the method.

===========  ==============================  ======================================
Method       Complete when                   Key bits
===========  ==============================  ======================================
0 VID        the first tag is present        [11:0] VID of the first tag
1 DMAC+VID   the first tag is present, or    [47:0] destination address, [59:48]
             octets 12 and 13 are released   VID of the first tag or 0, [60] 1 when
             and are not a TPID              tagged
2 SMAC+VID   as for DMAC+VID                 as for DMAC+VID, source address
3 IP         the IPv4 or IPv6 header is      [95:94] 01 IPv4, 10 IPv6; [93:88]
             present and, when ``PORT`` is   DSCP when ``DSCP`` is set; [87:80]
             set and the header carries      protocol or next header; [79:64] UDP
             UDP, the UDP header is present  destination port when ``PORT`` is set
                                             and the frame is UDP; [31:0] IPv4
                                             address; [63:0] low 64 bits of the
                                             IPv6 address
===========  ==============================  ======================================

Addresses are in network order, the first octet in the most significant bits.
The address is the destination address, or the source address when ``SRC`` is
set. For IPv6 the key holds the last eight octets of the address (the
interface identifier), so two addresses that differ only in their upper 64
bits share a key. A frame that ends, or whose headers rule the method out,
before the key is complete makes no request.

The request of a key completed by an entry taken in cycle ``c`` is ready in
cycle ``c + 2``. Ready requests wait in age order, and the oldest is issued
in the first cycle in which the port's previous request is at least four cycles
old, so two pulses of ``m_sid_valid`` are always four or more cycles apart. A
request not issued by
cycle ``c + 4`` is dropped, and its frame then shows ``KEY_VALID`` 0. A request
is thus never later than END + 4. Drops need keys that complete in less than
four cycles of each other, which only runts shorter than a minimum frame can
cause.

The response must come at most ``ISL_SID_LAT`` cycles after its request, in
request order. Its hit and handle are kept in the frame's context.

14.2.8 Results
~~~~~~~~~~~~~~

Three cycles after one entry of every mPacket ``pe_valid`` pulses with
``pe_class``. The entry is the first of the mPacket in which the class is
settled (14.2.4). An orphan is settled at its START, because it releases no
octets, and an mPacket that is still not settled at its END takes its END
with the default class. For a new frame this is the third DATA entry, or the
END of a shorter mPacket, and for a continuation of a settled frame its
START. ``pe_class`` always equals the ``pc_class`` of the same mPacket.
An mPacket abandoned by a START before it is settled gets no pulse.

At END + 3 ``pc_valid`` pulses with ``pc_class`` of the frame. At END + 13
``ph_valid`` pulses with the following fields, every mPacket including runts,
orphan continuations and bad-SMD mPackets.

=================  ==========================================================
Field              Content
=================  ==========================================================
``CKEY_TC``        traffic class (14.2.4)
``CKEY_VLANS``     present tags, 0 to 2
``CKEY_RTAG``      R-TAG present
``CKEY_L3``        ``ISL_L3_IPV4`` or ``ISL_L3_IPV6`` when present, else none
``CKEY_UDP``       UDP header present
``CKEY_PTP``       PTP common header present
``CKEY_PTP_TYPE``  PTP message type, 0 without PTP
``CMP``            comparators matched in the frame so far
``HIT``            lookup response hit
``HANDLE``         lookup response handle, 0 without a hit
``RSEQ``           R-TAG sequence number, 0 without R-TAG
``PTP_DOMAIN``     PTP domain, 0 without PTP
``PTP_SEQ``        PTP sequence ID, 0 without PTP
``SIG``            signature (14.2.6)
``SIG_VALID``      at least 64 frame octets
``KEY_VALID``      a lookup was issued for the frame
``RSV``            0
=================  ==========================================================

For a non-final fragment every field describes the frame as far as it has been
released, which at an END is every frame octet of the frame so far. The lookup fields show the frame's request only when its key was
completed by this mPacket or an earlier one of the frame. For a final fragment
and an express frame they describe the whole frame.

14.3 Registers
--------------

14.3.1 Register map
~~~~~~~~~~~~~~~~~~~

The parser of port ``p`` serves byte offsets ``0x400 x p`` to
``0x400 x p + 0x3FF`` of window ``ISL_WIN_PARSE`` (0x03000). Every offset of
the slice is acknowledged, and unlisted offsets and reserved bits read 0. The
following table gives the offsets within the slice. Every register is read and
write and shadowed.

================  =========  ===========  =======================================
Register          Offset     Reset        Fields
================  =========  ===========  =======================================
``TPID``          0x000      0x88A88100   [15:0] ``TPID0``, [31:16] ``TPID1``
``RTAG_TYPE``     0x004      0x0000F1C1   [15:0] R-TAG EtherType
``PTP_TYPE``      0x008      0x000088F7   [15:0] PTP EtherType
``PTP_PORTS``     0x00C      0x0140013F   [15:0] ``PTP_EVENT`` (319), [31:16]
                                          ``PTP_GENERAL`` (320)
``CLASS``         0x010      0x00FAC688   [3p+2:3p] ``PCP_MAP[p]`` for PCP p,
                                          [26:24] ``DEFAULT_CLASS``
``SID``           0x014      0x00000040   [1:0] method, [4] ``SRC``, [5] ``DSCP``,
                                          [6] ``PORT``
``IP_TYPES``      0x018      0x86DD0800   [15:0] ``IPV4_TYPE``, [31:16]
                                          ``IPV6_TYPE``
``CMP_CTRL[i]``   0x100+16i  0x00000000   [13:0] ``OFFSET``, [17:16] anchor,
                                          [31] enable
``CMP_MASK[i]``   0x104+16i  0x00000000   mask
``CMP_VALUE[i]``  0x108+16i  0x00000000   value
================  =========  ===========  =======================================

The reset ``PCP_MAP`` sends PCP p to class p. Offset 0x10C + 16i is reserved.
The reset values are the standard ones: the C-VLAN and S-VLAN TPIDs, the R-TAG,
PTP, IPv4 and IPv6 EtherTypes and the PTP event and general UDP ports. When
``IPV4_TYPE`` equals ``IPV6_TYPE``, the version at ``L3`` decides. The UDP
protocol number 17 is fixed.

14.3.2 Apply
~~~~~~~~~~~~

Software writes the shadow copies and applies them with the other units'
settings. An mPacket adopts the applied values at its START entry by the
rule of adoption (Islander-TSN Microarchitecture, section 2.4), and every
entry of the mPacket is processed with the values of its own START. After a
reset the reset values are applied with key 0, so the first mPacket adopts
them. A write that arrives in the cycle of ``cfg_apply`` or in the cycle
after it is acknowledged up to two cycles later, because the parser takes
the applied copy in three groups, one per pipeline stage. Reads are never
held.

Settings that change between the fragments of one frame take effect at the
continuation. Octets released before the change keep the decisions made
with the old settings.

14.4 Reset
----------

A core reset clears both contexts, the lookup queue and the result pipeline.
Results and requests of entries taken before the reset are lost, and a
continuation of a frame that was open at the reset is parsed as an orphan. An
access in the first cycle after the reset is served, and every register holds
its reset value.

15 Stream Identification
========================

15.1 Design
-----------

``isl_stream_id`` maps the stream key of a frame to a 12-bit stream handle for
all four ports. Each port's header parser sends one key per frame, built by the
identification method that software selects for that port, and receives the
handle and a hit flag a bounded number of core cycles later. The table runs on
the core clock.

The table holds keys in two banks of 2,560 rows. A row holds four entries
(ways), so the table has 20,480 slots. A key may live in exactly two places: its
bucket in bank 0 and its bucket in bank 1, each given by its own hash of the
key. A lookup reads both buckets in the same cycle and compares the key with all
eight ways. With 4,096 streams each identified on all four ports, the table
holds 16,384 keys, a load of 80%.

The key stored in the table includes the port, so one stream can be identified
by different keys on different ports, and several keys can name the same
handle. Software inserts, deletes and moves keys through an indirect register
window. The hardware never moves a key. An insertion that finds both buckets
full is refused at once with an error status, so software can move a key out
of one of them and try again, and a key is never lost later in traffic.

15.2 Table
----------

15.2.1 Table key and entry
~~~~~~~~~~~~~~~~~~~~~~~~~~

The table key of a lookup from port ``p`` is the 100-bit value
``T = {p[1:0], method[1:0], key[95:0]}``, bit 99 first. An entry is 113 bits,
and way ``w`` of a row occupies bits ``[113w +: 113]`` of the 452-bit row.

The following table gives the entry format.

=========  ======  ==========================================
Bits       Field   Meaning
=========  ======  ==========================================
[112]      VALID   1 when the slot holds a key
[111:12]   KEY     table key ``T``
[11:0]     HANDLE  stream handle
=========  ======  ==========================================

An entry matches a lookup when VALID is 1 and KEY equals the lookup's table
key. A slot with VALID 0 is free, whatever its other bits hold.

15.2.2 Hash functions
~~~~~~~~~~~~~~~~~~~~~

Each bank has its own hash. ``H0`` and ``H1`` are 16-bit CRCs of the 100-bit
table key, with these parameters:

* generator ``0x1021`` for ``H0`` and ``0x8005`` for ``H1`` (x^16 implied);
* register starting at zero, no reflection of input or output, no final XOR;
* bits fed from bit 99 down to bit 0.

In C, for a key held as bits ``t[99]`` to ``t[0]``:

.. code-block:: c

   uint16_t h = 0;
   for (int i = 99; i >= 0; i--) {
       unsigned feed = ((h >> 15) & 1u) ^ t[i];
       h = (uint16_t)(h << 1);
       if (feed)
           h ^= poly;
   }

The bucket row in bank ``b`` is ``R_b = floor(H_b x 2,560 / 65,536)``, which
equals ``(H_b x 5) >> 7`` and lies in 0 to 2,559. The hardware computes it
with one add and no divide.

Because both hashes are CRCs with a zero start, they are linear. Two keys whose
XOR is a multiple of the product of the two generators, as polynomials over
GF(2), share both bucket rows. Software can use this to build keys that fill one
bucket pair.

15.2.3 Bucket fill order
~~~~~~~~~~~~~~~~~~~~~~~~

An insertion of a key that is not in the table places it as follows:

1. The free ways of the key's bucket in each bank are counted.
2. If bank 1 has more free ways than bank 0, the key goes to bank 1.
   Otherwise it goes to bank 0, provided that bank 0 has a free way.
3. Within the chosen bucket, the key takes the lowest-numbered free way.
4. When neither bucket has a free way, the insertion is refused with FULL and
   the table is unchanged.

15.2.4 Several matches
~~~~~~~~~~~~~~~~~~~~~~

The command set lets software place a key in a slot outside its two buckets or
in two slots at once. A key outside its buckets is never found. When several
ways match one key, the first in the order bank 0 way 0 to 3, then bank 1 way 0
to 3, decides the lookup result and is the one that a delete or an insertion
acts on.

15.3 Lookups
------------

15.3.1 Slots and latency
~~~~~~~~~~~~~~~~~~~~~~~~

Cycle 0 is the first cycle after reset in which ``rst_n`` is high, and cycle
``n`` belongs to port ``n mod 4``. A port owns one table read in each of its
cycles. A request taken in cycle ``t`` is hashed in cycle ``t + 1`` and reads
the table in its slot, the first cycle ``s >= t + 2`` with ``s mod 4`` equal to
the port number. The response appears in cycle ``s + 3``. The latency is
therefore 5 to 8 cycles, never more than ``ISL_SID_LAT`` (8), whatever the other
ports and software do. A port may request at most once in any four cycles,
which is what the parser's contract gives, and its responses come in request
order.

15.3.2 Misses
~~~~~~~~~~~~~

A lookup that matches no entry returns hit 0 and handle 0, and increments the
port's 32-bit MISS count. A count wraps from 0xFFFFFFFF to 0. It changes in the
cycle after the response. A write of 1 to a port's bit of MISS_CLEAR sets its
count to zero. When a miss response and the clear fall in the same cycle, the
miss is counted after the clear, and the count reads 1.

Lookups whose slot falls while the table is being cleared (section 15.5) return
hit 0 and are counted as misses.

15.4 Software commands
----------------------

15.4.1 Command set
~~~~~~~~~~~~~~~~~~

Software writes the parameters (KEY0 to KEY2, KEY_CTRL, HANDLE, SLOT) and then
the opcode to CMD. The command copies the parameters when CMD is written, so
they may be rewritten while it runs. STATUS.BUSY is high from the cycle after
the CMD write until the command completes, and STATUS.DONE is then set with the
result bits. A CMD write with a known opcode while BUSY is high is dropped and
sets STATUS.DROPPED. A CMD write with opcode 0 or 7 does nothing.

The following table lists the commands and their outcomes. "Key" is the table
key ``{KEY_CTRL.PORT, KEY_CTRL.METHOD, KEY2, KEY1, KEY0}`` and "slot" is
SLOT.BANK, SLOT.ROW and SLOT.WAY.

======  ==========  ===============================  ============================  ===================
Code    Command     Condition                        Effect                        STATUS bits set
======  ==========  ===============================  ============================  ===================
1       INSERT      key not present, a free way      new entry, VALID 1, HANDLE,   DONE, FOUND
                                                     placed by 3.3
1       INSERT      key present                      HANDLE of the first match     DONE, FOUND, EXISTS
                                                     replaced in place
1       INSERT      key not present, both            none                          DONE, FULL
                    buckets full
2       DELETE      key present                      VALID of the first match      DONE, FOUND
                                                     cleared
2       DELETE      key not present                  none                          DONE, NOT_FOUND
3       LOOKUP      key present                      none                          DONE, FOUND
3       LOOKUP      key not present                  none                          DONE, NOT_FOUND
4       READ_SLOT   SLOT.ROW below 2,560             none                          DONE, FOUND
5       WRITE_SLOT  SLOT.ROW below 2,560             slot set to KEY_CTRL.VALID,   DONE, FOUND
                                                     key and HANDLE
4, 5    any         SLOT.ROW 2,560 or above          none                          DONE, BAD_SLOT
6       CLEAR       none                             every slot cleared            DONE
======  ==========  ===============================  ============================  ===================

A delete clears only the VALID bit, and the other bits of the slot keep their
values. WRITE_SLOT writes the slot exactly as given, with no check that the key
belongs in that bucket or is not present elsewhere.

15.4.2 Results
~~~~~~~~~~~~~~

When a command sets FOUND, RES_SLOT gives the slot it found or used, and
RES_KEY0 to RES_KEY2, RES_KEY_CTRL and RES_HANDLE give that slot's contents as
the command read them, before its own write. An INSERT of a new key therefore
returns the free slot's old contents, and an INSERT of a present key returns the
old handle. When FOUND is not set, these registers keep their previous values.
RES_HASH gives ``R_0`` and ``R_1`` of the command's key for every command except
CLEAR, including READ_SLOT and WRITE_SLOT, so software can compute a key's
buckets through the hardware.

While BUSY is high, DONE and the result bits of STATUS read 0. RES registers may
change while BUSY is high and are valid once DONE is set.

15.4.3 Moving a key
~~~~~~~~~~~~~~~~~~~

A key is moved with two WRITE_SLOT commands: the first writes the key and handle
into a free way of its other bucket, and the second writes VALID 0 to the old
slot. Between the two the key is present twice with the same handle, so every
lookup hits. When an INSERT is refused with FULL, software can read the eight
slots of the key's two buckets, move one of their keys to that key's other
bucket (repeating the search from there when that bucket is full too), and
repeat the INSERT. At a load of 80% a path of one move is nearly always found.

15.4.4 Timing and order with lookups
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A cycle is free when no lookup reads the table in it and no clearing walk is
running. Software uses only free cycles, so it never delays a lookup. Every
command except CLEAR runs as follows, for a CMD write taken in cycle ``c``:

1. Cycle ``c + 1``: the buckets are hashed. A READ_SLOT or WRITE_SLOT with
   SLOT.ROW of 2,560 or more ends here, and BUSY falls in cycle ``c + 2``.
2. The first free cycle ``r >= c + 2`` reads both buckets (for slot commands,
   row SLOT.ROW in both banks).
3. Cycle ``r + 3`` decides. A command that writes nothing ends here, and BUSY
   falls in cycle ``r + 4``.
4. The first free cycle ``w >= r + 4`` writes the whole row that holds the
   target slot. BUSY falls in cycle ``w + 1``.

A lookup and a software write meet in a single order on one row. The table
changes at the end of cycle ``w``. A lookup whose slot is at or before ``w``
sees the old row, and one whose slot is after ``w`` sees the new row. The ways
of the row that the command does not target keep their values, so lookups of
other keys in the row are not disturbed. A lookup requested after software has
read STATUS with DONE set always sees the command's effect.

Software can only progress in free cycles. The table offers one read per cycle,
and a lookup reads both banks, so with all four ports requesting once every four
cycles no cycle is free, and a command waits until the ports leave a cycle. A
port requests at most once per frame, and a frame of 64 octets or more occupies
at least 84 octets (10.5 cycles) of the line. With every port at line rate, at
most four cycles in any ten are taken and never more than four in a row, so a
command that writes completes within 15 cycles of its CMD write. Only a port
that receives runts with minimum gaps can request once every four cycles.

15.5 Reset and clearing
-----------------------

The memories are not reset, so the table is cleared by a walk that writes zero
rows to both banks, one row per cycle. The walk starts at reset and writes row
``n`` in cycle ``n``, so it ends in cycle 2,559 and the table reads as empty from
cycle 2,560 (6.55 us). During the walk STATUS.BUSY is high, CMD writes are
dropped, and every lookup whose slot falls in the walk returns hit 0 and is
counted as a miss. Register accesses are served from cycle 0, and a request in
cycle 0 is taken.

The CLEAR command runs the same walk in cycles ``c + 1`` to ``c + 2,560`` and sets
DONE when it ends.

A reset discards every request and command in flight and clears every register
to its reset value.

15.6 Registers
--------------

The window occupies 0x04000 to 0x04FFF. Every access is acknowledged in the
cycle after ``rb_valid`` rises. A write takes effect at the end of the cycle in
which ``rb_valid`` rises, and a read returns the register's value in that cycle.
Offsets not listed read as 0 and ignore writes, as do bits outside the listed
fields.

The following table lists the registers, at offsets from 0x04000.

=======  ============  ====  ===========  ==========================================
Offset   Name          Type  Reset        Contents
=======  ============  ====  ===========  ==========================================
0x000    CMD           WO    0x00000000   [2:0] opcode, starts a command
0x004    STATUS        RO    0x00000001   command status
0x010    KEY0          RW    0x00000000   key bits [31:0]
0x014    KEY1          RW    0x00000000   key bits [63:32]
0x018    KEY2          RW    0x00000000   key bits [95:64]
0x01C    KEY_CTRL      RW    0x00000000   [1:0] METHOD, [5:4] PORT, [8] VALID
0x020    HANDLE        RW    0x00000000   [11:0] handle
0x024    SLOT          RW    0x00000000   [1:0] WAY, [4] BANK, [27:16] ROW
0x030    RES_KEY0      RO    0x00000000   result key bits [31:0]
0x034    RES_KEY1      RO    0x00000000   result key bits [63:32]
0x038    RES_KEY2      RO    0x00000000   result key bits [95:64]
0x03C    RES_KEY_CTRL  RO    0x00000000   [1:0] METHOD, [5:4] PORT, [8] VALID
0x040    RES_HANDLE    RO    0x00000000   [11:0] result handle
0x044    RES_SLOT      RO    0x00000000   [1:0] WAY, [4] BANK, [27:16] ROW
0x048    RES_HASH      RO    0x00000000   [11:0] R_0, [27:16] R_1
0x07C    MISS_CLEAR    WO    0x00000000   [3:0] clear the MISS count of port p
0x080    MISS(p)       RO    0x00000000   misses of port p, at 0x080 + 4p
=======  ============  ====  ===========  ==========================================

The following table lists the STATUS bits.

=====  =========  ===========================================================
Bit    Name       Meaning
=====  =========  ===========================================================
0      BUSY       a command or the clearing walk is running
1      DONE       the last command has completed
2      FULL       INSERT refused, both buckets full
3      EXISTS     INSERT found the key present and replaced its handle
4      NOT_FOUND  DELETE or LOOKUP found no match
5      FOUND      RES_SLOT and the RES registers are valid
6      DROPPED    the last CMD write with a known opcode came while BUSY
7      BAD_SLOT   slot command with SLOT.ROW 2,560 or above
=====  =========  ===========================================================

Bits 1 to 5 and 7 are cleared when a command starts and read 0 while BUSY is
high. DROPPED is set by a dropped CMD write and cleared by the next accepted
one.

16 Gate Mirror
==============

16.1 Design
-----------

Each port has a gate mirror (``isl_gate_mirror``, parameter ``PORT``) in the
core clock domain. It holds the IEEE 802.1Qbv gate control list that the bridge
under test runs on the port, replays that list in PTP time, and annotates every
mPacket with the gate state its traffic class saw. It sits beside the record
builder and never stalls the port.

The mirror has two banks, each with a list of up to 1,024 entries and a close
table. One bank is operational and the other is the admin bank that software
fills. A commit builds the admin bank's close table, computes the change time
and arms the change. At the change time the banks swap. A tracker walks the
operational list in real time and writes every transition into a history of
32 records. Every receive entry looks its octet times up in the history by
parallel compare, so a transition inside an mPacket, including a change or a
step, is placed at the exact octet.

Times in the list are PTP times (linear ns). The receive entries carry
monotonic time, and the mirror follows the offset between the two through the
time base's step hand-over. Its records are kept in monotonic time, so a step
never reorders the history.

With no list running (after reset, or with ENABLE clear) every gate is open,
the time left reads 0xFFFFFFFF unless a pending step or change cuts it
(16.5.1), and the result's IDLE bit is set.

16.2 Lists
----------

16.2.1 Entries and cycle
~~~~~~~~~~~~~~~~~~~~~~~~

An entry holds eight gate states (bit ``c`` for class ``c``, 1 for open) and an
interval in ns. Entry ``k`` starts at phase ``s(k)``, the sum of the intervals
before it. A cycle of length ``C`` runs the entries whose start phase is below
``C``, in order. A list longer than the cycle is cut at the cycle end, and the
entry in effect at the end of a shorter list is held until the cycle end. The
cycles of a list start at its anchor ``A`` (its change time) and every ``C`` ns
from it, in both directions.

16.2.2 Limits
~~~~~~~~~~~~~

The following table lists the limits of a list. A list that breaks a rule of
the second group is still committed, and is flagged in STATUS (LIST_ERR while
it is operational, ADMIN_ERR after its build), in ``gw_kind`` on every START
entry and in the LIST_ERR bit of every result it annotates.

========================================  ===================================
Rule                                      Outcome when broken
========================================  ===================================
1 to 1,024 entries                        commit refused
cycle time above 0                        commit refused
extension below the cycle time            commit refused
cycle time plus extension below 2^32 ns   commit refused
every run entry at least 64 ns long,      list error
measured to the next start or the cycle
end, whichever comes first
========================================  ===================================

16.2.3 History reach
~~~~~~~~~~~~~~~~~~~~

The history holds 32 records. The tracker writes a record for every entry start
and cycle start, and one for every step, change and stop. It runs 64 ns ahead
of core time. A lookup is exact while the record in effect at the looked-up time
is still in the history. With runs of at least 64 ns, at most three further
records from steps, changes and a cut entry, and the 64 ns lead, this holds for
every time no more than 1,792 ns older than core time.

The oldest time that the mirror looks up is a first-octet time, which lies
behind core time by the port's latency compensation, the receive pipeline
(64 ns) and the servo error (16 ns), plus a few cycles of the mirror itself.
The latency compensation (LATCOMP) of a port with a gate list must therefore
not exceed 1,536 ns. A lookup that finds no record sets STATUS.OVERRUN, sets
LIST_ERR in ``gw_kind`` of that entry and in the result, and uses the oldest
record.

16.3 Changes
------------

16.3.1 Change time
~~~~~~~~~~~~~~~~~~

Software writes the admin list and its length, cycle time ``C``, extension
``X``, base time ``B`` and change time ``T``, and writes COMMIT. ``T`` is the
instant at which the configuration change is made on the bridge under test.
The new list becomes operational at the change time ``E``, the first cycle
start of the new list at or after ``T``:

* ``E = B`` when ``B`` is at or after ``T``;
* otherwise ``E = B + N x C`` with the smallest ``N`` for which ``E`` is at or
  after ``T``.

A commit is refused when the departure ``F`` of the old list (16.3.2) lies
less than 16,384 ns after the core time of the commit, taken at the write and
converted to PTP time with the offset then in use. The lead is measured to
``F`` rather than to ``E`` because mPackets annotated before the commit
cannot be annotated again.

16.3.2 Last cycle of the old list
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let ``C0``, ``X0`` and ``A0`` belong to the operational list, and
``r = (E - A0) mod C0``. The cycle that ends at ``E`` has the length ``L``:

* ``L = r`` when ``r`` is above ``X0`` (the cycle is truncated);
* ``L = r + C0`` otherwise (the cycle is extended, and a change that falls on
  a cycle start leaves the cycle unchanged).

It starts at ``S = E - L`` and runs the entries of a normal cycle up to
``S + C0``. In an extended cycle the entry in effect at ``S + C0`` is held
until ``E``. When no list is operational, the gates stay open until ``E``.

The old list departs from its normal cycles at ``F = min(S + C0, E)``. That is
``E - r`` for an extended cycle, where the hold starts, and ``E`` for a
truncated or unchanged cycle or when no list is operational.

16.3.3 Commit sequence
~~~~~~~~~~~~~~~~~~~~~~

A commit converts both PTP times (about 17 cycles each), builds the start
phases and the close table (three cycles per entry and one more, 3,073 cycles
for 1,024 entries), reduces the times by bit-serial remainders (65 cycles
each, two of them) and checks the lead. BUSY is set throughout, 3,269 cycles
at 1,024 entries, which the 16,384 ns lead covers. PENDING is set when the
change is armed and clears at ``E``. A refused commit leaves the operational
list and any armed change untouched. A STATUS read in the cycle that BUSY
clears already shows the outcome, PENDING for an armed change or REFUSED with
REFUSALS counted for a refusal.

The following table gives the outcome of a commit that comes too late or
meets other requests.

==========================================  =======================================
Condition at the COMMIT write               Outcome
==========================================  =======================================
ENABLE clear, BUSY or PENDING set           refused
a step pending in the time base             refused
less than 4,096 ns after the last swap      refused, an mPacket whose first octet
                                            precedes the swap may still look up
                                            the old bank (16.5.1)
``F`` less than 16,384 ns after the write   refused when the computation ends
                                            (16.3.1)
a step hand-over starts during BUSY         commit abandoned and counted as refused
ENABLE cleared during BUSY                  commit abandoned and counted as refused
admin list write during BUSY or PENDING     refused, the list is not changed
==========================================  =======================================

Every refusal sets REFUSED and adds one to REFUSALS.

16.3.4 Stop
~~~~~~~~~~~

Clearing ENABLE cancels an armed change and stops the list. The tracker writes
a stop record with every gate open, timed at the core time of the clear plus
64 ns or a few cycles more, so mPackets within that span may see either state.

16.4 Steps
----------

The time base hands over one pending step at a time (``step_pending``,
``step_time`` in monotonic time, ``step_offset``). When ``step_pending`` rises,
the mirror computes the phase of the list for the PTP time ``P`` of the step
instant (``step_time + step_offset``):

* with a change armed and ``P`` at or after ``E``, the new list from ``E``;
  the banks swap at the step instant;
* with ``P`` inside the last cycle of the old list (16.3.2), that cycle from ``S``;
* otherwise the operational list from its anchor, also for ``P`` before it;
* with no list, every gate open.

It finds the entry by binary search over the start phases (ten probes) and
loads the entry, the time into it and the cycle start at the step instant. The
computation takes about 100 cycles (256 ns). An armed change moves with the
step, so ``E`` keeps its PTP value.

The time base refuses a step whose instant leaves less than its step lead
(section 11.3), which covers this computation.

16.5 Results
------------

``pg_valid`` pulses ``ISL_GATE_LAT`` cycles after every END entry with
``pg_data``. The class ``c`` is the early class of the mPacket. The record
builder writes FIRST, LAST, CLOSED and GUARD into word 3 of the FRAME record,
and LEFT, coded, into word 0 (6.3.1).

The following table lists the fields of ``pg_data``.

================  =====  =================================================
Field             Bits   Content
================  =====  =================================================
FIRST             0      class ``c`` open at the first octet
LAST              1      class ``c`` open at the last octet
CLOSED            2      an octet of class ``c`` sent while its gate was
                         closed
GUARD             3      a GUARD decision for class ``c`` in the mPacket
CUT               4      the time left was cut at a pending step or change
LIST_ERR          5      list error or history miss (2.2, 2.3)
IDLE              6      no list running at the first octet
LEFT              39:8   time left for class ``c`` at the first octet, ns
OPEN_FIRST        47:40  every class at the first octet
OPEN_LAST         55:48  every class at the last octet
CLOSED_IN         63:56  every class closed at some octet of the mPacket
CLOSED_GAP        71:64  ``gw_gap`` of the START entry
================  =====  =================================================

16.5.1 Time left
~~~~~~~~~~~~~~~~

The close table gives, for entry ``k`` and an open class ``c``, the distance
``D`` from the entry's start to the next start, in the steady run of cycles,
of an entry with class ``c`` closed. A distance of 2^32 - 1 ns or more, or a
class that is never closed, counts as never. For a closed class the time left
is 0 and CUT is clear. For an open class at first-octet time ``t`` (phase
``p`` in entry ``k``, with fraction) the distance to the close is
``d = s(k) + D - p``, floored at 0.

The limit ``M`` and the cut time ``Q`` come from the step and the change that
are pending for ``t``:

* a step is pending for ``t`` when ``step_pending`` was high in the cycle
  after the START entry was taken and ``t`` is before ``step_time``;
  it contributes ``step_time`` to both;
* a change is pending for ``t`` from the cycle PENDING is set until the next
  commit or stop, when ``t`` is before its change time in monotonic time;
  it contributes ``E`` to ``Q`` and ``F`` (16.3.2) to ``M``.

``M`` and ``Q`` are the earliest contributions. With none, LEFT is ``d`` in
whole ns, or 0xFFFFFFFF for never. With a contribution, LEFT is ``d`` when
``t + d`` is before ``M``, and otherwise ``Q - t`` (floored at 0) with CUT set.
A value of 2^32 - 1 ns or more reads 0xFFFFFFFF. mPackets whose START entry is
taken between the COMMIT write and PENDING may or may not see the change.

The close table row is read once for every mPacket, in the lookup of its
START entry's first-octet time, about four cycles after the take. The row
holds the distances of all eight classes. The frame's class, which the
parser settles later, only selects one of the eight values computed from
it, so the row is never read after the START lookup, whatever the mPacket's
length. The last lookup of a bank after the swap that retires it comes
when the first-octet time lags core time the most, that is the latency
compensation limit (1,536 ns), the receive pipeline (64 ns), the servo
error (16 ns) and a few cycles of the mirror, about 1,650 ns. The hold of
4,096 ns, counted from the swap's core time, covers it with margin, and a
commit accepted at its end may rebuild the old bank's close table while
mPackets that started before the swap are still being received.

16.6 Registers
--------------

The window of port ``p`` starts at 0x10000 + 0x1000 x ``p``. Every offset is
acknowledged, unassigned offsets read 0 and ignore writes. Accesses to GATES,
INTERVAL and START wait for a free cycle of the list bank, behind the tracker
and the phase search.

The following table lists the registers.

======  ===========  ====  ===========  ==========================================
Offset  Name         Type  Reset        Description
======  ===========  ====  ===========  ==========================================
0x000   CTRL         RW    0x00000000   bit 0 ENABLE
0x004   STATUS       RO/   0x00000000   see below
                     W1C
0x008   COMMIT       WO    n/a          bit 0: commit the admin list
0x010   LIST_LEN     RW    0x00000000   admin entries, 1 to 1,024
0x014   BASE_NS      RW    0x00000000   base time, ns
0x018   BASE_SEC_LO  RW    0x00000000   base time, seconds [31:0]
0x01C   BASE_SEC_HI  RW    0x00000000   base time, seconds [47:32]
0x020   CYCLE        RW    0x00000000   cycle time, ns
0x024   EXTENSION    RW    0x00000000   cycle time extension, ns
0x028   CHANGE_NS    RW    0x00000000   change time, ns
0x02C   CHANGE_SEC   RW    0x00000000   change time, seconds [31:0]
        _LO
0x030   CHANGE_SEC   RW    0x00000000   change time, seconds [47:32]
        _HI
0x040   INDEX        RW    0x00000000   [9:0] entry, bit 16 reads the
                                        operational bank instead of the admin
0x044   GATES        RW    n/a          write: gates for the next INTERVAL
                                        write, 0xFF after reset; read: gates of
                                        the entry, undefined until the entry
                                        is written
0x048   INTERVAL     RW    n/a          write: stores GATES and the interval at
                                        INDEX of the admin bank and adds one to
                                        INDEX; read: interval of the entry
0x04C   START        RO    n/a          start phase of the entry (after a build)
0x060   OPER_LEN     RO    0x00000000   operational entries
0x064   OPER_CYCLE   RO    n/a          operational cycle time
0x068   OPER_EXT     RO    n/a          operational extension
0x06C   OPER_BASE    RO    n/a          anchor of the operational list, linear
        _LO/HI                          ns (0x070 holds [63:32])
0x074   CHANGE_LO    RO    n/a          ``E`` of the last armed change, linear
0x078   CHANGE_HI    RO    n/a          ns [31:0] and [63:32]
0x07C   CURRENT      RO    0x00000000   [9:0] entry, bit 16 bank, bit 17 list
                                        running, as the tracker (64 ns ahead)
======  ===========  ====  ===========  ==========================================

The following table lists the bits of STATUS.

=======  =========  ====  ==================================================
Bits     Name       Type  Description
=======  =========  ====  ==================================================
0        BANK       RO    operational bank
1        PENDING    RO    a change is armed
2        BUSY       RO    a commit is being computed
3        LIST_ERR   RO    the operational list breaks a rule of 2.2
4        REFUSED    W1C   a request was refused; writing 1 also clears
                          REFUSALS
5        RUNNING    RO    a list is operational
6        ADMIN_ERR  RO    the last built list breaks a rule of 2.2
7        OVERRUN    W1C   a lookup found no record (16.2.3)
8        LATE       W1C   a record was written after its time
31:16    REFUSALS   RO    refused requests, saturating
=======  =========  ====  ==================================================

17 Preemption Tracker
=====================

Each port has one preemption tracker in the core clock domain. It takes the
port's receive entries beside the record builder, together with the traffic
class from the header parser and the gate states from the gate mirror, and
judges every mPacket against the rules of IEEE 802.3br. It never delays or
removes an mPacket. Its decisions join the port's events, and its result joins
the end event of every mPacket.

The tracker keeps two contexts. The express context holds the mPacket in
progress, from its START entry to its END entry: its kind, its first-octet
time, the preemption handling mode it adopted and the decisions already made
on its START entry. The preemptable context holds the one open preemptable
frame: its frame number, the fragment count that its next continuation must
carry, the first-octet time of its start fragment, its traffic class, and the
classes whose gates have closed since its last fragment ended.

The tracker builds on the receiver's classification (5.3) and check result
(5.4). It reads the kind, frame number, fragment count and code error flag from
the START entry, and the check result, length and code error flag from the END
entry. It never reads the SMD octets or recomputes a CRC.

17.1 Timing
-----------

The tracker's outputs follow the per-port analysis timing. Its decision for an
entry appears on ``tw_kind`` and ``tw_oct`` exactly ``ISL_PT_LAT`` (8) core
cycles after the cycle in which the entry is taken from the receive FIFO. Both
are 0 for an entry with no decision. A decision made on a START entry is timed
at the first data octet, so its ``tw_oct`` is 0. A decision made on an END
entry is timed at the last data octet, so its ``tw_oct`` is the octet count of
the END entry less one (0 for an END entry that holds no octet).

For every END entry, ``pt_valid`` pulses once, ``ISL_PT_LAT`` cycles after the
entry, with ``pt_data``. The tracker takes the gate mirror's per-entry outputs
in the cycle ``ISL_GATE_LAT`` after the entry, ``pg_data`` in the cycle
``ISL_GATE_LAT`` after the END entry, and ``pc_class`` in the cycle
``ISL_PARSE_LAT`` after the END entry, as those units give them.

17.2 Preemption handling mode
-----------------------------

The tracker follows the port's preemption handling bit (PORT_CTRL bit 1)
and its minimum fragment lengths (17.9). It takes the applied values at
every configuration apply and adopts them at the START given by the rule of
adoption (Islander-TSN Microarchitecture, section 2.4), the same START at
which the header parser and the record builder adopt theirs. That mPacket
and every later one are judged under the new values. After a reset the
tracker behaves as though an apply of the reset values with key 0 were
pending.

With preemption handling off, the tracker makes no decision. An express mPacket
completes a frame, and any other kind does not. An mPacket that adopts
preemption handling off closes the open preemptable frame, as the receiver
does (5.4).

17.3 Decisions
--------------

With preemption handling on, the tracker makes the decisions in the following
table. Each decision kind is one bit of ``tw_kind`` (``ISL_PK_*``). Every
decision is taken against the preemptable context as it stands before the
entry.

================  ===  =====  ==================================================
Kind              Bit  Entry  Condition
================  ===  =====  ==================================================
START_OPEN        0    START  a start mPacket while a preemptable frame is open
CONT_NO_OPEN      1    START  a continuation while no preemptable frame is open
CONT_FRAME        2    START  a continuation whose frame number differs from
                              that of the open frame
FRAG_COUNT        3    START  a continuation of the open frame whose fragment
                              count differs from the expected count
SHORT             4    END    a start or continuation that ends with check
                              result mCRC and is shorter than MIN_FRAG
SHORT_FINAL       5    END    a continuation that ends with check result FCS
                              and is shorter than MIN_FINAL
GATE_CLOSE        6    START  a continuation that resumes the open frame, where
                              the gate of the frame's class was closed at some
                              instant during the preemption (17.5)
GATE_RESUME       7    START  a continuation that resumes the open frame while
                              the gate of the frame's class is closed at its
                              first data octet
================  ===  =====  ==================================================

CONT_NO_OPEN, CONT_FRAME and FRAG_COUNT exclude each other, in that order of
precedence. A continuation resumes the open frame when none of the three is
decided. The expected count is 0 after a start fragment and the previous
count plus one, modulo 4, after a continuation, so the wrap from 3 to 0 is in
sequence. A fragment count that skips a value, including the wrap with one
continuation missing (3 followed by 1, or 2 followed by 0), is decided as
FRAG_COUNT.

LINE entries make no decision and leave both contexts unchanged. DATA entries
other than the END entry make no decision.

The lengths are the mPacket's length, data and check octets included, as the
END entry gives it. A start, continuation or verify mPacket whose length stays
below 64 is also flagged runt by the receiver.

17.4 Fragments and frames
-------------------------

At the END entry of every mPacket the tracker updates the preemptable context
and decides whether the mPacket completes a frame. The following table gives
the outcome with preemption handling on. A continuation is resuming when it
resumed the open frame at its START entry (17.3), and breaking otherwise.

=====================  ============  ==========================  =========
mPacket                Check result  Preemptable context         Frame end
=====================  ============  ==========================  =========
express                any           unchanged                   yes
verify, respond        any           unchanged                   yes
bad SMD                any           unchanged                   no
start                  mCRC          opened with this frame      no
start                  other         closed                      yes
resuming continuation  mCRC          open, count advanced        no
resuming continuation  other         closed                      yes
breaking continuation  mCRC          opened with this frame      no
breaking continuation  other         closed                      no
=====================  ============  ==========================  =========

A context opened by a start expects fragment count 0, and one opened by a
breaking continuation expects that continuation's count plus one. The frame
number is that of the mPacket. The first-octet time of the frame is that of the
start fragment, or of the breaking continuation that opened the context. The
frame's class is ``pc_class`` of the mPacket's END, and each later fragment of
the frame replaces it, because the parser describes a fragmented frame as far
as it has been received.

A start mPacket closes the open frame at its START entry, and a breaking
continuation closes it at its START entry, because neither can resume it. A
frame that closes without a final fragment with check result FCS is counted as
abandoned (17.9).

A start or resuming continuation that ends with check result FCS, bad or none
completes its frame, and the end event then carries the frame's own first-octet
time. Units that count frames act on frame ends only, so a fragmented frame is
counted once, at its final fragment, with the time of its start fragment, and a
frame that ends with bad check octets is counted once with its check result.
A breaking continuation never completes a frame, because the frame it belongs
to was not seen from its start.

17.5 Gates during a preemption
------------------------------

A preemption lasts from the last octet of the open frame's latest fragment to
the first data octet of the continuation that resumes it. The tracker gathers
the gate states of all eight classes over that span from the gate mirror:

* ``gw_gap`` of the START entry of every mPacket that follows the fragment, up
  to and including the resuming continuation, which covers every gap between
  mPackets;
* ``pg_data`` field CLOSED_IN of every mPacket between the fragment and the
  continuation (express, verify, respond or bad SMD), which covers the time
  that they occupy.

GATE_CLOSE is decided when the gathered states show the frame's class closed.
GATE_RESUME is decided when ``gw_open`` of the continuation's START entry shows
the class closed at its first data octet. The class is the frame's class
(17.4). Both are decided on resuming continuations only. A continuation that
resumes a gate that closed and opened again during the preemption gives
GATE_CLOSE alone, and a continuation that resumes into a closed gate normally
gives both.

The tracker takes ``gw_gap``, ``gw_open`` and CLOSED_IN exactly as the gate
mirror gives them (Islander-TSN Microarchitecture, section 6.4), so the edges of each span
follow the gate mirror's definitions.

17.6 Verify and respond
-----------------------

A verify or respond mPacket is good when all of the following hold:

* its length is 64 octets;
* its first 60 data octets are 0x00;
* its check result is mCRC;
* neither its START nor its END entry carries the code error flag.

Good and other verify and respond mPackets are counted (17.9). They make no
decision, and every verify or respond mPacket completes a frame of its own
(17.4).

17.7 Results
------------

The following table gives the fields of ``pt_data``.

========  ============  =====================================================
Bits      Field         Meaning
========  ============  =====================================================
7:0       KINDS         every decision of the mPacket, START and END entries
8         FRAME_END     the mPacket completes a frame (17.4)
15:9      reserved      0
95:16     FIRST_TIME    first-octet time of the frame's first mPacket, for a
                        start or resuming continuation, or of the mPacket
                        itself otherwise, in monotonic time
========  ============  =====================================================

An END entry with no START entry before it, which the receive FIFO never
delivers, gives a result with every field 0.

17.8 Relation to the receiver's fragment break
----------------------------------------------

The receiver flags a continuation as fragment break when it does not resume
the receiver's own open frame (5.4), and the tracker's preemptable context
follows the same rules. In normal operation, therefore, a continuation has
FRAG_BREAK set exactly when the tracker decides one of CONT_NO_OPEN, CONT_FRAME
and FRAG_COUNT, and the decision gives the reason. START_OPEN, the length and
gate decisions have no counterpart in the receiver.

The two contexts can differ for the following reasons, and the tracker then
keeps to its own:

* a core reset clears the tracker's context but not the receiver's, so the
  first continuation after it gives CONT_NO_OPEN without FRAG_BREAK;
* a reset of the receive domain closes the open frame in both, because the
  receiver returns to reset and the tracker closes its context on the
  receive FIFO's port reset indication (17.10), so the next continuation
  gives CONT_NO_OPEN with FRAG_BREAK;
* a resuming continuation whose END entry is lost (17.10) closes the tracker's
  context, while the receiver may have kept its frame open;
* the receiver and the tracker adopt preemption handling at the same mPacket in
  normal operation, but after a reset of one side alone the receiver's mode can
  differ. A START entry then carries the receiver's mode in its preemption bit,
  which the tracker does not use.

17.9 Registers
--------------

The tracker of port ``p`` serves offsets 0x05000 + 0x400 x p to 0x05000 + 0x400
x p + 0x3FF of the register space. Every word in that range answers, and a word
with no register reads 0 and ignores writes. The following table lists the
registers, with offsets from the start of the port's range.

=======  ===============  ====  ============  ===========================================
Offset   Name             Type  Reset         Description
=======  ===============  ====  ============  ===========================================
0x000    MIN_FRAG         RW    0x00000040    [13:0] minimum length of a non-final
                                              fragment, octets, shadowed
0x004    MIN_FINAL        RW    0x00000040    [13:0] minimum length of a final
                                              fragment, octets, shadowed
0x040    MIN_FRAG_APL     RO    0x00000040    [13:0] applied value of MIN_FRAG
0x044    MIN_FINAL_APL    RO    0x00000040    [13:0] applied value of MIN_FINAL
0x080    STATE            RO    0x00000000    preemptable context, live (see below)
0x100    CNT(0) to        RO    0x00000000    counters, 32 bits each (see below)
         CNT(14)
=======  ===============  ====  ============  ===========================================

MIN_FRAG and MIN_FINAL are shadowed. An apply copies them into the applied
copies, and the tracker adopts those at the START entry that adopts the apply
(17.2). The reset values are the minimum mPacket length of IEEE 802.3br. A
non-final fragment of 64 octets carries 60 octets of the frame and its mCRC,
and a larger value checks a transmitter's added fragment size. A value of 0
turns the check off.

The following table gives the fields of STATE.

======  =========  ====================================================
Bits    Field      Meaning
======  =========  ====================================================
0       PREEMPT    preemption handling in use
1       OPEN       a preemptable frame is open
3:2     FRAME      frame number of the open frame
5:4     EXPECT     fragment count that its next continuation must carry
10:8    CLASS      traffic class of the open frame
======  =========  ====================================================

The counters are 32 bits wide and wrap. They count from reset and cannot be
written. Counter ``k`` is at offset 0x100 + 4k. The following table lists them.

=====  ==============  =========================================================
Index  Name            Counts
=====  ==============  =========================================================
0      START_OPEN      START_OPEN decisions
1      CONT_NO_OPEN    CONT_NO_OPEN decisions
2      CONT_FRAME      CONT_FRAME decisions
3      FRAG_COUNT      FRAG_COUNT decisions
4      SHORT           SHORT decisions
5      SHORT_FINAL     SHORT_FINAL decisions
6      GATE_CLOSE      GATE_CLOSE decisions
7      GATE_RESUME     GATE_RESUME decisions
8      FRAGMENTS       continuations received with preemption handling on
9      ASSEMBLED       frames completed by a resuming continuation with check
                       result FCS
10     ABANDONED       open frames closed in any other way: by a start, by a
                       breaking continuation, by preemption handling turned
                       off, by a resuming continuation with check result bad
                       or none, by a lost END entry, or by a port reset (17.10)
11     PREEMPTING      express mPackets whose START entry finds a preemptable
                       frame open
12     VERIFY_OK       good verify mPackets (17.6)
13     RESPOND_OK      good respond mPackets
14     VR_BAD          verify and respond mPackets that are not good
=====  ==============  =========================================================

An event decided on an entry taken in cycle ``c`` is included in a counter
read from cycle ``c + ISL_PT_LAT`` on.

A register access is executed in the first cycle in which ``rb_valid`` is high
with an address in the port's range and ``rb_ack`` of this tracker is low.
``rb_ack`` and the read data follow in the next cycle. A read returns the value
in the execution cycle, and a write takes effect at its end. A read of an
applied copy in the cycle of ``cfg_apply`` returns the value before the apply.

17.10 Lost ends and resets
--------------------------

An mPacket whose END entry never arrives (it was closed as truncated, Capture
Records, section 6.7)
gives no result from the tracker. The tracker notices it at the next START
entry. If the lost mPacket was a resuming continuation, the open frame is
closed and counted as abandoned. An express mPacket lost in a preemption leaves
the frame open, and the time it occupied is not gathered for GATE_CLOSE.

A reset of the port's receive domain reaches the tracker as the receive
FIFO's port reset indication, which lasts several core cycles while the
FIFO presents no entry. The tracker closes the open preemptable frame at
once, counts it as abandoned, and forgets the mPacket in progress, which
gives no result. A continuation that follows is decided CONT_NO_OPEN, so it
never completes a frame, and its FIRST_TIME is its own first-octet time.
The indication is delayed with the entries, so a count it causes is
visible from ``ISL_PT_LAT`` cycles after its first cycle.

A core reset clears both contexts, the counters and the outputs, and sets the
registers to their reset values. Entries taken in the last ``ISL_PT_LAT``
cycles before the reset give no output. An access on the register bus in the
first cycle after the reset ends is served. While the tracker is in reset it
acknowledges no access.

18 Events and Event Lane
========================

18.1 Design
-----------

Every port has an event builder in the core clock domain. It takes the
receive entries as the record builder takes them, together with the results of
the header parser, the gate mirror and the preemption tracker, and turns them
into events. An event names one instant, the time of the octet that decided it,
and the decisions made there. Four trigger inputs give events of their own.
The event lane orders the events of the four ports and the trigger inputs by
time and hands them, with a watermark token, to the trigger sequencers, the
statistics unit and the latency correlator in the same cycle. FRER (section
20) lies beside the lane. It prefetches the rows of analyzed frame ends while
they wait in the lane, holds them there until the reads of their rows have
issued, and gives the sequencers a verdict for every analyzed frame end two
cycles after the lane presents it.

18.2 Event Builder
------------------

18.2.1 Events
~~~~~~~~~~~~~

The builder gives an entry event for every START entry and every DATA entry of
an open mPacket in which at least one decision is made, and an end event for
every mPacket. The following table lists the decisions of an entry.

================  ================================  ==========================
Decision          Source                            Field of the entry event
================  ================================  ==========================
Comparators       ``pw_cmp``, octet ``pw_oct``      ``ISL_EV_CMP``
Gate              ``gw_kind``, octet ``gw_oct``     ``ISL_EV_GATE``
Preemption        ``tw_kind``, octet ``tw_oct``     ``ISL_EV_PRE``
Code error        DATA: ``ISL_RXD_WCODE``, octet    ``ISL_EV_ERR`` bit
                  ``ISL_RXD_WCODE_OCT``. START:     ``ISL_FILT_CODE_ERR``
                  ``ISL_RXS_CODE_ERR``
================  ================================  ==========================

An entry event of DATA entry ``k`` is timed at octet ``8k + j`` (design
Islander-TSN Microarchitecture, section 6.2), where ``j`` is the highest octet among the decisions made in the
entry. An entry event of a START entry is timed at the first data octet,
whatever octets the units report. LINE entries and entries outside an mPacket
give no event.

The gate mirror decides CLOSED and GUARD on DATA entries only, at the first
octet of the mPacket sent while the gate of its class is closed. A gate that
is closed at the first data octet is therefore decided at octet 0 of the first
DATA entry, never on the START entry, and that entry's event is timed at the
highest octet among all its decisions. For example, a comparator that matches
at octet 3 of the same entry times the event, and the gate decision with it,
at octet 3. When the entries of an mPacket are not taken in consecutive
cycles, the class can be unknown at the deciding entry. The decision is then
made by the first DATA entry that knows the class, at its octet 0, at most
two entries after the deciding octet.

The end event carries ``ISL_EV_END`` and the error classes of the mPacket in
``ISL_EV_ERR``, in the bit order of the capture filter (section 6.7): check
bad, giant, runt, fragment break, bad preamble, truncated and bad SMD. The
code-error class stays 0 in an end event, because every code error already has
an entry event at its own octet, and the mPacket's CODE_ERR flag is carried in
``ISL_EV_CODE_ERR``. The comparator, gate and preemption fields of an end event
are 0. The end payload is filled as the following table gives.

========================  ==================================================
Field                     Value
========================  ==================================================
``ISL_EV_TIME``           time of the mPacket's last data octet, or of the
                          first data octet when it has none, and never
                          earlier than the entry event of the END entry
``ISL_EV_FIRST_TIME``     the tracker's first time when its result marks a
                          frame end, else the mPacket's first-octet time
``ISL_EV_WIRELEN``        length of the END entry, or the octets received
                          for a truncated mPacket
``ISL_EV_KIND``, flags    from the START and END entries
``ISL_EV_TRUNC``          the mPacket was truncated
``ISL_EV_UNLOCKED``       the START entry carried the unlocked flag
``ISL_EV_FRAME_END``      frame-end bit of the tracker's result
``ISL_EV_PH``             ``ph_data``, 0 without ``ph_valid``
``ISL_EV_PG``             ``pg_data``, 0 without ``pg_valid``
``ISL_EV_PT_KINDS``       kinds of the tracker's result
========================  ==================================================

An mPacket is truncated by the rule of the record builder (section 6.7): when
``s_rx_src_reset`` is seen, or after 2,304 cycles without an entry. The core
cycle before the one in which the rule fires stands for its END entry, and the
units' results are expected at their latencies after that cycle. A truncated
mPacket's end event is timed at its last received octet.

18.2.2 Timing
~~~~~~~~~~~~~

Every event is ready in cycle ``ISL_ANL_LAT`` (13) after its entry, the cycle
in which ``ph_data`` of an END entry arrives. An event leaves in that cycle
when the builder's queue is empty, else in order behind the queue. The entry
event of an END entry leaves ahead of its end event. The queue holds four
events. At line rate with frames of 64 octets or more it holds at most two, and
an event that finds it full is dropped and counted.

18.3 Trigger Inputs
-------------------

Each of ``trig_in[3:0]`` passes through a two-flop synchronizer. A rising edge
gives one trigger-input event with its bit set in ``ISL_EV_TIN``. Edges of
several inputs in one cycle share one event. The input must stay high and low
for at least two core cycles.

The event is timed at the start of the core cycle that ended with the clock
edge at which the first synchronizer flop captured the new level. That is the
``core_time`` of three cycles before the cycle in which the event is presented,
taken from a delay line, so no subtraction is made and a slewed clock is
followed exactly. The resolution is one core cycle. An edge at time ``e`` is
stamped with a time ``s`` where ``s <= e < s + 2.56`` ns, or
``s - 2.56 <= e < s`` ns when the first flop resolves a change only at the next
edge. Each input's rising edges are counted (TIN_COUNT). Edges are taken from
the third core clock edge after the core reset ends, so an input that is
already high when the reset ends gives no event.

18.4 Event Lane
---------------

18.4.1 Sources and queues
~~~~~~~~~~~~~~~~~~~~~~~~~

The lane has five sources: ports 0 to 3 and the trigger inputs (source 4). Each
source has a queue of 32 events. The key of an event is its time followed by
its source number, so events with equal times leave in port order with the
trigger inputs last. A source delivers at most one event per core cycle. Its
events are expected in non-decreasing time, and an event that breaks this order
is raised as section 18.4.3 gives.

18.4.2 Release rule
~~~~~~~~~~~~~~~~~~~

The lag of the lane is ``L_evt`` plus the largest ``cfg_latcomp`` of the four
ports, so that an event stamped with a port's latency compensation reaches
the lane before it is due. The lag of cycle ``n`` follows ``cfg_latcomp`` of
cycle ``n - 4``. A lower lag is taken at once. A higher lag grows by at most
2.5 ns per cycle, less than ``core_time`` advances, so the bound never moves
backwards.

The bound of cycle ``n`` is ``core_time`` of cycle ``n - 1`` minus the lag of
cycle ``n - 1``, or 0 while that difference is negative. Let ``c`` be the
first core cycle whose ``core_time`` is at or after ``t`` plus the lag, for an
event of time ``t``. The bound of cycle ``c + 1`` is then at or above ``t``.

The lane decides in every cycle. An event arrives in the cycle in which its
source presents it, is checked in that cycle (18.4.3) and can be released from
the next cycle on. Each cycle the lane releases up to two events from each
source and up to five in all, and the released events are exactly the lowest
keys at or below the bound among all queued events, so the output never
decreases in key. An event released in cycle ``d`` is presented in cycle
``d + 2``. An event of time ``t`` is therefore presented in cycle ``c + 3``
when it arrived no later than cycle ``c``. It waits longer only while more
than five events of lower or equal key are due, while two events of its own
source with lower keys leave, or while another source holds three or more
due events of lower key, of which only two can leave in the cycle. When the
lag is lowered, every event that falls due at once leaves at up to five per
cycle, so the wait rises for a while (16 cycles were measured after a 50 ns
step at line rate).

The lane releases nothing in the first three cycles after the core reset
ends, while its bound is first formed, so an event that is due in those
cycles is presented in the sixth cycle after the reset at the earliest.
The first bound after the reset is formed from the lag at reset only when the
reset lasts at least two cycles, which the reset synchronizer's three cycles
give.

An analyzed frame end (section 20.2.1) needs its stream's row in FRER. It is
held while the ``row_ok`` bit of its queue entry is clear, and in the cycle
after its arrival whatever that bit holds, because the bit can still carry the
value left by the entry's previous event. While a candidate is held, no event
of a higher key leaves, so the output stays in key order. An analyzed frame end
therefore leaves no earlier than two cycles after its arrival, and the cycles
it is held count as wait for it and for every event of a higher key that is
due.

18.4.3 Late events
~~~~~~~~~~~~~~~~~~

An event that arrives in cycle ``b`` is on time when its time ``t`` satisfies
``B < t <= T``, where ``B`` is the bound of cycle ``b`` and ``T`` is
``core_time`` of cycle ``b - 1``. Any other event is late. An event below
``B`` arrived too late for its place in the order. An event above ``T`` was
stamped after the core time of its arrival, which happens after a core reset
alone while the ports still stamp with their old time, and it would otherwise
hold its queue for as long as it lies in the future.

A late event has its time raised to ``B``. An event whose time, after that
step, lies below the newest event still queued from its own source is raised
to that event's time. A port gives such an event when a raised LATCOMP takes
effect. Both kinds carry ``ISL_EV_LATE`` and are counted in EVL_LATE. A late
event is presented in cycle ``b + 3`` when nothing of lower key waits, and a
late analyzed frame end in cycle ``b + 4`` or later, as its ``row_ok`` allows. Its
raised time is at or above every key already released and every key queued
ahead of it in its source, so the output stays in order.

18.4.4 Watermark token
~~~~~~~~~~~~~~~~~~~~~~

Each output cycle carries one watermark token (``ISL_EV_WM`` set, time only).
Every event presented in that cycle or later has a time at or above the
token's time, and tokens never decrease. The token presented with the events
released in cycle ``d`` is the lower of the bound of cycle ``d`` and the
lowest key queued at the start of cycle ``d``. The token is a lower limit for
the events of its own cycle, so its time can lie below theirs. A window that a
sequencer judges against a token can never be preceded by an event still in
flight.

18.4.5 Output interface
~~~~~~~~~~~~~~~~~~~~~~~

The following table lists the lane's output, which the trigger sequencers,
the statistics unit, the latency correlator and FRER take in the same cycle.
The interface has no backpressure. ``ISL_EV_FRER`` is 0 in every lane event,
because the verdicts reach the sequencers on a bus of their own (section 19).

=================  ======  ==================================================
Signal             Width   Description
=================  ======  ==================================================
``m_ev_valid``     5       slot valid, slots filled from slot 0
``m_ev_data``      5x480   events in key order, slot 0 first, up to two of
                           one source
``m_wm_valid``     1       token valid, high in every cycle after warm-up
``m_wm_data``      132     token, ``ISL_EV_WM`` set and ``ISL_EV_TIME``
=================  ======  ==================================================

A trigger-input event carries only the common part, and its end payload is 0.

The lane also tells FRER which queue entry every event takes and leaves, so
that FRER can fetch the rows of analyzed frame ends while they wait. The
following table lists these signals. Every output is a flop. An arrival is
given in the cycle after the queue takes the event, and a release in the
cycle after the release decision, one cycle ahead of the event's slot on
``m_ev_*``.

==================  ======  ==================================================
Signal              Width   Description
==================  ======  ==================================================
``m_arr_valid``     5       source ``k`` took an event (a dropped event gives
                            none)
``m_arr_index``     5x5     queue entry of that event
``m_arr_row``       5       the event is an analyzed frame end (20.2.1), never
                            set for the trigger inputs
``m_arr_handle``    5x12    ``ISL_PH_HANDLE`` of the event, 0 for the trigger
                            inputs
``m_rel_valid``     5       output slot ``j`` of the next cycle's batch is
                            filled, slots filled from slot 0
``m_rel_source``    5x3     source of slot ``j``
``m_rel_index``     5x5     queue entry of slot ``j``
``s_row_ok``        5x32    input, bit ``32k + i`` set lets the analyzed frame
                            end in entry ``i`` of source ``k`` leave
==================  ======  ==================================================

A full queue takes no event in a cycle in which it releases one, so an entry
released in one cycle is refilled in the next cycle at the earliest.

18.4.6 Constants
~~~~~~~~~~~~~~~~

The following table gives the constants of the lane.

====================  ===========  ============================================
Constant              Value        Reason
====================  ===========  ============================================
``L_evt``             68 ns        latency from the deciding octet to the lane
                                   (section 18.5), with 3.5 ns to spare
Lag rise              2.5 ns       largest rise of the lag per cycle
Output latency        3 cycles     from cycle ``c`` to the output
Releases per cycle    2 per        up to five in all
                      source
Queue depth           32           events per source
Key width             34 bits      every queued key lies within the lag of the
                                   bound, below 2^33 units (131 us)
====================  ===========  ============================================

The queue of a port holds its events from their arrival to their release.
That span is the lag less the port's own arrival latency, so a port whose
LATCOMP lies far below the largest one holds more events. At line rate with a
decision in every entry, no event is lost while the largest LATCOMP exceeds
the smallest by no more than 50 ns. A larger spread can lose events at a full
queue, which EVL_DROPS counts.

18.5 Latency Budget
-------------------

18.5.1 Deciding octet to the lane
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following table gives the worst time from an event's own time to the start
of the cycle in which its builder presents it, with LATCOMP at 0.

=============================================  ==========  =========
Step                                           Cycles      ns
=============================================  ==========  =========
deciding octet to the last octet or ending     --          2.56
character of its entry
port time against core time, locked            --          0.50
receiver, pins to FIFO write                   6 receive   15.36
receive FIFO, write to take                    3           7.68
entry to event, ``ISL_ANL_LAT``                13          33.28
builder queue and receive FIFO backlog         2           5.12
total                                                      64.50
=============================================  ==========  =========

An event is presented in cycle ``c + 3`` when it arrived no later than cycle
``c``, so the lag must be at least 64.50 ns plus the port's LATCOMP for
on-time release. With ``L_evt`` at 68 ns and the largest LATCOMP in the lag,
every event of the budget is on time.

18.5.2 Event to trigger decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer decides at most ``L_evt + LATCOMP + 2.56 x (9 + W)`` ns after
the event's time, where LATCOMP is the largest of the four ports and ``W`` the
lane wait in cycles. The 9 cycles are the quantization of ``c`` (one), the lane
output (three) and the sequencer (five). FRER gives its verdicts beside the
lane and adds no cycle, so the bound holds for every event class, analyzed
frame ends included.

The following table gives the decision latency with LATCOMP at 0.

==============================================  ===  ==========
Case                                            W    ns
==============================================  ===  ==========
event presented with no wait                    0    91.04
event that waits one cycle in the lane          1    93.60
event that waits two cycles in the lane         2    96.16
==============================================  ===  ==========

The default trigger delay of 100 ns is met while LATCOMP stays at or below
8.9 ns for an event that does not wait, and at or below 6.4 ns for one that
waits one cycle. Later decisions are late firings (19.2.5).

18.6 TRIGGER Marker Order
-------------------------

No record at or after a trigger's time may reach the capture packer ahead of
its TRIGGER marker. A record of time ``t`` is presented no earlier than the
cycle whose ``core_time`` is ``t + D_rec + 12.8`` ns (the five-cycle delay of
the record lane). An event of time ``t`` is due in a cycle ``c`` whose
``core_time`` lies below ``t + L_evt + LATCOMP + 2.56`` ns, with LATCOMP the
largest of the four ports. The lane presents it in cycle ``c + 3 + W`` and the
sequencers decide five cycles later, so a notice on it reaches the packer no
later than cycle ``c + 12 + W``: one cycle for the notice and up to three
while other sequencers' notices leave first (19.2.6). That cycle's
``core_time`` lies below ``t + L_evt + LATCOMP + 2.56 x (13 + W)`` ns. A late
event adds no time, because its raised time lies at or above the bound. The
notice therefore arrives before the first such record when

``LATCOMP <= D_rec + 12.8 - L_evt - 2.56 x (13 + W)`` ns.

``D_rec`` is 192 ns, so the marker order holds while LATCOMP stays at or below
100.9 ns for ``W`` up to 1. The longer ``D_rec`` adds 64 ns of
wait to every record, 245 octets per port at the worst record rate of
30.6 Gb/s, which the 32 KiB record buffer absorbs.

18.7 Registers
--------------

The lane answers offsets 0x06000 to 0x060FF of the trigger window and leaves
the rest of the window to the trigger sequencers. It acknowledges every access
in its range one cycle after it sees it, and keeps ``rb_ack`` and ``rb_rdata``
at 0 otherwise. Counters are 32 bits wide, wrap, and are cleared by the core
reset. Writes to read-only registers are acknowledged and ignored.

The following table lists the registers.

=========  ==============  ====  ===========  ==================================
Offset     Name            Type  Reset        Description
=========  ==============  ====  ===========  ==================================
0x06000    EVL_LATE        RO    0x00000000   late events, both kinds of
                                              section 18.4.3
0x06004    EVL_DROPS       RO    0x00000000   events lost at a full lane queue
0x06010    EVL_PEAK0       RW    0x00000000   [5:0] highest occupancy of the
                                              port 0 queue; a write sets it to
                                              the present occupancy
0x06014    EVL_PEAK1       RW    0x00000000   as EVL_PEAK0, port 1
0x06018    EVL_PEAK2       RW    0x00000000   as EVL_PEAK0, port 2
0x0601C    EVL_PEAK3       RW    0x00000000   as EVL_PEAK0, port 3
0x06020    EVL_PEAK_TIN    RW    0x00000000   as EVL_PEAK0, trigger inputs
0x06024    EVB_PEAK        RO    0x00000000   [2:0], [10:8], [18:16], [26:24]
                                              highest builder queue occupancy
                                              of ports 0 to 3
0x06030    TIN_COUNT0      RO    0x00000000   rising edges of ``trig_in[0]``
0x06034    TIN_COUNT1      RO    0x00000000   rising edges of ``trig_in[1]``
0x06038    TIN_COUNT2      RO    0x00000000   rising edges of ``trig_in[2]``
0x0603C    TIN_COUNT3      RO    0x00000000   rising edges of ``trig_in[3]``
0x06040    EVL_L_EVT       RO    0x00440000   ``L_evt``, unsigned 16.16 ns,
                                              without LATCOMP
0x06050    EVB_DROPS0      RO    0x00000000   events lost at the builder queue
                                              of port 0
0x06054    EVB_DROPS1      RO    0x00000000   as EVB_DROPS0, port 1
0x06058    EVB_DROPS2      RO    0x00000000   as EVB_DROPS0, port 2
0x0605C    EVB_DROPS3      RO    0x00000000   as EVB_DROPS0, port 3
=========  ==============  ====  ===========  ==================================

A write to EVL_PEAKn in the cycle of a queue change sets the register to the
occupancy after that change.

19 Trigger Sequencers
=====================

19.1 Design
-----------

``isl_trigger_seq`` holds four trigger sequencers of eight stages each. Every
sequencer watches the event lane, moves through its stages as events match
them, and on its last stage computes a fire time of event time plus a
programmed delay. Output ``trig_out[i]`` is asserted in the first core cycle
whose ``core_time`` is at or after that fire time, and the capture packer is
given a notice that places a TRIGGER record in the ring and can stop the
capture. Every time held by the unit is monotonic time, so a step of PTP time
between two stage events changes neither a window nor a fire time.

The unit takes up to five events and one watermark token in every core cycle
and processes them in lane order at that rate. The events of a cycle (a batch)
arrive in slots 0 to 4 in (time, port) order, and the token follows them. The
token is a lower limit for every later event and may lie below the events of
its own batch. The stage logic is built so that a decision on slot ``k`` sees
the state left by slot ``k - 1`` of the same cycle, for all four sequencers at
once.

19.2 Operation
--------------

19.2.1 Stages
~~~~~~~~~~~~~

Each stage matches one event class. The following table gives the classes and
the event field each one tests.

=====  =======  ==============  ===========================================
CLASS  Name     Event field     Port mask applied
=====  =======  ==============  ===========================================
0      CMP      ``EV_CMP``      yes
1      PRE      ``EV_PRE``      yes
2      GATE     ``EV_GATE``     yes
3      FRER     FRER verdict    yes
4      ERR      ``EV_ERR``      yes
5      TIN      ``EV_TIN``      no, trigger inputs have no receive port
6, 7   none     --              the stage never matches
=====  =======  ==============  ===========================================

An event matches a stage when it is not a watermark item, its port is set in
the stage's port mask (except for TIN), and the class field ANDed with the
stage's MASK is not zero. Fields narrower than 16 bits are tested against the
low bits of MASK.

The FRER verdict of an event is not carried in the lane event, whose
``EV_FRER`` field the unit ignores. FRER gives it on ``s_vd_valid`` and
``s_vd_kinds`` in the second cycle after the lane presents the batch, one bit
of ``s_vd_valid`` and four bits of ``s_vd_kinds`` (in ``EV_FRER`` order) per
slot. A slot whose ``s_vd_valid`` bit is clear has the verdict 0.

A stage counts matching events. The event whose count reaches the stage's
threshold (COUNT, where 0 counts as 1) completes the stage. The sequencer then
enters the next stage with its count at zero, and the completing event becomes
the reference of the new stage. When the completed stage is the last stage
(CTRL.LAST), the sequencer fires (19.2.4) instead.

19.2.2 Windows and timers
~~~~~~~~~~~~~~~~~~~~~~~~~

A stage entered by a completion can have a window or a timer (SCTRL.MODE),
measured from its reference ``r`` with the stage's TIME ``T`` in whole ns.

* Window (MODE 1): an event at time ``t`` is judged by the stage while
  ``t <= r + T``. The window expires at the first event or watermark token
  whose time is above ``r + T``. The sequencer then enters the stage given by
  SCTRL.JUMP with its count at zero and no reference, and an event that caused
  the expiry is judged against that stage.
* Timer (MODE 2): events with ``t < r + T`` are ignored. Events at or after
  ``r + T`` are judged as usual.

Stage 0, a stage entered by a jump and a stage entered at the arm have no
reference, so their MODE has no effect. Windows are judged only against event
and token times, never against ``core_time``, so an expiry cannot overtake an
event still in flight. A token below the reference, such as the token of the
batch that holds the reference event, expires nothing. With all ports idle,
the watermark tokens alone expire a window.

19.2.3 Values taken at entry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A stage takes its threshold, its TIME and its MODE from the configuration in
force for the event that entered it (for a jump caused by a token, the
configuration in force after the cycle's events). The jump target, the class,
the masks and CTRL.LAST are taken from the configuration in force for each
event. An arm enters stage 0 with the active configuration of that moment. An
apply is active in every sequencer by the time APPLY_STATUS.BUSY clears
(section 10.7), so an arm written after that takes the new values.

19.2.4 Firing
~~~~~~~~~~~~~

The fire time is ``F = t + DELAY`` in monotonic time, with ``t`` the time of
the completing event and DELAY in whole ns (reset value 100). The sequencer
disarms at the completing event, so it fires at most once per arm.

The decision cycle is the fifth core cycle after the cycle in which the lane
presents the event. In that cycle ``F`` is first compared with ``core_time``.
``trig_out[i]`` is asserted from the first cycle after the decision cycle whose
``core_time`` is at or after ``F``, for WIDTH cycles (0 counts as 1). Each
cycle compares ``F`` with the ``core_time`` of the next cycle, which the time
base computes a cycle ahead, so the edge lands in that cycle whatever the
increment or slew.

19.2.5 Late firings
~~~~~~~~~~~~~~~~~~~

A firing is late when ``core_time`` in its decision cycle is already at or
after ``F``. ``trig_out[i]`` is then asserted in the next cycle, the notice has
its late flag set, and LATE counts it. With DELAY at 100 ns, no firing is late
while the largest LATCOMP stays at or below 8.9 ns and the deciding event does
not wait in the lane (section 18.5.2).

LAT_MAX holds the largest decision latency seen, which is ``core_time`` in the
decision cycle minus the event time, in whole ns rounded down, taken over every
event (not watermark items) that the unit processes. It saturates at
0xFFFFFFFF. Any write to LAT_MAX clears it.

19.2.6 Notices
~~~~~~~~~~~~~~

Every firing gives one notice on ``m_fire_*``, first presented in the cycle
after the decision cycle, six cycles after the lane presented the event. Notices
waiting in the same cycle leave one per cycle, earliest event time first and
the lower sequencer first on equal times, so a notice waits at most three more
cycles.

19.2.7 Arm and disarm
~~~~~~~~~~~~~~~~~~~~~

Writing a 1 to bit ``i`` of ARM arms sequencer ``i`` at stage 0. Writing a 1 to
bit ``i`` of DISARM disarms it. Both are commands, not shadowed settings. A
command applies to the events presented in the cycle in which it is executed
(the cycle before ``rb_ack``) and later. That is the first cycle of the access
unless the write is held by a configuration apply (19.3). An ARM is refused
while the sequencer's previous firing is still owed (notice not yet sent,
output not yet asserted, or pulse not yet finished), which STATUS.BUSY shows.
A DISARM does not cancel a firing that has been decided.

19.3 Configuration apply
------------------------

Every stage register and the sequencer's CTRL, DELAY and WIDTH are shadowed.
Software writes the shadow copies. At ``cfg_apply`` the shadow copies of all
four sequencers become the applied copies. They become active for the first
event whose time in ns is at or above ``cfg_key``, or from the batch after the
first watermark token at or above ``cfg_key``, whichever comes first in lane
order. The switch is exact within a cycle's batch: the events ahead of that
event use the previous values. A token that makes the apply active leaves its
own batch and its own window expiries on the previous values. The lane
presents a token in every cycle, and its time trails ``core_time`` by the
lane's lag (section 18.4.2) and wait, which the settling time of section 10.7
exceeds. An apply that arrives before the previous one has become active
replaces it. After reset the unit behaves as though an apply with key 0 were
pending. POST_COUNT is not shadowed and drives ``cfg_post_count`` from the
cycle after the write.

An apply takes the shadow copies as they are in the cycle of ``cfg_apply`` and
is seen by the events that the lane presents in that cycle and later. A write
to the unit that arrives in the cycle of ``cfg_apply`` or in the cycle after it
is executed and acknowledged up to two cycles later, so it is never part of that
apply. Reads are never held.

19.4 Reset
----------

A core reset disarms every sequencer, returns every register to its reset
value, clears the counters and LAT_MAX, and drops every owed firing and notice.
``trig_out`` is low from the first clock edge in reset. The unit takes an event
and answers a register access in the first cycle after the reset ends.

19.5 Registers
--------------

19.5.1 Register map
~~~~~~~~~~~~~~~~~~~

The unit answers offsets 0x06100 to 0x06FFF of the trigger window. Every access
in that range is acknowledged, and unassigned offsets read 0 and ignore writes.
Offsets 0x06000 to 0x060FF belong to the event lane, and the unit leaves
``rb_ack`` and ``rb_rdata`` at 0 for them. Every register is 32 bits wide.

The following table gives the global registers.

==========  ===========  =====  ===========  ==========================================
Offset      Name         Type   Reset        Description
==========  ===========  =====  ===========  ==========================================
0x06100     ARM          WO     0x00000000   [3:0] arm sequencer i
0x06104     DISARM       WO     0x00000000   [3:0] disarm sequencer i
0x06108     STATUS       RO     0x00000000   [3:0] armed, [7:4] busy (19.2.7)
0x0610C     FIRES        RO     0x00000000   firings, 32 bits, wraps
0x06110     LATE         RO     0x00000000   late firings, 32 bits, wraps
0x06114     LAT_MAX      RC     0x00000000   worst decision latency, ns; a write clears
0x06118     POST_COUNT   RW     0x00000000   records kept after a triggered stop (19.6.3)
==========  ===========  =====  ===========  ==========================================

Sequencer ``q`` (0 to 3) has the registers in the following table at
0x06200 + 0x100 x ``q``.

=======  ===========  =====  ===========  ==============================================
Offset   Name         Type   Reset        Description
=======  ===========  =====  ===========  ==============================================
+0x00    CTRL         RW S   0x00000000   [2:0] LAST stage, [8] STOP enable
+0x04    DELAY        RW S   0x00000064   fire delay, ns
+0x08    WIDTH        RW S   0x00000010   [15:0] output pulse width, core cycles
+0x0C    STATE        RO     0x00000000   [2:0] stage, [4] armed, [5] busy
+0x10    EVENT_LO     RO     0x00000000   last firing's event time, ns [31:0]
+0x14    EVENT_HI     RO     0x00000000   last firing's event time, ns [63:32]
+0x18    FIRE_LO      RO     0x00000000   last fire time, ns [31:0]
+0x1C    FIRE_HI      RO     0x00000000   last fire time, ns [63:32]
+0x20    FIRE_FRAC    RO     0x00000000   [15:0] fraction of both times, [16] late
=======  ===========  =====  ===========  ==============================================

Stage ``s`` (0 to 7) of sequencer ``q`` has the registers in the following
table at 0x06240 + 0x100 x ``q`` + 0x10 x ``s``. Type S marks a shadowed
register, which reads back its shadow copy.

=======  ===========  =====  ===========  ==============================================
Offset   Name         Type   Reset        Description
=======  ===========  =====  ===========  ==============================================
+0x0     MATCH        RW S   0x00000000   [2:0] CLASS, [7:4] port mask, [31:16] MASK
+0x4     COUNT        RW S   0x00000001   [15:0] threshold
+0x8     TIME         RW S   0x00000000   window or timer length, ns
+0xC     SCTRL        RW S   0x00000000   [1:0] MODE (0 none, 1 window, 2 timer),
                                          [6:4] JUMP stage
=======  ===========  =====  ===========  ==============================================

19.6 Capture side
-----------------

19.6.1 TRIGGER records
~~~~~~~~~~~~~~~~~~~~~~

Every notice places one TRIGGER record (TYPE 4, 32 octets) in the ring. The
record is placed in lane order ahead of the first record whose monotonic time
is at or after the event time and ahead of the first time-step marker whose
instant is after it. Every record below the event time and every time-step
marker at or below it therefore precede the TRIGGER record, and every record
at or above the event time follows it. The record is admitted, waits and is
dropped like a copied record of 4 words (section 8.4), and PK_MARKERS counts
it when placed.

EPOCH and the record time (FRAC and word 1) keep the order of the ring. EPOCH
is the epoch in force at the record's place in lane order, and the record
time is the event time converted with the offset of EPOCH. The event and fire
times in words 2 and 3 are converted with the offset of the event epoch, which
is the epoch that a record of the event's own monotonic time carries, and
which word 3 gives. The event epoch equals EPOCH in every record that is not
LATE. The following table gives the words of the record.

======  =======  ============================================================
Word    Bits     Content
======  =======  ============================================================
0       21:20    PORT: sequencer
0       26       LATE: the notice was placed behind its place (19.6.4)
0       63:48    FRAC of the record time
1       63:0     record time, linear ns in EPOCH
2       63:0     fire time ``F``, linear ns in the event epoch
3       0        the firing was late (19.2.5)
3       1        this record started a triggered stop (19.6.3)
3       7:4      event epoch
3       31:16    FRAC of the event time and of ``F``
3       63:32    DELAY, ``F`` minus the event time in ns
======  =======  ============================================================

Other bits are 0. The event time in linear ns of the event epoch is word 2
minus bits 63:32 of word 3. The fraction of ``F`` equals that of the event
time, because DELAY is in whole ns.

``trig_out`` asserts at the monotonic time ``F`` (19.2.4), and the PTP time of
the firing is ``F`` plus the offset in force at ``F``. A step between the event
and the firing changes that offset after the record was written, so software
finds it from the time-step markers (8.3) of the epochs after the event
epoch, in ring order. Starting with ``f`` = word 2 and its fraction, for each
such marker with instant ``s`` (its word 1) and offset change ``D`` (its word
2), ``f`` becomes ``f + D`` when ``f + D >= s``, and the walk stops at the first
marker for which this does not hold. The final ``f`` is the linear time of the
firing. For a record that is not LATE these markers follow it in the ring. The
following table gives an example with an event at 1,000 ns, DELAY 100 and a
step 50 ns after the event, all in the event epoch.

============  =================  ===============  ======================
Step ``D``    Marker ``s``       ``f + D``        Linear time of firing
============  =================  ===============  ======================
+500 ns       1,550              1,600            1,600 ns
-500 ns       550                600              600 ns
============  =================  ===============  ======================

A step at 1,150 ns instead lies after ``F``, so ``f + D`` stays below ``s`` and the
firing is at 1,100 ns.

19.6.2 Notice latency
~~~~~~~~~~~~~~~~~~~~~

A notice reaches the packer six core cycles after the lane presents its
deciding event, plus up to three cycles when several sequencers decide
together.
The packer takes it into an eight-entry queue in the cycle it is presented,
and compares the queue head with the item in its intake stage in the next
cycle. A head that no lane item reaches is placed when the record lane passes
it (7.3). Up to eight notices wait for their place. A notice that finds the
queue full is lost and counted in PK_DROPS and PK_DROP_OCTETS (section 8.11).

19.6.3 Triggered stop
~~~~~~~~~~~~~~~~~~~~~

In capture mode 1 (triggered stop), the first TRIGGER record of a sequencer
with CTRL.STOP set that is placed while the capture is enabled starts the
post-trigger count. The POST_COUNT lane records that follow it in lane order
are handled as usual, placed or dropped, and a STOPPED record then follows at
once. From the STOPPED record on, capture is stopped as in section 8.6 of the
capture chapter: the open buffer is closed with flag bit 1, and every later
lane item, TRIGGER records included, is dropped into the pending marker with
SOURCE 3. The stop holds until software clears the capture enable. When the
enable is set again, the marker is written first. Time-step markers do not
count, and a second stop trigger while the count runs or capture is stopped
starts nothing. Clearing the capture enable while the count runs abandons the
count. Capture then stops as in section 8.6, a STOPPED record not yet placed is
dropped into the pending marker like any other lane item, and after the enable
is set again a new stop trigger starts a new count. In the other modes TRIGGER
records are placed and capture goes on. The host ring keeps the history before the trigger when the DMA runs with
OVERWRITE set.

The following table gives the STOPPED record (TYPE 5, 32 octets). Its record
time is that of the last record counted, or the TRIGGER record's time when
POST_COUNT is 0, converted with the offset of EPOCH. Word 3 keeps the epoch of
the stopping TRIGGER record's event, given in word 2, because a step can fall
inside the post-trigger count.

======  =======  ============================================================
Word    Bits     Content
======  =======  ============================================================
0       21:20    PORT: sequencer of the stopping trigger
0       63:48    FRAC of the record time
1       63:0     record time, linear ns in EPOCH
2       31:0     POST_COUNT in force at the trigger
2       35:32    event epoch of the stopping trigger (19.6.1)
3       63:0     event time of the stopping trigger, linear ns in the epoch
                 of word 2 bits 35:32
======  =======  ============================================================

Other bits are 0.

19.6.4 Late notices
~~~~~~~~~~~~~~~~~~~

A notice whose place in lane order has already passed (a record at or after
its event time, or a time-step marker after it, left the packer's intake
stage before the notice arrived) is placed at once with word 0 LATE set. Its
record time is raised to the time of the item that the packer handled just
before it, as for a late lane item (7.5), so the ring stays in order. Its
event epoch is EPOCH, or the epoch before EPOCH when the event lies before
the last time-step marker. This cannot happen while the record lane's
``D_rec`` exceeds the event lane latency plus the notice latency of 7.2.

20 FRER Analyzer
================

20.1 Design
-----------

``isl_frer`` runs the IEEE 802.1CB vector recovery algorithm for 4,096 streams
beside the event lane, on the core clock. It does not discard frames and holds
no events. It counts, for every stream, the frames and octets that the stream
carries, the frames that a recovery function would pass, and the duplicates,
losses, reordered frames, rogue frames and resets it sees. It gives the trigger
sequencers a verdict for every analyzed frame end of a lane batch, two cycles
after the lane presents the batch, so that a trigger can fire on it.

The unit reads the state of every stream that an analyzed frame end will need
while the frame end still waits in the lane. Hints come from the stream table
responses and the parser results of the four ports, and from the lane's
arrivals. The rows are held in a row table of 32 entries. The lane holds an
analyzed frame end until the unit reports, through a row-ready flag per lane
queue entry, that the read of its row has issued. When the lane releases a
batch, stage G takes the rows of its analyzed frame ends from the table, and
stages V1 and V2 decide the verdicts and the new rows of the whole batch as
though its frame ends were applied one by one in slot order. The new rows are
written back into the table.

Each stream has one row in a state memory and one row in a counter memory.
Both are single-port memories of 4,096 rows with their own address and
enable. State rows move between the row table and the state memory through an
eight-row write-back buffer. The counts of every counted frame end and the
counter part of every command are applied later, in lane order, by the counter
pipeline (20.4.1). Any sequence of frames and software commands on one stream
is therefore applied exactly in order.

20.2 Events
-----------

20.2.1 Frame ends that are counted and analyzed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An event in a valid slot is a frame end when ``ISL_EV_END`` and
``ISL_EV_FRAME_END`` are both set. A frame end is counted when its parser
result has ``ISL_PH_HIT`` set, whatever its R-TAG and check result. The stream
is ``ISL_PH_HANDLE``, the frame's length is ``ISL_EV_WIRELEN``, and the frame's
time is the nanosecond part of ``ISL_EV_TIME`` (bits [79:16]).

A counted frame end is analyzed when its classification key also has
``ISL_CKEY_RTAG`` set and ``ISL_EV_CHECK`` equals ``ISL_CHK_FCS``. Its sequence
number is ``ISL_PH_RSEQ``. A counted frame end that is not analyzed updates
only FRAMES, OCTETS and UPDATED of its stream (20.3.4). It leaves the recovery
state unchanged and is not held for a verdict.

Every other event, including header events and frame ends without a handle,
is neither counted nor analyzed. An analyzed frame end that arrived in the lane
during the walk (20.6.3), or that found no row-table entry (20.4.5), is not
analyzed either and gives no count request. The global counts in section 20.5.1
record why a frame end was not analyzed.

20.2.2 Verdict
~~~~~~~~~~~~~~

The verdict of an analyzed frame end (``m_vd_kinds``, four bits per slot)
holds the following bits. At most one of DUPLICATE, OUT_OF_ORDER and ROGUE is
set. LOST can be set only alone.

===  ============  =====================================================
Bit  Name          Set when
===  ============  =====================================================
0    DUPLICATE     the frame counted as a duplicate (20.3.3)
1    LOST          the frame counted one or more lost sequence numbers
2    OUT_OF_ORDER  the frame counted as out of order
3    ROGUE         the frame counted as rogue
===  ============  =====================================================

A frame taken by take-any, or one that advances the window by exactly one with
nothing lost, has a zero verdict. ``m_vd_valid`` is set for a slot only when it
held an analyzed frame end with a row. Every other slot has no verdict, and its
``m_vd_kinds`` bits are 0.

20.2.3 Lane interface
~~~~~~~~~~~~~~~~~~~~~

The lane reports every event that one of its five queues takes
(``s_arr_*``: queue index, handle, and whether it is an analyzed frame end) and
every event that it releases into a batch slot (``s_rel_*``: source and queue
index). Both are seen one cycle after the lane registers them. A batch is
presented on ``s_ev_*`` in the cycle after its releases are seen, with slot
``k`` holding the event released into slot ``k``. The unit keeps one of the
following codes for each of the 160 lane queue entries.

============  ================================================================
Code          Event
============  ================================================================
row           analyzed frame end with a row-table entry
none          any other event outside the walk
skipped       any event that arrived while the walk ran
overflow      analyzed frame end that found no row-table entry
============  ================================================================

Stage G decides from the code, not from the event's fields, whether a slot is
analyzed. A slot with the code skipped or overflow is neither analyzed nor
counted, and is counted in SKIPPED or OVERFLOW when it is a frame end with a
handle.

``m_row_ok`` bit ``32k + i`` belongs to queue entry ``i`` of source ``k``. It is
set for an analyzed frame end at the end of the cycle in which the read of its
row issues, or at the end of its lookup when its row is already in the table or
its read has already issued, and at once for the codes skipped and overflow.
The lookup is in the cycle in which the arrival is seen, so the flag is
visible in the next cycle at the earliest. It is cleared at the end of the cycle in
which the entry's release is seen. The lane must hold an analyzed frame end
while its flag is clear, and must not take a flag that is older than the
event's arrival.

For a batch presented in cycle ``p``, ``m_vd_valid`` and ``m_vd_kinds`` hold the
verdicts in cycle ``p + 2`` for one cycle. The unit never applies backpressure.

20.3 Recovery
-------------

20.3.1 Stream state
~~~~~~~~~~~~~~~~~~~

Each stream holds the following state.

==============  =====  ==============================================================
Field           Bits   Meaning
==============  =====  ==============================================================
SEQ             16     recovery sequence number ``R``, the highest number passed
HISTORY         128    bit ``i`` set when sequence number ``R - i`` (mod 2^16) has
                       been received
TAKE_ANY        1      the next analyzed frame is taken whatever its number
FILL            8      1 to 128, the number of window positions at or after the
                       take-any frame
LAST            64     monotonic ns of the last frame that passed
TIMEOUT         32     reset timeout in units of 1,024 ns, 0 to use the global value
==============  =====  ==============================================================

The reset timeout is judged on the frame's own time, which is monotonic
(Islander-TSN Microarchitecture, section 2.3), so a step of PTP time never
makes a stream look idle. ``core_time`` is not needed and is not used.

20.3.2 Reset timeout
~~~~~~~~~~~~~~~~~~~~

When an analyzed frame arrives with TAKE_ANY clear, the effective timeout ``T``
is TIMEOUT, or GLOBAL_TIMEOUT when TIMEOUT is 0. If ``T`` is not 0 and
``t - LAST >= T x 1,024 ns`` (``t`` the frame's time in ns), the stream is
reset: RESETS is incremented by one, TAKE_ANY is set, and the frame is then
handled as below. A ``T`` of 0 disables the timeout. There is no sweep. A
stream that receives no frame is never reset, and is reset by its next frame.

20.3.3 Frame handling and counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let ``d`` be ``(s - R) mod 2^16`` read as a signed 16-bit number, for a frame
with sequence number ``s``. The frame is handled by the first matching row of
the following table. "Passed" means that PASSED is incremented and LAST is set
to the frame's time.

====  =================================  ==================================================
Case  Condition                          Effect
====  =================================  ==================================================
1     TAKE_ANY set                       passed; ``R = s``, HISTORY has bit 0 alone set,
                                         FILL = 1, TAKE_ANY cleared
2     ``d >= 128`` or ``d <= -128``      ROGUE + 1, state unchanged
3     ``d = 0``, or ``-128 < d < 0``     DUPLICATE + 1, state unchanged
      and HISTORY bit ``-d`` set
4     ``-128 < d < 0``, bit ``-d``       passed; OUT_OF_ORDER + 1, bit ``-d`` set
      clear
5     ``0 < d < 128``                    passed; window advanced by ``d``, LOST + ``n``
====  =================================  ==================================================

Advancing the window by ``d`` shifts HISTORY up by ``d`` positions, sets bit 0,
sets ``R = s`` and sets FILL to the smaller of FILL + ``d`` and 128. The ``d``
positions that leave the window are positions ``128 - d`` to 127 of the old
HISTORY. ``n`` is the number of them whose bit is clear and whose position is
below the old FILL. A position at or above FILL holds a sequence number from
before the take-any frame, which the stream was never known to carry, so it is
never counted as lost. An out-of-order frame at such a position is still passed
and counted in case 4, and FILL does not change.

Every analyzed frame increments exactly one of PASSED, DUPLICATE and ROGUE, so
their sum is the number of analyzed frames of the stream since it was last
cleared. FRAMES less that sum is the number of counted frame ends that were not
analyzed. A frame ahead of the window by more than one is not counted as out
of order, and the sequence numbers it skips are counted as lost only when they
leave the window.

20.3.4 Counters and snapshot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each stream has eight 64-bit counters that wrap at 2^64, a snapshot copy of
each, and UPDATED, the time of the last counted frame end. The following table
lists the counters.

=====  ============  ==========================================================
Index  Counter       Counts
=====  ============  ==========================================================
0      PASSED        analyzed frames that passed (20.3.3)
1      DUPLICATE     analyzed frames counted as duplicates
2      LOST          sequence numbers counted as lost
3      OUT_OF_ORDER  analyzed frames passed out of order
4      ROGUE         analyzed frames counted as rogue
5      RESETS        resets by the timeout (20.3.2)
6      FRAMES        counted frame ends, analyzed or not
7      OCTETS        WIRELEN of the counted frame ends
=====  ============  ==========================================================

Every counted frame end adds its counts and then sets UPDATED to its time.

The statistics unit arms a snapshot with a one-cycle ``snap_valid`` and a key
``K`` in monotonic ns. The key replaces any earlier key. When a counted frame
end with time ``t >= K`` finds ``UPDATED < K``, the eight live values are
copied to the snapshot copies before the frame end is applied. A snapshot read
(20.5.1) returns the copies when ``UPDATED >= K`` and the live values
otherwise, so a stream not updated since the key reads its live values. Before
the first key, snapshot reads return the live values. The key takes effect for
the requests that reach stage C of the counter pipeline (20.4.1) from the
cycle after the pulse. The statistics
unit arms a key before any event at or after it can reach the unit, which the
lane's lag provides.

20.3.5 Software commands on a stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following table lists the commands. A command acts on one stream, in the
order given in section 20.4.3.

====  ===========  ====================================================================
Code  Command      Effect
====  ===========  ====================================================================
1     READ         copies the stream's state, UPDATED and its eight live counters,
                   or their snapshot view when CMD.SNAP is set, into the RES registers
2     CLEAR        sets TAKE_ANY, clears SEQ, HISTORY, FILL and LAST, clears the live
                   counters, the snapshot copies and UPDATED, and keeps TIMEOUT
3     SET_TIMEOUT  sets TIMEOUT to TIMEOUT_ARG, and changes nothing else
====  ===========  ====================================================================

A read takes the whole row at one instant, so the two halves of a 64-bit RES
register, and all of them together, belong to the same update.

20.4 Pipeline
-------------

20.4.1 Stages
~~~~~~~~~~~~~

The verdict and the new state of an analyzed frame end are decided beside the
lane, and its counts are applied later by the counter pipeline, which has the
counter memory to itself. Counted frame ends and the counter part of every
command enter one request queue of 32 entries, in the order given in 20.4.3.
A request carries the stream, the frame's time and WIRELEN, its outcome
(20.3.3) and its lost count. One request is issued per cycle and passes the
following stages, one per cycle.

=====  =====  =====================================================================
Cycle  Stage  Work
=====  =====  =====================================================================
0      I      issue, read of the counter row at the stream handle
1      R      read data, forwarded from the youngest earlier update (20.4.2)
2      C      counters, snapshot copy, READ result
3      W      finished row held in the stage register, written into the
              write-back buffer at the end of the cycle
=====  =====  =====================================================================

The counter part of a row is final at the end of stage C. A counted frame end
that is not analyzed adds only to FRAMES and OCTETS and sets UPDATED. CLEAR
reads nothing and writes a cleared row. READ and SET_TIMEOUT write nothing
back.

The write-back buffer holds eight counter rows. A row for a stream that already
waits in the buffer replaces it in place, so the buffer holds at most one row
per stream. In a cycle with no issue the oldest row is written to the counter
memory, and it stays in the buffer until the end of that cycle. A request is
issued only while the rows in the buffer and the writing requests in stages R
to W number fewer than eight, so the buffer never overflows.

20.4.2 Forwarding
~~~~~~~~~~~~~~~~~

The counter row that a request uses is the result of the youngest earlier
request to the same stream that writes back, or the memory row when there is
none. While a request B is in stage R, the request issued one cycle before it
is in stage C and the one issued two cycles before it in stage W, and every
older one has entered the buffer or, through it, the memory. A row leaves the
buffer only in a cycle with no issue, so B's read and the buffer together
always hold the rows of those older requests.

B takes the row in stage R from the request in stage W when it is of the same
stream, or else from the buffer, or else from the memory. In stage C it takes
the row again from the request in stage W when that request is of the same
stream, which is then the request issued one cycle before it.

The following table gives, for an earlier request A of the same stream that
writes back, where B takes A's update, by the number of cycles between their
issues.

=======  =================================
Spacing  Counters
=======  =================================
1        in B's stage C, A in W
2        in B's stage R, A in W
3+       in B's stage R, buffer or memory
=======  =================================

Back-to-back updates to one stream need no stall.

20.4.3 Order of requests
~~~~~~~~~~~~~~~~~~~~~~~~

Counted frame ends are applied in lane order, batch by batch and slot by slot.
A command accepted from CMD first fetches its stream's row into the row table
like a hint, and then enters stage V1 as a sixth slot behind the batch that V1
holds in the first cycle after its row is ready, or alone when the lane
presents no batch. It is applied after every frame end of that batch and of
every batch presented before it, and before every later one. The order of a
command and the frame ends presented between its CMD write and its entry into
V1 is free, because it depends on when its row is ready. The counter part of a
command is final when its request leaves stage C, and STATUS.DONE is set from
the next cycle.

20.4.4 Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The verdicts of a batch presented in cycle ``p`` are given in cycle ``p + 2``
(20.2.3), at any load. Stage G runs in cycle ``p - 1``, V1 in ``p`` and V2 in
``p + 1``, and the count requests of the batch reach the request queue in
cycle ``p + 4``.

A hint seen in cycle ``r`` is looked up in ``r + 1``. A read that it queues
issues in ``r + 2`` at the earliest, and its row is in the row table from
``r + 4``. The state memory issues one read per cycle, in queue order, and the
reads of one lookup are queued with arrivals first, then hints in port order
with the stream table's hint of a port ahead of its parser hint, then the
command.

Each request reads its counter row and writes it back later through the
single-port counter memory. A run of requests to different streams therefore
sustains one request every two cycles once the buffer is full, and one per
cycle while rows merge in the buffer. Four ports of 64-octet frames bring 0.38
counted frame ends per cycle. A request waiting in the queue holds back no
event.

20.4.5 Row table and state memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The row table holds 32 rows with their handles. It is the newest copy of the
state of every stream it holds, and a row is looked for first in the table,
then in the state write-back buffer, then in the state memory. The hints of a
cycle (up to eight) are registered and looked up in the next cycle together
with the arrivals seen in that cycle (up to five) and a waiting command,
against the table and against each other, so that one stream gets one entry
however many of them carry it. A stream that misses takes a new entry, at most four in a cycle, in
the order of 20.4.4. The row comes from the write-back buffer when the buffer
holds the stream, which removes it from the buffer, and otherwise from a read
of the state memory. Read data reach the table two cycles after issue, and
only the entry that holds the stream and waits for them takes them.

An entry is held, and never replaced, while its row is not yet in the table,
for eight cycles after its last hint, while a lane queue entry with the code
row refers to it, while its stream's frame end or command is in stages G to
V2 or its row is being written back after V2, and while a command waits for
it. A new entry is taken among one candidate of each group of eight entries,
chosen in the cycle before among the entries that were not candidates then. A free entry goes first, then one whose row is
unchanged, then a changed one, and within each of these one not used since
the use bits were last cleared. The use bits are cleared when every valid
entry has been used. A changed row is replaced only while the write-back
buffer has a free place for it. A hint that gets no entry is dropped. An
arrival that gets none has the code overflow, and a command that gets none
tries again in the next cycle.

The state write-back buffer holds eight rows, and a row never waits in the
buffer while its stream is in the table. In a cycle with no read, the buffer
writes one row to the state memory, and the row leaves the buffer at the end
of that cycle.

20.5 Registers
--------------

20.5.1 Register map
~~~~~~~~~~~~~~~~~~~

The unit serves the window 0x07000-0x07FFF. Every access is acknowledged in
the cycle after it is first presented. Offsets below are relative to 0x07000,
and an offset not listed reads 0 and ignores writes.

======  ==============  ====  ============  ==========================================
Offset  Name            Type  Reset         Description
======  ==============  ====  ============  ==========================================
0x000   STATUS          RO    0x00000008    command and unit state (20.5.2)
0x004   CMD             WO    0x00000000    [1:0] code, [4] SNAP, [27:16] stream
0x008   TIMEOUT_ARG     RW    0x00000000    value for SET_TIMEOUT, 1,024 ns units
0x00C   GLOBAL_TMO      RW    0x001DCD65    global reset timeout, 1,024 ns units
                                            (2.000 s), 0 disables
0x010   KEY_LO          RO    0x00000000    snapshot key, ns [31:0]
0x014   KEY_HI          RO    0x00000000    snapshot key, ns [63:32]
0x020   RES_STREAM      RO    0x00000000    [11:0] stream, [16] SNAP of the last command
0x024   RES_SEQ         RO    0x00000000    [15:0] SEQ, [16] TAKE_ANY, [31:24] FILL
0x028   RES_TMO         RO    0x00000000    TIMEOUT
0x030   RES_HIST(i)     RO    0x00000000    HISTORY [32i+31:32i], i = 0 to 3,
                                            at 0x030 + 4i
0x040   RES_LAST_LO     RO    0x00000000    LAST [31:0]
0x044   RES_LAST_HI     RO    0x00000000    LAST [63:32]
0x048   RES_UPD_LO      RO    0x00000000    UPDATED [31:0]
0x04C   RES_UPD_HI      RO    0x00000000    UPDATED [63:32]
0x080   RES_CNT_LO(k)   RO    0x00000000    counter k [31:0], at 0x080 + 8k,
                                            k = 0 to 7
0x084   RES_CNT_HI(k)   RO    0x00000000    counter k [63:32], at 0x084 + 8k,
                                            k = 0 to 7
0x100   EVENTS          RO    0x00000000    events of the lane's batches
0x104   FRAMES          RO    0x00000000    frame ends analyzed
0x108   UNTAGGED        RO    0x00000000    frame ends without a handle or R-TAG
0x10C   BAD_CHECK       RO    0x00000000    frame ends with handle and R-TAG, FCS not good
0x110   SKIPPED         RO    0x00000000    frame ends with a handle that entered
                                            during the walk
0x114   OVERFLOW        RO    0x00000000    frame ends with a handle neither
                                            analyzed nor counted, for lack of a
                                            row-table entry or of request room
0x118   PEAK            see   0x00000000    peak occupancy of [7:0] row table,
                                            [15:8] request queue, [23:16] state
                                            write-back buffer, [31:24] counter
                                            write-back buffer; a write clears all four
======  ==============  ====  ============  ==========================================

The counter index ``k`` is given in 20.3.4. The RES registers hold the values
that the last READ captured, and CLEAR and SET_TIMEOUT leave them unchanged.
The global counts are 32 bits wide and wrap. A write of GLOBAL_TMO applies to
the analyzed frame ends that pass stage G from the cycle after the write, so
that one frame end is never judged with two values.

20.5.2 STATUS
~~~~~~~~~~~~~

The following table lists the bits of STATUS.

===  =========  ==========================================================
Bit  Name       Meaning
===  =========  ==========================================================
0    BUSY       a command waits for its row, or is in the verdict stages
                or the counter pipeline
1    DONE       the last accepted command has completed and RES is valid
2    REFUSED    the last CMD write with a code of 1 to 3 was refused
3    INIT       the memories are being cleared after reset
4    KEY_VALID  a snapshot key has been received since reset
===  =========  ==========================================================

A CMD write with code 0 does nothing. A CMD write with a code of 1 to 3 is
refused, and changes nothing but REFUSED, when BUSY or INIT is set in that
cycle. An accepted command clears REFUSED and DONE and sets BUSY. The command
takes TIMEOUT_ARG as it is in the cycle of the CMD write.

20.6 Special cases
------------------

20.6.1 Requests that meet on one stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The outcome when updates meet on one stream is fixed by the lane order and by
20.4.3. A CLEAR applied behind a frame end of the same stream erases that
frame's counts, and a frame end applied behind the CLEAR is taken by take-any.
Replicas that the lane releases in one batch are applied in slot order, and a
replica in the next batch sees the first one's update. A READ returns the
stream as every frame end and command applied before it left it.

20.6.2 Overload
~~~~~~~~~~~~~~~

The event lane can deliver five events in a cycle, and the counter pipeline
issues at most one request per cycle (20.4.4). A batch is admitted in stage V1
when the number of its valid events and its command does not exceed the room,
which is 32 less the queued requests and the requests of batches admitted
earlier that have not yet reached the queue. Every valid event is counted in
that check, so that it starts from flops. When a batch is not admitted, its
frame ends have no verdict, update no stream and, when counted, are counted in
OVERFLOW, and its command waits for a later batch. A row-table entry is not
found only while every candidate is held (20.4.5). Neither happens at the
rates of four 25 Gb/s ports.

20.6.3 Reset
~~~~~~~~~~~~

A core reset empties the row table, the side array of lane codes, the read
queue, stages G to C, the request queue, both write-back buffers and the
command register, and clears every row-ready flag. Updates in flight are lost,
and the walk writes a cleared row (TAKE_ANY set, everything else zero) to every
stream of both memories, one per cycle, for 4,096 cycles, while STATUS.INIT is
set. During the walk, hints are ignored, every arrival gets the code skipped
and its row-ready flag at once, and CMD writes are refused. A frame end that
arrived during the walk is counted in SKIPPED however late it is released, and
one that arrives after it is handled normally. GLOBAL_TMO returns to 2.000 s,
the key becomes invalid and every global count returns to 0. A register access
presented in the first cycle after reset is served.

21 Statistics
=============

21.1 Design
-----------

The statistics unit ``isl_stats`` keeps 64-bit counters of every port, of
every port and traffic class, and of the record path, with a snapshot copy of
each counter taken at a programmed PTP time. It runs on the core clock and
serves the register window 0x08000-0x08FFF.

Counters change in two ways. End events from the event lane carry a time and
update the port and class counters. The 32-bit
wrapping counters of the record builders, the packer, the record lane and the
event lane carry no time. The unit takes their values every cycle and adds
the change from the previous cycle, which extends them to 64 bits.

Every counter has one row of a 1R1W RAM of 166 words of 128 bits, the live
value in bits [63:0] and the snapshot copy in bits [127:64]. In front of the
RAM each row has an accumulator that sums its increments. A drain walks the
rows in turn and adds each accumulator into its row by read-modify-write, one
row per cycle. A software read of a counter takes the drain's slot for its own
row, so it reads the RAM word and the accumulator together. Up to five end
events per cycle, all of one port if the lane gives them so, are summed per
row before the accumulators, so the RAM sees one operation per cycle whatever
the event rate.

The read-modify-write pipeline has four stages (issue, RAM data, high halves,
write). A row operated on in any of the three cycles before an operation's
read is forwarded from the stage that holds it, the youngest first, so
operations on one row in consecutive cycles all count. The 64-bit addition is
split into a 32-bit low half and a carry into the high half in the next stage.

21.2 Counters
-------------

21.2.1 End event counters
~~~~~~~~~~~~~~~~~~~~~~~~~

An end event is a slot with ``s_ev_valid`` set, ``ISL_EV_END`` set and
``ISL_EV_WM`` clear. It updates the counters of the port in ``ISL_EV_PORT``
and of the traffic class in the TC field of the classification key in
``ISL_EV_PH`` (0 when the parser gave no key). Other slots are ignored. The
following table gives what each counter counts. An event adds 1 to a count
and WIRELEN to an octet counter.

=====  ==============  ===========================================================
Index  Counter         Counts end events with
=====  ==============  ===========================================================
0      FRAMES          FRAME_END set
1      OCTETS          any, adding WIRELEN
2      MPACKETS        any
3      FRAGMENTS       KIND start or continuation fragment
4      CHK_BAD         CHECK 0 (bad FCS or mCRC)
5      CODE_ERR        CODE_ERR set
6      GIANT           GIANT set
7      RUNT            RUNT set
8      FRAG_BREAK      FRAG_BREAK set
9      BAD_PRE         BAD_PRE set
10     TRUNC           TRUNC set
11     BAD_SMD         KIND bad SMD
12     NO_HANDLE       FRAME_END set and the HIT bit of ``ISL_EV_PH`` clear
13     LATE            ``ISL_EV_LATE`` set
14     UNLOCKED        UNLOCKED set
15     VERIFY          KIND verify or respond
=====  ==============  ===========================================================

The class counters of each port and traffic class are CL_FRAMES (end events
with FRAME_END set) and CL_OCTETS (WIRELEN of every end event). One end event
can update several counters, for example MPACKETS, OCTETS, FRAMES, CHK_BAD and
both class counters.

21.2.2 Extended input counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of the 26 input counters (five per record builder, four of the packer,
``merge_late_count`` and ``event_late_count``) has a 64-bit counter that adds
the change of the input from one cycle to the next, taken modulo 2^32. The
change is computed on the low 17 bits, so an input must change by less than
2^17 in one cycle. The extended counter therefore counts from 0 at reset
whatever value the input holds, and a wrap of the input is not visible in it.

21.2.3 Row map
~~~~~~~~~~~~~~

The following table gives the row of each counter. Rows not listed are
reserved.

===================  ==========================================================
Row                  Counter
===================  ==========================================================
16p + i              end event counter ``i`` of port ``p`` (21.2.1)
64 + 16p + 2c        CL_FRAMES of port ``p``, traffic class ``c``
64 + 16p + 2c + 1    CL_OCTETS of port ``p``, traffic class ``c``
128 + 8p + i         builder counter ``ISL_BLD_CNT_*`` ``i`` (0 to 4) of port ``p``
160 to 163           PK_RECORDS, PK_DROPS, PK_DROP_OCTETS, PK_MARKERS
164                  MERGE_LATE
165                  EVENT_LATE
===================  ==========================================================

21.3 Update Timing
------------------

Cycle ``n`` is the cycle in which an input is presented. An end event in cycle
``n``, and the change of an input counter from cycle ``n - 1`` to cycle ``n``,
are called the updates of cycle ``n``. They reach the accumulators at the end
of cycle ``n + 3``.

The drain visits every row at least once in 332 cycles, since a software
read delays it by one cycle at most every six cycles. The accumulators are 12
bits wide for end event counts and 26 bits for octet counters and extended
input counters, which holds five events of 16,383 octets or an input change of
2^17 - 1 in every cycle of that period.

The slots of one cycle must be in time order, slot 0 first, and the event
lane gives them so. The snapshot of the end event counters relies on that
order across cycles too.

21.4 Snapshot
-------------

21.4.1 Arming and the key
~~~~~~~~~~~~~~~~~~~~~~~~~

Software writes the snapshot time T in PTP form (SNAP_NS, SNAP_SEC_LO,
SNAP_SEC_HI) and then ARM. The unit converts T to linear nanoseconds
(seconds x 10^9 + nanoseconds) with a shift-and-add multiplier, and the key is
the linear time minus the offset in force. The key is valid, and
``snap_valid`` pulses, 23 cycles after the cycle in which the ARM write is
acknowledged. ARM discards any earlier snapshot, and until the new key is
valid every update counts before the snapshot. T should therefore be at least
1 us ahead of the current time, so that no end event at or after T reaches the
unit before the key is known.

The unit follows the time base's steps through the step hand-over. The offset
is 0 after reset, and a step takes effect in the cycle after ``core_time``
reaches its instant M, with ``step_offset`` and ``step_epoch`` captured in the
cycle of the instant. The key follows the rule of the scheduled actions
(section 4.3). A step whose instant M is at or below the key moves
the key to the later of M and T - O', where O' is the new offset. A step
whose instant is above the key leaves it. A backward step therefore moves the
key later by the size of the step, and a forward step that jumps over T puts
the key at M.

While a step is pending, the unit works out in advance the key that its
instant will put in force, so the new key is in use from the second cycle
after the first cycle whose ``core_time`` is at or after M. This is before any
update of that cycle is compared with the key. For a step handed over after
its instant has passed, the key changes at most 12 cycles after
``step_pending`` rises, and an input counter change within those cycles of the
key can fall on the wrong side.

Every new key, after an arm or a step, is presented on ``snap_key`` with a
one-cycle ``snap_valid``, so the FRER analyzer snapshots its stream counters
at the same key. The key is also readable in SNAP_KEY_LO and SNAP_KEY_HI.

21.4.2 Snapshot values
~~~~~~~~~~~~~~~~~~~~~~

The snapshot value of an end event counter counts the end events whose time
(``ISL_EV_TIME``, in whole nanoseconds) is below the key. The snapshot value
of an extended input counter counts the changes of the cycles whose
``core_time`` is below the key. The input counters carry no item time, so
their snapshot stands for the instant at which core time reached the
snapshot time. Note that a record or drop counted by a builder a few cycles
after its own time, or by the packer after the record lane's delay, can
therefore fall on the later side of the snapshot.

Each counter copies lazily. The first update of a row at or after the key
copies the live value, with the earlier updates of the same cycle, into the
snapshot copy before it applies. A snapshot read of a row not updated since
the key returns its live value, which then equals the snapshot value.

21.4.3 Status
~~~~~~~~~~~~~

The following table gives the status bits.

========  ===========  =============================================================
Bit       Name         Set when
========  ===========  =============================================================
0         ARMED        an ARM has been written since reset
1         KEY_VALID    the key of the last ARM is known
2         TAKEN        ``core_time`` has reached the key
3         COMPLETE     both lanes have passed the key
========  ===========  =============================================================

COMPLETE is set once the last watermark token (``s_wm_time``) and
``rec_release_time`` are both at or above the key, and the updates that came
before the token have reached the accumulators. From then on every snapshot
value is final. TAKEN and COMPLETE are evaluated against the key in force, so
a step that moves the key can clear them again before the new key is reached.
ARM clears TAKEN and COMPLETE.

21.5 Registers
--------------

21.5.1 Register map
~~~~~~~~~~~~~~~~~~~

Offsets are relative to 0x08000. Every offset of the window is acknowledged
one cycle after it is taken, and a counter low word four cycles after.
Unassigned offsets and reserved rows read 0, and writes to them and to RO
registers are ignored. Writes take the whole word.

==============  ===========  ====  ===========  ===============================================
Offset          Name         Type  Reset        Description
==============  ===========  ====  ===========  ===============================================
0x000           CMD          WO    0x00000000   [0] ARM, [1] CLEAR
0x004           STATUS       RO    0x00000000   section 21.4.3
0x008           SNAP_NS      RW    0x00000000   [29:0] snapshot time, nanoseconds
0x00C           SNAP_SEC_LO  RW    0x00000000   snapshot time, seconds [31:0]
0x010           SNAP_SEC_HI  RW    0x00000000   [15:0] snapshot time, seconds [47:32]
0x018           SNAP_KEY_LO  RO    0x00000000   key in force, ns [31:0]
0x01C           SNAP_KEY_HI  RO    0x00000000   key in force, ns [63:32]
0x200 + 8r      LIVE_LO(r)   RO    0x00000000   live value of row ``r``, [31:0]
0x204 + 8r      LIVE_HI(r)   RO    0x00000000   high word latched by the last low-word read
0x800 + 8r      SNAP_LO(r)   RO    0x00000000   snapshot value of row ``r``, [31:0]
0x804 + 8r      SNAP_HI(r)   RO    0x00000000   high word latched by the last low-word read
==============  ===========  ====  ===========  ===============================================

21.5.2 64-bit reads
~~~~~~~~~~~~~~~~~~~

A read of a low word (LIVE_LO or SNAP_LO) reads the whole 64-bit value,
returns bits [31:0] and latches bits [63:32] in one register shared by the
window. A read of any high word returns that latched value. Software reads a
counter's low word first and its high word next, and the pair is consistent
even when a carry into the high word happens between the two reads.

A low-word read returns the counter with every update of cycle ``rb_ack - 8``
and earlier, and none later. Its ``rb_ack`` comes four cycles after the cycle
in which the access is taken.

21.5.3 Clear
~~~~~~~~~~~~

CLEAR sets every live and snapshot value to 0 and discards every snapshot copy
already taken. The updates of cycle ``rb_ack - 3`` and earlier of the CMD
write are removed, and those of later cycles are counted. An armed snapshot
stays armed with the same key, and a counter updated after the clear at or
after the key copies again.

21.6 Where Requests Meet
------------------------

The following table gives the outcome where two requests meet on one counter.

==========================================  ==================================================
Requests                                    Outcome
==========================================  ==================================================
several slots of one cycle on one counter   all count, summed before the accumulator
updates in consecutive cycles               all count, summed in the accumulator
drain and software read of one row in       both count, forwarded in the pipeline, and the
consecutive cycles                          read sees every update up to ``rb_ack - 8``
update and drain of a row in one cycle      the drain takes the earlier updates, the update
                                            starts the next sum
first update at or after the key and drain  the drain writes the copy, the update counts
of the row in one cycle                     after it
CLEAR and updates in the same cycle         as section 21.5.3
ARM and updates in the same cycle           every update counts before the new snapshot
step instant before the key is derived      the key is derived with the offset in force
                                            when its computation starts
low-word read of another counter before     the high word read is that of the other counter
the high word
==========================================  ==================================================

21.7 Reset
----------

A core reset clears every counter and snapshot copy, the status, the snapshot
time registers and the offset, which starts at 0 with epoch 0. The RAM is not
cleared; a flag per row makes the first operation on it start from zero. The
register bus accepts an access in the first cycle after reset. The updates of
that first cycle are not counted, and counting starts with the second cycle.

22 Latency Correlator
=====================

The latency correlator measures the latency of a device under test between the
two ports of a tap pair. It observes the event lane's output and never
changes, delays or removes an event. A frame end from the ingress port of
a pair inserts the frame's key and first-octet time into a table. A frame end
from the egress port looks the key up, and a hit gives the latency, which is the
egress first-octet time minus the ingress first-octet time, both in monotonic
time. Each pair keeps a histogram of its latencies together with their minimum,
maximum, sum and count.

Because every time in the core is monotonic (Islander-TSN Microarchitecture, section 2.3), a step of PTP
time between a frame's ingress and its egress does not change its latency.

22.1 Frame ends and keys
------------------------

The correlator acts on an event only when ``ISL_EV_END`` and
``ISL_EV_FRAME_END`` are set, ``ISL_EV_WM`` is clear and ``ISL_EV_CHECK`` is 1
(FCS good). A preempted frame is therefore seen once, at its final fragment,
and ``ISL_EV_FIRST_TIME`` of that event is the first-octet time of its start
fragment. Other events are ignored, except that their times advance the stream
time (22.4) and adopt settings (22.7).

The port roles and pairs come from the applied port registers (interface
section 10.6) through ``cfg_role``, ``cfg_pair`` and ``cfg_pair_valid``. A frame
end takes part when its port has role 1 (ingress) or 2 (egress), the port's pair
is valid and the pair is enabled (CTRL.ENABLE). Each pair selects its key method
in CTRL.METHOD, as the following table gives. A frame end that takes part but
has no usable key is counted in SKIPPED and goes no further.

======  ===================  ====================================  ===========================
Method  Key                  Usable when                           Key bits
======  ===================  ====================================  ===========================
0       stream and sequence  ``ISL_PH_HIT`` and ``ISL_CKEY_RTAG``  {36 zeros, handle[11:0],
                                                                   R-TAG sequence[15:0]}
1       signature            ``ISL_PH_SIG_VALID``                  ``ISL_PH_SIG[63:0]``
======  ===================  ====================================  ===========================

An entry matches a lookup when its key, its method and its pair equal those of
the lookup.

22.2 Table
----------

The table holds 2,048 entries in two halves, called lanes. Each lane has two
banks of 128 rows of four ways. An entry holds a valid bit, the pair, the
method, the 64-bit key, the ingress first-octet time in units of 2^-8 ns
(bits [39:0] of its nanoseconds and bits [15:8] of its fraction) and its
deadline (22.4).

The hash input is the 66-bit value {pair, method, key}. Two CRC-16 are computed
over it, most significant bit first, with the register starting at zero, no
reflection and no final XOR: ``H0`` with polynomial 0x1021 and ``H1`` with
polynomial 0x8005. The key's row in bank 0 is ``H0[6:0]``, its row in bank 1
is ``H1[6:0]``. Its lane is the pair when both pairs are valid, and ``H1[15]``
when only one pair is valid. Each lane serves at most one pair's ingress and
egress ports in the first case, and half the keys of the single pair in the
second, so neither lane ever receives more than two frame ends per cycle.

Each lane performs one operation per cycle. An operation reads both bucket rows
of its key, decides, and writes back the rows it changed three cycles later. A
lane holds at most 512 live entries, so the table holds at most 1,024 frames
outstanding.

Every operation first retires the expired ways (22.4) of both its rows, counting
each in TIMEOUTS of the entry's pair. Then:

* A lookup takes the first live way whose entry matches, in the order bank 0
  ways 0 to 3, then bank 1 ways 0 to 3. A hit frees the way and is counted in
  HITS. A lookup without a hit is counted in MISSES.
* An insert is refused and counted in REFUSED_LIMIT when its lane holds 512
  live entries after the retirements. Otherwise it is refused and counted in
  REFUSED_FULL when neither row has a free way. Otherwise it is stored in the
  bank with more free ways (bank 0 on a tie), in its lowest free way, and
  counted in INSERTS.

Several live entries can hold the same key, for example identical frames under
the signature method. A lookup then takes the first in the order above, which is
not necessarily the oldest.

Each operation is compared with every operation of its lane between its read and
its write-back, and takes the row from the youngest of them. Any sequence of
operations on one bucket is therefore exact, and the outcome equals that of the
operations executed one at a time in stream order.

22.3 Latency
------------

A hit gives the latency ``L = (E - I) mod 2^48`` in units of 2^-8 ns, where
``E`` and ``I`` are the egress and ingress first-octet times in the entry's
format. When bit 47 of ``L`` is set the egress frame started before the ingress
frame. The hit is then counted in NEGATIVE and gives no sample. Every other hit
is one sample of its pair.

22.4 Timeout and scrubbing
--------------------------

The correlator keeps a stream time, the largest event time or watermark time
seen so far in nanoseconds. Times are compared in ticks of 1,024 ns (bits
[33:10] of the nanoseconds). An insert stores the deadline
``floor(I / 1024) + TIMEOUT``, where ``I`` is the ingress first-octet time and
TIMEOUT is the setting of its pair that the insert was adopted under. An entry
is expired at time ``T`` when ``floor(T / 1024)`` is above its deadline, so a
later change of TIMEOUT does not change the deadline of an entry already stored.
An operation judges every way at its own event time. An entry therefore expires
between ``TIMEOUT x 1,024`` and ``(TIMEOUT + 1) x 1,024`` ns after its
first-octet time, and a lookup later than that misses. TIMEOUT is at most
2^22 - 1 (about 4.29 s). Deadlines are compared modulo 2^24 ticks, so every
expired entry must be retired within 2^23 ticks (8.59 s) of its deadline, which
the scrubber ensures while the watermark advances.

In every cycle in which its operation queue is empty, a lane reads the next row
of both banks and retires the expired ways in them, judged at the stream time.
The scrubber visits every row of a lane once in 128 idle cycles. The stream time
it uses is never later than the time of an operation that is still to come, so
scrubbing never changes whether a lookup hits. It only decides when an expired
entry that no operation touches leaves the table and is counted.

An expired entry counts against the 512-entry limit of its lane until it is
retired. OUTSTANDING counts entries that are inserted and neither hit nor
retired.

22.5 Histogram and statistics
-----------------------------

Each pair has a histogram of 1,026 bins of 32 bits, which wrap. For a sample
``L`` and the pair's settings BASE and SHIFT, the bin is as follows.

==========================================  ===============
Condition                                   Bin
==========================================  ===============
``L < BASE``                                1024 (underflow)
``(L - BASE) >> SHIFT`` at least 1,024      1025 (overflow)
otherwise                                   ``(L - BASE) >> SHIFT``
==========================================  ===============

A bin is therefore ``2^SHIFT x 2^-8`` ns wide. Each sample also updates the
pair's count (64 bits), sum (64 bits, wraps), minimum and maximum (48 bits). With
no sample the minimum reads 0xFFFF_FFFF_FFFF and the maximum reads 0.

A lane gives at most one sample per cycle, and each pair's histogram takes one
per cycle through a queue of 16 samples. A sample that finds the queue full is
counted in HIST_DROPS. At the rated load (22.8) the queue never fills.

22.6 Snapshot and clear
-----------------------

A ``snap_valid`` pulse arms a snapshot at ``snap_key`` (monotonic ns) for both
pairs. Every bin and every statistic then shows, in its snapshot view, its value
over the samples whose egress event time is below the key. A bin or statistic
copies its live value to its snapshot copy at the first sample at or after the
key, before it applies that sample. A sample below the key that arrives after
that copy also updates the snapshot copy. One that has no sample at or after the
key shows its live value in its snapshot view. The snapshot is complete once the
stream time has passed the key. Before the first snapshot the snapshot view
equals the live view.

Writing 1 to bit ``p`` of CMD clears pair ``p``: its histogram bins, both views
of its statistics and its counters except OUTSTANDING. The clear and an armed
snapshot take effect between two samples of the histogram, after the samples
already in the histogram pipeline have been applied. Samples of frames that are
still in the lanes, which is at most about 40 cycles of traffic, are counted
after the clear.

Each clear or snapshot starts a walk of the pair's 1,026 bins in idle histogram
cycles, shown in STATUS. A clear written while the walk of its pair runs is
refused and sets the pair's bit in REFUSED. Two snapshots must be at least one
walk apart, which at the rated load is below 5 us. After reset the histograms
initialize for 1,026 cycles, and the table for 128 cycles. Samples and bin reads
wait meanwhile.

22.7 Settings
-------------

CTRL, TIMEOUT, HIST_BASE and HIST_SHIFT are shadowed, and the roles come from
the applied port registers. At every ``cfg_apply`` the correlator takes the
shadow values and the port roles into the one of its two banks that the apply
before did not fill, and shows them as its applied copy at offset 0x40 of the
pair group. Every frame end is judged wholly under the apply that the START of
its mPacket took in the receiver (5.8), with that apply's roles, method and
settings. An ingress and an egress frame end under different applies pair only
if their keys match, so a pair across an apply that changes its method is not
matched. Each operation and each sample keeps the settings of its apply until it
leaves the correlator, and the scrubber uses those of the last apply. After a
reset both banks hold the reset values.

22.8 Throughput
---------------

The correlator accepts five events per cycle. Each lane queue holds 16
operations and each lane executes one per cycle. With two pairs, a lane receives
the frame ends of two ports, and with one pair it receives at most all of them.
At the rated load of one frame end per 2.6 cycles per port, a lane therefore
receives at most 0.77 operations per cycle in the long run and at most two in one
cycle. An operation that finds its lane queue full is dropped and counted in
QUEUE_DROPS of its pair.

22.9 Registers
--------------

Offsets are relative to 0x09000. The following table lists the global
registers.

======  ==========  ====  ==========  ===============================================
Offset  Name        Type  Reset       Description
======  ==========  ====  ==========  ===============================================
0x000   STATUS      RO    0x00000007  [0] pair 0 walk, [1] pair 1 walk, [2] table
                                      initializing, [3] a snapshot has been armed
0x004   CMD         WO    0x00000000  [0] clear pair 0, [1] clear pair 1
0x008   REFUSED     W1C   0x00000000  [0], [1] a clear of that pair was refused
0x010   SNAP_LO     RO    0x00000000  key of the last snapshot, ns [31:0]
0x014   SNAP_HI     RO    0x00000000  key of the last snapshot, ns [63:32]
0x020   HIST_INDEX  RW    0x00000000  [10:0] bin, [16] pair, [24] view (1 snapshot)
0x024   HIST_DATA   RO    n/a         the bin HIST_INDEX selects
======  ==========  ====  ==========  ===============================================

A bin above 1,025 reads 0. When a REFUSED set and a W1C clear meet in one cycle,
the bit stays set.

Each pair has a group at 0x100 + 0x100 x p. The following table lists its
registers.

=======  ===============  ====  ==========  ==========================================
Offset   Name             Type  Reset       Description
=======  ===============  ====  ==========  ==========================================
+0x00    CTRL             RW    0x00000001  [0] ENABLE, [1] METHOD, shadow
+0x04    TIMEOUT          RW    0x000003D1  [21:0] ticks of 1,024 ns, shadow
+0x08    HIST_BASE_LO     RW    0x00000000  base [31:0], 2^-8 ns, shadow
+0x0C    HIST_BASE_HI     RW    0x00000000  [15:0] base [47:32], shadow
+0x10    HIST_SHIFT       RW    0x0000000C  [5:0] bin width 2^SHIFT, shadow
+0x40    applied view     RO    as above    the applied copies of +0x00 to +0x10
+0x80    INSERTS          RO    0           entries stored
+0x84    REFUSED_FULL     RO    0           inserts refused, both buckets full
+0x88    REFUSED_LIMIT    RO    0           inserts refused, lane at 512
+0x8C    HITS             RO    0           lookups that matched
+0x90    MISSES           RO    0           lookups that did not match
+0x94    TIMEOUTS         RO    0           entries retired as expired
+0x98    NEGATIVE         RO    0           hits with negative latency
+0x9C    SKIPPED          RO    0           frame ends without a usable key
+0xA0    OUTSTANDING      RO    0           live entries of the pair
+0xA4    HIST_DROPS       RO    0           samples lost at a full queue
+0xA8    QUEUE_DROPS      RO    0           operations lost at a full lane queue
+0xC0    COUNT_LO, _HI    RO    0           live sample count
+0xC8    SUM_LO, _HI      RO    0           live latency sum, 2^-8 ns
+0xD0    MIN_LO, _HI      RO    0xFFFF...   live minimum, [15:0] of _HI
+0xD8    MAX_LO, _HI      RO    0           live maximum, [15:0] of _HI
+0xE0    snapshot view    RO    as above    +0xC0 to +0xDC in the snapshot view
=======  ===============  ====  ==========  ==========================================

The counters are 32 bits and wrap. A read of a _LO register of +0xC0 to +0xFC
captures its _HI half, and the next read of that _HI register returns the
captured half, so the two halves belong together. A _HI read without such a
capture returns the current half.

22.10 Resets
------------

A core reset clears every setting, counter and statistic to its reset value and
starts the initialization of the table and the histograms (22.6). The table and
the bins are written during initialization and need no reset of their own. An
access presented in the first cycle after reset is served. A HIST_DATA read
presented then is acknowledged when the histogram initialization has ended.

