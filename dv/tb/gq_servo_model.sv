// Servo float64 model and slave clock plant

package gq_servo_model_pkg;
  import gq_pkg::*;

  typedef logic signed [127:0] wide_t;

  localparam real TWO_16 = 65536.0;
  localparam real TWO_32 = 4294967296.0;
  localparam real TWO_64 = 18446744073709551616.0;
  localparam longint NS_PER_S = 64'sd1_000_000_000;
  localparam longint Q16_PER_S = NS_PER_S * 65536;
  localparam real NOMINAL_REAL = real'(NOMINAL_INCR);
  localparam real CYCLE_NS = NOMINAL_REAL / 1099511627776.0;
  localparam real MATH_PI = 3.14159265358979323846;

  // Servo command latency to the local epoch seen by the servo
  localparam int unsigned EPOCH_LATENCY = TOD_CMD_MAX - 1 + TBUS_CHIP_FLOPS + D_TOD;

  // Integer arithmetic of the specification

  function automatic wide_t sat_s(wide_t x, int w);
    wide_t hi;
    wide_t lo;
    hi = (wide_t'(1) <<< (w - 1)) - 1;
    lo = -(wide_t'(1) <<< (w - 1));
    if (x > hi) return hi;
    if (x < lo) return lo;
    return x;
  endfunction

  function automatic wide_t sat_u(wide_t x);
    wide_t hi;
    hi = (wide_t'(1) <<< 63) - 1;
    if (x > hi) return hi;
    if (x < 0) return 0;
    return x;
  endfunction

  function automatic wide_t rnd(wide_t x, int s);
    if (s == 0) return x;
    return (x + (wide_t'(1) <<< (s - 1))) >>> s;
  endfunction

  function automatic int msb_w(wide_t x);
    int e;
    e = 0;
    for (int i = 0; i < 128; i++) if (x[i]) e = i;
    return e;
  endfunction

  function automatic wide_t clamp_w(wide_t x, wide_t lo, wide_t hi);
    if (x > hi) return hi;
    if (x < lo) return lo;
    return x;
  endfunction

  function automatic wide_t sec48(logic [47:0] a, logic [47:0] b);
    logic [47:0] d;
    d = a - b;
    return wide_t'($signed(d));
  endfunction

  function automatic wide_t floor_div(wide_t a, wide_t b);
    wide_t q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  // Real arithmetic with the clamps of the integer formats

  function automatic real pow2(int e);
    real r;
    r = 1.0;
    if (e >= 0) repeat (e) r = r * 2.0;
    else repeat (-e) r = r / 2.0;
    return r;
  endfunction

  function automatic real clamp_r(real x, real lo, real hi);
    if (x > hi) return hi;
    if (x < lo) return lo;
    return x;
  endfunction

  // Clamp x to the signed w-bit range of a quantity in units of 2^-q
  function automatic real sat_r(real x, int w, int q);
    return clamp_r(x, -pow2(w - 1 - q), (pow2(w - 1) - 1.0) * pow2(-q));
  endfunction

  function automatic real satu_r(real x, int q);
    return clamp_r(x, 0.0, (pow2(63) - 1.0) * pow2(-q));
  endfunction

  function automatic real abs_r(real x);
    return x < 0.0 ? -x : x;
  endfunction

  // Index of the highest set bit of floor(x), 0 below 2
  function automatic int msb_r(real x);
    int e;
    e = 0;
    while (x >= 2.0) begin
      x = x / 2.0;
      e++;
    end
    return e;
  endfunction

  // Covariance scale of a prediction
  function automatic int scale_of(int tau_msb, int w_msb);
    return (tau_msb + w_msb > 99) ? tau_msb + w_msb - 99 : 0;
  endfunction

  // Parameters of one update
  typedef struct {
    longint r;
    longint q_phase;
    longint q_freq;
    longint gate;
    longint step_threshold;
    int     delay_shift;
    int     reject_limit;
    longint p0_phase;
    longint p0_freq;
    int     slew_limit_shift;
    longint delay_asym;
  } gq_servo_param_t;

  function automatic gq_servo_param_t param_from_cfg(gq_cfg_t cfg);
    gq_servo_param_t p;
    logic [31:0] word[SERVO_PARAMS];
    for (int i = 0; i < SERVO_PARAMS; i++) word[i] = cfg.servo_param[32*i+:32];
    p.r = longint'(word[0]);
    p.q_phase = longint'(word[1]);
    p.q_freq = longint'(word[2]);
    p.gate = longint'(word[3][15:0]);
    p.step_threshold = longint'(word[4][29:0]);
    p.delay_shift = int'(word[5][4:0]);
    p.reject_limit = int'(word[5][15:8]);
    p.p0_phase = longint'(word[6]);
    p.p0_freq = longint'(word[7][30:0]);
    p.slew_limit_shift = (cfg.slew_shift > 24) ? 24 : int'(cfg.slew_shift);
    p.delay_asym = longint'(cfg.delay_asym);
    return p;
  endfunction

  // Control formulas, applied to integer states
  function automatic logic [47:0] incr_of(longint y);
    wide_t u;
    wide_t prod;
    u = sat_s(wide_t'(y), 54);
    prod = sat_s(rnd(wide_t'(NOMINAL_INCR) * u, 64), 64);
    return 48'(wide_t'(NOMINAL_INCR) - prod);
  endfunction

  function automatic longint slew_of(longint theta, int limit_shift);
    wide_t c;
    wide_t lim;
    lim = wide_t'(1) <<< (15 + limit_shift);
    c   = clamp_w(sat_s(rnd(-wide_t'(theta), 16), 64), -lim, lim);
    return longint'(c);
  endfunction

  function automatic gq_offset_t step_of(wide_t v);
    gq_offset_t o;
    wide_t n;
    wide_t s;
    n = v >>> 32;
    s = floor_div(n, NS_PER_S);
    o.sec = 48'(s);
    o.ns = 30'(n - s * NS_PER_S);
    o.frac = 32'(v - (n <<< 32));
    return o;
  endfunction

  // Signed value of an offset in ns
  function automatic real offset_ns(gq_offset_t o);
    return real'(longint'($signed(o.sec))) * 1.0e9 + real'(o.ns) + real'(o.frac) / TWO_32;
  endfunction

  typedef enum int {
    RES_NONE,
    RES_DELAY,
    RES_DISCARD,
    RES_FORCED_STEP,
    RES_REJECT,
    RES_ACCEPT
  } gq_servo_outcome_e;

  typedef struct {
    gq_servo_outcome_e outcome;
    bit                anchored;
    bit                step;
    gq_offset_t        step_offset;
    longint            slew;
    bit                hold;
    logic [47:0]       incr;
    real               theta_plus;
    real               nu;
    longint            z;
    longint            d_ms;
    bit                lockout;
  } gq_servo_result_t;

  function automatic gq_servo_result_t empty_result();
    gq_servo_result_t r;
    r.outcome = RES_DISCARD;
    r.anchored = 0;
    r.step = 0;
    r.step_offset = '0;
    r.slew = 0;
    r.hold = 0;
    r.incr = '0;
    r.theta_plus = 0.0;
    r.nu = 0.0;
    r.z = 0;
    r.d_ms = 0;
    r.lockout = 0;
    return r;
  endfunction

  // Measurement path and sequence of the servo, exact; the filter arithmetic is left to a subclass
  virtual class gq_servo_base;
    gq_servo_param_t prm;

    longint d;
    bit d_valid;
    longint dsm;
    longint sigma3;
    bit dsm_valid;
    longint sigma;
    logic [47:0] t2_sec;
    logic [29:0] t2_ns;
    logic [15:0] t2_f16;
    bit t2_valid;
    logic [47:0] t1_sec;
    logic [31:0] t1_ns;
    bit init;
    bit y_valid;
    int rej;
    logic [EPOCH_W-1:0] elast;
    bit expect_step;
    int unsigned count;

    pure virtual function void filter_reset();
    pure virtual function void filter_anchor(wide_t zz, ref gq_servo_result_t res);
    // Prediction and gate; returns 1 when the sample is rejected
    pure virtual function bit filter_gate(wide_t zz, wide_t tau_q, ref gq_servo_result_t res);
    pure virtual function void filter_update(ref gq_servo_result_t res);
    // Control step, a zero slew when hold is set
    pure virtual function void filter_control(bit hold, ref gq_servo_result_t res);

    // First active cycle
    function void reset(logic [EPOCH_W-1:0] epoch);
      d = 0;
      d_valid = 0;
      dsm = 0;
      sigma3 = 0;
      dsm_valid = 0;
      sigma = 0;
      t2_sec = '0;
      t2_ns = '0;
      t2_f16 = '0;
      t2_valid = 0;
      t1_sec = '0;
      t1_ns = '0;
      init = 0;
      y_valid = 0;
      rej = 0;
      elast = epoch;
      expect_step = 0;
      count = 0;
      filter_reset();
    endfunction

    // Step that never reached the local epoch
    function void step_timeout();
      init = 0;
      expect_step = 0;
    endfunction

    function logic [31:0] flags();
      logic [31:0] f;
      f = '0;
      f[0] = init;
      f[1] = d_valid;
      f[2] = dsm_valid;
      f[3] = t2_valid;
      f[4] = expect_step;
      f[5] = y_valid;
      f[11:8] = elast;
      f[23:16] = 8'(rej);
      return f;
    endfunction

    // Rules at the start of every measurement
    function bit start(gq_meas_t m, logic [EPOCH_W-1:0] local_epoch);
      if (local_epoch != elast) begin
        dsm_valid = 0;
        t2_valid  = 0;
        if (!expect_step) init = 0;
        expect_step = 0;
        elast = local_epoch;
      end
      return m.epoch == local_epoch;
    endfunction

    function gq_servo_result_t take(gq_meas_t m, logic [EPOCH_W-1:0] local_epoch);
      gq_servo_result_t res;
      res = empty_result();
      if (!start(m, local_epoch)) return res;
      if (m.kind == MEAS_DELAY) begin
        process_delay(m);
        res.outcome = RES_DELAY;
        return res;
      end
      return process_sync(m);
    endfunction

    function void process_delay(gq_meas_t m);
      wide_t ds;
      wide_t x;
      ds = sec48(m.remote_ts.sec, m.local_ts.sec);
      if (ds >= 2 || ds <= -2) begin
        dsm_valid = 0;
        return;
      end
      x = (ds * NS_PER_S + wide_t'(m.remote_ts.ns) - wide_t'(m.local_ts.ns)) * 65536;
      x = x - wide_t'(m.local_ts.frac[31:16]) - wide_t'($signed(m.corr));
      dsm = longint'(sat_s(x, 64));
      sigma3 = sigma;
      dsm_valid = 1;
    endfunction

    function gq_servo_result_t process_sync(gq_meas_t m);
      gq_servo_result_t res;
      wide_t ds;
      wide_t x;
      wide_t d_ms;
      wide_t dc;
      wide_t h;
      wide_t dn;
      wide_t z;
      wide_t zz;
      wide_t dsi;
      wide_t tau_q;
      logic [47:0] c_sec;
      logic [31:0] c_ns;
      logic [15:0] c_f16;
      logic [47:0] p_sec;
      logic [31:0] p_ns;
      logic [15:0] p_f16;

      res = empty_result();

      // Seconds check
      ds  = sec48(m.local_ts.sec, m.remote_ts.sec);
      if (ds >= 2 || ds <= -2) begin
        res.outcome = RES_FORCED_STEP;
        res.step = 1;
        res.step_offset.sec = 48'(-ds);
        res.step_offset.ns = '0;
        res.step_offset.frac = '0;
        init = 0;
        dsm_valid = 0;
        t2_valid = 0;
        expect_step = 1;
        return res;
      end

      // Master-to-slave difference
      x = (ds * NS_PER_S + wide_t'(m.local_ts.ns) - wide_t'(m.remote_ts.ns)) * 65536 +
          wide_t'(m.local_ts.frac[31:16]);
      d_ms = sat_s(sat_s(x - wide_t'($signed(m.corr)), 64) - wide_t'(prm.delay_asym), 64);
      res.d_ms = longint'(d_ms);

      // Path delay, kept at its first value until the frequency is known
      if (d_valid && !y_valid) begin
        dn = wide_t'(d);
      end else if (dsm_valid) begin
        dc = sat_s(wide_t'(dsm) - wide_t'(longint'(sigma - sigma3)), 64);
        h  = (d_ms + dc) >>> 1;
        if (d_valid) dn = sat_s(wide_t'(d) + sat_s((h - wide_t'(d)) >>> prm.delay_shift, 64), 64);
        else dn = h;
      end else if (d_valid) begin
        dn = wide_t'(d);
      end else begin
        return res;
      end

      // Offset
      z = sat_s(d_ms - dn, 64);
      zz = sat_s(z * 65536, 63);
      res.z = longint'(z);

      if (!init) begin
        // Anchor
        filter_anchor(zz, res);
        rej = 0;
        init = 1;
        res.anchored = 1;
      end else begin
        // Interval
        if (t2_valid) begin
          c_sec = m.local_ts.sec;
          c_ns  = 32'(m.local_ts.ns);
          c_f16 = m.local_ts.frac[31:16];
          p_sec = t2_sec;
          p_ns  = 32'(t2_ns);
          p_f16 = t2_f16;
        end else begin
          c_sec = m.remote_ts.sec;
          c_ns  = m.remote_ts.ns;
          c_f16 = '0;
          p_sec = t1_sec;
          p_ns  = t1_ns;
          p_f16 = '0;
        end
        dsi = sec48(c_sec, p_sec);
        if (dsi < 0) tau_q = 0;
        else if (dsi > 64) tau_q = wide_t'(1) <<< 52;
        else
          tau_q = clamp_w(
              (dsi * NS_PER_S + wide_t'(c_ns) - wide_t'(p_ns)) * 65536 +
                          wide_t'(c_f16) - wide_t'(p_f16),
              0,
              wide_t'(1) <<< 52
          );

        // Prediction, innovation and gate
        if (filter_gate(zz, tau_q, res)) begin
          t2_sec = m.local_ts.sec;
          t2_ns = m.local_ts.ns;
          t2_f16 = m.local_ts.frac[31:16];
          t2_valid = 1;
          t1_sec = m.remote_ts.sec;
          t1_ns = m.remote_ts.ns;
          if (rej < 255) rej++;
          if (prm.reject_limit != 0 && rej >= prm.reject_limit) begin
            init = 0;
            res.lockout = 1;
          end
          res.outcome = RES_REJECT;
          return res;
        end

        // Gain and update
        filter_update(res);
        rej = 0;
      end

      // Commit
      d = longint'(dn);
      d_valid = 1;
      t2_sec = m.local_ts.sec;
      t2_ns = m.local_ts.ns;
      t2_f16 = m.local_ts.frac[31:16];
      t2_valid = 1;
      t1_sec = m.remote_ts.sec;
      t1_ns = m.remote_ts.ns;
      count++;

      // Control, holding the phase until the path delay is measured at a known frequency
      res.outcome = RES_ACCEPT;
      res.hold = !y_valid;
      filter_control(res.hold, res);
      if (res.hold && !res.anchored) begin
        y_valid = 1;
        init = 0;
        d_valid = 0;
        dsm_valid = 0;
      end
      if (res.step) begin
        dsm_valid = 0;
        t2_valid = 0;
        expect_step = 1;
      end else begin
        sigma = sigma + res.slew;
      end
      return res;
    endfunction
  endclass

  // Float64 Kalman filter, states in ns, ns^2 and plain fractions
  class gq_servo_fmodel extends gq_servo_base;
    real theta;
    real y;
    real u;
    real p11;
    real p12;
    real p22;
    real rb_theta_plus;
    real rb_nu;

    // values carried from the gate to the update
    real p11m;
    real p12m;
    real p22m;
    real thm;
    real nu;
    real s;
    real theta_plus;
    int  j;

    virtual function void filter_reset();
      theta = 0.0;
      y = 0.0;
      u = 0.0;
      p11 = 0.0;
      p12 = 0.0;
      p22 = 0.0;
      rb_theta_plus = 0.0;
      rb_nu = 0.0;
    endfunction

    virtual function void filter_anchor(wide_t zz, ref gq_servo_result_t res);
      theta_plus = real'(longint'(zz)) / TWO_32;
      rb_nu = theta_plus;
      res.nu = rb_nu;
      p11 = real'(prm.p0_phase) / 256.0;
      p12 = 0.0;
      p22 = real'(prm.p0_freq) * pow2(-56);
    endfunction

    virtual function bit filter_gate(wide_t zz, wide_t tau_q, ref gq_servo_result_t res);
      real tau;
      real a;
      real b;
      real nu2;
      real g;
      real r_prime;
      real w;
      int  qj;
      tau = real'(longint'(tau_q)) / TWO_16;
      a = sat_r(tau * p22, 64, 56);
      p12m = sat_r(p12 + a, 64, 56);
      w = sat_r(p12 + p12m, 64, 56);

      // Count P11m and S in 2^(j-32) ns^2 while the prediction is large
      j = scale_of(msb_w(tau_q), msb_r(abs_r(w) * pow2(56)));
      qj = 32 - j;
      b = sat_r(tau * w, 64, qj);
      p11m =
          satu_r(sat_r(p11 + b, 64, qj) + sat_r(tau * real'(prm.q_phase) * pow2(-54), 64, qj), qj);
      p22m = satu_r(p22 + sat_r(tau * real'(prm.q_freq) * pow2(-114), 64, 88), 88);
      thm = sat_r(theta + sat_r(sat_r(y - u, 64, 64) * tau, 64, 32), 63, 32);

      nu = real'(longint'(zz)) / TWO_32 - thm;
      r_prime = real'(prm.r == 0 ? 1 : prm.r) / 256.0;
      s = sat_r(p11m + r_prime, 64, qj);
      nu2 = sat_r(nu * nu, 64, qj);
      g = sat_r(real'(prm.gate) / 16.0 * s, 64, qj);
      rb_nu = nu;
      res.nu = nu;

      // Keep the rejected prediction divided by 2^j
      if (nu2 > g) begin
        theta = thm;
        p11   = p11m * pow2(-j);
        p12   = p12m * pow2(-j);
        p22   = p22m * pow2(-j);
        return 1;
      end
      return 0;
    endfunction

    virtual function void filter_update(ref gq_servo_result_t res);
      real k1;
      real k2;
      k1 = p11m / s;
      k2 = p12m / s;
      theta_plus = sat_r(thm + sat_r(k1 * nu, 64, 32), 63, 32);
      y = sat_r(y + sat_r(k2 * nu, 64, 64), 57, 64);
      p11 = satu_r(satu_r(p11m - sat_r(k1 * p11m, 64, 32 - j), 32 - j), 32);
      p12 = sat_r(p12m - sat_r(k1 * p12m, 64, 56), 64, 56);
      p22 = satu_r(p22m - sat_r(k2 * p12m, 64, 88), 88);
    endfunction

    virtual function void filter_control(bit hold, ref gq_servo_result_t res);
      rb_theta_plus = theta_plus;
      res.theta_plus = theta_plus;
      u = sat_r(y, 54, 64);
      res.incr = 48'(wide_t'(NOMINAL_INCR) - wide_t'(longint'($floor(NOMINAL_REAL * u + 0.5))));
      if (hold) begin
        res.slew = 0;
        theta = theta_plus;
      end else if (abs_r(theta_plus) > real'(prm.step_threshold)) begin
        res.step = 1;
        res.step_offset = step_of(wide_t'(longint'($floor(-theta_plus * TWO_32 + 0.5))));
        theta = 0.0;
      end else begin
        res.slew = longint'(clamp_r(
            $floor(
                -theta_plus * TWO_16 + 0.5
            ),
            -pow2(
                15 + prm.slew_limit_shift
            ),
            pow2(
                15 + prm.slew_limit_shift)
        ));
        theta = theta_plus + real'(res.slew) / TWO_16;
      end
    endfunction
  endclass

  // The same filter in the integer arithmetic of the specification, bit for bit
  class gq_servo_xmodel extends gq_servo_base;
    wide_t theta;
    wide_t y;
    wide_t u;
    wide_t p11;
    wide_t p12;
    wide_t p22;
    wide_t rb_theta_plus;
    wide_t rb_nu;

    wide_t p11m;
    wide_t p12m;
    wide_t p22m;
    wide_t thm;
    wide_t nu;
    wide_t s;
    wide_t theta_plus;
    int j;

    virtual function void filter_reset();
      theta = 0;
      y = 0;
      u = 0;
      p11 = 0;
      p12 = 0;
      p22 = 0;
      rb_theta_plus = 0;
      rb_nu = 0;
    endfunction

    virtual function void filter_anchor(wide_t zz, ref gq_servo_result_t res);
      theta_plus = zz;
      rb_nu = zz;
      p11 = wide_t'(prm.p0_phase) <<< 24;
      p12 = 0;
      p22 = wide_t'(prm.p0_freq) <<< 32;
    endfunction

    virtual function bit filter_gate(wide_t zz, wide_t tau_q, ref gq_servo_result_t res);
      wide_t a;
      wide_t b;
      wide_t nu2;
      wide_t g;
      wide_t r_prime;
      wide_t w;
      wide_t w_abs;
      a = sat_s(rnd(tau_q * p22, 48), 64);
      p12m = sat_s(p12 + a, 64);
      w = sat_s(p12 + p12m, 64);
      w_abs = sat_s(w < 0 ? -w : w, 64);
      j = scale_of(msb_w(tau_q), msb_w(w_abs));
      b = sat_s(rnd(tau_q * w, 40 + j), 64);
      p11m =
          sat_u(sat_s(rnd(p11, j) + b, 64) + sat_s(rnd(tau_q * wide_t'(prm.q_phase), 38 + j), 64));
      p22m = sat_u(p22 + sat_s(rnd(tau_q * wide_t'(prm.q_freq), 42), 64));
      thm = sat_s(theta + sat_s(rnd(sat_s(y - u, 64) * tau_q, 48), 64), 63);

      nu = zz - thm;
      r_prime = wide_t'(prm.r == 0 ? 1 : prm.r) <<< 24;
      s = sat_s(p11m + rnd(r_prime, j), 64);
      nu2 = sat_s(rnd(nu * nu, 32 + j), 64);
      g = sat_s(rnd(wide_t'(prm.gate) * s, 4), 64);
      rb_nu = nu;
      if (nu2 > g) begin
        theta = thm;
        p11   = p11m;
        p12   = rnd(p12m, j);
        p22   = rnd(p22m, j);
        return 1;
      end
      return 0;
    endfunction

    virtual function void filter_update(ref gq_servo_result_t res);
      int e;
      wide_t rho;
      wide_t k1;
      wide_t k2;
      e = msb_w(s);
      rho = (wide_t'(1) <<< 124) / (s <<< (62 - e));
      k1 = sat_s(rnd(p11m * rho, e), 64);
      k2 = sat_s(rnd(p12m * rho, 62), 64);
      theta_plus = sat_s(thm + sat_s(rnd(k1 * nu, 62), 64), 63);
      y = sat_s(y + sat_s(rnd(k2 * nu, e + j - 8), 64), 57);
      p11 = sat_u(sat_u(p11m - sat_s(rnd(k1 * p11m, 62), 64)) <<< j);
      p12 = sat_s(p12m - sat_s(rnd(k1 * p12m, 62), 64), 64);
      p22 = sat_u(p22m - sat_s(rnd(k2 * p12m, e + j - 8), 64));
    endfunction

    virtual function void filter_control(bit hold, ref gq_servo_result_t res);
      wide_t thr;
      rb_theta_plus = theta_plus;
      res.theta_plus = real'(longint'(theta_plus)) / TWO_32;
      u = sat_s(y, 54);
      res.incr = incr_of(longint'(y));
      thr = wide_t'(prm.step_threshold) <<< 32;
      if (hold) begin
        res.slew = 0;
        theta = theta_plus;
      end else if (theta_plus > thr || theta_plus < -thr) begin
        res.step = 1;
        res.step_offset = step_of(-theta_plus);
        theta = 0;
      end else begin
        res.slew = slew_of(longint'(theta_plus), prm.slew_limit_shift);
        theta = theta_plus + (wide_t'(res.slew) <<< 16);
      end
    endfunction

    // Take the unit's state after an accepted sample, so that every update is checked alone
    function void follow(longint rb_theta, longint rb_y, longint rb_d, longint rb_p11,
                         longint rb_p12, longint rb_p22, bit stepped, longint slew,
                         longint unit_sigma);
      rb_theta_plus = wide_t'(rb_theta);
      theta = stepped ? 0 : wide_t'(rb_theta) + (wide_t'(slew) <<< 16);
      y = wide_t'(rb_y);
      u = sat_s(y, 54);
      d = rb_d;
      p11 = wide_t'(rb_p11);
      p12 = wide_t'(rb_p12);
      p22 = wide_t'(rb_p22);
      sigma = unit_sigma;
    endfunction
  endclass

  // Slave clock: local time against master time, both driven by the servo's commands
  class gq_servo_plant;
    longint base_sec;

    // anchor of the integration, master time in 2^-16 ns since base_sec
    longint t_anchor;
    longint phi_sec;
    real phi_ns;

    // oscillator: y(T) = y0 + ramp * T, T in ns since base_sec
    real y0;
    real ramp;

    longint word;
    logic [EPOCH_W-1:0] epoch;

    // running slew, linear in master time
    longint slew_from;
    longint slew_to;
    real slew_rate;
    int slew_shift;

    function new(longint base_sec);
      this.base_sec = base_sec;
      t_anchor = 0;
      phi_sec = 0;
      phi_ns = 0.0;
      y0 = 0.0;
      ramp = 0.0;
      word = longint'(NOMINAL_INCR);
      epoch = '0;
      slew_from = 0;
      slew_to = 0;
      slew_rate = 0.0;
      slew_shift = 13;
    endfunction

    function real y_at(longint t);
      return y0 + ramp * real'(t) / TWO_16;
    endfunction

    // Phase (ns, without whole seconds) at master time t >= t_anchor
    function real phase_at(longint t);
      real dt;
      real ta;
      real w;
      real integral;
      real p;
      longint lo;
      longint hi;
      dt = real'(t - t_anchor) / TWO_16;
      ta = real'(t_anchor) / TWO_16;
      w = real'(word) / NOMINAL_REAL;
      integral = y0 * dt + ramp * dt * (ta + dt / 2.0);
      p = phi_ns + (real'(word - longint'(NOMINAL_INCR)) / NOMINAL_REAL) * dt + w * integral;
      lo = (t_anchor > slew_from) ? t_anchor : slew_from;
      hi = (t < slew_to) ? t : slew_to;
      if (hi > lo) p = p + slew_rate * real'(hi - lo);
      return p;
    endfunction

    function void advance(longint t);
      if (t < t_anchor) begin
        $display("ERROR plant time runs backward: %0d < %0d", t, t_anchor);
        return;
      end
      phi_ns   = phase_at(t);
      t_anchor = t;
      normalize();
    endfunction

    function void normalize();
      while (phi_ns >= 1.0e9) begin
        phi_ns -= 1.0e9;
        phi_sec++;
      end
      while (phi_ns <= -1.0e9) begin
        phi_ns += 1.0e9;
        phi_sec--;
      end
    endfunction

    // Local minus master time in ns
    function real phase_ns(longint t);
      return real'(phi_sec) * 1.0e9 + phase_at(t);
    endfunction

    // Local timestamp of master time t
    function gq_ts_t local_ts(longint t);
      gq_ts_t ts;
      wide_t  total;
      wide_t  unit_s;
      wide_t  s;
      wide_t  rem;
      unit_s = wide_t'(NS_PER_S) <<< 32;
      total = (wide_t'(t) <<< 16) + wide_t'(longint'($floor(phase_at(t) * TWO_32 + 0.5))) +
          wide_t'(phi_sec) * unit_s;
      s = floor_div(total, unit_s);
      rem = total - s * unit_s;
      ts.sec = 48'(wide_t'(base_sec) + s);
      ts.ns = 30'(rem >>> 32);
      ts.frac = 32'(rem);
      return ts;
    endfunction

    // Master timestamp of master time t, with the fraction in 2^-16 ns
    function void master_ts(longint t, output gq_ptp_ts_t ts, output longint frac16);
      longint s;
      longint rem;
      s = t / Q16_PER_S;
      rem = t - s * Q16_PER_S;
      ts.sec = 48'(base_sec + s);
      ts.ns = 32'(rem >>> 16);
      frac16 = rem & 64'hFFFF;
    endfunction

    function void apply_incr(longint t, logic [47:0] value);
      advance(t);
      word = longint'(value);
    endfunction

    function void apply_slew(longint t, longint offset);
      real span;
      advance(t);
      span = real'(longint'(1) << slew_shift) * CYCLE_NS * TWO_16;
      slew_from = t;
      slew_to = t + longint'(span);
      slew_rate = (real'(offset) / TWO_16) / real'(slew_to - slew_from);
    endfunction

    function void apply_step(longint t, gq_offset_t offset);
      advance(t);
      phi_sec += longint'($signed(offset.sec));
      phi_ns += real'(offset.ns) + real'(offset.frac) / TWO_32;
      normalize();
      epoch = epoch + 1'b1;
    endfunction

    // Software set-time on the master counter: a new epoch and a given phase
    function void apply_set_time(longint t, real phase);
      advance(t);
      phi_sec = 0;
      phi_ns  = phase;
      normalize();
      slew_to = t;
      epoch   = epoch + 1'b1;
    endfunction

    // Master time jumps by j ns
    function void master_jump(longint t, real j);
      advance(t);
      phi_ns -= j;
      normalize();
    endfunction
  endclass

  // Standard normal sample
  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * MATH_PI * u2);
  endfunction

endpackage
