// Block intake of the receive write master: slot checks, block addresses and data bursts from the beat stream.
module tba_rxdma_in
  import tba_pkg::*;
  import tba_rx_pkg::*;
  import tba_rxdma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic    i_blk_valid,
    input  rx_blk_t i_blk,
    output logic    o_blk_ready,

    input  logic                  i_beat_valid,
    input  logic [AXI_DATA_W-1:0] i_beat_data,
    input  logic                  i_beat_sat,
    output logic                  o_beat_ready,

    input rx_ring_cfg_t [N_RING-1:0]                    i_ring_cfg,
    input logic         [N_RING-1:0][RX_RING_IDX_W-1:0] i_ring_prod,

    // rings
    input  logic      [    N_RING-1:0]                 i_ring_idle,
    output logic      [    N_RING-1:0]                 o_try,
    output logic      [  DBYTES_W-1:0]                 o_try_dpad,
    output slot_tag_t                                  o_try_tag,
    input  logic      [    N_RING-1:0]                 i_accept,
    output logic      [    N_RING-1:0]                 o_next,
    output logic      [           1:0]                 o_ant,
    input  logic      [    N_RING-1:0]                 i_keep,
    output logic      [    N_RING-1:0]                 o_addr_valid,
    output logic      [AXI_ADDR_W-1:0]                 o_slot_addr,
    input  logic      [    N_RING-1:0][AXI_ADDR_W-1:0] i_slot_addr,
    output logic      [    N_RING-1:0]                 o_blk_done,
    output logic                                       o_done_lost,
    output logic                                       o_done_sat,
    output logic      [    N_RING-1:0]                 o_burst,

    // write buffer and burst queue
    output logic                      o_wb_push,
    output logic   [  AXI_DATA_W-1:0] o_wb_data,
    output logic                      o_wb_commit,
    output logic                      o_wb_drop,
    input  logic   [WBUF_LEVEL_W-1:0] i_wb_level,
    output logic                      o_bq_push,
    output burst_t                    o_bq_burst,
    input  logic   [  BQ_LEVEL_W-1:0] i_bq_level,

    output logic o_busy
);

  localparam int unsigned ADDR_STEPS = 5;
  localparam logic [DBYTES_W-1:0] PRACH_LONG_BYTES = DBYTES_W'(4 * PRACH_BINS_LONG);
  localparam logic [DBYTES_W-1:0] PRACH_SHORT_BYTES = DBYTES_W'(4 * PRACH_BINS_SHORT);
  localparam int unsigned SS_LO = 7;  // slot stride bits per partial product

  typedef enum logic [2:0] {
    IN_IDLE   = 3'd0,
    IN_CALC   = 3'd1,
    IN_DECIDE = 3'd2,
    IN_ADDR   = 3'd3,
    IN_LEN    = 3'd4,
    IN_STREAM = 3'd5,
    IN_SKIP   = 3'd6
  } in_state_e;

  in_state_e              state_r;

  // BLOCK REGISTER
  rx_blk_t                blk_r;
  logic                   blk_fire;
  logic      [RING_W-1:0] ring;
  logic      [       1:0] ant;
  logic                   first;

  assign blk_fire = i_blk_valid && o_blk_ready;
  assign ring     = {blk_r.job.prach, stream_car(blk_r.job.stream)};
  assign ant      = stream_ant(blk_r.job.stream);
  assign first    = (ant == 2'd0);

  always_ff @(posedge i_clk) begin
    if (blk_fire) blk_r <= i_blk;
  end

  // DATA SIZE: 28 N or 48 N bytes, PRACH 4 bytes a bin
  logic [DBYTES_W-1:0] dbytes_r;
  logic [DBYTES_W-1:0] dpad;
  logic [DBYTES_W-1:0] n_ext;

  assign n_ext = DBYTES_W'(blk_r.job.n_rb);
  assign dpad  = (dbytes_r + DBYTES_W'(BEAT_BYTES - 1)) & ~DBYTES_W'(BEAT_BYTES - 1);

  always_ff @(posedge i_clk) begin
    if (state_r == IN_CALC) begin
      if (blk_r.job.prach) begin
        dbytes_r <= (blk_r.job.n_rb[2:0] == 3'd4) ? PRACH_SHORT_BYTES : PRACH_LONG_BYTES;
      end else if (blk_r.job.comp) begin
        dbytes_r <= (n_ext << 5) - (n_ext << 2);
      end else begin
        dbytes_r <= (n_ext << 5) + (n_ext << 4);
      end
    end
  end

  assign o_try_dpad           = dpad;
  assign o_try_tag.sfn        = blk_r.job.sfn;
  assign o_try_tag.subframe   = blk_r.job.subframe;
  assign o_try_tag.symbol     = blk_r.job.symbol;
  assign o_try_tag.car        = stream_car(blk_r.job.stream);
  assign o_try_tag.prach      = blk_r.job.prach;
  assign o_try_tag.cp_ext     = blk_r.job.cp_ext;
  assign o_try_tag.n_rb       = blk_r.job.n_rb;
  assign o_try_tag.comp       = blk_r.job.comp;
  assign o_try_tag.last_of_sf = blk_r.job.last_of_sf;
  assign o_try_tag.dbytes     = dbytes_r;
  assign o_ant                = ant;

  // DECISION
  logic decide;
  logic start_wait;
  logic keep;

  assign decide     = (state_r == IN_DECIDE) && !i_flush;
  assign start_wait = first && !i_ring_idle[ring];
  assign keep       = first ? i_accept[ring] : i_keep[ring];

  always_comb begin
    o_try = '0;
    o_next = '0;
    o_try[ring] = decide && first && i_ring_idle[ring];
    o_next[ring] = decide && !first;
  end

  // ADDRESSES
  // Slot address BASE + PROD x SLOT_STRIDE and block offset
  // 64 + a x BLOCK_STRIDE. The ring's operands are registered first, and the
  // product is split into two partial products and recombined a stage later.
  // The stages run every cycle, and the block waits ADDR_STEPS cycles.
  localparam int unsigned SS_W = STRIDE_W - 6;
  localparam int unsigned PP_W = RX_RING_IDX_W + SS_LO;
  localparam int unsigned MUL_W = RX_RING_IDX_W + SS_W;

  // the slot count serves the rings only
  /* verilator lint_off UNUSEDSIGNAL */
  rx_ring_cfg_t                     cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [   ADDR_STEPS-1:0] addr_step_r;
  logic         [RX_RING_IDX_W-1:0] prod_op_r;
  logic         [         SS_W-1:0] ss_op_r;
  logic         [   AXI_ADDR_W-1:0] base_op_r;
  logic         [         PP_W-1:0] pp_lo_r;
  logic         [         PP_W-1:0] pp_hi_r;
  logic         [     STRIDE_W+1:0] bs_ant_r;
  logic         [        MUL_W-1:0] mul_r;
  logic         [     STRIDE_W+1:0] off_r;
  logic         [   AXI_ADDR_W-1:0] slot_addr_r;
  logic         [   AXI_ADDR_W-1:0] open_addr_r;
  logic         [   AXI_ADDR_W-1:0] blk_addr_r;
  logic         [     STRIDE_W+1:0] bs_ext;

  assign cfg    = i_ring_cfg[ring];
  assign bs_ext = (STRIDE_W + 2)'(cfg.block_stride);

  always_ff @(posedge i_clk) begin
    prod_op_r   <= i_ring_prod[ring];
    ss_op_r     <= cfg.slot_stride[STRIDE_W-1:6];
    base_op_r   <= cfg.base;
    open_addr_r <= i_slot_addr[ring];
    case (ant)
      2'd0:    bs_ant_r <= '0;
      2'd1:    bs_ant_r <= bs_ext;
      2'd2:    bs_ant_r <= bs_ext << 1;
      default: bs_ant_r <= bs_ext + (bs_ext << 1);
    endcase
    pp_lo_r     <= PP_W'(prod_op_r) * PP_W'(ss_op_r[SS_LO-1:0]);
    pp_hi_r     <= PP_W'(prod_op_r) * PP_W'(ss_op_r[SS_W-1:SS_LO]);
    off_r       <= bs_ant_r + (STRIDE_W + 2)'(HDR_BYTES);
    mul_r       <= (MUL_W'(pp_hi_r) << SS_LO) + MUL_W'(pp_lo_r);
    slot_addr_r <= base_op_r + (AXI_ADDR_W'(mul_r) << 6);
    blk_addr_r  <= (first ? slot_addr_r : open_addr_r) + AXI_ADDR_W'(off_r);
  end

  always_comb begin
    o_addr_valid       = '0;
    o_addr_valid[ring] = (state_r == IN_ADDR) && !i_flush && first && addr_step_r[ADDR_STEPS-1];
  end

  assign o_slot_addr = slot_addr_r;

  // BURSTS
  // Each burst is the least of 64 beats, the beats left in the block and the
  // beats to the next 4 KiB boundary. Its beats go into the write buffer and
  // it is queued for its address phase once the last one is in.
  logic [AXI_ADDR_W-1:0] addr_r;
  logic [          12:0] left_r;
  logic [    BLEN_W-1:0] len_r;
  logic [    BLEN_W-1:0] cnt_r;
  logic [           8:0] to_page;
  logic [          12:0] len_calc;
  logic                  beat_fire;
  logic                  burst_end;
  logic                  blk_end;
  logic                  streaming;

  always_comb begin
    to_page  = 9'(PAGE_BEATS_4K) - 9'(addr_r[11:4]);
    len_calc = 13'(AXI_MAX_BURST);
    if (left_r < len_calc) len_calc = left_r;
    if (13'(to_page) < len_calc) len_calc = 13'(to_page);
  end

  assign streaming = (state_r == IN_STREAM) && !i_flush;
  assign o_beat_ready = i_rst_n && (((state_r == IN_STREAM) && (cnt_r < len_r) &&
                        (i_wb_level < WBUF_LEVEL_W'(WBUF_DEPTH)) &&
                        (i_bq_level < BQ_LEVEL_W'(BQ_DEPTH))) ||
                        ((state_r == IN_SKIP) && (left_r != '0)));
  assign beat_fire = i_beat_valid && o_beat_ready;
  assign burst_end = streaming && beat_fire && (cnt_r + 1'b1 == len_r);
  assign blk_end = burst_end && (left_r == 13'd1);

  assign o_wb_push = beat_fire && (state_r == IN_STREAM);
  assign o_wb_data = i_beat_data;
  assign o_wb_commit = burst_end;
  assign o_wb_drop = (state_r == IN_STREAM) && i_flush;
  assign o_bq_push = burst_end;

  assign o_bq_burst.addr = addr_r;
  assign o_bq_burst.len = 8'(len_r - 1'b1);
  assign o_bq_burst.ring = ring;
  assign o_bq_burst.ant = ant;

  always_comb begin
    o_burst       = '0;
    o_burst[ring] = burst_end;
  end

  // BLOCK END
  logic lost_done;

  // A kept lost block ends at its decision, or after the slot address for a
  // first block.
  assign lost_done = blk_r.job.lost && (((state_r == IN_ADDR) && addr_step_r[ADDR_STEPS-1]) ||
                                        (decide && !first && keep));

  always_comb begin
    o_blk_done       = '0;
    o_blk_done[ring] = blk_end || (lost_done && !i_flush);
  end

  assign o_done_lost = blk_r.job.lost;
  assign o_done_sat  = blk_r.job.sat || (blk_end && i_beat_sat);

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= IN_IDLE;
      addr_step_r <= '0;
      cnt_r       <= '0;
    end else begin
      addr_step_r <= '0;
      case (state_r)
        IN_IDLE: if (blk_fire) state_r <= IN_CALC;
        IN_CALC: state_r <= IN_DECIDE;
        IN_DECIDE: begin
          if (i_flush) begin
            state_r <= IN_SKIP;
          end else if (start_wait) begin
            state_r <= IN_DECIDE;
          end else if (!keep) begin
            state_r <= IN_SKIP;
          end else if (blk_r.job.lost && !first) begin
            state_r <= IN_IDLE;
          end else begin
            state_r     <= IN_ADDR;
            addr_step_r <= 1;
          end
        end
        IN_ADDR: begin
          addr_step_r <= addr_step_r << 1;
          if (i_flush) begin
            state_r <= IN_SKIP;
          end else if (addr_step_r[ADDR_STEPS-1]) begin
            state_r <= blk_r.job.lost ? IN_IDLE : IN_LEN;
          end
        end
        IN_LEN: begin
          cnt_r   <= '0;
          state_r <= i_flush ? IN_SKIP : IN_STREAM;
        end
        IN_STREAM: begin
          if (beat_fire) cnt_r <= cnt_r + 1'b1;
          if (i_flush) begin
            state_r <= IN_SKIP;
          end else if (blk_end) begin
            state_r <= IN_IDLE;
          end else if (burst_end) begin
            state_r <= IN_LEN;
          end
        end
        default: if ((left_r == 13'd0) || ((left_r == 13'd1) && beat_fire)) state_r <= IN_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
      len_r  <= '0;
    end else begin
      if (state_r == IN_CALC) begin
        left_r <= blk_r.beats;
      end else if (beat_fire) begin
        left_r <= left_r - 1'b1;
      end
      if (state_r == IN_LEN) len_r <= BLEN_W'(len_calc);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == IN_ADDR) begin
      addr_r <= blk_addr_r;
    end else if (burst_end) begin
      addr_r <= addr_r + (AXI_ADDR_W'(len_r) << 4);
    end
  end

  assign o_blk_ready = i_rst_n && (state_r == IN_IDLE);
  assign o_busy      = (state_r != IN_IDLE);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_beats_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (decide && keep && !start_wait) |->
                   (blk_r.beats == (blk_r.job.lost ? 13'd0 : 13'(dpad >> 4))))
  else $error("tba_rxdma_in: block of %0d beats, %0d expected", blk_r.beats, dpad >> 4);

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_push |-> (cnt_r < len_r))
  else $error("tba_rxdma_in: beat beyond its burst");

  a_burst_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_bq_push |-> (len_r != '0) && (len_r <= BLEN_W'(AXI_MAX_BURST)) &&
                   ((13'(addr_r[11:4]) + 13'(len_r)) <= 13'(PAGE_BEATS_4K)))
  else $error("tba_rxdma_in: burst of %0d beats at %h", len_r, addr_r);
`endif

endmodule
