`timescale 1ns / 1ps
// Unit testbench of tba_cpw: symbols played from pool pages against a sample-by-sample model.
module tb_cpw;
  import tba_pkg::*;

  localparam int MAX_SYM = 160;
  localparam int AHEAD = 17;  // design's select-to-output distance, for free times only
  localparam int NORMAL_FREE_LEAD = AHEAD - 5;  // normal free shown 12 cycles before its sample
  localparam int BULK_BOUND = 300;  // cycles from a bulk release to the last of its frees
  localparam longint LOCK_TIME = -24000;
  localparam longint WATCHDOG = 400000;
  localparam longint WRITE_AHEAD = 12000;  // pool writes start this far before the offer
  localparam longint FLUSH_AT = 16 * 1800;
  localparam int FLUSH_LEN = 200;
  localparam longint SELECT_LEAD = AHEAD + 1;  // a symbol taken later than T - 18 misses sample T
  localparam longint NEVER = -(longint'(1) << 40);  // frees may come before output time 0

  // CLOCK, RESET AND TIME BASE
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint out_time = LOCK_TIME - 20;
  logic locked = 1'b0;
  logic lock = 1'b0;
  logic flush = 1'b0;
  logic out_sof;
  logic check_off = 1'b0;  // beat checks paused around an unlock
  tbl_wr_t tbl_wr = '0;

  always #1 clk = ~clk;

  assign out_sof = locked && (out_time >= 0) && (out_time % FRAME_CYC == 0);

  logic   load_time = 1'b0;
  longint load_value = 0;

  always_ff @(posedge clk) out_time <= load_time ? load_value : out_time + 1;

  // DUT AND POOL
  logic                  play_valid = 1'b0;
  play_t                 play = '0;
  logic                  play_ready;
  logic                  free_valid;
  logic     [PAGE_W-1:0] free_page;
  logic                  rd_en;
  logic     [PAGE_W-1:0] rd_page;
  logic     [       7:0] rd_addr;
  logic                  rd_valid;
  cplx16_t               rd_data;
  bb_beat_t              beat;
  logic                  busy;
  evt_t                  evt;
  logic                  wr_en = 1'b0;
  logic     [PAGE_W-1:0] wr_page = '0;
  logic     [       7:0] wr_addr = '0;
  cplx16_t               wr_data = '0;

  tba_cpw u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_out_time       (cyc_t'(out_time)),
      .i_locked         (locked),
      .i_lock           (lock),
      .i_out_sof        (out_sof),
      .i_flush          (flush),
      .i_tbl_wr         (tbl_wr),
      .i_play_valid     (play_valid),
      .i_play           (play),
      .o_play_ready     (play_ready),
      .o_page_free_valid(free_valid),
      .o_page_free      (free_page),
      .o_pool_rd_en     (rd_en),
      .o_pool_rd_page   (rd_page),
      .o_pool_rd_addr   (rd_addr),
      .i_pool_rd_valid  (rd_valid),
      .i_pool_rd_data   (rd_data),
      .o_beat           (beat),
      .o_busy           (busy),
      .o_evt            (evt)
  );

  tba_pool u_pool (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_wr_en   (wr_en),
      .i_wr_page (wr_page),
      .i_wr_addr (wr_addr),
      .i_wr_data (wr_data),
      .i_rd_en   (rd_en),
      .i_rd_page (rd_page),
      .i_rd_addr (rd_addr),
      .o_rd_valid(rd_valid),
      .o_rd_data (rd_data)
  );

  // SYMBOL STORE
  typedef struct {
    int     stream;
    longint t_start;
    int     cp_len;
    int     gate_len;
    bit     last_tx;
    bit     zero;
    int     win_len;
    int     pages[PAGES_PER_SYM];
    longint ready_time;            // earliest offer
    bit     offered;
    bit     accepted;
    longint accept_time;
    bit     late;
    bit     dropped;               // accepted before a flush ended
  } sym_t;

  sym_t syms[MAX_SYM];
  int n_sym = 0;
  int body_i[MAX_SYM][NFFT];
  int body_q[MAX_SYM][NFFT];
  int page_owner[N_PAGE];
  longint page_last_read[N_PAGE];
  longint page_free_time[MAX_SYM][PAGES_PER_SYM];  // NEVER until freed
  int free_list[$];
  int errors = 0;
  int beats_checked = 0;
  int gated_checked = 0;
  int nonzero_checked = 0;
  int late_events = 0;
  bit abort = 1'b0;  // stops the writer and the offers at a reset
  int queue_full_seen = 0;
  int normal_frees = 0;
  int bulk_frees = 0;
  longint flush_start = -1;
  longint flush_end = -1;
  int switch_samples = 0;  // overlap samples whose predecessor played on another load
  int unity_samples = 0;  // overlap samples checked against equal inputs
  int sat_beats = 0;  // gated beats that saturated in the window
  bit matched = 1'b0;  // raised cosines of 32 and 64 taps with equal full-scale overlap inputs
  int kept_samples = 0;  // samples whose symbol keeps a table no longer in force
  string test_name;

  task automatic fail(string msg);
    errors++;
    if (errors <= 25) $error("%s", msg);
  endtask

  function automatic longint sym_len(int k);
    return longint'(syms[k].cp_len + NFFT);
  endfunction

  function automatic longint sym_end(int k);
    return syms[k].t_start + 16 * sym_len(k);
  endfunction

  function automatic longint sample_time(int k, int j);
    return syms[k].t_start + 16 * j + 2 * syms[k].stream;
  endfunction

  // WINDOW TABLE LOADS
  // Every load sends both window tables and then a pulse table, one tap per
  // cycle. The model keeps each window table with the output time of the
  // cycle in which its last tap is on the port.
  localparam longint LOAD_LEAD = 17;  // last tap to the first frame sample that uses it
  localparam longint FRAME_LONG = longint'(FRAME_CYC);  // keeps time arithmetic signed

  typedef logic [WIN_TAPS-1:0][15:0] win_table_t;
  typedef logic [N_CAR-1:0][WIN_TAPS-1:0][15:0] win_tables_t;

  typedef struct {
    int         car;
    longint     last_time;
    win_table_t coef;
  } load_t;

  load_t loads[$];

  function automatic int latest_load(int car, longint t);
    for (int n = loads.size() - 1; n >= 0; n--) begin
      if (loads[n].car == car && loads[n].last_time <= t - LOAD_LEAD) return n;
    end
    return -1;
  endfunction

  // The window words carry random upper bits, which the unit must ignore
  task automatic load_tables(win_tables_t tables);
    for (int c = 0; c <= N_CAR; c++) begin
      for (int i = 0; i < WIN_TAPS; i++) begin
        tbl_wr_t w;
        @(posedge clk);
        w.valid = 1'b1;
        w.id    = tbl_id_e'(c);
        w.tap   = TAP_W'(i);
        w.last  = (i == WIN_TAPS - 1);
        w.data  = (c < N_CAR) ? {16'($urandom), tables[c][i]} : $urandom;
        tbl_wr <= w;
        if (c < N_CAR && i == WIN_TAPS - 1)
          loads.push_back('{car: c, last_time: out_time + 1, coef: tables[c]});
      end
    end
    @(posedge clk);
    tbl_wr <= '0;
  endtask

  // Moves the time base while unlocked, keeping the loads already complete
  task automatic set_time(longint value);
    longint old_time;
    @(posedge clk);
    old_time = out_time;
    load_time  <= 1'b1;
    load_value <= value;
    @(posedge clk);
    load_time <= 1'b0;
    foreach (loads[n]) loads[n].last_time -= old_time + 2 - value;
  endtask

  // MODEL
  // Round half up from u1.15 products, then saturate to s2.13
  function automatic int round_sat(longint value);
    longint r;
    r = (value + 16384) >>> 15;
    if (r > 32767) return 32767;
    if (r < -32768) return -32768;
    return int'(r);
  endfunction

  // Load in force for stream s at output time t: the latest complete one at
  // the stream's own sample 0 of the frame, or at t before the first frame
  function automatic int load_in_force(int s, longint t);
    longint at;
    at = t;
    if (t >= 2 * s) at = ((t - 2 * s) / FRAME_LONG) * FRAME_LONG + 2 * s;
    return latest_load(s % N_CAR, at);
  endfunction

  // A symbol keeps the load in force at its first sample; one that missed
  // its first samples follows the stream
  function automatic int symbol_load(int k, longint t);
    if (!whole(k)) return load_in_force(syms[k].stream, t);
    return load_in_force(syms[k].stream, sample_time(k, 0));
  endfunction

  function automatic int coef(int load, int index);
    if (load < 0) return 0;
    return int'(loads[load].coef[index]);
  endfunction

  function automatic bit dropped_at(int k, longint t);
    return syms[k].dropped && (t >= flush_start + 2);
  endfunction

  // Played from its first sample, so its suffix was stored
  function automatic bit whole(int k);
    return syms[k].accept_time <= syms[k].t_start + 2 * syms[k].stream - SELECT_LEAD;
  endfunction

  // Previous accepted symbol on the stream
  function automatic int previous(int k);
    int best;
    best = -1;
    for (int m = 0; m < n_sym; m++) begin
      if (syms[m].accepted && syms[m].stream == syms[k].stream && syms[m].t_start < syms[k].t_start) begin
        if (best < 0 || syms[m].t_start > syms[best].t_start) best = m;
      end
    end
    return best;
  endfunction

  function automatic void suffix(int k, int i, output int si, output int sq);
    si = 0;
    sq = 0;
    if (!syms[k].zero && !syms[k].late && (syms[k].cp_len + i < syms[k].gate_len)) begin
      si = body_i[k][i];
      sq = body_q[k][i];
    end
  endfunction

  // Expected beat of stream s at output time t
  // unity is set for an overlap sample whose two inputs are equal, where
  // weights summing to one give back the input (unity_i, unity_q)
  function automatic void expect_beat(int s, longint t, output bit gate, output int yi,
                                      output int yq, output bit unity, output int unity_i,
                                      output int unity_q);
    int k;
    k = -1;
    gate = 0;
    yi = 0;
    yq = 0;
    unity = 0;
    unity_i = 0;
    unity_q = 0;
    for (int m = 0; m < n_sym; m++) begin
      if (syms[m].accepted && syms[m].stream == s && t >= syms[m].t_start && t < sym_end(m)) k = m;
    end
    if (k < 0) return;
    if (dropped_at(k, t)) return;
    if (syms[k].accept_time > t - SELECT_LEAD) return;
    begin
      int j;
      int w;
      int xi;
      int xq;
      int prev;
      bit overlap;
      int own;
      j = int'((t - syms[k].t_start) / 16);
      if (j >= syms[k].gate_len) return;
      gate = 1;
      w = (syms[k].win_len > 64) ? 64 : syms[k].win_len;
      own = symbol_load(k, t);
      if (own < 0) begin
        errors++;
        $error("t %0d stream %0d: no window table loaded", t, s);
      end
      if (own != load_in_force(s, t)) kept_samples++;
      xi = 0;
      xq = 0;
      if (!syms[k].zero && !syms[k].late) begin
        xi = body_i[k][(j-syms[k].cp_len)&(NFFT-1)];
        xq = body_q[k][(j-syms[k].cp_len)&(NFFT-1)];
      end
      if (j < w) begin
        longint ai;
        longint aq;
        int si;
        int sq;
        prev = previous(k);
        overlap = (prev >= 0) && (sym_end(prev) == syms[k].t_start) && !syms[prev].last_tx &&
            !dropped_at(prev, sym_end(prev) - 16) && whole(prev) && whole(k);
        si = 0;
        sq = 0;
        if (overlap) suffix(prev, j, si, sq);
        ai = longint'(coef(own, j)) * xi;
        aq = longint'(coef(own, j)) * xq;
        if (overlap) begin
          if (symbol_load(prev, sym_end(prev) - 16) != own) switch_samples++;
          ai += longint'(coef(own, w - 1 - j)) * si;
          aq += longint'(coef(own, w - 1 - j)) * sq;
          if (si == xi && sq == xq) begin
            unity   = 1'b1;
            unity_i = xi;
            unity_q = xq;
          end
        end
        xi = round_sat(ai);
        xq = round_sat(aq);
      end
      if (syms[k].last_tx && (j + w >= syms[k].gate_len)) begin
        int g;
        g  = coef(own, syms[k].gate_len - 1 - j);
        xi = round_sat(longint'(g) * xi);
        xq = round_sat(longint'(g) * xq);
      end
      yi = xi;
      yq = xq;
    end
  endfunction

  task automatic debug_symbol(int s, longint t);
    for (int m = 0; m < n_sym; m++) begin
      if (syms[m].stream == s && t >= syms[m].t_start - 40000 && t < sym_end(m) + 40000)
        $display(
            "  sym %0d: start %0d end %0d cp %0d gate %0d last %0b zero %0b win %0d ready %0d acc %0b at %0d late %0b drop %0b",
            m,
            syms[m].t_start,
            sym_end(
                m
            ),
            syms[m].cp_len,
            syms[m].gate_len,
            syms[m].last_tx,
            syms[m].zero,
            syms[m].win_len,
            syms[m].ready_time,
            syms[m].accepted,
            syms[m].accept_time,
            syms[m].late,
            syms[m].dropped
        );
    end
  endtask

  // BEAT CHECKER
  // The window's saturation flag is one cycle ahead of the beat it belongs to
  logic window_sat_d;

  always @(posedge clk) window_sat_d <= u_dut.window_sat;

  always @(posedge clk) begin
    if (rst_n && !check_off) begin
      bit exp_valid;
      exp_valid = locked && (out_time % 2 == 0) && (out_time > LOCK_TIME + 2);
      if (out_time > LOCK_TIME + 2 && beat.valid !== exp_valid) begin
        fail($sformatf("t %0d: beat valid %b, expected %b", out_time, beat.valid, exp_valid));
      end
      if (exp_valid && beat.valid) begin
        int s;
        bit g;
        int yi;
        int yq;
        bit sof;
        int got_i;
        int got_q;
        bit unity;
        int unity_i;
        int unity_q;
        s = int'((out_time % 16 + 16) % 16) / 2;
        expect_beat(s, out_time, g, yi, yq, unity, unity_i, unity_q);
        sof = (out_time >= 0) && ((out_time - 2 * s) % FRAME_CYC == 0);
        beats_checked++;
        if (g) gated_checked++;
        if (yi != 0 || yq != 0) nonzero_checked++;
        got_i = int'($signed(beat.iq.i));
        got_q = int'($signed(beat.iq.q));
        if (g && window_sat_d) sat_beats++;
        if (matched && unity) begin
          unity_samples++;
          if (got_i - unity_i > 1 || unity_i - got_i > 1 || got_q - unity_q > 1 || unity_q - got_q > 1)
            fail($sformatf(
                 "t %0d stream %0d: overlap of equal inputs %0d %0d gave %0d %0d",
                 out_time,
                 s,
                 unity_i,
                 unity_q,
                 got_i,
                 got_q
                 ));
        end
        if (beat.stream != 3'(s) || beat.gate != g || beat.sof != sof || got_i != yi || got_q != yq)
        begin
          if (errors < 3) debug_symbol(s, out_time);
          fail($sformatf(
               "t %0d stream %0d: got s%0d gate %0b sof %0b %0d %0d (%h), expected gate %0b sof %0b %0d %0d",
               out_time,
               s,
               beat.stream,
               beat.gate,
               beat.sof,
               got_i,
               got_q,
               beat.iq,
               g,
               sof,
               yi,
               yq
               ));
        end
      end
    end
  end

  // POOL READS AND PAGE FREES
  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_en) begin
        if (page_owner[rd_page] < 0)
          fail($sformatf("t %0d: read of free page %0d", out_time, rd_page));
        page_last_read[rd_page] = out_time;
      end
      if (free_valid) begin
        int k;
        int slot;
        k = page_owner[free_page];
        if (k < 0) begin
          fail($sformatf("t %0d: free of page %0d not held", out_time, free_page));
        end else begin
          slot = -1;
          for (int p = 0; p < PAGES_PER_SYM; p++) if (syms[k].pages[p] == int'(free_page)) slot = p;
          if (page_last_read[free_page] >= out_time) begin
            fail($sformatf(
                 "t %0d: page %0d freed with its read at %0d",
                 out_time,
                 free_page,
                 page_last_read[free_page]
                 ));
          end
          page_free_time[k][slot] = out_time;
          page_owner[free_page]   = -1;
          free_list.push_back(int'(free_page));
        end
      end
      if (evt.late_sym) late_events++;
    end
  end

  // Expected class of each page's free, checked once the run is over
  task automatic check_frees();
    longint rel_trigger[MAX_SYM];
    longint rel_first  [MAX_SYM];
    longint rel_last   [MAX_SYM];
    int     rel_count  [MAX_SYM];
    int     isolated;
    isolated = 0;
    for (int k = 0; k < n_sym; k++) begin
      rel_count[k] = 0;
      if (!syms[k].accepted || syms[k].zero) continue;
      for (int p = 0; p < PAGES_PER_SYM; p++) begin
        longint got;
        longint j_last;
        longint t_normal;
        longint trigger;
        got = page_free_time[k][p];
        if (got == NEVER) begin
          fail($sformatf("symbol %0d page %0d (%0d) never freed", k, p, syms[k].pages[p]));
          continue;
        end
        j_last   = syms[k].cp_len + 256 * p + 255;
        t_normal = sample_time(k, int'(j_last)) - NORMAL_FREE_LEAD;
        if (syms[k].late) begin
          trigger = syms[k].accept_time;
        end else if (syms[k].dropped && (flush_start <= t_normal - 3 || syms[k].accept_time >= flush_start)) begin
          trigger = (syms[k].accept_time > flush_start) ? syms[k].accept_time : flush_start;
        end else if (j_last < syms[k].gate_len) begin
          normal_frees++;
          if (got != t_normal)
            fail($sformatf("symbol %0d page %0d: freed at %0d, expected %0d", k, p, got, t_normal));
          continue;
        end else begin
          trigger = sample_time(k, (syms[k].gate_len > 0) ? syms[k].gate_len - 1 : 0) - AHEAD + 3;
          if (syms[k].dropped && trigger >= flush_start) trigger = flush_start;
        end
        bulk_frees++;
        if (rel_count[k] == 0 || got < rel_first[k]) rel_first[k] = got;
        if (rel_count[k] == 0 || got > rel_last[k]) rel_last[k] = got;
        rel_trigger[k] = trigger;
        rel_count[k]++;
        if (got < trigger || got > trigger + BULK_BOUND)
          fail($sformatf("symbol %0d page %0d: freed at %0d, bulk trigger %0d", k, p, got, trigger
               ));
      end
    end
    // A release with no other one near it starts three or four cycles after
    // its trigger and sends a page at least every other cycle
    for (int k = 0; k < n_sym; k++) begin
      bit alone;
      if (rel_count[k] == 0 || syms[k].dropped) continue;
      alone = 1;
      for (int m = 0; m < n_sym; m++) begin
        if (m != k && rel_count[m] > 0 && rel_trigger[m] > rel_trigger[k] - 40 && rel_trigger[m] < rel_trigger[k] + 40)
          alone = 0;
      end
      if (!alone) continue;
      isolated++;
      if (rel_first[k] < rel_trigger[k] + 3 || rel_first[k] > rel_trigger[k] + 4
          || rel_last[k] > rel_trigger[k] + 3 + 2 * rel_count[k])
        fail($sformatf(
             "symbol %0d: release at %0d freed from %0d to %0d",
             k,
             rel_trigger[k],
             rel_first[k],
             rel_last[k]
             ));
    end
    $display("%0d isolated bulk releases timed exactly", isolated);
  endtask

  // SYMBOL GENERATION
  function automatic int add_symbol(int s, longint t_start, int cp_len, int gate_len, bit last_tx,
                                    bit zero, int win_len, longint lead);
    int k;
    k = n_sym++;
    syms[k].stream = s;
    syms[k].t_start = t_start;
    syms[k].cp_len = cp_len;
    syms[k].gate_len = gate_len;
    syms[k].last_tx = last_tx;
    syms[k].zero = zero;
    syms[k].win_len = win_len;
    syms[k].ready_time = t_start - lead;
    syms[k].offered = 0;
    syms[k].accepted = 0;
    syms[k].late = 0;
    syms[k].dropped = 0;
    for (int p = 0; p < PAGES_PER_SYM; p++) begin
      syms[k].pages[p] = -1;
      page_free_time[k][p] = NEVER;
    end
    for (int n = 0; n < NFFT; n++) begin
      body_i[k][n] = $urandom_range(65535) - 32768;
      body_q[k][n] = $urandom_range(65535) - 32768;
    end
    return k;
  endfunction

  // A run of symbols on stream s from t_first; returns the end time
  function automatic longint add_run(int s, longint t_first, int count, bit extended, int win_len,
                                     bit ramp_end, int lead_min, int lead_max);
    longint t;
    int     k;
    t = t_first;
    for (int n = 0; n < count; n++) begin
      int cp;
      cp = extended ? CP_EXT : ((n == 0) ? CP_NORM_FIRST : CP_NORM);
      k = add_symbol(
          s,
          t,
          cp,
          cp + NFFT,
          ramp_end && (n == count - 1),
          1'b0,
          win_len,
          $urandom_range(
              lead_max, lead_min)
      );
      t = sym_end(k);
    end
    return t;
  endfunction

  // POOL WRITER AND HANDOVER
  // Symbols are written into free pages in order of their ready time, then
  // offered on the play port, holding the offer until it is taken.
  int order[$];

  // Pool writes go through a queue drained by one process, one word per cycle
  typedef struct {
    int page;
    int addr;
    int data_i;
    int data_q;
  } wr_word_t;

  wr_word_t wr_queue[$];

  always @(posedge clk) begin
    if (wr_queue.size() > 0 && !abort) begin
      wr_word_t w;
      w = wr_queue.pop_front();
      wr_en   <= 1'b1;
      wr_page <= PAGE_W'(w.page);
      wr_addr <= 8'(w.addr);
      wr_data <= '{q: 16'(w.data_q), i: 16'(w.data_i)};
    end else begin
      wr_en <= 1'b0;
    end
  end

  task automatic write_symbol(int k);
    for (int p = 0; p < PAGES_PER_SYM; p++) begin
      while (free_list.size() == 0 && !abort) @(posedge clk);
      if (abort) return;
      syms[k].pages[p] = free_list.pop_front();
      page_owner[syms[k].pages[p]] = k;
      page_last_read[syms[k].pages[p]] = -(longint'(1) << 40);
    end
    for (int n = 0; n < NFFT; n++) begin
      wr_queue.push_back('{page: syms[k].pages[n/256], addr: n % 256, data_i: body_i[k][n],
                         data_q: body_q[k][n]});
    end
    while (wr_queue.size() > 0 && !abort) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic offer(int k);
    play_t p;
    p = '0;
    p.id.stream = STREAM_W'(syms[k].stream);
    p.t_start = cyc_t'(syms[k].t_start);
    p.cp_len = 10'(syms[k].cp_len);
    p.gate_len = 12'(syms[k].gate_len);
    p.last_tx = syms[k].last_tx;
    p.zero = syms[k].zero;
    p.win_len = 7'(syms[k].win_len);
    for (int q = 0; q < PAGES_PER_SYM; q++)
      p.pages[q] = PAGE_W'((syms[k].pages[q] < 0) ? 0 : syms[k].pages[q]);
    while (out_time < syms[k].ready_time && !abort) @(posedge clk);
    if (abort) return;
    play_valid <= 1'b1;
    play <= p;
    @(posedge clk);
    while (!(play_valid && play_ready) && !abort) @(posedge clk);
    if (abort) return;
    syms[k].accepted = 1;
    syms[k].accept_time = out_time;
    syms[k].late = $signed(32'(syms[k].t_start - CPW_READAHEAD - syms[k].accept_time)) < 0;
    syms[k].dropped = flush_start >= 0 && flush_end < 0;
    check_queue_depth(k);
    play_valid <= 1'b0;
    @(posedge clk);
  endtask

  bit     written     [MAX_SYM];
  longint written_time[MAX_SYM];

  // At most two symbols wait behind the playing one; a symbol counts until
  // its last sample has been selected
  task automatic check_queue_depth(int k);
    int     waiting;
    longint last_pop;
    waiting  = 0;
    last_pop = -(longint'(1) << 40);
    for (int m = 0; m < n_sym; m++) begin
      if (m != k && syms[m].accepted && !syms[m].dropped && syms[m].stream == syms[k].stream) begin
        longint pop;
        pop = sample_time(m, int'(sym_len(m)) - 1) - AHEAD + 4;
        if (pop > syms[k].accept_time) waiting++;
        else if (pop > last_pop) last_pop = pop;
      end
    end
    if (waiting > 2) fail($sformatf("symbol %0d taken with %0d symbols queued", k, waiting));
    // An offer held back by a full queue is taken as soon as the head finishes
    if (waiting == 2 && syms[k].ready_time + 100 < last_pop) begin
      queue_full_seen++;
      if (syms[k].accept_time > last_pop + 4)
        fail($sformatf("symbol %0d taken at %0d, room since %0d", k, syms[k].accept_time, last_pop
             ));
    end
  endtask

  task automatic run_writer();
    foreach (order[n]) begin
      int k;
      k = order[n];
      if (!syms[k].zero) begin
        while (out_time < syms[k].ready_time - WRITE_AHEAD && !abort) @(posedge clk);
        if (abort) return;
        write_symbol(k);
      end
      written[k] = 1;
      written_time[k] = out_time;
    end
  endtask

  task automatic run_offers();
    foreach (order[n]) begin
      int k;
      k = order[n];
      while (!written[k] && !abort) @(posedge clk);
      if (abort) return;
      offer(k);
    end
  endtask

  task automatic run_handover();
    // Offers of one stream go in time order, so a symbol is never ready before its predecessor
    for (int k = 0; k < n_sym; k++) begin
      for (int m = 0; m < n_sym; m++) begin
        if (syms[m].stream == syms[k].stream && syms[m].t_start < syms[k].t_start
            && syms[m].ready_time > syms[k].ready_time)
          syms[k].ready_time = syms[m].ready_time;
      end
    end
    // Insertion sort by ready time, then start
    for (int k = 0; k < n_sym; k++) begin
      int at;
      at = order.size();
      for (int n = 0; n < order.size(); n++) begin
        if (syms[k].ready_time < syms[order[n]].ready_time ||
            (syms[k].ready_time == syms[order[n]].ready_time && syms[k].t_start < syms[order[n]].t_start)) begin
          at = n;
          break;
        end
      end
      order.insert(at, k);
    end
    fork
      run_writer();
      run_offers();
    join
  endtask

  // Marks symbols accepted so far as dropped by a flush over [start, start + length)
  task automatic do_flush(longint start, int length);
    while (out_time < start - 1) @(posedge clk);
    flush <= 1'b1;
    flush_start = start;
    repeat (3) @(posedge clk);
    if (!busy) fail("busy low during a flush with pages held");
    for (int k = 0; k < n_sym; k++) if (syms[k].accepted) syms[k].dropped = 1;
    repeat (length - 3) @(posedge clk);
    for (int k = 0; k < n_sym; k++) if (syms[k].accepted) syms[k].dropped = 1;
    flush <= 1'b0;
    flush_end = out_time;
    // Every page of a dropped symbol is back once busy falls
    repeat (2) @(posedge clk);
    while (busy) @(posedge clk);
    repeat (2) @(posedge clk);
    for (int p = 0; p < N_PAGE; p++) begin
      if (page_owner[p] >= 0 && syms[page_owner[p]].dropped)
        fail($sformatf("page %0d of dropped symbol %0d held after busy fell", p, page_owner[p]));
    end
    $display("flush: busy fell %0d cycles after the flush ended", out_time - flush_end);
    for (int k = 0; k < n_sym; k++) begin
      if (syms[k].accepted && syms[k].accept_time >= flush_start && syms[k].accept_time < flush_end)
        $display("flush: symbol %0d taken during the flush and dropped", k);
    end
  endtask

  // WINDOW TABLES
  // The upper half of the ramp is the complement of the lower half, so that
  // c[i] + c[w - 1 - i] is exactly 1.0
  function automatic logic [WIN_TAPS-1:0][15:0] raised_cosine(int w);
    logic [WIN_TAPS-1:0][15:0] table_out;
    for (int i = 0; i < WIN_TAPS; i++) table_out[i] = 16'd32768;
    for (int i = 0; i < w / 2; i++) begin
      real v;
      v = 0.5 * (1.0 - $cos(3.14159265358979 * (i + 0.5) / w));
      table_out[i] = 16'($rtoi(v * 32768.0 + 0.5));
      table_out[w-1-i] = 16'd32768 - table_out[i];
    end
    if (w % 2 == 1) table_out[w/2] = 16'd16384;
    return table_out;
  endfunction

  function automatic win_table_t random_table(int max_value);
    win_table_t table_out;
    for (int i = 0; i < WIN_TAPS; i++) table_out[i] = 16'($urandom_range(max_value));
    return table_out;
  endfunction

  // SCENARIOS
  task automatic scenario_basic();
    // Back-to-back normal CP on all streams, windows of several lengths
    int wins[N_STREAM] = '{0, 1, 17, 32, 64, 64, 5, 48};
    for (int s = 0; s < N_STREAM; s++) begin
      void'(add_run(s, 16 * (40 + 271 * s), 3, 1'b0, wins[s], 1'b1, 300, 4000));
    end
  endtask

  task automatic scenario_cpmix();
    // Normal and extended CP in any order, truncated gates, gaps
    for (int s = 0; s < N_STREAM; s++) begin
      longint t;
      t = 16 * (32 + 301 * s);
      for (int n = 0; n < 4; n++) begin
        int cp;
        int gate;
        bit last;
        int k;
        cp = ($urandom_range(2) == 0) ?
            CP_EXT : (($urandom_range(1) == 0) ? CP_NORM : CP_NORM_FIRST);
        gate = cp + NFFT;
        last = 1'b0;
        case ($urandom_range(
            5
        ))
          0: begin
            gate = $urandom_range(cp + NFFT - 1, 1);
            last = 1'b1;
          end
          1: last = 1'b1;
          2: begin
            gate = $urandom_range(cp + NFFT - 1, cp + NFFT - 300);
            last = 1'b0;
          end
          default: ;
        endcase
        k = add_symbol(s, t, cp, gate, last, 1'b0, (s == 5) ? 127 : 64, $urandom_range(3000, 200));
        t = sym_end(k) + (($urandom_range(3) == 0) ? 16 * $urandom_range(40, 1) : 0);
      end
    end
  endtask

  task automatic scenario_zero();
    // Zero symbols between data symbols, some offered early so that the
    // queue of each stream fills to three
    for (int s = 0; s < N_STREAM; s++) begin
      longint t;
      t = 16 * (48 + 257 * s);
      for (int n = 0; n < 5; n++) begin
        bit z;
        int k;
        z = (n == 1) || (n == 2) || ((s % 3 == 0) && n == 4);
        k = add_symbol(
            s,
            t,
            (n == 0) ? CP_NORM_FIRST : CP_NORM,
            ((n == 2) && (s % 2 == 0)) ? 700 : ((n == 0) ? CP_NORM_FIRST : CP_NORM) + NFFT,
            (n == 4) || ((n == 2) && (s % 2 == 0)),
            z,
            40 + s,
            z ? 60000 : $urandom_range(
                3000, 200)
        );
        t = sym_end(k);
      end
    end
  endtask

  task automatic scenario_late();
    // Some offers arrive inside the read-ahead, at the start or after it
    for (int s = 0; s < N_STREAM; s++) begin
      longint t;
      t = 16 * (40 + 263 * s);
      for (int n = 0; n < 3; n++) begin
        int lead;
        int k;
        case ((s + n) % 4)
          0: lead = 97;
          1: lead = 96;
          2: lead = $urandom_range(95, 0);
          default: lead = $urandom_range(2000, 200);
        endcase
        if (s == 7 && n == 1) lead = -5000;
        k = add_symbol(
            s,
            t,
            (n == 0) ? CP_NORM_FIRST : CP_NORM,
            ((n == 0) ? CP_NORM_FIRST : CP_NORM) + NFFT,
            n == 2,
            1'b0,
            32,
            lead
        );
        t = sym_end(k);
      end
    end
    // Time the late offer of stream 3's third symbol so that its release
    // meets a normal free of a stream handed over in time
    begin
      int     late_k;
      longint best;
      late_k = 3 * 3 + 2;
      best   = -1;
      for (int m = 0; m < n_sym; m++) begin
        if (((syms[m].stream + m % 3) % 4 == 0) || ((syms[m].stream + m % 3) % 4 == 3)) begin
          for (int p = 0; p < PAGES_PER_SYM; p++) begin
            longint t_nf;
            t_nf = sample_time(m, syms[m].cp_len + 256 * p + 255) - NORMAL_FREE_LEAD;
            if (t_nf > syms[late_k].t_start - 60 && t_nf < syms[late_k].t_start + 3000 && (best < 0 || t_nf < best))
              best = t_nf;
          end
        end
      end
      if (best > 0) syms[late_k].ready_time = best - 5;
    end

  endtask

  task automatic scenario_flush();
    // Two symbols per stream, a flush in the middle of the first, then two
    // more each; stream 3 offers its second symbol during the flush
    for (int s = 0; s < N_STREAM; s++) begin
      longint t;
      t = add_run(s, 16 * (40 + 199 * s), 2, 1'b0, 24, 1'b0, 300, 3000);
      if (s == 3) syms[n_sym-1].ready_time = FLUSH_AT + 60;
      void'(add_run(s, t + 16 * 4000, 2, 1'b0, 24, 1'b1, 300, 3000));
    end
  endtask

  task automatic scenario_queue();
    // Four symbols of stream 5 offered at once, so the fourth waits for the
    // first to finish; the neighbours play data afterwards
    longint t;
    t = 16 * 64;
    for (int n = 0; n < 6; n++) begin
      int k;
      k = add_symbol(5, t, CP_NORM, CP_NORM + NFFT, n == 5, n != 3, 20, (n < 4) ? t + 20000 : 1000);
      t = sym_end(k);
    end
    void'(add_run(4, 16 * 2600, 3, 1'b1, 64, 1'b1, 300, 2000));
    void'(add_run(6, 16 * 2610, 3, 1'b0, 8, 1'b1, 300, 2000));
  endtask

  task automatic scenario_frame();
    // Symbols of streams 0 to 3 run across the frame boundary, where the
    // window table and the frame marker change
    for (int s = 0; s < 4; s++) begin
      longint t;
      t = FRAME_CYC - 16 * (CP_NORM_FIRST + CP_NORM + 2 * NFFT);
      void'(add_symbol(s, t, CP_NORM_FIRST, CP_NORM_FIRST + NFFT, 1'b0, 1'b0, 64, 4000));
      t += 16 * (CP_NORM_FIRST + NFFT);
      void'(add_symbol(s, t, CP_NORM, CP_NORM + NFFT, s == 3, 1'b0, 64, 4000));
      void'(add_run(s, FRAME_CYC, 2, 1'b0, 64, 1'b1, 300, 2000));
    end
  endtask

  // Window length of frame 0 or 1 in the switch test. With matched tables,
  // carrier 0 goes from a 32-tap to a 64-tap raised cosine and carrier 1
  // the other way.
  function automatic int switch_win(int s, int frame, int win);
    if (!matched) return win;
    return ((s % N_CAR == 0) == (frame == 1)) ? 64 : 32;
  endfunction

  // Full-scale samples in the suffix of symbol m and the first 64 CP
  // samples of its successor k, the sign swapped between I and Q and per
  // stream, and every other pair at three quarters of full scale
  task automatic equal_overlap(int m, int k);
    for (int j = 0; j < 64; j++) begin
      int v;
      v = (j % 2 == 0) ? 32767 : 24576;
      if (syms[k].stream % 2 == 1) v = -v - 1;
      body_i[m][j] = v;
      body_q[m][j] = -v - 1;
      body_i[k][NFFT-syms[k].cp_len+j] = v;
      body_q[k][NFFT-syms[k].cp_len+j] = -v - 1;
    end
  endtask

  // Back-to-back symbols on all eight streams across the first frame
  // boundary after the lock, where the window tables change. Streams 3 and
  // 6 ramp down before the boundary, and stream 5 plays a symbol across it
  // whose ramp-down must keep the old table. Only stream 5 plays a second
  // symbol after the boundary, to stay within what the pool writer can fill.
  task automatic scenario_switch(int win);
    for (int s = 0; s < N_STREAM; s++) begin
      longint t;
      int     k;
      int     m;
      int     w0;
      int     w1;
      t  = FRAME_CYC - 16 * (CP_NORM + NFFT);
      w0 = switch_win(s, 0, win);
      w1 = switch_win(s, 1, win);
      if (s == 5) begin
        t = FRAME_CYC - 16 * 1000;
        void'(add_symbol(
            s, t - 16 * (CP_NORM + NFFT), CP_NORM, CP_NORM + NFFT, 1'b0, 1'b0, w0, 20000
        ));
        k = add_symbol(s, t, CP_NORM, CP_NORM + NFFT, 1'b1, 1'b0, w0, 20000);
        void'(add_run(s, sym_end(k), 1, 1'b0, w1, 1'b1, 300, 2000));
      end else begin
        bit ramp;
        ramp = (s == 3) || (s == 6);
        m = add_symbol(s, t, CP_NORM, ramp ? CP_NORM + NFFT - 100 : CP_NORM + NFFT, ramp, 1'b0, w0,
                       20000);
        k = add_symbol(s, FRAME_CYC, CP_NORM_FIRST, CP_NORM_FIRST + NFFT, 1'b1, 1'b0, w1, 20000);
        if (matched) equal_overlap(m, k);
      end
    end
  endtask

  // Symbols from before the first frame start into frame 0, with tables
  // loaded only before the lock and once before the frame start
  task automatic scenario_unlocked();
    for (int s = 0; s < N_STREAM; s++) begin
      void'(add_run(s, 16 * (-1000 + 271 * s), 2, 1'b0, 40 + 3 * s, 1'b1, 300, 3000));
    end
  endtask

  // MAIN
  localparam longint RESET_AT = 16 * 2000;
  localparam int SWITCH_OVERLAP[5] = '{0, 1, 2, 4, 7};
  localparam longint FRAME_LOAD_DELAY = 100;  // frame 1 load after the frame start
  localparam longint RELOCK_FLUSH_AT = 16 * 4000;
  localparam longint UNLOCKED_LOAD_AT = -8000;
  longint run_end;
  longint reset_release;
  int     relock_load;  // carrier 0 table loaded while unlocked before the relock

  task automatic bring_up();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (out_time < LOCK_TIME - 1) @(posedge clk);
    lock   <= 1'b1;
    locked <= 1'b1;
    @(posedge clk);
    lock <= 1'b0;
  endtask

  // One load right after the lock, one for frame 0, one for frame 1 and
  // one inside frame 1. That last one writes the bank of frame 0 as soon as
  // the symbols of frame 0 have ended, while the first symbols of frame 1
  // are still in their overlap.
  task automatic start_tables();
    fork
      begin
        win_tables_t tables;
        tables[0] = raised_cosine(64);
        tables[1] = random_table(36000);
        load_tables(tables);
        while (out_time < -300) @(posedge clk);
        tables[0] = raised_cosine(48);
        load_tables(tables);
        while (out_time < 1000) @(posedge clk);
        tables[0] = random_table(40000);
        tables[1] = random_table(40000);
        load_tables(tables);
        while (out_time < FRAME_LONG + FRAME_LOAD_DELAY) @(posedge clk);
        tables[0] = random_table(20000);
        tables[1] = random_table(20000);
        load_tables(tables);
      end
    join_none
  endtask

  // Frame 1 tables end exactly LOAD_LEAD cycles before the frame start
  task automatic switch_tables();
    fork
      begin
        win_tables_t tables;
        tables[0] = raised_cosine(64);
        tables[1] = raised_cosine(32);
        load_tables(tables);
        while (out_time < -300) @(posedge clk);
        tables[0] = matched ? raised_cosine(32) : random_table(32768);
        tables[1] = matched ? raised_cosine(64) : random_table(32768);
        load_tables(tables);
        while (out_time < FRAME_LONG - LOAD_LEAD - 2 * longint'(WIN_TAPS) - 1) @(posedge clk);
        tables[0] = matched ? raised_cosine(64) : random_table(32768);
        tables[1] = matched ? raised_cosine(32) : random_table(32768);
        load_tables(tables);
        if (loads[loads.size()-1].last_time != FRAME_LONG - LOAD_LEAD)
          fail($sformatf("frame 1 load ended at %0d", loads[loads.size()-1].last_time));
      end
    join_none
  endtask

  task automatic unlocked_tables();
    win_tables_t tables;
    tables[0] = random_table(32768);
    tables[1] = random_table(32768);
    load_tables(tables);
    tables[0] = raised_cosine(60);
    tables[1] = random_table(32768);
    load_tables(tables);
    set_time(LOCK_TIME - 20);
    fork
      begin
        while (out_time < UNLOCKED_LOAD_AT) @(posedge clk);
        tables[0] = random_table(32768);
        tables[1] = raised_cosine(50);
        load_tables(tables);
      end
    join_none
  endtask

  task automatic clear_model();
    n_sym = 0;
    order.delete();
    free_list.delete();
    for (int k = 0; k < MAX_SYM; k++) written[k] = 1'b0;
    for (int p = 0; p < N_PAGE; p++) begin
      page_owner[p] = -1;
      page_last_read[p] = -(longint'(1) << 40);
      free_list.push_back(p);
    end
    late_events = 0;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    for (int p = 0; p < N_PAGE; p++) begin
      page_owner[p] = -1;
      page_last_read[p] = -(longint'(1) << 40);
      free_list.push_back(p);
    end

    if (test_name == "reset") begin
      // Reset in mid-traffic: epoch A plays until the reset, epoch B starts
      // from a clean model with an offer in the first cycle after reset
      for (int s = 0; s < N_STREAM; s++)
      void'(add_run(s, 16 * (40 + 271 * s), 2, 1'b0, 32, 1'b0, 300, 3000));
      bring_up();
      start_tables();
      fork
        run_handover();
      join_none
      while (out_time < RESET_AT) @(posedge clk);
      abort = 1'b1;
      wr_queue.delete();
      rst_n <= 1'b0;
      locked <= 1'b0;
      play_valid <= 1'b0;
      load_time <= 1'b1;
      load_value <= LOCK_TIME - 40;
      @(posedge clk);
      load_time <= 1'b0;
      // The reset leaves the banks but not which one is the latest
      loads.delete();
      repeat (8) @(posedge clk);
      clear_model();
      abort = 1'b0;
      void'(add_symbol(0, 16 * 40, CP_NORM, CP_NORM + NFFT, 1'b0, 1'b1, 32, 200000));
      void'(add_run(0, 16 * (40 + CP_NORM + NFFT), 2, 1'b0, 32, 1'b1, 300, 3000));
      for (int s = 1; s < N_STREAM; s++)
      void'(add_run(s, 16 * (40 + 271 * s), 2, 1'b0, 32, 1'b1, 300, 3000));
      written[0] = 1'b1;
      run_end = 0;
      for (int k = 0; k < n_sym; k++) if (sym_end(k) > run_end) run_end = sym_end(k);
      // The first offer is presented together with the reset release
      fork
        run_handover();
      join_none
      rst_n <= 1'b1;
      @(posedge clk);
      reset_release = out_time;
      while (out_time < LOCK_TIME - 1) @(posedge clk);
      lock   <= 1'b1;
      locked <= 1'b1;
      @(posedge clk);
      lock <= 1'b0;
      start_tables();
      while (!syms[n_sym-1].accepted) @(posedge clk);
      if (!syms[0].accepted || syms[0].accept_time != reset_release)
        fail($sformatf(
             "offer in the first cycle after reset taken at %0d, reset ended at %0d",
             syms[0].accept_time,
             reset_release
             ));
    end else if (test_name == "relock") begin
      // Epoch A is flushed in mid-symbol, the lock drops, new tables arrive
      // while unlocked, and epoch B plays from a new lock with those tables
      for (int s = 0; s < N_STREAM; s++)
      void'(add_run(s, 16 * (40 + 199 * s), 2, 1'b0, 24, 1'b0, 300, 3000));
      bring_up();
      start_tables();
      fork
        run_handover();
        do_flush(RELOCK_FLUSH_AT, FLUSH_LEN);
      join
      check_frees();
      if (free_list.size() != N_PAGE)
        fail($sformatf("%0d pages not returned before the relock", N_PAGE - free_list.size()));
      check_off = 1'b1;
      locked <= 1'b0;
      repeat (20) @(posedge clk);
      begin
        win_tables_t tables;
        tables[0] = random_table(32768);
        tables[1] = random_table(32768);
        load_tables(tables);
        relock_load = loads.size() - 2;
      end
      set_time(LOCK_TIME - 20);
      clear_model();
      check_off = 1'b0;
      for (int s = 0; s < N_STREAM; s++)
      void'(add_run(s, 16 * (40 + 271 * s), 2, 1'b0, 40, 1'b1, 300, 3000));
      run_end = 0;
      for (int k = 0; k < n_sym; k++) if (sym_end(k) > run_end) run_end = sym_end(k);
      while (out_time < LOCK_TIME - 1) @(posedge clk);
      lock   <= 1'b1;
      locked <= 1'b1;
      @(posedge clk);
      lock <= 1'b0;
      run_handover();
    end else begin
      case (test_name)
        "basic": scenario_basic();
        "cpmix": scenario_cpmix();
        "zero": scenario_zero();
        "late": scenario_late();
        "flush": scenario_flush();
        "queue": scenario_queue();
        "frame": scenario_frame();
        "switch": begin
          int win;
          if (!$value$plusargs("win=%d", win)) win = 64;
          matched = $test$plusargs("matched");
          scenario_switch(win);
        end
        "unlocked": scenario_unlocked();
        default: $fatal(1, "unknown test %s", test_name);
      endcase

      run_end = 0;
      for (int k = 0; k < n_sym; k++) if (sym_end(k) > run_end) run_end = sym_end(k);

      if (test_name == "unlocked") begin
        repeat (4) @(posedge clk);
        rst_n <= 1'b1;
        unlocked_tables();
        bring_up();
      end else begin
        bring_up();
        if (test_name == "switch") switch_tables();
        else start_tables();
      end
      fork
        run_handover();
        if (test_name == "flush") do_flush(FLUSH_AT, FLUSH_LEN);
      join
    end

    while (out_time < run_end + 200 || busy) @(posedge clk);
    repeat (BULK_BOUND) @(posedge clk);
    check_frees();

    if (free_list.size() != N_PAGE)
      fail($sformatf("%0d pages not returned", N_PAGE - free_list.size()));
    begin
      int late_expected;
      late_expected = 0;
      for (int k = 0; k < n_sym; k++)
      if (syms[k].accepted && syms[k].late && !syms[k].dropped) late_expected++;
      if (late_events != late_expected)
        fail($sformatf("late_sym events %0d, expected %0d", late_events, late_expected));
      if (test_name == "late" && late_expected < 4) fail("late test produced too few late symbols");
      for (int k = 0; k < n_sym; k++)
      if (test_name != "late" && syms[k].accepted && syms[k].late && !syms[k].dropped)
        $display(
            "late symbol %0d: stream %0d start %0d ready %0d taken %0d written at %0d",
            k,
            syms[k].stream,
            syms[k].t_start,
            syms[k].ready_time,
            syms[k].accept_time,
            written_time[k]
        );
      if (test_name != "late" && late_expected != 0)
        fail($sformatf("%0d unplanned late symbols", late_expected));
    end
    if (gated_checked < 1000 || nonzero_checked < 1000) fail("too few gated samples checked");
    if (test_name == "queue" && queue_full_seen == 0) fail("queue test never filled the queue");
    if (test_name == "frame" && out_time < FRAME_CYC)
      fail("frame test ended before the frame boundary");
    if (test_name == "switch") begin
      int win;
      int crossing;
      if (!$value$plusargs("win=%d", win)) win = 64;
      // Streams 0, 1, 2, 4 and 7 overlap across the boundary
      crossing = 0;
      foreach (SWITCH_OVERLAP[n]) crossing += switch_win(SWITCH_OVERLAP[n], 1, win);
      if (switch_samples < crossing)
        fail($sformatf(
             "%0d overlap samples across the table change, expected %0d", switch_samples, crossing
             ));
      if (kept_samples < 1000)
        fail($sformatf("%0d samples kept the old table after the boundary", kept_samples));
      if (matched && unity_samples < crossing)
        fail($sformatf("%0d overlap samples of equal inputs, expected %0d", unity_samples, crossing
             ));
      if (matched && sat_beats != 0)
        fail($sformatf("%0d samples saturated with matched raised cosines", sat_beats));
    end
    // Streams 0 and 1 start before the load made while locked, with W of 40 and 43
    if (test_name == "relock" && load_in_force(0, 0) != relock_load)
      fail("frame 0 after the relock does not use the table loaded while unlocked");
    if (test_name == "unlocked" && switch_samples < 40 + 43)
      fail($sformatf("%0d overlap samples across the locked load", switch_samples));
    $display(
        "tb_cpw %s: %0d symbols, %0d beats (%0d gated, %0d non-zero), %0d normal and %0d bulk frees, %0d late, %0d table loads, %0d overlap samples across a table change, %0d samples on a kept table, %0d overlap samples of equal inputs, %0d saturated",
        test_name, n_sym, beats_checked, gated_checked, nonzero_checked, normal_frees, bulk_frees,
        late_events, loads.size(), switch_samples, kept_samples, unity_samples, sat_beats);
    if (errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    longint limit;
    limit = WATCHDOG;
    if ($test$plusargs("test=frame") || $test$plusargs("test=switch")) limit += FRAME_CYC;
    repeat (limit) @(posedge clk);
    $fatal(1, "tb_cpw: watchdog expired at output time %0d, %0d pages free, busy %b", out_time,
           free_list.size(), busy);
  end

endmodule
