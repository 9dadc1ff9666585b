class tba_sw_model;
  tba_axil_driver  bus;
  tba_ddr_model    ddr;
  virtual tba_ctl_if ctl;
  longint unsigned ring_base[2];
  int              ring_size[2];
  int              tail[2];
  int              head[2];
  longint unsigned grid_region = 40'h01_0000_0000;
  tba_desc         descs[2][$];
  int              n_posted[2];
  int              poll_gap = 3000;
  int              mod_order = 0;   // 0 random per descriptor, else 2, 4 or 6 bits
  int              amplitude = 4096;  // RMS of a grid value, s2.13
  bit              stop;            // abandon posting, before a block reset
  bit              hold[2];         // abandon posting on one ring, before its abort
  tba_desc         owner[2][int];   // last descriptor placed in each ring entry
  tba_desc         old_descs[2][$]; // posted before the last restart

  function new(tba_axil_driver bus, tba_ddr_model ddr, virtual tba_ctl_if ctl);
    this.bus = bus;
    this.ddr = ddr;
    this.ctl = ctl;
  endfunction

  // REGISTERS
  task write_config(tba_cfg c);
    bus.wr(tba_pkg::REG_ADVANCE, c.advance);
    bus.wr(tba_pkg::REG_DESC_LEAD, c.desc_lead);
    bus.wr(tba_pkg::REG_SFN_INIT, c.sfn_init);
    write_bank(c);
  endtask

  task write_bank(tba_cfg c);
    bit [31:0] w;
    bus.wr(tba_pkg::REG_TDD_PATTERN, {12'd0, c.tdd_word()});
    bus.wr(tba_pkg::REG_DWPTS_NORM, c.dwpts_norm);
    bus.wr(tba_pkg::REG_DWPTS_EXT, c.dwpts_ext);
    bus.wr(tba_pkg::REG_CFR_CTRL, {30'd0, c.cfr_bypass});
    bus.wr(tba_pkg::REG_CFR_THRESH0, {16'd0, c.cfr_thresh[0]});
    bus.wr(tba_pkg::REG_CFR_THRESH1, {16'd0, c.cfr_thresh[1]});
    bus.wr(tba_pkg::REG_CFR_PULSE_LEN, c.cfr_pulse_len);
    bus.wr(tba_pkg::REG_METER_CTRL, c.meter_log2);
    w = '0;
    for (int a = 0; a < 4; a++) w[8*a+:6] = 6'(c.ant_delay[a]);
    bus.wr(tba_pkg::REG_ANT_DELAY, w);
    bus.wr(tba_pkg::REG_CLIP_LEVEL, {16'd0, c.clip_level});
    for (int k = 0; k < 2; k++) begin
      bit [11:0] base = tba_pkg::REG_CAR_BASE + 12'(k) * tba_pkg::REG_CAR_STRIDE;
      bus.wr(base + tba_pkg::CAR_CTRL, {17'd0, 7'(c.n_rb[k]), 7'd0, c.car_en[k]});
      bus.wr(base + tba_pkg::CAR_CP_MASK, {22'd0, c.cp_mask[k]});
      bus.wr(base + tba_pkg::CAR_FFT_SHIFT, {21'd0, c.fft_shift[k]});
      bus.wr(base + tba_pkg::CAR_WIN_LEN, c.win_len[k]);
      bus.wr(base + tba_pkg::CAR_NCO_FREQ, c.nco[k]);
      for (int a = 0; a < 4; a++)
        bus.wr(base + tba_pkg::CAR_GAIN0 + 12'(4 * a), {16'd0, c.gain[2*a+k]});
      for (int i = 0; i < c.win_len[k]; i++)
        bus.wr(tba_pkg::REG_WIN_BASE + 12'h100 * 12'(k) + 12'(4 * i), {16'd0, c.win[k][i]});
    end
    if (c.cfr_bypass != 2'b11)
      for (int i = 0; i < c.cfr_pulse_len; i++)
        bus.wr(tba_pkg::REG_PULSE_BASE + 12'(4 * i), c.pulse[i]);
  endtask

  task commit();
    bus.wr(tba_pkg::REG_CTRL, 32'h1);
  endtask

  // RINGS
  task setup_ring(int c, longint unsigned base, int size);
    bit [11:0] r = tba_pkg::REG_RING_BASE + 12'(c) * tba_pkg::REG_RING_STRIDE;
    ring_base[c] = base;
    ring_size[c] = size;
    tail[c] = 0;
    head[c] = 0;
    descs[c].delete();
    owner[c].delete();
    n_posted[c] = 0;
    bus.wr(r + tba_pkg::RING_BASE_LO, base[31:0]);
    bus.wr(r + tba_pkg::RING_BASE_HI, {24'd0, base[39:32]});
    bus.wr(r + tba_pkg::RING_SIZE, size);
    bus.wr(r + tba_pkg::RING_CTRL, 32'h1);
  endtask

  // After a flush: drop what was posted and not read, then enable the ring again
  task restart_ring(int c);
    bit [11:0] r = tba_pkg::REG_RING_BASE + 12'(c) * tba_pkg::REG_RING_STRIDE;
    bit [31:0] v;
    do begin
      bus.rd(r + tba_pkg::RING_STATUS, v);
    end while (v[1:0] != tba_pkg::RING_IDLE);
    read_head(c);
    tail[c] = head[c];
    bus.wr(r + tba_pkg::RING_TAIL, tail[c]);
    bus.wr(r + tba_pkg::RING_CTRL, 32'h0);
    bus.wr(r + tba_pkg::RING_CTRL, 32'h1);
    foreach (descs[c][i]) old_descs[c].push_back(descs[c][i]);
    descs[c].delete();
  endtask

  task read_head(int c);
    bit [31:0] v;
    bus.rd(tba_pkg::REG_RING_BASE + 12'(c) * tba_pkg::REG_RING_STRIDE + tba_pkg::RING_HEAD, v);
    head[c] = v;
  endtask

  // A descriptor for symbol s; ant_mode per antenna: 0 own grid, 1 same as
  // antenna 0, 2 zero grid
  function tba_desc make_desc(tba_sym s, int first_rb, int rb_cnt, int ant_mode[4]);
    tba_desc d = new();
    d.car = s.car;
    d.sfn = s.sfn;
    d.sf = s.sf;
    d.sym = s.sym;
    d.cp_ext = s.cp_ext;
    d.first_rb = first_rb;
    d.rb_cnt = rb_cnt;
    for (int a = 0; a < 4; a++) begin
      if (ant_mode[a] == 1 && a > 0) d.grid_of_ant[a] = d.grid_of_ant[0];
      else begin
        bit [31:0] g[$];
        int bits = (mod_order != 0) ? mod_order : 2 * $urandom_range(3, 1);
        for (int i = 0; i < 12 * rb_cnt; i++) g.push_back(ant_mode[a] == 2 ? 32'd0 : qam(bits));
        d.grids.push_back(g);
        d.grid_of_ant[a] = d.grids.size() - 1;
      end
    end
    return d;
  endfunction

  function bit [31:0] qam(int bits);
    int levels = 1 << (bits / 2);
    real scale = (bits == 2) ? 0.70710678 : (bits == 4) ? 0.31622777 : 0.15430335;
    int i = 2 * $urandom_range(levels - 1) - levels + 1;
    int q = 2 * $urandom_range(levels - 1) - levels + 1;
    int vi = $rtoi(i * scale * amplitude);
    int vq = $rtoi(q * scale * amplitude);
    return {16'(vq), 16'(vi)};
  endfunction

  // Wait for ring space by the head rule, then place the descriptor and ring the doorbell
  task post(tba_desc d, bit ring_bell = 1);
    int c = d.car;
    if (stop || hold[c]) return;
    while ((tail[c] + 1) % ring_size[c] == head[c]) begin
      if (stop || hold[c]) return;
      read_head(c);
      if ((tail[c] + 1) % ring_size[c] == head[c]) repeat (poll_gap) @(negedge ctl.clk);
    end
    d.ring_idx = tail[c];
    d.ddr_addr = ring_base[c] + 64 * tail[c];
    // keep the status of the descriptor this entry held before it is overwritten
    if (owner[c].exists(d.ring_idx)) begin
      owner[c][d.ring_idx].final_status = status_of(owner[c][d.ring_idx]);
      owner[c][d.ring_idx].reused = 1;
    end
    owner[c][d.ring_idx] = d;
    for (int a = 0; a < 4; a++) begin
      longint unsigned slot = grid_region + ((longint'(c) * 1024 + d.ring_idx) * 4 + a) * 16384;
      d.grid_addr[a] = slot + 16 * $urandom_range(255);
    end
    for (int a = 0; a < 4; a++)
      if (d.grid_of_ant[a] != a) begin
        for (int b = 0; b < a; b++) if (d.grid_of_ant[b] == d.grid_of_ant[a]) d.grid_addr[a] = d.grid_addr[b];
      end
    for (int a = 0; a < 4; a++) begin
      int g = d.grid_of_ant[a];
      for (int i = 0; i < d.grids[g].size(); i++) ddr.write_word32(d.grid_addr[a] + 4 * i, d.grids[g][i]);
    end
    for (int i = 0; i < 16; i++) ddr.write_word32(d.ddr_addr + 4 * i, d.word(i));
    tail[c] = (tail[c] + 1) % ring_size[c];
    d.posted = 1;
    descs[c].push_back(d);
    n_posted[c]++;
    if (ring_bell && !stop && !hold[c]) ring(c, d);
  endtask

  // Places d silently and rings so that the doorbell takes effect in cycle at.
  // The bus is held from the latency measurement to the doorbell, so no other
  // access can delay it. A cycle that has already passed gets the doorbell at
  // once, and the caller sees it in d.visible.
  task post_at(tba_desc d, longint at);
    int       c = d.car;
    int       stall = bus.stall_pct;
    bit [1:0] resp;
    longint   start;
    longint   effect;
    post(d, 0);
    if (!d.posted || stop || hold[c]) return;
    while (ctl.cycle < at - 400) @(negedge ctl.clk);
    bus.stall_pct = 0;
    bus.lock();
    bus.busy = 0;
    // the tail already rung, a write that changes nothing
    start = ctl.cycle;
    bus.write(tba_pkg::REG_RING_BASE + 12'(c) * tba_pkg::REG_RING_STRIDE + tba_pkg::RING_TAIL,
              (tail[c] + ring_size[c] - 1) % ring_size[c], resp, effect);
    bus.lock();
    while (ctl.cycle < at - (effect - start)) @(negedge ctl.clk);
    bus.busy = 0;
    ring(c, d);
    bus.stall_pct = stall;
  endtask

  task ring(int c, tba_desc d);
    bit [1:0] resp;
    longint effect;
    bus.write(tba_pkg::REG_RING_BASE + 12'(c) * tba_pkg::REG_RING_STRIDE + tba_pkg::RING_TAIL,
              tail[c], resp, effect);
    if (resp != 2'b00) $error("[sw] doorbell answered %0d", resp);
    // every descriptor behind the new tail is visible from this cycle on
    for (int i = 0; i < descs[c].size(); i++) if (descs[c][i].visible < 0) descs[c][i].visible = effect;
  endtask

  function bit [31:0] status_of(tba_desc d);
    if (d.reused) return d.final_status;
    return ddr.read_word32(d.ddr_addr + 48);
  endfunction
endclass
