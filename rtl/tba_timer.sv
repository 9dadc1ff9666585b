// Frame timer: locks to the frame pulse, runs output and record time, and issues symbol records.
module tba_timer
  import tba_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_frame_pulse,
    // only the record fields of the frame bank are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                     i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_commit_req,
    output logic                     o_commit,
    input  logic     [ADVANCE_W-1:0] i_advance,
    input  logic     [          9:0] i_sfn_init,
    input  logic                     i_relock,
    input  logic                     i_flush_busy,
    output logic                     o_locked,
    output logic                     o_lock,
    output logic                     o_flush,
    output cyc_t                     o_out_time,
    output logic                     o_out_sof,
    output logic     [         13:0] o_frame_status,
    output logic                     o_rec_valid,
    output sym_rec_t                 o_rec,
    output evt_t                     o_evt
);

  // CONSTANTS
  localparam int unsigned POS_W = 23;  // cycle position in a frame
  localparam int unsigned SF_POS_W = 19;  // cycle position in a subframe
  localparam int unsigned TS_W = 15;  // Ts offset in a subframe
  localparam int unsigned LEN_W = 12;  // symbol length in Ts
  localparam int unsigned REC_LAT = 4;  // symbol match to o_rec_valid
  localparam int unsigned COMMIT_LEAD = 16;  // o_commit at record time F - COMMIT_LEAD
  localparam int unsigned DRAIN_W = $clog2(FLUSH_DRAIN + 1);
  localparam int unsigned ANT_DELAY_CYC = CYC_PER_DAC * 63;  // longest antenna delay

  localparam logic [POS_W-1:0] FRAME_LAST = POS_W'(FRAME_CYC - 1);
  localparam logic [SF_POS_W-1:0] SF_LAST = SF_POS_W'(SUBFRAME_CYC - 1);
  localparam logic [POS_W-1:0] COMMIT_POS = POS_W'(FRAME_CYC - COMMIT_LEAD - 1 + REC_LAT);
  localparam cyc_t OUT_START = cyc_t'(L_OUT + 1 - FRAME_CYC);
  localparam logic [POS_W-1:0] OUT_POS_START = POS_W'(L_OUT + 1);
  localparam logic [POS_W-1:0] AHEAD_START = POS_W'(L_OUT + 1 + LOOKAHEAD + REC_LAT);
  localparam logic [3:0] LAST_SF = 4'(N_SUBFRAME - 1);
  localparam logic [1:0] CODE_DL = SF_DL;  // pattern codes, 3 counts as uplink
  localparam logic [1:0] CODE_SPECIAL = SF_SPECIAL;

  typedef enum logic [1:0] {
    ST_UNLOCKED = 2'd0,
    ST_LOCKED   = 2'd1,
    ST_FLUSH    = 2'd2
  } timer_state_e;

  // Per-carrier symbol sequencer, one symbol ahead of record time
  typedef struct packed {
    logic [POS_W-1:0] pos;       // start of the symbol in the record frame
    cyc_t             base;      // output time of the record frame start
    logic [9:0]       sfn;
    logic [3:0]       subframe;
    logic [3:0]       symbol;
    logic [TS_W-1:0]  ts;        // Ts offset in the subframe
    logic             cp_ext;    // CP type of the subframe, valid after symbol 0
  } seq_t;

  // Record pipeline stage A: sequencer state and frame bank
  typedef struct packed {
    logic             car;
    logic [POS_W-1:0] pos;
    cyc_t             base;
    logic [9:0]       sfn;
    logic [3:0]       subframe;
    logic [3:0]       symbol;
    logic [TS_W-1:0]  ts;
    logic             cp_ext;
    logic [1:0]       sf_type;
    logic [1:0]       next_type;
    logic             next_cp_ext;
    logic             en;
    logic [RB_W-1:0]  n_rb;
    logic [10:0]      fft_shift;
    logic [6:0]       win_len;
    logic [14:0]      dw_norm;
    logic [14:0]      dw_ext;
  } stage_a_t;

  // Stage B: lengths and gate limits
  typedef struct packed {
    logic             car;
    cyc_t             t_start;
    logic [9:0]       sfn;
    logic [3:0]       subframe;
    logic [3:0]       symbol;
    logic             cp_ext;
    logic [9:0]       cp_len;
    logic [LEN_W-1:0] len;
    logic [TS_W-1:0]  ts;
    logic [TS_W:0]    ts_end;
    logic [14:0]      dw;
    logic             last_sym;
    logic             next_dw_zero;
    logic [1:0]       sf_type;
    logic [1:0]       next_type;
    logic             en;
    logic [RB_W-1:0]  n_rb;
    logic [10:0]      fft_shift;
    logic [6:0]       win_len;
  } stage_b_t;

  // Stage C: comparisons against the DwPTS end
  typedef struct packed {
    logic             car;
    cyc_t             t_start;
    logic [9:0]       sfn;
    logic [3:0]       subframe;
    logic [3:0]       symbol;
    logic             cp_ext;
    logic [9:0]       cp_len;
    logic [LEN_W-1:0] len;
    logic [LEN_W-1:0] dw_rest;       // dw - ts, valid when it is below len
    logic             starts_in;     // ts < dw
    logic             whole_in;      // ts + len <= dw
    logic             next_in;       // ts + len < dw
    logic             last_sym;
    logic             next_dw_zero;
    logic [1:0]       sf_type;
    logic [1:0]       next_type;
    logic             en;
    logic [RB_W-1:0]  n_rb;
    logic [10:0]      fft_shift;
    logic [6:0]       win_len;
  } stage_c_t;

  // STATE
  timer_state_e                state_r;
  timer_state_e                state_nxt;
  logic         [ DRAIN_W-1:0] flush_cnt_r;
  logic         [ DRAIN_W-1:0] flush_cnt_nxt;
  logic                        flush_r;
  logic                        lock;
  logic                        relock;
  logic                        locked_nxt;

  cyc_t                        out_time_r;
  cyc_t                        out_time_nxt;
  logic         [   POS_W-1:0] out_pos_r;
  logic         [   POS_W-1:0] out_pos_nxt;
  logic                        out_started_r;
  logic                        out_started_nxt;
  logic         [SF_POS_W-1:0] sf_pos_r;
  logic         [SF_POS_W-1:0] sf_pos_nxt;
  logic         [         3:0] out_sf_r;
  logic         [         3:0] out_sf_nxt;
  logic         [         9:0] out_sfn_r;
  logic         [         9:0] out_sfn_nxt;
  logic                        sof_r;
  logic         [        13:0] frame_status_r;

  logic         [   POS_W-1:0] ahead_r;
  logic         [   POS_W-1:0] ahead_nxt;
  logic         [   POS_W-1:0] pulse_pos_r;
  logic         [   POS_W-1:0] pulse_pos_nxt;
  logic                        pulse_err_r;
  logic                        commit_r;

  seq_t         [   N_CAR-1:0] seq_r;
  seq_t         [   N_CAR-1:0] seq_nxt;
  logic         [   N_CAR-1:0] match;
  logic                        match1_r;

  logic                        a_valid_r;
  stage_a_t                    a_r;
  stage_a_t                    a_nxt;
  logic                        a_load;
  logic                        a_car;
  logic                        b_valid_r;
  stage_b_t                    b_r;
  stage_b_t                    b_nxt;
  logic                        c_valid_r;
  stage_c_t                    c_r;
  stage_c_t                    c_nxt;
  logic                        rec_valid_r;
  sym_rec_t                    rec_r;
  sym_rec_t                    rec_nxt;

  logic         [         9:0] a_cp_len;
  logic         [   LEN_W-1:0] a_len;
  logic                        a_last_sym;

  // LOCK CONTROL
  // o_lock and o_locked follow i_frame_pulse in the lock cycle itself because
  // the back end restarts its slot counters in that cycle.
  assign relock = i_relock && (state_r != ST_FLUSH);
  assign lock   = (state_r == ST_UNLOCKED) && i_frame_pulse && !i_relock;

  // The flush ignores i_flush_busy for FLUSH_DRAIN cycles. flush_busy covers
  // only the units up to the CP unit, and the old stream must also leave the
  // DUC, mixer, antenna delay and peak cancellation before the next lock.
  always_comb begin
    state_nxt     = state_r;
    flush_cnt_nxt = flush_cnt_r;
    if (relock) begin
      state_nxt     = ST_FLUSH;
      flush_cnt_nxt = '0;
    end else begin
      case (state_r)
        ST_UNLOCKED: begin
          if (lock) begin
            state_nxt = ST_LOCKED;
          end
        end
        ST_LOCKED: begin
        end
        ST_FLUSH: begin
          if (flush_cnt_r != DRAIN_W'(FLUSH_DRAIN)) begin
            flush_cnt_nxt = flush_cnt_r + 1'b1;
          end else if (!i_flush_busy) begin
            state_nxt = ST_UNLOCKED;
          end
        end
        default: state_nxt = ST_UNLOCKED;
      endcase
    end
  end

  assign locked_nxt = (state_nxt == ST_LOCKED);

  // OUTPUT TIME
  always_comb begin
    out_time_nxt    = out_time_r + 32'd1;
    out_pos_nxt     = (out_pos_r == FRAME_LAST) ? '0 : out_pos_r + 1'b1;
    out_started_nxt = out_started_r;
    sf_pos_nxt      = sf_pos_r;
    out_sf_nxt      = out_sf_r;
    out_sfn_nxt     = out_sfn_r;
    if (lock) begin
      out_time_nxt    = OUT_START + cyc_t'(i_advance);
      out_pos_nxt     = OUT_POS_START + i_advance;
      out_started_nxt = 1'b0;
      out_sfn_nxt     = i_sfn_init;
    end else if (out_pos_nxt == '0) begin
      out_started_nxt = 1'b1;
      sf_pos_nxt      = '0;
      out_sf_nxt      = '0;
      out_sfn_nxt     = out_started_r ? out_sfn_r + 10'd1 : out_sfn_r;
    end else if (sf_pos_r == SF_LAST) begin
      sf_pos_nxt = '0;
      out_sf_nxt = out_sf_r + 4'd1;
    end else begin
      sf_pos_nxt = sf_pos_r + 1'b1;
    end
  end

  // RECORD TIME AND PULSE CHECK
  // ahead_r is the record-time position in the frame plus REC_LAT, so a
  // symbol enters the record pipeline when ahead_r reaches its start.
  always_comb begin
    ahead_nxt     = (ahead_r == FRAME_LAST) ? '0 : ahead_r + 1'b1;
    pulse_pos_nxt = (pulse_pos_r == FRAME_LAST) ? '0 : pulse_pos_r + 1'b1;
    if (lock) begin
      ahead_nxt     = AHEAD_START + i_advance;
      pulse_pos_nxt = POS_W'(1);
    end
  end

  // SEQUENCERS
  for (genvar c = 0; c < N_CAR; c++) begin : g_match
    assign match[c] = (state_r == ST_LOCKED) && (ahead_r == seq_r[c].pos);
  end

  assign a_load = match[0] || match1_r;
  assign a_car  = !match[0];

  always_comb begin
    seq_t             sel;
    logic [ 3:0]      sf_next;
    logic [15:0]      cp_mask;  // padded to 16 subframes, so no read passes the end
    logic [15:0][1:0] pattern;
    sel                     = seq_r[a_car];
    cp_mask                 = 16'(i_cfg.cp_ext_mask[a_car]);
    pattern                 = '0;
    pattern[N_SUBFRAME-1:0] = i_cfg.tdd_pattern;
    sf_next                 = (sel.subframe == LAST_SF) ? 4'd0 : sel.subframe + 4'd1;
    a_nxt.car               = a_car;
    a_nxt.pos               = sel.pos;
    a_nxt.base              = sel.base;
    a_nxt.sfn               = sel.sfn;
    a_nxt.subframe          = sel.subframe;
    a_nxt.symbol            = sel.symbol;
    a_nxt.ts                = sel.ts;
    a_nxt.cp_ext            = (sel.symbol == 4'd0) ? cp_mask[sel.subframe] : sel.cp_ext;
    a_nxt.sf_type           = pattern[sel.subframe];
    a_nxt.next_type         = pattern[sf_next];
    a_nxt.next_cp_ext       = cp_mask[sf_next];
    a_nxt.en                = i_cfg.car_en[a_car];
    a_nxt.n_rb              = i_cfg.n_rb[a_car];
    a_nxt.fft_shift         = i_cfg.fft_shift[a_car];
    a_nxt.win_len           = i_cfg.win_len[a_car];
    a_nxt.dw_norm           = i_cfg.dwpts_norm;
    a_nxt.dw_ext            = i_cfg.dwpts_ext;
  end

  // Symbol shape of stage A, shared by the sequencer advance and stage B
  always_comb begin
    if (a_r.cp_ext) begin
      a_cp_len   = 10'(CP_EXT);
      a_last_sym = (a_r.symbol == 4'(SYM_PER_SF_EXT - 1));
    end else begin
      a_cp_len   = (a_r.symbol == 4'd0 || a_r.symbol == 4'd7) ? 10'(CP_NORM_FIRST) : 10'(CP_NORM);
      a_last_sym = (a_r.symbol == 4'(SYM_PER_SF_NORM - 1));
    end
    a_len = LEN_W'(a_cp_len) + LEN_W'(NFFT);
  end

  always_comb begin
    seq_nxt = seq_r;
    if (lock) begin
      for (int unsigned c = 0; c < N_CAR; c++) begin
        seq_nxt[c]     = '0;
        seq_nxt[c].sfn = i_sfn_init;
      end
    end else if (a_valid_r) begin
      seq_nxt[a_r.car].cp_ext = a_r.cp_ext;
      if (!a_last_sym) begin
        seq_nxt[a_r.car].symbol = a_r.symbol + 4'd1;
        seq_nxt[a_r.car].ts     = a_r.ts + TS_W'(a_len);
        seq_nxt[a_r.car].pos    = a_r.pos + POS_W'({a_len, 4'b0000});
      end else begin
        seq_nxt[a_r.car].symbol = '0;
        seq_nxt[a_r.car].ts     = '0;
        if (a_r.subframe == LAST_SF) begin
          seq_nxt[a_r.car].subframe = '0;
          seq_nxt[a_r.car].pos      = '0;
          seq_nxt[a_r.car].base     = a_r.base + cyc_t'(FRAME_CYC);
          seq_nxt[a_r.car].sfn      = a_r.sfn + 10'd1;
        end else begin
          seq_nxt[a_r.car].subframe = a_r.subframe + 4'd1;
          seq_nxt[a_r.car].pos      = a_r.pos + POS_W'({a_len, 4'b0000});
        end
      end
    end
  end

  // RECORD PIPELINE
  always_comb begin
    b_nxt.car          = a_r.car;
    b_nxt.t_start      = a_r.base + cyc_t'(a_r.pos);
    b_nxt.sfn          = a_r.sfn;
    b_nxt.subframe     = a_r.subframe;
    b_nxt.symbol       = a_r.symbol;
    b_nxt.cp_ext       = a_r.cp_ext;
    b_nxt.cp_len       = a_cp_len;
    b_nxt.len          = a_len;
    b_nxt.ts           = a_r.ts;
    b_nxt.ts_end       = {1'b0, a_r.ts} + (TS_W + 1)'(a_len);
    b_nxt.dw           = a_r.cp_ext ? a_r.dw_ext : a_r.dw_norm;
    b_nxt.last_sym     = a_last_sym;
    b_nxt.next_dw_zero = a_r.next_cp_ext ? (a_r.dw_ext == '0) : (a_r.dw_norm == '0);
    b_nxt.sf_type      = a_r.sf_type;
    b_nxt.next_type    = a_r.next_type;
    b_nxt.en           = a_r.en;
    b_nxt.n_rb         = a_r.n_rb;
    b_nxt.fft_shift    = a_r.fft_shift;
    b_nxt.win_len      = a_r.win_len;
  end

  always_comb begin
    c_nxt.car          = b_r.car;
    c_nxt.t_start      = b_r.t_start;
    c_nxt.sfn          = b_r.sfn;
    c_nxt.subframe     = b_r.subframe;
    c_nxt.symbol       = b_r.symbol;
    c_nxt.cp_ext       = b_r.cp_ext;
    c_nxt.cp_len       = b_r.cp_len;
    c_nxt.len          = b_r.len;
    c_nxt.dw_rest      = LEN_W'(b_r.dw - b_r.ts);
    c_nxt.starts_in    = (b_r.ts < b_r.dw);
    c_nxt.whole_in     = (b_r.ts_end <= {1'b0, b_r.dw});
    c_nxt.next_in      = (b_r.ts_end < {1'b0, b_r.dw});
    c_nxt.last_sym     = b_r.last_sym;
    c_nxt.next_dw_zero = b_r.next_dw_zero;
    c_nxt.sf_type      = b_r.sf_type;
    c_nxt.next_type    = b_r.next_type;
    c_nxt.en           = b_r.en;
    c_nxt.n_rb         = b_r.n_rb;
    c_nxt.fft_shift    = b_r.fft_shift;
    c_nxt.win_len      = b_r.win_len;
  end

  // GATE AND LAST SYMBOL
  always_comb begin
    logic tx;
    logic next_tx;
    logic [LEN_W-1:0] gate;
    tx   = 1'b0;
    gate = '0;
    if (c_r.en) begin
      case (c_r.sf_type)
        CODE_DL: begin
          tx   = 1'b1;
          gate = c_r.len;
        end
        CODE_SPECIAL: begin
          tx   = c_r.starts_in;
          gate = !c_r.starts_in ? '0 : (c_r.whole_in ? c_r.len : c_r.dw_rest);
        end
        default: begin
        end
      endcase
    end

    if (c_r.last_sym) begin
      next_tx = (c_r.next_type == CODE_DL) || (c_r.next_type == CODE_SPECIAL && !c_r.next_dw_zero);
    end else begin
      next_tx = (c_r.sf_type == CODE_DL) || (c_r.sf_type == CODE_SPECIAL && c_r.next_in);
    end

    rec_nxt.car            = c_r.car;
    rec_nxt.sfn            = c_r.sfn;
    rec_nxt.subframe       = c_r.subframe;
    rec_nxt.symbol         = c_r.symbol;
    rec_nxt.cp_ext         = c_r.cp_ext;
    rec_nxt.cp_len         = c_r.cp_len;
    rec_nxt.t_start        = c_r.t_start;
    rec_nxt.tx             = tx;
    rec_nxt.gate_len       = gate;
    rec_nxt.last_tx        = tx && (gate != c_r.len || !next_tx);
    rec_nxt.first_of_frame = (c_r.subframe == 4'd0) && (c_r.symbol == 4'd0);
    rec_nxt.n_rb           = c_r.n_rb;
    rec_nxt.fft_shift      = c_r.fft_shift;
    rec_nxt.win_len        = c_r.win_len;
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ST_UNLOCKED;
      flush_cnt_r    <= '0;
      flush_r        <= 1'b0;
      out_time_r     <= '0;
      out_pos_r      <= '0;
      out_started_r  <= 1'b0;
      sf_pos_r       <= '0;
      out_sf_r       <= '0;
      out_sfn_r      <= '0;
      sof_r          <= 1'b0;
      frame_status_r <= '0;
      ahead_r        <= '0;
      pulse_pos_r    <= '0;
      pulse_err_r    <= 1'b0;
      commit_r       <= 1'b0;
      seq_r          <= '0;
      match1_r       <= 1'b0;
      a_valid_r      <= 1'b0;
      b_valid_r      <= 1'b0;
      c_valid_r      <= 1'b0;
      rec_valid_r    <= 1'b0;
    end else begin
      state_r <= state_nxt;
      flush_cnt_r <= flush_cnt_nxt;
      flush_r <= relock;
      out_time_r <= out_time_nxt;
      out_pos_r <= out_pos_nxt;
      out_started_r <= out_started_nxt;
      sf_pos_r <= sf_pos_nxt;
      out_sf_r <= out_sf_nxt;
      out_sfn_r <= out_sfn_nxt;
      sof_r <= locked_nxt && (out_pos_nxt == '0);
      frame_status_r <= (locked_nxt && out_started_nxt) ? {out_sf_nxt, out_sfn_nxt} : '0;
      ahead_r <= ahead_nxt;
      pulse_pos_r <= pulse_pos_nxt;
      pulse_err_r <= (state_r == ST_LOCKED) && (i_frame_pulse != (pulse_pos_r == '0));
      commit_r <= (state_r == ST_LOCKED) && !relock && (ahead_r == COMMIT_POS) && i_commit_req;
      seq_r <= seq_nxt;
      match1_r <= match[1] && !relock;
      a_valid_r <= a_load && !relock;
      b_valid_r <= a_valid_r && !relock;
      c_valid_r <= b_valid_r && !relock;
      rec_valid_r <= c_valid_r && !relock;
    end
  end

  // Datapath stages, qualified by their valid bits
  always_ff @(posedge i_clk) begin
    if (a_load) begin
      a_r <= a_nxt;
    end
    if (a_valid_r) begin
      b_r <= b_nxt;
    end
    if (b_valid_r) begin
      c_r <= c_nxt;
    end
    if (c_valid_r) begin
      rec_r <= rec_nxt;
    end
  end

  // OUTPUTS
  assign o_lock         = lock;
  assign o_locked       = (state_r == ST_LOCKED) || lock;
  assign o_flush        = flush_r;
  assign o_commit       = commit_r;
  assign o_out_time     = out_time_r;
  assign o_out_sof      = sof_r;
  assign o_frame_status = frame_status_r;
  assign o_rec_valid    = rec_valid_r;
  assign o_rec          = rec_r;

  always_comb begin
    o_evt           = '0;
    o_evt.pulse_err = pulse_err_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (REC_LAT + 1 < COMMIT_LEAD)
    else $fatal(1, "tba_timer: the frame bank must change before the first record reads it");
    assert (COMMIT_LEAD + 2 <= TIMER_LEAD)
    else $fatal(1, "tba_timer: the first commit point must follow the lock");
    assert (FLUSH_DRAIN > 2 + L_OUT + ANT_DELAY_CYC)
    else $fatal(1, "tba_timer: the relock drain is shorter than the back end");
  end

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r inside {ST_UNLOCKED, ST_LOCKED, ST_FLUSH});
  a_rec_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |-> o_locked);
  a_sof_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_sof |-> o_locked);
  a_commit_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |-> o_locked);
  a_drain_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_FLUSH) && (state_nxt != ST_FLUSH) |-> (flush_cnt_r == DRAIN_W'(FLUSH_DRAIN)));
  a_flush_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |=> !o_flush);
  a_lock_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock |=> !o_lock && o_locked);
  a_one_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(match[0] && match1_r));
  a_seq_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    a_valid_r |-> (a_r.symbol < 4'(SYM_PER_SF_NORM)) && (a_r.subframe < 4'(N_SUBFRAME)));
  a_seq_ts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_valid_r |-> (32'(a_r.ts) < SUBFRAME_TS));
  a_gate_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_valid |-> (o_rec.gate_len <= 12'(o_rec.cp_len) + 12'(NFFT)) && (o_rec.tx || o_rec.gate_len == '0));
`endif

endmodule
