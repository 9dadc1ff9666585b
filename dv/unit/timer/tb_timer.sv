`timescale 1ns / 1ps

module tb_timer;
  import tba_pkg::*;

  // CLOCK AND DUT
  logic                     clk;
  logic                     rst_n;
  logic                     frame_pulse;
  cfg_t                     bank;
  cfg_t                     shadow;
  logic                     commit_req;
  logic                     commit;
  logic     [ADVANCE_W-1:0] advance;
  logic     [          9:0] sfn_init;
  logic                     relock;
  logic                     flush_busy;
  logic                     locked;
  logic                     lock;
  logic                     flush;
  cyc_t                     out_time;
  logic                     out_sof;
  logic     [         13:0] frame_status;
  logic                     rec_valid;
  sym_rec_t                 rec;
  evt_t                     evt;

  initial clk = 1'b0;
  always #1 clk = !clk;

  tba_timer u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_frame_pulse (frame_pulse),
      .i_cfg         (bank),
      .i_commit_req  (commit_req),
      .o_commit      (commit),
      .i_advance     (advance),
      .i_sfn_init    (sfn_init),
      .i_relock      (relock),
      .i_flush_busy  (flush_busy),
      .o_locked      (locked),
      .o_lock        (lock),
      .o_flush       (flush),
      .o_out_time    (out_time),
      .o_out_sof     (out_sof),
      .o_frame_status(frame_status),
      .o_rec_valid   (rec_valid),
      .o_rec         (rec),
      .o_evt         (evt)
  );

  // MODEL OF THE LTE FRAME
  typedef struct {
    longint   cycle;  // cycle of o_rec_valid
    sym_rec_t rec;
  } exp_rec_t;

  function automatic int sym_count(bit ext);
    return ext ? 12 : 14;
  endfunction

  function automatic int cp_of(bit ext, int sym);
    if (ext) return 512;
    return (sym % 7 == 0) ? 160 : 144;
  endfunction

  // Ts offset of a symbol in its subframe, in closed form
  function automatic int sym_offset(bit ext, int sym);
    int slot;
    int l;
    if (ext) return sym * 2560;
    slot = sym / 7;
    l    = sym % 7;
    return slot * 15360 + ((l == 0) ? 0 : 2208 + (l - 1) * 2192);
  endfunction

  function automatic int sf_kind(cfg_t cfg, int sf);
    int code;
    code = cfg.tdd_pattern[sf];
    return (code == 3) ? 2 : code;
  endfunction

  function automatic int gate_of(cfg_t cfg, int car, int sf, int sym);
    bit ext;
    int n;
    int dw;
    int off;
    ext = cfg.cp_ext_mask[car][sf];
    n   = cp_of(ext, sym) + 2048;
    if (!cfg.car_en[car]) return 0;
    case (sf_kind(
        cfg, sf
    ))
      0: return n;
      1: begin
        dw  = ext ? int'(cfg.dwpts_ext) : int'(cfg.dwpts_norm);
        off = sym_offset(ext, sym);
        if (off >= dw) return 0;
        return (dw - off < n) ? dw - off : n;
      end
      default: return 0;
    endcase
  endfunction

  function automatic sym_rec_t model_rec(cfg_t cfg, int car, int sf, int sym, longint frame,
                                         int sfn0);
    sym_rec_t r;
    bit ext;
    int n;
    int gate;
    int next_gate;
    ext  = cfg.cp_ext_mask[car][sf];
    n    = cp_of(ext, sym) + 2048;
    gate = gate_of(cfg, car, sf, sym);
    if (sym + 1 < sym_count(ext)) begin
      next_gate = gate_of(cfg, car, sf, sym + 1);
    end else begin
      next_gate = gate_of(cfg, car, (sf + 1) % 10, 0);
    end
    r                = '0;
    r.car            = car[0];
    r.sfn            = 10'((sfn0 + frame) % 1024);
    r.subframe       = 4'(sf);
    r.symbol         = 4'(sym);
    r.cp_ext         = ext;
    r.cp_len         = 10'(cp_of(ext, sym));
    r.t_start        = cyc_t'(frame * FRAME_CYC + 16 * (sf * 30720 + sym_offset(ext, sym)));
    r.tx             = (gate > 0);
    r.gate_len       = 12'(gate);
    r.last_tx        = (gate > 0) && (gate < n || next_gate == 0);
    r.first_of_frame = (sf == 0) && (sym == 0);
    r.n_rb           = cfg.n_rb[car];
    r.fft_shift      = cfg.fft_shift[car];
    r.win_len        = cfg.win_len[car];
    return r;
  endfunction

  // TEST STATE
  string  test_name;
  longint cyc;
  longint run_end;
  int     errors;
  int     n_rec;
  int     n_tx;
  int     n_last;
  int     n_sof;
  int     n_commit;
  int     n_pulse_err;
  int     exp_pulse_err;
  int     exp_n_commit;
  int     n_lock;

  // stimulus schedule
  longint pulse_at        [$];
  longint relock_at;
  longint relock2_at;
  longint busy_from;
  longint busy_to;
  longint req_at          [$];
  longint lock_seen       [$];
  longint exp_relock_lock;

  // model of the lock and the time base
  typedef enum int {
    M_UNLOCKED,
    M_LOCKED,
    M_FLUSH
  } mstate_e;
  mstate_e  mstate;
  longint   m_p;
  longint   m_o0;
  longint   m_r;
  int       m_sfn0;
  longint   m_next_frame;
  bit       m_err_prev;
  bit       m_req_prev;
  bit       m_commit_prev;
  exp_rec_t exp_q         [$];

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $error("%s at cycle %0d: %s", test_name, cyc, msg);
  endtask

  function automatic longint frame_rec_start(longint f);
    return m_o0 + f * FRAME_CYC - LOOKAHEAD;
  endfunction

  function automatic void gen_frame(longint f);
    for (int sf = 0; sf < 10; sf++) begin
      for (int car = 0; car < 2; car++) begin
        bit ext;
        ext = bank.cp_ext_mask[car][sf];
        for (int sym = 0; sym < sym_count(ext); sym++) begin
          exp_rec_t e;
          e.rec = model_rec(bank, car, sf, sym, f, m_sfn0);
          e.cycle = m_o0 + f * FRAME_CYC + 16 * (sf * 30720 + sym_offset(ext, sym)) - LOOKAHEAD +
              car;
          exp_q.push_back(e);
        end
      end
    end
    exp_q.sort(x) with (x.cycle);
  endfunction

  function automatic string rec_str(sym_rec_t r);
    return $sformatf(
        "car %0d sfn %0d sf %0d sym %0d ext %0d cp %0d T %0d tx %0d gate %0d last %0d first %0d rb %0d sh %h win %0d",
        r.car,
        r.sfn,
        r.subframe,
        r.symbol,
        r.cp_ext,
        r.cp_len,
        r.t_start,
        r.tx,
        r.gate_len,
        r.last_tx,
        r.first_of_frame,
        r.n_rb,
        r.fft_shift,
        r.win_len
    );
  endfunction

  // SCENARIOS
  function automatic cfg_t base_cfg();
    cfg_t c;
    c            = '0;
    c.dwpts_norm = 15'd6592;
    c.dwpts_ext  = 15'd7680;
    c.car_en     = 2'b11;
    c.n_rb[0]    = 7'd100;
    c.n_rb[1]    = 7'd50;
    c.fft_shift  = {11'h03F, 11'h055};
    c.win_len    = {7'd32, 7'd16};
    return c;
  endfunction

  // Random frame configuration, DwPTS values drawn from the usual ones and from odd ones
  function automatic cfg_t random_cfg();
    cfg_t c;
    int   dw_norm[6] = '{6592, 19760, 21952, 24144, 13001, 0};
    int   dw_ext [5] = '{7680, 20480, 23040, 9001, 30720};
    c                = base_cfg();
    c.car_en         = 2'($urandom_range(3));
    c.cp_ext_mask[0] = 10'($urandom);
    c.cp_ext_mask[1] = 10'($urandom);
    for (int i = 0; i < 10; i++) c.tdd_pattern[i] = 2'($urandom);
    c.dwpts_norm   = 15'(dw_norm[$urandom_range(5)]);
    c.dwpts_ext    = 15'(dw_ext[$urandom_range(4)]);
    c.n_rb[0]      = 7'($urandom_range(100, 6));
    c.n_rb[1]      = 7'($urandom_range(100, 6));
    c.fft_shift[0] = 11'($urandom);
    c.fft_shift[1] = 11'($urandom);
    c.win_len[0]   = 7'($urandom_range(64));
    c.win_len[1]   = 7'($urandom_range(64));
    return c;
  endfunction

  function automatic logic [19:0] pattern(string s);
    logic [19:0] p;
    for (int i = 0; i < 10; i++) begin
      case (s[i])
        "D": p[2*i+:2] = 2'd0;
        "S": p[2*i+:2] = 2'd1;
        "U": p[2*i+:2] = 2'd2;
        default: p[2*i+:2] = 2'd3;
      endcase
    end
    return p;
  endfunction

  task automatic setup();
    int dwn;
    int dwe;
    longint p0;
    string pat;
    bank            = base_cfg();
    advance         = ADVANCE_W'(ADVANCE_MAX);
    sfn_init        = 10'd1020;
    relock_at       = -1;
    relock2_at      = -1;
    busy_from       = -1;
    busy_to         = -1;
    exp_relock_lock = -1;
    exp_pulse_err   = 0;
    exp_n_commit    = -1;
    p0              = 100;
    pulse_at.push_back(p0);
    pulse_at.push_back(p0 + FRAME_CYC);
    pulse_at.push_back(p0 + 2 * FRAME_CYC);
    // one frame of records after lock, plus the start of the next
    run_end = p0 + 32 + FRAME_CYC + 80000;

    if (!$value$plusargs("DWN=%d", dwn)) dwn = 6592;
    if (!$value$plusargs("DWE=%d", dwe)) dwe = 7680;
    if (!$value$plusargs("PATTERN=%s", pat)) pat = "DDDDDDDDDD";
    bank.tdd_pattern = pattern(pat);
    bank.dwpts_norm  = 15'(dwn);
    bank.dwpts_ext   = 15'(dwe);

    case (test_name)
      "fdd_norm": begin
      end
      "fdd_ext": begin
        bank.cp_ext_mask = '1;
      end
      "tdd_mixed": begin
        bank.cp_ext_mask[0] = 10'b0001000010;
        bank.cp_ext_mask[1] = 10'b1001100101;
      end
      "tdd_ext": begin
        bank.cp_ext_mask = '1;
      end
      "tdd_norm": begin
      end
      "car_off": begin
        bank.car_en = 2'b01;
        bank.cp_ext_mask[1] = 10'b0000000010;
      end
      "adv_mid": begin
        // first frame about 1.2 M cycles after the lock, odd phase
        advance = ADVANCE_W'(ADVANCE_MAX - 1_200_003);
        run_end = p0 + 1_200_035 + 400000;
        pulse_at.delete();
        pulse_at.push_back(p0);
      end
      "adv_zero": begin
        // ADVANCE 0: the first frame starts almost a frame after the lock
        advance = '0;
        run_end = p0 + FRAME_CYC - L_OUT - LOOKAHEAD + 300000;
        bank.cp_ext_mask[1] = 10'b0000000001;
      end
      "pulses": begin
        // early, missing and late pulses, then a good one
        pulse_at.delete();
        pulse_at.push_back(p0);
        pulse_at.push_back(p0 + FRAME_CYC - 100);
        pulse_at.push_back(p0 + FRAME_CYC + 1);
        pulse_at.push_back(p0 + 2 * FRAME_CYC);
        pulse_at.push_back(p0 + 3 * FRAME_CYC - 1);
        run_end = p0 + 3 * FRAME_CYC + 100;
        exp_pulse_err = 5;  // early, missing, late, early, missing
        sfn_init = 10'd1022;  // SFN wraps to 0 in the third frame
        bank.cp_ext_mask[0] = 10'b1000000000;
      end
      "relock": begin
        // relock in the first frame, pulses while flushing, then lock again
        pulse_at.delete();
        pulse_at.push_back(p0);
        relock_at = p0 + 500_000;
        busy_from = relock_at + 2;
        busy_to   = relock_at + 40;
        pulse_at.push_back(relock_at + 10);
        pulse_at.push_back(relock_at + 1000);
        pulse_at.push_back(relock_at + FLUSH_DRAIN + 200);
        pulse_at.push_back(relock_at + FLUSH_DRAIN + 200 + FRAME_CYC);
        exp_relock_lock = relock_at + FLUSH_DRAIN + 200;
        run_end = relock_at + FLUSH_DRAIN + 200 + 37 + 700_000;
      end
      "relock_late": begin
        // flush busy rises only at the first cycle it is looked at
        pulse_at.delete();
        pulse_at.push_back(p0);
        relock_at = p0 + 300_000;
        busy_from = relock_at + FLUSH_DRAIN + 1;
        busy_to   = relock_at + FLUSH_DRAIN + 20;
        pulse_at.push_back(relock_at + 3);
        pulse_at.push_back(relock_at + FLUSH_DRAIN + 1);
        pulse_at.push_back(relock_at + FLUSH_DRAIN + 2);
        pulse_at.push_back(relock_at + FLUSH_DRAIN + 21);
        pulse_at.push_back(relock_at + FLUSH_DRAIN + 22);
        exp_relock_lock = relock_at + FLUSH_DRAIN + 22;
        run_end = relock_at + FLUSH_DRAIN + 22 + 32 + 300_000;
      end
      "relock_idle": begin
        // relock with nothing to flush, then a pulse in the first free cycle
        pulse_at.delete();
        pulse_at.push_back(p0);
        relock_at = p0 + 200_000;
        pulse_at.push_back(relock_at + 4);
        pulse_at.push_back(relock_at + FLUSH_DRAIN + 2);
        exp_relock_lock = relock_at + FLUSH_DRAIN + 2;
        run_end = relock_at + FLUSH_DRAIN + 2 + 32 + 300_000;
      end
      "drain": begin
        // Busy from +BUSY_FROM to +BUSY_TO after the relock (none if BUSY_TO
        // is below BUSY_FROM), a second relock at +RELOCK2, pulses in the last
        // drain cycle and in the three cycles up to +LOCK, where the lock must
        // happen.
        int busy_from_rel;
        int busy_to_rel;
        int relock2_rel;
        int lock_rel;
        if (!$value$plusargs("BUSY_FROM=%d", busy_from_rel)) busy_from_rel = 1;
        if (!$value$plusargs("BUSY_TO=%d", busy_to_rel)) busy_to_rel = 0;
        if (!$value$plusargs("RELOCK2=%d", relock2_rel)) relock2_rel = -1;
        if (!$value$plusargs("LOCK=%d", lock_rel)) $fatal(1, "drain needs +LOCK");
        pulse_at.delete();
        pulse_at.push_back(p0);
        relock_at = p0 + 200_000;
        if (busy_to_rel >= busy_from_rel) begin
          busy_from = relock_at + busy_from_rel;
          busy_to   = relock_at + busy_to_rel;
        end
        if (relock2_rel > 0) relock2_at = relock_at + relock2_rel;
        pulse_at.push_back(relock_at + FLUSH_DRAIN);
        for (int d = 2; d >= 0; d--) begin
          if (lock_rel - d > FLUSH_DRAIN) pulse_at.push_back(relock_at + lock_rel - d);
        end
        exp_relock_lock = relock_at + lock_rel;
        run_end = relock_at + lock_rel + 32 + 300_000;
      end
      "commit_in": begin
        // request visible at the cut-off, record time F - 17: commits at frame 0
        req_at.push_back(p0 + 32 - 17);
        shadow = bank;
        exp_n_commit = 1;
        run_end = p0 + 32 + 1_000_000;
      end
      "commit_out": begin
        // request visible one cycle after the cut-off: commits at frame 1
        req_at.push_back(p0 + 32 - 16);
        exp_n_commit = 1;
        run_end = p0 + 32 + FRAME_CYC + 400_000;
      end
      "random": begin
        // random configurations committed over three frames, requests near the cut-off
        bank     = random_cfg();
        advance  = ADVANCE_W'(ADVANCE_MAX - $urandom_range(2000));
        sfn_init = 10'($urandom);
        for (int f = 0; f < 3; f++) begin
          longint cut;
          cut = p0 + FRAME_CYC - longint'(advance) - L_OUT - LOOKAHEAD + f * FRAME_CYC - 17;
          req_at.push_back(cut + $urandom_range(4) - 2);
        end
        pulse_at.push_back(p0 + 3 * FRAME_CYC);
        run_end = p0 + 3 * FRAME_CYC + 100;
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase

    // shadow for commit tests: new CP, TDD, RB and shift values
    shadow                = bank;
    shadow.n_rb[0]        = 7'd6;
    shadow.n_rb[1]        = 7'd100;
    shadow.fft_shift[0]   = 11'h7FF;
    shadow.win_len[1]     = 7'd64;
    shadow.cp_ext_mask[0] = 10'b0000000001;
    shadow.tdd_pattern    = pattern("SUDDDDDDDD");
    shadow.car_en         = 2'b10;
    if (test_name == "random") shadow = random_cfg();
  endtask

  // STIMULUS AND CHECKS
  task automatic drive();
    frame_pulse = 1'b0;
    while (pulse_at.size() > 0 && pulse_at[0] < cyc) void'(pulse_at.pop_front());
    if (pulse_at.size() > 0 && pulse_at[0] == cyc) begin
      frame_pulse = 1'b1;
      void'(pulse_at.pop_front());
    end
    relock = (cyc == relock_at) || (cyc == relock2_at);
    // ADVANCE and SFN_INIT changes while locked have no effect
    if (test_name == "pulses" && cyc == 1000) begin
      advance  = ADVANCE_W'(12345);
      sfn_init = 10'd3;
    end
    if (test_name == "relock" && cyc == relock_at + 500) begin
      advance  = ADVANCE_W'(ADVANCE_MAX - 5);
      sfn_init = 10'd7;
    end
    flush_busy = (cyc >= busy_from) && (cyc <= busy_to);
    m_req_prev = commit_req;
    if (m_commit_prev) begin
      commit_req = 1'b0;
      bank       = shadow;
      if (test_name == "random") shadow = random_cfg();
    end
    if (req_at.size() > 0 && req_at[0] == cyc) begin
      commit_req = 1'b1;
      void'(req_at.pop_front());
    end
  endtask

  task automatic check();
    bit exp_commit;
    bit exp_err;
    bit exp_lock;
    longint rel;

    // lock model, m_state is the state of this cycle
    exp_lock = (mstate == M_UNLOCKED) && frame_pulse && !relock;
    if (exp_lock) begin
      m_p          = cyc;
      m_o0         = cyc + FRAME_CYC - longint'(advance) - L_OUT;
      m_sfn0       = sfn_init;
      m_next_frame = 0;
      n_lock++;
      lock_seen.push_back(cyc);
    end
    if (lock !== exp_lock) fail($sformatf("o_lock %0d, expected %0d", lock, exp_lock));
    if (locked !== (mstate == M_LOCKED || exp_lock)) fail($sformatf("o_locked %0d", locked));
    if (flush !== (relock_at >= 0 && cyc == relock_at + 1)) fail("o_flush");

    // pulse check model: the error shows one cycle later
    if (evt.pulse_err !== m_err_prev)
      fail($sformatf("pulse_err %0d, expected %0d", evt.pulse_err, m_err_prev));
    if (evt.pulse_err) n_pulse_err++;
    if ((evt & ~evt_t'(13'b0000001000000)) != '0) fail("event other than pulse_err");
    exp_err = 1'b0;
    if (mstate == M_LOCKED) begin
      exp_err = frame_pulse != (((cyc - m_p) % FRAME_CYC) == 0);
    end
    m_err_prev = exp_err;

    if (mstate == M_LOCKED) begin
      rel = cyc - m_o0;
      if (out_time !== cyc_t'(rel))
        fail($sformatf("out_time %0d, expected %0d", out_time, cyc_t'(rel)));
      if (out_sof !== (rel >= 0 && rel % FRAME_CYC == 0)) fail("o_out_sof");
      if (rel >= 0) begin
        logic [13:0] st;
        st = {4'((rel % FRAME_CYC) / SUBFRAME_CYC), 10'((m_sfn0 + rel / FRAME_CYC) % 1024)};
        if (frame_status !== st) fail($sformatf("frame_status %h, expected %h", frame_status, st));
      end else if (frame_status !== '0) begin
        fail("frame_status before the first frame");
      end
      // commit point of each frame
      exp_commit = 1'b0;
      for (longint f = 0; f <= m_next_frame; f++) begin
        if (cyc == frame_rec_start(f) - 16 && m_req_prev) exp_commit = 1'b1;
      end
      if (commit !== exp_commit) fail($sformatf("o_commit %0d, expected %0d", commit, exp_commit));
      // records of frame f are predicted once its commit point has passed
      if (cyc == frame_rec_start(m_next_frame) - 8) begin
        gen_frame(m_next_frame);
        m_next_frame++;
      end
    end else begin
      if (out_sof) fail("o_out_sof while unlocked");
      if (commit) fail("o_commit while unlocked");
      if (frame_status !== '0) fail("frame_status while unlocked");
    end
    m_commit_prev = commit;
    if (commit) n_commit++;
    if (out_sof) n_sof++;

    // next state
    if (relock && mstate != M_FLUSH) begin
      mstate = M_FLUSH;
      m_r    = cyc;
    end else if (exp_lock) begin
      mstate = M_LOCKED;
    end else if (mstate == M_FLUSH && cyc > m_r + FLUSH_DRAIN && !flush_busy) begin
      mstate = M_UNLOCKED;
    end

    // records
    while (exp_q.size() > 0 && exp_q[0].cycle < cyc) begin
      fail($sformatf("missing record %s due at %0d", rec_str(exp_q[0].rec), exp_q[0].cycle));
      void'(exp_q.pop_front());
    end
    if (mstate == M_FLUSH && cyc == m_r) begin
      while (exp_q.size() > 0 && exp_q[exp_q.size()-1].cycle > cyc) void'(exp_q.pop_back());
    end
    if (rec_valid) begin
      n_rec++;
      if (exp_q.size() == 0 || exp_q[0].cycle != cyc) begin
        fail($sformatf("unexpected record %s", rec_str(rec)));
      end else begin
        if (rec !== exp_q[0].rec) begin
          fail($sformatf("record\n  got      %s\n  expected %s", rec_str(rec), rec_str(exp_q[0].rec)
               ));
        end
        if (rec.tx) n_tx++;
        if (rec.last_tx) n_last++;
        void'(exp_q.pop_front());
      end
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "fdd_norm";
    errors        = 0;
    cyc           = 0;
    n_rec         = 0;
    n_tx          = 0;
    n_last        = 0;
    n_sof         = 0;
    n_commit      = 0;
    n_pulse_err   = 0;
    n_lock        = 0;
    mstate        = M_UNLOCKED;
    m_p           = -1;
    m_r           = -1;
    m_err_prev    = 1'b0;
    m_commit_prev = 1'b0;
    commit_req    = 1'b0;
    rst_n         = 1'b0;
    frame_pulse   = 1'b0;
    relock        = 1'b0;
    flush_busy    = 1'b0;
    setup();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    forever begin
      @(negedge clk);
      cyc++;
      drive();
      #0.2;
      check();
      if (cyc >= run_end) break;
    end

    if (exp_q.size() > 0 && exp_q[0].cycle <= cyc) fail("records left");
    if (n_pulse_err != exp_pulse_err)
      fail($sformatf("%0d pulse errors, expected %0d", n_pulse_err, exp_pulse_err));
    if (exp_n_commit >= 0 && n_commit != exp_n_commit)
      fail($sformatf("%0d commits, expected %0d", n_commit, exp_n_commit));
    if (n_rec == 0) fail("no records");
    // the lock after a relock, in the cycle each test names
    if (exp_relock_lock >= 0) begin
      if (lock_seen.size() != 2 || lock_seen[1] != exp_relock_lock)
        fail($sformatf("locks at %p, expected the second at %0d", lock_seen, exp_relock_lock));
    end
    $display(
        "%s: %0d cycles, %0d locks, %0d records (%0d tx, %0d last_tx), %0d sof, %0d commits, %0d pulse errors",
        test_name, cyc, n_lock, n_rec, n_tx, n_last, n_sof, n_commit, n_pulse_err);
    if (errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(2.0 * 20_000_000 * 2);
    $fatal(1, "watchdog");
  end

endmodule
