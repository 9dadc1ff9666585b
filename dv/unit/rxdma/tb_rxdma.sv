`timescale 1ns / 1ps

// Unit testbench of tba_rxpack and tba_rxdma: jobs from a pool model to slot rings in an AXI4 memory model.
module tb_rxdma;
  import tba_pkg::*;
  import tba_rx_pkg::*;

  localparam longint REGION = 64'h10_0000_0000;  // ring r lives in region r + 1
  localparam int LAT_MAX = 983;  // 2 us

  typedef class slot_c;

  // JOB RECORD
  class job_c;
    int           id;
    rx_job_t      job;
    int           ring;
    int           ant;
    int           n_bins;
    int           n_pages;     // pages holding the bins, the FFT has returned the others
    int           vals[$];     // wanted bins in read order, Q in [31:16]
    byte unsigned bytes[$];    // block data before padding
    int           beats;
    bit           pack_sat;
    int           n_sat_rb;
    int           rd_idx;
    int           page_last_k[8];
    longint       last_rd[8];
    bit           freed[8];
    int           n_freed;
    longint       reads_end;
    bit           discard;
    slot_c        slot;
  endclass

  // SLOT RECORD
  class slot_c;
    int          id;
    int          ring;
    job_c        jobs[4];
    bit          done[4];
    bit          accepted;
    int          idx;
    longint      addr;
    int          dbytes;
    int          dpad;
    bit          buserr[4];
    int          data_aw;
    int          data_b;
    bit          hdr_aw;
    bit          beat_ok[int];  // beats written, by offset / 16
  endclass

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int    n_errors;
  string test_name;

  function automatic void fail(string msg);
    n_errors++;
    if (n_errors <= 30) $error("[%0d] %s", cycle, msg);
  endfunction

  // DUT SIGNALS
  logic                                  done_valid;
  rx_job_t                               done_job;
  logic                                  pk_done_ready;
  logic                                  pk_rd_en;
  logic [RX_PAGE_W-1:0]                  pk_rd_page;
  logic [7:0]                            pk_rd_addr;
  logic                                  pool_rd_valid;
  cplx16_t                               pool_rd_data;
  logic                                  pk_free_valid;
  logic [RX_PAGE_W-1:0]                  pk_free_page;
  logic                                  pk_blk_valid;
  rx_blk_t                               pk_blk;
  logic                                  pk_blk_ready;
  logic                                  pk_beat_valid;
  logic [AXI_DATA_W-1:0]                 pk_beat_data;
  logic                                  pk_beat_sat;
  logic                                  pk_beat_ready;
  logic                                  pk_busy;
  rx_evt_t                               pk_evt;

  logic                                  src_direct;
  logic                                  d_blk_valid;
  rx_blk_t                               d_blk;
  logic                                  d_beat_valid;
  logic [AXI_DATA_W-1:0]                 d_beat_data;
  logic                                  d_beat_sat;

  logic                                  flush;
  logic                                  dma_blk_valid;
  rx_blk_t                               dma_blk;
  logic                                  dma_blk_ready;
  logic                                  dma_beat_valid;
  logic [AXI_DATA_W-1:0]                 dma_beat_data;
  logic                                  dma_beat_sat;
  logic                                  dma_beat_ready;
  rx_ring_cfg_t [N_RING-1:0]             ring_cfg;
  logic [N_RING-1:0]                     ring_run;
  logic [N_RING-1:0]                     ring_clr;
  logic [N_RING-1:0][RX_RING_IDX_W-1:0]  ring_cons;
  logic [N_RING-1:0][RX_RING_IDX_W-1:0]  ring_prod;
  logic [N_RING-1:0][1:0]                ring_state;
  logic [N_RING-1:0][RX_RING_IDX_W-1:0]  ring_err_slot;
  logic [N_RING-1:0][31:0]               ring_seq;
  rx_slot_evt_t                          slot_evt;
  logic                                  dma_busy;
  rx_evt_t                               dma_evt;

  logic                                  awvalid;
  logic                                  awready;
  logic [AXI_ADDR_W-1:0]                 awaddr;
  logic [7:0]                            awlen;
  logic [2:0]                            awsize;
  logic [1:0]                            awburst;
  logic [AXI_ID_W-1:0]                   awid;
  logic [3:0]                            awcache;
  logic [2:0]                            awprot;
  logic                                  wvalid;
  logic                                  wready;
  logic [AXI_DATA_W-1:0]                 wdata;
  logic [AXI_STRB_W-1:0]                 wstrb;
  logic                                  wlast;
  logic                                  bvalid;
  logic                                  bready;
  logic [1:0]                            bresp;
  logic [AXI_ID_W-1:0]                   bid;

  // DIRECT SOURCE MUX
  assign dma_blk_valid  = src_direct ? d_blk_valid : pk_blk_valid;
  assign dma_blk        = src_direct ? d_blk : pk_blk;
  assign pk_blk_ready   = !src_direct && dma_blk_ready;
  assign dma_beat_valid = src_direct ? d_beat_valid : pk_beat_valid;
  assign dma_beat_data  = src_direct ? d_beat_data : pk_beat_data;
  assign dma_beat_sat   = src_direct ? d_beat_sat : pk_beat_sat;
  assign pk_beat_ready  = !src_direct && dma_beat_ready;

  tba_rxpack u_pack (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_done_valid (done_valid),
      .i_done       (done_job),
      .o_done_ready (pk_done_ready),
      .o_rd_en      (pk_rd_en),
      .o_rd_page    (pk_rd_page),
      .o_rd_addr    (pk_rd_addr),
      .i_rd_valid   (pool_rd_valid),
      .i_rd_data    (pool_rd_data),
      .o_free_valid (pk_free_valid),
      .o_free_page  (pk_free_page),
      .o_blk_valid  (pk_blk_valid),
      .o_blk        (pk_blk),
      .i_blk_ready  (pk_blk_ready),
      .o_beat_valid (pk_beat_valid),
      .o_beat_data  (pk_beat_data),
      .o_beat_sat   (pk_beat_sat),
      .i_beat_ready (pk_beat_ready),
      .o_busy       (pk_busy),
      .o_evt        (pk_evt)
  );

  tba_rxdma u_dma (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_flush         (flush),
      .i_blk_valid     (dma_blk_valid),
      .i_blk           (dma_blk),
      .o_blk_ready     (dma_blk_ready),
      .i_beat_valid    (dma_beat_valid),
      .i_beat_data     (dma_beat_data),
      .i_beat_sat      (dma_beat_sat),
      .o_beat_ready    (dma_beat_ready),
      .i_ring_cfg      (ring_cfg),
      .i_ring_run      (ring_run),
      .i_ring_clr      (ring_clr),
      .i_ring_cons     (ring_cons),
      .o_ring_prod     (ring_prod),
      .o_ring_state    (ring_state),
      .o_ring_err_slot (ring_err_slot),
      .o_ring_seq      (ring_seq),
      .o_axi_awvalid   (awvalid),
      .i_axi_awready   (awready),
      .o_axi_awaddr    (awaddr),
      .o_axi_awlen     (awlen),
      .o_axi_awsize    (awsize),
      .o_axi_awburst   (awburst),
      .o_axi_awid      (awid),
      .o_axi_awcache   (awcache),
      .o_axi_awprot    (awprot),
      .o_axi_wvalid    (wvalid),
      .i_axi_wready    (wready),
      .o_axi_wdata     (wdata),
      .o_axi_wstrb     (wstrb),
      .o_axi_wlast     (wlast),
      .i_axi_bvalid    (bvalid),
      .o_axi_bready    (bready),
      .i_axi_bresp     (bresp),
      .i_axi_bid       (bid),
      .o_slot_evt      (slot_evt),
      .o_busy          (dma_busy),
      .o_evt           (dma_evt)
  );

  // REFERENCE BLOCK BYTES

  // Block-floating-point rule of the slot format, written from its text
  function automatic void ref_compress(input int v[24], output int e, output int m[24],
                                       output bit sat);
    sat = 1'b0;
    for (e = 0; e < 8; e++) begin
      bit ok = 1'b1;
      for (int k = 0; k < 24; k++) begin
        m[k] = (e == 0) ? v[k] : ((v[k] + (1 <<< (e - 1))) >>> e);
        if (m[k] < -256 || m[k] > 255) ok = 1'b0;
      end
      if (ok) return;
    end
    e   = 7;
    sat = 1'b1;
    for (int k = 0; k < 24; k++) begin
      m[k] = (v[k] + 64) >>> 7;
      if (m[k] > 255) m[k] = 255;
      if (m[k] < -256) m[k] = -256;
    end
  endfunction

  function automatic void build_bytes(job_c j);
    j.bytes.delete();
    j.pack_sat = 1'b0;
    j.n_sat_rb = 0;
    if (j.job.lost) return;
    if (j.job.comp && !j.job.prach) begin
      for (int rb = 0; rb < j.n_bins / 12; rb++) begin
        int v[24];
        int m[24];
        int e;
        bit sat;
        logic [215:0] field;
        for (int k = 0; k < 12; k++) begin
          v[2*k]   = int'(signed'(j.vals[12*rb+k][15:0]));
          v[2*k+1] = int'(signed'(j.vals[12*rb+k][31:16]));
        end
        ref_compress(v, e, m, sat);
        if (sat) begin
          j.pack_sat = 1'b1;
          j.n_sat_rb++;
        end
        field = '0;
        for (int k = 0; k < 24; k++) field[9*k+:9] = 9'(m[k]);
        j.bytes.push_back(8'(e));
        for (int b = 0; b < 27; b++) j.bytes.push_back(field[8*b+:8]);
      end
    end else begin
      foreach (j.vals[k]) for (int b = 0; b < 4; b++) j.bytes.push_back(j.vals[k][8*b+:8]);
    end
    j.beats = (j.bytes.size() + 15) / 16;
  endfunction

  // The FFT leaves wanted bin k at position k of the job's pages
  function automatic int pos_of(job_c j, int k);
    return k;
  endfunction

  // One wanted bin: rails, exponent boundaries, or a random level per RB
  function automatic int rand_val(int level);
    int edge_vals[12] = '{255, 256, -256, -257, 511, 512, 1023, -1025, 32767, -32768, 32703, 32704};
    case (level)
      0: return 0;
      1: return $signed($urandom_range(511)) - 256;
      2: return $signed($urandom_range(8191)) - 4096;
      3: return $signed($urandom_range(65535)) - 32768;
      default: return edge_vals[$urandom_range(11)];
    endcase
  endfunction

  int next_job_id;

  function automatic job_c make_job(int ring, int ant, int sfn, int sf, int sym, int n_rb,
                                    bit comp, bit cp_ext, bit last_of_sf, int fmt, bit lost,
                                    int sat_pct);
    job_c j = new();
    int level;
    j.id = next_job_id++;
    j.ring = ring;
    j.ant = ant;
    j.job = '0;
    j.job.prach = (ring >= 2);
    j.job.lost = lost;
    j.job.sat = !lost && ($urandom_range(99) < sat_pct);
    j.job.stream = STREAM_W'(2 * ant + (ring % 2));
    j.job.sfn = 10'(sfn);
    j.job.subframe = 4'(sf);
    j.job.symbol = 4'(sym);
    j.job.cp_ext = cp_ext;
    j.job.n_rb = j.job.prach ? RB_W'(fmt) : RB_W'(n_rb);
    j.job.comp = comp;
    j.job.fft_shift = 11'($urandom);
    j.job.last_of_sf = last_of_sf;
    if (j.job.prach) begin
      j.n_bins = (fmt == 4) ? 139 : 839;
    end else begin
      j.n_bins = 12 * n_rb;
    end
    for (int p = 0; p < 8; p++) j.page_last_k[p] = -1;
    if (lost) j.n_bins = 0;
    j.n_pages = (j.n_bins + 255) / 256;
    for (int k = 0; k < j.n_bins; k++) begin
      int vi;
      int vq;
      if (k % 12 == 0) level = $urandom_range(4);
      vi = rand_val(level);
      vq = rand_val(level);
      j.vals.push_back({16'(vq), 16'(vi)});
      j.page_last_k[pos_of(j, k) / 256] = k;
    end
    build_bytes(j);
    if (lost) j.beats = 0;
    return j;
  endfunction

  // Padded data bytes of a slot from its first job
  function automatic int slot_dbytes(job_c j);
    if (j.job.prach) return (j.job.n_rb[2:0] == 3'd4) ? 4 * 139 : 4 * 839;
    return j.job.comp ? 28 * int'(j.job.n_rb) : 48 * int'(j.job.n_rb);
  endfunction

  // RING REFERENCE
  int             prod_m[N_RING];
  int             cons_m[N_RING];
  int unsigned    seq_m[N_RING];
  int             err_slot_m[N_RING];
  rx_ring_state_e state_m[N_RING];
  bit             flush_m;
  slot_c          cur[N_RING];
  slot_c          fill[N_RING];
  slot_c          pend[N_RING][$];
  slot_c          abandoned[$];
  bit             hdr_err_next[N_RING];
  rx_slot_evt_t   sevt_exp;      // expected in the next cycle
  bit             err_state_chk[N_RING];
  int             next_slot_id;

  // expected and seen event counts
  int exp_full, exp_size, exp_buserr, exp_sat;
  int n_full, n_size, n_buserr, n_sat;
  int n_pub, n_discard, n_abandon, n_hdr_err, n_data_err, n_split_4k, max_out, n_w_early;
  int n_pub_ring[N_RING];
  int n_pub_flush;

  function automatic bit ring_full_m(int r);
    return ((prod_m[r] + 1) % int'(ring_cfg[r].slots)) == cons_m[r];
  endfunction

  function automatic void resolve(int r);
    while (cur[r] == null && pend[r].size() != 0) begin
      slot_c s = pend[r].pop_front();
      int bs = int'(ring_cfg[r].block_stride);
      int ss = int'(ring_cfg[r].slot_stride);
      if (state_m[r] != RXR_RUNNING) begin
        n_discard++;
      end else if (ring_full_m(r)) begin
        exp_full++;
        n_discard++;
      end else if (s.dpad > bs || 64 + 3 * bs + s.dpad > ss) begin
        exp_size++;
        n_discard++;
      end else begin
        s.accepted = 1'b1;
        s.idx = prod_m[r];
        s.addr = longint'(ring_cfg[r].base) + longint'(prod_m[r]) * ss;
        cur[r] = s;
      end
    end
    if (cur[r] == null && state_m[r] == RXR_STOPPING) state_m[r] = RXR_STOPPED;
  endfunction

  function automatic void blk_arrived(job_c j);
    int r = j.ring;
    slot_c s;
    if (flush_m) begin
      j.discard = 1'b1;
      return;
    end
    if (j.ant == 0) begin
      if (fill[r] != null) fail($sformatf("ring %0d: new slot before antenna 3", r));
      s = new();
      s.id = next_slot_id++;
      s.ring = r;
      s.dbytes = slot_dbytes(j);
      s.dpad = (s.dbytes + 15) / 16 * 16;
      fill[r] = s;
      pend[r].push_back(s);
    end else begin
      s = fill[r];
      if (s == null) begin
        j.discard = 1'b1;
        return;
      end
    end
    s.jobs[j.ant] = j;
    j.slot = s;
    if (j.ant == 3) fill[r] = null;
    if (j.ant == 0) resolve(r);
  endfunction

  function automatic void apply_flush();
    flush_m = 1'b1;
    for (int r = 0; r < N_RING; r++) begin
      fill[r] = null;
      pend[r].delete();
      if (cur[r] != null && !(cur[r].done[0] && cur[r].done[1] && cur[r].done[2] && cur[r].done[3]))
      begin
        abandoned.push_back(cur[r]);
        n_abandon++;
        cur[r] = null;
        resolve(r);
      end
    end
  endfunction

  // Header beat k of a slot, from the header table
  function automatic logic [127:0] exp_hdr_beat(slot_c s, int k);
    logic [15:0][31:0] w;
    job_c j0 = s.jobs[0];
    w = '0;
    w[0] = {11'd0, j0.job.cp_ext, j0.job.prach, j0.job.stream[0], j0.job.symbol, j0.job.subframe,
            j0.job.sfn};
    w[1] = {23'd0, j0.job.comp && !j0.job.prach, 1'b0,
            j0.job.prach ? {4'd0, j0.job.n_rb[2:0]} : j0.job.n_rb};
    for (int a = 0; a < 4; a++) begin
      job_c j = s.jobs[a];
      w[2][8*a+:8] = {5'd0, s.buserr[a], j.job.sat || j.pack_sat, j.job.lost};
    end
    w[3] = seq_m[s.ring];
    w[4] = 32'(s.dbytes);
    return {w[4*k+3], w[4*k+2], w[4*k+1], w[4*k]};
  endfunction

  function automatic void publish(slot_c s);
    int r = s.ring;
    int bs = int'(ring_cfg[r].block_stride);
    for (int k = 0; k < 4; k++) if (!s.beat_ok.exists(k)) fail($sformatf("slot %0d: header beat %0d missing", s.id, k));
    for (int a = 0; a < 4; a++) begin
      job_c j = s.jobs[a];
      if (!j.job.lost && !s.buserr[a]) begin
        for (int b = 0; b < j.beats; b++) begin
          if (!s.beat_ok.exists((64 + a * bs) / 16 + b)) begin
            fail($sformatf("slot %0d ring %0d antenna %0d: beat %0d not written", s.id, r, a, b));
            break;
          end
        end
      end
    end
    prod_m[r] = (prod_m[r] + 1) % int'(ring_cfg[r].slots);
    seq_m[r]++;
    if (!s.jobs[0].job.prach && s.jobs[0].job.last_of_sf) sevt_exp.sf_done[r%2] = 1'b1;
    if (s.jobs[0].job.prach) sevt_exp.prach_slot = 1'b1;
    n_pub++;
    n_pub_ring[r]++;
    if (flush_m) n_pub_flush++;
    cur[r] = null;
    resolve(r);
  endfunction

  function automatic void ring_error(slot_c s);
    int r = s.ring;
    state_m[r] = RXR_ERROR;
    err_slot_m[r] = s.idx;
    sevt_exp.ring_err[r] = 1'b1;
    err_state_chk[r] = 1'b1;
    n_hdr_err++;
    cur[r] = null;
    resolve(r);
  endfunction

  // Slot that holds an address: in progress or abandoned
  function automatic slot_c find_slot(longint addr);
    slot_c hit;
    hit = null;
    for (int r = 0; r < N_RING; r++) begin
      if (cur[r] != null && addr >= cur[r].addr &&
          addr < cur[r].addr + longint'(ring_cfg[r].slot_stride))
        hit = cur[r];
    end
    foreach (abandoned[i]) begin
      slot_c s = abandoned[i];
      if (addr >= s.addr && addr < s.addr + longint'(ring_cfg[s.ring].slot_stride)) hit = s;
    end
    return hit;
  endfunction

  // Every written beat against the reference image
  function automatic void check_beat(slot_c s, longint addr, logic [127:0] data, bit hdr);
    int off = int'(addr - s.addr);
    int bs = int'(ring_cfg[s.ring].block_stride);
    if (hdr) begin
      logic [127:0] e = exp_hdr_beat(s, off / 16);
      if (data !== e) fail($sformatf("slot %0d ring %0d header beat %0d: %h, expected %h", s.id, s.ring, off / 16, data, e));
    end else begin
      int a = (off - 64) / bs;
      int j0 = (off - 64) % bs;
      job_c j = s.jobs[a];
      for (int b = 0; b < 16; b++) begin
        byte unsigned e = (j0 + b < j.bytes.size()) ? j.bytes[j0+b] : 8'd0;
        if (data[8*b+:8] !== e) begin
          fail($sformatf("slot %0d ring %0d antenna %0d byte %0d: %h, expected %h", s.id, s.ring, a, j0 + b, data[8*b+:8], e));
          break;
        end
      end
    end
    s.beat_ok[off/16] = 1'b1;
  endfunction

  // POOL MODEL AND PAGE BOOKKEEPING
  logic [31:0] pool_mem[RX_N_PAGE][256];
  int          free_pages[$];
  logic [3:0]  pool_v;
  logic [3:0][31:0] pool_d;
  job_c        rd_q[$];     // jobs taken by the packer, reads in order
  job_c        free_q[$];   // jobs with pages not yet freed
  job_c        blk_q[$];    // blocks the packer will send, in order
  job_c        direct_q[$];

  assign pool_rd_valid = pool_v[3];
  assign pool_rd_data  = pool_d[3];

  function automatic void pool_reset();
    free_pages.delete();
    for (int p = 0; p < RX_N_PAGE; p++) free_pages.push_back(p);
    rd_q.delete();
    free_q.delete();
    blk_q.delete();
    direct_q.delete();
  endfunction

  // Page fields past the job's own pages name pages the FFT gave back, which may be anyone's now
  function automatic void alloc_pages(job_c j);
    for (int p = 0; p < PAGES_PER_SYM; p++) begin
      int k;
      if (p >= j.n_pages) begin
        j.job.pages[p] = RX_PAGE_W'($urandom_range(RX_N_PAGE - 1));
        continue;
      end
      k = $urandom_range(free_pages.size() - 1);
      j.job.pages[p] = RX_PAGE_W'(free_pages[k]);
      free_pages.delete(k);
      for (int w = 0; w < 256; w++) pool_mem[j.job.pages[p]][w] = $urandom;
    end
    for (int k = 0; k < j.n_bins; k++) begin
      int pos = pos_of(j, k);
      pool_mem[j.job.pages[pos/256]][pos%256] = j.vals[k];
    end
  endfunction

  // JOB FEEDER
  job_c feed_q[$];
  job_c feed_cur;
  bit   done_taken;

  initial begin
    done_valid = 1'b0;
    done_job   = '0;
    feed_cur   = null;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        done_valid = 1'b0;
        feed_cur = null;
        done_taken = 1'b0;
      end else begin
        if (done_taken) begin
          done_taken = 1'b0;
          done_valid = 1'b0;
          feed_cur = null;
        end
        if (feed_cur == null && feed_q.size() != 0) begin
          automatic job_c j = feed_q[0];
          if (j.job.lost || free_pages.size() >= j.n_pages) begin
            void'(feed_q.pop_front());
            if (!j.job.lost) alloc_pages(j);
            feed_cur   = j;
            done_valid = 1'b1;
            done_job   = j.job;
          end
        end
      end
    end
  end

  // DIRECT BLOCK SOURCE
  int blk_seen_id;
  bit beat_taken;

  task automatic direct_block(job_c j, bit first_cycle);
    if (!first_cycle) @(negedge clk);
    direct_q.push_back(j);
    d_blk_valid = 1'b1;
    d_blk.job = j.job;
    d_blk.beats = 13'(j.beats);
    do @(negedge clk); while (blk_seen_id != j.id);
    d_blk_valid = 1'b0;
    for (int b = 0; b < j.beats; b++) begin
      while ($urandom_range(3) == 0) begin
        d_beat_valid = 1'b0;
        @(negedge clk);
      end
      d_beat_valid = 1'b1;
      for (int k = 0; k < 16; k++) d_beat_data[8*k+:8] = (16 * b + k < j.bytes.size()) ? j.bytes[16*b+k] : 8'd0;
      d_beat_sat = (b == j.beats - 1) && j.pack_sat;
      do @(negedge clk); while (!beat_taken);
    end
    d_beat_valid = 1'b0;
  endtask

  // MONITOR, POOL AND AXI SLAVE
  typedef struct {
    longint addr;
    int     len;
    bit     err;
    bit     hdr;
    int     ant;
    slot_c  slot;
  } aw_t;

  typedef struct {
    logic [127:0] data;
    bit           last;
  } wb_t;

  typedef struct {
    longint t;
    logic [1:0] resp;
    bit     hdr;
    bit     err;
    int     ant;
    slot_c  slot;
  } b_t;

  aw_t aw_q[$];
  wb_t wb_q[$];
  b_t  b_q[$];
  int  out_cnt;
  int  w_lasts;
  longint last_b_t;
  int  aw_stall_pct, w_stall_pct, lat_min, lat_max, lat_long_pct, data_err_pct;
  bit  hdr_slverr;        // header errors answered SLVERR only
  int  n_aw_ring[N_RING]; // bursts by ring region

  job_c   in_job;
  int     in_beat;
  bit     safe_mid;
  bit     next_ends_burst;  // the next beat of the block closes a burst
  bit     beat_closed_burst;
  int     n_flush_burst;
  bit     burst_end_at[int];
  int     pack_taken;

  // Beats that close a burst of a kept block: 64 beats, the block's end or a 4 KiB line
  function automatic void mark_bursts(job_c j);
    slot_c  s = j.slot;
    longint addr;
    int     left;
    int     k = 0;
    burst_end_at.delete();
    if (s == null || !s.accepted || j.discard) return;
    addr = s.addr + 64 + longint'(j.ant) * longint'(ring_cfg[s.ring].block_stride);
    left = j.beats;
    while (left > 0) begin
      int len = 64;
      if (left < len) len = left;
      if (256 - int'((addr % 4096) / 16) < len) len = 256 - int'((addr % 4096) / 16);
      k += len;
      left -= len;
      addr += 16 * len;
      burst_end_at[k-1] = 1'b1;
    end
  endfunction

  function automatic void block_done(job_c j);
    if (j.slot != null && !j.discard) j.slot.done[j.ant] = 1'b1;
  endfunction

  function automatic void slave_reset();
    aw_q.delete();
    wb_q.delete();
    b_q.delete();
    out_cnt = 0;
    w_lasts = 0;
    last_b_t = 0;
  endfunction

  function automatic void model_reset();
    for (int r = 0; r < N_RING; r++) begin
      prod_m[r] = 0;
      cons_m[r] = 0;
      seq_m[r] = 0;
      err_slot_m[r] = 0;
      state_m[r] = RXR_STOPPED;
      cur[r] = null;
      fill[r] = null;
      pend[r].delete();
      hdr_err_next[r] = 1'b0;
      err_state_chk[r] = 1'b0;
    end
    abandoned.delete();
    flush_m = 1'b0;
    sevt_exp = '0;
    in_job = null;
    exp_full = 0;
    exp_size = 0;
    exp_buserr = 0;
    exp_sat = 0;
    n_full = 0;
    n_size = 0;
    n_buserr = 0;
    n_sat = 0;
    pool_reset();
    slave_reset();
  endfunction

  // Ring outputs against the reference, every cycle
  task automatic check_ring_outputs();
    if (slot_evt !== sevt_exp) fail($sformatf("slot events %b, expected %b", slot_evt, sevt_exp));
    sevt_exp = '0;
    for (int r = 0; r < N_RING; r++) begin
      if (int'(ring_prod[r]) != prod_m[r]) fail($sformatf("ring %0d PROD %0d, expected %0d", r, ring_prod[r], prod_m[r]));
      if (ring_seq[r] != seq_m[r]) fail($sformatf("ring %0d sequence %0d, expected %0d", r, ring_seq[r], seq_m[r]));
      if (err_state_chk[r]) begin
        err_state_chk[r] = 1'b0;
        if (ring_state[r] != RXR_ERROR) fail($sformatf("ring %0d not in ERROR after a header error", r));
        if (int'(ring_err_slot[r]) != err_slot_m[r]) fail($sformatf("ring %0d error slot %0d, expected %0d", r, ring_err_slot[r], err_slot_m[r]));
      end
    end
  endtask

  task automatic mon_packer();
    // jobs into the packer
    if (done_valid && pk_done_ready) begin
      job_c j = feed_cur;
      done_taken = 1'b1;
      pack_taken++;
      blk_q.push_back(j);
      exp_sat += j.n_sat_rb;
      if (!j.job.lost) begin
        rd_q.push_back(j);
        free_q.push_back(j);
      end
    end
    // pool reads, one job at a time in order
    pool_v <= {pool_v[2:0], pk_rd_en};
    pool_d <= {pool_d[2:0], pk_rd_en ? pool_mem[pk_rd_page][pk_rd_addr] : 32'hx};
    if (pk_rd_en) begin
      if (rd_q.size() == 0) begin
        fail("pool read with no job");
      end else begin
        job_c j = rd_q[0];
        int pos = pos_of(j, j.rd_idx);
        int pl = pos / 256;
        if (pk_rd_page !== j.job.pages[pl] || pk_rd_addr !== 8'(pos % 256))
          fail($sformatf("job %0d read %0d: page %0d word %0d, expected page %0d word %0d", j.id, j.rd_idx, pk_rd_page, pk_rd_addr, j.job.pages[pl], pos % 256));
        if (j.freed[pl]) fail($sformatf("job %0d read page %0d after freeing it", j.id, pk_rd_page));
        j.last_rd[pl] = cycle;
        j.rd_idx++;
        if (j.rd_idx == j.n_bins) begin
          j.reads_end = cycle;
          void'(rd_q.pop_front());
        end
      end
    end
    // frees
    if (pk_free_valid) begin
      bit found = 1'b0;
      foreach (free_q[i]) begin
        job_c j = free_q[i];
        for (int p = 0; p < j.n_pages; p++) begin
          if (!found && !j.freed[p] && j.job.pages[p] == pk_free_page) begin
            longint due;
            found = 1'b1;
            // every page holds wanted bins, and goes back in the cycle of its last read
            if (j.page_last_k[p] < 0 || j.rd_idx <= j.page_last_k[p])
              fail($sformatf("job %0d page %0d freed before its last bin", j.id, pk_free_page));
            due = j.last_rd[p];
            if (cycle != due)
              fail($sformatf("job %0d page %0d freed %0d cycles after its last read, expected 0", j.id, pk_free_page,
                             cycle - due));
            j.freed[p] = 1'b1;
            j.n_freed++;
            free_pages.push_back(int'(pk_free_page));
          end
        end
      end
      if (!found) fail($sformatf("page %0d freed by no job", pk_free_page));
      while (free_q.size() != 0 && free_q[0].n_freed == free_q[0].n_pages) void'(free_q.pop_front());
    end
  endtask

  task automatic mon_dma_in();
    beat_taken = 1'b0;
    safe_mid = 1'b0;
    next_ends_burst = 1'b0;
    beat_closed_burst = 1'b0;
    if (dma_blk_valid && dma_blk_ready) begin
      job_c j;
      if (in_job != null) fail("block handed over inside another block");
      if (src_direct) begin
        j = direct_q.pop_front();
      end else if (blk_q.size() == 0) begin
        fail("block with no job in the packer");
        return;
      end else begin
        j = blk_q.pop_front();
      end
      if (dma_blk.job !== j.job) fail($sformatf("job %0d: block record differs from the job", j.id));
      if (int'(dma_blk.beats) != j.beats) fail($sformatf("job %0d: block of %0d beats, expected %0d", j.id, dma_blk.beats, j.beats));
      blk_seen_id = j.id;
      blk_arrived(j);
      if (j.beats == 0) begin
        block_done(j);
      end else begin
        in_job = j;
        in_beat = 0;
        mark_bursts(j);
      end
    end
    if (dma_beat_valid && dma_beat_ready) begin
      beat_taken = 1'b1;
      if (in_job == null) begin
        fail("beat outside a block");
      end else begin
        job_c j = in_job;
        for (int b = 0; b < 16; b++) begin
          byte unsigned e = (16 * in_beat + b < j.bytes.size()) ? j.bytes[16*in_beat+b] : 8'd0;
          if (dma_beat_data[8*b+:8] !== e) begin
            fail($sformatf("job %0d beat %0d byte %0d: %h, expected %h", j.id, in_beat, b, dma_beat_data[8*b+:8], e));
            break;
          end
        end
        if (dma_beat_sat !== ((in_beat == j.beats - 1) && j.pack_sat))
          fail($sformatf("job %0d beat %0d: saturation flag %b", j.id, in_beat, dma_beat_sat));
        beat_closed_burst = burst_end_at.exists(in_beat);
        in_beat++;
        if (j.beats - in_beat >= 4) safe_mid = 1'b1;
        next_ends_burst = burst_end_at.exists(in_beat);
        if (in_beat == j.beats) begin
          block_done(j);
          in_job = null;
        end
      end
    end
  endtask

  task automatic mon_axi();
    // address channel
    if (awvalid && awready) begin
      aw_t   a;
      slot_c s;
      a.addr = longint'(awaddr);
      a.len = int'(awlen) + 1;
      if (a.addr >= REGION && a.addr < REGION * (N_RING + 1)) n_aw_ring[a.addr/REGION-1]++;
      if (awsize != 3'd4 || awburst != 2'b01 || awid != '0 || awcache != 4'b0011 || awprot != 3'd0)
        fail($sformatf("AW attributes size %0d burst %0d id %0d cache %b prot %0d", awsize, awburst, awid, awcache, awprot));
      if (a.len > 64) fail($sformatf("burst of %0d beats", a.len));
      if ((a.addr % 4096) + 16 * a.len > 4096) fail($sformatf("burst at %h of %0d beats crosses 4 KiB", a.addr, a.len));
      if (a.addr % 16 != 0) fail("unaligned burst");
      if ((a.addr % 4096) + 16 * a.len == 4096 && a.len < 64) n_split_4k++;
      out_cnt++;
      if (out_cnt > 8) fail($sformatf("%0d bursts in flight", out_cnt));
      if (out_cnt > max_out) max_out = out_cnt;
      if (w_lasts > aw_q.size()) n_w_early++;
      s = find_slot(a.addr);
      a.slot = s;
      a.err = 1'b0;
      if (s == null) begin
        fail($sformatf("write at %h outside every open slot", a.addr));
      end else begin
        int off = int'(a.addr - s.addr);
        int bs = int'(ring_cfg[s.ring].block_stride);
        a.hdr = (off < 64);
        if (a.hdr) begin
          if (off != 0 || a.len != 4) fail($sformatf("slot %0d header write of %0d beats at offset %0d", s.id, a.len, off));
          if (!(s.done[0] && s.done[1] && s.done[2] && s.done[3]) || s.data_b != s.data_aw)
            fail($sformatf("slot %0d header before its data responses", s.id));
          if (s.ring >= N_RING || cur[s.ring] != s || s.hdr_aw)
            fail($sformatf("header of slot %0d, which is abandoned or has one already", s.id));
          s.hdr_aw = 1'b1;
          if (s.ring < N_RING && cur[s.ring] == s && hdr_err_next[s.ring]) begin
            hdr_err_next[s.ring] = 1'b0;
            a.err = 1'b1;
          end
        end else begin
          a.ant = (off - 64) / bs;
          if (s.hdr_aw) fail($sformatf("slot %0d data write after its header", s.id));
          if (a.ant > 3 || (off - 64) % bs + 16 * a.len > s.dpad || s.jobs[a.ant] == null || s.jobs[a.ant].job.lost)
            fail($sformatf("slot %0d data write at offset %0d of %0d beats outside its blocks", s.id, off, a.len));
          else begin
            s.data_aw++;
            if ($urandom_range(999) < data_err_pct * 10) begin
              a.err = 1'b1;
              s.buserr[a.ant] = 1'b1;
              n_data_err++;
            end
          end
        end
      end
      aw_q.push_back(a);
    end
    // write channel
    if (wvalid && wready) begin
      wb_t w;
      w.data = wdata;
      w.last = wlast;
      if (wstrb !== '1) fail("write strobes not all ones");
      wb_q.push_back(w);
      if (wlast) w_lasts++;
    end
    // bursts with address and all their beats
    while (aw_q.size() != 0 && w_lasts != 0) begin
      aw_t a = aw_q.pop_front();
      b_t  b;
      int  n = 0;
      longint lat;
      while (1) begin
        wb_t w = wb_q.pop_front();
        longint addr = a.addr + 16 * n;
        n++;
        if (a.slot != null && !a.err) begin
          if (a.hdr || !(a.ant > 3 || a.slot.jobs[a.ant] == null)) check_beat(a.slot, addr, w.data, a.hdr);
        end
        if (w.last) break;
      end
      w_lasts--;
      if (n != a.len) fail($sformatf("burst at %h: %0d W beats for length %0d", a.addr, n, a.len));
      lat = ($urandom_range(99) < lat_long_pct) ? $urandom_range(lat_max, lat_min) : $urandom_range(lat_max / 16);
      b.t = cycle + lat;
      if (b.t <= last_b_t) b.t = last_b_t + 1;
      last_b_t = b.t;
      b.err = a.err;
      b.resp = a.err ? (((hdr_slverr && a.hdr) || $urandom_range(1)) ? AXI_RESP_SLVERR : AXI_RESP_DECERR) :
                       AXI_RESP_OKAY;
      b.hdr = a.hdr;
      b.ant = a.ant;
      b.slot = a.slot;
      b_q.push_back(b);
    end
    // response channel
    if (bvalid && bready) begin
      b_t b = b_q.pop_front();
      out_cnt--;
      if (b.err) exp_buserr++;
      if (b.slot != null) begin
        if (b.hdr) begin
          if (b.slot.ring < N_RING && cur[b.slot.ring] == b.slot) begin
            if (b.err) ring_error(b.slot);
            else publish(b.slot);
          end else begin
            fail($sformatf("header response of slot %0d that is not in progress", b.slot.id));
          end
        end else begin
          b.slot.data_b++;
        end
      end
    end
    if (bready !== 1'b1) fail("BREADY low out of reset");
    bvalid  <= (b_q.size() != 0) && (b_q[0].t <= cycle + 1);
    bresp   <= (b_q.size() != 0) ? b_q[0].resp : 2'bx;
    bid     <= '0;
    awready <= ($urandom_range(99) >= aw_stall_pct);
    wready  <= ($urandom_range(99) >= w_stall_pct);
  endtask

  task automatic mon_events();
    rx_evt_t other;
    if (dma_evt.ring_full) n_full++;
    if (dma_evt.slot_size) n_size++;
    if (dma_evt.bus_err) n_buserr++;
    if (pk_evt.sat_pack) n_sat++;
    other = dma_evt;
    other.ring_full = 1'b0;
    other.slot_size = 1'b0;
    other.bus_err = 1'b0;
    if (other != '0) fail("write master raised a foreign event");
    other = pk_evt;
    other.sat_pack = 1'b0;
    if (other != '0) fail("packer raised a foreign event");
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (pk_done_ready || pk_blk_valid || pk_beat_valid || pk_rd_en || pk_free_valid ||
          dma_blk_ready || dma_beat_ready || awvalid || wvalid || bready)
        fail("transfer offered in reset");
      slave_reset();
      bvalid  <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      pool_v  <= '0;
    end else begin
      check_ring_outputs();
      mon_packer();
      mon_dma_in();
      mon_axi();
      mon_events();
    end
  end

  // TEST HELPERS
  task automatic set_cfg(int r, int slots, int ss, int bs, int base_off);
    ring_cfg[r].base = AXI_ADDR_W'(REGION * (r + 1) + 64 * base_off);
    ring_cfg[r].slots = (RX_RING_IDX_W + 1)'(slots);
    ring_cfg[r].slot_stride = STRIDE_W'(ss);
    ring_cfg[r].block_stride = STRIDE_W'(bs);
  endtask

  function automatic int up64(int n);
    return (n + 63) / 64 * 64;
  endfunction

  // Strides that hold every setting, in multiples of 64 bytes, base offset at random inside 4 KiB
  task automatic default_cfg();
    for (int r = 0; r < N_RING; r++) begin
      int dmax = (r < 2) ? 48 * MAX_RB : 4 * 840;
      int bs = up64(dmax) + 64 * $urandom_range(3);
      set_cfg(r, $urandom_range(6, 12), up64(64 + 3 * bs + dmax) + 64 * $urandom_range(2), bs,
              $urandom_range(63));
    end
  endtask

  // Run level and clear pulse act at a point where no slot start is pending
  task automatic set_run(int r, bit v);
    ring_run[r] = v;
    if (v) begin
      if (state_m[r] == RXR_STOPPED || state_m[r] == RXR_ERROR) state_m[r] = RXR_RUNNING;
    end else if (state_m[r] == RXR_RUNNING) begin
      state_m[r] = (cur[r] != null) ? RXR_STOPPING : RXR_STOPPED;
    end
  endtask

  task automatic clear_ring(int r);
    ring_clr[r] = 1'b1;
    @(negedge clk);
    ring_clr[r] = 1'b0;
    if (state_m[r] == RXR_STOPPED || state_m[r] == RXR_ERROR) begin
      prod_m[r] = 0;
      cons_m[r] = 0;
      err_slot_m[r] = 0;
      ring_cons[r] = '0;
    end
  endtask

  function automatic bit sys_idle();
    return !pk_busy && !dma_busy && feed_q.size() == 0 && feed_cur == null && !done_valid &&
           b_q.size() == 0 && aw_q.size() == 0;
  endfunction

  task automatic wait_idle();
    int quiet = 0;
    longint start = cycle;
    while (quiet < 8) begin
      @(negedge clk);
      quiet = sys_idle() ? quiet + 1 : 0;
      if (cycle - start > 400_000) begin
        fail($sformatf("not idle: packer busy %b, write master busy %b, %0d jobs queued, %0d bursts in flight",
                       pk_busy, dma_busy, feed_q.size(), out_cnt));
        $fatal(1, "tb_rxdma: stuck");
      end
    end
  endtask

  // A cycle in which no slot start can be decided for the next few cycles
  task automatic wait_safe();
    do @(negedge clk); while (!(safe_mid || sys_idle()));
  endtask

  // A slot with every block in and its header not yet answered
  function automatic bit complete_open();
    for (int r = 0; r < N_RING; r++)
      if (cur[r] != null && cur[r].done[0] && cur[r].done[1] && cur[r].done[2] && cur[r].done[3] &&
          (in_job == null || in_job.ring != r))
        return 1'b1;
    return 1'b0;
  endfunction

  // A safe point inside a block that meets the test's condition: any block
  // (ring -1), a block while a complete slot waits for its header (ring -2),
  // a burst's last beat about to be taken (ring -3), or the given antenna of a
  // ring's accepted slot
  task automatic wait_mid(output bit ok, input int ring, input int ant);
    ok = 1'b0;
    while (!ok) begin
      @(negedge clk);
      if (safe_mid && (ring == -1 || (ring == -2 && complete_open()) || (ring == -3 && next_ends_burst && dma_beat_valid && dma_beat_ready) ||
                       (ring >= 0 && in_job != null && in_job.ring == ring && in_job.ant == ant &&
                        cur[ring] != null && cur[ring] == in_job.slot))) begin
        ok = 1'b1;
      end else if (sys_idle()) begin
        fail("traffic ended before the point the test waits for");
        return;
      end
    end
  endtask

  task automatic consume(int r, int n);
    int avail = (prod_m[r] - cons_m[r] + int'(ring_cfg[r].slots)) % int'(ring_cfg[r].slots);
    if (n > avail) n = avail;
    cons_m[r] = (cons_m[r] + n) % int'(ring_cfg[r].slots);
    ring_cons[r] = RX_RING_IDX_W'(cons_m[r]);
  endtask

  // Software consumer: frees published slots at safe points
  bit consumer_on;
  int consumer_gap;

  initial begin
    consumer_on = 1'b0;
    forever begin
      @(negedge clk);
      if (consumer_on && rst_n && $urandom_range(consumer_gap) == 0) begin
        wait_safe();
        if (consumer_on && rst_n) for (int r = 0; r < N_RING; r++) consume(r, $urandom_range(1, 3));
      end
    end
  end

  // STIMULUS
  int sym_count;
  int car_rb[N_CAR];
  bit car_comp[N_CAR];
  bit car_on[N_CAR];
  int prach_pct;
  int lost_pct;
  int sat_pct;
  bit rand_rb;

  int rb_set[6] = '{6, 15, 25, 50, 75, 100};

  // One slot's four jobs for ring r
  function automatic void make_slot_jobs(int r, output job_c js[4]);
    int n_rb = (r < 2) ? (rand_rb ? rb_set[$urandom_range(5)] : car_rb[r]) : 0;
    int fmt = $urandom_range(4);
    bit comp = (r < 2) ? car_comp[r] : $urandom_range(1);
    bit cp_ext = $urandom_range(1);
    bit last_sf = $urandom_range(1);
    for (int a = 0; a < 4; a++)
      js[a] = make_job(r, a, sym_count / 140, (sym_count / 14) % 10, sym_count % 14, n_rb, comp,
                       cp_ext, last_sf, fmt, $urandom_range(99) < lost_pct, sat_pct);
  endfunction

  // Symbol periods: both carriers' slots interleaved antenna by antenna, PRACH slots mixed in
  task automatic queue_symbols(int n);
    for (int s = 0; s < n; s++) begin
      job_c per_ring[N_RING][$];
      int   order[$];
      for (int r = 0; r < N_RING; r++) begin
        job_c js[4];
        bit on = (r < 2) ? car_on[r] : (car_on[r-2] && $urandom_range(99) < prach_pct);
        if (on) begin
          make_slot_jobs(r, js);
          for (int a = 0; a < 4; a++) per_ring[r].push_back(js[a]);
        end
      end
      for (int r = 0; r < N_RING; r++) for (int a = 0; a < per_ring[r].size(); a++) order.push_back(r);
      order.shuffle();
      foreach (order[i]) feed_q.push_back(per_ring[order[i]].pop_front());
      sym_count++;
    end
  endtask

  task automatic check_counts(string where);
    if (n_full != exp_full) fail($sformatf("%s: %0d ring-full events, expected %0d", where, n_full, exp_full));
    if (n_size != exp_size) fail($sformatf("%s: %0d slot-size events, expected %0d", where, n_size, exp_size));
    if (n_buserr != exp_buserr) fail($sformatf("%s: %0d bus-error events, expected %0d", where, n_buserr, exp_buserr));
    if (n_sat != exp_sat) fail($sformatf("%s: %0d packer saturation events, expected %0d", where, n_sat, exp_sat));
    if (free_pages.size() != RX_N_PAGE) fail($sformatf("%s: %0d pages not freed", where, RX_N_PAGE - free_pages.size()));
  endtask

  task automatic check_states(string where);
    repeat (6) @(negedge clk);
    for (int r = 0; r < N_RING; r++)
      if (ring_state[r] != state_m[r]) fail($sformatf("%s: ring %0d state %0d, expected %0d", where, r, ring_state[r], state_m[r]));
  endtask

  task automatic start_rings(bit [N_RING-1:0] mask);
    for (int r = 0; r < N_RING; r++) if (mask[r]) set_run(r, 1'b1);
    @(negedge clk);
  endtask

  // Every ring running on default strides, both carriers, software consuming
  task automatic start_all();
    default_cfg();
    start_rings('1);
    consumer_on = 1'b1;
    car_on = '{1'b1, 1'b1};
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    ring_run = '0;
    ring_cons = '0;
    flush = 1'b0;
    feed_q.delete();
    repeat (cycles) @(negedge clk);
  endtask

  // TESTS
  task automatic traffic(int n_sym);
    queue_symbols(n_sym);
    wait_idle();
  endtask

  task automatic test_basic(bit heavy);
    start_all();
    for (int round = 0; round < 8; round++) begin
      car_rb = '{rb_set[$urandom_range(5)], rb_set[$urandom_range(5)]};
      car_comp = '{round[0], $urandom_range(1)};
      // short blocks and every response late in the last rounds, so that
      // eight bursts stay in flight
      if (heavy && round >= 6) begin
        lat_long_pct = 100;
        lat_min = 700;
        aw_stall_pct = 5;
        w_stall_pct = 5;
        rand_rb = 1'b0;
        car_rb = '{6, 15};
      end
      traffic(heavy ? 6 : 4);
    end
    if (heavy && max_out != 8) fail($sformatf("at most %0d bursts in flight", max_out));
    consumer_on = 1'b0;
  endtask

  // Ring of 3 slots and no consumer, then a slow one, then a fast one
  task automatic test_full();
    default_cfg();
    set_cfg(0, 3, int'(ring_cfg[0].slot_stride), int'(ring_cfg[0].block_stride), $urandom_range(63));
    start_rings('1);
    car_on = '{1'b1, 1'b1};
    car_rb = '{25, 6};
    car_comp = '{1'b0, 1'b1};
    traffic(6);
    if (exp_full < 3) fail($sformatf("only %0d full slots", exp_full));
    check_counts("no consumer");
    for (int k = 0; k < 10; k++) begin
      queue_symbols(1);
      repeat ($urandom_range(2000)) @(negedge clk);
      wait_safe();
      consume(0, 1);
      consume(1, 4);
    end
    wait_idle();
    check_counts("slow consumer");
    consume(0, 3);
    consumer_on = 1'b1;
    traffic(4);
    consumer_on = 1'b0;
    check_counts("recovery");
  endtask

  // Strides exactly large enough and 64 bytes short, then RB count and mode changes in service
  task automatic test_size();
    int d;
    default_cfg();
    d = 48 * 52;
    set_cfg(0, 8, 64 + 4 * d, d, 5);
    set_cfg(1, 8, 64 + 4 * d - 64, d, 9);
    start_rings('1);
    consumer_on = 1'b1;
    car_on = '{1'b1, 1'b1};
    car_rb = '{52, 52};
    car_comp = '{1'b0, 1'b0};
    rand_rb = 1'b0;
    traffic(2);
    check_counts("52 RBs");
    if (n_pub_ring[0] != 2 || n_pub_ring[1] != 0) fail("52-RB slots not as the strides allow");
    car_rb = '{100, 50};
    traffic(2);
    car_comp = '{1'b1, 1'b1};
    car_rb = '{100, 100};
    traffic(2);
    check_counts("in service");
    // block stride one line short
    wait_idle();
    for (int r = 0; r < 2; r++) set_run(r, 1'b0);
    check_states("stopped");
    set_cfg(0, 8, 64 + 4 * d + 640, d - 64, 3);
    for (int r = 0; r < 2; r++) set_run(r, 1'b1);
    car_comp = '{1'b0, 1'b0};
    car_rb = '{52, 50};
    traffic(2);
    consumer_on = 1'b0;
    check_counts("block stride");
    if (exp_size < 6) fail($sformatf("only %0d slot-size events", exp_size));
    // slot stride below the header and three block strides, so the room left
    // for the last block is negative and every slot of ring 0 is refused
    begin
      int pub0;
      int size0;
      wait_idle();
      for (int r = 0; r < 2; r++) set_run(r, 1'b0);
      check_states("stopped, short slot");
      set_cfg(0, 8, 192, d, 3);
      for (int r = 0; r < 2; r++) set_run(r, 1'b1);
      pub0 = n_pub_ring[0];
      size0 = exp_size;
      consumer_on = 1'b1;
      car_rb = '{6, 6};
      traffic(2);
      consumer_on = 1'b0;
      check_counts("slot stride below three blocks");
      if (n_pub_ring[0] != pub0) fail("slot published in a ring whose slot stride holds no block");
      if (exp_size == size0) fail("no slot-size event for a slot stride below three blocks");
    end
  endtask

  // Data errors everywhere, header errors on chosen slots with restart after clear
  task automatic test_errors();
    start_all();
    data_err_pct = 8;
    for (int round = 0; round < 4; round++) begin
      int r = round % 2;
      car_rb = '{rb_set[$urandom_range(5)], rb_set[$urandom_range(5)]};
      car_comp = '{round[1], !round[1]};
      traffic(2);
      hdr_err_next[r] = 1'b1;
      traffic(3);
      if (state_m[r] != RXR_ERROR) fail($sformatf("ring %0d not in ERROR", r));
      check_states("error");
      check_counts("error");
      // software restarts the ring at slot 0
      set_run(r, 1'b0);
      check_states("error, run low");
      clear_ring(r);
      set_run(r, 1'b1);
      check_states("restart");
      traffic(2);
      check_counts("restart");
    end
    consumer_on = 1'b0;
    data_err_pct = 0;
    if (n_hdr_err != 4) fail($sformatf("%0d header errors", n_hdr_err));
  endtask

  // Stop ring 0 in the middle of a slot
  task automatic test_stop();
    start_all();
    car_rb = '{75, 50};
    for (int round = 0; round < 4; round++) begin
      int pub0;
      bit ok;
      car_comp = '{round[0], round[1]};
      queue_symbols(4);
      wait_mid(ok, 0, 1);
      if (!ok) return;
      pub0 = n_pub_ring[0];
      set_run(0, 1'b0);
      if (state_m[0] != RXR_STOPPING) fail("ring 0 not stopping");
      repeat (8) @(negedge clk);
      if (ring_state[0] != RXR_STOPPING) fail($sformatf("ring 0 state %0d with its slot in progress", ring_state[0]));
      wait_idle();
      if (n_pub_ring[0] != pub0 + 1) fail($sformatf("%0d slots of ring 0 after the stop", n_pub_ring[0] - pub0));
      check_states("stopped");
      check_counts("stop");
      set_run(0, 1'b1);
      traffic(2);
    end
    consumer_on = 1'b0;
  endtask

  // Flush with slots open on both carriers
  task automatic test_flush();
    start_all();
    prach_pct = 40;
    for (int round = 0; round < 9; round++) begin
      int ab = n_abandon;
      bit ok;
      car_rb = '{rb_set[$urandom_range(5)], rb_set[$urandom_range(5)]};
      car_comp = '{$urandom_range(1), $urandom_range(1)};
      queue_symbols(4);
      repeat ($urandom_range(500, 3000)) @(negedge clk);
      wait_mid(ok, -1 - round % 3, 0);
      if (!ok) return;
      flush = 1'b1;
      apply_flush();
      feed_q.delete();
      if (n_abandon == ab) fail("flush found no open slot");
      @(negedge clk);
      if (beat_taken && beat_closed_burst) n_flush_burst++;
      repeat (3) @(negedge clk);
      wait_idle();
      flush = 1'b0;
      flush_m = 1'b0;
      abandoned.delete();
      check_counts("flush");
      traffic(2);
    end
    consumer_on = 1'b0;
    if (n_pub_flush == 0) fail("no complete slot published during a flush");
    if (n_flush_burst == 0) fail("no flush on a burst's last beat");
  endtask

  // Reset with bursts outstanding, a job into the packer in the first cycle after it,
  // then a block straight into the write master in the first cycle after another
  task automatic test_reset();
    job_c js[4];
    int   disc;
    for (int round = 0; round < 2; round++) begin
      default_cfg();
      start_rings('1);
      car_on = '{1'b1, 1'b1};
      car_rb = '{100, 75};
      lat_long_pct = 100;
      queue_symbols(3);
      do @(negedge clk); while (out_cnt < 4 || !pk_busy);
      do_reset(3 + round);
      lat_long_pct = 20;
      // first cycle after the reset
      car_rb = '{25, 25};
      if (round == 0) begin
        make_slot_jobs(0, js);
        if (!js[0].job.lost) alloc_pages(js[0]);
        rst_n = 1'b1;
        set_run(0, 1'b1);
        set_run(1, 1'b1);
        feed_cur = js[0];
        done_valid = 1'b1;
        done_job = js[0].job;
        for (int a = 1; a < 4; a++) feed_q.push_back(js[a]);
      end else begin
        make_slot_jobs(1, js);
        src_direct = 1'b1;
        rst_n = 1'b1;
        disc = n_discard;
        for (int a = 0; a < 4; a++) direct_block(js[a], a == 0);
        if (n_discard != disc + 1) fail("slot of a stopped ring kept");
        make_slot_jobs(1, js);
        set_run(1, 1'b1);
        for (int a = 0; a < 4; a++) direct_block(js[a], 1'b0);
        @(negedge clk);
        src_direct = 1'b0;
        set_run(0, 1'b1);
      end
      consumer_on = 1'b1;
      traffic(2);
      consumer_on = 1'b0;
      check_counts("after reset");
      if (n_pub_ring[round] == 0) fail("no slot after the reset");
    end
  endtask

  // A ring of 1,024 slots run round more than once, mostly lost antennas
  task automatic test_wrap();
    default_cfg();
    set_cfg(0, 1024, 64 + 3 * 1024 + 1024, 1024, 0);
    car_on = '{1'b1, 1'b0};
    car_rb = '{6, 6};
    car_comp = '{1'b1, 1'b1};
    lat_max = 40;
    start_rings(4'b0001);
    consumer_on = 1'b1;
    consumer_gap = 2;
    for (int k = 0; k < 11; k++) begin
      lost_pct = 100;
      queue_symbols(99);
      lost_pct = 25;
      queue_symbols(1);
      wait_idle();
    end
    consumer_on = 1'b0;
    if (n_pub_ring[0] != 1100) fail($sformatf("%0d slots published", n_pub_ring[0]));
  endtask

  // RUN of a STOPPING ring raised from one cycle before to two cycles after
  // the SLVERR of its last header, with the next slot's first block waiting in
  // the write master or offered just after the error. RUN reads 0 from the
  // cycle after the ring enters ERROR, so every one of these writes is lost
  // and the ring must hold ERROR until a later RUN write. Each case starts
  // from reset, so that one failing case leaves the others clean.
  task automatic test_err_run_race();
    job_c js_a[4];
    job_c js_c[4];
    job_c js_d[4];
    int   n_bad = 0;
    src_direct = 1'b1;
    car_rb = '{25, 25};
    lost_pct = 0;
    lat_long_pct = 100;
    lat_min = 24;
    lat_max = 60;
    hdr_slverr = 1'b1;
    for (int run_off = -1; run_off <= 2; run_off++) begin
      for (int blk_off = -1; blk_off <= 3; blk_off++) begin
        string  where = $sformatf("RUN at %0d, next block at %0d", run_off, blk_off);
        slot_c  err_s;
        longint t_err = -1;
        bit     c_sent = 1'b0;
        int     aw_seen;
        int     pub_seen;
        int     err_idx;
        int     errors_before = n_errors;

        do_reset(4);
        rst_n = 1'b1;
        default_cfg();
        start_rings(4'b0001);

        // slot whose header fails
        make_slot_jobs(0, js_a);
        make_slot_jobs(0, js_c);
        make_slot_jobs(0, js_d);
        hdr_err_next[0] = 1'b1;
        pub_seen = n_pub_ring[0];
        for (int a = 0; a < 4; a++) direct_block(js_a[a], 1'b0);
        err_s = js_a[0].slot;
        if (err_s == null || !err_s.accepted) begin
          fail($sformatf("%s: slot with the failing header not started", where));
          n_bad++;
          continue;
        end
        err_idx = err_s.idx;
        set_run(0, 1'b0);
        if (state_m[0] != RXR_STOPPING) fail($sformatf("%s: ring 0 not stopping", where));

        fork
          // next slot
          begin
            if (blk_off >= 0) begin
              do @(negedge clk); while (t_err < 0 || cycle < t_err + blk_off);
              direct_block(js_c[0], 1'b1);
            end else begin
              direct_block(js_c[0], 1'b0);
            end
            for (int a = 1; a < 4; a++) direct_block(js_c[a], 1'b0);
            c_sent = 1'b1;
          end
          // RUN write and the ERROR override of the register file
          begin
            do begin
              @(negedge clk);
              foreach (b_q[i]) if (b_q[i].hdr && b_q[i].slot == err_s) t_err = b_q[i].t;
            end while (t_err < 0);
            if (cycle >= t_err + run_off) fail($sformatf("%s: header response too early", where));
            while (cycle < t_err + run_off) @(negedge clk);
            if (run_off < 2) ring_run[0] = 1'b1;
            while (cycle < t_err + 2) @(negedge clk);
            ring_run[0] = 1'b0;
          end
          // ERROR from the cycle after the response, and no burst of ring 0
          begin
            do @(negedge clk); while (t_err < 0 || cycle <= t_err);
            aw_seen = n_aw_ring[0];
            while (!c_sent || cycle < t_err + 64) begin
              if (ring_state[0] != RXR_ERROR) begin
                fail($sformatf("%s: ring 0 state %0d %0d cycles after the header error", where, ring_state[0],
                               cycle - t_err));
                break;
              end
              @(negedge clk);
            end
          end
        join

        wait_idle();
        if (state_m[0] != RXR_ERROR) fail($sformatf("%s: model ring 0 not in ERROR", where));
        check_states(where);
        if (n_aw_ring[0] != aw_seen) fail($sformatf("%s: %0d bursts of ring 0 after the header error", where,
                                                     n_aw_ring[0] - aw_seen));
        if (js_c[0].slot == null || js_c[0].slot.accepted) fail($sformatf("%s: next slot started in ERROR", where));
        if (prod_m[0] != err_idx || int'(ring_prod[0]) != err_idx)
          fail($sformatf("%s: PROD %0d, expected %0d", where, ring_prod[0], err_idx));
        if (err_slot_m[0] != err_idx || int'(ring_err_slot[0]) != err_idx)
          fail($sformatf("%s: error slot %0d, expected %0d", where, ring_err_slot[0], err_idx));
        if (n_pub_ring[0] != pub_seen) fail($sformatf("%s: slot published across the header error", where));

        // later RUN write, then the held slot goes to the failed index
        set_run(0, 1'b1);
        check_states($sformatf("%s, restart", where));
        for (int a = 0; a < 4; a++) direct_block(js_d[a], 1'b0);
        wait_idle();
        if (js_d[0].slot == null || !js_d[0].slot.accepted || js_d[0].slot.idx != err_idx)
          fail($sformatf("%s: slot after the restart not written at index %0d", where, err_idx));
        if (n_pub_ring[0] != pub_seen + 1)
          fail($sformatf("%s: %0d slots published after the restart", where, n_pub_ring[0] - pub_seen));
        check_counts(where);
        if (n_errors != errors_before) n_bad++;
        $display("tb_rxdma: %s: %0s", where, (n_errors == errors_before) ? "ok" : "FAILED");
      end
    end
    @(negedge clk);
    src_direct = 1'b0;
    if (n_bad != 0) fail($sformatf("%0d of 20 cases failed", n_bad));
    if (n_hdr_err != 20) fail($sformatf("%0d header errors", n_hdr_err));
  endtask

  // A flush raised 1 to 16 cycles after the first block of a slot is taken,
  // before any beat of it can close a burst, and held until the write master
  // is idle. The slot is abandoned with no data burst and no header, its
  // other blocks offered during the flush are dropped, and the next slot of
  // the ring goes to the same PROD.
  task automatic test_flush_start();
    job_c js_a[4];
    job_c js_b[4];
    src_direct = 1'b1;
    car_rb = '{100, 100};
    car_comp = '{1'b0, 1'b0};
    lost_pct = 0;
    default_cfg();
    start_rings(4'b0001);
    for (int delay = 1; delay <= 16; delay++) begin
      string where = $sformatf("flush %0d cycles after the first block", delay);
      int    prod_before;
      int    pub_before;
      int    aw_before;
      int    ab = n_abandon;

      wait_idle();
      consume(0, int'(ring_cfg[0].slots));
      @(negedge clk);
      prod_before = prod_m[0];
      pub_before  = n_pub_ring[0];
      aw_before   = n_aw_ring[0];
      make_slot_jobs(0, js_a);
      make_slot_jobs(0, js_b);
      blk_seen_id = -1;

      fork
        direct_block(js_a[0], 1'b0);
        begin
          do @(negedge clk); while (blk_seen_id != js_a[0].id);
          repeat (delay - 1) @(negedge clk);
          flush = 1'b1;
          apply_flush();
        end
      join
      if (n_abandon != ab + 1) fail($sformatf("%s: no slot open at the flush", where));
      for (int a = 1; a < 4; a++) direct_block(js_a[a], 1'b0);
      for (int a = 1; a < 4; a++)
        if (!js_a[a].discard) fail($sformatf("%s: antenna %0d kept in the flush", where, a));
      wait_idle();
      flush   = 1'b0;
      flush_m = 1'b0;
      abandoned.delete();
      if (n_aw_ring[0] != aw_before)
        fail($sformatf("%s: %0d bursts written for the cut slot", where, n_aw_ring[0] - aw_before));
      if (n_pub_ring[0] != pub_before) fail($sformatf("%s: cut slot published", where));
      if (int'(ring_prod[0]) != prod_before)
        fail($sformatf("%s: PROD %0d, expected %0d", where, ring_prod[0], prod_before));

      // a whole slot after the flush
      for (int a = 0; a < 4; a++) direct_block(js_b[a], 1'b0);
      wait_idle();
      if (js_b[0].slot == null || !js_b[0].slot.accepted || js_b[0].slot.idx != prod_before)
        fail($sformatf("%s: next slot not written at index %0d", where, prod_before));
      if (n_pub_ring[0] != pub_before + 1)
        fail($sformatf("%s: %0d slots published after the flush", where, n_pub_ring[0] - pub_before));
      check_counts(where);
    end
    @(negedge clk);
    src_direct = 1'b0;
  endtask

  // WATCHDOG
  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 3_000_000;
    wait (cycle > limit);
    fail($sformatf("%0s stopped after %0d cycles", test_name, limit));
    $display("RESULT: FAIL");
    $fatal(1, "tb_rxdma: watchdog");
  end

  // SEQUENCE
  initial begin
    cycle = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    ring_run = '0;
    ring_clr = '0;
    ring_cons = '0;
    ring_cfg = '0;
    src_direct = 1'b0;
    d_blk_valid = 1'b0;
    d_blk = '0;
    d_beat_valid = 1'b0;
    d_beat_data = '0;
    d_beat_sat = 1'b0;
    next_job_id = 0;
    next_slot_id = 0;
    aw_stall_pct = 20;
    w_stall_pct = 20;
    lat_min = 0;
    lat_max = LAT_MAX;
    lat_long_pct = 20;
    data_err_pct = 0;
    hdr_slverr = 1'b0;
    consumer_gap = 200;
    prach_pct = 25;
    lost_pct = 5;
    sat_pct = 10;
    rand_rb = 1'b0;
    car_on = '{1'b1, 1'b1};
    car_rb = '{100, 100};
    car_comp = '{1'b0, 1'b0};
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "basic": test_basic(1'b0);
      "random": begin
        aw_stall_pct = 50;
        w_stall_pct = 40;
        lat_long_pct = 50;
        data_err_pct = 3;
        lost_pct = 12;
        rand_rb = 1'b1;
        prach_pct = 40;
        test_basic(1'b1);
      end
      "full": test_full();
      "size": test_size();
      "errors": test_errors();
      "stop": test_stop();
      "flush": test_flush();
      "reset": test_reset();
      "wrap": test_wrap();
      "err_run_race": test_err_run_race();
      "flush_start": test_flush_start();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    wait_idle();
    check_counts("end");
    check_states("end");
    if (blk_q.size() != 0 || rd_q.size() != 0 || free_q.size() != 0) fail("jobs left in the packer");

    $display("tb_rxdma: %0d cycles, %0d jobs, %0d slots published (%p), %0d discarded, %0d abandoned, %0d full, %0d size, %0d data errors, %0d header errors, %0d saturated RBs, %0d published in a flush, %0d bursts ended at 4 KiB, %0d most in flight, %0d bursts with W ahead of AW",
             cycle, pack_taken, n_pub, n_pub_ring, n_discard, n_abandon, exp_full, exp_size, n_data_err, n_hdr_err,
             exp_sat, n_pub_flush, n_split_4k, max_out, n_w_early);
    if (n_pub == 0) fail("no slot published");
    if (n_errors == 0) $display("RESULT: PASS");
    else begin
      $display("RESULT: FAIL");
      $fatal(1, "tb_rxdma: %0d errors", n_errors);
    end
    $finish;
  end

endmodule
