module ost_skew_stats_tb #(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS,
    parameter int unsigned CYCLES = 800_000,
    parameter int unsigned MIN_WHOLE = 15
);

  import ost_skew_pkg::*;

  localparam time PERIOD = 1739ps;
  localparam int unsigned LOG2_W = $clog2(BLOCK_LOG2_MAX + 1);
  localparam int unsigned PHASE_CYCLES = 12_000;
  localparam int unsigned RESET_CYCLE = CYCLES / 2;
  localparam int unsigned MAX_ERRORS = 20;

  typedef enum int {
    CAUSE_GAP,
    CAUSE_WORD_BYPASS,
    CAUSE_RESTART,
    CAUSE_ADAPT,
    CAUSE_BYPASS,
    CAUSE_ARMED,
    CAUSE_ARMED_LAST,
    CAUSES
  } cause_e;

  typedef enum int {
    PHASE_CALM,
    PHASE_EVENTS,
    PHASE_GAPS,
    PHASE_COMMITS
  } phase_e;

  typedef struct packed {
    logic valid;
    logic bypass;
    logic [GEN_W-1:0] generation;
    logic [SLOTS-1:0][SAMPLE_W-1:0] sample;
    logic [SLOTS-1:0][FILTER_W-1:0] d_term;
    logic [SLOTS-1:0][FILTER_W-1:0] e_term;
    logic [SLOTS-1:0] clip;
  } word_t;

  typedef struct {
    longint lag[LAGS][SLOTS];
    longint slot_sum[SLOTS];
    longint parity[SLOTS];
    longint sens[SENS_KINDS];
    longint clip;
    longint words;
    int block_log2;
  } snapshot_t;

  import "DPI-C" function void stats_model_slot(
    input int slot,
    input int sample,
    input int d_term,
    input int e_term
  );
  import "DPI-C" function void stats_model_prime(
    input int slots,
    input int block_log2
  );
  import "DPI-C" function void stats_model_add(input int clip_flags);
  import "DPI-C" function longint stats_model_lag(
    input int lag,
    input int slot
  );
  import "DPI-C" function longint stats_model_sum(input int slot);
  import "DPI-C" function longint stats_model_parity(input int slot);
  import "DPI-C" function longint stats_model_sens(input int kind);
  import "DPI-C" function longint stats_model_clip();
  import "DPI-C" function longint stats_model_words();

  logic clk;
  logic rst_n;

  ost_skew_word_if #(.SLOTS(SLOTS)) word ();
  ost_skew_commit_if #(.SLOTS(SLOTS)) commit ();
  ost_skew_ctrl_if ctrl ();
  ost_skew_block_if #(.SLOTS(SLOTS)) block ();

  logic signed [SLOTS-1:0][SUM_ACC_W-1:0] slot_sums;

  ost_skew_stats #(
      .SLOTS(SLOTS)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .word(word.sink),
      .commit(commit.stats),
      .ctrl(ctrl.stats),
      .block(block.stats)
  );

  assign slot_sums = block.sum;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // stimulus state
  word_t delay_line[LATENCY];
  word_t port;
  phase_e phase;
  int unsigned cycle;
  int unsigned gap_rate;
  int unsigned event_rate;
  int unsigned busy_left;
  int unsigned update_left;
  int unsigned update_hidden;
  int unsigned restart_at;
  logic update_now;
  int unsigned bypass_left;
  logic arm_now;
  logic cancel_now;
  logic select_now;
  logic selection_due;
  logic [GEN_W-1:0] input_generation;

  // block model
  logic in_block;
  logic running_expected;
  longint block_words;
  longint block_size;
  int block_log2_taken;
  int unsigned last_word_cycle;
  int unsigned primer_held_until;
  int due_done[int];
  snapshot_t pending[int];
  snapshot_t shown;

  // results
  int unsigned errors;
  int unsigned whole_blocks;
  int unsigned primers;
  int unsigned dropped;
  int unsigned abandoned;
  int unsigned early_primers;
  int unsigned old_generation_words;
  int unsigned causes[CAUSES];

  function automatic logic chance(input int unsigned rate);
    return rate != 0 && $urandom_range(rate - 1) == 0;
  endfunction

  function automatic logic [SAMPLE_W-1:0] draw_sample();
    case ($urandom_range(
        9
    ))
      0: return SAMPLE_W'($urandom_range(15));
      1: return SAMPLE_W'(65535 - $urandom_range(15));
      2, 3: return SAMPLE_W'($urandom);
      default: return SAMPLE_W'(32768 + $urandom_range(8000) - 4000);
    endcase
  endfunction

  function automatic logic [FILTER_W-1:0] draw_term();
    case ($urandom_range(
        9
    ))
      0: return FILTER_W'(2 ** (FILTER_W - 1) - 1 - $urandom_range(3));
      1: return FILTER_W'(-(2 ** (FILTER_W - 1)) + $urandom_range(3));
      2: return FILTER_W'($urandom);
      3: return FILTER_W'(int'($urandom_range(1000)) - 500);
      default: return FILTER_W'(int'($urandom_range(100_000)) - 50_000);
    endcase
  endfunction

  function automatic logic [LOG2_W-1:0] draw_block_log2();
    case ($urandom_range(
        19
    ))
      0: return LOG2_W'($urandom_range(BLOCK_LOG2_MIN - 1));
      1: return LOG2_W'($urandom_range(2 ** LOG2_W - 1, BLOCK_LOG2_MAX + 1));
      2: return LOG2_W'($urandom_range(BLOCK_LOG2_MAX, BLOCK_LOG2_MIN + 2));
      3, 4: return LOG2_W'(BLOCK_LOG2_MIN + 1);
      default: return LOG2_W'(BLOCK_LOG2_MIN);
    endcase
  endfunction

  function automatic int clamp_log2(input int value);
    return value < BLOCK_LOG2_MIN ? BLOCK_LOG2_MIN : (value > BLOCK_LOG2_MAX ? BLOCK_LOG2_MAX : value);
  endfunction

  function automatic snapshot_t model_snapshot(input int log2);
    snapshot_t result;
    for (int s = 0; s < SLOTS; s++) begin
      for (int l = 0; l < LAGS; l++) begin
        result.lag[l][s] = stats_model_lag(l, s);
      end
      result.slot_sum[s] = stats_model_sum(s);
      result.parity[s]   = stats_model_parity(s);
    end
    for (int k = 0; k < SENS_KINDS; k++) begin
      result.sens[k] = stats_model_sens(k);
    end
    result.clip = stats_model_clip();
    result.words = stats_model_words();
    result.block_log2 = log2;
    return result;
  endfunction

  function automatic snapshot_t empty_snapshot();
    snapshot_t result;
    result.lag = '{default: '{default: 0}};
    result.slot_sum = '{default: 0};
    result.parity = '{default: 0};
    result.sens = '{default: 0};
    result.clip = 0;
    result.words = 0;
    result.block_log2 = 0;
    return result;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  task automatic compare_snapshot();
    for (int s = 0; s < SLOTS; s++) begin
      for (int l = 0; l < LAGS; l++) begin
        if (longint'($signed(block.lag[l][s])) != shown.lag[l][s]) begin
          fail(
              $sformatf(
              "lag %0d slot %0d: %0d, expected %0d", l, s, $signed(block.lag[l][s]), shown.lag[l][s]
              ));
        end
      end
      if (longint'($signed(slot_sums[s])) != shown.slot_sum[s]) begin
        fail($sformatf(
             "sum slot %0d: %0d, expected %0d", s, $signed(slot_sums[s]), shown.slot_sum[s]));
      end
      if (longint'($signed(block.parity_sum[s])) != shown.parity[s]) begin
        fail($sformatf(
             "parity sum slot %0d: %0d, expected %0d",
             s,
             $signed(
                 block.parity_sum[s]
             ),
             shown.parity[s]
             ));
      end
    end
    for (int k = 0; k < SENS_KINDS; k++) begin
      if (longint'($signed(block.sens[k])) != shown.sens[k]) begin
        fail($sformatf(
             "sensitivity %0d: %0d, expected %0d", k, $signed(block.sens[k]), shown.sens[k]));
      end
    end
    if (longint'(block.clip_count) != shown.clip) begin
      fail($sformatf("clip count %0d, expected %0d", block.clip_count, shown.clip));
    end
    if (longint'(block.words) != shown.words || int'(block.block_log2) != shown.block_log2) begin
      fail($sformatf(
           "words %0d log2 %0d, expected %0d log2 %0d",
           block.words,
           block.block_log2,
           shown.words,
           shown.block_log2
           ));
    end
  endtask

  // outputs of the cycle that ends at this edge
  task automatic check_outputs();
    logic expect_done;
    logic expect_cut;
    expect_done = due_done.exists(cycle);
    expect_cut  = expect_done && due_done[cycle] != 0;
    if (block.done !== expect_done || (expect_done && block.cut !== expect_cut)) begin
      fail($sformatf(
           "done %b cut %b, expected done %b cut %b", block.done, block.cut, expect_done, expect_cut
           ));
    end
    if (block.running !== running_expected) begin
      fail($sformatf("running %b, expected %b", block.running, running_expected));
    end
    if (expect_done) begin
      due_done.delete(cycle);
    end
    if (pending.exists(cycle)) begin
      shown = pending[cycle];
      pending.delete(cycle);
    end
    compare_snapshot();
  endtask

  // the block life cycle, on the word of the cycle that ends at this edge
  task automatic model_port();
    logic   armed_in_cycle;
    logic   stop;
    cause_e cause;
    armed_in_cycle = commit.armed || arm_now;
    stop = 1'b1;
    if (!word.valid) begin
      cause = CAUSE_GAP;
    end else if (word.bypass) begin
      cause = CAUSE_WORD_BYPASS;
    end else if (ctrl.restart) begin
      cause = CAUSE_RESTART;
    end else if (!ctrl.adapt) begin
      cause = CAUSE_ADAPT;
    end else if (ctrl.bypass) begin
      cause = CAUSE_BYPASS;
    end else if (armed_in_cycle) begin
      cause = block_words == block_size - 1 ? CAUSE_ARMED_LAST : CAUSE_ARMED;
    end else begin
      stop = 1'b0;
    end

    if (word.valid) begin
      for (int s = 0; s < SLOTS; s++) begin
        stats_model_slot(s, int'(word.sample[s]), int'($signed(word.d_term[s])), int'($signed(
                         word.e_term[s])));
      end
    end

    // a cause while the update of the last whole block is in progress abandons it
    if (update_now && (ctrl.restart || !ctrl.adapt || ctrl.bypass || armed_in_cycle)) begin
      if (update_left > 1) begin
        abandoned++;
      end
      update_left   = update_left > 1 ? 1 : update_left;
      update_hidden = 0;
    end

    running_expected = 1'b0;
    if (in_block) begin
      if (stop && block_words == 0) begin
        dropped++;
        in_block = 1'b0;
      end else if (stop) begin
        causes[cause]++;
        due_done[cycle+1] = 1;
        primer_held_until = cycle + 1;
        in_block = 1'b0;
      end else begin
        stats_model_add(int'(word.clip));
        block_words++;
        if (block_words == block_size) begin
          whole_blocks++;
          due_done[cycle+STATS_LATENCY] = 0;
          pending[cycle+STATS_LATENCY+1] = model_snapshot(block_log2_taken);
          in_block = 1'b0;
          last_word_cycle = cycle;
          update_left = $urandom_range(300, STATS_LATENCY + 1);
          update_hidden = chance(2) ? STATS_LATENCY : 0;
          if (chance(2)) begin
            restart_at = cycle + $urandom_range(5, 1);
          end
        end else begin
          running_expected = 1'b1;
        end
      end
    end else if (!stop && !ctrl.update_busy && !update_now && cycle > primer_held_until
        && word.generation == commit.generation) begin
      primers++;
      if (whole_blocks != 0 && cycle <= last_word_cycle + STATS_LATENCY) begin
        early_primers++;
      end
      block_log2_taken = clamp_log2(int'(ctrl.block_log2));
      stats_model_prime(SLOTS, block_log2_taken);
      block_size = longint'(1) << block_log2_taken;
      block_words = 0;
      in_block = 1'b1;
    end else if (!stop && word.generation != commit.generation) begin
      old_generation_words++;
    end
  endtask

  task automatic reset_model();
    in_block = 1'b0;
    running_expected = 1'b0;
    block_words = 0;
    block_size = 0;
    due_done.delete();
    pending.delete();
    shown = empty_snapshot();
    busy_left = 0;
    update_left = 0;
    update_hidden = 0;
    restart_at = 0;
    last_word_cycle = 0;
    primer_held_until = 0;
    update_now = 1'b0;
    bypass_left = 0;
    arm_now = 1'b0;
    cancel_now = 1'b0;
    select_now = 1'b0;
    selection_due = 1'b0;
    input_generation = '0;
    for (int i = 0; i < LATENCY; i++) begin
      delay_line[i] = '0;
    end
  endtask

  task automatic start_phase();
    phase = $urandom_range(4) < 2 ? PHASE_CALM : phase_e'($urandom_range(3, 1));
    gap_rate = 0;
    event_rate = 0;
    case (phase)
      PHASE_EVENTS: event_rate = $urandom_range(3000, 200);
      PHASE_GAPS: gap_rate = $urandom_range(2000, 20);
      PHASE_COMMITS: event_rate = $urandom_range(1000, 100);
      default: ;
    endcase
  endtask

  // settings and the commit side for the next cycle
  task automatic drive_next();
    word_t entering;
    logic  disarm;
    logic  next_armed;
    logic  next_restart;
    logic  next_adapt;
    logic  next_bypass;

    // the parameter unit: a selection, a cancel or a restart ends an armed commit
    disarm = select_now || (commit.armed && (ctrl.restart || cancel_now));
    next_armed = (commit.armed && !disarm) || arm_now;
    if (select_now) begin
      commit.generation <= commit.generation + 1'b1;
    end
    commit.armed <= next_armed;
    select_now = selection_due;
    selection_due = 1'b0;
    arm_now = 1'b0;
    next_restart = (phase != PHASE_CALM && chance(event_rate * 2)) || cycle + 1 == restart_at;
    cancel_now = next_armed && !select_now && phase == PHASE_COMMITS && chance(400);

    // settings
    next_adapt = ctrl.adapt;
    next_bypass = ctrl.bypass;
    if (phase == PHASE_CALM) begin
      next_adapt  = 1'b1;
      next_bypass = 1'b0;
    end else if (chance(event_rate)) begin
      next_adapt = !ctrl.adapt;
    end else if (bypass_left != 0) begin
      bypass_left--;
      next_bypass = bypass_left != 0;
    end else if (chance(event_rate)) begin
      next_bypass = !ctrl.bypass;
      if (next_bypass && chance(2)) begin
        bypass_left = $urandom_range(8, 1);
      end
    end
    ctrl.adapt   <= next_adapt;
    ctrl.bypass  <= next_bypass;
    ctrl.restart <= next_restart;
    if (chance(phase == PHASE_CALM ? 0 : 5000)) begin
      ctrl.block_log2 <= draw_block_log2();
    end else if (phase == PHASE_CALM && ctrl.block_log2 > LOG2_W'(BLOCK_LOG2_MIN + 1)) begin
      ctrl.block_log2 <= LOG2_W'(BLOCK_LOG2_MIN);
    end

    // The update is in progress from the cycle after a block's last word. Its busy flag comes
    // now and then only with the done, as from an update that keys on it, and the unit must still
    // take no primer in between. Short busy pulses come at random too.
    if (busy_left == 0 && phase != PHASE_CALM && chance(event_rate * 4)) begin
      busy_left = $urandom_range(40, 1);
    end
    update_now = update_left != 0;
    ctrl.update_busy <= (update_now && update_hidden == 0) || busy_left != 0;
    if (update_left != 0) begin
      update_left--;
    end
    if (update_hidden != 0) begin
      update_hidden--;
    end
    if (busy_left != 0) begin
      busy_left--;
    end

    // the word entering the correction path
    entering = '0;
    entering.valid = !chance(gap_rate);
    entering.bypass = next_bypass;
    for (int s = 0; s < SLOTS; s++) begin
      entering.sample[s] = draw_sample();
      entering.d_term[s] = entering.bypass ? '0 : draw_term();
      entering.e_term[s] = entering.bypass ? '0 : draw_term();
      entering.clip[s]   = $urandom_range(7) == 0;
    end

    // a commit armed now and then, and at the last word of a block on purpose
    if (!next_armed && !select_now && !next_restart) begin
      if (phase == PHASE_COMMITS && chance(300)) begin
        arm_now = 1'b1;
      end else if (in_block && block_words == block_size - 1 && delay_line[LATENCY-1].valid
          && chance(
              4
          )) begin
        arm_now = 1'b1;
      end
    end
    if (next_armed && !select_now && !next_restart && !cancel_now && entering.valid
        && phase != PHASE_CALM && chance(
            50
        )) begin
      selection_due = 1'b1;
      input_generation++;
    end
    entering.generation = input_generation;

    port = delay_line[LATENCY-1];
    for (int i = LATENCY - 1; i > 0; i--) begin
      delay_line[i] = delay_line[i-1];
    end
    delay_line[0] = entering;

    word.valid <= port.valid;
    word.marker <= 1'b0;
    word.bypass <= port.bypass;
    word.generation <= port.generation;
    word.sample <= port.sample;
    word.d_term <= port.d_term;
    word.e_term <= port.e_term;
    word.clip <= port.clip;
  endtask

  task automatic drive_idle();
    word.valid <= 1'b0;
    word.marker <= 1'b0;
    word.bypass <= 1'b0;
    word.generation <= '0;
    word.sample <= '0;
    word.d_term <= '0;
    word.e_term <= '0;
    word.clip <= '0;
    commit.armed <= 1'b0;
    commit.generation <= '0;
    ctrl.adapt <= 1'b0;
    ctrl.bypass <= 1'b0;
    ctrl.restart <= 1'b0;
    ctrl.block_log2 <= LOG2_W'(BLOCK_LOG2_RESET);
    ctrl.update_busy <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
      drive_idle();
    end else begin
      check_outputs();
      model_port();
      if (cycle % PHASE_CYCLES == 0) begin
        start_phase();
      end
      drive_next();
    end
    cycle++;
  end

  initial begin
    cycle = 0;
    errors = 0;
    whole_blocks = 0;
    primers = 0;
    dropped = 0;
    abandoned = 0;
    early_primers = 0;
    old_generation_words = 0;
    causes = '{default: 0};
    phase = PHASE_CALM;
    gap_rate = 0;
    event_rate = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // reset under traffic
    wait (cycle == RESET_CYCLE);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    wait (cycle == CYCLES);
    $display("whole blocks %0d, primers %0d, words of an old generation %0d", whole_blocks,
             primers, old_generation_words);
    $display("cuts: gap %0d, bypassed word %0d, restart %0d, adapt %0d, bypass %0d, armed %0d,",
             causes[CAUSE_GAP], causes[CAUSE_WORD_BYPASS], causes[CAUSE_RESTART],
             causes[CAUSE_ADAPT], causes[CAUSE_BYPASS], causes[CAUSE_ARMED]);
    $display("armed at the last word %0d, dropped %0d, updates abandoned %0d, early primers %0d",
             causes[CAUSE_ARMED_LAST], dropped, abandoned, early_primers);
    if (whole_blocks < MIN_WHOLE) begin
      fail($sformatf("only %0d whole blocks", whole_blocks));
    end
    if (dropped == 0 || early_primers == 0) begin
      fail($sformatf("dropped blocks %0d, early primers %0d", dropped, early_primers));
    end
    for (int c = 0; c < CAUSES; c++) begin
      if (causes[c] == 0) begin
        fail($sformatf("no cut of kind %0d", c));
      end
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
