#!/usr/bin/env python3
"""Assemble the servo micro-program into rtl/servo/gq_servo_prog.sv.

Run from the repository root: python3 rtl/servo/gq_servo_prog.py
The program below follows the "Kalman servo" section of doc/interface.rst.
"""
import os
import sys

# Fixed registers
ZERO, THETA, Y, U, P11, P12, P22, D = 0, 1, 2, 3, 4, 5, 6, 7
DSM, SIG3, SIGMA, T2SEC, T2NS, T2F, T1SEC, T1NS = 8, 9, 10, 11, 12, 13, 14, 15
THETA_EST, NU = 16, 17
# Scratch registers
(DS, DMS, DN, ZZ, TAU, P12M, P11M, P22M, THM, S, E, RHO, K1, K2) = range(18, 32)
T0, T1, T2, T3 = P12M, P11M, P22M, THM     # free before the prediction and after the update
X0, J = DS, DMS                            # free from the prediction on
C = RHO                                    # constants, free outside the gain

SAT = {"s64": 0, "s63": 1, "s57": 2, "s54": 3, "u": 4, "wrap": 5}
OPS = {"end": 0, "add": 1, "sub": 2, "mul": 3, "div": 4, "msb": 5, "pow2": 6,
       "ld": 7, "br": 8, "setsh": 9, "out": 10, "flag": 11, "cmd": 12}
OP_NAMES = {v: k for k, v in OPS.items()}
COND = {"always": 0, "n": 1, "nn": 2, "z": 3, "nz": 4, "gt": 5, "le": 6, "rejlim": 7}
FLAG = {"init": 0, "dvalid": 1, "dsmvalid": 2, "t2valid": 3, "expect": 4, "delay": 5,
        "yvalid": 6}
SRC = {"l_sec16": 0, "l_ns": 1, "l_f16": 2, "r_sec16": 3, "r_ns": 4, "corr": 5,
       "one": 8, "two": 9, "m1": 10, "m2": 11, "c64": 12, "c1e9": 13, "c2p16": 14,
       "c2p32": 15, "c2p52": 16, "nominal": 17, "c99": 18, "r": 24, "qp": 25, "qf": 26, "gate": 27,
       "thr": 28, "dshift": 29, "p0p": 30, "p0f": 31, "asym": 32, "slewlim": 33}
PORT = {"incr": 0, "slew": 1, "step_sec": 2, "step_ns": 3, "step_frac": 4}
CMD = {"incr": 0, "slew": 1, "step": 2, "ev_step": 3, "ev_outlier": 4, "rej_inc": 5,
       "rej_clr": 6, "update": 7}


class Asm:
    def __init__(self):
        self.code = []
        self.labels = {}

    def label(self, name):
        self.labels[name] = len(self.code)

    def emit(self, op, rd=0, ra=0, rb=0, imm=0, var=0, rnd=0, sat="s64", cond=0):
        self.code.append(dict(op=OPS[op], rd=rd, ra=ra, rb=rb, imm=imm, var=var, rnd=rnd,
                              sat=SAT[sat], cond=cond))

    # Arithmetic
    def add(self, rd, ra, rb, sat="s64", sh=0, var=0):
        self.emit("add", rd, ra, rb, imm=sh, var=var, sat=sat)

    def sub(self, rd, ra, rb, sat="s64", sh=0, var=0):
        self.emit("sub", rd, ra, rb, imm=sh, var=var, sat=sat)

    def mov(self, rd, ra, sat="s64"):
        self.add(rd, ra, ZERO, sat)

    def mul(self, rd, ra, rb, sh=0, rnd=1, sat="s64", var=0):
        self.emit("mul", rd, ra, rb, imm=sh, var=var, rnd=rnd, sat=sat)

    def div(self, rd, ra):
        self.emit("div", rd, ra)

    def msb(self, rd, ra):
        self.emit("msb", rd, ra)

    def pow2(self, rd, ra, top):
        self.emit("pow2", rd, ra, imm=top)

    def ld(self, rd, src):
        self.emit("ld", rd, imm=SRC[src])

    def setsh(self, ra, offset):
        self.emit("setsh", ra=ra, imm=offset & 0xFF)

    def br(self, cond, target):
        if cond.startswith("f_"):
            c = 16 + FLAG[cond[2:]]
        elif cond.startswith("nf_"):
            c = 24 + FLAG[cond[3:]]
        else:
            c = COND[cond]
        self.emit("br", imm=target, cond=c)

    def out(self, port, ra):
        self.emit("out", ra=ra, imm=PORT[port])

    def setf(self, *flags):
        self.emit("flag", rd=1, imm=sum(1 << FLAG[f] for f in flags))

    def clrf(self, *flags):
        self.emit("flag", rd=0, imm=sum(1 << FLAG[f] for f in flags))

    def cmd(self, *bits):
        self.emit("cmd", imm=sum(1 << CMD[b] for b in bits))

    def end(self):
        self.emit("end")

    def resolve(self):
        for ins in self.code:
            if ins["op"] == OPS["br"] and isinstance(ins["imm"], str):
                ins["imm"] = self.labels[ins["imm"]]
        return self.code


def time_difference(a, rd, sec_a, sec_b, ns_a, ns_b, far=None, sign=1):
    """rd = (ds * 1e9 + ns_a - ns_b) * 2^16, with ds the 48-bit seconds difference.

    sec_a and sec_b are registers holding seconds << 16. DS keeps ds. With far set,
    |ds| >= 2 branches there. Flags are left from the last op.
    """
    a.sub(T0, sec_a, sec_b, sat="wrap")
    a.add(DS, T0, ZERO, sh=16)
    if far is not None:
        a.ld(C, "two")
        a.sub(T0, DS, C)
        a.br("nn", far)
        a.add(T0, DS, C)
        a.br("le", far)
    a.ld(C, "c1e9")
    a.mul(T0, DS, C, rnd=0)
    a.sub(T1, ns_a, ns_b)
    a.add(T0, T0, T1)
    a.ld(C, "c2p16")
    a.mul(rd, T0, C, rnd=0)


def program():
    a = Asm()

    # Seconds check and local-minus-remote difference, shared by both kinds
    a.ld(T2, "l_sec16")
    a.ld(T3, "r_sec16")
    a.ld(K1, "l_ns")
    a.ld(K2, "r_ns")
    time_difference(a, DMS, T2, T3, K1, K2, far="far")
    a.ld(T1, "l_f16")
    a.add(DMS, DMS, T1)
    a.ld(T1, "corr")
    a.br("f_delay", "delay")

    # Master-to-slave difference
    a.sub(DMS, DMS, T1)
    a.ld(T1, "asym")
    a.sub(DMS, DMS, T1)

    # Path delay
    a.br("nf_dsmvalid", "no_dsm")
    a.sub(T0, SIGMA, SIG3, sat="wrap")
    a.sub(T0, DSM, T0)
    a.add(T0, DMS, T0, sh=1)
    a.br("nf_dvalid", "delay_first")
    # Keep the first path delay until the frequency is known
    a.br("nf_yvalid", "no_dsm")
    a.ld(T1, "dshift")
    a.setsh(T1, 0)
    a.sub(T1, T0, D, var=1)
    a.add(DN, D, T1)
    a.br("always", "offset")
    a.label("delay_first")
    a.mov(DN, T0)
    a.br("always", "offset")
    a.label("no_dsm")
    a.br("nf_dvalid", "finish")
    a.mov(DN, D)

    # Offset, in 2^-16 ns and as a phase in 2^-32 ns
    a.label("offset")
    a.sub(T0, DMS, DN)
    a.ld(C, "c2p16")
    a.mul(ZZ, T0, C, rnd=0, sat="s63")
    a.br("f_init", "filter")

    # Anchor the filter on this sample
    a.mov(THETA_EST, ZZ)
    a.mov(NU, ZZ)
    a.ld(P11, "p0p")
    a.mov(P12, ZERO)
    a.ld(P22, "p0f")
    a.setf("init")
    a.br("always", "commit")

    # Interval on local time, or on master time after a step
    a.label("filter")
    a.br("nf_t2valid", "tau_master")
    a.ld(T2, "l_sec16")
    a.ld(K1, "l_ns")
    a.ld(K2, "l_f16")
    a.sub(K2, K2, T2F)
    a.mov(T3, T2SEC)
    a.mov(S, T2NS)
    a.br("always", "tau_difference")
    a.label("tau_master")
    a.ld(T2, "r_sec16")
    a.ld(K1, "r_ns")
    a.mov(K2, ZERO)
    a.mov(T3, T1SEC)
    a.mov(S, T1NS)
    a.label("tau_difference")
    time_difference(a, TAU, T2, T3, K1, S)
    a.add(TAU, TAU, K2)
    a.br("n", "tau_zero")
    a.mov(T0, DS)
    a.br("n", "tau_zero")
    a.ld(C, "c64")
    a.sub(T0, DS, C)
    a.br("gt", "tau_max")
    a.ld(C, "c2p52")
    a.sub(T0, TAU, C)
    a.br("gt", "tau_max")
    a.br("always", "predict")
    a.label("tau_zero")
    a.mov(TAU, ZERO)
    a.br("always", "predict")
    a.label("tau_max")
    a.ld(TAU, "c2p52")

    # Predict
    a.label("predict")
    a.mul(X0, TAU, P22, sh=48)
    a.add(P12M, P12, X0)
    a.add(X0, P12, P12M)

    # Covariance scale j from the exponents of tau and P12 + P12m
    a.mov(K1, X0)
    a.br("nn", "scale_positive")
    a.sub(K1, ZERO, X0)
    a.label("scale_positive")
    a.msb(K1, K1)
    a.msb(K2, TAU)
    a.add(K1, K1, K2)
    a.ld(C, "c99")
    a.sub(J, K1, C)
    a.br("nn", "scale_set")
    a.mov(J, ZERO)
    a.label("scale_set")
    a.setsh(J, 40)
    a.mul(X0, TAU, X0, var=1)
    a.setsh(J, 0)
    a.ld(C, "one")
    a.mul(K1, P11, C, var=1)
    a.add(P11M, K1, X0)
    a.ld(C, "qp")
    a.setsh(J, 38)
    a.mul(X0, TAU, C, var=1)
    a.add(P11M, P11M, X0, sat="u")
    a.ld(C, "qf")
    a.mul(X0, TAU, C, sh=42)
    a.add(P22M, P22, X0, sat="u")
    a.sub(X0, Y, U)
    a.mul(X0, X0, TAU, sh=48)
    a.add(THM, THETA, X0, sat="s63")

    # Innovation and gate
    a.sub(NU, ZZ, THM)
    a.ld(C, "r")
    a.ld(K2, "one")
    a.setsh(J, 0)
    a.mul(K1, C, K2, var=1)
    a.add(S, P11M, K1)
    a.setsh(J, 32)
    a.mul(K1, NU, NU, var=1)
    a.ld(C, "gate")
    a.mul(K2, C, S, sh=4)
    a.sub(K1, K1, K2)
    a.br("gt", "reject")

    # Gain
    a.msb(E, S)
    a.pow2(K1, E, 62)
    a.mul(K1, S, K1, rnd=0)
    a.div(RHO, K1)
    a.setsh(E, 0)
    a.mul(K1, P11M, RHO, var=1)
    a.mul(K2, P12M, RHO, sh=62)

    # Update
    a.mul(X0, K1, NU, sh=62)
    a.add(THETA_EST, THM, X0, sat="s63")
    a.add(X0, E, J)
    a.setsh(X0, -8)
    a.mul(X0, K2, NU, var=1)
    a.add(Y, Y, X0, sat="s57")
    a.mul(X0, K1, P11M, sh=62)
    a.sub(P11, P11M, X0, sat="u")
    a.mul(X0, K1, P12M, sh=62)
    a.sub(P12, P12M, X0)
    a.mul(X0, K2, P12M, var=1)
    a.sub(P22, P22M, X0, sat="u")
    a.sub(X0, ZERO, J)
    a.pow2(X0, X0, 0)
    a.mul(P11, P11, X0, rnd=0, sat="u")

    # Restart the filter after its first frequency estimate
    a.br("f_yvalid", "commit")
    a.setf("yvalid")
    a.clrf("init", "dsmvalid")

    # Commit the delay and the interval marks
    a.label("commit")
    a.mov(D, DN)
    a.setf("dvalid", "t2valid")
    a.ld(T2SEC, "l_sec16")
    a.ld(T2NS, "l_ns")
    a.ld(T2F, "l_f16")
    a.ld(T1SEC, "r_sec16")
    a.ld(T1NS, "r_ns")

    # Frequency word
    a.mov(U, Y, sat="s54")
    a.ld(C, "nominal")
    a.mul(T0, C, U, sh=64)
    a.sub(T0, C, T0)
    a.out("incr", T0)

    # Hold the phase until the path delay is measured at a known frequency
    a.br("nf_yvalid", "hold")
    a.br("nf_init", "hold_restart")

    # Step or slew
    a.ld(C, "thr")
    a.sub(T0, THETA_EST, C)
    a.br("gt", "step")
    a.add(T0, THETA_EST, C)
    a.br("n", "step")
    a.sub(T0, ZERO, THETA_EST)
    a.ld(C, "one")
    a.mul(T0, T0, C, sh=16)
    a.ld(C, "slewlim")
    a.sub(T1, T0, C)
    a.br("gt", "slew_high")
    a.add(T1, T0, C)
    a.br("nn", "slew_out")
    a.sub(T0, ZERO, C)
    a.br("always", "slew_out")
    a.label("hold_restart")
    a.clrf("dvalid")
    a.label("hold")
    a.mov(C, ZERO)
    a.label("slew_high")
    a.mov(T0, C)
    a.label("slew_out")
    a.ld(C, "c2p16")
    a.mul(T1, T0, C, rnd=0)
    a.add(THETA, THETA_EST, T1, sat="s63")
    a.add(SIGMA, SIGMA, T0, sat="wrap")
    a.out("slew", T0)
    a.cmd("incr", "slew", "rej_clr", "update")
    a.end()

    # Step by the phase estimate, normalized
    a.label("step")
    a.sub(T0, ZERO, THETA_EST)
    a.add(T1, T0, ZERO, sh=32)
    a.ld(C, "c2p32")
    a.mul(T2, T1, C, rnd=0)
    a.sub(T2, T0, T2)
    a.out("step_frac", T2)
    a.ld(C, "c1e9")
    a.mov(T1, T1)
    a.br("n", "step_negative")
    a.sub(T0, T1, C)
    a.br("n", "step_zero")
    a.out("step_ns", T0)
    a.ld(T0, "one")
    a.br("always", "step_out")
    a.label("step_zero")
    a.out("step_ns", T1)
    a.mov(T0, ZERO)
    a.br("always", "step_out")
    a.label("step_negative")
    a.add(T1, T1, C)
    a.br("n", "step_minus_two")
    a.out("step_ns", T1)
    a.ld(T0, "m1")
    a.br("always", "step_out")
    a.label("step_minus_two")
    a.add(T1, T1, C)
    a.out("step_ns", T1)
    a.ld(T0, "m2")
    a.label("step_out")
    a.out("step_sec", T0)
    a.mov(THETA, ZERO)
    a.clrf("dsmvalid", "t2valid")
    a.setf("expect")
    a.cmd("incr", "step", "ev_step", "rej_clr", "update")
    a.end()

    # Forced step by whole seconds, or a Delay measurement too far apart
    a.label("far")
    a.br("f_delay", "delay_far")
    a.sub(T0, ZERO, DS, sat="wrap")
    a.out("step_sec", T0)
    a.out("step_ns", ZERO)
    a.out("step_frac", ZERO)
    a.clrf("init", "dsmvalid", "t2valid")
    a.setf("expect")
    a.cmd("step", "ev_step")
    a.end()

    # Rejected sample keeps the prediction
    a.label("reject")
    a.mov(THETA, THM)
    a.mov(P11, P11M)
    a.setsh(J, 0)
    a.ld(C, "one")
    a.mul(P12, P12M, C, var=1)
    a.mul(P22, P22M, C, var=1)
    a.ld(T2SEC, "l_sec16")
    a.ld(T2NS, "l_ns")
    a.ld(T2F, "l_f16")
    a.ld(T1SEC, "r_sec16")
    a.ld(T1NS, "r_ns")
    a.setf("t2valid")
    a.cmd("rej_inc", "ev_outlier")
    a.br("rejlim", "restart")
    a.end()
    a.label("restart")
    a.clrf("init")
    a.end()

    # Delay measurement: store the slave-to-master difference, the negated shared one
    a.label("delay")
    a.sub(T2, ZERO, DMS)
    a.sub(DSM, T2, T1)
    a.mov(SIG3, SIGMA)
    a.setf("dsmvalid")
    a.end()
    a.label("delay_far")
    a.clrf("dsmvalid")
    a.label("finish")
    a.end()

    return a.resolve()


def render(code):
    sat_names = {v: k for k, v in SAT.items()}
    lines = []
    lines.append("// Servo micro-program table")
    lines.append("// Generated by rtl/servo/gq_servo_prog.py, do not edit by hand.")
    lines.append("")
    lines.append("module gq_servo_prog")
    lines.append("  import gq_servo_pkg::*;")
    lines.append("(")
    lines.append("    input  logic   [PC_W-1:0] pc,")
    lines.append("    output instr_t            instr")
    lines.append(");")
    lines.append("")
    lines.append("  always_comb begin")
    lines.append("    instr = '0;")
    lines.append("    unique case (pc)")
    for pc, ins in enumerate(code):
        op = "OP_" + OP_NAMES[ins["op"]].upper()
        sat = "SAT_" + {"s64": "64", "s63": "63", "s57": "57", "s54": "54", "u": "U",
                        "wrap": "WRAP"}[sat_names[ins["sat"]]]
        lines.append(
            "      %d: instr = '{%s, 5'd%d, 5'd%d, 5'd%d, 8'd%d, 1'b%d, 1'b%d, %s, cond_e'(5'd%d)};"
            % (pc, op, ins["rd"], ins["ra"], ins["rb"], ins["imm"] & 0xFF, ins["var"], ins["rnd"],
               sat, ins["cond"]))
    lines.append("      default: instr = '0;")
    lines.append("    endcase")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    code = program()
    if len(code) > 256:
        sys.exit("program too long: %d" % len(code))
    out = os.path.join(os.path.dirname(os.path.abspath(__file__)), "gq_servo_prog.sv")
    with open(out, "w") as f:
        f.write(render(code))
    print("gq_servo_prog: %d instructions written to %s" % (len(code), out))


if __name__ == "__main__":
    main()
