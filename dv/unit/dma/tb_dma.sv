`timescale 1ns / 1ps

module tb_dma;
  import tba_pkg::*;

  localparam longint OT0 = 64'hFFFF_0000;  // out_time wraps early in every run
  localparam longint RING_BASE0 = 64'h10_0000_0000;
  localparam longint GRID_BASE = 64'h20_0000_0000;
  localparam longint BUF_STRIDE = 8192;
  localparam int PERIOD = 35072;
  localparam int IFFT_CYC = 2048;
  localparam int RB_COUNTS[6] = '{100, 75, 50, 25, 15, 6};

  // CLOCK, TIME, RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cyc = 0;
  cyc_t   out_time;

  always #1 clk = !clk;
  always @(posedge clk) cyc <= cyc + 1;
  assign out_time = 32'(cyc + OT0);

  // DUT SIGNALS
  logic                             arvalid;
  logic                             arready;
  logic [AXI_ADDR_W-1:0]            araddr;
  logic [7:0]                       arlen;
  logic [2:0]                       arsize;
  logic [1:0]                       arburst;
  logic [AXI_ID_W-1:0]              arid;
  logic [3:0]                       arcache;
  logic [2:0]                       arprot;
  logic                             rvalid;
  logic                             rready;
  logic [AXI_DATA_W-1:0]            rdata;
  logic [1:0]                       rresp;
  logic                             rlast;
  logic [AXI_ID_W-1:0]              rid;
  logic                             awvalid;
  logic                             awready;
  logic [AXI_ADDR_W-1:0]            awaddr;
  logic [7:0]                       awlen;
  logic [2:0]                       awsize;
  logic [1:0]                       awburst;
  logic [AXI_ID_W-1:0]              awid;
  logic [3:0]                       awcache;
  logic [2:0]                       awprot;
  logic                             wvalid;
  logic                             wready;
  logic [AXI_DATA_W-1:0]            wdata;
  logic [AXI_STRB_W-1:0]            wstrb;
  logic                             wlast;
  logic                             bvalid;
  logic                             bready;
  logic [1:0]                       bresp;
  logic [AXI_ID_W-1:0]              bid;
  ring_cfg_t [N_CAR-1:0]            ring_cfg;
  logic [N_CAR-1:0]                 ring_en = '0;
  logic [N_CAR-1:0]                 ring_abort = '0;
  logic [N_CAR-1:0][RING_IDX_W-1:0] ring_tail = '0;
  logic [N_CAR-1:0]                 ring_tail_wr = '0;
  logic [N_CAR-1:0][RING_IDX_W-1:0] ring_head;
  logic [N_CAR-1:0][1:0]            ring_state;
  logic [N_CAR-1:0]                 ring_stop;
  logic [DESC_LEAD_W-1:0]           desc_lead = DESC_LEAD_W'(DESC_LEAD_DEFAULT);
  logic                             flush = 1'b0;
  logic                             busy;
  logic                             work_busy;
  logic                             sym_valid = 1'b0;
  dma_sym_t                         sym = '0;
  logic                             sym_ready;
  logic                             res_valid;
  desc_res_t                        res;
  logic                             done_valid;
  job_id_t                          done_id;
  logic                             err_valid;
  job_id_t                          err_id;
  logic                             zero_valid = 1'b0;
  job_zero_t                        zero = '0;
  logic                             gvalid;
  grid_beat_t                       gbeat;
  logic                             gready = 1'b0;
  logic [N_STREAM-1:0]              slot_free = '0;
  evt_t                             evt;

  tba_dma dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_out_time       (out_time),
      .o_axi_arvalid    (arvalid),
      .i_axi_arready    (arready),
      .o_axi_araddr     (araddr),
      .o_axi_arlen      (arlen),
      .o_axi_arsize     (arsize),
      .o_axi_arburst    (arburst),
      .o_axi_arid       (arid),
      .o_axi_arcache    (arcache),
      .o_axi_arprot     (arprot),
      .i_axi_rvalid     (rvalid),
      .o_axi_rready     (rready),
      .i_axi_rdata      (rdata),
      .i_axi_rresp      (rresp),
      .i_axi_rlast      (rlast),
      .i_axi_rid        (rid),
      .o_axi_awvalid    (awvalid),
      .i_axi_awready    (awready),
      .o_axi_awaddr     (awaddr),
      .o_axi_awlen      (awlen),
      .o_axi_awsize     (awsize),
      .o_axi_awburst    (awburst),
      .o_axi_awid       (awid),
      .o_axi_awcache    (awcache),
      .o_axi_awprot     (awprot),
      .o_axi_wvalid     (wvalid),
      .i_axi_wready     (wready),
      .o_axi_wdata      (wdata),
      .o_axi_wstrb      (wstrb),
      .o_axi_wlast      (wlast),
      .i_axi_bvalid     (bvalid),
      .o_axi_bready     (bready),
      .i_axi_bresp      (bresp),
      .i_axi_bid        (bid),
      .i_ring_cfg       (ring_cfg),
      .i_ring_en        (ring_en),
      .i_ring_abort     (ring_abort),
      .i_ring_tail      (ring_tail),
      .i_ring_tail_wr   (ring_tail_wr),
      .o_ring_head      (ring_head),
      .o_ring_state     (ring_state),
      .o_ring_stop      (ring_stop),
      .i_desc_lead      (desc_lead),
      .i_flush          (flush),
      .o_busy           (busy),
      .i_sym_valid      (sym_valid),
      .i_sym            (sym),
      .o_sym_ready      (sym_ready),
      .o_desc_res_valid (res_valid),
      .o_desc_res       (res),
      .o_grid_done_valid(done_valid),
      .o_grid_done      (done_id),
      .o_grid_err_valid (err_valid),
      .o_grid_err       (err_id),
      .i_job_zero_valid (zero_valid),
      .i_job_zero       (zero),
      .o_grid_wvalid    (gvalid),
      .o_grid_wbeat     (gbeat),
      .i_grid_wready    (gready),
      .i_slot_free      (slot_free),
      .o_evt            (evt)
  );

  // o_busy covers only a flush drain, so quiet is read from the unit's own activity flag
  assign work_busy = dut.work_busy;

  tb_dma_axi ddr (
      .clk    (clk),
      .rst_n  (rst_n),
      .cyc    (cyc),
      .arvalid(arvalid),
      .arready(arready),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arid   (arid),
      .arcache(arcache),
      .arprot (arprot),
      .rvalid (rvalid),
      .rready (rready),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rid    (rid),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awid   (awid),
      .awcache(awcache),
      .awprot (awprot),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bresp  (bresp),
      .bid    (bid)
  );

  // TEST SETTINGS
  string  test;
  int     n_sym = 12;  // per carrier
  int     car_on[2] = '{1, 1};
  longint car_offset = 5000;
  int     early_max = 20000;  // descriptor posted up to this many cycles before its deadline
  int     early_fixed = 0;
  int     chaos_pct = 0;  // share of symbols that get an irregular descriptor
  int     rb_small = 0;  // limit RB counts for buffer reuse tests
  int     grid_stall_pct = 10;
  int     ring_size[2] = '{16, 16};
  int     full_rb = 0;
  int     sfn_start = 1023;
  int     n_errors = 0;
  longint watchdog = 3000000;

  function automatic void fail(string msg);
    n_errors++;
    $error("tb_dma @%0d: %s", cyc, msg);
  endfunction

  // SYMBOL AND DESCRIPTOR RECORDS
  typedef struct {
    int     car;
    int     seq;
    int     sfn;
    int     sf;
    int     sy;
    bit     cp_ext;
    int     n_rb;
    longint t;
    longint dl;
    bit     sent;
    bit     res_seen;
    bit     ok;
    int     first_rb;
    int     rb_cnt;
    int     desc;  // descriptor the job reads (ok results)
    bit     done[4];
    bit     err[4];
    bit     zeroed[4];
    int     zreason[4];
    bit     started[4];
    longint done_cyc[4];
    bit     skip;  // no job checks (abort tests)
  } sym_rec_t;

  typedef struct {
    int     car;
    int     entry;
    int     sfn;
    int     sf;
    int     sy;
    bit     cp_ext;
    int     first_rb;
    int     rb_cnt;
    longint gaddr[4];
    longint due;
    longint post_cyc;
    bit     posted;
    bit     read_err;
    bit     retired;
    bit     status_ok;
    int     status;
    bit     wr_err;
  } desc_rec_t;

  sym_rec_t  syms[$];
  desc_rec_t descs[$];
  int        car_syms[2][$];
  int        car_descs[2][$];  // in posting order, which is ring order
  int        post_q[2][$];  // waiting to be posted
  int        entry_desc[2][1024];
  int        sw_tail[2];
  int        sw_head[2];
  int        job_sym[N_STREAM][4];
  int        zjob_sym[N_STREAM][4];  // job zeroed for a late grid, its done may still race in
  longint    zjob_cyc[N_STREAM][4];
  int        quiet_sym[N_STREAM][4];  // job dropped at an abort with its zero withheld
  logic [127:0] grid_snap[N_STREAM][4][MAX_RB][3];

  function automatic longint desc_addr(int c, int entry);
    return RING_BASE0 + longint'(c) * 64'h100_0000 + 64 * entry;
  endfunction

  function automatic int tag_key(int sfn, int sf, int sy);
    return (sfn * 16 + sf) * 16 + sy;
  endfunction

  function automatic bit tag_lt(int sfn_a, int sf_a, int sy_a, int sfn_b, int sf_b, int sy_b);
    if (sfn_a != sfn_b) return (((sfn_b - sfn_a) & 1023) < 512);
    if (sf_a != sf_b) return sf_a < sf_b;
    return sy_a < sy_b;
  endfunction

  // Grid words of one RB: 12 REs of random s2.13 I and Q
  function automatic logic [127:0] rand_word();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // SCENARIO BUILDING
  task automatic add_symbol(int c, int k, int sfn, int sf, int sy, bit cp_ext, int n_rb,
                            longint t);
    sym_rec_t s;
    s = '{default: 0};
    s.car = c;
    s.seq = k % 4;
    s.sfn = sfn;
    s.sf = sf;
    s.sy = sy;
    s.cp_ext = cp_ext;
    s.n_rb = n_rb;
    s.t = t;
    s.dl = t - GRID_LEAD - longint'(desc_lead);
    s.desc = -1;
    syms.push_back(s);
    car_syms[c].push_back(syms.size() - 1);
  endtask

  // kind: 0 good, 1 bad RB range, 2 malformed tag, 3 other tag given by the caller
  function automatic int add_desc(int c, int si, longint due, int kind, int sfn, int sf, int sy);
    desc_rec_t d;
    int        n;
    d = '{default: 0};
    d.car = c;
    d.sfn = (kind == 3) ? sfn : syms[si].sfn;
    d.sf = (kind == 3) ? sf : syms[si].sf;
    d.sy = (kind == 3) ? sy : syms[si].sy;
    d.cp_ext = syms[si].cp_ext;
    n = syms[si].n_rb;
    if (full_rb != 0) begin
      d.first_rb = 0;
      d.rb_cnt = n;
    end else begin
      d.rb_cnt = $urandom_range(1, (rb_small != 0) ? rb_small : n);
      d.first_rb = $urandom_range(0, n - d.rb_cnt);
    end
    if (kind == 1) begin
      if ($urandom_range(0, 1) == 0) d.rb_cnt = 0;
      else d.first_rb = n - d.rb_cnt + 1;
    end
    if (kind == 2) d.sy = d.cp_ext ? 12 : 14;
    d.due = due;
    descs.push_back(d);
    post_q[c].push_back(descs.size() - 1);
    return descs.size() - 1;
  endfunction

  // Normal-CP symbols with occasional untransmitted tags
  task automatic build_symbols(int c, int n, longint t0, int skip_pct);
    int sfn;
    int sf;
    int sy;
    longint t;
    sfn = sfn_start;
    sf = 9;
    sy = 11;
    t = t0;
    for (int k = 0; k < n; k++) begin
      if ($urandom_range(0, 99) < skip_pct) begin
        sy++;
        if (sy == 14) begin
          sy = 0;
          sf++;
          if (sf == 10) begin
            sf = 0;
            sfn = (sfn + 1) % 1024;
          end
        end
      end
      add_symbol(c, k, sfn, sf, sy, 1'b0, (full_rb != 0) ? 100 : RB_COUNTS[(k + 3 * c) % 6], t);
      sy++;
      if (sy == 14) begin
        sy = 0;
        sf++;
        if (sf == 10) begin
          sf = 0;
          sfn = (sfn + 1) % 1024;
        end
      end
      t += PERIOD;
    end
  endtask

  // RING SOFTWARE: POSTING
  function automatic int ring_free(int c);
    int used;
    used = (sw_tail[c] - sw_head[c] + ring_size[c]) % ring_size[c];
    return ring_size[c] - 1 - used;
  endfunction

  function automatic void write_desc_mem(int di);
    desc_rec_t    d;
    longint       a;
    logic [127:0] w;
    d = descs[di];
    a = desc_addr(d.car, d.entry);
    w = '0;
    w[3:0] = 4'(d.sy);
    w[7:4] = 4'(d.sf);
    w[17:8] = 10'(d.sfn);
    w[24] = d.cp_ext;
    w[38:32] = 7'(d.first_rb);
    w[54:48] = 7'(d.rb_cnt);
    w[127:64] = {$urandom(), $urandom()};  // reserved bytes hold junk
    ddr.wr_word(a, w);
    w = '0;
    w[39:0] = 40'(d.gaddr[0]);
    w[103:64] = 40'(d.gaddr[1]);
    ddr.wr_word(a + 16, w);
    w = '0;
    w[39:0] = 40'(d.gaddr[2]);
    w[103:64] = 40'(d.gaddr[3]);
    ddr.wr_word(a + 32, w);
    ddr.wr_word(a + 48, {$urandom(), $urandom(), $urandom(), 32'h0000_0000});
    for (int ant = 0; ant < 4; ant++) begin
      for (int b = 0; b < 3 * MAX_RB; b++) ddr.wr_word(d.gaddr[ant] + 16 * b, rand_word());
    end
  endfunction

  always @(posedge clk) begin
    longint now;
    now = cyc + 1;
    ring_tail_wr <= '0;
    if (rst_n) begin
      for (int c = 0; c < N_CAR; c++) begin
        int n;
        n = 0;
        while (post_q[c].size() != 0 && descs[post_q[c][0]].due <= now && ring_free(c) > 0) begin
          int di;
          int off;
          di = post_q[c].pop_front();
          descs[di].entry = sw_tail[c];
          off = 16 * $urandom_range(0, (BUF_STRIDE - 16 * 3 * MAX_RB) / 16);
          for (int ant = 0; ant < 4; ant++) begin
            descs[di].gaddr[ant] = GRID_BASE + BUF_STRIDE * ((c * 1024 + sw_tail[c]) * 4 + ant) +
                                   off;
          end
          write_desc_mem(di);
          descs[di].posted = 1'b1;
          descs[di].post_cyc = now;
          entry_desc[c][sw_tail[c]] = di;
          car_descs[c].push_back(di);
          sw_tail[c] = (sw_tail[c] + 1) % ring_size[c];
          n++;
        end
        if (n != 0) begin
          ring_tail_wr[c] <= 1'b1;
          ring_tail[c]    <= RING_IDX_W'(sw_tail[c]);
        end
      end
    end
  end

  // RING SOFTWARE: HEAD AND STATUS
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < N_CAR; c++) begin
        while (sw_head[c] != int'(ring_head[c])) begin
          int           di;
          logic [127:0] w;
          di = entry_desc[c][sw_head[c]];
          if (di < 0) begin
            fail($sformatf("ring %0d head passed unused entry %0d", c, sw_head[c]));
          end else begin
            w = ddr.rd_word(desc_addr(c, sw_head[c]) + 48);
            descs[di].retired = 1'b1;
            descs[di].status = int'(w[31:0]);
            descs[di].status_ok = w[31];
            // entry and buffers are reused at once: scribble over them
            ddr.wr_word(desc_addr(c, sw_head[c]), rand_word());
            for (int ant = 0; ant < 4; ant++) begin
              for (int b = 0; b < 3 * MAX_RB; b++) begin
                ddr.wr_word(descs[di].gaddr[ant] + 16 * b, rand_word());
              end
            end
          end
          entry_desc[c][sw_head[c]] = -1;
          sw_head[c] = (sw_head[c] + 1) % ring_size[c];
        end
      end
    end
  end

  // ERROR BOOKKEEPING FROM THE DDR MODEL
  int n_exp_grid_err = 0;
  bit grid_err_expected[N_STREAM][4];

  always @(posedge clk) begin
    while (ddr.err_desc_addr.size() != 0) begin
      longint a;
      int     c;
      int     e;
      a = ddr.err_desc_addr.pop_front();
      c = int'((a - RING_BASE0) >>> 24);
      e = int'(((a - RING_BASE0) & 64'hFF_FFFF) >>> 6);
      if (entry_desc[c][e] >= 0) descs[entry_desc[c][e]].read_err = 1'b1;
      else fail("descriptor read error on an unused entry");
    end
    while (ddr.err_grid_addr.size() != 0) begin
      longint a;
      int     bufi;
      int     c;
      int     e;
      int     ant;
      a = ddr.err_grid_addr.pop_front();
      bufi = int'((a - GRID_BASE) / BUF_STRIDE);
      ant = bufi % 4;
      e = (bufi / 4) % 1024;
      c = bufi / 4096;
      if (entry_desc[c][e] >= 0) begin
        for (int seq = 0; seq < 4; seq++) begin
          int si;
          si = job_sym[2*ant+c][seq];
          if (si >= 0 && syms[si].desc == entry_desc[c][e]) grid_err_expected[2*ant+c][seq] = 1'b1;
        end
      end
    end
    while (ddr.err_wr_addr.size() != 0) begin
      longint a;
      int     c;
      int     e;
      a = ddr.err_wr_addr.pop_front();
      c = int'((a - RING_BASE0) >>> 24);
      e = int'(((a - RING_BASE0) & 64'hFF_FFFF) >>> 6);
      if (entry_desc[c][e] >= 0) descs[entry_desc[c][e]].wr_err = 1'b1;
    end
  end

  // SCHEDULER STAND-IN: SYMBOLS
  int send_ptr[2] = '{0, 0};
  int sym_in_flight = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      sym_valid <= 1'b0;
    end else begin
      if (sym_valid && sym_ready) begin
        syms[sym_in_flight].sent = 1'b1;
        sym_valid <= 1'b0;
        sym_in_flight = -1;
      end
      if (sym_in_flight < 0) begin
        int     best;
        longint best_t;
        best = -1;
        for (int c = 0; c < N_CAR; c++) begin
          if (send_ptr[c] < car_syms[c].size()) begin
            int si;
            si = car_syms[c][send_ptr[c]];
            if (syms[si].t - LOOKAHEAD <= cyc + 1 && (best < 0 || syms[si].t < best_t)) begin
              best = si;
              best_t = syms[si].t;
            end
          end
        end
        if (best >= 0) begin
          dma_sym_t s;
          s.car = 1'(syms[best].car);
          s.seq = SEQ_W'(syms[best].seq);
          s.sfn = 10'(syms[best].sfn);
          s.subframe = 4'(syms[best].sf);
          s.symbol = 4'(syms[best].sy);
          s.cp_ext = syms[best].cp_ext;
          s.n_rb = RB_W'(syms[best].n_rb);
          s.t_start = 32'(syms[best].t + OT0);
          sym <= s;
          sym_valid <= 1'b1;
          sym_in_flight = best;
          send_ptr[syms[best].car]++;
        end
      end
    end
  end

  // SCHEDULER STAND-IN: RESULTS AND JOBS
  job_zero_t zero_q[$];
  int        n_res = 0;
  int        n_grid_late = 0;
  int        n_start_late = 0;
  int        n_done = 0;
  int        n_grid_err = 0;
  int        n_done_race = 0;
  longint    worst_margin = 64'h7FFF_FFFF;

  // first descriptor posted by the deadline with the symbol's tag
  function automatic int expected_desc(int si);
    foreach (car_descs[syms[si].car][i]) begin
      desc_rec_t d;
      d = descs[car_descs[syms[si].car][i]];
      if (d.post_cyc <= syms[si].dl && d.sfn == syms[si].sfn && d.sf == syms[si].sf &&
          d.sy == syms[si].sy)
        return car_descs[syms[si].car][i];
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && res_valid) begin
      int si;
      si = -1;
      foreach (car_syms[res.car][i]) begin
        int k;
        k = car_syms[res.car][i];
        if (si < 0 && syms[k].sent && !syms[k].res_seen && syms[k].seq == int'(res.seq)) si = k;
      end
      n_res++;
      if (si < 0) begin
        fail($sformatf("result for carrier %0d seq %0d with no open symbol", res.car, res.seq));
      end else begin
        syms[si].res_seen = 1'b1;
        syms[si].ok = res.ok;
        syms[si].first_rb = int'(res.first_rb);
        syms[si].rb_cnt = int'(res.rb_cnt);
        if (res.ok) begin
          syms[si].desc = expected_desc(si);
          if (syms[si].desc < 0) fail("ok result without a descriptor in time");
          else if (descs[syms[si].desc].first_rb != syms[si].first_rb ||
                   descs[syms[si].desc].rb_cnt != syms[si].rb_cnt)
            fail("result RB range differs from the descriptor");
          for (int a = 0; a < 4; a++) begin
            if (job_sym[2*a+res.car][res.seq] >= 0) fail("job table entry still busy");
            job_sym[2*a+res.car][res.seq] = si;
            quiet_sym[2*a+res.car][res.seq] = -1;
            grid_err_expected[2*a+res.car][res.seq] = 1'b0;
          end
        end else if ($urandom_range(0, 1) == 0) begin
          for (int a = 0; a < 4; a++) begin
            job_zero_t z;
            z.id.stream = STREAM_W'(2 * a + res.car);
            z.id.seq = res.seq;
            z.reason = ZERO_DESC;
            zero_q.push_back(z);
          end
        end
      end
    end
  end

  // GRID STAND-IN
  logic [127:0] slot_mem[N_STREAM][MAX_RB][3];
  bit           slot_reading[N_STREAM];

  always @(posedge clk) begin
    if (!rst_n) begin
      gready <= 1'b0;
    end else begin
      if (gvalid && gready) begin
        if (slot_reading[gbeat.slot]) fail($sformatf("beat into slot %0d during its IFFT read", gbeat.slot));
        if (gbeat.rb >= MAX_RB || gbeat.beat > 2) fail("grid beat index");
        else slot_mem[gbeat.slot][gbeat.rb][gbeat.beat] = gbeat.data;
      end
      gready <= ($urandom_range(0, 99) >= grid_stall_pct);
    end
  end

  function automatic void check_slot(int s, int seq, string when);
    int si;
    si = job_sym[s][seq];
    for (int rb = syms[si].first_rb; rb < syms[si].first_rb + syms[si].rb_cnt; rb++) begin
      for (int b = 0; b < 3; b++) begin
        if (slot_mem[s][rb][b] !== grid_snap[s][seq][rb][b]) begin
          fail($sformatf("%s: slot %0d RB %0d beat %0d differs: %h vs %h", when, s, rb, b, slot_mem[s][rb][b], grid_snap[s][seq][rb][b]));
          return;
        end
      end
    end
  endfunction

  // grid done and error reports
  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      int si;
      int s;
      int a;
      s = int'(done_id.stream);
      a = s / 2;
      si = job_sym[s][done_id.seq];
      if (si < 0 && zjob_sym[s][done_id.seq] >= 0 &&
          (zjob_cyc[s][done_id.seq] < 0 || cyc - zjob_cyc[s][done_id.seq] <= 4)) begin
        // delivered just before the zero reached the DMA: counts as delivered
        syms[zjob_sym[s][done_id.seq]].done[a] = 1'b1;
        n_done_race++;
      end else if (si < 0 && quiet_sym[s][done_id.seq] >= 0) begin
        // delivered while the abort was on its way to the DMA: the slot now needs the zero
        job_zero_t z;
        z.id     = done_id;
        z.reason = ZERO_ABORT;
        zero_q.push_back(z);
        syms[quiet_sym[s][done_id.seq]].done[a] = 1'b1;
        quiet_sym[s][done_id.seq] = -1;
      end else if (si < 0) begin
        fail("grid done for an unknown job");
      end else if (!syms[si].skip) begin
        desc_rec_t d;
        if (syms[si].done[a] || syms[si].err[a]) fail("second report for a job");
        syms[si].done[a] = 1'b1;
        syms[si].done_cyc[a] = cyc;
        n_done++;
        if (syms[si].t - GRID_LEAD - cyc < worst_margin) worst_margin = syms[si].t - GRID_LEAD - cyc;
        d = descs[syms[si].desc];
        for (int rb = d.first_rb; rb < d.first_rb + d.rb_cnt; rb++) begin
          for (int b = 0; b < 3; b++) begin
            grid_snap[s][done_id.seq][rb][b] = ddr.rd_word(d.gaddr[a] + 16 * (3 * (rb - d.first_rb) + b));
          end
        end
        check_slot(s, int'(done_id.seq), "grid done");
      end
    end
    if (rst_n && err_valid) begin
      int si;
      int s;
      s = int'(err_id.stream);
      si = job_sym[s][err_id.seq];
      n_grid_err++;
      if (si < 0) fail("grid error for an unknown job");
      else begin
        if (syms[si].done[s/2] || syms[si].err[s/2]) fail("second report for a job");
        syms[si].err[s/2] = 1'b1;
      end
    end
  end

  // IFFT stand-in, deadlines and job zeroing
  longint ifft_free_at = 0;
  int     ifft_s = -1;
  int     ifft_seq = 0;
  bit     sched_abort[2] = '{0, 0};
  bit     abort_nozero = 1'b0;

  always @(posedge clk) begin
    slot_free <= '0;
    zero_valid <= 1'b0;
    if (rst_n) begin
      // IFFT read end
      if (ifft_s >= 0 && cyc >= ifft_free_at) begin
        slot_free[ifft_s] <= 1'b1;
        slot_reading[ifft_s] = 1'b0;
        job_sym[ifft_s][ifft_seq] = -1;
        ifft_s = -1;
      end
      for (int s = 0; s < N_STREAM; s++) begin
        for (int q = 0; q < 4; q++) begin
          int si;
          si = job_sym[s][q];
          if (si >= 0 && !(ifft_s == s && ifft_seq == q)) begin
            int a;
            a = s / 2;
            if (sched_abort[s%2] && !syms[si].started[a]) begin
              job_zero_t z;
              z.id.stream = STREAM_W'(s);
              z.id.seq = SEQ_W'(q);
              z.reason = ZERO_ABORT;
              // With +abort_nozero the zeros of grids not yet delivered are withheld, so a
              // stopped ring must free those slots by itself. A delivered grid keeps its slot
              // until the IFFT read or a zero, so its zero is sent as the scheduler would.
              if (!abort_nozero || syms[si].done[a]) zero_q.push_back(z);
              else quiet_sym[s][q] = si;
              syms[si].zeroed[a] = 1'b1;
              syms[si].zreason[a] = ZERO_ABORT;
              job_sym[s][q] = -1;
            end else if (syms[si].err[a]) begin
              job_sym[s][q] = -1;
            end else if (!syms[si].done[a] && cyc >= syms[si].t - GRID_LEAD) begin
              job_zero_t z;
              z.id.stream = STREAM_W'(s);
              z.id.seq = SEQ_W'(q);
              z.reason = ZERO_GRID_LATE;
              zero_q.push_back(z);
              syms[si].zeroed[a] = 1'b1;
              syms[si].zreason[a] = ZERO_GRID_LATE;
              job_sym[s][q] = -1;
              zjob_sym[s][q] = si;
              zjob_cyc[s][q] = -1;
              n_grid_late++;
            end else if (syms[si].done[a] && cyc >= syms[si].t - START_LEAD) begin
              job_zero_t z;
              z.id.stream = STREAM_W'(s);
              z.id.seq = SEQ_W'(q);
              z.reason = ZERO_START_LATE;
              zero_q.push_back(z);
              syms[si].zeroed[a] = 1'b1;
              syms[si].zreason[a] = ZERO_START_LATE;
              job_sym[s][q] = -1;
              n_start_late++;
            end
          end
        end
      end
      // start the earliest complete job
      if (ifft_s < 0) begin
        int     bs;
        int     bq;
        longint bt;
        bs = -1;
        for (int s = 0; s < N_STREAM; s++) begin
          for (int q = 0; q < 4; q++) begin
            int si;
            si = job_sym[s][q];
            if (si >= 0 && syms[si].done[s/2] && (bs < 0 || syms[si].t < bt)) begin
              bs = s;
              bq = q;
              bt = syms[si].t;
            end
          end
        end
        if (bs >= 0) begin
          check_slot(bs, bq, "IFFT start");
          syms[job_sym[bs][bq]].started[bs/2] = 1'b1;
          ifft_s = bs;
          ifft_seq = bq;
          ifft_free_at = cyc + IFFT_CYC;
          slot_reading[bs] = 1'b1;
        end
      end
      if (zero_q.size() != 0) begin
        job_zero_t z;
        z = zero_q.pop_front();
        if (zjob_sym[z.id.stream][z.id.seq] >= 0 && zjob_cyc[z.id.stream][z.id.seq] < 0)
          zjob_cyc[z.id.stream][z.id.seq] = cyc + 1;
        zero <= z;
        zero_valid <= 1'b1;
      end
    end
  end

  // EVENT COUNTS
  int n_evt_late = 0;
  int n_evt_invalid = 0;
  int n_evt_missing = 0;
  int n_evt_bus = 0;
  logic rst_prev = 1'b1;  // no reset edge seen before the first clock

  always @(posedge clk) begin
    if (rst_n) begin
      n_evt_late += evt.late_desc;
      n_evt_invalid += evt.invalid_desc;
      n_evt_missing += evt.missing_desc;
      n_evt_bus += evt.bus_err;
      if (evt.sat_dac || evt.sat_cfr || evt.sat_mix || evt.sat_duc || evt.sat_fft ||
          evt.cfr_skip || evt.pulse_err || evt.late_sym || evt.grid_late)
        fail("event outside the DMA's set");
    end else begin
      // AXI valid and ready are low in every reset cycle, the first included
      if (arvalid || rready || awvalid || wvalid || bready)
        fail("AXI valid or ready high under reset");
      // the other handshakes are reset from the first edge inside reset
      if (!rst_prev && (sym_ready || gvalid || res_valid || done_valid || err_valid))
        fail("handshake signal active under reset");
    end
    rst_prev = rst_n;
  end

  // RING STOP OUTPUT
  // A stop of a running ring by its abort or by a low enable, with no flush
  // in the same cycle, must give exactly one o_ring_stop cycle, in the cycle
  // of the cause or the next one, when the ring turns to aborting. Nothing
  // else may raise it: a flush, an idle or an aborting ring.
  longint stop_due[N_CAR][$];
  int     n_stops[N_CAR] = '{0, 0};
  int     n_stop_pulses[N_CAR] = '{0, 0};

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < N_CAR; c++) stop_due[c].delete();
    end else begin
      for (int c = 0; c < N_CAR; c++) begin
        if (ring_state[c] == RING_RUNNING && (ring_abort[c] || !ring_en[c]) && !flush) begin
          stop_due[c].push_back(cyc);
          n_stops[c]++;
        end
        if (ring_stop[c] === 1'b1) begin
          n_stop_pulses[c]++;
          if (stop_due[c].size() == 0 || stop_due[c][0] < cyc - 1)
            fail($sformatf("o_ring_stop[%0d] high with no stop of a running ring (state %0d, abort %b, enable %b, flush %b)",
                           c, ring_state[c], ring_abort[c], ring_en[c], flush));
          else void'(stop_due[c].pop_front());
        end else if (ring_stop[c] !== 1'b0) begin
          fail($sformatf("o_ring_stop[%0d] is %b", c, ring_stop[c]));
        end
        while (stop_due[c].size() != 0 && stop_due[c][0] < cyc - 1) begin
          fail($sformatf("ring %0d stopped in cycle %0d without an o_ring_stop pulse", c, stop_due[c][0]));
          void'(stop_due[c].pop_front());
        end
      end
    end
  end

  // REFERENCE MODEL OF THE MATCHING RULES
  int m_late = 0;
  int m_invalid = 0;
  int m_missing = 0;

  task automatic model_carrier(int c, int si_from, int di_from);
    int i;
    int j;
    bit last_valid;
    int l_sfn;
    int l_sf;
    int l_sy;
    i = di_from;
    j = si_from;
    last_valid = 1'b0;
    forever begin
      bit has_s;
      bit has_d;
      int si;
      int di;
      has_s = j < car_syms[c].size();
      has_d = i < car_descs[c].size();
      si = has_s ? car_syms[c][j] : -1;
      di = has_d ? car_descs[c][i] : -1;
      if (has_s) begin
        int cap;
        cap = 0;
        foreach (car_descs[c][k]) if (descs[car_descs[c][k]].post_cyc <= syms[si].dl) cap = k + 1;
        if (i >= cap) begin
          check_sym(si, 1'b0, -1, "missing");
          m_missing++;
          last_valid = 1'b1;
          {l_sfn, l_sf, l_sy} = {syms[si].sfn, syms[si].sf, syms[si].sy};
          j++;
          continue;
        end
      end
      if (!has_d) break;
      if (descs[di].read_err) begin
        check_desc(di, DSTAT_BUS_ERR, 4'hF);
        i++;
        continue;
      end
      if (descs[di].sf >= 10 || descs[di].sy >= (descs[di].cp_ext ? 12 : 14)) begin
        check_desc(di, DSTAT_INVALID, 4'hF);
        m_invalid++;
        i++;
        continue;
      end
      if (last_valid && !tag_lt(l_sfn, l_sf, l_sy, descs[di].sfn, descs[di].sf, descs[di].sy)) begin
        check_desc(di, DSTAT_LATE, 4'hF);
        m_late++;
        i++;
        continue;
      end
      if (!has_s) break;
      if (tag_lt(descs[di].sfn, descs[di].sf, descs[di].sy, syms[si].sfn, syms[si].sf, syms[si].sy)) begin
        check_desc(di, last_valid ? DSTAT_INVALID : DSTAT_LATE, 4'hF);
        if (last_valid) m_invalid++;
        else m_late++;
        i++;
        continue;
      end
      if (descs[di].sfn == syms[si].sfn && descs[di].sf == syms[si].sf && descs[di].sy == syms[si].sy) begin
        if (descs[di].rb_cnt == 0 || descs[di].first_rb + descs[di].rb_cnt > syms[si].n_rb ||
            descs[di].cp_ext != syms[si].cp_ext) begin
          check_desc(di, DSTAT_INVALID, 4'hF);
          check_sym(si, 1'b0, -1, "invalid descriptor");
          m_invalid++;
        end else begin
          check_sym(si, 1'b1, di, "match");
          check_matched(si, di);
        end
        last_valid = 1'b1;
        {l_sfn, l_sf, l_sy} = {syms[si].sfn, syms[si].sf, syms[si].sy};
        i++;
        j++;
        continue;
      end
      check_sym(si, 1'b0, -1, "missing, later tag first");
      m_missing++;
      last_valid = 1'b1;
      {l_sfn, l_sf, l_sy} = {syms[si].sfn, syms[si].sf, syms[si].sy};
      j++;
    end
    for (; i < car_descs[c].size(); i++) begin
      if (descs[car_descs[c][i]].retired) fail($sformatf("descriptor %0d retired with no outcome", car_descs[c][i]));
    end
  endtask

  function automatic void check_sym(int si, bit ok, int di, string why);
    if (!syms[si].res_seen) fail($sformatf("carrier %0d symbol %0d got no result (%s)", syms[si].car, si, why));
    else if (syms[si].ok != ok)
      fail($sformatf("carrier %0d symbol %0d ok=%0d, model says %0d (%s)", syms[si].car, si, syms[si].ok, ok, why));
    else if (ok && syms[si].desc != di) fail($sformatf("symbol %0d served by descriptor %0d, model %0d", si, syms[si].desc, di));
  endfunction

  function automatic void check_desc(int di, int code, logic [3:0] ant);
    if (!descs[di].retired) begin
      fail($sformatf("descriptor %0d (car %0d) not retired, expected status %0d", di, descs[di].car, code));
    end else if (!descs[di].wr_err) begin
      if (!descs[di].status_ok || (descs[di].status & 32'hFFF) != (int'(ant) << 8 | code))
        fail($sformatf("descriptor %0d status %h, expected code %0d antennas %b", di, descs[di].status,
                       code, ant));
    end
  endfunction

  function automatic void check_matched(int si, int di);
    logic [3:0] miss;
    bit         any_abort;
    bit         any_err;
    bit         any_late;
    int         code;
    miss = '0;
    any_abort = 0;
    any_err = 0;
    any_late = 0;
    for (int a = 0; a < 4; a++) begin
      if (!syms[si].done[a]) begin
        miss[a] = 1'b1;
        if (syms[si].err[a]) any_err = 1;
        else if (syms[si].zreason[a] == ZERO_ABORT) any_abort = 1;
        else any_late = 1;
      end
    end
    code = any_abort ? DSTAT_ABORTED : any_err ? DSTAT_BUS_ERR : any_late ? DSTAT_GRID_LATE : DSTAT_DONE;
    if (!syms[si].skip) check_desc(di, code, miss);
  endfunction

  // SCENARIOS
  task automatic reset_model();
    syms.delete();
    descs.delete();
    for (int c = 0; c < 2; c++) begin
      car_syms[c].delete();
      car_descs[c].delete();
      post_q[c].delete();
      sw_tail[c] = 0;
      sw_head[c] = 0;
      send_ptr[c] = 0;
      for (int e = 0; e < 1024; e++) entry_desc[c][e] = -1;
    end
    for (int s = 0; s < N_STREAM; s++) begin
      slot_reading[s] = 0;
      for (int q = 0; q < 4; q++) begin
        job_sym[s][q] = -1;
        zjob_sym[s][q] = -1;
        quiet_sym[s][q] = -1;
      end
    end
    ifft_s = -1;
    sym_in_flight = -1;
    zero_q.delete();
  endtask

  task automatic setup_rings();
    for (int c = 0; c < N_CAR; c++) begin
      ring_cfg[c].base = AXI_ADDR_W'(desc_addr(c, 0));
      ring_cfg[c].size = (RING_IDX_W + 1)'(ring_size[c]);
    end
  endtask

  // Standard traffic: one descriptor per symbol, posted early, plus irregular ones
  task automatic build_traffic(longint t0);
    for (int c = 0; c < N_CAR; c++) begin
      if (car_on[c]) build_symbols(c, n_sym, t0 + c * car_offset, chaos_pct / 2);
    end
    for (int c = 0; c < N_CAR; c++) begin
      foreach (car_syms[c][k]) begin
        int     si;
        longint due;
        int     r;
        si = car_syms[c][k];
        due = syms[si].dl - ((early_fixed != 0) ? early_fixed : $urandom_range(0, early_max));
        r = $urandom_range(0, 99);
        if (r < chaos_pct && k < car_syms[c].size() - 2) begin
          case ($urandom_range(0, 5))
            0: ;  // missing
            1: void'(add_desc(c, si, due, 1, 0, 0, 0));  // bad RB range
            2: begin
              void'(add_desc(c, si, due, 2, 0, 0, 0));  // malformed tag
              void'(add_desc(c, si, due, 0, 0, 0, 0));
            end
            3: begin
              void'(add_desc(c, si, due, 0, 0, 0, 0));
              void'(add_desc(c, si, syms[si].dl + 1 + $urandom_range(0, 3000), 0, 0, 0, 0));  // late copy
            end
            4: void'(add_desc(c, si, syms[si].dl + 1 + $urandom_range(0, 5000), 0, 0, 0, 0));  // late only
            default: begin
              // a tag that was skipped between the previous symbol and this one, then the good one
              int ps;
              int nsy;
              ps = car_syms[c][(k > 0) ? k - 1 : 0];
              nsy = syms[ps].sy + 1;
              if (k > 0 && syms[ps].sf == syms[si].sf && nsy < syms[si].sy)
                void'(add_desc(c, si, due, 3, syms[si].sfn, syms[si].sf, nsy));
              void'(add_desc(c, si, due, 0, 0, 0, 0));
            end
          endcase
        end else begin
          void'(add_desc(c, si, due, 0, 0, 0, 0));
        end
      end
    end
    // descriptors of each carrier go out in due order
    for (int c = 0; c < N_CAR; c++) post_q[c].sort() with (descs[item].due);
  endtask

  task automatic wait_quiet(longint limit);
    longint t_end;
    t_end = cyc + limit;
    while (cyc < t_end) begin
      bit open;
      open = 0;
      foreach (syms[i]) if (!syms[i].res_seen) open = 1;
      for (int c = 0; c < N_CAR; c++) if (post_q[c].size() != 0) open = 1;
      for (int s = 0; s < N_STREAM; s++) for (int q = 0; q < 4; q++) if (job_sym[s][q] >= 0) open = 1;
      if (!open && !busy && !work_busy && zero_q.size() == 0 && ifft_s < 0) break;
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
  endtask

  task automatic check_model();
    for (int c = 0; c < N_CAR; c++) model_carrier(c, 0, 0);
  endtask

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic enable_rings();
    for (int c = 0; c < N_CAR; c++) ring_en[c] <= 1'b1;
    @(posedge clk);
  endtask

  // WATCHDOG
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 3000000;
    while (cyc < watchdog) @(posedge clk);
    $fatal(1, "tb_dma: watchdog expired at cycle %0d", cyc);
  end

  // MAIN
  initial begin
    int lat;
    int dl_arg;
    longint t0;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    abort_nozero = $test$plusargs("abort_nozero");
    if ($value$plusargs("lat=%d", lat)) ddr.lat_max = lat;
    if ($value$plusargs("nsym=%d", n_sym)) ;
    if ($value$plusargs("desc_lead=%d", dl_arg)) desc_lead = DESC_LEAD_W'(dl_arg);
    reset_model();
    setup_rings();
    t0 = LOOKAHEAD + 2000;

    case (test)
      "basic": begin
        ddr.lat_max = 300;
        early_max = 20000;
      end
      "random": begin
        chaos_pct = 35;
        ring_size = '{8, 5};
        grid_stall_pct = 20;
        ddr.ar_stall_pct = 30;
        ddr.r_gap_pct = 20;
        ddr.w_stall_pct = 30;
      end
      "errors": begin
        ddr.rd_err_pct_grid = 4;
        ddr.rd_err_pct_desc = 10;
        ddr.wr_err_pct = 10;
        chaos_pct = 10;
      end
      "reuse": begin
        ring_size = '{2, 3};
        rb_small = 4;
        n_sym = 24;
        early_max = 60000;
      end
      "gridlate": begin
        full_rb = 1;
        car_offset = 0;
        early_max = 0;
        desc_lead = DESC_LEAD_W'(4000);
        ddr.lat_min = 500;
      end
      "full", "full_max": begin
        full_rb = 1;
        car_offset = 0;
        early_max = 0;
        desc_lead = DESC_LEAD_W'(tb_dma_desc_lead_min());
        grid_stall_pct = 0;
        ddr.ar_stall_pct = 0;
        ddr.r_gap_pct = 0;
        ddr.w_stall_pct = 10;
        if (test == "full_max") ddr.lat_min = ddr.lat_max;
        if (!$value$plusargs("nsym=%d", n_sym)) n_sym = 16;
      end
      default: ;
    endcase
    if ($value$plusargs("desc_lead=%d", dl_arg)) desc_lead = DESC_LEAD_W'(dl_arg);
    setup_rings();

    repeat (5) @(posedge clk);
    do_reset(4);
    // the idle-ring test enables its ring itself
    if (test != "abort_idle") enable_rings();

    if (test == "deadline") begin
      run_deadline(t0);
    end else if (test == "abort") begin
      run_abort(t0);
    end else if (test == "flush" || test == "flush_early") begin
      run_flush(t0, test == "flush_early");
    end else if (test == "reset") begin
      run_reset(t0);
    end else if (test == "abort_idle") begin
      run_abort_idle(t0);
    end else begin
      build_traffic(t0);
      wait_quiet(longint'(n_sym + 4) * PERIOD + 200000);
      check_model();
    end

    finish_checks();
  end

  // DERIVED MINIMUM DESC_LEAD (see the interface notes)
  function automatic int tb_dma_desc_lead_min();
    return 8704;
  endfunction

  // DESCRIPTOR AT ITS DEADLINE AND ONE CYCLE LATE
  task automatic run_deadline(longint t0);
    // full grids and long latencies keep seven grid reads of carrier 0 out when carrier 1's
    // descriptor becomes visible 1,500 cycles later
    car_on = '{1, 1};
    full_rb = 1;
    ddr.lat_min = 600;
    build_symbols(0, n_sym, t0, 0);
    build_symbols(1, n_sym, t0 + 1500, 0);
    for (int c = 0; c < N_CAR; c++) begin
      foreach (car_syms[c][k]) begin
        int si;
        si = car_syms[c][k];
        // even symbols exactly at the deadline, odd ones a cycle late
        void'(add_desc(c, si, syms[si].dl + ((k % 2 == 1) ? 1 : 0), 0, 0, 0, 0));
      end
    end
    wait_quiet(longint'(n_sym + 4) * PERIOD + 200000);
    check_model();
    for (int c = 0; c < N_CAR; c++) begin
      foreach (car_syms[c][k]) begin
        int si;
        si = car_syms[c][k];
        if (syms[si].ok != (k % 2 == 0)) fail($sformatf("deadline symbol %0d ok=%0d", k, syms[si].ok));
      end
    end
    // carrier 1's descriptor is read while carrier 0's grids fill seven read slots
    if (ddr.n_desc_at_full == 0) fail("no descriptor read went out with seven grid reads in flight");
  endtask

  // ABORT WITH READS IN FLIGHT, THEN RESTART
  task automatic run_abort(longint t0);
    longint t_abort;
    int     first_after;
    ddr.lat_min = 600;
    ddr.lat_max = 983;
    early_max = 3000;
    build_traffic(t0);
    // abort carrier 0 while it fetches the grids of its fourth symbol
    while (cyc < syms[car_syms[0][3]].dl - 3000) @(posedge clk);
    while (car0_grid_reads() < 3 && cyc < syms[car_syms[0][3]].dl + 20000) @(posedge clk);
    t_abort = cyc;
    if (car0_grid_reads() == 0) fail("no carrier-0 grid read in flight at the abort");
    $display("tb_dma: abort at cycle %0d with %0d carrier-0 grid bursts in flight", cyc,
             car0_grid_reads());
    ring_abort[0] <= 1'b1;
    sched_abort[0] = 1'b1;
    @(posedge clk);
    ring_abort[0] <= 1'b0;
    @(posedge clk);
    if (ring_state[0] != RING_ABORTING) fail("ring 0 not aborting");
    foreach (car_syms[0][k]) if (syms[car_syms[0][k]].sent) syms[car_syms[0][k]].skip = 1'b1;
    while (ring_state[0] != RING_IDLE && cyc < t_abort + 20000) @(posedge clk);
    if (ring_state[0] != RING_IDLE) fail("ring 0 did not drain");
    sched_abort[0] = 1'b0;
    // every fetched and unfinished descriptor carries a status now
    foreach (car_descs[0][i]) begin
      desc_rec_t d;
      d = descs[car_descs[0][i]];
      if (d.retired && !d.wr_err && !d.status_ok) fail("retired descriptor without status");
    end
    // restart: descriptors left in the ring come back late, later symbols run normally
    repeat (100) @(posedge clk);
    if (ring_state[0] != RING_IDLE) fail("ring 0 restarted without an enable edge");
    ring_en[0] <= 1'b0;
    @(posedge clk);
    ring_en[0] <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (ring_state[0] != RING_RUNNING) fail("ring 0 did not restart");
    // second abort while a symbol is open: it is answered ok=0 with no event
    begin
      int si_open;
      int ev_before;
      si_open = -1;
      while (si_open < 0 && cyc < watchdog - 400000) begin
        @(posedge clk);
        foreach (car_syms[0][k]) begin
          int si;
          si = car_syms[0][k];
          if (si_open < 0 && syms[si].sent && !syms[si].res_seen && cyc + 4000 < syms[si].dl &&
              k > 6)
            si_open = si;
        end
      end
      if (si_open < 0) fail("no open symbol for the second abort");
      else begin
        ev_before = n_evt_late + n_evt_missing + n_evt_invalid;
        ring_abort[0] <= 1'b1;
        sched_abort[0] = 1'b1;
        @(posedge clk);
        ring_abort[0] <= 1'b0;
        repeat (20) @(posedge clk);
        if (!syms[si_open].res_seen || syms[si_open].ok) fail("open symbol not answered ok=0 on abort");
        while (ring_state[0] != RING_IDLE && cyc < watchdog - 10) @(posedge clk);
        sched_abort[0] = 1'b0;
        if (n_evt_late + n_evt_missing + n_evt_invalid != ev_before) fail("abort raised an event");
        foreach (car_syms[0][k]) if (car_syms[0][k] <= si_open) syms[car_syms[0][k]].skip = 1'b1;
        ring_en[0] <= 1'b0;
        @(posedge clk);
        ring_en[0] <= 1'b1;
      end
    end
    // third abort with a descriptor read in flight; enable toggled while aborting
    begin
      bit found;
      found = 0;
      while (!found && cyc < watchdog - 400000) begin
        @(posedge clk);
        foreach (ddr.rq[1][i]) if (ddr.rq[1][i].addr < RING_BASE0 + 64'h100_0000) found = 1;
      end
      if (!found) fail("no carrier-0 descriptor read for the third abort");
      ring_abort[0] <= 1'b1;
      sched_abort[0] = 1'b1;
      @(posedge clk);
      ring_abort[0] <= 1'b0;
      ring_en[0] <= 1'b0;
      @(posedge clk);
      ring_en[0] <= 1'b1;
      @(posedge clk);
      if (ring_state[0] != RING_ABORTING) fail("ring 0 not aborting after the third abort");
      while (ring_state[0] == RING_ABORTING && cyc < watchdog - 10) @(posedge clk);
      repeat (3) @(posedge clk);
      if (ring_state[0] != RING_RUNNING) fail("enable edge seen while aborting did not restart");
      sched_abort[0] = 1'b0;
      foreach (car_syms[0][k]) if (syms[car_syms[0][k]].sent) syms[car_syms[0][k]].skip = 1'b1;
    end
    wait_quiet(longint'(n_sym + 4) * PERIOD + 200000);
    model_carrier(1, 0, 0);
    begin
      int n_aborted;
      n_aborted = 0;
      foreach (car_descs[0][i]) begin
        if (descs[car_descs[0][i]].status_ok && (descs[car_descs[0][i]].status & 255) == DSTAT_ABORTED)
          n_aborted++;
      end
      if (n_aborted == 0) fail("no descriptor got status aborted");
      $display("tb_dma: abort test, %0d descriptors with status aborted", n_aborted);
    end
    first_after = 0;
    foreach (car_syms[0][k]) begin
      sym_rec_t s;
      s = syms[car_syms[0][k]];
      if (!s.res_seen) fail($sformatf("carrier 0 symbol %0d got no result", k));
      if (!s.skip && s.ok) first_after++;
    end
    if (first_after == 0) fail("no symbol served after the restart");
    foreach (car_descs[0][i]) if (!descs[car_descs[0][i]].retired) fail("carrier 0 descriptor not retired");
    $display("tb_dma: abort test, %0d carrier-0 symbols served after the restart", first_after);
  endtask

  function automatic int car0_grid_reads();
    int n;
    n = 0;
    foreach (ddr.rq[0][i]) if (((ddr.rq[0][i].addr - GRID_BASE) / BUF_STRIDE) / 4096 == 0) n++;
    return n;
  endfunction

  // ABORT PULSE ON AN IDLE RING
  // Carrier 0 alone, its ring not enabled, every descriptor posted right after
  // reset. Symbol 0 reaches its deadline on the idle ring. Symbol 1 is
  // open when the abort pulse comes, and the pulse must leave it open and
  // write nothing. The ring is then enabled and rung, so descriptor 0 comes
  // back late and symbols 1 to 5 are served. Last, a cleared enable stops the
  // running ring, and a flush stops it again after a restart.
  task automatic run_abort_idle(longint t0);
    int     si0;
    int     si1;
    int     n_wr;
    int     n_res_before;
    int     n_evt_before;
    longint t_abort;
    car_on = '{1, 0};
    n_sym = 6;
    build_traffic(t0);
    foreach (descs[i]) descs[i].due = 0;
    post_q[0].sort();
    si0 = car_syms[0][0];
    si1 = car_syms[0][1];

    // abort pulse with symbol 1 open and symbol 0 past its deadline
    while (!syms[si1].sent && cyc < syms[si1].dl) @(posedge clk);
    repeat (100) @(posedge clk);
    if (!syms[si1].sent || cyc + 5000 > syms[si1].dl) fail("symbol 1 not open well before its deadline");
    if (!syms[si0].res_seen || syms[si0].ok) fail("symbol 0 not answered ok=0 at its deadline on the idle ring");
    if (ring_state[0] != RING_IDLE) fail("ring 0 not idle before the abort");
    n_wr = ddr.n_wr;
    n_res_before = n_res;
    n_evt_before = n_evt_late + n_evt_invalid + n_evt_missing + n_evt_bus;
    t_abort = cyc;
    ring_abort[0] <= 1'b1;
    @(posedge clk);
    ring_abort[0] <= 1'b0;
    repeat (500) @(posedge clk);
    if (ring_state[0] != RING_IDLE) fail($sformatf("ring 0 state %0d after an abort of the idle ring", ring_state[0]));
    if (ddr.n_wr != n_wr) fail($sformatf("%0d status writes after an abort of the idle ring", ddr.n_wr - n_wr));
    if (n_res != n_res_before || syms[si1].res_seen) fail("abort of the idle ring gave a symbol result");
    if (n_evt_late + n_evt_invalid + n_evt_missing + n_evt_bus != n_evt_before)
      fail("abort of the idle ring raised an event");
    if (n_stop_pulses[0] != 0) fail("o_ring_stop pulsed for the idle ring");
    $display("tb_dma: abort of the idle ring in cycle %0d, symbol 1 open, deadline %0d", t_abort, syms[si1].dl);

    // enable and doorbell before symbol 1's deadline
    // driven at the negedge, so the posting process clears the doorbell only after the DUT took it
    @(negedge clk);
    ring_en[0] <= 1'b1;
    ring_tail_wr[0] <= 1'b1;
    ring_tail[0] <= RING_IDX_W'(sw_tail[0]);
    @(posedge clk);
    @(posedge clk);
    @(posedge clk);
    if (ring_state[0] != RING_RUNNING) fail("ring 0 not running after its enable edge");
    wait_quiet(longint'(n_sym + 4) * PERIOD + 200000);

    // descriptor 0 is late after the restart, symbols 1 to 5 served
    model_carrier(0, 1, 0);
    for (int k = 1; k < n_sym; k++) if (!syms[car_syms[0][k]].ok) fail($sformatf("symbol %0d not served", k));
    foreach (car_descs[0][i]) if (!descs[car_descs[0][i]].retired) fail("descriptor not retired");

    // cleared enable of the running ring: one stop pulse, and none for an
    // abort that follows while the ring is aborting
    if (ring_state[0] != RING_RUNNING) fail("ring 0 not running before the enable is cleared");
    ring_en[0] <= 1'b0;
    @(posedge clk);
    ring_abort[0] <= 1'b1;
    @(posedge clk);
    ring_abort[0] <= 1'b0;
    $display("tb_dma: abort pulse with ring 0 in state %0d after its enable was cleared", ring_state[0]);
    repeat (3) @(posedge clk);
    if (ring_state[0] == RING_RUNNING) fail("ring 0 still running after its enable was cleared");
    while (ring_state[0] != RING_IDLE && cyc < watchdog - 10) @(posedge clk);
    if (n_stop_pulses[0] != 1) fail($sformatf("%0d stop pulses for the cleared enable", n_stop_pulses[0]));

    // flush of the running ring: no stop pulse
    ring_en[0] <= 1'b1;
    repeat (3) @(posedge clk);
    if (ring_state[0] != RING_RUNNING) fail("ring 0 not running before the flush");
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    repeat (3) @(posedge clk);
    while ((busy || ring_state[0] != RING_IDLE) && cyc < watchdog - 10) @(posedge clk);
    repeat (20) @(posedge clk);
    if (ring_state[0] != RING_IDLE) fail("ring 0 not idle after the flush");
    if (n_stop_pulses[0] != 1) fail($sformatf("%0d stop pulses after the flush, expected 1", n_stop_pulses[0]));
  endtask

  // RELOCK FLUSH
  int n_old_syms;
  int n_old_descs[2];

  task automatic run_flush(longint t0, bit early);
    longint t_flush;
    ddr.lat_min = 400;
    // descriptors posted 5,000 cycles before their symbols arrive sit fetched and unmatched
    early_fixed = LOOKAHEAD + 5000 - GRID_LEAD - int'(desc_lead);
    build_traffic(t0);
    while (cyc < syms[car_syms[0][5]].t - LOOKAHEAD - 1000) @(posedge clk);
    flush <= 1'b1;
    sched_abort = '{1, 1};
    @(posedge clk);
    flush <= 1'b0;
    n_old_syms = syms.size();
    for (int c = 0; c < N_CAR; c++) n_old_descs[c] = car_descs[c].size();
    foreach (syms[i]) if (syms[i].sent) syms[i].skip = 1'b1;
    foreach (syms[i]) if (!syms[i].sent) syms[i].skip = 1'b1;
    // symbols not yet sent are dropped by the scheduler on a relock
    for (int c = 0; c < N_CAR; c++) begin
      send_ptr[c] = car_syms[c].size();
      post_q[c].delete();
    end
    if (early) begin
      // software re-enables both rings and posts new descriptors during the drain
      ring_en <= '0;
      @(posedge clk);
      ring_en <= '1;
      fresh_build(cyc + LOOKAHEAD + 30000, 1);
    end
    repeat (3) @(posedge clk);
    if (!busy) fail("busy low right after the flush");
    t_flush = cyc;
    while (busy && cyc < t_flush + 25000) begin
      @(posedge clk);
      if (busy && (ring_state[0] == RING_RUNNING || ring_state[1] == RING_RUNNING))
        fail("ring running during the flush drain");
    end
    if (busy) fail("flush drain did not end within 25,000 cycles");
    foreach (syms[i]) if (syms[i].sent && i >= n_old_syms) fail("new symbol sent during the drain");
    $display("tb_dma: flush drain took %0d cycles", cyc - t_flush + 3);
    sched_abort = '{0, 0};
    if (early) begin
      repeat (3) @(posedge clk);
      if (ring_state[0] != RING_RUNNING || ring_state[1] != RING_RUNNING)
        fail("enable edge seen during the flush drain not taken after it");
    end else if (ring_state[0] != RING_IDLE || ring_state[1] != RING_IDLE) begin
      fail("rings not idle after flush");
    end
    begin
      int n_aborted;
      n_aborted = 0;
      foreach (descs[i]) if (descs[i].status_ok && (descs[i].status & 255) == DSTAT_ABORTED) n_aborted++;
      if (n_aborted == 0) fail("no descriptor got status aborted at the flush");
      $display("tb_dma: flush gave %0d descriptors status aborted", n_aborted);
    end
    foreach (descs[i]) if (descs[i].posted && !descs[i].retired && descs[i].status_ok) fail("status without retire");
    repeat (20) @(posedge clk);
    // every slot is free again: a fresh scenario runs after re-enabling
    if (!early) begin
      ring_en <= '0;
      @(posedge clk);
      ring_en <= '1;
      @(posedge clk);
      fresh_build(cyc + LOOKAHEAD + 3000, 0);
    end
    fresh_check();
  endtask

  task automatic fresh_build(longint t0, bit post_now);
    sfn_start = 500;
    for (int c = 0; c < N_CAR; c++) begin
      int base;
      base = car_syms[c].size();
      build_symbols(c, 6, t0 + c * car_offset, 0);
      for (int k = base; k < car_syms[c].size(); k++) begin
        void'(add_desc(c, car_syms[c][k], post_now ? cyc + 1 : syms[car_syms[c][k]].dl - 2000, 0,
                       0, 0, 0));
      end
    end
  endtask

  task automatic fresh_check();
    wait_quiet(10 * PERIOD + 100000);
    // old descriptors still in the ring come back late after the restart
    for (int c = 0; c < N_CAR; c++) begin
      int oldest_new;
      oldest_new = 0;
      foreach (car_syms[c][k]) if (car_syms[c][k] >= n_old_syms && oldest_new == 0) oldest_new = k;
      model_carrier(c, oldest_new, first_unretired(c, n_old_descs[c]));
    end
  endtask

  function automatic int first_unretired(int c, int n_old);
    for (int i = 0; i < n_old; i++) if (!descs[car_descs[c][i]].status_ok) return i;
    return n_old;
  endfunction

  // RESET IN MID-TRAFFIC, THEN A FRESH START
  task automatic run_reset(longint t0);
    ddr.lat_min = 300;
    early_max = 3000;
    build_traffic(t0);
    while (cyc < syms[car_syms[1][3]].dl - 4000) @(posedge clk);
    while (ddr.rd_out < 3 && cyc < syms[car_syms[1][3]].dl + 30000) @(posedge clk);
    if (ddr.rd_out == 0) fail("no read in flight at the reset");
    $display("tb_dma: reset at cycle %0d with %0d reads in flight", cyc, ddr.rd_out);
    rst_n <= 1'b0;
    ring_en <= '0;
    repeat (3) @(posedge clk);
    reset_model();
    rst_n <= 1'b1;
    // first cycle after reset: a doorbell and a symbol are presented at once
    build_symbols(0, 6, cyc + LOOKAHEAD + 40, 0);
    build_symbols(1, 6, cyc + LOOKAHEAD + 40 + car_offset, 0);
    for (int c = 0; c < N_CAR; c++) begin
      foreach (car_syms[c][k]) void'(add_desc(c, car_syms[c][k], cyc + 1, 0, 0, 0, 0));
    end
    ring_en <= '1;
    wait_quiet(10 * PERIOD + 100000);
    check_model();
  endtask

  task automatic finish_checks();
    int n_sym_ok;
    int exp_bus;
    n_sym_ok = 0;
    foreach (syms[i]) if (syms[i].ok) n_sym_ok++;
    if (ddr.n_errors != 0) fail($sformatf("%0d bus protocol errors", ddr.n_errors));
    if (busy || work_busy) fail("DMA still busy at the end");
    if (test != "abort" && test != "flush" && test != "flush_early") begin
      if (n_evt_late != m_late) fail($sformatf("late_desc events %0d, model %0d", n_evt_late, m_late));
      if (n_evt_invalid != m_invalid)
        fail($sformatf("invalid_desc events %0d, model %0d", n_evt_invalid, m_invalid));
      if (n_evt_missing != m_missing)
        fail($sformatf("missing_desc events %0d, model %0d", n_evt_missing, m_missing));
    end
    exp_bus = ddr.n_err_desc + n_grid_err + ddr.n_err_wr;
    if (test == "errors" || test == "random" || test == "basic" || test == "deadline" || test == "reuse" ||
        test == "gridlate" ||
        test == "full" || test == "full_max") begin
      if (n_evt_bus != exp_bus) fail($sformatf("bus_err events %0d, expected %0d", n_evt_bus, exp_bus));
      for (int s = 0; s < N_STREAM; s++)
        for (int q = 0; q < 4; q++)
          if (grid_err_expected[s][q] && job_sym[s][q] >= 0) fail("injected grid error not reported");
    end
    if (test == "full" || test == "full_max") begin
      if (n_grid_late != 0) fail($sformatf("%0d grid-late jobs at full load", n_grid_late));
      if (n_done != 8 * n_sym) fail($sformatf("%0d grids done, expected %0d", n_done, 8 * n_sym));
    end
    if (test == "gridlate" && n_grid_late == 0) fail("no grid was late");
    if (abort_nozero && n_grid_late != 0) fail($sformatf("%0d grid-late jobs after the aborts", n_grid_late));
    // read errors end a job without any zero or IFFT read, so its slot must come back by itself
    if (test == "basic" || test == "reuse" || test == "deadline" || test == "errors") begin
      if (n_grid_late != 0 || n_start_late != 0) fail("late jobs in a relaxed test");
    end
    $display("tb_dma: test %s, desc_lead %0d, %0d symbols (%0d ok), %0d descriptors, %0d grids done",
             test, desc_lead, syms.size(), n_sym_ok, descs.size(), n_done);
    $display("tb_dma: events late %0d invalid %0d missing %0d bus %0d; grid late %0d, start late %0d",
             n_evt_late, n_evt_invalid, n_evt_missing, n_evt_bus, n_grid_late, n_start_late);
    $display("tb_dma: AR %0d (grid %0d, desc %0d), max reads out %0d (grid %0d), desc AR at 7 grid out %0d",
             ddr.n_ar, ddr.n_ar_grid, ddr.n_ar_desc, ddr.max_rd_out, ddr.max_grid_out,
             ddr.n_desc_at_full);
    $display("tb_dma: writes %0d (max out %0d), errors injected grid %0d desc %0d write %0d",
             ddr.n_wr, ddr.max_wr_out, ddr.n_err_grid, ddr.n_err_desc, ddr.n_err_wr);
    $display("tb_dma: %0d grids delivered just before their zero", n_done_race);
    $display("tb_dma: running rings stopped %0d and %0d times, o_ring_stop pulses %0d and %0d", n_stops[0],
             n_stops[1], n_stop_pulses[0], n_stop_pulses[1]);
    if (n_stop_pulses[0] != n_stops[0] || n_stop_pulses[1] != n_stops[1]) fail("stops and stop pulses differ");
    if (test == "abort" && n_stops[0] != 3) fail($sformatf("%0d stops of running ring 0, the abort test makes 3", n_stops[0]));
    if (test == "abort_idle" && n_stops[0] != 1) fail($sformatf("%0d stops of running ring 0, expected 1", n_stops[0]));
    $display("tb_dma: worst grid margin before T - GRID_LEAD %0d cycles, %0d cycles run", worst_margin, cyc);
    if (n_errors == 0) $display("RESULT: PASS");
    else $fatal(1, "tb_dma: %0d errors", n_errors);
    $finish;
  endtask

endmodule
