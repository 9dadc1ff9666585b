// Bin packer: reads each finished job's wanted bins from the pool, frees its pages and sends blocks of beats.
module tba_rxpack
  import tba_pkg::*;
  import tba_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // finished jobs from tba_rxfft
    input  logic    i_done_valid,
    input  rx_job_t i_done,
    output logic    o_done_ready,

    // pool read port, data POOL_RD_LAT cycles after the request
    output logic                    o_rd_en,
    output logic    [RX_PAGE_W-1:0] o_rd_page,
    output logic    [          7:0] o_rd_addr,
    input  logic                    i_rd_valid,
    input  cplx16_t                 i_rd_data,

    output logic                 o_free_valid,
    output logic [RX_PAGE_W-1:0] o_free_page,

    // blocks and their beats to tba_rxdma
    output logic                     o_blk_valid,
    output rx_blk_t                  o_blk,
    input  logic                     i_blk_ready,
    output logic                     o_beat_valid,
    output logic    [AXI_DATA_W-1:0] o_beat_data,
    output logic                     o_beat_sat,    // with a block's last beat
    input  logic                     i_beat_ready,

    output logic    o_busy,
    output rx_evt_t o_evt
);

  localparam int unsigned FIFO_DEPTH = 32;
  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH) + 1;
  localparam int unsigned POS_W = NFFT_W;
  localparam int unsigned BINS_W = NFFT_W;
  localparam logic [12:0] PRACH_LONG_BEATS = 13'((4 * PRACH_BINS_LONG + BEAT_BYTES - 1) / BEAT_BYTES);
  localparam logic [12:0] PRACH_SHORT_BEATS = 13'((4 * PRACH_BINS_SHORT + BEAT_BYTES - 1) / BEAT_BYTES);
  localparam logic [2:0] PRACH_FORMAT_SHORT = 3'd4;

  typedef enum logic {
    PK_IDLE = 1'b0,
    PK_READ = 1'b1
  } pk_state_e;

  // JOB INTAKE
  // A job is taken once the previous one has read its last bin and its block
  // has been taken, so one block register is enough.
  pk_state_e                  state_r;
  logic                       done_ready_r;
  logic                       take;
  rx_page_list_t              pages_r;
  logic                       blk_valid_r;
  rx_blk_t                    blk_r;
  logic                       job_prach;
  logic                       job_short;
  logic          [  RB_W+3:0] six_n;
  logic          [  RB_W+3:0] seven_n;
  logic          [  RB_W+3:0] seven_n_up;
  logic          [BINS_W-1:0] job_bins;
  logic          [      12:0] beats;

  // The reset gate of the ready output is left out here, off the reset's
  // fanout. A take in a reset cycle only loads registers that an idle packer
  // ignores.
  assign take = i_done_valid && done_ready_r;
  assign job_prach = i_done.prach;
  assign job_short = (i_done.n_rb[2:0] == PRACH_FORMAT_SHORT);
  assign six_n = ((RB_W + 4)'(i_done.n_rb) << 2) + ((RB_W + 4)'(i_done.n_rb) << 1);
  assign seven_n = ((RB_W + 4)'(i_done.n_rb) << 3) - (RB_W + 4)'(i_done.n_rb);
  assign seven_n_up = seven_n + (RB_W + 4)'(3);

  // The FFT leaves the wanted bins at positions 0 upwards, in sending order
  always_comb begin
    if (job_prach) begin
      job_bins = job_short ? BINS_W'(PRACH_BINS_SHORT) : BINS_W'(PRACH_BINS_LONG);
      beats    = job_short ? PRACH_SHORT_BEATS : PRACH_LONG_BEATS;
    end else begin
      job_bins = BINS_W'(six_n) << 1;
      beats    = i_done.comp ? 13'(seven_n_up >> 2) : 13'(six_n >> 1);
    end
    if (i_done.lost) beats = '0;
  end

  // READ SEQUENCER
  logic [   POS_W-1:0] pos_r;
  logic [  BINS_W-1:0] left_r;
  logic                comp_r;
  logic [         3:0] rb_bin_r;  // bin inside the RB, compressed jobs
  logic [         1:0] rb_mod_r;  // RB index modulo 4
  logic                rb_pad_r;  // the last RB also carries a zero-padded beat
  logic [         1:0] word_mod_r;
  logic [CREDIT_W-1:0] credit_r;
  logic [         1:0] need;
  logic                rd_go;
  logic                rd_last;
  logic [         2:0] rd_page_idx;
  logic                beat_pop;

  // Beats a read commits to the write FIFO: one per four bins uncompressed,
  // and for compressed data the beats each RB completes (1, 2, 2, 2 for RBs
  // 0 to 3 modulo 4) at its first bin, with the padded beat on the last RB.
  always_comb begin
    if (comp_r) begin
      need = '0;
      if (rb_bin_r == 4'd0) begin
        need = (rb_mod_r == 2'd0) ? 2'd1 : 2'd2;
        if ((left_r == BINS_W'(SC_PER_RB)) && rb_pad_r) need = need + 2'd1;
      end
    end else begin
      need = (word_mod_r == 2'd0) ? 2'd1 : 2'd0;
    end
  end

  assign beat_pop    = o_beat_valid && i_beat_ready;
  assign rd_go       = (state_r == PK_READ) && (left_r != '0) && (credit_r >= CREDIT_W'(need));
  assign rd_last     = (left_r == BINS_W'(1));
  assign rd_page_idx = pos_r[POS_W-1:8];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(FIFO_DEPTH);
    end else begin
      credit_r <= credit_r - (rd_go ? CREDIT_W'(need) : '0) + CREDIT_W'(beat_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r      <= '0;
      left_r     <= '0;
      comp_r     <= 1'b0;
      rb_bin_r   <= '0;
      rb_mod_r   <= '0;
      rb_pad_r   <= 1'b0;
      word_mod_r <= '0;
    end else if (take) begin
      pos_r      <= '0;
      left_r     <= i_done.lost ? '0 : job_bins;
      comp_r     <= i_done.comp && !job_prach;
      rb_bin_r   <= '0;
      rb_mod_r   <= '0;
      rb_pad_r   <= (i_done.n_rb[1:0] != 2'd0);
      word_mod_r <= '0;
    end else if (rd_go) begin
      pos_r      <= pos_r + 1'b1;
      left_r     <= left_r - 1'b1;
      rb_bin_r   <= (rb_bin_r == 4'(SC_PER_RB - 1)) ? '0 : rb_bin_r + 1'b1;
      word_mod_r <= word_mod_r + 1'b1;
      if (rb_bin_r == 4'(SC_PER_RB - 1)) rb_mod_r <= rb_mod_r + 1'b1;
    end
  end

  logic                 rd_en_r;
  logic [RX_PAGE_W-1:0] rd_page_r;
  logic [          7:0] rd_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en_r <= 1'b0;
    end else begin
      rd_en_r <= rd_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_go) begin
      rd_page_r <= pages_r[rd_page_idx];
      rd_addr_r <= pos_r[7:0];
    end
  end

  assign o_rd_en   = rd_en_r && i_rst_n;
  assign o_rd_page = rd_page_r;
  assign o_rd_addr = rd_addr_r;

  // READ TAGS, matched to the pool latency
  logic [POOL_RD_LAT:0] tag_valid_r;
  logic [POOL_RD_LAT:0] tag_last_r;
  logic [POOL_RD_LAT:0] tag_comp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[POOL_RD_LAT-1:0], rd_go};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_last_r <= {tag_last_r[POOL_RD_LAT-1:0], rd_last};
    tag_comp_r <= {tag_comp_r[POOL_RD_LAT-1:0], comp_r};
  end

  // PAGE FREES
  // Pages are read in order, so each goes back after its last word or the
  // job's last bin. The FFT has returned the pages the packer does not read.
  logic                 page_end;
  logic                 free_valid_r;
  logic [RX_PAGE_W-1:0] free_page_r;

  assign page_end = rd_go && ((pos_r[7:0] == 8'hFF) || rd_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
    end else begin
      free_valid_r <= page_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (page_end) free_page_r <= pages_r[rd_page_idx];
  end

  assign o_free_valid = free_valid_r && i_rst_n;
  assign o_free_page  = free_page_r;

  // JOB STATE
  pk_state_e state_nxt;
  logic      blk_valid_nxt;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      PK_IDLE: if (take) state_nxt = i_done.lost ? PK_IDLE : PK_READ;
      default: if (rd_go && rd_last) state_nxt = PK_IDLE;
    endcase
    blk_valid_nxt = take || (blk_valid_r && !i_blk_ready);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= PK_IDLE;
      done_ready_r <= 1'b1;
      blk_valid_r  <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      done_ready_r <= (state_nxt == PK_IDLE) && !blk_valid_nxt;
      blk_valid_r  <= blk_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      pages_r     <= i_done.pages;
      blk_r.job   <= i_done;
      blk_r.beats <= beats;
    end
  end

  // Ready and valid outputs are gated with the reset to be low in its first cycle too.
  assign o_done_ready = done_ready_r && i_rst_n;
  assign o_blk_valid  = blk_valid_r && i_rst_n;
  assign o_blk        = blk_r;

  // COMPRESSION AND BYTE PACKING
  logic                  pk_valid;
  logic [AXI_DATA_W-1:0] pk_beat;
  logic                  pk_last;
  logic                  pk_sat;
  logic                  sat_evt;
  logic                  comp_busy;

  tba_rxpack_comp u_comp (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_rd_valid),
      .i_bin    (i_rd_data),
      .i_last   (tag_last_r[POOL_RD_LAT]),
      .i_comp   (tag_comp_r[POOL_RD_LAT]),
      .o_valid  (pk_valid),
      .o_beat   (pk_beat),
      .o_last   (pk_last),
      .o_sat    (pk_sat),
      .o_sat_evt(sat_evt),
      .o_busy   (comp_busy)
  );

  // WRITE FIFO
  logic [CREDIT_W-1:0] fifo_level;
  logic                fifo_valid;
  logic [AXI_DATA_W:0] fifo_data;

  tba_rxpack_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(AXI_DATA_W + 1)
  ) u_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_push  (pk_valid),
      .i_data  ({pk_last && pk_sat, pk_beat}),
      .i_commit(1'b1),
      .i_drop  (1'b0),
      .o_level (fifo_level),
      .o_valid (fifo_valid),
      .o_data  (fifo_data),
      .i_ready (i_beat_ready)
  );

  assign o_beat_valid = fifo_valid && i_rst_n;
  assign o_beat_data  = fifo_data[AXI_DATA_W-1:0];
  assign o_beat_sat   = fifo_data[AXI_DATA_W];

  // EVENTS AND BUSY
  always_comb begin
    o_evt          = '0;
    o_evt.sat_pack = sat_evt;
  end

  assign o_busy = (state_r != PK_IDLE) || blk_valid_r || (tag_valid_r != '0) || comp_busy ||
                  fifo_valid || (fifo_level != '0) || free_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rd_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid == tag_valid_r[POOL_RD_LAT])
  else $error("tba_rxpack: pool data out of step with the reads");

  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (32'(credit_r) + 32'(fifo_level)) <= FIFO_DEPTH)
  else $error("tba_rxpack: write FIFO credit lost");

  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pk_valid |-> (32'(fifo_level) < FIFO_DEPTH) || (o_beat_valid && i_beat_ready))
  else $error("tba_rxpack: beat without room in the write FIFO");

  a_blk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_blk_valid && !i_blk_ready) |=> o_blk_valid && $stable(
      o_blk
  ))
  else $error("tba_rxpack: block changed before its handshake");

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_beat_valid && !i_beat_ready) |=> o_beat_valid && $stable(
      o_beat_data
  ))
  else $error("tba_rxpack: beat changed before its handshake");

  // Page slots freed since the job was taken, and the slots it reads
  logic [PAGES_PER_SYM-1:0] freed_r;
  logic [PAGES_PER_SYM-1:0] read_pages_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_r      <= '0;
      read_pages_r <= '0;
    end else if (take) begin
      freed_r      <= '0;
      read_pages_r <= i_done.lost ? '0 : PAGES_PER_SYM'((1 << ((32'(job_bins) + 255) / 256)) - 1);
    end else if (page_end) begin
      freed_r[rd_page_idx] <= 1'b1;
    end
  end

  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) page_end |-> !freed_r[rd_page_idx])
  else $error("tba_rxpack: page slot %0d freed twice", rd_page_idx);

  a_read_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_go |-> read_pages_r[rd_page_idx])
  else $error("tba_rxpack: read of page slot %0d, which the FFT returned", rd_page_idx);

  a_all_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> (freed_r == read_pages_r))
  else $error("tba_rxpack: job taken before the last one freed every page");

  a_job_rb_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (take && !i_done.prach && !i_done.lost) |->
                   (i_done.n_rb >= RB_W'(6)) && (i_done.n_rb <= RB_W'(MAX_RB)))
  else $error("tba_rxpack: symbol job with %0d RBs", i_done.n_rb);

  a_prach_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (take && i_done.prach) |-> (i_done.n_rb[2:0] <= PRACH_FORMAT_SHORT))
  else $error("tba_rxpack: PRACH job of format %0d", i_done.n_rb[2:0]);
`endif

endmodule
