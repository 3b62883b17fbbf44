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
5      IDLE        no committed line, no buffer in progress, nothing outstanding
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
