// Receive timer: locks to the frame pulse, runs ADC time and issues uplink symbol records.
module tba_rx_timer
  import tba_pkg::*;
  import tba_rx_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_frame_pulse,
    input  logic                          i_adc_valid,
    // Records read the symbol fields of the bank, the other units the rest
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_cfg_t                       i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_commit_req,
    output logic                          o_commit,
    input  logic       [RX_ADVANCE_W-1:0] i_rx_advance,
    input  logic       [             9:0] i_sfn_init,
    input  logic                          i_relock,
    input  logic                          i_flush_busy,
    output logic                          o_locked,
    output logic                          o_lock,
    output logic                          o_flushing,
    output adc_tick_t                     o_tick,
    output logic       [            13:0] o_frame_status,
    output logic                          o_rec_valid,
    output rx_rec_t                       o_rec,
    output rx_evt_t                       o_evt
);

  // CONSTANTS
  localparam int unsigned CYC_W = 23;  // cycle count up to a frame
  localparam int unsigned DRAIN_W = $clog2(RX_FLUSH_DRAIN);
  localparam int unsigned ADC_PER_SF = SUBFRAME_CYC / CYC_PER_DAC;  // 122,880
  localparam int unsigned SF_IDX_W = 17;
  localparam int unsigned LEN_W = 12;  // symbol length in Ts
  localparam int unsigned CP_W = 10;
  localparam int unsigned COMMIT_LEAD = 4;  // slots from o_commit to the frame start

  localparam logic [CYC_W-1:0] FRAME_LAST = CYC_W'(FRAME_CYC - 1);
  localparam logic [CYC_W-1:0] ADVANCE_LIMIT = CYC_W'(RX_ADVANCE_MAX);
  localparam logic [CYC_W-1:0] WAIT_AT_MAX = CYC_W'(FRAME_CYC - 1 - RX_ADVANCE_MAX);
  localparam logic [ADC_IDX_W-1:0] IDX_LAST = ADC_IDX_W'(ADC_PER_FRAME - 1);
  localparam logic [ADC_IDX_W-1:0] IDX_AT_MAX = ADC_IDX_W'(RX_ADVANCE_MAX / CYC_PER_DAC);
  localparam logic [ADC_IDX_W-1:0] COMMIT_IDX = ADC_IDX_W'(ADC_PER_FRAME - COMMIT_LEAD);
  localparam logic [SF_IDX_W-1:0] SF_IDX_LAST = SF_IDX_W'(ADC_PER_SF - 1);
  localparam logic [3:0] LAST_SF = 4'(N_SUBFRAME - 1);
  localparam logic [DRAIN_W-1:0] DRAIN_LAST = DRAIN_W'(RX_FLUSH_DRAIN - 1);

  typedef enum logic [1:0] {
    ST_SEARCH = 2'd0,  // unlocked, the next pulse locks
    ST_TRACK  = 2'd1,  // locked
    ST_DRAIN  = 2'd2   // flush of a relock
  } rx_timer_state_e;

  // Next symbol of a carrier
  typedef struct packed {
    logic [ADC_IDX_W-1:0] slot_before;  // ADC index of the slot before the symbol start
    logic [TS_IDX_W-1:0]  ts;           // symbol start in the frame
    logic [3:0]           sym;
    logic [3:0]           sf;
    logic [9:0]           sfn;
  } cursor_t;

  // Stage 1: the symbol with its frame bank fields
  typedef struct packed {
    cursor_t              at;
    logic                 car;
    logic                 ext;
    logic [1:0]           kind;       // sf_type_e, 3 counts as U
    logic                 on;         // carrier enabled with a receivable RB count
    logic [1:0]           uppts;
    logic [FFT_ADV_W-1:0] fft_adv;
    logic [RB_W-1:0]      n_rb;
    logic                 comp;
    logic [10:0]          fft_shift;
  } sym_ctx_t;

  // Stage 2: the receive decision and the window offset
  typedef struct packed {
    logic                take;
    logic [CP_W-1:0]     offset;  // CP minus FFT_ADV
    logic [TS_IDX_W-1:0] ts;
    rx_rec_t             rec;     // every field but win_start
  } sym_win_t;

  // SYMBOL SHAPE
  function automatic logic [CP_W-1:0] cp_len_of(input logic ext, input logic [3:0] sym);
    if (ext) return CP_W'(CP_EXT);
    return (sym == 4'd0 || sym == 4'd7) ? CP_W'(CP_NORM_FIRST) : CP_W'(CP_NORM);
  endfunction

  function automatic logic [3:0] last_sym_of(input logic ext);
    return ext ? 4'(SYM_PER_SF_EXT - 1) : 4'(SYM_PER_SF_NORM - 1);
  endfunction

  // The first symbol's slot index IDX_LAST counts as -1, and the symbols fill
  // the frame, so the last one of subframe 9 brings the index back to IDX_LAST.
  function automatic cursor_t step_cursor(input cursor_t at, input logic ext);
    cursor_t             next;
    logic    [LEN_W-1:0] len;
    logic                sf_end;
    logic                frame_end;
    len = LEN_W'(cp_len_of(ext, at.sym)) + LEN_W'(NFFT);
    sf_end = (at.sym == last_sym_of(ext));
    frame_end = sf_end && (at.sf == LAST_SF);
    next.slot_before = ((at.sf == 4'd0 && at.sym == 4'd0) ? '1 : at.slot_before) +
        ADC_IDX_W'({len, 2'b00});
    next.ts = frame_end ? '0 : at.ts + TS_IDX_W'(len);
    next.sym = sf_end ? 4'd0 : at.sym + 4'd1;
    next.sf = frame_end ? 4'd0 : (sf_end ? at.sf + 4'd1 : at.sf);
    next.sfn = frame_end ? at.sfn + 10'd1 : at.sfn;
    return next;
  endfunction

  // LOCK CONTROL
  rx_timer_state_e               state_r;
  rx_timer_state_e               state_nxt;
  logic            [DRAIN_W-1:0] drain_left_r;  // cycles of the drain still to run
  logic                          lock;
  logic                          relock;
  logic                          tracking;  // locked after this cycle
  logic                          drained;

  // o_lock and o_locked follow i_frame_pulse in the lock cycle, so the units
  // see the lock before the first beat taken under it. The reset term keeps
  // a pulse during reset from showing on o_lock.
  assign relock  = i_relock && (state_r != ST_DRAIN);
  assign lock    = i_rst_n && i_frame_pulse && !i_relock && (state_r == ST_SEARCH);
  assign drained = (drain_left_r == '0) && !i_flush_busy;

  always_comb begin
    unique case (state_r)
      ST_SEARCH: state_nxt = relock ? ST_DRAIN : (lock ? ST_TRACK : ST_SEARCH);
      ST_TRACK:  state_nxt = relock ? ST_DRAIN : ST_TRACK;
      ST_DRAIN:  state_nxt = drained ? ST_SEARCH : ST_DRAIN;
      default:   state_nxt = ST_SEARCH;
    endcase
  end

  assign tracking = (state_nxt == ST_TRACK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_SEARCH;
      drain_left_r <= '0;
    end else begin
      state_r      <= state_nxt;
      drain_left_r <= relock ? DRAIN_LAST : drain_left_r - DRAIN_W'(drain_left_r != '0);
    end
  end

  // WORD PHASE
  // Any valid moves the phase until the lock, and the phase is kept from then on.
  logic [1:0] since_r;  // cycles since the latest slot
  logic [1:0] since_nxt;
  logic       slot_now;

  assign slot_now  = (i_adc_valid && (state_r != ST_TRACK)) || (since_r == 2'd3);
  assign since_nxt = slot_now ? 2'd0 : since_r + 2'd1;

  // ADC INDEX
  // At the lock the latest slot, since_nxt cycles back, gets index
  // (RX_ADVANCE - since_nxt) >> 2, so that the count reaches 0 exactly at the
  // first slot at or after p + FRAME_CYC - RX_ADVANCE. A negative difference
  // is index -1 of the frame before. The clamp runs beside the subtract.
  logic                  over_max;
  logic [RX_ADVANCE_W:0] adv_back;
  logic [ ADC_IDX_W-1:0] idx_start;
  logic [ ADC_IDX_W-1:0] idx_r;
  logic [ ADC_IDX_W-1:0] idx_nxt;
  logic [     CYC_W-1:0] wait_r;  // cycles to p + FRAME_CYC - RX_ADVANCE
  logic [     CYC_W-1:0] wait_nxt;
  logic                  frame_due;
  logic                  sof_now;

  assign over_max = (i_rx_advance > ADVANCE_LIMIT);
  assign adv_back = {1'b0, i_rx_advance} - (RX_ADVANCE_W + 1)'(since_nxt);

  always_comb begin
    if (over_max) begin
      idx_start = (since_nxt == 2'd0) ? IDX_AT_MAX : IDX_AT_MAX - 1'b1;
    end else if (adv_back[RX_ADVANCE_W]) begin
      idx_start = IDX_LAST;
    end else begin
      idx_start = adv_back[RX_ADVANCE_W-1:2];
    end
  end

  always_comb begin
    idx_nxt = idx_r;
    if (lock) begin
      idx_nxt = idx_start;
    end else if (slot_now) begin
      idx_nxt = (idx_r == IDX_LAST) ? '0 : idx_r + 1'b1;
    end
  end

  // FIRST FRAME COUNTDOWN
  always_comb begin
    wait_nxt = (wait_r != '0) ? wait_r - 1'b1 : '0;
    if (lock) begin
      wait_nxt = over_max ? WAIT_AT_MAX : FRAME_LAST - i_rx_advance;
    end
  end

  assign frame_due = (state_r == ST_TRACK) && (wait_r == '0);
  assign sof_now   = slot_now && frame_due && (idx_nxt == '0) && !relock;

  // FRAME COUNTERS
  logic                running_r;  // the first frame has started
  logic                running_nxt;
  logic [         9:0] sfn_r;
  logic [         9:0] sfn_nxt;
  logic [         3:0] sf_r;
  logic [         3:0] sf_nxt;
  logic [SF_IDX_W-1:0] sf_idx_r;
  logic [SF_IDX_W-1:0] sf_idx_nxt;

  always_comb begin
    running_nxt = running_r;
    sfn_nxt     = sfn_r;
    sf_nxt      = sf_r;
    sf_idx_nxt  = sf_idx_r;
    if (lock) begin
      running_nxt = 1'b0;
      sfn_nxt     = i_sfn_init;
      sf_nxt      = '0;
      sf_idx_nxt  = '0;
    end else if (sof_now) begin
      running_nxt = 1'b1;
      sfn_nxt     = running_r ? sfn_r + 10'd1 : sfn_r;
      sf_nxt      = '0;
      sf_idx_nxt  = '0;
    end else if (slot_now && running_r) begin
      if (sf_idx_r == SF_IDX_LAST) begin
        sf_nxt     = sf_r + 4'd1;
        sf_idx_nxt = '0;
      end else begin
        sf_idx_nxt = sf_idx_r + 1'b1;
      end
    end
  end

  // PULSE CHECK
  logic [CYC_W-1:0] pulse_left_r;  // cycles to the next expected pulse
  logic             pulse_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pulse_left_r <= '0;
      pulse_err_r  <= 1'b0;
    end else begin
      if (lock) begin
        pulse_left_r <= FRAME_LAST;
      end else begin
        pulse_left_r <= (pulse_left_r == '0) ? FRAME_LAST : pulse_left_r - 1'b1;
      end
      pulse_err_r <= (state_r == ST_TRACK) && (i_frame_pulse != (pulse_left_r == '0));
    end
  end

  // TICK, FRAME STATUS AND COMMIT
  adc_tick_t        tick_r;
  logic      [13:0] frame_status_r;
  logic             commit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r        <= 2'd3;
      idx_r          <= '0;
      wait_r         <= '0;
      running_r      <= 1'b0;
      sfn_r          <= '0;
      sf_r           <= '0;
      sf_idx_r       <= '0;
      tick_r         <= '0;
      frame_status_r <= '0;
      commit_r       <= 1'b0;
    end else begin
      since_r <= since_nxt;
      idx_r <= idx_nxt;
      wait_r <= wait_nxt;
      running_r <= running_nxt;
      sfn_r <= sfn_nxt;
      sf_r <= sf_nxt;
      sf_idx_r <= sf_idx_nxt;
      tick_r <= '{slot: slot_now, sof: sof_now, aligned: tracking, idx: idx_nxt};
      frame_status_r <= (tracking && running_nxt) ? {sf_nxt, sfn_nxt} : '0;
      commit_r <= (state_r == ST_TRACK) && !relock && slot_now && (idx_nxt == COMMIT_IDX) &&
          i_commit_req;
    end
  end

  // SYMBOL CURSORS
  // A carrier's symbol is taken when o_tick carries the slot before its
  // start, so that its record leaves with the tick of its first sample.
  // Carrier 1 is taken one cycle after its hit and shares the stages, which
  // a hit of carrier 0 never meets because hits fall on slots.
  cursor_t  [N_CAR-1:0] cur_r;
  cursor_t  [N_CAR-1:0] cur_nxt;
  logic     [N_CAR-1:0] hit;
  logic                 hit_late_r;  // carrier 1, a cycle after its hit
  logic                 take;
  logic     [      3:0] pipe_r;  // stage 1, stage 2, stage 3 and output valid
  sym_ctx_t             ctx_r;
  sym_ctx_t             ctx_nxt;
  sym_win_t             win_r;
  sym_win_t             win_nxt;
  rx_rec_t              fin_r;
  rx_rec_t              fin_nxt;
  rx_rec_t              rec_r;

  for (genvar c = 0; c < N_CAR; c++) begin : g_hit
    assign hit[c] = (state_r == ST_TRACK) && tick_r.slot && (tick_r.idx == cur_r[c].slot_before);
  end

  assign take = hit[0] || hit_late_r;

  // Frame bank fields of the symbol. The CP mask and the pattern are padded
  // to 16 subframes, so no read passes their end.
  always_comb begin
    logic                car;
    cursor_t             at;
    logic    [15:0]      ext_mask;
    logic    [15:0][1:0] kinds;
    car = hit_late_r;
    at = cur_r[car];
    ext_mask = 16'(i_cfg.cp_ext_mask[car]);
    kinds = '0;
    kinds[N_SUBFRAME-1:0] = i_cfg.tdd_pattern;
    ctx_nxt.at = at;
    ctx_nxt.car = car;
    ctx_nxt.ext = ext_mask[at.sf];
    ctx_nxt.kind = kinds[at.sf];
    ctx_nxt.on        = i_cfg.car_en[car] && (i_cfg.n_rb[car] >= RB_W'(6)) &&
        (i_cfg.n_rb[car] <= RB_W'(MAX_RB));
    ctx_nxt.uppts = i_cfg.uppts_sym;
    ctx_nxt.fft_adv = i_cfg.fft_adv[car];
    ctx_nxt.n_rb = i_cfg.n_rb[car];
    ctx_nxt.comp = i_cfg.comp[car];
    ctx_nxt.fft_shift = i_cfg.fft_shift[car];
  end

  always_comb begin
    for (int c = 0; c < N_CAR; c++) begin
      if (lock) begin
        cur_nxt[c] = '{slot_before: IDX_LAST, ts: '0, sym: '0, sf: '0, sfn: i_sfn_init};
      end else if (pipe_r[0] && ctx_r.car == 1'(c)) begin
        cur_nxt[c] = step_cursor(ctx_r.at, ctx_r.ext);
      end else begin
        cur_nxt[c] = cur_r[c];
      end
    end
  end

  // RECEIVE DECISION
  // UPPTS 3 acts as 2. An S subframe receives its last UPPTS symbols.
  always_comb begin
    logic [1:0] uppts;
    logic [3:0] last_sym;
    uppts    = (ctx_r.uppts == 2'd3) ? 2'd2 : ctx_r.uppts;
    last_sym = last_sym_of(ctx_r.ext);
    unique case (ctx_r.kind)
      SF_DL:      win_nxt.take = 1'b0;
      SF_SPECIAL: win_nxt.take = ctx_r.on && (ctx_r.at.sym > last_sym - 4'(uppts));
      default:    win_nxt.take = ctx_r.on;
    endcase
    win_nxt.offset         = cp_len_of(ctx_r.ext, ctx_r.at.sym) - CP_W'(ctx_r.fft_adv);
    win_nxt.ts             = ctx_r.at.ts;
    win_nxt.rec            = '0;
    win_nxt.rec.car        = ctx_r.car;
    win_nxt.rec.sfn        = ctx_r.at.sfn;
    win_nxt.rec.subframe   = ctx_r.at.sf;
    win_nxt.rec.symbol     = ctx_r.at.sym;
    win_nxt.rec.cp_ext     = ctx_r.ext;
    win_nxt.rec.n_rb       = ctx_r.n_rb;
    win_nxt.rec.comp       = ctx_r.comp;
    win_nxt.rec.fft_shift  = ctx_r.fft_shift;
    win_nxt.rec.last_of_sf = (ctx_r.at.sym == last_sym);
  end

  // WINDOW START
  always_comb begin
    fin_nxt           = win_r.rec;
    fin_nxt.win_start = win_r.ts + TS_IDX_W'(win_r.offset);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_r      <= '0;
      hit_late_r <= 1'b0;
      pipe_r     <= '0;
    end else begin
      cur_r      <= cur_nxt;
      hit_late_r <= hit[1] && !relock;
      pipe_r     <= relock ? '0 : {pipe_r[2], pipe_r[1] && win_r.take, pipe_r[0], take};
    end
  end

  // Stage data, held while its valid bit is low
  always_ff @(posedge i_clk) begin
    if (take) ctx_r <= ctx_nxt;
    if (pipe_r[0]) win_r <= win_nxt;
    if (pipe_r[1]) fin_r <= fin_nxt;
    if (pipe_r[2]) rec_r <= fin_r;
  end

  // OUTPUTS
  assign o_tick         = tick_r;
  assign o_frame_status = frame_status_r;
  assign o_commit       = commit_r;
  assign o_rec_valid    = pipe_r[3];
  assign o_rec          = rec_r;
  assign o_lock         = lock;
  assign o_locked       = lock || (state_r == ST_TRACK);
  assign o_flushing     = (state_r == ST_DRAIN);

  always_comb begin
    o_evt           = '0;
    o_evt.pulse_err = pulse_err_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (FRAME_CYC - RX_ADVANCE_MAX > CYC_PER_DAC * (COMMIT_LEAD + 1))
    else $fatal(1, "tba_rx_timer: the first commit point must follow the lock");
    assert (ADC_PER_FRAME <= (1 << ADC_IDX_W) && FRAME_TS < (1 << TS_IDX_W))
    else $fatal(1, "tba_rx_timer: index widths too small");
  end

  a_known_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != 2'd3);
  a_drain_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) relock |-> ##RX_FLUSH_DRAIN o_flushing);
  a_lock_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock |=> o_locked && !o_lock);

  // Records: one stage input per cycle, none while unlocked or flushing
  a_take_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hit[0] && hit_late_r));
  a_rec_tracking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid |-> (state_r == ST_TRACK) && !o_flushing);
  a_rec_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid |-> (o_rec.subframe <= LAST_SF) && (o_rec.symbol <= 4'(SYM_PER_SF_NORM - 1)) &&
      (32'(o_rec.win_start) + NFFT <= FRAME_TS));
  a_cursor_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pipe_r[0] |-> (ctx_r.at.sf <= LAST_SF) && (32'(ctx_r.at.ts) < FRAME_TS));

  // Ticks: index range, one slot in every four cycles while aligned, index steps
  a_idx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_tick.idx) < ADC_PER_FRAME);
  a_tick_cadence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tick.aligned && $past(
      o_tick.aligned, 1
  ) && $past(
      o_tick.aligned, 2
  ) && $past(
      o_tick.aligned, 3
  ) |-> $countones(
      {o_tick.slot, $past(o_tick.slot, 1), $past(o_tick.slot, 2), $past(o_tick.slot, 3)}
  ) == 1);
  a_tick_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tick.slot && o_tick.aligned && $past(
      o_tick.aligned, 1
  ) && $past(
      o_tick.aligned, 2
  ) && $past(
      o_tick.aligned, 3
  ) && $past(
      o_tick.aligned, 4
  ) |-> o_tick.idx == (($past(
      o_tick.idx, 4
  ) == IDX_LAST) ? '0 : $past(
      o_tick.idx, 4
  ) + 1'b1));
  a_sof_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tick.sof |-> o_tick.slot && o_tick.aligned && (o_tick.idx == '0));

  // The countdown and the index reach the first frame start together
  a_first_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_now && frame_due && !running_r && !relock |-> (idx_nxt == '0));
  a_commit_tracking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |-> o_locked);
`endif

endmodule
