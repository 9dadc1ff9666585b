`timescale 1ns / 1ps

// Unit testbench of tba_prach_occ: ADC ticks, frame banks and SFNs in, every record logged for the occasion-list check.
module tb_prach_occ;
  import tba_pkg::*;
  import tba_rx_pkg::*;

  localparam int unsigned COMMIT_LEAD = 4;  // slots from a bank change to the frame start
  localparam longint unsigned WATCHDOG = 40_000_000;

  // DUT
  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  adc_tick_t  tick = '0;
  rx_cfg_t    cfg = '0;
  logic [9:0] sfn = '0;
  logic       flush = 1'b0;
  logic       occ_valid;
  prach_rec_t occ;
  logic       busy;

  always #1 clk = ~clk;

  tba_prach_occ u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_tick     (tick),
      .i_cfg      (cfg),
      .i_sfn      (sfn),
      .i_flush    (flush),
      .o_occ_valid(occ_valid),
      .o_occ      (occ),
      .o_busy     (busy)
  );

  // TICK DRIVER
  // A slot every fourth cycle. While aligned the index counts the frame and
  // the bank of the next frame is applied COMMIT_LEAD slots before its start.
  string           test_name;
  int              fd = 0;
  int              errors = 0;
  // Edge k is the k-th rising clock edge; every process sees the same number
  function automatic longint unsigned edge_now();
    return longint'(($time + 1) / 2);
  endfunction

  bit              ticking = 1'b0;
  bit              aligned_now = 1'b0;
  int              idx_next = 0;
  int              gap = 0;
  logic [9:0]      sfn_next = '0;
  bit              first_frame = 1'b1;
  rx_cfg_t         banks[$];  // banks of the coming frames, one per frame
  int              records = 0;
  int              frames = 0;
  bit              release_req = 1'b0;
  bit              tick_at_release = 1'b0;
  bit              skip_sof = 1'b0;  // the next frame start goes out without sof

  function automatic void log_bank(rx_cfg_t bank);
    if (fd == 0) return;
    $fwrite(fd, "C %0d %0d %0d %0d", edge_now(), bank.tdd_pattern, bank.uppts_sym, bank.car_en);
    for (int c = 0; c < N_CAR; c++) begin
      $fwrite(fd, " %0d %0d %0d %0d %0d %0d %0d %0d", bank.n_rb[c], bank.prach[c].en,
              bank.prach[c].format, bank.prach[c].even_only, bank.prach[c].sf_mask,
              bank.prach[c].nco_freq, bank.prach[c].fft_shift, 0);
    end
    $fwrite(fd, "\n");
  endfunction

  always @(posedge clk) begin
    tick <= '0;
    if (release_req) begin
      rst_n <= 1'b1;
      release_req = 1'b0;
      if (fd != 0) $fdisplay(fd, "r %0d", edge_now());
      if (tick_at_release) begin
        gap     = 0;
        ticking = 1'b1;
      end
    end
    if (ticking) begin
      if (gap == 0) begin
        adc_tick_t next;
        next.slot    = 1'b1;
        next.aligned = aligned_now;
        next.idx     = ADC_IDX_W'(idx_next);
        next.sof     = aligned_now && idx_next == 0 && !skip_sof;
        tick <= next;
        if (aligned_now && idx_next == 0 && skip_sof) begin
          skip_sof = 1'b0;
          if (fd != 0) $fdisplay(fd, "M %0d", edge_now());
        end
        if (next.sof) begin
          if (!first_frame) sfn_next = sfn_next + 10'd1;
          first_frame = 1'b0;
          sfn <= sfn_next;
          frames++;
          if (fd != 0) $fdisplay(fd, "S %0d %0d", edge_now(), sfn_next);
        end
        if (aligned_now && !first_frame && idx_next == int'(ADC_PER_FRAME - COMMIT_LEAD) &&
            banks.size() > 0) begin
          cfg <= banks[0];
          log_bank(banks[0]);
          void'(banks.pop_front());
        end
        idx_next = (idx_next + 1) % ADC_PER_FRAME;
        gap = 3;
      end else begin
        gap--;
      end
    end
  end

  // RECORDS
  always @(posedge clk) begin
    if (rst_n && occ_valid === 1'b1) begin
      records++;
      if ($isunknown(occ)) begin
        errors++;
        $error("edge %0d: unknown bits in a record", edge_now());
      end
      if (fd != 0) begin
        $fdisplay(fd, "O %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", edge_now() - 1, occ.car,
                  occ.sfn, occ.subframe, occ.cfg.en, occ.cfg.format, occ.cfg.even_only,
                  occ.cfg.sf_mask, occ.cfg.nco_freq, occ.cfg.fft_shift, occ.seq_start);
      end
    end
    if (rst_n && $isunknown({occ_valid, busy})) begin
      errors++;
      $error("edge %0d: unknown output", edge_now());
    end
    if (edge_now() > WATCHDOG) $fatal(1, "RESULT: FAIL (watchdog)");
  end

  // BANKS
  function automatic logic [N_SUBFRAME-1:0][1:0] pattern(string text);
    logic [N_SUBFRAME-1:0][1:0] value;
    for (int s = 0; s < N_SUBFRAME; s++) begin
      case (text[s])
        "D": value[s] = 2'd0;
        "S": value[s] = 2'd1;
        "U": value[s] = 2'd2;
        default: value[s] = 2'd3;
      endcase
    end
    return value;
  endfunction

  function automatic rx_cfg_t bank_of(string tdd, int uppts, int en0, int rb0, int fmt0,
                                      int even0, int mask0, int en1, int rb1, int fmt1,
                                      int even1, int mask1);
    rx_cfg_t bank;
    bank                       = '0;
    bank.tdd_pattern           = pattern(tdd);
    bank.uppts_sym             = 2'(uppts);
    bank.car_en                = 2'b11;
    bank.n_rb[0]               = RB_W'(rb0);
    bank.n_rb[1]               = RB_W'(rb1);
    bank.prach[0].en           = 1'(en0);
    bank.prach[0].format       = 3'(fmt0);
    bank.prach[0].even_only    = 1'(even0);
    bank.prach[0].sf_mask      = N_SUBFRAME'(mask0);
    bank.prach[0].nco_freq     = 32'($urandom);
    bank.prach[0].fft_shift    = 11'($urandom);
    bank.prach[1].en           = 1'(en1);
    bank.prach[1].format       = 3'(fmt1);
    bank.prach[1].even_only    = 1'(even1);
    bank.prach[1].sf_mask      = N_SUBFRAME'(mask1);
    bank.prach[1].nco_freq     = 32'($urandom);
    bank.prach[1].fft_shift    = 11'($urandom);
    // Fields the unit does not read, so that a wrong field shows
    bank.comp                  = 2'($urandom);
    bank.fft_shift             = '1;
    bank.nco_freq              = '1;
    return bank;
  endfunction

  task automatic wait_frames(int count);
    int target;
    target = frames + count;
    while (frames < target) @(posedge clk);
  endtask

  // Lock with the first frame start `lead` slots after the lock, SFN `first`
  task automatic do_lock(int lead, int first);
    idx_next    = (int'(ADC_PER_FRAME) - lead) % int'(ADC_PER_FRAME);
    sfn_next    = 10'(first);
    first_frame = 1'b1;
    aligned_now = 1'b1;
    ticking     = 1'b1;
  endtask

  // TESTS
  initial begin
    string   dir;
    rx_cfg_t bank;

    if (!$value$plusargs("test=%s", test_name)) test_name = "fdd";
    if ($value$plusargs("capture_dir=%s", dir) && dir != "") begin
      fd = $fopen({dir, "/occ_capture.txt"}, "w");
      if (fd == 0) $fatal(1, "RESULT: FAIL (cannot write %s)", dir);
      $fdisplay(fd, "T %s %0d %0d", test_name, ADC_PER_FRAME, SUBFRAME_TS);
    end

    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "fdd": begin
        // Every subframe, both carriers; even-only; subframe 9; a carrier off;
        // RB counts out of range; an invalid format; two-subframe formats
        bank = bank_of("UUUUUUUUUU", 0, 1, 100, 0, 0, 'h3FF, 1, 50, 1, 1, 'h201);
        cfg <= bank;
        log_bank(bank);
        banks.push_back(bank_of("UUUUUUUUUU", 2, 1, 6, 2, 0, 'h022, 1, 100, 3, 1, 'h300));
        banks.push_back(bank_of("UUUUUUUUUU", 0, 1, 5, 0, 0, 'h3FF, 1, 101, 1, 0, 'h3FF));
        bank = bank_of("UUUUUUUUUU", 0, 1, 25, 5, 0, 'h3FF, 0, 75, 0, 0, 'h3FF);
        bank.car_en = 2'b10;
        banks.push_back(bank);
        banks.push_back(bank_of("UUUUUUUUUU", 0, 1, 100, 1, 1, 'h200, 1, 100, 4, 0, 'h3FF));
        do_lock(900, 1022);
        wait_frames(6);
      end
      "tdd": begin
        // Configuration 1 with two UpPTS symbols: format 4 in both S subframes,
        // format 0 only where U; then UpPTS 1; then types 3 and a format 4 mask on U
        bank = bank_of("DSUUDDSUUD", 2, 1, 100, 4, 0, 'h3FF, 1, 100, 0, 0, 'h3FF);
        cfg <= bank;
        log_bank(bank);
        banks.push_back(bank_of("DSUUDDSUUD", 1, 1, 100, 4, 0, 'h042, 1, 100, 2, 0, 'h0C4));
        banks.push_back(bank_of("DSXXDDSUXD", 3, 1, 100, 4, 1, 'h04C, 1, 100, 1, 0, 'h10E));
        banks.push_back(bank_of("SSUDSSUDUU", 2, 1, 100, 3, 0, 'h3FF, 1, 100, 4, 1, 'h3FF));
        do_lock(2000, 7);
        wait_frames(5);
      end
      "flush": begin
        // A flush in mid-frame stops the records; the next lock starts with
        // another index and the records resume at its first frame start
        bank = bank_of("UUUUUUUUUU", 0, 1, 100, 0, 0, 'h3FF, 1, 100, 4, 0, 'h3FF);
        bank.tdd_pattern = pattern("DSUUDDSUUD");
        bank.uppts_sym = 2'd2;
        cfg <= bank;
        log_bank(bank);
        do_lock(300, 500);
        wait_frames(1);
        while (idx_next != 3 * 122880 + 5) @(posedge clk);
        if (fd != 0) $fdisplay(fd, "F %0d", edge_now());
        flush <= 1'b1;
        repeat (40000) @(posedge clk);
        aligned_now = 1'b0;
        repeat (80000) @(posedge clk);
        flush <= 1'b0;
        if (fd != 0) $fdisplay(fd, "G %0d", edge_now());
        repeat (20) @(posedge clk);
        banks.push_back(bank_of("DSUUDDSUUD", 2, 1, 100, 4, 0, 'h3FF, 1, 100, 0, 1, 'h3FF));
        do_lock(700000, 600);
        wait_frames(2);
      end
      "reset": begin
        // A reset in mid-frame, with a frame start in the first cycle after it
        bank = bank_of("UUUUUUUUUU", 0, 1, 100, 0, 0, 'h3FF, 1, 100, 0, 0, 'h155);
        cfg <= bank;
        log_bank(bank);
        do_lock(100, 3);
        wait_frames(1);
        while (idx_next != 2 * 122880 + 17) @(posedge clk);
        if (fd != 0) $fdisplay(fd, "R %0d", edge_now());
        rst_n <= 1'b0;
        ticking = 1'b0;
        repeat (9) @(posedge clk);
        idx_next        = 0;
        sfn_next        = 10'd40;
        first_frame     = 1'b1;
        aligned_now     = 1'b1;
        tick_at_release = 1'b1;
        release_req = 1'b1;
        while (release_req) @(posedge clk);
        wait_frames(1);
        while (idx_next != 122880 + 1) @(posedge clk);
      end
      "nosof": begin
        // A frame with no frame start after it: the count stops at its end,
        // the next frame gives no record, and the count resumes at the frame
        // start after that
        bank = bank_of("UUUUUUUUUU", 0, 1, 100, 0, 0, 'h3FF, 1, 100, 1, 0, 'h3FF);
        cfg <= bank;
        log_bank(bank);
        do_lock(100, 1021);
        wait_frames(1);
        skip_sof = 1'b1;
        wait_frames(1);
        while (idx_next != 2 * 122880 + 10) @(posedge clk);
      end
      default: $fatal(1, "RESULT: FAIL (unknown test %s)", test_name);
    endcase

    repeat (40) @(posedge clk);
    ticking = 1'b0;
    repeat (10) @(posedge clk);
    if (busy) begin
      errors++;
      $error("busy at the end");
    end
    if (fd != 0) begin
      $fdisplay(fd, "X %0d", edge_now());
      $fclose(fd);
    end
    $display("tb_prach_occ %s: %0d frames, %0d records", test_name, frames, records);
    if (records == 0) begin
      errors++;
      $error("no record");
    end
    if (errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
