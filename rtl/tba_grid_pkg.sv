// Grid store addressing shared by the compressor and the reader.
package tba_grid_pkg;

  import tba_pkg::*;

  localparam int unsigned SLOT_WORDS = MAX_RB;
  localparam int unsigned GRID_DEPTH = N_STREAM * SLOT_WORDS;  // 800 words
  localparam int unsigned SLOT_ADDR_W = $clog2(GRID_DEPTH);

  // slot * 100 as shifts and adds
  function automatic logic [SLOT_ADDR_W-1:0] slot_base(logic [STREAM_W-1:0] slot);
    logic [SLOT_ADDR_W-1:0] s;
    s = SLOT_ADDR_W'(slot);
    return (s << 6) + (s << 5) + (s << 2);
  endfunction

endpackage
