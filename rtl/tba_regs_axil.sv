// AXI4-Lite write and read channels of the register file.
module tba_regs_axil
  import tba_pkg::*;
  import tba_regs_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_axil_awvalid,
    output logic                      o_axil_awready,
    input  logic  [  AXIL_ADDR_W-1:0] i_axil_awaddr,
    // every access is allowed, whatever its protection bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [              2:0] i_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_axil_wvalid,
    output logic                      o_axil_wready,
    input  logic  [  AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic  [AXIL_DATA_W/8-1:0] i_axil_wstrb,
    output logic                      o_axil_bvalid,
    input  logic                      i_axil_bready,
    output logic  [              1:0] o_axil_bresp,
    input  logic                      i_axil_arvalid,
    output logic                      o_axil_arready,
    input  logic  [  AXIL_ADDR_W-1:0] i_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [              2:0] i_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      o_axil_rvalid,
    input  logic                      i_axil_rready,
    output logic  [  AXIL_DATA_W-1:0] o_axil_rdata,
    output logic  [              1:0] o_axil_rresp,
    output logic                      o_wr_fire,
    output addr_t                     o_wr_addr,
    output word_t                     o_wr_data,
    output strb_t                     o_wr_strb,
    input  logic                      i_wr_hold,
    input  logic                      i_wr_ok,
    output addr_t                     o_rd_addr,
    input  word_t                     i_rd_data,
    input  logic                      i_rd_hit
);

  // WRITE CHANNELS
  logic awready_r;
  logic wready_r;
  logic bvalid_r;
  logic [1:0] bresp_r;
  logic aw_held_r;
  logic w_held_r;
  addr_t aw_addr_r;
  word_t w_data_r;
  strb_t w_strb_r;
  logic aw_hs;
  logic w_hs;
  logic aw_have;
  logic w_have;
  logic wr_fire;
  /* verilator lint_off UNUSEDSIGNAL */
  addr_t wr_addr;  // bits [1:0] ignored, every access is a whole word
  /* verilator lint_on UNUSEDSIGNAL */
  logic aw_held_nxt;
  logic w_held_nxt;
  logic bvalid_nxt;

  // READ CHANNELS
  logic arready_r;
  logic rd_s1_r;
  logic rd_s2_r;
  logic rvalid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  addr_t rd_addr_r;  // bits [1:0] ignored
  /* verilator lint_on UNUSEDSIGNAL */
  word_t grp_data_r;
  logic grp_hit_r;
  word_t rdata_r;
  logic [1:0] rresp_r;
  logic ar_hs;
  logic rd_busy_nxt;

  // AXI WRITE HANDSHAKE
  // A write takes effect at the clock edge that completes the later of its
  // AW and W handshakes, so the register and BVALID change in the same cycle.
  // While i_wr_hold is high both transfers stay in their holding registers.
  assign aw_hs       = i_axil_awvalid && o_axil_awready;
  assign w_hs        = i_axil_wvalid && o_axil_wready;
  assign aw_have     = aw_held_r || aw_hs;
  assign w_have      = w_held_r || w_hs;
  assign wr_fire     = aw_have && w_have && !i_wr_hold;
  assign wr_addr     = aw_held_r ? aw_addr_r : i_axil_awaddr;
  assign aw_held_nxt = aw_have && !wr_fire;
  assign w_held_nxt  = w_have && !wr_fire;
  assign bvalid_nxt  = wr_fire || (bvalid_r && !i_axil_bready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awready_r <= 1'b0;
      wready_r  <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= AXI_RESP_OKAY;
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
    end else begin
      awready_r <= !aw_held_nxt && !bvalid_nxt;
      wready_r  <= !w_held_nxt && !bvalid_nxt;
      bvalid_r  <= bvalid_nxt;
      aw_held_r <= aw_held_nxt;
      w_held_r  <= w_held_nxt;
      if (wr_fire) begin
        bresp_r <= i_wr_ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_hs) begin
      aw_addr_r <= i_axil_awaddr;
    end
    if (w_hs) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
  end

  assign o_wr_fire      = wr_fire;
  assign o_wr_addr      = {wr_addr[AXIL_ADDR_W-1:2], 2'b00};
  assign o_wr_data      = w_held_r ? w_data_r : i_axil_wdata;
  assign o_wr_strb      = w_held_r ? w_strb_r : i_axil_wstrb;

  // Ready and response valid are held low while the block is in reset
  assign o_axil_awready = awready_r && i_rst_n;
  assign o_axil_wready  = wready_r && i_rst_n;
  assign o_axil_bvalid  = bvalid_r && i_rst_n;
  assign o_axil_bresp   = bresp_r;

  // AXI READ
  // Three cycles from AR to R: group multiplexers, then the group select.
  assign ar_hs          = i_axil_arvalid && o_axil_arready;
  assign rd_busy_nxt    = ar_hs || rd_s1_r || rd_s2_r || (rvalid_r && !i_axil_rready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arready_r <= 1'b0;
      rd_s1_r   <= 1'b0;
      rd_s2_r   <= 1'b0;
      rvalid_r  <= 1'b0;
    end else begin
      arready_r <= !rd_busy_nxt;
      rd_s1_r   <= ar_hs;
      rd_s2_r   <= rd_s1_r;
      rvalid_r  <= rd_s2_r || (rvalid_r && !i_axil_rready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_hs) begin
      rd_addr_r <= i_axil_araddr;
    end
    if (rd_s1_r) begin
      grp_data_r <= i_rd_data;
      grp_hit_r  <= i_rd_hit;
    end
    if (rd_s2_r) begin
      rdata_r <= grp_hit_r ? grp_data_r : '0;
      rresp_r <= grp_hit_r ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end
  end

  assign o_rd_addr      = {rd_addr_r[AXIL_ADDR_W-1:2], 2'b00};
  assign o_axil_arready = arready_r && i_rst_n;
  assign o_axil_rvalid  = rvalid_r && i_rst_n;
  assign o_axil_rdata   = rdata_r;
  assign o_axil_rresp   = rresp_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_held_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bvalid_r |-> !aw_held_r && !w_held_r);
  a_both_held_only_on_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_held_r && w_held_r |-> $past(
      i_wr_hold
  ));
  a_bvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));
  a_rvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ));
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rd_s1_r || rd_s2_r || rvalid_r) |-> !o_axil_arready);
  a_read_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({rd_s1_r, rd_s2_r, rvalid_r}));
  a_reset_quiet :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_axil_awready && !o_axil_wready && !o_axil_arready && !o_axil_bvalid && !o_axil_rvalid);
`endif

endmodule
