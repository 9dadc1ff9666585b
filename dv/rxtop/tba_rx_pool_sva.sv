module tba_rx_pool_sva
  import tba_pkg::*;
  import tba_rx_pkg::*;
(
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    // pages given out by the allocator
    input logic                                       i_take,
    input logic    [    RX_PAGE_W-1:0]                i_take_page,
    // jobs entering the queues, the FFT and the packer
    input logic                                       i_sym_push,
    input rx_job_t                                    i_sym_job,
    input logic                                       i_prach_push,
    input rx_job_t                                    i_prach_job,
    input logic                                       i_fft_valid,
    input logic                                       i_fft_ready,
    input rx_job_t                                    i_fft_job,
    input logic                                       i_done_valid,
    input logic                                       i_done_ready,
    input rx_job_t                                    i_done_job,
    // pages coming back
    input logic                                       i_fft_ret_valid,
    input logic                                       i_fft_ret_ready,
    input logic    [    RX_PAGE_W-1:0]                i_fft_ret_page,
    input logic                                       i_win_ret_valid,
    input logic                                       i_win_ret_ready,
    input logic    [    RX_PAGE_W-1:0]                i_win_ret_page,
    input logic                                       i_prach_ret_valid,
    input logic                                       i_prach_ret_ready,
    input logic    [    RX_PAGE_W-1:0]                i_prach_ret_page,
    input logic                                       i_drain_valid,
    input logic                                       i_drain_ready,
    input logic    [    RX_PAGE_W-1:0]                i_drain_page,
    input logic                                       i_free_valid,
    input logic    [    RX_PAGE_W-1:0]                i_free_page,
    // pool requests
    input logic    [RX_POOL_PORTS-1:0]                i_pool_we,
    input logic    [RX_POOL_PORTS-1:0][RX_PAGE_W-1:0] i_pool_wr_page,
    input logic    [RX_POOL_PORTS-1:0]                i_pool_re,
    input logic    [RX_POOL_PORTS-1:0][RX_PAGE_W-1:0] i_pool_rd_page
);

  typedef enum logic [2:0] {
    PG_FREE   = 3'd0,
    PG_FILL   = 3'd1,  // taken by the window or PRACH unit
    PG_QUEUED = 3'd2,  // in a job waiting in the scheduler
    PG_FFT    = 3'd3,  // in the job the FFT runs
    PG_PACK   = 3'd4   // in the job the packer reads
  } phase_e;

  phase_e [RX_N_PAGE-1:0] phase_r;
  phase_e [RX_N_PAGE-1:0] phase_nxt;
  logic   [RX_N_PAGE-1:0] spare_r;  // in the FFT and not read by the packer
  logic   [RX_N_PAGE-1:0] spare_nxt;
  logic                   bad_move;
  logic   [RX_PAGE_W-1:0] bad_move_page;
  phase_e                 bad_move_from;
  phase_e                 bad_move_to;
  logic   [          2:0] bad_move_phase;
  logic   [RX_N_PAGE-1:0] moved;

  // Messages show the values of the failing cycle, not those after its edge
  function automatic string phase_name(input logic [2:0] phase);
    case (phase)
      PG_FREE:   return "free";
      PG_FILL:   return "filling";
      PG_QUEUED: return "queued";
      PG_FFT:    return "in the FFT";
      PG_PACK:   return "packing";
      3'd5:      return "in the FFT and read by the packer";
      3'd6:      return "in the FFT and not read by the packer";
      default:   return "beyond the pool";
    endcase
  endfunction

  function automatic int unsigned page_count(input logic lost, input logic prach);
    return lost ? 0 : (prach ? PRACH_PAGES : PAGES_PER_SYM);
  endfunction

  // Pages that hold the bins the packer sends: 12 N bins of a symbol, 839
  // bins of a PRACH sequence (format 4: 139), 256 to a page
  function automatic int unsigned packed_count(input rx_job_t job);
    int unsigned bin_count;
    if (job.lost) return 0;
    if (job.prach) bin_count = (job.n_rb[2:0] == 3'd4) ? 139 : 839;
    else bin_count = 12 * int'(job.n_rb);
    return (bin_count + 255) / 256;
  endfunction

  // PHASE MOVES
  // A page moves at most once per cycle, and only from the phase before.
  task automatic move(input logic [RX_PAGE_W-1:0] page, input phase_e from, input phase_e to);
    if (32'(page) >= RX_N_PAGE || phase_r[page] != from || moved[page]) begin
      bad_move       = 1'b1;
      bad_move_page  = page;
      bad_move_from  = from;
      bad_move_to    = to;
      bad_move_phase = (32'(page) < RX_N_PAGE) ? phase_r[page] : 3'd7;
    end
    if (32'(page) < RX_N_PAGE) begin
      phase_nxt[page] = to;
      moved[page]     = 1'b1;
    end
  endtask

  task automatic move_job(input logic lost, input logic prach, input rx_page_list_t pages, input phase_e from,
                          input phase_e to);
    for (int slot = 0; slot < PAGES_PER_SYM; slot++) begin
      if (32'(slot) < page_count(lost, prach)) move(pages[slot], from, to);
    end
  endtask

  // The FFT takes every page of a job and marks those the packer does not
  // read, which it returns after reading them
  task automatic take_fft(input rx_job_t job);
    move_job(job.lost, job.prach, job.pages, PG_QUEUED, PG_FFT);
    for (int slot = 0; slot < PAGES_PER_SYM; slot++) begin
      if (32'(slot) < page_count(job.lost, job.prach) && 32'(job.pages[slot]) < RX_N_PAGE)
        spare_nxt[job.pages[slot]] = (32'(slot) >= packed_count(job));
    end
  endtask

  // At the hand-over the packer gets the pages it reads, and every spare
  // page of the job must have gone back already
  task automatic hand_over(input rx_job_t job);
    for (int slot = 0; slot < PAGES_PER_SYM; slot++) begin
      logic [RX_PAGE_W-1:0] page;
      logic                 kept;
      page = job.pages[slot];
      kept = 32'(page) < RX_N_PAGE && phase_r[page] == PG_FFT && spare_r[page] && !moved[page];
      if (32'(slot) < packed_count(job)) begin
        move(page, PG_FFT, PG_PACK);
      end else if (32'(slot) < page_count(job.lost, job.prach) && kept) begin
        bad_move       = 1'b1;
        bad_move_page  = page;
        bad_move_from  = PG_FFT;
        bad_move_to    = PG_PACK;
        bad_move_phase = 3'd6;
      end
    end
  endtask

  // A return of the FFT must be a spare page of a job in the FFT
  task automatic fft_return(input logic [RX_PAGE_W-1:0] page);
    if (32'(page) < RX_N_PAGE && !spare_r[page]) begin
      bad_move       = 1'b1;
      bad_move_page  = page;
      bad_move_from  = PG_FFT;
      bad_move_to    = PG_FREE;
      bad_move_phase = 3'd5;
    end
    move(page, PG_FFT, PG_FREE);
    if (32'(page) < RX_N_PAGE) spare_nxt[page] = 1'b0;
  endtask

  always_comb begin
    phase_nxt      = phase_r;
    spare_nxt      = spare_r;
    moved          = '0;
    bad_move       = 1'b0;
    bad_move_page  = '0;
    bad_move_from  = PG_FREE;
    bad_move_to    = PG_FREE;
    bad_move_phase = PG_FREE;
    if (i_take) move(i_take_page, PG_FREE, PG_FILL);
    if (i_win_ret_valid && i_win_ret_ready) move(i_win_ret_page, PG_FILL, PG_FREE);
    if (i_prach_ret_valid && i_prach_ret_ready) move(i_prach_ret_page, PG_FILL, PG_FREE);
    if (i_sym_push) move_job(i_sym_job.lost, i_sym_job.prach, i_sym_job.pages, PG_FILL, PG_QUEUED);
    if (i_prach_push) move_job(i_prach_job.lost, i_prach_job.prach, i_prach_job.pages, PG_FILL, PG_QUEUED);
    if (i_drain_valid && i_drain_ready) move(i_drain_page, PG_QUEUED, PG_FREE);
    if (i_fft_valid && i_fft_ready) take_fft(i_fft_job);
    if (i_fft_ret_valid && i_fft_ret_ready) fft_return(i_fft_ret_page);
    if (i_done_valid && i_done_ready) hand_over(i_done_job);
    if (i_free_valid) move(i_free_page, PG_PACK, PG_FREE);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= {RX_N_PAGE{PG_FREE}};
      spare_r <= '0;
    end else begin
      phase_r <= phase_nxt;
      spare_r <= spare_nxt;
    end
  end

  // ACCESS CHECK
  // Windows and captures write through the window port while they fill a
  // page, the FFT reads and writes its own port, and the packer reads the
  // window port. An access in the cycle a page leaves its phase is allowed,
  // because the allocator cannot give the page out again before the access
  // has reached the macro.
  logic                        bad_access;
  logic        [RX_PAGE_W-1:0] bad_access_page;
  int unsigned                 bad_access_port;
  logic                        bad_access_write;
  logic        [          2:0] bad_access_phase;

  function automatic logic allowed(input logic [RX_PAGE_W-1:0] page, input phase_e want);
    return (32'(page) < RX_N_PAGE) && (phase_r[page] == want);
  endfunction

  always_comb begin
    bad_access       = 1'b0;
    bad_access_page  = '0;
    bad_access_port  = 0;
    bad_access_write = 1'b0;
    bad_access_phase = PG_FREE;
    for (int port = 0; port < RX_POOL_PORTS; port++) begin
      if (port == RX_POOL_PORT_FFT && i_pool_we[port] && 32'(i_pool_wr_page[port]) < RX_N_PAGE &&
          spare_r[i_pool_wr_page[port]]) begin
        bad_access = 1'b1;
        bad_access_page = i_pool_wr_page[port];
        bad_access_port = port;
        bad_access_write = 1'b1;
        bad_access_phase = 3'd6;
      end
      if (i_pool_we[port] && !allowed(
              i_pool_wr_page[port], (port == RX_POOL_PORT_WIN) ? PG_FILL : PG_FFT
          )) begin
        bad_access = 1'b1;
        bad_access_page = i_pool_wr_page[port];
        bad_access_port = port;
        bad_access_write = 1'b1;
        bad_access_phase = (32'(i_pool_wr_page[port]) < RX_N_PAGE) ? phase_r[i_pool_wr_page[port]] : 3'd7;
      end
      if (i_pool_re[port] && !allowed(
              i_pool_rd_page[port], (port == RX_POOL_PORT_WIN) ? PG_PACK : PG_FFT
          )) begin
        bad_access = 1'b1;
        bad_access_page = i_pool_rd_page[port];
        bad_access_port = port;
        bad_access_write = 1'b0;
        bad_access_phase = (32'(i_pool_rd_page[port]) < RX_N_PAGE) ? phase_r[i_pool_rd_page[port]] : 3'd7;
      end
    end
  end

  a_page_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_move)
  else
    $error(
        "rx pool census: page %0d moved from %0s to %0s while it is %0s",
        $sampled(
            bad_move_page
        ),
        phase_name(
            $sampled(bad_move_from)
        ),
        phase_name(
            $sampled(bad_move_to)
        ),
        phase_name(
            $sampled(bad_move_phase)
        )
    );

  a_page_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_access)
  else
    $error(
        "rx pool census: %0s of page %0d on port %0d while the page is %0s",
        $sampled(
            bad_access_write
        ) ? "write" : "read",
        $sampled(
            bad_access_page
        ),
        $sampled(
            bad_access_port
        ),
        phase_name(
            $sampled(bad_access_phase)
        )
    );

endmodule
