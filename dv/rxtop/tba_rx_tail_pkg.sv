package tba_rx_tail_pkg;
  import tba_rx_pkg::*;

  typedef struct {
    longint cycle;
    bit     prach;
    bit     lost;
    int     stream;
    int     sfn;
    int     subframe;
    int     symbol;  // PRACH: repetition
  } tail_job_note_t;

  bit             on;        // set by a test that reads the notes
  tail_job_note_t offers[$]; // a job newly in the scheduler's output register
  longint         takes[$];  // the FFT takes the offered job

  function automatic tail_job_note_t note(longint cycle, rx_job_t job);
    tail_job_note_t n;
    n.cycle = cycle;
    n.prach = job.prach;
    n.lost = job.lost;
    n.stream = int'(job.stream);
    n.sfn = int'(job.sfn);
    n.subframe = int'(job.subframe);
    n.symbol = int'(job.symbol);
    return n;
  endfunction
endpackage
