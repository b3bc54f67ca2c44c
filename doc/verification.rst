Verification
============

Testbench
---------

The frame tests and the timestamp accuracy tests run in the single-port
harness ``gq_tb_single``. Their stimulus comes from description classes in
``dv/tb/gq_frame_pkg.sv``, whose fields are ``rand`` and whose weights sit in
named constraint blocks. A random test draws a description with
``randomize()``, and a directed variant adds its own constraints with
``randomize() with {...}``. The description then builds the frame bytes, and
the port model (``dv/tb/gq_port_model.sv``) and the scoreboard
(``dv/tb/gq_frame_scoreboard.sv``) predict every output from those bytes, so
no test needs to know what it drew. The directed frame tests set the fields
of the same classes by hand and draw nothing.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class
     - Draws
   * - ``gq_frame_spec``
     - A PTP frame. Encapsulation L2, UDP over IPv4 and UDP over IPv6 in the
       ratio 3:4:3, and zero, one or two VLAN tags in the ratio 2:1:2 with
       each TPID 0x8100 or 0x88A8. IPv4 frames have IHL 5, 6 to 14 and 15 in
       the ratio 3:4:3, and one in ten has a zero UDP checksum. Nine frames
       in ten use the test's own domain, and nine Syncs in ten are two-step.
       sequenceId falls within 2 of 65535 and within 2 of 0 with 20% each.
       correctionField is 2^63 - 1 or -2^63 with 10% each, within 2^16 of
       either limit with 10% each, within 2^16 of zero with 40%, and
       elsewhere with 20%. The nanoseconds of the body timestamp are within
       10 of the rollover at 10^9 in 60% of frames. The payload is empty, 1
       to 32 bytes or 33 to 400 bytes in the ratio 3:1:1.
   * - ``gq_other_spec``
     - A frame that is not PTP: another EtherType, or UDP over IPv4 or IPv6
       to a port other than 319 and 320, in the ratio 2:1:1, padded to at
       least 60 to 64, 65 to 300 or 301 to 1500 bytes in the ratio 3:4:3.
   * - ``gq_dreq_spec``
     - A Delay_Req with the weights of ``gq_frame_spec``.
   * - ``gq_template_spec``
     - A Follow_Up or Delay_Resp that answers a drawn Sync or Delay_Req. The
       header stack and the key are copied from that frame after the draw,
       and the correctionField base has the weights above. Three Follow_Up
       templates in ten go out ahead of their Sync. The others wait 0 to 20,
       21 to 200 or 201 to 400 cycles (ratio 3:5:2), and a Delay_Resp
       template waits 100 cycles more. The payload stays within one template
       slot.
   * - ``gq_gap_spec``
     - Idle cycles in front of each beat of a frame: none, sparse, before
       every beat or long (ratio 5:3:1:1), with 0, 1 to 6 or 7 to 40 idle
       cycles before the first beat (ratio 4:4:2).
   * - ``gq_ready_spec``
     - The ``tready`` pattern of a sink: always ready, ready at random, or
       ready with stall bursts (ratio 2:5:3), at 50% to 99% ready and with
       bursts of up to 40 cycles.

The frame tests ``frm_random_master`` and ``frm_random_slave`` draw one
exchange (class ``gq_exchange`` in ``dv/tb/gq_frame_tests.sv``) and each of
its PTP frames with its own ``randomize()`` call. A drawn non-PTP frame serves
two exchanges with new payload bytes, because these frames carry no weighted
corner. The tests draw a new gap pattern every 8 exchanges and new sink
patterns every 25. A sequenceId that is still open in the store or was sent
in the last 3,000 cycles is replaced by a free one of the same weight bucket,
or drawn again when none is free, because two exchanges on one key could race
through the store arbiter and leave the outcome free. The accuracy tests
``acc_*`` send bursts of 16 to 256 frames. They draw the length, the share of
non-PTP frames and the idle time of each burst from ``$urandom`` with fixed
weights, a header stack with ``randomize()`` every 4 bursts and a sink pattern
every 16 bursts, and take the sequenceId and message type of each frame from
``$urandom``. The egress Follow_Up template is drawn with every fourth egress
header stack and copies the stack and key of the others without a draw.

Verilator hands every ``randomize()`` call to the z3 solver. A draw of a frame
description takes about 50 ms of solver time and a draw of an exchange or a
pattern about 5 ms, so a random frame test spends most of its processor time
in the solver. Fields that a draw fixes anyway (the sourcePortIdentity, and
the message type where the test names it) are set before the draw with their
``rand_mode`` off. The solver then spends a round on each bit that a weight
fixes in the exchange and pattern classes, so their fields are only as wide as
their ranges. Note that the solver runs in a child process that the simulator
does not wait for, so ``/usr/bin/time`` on a simulation leaves its time out
(``perf stat`` counts it).

At the end, each random test prints what it drew: the frames per header
stack and number of tags, the IHL values, sequenceIds next to the wrap,
correctionFields at and near both limits and near zero, body timestamps next
to a rollover, and the exchange, gap and sink pattern counts. The test fails
when any of the nine header stacks, IHL 5 or 15, either side of the
sequenceId wrap, either correctionField limit, a correctionField near zero
or a body timestamp next to a rollover was never drawn.

Seeds and draws
~~~~~~~~~~~~~~~

``+SEED`` seeds the simulation's random generator before any description is
created, and every object's ``randomize()`` draws from it, so the same seed
repeats the same run. ``make test`` runs every simulation test from a random
initial state, with ``+verilator+rand+reset+2`` and ``+verilator+seed+`` set
to the test's ``+SEED`` (or 1 where it has none), and you must give both
arguments to repeat a run by hand. The frame and lock tests assert ``rst_n``
from time zero and drive the stream and port inputs with plain assignments,
because Verilator skips a clocking block drive that repeats the block's
previous value, which also starts at random. ``+POWER_UP_RESET=N`` holds
``rst_n`` low for exactly the first N clock edges of a frame test, and the
single-port harness starts its time bus flops empty so that a power-up reset
of one edge sees no word that no instance sent. Note these limits of Verilator
5.052, which the classes work around:

* A ``dist`` picks its bucket before the solver sees the other constraints.
  A ``randomize() with`` that fixes a weighted field therefore fails unless
  that field's weight block is switched off with ``constraint_mode(0)``. The
  classes keep each weight in its own block for this reason, and every draw
  is checked, so a failed draw is a test error.
* Array size constraints are mishandled, so payloads are sized by the scalar
  ``payload_extra`` and filled in ``post_randomize``.
* ``$urandom`` called directly inside ``if`` or ``case`` in a loop gives
  skewed values, so every procedural draw goes through a function
  (``urange``, ``chance``, ``chance_per_mille``, ``urand64`` and
  ``urand_byte``).
* A package that calls ``randomize()`` ahead of the first use of
  ``semaphore`` hides the standard package, so the scoreboard names
  ``std::semaphore`` in full.

Release audit
-------------

The table below lists every feature, invariant, corner case, register group,
event, counter, error outcome and reset of the specification and the
requirements, with the top-level tests that check it. A test is named only
where it compares the item with the port model, the time model, the float
servo model or the scoreboard, and does not merely exercise it. The frame
tests (``frm_*``) check every output frame, ``rx_out`` beat, event record,
counter and the sticky bits of the store and the ingress buffer at each quiet
point. The time tests (``tod_*``, ``reg_*``, ``sys_*``) check ``tod_*``, every
bus word, 1PPS out and every APB read of the registers they model in every
cycle. *Unit only* marks an item that only a unit testbench or a formal run
checks. *Not checked* marks an item that no test checks.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Top-level tests
   * - Outputs low and every ``tready`` and ``pready`` low in reset
     - ``frm_reset_rx``, ``frm_reset_tx``, ``frm_reset_state``,
       ``tod_after_reset``, ``reg_reset_access``, ``sys_rx_reset``
   * - Reset in mid-traffic on each path, frame and access in the first cycle
       after it
     - ``frm_reset_rx``, ``frm_reset_tx``, ``frm_reset_state``,
       ``frm_reset_short``, ``reg_reset_access``
   * - Reset of one to four cycles, one to four cycles after a start beat on
       ``rx_in``, and a power-up reset of one clock edge, with no checker
       firing
     - ``frm_reset_short``
   * - Reset of one instance alone, driver and receiver, access in the first
       cycle after it
     - ``sys_rx_reset``, ``sys_driver_reset``, ``sys_reset_takeover``,
       ``sys_random``
   * - Store, template buffer and event queue empty after a reset that finds
       them holding state
     - ``frm_reset_state`` (``match_reset`` in the unit bench)
   * - Access whose access phase meets the fall of ``rst_n``
     - ``reg_reset_mid_access``
   * - Ingress resync at the next start beat, egress resync after ``tlast``,
       first output frame marked bad
     - ``frm_reset_rx``, ``frm_reset_tx``, ``frm_reset_state``,
       ``frm_reset_short``, and the first frames of every frame test
   * - Register reset values, access types, bits outside the listed fields,
       ``pslverr``, ``pstrb``, ``prdata`` outside an access
     - ``reg_reset``, ``reg_fields``, ``reg_bad_addr``, ``reg_sticky``,
       every time test
   * - Local counter: load, increment, flywheel at F, ``D_TOD``, reset state
     - every ``tod_*`` and ``sys_*`` test, ``tod_flywheel``,
       ``sys_slew_loss``
   * - Bus word rules, periodic load and ``LOAD_PERIOD`` 0, 1 and 2
     - every ``tod_*`` test, ``tod_set_time``
   * - Handover timing and continuity, catch-up abort
     - ``sys_handover``, ``sys_handover_abort``, ``sys_reset_takeover``,
       ``tod_flywheel``
   * - Drive without valid time, ``handover_err``, set-time start, stop
     - ``tod_set_time``, ``tod_flywheel``, ``sys_driver_reset``,
       ``reg_sticky``
   * - ``echo_mismatch``, two drivers, ``time_lost``
     - ``sys_echo``, ``sys_two_drivers``, ``tod_flywheel``,
       ``sys_driver_reset``
   * - Set-time, step, slew, increment, their word and their priority
     - ``tod_set_time``, ``tod_step``, ``tod_step_burst``, ``tod_slew``,
       ``tod_freq``, ``tod_cmd_priority``, ``tod_random``
   * - Nanosecond rollover at 10^9 during a phase step (corner case)
     - ``tod_step_rollover``
   * - Software and servo commands in the same cycle
     - ``lock_cmd_pairs`` (every pair of a software and a servo command),
       ``lock_cmd_meet`` (``tod_cmd_priority`` for software commands under
       ``servo_en`` alone)
   * - Epoch of every set-time and step, set-time epoch of an invalid
       instance
     - every time test (new-epoch check), ``sys_set_time_epoch``
   * - All eight time counters identical in every cycle (invariant)
     - every ``sys_*`` test
   * - 1PPS out: width, offset, restart, disable
     - ``tod_pps_out``, ``tod_after_reset``
   * - 1PPS in: record, ``PPS_*``, ``CNT_PPS_IN``, ``pps_in`` bit
     - ``tod_pps_in``, ``tod_after_reset``, ``sys_random``
   * - Snapshot
     - ``tod_snapshot``, ``tod_after_reset``
   * - Timestamp capture arithmetic, latencies, lane time, epoch and valid
       bit
     - every frame test (``rx_out_tuser`` and records), ``acc_nominal``,
       ``acc_offset``
   * - Timestamp error under 50 ps over 100,000 frames each way
     - ``acc_nominal``, ``acc_offset``
   * - Parser: every header stack, tags, IHL, fragments, malformed frames
     - ``frm_stacks``, ``frm_corpus``, ``frm_tx_hold``, ``frm_random_*``
   * - Ingress delay ``D_RX``, buffer bypass, last-beat sideband
     - every frame test (cycle-exact ``rx_out`` model)
   * - Ingress overflow cut, discard and frame limit, ``CNT_RX_OVERFLOW``,
       ``rx_overflow``
     - ``frm_rx_overflow``, ``frm_rx_frame_limit``
   * - Match requests of the ingress path (role, ``servo_en``, domain,
       parent, requestingPortIdentity)
     - ``frm_slave_basic``, ``frm_parent_match``, ``frm_random_slave``
   * - Requests of frames captured without valid time
     - ``frm_invalid_time``, ``frm_reset_state``
   * - Templates: slot, lowest free slot, drops (no slot, over 8 beats,
       abort, wrong type), ``EV_TEMPLATE_DROP`` fields
     - ``frm_full``, ``frm_tmpl_drop``, ``frm_errors``, ``frm_reset_state``
   * - Merge: filled and ``tx_in`` frames alternate when both wait
     - ``frm_merge_alternate``
   * - Order of ``tx_in`` frames, filled frames in job order
     - every frame test, ``frm_template_order``
   * - Rewrite latency ``D_TX``, hold of gapped frames, no hold otherwise,
       ``tx_in_tready`` rule
     - every frame test, ``frm_tx_gaps``, ``frm_tx_hold``,
       ``frm_nonptp_gaps``
   * - Follow_Up, Delay_Resp and Delay_Req rewrites, saturation, checksum
       update, zero checksums
     - ``frm_correction``, ``frm_csum``, ``frm_model``, ``frm_stacks``, and
       tshark on every captured frame
   * - Abort flag end to end, MAC error frames
     - ``frm_errors``, ``frm_random_*``
   * - Non-PTP frames unchanged at constant latency (invariant)
     - ``frm_nonptp``, ``frm_tx_hold``, ``frm_nonptp_gaps``, every frame
       test
   * - Egress capture: Sync insert, transmit-timestamp event, Delay_Req
       insert, ``ts_req``
     - ``frm_master_basic``, ``frm_slave_basic``, ``frm_ts_req``,
       ``frm_b2b_sync6``
   * - Role and enables read ``CAPTURE_LAT`` cycles after the last beat
       on ``tx_out``; domain, parent and port identity read ``PARSE_LAT``
       cycles, and role and ``servo_en`` ``D_RX`` cycles, after the last
       beat on ``rx_in``
     - ``frm_capture_read`` (egress), ``frm_capture_read_rx`` (ingress),
       ``frm_role_read_rx`` (the ingress role for every event message)
   * - Store outcomes: allocate, complete, duplicate timestamp and template,
       store full, insert without valid time, lookup hit and miss
     - ``frm_template_order``, ``frm_full``, ``frm_tmpl_drop``,
       ``frm_invalid_time``, ``frm_slave_basic``, ``frm_parent_match``,
       ``frm_random_*``
   * - Age-out of timestamps and templates, late template, age-out disabled
     - ``frm_age_role``, ``frm_template_order``, ``frm_errors``
   * - Flush on a role change
     - ``frm_age_role``, ``frm_parent_match``
   * - Age-out and flush timing bounds, flush that finds its entry reused
     - ``frm_age_flush_timing`` (``match_age``, ``match_role_flush``,
       ``match_flush_rate`` and ``match_stale_flush`` in the unit bench)
   * - Age-out and flush requests issued next to a role change, and the
       next request for the same entry
     - ``frm_age_role_window``
   * - Store arbiter order between ingress, egress and engine requests,
       outcome 8 cycles after a request to an idle store
     - ``frm_arb_order`` (``match_arbiter`` and formal ``gq_match_arb`` in
       the unit bench)
   * - Store FIFO bound, issue in p + 1 and outcome in i + 7 as separate
       latencies
     - unit only (``match_fifo_bound``, formal ``gq_match_arb`` and
       ``gq_match``). An event frame takes two beats on each path, and
       the engine's templates share ``tx_in`` with the egress frames, so
       the ports present at most one request per cycle between them and no
       FIFO holds more than two. The ports show only the sum of the two
       latencies.
   * - Role change while requests are in flight
     - ``frm_role_inflight`` (egress requests), ``match_rand_roles`` in the
       unit bench
   * - sequenceId wrap from 65535 to 0 (corner case)
     - ``frm_seq_wrap``, ``frm_random_*``
   * - Template before its Sync's egress timestamp (corner case)
     - ``frm_template_order``, ``frm_random_master``
   * - Back-to-back minimum Syncs on double-tagged IPv6 (corner case)
     - ``frm_b2b_sync6``
   * - Every egress Sync yields exactly one outcome (invariant)
     - every frame test (counters and log at each quiet point),
       ``frm_b2b_sync6``, ``frm_random_master``
   * - Outcome counters and ``CNT_TX_*``, ``CNT_RX_*`` counters
     - every frame test
   * - Servo measurement path, filter and readback ``SERVO_STATE0`` to 5, 14
       and 15
     - ``lock_*`` (against the float and exact models after every interval),
       ``sys_set_time_epoch`` (14 and 15)
   * - ``SERVO_STATE6`` to 13 (innovation and covariance)
     - ``lock_*`` (after every interval), ``lock_reject_limit``,
       ``lock_params`` and ``lock_cmd_meet`` (after every Sync update)
   * - Servo step when the offset crosses the slew threshold (corner case)
     - ``lock_threshold_step``, ``lock_threshold_slew``
       (``servo_step_threshold`` at the exact boundary in the unit bench)
   * - Servo acquisition, one step, forced step
     - ``lock_*`` (``servo_acquire_*`` in the unit bench)
   * - ``EV_SERVO_STEP`` record, ``CNT_SERVO_STEP``, ``servo_step`` bit
     - ``lock_*``
   * - Outlier gate, ``EV_SERVO_OUTLIER`` record, ``CNT_SERVO_OUTLIER``,
       ``servo_outlier`` bit
     - ``lock_outlier``, ``lock_threshold_slew``, ``lock_*`` (against the
       float model)
   * - ``REJECT_LIMIT`` restart of the filter
     - ``lock_reject_limit`` (``servo_lockout`` in the unit bench)
   * - Servo queue drop and ``CNT_SERVO_MEAS_DROP``, step timeout, inactive
       servo
     - ``lock_queue_drop``, ``lock_step_timeout``, ``lock_inactive``
   * - Servo parameters other than ``STEP_THRESHOLD``
     - ``lock_params``, ``lock_reject_limit`` (reset values and fields in
       ``reg_reset`` and ``reg_fields``)
   * - Servo within 0.1 ns and 0.01 ppb of the float model over 4,096
       updates
     - unit only (``servo_*``); ``lock_*`` compare 192 updates. At the
       20 us Sync interval, 4,096 updates take 49 million cycles at the top
       level, over an hour of simulation at the rate of the lock tests,
       against the half hour that the whole check aims at.
   * - Locked time error under 2 ns
     - ``lock_pos_1s``, ``lock_pos_10us``, ``lock_neg_1s``,
       ``lock_neg_10us``
   * - Sticky bits, write-one-to-clear, set meeting clear, ``irq``
     - ``reg_sticky``, ``tod_pps_in``, ``tod_evq_full``, every frame test
       (``store_full``, ``template_drop``, ``rx_overflow``,
       ``evq_overflow``)
   * - Several increments of one counter in one cycle, read latency
     - ``frm_evq_full`` (``CNT_EVQ_DROP``), ``frm_count_double``
       (``CNT_TEMPLATE_DROP``); no other counter has two sources
       (``regs_unit_counters`` and formal ``gq_regs`` for every counter)
   * - Counter wrap at 2^32
     - formal ``gq_regs`` only (no register presets or clears a counter, so
       no simulation reaches the wrap)
   * - Event queue: order, full-queue drop, pop meeting a record, account
     - ``frm_evq_order``, ``frm_evq_full``, ``tod_evq_full``,
       ``frm_b2b_sync6``, every frame test
   * - Event queue source buffers and round robin between sources
     - ``frm_evq_order``, ``frm_evq_full`` (``regs_unit_evq``, formal
       ``gq_regs_evq``)
   * - Event record fields at the positions of the record table, every
       kind but the servo records
     - ``frm_event_fields`` (the frame tests compare records through
       ``gq_event_t``, whose layout it checks)
   * - Template slot freed and taken in the same cycle
     - ``frm_slot_race`` (outcome and slot contents), formal ``gq_fup``
       (the cycle itself)
   * - Frames of one beat, below the Ethernet minimum, on both paths
     - ``frm_one_beat``

``reg_fields`` reads the reset value of each of the 40 read-write
registers. It then writes each of them with all ones and reads it back, and
does the same with all zeros. Every value read must equal the value written
under the fields of the register table (0x0000FF1F for ``SERVO_PARAM5`` after
all ones, for example), right after its write and again once every register
has been written. ``CTRL`` is set after every other register and cleared
before them. No set-time is issued, so the local time stays invalid and no
command, load or pulse uses the values, and the set ``drive_en`` only raises
``handover_err``. The test writes back the reset values at the end. It leaves
out ``STATUS``, ``TIME_CMD``, ``EVQ_POP`` and the read-only registers, because
a write to them clears bits, issues a command or is ignored, and it prints
their names. The expected values come from the register map of the time
model, which ``reg_reset``, ``reg_bad_addr`` and the APB monitor of every time
test also use.

``frm_reset_short`` starts from a power-up reset of one clock edge and then
resets the instance 48 times, for one to four cycles from one to four cycles
after the start beat of a frame on ``rx_in``. It sweeps every offset and
length with a frame of 10 beats, a one-beat frame, and a frame whose start
beat meets a full rx buffer behind a stalled ``rx_out``. At the offset
``D_RX`` the last two place a frame end and an overflow in the first cycle of
the reset. Frames are in flight on ``tx_in`` and wait behind the cut frame on
both paths. The test checks the cycles of each reset and that nothing of the
cut frame leaves ``rx_out``, compares every output with the port model, and
requires two frames on each path to pass after the reset, one before the
time is valid again and one after. The specification gives no minimum reset
length, so a bound checker that compares with an earlier cycle must take that
cycle from flops that reset clears, as ``gq_rx_chk`` does for start beats,
frame ends and overflows, or compare only once that cycle lies after the
reset. ``$past`` reaches back across a reset, and into the random state before
the first clock edge.

``frm_reset_state`` resets the instance in mid-traffic while the store holds
26 entries, 8 template slots are taken and the event queue holds 6 records.
It reads ``EVQ_STATUS`` in the first cycle after the reset, and then sends 16
templates for keys from before the reset, which must all wait as early
templates in free slots, and frames captured before the time is valid again,
which must issue no request. ``frm_merge_alternate`` queues six filled
Delay_Resp frames behind a stalled ``tx_out`` while ``tx_in`` holds a
backlog. From the first filled frame on, the two kinds must alternate, and at
most one ``tx_in`` frame accepted after the stall may leave ahead of the first
filled frame. ``lock_threshold_step`` and ``lock_threshold_slew`` raise
``STEP_THRESHOLD`` to 2,000 ns and start 2,040 ns and 1,960 ns off, so that
the acquisition decides on either side of it. ``lock_outlier`` moves one
Follow_Up by 250 ns after lock. Every lock test compares the servo's step and
outlier records, its counters and its sticky bits with the float model.

The port model takes a write to ``CTRL``, ``DOMAIN`` or an identity register
into account from the cycle after its access phase. It decides the insert or
event of an egress frame with the role and enables of ``CAPTURE_LAT`` cycles
after the frame's last beat on ``tx_out``. For an ingress frame whose last
beat is on ``rx_in`` in cycle L, it takes the domain, parent identity and port
identity of cycle L + ``PARSE_LAT`` and the role and ``servo_en`` of cycle
L + ``D_RX``, and presents the request in the cycle after that.
``frm_capture_read`` and ``frm_capture_read_rx`` first check that ``irq``
rises in the cycle after an ``IRQ_EN`` write, which ties the cycle of every
later write to the specification. They then change a register so that the new
value takes effect one cycle before, in, and one cycle after its read cycle,
and log and count the cycle, relative to the last beat, in which each change
took effect. ``frm_capture_read`` changes the role and ``hw_fup_en`` for a
Sync, and the role and ``servo_en`` for a Delay_Req, on ``tx_in``.
``frm_capture_read_rx`` changes the role for a Delay_Req and ``servo_en`` for
a Sync on ``rx_in`` (in effect from L + 3, L + 4 and L + 5). It then changes
``DOMAIN`` and ``PARENT_NUM`` for Syncs and Follow_Ups from the parent, and
``PORT_NUM`` for Delay_Resps, each way between the value that matches the
frame and another (in effect from L + 2, L + 3 and L + 4). A Follow_Up or
Delay_Resp finds no entry, so a request shows at once as one more
``CNT_ORPHAN``, and the test checks that count against the value in effect in
the read cycle. A Sync's insert shows in the flush at the end.

``frm_role_inflight`` changes the role four times while a back-to-back stream
of Syncs and Delay_Reqs leaves ``tx_out``, with entries of both paths in the
store, and then sends the templates of the Syncs still open.

``frm_age_flush_timing`` finds the cycle of a store outcome from the rise of
``irq`` on ``evq_nonempty``, two cycles after the outcome. It checks the
age-out window of a Sync at three phases of the age tick, five flush outcomes
in cycles r + 9 to r + 13 (``EVQ_STATUS`` read every other cycle), and the
flush of an entry allocated after the change, which must come no earlier than
i + 13. It then sends a Sync whose insert is read in the cycle before a change
to slave, so that its fill frees a ``SYNC_TX`` entry just before the first
flush request, and a Delay_Req right behind it allocates a ``DREQ_TX`` entry.
The first flush outcome must fall within r + 9 to r + 16, and the Delay_Req
entry must still answer its Delay_Resp afterwards.

``frm_slot_race`` holds every template slot and sends a template 7 to 33
cycles after the last beat of a Sync whose fill frees a slot. The cycle in
which the engine sees the template and the free is not visible at the ports,
so the test takes the outcome (dropped or written into the freed slot) from
``CNT_TEMPLATE_DROP``, and the model checks the rest: the drop record, the
filled frame of the freed slot, which a slot taken too early would overwrite,
and at the end the fill of every template in the buffer. A template that the
merge holds behind the filled frame arrives 24 cycles after the Sync or
later. ``frm_one_beat`` sends frames of 1 to 32 bytes with zero to two tags,
L2, IPv4 and IPv6 headers and another EtherType on both paths, spaced as the
MAC spaces them, between normal frames and then in a random mix. The model
counts a tag once its TPID is held, as the parser rules of the specification
say.

Every frame test checks that each ``tx_in`` frame that is not PTP, with or
without gaps, and each PTP frame without gaps leaves ``tx_out`` exactly
``D_TX`` cycles after it was accepted, beat by beat, while ``tx_out_tready``
is high and no gapped PTP frame is ahead of it in the pipe.
``frm_nonptp_gaps`` puts this rule to the frames that a rewrite pipe could
mistake for PTP. It sends UDP frames to ports other than 319 and 320 on every
UDP header stack of the parser (IPv4 with IHL 5 to 15 and IPv6, with zero, one
or two tags of either TPID), of 60 to 1,500 bytes, each with a gap of 1 to 40
cycles in front of the beat that holds the destination port, an earlier beat,
the beat that holds the UDP checksum, the beat after it or a later one. Each
frame goes out again as TCP, half of the time to port 319 or 320, and again
with another EtherType. Among them go UDP frames that end before or inside
their destination port, which is 319 in most of them, and gapped PTP frames
over L2, IPv4 and IPv6. Every beat of a frame that is not PTP must leave
exactly ``D_TX`` cycles after it was accepted, with its data, ``tkeep``,
``tlast`` and ``tuser`` unchanged. A PTP frame must match the port model, and
each of its beats must leave after ``D_TX`` cycles or, from the beat of its
first changed field up to the beat of the 54th byte of its message, back to
back from ``D_TX`` - 2 cycles after that beat is accepted, and that beat must
keep ``D_TX``. The test prints the frames, beats
and gap places of every stack, and it fails when a stack and gap place, a cut
frame of a stack, an EtherType, a gap length, a frame length, a TPID in either
tag position or a gap inside the hold of each PTP encapsulation was never
drawn.

Every lock test also compares ``SERVO_STATE6`` to 13 with the float model and
all sixteen readback registers with the exact integer model
(``gq_servo_xmodel``), which follows the arithmetic of the specification bit
for bit. The innovation must be within 0.1 ns of the float model. The
specification bounds the float model's covariances only by the rounding inside
the filter, so the test allows 1e-6 of their size (of sqrt(P11 x P22) for
P12) and 16 units of the last place. The tests in
``dv/tb/gq_servo_top_tests.sv`` place the Delay_Req 3 us into each interval,
so that the readback is compared after every Sync update, and they check
every bus word against the servo's commands while the instance drives. The
time port takes the increment, slew and step that the
exact model gives for each Sync, expects them on the first bus word that
differs from a bus without them, no later than ``SERVO_UPDATE_MAX`` cycles
after the measurement could start, and applies the priority of the
specification when a software command acts on the same word.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - ``lock_cmd_meet``
     - A ``TIME_CMD`` write of step, slew and increment, and then two
       set-times, each timed so that it acts on the same bus word as a servo
       slew, a servo step and a servo slew. The servo takes some cycles more
       or less from one sample to the next, so a case is tried on later Syncs
       until the words meet, and the test fails unless each case met once.
       ``STEP_THRESHOLD`` is 0 for the Syncs of the step case, so that a
       tracking sample steps and its increment shows on the bus.
   * - ``lock_cmd_pairs``
     - Every pair of a software command (set-time, and the step, slew and
       increment that ``servo_en`` ignores) and a servo command (step, slew,
       increment) on one bus word, 12 pairs. The slave starts 2.5 us off at
       40 ppm. When a Follow_Up arrives, the exact model gives the Sync's
       commands, and the test writes a train of ignored step, slew and
       increment commands, one every other word, over 56 words on either
       side of the word that the last sample of the same kind predicts,
       with a set-time on that word. Tracking slews come first, then
       tracking steps with ``STEP_THRESHOLD`` 0. The servo issues its
       increment with each step or slew, so one word can meet two pairs,
       and a pair counts only where its servo command changes the word. The
       test fails unless every pair met. All 12 met within 14 Syncs.
   * - ``lock_reject_limit``
     - ``REJECT_LIMIT`` 3 and three Follow_Ups 250 ns off in a row after
       lock. The third rejected sample restarts the filter, and the next one
       anchors it again.
   * - ``lock_params``
     - Every servo parameter but ``STEP_THRESHOLD`` away from its reset value
       through the registers, with a 10 us start offset at -60 ppm.
   * - ``lock_queue_drop``
     - Seven Syncs and then seven Follow_Ups back to back after lock. The
       first measurement is still processed when the last one arrives (the
       test checks this on the bus), so four wait and two are dropped.
   * - ``lock_step_timeout``
     - A step while the instance does not drive, which never reaches the
       epoch. ``STEP_THRESHOLD`` is 0 for that Sync, so that a tracking
       sample with INIT set steps. ``SERVO_STATE14`` is read back to back to
       find the command and the end of the 1,024-cycle wait, and a Sync that
       arrived in the wait must anchor the filter after it.
   * - ``lock_inactive``
     - ``servo_en`` clear, then the passive role with ``servo_en`` set, with a
       Delay exchange and a Sync in each, and then a role change in the middle
       of an anchoring sample. No command, count or readback may appear, and
       the servo starts again from its reset state.

``frm_evq_order`` and ``frm_evq_full`` check the event queue cycle by cycle
at the top level. The three sources that can be steered from the ports
present their records in cycles that the specification fixes: the time
counter 3 cycles after a ``pps_in`` edge, the egress path 5 cycles after the
last beat of a frame with ``ts_req`` leaves ``tx_out``, and the match store
from 9 cycles after a role change, one flush record per cycle. A model of the
source buffers, the round robin, the queue and the pops takes these cycles
from the sampled ports and predicts every ``EVQ_STATUS``, ``STATUS`` and
``CNT_EVQ_DROP`` read of the test in its access phase, and then every record
of the queue in order. The flush records of the store leave in a free order,
so each one matches any flush record not yet read. ``frm_evq_order`` brings
all three sources together in one cycle without a drop. ``frm_evq_full``
fills the queue with 52 records, then flushes 64 store entries against a
``pps_in`` edge every other cycle and a report every six cycles, so that
buffer drops and full-queue drops meet in one cycle, and it reads
``CNT_EVQ_DROP`` every other cycle and pops once while a record moves into
the full queue. ``frm_event_fields`` compares every record of kinds 1 to 7
and 10 with the port model at the bit positions of the record table,
timeouts and reports without valid time included, and checks that
``gq_event_t`` places its fields there.

``frm_count_double`` makes the engine and the store increment
``CNT_TEMPLATE_DROP`` in one cycle. The specification gives no latency from
``tx_in`` to the engine, but the latency is fixed for one frame shape, so the
test fills the store with 64 Syncs and sends pairs of two-beat Follow_Up
templates of one shape. The first template of a pair finds the store full and
is dropped by the store, and the second is aborted and dropped by the engine,
with its last beat 2 to 20 cycles after the first one's. A second sweep holds
15 slots with early templates, so that the first template takes the last slot
and the second, 2 to 10 cycles behind it, finds none. Every offset runs twice,
after a lone drop of each source, so that the event queue breaks a tie each
way, and ``CNT_TEMPLATE_DROP`` is read every other cycle on opposite phases in
the two runs, so that the reads place each increment in its cycle. The test
requires two counts and two records for every pair, one latency for each
source throughout, the two drops in one cycle at exactly one offset, and at
least two offsets on each side where they fall apart. The drops meet at
offset 8 in both sweeps. No other counter but ``CNT_EVQ_DROP`` has two
sources. The counters cannot be preset, so the wrap at 2^32 needs a unit or
formal check.

``frm_arb_order`` runs in master role with age-out disabled, so that only the
requests it sends are issued, and fills the store with 32 egress Syncs and
31 ingress Delay_Reqs. An ingress Delay_Req and an egress Sync then compete for
the last entry, presented in the same cycle or one or two cycles apart, after
a lone duplicate insert from either path or a lone template, so that the
round robin starts from a known requester (15 pairs). The loser must give one
``EV_STORE_FULL`` record with its own key in the cycle that the issue order
gives, and the winner's template must come back filled. With the store full,
bursts of ingress and egress inserts, some with a Follow_Up template after
every Sync so that the engine competes too, run twice with ``EVQ_STATUS`` read
every other cycle on opposite parities. A round-robin model written from the
specification takes the presentation cycles from the ports (the last beat on
``rx_in`` or ``tx_out`` plus 5, and for templates the last beat on ``tx_in``
plus an engine latency that the test measures from a lone template and checks
every time) and predicts every record, ``irq`` cycle, ``EVQ_STATUS`` read and
counter. The run reaches 81 contested issues, 12 of them with all three
requesters waiting.

``frm_role_read_rx`` changes the role so that the new value takes effect in
L + 3, L + 4 and L + 5 for a frame whose last beat is on ``rx_in`` in cycle L,
for Sync, Follow_Up and Delay_Resp (issued in slave role) and Delay_Req
(issued in master role), from the issuing role to each of the other three and
back, with ``servo_en`` set. That gives 72 cases. A lookup that leaves slave
for master or disabled finds a stored Sync or Delay_Req, so an issued lookup
shows as a ``CNT_MATCH_*`` count and one that is not issued as a timeout
record when the change flushes the entry. Other lookups show as one more
``CNT_ORPHAN``, and inserts as flush records after the test writes the
disabled role at the end of each case. The test fails unless all 72 cases ran,
24 in each landing cycle.

``frm_age_role_window`` sets ``AGE_TICK`` to 1, so that the bounds of the
specification fix the cycle of every age-out. One Sync timestamp or one early
Follow_Up template at a time, with ``AGE_LIMIT`` 24, is made to issue its
age-out request at every offset from r - 4 to r + 2 of a role change in cycle
r, from master to passive, slave or disabled, and two more rounds write
``CTRL`` next to an age-out without changing the role. With ``AGE_LIMIT`` 130,
up to six entries are flushed one per cycle after a change to passive, and a
second change lands 2 to 14 cycles later (to disabled, to slave, and back to
master). Back in master, a template whose flush was voided must give its fill
frame, and one that was flushed gives none. The port model issues the
age-out requests cycle by cycle, chooses each under the role of two cycles
before its issue, voids it on a change within i - 1 to i + 3, and chooses the
same entry again no earlier than six cycles after its last issue. The test
reads ``EVQ_STATUS`` every other cycle, each scenario twice with the reads
shifted by a cycle, and compares every record, counter and fill frame, and
the cycle of every outcome, with the model. The latency from a template's
last beat to its store request is not given by the specification, so the test
measures it (4 cycles) from an early template's age-out and checks it in
every control round.

Each new test was run against a copy of the testbench or the RTL with one
fault, and fails on it. The RTL faults of ``frm_age_role_window``,
``lock_cmd_pairs`` and ``frm_arb_order`` were planted in one copy behind a
run-time selection, as ``make mutants`` plants its rows, and each run selected
one of them. The same build passed all three tests with none selected.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Fault in the copy
     - Result
   * - ``frm_reset_state``
     - the port model keeps its store entries over a reset
     - fails with 38 errors (flush records and fills that the design
       does not produce)
   * - ``frm_reset_short``
     - ``gq_rx_chk`` compares the capture, the frame count and the overflow
       count with ``$past`` of the start beat, the frame end and the
       overflow, and ``gq_match_chk`` checks the hit vector in the first
       cycle after reset
     - fails with 27 assertion failures at its seed: ``a_capture_on_sof``
       after the power-up reset and in every round whose reset ends within
       ``D_RX`` cycles of a start beat, ``a_frame_count`` and
       ``a_overflow_count`` for a one-cycle reset ``D_RX`` cycles after the
       one-beat frame and the frame that meets a full buffer. In the
       power-up reset alone 181 of 200 seeds fail, 31 of them on
       ``a_hit_onehot``
   * - ``frm_merge_alternate``
     - the merge records the ``tx_in`` frame as the last source at every
       decision (one line of ``gq_tx_merge.sv``)
     - fails, order ``FFFFFF`` instead of ``FtFtFtFtFtF``;
       ``frm_template_order`` passes on the same copy
   * - ``lock_threshold_slew``
     - the float model keeps ``STEP_THRESHOLD`` at its reset value
     - fails with 84 errors (the model steps, the design slews)
   * - ``lock_threshold_step``
     - the float model takes a threshold 100 ns above the register
     - fails with 77 errors (the model slews, the design steps)
   * - ``lock_outlier``
     - the float model sees the moved Follow_Up without its 250 ns, and
       the Delay_Resp of the same sequenceId 250 ns early
     - fails with 13 errors (readback differs from Sync 80 on, and the
       outlier record names another Sync)
   * - ``frm_capture_read``
     - the port model reads the role and enables of an egress frame
       ``CAPTURE_LAT`` + 1 cycles after its last beat, and in a second copy
       ``CAPTURE_LAT`` - 1 cycles after it
     - fails with 37 and 38 errors (the write landing after the read cycle,
       and the one landing in it, decide the Sync or Delay_Req the other
       way)
   * - ``frm_capture_read_rx``
     - the port model reads the domain and identities of an ingress frame
       ``D_RX`` cycles after its last beat on ``rx_in``, and in a second copy
       the role and ``servo_en`` ``PARSE_LAT`` cycles after it
     - fails with 13 and 8 errors (the change landing after the read cycle
       decides the Follow_Up, Delay_Resp or Sync the other way, and the
       change landing in it the Delay_Req)
   * - ``frm_role_inflight``
     - the port model decides egress outcomes at the last beat, and in a
       second copy it flushes nothing on a role change
     - fails with 11 and 61 errors
   * - ``frm_age_flush_timing``
     - the age comparison of ``gq_match_age.sv`` uses ``>`` instead of ``>=``
     - fails with 3 errors (each age-out outcome one tick past its window)
   * - ``frm_slot_race``
     - a fill job frees its slot at once in ``gq_fup.sv``, as a drop job
       does, built without the checker modules
     - fails with 48 errors (a template 11 cycles after the Sync takes the
       slot, and the waiting Follow_Up of that slot leaves with the
       template's bytes). With the checkers bound, ``a_free_list`` in
       ``gq_fup_chk.sv`` stops the run first.
   * - ``frm_one_beat``
     - the parser counts an outer tag without checking that byte 13 is held
       (one line of ``gq_pkt_parse.sv``)
     - fails with 2 errors (two one-beat frames on ``rx_in`` classified
       with a tag whose TPID they do not hold)
   * - ``lock_cmd_meet``
     - the time port lets a servo step act when a set-time acts on the same
       word (one line of ``gq_time_env.sv``)
     - fails with 2 errors (the set-time word is taken for the step's, and
       the set-time misses its word)
   * - ``lock_reject_limit``
     - the float and exact models restart the filter one rejected sample
       after ``REJECT_LIMIT``
     - fails with 114,795 errors (readback INIT differs at Sync 32, and the
       bus words of every later command differ)
   * - ``lock_reject_limit`` (``SERVO_STATE6`` to 13)
     - the float model updates P12 with twice the gain
     - fails with 169 errors (P12 readback differs from Sync 2 on)
   * - ``lock_params``
     - the float and exact models keep ``R`` at its reset value
     - fails with 491,949 errors (readback differs from Sync 2 on)
   * - ``lock_queue_drop``
     - the bench expects a queue of five measurements
     - fails with 8 errors (the commands that the models expect from the
       dropped measurement never reach the bus, and the readback differs)
   * - ``lock_step_timeout``
     - the float and exact models keep INIT at a step timeout
     - fails with 6 errors (the readback shows the held Sync anchoring
       the filter, the models gate it)
   * - ``lock_inactive``
     - the models keep their state while the servo is inactive
     - fails with 2,836 errors (the bus words of the restarted servo differ)
   * - ``frm_evq_order``
     - the event queue never moves its round-robin priority past the
       granted source, so the time counter always goes first (one line of
       ``gq_regs_evq.sv``)
     - fails with 18 errors (a 1PPS record ahead of the first flush record,
       and a flush record dropped); ``frm_evq_full`` fails with 34 errors,
       ``tod_evq_full`` and ``frm_event_fields`` pass on the same copy
   * - ``frm_evq_full``
     - the buffer drops of a cycle with a full-queue drop are not counted
       (one line of ``gq_regs_evq.sv``)
     - stopped by ``a_account`` during the burst; ``frm_evq_order``,
       ``frm_event_fields``, ``tod_evq_full`` and ``frm_b2b_sync6`` pass on
       the same copy
   * - ``frm_evq_full``
     - the queue model counts several drops of one cycle once
     - fails with 23 errors (every ``CNT_EVQ_DROP`` read after the
       first cycle with two drops); ``frm_evq_order`` passes on the same
       copy
   * - ``frm_event_fields``
     - ``gq_event_t`` declares ``seq_id`` ahead of ``domain`` (two lines of
       ``gq_pkg.sv``, so the design and the port model move together)
     - fails with 23 errors (the layout check and every record with a
       domain or sequenceId), and ``frm_evq_order`` with 6; ``frm_full``
       and ``frm_template_order`` pass on the same copy
   * - ``frm_age_role_window``
     - the store acts on age-out and flush requests issued next to a role
       change (``!role_moved`` dropped from ``target_ok`` in
       ``gq_match.sv``)
     - fails with 67 errors (outcomes in the slots of voided requests, up
       to six cycles early)
   * - ``frm_age_role_window``
     - the port model voids no request, and in other copies it voids those
       issued from i - 1 to i + 4, or from i to i + 3
     - fails with 601, 3,064 and 323 errors (run on the test before the
       specification gave the earliest next request for one entry)
   * - ``lock_cmd_pairs``
     - a set-time no longer drops a servo slew on its word (one line of
       ``gq_tod_master.sv``)
     - fails with 8,194 errors (the slew words after the set-time word)
   * - ``lock_cmd_pairs``
     - a servo increment is lost on a set-time word (one line of
       ``gq_tod_master.sv``)
     - fails with 24 errors (the servo commands that follow never reach
       the bus as the models expect)
   * - ``lock_cmd_pairs``
     - an ignored software increment takes the place of a servo increment
       on the same word (one line of ``gq_tod_master.sv``)
     - fails with 2 errors (the frequency word of both increment meetings)
   * - ``frm_role_read_rx``
     - the port model reads the ingress role in L + 3, and in a second copy
       in L + 5
     - fails with 458 and 450 errors (the 24 changes landing in L + 4, or
       in L + 5, decided the other way)
   * - ``frm_role_read_rx``
     - the ingress path decides its request with the role of L + 3, through
       a flop added in ``gq_rx.sv``
     - fails with 108 errors; ``frm_capture_read_rx`` fails with 6 on the
       same copy
   * - ``frm_count_double``
     - two increments of one counter in one cycle count once (one line of
       ``gq_regs_counters.sv``)
     - stopped by ``a_read`` of ``gq_regs_fv_chk`` at offset 8, where the
       two drops meet, after the offsets 2 to 7 passed
   * - ``frm_arb_order``
     - the store arbiter searches from ingress in every cycle instead of
       after the last requester (one line of ``gq_match_arb.sv``)
     - fails with 148 errors (the wrong loser's ``EV_STORE_FULL`` record at
       the first pair); the test passes on the same build with no fault
       selected
   * - ``frm_arb_order``
     - the test's round-robin model gives fixed priority to ingress, starts
       its search at the last requester, or puts the outcome 8 cycles after
       the issue
     - fails with 149, 148 and 127 errors
   * - ``frm_nonptp_gaps``
     - a copy of ``rtl/tx`` that holds every gapped UDP frame, whatever its
       destination port, as it holds PTP frames
     - fails with 113 of 18,723 beats of frames that are not PTP off
       ``D_TX``, in 98 UDP frames spread over all 36 UDP stacks, and no
       TCP, other EtherType or cut frame late

Coverage
--------

``make coverage`` measures how much of the RTL the test suite exercises.
``make test`` builds every simulation harness with Verilator's
``--coverage-line`` and ``--coverage-user`` and with the cover points of
``dv/tb/gq_cover.sv`` (listed in ``dv/coverage/cover.f``), and every test
writes its own coverage data file to ``build/cov/dat``. ``make coverage`` then
merges the data files of the tests that passed in that run with
``verilator_coverage``, so the tests run once for both targets. A failing test
adds nothing, so the figures describe the passing suite only. The target fails
when a test that passed left no data file. When the harnesses were built
without coverage (``make test COVERAGE=0``) or rebuilt after the last
``make test``, it runs the tests itself before the merge. Every verdict still
comes from ``make test``. ``make test`` starts the tests of each harness as
soon as that harness is built, longest first by the times of the previous run
in the same build folder or else by ``dv/tests/test_times.txt``, and a test
that neither lists starts before all of them. ``make test-times`` rewrites
that table from the last run.

The figures cover the files under ``rtl/`` except the checker modules
(``*_chk.sv``) and the bind files, which belong to the testbench side. Line
coverage counts each source line that Verilator instruments, and a line is
covered when a block that contains it has run. Branch coverage counts each
branch point that Verilator reports (``if`` and ``else`` arms and both arms of
a conditional operator). Every instance of a module adds to the same points,
so a line counts as covered when any instance runs it. Note that Verilator
places no line point on a continuous assignment without a conditional
operator or inside a package function, so the packages, the interfaces and
``gq_tx.sv``, which holds only instances and such assignments, do not appear
in the figures.

The target fails when line or branch coverage of the whole RTL is below 90%,
when a cover point below was never hit, or when an exclusion has no reason. It
prints a table per unit, and it writes the uncovered lines and branches of
each file to ``build/cov/uncovered.txt``. Note that coverage does not replace
``make test``, which must pass on its own.

Exclusions
~~~~~~~~~~

Code that cannot run in simulation is excluded in
``dv/coverage/exclusions.txt``, one line per range: the file, the first and
last line, and the reason. Constant functions that only size a module at
elaboration and an unreachable ``default`` are the typical cases. A range that
no longer matches any instrumented line, or whose lines are hit, fails ``make
coverage`` with its line in the table, so the table must follow the RTL when it
moves. Code is never excluded because a test is missing.

Note that Verilator counts a line from time zero, before the first reset. A
combinational decoder of a register that starts at random therefore hits its
unreachable arms before reset in some tests, and such lines count as hit and
are not excluded. The ``default`` of the op case in ``gq_match.sv``, the
``COND_Z`` and ``COND_NZ`` arms and the ``default`` of the state case in
``gq_servo_seq.sv`` are hit only in this way. Six tests of three harnesses
that hit them were run again with zeros as the initial state
(``+verilator+rand+reset+0``), and none of them hit these lines then.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements and two covergroups in
bound modules. The frame and time counter points are bound into
``gq_ptp_top``, the match store points into ``gq_match``, the event queue
points into ``gq_regs_evq`` and the servo points into ``gq_servo``, so that the
unit testbenches of those blocks count as well.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Cover point
     - Block
     - Hit when
   * - ``rx_stack_cg.stack_x_msg``
     - ``gq_rx``
     - A good PTP frame is parsed on ingress, for each of the 45 combinations
       of encapsulation (L2, UDP over IPv4, UDP over IPv6), zero to two VLAN
       tags and message type (Sync, Delay_Req, Follow_Up, Delay_Resp, other).
   * - ``tx_stack_cg.stack_x_msg``
     - ``gq_tx``
     - The same combinations on the egress parser, which sees ``tx_in``
       frames, templates and filled frames.
   * - ``c_corr_sat_pos``, ``c_corr_sat_neg``
     - ``gq_tx``
     - A correctionField rewrite saturates at 2^63 - 1 or at -2^63.
   * - ``c_rx_overflow_cut``
     - ``gq_rx``
     - The output buffer overflows and cuts a frame.
   * - ``c_tx_in_gap``
     - ``gq_ptp_top``
     - ``tx_in_tvalid`` is low between the first and the last beat of a frame.
   * - ``c_reset_rx_in_frame``, ``c_reset_rx_out_frame``,
       ``c_reset_tx_in_frame``, ``c_reset_tx_out_frame``
     - ``gq_ptp_top``
     - ``rst_n`` is low while a frame is open on that stream.
   * - ``c_template_buffer_full``
     - ``gq_fup``
     - The first beat of a template arrives while no slot is free.
   * - ``c_step_ns_rollover``
     - ``gq_tod``
     - The nanosecond field of the master counter wraps at 10^9 in the word
       of a step, in the operand or in the counter.
   * - ``c_handover``
     - ``gq_tod``
     - An instance sends its first word after the handover catch-up.
   * - ``c_flywheel``
     - ``gq_ptp_top``
     - The local time is valid while ``tbus_in`` is invalid.
   * - ``c_slew``
     - ``gq_tod``
     - A slew is running (``TIME_STATE.slew_active``).
   * - ``c_pps_in``, ``c_pps_out``
     - ``gq_tod``
     - A 1PPS input edge is counted, and ``pps_out`` rises.
   * - ``c_seq_wrap_matched``
     - ``gq_match``
     - A timestamp or template of sequenceId 0 completes after sequenceId
       65535 of its class completed, or while 65535 of its class waits in the
       store.
   * - ``c_early_template``, ``c_late_template``
     - ``gq_match``
     - A template allocates an entry because its timestamp has not come, and
       such a template has the key of a timestamp that aged out before.
   * - ``c_duplicate_timestamp``, ``c_duplicate_template``
     - ``gq_match``
     - A timestamp or a template finds an entry of its own kind with the same
       key.
   * - ``c_age_out_timestamp``, ``c_age_out_template``
     - ``gq_match``
     - An entry leaves by age (not by a role flush).
   * - ``c_store_full_timestamp``, ``c_store_full_template``
     - ``gq_match``
     - An insert or a template finds all 64 entries in use.
   * - ``c_role_change_with_entries``
     - ``gq_match``
     - The role changes while the store holds entries.
   * - ``c_event_queue_full``, ``c_event_queue_drop``
     - ``gq_regs``
     - The event queue holds 64 records, and a record is dropped because it
       is full.
   * - ``c_servo_step``, ``c_servo_outlier``
     - ``gq_servo``
     - The servo counts a step or a rejected sample.

Verilator does not evaluate ``get_coverage()`` and ignores ``binsof``, so the
script reads every bin and cover property from the merged data file instead.

Formal
------

``make formal`` runs SymbiYosys on the harnesses in ``formal/``. Every task of
every ``.sby`` file is one run, ``FORMAL_JOBS`` runs (the number of cores by
default) go at a time, or as many as the job pool of ``make check`` allows, and
the work folders are placed in ``build/formal``. The target prints one line per run and then
``N passed, N failed``. It fails when a run ends in anything but a pass, so a
counterexample, an induction that does not close, a time-out and a missing
tool all count as failures. A ``.sby`` file that names no task fails the
target too. The line of each run gives its kind and depth, its result, its
wall time and the processor time that SymbiYosys reports for it. The run times
are listed under Run times below.

A harness instantiates one block as it is built, drives its inputs freely
under the assumptions listed below, and starts in reset. Its properties are
immediate assertions, the form that the Yosys flow proves. A proof is a
k-induction (``mode prove``) with the k given in the table, and it holds for
every reachable state. A bounded check (``mode bmc``) covers every input
sequence of the given number of cycles from reset and nothing longer. Every
run uses the smtbmc engine, with the solver (yices or bitwuzla) that proved it
faster. The time-out of each ``.sby`` file is at least eleven times the
processor time of its longest run, because on the shared machine a run took
up to eight times its processor time.

Order and loss are shown with a tracked element. The solver picks any word
when it enters, and the harness counts the words ahead of it. The word that
leaves when the count reaches zero must be the tracked one, and because the
choice is free, no word is lost, duplicated, reordered or changed. The event
queue tracks one free bit position of the record instead of the whole record,
which proves the same for every bit and keeps the solver fast. A source
buffer of the event queue holds only the fields that its source fills, so a
tracked bit outside them must leave as zero. It keeps its oldest record in
slot 0 and shifts at every move, so the position of the tracked record in its
buffer is its slot. The ingress buffer also follows
the sideband of one frame end, counted in frame ends instead of beats, and
compares the cut and discard decisions with a reference of the overflow rule
kept in the harness. Properties
named ``a_layout_*`` are lemmas that let the induction close, such as pointer
relations and the place of the tracked word. The event queue proof is split
into four layers, and each layer assumes the lemmas of the layers below it,
which are proven in their own runs.

The counter proof picks one of the 41 counters freely in the same way and
keeps a model of it beside the design. The model adds, modulo 2^32, the
increments of every unit and every drop pulse of the event queue, three
cycles late, as the specification gives the read latency. Because the
induction starts from any state that holds the properties, it covers every
counter value, also 0xFFFF_FFFF, which no simulation reaches from reset.

The event queue harness does not keep the 64-record RAM. Its read data is
cut, and the harness models only the tracked bit of one word, picked freely
like the tracked bit, to which the tracked record is written. A write to that
word sets the modelled bit, and the read data of a read of that word is
assumed to hold the bit as it was before the read. The ``ram`` run proves the
same model on ``gq_ram_1r1w`` at the event queue's size, with a free word and
bit, so the assumption is a proven property of the RAM. Because the word is
picked freely, every record can be the tracked one.

Every property also runs as a concurrent assertion in every simulation. The
twins of the properties that the unit checkers did not hold are in
``formal/gq_*_fv_chk.sv`` and are bound through ``rtl/gq_ptp_chk.f``. They
compare with a queue model of every word instead of one tracked word.

Harnesses
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Harness
     - Size
     - Assumptions
   * - ``gq_fifo``
     - ``WIDTH`` 4, ``DEPTH`` 3, 4, 8, 10 and 16, which are all the depths
       in use
     - none
   * - ``gq_rx_buf``
     - ``PAYLOAD_W`` 2, ``SIDE_W`` 2, ``DEPTH`` 4 and 8 with ``FRAMES`` 2
       and 4 (the ingress path uses 382-bit payloads, 4-bit sidebands, 64
       beats and 32 frames)
     - none
   * - ``gq_regs_evq``
     - as built, 6 sources with 4-record buffers and 64 records, with the
       RAM's read data cut and one bit of one word modelled
     - no pop in the cycle after a pop, as APB ensures, and the RAM model
       that ``gq_ram_1r1w`` proves
   * - ``gq_ram_1r1w``
     - as the event queue builds it, 64 words of 233 bits
     - none
   * - ``gq_fup``
     - as built, 16 slots of 8 beats, with the template RAM's read data
       left free
     - the store sends one job for each template request, in a later cycle
   * - ``gq_match_arb``
     - as built, three request FIFOs and the age-out requester
     - none
   * - ``gq_regs``
     - as built, 41 counters and the APB read path, with the event queue
       cut, so that its drop pulses are free
     - every unit raises only its own counters, as ``a_count_owned`` checks
       in simulation, and an access phase keeps the address of its setup
       phase or follows reset

Properties
~~~~~~~~~~

The twin column names the concurrent assertion that runs in simulation, in
the checker of the same block unless a file is given.

.. list-table::
   :header-rows: 1
   :widths: 12 22 32 18 8 8

   * - Block
     - Property
     - States
     - Kind
     - Result
     - Twin
   * - ``gq_fifo``
     - ``a_count_step``, ``a_count_max``, ``a_flags``
     - the count follows accepted pushes and pops, and the flags follow the
       count
     - proof, k = 1
     - pass
     - ``gq_fifo_fv_chk``, same names
   * - ``gq_fifo``
     - ``a_order``, ``a_tracked_held``
     - every accepted word leaves once, in order and unchanged
     - proof, k = 1
     - pass
     - ``gq_fifo_fv_chk``, same names
   * - ``gq_rx_buf``
     - ``a_cut_rule``, ``a_overflow_count``
     - a beat that enters while 63 beats are held ends its frame with
       ``last`` and ``err`` set, the rest of that frame is discarded, a frame
       that starts while 64 beats or ``FRAMES`` frame ends are held is
       discarded whole, and each such frame is counted once
     - proof, k = 6
     - pass
     - ``gq_rx_buf_chk``, same names
   * - ``gq_rx_buf``
     - ``a_held_step``, ``a_held_max``
     - the occupancy counts every stored beat in and out
     - proof, k = 6
     - pass
     - ``gq_rx_buf_fv_chk`` and ``gq_rx_buf_chk``
   * - ``gq_rx_buf``
     - ``a_order``, ``a_tracked_held``
     - outside a cut every beat leaves once, in order and unchanged
     - proof, k = 6
     - pass
     - ``a_beat_order``, ``a_beat_count``, and ``gq_rx_buf_fv_chk`` for the
       stored beats
   * - ``gq_rx_buf``
     - ``a_progress``, ``a_hold``
     - a held beat is always presented and holds until taken, so a beat
       with n beats ahead leaves at the (n + 1)-th handshake
     - proof, k = 6
     - pass
     - ``a_valid_when_held``, ``a_valid_held``
   * - ``gq_rx_buf``
     - ``a_bypass``, ``a_idle``
     - an empty buffer presents the entering beat in the same cycle and
       nothing else
     - proof, k = 6
     - pass
     - ``gq_rx_buf_fv_chk``
   * - ``gq_rx_buf``
     - ``a_side_order``, ``a_side_bypass``, ``a_frame_count``
     - the sideband of every frame end leaves with that end beat, also when
       the end beat passes an empty buffer, and at most ``FRAMES`` frame ends
       are held
     - proof, k = 6
     - pass
     - ``a_side_order``, ``a_frame_count``
   * - ``gq_regs_evq``
     - ``a_account``, ``a_quiet_account``
     - records presented equal records popped, queued, buffered and dropped
       at every cycle, and popped, queued and dropped from 32 cycles after
       the last record
     - proof, k = 1
     - pass
     - ``gq_regs_evq_fv_chk``
   * - ``gq_regs_evq``
     - ``a_drain``
     - the source buffers are empty 25 cycles after the last record
     - proof, k = 1
     - pass
     - ``gq_regs_evq_fv_chk``
   * - ``gq_regs_evq``
     - ``a_move_or_drop``
     - a record leaves its buffer into the queue or with a drop pulse
     - proof, k = 1
     - pass
     - ``a_record_kept_or_dropped``
   * - ``gq_regs_evq``
     - ``a_order``
     - records of one source leave in order, unchanged in the fields of
       their source and zero elsewhere, and the head shows the oldest record
       in every cycle that does not follow a pop
     - proof, k = 1
     - pass
     - ``gq_regs_evq_fv_chk``, ``a_source_order`` and ``a_order``
   * - ``gq_regs_evq``
     - ``a_count_step``, ``a_reserved_zero``
     - a pop of an empty queue is ignored, and the reserved bits read zero
     - proof, k = 1
     - pass
     - ``gq_regs_evq_fv_chk``
   * - ``gq_regs_evq``
     - ``a_wait``, ``a_alone``
     - a waiting buffer moves within 6 cycles, and a source alone never
       holds more than one record
     - proof, k = 1
     - pass
     - ``gq_regs_evq_fv_chk``
   * - ``gq_ram_1r1w``
     - ``a_read``
     - a read returns the word as it was before the read, also when the
       same cycle writes it
     - proof, k = 1
     - pass
     - ``gq_ram_1r1w_fv_chk``, ``a_read``
   * - ``gq_fup``
     - ``a_alloc_free``, ``a_fill_owned``, ``a_request_owned``,
       ``a_send_owned``
     - a slot is taken only while free, and each owner hands it on or frees
       it only while it holds it
     - proof, k = 1
     - pass
     - same names, ``a_fill_release_owned`` for ``a_fill_owned``
   * - ``gq_fup``
     - ``a_free_list``, ``a_alloc_offer``
     - a freed slot is free in the next cycle and is offered whenever a slot
       is free
     - proof, k = 1
     - pass
     - ``a_free_list``, ``a_alloc_pick``
   * - ``gq_fup``
     - ``a_jobs_exact``
     - the job queue holds each sending slot once and never overflows
     - proof, k = 1
     - pass
     - ``gq_fup_fv_chk`` and ``a_jobs_room``
   * - ``gq_fup``
     - ``a_progress``
     - a queued job finishes within 9 cycles while the merge is ready
     - proof, k = 1
     - pass
     - ``gq_fup_fv_chk``
   * - ``gq_match_arb``
     - ``a_serve``
     - a waiting requester is served at least once in every four cycles
     - proof, k = 1
     - pass
     - ``gq_match_arb_fv_chk``
   * - ``gq_match_arb``
     - ``a_one_served``, ``a_work_conserving``, ``a_issue``
     - exactly one waiting requester is served in every cycle in which any
       waits, and its request is issued in the next cycle
     - proof, k = 1
     - pass
     - ``gq_match_arb_fv_chk``
   * - ``gq_regs``
     - ``a_count_step``
     - every counter adds the increments that it takes in a cycle, modulo
       2^32, so it goes on from zero after 0xFFFF_FFFF
     - proof, k = 1
     - pass
     - ``gq_regs_fv_chk``, same name
   * - ``gq_regs``
     - ``a_read``
     - a counter read in an access phase in cycle c returns every increment
       made up to cycle c - 3 and none made later, and no error
     - proof, k = 1
     - pass
     - ``gq_regs_fv_chk``, ``a_read`` and ``a_count_value``

Each proof was shown to fail with a fault applied to a copy of the RTL. An
induction that fails on a fault ends as undecided, so each fault was also run
as a bounded check, which gives a trace from reset.

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - Block
     - Fault
     - Failing properties
   * - ``gq_fifo``
     - a push into a full FIFO is accepted
     - ``a_count_step``, ``a_count_max``, ``a_order``
   * - ``gq_fifo``
     - a pop of an empty FIFO is accepted
     - ``a_count_step``, ``a_tracked_held``, ``a_order``
   * - ``gq_fifo``
     - the read pointer wraps one word late (depth 3)
     - ``a_layout_ptrs``, ``a_order``
   * - ``gq_rx_buf``
     - an entering beat goes to the head slot it would have used without the
       RAM word arriving in the same cycle
     - ``a_layout_word``, ``a_order``
   * - ``gq_rx_buf``
     - the bypass ignores beats held in the head
     - ``a_order``, ``a_progress``
   * - ``gq_rx_buf``
     - the RAM is read with no head slot free
     - ``a_hold``, ``a_order``
   * - ``gq_rx_buf``
     - the empty buffer does not present the entering beat
     - ``a_bypass``
   * - ``gq_rx_buf``
     - the cut beat is not marked bad
     - ``a_layout_word``, and ``a_order`` without the lemmas
   * - ``gq_rx_buf``
     - the frame limit is left out of the discard decision
     - ``a_cut_rule``, ``a_overflow_count``
   * - ``gq_rx_buf``
     - a cut frame does not drop its later beats
     - ``a_layout_cut``, and ``a_overflow_count`` without the lemmas
   * - ``gq_rx_buf``
     - the cut comes one beat early
     - ``a_cut_rule``, ``a_overflow_count``
   * - ``gq_rx_buf``
     - a discarded frame is not counted
     - ``a_overflow_count``
   * - ``gq_rx_buf``
     - the sideband of a frame end is written into the head entry
     - ``a_layout_side`` (induction and bounded), and ``a_side_order``
       without the lemmas
   * - ``gq_rx_buf``
     - a sideband entry is removed at every beat instead of every frame end
     - ``a_frame_count``, ``a_layout_ends``
   * - ``gq_rx_buf``
     - the sideband does not pass an empty buffer
     - ``a_side_bypass``
   * - ``gq_regs_evq``
     - a record that finds its source buffer full gets no drop pulse
     - ``a_account``
   * - ``gq_regs_evq``
     - a queue drop is flagged although a pop makes room
     - ``a_move_or_drop`` (induction only, a trace needs 64 records)
   * - ``gq_regs_evq``
     - the arbiter keeps a fixed priority
     - ``a_wait``, ``a_layout_rr``
   * - ``gq_regs_evq``
     - a pop reads the popped word again
     - ``a_layout_head`` (induction, and bounded at cycle 5)
   * - ``gq_regs_evq``
     - the RAM is written one word past the write pointer
     - ``a_layout_queue`` (induction, and bounded at cycle 3)
   * - ``gq_ram_1r1w``
     - a read of the word written in the same cycle returns the new data
     - ``a_read`` (induction, and bounded at cycle 1)
   * - ``gq_regs_evq``
     - a record moving while the only record is popped does not reach the
       head
     - ``a_layout_head``, ``a_order``
   * - ``gq_regs_evq``
     - a source buffer stores each field one bit off
     - ``a_layout_source``
   * - ``gq_regs_evq``
     - the write port places each field one bit off
     - ``a_layout_queue``, ``a_layout_head``
   * - ``gq_regs_evq``
     - a bit outside the fields of its source passes from the input to the
       queue
     - ``a_layout_queue``, ``a_layout_head``
   * - ``gq_regs_evq``
     - the field table leaves out the slot of the match store's records
     - ``a_fields_only`` in ``regs_unit_evq`` (simulation)
   * - ``gq_fup``
     - the next slot is picked from the free list before this cycle's
       changes
     - ``a_alloc_free``, ``a_free_list``, ``a_jobs_exact``
   * - ``gq_fup``
     - a drop job does not free its slot
     - ``a_free_list``
   * - ``gq_fup``
     - a slot is freed at every beat read
     - ``a_send_owned``, ``a_jobs_exact``
   * - ``gq_fup``
     - the sender waits for an empty output queue
     - ``a_progress`` (induction), ``a_layout_stall`` (bounded)
   * - ``gq_match_arb``
     - the priority pointer stays where it is
     - ``a_serve``
   * - ``gq_regs``
     - a counter stays at 0xFFFF_FFFF instead of wrapping
     - ``a_count_step``, ``a_layout_count`` (induction only, a trace needs
       2^32 increments)
   * - ``gq_regs``
     - a counter wraps at 2^31
     - ``a_count_step``, ``a_layout_count`` (induction only)
   * - ``gq_regs``
     - a counter read adds the increments of the last stage, one cycle early
     - ``a_read`` (induction, and bounded at cycle 3)

Match store
~~~~~~~~~~~

The match store is checked with its own harness, ``formal/gq_match_fv.sv``.
It places ``gq_match`` as built, with its request FIFOs (8, 8 and 16
requests), payload buffers, arbiter, compare pipeline, age-out logic, data
RAM, key copy and outcome stages, and sets only the ``ENTRIES`` parameter. The proofs run at 4 entries,
and a bounded run checks the full 64 entries. The harness drives the
requests, the role and the reset freely under these assumptions:

- Each request pairs operation and class as the specification says. Ingress
  inserts ``SYNC_RX`` or ``DREQ_RX`` and looks up ``SYNC_RX`` or
  ``DREQ_TX``, egress inserts ``SYNC_TX`` or ``DREQ_TX``, and the engine
  sends templates of ``SYNC_TX`` or ``DREQ_RX``.
- The ingress and egress paths never present a request to a full FIFO, as
  the rate rule of the specification ensures.
- The engine does not ask again for a slot that waits for its job, and it
  uses slots 0 to 3.
- Keys vary in one bit of each 32-bit compare chunk and in the class, which
  reaches every pattern of chunk equalities, and the timestamp, correction
  and body fields are zero.
- The configuration is fixed except the role, with ``AGE_TICK`` and
  ``AGE_LIMIT`` below 4, so entries age out within a few cycles.

The properties are split over five runs. Every run leaves the read data of
the two payload buffers and of the key copy free, because the payload and the
key of an age-out record never steer the store, and a template's slot travels
with the request. The ``entries`` run proves the
entry properties with the data RAM's read data and the outcome stages left
free, because neither can change an entry. It closes at k = 1 with two
lemmas on the compare pipeline. ``a_layout_compare`` states that the chunk
equalities held in the compare stage are those of the request's key against
the keys stored one cycle before, the key being written and the requests
ahead. ``a_layout_decide`` states that the hits held in the decision stage are
exactly the entries that were valid one cycle before with the request's key,
at most one of them, and that the request one ahead allocated or freed
exactly the entry that it names. The ``slots`` run assumes the four
entry properties and these lemmas, which ``entries`` proves on the same
harness. The
``outputs`` and ``order`` runs leave the data RAM's read data, the key
compare and the age-out logic free, because every outcome that they can
select is allowed for the request. The ``order`` run is bounded, for the
reason given under Limits. The ``full`` run checks the entry properties on
the 64-entry store, as ``entries`` does at 4.

Slot ownership is counted rather than tracked. The harness marks a slot as
owned from the engine request that names it until the job that returns it,
and in every cycle it counts the holders of each slot: a valid template
entry (with its slot read from the data RAM, or from the RAM write in the
stage after the decision), a word in the engine FIFO, a template in the
issue, compare or decision stage, a job on its way through the three outcome
stages, and the job output. An owned slot must have exactly one holder and a
free slot none, so no slot is shared, leaked or returned twice.

Order and outcome use a tracked request. The solver picks any request that
one of the three sources presents, and the harness follows it through its
FIFO, the issue register, the compare and decision stages and the outcome
stages. It must leave its FIFO after the requests ahead of it and unchanged,
be decided 3 cycles after its issue with an outcome of its own kind, and show
that outcome on the outputs 7 cycles after its issue. An insert allocates,
fills, replaces a duplicate, finds the store full or has no valid time. A
template allocates, fills, replaces a template or is dropped. A lookup
measures or is an orphan. An outcome shows as exactly one counter of its
kind, an allocation shows nothing, and no output appears that an issue 7
cycles earlier did not cause.

.. list-table::
   :header-rows: 1
   :widths: 26 38 14 22

   * - Property
     - States
     - Task
     - Twin in ``gq_match_chk``
   * - ``a_unique_key``
     - no two valid entries hold one key
     - ``entries``
     - ``a_unique_key``
   * - ``a_alloc_free``, ``a_free_valid``
     - at most one entry is allocated or freed in a cycle, only a free entry
       is allocated and only a valid one freed
     - ``entries``
     - same names
   * - ``a_entry_count``
     - the number of valid entries equals allocations minus frees since
       reset
     - ``entries``
     - ``a_entry_count``
   * - ``a_slot_holders``
     - an owned slot has exactly one holder in the store and a free slot
       none
     - ``slots``
     - ``a_slot_holders``, ``a_slot_single``
   * - ``a_slot_job``, ``a_engine_room``
     - every job returns an owned slot, and the engine FIFO never overflows
     - ``slots``
     - ``a_slot_job``, ``a_job_expected``, ``a_fifo_overflow``
   * - ``a_token_held``, ``a_token_issue``
     - a request leaves its FIFO in order and unchanged, and is issued in
       the next cycle
     - ``order``
     - ``a_issue_order``, ``a_issue_popped``
   * - ``a_token_decide``, ``a_token_outcome``
     - the request is decided 3 cycles after issue with an outcome of its
       own kind
     - ``order``
     - ``a_request_outcome``
   * - ``a_token_output``
     - the outcome reaches the outputs 7 cycles after issue as exactly one
       counter of its kind, or as nothing for an allocation
     - ``order``
     - ``a_outcome_output``
   * - ``a_output_single``, ``a_output_counted``, ``a_output_issued``
     - an output shows exactly one counter, and only 7 cycles after an issue
     - ``outputs``
     - same names
   * - ``a_internal_outcome``
     - an age-out request ends in an age-out outcome or in nothing
     - ``outputs``
     - ``a_internal_outcome``

Properties named ``a_layout_*`` are lemmas. They tie the FIFO pointers to
the counts, keep every word in a FIFO legal, keep every slot in the range
the engine uses, place the tracked request in its FIFO and carry its outcome
through the output stages. The twins in ``gq_match_chk`` run on the 64-entry
store with all 16 slots. They use a queue model of each FIFO and a model of
the slot that each decision sends to a job, instead of the FIFO memories and
the data RAM, so ``a_job_expected`` also checks that every job carries the
slot that the specification names.

.. list-table::
   :header-rows: 1
   :widths: 30 14 32 24

   * - Run
     - Entries
     - Kind
     - Result
   * - ``entries``
     - 4
     - proof, k = 1
     - pass
   * - ``slots``
     - 4
     - proof, k = 3
     - pass
   * - ``outputs``
     - 4
     - proof, k = 3
     - pass
   * - ``order``
     - 4
     - bounded, 8 cycles
     - pass
   * - ``full`` (entry properties and their lemmas)
     - 64
     - bounded, 8 cycles
     - pass

The times of these runs are listed with the others under Run times.

Each property was shown to fail with a fault applied to a copy of the RTL. The
proofs do not pass on any of them. Where a short trace from reset exists, the
bounded check at 4 entries gives it (the cycle is given), and otherwise the
induction fails on the property named. In simulation the random match tests
stop on the twin.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Fault
     - Formal run
     - Twin in simulation
   * - the request one ahead does not pass its allocation to the next
       request with the same key
     - ``a_unique_key``, cycle 7
     - ``a_unique_key``
   * - a lookup that hits does not clear its entry
     - ``a_entry_count``, cycle 7
     - ``a_entry_count`` (an age-out that does not clear its entry)
   * - a duplicate template sends the drop job for the newer slot instead of
       the older one
     - ``a_slot_holders`` (induction)
     - ``a_slot_holders``
   * - an orphan template sends no drop job
     - ``a_slot_holders`` (induction)
     - ``a_slot_holders``
   * - a lookup that misses gets no outcome
     - ``a_token_outcome``, cycle 5
     - ``a_request_outcome``
   * - an entry replaced by a duplicate timestamp advances no counter
     - ``a_output_counted`` (induction)
     - ``a_output_counted``
   * - the egress request is popped but not issued while the ingress waits
     - ``a_token_issue``, cycle 4
     - ``a_issue_order`` (while an age-out request waits)

Run times
~~~~~~~~~

The table gives the processor time of every run as ``make formal`` printed it
with ``FORMAL_JOBS=2`` on the shared eight-core machine. All 20 runs together
take 256 s of processor time, and the longest run takes 75 s. With a load
average of about 14 on the machine, the target took 3 minutes 40 seconds of
wall time. With ``FORMAL_JOBS=4`` and more load, single runs took up to
eight times their processor time.

.. list-table::
   :header-rows: 1
   :widths: 34 22 16 28

   * - Run
     - Kind
     - Solver
     - Processor time (s)
   * - ``gq_match`` ``entries``
     - proof, k = 1
     - bitwuzla
     - 12
   * - ``gq_match`` ``slots``
     - proof, k = 3
     - bitwuzla
     - 18
   * - ``gq_match`` ``outputs``
     - proof, k = 3
     - yices
     - 9
   * - ``gq_match_order``
     - bounded, 8 cycles
     - bitwuzla
     - 34
   * - ``gq_match_full``
     - bounded, 8 cycles
     - bitwuzla
     - 75
   * - ``gq_regs_evq`` ``control``
     - proof, k = 1
     - bitwuzla
     - 21
   * - ``gq_regs_evq`` ``source``
     - proof, k = 1
     - bitwuzla
     - 12
   * - ``gq_regs_evq`` ``queue``
     - proof, k = 1
     - bitwuzla
     - 9
   * - ``gq_regs_evq`` ``head``
     - proof, k = 1
     - bitwuzla
     - 11
   * - ``gq_regs_evq`` ``ram``
     - proof, k = 1
     - bitwuzla
     - 31
   * - ``gq_fup`` ``slots``
     - proof, k = 1
     - bitwuzla
     - 15
   * - ``gq_rx_buf`` ``d4``, ``d8``
     - proof, k = 6
     - yices
     - 1, 3
   * - ``gq_fifo`` (5 depths)
     - proof, k = 1
     - yices
     - below 1 each
   * - ``gq_match_arb`` ``serve``
     - proof, k = 1
     - yices
     - below 1
   * - ``gq_regs`` ``counters``
     - proof, k = 1
     - yices
     - 5

The netlist check of Yosys takes about 13 s on a wide RAM, so the scripts
read the design and clean it without ``prep``, whose two checks SymbiYosys
repeats anyway before the proof.

After these changes one fault per ``.sby`` file was applied to a copy of the
RTL again, and every run named below failed on it.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Run
     - Fault
     - Result
   * - ``gq_fifo`` ``d4``
     - a pop of an empty FIFO is accepted
     - ``a_count_step`` (induction, and bounded at cycle 2)
   * - ``gq_rx_buf`` ``d4``
     - a discarded frame is not counted
     - ``a_overflow_count`` at cycle 3
   * - ``gq_regs_evq`` ``head``, ``queue``, ``ram``
     - the three RAM faults in the table above
     - as given there
   * - ``gq_fup`` ``slots``
     - a drop job does not free its slot
     - ``a_free_list`` (induction, and bounded at cycle 4)
   * - ``gq_match_arb`` ``serve``
     - the priority pointer stays where it is
     - ``a_layout_rr`` (induction, and bounded at cycle 3)
   * - ``gq_regs`` ``counters``
     - a counter stays at 0xFFFF_FFFF instead of wrapping
     - ``a_count_step``, ``a_layout_count`` (induction)
   * - ``gq_match`` ``entries``
     - the request one ahead does not pass its allocation to the next
       request with the same key
     - ``a_unique_key`` (induction, and bounded at cycle 7)
   * - ``gq_match`` ``slots``
     - an orphan template sends no drop job
     - ``a_slot_holders`` (induction)
   * - ``gq_match`` ``outputs``
     - an entry replaced by a duplicate timestamp advances no counter
     - ``a_output_counted`` (induction)
   * - ``gq_match_order``
     - a lookup that misses gets no outcome
     - ``a_token_outcome`` at cycle 5
   * - ``gq_match_full``
     - the same fault as for ``entries``, at 64 entries
     - ``a_unique_key`` at cycle 7

The twin ``a_read`` of the RAM proof stops ``regs_unit_evq`` when the RAM
reads the word after the addressed one. The read of a word written in the
same cycle does not occur in that test, so that fault passes it.

Limits
~~~~~~

The match store is proven at 4 entries with the engine using 4 of its 16
slots, and the 64-entry store is checked only for 8 cycles from reset and only
for its entry properties, because a longer or fuller run takes more than 15
minutes. The store's logic is the same at every size except for the width of
the entry index, and the slot number is carried as data. The order of requests
through the FIFOs and pipeline (``order``) is bounded, because two attempts at
an induction did not close within 10 minutes: with lemmas for every stage of
the tracked request, and again with the key compare, age-out logic and data
RAM left free. In 8 cycles from reset a request can reach its decision but not
its outputs, which it reaches 8 cycles after it is presented, so
``a_token_output`` is checked only by its twin ``a_outcome_output`` in
simulation. Requests that wait longer in their FIFO are covered by
``a_issue_order`` in simulation and by the FIFO proofs of ``gq_fifo``.

The ingress buffer is proven at 4 and 8 beats with 2 and 4 frame entries, and
its logic does not depend on the sizes beyond the pointer widths. The error
mark of the first frame after reset and the classification of a cut frame are
set in ``gq_rx`` and are checked only in simulation. The event queue proof
takes the fields that each source fills from ``evq_source_fields`` in
``gq_pkg``, the same table that sizes the source buffers, so ``a_fields_only``
in ``gq_regs_evq_chk`` checks in simulation that every source keeps to it.
In the same way every counter belongs to the units that increment it, and the
counters take the increments of those units only, so ``a_count_owned`` in
``gq_regs_chk`` checks in simulation that no unit increments a counter of
another. The counter proof takes the drop pulses of the event queue as free
inputs, and the event queue proofs show that every dropped record gives one
pulse (``a_account``). The
template data of ``gq_fup`` is not checked, because its RAM output is left
free.

The event queue proof rests on the RAM model that the ``ram`` run proves on
the flop array of ``gq_ram_1r1w``. The register-file macros that replace the
array in synthesis are not covered by it.

Netlist checks
--------------

Synthesis reads the RTL through slang (``read_slang`` in Yosys), while every
simulation above elaborates it with Verilator. Where the two front ends
differ, the netlist can be wrong while every test passes. Two checks close
that gap. Neither runs in CI.

Slang elaboration
~~~~~~~~~~~~~~~~~

``make slang-sim`` writes the design as ``read_slang`` elaborates it,
flattened and with its arrays kept as arrays (``dv/scripts/slang_netlist.sh``,
in ``build/slang``), builds the single-port harness on that netlist in place
of ``rtl/gq_ptp.f`` and without the bound checkers, and runs every test of
that harness from ``dv/tests/*_tests.txt`` with the verdicts of ``make
test``. A test that passes on the RTL and fails here points at a construct
that slang and Verilator elaborate differently. The testbench reads only the
ports of ``gq_ptp_top``, so every test builds unchanged on the netlist. The
system harness, the unit testbenches and the checkers stay on the RTL, and
the netlist is built without ``GQ_RAM_MACROS``, so the RAM macros of
synthesis are not part of this check.

Where slang gives X, the netlist carries an X constant, and Verilator
replaces it by a random value that is fixed for the run
(``--x-assign unique``). Such a difference therefore fails only on some
seeds, and a pass on one seed does not rule it out. Icarus keeps the X. You
can run the gate-level test below on the same netlist in about a minute, and an X
then shows wherever a checked output reads one::

  iverilog -g2012 -o build/slang/gl.vvp -s gq_gl_tb build/slang/gq_ptp_top.v dv/gl/gq_gl_tb.sv
  vvp -n build/slang/gl.vvp

The table gives the cost of one run on the shared machine with ``JOBS=2``,
while two layouts ran beside it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Cost
   * - Netlist (Yosys)
     - 6 s, 0.2 GB
   * - Harness build
     - Verilator 34 s, C++ 880 s of wall time (1,014 s of processor time),
       3.3 GB at the peak, because the flat netlist compiles as one large
       module
   * - 81 tests
     - 2,161 s of processor time, about 24 minutes of wall time
   * - Whole target
     - 39 minutes of wall time

On this version all 84 tests of the single-port harness pass in ``make
slang-sim``. The check was run on the RTL before two repairs of constructs that slang
and Verilator elaborate differently. With an enum cast of the unsized ``'1``
in ``evq_source_fields``, which slang evaluates as 1 where Verilator gives all
ones, 50 of the 81 tests of that version fail, among them ``tod_pps_in``,
whose 1PPS record reads kind 1 instead of 7. With an echo compare in
``gq_tod`` whose last 32-bit part reached 4 bits beyond the 220-bit bus word,
which slang reads as X and Verilator as zero, ``tod_set_time`` fails on seeds
1 and 8 of seeds 1 to 8 with ``STATUS.echo_mismatch`` set. Such an X shows
only on some seeds here, so the gate-level test below, whose ``STATUS``
checks fail on that netlist every time, covers it as well.

Gate-level test
~~~~~~~~~~~~~~~

``make synth-gl`` runs ``dv/gl/gq_gl_tb.sv`` in Icarus on the netlist that
``make synth`` wrote for ``gq_ptp_top``, with the ASAP7 cell models and the
project's RAM macro models, from unknown state. It checks that every control
output is known from the fourth reset cycle on, sets the time and drives the
bus, and sends one frame each way, through the ingress buffer while
``rx_out`` stalls. It then provokes one event record of every kind and of
every match class, reads each one through ``EVQ_DATA0`` to ``EVQ_DATA7``,
pops it, and compares all 256 bits with the record that the specification
gives for the stimulus. Timestamps are computed from ``tod_*`` in the capture
cycle with the capture arithmetic of the specification. The records of one
step may come in any order, and the step fails when a record is missing or an
extra one arrives. ``STATUS`` is compared once the drive has started and
again after the events, which also checks that the echo of the instance's
own bus word never mismatches. The test ends with the kinds and classes that
it read and fails on any that it did not.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Stimulus
     - Records (kind, class)
   * - Rising edge on ``pps_in``
     - 1PPS in
   * - Master role with ``hw_fup_en``, one two-step Sync sent twice
     - duplicate (``SYNC_TX``) with the first timestamp
   * - Announce with ``ts_req``
     - transmit timestamp
   * - One Delay_Req received twice
     - duplicate (``DREQ_RX``)
   * - Three early Follow_Up templates, then the third again
     - template duplicate (``SYNC_TX``), slot 2
   * - Announce template
     - template drop from the engine, slot 2
   * - Early Delay_Resp template, then a change to slave role
     - timeouts of the second Sync (``SYNC_TX``) and of the second Delay_Req
       (``DREQ_RX``), four orphan templates (``SYNC_TX``, ``DREQ_RX``)
   * - Servo on, one Delay exchange, a Sync that anchors the filter, then a
       Sync whose t1 is 1 us early
     - servo outlier
   * - A Sync whose t1 is 3 s ahead
     - servo step (forced), and the epoch advances
   * - A Sync and a Delay_Req without partner, ``AGE_TICK`` 16 and
       ``AGE_LIMIT`` 2
     - timeout (``SYNC_RX``), timeout (``DREQ_TX``)
   * - Master role, 65 Delay_Reqs received
     - store full (``DREQ_RX``)

The servo's records are the cheapest that the specification allows. A forced
step needs one Sync whose seconds differ by two or more, and an outlier needs
a Delay exchange and an anchoring Sync before the rejected one. The run takes
3,416 cycles, about 7 minutes of Icarus on the shared machine with 2.1 GB.
On the netlist of the RTL before the sized enum marks it fails from the first
record on, because bits 3:1 of ``kind`` and bit 1 of ``mcls`` read as zero
there. On the netlist of the RTL before the echo compare was padded to whole
parts, every record matches and the two ``STATUS`` checks fail on
``echo_mismatch``.
