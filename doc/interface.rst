Grassquit-PTP interface specification
=====================================

Grassquit-PTP is the IEEE 1588-2019 two-step boundary-clock hardware of one
100GbE switch port. It timestamps PTP event messages on the ingress and egress
streams, matches timestamps with software templates by sequenceId, fills
Follow_Up and Delay_Resp messages, and keeps a local copy of the chip time of
day rebuilt from the chip time bus. The instance that software selects as the
bus driver steers chip time from its Kalman servo.

This document describes everything that can be seen at the ports and in the
registers of ``gq_ptp_top``. You can write a reference model and tests from it
without reading the RTL. Constants named in ``CAPITALS`` are defined once in
``gq_pkg`` and are quoted here with their current values.

.. contents::
   :local:
   :depth: 1

Clock and reset
---------------

The core has one clock ``clk`` (600 MHz, 1.667 ns) and one synchronous
active-low reset ``rst_n``. Every input is sampled on the rising edge of
``clk`` and every output changes after it. ``pps_in`` is the only asynchronous
input.

While ``rst_n`` is low:

* ``rx_in_tready``, ``tx_in_tready`` and ``pready`` are low, so no port accepts
  a transfer.
* ``rx_out_tvalid``, ``tx_out_tvalid``, ``tbus_out_valid``, ``pps_out``,
  ``tod_valid`` and ``irq`` are low.

Frames in flight are lost. In the first cycle with ``rst_n`` high the
instance behaves as follows:

* Every register holds its reset value (role disabled, no drive, servo off).
  The match store, the template buffer and the event queue are empty.
* An APB access in that cycle is accepted normally.
* ``rx_in_tready`` is high. Ingress beats are discarded up to the next beat
  whose ``start`` bit is set, which is accepted normally and starts a frame.
* ``tx_in_tready`` is high. Egress beats are discarded up to and including
  the first beat with ``tlast`` set, and the next beat starts a frame.
* The first frame that leaves ``rx_out`` and the first frame that leaves
  ``tx_out`` carry the error flag on their last beat, so that a frame cut by
  the reset downstream is never merged with the next frame.
* The local time is invalid (``tod_valid`` low) until the first bus word with
  ``load`` set is received.

A reset of the driving instance leaves the time bus invalid. The other
instances flywheel until software selects another driver.

Formats
-------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Quantity
     - Format
   * - Time of day
     - 48-bit seconds, 30-bit nanoseconds in [0, 10^9), 40-bit fraction of a
       nanosecond (units of 2^-40 ns). The upper 32 fraction bits are
       visible, the lower 8 are guard bits. Type ``gq_tod_t``, 118 bits.
   * - Captured timestamp
     - 48-bit seconds, 30-bit nanoseconds, 32-bit fraction (2^-32 ns). Type
       ``gq_ts_t``, 110 bits.
   * - PTP wire timestamp
     - 48-bit seconds, 32-bit nanoseconds, as in the message body.
   * - Increment word
     - Unsigned, 8 integer and 40 fraction bits of a nanosecond. The nominal
       increment ``NOMINAL_INCR`` is 0x01AA_AAAA_AAAB (1.6667 ns).
   * - correctionField, delayAsymmetry
     - Signed 64-bit two's complement, units of 2^-16 ns.
   * - Latency and lane time
     - Unsigned, units of 2^-16 ns.
   * - PCS correction
     - Unsigned 16-bit, units of 2^-16 ns, range [0, 1) ns.
   * - Start-of-frame lane
     - Unsigned 2-bit index of the 64-bit lane in which the frame starts.
   * - Step epoch
     - 4-bit counter of steps and set-times, wrapping.
   * - Phase offset
     - Signed normalized offset: 48-bit two's complement seconds, 30-bit
       nanoseconds in [0, 10^9), 32-bit fraction. The offset equals
       ``sec + ns * 1e-9 + frac * 2^-32 * 1e-9`` seconds, so -0.5 ns is
       {-1, 999 999 999, 0x8000_0000}.

Time of day arithmetic wraps seconds modulo 2^48. Adding to a time of day
carries fraction overflow into nanoseconds and a nanosecond value of 10^9 or
more into seconds, and subtracting borrows the same way. The result is always
normalized.

Top-level ports
---------------

Streams
~~~~~~~

All four streams are AXI4-Stream with 256-bit ``tdata`` and 32-bit ``tkeep``.
Byte 0 of a frame is ``tdata[7:0]`` of its first beat. ``tkeep`` is all ones
on every beat but the last, and contiguous from bit 0 on the last. A frame
carries no FCS. A transfer happens in a cycle in which ``tvalid`` and
``tready`` are both high.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Description
   * - ``rx_in_tvalid``, ``rx_in_tdata``, ``rx_in_tkeep``, ``rx_in_tlast``
     - in
     - Ingress frames from the MAC.
   * - ``rx_in_tready``
     - out
     - High in every cycle out of reset. The MAC cannot be stalled.
   * - ``rx_in_tuser[19:0]``
     - in
     - ``{start, lane[1:0], pcs[15:0], err}``. ``start``, ``lane`` and
       ``pcs`` are read on the first beat of a frame, ``err`` (MAC FCS or
       PHY error) on the last beat.
   * - ``rx_out_*``
     - out/in
     - Ingress frames to the switch, with ``rx_out_tready`` from the switch.
   * - ``rx_out_tuser[125:0]``
     - out
     - Valid on the last beat, zero on other beats. Fields from the MSB:
       ``err`` (1), ``ts_valid`` (1), ``epoch`` (4), ``ts`` (110,
       ``gq_ts_t``), ``ptp`` (1), ``malformed`` (1), ``encap`` (2),
       ``vlans`` (2), ``msg_type`` (4). The type is ``gq_rx_out_user_t``.
   * - ``tx_in_*``
     - in/out
     - Egress frames from the switch.
   * - ``tx_in_tuser[2:0]``
     - in
     - ``{tmpl, ts_req, err}``. ``tmpl`` (the frame is a template) and
       ``ts_req`` (report the transmit timestamp) are read on the first beat,
       ``err`` (abort) on the last beat.
   * - ``tx_out_*``
     - out/in
     - Egress frames to the MAC.
   * - ``tx_out_tuser[0]``
     - out
     - ``err`` on the last beat, zero on other beats.
   * - ``tx_ts_lane[1:0]``, ``tx_ts_pcs[15:0]``
     - in
     - Lane and PCS correction of the frame whose first beat is transferred
       on ``tx_out`` in the same cycle.

Classification fields (``gq_class_t``):

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``ptp``
     - The frame is Ethernet II with an EtherType of 0x88F7, or UDP to port
       319 or 320, after zero, one or two VLAN tags.
   * - ``malformed``
     - ``ptp`` is set and the frame is not usable (see `Parser`_).
   * - ``encap``
     - 0 L2, 1 UDP over IPv4, 2 UDP over IPv6, 3 not PTP.
   * - ``vlans``
     - Number of VLAN tags (0, 1 or 2).
   * - ``msg_type``
     - messageType of the PTP header, zero when ``ptp`` is clear.

Time bus and local time
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Description
   * - ``tbus_in_{valid, incr[47:0], freq[47:0], load, epoch[3:0], tod[117:0]}``
     - in
     - Chip time bus word as distributed to every instance.
   * - ``tbus_out_*``
     - out
     - This instance's drive of the bus, same fields. All fields are zero
       while ``tbus_out_valid`` is low.
   * - ``tod_valid``, ``tod_epoch[3:0]``, ``tod_sec[47:0]``, ``tod_ns[29:0]``, ``tod_frac[31:0]``
     - out
     - Local time of day and its state, every cycle. ``tod_frac`` is the
       visible fraction.

APB, 1PPS and interrupt
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Description
   * - ``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``, ``pwdata[31:0]``, ``pstrb[3:0]``
     - in
     - APB4 request.
   * - ``prdata[31:0]``, ``pready``, ``pslverr``
     - out
     - APB4 response. ``pready`` is high in every access phase out of reset,
       so there are no wait states.
   * - ``pps_in``
     - in
     - 1PPS input, asynchronous, rising edge active.
   * - ``pps_out``
     - out
     - 1PPS output.
   * - ``irq``
     - out
     - Level interrupt, high while ``STATUS & IRQ_EN`` is non-zero.

Time bus
--------

Each instance drives its own ``tbus_out``. The chip joins them with an AND-OR
mux (each word ANDed with its own ``valid``) and distributes the result
through ``TBUS_CHIP_FLOPS`` = 2 flop stages to every ``tbus_in``. A word on
``tbus_out`` in cycle n is therefore on every ``tbus_in`` in cycle
n + ``TBUS_CHIP_FLOPS``. The loop latency ``TBUS_LATENCY`` (``L``) = 4 counts
the driver's output register, the chip flops and the receiver's input
register.

Bus word
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Field
     - Meaning
   * - ``valid``
     - A driver drives the word.
   * - ``incr``
     - Increment of this cycle: the frequency word plus the slew step.
   * - ``freq``
     - Frequency word without the slew step.
   * - ``load``
     - The receivers take ``tod`` and ``epoch``.
   * - ``epoch``
     - Step epoch of the master time.
   * - ``tod``
     - Master time of this cycle. It is driven in every valid word, and
       receivers use it only with ``load``.

The master time carried by consecutive valid words of one driver obeys
``tod(n) = tod(n-1) + incr(n)``, except at a word with a new epoch (a step or
a set-time). Every word with a new epoch has ``load`` set. The driver also sets
``load`` every ``LOAD_PERIOD`` words and on its first word after it starts to
drive.

Local counter
~~~~~~~~~~~~~

Every instance keeps a local time LT, a valid bit V, an epoch E and a held
frequency F. For the bus word W on ``tbus_in`` in cycle n:

* ``W.valid`` and ``W.load``: LT = ``W.tod``, E = ``W.epoch``, V = 1,
  F = ``W.freq``.
* ``W.valid`` without ``load``: LT = LT + ``W.incr``, F = ``W.freq``.
* ``W.valid`` low: LT = LT + F. Every instance therefore flywheels identically
  at the disciplined frequency, without a slew step that was running.

After reset LT = 0, V = 0, E = 0 and F = ``NOMINAL_INCR``. The state after
word n is seen on ``tod_*`` in cycle n + ``D_TOD`` (``D_TOD`` = 2). The same
value in the same cycle is used by every timestamp of the instance. Because
every instance applies the same rule to the same words, all valid local times
of a chip are equal in every cycle.

Master counter and driving
~~~~~~~~~~~~~~~~~~~~~~~~~~

Only a driving instance runs its master counter. While it drives, its
``tbus_out`` carries the master time, and the master time of the word sent in
cycle n is seen on ``tod_*`` of every instance in cycle n +
``TBUS_CHIP_FLOPS`` + ``D_TOD``.

The frequency word is ``INCR_HI:INCR_LO`` after a ``TIME_CMD.INCR`` write, or
the servo's word while ``CTRL.servo_en`` is set. It takes effect on the bus
word after the command.

A driver starts as follows:

* Drive is requested by ``CTRL.drive_en``. It takes effect only while the
  local time is valid, or after a set-time.
* When ``drive_en`` rises on an instance with valid local time, the instance
  waits until ``tbus_in`` has been invalid for ``L`` consecutive cycles. It
  then seeds its master counter from its local time, advances it at twice
  the held frequency F for ``L`` cycles to make up for the loop latency, and
  starts to drive with a load. Every receiver flywheels at F through the
  gap, so time is continuous: the first load carries exactly the time that
  the receivers reach by flywheeling.
* When ``drive_en`` is set on an instance without valid local time, the
  instance sets the sticky ``STATUS.handover_err`` bit and does not drive.
  A later set-time loads the master counter directly and the instance starts
  to drive with a load at once.
* Clearing ``drive_en`` or a reset stops the drive in the next cycle.

While driving, the instance compares each word on ``tbus_in`` with the word
it sent ``TBUS_CHIP_FLOPS`` cycles earlier. A difference sets the sticky
``STATUS.echo_mismatch`` bit. Two drivers at once are a software error, which
this check reveals.

``STATUS.time_lost`` is set when ``tbus_in`` becomes invalid while the local
time is valid.

Set-time, step, slew and increment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These commands act on the master counter. They come from ``TIME_CMD`` writes
or, while ``CTRL.servo_en`` is set, from the servo (step, slew, increment).
While the servo is enabled, software step, slew and increment commands are
ignored. Set-time is always accepted from software.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Command
     - Effect on the bus
   * - Set-time
     - Within ``TOD_CMD_MAX`` = 16 cycles of the command, the driver sends a
       load with epoch + 1 whose ``tod`` equals the set value ``SET_*``
       exactly (guard bits zero). On an instance that does not drive, the
       master counter still takes the value, and drive starts as described
       above.
   * - Step
     - Within ``TOD_CMD_MAX`` cycles, the driver sends a load with epoch + 1
       whose ``tod`` is ``tod(n-1) + incr(n) + offset``. The offset is added
       exactly, including a nanosecond wrap at 10^9 and a seconds borrow.
       A step on an instance that does not drive has no effect.
   * - Slew
     - With offset O (signed, 2^-16 ns) and shift S = ``SLEW_SHIFT``, the
       next 2^S words have ``incr = freq + (O << (24 - S))`` in 2^-40 ns. The
       total added is exactly O. S is at most 24, so the step is exact and
       no residue is left. A new slew replaces a running one, and the unused
       part of the old slew is discarded. ``TIME_STATE.slew_active`` is set
       while a slew runs.
   * - Increment
     - The frequency word becomes the new value from the next word on. A
       running slew continues on top of it.

The slew step must be smaller than half the frequency word, so that time
never runs backward. Commands are applied in the order received, each exactly
once. When a set-time and a step arrive in one ``TIME_CMD`` write, only the
set-time acts, and when a step and a slew arrive together, only the step
acts.

1PPS
~~~~

``pps_out`` is high in cycles c + 1 to c + ``PPS_WIDTH`` for every cycle c
in which ``tod_valid`` is high in c and c - 1 and the seconds of
``tod(c) - PPS_OFFSET`` differ from those of ``tod(c - 1) - PPS_OFFSET``.
``PPS_OFFSET`` is signed nanoseconds, with magnitude below 10^9. A new second
during a pulse restarts its width. ``PPS_WIDTH`` = 0 disables the output.

``pps_in`` is synchronized by ``PPS_SYNC_STAGES`` = 2 flops. Let c be a cycle
in which ``pps_in`` is high at the clock edge that ends c and was low at the
edge that ends c - 1. The event reports the local time ``tod_*`` of cycle c
(fraction truncated to 32 bits) with its epoch and valid bit, in an
``EV_PPS_IN`` record, the ``PPS_*`` capture registers and ``CNT_PPS_IN``.

Timestamp capture
-----------------

Both paths use one arithmetic. With ``tod(c)`` the value of ``tod_*`` in
capture cycle c (visible fraction only), the adjustment A in units of
2^-16 ns is:

* Ingress: ``A = lane * LANE_TIME + pcs - RX_LATENCY``.
* Egress: ``A = lane * LANE_TIME + pcs + TX_LATENCY``.

The timestamp is ``tod(c) + A * 2^16`` in units of 2^-32 ns, normalized. A is
exact (no rounding), so every timestamp fraction has its low 16 bits equal to
those of ``tod_frac``. The timestamp carries ``tod_epoch`` and ``tod_valid``
of cycle c.

The capture cycle is the cycle in which the first beat of the frame is
transferred on ``rx_in`` (ingress) or on ``tx_out`` (egress). ``lane`` and
``pcs`` come from ``rx_in_tuser`` of that beat, or from ``tx_ts_lane`` and
``tx_ts_pcs`` in that cycle.

The MAC must choose ``lane`` and ``pcs`` so that ``tod(c)`` plus the lane
and correction terms is the time at which the start of the frame passes the
reference plane less the fixed latency. The 4 lanes of ``LANE_TIME`` (reset
value 0.64 ns) and the correction range of [0, 1) ns together must cover a
whole clock period of 1.667 ns.

Parser
------

The same parser classifies frames on both paths. It accepts these header
stacks, with up to two VLAN tags (TPID 0x8100 or 0x88A8, in any order) after
the source MAC address:

* PTP over L2: EtherType 0x88F7. The PTP header follows the EtherType.
* UDP over IPv4: EtherType 0x0800, protocol 17, any IHL of 5 or more,
  destination port 319 or 320. The PTP header follows the UDP header.
* UDP over IPv6: EtherType 0x86DD, next header 17 (no extension headers),
  destination port 319 or 320.

An IPv4 fragment (non-zero offset or MF set) is not PTP.

A PTP frame is malformed when any of these holds:

* The frame ends before the end of the PTP header (34 bytes), or before the
  end of the body fields that its message type uses: the body timestamp for
  Sync, Delay_Req, Follow_Up and Delay_Resp, and requestingPortIdentity for
  Delay_Resp.
* An IPv4 header has IHL below 5.
* versionPTP (low nibble of byte 1) is not 2.

The parser extracts messageType, versionPTP, domainNumber, flagField,
correctionField, sourcePortIdentity, sequenceId, the 10-byte body timestamp
and requestingPortIdentity. Fields that the frame does not reach read as zero.

Ingress path
------------

Timing
~~~~~~

``rx_in_tready`` is high in every cycle out of reset. A beat transferred on
``rx_in`` in cycle c enters the output buffer in cycle c + ``D_RX``
(``D_RX`` = 8). The buffer holds up to 64 beats and presents its oldest beat
on ``rx_out`` in every cycle in which it holds one, including the cycle in
which that beat entered. While ``rx_out_tready`` is high, every beat
therefore leaves exactly ``D_RX`` cycles after it arrived, with the gaps of
``rx_in`` preserved. Frame contents never change except where a frame is cut
below.

Buffer occupancy is counted at the start of a cycle, before that cycle's
``rx_out`` transfer. A beat that enters while 63 beats are held is written
with ``tlast`` and the error flag set and ends its frame on ``rx_out``. The
later beats of that frame are discarded. A frame whose first beat enters
while 64 beats are held is discarded whole. Each cut or discarded frame
increments ``CNT_RX_OVERFLOW`` once and sets ``STATUS.rx_overflow``. Note
that a cut frame keeps the timestamp and classification of its first beats
on its new last beat.

Last-beat sideband
~~~~~~~~~~~~~~~~~~

The last beat of every frame carries ``rx_out_tuser``: the OR of the MAC
error flag, the overflow cut and the first-frame-after-reset mark in
``err``; the ingress timestamp with ``ts_valid`` and ``epoch``; and the
classification. Non-PTP frames carry the timestamp too.

Match requests
~~~~~~~~~~~~~~

A frame issues at most one request, at its last beat, and only when it has no
MAC error, is PTP and not malformed, and its capture had valid local time.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Message
     - Condition
     - Request
   * - Sync
     - role slave, ``servo_en``, domain equals ``DOMAIN``, sourcePortIdentity
       equals the parent identity
     - insert ``SYNC_RX`` with the ingress timestamp and the correctionField
   * - Delay_Req
     - role master
     - insert ``DREQ_RX`` with the ingress timestamp, key port = the
       sourcePortIdentity of the Delay_Req
   * - Follow_Up
     - role slave, ``servo_en``, domain and parent as for Sync
     - look up ``SYNC_RX`` with the preciseOriginTimestamp and the
       correctionField
   * - Delay_Resp
     - role slave, ``servo_en``, requestingPortIdentity equals the port
       identity
     - look up ``DREQ_TX`` with key port = requestingPortIdentity, the
       receiveTimestamp and the correctionField

The key of every request is ``{class, domainNumber, port identity,
sequenceId}`` from the frame.

Ingress counters
~~~~~~~~~~~~~~~~

Each frame is counted once at its last beat on ``rx_in``: ``CNT_RX_FRAMES``
always, ``CNT_RX_ERRORED`` with the MAC error flag, otherwise
``CNT_RX_MALFORMED`` for a malformed PTP frame, or ``CNT_RX_PTP`` and one of
``CNT_RX_SYNC``, ``CNT_RX_DELAY_REQ``, ``CNT_RX_FOLLOW_UP``,
``CNT_RX_DELAY_RESP`` or ``CNT_RX_OTHER_PTP`` for a good PTP frame.

Egress path
-----------

Acceptance and merge
~~~~~~~~~~~~~~~~~~~~

After reset, ``tx_in`` discards beats up to and including the first beat with
``tlast`` set, and the following beat starts the first frame. A frame whose
``tmpl`` bit is set on its first beat is a template. It is accepted at full
rate, never transmitted, and written into a free slot of the template buffer
with its parse result. Without a free slot, or when the template is longer
than 8 beats (256 bytes), it is dropped with an ``EV_TEMPLATE_DROP`` event.

Filled frames from the engine and frames from ``tx_in`` are merged at frame
boundaries at the ``tx_in`` acceptance point. When both wait, they alternate.
While a filled frame passes, ``tx_in_tready`` is low. Frames from ``tx_in``
leave in their order, and filled frames leave in the order of their jobs. The
interleaving between the two is otherwise free.

Rewrite pipe
~~~~~~~~~~~~

Every accepted frame passes an elastic pipe. A beat accepted in cycle c
leaves on ``tx_out`` in cycle c + ``D_TX`` (``D_TX`` = 12) when the frame had
no gap and ``tx_out_tready`` was high. A frame with a gap is held at the
output until its rewrite is final, while its later beats keep entering. The
output never reorders frames and never changes bytes outside the fields
below. ``tx_in_tready`` falls only when the pipe is full because of
``tx_out`` backpressure, or while a filled frame passes.

Three rewrites exist:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Frame
     - Rewrite
   * - Filled Follow_Up
     - preciseOriginTimestamp = {t1.sec, t1.ns}. correctionField = sat(base +
       t1.frac[31:16]).
   * - Filled Delay_Resp
     - receiveTimestamp = {t4.sec, t4.ns}. correctionField = sat(base -
       t4.frac[31:16]).
   * - Delay_Req from ``tx_in``
     - correctionField = sat(base - delayAsymmetry), when not malformed and
       without the abort flag.

``base`` is the frame's own correctionField. ``sat`` computes the exact sum
and clamps it to [-2^63, 2^63 - 1]. Every other frame leaves unchanged.

For UDP frames the UDP checksum is updated incrementally over every changed
16-bit word of the correctionField and the body timestamp (RFC 1624,
equation 3). With ``add(a, b)`` the 16-bit one's complement sum with
end-around carry, C the old checksum, m the old words and m' the new ones:
``s = ~C``, then ``s = add(s, ~m)`` and ``s = add(s, m')`` for each word, and
``C' = ~s``. A result of 0x0000 is sent as 0xFFFF. An IPv4 UDP checksum of
0x0000 (no checksum) is left unchanged. L2 frames have no checksum.

The abort flag (``err`` on the last beat of ``tx_in``) travels to the last
beat on ``tx_out``. The first frame after reset also leaves with the error
flag.

Egress capture and events
~~~~~~~~~~~~~~~~~~~~~~~~~

The egress timestamp is captured in the cycle of the first-beat transfer on
``tx_out`` (see `Timestamp capture`_). When the last beat of the frame leaves
without the error flag, the frame acts as follows:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Frame
     - Action
   * - Two-step Sync, role master, ``hw_fup_en``
     - insert ``SYNC_TX`` with key port = sourcePortIdentity. The insert
       carries the capture's valid bit.
   * - Two-step Sync otherwise
     - ``EV_TX_TIMESTAMP`` event, ``CNT_SYNC_TX_TIMESTAMP``
   * - Delay_Req, role slave, ``servo_en``, valid time
     - insert ``DREQ_TX`` with key port = sourcePortIdentity and the
       correctionField as sent
   * - ``ts_req`` set
     - ``EV_TX_TIMESTAMP`` event

A frame yields at most one transmit-timestamp event. An aborted frame yields
nothing: no insert, no event, and it is not an egress Sync. A Delay_Req
without valid time inserts nothing.

Egress counters
~~~~~~~~~~~~~~~

Each frame is counted once when its last beat leaves ``tx_out``:
``CNT_TX_FRAMES`` always, ``CNT_TX_ERRORED`` with the error flag, otherwise
``CNT_TX_MALFORMED`` or ``CNT_TX_PTP`` and one of ``CNT_TX_SYNC`` (two-step
Sync only), ``CNT_TX_DELAY_REQ``, ``CNT_TX_FOLLOW_UP``,
``CNT_TX_DELAY_RESP`` or ``CNT_TX_OTHER_PTP``. Templates count in
``CNT_TX_TEMPLATES`` when accepted and ``CNT_TX_TIMESTAMPS`` counts every
transmit-timestamp event.

Match store
-----------

The store holds 64 entries. Each is keyed by ``{class, domainNumber, port
identity, sequenceId}``, 106 bits, with the classes ``SYNC_TX`` (0),
``DREQ_RX`` (1), ``SYNC_RX`` (2) and ``DREQ_TX`` (3). An entry holds either a
timestamp (with epoch and correction) or a template slot.

Requests come from the ingress path, the egress path and the engine, and age-
out requests are made inside. The store executes one request per cycle, and
the results are as if the requests ran one at a time in issue order. Requests
from different sources in one cycle are ordered by a round-robin arbiter. The
store never stalls a source.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Request
     - State found
     - Outcome
   * - timestamp insert
     - no entry, one free
     - allocate, waiting for its template or partner
   * - timestamp insert
     - waiting template
     - job to the engine, entry freed
   * - timestamp insert
     - timestamp with same key
     - ``EV_DUPLICATE`` for the old timestamp, new one stored, age restarted
   * - timestamp insert
     - no entry, store full
     - ``EV_STORE_FULL`` carrying the new timestamp
   * - timestamp insert without valid time
     - any
     - ``EV_TIMEOUT`` with ``ts_valid`` clear at once, nothing allocated or
       changed
   * - template
     - timestamp
     - job to the engine, entry freed
   * - template
     - no entry, one free
     - allocate, waiting for its timestamp (early template)
   * - template
     - waiting template
     - ``EV_TEMPLATE_DUP``, older slot freed, newer stored
   * - template
     - no entry, store full
     - ``EV_TEMPLATE_DROP``, slot freed
   * - lookup
     - timestamp
     - measurement to the servo, entry freed
   * - lookup
     - none
     - ``CNT_ORPHAN``
   * - age-out
     - timestamp older than the limit
     - ``EV_TIMEOUT`` with the timestamp, entry freed
   * - age-out
     - template older than the limit
     - ``EV_ORPHAN_TEMPLATE``, slot freed
   * - role change
     - classes outside the new role
     - as age-out, at once

Master role owns ``SYNC_TX`` and ``DREQ_RX``, and slave role owns
``SYNC_RX`` and ``DREQ_TX``. Disabled and passive roles own no class. A
template is a Follow_Up (key class ``SYNC_TX``, port = sourcePortIdentity) or
a Delay_Resp (key class ``DREQ_RX``, port = requestingPortIdentity). A
template of any other type is dropped by the engine with
``EV_TEMPLATE_DROP``. A late template, which comes after its timestamp timed
out, waits as an early template and ages out as an orphan.

Age
~~~

A global age counter of 8 bits advances every ``AGE_TICK`` cycles. An entry
records the counter when it is allocated or refreshed and expires once the
counter has advanced by ``AGE_LIMIT`` or more. An entry therefore expires
between (``AGE_LIMIT`` - 1) x ``AGE_TICK`` and ``AGE_LIMIT`` x ``AGE_TICK``
+ 16 cycles after it was written. ``AGE_TICK`` or ``AGE_LIMIT`` of zero
disables age-out.

Outcome counters
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Counted when
   * - ``CNT_SYNC_FOLLOW_UP``
     - a ``SYNC_TX`` timestamp completes with a template
   * - ``CNT_SYNC_TIMEOUT``
     - a ``SYNC_TX`` timestamp ages out, is flushed, or is inserted without
       valid time
   * - ``CNT_SYNC_DUPLICATE``
     - a ``SYNC_TX`` timestamp is replaced by a duplicate
   * - ``CNT_SYNC_STORE_FULL``
     - a ``SYNC_TX`` insert finds the store full
   * - ``CNT_SYNC_TX_TIMESTAMP``
     - a two-step Sync yields a transmit-timestamp event instead of an insert
   * - ``CNT_DELAY_RESP_SENT``
     - a ``DREQ_RX`` timestamp completes with a template
   * - ``CNT_MATCH_SYNC_RX``, ``CNT_MATCH_DELAY_TX``
     - a lookup hits
   * - ``CNT_TIMEOUT_OTHER``, ``CNT_DUPLICATE_OTHER``, ``CNT_STORE_FULL_OTHER``
     - the same outcomes for the other classes
   * - ``CNT_ORPHAN``, ``CNT_ORPHAN_TEMPLATE``, ``CNT_TEMPLATE_DROP``, ``CNT_TEMPLATE_DUP``
     - the matching event

Every egress Sync yields exactly one outcome. At every quiet point
``CNT_TX_SYNC`` equals the sum of ``CNT_SYNC_FOLLOW_UP``,
``CNT_SYNC_TIMEOUT``, ``CNT_SYNC_DUPLICATE``, ``CNT_SYNC_STORE_FULL`` and
``CNT_SYNC_TX_TIMESTAMP``. The event queue is a log of the same outcomes and
can overflow. Its drop counter closes the account.

Follow-up and response engine
-----------------------------

The engine holds 16 template slots of up to 8 beats. It writes each template
with its parse result and issues the template request to the store after the
last beat, only when the template is a PTP Follow_Up or Delay_Resp, not
malformed and not aborted. Otherwise it frees the slot with an
``EV_TEMPLATE_DROP`` event.

A job from the store names a slot and brings the timestamp t. The engine
sends the slot's frame into the merge one beat per cycle, in job order, with
the rewrite of `Rewrite pipe`_, and frees the slot after its last beat. A job
marked as a drop frees the slot without sending.

Kalman servo
------------

The servo section is written with the servo. Until then the servo is not in
the design, ``SERVO_STATE*`` read as zero and the servo issues no command.
The rules below are fixed already:

* Measurements whose epoch differs from the current local epoch are
  discarded. A step invalidates the stored slave-to-master difference and the
  previous t2.
* The frequency state is absolute. The increment is ``NOMINAL_INCR x (1 -
  frequency)`` and only the phase state is shifted by applied corrections.
* The prediction advances the phase by the residual frequency only, that is
  the frequency error left after the correction already applied to the
  counter.
* The stored slave-to-master difference is corrected by every slew applied
  between its t3 and the new t2 before the half-sum is formed.
* After ``REJECT_LIMIT`` consecutive gated samples the covariance is reset to
  its initial value and the next sample is accepted without gating.

Registers
---------

The block has a 4 KiB APB window of 32-bit registers. ``paddr[1:0]`` must be
zero. An access to an unmapped or unaligned address completes with
``pslverr`` high, reads zero and changes nothing. Writes to read-only
registers are ignored without an error. ``pstrb`` selects the bytes written
in read-write registers. A write takes effect in the cycle after its access
phase. Read data reflect the state at the access phase.

.. list-table::
   :header-rows: 1
   :widths: 8 20 8 16 48

   * - Addr
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4751_5054
     -
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
     -
   * - 0x008
     - CTRL
     - RW
     - 0
     - [1:0] role (0 disabled, 1 master, 2 slave, 3 passive), [2]
       drive_en, [3] servo_en, [4] hw_fup_en
   * - 0x00C
     - STATUS
     - W1C
     - 0
     - [0] handover_err, [1] echo_mismatch, [2] evq_overflow, [3]
       store_full, [4] template_drop, [5] rx_overflow, [6] servo_step, [7]
       servo_outlier, [8] pps_in, [9] evq_nonempty (RO level), [10]
       time_lost
   * - 0x010
     - IRQ_EN
     - RW
     - 0
     - [10:0] enable per STATUS bit
   * - 0x014
     - TIME_STATE
     - RO
     - 0
     - [0] local valid, [1] driving, [2] slew_active, [7:4] epoch
   * - 0x020
     - PORT_ID_HI
     - RW
     - 0
     - clockIdentity[63:32]
   * - 0x024
     - PORT_ID_LO
     - RW
     - 0
     - clockIdentity[31:0]
   * - 0x028
     - PORT_NUM
     - RW
     - 0
     - [15:0] portNumber
   * - 0x030
     - PARENT_ID_HI
     - RW
     - 0
     - parent clockIdentity[63:32]
   * - 0x034
     - PARENT_ID_LO
     - RW
     - 0
     - parent clockIdentity[31:0]
   * - 0x038
     - PARENT_NUM
     - RW
     - 0
     - [15:0] parent portNumber
   * - 0x03C
     - DOMAIN
     - RW
     - 0
     - [7:0] domainNumber
   * - 0x040
     - RX_LATENCY
     - RW
     - 0
     - 2^-16 ns
   * - 0x044
     - TX_LATENCY
     - RW
     - 0
     - 2^-16 ns
   * - 0x048
     - DELAY_ASYM_HI
     - RW
     - 0
     - delayAsymmetry[63:32]
   * - 0x04C
     - DELAY_ASYM_LO
     - RW
     - 0
     - delayAsymmetry[31:0]
   * - 0x050
     - LANE_TIME
     - RW
     - 0xA3D7
     - [19:0] 2^-16 ns
   * - 0x054
     - AGE_LIMIT
     - RW
     - 100
     - [7:0] age ticks
   * - 0x058
     - AGE_TICK
     - RW
     - 600 000
     - cycles per age tick
   * - 0x05C
     - LOAD_PERIOD
     - RW
     - 1024
     - bus words between periodic loads, 0 for none
   * - 0x060
     - PPS_WIDTH
     - RW
     - 60 000
     - cycles
   * - 0x064
     - PPS_OFFSET
     - RW
     - 0
     - signed ns
   * - 0x068
     - SLEW_SHIFT
     - RW
     - 13
     - [4:0], values above 24 act as 24
   * - 0x070
     - INCR_HI
     - RW
     - 0x01AA
     - [15:0] increment[47:32]
   * - 0x074
     - INCR_LO
     - RW
     - 0xAAAA_AAAB
     - increment[31:0]
   * - 0x080
     - SET_SEC_HI
     - RW
     - 0
     - [15:0] seconds[47:32]
   * - 0x084
     - SET_SEC_LO
     - RW
     - 0
     - seconds[31:0]
   * - 0x088
     - SET_NS
     - RW
     - 0
     - [29:0] nanoseconds
   * - 0x08C
     - SET_FRAC
     - RW
     - 0
     - fraction, 2^-32 ns
   * - 0x090 to 0x09C
     - STEP_SEC_HI, STEP_SEC_LO, STEP_NS, STEP_FRAC
     - RW
     - 0
     - phase offset, same layout as SET
   * - 0x0A0
     - SLEW_HI
     - RW
     - 0
     - slew offset[63:32], signed, 2^-16 ns
   * - 0x0A4
     - SLEW_LO
     - RW
     - 0
     - slew offset[31:0]
   * - 0x0A8
     - TIME_CMD
     - WO
     - 0
     - [0] set_time, [1] step, [2] slew, [3] incr, [4] snapshot
   * - 0x0B0 to 0x0BC
     - SNAP_SEC_HI, SNAP_SEC_LO, SNAP_NS, SNAP_FRAC
     - RO
     - 0
     - local time at the snapshot, SNAP_NS[31] valid, SNAP_NS[30] unused
   * - 0x0C0 to 0x0CC
     - PPS_SEC_HI, PPS_SEC_LO, PPS_NS, PPS_FRAC
     - RO
     - 0
     - last 1PPS input capture, PPS_NS[31] valid
   * - 0x100 to 0x11C
     - EVQ_DATA0 to EVQ_DATA7
     - RO
     - 0
     - head record bits [32i + 31 : 32i], zero when empty
   * - 0x120
     - EVQ_STATUS
     - RO
     - 0
     - [6:0] records held
   * - 0x124
     - EVQ_POP
     - WO
     - 0
     - any write removes the head record
   * - 0x180 to 0x19C
     - SERVO_PARAM0 to 7
     - RW
     - see servo
     - servo parameters
   * - 0x1C0 to 0x1FC
     - SERVO_STATE0 to 15
     - RO
     - 0
     - servo state
   * - 0x200 + 4i
     - COUNTER i
     - RO
     - 0
     - counter i of the table below, 32-bit, wrapping

A snapshot captures ``tod_*`` of the cycle of the ``TIME_CMD`` access phase.
``SNAP_*`` and ``PPS_*`` are read as four registers, and the values are held
until the next snapshot or capture.

Counters
~~~~~~~~

Counter i lives at 0x200 + 4i, in the order of ``gq_counter_e``:

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - i
     - Counter
   * - 0 to 9
     - ``RX_FRAMES``, ``RX_PTP``, ``RX_SYNC``, ``RX_DELAY_REQ``,
       ``RX_FOLLOW_UP``, ``RX_DELAY_RESP``, ``RX_OTHER_PTP``,
       ``RX_MALFORMED``, ``RX_ERRORED``, ``RX_OVERFLOW``
   * - 10 to 20
     - ``TX_FRAMES``, ``TX_PTP``, ``TX_SYNC``, ``TX_DELAY_REQ``,
       ``TX_FOLLOW_UP``, ``TX_DELAY_RESP``, ``TX_OTHER_PTP``,
       ``TX_MALFORMED``, ``TX_ERRORED``, ``TX_TEMPLATES``, ``TX_TIMESTAMPS``
   * - 21 to 25
     - ``SYNC_FOLLOW_UP``, ``SYNC_TIMEOUT``, ``SYNC_DUPLICATE``,
       ``SYNC_STORE_FULL``, ``SYNC_TX_TIMESTAMP``
   * - 26 to 35
     - ``DELAY_RESP_SENT``, ``MATCH_SYNC_RX``, ``MATCH_DELAY_TX``,
       ``TIMEOUT_OTHER``, ``DUPLICATE_OTHER``, ``STORE_FULL_OTHER``,
       ``ORPHAN``, ``ORPHAN_TEMPLATE``, ``TEMPLATE_DROP``, ``TEMPLATE_DUP``
   * - 36 to 40
     - ``SERVO_OUTLIER``, ``SERVO_STEP``, ``SERVO_MEAS_DROP``, ``PPS_IN``,
       ``EVQ_DROP``

Several sources can increment one counter in the same cycle, and every
increment counts.

Event records
~~~~~~~~~~~~~

The event queue holds 64 records of 256 bits (``gq_event_t``). Fields from
the MSB:

.. list-table::
   :header-rows: 1
   :widths: 14 8 78

   * - Field
     - Bits
     - Meaning
   * - kind
     - 255:252
     - 1 timeout, 2 duplicate, 3 store full, 4 template drop, 5 orphan
       template, 6 transmit timestamp, 7 1PPS in, 8 servo step, 9 servo
       outlier, 10 template duplicate
   * - mcls
     - 251:250
     - match class of the entry
   * - ts_valid
     - 249
     - the timestamp is valid
   * - epoch
     - 248:245
     - epoch of the timestamp
   * - slot
     - 244:241
     - template slot
   * - msg_type
     - 240:237
     - messageType (transmit timestamps)
   * - domain
     - 236:229
     - domainNumber
   * - seq_id
     - 228:213
     - sequenceId
   * - port_id
     - 212:133
     - port identity of the key, or of the frame
   * - ts
     - 132:23
     - timestamp (``gq_ts_t``)
   * - reserved
     - 22:0
     - zero

Unused fields are zero. Records from one source keep their order. A record
that finds the queue full is dropped, increments ``CNT_EVQ_DROP`` and sets
``STATUS.evq_overflow``. A pop of an empty queue is ignored. A pop and a new
record in one cycle both take effect.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Meeting
     - Outcome
   * - Hardware set and software clear of one sticky bit in one cycle
     - The bit stays set.
   * - Several increments of one counter in one cycle
     - All count.
   * - Records from several sources in one cycle
     - All are written unless the queue fills. The order between sources is
       free.
   * - Match requests from several sources in one cycle
     - Executed one per cycle in round-robin order, each seeing the
       results of the earlier ones.
   * - Role change while requests are in flight
     - A request is executed under the old or the new role, which is free.
       Every egress Sync still yields exactly one outcome.
   * - Filled frame and ``tx_in`` frame waiting at a boundary
     - They alternate.
   * - Set-time, step and slew in one write
     - Set-time wins over step, and step over slew.
   * - Software and servo commands in one cycle
     - With ``servo_en`` the servo's step, slew and increment act and the
       software's are ignored. A software set-time acts and a servo step in
       the same cycle is dropped.
   * - Template slot freed and a new template in one cycle
     - The slot chosen for the new template is free.
