// Constants, records and register page of the fronthaul ingress.
package tba_fh_pkg;

  import tba_pkg::*;

  // STREAM PORT
  localparam int unsigned FH_DATA_W = 64;
  localparam int unsigned FH_KEEP_W = FH_DATA_W / 8;
  localparam int unsigned FH_FIFO_DEPTH = 32;
  localparam int unsigned FH_FIFO_AW = $clog2(FH_FIFO_DEPTH);
  localparam int unsigned FH_SYNC_STAGES = 2;

  // One FIFO entry: a stream beat, or a cut mark when cut is set. A cut mark
  // carries no data and ends the frame in progress without a commit; its
  // user bit tells an overflow (1) from a reset (0).
  typedef struct packed {
    logic                 sof;
    logic                 cut;
    logic                 last;
    logic                 user;
    logic [FH_KEEP_W-1:0] keep;
    logic [FH_DATA_W-1:0] data;  // byte k of the beat in [8k+7:8k]
  } fh_beat_t;

  // FRAME FORMAT
  localparam logic [15:0] ETH_TYPE_ECPRI = 16'hAEFE;
  localparam logic [15:0] ETH_TYPE_VLAN = 16'h8100;
  localparam logic [3:0] ECPRI_REVISION = 4'd1;
  localparam logic [7:0] ECPRI_MSG_IQ = 8'd0;
  localparam logic [2:0] ORAN_PAYLOAD_VERSION = 3'd1;
  localparam int unsigned ETH_HDR_BYTES = 14;
  localparam int unsigned VLAN_TAG_BYTES = 4;
  localparam int unsigned ECPRI_HDR_BYTES = 4;
  localparam int unsigned IQ_HDR_BYTES = 4;
  localparam int unsigned APP_HDR_BYTES = 4;
  localparam int unsigned SECTION_HDR_BYTES = 4;
  localparam int unsigned COMP_HDR_BYTES = 2;  // udCompHdr and its reserved byte
  localparam int unsigned MIN_PAYLOAD_BYTES = IQ_HDR_BYTES + APP_HDR_BYTES + SECTION_HDR_BYTES;
  localparam int unsigned MIN_FRAME_BYTES = 60;
  localparam int unsigned MAX_FRAME_BYTES = 9216;
  localparam int unsigned FRAME_LEN_W = 14;

  // udCompHdr fields
  localparam logic [3:0] UD_METH_NONE = 4'd0;
  localparam logic [3:0] UD_METH_BFP = 4'd1;
  localparam logic [3:0] UD_WIDTH_16 = 4'd0;  // udIqWidth 0 stands for 16 bits
  localparam logic [3:0] UD_WIDTH_BFP = 4'd9;
  localparam int unsigned PRB_BYTES_BFP = 28;  // udCompParam and 27 bytes of 9-bit I and Q
  localparam int unsigned PRB_BYTES_16 = 48;
  localparam int unsigned PRB_DATA_BYTES = PRB_BYTES_16;
  localparam int unsigned BFP_EXP_MAX = 7;

  localparam int unsigned FRAME_ID_W = 8;
  localparam int unsigned SYMBOL_ID_W = 6;
  localparam int unsigned SECTION_ID_W = 12;
  localparam int unsigned PRBU_W = 10;
  localparam int unsigned EAXC_W = 16;

  // SYMBOL TAG (frameId is SFN mod 256)
  typedef struct packed {
    logic [FRAME_ID_W-1:0]  frame_id;
    logic [3:0]             subframe;
    logic [SYMBOL_ID_W-1:0] symbol;
  } fh_tag_t;

  // PARSER TO TBA_FH_SYM: the frame's stream and tag, once per frame
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    fh_tag_t             tag;
  } fh_hdr_t;

  typedef enum logic [2:0] {
    VERDICT_ON_TIME = 3'd0,  // the slot's bound symbol, not sealed
    VERDICT_EARLY   = 3'd1,
    VERDICT_LATE    = 3'd2,
    VERDICT_NOT_TX  = 3'd3,  // names no transmitted symbol
    VERDICT_FORMAT  = 3'd4   // symbolId past the subframe's symbols under its CP
  } fh_verdict_e;

  typedef struct packed {
    fh_verdict_e     verdict;
    logic [RB_W-1:0] n_rb;  // the bound symbol's RB count, with VERDICT_ON_TIME
  } fh_hdr_res_t;

  // PARSER TO TBA_FH_PRB: one whole PRB, or the end of a frame that had a verdict
  typedef enum logic {
    PRB_ITEM_PRB = 1'b0,
    PRB_ITEM_END = 1'b1
  } fh_item_e;

  typedef struct packed {
    fh_item_e                      kind;
    logic [STREAM_W-1:0]           stream;
    logic [RB_W-1:0]               rb;
    logic                          good;  // with PRB_ITEM_END: the frame commits
    logic                          bfp;   // 9-bit block floating point, else 16-bit
    logic [3:0]                    exponent;
    logic [8*PRB_DATA_BYTES-1:0]   data;  // PRB byte k (after udCompParam) in [8k+7:8k]
  } fh_prb_t;

  // TBA_FH_PRB TO TBA_FH_SYM: leave to write a PRB, or the frame's end
  typedef struct packed {
    fh_item_e            kind;
    logic [STREAM_W-1:0] stream;
    logic [RB_W-1:0]     rb;
    logic                good;
  } fh_claim_t;

  // SEAL
  // A symbol's slot is sealed SEAL_LEAD cycles before its start time, 96
  // cycles ahead of the scheduler's grid deadline.
  localparam int unsigned SEAL_LEAD = 21600;

  // COUNTERS OF THE FRONTHAUL PAGE
  typedef enum logic [3:0] {
    FH_CNT_RECEIVED    = 4'd0,
    FH_CNT_ON_TIME     = 4'd1,
    FH_CNT_EARLY       = 4'd2,
    FH_CNT_LATE        = 4'd3,
    FH_CNT_NOT_TX      = 4'd4,
    FH_CNT_CORRUPT     = 4'd5,
    FH_CNT_FILTERED    = 4'd6,
    FH_CNT_UNKNOWN     = 4'd7,
    FH_CNT_UNSUPPORTED = 4'd8,
    FH_CNT_FORMAT      = 4'd9,
    FH_CNT_SEQUENCE    = 4'd10,
    FH_CNT_DUPLICATE   = 4'd11,
    FH_CNT_MISSING     = 4'd12,
    FH_CNT_OVERFLOW    = 4'd13
  } fh_cnt_e;

  localparam int unsigned N_FH_CNT = 14;

  typedef logic [N_FH_CNT-1:0] fh_evt_t;  // one bit per counter and cycle

  // Interrupt set bits of the fronthaul build, IRQ_STATUS bits 15 and 16
  localparam int unsigned FH_IRQ_MISSING = 0;
  localparam int unsigned FH_IRQ_OVERFLOW = 1;

  // SETTINGS OF THE FRONTHAUL PAGE (immediate, taken by a frame at its start)
  typedef struct packed {
    logic                               enable;
    logic                               mac_check;
    logic                               vlan_check;
    logic                               comp_hdr;    // sections carry udCompHdr
    logic [3:0]                         comp_width;  // udIqWidth when they do not
    logic [3:0]                         comp_meth;   // udCompMeth when they do not
    logic [47:0]                        mac;         // byte 0 of the address in [47:40]
    logic [11:0]                        vlan_id;
    logic [EAXC_W-1:0]                  eaxc_mask;
    logic [N_STREAM-1:0]                eaxc_valid;
    logic [N_STREAM-1:0][EAXC_W-1:0]    eaxc;
  } fh_cfg_t;

  // REGISTER PAGE (byte offsets, the ring registers' page of the DMA build)
  localparam logic [AXIL_ADDR_W-1:0] REG_FH_CTRL      = 12'h100;  // [0] enable, [1] MAC check, [2] VLAN check
  localparam logic [AXIL_ADDR_W-1:0] REG_FH_MAC_LO    = 12'h104;  // address bytes 2 to 5, byte 5 in [7:0]
  localparam logic [AXIL_ADDR_W-1:0] REG_FH_MAC_HI    = 12'h108;  // address bytes 0 and 1, byte 1 in [7:0]
  localparam logic [AXIL_ADDR_W-1:0] REG_FH_VLAN      = 12'h10C;  // [11:0] VLAN ID
  localparam logic [AXIL_ADDR_W-1:0] REG_FH_COMP      = 12'h110;  // [3:0] method, [7:4] width, [8] header in sections
  localparam logic [AXIL_ADDR_W-1:0] REG_FH_EAXC_MASK = 12'h114;  // [15:0]
  localparam logic [AXIL_ADDR_W-1:0] REG_FH_STATUS    = 12'h118;  // [0] intake running
  localparam logic [AXIL_ADDR_W-1:0] REG_FH_EAXC_BASE = 12'h120;  // + 4 per stream: [15:0] eAxC ID, [16] valid
  localparam logic [AXIL_ADDR_W-1:0] REG_FH_CNT_BASE  = 12'h140;  // + 4 per fh_cnt_e value
  localparam logic [AXIL_ADDR_W-1:0] REG_FH_PAGE_LAST = 12'h17C;

  localparam logic [7:0] INGRESS_ID_DMA = 8'h31;  // ID register reads 0x54424131
  localparam logic [7:0] INGRESS_ID_FH = 8'h46;  // ID register reads 0x54424146

endpackage
