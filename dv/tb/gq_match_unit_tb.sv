// Match store unit testbench

`timescale 1ns / 1ps

interface gq_match_unit_vif (
    input logic clk
);
  import gq_pkg::*;

  logic                  rst_n;
  gq_cfg_t               cfg;
  logic                  rx_valid;
  gq_mreq_t              rx_req;
  logic                  tx_valid;
  gq_mreq_t              tx_req;
  logic                  fup_valid;
  gq_mreq_t              fup_req;
  logic                  job_valid;
  gq_job_t               job;
  logic                  meas_valid;
  gq_meas_t              meas;
  logic                  evt_valid;
  gq_event_t             evt_rec;
  logic      [CNT_N-1:0] evt_count;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output rst_n, cfg, rx_valid, rx_req, tx_valid, tx_req, fup_valid, fup_req;
    input job_valid, job, meas_valid, meas, evt_valid, evt_rec, evt_count;
  endclocking
endinterface

package gq_match_unit_pkg;
  import gq_pkg::*;
  import gq_tb_pkg::*;

  localparam int unsigned SRC_RX = 0;
  localparam int unsigned SRC_TX = 1;
  localparam int unsigned SRC_FUP = 2;
  localparam int unsigned SRC_AGE = 3;
  localparam int unsigned REQ_SOURCES = 3;

  // Issue cycle i shows its outcome in cycle i + 7
  localparam int unsigned OUTCOME_LAT = 7;

  // An age-out outcome of an entry written by issue i on an idle store comes
  // from an age-out issue in i + (AGE_LIMIT - 1) x AGE_TICK + AGE_FIRST to
  // i + AGE_LIMIT x AGE_TICK + AGE_LAST
  localparam int unsigned AGE_FIRST = 8;
  localparam int unsigned AGE_LAST = 7;

  // Waiting requests delay an age-out or flush by up to this many cycles, plus
  // AGE_TURN for every age-out request issued ahead of it
  localparam int unsigned AGE_WAIT = 3;
  localparam int unsigned AGE_TURN = 4;

  // The first flush after a role change in cycle r issues in r + 2, and a
  // flush issues at least 6 cycles after the allocation of its entry
  localparam int unsigned FLUSH_AFTER_ROLE = 2;
  localparam int unsigned FLUSH_AFTER_ALLOC = 6;

  // An age-out request does nothing when one of the requests of the six issue
  // slots before it freed or renewed its entry, or the role or the age
  // configuration changed since then
  localparam int unsigned STALE_REQUESTS = 6;

  // An entry that no role change made flushable (one written under a role
  // that does not own it, or within a few cycles of the change) has no stated
  // upper bound. The testbench allows this many cycles after its allocation
  // issues, which only catches starvation.
  localparam int unsigned LATE_FLUSH = 32;

  // Explanations of the issue order kept at once
  localparam int unsigned MAX_PATHS = 32;

  localparam logic [63:0] CORR_MAX = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam logic [63:0] CORR_MIN = 64'h8000_0000_0000_0000;

  typedef struct packed {
    logic             job_valid;
    gq_job_t          job;
    logic             meas_valid;
    gq_meas_t         meas;
    logic             evt_valid;
    gq_event_t        rec;
    logic [CNT_N-1:0] count;
  } gq_outcome_t;

  // Draw through a variable
  function automatic logic [31:0] rnd32();
    logic [31:0] v;
    v = $urandom;
    return v;
  endfunction

  function automatic logic [63:0] rnd64();
    logic [31:0] hi;
    logic [31:0] lo;
    hi = rnd32();
    lo = rnd32();
    return {hi, lo};
  endfunction

  function automatic int unsigned rnd_below(int unsigned n);
    logic [31:0] v;
    v = rnd32();
    return (n == 0) ? 0 : (v % n);
  endfunction

  function automatic int unsigned pick_weighted(int unsigned w[$]);
    int unsigned total = 0;
    int unsigned r;
    foreach (w[i]) total += w[i];
    r = rnd_below(total);
    foreach (w[i]) begin
      if (r < w[i]) return i;
      r -= w[i];
    end
    return 0;
  endfunction

  // Zero the payload of every output whose valid is low
  function automatic gq_outcome_t clean(gq_outcome_t o);
    if (!o.job_valid) o.job = '0;
    if (!o.meas_valid) o.meas = '0;
    if (!o.evt_valid) o.rec = '0;
    return o;
  endfunction

  function automatic bit is_silent(gq_outcome_t o);
    return !o.job_valid && !o.meas_valid && !o.evt_valid && (o.count == '0);
  endfunction

  function automatic string key_text(gq_key_t k);
    return $sformatf("c%0d/d%02x/p%020x/s%04x", k.mcls, k.domain, k.port_id, k.seq_id);
  endfunction

  function automatic string ts_text(gq_ts_t t);
    return $sformatf("%012x:%08x:%08x", t.sec, t.ns, t.frac);
  endfunction

  function automatic string req_text(gq_mreq_t r);
    string op;
    case (r.op)
      OP_TS_INSERT: op = r.ts_valid ? "insert" : "insert-novalid";
      OP_TEMPLATE: op = "template";
      OP_LOOKUP: op = "lookup";
      default: op = "op?";
    endcase
    return $sformatf(
        "%s %s ep%0d ts %s corr %016x body %012x:%08x slot %0d",
        op,
        key_text(
            r.key
        ),
        r.epoch,
        ts_text(
            r.ts
        ),
        r.corr,
        r.body_ts.sec,
        r.body_ts.ns,
        r.slot
    );
  endfunction

  function automatic string outcome_text(gq_outcome_t o);
    string s = "";
    gq_event_e kind;
    gq_counter_e cnt;
    if (o.job_valid)
      s = {
        s,
        $sformatf(
            " job{drop %0d slot %0d cls %0d ep %0d ts %s}",
            o.job.drop,
            o.job.slot,
            o.job.mcls,
            o.job.epoch,
            ts_text(
                o.job.ts
            )
        )
      };
    if (o.meas_valid)
      s = {
        s,
        $sformatf(
            " meas{kind %0d ep %0d local %s remote %012x:%08x corr %016x}",
            o.meas.kind,
            o.meas.epoch,
            ts_text(
                o.meas.local_ts
            ),
            o.meas.remote_ts.sec,
            o.meas.remote_ts.ns,
            o.meas.corr
        )
      };
    if (o.evt_valid) begin
      kind = o.rec.kind;
      s = {
        s,
        $sformatf(
            " evt{%s cls %0d tsv %0d ep %0d slot %0d msg %0d dom %02x seq %04x port %020x ts %s res %0h}",
            kind.name(),
            o.rec.mcls,
            o.rec.ts_valid,
            o.rec.epoch,
            o.rec.slot,
            o.rec.msg_type,
            o.rec.domain,
            o.rec.seq_id,
            o.rec.port_id,
            ts_text(
                o.rec.ts
            ),
            o.rec.reserved
        )
      };
    end
    for (int c = 0; c < CNT_N; c++) begin
      if (o.count[c]) begin
        cnt = gq_counter_e'(c);
        s   = {s, " ", cnt.name()};
      end
    end
    if (s == "") s = " nothing";
    return s;
  endfunction

  function automatic logic [63:0] sat_add(logic [63:0] a, logic [63:0] b);
    logic [64:0] sum;
    sum = {a[63], a} + {b[63], b};
    if (sum[64] != sum[63]) return sum[64] ? CORR_MIN : CORR_MAX;
    return sum[63:0];
  endfunction

  function automatic bit role_owns(gq_role_e role, gq_mclass_e cls);
    case (role)
      ROLE_MASTER: return (cls == CLS_SYNC_TX) || (cls == CLS_DREQ_RX);
      ROLE_SLAVE: return (cls == CLS_SYNC_RX) || (cls == CLS_DREQ_TX);
      default: return 1'b0;
    endcase
  endfunction

  function automatic gq_key_t event_key(gq_event_t e);
    gq_key_t k;
    k.mcls = e.mcls;
    k.domain = e.domain;
    k.port_id = e.port_id;
    k.seq_id = e.seq_id;
    return k;
  endfunction

  // Counter of each outcome by class
  function automatic int unsigned cnt_timeout(gq_mclass_e c);
    return (c == CLS_SYNC_TX) ? CNT_SYNC_TIMEOUT : CNT_TIMEOUT_OTHER;
  endfunction

  function automatic int unsigned cnt_duplicate(gq_mclass_e c);
    return (c == CLS_SYNC_TX) ? CNT_SYNC_DUPLICATE : CNT_DUPLICATE_OTHER;
  endfunction

  function automatic int unsigned cnt_full(gq_mclass_e c);
    return (c == CLS_SYNC_TX) ? CNT_SYNC_STORE_FULL : CNT_STORE_FULL_OTHER;
  endfunction

  // Hand-built outcomes for directed expectations
  function automatic gq_outcome_t x_none();
    gq_outcome_t o = '0;
    return o;
  endfunction

  function automatic gq_outcome_t x_count(int unsigned cnt);
    gq_outcome_t o = '0;
    o.count[cnt] = 1'b1;
    return o;
  endfunction

  function automatic gq_outcome_t x_fill(logic [3:0] slot, gq_mclass_e cls,
                                         logic [EPOCH_W-1:0] epoch, gq_ts_t ts, int unsigned cnt);
    gq_outcome_t o = x_count(cnt);
    o.job_valid = 1'b1;
    o.job.drop = 1'b0;
    o.job.slot = slot;
    o.job.mcls = cls;
    o.job.epoch = epoch;
    o.job.ts = ts;
    return o;
  endfunction

  function automatic gq_outcome_t x_ts_event(gq_event_e kind, gq_key_t key, bit ts_valid,
                                             logic [EPOCH_W-1:0] epoch, gq_ts_t ts,
                                             int unsigned cnt);
    gq_outcome_t o = x_count(cnt);
    o.evt_valid = 1'b1;
    o.rec.kind = kind;
    o.rec.mcls = key.mcls;
    o.rec.domain = key.domain;
    o.rec.port_id = key.port_id;
    o.rec.seq_id = key.seq_id;
    o.rec.ts_valid = ts_valid;
    o.rec.epoch = ts_valid ? epoch : '0;
    o.rec.ts = ts_valid ? ts : '0;
    return o;
  endfunction

  function automatic gq_outcome_t x_slot_event(gq_event_e kind, gq_key_t key, logic [3:0] slot,
                                               int unsigned cnt);
    gq_outcome_t o = x_count(cnt);
    o.evt_valid = 1'b1;
    o.rec.kind = kind;
    o.rec.mcls = key.mcls;
    o.rec.domain = key.domain;
    o.rec.port_id = key.port_id;
    o.rec.seq_id = key.seq_id;
    o.rec.slot = slot;
    o.job_valid = 1'b1;
    o.job.drop = 1'b1;
    o.job.slot = slot;
    o.job.mcls = key.mcls;
    return o;
  endfunction

  function automatic gq_outcome_t x_meas(gq_meas_e kind, logic [EPOCH_W-1:0] epoch,
                                         gq_ts_t local_ts, gq_ptp_ts_t remote_ts, logic [63:0] corr,
                                         int unsigned cnt);
    gq_outcome_t o = x_count(cnt);
    o.meas_valid = 1'b1;
    o.meas.kind = kind;
    o.meas.epoch = epoch;
    o.meas.local_ts = local_ts;
    o.meas.remote_ts = remote_ts;
    o.meas.corr = corr;
    return o;
  endfunction

  // One request as presented by a source
  class gq_match_req;
    int unsigned src;
    longint      cycle;
    gq_mreq_t    req;
  endclass

  // One store entry of the reference model
  class gq_match_entry;
    gq_key_t                   key;
    bit                        is_tpl;
    logic        [EPOCH_W-1:0] epoch;
    gq_ts_t                    ts;
    logic        [       63:0] corr;
    logic        [        3:0] slot;
    longint                    alloc;
    longint                    written;
    longint                    flush_due;
    longint                    flush_from;
    int unsigned               flush_ahead;
    longint                    age_from;
    int unsigned               age_ahead;
    bit                        late_reported;
  endclass

  // Sequential reference model of the outcome table
  class gq_match_model;
    gq_match_entry entries[string];
    longint unsigned count[CNT_N];
    logic [63:0] digest;

    function new();
      digest = '0;
    endfunction

    function void clear();
      entries.delete();
      digest = '0;
    endfunction

    // Fold the contents of one entry into 64 bits
    static function logic [63:0] entry_hash(gq_match_entry e);
      logic [319:0] bits;
      logic [ 63:0] h = '0;
      bits = {e.key, e.is_tpl, e.epoch, e.ts, e.corr, e.slot, 94'h0};
      for (int i = 0; i < 5; i++) h = {h[50:0], h[63:51]} ^ bits[64*i+:64];
      return h;
    endfunction

    // Execute one request on the model state, or only predict it
    function gq_outcome_t execute(gq_mreq_t r, longint issue, bit commit);
      gq_outcome_t o = '0;
      string name = key_text(r.key);
      bit found = entries.exists(name);
      gq_match_entry e;
      if (found) e = entries[name];
      case (r.op)
        OP_TS_INSERT: begin
          if (!r.ts_valid) begin
            o = x_ts_event(EV_TIMEOUT, r.key, 1'b0, '0, '0, cnt_timeout(r.key.mcls));
          end else if (found && e.is_tpl) begin
            o = x_fill(e.slot, r.key.mcls, r.epoch, r.ts, fill_counter(r.key.mcls));
            if (commit) begin
              digest ^= entry_hash(e);
              entries.delete(name);
            end
          end else if (found) begin
            o = x_ts_event(EV_DUPLICATE, r.key, 1'b1, e.epoch, e.ts, cnt_duplicate(r.key.mcls));
            if (commit) begin
              digest ^= entry_hash(e);
              e.epoch = r.epoch;
              e.ts = r.ts;
              e.corr = r.corr;
              e.written = issue;
              digest ^= entry_hash(e);
            end
          end else if (entries.num() >= STORE_ENTRIES) begin
            o = x_ts_event(EV_STORE_FULL, r.key, 1'b1, r.epoch, r.ts, cnt_full(r.key.mcls));
          end else if (commit) begin
            e = new();
            e.key = r.key;
            e.is_tpl = 1'b0;
            e.epoch = r.epoch;
            e.ts = r.ts;
            e.corr = r.corr;
            e.alloc = issue;
            e.written = issue;
            e.flush_due = -1;
            e.flush_from = -1;
            e.age_from = longint'(1) << 60;
            entries[name] = e;
            digest ^= entry_hash(e);
          end
        end
        OP_TEMPLATE: begin
          if (found && !e.is_tpl) begin
            o = x_fill(r.slot, r.key.mcls, e.epoch, e.ts, fill_counter(r.key.mcls));
            if (commit) begin
              digest ^= entry_hash(e);
              entries.delete(name);
            end
          end else if (found) begin
            o = x_slot_event(EV_TEMPLATE_DUP, r.key, e.slot, CNT_TEMPLATE_DUP);
            if (commit) begin
              digest ^= entry_hash(e);
              e.slot = r.slot;
              e.written = issue;
              digest ^= entry_hash(e);
            end
          end else if (entries.num() >= STORE_ENTRIES) begin
            o = x_slot_event(EV_TEMPLATE_DROP, r.key, r.slot, CNT_TEMPLATE_DROP);
          end else if (commit) begin
            e = new();
            e.key = r.key;
            e.is_tpl = 1'b1;
            e.slot = r.slot;
            e.alloc = issue;
            e.written = issue;
            e.flush_due = -1;
            e.flush_from = -1;
            e.age_from = longint'(1) << 60;
            entries[name] = e;
            digest ^= entry_hash(e);
          end
        end
        default: begin
          if (found && !e.is_tpl) begin
            o = x_meas(
                (r.key.mcls == CLS_SYNC_RX) ? MEAS_SYNC : MEAS_DELAY,
                e.epoch,
                e.ts,
                r.body_ts,
                sat_add(
                    e.corr, r.corr
                ),
                (r.key.mcls == CLS_SYNC_RX) ? CNT_MATCH_SYNC_RX : CNT_MATCH_DELAY_TX
            );
            if (commit) begin
              digest ^= entry_hash(e);
              entries.delete(name);
            end
          end else begin
            o = x_count(CNT_ORPHAN);
          end
        end
      endcase
      if (commit) for (int c = 0; c < CNT_N; c++) if (o.count[c]) count[c]++;
      return o;
    endfunction

    // Age out or flush one entry
    function gq_outcome_t age_out(string name, bit commit);
      gq_outcome_t   o;
      gq_match_entry e = entries[name];
      if (e.is_tpl) o = x_slot_event(EV_ORPHAN_TEMPLATE, e.key, e.slot, CNT_ORPHAN_TEMPLATE);
      else o = x_ts_event(EV_TIMEOUT, e.key, 1'b1, e.epoch, e.ts, cnt_timeout(e.key.mcls));
      if (commit) begin
        digest ^= entry_hash(e);
        entries.delete(name);
        for (int c = 0; c < CNT_N; c++) if (o.count[c]) count[c]++;
      end
      return o;
    endfunction

    static function int unsigned fill_counter(gq_mclass_e c);
      if (c == CLS_SYNC_TX) return CNT_SYNC_FOLLOW_UP;
      if (c == CLS_DREQ_RX) return CNT_DELAY_RESP_SENT;
      gq_report::error($sformatf("stimulus fault: a template met a timestamp of class %0d", c));
      return CNT_N - 1;
    endfunction
  endclass

  // Directed expectation of one output in a window of cycles
  class gq_match_expect;
    longint      lo;
    longint      hi;
    gq_outcome_t o;
    string       what;
    int unsigned hits;
    longint      hit_cycle;
  endclass

  // Deviation found on one issue path, reported once every path agrees on it
  class gq_match_note;
    string text;
  endclass

  // One explanation of the issue order seen so far
  class gq_match_hyp;
    gq_match_model   model;
    gq_match_req     pending          [REQ_SOURCES] [$];
    int unsigned     last;
    longint          recent_due_free;
    longint          recent_due_renew;
    string           renewed_name;
    longint          age_issues       [          $];
    longint          silent_issues    [          $];
    longint unsigned issued           [          4];
    longint unsigned silent_slots;
    longint unsigned flushes;
    longint unsigned ageouts;
    longint unsigned consumed         [REQ_SOURCES];
    int unsigned     penalty;
    gq_match_note    notes            [          $];

    function new();
      model = new();
      last = SRC_AGE;
      recent_due_free = -1000;
      recent_due_renew = -1000;
    endfunction

    function gq_match_hyp copy();
      gq_match_hyp h = new();
      foreach (model.entries[n]) begin
        gq_match_entry e = new model.entries[n];
        h.model.entries[n] = e;
      end
      h.model.count  = model.count;
      h.model.digest = model.digest;
      foreach (pending[s]) h.pending[s] = pending[s];
      h.last = last;
      h.recent_due_free = recent_due_free;
      h.recent_due_renew = recent_due_renew;
      h.renewed_name = renewed_name;
      h.age_issues = age_issues;
      h.silent_issues = silent_issues;
      h.issued = issued;
      h.silent_slots = silent_slots;
      h.flushes = flushes;
      h.ageouts = ageouts;
      h.consumed = consumed;
      h.penalty = penalty;
      h.notes = notes;
      return h;
    endfunction

    // Count an age-out request issued in cycle j ahead of every entry that
    // waits for its own since j or earlier
    function void count_age(longint j, bit seen);
      if (seen) begin
        age_issues.push_back(j);
        if (age_issues.size() > 256) void'(age_issues.pop_front());
      end else begin
        silent_issues.push_back(j);
        if (silent_issues.size() > 256) void'(silent_issues.pop_front());
      end
      foreach (model.entries[n]) begin
        gq_match_entry e = model.entries[n];
        if (j >= e.age_from) e.age_ahead++;
        if (e.flush_from >= 0 && j >= e.flush_from) e.flush_ahead++;
      end
    endfunction

    // Take the larger count of age-out requests ahead from an equal
    // explanation. Two explanations can differ only in the silent age-out
    // requests they assumed, and a silent request still delays the entries
    // behind it, so keeping the smaller count reports a flush late.
    function void absorb(gq_match_hyp other);
      foreach (model.entries[n]) begin
        gq_match_entry e = model.entries[n];
        if (!other.model.entries.exists(n)) continue;
        if (other.model.entries[n].age_ahead > e.age_ahead)
          e.age_ahead = other.model.entries[n].age_ahead;
        if (other.model.entries[n].flush_from == e.flush_from &&
            other.model.entries[n].flush_ahead > e.flush_ahead)
          e.flush_ahead = other.model.entries[n].flush_ahead;
      end

      // Keep the longer history of silent issues whole
      if (other.silent_issues.size() > silent_issues.size()) silent_issues = other.silent_issues;
    endfunction

    // Print every note of a traced issue cycle
    static bit show_notes = 1'b0;

    function void note(string text);
      gq_match_note n = new();
      if (show_notes) $display("TRACE note: %s", text);
      n.text = text;
      notes.push_back(n);
      penalty++;
    endfunction

    // Two explanations are the same only when their entries have the same
    // allocation and write cycles too, because the age and flush checks use them
    function string signature();
      longint times = 0;
      foreach (model.entries[n])
      times = times * 31 + model.entries[n].alloc * 7 + model.entries[n].written;
      return $sformatf(
          "%0d/%0d/%0d/%0d/%0h/%0h",
          consumed[0],
          consumed[1],
          consumed[2],
          last,
          model.digest,
          times
      );
    endfunction

    function void clear();
      model.clear();
      foreach (pending[s]) pending[s].delete();
      last = SRC_AGE;
    endfunction
  endclass

  // Issue order, outcome compare and invariants
  //
  // The model runs OUTCOME_LAT + 1 cycles behind the design. For issue cycle j
  // it knows every request presented up to cycle j - 1 and the outputs of
  // cycle j + 7. Sources are issued in the round-robin order of the
  // specification, so every comparison is cycle exact. Age-out requests have
  // only a window, so an output that only an age-out or flush can give is
  // taken as the age-out issue of that cycle, after checking that the entry
  // could be expired or flushed and that no waiting source was ahead of the
  // age-out logic. Each entry also has a deadline by which its age-out or
  // flush must have shown.
  //
  // An allocation and an issue slot that shows nothing look the same, and a
  // wrong order of two sources can look right for a while. The scoreboard
  // therefore keeps a few explanations of the issue order at once. The one
  // that follows the specification costs nothing, and so does an age-out
  // request that finds its entry freed or renewed by one of the six requests
  // before it, or overtaken by a change of the role or the age settings. Any other
  // slot without an outcome, a source out of round-robin order or a wrong
  // outcome costs one and leaves a note. Explanations that fall behind the
  // best by more than two are dropped, and a note becomes an error once every
  // remaining explanation carries it, so a single fault is reported once and
  // the checks after it still see a model in step with the design.
  class gq_match_scoreboard;
    gq_match_hyp     hyps              [             $];
    longint          quiet_lo;
    longint          quiet_hi;
    longint          role_cycle        [             $];
    gq_role_e        role_value        [             $];
    longint          cfg_cycle         [             $];
    bit              cfg_role          [             $];
    int unsigned     age_tick;
    int unsigned     age_limit;
    gq_match_expect  expects           [             $];
    longint          trace_from;
    longint          trace_to;
    longint unsigned forks;
    gq_outcome_t     out_log[longint];
    bit              keep_log;
    int              out_fd;

    // Statistics of the outputs
    longint unsigned obs_count         [         CNT_N];

    // Template slots held for the store by the testbench engine
    int              slot_state        [TEMPLATE_SLOTS];
    longint          slot_release      [TEMPLATE_SLOTS];

    // Outcome of every egress Sync from the outputs alone
    int unsigned     sync_hits[string];
    int unsigned     sync_invalid_sent;
    int unsigned     sync_invalid_seen;

    function new();
      gq_match_hyp h = new();
      string out_name;
      hyps.push_back(h);
      quiet_lo  = -1000;
      quiet_hi  = -1000;
      age_tick  = 600_000;
      age_limit = 100;
      foreach (slot_state[s]) slot_state[s] = 0;
      trace_from = 0;
      trace_to   = -1;
      void'($value$plusargs("TRACE_FROM=%d", trace_from));
      void'($value$plusargs("TRACE_TO=%d", trace_to));

      // Write every output cycle to a file for comparing two designs
      out_fd = 0;
      if ($value$plusargs("OUT_LOG=%s", out_name)) out_fd = $fopen(out_name, "w");
    endfunction

    function gq_match_hyp best();
      return hyps[0];
    endfunction

    function gq_role_e role_at(longint c);
      for (int i = role_cycle.size() - 1; i >= 0; i--) if (role_cycle[i] <= c) return role_value[i];
      return ROLE_DISABLED;
    endfunction

    function longint role_since(longint c);
      for (int i = role_cycle.size() - 1; i >= 0; i--) if (role_cycle[i] <= c) return role_cycle[i];
      return 0;
    endfunction

    // Record the role and every change of the role or the age settings
    function void set_cfg(longint c, gq_cfg_t cfg);
      bit changed = 1'b0;
      if (role_value.size() == 0 || role_value[$] != cfg.role) begin
        if (c >= trace_from && c <= trace_to)
          $display("TRACE role %s from cycle %0d", cfg.role.name(), c);
        role_cycle.push_back(c);
        role_value.push_back(cfg.role);
        changed = 1'b1;
      end
      if (age_tick != cfg.age_tick || age_limit != cfg.age_limit) changed = 1'b1;
      if (changed && c > 1) begin
        cfg_cycle.push_back(c);
        cfg_role.push_back(role_cycle[$] == c);
        if (cfg_cycle.size() > 64) begin
          void'(cfg_cycle.pop_front());
          void'(cfg_role.pop_front());
        end
      end
      age_tick  = cfg.age_tick;
      age_limit = cfg.age_limit;
    endfunction

    // A change of the role or the age settings between the choice and the
    // issue voids the age-out request of j, and a flush still in flight
    // during a role change may see the new role, which can own its entry
    function bit cfg_changed(longint j);
      foreach (cfg_cycle[i]) begin
        if (cfg_cycle[i] >= j - STALE_REQUESTS && cfg_cycle[i] <= j) return 1'b1;
        if (cfg_role[i] && cfg_cycle[i] > j && cfg_cycle[i] <= j + OUTCOME_LAT) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit age_enabled();
      return (age_tick != 0) && (age_limit != 0);
    endfunction

    // First issue cycle in which the entry can age out
    function longint age_first(gq_match_entry e);
      return e.written + longint'(age_limit - 1) * age_tick + AGE_FIRST;
    endfunction

    // Last issue cycle of its age-out on an idle store
    function longint age_last(gq_match_entry e);
      return e.written + longint'(age_limit) * age_tick + AGE_LAST;
    endfunction

    function bit age_eligible(gq_match_entry e, longint j);
      if (!age_enabled()) return 1'b0;
      return j >= age_first(e);
    endfunction

    // A flush issued in j acts on a role that held since j - 2 at least
    function bit flush_eligible(gq_match_entry e, longint j);
      if (j < e.alloc + FLUSH_AFTER_ALLOC) return 1'b0;
      if (role_since(j - 1) > j - FLUSH_AFTER_ROLE) return 1'b0;
      return !role_owns(role_at(j - 1), e.key.mcls);
    endfunction

    // The age-out logic could have chosen the entry for an issue up to j
    function bit choosable(gq_match_entry e, longint j);
      if (age_eligible(e, j)) return 1'b1;
      if (j < e.alloc + FLUSH_AFTER_ALLOC) return 1'b0;
      for (longint c = j - 2 * STALE_REQUESTS; c < j; c++)
      if (!role_owns(role_at(c), e.key.mcls)) return 1'b1;
      return 1'b0;
    endfunction

    // Age-out requests issued from cycle c on, seen or assumed
    function int unsigned ages_since(gq_match_hyp h, longint c);
      int unsigned n = 0;
      for (int i = h.age_issues.size() - 1; i >= 0 && h.age_issues[i] >= c; i--) n++;
      for (int i = h.silent_issues.size() - 1; i >= 0 && h.silent_issues[i] >= c; i--) n++;
      return n;
    endfunction

    function longint first_age_outcome(longint from);
      foreach (hyps[0].age_issues[i])
      if (hyps[0].age_issues[i] + OUTCOME_LAT >= from) return hyps[0].age_issues[i] + OUTCOME_LAT;
      return -1;
    endfunction

    // Outcome cycle of the visible age-out or flush k issued from cycle from on
    function longint nth_age_outcome(longint from, int unsigned k);
      foreach (hyps[0].age_issues[i])
      if (hyps[0].age_issues[i] + OUTCOME_LAT >= from) begin
        if (k == 0) return hyps[0].age_issues[i] + OUTCOME_LAT;
        k--;
      end
      return -1;
    endfunction

    function bit slot_free(int unsigned s, longint now);
      return (slot_state[s] == 0) || ((slot_state[s] == 2) && (now >= slot_release[s]));
    endfunction

    // Take a request presented in cycle c
    function void presented(int unsigned src, gq_mreq_t r, longint c);
      gq_match_req q = new();
      q.src   = src;
      q.cycle = c;
      q.req   = r;
      foreach (hyps[i]) hyps[i].pending[src].push_back(q);
      if (r.op == OP_TEMPLATE) begin
        gq_report::check(slot_free(r.slot, c), $sformatf(
                         "stimulus fault: template on slot %0d that is not free", r.slot));
        slot_state[r.slot] = 1;
      end
      if (r.op == OP_TS_INSERT && r.key.mcls == CLS_SYNC_TX) begin
        if (r.ts_valid) sync_hits[ts_text(r.ts)] = 0;
        else sync_invalid_sent++;
      end
    endfunction

    // Report the notes of the best explanation and keep only that one
    function void settle_all();
      gq_match_hyp h = hyps[0];
      foreach (h.notes[i]) gq_report::error(h.notes[i].text);
      h.notes.delete();
      hyps.delete();
      hyps.push_back(h);
    endfunction

    // Forget everything in flight at a reset cycle
    function void reset_cycle(longint c);
      string names[$];
      if (c > quiet_hi + 1) begin
        quiet_lo = c - OUTCOME_LAT;
        settle_all();
      end
      quiet_hi = c;
      hyps[0].clear();
      foreach (slot_state[s]) slot_state[s] = 0;
      foreach (sync_hits[n]) if (sync_hits[n] == 0) names.push_back(n);
      foreach (names[i]) sync_hits.delete(names[i]);
      sync_invalid_sent = sync_invalid_seen;
    endfunction

    function void expect_at(longint lo, longint hi, gq_outcome_t o, string what);
      gq_match_expect x = new();
      x.lo = lo;
      x.hi = hi;
      x.o = clean(o);
      x.what = what;
      x.hits = 0;
      expects.push_back(x);
    endfunction

    // Match the output of cycle c against directed expectations
    function void check_expects(longint c, gq_outcome_t obs);
      gq_match_expect keep[$];
      foreach (expects[i]) begin
        gq_match_expect x = expects[i];
        if (c >= x.lo && c <= x.hi && obs == x.o) begin
          x.hits++;
          x.hit_cycle = c;
        end
        if (c >= x.hi) begin
          gq_report::check(x.hits == 1, $sformatf(
                           "%s: expected%s exactly once in cycles %0d..%0d, seen %0d times",
                           x.what,
                           outcome_text(
                               x.o
                           ),
                           x.lo,
                           x.hi,
                           x.hits
                           ));
        end else begin
          keep.push_back(x);
        end
      end
      expects = keep;
    endfunction

    // Checks of one output cycle that need no model
    function void check_outputs(longint c, gq_outcome_t obs);
      bit tpl_event;
      gq_event_e kind = obs.rec.kind;
      gq_report::check($countones(obs.count) <= 1, $sformatf(
                       "cycle %0d: more than one counter increment:%s", c, outcome_text(obs)));
      tpl_event = obs.evt_valid && (kind inside {EV_TEMPLATE_DUP, EV_TEMPLATE_DROP, EV_ORPHAN_TEMPLATE});
      if (obs.job_valid && obs.job.drop)
        gq_report::check(
            tpl_event && obs.rec.slot == obs.job.slot, $sformatf(
            "cycle %0d: drop job without a template event of its slot:%s", c, outcome_text(obs)));
      if (tpl_event)
        gq_report::check(obs.job_valid && obs.job.drop, $sformatf(
                         "cycle %0d: template event without its drop job:%s", c, outcome_text(obs)
                         ));

      // Release template slots, each at most once
      if (obs.job_valid) begin
        if (slot_state[obs.job.slot] != 1) begin
          gq_report::error($sformatf(
                           "cycle %0d: job for slot %0d that the store does not hold:%s",
                           c,
                           obs.job.slot,
                           outcome_text(
                               obs
                           )
                           ));
        end else if (obs.job.drop) begin
          slot_state[obs.job.slot] = 0;
        end else begin
          slot_state[obs.job.slot]   = 2;
          slot_release[obs.job.slot] = c + 1 + rnd_below(24);
        end
      end

      // Count the outcomes of egress Syncs by their timestamps
      if (obs.job_valid && !obs.job.drop && obs.job.mcls == CLS_SYNC_TX) sync_seen(c, obs.job.ts);
      if (obs.evt_valid && obs.rec.mcls == CLS_SYNC_TX &&
          (kind inside {EV_TIMEOUT, EV_DUPLICATE, EV_STORE_FULL})) begin
        if (obs.rec.ts_valid) sync_seen(c, obs.rec.ts);
        else sync_invalid_seen++;
      end
      for (int i = 0; i < CNT_N; i++) if (obs.count[i]) obs_count[i]++;
    endfunction

    function void sync_seen(longint c, gq_ts_t ts);
      string n = ts_text(ts);
      if (!sync_hits.exists(n)) begin
        gq_report::error(
            $sformatf("cycle %0d: SYNC_TX outcome for timestamp %s that was never inserted", c, n));
      end else begin
        sync_hits[n]++;
        gq_report::check(sync_hits[n] == 1, $sformatf(
                         "cycle %0d: second outcome for the SYNC_TX insert with timestamp %s", c, n
                         ));
      end
    endfunction

    // Issue and execute one source request on one explanation
    function void commit(gq_match_hyp h, int unsigned src, longint j);
      gq_match_req q = h.pending[src].pop_front();
      string name = key_text(q.req.key);
      gq_outcome_t unused;
      bit due_before;
      due_before = h.model.entries.exists(name) &&
          choosable(h.model.entries[name], j + STALE_REQUESTS);
      unused = h.model.execute(q.req, j, 1'b1);
      if (h.model.entries.exists(name) && h.model.entries[name].written == j) begin
        h.model.entries[name].age_from  = age_first(h.model.entries[name]) - STALE_REQUESTS;
        h.model.entries[name].age_ahead = 0;
      end

      // An entry freed, or renewed while its class is owned, leaves a stale
      // age-out. A renewal does not stop a flush.
      if (due_before && (!h.model.entries.exists(
              name
          ) || role_owns(
              role_at(j), h.model.entries[name].key.mcls
          )))
        h.recent_due_free = j;
      else if (due_before) begin
        h.recent_due_renew = j;
        h.renewed_name = name;
      end
      h.last = src;
      h.issued[src]++;
      h.consumed[src]++;
    endfunction

    // Take an age-out or flush outcome as the age-out issue of cycle j
    function void take_age_out(gq_match_hyp h, longint j, gq_outcome_t obs, bit age_ok, int pick);
      gq_key_t key = event_key(obs.rec);
      string name = key_text(key);
      gq_match_entry e;
      gq_outcome_t exp;
      bit by_age;
      bit by_flush;
      gq_role_e role = role_at(j - 1);
      h.last = SRC_AGE;
      h.issued[SRC_AGE]++;
      if (!h.model.entries.exists(name)) begin
        h.note($sformatf(
               "cycle %0d: age-out outcome for %s, which the store does not hold:%s",
               j + OUTCOME_LAT,
               name,
               outcome_text(
                   obs
               )
               ));
        return;
      end
      e = h.model.entries[name];
      by_age = age_eligible(e, j);
      by_flush = flush_eligible(e, j);
      if (!by_age && !by_flush) begin
        if (role_owns(role, e.key.mcls))
          h.note($sformatf(
                 "cycle %0d: %s aged out too early or flushed under %s, which owns it (written at issue %0d)",
                 j + OUTCOME_LAT,
                 name,
                 role.name(),
                 e.written
                 ));
        else if (j < e.alloc + FLUSH_AFTER_ALLOC)
          h.note($sformatf(
                 "cycle %0d: %s flushed before cycle i + 13 of its allocation (issue i = %0d)",
                 j + OUTCOME_LAT,
                 name,
                 e.alloc
                 ));
        else
          h.note($sformatf(
                 "cycle %0d: %s flushed before cycle r + 9 of the role change to %s (r = %0d)",
                 j + OUTCOME_LAT,
                 name,
                 role.name(),
                 role_since(
                     j - 1
                 )
                 ));
      end
      if (!age_ok)
        h.note($sformatf(
               "cycle %0d: age-out issued in cycle %0d while source %0d waited ahead of it",
               j + OUTCOME_LAT,
               j,
               pick
               ));
      exp = h.model.age_out(name, 1'b1);
      if (exp != obs)
        h.note($sformatf(
               "cycle %0d: age-out of %s expected%s seen%s",
               j + OUTCOME_LAT,
               name,
               outcome_text(
                   exp
               ),
               outcome_text(
                   obs
               )
               ));
      if (by_flush && !by_age) h.flushes++;
      else h.ageouts++;
      h.count_age(j, 1'b1);
      h.recent_due_free = j;
    endfunction

    function int unsigned presented_by(gq_match_hyp h, int unsigned s, longint c);
      int unsigned n = 0;
      foreach (h.pending[s][i]) if (h.pending[s][i].cycle <= c) n++;
      return n;
    endfunction

    // Print the issue decision of one cycle
    function void trace(gq_match_hyp h, int index, longint j, int pick, bit age_ok,
                        gq_outcome_t obs);
      string heads = "";
      if (j < trace_from || j > trace_to) return;
      for (int s = 0; s < REQ_SOURCES; s++)
      if (h.pending[s].size() > 0)
        heads = {
          heads,
          $sformatf(
              "\n      src %0d (%0d presented by cycle %0d) from cycle %0d: %s",
              s,
              presented_by(
                  h, s, j
              ),
              j,
              h.pending[s][0].cycle,
              req_text(
                  h.pending[s][0].req
              )
          )
        };
      $display(
          "TRACE issue %0d path %0d penalty %0d last %0d pick %0d age_ok %0d entries %0d out%s%s",
          j, index, h.penalty, h.last, pick, age_ok, h.model.entries.num(), outcome_text(obs),
          heads);
    endfunction

    // All explanations of issue cycle j that follow from one explanation
    function void successors(gq_match_hyp h, int index, longint j, gq_outcome_t obs,
                             ref gq_match_hyp out[$]);
      bit elig[REQ_SOURCES];
      int pick = -1;
      bit age_ok = 1'b0;
      gq_event_e kind = obs.rec.kind;
      gq_outcome_t pred;
      gq_match_hyp alt;
      int found = 0;
      bit stale;
      bit renewed;

      // Find the source that round-robin order issues
      for (int s = 0; s < REQ_SOURCES; s++)
      elig[s] = h.pending[s].size() > 0 && h.pending[s][0].cycle < j;
      for (int n = 1; n <= 4; n++) begin
        int unsigned r = (h.last + n) % 4;
        if (r == SRC_AGE) begin
          if (pick < 0) age_ok = 1'b1;
        end else if (elig[r] && pick < 0) begin
          pick = r;
        end
      end
      trace(h, index, j, pick, age_ok, obs);
      gq_match_hyp::show_notes = (j >= trace_from && j <= trace_to);

      // Outputs that only an age-out or flush gives
      if (obs.evt_valid && ((kind == EV_ORPHAN_TEMPLATE) || (kind == EV_TIMEOUT && obs.rec.ts_valid))) begin
        take_age_out(h, j, obs, age_ok, pick);
        out.push_back(h);
        return;
      end

      // Nothing waits: an idle cycle, or an age-out that found nothing
      if (pick < 0) begin
        if (!is_silent(obs)) begin
          h.note($sformatf(
                 "cycle %0d: output with no request waiting in cycle %0d:%s",
                 j + OUTCOME_LAT,
                 j,
                 outcome_text(
                     obs
                 )
                 ));
        end else if ((j - h.recent_due_free) <= STALE_REQUESTS || cfg_changed(j)) begin
          // A stale age-out request may have used the slot
          if (h.last != SRC_AGE) begin
            alt = h.copy();
            alt.last = SRC_AGE;
            alt.silent_slots++;
            alt.issued[SRC_AGE]++;
            alt.count_age(j, 1'b0);
            out.push_back(alt);
          end else begin
            h.count_age(j, 1'b0);
          end
        end
        out.push_back(h);
        return;
      end


      // An age-out request whose entry one of the six requests before it
      // freed or renewed, or that a change of the role or the age settings
      // overtook, finds nothing; any other empty slot is a fault. A flush that
      // is still due after a duplicate must act, so that case is a fault too.
      pred = h.model.execute(h.pending[pick][0].req, j, 1'b0);
      stale = age_ok && ((j - h.recent_due_free) <= STALE_REQUESTS || cfg_changed(j));
      renewed = age_ok && (j - h.recent_due_renew) <= STALE_REQUESTS;
      if (is_silent(obs) && (pred != obs || stale || renewed)) begin
        alt = h.copy();
        if (!stale && renewed)
          alt.note($sformatf(
                   "cycle %0d: issue cycle %0d shows no outcome while source %0d waited, an age-out that found nothing although %s, renewed by a duplicate in cycle %0d, is still due for a flush",
                   j + OUTCOME_LAT,
                   j,
                   pick,
                   h.renewed_name,
                   h.recent_due_renew
                   ));
        else if (!stale)
          alt.note($sformatf(
                   "cycle %0d: issue cycle %0d shows no outcome although source %0d waited (%s)",
                   j + OUTCOME_LAT,
                   j,
                   pick,
                   req_text(
                       h.pending[pick][0].req
                   )
                   ));
        alt.last = SRC_AGE;
        alt.silent_slots++;
        alt.issued[SRC_AGE]++;
        alt.count_age(j, 1'b0);
        out.push_back(alt);
        found++;
      end

      // Another waiting source that explains the output
      if (pred != obs) begin
        for (int s = 0; s < REQ_SOURCES; s++) begin
          if (s != pick && elig[s] && h.model.execute(h.pending[s][0].req, j, 1'b0) == obs) begin
            alt = h.copy();
            alt.note($sformatf(
                     "cycle %0d: issue cycle %0d expected source %0d by round-robin, the output is that of source %0d (%s)",
                     j + OUTCOME_LAT,
                     j,
                     pick,
                     s,
                     req_text(
                         h.pending[s][0].req
                     )
                     ));
            commit(alt, s, j);
            out.push_back(alt);
            found++;
          end
        end
      end

      // The round-robin pick, right or wrong
      if (pred == obs || found == 0) begin
        if (pred != obs)
          h.note($sformatf(
                 "cycle %0d: source %0d request presented in cycle %0d, issued in cycle %0d: %s expected%s seen%s",
                 j + OUTCOME_LAT,
                 pick,
                 h.pending[pick][0].cycle,
                 j,
                 req_text(
                     h.pending[pick][0].req
                 ),
                 outcome_text(
                     pred
                 ),
                 outcome_text(
                     obs
                 )
                 ));
        commit(h, pick, j);
        out.push_back(h);
      end
    endfunction

    // Check the outcome of issue cycle j, seen in cycle j + 7
    function void process(longint j, gq_outcome_t raw);
      gq_outcome_t obs = clean(raw);
      gq_match_hyp next[$];
      gq_match_hyp kept[$];
      int seen[string];
      int unsigned low;

      if (j < 1 || j == quiet_lo) return;
      if (out_fd != 0 && !is_silent(obs))
        $fdisplay(out_fd, "%0d%s", j + OUTCOME_LAT, outcome_text(obs));
      check_expects(j + OUTCOME_LAT, obs);
      if (j > quiet_lo && j <= quiet_hi) begin
        gq_report::check(
            is_silent(obs), $sformatf(
            "cycle %0d: output during or after reset:%s", j + OUTCOME_LAT, outcome_text(obs)));
        return;
      end
      check_outputs(j + OUTCOME_LAT, obs);
      if (keep_log && !is_silent(obs)) out_log[j+OUTCOME_LAT] = obs;
      gq_report::check(1'b1, "");

      foreach (hyps[i]) successors(hyps[i], i, j, obs, next);
      foreach (next[i]) check_deadlines(next[i], j);
      if (next.size() > 1) forks++;

      // Keep the cheapest explanations
      next.sort() with (item.penalty * 64'd1000000 + item.silent_slots);
      low = next[0].penalty;
      foreach (next[i]) begin
        string sig = next[i].signature();
        if (next[i].penalty > low + 2) continue;

        // Fold a duplicate into the kept explanation of the same cost
        if (seen.exists(sig)) begin
          if (kept[seen[sig]].penalty == next[i].penalty) kept[seen[sig]].absorb(next[i]);
          continue;
        end
        if (kept.size() >= MAX_PATHS) continue;
        seen[sig] = kept.size();
        kept.push_back(next[i]);
      end
      hyps = kept;
      settle();

      // Take the best explanation once the paths disagree on many notes
      if (hyps[0].notes.size() > 16) settle_all();
    endfunction

    // Report the notes that every remaining explanation carries
    function void settle();
      gq_match_note common[$];
      foreach (hyps[0].notes[i]) begin
        bit all = 1'b1;
        for (int h = 1; h < hyps.size(); h++) begin
          bit has = 1'b0;
          foreach (hyps[h].notes[k]) if (hyps[h].notes[k] == hyps[0].notes[i]) has = 1'b1;
          if (!has) all = 1'b0;
        end
        if (all) common.push_back(hyps[0].notes[i]);
      end
      foreach (common[i]) begin
        gq_report::error(common[i].text);
        foreach (hyps[h]) begin
          gq_match_note keep[$];
          foreach (hyps[h].notes[k])
          if (hyps[h].notes[k] != common[i]) keep.push_back(hyps[h].notes[k]);
          hyps[h].notes = keep;
        end
      end
    endfunction

    // Every expired or flushed entry must have left by its deadline: the last
    // cycle of its idle-store window, plus the wait and one turn for every
    // age-out request issued ahead of it. Age-outs that found nothing count
    // only where the stale rule allows one in that slot.
    function void check_deadlines(gq_match_hyp h, longint j);
      gq_role_e role = role_at(j - 1);
      longint   since = role_since(j - 1);
      foreach (h.model.entries[n]) begin
        gq_match_entry e = h.model.entries[n];
        longint from;

        // Restart the count of age-outs ahead when the flush rule changes
        if (role_owns(role, e.key.mcls)) begin
          e.flush_due = -1;
          from = -1;
        end else if (e.alloc + FLUSH_AFTER_ALLOC <= since + FLUSH_AFTER_ROLE) begin
          e.flush_due = since + FLUSH_AFTER_ROLE;
          from = since;
        end else begin
          e.flush_due = e.alloc + LATE_FLUSH;
          from = e.alloc;
        end
        if (from != e.flush_from) begin
          e.flush_from  = from;
          e.flush_ahead = (from < 0) ? 0 : ages_since(h, from);
        end
        if (e.late_reported) continue;
        if (e.flush_due >= 0 && j > e.flush_due + AGE_WAIT + AGE_TURN * e.flush_ahead) begin
          h.note($sformatf(
                 "issue cycle %0d: %s not flushed by its deadline (due %0d, %0d age-outs ahead)",
                 j,
                 n,
                 e.flush_due,
                 e.flush_ahead
                 ));
          e.late_reported = 1'b1;
        end
        if (age_enabled() && j > age_last(e) + AGE_WAIT + AGE_TURN * e.age_ahead) begin
          h.note($sformatf(
                 "issue cycle %0d: %s not aged out by its deadline (written at issue %0d, due %0d, %0d age-outs ahead)",
                 j,
                 n,
                 e.written,
                 age_last(
                     e
                 ),
                 e.age_ahead
                 ));
          e.late_reported = 1'b1;
        end
      end
    endfunction

    function bit idle();
      foreach (hyps[0].pending[s]) if (hyps[0].pending[s].size() != 0) return 1'b0;
      return (hyps[0].model.entries.num() == 0) && (expects.size() == 0);
    endfunction

    // Checks at the end of a test
    function void final_checks(longint now);
      longint unsigned sync_sum;
      gq_counter_e cnt;
      gq_match_hyp h;
      settle_all();
      h = hyps[0];
      foreach (h.pending[s])
      gq_report::check(h.pending[s].size() == 0, $sformatf(
                       "source %0d still has %0d requests without outcome", s, h.pending[s].size()
                       ));
      foreach (h.model.entries[n]) gq_report::error($sformatf("entry %s never left the store", n));
      foreach (expects[i])
      gq_report::error($sformatf(
                       "%s: expected output never checked (cycles %0d..%0d)",
                       expects[i].what,
                       expects[i].lo,
                       expects[i].hi
                       ));
      for (int s = 0; s < TEMPLATE_SLOTS; s++)
      gq_report::check(slot_state[s] != 1, $sformatf(
                       "slot %0d still held by the store at the end", s));
      foreach (sync_hits[n])
      gq_report::check(sync_hits[n] == 1, $sformatf(
                       "SYNC_TX insert with timestamp %s had %0d outcomes", n, sync_hits[n]));
      gq_report::check(sync_invalid_seen == sync_invalid_sent, $sformatf(
                       "SYNC_TX inserts without valid time: %0d sent, %0d timeouts seen",
                       sync_invalid_sent,
                       sync_invalid_seen
                       ));
      for (int i = 0; i < CNT_N; i++) begin
        cnt = gq_counter_e'(i);
        gq_report::check(
            obs_count[i] == h.model.count[i], $sformatf(
            "counter %s: %0d increments seen, model %0d", cnt.name(), obs_count[i], h.model.count[i]
            ));
      end
      sync_sum = obs_count[CNT_SYNC_FOLLOW_UP] + obs_count[CNT_SYNC_TIMEOUT] +
          obs_count[CNT_SYNC_DUPLICATE] + obs_count[CNT_SYNC_STORE_FULL];
      gq_report::check(sync_sum == sync_hits.num() + sync_invalid_sent, $sformatf(
                       "SYNC_TX outcome counters sum to %0d for %0d inserts",
                       sync_sum,
                       sync_hits.num() + sync_invalid_sent
                       ));
    endfunction

    function void print_stats(string test);
      gq_counter_e cnt;
      gq_match_hyp h = hyps[0];
      gq_report::info($sformatf(
                      "%s: issued rx %0d tx %0d fup %0d age %0d, age-outs %0d, flushes %0d, slots without outcome %0d, forks %0d",
                      test,
                      h.issued[0],
                      h.issued[1],
                      h.issued[2],
                      h.issued[3],
                      h.ageouts,
                      h.flushes,
                      h.silent_slots,
                      forks
                      ));
      for (int i = CNT_SYNC_FOLLOW_UP; i <= CNT_TEMPLATE_DUP; i++) begin
        cnt = gq_counter_e'(i);
        if (i != CNT_SYNC_TX_TIMESTAMP)
          gq_report::info($sformatf("  %-22s %0d", cnt.name(), h.model.count[i]));
      end
    endfunction
  endclass

  // Random request mix of one test
  class gq_match_profile;
    int unsigned        rate  [REQ_SOURCES];
    int unsigned        w_rx  [          $];
    int unsigned        w_tx  [          $];
    int unsigned        w_fup [          $];
    int unsigned        reuse;
    logic        [15:0] seqs  [          $];
  endclass

  // Driver, monitor and stimulus helpers around the scoreboard
  class gq_match_env;
    virtual gq_match_unit_vif        vif;
    gq_match_scoreboard              sb;
    longint                          cyc;
    gq_cfg_t                         cfg;
    bit                              rst_n;
    bit                              stage_valid[REQ_SOURCES];
    gq_mreq_t                        stage_req  [REQ_SOURCES];
    longint                          pres_count [REQ_SOURCES];
    longint                          pres_least [REQ_SOURCES] [4];
    int unsigned                     uid;
    logic                     [ 7:0] domains    [          2];
    logic                     [79:0] ports      [          2];
    gq_key_t                         last_key;
    bit                              have_last;
    string                           test;

    function new(virtual gq_match_unit_vif vif);
      int unsigned bit_d;
      int unsigned bit_p;
      this.vif = vif;
      sb = new();
      cyc = 0;
      rst_n = 1'b0;
      uid = 1;
      cfg = '0;
      cfg.role = ROLE_DISABLED;
      cfg.lane_time = 20'hA3D7;
      cfg.age_limit = 8'd100;
      cfg.age_tick = 32'd600_000;
      cfg.load_period = 32'd1024;
      cfg.pps_width = 32'd60_000;
      cfg.servo_param = SERVO_PARAM_RESET;

      // Choose two domains and two port identities one bit apart
      bit_d = rnd_below(8);
      bit_p = rnd_below(80);
      domains[0] = 8'(rnd32());
      domains[1] = domains[0] ^ (8'h1 << bit_d);
      ports[0] = {rnd64(), 16'(rnd32())};
      ports[1] = ports[0] ^ (80'h1 << bit_p);
      foreach (stage_valid[s]) stage_valid[s] = 1'b0;
      clear_bound();
    endfunction

    function void init_signals();
      vif.rst_n = 1'b0;
      vif.cfg = cfg;
      vif.rx_valid = 1'b0;
      vif.tx_valid = 1'b0;
      vif.fup_valid = 1'b0;
      vif.rx_req = '0;
      vif.tx_req = '0;
      vif.fup_req = '0;
    endfunction

    // Sample the last cycle, check it, and drive the new one
    task step();
      gq_outcome_t o;
      @(vif.cb);
      cyc++;
      o.job_valid = vif.cb.job_valid;
      o.job = vif.cb.job;
      o.meas_valid = vif.cb.meas_valid;
      o.meas = vif.cb.meas;
      o.evt_valid = vif.cb.evt_valid;
      o.rec = vif.cb.evt_rec;
      o.count = vif.cb.evt_count;
      sb.process(cyc - 1 - OUTCOME_LAT, o);

      vif.cb.rst_n <= rst_n;
      vif.cb.cfg <= cfg;
      vif.cb.rx_valid <= stage_valid[SRC_RX];
      vif.cb.rx_req <= stage_valid[SRC_RX] ? stage_req[SRC_RX] : gq_mreq_t'('0);
      vif.cb.tx_valid <= stage_valid[SRC_TX];
      vif.cb.tx_req <= stage_valid[SRC_TX] ? stage_req[SRC_TX] : gq_mreq_t'('0);
      vif.cb.fup_valid <= stage_valid[SRC_FUP];
      vif.cb.fup_req <= stage_valid[SRC_FUP] ? stage_req[SRC_FUP] : gq_mreq_t'('0);
      sb.set_cfg(cyc, cfg);
      if (!rst_n) begin
        sb.reset_cycle(cyc);
        clear_bound();
      end else begin
        for (int s = 0; s < REQ_SOURCES; s++) begin
          if (stage_valid[s]) begin
            sb.presented(s, stage_req[s], cyc);
            count_presented(s, cyc);
          end
        end
      end
      foreach (stage_valid[s]) stage_valid[s] = 1'b0;
      if (gq_report::errors >= 500) begin
        gq_report::info("stopping after 500 errors");
        gq_report::finish(test);
      end
      if (cyc % 10000 == 0) begin
        gq_match_hyp h = sb.best();
        gq_report::info($sformatf(
                        "cycle %0d: %0d entries, issued %0d/%0d/%0d/%0d",
                        cyc,
                        h.model.entries.num(),
                        h.issued[0],
                        h.issued[1],
                        h.issued[2],
                        h.issued[3]
                        ));
      end
    endtask

    task steps(int unsigned n);
      repeat (n) step();
    endtask

    // Ingress and egress present at most 7 + floor(n / 4) requests in n cycles.
    // With request k presented in cycle p(k), a new request N in cycle c keeps
    // the bound when N - 6 <= k + floor((c + 1 - p(k)) / 4) for every k. Within
    // one residue r of p(k) modulo 4 that is k - (p(k) - r) / 4 plus a common
    // term, so the least value per residue holds the whole history.
    function void clear_bound();
      foreach (pres_count[s]) begin
        pres_count[s] = 0;
        foreach (pres_least[s][r]) pres_least[s][r] = longint'(1) << 60;
      end
    endfunction

    function void count_presented(int unsigned s, longint c);
      int unsigned r = c % 4;
      longint v = pres_count[s] - (c - r) / 4;
      if (v < pres_least[s][r]) pres_least[s][r] = v;
      pres_count[s]++;
    endfunction

    function bit can_present(int unsigned s);
      longint next = cyc + 1;
      if (s == SRC_FUP) return 1'b1;
      for (int r = 0; r < 4; r++) begin
        if (pres_least[s][r] >= (longint'(1) << 59)) continue;
        if (pres_count[s] - 6 > pres_least[s][r] + (next + 1 - r) / 4) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Stage a request for the next cycle
    function void present(int unsigned s, gq_mreq_t r);
      gq_report::check(!stage_valid[s], $sformatf("stimulus fault: source %0d staged twice", s));
      if (rst_n)
        gq_report::check(can_present(s), $sformatf(
                         "stimulus fault: source %0d over its request bound", s));
      stage_valid[s] = 1'b1;
      stage_req[s] = r;
      last_key = r.key;
      have_last = 1'b1;
    endfunction

    task reset(int unsigned cycles);
      rst_n = 1'b0;
      steps(cycles);
      rst_n = 1'b1;
    endtask

    // Request builders
    function gq_key_t key(gq_mclass_e cls, int unsigned dom, int unsigned port, logic [15:0] seq);
      gq_key_t k;
      k.mcls = cls;
      k.domain = domains[dom];
      k.port_id = ports[port];
      k.seq_id = seq;
      return k;
    endfunction

    function logic [63:0] rand_corr();
      case (rnd_below(
          6
      ))
        0: return CORR_MAX - 64'(rnd_below(4));
        1: return CORR_MIN + 64'(rnd_below(4));
        2: return 64'(rnd_below(100000));
        3: return -64'(rnd_below(100000));
        4: return {rnd_below(2) ? 2'b01 : 2'b10, rnd64() >> 2};
        default: return rnd64();
      endcase
    endfunction

    // Every insert carries a timestamp that no other insert has
    function gq_mreq_t insert(gq_key_t k, bit valid = 1'b1);
      gq_mreq_t r = '0;
      r.op = OP_TS_INSERT;
      r.key = k;
      r.ts_valid = valid;
      if (valid) begin
        r.epoch = 4'(rnd32());
        r.ts.sec = {16'(rnd32()), 32'(uid)};
        r.ts.ns = 30'(rnd_below(1_000_000_000));
        r.ts.frac = rnd32();
        r.corr = rand_corr();
      end
      uid++;
      return r;
    endfunction

    function gq_mreq_t tmpl(gq_key_t k, int unsigned slot);
      gq_mreq_t r = '0;
      r.op   = OP_TEMPLATE;
      r.key  = k;
      r.slot = 4'(slot);
      return r;
    endfunction

    function gq_mreq_t lookup(gq_key_t k);
      gq_mreq_t r = '0;
      r.op = OP_LOOKUP;
      r.key = k;
      r.corr = rand_corr();
      r.body_ts.sec = {16'(rnd32()), rnd32()};
      r.body_ts.ns = rnd32();
      return r;
    endfunction

    function int free_slot();
      int unsigned list[$];
      for (int s = 0; s < TEMPLATE_SLOTS; s++) if (sb.slot_free(s, cyc + 1)) list.push_back(s);
      if (list.size() == 0) return -1;
      return list[rnd_below(list.size())];
    endfunction

    function int lowest_free_slot();
      for (int s = 0; s < TEMPLATE_SLOTS; s++) if (sb.slot_free(s, cyc + 1)) return s;
      return -1;
    endfunction

    // Pick a key of a class, often the key of the last request
    function gq_key_t rand_key(gq_match_profile p, gq_mclass_e cls);
      gq_key_t k;
      if (have_last && rnd_below(100) < p.reuse) begin
        k = last_key;
        k.mcls = cls;
        return k;
      end
      return key(cls, rnd_below(2), rnd_below(2), p.seqs[rnd_below(p.seqs.size())]);
    endfunction

    // Stage one cycle of the random mix
    function void rand_cycle(gq_match_profile p);
      int slot;
      for (int s = 0; s < REQ_SOURCES; s++) begin
        if (rnd_below(100) >= p.rate[s]) continue;
        if (!can_present(s)) continue;
        case (s)
          SRC_RX: begin
            case (pick_weighted(
                p.w_rx
            ))
              0: present(s, insert(rand_key(p, CLS_SYNC_RX)));
              1: present(s, insert(rand_key(p, CLS_DREQ_RX)));
              2: present(s, lookup(rand_key(p, CLS_SYNC_RX)));
              default: present(s, lookup(rand_key(p, CLS_DREQ_TX)));
            endcase
          end
          SRC_TX: begin
            case (pick_weighted(
                p.w_tx
            ))
              0: present(s, insert(rand_key(p, CLS_SYNC_TX)));
              1: present(s, insert(rand_key(p, CLS_SYNC_TX), 1'b0));
              default: present(s, insert(rand_key(p, CLS_DREQ_TX)));
            endcase
          end
          default: begin
            slot = free_slot();
            if (slot >= 0) begin
              if (pick_weighted(p.w_fup) == 0) present(s, tmpl(rand_key(p, CLS_SYNC_TX), slot));
              else present(s, tmpl(rand_key(p, CLS_DREQ_RX), slot));
            end
          end
        endcase
      end
    endfunction

    // Flush the store and check that everything has left it
    task drain(string test);
      int unsigned waited = 0;
      cfg.role = ROLE_DISABLED;
      while (waited < 20000) begin
        step();
        waited++;
        if (sb.idle() && waited > 40) break;
      end
      gq_report::check(sb.idle(), $sformatf("store not idle %0d cycles after traffic ended", waited
                       ));
      steps(40);
      sb.final_checks(cyc);
      sb.print_stats(test);
    endtask
  endclass

  // Directed and random tests
  class gq_match_tests;
    gq_match_env        env;
    gq_match_scoreboard sb;
    string              test;

    function new(gq_match_env env, string test);
      this.env  = env;
      this.sb   = env.sb;
      this.test = test;
      env.test  = test;
    endfunction

    task start(gq_role_e role);
      env.cfg.role = role;
      env.reset(4);
      env.steps(4);
    endtask

    // Present in the next cycle and return that cycle
    task send1(int unsigned s, gq_mreq_t r, output longint p);
      env.present(s, r);
      env.step();
      p = env.cyc;
    endtask

    task idle(int unsigned n = 12);
      env.steps(n);
    endtask

    function void expect_at(longint c, gq_outcome_t o, string what);
      sb.expect_at(c, c, o, what);
    endfunction

    // Expect the age-out outcome of an entry written by a request presented in
    // cycle p to an idle store
    function void expect_age(longint p, int unsigned tick, int unsigned limit, gq_outcome_t o,
                             string what);
      sb.expect_at(p + longint'(limit - 1) * tick + AGE_FIRST + OUTCOME_LAT + 1,
                   p + longint'(limit) * tick + AGE_LAST + OUTCOME_LAT + 1, o, what);
    endfunction

    // Change the age settings of an empty store only
    task set_age(int unsigned tick, int unsigned limit);
      gq_report::check(sb.idle(),
                       "stimulus fault: age settings changed while the store holds entries");
      env.cfg.age_tick  = tick;
      env.cfg.age_limit = 8'(limit);
    endtask

    task run();
      case (test)
        "match_rows": t_rows();
        "match_no_valid_time": t_no_valid_time();
        "match_seq_wrap": t_seq_wrap();
        "match_early_template": t_early_template();
        "match_duplicates": t_duplicates();
        "match_store_full": t_store_full();
        "match_lookup": t_lookup();
        "match_age": t_age();
        "match_role_change": t_role_change();
        "match_reset": t_reset();
        "match_arbiter": t_arbiter();
        "match_flush_slots": t_flush_slots();
        "match_fifo_bound": t_fifo_bound();
        "match_payload_bound": t_payload_bound();
        "match_stale_flush": t_stale_flush();
        "match_role_flush": t_role_flush();
        "match_flush_rate": t_flush_rate();
        "match_rand_master": t_rand("master", 30000);
        "match_rand_slave": t_rand("slave", 30000);
        "match_rand_roles": t_rand("roles", 40000);
        "match_rand_full": t_rand("full", 30000);
        "match_rand_age": t_rand("age", 30000);
        "match_rand_reset": t_rand("reset", 30000);
        "match_rand_flush": t_rand("flush", 30000);
        "match_rand_mix": t_rand("mix", 30000);
        default: gq_report::error({"unknown test ", test});
      endcase
      env.drain(test);
    endtask

    // One case of each row of the outcome table on an idle store
    task t_rows();
      gq_key_t  k;
      gq_mreq_t a;
      gq_mreq_t b;
      gq_mreq_t t;
      longint   p;
      start(ROLE_MASTER);

      // Insert, then template: allocate, then fill
      k = env.key(CLS_SYNC_TX, 0, 0, 16'd10);
      a = env.insert(k);
      send1(SRC_TX, a, p);
      expect_at(p + 8, x_none(), "insert allocates silently");
      idle();
      send1(SRC_FUP, env.tmpl(k, 3), p);
      expect_at(p + 8, x_fill(3, CLS_SYNC_TX, a.epoch, a.ts, CNT_SYNC_FOLLOW_UP),
                "template on timestamp");
      idle();

      // Template, then insert
      k = env.key(CLS_SYNC_TX, 1, 0, 16'd11);
      send1(SRC_FUP, env.tmpl(k, 5), p);
      expect_at(p + 8, x_none(), "early template allocates silently");
      idle();
      a = env.insert(k);
      send1(SRC_TX, a, p);
      expect_at(p + 8, x_fill(5, CLS_SYNC_TX, a.epoch, a.ts, CNT_SYNC_FOLLOW_UP),
                "insert on template");
      idle();

      // Timestamp duplicate
      k = env.key(CLS_SYNC_TX, 0, 1, 16'd12);
      a = env.insert(k);
      b = env.insert(k);
      send1(SRC_TX, a, p);
      idle();
      send1(SRC_TX, b, p);
      expect_at(p + 8, x_ts_event(EV_DUPLICATE, k, 1'b1, a.epoch, a.ts, CNT_SYNC_DUPLICATE),
                "timestamp duplicate");
      idle();
      send1(SRC_FUP, env.tmpl(k, 0), p);
      expect_at(p + 8, x_fill(0, CLS_SYNC_TX, b.epoch, b.ts, CNT_SYNC_FOLLOW_UP),
                "newer timestamp kept");
      idle();

      // Template duplicate
      k = env.key(CLS_SYNC_TX, 1, 1, 16'd13);
      send1(SRC_FUP, env.tmpl(k, 7), p);
      idle();
      send1(SRC_FUP, env.tmpl(k, 9), p);
      expect_at(p + 8, x_slot_event(EV_TEMPLATE_DUP, k, 7, CNT_TEMPLATE_DUP), "template duplicate");
      idle();
      a = env.insert(k);
      send1(SRC_TX, a, p);
      expect_at(p + 8, x_fill(9, CLS_SYNC_TX, a.epoch, a.ts, CNT_SYNC_FOLLOW_UP),
                "newer template kept");
      idle();

      // Insert without valid time
      k = env.key(CLS_SYNC_TX, 0, 0, 16'd14);
      send1(SRC_TX, env.insert(k, 1'b0), p);
      expect_at(p + 8, x_ts_event(EV_TIMEOUT, k, 1'b0, '0, '0, CNT_SYNC_TIMEOUT),
                "insert without valid time");
      idle();

      // Delay_Req and Delay_Resp template of the master
      k = env.key(CLS_DREQ_RX, 1, 0, 16'd15);
      a = env.insert(k);
      b = env.insert(k);
      send1(SRC_RX, a, p);
      idle();
      send1(SRC_RX, b, p);
      expect_at(p + 8, x_ts_event(EV_DUPLICATE, k, 1'b1, a.epoch, a.ts, CNT_DUPLICATE_OTHER),
                "DREQ_RX duplicate");
      idle();
      send1(SRC_FUP, env.tmpl(k, 15), p);
      expect_at(p + 8, x_fill(15, CLS_DREQ_RX, b.epoch, b.ts, CNT_DELAY_RESP_SENT),
                "Delay_Resp fill");
      idle();

      // Slave classes: lookup miss, hit and duplicate
      env.cfg.role = ROLE_SLAVE;
      idle();
      k = env.key(CLS_SYNC_RX, 0, 1, 16'd16);
      send1(SRC_RX, env.lookup(k), p);
      expect_at(p + 8, x_count(CNT_ORPHAN), "lookup miss");
      idle();
      a = env.insert(k);
      send1(SRC_RX, a, p);
      expect_at(p + 8, x_none(), "SYNC_RX insert allocates silently");
      idle();
      t = env.lookup(k);
      send1(SRC_RX, t, p);
      expect_at(p + 8, x_meas(
                MEAS_SYNC, a.epoch, a.ts, t.body_ts, sat_add(a.corr, t.corr), CNT_MATCH_SYNC_RX),
                "Follow_Up lookup hit");
      idle();
      k = env.key(CLS_DREQ_TX, 1, 1, 16'd17);
      a = env.insert(k);
      b = env.insert(k);
      send1(SRC_TX, a, p);
      idle();
      send1(SRC_TX, b, p);
      expect_at(p + 8, x_ts_event(EV_DUPLICATE, k, 1'b1, a.epoch, a.ts, CNT_DUPLICATE_OTHER),
                "DREQ_TX duplicate");
      idle();
      t = env.lookup(k);
      send1(SRC_RX, t, p);
      expect_at(p + 8, x_meas(
                MEAS_DELAY, b.epoch, b.ts, t.body_ts, sat_add(b.corr, t.corr), CNT_MATCH_DELAY_TX),
                "Delay_Resp lookup hit");
      idle();
      send1(SRC_RX, t, p);
      expect_at(p + 8, x_count(CNT_ORPHAN), "second lookup misses");
      idle();
    endtask

    // Inserts without valid time change nothing
    task t_no_valid_time();
      gq_key_t  k;
      gq_mreq_t a;
      gq_mreq_t n;
      longint   p;
      start(ROLE_MASTER);

      // Empty store: timeout at once, nothing allocated
      k = env.key(CLS_SYNC_TX, 0, 0, 16'd100);
      send1(SRC_TX, env.insert(k, 1'b0), p);
      expect_at(p + 8, x_ts_event(EV_TIMEOUT, k, 1'b0, '0, '0, CNT_SYNC_TIMEOUT),
                "no valid time, empty");
      idle();
      send1(SRC_FUP, env.tmpl(k, 2), p);
      expect_at(p + 8, x_none(), "template after a timeout allocates");
      idle();
      a = env.insert(k);
      send1(SRC_TX, a, p);
      expect_at(p + 8, x_fill(2, CLS_SYNC_TX, a.epoch, a.ts, CNT_SYNC_FOLLOW_UP),
                "template still waiting");
      idle();

      // Stored timestamp stays
      k = env.key(CLS_SYNC_TX, 1, 1, 16'd101);
      a = env.insert(k);
      send1(SRC_TX, a, p);
      idle();
      send1(SRC_TX, env.insert(k, 1'b0), p);
      expect_at(p + 8, x_ts_event(EV_TIMEOUT, k, 1'b0, '0, '0, CNT_SYNC_TIMEOUT),
                "no valid time on timestamp");
      idle();
      send1(SRC_FUP, env.tmpl(k, 4), p);
      expect_at(p + 8, x_fill(4, CLS_SYNC_TX, a.epoch, a.ts, CNT_SYNC_FOLLOW_UP),
                "stored timestamp unchanged");
      idle();

      // Waiting template stays
      k = env.key(CLS_SYNC_TX, 0, 1, 16'd102);
      send1(SRC_FUP, env.tmpl(k, 6), p);
      idle();
      send1(SRC_TX, env.insert(k, 1'b0), p);
      expect_at(p + 8, x_ts_event(EV_TIMEOUT, k, 1'b0, '0, '0, CNT_SYNC_TIMEOUT),
                "no valid time on template");
      idle();
      a = env.insert(k);
      send1(SRC_TX, a, p);
      expect_at(p + 8, x_fill(6, CLS_SYNC_TX, a.epoch, a.ts, CNT_SYNC_FOLLOW_UP),
                "template unchanged");
      idle();

      // Back to back with a valid insert and a template of the same key
      k = env.key(CLS_SYNC_TX, 1, 0, 16'd103);
      a = env.insert(k);
      n = env.insert(k, 1'b0);
      send1(SRC_TX, a, p);
      send1(SRC_TX, n, p);
      env.present(SRC_FUP, env.tmpl(k, 8));
      env.step();
      expect_at(p + 8, x_ts_event(EV_TIMEOUT, k, 1'b0, '0, '0, CNT_SYNC_TIMEOUT),
                "back-to-back no valid time");
      expect_at(p + 9, x_fill(8, CLS_SYNC_TX, a.epoch, a.ts, CNT_SYNC_FOLLOW_UP),
                "back-to-back fill");
      idle();
    endtask

    // sequenceId wrap and keys one bit apart are different keys
    task t_seq_wrap();
      gq_key_t ka;
      gq_key_t kb;
      gq_mreq_t a;
      gq_mreq_t b;
      gq_mreq_t t;
      longint p;
      int slot_a;
      int slot_b;
      int unsigned bits[$] = '{0, 15, 16, 31, 32, 47, 48, 63, 64, 79};
      start(ROLE_MASTER);

      // 65535 and 0 in both master classes
      for (int c = 0; c < 2; c++) begin
        gq_mclass_e  cls = c ? CLS_DREQ_RX : CLS_SYNC_TX;
        int unsigned src = c ? SRC_RX : SRC_TX;
        ka = env.key(cls, 0, 0, 16'hFFFF);
        kb = env.key(cls, 0, 0, 16'h0000);
        a  = env.insert(ka);
        b  = env.insert(kb);
        send1(src, a, p);
        send1(src, b, p);
        expect_at(p + 8, x_none(), "seq 0 after 65535 allocates");
        idle();
        slot_a = env.lowest_free_slot();
        send1(SRC_FUP, env.tmpl(kb, slot_a), p);
        slot_b = env.lowest_free_slot();
        send1(SRC_FUP, env.tmpl(ka, slot_b), p);
        expect_at(p + 7, x_fill(4'(slot_a), cls, b.epoch, b.ts, fill_count(cls)), "fill of seq 0");
        expect_at(p + 8, x_fill(4'(slot_b), cls, a.epoch, a.ts, fill_count(cls)),
                  "fill of seq 65535");
        idle();
      end

      // Port identities one bit apart
      foreach (bits[i]) begin
        ka = env.key(CLS_SYNC_TX, 1, 0, 16'd7);
        kb = ka;
        kb.port_id = ka.port_id ^ (80'h1 << bits[i]);
        a = env.insert(ka);
        b = env.insert(kb);
        send1(SRC_TX, a, p);
        send1(SRC_TX, b, p);
        expect_at(p + 8, x_none(), $sformatf("port bit %0d differs: allocates", bits[i]));
        slot_a = env.lowest_free_slot();
        send1(SRC_FUP, env.tmpl(kb, slot_a), p);
        expect_at(p + 8, x_fill(4'(slot_a), CLS_SYNC_TX, b.epoch, b.ts, CNT_SYNC_FOLLOW_UP),
                  "fill of the changed port");
        slot_b = env.lowest_free_slot();
        send1(SRC_FUP, env.tmpl(ka, slot_b), p);
        expect_at(p + 8, x_fill(4'(slot_b), CLS_SYNC_TX, a.epoch, a.ts, CNT_SYNC_FOLLOW_UP),
                  "fill of the first port");
        idle();
      end

      // Domains one bit apart and the class as the only difference
      ka = env.key(CLS_SYNC_TX, 0, 1, 16'd9);
      kb = env.key(CLS_SYNC_TX, 1, 1, 16'd9);
      a  = env.insert(ka);
      b  = env.insert(kb);
      send1(SRC_TX, a, p);
      send1(SRC_TX, b, p);
      expect_at(p + 8, x_none(), "other domain allocates");
      idle();
      kb.mcls = CLS_DREQ_RX;
      kb.domain = ka.domain;
      b = env.insert(kb);
      send1(SRC_RX, b, p);
      expect_at(p + 8, x_none(), "other class allocates");
      idle();
      slot_a = env.lowest_free_slot();
      send1(SRC_FUP, env.tmpl(kb, slot_a), p);
      expect_at(p + 8, x_fill(4'(slot_a), CLS_DREQ_RX, b.epoch, b.ts, CNT_DELAY_RESP_SENT),
                "fill of the other class");
      slot_b = env.lowest_free_slot();
      send1(SRC_FUP, env.tmpl(ka, slot_b), p);
      expect_at(p + 8, x_fill(4'(slot_b), CLS_SYNC_TX, a.epoch, a.ts, CNT_SYNC_FOLLOW_UP),
                "fill of the first domain");
      idle();

      // Slave lookups across the wrap
      env.cfg.role = ROLE_SLAVE;
      idle(40);
      ka = env.key(CLS_SYNC_RX, 1, 0, 16'hFFFF);
      kb = env.key(CLS_SYNC_RX, 1, 0, 16'h0000);
      a  = env.insert(ka);
      b  = env.insert(kb);
      send1(SRC_RX, a, p);
      send1(SRC_RX, b, p);
      t = env.lookup(kb);
      send1(SRC_RX, t, p);
      expect_at(p + 8, x_meas(
                MEAS_SYNC, b.epoch, b.ts, t.body_ts, sat_add(b.corr, t.corr), CNT_MATCH_SYNC_RX),
                "lookup of seq 0");
      t = env.lookup(ka);
      send1(SRC_RX, t, p);
      expect_at(p + 8, x_meas(
                MEAS_SYNC, a.epoch, a.ts, t.body_ts, sat_add(a.corr, t.corr), CNT_MATCH_SYNC_RX),
                "lookup of seq 65535");
      idle();
    endtask

    static function int unsigned fill_count(gq_mclass_e c);
      return (c == CLS_SYNC_TX) ? CNT_SYNC_FOLLOW_UP : CNT_DELAY_RESP_SENT;
    endfunction

    // Templates before their timestamps, at every gap
    task t_early_template();
      gq_key_t k;
      gq_mreq_t a;
      longint p;
      longint q;
      int slot;
      start(ROLE_MASTER);
      for (int c = 0; c < 2; c++) begin
        gq_mclass_e  cls = c ? CLS_DREQ_RX : CLS_SYNC_TX;
        int unsigned src = c ? SRC_RX : SRC_TX;
        for (int gap = -3; gap <= 10; gap++) begin
          k = env.key(cls, gap & 1, (gap >> 1) & 1, 16'(16'h200 + gap + 16 * c));
          a = env.insert(k);
          slot = env.lowest_free_slot();

          // Present the template gap cycles before the insert
          if (gap < 0) begin
            send1(src, a, q);
            env.steps(-gap - 1);
            send1(SRC_FUP, env.tmpl(k, slot), p);
          end else begin
            env.present(SRC_FUP, env.tmpl(k, slot));
            if (gap == 0) env.present(src, a);
            env.step();
            p = env.cyc;
            if (gap > 0) begin
              env.steps(gap - 1);
              send1(src, a, q);
            end else begin
              q = p;
            end
          end
          sb.expect_at((p > q ? p : q) + 8, (p > q ? p : q) + 9, x_fill(
                       4'(slot), cls, a.epoch, a.ts, fill_count(cls)), $sformatf(
                       "class %0d gap %0d fill", cls, gap));
          idle(14);
        end
      end
    endtask

    // Duplicates back to back
    task t_duplicates();
      gq_key_t  k;
      gq_mreq_t a [3];
      longint   p;
      start(ROLE_MASTER);

      // Three timestamps of one key in three cycles
      k = env.key(CLS_SYNC_TX, 0, 1, 16'd300);
      foreach (a[i]) a[i] = env.insert(k);
      send1(SRC_TX, a[0], p);
      env.present(SRC_TX, a[1]);
      env.step();
      env.present(SRC_TX, a[2]);
      env.step();
      expect_at(p + 9, x_ts_event(EV_DUPLICATE, k, 1'b1, a[0].epoch, a[0].ts, CNT_SYNC_DUPLICATE),
                "dup 1");
      expect_at(p + 10, x_ts_event(EV_DUPLICATE, k, 1'b1, a[1].epoch, a[1].ts, CNT_SYNC_DUPLICATE),
                "dup 2");
      env.present(SRC_FUP, env.tmpl(k, 11));
      env.step();
      expect_at(p + 11, x_fill(11, CLS_SYNC_TX, a[2].epoch, a[2].ts, CNT_SYNC_FOLLOW_UP),
                "third kept");
      idle();

      // Three templates of one key in three cycles
      k = env.key(CLS_DREQ_RX, 1, 0, 16'd301);
      send1(SRC_FUP, env.tmpl(k, 1), p);
      env.present(SRC_FUP, env.tmpl(k, 2));
      env.step();
      env.present(SRC_FUP, env.tmpl(k, 3));
      env.step();
      expect_at(p + 9, x_slot_event(EV_TEMPLATE_DUP, k, 1, CNT_TEMPLATE_DUP), "template dup 1");
      expect_at(p + 10, x_slot_event(EV_TEMPLATE_DUP, k, 2, CNT_TEMPLATE_DUP), "template dup 2");
      a[0] = env.insert(k);
      env.present(SRC_RX, a[0]);
      env.step();
      expect_at(p + 11, x_fill(3, CLS_DREQ_RX, a[0].epoch, a[0].ts, CNT_DELAY_RESP_SENT),
                "third template kept");
      idle();

      // Insert, template, insert: the second insert finds a free key
      k = env.key(CLS_SYNC_TX, 1, 1, 16'd302);
      a[0] = env.insert(k);
      a[1] = env.insert(k);
      send1(SRC_TX, a[0], p);
      env.present(SRC_FUP, env.tmpl(k, 12));
      env.step();
      env.present(SRC_TX, a[1]);
      env.step();
      expect_at(p + 9, x_fill(12, CLS_SYNC_TX, a[0].epoch, a[0].ts, CNT_SYNC_FOLLOW_UP),
                "fill between inserts");
      expect_at(p + 10, x_none(), "insert after fill allocates");
      idle();
      a[2] = env.insert(k);
      send1(SRC_TX, a[2], p);
      expect_at(p + 8, x_ts_event(EV_DUPLICATE, k, 1'b1, a[1].epoch, a[1].ts, CNT_SYNC_DUPLICATE),
                "duplicate of the insert after the fill");
      idle();

      // Duplicate during a full burst of the other sources
      k = env.key(CLS_DREQ_RX, 0, 0, 16'd303);
      a[0] = env.insert(k);
      a[1] = env.insert(k);
      env.present(SRC_RX, a[0]);
      env.present(SRC_TX, env.insert(env.key(CLS_SYNC_TX, 0, 0, 16'd304)));
      env.present(SRC_FUP, env.tmpl(env.key(CLS_SYNC_TX, 0, 0, 16'd304), 13));
      env.step();
      env.present(SRC_RX, a[1]);
      env.present(SRC_TX, env.insert(env.key(CLS_SYNC_TX, 0, 0, 16'd304)));
      env.step();
      env.present(SRC_FUP, env.tmpl(k, 14));
      env.step();
      idle(20);
    endtask

    // Fill all 64 entries, then the 65th insert and template
    task t_store_full();
      gq_key_t k;
      gq_key_t keys[$];
      gq_mreq_t ins[$];
      gq_mreq_t a;
      longint p;
      int n_tx = 0;
      gq_mreq_t ins_swap;

      int n_rx = 0;
      start(ROLE_MASTER);

      // Fill with 63 timestamps of both classes and one template
      while (n_tx + n_rx < 63) begin
        if (n_tx < 32 && env.can_present(SRC_TX)) begin
          k = env.key(CLS_SYNC_TX, 0, 0, 16'(16'h1000 + n_tx));
          a = env.insert(k);
          env.present(SRC_TX, a);
          keys.push_back(k);
          ins.push_back(a);
          n_tx++;
        end
        if (n_rx < 31 && env.can_present(SRC_RX)) begin
          k = env.key(CLS_DREQ_RX, 1, 1, 16'(16'h2000 + n_rx));
          a = env.insert(k);
          env.present(SRC_RX, a);
          n_rx++;
        end
        env.step();
      end
      send1(SRC_FUP, env.tmpl(env.key(CLS_SYNC_TX, 1, 0, 16'h3000), 0), p);
      idle(30);
      gq_report::check(sb.best().model.entries.num() == 64, $sformatf(
                       "model holds %0d entries, not 64", sb.best().model.entries.num()));

      // The 65th entry of each kind
      k = env.key(CLS_SYNC_TX, 1, 1, 16'h3001);
      a = env.insert(k);
      send1(SRC_TX, a, p);
      expect_at(p + 8, x_ts_event(EV_STORE_FULL, k, 1'b1, a.epoch, a.ts, CNT_SYNC_STORE_FULL),
                "65th SYNC_TX insert");
      k = env.key(CLS_DREQ_RX, 0, 1, 16'h3002);
      a = env.insert(k);
      send1(SRC_RX, a, p);
      expect_at(p + 8, x_ts_event(EV_STORE_FULL, k, 1'b1, a.epoch, a.ts, CNT_STORE_FULL_OTHER),
                "65th DREQ_RX insert");
      k = env.key(CLS_SYNC_TX, 0, 1, 16'h3003);
      send1(SRC_FUP, env.tmpl(k, 1), p);
      expect_at(p + 8, x_slot_event(EV_TEMPLATE_DROP, k, 1, CNT_TEMPLATE_DROP),
                "65th entry as template");
      idle();
      k = env.key(CLS_SYNC_TX, 0, 1, 16'h3004);
      send1(SRC_TX, env.insert(k, 1'b0), p);
      expect_at(p + 8, x_ts_event(EV_TIMEOUT, k, 1'b0, '0, '0, CNT_SYNC_TIMEOUT),
                "no valid time on full store");
      idle();

      // A duplicate is no new entry
      a = env.insert(keys[5]);
      send1(SRC_TX, a, p);
      expect_at(p + 8, x_ts_event(
                EV_DUPLICATE, keys[5], 1'b1, ins[5].epoch, ins[5].ts, CNT_SYNC_DUPLICATE),
                "duplicate on full store");
      ins[5] = a;
      idle();

      // Free one entry, and the next insert takes it
      send1(SRC_FUP, env.tmpl(keys[0], 2), p);
      expect_at(p + 8, x_fill(2, CLS_SYNC_TX, ins[0].epoch, ins[0].ts, CNT_SYNC_FOLLOW_UP),
                "fill frees an entry");
      k = env.key(CLS_SYNC_TX, 1, 1, 16'h3005);
      a = env.insert(k);
      send1(SRC_TX, a, p);
      expect_at(p + 8, x_none(), "insert takes the freed entry");
      k = env.key(CLS_SYNC_TX, 1, 1, 16'h3006);
      a = env.insert(k);
      send1(SRC_TX, a, p);
      expect_at(p + 8, x_ts_event(EV_STORE_FULL, k, 1'b1, a.epoch, a.ts, CNT_SYNC_STORE_FULL),
                "full again");
      idle();

      // Ingress last: egress insert before the engine fill in one cycle
      send1(SRC_RX, env.lookup(env.key(CLS_DREQ_TX, 0, 0, 16'h3007)), p);
      k = env.key(CLS_SYNC_TX, 1, 1, 16'h3008);
      a = env.insert(k);
      env.present(SRC_TX, a);
      env.present(SRC_FUP, env.tmpl(keys[1], 3));
      env.step();
      expect_at(p + 8, x_count(CNT_ORPHAN), "lone lookup");
      expect_at(p + 9, x_ts_event(EV_STORE_FULL, k, 1'b1, a.epoch, a.ts, CNT_SYNC_STORE_FULL),
                "insert first finds full");
      expect_at(p + 10, x_fill(3, CLS_SYNC_TX, ins[1].epoch, ins[1].ts, CNT_SYNC_FOLLOW_UP),
                "fill second");
      idle();
      send1(SRC_TX, env.insert(env.key(CLS_SYNC_TX, 1, 1, 16'h300B)), p);
      expect_at(p + 8, x_none(), "refill the freed entry");
      idle();

      // Egress last: engine fill before the ingress insert in one cycle
      send1(SRC_TX, env.insert(env.key(CLS_SYNC_TX, 0, 0, 16'h3009), 1'b0), p);
      k = env.key(CLS_DREQ_RX, 0, 0, 16'h300A);
      a = env.insert(k);
      ins_swap = a;
      env.present(SRC_FUP, env.tmpl(keys[2], 4));
      env.present(SRC_RX, a);
      env.step();
      expect_at(p + 9, x_fill(4, CLS_SYNC_TX, ins[2].epoch, ins[2].ts, CNT_SYNC_FOLLOW_UP),
                "fill first");
      expect_at(p + 10, x_none(), "insert second takes the freed entry");
      idle();
      k = env.key(CLS_DREQ_RX, 0, 0, 16'h300C);
      a = env.insert(k);
      send1(SRC_RX, a, p);
      expect_at(p + 8, x_ts_event(EV_STORE_FULL, k, 1'b1, a.epoch, a.ts, CNT_STORE_FULL_OTHER),
                "full after the swap");
      idle();
      k = env.key(CLS_DREQ_RX, 0, 0, 16'h300A);
      a = ins_swap;
      send1(SRC_FUP, env.tmpl(k, 5), p);
      expect_at(p + 8, x_fill(5, CLS_DREQ_RX, a.epoch, a.ts, CNT_DELAY_RESP_SENT),
                "entry of the second insert");
      idle();
    endtask

    // Lookup hits with every correction case, and misses
    task t_lookup();
      gq_key_t k;
      gq_key_t other;
      gq_mreq_t a;
      gq_mreq_t t;
      longint p;
      logic [63:0] c1[$] = '{
          64'd1,
          -64'd5,
          CORR_MAX,
          CORR_MIN,
          64'h4000_0000_0000_0000,
          64'hC000_0000_0000_0000,
          CORR_MAX,
          CORR_MIN,
          64'h0
      };
      logic [63:0] c2[$] = '{
          64'd2,
          64'd3,
          64'd1,
          -64'd1,
          64'h4000_0000_0000_0000,
          64'hC000_0000_0000_0000,
          CORR_MIN,
          CORR_MIN,
          CORR_MAX
      };
      logic [63:0] sum[$] = '{
          64'd3,
          -64'd2,
          CORR_MAX,
          CORR_MIN,
          CORR_MAX,
          CORR_MIN,
          -64'd1,
          CORR_MIN,
          CORR_MAX
      };
      start(ROLE_SLAVE);
      foreach (c1[i]) begin
        gq_mclass_e cls = (i % 2) ? CLS_DREQ_TX : CLS_SYNC_RX;
        k = env.key(cls, i & 1, (i >> 1) & 1, 16'(16'h400 + i));
        a = env.insert(k);
        a.corr = c1[i];
        t = env.lookup(k);
        t.corr = c2[i];
        send1((cls == CLS_SYNC_RX) ? SRC_RX : SRC_TX, a, p);
        idle();
        send1(SRC_RX, t, p);
        expect_at(p + 8, x_meas(
                  (cls == CLS_SYNC_RX) ? MEAS_SYNC : MEAS_DELAY,
                  a.epoch,
                  a.ts,
                  t.body_ts,
                  sum[i],
                  (cls == CLS_SYNC_RX) ? CNT_MATCH_SYNC_RX : CNT_MATCH_DELAY_TX
                  ), $sformatf("lookup corr case %0d", i));
        idle();
        send1(SRC_RX, t, p);
        expect_at(p + 8, x_count(CNT_ORPHAN), "lookup after hit misses");
        idle();
      end

      // Insert and lookup on consecutive cycles
      k = env.key(CLS_SYNC_RX, 1, 1, 16'h500);
      a = env.insert(k);
      t = env.lookup(k);
      send1(SRC_RX, a, p);
      env.present(SRC_RX, t);
      env.step();
      expect_at(p + 9, x_meas(
                MEAS_SYNC, a.epoch, a.ts, t.body_ts, sat_add(a.corr, t.corr), CNT_MATCH_SYNC_RX),
                "lookup right after insert");
      idle();

      // Same sequenceId in another class misses
      k = env.key(CLS_DREQ_TX, 0, 0, 16'h501);
      other = k;
      other.mcls = CLS_SYNC_RX;
      a = env.insert(k);
      send1(SRC_TX, a, p);
      idle();
      send1(SRC_RX, env.lookup(other), p);
      expect_at(p + 8, x_count(CNT_ORPHAN), "lookup of another class misses");
      idle();
      t = env.lookup(k);
      send1(SRC_RX, t, p);
      expect_at(p + 8, x_meas(
                MEAS_DELAY, a.epoch, a.ts, t.body_ts, sat_add(a.corr, t.corr), CNT_MATCH_DELAY_TX),
                "entry still there");
      idle();
    endtask

    // Age-out of timestamps and templates inside the window
    task t_age();
      gq_key_t k;
      gq_mreq_t a;
      gq_mreq_t b;
      longint p;
      longint q;
      int unsigned tick;
      int unsigned limit;
      env.cfg.age_tick  = 16;
      env.cfg.age_limit = 3;
      start(ROLE_MASTER);
      tick = 16;
      limit = 3;

      // Timestamp and template of the master classes, one age tick apart
      k = env.key(CLS_SYNC_TX, 0, 0, 16'd600);
      a = env.insert(k);
      send1(SRC_TX, a, p);
      expect_age(p, tick, limit, x_ts_event(EV_TIMEOUT, k, 1'b1, a.epoch, a.ts, CNT_SYNC_TIMEOUT),
                 "SYNC_TX timestamp ages out");
      idle(tick);
      k = env.key(CLS_DREQ_RX, 1, 0, 16'd601);
      a = env.insert(k);
      send1(SRC_RX, a, p);
      expect_age(p, tick, limit, x_ts_event(EV_TIMEOUT, k, 1'b1, a.epoch, a.ts, CNT_TIMEOUT_OTHER),
                 "DREQ_RX timestamp ages out");
      idle(tick);
      k = env.key(CLS_SYNC_TX, 1, 1, 16'd602);
      send1(SRC_FUP, env.tmpl(k, 9), p);
      expect_age(p, tick, limit, x_slot_event(EV_ORPHAN_TEMPLATE, k, 9, CNT_ORPHAN_TEMPLATE),
                 "template ages out");
      idle(100);

      // A duplicate restarts the age
      k = env.key(CLS_SYNC_TX, 0, 1, 16'd603);
      a = env.insert(k);
      b = env.insert(k);
      send1(SRC_TX, a, p);
      idle(19);
      send1(SRC_TX, b, q);
      expect_at(q + 8, x_ts_event(EV_DUPLICATE, k, 1'b1, a.epoch, a.ts, CNT_SYNC_DUPLICATE),
                "dup before age-out");
      expect_age(q, tick, limit, x_ts_event(EV_TIMEOUT, k, 1'b1, b.epoch, b.ts, CNT_SYNC_TIMEOUT),
                 "age restarted by dup");
      idle(100);

      // A template duplicate restarts the age as well
      k = env.key(CLS_DREQ_RX, 0, 1, 16'd605);
      send1(SRC_FUP, env.tmpl(k, 3), p);
      idle(23);
      send1(SRC_FUP, env.tmpl(k, 4), q);
      expect_at(q + 8, x_slot_event(EV_TEMPLATE_DUP, k, 3, CNT_TEMPLATE_DUP),
                "template dup before age-out");
      expect_age(q, tick, limit, x_slot_event(EV_ORPHAN_TEMPLATE, k, 4, CNT_ORPHAN_TEMPLATE),
                 "age restarted by template dup");
      idle(100);

      // A late template waits and ages out as an orphan
      k = env.key(CLS_SYNC_TX, 1, 0, 16'd604);
      a = env.insert(k);
      send1(SRC_TX, a, p);
      idle(limit * tick + 20);
      send1(SRC_FUP, env.tmpl(k, 10), q);
      expect_at(q + 8, x_none(), "late template allocates");
      expect_age(q, tick, limit, x_slot_event(EV_ORPHAN_TEMPLATE, k, 10, CNT_ORPHAN_TEMPLATE),
                 "late template ages out");
      idle(100);

      // Eight timestamps expire together and leave one at a time
      for (int i = 0; i < 8; i++) begin
        env.present(SRC_TX, env.insert(env.key(CLS_SYNC_TX, i & 1, 0, 16'(16'd610 + i))));
        env.step();
      end
      idle(120);

      // A template issued one cycle before the earliest age-out completes
      k = env.key(CLS_DREQ_RX, 0, 0, 16'd620);
      a = env.insert(k);
      send1(SRC_RX, a, p);
      idle((limit - 1) * tick + AGE_FIRST - 2);
      send1(SRC_FUP, env.tmpl(k, 11), q);
      expect_at(q + 8, x_fill(11, CLS_DREQ_RX, a.epoch, a.ts, CNT_DELAY_RESP_SENT),
                "fill before age-out");
      idle(100);

      // A long limit across the wrap of the 8-bit age counter
      set_age(2, 200);
      idle(20);
      tick  = 2;
      limit = 200;
      for (int i = 0; i < 8; i++) begin
        k = env.key(CLS_SYNC_TX, 0, i & 1, 16'(16'd640 + i));
        a = env.insert(k);
        send1(SRC_TX, a, p);
        expect_age(p, tick, limit, x_ts_event(EV_TIMEOUT, k, 1'b1, a.epoch, a.ts, CNT_SYNC_TIMEOUT),
                   $sformatf("long limit entry %0d", i));
        idle(90);
      end
      idle(500);

      // A tick of one cycle
      set_age(1, 5);
      idle(20);
      for (int i = 0; i < 4; i++) begin
        k = env.key(CLS_DREQ_RX, 1, i & 1, 16'(16'd650 + i));
        a = env.insert(k);
        send1(SRC_RX, a, p);
        expect_age(p, 1, 5, x_ts_event(EV_TIMEOUT, k, 1'b1, a.epoch, a.ts, CNT_TIMEOUT_OTHER),
                   $sformatf("tick 1 entry %0d", i));
        idle(30 + i);
      end
      idle(40);

      // Age-out disabled by a zero limit or tick
      for (int z = 0; z < 2; z++) begin
        set_age(z ? 0 : 4, z ? 2 : 0);
        idle(20);
        k = env.key(CLS_SYNC_TX, 1, 1, 16'(16'd660 + z));
        a = env.insert(k);
        send1(SRC_TX, a, p);
        idle(1500);
        send1(SRC_FUP, env.tmpl(k, 12), q);
        expect_at(q + 8, x_fill(12, CLS_SYNC_TX, a.epoch, a.ts, CNT_SYNC_FOLLOW_UP),
                  "no age-out while disabled");
        idle(20);
      end
      set_age(600_000, 100);
      idle(20);
    endtask

    // Flush on role changes with entries outstanding
    task t_role_change();
      gq_key_t k;
      gq_mreq_t a;
      longint p;
      longint r;
      int unsigned n;
      start(ROLE_MASTER);

      // Timestamps and templates of both master classes
      for (int i = 0; i < 6; i++) begin
        env.present(SRC_TX, env.insert(env.key(CLS_SYNC_TX, i & 1, 0, 16'(16'd700 + i))));
        env.present(SRC_RX, env.insert(env.key(CLS_DREQ_RX, 0, i & 1, 16'(16'd710 + i))));
        env.present(SRC_FUP, env.tmpl(
                    env.key(
                        (i % 2) ? CLS_DREQ_RX : CLS_SYNC_TX, 1, 1, 16'(16'd720 + i)
                    ),
                    env.lowest_free_slot()
                    ));
        env.step();
        env.step();
      end
      idle(20);
      n = sb.best().model.entries.num();
      gq_report::check(n == 18, $sformatf(
                       "model holds %0d entries before the role change, not 18", n));

      // Change to slave with nothing waiting: first flush at r + 9, and the
      // flush outcome k no later than r + 9 + 3 + 4k
      env.cfg.role = ROLE_SLAVE;
      env.step();
      r = env.cyc;
      idle(9 + AGE_WAIT + AGE_TURN * n + 10);
      gq_report::check(sb.best().model.entries.num() == 0, "entries left after the flush to slave");
      gq_report::check(sb.best().flushes == n, $sformatf(
                       "%0d flushes for %0d entries", sb.best().flushes, n));
      gq_report::check(
          sb.first_age_outcome(r) == r + 9, $sformatf(
          "first flush outcome in cycle %0d, role changed in cycle %0d", sb.first_age_outcome(r), r
          ));
      for (int i = 0; i < n; i++) begin
        longint due = r + 9 + AGE_WAIT + AGE_TURN * i;
        gq_report::check(
            sb.nth_age_outcome(r, i) > 0 && sb.nth_age_outcome(r, i) <= due, $sformatf(
            "flush outcome %0d in cycle %0d, due by %0d", i, sb.nth_age_outcome(r, i), due));
      end

      // Slave classes stay, a master class written now is flushed
      for (int i = 0; i < 4; i++) begin
        env.present(SRC_RX, env.insert(env.key(CLS_SYNC_RX, i & 1, 1, 16'(16'd730 + i))));
        env.present(SRC_TX, env.insert(env.key(CLS_DREQ_TX, 1, i & 1, 16'(16'd740 + i))));
        env.step();
        env.step();
      end
      k = env.key(CLS_SYNC_TX, 0, 0, 16'd750);
      a = env.insert(k);
      send1(SRC_TX, a, p);
      sb.expect_at(p + 1 + FLUSH_AFTER_ALLOC + OUTCOME_LAT,
                   p + 1 + LATE_FLUSH + AGE_WAIT + OUTCOME_LAT, x_ts_event(
                   EV_TIMEOUT, k, 1'b1, a.epoch, a.ts, CNT_SYNC_TIMEOUT),
                   "SYNC_TX written under slave is flushed");
      idle(LATE_FLUSH + 20);
      gq_report::check(sb.best().model.entries.num() == 8, $sformatf(
                       "model holds %0d slave entries, not 8", sb.best().model.entries.num()));

      // Passive flushes the slave classes with traffic waiting
      env.cfg.role = ROLE_PASSIVE;
      for (int i = 0; i < 6; i++) begin
        env.present(SRC_RX, env.lookup(env.key(CLS_SYNC_RX, 0, 0, 16'(16'd760 + i))));
        env.step();
      end
      idle(80);
      gq_report::check(sb.best().model.entries.num() == 0,
                       "entries left after the flush to passive");

      // Flush an entry allocated d cycles before a change from slave to
      // master. It never comes before max(i + 13, r + 9), and exactly in
      // r + 9 once the entry is old enough.
      env.cfg.role = ROLE_SLAVE;
      idle(20);
      for (int d = -3; d <= 9; d++) begin
        gq_key_t  kd = env.key(CLS_DREQ_TX, d & 1, 0, 16'(16'd780 + d));
        gq_key_t  ks = env.key(CLS_SYNC_RX, 0, d & 1, 16'(16'd790 + d));
        gq_mreq_t ad = env.insert(kd);
        gq_mreq_t as = env.insert(ks);
        longint   i;
        longint   lo;
        longint   hi;
        for (int c = -12; c <= 10; c++) begin
          if (c == -d - 1) env.present((d & 1) ? SRC_RX : SRC_TX, (d & 1) ? as : ad);
          if (c == 0) env.cfg.role = ROLE_MASTER;
          env.step();
          if (c == -d - 1) i = env.cyc + 1;
          if (c == 0) r = env.cyc;

          // Expect the flush as soon as both cycles are known
          if (c == ((d < 0) ? -d - 1 : 0)) begin
            lo = (i + 13 > r + 9) ? i + 13 : r + 9;
            hi = (i + FLUSH_AFTER_ALLOC <= r + FLUSH_AFTER_ROLE) ? r + 9 :
                i + LATE_FLUSH + AGE_WAIT + OUTCOME_LAT;
            if (d & 1)
              sb.expect_at(lo, hi, x_ts_event(
                           EV_TIMEOUT, ks, 1'b1, as.epoch, as.ts, CNT_TIMEOUT_OTHER), $sformatf(
                           "SYNC_RX allocated %0d cycles before the change", d));
            else
              sb.expect_at(lo, hi, x_ts_event(
                           EV_TIMEOUT, kd, 1'b1, ad.epoch, ad.ts, CNT_TIMEOUT_OTHER), $sformatf(
                           "DREQ_TX allocated %0d cycles before the change", d));
          end
        end
        idle(LATE_FLUSH + 20);
        env.cfg.role = ROLE_SLAVE;
        idle(20);
      end

      // Change the role again while flushes stream out. Requests chosen before
      // the change do nothing, so no flush shows in r + 8 and the first flush
      // under the new role shows in r + 9.
      sb.keep_log = 1'b1;
      for (int i = 0; i < 16; i++) begin
        env.present(SRC_RX, env.insert(env.key(CLS_SYNC_RX, i & 1, 0, 16'(16'd800 + i))));
        env.present(SRC_TX, env.insert(env.key(CLS_DREQ_TX, 0, i & 1, 16'(16'd820 + i))));
        env.steps(4);
      end
      idle(20);
      env.cfg.role = ROLE_PASSIVE;
      env.step();
      r = env.cyc;
      idle(13);
      env.cfg.role = ROLE_DISABLED;
      env.step();
      p = env.cyc;
      idle(100);
      gq_report::check(sb.first_age_outcome(r) == r + 9, $sformatf(
                       "first flush outcome in cycle %0d, role changed to passive in cycle %0d",
                       sb.first_age_outcome(
                           r
                       ),
                       r
                       ));
      gq_report::check(!sb.out_log.exists(p + 8), $sformatf(
                       "flush outcome in cycle %0d, one cycle before the first flush after the change to disabled in cycle %0d:%s",
                       p + 8,
                       p,
                       sb.out_log.exists(
                           p + 8
                       ) ? outcome_text(
                           sb.out_log[p+8]
                       ) : ""
                       ));
      gq_report::check(sb.out_log.exists(p + 9), $sformatf(
                       "no flush outcome in cycle %0d, the first after the change to disabled in cycle %0d",
                       p + 9,
                       p
                       ));
      gq_report::check(sb.best().model.entries.num() == 0,
                       "entries left after the flush to disabled");
      sb.keep_log = 1'b0;
      sb.out_log.delete();
      env.cfg.role = ROLE_PASSIVE;
      idle(20);

      // Change back to master while requests are in flight
      for (int i = 0; i < 16; i++) begin
        if (i == 6) env.cfg.role = ROLE_MASTER;
        env.rand_cycle(role_profile());
        env.step();
      end
      idle(60);
      for (int i = 0; i < 16; i++) begin
        if (i == 5) env.cfg.role = ROLE_SLAVE;
        env.rand_cycle(role_profile());
        env.step();
      end
      idle(60);
    endtask

    function gq_match_profile role_profile();
      gq_match_profile p = new();
      p.rate  = '{70, 70, 70};
      p.w_rx  = '{25, 25, 25, 25};
      p.w_tx  = '{60, 10, 30};
      p.w_fup = '{50, 50};
      p.reuse = 40;
      p.seqs  = '{16'hFFFF, 16'h0000, 16'h0001};
      return p;
    endfunction

    // Reset in mid-traffic, then requests in the first cycle after it
    task t_reset();
      gq_match_profile prof = master_profile();
      gq_key_t k;
      gq_key_t ks;
      gq_mreq_t a;
      longint p;
      start(ROLE_MASTER);
      for (int round = 0; round < 4; round++) begin
        int unsigned len = (round == 0) ? 1 : 1 + rnd_below(6);

        // Traffic with one known timestamp and template left in the store
        for (int i = 0; i < 600; i++) begin
          env.rand_cycle(prof);
          env.step();
        end
        idle(4);
        ks = env.key(CLS_SYNC_TX, 0, 0, 16'(16'h7000 + round));
        k  = env.key(CLS_DREQ_RX, 1, 1, 16'(16'h7100 + round));
        send1(SRC_TX, env.insert(ks), p);
        send1(SRC_RX, env.insert(k), p);
        for (int i = 0; i < 5; i++) begin
          env.rand_cycle(prof);
          env.step();
        end

        // Requests during reset are lost
        env.rst_n = 1'b0;
        for (int i = 0; i < len; i++) begin
          env.present(SRC_RX, env.lookup(env.key(CLS_SYNC_RX, 0, 0, 16'd1)));
          env.present(SRC_TX, env.insert(env.key(CLS_SYNC_TX, 0, 0, 16'd2), 1'b0));
          env.step();
        end
        env.rst_n = 1'b1;

        // First cycle after reset: the store is empty and accepts requests
        env.present(SRC_TX, env.insert(env.key(CLS_SYNC_TX, 1, 0, 16'(16'h7200 + round)), 1'b0));
        a = env.insert(k);
        env.present(SRC_RX, a);
        env.present(SRC_FUP, env.tmpl(ks, 0));
        env.step();
        p = env.cyc;
        expect_at(p + 8, x_none(), "insert in the first cycle after reset allocates");
        expect_at(p + 9, x_ts_event(
                  EV_TIMEOUT,
                  env.key(
                      CLS_SYNC_TX, 1, 0, 16'(16'h7200 + round)
                  ),
                  1'b0,
                  '0,
                  '0,
                  CNT_SYNC_TIMEOUT
                  ), "egress request in the first cycle after reset");
        expect_at(p + 10, x_none(), "template after reset allocates");
        idle();
        send1(SRC_FUP, env.tmpl(k, 1), p);
        expect_at(p + 8, x_fill(1, CLS_DREQ_RX, a.epoch, a.ts, CNT_DELAY_RESP_SENT),
                  "entry written after reset");
        idle();
      end
      idle(20);
    endtask

    // Round-robin order and outcome latency with same-cycle requests
    task t_arbiter();
      gq_key_t k;
      gq_key_t kt;
      gq_mreq_t a;
      gq_mreq_t t;
      longint p;
      int unsigned slot;
      start(ROLE_SLAVE);

      // After reset ingress goes first: the lookup misses
      k = env.key(CLS_DREQ_TX, 0, 0, 16'd800);
      a = env.insert(k);
      env.present(SRC_RX, env.lookup(k));
      env.present(SRC_TX, a);
      env.step();
      p = env.cyc;
      expect_at(p + 8, x_count(CNT_ORPHAN), "ingress first after reset");
      expect_at(p + 9, x_none(), "egress second allocates");
      idle();
      t = env.lookup(k);
      send1(SRC_RX, t, p);
      expect_at(p + 8, x_meas(
                MEAS_DELAY, a.epoch, a.ts, t.body_ts, sat_add(a.corr, t.corr), CNT_MATCH_DELAY_TX),
                "entry of the egress insert");
      idle();

      // Ingress last: egress goes first and the lookup hits
      send1(SRC_RX, env.lookup(env.key(CLS_DREQ_TX, 0, 0, 16'd801)), p);
      k = env.key(CLS_DREQ_TX, 1, 0, 16'd802);
      a = env.insert(k);
      t = env.lookup(k);
      env.present(SRC_RX, t);
      env.present(SRC_TX, a);
      env.step();
      expect_at(p + 8, x_count(CNT_ORPHAN), "lone lookup");
      expect_at(p + 9, x_none(), "egress first");
      expect_at(p + 10, x_meas(
                MEAS_DELAY, a.epoch, a.ts, t.body_ts, sat_add(a.corr, t.corr), CNT_MATCH_DELAY_TX),
                "ingress second hits");
      idle();

      // Three sources every cycle rotate ingress, egress, engine
      env.cfg.role = ROLE_MASTER;
      idle(20);
      kt   = env.key(CLS_SYNC_TX, 1, 1, 16'd810);
      slot = env.lowest_free_slot();
      send1(SRC_FUP, env.tmpl(kt, slot), p);
      idle();
      for (int i = 0; i < 7; i++) begin
        gq_key_t kr = env.key(CLS_SYNC_RX, 0, 1, 16'(16'd820 + i));
        gq_key_t kx = env.key(CLS_SYNC_TX, 0, 0, 16'(16'd830 + i));
        int unsigned next_slot;
        env.present(SRC_RX, env.lookup(kr));
        env.present(SRC_TX, env.insert(kx, 1'b0));
        next_slot = (slot + 1 + i) % TEMPLATE_SLOTS;
        env.present(SRC_FUP, env.tmpl(kt, next_slot));
        env.step();
        if (i == 0) p = env.cyc;
        expect_at(p + 8 + 3 * i, x_count(CNT_ORPHAN), $sformatf("rotation %0d ingress", i));
        expect_at(p + 9 + 3 * i, x_ts_event(EV_TIMEOUT, kx, 1'b0, '0, '0, CNT_SYNC_TIMEOUT),
                  $sformatf("rotation %0d egress", i));
        expect_at(
            p + 10 + 3 * i, x_slot_event(
            EV_TEMPLATE_DUP, kt, 4'((i == 0) ? slot : (slot + i) % TEMPLATE_SLOTS), CNT_TEMPLATE_DUP
            ), $sformatf("rotation %0d engine", i));
      end
      idle(40);

      // Bursts fill the FIFOs without a loss
      for (int i = 0; i < 9; i++) begin
        env.present(SRC_RX, env.insert(env.key(CLS_DREQ_RX, i & 1, 0, 16'(16'd840 + i))));
        env.present(SRC_TX, env.insert(env.key(CLS_SYNC_TX, 0, i & 1, 16'(16'd850 + i))));
        env.present(SRC_FUP, env.tmpl(
                    env.key(CLS_SYNC_TX, 0, i & 1, 16'(16'd850 + i)), env.lowest_free_slot()));
        env.step();
      end
      idle(60);

      // Engine and egress on one key in one cycle give one fill
      k = env.key(CLS_SYNC_TX, 1, 0, 16'd870);
      a = env.insert(k);
      slot = env.lowest_free_slot();
      env.present(SRC_TX, a);
      env.present(SRC_FUP, env.tmpl(k, slot));
      env.step();
      p = env.cyc;
      expect_at(p + 9, x_fill(4'(slot), CLS_SYNC_TX, a.epoch, a.ts, CNT_SYNC_FOLLOW_UP),
                "one fill for both orders");
      idle(20);
    endtask

    // A flush takes one issue slot, and no other slot goes unused except the
    // allocation and age-out requests chosen for the flushed entry before the
    // flush freed it, which issue within six slots after the flush
    task t_flush_slots();
      longint p;
      longint last_src;
      longint flush;
      int unsigned silent;
      int unsigned stale;
      int unsigned visible;
      gq_event_e kind;
      gq_key_t k;
      start(ROLE_MASTER);
      sb.keep_log = 1'b1;
      for (int round = 0; round < 6; round++) begin
        // An entry of a class that master does not own, then two full queues
        k = env.key(CLS_SYNC_RX, 0, round & 1, 16'(16'h900 + round));
        env.present(SRC_RX, env.insert(k));
        env.present(SRC_TX, env.insert(env.key(CLS_SYNC_TX, 1, 0, 16'(16'h910 + round)), 1'b0));
        env.step();
        p = env.cyc;
        for (int i = 1; i < 9; i++) begin
          env.present(SRC_RX, env.lookup(env.key(CLS_DREQ_TX, 1, 1, 16'(16'h920 + i))));
          env.present(SRC_TX, env.insert(env.key(CLS_SYNC_TX, 1, 0, 16'(16'h930 + i)), 1'b0));
          env.step();
        end
        idle(60);

        // Find the flush and the last source outcome
        last_src = p;
        flush = -1;
        for (longint c = p + 8; c < p + 60; c++) begin
          if (!sb.out_log.exists(c)) continue;
          kind = sb.out_log[c].rec.kind;
          if (sb.out_log[c].count[CNT_ORPHAN] || (sb.out_log[c].evt_valid && kind == EV_TIMEOUT && !sb.out_log[c].rec.ts_valid))
            last_src = c;
          if (sb.out_log[c].evt_valid && kind == EV_TIMEOUT && sb.out_log[c].rec.ts_valid &&
              event_key(
                  sb.out_log[c].rec
              ) == k)
            flush = c;
        end

        // Count unused slots up to the last source outcome
        silent  = 0;
        stale   = 0;
        visible = 0;
        for (longint c = p + 8; c <= last_src; c++) begin
          if (sb.out_log.exists(c)) visible++;
          else if (flush >= 0 && c > flush && c <= flush + STALE_REQUESTS) stale++;
          else silent++;
        end
        gq_report::check(flush >= 0 && visible >= 17 && silent == 1, $sformatf(
                         "round %0d: %0d outcomes, flush in cycle %0d, %0d empty cycles in cycles %0d..%0d besides %0d right after the flush, expected one (the allocation)",
                         round,
                         visible,
                         flush,
                         silent,
                         p + 8,
                         last_src,
                         stale
                         ));
        idle(20);
      end
    endtask

    // A flush of a freed entry must not hit the entry written after it
    task t_stale_flush();
      gq_key_t kr;
      gq_key_t kx;
      gq_key_t kt;
      gq_mreq_t a;
      longint p;
      int slot;
      int trial = 0;
      gq_event_e kind;
      start(ROLE_MASTER);
      sb.keep_log = 1'b1;
      kt = env.key(CLS_DREQ_RX, 1, 1, 16'hDFF);

      // Leave one free entry so that the insert must reuse the freed one
      send1(SRC_FUP, env.tmpl(kt, env.lowest_free_slot()), p);
      for (int i = 0; i < 62; i++) begin
        env.present(SRC_TX, env.insert(env.key(CLS_SYNC_TX, 1, 0, 16'(16'hC00 + i))));
        env.steps(4);
      end
      idle(20);
      gq_report::check(sb.best().model.entries.num() == 63, $sformatf(
                       "model holds %0d entries, not 63", sb.best().model.entries.num()));
      for (int gap = 1; gap <= 4; gap++) begin
        for (int shift = -1; shift <= 2; shift++) begin
          for (int busy = 0; busy < 2; busy++) begin
            for (int lead = 0; lead < 3; lead++) begin
              kr = env.key(CLS_SYNC_RX, trial & 1, lead & 1, 16'(16'hD00 + trial));
              kx = env.key(CLS_SYNC_TX, lead & 1, trial & 1, 16'(16'hE00 + trial));
              a  = env.insert(kx);
              trial++;

              // Keep the sources busy so that the age-out logic waits for its turn
              for (int i = 0; i < 9; i++) begin
                int k = i - lead;
                if (k == 0) env.present(SRC_RX, env.insert(kr));
                else if (k == gap) env.present(SRC_RX, env.lookup(kr));
                else if (k > 0)
                  env.present(SRC_RX, env.lookup(env.key(CLS_DREQ_TX, 0, 0, 16'(16'hDF0 + i))));
                if (k == gap + shift) env.present(SRC_TX, a);
                else env.present(SRC_TX, env.insert(env.key(CLS_SYNC_TX, 0, 1, 16'hDFE), 1'b0));
                slot = env.lowest_free_slot();
                if (busy && slot >= 0) env.present(SRC_FUP, env.tmpl(kt, slot));
                env.step();
              end
              idle(40);

              // Master owns SYNC_TX, so its timestamp never times out
              foreach (sb.out_log[c]) begin
                kind = sb.out_log[c].rec.kind;
                gq_report::check(
                    !(sb.out_log[c].evt_valid && kind == EV_TIMEOUT && sb.out_log[c].rec.ts_valid &&
                                   sb.out_log[c].rec.ts == a.ts),
                    $sformatf(
                    "gap %0d shift %0d busy %0d lead %0d: SYNC_TX timestamp of %s flushed in cycle %0d",
                    gap,
                    shift,
                    busy,
                    lead,
                    key_text(
                        kx
                    ),
                    c
                    ));
              end
              sb.out_log.delete();

              // Write the SYNC_TX key again and complete it to keep 63 entries
              send1(SRC_TX, env.insert(kx), p);
              slot = env.lowest_free_slot();
              send1(SRC_FUP, env.tmpl(kx, slot), p);
              idle(20);
              gq_report::check(sb.best().model.entries.num() == 63, $sformatf(
                               "model holds %0d entries after trial %0d, not 63",
                               sb.best().model.entries.num(),
                               trial
                               ));
            end
          end
        end
      end
    endtask

    // Change the role while flushes of one class stream out with sources
    // waiting, to a role that owns that class and nothing else in the store.
    // Age-out requests issued before the change still act, and nothing is
    // flushable after it.
    task t_role_flush();
      int unsigned seq = 0;
      start(ROLE_MASTER);
      for (int dir = 0; dir < 2; dir++) begin
        for (int phase = 0; phase < 12; phase++) begin
          gq_role_e   stream_role = dir ? ROLE_SLAVE : ROLE_MASTER;
          gq_role_e   keep_role = dir ? ROLE_MASTER : ROLE_SLAVE;
          gq_mclass_e cls = dir ? CLS_DREQ_RX : CLS_SYNC_RX;
          env.cfg.role = stream_role;
          idle(20);

          // Stream, change the role, and keep the traffic going
          for (int i = 0; i < 60 + phase; i++) begin
            if (i == 40 + phase) env.cfg.role = keep_role;
            if (env.can_present(SRC_RX))
              env.present(SRC_RX, env.insert(env.key(cls, i & 1, phase & 1, 16'(seq++))));
            if (env.can_present(SRC_TX))
              env.present(SRC_TX, env.insert(env.key(CLS_SYNC_TX, 1, i & 1, 16'(seq++)), 1'b0));
            env.step();
          end
          idle(40);

          // Flush what the new role kept, with nothing waiting
          env.cfg.role = ROLE_PASSIVE;
          idle(20 + 4 * sb.best().model.entries.num());
          gq_report::check(sb.best().model.entries.num() == 0, $sformatf(
                           "direction %0d phase %0d: entries left after the flush", dir, phase));
        end
      end
    endtask

    // Present n slave-class timestamps, two every other cycle
    task fill_slave(int unsigned n, int unsigned base);
      for (int unsigned i = 0; i < n; i += 2) begin
        env.present(SRC_RX, env.insert(env.key(CLS_SYNC_RX, i & 1, 0, 16'(base + i))));
        env.present(SRC_TX, env.insert(env.key(CLS_DREQ_TX, 0, i & 1, 16'(base + i + 1))));
        env.steps(2);
      end
    endtask

    // Check that n age-out or flush outcomes from cycle first on are back to back
    function void check_rate(longint from, longint first, int unsigned n, string what);
      gq_report::check(sb.first_age_outcome(from) == first, $sformatf(
                       "%s: first outcome in cycle %0d, due in cycle %0d", what,
                       sb.first_age_outcome(from), first));
      for (int unsigned k = 0; k < n; k++) begin
        gq_report::check(sb.nth_age_outcome(from, k) == first + k, $sformatf(
                         "%s: outcome %0d in cycle %0d, due in cycle %0d", what, k,
                         sb.nth_age_outcome(from, k), first + k));
      end
    endfunction

    // Flushes and age-outs leave one per cycle when nothing else waits, also
    // after a reset that cut a flush stream with aged entries outstanding
    task t_flush_rate();
      longint r;
      longint p;
      int unsigned n;
      env.cfg.age_tick  = 64;
      env.cfg.age_limit = 2;
      start(ROLE_SLAVE);

      // Flush a full stream on an idle store
      fill_slave(24, 16'h0100);
      idle(20);
      n = sb.best().model.entries.num();
      gq_report::check(n == 24, $sformatf("model holds %0d entries before the flush, not 24", n));
      env.cfg.role = ROLE_MASTER;
      env.step();
      r = env.cyc;
      idle(n + 20);
      check_rate(r, r + 9, n, "flush on an idle store");
      gq_report::check(sb.best().model.entries.num() == 0, "entries left after the flush");

      // Let entries age out, then reset while the flush of the rest streams
      env.cfg.role = ROLE_SLAVE;
      idle(20);
      fill_slave(16, 16'h0200);
      idle(200);
      fill_slave(16, 16'h0300);
      idle(20);
      env.cfg.role = ROLE_MASTER;
      env.steps(12);
      env.rst_n = 1'b0;
      env.steps(2);
      env.rst_n = 1'b1;
      env.cfg.role = ROLE_SLAVE;

      // Refill from the first cycle after reset. The age period restarts at
      // reset, so every entry expires at the same tick and they leave back to back.
      p = env.cyc;
      fill_slave(20, 16'h0400);
      idle(12);
      gq_report::check(sb.best().model.entries.num() == 20, $sformatf(
                       "model holds %0d entries after the reset, not 20",
                       sb.best().model.entries.num()));
      idle(200);
      check_rate(p, sb.first_age_outcome(p), 20, "age-out after a reset");
      gq_report::check(sb.best().model.entries.num() == 0, "entries left after the age-out");

      // Flush a full stream again after the reset
      fill_slave(20, 16'h0500);
      idle(20);
      env.cfg.role = ROLE_MASTER;
      env.step();
      r = env.cyc;
      idle(40);
      check_rate(r, r + 9, 20, "flush after a reset");
    endtask

    // Ingress and egress at their request bound while every requester waits
    task t_fifo_bound();
      gq_event_e kind;
      longint traffic_end;
      gq_key_t kt;
      int unsigned n_rx;
      int unsigned n_tx;
      int slot;
      start(ROLE_MASTER);

      // Fill the store with 48 entries that slave role flushes
      for (int i = 0; i < 24; i++) begin
        env.present(SRC_TX, env.insert(env.key(CLS_SYNC_TX, i & 1, 0, 16'(16'hA00 + i))));
        env.present(SRC_RX, env.insert(env.key(CLS_DREQ_RX, i & 1, 1, 16'(16'hA40 + i))));
        env.step();
        env.step();
        env.step();
        env.step();
      end
      idle(20);

      // Change role and keep every source at its limit for 400 cycles
      env.cfg.role = ROLE_SLAVE;
      kt = env.key(CLS_SYNC_TX, 1, 1, 16'hA80);
      n_rx = 0;
      n_tx = 0;
      sb.keep_log = 1'b1;
      for (int i = 0; i < 400; i++) begin
        if (env.can_present(SRC_RX)) begin
          env.present(SRC_RX, env.lookup(env.key(CLS_DREQ_TX, 0, 0, 16'(16'hB00 + n_rx))));
          n_rx++;
        end
        if (env.can_present(SRC_TX)) begin
          env.present(SRC_TX, env.insert(env.key(CLS_SYNC_TX, 0, 1, 16'(16'hC00 + n_tx)), 1'b0));
          n_tx++;
        end
        slot = env.lowest_free_slot();
        if (slot >= 0) env.present(SRC_FUP, env.tmpl(kt, slot));
        env.step();
      end
      gq_report::info($sformatf(
                      "presented %0d ingress and %0d egress requests at the bound", n_rx, n_tx));
      traffic_end = env.cyc;
      idle(100);

      // The template key that keeps getting duplicates is flushed as well
      n_tx = 0;
      foreach (sb.out_log[c]) begin
        kind = sb.out_log[c].rec.kind;
        if (c <= traffic_end && sb.out_log[c].evt_valid && kind == EV_ORPHAN_TEMPLATE && event_key(
                sb.out_log[c].rec
            ) == kt)
          n_tx++;
      end
      gq_report::check(n_tx > 0, $sformatf(
                       "%s never flushed in 400 cycles under slave role while its templates kept coming",
                       key_text(
                           kt
                       )
                       ));
    endtask

    // Keep the ingress and egress FIFOs full of requests whose payload shows
    // in their outcomes, so that many pushes come between a push and its read
    task t_payload_bound();
      gq_key_t kt;
      gq_key_t k_rx[$];
      gq_key_t k_tx[$];
      int unsigned n_rx;
      int unsigned n_tx;
      int unsigned n_meas;
      int unsigned n_ts;
      int slot;
      start(ROLE_SLAVE);
      kt = env.key(CLS_SYNC_TX, 1, 1, 16'hD80);
      n_rx = 0;
      n_tx = 0;
      sb.keep_log = 1'b1;

      // Insert and look up on ingress, insert each key twice on egress
      for (int i = 0; i < 600; i++) begin
        if (env.can_present(SRC_RX)) begin
          if (n_rx % 2 == 0) begin
            k_rx.push_back(env.key(CLS_SYNC_RX, (n_rx / 2) & 1, 0, 16'(16'hD00 + n_rx / 2)));
            env.present(SRC_RX, env.insert(k_rx[$]));
          end else begin
            env.present(SRC_RX, env.lookup(k_rx.pop_front()));
          end
          n_rx++;
        end
        if (env.can_present(SRC_TX)) begin
          if (n_tx % 2 == 0) begin
            k_tx.push_back(env.key(CLS_DREQ_TX, 0, n_tx & 1, 16'(16'hE00 + n_tx / 2)));
          end
          env.present(SRC_TX, env.insert(k_tx[$]));
          n_tx++;
        end
        slot = env.lowest_free_slot();
        if (slot >= 0) env.present(SRC_FUP, env.tmpl(kt, slot));
        env.step();
      end
      gq_report::info($sformatf(
                      "presented %0d ingress and %0d egress requests at the bound", n_rx, n_tx));
      idle(100);

      // Count the outcomes that carry a request payload
      n_meas = 0;
      n_ts   = 0;
      foreach (sb.out_log[c]) begin
        if (sb.out_log[c].meas_valid) n_meas++;
        if (sb.out_log[c].evt_valid && sb.out_log[c].rec.ts_valid) n_ts++;
      end
      gq_report::info($sformatf("%0d measurements and %0d timestamp records", n_meas, n_ts));
      gq_report::check(n_meas > 50 && n_ts > 50, "too few outcomes carry a request payload");
    endtask

    // Random mixes
    function gq_match_profile master_profile();
      gq_match_profile p = new();
      p.rate  = '{60, 60, 60};
      p.w_rx  = '{4, 60, 8, 8};
      p.w_tx  = '{75, 8, 8};
      p.w_fup = '{60, 40};
      p.reuse = 40;
      p.seqs  = '{16'hFFFF, 16'h0000, 16'h0001};
      return p;
    endfunction

    function gq_match_profile slave_profile();
      gq_match_profile p = new();
      p.rate  = '{70, 50, 15};
      p.w_rx  = '{40, 4, 30, 30};
      p.w_tx  = '{8, 3, 60};
      p.w_fup = '{50, 50};
      p.reuse = 40;
      p.seqs  = '{16'hFFFF, 16'h0000, 16'h0001};
      return p;
    endfunction

    function gq_match_profile full_profile();
      gq_match_profile p = new();
      p.rate  = '{50, 60, 40};
      p.w_rx  = '{2, 60, 4, 4};
      p.w_tx  = '{80, 5, 4};
      p.w_fup = '{60, 40};
      p.reuse = 10;
      for (int i = 0; i < 40; i++) p.seqs.push_back(16'(16'hFFF0 + i));
      return p;
    endfunction

    function gq_match_profile mix_profile();
      gq_match_profile p = full_profile();
      p.w_rx  = '{15, 45, 20, 20};
      p.w_tx  = '{70, 5, 25};
      p.reuse = 30;
      return p;
    endfunction

    task t_rand(string kind, int unsigned cycles);
      gq_match_profile prof;
      gq_role_e roles[4] = '{ROLE_MASTER, ROLE_SLAVE, ROLE_PASSIVE, ROLE_DISABLED};
      longint next_change;
      longint next_reset;
      case (kind)
        "slave": prof = slave_profile();
        "roles": prof = role_profile();
        "flush": prof = role_profile();
        "full":  prof = full_profile();
        "mix":   prof = mix_profile();
        default: prof = master_profile();
      endcase
      if (kind == "age") begin
        env.cfg.age_tick = 8;
        env.cfg.age_limit = 4;
        prof.rate = '{35, 35, 30};
        prof.reuse = 25;
      end
      if (kind == "mix") begin
        env.cfg.age_tick  = 32;
        env.cfg.age_limit = 6;
      end
      start((kind == "slave" || kind == "flush") ? ROLE_SLAVE : ROLE_MASTER);
      next_change = env.cyc + 300 + rnd_below(700);
      next_reset  = env.cyc + 1000 + rnd_below(2000);
      for (int unsigned i = 0; i < cycles; i++) begin
        // Change the role now and then
        if ((kind == "roles" || kind == "mix") && env.cyc >= next_change) begin
          env.cfg.role = (rnd_below(3) == 0) ? roles[rnd_below(4)] : roles[rnd_below(2)];
          next_change  = env.cyc + 100 + rnd_below(900);
        end

        // Reset in mid-traffic, requests keep coming
        if (kind == "reset" && env.cyc >= next_reset) begin
          env.rst_n = 1'b0;
          repeat (1 + rnd_below(
              5
          )) begin
            env.rand_cycle(prof);
            env.step();
          end
          env.rst_n  = 1'b1;
          next_reset = env.cyc + 500 + rnd_below(2500);
        end
        env.rand_cycle(prof);
        env.step();
      end
      idle(20);

      // Require that the mix reached the outcomes it is meant for
      case (kind)
        "slave": begin
          require(CNT_MATCH_SYNC_RX);
          require(CNT_MATCH_DELAY_TX);
          require(CNT_ORPHAN);
          require(CNT_DUPLICATE_OTHER);
        end
        "full": begin
          require(CNT_SYNC_STORE_FULL);
          require(CNT_STORE_FULL_OTHER);
          require(CNT_TEMPLATE_DROP);
          require(CNT_SYNC_FOLLOW_UP);
          require(CNT_SYNC_DUPLICATE);
        end
        "age": begin
          require(CNT_SYNC_TIMEOUT);
          require(CNT_TIMEOUT_OTHER);
          require(CNT_ORPHAN_TEMPLATE);
          require(CNT_SYNC_FOLLOW_UP);
        end
        "flush": begin
          require(CNT_MATCH_SYNC_RX);
          require(CNT_MATCH_DELAY_TX);
          require(CNT_ORPHAN_TEMPLATE);
          require(CNT_SYNC_TIMEOUT);
          require(CNT_TIMEOUT_OTHER);
          require(CNT_TEMPLATE_DUP);
        end
        "mix": begin
          require(CNT_SYNC_STORE_FULL);
          require(CNT_TEMPLATE_DROP);
          require(CNT_SYNC_TIMEOUT);
          require(CNT_ORPHAN_TEMPLATE);
          require(CNT_SYNC_FOLLOW_UP);
          require(CNT_MATCH_SYNC_RX);
          require(CNT_MATCH_DELAY_TX);
        end
        "roles": begin
          require(CNT_SYNC_FOLLOW_UP);
          require(CNT_MATCH_SYNC_RX);
          require(CNT_MATCH_DELAY_TX);
          require(CNT_ORPHAN_TEMPLATE);
          require(CNT_SYNC_TIMEOUT);
        end
        default: begin
          require(CNT_SYNC_FOLLOW_UP);
          require(CNT_DELAY_RESP_SENT);
          require(CNT_SYNC_DUPLICATE);
          require(CNT_DUPLICATE_OTHER);
          require(CNT_TEMPLATE_DUP);
          require(CNT_SYNC_TIMEOUT);
        end
      endcase
    endtask

    function void require(gq_counter_e c);
      gq_match_hyp h = sb.best();
      gq_report::check(h.model.count[c] > 0, $sformatf("the random mix never reached %s", c.name()
                       ));
    endfunction
  endclass

endpackage

module gq_match_unit_tb;
  import gq_pkg::*;
  import gq_tb_pkg::*;
  import gq_match_unit_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  logic clk = 1'b0;

  always #0.8335 clk = ~clk;

  gq_match_unit_vif tb (.clk(clk));
  gq_cfg_if cfg_bus ();
  gq_mreq_if rx_req ();
  gq_mreq_if tx_req ();
  gq_mreq_if fup_req ();
  gq_job_if job ();
  gq_meas_if meas ();
  gq_evt_if evt ();

  assign cfg_bus.cfg = tb.cfg;
  assign rx_req.valid = tb.rx_valid;
  assign rx_req.req = tb.rx_req;
  assign tx_req.valid = tb.tx_valid;
  assign tx_req.req = tb.tx_req;
  assign fup_req.valid = tb.fup_valid;
  assign fup_req.req = tb.fup_req;
  assign tb.job_valid = job.valid;
  assign tb.job = job.job;
  assign tb.meas_valid = meas.valid;
  assign tb.meas = meas.meas;
  assign tb.evt_valid = evt.valid;
  assign tb.evt_rec = evt.event_rec;
  assign tb.evt_count = evt.count;

  gq_match u_dut (
      .clk    (clk),
      .rst_n  (tb.rst_n),
      .cfg    (cfg_bus.unit),
      .rx_req (rx_req.store),
      .tx_req (tx_req.store),
      .fup_req(fup_req.store),
      .job    (job.store),
      .meas   (meas.store),
      .evt    (evt.src)
  );

  initial begin
    string test;
    int unsigned seed;
    gq_match_env env;
    gq_match_tests tests;
    if (!$value$plusargs("TEST=%s", test)) test = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("MAX_ERRORS=%d", gq_report::max_errors));
    void'($urandom(seed));
    gq_report::info($sformatf("test %s seed %0d", test, seed));
    env = new(tb);
    env.init_signals();
    tests = new(env, test);
    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        gq_report::error($sformatf("watchdog: test still running after %0d cycles", WATCHDOG_CYCLES
                         ));
        gq_report::finish(test);
      end
    join_none
    tests.run();
    gq_report::finish(test);
  end

endmodule
