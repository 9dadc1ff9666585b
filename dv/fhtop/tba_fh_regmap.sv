// Fronthaul register page against its table, with the ID of the build
class tba_fh_regmap extends tba_regmap_tests;
  localparam bit [31:0] FH_ID = 32'h5442_4146;

  tba_fh_env fenv;

  function new(tba_fh_env env);
    super.new(env);
    fenv = env;
  endfunction

  function void build_map();
    map.delete();
    add(12'h100, "FH_CTRL", K_RW, 32'h0000_0007, 32'h0);
    add(12'h104, "FH_MAC_LO", K_RW, 32'hFFFF_FFFF, 32'h0);
    add(12'h108, "FH_MAC_HI", K_RW, 32'h0000_FFFF, 32'h0);
    add(12'h10C, "FH_VLAN", K_RW, 32'h0000_0FFF, 32'h0);
    add(12'h110, "FH_COMP", K_RW, 32'h0000_01FF, 32'h100);
    add(12'h114, "FH_EAXC_MASK", K_RW, 32'h0000_FFFF, 32'hFFFF);
    add(12'h118, "FH_STATUS", K_RO, 32'h0000_0001, 32'h0);
    for (int s = 0; s < 8; s++) add(12'h120 + 12'(4 * s), $sformatf("FH_EAXC%0d", s), K_RW, 32'h0001_FFFF, 32'h0);
    for (int k = 0; k < 14; k++) add(12'h140 + 12'(4 * k), $sformatf("FH_CNT%0d", k), K_WC, 32'hFFFF_FFFF, 32'h0);
    foreach (map[i]) val[map[i].addr] = map[i].reset;
  endfunction

  task run(string name);
    bit [31:0] v;
    bit [31:0] pattern;
    longint    taken;
    bit [11:0] holes[$] = '{12'h11C, 12'h178, 12'h17C};
    build_map();

    // identity
    rd_expect(tba_pkg::REG_ID, FH_ID, "ID");
    rd_expect(tba_pkg::REG_VERSION, 32'h0001_0001, "VERSION");

    // reset values
    check_all("after reset");

    // fields, then byte strobes, on every RW word
    foreach (map[i]) begin
      if (map[i].kind != K_RW) continue;
      pattern = $urandom;
      wr(map[i].addr, 32'hFFFF_FFFF);
      val[map[i].addr] = map[i].mask;
      rd_expect(map[i].addr, val[map[i].addr], {map[i].name, " all ones"});
      wr(map[i].addr, pattern);
      val[map[i].addr] = pattern & map[i].mask;
      rd_expect(map[i].addr, val[map[i].addr], {map[i].name, " pattern"});
      for (int b = 0; b < 4; b++) begin
        bit [3:0]  strb = 4'(1 << b) | 4'($urandom_range(15) & 4'(~(1 << b)));
        bit [31:0] data = $urandom;
        wr(map[i].addr, data, strb);
        val[map[i].addr] = after_write(map[i], val[map[i].addr], data, strb);
        rd_expect(map[i].addr, val[map[i].addr], $sformatf("%s strobes %b", map[i].name, strb));
      end
      wr(map[i].addr, 32'h0);
      val[map[i].addr] = 32'h0;
    end

    // read-only status: SLVERR and no change
    wr(tba_fh_pkg::REG_FH_STATUS, 32'hFFFF_FFFF, 4'hF, SLVERR);
    rd_expect(tba_fh_pkg::REG_FH_STATUS, 32'h0, "FH_STATUS with the intake off");

    // unlisted words of the page: SLVERR on both channels, nothing changes
    foreach (holes[i]) begin
      wr(holes[i], 32'hFFFF_FFFF, 4'hF, SLVERR);
      rd_expect(holes[i], 32'h0, $sformatf("unlisted word %h", holes[i]), SLVERR);
    end
    check_all("after the SLVERR writes");

    // DESC_LEAD keeps its register
    wr(tba_pkg::REG_DESC_LEAD, 32'd12345);
    rd_expect(tba_pkg::REG_DESC_LEAD, 32'd12345, "DESC_LEAD");

    // counters: a frame with an unknown eAxC counts in FH_RECEIVED and FH_UNKNOWN
    wr(tba_fh_pkg::REG_FH_CTRL, 32'h1);
    val[12'h100] = 32'h1;
    repeat (40) @(negedge ctl.clk);
    rd_expect(tba_fh_pkg::REG_FH_STATUS, 32'h1, "FH_STATUS with the intake on");
    begin
      tba_fh_frame f = new();
      tba_fh_section sec = new();
      f.pc_id = 16'h1234;
      f.frame_id = 8'd1;
      sec.count = 1;
      sec.num_field = 1;
      sec.has_hdr = 1;
      sec.bfp = 1;
      sec.width = 4'd9;
      sec.meth = 4'd1;
      sec.raw.push_back('{default: 100});
      sec.encode();
      f.sections.push_back(sec);
      f.build();
      fenv.drv.push(f);
      for (int n = 0; n < 3; n++) begin
        f = new();
        f.pc_id = 16'h1234;
        f.sections.push_back(sec);
        f.build();
        fenv.drv.push(f);
      end
    end
    repeat (3000) @(negedge ctl.clk);
    rd_expect(12'h140, 32'd4, "FH_RECEIVED after four frames");
    rd_expect(12'h15C, 32'd4, "FH_UNKNOWN after four frames");
    for (int k = 1; k < 14; k++)
      if (k != 7) rd_expect(12'h140 + 12'(4 * k), 32'd0, $sformatf("FH counter %0d after four frames", k));
    // bit 0 clear, or its strobe clear: no clear
    wr(12'h140, 32'hFFFF_FFFE);
    wr(12'h140, 32'h1, 4'hE);
    rd_expect(12'h140, 32'd4, "FH_RECEIVED after writes that do not clear");
    wr(12'h140, 32'h1, 4'h1);
    rd_expect(12'h140, 32'd0, "FH_RECEIVED after its clear");
    rd_expect(12'h15C, 32'd4, "FH_UNKNOWN after another counter's clear");
    wr(12'h15C, 32'h1);
    rd_expect(12'h15C, 32'd0, "FH_UNKNOWN after its clear");

    // interrupt bits 15 and 16 stay clear, and their enables are plain bits
    rd(tba_pkg::REG_IRQ_STATUS, v, taken);
    if (v[16:15] != 2'b00) env.error($sformatf("IRQ_STATUS %h: bits 15, 16 set without a missing symbol or overflow", v));
    wr(tba_pkg::REG_IRQ_ENABLE, 32'h0001_8000);
    rd_expect(tba_pkg::REG_IRQ_ENABLE, 32'h0001_8000, "IRQ_ENABLE bits 15 and 16");
    if (ctl.irq !== 1'b0) env.error("o_irq high with only bits 15 and 16 enabled");

    // a second reset brings every word back
    env.reset(16);
    repeat (8) @(negedge ctl.clk);
    build_map();
    check_all("after a second reset");
    rd_expect(tba_pkg::REG_ID, FH_ID, "ID after a second reset");
    $display("[regmap] %0d checks", n_checks);
    env.summary(name);
  endtask
endclass
