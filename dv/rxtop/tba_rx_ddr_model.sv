class tba_rx_wburst;
  longint unsigned addr;
  int              len;
  int              ring = -1;  // -1 for a burst outside every ring
  int              slot = -1;
  int              ant = -1;   // -1 for the header
  int              offset;     // bytes into the antenna block or the header
  bit              header;
  longint          aw_shown;   // first cycle AWVALID showed it
  longint          aw_at;
  longint          w_shown;    // first cycle WVALID showed its first beat
  longint          w_at;       // handshake of its last beat
  longint          b_ready;    // cycle from which its response may go
  longint          b_at = -1;
  bit [1:0]        resp;
  int              number;     // data or header burst count at its acceptance
endclass

// Writes of one slot, closed by the response of its header
class tba_rx_slot_trace;
  int           ring;
  int           slot;
  tba_rx_wburst data[$];
  tba_rx_wburst header;
  bit [31:0]    hdr[16];
  int           bytes[4];       // contiguous data bytes from the start of each block
  bit           bad_order[4];   // a block not written from its start in order
  bit           bus_err[4];
  int           n_data_b;
  longint       last_data_b = -1;
  longint       closed_at = -1;
  bit           dumped;
endclass

class tba_rx_ddr_model;
  virtual tba_axi_if vif;
  virtual tba_ctl_if ctl;

  localparam byte unsigned FILL = 8'hCD;  // read value of a byte never written
  byte unsigned mem[longint unsigned];

  // LATENCY AND BACK-PRESSURE
  int     lat_min = 4;
  int     lat_max = 983;
  int     aw_ready_pct = 70;
  int     w_ready_pct = 70;
  int     b_valid_pct = 80;
  longint stall_from = -1;   // AWREADY and WREADY low in [stall_from, stall_to)
  longint stall_to = -1;
  int     block_stop;         // AWREADY and WREADY low this long after the first burst of each antenna block
  tba_rx_wburst block_stops[$];

  // ERROR INJECTION (by count of data or header bursts accepted, from 0)
  int err_data[$];
  int err_hdr[$];

  // RING GEOMETRY AND INDICES AS SEEN AT THE PORT
  bit              ring_on[4];
  longint unsigned base[4];
  int              slots[4];
  int              slot_stride[4];
  int              block_stride[4];
  int              prod[4];        // advanced by every OKAY header response
  int              cons[4];        // as software last wrote it
  longint          prod_at[4][$];  // cycle from which each new producer index stands
  int              prod_val[4][$];

  // STATISTICS
  int n_aw;
  int n_data;
  int n_hdr;
  int n_beats;
  int n_err_resp;
  int max_open;
  int n_errors;
  int n_outside;
  longint first_aw = -1;
  longint last_b = -1;

  // STATE
  tba_rx_wburst     awq[$];     // accepted addresses waiting for their beats
  bit [127:0]       wq_data[$];
  bit [15:0]        wq_strb[$];
  bit               wq_last[$];
  longint           wq_shown[$];
  longint           wq_at[$];
  tba_rx_wburst     bq[$];      // complete bursts waiting for their response, in order
  tba_rx_slot_trace open[longint];
  tba_rx_slot_trace closed[$];     // taken by the scoreboard
  int               closed_limit = -1;  // slots closed after the final dump are not checked
  tba_rx_slot_trace abandoned[$];  // slots cut by a flush or a reset
  tba_rx_wburst     all_bursts[$];
  int               writes_open;
  bit               in_reset;
  int               reset_cycles;
  bit               aw_pending;
  bit [63:0]        aw_hold;
  longint           aw_shown_at;
  bit               w_pending;
  bit [144:0]       w_hold;
  longint           w_shown_at;
  bit               b_shown;
  bit               b_took;

  function new(virtual tba_axi_if vif, virtual tba_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
  endfunction

  function void error(string msg);
    n_errors++;
    $error("[ddr] cycle %0d: %s", ctl.cycle, msg);
  endfunction

  // BACKDOOR
  function bit [31:0] read32(longint unsigned addr);
    bit [31:0] v;
    for (int b = 0; b < 4; b++) v[b*8+:8] = mem.exists(addr + b) ? mem[addr+b] : FILL;
    return v;
  endfunction

  // Beat of 16 bytes with the byte at addr in the top bits, for a dump in address order
  function bit [127:0] read_beat_msb_first(longint unsigned addr);
    bit [127:0] v;
    for (int b = 0; b < 16; b++) v[(15-b)*8+:8] = mem.exists(addr + b) ? mem[addr+b] : FILL;
    return v;
  endfunction

  // RINGS
  function void set_ring(int r, longint unsigned b, int n, int ss, int bs);
    base[r] = b;
    slots[r] = n;
    slot_stride[r] = ss;
    block_stride[r] = bs;
  endfunction

  function void set_prod(int r, int v);
    prod[r] = v;
    prod_at[r].push_back(ctl.cycle);
    prod_val[r].push_back(v);
  endfunction

  // CONS at or above SLOTS gives software no slot, and the ring may overwrite any
  function bit owned_by_software(int r, int s);
    int n = (prod[r] - cons[r] + slots[r]) % slots[r];
    int k = (s - cons[r] + slots[r]) % slots[r];
    if (cons[r] >= slots[r]) return 0;
    return k < n;
  endfunction

  function void drop_all();
    foreach (open[key]) abandoned.push_back(open[key]);
    open.delete();
    awq.delete();
    wq_data.delete();
    wq_strb.delete();
    wq_last.delete();
    wq_shown.delete();
    wq_at.delete();
    bq.delete();
    writes_open = 0;
    aw_pending = 0;
    w_pending = 0;
    b_shown = 0;
    b_took = 0;
    for (int r = 0; r < 4; r++) begin
      ring_on[r] = 0;
      cons[r] = 0;
      set_prod(r, 0);
    end
  endfunction

  // Slots left without a header once a flush has drained
  function void abandon_open();
    foreach (open[key]) abandoned.push_back(open[key]);
    open.delete();
  endfunction

  function void drive_idle();
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.bresp <= 2'b00;
    vif.bid <= '0;
    vif.arready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.rdata <= '0;
    vif.rresp <= 2'b00;
    vif.rlast <= 1'b0;
    vif.rid <= '0;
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
      return;
    end
    in_reset = 0;
    reset_cycles = 0;

    if ($isunknown({vif.awvalid, vif.wvalid, vif.bready})) error("unknown AWVALID, WVALID or BREADY");

    // AW
    if (vif.awvalid === 1'b1) begin
      bit [63:0] now = {vif.awaddr, vif.awlen, vif.awid, vif.awsize, vif.awburst, vif.awcache, vif.awprot};
      if ($isunknown(now)) error("unknown bits on AW");
      if (aw_pending && now != aw_hold) error("AW changed while waiting for AWREADY");
      if (!aw_pending) aw_shown_at = ctl.cycle;
      aw_pending = !vif.awready;
      aw_hold = now;
      if (vif.awready) accept_aw();
    end else begin
      if (aw_pending) error("AWVALID dropped without a handshake");
      aw_pending = 0;
    end

    // W
    if (vif.wvalid === 1'b1) begin
      bit [144:0] now = {vif.wdata, vif.wstrb, vif.wlast};
      if ($isunknown(now)) error("unknown bits on W");
      if (w_pending && now != w_hold) error("W changed while waiting for WREADY");
      if (!w_pending) w_shown_at = ctl.cycle;
      w_pending = !vif.wready;
      w_hold = now;
      if (vif.wready) begin
        wq_data.push_back(vif.wdata);
        wq_strb.push_back(vif.wstrb);
        wq_last.push_back(vif.wlast);
        wq_shown.push_back(w_shown_at);
        wq_at.push_back(ctl.cycle);
        n_beats++;
      end
    end else begin
      if (w_pending) error("WVALID dropped without a handshake");
      w_pending = 0;
    end
    complete_bursts();

    // B
    b_took = b_shown && vif.bready === 1'b1;
    if (b_took) respond();
  endfunction

  function void accept_aw();
    tba_rx_wburst w = new();
    longint unsigned a = vif.awaddr;
    w.addr = a;
    w.len = int'(vif.awlen) + 1;
    w.aw_shown = aw_shown_at;
    w.aw_at = ctl.cycle;
    n_aw++;
    if (first_aw < 0) first_aw = ctl.cycle;
    writes_open++;
    if (writes_open > max_open) max_open = writes_open;
    if (writes_open > 8) error($sformatf("%0d writes in flight", writes_open));
    if (vif.awsize != 3'd4) error($sformatf("AWSIZE %0d, expected 16 bytes", vif.awsize));
    if (vif.awburst != 2'b01) error("AWBURST not INCR");
    if (vif.awid != 2'd0) error($sformatf("write with ID %0d", vif.awid));
    if (vif.awcache != 4'b0011 || vif.awprot != 3'd0)
      error($sformatf("AWCACHE %b AWPROT %b", vif.awcache, vif.awprot));
    if (w.len > 64) error($sformatf("write burst of %0d beats", w.len));
    if (a[3:0] != 0) error($sformatf("write address %h not 16-byte aligned", a));
    if ((a & 4095) + 16 * w.len > 4096) error($sformatf("write burst %h + %0d beats crosses 4 KiB", a, w.len));
    classify(w);
    if (block_stop > 0 && w.ring >= 0 && !w.header && w.offset == 0) begin
      stall_from = ctl.cycle + 2;
      stall_to = stall_from + block_stop;
      block_stops.push_back(w);
    end
    if (w.header) begin
      w.number = n_hdr++;
      foreach (err_hdr[i]) if (err_hdr[i] == w.number) w.resp = 2'b10;
    end else begin
      w.number = n_data++;
      foreach (err_data[i]) if (err_data[i] == w.number) w.resp = 2'b10;
    end
    awq.push_back(w);
    all_bursts.push_back(w);
  endfunction

  // X1: every burst lies in the header or one antenna block of a slot of a
  // started ring, never in a slot that software owns, and a header only at PROD
  function void classify(tba_rx_wburst w);
    for (int r = 0; r < 4; r++) begin
      longint unsigned off;
      int s;
      int in_slot;
      if (!ring_on[r] || w.addr < base[r]) continue;
      off = w.addr - base[r];
      if (off >= longint'(slots[r]) * slot_stride[r]) continue;
      s = int'(off / slot_stride[r]);
      in_slot = int'(off % slot_stride[r]);
      w.ring = r;
      w.slot = s;
      if (in_slot < 64) begin
        w.header = 1;
        w.offset = in_slot;
        if (in_slot != 0 || w.len != 4)
          error($sformatf("ring %0d slot %0d: header write at byte %0d of %0d beats", r, s, in_slot, w.len));
        if (s != prod[r]) error($sformatf("ring %0d: header write to slot %0d, PROD is %0d", r, s, prod[r]));
      end else begin
        w.ant = (in_slot - 64) / block_stride[r];
        w.offset = (in_slot - 64) % block_stride[r];
        if (w.ant > 3 || w.offset + 16 * w.len > block_stride[r]) begin
          n_outside++;
          error($sformatf("ring %0d slot %0d: burst %h of %0d beats leaves the antenna blocks (block stride %0d)",
                          r, s, w.addr, w.len, block_stride[r]));
        end
      end
      if (owned_by_software(r, s))
        error($sformatf("ring %0d: write %h to slot %0d, which software owns (CONS %0d PROD %0d)", r, w.addr, s,
                        cons[r], prod[r]));
      return;
    end
    n_outside++;
    error($sformatf("write %h of %0d beats outside every slot of a started ring", w.addr, w.len));
  endfunction

  function void complete_bursts();
    while (awq.size() > 0 && wq_data.size() >= awq[0].len) begin
      tba_rx_wburst w = awq.pop_front();
      longint key = longint'(w.ring) * 4096 + w.slot;
      tba_rx_slot_trace t;
      for (int i = 0; i < w.len; i++) begin
        bit [127:0] data = wq_data.pop_front();
        bit [15:0] strb = wq_strb.pop_front();
        bit last = wq_last.pop_front();
        longint shown = wq_shown.pop_front();
        longint at = wq_at.pop_front();
        if (i == 0) w.w_shown = shown;
        w.w_at = at;
        if (last != (i == w.len - 1)) error($sformatf("WLAST %0d on beat %0d of %0d at %h", last, i, w.len, w.addr));
        if (strb != 16'hFFFF) error($sformatf("WSTRB %h at %h", strb, w.addr));
        if (w.resp == 2'b00)
          for (int b = 0; b < 16; b++) mem[w.addr+16*i+b] = data[b*8+:8];
        if (w.header && w.ring >= 0 && w.offset == 0 && i < 4)
          for (int k = 0; k < 4; k++) begin
            if (!open.exists(key)) begin
              t = new();
              t.ring = w.ring;
              t.slot = w.slot;
              open[key] = t;
            end
            open[key].hdr[4*i+k] = data[32*k+:32];
          end
      end
      w.b_ready = ctl.cycle + $urandom_range(lat_max, lat_min);
      if (bq.size() > 0 && bq[$].b_ready > w.b_ready) w.b_ready = bq[$].b_ready;
      bq.push_back(w);
      if (w.ring < 0) continue;
      if (!open.exists(key)) begin
        t = new();
        t.ring = w.ring;
        t.slot = w.slot;
        open[key] = t;
      end
      t = open[key];
      if (w.header) begin
        // the header goes only once every data burst of its slot has its response
        if (t.header != null) error($sformatf("ring %0d slot %0d: second header write", w.ring, w.slot));
        t.header = w;
        if (t.n_data_b != t.data.size() || (t.last_data_b >= 0 &&
            (w.aw_shown <= t.last_data_b || w.w_shown <= t.last_data_b)))
          error($sformatf("ring %0d slot %0d: header shown (AW %0d W %0d) before the data responses (%0d of %0d, last %0d)",
                          w.ring, w.slot, w.aw_shown, w.w_shown, t.n_data_b, t.data.size(), t.last_data_b));
      end else begin
        if (t.header != null)
          error($sformatf("ring %0d slot %0d: data burst %h after the header", w.ring, w.slot, w.addr));
        t.data.push_back(w);
        if (w.ant <= 3) begin
          if (w.offset != t.bytes[w.ant]) t.bad_order[w.ant] = 1;
          else t.bytes[w.ant] += 16 * w.len;
        end
      end
    end
  endfunction

  function void respond();
    tba_rx_wburst w = bq.pop_front();
    longint key = longint'(w.ring) * 4096 + w.slot;
    b_shown = 0;
    writes_open--;
    w.b_at = ctl.cycle;
    last_b = ctl.cycle;
    if (w.resp != 2'b00) n_err_resp++;
    if (w.ring < 0 || !open.exists(key)) return;
    if (w.header) begin
      tba_rx_slot_trace t = open[key];
      t.closed_at = ctl.cycle;
      open.delete(key);
      closed.push_back(t);
      if (w.resp == 2'b00) set_prod(w.ring, (prod[w.ring] + 1) % slots[w.ring]);
    end else begin
      tba_rx_slot_trace t = open[key];
      t.n_data_b++;
      t.last_data_b = ctl.cycle;
      if (w.resp != 2'b00 && w.ant <= 3) t.bus_err[w.ant] = 1;
    end
  endfunction

  // DRIVE: outputs for the next cycle
  function void drive();
    bit stalled;
    if (ctl.rst_n !== 1'b1) begin
      drive_idle();
      return;
    end
    stalled = stall_from >= 0 && ctl.cycle + 1 >= stall_from && ctl.cycle + 1 < stall_to;
    vif.awready <= !stalled && ($urandom_range(99) < aw_ready_pct);
    vif.wready <= !stalled && ($urandom_range(99) < w_ready_pct);
    if (!(b_shown && !b_took)) begin
      if (bq.size() > 0 && bq[0].b_ready <= ctl.cycle && $urandom_range(99) < b_valid_pct) begin
        b_shown = 1;
        vif.bvalid <= 1'b1;
        vif.bresp <= bq[0].resp;
        vif.bid <= '0;
      end else begin
        b_shown = 0;
        vif.bvalid <= 1'b0;
      end
    end
  endfunction

  // Writes still open at the end of a run, which may end in the middle of a slot
  function void report_open();
    $display("[ddr] at the end: %0d bursts waiting for W beats, %0d W beats ahead of their address, %0d responses due",
             awq.size(), wq_data.size(), bq.size());
  endfunction
endclass
