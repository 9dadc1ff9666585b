// Relocks, pulses and ring aborts of one stress run, drawn from the seed
class tba_stress_plan;
  localparam int N_MAX = 5;     // locks at most, the last one runs to the end
  localparam int BUDGET = 800;  // run length in units of 1,024 cycles

  // where the relock falls
  localparam int QUICK = 0;     // first 200 cycles after the lock, during the table load
  localparam int LEAD = 1;      // from there up to the first frame start at the port
  localparam int SYMBOL = 2;    // anywhere in one of symbols 0 to 3 of subframe 0
  localparam int SUBFRAME = 3;  // anywhere in subframe 0

  // when the next lock pulse comes
  localparam int EARLIEST = 0;  // relock + FLUSH_DRAIN + 2, after pulses in the two cycles before
  localparam int POLL = 1;      // two cycles after STATUS shows the flush over
  localparam int LATER = 2;     // late_gap cycles after that

  rand int n_locks;
  rand int deep;  // epoch relocked anywhere in subframe 0, -1 for none
  rand int deep_k;
  rand int deep_fine;
  rand int kind[N_MAX];
  rand int point[N_MAX];  // position inside the span the kind names
  rand int sym_pick[N_MAX];
  rand int lock_mode[N_MAX];  // of the lock after the relock of this epoch
  rand int late_gap[N_MAX];
  rand int n_drain[N_MAX];  // pulses inside the drain
  rand int drain_a[N_MAX];
  rand int drain_b[N_MAX];
  rand bit cfr_on[N_MAX];
  rand bit abort_on[N_MAX];
  rand bit abort_car[N_MAX];
  rand int abort_point[N_MAX];
  rand int tw_at[N_MAX];  // first table write, cycles after the lock
  rand int n_tw[N_MAX];  // table writes, each with a doorbell right behind it
  rand int cost[N_MAX];
  rand int final_syms;
  rand bit final_abort;
  rand int restart_gap;  // final abort: ring idle for LOOKAHEAD plus this
  bit      cfr_last;  // CFR on in the last epoch, for the peak-cancellation check

  constraint c_locks {
    n_locks inside {[3 : N_MAX]};
    deep inside {[-1 : N_MAX - 2]};
    deep < n_locks - 1;
    deep_k inside {[0 : 479]};
    deep_fine inside {[0 : 1023]};
    final_syms inside {[3 : 6]};
    restart_gap inside {[2000 : 20000]};
    cfr_last -> !final_abort;
  }

  constraint c_epochs {
    foreach (kind[i]) {
      kind[i] inside {[QUICK : SYMBOL]};
      point[i] inside {[0 : 65535]};
      sym_pick[i] inside {[0 : 3]};
      lock_mode[i] inside {[EARLIEST : LATER]};
      late_gap[i] inside {[2 : 20000]};
      n_drain[i] inside {[0 : 2]};
      drain_a[i] inside {[4 : tba_pkg::FLUSH_DRAIN - 1]};
      drain_b[i] inside {[4 : tba_pkg::FLUSH_DRAIN - 1]};
      abort_point[i] inside {[0 : 65535]};
      tw_at[i] inside {[0 : 180]};
      n_tw[i] inside {[2 : 4]};
      (i == n_locks - 1) -> cfr_on[i] == cfr_last;
    }
  }

  // about 65 units from a lock to the first frame start, 35 per symbol and
  // 25 for programming, flush and a late pulse
  constraint c_cost {
    foreach (cost[i]) {
      (i >= n_locks - 1) -> cost[i] == 0;
      (i < n_locks - 1 && i == deep) -> cost[i] == 90 + deep_k;
      (i < n_locks - 1 && i != deep && kind[i] == QUICK) -> cost[i] == 25;
      (i < n_locks - 1 && i != deep && kind[i] == LEAD) -> cost[i] == 90;
      (i < n_locks - 1 && i != deep && kind[i] == SYMBOL) -> cost[i] == 90 + 35 * (sym_pick[i] + 1);
    }
    cost[0] + cost[1] + cost[2] + cost[3] + cost[4] + 90 + 35 * final_syms + (final_abort ? 150 : 0) <= BUDGET;
  }

  function int kind_of(int e);
    return (e == deep) ? SUBFRAME : kind[e];
  endfunction

  static function string kind_name(int k);
    case (k)
      QUICK: return "quick";
      LEAD: return "lead";
      SYMBOL: return "symbol";
      SUBFRAME: return "subframe";
      default: return "?";
    endcase
  endfunction

  static function string mode_name(int m);
    case (m)
      EARLIEST: return "earliest";
      POLL: return "poll";
      LATER: return "later";
      default: return "?";
    endcase
  endfunction

  function void print(string tag);
    $display("%s %0d locks, relock anywhere in subframe 0 in epoch %0d, last epoch %0d symbols, CFR %0d, ring abort %0d",
             tag, n_locks, deep, final_syms, cfr_last, final_abort);
    for (int e = 0; e < n_locks - 1; e++)
      $display("%s epoch %0d: relock %s point %0d sym %0d, next lock %s (gap %0d), drain pulses %0d at %0d %0d, CFR %0d, abort %0d car %0d, table writes %0d from %0d",
               tag, e, kind_name(kind_of(e)), point[e], sym_pick[e], mode_name(lock_mode[e]), late_gap[e],
               n_drain[e], drain_a[e], drain_b[e], cfr_on[e], abort_on[e], abort_car[e], n_tw[e], tw_at[e]);
  endfunction
endclass

class tba_stress_tests extends tba_test_base;
  tba_stress_plan  plan;
  tba_ddr_knobs    knobs;
  tba_tests_rand   rnd;
  tba_rand_cfg     banks[tba_stress_plan::N_MAX];
  tba_cfg          bank;  // bank of the current epoch as the design holds it
  int              gen;  // epoch of the processes now allowed to post
  int              epoch;
  longint          lock_p[$];
  longint          relock_r[$];
  int              expected[13];  // event counts of the closed epochs
  int              n_held;
  int              n_behind_held;
  int              n_lock_earliest;
  int              n_drain_pulses;
  bit              prewrite_busy;
  bit              prewritten;
  bit              write_after;  // next bank written after the relock
  bit              hung;  // a flush that never ended, no lock can follow
  bit              tw_busy;
  tba_cfg          next_bank;

  function new(tba_env env);
    super.new(env);
  endfunction

  function bit [11:0] ring_reg(int c, bit [11:0] offset);
    return tba_pkg::REG_RING_BASE + 12'(c) * tba_pkg::REG_RING_STRIDE + offset;
  endfunction

  // With CFR on every antenna takes each carrier at the gain of antenna 0, so
  // the one threshold stands at the same level above the RMS everywhere.
  function void set_cfr(tba_cfg c, bit on);
    if (!on) begin
      c.cfr_bypass = 2'b11;
      return;
    end
    for (int a = 1; a < 4; a++)
      for (int k = 0; k < 2; k++) c.gain[2*a+k] = c.gain[k];
    c.cfr_bypass = 2'b00;
    c.cfr_thresh[0] = thresh_db(c, 6.5, 1);
    c.cfr_thresh[1] = thresh_db(c, 6.0, 1);
    c.set_cfr_pulse(63, 0.16);
  endfunction

  // RUN
  task run();
    bit     cfr_last = $test$plusargs("cfr");
    longint p;
    longint len;
    longint r;

    knobs = new();
    if (!knobs.randomize()) env.error("DDR knobs: randomize() failed");
    knobs.print("[stress]");
    rnd = new(env);
    rnd.knobs = knobs;
    rnd.check_knobs();
    knobs.apply(env.ddr);

    plan = new();
    plan.cfr_last = cfr_last;
    if (!plan.randomize()) env.error("stress plan: randomize() failed");
    plan.print("[stress]");
    check_plan();

    // one bank per epoch, later ones keep groups of the one before
    for (int e = 0; e < plan.n_locks; e++) begin
      banks[e] = new(e == 0 ? null : banks[e-1]);
      if (!banks[e].randomize()) env.error($sformatf("bank %0d: randomize() failed", e));
      banks[e].print($sformatf("[stress] epoch %0d", e));
      rnd.check_cfg(banks[e], e);
      set_cfr(banks[e], plan.cfr_on[e]);
    end
    // the last epoch sends the whole of subframe 0, so the run ends with traffic
    banks[plan.n_locks-1].tdd[0] = 2'd0;

    env.bus.check_effect = 0;
    fork
      watch_writes();
    join_none

    // first lock
    env.sw.write_config(banks[0]);
    env.sw.commit();
    for (int c = 0; c < 2; c++) env.sw.setup_ring(c, 40'h80_0000_1000 + 40'h1_0000 * c, 64);
    bank = banks[0];
    p = env.ctl.cycle + 400;
    env.pulse.start(p);
    start_epoch(0, p);

    for (int e = 0; e + 1 < plan.n_locks; e++) begin
      relock(e, r);
      next_lock(e, r, p);
      if (hung) begin
        env.summary("stress");
        return;
      end
      start_epoch(e + 1, p);
    end
    final_epoch(p);
  endtask

  function void check_plan();
    a_plan : assert (plan.n_locks >= 3 && plan.n_locks <= tba_stress_plan::N_MAX &&
                     plan.deep < plan.n_locks - 1 && plan.final_syms >= 3 && plan.final_syms <= 6 &&
                     (!plan.cfr_last || !plan.final_abort) && plan.cfr_on[plan.n_locks-1] == plan.cfr_last &&
                     plan.cost[0] + plan.cost[1] + plan.cost[2] + plan.cost[3] + plan.cost[4] <= tba_stress_plan::BUDGET)
    else env.error("stress plan breaks its constraints");
    for (int e = 0; e < plan.n_locks - 1; e++)
      a_epoch : assert (plan.kind[e] inside {[0 : 2]} && plan.lock_mode[e] inside {[0 : 2]} &&
                        plan.tw_at[e] <= 180 && plan.n_tw[e] >= 2 && plan.n_drain[e] <= 2 &&
                        plan.drain_a[e] >= 4 && plan.drain_a[e] < tba_pkg::FLUSH_DRAIN &&
                        plan.drain_b[e] >= 4 && plan.drain_b[e] < tba_pkg::FLUSH_DRAIN)
      else env.error($sformatf("stress plan epoch %0d breaks its constraints", e));
  endfunction

  // EPOCH START
  // Plans the model for the lock at p and starts the posting process. The
  // bank and the rings are already in place.
  task start_epoch(int e, longint p);
    longint len;
    longint base;
    epoch = e;
    gen++;
    lock_p.push_back(p);
    relock_r.push_back(-1);
    base = p + tba_pkg::FRAME_CYC - bank.advance;
    if (e == plan.n_locks - 1) len = final_length(p, base);
    else len = relock_target(e, p, base) - p + 60000;
    env.model.abort_at = '{-1, -1};
    env.model.run_again = '{0, 0};
    for (int c = 0; c < 2; c++) env.sw.old_descs[c].delete();
    env.plan(bank, p, p + len);
    env.sw.stop = 0;
    env.sw.hold = '{0, 0};
    prewritten = 0;
    write_after = 0;
    $display("[stress] epoch %0d: lock at %0d, first frame start %0d, CFR %s, model to %0d", e, p, base,
             tba_rand_cfg::word(bank.cfr_bypass == 2'b11, "bypassed", "on"), p + len);
    fork
      post_epoch(gen, e, p + len);
      check_time(gen, e, p);
    join_none
    if (e < plan.n_locks - 1) begin
      int k = plan.kind_of(e);
      // The next bank goes into the shadow after this lock's table load. Where
      // the relock comes too soon for that, the settings are kept, and the last
      // bank is written after the relock.
      if (k == tba_stress_plan::QUICK || (k == tba_stress_plan::LEAD && relock_target(e, p, base) < p + 8000)) begin
        next_bank = bank;
        $display("[stress] epoch %0d: relock too soon for a new bank", e);
        if (e + 1 == plan.n_locks - 1) begin
          next_bank = banks[e+1];
          write_after = 1;
        end
      end else begin
        next_bank = banks[e+1];
        fork
          prewrite(gen, p);
        join_none
      end
      if (plan.abort_on[e] && relock_target(e, p, base) - p > 3000) begin
        longint span = relock_target(e, p, base) - p - 1000;
        longint at = p + 500 + plan.abort_point[e] * span / 65536;
        int     c = plan.abort_car[e];
        fork
          abort_until_relock(gen, e, c, at);
        join_none
      end
    end
  endtask

  function longint relock_target(int e, longint p, longint base);
    longint o0 = base - tba_pkg::L_OUT;  // output time 0
    case (plan.kind_of(e))
      tba_stress_plan::QUICK: return p + plan.point[e] % 200;
      tba_stress_plan::LEAD: return p + 200 + plan.point[e] % (base - p - 200);
      tba_stress_plan::SYMBOL: begin
        longint len = 16 * (2048 + (bank.is_ext(0, 0) ? 512 : (plan.sym_pick[e] == 0 ? 160 : 144)));
        longint start = o0;
        for (int k = 0; k < plan.sym_pick[e]; k++)
          start += 16 * (2048 + (bank.is_ext(0, 0) ? 512 : (k == 0 ? 160 : 144)));
        return start + plan.point[e] % len;
      end
      default: return o0 + longint'(plan.deep_k) * 1024 + plan.deep_fine;
    endcase
  endfunction

  function longint final_length(longint p, longint base);
    longint len = base - p + longint'(16 * 2208) * plan.final_syms + 20000;
    if (plan.final_abort) begin
      longint run = p + 500 + plan.abort_point[epoch] * (base - p + 40000) / 65536 + tba_pkg::LOOKAHEAD +
                    plan.restart_gap + 20000;
      if (run - p + 160000 > len) len = run - p + 160000;
    end
    return len;
  endfunction

  // POSTING
  // The first descriptors of both carriers are placed without a doorbell, and
  // their doorbells follow table writes right behind them in the first
  // cycles after the lock, where the commit's table load holds table writes.
  task post_epoch(int g, int e, longint horizon);
    int       next[2] = '{0, 0};
    bit       rung[2] = '{0, 0};
    int       n_tw = (e < plan.n_locks - 1) ? plan.n_tw[e] : 3;
    longint   at = lock_p[e] + ((e < plan.n_locks - 1) ? plan.tw_at[e] : 40);
    tba_cfg   b = bank;
    for (int c = 0; c < 2; c++) begin
      int placed = 0;
      for (; next[c] < env.model.syms[c].size() && placed < 2; next[c]++) begin
        tba_sym s = env.model.syms[c][next[c]];
        if (!s.tx || s.start >= horizon) continue;
        env.sw.post(env.desc_for(s), 0);
        placed++;
      end
    end
    tw_busy = 1;
    env.wait_until(at);
    for (int j = 0; j < n_tw && g == gen && !env.sw.stop; j++) begin
      int        which = $urandom_range(2);
      int        tap = $urandom_range(63);
      int        c = j % 2;
      bit [11:0] addr;
      bit [31:0] data;
      bit [1:0]  resp;
      longint    effect;
      if (which < 2) begin
        addr = tba_pkg::REG_WIN_BASE + 12'h100 * 12'(which) + 12'(4 * tap);
        data = {16'd0, b.win[which][tap]};
      end else begin
        addr = tba_pkg::REG_PULSE_BASE + 12'(4 * tap);
        data = b.pulse[tap];
      end
      // same value as the bank, so the shadow is unchanged whether or not the load holds it
      env.bus.write(addr, data, resp, effect);
      if (resp != 2'b00) env.error($sformatf("table write %h answered %0d", addr, resp));
      if (g != gen || env.sw.stop) break;
      env.sw.ring(c, null);
      rung[c] = 1;
      if (was_held(effect)) n_behind_held++;
    end
    for (int c = 0; c < 2; c++)
      if (!rung[c] && g == gen && !env.sw.stop) env.sw.ring(c, null);
    tw_busy = 0;
    for (int c = 0; c < 2; c++) begin
      automatic int cc = c;
      automatic int from = next[c];
      fork
        post_rest(g, cc, from, horizon);
      join_none
    end
  endtask

  task post_rest(int g, int c, int from, longint horizon);
    for (int i = from; i < env.model.syms[c].size(); i++) begin
      tba_sym s = env.model.syms[c][i];
      if (g != gen || env.sw.stop || env.sw.hold[c]) return;
      if (!s.tx || s.start >= horizon) continue;
      env.sw.post(env.desc_for(s));
    end
  endtask

  // A table write that took effect in the cycle after a table load
  function bit was_held(longint effect);
    foreach (lock_p[j]) begin
      longint k = lock_p[j] + 16;
      if (relock_r[j] >= 0 && relock_r[j] < k) continue;
      if (effect == k + 194) return 1;
    end
    return 0;
  endfunction

  // The next bank goes into the shadow once this lock's table load is over
  task prewrite(int g, longint p);
    prewrite_busy = 1;
    env.wait_until(p + 250);
    while (tw_busy && g == gen) @(negedge env.ctl.clk);
    env.sw.write_bank(next_bank);
    prewrite_busy = 0;
    prewritten = 1;
    $display("[stress] next bank in the shadow by cycle %0d", env.ctl.cycle);
  endtask

  // Ring abort that only the relock ends. Its ring restarts after the flush.
  task abort_until_relock(int g, int e, int c, longint at);
    bit [1:0] resp;
    longint   u;
    env.wait_until(at);
    if (g != gen || env.sw.stop) return;
    env.sw.hold[c] = 1;
    env.bus.write(ring_reg(c, tba_pkg::RING_CTRL), 32'h3, resp, u);
    if (g != gen || relock_r[e] >= 0) return;
    env.model.abort_at[c] = u;
    env.model.run_again[c] = longint'(1) << 62;
    $display("[stress] epoch %0d: ring %0d aborted in cycle %0d, %0d reads in flight", e, c, u,
             env.ddr.reads_open);
  endtask

  // TIME after the lock gives the lock cycle
  task check_time(int g, int e, longint p);
    bit [31:0] v;
    longint    o0 = p + tba_pkg::FRAME_CYC - bank.advance - tba_pkg::L_OUT;
    longint    at;
    env.wait_until(p + 1);
    if (g != gen || env.sw.stop) return;
    env.bus.rd(tba_pkg::REG_TIME, v);
    at = env.bus.last_ar + 1;
    if (relock_r[e] >= 0 && relock_r[e] < at) return;
    if (v != 32'(at - o0))
      env.error($sformatf("TIME %0d in cycle %0d, a lock in cycle %0d gives %0d", v, at, p, 32'(at - o0)));
  endtask

  // RELOCK
  // The relock takes the bus at its drawn cycle. Posting stops a little before it.
  task relock(int e, output longint r);
    longint   base = lock_p[e] + tba_pkg::FRAME_CYC - bank.advance;
    longint   target = relock_target(e, lock_p[e], base);
    bit [1:0] resp;
    env.wait_until(target - 40);
    env.sw.stop = 1;
    env.bus.lock();
    env.wait_until(target - 2);
    env.bus.busy = 0;
    env.bus.stall_pct = 0;
    env.bus.write(tba_pkg::REG_CTRL, 32'h2, resp, r);
    env.bus.stall_pct = 30;
    relock_r[e] = r;
    $display("[stress] epoch %0d: relock (%s) in cycle %0d, lock + %0d, output time %0d, %0d reads in flight", e,
             tba_stress_plan::kind_name(plan.kind_of(e)), r, r - lock_p[e], r - base + longint'(tba_pkg::L_OUT),
             env.ddr.reads_open);
  endtask

  // Pulses inside the drain and at the earliest lock, commit request, flush
  // checks, then the lock. Returns the new lock cycle.
  task next_lock(int e, longint r, output longint p);
    int        mode = plan.lock_mode[e];
    bit [31:0] v;
    longint    at;
    longint    seen = -1;
    longint    drain_end = r + tba_pkg::FLUSH_DRAIN;
    bit        closed = 0;
    int        snapshot[13];
    if (plan.n_drain[e] > 0) env.pulse.add(r + plan.drain_a[e]);
    if (plan.n_drain[e] > 1) env.pulse.add(r + plan.drain_b[e]);
    n_drain_pulses += plan.n_drain[e];
    if (mode == tba_stress_plan::EARLIEST && (prewrite_busy || write_after)) begin
      mode = tba_stress_plan::POLL;
      $display("[stress] epoch %0d: next bank still to be written, lock by polling", e);
    end
    if (mode == tba_stress_plan::EARLIEST)
      for (int k = 0; k <= 2; k++) env.pulse.add(drain_end + k);
    while (prewrite_busy) @(negedge env.ctl.clk);
    if (write_after) begin
      env.sw.write_bank(next_bank);
      prewritten = 1;
      $display("[stress] epoch %0d: next bank written after the relock by cycle %0d", e, env.ctl.cycle);
    end
    if (!prewritten && next_bank != bank) env.error("next bank not written before the relock");
    env.sw.commit();

    // flush busy and unlocked through the drain, the relocked epoch checked
    // once its last port word is out
    do begin
      env.bus.rd(tba_pkg::REG_STATUS, v);
      at = env.bus.last_ar + 1;
      if (at <= drain_end + 1 && (v[2] != 1'b1 || v[0] != 1'b0))
        env.error($sformatf("STATUS %h in cycle %0d, relock + %0d, inside the drain", v, at, at - r));
      if (!closed && env.ctl.cycle > r + tba_pkg::L_OUT + 8) begin
        close_epoch(e, r);
        closed = 1;
      end
    end while (env.ctl.cycle < drain_end - 60 || !closed);

    // rings again from their heads; an enable edge inside the flush is kept
    for (int c = 0; c < 2; c++) env.sw.restart_ring(c);

    p = -1;
    if (mode == tba_stress_plan::EARLIEST) begin
      env.wait_until(drain_end + 3);
      env.bus.rd(tba_pkg::REG_STATUS, v);
      if (v[0]) begin
        p = drain_end + 2;
        seen = env.bus.last_ar + 1;
        n_lock_earliest++;
      end
    end
    if (p < 0) begin
      do begin
        env.bus.rd(tba_pkg::REG_STATUS, v);
        at = env.bus.last_ar + 1;
        if (v[0]) env.error($sformatf("STATUS reads locked in cycle %0d with no lock pulse since the relock", at));
      end while (v[2] && env.ctl.cycle < r + 30000);
      if (v[2]) begin
        env.error($sformatf("flush still busy 30,000 cycles after the relock in cycle %0d", r));
        hung = 1;
        // the ring states tell whether the DMA has drained
        for (int c = 0; c < 2; c++) begin
          bit [31:0] state;
          bit [31:0] head;
          env.bus.rd(ring_reg(c, tba_pkg::RING_STATUS), state);
          env.bus.rd(ring_reg(c, tba_pkg::RING_HEAD), head);
          $display("[stress] ring %0d state %0d head %0d tail %0d", c, state, head, env.sw.tail[c]);
        end
        $display("[stress] DDR: %0d reads and %0d writes in flight", env.ddr.reads_open, env.ddr.writes_open);
        return;
      end
      seen = at;
      p = (mode == tba_stress_plan::LATER) ? seen + plan.late_gap[e] : env.ctl.cycle + 2;
      if (p < env.ctl.cycle + 2) p = env.ctl.cycle + 2;
      env.pulse.shift_next(p);
    end
    $display("[stress] epoch %0d: flush over by cycle %0d (relock + %0d), lock %s in cycle %0d (relock + %0d)", e,
             seen, seen - r, tba_stress_plan::mode_name(mode), p, p - r);
    snapshot = expected;
    fork
      check_counters(e, snapshot);
    join_none
    bank = next_bank;
  endtask

  // CHECKS OF A RELOCKED EPOCH
  // Model up to the relock, port words up to the last one of the old stream
  // and the descriptor status words
  task close_epoch(int e, longint r);
    longint p = lock_p[e];
    longint base = env.model.frame_start(0);
    longint to = r + tba_pkg::L_OUT;
    env.model.horizon = r;
    for (int c = 0; c < 2; c++) env.model.match(env.all_descs(c), c);
    for (int k = 0; k < 13; k++) expected[k] += env.model.cnt[k];
    port_check(p, to + 3, base);
    if (to > base + 64) env.sb.check(p, to);
    env.check_status(r);
  endtask

  // Counters after the flush. No event of the next lock comes before its
  // first descriptor deadline, far behind this read.
  task check_counters(int e, int want[13]);
    bit [31:0] v[13];
    int        n_bad = 0;
    env.read_counters(v);
    for (int k = 0; k <= 6; k++)
      if (v[k] != want[k]) begin
        n_bad++;
        env.error($sformatf("epoch %0d: event counter %0d is %0d after the flush, model says %0d", e, k, v[k],
                            want[k]));
      end
    $display("[stress] epoch %0d: counters 0 to 6 after the flush %0d %0d %0d %0d %0d %0d %0d, %0d off the model", e,
             v[0], v[1], v[2], v[3], v[4], v[5], v[6], n_bad);
  endtask

  // Cadence of the lock, no gap, no word before the lock and zeros where no gate is open
  function void port_check(longint from, longint to, longint base);
    tba_interval g[$];
    int first = env.mon.first_at(from);
    int last = env.mon.first_at(to);
    if (first < env.mon.cyc_q.size() && env.mon.cyc_q[first] == from)
      env.error($sformatf("DAC valid in the lock cycle %0d", from));
    for (int i = first; i < last; i++) begin
      if ((env.mon.cyc_q[i] - base) % 4 != 0) begin
        env.error($sformatf("DAC valid in cycle %0d off the cadence of the frame start %0d", env.mon.cyc_q[i], base));
        break;
      end
      if (i > first && env.mon.cyc_q[i] != env.mon.cyc_q[i-1] + 4) begin
        env.error($sformatf("DAC valid gap between cycles %0d and %0d", env.mon.cyc_q[i-1], env.mon.cyc_q[i]));
        break;
      end
    end
    for (int a = 0; a < 4; a++) begin
      env.sb.gates(a, g);
      for (int i = first; i < last; i++)
        if (!env.sb.open_at(g, env.mon.cyc_q[i]) && tba_dac_monitor::lane(env.mon.iq_q[i], a) != 0) begin
          env.error($sformatf("antenna %0d: %h in cycle %0d where no gate is open", a,
                              tba_dac_monitor::lane(env.mon.iq_q[i], a), env.mon.cyc_q[i]));
          break;
        end
    end
  endfunction

  // BUS WRITES
  // BVALID comes in the cycle after the later AW or W handshake, and for a
  // table write that a table load holds in the cycle after the load ends.
  task watch_writes();
    longint    aw_hs = -1;
    longint    w_hs = -1;
    bit [11:0] addr;
    bit        b_seen = 0;
    forever begin
      @(posedge env.ctl.clk);
      if (env.bus.vif.awvalid && env.bus.vif.awready) begin
        aw_hs = env.ctl.cycle;
        addr = env.bus.vif.awaddr;
      end
      if (env.bus.vif.wvalid && env.bus.vif.wready) w_hs = env.ctl.cycle;
      if (env.bus.vif.bvalid && !b_seen) begin
        longint hs = (aw_hs > w_hs) ? aw_hs : w_hs;
        longint want = hs + 1;
        b_seen = 1;
        if (addr >= 12'h400 && addr < 12'h700)
          foreach (lock_p[j]) begin
            longint k = lock_p[j] + 16;
            if (relock_r[j] >= 0 && relock_r[j] < k) continue;
            if (hs >= k && hs <= k + 192) begin
              want = k + 194;
              n_held++;
            end
          end
        if (aw_hs < 0 || w_hs < 0 || env.ctl.cycle != want)
          env.error($sformatf("write of %h: BVALID in cycle %0d, handshakes %0d and %0d, expected %0d", addr,
                              env.ctl.cycle, aw_hs, w_hs, want));
      end
      if (env.bus.vif.bvalid && env.bus.vif.bready) begin
        b_seen = 0;
        aw_hs = -1;
        w_hs = -1;
      end
    end
  endtask

  // LAST EPOCH
  // Runs to its end, with a ring abort and restart in some runs, then the
  // whole check of the last lock and the progress at the end.
  task final_epoch(longint p);
    longint base = env.model.frame_start(0);
    longint to = env.model.horizon;
    longint from = p;
    longint u = -1;
    int     c = plan.abort_car[epoch];
    int     saved[13];
    if (plan.final_abort) abort_and_restart(p, base, c, u);
    env.wait_until(to);
    if (u >= 0) begin
      foreach (env.model.syms[c][i]) begin
        tba_sym s = env.model.syms[c][i];
        longint tail = s.start + 16 * s.gate_len + 4 * 63 + 16 * 64 + 400;  // delay, window, filters
        if (s.tx && env.model.abort_band(s) == 1 && tail > from) from = tail;
      end
    end
    // the model adds up its counts at every match, and finish matches again
    saved = env.model.cnt;
    for (int k = 0; k < 2; k++) env.model.match(env.all_descs(k), k);
    env.model.cnt = saved;
    if (u >= 0) env.sb.check(p, from);
    port_check(p, to, base);
    for (int k = 0; k < 2; k++)
      foreach (env.model.syms[k][i])
        if (env.model.syms[k][i].why != "" && env.model.syms[k][i].why != "ring abort")
          $display("[stress] carrier %0d sf %0d sym %0d start %0d deadline %0d: %s", k, env.model.syms[k][i].sf,
                   env.model.syms[k][i].sym, env.model.syms[k][i].start, env.model.syms[k][i].deadline,
                   env.model.syms[k][i].why);
    env.finish(from, to, 1, expected);
    check_between_locks();
    check_progress(to);
    $display("[stress] %0d locks, %0d at the earliest cycle, %0d drain pulses, %0d table writes held by a load, %0d doorbells right behind a held one",
             lock_p.size(), n_lock_earliest, n_drain_pulses, n_held, n_behind_held);
    env.summary("stress");
  endtask

  // Carrier c's ring aborted and restarted after staying idle for longer than
  // LOOKAHEAD, away from its descriptor deadlines
  task abort_and_restart(longint p, longint base, int c, output longint u);
    bit [1:0]  resp;
    bit [31:0] v;
    longint    t;
    longint    run;
    longint    at = p + 500 + plan.abort_point[epoch] * (base - p + 40000) / 65536;
    env.wait_until(at);
    env.sw.hold[c] = 1;
    env.bus.write(ring_reg(c, tba_pkg::RING_CTRL), 32'h3, resp, u);
    env.model.abort_at[c] = u;
    $display("[stress] ring %0d aborted in cycle %0d, %0d reads in flight", c, u, env.ddr.reads_open);
    do env.bus.rd(ring_reg(c, tba_pkg::RING_STATUS), v);
    while (v[1:0] != tba_pkg::RING_IDLE && env.ctl.cycle < u + 60000);
    if (v[1:0] != tba_pkg::RING_IDLE) env.error($sformatf("ring %0d not idle 60,000 cycles after its abort", c));
    env.bus.rd(ring_reg(1 - c, tba_pkg::RING_STATUS), v);
    if (v[1:0] != tba_pkg::RING_RUNNING) env.error($sformatf("ring %0d state %0d after the abort of ring %0d", 1 - c,
                                                             v[1:0], c));
    t = u + tba_pkg::LOOKAHEAD + plan.restart_gap;
    foreach (env.model.syms[c][i]) begin
      tba_sym s = env.model.syms[c][i];
      if (s.tx && s.deadline > t - 3000 && s.deadline < t + 10000) t = s.deadline + 3000;
    end
    env.wait_until(t);
    env.sw.read_head(c);
    env.sw.tail[c] = env.sw.head[c];
    env.bus.wr(ring_reg(c, tba_pkg::RING_TAIL), env.sw.tail[c]);
    env.bus.wr(ring_reg(c, tba_pkg::RING_CTRL), 32'h0);
    env.bus.write(ring_reg(c, tba_pkg::RING_CTRL), 32'h1, resp, run);
    env.model.run_again[c] = run;
    foreach (env.model.syms[c][i])
      if (env.model.syms[c][i].tx && env.model.syms[c][i].deadline > run - 1000 &&
          env.model.syms[c][i].deadline < run + 1000)
        env.error("the restart came too close to a descriptor deadline");
    $display("[stress] ring %0d enabled again in cycle %0d, head %0d", c, run, env.sw.head[c]);
    foreach (env.sw.descs[c][i]) env.sw.old_descs[c].push_back(env.sw.descs[c][i]);
    env.sw.descs[c].delete();
    env.sw.hold[c] = 0;
    fork
      foreach (env.model.syms[c][i]) begin
        tba_sym  s = env.model.syms[c][i];
        tba_desc d;
        if (!s.tx || s.deadline <= run || s.start >= env.model.horizon) continue;
        d = env.desc_for(s);
        d.after_restart = 1;
        env.sw.post(d);
      end
    join_none
  endtask

  // No word of the old stream reaches the port after the back end drained,
  // and none comes before the next lock
  function void check_between_locks();
    for (int e = 0; e + 1 < lock_p.size(); e++) begin
      int i = env.mon.first_at(relock_r[e] + 3 + tba_pkg::L_OUT);
      if (i < env.mon.cyc_q.size() && env.mon.cyc_q[i] <= lock_p[e+1])
        env.error($sformatf("DAC valid in cycle %0d between the relock in %0d and the lock in %0d", env.mon.cyc_q[i],
                            relock_r[e], lock_p[e+1]));
    end
  endfunction

  // The run ends with both carriers served and the port running
  task check_progress(longint to);
    bit [31:0] v;
    int        last = env.mon.cyc_q.size() - 1;
    if (last < 0 || env.mon.cyc_q[last] < to - 8)
      env.error($sformatf("no DAC valid in the last cycles before %0d", to));
    for (int c = 0; c < 2; c++) begin
      tba_sym last_sym = null;
      foreach (env.model.syms[c][i]) begin
        tba_sym s = env.model.syms[c][i];
        if (s.tx && s.start + 16 * s.gate_len + 4 * 63 + 64 < to) last_sym = s;
      end
      if (last_sym == null || last_sym.desc == null)
        env.error($sformatf("carrier %0d: the last symbol before the end was not served", c));
      else
        $display("[stress] carrier %0d: last symbol served sf %0d sym %0d, %0d served since the last lock", c,
                 last_sym.sf, last_sym.sym, env.model.n_served[c]);
      env.bus.rd(ring_reg(c, tba_pkg::RING_STATUS), v);
      if (v[1:0] != tba_pkg::RING_RUNNING) env.error($sformatf("ring %0d state %0d at the end", c, v[1:0]));
    end
  endtask
endclass
