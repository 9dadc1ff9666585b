class tba_rx_reg_write;
  longint    at;  // case cycle of its section, -1 before the first pulse
  bit [11:0] addr;
  bit [31:0] data;
endclass

// GENERATOR'S SYMBOL LIST
class tba_rx_case_sym;
  int     lock;
  int     car;
  bit     prach;
  int     format;
  int     frame;
  int     sfn;
  int     subframe;
  int     symbol;
  bit     cp_ext;
  int     n_rb;
  bit     comp;
  longint first_cycle;
  longint last_cycle;
  bit     required;
endclass

class tba_rx_case;
  string  dir;
  int     n_errors;
  longint run_cycles = -1;
  longint adc_first = -1;
  int     adc_phase = -1;
  int     adc_lines;
  int     adc_period;  // lines past the file repeat its last adc_period lines
  longint latency_margin = 60000;
  longint prach_margin = 120000;
  longint pulses[$];
  longint reset_at[$];
  int     reset_len[$];
  longint gen_lock_pulse[$];
  longint gen_lock_s0[$];
  tba_rx_case_sym gen_syms[$];
  int     gen_expect[string];

  tba_rx_reg_write regs[$];
  bit              skip[int];     // ADC lines with the valid withheld
  int              extra_line[$];
  int              extra_delay[$];
  bit [127:0]      adc[$];

  function void error(string msg);
    n_errors++;
    $error("[case] %s", msg);
  endfunction

  function bit load(string dir);
    this.dir = dir;
    read_tb({dir, "/tb.txt"});
    read_regs({dir, "/regs.txt"});
    read_cadence({dir, "/cadence.txt"});
    read_adc({dir, "/adc.hex"});
    if (run_cycles < 0 || adc_first < 0) error("tb.txt gives no run_cycles or adc_first_cycle");
    if (pulses.size() == 0) error("tb.txt gives no pulse");
    if (adc_lines != adc.size()) error($sformatf("adc.hex has %0d lines, tb.txt says %0d", adc.size(), adc_lines));
    if (adc_period < 0 || adc_period > adc.size())
      error($sformatf("adc_period %0d outside 0 to the %0d lines of adc.hex", adc_period, adc.size()));
    $display("[case] %s: %0d ADC lines from cycle %0d, %0d pulses, %0d register writes, %0d skips, %0d extras, run to %0d",
             dir, adc.size(), adc_first, pulses.size(), regs.size(), skip.num(), extra_line.size(), run_cycles);
    return n_errors == 0;
  endfunction

  function void read_tb(string path);
    int    fd = $fopen(path, "r");
    string line;
    if (fd == 0) begin
      error({"cannot open ", path});
      return;
    end
    while (!$feof(fd)) begin
      string  key;
      longint v[14];
      int     n;
      line = "";
      key = "";
      v = '{default: 0};
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      // the count returned is not used: one simulator gives -1 once the line runs out
      n = $sscanf(line, "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d", key, v[0], v[1], v[2], v[3], v[4], v[5],
                  v[6], v[7], v[8], v[9], v[10], v[11], v[12], v[13]);
      if (key == "") continue;
      case (key)
        "run_cycles": run_cycles = v[0];
        "adc_first_cycle": adc_first = v[0];
        "adc_phase": adc_phase = int'(v[0]);
        "adc_lines": adc_lines = int'(v[0]);
        "adc_period": adc_period = int'(v[0]);
        "latency_margin": latency_margin = v[0];
        "prach_margin": prach_margin = v[0];
        "pulse": pulses.push_back(v[0]);
        "reset": begin
          reset_at.push_back(v[0]);
          reset_len.push_back(int'(v[1]));
        end
        "lock": begin
          gen_lock_pulse.push_back(v[1]);
          gen_lock_s0.push_back(v[4]);
        end
        "sym": begin
          tba_rx_case_sym s = new();
          s.lock = int'(v[0]);
          s.car = int'(v[1]);
          s.frame = int'(v[2]);
          s.sfn = int'(v[3]);
          s.subframe = int'(v[4]);
          s.symbol = int'(v[5]);
          s.cp_ext = v[6][0];
          s.n_rb = int'(v[7]);
          s.comp = v[8][0];
          s.first_cycle = v[9];
          s.last_cycle = v[10];
          s.required = v[11][0];
          gen_syms.push_back(s);
        end
        "prach": begin
          tba_rx_case_sym s = new();
          s.lock = int'(v[0]);
          s.car = int'(v[1]);
          s.prach = 1;
          s.frame = int'(v[2]);
          s.sfn = int'(v[3]);
          s.subframe = int'(v[4]);
          s.symbol = int'(v[5]);
          s.format = int'(v[6]);
          s.first_cycle = v[7];
          s.last_cycle = v[8];
          s.required = v[9][0];
          gen_syms.push_back(s);
        end
        "expect": begin
          string name;
          int    value;
          if ($sscanf(line, "%s %s %d", key, name, value) == 3) gen_expect[name] = value;
        end
        default: ;
      endcase
    end
    $fclose(fd);
  endfunction

  function void read_regs(string path);
    int     fd = $fopen(path, "r");
    longint at = -1;
    if (fd == 0) begin
      error({"cannot open ", path});
      return;
    end
    while (!$feof(fd)) begin
      string     line = "";
      bit [31:0] a;
      bit [31:0] d;
      longint    c;
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if (line[0] == "@") begin
        if ($sscanf(line, "@cycle %d", c) == 1) at = c;
        else error({"regs.txt: bad line ", line});
        continue;
      end
      if ($sscanf(line, "%h %h", a, d) == 2) begin
        tba_rx_reg_write w = new();
        w.at = at;
        w.addr = a[11:0];
        w.data = d;
        regs.push_back(w);
      end
    end
    $fclose(fd);
  endfunction

  function void read_cadence(string path);
    int fd = $fopen(path, "r");
    if (fd == 0) return;
    while (!$feof(fd)) begin
      string line = "";
      string key;
      int    k;
      int    d;
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "skip %d", k) == 1) skip[k] = 1;
      else if ($sscanf(line, "extra %d %d", k, d) == 2) begin
        extra_line.push_back(k);
        extra_delay.push_back(d);
      end
    end
    $fclose(fd);
  endfunction

  function void read_adc(string path);
    int fd = $fopen(path, "r");
    if (fd == 0) begin
      error({"cannot open ", path});
      return;
    end
    while (!$feof(fd)) begin
      string      line = "";
      bit [127:0] w;
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%h", w) == 1) adc.push_back(w);
    end
    $fclose(fd);
  endfunction
endclass
