// Servo micro-program definitions

package gq_servo_pkg;

  localparam int unsigned REGS = 32;
  localparam int unsigned REG_W = 5;
  localparam int unsigned PC_W = 8;
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned VALUE_W = 64;
  localparam int unsigned MUL_W = 36;
  localparam int unsigned PROD_W = 2 * MUL_W;
  localparam int unsigned MUL_LAT = 5;

  typedef enum logic [3:0] {
    OP_END = 4'd0,
    OP_ADD = 4'd1,
    OP_SUB = 4'd2,
    OP_MUL = 4'd3,
    OP_DIV = 4'd4,
    OP_MSB = 4'd5,
    OP_POW2 = 4'd6,
    OP_LD = 4'd7,
    OP_BR = 4'd8,
    OP_SETSH = 4'd9,
    OP_OUT = 4'd10,
    OP_FLAG = 4'd11,
    OP_CMD = 4'd12
  } op_e;

  // Result saturation, signed widths unless noted
  typedef enum logic [2:0] {
    SAT_64   = 3'd0,
    SAT_63   = 3'd1,
    SAT_57   = 3'd2,
    SAT_54   = 3'd3,
    SAT_U    = 3'd4,
    SAT_WRAP = 3'd5
  } sat_e;

  // Branch conditions, flag tests from COND_FLAG_SET and COND_FLAG_CLR upward
  typedef enum logic [4:0] {
    COND_ALWAYS   = 5'd0,
    COND_N        = 5'd1,
    COND_NN       = 5'd2,
    COND_Z        = 5'd3,
    COND_NZ       = 5'd4,
    COND_GT       = 5'd5,
    COND_LE       = 5'd6,
    COND_REJLIM   = 5'd7,
    COND_FLAG_SET = 5'd16,
    COND_FLAG_CLR = 5'd24
  } cond_e;

  // Sequencer flags
  localparam int unsigned FLAGS = 7;
  localparam int unsigned F_INIT = 0;
  localparam int unsigned F_DVALID = 1;
  localparam int unsigned F_DSMVALID = 2;
  localparam int unsigned F_T2VALID = 3;
  localparam int unsigned F_EXPECT = 4;
  localparam int unsigned F_DELAY = 5;
  localparam int unsigned F_YVALID = 6;

  // Load sources
  localparam logic [7:0] SRC_L_SEC16 = 8'd0;
  localparam logic [7:0] SRC_L_NS = 8'd1;
  localparam logic [7:0] SRC_L_F16 = 8'd2;
  localparam logic [7:0] SRC_R_SEC16 = 8'd3;
  localparam logic [7:0] SRC_R_NS = 8'd4;
  localparam logic [7:0] SRC_CORR = 8'd5;
  localparam logic [7:0] SRC_ONE = 8'd8;
  localparam logic [7:0] SRC_TWO = 8'd9;
  localparam logic [7:0] SRC_M1 = 8'd10;
  localparam logic [7:0] SRC_M2 = 8'd11;
  localparam logic [7:0] SRC_64 = 8'd12;
  localparam logic [7:0] SRC_1E9 = 8'd13;
  localparam logic [7:0] SRC_2P16 = 8'd14;
  localparam logic [7:0] SRC_2P32 = 8'd15;
  localparam logic [7:0] SRC_2P52 = 8'd16;
  localparam logic [7:0] SRC_NOMINAL = 8'd17;
  localparam logic [7:0] SRC_99 = 8'd18;
  localparam logic [7:0] SRC_R = 8'd24;
  localparam logic [7:0] SRC_QP = 8'd25;
  localparam logic [7:0] SRC_QF = 8'd26;
  localparam logic [7:0] SRC_GATE = 8'd27;
  localparam logic [7:0] SRC_THR = 8'd28;
  localparam logic [7:0] SRC_DSHIFT = 8'd29;
  localparam logic [7:0] SRC_P0P = 8'd30;
  localparam logic [7:0] SRC_P0F = 8'd31;
  localparam logic [7:0] SRC_ASYM = 8'd32;
  localparam logic [7:0] SRC_SLEWLIM = 8'd33;

  // Output holding registers
  localparam logic [7:0] PORT_INCR = 8'd0;
  localparam logic [7:0] PORT_SLEW = 8'd1;
  localparam logic [7:0] PORT_STEP_SEC = 8'd2;
  localparam logic [7:0] PORT_STEP_NS = 8'd3;
  localparam logic [7:0] PORT_STEP_FRAC = 8'd4;

  // Command op bits
  localparam int unsigned CMD_BIT_INCR = 0;
  localparam int unsigned CMD_BIT_SLEW = 1;
  localparam int unsigned CMD_BIT_STEP = 2;
  localparam int unsigned CMD_BIT_EV_STEP = 3;
  localparam int unsigned CMD_BIT_EV_OUTLIER = 4;
  localparam int unsigned CMD_BIT_REJ_INC = 5;
  localparam int unsigned CMD_BIT_REJ_CLR = 6;
  localparam int unsigned CMD_BIT_UPDATE = 7;

  // Registers with a fixed role, the rest are scratch
  localparam logic [REG_W-1:0] R_ZERO = 5'd0;
  localparam logic [REG_W-1:0] R_Y = 5'd2;
  localparam logic [REG_W-1:0] R_P11 = 5'd4;
  localparam logic [REG_W-1:0] R_P12 = 5'd5;
  localparam logic [REG_W-1:0] R_P22 = 5'd6;
  localparam logic [REG_W-1:0] R_D = 5'd7;
  localparam logic [REG_W-1:0] R_THETA_EST = 5'd16;
  localparam logic [REG_W-1:0] R_NU = 5'd17;

  // Micro-instruction
  typedef struct packed {
    op_e              op;
    logic [REG_W-1:0] rd;
    logic [REG_W-1:0] ra;
    logic [REG_W-1:0] rb;
    logic [7:0]       imm;
    logic             shift_var;
    logic             round;
    sat_e             sat;
    cond_e            cond;
  } instr_t;

endpackage
