class tba_ddr_burst;
  longint unsigned addr;
  int              len;    // beats
  int              id;
  int              beat;
  longint          ready;  // cycle from which the first beat may go
  longint          accepted;
  longint          done = -1;
endclass

class tba_ddr_write;
  longint unsigned addr;
  int              len;
  int              id;
endclass

class tba_ddr_model;
  virtual tba_axi_if vif;
  virtual tba_ctl_if ctl;

  bit [127:0] mem[longint unsigned];  // 16-byte words by address / 16
  bit         rd_err[longint unsigned];
  bit         wr_err[longint unsigned];
  longint     hold_until[longint unsigned];  // a burst holding this word returns no beat before the cycle

  // back-pressure and latency settings
  int lat_min = 20;
  int lat_max = 983;
  int spike_pct = 0;    // chance that a burst waits lat_spike instead
  int lat_spike = 983;
  int ready_pct = 70;   // chance of a ready or valid in a cycle
  int gap_pct = 15;     // chance of an idle cycle inside a burst
  int b_lat_min = 2;    // write response wait after the last W beat
  int b_lat_max = 40;

  // statistics
  int     n_ar;
  int     n_r_beats;
  int     n_aw;
  int     n_b;
  int     max_reads;
  int     max_writes;
  int     n_errors;
  int     n_unwritten;
  int     n_held;
  bit     record_beats;                    // keep the cycle of every read beat by word
  longint beat_at[longint unsigned];
  bit     record_bursts;                   // keep every read burst with its AR and last-beat cycles
  tba_ddr_burst bursts[$];

  // state
  tba_ddr_burst    rq[4][$];  // accepted reads by ID, in order
  tba_ddr_burst    r_cur;
  tba_ddr_write    awq[$];
  bit [127:0]      wq_data[$];
  bit [15:0]       wq_strb[$];
  bit              wq_last[$];
  int              bq_id[$];
  bit [1:0]        bq_resp[$];
  longint          bq_ready[$];
  int              reads_open;
  int              writes_open;
  bit              in_reset;
  int              reset_cycles;
  bit              ar_pending;
  bit [51:0]       ar_hold;
  bit              aw_pending;
  bit [51:0]       aw_hold;
  bit              b_busy;
  bit              r_shown;
  bit              r_took;
  bit              b_took;

  function new(virtual tba_axi_if vif, virtual tba_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
  endfunction

  function void error(string msg);
    n_errors++;
    $error("[ddr] cycle %0d: %s", ctl.cycle, msg);
  endfunction

  // BACKDOOR
  function void write_word32(longint unsigned addr, bit [31:0] data);
    longint unsigned index = addr >> 4;
    int lane = (addr >> 2) & 3;
    bit [127:0] word = mem.exists(index) ? mem[index] : '0;
    word[lane*32+:32] = data;
    mem[index] = word;
  endfunction

  function bit [31:0] read_word32(longint unsigned addr);
    longint unsigned index = addr >> 4;
    int lane = (addr >> 2) & 3;
    if (!mem.exists(index)) return 32'hDEAD_BEEF;
    return mem[index][lane*32+:32];
  endfunction

  function bit [127:0] fill(longint unsigned index);
    return {4{index[31:0] ^ 32'hA5C3_5A3C}};
  endfunction

  function void drop_all();
    foreach (rq[i]) rq[i].delete();
    r_cur = null;
    awq.delete();
    wq_data.delete();
    wq_strb.delete();
    wq_last.delete();
    bq_id.delete();
    bq_resp.delete();
    bq_ready.delete();
    reads_open = 0;
    writes_open = 0;
    ar_pending = 0;
    aw_pending = 0;
    b_busy = 0;
    r_shown = 0;
    r_took = 0;
    b_took = 0;
  endfunction

  function void drive_idle();
    vif.arready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.rdata <= '0;
    vif.rresp <= 2'b00;
    vif.rlast <= 1'b0;
    vif.rid <= '0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.bresp <= 2'b00;
    vif.bid <= '0;
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      sample();
      @(negedge vif.clk);
      drive();
    end
  endtask

  // SAMPLE: handshakes of the cycle that ends at this edge
  function void sample();
    if (ctl.rst_n !== 1'b1) begin
      if (!in_reset) drop_all();
      in_reset = 1;
      reset_cycles++;
      // outputs are registered, so the first reset cycle may still show old values
      if (reset_cycles > 1 && (vif.arvalid || vif.awvalid || vif.wvalid || vif.rready || vif.bready))
        error("master valid or ready high during reset");
      return;
    end
    in_reset = 0;
    reset_cycles = 0;

    // AR
    if (vif.arvalid) begin
      bit [51:0] now = {vif.araddr, vif.arlen, vif.arid, vif.arsize[0], vif.arburst[0]};
      if (ar_pending && now != ar_hold) error("AR changed while waiting for ARREADY");
      ar_pending = !vif.arready;
      ar_hold = now;
    end else begin
      if (ar_pending) error("ARVALID dropped without a handshake");
      ar_pending = 0;
    end
    if (vif.arvalid === 1'b1 && $isunknown({vif.araddr, vif.arlen, vif.arid, vif.arsize, vif.arburst}))
      error("unknown bits on AR");
    if (vif.wvalid === 1'b1 && $isunknown({vif.wdata, vif.wstrb, vif.wlast}))
      error("unknown bits on W");
    if ($isunknown({vif.arvalid, vif.awvalid, vif.wvalid, vif.rready, vif.bready}))
      error("unknown valid or ready of the master");
    if (vif.arvalid && vif.arready) accept_read();

    // R
    r_took = r_shown && vif.rready;
    if (r_took && record_beats) beat_at[(r_cur.addr >> 4) + r_cur.beat] = ctl.cycle;
    if (r_took) begin
      n_r_beats++;
      r_cur.beat++;
      if (r_cur.beat == r_cur.len) begin
        void'(rq[r_cur.id].pop_front());
        r_cur.done = ctl.cycle;
        r_cur = null;
        reads_open--;
      end
    end

    // AW
    if (vif.awvalid) begin
      bit [51:0] now = {vif.awaddr, vif.awlen, vif.awid, vif.awsize[0], vif.awburst[0]};
      if (aw_pending && now != aw_hold) error("AW changed while waiting for AWREADY");
      aw_pending = !vif.awready;
      aw_hold = now;
    end else begin
      if (aw_pending) error("AWVALID dropped without a handshake");
      aw_pending = 0;
    end
    if (vif.awvalid && vif.awready) accept_aw();
    if (vif.wvalid && vif.wready) begin
      wq_data.push_back(vif.wdata);
      wq_strb.push_back(vif.wstrb);
      wq_last.push_back(vif.wlast);
    end
    complete_writes();

    // B
    b_took = b_busy && vif.bready;
    if (b_took) begin
      void'(bq_id.pop_front());
      void'(bq_resp.pop_front());
      void'(bq_ready.pop_front());
      b_busy = 0;
      writes_open--;
      n_b++;
    end
  endfunction

  function void accept_read();
    tba_ddr_burst b = new();
    longint unsigned a = vif.araddr;
    b.addr = a;
    b.len = int'(vif.arlen) + 1;
    b.id = vif.arid;
    b.beat = 0;
    if (spike_pct > 0 && $urandom_range(99) < spike_pct) b.ready = ctl.cycle + lat_spike;
    else b.ready = ctl.cycle + $urandom_range(lat_max, lat_min);
    b.accepted = ctl.cycle;
    if (record_bursts) bursts.push_back(b);
    n_ar++;
    if (vif.arsize != 3'd4) error($sformatf("ARSIZE %0d, expected 16 bytes", vif.arsize));
    if (vif.arburst != 2'b01) error("ARBURST not INCR");
    if (b.len > 64) error($sformatf("read burst of %0d beats", b.len));
    if (a[3:0] != 0) error($sformatf("read address %h not 16-byte aligned", a));
    if ((a & 4095) + 16 * b.len > 4096) error($sformatf("read burst %h + %0d beats crosses 4 KiB", a, b.len));
    if (b.id == 1 && (b.len != 4 || a[5:0] != 0)) error($sformatf("descriptor read %h len %0d", a, b.len));
    if (b.id > 1) error($sformatf("read with ID %0d", b.id));
    for (int i = 0; i < b.len; i++)
      if (hold_until.exists((a >> 4) + i) && hold_until[(a >> 4) + i] > b.ready) begin
        b.ready = hold_until[(a >> 4) + i];
        n_held++;
      end
    // the same ID returns in order, so a burst waits for the one before it
    if (rq[b.id].size() > 0 && rq[b.id][$].ready > b.ready) b.ready = rq[b.id][$].ready;
    rq[b.id].push_back(b);
    reads_open++;
    if (reads_open > max_reads) max_reads = reads_open;
    if (reads_open > 8) error($sformatf("%0d reads in flight", reads_open));
    if (rq[0].size() > 7) error($sformatf("%0d grid reads in flight", rq[0].size()));
    if (vif.arcache != 4'b0011 || vif.arprot != 3'd0)
      error($sformatf("ARCACHE %b ARPROT %b", vif.arcache, vif.arprot));
  endfunction

  function void accept_aw();
    tba_ddr_write w = new();
    w.addr = vif.awaddr;
    w.len = int'(vif.awlen) + 1;
    w.id = vif.awid;
    awq.push_back(w);
    n_aw++;
    writes_open++;
    if (writes_open > max_writes) max_writes = writes_open;
    if (writes_open > 2) error($sformatf("%0d writes in flight", writes_open));
    if (vif.awsize != 3'd4) error("AWSIZE not 16 bytes");
    if (vif.awburst != 2'b01) error("AWBURST not INCR");
    if (w.len != 1) error($sformatf("status write of %0d beats", w.len));
    if (w.id != 2) error($sformatf("write with ID %0d", w.id));
    if (w.addr[5:0] != 6'd48) error($sformatf("status write to %h, not byte 48 of a descriptor", w.addr));
    if (vif.awcache != 4'b0011 || vif.awprot != 3'd0)
      error($sformatf("AWCACHE %b AWPROT %b", vif.awcache, vif.awprot));
  endfunction

  function void complete_writes();
    while (awq.size() > 0 && wq_data.size() >= awq[0].len) begin
      tba_ddr_write w = awq.pop_front();
      bit err = 0;
      for (int i = 0; i < w.len; i++) begin
        longint unsigned index = (w.addr >> 4) + i;
        bit [127:0] data = wq_data.pop_front();
        bit [15:0] strb = wq_strb.pop_front();
        bit last = wq_last.pop_front();
        bit [127:0] word = mem.exists(index) ? mem[index] : '0;
        if (last != (i == w.len - 1)) error("WLAST misplaced");
        if (strb != 16'h000F) error($sformatf("status write WSTRB %h", strb));
        if (wr_err.exists(index)) err = 1;
        for (int b = 0; b < 16; b++) if (strb[b]) word[b*8+:8] = data[b*8+:8];
        if (!err) mem[index] = word;
      end
      bq_id.push_back(w.id);
      bq_resp.push_back(err ? 2'b10 : 2'b00);
      bq_ready.push_back(ctl.cycle + $urandom_range(b_lat_max, b_lat_min));
    end
  endfunction

  // DRIVE: outputs for the next cycle
  function void drive();
    if (ctl.rst_n !== 1'b1) begin
      drive_idle();
      return;
    end
    vif.arready <= ($urandom_range(99) < ready_pct);
    vif.awready <= ($urandom_range(99) < ready_pct);
    vif.wready <= ($urandom_range(99) < ready_pct);

    // R: hold a beat that was not taken, else pick the next one
    if (!(r_shown && !r_took)) begin
      if (r_cur == null) pick_burst();
      if (r_cur != null && $urandom_range(99) >= gap_pct) begin
        longint unsigned index = (r_cur.addr >> 4) + r_cur.beat;
        r_shown = 1;
        vif.rvalid <= 1'b1;
        vif.rid <= r_cur.id[1:0];
        vif.rlast <= (r_cur.beat == r_cur.len - 1);
        vif.rresp <= rd_err.exists(index) ? 2'b10 : 2'b00;
        if (mem.exists(index)) vif.rdata <= mem[index];
        else begin
          vif.rdata <= fill(index);
          n_unwritten++;
          error($sformatf("read of unwritten address %h", index << 4));
        end
      end else begin
        r_shown = 0;
        vif.rvalid <= 1'b0;
        vif.rlast <= 1'b0;
      end
    end

    // B
    if (!(b_busy && !b_took)) begin
      if (bq_id.size() > 0 && bq_ready[0] <= ctl.cycle && $urandom_range(99) < ready_pct) begin
        b_busy = 1;
        vif.bvalid <= 1'b1;
        vif.bid <= bq_id[0][1:0];
        vif.bresp <= bq_resp[0];
      end else begin
        b_busy = 0;
        vif.bvalid <= 1'b0;
      end
    end
  endfunction

  // Read bursts inside [lo, hi) accepted by cycle at and not finished in it
  function int reads_open_at(longint at, longint unsigned lo, longint unsigned hi);
    int n = 0;
    foreach (bursts[i])
      if (bursts[i].addr >= lo && bursts[i].addr < hi && bursts[i].accepted <= at &&
          (bursts[i].done < 0 || bursts[i].done > at))
        n++;
    return n;
  endfunction

  function void pick_burst();
    int ids[$];
    for (int i = 0; i < 4; i++)
      if (rq[i].size() > 0 && rq[i][0].ready <= ctl.cycle) ids.push_back(i);
    if (ids.size() == 0) return;
    r_cur = rq[ids[$urandom_range(ids.size() - 1)]][0];
  endfunction
endclass
