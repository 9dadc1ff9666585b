typedef class tba_fh_du;

// Changes a carrier symbol's frames before they are queued: a test adds,
// drops or spoils frames here, in the order the unit would send them
class tba_fh_hook;
  virtual function void shape(tba_fh_du du, tba_sym x, ref tba_fh_frame frames[$]);
  endfunction
endclass

// Distributed unit: splits each stream symbol of the grids software would have
// put in DDR into sections and frames, and queues them at times in the window
class tba_fh_du;
  tba_sw_model  sw;
  tba_fh_driver drv;
  virtual tba_ctl_if ctl;
  bit [15:0]    eaxc[8];
  bit [47:0]    dmac = 48'h02_11_22_33_44_55;
  bit           vlan_tag;
  bit [11:0]    vid;
  bit           comp_hdr = 1;
  int           bfp_mode = 2;        // 0 uncompressed, 1 BFP, 2 mixed by section
  int           max_len[$] = '{1500, 9000};
  int           max_sections = 3;
  bit           random_cuts = 1;     // end a section early now and then
  int           ant_mode[4] = '{0, 0, 0, 0};
  bit           stream_on[8] = '{default: 1};
  bit           sched_only;          // send a random part of each symbol's RBs
  bit           exp_sweep;           // RBs 0 to 7 take BFP exponents 0 to 7
  int           gaps_pct;
  real          fh_mhz = 390.625;
  int           n_frames;
  int           n_symbols;
  tba_fh_hook   hook;
  longint       t0_next = -1;        // a hook's start time for the symbol it shapes
  bit           stop;                // end every run loop
  bit           debug;

  function new(tba_sw_model sw, tba_fh_driver drv, virtual tba_ctl_if ctl);
    this.sw = sw;
    this.drv = drv;
    this.ctl = ctl;
    debug = $test$plusargs("fh_debug");
  endfunction

  // A frame of stream s for symbol x with every field good and no section
  function tba_fh_frame new_frame(int s, tba_sym x);
    tba_fh_frame f = new();
    f.stream = s;
    f.target = x;
    f.dmac = dmac;
    f.vlan_tagged = vlan_tag;
    f.tci = {4'd0, vid};
    f.pc_id = eaxc[s];
    f.frame_id = 8'(x.sfn);
    f.sf = 4'(x.sf);
    f.sym = 6'(x.sym);
    f.gaps_pct = gaps_pct;
    f.index = n_frames++;
    return f;
  endfunction

  function tba_fh_section new_section(int start, int count, bit bfp, int n_rb, bit [31:0] grid[$]);
    tba_fh_section sec = new();
    sec.id = 12'($urandom);
    sec.start = start;
    sec.count = count;
    sec.num_field = (start + count == n_rb && $urandom_range(2) == 0) ? 0 : count;
    sec.has_hdr = comp_hdr;
    sec.bfp = bfp;
    sec.width = bfp ? 4'd9 : 4'd0;
    sec.meth = bfp ? 4'd1 : 4'd0;
    for (int r = start; r < start + count; r++) begin
      int v[24];
      for (int k = 0; k < 12; k++) begin
        v[2*k] = int'($signed(grid[12*r+k][15:0]));
        v[2*k+1] = int'($signed(grid[12*r+k][31:16]));
      end
      sec.raw.push_back(v);
    end
    sec.encode();
    return sec;
  endfunction

  function bit pick_bfp();
    if (bfp_mode == 2) return $urandom_range(1);
    return bfp_mode == 1;
  endfunction

  // One good frame of stream s for x, one section of random values
  function tba_fh_frame good_frame(int s, tba_sym x, int start, int count, bit bfp);
    tba_fh_frame f = new_frame(s, x);
    bit [31:0]   grid[$];
    for (int i = 0; i < 12 * x.n_rb; i++) grid.push_back(sw.qam(2 * $urandom_range(3, 1)));
    f.sections.push_back(new_section(start, count, bfp, x.n_rb, grid));
    f.sections[0].num_field = count;
    return f;
  endfunction

  // Frames of stream s for the listed RBs of x in ascending order
  function void split(int s, tba_sym x, int rbs[$], bit [31:0] grid[$], ref tba_fh_frame out[$]);
    int i = 0;
    while (i < rbs.size()) begin
      tba_fh_frame f = new_frame(s, x);
      int limit = max_len[$urandom_range(max_len.size() - 1)];
      int room = limit - f.e_off() - 4 - 8;
      int n_sec = $urandom_range(max_sections, 1);
      for (int k = 0; k < n_sec && i < rbs.size(); k++) begin
        bit bfp = pick_bfp();
        int per = bfp ? tba_fh_pkg::PRB_BYTES_BFP : tba_fh_pkg::PRB_BYTES_16;
        int fit = (room - 4 - (comp_hdr ? 2 : 0)) / per;
        int run = 1;
        int n;
        if (fit < 1) break;
        while (i + run < rbs.size() && rbs[i+run] == rbs[i] + run) run++;
        n = (run < fit) ? run : fit;
        // a random cut now and then, so that sections do not always end at a frame's end
        if (n > 1 && random_cuts && $urandom_range(3) == 0) n = $urandom_range(n, 1);
        f.sections.push_back(new_section(rbs[i], n, bfp, x.n_rb, grid));
        room -= 4 + (comp_hdr ? 2 : 0) + n * per;
        i += n;
      end
      out.push_back(f);
    end
  endfunction

  // RB k below 8 peaks at 200 x 2^k, which needs exponent k. RBs up to 5 are
  // scaled whole, RBs 6 and 7 get one raised value so that the symbol's power
  // barely changes. A grid of zeros stays at exponent 0.
  static function void sweep_exponents(int n_rb, ref bit [31:0] grid[$]);
    for (int k = 0; k < 8 && k < n_rb; k++) begin
      int peak = 0;
      int target = 200 << k;
      for (int j = 0; j < 12; j++) begin
        bit [31:0] w = grid[12*k+j];
        int        i = int'($signed(w[15:0]));
        int        q = int'($signed(w[31:16]));
        if (i < 0) i = -i;
        if (q < 0) q = -q;
        if (i > peak) peak = i;
        if (q > peak) peak = q;
      end
      if (peak == 0) continue;
      for (int j = 0; j < 12; j++) begin
        bit [31:0] w = grid[12*k+j];
        int        i = int'($signed(w[15:0]));
        int        q = int'($signed(w[31:16]));
        if (k <= 5) begin
          i = (i * target) / peak;
          q = (q * target) / peak;
        end else if (j == 0) i = target;
        grid[12*k+j] = {16'(q), 16'(i)};
      end
    end
  endfunction

  // Every frame of every antenna of x whose stream is on
  function void plan_symbol(tba_sym x, ref tba_fh_frame out[$]);
    tba_desc d = sw.make_desc(x, 0, x.n_rb, ant_mode);
    n_symbols++;
    for (int a = 0; a < 4; a++) begin
      int s = 2 * a + x.car;
      int rbs[$];
      if (!stream_on[s]) continue;
      for (int r = 0; r < x.n_rb; r++) rbs.push_back(r);
      if (sched_only) begin
        int first = $urandom_range(x.n_rb - 1);
        int count = $urandom_range(x.n_rb - first, 1);
        rbs.delete();
        for (int r = first; r < first + count; r++) rbs.push_back(r);
      end
      if (exp_sweep) begin
        bit [31:0] g[$] = d.grids[d.grid_of_ant[a]];
        sweep_exponents(x.n_rb, g);
        split(s, x, rbs, g, out);
      end else split(s, x, rbs, d.grids[d.grid_of_ant[a]], out);
    end
  endfunction

  // Mixes the streams' frames, keeping each stream's order, and queues them from cycle t0
  function void queue_at(tba_fh_frame frames[$], longint t0);
    tba_fh_frame by_stream[8][$];
    int          left = frames.size();
    longint      t = t0;
    foreach (frames[i]) by_stream[frames[i].stream < 0 ? 0 : frames[i].stream].push_back(frames[i]);
    while (left > 0) begin
      int s = $urandom_range(7);
      if (by_stream[s].size() == 0) continue;
      begin
        tba_fh_frame f = by_stream[s].pop_front();
        f.not_before = t++;
        if (f.bytes.size() == 0) f.build();
        drv.push(f);
        left--;
      end
    end
  endfunction

  // Core cycles the port needs for these bytes at the stream clock, interframe gaps included
  function longint port_cycles(int bytes, int n_frame);
    real beat = (1000.0 / fh_mhz) / (1000.0 / 491.52);
    return longint'(beat * (bytes / 8.0 + 3.0 * n_frame) * 1.08) + 64;
  endfunction

  // WINDOW TRAFFIC
  // Plans the symbols of both carriers in time order, each a little ahead of its
  // window, and queues each carrier symbol's frames at a random time in the
  // window, early enough that both carriers' frames fit before it closes
  task run(tba_ref_model model, longint seal_from, longint seal_to, bit car_on[2], longint lead = 120_000);
    int idx[2] = '{0, 0};
    forever begin
      tba_sym x = null;
      int     c_next = -1;
      for (int c = 0; c < 2; c++) begin
        while (idx[c] < model.syms[c].size() &&
               (!model.syms[c][idx[c]].tx || !car_on[c] ||
                tba_fh_model::seal_of(model.syms[c][idx[c]]) < seal_from))
          idx[c]++;
        if (idx[c] < model.syms[c].size() && tba_fh_model::seal_of(model.syms[c][idx[c]]) < seal_to &&
            (x == null || model.syms[c][idx[c]].start < x.start)) begin
          x = model.syms[c][idx[c]];
          c_next = c;
        end
      end
      if (x == null || stop) return;
      idx[c_next]++;
      begin
        longint      t = tba_fh_model::out_time(x);
        longint      lo = t - tba_fh_model::WIN_OPEN + 50;
        longint      hi;
        int          bytes = 0;
        tba_fh_frame frames[$];
        while (ctl.cycle < lo - lead && !stop) @(negedge ctl.clk);
        if (stop) return;
        plan_symbol(x, frames);
        if (debug) $display("[du] cycle %0d: car %0d sf %0d sym %0d, %0d frames, window %0d to %0d", ctl.cycle, x.car,
                            x.sf, x.sym, frames.size(), lo, t - tba_fh_model::WIN_CLOSE);
        if (hook != null) hook.shape(this, x, frames);
        foreach (frames[i]) begin
          frames[i].build();
          bytes += frames[i].length();
        end
        hi = t - tba_fh_model::WIN_CLOSE - 50 - port_cycles(bytes * 2, frames.size() * 2);
        if (hi < lo) hi = lo;
        if (t0_next >= 0) queue_at(frames, t0_next);
        else queue_at(frames, $urandom_range(hi - lo) + lo);
        t0_next = -1;
      end
    end
  endtask
endclass
