// Port transaction model

package gq_port_model_pkg;
  import gq_pkg::*;
  import gq_tb_pkg::*;
  import gq_frame_pkg::*;

  // Local time as seen on tod_* in one cycle
  typedef struct {
    bit          valid;
    logic [3:0]  epoch;
    logic [47:0] sec;
    logic [29:0] ns;
    logic [31:0] frac;
  } gq_tod_sample_t;

  // Configuration mirror, written through the same calls that write APB
  class gq_cfg_model;
    gq_role_e        role       = ROLE_DISABLED;
    bit              drive_en   = 0;
    bit              servo_en   = 0;
    bit              hw_fup_en  = 0;
    logic     [79:0] port_id    = '0;
    logic     [79:0] parent_id  = '0;
    logic     [ 7:0] domain     = '0;
    logic     [31:0] rx_latency = '0;
    logic     [31:0] tx_latency = '0;
    logic     [63:0] delay_asym = '0;
    logic     [19:0] lane_time  = 20'hA3D7;
    logic     [ 7:0] age_limit  = 8'd100;
    logic     [31:0] age_tick   = 32'd600000;
  endclass

  localparam longint NEVER = 64'sh7FFF_FFFF_FFFF_FFFF;

  // Cycles from a template beat on tx_in to the engine, and on to a store outcome. The
  // specification leaves both open, so these are generous bounds, and a slot whose state
  // changes inside them is not predicted.
  localparam int unsigned TPL_PATH_MAX = 2 * D_TX;
  localparam int unsigned STORE_PATH_MAX = TPL_PATH_MAX + 32;
  localparam int unsigned FLUSH_MAX = 4 * STORE_ENTRIES + 64;

  // Template held by the engine
  class gq_tmpl_model;
    gq_bytes_t  data;
    gq_pm_t     pm;
    gq_key_t    key;
    gq_mclass_e mcls;
    longint     accepted;
    // slot, or -1 when the model cannot tell which slot the engine chose
    int         slot      = -1;
    // store entry time while it waits there, and the earliest cycle of its release
    longint     stored_at = -1;
    longint     free_lo   = NEVER;
  endclass

  typedef enum {
    SLOT_FREE,
    SLOT_BUSY,
    SLOT_MAYBE
  } gq_slot_state_e;

  // One match store entry
  class gq_entry_model;
    gq_key_t             key;
    bit                  is_tmpl;
    bit                  ts_valid;
    logic         [ 3:0] epoch;
    gq_ts_t              ts;
    logic         [63:0] corr;
    longint              written;
    gq_tmpl_model        tmpl;
    // cycle in which its writing request was presented, and the last issue that chose it
    longint              presented = -1;
    longint              picked    = -NEVER;
  endclass

  // Expected event record and the fields that are checked
  class gq_event_exp;
    gq_event_t ev;
    logic [EVENT_W-1:0] mask;
    string why;
  endclass

  // Expected frame on tx_out
  class gq_tx_exp;
    gq_bytes_t           data;
    bit                  err;
    bit                  ts_req;
    bit                  injected;
    gq_tmpl_model        tmpl;
    gq_ts_t              fill_ts;
    longint              in_cycle  [$];
    bit                  gap_free;
    string               name;
    logic         [63:0] base_corr;
    longint              job_cycle;
  endclass

  // Ingress frame while it passes the model
  class gq_rx_ctx;
    gq_bytes_t             data;
    bit                    cap_valid;
    logic            [3:0] epoch;
    gq_ts_t                ts;
    bit                    mac_err;
    bit                    done;
    gq_rx_out_user_t       user;
    string                 name;
  endclass

  class gq_rx_beat;
    longint                       enter;
    logic            [DATA_W-1:0] data;
    logic            [KEEP_W-1:0] keep;
    bit                           first;
    bit                           last;
    int unsigned                  index;
    gq_rx_ctx                     ctx;
    // set when the beat is written into the buffer
    bit                           cut;
    bit                           cls_unchecked;
    gq_rx_out_user_t              user;
  endclass

  // Ingress frame whose match request waits for its configuration reads
  class gq_rx_request;
    gq_pm_t             p;
    logic        [ 3:0] epoch;
    gq_ts_t             ts;
    longint             last;
    bit                 ident_read;
    logic        [ 7:0] domain;
    logic        [79:0] parent_id;
    logic        [79:0] port_id;
  endclass

  localparam int unsigned RX_BUF_BEATS = 64;
  localparam int unsigned RX_BUF_FRAMES = 32;

  // Ingress buffer, cycle by cycle
  class gq_rx_buffer_model;
    gq_rx_beat pending[$];
    gq_rx_beat buffer[$];
    bit dropping = 0;
    bit first_mark = 1;
    int unsigned overflows = 0;

    // frame limit statistics
    int unsigned frames_full_cycles = 0;
    int unsigned frame_drops = 0;
    int unsigned frame_drops_short = 0;
    int unsigned frame_drop_min_held = RX_BUF_BEATS;

    function void reset();
      pending.delete();
      buffer.delete();
      dropping   = 0;
      first_mark = 1;
    endfunction

    function bit empty();
      return pending.size() == 0 && buffer.size() == 0;
    endfunction

    function gq_rx_out_user_t user_now(gq_rx_ctx ctx, output bit unchecked);
      gq_rx_out_user_t u;
      if (ctx.done) begin
        unchecked = 0;
        return ctx.user;
      end
      begin
        gq_pm_t p = parse_frame(ctx.data);
        u.err = 1'b0;
        u.ts_valid = ctx.cap_valid;
        u.epoch = ctx.epoch;
        u.ts = ctx.ts;
        u.cls = class_of(p);
      end
      unchecked = 1;
      return u;
    endfunction

    function int unsigned ends_held();
      int unsigned ends = 0;
      foreach (buffer[i]) if (buffer[i].last) ends++;
      return ends;
    endfunction

    // Move the beat due in this cycle into the buffer
    function void enter(longint cycle);
      int unsigned held = buffer.size();
      int unsigned ends = ends_held();
      gq_rx_beat   b;
      if (ends >= RX_BUF_FRAMES) frames_full_cycles++;
      if (pending.size() == 0 || pending[0].enter != cycle) return;
      b = pending.pop_front();
      if (b.first) dropping = 0;
      if (dropping) begin
        if (b.last) dropping = 0;
        return;
      end
      if (b.first && held >= RX_BUF_BEATS) begin
        overflows++;
        dropping = !b.last;
        return;
      end

      // discard at the frame limit
      if (b.first && ends >= RX_BUF_FRAMES) begin
        overflows++;
        frame_drops++;
        if (held < RX_BUF_BEATS - 1) frame_drops_short++;
        if (held < frame_drop_min_held) frame_drop_min_held = held;
        dropping = !b.last;
        return;
      end

      if (held >= RX_BUF_BEATS - 1) begin
        overflows++;
        b.cut = 1;
        dropping = !b.last;
        b.user = user_now(b.ctx, b.cls_unchecked);
        b.user.cls = '0;
        b.user.cls.encap = ENCAP_NONE;
        b.cls_unchecked = 0;
        b.user.err = 1'b1;
        b.last = 1;
        first_mark = 0;
        buffer.push_back(b);
        return;
      end
      if (b.last) begin
        b.user = b.ctx.user;
        b.user.err |= first_mark;
        first_mark = 0;
      end else begin
        b.user = '0;
      end
      buffer.push_back(b);
    endfunction
  endclass

  // Port model: classification, capture, store, engine and counters
  class gq_port_model;
    gq_cfg_model cfg;
    gq_rx_buffer_model rxb;
    longint counters[CNT_N];
    gq_entry_model store[$];
    gq_event_exp events[$];
    gq_tx_exp pass_q[$];
    gq_tx_exp inj_q[$];
    int unsigned slots_used = 0;
    bit tx_resync = 1;
    bit tx_first_out = 1;
    bit rx_resync = 1;
    logic [STATUS_W-1:0] sticky = '0;
    int unsigned ambiguous = 0;
    int unsigned sync_sent = 0;
    gq_rx_ctx rx_cur;
    gq_rx_request rx_requests[$];

    // template slots: owner, or the window in which the last owner released it
    gq_tmpl_model slot_owner[TEMPLATE_SLOTS];
    longint slot_free_lo[TEMPLATE_SLOTS];
    longint slot_free_hi[TEMPLATE_SLOTS];
    int unsigned slot_unknown = 0;
    longint unknown_free_hi = -1;
    int unsigned slot_predicted = 0;
    int unsigned slot_unpredicted = 0;
    int unsigned slot_events = 0;

    // template whose slot choice the test settles once it has seen the outcome
    bit hold_next_template = 0;
    gq_frame held_frame = null;
    longint held_at = -1;

    function new();
      cfg = new();
      rxb = new();
      reset();
    endfunction

    function void reset();
      cfg = new();
      rxb.reset();
      foreach (counters[i]) counters[i] = 0;
      store.delete();
      events.delete();
      pass_q.delete();
      inj_q.delete();
      slots_used = 0;
      tx_resync = 1;
      tx_first_out = 1;
      rx_resync = 1;
      sticky = '0;
      rx_cur = null;
      rx_requests.delete();
      foreach (slot_owner[i]) begin
        slot_owner[i]   = null;
        slot_free_lo[i] = -1;
        slot_free_hi[i] = -1;
      end
      slot_unknown = 0;
      unknown_free_hi = -1;
      hold_next_template = 0;
      held_frame = null;
      timed = 0;
      timed_role_cycle.delete();
      timed_role_value.delete();
      timed_clear();
    endfunction

    function void count(gq_counter_e c);
      counters[c]++;
    endfunction

    // Events
    function void add_event(gq_event_e kind, gq_mclass_e mcls, bit ts_valid, logic [3:0] epoch,
                            gq_key_t key, gq_ts_t ts, logic [3:0] msg_type,
                            logic [EVENT_W-1:0] mask, string why, int slot = 0);
      gq_event_exp e = new();
      e.ev = '0;
      if (slot >= 0) e.ev.slot = 4'(slot);
      else mask[EV_SLOT_LSB+:4] = '0;
      e.ev.kind = kind;
      e.ev.mcls = mcls;
      e.ev.ts_valid = ts_valid;
      e.ev.epoch = epoch;
      e.ev.msg_type = msg_type;
      e.ev.domain = key.domain;
      e.ev.seq_id = key.seq_id;
      e.ev.port_id = key.port_id;
      e.ev.ts = ts;
      e.mask = mask;
      e.why = why;
      events.push_back(e);
    endfunction

    // Field positions of an event record
    localparam int unsigned EV_SLOT_LSB = 241;
    localparam int unsigned EV_TS_LSB = 23;

    function logic [EVENT_W-1:0] mask_all_but_slot();
      logic [EVENT_W-1:0] m = '1;
      m[EV_SLOT_LSB+:4] = '0;
      return m;
    endfunction

    // Every field, the slot included, which is zero for records without one
    function logic [EVENT_W-1:0] mask_all();
      return '1;
    endfunction

    function logic [EVENT_W-1:0] mask_kind_only();
      logic [EVENT_W-1:0] m = '0;
      m[EVENT_W-1-:4]  = '1;
      m[EV_TS_LSB-1:0] = '1;
      return m;
    endfunction

    function logic [EVENT_W-1:0] mask_no_ts(logic [EVENT_W-1:0] m);
      m[EV_TS_LSB+:TS_W] = '0;
      return m;
    endfunction

    function void ts_event(gq_event_e kind, gq_entry_model e, bit ts_valid, logic [3:0] epoch,
                           gq_ts_t ts, string why);
      logic [EVENT_W-1:0] m = mask_all();
      if (!ts_valid) m = mask_no_ts(m);
      add_event(kind, e.key.mcls, ts_valid, epoch, e.key, ts, 4'd0, m, why);
    endfunction

    function void tmpl_event(gq_event_e kind, gq_key_t key, string why, int slot);
      add_event(kind, key.mcls, 1'b0, 4'd0, key, '0, 4'd0, mask_all(), why, slot);
      if (slot >= 0) slot_events++;
      if (kind == EV_TEMPLATE_DROP) sticky[ST_TEMPLATE_DROP] = 1;
    endfunction

    // Drop by the engine: the record names the slot, zero when none was free
    function void engine_drop(gq_pm_t p, string why, int slot);
      gq_key_t k = '0;
      k.domain  = p.domain;
      k.seq_id  = p.seq;
      k.port_id = (p.msg_type == MSG_DELAY_RESP) ? p.req_port : p.src_port;
      add_event(EV_TEMPLATE_DROP, CLS_SYNC_TX, 1'b0, 4'd0, k, '0, p.msg_type, mask_all(), why,
                slot);
      if (slot >= 0) slot_events++;
      sticky[ST_TEMPLATE_DROP] = 1;
      count(CNT_TEMPLATE_DROP);
    endfunction

    // Slot state for a choice made at the engine between cycles a and a + TPL_PATH_MAX
    function longint owner_free_lo(gq_tmpl_model t);
      longint lo = t.free_lo;
      if (t.stored_at >= 0 && age_on() && t.stored_at + age_min() < lo)
        lo = t.stored_at + age_min();
      return lo;
    endfunction

    function gq_slot_state_e slot_state(int s, longint a);
      if (slot_owner[s] != null)
        return (owner_free_lo(slot_owner[s]) > a + TPL_PATH_MAX) ? SLOT_BUSY : SLOT_MAYBE;
      if (slot_free_hi[s] < a) return SLOT_FREE;
      if (slot_free_lo[s] > a + TPL_PATH_MAX) return SLOT_BUSY;
      return SLOT_MAYBE;
    endfunction

    // Lowest free slot for a template whose first beat is on tx_in in cycle a: the slot,
    // TEMPLATE_SLOTS when none is free, or -1 when it cannot be told
    function int choose_slot(longint a);
      if (slot_unknown != 0 || unknown_free_hi >= a) return -1;
      for (int s = 0; s < TEMPLATE_SLOTS; s++) begin
        gq_slot_state_e st = slot_state(s, a);
        if (st == SLOT_FREE) return s;
        if (st == SLOT_MAYBE) return -1;
      end
      return TEMPLATE_SLOTS;
    endfunction

    // Release of a template's slot somewhere in cycles lo to hi
    function void slot_release(gq_tmpl_model t, longint lo, longint hi);
      if (t.slot >= 0) begin
        if (slot_owner[t.slot] == t) slot_owner[t.slot] = null;
        slot_free_lo[t.slot] = lo;
        slot_free_hi[t.slot] = hi;
      end else begin
        if (slot_unknown > 0) slot_unknown--;
        if (hi > unknown_free_hi) unknown_free_hi = hi;
      end
      t.stored_at = -1;
    endfunction

    // Age handling
    function bit age_on();
      return cfg.age_tick != 0 && cfg.age_limit != 0;
    endfunction

    function longint age_sure();
      return longint'(cfg.age_limit) * longint'(cfg.age_tick) + 16 + 96;
    endfunction

    function longint age_min();
      return (longint'(cfg.age_limit) - 1) * longint'(cfg.age_tick);
    endfunction

    function bit in_age_window(gq_entry_model e, longint now);
      longint el = now - e.written;
      if (!age_on()) return 0;
      return el >= age_min() && el < age_sure();
    endfunction

    function void expire(gq_entry_model e, string why, longint lo, longint hi);
      if (e.is_tmpl) begin
        tmpl_event(EV_ORPHAN_TEMPLATE, e.key, why, e.tmpl.slot);
        count(CNT_ORPHAN_TEMPLATE);
        slots_used--;
        slot_release(e.tmpl, lo, hi);
      end else begin
        ts_event(EV_TIMEOUT, e, e.ts_valid, e.epoch, e.ts, why);
        if (e.key.mcls == CLS_SYNC_TX) count(CNT_SYNC_TIMEOUT);
        else count(CNT_TIMEOUT_OTHER);
      end
    endfunction

    function void age(longint now);
      if (timed) begin
        timed_advance(now);
        return;
      end
      if (!age_on()) return;
      for (int i = store.size() - 1; i >= 0; i--) begin
        if (now - store[i].written >= age_sure()) begin
          expire(store[i], "age-out", store[i].written + age_min(), store[i].written + age_sure());
          store.delete(i);
        end
      end
    endfunction

    function bit role_owns(gq_role_e role, gq_mclass_e c);
      if (role == ROLE_MASTER) return c inside {CLS_SYNC_TX, CLS_DREQ_RX};
      if (role == ROLE_SLAVE) return c inside {CLS_SYNC_RX, CLS_DREQ_TX};
      return 0;
    endfunction

    function void set_role(gq_role_e role, longint now = 0);
      if (timed) begin
        if (role != cfg.role) begin
          timed_advance(now);
          timed_role_cycle.push_back(now);
          timed_role_value.push_back(role);
        end
        cfg.role = role;
        return;
      end
      if (role != cfg.role) begin
        for (int i = 0; i < store.size(); i++) begin
          if (!role_owns(role, store[i].key.mcls)) begin
            expire(store[i], "role change", now, now + FLUSH_MAX);
            store.delete(i);
            i--;
          end
        end
      end
      cfg.role = role;
    endfunction

    // Age-out logic cycle by cycle. It is exact only while the store serves no other request,
    // with AGE_TICK = 1, and for entries that a role change made flushable.
    bit timed = 0;
    longint tpl_present_delay = -1;
    gq_role_e timed_role0;
    longint timed_role_cycle[$];
    gq_role_e timed_role_value[$];
    longint timed_upto = -1;
    longint timed_last_issue = -NEVER;
    logic [7:0] timed_limit;
    logic [31:0] timed_tick;
    bit timed_slip = 0;
    longint timed_valid_issue[$];
    longint timed_void_issue[$];
    longint timed_out_lo[$];
    longint timed_out_hi[$];
    string timed_out_name[$];

    function void timed_start(longint now);
      if (store.size() != 0) note_ambiguous("exact age-out timing started with entries in the store");
      timed = 1;
      timed_role0 = cfg.role;
      timed_role_cycle.delete();
      timed_role_value.delete();
      timed_upto = now - 4;
      timed_last_issue = -NEVER;
      timed_limit = cfg.age_limit;
      timed_tick = cfg.age_tick;
      timed_slip = 0;
      timed_clear();
    endfunction

    // Forget the issues and outcomes of the last scenario
    function void timed_clear();
      timed_valid_issue.delete();
      timed_void_issue.delete();
      timed_out_lo.delete();
      timed_out_hi.delete();
      timed_out_name.delete();
    endfunction

    function gq_role_e role_at(longint c);
      gq_role_e r = timed_role0;
      foreach (timed_role_cycle[i]) if (timed_role_cycle[i] <= c) r = timed_role_value[i];
      return r;
    endfunction

    function bit role_changes_in(longint first, longint last);
      foreach (timed_role_cycle[i])
      if (timed_role_cycle[i] >= first && timed_role_cycle[i] <= last) return 1;
      return 0;
    endfunction

    // First issue cycle whose entry is chosen under the role of the latest change
    function longint restart_of(longint t);
      longint s = -NEVER + 1;
      foreach (timed_role_cycle[i]) if (timed_role_cycle[i] + 2 <= t) s = timed_role_cycle[i] + 2;
      return s;
    endfunction

    // An entry expires for the request issued p + AGE_LIMIT + 8 with a tick of one cycle, and a
    // flush request acts no earlier than six cycles after the allocation issued in p + 1
    function bit timed_aged(gq_entry_model e, longint t);
      return age_on() && t >= e.presented + longint'(cfg.age_limit) + 8;
    endfunction

    function bit timed_flushable(gq_entry_model e, longint t, gq_role_e chooser);
      return !role_owns(chooser, e.key.mcls) && t >= e.presented + 7;
    endfunction

    // Issue slot t: choose under the role of t - 2, void on a role change from t - 1 to t + 3
    function void timed_issue(longint t);
      longint start = restart_of(t);
      gq_role_e chooser = role_at(t - 2);
      gq_entry_model pick = null;
      int at = -1;
      bit aged;
      string how;
      foreach (store[i]) begin
        gq_entry_model e = store[i];
        if (e.presented < 0 || e.picked >= start || t < e.picked + 6) continue;
        if (!timed_aged(e, t) && !timed_flushable(e, t, chooser)) continue;
        if (pick == null || e.presented < pick.presented) begin
          pick = e;
          at   = i;
        end
      end
      if (pick == null) begin
        timed_slip = 0;
        return;
      end
      aged = timed_aged(pick, t);
      if (aged && cfg.age_tick != 1) note_ambiguous("age-out with AGE_TICK other than 1");
      if (!aged && start < pick.presented + 7)
        note_ambiguous("flush of an entry allocated after the role change");

      // A restart can spend its first slot on an entry that one of the six requests before it
      // freed, which delays the rest of the burst by one cycle
      if (t == start)
        foreach (timed_valid_issue[k])
        if (timed_valid_issue[k] >= t - 6 && timed_valid_issue[k] < t) timed_slip = 1;
      pick.picked = t;
      timed_last_issue = t;
      if (role_changes_in(t - 1, t + 3)) begin
        if (timed_slip) note_ambiguous("role change within a burst that may have lost a slot");
        timed_void_issue.push_back(t);
        return;
      end
      timed_valid_issue.push_back(t);
      timed_out_lo.push_back(t + 7);
      timed_out_hi.push_back(t + 7 + timed_slip);
      if (aged) how = "age-out";
      else how = "flush";
      timed_out_name.push_back($sformatf("%s seq %0d issued in %0d", how, pick.key.seq_id, t));
      expire(pick, how, t + 7, t + 7 + timed_slip);
      store.delete(at);
    endfunction

    // Settle every issue slot whose role window has been seen. A role change of cycle `now`
    // is recorded after this call, so slots up to now - 4 are final.
    function void timed_advance(longint now);
      if (cfg.age_limit != timed_limit || cfg.age_tick != timed_tick) begin
        if (store.size() != 0) note_ambiguous("age settings changed with entries in the store");
        timed_limit = cfg.age_limit;
        timed_tick  = cfg.age_tick;
      end
      for (longint t = timed_upto + 1; t <= now - 4; t++) timed_issue(t);
      if (now - 4 > timed_upto) timed_upto = now - 4;
    endfunction

    // A source request next to age-out requests would move their issue slots
    function void timed_request(longint presented, string what);
      if (!timed) return;
      if (presented < 0) begin
        note_ambiguous({what, " with no known presentation cycle"});
        return;
      end
      if (timed_last_issue >= presented - 8 || role_changes_in(presented - 12, presented + 8))
        note_ambiguous({what, " next to age-out or flush requests"});
      foreach (store[i]) begin
        gq_entry_model e = store[i];
        bit due = age_on() && e.presented + longint'(cfg.age_limit) + 8 <= presented + 8;
        if (due || !role_owns(cfg.role, e.key.mcls))
          note_ambiguous({what, " while an entry waits for its age-out or flush"});
      end
    endfunction

    function int find(gq_key_t key);
      foreach (store[i]) if (store[i].key == key) return i;
      return -1;
    endfunction

    function void note_ambiguous(string what);
      ambiguous++;
      gq_report::error({"test timing puts a request inside an age window: ", what});
    endfunction

    function bit store_full(longint now);
      int unsigned sure = 0;
      int unsigned maybe = 0;
      foreach (store[i]) begin
        if (in_age_window(store[i], now)) maybe++;
        else sure++;
      end
      if (sure + maybe >= STORE_ENTRIES && sure < STORE_ENTRIES) note_ambiguous("store full");
      return sure + maybe >= STORE_ENTRIES;
    endfunction

    // Job from the store: the filled frame that must leave tx_out
    function void job(gq_tmpl_model t, gq_ts_t ts, longint now = 0);
      gq_tx_exp x = new();
      logic signed [65:0] exact;
      logic [79:0] body = {ts.sec, 2'b00, ts.ns};
      if (t.mcls == CLS_SYNC_TX)
        exact = $signed({{2{t.pm.corr[63]}}, t.pm.corr}) + 66'(ts.frac[31:16]);
      else exact = $signed({{2{t.pm.corr[63]}}, t.pm.corr}) - 66'(ts.frac[31:16]);
      x.data = rewrite_ptp(t.data, t.pm, sat64(exact), 1'b1, body);
      x.err = 0;
      x.injected = 1;
      x.tmpl = t;
      x.fill_ts = ts;
      x.gap_free = 1;
      x.job_cycle = now;
      t.free_lo = now;
      t.stored_at = -1;
      x.name = (t.mcls == CLS_SYNC_TX) ? $sformatf("Follow_Up seq %0d", t.key.seq_id) :
          $sformatf("Delay_Resp seq %0d", t.key.seq_id);
      inj_q.push_back(x);
    endfunction

    function void complete(gq_mclass_e c);
      if (c == CLS_SYNC_TX) count(CNT_SYNC_FOLLOW_UP);
      else count(CNT_DELAY_RESP_SENT);
    endfunction

    // Store requests
    function void ts_insert(gq_key_t key, bit ts_valid, logic [3:0] epoch, gq_ts_t ts,
                            logic [63:0] corr, longint now, longint presented = -1);
      int i;
      gq_entry_model e;
      age(now);
      timed_request(presented, "timestamp insert");
      if (!ts_valid) begin
        e = new();
        e.key = key;
        ts_event(EV_TIMEOUT, e, 1'b0, epoch, ts, "insert without valid time");
        if (key.mcls == CLS_SYNC_TX) count(CNT_SYNC_TIMEOUT);
        else count(CNT_TIMEOUT_OTHER);
        return;
      end
      i = find(key);
      if (i >= 0) begin
        if (in_age_window(store[i], now)) note_ambiguous("timestamp insert on an ageing entry");
        e = store[i];
        if (e.is_tmpl) begin
          job(e.tmpl, ts, now);
          complete(key.mcls);
          store.delete(i);
        end else begin
          ts_event(EV_DUPLICATE, e, e.ts_valid, e.epoch, e.ts, "duplicate timestamp");
          if (key.mcls == CLS_SYNC_TX) count(CNT_SYNC_DUPLICATE);
          else count(CNT_DUPLICATE_OTHER);
          e.ts = ts;
          e.ts_valid = ts_valid;
          e.epoch = epoch;
          e.corr = corr;
          e.written = now;
          e.presented = presented;
        end
        return;
      end
      if (store_full(now)) begin
        e = new();
        e.key = key;
        ts_event(EV_STORE_FULL, e, ts_valid, epoch, ts, "store full");
        sticky[ST_STORE_FULL] = 1;
        if (key.mcls == CLS_SYNC_TX) count(CNT_SYNC_STORE_FULL);
        else count(CNT_STORE_FULL_OTHER);
        return;
      end
      e = new();
      e.key = key;
      e.is_tmpl = 0;
      e.ts_valid = ts_valid;
      e.epoch = epoch;
      e.ts = ts;
      e.corr = corr;
      e.written = now;
      e.presented = presented;
      store.push_back(e);
    endfunction

    function void template_req(gq_tmpl_model t, longint now);
      int i;
      gq_entry_model e;
      longint presented = (tpl_present_delay >= 0) ? now + tpl_present_delay : -1;
      age(now);
      timed_request(presented, "template");
      i = find(t.key);
      if (i >= 0) begin
        if (in_age_window(store[i], now)) note_ambiguous("template on an ageing entry");
        e = store[i];
        if (!e.is_tmpl) begin
          job(t, e.ts, now);
          complete(t.key.mcls);
          store.delete(i);
        end else begin
          tmpl_event(EV_TEMPLATE_DUP, t.key, "template duplicate", e.tmpl.slot);
          count(CNT_TEMPLATE_DUP);
          slots_used--;
          slot_release(e.tmpl, now, now + STORE_PATH_MAX);
          e.tmpl = t;
          e.written = now;
          e.presented = presented;
          t.stored_at = now;
        end
        return;
      end
      if (store_full(now)) begin
        tmpl_event(EV_TEMPLATE_DROP, t.key, "template with the store full", t.slot);
        count(CNT_TEMPLATE_DROP);
        slots_used--;
        slot_release(t, now, now + STORE_PATH_MAX);
        return;
      end
      e = new();
      e.key = t.key;
      e.is_tmpl = 1;
      e.tmpl = t;
      e.written = now;
      e.presented = presented;
      t.stored_at = now;
      store.push_back(e);
    endfunction

    function void lookup(gq_key_t key, longint now);
      int i;
      age(now);
      timed_request(now, "lookup");
      i = find(key);
      if (i >= 0 && !store[i].is_tmpl) begin
        if (in_age_window(store[i], now)) note_ambiguous("lookup on an ageing entry");
        if (key.mcls == CLS_SYNC_RX) count(CNT_MATCH_SYNC_RX);
        else count(CNT_MATCH_DELAY_TX);
        store.delete(i);
      end else begin
        count(CNT_ORPHAN);
      end
    endfunction

    // Ingress: a beat transferred on rx_in
    function void rx_beat(longint cycle, logic [DATA_W-1:0] data, logic [KEEP_W-1:0] keep, bit last,
                          gq_rx_in_user_t user, gq_tod_sample_t tod);
      gq_rx_beat b;
      if (user.start) begin
        longint adj;
        rx_resync = 0;
        rx_cur = new();
        rx_cur.name = $sformatf("rx frame at cycle %0d", cycle);
        rx_cur.cap_valid = tod.valid;
        rx_cur.epoch = tod.epoch;
        adj = longint'(user.lane) * longint'(cfg.lane_time) + longint'(user.pcs) -
            longint'(cfg.rx_latency);
        rx_cur.ts = ts_adjust(tod.sec, tod.ns, tod.frac, adj);
      end else if (rx_resync || rx_cur == null) begin
        return;
      end
      append_beat(rx_cur.data, data, keep);
      b = new();
      b.enter = cycle + D_RX;
      b.data = data;
      b.keep = keep;
      b.first = user.start;
      b.last = last;
      b.index = (rx_cur.data.size() - 1) / KEEP_W;
      b.ctx = rx_cur;
      rxb.pending.push_back(b);
      if (last) begin
        rx_cur.mac_err = user.err;
        rx_frame_done(rx_cur, cycle);
        rx_cur = null;
      end
    endfunction

    function void rx_frame_done(gq_rx_ctx c, longint now);
      gq_pm_t p = parse_frame(c.data);
      c.user.err = c.mac_err;
      c.user.ts_valid = c.cap_valid;
      c.user.epoch = c.epoch;
      c.user.ts = c.ts;
      c.user.cls = class_of(p);
      c.done = 1;
      count(CNT_RX_FRAMES);
      if (c.mac_err) begin
        count(CNT_RX_ERRORED);
        return;
      end
      if (p.ptp && p.malformed) begin
        count(CNT_RX_MALFORMED);
        return;
      end
      if (!p.ptp) return;
      count(CNT_RX_PTP);
      case (p.msg_type)
        MSG_SYNC: count(CNT_RX_SYNC);
        MSG_DELAY_REQ: count(CNT_RX_DELAY_REQ);
        MSG_FOLLOW_UP: count(CNT_RX_FOLLOW_UP);
        MSG_DELAY_RESP: count(CNT_RX_DELAY_RESP);
        default: count(CNT_RX_OTHER_PTP);
      endcase
      if (!c.cap_valid) return;
      begin
        gq_rx_request r = new();
        r.p = p;
        r.epoch = c.epoch;
        r.ts = c.ts;
        r.last = now;
        rx_requests.push_back(r);
      end
    endfunction

    // Read the identities PARSE_LAT cycles after the last beat on rx_in, then the role and
    // servo_en D_RX cycles after it, and issue the request
    function void rx_request_step(longint cycle);
      foreach (rx_requests[i]) begin
        gq_rx_request r = rx_requests[i];
        if (!r.ident_read && r.last + PARSE_LAT <= cycle) begin
          r.ident_read = 1;
          r.domain = cfg.domain;
          r.parent_id = cfg.parent_id;
          r.port_id = cfg.port_id;
        end
      end
      while (rx_requests.size() > 0 && rx_requests[0].last + D_RX <= cycle)
        rx_request(rx_requests.pop_front());
    endfunction

    function void rx_request(gq_rx_request r);
      gq_pm_t p = r.p;
      longint now = r.last + D_RX + 1;
      bit from_parent = cfg.role == ROLE_SLAVE && cfg.servo_en && p.domain == r.domain &&
          p.src_port == r.parent_id;
      gq_key_t k;
      k.domain  = p.domain;
      k.seq_id  = p.seq;
      k.port_id = p.src_port;
      case (p.msg_type)
        MSG_SYNC:
        if (from_parent) begin
          k.mcls = CLS_SYNC_RX;
          ts_insert(k, 1'b1, r.epoch, r.ts, p.corr, now, now);
        end
        MSG_DELAY_REQ:
        if (cfg.role == ROLE_MASTER) begin
          k.mcls = CLS_DREQ_RX;
          ts_insert(k, 1'b1, r.epoch, r.ts, p.corr, now, now);
        end
        MSG_FOLLOW_UP:
        if (from_parent) begin
          k.mcls = CLS_SYNC_RX;
          lookup(k, now);
        end
        MSG_DELAY_RESP:
        if (cfg.role == ROLE_SLAVE && cfg.servo_en && p.req_port == r.port_id) begin
          k.mcls = CLS_DREQ_TX;
          k.port_id = p.req_port;
          lookup(k, now);
        end
        default: ;
      endcase
    endfunction

    // Egress: a frame accepted whole on tx_in
    function void tx_in_frame(gq_frame f, longint now);
      gq_pm_t p = parse_frame(f.data);
      if (f.tmpl && hold_next_template) begin
        hold_next_template = 0;
        held_frame = f;
        held_at = now;
        count(CNT_TX_TEMPLATES);
        return;
      end
      if (f.tmpl) begin
        gq_tmpl_model t;
        longint first = (f.beat_cycle.size() > 0) ? f.beat_cycle[0] : now;
        int slot = choose_slot(first);
        bit full = (slot < 0) ? slots_used >= TEMPLATE_SLOTS : slot == TEMPLATE_SLOTS;
        count(CNT_TX_TEMPLATES);
        if (slot >= 0) slot_predicted++;
        else slot_unpredicted++;
        if (full) begin
          engine_drop(p, "template buffer full", (slot < 0) ? -1 : 0);
          return;
        end

        // a dropped template frees its slot in the cycle after its last beat
        if (f.beats() > TEMPLATE_BEATS || f.err || !p.ptp || p.malformed ||
            !(p.msg_type inside {MSG_FOLLOW_UP, MSG_DELAY_RESP})) begin
          engine_drop(p,
                      (f.beats() > TEMPLATE_BEATS) ? "template longer than 8 beats" :
                          "template not a usable Follow_Up or Delay_Resp",
                      slot);
          if (slot >= 0) begin
            slot_free_lo[slot] = now + 1;
            slot_free_hi[slot] = now + 1 + TPL_PATH_MAX;
          end else if (now + 1 + TPL_PATH_MAX > unknown_free_hi) begin
            unknown_free_hi = now + 1 + TPL_PATH_MAX;
          end
          return;
        end
        slots_used++;
        t = new();
        t.slot = slot;
        if (slot >= 0) slot_owner[slot] = t;
        else slot_unknown++;
        t.data = f.data;
        t.pm = p;
        t.accepted = now;
        t.key.domain = p.domain;
        t.key.seq_id = p.seq;
        if (p.msg_type == MSG_FOLLOW_UP) begin
          t.mcls = CLS_SYNC_TX;
          t.key.port_id = p.src_port;
        end else begin
          t.mcls = CLS_DREQ_RX;
          t.key.port_id = p.req_port;
        end
        t.key.mcls = t.mcls;
        template_req(t, now);
        return;
      end
      begin
        gq_tx_exp x = new();
        x.data = f.data;
        if (p.ptp && !p.malformed && p.msg_type == MSG_DELAY_REQ) begin
          logic signed [65:0] exact = $signed(
              {{2{p.corr[63]}}, p.corr}
          ) - $signed(
              {{2{cfg.delay_asym[63]}}, cfg.delay_asym}
          );
          x.data = rewrite_ptp(f.data, p, sat64(exact), 1'b0, '0);
        end
        x.base_corr = p.corr;
        x.err = f.err;
        x.ts_req = f.ts_req;
        x.injected = 0;
        x.in_cycle = f.beat_cycle;
        x.gap_free = f.gap_free;
        x.name = f.name;
        pass_q.push_back(x);
      end
    endfunction

    // Settle the held template: dropped for want of a slot, or written into the given slot
    function void settle_held(bit dropped, int slot);
      gq_pm_t p = parse_frame(held_frame.data);
      gq_tmpl_model t;
      if (dropped) begin
        engine_drop(p, "template with no slot free at its first beat", 0);
        held_frame = null;
        return;
      end
      slots_used++;
      t = new();
      t.slot = slot;
      slot_owner[slot] = t;
      t.data = held_frame.data;
      t.pm = p;
      t.accepted = held_at;
      t.key.domain = p.domain;
      t.key.seq_id = p.seq;
      t.mcls = (p.msg_type == MSG_FOLLOW_UP) ? CLS_SYNC_TX : CLS_DREQ_RX;
      t.key.port_id = (p.msg_type == MSG_FOLLOW_UP) ? p.src_port : p.req_port;
      t.key.mcls = t.mcls;
      template_req(t, held_at);
      held_frame = null;
    endfunction

    // Egress: a frame that left tx_out, with its capture
    function void tx_out_frame(gq_tx_exp x, bit err, gq_tod_sample_t tod, logic [1:0] lane,
                               logic [15:0] pcs, longint now);
      gq_pm_t p = parse_frame(x.data);
      gq_ts_t t;
      bit ts_event_done = 0;
      longint adj = longint'(lane) * longint'(cfg.lane_time) + longint'(pcs) +
          longint'(cfg.tx_latency);
      t = ts_adjust(tod.sec, tod.ns, tod.frac, adj);
      if (x.injected && x.tmpl != null) begin
        slots_used--;
        slot_release(x.tmpl, x.tmpl.free_lo, now - D_TX);
      end
      count(CNT_TX_FRAMES);
      if (err) begin
        count(CNT_TX_ERRORED);
        return;
      end
      if (p.ptp && p.malformed) count(CNT_TX_MALFORMED);
      else if (p.ptp) begin
        count(CNT_TX_PTP);
        if (is_two_step_sync(p)) count(CNT_TX_SYNC);
        else if (p.msg_type == MSG_DELAY_REQ) count(CNT_TX_DELAY_REQ);
        else if (p.msg_type == MSG_FOLLOW_UP) count(CNT_TX_FOLLOW_UP);
        else if (p.msg_type == MSG_DELAY_RESP) count(CNT_TX_DELAY_RESP);
        else count(CNT_TX_OTHER_PTP);
      end
      if (is_two_step_sync(p)) begin
        gq_key_t k;
        sync_sent++;
        k.mcls = CLS_SYNC_TX;
        k.domain = p.domain;
        k.port_id = p.src_port;
        k.seq_id = p.seq;
        if (cfg.role == ROLE_MASTER && cfg.hw_fup_en) begin
          ts_insert(k, tod.valid, tod.epoch, t, p.corr, now, now + CAPTURE_LAT + 1);
        end else begin
          tx_ts_event(p, tod, t);
          count(CNT_SYNC_TX_TIMESTAMP);
          ts_event_done = 1;
        end
      end
      if (p.ptp && !p.malformed && p.msg_type == MSG_DELAY_REQ && cfg.role == ROLE_SLAVE &&
          cfg.servo_en && tod.valid) begin
        gq_key_t k;
        k.mcls = CLS_DREQ_TX;
        k.domain = p.domain;
        k.port_id = p.src_port;
        k.seq_id = p.seq;
        ts_insert(k, 1'b1, tod.epoch, t, p.corr, now, now + CAPTURE_LAT + 1);
      end
      if (x.ts_req && !ts_event_done) tx_ts_event(p, tod, t);
    endfunction

    function void tx_ts_event(gq_pm_t p, gq_tod_sample_t tod, gq_ts_t t);
      gq_key_t k;
      logic [EVENT_W-1:0] m = mask_all();
      k.mcls = CLS_SYNC_TX;
      k.domain = p.domain;
      k.port_id = p.src_port;
      k.seq_id = p.seq;
      if (!tod.valid) m = mask_no_ts(m);
      add_event(EV_TX_TIMESTAMP, CLS_SYNC_TX, tod.valid, tod.epoch, k, t, p.msg_type, m,
                "transmit timestamp");
      count(CNT_TX_TIMESTAMPS);
    endfunction

    // Buffer step of one cycle on the ingress side
    function void rx_enter(longint cycle);
      int unsigned was = rxb.overflows;
      rxb.enter(cycle);
      if (rxb.overflows != was) begin
        count(CNT_RX_OVERFLOW);
        sticky[ST_RX_OVERFLOW] = 1;
      end
    endfunction

    // Store contents that still wait for an outcome
    function int unsigned open_entries();
      return store.size();
    endfunction
  endclass

endpackage
