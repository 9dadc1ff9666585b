// Window timing runs: read-back of the frame structure settings of each lock
class tba_rx_win_tests;
  tba_rx_env env;
  string     name;
  int        n_checked;

  function new(tba_rx_env env, string name);
    this.env  = env;
    this.name = name;
  endfunction

  // Called by the dispatch after its own settings, before the start
  static task hook(tba_rx_env env, string name, longint s0);
    tba_rx_win_tests t;
    if (name != "win") return;
    t = new(env, name);
    fork
      t.read_back();
    join_none
  endtask

  // Register value the specification gives for a write: UPPTS compares the
  // whole word and stores values above 2 as 2
  function bit [31:0] stored(bit [11:0] addr, bit [31:0] data);
    if (addr == tba_rx_pkg::RX_REG_UPPTS) return (data > 2) ? 32'd2 : data;
    return data & 32'h000F_FFFF;
  endfunction

  // UPPTS AND TDD_PATTERN AFTER EACH WRITE OF THE CASE
  // Each write is read back once it has taken effect and before the next
  // write of the same register.
  task read_back();
    int from = 0;
    foreach (env.tcase.regs[i]) begin
      tba_rx_reg_write w = env.tcase.regs[i];
      if (w.addr != tba_rx_pkg::RX_REG_UPPTS && w.addr != tba_rx_pkg::RX_REG_TDD_PATTERN) continue;
      wait_effect(w, from);
      if (from < 0) return;
      check(w);
    end
    env.wait_case(env.tcase.run_cycles - 1000);
    if (n_checked == 0) env.error("no UPPTS or TDD_PATTERN write was read back");
    else $display("[win] %0d writes of UPPTS and TDD_PATTERN read back", n_checked);
  endtask

  task wait_effect(tba_rx_reg_write w, inout int from);
    forever begin
      while (from < env.model.wr_at.size()) begin
        bit hit = env.model.wr_addr[from] == w.addr && env.model.wr_data[from] == w.data && env.model.wr_at[from] >= w.at;
        from += 1;
        if (hit) return;
      end
      if (env.now() >= env.tcase.run_cycles - 1000) begin
        env.error($sformatf("write %h = %h of cycle %0d never took effect", w.addr, w.data, w.at));
        from = -1;
        return;
      end
      @(negedge env.ctl.clk);
    end
  endtask

  task check(tba_rx_reg_write w);
    bit [31:0] v;
    env.sw.read(w.addr, v);
    n_checked++;
    if (v != stored(w.addr, w.data))
      env.error($sformatf(
                "register %h reads %h, expected %h after a write of %h", w.addr, v, stored(w.addr, w.data), w.data));
    else $display("[win] cycle %0d: register %h reads %h after a write of %h", env.now(), w.addr, v, w.data);
  endtask
endclass
