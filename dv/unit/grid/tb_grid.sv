`timescale 1ns / 1ps

module tb_grid;
  import tba_pkg::*;

  localparam int unsigned N_ROUND_DEFAULT = 3;
  localparam int unsigned WATCHDOG = 400000;
  localparam int RB_COUNTS[6] = '{6, 15, 25, 50, 75, 100};

  logic                i_clk = 1'b0;
  logic                i_rst_n = 1'b0;
  logic                wvalid = 1'b0;
  grid_beat_t          wbeat = '0;
  logic                wready;
  logic                job_valid = 1'b0;
  ifft_job_t           job = '0;
  logic                job_ready;
  logic                bin_valid;
  cplx16_t             bin;
  logic                bin_sop;
  ifft_job_t           bin_job;
  logic [N_STREAM-1:0] slot_free;
  logic                busy;

  always #1 i_clk = !i_clk;

  tba_grid dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wvalid         (wvalid),
      .i_wbeat          (wbeat),
      .o_wready         (wready),
      .i_job_start_valid(job_valid),
      .i_job_start      (job),
      .o_job_start_ready(job_ready),
      .i_rb_written     ('1),
      .o_bin_valid      (bin_valid),
      .o_bin            (bin),
      .o_bin_sop        (bin_sop),
      .o_bin_job        (bin_job),
      .o_slot_free      (slot_free),
      .o_busy           (busy)
  );

  // REFERENCE MODEL
  typedef int rb_vals_t[24];  // I and Q of REs 0..11, I first

  function automatic void compress_model(input rb_vals_t v, output rb_vals_t dec, output int e_out);
    int e_sel;
    e_sel = -1;
    for (int e = 0; e < 8 && e_sel < 0; e++) begin
      bit ok;
      ok = 1'b1;
      for (int k = 0; k < 24; k++) begin
        int m;
        m = (e == 0) ? v[k] : ((v[k] + (1 <<< (e - 1))) >>> e);
        if (m < -256 || m > 255) ok = 1'b0;
      end
      if (ok) e_sel = e;
    end
    if (e_sel < 0) e_sel = 7;
    for (int k = 0; k < 24; k++) begin
      int m;
      m = (e_sel == 0) ? v[k] : ((v[k] + (1 <<< (e_sel - 1))) >>> e_sel);
      if (m > 255) m = 255;
      if (m < -256) m = -256;
      dec[k] = m * (1 <<< e_sel);
    end
    e_out = e_sel;
  endfunction

  // expected decoded value per slot, RB and value index
  int    exp_grid[N_STREAM][MAX_RB][24];
  int    slot_round[N_STREAM];
  longint beat_cycle[N_STREAM] = '{default: -100};  // last beat taken per slot
  int    n_errors = 0;
  int    n_bins_checked = 0;
  int    n_jobs_done = 0;
  int    n_rounds;
  int    max_latency = 0;
  int    exp_hist[8];
  longint cycle = 0;

  always @(posedge i_clk) cycle <= cycle + 1;

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "tb_grid: watchdog expired");
  end

  task automatic fail(input string msg);
    n_errors++;
    $error("tb_grid: %s", msg);
  endtask

  // STIMULUS VALUES
  function automatic rb_vals_t random_rb(int kind);
    rb_vals_t v;
    int       scale;
    int       directed[9] = '{32703, 32704, 32767, -32768, -32767, 0, 1, -1, 32640};
    scale = 1 <<< ($urandom_range(0, 8) + 7);
    for (int k = 0; k < 24; k++) begin
      case (kind)
        0: v[k] = directed[$urandom_range(0, 8)];
        1: v[k] = $urandom_range(0, 65535) - 32768;
        2: v[k] = 0;
        default: begin
          int x;
          x = $urandom_range(0, 2 * scale) - scale;
          if (x > 32767) x = 32767;
          if (x < -32768) x = -32768;
          v[k] = x;
        end
      endcase
    end
    if (kind == 4) begin
      // one directed value among small ones forces the exponent
      v[$urandom_range(0, 23)] = directed[$urandom_range(0, 8)];
    end
    return v;
  endfunction

  // WRITER: one slot at a time, every RB 0..99, beats at random gaps
  task automatic write_slot(input int slot);
    for (int rb = 0; rb < MAX_RB; rb++) begin
      rb_vals_t v;
      rb_vals_t dec;
      int       e;
      int       kind;
      kind = $urandom_range(0, 9);
      if (kind > 4) kind = 3;
      if (rb == 0 && slot == 0) kind = 0;
      v = random_rb(kind);
      compress_model(v, dec, e);
      exp_hist[e]++;
      for (int k = 0; k < 24; k++) exp_grid[slot][rb][k] = dec[k];
      write_rb(slot, rb, v, 1'b1);
    end
    @(negedge i_clk);
    wvalid = 1'b0;
  endtask

  // One RB as three beats; the caller is at a falling edge or before the first one
  task automatic write_rb(input int slot, input int rb, input rb_vals_t v, input bit gaps);
    for (int b = 0; b < 3; b++) begin
      grid_beat_t bt;
      bt.slot = STREAM_W'(slot);
      bt.rb   = RB_W'(rb);
      bt.beat = 2'(b);
      for (int r = 0; r < 4; r++) begin
        bt.data[32*r+:16]    = 16'(v[2*(4*b+r)]);
        bt.data[32*r+16+:16] = 16'(v[2*(4*b+r)+1]);
      end
      // drive and sample at the falling edge, so the handshake is the rising edge in between
      @(negedge i_clk);
      if (gaps && $urandom_range(0, 7) == 0) begin
        wvalid = 1'b0;
        repeat ($urandom_range(1, 3)) @(negedge i_clk);
      end
      wvalid = 1'b1;
      wbeat  = bt;
      while (!wready) @(negedge i_clk);
      beat_cycle[slot] = cycle;
    end
  endtask

  function automatic void model_rb(input int slot, input int rb, input rb_vals_t v);
    rb_vals_t dec;
    int       e;
    compress_model(v, dec, e);
    exp_hist[e]++;
    for (int k = 0; k < 24; k++) exp_grid[slot][rb][k] = dec[k];
  endfunction

  // JOB BOOKKEEPING
  // The slot is not rewritten before its slot_free pulse, so exp_grid holds the job's grid.
  typedef struct {
    ifft_job_t job;
    longint    accept_cycle;
    longint    last_beat_cycle;
    bit        idle_at_accept;
  } job_rec_t;

  job_rec_t job_q[$];
  bit       slot_written[N_STREAM];
  bit       slot_reading[N_STREAM];
  int       writes_left;
  int       n_wait_beat = 0;
  longint   last_bin_cycle = -10;

  // Expected bin value from the mapping rule
  function automatic cplx16_t expected_bin(ifft_job_t job, int b);
    int      n;
    int      sc;
    cplx16_t out;
    n  = int'(job.n_rb);
    sc = -1;
    if (b >= 1 && b <= 6 * n) sc = 6 * n + b - 1;
    else if (b >= 2048 - 6 * n) sc = b - (2048 - 6 * n);
    out = '0;
    if (sc >= 0) begin
      int rb;
      int re;
      rb = sc / 12;
      re = sc % 12;
      if (rb >= int'(job.first_rb) && rb < int'(job.first_rb) + int'(job.rb_cnt)) begin
        out.i = 16'(exp_grid[job.id.stream][rb][2*re]);
        out.q = 16'(exp_grid[job.id.stream][rb][2*re+1]);
      end
    end
    return out;
  endfunction

  // MONITOR
  job_rec_t cur;
  int       bin_idx = -1;
  bit       have_cur = 1'b0;

  always @(posedge i_clk) begin
    if (i_rst_n && bin_valid) begin
      if (bin_sop) begin
        if (have_cur && bin_idx != 2047) fail($sformatf("job ended at bin %0d", bin_idx));
        if (job_q.size() == 0) begin
          fail("sop with no job queued");
        end else begin
          cur = job_q.pop_front();
          have_cur = 1'b1;
          if (bin_job != cur.job) fail("bin job record differs");
          // bin 0 comes at the latest of: six cycles after the accept, the cycle after the
          // previous bin 2047, and twelve cycles after the slot's last beat
          begin
            longint due;
            due = cur.accept_cycle + 6;
            if (last_bin_cycle + 1 > due) due = last_bin_cycle + 1;
            if (cur.last_beat_cycle + 12 > due) due = cur.last_beat_cycle + 12;
            if (cycle != due) begin
              fail($sformatf("bin 0 of stream %0d in cycle %0d, expected %0d (accept %0d, previous bin 2047 %0d, last beat %0d)",
                             cur.job.id.stream, cycle, due, cur.accept_cycle, last_bin_cycle,
                             cur.last_beat_cycle));
            end
            if (cycle - cur.accept_cycle > GRID_RD_LAT_MAX && cycle != last_bin_cycle + 1)
              fail($sformatf("start latency %0d", cycle - cur.accept_cycle));
            if (cur.last_beat_cycle + 12 >= cur.accept_cycle + 6 &&
                cur.last_beat_cycle + 12 >= last_bin_cycle + 1)
              n_wait_beat++;
          end
          max_latency = (cycle - cur.accept_cycle > max_latency && cur.idle_at_accept) ?
              int'(cycle - cur.accept_cycle) : max_latency;
        end
        bin_idx = 0;
      end else begin
        bin_idx++;
        if (!have_cur || bin_idx > 2047) fail("bin outside a job");
      end
      if (have_cur && bin_idx <= 2047) begin
        cplx16_t e;
        e = expected_bin(cur.job, bin_idx);
        n_bins_checked++;
        if (bin !== e) begin
          fail($sformatf("stream %0d n %0d first %0d cnt %0d bin %0d got %0d/%0d expected %0d/%0d", cur.job.id.stream, cur.job.n_rb, cur.job.first_rb, cur.job.rb_cnt,
                         bin_idx, bin.i, bin.q, e.i, e.q));
        end
        if (bin_idx == 2047) begin
          last_bin_cycle = cycle;
          n_jobs_done++;
        end
      end
    end else if (i_rst_n && have_cur && bin_idx >= 0 && bin_idx < 2047) begin
      fail($sformatf("gap inside job at bin %0d", bin_idx));
      bin_idx = 2047;
    end
  end

  // slot free pulses
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int s = 0; s < N_STREAM; s++) begin
        if (slot_free[s]) begin
          if (!slot_reading[s]) fail($sformatf("slot_free %0d without a job", s));
          slot_reading[s] = 1'b0;
          slot_written[s] = 1'b0;
        end
      end
    end
  end

  task automatic start_job(input int slot, input int round);
    job_rec_t rec;
    int       n;
    n = RB_COUNTS[(round * N_STREAM + slot) % 6];
    rec.job = '0;
    rec.job.id.stream = STREAM_W'(slot);
    rec.job.id.seq = SEQ_W'(round);
    rec.job.n_rb = RB_W'(n);
    rec.job.rb_cnt = RB_W'($urandom_range(1, n));
    rec.job.first_rb = RB_W'($urandom_range(0, n - int'(rec.job.rb_cnt)));
    if ($urandom_range(0, 3) == 0) begin
      rec.job.first_rb = '0;
      rec.job.rb_cnt = RB_W'(n);
    end
    rec.job.fft_shift = 11'($urandom());
    rec.job.pages = page_list_t'({$urandom(), $urandom()});
    @(negedge i_clk);
    job_valid = 1'b1;
    job = rec.job;
    while (!job_ready) @(negedge i_clk);
    rec.accept_cycle = cycle;  // the monitor sees the handshake edge as this cycle
    rec.last_beat_cycle = beat_cycle[slot];
    rec.idle_at_accept = (job_q.size() == 0) && !(have_cur && bin_idx < 2047);
    @(negedge i_clk);
    job_valid = 1'b0;
    slot_reading[slot] = 1'b1;
    job_q.push_back(rec);
  endtask

  // Offer a prepared job at the next falling edge, dropping wvalid there
  task automatic offer_job(input ifft_job_t jb);
    job_rec_t rec;
    rec.job = jb;
    @(negedge i_clk);
    wvalid = 1'b0;
    job_valid = 1'b1;
    job = jb;
    while (!job_ready) @(negedge i_clk);
    rec.accept_cycle = cycle;  // the monitor sees the handshake edge as this cycle
    rec.last_beat_cycle = beat_cycle[int'(jb.id.stream)];
    rec.idle_at_accept = (job_q.size() == 0) && !(have_cur && bin_idx < 2047);
    @(negedge i_clk);
    job_valid = 1'b0;
    slot_reading[int'(jb.id.stream)] = 1'b1;
    job_q.push_back(rec);
  endtask

  // RANGE ENDING AT THE RB OF THE FIRST UPPER BIN, WRITTEN LAST
  // RB N/2 (the RB across DC for odd N) is the first RB a job reads. Its beats go in last and
  // the job follows at once, with the reader idle or about to finish the previous job.
  task automatic run_dc_last(input int n_jobs);
    localparam int DC_COUNTS[6] = '{75, 15, 25, 50, 99, 6};
    for (int j = 0; j < n_jobs; j++) begin
      int        slot;
      int        n;
      int        last_rb;
      ifft_job_t jb;
      rb_vals_t  v;
      slot = j % N_STREAM;
      n = DC_COUNTS[(j / 2) % 6];
      last_rb = n / 2;
      jb = '0;
      jb.id.stream = STREAM_W'(slot);
      jb.id.seq = SEQ_W'(j);
      jb.n_rb = RB_W'(n);
      jb.first_rb = RB_W'((j % 3 == 0) ? last_rb : $urandom_range(0, last_rb));
      jb.rb_cnt = RB_W'(last_rb - int'(jb.first_rb) + 1);
      jb.fft_shift = 11'($urandom());
      while (slot_reading[slot]) @(posedge i_clk);
      for (int rb = int'(jb.first_rb); rb < last_rb; rb++) begin
        v = random_rb(3);
        model_rb(slot, rb, v);
        write_rb(slot, rb, v, 1'b0);
      end
      // even jobs start on an idle reader, odd ones while the previous job ends
      if (j % 2 == 0) begin
        while (job_q.size() != 0 || (have_cur && bin_idx < 2047)) @(posedge i_clk);
        repeat ($urandom_range(0, 3)) @(posedge i_clk);
      end else begin
        int k;
        k = $urandom_range(0, 14);
        while (!(have_cur && bin_idx >= 2047 - 12 - k && bin_idx < 2047) &&
               !(job_q.size() == 0 && !(have_cur && bin_idx < 2047)))
          @(posedge i_clk);
      end
      v = random_rb(3);
      v[2*6] = 1296;  // RE 6: the first bin, subcarrier 6N for odd N
      v[2*6+1] = -1296;
      model_rb(slot, last_rb, v);
      write_rb(slot, last_rb, v, 1'b0);
      offer_job(jb);
    end
  endtask

  // TEST SEQUENCE
  initial begin
    string testname;
    if (!$value$plusargs("rounds=%d", n_rounds)) n_rounds = N_ROUND_DEFAULT;
    if (!$value$plusargs("test=%s", testname)) testname = "random";
    repeat (5) begin
      @(negedge i_clk);
      if (wready || job_ready) fail("ready under reset");
    end
    i_rst_n = 1'b1;

    if (testname == "dc_last") begin
      run_dc_last(8 * n_rounds);
    end else fork
      // writer: round r of slot s once the slot is free
      begin
        for (int r = 0; r < n_rounds; r++) begin
          for (int s = 0; s < N_STREAM; s++) begin
            while (slot_written[s] || slot_reading[s]) @(posedge i_clk);
            write_slot(s);
            slot_written[s] = 1'b1;
          end
        end
      end
      // reader: queue each slot's job as soon as its grid is in
      begin
        for (int r = 0; r < n_rounds; r++) begin
          for (int s = 0; s < N_STREAM; s++) begin
            while (!slot_written[s] || slot_reading[s]) @(posedge i_clk);
            // the compressor pipeline drains in a few cycles
            repeat (8) @(posedge i_clk);
            start_job(s, r);
          end
        end
      end
    join

    while (busy || job_q.size() != 0) @(posedge i_clk);
    repeat (10) @(posedge i_clk);

    // relock with a job queued behind the running one: both complete
    if (testname == "flush") begin
      int     jobs_before;
      int     late;
      longint take_cycle;
      longint idle_cycle;
      if (!$value$plusargs("late=%d", late)) late = 0;
      jobs_before = n_jobs_done;
      for (int s = 0; s < 2; s++) begin
        while (slot_written[s] || slot_reading[s]) @(posedge i_clk);
        write_slot(s);
        slot_written[s] = 1'b1;
      end
      repeat (8) @(posedge i_clk);
      start_job(0, 0);

      // the second job is taken early, or within the last 16 bins of the first
      if (late != 0) begin
        while (!(have_cur && bin_idx >= 2047 - 16)) @(posedge i_clk);
      end
      start_job(1, 0);
      take_cycle = cycle;
      if (!(job_q.size() == 2 || (have_cur && bin_idx < 2047)))
        fail("second job not queued behind the first");

      while (busy) @(posedge i_clk);
      idle_cycle = cycle;
      repeat (100) @(posedge i_clk);
      if (n_jobs_done != jobs_before + 2)
        fail($sformatf("%0d of the 2 taken jobs gave all their bins", n_jobs_done - jobs_before));
      if (slot_reading[0] || slot_reading[1]) fail("slot pulse missing after the queued job");
      if (idle_cycle - take_cycle > 2 * NFFT + GRID_RD_LAT_MAX)
        fail($sformatf("busy for %0d cycles after the second start", idle_cycle - take_cycle));
    end

    // ready falls in the first reset cycle, before any reset edge
    @(negedge i_clk);
    if (!wready) fail("ready low before the late reset");
    i_rst_n = 1'b0;
    #0.1;
    if (wready) fail("ready high in the first reset cycle");
    @(negedge i_clk);
    i_rst_n = 1'b1;

    $display("tb_grid: %0d jobs, %0d bins checked, start latency %0d, %0d starts held by the slot's last beat, exponent histogram %p",
             n_jobs_done, n_bins_checked, max_latency, n_wait_beat, exp_hist);
    if (testname == "dc_last") begin
      if (n_wait_beat < n_rounds) fail("too few starts right behind the slot's last beat");
    end else if (exp_hist[0] == 0 || exp_hist[7] == 0) begin
      fail("exponent range not covered");
    end
    if (n_errors == 0 && n_jobs_done >= n_rounds * N_STREAM) $display("RESULT: PASS");
    else $fatal(1, "tb_grid: %0d errors", n_errors);
    $finish;
  end

endmodule
