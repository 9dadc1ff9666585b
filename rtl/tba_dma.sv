// AXI4 DMA with one descriptor ring per carrier, grid fetch into tba_grid and status write-back.
module tba_dma
  import tba_pkg::*;
  import tba_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cyc_t i_out_time,

    // AXI4 master
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [           1:0] i_axi_bresp,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,

    // rings
    input  ring_cfg_t [      N_CAR-1:0]                 i_ring_cfg,
    input  logic      [      N_CAR-1:0]                 i_ring_en,
    input  logic      [      N_CAR-1:0]                 i_ring_abort,
    input  logic      [      N_CAR-1:0][RING_IDX_W-1:0] i_ring_tail,
    input  logic      [      N_CAR-1:0]                 i_ring_tail_wr,
    output logic      [      N_CAR-1:0][RING_IDX_W-1:0] o_ring_head,
    output logic      [      N_CAR-1:0][           1:0] o_ring_state,
    output logic      [      N_CAR-1:0]                 o_ring_stop,   // running ring stopped, not by a flush
    input  logic      [DESC_LEAD_W-1:0]                 i_desc_lead,
    input  logic                                        i_flush,
    output logic                                        o_busy,

    // scheduler
    input  logic      i_sym_valid,
    input  dma_sym_t  i_sym,
    output logic      o_sym_ready,
    output logic      o_desc_res_valid,
    output desc_res_t o_desc_res,
    output logic      o_grid_done_valid,
    output job_id_t   o_grid_done,
    output logic      o_grid_err_valid,
    output job_id_t   o_grid_err,
    input  logic      i_job_zero_valid,
    input  job_zero_t i_job_zero,

    // grid store
    output logic                      o_grid_wvalid,
    output grid_beat_t                o_grid_wbeat,
    input  logic                      i_grid_wready,
    input  logic       [N_STREAM-1:0] i_slot_free,

    output evt_t o_evt
);

  localparam int unsigned DF_DEPTH = 4;
  localparam int unsigned DF_W = 2;
  localparam int unsigned EVT_CNT_W = 4;

  // DEADLINE OFFSET
  logic [31:0] lead_r;

  always_ff @(posedge i_clk) begin
    lead_r <= GRID_LEAD + 32'(i_desc_lead);
  end

  // RING ENGINES
  logic        [     N_CAR-1:0]                            sym_space;
  logic        [     N_CAR-1:0]                            ring_sym_valid;
  logic        [     N_CAR-1:0]                            res_valid;
  desc_res_t   [     N_CAR-1:0]                            res;
  logic        [     N_CAR-1:0]                            res_ack;
  logic        [     N_CAR-1:0]                            evt_late;
  logic        [     N_CAR-1:0]                            evt_invalid;
  logic        [     N_CAR-1:0]                            evt_missing;
  logic        [     N_CAR-1:0]                            evt_desc_err;
  logic        [     N_CAR-1:0]                            dreq_valid;
  logic        [     N_CAR-1:0][AXI_ADDR_W-1:0]            dreq_addr;
  logic        [     N_CAR-1:0][   ENTRY_W-1:0]            dreq_entry;
  logic        [     N_CAR-1:0]                            dreq_ack;
  logic        [     N_CAR-1:0]                            dd_valid;
  logic        [     N_CAR-1:0][   N_ENTRY-1:0]            e_match;
  logic        [     N_CAR-1:0][   N_ENTRY-1:0][N_ANT-1:0] e_wait;
  cyc_t        [     N_CAR-1:0][   N_ENTRY-1:0]            e_time;
  logic        [     N_CAR-1:0][   N_ENTRY-1:0][SEQ_W-1:0] e_seq;
  desc_t       [     N_CAR-1:0][   N_ENTRY-1:0]            e_desc;
  logic        [     N_CAR-1:0][   ENTRY_W-1:0]            old;
  logic        [     N_CAR-1:0]                            drop;
  logic        [     N_CAR-1:0]                            start_valid;
  logic        [   ENTRY_W-1:0]                            start_entry;
  logic        [           1:0]                            start_ant;
  logic        [  N_STREAM-1:0]                            job_end;
  logic        [  N_STREAM-1:0]                            job_end_ok;
  logic        [  N_STREAM-1:0]                            job_end_err;
  logic        [  N_STREAM-1:0][   ENTRY_W-1:0]            job_end_entry;
  logic        [     N_CAR-1:0]                            wreq_valid;
  logic        [     N_CAR-1:0][AXI_ADDR_W-1:0]            wreq_addr;
  logic        [     N_CAR-1:0][          31:0]            wreq_data;
  logic        [     N_CAR-1:0][   ENTRY_W-1:0]            wreq_entry;
  logic        [     N_CAR-1:0]                            wreq_ack;
  logic        [     N_CAR-1:0]                            wdone;
  logic        [   ENTRY_W-1:0]                            wdone_entry;
  logic        [     N_CAR-1:0]                            ring_busy;
  ring_state_e [     N_CAR-1:0]                            ring_state;
  logic                                                    sym_ready_r;
  logic                                                    drain_r;
  logic                                                    work_busy;

  // descriptor beat toward the rings
  logic                                                    df_car;
  logic        [   ENTRY_W-1:0]                            df_entry;
  logic        [           1:0]                            dbeat_r;
  logic                                                    r_valid_r;
  logic        [  AXI_ID_W-1:0]                            r_id_r;
  logic        [AXI_DATA_W-1:0]                            r_data_r;
  logic        [           1:0]                            r_resp_r;
  logic                                                    r_last_r;
  logic                                                    r_desc;

  assign r_desc = r_valid_r && (r_id_r == AXI_ID_DESC);

  for (genvar c = 0; c < N_CAR; c++) begin : g_ring
    assign ring_sym_valid[c] = i_sym_valid && sym_ready_r && (i_sym.car == 1'(unsigned'(c)));
    assign dd_valid[c] = r_desc && (df_car == 1'(unsigned'(c)));

    tba_dma_ring #(
        .CAR(c)
    ) u_ring (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_out_time(i_out_time),
        .i_lead(lead_r),
        .i_cfg(i_ring_cfg[c]),
        .i_en(i_ring_en[c]),
        .i_abort(i_ring_abort[c]),
        .i_flush(i_flush),
        .i_hold(i_flush || drain_r),
        .i_tail(i_ring_tail[c]),
        .i_tail_wr(i_ring_tail_wr[c]),
        .o_head(o_ring_head[c]),
        .o_state(ring_state[c]),
        .i_sym_valid(ring_sym_valid[c]),
        .i_sym(i_sym),
        .o_sym_space(sym_space[c]),
        .o_res_valid(res_valid[c]),
        .o_res(res[c]),
        .i_res_ack(res_ack[c]),
        .o_evt_late(evt_late[c]),
        .o_evt_invalid(evt_invalid[c]),
        .o_evt_missing(evt_missing[c]),
        .o_evt_bus_err(evt_desc_err[c]),
        .o_dreq_valid(dreq_valid[c]),
        .o_dreq_addr(dreq_addr[c]),
        .o_dreq_entry(dreq_entry[c]),
        .i_dreq_ack(dreq_ack[c]),
        .i_dd_valid(dd_valid[c]),
        .i_dd_entry(df_entry),
        .i_dd_beat(dbeat_r),
        .i_dd_data(r_data_r),
        .i_dd_err(r_resp_r != AXI_RESP_OKAY),
        .i_dd_last(r_last_r),
        .o_e_match(e_match[c]),
        .o_e_wait(e_wait[c]),
        .o_e_time(e_time[c]),
        .o_e_seq(e_seq[c]),
        .o_e_desc(e_desc[c]),
        .o_old(old[c]),
        .o_drop(drop[c]),
        .i_start_valid(start_valid[c]),
        .i_start_entry(start_entry),
        .i_start_ant(start_ant),
        .i_end({job_end[6+c], job_end[4+c], job_end[2+c], job_end[c]}),
        .i_end_ok({job_end_ok[6+c], job_end_ok[4+c], job_end_ok[2+c], job_end_ok[c]}),
        .i_end_err({job_end_err[6+c], job_end_err[4+c], job_end_err[2+c], job_end_err[c]}),
        .i_end_entry({
          job_end_entry[6+c], job_end_entry[4+c], job_end_entry[2+c], job_end_entry[c]
        }),
        .i_zero_valid(i_job_zero_valid),
        .i_zero(i_job_zero),
        .o_wreq_valid(wreq_valid[c]),
        .o_wreq_addr(wreq_addr[c]),
        .o_wreq_data(wreq_data[c]),
        .o_wreq_entry(wreq_entry[c]),
        .i_wreq_ack(wreq_ack[c]),
        .i_wdone(wdone[c]),
        .i_wdone_entry(wdone_entry),
        .o_busy(ring_busy[c])
    );

    assign o_ring_state[c] = ring_state[c];
  end

  // SYMBOL INPUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_ready_r <= 1'b0;
    end else begin
      sym_ready_r <= &sym_space;
    end
  end

  assign o_sym_ready = sym_ready_r;

  // DESCRIPTOR RESULTS
  logic      res_prio_r;
  logic      res_pick;
  logic      res_out_valid_r;
  desc_res_t res_out_r;

  assign res_pick = res_valid[1] && (!res_valid[0] || res_prio_r);

  always_comb begin
    res_ack = '0;
    res_ack[res_pick] = |res_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_prio_r      <= 1'b0;
      res_out_valid_r <= 1'b0;
    end else begin
      res_out_valid_r <= |res_valid;
      if (|res_valid) res_prio_r <= !res_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (|res_valid) res_out_r <= res[res_pick];
  end

  assign o_desc_res_valid = res_out_valid_r;
  assign o_desc_res       = res_out_r;

  // GRID FETCH ENGINE
  logic                  greq_valid;
  logic [AXI_ADDR_W-1:0] greq_addr;
  logic [           7:0] greq_len;
  logic                  greq_ack;
  logic                  grid_room;
  logic                  rfire;
  logic                  rfire_grid;
  logic                  evt_grid_err;
  logic                  grid_busy;

  tba_dma_grid u_grid (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_e_match    (e_match),
      .i_e_wait     (e_wait),
      .i_e_time     (e_time),
      .i_e_seq      (e_seq),
      .i_e_desc     (e_desc),
      .i_old        (old),
      .i_drop       (drop),
      .o_start_valid(start_valid),
      .o_start_entry(start_entry),
      .o_start_ant  (start_ant),
      .o_end        (job_end),
      .o_end_ok     (job_end_ok),
      .o_end_err    (job_end_err),
      .o_end_entry  (job_end_entry),
      .i_zero_valid (i_job_zero_valid),
      .i_zero       (i_job_zero),
      .i_slot_free  (i_slot_free),
      .i_flush      (i_flush),
      .o_req_valid  (greq_valid),
      .o_req_addr   (greq_addr),
      .o_req_len    (greq_len),
      .i_req_ack    (greq_ack),
      .i_rfire      (rfire_grid),
      .i_beat_valid (r_valid_r && !r_desc),
      .i_beat_data  (r_data_r),
      .i_beat_resp  (r_resp_r),
      .i_beat_last  (r_last_r),
      .o_room       (grid_room),
      .o_grid_wvalid(o_grid_wvalid),
      .o_grid_wbeat (o_grid_wbeat),
      .i_grid_wready(i_grid_wready),
      .o_done_valid (o_grid_done_valid),
      .o_done       (o_grid_done),
      .o_err_valid  (o_grid_err_valid),
      .o_err        (o_grid_err),
      .o_evt_bus_err(evt_grid_err),
      .o_busy       (grid_busy)
  );

  // READ ADDRESS CHANNEL
  // At most eight reads in flight and seven of them for grids, so a descriptor always finds a slot.
  logic                  arvalid_r;
  logic [AXI_ADDR_W-1:0] araddr_r;
  logic [           7:0] arlen_r;
  logic [  AXI_ID_W-1:0] arid_r;
  logic [    INFL_W-1:0] rd_total_r;
  logic [    INFL_W-1:0] rd_grid_r;
  logic                  ar_free;
  logic                  desc_go;
  logic                  desc_pick;
  logic                  dprio_r;
  logic                  rd_done;
  logic                  rd_done_grid;
  logic [        DF_W:0] df_cnt_r;

  assign ar_free = !arvalid_r || i_axi_arready;
  assign desc_pick = dreq_valid[1] && (!dreq_valid[0] || dprio_r);
  assign desc_go   = ar_free && (|dreq_valid) && (rd_total_r < INFL_W'(AXI_MAX_READS)) &&
                     (df_cnt_r < (DF_W + 1)'(DF_DEPTH));
  assign greq_ack  = ar_free && !desc_go && greq_valid &&
                     (rd_total_r < INFL_W'(AXI_MAX_READS)) &&
                     (rd_grid_r < INFL_W'(MAX_GRID_READS));

  always_comb begin
    dreq_ack = '0;
    dreq_ack[desc_pick] = desc_go;
  end

  assign rd_done      = r_valid_r && r_last_r;
  assign rd_done_grid = rd_done && !r_desc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r  <= 1'b0;
      dprio_r    <= 1'b0;
      rd_total_r <= '0;
      rd_grid_r  <= '0;
    end else begin
      if (desc_go || greq_ack) begin
        arvalid_r <= 1'b1;
      end else if (i_axi_arready) begin
        arvalid_r <= 1'b0;
      end
      if (desc_go) dprio_r <= !desc_pick;
      rd_total_r <= rd_total_r + INFL_W'(desc_go || greq_ack) - INFL_W'(rd_done);
      rd_grid_r  <= rd_grid_r + INFL_W'(greq_ack) - INFL_W'(rd_done_grid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (desc_go) begin
      araddr_r <= dreq_addr[desc_pick];
      arlen_r  <= 8'(DESC_BEATS - 1);
      arid_r   <= AXI_ID_DESC;
    end else if (greq_ack) begin
      araddr_r <= greq_addr;
      arlen_r  <= greq_len;
      arid_r   <= AXI_ID_GRID;
    end
  end

  // AXI valid and ready outputs are gated with the reset so that they are low in its first
  // cycle too, before the registers have seen a reset edge.
  assign o_axi_arvalid = arvalid_r && i_rst_n;
  assign o_axi_araddr  = araddr_r;
  assign o_axi_arlen   = arlen_r;
  assign o_axi_arsize  = AXI_SIZE_16B;
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_arid    = arid_r;
  assign o_axi_arcache = AXI_CACHE_RD;
  assign o_axi_arprot  = 3'd0;

  // DESCRIPTOR READS IN FLIGHT
  logic [DF_DEPTH-1:0]              df_car_r;
  logic [DF_DEPTH-1:0][ENTRY_W-1:0] df_entry_r;
  logic [    DF_W-1:0]              df_wr_r;
  logic [    DF_W-1:0]              df_rd_r;
  logic                             df_pop;

  assign df_pop   = r_desc && r_last_r;
  assign df_car   = df_car_r[df_rd_r];
  assign df_entry = df_entry_r[df_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      df_wr_r  <= '0;
      df_rd_r  <= '0;
      df_cnt_r <= '0;
      dbeat_r  <= '0;
    end else begin
      if (desc_go) df_wr_r <= df_wr_r + 1'b1;
      if (df_pop) df_rd_r <= df_rd_r + 1'b1;
      df_cnt_r <= df_cnt_r + (DF_W + 1)'(desc_go) - (DF_W + 1)'(df_pop);
      if (r_desc) dbeat_r <= r_last_r ? 2'd0 : dbeat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (desc_go) begin
      df_car_r[df_wr_r]   <= desc_pick;
      df_entry_r[df_wr_r] <= dreq_entry[desc_pick];
    end
  end

  // READ DATA CHANNEL
  // RREADY looks at RID so that a descriptor beat is taken while the grid path is full.
  logic rready_en_r;

  assign o_axi_rready = rready_en_r && i_rst_n && ((i_axi_rid == AXI_ID_DESC) || grid_room);
  assign rfire        = i_axi_rvalid && o_axi_rready;
  assign rfire_grid   = rfire && (i_axi_rid != AXI_ID_DESC);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_en_r <= 1'b0;
      r_valid_r   <= 1'b0;
    end else begin
      rready_en_r <= 1'b1;
      r_valid_r   <= rfire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rfire) begin
      r_id_r   <= i_axi_rid;
      r_data_r <= i_axi_rdata;
      r_resp_r <= i_axi_rresp;
      r_last_r <= i_axi_rlast;
    end
  end

  // STATUS WRITER
  logic evt_wr_err;
  logic wr_busy;

  tba_dma_wr u_wr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (wreq_valid),
      .i_req_addr   (wreq_addr),
      .i_req_data   (wreq_data),
      .i_req_entry  (wreq_entry),
      .o_req_ack    (wreq_ack),
      .o_done       (wdone),
      .o_done_entry (wdone_entry),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot (o_axi_awprot),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .i_axi_bresp  (i_axi_bresp),
      .i_axi_bid    (i_axi_bid),
      .o_evt_bus_err(evt_wr_err),
      .o_busy       (wr_busy)
  );

  // EVENT COUNTERS
  // Several sources can report the same event in one cycle, so each kind is counted out one per cycle.
  logic [EVT_CNT_W-1:0] cnt_late_r;
  logic [EVT_CNT_W-1:0] cnt_invalid_r;
  logic [EVT_CNT_W-1:0] cnt_missing_r;
  logic [EVT_CNT_W-1:0] cnt_bus_r;
  evt_t                 evt_r;

  function automatic logic [EVT_CNT_W-1:0] evt_next(logic [EVT_CNT_W-1:0] cnt, logic [2:0] add);
    return cnt + EVT_CNT_W'(add) - EVT_CNT_W'(cnt != '0);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_late_r    <= '0;
      cnt_invalid_r <= '0;
      cnt_missing_r <= '0;
      cnt_bus_r     <= '0;
      evt_r         <= '0;
    end else begin
      cnt_late_r <= evt_next(cnt_late_r, 3'(unsigned'($countones(evt_late))));
      cnt_invalid_r <= evt_next(cnt_invalid_r, 3'(unsigned'($countones(evt_invalid))));
      cnt_missing_r <= evt_next(cnt_missing_r, 3'(unsigned'($countones(evt_missing))));
      cnt_bus_r <= evt_next(
          cnt_bus_r, 3'(unsigned'($countones({evt_desc_err, evt_grid_err, evt_wr_err})))
      );
      evt_r <= '0;
      evt_r.late_desc <= (cnt_late_r != '0);
      evt_r.invalid_desc <= (cnt_invalid_r != '0);
      evt_r.missing_desc <= (cnt_missing_r != '0);
      evt_r.bus_err <= (cnt_bus_r != '0);
    end
  end

  assign o_evt = evt_r;

  // FLUSH DRAIN
  // Ring stop toward the scheduler
  // A flush reaches the scheduler on its own path, so only aborts and dropped enables of a
  // running ring count here. An abort pulse on an idle ring stops nothing.
  assign o_ring_stop = drop & {N_CAR{!i_flush}};

  // Busy covers only the drain of the work in flight at a flush. Ring restarts wait for its
  // end, so a ring enabled early cannot keep the flush from ending.
  assign work_busy = (|ring_busy) || grid_busy || wr_busy || (rd_total_r != '0) || arvalid_r ||
                     r_valid_r || res_out_valid_r || (cnt_late_r != '0) ||
                     (cnt_invalid_r != '0) || (cnt_missing_r != '0) || (cnt_bus_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= 1'b0;
    end else if (i_flush) begin
      drain_r <= 1'b1;
    end else if (!work_busy) begin
      drain_r <= 1'b0;
    end
  end

  assign o_busy = drain_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_axi_arvalid && !i_axi_arready) |=>
                   o_axi_arvalid && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arlen
  ) && $stable(
      o_axi_arid
  ))
  else $error("tba_dma: AR changed before its handshake");

  a_reads_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (rd_total_r <= INFL_W'(AXI_MAX_READS)) &&
                   (rd_grid_r <= INFL_W'(MAX_GRID_READS)))
  else $error("tba_dma: too many reads in flight");

  a_rid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_axi_rvalid |-> (i_axi_rid == AXI_ID_DESC) || (i_axi_rid == AXI_ID_GRID))
  else $error("tba_dma: read data with a foreign ID");

  a_desc_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_desc |-> df_cnt_r != '0)
  else $error("tba_dma: descriptor data with no descriptor read in flight");

  a_hold_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   drain_r |-> (ring_state[0] != RING_RUNNING) && (ring_state[1] != RING_RUNNING))
  else $error("tba_dma: ring running during a flush drain");

  a_evt_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_bus_r < 4'd12)
  else $error("tba_dma: event backlog");
`endif

endmodule
