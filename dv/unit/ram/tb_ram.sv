`timescale 1ns / 1ps

// One-port RAM under random traffic against an array model
module tb_ram_sp_check #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned OPS   = 4000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);
  localparam int unsigned AW = $clog2(DEPTH);

  logic             en;
  logic             we;
  logic [AW-1:0]    addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  bit               known[DEPTH];
  bit               read_prev;
  logic [WIDTH-1:0] rdata_prev;

  tba_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] w;
    for (int b = 0; b < WIDTH; b += 32) w = (w << 32) | WIDTH'($urandom());
    return w;
  endfunction

  initial begin
    o_done = 0;
    o_errors = 0;
    en = 0;
    we = 0;
    addr = '0;
    wdata = '0;
    read_prev = 0;
    foreach (known[i]) known[i] = 0;
    @(posedge i_clk);
    // fill every word, then mixed random traffic with idle cycles
    for (int i = 0; i < int'(DEPTH) + int'(OPS); i++) begin
      bit do_en;
      bit do_we;
      int a;
      if (i < int'(DEPTH)) begin
        do_en = 1;
        do_we = 1;
        a = i;
      end else begin
        do_en = ($urandom_range(0, 9) < 8);
        do_we = ($urandom_range(0, 2) == 0);
        a = $urandom_range(0, DEPTH - 1);
        if ($urandom_range(0, 7) == 0) a = DEPTH - 1;
      end
      en <= do_en;
      we <= do_we;
      addr <= AW'(a);
      wdata <= random_word();
      @(posedge i_clk);
      @(negedge i_clk);
      // a read shows its word right after its edge, otherwise the data holds
      if (en && !we) begin
        if (known[addr] && rdata !== model[addr]) begin
          o_errors++;
          $error("ram_sp %0dx%0d: read %h at %0d, expected %h", DEPTH, WIDTH, rdata, addr, model[addr]);
        end
      end else if (read_prev && rdata !== rdata_prev) begin
        o_errors++;
        $error("ram_sp %0dx%0d: read data changed without a read", DEPTH, WIDTH);
      end
      if (en && !we) read_prev = 1;
      rdata_prev = rdata;
      if (en && we) begin
        model[addr] = wdata;
        known[addr] = 1;
      end
    end
    en <= 0;
    @(posedge i_clk);
    o_done = 1;
  end
endmodule

// Register file with one write and one read port
module tb_ram_2p_check #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 56,
    parameter int unsigned OPS   = 3000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);
  localparam int unsigned AW = $clog2(DEPTH);

  logic             we;
  logic             re;
  logic [AW-1:0]    waddr;
  logic [AW-1:0]    raddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];

  tba_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  initial begin
    o_done = 0;
    o_errors = 0;
    we = 0;
    re = 0;
    @(posedge i_clk);
    for (int i = 0; i < int'(DEPTH) + int'(OPS); i++) begin
      logic [WIDTH-1:0] w;
      for (int b = 0; b < WIDTH; b += 32) w = (w << 32) | WIDTH'($urandom());
      we <= (i < int'(DEPTH)) || ($urandom_range(0, 1) == 1);
      waddr <= (i < int'(DEPTH)) ? AW'(i) : AW'($urandom_range(0, DEPTH - 1));
      re <= (i >= int'(DEPTH)) && ($urandom_range(0, 3) != 0);
      // a read of the address being written in the same cycle
      raddr <= ($urandom_range(0, 3) == 0) ? waddr : AW'($urandom_range(0, DEPTH - 1));
      wdata <= w;
      @(posedge i_clk);
      @(negedge i_clk);
      if (re && rdata !== model[raddr]) begin
        o_errors++;
        $error("ram_2p %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, model[raddr]);
      end
      if (we) model[waddr] = wdata;
    end
    we <= 0;
    re <= 0;
    @(posedge i_clk);
    o_done = 1;
  end
endmodule

// Delay line with random enables against a queue model
module tb_delay_check #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned OPS   = 6000,
    parameter int unsigned EN_PCT = 70
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);
  logic             rst_n;
  logic             en;
  logic [WIDTH-1:0] din;
  logic [WIDTH-1:0] dout;
  logic [WIDTH-1:0] pushed[$];
  logic [WIDTH-1:0] dout_prev;
  int               n_checked;

  tba_delay_line #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_en   (en),
      .i_data (din),
      .o_data (dout)
  );

  initial begin
    o_done = 0;
    o_errors = 0;
    n_checked = 0;
    rst_n = 0;
    en = 0;
    repeat (2) @(posedge i_clk);
    rst_n <= 1;
    @(posedge i_clk);
    for (int i = 0; i < int'(OPS) + 3 * int'(DEPTH); i++) begin
      logic [WIDTH-1:0] w;
      for (int b = 0; b < WIDTH; b += 32) w = (w << 32) | WIDTH'($urandom());
      en <= ($urandom_range(0, 99) < EN_PCT) || (i < 4);
      din <= w;
      @(posedge i_clk);
      @(negedge i_clk);
      if (en) pushed.push_back(din);
      if (en) begin
        if (pushed.size() > int'(DEPTH)) begin
          n_checked++;
          if (dout !== pushed[pushed.size()-1-DEPTH]) begin
            o_errors++;
            $error("delay %0dx%0d: out %h, expected %h", DEPTH, WIDTH, dout, pushed[pushed.size()-1-DEPTH]);
          end
        end
      end else if (pushed.size() > int'(DEPTH) && dout !== dout_prev) begin
        o_errors++;
        $error("delay %0dx%0d: output moved without an enable", DEPTH, WIDTH);
      end
      dout_prev = dout;
      if (pushed.size() > int'(DEPTH) + 4) void'(pushed.pop_front());
    end
    if (n_checked < int'(OPS) / 4) begin
      o_errors++;
      $error("delay %0dx%0d: only %0d outputs checked", DEPTH, WIDTH, n_checked);
    end
    o_done = 1;
  end
endmodule

module tb_ram;
  import tba_pkg::*;

  logic i_clk = 1'b0;
  always #1 i_clk = ~i_clk;

  localparam int N_UNIT = 14;
  logic [N_UNIT-1:0] done;
  int errors[N_UNIT];

  // ONE-PORT RAM SHAPES
  tb_ram_sp_check #(.DEPTH(64),   .WIDTH(32))  u_sp_flops   (.i_clk(i_clk), .o_done(done[0]),  .o_errors(errors[0]));
  tb_ram_sp_check #(.DEPTH(800),  .WIDTH(220)) u_sp_grid    (.i_clk(i_clk), .o_done(done[1]),  .o_errors(errors[1]));
  tb_ram_sp_check #(.DEPTH(256),  .WIDTH(32))  u_sp_page    (.i_clk(i_clk), .o_done(done[2]),  .o_errors(errors[2]));
  tb_ram_sp_check #(.DEPTH(1024), .WIDTH(36))  u_sp_fft     (.i_clk(i_clk), .o_done(done[3]),  .o_errors(errors[3]));
  tb_ram_sp_check #(.DEPTH(600),  .WIDTH(34))  u_sp_34      (.i_clk(i_clk), .o_done(done[4]),  .o_errors(errors[4]));
  tb_ram_sp_check #(.DEPTH(200),  .WIDTH(64))  u_sp_64      (.i_clk(i_clk), .o_done(done[5]),  .o_errors(errors[5]));
  tb_ram_sp_check #(.DEPTH(40),   .WIDTH(200)) u_sp_wide    (.i_clk(i_clk), .o_done(done[6]),  .o_errors(errors[6]));

  // REGISTER FILE
  tb_ram_2p_check #(.DEPTH(32), .WIDTH(56)) u_2p_pages (.i_clk(i_clk), .o_done(done[7]), .o_errors(errors[7]));
  tb_ram_2p_check #(.DEPTH(64), .WIDTH(64)) u_2p_full  (.i_clk(i_clk), .o_done(done[8]), .o_errors(errors[8]));

  // DELAY LINES: flops, odd and even SRAM depths
  tb_delay_check #(.WIDTH(32), .DEPTH(64))   u_dl_flops (.i_clk(i_clk), .o_done(done[9]),  .o_errors(errors[9]));
  tb_delay_check #(.WIDTH(32), .DEPTH(129))  u_dl_odd   (.i_clk(i_clk), .o_done(done[10]), .o_errors(errors[10]));
  tb_delay_check #(.WIDTH(36), .DEPTH(1024), .OPS(8000)) u_dl_even (.i_clk(i_clk), .o_done(done[11]), .o_errors(errors[11]));
  tb_delay_check #(.WIDTH(36), .DEPTH(2047), .OPS(9000), .EN_PCT(100)) u_dl_fft (.i_clk(i_clk), .o_done(done[12]), .o_errors(errors[12]));

  // PAGE POOL
  logic            pool_rst_n;
  logic            wr_en;
  logic [PAGE_W-1:0] wr_page;
  logic [7:0]      wr_addr;
  cplx16_t         wr_data;
  logic            rd_en;
  logic [PAGE_W-1:0] rd_page;
  logic [7:0]      rd_addr;
  logic            rd_valid;
  cplx16_t         rd_data;

  tba_pool u_pool (
      .i_clk     (i_clk),
      .i_rst_n   (pool_rst_n),
      .i_wr_en   (wr_en),
      .i_wr_page (wr_page),
      .i_wr_addr (wr_addr),
      .i_wr_data (wr_data),
      .i_rd_en   (rd_en),
      .i_rd_page (rd_page),
      .i_rd_addr (rd_addr),
      .o_rd_valid(rd_valid),
      .o_rd_data (rd_data)
  );

  logic [31:0] pool_model[N_PAGE][PAGE_WORDS];
  bit          pool_known[N_PAGE][PAGE_WORDS];
  logic [31:0] rd_expect[$];
  bit          rd_expect_known[$];
  bit          rd_pipe[POOL_RD_LAT+1];
  int          pool_reads = 0;

  task automatic pool_cycle(bit we, int wp, int wa, bit re, int rp, int ra);
    logic [31:0] w;
    w = $urandom();
    wr_en <= we;
    wr_page <= PAGE_W'(wp);
    wr_addr <= 8'(wa);
    wr_data <= w;
    rd_en <= re;
    rd_page <= PAGE_W'(rp);
    rd_addr <= 8'(ra);
    @(posedge i_clk);
    @(negedge i_clk);
    // reads see every write requested in an earlier cycle
    if (re) begin
      rd_expect.push_back(pool_model[rp][ra]);
      rd_expect_known.push_back(pool_known[rp][ra]);
    end
    if (we) begin
      pool_model[wp][wa] = w;
      pool_known[wp][wa] = 1;
    end
  endtask

  // read latency and data
  always @(posedge i_clk) begin
    for (int i = POOL_RD_LAT; i > 0; i--) rd_pipe[i] <= rd_pipe[i-1];
    rd_pipe[0] <= pool_rst_n && rd_en;
    if (pool_rst_n) begin
      if (rd_valid !== rd_pipe[POOL_RD_LAT-1]) begin
        errors[13]++;
        $error("pool: read valid %b, expected %b", rd_valid, rd_pipe[POOL_RD_LAT-1]);
      end
      if (rd_valid) begin
        logic [31:0] e;
        bit k;
        e = rd_expect.pop_front();
        k = rd_expect_known.pop_front();
        pool_reads++;
        if (k && rd_data !== e) begin
          errors[13]++;
          $error("pool: read %h, expected %h", rd_data, e);
        end
      end
    end
  end

  initial begin
    done[13] = 0;
    errors[13] = 0;
    foreach (rd_pipe[i]) rd_pipe[i] = 0;
    pool_rst_n = 0;
    wr_en = 0;
    rd_en = 0;
    repeat (3) @(posedge i_clk);
    pool_rst_n <= 1;
    @(posedge i_clk);
    // every word of every page, back to back
    for (int p = 0; p < N_PAGE; p++) begin
      for (int a = 0; a < PAGE_WORDS; a++) pool_cycle(1, p, a, 0, 0, 0);
    end
    // read every page back to back while writing another page
    for (int p = 0; p < N_PAGE; p++) begin
      for (int a = 0; a < PAGE_WORDS; a++) begin
        int wp;
        wp = (p + 1 + $urandom_range(0, N_PAGE - 2)) % N_PAGE;
        pool_cycle($urandom_range(0, 1), wp, $urandom_range(0, 255), 1, p, a);
      end
    end
    // random mix, read right after a write of the same word
    for (int i = 0; i < 6000; i++) begin
      int wp;
      int wa;
      int rp;
      wp = $urandom_range(0, N_PAGE - 1);
      wa = $urandom_range(0, 255);
      rp = $urandom_range(0, N_PAGE - 1);
      if (rp == wp) rp = (rp + 1) % N_PAGE;
      pool_cycle(1, wp, wa, 1, rp, $urandom_range(0, 255));
      pool_cycle(0, 0, 0, 1, wp, wa);
    end
    wr_en <= 0;
    rd_en <= 0;
    repeat (POOL_RD_LAT + 2) @(posedge i_clk);
    if (rd_expect.size() != 0) begin
      errors[13]++;
      $error("pool: %0d reads never answered", rd_expect.size());
    end
    done[13] = 1;
  end

  // RESULT
  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    $display("tb_ram: pool reads checked %0d, errors %0d", pool_reads, total);
    if (total == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL, %0d errors", total);
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "watchdog: run did not finish");
  end
endmodule
