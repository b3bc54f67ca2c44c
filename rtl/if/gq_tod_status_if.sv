// Time counter status
interface gq_tod_status_if;
  import gq_pkg::*;

  logic               driving;
  logic               slew_active;
  logic               handover_err;
  logic               echo_mismatch;
  logic               time_lost;
  logic               step_done;
  logic [EPOCH_W-1:0] step_epoch;

  modport tod(
      output driving,
      output slew_active,
      output handover_err,
      output echo_mismatch,
      output time_lost,
      output step_done,
      output step_epoch
  );
  modport user(
      input driving,
      input slew_active,
      input handover_err,
      input echo_mismatch,
      input time_lost,
      input step_done,
      input step_epoch
  );
endinterface
