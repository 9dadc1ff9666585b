// Commit at a frame start: request, shadow and interrupt around the frame start that serves it
class tba_rx_commit_tests;
  localparam int COPY_AHEAD = 16;  // bank copied this many cycles ahead of the frame start
  localparam longint CLEAR_AHEAD = 20000;
  localparam longint READ_AFTER = 2000;
  localparam bit [31:0] IRQ_COMMIT = 32'd1 << tba_rx_pkg::RX_IRQ_COMMIT;

  tba_rx_env       env;
  string           name;
  longint          frame_start;  // case cycle of the frame start that serves the commit
  tba_rx_reg_write staged[$];
  int              n_checked;

  function new(tba_rx_env env, string name, longint s0);
    this.env = env;
    this.name = name;
    frame_start = s0 + tba_pkg::FRAME_CYC;
  endfunction

  // Called by the dispatch after its own settings, before the start
  static task hook(tba_rx_env env, string name, longint s0);
    tba_rx_commit_tests t;
    if (name != "commit") return;
    t = new(env, name, s0);
    fork
      t.run();
    join_none
  endtask

  // Register value the specification gives for a write of the settings under test
  function bit [31:0] stored(bit [11:0] addr, bit [31:0] data);
    if (addr == tba_rx_pkg::RX_REG_UPPTS) return (data > 2) ? 32'd2 : data;
    if (addr == tba_rx_pkg::RX_REG_TDD_PATTERN) return data & 32'h000F_FFFF;
    return data & 32'h0000_03FF;
  endfunction

  function bit under_test(bit [11:0] addr);
    for (int c = 0; c < 2; c++)
    if (addr == tba_rx_pkg::RX_REG_CAR_BASE + 12'(c) * tba_rx_pkg::RX_REG_CAR_STRIDE + tba_rx_pkg::RX_CAR_CP_MASK)
      return 1;
    return addr inside {tba_rx_pkg::RX_REG_TDD_PATTERN, tba_rx_pkg::RX_REG_UPPTS};
  endfunction

  task expect_reg(string what, bit [11:0] addr, bit [31:0] mask, bit [31:0] want);
    bit [31:0] v;
    env.sw.read(addr, v);
    n_checked++;
    if ((v & mask) != want)
      env.error($sformatf("%s: register %h reads %h, expected %h under mask %h", what, addr, v, want, mask));
    else $display("[commit] cycle %0d: %s, register %h reads %h", env.now(), what, addr, v);
  endtask

  task shadows(string when);
    foreach (staged[i])
      if (under_test(staged[i].addr))
        expect_reg({"shadow ", when}, staged[i].addr, 32'hFFFF_FFFF, stored(staged[i].addr, staged[i].data));
  endtask

  // STEPS
  task run();
    longint at = -1;
    longint request = -1;
    foreach (env.tcase.regs[i])
      if (env.tcase.regs[i].at >= 0) begin
        staged.push_back(env.tcase.regs[i]);
        at = env.tcase.regs[i].at;
      end
    if (staged.size() == 0 || staged[$].addr != tba_rx_pkg::RX_REG_CTRL || !staged[$].data[0]) begin
      env.error("the case has no commit section ending with the commit request");
      return;
    end

    // request answered well ahead of the frame start
    env.wait_case(at);
    wait_request(at, request);
    if (request < 0) return;
    if (request > frame_start - COPY_AHEAD - 1)
      env.error($sformatf("commit request answered in cycle %0d, inside the last %0d cycles before the frame start %0d",
                          request, COPY_AHEAD, frame_start));
    $display("[commit] cycle %0d: request answered, %0d cycles before the frame start", request, frame_start - request);

    // pending and shadowed before the frame start
    expect_reg("STATUS after the request", tba_rx_pkg::RX_REG_STATUS, 32'h3, 32'h3);
    expect_reg("CTRL after the request", tba_rx_pkg::RX_REG_CTRL, 32'h1, 32'h1);
    shadows("after the request");
    env.wait_case(frame_start - CLEAR_AHEAD);
    env.sw.write(tba_rx_pkg::RX_REG_IRQ_STATUS, IRQ_COMMIT);
    expect_reg("IRQ_STATUS COMMIT cleared before the frame start", tba_rx_pkg::RX_REG_IRQ_STATUS, IRQ_COMMIT, 0);
    expect_reg("STATUS before the frame start", tba_rx_pkg::RX_REG_STATUS, 32'h3, 32'h3);
    if (env.now() >= frame_start - COPY_AHEAD)
      env.error($sformatf("reads before the frame start ended in cycle %0d, after the commit", env.now()));

    // served at the frame start
    env.wait_case(frame_start + READ_AFTER);
    expect_reg("IRQ_STATUS COMMIT after the frame start", tba_rx_pkg::RX_REG_IRQ_STATUS, IRQ_COMMIT, IRQ_COMMIT);
    expect_reg("STATUS after the frame start", tba_rx_pkg::RX_REG_STATUS, 32'h3, 32'h1);
    expect_reg("CTRL after the frame start", tba_rx_pkg::RX_REG_CTRL, 32'h1, 32'h0);
    shadows("after the frame start");
    $display("[commit] %0d register reads checked around the frame start of cycle %0d", n_checked, frame_start);
  endtask

  // Case cycle in which the commit request of the section took effect
  task automatic wait_request(longint at, output longint request);
    int from = 0;
    request = -1;
    forever begin
      while (from < env.model.wr_at.size()) begin
        if (env.model.wr_addr[from] == tba_rx_pkg::RX_REG_CTRL && env.model.wr_data[from][0] &&
            env.model.wr_at[from] >= at) begin
          request = env.model.wr_at[from];
          return;
        end
        from++;
      end
      if (env.now() >= frame_start) begin
        env.error($sformatf("the commit request of cycle %0d had not taken effect by the frame start", at));
        return;
      end
      @(negedge env.ctl.clk);
    end
  endtask
endclass
