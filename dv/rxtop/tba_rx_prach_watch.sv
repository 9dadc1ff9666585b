// PRACH job timing: last sequence beat to push, and push to the scheduler's offer.
module tba_rx_prach_watch
  import tba_pkg::*;
  import tba_rx_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_flush,
    input logic       i_lock,
    input rx_beat_t   i_beat,
    input logic       i_accept,       // the capture unit takes the record below
    input prach_rec_t i_rec,
    input logic       i_push,
    input rx_job_t    i_push_job,
    input logic       i_offer,        // the scheduler's output register holds a job
    input rx_job_t    i_offer_job,
    input logic       i_offer_ready,
    input logic       i_port_idle,    // nothing in the scheduler's output register or symbol queue
    input logic       i_sym_push,
    input logic       i_sym_tail
);
  localparam int SEQ_LONG = 24576;
  localparam int SEQ_SHORT = 4096;
  localparam longint LAST_LONG = 3600;  // last sequence beat to the stream's last job, formats 0 to 3
  localparam longint LAST_SHORT = 270;  // format 4
  localparam longint OFFER_MIN = 3;  // push to the earliest offer
  localparam int NONE = -1;

  function automatic int cp_of(int format);
    case (format)
      0: return 3168;
      1: return 21024;
      2: return 6240;
      3: return 21024;
      default: return 448;
    endcase
  endfunction

  function automatic int reps_of(int format);
    return (format == 2 || format == 3) ? 2 : 1;
  endfunction

  function automatic int seq_of(int format);
    return (format == 4) ? SEQ_SHORT : SEQ_LONG;
  endfunction

  // STREAM STATE
  longint cycle = 0;
  bit     counting  [N_STREAM];
  int     idx       [N_STREAM];
  int     format    [N_STREAM];
  int     cp_idx    [N_STREAM];
  bit     armed     [N_STREAM];
  bit     running   [N_STREAM];
  int     sample    [N_STREAM];
  longint last_beat [N_STREAM] [2];

  // JOBS IN FLIGHT
  typedef struct {
    int     stream;
    int     rep;
    longint push;
    bit     idle;    // port idle and no symbol job or tail from the push to the earliest offer
  } pushed_t;

  pushed_t pushed          [$];
  longint  push_lo         [5] [2];
  longint  push_hi         [5] [2];
  int      push_count      [5] [2];
  longint  offer_lo = 0;
  longint  offer_hi = 0;
  int      offer_count = 0;
  longint  idle_lo = 0;
  longint  idle_hi = 0;
  int      idle_count = 0;
  int      errors = 0;
  bit      held = 1'b0;

  initial begin
    foreach (push_count[f, r]) push_count[f][r] = 0;
  end

  function automatic void error(string msg);
    errors++;
    if (errors <= 20) $error("PRACH watch: %s", msg);
  endfunction

  function automatic void note_push(int fmt, bit last_rep, longint latency);
    if (push_count[fmt][last_rep] == 0 || latency < push_lo[fmt][last_rep])
      push_lo[fmt][last_rep] = latency;
    if (push_count[fmt][last_rep] == 0 || latency > push_hi[fmt][last_rep])
      push_hi[fmt][last_rep] = latency;
    push_count[fmt][last_rep]++;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n !== 1'b1 || i_flush === 1'b1 || i_lock === 1'b1) begin
      for (int s = 0; s < N_STREAM; s++) begin
        armed[s]   = 1'b0;
        running[s] = 1'b0;
        if (i_rst_n !== 1'b1 || i_lock === 1'b1) counting[s] = 1'b0;
      end
      pushed.delete();
    end

    // Beats: the frame index runs through a flush, and a lock restarts it
    if (i_rst_n === 1'b1 && i_beat.valid) begin
      automatic int s = int'(i_beat.stream);
      if (!i_beat.aligned) begin
        counting[s] = 1'b0;
      end else if (i_beat.sof) begin
        counting[s] = 1'b1;
        idx[s]      = 0;
      end else if (counting[s]) begin
        idx[s]++;
      end
    end

    if (i_rst_n === 1'b1 && i_flush !== 1'b1) begin
      // Records
      if (i_accept) begin
        for (int a = 0; a < N_ANT; a++) begin
          automatic int s = 2 * a + int'(i_rec.car);
          format[s]       = int'(i_rec.cfg.format);
          cp_idx[s]       = int'(i_rec.seq_start) - cp_of(format[s]);
          armed[s]        = 1'b1;
          running[s]      = 1'b0;
          last_beat[s][0] = NONE;
          last_beat[s][1] = NONE;
        end
      end

      // Occasion samples
      if (i_beat.valid) begin
        automatic int s = int'(i_beat.stream);
        if (counting[s] && armed[s] && idx[s] == cp_idx[s]) begin
          armed[s]   = 1'b0;
          running[s] = 1'b1;
          sample[s]  = 0;
        end
        if (running[s]) begin
          for (int r = 0; r < reps_of(format[s]); r++) begin
            if (sample[s] == cp_of(format[s]) + (r + 1) * seq_of(format[s]) - 1) begin
              last_beat[s][r] = cycle;
            end
          end
          sample[s]++;
        end
      end

      // Pushes
      if (i_push) begin
        automatic int s = int'(i_push_job.stream);
        automatic int r = int'(i_push_job.symbol);
        automatic bit last_rep;
        automatic longint latency;
        if (r > 1 || last_beat[s][r] == NONE) begin
          error($sformatf(
                "cycle %0d: stream %0d repetition %0d pushed before its last sequence beat",
                cycle,
                s,
                r
                ));
        end else begin
          last_rep = (r == reps_of(format[s]) - 1);
          latency  = cycle - last_beat[s][r];
          note_push(format[s], last_rep, latency);
          if (last_rep && latency > ((format[s] == 4) ? LAST_SHORT : LAST_LONG)) begin
            error($sformatf(
                  "cycle %0d: stream %0d format %0d job pushed %0d cycles after its last sequence beat",
                  cycle,
                  s,
                  format[s],
                  latency
                  ));
          end
          if (last_rep) running[s] = 1'b0;
        end
        pushed.push_back('{stream: s, rep: r, push: cycle, idle: 1'b1});
      end

      // Offers
      foreach (pushed[k]) begin
        if (cycle - pushed[k].push < OFFER_MIN && (!i_port_idle || i_sym_push || i_sym_tail)) begin
          pushed[k].idle = 1'b0;
        end
      end
      if (i_offer && !held && i_offer_job.prach) begin
        automatic int found = NONE;
        foreach (pushed[k]) begin
          if (found == NONE && pushed[k].stream == int'(i_offer_job.stream) &&
              pushed[k].rep == int'(i_offer_job.symbol)) begin
            found = k;
          end
        end
        if (found == NONE) begin
          error(
              $sformatf(
              "cycle %0d: PRACH job of stream %0d offered without a push", cycle, i_offer_job.stream
              ));
        end else begin
          automatic longint delay = cycle - pushed[found].push;
          if (delay < OFFER_MIN) begin
            error($sformatf("cycle %0d: PRACH job offered %0d cycles after its push", cycle, delay
                  ));
          end
          if (offer_count == 0 || delay < offer_lo) offer_lo = delay;
          if (offer_count == 0 || delay > offer_hi) offer_hi = delay;
          offer_count++;
          if (pushed[found].idle && found == 0) begin
            if (idle_count == 0 || delay < idle_lo) idle_lo = delay;
            if (idle_count == 0 || delay > idle_hi) idle_hi = delay;
            idle_count++;
          end
          pushed.delete(found);
        end
      end
    end
    held  <= i_rst_n === 1'b1 && i_offer === 1'b1 && i_offer_ready !== 1'b1;
    cycle <= cycle + 1;
  end

  final begin
    for (int f = 0; f < 5; f++) begin
      for (int last_rep = 0; last_rep < 2; last_rep++) begin
        if (push_count[f][last_rep] > 0) begin
          $display(
              "PRACH watch: format %0d %s repetition, %0d jobs pushed %0d to %0d cycles after the last sequence beat",
              f, last_rep ? "last" : "first", push_count[f][last_rep], push_lo[f][last_rep],
              push_hi[f][last_rep]);
        end
      end
    end
    if (offer_count > 0) begin
      $display(
          "PRACH watch: %0d PRACH jobs offered %0d to %0d cycles after their push, %0d of them with the port idle: %0d to %0d",
          offer_count, offer_lo, offer_hi, idle_count, idle_lo, idle_hi);
    end
  end
endmodule

bind tba_rx_top tba_rx_prach_watch u_prach_watch (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (flushing),
    .i_lock       (lock),
    .i_beat       (ddc_beat),
    .i_accept     (u_prach.accept),
    .i_rec        (u_prach.occ_r),
    .i_push       (prach_job_valid),
    .i_push_job   (prach_job),
    .i_offer      (fft_job_valid),
    .i_offer_job  (fft_job),
    .i_offer_ready(fft_job_ready),
    .i_port_idle  (!u_sched.out_valid_r && (u_sched.sym_count == '0)),
    .i_sym_push   (win_job_valid),
    .i_sym_tail   (sym_tail)
);
