`timescale 1ns / 1ps

// Unit testbench of tba_rxfft against a double-precision forward FFT.
module tb_rxfft;
  import tba_pkg::*;
  import tba_rx_pkg::*;

  localparam int unsigned N = NFFT;
  localparam int unsigned PRACH_N = PRACH_PAGES * PAGE_WORDS;
  localparam real FULL = 8192.0;  // 1.0 in s2.13
  localparam real PI = 3.14159265358979323846;

  // Figures of the FFT section of the unit notes
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned RD_TO_WR = 2104;  // first read to the write of IFFT output j = 0
  localparam int unsigned RD_TO_DONE = 4153;  // first read to the earliest done
  localparam int unsigned LOST_TO_DONE = 2;  // job accepted to the earliest done
  localparam int unsigned WINDOW_OPEN = 11;  // first read to the IFFT input of sample 0
  localparam int unsigned WINDOW_CLOSE = 4151;  // first read to the IFFT done
  localparam real BOUND_SIGMA = 6.0;  // per-value error bound in predicted standard deviations
  localparam real BOUND_FLOOR = 0.5;
  localparam real BOUND_REL = 1.0e-4;
  localparam int unsigned RET_DELAY_MAX = 3;  // cycles a return may wait for the scheduler

  typedef enum {
    K_SYMBOL,
    K_PRACH,
    K_LOST
  } kind_e;

  // JOB RECORD
  class rx_case;
    string   name;
    kind_e   kind;
    int      re[N];
    int      im[N];
    rx_job_t job;
    bit      expect_sat;  // the rotation, the IFFT or the conjugation saturates
    bit      fft_sat;  // inside the IFFT
    bit      b2b;  // reads start in the cycle after the previous job's last read
    bit      exact;  // impulse at sample exact_at (0 or 1024), every bin known exactly
    int      exact_at;
    real     min_snr;
    int      gap;  // idle cycles before the job is presented
    // progress
    bit      filled;
    bit      accepted;
    bit      dropped;
    bit      retired;
    longint  accept_cycle;
    longint  done_first;
    int      n_reads;
    int      n_writes;
    bit      written[N];
    bit      returned[PAGES_PER_SYM];
    int      n_returns;
    int      out_re[N];
    int      out_im[N];
    bit      sat_out;
    real     snr;
  endclass

  // Bins the packer sends, in order from position 0: subcarriers of a symbol, bins -419 to 419
  // (format 4: -69 to 69) of a PRACH sequence
  function automatic int sent_bins(input rx_case c);
    if (c.kind == K_LOST) return 0;
    if (c.kind == K_PRACH) return (c.job.n_rb[2:0] == 3'd4) ? 139 : 839;
    return 12 * int'(c.job.n_rb);
  endfunction

  function automatic int page_total(input rx_case c);
    return (c.kind == K_LOST) ? 0 : (c.kind == K_PRACH) ? PRACH_PAGES : PAGES_PER_SYM;
  endfunction

  function automatic int kept_pages(input rx_case c);
    return (sent_bins(c) + PAGE_WORDS - 1) / PAGE_WORDS;
  endfunction

  // The window unit lists a symbol job's last K parts first (K kept pages), so part j sits in
  // page list entry (j + K) mod 8. PRACH parts sit in order.
  function automatic int part_slot(input rx_case c, input int part);
    if (c.kind == K_PRACH) return part;
    return (part + kept_pages(c)) % PAGES_PER_SYM;
  endfunction

  // IFFT-order bin index of a position: (i - 6N) mod 2048 for symbols, 2 ((i - H) mod 1024) for PRACH
  function automatic int bin_at(input rx_case c, input int position);
    if (c.kind == K_PRACH) return 2 * ((position - (sent_bins(c) - 1) / 2 + PRACH_N) % PRACH_N);
    return (position - 6 * int'(c.job.n_rb) + N) % N;
  endfunction

  // DUT AND POOL
  logic                                       clk;
  logic                                       rst_n;
  logic                                       job_valid;
  rx_job_t                                    job;
  logic                                       job_ready;
  logic                                       done_valid;
  rx_job_t                                    done;
  logic                                       done_ready;
  logic                                       busy;
  rx_evt_t                                    evt;
  logic                                       ret_valid;
  logic                                       ret_ready;
  logic    [          RX_PAGE_W-1:0]                ret_page;
  logic    [RX_POOL_PORTS-1:0]                pool_we;
  logic    [RX_POOL_PORTS-1:0][RX_PAGE_W-1:0] pool_wr_page;
  logic    [RX_POOL_PORTS-1:0][          7:0] pool_wr_addr;
  cplx16_t [RX_POOL_PORTS-1:0]                pool_wr_data;
  logic    [RX_POOL_PORTS-1:0]                pool_re;
  logic    [RX_POOL_PORTS-1:0][RX_PAGE_W-1:0] pool_rd_page;
  logic    [RX_POOL_PORTS-1:0][          7:0] pool_rd_addr;
  logic    [RX_POOL_PORTS-1:0]                pool_rd_valid;
  cplx16_t [RX_POOL_PORTS-1:0]                pool_rd_data;

  // FFT port of the pool
  logic                 fft_re;
  logic                 fft_we;
  logic [RX_PAGE_W-1:0] fft_rd_page;
  logic [          7:0] fft_rd_addr;

  assign fft_re      = pool_re[RX_POOL_PORT_FFT];
  assign fft_we      = pool_we[RX_POOL_PORT_FFT];
  assign fft_rd_page = pool_rd_page[RX_POOL_PORT_FFT];
  assign fft_rd_addr = pool_rd_addr[RX_POOL_PORT_FFT];

  tba_rxfft u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_job_valid (job_valid),
      .i_job       (job),
      .o_job_ready (job_ready),
      .o_rd_en     (pool_re[RX_POOL_PORT_FFT]),
      .o_rd_page   (pool_rd_page[RX_POOL_PORT_FFT]),
      .o_rd_addr   (pool_rd_addr[RX_POOL_PORT_FFT]),
      .i_rd_valid  (pool_rd_valid[RX_POOL_PORT_FFT]),
      .i_rd_data   (pool_rd_data[RX_POOL_PORT_FFT]),
      .o_wr_en     (pool_we[RX_POOL_PORT_FFT]),
      .o_wr_page   (pool_wr_page[RX_POOL_PORT_FFT]),
      .o_wr_addr   (pool_wr_addr[RX_POOL_PORT_FFT]),
      .o_wr_data   (pool_wr_data[RX_POOL_PORT_FFT]),
      .o_done_valid(done_valid),
      .o_done      (done),
      .i_done_ready(done_ready),
      .o_ret_valid (ret_valid),
      .o_ret_page  (ret_page),
      .i_ret_ready (ret_ready),
      .o_busy      (busy),
      .o_evt       (evt)
  );

  // The window port writes the input samples; its read side stays idle
  assign pool_re[RX_POOL_PORT_WIN]      = 1'b0;
  assign pool_rd_page[RX_POOL_PORT_WIN] = '0;
  assign pool_rd_addr[RX_POOL_PORT_WIN] = '0;

  tba_pool #(
      .N_PAGES(RX_N_PAGE),
      .N_PORTS(RX_POOL_PORTS)
  ) u_pool (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_wr_en   (pool_we),
      .i_wr_page (pool_wr_page),
      .i_wr_addr (pool_wr_addr),
      .i_wr_data (pool_wr_data),
      .i_rd_en   (pool_re),
      .i_rd_page (pool_rd_page),
      .i_rd_addr (pool_rd_addr),
      .o_rd_valid(pool_rd_valid),
      .o_rd_data (pool_rd_data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;

  int errors;
  string test_name;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $error("%s", msg);
  endtask

  // DOUBLE-PRECISION TRANSFORMS
  real cos_tab[N];
  real sin_tab[N];
  real rot_cos[N];
  real rot_sin[N];

  function automatic int bitrev(input int value, input int bits);
    int result = 0;
    for (int b = 0; b < bits; b++) result |= ((value >> b) & 1) << (bits - 1 - b);
    return result;
  endfunction

  // Radix-2 transform of size len (a power of two up to N), sign -1 forward, +1 inverse
  function automatic void dft(inout real ar[N], inout real ai[N], input int len, input int sign);
    int bits = $clog2(len);
    real tr[N];
    real ti[N];
    for (int k = 0; k < len; k++) begin
      tr[bitrev(k, bits)] = ar[k];
      ti[bitrev(k, bits)] = ai[k];
    end
    for (int span = 2; span <= len; span *= 2) begin
      int step = N / span;
      for (int base = 0; base < len; base += span) begin
        for (int k = 0; k < span / 2; k++) begin
          real wr = cos_tab[k*step];
          real wi = sign * sin_tab[k*step];
          int  top = base + k;
          int  bot = base + k + span / 2;
          real br = tr[bot] * wr - ti[bot] * wi;
          real bi = tr[bot] * wi + ti[bot] * wr;
          tr[bot] = tr[top] - br;
          ti[bot] = ti[top] - bi;
          tr[top] = tr[top] + br;
          ti[top] = ti[top] + bi;
        end
      end
    end
    for (int k = 0; k < len; k++) begin
      ar[k] = tr[k];
      ai[k] = ti[k];
    end
  endfunction

  function automatic int popcount(input logic [10:0] value);
    int count = 0;
    for (int b = 0; b < 11; b++) count += value[b];
    return count;
  endfunction

  // X[k] = 2^-S sum x[n] exp(-j pi n / N) exp(-j 2 pi k n / N), PRACH unrotated and zero-padded
  task automatic reference(input rx_case c, output real xr[N], output real xi[N]);
    real scale = 2.0 ** (-popcount(c.job.fft_shift));
    for (int n = 0; n < N; n++) begin
      if (c.kind == K_PRACH) begin
        xr[n] = (n < PRACH_N) ? c.re[n] : 0.0;
        xi[n] = (n < PRACH_N) ? c.im[n] : 0.0;
      end else begin
        xr[n] = c.re[n] * rot_cos[n] + c.im[n] * rot_sin[n];
        xi[n] = c.im[n] * rot_cos[n] - c.re[n] * rot_sin[n];
      end
    end
    dft(xr, xi, N, -1);
    for (int k = 0; k < N; k++) begin
      xr[k] *= scale;
      xi[k] *= scale;
    end
  endtask

  // Predicted rms error of one bin and component (LSB) from independent rounding errors: the
  // rotation, each shifted stage, each twiddle product and the output; an error at the output
  // of stage s reaches a bin through 2^(10 - s) paths, each later shifted stage halving it.
  function automatic real noise_sigma(input logic [10:0] shift, input bit prach);
    real var_sum = prach ? 0.0 : N * (1.0 / 12.0) / (4.0 ** popcount(shift));
    for (int s = 0; s < 11; s++) begin
      real later = 1.0;
      real paths = 2.0 ** (10 - s);
      for (int t = s + 1; t < 11; t++) if (shift[t]) later = later / 4.0;
      if (shift[s]) var_sum += paths * later * 0.125 / 16.0;
      if (s % 2 == 1) var_sum += paths * later * (1.0 / 12.0) / 16.0;
    end
    return $sqrt(var_sum + 0.09375);
  endfunction

  // STIMULUS
  rx_case cases[$];
  int     next_stream = 0;

  function automatic int rand_range(input int lo, input int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic real uniform();
    return real'($urandom_range(1000000)) / 1000000.0;
  endfunction

  function automatic real gauss();
    real sum = 0.0;
    for (int u = 0; u < 12; u++) sum += uniform();
    return sum - 6.0;
  endfunction

  function automatic rx_case new_case(input string name, input kind_e kind, input logic [10:0] shift);
    rx_case c = new();
    c.name = name;
    c.kind = kind;
    c.job = '0;
    c.job.prach = (kind == K_PRACH);
    c.job.lost = (kind == K_LOST);
    c.job.stream = STREAM_W'(next_stream);
    c.job.sfn = 10'($urandom);
    c.job.subframe = 4'($urandom_range(9));
    c.job.symbol = 4'($urandom_range(13));
    c.job.cp_ext = 1'($urandom);
    c.job.n_rb = RB_W'(kind == K_PRACH ? $urandom_range(4) : 100);
    c.job.comp = 1'($urandom);
    c.job.fft_shift = shift;
    c.job.last_of_sf = 1'($urandom);
    // Pages are taken when the window is written; lost jobs carry junk
    for (int k = 0; k < PAGES_PER_SYM; k++) c.job.pages[k] = RX_PAGE_W'($urandom);
    c.min_snr = 60.0;
    next_stream++;
    for (int n = 0; n < N; n++) begin
      c.re[n] = 0;
      c.im[n] = 0;
    end
    return c;
  endfunction

  function automatic int clip16(input real value);
    int v = $rtoi(value + ((value < 0.0) ? -0.5 : 0.5));
    if (v > 32767) v = 32767;
    if (v < -32768) v = -32768;
    return v;
  endfunction

  // Scale samples to a complex rms given in dBFS (0 dBFS = 1.0 rms) and round
  function automatic void set_level(inout rx_case c, input real xr[N], input real xi[N],
                                    input int count, input real dbfs);
    real power = 0.0;
    real gain;
    for (int n = 0; n < count; n++) power += xr[n] * xr[n] + xi[n] * xi[n];
    gain = FULL * (10.0 ** (dbfs / 20.0)) / $sqrt(power / count);
    for (int n = 0; n < count; n++) begin
      c.re[n] = clip16(xr[n] * gain);
      c.im[n] = clip16(xi[n] * gain);
    end
  endfunction

  // Uplink window of n_rb RBs: QAM (bits 2, 4, 6) or Gaussian (bits 0, as DFT-spread data) on
  // subcarriers i at bins (i - 6 n_rb) mod N, shifted up by half a subcarrier
  function automatic rx_case symbol_case(input int n_rb, input int bits, input real dbfs,
                                         input logic [10:0] shift);
    rx_case c;
    real xr[N];
    real xi[N];
    int m = 1 << (bits / 2);
    c = new_case($sformatf("%0s %0d RB %.0f dBFS", (bits == 0) ? "gauss" : (bits == 2) ? "QPSK" :
                           (bits == 4) ? "16QAM" : "64QAM", n_rb, dbfs), K_SYMBOL, shift);
    c.job.n_rb = RB_W'(n_rb);
    for (int k = 0; k < N; k++) begin
      xr[k] = 0.0;
      xi[k] = 0.0;
    end
    for (int i = 0; i < 12 * n_rb; i++) begin
      int k = (i - 6 * n_rb + N) % N;
      xr[k] = (bits == 0) ? gauss() : real'(2 * rand_range(0, m - 1) - (m - 1));
      xi[k] = (bits == 0) ? gauss() : real'(2 * rand_range(0, m - 1) - (m - 1));
    end
    dft(xr, xi, N, 1);
    for (int n = 0; n < N; n++) begin
      real r = xr[n] * rot_cos[n] - xi[n] * rot_sin[n];
      xi[n] = xr[n] * rot_sin[n] + xi[n] * rot_cos[n];
      xr[n] = r;
    end
    set_level(c, xr, xi, N, dbfs);
    return c;
  endfunction

  // PRACH sequence: users preambles (Zadoff-Chu over bins -419 to 419 of 1024, random root and
  // cyclic shift), plus noise at the preamble power when noisy
  function automatic rx_case prach_case(input int users, input bit noisy, input real dbfs,
                                        input logic [10:0] shift);
    rx_case c;
    real xr[N];
    real xi[N];
    real br[N];
    real bi[N];
    c = new_case($sformatf("PRACH %0d users%0s %.0f dBFS", users, noisy ? " noisy" : "", dbfs),
                 K_PRACH, shift);
    for (int n = 0; n < N; n++) begin
      xr[n] = 0.0;
      xi[n] = 0.0;
    end
    for (int u = 0; u < users; u++) begin
      int root = rand_range(1, 838);
      int delay = rand_range(0, PRACH_N - 1);
      for (int k = 0; k < N; k++) begin
        br[k] = 0.0;
        bi[k] = 0.0;
      end
      for (int k = 0; k < 839; k++) begin
        real phase = -PI * root * ((k * (k + 1)) % 1678) / 839.0;
        int bin_k = (k - 419 + PRACH_N) % PRACH_N;
        br[bin_k] = $cos(phase);
        bi[bin_k] = $sin(phase);
      end
      dft(br, bi, PRACH_N, 1);
      for (int n = 0; n < PRACH_N; n++) begin
        xr[(n+delay)%PRACH_N] += br[n];
        xi[(n+delay)%PRACH_N] += bi[n];
      end
    end
    if (noisy) begin
      real power = 0.0;
      for (int n = 0; n < PRACH_N; n++) power += xr[n] * xr[n] + xi[n] * xi[n];
      power = $sqrt(power / PRACH_N / 2.0);
      for (int n = 0; n < PRACH_N; n++) begin
        xr[n] += gauss() * power;
        xi[n] += gauss() * power;
      end
    end
    set_level(c, xr, xi, PRACH_N, dbfs);
    return c;
  endfunction

  // RB counts of the carrier bandwidths
  int rb_counts[6] = '{6, 15, 25, 50, 75, 100};

  function automatic rx_case noise_case(input kind_e kind, input int amp, input logic [10:0] shift);
    rx_case c = new_case($sformatf("%0s noise %0d", (kind == K_PRACH) ? "PRACH" : "symbol", amp),
                         kind, shift);
    if (kind == K_SYMBOL) c.job.n_rb = RB_W'(rb_counts[rand_range(0, 5)]);
    for (int n = 0; n < ((kind == K_PRACH) ? PRACH_N : N); n++) begin
      c.re[n] = rand_range(-amp, amp);
      c.im[n] = rand_range(-amp, amp);
    end
    return c;
  endfunction

  function automatic rx_case lost_case();
    rx_case c = new_case("lost", K_LOST, 11'($urandom));
    c.job.prach = 1'($urandom);
    c.job.sat = 1'($urandom);
    return c;
  endfunction

  // One value at sample 0 (or 1024 for a symbol, rotated by exactly -j)
  function automatic rx_case impulse_case(input kind_e kind, input int at, input int range_v,
                                          input logic [10:0] shift);
    rx_case c = new_case($sformatf("%0s impulse at %0d", (kind == K_PRACH) ? "PRACH" : "symbol", at),
                         kind, shift);
    if (kind == K_SYMBOL) c.job.n_rb = RB_W'(rb_counts[rand_range(0, 5)]);
    c.re[at] = rand_range(-range_v, range_v);
    c.im[at] = rand_range(-range_v, range_v);
    c.exact = 1'b1;
    c.exact_at = at;
    return c;
  endfunction

  // WINDOW WRITER (pool port RX_POOL_PORT_WIN)
  int     page_owner[RX_N_PAGE];  // case index, -1 free
  int     free_pages[$];
  rx_case filled_q[$];
  bit     hold_fill;
  bit     fill_idle;
  int     fill_gap_pct;

  task automatic drive_write_idle();
    pool_we[RX_POOL_PORT_WIN]      <= 1'b0;
    pool_wr_page[RX_POOL_PORT_WIN] <= 'x;
    pool_wr_addr[RX_POOL_PORT_WIN] <= 'x;
    pool_wr_data[RX_POOL_PORT_WIN] <= 'x;
  endtask

  task automatic writer();
    foreach (cases[i]) begin
      rx_case c = cases[i];
      int pages = (c.kind == K_PRACH) ? PRACH_PAGES : PAGES_PER_SYM;
      int count = (c.kind == K_PRACH) ? PRACH_N : N;
      if (c.kind == K_LOST) begin
        c.filled = 1'b1;
        filled_q.push_back(c);
        continue;
      end
      while (free_pages.size() < pages || hold_fill) @(posedge clk);
      for (int k = 0; k < pages; k++) begin
        int pick = rand_range(0, free_pages.size() - 1);
        c.job.pages[k] = RX_PAGE_W'(free_pages[pick]);
        page_owner[free_pages[pick]] = i;
        free_pages.delete(pick);
      end
      for (int n = 0; n < count; n++) begin
        while (hold_fill || (fill_gap_pct > 0 && rand_range(1, 100) <= fill_gap_pct)) begin
          @(posedge clk);
          drive_write_idle();
          fill_idle = 1'b1;
        end
        fill_idle = 1'b0;
        @(posedge clk);
        pool_we[RX_POOL_PORT_WIN]      <= 1'b1;
        pool_wr_page[RX_POOL_PORT_WIN] <= c.job.pages[part_slot(c, n/PAGE_WORDS)];
        pool_wr_addr[RX_POOL_PORT_WIN] <= 8'(n % PAGE_WORDS);
        pool_wr_data[RX_POOL_PORT_WIN] <= {16'(c.im[n]), 16'(c.re[n])};
      end
      @(posedge clk);
      drive_write_idle();
      fill_idle = 1'b1;
      c.filled = 1'b1;
      filled_q.push_back(c);
    end
  endtask

  // JOB DRIVER
  int fill_lead;

  function automatic int filled_count();
    int count = 0;
    foreach (cases[i]) count += cases[i].filled;
    return count;
  endfunction

  // The handle changes with the inputs, after the monitor has seen the edge
  rx_case presented;

  task automatic driver();
    rx_case c = null;
    int sent = 0;
    int idle = 0;
    int lead = (fill_lead < cases.size()) ? fill_lead : cases.size();
    // A lead of filled windows lets the jobs run back to back, as when every stream's window ends together
    while (filled_count() < lead) @(posedge clk);
    // One drive per edge: the job is held until the edge that takes it
    while (sent < cases.size()) begin
      @(posedge clk);
      if (c != null && job_valid && job_ready && rst_n) begin
        c = null;
        sent++;
        idle = 0;
      end
      if (c == null && filled_q.size() != 0 && idle >= filled_q[0].gap) begin
        c = filled_q.pop_front();
        presented <= c;
        job_valid <= 1'b1;
        job       <= c.job;
      end else if (c == null) begin
        job_valid <= 1'b0;
        job       <= 'x;
        idle++;
      end
    end
  endtask

  // DONE BACK-PRESSURE
  int ready_pct;
  int stall_every;
  bit need_b2b;
  bit need_all_b2b;
  bit need_full;

  task automatic consumer();
    forever begin
      @(posedge clk);
      if (stall_every > 0 && (cycle % stall_every) < (stall_every / 2)) done_ready <= 1'b0;
      else done_ready <= (rand_range(1, 100) <= ready_pct);
    end
  endtask

  // MONITOR
  rx_case accepted_q[$];  // accepted and not yet retired, in order
  rx_case read_q[$];  // accepted FFT jobs with reads to come
  rx_case last_fft;
  longint pops;
  longint accepts;
  longint retired_count;
  longint prev_handshake;
  longint sat_at[$];
  int     reset_cycles;
  int     first_cycle_accepts;
  bit     first_after_reset;
  int     full_cycles;
  int     b2b_starts;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycles++;
      if (job_ready || done_valid || fft_re || fft_we)
        fail($sformatf("transfer offered in reset, cycle %0d", cycle));
      if (reset_cycles > 1 && (busy || evt != '0))
        fail($sformatf("busy or event in reset, cycle %0d", cycle));
      // Jobs inside the unit are dropped with their pages
      foreach (accepted_q[j]) begin
        accepted_q[j].dropped = 1'b1;
        release_pages(accepted_q[j]);
      end
      accepted_q.delete();
      read_q.delete();
      ret_valid_q = 1'b0;
      ret_taken_q = 1'b0;
      if (ret_valid) fail($sformatf("return offered in reset, cycle %0d", cycle));
      last_fft = null;
      pops = 0;
      accepts = 0;
      prev_handshake = 0;
    end else begin
      first_after_reset = (reset_cycles > 0);
      reset_cycles = 0;
      monitor_cycle();
    end
  end

  // Pages the unit has not returned go back to the writer
  function automatic void release_pages(input rx_case c);
    for (int k = 0; k < page_total(c); k++) begin
      if (c.returned[k]) continue;
      page_owner[c.job.pages[k]] = -1;
      free_pages.push_back(int'(c.job.pages[k]));
    end
  endfunction

  // RETURN TAKER
  // Takes each return after a random wait, well below the 256 cycles to the next one
  int     ret_wait;
  longint ret_since;
  int     ret_count;

  task automatic return_taker();
    forever begin
      @(posedge clk);
      if (ret_valid && ret_ready) ret_wait = -1;
      if (ret_valid && ret_wait < 0) ret_wait = rand_range(0, RET_DELAY_MAX);
      ret_ready <= ret_valid && ret_wait == 0 ? 1'b1 : (ret_wait <= 0 && rand_range(0, 1) == 1);
      if (ret_wait > 0) ret_wait--;
    end
  endtask

  // A return must be a page the packer does not read, taken back once, after its last read
  task automatic check_return();
    int     page = int'(ret_page);
    int     slot = -1;
    rx_case c;
    longint expect_at;
    if (page >= RX_N_PAGE || page_owner[page] < 0) begin
      fail($sformatf("return of page %0d, which no job owns, cycle %0d", page, cycle));
      return;
    end
    c = cases[page_owner[page]];
    for (int k = 0; k < page_total(c); k++) if (c.job.pages[k] == ret_page) slot = k;
    if (!c.accepted || c.retired || c.kind == K_LOST || slot < 0) begin
      fail($sformatf("%0s: return of page %0d while the job is not inside, cycle %0d", c.name, page, cycle));
      return;
    end
    expect_at = c.accept_cycle + 1 + PAGE_WORDS * ((slot - part_slot(c, 0) + PAGES_PER_SYM) % PAGES_PER_SYM + 1);
    if (slot < kept_pages(c))
      fail($sformatf("%0s: page slot %0d returned, the packer reads it", c.name, slot));
    if (c.returned[slot]) fail($sformatf("%0s: page slot %0d returned twice", c.name, slot));
    if (ret_since != expect_at)
      fail($sformatf("%0s: return of page slot %0d offered in cycle %0d, expected %0d", c.name, slot, ret_since,
                     expect_at));
    c.returned[slot] = 1'b1;
    c.n_returns++;
    ret_count++;
    page_owner[page] = -1;
    free_pages.push_back(page);
  endtask

  bit                   ret_valid_q;
  bit                   ret_taken_q;
  logic [RX_PAGE_W-1:0] ret_page_q;

  task automatic monitor_cycle();
    longint in_unit;
    bit     issue_free;
    bit     exp_ready;
    if ($isunknown({job_ready, done_valid, busy, evt, fft_re, fft_we}))
      fail($sformatf("unknown control output in cycle %0d", cycle));

    // Pop of the queue head in the previous cycle
    if (done_valid) begin
      if (accepted_q.size() == 0) begin
        fail($sformatf("done with no job inside, cycle %0d", cycle));
      end else if (accepted_q[0].done_first == 0) begin
        rx_case c = accepted_q[0];
        longint earliest = c.accept_cycle + ((c.kind == K_LOST) ? LOST_TO_DONE : 1 + RD_TO_DONE);
        longint expect_at = (prev_handshake + 1 > earliest) ? prev_handshake + 1 : earliest;
        c.done_first = cycle;
        pops++;
        if (cycle != expect_at)
          fail($sformatf("%0s: done in cycle %0d, expected %0d", c.name, cycle, expect_at));
      end
    end

    // Ready, from the queue depth and the read issue
    in_unit = accepts - pops;
    issue_free = (last_fft == null) || (cycle >= last_fft.accept_cycle + N);
    exp_ready = (in_unit < QUEUE_DEPTH) && issue_free;
    if (in_unit == QUEUE_DEPTH) full_cycles++;
    if (job_ready != exp_ready)
      fail($sformatf("ready %0d in cycle %0d, expected %0d (%0d inside)", job_ready, cycle, exp_ready,
                     in_unit));

    // Busy while a job is inside
    if (busy != (accepted_q.size() != 0))
      fail($sformatf("busy %0d in cycle %0d with %0d jobs inside", busy, cycle, accepted_q.size()));

    // Accept
    if (job_valid && job_ready) begin
      rx_case c = presented;
      if (first_after_reset) first_cycle_accepts++;
      c.accepted = 1'b1;
      c.accept_cycle = cycle;
      accepted_q.push_back(c);
      accepts++;
      if (c.kind != K_LOST) begin
        if (last_fft != null && cycle == last_fft.accept_cycle + N) begin
          b2b_starts++;
          c.b2b = 1'b1;
        end
        read_q.push_back(c);
        last_fft = c;
      end
    end

    // Reads, one per cycle from the cycle after the accept
    if (fft_re) begin
      if (read_q.size() == 0) begin
        fail($sformatf("read of page %0d with no job to read, cycle %0d", fft_rd_page, cycle));
      end else begin
        rx_case c = read_q[0];
        int r = c.n_reads;
        if (fft_rd_page != c.job.pages[part_slot(c, r/PAGE_WORDS)] || fft_rd_addr != 8'(r % PAGE_WORDS))
          fail($sformatf("%0s read %0d of page %0d word %0d, expected %0d %0d", c.name, r, fft_rd_page,
                         fft_rd_addr, c.job.pages[part_slot(c, r/PAGE_WORDS)], r % PAGE_WORDS));
        if (cycle != c.accept_cycle + 1 + r)
          fail($sformatf("%0s read %0d in cycle %0d, expected %0d", c.name, r, cycle,
                         c.accept_cycle + 1 + r));
        c.n_reads++;
        if (c.n_reads == ((c.kind == K_PRACH) ? PRACH_N : N)) void'(read_q.pop_front());
      end
    end

    // Returns, held until taken
    if (ret_valid && !ret_valid_q) ret_since = cycle;
    if (ret_valid_q && !ret_taken_q && (!ret_valid || ret_page != ret_page_q))
      fail($sformatf("return of page %0d withdrawn before it was taken, cycle %0d", ret_page_q, cycle));
    if (ret_valid && ret_ready) check_return();
    ret_valid_q = ret_valid;
    ret_taken_q = ret_valid && ret_ready;
    ret_page_q  = ret_page;
    if (ret_valid && ret_ready) ret_valid_q = 1'b0;

    // Writes into the job's own pages after its reads
    if (fft_we) check_write();

    // Events
    if (evt.sat_fft) sat_at.push_back(cycle);
    begin
      rx_evt_t others = evt;
      others.sat_fft = 1'b0;
      if (others != '0) fail($sformatf("event other than sat_fft in cycle %0d", cycle));
    end

    // Done handshake
    if (done_valid && done_ready && accepted_q.size() != 0) begin
      rx_case c = accepted_q.pop_front();
      prev_handshake = cycle;
      retire(c);
    end else if (done_valid && accepted_q.size() != 0) begin
      rx_job_t expect_job = accepted_q[0].job;
      expect_job.sat = done.sat;
      if (done != expect_job) fail($sformatf("%0s: done record differs while waiting", accepted_q[0].name));
    end
  endtask

  task automatic check_write();
    int      page = int'(pool_wr_page[RX_POOL_PORT_FFT]);
    int      owner;
    rx_case  c;
    int      slot = -1;
    int      position;
    int      bin_k;
    longint  expect_at;
    if (page >= RX_N_PAGE || page_owner[page] < 0) begin
      fail($sformatf("write of page %0d, which no job owns, cycle %0d", page, cycle));
      return;
    end
    owner = page_owner[page];
    c = cases[owner];
    if (!c.accepted || c.retired) begin
      fail($sformatf("%0s: write of page %0d while not inside, cycle %0d", c.name, page, cycle));
      return;
    end
    for (int k = 0; k < page_total(c); k++)
      if (c.job.pages[k] == pool_wr_page[RX_POOL_PORT_FFT]) slot = k;
    position = slot * PAGE_WORDS + int'(pool_wr_addr[RX_POOL_PORT_FFT]);
    if (position >= sent_bins(c)) begin
      fail($sformatf("%0s: write of position %0d, the packer sends %0d bins, cycle %0d", c.name, position,
                     sent_bins(c), cycle));
      return;
    end
    bin_k = bin_at(c, position);
    if (c.n_reads != ((c.kind == K_PRACH) ? PRACH_N : N))
      fail($sformatf("%0s: write of page %0d before the last read, cycle %0d", c.name, page, cycle));
    if (c.written[bin_k]) fail($sformatf("%0s: bin %0d written twice", c.name, bin_k));
    expect_at = c.accept_cycle + 1 + RD_TO_WR + bitrev(bin_k, NFFT_W);
    if (cycle != expect_at)
      fail($sformatf("%0s: bin %0d written in cycle %0d, expected %0d", c.name, bin_k, cycle, expect_at));
    c.written[bin_k] = 1'b1;
    c.n_writes++;
    c.out_re[bin_k] = $signed(pool_wr_data[RX_POOL_PORT_FFT].i);
    c.out_im[bin_k] = $signed(pool_wr_data[RX_POOL_PORT_FFT].q);
  endtask

  // CHECKS AT RETIREMENT
  real snr_min_seen = 1000.0;
  real err_max_seen = 0.0;  // in predicted standard deviations
  real err_lsb_seen = 0.0;

  function automatic string pad(input string text);
    string padded = text;
    while (padded.len() < 30) padded = {padded, " "};
    return padded;
  endfunction

  function automatic longint round_even(input longint value, input int k);
    longint q = value >>> k;
    longint r = value - (q <<< k);
    longint half = longint'(1) <<< (k - 1);
    if (r > half || (r == half && q[0])) q++;
    return q;
  endfunction

  // Impulse alone: every stage keeps or halves it, the output drops two guard bits
  function automatic int impulse_path(input int value, input logic [10:0] shift);
    longint v = longint'(value) <<< 2;
    for (int b = 0; b < 11; b++) if (shift[b]) v = round_even(v, 1);
    v = round_even(v, 2);
    return int'(v);
  endfunction

  task automatic retire(input rx_case c);
    rx_job_t expect_job = c.job;
    int      expect_writes = sent_bins(c);
    c.retired = 1'b1;
    retired_count++;
    expect_job.sat = done.sat;
    if (done != expect_job) fail($sformatf("%0s: done record %p, expected %p", c.name, done, expect_job));
    c.sat_out = done.sat;
    if (c.n_writes != expect_writes)
      fail($sformatf("%0s: %0d bins written, expected %0d", c.name, c.n_writes, expect_writes));
    if (c.n_returns != page_total(c) - kept_pages(c))
      fail($sformatf("%0s: %0d pages returned, expected %0d", c.name, c.n_returns,
                     page_total(c) - kept_pages(c)));
    if (c.kind != K_LOST && !c.expect_sat) begin
      if (c.exact) check_exact(c);
      else check_values(c);
    end
    release_pages(c);
  endtask

  // Rotation of sample 512 by exactly 46341 (1 - j) / 65536, the NCO's value at a phase of pi / 4
  localparam longint ROT_512 = 46341;

  task automatic check_exact(input rx_case c);
    int     bad = 0;
    int     at = c.exact_at;
    longint vr;
    longint vi;
    case (at)
      0: begin
        vr = c.re[0];
        vi = c.im[0];
      end
      512: begin
        vr = round_even((longint'(c.re[at]) + c.im[at]) * ROT_512, 16);
        vi = round_even((longint'(c.im[at]) - c.re[at]) * ROT_512, 16);
      end
      default: begin
        vr = c.im[at];
        vi = -c.re[at];
      end
    endcase
    // Bin k is v exp(-j 2 pi k at / N), a whole number of quarter turns, then the stage rounding
    for (int k = 0; k < N; k++) begin
      int  turns = (k * (at / 512)) % 4;
      longint tr = (turns == 0) ? vr : (turns == 1) ? vi : (turns == 2) ? -vr : -vi;
      longint ti = (turns == 0) ? vi : (turns == 1) ? -vr : (turns == 2) ? -vi : vr;
      if (!c.written[k]) continue;
      if (c.out_re[k] != impulse_path(int'(tr), c.job.fft_shift) ||
          c.out_im[k] != impulse_path(int'(ti), c.job.fft_shift))
        bad++;
    end
    $display("CASE %0s shift %03h  value %0d %0d  rotated %0d %0d  bin 0 %0d %0d  mismatches %0d",
             pad(c.name), c.job.fft_shift, c.re[at], c.im[at], vr, vi, c.out_re[0], c.out_im[0], bad);
    if (bad != 0) fail($sformatf("%0s: %0d bins differ from the exact value", c.name, bad));
  endtask

  task automatic check_values(input rx_case c);
    real xr[N];
    real xi[N];
    real sig = 0.0;
    real err = 0.0;
    real max_err = 0.0;
    real max_sigma = 0.0;
    real sigma = noise_sigma(c.job.fft_shift, c.kind == K_PRACH);
    int  over = 0;
    reference(c, xr, xi);
    for (int k = 0; k < N; k++) begin
      real er = c.out_re[k] - xr[k];
      real ei = c.out_im[k] - xi[k];
      real mag = $sqrt(xr[k] * xr[k] + xi[k] * xi[k]);
      real bound = BOUND_FLOOR + BOUND_SIGMA * sigma + BOUND_REL * mag;
      if (!c.written[k]) continue;
      sig += xr[k] * xr[k] + xi[k] * xi[k];
      err += er * er + ei * ei;
      if (er < 0) er = -er;
      if (ei < 0) ei = -ei;
      if (er > bound || ei > bound) over++;
      if (er > max_err) max_err = er;
      if (ei > max_err) max_err = ei;
    end
    max_sigma = max_err / sigma;
    c.snr = (err > 0.0) ? 10.0 * $log10(sig / err) : 200.0;
    if (c.min_snr > 0.0 && c.snr < snr_min_seen) snr_min_seen = c.snr;
    if (max_sigma > err_max_seen) err_max_seen = max_sigma;
    if (max_err > err_lsb_seen) err_lsb_seen = max_err;
    $display("CASE %0s shift %03h  out rms %6.4f  SNR %6.2f dB  max err %5.2f LSB (%4.2f sigma of %5.3f)",
             pad(c.name), c.job.fft_shift, $sqrt(sig / c.n_writes) / FULL, c.snr, max_err, max_sigma,
             sigma);
    if (over != 0) fail($sformatf("%0s: %0d values beyond the error bound", c.name, over));
    if (c.snr < c.min_snr) fail($sformatf("%0s: SNR %.2f dB below %.1f dB", c.name, c.snr, c.min_snr));
  endtask

  // Saturation marks and events once every job has retired
  task automatic check_sat();
    foreach (sat_at[e]) begin
      bit in_window = 1'b0;
      foreach (cases[i])
      if (cases[i].expect_sat && cases[i].accepted && sat_at[e] > cases[i].accept_cycle &&
            sat_at[e] < cases[i].done_first)
        in_window = 1'b1;
      if (!in_window) fail($sformatf("sat_fft in cycle %0d outside every saturating job", sat_at[e]));
    end
    foreach (cases[i]) begin
      rx_case c = cases[i];
      bit neighbour = 1'b0;
      int events = 0;
      if (!c.retired) continue;
      foreach (cases[o]) begin
        longint apart;
        if (o == i || !cases[o].fft_sat || !cases[o].accepted || c.kind == K_LOST) continue;
        apart = cases[o].accept_cycle - c.accept_cycle;
        if (apart < 0) apart = -apart;
        if (apart < WINDOW_CLOSE - WINDOW_OPEN) neighbour = 1'b1;
      end
      foreach (sat_at[e]) if (sat_at[e] > c.accept_cycle && sat_at[e] < c.done_first) events++;
      if (c.expect_sat || c.job.sat) begin
        if (!c.sat_out) fail($sformatf("%0s: saturation not marked", c.name));
        if (c.expect_sat && events == 0) fail($sformatf("%0s: no sat_fft event", c.name));
        if (c.expect_sat) $display("CASE %0s marked %0d, %0d event cycles", pad(c.name), c.sat_out, events);
      end else begin
        if (c.sat_out) fail($sformatf("%0s: marked saturated", c.name));
        if (neighbour) $display("CASE %0s neighbour of an IFFT saturation, marked %0d", pad(c.name), c.sat_out);
      end
    end
  endtask

  // TESTS
  function automatic void add(input rx_case c, input int gap = 0);
    c.gap = gap;
    cases.push_back(c);
  endfunction

  task automatic build_grids();
    logic [10:0] shifts[4] = '{11'h352, 11'h352, 11'h2AD, 11'h692};
    for (int j = 0; j < 16; j++) begin
      int bits = (j % 4 == 3) ? 0 : 2 * (1 + j % 3);
      add(symbol_case(100, bits, -13.0, shifts[j%4]));
    end
    add(symbol_case(100, 6, -7.0, 11'h352));
    add(symbol_case(100, 0, -7.0, 11'h352));
    add(symbol_case(100, 2, -19.0, 11'h352));
    cases[$].min_snr = 55.0;
    add(symbol_case(6, 4, -13.0, 11'h352));
    add(symbol_case(50, 6, -13.0, 11'h352));
  endtask

  task automatic build_prach();
    logic [10:0] shifts[3] = '{11'h6C8, 11'h6C8, 11'h390};
    for (int j = 0; j < 12; j++) add(prach_case(1 + j % 3, j % 2 == 1, -13.0, shifts[j%3]));
    // Symbols and PRACH sequences back to back
    for (int j = 0; j < 6; j++) begin
      add(symbol_case(100, 2 * (1 + j % 3), -13.0, 11'h352));
      add(prach_case(1, 1'b1, -13.0, 11'h6C8));
    end
    add(prach_case(2, 1'b1, -7.0, 11'h6C8));
  endtask

  task automatic build_mixed();
    for (int j = 0; j < 36; j++) begin
      int pick = rand_range(0, 9);
      int gap = (rand_range(0, 3) == 0) ? rand_range(1, 3000) : 0;
      if (pick < 2) add(lost_case(), gap);
      else if (pick < 4) add(prach_case(rand_range(1, 3), 1'($urandom), -13.0, 11'h6C8), gap);
      else if (pick < 5) add(noise_case(K_SYMBOL, 1500, 11'h352), gap);
      else add(symbol_case(100, 2 * rand_range(0, 3), -13.0, 11'h352), gap);
      if (cases[$].kind != K_LOST && rand_range(0, 5) == 0) cases[$].job.sat = 1'b1;
    end
  endtask

  task automatic build_lost();
    add(lost_case());
    add(lost_case());
    add(symbol_case(100, 2, -13.0, 11'h352));
    add(lost_case());
    add(symbol_case(100, 4, -13.0, 11'h352));
    add(lost_case());
    add(lost_case());
    add(lost_case());
    add(prach_case(1, 1'b0, -13.0, 11'h6C8));
    add(symbol_case(100, 6, -13.0, 11'h352));
    for (int j = 0; j < 6; j++) add(lost_case());
    add(symbol_case(100, 0, -13.0, 11'h352));
    add(prach_case(2, 1'b1, -13.0, 11'h6C8));
    add(lost_case(), 5000);
    add(symbol_case(100, 2, -13.0, 11'h352));
    add(lost_case());
  endtask

  task automatic build_exact();
    for (int j = 0; j < 40; j++) begin
      // small values and few shifts make ties frequent
      int range_v = (j < 12) ? 8000 : 12;
      logic [10:0] shift = 11'($urandom);
      if (j >= 12) shift = (11'd1 << $urandom_range(10)) | (11'(j % 2) << $urandom_range(10));
      if (j % 10 == 9) shift = '0;
      case (j % 4)
        0: add(impulse_case(K_PRACH, 0, range_v, shift));
        1: add(impulse_case(K_SYMBOL, 0, range_v, shift));
        2: add(impulse_case(K_SYMBOL, 1024, range_v, shift));
        default: begin
          add(impulse_case(K_SYMBOL, 512, range_v, shift));
          // I + Q of +-32768 puts the rotated I on a tie
          if (j % 8 == 3) begin
            cases[$].re[512] = (j % 16 == 3) ? rand_range(1, 16000) : rand_range(-16000, 0);
            cases[$].im[512] = ((j % 16 == 3) ? 32768 : -32768) - cases[$].re[512];
          end
        end
      endcase
    end
  endtask

  task automatic build_sat();
    rx_case c;
    add(symbol_case(100, 6, -13.0, 11'h352));
    // Rotation only: a 45 degree input turned by pi/8 passes full scale, and the first shift keeps
    // the impulse in range afterwards
    c = new_case("sat rotation", K_SYMBOL, 11'h001);
    c.re[256] = 32767;
    c.im[256] = 32767;
    c.expect_sat = 1'b1;
    add(c);
    add(symbol_case(100, 4, -13.0, 11'h352));
    // Rotation only: a PRACH Q of -32768 has no conjugate in 16 bits
    c = new_case("sat PRACH -32768", K_PRACH, 11'h001);
    for (int n = 0; n < PRACH_N; n++) c.re[n] = rand_range(-20, 20);
    c.re[5] = -32768;
    c.im[5] = -32768;
    c.expect_sat = 1'b1;
    add(c);
    add(prach_case(1, 1'b1, -13.0, 11'h6C8));
    // Conjugation only: bins 4m of j 16384 (1 + (-j)^k) reach +32768 in Q
    c = new_case("sat conjugation", K_PRACH, 11'h000);
    c.im[0] = 16384;
    c.im[512] = 16384;
    c.expect_sat = 1'b1;
    add(c);
    add(symbol_case(100, 2, -13.0, 11'h352));
    // Inside the IFFT: unscaled DC
    c = new_case("sat inside", K_SYMBOL, 11'h000);
    for (int n = 0; n < N; n++) c.re[n] = 4000;
    c.expect_sat = 1'b1;
    c.fft_sat = 1'b1;
    add(c);
    add(symbol_case(100, 6, -13.0, 11'h352));
    add(symbol_case(100, 6, -13.0, 11'h352), 5000);
    // Inside the IFFT on a PRACH sequence, odd bins included
    c = noise_case(K_PRACH, 30000, 11'h000);
    c.name = "sat PRACH inside";
    c.expect_sat = 1'b1;
    c.fft_sat = 1'b1;
    add(c, 5000);
    add(prach_case(1, 1'b1, -13.0, 11'h6C8), 5000);
  endtask

  // IFFT saturations in a back-to-back run. Each saturating job sits between neighbours at -13 dBFS
  // on the standard schedule, whose stage peaks stay below 0.65 of full scale. Samples 0 and 1024
  // of the pair job rotate to the same real value A, so stage 0 forms 2A and stage 1 halves it. At
  // A = 30000 stage 0 exceeds its limit 1.8 times over and nothing else saturates, so the job is
  // marked by the IFFT alone. At A = 8000 stage 0 peaks at 0.49 of its limit.
  function automatic rx_case stage0_pair(input int amp);
    rx_case c = new_case($sformatf("stage 0 pair %0d", amp), K_SYMBOL, 11'h002);
    c.re[0] = amp;
    c.im[N/2] = amp;
    return c;
  endfunction

  task automatic build_sat_b2b();
    rx_case c;
    add(symbol_case(100, 6, -13.0, 11'h352));
    c = stage0_pair(30000);
    c.expect_sat = 1'b1;
    c.fft_sat = 1'b1;
    add(c);
    add(symbol_case(100, 4, -13.0, 11'h352));
    add(stage0_pair(8000));
    c = stage0_pair(30000);
    c.expect_sat = 1'b1;
    c.fft_sat = 1'b1;
    add(c);
    add(stage0_pair(8000));
    // Unscaled DC saturates from stage 3 to the output, up to the job's last write
    c = new_case("sat inside DC", K_SYMBOL, 11'h000);
    for (int n = 0; n < N; n++) c.re[n] = 4000;
    c.expect_sat = 1'b1;
    c.fft_sat = 1'b1;
    add(c);
    add(symbol_case(100, 0, -13.0, 11'h352));
    add(prach_case(1, 1'b1, -13.0, 11'h6C8));
    c = noise_case(K_PRACH, 30000, 11'h000);
    c.name = "sat PRACH inside";
    c.expect_sat = 1'b1;
    c.fft_sat = 1'b1;
    add(c);
    add(symbol_case(100, 2, -13.0, 11'h352));
    c = stage0_pair(30000);
    c.expect_sat = 1'b1;
    c.fft_sat = 1'b1;
    add(c);
    c = stage0_pair(30000);
    c.expect_sat = 1'b1;
    c.fft_sat = 1'b1;
    add(c);
    add(symbol_case(50, 6, -13.0, 11'h352));
  endtask

  // Resets while reading, while writing, while done waits, and with a job in the first cycle after
  task automatic run_resets();
    int at[4] = '{1000, 3500, 9000, 2};
    foreach (at[r]) begin
      // wait until jobs are moving, then cut them
      while (accepts == 0) @(posedge clk);
      repeat (at[r]) @(posedge clk);
      hold_fill = 1'b1;
      while (!fill_idle) @(posedge clk);
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (3 + r) @(posedge clk);
      rst_n <= 1'b1;
      hold_fill = 1'b0;
    end
  endtask

  task automatic build_reset();
    for (int j = 0; j < 14; j++) begin
      if (j % 5 == 4) add(lost_case());
      else if (j % 3 == 2) add(prach_case(1, 1'b1, -13.0, 11'h6C8));
      else add(symbol_case(100, 2 * (1 + j % 3), -13.0, 11'h352));
    end
  endtask

  initial begin
    longint limit;
    bit resets;
    errors = 0;
    need_all_b2b = 1'b0;
    need_b2b = 1'b1;
    need_full = 1'b0;
    cycle = 0;
    pops = 0;
    accepts = 0;
    retired_count = 0;
    prev_handshake = 0;
    hold_fill = 1'b0;
    fill_idle = 1'b1;
    resets = 1'b0;
    ready_pct = 100;
    stall_every = 0;
    fill_gap_pct = 0;
    fill_lead = 6;
    for (int n = 0; n < N; n++) begin
      cos_tab[n] = $cos(2.0 * PI * n / N);
      sin_tab[n] = $sin(2.0 * PI * n / N);
      rot_cos[n] = $cos(PI * n / N);
      rot_sin[n] = $sin(PI * n / N);
    end
    for (int p = 0; p < RX_N_PAGE; p++) begin
      page_owner[p] = -1;
      free_pages.push_back(p);
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "grids";
    case (test_name)
      "grids": build_grids();
      "prach": build_prach();
      "mixed": begin
        build_mixed();
        ready_pct = 40;
        fill_gap_pct = 20;
      end
      "lost": begin
        build_lost();
        stall_every = 20000;
        ready_pct = 90;
        need_full = 1'b1;
      end
      "exact": build_exact();
      "sat": build_sat();
      "sat_b2b": begin
        build_sat_b2b();
        need_all_b2b = 1'b1;
      end
      "reset": begin
        build_reset();
        resets = 1'b1;
        ready_pct = 70;
      end
      default: $fatal(1, "unknown test %0s", test_name);
    endcase

    rst_n = 1'b0;
    job_valid = 1'b0;
    job = 'x;
    done_ready = 1'b0;
    ret_ready = 1'b0;
    ret_wait = -1;
    ret_count = 0;
    drive_write_idle();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    limit = 0;
    foreach (cases[i]) limit += cases[i].gap + 3 * N;
    limit += 20000;
    fork
      writer();
      driver();
      consumer();
      return_taker();
      if (resets) run_resets();
    join_none
    fork
      begin
        while (retired_count + dropped_count() != cases.size()) @(posedge clk);
        repeat (4) @(posedge clk);
      end
      begin
        repeat (limit) @(posedge clk);
        fail($sformatf("watchdog: %0d of %0d jobs retired", retired_count, cases.size()));
      end
    join_any
    disable fork;
    check_sat();
    if (busy) fail("busy after the last job");
    $display("%0s: %0d jobs, %0d dropped, %0d cycles, lowest SNR %.2f dB, largest error %.2f LSB (%.2f sigma), %0s",
             test_name, cases.size(), dropped_count(), cycle, snr_min_seen, err_lsb_seen, err_max_seen,
             $sformatf("sat cycles %0d", sat_at.size()));
    $display("%0d back-to-back starts, %0d cycles with a full queue, %0d pages returned", b2b_starts, full_cycles,
             ret_count);
    if (ret_count == 0 && !resets) fail("no page returned");
    if (need_b2b && b2b_starts == 0) fail("no job started right after the previous one's last slot");
    if (need_all_b2b)
      foreach (cases[i])
        if (i > 0 && !cases[i].b2b) fail($sformatf("%0s did not follow the job before it directly", cases[i].name));
    if (need_full && full_cycles == 0) fail("the retire queue never filled");
    if (resets && dropped_count() == 0) fail("no job was cut by a reset");
    if (resets && first_cycle_accepts < 2) fail("no job taken in the first cycle after a reset");
    if (errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

  function automatic int dropped_count();
    int count = 0;
    foreach (cases[i]) count += cases[i].dropped;
    return count;
  endfunction

endmodule
