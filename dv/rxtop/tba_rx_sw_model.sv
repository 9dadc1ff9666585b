class tba_rx_dump;
  int               ring;
  int               index;
  longint           cycle;   // case cycle in which PROD advanced
  bit [31:0]        hdr[16];
  bit [127:0]       beats[4][$];
  tba_rx_slot_trace trace;
endclass

class tba_rx_sw_model;
  localparam int RING_REGS = 'h100;

  tba_axil_driver    bus;
  tba_rx_ddr_model   ddr;
  tba_rx_model       model;
  virtual tba_ctl_if ctl;
  longint            t0;
  int                n_errors;

  // RING VIEW
  bit              started[4];
  bit              in_error[4];
  longint unsigned base[4];
  int              slots[4] = '{2, 2, 2, 2};
  int              slot_stride[4];
  int              block_stride[4];
  int              cons[4];
  longint          cons_at[4][$];  // CONS writes, case cycles
  int              cons_val[4][$];
  longint          run_at[4][$];   // starts and stops by software or a reset, case cycles
  bit              run_val[4][$];
  longint          clear_at[4][$]; // CLEAR writes taken, case cycles
  longint          err_seen_at[4][$];
  int              err_slot[4][$];

  // CONSUMER
  int     poll_cycles = 1500;
  int     cons_period[4];         // cycles per slot consumed, 0 for as fast as polled
  bit     hold[4];                // consumer paused
  longint next_ok[4];
  bit     auto_restart = 1;       // restart a ring found in ERROR
  int     restart_delay = 5000;
  bit     stop_polling;
  bit     use_irq;
  int     n_irq_wakes;
  int     sf_done_seen[2];
  localparam bit [31:0] IRQ_SF_DONE = (32'd1 << tba_rx_pkg::RX_IRQ_SF_DONE0) | (32'd1 << tba_rx_pkg::RX_IRQ_SF_DONE1);
  tba_rx_dump dumps[$];
  int     n_polls;

  function new(tba_axil_driver bus, tba_rx_ddr_model ddr, tba_rx_model model, virtual tba_ctl_if ctl);
    this.bus = bus;
    this.ddr = ddr;
    this.model = model;
    this.ctl = ctl;
  endfunction

  function void error(string msg);
    n_errors++;
    $error("[sw] cycle %0d: %s", ctl.cycle - t0, msg);
  endfunction

  function longint now();
    return ctl.cycle - t0;
  endfunction

  function bit stopped_state(int r);
    return !started[r] || in_error[r];
  endfunction

  // REGISTER ACCESS
  // Every write goes through here, so the model and the DDR model see it with
  // the cycle in which it took effect.
  task write(bit [11:0] addr, bit [31:0] data);
    bit [1:0] resp;
    longint   effect;
    bus.write(addr, data, resp, effect);
    if (resp != 2'b00) error($sformatf("write %h = %h answered %0d", addr, data, resp));
    effect -= t0;
    model.log_write(effect, addr, data);
    if (addr >= RING_REGS && addr < RING_REGS + 4 * 'h40) note_ring_write(effect, (addr - RING_REGS) >> 6, addr & 'h3F, data);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    bus.rd(addr, data);
  endtask

  function void note_ring_write(longint at, int r, bit [11:0] offset, bit [31:0] data);
    case (offset)
      tba_rx_pkg::RXR_BASE_LO: if (stopped_state(r)) base[r][31:0] = {data[31:6], 6'd0};
      tba_rx_pkg::RXR_BASE_HI: if (stopped_state(r)) base[r][39:32] = data[7:0];
      tba_rx_pkg::RXR_SLOTS:
      if (stopped_state(r)) slots[r] = (data < 2) ? 2 : (data > 1024) ? 1024 : int'(data[10:0]);  // whole word clamped
      tba_rx_pkg::RXR_SLOT_STRIDE: if (stopped_state(r)) slot_stride[r] = {data[19:6], 6'd0};
      tba_rx_pkg::RXR_BLOCK_STRIDE: if (stopped_state(r)) block_stride[r] = {data[19:6], 6'd0};
      tba_rx_pkg::RXR_CONS: begin
        cons[r] = data[9:0];
        ddr.cons[r] = cons[r];
        cons_at[r].push_back(at);
        cons_val[r].push_back(cons[r]);
      end
      tba_rx_pkg::RXR_CTRL: begin
        if (data[1] && stopped_state(r)) begin
          clear_at[r].push_back(at);
          cons[r] = 0;
          ddr.cons[r] = 0;
          ddr.set_prod(r, 0);
          cons_at[r].push_back(at);
          cons_val[r].push_back(0);
        end
        if (data[0] && stopped_state(r)) begin
          started[r] = 1;
          in_error[r] = 0;
          ddr.set_ring(r, base[r], slots[r], slot_stride[r], block_stride[r]);
          ddr.ring_on[r] = 1;
          run_at[r].push_back(at);
          run_val[r].push_back(1);
        end else if (!data[0] && started[r] && !in_error[r]) begin
          started[r] = 0;
          run_at[r].push_back(at);
          run_val[r].push_back(0);
        end
      end
      default: ;
    endcase
  endfunction

  // Software and port state cleared by a reset in case cycle at
  function void on_reset(longint at);
    dump_unread();
    for (int r = 0; r < 4; r++) begin
      if (started[r]) begin
        run_at[r].push_back(at);
        run_val[r].push_back(0);
      end
      started[r] = 0;
      in_error[r] = 0;
      cons[r] = 0;
      base[r] = 0;
      slots[r] = 2;
      slot_stride[r] = 0;
      block_stride[r] = 0;
      cons_at[r].push_back(at);
      cons_val[r].push_back(0);
    end
  endfunction

  // CONSUMER
  // Polls every poll_cycles, or with use_irq set waits for the subframe
  // interrupts (up to four poll periods) and clears them first.
  task run();
    forever begin
      bit woken = 0;
      if (use_irq) begin
        for (int i = 0; i < 4 * poll_cycles && !woken; i++) begin
          @(negedge ctl.clk);
          woken = ctl.irq === 1'b1;
        end
      end else repeat (poll_cycles) @(negedge ctl.clk);
      if (stop_polling || ctl.rst_n !== 1'b1) continue;
      if (woken) begin
        bit [31:0] st;
        read(tba_rx_pkg::RX_REG_IRQ_STATUS, st);
        for (int c = 0; c < 2; c++) if (st[tba_rx_pkg::RX_IRQ_SF_DONE0+c]) sf_done_seen[c]++;
        write(tba_rx_pkg::RX_REG_IRQ_STATUS, st & IRQ_SF_DONE);
        n_irq_wakes++;
      end
      poll(0);
    end
  endtask

  task poll(bit drain);
    n_polls++;
    for (int r = 0; r < 4; r++) begin
      bit [31:0] prod;
      bit [31:0] st;
      int        cons_was;
      if (!started[r] && !in_error[r]) continue;
      read(RING_REGS + 12'(64 * r) + tba_rx_pkg::RXR_PROD, prod);
      read(RING_REGS + 12'(64 * r) + tba_rx_pkg::RXR_STATUS, st);
      if (st[1:0] == tba_rx_pkg::RXR_ERROR && !in_error[r]) found_error(r);
      cons_was = cons[r];
      while (cons[r] != int'(prod[9:0]) && (drain || (!hold[r] && now() >= next_ok[r]))) begin
        dump_slot(r, cons[r]);
        cons[r] = (cons[r] + 1) % slots[r];
        if (next_ok[r] < now()) next_ok[r] = now();
        next_ok[r] += cons_period[r];
      end
      if (cons[r] != cons_was) write(RING_REGS + 12'(64 * r) + tba_rx_pkg::RXR_CONS, cons[r]);
    end
  endtask

  task found_error(int r);
    bit [31:0] v;
    in_error[r] = 1;
    read(RING_REGS + 12'(64 * r) + tba_rx_pkg::RXR_ERR_SLOT, v);
    err_seen_at[r].push_back(now());
    err_slot[r].push_back(v[9:0]);
    $display("[sw] cycle %0d: ring %0d in ERROR, RXR_ERR_SLOT %0d", now(), r, v[9:0]);
    if (auto_restart) begin
      automatic int rr = r;
      fork
        begin
          repeat (restart_delay) @(negedge ctl.clk);
          if (in_error[rr]) write(RING_REGS + 12'(64 * rr) + tba_rx_pkg::RXR_CTRL, 32'd1);
        end
      join_none
    end
  endtask

  // The published slot r, i is the oldest header answered OKAY at the port
  // for that slot and not yet read
  function tba_rx_slot_trace find_trace(int r, int i);
    foreach (ddr.closed[k]) begin
      tba_rx_slot_trace t = ddr.closed[k];
      if (t.ring == r && t.slot == i && !t.dumped && t.header.resp == 2'b00) return t;
    end
    return null;
  endfunction

  function void dump_slot(int r, int i);
    tba_rx_dump d = new();
    longint unsigned at = base[r] + longint'(i) * slot_stride[r];
    int padded;
    d.ring = r;
    d.index = i;
    d.trace = find_trace(r, i);
    if (d.trace == null) begin
      error($sformatf("ring %0d: PROD passed slot %0d, but no header of it was answered OKAY at the port", r, i));
      d.cycle = now();
    end else begin
      d.trace.dumped = 1;
      d.cycle = d.trace.closed_at + 1 - t0;
    end
    for (int w = 0; w < 16; w++) begin
      d.hdr[w] = ddr.read32(at + 4 * w);
      if (d.trace != null && d.hdr[w] != d.trace.hdr[w])
        error($sformatf("ring %0d slot %0d: header word %0d reads %h from memory, %h was written", r, i, w,
                        d.hdr[w], d.trace.hdr[w]));
    end
    padded = (int'(d.hdr[4][15:0]) + 15) / 16 * 16;
    if (block_stride[r] > 0 && padded > block_stride[r]) padded = block_stride[r];
    for (int a = 0; a < 4; a++)
      for (int b = 0; b < padded; b += 16)
        d.beats[a].push_back(ddr.read_beat_msb_first(at + 64 + longint'(a) * block_stride[r] + b));
    dumps.push_back(d);
  endfunction

  // Published slots that software has not read, taken straight from the port
  // record (before a reset clears PROD, and at the end of the run)
  function void dump_unread();
    foreach (ddr.closed[k]) begin
      tba_rx_slot_trace t = ddr.closed[k];
      if (!t.dumped && t.header.resp == 2'b00) dump_slot(t.ring, t.slot);
    end
  endfunction

  // SLOT FILE
  function int write_slots(string path, string extra[$]);
    int fd;
    tba_rx_dump sorted[$] = dumps;
    sorted.sort(d) with (d.cycle);
    fd = $fopen(path, "w");
    if (fd == 0) begin
      error({"cannot write ", path});
      return 0;
    end
    foreach (sorted[k]) begin
      tba_rx_dump d = sorted[k];
      $fwrite(fd, "%0d %0d %0d", d.ring, d.index, d.cycle);
      for (int w = 0; w < 16; w++) $fwrite(fd, " %08h", d.hdr[w]);
      for (int a = 0; a < 4; a++) begin
        $fwrite(fd, " ");
        for (int b = 0; b < d.beats[a].size(); b++) $fwrite(fd, "%032h", d.beats[a][b]);
      end
      $fwrite(fd, "\n");
    end
    foreach (extra[i]) $fwrite(fd, "%s\n", extra[i]);
    $fclose(fd);
    return sorted.size();
  endfunction
endclass
