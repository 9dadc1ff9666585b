// PRACH extraction: mixes each occasion's streams down, decimates them and captures every repetition into pool pages.
module tba_prach
  import tba_pkg::*;
  import tba_rx_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_flush,
    input  logic                 i_lock,
    // down-converted streams and occasion records
    input  rx_beat_t             i_beat,
    input  logic                 i_occ_valid,
    input  prach_rec_t           i_occ,
    // free entries of the PRACH job queue
    input  logic [$clog2(RX_PRACH_QUEUE+1)-1:0] i_prach_room,
    // page takes
    output logic                 o_take,
    input  logic                 i_page_ready,
    input  logic [RX_PAGE_W-1:0] i_page,
    // page returns of dropped captures and of a flush
    output logic                 o_ret_valid,
    output logic [RX_PAGE_W-1:0] o_ret_page,
    input  logic                 i_ret_ready,
    // pool writes
    output logic                 o_pool_we,
    output logic [RX_PAGE_W-1:0] o_pool_page,
    output logic [          7:0] o_pool_addr,
    output cplx16_t              o_pool_wdata,
    input  logic                 i_pool_wready,
    // finished repetitions
    output logic                 o_job_valid,
    output rx_job_t              o_job,
    output logic                 o_busy,
    output rx_evt_t              o_evt
);

  localparam int unsigned Y_W = 22;  // mixed sample and h1 output, 5 bits below the LSB
  localparam int unsigned V_W = 23;  // h2 output, 5 bits below the LSB
  localparam int unsigned HIST_W = 20;  // decimator input, 2 bits below the LSB
  localparam int unsigned COEF_W = 18;
  localparam int unsigned SUM_W = 42;
  localparam int unsigned GAP_W = 13;  // 7.68 Msps samples to the next capture event
  localparam int unsigned LEFT_W = 12;  // capture events left
  localparam int unsigned PREFETCH = 8;  // 7.68 Msps samples from a first page request to its need
  localparam int unsigned SEQ_LEN = 1024;

  // Half-band taps over 2^18 (maximally flat, 11 taps), index 0 is the innermost pair
  localparam logic [2:0][COEF_W-1:0] HB_COEF = {18'sd1536, -18'sd12800, 18'sd76800};

  // OCCASION SHAPE
  function automatic logic [TS_IDX_W-1:0] cp_len(input logic [2:0] format);
    unique case (format)
      3'd0:    return TS_IDX_W'(3168);
      3'd1:    return TS_IDX_W'(21024);
      3'd2:    return TS_IDX_W'(6240);
      3'd3:    return TS_IDX_W'(21024);
      default: return TS_IDX_W'(448);
    endcase
  endfunction

  // 7.68 Msps samples from the first CP sample to the first capture event:
  // the first sequence sample (format 4), or the last input of the first
  // decimator output, 49 samples after its centre (formats 0 to 3)
  function automatic logic [GAP_W-1:0] first_gap(input logic [2:0] format);
    return GAP_W'(cp_len(format) >> 2) + ((format == 3'd4) ? GAP_W'(0) : GAP_W'(49));
  endfunction

  // INPUT REGISTERS
  rx_beat_t   beat_r;
  logic       occ_valid_r;
  prach_rec_t occ_r;
  logic       flush_r;
  logic       lock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r.valid <= 1'b0;
      occ_valid_r  <= 1'b0;
      flush_r      <= 1'b0;
      lock_r       <= 1'b0;
    end else begin
      beat_r.valid <= i_beat.valid;
      occ_valid_r  <= i_occ_valid;
      flush_r      <= i_flush;
      lock_r       <= i_lock;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_r.stream  <= i_beat.stream;
    beat_r.sof     <= i_beat.sof;
    beat_r.aligned <= i_beat.aligned;
    beat_r.iq      <= i_beat.iq;
    occ_r          <= i_occ;
  end

  // OCCASIONS
  // A carrier keeps one occasion from its record until each of its four
  // streams has issued its last job. A record that meets a running occasion
  // of its carrier is skipped.
  prach_rec_t    [N_CAR-1:0]                rec_r;
  logic          [N_CAR-1:0][TS_IDX_W-1:0]  cp_start_r;
  logic          [N_STREAM-1:0]             busy_r;  // stream in an occasion
  logic          [N_CAR-1:0]                car_busy;
  logic                                     accept;
  logic                                     skip;
  logic                                     cap_done;
  logic          [STREAM_W-1:0]             cap_done_stream;

  always_comb begin
    car_busy = '0;
    for (int s = 0; s < N_STREAM; s++) begin
      if (busy_r[s]) car_busy[stream_car(STREAM_W'(s))] = 1'b1;
    end
  end

  assign accept = occ_valid_r && !flush_r && !car_busy[occ_r.car];
  assign skip   = occ_valid_r && !flush_r && car_busy[occ_r.car];

  always_ff @(posedge i_clk) begin
    if (accept) begin
      rec_r[occ_r.car]      <= occ_r;
      cp_start_r[occ_r.car] <= occ_r.seq_start - cp_len(occ_r.cfg.format);
    end
  end

  // STREAM INDEX AND OCCASION PHASE
  logic [N_STREAM-1:0]                count_ok_r;  // index counted from a frame start
  logic [N_STREAM-1:0][TS_IDX_W-1:0]  next_idx_r;
  logic [N_STREAM-1:0]                armed_r;  // waiting for the first CP sample
  logic [N_STREAM-1:0]                run_r;  // phase running
  logic [N_STREAM-1:0][31:0]          phase_r;  // phase of the stream's next sample

  logic [STREAM_W-1:0]  stream;
  logic                 carrier;
  logic                 count_ok;
  logic [TS_IDX_W-1:0]  idx;
  logic                 start;
  logic [31:0]          freq;

  assign stream   = beat_r.stream;
  assign carrier  = stream_car(stream);
  assign count_ok = beat_r.aligned && (beat_r.sof || count_ok_r[stream]);
  assign idx      = beat_r.sof ? '0 : next_idx_r[stream];
  assign start    = beat_r.valid && count_ok && armed_r[stream] && !flush_r && !lock_r &&
      (idx == cp_start_r[carrier]);
  assign freq     = rec_r[carrier].cfg.nco_freq;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= '0;
      count_ok_r <= '0;
      armed_r    <= '0;
      run_r      <= '0;
      phase_r    <= '0;
    end else begin
      if (beat_r.valid) begin
        count_ok_r[stream] <= count_ok;
        if (start) begin
          armed_r[stream] <= 1'b0;
          run_r[stream]   <= 1'b1;
          phase_r[stream] <= freq;
        end else if (run_r[stream]) begin
          phase_r[stream] <= phase_r[stream] + freq;
        end
      end
      if (cap_done) begin
        busy_r[cap_done_stream] <= 1'b0;
        run_r[cap_done_stream]  <= 1'b0;
      end
      if (accept) begin
        for (int a = 0; a < N_ANT; a++) begin
          busy_r[2*a+occ_r.car]  <= 1'b1;
          armed_r[2*a+occ_r.car] <= 1'b1;
        end
      end
      if (flush_r) begin
        busy_r  <= '0;
        armed_r <= '0;
        run_r   <= '0;
      end
      // A lock clears the stream counts and the phases
      if (lock_r) begin
        count_ok_r <= '0;
        run_r      <= '0;
        phase_r    <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_r.valid) begin
      next_idx_r[stream] <= idx + 1'b1;
    end
  end

  // MIX AND PAIR
  logic                mix_valid_r;
  logic [STREAM_W-1:0] mix_stream_r;
  logic                mix_odd_r;
  logic                mix_upper_r;
  logic                mix_start_r;
  logic [31:0]         mix_phase_r;
  cplx16_t             mix_iq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mix_valid_r <= 1'b0;
    end else begin
      mix_valid_r <= beat_r.valid && count_ok && !lock_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mix_stream_r <= stream;
    mix_odd_r    <= idx[0];
    mix_upper_r  <= idx[1];
    mix_start_r  <= start;
    mix_phase_r  <= (run_r[stream] && !start) ? phase_r[stream] : '0;
    mix_iq_r     <= beat_r.iq;
  end

  logic                       h1_step;
  logic        [  STREAM_W:0] h1_tag;
  logic                       h1_start;
  logic signed [     Y_W-1:0] h1_odd_i;
  logic signed [     Y_W-1:0] h1_odd_q;
  logic signed [     Y_W-1:0] h1_even_i;
  logic signed [     Y_W-1:0] h1_even_q;

  tba_prach_mix #(
      .Y_W(Y_W)
  ) u_mix (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (lock_r),
      .i_valid (mix_valid_r),
      .i_stream(mix_stream_r),
      .i_odd   (mix_odd_r),
      .i_upper (mix_upper_r),
      .i_start (mix_start_r),
      .i_phase (mix_phase_r),
      .i_iq    (mix_iq_r),
      .o_step  (h1_step),
      .o_tag   (h1_tag),
      .o_start (h1_start),
      .o_odd_i (h1_odd_i),
      .o_odd_q (h1_odd_q),
      .o_even_i(h1_even_i),
      .o_even_q(h1_even_q)
  );

  // HALF-BANDS
  logic                       u_live;
  logic        [  STREAM_W:0] u_tag;
  logic                       u_start;
  logic signed [     Y_W-1:0] u_i;
  logic signed [     Y_W-1:0] u_q;

  tba_ddc_hb #(
      .DATA_W(Y_W),
      .OUT_W (Y_W),
      .FLAG_W(1),
      .TAG_W (STREAM_W + 1),
      .DEPTH (N_STREAM),
      .PAIRS (3),
      .COEF_W(COEF_W),
      .COEF  (HB_COEF),
      .SUM_W (SUM_W)
  ) u_h1 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (lock_r),
      .i_step  (h1_step),
      .i_live  (1'b1),
      .i_tag   (h1_tag),
      .i_flags (h1_start),
      .i_odd_i (h1_odd_i),
      .i_odd_q (h1_odd_q),
      .i_even_i(h1_even_i),
      .i_even_q(h1_even_q),
      .o_live  (u_live),
      .o_tag   (u_tag),
      .o_flags (u_start),
      .o_i     (u_i),
      .o_q     (u_q)
  );

  // The h1 output two Ts before a multiple of four waits for the one on it
  logic [N_STREAM-1:0][2*Y_W-1:0] u_hold_r;
  logic                           h2_step_r;
  logic [STREAM_W-1:0]            h2_stream_r;
  logic                           h2_start_r;
  logic signed [Y_W-1:0]          h2_odd_i_r;
  logic signed [Y_W-1:0]          h2_odd_q_r;
  logic signed [Y_W-1:0]          h2_even_i_r;
  logic signed [Y_W-1:0]          h2_even_q_r;
  logic [STREAM_W-1:0]            u_stream;
  logic                           u_upper;

  assign u_stream = u_tag[STREAM_W-1:0];
  assign u_upper  = u_tag[STREAM_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u_hold_r  <= '0;
      h2_step_r <= 1'b0;
    end else if (lock_r) begin
      u_hold_r  <= '0;
      h2_step_r <= 1'b0;
    end else begin
      h2_step_r <= u_live && u_upper;
      if (u_live && !u_upper) begin
        u_hold_r[u_stream] <= {u_q, u_i};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    h2_stream_r <= u_stream;
    h2_start_r  <= u_start;
    h2_odd_i_r  <= u_hold_r[u_stream][Y_W-1:0];
    h2_odd_q_r  <= u_hold_r[u_stream][2*Y_W-1:Y_W];
    h2_even_i_r <= u_i;
    h2_even_q_r <= u_q;
  end

  logic                       v_live;
  logic        [STREAM_W-1:0] v_stream;
  logic                       v_start;
  logic signed [     V_W-1:0] v_i;
  logic signed [     V_W-1:0] v_q;

  tba_ddc_hb #(
      .DATA_W(Y_W),
      .OUT_W (V_W),
      .FLAG_W(1),
      .TAG_W (STREAM_W),
      .DEPTH (N_STREAM),
      .PAIRS (3),
      .COEF_W(COEF_W),
      .COEF  (HB_COEF),
      .SUM_W (SUM_W)
  ) u_h2 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (lock_r),
      .i_step  (h2_step_r),
      .i_live  (1'b1),
      .i_tag   (h2_stream_r),
      .i_flags (h2_start_r),
      .i_odd_i (h2_odd_i_r),
      .i_odd_q (h2_odd_q_r),
      .i_even_i(h2_even_i_r),
      .i_even_q(h2_even_q_r),
      .o_live  (v_live),
      .o_tag   (v_stream),
      .o_flags (v_start),
      .o_i     (v_i),
      .o_q     (v_q)
  );

  // CAPTURE EVENTS
  // From an occasion's first CP sample on, each 7.68 Msps sample of the
  // stream counts down to its next capture event: a capture sample
  // (format 4) or a decimator request (formats 0 to 3, one every sixth
  // sample).
  logic [N_STREAM-1:0]              open_r;  // counting towards the last event
  logic [N_STREAM-1:0]              early_r;  // before the first event
  logic [N_STREAM-1:0][GAP_W-1:0]   gap_r;
  logic [N_STREAM-1:0][LEFT_W-1:0]  left_r;

  logic [2:0]          v_format;
  logic                v_long;
  logic                v_open;
  logic                v_event;
  logic                v_first;
  logic [GAP_W-1:0]    gap;
  logic [LEFT_W-1:0]   left;

  assign v_format = rec_r[stream_car(v_stream)].cfg.format;
  assign v_long   = (v_format != 3'd4);
  // The start flag counts only for a stream whose phase runs. A flag of an
  // occasion cut by a flush leaves the half-bands within 330 cycles, long
  // before the lock that must come before the next record.
  assign v_first = v_live && v_start && run_r[v_stream] && !flush_r;
  assign v_open  = v_live && open_r[v_stream] && !v_start && !flush_r;
  assign gap     = gap_r[v_stream];
  assign left    = left_r[v_stream];
  assign v_event = v_open && (gap == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= '0;
      early_r <= '0;
    end else if (flush_r || lock_r) begin
      open_r  <= '0;
      early_r <= '0;
    end else if (v_first) begin
      open_r[v_stream]  <= 1'b1;
      early_r[v_stream] <= 1'b1;
    end else if (v_event) begin
      early_r[v_stream] <= 1'b0;
      open_r[v_stream]  <= (left != LEFT_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (v_first) begin
      gap_r[v_stream]  <= first_gap(v_format) - 1'b1;
      left_r[v_stream] <= (v_format == 3'd2 || v_format == 3'd3) ?
          LEFT_W'(2 * SEQ_LEN) : LEFT_W'(SEQ_LEN);
    end else if (v_event) begin
      gap_r[v_stream]  <= v_long ? GAP_W'(5) : GAP_W'(0);
      left_r[v_stream] <= left - 1'b1;
    end else if (v_open) begin
      gap_r[v_stream] <= gap - 1'b1;
    end
  end

  // Decimator input rounded to 2 bits below the LSB, and format 4 samples
  // rounded to the LSB and saturated
  localparam int unsigned V_EXT = V_W + 1;
  localparam int unsigned DIRECT_W = V_EXT - 5;

  logic signed [DIRECT_W-1:0] direct_i;
  logic signed [DIRECT_W-1:0] direct_q;

  function automatic logic clipped(logic [DIRECT_W-16:0] upper);
    return (upper != '0) && (upper != '1);
  endfunction

  function automatic logic signed [15:0] clamp16(logic signed [DIRECT_W-1:0] value);
    return clipped(value[DIRECT_W-1:15]) ? {value[DIRECT_W-1], {15{!value[DIRECT_W-1]}}} :
        value[15:0];
  endfunction

  assign direct_i = DIRECT_W'((V_EXT'(v_i) + V_EXT'(16)) >>> 5);
  assign direct_q = DIRECT_W'((V_EXT'(v_q) + V_EXT'(16)) >>> 5);

  logic                       wr_r;
  logic                       wr_first_r;
  logic                       req_r;
  logic [STREAM_W-1:0]        wr_stream_r;
  logic signed [HIST_W-1:0]   wr_i_r;
  logic signed [HIST_W-1:0]   wr_q_r;
  logic                       open_ev_r;
  logic                       want_ev_r;
  logic                       direct_r;
  cplx16_t                    direct_iq_r;
  logic                       direct_sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r      <= 1'b0;
      req_r     <= 1'b0;
      open_ev_r <= 1'b0;
      want_ev_r <= 1'b0;
      direct_r  <= 1'b0;
    end else begin
      wr_r      <= (v_first || v_open) && v_long && !lock_r;
      req_r     <= v_event && v_long && !lock_r;
      open_ev_r <= v_first && !lock_r;
      want_ev_r <= v_open && early_r[v_stream] && (gap == GAP_W'(PREFETCH)) && !lock_r;
      direct_r  <= v_event && !v_long && !lock_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_first_r   <= v_first;
    wr_stream_r  <= v_stream;
    wr_i_r       <= HIST_W'((V_EXT'(v_i) + V_EXT'(4)) >>> 3);
    wr_q_r       <= HIST_W'((V_EXT'(v_q) + V_EXT'(4)) >>> 3);
    direct_iq_r  <= '{q: clamp16(direct_q), i: clamp16(direct_i)};
    direct_sat_r <= clipped(direct_i[DIRECT_W-1:15]) || clipped(direct_q[DIRECT_W-1:15]);
  end

  // DECIMATOR BY SIX
  logic          fir_valid;
  logic [STREAM_W-1:0] fir_stream;
  cplx16_t       fir_iq;
  logic          fir_sat;
  logic          fir_busy;

  tba_prach_fir #(
      .SAMPLE_W(HIST_W)
  ) u_fir (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (flush_r || lock_r),
      .i_wr       (wr_r),
      .i_wr_stream(wr_stream_r),
      .i_wr_first (wr_first_r),
      .i_wr_i     (wr_i_r),
      .i_wr_q     (wr_q_r),
      .i_req      (req_r),
      .o_valid    (fir_valid),
      .o_stream   (fir_stream),
      .o_iq       (fir_iq),
      .o_sat      (fir_sat),
      .o_busy     (fir_busy)
  );

  // CAPTURE SAMPLES
  // Decimator outputs and format 4 samples never meet. In each 64-cycle round
  // of h2 outputs the format 4 samples leave in the first 16 cycles, and the
  // engine's outputs 47 + 34k cycles after the round's first request, which
  // never falls in those 16 cycles (assertion below). The capture reads
  // both straight from their registers to keep a format 4 job within 270
  // cycles of its stream's last sequence beat.
  logic                smp_valid;
  logic [STREAM_W-1:0] smp_stream;
  cplx16_t             smp_iq;
  logic                smp_sat;

  assign smp_valid  = (direct_r || fir_valid) && !flush_r;
  assign smp_stream = direct_r ? wr_stream_r : fir_stream;
  assign smp_iq     = direct_r ? direct_iq_r : fir_iq;
  assign smp_sat    = direct_r ? direct_sat_r : fir_sat;

  // CAPTURE
  logic cap_overrun;
  logic cap_busy;

  tba_prach_cap u_cap (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (flush_r),
      .i_rec         (rec_r),
      .i_open        (open_ev_r),
      .i_want_first  (want_ev_r),
      .i_stream      (wr_stream_r),
      .i_smp_valid   (smp_valid),
      .i_smp_stream  (smp_stream),
      .i_smp_iq      (smp_iq),
      .i_prach_room  (i_prach_room),
      .o_take        (o_take),
      .i_page_ready  (i_page_ready),
      .i_page        (i_page),
      .o_ret_valid   (o_ret_valid),
      .o_ret_page    (o_ret_page),
      .i_ret_ready   (i_ret_ready),
      .o_pool_we     (o_pool_we),
      .o_pool_page   (o_pool_page),
      .o_pool_addr   (o_pool_addr),
      .o_pool_wdata  (o_pool_wdata),
      .i_pool_wready (i_pool_wready),
      .o_job_valid   (o_job_valid),
      .o_job         (o_job),
      .o_done        (cap_done),
      .o_done_stream (cap_done_stream),
      .o_overrun     (cap_overrun),
      .o_busy        (cap_busy)
  );

  // EVENTS AND BUSY
  rx_evt_t evt_r;
  logic    busy_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r      <= '0;
      busy_out_r <= 1'b0;
    end else begin
      evt_r            <= '0;
      evt_r.prach_skip <= skip;
      evt_r.overrun    <= cap_overrun;
      evt_r.sat_prach  <= smp_valid && smp_sat;
      busy_out_r       <= (busy_r != '0) || occ_valid_r || cap_busy || fir_busy || smp_valid;
    end
  end

  assign o_evt  = evt_r;
  assign o_busy = busy_out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lock_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_r |-> (busy_r == '0))
  else $error("tba_prach: lock while an occasion runs");

  a_beats_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_beat.valid && beat_r.valid) |-> (i_beat.stream != beat_r.stream))
  else $error("tba_prach: stream %0d beats in two consecutive cycles", i_beat.stream);

  a_record_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> (occ_r.cfg.format <= 3'd4) && (occ_r.seq_start >= cp_len(occ_r.cfg.format)) &&
    (occ_r.seq_start[1:0] == 2'd0))
  else $error("tba_prach: record of format %0d with its sequence at Ts %0d", occ_r.cfg.format,
              occ_r.seq_start);

  a_start_armed_car :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> busy_r[stream])
  else $error("tba_prach: stream %0d starts outside an occasion", stream);

  a_first_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) v_first |-> !open_r[v_stream])
  else $error("tba_prach: stream %0d occasion starts twice", v_stream);

  a_samples_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(direct_r && fir_valid))
  else $error("tba_prach: decimator output of stream %0d meets a format 4 sample", fir_stream);

  c_skip : cover property (@(posedge i_clk) disable iff (!i_rst_n) skip);
  c_both_paths : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    direct_r ##[1:40] fir_valid);
`endif

endmodule
