class tba_fh_env extends tba_env;
  tba_fh_driver   drv;
  tba_fh_model    fhm;
  tba_fh_du       du;
  tba_fh_cfg      fcfg;
  tba_fh_coverage fcov;

  function new(virtual tba_ctl_if ctl, virtual tba_axil_if axil, virtual tba_axi_if axi, virtual tba_fh_if fh);
    tba_fh_ref_model m;
    super.new(ctl, axil, axi);
    m = new();
    model = m;
    sb.model = m;
    block_id = {24'h544241, tba_fh_pkg::INGRESS_ID_FH};
    drv = new(fh, ctl);
    fhm = new(model);
    // created with the random state put back, as the DMA build's coverage is
    begin
      string state = process::self().get_randstate();
      fcov = new();
      process::self().set_randstate(state);
    end
    fhm.cov = fcov;
    du = new(sw, drv, ctl);
    fcfg = new();
    drv.cfg = fcfg.copy();
  endfunction

  task start();
    real mhz = 390.625;
    void'($value$plusargs("fh_mhz=%f", mhz));
    drv.set_clock(mhz);
    du.fh_mhz = mhz;
    drv.vif.phase_ns = $urandom_range(4000) / 1000.0;
    drv.vif.start_clk = 1;
    super.start();
    fork
      drv.run();
      fhm.run(drv, ctl);
    join_none
  endtask

  task plan(tba_cfg cfg, longint p, longint horizon, tba_cfg later = null);
    super.plan(cfg, p, horizon, later);
    fhm.settle_idx = '{0, 0};
    fhm.unlocked = 0;
    fhm.flushed_at = -1;
  endtask

  // FRONTHAUL PAGE
  // Each write takes a new copy of the settings, so a frame keeps the set it started with
  task fh_wr(bit [11:0] addr, bit [31:0] data);
    bit [1:0]  resp;
    longint    effect;
    tba_fh_cfg c = drv.cfg.copy();
    bus.write(addr, data, resp, effect);
    if (resp != 2'b00) error($sformatf("write of %h to %h answered %0d", data, addr, resp));
    case (addr)
      tba_fh_pkg::REG_FH_CTRL: begin
        if (data[0] && !c.enable) fhm.add_event(effect, FH_EVT_SEQ_CLEAR);
        c.enable = data[0];
        c.mac_check = data[1];
        c.vlan_check = data[2];
      end
      tba_fh_pkg::REG_FH_MAC_LO: c.mac[31:0] = data;
      tba_fh_pkg::REG_FH_MAC_HI: c.mac[47:32] = data[15:0];
      tba_fh_pkg::REG_FH_VLAN: c.vlan = data[11:0];
      tba_fh_pkg::REG_FH_COMP: begin
        c.comp_meth = data[3:0];
        c.comp_width = data[7:4];
        c.comp_hdr = data[8];
      end
      tba_fh_pkg::REG_FH_EAXC_MASK: c.eaxc_mask = data[15:0];
      default: begin
        if (addr >= tba_fh_pkg::REG_FH_EAXC_BASE && addr < tba_fh_pkg::REG_FH_CNT_BASE) begin
          int s = (addr - tba_fh_pkg::REG_FH_EAXC_BASE) / 4;
          c.eaxc[s] = data[15:0];
          c.eaxc_valid[s] = data[16];
          fhm.add_event(effect, FH_EVT_SEQ_STREAM, s);
        end
      end
    endcase
    drv.cfg = c;
    fcfg = c;
  endtask

  task fh_write_cfg(tba_fh_cfg c);
    fh_wr(tba_fh_pkg::REG_FH_MAC_LO, c.mac[31:0]);
    fh_wr(tba_fh_pkg::REG_FH_MAC_HI, {16'd0, c.mac[47:32]});
    fh_wr(tba_fh_pkg::REG_FH_VLAN, {20'd0, c.vlan});
    fh_wr(tba_fh_pkg::REG_FH_COMP, c.comp_word());
    fh_wr(tba_fh_pkg::REG_FH_EAXC_MASK, {16'd0, c.eaxc_mask});
    for (int s = 0; s < 8; s++)
      fh_wr(tba_fh_pkg::REG_FH_EAXC_BASE + 12'(4 * s), {15'd0, c.eaxc_valid[s], c.eaxc[s]});
    fh_wr(tba_fh_pkg::REG_FH_CTRL, c.ctrl_word());
  endtask

  // A page write while the port is quiet, so that no frame straddles it
  task fh_wr_quiet(bit [11:0] addr, bit [31:0] data, int margin = 400);
    drv.hold = 1;
    drv.wait_idle(margin);
    fh_wr(addr, data);
    repeat (margin) @(negedge ctl.clk);
    drv.hold = 0;
  endtask

  // Matching settings of the unit and the page: one eAxC per stream under the mask
  function void pair_du(tba_fh_cfg c);
    for (int s = 0; s < 8; s++) du.eaxc[s] = c.eaxc[s];
    du.dmac = c.mac;
    du.vid = c.vlan;
    du.comp_hdr = c.comp_hdr;
    if (!c.comp_hdr) du.bfp_mode = (c.comp_width == 9) ? 1 : 0;
  endfunction

  // FRONTHAUL CHECKS
  // Holds the port, judges every frame sent, settles every symbol sealed before
  // the counters are read, and compares the page's counters and interrupt bits
  task fh_check(int cnt_offset[14] = '{default: 0}, bit quiet = 1);
    bit [31:0] v[14];
    bit [31:0] irq;
    int        exp;
    drv.hold = 1;
    drv.wait_idle(tba_fh_model::CHECK_LAT + 100);
    // no seal during the reads
    forever begin
      bit clash = 0;
      for (int c = 0; c < 2; c++)
        foreach (model.syms[c][i]) begin
          longint sl = tba_fh_model::seal_of(model.syms[c][i]);
          if (model.syms[c][i].tx && sl > ctl.cycle - 300 && sl < ctl.cycle + 3000) clash = 1;
        end
      if (!clash) break;
      repeat (500) @(negedge ctl.clk);
    end
    fhm.judge_sent(drv, ctl.cycle);
    fhm.settle(drv, ctl.cycle);
    for (int i = 0; i < 14; i++) bus.rd(tba_fh_pkg::REG_FH_CNT_BASE + 12'(4 * i), v[i]);
    for (int i = 0; i < 14; i++) begin
      exp = fhm.cnt[i] + cnt_offset[i];
      $display("[env] counter %s %0d (model %0d)", fhm.names[i], v[i], exp);
      if (v[i] != exp) error($sformatf("counter %s is %0d, model says %0d", fhm.names[i], v[i], exp));
    end
    bus.rd(tba_pkg::REG_IRQ_STATUS, irq);
    if (irq[15] != (fhm.cnt[tba_fh_pkg::FH_CNT_MISSING] + cnt_offset[tba_fh_pkg::FH_CNT_MISSING] != 0))
      error($sformatf("IRQ_STATUS %h: bit 15 does not follow FH_MISSING", irq));
    if (irq[16] != (fhm.cnt[tba_fh_pkg::FH_CNT_OVERFLOW] + cnt_offset[tba_fh_pkg::FH_CNT_OVERFLOW] != 0))
      error($sformatf("IRQ_STATUS %h: bit 16 does not follow FH_OVERFLOW", irq));
    repeat (4) @(negedge ctl.clk);
    if (ctl.irq !== (irq[15] | irq[16])) error($sformatf("o_irq %b with IRQ_STATUS %h and bits 15, 16 enabled", ctl.irq, irq));
    if (fhm.n_stim_errors != 0) error($sformatf("%0d stimulus errors", fhm.n_stim_errors));
    bus.rd(tba_fh_pkg::REG_FH_STATUS, v[0]);
    if (v[0][0] != fcfg.enable) error($sformatf("FH_STATUS %h with ENABLE %b", v[0], fcfg.enable));
    fhm.report();
    $display("[env] fronthaul: %0d frames sent, %0d beats, %0d symbols planned", drv.sent.size(), drv.n_beats,
             du.n_symbols);
    if (!quiet) drv.hold = 0;
  endtask
endclass
