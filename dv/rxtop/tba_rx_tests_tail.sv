// PRACH TAIL RULE
// The scheduler starts no PRACH job while a symbol window is in its last
// RX_PRACH_HOLD samples, and starts it once the tail and the symbol jobs
// behind it have gone. Each run of the test places the moment a PRACH job
// becomes ready at a chosen sample of a window's tail:
//
// - prach_tail_first: carrier 0 alone, subframe 0 special with two UpPTS
//   symbols, format 4 there and FFT_ADV 13. The last job of a stream leaves
//   12 to 17 Ts after its last sequence sample, which is tail sample 0 to 5
//   of symbol 13.
// - prach_tail_before: the same with FFT_ADV 7, so the jobs of the first
//   streams leave in the sample before that tail and must start at once.
// - prach_tail_edge: the same with FFT_ADV 9. The job of stream 0 leaves in
//   tail sample 0, ahead of where a hold of 263 samples or less would begin.
// - prach_tail_mid: carrier 0 alone, FDD, extended CP in subframe 0, FFT_ADV
//   60 and format 0 there. The jobs leave at tail sample 95 to 132 of
//   symbol 10.
// - prach_tail_last: FDD, carrier 0 with normal CP and FFT_ADV 0, carrier 1
//   with extended CP in subframe 0, FFT_ADV 17 and format 0 there. Its jobs
//   leave inside the tail of carrier 1's symbol 10 and then wait behind that
//   window's four jobs. The FFT takes the last of them 9 cycles before
//   carrier 0's symbol 12 gets its last sample, so from then on that tail
//   alone holds the job.
//
// Every check reads the case, the job starts at the scheduler's FFT port
// and the timing of the interface specification (receive pool, windows and
// job queue, and the PRACH capture). The window tail is counted from the
// first beat of the earliest stream of the carrier to the last beat of its
// latest stream. A PRACH job counts as ready from the latest cycle in which
// its capture unit may push it.
class tba_rx_tail_tests;
  localparam longint TS = 16;                  // cycles per stream sample
  localparam int     WINDOW = 2048;
  localparam int     TAIL = 264;               // RX_PRACH_HOLD of the specification, not the package's
  localparam longint BEAT_LAT = 148;           // ADC port to the window and capture units, stream 0
  localparam longint FLAG_LAT = 3;             // tail flag after the first beat of a tail
  localparam longint PUSH_LAT = 2;             // last window beat to its job
  localparam longint PRACH_LAST_LONG = 3600;   // last sequence beat to the stream's last job, formats 0 to 3
  localparam longint PRACH_LAST_SHORT = 270;   // format 4
  localparam longint IDLE_MOST = 8;            // free FFT port cycles with a PRACH job ready and nothing to hold it
  localparam longint CHECK_BEFORE_END = 1000;

  typedef struct {
    longint lo;
    longint hi;
  } span_t;

  typedef struct {
    int     car;
    int     sfn;
    int     subframe;
    int     symbol;
    longint first_beat;  // first tail beat of the carrier's earliest stream
    span_t  hold;        // decision cycles in which the tail holds PRACH jobs
  } tail_t;

  typedef struct {
    int     stream;
    int     sfn;
    int     subframe;
    int     symbol;
    longint push;    // symbol job: its push, PRACH job: the latest cycle it may come
    longint offer;   // -1 if never offered
  } job_t;

  tba_rx_env env;
  string     name;
  longint    s0;
  longint    check_at;
  tail_t     tails[$];
  job_t      sym_jobs[$];
  job_t      prach_jobs[$];
  span_t     busy[$];
  span_t     held_by_jobs[$];  // register busy or a symbol job queued, merged
  span_t     blocked[$];       // the above and every tail, merged
  int        n_msgs;

  function new(tba_rx_env env, string name, longint s0);
    this.env = env;
    this.name = name;
    this.s0 = s0;
  endfunction

  static task hook(tba_rx_env env, string name, longint s0);
    tba_rx_tail_tests t;
    if (name != "prach_tail") return;
    t = new(env, name, s0);
    t.configure();
    fork
      t.actions();
    join_none
  endtask

  function void configure();
    env.ddr.lat_min = 20;
    env.ddr.lat_max = 200;
    env.ddr.aw_ready_pct = 90;
    env.ddr.w_ready_pct = 90;
    env.ddr.b_valid_pct = 90;
    tba_rx_tail_pkg::on = 1;
  endfunction

  function void error(string msg);
    if (n_msgs++ < 20) env.error({"PRACH tail: ", msg});
    else env.n_errors++;
  endfunction

  task actions();
    while (env.t0 < 0) @(negedge env.ctl.clk);
    check_at = env.tcase.run_cycles - CHECK_BEFORE_END;
    env.wait_case(check_at);
    build();
    check_starts();
    check_idle();
    check_reach();
  endtask

  // SPANS
  static function void sort_merge(span_t in[$], ref span_t out[$]);
    span_t s[$];
    foreach (in[i]) begin
      int k = s.size();
      while (k > 0 && s[k-1].lo > in[i].lo) k--;
      s.insert(k, in[i]);
    end
    out.delete();
    foreach (s[i]) begin
      if (out.size() > 0 && s[i].lo <= out[out.size()-1].hi + 1) begin
        if (s[i].hi > out[out.size()-1].hi) out[out.size()-1].hi = s[i].hi;
      end else out.push_back(s[i]);
    end
  endfunction

  // Parts of [lo, hi] outside the merged spans
  static function void gaps(longint lo, longint hi, span_t merged[$], ref span_t out[$]);
    longint at = lo;
    out.delete();
    foreach (merged[i]) begin
      if (at > hi) break;
      if (merged[i].hi < at) continue;
      if (merged[i].lo > hi) break;
      if (merged[i].lo > at) out.push_back('{at, merged[i].lo - 1});
      at = merged[i].hi + 1;
    end
    if (at <= hi) out.push_back('{at, hi});
  endfunction

  function longint rel(longint cycle);
    return cycle - env.t0;
  endfunction

  function longint find_offer(bit prach, int stream, int sfn, int subframe, int symbol);
    foreach (tba_rx_tail_pkg::offers[i]) begin
      tba_rx_tail_pkg::tail_job_note_t n = tba_rx_tail_pkg::offers[i];
      if (n.prach == prach && n.stream == stream && n.sfn == sfn && n.subframe == subframe && n.symbol == symbol)
        return rel(n.cycle);
    end
    return -1;
  endfunction

  // CASE TIMING AND JOB STARTS
  function void build();
    span_t s[$];
    foreach (env.tcase.gen_syms[i]) begin
      tba_rx_case_sym g = env.tcase.gen_syms[i];
      if (g.prach) continue;
      begin
        tail_t t;
        longint last_beat = g.first_cycle + TS * (WINDOW - 1) + BEAT_LAT;
        t.car = g.car;
        t.sfn = g.sfn;
        t.subframe = g.subframe;
        t.symbol = g.symbol;
        t.first_beat = g.first_cycle + TS * (WINDOW - TAIL) + BEAT_LAT + 2 * g.car;
        t.hold.lo = t.first_beat + FLAG_LAT;
        t.hold.hi = last_beat + 2 * (6 + g.car) + PUSH_LAT;
        tails.push_back(t);
        for (int a = 0; a < 4; a++) begin
          job_t j;
          j.stream = 2 * a + g.car;
          j.sfn = g.sfn;
          j.subframe = g.subframe;
          j.symbol = g.symbol;
          j.push = last_beat + 2 * j.stream + PUSH_LAT;
          j.offer = find_offer(0, j.stream, g.sfn, g.subframe, g.symbol);
          if (j.offer < 0 && j.push < check_at - 20000)
            error($sformatf("symbol job of stream %0d sfn %0d sf %0d sym %0d pushed in cycle %0d never started",
                            j.stream, g.sfn, g.subframe, g.symbol, j.push));
          sym_jobs.push_back(j);
        end
      end
    end
    foreach (env.tcase.gen_syms[i]) begin
      tba_rx_case_sym g = env.tcase.gen_syms[i];
      if (!g.prach) continue;
      for (int a = 0; a < 4; a++) begin
        job_t j;
        j.stream = 2 * a + g.car;
        j.sfn = g.sfn;
        j.subframe = g.subframe;
        j.symbol = g.symbol;
        j.push = g.last_cycle + BEAT_LAT + 2 * j.stream + (g.format == 4 ? PRACH_LAST_SHORT : PRACH_LAST_LONG);
        j.offer = find_offer(1, j.stream, g.sfn, g.subframe, g.symbol);
        if (j.offer < 0 && g.required)
          error($sformatf("PRACH job of stream %0d sfn %0d sf %0d rep %0d never started", j.stream, g.sfn, g.subframe,
                          g.symbol));
        prach_jobs.push_back(j);
      end
    end
    // The timing above against the design: a job pushed in cycle t is offered in t + 3 at the earliest
    begin
      longint least = -1;
      foreach (sym_jobs[i])
        if (sym_jobs[i].offer >= 0 && (least < 0 || sym_jobs[i].offer - sym_jobs[i].push < least))
          least = sym_jobs[i].offer - sym_jobs[i].push;
      $display("[tail] symbol jobs started %0d cycles after their push at the earliest", least);
      if (least >= 0 && least < 3) error($sformatf("a symbol job started %0d cycles after its push", least));
    end
    foreach (tba_rx_tail_pkg::offers[i]) begin
      longint lo = rel(tba_rx_tail_pkg::offers[i].cycle);
      longint hi = (i < tba_rx_tail_pkg::takes.size()) ? rel(tba_rx_tail_pkg::takes[i]) : check_at;
      if (tba_rx_tail_pkg::offers[i].lost)
        error($sformatf("%s job of stream %0d lost (started in cycle %0d)",
                        tba_rx_tail_pkg::offers[i].prach ? "PRACH" : "symbol", tba_rx_tail_pkg::offers[i].stream, lo));
      busy.push_back('{lo, hi});
    end
    foreach (sym_jobs[i])
      s.push_back('{sym_jobs[i].push + 1, (sym_jobs[i].offer < 0) ? check_at : sym_jobs[i].offer - 1});
    foreach (busy[i]) s.push_back(busy[i]);
    sort_merge(s, held_by_jobs);
    foreach (tails[i]) s.push_back(tails[i].hold);
    sort_merge(s, blocked);
    $display("[tail] %0d windows, %0d symbol jobs, %0d PRACH jobs, %0d job starts at the FFT port", tails.size(),
             sym_jobs.size(), prach_jobs.size(), tba_rx_tail_pkg::offers.size());
  endfunction

  // NO PRACH START IN A TAIL OR AHEAD OF A SYMBOL JOB
  function void check_starts();
    foreach (prach_jobs[i]) begin
      job_t   j = prach_jobs[i];
      longint d = j.offer - 1;  // the output register is loaded in the cycle before
      if (j.offer < 0) continue;
      foreach (tails[w])
        if (d >= tails[w].hold.lo && d <= tails[w].hold.hi)
          error($sformatf("PRACH job of stream %0d sf %0d rep %0d started in cycle %0d, at tail sample %0d of carrier %0d sf %0d sym %0d",
                          j.stream, j.subframe, j.symbol, j.offer, (d - tails[w].first_beat) / TS, tails[w].car,
                          tails[w].subframe, tails[w].symbol));
      foreach (sym_jobs[k])
        if (d > sym_jobs[k].push && (sym_jobs[k].offer < 0 || sym_jobs[k].offer > j.offer))
          error($sformatf("PRACH job of stream %0d sf %0d rep %0d started in cycle %0d, ahead of the symbol job of stream %0d sf %0d sym %0d pushed in cycle %0d",
                          j.stream, j.subframe, j.symbol, j.offer, sym_jobs[k].stream, sym_jobs[k].subframe,
                          sym_jobs[k].symbol, sym_jobs[k].push));
    end
  endfunction

  // A READY PRACH JOB STARTS ONCE NOTHING HOLDS IT
  function void check_idle();
    longint most = 0;
    foreach (prach_jobs[i]) begin
      job_t   j = prach_jobs[i];
      span_t  free[$];
      longint hi = (j.offer < 0) ? check_at : j.offer - 1;
      if (j.push + 1 > hi) continue;
      gaps(j.push + 1, hi, blocked, free);
      foreach (free[k]) begin
        longint len = free[k].hi - free[k].lo + 1;
        if (len > most) most = len;
        if (len > IDLE_MOST)
          error($sformatf("PRACH job of stream %0d sf %0d rep %0d ready, FFT port free, no tail and no symbol job in cycles %0d to %0d, started in cycle %0d",
                          j.stream, j.subframe, j.symbol, free[k].lo, free[k].hi, j.offer));
      end
    end
    $display("[tail] longest wait of a ready PRACH job with the FFT port free and no tail or symbol job: %0d cycles",
             most);
  endfunction

  // TAIL POSITIONS REACHED
  // For each tail, the first cycle in which it alone holds a ready PRACH job:
  // the FFT port free, no symbol job queued and no other window in its tail.
  function void check_reach();
    real reached[$];
    foreach (tails[w]) begin
      longint first = -1;
      int     who = -1;
      foreach (prach_jobs[i]) begin
        span_t  free[$];
        longint lo = prach_jobs[i].push + 1;
        longint hi = (prach_jobs[i].offer < 0) ? check_at : prach_jobs[i].offer - 1;
        if (tails[w].hold.lo > lo) lo = tails[w].hold.lo;
        if (tails[w].hold.hi < hi) hi = tails[w].hold.hi;
        if (lo > hi) continue;
        gaps(lo, hi, held_by_jobs, free);
        foreach (free[k]) begin
          longint at = free[k].lo;
          while (at <= free[k].hi) begin
            int other = -1;
            foreach (tails[v])
              if (v != w && at >= tails[v].hold.lo && at <= tails[v].hold.hi) other = v;
            if (other < 0) break;
            at = tails[other].hold.hi + 1;
          end
          if (at <= free[k].hi && (first < 0 || at < first)) begin
            first = at;
            who = i;
          end
        end
      end
      if (first >= 0) begin
        real    pos = real'(first - tails[w].first_beat) / real'(TS);
        longint started = prach_jobs[who].offer;
        $display("[tail] carrier %0d sf %0d sym %0d: PRACH job of stream %0d sf %0d rep %0d held from cycle %0d, tail sample %.2f, tail over in cycle %0d, job started in cycle %0d",
                 tails[w].car, tails[w].subframe, tails[w].symbol, prach_jobs[who].stream,
                 prach_jobs[who].subframe, prach_jobs[who].symbol, first, pos, tails[w].hold.hi, started);
        reached.push_back(pos);
      end
    end
    want_before();
    want("tail_first", reached, 0.0, 8.0);
    want("tail_edge", reached, 0.0, 1.0);
    want("tail_middle", reached, 88.0, 176.0);
    want("tail_last", reached, 256.0, real'(TAIL));
  endfunction

  // A PRACH job decided in the sample before a tail, up to the cycle before its flag
  function void want_before();
    bit found = 0;
    if (!$test$plusargs("tail_before")) return;
    foreach (prach_jobs[i])
      foreach (tails[w])
        if (prach_jobs[i].offer >= 0 && prach_jobs[i].offer - 1 >= tails[w].first_beat - TS &&
            prach_jobs[i].offer - 1 < tails[w].hold.lo) begin
          found = 1;
          $display("[tail] PRACH job of stream %0d started in cycle %0d, %0d cycles before the tail of carrier %0d sf %0d sym %0d begins",
                   prach_jobs[i].stream, prach_jobs[i].offer, tails[w].first_beat - prach_jobs[i].offer,
                   tails[w].car, tails[w].subframe, tails[w].symbol);
        end
    if (!found) error("+tail_before: no PRACH job started in the sample before a tail");
  endfunction

  function void want(string key, real reached[$], real lo, real hi);
    bit found = 0;
    if (!$test$plusargs(key)) return;
    foreach (reached[i]) if (reached[i] >= lo && reached[i] < hi) found = 1;
    if (!found) error($sformatf("+%s: no tail held a ready PRACH job alone from a sample in [%.0f, %.0f)", key, lo, hi));
    else $display("[tail] +%s: reached", key);
  endfunction
endclass
