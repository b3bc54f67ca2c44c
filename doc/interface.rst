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
       visible, the lower 8 are guard bits. Fields from the MSB: seconds,
       nanoseconds, fraction. Type ``gq_tod_t``, 118 bits.
   * - Captured timestamp
     - 48-bit seconds, 30-bit nanoseconds, 32-bit fraction (2^-32 ns). Fields
       from the MSB: seconds, nanoseconds, fraction. Type ``gq_ts_t``, 110
       bits.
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

The MAC side runs at 100GbE line rate. The first beats of two frames on
``rx_in``, and the first-beat transfers of two frames on ``tx_out``, are at
least 84 byte times apart (a minimum frame with its preamble and gap, 6.72 ns
or about four cycles). The stream capacity of 153.6 Gb/s is above line rate,
so the switch side can burst faster than that, and the match store's request
bound in `Match store`_ follows from this rule.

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
``load`` on its first word after it starts to drive, and on the first word
that is ``LOAD_PERIOD`` or more words after its previous load of any kind. ``LOAD_PERIOD`` is
read 8 cycles before each word is sent. A driver sends ``incr`` equal to
``freq`` except in the words of a slew.

Local counter
~~~~~~~~~~~~~

Every instance keeps a local time LT, a valid bit V, an epoch E and a held
frequency F. For the bus word W on ``tbus_in`` in cycle n:

* ``W.valid`` and ``W.load``: LT = ``W.tod``, E = ``W.epoch``, V = 1,
  F = ``W.freq``.
* ``W.valid`` without ``load``: LT = LT + ``W.incr``, F = ``W.freq``.
* ``W.valid`` low: LT = LT + F. Every instance therefore flywheels identically
  at the disciplined frequency, without a slew step that was running.

After reset LT = 0, V = 0, E = 0 and F = ``NOMINAL_INCR``, and the first word
applied is the one on ``tbus_in`` in the first cycle with ``rst_n`` high. The
state after word n is seen on ``tod_*`` in cycle n + ``D_TOD`` (``D_TOD`` = 7),
so ``tod_*`` shows the reset state in the first 7 cycles after reset. The same
value in the same cycle is used by every timestamp of the
instance. Because
every instance applies the same rule to the same words, all valid local times
of a chip are equal in every cycle.

Master counter and driving
~~~~~~~~~~~~~~~~~~~~~~~~~~

The master counter of a driving instance produces one bus word per cycle.
While the instance drives, its ``tbus_out`` carries the master time, and the
master time of the word sent in cycle n is seen on ``tod_*`` of every instance
in cycle n + ``TBUS_CHIP_FLOPS`` + ``D_TOD``. ``TIME_STATE.driving`` is
``tbus_out_valid``.

The frequency word (``freq``) is ``NOMINAL_INCR`` after reset. It becomes
``INCR_HI:INCR_LO`` after a ``TIME_CMD.INCR`` write, the servo's word after a
servo increment command, and the held frequency F at a handover.

Drive is requested by ``CTRL.drive_en``. Below, d is the first cycle in which
a write that sets ``drive_en`` takes effect (the cycle after its access
phase), and the instance acts as follows:

* Handover. If ``tod_valid`` is high in cycle d, the instance waits for the
  old driver to stop. Let s be the first cycle after d in which ``tbus_in``
  was invalid in each of the cycles s - 6 to s - 2. These are ``L`` + 1
  cycles, so that the last word of the old driver has reached ``tod_*`` by
  cycle s. In cycle s the instance seeds its master counter with its local
  time of cycle s, guard bits included, and advances it at 2F for 17 cycles, which makes up for its own
  pipeline, the chip flops and ``D_TOD``. It sends its first word in cycle
  s + 26, with ``load`` set, ``incr`` = ``freq`` = F and the epoch of
  ``tod_epoch`` in cycle s. Every receiver flywheels at F through the gap, so
  the first word carries exactly the time that the receivers reach by
  flywheeling, and time is continuous. For example, when the handover is
  pending and the last word of the old driver is on ``tbus_in`` in cycle
  k - 1, the first word of the new driver is on ``tbus_out`` in cycle k + 32.
  A valid word on ``tbus_in`` in cycle t, for t from s to s + 16, sends the
  instance back to waiting, and the next s is the first cycle from t + 2 on
  that meets the rule above.
* No valid time. If ``tod_valid`` is low in cycle d, the instance pulses
  ``STATUS.handover_err`` and does not drive, until a set-time or until
  ``drive_en`` is cleared and set again.
* Set-time. A set-time on an instance with ``drive_en`` set that does not
  drive starts the drive at once, and the set-time word is its first word.
  This holds in the handover wait and catch-up too. A set-time while
  ``drive_en`` is clear has no effect.
* Stop. When ``drive_en`` is low in cycle x, ``tbus_out_valid`` is low from
  cycle x + 1 on, and a running slew ends. While ``rst_n`` is low,
  ``tbus_out_valid`` is low at once.

While driving, the instance compares each word on ``tbus_in`` in cycle n with
the valid word that it sent in cycle n - ``TBUS_CHIP_FLOPS``. A difference in
any field sets the sticky ``STATUS.echo_mismatch`` bit. Two drivers at once
are a software error, which this check reveals.

``STATUS.time_lost`` is set when the word on ``tbus_in`` in cycle n is
invalid, the word in cycle n - 1 was valid, and V was 1 before word n. Note
that every handover sets it on every instance.

Set-time, step, slew and increment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These commands act on the master counter. They come from ``TIME_CMD`` writes
or, while ``CTRL.servo_en`` is set, from the servo (step, slew, increment).
While the servo is enabled, software step, slew and increment commands are
ignored. Set-time is always accepted from software.

A command acts on the bus word sent in cycle a + ``TOD_CMD_MAX``
(``TOD_CMD_MAX`` = 10), where a is the access phase of the ``TIME_CMD``
write. A servo command acts on the word sent ``TOD_CMD_MAX`` - 1 cycles after
the cycle in which the servo issues it. Below, n is that word and E the epoch
of the word before it. E is the epoch of the word sent in the previous cycle
by a driving instance. When the instance did not drive, E is ``tod_epoch`` in
cycle a + 1 if ``tod_valid`` is high in that cycle, and otherwise the
``SET_SEC_HI.epoch`` field (see `Epochs`_).

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Command
     - Effect on the bus
   * - Set-time
     - Word n is a load with epoch E + 1 whose ``tod`` equals the set value
       ``SET_*`` exactly (guard bits zero). It acts only while ``drive_en``
       is set, and it starts the drive of an instance that does not drive.
   * - Step
     - Word n is a load with epoch E + 1 whose ``tod`` is ``tod(n-1) +
       incr(n) + offset``, with ``tod(n-1)`` the master time of the previous
       word. The offset is added exactly, including a nanosecond wrap at 10^9
       (twice when the sum needs it) and a seconds borrow. A step has no
       effect unless the instance sends word n.
   * - Slew
     - With offset O (signed, 2^-16 ns) and S = ``SLEW_SHIFT`` in cycle
       a + 1, word n and the next 2^S - 1 words have ``incr = freq +
       (O << (24 - S))`` in 2^-40 ns, modulo 2^48. The total added is exactly
       O. S is at most 24, so the step is exact and no residue is left. A
       slew has no effect unless the instance sends word n. A new slew
       replaces a running one from its word n on, and the unused part of the
       old slew is discarded. A slew ends early when the drive stops.
       ``TIME_STATE.slew_active`` is high in cycle x when the word sent in
       cycle x + 7 is a slew word.
   * - Increment
     - Word n and the later words have the new ``freq``, and a running slew
       continues on top of it. The command is also accepted while the
       instance does not drive, and the value is then used when a set-time
       starts the drive. A handover seed in cycle s sets the frequency word
       to F. An increment command that reaches the counter before cycle s is
       overwritten. One that reaches it in cycle s or later acts on its word
       n, but never on the first word sent, which always has ``freq`` = F.
       An increment command reaches the counter in the cycle after the
       access phase of its ``TIME_CMD`` write, or in the cycle in which the
       servo issues it.

``SET_NS`` and ``STEP_NS`` must be below 10^9, and the slew step must be
smaller than half the frequency word, so that time never runs backward.
Commands are applied in the order received, each exactly once, so commands
in consecutive cycles act on consecutive words. When a set-time and a step
arrive in one cycle, only the set-time acts, and a slew in the same cycle as
a set-time or a step is dropped. An increment acts on its word together with
any of them. A set-time or a step does not end a running slew.

Epochs
~~~~~~

Every change of time that reaches the bus (a set-time or a step) carries a
new epoch, and every instance takes that epoch with the load, so a servo and
software can tell timestamps from either side of the change apart. A driver
that has valid time knows the chip epoch, because it holds it itself, and
its words carry E + 1.

An instance that was reset while the bus was invalid has no valid time and
does not know the epoch that the other instances hold. No bus word can tell
it, because no instance drives. A set-time on such an instance takes E from
the ``epoch`` field of ``SET_SEC_HI`` (bits 19:16, reset value 0) instead.
Before that set-time you must write the field with ``TIME_STATE.epoch`` of
any instance whose ``TIME_STATE.valid`` is set. All valid instances hold the
same epoch, and it cannot change while no instance drives, so one read
suffices. When no instance has valid time, the field may hold any value. The
field is ignored while the local time is valid, and an instance that is
reset while another one drives takes the epoch with the next load.

The cases work out as follows:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Epoch of the load
   * - Set-time or step on the driver
     - E + 1, with E the epoch of its previous word
   * - Set-time on a valid instance while the bus is invalid
     - E + 1, with E its ``tod_epoch``, which every valid instance shares
   * - Set-time on an invalid instance while another instance has valid time
     - ``SET_SEC_HI.epoch`` + 1, which differs from the chip epoch when you
       follow the rule above
   * - Set-time on an invalid instance while no instance has valid time
     - ``SET_SEC_HI.epoch`` + 1, which is new everywhere because no
       instance holds a valid epoch
   * - Handover
     - E unchanged, because time is continuous
   * - Set-time while another instance drives
     - Undefined. Two drivers at once are a software error.

A bit on the bus that marks a change of time would not help, because the
receivers must agree on the epoch that the driver chose, and the driver that
lacks the chip epoch is also a receiver of its own word. The information has
to come from an instance that holds the epoch, and software is the only path
from one instance to another while the bus is invalid.

1PPS
~~~~

``pps_out`` is high in cycles c + 1 to c + ``PPS_WIDTH`` for every cycle c
in which ``tod_valid`` is high in c and c - 1 and the seconds of
``tod(c) - PPS_OFFSET`` differ from those of ``tod(c - 1) - PPS_OFFSET``.
``PPS_OFFSET`` is signed nanoseconds, with magnitude below 10^9, and the value
applied to ``tod(c)`` is the one of cycle c - 4. ``PPS_WIDTH`` is read in
cycle c. A new second during a pulse restarts its width. ``PPS_WIDTH`` = 0
disables the output. A write to ``PPS_WIDTH``, also of 0, does not change a
pulse that has started.

``pps_in`` is synchronized by ``PPS_SYNC_STAGES`` = 2 flops. Let c be a cycle
in which ``pps_in`` is high at the clock edge that ends c and was low at the
edge that ends c - 1. The event reports the local time ``tod_*`` of cycle c
(fraction truncated to 32 bits) with its epoch and valid bit, in an
``EV_PPS_IN`` record, the ``PPS_*`` capture registers and ``CNT_PPS_IN``. The
time counter issues the record in cycle c + ``PPS_SYNC_STAGES`` + 1. Every
other field of the record is zero. While ``rst_n`` is low, ``pps_in`` counts
as low, so a ``pps_in`` that is high at the end of the first cycle after reset
gives an event for that cycle, with the reset state of ``tod_*``
(``ts_valid`` clear).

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
MAC's own reference point. ``RX_LATENCY`` is the fixed time from the wire to
that point on receive, and ``TX_LATENCY`` the fixed time from that point to
the wire on transmit, so both timestamps refer to the wire. ``tod(c)`` stands
for the start of cycle c. The 4 lanes of ``LANE_TIME`` (reset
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

An IPv4 fragment (non-zero offset or MF set) is not PTP. An IPv4 header with
IHL below 5 is taken as 20 bytes long to find the UDP header. The IP version
field, the IPv4 header checksum and the UDP length are not checked. A TPID,
EtherType or destination port counts only when the frame holds both of its
bytes, so a frame that ends before its UDP destination port is not PTP.
``vlans`` counts the tags of every frame, PTP or not.

A PTP frame is malformed when any of these holds:

* The frame ends before the end of the PTP header (34 bytes), or before the
  end of the body fields that its message type uses: the body timestamp for
  Sync, Delay_Req, Follow_Up and Delay_Resp, and requestingPortIdentity for
  Delay_Resp.
* An IPv4 header has IHL below 5.
* versionPTP (low nibble of byte 1) is not 2.

The parser extracts messageType, versionPTP, domainNumber, flagField,
correctionField, sourcePortIdentity, sequenceId, the 10-byte body timestamp
and requestingPortIdentity. Bytes beyond the end of the frame read as zero,
also inside a field that the frame reaches only in part.

Ingress path
------------

Timing
~~~~~~

``rx_in_tready`` is high in every cycle out of reset. A beat transferred on
``rx_in`` in cycle c enters the output buffer in cycle c + ``D_RX``
(``D_RX`` = 4). The buffer holds up to 64 beats and presents its oldest beat
on ``rx_out`` in every cycle in which it holds one, including the cycle in
which that beat entered. While ``rx_out_tready`` is high, every beat
therefore leaves exactly ``D_RX`` cycles after it arrived, with the gaps of
``rx_in`` preserved. Frame contents never change except where a frame is cut
below. Frames are delimited by ``tlast``, and the ``start`` bit is only used
to find the first frame after reset. The buffer stores ``tkeep`` as the index
of the last byte, so ``rx_out_tkeep`` equals ``rx_in_tkeep`` only for beats
that keep the ``tkeep`` rule of `Streams`_.

Buffer occupancy is counted at the start of a cycle, before that cycle's
``rx_out`` transfer. A beat that enters while 63 beats are held is written
with ``tlast`` and the error flag set and ends its frame on ``rx_out``, even
when it is the frame's own last beat. The later beats of that frame are
discarded. A frame whose first beat enters while 64 beats are held is
discarded whole. The buffer also keeps the sideband of at most 32 frames, one
for each frame whose last beat it holds, so a frame whose first beat enters
while the last beats of 32 frames are held is discarded whole as well. Unless
the buffer holds frames of one beat, such as frames cut at their first beat,
this limit can act only while 63 beats are held, and it then discards a frame
that the beat limit would have cut to one beat. Each cut or discarded frame increments ``CNT_RX_OVERFLOW``
once and sets ``STATUS.rx_overflow``. The new last beat of a cut frame
carries the frame's timestamp, but its classification reads as not PTP
(``encap`` 3, all other classification fields zero), because the cut comes
before the parser has seen the end of the frame.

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
If the last beat is taken from ``rx_in`` in cycle L, the domain, parent
identity and port identity are read in cycle L + 3 (``PARSE_LAT``), the role
and ``servo_en`` in cycle L + 4 (``D_RX``), and the request follows one cycle
later.
The error marks of an overflow cut and of the first frame after reset do not
suppress the request, because they concern ``rx_out`` only.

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
``CNT_RX_DELAY_RESP`` or ``CNT_RX_OTHER_PTP`` for a good PTP frame. The
ingress path sends no event records.

Egress path
-----------

Acceptance and merge
~~~~~~~~~~~~~~~~~~~~

After reset, ``tx_in`` discards beats up to and including the first beat with
``tlast`` set, and the following beat starts the first frame. A frame whose
``tmpl`` bit is set on its first beat is a template. Its first beat is
taken like any first beat, and its later beats in every cycle in which they
are valid. A template is never transmitted. It is written into a free slot of
the template buffer with its parse result. Without a free slot, or when the template is longer
than 8 beats (256 bytes), it is dropped with an ``EV_TEMPLATE_DROP`` event.

Filled frames from the engine and frames from ``tx_in`` are merged at frame
boundaries at the ``tx_in`` acceptance point. When both wait, they alternate.
While a filled frame passes, ``tx_in_tready`` is low. Frames from ``tx_in``
leave in their order, and filled frames leave in the order of their jobs. The
interleaving between the two is otherwise free.

Rewrite pipe
~~~~~~~~~~~~

Every accepted frame passes an elastic pipe of ``D_TX`` stages (``D_TX`` =
9) and one skid beat. A beat moves on whenever the stage ahead of it is empty
or moving, so gaps close up. While ``tx_out_tready`` is high and no earlier
frame is still waiting, a beat accepted in cycle c leaves on ``tx_out`` in
cycle c + ``D_TX``, for every frame without a gap.

``D_TX`` is the parser latency (``PARSE_LAT`` = 3), plus two beats, plus
three compute stages, plus the output register. Two beats is the farthest
that the last byte the parser needs (the end of requestingPortIdentity) can
follow the first changed field. This happens on untagged IPv6 and on IPv4
with IHL 15 and two tags.

A frame with a gap can be held at the output until its rewrite is final,
while its later beats keep entering. A hold starts at the beat that holds the
first field that the rewrite can change, which is the UDP checksum, or the
correctionField on L2, and ends before the beat that holds the 54th byte of
the PTP message (the end of requestingPortIdentity), or the last beat of a
shorter frame. Let N be the cycle in which that beat is accepted. While
``tx_out_tready`` is high, the held beats leave back to back from cycle N +
``D_TX`` - 2 on, and that beat keeps the fixed latency ``D_TX``. A single held
beat is therefore followed by one cycle without a beat. Only PTP frames (see
`Parser`_) can be held. Every other frame keeps the fixed
latency with gaps as well.

The output never reorders frames and never changes bytes outside the fields
below. ``tx_in_tready`` falls only when the pipe and the skid beat are full
because of ``tx_out`` backpressure, or while a filled frame passes.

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
     - correctionField = sat(base - delayAsymmetry), when not malformed. A
       Delay_Req uses ``DELAY_ASYM_HI`` and ``DELAY_ASYM_LO`` as they are in
       cycle N + 2, where N is the cycle in which its beat that holds the
       54th byte of the PTP message, or its last beat if the frame is
       shorter, is accepted on ``tx_in``.

``base`` is the frame's own correctionField. ``sat`` computes the exact sum
and clamps it to [-2^63, 2^63 - 1]. A filled frame is rewritten only when it
parses as PTP and is not malformed. Every other frame leaves unchanged.
The abort flag does not change the rewrite, because it arrives with the last
beat, often after the rewritten fields have left.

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
without valid time inserts nothing. The role and enables are read
``CAPTURE_LAT`` cycles after the last beat leaves (``CAPTURE_LAT`` = 4), and
the insert or event follows one cycle later.

An ``EV_TX_TIMESTAMP`` record carries the timestamp with its valid bit and
epoch. For a PTP frame it also carries messageType, domainNumber, sequenceId
and sourcePortIdentity (in ``port_id``). Its other fields are zero.

Egress counters
~~~~~~~~~~~~~~~

Each frame is counted once when its last beat leaves ``tx_out``:
``CNT_TX_FRAMES`` always, ``CNT_TX_ERRORED`` with the error flag, otherwise
``CNT_TX_MALFORMED`` or ``CNT_TX_PTP`` and one of ``CNT_TX_SYNC`` (two-step
Sync only), ``CNT_TX_DELAY_REQ``, ``CNT_TX_FOLLOW_UP``,
``CNT_TX_DELAY_RESP`` or ``CNT_TX_OTHER_PTP``. A one-step Sync counts as
``CNT_TX_OTHER_PTP``. Every template taken from ``tx_in`` counts in
``CNT_TX_TEMPLATES``, including one that the engine drops, and
``CNT_TX_TIMESTAMPS`` counts every transmit-timestamp event.

Match store
-----------

The store holds 64 entries. Each is keyed by ``{class, domainNumber, port
identity, sequenceId}``, 106 bits, with the classes ``SYNC_TX`` (0),
``DREQ_RX`` (1), ``SYNC_RX`` (2) and ``DREQ_TX`` (3). An entry holds either a
timestamp (with epoch and correction) or a template slot.

Requests come from the ingress path, the egress path and the engine, and age-
out requests are made inside. The store executes one request per cycle, and
the results are as if the requests ran one at a time in issue order. The
store never stalls a source.

Each source presents at most one request per cycle. A request presented in
cycle p waits in the FIFO of its source and can be issued from cycle p + 1.
In every cycle the store issues one request, chosen round-robin among the
sources whose FIFO holds a request and the age-out logic. The order is
ingress, egress, engine, age-out, and the search starts after the requester
issued last (at ingress after reset). The outcome of a request issued in cycle
i appears on the job, measurement and event outputs in cycle i + 7, so a
request presented to an idle store shows its outcome 8 cycles later. An
allocation shows nothing. A reset loses the requests in the FIFOs and the
outcomes in flight.

The ingress and egress FIFOs hold 8 requests and the engine FIFO holds 16.
A FIFO that holds a request is served at least once in every four cycles.
The ingress and egress paths must therefore present at most 7 + floor(n / 4)
requests in any n consecutive cycles. An event message takes at least 84 byte
times on a 100GbE line, about four cycles, so a port at line rate meets this
bound. The engine FIFO cannot overflow because each of its requests holds one
of the 16 template slots until the store sends the job for that slot. A
request that finds its FIFO full is lost, and the checker flags it.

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
     - ``EV_TEMPLATE_DUP`` and a drop job for the older slot, newer slot
       stored, age restarted
   * - template
     - no entry, store full
     - ``EV_TEMPLATE_DROP`` and a drop job for the slot
   * - lookup
     - timestamp
     - measurement to the servo, entry freed
   * - lookup
     - none, or a waiting template
     - ``CNT_ORPHAN``, nothing changed
   * - age-out
     - timestamp expired
     - ``EV_TIMEOUT`` with the timestamp, entry freed
   * - age-out
     - template expired
     - ``EV_ORPHAN_TEMPLATE`` and a drop job for the slot, entry freed
   * - flush
     - entry of a class that the role does not own
     - as age-out

Master role owns ``SYNC_TX`` and ``DREQ_RX``, and slave role owns
``SYNC_RX`` and ``DREQ_TX``. Disabled and passive roles own no class. A
template is a Follow_Up (key class ``SYNC_TX``, port = sourcePortIdentity) or
a Delay_Resp (key class ``DREQ_RX``, port = requestingPortIdentity). A
template of any other type is dropped by the engine with
``EV_TEMPLATE_DROP``. A late template, which comes after its timestamp timed
out, waits as an early template and ages out as an orphan.

The store checks neither the role nor the class of a request. Templates must
carry ``SYNC_TX`` or ``DREQ_RX`` and lookups ``SYNC_RX`` or ``DREQ_TX``, and
the checker flags any other pairing. Every request from the engine is a
template, and the store reads only its key and slot.

Outputs
~~~~~~~

Every request yields at most one job, one measurement, one event record and
one counter increment, in the same cycle. A template event always comes with
the drop job for the same slot. The job, measurement and record fields are
as follows. Fields not named are zero.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Fields
   * - Fill job
     - ``drop`` = 0, ``slot`` of the template, ``mcls`` of the key,
       ``epoch`` and ``ts`` of the timestamp
   * - Drop job
     - ``drop`` = 1, ``slot`` to free, ``mcls`` of the key
   * - Measurement
     - ``kind`` = ``MEAS_SYNC`` for ``SYNC_RX`` and ``MEAS_DELAY`` for
       ``DREQ_TX``. ``epoch`` and ``local_ts`` of the stored timestamp (t2 or
       t3), ``remote_ts`` = ``body_ts`` of the lookup (t1 or t4), ``corr`` =
       sat(stored correction + lookup correction)
   * - Event record
     - ``kind``, and ``mcls``, ``domain``, ``port_id`` and ``seq_id`` of the
       key. ``ts_valid``, ``epoch`` and ``ts`` of the timestamp named below,
       ``slot`` of the slot named below

``sat`` is the exact 64-bit signed sum clamped to [-2^63, 2^63 - 1].

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Event
     - Timestamp
     - Slot
   * - ``EV_TIMEOUT``, insert without valid time
     - none (``ts_valid`` = 0)
     - none
   * - ``EV_TIMEOUT``, age-out or flush
     - the stored one
     - none
   * - ``EV_DUPLICATE``
     - the replaced, older one
     - none
   * - ``EV_STORE_FULL``
     - the new one
     - none
   * - ``EV_TEMPLATE_DUP``
     - none
     - the older slot
   * - ``EV_TEMPLATE_DROP``
     - none
     - the new slot
   * - ``EV_ORPHAN_TEMPLATE``
     - none
     - the stored slot

Age
~~~

A global age counter of 8 bits advances once every ``AGE_TICK`` cycles, and
a change of ``AGE_TICK`` restarts the period. An entry records the counter
when it is allocated and when a duplicate replaces it. It expires in the
first cycle in which the counter has advanced by ``AGE_LIMIT`` or more since
then, counted modulo 256, and it stays expired until it is freed.
``AGE_TICK`` or ``AGE_LIMIT`` of zero disables age-out, and expired entries
then wait until it is enabled again.

Expired entries leave one at a time through the arbiter as age-out
requests. The age-out logic chooses an entry from the state of a few cycles
earlier, and the request acts only on the entry it was chosen for. It does
nothing, and its issue slot shows no outcome, when one of the six requests
issued just before it frees or renews that entry, or when the role or the age
configuration changes in between. A renewal does not stop a flush. The age-out
logic does not choose an entry while a request for it is in flight, so after
a request for an entry issues in cycle i, the next request for the same entry
issues in cycle i + 6 or later.

Take an entry written by a request presented in cycle p to an idle
store. Its age-out outcome appears in a cycle between p + (``AGE_LIMIT`` - 1)
x ``AGE_TICK`` + 16 and p + ``AGE_LIMIT`` x ``AGE_TICK`` + 15. A later issue
of the writing request moves both bounds by the same number of cycles.
Waiting requests and other expired entries delay the outcome by at most 3
cycles plus four cycles for each age-out request issued ahead of it.

Flush
~~~~~

An entry whose class the current role does not own is flushed as by age-out,
whether it was written before or after the role changed. After a change of
``role`` in cycle r, the first flush outcome appears in cycle r + 9 when no
other request waits, and the others follow as age-out outcomes do. An
age-out or flush request issued in cycle i does nothing when the role changes
in any cycle from i - 1 to i + 3, because its entry was chosen under the role
of cycle i - 2. Its entry is chosen again for an issue in cycle i + 6 at the
earliest, so it leaves in cycle i + 13 or later, even where the first flush
outcome would otherwise come in r + 9. A flush request also does nothing when one of the six
requests issued just before it freed its entry, even when the entry was
allocated again in between. It still takes its issue slot and counts as an
age-out request issued ahead of every waiting entry, so the first outcome then
comes later than r + 9. The flush of an entry allocated by a request issued in
cycle i appears no earlier than cycle i + 13.

When no other request waits, the age-out logic issues a request in every
cycle, each for a different entry. The flushes of n entries that a role
change in cycle r made flushable therefore appear in cycles r + 9 to r + 8 +
n, and n entries that expire in the same cycle leave in n consecutive
cycles.

Outcome counters
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Counted when
   * - ``CNT_SYNC_FOLLOW_UP``
     - a ``SYNC_TX`` timestamp completes with a template (a fill job)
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
   * - ``CNT_ORPHAN``
     - a lookup misses
   * - ``CNT_ORPHAN_TEMPLATE``, ``CNT_TEMPLATE_DROP``, ``CNT_TEMPLATE_DUP``
     - the matching event

Every egress Sync yields exactly one outcome. At every quiet point
``CNT_TX_SYNC`` equals the sum of ``CNT_SYNC_FOLLOW_UP``,
``CNT_SYNC_TIMEOUT``, ``CNT_SYNC_DUPLICATE``, ``CNT_SYNC_STORE_FULL`` and
``CNT_SYNC_TX_TIMESTAMP``. The event queue is a log of the same outcomes and
can overflow. Its drop counter closes the account.

Follow-up and response engine
-----------------------------

The engine holds 16 template slots of up to 8 beats (256 bytes) in one
128 x 256 RAM. Slot s occupies words 8s to 8s + 7. After reset every slot is
free and no job is queued.

Templates
~~~~~~~~~

Template beats reach the engine ``PARSE_LAT`` cycles after they are accepted
on ``tx_in``, with the gaps of ``tx_in``, and are never stalled. At the first
beat of a template the engine takes the
lowest-numbered slot that is free at the start of that cycle, so a slot freed
in the same cycle is not yet chosen. Beats 0 to 7 are written to the slot.

In the cycle after the last beat the engine issues exactly one of two
results. The template request is issued when all of these hold:

* A slot was free at the first beat.
* The template has at most 8 beats.
* The last beat has no abort flag.
* The template is PTP, not malformed, and a Follow_Up or a Delay_Resp.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Request field
     - Value
   * - ``op``
     - ``OP_TEMPLATE``
   * - ``key.mcls``
     - ``SYNC_TX`` for a Follow_Up, ``DREQ_RX`` for a Delay_Resp
   * - ``key.domain``, ``key.seq_id``
     - domainNumber and sequenceId of the template
   * - ``key.port_id``
     - sourcePortIdentity for a Follow_Up, requestingPortIdentity for a
       Delay_Resp
   * - ``slot``
     - the template's slot
   * - all other fields
     - zero

Otherwise the template is dropped. Its slot, if it had one, can be taken by a
template whose first beat comes in the cycle after the dropped template's
last beat, and an ``EV_TEMPLATE_DROP`` record is sent together with a
``CNT_TEMPLATE_DROP`` increment. The record holds ``slot`` (zero when no slot
was free), ``msg_type``, ``domain``, ``seq_id`` and ``port_id``
(requestingPortIdentity for a Delay_Resp, sourcePortIdentity otherwise). For
a template that is not PTP, ``domain``, ``seq_id`` and ``port_id`` are free.
Its other fields are zero. Because an aborted template never reaches the store,
a resent copy of it can still match.

Jobs and filled frames
~~~~~~~~~~~~~~~~~~~~~~

A job names a slot and brings the timestamp t. The engine accepts a job in
every cycle. A job with ``drop`` set frees its slot at once, ahead of any
queued jobs, and sends nothing. The slot can be chosen by a template whose
first beat comes in the next cycle. Other jobs wait in a 16-entry queue,
which cannot overflow because the store holds at most one job per slot.

Each queued job sends the beats of its slot to the merge in job order. The
data of every beat equals the template's, ``keep`` is all ones on every beat
but the last, and the last beat carries the template's own ``keep`` and
``last``. The descriptor, valid with the first beat, is this:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Field
     - Follow_Up (``mcls`` = ``SYNC_TX``)
     - Delay_Resp (``mcls`` = ``DREQ_RX``)
   * - ``ts_write``
     - 1
     - 1
   * - ``ts``
     - {t.sec, t.ns zero-extended to 32 bits}
     - {t.sec, t.ns zero-extended to 32 bits}
   * - ``delta``
     - t.frac[31:16], zero-extended to 64 bits
     - -t.frac[31:16] as a signed 64-bit value

The rewrite pipe applies the descriptor as described in `Rewrite pipe`_.

The first beat of a frame is presented in the third cycle after its job (job
in cycle j, ``valid`` in cycle j + 3), or in the cycle after the previous
frame's last beat is taken, whichever is later. From then on ``valid`` stays
high until the last beat of the last queued frame is taken, so frames leave
one beat per cycle while the merge is ready. A slot is freed when its last
beat is read from the buffer, which is no later than the cycle in which that
beat is taken, so a new template can reuse the slot while the last beats of
its frame still wait at the merge.

Kalman servo
------------

The servo turns the measurements of the match store into step, slew and
increment commands for the master counter. It works while ``CTRL.servo_en``
is set and the role is slave. In every other cycle it holds all of its state
at the reset values below, empties its queue, ignores measurements, and
issues no command, record or count.

A Delay measurement (t3, t4) only stores the slave-to-master difference. A
Sync measurement (t1, t2) forms the mean path delay and the offset, runs one
step of a two-state Kalman filter, and ends with an increment command and
either a step or a slew. All arithmetic is on integers and is specified
exactly below. A float64 model can follow the measurement path bit for bit,
because its values stay below 2^53 in normal operation, and it differs from
the hardware only by the rounding inside the filter.

Servo notation
~~~~~~~~~~~~~~

* ``sat_w(x)`` clamps x to [-2^(w-1), 2^(w-1) - 1], and ``satu(x)`` clamps
  it to [0, 2^63 - 1].
* ``rnd(x, s)`` is ``floor((x + 2^(s-1)) / 2^s)`` for s >= 1 and x for
  s = 0. Every product is formed exactly, and every ``rnd`` of a product is
  passed through ``sat_64`` before it is used.
* ``floor(x / 2^k)`` is an arithmetic right shift. Sums and differences are
  exact unless a ``sat`` or ``wrap64`` (modulo 2^64, read as signed) is
  written.
* ``sec48(a - b)`` is the difference of two 48-bit seconds fields modulo
  2^48, read as a signed 48-bit value.
* ``msb(x)`` is the index of the highest set bit of x > 0, and 0 for x = 0.
* ``ns`` of a local timestamp is its 30-bit field, ``ns`` of a remote
  (message) timestamp its 32-bit field, and ``f16`` is bits [31:16] of the
  fraction of a local timestamp. Remote timestamps have no fraction.

Servo formats
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 38 14 16 32

   * - Quantity
     - Symbol
     - Unit
     - Range
   * - Message differences, path delay, offset
     - d_ms, d_sm, D, z
     - 2^-16 ns
     - signed 64-bit
   * - Interval
     - tau
     - 2^-16 ns
     - [0, 2^52]
   * - Phase
     - theta, Z
     - 2^-32 ns
     - signed 63-bit (about +-1.07 s)
   * - Innovation
     - nu
     - 2^-32 ns
     - signed 64-bit
   * - Frequency, applied frequency
     - y, u
     - 2^-64
     - y signed 57-bit (+-3906 ppm), u signed 54-bit (+-488 ppm)
   * - Phase variance
     - P11
     - 2^-32 ns^2
     - [0, 2^63 - 1]
   * - Predicted phase variance, innovation variance
     - P11m, S
     - 2^(j-32) ns^2
     - [0, 2^63 - 1]
   * - Covariance scale
     - j
     - integer
     - [0, 15]
   * - Phase-frequency covariance
     - P12
     - 2^-56 ns
     - signed 64-bit
   * - Frequency variance
     - P22
     - 2^-88
     - [0, 2^63 - 1]
   * - Slew sum
     - Sigma
     - 2^-16 ns
     - 64-bit, wrapping

A frequency y means that the local oscillator runs fast by the factor
1 + y, so the servo sets the frequency word to ``NOMINAL_INCR`` x (1 - u),
with u the frequency it applies. Phase is local time minus master time.

Servo parameters
~~~~~~~~~~~~~~~~

The parameters are read from ``SERVO_PARAM0`` to ``SERVO_PARAM7`` whenever
they are used. Unlisted bits are ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 18 40 32

   * - Register
     - Name
     - Meaning and unit
     - Reset
   * - 0
     - R
     - [31:0] measurement noise variance, 2^-8 ns^2. Zero acts as 1.
     - 256 (1 ns^2)
   * - 1
     - Q_PHASE
     - [31:0] phase variance added per 2^30 ns of interval, 2^-24 ns^2
     - 16384 (2^-10 ns^2)
   * - 2
     - Q_FREQ
     - [31:0] frequency variance added per 2^30 ns of interval, 2^-84
     - 16777216 (2^-60)
   * - 3
     - GATE
     - [15:0] gate factor, 2^-4. A sample is rejected when nu^2 > GATE x S.
     - 256 (16, four standard deviations)
   * - 4
     - STEP_THRESHOLD
     - [29:0] phase magnitude above which the servo steps, ns
     - 1000
   * - 5
     - DELAY_SHIFT, REJECT_LIMIT
     - [4:0] shift k of the path-delay average, [15:8] consecutive rejected
       samples that restart the filter, 0 for never
     - 0x0804 (k = 4, limit 8)
   * - 6
     - P0_PHASE
     - [31:0] phase variance after the filter is anchored, 2^-8 ns^2
     - 256 (1 ns^2)
   * - 7
     - P0_FREQ
     - [30:0] frequency variance at a restart, 2^-56
     - 2^30 (2^-26, about (122 ppm)^2)

Below, R' = max(R, 1) x 2^24, k = DELAY_SHIFT and L = min(``SLEW_SHIFT``,
24).

Servo state
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - State
     - Meaning
   * - theta, y, u
     - phase, frequency and applied frequency
   * - P11, P12, P22
     - covariance
   * - D, Dvalid
     - mean path delay and its valid bit
   * - DSM, Sigma3, DSMvalid
     - stored slave-to-master difference, the slew sum when it was stored,
       and its valid bit
   * - Sigma
     - sum of every slew offset the servo has issued
   * - T2, T2valid
     - previous t2 (seconds, nanoseconds, f16) and its valid bit
   * - T1
     - previous t1 (seconds, nanoseconds)
   * - INIT
     - the filter has been anchored since the last restart
   * - Yvalid
     - the frequency has been estimated since the servo became active
   * - REJ
     - consecutive rejected samples, 8 bits, saturating
   * - Elast, EXPECT
     - last local epoch seen, and a servo step is waiting for its epoch

Every state is zero or clear at reset and while the servo is inactive. In
the first active cycle Elast takes the local epoch (``tod_epoch``).

theta is the estimate of local time minus master time at the t2 of the last
Sync that was processed, less every correction that the servo issued after
that Sync. After a slew it holds only what the slew limit and the rounding
to 2^-16 ns left over, and after a step it is zero. Between two Syncs the
counter runs at ``NOMINAL_INCR`` x (1 - u), so local time drifts from master
time only at the residual frequency y - u, and the prediction advances theta
by (y - u) x tau and nothing else. While y lies within the range of u, u
equals y and the prediction leaves theta unchanged, while the covariance is
still propagated over tau.

Measurement queue and epochs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A measurement is taken in every cycle in which the servo works, including
the first cycle after reset and the first cycle after it becomes active.
It enters a queue of ``SERVO_QUEUE_DEPTH`` = 4 entries. One that
arrives while the queue holds 4 entries at the start of the cycle is dropped
and increments ``CNT_SERVO_MEAS_DROP`` in that cycle. The measurement being
processed is not in the queue. Measurements are processed one at a time in
arrival order. A measurement that arrives while the servo is idle starts in
the second cycle after its arrival, and every command, record and count of
a measurement is issued no later than ``SERVO_UPDATE_MAX`` = 2048 cycles
after it started.

When a measurement starts, the servo applies these rules in order:

1. If the local epoch differs from Elast, DSMvalid and T2valid are cleared,
   INIT is cleared unless EXPECT is set (a software set-time restarts the
   filter), EXPECT is cleared, and Elast takes the local epoch.
2. If the epoch of the measurement differs from the local epoch, the
   measurement is discarded and nothing else changes.

After a step command the servo starts no measurement until the local epoch
differs from Elast, so that no timestamp from before the step is used. If
the epoch has not changed ``SERVO_STEP_WAIT`` = 1024 cycles after the
command (for example when the instance does not drive),
INIT and EXPECT are cleared and processing resumes.

Delay measurement
~~~~~~~~~~~~~~~~~

With t3 the local and t4 the remote timestamp and ``corr`` the measurement's
correction (Delay_Req correctionField as sent plus Delay_Resp
correctionField):

1. ``ds = sec48(t4.sec - t3.sec)``. If ``|ds| >= 2``, DSMvalid is cleared and
   processing ends.
2. ``DSM = sat_64((ds x 10^9 + t4.ns - t3.ns) x 2^16 - t3.f16 - corr)``,
   ``Sigma3 = Sigma``, and DSMvalid is set.

Sync measurement
~~~~~~~~~~~~~~~~

With t1 the remote and t2 the local timestamp and ``corr`` the measurement's
correction (Sync plus Follow_Up correctionField), the steps are these, in
this order:

1. Seconds check. ``ds = sec48(t2.sec - t1.sec)``. If ``|ds| >= 2``, the servo
   issues a forced step with offset {sec = -ds modulo 2^48, ns = 0, frac = 0}
   and its record and count (see `Servo commands and records`_), clears INIT,
   DSMvalid and T2valid, sets EXPECT, and ends processing. It issues no
   increment or slew, and the remaining second or less is corrected by a
   later measurement.

2. Master-to-slave difference. The ingress half of delayAsymmetry is applied
   here, because the egress path already subtracts it from the Delay_Req
   correctionField::

     X    = (ds x 10^9 + t2.ns - t1.ns) x 2^16 + t2.f16
     d_ms = sat_64(sat_64(X - corr) - delayAsymmetry)

3. Path delay. When DSMvalid is set, the stored difference is first moved
   by every slew issued since it was stored::

     dc = sat_64(DSM - wrap64(Sigma - Sigma3))
     h  = floor((d_ms + dc) / 2)
     Dn = sat_64(D + sat_64(floor((h - D) / 2^k)))    when Dvalid
     Dn = h                                           otherwise

   When DSMvalid is clear and Dvalid is set, Dn = D. When both are clear,
   the measurement is discarded and nothing changes. While Yvalid is clear
   and Dvalid is set, Dn = D as well, so the path delay keeps its first
   value until the frequency is known. Note that every Sync with a valid
   stored difference forms a path-delay sample, so one Delay exchange can
   serve several Syncs.

4. Offset. ``z = sat_64(d_ms - Dn)`` and ``Z = sat_63(z x 2^16)``.

5. Anchor. When INIT is clear, the filter is anchored on this sample:
   theta+ = Z, nu = Z, P11 = P0_PHASE x 2^24, P12 = 0, P22 = P0_FREQ x 2^32
   and REJ = 0, while y keeps its value. INIT is set, and processing
   continues at step 9 without prediction or gate.

6. Interval and prediction. The interval is measured on local time when
   T2valid is set, and otherwise on master time (after a step, whose epoch
   change invalidates T2)::

     (c, p) = (t2, T2) when T2valid, else ({t1.sec, t1.ns, 0}, {T1, 0})
     dsi    = sec48(c.sec - p.sec)
     tau    = 0                                        when dsi < 0
     tau    = 2^52                                     when dsi > 64
     tau    = clamp((dsi x 10^9 + c.ns - p.ns) x 2^16 + c.f16 - p.f16, 0, 2^52)
                                                       otherwise

     a     = rnd(tau x P22, 48)
     P12m  = sat_64(P12 + a)
     W     = sat_64(P12 + P12m)
     j     = max(0, msb(tau) + msb(sat_64(|W|)) - 99)
     b     = rnd(tau x W, 40 + j)
     P11m  = satu(sat_64(rnd(P11, j) + b) + rnd(tau x Q_PHASE, 38 + j))
     P22m  = satu(P22 + rnd(tau x Q_FREQ, 42))
     thm   = sat_63(theta + rnd(sat_64(y - u) x tau, 48))

   In real terms this is P11 + 2 tau P12 + tau^2 P22 + q_phase tau, P12 +
   tau P22 and P22 + q_freq tau with tau in ns and the q in units per 2^30
   ns. The covariance scale j is zero unless the predicted phase variance
   could leave the range of 2^-32 ns^2 units. That happens at long intervals
   while P22 is large, for example at the first prediction after an anchor
   at a 1 s interval with the reset ``P0_FREQ``. P11m and S are then counted
   in units of 2^(j-32) ns^2, so b stays below 2^61.

7. Innovation and gate::

     nu  = Z - thm
     S   = sat_64(P11m + rnd(R', j))
     nu2 = rnd(nu x nu, 32 + j)
     G   = rnd(GATE x S, 4)

   The sample is rejected when nu2 > G (both through ``sat_64``). A rejected
   sample sets theta = thm, P11 = P11m, P12 = rnd(P12m, j), P22 =
   rnd(P22m, j), T2 = t2 with T2valid set and T1 = t1, increments REJ, and
   issues ``EV_SERVO_OUTLIER`` and ``CNT_SERVO_OUTLIER``. With j > 0 it
   thus keeps the predicted covariance divided by 2^j. When REJECT_LIMIT is
   non-zero and REJ >= REJECT_LIMIT, INIT is cleared, so the next sample
   anchors the filter with the initial covariance and is accepted without
   gate, and the step or slew decision follows from it. A rejected sample
   changes nothing else and issues no command.

8. Gain and update. With e = msb(S) (S >= 2^(24 - j), so 9 <= e <= 62)::

     rho   = floor(2^124 / (S x 2^(62 - e)))
     K1    = rnd(P11m x rho, e)
     K2    = rnd(P12m x rho, 62)
     theta+ = sat_63(thm + rnd(K1 x nu, 62))
     y     = sat_57(y + rnd(K2 x nu, e + j - 8))
     P11   = satu(satu(P11m - rnd(K1 x P11m, 62)) x 2^j)
     P12   = sat_64(P12m - rnd(K1 x P12m, 62))
     P22   = satu(P22m - rnd(K2 x P12m, e + j - 8))
     REJ   = 0

   K1 is P11m / S in units of 2^-62, and K2 is P12m / S in units of
   2^-(e + 24 + j) per ns. rho is the reciprocal of S normalized to (2^61,
   2^62].

9. Commit. D = Dn with Dvalid set, T2 = t2 with T2valid set, T1 = t1.

10. Control. ``u = sat_54(y)``, and the servo issues the increment command
    ``incr = NOMINAL_INCR - rnd(NOMINAL_INCR x u, 64)``. In the same cycle
    it issues one of these:

    * Hold, when Yvalid is clear. The slew is issued with c = 0, so theta =
      theta+ and Sigma does not change. When the sample did not anchor the
      filter, it gave the first frequency estimate. Yvalid is then set and
      INIT, Dvalid and DSMvalid are cleared (see `Acquisition`_).
    * Step, when ``|theta+| > STEP_THRESHOLD x 2^32``. With v = -theta+, n =
      floor(v / 2^32), sec = floor(n / 10^9), the offset is {sec modulo
      2^48, n - sec x 10^9, v - n x 2^32}. theta = 0, DSMvalid and T2valid
      are cleared, EXPECT is set, and the step record and count are issued.
    * Slew otherwise, with offset ``c = clamp(rnd(-theta+, 16), -2^(15+L),
      2^(15+L))`` in 2^-16 ns. theta = theta+ + c x 2^16 and Sigma =
      wrap64(Sigma + c). A slew is issued after every accepted sample, also
      when c is zero.

The slew limit keeps the slew step below half the frequency word. A step
changes Sigma in no way, because it invalidates the stored difference.

Acquisition
~~~~~~~~~~~

A path-delay sample pairs a Sync with a stored difference taken earlier, so
it carries half the drift of local time between t3 and t2. Before the
frequency is known this is large, for example 25 us at 100 ppm with a Delay
exchange half of a 1 s interval before the Sync. The servo therefore
corrects the phase only after it has measured the path delay at the
corrected frequency. From reset, with a Delay exchange between every two
Syncs, acquisition runs as follows:

1. The first Sync with a stored difference anchors the filter and seeds D.
   The phase is held.
2. The next Sync gives the first frequency estimate, with the same D, and
   the increment command applies it. The phase is held, and the filter is
   restarted without its path delay.
3. The next Sync with a stored difference taken after that increment
   anchors the filter again with a new D, and steps or slews by the whole
   phase.
4. Every later Sync is tracked in the ordinary way.

A later restart of the filter (a set-time, a step timeout or
``REJECT_LIMIT``) leaves Yvalid set, so the anchor of that restart corrects
the phase at once.

With the reset parameters, an oscillator within +-100 ppm, a start offset
within the phase range (about +-1.07 s), a Sync interval from 20 us to 1 s, a Delay exchange between
every two Syncs and at most 0.1 ns rms of packet delay variation, the servo
must meet these limits. Syncs are counted from the first one after the
servo becomes active.

* It issues at most one step. A start offset of about 1 s or more can add a
  forced step when the seconds fields of a Sync are two apart.
* It rejects no sample.
* From the fifth Sync on, every Sync is accepted without a step, and the
  time error at its t2, before the Sync's own correction, is below 10 ns.

Servo commands and records
~~~~~~~~~~~~~~~~~~~~~~~~~~

Commands are one-cycle pulses on the servo command port. The increment and
the step or slew of one Sync are issued in the same cycle. The servo never
issues a set-time.

``EV_SERVO_STEP`` (forced and ordinary steps) and ``EV_SERVO_OUTLIER``
records carry ``ts_valid`` = 1, ``epoch`` = the measurement's epoch and
``ts`` = t2. Every other field is zero. Each record is sent in the same cycle
as its count, ``CNT_SERVO_STEP`` or ``CNT_SERVO_OUTLIER``, and in the cycle
of the commands when there are commands.

Servo readback
~~~~~~~~~~~~~~

``SERVO_STATE0`` to ``SERVO_STATE15`` change together, once at the end of
the processing of each measurement and at a step timeout. When a measurement
issues commands, the registers change 3 cycles after them. They read zero
while the servo is inactive and after it becomes active until the first
measurement has been processed. 64-bit values are split into a low register
(bits 31:0) and the next register (bits 63:32).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Register
     - Value
   * - 0, 1
     - theta+ of the last accepted or anchoring sample, the phase estimate
       before its correction, 2^-32 ns
   * - 2, 3
     - y, 2^-64
   * - 4, 5
     - D, 2^-16 ns
   * - 6, 7
     - nu of the last sample that reached step 5 or 7, 2^-32 ns
   * - 8, 9
     - P11, 2^-32 ns^2
   * - 10, 11
     - P12, 2^-56 ns
   * - 12, 13
     - P22, 2^-88
   * - 14
     - [0] INIT, [1] Dvalid, [2] DSMvalid, [3] T2valid, [4] EXPECT, [5]
       Yvalid, [11:8] Elast, [23:16] REJ
   * - 15
     - count of accepted and anchoring samples, 32-bit, wrapping

Servo limits
~~~~~~~~~~~~

The slew correction of the stored difference counts a slew at the moment it
is issued. It is exact when every slew has finished before the next t2, that
is when 2^L cycles plus the update time are shorter than the Sync interval,
and when no slew is issued between a t3 and the processing of its Delay
measurement. The path-delay sample of a Sync also carries half the drift of
local time between t3 and t2, about y x (t2 - t3) / 2 before the frequency
has converged. An offset of more than about 1.07 s is reduced by the forced
step and then by steps of at most 2^30 ns.

The covariance scale keeps P11m in range at every interval. The Sync
interval is limited instead by P12m, which saturates when tau x P22 exceeds
128 ns. Before the frequency has converged, this allows about 8 s with the
reset ``P0_FREQ`` and 4 s with its largest value. An accepted sample with
j > 0 differs from exact arithmetic only by the rounding of P11m and S, so a
float64 model needs j only for the ranges of the values counted in units of
2^(j-32) ns^2, for the gate and for a rejected sample.

Registers
---------

The block has a 4 KiB APB window of 32-bit registers. Every access completes
in its first access cycle. The address is decoded in the setup phase, so
``paddr`` and ``pwrite`` must hold through the access phase as APB4 requires.
``paddr[1:0]`` must be zero. An access to an unmapped or unaligned address
completes with ``pslverr`` high, reads zero and changes nothing. Writes to
read-only registers are ignored without an error, and write-only registers
read zero. Bits outside the listed fields read zero and ignore writes.
``prdata`` is zero outside access phases.

``pstrb`` selects the bytes written in read-write registers and the bytes of
``STATUS`` that a write clears. A ``TIME_CMD`` write acts only when
``pstrb[0]`` is set. Any write to ``EVQ_POP`` pops, whatever its ``pstrb``. A
write takes effect in the cycle after its access phase. Read data reflect the
state at the access phase.

An access that is in its access phase when ``rst_n`` falls waits with
``pready`` low. The master holds it as APB4 requires, and it completes in the
first cycle after reset like any access: a write takes effect on the reset
state and a read returns reset values.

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
     - [15:0] seconds[47:32], [19:16] epoch of a set-time without valid time
       (see `Epochs`_)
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
     - ``SERVO_PARAM_RESET``
     - see `Servo parameters`_
   * - 0x1C0 to 0x1FC
     - SERVO_STATE0 to 15
     - RO
     - 0
     - see `Servo readback`_
   * - 0x200 + 4i
     - COUNTER i
     - RO
     - 0
     - counter i of the table below, 32-bit, wrapping

A snapshot captures ``tod_*`` of the cycle of the ``TIME_CMD`` access phase.
``PPS_*`` take the timestamp and valid bit of every ``EV_PPS_IN`` record from
the time counter, whether or not the event queue keeps the record.
``SNAP_*`` and ``PPS_*`` are read as four registers, and the values are held
until the next snapshot or capture.

Status and interrupt
~~~~~~~~~~~~~~~~~~~~

Each sticky bit of ``STATUS`` is set by the event below and reads as set from
the cycle after it. Writing one to a sticky bit clears it from the cycle after
the access phase. When its event occurs in the cycle of that access phase,
the bit stays set. ``evq_nonempty`` is high while ``EVQ_STATUS`` is non-zero
and ignores writes.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Bit
     - Set by
   * - handover_err, echo_mismatch, time_lost
     - the time counter, as described in `Time bus`_
   * - evq_overflow
     - a record dropped by the event queue
   * - store_full
     - an increment of ``CNT_SYNC_STORE_FULL`` or ``CNT_STORE_FULL_OTHER``
   * - template_drop
     - an increment of ``CNT_TEMPLATE_DROP``
   * - rx_overflow
     - an increment of ``CNT_RX_OVERFLOW``
   * - servo_step
     - an increment of ``CNT_SERVO_STEP``
   * - servo_outlier
     - an increment of ``CNT_SERVO_OUTLIER``
   * - pps_in
     - an increment of ``CNT_PPS_IN``

``irq`` is high in every cycle in which ``STATUS & IRQ_EN``, as read in that
cycle, is non-zero. It has no delay of its own, so it falls in the cycle
after the access phase of the write that clears the last enabled bit.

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
increment counts. An increment made in cycle c is read from cycle c + 3 on,
two cycles after the sticky bit that it sets. Counters are cleared only by
reset.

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

Unused fields are zero, and the reserved bits read zero whatever a source
sends.

Event queue
~~~~~~~~~~~

Six sources feed the queue, in this round-robin order: the time counter, the
ingress path, the egress path, the match store, the engine and the servo.
Each source can present one record per cycle and is never stalled. The
record enters a buffer of ``EVQ_SRC_DEPTH`` = 4 records that belongs to its
source. In every cycle one record moves from the buffers into the queue,
taken from the next source after the one that moved last that has a record
waiting. A record presented in cycle c therefore moves in cycle c + 1 when no
other source waits, and from cycle c + 2 on it is counted in ``EVQ_STATUS``
and, in an empty queue, shown in ``EVQ_DATA*``.

A record is dropped in two cases:

* It is presented while its source's buffer holds 4 records at the start of
  the cycle.
* It moves in a cycle in which ``EVQ_STATUS`` reads 64 and which is the
  access phase of no pop. A pop with its access phase in that cycle makes
  room, and the record is kept.

Every dropped record increments ``CNT_EVQ_DROP`` once and sets
``STATUS.evq_overflow``. A source alone that presents a record in every cycle
never fills its buffer. Records that several sources present together in a
long burst can fill a buffer before the queue is full, because the queue
takes one record per cycle. From 32 cycles after the last record is
presented, the records presented equal the records popped plus
``EVQ_STATUS`` plus ``CNT_EVQ_DROP``.

Records from one source keep their order. Records from different sources
are ordered by the cycle in which they move. A write to ``EVQ_POP`` removes
the head record, and the next access already reads the new head. A pop acts
on the queue as a read in its access phase shows it, at the same clock edge
as a record that moves in that cycle. A pop whose access phase reads
``EVQ_STATUS`` as 0 is ignored, also when a record moves in that cycle.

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
     - All are written unless the queue or a source's buffer fills (see
       `Event queue`_). They enter the queue in the round-robin order
       given there.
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
