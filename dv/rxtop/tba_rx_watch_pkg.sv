package tba_rx_watch_pkg;
  import tba_rx_pkg::*;

  typedef struct {
    longint cycle;
    bit     prach;
    bit     lost;
    int     stream;
    int     sfn;
    int     subframe;
    int     symbol;  // PRACH: repetition
  } rx_job_note_t;

  bit           on;  // set by a test that reads the notes
  rx_job_note_t pushes[$];
  rx_job_note_t fft_takes[$];
  rx_job_note_t pack_takes[$];
  longint       prach_page_takes[$];
  int           in_use;      // RX_N_PAGE less the scheduler's free count
  int           in_use_most;
  longint       in_use_most_at;
  longint       in_use_at[$];  // every change of the pages given out
  int           in_use_val[$];

  function automatic rx_job_note_t note(longint cycle, rx_job_t job);
    rx_job_note_t n;
    n.cycle = cycle;
    n.prach = job.prach;
    n.lost = job.lost;
    n.stream = int'(job.stream);
    n.sfn = int'(job.sfn);
    n.subframe = int'(job.subframe);
    n.symbol = int'(job.symbol);
    return n;
  endfunction

  // Pages given out at the start of a cycle
  function automatic int in_use_in(longint cycle);
    int v = 0;
    foreach (in_use_at[i]) begin
      if (in_use_at[i] >= cycle) break;
      v = in_use_val[i];
    end
    return v;
  endfunction
endpackage
