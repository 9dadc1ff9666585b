`timescale 1ns / 1ps

module tb_fh_chain;
  import tba_pkg::*;
  import tba_fh_pkg::*;

  localparam int WATCHDOG = 400000;
  localparam int STREAM_FIFO_DEPTH = 32;
  localparam int N_SYM_RUN = N_SEQ;  // symbols per carrier, one per table entry
  localparam int SLOT_FREE_LAG = 2;  // cycles from a grid done to the IFFT's read

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  int n_errors = 0;

  function automatic void fail(string msg);
    n_errors++;
    if (n_errors <= 40) $error("tb_fh_chain [%0d] %s", cycle, msg);
  endfunction

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "tb_fh_chain: watchdog expired");
  end

  // DUT: THE CORE SIDE OF THE INGRESS, WIRED AS IN TBA_FH_TOP
  logic                            beat_valid;
  fh_beat_t                        beat;
  logic                            beat_ready;
  fh_cfg_t                         fh_cfg;
  cfg_t                            cfg;
  logic                            hdr_valid;
  fh_hdr_t                         hdr;
  logic                            hdr_res_valid;
  fh_hdr_res_t                     hdr_res;
  logic                            prb_valid;
  fh_prb_t                         prb;
  logic                            prb_ready;
  logic                            claim_valid;
  fh_claim_t                       claim;
  logic                            claim_ready;
  logic                            claim_write;
  logic                            prb_pend;
  logic                            grid_wvalid;
  grid_beat_t                      grid_wbeat;
  logic                            grid_wready;
  fh_evt_t                         parse_evt;
  fh_evt_t                         sym_evt;
  logic                            parse_busy;
  logic                            prb_busy;
  logic                            sym_busy;
  cyc_t                            out_time = '0;
  logic                            sym_valid = 1'b0;
  dma_sym_t                        sym = '0;
  logic                            sym_ready;
  logic                            desc_res_valid;
  desc_res_t                       desc_res;
  logic                            grid_done_valid;
  job_id_t                         grid_done;
  logic                            grid_err_valid;
  job_id_t                         grid_err;
  logic [N_STREAM-1:0]             slot_free = '0;
  logic [N_STREAM-1:0][MAX_RB-1:0] rb_written;

  tba_fh_parse u_parse (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid        (beat_valid),
      .i_beat         (beat),
      .o_ready        (beat_ready),
      .i_fh_cfg       (fh_cfg),
      .i_eaxc_wr      ('0),
      .i_flush        (1'b0),
      .o_hdr_valid    (hdr_valid),
      .o_hdr          (hdr),
      .i_hdr_res_valid(hdr_res_valid),
      .i_hdr_res      (hdr_res),
      .o_prb_valid    (prb_valid),
      .o_prb          (prb),
      .i_prb_ready    (prb_ready),
      .o_evt          (parse_evt),
      .o_busy         (parse_busy)
  );

  tba_fh_prb u_prb (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_prb_valid  (prb_valid),
      .i_prb        (prb),
      .o_prb_ready  (prb_ready),
      .i_flush      (1'b0),
      .o_claim_valid(claim_valid),
      .o_claim      (claim),
      .i_claim_ready(claim_ready),
      .i_claim_write(claim_write),
      .o_wr_pend    (prb_pend),
      .o_grid_wvalid(grid_wvalid),
      .o_grid_wbeat (grid_wbeat),
      .i_grid_wready(grid_wready),
      .o_busy       (prb_busy)
  );

  tba_fh_sym u_sym (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_out_time       (out_time),
      .i_flush          (1'b0),
      .i_cfg            (cfg),
      .i_sym_valid      (sym_valid),
      .i_sym            (sym),
      .o_sym_ready      (sym_ready),
      .o_desc_res_valid (desc_res_valid),
      .o_desc_res       (desc_res),
      .o_grid_done_valid(grid_done_valid),
      .o_grid_done      (grid_done),
      .o_grid_err_valid (grid_err_valid),
      .o_grid_err       (grid_err),
      .i_job_zero_valid (1'b0),
      .i_job_zero       ('0),
      .i_slot_free      (slot_free),
      .o_rb_written     (rb_written),
      .i_hdr_valid      (hdr_valid),
      .i_hdr            (hdr),
      .o_hdr_res_valid  (hdr_res_valid),
      .o_hdr_res        (hdr_res),
      .i_claim_valid    (claim_valid),
      .i_claim          (claim),
      .o_claim_ready    (claim_ready),
      .o_claim_write    (claim_write),
      .i_prb_pend       (prb_pend),
      .o_evt            (sym_evt),
      .o_busy           (sym_busy)
  );

  always @(posedge clk) out_time <= out_time + 1'b1;

  // GRID STORE: the write port holds at most one beat in six
  int grid_stall_pct = 0;
  int grid_phase = 0;

  always @(negedge clk) begin
    grid_phase = (grid_phase + 1) % 6;
    grid_wready = !((grid_stall_pct > 0) && (grid_phase == 0) && ($urandom_range(0, 99) < grid_stall_pct));
  end

  // The IFFT reads a grid soon after its grid done, which frees the slot
  longint free_at[N_STREAM];

  initial foreach (free_at[s]) free_at[s] = -1;

  always @(negedge clk) begin
    for (int s = 0; s < N_STREAM; s++) slot_free[s] = (free_at[s] == cycle);
  end

  // FRAMES
  // Minimum frames of one BFP PRB each with udCompHdr, 60 bytes untagged.
  // Stream s sends RB r of its symbol q in frame number (q * 100 + r) * 8 + s,
  // so a symbol's last frame comes 8 frames before the stream's next symbol.
  int       n_frames;
  bit [7:0] seq_tx[N_STREAM];

  function automatic void frame_bytes(int s, int q, int rb, ref byte unsigned b[$]);
    bit [15:0] pc;
    b = {};
    pc = 16'h1000 + 16'(s);
    repeat (6) b.push_back(8'h02);
    repeat (6) b.push_back(8'(s));
    b.push_back(ETH_TYPE_ECPRI[15:8]);
    b.push_back(ETH_TYPE_ECPRI[7:0]);
    b.push_back({ECPRI_REVISION, 4'h0});
    b.push_back(ECPRI_MSG_IQ);
    b.push_back(8'h00);
    b.push_back(8'(MIN_FRAME_BYTES - ETH_HDR_BYTES - ECPRI_HDR_BYTES));
    b.push_back(pc[15:8]);
    b.push_back(pc[7:0]);
    b.push_back(seq_tx[s]);
    b.push_back(8'h80);
    b.push_back({1'b1, ORAN_PAYLOAD_VERSION, 4'h0});
    b.push_back(8'h00);  // frameId of SFN 0
    b.push_back(8'h00);  // subframe 0, slot 0
    b.push_back(8'(q));  // symbolId
    b.push_back(8'h00);
    b.push_back(8'h00);
    b.push_back(8'(rb));
    b.push_back(8'd1);
    b.push_back({UD_WIDTH_BFP, UD_METH_BFP});
    b.push_back(8'h00);
    b.push_back(8'($urandom_range(0, BFP_EXP_MAX)));
    repeat (PRB_BYTES_BFP - 1) b.push_back(8'($urandom()));
    seq_tx[s]++;
  endfunction

  // STREAM FIFO MODEL
  // Entries arrive on a fixed schedule whatever the ready, as in tb_fh_parse:
  // a frame's entries one per cycle, then idle for the rest of its time on
  // the line at 402.84 MHz (122 tenths of a cycle for 60 bytes and the gap).
  fh_beat_t fifo[$];
  int       fifo_peak = 0;
  bit       fifo_over = 1'b0;
  bit       service = 1'b0;
  longint   sof_first = -1;
  longint   sof_last = -1;
  int       sof_taken = 0;

  assign beat_valid = rst_n && (fifo.size() > 0);
  assign beat = (fifo.size() > 0) ? fifo[0] : '0;

  // The handshake is sampled at the edge and the entry leaves the queue at
  // the next falling edge, so the parser never sees the queue move under it
  bit taken_r = 1'b0;

  always @(posedge clk) taken_r <= beat_valid && beat_ready;

  always @(negedge clk) begin
    if (taken_r) begin
      if (fifo[0].sof) begin
        if (sof_first < 0) sof_first = cycle;
        sof_last = cycle;
        sof_taken++;
      end
      void'(fifo.pop_front());
    end
  end

  always @(negedge clk) begin
    if (fifo.size() > fifo_peak) fifo_peak = fifo.size();
    if (!service && fifo.size() > STREAM_FIFO_DEPTH && !fifo_over) begin
      fifo_over = 1'b1;
      fail($sformatf("stream FIFO over %0d entries", STREAM_FIFO_DEPTH));
    end
  end

  function automatic void beats_of(const ref byte unsigned b[$], ref fh_beat_t beats[$]);
    int nb;
    nb = (b.size() + 7) / 8;
    beats = {};
    for (int i = 0; i < nb; i++) begin
      fh_beat_t bt;
      bt = '0;
      bt.sof = (i == 0);
      bt.last = (i == nb - 1);
      for (int k = 0; k < 8; k++) begin
        if (8 * i + k < b.size()) begin
          bt.data[8*k+:8] = b[8*i+k];
          bt.keep[k] = 1'b1;
        end
      end
      beats.push_back(bt);
    end
  endfunction

  // SCOREBOARD
  int n_counted[N_FH_CNT];
  int n_done = 0;
  int rb_seen[N_STREAM][MAX_RB];
  int beats_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < N_FH_CNT; k++) begin
        if (parse_evt[k]) n_counted[k]++;
        if (sym_evt[k]) n_counted[k]++;
      end
      if (grid_done_valid) begin
        n_done++;
        if (rb_written[grid_done.stream] != '1)
          fail($sformatf("grid done of stream %0d seq %0d with RBs not written", grid_done.stream, grid_done.seq));
        free_at[grid_done.stream] = cycle + SLOT_FREE_LAG;
      end
      if (grid_err_valid) fail($sformatf("grid error of stream %0d seq %0d", grid_err.stream, grid_err.seq));
      if (grid_wvalid && grid_wready) begin
        beats_seen++;
        if (grid_wbeat.beat == 2'd2) rb_seen[grid_wbeat.slot][grid_wbeat.rb]++;
      end
      if (hdr_res_valid && hdr_res.verdict != VERDICT_ON_TIME)
        fail($sformatf("verdict %s for stream %0d", hdr_res.verdict.name(), hdr.stream));
    end
  end

  // SYMBOLS: every table entry of both carriers, far from their seals
  task automatic send_symbols();
    for (int q = 0; q < N_SYM_RUN; q++) begin
      for (int c = 0; c < N_CAR; c++) begin
        @(negedge clk);
        sym_valid = 1'b1;
        sym = '0;
        sym.car = c[0];
        sym.seq = SEQ_W'(q);
        sym.symbol = 4'(q);
        sym.n_rb = RB_W'(MAX_RB);
        sym.t_start = cyc_t'(2_000_000 + 50_000 * q + 100 * c);
        @(posedge clk);
        while (!sym_ready) @(posedge clk);
      end
    end
    @(negedge clk);
    sym_valid = 1'b0;
  endtask

  // MAIN
  initial begin
    longint line_sum;
    longint line_acc;
    int     frames_run;
    if (!$value$plusargs("frames=%d", frames_run)) frames_run = N_SYM_RUN * MAX_RB * N_STREAM;
    void'($value$plusargs("grid_stall_pct=%d", grid_stall_pct));
    service = $test$plusargs("service");
    if (frames_run > N_SYM_RUN * MAX_RB * N_STREAM) frames_run = N_SYM_RUN * MAX_RB * N_STREAM;
    n_frames = frames_run;

    cfg = '0;
    cfg.car_en = '1;
    for (int c = 0; c < N_CAR; c++) cfg.n_rb[c] = RB_W'(MAX_RB);
    fh_cfg = '0;
    fh_cfg.enable = 1'b1;
    fh_cfg.comp_hdr = 1'b1;
    fh_cfg.comp_width = UD_WIDTH_BFP;
    fh_cfg.comp_meth = UD_METH_BFP;
    fh_cfg.eaxc_mask = 16'hFFFF;
    fh_cfg.eaxc_valid = '1;
    for (int s = 0; s < N_STREAM; s++) fh_cfg.eaxc[s] = 16'h1000 + 16'(s);

    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    send_symbols();
    repeat (16) @(negedge clk);

    line_sum = 0;
    line_acc = 0;
    for (int n = 0; n < n_frames; n++) begin
      byte unsigned b[$];
      fh_beat_t     beats[$];
      int           s;
      int           rb;
      int           q;
      s = n % N_STREAM;
      rb = (n / N_STREAM) % MAX_RB;
      q = n / (N_STREAM * MAX_RB);
      frame_bytes(s, q, rb, b);
      beats_of(b, beats);
      line_sum += 122;
      if (service) begin
        foreach (beats[i]) fifo.push_back(beats[i]);
      end else begin
        int cyc;
        cyc = int'(line_sum / 10 - line_acc / 10);
        foreach (beats[i]) begin
          @(negedge clk);
          fifo.push_back(beats[i]);
        end
        repeat (cyc - beats.size()) @(negedge clk);
      end
      line_acc = line_sum;
    end
    while (fifo.size() > 0) @(negedge clk);
    repeat (200) @(negedge clk);

    // CHECKS
    if (n_counted[FH_CNT_RECEIVED] != n_frames) fail($sformatf("FH_RECEIVED %0d for %0d frames", n_counted[FH_CNT_RECEIVED], n_frames));
    if (n_counted[FH_CNT_ON_TIME] != n_frames) fail($sformatf("FH_ON_TIME %0d for %0d frames", n_counted[FH_CNT_ON_TIME], n_frames));
    for (int k = FH_CNT_EARLY; k < N_FH_CNT; k++) begin
      fh_cnt_e e;
      e = fh_cnt_e'(k);
      if (n_counted[k] != 0) fail($sformatf("%s counted %0d", e.name(), n_counted[k]));
    end
    if (beats_seen != 3 * n_frames) fail($sformatf("%0d grid beats for %0d PRBs", beats_seen, n_frames));
    for (int s = 0; s < N_STREAM; s++) begin
      for (int rb = 0; rb < MAX_RB; rb++) begin
        int want;
        want = 0;
        for (int n = s; n < n_frames; n += N_STREAM) if ((n / N_STREAM) % MAX_RB == rb) want++;
        if (rb_seen[s][rb] != want) fail($sformatf("stream %0d RB %0d written %0d times, expected %0d", s, rb, rb_seen[s][rb], want));
      end
    end
    if (n_done != N_STREAM * (n_frames / (N_STREAM * MAX_RB)))
      fail($sformatf("%0d grid done reports, expected %0d", n_done, N_STREAM * (n_frames / (N_STREAM * MAX_RB))));
    if (parse_busy || prb_busy) fail("parser or PRB unit busy at the end");

    $display("tb_fh_chain: %0d frames, %0d grid done, stream FIFO peak %0d entries", n_frames, n_done, fifo_peak);
    if (sof_taken > 1) begin
      real per_frame;
      per_frame = real'(sof_last - sof_first) / real'(sof_taken - 1);
      $display("tb_fh_chain: %0.2f core cycles per frame from start to start, 12.20 on the line", per_frame);
      if (service && per_frame > 12.2)
        fail($sformatf("core side takes %0.2f cycles per minimum frame, the line brings one every 12.20", per_frame));
    end
    if (n_errors == 0) $display("RESULT: PASS");
    else $fatal(1, "tb_fh_chain: %0d errors", n_errors);
    $finish;
  end

endmodule
