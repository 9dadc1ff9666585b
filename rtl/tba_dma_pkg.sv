// Types shared by the DMA ring engines, grid fetch engine and status writer.
package tba_dma_pkg;

  import tba_pkg::*;

  localparam int unsigned N_ENTRY = 2;  // prefetched descriptors per carrier
  localparam int unsigned ENTRY_W = 1;
  localparam int unsigned N_SYMQ = 4;  // open symbols per carrier
  localparam int unsigned SYMQ_W = 2;
  localparam int unsigned POS_W = RING_IDX_W + 1;  // ring position, modulo 2048
  localparam int unsigned GADDR_W = AXI_ADDR_W - 4;  // 16-byte units
  localparam int unsigned DADDR_W = AXI_ADDR_W - 6;  // 64-byte units
  localparam int unsigned BEATS_W = 9;  // up to 300 beats per grid
  localparam int unsigned PAGE_BEATS = 256;  // 4 KiB of 16-byte beats
  localparam int unsigned MAX_GRID_READS = AXI_MAX_READS - 1;  // one slot kept for descriptors
  localparam int unsigned INFL_W = 4;
  localparam int unsigned DESC_BEATS = DESC_BYTES / AXI_STRB_W;
  localparam logic [AXI_ADDR_W-1:0] STATUS_OFFSET = AXI_ADDR_W'(DESC_STATUS_BYTE);
  localparam logic [AXI_STRB_W-1:0] STATUS_STRB = 16'h000F;
  localparam logic [3:0] AXI_CACHE_RD = 4'b0011;
  localparam logic [2:0] AXI_SIZE_16B = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  typedef struct packed {
    logic [9:0] sfn;
    logic [3:0] subframe;
    logic [3:0] symbol;
  } tag_t;

  typedef enum logic [1:0] {
    ANT_WAIT = 2'd0,
    ANT_RUN  = 2'd1,
    ANT_END  = 2'd2
  } ant_state_e;

  // why an antenna's grid was not delivered
  typedef enum logic [1:0] {
    WHY_NONE  = 2'd0,
    WHY_LATE  = 2'd1,
    WHY_ABORT = 2'd2,
    WHY_ERR   = 2'd3
  } ant_why_e;

  // descriptor fields kept per prefetch entry
  typedef struct packed {
    tag_t                          tag;
    logic                          cp_ext;
    logic [RB_W-1:0]               first_rb;
    logic [RB_W-1:0]               rb_cnt;
    logic [N_ANT-1:0][GADDR_W-1:0] gaddr;
  } desc_t;

  // a is earlier than b, SFN compared modulo 1024
  function automatic logic tag_before(tag_t a, tag_t b);
    logic [9:0] sfn_gap;
    sfn_gap = b.sfn - a.sfn;
    if (a.sfn != b.sfn) return (sfn_gap < 10'd512);
    return {a.subframe, a.symbol} < {b.subframe, b.symbol};
  endfunction

  // ring position a is before b, modulo 2^POS_W
  function automatic logic pos_before(logic [POS_W-1:0] a, logic [POS_W-1:0] b);
    logic [POS_W-1:0] diff;
    diff = a - b;
    return diff[POS_W-1];
  endfunction

endpackage
