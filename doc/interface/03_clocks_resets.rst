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
                   The port time counters keep running, and the servo acquires them
                   again (section 4.7). The port registers return to their reset
                   values, so capture stays off until software sets it up again.
``rx_rst_n[p]``    The receiver and the port time counter of port p stop and return
                   to reset. An mPacket whose start had crossed to the core is closed
                   there as truncated, so it still appears exactly once. The servo of
                   the port restarts, and the port's records carry the time-unlocked
                   flag until it locks again. The other ports are not affected.
=================  ======================================================================

No interface accepts a transfer while the logic behind it is in reset. An
access or an mPacket presented in the first cycle after a reset ends is served.

3.3 Receive FIFO
----------------

Each port's receive FIFO carries its receive entries from the receive domain to
the core. Its write side accepts entries from the first receive cycle after the
receive reset ends, and from the sixth receive clock edge after a core reset
ends. Entries in the FIFO when either side is reset are discarded, and the
pointers of both sides restart together, so no entry is read twice. The receiver
discards its input while the write side is closed and resumes at the next
``/S/``.

A reset of one side clears the other side's pointers at that side's first clock
edge, but reaches its outputs through two synchronizer flops of its own clock.
After a core reset is asserted, the write side therefore still accepts entries
at the first two receive clock edges (three when the first flop misses the
reset), and those entries are discarded with the reset. After a port reset is
asserted, the record builder takes no entry after the first core clock edge.
The FIFO signals the reset to the builder from the second core clock edge (or
the third) until the fifth core clock edge after the port reset ends, and the
builder then closes an open mPacket as truncated (section 6.7).

3.4 Time counters and the unlocked flag
---------------------------------------

Each port time counter runs in its receive domain and is kept equal to the core
monotonic time by the servo (section 4.7). The receiver stamps every mPacket
with the port time, and sets the time-unlocked flag on every mPacket that
starts while the port's servo is not locked. The flag is carried into the
record header.

Until the servo has acquired a port again, its first-octet times can be far
from the core time. After a core reset alone the port time runs ahead, and after
a port reset it restarts from 0. The record builder replaces such times as
section 6.9 describes, so the port's records stay in non-decreasing time. The
lock state of every port is readable in the STATUS register (section 10.5) and
SRV_STATUS (section 11.6).
