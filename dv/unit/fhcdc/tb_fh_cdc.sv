`timescale 1ns / 1ps

module tb_fh_cdc;
  import tba_pkg::*;
  import tba_fh_pkg::*;

  localparam int unsigned DEPTH = FH_FIFO_DEPTH;
  localparam realtime CORE_PERIOD = 1000.0 / 491.52;
  localparam int MAX_FRAMES = 16384;
  localparam int MAX_RESETS = 64;
  localparam logic [23:0] GARBAGE = 24'hFFFFFF;  // serial of beats driven inside a stream reset

  // SETTINGS (plusargs)
  int unsigned fh_khz;        // stream clock, 0 draws one between 156.25 and 402.84 MHz
  int unsigned phase_ps;      // stream clock phase, 0 draws one
  int unsigned n_frames;
  int unsigned max_beats;
  int unsigned idle_pct;      // idle cycles inside a frame
  int unsigned gap_min;       // idle cycles between frames
  int unsigned gap_max;
  int unsigned stall_pct;     // core cycles with ready low
  int unsigned stall_burst;   // longest run of ready low
  int unsigned reset_kind;    // 0 none, 1 stream, 2 core, 3 both together, 4 mixed
  int unsigned n_resets;
  int unsigned reset_min;     // every reset lasts exactly 8 cycles of the slower clock
  int unsigned expect_ovf;    // the run must overflow
  int unsigned no_loss;       // every frame must arrive whole

  realtime fh_period;
  realtime slow_period;
  realtime sync_fall;         // latest a side has seen the other reset begin
  realtime sync_rise;         // latest both sides have seen every reset end
  realtime ptr_delay;         // latest the stream side has seen a read

  // CLOCKS AND DUT
  logic            i_clk = 1'b0;
  logic            i_rst_n = 1'b0;
  logic            i_fh_clk = 1'b0;
  logic            i_fh_rst_n = 1'b0;
  logic            i_tvalid = 1'b0;
  logic [FH_DATA_W-1:0] i_tdata = '0;
  logic [FH_KEEP_W-1:0] i_tkeep = '0;
  logic            i_tlast = 1'b0;
  logic            i_tuser = 1'b0;
  logic            o_valid;
  fh_beat_t        o_beat;
  logic            i_ready = 1'b0;
  logic            o_running;

  tba_fh_cdc #(
      .DEPTH(DEPTH)
  ) dut (
      .i_fh_clk  (i_fh_clk),
      .i_fh_rst_n(i_fh_rst_n),
      .i_tvalid  (i_tvalid),
      .i_tdata   (i_tdata),
      .i_tkeep   (i_tkeep),
      .i_tlast   (i_tlast),
      .i_tuser   (i_tuser),
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_valid   (o_valid),
      .o_beat    (o_beat),
      .i_ready   (i_ready),
      .o_running (o_running)
  );

  initial begin
    if (!$value$plusargs("FH_KHZ=%d", fh_khz)) fh_khz = 0;
    if (!$value$plusargs("PHASE=%d", phase_ps)) phase_ps = 0;
    if (!$value$plusargs("FRAMES=%d", n_frames)) n_frames = 1500;
    if (!$value$plusargs("MAX_BEATS=%d", max_beats)) max_beats = 40;
    if (!$value$plusargs("IDLE=%d", idle_pct)) idle_pct = 15;
    if (!$value$plusargs("GAP_MIN=%d", gap_min)) gap_min = 3;
    if (!$value$plusargs("GAP_MAX=%d", gap_max)) gap_max = 12;
    if (!$value$plusargs("STALL=%d", stall_pct)) stall_pct = 20;
    if (!$value$plusargs("STALL_BURST=%d", stall_burst)) stall_burst = 6;
    if (!$value$plusargs("RESET=%d", reset_kind)) reset_kind = 0;
    if (!$value$plusargs("N_RESET=%d", n_resets)) n_resets = 10;
    if (!$value$plusargs("RST_MIN=%d", reset_min)) reset_min = 0;
    if (!$value$plusargs("OVF=%d", expect_ovf)) expect_ovf = 0;
    if (!$value$plusargs("NO_LOSS=%d", no_loss)) no_loss = 0;
    if (fh_khz == 0) fh_khz = $urandom_range(156250, 402840);
    if (n_frames > MAX_FRAMES) n_frames = MAX_FRAMES;
    if (max_beats < 1) max_beats = 1;
    fh_period = 1.0e6 / real'(fh_khz);
    if (phase_ps == 0) phase_ps = $urandom_range(1, int'(fh_period * 1000.0));
    slow_period = (fh_period > CORE_PERIOD) ? fh_period : CORE_PERIOD;
    sync_fall = 4 * CORE_PERIOD + 3 * fh_period;
    sync_rise = 8 * CORE_PERIOD + 8 * fh_period;
    ptr_delay = 3 * CORE_PERIOD + 4 * fh_period;
    $display("tb_fh_cdc: stream clock %0d kHz, phase %0d ps, frames %0d, beats up to %0d, idle %0d %%, gap %0d to %0d, stall %0d %% (runs up to %0d), resets %0d x %0d%s",
             fh_khz, phase_ps, n_frames, max_beats, idle_pct, gap_min, gap_max, stall_pct, stall_burst,
             reset_kind, n_resets, reset_min != 0 ? " (minimum length)" : "");
  end

  initial begin
    #(CORE_PERIOD / 2);
    forever #(CORE_PERIOD / 2) i_clk = ~i_clk;
  end

  initial begin
    #0;
    #(real'(phase_ps) / 1000.0);
    forever #(fh_period / 2) i_fh_clk = ~i_fh_clk;
  end

  // BOOKKEEPING
  int n_errors = 0;

  function automatic void fail(string msg);
    n_errors++;
    $error("[%0t] %s", $realtime, msg);
  endfunction

  // Frames as sent. Beat times are the stream clock edges that sample them.
  fh_beat_t b_beat[$];
  realtime  b_time[$];
  int       f_first[MAX_FRAMES];
  int       f_len[MAX_FRAMES];
  int       n_sent = 0;             // frames begun on the port

  // Resets, times of the edges that drive them
  typedef struct {
    bit      core;
    realtime t_on;
    realtime t_off;                 // 0 while asserted
  } reset_ev_t;
  reset_ev_t resets[$];

  // STREAM DRIVER AND STREAM RESET
  bit          tx_in_frame = 0;
  int          tx_serial = 0;
  int          tx_beat = 0;
  int          tx_len = 0;
  int          tx_gap = 0;
  bit          tx_done = 0;         // every frame is out
  bit          fh_rst_req = 0;
  int          fh_rst_cycles = 0;
  int          fh_rst_left = 0;
  int          fh_rst_index = -1;
  bit          core_rst_prev = 0;
  bit          start_now = 0;       // begin a frame in the next cycle

  function automatic fh_beat_t make_beat(int serial, int beat, int len);
    fh_beat_t b;
    b = '0;
    b.sof = (beat == 0);
    b.last = (beat == len - 1);
    b.data = {serial[23:0], beat[7:0], $urandom()};
    b.keep = '1;
    if (b.last) begin
      int n;
      n = $urandom_range(1, FH_KEEP_W);
      b.keep = FH_KEEP_W'((1 << n) - 1);
      b.user = ($urandom_range(0, 3) == 0);
    end
    return b;
  endfunction

  function automatic int draw_len();
    int r;
    r = $urandom_range(0, 9);
    if (r == 0) return 1;
    if (r == 1) return int'(max_beats);
    return $urandom_range(1, max_beats);
  endfunction

  task automatic put_beat(fh_beat_t b, bit valid);
    i_tvalid <= valid;
    i_tdata  <= b.data;
    i_tkeep  <= b.keep;
    i_tlast  <= b.last;
    i_tuser  <= b.user;
  endtask

  always @(posedge i_fh_clk) begin
    fh_beat_t b;
    bit send;
    b = '0;
    send = 0;

    // stream reset, with the MAC reset beside it
    if (fh_rst_left > 0) begin
      fh_rst_left--;
      if (fh_rst_left == 0) begin
        i_fh_rst_n <= 1'b1;
        resets[fh_rst_index].t_off = $realtime;
        // two resets in three end with a frame in the first cycle out of reset
        start_now = ($urandom_range(0, 2) != 0) && !tx_done;
      end
    end else if (fh_rst_req) begin
      fh_rst_req = 0;
      i_fh_rst_n <= 1'b0;
      fh_rst_left = fh_rst_cycles;
      resets.push_back('{core: 0, t_on: $realtime, t_off: 0});
      fh_rst_index = resets.size() - 1;
      tx_in_frame = 0;
      tx_gap = 0;
    end

    // the first cycle after a core reset ends also carries a frame start
    if (i_rst_n && !core_rst_prev && !tx_in_frame && fh_rst_left == 0 && !tx_done) start_now = 1;
    core_rst_prev = i_rst_n;

    if (fh_rst_left > 0) begin
      // garbage on the port while the stream side is held
      b.data = {GARBAGE, 8'h00, $urandom()};
      b.keep = '1;
      b.last = ($urandom_range(0, 3) == 0);
      put_beat(b, $urandom_range(0, 1) == 1);
    end else if (tx_done) begin
      put_beat(b, 1'b0);
    end else begin
      if (!tx_in_frame) begin
        if (start_now || tx_gap == 0) begin
          if (n_sent < int'(n_frames)) begin
            tx_in_frame = 1;
            tx_serial = n_sent;
            tx_beat = 0;
            tx_len = draw_len();
            f_first[tx_serial] = b_beat.size();
            f_len[tx_serial] = 0;
            n_sent++;
          end else begin
            tx_done = 1;
          end
        end else begin
          tx_gap--;
        end
      end
      if (tx_in_frame && (tx_beat == 0 || start_now || $urandom_range(0, 99) >= idle_pct)) begin
        b = make_beat(tx_serial, tx_beat, tx_len);
        send = 1;
        b_beat.push_back(b);
        b_time.push_back($realtime + fh_period);
        f_len[tx_serial]++;
        tx_beat++;
        if (b.last) begin
          tx_in_frame = 0;
          tx_gap = $urandom_range(gap_min, gap_max);
          if ($urandom_range(0, 19) == 0) tx_gap += $urandom_range(20, 200);
        end
      end
      put_beat(b, send);
      start_now = 0;
    end
  end

  // CORE SIDE: ready, core reset and the receive checker
  int          core_rst_req = 0;
  int          core_rst_cycles = 0;
  int          core_rst_left = 0;
  int          core_rst_index = -1;
  int          stall_left = 0;
  bit          rx_in_frame = 0;
  int          rx_serial = -1;      // frame in progress, or the last one begun
  int          rx_beat = 0;
  realtime     rx_sof_time = 0;    // stream edge that wrote the frame's first beat
  int          next_serial = 0;     // lowest frame not yet accounted for
  realtime     ovf_marks[$];        // overflow marks since the last frame start
  realtime     rd_time[$];          // reads since the last reset
  int          n_recv_since = 0;    // entries since the last reset
  bit          rst_prev = 1;        // i_rst_n at the previous edge, none before the first
  bit          running_prev = 0;
  int          armed_reset = 1;     // last stream reset the core side has seen
  bit          armed = 0;
  int          armed_grace = 0;

  // statistics
  int n_whole = 0;
  int n_cut_ovf = 0;
  int n_cut_rst = 0;
  int n_lost = 0;
  int n_marks = 0;
  int n_whole_after_ovf = 0;
  bit ovf_seen_before = 0;
  int n_entries = 0;

  function automatic bit reset_recent(realtime t, realtime window);
    foreach (resets[i]) begin
      if (resets[i].t_off == 0 && resets[i].t_on <= t) return 1;
      if (resets[i].t_off != 0 && resets[i].t_off + window > t && resets[i].t_on <= t) return 1;
    end
    return 0;
  endfunction

  // A frame missing from the core side needs a reset or an overflow mark to explain it
  function automatic void account_lost(int upto, realtime t_now);
    for (int k = next_serial; k < upto; k++) begin
      realtime fb;
      bit ok;
      fb = b_time[f_first[k]];
      ok = 0;
      // a loss at the specified rate with the core side at full rate needs a reset
      foreach (resets[i]) begin
        realtime limit;
        if (resets[i].t_on >= t_now) continue;
        if (resets[i].t_off == 0) limit = t_now;
        else limit = resets[i].t_off + sync_rise;
        if (fb < limit) ok = 1;
      end
      if (no_loss == 0) foreach (ovf_marks[i]) if (ovf_marks[i] > fb) ok = 1;
      if (!ok) fail($sformatf("frame %0d (first beat at %0t) lost with no reset or overflow to explain it", k, fb));
      n_lost++;
    end
    if (upto > next_serial) next_serial = upto;
  endfunction

  // The overflow beat of a mark must have found the FIFO full
  function automatic void check_full(realtime t_b);
    int n_rd;
    if (reset_recent(t_b, 3000.0)) return;
    n_rd = 0;
    foreach (rd_time[i]) if (rd_time[i] <= t_b - ptr_delay) n_rd++;
    if (n_recv_since - n_rd < int'(DEPTH))
      fail($sformatf("overflow at %0t with at most %0d entries in the FIFO", t_b, n_recv_since - n_rd));
  endfunction

  task automatic take_entry(fh_beat_t e);
    realtime now;
    now = $realtime;
    n_entries++;
    if (e.cut) begin
      if (e.sof || e.last || e.keep != '0 || e.data != '0)
        fail($sformatf("cut mark with fields set: sof %0b last %0b keep %02h data %016h", e.sof, e.last, e.keep, e.data));
      if (e.user) begin
        if (no_loss != 0) fail("overflow mark in a run at the specified rate with the core side at full rate");
        if (rx_in_frame) begin
          if (rx_beat >= f_len[rx_serial]) fail($sformatf("overflow mark after every beat sent of frame %0d", rx_serial));
          else check_full(b_time[f_first[rx_serial] + rx_beat]);
          n_cut_ovf++;
        end else if (next_serial < n_sent) begin
          check_full(b_time[f_first[next_serial]]);
        end else begin
          fail("overflow mark with no frame sent to explain it");
        end
        rx_in_frame = 0;
        ovf_marks.push_back(now);
        ovf_seen_before = 1;
        n_marks++;
      end else begin
        bit seen;
        seen = 0;
        foreach (resets[i]) begin
          if (!resets[i].core && resets[i].t_on < now && resets[i].t_on >= rx_sof_time - fh_period) seen = 1;
        end
        if (!rx_in_frame) fail("reset cut mark with no frame in progress");
        else if (!seen) fail($sformatf("reset cut mark in frame %0d with no stream reset since its start", rx_serial));
        rx_in_frame = 0;
        n_cut_rst++;
      end
    end else begin
      int serial;
      int beat;
      serial = int'(e.data[63:40]);
      beat = int'(e.data[39:32]);
      if (e.data[63:40] == GARBAGE) begin
        fail("beat driven inside a stream reset reached the core side");
      end else if (e.sof) begin
        if (rx_in_frame) fail($sformatf("frame %0d starts inside frame %0d: frames joined", serial, rx_serial));
        if (serial < next_serial || serial >= n_sent) begin
          fail($sformatf("start of frame %0d out of order (next %0d, sent %0d)", serial, next_serial, n_sent));
        end else begin
          account_lost(serial, now);
          ovf_marks.delete();
          if (e != b_beat[f_first[serial]])
            fail($sformatf("first beat of frame %0d differs: %p, sent %p", serial, e, b_beat[f_first[serial]]));
          rx_in_frame = !e.last;
          rx_serial = serial;
          rx_beat = 1;
          rx_sof_time = b_time[f_first[serial]];
          next_serial = serial + 1;
          if (e.last) begin
            n_whole++;
            if (ovf_seen_before) n_whole_after_ovf++;
          end
        end
      end else begin
        if (!rx_in_frame) begin
          fail($sformatf("beat %0d of frame %0d outside a frame", beat, serial));
        end else if (rx_beat >= f_len[rx_serial]) begin
          fail($sformatf("beat %0d of frame %0d beyond the beats sent", rx_beat, rx_serial));
        end else begin
          if (e != b_beat[f_first[rx_serial] + rx_beat])
            fail($sformatf("beat %0d of frame %0d differs: %p, sent %p", rx_beat, rx_serial, e,
                           b_beat[f_first[rx_serial] + rx_beat]));
          rx_beat++;
          if (e.last) begin
            rx_in_frame = 0;
            n_whole++;
            if (ovf_seen_before) n_whole_after_ovf++;
          end
        end
      end
    end
  endtask

  always @(posedge i_clk) begin
    realtime now;
    now = $realtime;

    // core reset bookkeeping: the frame in progress goes with the core state
    if (!i_rst_n) begin
      rx_in_frame = 0;
      rd_time.delete();
      n_recv_since = 0;
    end

    // Once the core side must have seen a stream reset, the entry on offer
    // may still go, and the next one must be the reset cut mark if a frame
    // is then in progress.
    for (int i = armed_reset + 1; i < resets.size(); i++) begin
      if (!resets[i].core && resets[i].t_on > 0 && resets[i].t_on + sync_fall < now) begin
        armed_reset = i;
        armed = 1;
        armed_grace = o_valid ? 1 : 0;
      end
    end

    // entry taken in this cycle
    if (i_rst_n && o_valid && i_ready) begin
      if (armed && armed_grace > 0) begin
        armed_grace--;
      end else if (armed) begin
        if (rx_in_frame && !(o_beat.cut && !o_beat.user))
          fail($sformatf("entry after a stream reset in frame %0d without the reset cut mark", rx_serial));
        armed = 0;
      end
      take_entry(o_beat);
      rd_time.push_back(now);
      n_recv_since++;
    end
    if (armed && armed_grace == 0 && !rx_in_frame) armed = 0;
    foreach (resets[i]) begin
      if (!resets[i].core && resets[i].t_off == 0 && resets[i].t_on + 2 * fh_period < now) begin
        rd_time.delete();
        n_recv_since = 0;
      end
    end

    // o_running: low in reset and until both ends are seen, high otherwise
    begin
      bit must_low;
      bit must_high;
      must_low = !rst_prev;
      must_high = 1;
      foreach (resets[i]) begin
        realtime fall;
        fall = resets[i].core ? CORE_PERIOD : sync_fall;
        if (resets[i].t_off == 0) begin
          if (resets[i].t_on + fall < now) must_low = 1;
          must_high = 0;
        end else begin
          if (resets[i].t_on + fall < now && now <= resets[i].t_off + CORE_PERIOD) must_low = 1;
          if (now < resets[i].t_off + sync_rise) must_high = 0;
        end
      end
      if (now < 100.0) must_high = 0;
      if (must_low && o_running === 1'b1) fail("o_running high while a reset is asserted or its end not yet seen");
      if (must_high && !must_low && o_running !== 1'b1) fail("o_running low with both sides out of reset");
      running_prev = o_running;
    end
    rst_prev = i_rst_n;

    // core reset
    if (core_rst_left > 0) begin
      core_rst_left--;
      if (core_rst_left == 0) begin
        i_rst_n <= 1'b1;
        resets[core_rst_index].t_off = now;
      end
    end else if (core_rst_req != 0) begin
      core_rst_req = 0;
      i_rst_n <= 1'b0;
      core_rst_left = core_rst_cycles;
      resets.push_back('{core: 1, t_on: now, t_off: 0});
      core_rst_index = resets.size() - 1;
    end

    // ready with runs of back-pressure
    if (stall_left > 0) begin
      stall_left--;
      i_ready <= 1'b0;
    end else if (stall_pct != 0 && $urandom_range(0, 99) < stall_pct) begin
      stall_left = $urandom_range(0, stall_burst > 0 ? stall_burst - 1 : 0);
      i_ready <= 1'b0;
    end else begin
      i_ready <= 1'b1;
    end
  end

  // RESET SCHEDULE
  function automatic int reset_cycles(realtime period);
    int n;
    n = int'(8.0 * slow_period / period + 0.999);
    if (reset_min == 0) n += $urandom_range(0, 3 * n);
    return n;
  endfunction

  task automatic wait_mid_frame(bit core_side);
    int guard;
    guard = 0;
    do begin
      @(posedge i_fh_clk);
      guard++;
    end while (guard < 5000 && !(core_side ? rx_in_frame : (tx_in_frame && tx_beat >= 2)));
  endtask

  task automatic reset_pulse(int kind);
    if (kind == 1 || kind == 3) fh_rst_cycles = reset_cycles(fh_period);
    if (kind == 2 || kind == 3) core_rst_cycles = reset_cycles(CORE_PERIOD);
    wait_mid_frame(kind == 2);
    if (kind == 1 || kind == 3) fh_rst_req = 1;
    if (kind == 2 || kind == 3) core_rst_req = 1;
    do @(posedge i_clk); while (fh_rst_req || fh_rst_left > 0 || core_rst_req != 0 || core_rst_left > 0);
  endtask

  // Both resets are asserted from time 0, the stream side released last
  initial begin
    resets.push_back('{core: 1, t_on: 0, t_off: 0});
    resets.push_back('{core: 0, t_on: 0, t_off: 0});
    core_rst_index = 0;
    fh_rst_index = 1;
    core_rst_left = 20;
    fh_rst_left = 30;
  end

  initial begin
    int kind;
    #1;
    wait (fh_rst_left == 0 && core_rst_left == 0);
    if (reset_kind != 0) begin
      for (int r = 0; r < int'(n_resets); r++) begin
        #(real'($urandom_range(2000, 6000)));
        if (tx_done) break;
        kind = (reset_kind == 4) ? $urandom_range(1, 3) : int'(reset_kind);
        reset_pulse(kind);
      end
    end
  end

  // MAIN
  initial begin
    int quiet;
    #1;
    wait (tx_done);
    stall_pct = 0;
    quiet = 0;
    while (quiet < 400) begin
      @(posedge i_clk);
      if (o_valid) quiet = 0;
      else quiet++;
    end
    account_lost(n_sent, $realtime);
    if (rx_in_frame) fail($sformatf("frame %0d never ended on the core side", rx_serial));
    if (n_whole == 0) fail("no frame arrived");
    if (expect_ovf != 0 && n_marks == 0) fail("the run never overflowed");
    if (expect_ovf != 0 && n_whole_after_ovf == 0) fail("no whole frame after an overflow");
    if (reset_kind != 0 && resets.size() < 2) fail("no reset happened in mid-frame");
    $display("tb_fh_cdc: sent %0d frames, %0d whole, %0d cut by overflow, %0d cut by a stream reset, %0d lost, %0d overflow marks, %0d resets, %0d entries",
             n_sent, n_whole, n_cut_ovf, n_cut_rst, n_lost, n_marks, resets.size(), n_entries);
    if (n_errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL, %0d errors", n_errors);
    $finish;
  end

  initial begin
    #(5.0e6);
    $fatal(1, "watchdog: run did not finish");
  end

  // ASSERTIONS
  a_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid)
  else fail("o_valid dropped before i_ready");

  a_beat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> $stable(o_beat))
  else fail("o_beat changed while waiting for i_ready");

  a_valid_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid)
  else fail("o_valid high in reset");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_valid, o_running}))
  else fail("o_valid or o_running unknown");

  a_beat_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_beat))
  else fail("o_beat unknown while valid");

  a_cut_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_beat.cut |-> !o_beat.sof && !o_beat.last)
  else fail("cut mark with sof or last");

endmodule
