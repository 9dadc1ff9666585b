// Types shared by the receive write master's intake, ring and AXI engines.
package tba_rxdma_pkg;

  import tba_pkg::*;
  import tba_rx_pkg::*;

  localparam int unsigned WBUF_DEPTH = 64;  // data beats held ahead of the W channel
  localparam int unsigned WBUF_LEVEL_W = $clog2(WBUF_DEPTH) + 1;
  localparam int unsigned BQ_DEPTH = 4;  // data bursts waiting for their address phase
  localparam int unsigned BQ_LEVEL_W = $clog2(BQ_DEPTH) + 1;
  localparam int unsigned OUT_W = $clog2(RX_MAX_WRITES) + 1;
  localparam int unsigned PEND_W = 5;  // data bursts of a slot not yet answered
  localparam int unsigned BLEN_W = $clog2(AXI_MAX_BURST) + 1;  // 1 to 64 beats
  localparam int unsigned DBYTES_W = 13;  // data bytes of a block, up to 4,800
  localparam int unsigned HDR_BEATS = HDR_BYTES / BEAT_BYTES;
  localparam int unsigned PAGE_BEATS_4K = 4096 / BEAT_BYTES;

  localparam logic [3:0] RXD_CACHE = 4'b0011;
  localparam logic [2:0] RXD_SIZE = 3'd4;  // 16 bytes
  localparam logic [1:0] RXD_INCR = 2'b01;

  // Slot fields taken from the first antenna's job
  typedef struct packed {
    logic [9:0]          sfn;
    logic [3:0]          subframe;
    logic [3:0]          symbol;
    logic                car;
    logic                prach;
    logic                cp_ext;
    logic [RB_W-1:0]     n_rb;        // PRACH: format in [2:0]
    logic                comp;
    logic                last_of_sf;
    logic [DBYTES_W-1:0] dbytes;      // before padding
  } slot_tag_t;

  // Per-antenna status byte, bits ST_LOST, ST_SAT and ST_BUS_ERR
  typedef logic [N_ANT-1:0][2:0] slot_status_t;

  typedef struct packed {
    slot_tag_t    tag;
    slot_status_t status;
    logic [31:0]  seq;
  } slot_hdr_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;   // beats - 1
    logic [RING_W-1:0]     ring;
    logic [1:0]            ant;
  } burst_t;

  // Burst in flight, in issue order
  typedef struct packed {
    logic              hdr;
    logic [RING_W-1:0] ring;
    logic [1:0]        ant;
  } btag_t;

  typedef enum logic [2:0] {
    SL_IDLE  = 3'd0,
    SL_FILL  = 3'd1,  // blocks arriving
    SL_WAIT  = 3'd2,  // every block in, data responses outstanding
    SL_HDR   = 3'd3,  // header issued
    SL_DRAIN = 3'd4   // abandoned by a flush, data responses outstanding
  } slot_phase_e;

  // Header beat k (0 to 3) of a slot
  function automatic logic [AXI_DATA_W-1:0] hdr_beat(slot_hdr_t h, logic [1:0] k);
    logic [AXI_DATA_W-1:0] beat;
    beat = '0;
    if (k == 2'd0) begin
      beat[9:0]   = h.tag.sfn;
      beat[13:10] = h.tag.subframe;
      beat[17:14] = h.tag.symbol;
      beat[18]    = h.tag.car;
      beat[19]    = h.tag.prach;
      beat[20]    = h.tag.cp_ext;
      beat[32+:RB_W] = h.tag.prach ? RB_W'(h.tag.n_rb[2:0]) : h.tag.n_rb;
      beat[40]    = h.tag.comp && !h.tag.prach;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        beat[64+8*a+:3] = h.status[a];
      end
      beat[96+:32] = h.seq;
    end else if (k == 2'd1) begin
      beat[DBYTES_W-1:0] = h.tag.dbytes;
    end
    return beat;
  endfunction

endpackage
