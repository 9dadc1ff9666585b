`timescale 1ns / 1ps

module tb_fh_prb;
  import tba_pkg::*;
  import tba_grid_pkg::*;
  import tba_fh_pkg::*;

  localparam int WATCHDOG = 4000000;
  localparam int N_VALS = 2 * SC_PER_RB;  // I and Q of the 12 REs, I first

  typedef int rb_vals_t[N_VALS];

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  int    n_errors = 0;
  string test_name;

  function automatic void fail(string msg);
    n_errors++;
    if (n_errors <= 40) $error("tb_fh_prb [%0d] %s", cycle, msg);
  endfunction

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "tb_fh_prb: watchdog expired");
  end

  // DUT: THE PRB UNIT AND THE GRID STORE
  logic        item_valid = 1'b0;
  fh_prb_t     item = '0;
  logic        item_ready;
  logic        flush = 1'b0;
  logic        claim_valid;
  fh_claim_t   claim;
  logic        claim_ready = 1'b0;
  logic        claim_write = 1'b0;
  logic        wr_pend;
  logic        prb_wvalid;
  grid_beat_t  prb_wbeat;
  logic        prb_wready;
  logic        prb_busy;
  logic        gate = 1'b1;  // extra back-pressure between the two
  logic        grid_wready;
  logic        job_valid = 1'b0;
  ifft_job_t   job = '0;
  logic        job_ready;
  logic        bin_valid;
  cplx16_t     bin;
  logic        bin_sop;
  ifft_job_t   bin_job;
  logic [N_STREAM-1:0] slot_free;
  logic        grid_busy;

  tba_fh_prb dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_prb_valid  (item_valid),
      .i_prb        (item),
      .o_prb_ready  (item_ready),
      .i_flush      (flush),
      .o_claim_valid(claim_valid),
      .o_claim      (claim),
      .i_claim_ready(claim_ready),
      .i_claim_write(claim_write),
      .o_wr_pend    (wr_pend),
      .o_grid_wvalid(prb_wvalid),
      .o_grid_wbeat (prb_wbeat),
      .i_grid_wready(prb_wready),
      .o_busy       (prb_busy)
  );

  assign prb_wready = grid_wready && gate;

  tba_grid u_grid (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_wvalid         (prb_wvalid && gate),
      .i_wbeat          (prb_wbeat),
      .o_wready         (grid_wready),
      .i_job_start_valid(job_valid),
      .i_job_start      (job),
      .o_job_start_ready(job_ready),
      .i_rb_written     ({N_STREAM{{MAX_RB{1'b1}}}}),
      .o_bin_valid      (bin_valid),
      .o_bin            (bin),
      .o_bin_sop        (bin_sop),
      .o_bin_job        (bin_job),
      .o_slot_free      (slot_free),
      .o_busy           (grid_busy)
  );

  // VALUES OF A PRB ITEM
  // BFP: 24 nine-bit mantissas packed from bit 7 of data byte 0, each times 2^e
  function automatic rb_vals_t item_vals(fh_prb_t it);
    rb_vals_t v;
    for (int k = 0; k < N_VALS; k++) begin
      if (it.bfp) begin
        int m;
        m = 0;
        for (int j = 0; j < 9; j++) begin
          int bitpos;
          bitpos = 9 * k + j;
          m = 2 * m + int'(it.data[8*(bitpos/8)+7-(bitpos%8)]);
        end
        if (m >= 256) m -= 512;
        v[k] = m * (1 << it.exponent);
      end else begin
        logic signed [15:0] w;
        w = {it.data[8*(2*k)+:8], it.data[8*(2*k+1)+:8]};
        v[k] = int'(w);
      end
    end
    return v;
  endfunction

  // Grid store rule: the smallest exponent every value fits with rounding, else 7
  function automatic rb_vals_t grid_decode(rb_vals_t v);
    rb_vals_t out;
    int       e_sel;
    e_sel = 7;
    for (int e = 7; e >= 0; e--) begin
      bit ok;
      int rnd;
      ok = 1'b1;
      rnd = (e == 0) ? 0 : (1 << (e - 1));
      for (int k = 0; k < N_VALS; k++) begin
        int m;
        m = (v[k] + rnd) >>> e;
        if (m < -256 || m > 255) ok = 1'b0;
      end
      if (ok) e_sel = e;
    end
    for (int k = 0; k < N_VALS; k++) begin
      int m;
      int rnd;
      rnd = (e_sel == 0) ? 0 : (1 << (e_sel - 1));
      m = (v[k] + rnd) >>> e_sel;
      if (m > 255) m = 255;
      if (m < -256) m = -256;
      out[k] = m * (1 << e_sel);
    end
    return out;
  endfunction

  // The same rule through the package's functions, as a check of grid_decode
  function automatic rb_vals_t pkg_decode(rb_vals_t v);
    rb_vals_t         out;
    logic [N_EXP-1:0] mask;
    logic [EXP_W-1:0] e;
    mask = '1;
    for (int k = 0; k < N_VALS; k++) mask = mask & fit_mask(comp_val_t'(v[k]));
    e = pick_exp(mask);
    for (int k = 0; k < N_VALS; k++) begin
      logic [MANT_W-1:0] m;
      m = mant_of(comp_sum_t'(v[k]) + round_bias(e), e);
      out[k] = int'($signed(m)) * (1 << e);
    end
    return out;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(rb_vals_t v, int b);
    logic [AXI_DATA_W-1:0] d;
    for (int r = 0; r < 4; r++) begin
      d[32*r+:16]    = 16'(v[2*(4*b+r)]);
      d[32*r+16+:16] = 16'(v[2*(4*b+r)+1]);
    end
    return d;
  endfunction

  // STIMULUS
  int exp_hist[8];
  int n_prb_bfp = 0;
  int n_prb_16 = 0;

  function automatic fh_prb_t bfp_item(int stream, int rb, int e);
    fh_prb_t      it;
    int           directed[4] = '{-256, 255, 0, -1};
    int           m[N_VALS];
    logic [215:0] bits;
    it = '0;
    it.kind = PRB_ITEM_PRB;
    it.stream = STREAM_W'(stream);
    it.rb = RB_W'(rb);
    it.bfp = 1'b1;
    it.exponent = 4'(e);
    for (int k = 0; k < N_VALS; k++) m[k] = $urandom_range(0, 511) - 256;
    // every PRB holds each directed mantissa at least once
    for (int j = 0; j < 4; j++) m[$urandom_range(6 * j, 6 * j + 5)] = directed[j];
    for (int k = 0; k < N_VALS; k++) bits[215-9*k-:9] = 9'(m[k]);
    for (int k = 0; k < 27; k++) it.data[8*k+:8] = bits[215-8*k-:8];
    return it;
  endfunction

  function automatic fh_prb_t wide_item(int stream, int rb);
    fh_prb_t it;
    int      directed[8] = '{32767, -32768, 0, -1, 1, 32640, -32704, 255};
    int      scale;
    it = '0;
    it.kind = PRB_ITEM_PRB;
    it.stream = STREAM_W'(stream);
    it.rb = RB_W'(rb);
    it.bfp = 1'b0;
    it.exponent = 4'($urandom());
    scale = 1 << $urandom_range(6, 15);
    for (int k = 0; k < N_VALS; k++) begin
      int x;
      case ($urandom_range(0, 3))
        0: x = directed[$urandom_range(0, 7)];
        1: x = $urandom_range(0, 65535) - 32768;
        default: x = $urandom_range(0, 2 * scale) - scale;
      endcase
      if (x > 32767) x = 32767;
      if (x < -32768) x = -32768;
      it.data[8*(2*k)+:8] = 8'(x >> 8);
      it.data[8*(2*k+1)+:8] = 8'(x);
    end
    return it;
  endfunction

  function automatic fh_prb_t end_item(int stream, bit good);
    fh_prb_t it;
    it = fh_prb_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                    $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    it.kind = PRB_ITEM_END;
    it.stream = STREAM_W'(stream);
    it.good = good;
    return it;
  endfunction

  // SCOREBOARD
  typedef struct {
    fh_claim_t claim;
    rb_vals_t  vals;
    bit        bfp;
  } claim_exp_t;

  typedef struct {
    grid_beat_t beat;
    rb_vals_t   vals;
    bit         bfp;
  } beat_exp_t;

  claim_exp_t exp_claims[$];
  beat_exp_t  exp_beats[$];
  int         grid_val[N_STREAM][MAX_RB][N_VALS];  // values as written
  bit         grid_known[N_STREAM][MAX_RB];
  bit         grid_bfp[N_STREAM][MAX_RB];
  int         exp_slot[MAX_RB][N_VALS];  // decoded values of the slot being read
  int         n_claims = 0;
  int         n_granted = 0;
  int         n_refused = 0;
  int         n_ends = 0;
  int         n_beats = 0;
  int         n_flushes = 0;
  int         n_flush_busy = 0;  // flushes with a claim shown or beats to write
  int         n_bins_checked = 0;
  int         grant_pct = 100;
  int         claim_min = 1;
  int         claim_max = 2;
  int         gate_pct = 100;
  int         pend_idle = 0;
  longint     first_beat = -1;
  longint     last_beat = -1;
  int         beat_stalls = 0;
  int         n_items_in = 0;
  int         n_prb_started = 0;
  bit         hold_check = 1'b0;
  int         hold_items = 0;  // items the throughput run sends

  always @(posedge clk) begin
    if (rst_n) begin
      // pending writes: high from the cycle after a grant until the last beat is taken
      if (exp_beats.size() > 0 && !wr_pend) fail($sformatf("o_wr_pend low with %0d beats to write", exp_beats.size()));
      pend_idle = (exp_beats.size() == 0) ? pend_idle + 1 : 0;
      if (pend_idle > 2 && wr_pend) fail("o_wr_pend high with nothing to write");
      // behind an END only the beats of its frame's last granted PRB may wait
      if (claim_valid && claim.kind == PRB_ITEM_END && exp_beats.size() > 3)
        fail($sformatf("END claim while %0d beats of granted PRBs are not written", exp_beats.size()));

      if (item_valid && item_ready && !flush) begin
        claim_exp_t c;
        n_items_in++;
        c.claim.kind = item.kind;
        c.claim.stream = item.stream;
        c.claim.rb = (item.kind == PRB_ITEM_PRB) ? item.rb : '0;
        c.claim.good = (item.kind == PRB_ITEM_END) ? item.good : 1'b0;
        c.bfp = item.bfp;
        if (item.kind == PRB_ITEM_PRB) c.vals = item_vals(item);
        exp_claims.push_back(c);
      end

      if (claim_valid && claim_ready) begin
        n_claims++;
        if (exp_claims.size() == 0) begin
          fail($sformatf("claim %p with no item", claim));
        end else begin
          claim_exp_t c;
          c = exp_claims.pop_front();
          if (claim.kind != c.claim.kind || claim.stream != c.claim.stream ||
              (claim.kind == PRB_ITEM_PRB && claim.rb != c.claim.rb) || (claim.kind == PRB_ITEM_END && claim.good != c.claim.good))
            fail($sformatf("claim %s stream %0d rb %0d good %0d, expected %s stream %0d rb %0d good %0d", claim.kind.name(),
                           claim.stream, claim.rb, claim.good, c.claim.kind.name(), c.claim.stream, c.claim.rb, c.claim.good));
          if (c.claim.kind == PRB_ITEM_END) begin
            n_ends++;
          end else if (claim_write) begin
            n_granted++;
            for (int b = 0; b < 3; b++) begin
              beat_exp_t e;
              e.beat.slot = c.claim.stream;
              e.beat.rb = c.claim.rb;
              e.beat.beat = 2'(b);
              e.beat.data = beat_data(c.vals, b);
              e.vals = c.vals;
              e.bfp = c.bfp;
              exp_beats.push_back(e);
            end
          end else begin
            n_refused++;
          end
        end
      end

      if (prb_wvalid && prb_wready && prb_wbeat.beat == 2'd2 && hold_check) begin
        // the unit has taken the next item by the time it ends this one
        if (n_items_in < n_prb_started + 2 && n_items_in < hold_items)
          fail($sformatf("PRB %0d written with only %0d items taken", n_prb_started, n_items_in));
        n_prb_started++;
      end
      if (prb_wvalid && !prb_wready && first_beat >= 0) beat_stalls++;
      if (prb_wvalid && prb_wready) begin
        n_beats++;
        if (first_beat < 0) first_beat = cycle;
        last_beat = cycle;
        if (exp_beats.size() == 0) begin
          fail($sformatf("grid beat slot %0d rb %0d beat %0d with no granted PRB", prb_wbeat.slot, prb_wbeat.rb, prb_wbeat.beat));
        end else begin
          beat_exp_t e;
          e = exp_beats.pop_front();
          if (prb_wbeat.slot != e.beat.slot || prb_wbeat.rb != e.beat.rb || prb_wbeat.beat != e.beat.beat) begin
            fail($sformatf("grid beat slot %0d rb %0d beat %0d, expected slot %0d rb %0d beat %0d", prb_wbeat.slot,
                           prb_wbeat.rb, prb_wbeat.beat, e.beat.slot, e.beat.rb, e.beat.beat));
          end else if (prb_wbeat.data != e.beat.data) begin
            for (int r = 0; r < 4; r++) begin
              if (prb_wbeat.data[32*r+:32] != e.beat.data[32*r+:32])
                fail($sformatf("slot %0d rb %0d RE %0d: I %0d Q %0d, expected I %0d Q %0d", e.beat.slot, e.beat.rb,
                               4 * e.beat.beat + r, $signed(prb_wbeat.data[32*r+:16]), $signed(prb_wbeat.data[32*r+16+:16]),
                               $signed(e.beat.data[32*r+:16]), $signed(e.beat.data[32*r+16+:16])));
            end
          end
          if (e.beat.beat == 2'd2) begin
            grid_known[e.beat.slot][e.beat.rb] = 1'b1;
            grid_bfp[e.beat.slot][e.beat.rb] = e.bfp;
            for (int k = 0; k < N_VALS; k++) grid_val[e.beat.slot][e.beat.rb][k] = e.vals[k];
          end
        end
      end
    end
  end

  // CLAIM RESPONDER
  // Answers each claim 1 or 2 cycles after it shows, never in a flush cycle.
  logic flush_soon = 1'b0;  // set a cycle ahead of i_flush

  task automatic claim_responder();
    forever begin
      @(posedge clk);
      if (rst_n && claim_valid && !flush) begin
        int d;
        d = $urandom_range(claim_min, claim_max);
        repeat (d - 1) @(posedge clk);
        @(negedge clk);
        if (claim_valid && !flush && !flush_soon) begin
          claim_ready = 1'b1;
          claim_write = ($urandom_range(0, 99) < grant_pct);
          @(negedge clk);
          claim_ready = 1'b0;
          claim_write = 1'b0;
        end
      end
    end
  endtask

  task automatic gater();
    forever begin
      @(negedge clk);
      gate = ($urandom_range(0, 99) < gate_pct);
    end
  endtask

  // ITEM DRIVER
  int idle_pct = 10;
  int flush_pct = 0;  // chance per item of a flush before it

  task automatic do_flush();
    @(negedge clk);
    item_valid = 1'b0;
    flush_soon = 1'b1;
    @(negedge clk);
    flush_soon = 1'b0;
    flush = 1'b1;
    n_flushes++;
    if (claim_valid || exp_beats.size() > 0) n_flush_busy++;
    @(negedge clk);
    flush = 1'b0;
    // everything held is dropped, so a granted PRB's remaining beats never come
    exp_claims = {};
    exp_beats = {};
  endtask

  task automatic send_item(fh_prb_t it);
    if ($urandom_range(0, 99) < flush_pct) do_flush();
    if ($urandom_range(0, 99) < idle_pct) begin
      @(negedge clk);
      item_valid = 1'b0;
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
    @(negedge clk);
    item_valid = 1'b1;
    item = it;
    forever begin
      @(posedge clk);
      if (item_ready) break;
    end
  endtask

  task automatic drain();
    int n;
    @(negedge clk);
    item_valid = 1'b0;
    n = 0;
    while ((exp_claims.size() > 0 || exp_beats.size() > 0 || prb_busy || grid_busy) && n < 100000) begin
      @(negedge clk);
      n++;
    end
    if (n >= 100000) fail($sformatf("not drained: %0d claims, %0d beats left", exp_claims.size(), exp_beats.size()));
    repeat (8) @(negedge clk);
  endtask

  // READ BACK
  int     job_count = 0;
  int     bins_left = 0;
  int     read_slot = -1;

  int n_frees[N_STREAM];

  always @(posedge clk) begin
    for (int s = 0; s < N_STREAM; s++) if (rst_n && slot_free[s]) n_frees[s]++;
  end

  task automatic read_slot_back(int slot);
    ifft_job_t jb;
    int        frees;
    frees = n_frees[slot];
    jb = '0;
    jb.id.stream = STREAM_W'(slot);
    jb.id.seq = SEQ_W'(job_count);
    jb.n_rb = RB_W'(MAX_RB);
    jb.first_rb = '0;
    jb.rb_cnt = RB_W'(MAX_RB);
    jb.fft_shift = 11'($urandom());
    jb.pages = page_list_t'({$urandom(), $urandom()});
    job_count++;
    @(negedge clk);
    job_valid = 1'b1;
    job = jb;
    forever begin
      @(posedge clk);
      if (job_ready) break;
    end
    @(negedge clk);
    job_valid = 1'b0;
    read_slot = slot;
    bins_left = NFFT;
    while (bins_left > 0 || n_frees[slot] == frees) @(negedge clk);
  endtask

  int bin_idx = 0;

  always @(posedge clk) begin
    if (rst_n && bin_valid) begin
      int sc;
      cplx16_t want;
      if (bin_sop) bin_idx = 0;
      else bin_idx++;
      if (bin_sop && int'(bin_job.id.stream) != read_slot) fail($sformatf("bins of slot %0d while slot %0d is read", bin_job.id.stream, read_slot));
      if (bins_left <= 0 || read_slot < 0) fail("bin with no job");
      sc = -1;
      if (bin_idx >= 1 && bin_idx <= 6 * MAX_RB) sc = 6 * MAX_RB + bin_idx - 1;
      else if (bin_idx >= NFFT - 6 * MAX_RB) sc = bin_idx - (NFFT - 6 * MAX_RB);
      want = '0;
      if (sc < 0 || grid_known[read_slot][sc/12]) begin
        if (sc >= 0) begin
          want.i = 16'(exp_slot[sc/12][2*(sc%12)]);
          want.q = 16'(exp_slot[sc/12][2*(sc%12)+1]);
        end
        n_bins_checked++;
        if (bin !== want)
          fail($sformatf("slot %0d bin %0d (rb %0d RE %0d): %0d/%0d, expected %0d/%0d", read_slot, bin_idx, sc / 12, sc % 12,
                         bin.i, bin.q, want.i, want.q));
      end
      bins_left--;
    end
  end

  // A BFP PRB must decode as sent, m x 2^e, and a 16-bit one by the store's own rule
  int n_bfp_rule_checked = 0;

  function automatic void expect_slot(int slot);
    for (int rb = 0; rb < MAX_RB; rb++) begin
      rb_vals_t v;
      rb_vals_t d;
      for (int k = 0; k < N_VALS; k++) v[k] = grid_val[slot][rb][k];
      d = grid_decode(v);
      if (grid_known[slot][rb] && d != pkg_decode(v)) fail($sformatf("testbench: rule models differ at slot %0d rb %0d", slot, rb));
      if (grid_known[slot][rb] && grid_bfp[slot][rb]) begin
        n_bfp_rule_checked++;
        if (d != v) fail($sformatf("testbench: the store's rule changes BFP values of slot %0d rb %0d", slot, rb));
        d = v;
      end
      for (int k = 0; k < N_VALS; k++) exp_slot[rb][k] = d[k];
    end
  endfunction

  task automatic read_back(bit slots[N_STREAM]);
    drain();
    for (int s = 0; s < N_STREAM; s++) begin
      if (slots[s]) begin
        expect_slot(s);
        read_slot_back(s);
      end
    end
  endtask

  // TESTS
  // Every exponent on every slot, all granted, read back exactly
  task automatic run_exact(int rounds);
    bit slots[N_STREAM];
    for (int r = 0; r < rounds; r++) begin
      for (int s = 0; s < N_STREAM; s++) slots[s] = 1'b1;
      for (int s = 0; s < N_STREAM; s++) begin
        for (int rb = 0; rb < MAX_RB; rb++) begin
          fh_prb_t it;
          if ((rb + r) % 5 == 4) begin
            it = wide_item(s, rb);
            n_prb_16++;
          end else begin
            it = bfp_item(s, rb, (rb + s + r) % 8);
            exp_hist[(rb + s + r) % 8]++;
            n_prb_bfp++;
          end
          send_item(it);
          if (rb % 20 == 19) send_item(end_item(s, 1'($urandom())));
        end
      end
      read_back(slots);
    end
  endtask

  // Random grants, END items, flushes and back-pressure
  task automatic run_random(int rounds, int n_items);
    bit slots[N_STREAM];
    int grant_keep;
    int flush_keep;
    // every RB known first, so a refused or flushed PRB that reaches the store shows
    grant_keep = grant_pct;
    flush_keep = flush_pct;
    grant_pct = 100;
    flush_pct = 0;
    for (int s = 0; s < N_STREAM; s++) begin
      slots[s] = 1'b1;
      for (int rb = 0; rb < MAX_RB; rb++) send_item(bfp_item(s, rb, $urandom_range(0, 7)));
    end
    send_item(end_item(0, 1'b1));
    read_back(slots);
    grant_pct = grant_keep;
    flush_pct = flush_keep;
    for (int r = 0; r < rounds; r++) begin
      int stream;
      for (int s = 0; s < N_STREAM; s++) slots[s] = 1'b0;
      stream = $urandom_range(0, N_STREAM - 1);
      for (int k = 0; k < n_items; k++) begin
        int roll;
        roll = $urandom_range(0, 99);
        if (roll < 8) begin
          send_item(end_item(stream, 1'($urandom())));
          stream = $urandom_range(0, N_STREAM - 1);
        end else if (roll < 30) begin
          send_item(wide_item(stream, $urandom_range(0, MAX_RB - 1)));
          n_prb_16++;
          slots[stream] = 1'b1;
        end else begin
          int e;
          e = $urandom_range(0, 7);
          exp_hist[e]++;
          n_prb_bfp++;
          send_item(bfp_item(stream, $urandom_range(0, MAX_RB - 1), e));
          slots[stream] = 1'b1;
        end
      end
      send_item(end_item(stream, 1'b1));
      read_back(slots);
    end
  endtask

  // One PRB every 3 cycles with the grid taking every beat and claims answered in one cycle
  task automatic run_throughput(int n);
    bit     slots[N_STREAM];
    longint span;
    drain();
    idle_pct = 0;
    gate_pct = 100;
    grant_pct = 100;
    claim_min = 1;
    claim_max = 1;
    first_beat = -1;
    beat_stalls = 0;
    for (int s = 0; s < N_STREAM; s++) slots[s] = 1'b0;
    slots[0] = 1'b1;
    n_items_in = 0;
    n_prb_started = 0;
    hold_items = n + 1;
    hold_check = 1'b1;
    for (int k = 0; k < n; k++) begin
      int e;
      e = k % 8;
      exp_hist[e]++;
      n_prb_bfp++;
      send_item(bfp_item(0, k % MAX_RB, e));
    end
    send_item(end_item(0, 1'b1));
    drain();
    hold_check = 1'b0;
    span = last_beat - first_beat + 1;
    $display("tb_fh_prb: %0d PRBs in %0d cycles, %0d held by the grid store", n, span, beat_stalls);
    if (span > 3 * n + beat_stalls) fail($sformatf("%0d PRBs took %0d cycles, %0d with the grid store's stalls", n, span, 3 * n + beat_stalls));
    read_back(slots);
  endtask

  // ASSERTIONS
  a_claim_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    claim_valid && !claim_ready |=> claim_valid && $stable(claim))
  else fail("claim dropped or changed before it was answered");

  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    prb_wvalid && !prb_wready |=> prb_wvalid && $stable(prb_wbeat))
  else fail("grid beat dropped or changed while held");

  a_flush_withdraw :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !claim_valid)
  else fail("claim still shown after a flush");

  // outputs are low from the second edge of the reset on
  int reset_edges = 0;

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_edges >= 2 |-> !claim_valid && !prb_wvalid && !wr_pend)
  else fail("outputs active in reset");

  // MAIN
  initial begin
    int rounds;
    int n_items;
    if (!$value$plusargs("test=%s", test_name)) test_name = "exact";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2;
    if (!$value$plusargs("items=%d", n_items)) n_items = 300;
    void'($value$plusargs("grant_pct=%d", grant_pct));
    void'($value$plusargs("gate_pct=%d", gate_pct));
    void'($value$plusargs("idle_pct=%d", idle_pct));
    void'($value$plusargs("flush_pct=%d", flush_pct));
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    fork
      claim_responder();
      gater();
    join_none

    case (test_name)
      "exact": run_exact(rounds);
      "random": run_random(rounds, n_items);
      "throughput": run_throughput(n_items);
      default: $fatal(1, "tb_fh_prb: unknown test %s", test_name);
    endcase
    drain();

    $display("tb_fh_prb: %s, %0d claims, %0d granted, %0d refused, %0d END, %0d beats, %0d flushes (%0d busy), %0d bins checked",
             test_name, n_claims, n_granted, n_refused, n_ends, n_beats, n_flushes, n_flush_busy, n_bins_checked);
    $display("tb_fh_prb: %0d BFP PRBs, by exponent 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d, %0d 16-bit PRBs", n_prb_bfp,
             exp_hist[0], exp_hist[1], exp_hist[2], exp_hist[3], exp_hist[4], exp_hist[5], exp_hist[6], exp_hist[7], n_prb_16);
    if (n_bins_checked == 0) fail("no bin checked");
    if (flush_pct > 0 && n_flush_busy == 0) fail("no flush met a claim or a PRB being written");
    if (test_name == "exact") begin
      foreach (exp_hist[e]) if (exp_hist[e] == 0) fail($sformatf("no PRB of exponent %0d", e));
    end
    if (n_errors == 0) $display("RESULT: PASS");
    else $fatal(1, "tb_fh_prb: %0d errors", n_errors);
    $finish;
  end

endmodule
