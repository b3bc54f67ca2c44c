# Grassquit-PTP

Grassquit-PTP is a per-port IEEE 1588-2019 two-step boundary-clock core for
100GbE, written in SystemVerilog for ASAP7 at 600 MHz. The port interfaces
are 256-bit AXI4-Stream, registers sit on APB4, and every instance rebuilds
time of day from a chip time bus.

The specification is `doc/interface.rst`. The units are being built, and this
file lists what works as each lands.
