`timescale 1ns / 1ps

// Unit testbench of tba_fft against a double-precision IFFT.
module tb_fft;
  import tba_pkg::*;
  import tba_fft_pkg::*;

  localparam int unsigned N = NFFT;
  localparam real FULL = 8192.0;  // 1.0 in s2.13
  localparam real PI = 3.14159265358979323846;
  localparam real MAX_BIAS = 0.05;

  // JOB RECORD
  class fft_job;
    string       name;
    int          re[N];
    int          im[N];
    logic [10:0] shift;
    page_list_t  pages;
    job_id_t     id;
    int          gap;  // idle cycles before bin 0
    int          reset_at;  // bin at which a reset cuts the job, or -1
    bit          dropped;
    bit          checked;
    bit          expect_sat;
    bit          check_rails;
    bit          exact_dc;  // bins 0 and 1024 only, every output known exactly
    real         min_ser;
    real         max_err_lim;
    longint      sop_cycle;
    longint      last_in_cycle;
    longint      first_wr_cycle;
    longint      last_wr_cycle;
    int          sat_cycles;
    int          sat_named;  // saturation lanes that name this job
    int          out_re[N];
    int          out_im[N];
  endclass

  // DUT
  logic                   clk;
  logic                   rst_n;
  logic                   bin_valid;
  cplx16_t                bin;
  logic                   bin_sop;
  ifft_job_t              bin_job;
  logic                   pool_we;
  logic      [PAGE_W-1:0] pool_page;
  logic      [       7:0] pool_addr;
  cplx16_t                pool_wdata;
  logic                   done_valid;
  job_id_t                done;
  logic                   busy;
  evt_t                   evt;
  logic      [ N_TAG-1:0] sat_job_valid;
  job_id_t   [ N_TAG-1:0] sat_job;

  tba_fft #(
      .SAT_JOBS(1'b1)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_bin_valid     (bin_valid),
      .i_bin           (bin),
      .i_bin_sop       (bin_sop),
      .i_bin_job       (bin_job),
      .o_pool_we       (pool_we),
      .o_pool_page     (pool_page),
      .o_pool_addr     (pool_addr),
      .o_pool_wdata    (pool_wdata),
      .o_job_done_valid(done_valid),
      .o_job_done      (done),
      .o_busy          (busy),
      .o_evt           (evt),
      .o_sat_job_valid (sat_job_valid),
      .o_sat_job       (sat_job)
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

  // REFERENCE IFFT
  real cos_tab[N];
  real sin_tab[N];

  function automatic int bitrev(input int value);
    int result = 0;
    for (int b = 0; b < NFFT_W; b++) result |= ((value >> b) & 1) << (NFFT_W - 1 - b);
    return result;
  endfunction

  // Radix-2 decimation in time over doubles, x[n] = sum X[k] exp(+j 2 pi k n / N)
  task automatic ref_ifft(input fft_job job, output real xr[N], output real xi[N]);
    real ar[N];
    real ai[N];
    int scale = 0;
    for (int k = 0; k < N; k++) begin
      ar[bitrev(k)] = job.re[k];
      ai[bitrev(k)] = job.im[k];
    end
    for (int len = 2; len <= N; len *= 2) begin
      int step = N / len;
      for (int base = 0; base < N; base += len) begin
        for (int k = 0; k < len / 2; k++) begin
          real wr = cos_tab[k*step];
          real wi = sin_tab[k*step];
          int  top = base + k;
          int  bot = base + k + len / 2;
          real br = ar[bot] * wr - ai[bot] * wi;
          real bi = ar[bot] * wi + ai[bot] * wr;
          ar[bot] = ar[top] - br;
          ai[bot] = ai[top] - bi;
          ar[top] = ar[top] + br;
          ai[top] = ai[top] + bi;
        end
      end
    end
    for (int b = 0; b < NFFT_W; b++) scale += job.shift[b];
    for (int n = 0; n < N; n++) begin
      xr[n] = ar[n] / (2.0 ** scale);
      xi[n] = ai[n] / (2.0 ** scale);
    end
  endtask

  // STIMULUS HELPERS
  fft_job jobs[$];
  int next_id = 0;

  function automatic fft_job new_job(input string name, input logic [10:0] shift, input int gap);
    fft_job job = new();
    job.name = name;
    job.shift = shift;
    job.gap = gap;
    job.id = job_id_t'(next_id);
    for (int p = 0; p < PAGES_PER_SYM; p++) job.pages[p] = PAGE_W'($urandom_range(N_PAGE - 1));
    job.expect_sat = 1'b0;
    job.sat_named = 0;
    job.check_rails = 1'b0;
    job.exact_dc = 1'b0;
    job.reset_at = -1;
    job.min_ser = 70.0;
    job.max_err_lim = 4.0;
    next_id++;
    return job;
  endfunction

  function automatic int qam_level(input int bits);
    int m = 1 << (bits / 2);
    return 2 * $urandom_range(m - 1) - (m - 1);
  endfunction

  // Random QPSK, 16QAM or 64QAM grid of unit average power in the LTE bin map
  function automatic fft_job grid_job(input int n_rb, input int bits, input int gap);
    fft_job job;
    real norm;
    int half = 6 * n_rb;
    norm = (bits == 2) ? 1.0 / $sqrt(2.0) : (bits == 4) ? 1.0 / $sqrt(10.0) : 1.0 / $sqrt(42.0);
    job = new_job($sformatf("%0s %0d RB", (bits == 2) ? "QPSK" : (bits == 4) ? "16QAM" : "64QAM",
                            n_rb), shift_for(n_rb), gap);
    for (int k = 0; k < N; k++) begin
      job.re[k] = 0;
      job.im[k] = 0;
      if ((k >= 1 && k <= half) || k >= N - half) begin
        job.re[k] = $rtoi($floor(qam_level(bits) * norm * FULL + 0.5));
        job.im[k] = $rtoi($floor(qam_level(bits) * norm * FULL + 0.5));
      end
    end
    return job;
  endfunction

  // Schedule of the interface specification per RB count
  function automatic logic [10:0] shift_for(input int n_rb);
    case (n_rb)
      6: return 11'h350;
      15: return 11'h361;
      25: return 11'h2D1;
      50: return 11'h35A;
      75: return 11'h353;
      default: return 11'h2AD;
    endcase
  endfunction

  function automatic fft_job tone_job(input string name, input int k0, input int amp_re,
                                      input int amp_im, input logic [10:0] shift, input int gap);
    fft_job job = new_job(name, shift, gap);
    for (int k = 0; k < N; k++) begin
      job.re[k] = 0;
      job.im[k] = 0;
    end
    job.re[k0] = amp_re;
    job.im[k0] = amp_im;
    return job;
  endfunction

  function automatic fft_job random_job(input string name, input int amp, input logic [10:0] shift,
                                        input int gap);
    fft_job job = new_job(name, shift, gap);
    for (int k = 0; k < N; k++) begin
      job.re[k] = $signed($urandom_range(2 * amp)) - amp;
      job.im[k] = $signed($urandom_range(2 * amp)) - amp;
    end
    return job;
  endfunction

  // DRIVER
  task automatic drive_idle();
    bin_valid <= 1'b0;
    bin_sop   <= 1'b0;
    bin       <= 'x;
    bin_job   <= 'x;
  endtask

  task automatic drive_jobs();
    bit at_edge = 1'b0;  // the edge that releases a reset drives the next cycle too
    foreach (jobs[j]) begin
      fft_job job = jobs[j];
      repeat (job.gap) begin
        if (!at_edge) @(posedge clk);
        at_edge = 1'b0;
        drive_idle();
      end
      for (int k = 0; k < N; k++) begin
        if (!at_edge) @(posedge clk);
        at_edge = 1'b0;
        if (k == job.reset_at) begin
          // Reset in mid-traffic, the next job starts in the first cycle after it
          drive_idle();
          job.dropped = 1'b1;
          rst_n <= 1'b0;
          repeat (4) @(posedge clk);
          rst_n   <= 1'b1;
          at_edge = 1'b1;
          break;
        end
        bin_valid <= 1'b1;
        bin_sop   <= (k == 0);
        bin.i     <= 16'(job.re[k]);
        bin.q     <= 16'(job.im[k]);
        if (k == 0) begin
          bin_job           <= 'x;
          bin_job.id        <= job.id;
          bin_job.fft_shift <= job.shift;
          bin_job.pages     <= job.pages;
          job.sop_cycle = cycle + 1;
        end else begin
          bin_job <= 'x;
        end
        if (k == N - 1) job.last_in_cycle = cycle + 1;
      end
    end
    @(posedge clk);
    drive_idle();
  endtask

  // MONITOR
  int out_job = 0;
  int out_count = 0;
  int sat_total = 0;
  longint sat_at[$];
  longint named_at[$];
  job_id_t named_id[$];
  bit expect_done = 1'b0;
  job_id_t expect_done_id;

  int reset_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      reset_cycles = 0;
      monitor_cycle();
    end else begin
      reset_cycles++;
      if (reset_cycles > 1 && (pool_we || done_valid || busy || evt != '0 || sat_job_valid != '0))
        fail("output active during reset");
      // Jobs in flight are lost
      while (out_job < jobs.size() &&
             (jobs[out_job].dropped || (jobs[out_job].sop_cycle != 0 && jobs[out_job].sop_cycle < cycle))) begin
        jobs[out_job].dropped = 1'b1;
        out_job++;
      end
      out_count = 0;
      expect_done <= 1'b0;
    end
  end

  task automatic monitor_cycle();
    begin
      if ($isunknown({pool_we, done_valid, busy, evt, sat_job_valid}))
        fail($sformatf("unknown control output in cycle %0d", cycle));
      // Every saturation cycle names at least one job, and a named job only with the event
      if (evt.sat_fft != (sat_job_valid != '0))
        fail($sformatf("sat_fft %0d with job lanes %b in cycle %0d", evt.sat_fft, sat_job_valid, cycle));
      for (int t = 0; t < N_TAG; t++) begin
        if (sat_job_valid[t]) begin
          if ($isunknown(sat_job[t])) fail($sformatf("unknown job on saturation lane %0d in cycle %0d", t, cycle));
          named_at.push_back(cycle);
          named_id.push_back(sat_job[t]);
        end
      end
      if (pool_we && $isunknown({pool_page, pool_addr, pool_wdata}))
        fail($sformatf("unknown write in cycle %0d", cycle));
      if (evt.sat_fft) begin
        sat_total++;
        sat_at.push_back(cycle);
      end
      if (done_valid) begin
        if (!expect_done) fail($sformatf("unexpected job done %0d", done));
        else if (done != expect_done_id)
          fail($sformatf("job done id %0d, expected %0d", done, expect_done_id));
        expect_done <= 1'b0;
      end else if (expect_done) begin
        fail("job done missing one cycle after the last write");
        expect_done <= 1'b0;
      end
      if (!busy && (out_job < jobs.size()) && jobs[out_job].sop_cycle != 0 && cycle > jobs[out_job].sop_cycle)
        fail($sformatf("busy low with job %0d in flight", out_job));
      if (pool_we) begin
        if (out_job >= jobs.size()) begin
          fail("pool write with no job expected");
        end else begin
          fft_job job;
          int n;
          job = jobs[out_job];
          n   = bitrev(out_count);
          if (out_count == 0) job.first_wr_cycle = cycle;
          if (pool_page != job.pages[n>>8] || pool_addr != 8'(n & 255))
            fail($sformatf("%0s write %0d to page %0d word %0d, expected %0d %0d", job.name,
                           out_count, pool_page, pool_addr, job.pages[n>>8], n & 255));
          job.out_re[n] = $signed(pool_wdata.i);
          job.out_im[n] = $signed(pool_wdata.q);
          out_count++;
          if (out_count == N) begin
            job.last_wr_cycle = cycle;
            expect_done <= 1'b1;
            expect_done_id <= job.id;
            check_job(job);
            job.checked = 1'b1;
            out_job++;
            out_count = 0;
          end
        end
      end
    end
  endtask

  // CHECKS
  real ser_min_seen = 1000.0;

  function automatic string pad(input string text);
    string padded = text;
    while (padded.len() < 28) padded = {padded, " "};
    return padded;
  endfunction

  // Division by 2^k rounded half to even
  function automatic longint round_even(input longint value, input int k);
    longint q = value >>> k;
    longint r = value - (q <<< k);
    longint half = longint'(1) <<< (k - 1);
    if (r > half || (r == half && q[0])) q++;
    return q;
  endfunction

  // Bins 0 and 1024 alone: the even samples carry X[0] + X[1024] and the odd ones
  // X[0] - X[1024], and every stage either keeps or halves them.
  function automatic longint dc_path(input longint value, input logic [10:0] shift);
    longint v = value <<< 2;
    for (int b = 0; b < NFFT_W; b++) if (shift[b]) v = round_even(v, 1);
    v = round_even(v, 2);
    return v;
  endfunction

  task automatic check_exact_dc(input fft_job job);
    longint even_re = dc_path(job.re[0] + job.re[N/2], job.shift);
    longint even_im = dc_path(job.im[0] + job.im[N/2], job.shift);
    longint odd_re = dc_path(job.re[0] - job.re[N/2], job.shift);
    longint odd_im = dc_path(job.im[0] - job.im[N/2], job.shift);
    int bad = 0;
    for (int n = 0; n < N; n++) begin
      if (job.out_re[n] != ((n % 2 == 0) ? even_re : odd_re)) bad++;
      if (job.out_im[n] != ((n % 2 == 0) ? even_im : odd_im)) bad++;
    end
    $display("CASE %0s shift %03h  even %0d %0d  odd %0d %0d  mismatches %0d", pad(job.name), job.shift,
             even_re, even_im, odd_re, odd_im, bad);
    if (bad != 0) fail($sformatf("%0s: %0d values differ from the exact result", job.name, bad));
  endtask

  // Exact rail well beyond full scale, else within 4 LSB of the ideal value
  function automatic bit near_clipped(input real ideal, input int out);
    real diff = out - ideal;
    if (ideal > 32767.0 + 4.0) return out == 32767;
    if (ideal < -32768.0 - 4.0) return out == -32768;
    return (diff <= 4.0) && (diff >= -4.0);
  endfunction

  task automatic check_job(input fft_job job);
    real xr[N];
    real xi[N];
    real sig = 0.0;
    real err = 0.0;
    real max_err = 0.0;
    real bias_re = 0.0;
    real bias_im = 0.0;
    real ser;
    int clipped = 0;
    int bad_clip = 0;
    longint latency = job.first_wr_cycle - job.sop_cycle;
    longint tail = job.last_wr_cycle - job.last_in_cycle;
    if (latency != FFT_LAT)
      fail($sformatf("%0s latency %0d, expected %0d", job.name, latency, FFT_LAT));
    if (tail > FFT_LAT_MAX)
      fail($sformatf("%0s last write %0d cycles after last bin", job.name, tail));
    if (job.exact_dc) begin
      check_exact_dc(job);
      return;
    end
    ref_ifft(job, xr, xi);
    for (int n = 0; n < N; n++) begin
      real er;
      real ei;
      if (job.expect_sat) begin
        if (xr[n] > 32767.0 || xr[n] < -32768.0 || xi[n] > 32767.0 || xi[n] < -32768.0) clipped++;
        // Cases where only the last stage and the output saturate give the clipped ideal value
        if (job.check_rails) begin
          if (!near_clipped(xr[n], job.out_re[n])) bad_clip++;
          if (!near_clipped(xi[n], job.out_im[n])) bad_clip++;
        end
        continue;
      end
      er = job.out_re[n] - xr[n];
      ei = job.out_im[n] - xi[n];
      bias_re += er / N;
      bias_im += ei / N;
      sig += xr[n] * xr[n] + xi[n] * xi[n];
      err += er * er + ei * ei;
      if (er < 0) er = -er;
      if (ei < 0) ei = -ei;
      if (er > max_err) max_err = er;
      if (ei > max_err) max_err = ei;
    end
    if (job.expect_sat) begin
      $display("CASE %0s shift %03h  clipped ideal samples %0d  rails missed %0d", pad(job.name),
               job.shift, clipped, bad_clip);
      if (bad_clip != 0) fail($sformatf("%0s missed the rail on %0d values", job.name, bad_clip));
      return;
    end
    ser = (err > 0.0) ? 10.0 * $log10(sig / err) : 200.0;
    if (job.min_ser > 0.0 && ser < ser_min_seen) ser_min_seen = ser;
    $display("CASE %0s shift %03h  out rms %7.4f  SER %6.2f dB  max err %5.2f LSB  bias %6.3f %6.3f LSB",
             pad(job.name), job.shift, $sqrt(sig / N) / FULL, ser, max_err, bias_re, bias_im);
    // Round half up instead of half to even would leave a mean error near 1/8 LSB
    if (bias_re > MAX_BIAS || bias_re < -MAX_BIAS || bias_im > MAX_BIAS || bias_im < -MAX_BIAS)
      fail($sformatf("%0s mean error %.3f %.3f LSB", job.name, bias_re, bias_im));
    if (ser < job.min_ser)
      fail($sformatf("%0s SER %.2f dB below %.1f dB", job.name, ser, job.min_ser));
    if (max_err > job.max_err_lim)
      fail($sformatf("%0s error %.2f LSB above %.1f LSB", job.name, max_err, job.max_err_lim));
  endtask

  // Saturation events are counted from bin 0 to two cycles after the last write of each job
  task automatic check_sat();
    foreach (sat_at[e]) begin
      bit within_job = 1'b0;
      foreach (jobs[j])
        if (sat_at[e] >= jobs[j].sop_cycle && sat_at[e] <= jobs[j].last_wr_cycle + 2 && jobs[j].sop_cycle != 0)
          within_job = 1'b1;
      if (!within_job) fail($sformatf("sat_fft in cycle %0d outside every job", sat_at[e]));
    end
    foreach (jobs[j]) begin
      bit shared = 1'b0;
      if (jobs[j].dropped) continue;
      if (!jobs[j].checked) fail($sformatf("%0s never completed", jobs[j].name));
      foreach (sat_at[e])
      if (sat_at[e] >= jobs[j].sop_cycle && sat_at[e] <= jobs[j].last_wr_cycle + 2)
        jobs[j].sat_cycles++;
      foreach (jobs[o])
      if (o != j && jobs[o].expect_sat && !jobs[o].dropped && jobs[o].sop_cycle <= jobs[j].last_wr_cycle + 2 &&
            jobs[j].sop_cycle <= jobs[o].last_wr_cycle + 2)
        shared = 1'b1;
      if (jobs[j].expect_sat) begin
        $display("CASE %0s sat_fft on %0d cycles", pad(jobs[j].name), jobs[j].sat_cycles);
        if (jobs[j].sat_cycles == 0) fail($sformatf("%0s raised no sat_fft", jobs[j].name));
      end else if (!shared && jobs[j].sat_cycles != 0) begin
        fail($sformatf("%0s raised sat_fft on %0d cycles", jobs[j].name, jobs[j].sat_cycles));
      end
    end
  endtask

  // Each job named by a saturation lane was inside the unit at that cycle and is one the stimulus
  // saturates, and every saturating job is named at least once
  task automatic check_sat_jobs();
    foreach (named_at[e]) begin
      int owner = -1;
      foreach (jobs[j])
        if (!jobs[j].dropped && jobs[j].id == named_id[e] && jobs[j].sop_cycle != 0 &&
            named_at[e] > jobs[j].sop_cycle && named_at[e] <= jobs[j].last_wr_cycle + 2)
          owner = j;
      if (owner < 0) begin
        fail($sformatf("saturation in cycle %0d names job %0d, which is not inside", named_at[e],
                       named_id[e]));
      end else begin
        jobs[owner].sat_named++;
        if (!jobs[owner].expect_sat)
          fail($sformatf("saturation in cycle %0d names %0s, which does not saturate", named_at[e],
                         jobs[owner].name));
      end
    end
    foreach (jobs[j]) begin
      if (jobs[j].dropped) continue;
      if (jobs[j].expect_sat) begin
        $display("CASE %0s named by %0d saturation lanes", pad(jobs[j].name), jobs[j].sat_named);
        if (jobs[j].sat_named == 0) fail($sformatf("%0s never named by a saturation lane", jobs[j].name));
      end
    end
  endtask

  // TESTS
  task automatic build_impulses(input int stride);
    for (int k = 0; k < N; k += stride) begin
      int bin_k = k + ((k / stride) % stride);
      if (bin_k % 2 == 0) begin
        jobs.push_back(tone_job($sformatf("impulse bin %0d", bin_k), bin_k, 8192, 0, 11'h000, 0));
      end else begin
        jobs.push_back(tone_job($sformatf("impulse bin %0d", bin_k), bin_k, 20000, -12000, 11'h000, 0));
      end
    end
  endtask

  task automatic build_grids(input int reps);
    int rbs[6] = '{6, 15, 25, 50, 75, 100};
    repeat (reps) begin
      foreach (rbs[r]) begin
        jobs.push_back(grid_job(rbs[r], 2, 0));
        jobs.push_back(grid_job(rbs[r], 4, 0));
        jobs.push_back(grid_job(rbs[r], 6, 0));
      end
    end
  endtask

  task automatic build_tones();
    jobs.push_back(tone_job("tone bin 1", 1, 24000, -9000, 11'h000, 3));
    jobs.push_back(tone_job("tone bin 1023", 1023, -16000, 27000, 11'h000, 0));
    jobs.push_back(tone_job("tone bin 1024", 1024, 32767, 0, 11'h000, 0));
    jobs.push_back(tone_job("tone bin 2047", 2047, -32768, -32768, 11'h001, 17));
    jobs.push_back(tone_job("tone bin 300", 300, 12345, 6789, 11'h000, 0));
    jobs.push_back(tone_job("tone bin 1748", 1748, -20000, 500, 11'h000, 0));
    jobs.push_back(tone_job("tone bin 77 small", 77, 3, -2, 11'h000, 0));
    jobs[$].min_ser = 0.0;
    jobs.push_back(tone_job("tone bin 5 scaled", 5, 32767, -32768, 11'h7FF, 0));
    jobs[$].min_ser = 0.0;
    jobs.push_back(tone_job("tone bin 600 scaled", 600, 25000, 20000, 11'h0F0, 0));
  endtask

  // Back-to-back and spaced jobs with their own shift fields and pages
  task automatic build_b2b();
    int gaps[10] = '{0, 0, 1, 2, 37, 1023, 1500, 2600, 0, 0};
    int rbs[10] = '{100, 6, 100, 15, 50, 100, 25, 6, 75, 100};
    fft_job job;
    foreach (gaps[g]) jobs.push_back(grid_job(rbs[g], 2 + 2 * (g % 3), gaps[g]));
    // Full scaling leaves the output near 580 LSB rms, so its rounding alone limits the ratio
    job = random_job("full-band noise", 23000, 11'h7FF, 0);
    job.min_ser = 50.0;
    jobs.push_back(job);
    // Twelve bins below 1/12 of full scale can never add up beyond it
    job = random_job("sparse bins", 1900, 11'h000, 0);
    for (int k = 0; k < N; k++) begin
      if (k % 173 != 9) begin
        job.re[k] = 0;
        job.im[k] = 0;
      end
    end
    jobs.push_back(job);
    jobs.push_back(grid_job(6, 6, 0));
    jobs.push_back(grid_job(100, 6, 5));
  endtask

  task automatic build_sat();
    fft_job job;
    job = tone_job("sat bins 0 and 1", 0, 30000, 0, 11'h000, 50);
    job.re[1] = 30000;
    job.expect_sat = 1'b1;
    job.check_rails = 1'b1;
    jobs.push_back(job);
    job = tone_job("sat bins 0 and 1 negative", 0, -20000, -25000, 11'h000, 0);
    job.re[1] = -20000;
    job.im[1] = -25000;
    job.expect_sat = 1'b1;
    job.check_rails = 1'b1;
    jobs.push_back(job);
    jobs.push_back(grid_job(100, 6, 3000));
    job = random_job("sat full-scale noise", 32767, 11'h003, 3000);
    job.expect_sat = 1'b1;
    jobs.push_back(job);
    jobs.push_back(grid_job(50, 4, 3000));
    job = grid_job(100, 2, 0);
    job.name = "sat QPSK 100 RB unscaled";
    job.shift = 11'h000;
    job.expect_sat = 1'b1;
    jobs.push_back(job);
    jobs.push_back(grid_job(100, 2, 3000));
    // A 45 degree rotation lifts one part of (31000, 31000) past full scale in a twiddle
    // multiplier, while the last shift keeps the output in range.
    job = tone_job("sat twiddle only", 128, 31000, 31000, 11'h400, 3000);
    job.expect_sat = 1'b1;
    jobs.push_back(job);
    jobs.push_back(grid_job(75, 4, 3000));
    // The difference of stage 0 saturates and its sum is zero
    job = tone_job("sat difference only", 0, 20000, -20000, 11'h002, 3000);
    job.re[N/2] = -20000;
    job.im[N/2] = 20000;
    job.expect_sat = 1'b1;
    jobs.push_back(job);
    jobs.push_back(grid_job(15, 6, 3000));
  endtask

  // Saturating jobs back to back with grids on the interface schedule, which never saturate. Bins 0
  // and 1 reach the output rails on the first and the last write, stage 0 saturates in the second
  // half of the input, and full-scale noise saturates on most cycles of its job.
  task automatic build_sat_b2b();
    fft_job job;
    jobs.push_back(grid_job(100, 6, 0));
    job = tone_job("sat bins 0 and 1", 0, 30000, 0, 11'h000, 0);
    job.re[1] = 30000;
    job.expect_sat = 1'b1;
    job.check_rails = 1'b1;
    jobs.push_back(job);
    jobs.push_back(grid_job(100, 4, 0));
    job = tone_job("sat difference only", 0, 20000, -20000, 11'h002, 0);
    job.re[N/2] = -20000;
    job.im[N/2] = 20000;
    job.expect_sat = 1'b1;
    jobs.push_back(job);
    jobs.push_back(grid_job(75, 2, 0));
    job = tone_job("sat twiddle only", 128, 31000, 31000, 11'h400, 0);
    job.expect_sat = 1'b1;
    jobs.push_back(job);
    jobs.push_back(grid_job(6, 6, 0));
    job = random_job("sat full-scale noise", 32767, 11'h003, 0);
    job.expect_sat = 1'b1;
    jobs.push_back(job);
    jobs.push_back(grid_job(100, 2, 0));
    job = tone_job("sat bins 0 and 1 negative", 0, -20000, -25000, 11'h000, 0);
    job.re[1] = -20000;
    job.im[1] = -25000;
    job.expect_sat = 1'b1;
    job.check_rails = 1'b1;
    jobs.push_back(job);
    job = random_job("sat full-scale noise", 32767, 11'h000, 0);
    job.expect_sat = 1'b1;
    jobs.push_back(job);
    jobs.push_back(grid_job(50, 6, 0));
    job = random_job("sat full-scale noise", 32767, 11'h001, 0);
    job.expect_sat = 1'b1;
    jobs.push_back(job);
    jobs.push_back(grid_job(100, 6, 0));
  endtask

  task automatic build_rounding();
    for (int j = 0; j < 48; j++) begin
      fft_job job = tone_job($sformatf("exact bins 0 and 1024 #%0d", j), 0, 0, 0,
                             11'($urandom_range(2047)), (j % 4 == 0) ? 7 : 0);
      int range = (j < 24) ? 16383 : 40;  // small values make ties frequent
      job.re[0] = $signed($urandom_range(2 * range)) - range;
      job.im[0] = $signed($urandom_range(2 * range)) - range;
      job.re[N/2] = $signed($urandom_range(2 * range)) - range;
      job.im[N/2] = $signed($urandom_range(2 * range)) - range;
      job.exact_dc = 1'b1;
      jobs.push_back(job);
    end
  endtask

  task automatic build_reset();
    fft_job job;
    jobs.push_back(grid_job(100, 6, 0));
    job = grid_job(50, 4, 0);
    job.reset_at = 1000;
    jobs.push_back(job);
    jobs.push_back(grid_job(25, 2, 0));
    jobs.push_back(grid_job(100, 4, 0));
    job = grid_job(75, 6, 100);
    job.reset_at = 0;
    jobs.push_back(job);
    jobs.push_back(grid_job(6, 2, 0));
    job = grid_job(15, 4, 2100);
    job.reset_at = 2047;
    jobs.push_back(job);
    jobs.push_back(grid_job(100, 2, 0));
  endtask

  initial begin
    int stride;
    int reps;
    longint limit;
    errors = 0;
    cycle  = 0;
    for (int n = 0; n < N; n++) begin
      cos_tab[n] = $cos(2.0 * PI * n / N);
      sin_tab[n] = $sin(2.0 * PI * n / N);
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "grids";
    if (!$value$plusargs("stride=%d", stride)) stride = 64;
    if (!$value$plusargs("reps=%d", reps)) reps = 1;
    case (test_name)
      "impulses": build_impulses(stride);
      "grids": build_grids(reps);
      "tones": build_tones();
      "b2b": build_b2b();
      "sat": build_sat();
      "sat_b2b": build_sat_b2b();
      "reset": build_reset();
      "rounding": build_rounding();
      default: $fatal(1, "unknown test %0s", test_name);
    endcase

    rst_n = 1'b0;
    drive_idle();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    limit = 0;
    foreach (jobs[j]) limit += jobs[j].gap + N;
    limit += 2 * FFT_LAT_MAX + 100;
    fork
      drive_jobs();
    join_none
    fork
      begin
        wait (out_job == jobs.size());
        repeat (4) @(posedge clk);
      end
      begin
        repeat (limit) @(posedge clk);
        fail($sformatf("watchdog: %0d of %0d jobs written", out_job, jobs.size()));
      end
    join_any
    disable fork;
    check_sat();
    check_sat_jobs();
    if (busy) fail("busy after the last job");
    $display("%0s: %0d jobs, %0d cycles, lowest SER %.2f dB, sat cycles %0d", test_name,
             jobs.size(), cycle, ser_min_seen, sat_total);
    if (errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
