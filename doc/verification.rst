Verification
============

Coverage
--------

``make coverage`` measures how much of the RTL the test suite exercises. It
builds every simulation harness again in ``build/cov/sim`` with Verilator's
``--coverage-line`` and ``--coverage-user``, adds the cover points of
``dv/tb/gq_cover.sv`` (listed in ``dv/coverage/cover.f``), runs every test of
``dv/tests/*_tests.txt`` with its own coverage data file, and merges the data
of the tests that pass with ``verilator_coverage``. A failing test adds
nothing, so the figures describe the passing suite only. ``JOBS`` (4 by
default) sets the jobs of each harness build and the number of tests that run
at once, and the longest tests of the previous run start first.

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
no longer matches any instrumented line, or whose lines are hit, is reported
as a warning, so you should update the table when the RTL moves. Code is never
excluded because a test is missing.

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
