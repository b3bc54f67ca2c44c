// Time counter and register model

// Count a check, and build its message only when it fails
`ifndef GQ_CHECK
`define GQ_CHECK(cond, msg) \
  begin \
    if (cond) gq_report::checks++; \
    else gq_report::error(msg); \
  end
`endif

package gq_time_model;
  import gq_pkg::*;

  localparam longint unsigned NS_MAX = 64'd1_000_000_000;

  // Time of day arithmetic
  class gq_tod_math;

    static function bit normalized(gq_tod_t t);
      return t.ns < NS_MAX;
    endfunction

    // Add an unsigned increment in 2^-40 ns
    static function gq_tod_t add_incr(gq_tod_t t, logic [INCR_W-1:0] incr);
      gq_tod_t r;
      logic [FRAC_W:0] frac;
      longint unsigned ns;
      frac = {1'b0, t.frac} + {1'b0, incr[FRAC_W-1:0]};
      ns = longint'(t.ns) + longint'(incr[INCR_W-1:FRAC_W]) + longint'(frac[FRAC_W]);
      r.sec = t.sec;
      if (ns >= NS_MAX) begin
        ns -= NS_MAX;
        r.sec = t.sec + 48'd1;
      end
      r.ns   = ns[29:0];
      r.frac = frac[FRAC_W-1:0];
      return r;
    endfunction

    // Add a normalized signed offset exactly
    static function gq_tod_t add_offset(gq_tod_t t, gq_offset_t off);
      gq_tod_t r;
      logic [FRAC_W:0] frac;
      longint unsigned ns;
      frac = {1'b0, t.frac} + {1'b0, off.frac, 8'h00};
      ns = longint'(t.ns) + longint'(off.ns) + longint'(frac[FRAC_W]);
      r.sec = t.sec + off.sec;
      if (ns >= NS_MAX) begin
        ns -= NS_MAX;
        r.sec = r.sec + 48'd1;
      end
      r.ns   = ns[29:0];
      r.frac = frac[FRAC_W-1:0];
      return r;
    endfunction

    // Seconds of t minus a signed nanosecond offset below one second
    static function logic [47:0] sec_minus_ns(logic [47:0] sec, logic [29:0] ns, int signed off);
      longint signed x;
      x = longint'(ns) - longint'(off);
      if (x < 0) return sec - 48'd1;
      if (x >= longint'(NS_MAX)) return sec + 48'd1;
      return sec;
    endfunction


    static function string str(gq_tod_t t);
      return $sformatf("%0d.%09d+%010x", t.sec, t.ns, t.frac);
    endfunction

  endclass

  // Local counter of one instance as the bus rule defines it
  class gq_local_model;
    gq_tod_t               lt;
    bit                    v;
    logic    [EPOCH_W-1:0] e;
    logic    [ INCR_W-1:0] f;

    function new();
      reset();
    endfunction

    function void reset();
      lt = '0;
      v  = 1'b0;
      e  = '0;
      f  = NOMINAL_INCR;
    endfunction

    function void apply(gq_tbus_t w);
      if (w.valid && w.load) begin
        lt = w.tod;
        e  = w.epoch;
        v  = 1'b1;
        f  = w.freq;
      end else if (w.valid) begin
        lt = gq_tod_math::add_incr(lt, w.incr);
        f  = w.freq;
      end else begin
        lt = gq_tod_math::add_incr(lt, f);
      end
    endfunction

    function gq_local_model copy();
      gq_local_model c = new();
      c.lt = lt;
      c.v  = v;
      c.e  = e;
      c.f  = f;
      return c;
    endfunction
  endclass

  // Epoch of the load that a set-time sends; a driver uses the epoch of its previous word instead
  function automatic logic [EPOCH_W-1:0] set_time_epoch(bit local_valid,
                                                        logic [EPOCH_W-1:0] local_epoch,
                                                        logic [31:0] set_sec_hi);
    return (local_valid ? local_epoch : set_sec_hi[19:16]) + 1'b1;
  endfunction

  // Epoch rules of the servo and the state bits they touch, as SERVO_STATE14 shows them
  class gq_servo_epoch_model;
    logic [EPOCH_W-1:0] elast;
    bit                 init;
    bit                 expect_step;
    bit                 dvalid;
    bit                 dsm_valid;
    bit                 t2_valid;
    bit                 yvalid;
    int unsigned        accepted;
    int unsigned        discarded;

    function new(logic [EPOCH_W-1:0] local_epoch);
      elast = local_epoch;
      init = 1'b0;
      expect_step = 1'b0;
      dvalid = 1'b0;
      dsm_valid = 1'b0;
      t2_valid = 1'b0;
      yvalid = 1'b0;
      accepted = 0;
      discarded = 0;
    endfunction

    // Apply the rules at the start of a measurement, and return 1 when it is processed
    function bit start(logic [EPOCH_W-1:0] meas_epoch, logic [EPOCH_W-1:0] local_epoch);
      if (local_epoch != elast) begin
        dsm_valid = 1'b0;
        t2_valid = 1'b0;
        if (!expect_step) init = 1'b0;
        expect_step = 1'b0;
        elast = local_epoch;
      end
      if (meas_epoch != local_epoch) begin
        discarded++;
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // A delay measurement whose seconds are close stores the difference
    function void delay(logic [EPOCH_W-1:0] meas_epoch, logic [EPOCH_W-1:0] local_epoch);
      if (start(meas_epoch, local_epoch)) dsm_valid = 1'b1;
    endfunction

    // A Sync measurement below the step threshold and inside the gate anchors or is accepted
    function void sync(logic [EPOCH_W-1:0] meas_epoch, logic [EPOCH_W-1:0] local_epoch);
      bit anchor;
      if (!start(meas_epoch, local_epoch)) return;
      if (!dsm_valid && !dvalid) begin
        discarded++;
        return;
      end
      anchor = !init;
      init = 1'b1;
      dvalid = 1'b1;
      t2_valid = 1'b1;
      accepted++;

      // Restart without the path delay after the first frequency estimate
      if (!yvalid && !anchor) begin
        yvalid = 1'b1;
        init = 1'b0;
        dvalid = 1'b0;
        dsm_valid = 1'b0;
      end
    endfunction

    function logic [31:0] state14_mask();
      return 32'h0000_0F3F;
    endfunction

    function logic [31:0] state14();
      return {20'h0, elast, 2'b00, yvalid, expect_step, t2_valid, dsm_valid, dvalid, init};
    endfunction
  endclass

  // 1PPS output model fed with the observed local time
  class gq_pps_model;
    bit                 prev_valid;
    logic        [47:0] prev_shifted;
    int unsigned        remaining;
    int unsigned        pulses;

    function new();
      reset();
    endfunction

    function void reset();
      prev_valid = 1'b0;
      prev_shifted = '0;
      remaining = 0;
    endfunction

    // Return the expected pps_out of this cycle, then account for a new second. Each time keeps
    // the offset applied to it, so tod(c - 1) is compared with the offset of its own cycle.
    function bit step(bit valid, logic [47:0] sec, logic [29:0] ns, int signed offset,
                      int unsigned width);
      bit expected;
      logic [47:0] shifted;
      expected = remaining > 0;
      if (remaining > 0) remaining--;
      shifted = gq_tod_math::sec_minus_ns(sec, ns, offset);
      if (valid && prev_valid && width != 0 && shifted != prev_shifted) begin
        remaining = width;
        pulses++;
      end
      prev_valid   = valid;
      prev_shifted = shifted;
      return expected;
    endfunction
  endclass

  // Register map as the specification lists it
  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WO
  } gq_access_e;

  typedef struct {
    string              name;
    gq_access_e access;
    logic [31:0]        reset;
    logic [31:0]        mask;
    bit                 reset_known;
  } gq_reg_info_t;

  class gq_reg_map;
    static gq_reg_info_t regs[int unsigned];
    static bit built = 1'b0;

    static function void add(int unsigned addr, string name, gq_access_e access, logic [31:0] reset,
                             logic [31:0] mask, bit reset_known = 1'b1);
      gq_reg_info_t info;
      info.name = name;
      info.access = access;
      info.reset = reset;
      info.mask = mask;
      info.reset_known = reset_known;
      regs[addr] = info;
    endfunction

    // Bits msb down to lsb of a register
    static function logic [31:0] field(int msb, int lsb);
      return 32'(((64'd1 << (msb - lsb + 1)) - 1) << lsb);
    endfunction

    static function void build();
      string counters[$];
      if (built) return;
      built = 1'b1;
      add('h000, "ID", ACC_RO, 32'h4751_5054, '1);
      add('h004, "VERSION", ACC_RO, 32'h0001_0000, '1);
      add('h008, "CTRL", ACC_RW, 0, 32'h1F);
      add('h00C, "STATUS", ACC_W1C, 0, 32'h7FF);
      add('h010, "IRQ_EN", ACC_RW, 0, 32'h7FF);
      add('h014, "TIME_STATE", ACC_RO, 0, 32'hF7);
      add('h020, "PORT_ID_HI", ACC_RW, 0, '1);
      add('h024, "PORT_ID_LO", ACC_RW, 0, '1);
      add('h028, "PORT_NUM", ACC_RW, 0, 32'hFFFF);
      add('h030, "PARENT_ID_HI", ACC_RW, 0, '1);
      add('h034, "PARENT_ID_LO", ACC_RW, 0, '1);
      add('h038, "PARENT_NUM", ACC_RW, 0, 32'hFFFF);
      add('h03C, "DOMAIN", ACC_RW, 0, 32'hFF);
      add('h040, "RX_LATENCY", ACC_RW, 0, '1);
      add('h044, "TX_LATENCY", ACC_RW, 0, '1);
      add('h048, "DELAY_ASYM_HI", ACC_RW, 0, '1);
      add('h04C, "DELAY_ASYM_LO", ACC_RW, 0, '1);
      add('h050, "LANE_TIME", ACC_RW, 32'hA3D7, 32'hF_FFFF);
      add('h054, "AGE_LIMIT", ACC_RW, 100, 32'hFF);
      add('h058, "AGE_TICK", ACC_RW, 600_000, '1);
      add('h05C, "LOAD_PERIOD", ACC_RW, 1024, '1);
      add('h060, "PPS_WIDTH", ACC_RW, 60_000, '1);
      add('h064, "PPS_OFFSET", ACC_RW, 0, '1);
      add('h068, "SLEW_SHIFT", ACC_RW, 13, 32'h1F);
      add('h070, "INCR_HI", ACC_RW, 32'h01AA, 32'hFFFF);
      add('h074, "INCR_LO", ACC_RW, 32'hAAAA_AAAB, '1);
      add('h080, "SET_SEC_HI", ACC_RW, 0, 32'hF_FFFF);
      add('h084, "SET_SEC_LO", ACC_RW, 0, '1);
      add('h088, "SET_NS", ACC_RW, 0, 32'h3FFF_FFFF);
      add('h08C, "SET_FRAC", ACC_RW, 0, '1);
      add('h090, "STEP_SEC_HI", ACC_RW, 0, 32'hFFFF);
      add('h094, "STEP_SEC_LO", ACC_RW, 0, '1);
      add('h098, "STEP_NS", ACC_RW, 0, 32'h3FFF_FFFF);
      add('h09C, "STEP_FRAC", ACC_RW, 0, '1);
      add('h0A0, "SLEW_HI", ACC_RW, 0, '1);
      add('h0A4, "SLEW_LO", ACC_RW, 0, '1);
      add('h0A8, "TIME_CMD", ACC_WO, 0, 32'h1F);
      add('h0B0, "SNAP_SEC_HI", ACC_RO, 0, 32'hFFFF);
      add('h0B4, "SNAP_SEC_LO", ACC_RO, 0, '1);
      add('h0B8, "SNAP_NS", ACC_RO, 0, 32'hBFFF_FFFF);
      add('h0BC, "SNAP_FRAC", ACC_RO, 0, '1);
      add('h0C0, "PPS_SEC_HI", ACC_RO, 0, 32'hFFFF);
      add('h0C4, "PPS_SEC_LO", ACC_RO, 0, '1);
      add('h0C8, "PPS_NS", ACC_RO, 0, 32'hBFFF_FFFF);
      add('h0CC, "PPS_FRAC", ACC_RO, 0, '1);
      for (int i = 0; i < 8; i++) add('h100 + 4 * i, $sformatf("EVQ_DATA%0d", i), ACC_RO, 0, '1);
      add('h120, "EVQ_STATUS", ACC_RO, 0, 32'h7F);
      add('h124, "EVQ_POP", ACC_WO, 0, '1);
      add('h180, "SERVO_PARAM0", ACC_RW, 256, '1);
      add('h184, "SERVO_PARAM1", ACC_RW, 16_384, '1);
      add('h188, "SERVO_PARAM2", ACC_RW, 16_777_216, '1);
      add('h18C, "SERVO_PARAM3", ACC_RW, 256, field(15, 0));
      add('h190, "SERVO_PARAM4", ACC_RW, 1000, field(29, 0));
      add('h194, "SERVO_PARAM5", ACC_RW, 32'h0804, field(4, 0) | field(15, 8));
      add('h198, "SERVO_PARAM6", ACC_RW, 256, '1);
      add('h19C, "SERVO_PARAM7", ACC_RW, 32'h4000_0000, field(30, 0));
      for (int i = 0; i < 16; i++)
      add('h1C0 + 4 * i, $sformatf("SERVO_STATE%0d", i), ACC_RO, 0, '1);
      for (int i = 0; i < 41; i++) add('h200 + 4 * i, $sformatf("COUNTER%0d", i), ACC_RO, 0, '1);
    endfunction

    static function bit mapped(int unsigned addr);
      build();
      return regs.exists(addr);
    endfunction
  endclass

  // Register addresses used by the tests
  localparam int unsigned A_CTRL = 'h008;
  localparam int unsigned A_STATUS = 'h00C;
  localparam int unsigned A_IRQ_EN = 'h010;
  localparam int unsigned A_TIME_STATE = 'h014;
  localparam int unsigned A_LOAD_PERIOD = 'h05C;
  localparam int unsigned A_PPS_WIDTH = 'h060;
  localparam int unsigned A_PPS_OFFSET = 'h064;
  localparam int unsigned A_SLEW_SHIFT = 'h068;
  localparam int unsigned A_INCR_HI = 'h070;
  localparam int unsigned A_INCR_LO = 'h074;
  localparam int unsigned A_SET_SEC_HI = 'h080;
  localparam int unsigned A_SET_SEC_LO = 'h084;
  localparam int unsigned A_SET_NS = 'h088;
  localparam int unsigned A_SET_FRAC = 'h08C;
  localparam int unsigned A_STEP_SEC_HI = 'h090;
  localparam int unsigned A_STEP_SEC_LO = 'h094;
  localparam int unsigned A_STEP_NS = 'h098;
  localparam int unsigned A_STEP_FRAC = 'h09C;
  localparam int unsigned A_SLEW_HI = 'h0A0;
  localparam int unsigned A_SLEW_LO = 'h0A4;
  localparam int unsigned A_TIME_CMD = 'h0A8;
  localparam int unsigned A_SNAP_SEC_HI = 'h0B0;
  localparam int unsigned A_PPS_SEC_HI = 'h0C0;
  localparam int unsigned A_EVQ_DATA0 = 'h100;
  localparam int unsigned A_EVQ_STATUS = 'h120;
  localparam int unsigned A_EVQ_POP = 'h124;
  localparam int unsigned A_COUNTER0 = 'h200;

  localparam int unsigned CNT_INDEX_PPS_IN = 39;
  localparam int unsigned CNT_INDEX_EVQ_DROP = 40;

  // Event queue model of one instance
  class gq_evq_model;
    logic [255:0] records[$];
    int unsigned drops;

    function new();
      reset();
    endfunction

    function void reset();
      records.delete();
      drops = 0;
    endfunction

    // Return 1 when the record was stored
    function bit push(logic [255:0] rec);
      if (records.size() >= EVQ_DEPTH) begin
        drops++;
        return 1'b0;
      end
      records.push_back(rec);
      return 1'b1;
    endfunction

    function void pop();
      if (records.size() > 0) void'(records.pop_front());
    endfunction

    function logic [255:0] head();
      return (records.size() > 0) ? records[0] : '0;
    endfunction
  endclass

  // 1PPS input record, fields placed as the record table gives them
  function automatic logic [255:0] pps_record(bit valid, logic [EPOCH_W-1:0] epoch,
                                              logic [47:0] sec, logic [29:0] ns, logic [31:0] frac);
    logic [255:0] rec;
    rec = '0;
    rec[255:252] = 4'd7;
    rec[249] = valid;
    rec[248:245] = epoch;
    rec[132:85] = sec;
    rec[84:55] = ns;
    rec[54:23] = frac;
    return rec;
  endfunction

endpackage
