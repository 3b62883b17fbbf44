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

The monotonic time reads 0 until the seventh core clock edge after
``core_rst_n`` rises (the fourth after the synchronized reset is released, the
counter being a pipeline of skewed chunks), and from that edge on it advances
at every edge by the increment, an integer number of nanoseconds [7:0] with a
32-bit fraction. The fraction is carried to 2^-32 ns inside the counter and
shown to 2^-16 ns. The reset increment is 0x2_8F5C28F6, which is 2.56 ns for the
nominal 390.625 MHz clock. The monotonic time never steps and never runs
backwards.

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
It advances in every receive cycle by a per-port increment and never steps. The
servo in the time base keeps it equal to the core monotonic time. After a port
reset the counter starts from 0 with the nominal increment and is unlocked.
Until the servo acquires it, about 100 receive cycles after the port or the core
leaves reset, the port time is not related to the core time.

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
lost, or a core reset alone) is acquired again. The lock flag ``port_locked``,
and ``time_locked`` in the receive domain, is set at the second beat flip, or
4,096 samples (335 us) after acquisition when no second flip has come. It is
cleared by a port reset and by acquisition. The receiver marks every mPacket
that starts while ``time_locked`` is low (section 3.4).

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
