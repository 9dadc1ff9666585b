// One slot ring of the receive write master: run state, producer index, slot checks and the slot in progress.
module tba_rxdma_ring
  import tba_pkg::*;
  import tba_rx_pkg::*;
  import tba_rxdma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // the base serves the intake only
    /* verilator lint_off UNUSEDSIGNAL */
    input rx_ring_cfg_t                     i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             i_run,
    input logic                             i_clr,
    input logic         [RX_RING_IDX_W-1:0] i_cons,
    input logic                             i_flush,

    // first block of a slot, while o_idle
    input  logic                     i_try,
    input  logic      [DBYTES_W-1:0] i_try_dpad,  // data bytes padded to whole beats
    input  slot_tag_t                i_try_tag,
    output logic                     o_accept,

    // later blocks of the slot
    input  logic       i_next,
    input  logic [1:0] i_next_ant,
    output logic       o_keep,

    input logic                  i_addr_valid,
    input logic [AXI_ADDR_W-1:0] i_slot_addr,

    input logic       i_blk_done,
    input logic [1:0] i_done_ant,
    input logic       i_done_lost,
    input logic       i_done_sat,
    input logic       i_burst,

    input logic       i_hdr_go,
    input logic       i_b_data,
    input logic       i_b_hdr,
    input logic [1:0] i_b_ant,
    input logic       i_b_err,

    output logic                          o_idle,
    output logic                          o_hdr_req,
    output slot_hdr_t                     o_hdr,
    output logic      [   AXI_ADDR_W-1:0] o_slot_addr,
    output logic      [RX_RING_IDX_W-1:0] o_prod,
    output logic      [              1:0] o_state,
    output logic      [RX_RING_IDX_W-1:0] o_err_slot,
    output logic      [             31:0] o_seq,
    output logic                          o_evt_full,
    output logic                          o_evt_size,
    output logic                          o_pub_sf_done,
    output logic                          o_pub_prach,
    output logic                          o_ring_err
);

  localparam int unsigned LIM_W = STRIDE_W + 3;

  // SIZE LIMITS
  // The limits take two cycles to follow a stride write, so the run level
  // is delayed by as much: a ring is never started on stale limits.
  logic        [STRIDE_W+1:0] bs3_r;
  logic signed [   LIM_W-1:0] ss_hdr_r;
  logic signed [   LIM_W-1:0] lim_r;
  logic        [STRIDE_W-1:0] bs_r;
  logic        [STRIDE_W-1:0] bs_d_r;
  logic        [         1:0] run_d_r;
  logic                       run_prev_r;

  always_ff @(posedge i_clk) begin
    bs3_r    <= (STRIDE_W + 2)'(i_cfg.block_stride) + ((STRIDE_W + 2)'(i_cfg.block_stride) << 1);
    ss_hdr_r <= LIM_W'(i_cfg.slot_stride) - LIM_W'(HDR_BYTES);
    bs_r     <= i_cfg.block_stride;
    lim_r    <= ss_hdr_r - LIM_W'(bs3_r);
    bs_d_r   <= bs_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_d_r    <= '0;
      run_prev_r <= 1'b0;
    end else begin
      run_d_r    <= {run_d_r[0], i_run};
      run_prev_r <= run_d_r[1];
    end
  end

  // SLOT CHECKS, in the order of the interface
  rx_ring_state_e                     state_r;
  logic           [RX_RING_IDX_W-1:0] prod_r;
  logic           [  RX_RING_IDX_W:0] prod_inc;
  logic           [RX_RING_IDX_W-1:0] prod_nxt;
  logic                               running;
  logic                               full;
  logic                               size_bad;
  slot_phase_e                        phase_r;

  assign prod_inc = (RX_RING_IDX_W + 1)'(prod_r) + 1'b1;
  assign prod_nxt = (prod_inc == i_cfg.slots) ? '0 : prod_inc[RX_RING_IDX_W-1:0];
  assign running  = (state_r == RXR_RUNNING);
  assign full     = (prod_nxt == i_cons);
  // The limit is negative when three block strides and the header pass the
  // slot stride, so the data size is compared as a signed number
  assign size_bad = (STRIDE_W'(i_try_dpad) > bs_d_r) || ($signed(LIM_W'(i_try_dpad)) > lim_r);
  assign o_accept = running && !full && !size_bad;

  logic evt_full_r;
  logic evt_size_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_full_r <= 1'b0;
      evt_size_r <= 1'b0;
    end else begin
      evt_full_r <= i_try && running && full;
      evt_size_r <= i_try && running && !full && size_bad;
    end
  end

  assign o_evt_full = evt_full_r;
  assign o_evt_size = evt_size_r;

  // BLOCK ORDER
  // After a slot's first block the ring expects antennas 1 to 3, kept or
  // dropped as the first one was.
  logic       fill_open_r;
  logic       fill_keep_r;
  logic [1:0] fill_ant_r;

  assign o_keep = fill_open_r && fill_keep_r && (i_next_ant == fill_ant_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_open_r <= 1'b0;
      fill_keep_r <= 1'b0;
      fill_ant_r  <= '0;
    end else if (i_flush) begin
      fill_open_r <= 1'b0;
    end else if (i_try) begin
      fill_open_r <= 1'b1;
      fill_keep_r <= o_accept;
      fill_ant_r  <= 2'd1;
    end else if (i_next) begin
      fill_ant_r  <= i_next_ant + 1'b1;
      fill_open_r <= fill_open_r && (i_next_ant != 2'(N_ANT - 1));
    end
  end

  // SLOT IN PROGRESS
  slot_tag_t                     tag_r;
  slot_status_t                  status_r;
  logic         [    PEND_W-1:0] pend_r;
  logic         [AXI_ADDR_W-1:0] slot_addr_r;
  logic         [          31:0] seq_r;
  logic                          hdr_ok;
  logic                          hdr_err;

  assign hdr_ok  = i_b_hdr && !i_b_err;
  assign hdr_err = i_b_hdr && i_b_err;

  // RESTART FROM ERROR
  // A restart is a rise of RUN. The register file drops RUN from the second
  // cycle after the header error, and the level reaches the ring two cycles
  // late, so in its first three cycles in ERROR the ring may still see a
  // rise written before the error. Rises count from the fourth cycle on.
  localparam logic [1:0] ERR_SETTLED = 2'd3;

  logic [1:0] err_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_age_r <= '0;
    end else if (hdr_err) begin
      err_age_r <= '0;
    end else if (state_r == RXR_ERROR && err_age_r != ERR_SETTLED) begin
      err_age_r <= err_age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= SL_IDLE;
      pend_r  <= '0;
    end else begin
      pend_r <= pend_r + PEND_W'(i_burst) - PEND_W'(i_b_data);
      case (phase_r)
        SL_IDLE: if (i_try && o_accept) phase_r <= SL_FILL;
        SL_FILL: begin
          if (i_flush) begin
            phase_r <= SL_DRAIN;
          end else if (i_blk_done && (i_done_ant == 2'(N_ANT - 1))) begin
            phase_r <= SL_WAIT;
          end
        end
        SL_WAIT: if (i_hdr_go) phase_r <= SL_HDR;
        SL_HDR:  if (i_b_hdr) phase_r <= SL_IDLE;
        default: if (pend_r == '0) phase_r <= SL_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_try && o_accept) begin
      tag_r    <= i_try_tag;
      status_r <= '0;
    end else begin
      if (i_blk_done) begin
        status_r[i_done_ant][ST_LOST] <= i_done_lost;
        status_r[i_done_ant][ST_SAT]  <= i_done_sat;
      end
      if (i_b_data && i_b_err) status_r[i_b_ant][ST_BUS_ERR] <= 1'b1;
    end
    if (i_addr_valid) slot_addr_r <= i_slot_addr;
  end

  assign o_idle       = (phase_r == SL_IDLE);
  assign o_hdr_req    = (phase_r == SL_WAIT) && (pend_r == '0);
  assign o_hdr.tag    = tag_r;
  assign o_hdr.status = status_r;
  assign o_hdr.seq    = seq_r;
  assign o_slot_addr  = slot_addr_r;

  // RING STATE, PRODUCER INDEX AND SEQUENCE NUMBER
  logic [RX_RING_IDX_W-1:0] err_slot_r;
  logic                     clr_ok;
  logic                     pub_sf_r;
  logic                     pub_prach_r;
  logic                     ring_err_r;

  assign clr_ok = i_clr && ((state_r == RXR_STOPPED) || (state_r == RXR_ERROR));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= RXR_STOPPED;
      prod_r      <= '0;
      seq_r       <= '0;
      err_slot_r  <= '0;
      pub_sf_r    <= 1'b0;
      pub_prach_r <= 1'b0;
      ring_err_r  <= 1'b0;
    end else begin
      pub_sf_r    <= hdr_ok && tag_r.last_of_sf && !tag_r.prach;
      pub_prach_r <= hdr_ok && tag_r.prach;
      ring_err_r  <= hdr_err;
      if (hdr_ok) begin
        prod_r <= prod_nxt;
        seq_r  <= seq_r + 1'b1;
      end
      if (clr_ok) begin
        prod_r     <= '0;
        err_slot_r <= '0;
      end
      if (hdr_err) begin
        state_r    <= RXR_ERROR;
        err_slot_r <= prod_r;
      end else begin
        case (state_r)
          RXR_STOPPED:  if (run_d_r[1]) state_r <= RXR_RUNNING;
          RXR_RUNNING:  if (!run_d_r[1]) state_r <= RXR_STOPPING;
          RXR_STOPPING: if (phase_r == SL_IDLE) state_r <= RXR_STOPPED;
          default: begin
            if (run_d_r[1] && !run_prev_r && err_age_r == ERR_SETTLED) state_r <= RXR_RUNNING;
          end
        endcase
      end
    end
  end

  assign o_prod        = prod_r;
  assign o_state       = state_r;
  assign o_err_slot    = err_slot_r;
  assign o_seq         = seq_r;
  assign o_pub_sf_done = pub_sf_r;
  assign o_pub_prach   = pub_prach_r;
  assign o_ring_err    = ring_err_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_try_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_try |-> o_idle && !fill_open_r)
  else $error("tba_rxdma_ring: slot start while the previous slot is open");

  a_next_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_next && fill_open_r) |-> (i_next_ant == fill_ant_r))
  else $error("tba_rxdma_ring: antenna %0d out of order, %0d expected", i_next_ant, fill_ant_r);

  a_hdr_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_hdr_go |-> (phase_r == SL_WAIT) && (pend_r == '0))
  else $error("tba_rxdma_ring: header issued before the slot's data responses");

  a_burst_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_burst |-> (phase_r == SL_FILL))
  else $error("tba_rxdma_ring: data burst outside an open slot");

  a_pend_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_data |-> (pend_r != '0) || i_burst)
  else $error("tba_rxdma_ring: data response with no burst pending");

  a_hdr_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_hdr |-> (phase_r == SL_HDR))
  else $error("tba_rxdma_ring: header response with no header issued");

  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clr_ok |-> (phase_r == SL_IDLE))
  else $error("tba_rxdma_ring: clear with a slot in progress");
`endif

endmodule
