Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through the plan
and reported the faults that they could show. A second review of the plan
added six cases (R2-1 to R2-6). Each finding changed the plan or the
specification before the RTL was written, and each names the tests that
cover it. R3-1 to R3-7 were found after the RTL was written, R3-1 by a
review of the landed design and the others during the design work. R4-1 to
R4-4 were found by a later review of the landed design against the
requirements and the specification, and R4-5 by ``make slang-sim``, which
that review asked for. For each, the specification and the
reference model were changed together, and the RTL where it was at fault.
Every test named here runs in ``make test`` unless the row names another
target, and the synthesis run is ``make synth``.

.. list-table::
   :header-rows: 1
   :widths: 7 33 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - ``rx_out`` stalls while a Sync's start beat waits on ``rx_in``. A
       timestamp taken at the handshake is late by the stall, 33 times the
       50 ps budget for a one-cycle stall.
     - high
     - ``rx_in`` is never stalled. The timestamp is taken at arrival, and a
       64-beat output buffer absorbs stalls. Overflow cuts the frame, marks it
       bad and counts it.
     - ``acc_nominal`` and ``acc_offset`` (random ``rx_out`` backpressure),
       ``frm_rx_overflow``
   * - DR-2
     - Delay_Req over untagged IPv6 with a gap after the checksum beat. A
       shared stall at the output keeps the correctionField beat out, and
       the port hangs.
     - high
     - Elastic rewrite pipe of ``D_TX`` stages. A frame with a gap is held at
       the output while its later beats keep entering.
     - ``frm_tx_gaps`` with its cycle watchdog, and the fixed-latency check
       on gap-free frames in every frame test
   * - DR-3
     - A frame with a bad FCS is forwarded unmarked, and a reset in mid-frame
       leaves an open frame that the next beats complete downstream.
     - high
     - Error flag on the last beat end to end. Inputs resync at a frame
       boundary after reset and outputs mark their first frame bad.
     - ``frm_errors``, ``frm_reset_rx``, ``frm_reset_tx``
   * - DR-4
     - The driver is reset, drive is re-enabled, and its master counter is
       seeded from invalid local time. The first load sets every counter to
       the reset value.
     - high
     - Drive needs valid local time or a set-time, otherwise a sticky
       handover error.
     - ``sys_driver_reset``, ``sys_handover``
   * - DR-5
     - After a step, a path-delay sample mixes times from both sides of it,
       and the servo steps again in the wrong direction.
     - high
     - Step epoch on every load and every timestamp. The servo discards
       older epochs and invalidates the stored slave-to-master difference and
       the previous t2 at each step.
     - ``lock_pos_1s``, ``lock_neg_1s``, ``lock_pos_10us``,
       ``lock_neg_10us``, ``servo_step_threshold``, ``servo_epoch``
   * - DR-6
     - The egress sum had no lane term, so about 40% of egress timestamps
       were off by up to 667 ps.
     - high
     - ``tx_ts`` carries a lane and a PCS correction, and one capture module
       serves both paths.
     - ``acc_nominal``, ``acc_offset``
   * - DR-7
     - The frequency state was reset after each correction, so frequency was
       never disciplined.
     - medium
     - Absolute frequency state. Only the phase state is shifted by applied
       corrections.
     - ``servo_freq_pos100``, ``servo_freq_neg100``, ``lock_pos_1s``,
       ``lock_neg_1s``
   * - DR-8
     - A 40-bit fraction add in one cycle and a 48-bit seconds add of a step
       miss 600 MHz at the slow corner.
     - medium
     - Field-split counter with registered carries, and the seconds of a step
       added in two halves.
     - ``tod_step_rollover``, ``tod_step``, ``sys_random``, and ``make
       synth`` (time counter adders meet the slow corner)
   * - DR-9
     - Back-to-back minimum-size Syncs overflow the event queue, so the Sync
       invariant cannot be checked from events.
     - medium
     - Every Sync outcome has its own counter. The event queue is a log with
       a drop counter.
     - ``frm_b2b_sync6`` (invariant checked from the counters and the log)
   * - R2-1
     - The servo is locked with a narrow gate when the parent time jumps by
       5 us. Every later sample is gated, and only covariance growth reopens
       the gate after hours.
     - high
     - After ``REJECT_LIMIT`` consecutive gated samples the filter reloads its
       initial covariance and takes the next sample without the gate.
     - ``servo_lockout``
   * - R2-2
     - During a slew, several Syncs reuse one stored slave-to-master
       difference taken before the slew, so the path delay is pulled away and
       a correct clock is slewed back.
     - high
     - The stored difference is corrected by the slew applied between its t3
       and the new t2.
     - ``servo_many_syncs``
   * - R2-3
     - The driver stops during a slew, and every receiver flywheels at the
       slewed increment until another instance drives.
     - medium
     - The bus word carries the frequency word without the slew, and
       receivers flywheel on it.
     - ``sys_slew_loss``
   * - R2-4
     - Prediction advanced the phase by the whole frequency estimate although
       the counter already runs corrected, so the frequency settles at half
       the oscillator offset.
     - medium
     - The applied correction is a control input of the prediction, so the
       phase advances by the residual frequency only.
     - ``servo_long_interval`` (62.5 ms Sync interval), ``servo_freq_pos10``
   * - R2-5
     - A Sync sent while local time is invalid gets a Follow_Up that carries
       the counter's reset value.
     - medium
     - The egress timestamp carries a valid bit. An insert without valid time
       yields one timeout event and never a Follow_Up, and a Delay_Req
       without valid time inserts nothing.
     - ``frm_invalid_time``, ``match_no_valid_time``
   * - R2-6
     - An aborted template still completes a match and sends a truncated
       Follow_Up, and an aborted Sync still inserts its timestamp.
     - medium
     - Template, ``SYNC_TX`` and ``DREQ_TX`` requests are issued only after a
       last beat without the error flag. An aborted template frees its slot
       with a template-drop event.
     - ``frm_errors``, ``frm_tmpl_drop``
   * - R3-1
     - The driver is reset while the servo of the slave port holds a Sync and
       a Delay_Req timestamped at epoch 1, and software restarts the bus with
       a set-time on the reset instance. Its word carries epoch 0 + 1 = 1,
       every instance keeps epoch 1, and the servo pairs the old timestamps
       with the new time.
     - high
     - A set-time on an instance without valid time takes its base epoch
       from the ``epoch`` field of ``SET_SEC_HI``, which software fills from
       ``TIME_STATE`` of an instance with valid time. No bus bit can carry the
       chip epoch to an instance while no instance drives, so the rule leaves
       that one read to software.
     - ``sys_set_time_epoch``, with a new-epoch check on every set-time and
       step load in every time test
   * - R3-2
     - The servo starts 100 ppm off with 1 s Syncs and a Delay exchange half
       an interval before each Sync. The first path-delay sample carries
       25 us of drift, the servo steps on it, and the path-delay average then
       moves the offset by up to 1.5 us a Sync. The servo steps again and
       rejects samples for about 150 Syncs.
     - medium
     - The phase is held and the path delay kept until the first frequency
       estimate. The filter then restarts, and its new anchor, with a path
       delay measured at the corrected frequency, makes the one step.
     - ``servo_acquire_62ms_pos``, ``servo_acquire_62ms_neg``,
       ``servo_acquire_1s_pos``, ``servo_acquire_1s_neg``
   * - R3-3
     - The role changes to slave in cycle r. A fill in r + 1 frees a
       ``SYNC_TX`` entry, and a template allocates it again in r + 2. The
       flush chosen for that entry is issued in r + 3 and does nothing, so
       the first flush outcome comes after r + 9.
     - low
     - The specification says that such a flush request does nothing, takes
       its issue slot and counts as an age-out request ahead of every waiting
       entry. The match store already behaved so, and the unit testbench
       counts it.
     - ``match_rand_roles`` (seed 107), ``match_role_flush``
   * - R3-4
     - The rx output buffer keeps the last-beat sideband of each held frame
       in a frame FIFO beside the beat RAM. With ``rx_out_tready`` high one
       cycle in four and a minimum-size frame every four cycles, every new
       frame is cut at its first beat, and after 64 pops the buffer holds 64
       one-beat frames, so the FIFO would need 64 entries.
     - medium
     - The FIFO has 32 entries. A frame whose first beat enters while the
       last beats of 32 frames are held is discarded whole and counted, as
       at the beat limit. The beat RAM keeps ``tkeep`` as a last-byte index
       and is six macros wide, so each beat carries 121 of the 125 sideband
       bits and the FIFO keeps 4 bits a frame. A FIFO in flops costs more
       than the macro it saves: gq_rx alone has 18,956 cells, 4,573 flops
       and 4,434 um² with six macros, against 29,653 cells, 6,493 flops and
       5,631 um² with five macros and a 68-bit FIFO, and 35,214 cells, 7,665
       flops and 6,427 um² with five macros and the whole 95-bit rest of the
       sideband in the FIFO. Macros are counted at their LEF area of
       234 um².
     - ``frm_rx_frame_limit``, ``frm_rx_overflow``, ``make synth`` (gq_rx
       alone)
   * - R3-5
     - The egress unit kept the beats of its rewrite pipe, and the timestamp,
       key and computed fields of every frame in the pipe, in flops. It
       synthesized to 43,599 cells, too many to lay out whole next to the
       other layouts on the 24 GB machine.
     - medium
     - The pipe beats sit in a 64 x 256 RAM (four ``fakeregfile_64x64``),
       read no earlier than ``D_TX`` - 3 cycles after acceptance and then
       through a read stage, a hold stage and the output register. Room,
       bubbles and latency follow the stage pipe that it replaces. Only
       frames of two beats or more queue a timestamp, key and computed
       fields, five deep, because a one-beat frame is never rewritten and
       its sequenceId and port identity parse as zero.
     - fixed-latency check in every frame test, ``frm_tx_gaps``,
       ``frm_b2b_sync6``, ``frm_b2b_l2``, the queue and read-age assertions
       of ``gq_tx_chk``, ``make synth``
   * - R3-6
     - The match store keeps the payload of an ingress or egress request
       (epoch, timestamp and correction) in a buffer written at the push and
       read in the decision stage, 3 cycles after the issue. With 8 words, as
       deep as the request FIFO, a request that waits behind seven others
       while the age-out logic and all three sources keep the arbiter busy
       can see 8 more pushes before its read, so its outcome carries the
       payload of a later request.
     - high
     - Each of the two payload buffers has 64 words and its address advances
       only on a push that the FIFO accepts. At most 11 pushes can come
       between a request's push and its read, so no word is reused early.
     - ``match_payload_bound``, which fails with a 4-word buffer. It passes
       with an 8-word buffer, because it does not also keep the age-out
       logic busy.
   * - R3-7
     - The servo keeps its 32 registers of 64 bits in flops with two read
       ports, and it synthesizes to about 45,000 cells, more than a layout
       session can route. Moved into a RAM that is not cleared, the
       registers would give the first Sync after the servo becomes active
       the frequency and slew sum of an earlier active period, or the RAM's
       power-up contents.
     - medium
     - The registers sit in one ``fakeregfile_128x64`` behind
       ``gq_ram_1r1w``, using 32 of its 128 words. ra is read while the
       instruction is fetched and rb in the first cycle of the operation. A
       bit per register, cleared with the servo, marks it written, and an
       unwritten register reads zero. The seven registers of the readback
       are copied as they are written. The multiplier uses radix-4 Booth
       digits and a carry-save tree, and its latency fell from 7 to 5
       cycles.
     - every ``servo_*`` test, ``servo_inactive`` (disable, role change
       and reset in mid-update), ``make synth`` (gq_servo alone)
   * - R4-1
     - A 1PPS-in record (kind 7) reads 0x72600000 from ``EVQ_DATA7`` in
       simulation and 0x12600000 on the synthesized netlist. The source
       buffers of the event queue keep only the bits that a mask from
       ``evq_source_fields()`` marks, and slang evaluates the enum casts
       ``gq_event_e'('1)`` and ``gq_mclass_e'('1)`` of that mask as 1, where
       Verilator gives all ones. Every netlist kept only ``kind[0]`` and
       ``mcls[0]``.
     - high
     - The mask marks the two fields with sized all-ones values. The
       gate-level test reads a record of every kind and every class.
     - ``make synth-gl``, ``make slang-sim``
   * - R4-2
     - A UDP frame to port 53 with a gap after its third beat leaves with
       its second and third beats 23 cycles after they were accepted. The
       rewrite pipe held every UDP frame from its checksum beat until the
       parse of the frame was final, against the invariant that non-PTP
       frames pass at constant latency.
     - high
     - The acceptance point compares the UDP destination port of each beat
       and settles once per frame whether it is PTP. The destination port
       sits in the checksum beat or the one before it, so the verdict is
       known before any beat could be held. Only PTP frames are held.
     - ``frm_nonptp_gaps``, the assertions ``a_port_known`` and
       ``a_port_class`` of ``gq_tx_chk``
   * - R4-3
     - ``SERVO_PARAM3``, 4, 5 and 7 read back 0xFFFFFFFF after a write of
       all ones, where their fields allow 0x0000FFFF, 0x3FFFFFFF,
       0x0000FF1F and 0x7FFFFFFF. The register model of the testbench had
       the same masks, so ``reg_reset`` passed.
     - low
     - The four registers keep only their fields, and the model has the
       fields and reset values of the servo parameter table.
     - ``reg_fields``, ``reg_reset``
   * - R4-4
     - A reset of one cycle right after a start beat on ``rx_in``, or a
       power-up reset of one clock edge, makes ``a_capture_on_sof`` fire on
       legal input. Its ``$past`` reached back across the reset to a start
       beat whose capture the reset had cleared. ``a_frame_count``,
       ``a_overflow_count`` and ``a_hit_onehot`` had the same fault.
     - low
     - The checkers compare with history flops that reset clears, or skip
       the cycle in which a stage that reset does not clear is read.
     - ``frm_reset_short``
   * - R4-5
     - The time counter compares the echo of its bus word in 32-bit parts,
       and the last part reached 4 bits past the 220-bit word. Verilator
       reads those bits as zero, slang as X, so every netlist set
       ``STATUS.echo_mismatch`` while the instance drove.
     - medium
     - The compared difference is padded with zeros to whole parts.
     - ``make synth-gl`` (``STATUS`` while driving and after the events),
       ``make slang-sim`` (``tod_set_time`` on some seeds)
