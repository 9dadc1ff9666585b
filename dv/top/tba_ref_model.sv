// One symbol of one carrier as the frame structure places it
class tba_sym;
  int      car;
  int      frame;
  int      sfn;
  int      sf;
  int      sym;
  bit      cp_ext;
  int      cp_len;
  longint  t_ts;      // Ts from the start of frame 0
  longint  start;     // DAC cycle of the first sample with antenna delay 0
  longint  deadline;  // descriptor deadline
  bit      tx;
  int      gate_len;
  bit      last_tx;
  int      n_rb;
  int      win_len;
  tba_desc desc;
  bit      zero_ant[4];
  string   why;
endclass

class tba_ref_model;
  tba_cfg  banks[$];      // frame bank per frame, the last one repeats
  longint  p;             // cycle of the locking pulse
  longint  horizon;       // no symbol starting at or after this cycle is listed
  tba_sym  syms[2][$];
  tba_sym  by_tag[2][int];
  int      cnt[13];       // expected event counters by evt_t bit
  int      n_served[2];
  longint  abort_at[2] = '{-1, -1};  // update cycle of a ring abort
  longint  run_again[2];             // update cycle of the enable that restarted the ring

  localparam int FRAME = 4915200;

  function tba_cfg bank(int frame);
    if (frame < 0) frame = 0;
    if (frame >= banks.size()) return banks[$];
    return banks[frame];
  endfunction

  function longint frame_start(int frame);
    return p + longint'(FRAME) * (frame + 1) - banks[0].advance;
  endfunction

  function longint dac_start(tba_sym s, int ant);
    return s.start + 4 * bank(s.frame).ant_delay[ant];
  endfunction

  function int tag_key(int sfn, int sf, int sym);
    return sfn * 256 + sf * 16 + sym;
  endfunction

  // FRAME STRUCTURE
  function void build(longint horizon_cycle);
    int n_frames;
    horizon = horizon_cycle;
    foreach (cnt[i]) cnt[i] = 0;
    n_served = '{0, 0};
    n_frames = int'((horizon - frame_start(0)) / FRAME) + 1;
    for (int c = 0; c < 2; c++) begin
      syms[c].delete();
      by_tag[c].delete();
      for (int f = 0; f <= n_frames; f++) begin
        tba_cfg b = bank(f);
        for (int sf = 0; sf < 10; sf++) begin
          bit ext = b.is_ext(c, sf);
          int kind = b.sf_kind(sf);
          int limit = (kind == 0) ? 30720 : (kind == 1) ? (ext ? b.dwpts_ext : b.dwpts_norm) : 0;
          int offset = 0;
          for (int l = 0; l < (ext ? 12 : 14); l++) begin
            tba_sym s = new();
            s.car = c;
            s.frame = f;
            s.sfn = (b.sfn_init + f) % 1024;
            s.sf = sf;
            s.sym = l;
            s.cp_ext = ext;
            s.cp_len = ext ? 512 : ((l == 0 || l == 7) ? 160 : 144);
            s.t_ts = longint'(f) * 307200 + sf * 30720 + offset;
            s.start = frame_start(0) + 16 * s.t_ts;
            s.deadline = s.start - tba_pkg::L_OUT - tba_pkg::GRID_LEAD - banks[0].desc_lead;
            s.tx = b.car_en[c] && offset < limit;
            s.gate_len = s.tx ? ((limit - offset < s.cp_len + 2048) ? limit - offset : s.cp_len + 2048) : 0;
            s.n_rb = b.n_rb[c];
            s.win_len = b.win_len[c];
            s.why = "";
            offset += s.cp_len + 2048;
            if (s.start < horizon + 200000) begin
              syms[c].push_back(s);
              by_tag[c][tag_key(s.sfn, s.sf, s.sym)] = s;
            end
          end
        end
      end
      for (int i = 0; i + 1 < syms[c].size(); i++)
        if (syms[c][i].tx)
          syms[c][i].last_tx = syms[c][i].gate_len < syms[c][i].cp_len + 2048 || !syms[c][i+1].tx;
    end
  endfunction

  // DESCRIPTOR MATCHING
  // Ring order, one carrier at a time, following the consumption rules of the
  // DMA section: the captured tail at each deadline bounds what can serve the
  // symbol, and L is the tag of the last symbol that got a result.
  static function bit tag_before(int sfn_a, int sf_a, int sym_a, int sfn_b, int sf_b, int sym_b);
    int d = (sfn_b - sfn_a + 1024) % 1024;
    if (d != 0) return d >= 1 && d <= 511;
    if (sf_a != sf_b) return sf_a < sf_b;
    return sym_a < sym_b;
  endfunction

  // Where a symbol lies against a ring abort of its carrier: 0 served as usual,
  // 1 unsettled (its IFFT job may or may not have started), 2 zero without an
  // event, 3 served from the ring after the restart
  function int abort_band(tba_sym s);
    longint t_out = s.start - tba_pkg::L_OUT;
    if (abort_at[s.car] < 0) return 0;
    if (t_out < abort_at[s.car] + tba_pkg::START_LEAD - 200) return 0;
    if (t_out <= abort_at[s.car] + tba_pkg::LOOKAHEAD + 200) return 1;
    if (s.deadline < run_again[s.car]) return 2;
    return 3;
  endfunction

  virtual function void match(tba_desc descs[$], int c);
    int  k = 0;
    bit  have_l = 0;
    bit  restarted = 0;
    int  l_sfn;
    int  l_sf;
    int  l_sym;
    foreach (descs[i]) begin
      descs[i].exp_code = 0;
      descs[i].exp_ants = '0;
      descs[i].used = 0;
    end
    foreach (syms[c][i]) begin
      tba_sym s = syms[c][i];
      int     band;
      if (!s.tx || s.deadline >= horizon) continue;
      s.desc = null;
      s.why = "";
      foreach (s.zero_ant[a]) s.zero_ant[a] = 0;
      band = abort_band(s);
      if (band == 1) continue;
      if (band == 2) begin
        s.why = "ring abort";
        foreach (s.zero_ant[a]) s.zero_ant[a] = 1;
        continue;
      end
      // the restarted ring forgets the last tag and reads only what was posted after it
      if (band == 3 && !restarted) begin
        restarted = 1;
        have_l = 0;
        while (k < descs.size() && !descs[k].after_restart) k++;
      end
      forever begin
        tba_desc d;
        // rule 2: nothing left before the captured tail
        if (k >= descs.size() || !descs[k].posted || descs[k].visible < 0 || descs[k].visible > s.deadline) begin
          s.why = "missing descriptor";
          cnt[0]++;
          break;
        end
        d = descs[k];
        // rule 3: descriptor read error
        if (d.rd_err) begin
          consume(d, tba_pkg::DSTAT_BUS_ERR, 4'hF);
          cnt[4]++;
          k++;
          continue;
        end
        // rule 4: symbol or subframe out of range
        if (d.sym >= (d.cp_ext ? 12 : 14) || d.sf >= 10) begin
          consume(d, tba_pkg::DSTAT_INVALID, '0);
          cnt[2]++;
          k++;
          continue;
        end
        // rule 5: not after the last symbol served or missed
        if (have_l && !tag_before(l_sfn, l_sf, l_sym, d.sfn, d.sf, d.sym)) begin
          consume(d, tba_pkg::DSTAT_LATE, '0);
          cnt[1]++;
          k++;
          continue;
        end
        // rule 7: between two symbols, or before the first
        if (tag_before(d.sfn, d.sf, d.sym, s.sfn, s.sf, s.sym)) begin
          consume(d, have_l ? tba_pkg::DSTAT_INVALID : tba_pkg::DSTAT_LATE, '0);
          cnt[have_l ? 2 : 1]++;
          k++;
          continue;
        end
        // rule 8: the symbol's own descriptor
        if (d.sfn == s.sfn && d.sf == s.sf && d.sym == s.sym) begin
          k++;
          if (!valid(d, s)) begin
            consume(d, tba_pkg::DSTAT_INVALID, '0);
            cnt[2]++;
            s.why = "invalid descriptor";
          end else begin
            s.desc = d;
            n_served[c]++;
            serve(d, s);
          end
          break;
        end
        // rule 9: the descriptor is for a later symbol
        s.why = "missing descriptor";
        cnt[0]++;
        break;
      end
      if (s.desc == null) foreach (s.zero_ant[a]) s.zero_ant[a] = 1;
      have_l = 1;
      l_sfn = s.sfn;
      l_sf = s.sf;
      l_sym = s.sym;
    end
    // descriptors behind the last symbol that are already decided
    while (k < descs.size() && descs[k].posted && descs[k].visible >= 0 && descs[k].visible < horizon) begin
      tba_desc d = descs[k];
      if (d.sym >= (d.cp_ext ? 12 : 14) || d.sf >= 10) begin
        consume(d, tba_pkg::DSTAT_INVALID, '0);
        cnt[2]++;
      end else if (have_l && !tag_before(l_sfn, l_sf, l_sym, d.sfn, d.sf, d.sym)) begin
        consume(d, tba_pkg::DSTAT_LATE, '0);
        cnt[1]++;
      end else break;
      k++;
    end
  endfunction

  function void consume(tba_desc d, int code, bit [3:0] ants);
    d.used = 1;
    d.exp_code = code;
    d.exp_ants = ants;
  endfunction

  // A served descriptor: grid read errors zero their antennas and set bus error
  function void serve(tba_desc d, tba_sym s);
    consume(d, tba_pkg::DSTAT_DONE, '0);
    for (int a = 0; a < 4; a++)
      if (d.grid_err[a]) begin
        s.zero_ant[a] = 1;
        s.why = "grid bus error";
        d.exp_ants[a] = 1'b1;
        d.exp_code = tba_pkg::DSTAT_BUS_ERR;
        cnt[4]++;
      end
    for (int a = 0; a < 4; a++)
      if (d.grid_late[a] && !d.grid_err[a]) begin
        s.zero_ant[a] = 1;
        s.why = "grid late";
        d.exp_ants[a] = 1'b1;
        if (d.exp_code == tba_pkg::DSTAT_DONE) d.exp_code = tba_pkg::DSTAT_GRID_LATE;
        cnt[3]++;
      end
    if (d.wr_err) cnt[4]++;
  endfunction

  function tba_sym find(tba_desc d);
    int key = tag_key(d.sfn, d.sf, d.sym);
    if (d.sf >= 10 || !by_tag[d.car].exists(key)) return null;
    if (!by_tag[d.car][key].tx) return null;
    return by_tag[d.car][key];
  endfunction

  function bit valid(tba_desc d, tba_sym s);
    if (d.rb_cnt == 0) return 0;
    if (d.first_rb + d.rb_cnt > s.n_rb) return 0;
    if (d.sym >= (d.cp_ext ? 12 : 14)) return 0;
    if (d.cp_ext != s.cp_ext) return 0;
    return 1;
  endfunction

  // GRID DECODE
  static function void decode_rb(input int v[24], output int d[24]);
    int e;
    bit fits;
    for (e = 0; e < 8; e++) begin
      fits = 1;
      foreach (v[i]) begin
        int m = (e == 0) ? v[i] : ((v[i] + (1 << (e - 1))) >>> e);
        if (m < -256 || m > 255) fits = 0;
      end
      if (fits) break;
    end
    if (!fits) e = 7;
    foreach (v[i]) begin
      int m = (e == 0) ? v[i] : ((v[i] + (1 << (e - 1))) >>> e);
      if (m < -256) m = -256;
      if (m > 255) m = 255;
      d[i] = m <<< e;
    end
  endfunction

  // 12N decoded subcarriers as I, Q pairs; all zero for a zero symbol
  function void grid_of(tba_sym s, int ant, ref int out[$]);
    out.delete();
    for (int i = 0; i < 24 * s.n_rb; i++) out.push_back(0);
    if (s.zero_ant[ant] || s.desc == null) return;
    begin
      tba_desc d = s.desc;
      int g = d.grid_of_ant[ant];
      for (int r = 0; r < d.rb_cnt; r++) begin
        int v[24];
        int o[24];
        for (int k = 0; k < 12; k++) begin
          bit [31:0] w = d.grids[g][12 * r + k];
          v[2*k] = int'($signed(w[15:0]));
          v[2*k+1] = int'($signed(w[31:16]));
        end
        decode_rb(v, o);
        for (int i = 0; i < 24; i++) out[24 * (d.first_rb + r) + i] = o[i];
      end
    end
  endfunction

  function bit grid_nonzero(tba_sym s, int ant);
    int g[$];
    grid_of(s, ant, g);
    foreach (g[i]) if (g[i] != 0) return 1;
    return 0;
  endfunction
endclass
