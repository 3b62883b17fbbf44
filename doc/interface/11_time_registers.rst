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
2    PPS_IN_IRQ_EN  a capture sets STATUS.PPS_IN, which drives ``irq``
===  =============  ===========================================================

The following table lists the bits of STATUS.

=====  ===========  ====  ======================================================
Bit    Name         Type  Description
=====  ===========  ====  ======================================================
0      STEP_BUSY    RO    a set or step is being converted, or is pending until
                          the capture path acknowledges it
1      REFUSED      W1C   a SET or STEP command was refused because STEP_BUSY
                          was set
2      PPS_IN       W1C   a 1PPS capture took place with PPS_IN_IRQ_EN set, and
                          ``irq`` is high while this bit is set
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
at or after the step's monotonic time. A step time already in the past takes
effect at once. From that cycle on, the linear and PTP time are the monotonic
time plus the new offset, and EPOCH holds the new epoch. STEP_BUSY clears when
the capture path acknowledges the step, which is after it took effect.

A SET command is a step with the step instant chosen by the time base. It takes
the SET registers as they are in the cycle of the write. The instant is the
monotonic time (whole ns) of the cycle in which the conversion ends plus 64 ns,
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
