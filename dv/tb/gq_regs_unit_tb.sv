// Register unit bench

`timescale 1ns / 1ps

module gq_regs_unit_tb;
  import gq_pkg::*;
  import gq_tb_pkg::*;

  localparam int unsigned SOURCES = 6;
  localparam int unsigned A_STATUS = 'h00C;
  localparam int unsigned A_IRQ_EN = 'h010;
  localparam int unsigned A_EVQ_DATA0 = 'h100;
  localparam int unsigned A_EVQ_STATUS = 'h120;
  localparam int unsigned A_EVQ_POP = 'h124;
  localparam int unsigned A_COUNTER0 = 'h200;
  localparam int unsigned CNT_INDEX_EVQ_DROP = 40;

  logic   clk = 1'b0;
  logic   rst_n;
  longint cyc = 0;

  always #0.8335 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  // APB
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  gq_cfg_if cfg_bus ();
  gq_tod_cmd_if cmd_bus ();
  gq_tod_status_if tod_status ();
  gq_time_if local_time ();
  gq_servo_state_if servo_state ();
  gq_evt_if tod_evt ();
  gq_evt_if rx_evt ();
  gq_evt_if tx_evt ();
  gq_evt_if match_evt ();
  gq_evt_if fup_evt ();
  gq_evt_if servo_evt ();

  // Source stimulus, scheduled by absolute cycle
  logic             src_valid   [SOURCES];
  logic [    255:0] src_record  [SOURCES];
  logic [CNT_N-1:0] src_count   [SOURCES];
  logic             status_pulse[      3];

  logic [    255:0] sched_record[SOURCES] [longint];
  logic [CNT_N-1:0] sched_count [SOURCES] [longint];
  bit               sched_status[      3] [longint];

  assign tod_evt.valid = src_valid[0];
  assign tod_evt.event_rec = src_record[0];
  assign tod_evt.count = src_count[0];
  assign rx_evt.valid = src_valid[1];
  assign rx_evt.event_rec = src_record[1];
  assign rx_evt.count = src_count[1];
  assign tx_evt.valid = src_valid[2];
  assign tx_evt.event_rec = src_record[2];
  assign tx_evt.count = src_count[2];
  assign match_evt.valid = src_valid[3];
  assign match_evt.event_rec = src_record[3];
  assign match_evt.count = src_count[3];
  assign fup_evt.valid = src_valid[4];
  assign fup_evt.event_rec = src_record[4];
  assign fup_evt.count = src_count[4];
  assign servo_evt.valid = src_valid[5];
  assign servo_evt.event_rec = src_record[5];
  assign servo_evt.count = src_count[5];

  assign tod_status.driving = 1'b0;
  assign tod_status.slew_active = 1'b0;
  assign tod_status.handover_err = status_pulse[0];
  assign tod_status.echo_mismatch = status_pulse[1];
  assign tod_status.time_lost = status_pulse[2];
  assign tod_status.step_done = 1'b0;
  assign tod_status.step_epoch = '0;
  assign local_time.tod = '0;
  assign local_time.valid = 1'b0;
  assign local_time.epoch = '0;
  assign local_time.freq = NOMINAL_INCR;
  assign servo_state.state = '0;

  // Present the scheduled stimulus of each cycle just after its opening edge
  always @(posedge clk) begin
    #0.1;
    for (int s = 0; s < SOURCES; s++) begin
      src_valid[s] = sched_record[s].exists(cyc);
      src_record[s] = src_valid[s] ? sched_record[s][cyc] : {rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd()};
      src_count[s] = sched_count[s].exists(cyc) ? sched_count[s][cyc] : '0;
      if (sched_record[s].exists(cyc - 1)) sched_record[s].delete(cyc - 1);
    end
    for (int b = 0; b < 3; b++) status_pulse[b] = sched_status[b].exists(cyc);
  end

  gq_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .cfg        (cfg_bus.regs),
      .cmd        (cmd_bus.src),
      .tod_status (tod_status.user),
      .time_in    (local_time.user),
      .servo_state(servo_state.regs),
      .tod_evt    (tod_evt.regs),
      .rx_evt     (rx_evt.regs),
      .tx_evt     (tx_evt.regs),
      .match_evt  (match_evt.regs),
      .fup_evt    (fup_evt.regs),
      .servo_evt  (servo_evt.regs),
      .irq        (irq)
  );

  // Draw through a variable; $urandom inside wider expressions misbehaves in this simulator
  function automatic int unsigned rnd();
    int unsigned value;
    value = $urandom;
    return value;
  endfunction

  // Wait until the given cycle has started
  task automatic wait_cycle(longint c);
    while (cyc < c) begin
      @(posedge clk);
      #0.2;
    end
  endtask

  task automatic next_cycle(int n = 1);
    wait_cycle(cyc + n);
  endtask

  // One APB access whose setup phase is the current cycle
  task automatic apb(bit write, int unsigned addr, logic [31:0] data, output logic [31:0] rdata,
                     output logic err, input logic [3:0] strb = 4'hF);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr[11:0];
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    next_cycle();
    penable = 1'b1;
    @(negedge clk);
    gq_report::check(pready === 1'b1, $sformatf("pready %b in the access phase", pready));
    rdata = prdata;
    err   = pslverr;
    next_cycle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic wr(int unsigned addr, logic [31:0] data);
    logic [31:0] unused;
    logic err;
    apb(1'b1, addr, data, unused, err);
    gq_report::check(err === 1'b0, $sformatf("write 0x%03x pslverr", addr));
  endtask

  task automatic rd(int unsigned addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, 0, data, err);
    gq_report::check(err === 1'b0, $sformatf("read 0x%03x pslverr", addr));
  endtask

  // Write with its access phase in cycle a
  task automatic wr_at(longint a, int unsigned addr, logic [31:0] data);
    wait_cycle(a - 1);
    gq_report::check(cyc == a - 1, $sformatf("write scheduled late for cycle %0d", a));
    wr(addr, data);
  endtask

  task automatic read_record(output logic [255:0] rec);
    logic [31:0] v;
    for (int w = 0; w < 8; w++) begin
      rd(A_EVQ_DATA0 + 4 * w, v);
      rec[32*w+:32] = v;
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    next_cycle(4);
    rst_n = 1'b1;
    next_cycle(1);
  endtask

  // Fields that each source fills, from the record descriptions of the specification
  function automatic logic [255:0] source_fields(int source);
    logic [255:0] kind, mcls, stamp, slot, msg_type, key;
    kind = '0;
    kind[255:252] = '1;
    mcls = '0;
    mcls[251:250] = '1;
    stamp = '0;
    stamp[249:245] = '1;
    stamp[132:23] = '1;
    slot = '0;
    slot[244:241] = '1;
    msg_type = '0;
    msg_type[240:237] = '1;
    key = '0;
    key[236:133] = '1;
    case (source)
      0: return kind | stamp;
      2: return kind | stamp | msg_type | key;
      3: return kind | mcls | stamp | slot | key;
      4: return kind | slot | msg_type | key;
      5: return kind | stamp;
      // the ingress path sends no records, and its buffer keeps only the kind
      default: return kind;
    endcase
  endfunction

  // Counters that each source increments, from the counter descriptions of the specification
  function automatic bit owns(int source, int counter);
    case (source)
      0: return counter == CNT_PPS_IN;
      1: return counter inside {[CNT_RX_FRAMES : CNT_RX_OVERFLOW]};
      2: return counter inside {[CNT_TX_FRAMES : CNT_TX_TIMESTAMPS], CNT_SYNC_TX_TIMESTAMP};
      3:
      return counter inside {[CNT_SYNC_FOLLOW_UP : CNT_SYNC_STORE_FULL],
                             [CNT_DELAY_RESP_SENT : CNT_TEMPLATE_DUP]};
      4: return counter == CNT_TEMPLATE_DROP;
      5: return counter inside {[CNT_SERVO_OUTLIER : CNT_SERVO_MEAS_DROP]};
      default: return 1'b0;
    endcase
  endfunction

  // Pick one source that increments the counter
  function automatic int owner_of(int counter);
    int owners[$];
    for (int s = 0; s < SOURCES; s++) if (owns(s, counter)) owners.push_back(s);
    return owners[rnd()%owners.size()];
  endfunction

  // A record with random values in the fields that its source fills
  function automatic logic [255:0] make_record(int source, int serial);
    logic [255:0] rec;
    rec = {rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd()} & source_fields(source);
    rec[255:252] = 4'(1 + (serial % 10));
    return rec;
  endfunction

  // Name the source whose next records hold this one, skipping dropped records
  function automatic int source_of(logic [255:0] rec,
                                   const ref logic [255:0] presented[SOURCES][$]);
    for (int s = 0; s < SOURCES; s++) begin
      foreach (presented[s][i]) if (visible(presented[s][i]) === rec) return s;
    end
    return SOURCES;
  endfunction

  function automatic logic [255:0] visible(logic [255:0] rec);
    rec[22:0] = '0;
    return rec;
  endfunction

  // Several sources increment one counter in one cycle; count-driven sticky bits
  task automatic t_counters();
    int unsigned expected[CNT_N];
    logic [31:0] v;
    longint start;
    foreach (expected[i]) expected[i] = 0;
    start = cyc + 5;
    for (int c = 0; c < 400; c++) begin
      for (int s = 0; s < SOURCES; s++) begin
        logic [CNT_N-1:0] count;
        count = '0;
        // Favour a few counters, each from every source that owns it
        for (int i = 0; i < CNT_N - 1; i++)
        if (owns(s, i) && (rnd() % ((i % 7 == 3) ? 2 : 12)) == 0) count[i] = 1'b1;
        sched_count[s][start+c] = count;
        for (int i = 0; i < CNT_N; i++) expected[i] += count[i];
      end
    end
    gq_report::info("400 cycles of increments from six sources");
    wait_cycle(start + 400 + 4);
    for (int i = 0; i < CNT_N; i++) begin
      rd(A_COUNTER0 + 4 * i, v);
      gq_report::check(v == expected[i], $sformatf(
                       "counter %0d reads %0d, expected %0d", i, v, expected[i]));
    end
    rd(A_STATUS, v);
    gq_report::check(v[10:0] == 11'h1F8, $sformatf("STATUS %03x after the increments", v));

    gq_report::info("an increment is read from three cycles after it");
    for (int d = 2; d <= 3; d++) begin
      logic [31:0] old_count;
      longint c;
      rd(A_COUNTER0 + 4 * CNT_RX_FRAMES, old_count);
      c = cyc + 4;
      sched_count[1][c] = CNT_N'(1) << CNT_RX_FRAMES;
      wait_cycle(c + d - 1);
      rd(A_COUNTER0 + 4 * CNT_RX_FRAMES, v);
      gq_report::check(
          v == old_count + ((d >= 3) ? 1 : 0), $sformatf(
          "counter read %0d cycles after its increment: %0d, before %0d", d, v, old_count));
      next_cycle(4);
    end

    gq_report::info("every source of a counter in a single cycle");
    for (int i = 0; i < CNT_N - 1; i++) begin
      logic [31:0] old_count;
      int owners;
      owners = 0;
      rd(A_COUNTER0 + 4 * i, old_count);
      for (int s = 0; s < SOURCES; s++) begin
        if (owns(s, i)) begin
          sched_count[s][cyc+2] = CNT_N'(1) << i;
          owners++;
        end
      end
      next_cycle(6);
      rd(A_COUNTER0 + 4 * i, v);
      gq_report::check(v == old_count + owners, $sformatf(
                       "counter %0d: %0d after %0d and %0d increments", i, v, old_count, owners));
    end
  endtask

  // Sticky bits, the W1C meeting, and irq
  task automatic t_sticky();
    logic [31:0] v;
    gq_report::info("time counter status bits");
    for (int b = 0; b < 3; b++) begin
      int bit_index;
      bit_index = (b == 0) ? ST_HANDOVER_ERR : (b == 1) ? ST_ECHO_MISMATCH : ST_TIME_LOST;
      wr(A_IRQ_EN, 32'(1) << bit_index);
      sched_status[b][cyc+1] = 1'b1;
      next_cycle(3);
      rd(A_STATUS, v);
      gq_report::check(v == (32'(1) << bit_index) && irq === 1'b1, $sformatf(
                       "STATUS %03x irq %b after status input %0d", v, irq, b));
      wr(A_STATUS, 32'(1) << bit_index);
      gq_report::check(irq === 1'b0, "irq in the cycle after the clearing write");
      rd(A_STATUS, v);
      gq_report::check(v == 0, $sformatf("STATUS %03x after clear", v));
    end

    gq_report::info("a sticky bit is read as set from the cycle after its event");
    for (int d = 0; d <= 1; d++) begin
      longint c;
      wr(A_STATUS, '1);
      c = cyc + 4;
      sched_count[1][c] = CNT_N'(1) << CNT_RX_OVERFLOW;
      wait_cycle(c + d - 1);
      rd(A_STATUS, v);
      gq_report::check(v[ST_RX_OVERFLOW] == (d >= 1), $sformatf(
                       "rx_overflow read %0d cycles after its event: %0d", d, v[ST_RX_OVERFLOW]));
      next_cycle(2);
    end
    wr(A_STATUS, '1);

    gq_report::info("count-driven sticky bits against a clear in the same cycle");
    wr(A_IRQ_EN, 0);
    foreach (ST_LIST[k]) begin
      for (int d = -2; d <= 1; d++) begin
        longint a;
        a = cyc + 6;
        sched_count[owner_of(CNT_LIST[k])][a+d] = CNT_N'(1) << CNT_LIST[k];
        wr_at(a, A_STATUS, 32'(1) << ST_LIST[k]);
        next_cycle(4);
        rd(A_STATUS, v);
        gq_report::check(v[ST_LIST[k]] == (d >= 0), $sformatf(
                         "STATUS bit %0d with its event %0d cycles after the clear: %0d",
                         ST_LIST[k],
                         d,
                         v[ST_LIST[k]]
                         ));
        wr(A_STATUS, '1);
      end
    end

    gq_report::info("status input against a clear in the same cycle");
    for (int d = -2; d <= 1; d++) begin
      longint a;
      a = cyc + 6;
      sched_status[2][a+d] = 1'b1;
      wr_at(a, A_STATUS, 32'(1) << ST_TIME_LOST);
      next_cycle(4);
      rd(A_STATUS, v);
      gq_report::check(
          v[ST_TIME_LOST] == (d >= 0), $sformatf(
          "time_lost with its event %0d cycles after the clear: %0d", d, v[ST_TIME_LOST]));
      wr(A_STATUS, '1);
    end
  endtask

  int unsigned ST_LIST[6] = '{
      ST_STORE_FULL,
      ST_TEMPLATE_DROP,
      ST_RX_OVERFLOW,
      ST_SERVO_STEP,
      ST_SERVO_OUTLIER,
      ST_PPS_IN
  };
  int unsigned CNT_LIST[6] = '{
      CNT_SYNC_STORE_FULL,
      CNT_TEMPLATE_DROP,
      CNT_RX_OVERFLOW,
      CNT_SERVO_STEP,
      CNT_SERVO_OUTLIER,
      CNT_PPS_IN
  };

  // Records kept when every source presents one record per cycle for n cycles
  function automatic int burst_accepted(int n);
    int held[SOURCES];
    int accepted;
    int last;
    accepted = 0;
    last = SOURCES - 1;
    foreach (held[s]) held[s] = 0;
    for (int t = 0; t < n + 2 * SOURCES * EVQ_SRC_DEPTH; t++) begin
      int start[SOURCES];
      start = held;
      // one record of those held at the start moves, round robin
      for (int k = 1; k <= SOURCES; k++) begin
        int s;
        s = (last + k) % SOURCES;
        if (start[s] > 0) begin
          held[s]--;
          last = s;
          break;
        end
      end
      if (t < n)
        for (int s = 0; s < SOURCES; s++)
        if (start[s] < EVQ_SRC_DEPTH) begin
          held[s]++;
          accepted++;
        end
    end
    return accepted;
  endfunction

  // Records from several sources in one cycle, source buffers, a full queue
  task automatic t_evq();
    logic [255:0] presented[SOURCES][$];
    logic [255:0] rec;
    logic [31:0] v;
    int serial;
    int popped;
    int total;
    int accepted;
    serial = 0;

    gq_report::info("all six sources in three consecutive cycles");
    for (int c = 0; c < 3; c++)
      for (int s = 0; s < SOURCES; s++) begin
        rec = make_record(s, serial++);
        sched_record[s][cyc+3+c] = rec;
        presented[s].push_back(rec);
      end
    next_cycle(40);
    rd(A_EVQ_STATUS, v);
    gq_report::check(v == 18, $sformatf("EVQ_STATUS %0d, expected 18", v));
    rd(A_COUNTER0 + 4 * CNT_INDEX_EVQ_DROP, v);
    gq_report::check(v == 0, $sformatf("CNT_EVQ_DROP %0d", v));
    for (int k = 0; k < 18; k++) begin
      int s;
      read_record(rec);
      s = source_of(rec, presented);
      gq_report::check(s < SOURCES && presented[s].size() > 0 && rec === visible(presented[s][0]),
                       $sformatf("record %0d %064x is not the next of its source", k, rec));
      if (s < SOURCES && presented[s].size() > 0) void'(presented[s].pop_front());
      wr(A_EVQ_POP, 0);
    end

    gq_report::info("a lone record is counted from two cycles after it is presented");
    for (int d = 1; d <= 2; d++) begin
      longint c;
      c = cyc + 4;
      sched_record[4][c] = make_record(4, serial++);
      wait_cycle(c + d - 1);
      rd(A_EVQ_STATUS, v);
      gq_report::check(v == ((d >= 2) ? 1 : 0), $sformatf(
                       "EVQ_STATUS %0d read %0d cycles after a record", v, d));
      next_cycle(4);
      wr(A_EVQ_POP, 0);
    end

    gq_report::info("a long burst from every source fills the source buffers");
    for (int c = 0; c < 20; c++)
      for (int s = 0; s < SOURCES; s++) begin
        rec = make_record(s, serial++);
        sched_record[s][cyc+3+c] = rec;
        presented[s].push_back(rec);
      end
    next_cycle(60);
    accepted = burst_accepted(20);
    rd(A_EVQ_STATUS, v);
    total = v;
    rd(A_COUNTER0 + 4 * CNT_INDEX_EVQ_DROP, v);
    gq_report::check(
        total == accepted && v == 120 - accepted, $sformatf(
        "%0d held and %0d dropped of 120 records, expected %0d held", total, v, accepted));
    rd(A_STATUS, v);
    gq_report::check(v[ST_EVQ_OVERFLOW] && v[ST_EVQ_NONEMPTY], $sformatf("STATUS %03x", v));
    popped = 0;
    while (total > 0) begin
      int s;
      read_record(rec);
      s = source_of(rec, presented);
      // records of one source keep their order, dropped ones leave gaps
      while (s < SOURCES && presented[s].size() > 0 && visible(
          presented[s][0]
      ) !== rec)
      void'(presented[s].pop_front());
      gq_report::check(s < SOURCES && presented[s].size() > 0, $sformatf(
                       "record %064x out of order or unknown", rec));
      if (s < SOURCES && presented[s].size() > 0) void'(presented[s].pop_front());
      wr(A_EVQ_POP, 0);
      total--;
      popped++;
    end
    rd(A_EVQ_STATUS, v);
    gq_report::check(v == 0, $sformatf("EVQ_STATUS %0d after %0d pops", v, popped));
    read_record(rec);
    gq_report::check(rec === '0, "EVQ_DATA of an empty queue");
    wr(A_EVQ_POP, 0);
    rd(A_EVQ_STATUS, v);
    gq_report::check(v == 0, "pop of an empty queue");
    wr(A_STATUS, '1);

    gq_report::info("one source fills the queue at one record per cycle");
    rd(A_COUNTER0 + 4 * CNT_INDEX_EVQ_DROP, v);
    gq_report::check(v == 120 - accepted, $sformatf("CNT_EVQ_DROP %0d", v));
    for (int c = 0; c < 65; c++) sched_record[0][cyc+3+c] = make_record(0, serial++);
    next_cycle(80);
    rd(A_EVQ_STATUS, v);
    gq_report::check(v == 64, $sformatf("EVQ_STATUS %0d, expected 64", v));
    rd(A_COUNTER0 + 4 * CNT_INDEX_EVQ_DROP, v);
    gq_report::check(v == 120 - accepted + 1, $sformatf(
                     "CNT_EVQ_DROP %0d, expected %0d", v, 120 - accepted + 1));

    gq_report::info("a drop against a clear of evq_overflow in the same cycle");
    for (int d = -2; d <= 1; d++) begin
      longint a;
      wr(A_STATUS, '1);
      a = cyc + 8;
      // a lone record presented in cycle c moves, and is dropped, in cycle c + 1
      sched_record[3][a+d-1] = make_record(3, serial++);
      wr_at(a, A_STATUS, 32'(1) << ST_EVQ_OVERFLOW);
      next_cycle(4);
      rd(A_STATUS, v);
      gq_report::check(
          v[ST_EVQ_OVERFLOW] == (d >= 0), $sformatf(
          "evq_overflow with the drop %0d cycles after the clear: %0d", d, v[ST_EVQ_OVERFLOW]));
    end

    gq_report::info("a pop and a moving record in one cycle with a full queue");
    for (int d = -1; d <= 1; d++) begin
      logic [31:0] drops;
      longint a;
      rd(A_COUNTER0 + 4 * CNT_INDEX_EVQ_DROP, drops);
      a = cyc + 8;
      sched_record[5][a+d-1] = make_record(5, serial++);
      wr_at(a, A_EVQ_POP, 0);
      next_cycle(4);
      rd(A_EVQ_STATUS, v);
      gq_report::check(v == ((d >= 0) ? 64 : 63), $sformatf(
                       "EVQ_STATUS %0d with the record moving %0d cycles after the pop", v, d));
      rd(A_COUNTER0 + 4 * CNT_INDEX_EVQ_DROP, v);
      gq_report::check(
          v == drops + ((d < 0) ? 1 : 0), $sformatf(
          "CNT_EVQ_DROP %0d after %0d with the record %0d cycles after the pop", v, drops, d));
      while (1) begin
        rd(A_EVQ_STATUS, v);
        if (v != 63) break;
        sched_record[1][cyc+1] = make_record(1, serial++);
        next_cycle(4);
      end
    end
  endtask

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", test)) test = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    foreach (src_valid[s]) begin
      src_valid[s]  = 1'b0;
      src_record[s] = '0;
      src_count[s]  = '0;
    end
    foreach (status_pulse[b]) status_pulse[b] = 1'b0;
    gq_report::info($sformatf("test %s seed %0d", test, seed));
    fork
      begin
        repeat (100_000) @(posedge clk);
        gq_report::error("watchdog");
        gq_report::finish(test);
      end
    join_none
    do_reset();
    case (test)
      "regs_unit_counters": t_counters();
      "regs_unit_sticky": t_sticky();
      "regs_unit_evq": t_evq();
      default: gq_report::error({"unknown test ", test});
    endcase
    next_cycle(4);
    gq_report::finish(test);
  end

endmodule
