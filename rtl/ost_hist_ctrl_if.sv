interface ost_hist_ctrl_if ();
  // clear both histograms and the counters, 2,048 cycles
  logic clear;
  logic clear_busy;
  // the record is open; ost_hist stops taking eligible words at 2^record_log2
  logic record_open;
  logic [ost_pkg::LOG2_W-1:0] record_log2;
  // eligibility of the word leaving the guard delay line, 1 in relative mode
  logic gate;
  // host slots: 1 while accumulating, one in 16 cycles while solving
  logic accumulating;
  logic solving;
  logic cal_reset;

  logic record_done;
  // the word leaving the guard delay line in this cycle is eligible
  logic eligible_word;
  logic init_busy;
  logic [ost_pkg::COUNT_W-1:0] accepted;
  logic [ost_pkg::COUNT_W-1:0] eligible;
  logic [ost_pkg::COUNT_W-1:0] overrange;

  modport seq(
      output clear, record_open, record_log2, gate, accumulating, solving, cal_reset,
      input clear_busy, record_done, eligible_word, init_busy, accepted, eligible, overrange
  );
  modport hist(
      input clear, record_open, record_log2, gate, accumulating, solving, cal_reset,
      output clear_busy, record_done, eligible_word, init_busy, accepted, eligible, overrange
  );
  modport monitor(
      input clear_busy, record_done, eligible_word, init_busy, accepted, eligible, overrange
  );
endinterface
