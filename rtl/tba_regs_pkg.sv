// Word types and address helpers of the register file modules.
package tba_regs_pkg;

  import tba_pkg::*;

  localparam int unsigned DATA_W = AXIL_DATA_W;
  localparam int unsigned STRB_W = AXIL_DATA_W / 8;

  typedef logic [DATA_W-1:0] word_t;
  typedef logic [AXIL_ADDR_W-1:0] addr_t;
  typedef logic [STRB_W-1:0] strb_t;

  // Bytes with their strobe low keep the old value
  function automatic word_t merge(word_t old, word_t data, strb_t strb);
    word_t result;
    for (int unsigned b = 0; b < STRB_W; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  // Address of a carrier, ring or meter register
  function automatic addr_t car_addr(addr_t c, addr_t offset);
    return REG_CAR_BASE + c * REG_CAR_STRIDE + offset;
  endfunction

  function automatic addr_t ring_addr(addr_t c, addr_t offset);
    return REG_RING_BASE + c * REG_RING_STRIDE + offset;
  endfunction

  function automatic addr_t meter_addr(addr_t a, addr_t offset);
    return REG_METER_BASE + a * addr_t'(16) + offset;
  endfunction

  // Window table of carrier c or the pulse table, by the 256-byte block
  localparam addr_t TABLE_BLOCK = ~addr_t'(8'hFF);

  function automatic logic win_block(addr_t addr, addr_t c);
    return (addr & TABLE_BLOCK) == REG_WIN_BASE + c * addr_t'(256);
  endfunction

  function automatic logic pulse_block(addr_t addr);
    return (addr & TABLE_BLOCK) == REG_PULSE_BASE;
  endfunction

endpackage
