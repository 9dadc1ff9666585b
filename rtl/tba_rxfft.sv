// Forward FFT of receive windows and PRACH sequences, the packed bins written back into the pool.
module tba_rxfft
  import tba_pkg::*;
  import tba_rx_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_job_valid,
    input  rx_job_t                 i_job,
    output logic                    o_job_ready,
    output logic                    o_rd_en,
    output logic    [RX_PAGE_W-1:0] o_rd_page,
    output logic    [          7:0] o_rd_addr,
    input  logic                    i_rd_valid,
    input  cplx16_t                 i_rd_data,
    output logic                    o_wr_en,
    output logic    [RX_PAGE_W-1:0] o_wr_page,
    output logic    [          7:0] o_wr_addr,
    output cplx16_t                 o_wr_data,
    output logic                    o_done_valid,
    output rx_job_t                 o_done,
    input  logic                    i_done_ready,
    output logic                    o_ret_valid,
    output logic    [RX_PAGE_W-1:0] o_ret_page,
    input  logic                    i_ret_ready,
    output logic                    o_busy,
    output rx_evt_t                 o_evt
);

  localparam int unsigned QUEUE_DEPTH = N_SEQ;  // the entry is the seq field of the IFFT job id
  localparam int unsigned QUEUE_W = SEQ_W;
  localparam int unsigned COUNT_W = QUEUE_W + 1;
  localparam int unsigned PAGE_IDX_W = $clog2(PAGES_PER_SYM);
  localparam logic [NFFT_W-1:0] LAST_SAMPLE = '1;
  localparam logic [NFFT_W-1:0] LAST_PRACH = NFFT_W'(PRACH_PAGES * PAGE_WORDS - 1);
  localparam int unsigned OFFSET_W = NFFT_W - 1;
  localparam logic [OFFSET_W-1:0] PRACH_HALF_LONG = OFFSET_W'((PRACH_BINS_LONG - 1) / 2);
  localparam logic [OFFSET_W-1:0] PRACH_HALF_SHORT = OFFSET_W'((PRACH_BINS_SHORT - 1) / 2);
  localparam logic [2:0] PRACH_FORMAT_SHORT = 3'd4;

  typedef struct packed {
    logic               valid;
    logic               sop;
    logic               read;
    logic [QUEUE_W-1:0] entry;
  } slot_tag_t;

  typedef struct packed {
    logic               sop;
    logic [QUEUE_W-1:0] entry;
  } rot_tag_t;

  // The IFFT writes through page numbers that carry the queue entry and the page index
  function automatic page_list_t virtual_pages(input logic [QUEUE_W-1:0] entry);
    page_list_t pages;
    for (int k = 0; k < PAGES_PER_SYM; k++) begin
      pages[k] = PAGE_W'({entry, PAGE_IDX_W'(k)});
    end
    return pages;
  endfunction

  // RETIRE QUEUE STATE
  rx_job_t [QUEUE_DEPTH-1:0] q_job_r;
  logic [QUEUE_DEPTH-1:0] q_done_r;
  logic [QUEUE_DEPTH-1:0] q_sat_r;
  logic [QUEUE_DEPTH-1:0] q_fft_r;  // between the job's first IFFT input and its IFFT done
  logic [QUEUE_DEPTH-1:0][OFFSET_W-1:0] q_offset_r;  // 6N, or H for PRACH
  logic [QUEUE_W-1:0] head_r;
  logic [QUEUE_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  // INTAKE
  logic ready_r;
  logic accept;
  logic accept_fft;

  assign accept     = i_job_valid && ready_r;
  assign accept_fft = accept && !i_job.lost;

  // BIN LAYOUT
  // The bins the packer reads go to positions 0 upwards of the job's first pages, in the
  // packer's order: position i of a symbol job is bin (i - 6N) mod 2048, and position i of a
  // PRACH job is bin (i - H) mod 1024 of its 1024-point DFT, with H = 419 (format 4: 69).
  logic                  job_short;
  logic [    NFFT_W-1:0] job_twelve_n;
  logic [  OFFSET_W-1:0] job_offset;  // 6N, or H for PRACH
  logic [PAGE_IDX_W-1:0] job_keep;  // pages the packer reads, the rest go back after their reads

  assign job_short    = (i_job.n_rb[2:0] == PRACH_FORMAT_SHORT);
  assign job_twelve_n = (NFFT_W'(i_job.n_rb) << 3) + (NFFT_W'(i_job.n_rb) << 2);

  always_comb begin
    if (i_job.prach) begin
      job_offset = job_short ? PRACH_HALF_SHORT : PRACH_HALF_LONG;
      job_keep   = job_short ? PAGE_IDX_W'(1) : PAGE_IDX_W'(PRACH_PAGES);
    end else begin
      job_offset = job_twelve_n[NFFT_W-1:1];
      job_keep   = PAGE_IDX_W'((job_twelve_n + NFFT_W'(PAGE_WORDS - 1)) >> 8);
    end
  end

  // READ ISSUE
  // One read or zero slot per cycle, and the next job's slot 0 follows the last slot directly.
  logic                           issue_active_r;
  logic          [    NFFT_W-1:0] issue_n_r;
  logic                           issue_prach_r;
  rx_page_list_t                  issue_pages_r;
  logic          [   QUEUE_W-1:0] issue_entry_r;
  logic          [PAGE_IDX_W-1:0] issue_keep_r;
  logic          [PAGE_IDX_W-1:0] issue_rot_r;
  logic                           issue_active_nxt;
  logic          [    NFFT_W-1:0] issue_n_nxt;
  logic                           issue_prach_nxt;
  rx_page_list_t                  issue_pages_nxt;
  logic          [   QUEUE_W-1:0] issue_entry_nxt;
  logic          [PAGE_IDX_W-1:0] issue_keep_nxt;
  logic          [PAGE_IDX_W-1:0] issue_rot_nxt;
  logic                           issue_last;
  logic                           rd_en_r;
  logic          [ RX_PAGE_W-1:0] rd_page_r;
  logic          [          31:0] phase_r;

  assign issue_last = issue_active_r && (issue_n_r == LAST_SAMPLE);

  always_comb begin
    issue_active_nxt = issue_active_r && !issue_last;
    issue_n_nxt      = issue_active_r ? issue_n_r + 1'b1 : issue_n_r;
    issue_prach_nxt  = issue_prach_r;
    issue_pages_nxt  = issue_pages_r;
    issue_entry_nxt  = issue_entry_r;
    issue_keep_nxt   = issue_keep_r;
    issue_rot_nxt    = issue_rot_r;
    if (accept_fft) begin
      issue_active_nxt = 1'b1;
      issue_n_nxt      = '0;
      issue_prach_nxt  = i_job.prach;
      issue_pages_nxt  = i_job.pages;
      issue_entry_nxt  = tail_r;
      issue_keep_nxt   = job_keep;
      issue_rot_nxt    = i_job.prach ? '0 : job_keep;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_active_r <= 1'b0;
      issue_n_r      <= '0;
      issue_prach_r  <= 1'b0;
      issue_entry_r  <= '0;
      issue_keep_r   <= '0;
      issue_rot_r    <= '0;
      rd_en_r        <= 1'b0;
    end else begin
      issue_active_r <= issue_active_nxt;
      issue_n_r      <= issue_n_nxt;
      issue_prach_r  <= issue_prach_nxt;
      issue_entry_r  <= issue_entry_nxt;
      issue_keep_r   <= issue_keep_nxt;
      issue_rot_r    <= issue_rot_nxt;
      rd_en_r        <= issue_active_nxt && !(issue_prach_nxt && issue_n_nxt[NFFT_W-1]);
    end
  end

  // A symbol job lists the pages of its last K parts first (K kept pages), so part j is in
  // list entry (j + K) mod 8. A PRACH sequence is fed unrotated (phase 0 gives exactly 1.0).
  logic [PAGE_IDX_W-1:0] rd_slot_nxt;
  logic [PAGE_IDX_W-1:0] rd_slot_r;

  assign rd_slot_nxt = issue_n_nxt[NFFT_W-1-:PAGE_IDX_W] + issue_rot_nxt;

  always_ff @(posedge i_clk) begin
    issue_pages_r <= issue_pages_nxt;
    rd_slot_r     <= rd_slot_nxt;
    rd_page_r     <= issue_pages_nxt[rd_slot_nxt];
    phase_r       <= issue_prach_nxt ? '0 : {1'b0, issue_n_nxt, 20'd0};
  end

  assign o_rd_en   = rd_en_r && i_rst_n;
  assign o_rd_page = rd_page_r;
  assign o_rd_addr = issue_n_r[7:0];

  // PAGE RETURNS
  // A page the packer does not read goes back in the cycle after its last read. Pages are read
  // 256 cycles apart, and the scheduler takes an FFT return ahead of every other return.
  logic                 ret_now;
  logic                 ret_valid_r;
  logic [RX_PAGE_W-1:0] ret_page_r;

  assign ret_now = rd_en_r && (issue_n_r[7:0] == 8'hFF) && (rd_slot_r >= issue_keep_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else if (ret_now) begin
      ret_valid_r <= 1'b1;
    end else if (i_ret_ready) begin
      ret_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ret_now) begin
      ret_page_r <= rd_page_r;
    end
  end

  assign o_ret_valid = ret_valid_r && i_rst_n;
  assign o_ret_page  = ret_page_r;

  // SLOT TAGS ALONG THE POOL LATENCY
  slot_tag_t [POOL_RD_LAT-1:0] tag_r;
  slot_tag_t                   tag_now;

  assign tag_now.valid = issue_active_r;
  assign tag_now.sop   = issue_active_r && (issue_n_r == '0);
  assign tag_now.read  = rd_en_r;
  assign tag_now.entry = issue_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r <= {tag_r[POOL_RD_LAT-2:0], tag_now};
    end
  end

  // ROTATION
  slot_tag_t tag_data;
  cplx16_t   sample;
  rot_tag_t  rot_in_tag;
  rot_tag_t  rot_tag;
  logic      rot_valid;
  cplx16_t   rot_data;
  logic      rot_sat;

  assign tag_data         = tag_r[POOL_RD_LAT-1];
  assign sample           = tag_data.read ? i_rd_data : '0;
  assign rot_in_tag.sop   = tag_data.sop;
  assign rot_in_tag.entry = tag_data.entry;

  tba_rxfft_rot #(
      .TAG_W($bits(rot_tag_t))
  ) u_rot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_phase(phase_r),
      .i_valid(tag_data.valid),
      .i_tag  (rot_in_tag),
      .i_data (sample),
      .o_valid(rot_valid),
      .o_tag  (rot_tag),
      .o_data (rot_data),
      .o_sat  (rot_sat)
  );

  // IFFT
  logic                   fft_sop;
  ifft_job_t              fft_job;
  logic                   fft_we;
  logic      [       7:0] fft_addr;
  cplx16_t                fft_wdata;
  logic                   fft_done_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [PAGE_W-1:0] fft_page;  // virtual, only entry and page index are set
  job_id_t                fft_done;  // the seq field is the queue entry
  logic                   fft_busy;  // the retire queue covers every job inside the IFFT
  evt_t                   fft_evt;  // only sat_fft is ever set
  /* verilator lint_on UNUSEDSIGNAL */

  // One saturation lane per job table entry of the IFFT
  localparam int unsigned FFT_LANES = tba_fft_pkg::N_TAG;

  logic    [FFT_LANES-1:0] fft_sat_job_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  job_id_t [FFT_LANES-1:0] fft_sat_job;  // the seq field is the queue entry
  /* verilator lint_on UNUSEDSIGNAL */

  assign fft_sop = rot_valid && rot_tag.sop;

  always_comb begin
    fft_job           = '0;
    fft_job.id.stream = q_job_r[rot_tag.entry].stream;
    fft_job.id.seq    = rot_tag.entry;
    fft_job.fft_shift = q_job_r[rot_tag.entry].fft_shift;
    fft_job.pages     = virtual_pages(rot_tag.entry);
  end

  tba_fft #(
      .SAT_JOBS(1'b1)
  ) u_fft (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bin_valid     (rot_valid),
      .i_bin           (rot_data),
      .i_bin_sop       (fft_sop),
      .i_bin_job       (fft_job),
      .o_pool_we       (fft_we),
      .o_pool_page     (fft_page),
      .o_pool_addr     (fft_addr),
      .o_pool_wdata    (fft_wdata),
      .o_job_done_valid(fft_done_valid),
      .o_job_done      (fft_done),
      .o_busy          (fft_busy),
      .o_evt           (fft_evt),
      .o_sat_job_valid (fft_sat_job_valid),
      .o_sat_job       (fft_sat_job)
  );

  // Queue entries named by the IFFT's saturation lanes
  logic [QUEUE_DEPTH-1:0] fft_sat_entry;

  always_comb begin
    fft_sat_entry = '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      for (int t = 0; t < FFT_LANES; t++) begin
        fft_sat_entry[e] |= fft_sat_job_valid[t] && (fft_sat_job[t].seq == QUEUE_W'(e));
      end
    end
  end

  // WRITE TRANSLATION
  // The IFFT writes bin k to virtual page k / 256, word k mod 256. A PRACH job keeps only the
  // even bins 2m, and both kinds keep only the bins the packer reads.
  logic          [   QUEUE_W-1:0] wr_entry;
  logic          [PAGE_IDX_W-1:0] wr_index;
  logic                           wr_prach;
  rx_page_list_t                  wr_pages;
  logic          [  OFFSET_W-1:0] wr_offset;
  logic          [    NFFT_W-1:0] wr_bin;
  logic          [    NFFT_W-1:0] wr_limit;
  logic          [    NFFT_W-1:0] wr_pos;
  logic                           wr_keep;
  logic          [ RX_PAGE_W-1:0] wr_page;
  logic          [           7:0] wr_addr;
  logic                           wr_en_r;
  logic          [ RX_PAGE_W-1:0] wr_page_r;
  logic          [           7:0] wr_addr_r;
  cplx16_t                        wr_data_r;
  logic                           conj_sat_r;
  logic          [   QUEUE_W-1:0] conj_entry_r;

  assign wr_entry = fft_page[PAGE_IDX_W+:QUEUE_W];
  assign wr_index = fft_page[PAGE_IDX_W-1:0];
  assign wr_prach = q_job_r[wr_entry].prach;
  assign wr_pages = q_job_r[wr_entry].pages;
  assign wr_offset = q_offset_r[wr_entry];
  assign wr_bin = {wr_index, fft_addr};
  assign wr_limit = {wr_offset, 1'b0};

  always_comb begin
    if (wr_prach) begin
      wr_pos  = {1'b0, wr_bin[NFFT_W-1:1] + wr_offset};
      wr_keep = !fft_addr[0] && (wr_pos <= wr_limit);
    end else begin
      wr_pos  = wr_bin + NFFT_W'(wr_offset);
      wr_keep = wr_pos < wr_limit;
    end
    wr_page = wr_pages[wr_pos[NFFT_W-1:8]];
    wr_addr = wr_pos[7:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r    <= 1'b0;
      conj_sat_r <= 1'b0;
    end else begin
      wr_en_r    <= fft_we && wr_keep;
      conj_sat_r <= fft_we && wr_keep && (fft_wdata.q == 16'sh8000);
    end
  end

  // Conjugate, -(-32768) saturates to 32767
  always_ff @(posedge i_clk) begin
    wr_page_r    <= wr_page;
    wr_addr_r    <= wr_addr;
    wr_data_r.i  <= fft_wdata.i;
    wr_data_r.q  <= (fft_wdata.q == 16'sh8000) ? 16'sh7FFF : -fft_wdata.q;
    conj_entry_r <= wr_entry;
  end

  assign o_wr_en   = wr_en_r && i_rst_n;
  assign o_wr_page = wr_page_r;
  assign o_wr_addr = wr_addr_r;
  assign o_wr_data = wr_data_r;

  // RETIRE QUEUE
  logic    out_valid_r;
  rx_job_t out_job_r;
  logic    pop;
  logic    out_valid_nxt;

  assign pop           = (count_r != '0) && q_done_r[head_r] && (!out_valid_r || i_done_ready);
  assign count_nxt     = count_r + COUNT_W'(accept) - COUNT_W'(pop);
  assign out_valid_nxt = pop || (out_valid_r && !i_done_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_done_r <= '0;
      q_sat_r  <= '0;
      q_fft_r  <= '0;
      head_r   <= '0;
      tail_r   <= '0;
      count_r  <= '0;
    end else begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (accept && tail_r == QUEUE_W'(e)) begin
          q_done_r[e] <= i_job.lost;
          q_sat_r[e]  <= i_job.sat;
          q_fft_r[e]  <= 1'b0;
        end else begin
          if (fft_sop && rot_tag.entry == QUEUE_W'(e)) begin
            q_fft_r[e] <= 1'b1;
          end
          if (fft_done_valid && fft_done.seq == QUEUE_W'(e)) begin
            q_done_r[e] <= 1'b1;
            q_fft_r[e]  <= 1'b0;
          end
          if (fft_sat_entry[e] || (rot_sat && rot_tag.entry == QUEUE_W'(e)) ||
              (conj_sat_r && conj_entry_r == QUEUE_W'(e))) begin
            q_sat_r[e] <= 1'b1;
          end
        end
      end
      if (accept) begin
        tail_r <= tail_r + 1'b1;
      end
      if (pop) begin
        head_r <= head_r + 1'b1;
      end
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      q_job_r[tail_r]    <= i_job;
      q_offset_r[tail_r] <= job_offset;
    end
  end

  // DONE OUTPUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      out_job_r     <= q_job_r[head_r];
      out_job_r.sat <= q_sat_r[head_r];
    end
  end

  assign o_done_valid = out_valid_r && i_rst_n;
  assign o_done       = out_job_r;

  // READY, BUSY AND EVENTS
  // A job is taken while the read issue is idle or on its last slot and the queue has room. Ready
  // resets high, gated by the reset, so a job can be taken in the first cycle after a reset.
  logic    busy_r;
  rx_evt_t evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b1;
      busy_r  <= 1'b0;
      evt_r   <= '0;
    end else begin
      ready_r       <= (count_nxt < COUNT_W'(QUEUE_DEPTH)) &&
                       (!issue_active_nxt || issue_n_nxt == LAST_SAMPLE);
      busy_r <= (count_nxt != '0) || out_valid_nxt;
      evt_r <= '0;
      evt_r.sat_fft <= rot_sat || fft_evt.sat_fft || conj_sat_r;
    end
  end

  assign o_job_ready = ready_r && i_rst_n;
  assign o_busy      = busy_r;
  assign o_evt       = evt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Jobs whose reads are not all issued, up to and including the cycle of the last read
  logic [QUEUE_DEPTH-1:0] reading_r;
  logic                   last_read;

  assign last_read = rd_en_r && (issue_n_r == (issue_prach_r ? LAST_PRACH : LAST_SAMPLE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r <= '0;
    end else begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (accept_fft && tail_r == QUEUE_W'(e)) begin
          reading_r[e] <= 1'b1;
        end else if (last_read && issue_entry_r == QUEUE_W'(e)) begin
          reading_r[e] <= 1'b0;
        end
      end
    end
  end

  // Pages of each entry that a write would hit before the entry's last read
  logic [QUEUE_DEPTH-1:0] wr_hits_reading;

  always_comb begin
    wr_hits_reading = '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      for (int k = 0; k < PAGES_PER_SYM; k++) begin
        if (reading_r[e] && (!q_job_r[e].prach || k < PRACH_PAGES) &&
            q_job_r[e].pages[k] == o_wr_page) begin
          wr_hits_reading[e] = 1'b1;
        end
      end
    end
  end

  a_write_after_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> (wr_hits_reading == '0))
  else $error("tba_rxfft: write of page %0d before the last read of its job", o_wr_page);

  // Pages the packer reads, and page slots returned since the job was taken
  logic [QUEUE_DEPTH-1:0][   PAGE_IDX_W-1:0] keep_r;
  logic [QUEUE_DEPTH-1:0][PAGES_PER_SYM-1:0] returned_r;
  logic [ PAGE_IDX_W-1:0]                    ret_slot;
  logic [ PAGE_IDX_W-1:0]                    wr_slot_r;

  assign ret_slot = rd_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_r     <= '0;
      returned_r <= '0;
    end else begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (accept && tail_r == QUEUE_W'(e)) begin
          keep_r[e]     <= i_job.lost ? '0 : job_keep;
          returned_r[e] <= '0;
        end else if (ret_now && issue_entry_r == QUEUE_W'(e)) begin
          returned_r[e][ret_slot] <= 1'b1;
        end else if (pop && head_r == QUEUE_W'(e)) begin
          // A retired job's pages belong to later jobs, which write them
          returned_r[e] <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wr_slot_r <= wr_pos[NFFT_W-1:8];
  end

  logic wr_hits_returned;

  always_comb begin
    wr_hits_returned = 1'b0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      for (int k = 0; k < PAGES_PER_SYM; k++) begin
        if (returned_r[e][k] && q_job_r[e].pages[k] == o_wr_page) wr_hits_returned = 1'b1;
      end
    end
  end

  a_write_not_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> !wr_hits_returned)
  else $error("tba_rxfft: write of page %0d after its return", o_wr_page);

  a_write_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_en_r |-> (wr_slot_r < keep_r[conj_entry_r]))
  else $error("tba_rxfft: bin written to page slot %0d, which the packer does not read", wr_slot_r);

  a_ret_job_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ret_now |-> (ret_slot >= keep_r[issue_entry_r]) && !q_job_r[issue_entry_r].lost &&
                (rd_page_r == q_job_r[issue_entry_r].pages[ret_slot]))
  else $error("tba_rxfft: return of page %0d, which is not a spare page of the job", rd_page_r);

  a_ret_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ret_now |-> !returned_r[issue_entry_r][ret_slot])
  else $error("tba_rxfft: page %0d returned twice", rd_page_r);

  a_ret_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ret_now |-> (!ret_valid_r || i_ret_ready))
  else $error("tba_rxfft: return of page %0d while the last one waits", rd_page_r);

  a_ret_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ret_valid && !i_ret_ready) |=> (o_ret_valid && $stable(
      o_ret_page
  )))
  else $error("tba_rxfft: return withdrawn before it was taken");

  a_rd_page_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> (32'(o_rd_page) < RX_N_PAGE))
  else $error("tba_rxfft: read of page %0d", o_rd_page);

  a_wr_page_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> (32'(o_wr_page) < RX_N_PAGE))
  else $error("tba_rxfft: write of page %0d", o_wr_page);

  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_done_valid && !i_done_ready) |=> (o_done_valid && $stable(o_done)))
  else $error("tba_rxfft: done changed while waiting");

  a_read_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid == tag_data.read)
  else $error("tba_rxfft: pool read data out of step with the requests");

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(QUEUE_DEPTH))
  else $error("tba_rxfft: retire queue over its depth");

  a_accept_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> (count_r < COUNT_W'(QUEUE_DEPTH)) && (!issue_active_r || issue_last))
  else $error("tba_rxfft: job taken without room");

  a_fft_write_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fft_we |-> q_fft_r[wr_entry] && !q_job_r[wr_entry].lost)
  else $error("tba_rxfft: IFFT write for queue entry %0d, which has no job in the IFFT", wr_entry);

  a_fft_done_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fft_done_valid |-> q_fft_r[fft_done.seq] && !q_done_r[fft_done.seq])
  else
    $error("tba_rxfft: IFFT done for queue entry %0d, which has no job in the IFFT", fft_done.seq);

  a_fft_sat_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fft_sat_entry & ~q_fft_r) == '0)
  else $error("tba_rxfft: IFFT saturation for entries %b outside it", fft_sat_entry & ~q_fft_r);

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_job_ready && !o_done_valid && !o_rd_en && !o_wr_en && !o_ret_valid)
  else $error("tba_rxfft: transfer offered in reset");

  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rd_en_r || wr_en_r || out_valid_r || ret_valid_r) |-> busy_r)
  else $error("tba_rxfft: activity while not busy");
`endif

endmodule
