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
receivers to the ring. The header parser, gate mirror, preemption tracker,
trigger sequencers, FRER analyzer, latency correlator and statistics are not
built, and the trigger outputs rest low.
