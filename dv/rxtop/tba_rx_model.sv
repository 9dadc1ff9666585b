class tba_rx_bank;
  bit [19:0] tdd = 20'hAAAAA;  // FDD: every subframe uplink
  int        uppts;
  bit        car_en[2];
  int        n_rb[2];
  bit        comp[2];
  bit [9:0]  cp_mask[2];
  int        fft_adv[2];
  bit [10:0] fft_shift[2];
  bit        prach_en[2];
  int        prach_format[2];
  bit        prach_even[2];
  bit [9:0]  prach_mask[2];

  function string show();
    return $sformatf("tdd %h uppts %0d en %0d%0d rb %0d/%0d comp %0d%0d cp %h/%h adv %0d/%0d", tdd, uppts,
                     car_en[0], car_en[1], n_rb[0], n_rb[1], comp[0], comp[1], cp_mask[0], cp_mask[1],
                     fft_adv[0], fft_adv[1]);
  endfunction
endclass

class tba_rx_lock;
  int         index;
  longint     pulse;
  int         advance;
  int         sfn_init;
  longint     s0;
  longint     end_at;        // relock, reset or end of the run
  bit         ended_by_relock;
  bit         ended_by_reset;
  tba_rx_bank banks[$];      // per frame from 0
endclass

// Expected uplink symbol of one carrier and its outcome
class tba_rx_sym;
  int               lock;
  int               car;
  bit               prach;         // a PRACH repetition, symbol holds the repetition
  int               format;
  bit               undecided;     // its occasion may also have been skipped
  int               frame;
  int               sfn;
  int               subframe;
  int               symbol;
  bit               cp_ext;
  int               n_rb;
  bit               comp;
  int               win_start;     // Ts index in the frame
  longint           first_cycle;   // ADC slot of the first window sample
  longint           last_cycle;    // ADC slot of the last window sample
  bit               last_of_sf;
  bit               required;      // must be published unless a drop rule applies
  bit               cut;           // window or job may be cut by a relock or a reset
  string            outcome = "";  // slot, header_err, ring_full, slot_size, stopped, flush, reset, late, missing
  string            maybe = "";    // a late symbol that may have been dropped for this reason
  tba_rx_slot_trace trace;

  function int data_bytes();
    if (prach) return (format == 4) ? 4 * tba_rx_pkg::PRACH_BINS_SHORT : 4 * tba_rx_pkg::PRACH_BINS_LONG;
    return comp ? 28 * n_rb : 48 * n_rb;
  endfunction

  function int ring();
    return prach ? 2 + car : car;
  endfunction

  function int padded();
    return (data_bytes() + 15) / 16 * 16;
  endfunction

  function string tag();
    if (prach)
      return $sformatf("lock %0d car %0d frame %0d sfn %0d sf %0d PRACH format %0d rep %0d", lock, car, frame, sfn,
                       subframe, format, symbol);
    return $sformatf("lock %0d car %0d frame %0d sfn %0d sf %0d sym %0d", lock, car, frame, sfn, subframe, symbol);
  endfunction
endclass

// Settings and symbols of the run from the register writes, pulses and resets
// as they happened, following the specification only.
class tba_rx_model;
  localparam longint FRAME = 4915200;
  localparam int DRAIN = 1024;

  // stimulus as it happened, in case cycles
  longint          wr_at[$];
  bit [11:0]       wr_addr[$];
  bit [31:0]       wr_data[$];
  longint          pulses[$];
  longint          reset_at[$];
  longint          reset_end[$];
  int              adc_phase;
  longint          run_end;
  longint          lat_max = 60000;  // window end to published slot, without stalls

  tba_rx_lock      locks[$];
  tba_rx_sym       syms[$];
  longint          commits[$];  // frame starts at which a commit was served
  longint          pulse_err_at[$];
  longint          prach_skip_at[$];     // first CP sample of each skipped occasion
  int              prach_skip_format[$];
  longint          prach_undecided_at[$];
  longint          lat_prach = 120000;   // PRACH repetition end to published slot

  // Write stall of the run: slots of windows that end from a margin before
  // it until its backlog has drained may be published stall_slack later
  longint          stall_from = -1;
  longint          stall_settled = -1;
  longint          stall_slack;

  function longint stall_delay(tba_rx_sym s);
    longint margin = s.prach ? lat_prach : lat_max;
    if (stall_from < 0 || s.last_cycle + margin < stall_from || s.last_cycle > stall_settled) return 0;
    return stall_slack;
  endfunction

  function void log_write(longint at, bit [11:0] addr, bit [31:0] data);
    wr_at.push_back(at);
    wr_addr.push_back(addr);
    wr_data.push_back(data);
  endfunction

  // Register value at cycle t from the writes after the last reset, or its reset value
  function bit [31:0] reg_at(bit [11:0] addr, longint t, bit [31:0] reset_value = 0);
    longint since = 0;
    bit [31:0] v = reset_value;
    foreach (reset_end[i]) if (reset_end[i] <= t) since = reset_end[i];
    foreach (wr_at[i]) if (wr_at[i] >= since && wr_at[i] < t && wr_addr[i] == addr) v = wr_data[i];
    return v;
  endfunction

  function tba_rx_bank shadow_at(longint t);
    tba_rx_bank b = new();
    b.tdd = reg_at(tba_rx_pkg::RX_REG_TDD_PATTERN, t, 32'hAAAAA);
    b.uppts = reg_at(tba_rx_pkg::RX_REG_UPPTS, t) & 3;
    if (b.uppts > 2) b.uppts = 2;
    for (int c = 0; c < 2; c++) begin
      bit [11:0] cb = tba_rx_pkg::RX_REG_CAR_BASE + 12'(c) * tba_rx_pkg::RX_REG_CAR_STRIDE;
      bit [31:0] ctrl = reg_at(cb + tba_rx_pkg::RX_CAR_CTRL, t);
      b.n_rb[c] = ctrl[14:8];
      b.car_en[c] = ctrl[0] && b.n_rb[c] >= 6 && b.n_rb[c] <= 100;
      b.comp[c] = ctrl[16];
      b.cp_mask[c] = reg_at(cb + tba_rx_pkg::RX_CAR_CP_MASK, t);
      b.fft_adv[c] = reg_at(cb + tba_rx_pkg::RX_CAR_FFT_ADV, t) & 127;
      b.fft_shift[c] = reg_at(cb + tba_rx_pkg::RX_CAR_FFT_SHIFT, t, 32'(tba_rx_pkg::RX_FFT_SHIFT_DEFAULT));
      ctrl = reg_at(cb + tba_rx_pkg::RX_CAR_PRACH_CTRL, t);
      b.prach_format[c] = ctrl[3:1];
      b.prach_en[c] = ctrl[0] && ctrl[3:1] <= 4 && b.car_en[c];
      b.prach_even[c] = ctrl[4];
      b.prach_mask[c] = ctrl[25:16];
    end
    return b;
  endfunction

  function longint reset_before(longint t);
    longint since = 0;
    foreach (reset_end[i]) if (reset_end[i] <= t) since = reset_end[i];
    return since;
  endfunction

  // Cycle at which a lock that began at p ends: the first relock or reset after it
  function longint lock_end(longint p, output bit by_relock, output bit by_reset);
    longint e = run_end;
    by_relock = 0;
    by_reset = 0;
    foreach (wr_at[i])
      if (wr_at[i] > p && wr_at[i] < e && wr_addr[i] == tba_rx_pkg::RX_REG_CTRL && wr_data[i][1]) begin
        e = wr_at[i];
        by_relock = 1;
      end
    foreach (reset_at[i])
      if (reset_at[i] > p && reset_at[i] < e) begin
        e = reset_at[i];
        by_relock = 0;
        by_reset = 1;
      end
    return e;
  endfunction

  // LOCKS AND COMMITS
  function void build_locks();
    longint free_from = 0;  // first cycle a pulse can lock
    int     k = 0;
    locks.delete();
    commits.delete();
    pulse_err_at.delete();
    foreach (pulses[i]) begin
      longint p = pulses[i];
      tba_rx_lock lk;
      bit by_relock;
      bit by_reset;
      if (locks.size() > 0 && p < locks[$].end_at) begin
        if ((p - locks[$].pulse) % FRAME != 0) pulse_err_at.push_back(p);
        continue;
      end
      if (p < free_from || p < reset_before(p)) continue;
      lk = new();
      lk.index = k++;
      lk.pulse = p;
      lk.advance = reg_at(tba_rx_pkg::RX_REG_ADVANCE, p) & 32'h7FFFFF;
      if (lk.advance > tba_rx_pkg::RX_ADVANCE_MAX) lk.advance = tba_rx_pkg::RX_ADVANCE_MAX;
      lk.sfn_init = reg_at(tba_rx_pkg::RX_REG_SFN_INIT, p) & 1023;
      lk.s0 = p + FRAME - lk.advance;
      while (((lk.s0 % 4) + 4) % 4 != adc_phase) lk.s0++;
      lk.end_at = lock_end(p, by_relock, by_reset);
      lk.ended_by_relock = by_relock;
      lk.ended_by_reset = by_reset;
      free_from = by_relock ? lk.end_at + DRAIN : lk.end_at;
      locks.push_back(lk);
    end
    foreach (locks[i]) begin
      build_banks(locks[i]);
      for (longint q = locks[i].pulse + FRAME; q < locks[i].end_at; q += FRAME) begin
        bit seen = 0;
        foreach (pulses[j]) if (pulses[j] == q) seen = 1;
        if (!seen) pulse_err_at.push_back(q);
      end
    end
  endfunction

  // A commit request is served at the first frame start after it in a lock,
  // and a request made while unlocked at the next lock's first frame.
  function void build_banks(tba_rx_lock lk);
    tba_rx_bank cur = new();
    longint since = reset_before(lk.pulse);
    longint last_commit = since;
    // the bank in force at the lock: the last commit served before it
    foreach (locks[j])
      if (locks[j].index < lk.index && locks[j].pulse >= since && locks[j].banks.size() > 0) begin
        cur = locks[j].banks[$];
        last_commit = locks[j].s0 + FRAME * (locks[j].banks.size() - 1);
      end
    for (int f = 0; lk.s0 + FRAME * f < lk.end_at; f++) begin
      longint fs = lk.s0 + FRAME * f;
      bit     req = 0;
      foreach (wr_at[i])
        if (wr_addr[i] == tba_rx_pkg::RX_REG_CTRL && wr_data[i][0] && wr_at[i] >= since && wr_at[i] < fs &&
            wr_at[i] >= last_commit)
          req = 1;
      if (req) begin
        cur = shadow_at(fs);
        last_commit = fs;
        commits.push_back(fs);
      end
      lk.banks.push_back(cur);
    end
    if (lk.banks.size() == 0) lk.banks.push_back(cur);
  endfunction

  // SYMBOLS
  function void build_syms();
    syms.delete();
    foreach (locks[i]) begin
      tba_rx_lock lk = locks[i];
      for (int f = 0; f < lk.banks.size(); f++) begin
        tba_rx_bank b = lk.banks[f];
        longint fs = lk.s0 + FRAME * f;
        for (int sf = 0; sf < 10; sf++) begin
          int kind = (b.tdd[2*sf+:2] == 3) ? 2 : b.tdd[2*sf+:2];
          for (int c = 0; c < 2; c++) begin
            bit ext = b.cp_mask[c][sf];
            int nsym = ext ? 12 : 14;
            int first = (kind == 2) ? 0 : (kind == 1) ? nsym - b.uppts : nsym;
            int t = sf * 30720;
            tba_rx_sym last = null;
            if (!b.car_en[c]) continue;
            for (int l = 0; l < nsym; l++) begin
              int cp = ext ? 512 : ((l == 0 || l == 7) ? 160 : 144);
              if (l >= first) begin
                tba_rx_sym s = new();
                s.lock = lk.index;
                s.car = c;
                s.frame = f;
                s.sfn = (lk.sfn_init + f) % 1024;
                s.subframe = sf;
                s.symbol = l;
                s.cp_ext = ext;
                s.n_rb = b.n_rb[c];
                s.comp = b.comp[c];
                s.win_start = t + cp - b.fft_adv[c];
                s.first_cycle = fs + 16 * longint'(s.win_start);
                s.last_cycle = s.first_cycle + 16 * 2047;
                // a window still open at a relock or a reset is closed without a slot
                if (s.last_cycle < lk.end_at) begin
                  s.cut = s.last_cycle + lat_max + stall_delay(s) > lk.end_at && lk.end_at < run_end;
                  s.required = !s.cut && s.last_cycle + lat_max + stall_delay(s) <= run_end;
                  syms.push_back(s);
                end
                last = s;
              end
              t += cp + 2048;
            end
            if (last != null) last.last_of_sf = 1;
          end
        end
      end
    end
  endfunction

  // PRACH OCCASIONS
  // One slot per repetition of a taken occasion. An occasion that starts
  // before the carrier's previous one has ended is skipped, and one that
  // starts less than 240 Ts after that end may go either way.
  function void build_prach();
    int cp_ts[5] = '{3168, 21024, 6240, 21024, 448};
    prach_skip_at.delete();
    prach_skip_format.delete();
    prach_undecided_at.delete();
    foreach (locks[i]) begin
      tba_rx_lock lk = locks[i];
      longint busy_to[2] = '{-1, -1};
      for (int f = 0; f < lk.banks.size(); f++) begin
        tba_rx_bank b = lk.banks[f];
        longint fs = lk.s0 + FRAME * f;
        int sfn = (lk.sfn_init + f) % 1024;
        for (int sf = 0; sf < 10; sf++) begin
          int kind = (b.tdd[2*sf+:2] == 3) ? 2 : b.tdd[2*sf+:2];
          for (int c = 0; c < 2; c++) begin
            int fmt = b.prach_format[c];
            int len = (fmt == 4) ? 4096 : 24576;
            int reps = (fmt == 2 || fmt == 3) ? 2 : 1;
            int seq_start;
            longint first;
            bit undecided = 0;
            if (!b.prach_en[c] || !b.prach_mask[c][sf] || (b.prach_even[c] && sfn % 2 != 0)) continue;
            if (fmt == 4 ? !(kind == 1 && b.uppts == 2) : kind != 2) continue;
            seq_start = (fmt == 4) ? 30720 * sf + 26336 : 30720 * sf + cp_ts[fmt];
            first = fs + 16 * longint'(seq_start - cp_ts[fmt]);
            if (first >= lk.end_at) continue;
            if (first < busy_to[c]) begin
              prach_skip_at.push_back(first);
              prach_skip_format.push_back(fmt);
              continue;
            end
            if (first < busy_to[c] + 16 * 240) begin
              undecided = 1;
              prach_undecided_at.push_back(first);
            end
            busy_to[c] = fs + 16 * longint'(seq_start + reps * len);
            for (int r = 0; r < reps; r++) begin
              tba_rx_sym s = new();
              s.lock = lk.index;
              s.car = c;
              s.prach = 1;
              s.format = fmt;
              s.undecided = undecided;
              s.frame = f;
              s.sfn = sfn;
              s.subframe = sf;
              s.symbol = r;
              s.first_cycle = fs + 16 * longint'(seq_start + r * len);
              s.last_cycle = fs + 16 * longint'(seq_start + (r + 1) * len - 1);
              if (s.last_cycle < lk.end_at) begin
                s.cut = s.last_cycle + lat_prach + stall_delay(s) > lk.end_at && lk.end_at < run_end;
                s.required = !s.cut && !undecided && s.last_cycle + lat_prach + stall_delay(s) <= run_end;
                syms.push_back(s);
              end
            end
          end
        end
      end
    end
  endfunction

  function void build();
    build_locks();
    build_syms();
    build_prach();
    syms.sort(s) with (s.last_cycle * 4 + s.ring());
    foreach (locks[i]) begin
      string why = "";
      if (locks[i].ended_by_relock) why = " (relock)";
      if (locks[i].ended_by_reset) why = " (reset)";
      $display("[model] lock %0d: pulse %0d advance %0d S0 %0d ends %0d%s, %0d frames, frame 0: %s", i,
               locks[i].pulse, locks[i].advance, locks[i].s0, locks[i].end_at, why, locks[i].banks.size(),
               locks[i].banks[0].show());
    end
    $display("[model] %0d symbols and PRACH repetitions expected, %0d pulse errors, %0d PRACH occasions skipped",
             syms.size(), pulse_err_at.size(), prach_skip_at.size());
  endfunction
endclass
