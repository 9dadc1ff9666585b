// Settings of the fronthaul page as software last wrote them
class tba_fh_cfg;
  bit        enable;
  bit        mac_check;
  bit        vlan_check;
  bit [47:0] mac;         // byte 0 of the address in [47:40]
  bit [11:0] vlan;
  bit        comp_hdr = 1;
  bit [3:0]  comp_width;
  bit [3:0]  comp_meth;
  bit [15:0] eaxc_mask = 16'hFFFF;
  bit [15:0] eaxc[8];
  bit        eaxc_valid[8];

  function tba_fh_cfg copy();
    tba_fh_cfg c = new();
    c.enable = enable;
    c.mac_check = mac_check;
    c.vlan_check = vlan_check;
    c.mac = mac;
    c.vlan = vlan;
    c.comp_hdr = comp_hdr;
    c.comp_width = comp_width;
    c.comp_meth = comp_meth;
    c.eaxc_mask = eaxc_mask;
    c.eaxc = eaxc;
    c.eaxc_valid = eaxc_valid;
    return c;
  endfunction

  function bit [31:0] ctrl_word();
    return {29'd0, vlan_check, mac_check, enable};
  endfunction

  function bit [31:0] comp_word();
    return {23'd0, comp_hdr, comp_width, comp_meth};
  endfunction

  // Stream of a PC_ID by the table, -1 for none
  function int stream_of(bit [15:0] pc_id);
    for (int s = 0; s < 8; s++)
      if (eaxc_valid[s] && (pc_id & eaxc_mask) == (eaxc[s] & eaxc_mask)) return s;
    return -1;
  endfunction
endclass
