`timescale 1ns / 1ps
// Unit testbench of tba_rx_timer with tba_adc: ticks, records, commits, lock control and meters against a model.
module tb_rx_timer;
  import tba_pkg::*;
  import tba_rx_pkg::*;

  localparam longint F = FRAME_CYC;
  localparam longint SF_CYC = SUBFRAME_CYC;
  localparam longint N_IDX = ADC_PER_FRAME;
  localparam longint ADV_MAX = RX_ADVANCE_MAX;
  localparam int HIST = 64;  // cycles of expected beats and settings kept

  typedef enum int {
    M_UNLOCKED,
    M_LOCKED,
    M_FLUSH
  } mstate_e;

  typedef struct {
    longint  due;  // cycle in which o_rec_valid shows the record
    rx_rec_t rec;
  } exp_rec_t;

  typedef struct {
    longint    cycle;    // cycle in which o_beat shows it
    adc_beat_t beat;
    bit        cadence;
  } exp_beat_t;

  typedef struct {
    longint power;
    longint sum;
    int     filled;
    longint peak;
    longint clips;
    bit     latched;
    int     log2;
    int     level;
  } meter_model_t;

  // DUT
  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  logic                                frame_pulse = 1'b0;
  logic                                adc_valid = 1'b0;
  logic       [       N_ANT-1:0][31:0] adc_iq = '0;
  rx_cfg_t                             bank;
  logic                                req_pending = 1'b0;
  logic                                commit;
  logic       [RX_ADVANCE_W-1:0]       advance = '0;
  logic       [             9:0]       sfn_start = '0;
  logic                                relock = 1'b0;
  logic                                busy = 1'b0;
  logic                                locked;
  logic                                lock;
  logic                                flushing;
  adc_tick_t                           tick;
  logic       [            13:0]       frame_status;
  logic                                rec_valid;
  rx_rec_t                             rec;
  rx_evt_t                             timer_evt;
  adc_beat_t                           beat;
  meter_t     [       N_ANT-1:0]       meter;
  logic       [       N_ANT-1:0]       clr_peak = '0;
  logic       [       N_ANT-1:0]       clr_clip = '0;
  rx_evt_t                             adc_evt;

  always #1 clk = ~clk;

  tba_rx_timer u_timer (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_frame_pulse (frame_pulse),
      .i_adc_valid   (adc_valid),
      .i_cfg         (bank),
      .i_commit_req  (req_pending),
      .o_commit      (commit),
      .i_rx_advance  (advance),
      .i_sfn_init    (sfn_start),
      .i_relock      (relock),
      .i_flush_busy  (busy),
      .o_locked      (locked),
      .o_lock        (lock),
      .o_flushing    (flushing),
      .o_tick        (tick),
      .o_frame_status(frame_status),
      .o_rec_valid   (rec_valid),
      .o_rec         (rec),
      .o_evt         (timer_evt)
  );

  tba_adc u_adc (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_adc_valid     (adc_valid),
      .i_adc_iq        (adc_iq),
      .i_tick          (tick),
      .i_cfg           (bank),
      .o_beat          (beat),
      .o_meter         (meter),
      .i_meter_clr_peak(clr_peak),
      .i_meter_clr_clip(clr_clip),
      .o_evt           (adc_evt)
  );

  // RESULTS
  string  test_name;
  int     errors = 0;
  longint cyc = 0;
  int     n_rec = 0;
  int     n_sof = 0;
  int     n_idx = 0;
  int     n_commit = 0;
  int     n_pulse_err = 0;
  int     n_cadence = 0;
  int     n_beats = 0;
  int     n_windows = 0;
  int     n_clips = 0;
  int     n_locks = 0;
  int     n_flush_end = 0;
  int     n_ignored_pulse = 0;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 30) $error("tb_rx_timer: cycle %0d: %s", cyc, msg);
    if (errors == 200) $fatal(1, "RESULT: FAIL (too many errors)");
  endfunction

  // STIMULUS SCHEDULE (absolute cycles, filled at least two cycles ahead)
  bit      pulse_at                                                    [longint];
  bit      relock_at                                                   [longint];
  bit      reset_at                                                    [longint];
  rx_cfg_t request_at                                                  [longint];
  longint  busy_from                                                   [$];
  longint  busy_to                                                     [$];

  longint  train_start = -1;  // pulses every frame from here
  rx_cfg_t reset_bank;
  rx_cfg_t shadow;
  bit      adc_on = 1'b1;
  int      valid_phase = 0;  // valids in cycles equal to this modulo 4
  int      drop_rate = 0;  // per 1000 phase cycles
  int      extra_rate = 0;  // per 1000 other cycles
  int      clear_rate = 0;  // per 1000 cycles
  bit      commit_seen = 1'b0;

  function automatic cplx16_t random_sample();
    cplx16_t x;
    int      kind;
    kind = $urandom_range(15);
    x.i  = 16'($urandom());
    x.q  = 16'($urandom());
    if (kind == 0) begin
      x.i = 16'sh7FFF;
      x.q = -16'sh8000;
    end else if (kind < 10) begin
      x.i = x.i >>> 2;
      x.q = x.q >>> 4;
    end
    return x;
  endfunction

  function automatic bit busy_in(longint n);
    foreach (busy_from[k]) begin
      if (n >= busy_from[k] && n <= busy_to[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Inputs of cycle n are set at the falling edge before it
  always @(negedge clk) begin
    longint n;
    bit     on_phase;
    bit     v;
    n = cyc + 1;
    rst_n = !reset_at.exists(n);
    if (commit_seen) begin
      bank = shadow;
      req_pending = 1'b0;
    end
    commit_seen = commit && rst_n;
    if (!rst_n) begin
      bank = reset_bank;
      shadow = reset_bank;
      req_pending = 1'b0;
      commit_seen = 1'b0;
    end
    if (request_at.exists(n)) begin
      shadow = request_at[n];
      req_pending = 1'b1;
    end
    frame_pulse = pulse_at.exists(n);
    if (train_start >= 0 && n > train_start && (n - train_start) % F == 0) frame_pulse = 1'b1;
    relock = relock_at.exists(n);
    busy = busy_in(n);
    on_phase = (n % 4) == longint'(valid_phase);
    v = adc_on && on_phase;
    if (adc_on && on_phase && $urandom_range(999) < drop_rate) v = 1'b0;
    if (adc_on && !on_phase && $urandom_range(999) < extra_rate) v = 1'b1;
    adc_valid = v;
    if (v) begin
      for (int a = 0; a < N_ANT; a++) adc_iq[a] = random_sample();
    end else begin
      adc_iq = {N_ANT{32'hDEAD_BEEF}};
    end
    clr_peak = '0;
    clr_clip = '0;
    if (clear_rate > 0 && $urandom_range(999) < clear_rate) clr_peak = 4'($urandom());
    if (clear_rate > 0 && $urandom_range(999) < clear_rate) clr_clip = 4'($urandom());
  end

  // MODEL STATE
  mstate_e             m_state;
  bit                  m_on = 1'b0;  // expectations exist for this cycle
  longint              m_relock_cyc;
  longint              m_last_slot;
  longint              m_p;
  longint              m_s0;
  int                  m_sfn0;
  rx_cfg_t             m_bank;  // bank in force for the next frame start
  exp_rec_t            rec_q                                             [    $];
  adc_tick_t           exp_tick;
  bit                  exp_idx_on;
  logic         [13:0] exp_status;
  bit                  exp_commit;
  bit                  exp_pulse_err;
  exp_beat_t           beat_hist                                         [ HIST];
  int                  level_hist                                        [ HIST];
  int                  log2_hist                                         [ HIST];
  meter_model_t        mm                                                [N_ANT];
  int                  n_expected_commit = 0;
  int                  n_expected_pulse_err = 0;

  function automatic int hslot(longint n);
    return int'(n % HIST);
  endfunction

  function automatic longint mod_floor(longint a, longint b);
    longint r;
    r = a % b;
    return (r < 0) ? r + b : r;
  endfunction

  function automatic bit rb_ok(logic [RB_W-1:0] n_rb);
    return n_rb >= 6 && n_rb <= MAX_RB;
  endfunction

  // Records of one frame from the specification, carrier 0 at the tick of
  // the symbol start and carrier 1 one cycle later
  function automatic void expect_frame(longint start, logic [9:0] sfn, rx_cfg_t b);
    exp_rec_t per_car[N_CAR][$];
    for (int c = 0; c < N_CAR; c++) begin
      int t;
      int up;
      bit on;
      t  = 0;
      up = (b.uppts_sym > 2) ? 2 : int'(b.uppts_sym);
      on = b.car_en[c] && rb_ok(b.n_rb[c]);
      for (int sf = 0; sf < N_SUBFRAME; sf++) begin
        bit ext;
        int n_sym;
        int kind;
        ext   = b.cp_ext_mask[c][sf];
        n_sym = ext ? SYM_PER_SF_EXT : SYM_PER_SF_NORM;
        kind  = int'(b.tdd_pattern[sf]);
        for (int s = 0; s < n_sym; s++) begin
          int cp;
          bit take;
          cp = ext ? CP_EXT : ((s == 0 || s == 7) ? CP_NORM_FIRST : CP_NORM);
          if (kind == 0) take = 1'b0;
          else if (kind == 1) take = on && (s >= n_sym - up);
          else take = on;
          if (take) begin
            exp_rec_t e;
            e.due            = start + 16 * longint'(t) + 1 + c;
            e.rec            = '0;
            e.rec.car        = 1'(c);
            e.rec.sfn        = sfn;
            e.rec.subframe   = 4'(sf);
            e.rec.symbol     = 4'(s);
            e.rec.cp_ext     = ext;
            e.rec.win_start  = TS_IDX_W'(t + cp - int'(b.fft_adv[c]));
            e.rec.n_rb       = b.n_rb[c];
            e.rec.comp       = b.comp[c];
            e.rec.fft_shift  = b.fft_shift[c];
            e.rec.last_of_sf = (s == n_sym - 1);
            per_car[c].push_back(e);
          end
          t = t + cp + NFFT;
        end
        if (t != (sf + 1) * SUBFRAME_TS) $fatal(1, "tb_rx_timer: model subframe length %0d", t);
      end
    end
    while (per_car[0].size() > 0 || per_car[1].size() > 0) begin
      int pick;
      if (per_car[1].size() == 0) pick = 0;
      else if (per_car[0].size() == 0) pick = 1;
      else pick = (per_car[0][0].due < per_car[1][0].due) ? 0 : 1;
      if (rec_q.size() > 0 && rec_q[$].due >= per_car[pick][0].due)
        $fatal(1, "tb_rx_timer: model records out of order");
      rec_q.push_back(per_car[pick].pop_front());
    end
  endfunction

  function automatic string rec_text(rx_rec_t r);
    return $sformatf(
        "car %0d sfn %0d sf %0d sym %0d ext %0d win %0d rb %0d comp %0d shift %h last %0d",
        r.car,
        r.sfn,
        r.subframe,
        r.symbol,
        r.cp_ext,
        r.win_start,
        r.n_rb,
        r.comp,
        r.fft_shift,
        r.last_of_sf
    );
  endfunction

  // CHECKS OF THE OUTPUTS OF CYCLE n
  task automatic check_outputs(longint n);
    exp_beat_t eb;
    if (tick.slot !== exp_tick.slot || tick.aligned !== exp_tick.aligned || tick.sof !== exp_tick.sof)
      fail($sformatf(
           "tick slot/aligned/sof %b%b%b, expected %b%b%b",
           tick.slot,
           tick.aligned,
           tick.sof,
           exp_tick.slot,
           exp_tick.aligned,
           exp_tick.sof
           ));
    if (exp_idx_on) begin
      n_idx++;
      if (tick.idx !== exp_tick.idx)
        fail($sformatf("tick idx %0d, expected %0d", tick.idx, exp_tick.idx));
    end
    if (exp_tick.sof) n_sof++;
    if (frame_status !== exp_status)
      fail($sformatf("frame status %h, expected %h", frame_status, exp_status));
    if (commit !== exp_commit) fail($sformatf("o_commit %b, expected %b", commit, exp_commit));
    if (commit) n_commit++;
    if (timer_evt !== (exp_pulse_err ? rx_evt_t'(1) : rx_evt_t'(0)))
      fail($sformatf("timer events %b, expected pulse_err %b", timer_evt, exp_pulse_err));
    if (timer_evt.pulse_err) n_pulse_err++;

    // records
    while (rec_q.size() > 0 && rec_q[0].due < n) begin
      fail($sformatf("record missing: %s", rec_text(rec_q[0].rec)));
      void'(rec_q.pop_front());
    end
    if (rec_q.size() > 0 && rec_q[0].due == n) begin
      exp_rec_t e;
      e = rec_q.pop_front();
      if (rec_valid !== 1'b1) fail($sformatf("record missing: %s", rec_text(e.rec)));
      else if (rec !== e.rec)
        fail($sformatf("record %s, expected %s", rec_text(rec), rec_text(e.rec)));
      else n_rec++;
    end else if (rec_valid !== 1'b0) begin
      fail($sformatf("unexpected record %s", rec_text(rec)));
    end

    // ADC beat and cadence
    eb = beat_hist[hslot(n)];
    if (eb.cycle != n) begin
      eb.beat    = '0;
      eb.cadence = 1'b0;
    end
    if (beat.valid !== eb.beat.valid)
      fail($sformatf("beat valid %b, expected %b", beat.valid, eb.beat.valid));
    else if (eb.beat.valid) begin
      n_beats++;
      if (beat.sof !== eb.beat.sof || beat.aligned !== eb.beat.aligned || beat.iq !== eb.beat.iq ||
          (eb.beat.aligned && beat.idx !== eb.beat.idx))
        fail($sformatf(
             "beat %0d/%0d/%0d/%h, expected %0d/%0d/%0d/%h",
             beat.sof,
             beat.aligned,
             beat.idx,
             beat.iq,
             eb.beat.sof,
             eb.beat.aligned,
             eb.beat.idx,
             eb.beat.iq
             ));
    end
    if (adc_evt !== (eb.cadence ? rx_evt_t'(2) : rx_evt_t'(0)))
      fail($sformatf("ADC events %b, expected cadence %b", adc_evt, eb.cadence));
    if (adc_evt.cadence) n_cadence++;

    for (int a = 0; a < N_ANT; a++) begin
      if (meter[a].power !== 48'(mm[a].power) || meter[a].peak !== 32'(mm[a].peak) ||
          meter[a].clip !== 32'(mm[a].clips))
        fail($sformatf(
             "antenna %0d meters %0d/%0d/%0d, model %0d/%0d/%0d",
             a,
             meter[a].power,
             meter[a].peak,
             meter[a].clip,
             mm[a].power,
             mm[a].peak,
             mm[a].clips
             ));
    end
  endtask

  // METER MODEL: the beat shown in cycle n - 4 reaches the counters at the end of cycle n
  function automatic void meter_step(longint n);
    exp_beat_t eb;
    eb = beat_hist[hslot(n-4)];
    if (eb.cycle != n - 4) eb.beat = '0;
    for (int a = 0; a < N_ANT; a++) begin
      cplx16_t x;
      longint  ii;
      longint  qq;
      longint  mag;
      bit      over;
      int      level;
      int      log2;
      bit      take;
      take = eb.beat.valid;
      x    = eb.beat.iq[a];
      ii   = longint'(x.i);
      qq   = longint'(x.q);
      mag  = ii * ii + qq * qq;
      if (take && eb.beat.sof) begin
        mm[a].latched = 1'b1;
        mm[a].level   = level_hist[hslot(n - 4)];
        mm[a].log2    = log2_hist[hslot(n - 4)];
      end
      level = mm[a].latched ? mm[a].level : level_hist[hslot(n-2)];
      log2  = mm[a].latched ? mm[a].log2 : log2_hist[hslot(n)];
      if (log2 > 16) log2 = 16;
      over = (ii < 0 ? -ii : ii) >= level || (qq < 0 ? -qq : qq) >= level;
      if (clr_peak[a]) mm[a].peak = take ? mag : 0;
      else if (take && mag > mm[a].peak) mm[a].peak = mag;
      if (clr_clip[a]) mm[a].clips = (take && over) ? 1 : 0;
      else if (take && over && mm[a].clips != 64'hFFFF_FFFF) mm[a].clips++;
      if (take) begin
        if (over) n_clips++;
        if (eb.beat.sof) begin
          mm[a].sum    = 0;
          mm[a].filled = 0;
        end
        mm[a].sum = mm[a].sum + mag;
        mm[a].filled++;
        if (mm[a].filled >= (1 << log2)) begin
          mm[a].power  = mm[a].sum;
          mm[a].sum    = 0;
          mm[a].filled = 0;
          n_windows++;
        end
      end
    end
  endfunction

  function automatic void model_reset(longint n);
    m_state     = M_UNLOCKED;
    m_last_slot = n - 3;  // the first cycle after reset is a slot
    m_bank      = reset_bank;
    rec_q.delete();
    exp_tick      = '0;
    exp_idx_on    = 1'b0;
    exp_status    = '0;
    exp_commit    = 1'b0;
    exp_pulse_err = 1'b0;
    for (int k = 0; k < HIST; k++) beat_hist[k].cycle = -1;
    for (int a = 0; a < N_ANT; a++) mm[a] = '{0, 0, 0, 0, 0, 0, 0, 0};
  endfunction

  // Expectations of cycle n + 1 (timer) and n + 2 (ADC) from the inputs of cycle n
  function automatic void model_step(longint n);
    bit        kill;
    bit        take_lock;
    bit        slot;
    bit        aligned;
    bit        flush_over;
    exp_beat_t eb;
    longint    d;

    kill      = relock && m_state != M_FLUSH;
    take_lock = m_state == M_UNLOCKED && frame_pulse && !relock;
    if (lock !== take_lock) fail($sformatf("o_lock %b, expected %b", lock, take_lock));
    if (locked !== (m_state == M_LOCKED || take_lock)) fail($sformatf("o_locked %b", locked));
    if (flushing !== (m_state == M_FLUSH)) fail($sformatf("o_flushing %b", flushing));
    if (frame_pulse && !take_lock && m_state != M_LOCKED) n_ignored_pulse++;

    exp_pulse_err = m_state == M_LOCKED && (frame_pulse != (mod_floor(n - m_p, F) == 0));
    if (exp_pulse_err) n_expected_pulse_err++;

    slot = (m_state != M_LOCKED && adc_valid) || (n - m_last_slot == 4);
    if (slot) m_last_slot = n;

    if (take_lock) begin
      longint adv;
      longint due;
      adv    = (advance > ADV_MAX) ? ADV_MAX : longint'(advance);
      due    = n + F - adv;
      m_s0   = due + mod_floor(m_last_slot - due, 4);
      m_p    = n;
      m_sfn0 = int'(sfn_start);
      n_locks++;
    end

    flush_over = m_state == M_FLUSH && (n - m_relock_cyc) >= RX_FLUSH_DRAIN && !busy;
    if (kill) begin
      m_state      = M_FLUSH;
      m_relock_cyc = n;
      while (rec_q.size() > 0 && rec_q[$].due > n) void'(rec_q.pop_back());
    end else if (take_lock) begin
      m_state = M_LOCKED;
    end else if (flush_over) begin
      m_state = M_UNLOCKED;
      n_flush_end++;
    end
    aligned          = m_state == M_LOCKED;

    exp_tick         = '0;
    exp_tick.slot    = slot;
    exp_tick.aligned = aligned;
    exp_idx_on       = aligned && slot;
    exp_status       = '0;
    exp_commit       = 1'b0;
    if (aligned && slot) begin
      if (mod_floor(n - m_s0, 4) != 0) $fatal(1, "tb_rx_timer: model slot off the frame grid");
      d = (n - m_s0) / 4;
      exp_tick.idx = ADC_IDX_W'(mod_floor(d, N_IDX));
      exp_tick.sof = n >= m_s0 && mod_floor(n - m_s0, F) == 0;
      exp_commit = !take_lock && req_pending && exp_tick.idx == ADC_IDX_W'(N_IDX - 4);
    end
    if (aligned && n >= m_s0) begin
      longint f;
      longint in_frame;
      f          = (n - m_s0) / F;
      in_frame   = (n - m_s0) % F;
      exp_status = {4'(in_frame / SF_CYC), 10'((m_sfn0 + f) % 1024)};
    end
    if (exp_commit) begin
      m_bank = shadow;
      n_expected_commit++;
    end
    if (exp_tick.sof) expect_frame(n, exp_status[9:0], m_bank);

    eb.cycle              = n + 2;
    eb.beat               = '0;
    eb.beat.valid         = slot;
    eb.beat.sof           = exp_tick.sof;
    eb.beat.aligned       = aligned;
    eb.beat.idx           = exp_tick.idx;
    eb.beat.iq            = adc_valid ? adc_iq : '0;
    eb.cadence            = aligned && (slot ? !adc_valid : adc_valid);
    beat_hist[hslot(n+2)] = eb;
  endfunction

  always @(posedge clk) begin
    cyc++;
    level_hist[hslot(cyc)] = int'(bank.clip_level);
    log2_hist[hslot(cyc)]  = int'(bank.meter_log2);
    if (m_on) check_outputs(cyc);
    if (!rst_n) begin
      if (lock !== 1'b0) fail("o_lock during reset");
      model_reset(cyc);
      m_on = 1'b1;
    end else if (m_on) begin
      meter_step(cyc);
      model_step(cyc);
    end
  end

  // BANKS
  function automatic rx_cfg_t random_bank();
    rx_cfg_t b;
    logic [$bits(rx_cfg_t)-1:0] bits;
    for (int k = 0; k < $bits(rx_cfg_t); k += 32) bits[k+:32] = $urandom();
    b = rx_cfg_t'(bits);
    b.meter_log2 = 5'($urandom_range(2, 6));
    b.clip_level = 16'($urandom_range(2000, 30000));
    return b;
  endfunction

  function automatic rx_cfg_t fdd_bank();
    rx_cfg_t b;
    b = random_bank();
    for (int sf = 0; sf < N_SUBFRAME; sf++) b.tdd_pattern[sf] = SF_UL;
    b.uppts_sym = 2'd0;
    b.car_en = 2'b11;
    b.n_rb[0] = 7'd100;
    b.n_rb[1] = 7'($urandom_range(6, 99));
    b.comp = 2'b10;
    b.cp_ext_mask[0] = 10'b00_0000_0000;
    b.cp_ext_mask[1] = 10'b00_0000_0010;
    b.fft_adv[0] = 7'd127;
    b.fft_adv[1] = 7'($urandom_range(0, 126));
    return b;
  endfunction

  // WAITS
  task automatic wait_cycle(longint n);
    while (cyc < n) @(negedge clk);
  endtask

  task automatic lock_at(longint n);
    if (n < cyc + 2) $fatal(1, "tb_rx_timer: lock scheduled too late");
    pulse_at[n] = 1'b1;
    wait_cycle(n);
    @(negedge clk);
    if (m_p != n || m_state != M_LOCKED) fail($sformatf("no lock at cycle %0d", n));
  endtask

  // Relock now and wait for the flush to end
  task automatic relock_and_wait(input longint busy_len);
    longint r;
    r = cyc + 2;
    relock_at[r] = 1'b1;
    if (busy_len > 0) begin
      busy_from.push_back(r + 2);
      busy_to.push_back(r + 1 + busy_len);
    end
    wait_cycle(r + 1);
    while (m_state == M_FLUSH) @(negedge clk);
  endtask

  task automatic run_records(longint last_cycle);
    wait_cycle(last_cycle);
  endtask

  // TESTS
  task automatic test_fdd();
    reset_bank  = fdd_bank();
    valid_phase = 2;
    advance  = RX_ADVANCE_W'(ADV_MAX - 5);
    sfn_start    = 10'd517;
    clear_rate  = 2;
    lock_at(1003);
    run_records(m_s0 + 2 * SF_CYC + 40000);
  endtask

  // S subframes in 0 and 1 under both CP types, code 3 in 2, D in 3
  task automatic test_tdd(int uppts);
    rx_cfg_t b;
    b = fdd_bank();
    b.tdd_pattern = '0;
    b.tdd_pattern[0] = SF_SPECIAL;
    b.tdd_pattern[1] = SF_SPECIAL;
    b.tdd_pattern[2] = 2'd3;
    b.tdd_pattern[3] = SF_DL;
    b.tdd_pattern[4] = SF_UL;
    b.uppts_sym = 2'(uppts);
    b.cp_ext_mask[0] = 10'b00_0001_0001;
    b.cp_ext_mask[1] = 10'b00_0000_0110;
    reset_bank  = b;
    valid_phase = 1;
    advance  = RX_ADVANCE_W'(ADV_MAX - 2);
    sfn_start    = 10'd3;
    lock_at(2000);
    run_records(m_s0 + 4 * SF_CYC + 50000);
  endtask

  // Advances at every phase modulo 16 against every valid phase, then far ones
  task automatic test_phases();
    longint advances[$];
    logic [RB_W-1:0] rb_edges[6] = '{7'd5, 7'd6, 7'd100, 7'd101, 7'd0, 7'd127};
    for (int k = 0; k < 16; k++) advances.push_back(ADV_MAX - k);
    advances.push_back(ADV_MAX + 1);
    advances.push_back((1 << RX_ADVANCE_W) - 1);
    advances.push_back(0);
    advances.push_back(1);
    advances.push_back(2);
    advances.push_back(3);
    advances.push_back(1000);
    advances.push_back(2457601);
    reset_bank = fdd_bank();
    wait_cycle(6);
    foreach (advances[k]) begin
      rx_cfg_t b;
      // RB counts on both sides of the receive range
      b = fdd_bank();
      b.n_rb[1] = rb_edges[k%6];
      b.cp_ext_mask[1] = (k % 2 == 1) ? '1 : '0;
      request_at[cyc+3] = b;
      advance  = RX_ADVANCE_W'(advances[k]);
      valid_phase = (k / 4) % 4;
      sfn_start    = 10'(k * 37);
      lock_at(cyc + 5 + (k % 3));
      if (m_s0 - m_p < 20000) run_records(m_s0 + 16 * 4800);
      else run_records(m_p + 3000);
      relock_and_wait(0);
    end
  endtask

  // Commits at the first frame and at a frame boundary, SFN wrap, an early pulse
  task automatic test_commit();
    rx_cfg_t b1;
    rx_cfg_t b2;
    reset_bank         = fdd_bank();
    b1                 = fdd_bank();
    b1.cp_ext_mask[0]  = 10'b10_0000_0001;
    b1.n_rb[1]         = 7'd25;
    b2                 = fdd_bank();
    b2.n_rb[0]         = 7'd15;
    b2.comp            = 2'b01;
    b2.fft_adv[0]      = 7'd0;
    b2.cp_ext_mask[1]  = 10'b00_0000_0001;
    b2.meter_log2      = 5'd3;
    valid_phase        = 3;
    advance            = RX_ADVANCE_W'(ADV_MAX - 11);
    sfn_start          = 10'd1023;
    request_at[500]    = b1;
    train_start        = 900;
    pulse_at[900+3000] = 1'b1;
    lock_at(900);
    wait_cycle(m_s0 + 100000);
    request_at[cyc+2] = b2;
    run_records(m_s0 + F + 80000);
    if (n_expected_commit != 2 || n_expected_pulse_err != 1) fail("commit or pulse plan not met");
  endtask

  // A request just after the cut-off waits for the next frame, across a relock
  task automatic test_commit_edge();
    rx_cfg_t b;
    reset_bank = fdd_bank();
    valid_phase = 0;
    advance = RX_ADVANCE_W'(ADV_MAX - 7);
    wait_cycle(6);
    lock_at(700);
    b = fdd_bank();
    b.n_rb[0] = 7'd6;
    request_at[m_s0-15] = b;
    run_records(m_s0 + 30000);
    if (n_expected_commit != 0) fail("request after the cut-off committed at once");
    relock_and_wait(200);
    lock_at(cyc + 9);
    run_records(m_s0 + 30000);
    if (n_expected_commit != 1) fail("pending request not served after the relock");
    relock_and_wait(0);
    advance = RX_ADVANCE_W'(ADV_MAX - 1);
    lock_at(cyc + 4);
    b = fdd_bank();
    b.car_en = 2'b10;
    request_at[m_s0-16] = b;
    run_records(m_s0 + 30000);
    if (n_expected_commit != 2) fail("request at the cut-off not served");
    // a relock in the cycle of the commit slot takes the commit with it
    relock_and_wait(0);
    lock_at(cyc + 6);
    b = fdd_bank();
    request_at[cyc+20] = b;
    relock_at[m_s0-16] = 1'b1;
    wait_cycle(m_s0);
    while (m_state == M_FLUSH) @(negedge clk);
    if (n_expected_commit != 2) fail("commit in a relock cycle");
    lock_at(cyc + 5);
    run_records(m_s0 + 30000);
    if (n_expected_commit != 3) fail("request pending at the relock not served");
  endtask

  // Early, missing and late pulses, time base kept across them
  task automatic test_pulses();
    reset_bank = fdd_bank();
    valid_phase = 1;
    advance = RX_ADVANCE_W'(ADV_MAX - 9);
    pulse_at[400+4000] = 1'b1;
    pulse_at[400+F-2] = 1'b1;
    pulse_at[400+F+7] = 1'b1;
    lock_at(400);
    run_records(m_s0 + F + 40000);
    if (n_expected_pulse_err != 4)
      fail($sformatf("%0d pulse errors planned, 4 expected", n_expected_pulse_err));
  endtask

  // Relock while unlocked, busy handshakes, ignored pulses and relocks
  task automatic test_relock();
    longint r;
    reset_bank = fdd_bank();
    valid_phase = 2;
    advance = RX_ADVANCE_W'(ADV_MAX - 3);
    // relock before any lock, pulses during the flush and in its last cycle
    r = 50;
    relock_at[r] = 1'b1;
    pulse_at[r+600] = 1'b1;
    pulse_at[r+RX_FLUSH_DRAIN] = 1'b1;
    lock_at(r + RX_FLUSH_DRAIN + 1);
    run_records(m_s0 + 20000 + 3);
    // busy past the drain, a second relock during the flush
    r = cyc + 2;
    relock_at[r] = 1'b1;
    relock_at[r+300] = 1'b1;
    busy_from.push_back(r + 2);
    busy_to.push_back(r + 1500);
    pulse_at[r+RX_FLUSH_DRAIN] = 1'b1;
    pulse_at[r+1501] = 1'b1;
    lock_at(r + 1502);
    if (n_flush_end != 2) fail("flush did not end at the first cycle with busy low");
    run_records(m_s0 + 40000);
    // busy falling exactly when the drain ends
    r = cyc + 2;
    relock_at[r] = 1'b1;
    busy_from.push_back(r + 1);
    busy_to.push_back(r + RX_FLUSH_DRAIN - 1);
    lock_at(r + RX_FLUSH_DRAIN + 1);
    run_records(m_s0 + 5000);
    // relock and pulse in one unlocked cycle: the relock wins
    relock_and_wait(0);
    r = cyc + 3;
    relock_at[r] = 1'b1;
    pulse_at[r] = 1'b1;
    wait_cycle(r + 1);
    if (m_state != M_FLUSH) fail("pulse beat the relock");
    lock_at(r + RX_FLUSH_DRAIN + 1);
    run_records(m_s0 + 40000);
    if (n_ignored_pulse < 4) fail("too few ignored pulses");
    // relock with the record of symbol 1 in each pipeline stage
    for (int back = 0; back <= 6; back++) begin
      relock_and_wait(0);
      lock_at(cyc + 3 + back);
      r = m_s0 + 16 * (CP_NORM_FIRST + NFFT) + 1 - back;
      relock_at[r] = 1'b1;
      run_records(r + 20);
    end
  endtask

  // Reset in mid-run, a pulse and a valid in the first cycle after it
  task automatic test_reset();
    longint  r;
    rx_cfg_t b;
    reset_bank = fdd_bank();
    valid_phase = 0;
    advance = RX_ADVANCE_W'(ADV_MAX - 6);
    lock_at(333);
    b = fdd_bank();
    b.n_rb[1] = 7'd50;
    request_at[cyc+10] = b;
    run_records(m_s0 + 16 * 2300 + 7);
    r = cyc + 2;
    for (longint k = r; k < r + 3; k++) reset_at[k] = 1'b1;
    pulse_at[r+1] = 1'b1;
    valid_phase   = int'((r + 3) % 4);
    lock_at(r + 3);
    run_records(m_s0 + 40000);
    // reset during a flush, then a valid alone in the first cycle after it
    r = cyc + 2;
    relock_at[r] = 1'b1;
    for (longint k = r + 500; k < r + 504; k++) reset_at[k] = 1'b1;
    valid_phase = int'((r + 504) % 4);
    wait_cycle(r + 505);
    if (m_state != M_UNLOCKED) fail("reset did not end the flush");
    lock_at(cyc + 10);
    run_records(m_s0 + 20000);
  endtask

  // Missing and extra valids, locked and unlocked, meters with short windows
  task automatic test_cadence();
    rx_cfg_t b;
    b = fdd_bank();
    b.meter_log2 = 5'd2;
    b.clip_level = 16'd4000;
    reset_bank = b;
    valid_phase = 3;
    drop_rate = 40;
    extra_rate = 20;
    clear_rate = 5;
    advance = RX_ADVANCE_W'(ADV_MAX - 13);
    wait_cycle(3000);
    lock_at(cyc + 5);
    run_records(m_s0 + 60000);
    adc_on = 1'b0;
    run_records(cyc + 200);
    adc_on = 1'b1;
    relock_and_wait(100);
    valid_phase = 0;
    run_records(cyc + 3000);
  endtask

  // Random banks, phases, advances and events
  task automatic test_random();
    for (int round = 0; round < 3; round++) begin
      rx_cfg_t b;
      b = random_bank();
      for (int c = 0; c < N_CAR; c++) b.n_rb[c] = 7'($urandom_range(0, 110));
      b.car_en = 2'b11;
      if ($urandom_range(4) == 0) b.clip_level = '0;
      if (round == 0) begin
        reset_bank = random_bank();
        wait_cycle(6);
      end
      valid_phase = $urandom_range(3);
      drop_rate   = $urandom_range(0, 5);
      extra_rate  = $urandom_range(0, 5);
      clear_rate  = $urandom_range(0, 3);
      advance  = RX_ADVANCE_W'(ADV_MAX - $urandom_range(0, 20000));
      sfn_start    = 10'($urandom());
      request_at[cyc+3] = b;
      lock_at(cyc + 4 + $urandom_range(0, 7));
      run_records(m_s0 + SF_CYC + $urandom_range(0, 100000));
      case ($urandom_range(
          2
      ))
        0: relock_and_wait($urandom_range(0, 2000));
        1: begin
          longint r;
          r = cyc + 2;
          for (longint k = r; k < r + 1 + $urandom_range(0, 3); k++) reset_at[k] = 1'b1;
          wait_cycle(r + 6);
        end
        default: relock_and_wait(0);
      endcase
    end
  endtask

  initial begin
    longint min_rec;
    longint exact_rec;
    bank = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fdd";
    reset_bank = fdd_bank();
    for (longint k = 1; k <= 5; k++) reset_at[k] = 1'b1;
    pulse_at[3] = 1'b1;  // taken by no one while in reset
    min_rec = 4;
    exact_rec = 0;
    case (test_name)
      "fdd": begin
        test_fdd();
        exact_rec = 58;
      end
      "tdd0": begin
        test_tdd(0);
        exact_rec = 30;
      end
      "tdd1": begin
        test_tdd(1);
        exact_rec = 34;
      end
      "tdd2": begin
        test_tdd(2);
        exact_rec = 38;
      end
      "tdd3": begin
        test_tdd(3);
        exact_rec = 38;
      end
      "phases": test_phases();
      "commit": test_commit();
      "commit_edge": test_commit_edge();
      "pulses": test_pulses();
      "relock": test_relock();
      "reset": test_reset();
      "cadence": test_cadence();
      "random": begin
        test_random();
        min_rec = 0;
      end
      default: $fatal(1, "tb_rx_timer: unknown test %0s", test_name);
    endcase
    wait_cycle(cyc + 10);
    $display("tb_rx_timer: %0s: %0d cycles, %0d locks, %0d flush ends, %0d frame starts, %0d slots",
             test_name, cyc, n_locks, n_flush_end, n_sof, n_idx);
    $display("tb_rx_timer: %0d records, %0d commits, %0d pulse errors, %0d ignored pulses", n_rec,
             n_commit, n_pulse_err, n_ignored_pulse);
    $display("tb_rx_timer: %0d beats, %0d cadence errors, %0d windows, %0d clipped samples",
             n_beats, n_cadence, n_windows, n_clips);
    if (exact_rec > 0 && n_rec != exact_rec)
      fail($sformatf("%0d records checked, %0d from the frame plan", n_rec, exact_rec));
    if (n_commit != n_expected_commit) fail("commit count differs from the model");
    if (n_pulse_err != n_expected_pulse_err) fail("pulse error count differs from the model");
    if (n_rec < min_rec || n_locks == 0 || n_idx < 1000 || n_beats < 1000 || n_windows == 0)
      fail("too little was checked");
    if (errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
