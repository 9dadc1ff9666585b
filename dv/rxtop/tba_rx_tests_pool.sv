// POOL WORST CASE
// The case of the pool size derivation in the interface specification
// (receive pool, windows and job queue, pool size), reached on purpose:
//
// - Both carriers at 100 RBs, uncompressed, normal CP and FFT_ADV 0 in frame
//   0, so the windows of all eight streams end within one 16-cycle period.
//   The last windows of the frame (subframe 9, symbol 13) end with its last
//   sample, Ts 307,199.
// - PRACH format 2 in subframe 9 on both carriers. Its CP (6,240 Ts) and
//   first sequence make 30,816 Ts, so the first repetition ends 96 Ts after
//   those windows, and its jobs leave 284 to 321 Ts after them (the capture
//   of sample 1,023 needs the stream up to 211 Ts past it, and the last job
//   leaves within 3,600 cycles of the last sequence sample). They wait behind
//   the eight symbol jobs, which the FFT takes from 3 cycles after their push
//   on. The second repetitions take their first page about 115 Ts after the
//   windows end, before part 1 of the next windows. Format 3 cannot meet
//   this: its first repetition ends 14,880 Ts into a subframe, inside a
//   window.
// - A commit raises FFT_ADV to 127 on both carriers at the start of frame 1,
//   so its first windows start at Ts 33, g = 33 samples after the last ones.
// - The DDR slave holds AWREADY and WREADY low for 983 cycles (2 us) from the
//   first burst of every antenna block, once in every job. The count places
//   the stop at the start of a job, which no write stop can do, because the
//   write buffer and the packer's beat FIFO take the first 96 beats. From the
//   first burst on it stops the packer at bin 384 for most of its length.
//   The peak does not depend on it, since the packer frees nothing before
//   part 1 of the next windows.
//
// The run checks each of these on the block's own jobs and page traffic,
// then the high-water mark against the derived bound, and that no window or
// capture is lost.
class tba_rx_tests_pool;
  localparam int     STOP_CYCLES = 983;
  localparam longint TS_CYCLES = 16;
  localparam longint GAP_CYCLES = (2048 + 33) * TS_CYCLES;   // window end to window end of a stream
  localparam longint PRACH_LAST = 96 * TS_CYCLES + 3600 - 2;  // symbol job push to the first repetition's job, most
  localparam longint PRACH_FIRST = 284 * TS_CYCLES - 2;       // and least
  localparam longint FFT_IDLE = 16;                           // symbol job push to its FFT take, most
  localparam longint PART1_CYCLES = (33 + 256 - 16) * TS_CYCLES;
  localparam int     CASE_PAGES = 96;                         // symbol and first repetition pages

  tba_rx_env env;
  bit        reached;

  function new(tba_rx_env env);
    this.env = env;
  endfunction

  function void configure();
    env.ddr.lat_min = 4;
    env.ddr.lat_max = 983;
    env.ddr.aw_ready_pct = 100;
    env.ddr.w_ready_pct = 100;
    env.ddr.b_valid_pct = 100;
    env.ddr.block_stop = STOP_CYCLES;
    tba_rx_watch_pkg::on = 1;
    $display("[pool] AWREADY and WREADY low for %0d cycles from the first burst of every antenna block", STOP_CYCLES);
  endfunction

  function void fail(string msg);
    env.error({"pool worst case: ", msg});
    reached = 0;
  endfunction

  function longint rel(longint cycle);
    return cycle - env.t0;
  endfunction

  function bit [31:0] word0(int sfn, int subframe, int symbol, int car, bit prach);
    return 32'(sfn) | (32'(subframe) << 10) | (32'(symbol) << 14) | (32'(car) << 18) | (32'(prach) << 19);
  endfunction

  // Blocks of a slot that were not written, or written without a stop at their first burst
  function int blocks_unstopped(bit [31:0] w0, output int found);
    int missing = 0;
    found = 0;
    foreach (env.ddr.closed[k]) begin
      tba_rx_slot_trace t = env.ddr.closed[k];
      if (t.hdr[0] != w0) continue;
      found = 1;
      for (int a = 0; a < 4; a++) begin
        bit stopped = 0;
        foreach (env.ddr.block_stops[i])
          if (env.ddr.block_stops[i].ring == t.ring && env.ddr.block_stops[i].slot == t.slot &&
              env.ddr.block_stops[i].ant == a)
            stopped = 1;
        if (!stopped && !t.hdr[2][8*a]) missing++;
      end
    end
    return missing;
  endfunction

  task check(int least, int most);
    tba_rx_watch_pkg::rx_job_note_t sym[8];
    tba_rx_watch_pkg::rx_job_note_t next[8];
    tba_rx_watch_pkg::rx_job_note_t rep0[8];
    longint    sym_take[8];
    longint    rep0_take[8];
    bit        seen_sym[8];
    bit        seen_next[8];
    bit        seen_rep0[8];
    int        sfn = -1;
    longint    first = -1;
    longint    last = -1;
    longint    last_take = -1;
    int        n_prach_pages = 0;
    int        n_lost = 0;
    int        n_lost_prach = 0;
    int        high;
    bit [31:0] status;
    bit [31:0] overruns;
    reached = 1;

    foreach (env.tcase.gen_syms[i])
      if (!env.tcase.gen_syms[i].prach && env.tcase.gen_syms[i].frame == 0 && env.tcase.gen_syms[i].subframe == 9 &&
          env.tcase.gen_syms[i].symbol == 13)
        sfn = env.tcase.gen_syms[i].sfn;
    if (sfn < 0) begin
      fail("the case has no symbol 13 of subframe 9 in frame 0");
      return;
    end

    // JOBS OF THE CASE
    foreach (tba_rx_watch_pkg::pushes[i]) begin
      tba_rx_watch_pkg::rx_job_note_t n = tba_rx_watch_pkg::pushes[i];
      if (n.lost) begin
        if (n.prach) n_lost_prach++;
        else n_lost++;
        $display("[pool] cycle %0d: %s job of stream %0d, sfn %0d sf %0d %s %0d lost", rel(n.cycle),
                 n.prach ? "PRACH" : "symbol", n.stream, n.sfn, n.subframe, n.prach ? "rep" : "sym", n.symbol);
      end
      if (!n.prach && n.sfn == sfn && n.subframe == 9 && n.symbol == 13) begin
        if (seen_sym[n.stream]) fail($sformatf("stream %0d pushed the worst symbol's job twice", n.stream));
        sym[n.stream] = n;
        seen_sym[n.stream] = 1;
      end
      if (!n.prach && n.sfn == (sfn + 1) % 1024 && n.subframe == 0 && n.symbol == 0) begin
        next[n.stream] = n;
        seen_next[n.stream] = 1;
      end
      if (n.prach && n.sfn == sfn && n.subframe == 9 && n.symbol == 0) begin
        rep0[n.stream] = n;
        seen_rep0[n.stream] = 1;
      end
    end
    for (int s = 0; s < 8; s++) begin
      if (!seen_sym[s] || !seen_next[s] || !seen_rep0[s]) begin
        fail($sformatf("stream %0d: jobs of the worst symbol %0d, of the next symbol %0d, of the first repetition %0d",
                       s, seen_sym[s], seen_next[s], seen_rep0[s]));
        return;
      end
      if (first < 0 || sym[s].cycle < first) first = sym[s].cycle;
      if (sym[s].cycle > last) last = sym[s].cycle;
    end
    $display("[pool] worst symbol sfn %0d sf 9 sym 13: jobs pushed in cycles %0d to %0d", sfn, rel(first), rel(last));

    // ALIGNED CARRIERS
    if (last - first >= TS_CYCLES) fail($sformatf("the eight windows end %0d cycles apart", last - first));

    // FFT_ADV RISE AT THE FRAME START
    for (int s = 0; s < 8; s++)
      if (next[s].cycle - sym[s].cycle != GAP_CYCLES)
        fail($sformatf("stream %0d: next window ends %0d cycles after the worst one, expected %0d (g = 33)", s,
                       next[s].cycle - sym[s].cycle, GAP_CYCLES));

    // FIRST REPETITIONS JUST AFTER THE WINDOWS
    for (int s = 0; s < 8; s++) begin
      longint d = rep0[s].cycle - sym[s].cycle;
      if (rep0[s].cycle <= last || d < PRACH_FIRST || d > PRACH_LAST)
        fail($sformatf("stream %0d: first repetition job %0d cycles after the symbol job, expected %0d to %0d", s, d,
                       PRACH_FIRST, PRACH_LAST));
    end

    // FFT ORDER: symbol jobs on an idle FFT, PRACH jobs behind all of them
    foreach (sym_take[s]) sym_take[s] = -1;
    foreach (rep0_take[s]) rep0_take[s] = -1;
    foreach (tba_rx_watch_pkg::fft_takes[i]) begin
      tba_rx_watch_pkg::rx_job_note_t n = tba_rx_watch_pkg::fft_takes[i];
      if (!n.prach && n.sfn == sfn && n.subframe == 9 && n.symbol == 13) sym_take[n.stream] = n.cycle;
      if (n.prach && n.sfn == sfn && n.subframe == 9 && n.symbol == 0) rep0_take[n.stream] = n.cycle;
    end
    for (int s = 0; s < 8; s++) begin
      if (sym_take[s] < 0 || rep0_take[s] < 0) begin
        fail($sformatf("stream %0d: the FFT never took the worst symbol's or the first repetition's job", s));
        return;
      end
      if (sym_take[s] > last_take) last_take = sym_take[s];
    end
    begin
      longint take_first = sym_take[0];
      int     s_first = 0;
      for (int s = 1; s < 8; s++)
        if (sym_take[s] < take_first) begin
          take_first = sym_take[s];
          s_first = s;
        end
      if (take_first - sym[s_first].cycle > FFT_IDLE)
        fail($sformatf("the FFT took the first symbol job %0d cycles after its push, so it was not idle",
                       take_first - sym[s_first].cycle));
    end
    for (int s = 0; s < 8; s++)
      if (rep0_take[s] < last_take)
        fail($sformatf("stream %0d: the FFT took the first repetition's job in cycle %0d, before the last symbol job",
                       s, rel(rep0_take[s])));

    // SECOND REPETITIONS HOLD THEIR FIRST PAGE BEFORE PART 1 OF THE NEXT WINDOWS
    // A capture asks for a page eight capture samples before the page's first
    // one, and capture sample m comes out once the stream has passed it by
    // the chain's 211 Ts, so these pages come about 115 Ts after the windows
    // end rather than with them.
    foreach (tba_rx_watch_pkg::prach_page_takes[i])
      if (tba_rx_watch_pkg::prach_page_takes[i] > last && tba_rx_watch_pkg::prach_page_takes[i] < last + PART1_CYCLES)
        n_prach_pages++;
    if (n_prach_pages != 8)
      fail($sformatf("%0d PRACH pages taken between the windows' end and part 1 of the next windows, expected 8",
                     n_prach_pages));

    // PAGES AFTER THE END OF THE WINDOWS
    begin
      int    at_end = tba_rx_watch_pkg::in_use_in(last + 1);
      string steps = "";
      foreach (tba_rx_watch_pkg::in_use_at[i])
        if (tba_rx_watch_pkg::in_use_at[i] > last && tba_rx_watch_pkg::in_use_at[i] <= last + PART1_CYCLES + 4 * TS_CYCLES)
          steps = {steps, $sformatf(" %0d:%0d", tba_rx_watch_pkg::in_use_at[i] - last, tba_rx_watch_pkg::in_use_val[i])};
      $display("[pool] pages given out %0d when the windows end, then (cycles after: pages)%s", at_end, steps);
      if (at_end < CASE_PAGES)
        fail($sformatf("%0d pages given out when the windows end, expected at least %0d", at_end, CASE_PAGES));
    end
    foreach (tba_rx_watch_pkg::pack_takes[i])
      if (!tba_rx_watch_pkg::pack_takes[i].prach && tba_rx_watch_pkg::pack_takes[i].sfn == sfn &&
          tba_rx_watch_pkg::pack_takes[i].subframe == 9 && tba_rx_watch_pkg::pack_takes[i].symbol == 13) begin
        tba_rx_watch_pkg::rx_job_note_t n = tba_rx_watch_pkg::pack_takes[i];
        $display("[pool] packer takes stream %0d's job %0d cycles after its push", n.stream, n.cycle - sym[n.stream].cycle);
      end

    // DDR STOPS IN EVERY JOB
    for (int c = 0; c < 2; c++) begin
      int found;
      int n;
      n = blocks_unstopped(word0(sfn, 9, 13, c, 0), found);
      if (!found || n > 0)
        fail($sformatf("carrier %0d: worst symbol's slot %0s, %0d blocks without a write stop", c,
                       found ? "published" : "not published", n));
      n = blocks_unstopped(word0(sfn, 9, 0, c, 1), found);
      if (!found || n > 0)
        fail($sformatf("carrier %0d: first repetition's slot %0s, %0d blocks without a write stop", c,
                       found ? "published" : "not published", n));
    end
    $display("[pool] %0d write stops of %0d cycles in the run", env.ddr.block_stops.size(), STOP_CYCLES);

    if (reached) $display("[pool] the case of the pool size derivation was reached");
    env.cov.cg_rx_pool.sample(reached);

    // LOSSES
    env.sw.read(tba_rx_pkg::RX_REG_CNT_BASE + 12'(4 * 6), overruns);
    $display("[pool] %0d symbol jobs and %0d PRACH jobs lost, overrun counter %0d", n_lost, n_lost_prach, overruns);
    if (n_lost + n_lost_prach > 0 || overruns != 0)
      env.error($sformatf("%0d windows and %0d captures lost, overrun counter %0d", n_lost, n_lost_prach, overruns));

    // HIGH-WATER MARK
    env.sw.read(tba_rx_pkg::RX_REG_POOL_STATUS, status);
    high = tba_rx_pkg::RX_N_PAGE - int'(status[23:16]);
    $display("[pool] high-water mark %0d of %0d pages (POOL_STATUS %h), %0d by the scheduler's free count in cycle %0d (%0d after the windows ended)",
             high, tba_rx_pkg::RX_N_PAGE, status, tba_rx_watch_pkg::in_use_most,
             rel(tba_rx_watch_pkg::in_use_most_at), tba_rx_watch_pkg::in_use_most_at - last);
    if (high != tba_rx_watch_pkg::in_use_most)
      env.error($sformatf("POOL_STATUS gives a high-water mark of %0d pages, the scheduler's free count %0d", high,
                          tba_rx_watch_pkg::in_use_most));
    if (high < least || high > most)
      env.error($sformatf("pool high-water mark %0d pages, the derived worst case needs %0s", high,
                          least == most ? $sformatf("%0d", most) : $sformatf("%0d to %0d", least, most)));
    if (tba_rx_pkg::RX_N_PAGE < most)
      env.error($sformatf("the pool has %0d pages, below the derived worst case of %0d", tba_rx_pkg::RX_N_PAGE, most));
  endtask
endclass
