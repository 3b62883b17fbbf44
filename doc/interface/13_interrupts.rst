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
