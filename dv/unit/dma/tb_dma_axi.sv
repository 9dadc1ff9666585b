`timescale 1ns / 1ps

// DDR model: AXI4 slave with random latency, back-pressure, in-order data per ID and error injection.
module tb_dma_axi
  import tba_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  longint                cyc,

    input  logic                  arvalid,
    output logic                  arready,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [7:0]            arlen,
    input  logic [2:0]            arsize,
    input  logic [1:0]            arburst,
    input  logic [AXI_ID_W-1:0]   arid,
    input  logic [3:0]            arcache,
    input  logic [2:0]            arprot,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [1:0]            rresp,
    output logic                  rlast,
    output logic [AXI_ID_W-1:0]   rid,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [7:0]            awlen,
    input  logic [2:0]            awsize,
    input  logic [1:0]            awburst,
    input  logic [AXI_ID_W-1:0]   awid,
    input  logic [3:0]            awcache,
    input  logic [2:0]            awprot,
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    output logic                  bvalid,
    input  logic                  bready,
    output logic [1:0]            bresp,
    output logic [AXI_ID_W-1:0]   bid
);

  // SETTINGS (set by the testbench)
  int lat_min = 0;
  int lat_max = 983;
  int ar_stall_pct = 10;
  int r_gap_pct = 10;
  int w_stall_pct = 10;
  int b_lat_max = 200;
  int rd_err_pct_grid = 0;
  int rd_err_pct_desc = 0;
  int wr_err_pct = 0;

  // STATISTICS
  int     n_ar = 0;
  int     n_ar_grid = 0;
  int     n_ar_desc = 0;
  int     n_split_4k = 0;
  int     max_rd_out = 0;
  int     max_grid_out = 0;
  int     n_desc_at_full = 0;  // descriptor AR accepted while seven grid bursts were out
  int     n_err_grid = 0;
  int     n_err_desc = 0;
  int     n_err_wr = 0;
  int     n_wr = 0;
  int     max_wr_out = 0;
  int     n_errors = 0;
  longint err_grid_addr[$];  // first address of each grid burst that returned an error
  longint err_desc_addr[$];
  longint err_wr_addr[$];

  // MEMORY, 16-byte words
  logic [127:0] mem[longint];

  function automatic logic [127:0] rd_word(longint addr);
    longint k;
    k = addr >>> 4;
    return mem.exists(k) ? mem[k] : 128'd0;
  endfunction

  function automatic void wr_word(longint addr, logic [127:0] data);
    mem[addr >>> 4] = data;
  endfunction

  function automatic void wr_bytes(longint addr, logic [127:0] data, logic [15:0] strb);
    logic [127:0] w;
    w = rd_word(addr);
    for (int b = 0; b < 16; b++) if (strb[b]) w[8*b+:8] = data[8*b+:8];
    wr_word(addr, w);
  endfunction

  function automatic void fail(string msg);
    n_errors++;
    $error("tb_dma_axi: %s", msg);
  endfunction

  // READ SIDE
  typedef struct {
    longint addr;
    int     len;
    int     id;
    longint ready;
    int     beat;
    int     err_beat;
  } rburst_t;

  rburst_t rq[2][$];  // 0 grid, 1 descriptor
  int      rd_out = 0;
  int      grid_out = 0;
  int      cur_q = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      rq[0].delete();
      rq[1].delete();
      rd_out   = 0;
      grid_out = 0;
      cur_q    = -1;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
    end else begin
      // address channel
      if (arvalid && arready) begin
        rburst_t b;
        longint  first;
        longint  last_byte;
        b.addr = longint'(araddr);
        b.len = int'(arlen) + 1;
        b.id = int'(arid);
        b.ready = cyc + $urandom_range(lat_min, lat_max);
        b.beat = 0;
        b.err_beat = -1;
        first = b.addr;
        last_byte = b.addr + 16 * b.len - 1;
        if (arsize != 3'd4 || arburst != 2'b01 || arcache != 4'b0011 || arprot != 3'd0)
          fail("AR attributes");
        if (b.addr[3:0] != 0) fail("AR not 16-byte aligned");
        if ((first >>> 12) != (last_byte >>> 12)) fail($sformatf("AR crosses 4 KiB at %h", first));
        if (b.len > AXI_MAX_BURST) fail("AR longer than 64 beats");
        n_ar++;
        rd_out++;
        if (arid == AXI_ID_GRID) begin
          if (grid_out == AXI_MAX_READS - 1) fail("eighth grid burst in flight");
          grid_out++;
          n_ar_grid++;
          if ($urandom_range(0, 99) < rd_err_pct_grid) b.err_beat = $urandom_range(0, b.len - 1);
          rq[0].push_back(b);
        end else if (arid == AXI_ID_DESC) begin
          if (b.len != 4 || b.addr[5:0] != 0) fail("descriptor read shape");
          if (grid_out == AXI_MAX_READS - 1) n_desc_at_full++;
          n_ar_desc++;
          if ($urandom_range(0, 99) < rd_err_pct_desc) b.err_beat = $urandom_range(0, 3);
          rq[1].push_back(b);
        end else begin
          fail("AR with a foreign ID");
        end
        if (rd_out > AXI_MAX_READS) fail("more than eight reads in flight");
        if (rd_out > max_rd_out) max_rd_out = rd_out;
        if (grid_out > max_grid_out) max_grid_out = grid_out;
      end
      arready <= ($urandom_range(0, 99) >= ar_stall_pct);

      // data channel
      if (rvalid && rid == AXI_ID_DESC && !rready) fail("descriptor beat stalled");
      if (rvalid && rready) begin
        rq[cur_q][0].beat++;
        if (rq[cur_q][0].beat == rq[cur_q][0].len) begin
          if (rq[cur_q][0].err_beat >= 0) begin
            if (cur_q == 0) begin
              err_grid_addr.push_back(rq[0][0].addr);
              n_err_grid++;
            end else begin
              err_desc_addr.push_back(rq[1][0].addr);
              n_err_desc++;
            end
          end
          void'(rq[cur_q].pop_front());
          rd_out--;
          if (cur_q == 0) grid_out--;
        end
        rvalid <= 1'b0;
        cur_q = -1;
      end
      if (!rvalid || rready) begin
        bit ok[2];
        int pick;
        for (int q = 0; q < 2; q++) ok[q] = (rq[q].size() != 0) && (rq[q][0].ready <= cyc);
        pick = -1;
        if (ok[0] && ok[1]) pick = $urandom_range(0, 1);
        else if (ok[0]) pick = 0;
        else if (ok[1]) pick = 1;
        if (pick >= 0 && $urandom_range(0, 99) >= r_gap_pct) begin
          rburst_t b;
          b = rq[pick][0];
          cur_q = pick;
          rvalid <= 1'b1;
          rid    <= AXI_ID_W'(b.id);
          rdata  <= rd_word(b.addr + 16 * b.beat);
          rresp  <= (b.err_beat >= 0 && b.beat >= b.err_beat) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          rlast  <= (b.beat == b.len - 1);
        end else begin
          rvalid <= 1'b0;
          cur_q = -1;
        end
      end
    end
  end

  // WRITE SIDE
  typedef struct {
    longint addr;
    longint due;
    bit     err;
  } wr_t;

  longint aw_q[$];
  wr_t    b_q[$];
  int     wr_out = 0;
  logic [127:0] w_data_q[$];
  logic [15:0]  w_strb_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_q.delete();
      b_q.delete();
      w_data_q.delete();
      w_strb_q.delete();
      wr_out = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        if (awlen != 8'd0 || awsize != 3'd4 || awburst != 2'b01 || awid != AXI_ID_STATUS ||
            awcache != 4'b0011 || awprot != 3'd0)
          fail("AW attributes");
        if (awaddr[5:0] != 6'd48) fail("status write not at byte 48 of a descriptor");
        aw_q.push_back(longint'(awaddr));
        wr_out++;
        n_wr++;
        if (wr_out > AXI_MAX_WRITES) fail("more than two writes in flight");
        if (wr_out > max_wr_out) max_wr_out = wr_out;
      end
      if (wvalid && wready) begin
        if (wstrb != 16'h000F || !wlast) fail("W strobe or last");
        w_data_q.push_back(wdata);
        w_strb_q.push_back(wstrb);
      end
      while (aw_q.size() != 0 && w_data_q.size() != 0) begin
        wr_t w;
        w.addr = aw_q.pop_front();
        w.due = cyc + $urandom_range(1, b_lat_max);
        w.err = ($urandom_range(0, 99) < wr_err_pct);
        if (!w.err) wr_bytes(w.addr, w_data_q[0], w_strb_q[0]);
        else begin
          n_err_wr++;
          err_wr_addr.push_back(w.addr);
        end
        void'(w_data_q.pop_front());
        void'(w_strb_q.pop_front());
        b_q.push_back(w);
      end
      if (bvalid && bready) begin
        void'(b_q.pop_front());
        wr_out--;
        bvalid <= 1'b0;
      end
      if ((!bvalid || bready) && b_q.size() != 0) begin
        if (b_q[0].due <= cyc && $urandom_range(0, 99) >= r_gap_pct) begin
          bvalid <= 1'b1;
          bresp  <= b_q[0].err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          bid    <= AXI_ID_STATUS;
        end
      end
      awready <= ($urandom_range(0, 99) >= w_stall_pct);
      wready  <= ($urandom_range(0, 99) >= w_stall_pct);
    end
  end

endmodule
