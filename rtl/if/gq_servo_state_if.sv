// Servo state readback
interface gq_servo_state_if;
  import gq_pkg::*;

  logic [SERVO_STATES*32-1:0] state;

  modport servo(output state);
  modport regs(input state);
endinterface
