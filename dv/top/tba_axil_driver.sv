class tba_axil_driver;
  virtual tba_axil_if vif;
  virtual tba_ctl_if  ctl;
  bit                 busy;
  int                 stall_pct = 30;  // chance of an idle cycle before a step
  int                 n_errors;
  bit                 check_effect = 1;
  int                 timeout = 2000;
  longint             last_ar;  // AR handshake cycle of the last read

  function new(virtual tba_axil_if vif, virtual tba_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.awaddr <= '0;
    vif.awprot <= '0;
    vif.wvalid <= 1'b0;
    vif.wdata <= '0;
    vif.wstrb <= '0;
    vif.bready <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr <= '0;
    vif.arprot <= '0;
    vif.rready <= 1'b0;
  endfunction

  task lock();
    while (busy) @(negedge vif.clk);
    busy = 1;
  endtask

  task stall();
    while ($urandom_range(99) < stall_pct) @(negedge vif.clk);
  endtask

  // Write with AW and W in random order. effect is the cycle BVALID rose,
  // which is also the cycle the write took effect.
  task write(input bit [11:0] addr, input bit [31:0] data, output bit [1:0] resp,
             output longint effect);
    int     order;
    longint start;
    bit     aw_done;
    bit     w_done;
    longint last_hs;
    lock();
    @(negedge vif.clk);
    order = (stall_pct == 0) ? 0 : $urandom_range(2);
    if (order != 2) begin
      vif.awvalid <= 1'b1;
      vif.awaddr <= addr;
    end
    if (order != 1) begin
      vif.wvalid <= 1'b1;
      vif.wdata <= data;
      vif.wstrb <= 4'hF;
    end
    vif.bready <= ($urandom_range(99) >= stall_pct);
    aw_done = 0;
    w_done = 0;
    effect = -1;
    start = ctl.cycle;
    forever begin
      @(posedge vif.clk);
      if (ctl.cycle - start > timeout)
        $fatal(1, "[axil] write of %h to %h not answered in %0d cycles (aw %0d w %0d)", data, addr,
               timeout, aw_done, w_done);
      if (vif.awvalid && vif.awready) begin
        aw_done = 1;
        last_hs = ctl.cycle;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1;
        last_hs = ctl.cycle;
      end
      if (vif.bvalid && effect < 0) begin
        effect = ctl.cycle;
        if (check_effect && !(aw_done && w_done && effect == last_hs + 1)) begin
          n_errors++;
          $error("[axil] cycle %0d: BVALID for %h not in the cycle after the last handshake (%0d)",
                 effect, addr, last_hs);
        end
      end
      if (vif.bvalid && vif.bready) begin
        resp = vif.bresp;
        break;
      end
      @(negedge vif.clk);
      if (aw_done) vif.awvalid <= 1'b0;
      if (w_done) vif.wvalid <= 1'b0;
      if (!aw_done && !vif.awvalid && (order != 1 || w_done || $urandom_range(3) == 0)) begin
        vif.awvalid <= 1'b1;
        vif.awaddr <= addr;
      end
      if (!w_done && !vif.wvalid && (order != 2 || aw_done || $urandom_range(3) == 0)) begin
        vif.wvalid <= 1'b1;
        vif.wdata <= data;
        vif.wstrb <= 4'hF;
      end
      vif.bready <= ($urandom_range(99) >= stall_pct);
    end
    @(negedge vif.clk);
    idle();
    busy = 0;
  endtask

  task read(input bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    longint start;
    longint ar_at = -100;
    longint rvalid_at = -1;
    lock();
    @(negedge vif.clk);
    stall();
    vif.arvalid <= 1'b1;
    vif.araddr <= addr;
    vif.rready <= ($urandom_range(99) >= stall_pct);
    start = ctl.cycle;
    forever begin
      @(posedge vif.clk);
      if (ctl.cycle - start > timeout) $fatal(1, "[axil] read of %h not answered in %0d cycles", addr, timeout);
      if (vif.rvalid && rvalid_at < 0) begin
        rvalid_at = ctl.cycle;
        if (rvalid_at != ar_at + 3) begin
          n_errors++;
          $error("[axil] RVALID for %h in cycle %0d, AR handshake in %0d", addr, rvalid_at, ar_at);
        end
      end
      if (vif.rvalid && vif.rready) begin
        data = vif.rdata;
        resp = vif.rresp;
        break;
      end
      if (vif.arvalid && vif.arready) begin
        ar_at = ctl.cycle;
        last_ar = ar_at;
        @(negedge vif.clk);
        vif.arvalid <= 1'b0;
      end else @(negedge vif.clk);
      vif.rready <= ($urandom_range(99) >= stall_pct);
    end
    @(negedge vif.clk);
    idle();
    busy = 0;
  endtask

  // Shorthands that flag a bad response
  task wr(input bit [11:0] addr, input bit [31:0] data);
    bit [1:0] resp;
    longint effect;
    write(addr, data, resp, effect);
    if (resp != 2'b00) begin
      n_errors++;
      $error("[axil] write %h = %h answered %0d", addr, data, resp);
    end
  endtask

  task rd(input bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    read(addr, data, resp);
    if (resp != 2'b00) begin
      n_errors++;
      $error("[axil] read %h answered %0d", addr, resp);
    end
  endtask
endclass
