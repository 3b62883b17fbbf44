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
0x03000-0xFFFFF    reserved               nobody, every access is refused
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
read in the time base or DMA window    OKAY      from unit   forwarded to the unit
write in the time base or DMA window,  OKAY      n/a         forwarded to the unit
``wstrb`` = 4'b1111
write in the time base or DMA window,  SLVERR    n/a         none, the write is not forwarded
any other ``wstrb``
any access in 0x03000-0xFFFFF          SLVERR    0           none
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
start from the reset values.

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
                                           [2] capture filter enable
+0x04    MAX_LEN       RW    0x00002400    [13:0] maximum mPacket length in octets
+0x08    LATCOMP       RW    0x00000000    latency compensation, unsigned 16.16 ns
+0x0C    SNAP_LEN      RW    0x00000080    [13:0] snap length in data octets
+0x10    FILTER_MASK   RW    0x00000000    [7:0] error-class mask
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

Settling lasts until the core monotonic time reaches the key plus 131,072 ns.
The margin exceeds the largest latency compensation (65,536 ns) and the pipeline
delay, so every unit has adopted the previous values before new ones can
arrive. BUSY clears no more than four cycles after the core time reaches that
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
0x4C4                  PK_DROPS            records dropped in staging
0x4C8                  PK_DROP_OCTETS      octets dropped in staging
0x4CC                  PK_MARKERS          marker records written
=====================  ==================  ========================================
