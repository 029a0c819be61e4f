module ost_feed_formal #(
    parameter int unsigned LANES = 4,
    parameter int unsigned CODE_W = 6,
    parameter int unsigned BIN_W = 3
) (
    input logic clk,
    input logic rst_n,

    // ADC port and front end
    input logic [LANES-1:0][CODE_W-1:0] adc_code,
    input logic [LANES-1:0] adc_overrange,
    input logic adc_valid,
    input logic cal_ack,

    // commands and settings, one command a cycle as the registers give them
    input logic [10:0] command_bits,
    input logic [LANES-1:0] lane_mask_in,
    input logic mode_in,
    input logic continuous_in,
    input logic [ost_pkg::LOG2_W-1:0] record_log2_in,
    input logic [ost_pkg::LFSR_W-1:0] lfsr_seed_in,
    input logic overrange_mode_in,
    input logic [31:0] ack_timeout_in,

`include "ost_seq_units_ports.svh"

    // solver reads
    input logic target_valid,
    input logic [CODE_W-2:0] target_addr,
    input logic reference_valid,
    input logic [CODE_W-2:0] reference_addr,

    // histogram window
    input logic host_request,
    input logic host_select_reference,
    input logic [CODE_W-1:0] host_bin,

    // picks the word that the taps proof follows
    input logic watch_pick
);

  import ost_pkg::*;

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned ADDR_W = CODE_W - 1;
  localparam int unsigned GUARD = ACK_GUARD;
  // a word presented in port cycle c leaves the guard delay line in c + 18
  localparam int unsigned SLOT_DELAY = GUARD + 2;
  // ack at the port from c - 16 to c + 16, seen from the cycle c + 18
  localparam int unsigned ACK_SPAN = SLOT_DELAY + GUARD;
  localparam int unsigned AGE_W = 7;
  // a window read that meets a clear: the clear plus the 24 cycles of a read, less the register
  // stage between the unit's answer and pready
  localparam int unsigned CLEAR_READ_BOUND = 2 ** ADDR_W + 23;

  function automatic logic [LFSR_W-1:0] lfsr_step(input logic [LFSR_W-1:0] state);
    // x^16 + x^14 + x^13 + x^11 + 1
    return {state[14:0], state[15] ^ state[13] ^ state[12] ^ state[10]};
  endfunction

  function automatic logic [CODE_W-1:0] handled(input logic [CODE_W-1:0] code,
                                                input logic overrange, input logic mode);
    if (mode && overrange) begin
      return code[CODE_W-1] ? {CODE_W{1'b1}} : {CODE_W{1'b0}};
    end
    return code;
  endfunction

  function automatic logic [AGE_W-1:0] age_step(input logic [AGE_W-1:0] age);
    return &age ? age : age + AGE_W'(1);
  endfunction

  cfg_t cfg;
  command_t command;
  logic cal_ack_sync;
  logic cal_req;
  seq_state_e state;
  logic [LANE_W-1:0] lane;
  result_e result;
  logic busy;
  events_t events;
  logic command_done;
  command_status_e command_code;

  ost_word_if #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) word ();
  ost_tap_if #(.CODE_W(CODE_W)) tap ();
  ost_select_if commit_select ();
  ost_ingress_ctrl_if #(.LANES(LANES)) ingress_ctrl ();
  ost_hist_ctrl_if hist_ctrl ();
  ost_hist_read_if #(
      .ADDR_W(ADDR_W),
      .BIN_W (BIN_W)
  ) hist_read ();
  ost_hist_host_if #(
      .CODE_W(CODE_W),
      .BIN_W (BIN_W)
  ) hist_host ();
  ost_table_ctrl_if #(.LANES(LANES)) table_ctrl ();
  ost_solve_ctrl_if #(.CODE_W(CODE_W)) solve_ctrl ();
  ost_build_ctrl_if #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) build_ctrl ();
  ost_map_if #(.LANES(LANES)) map ();

  always_comb begin
    command = command_t'(command_bits);
    command.order_apply = 1'b0;
    cfg = '0;
    cfg.mode = cal_mode_e'(mode_in);
    cfg.continuous = continuous_in;
    cfg.record_log2 = record_log2_in;
    cfg.lfsr_seed = lfsr_seed_in;
    cfg.overrange_mode = overrange_mode_in;
    cfg.ack_timeout = ack_timeout_in;
  end

  // units under proof, connected as in ost_top
  ost_sync u_cal_ack_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (cal_ack),
      .q    (cal_ack_sync)
  );

  ost_ingress #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .adc_code      (adc_code),
      .adc_overrange (adc_overrange),
      .adc_valid     (adc_valid),
      .acq_boundary  (1'b0),
      .init_busy     (table_ctrl.init_busy),
      .overrange_mode(cfg.overrange_mode),
      .lfsr_seed     (cfg.lfsr_seed),
      .timeout       (cfg.boundary_timeout),
      .ctrl          (ingress_ctrl),
      .select        (commit_select),
      .word          (word),
      .tap           (tap)
  );

  ost_hist #(
      .CODE_W(CODE_W),
      .BIN_W (BIN_W)
  ) u_hist (
      .clk  (clk),
      .rst_n(rst_n),
      .tap  (tap),
      .ctrl (hist_ctrl),
      .read (hist_read),
      .host (hist_host)
  );

  ost_seq #(
      .LANES(LANES)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .command           (command),
      .lane_mask         (lane_mask_in),
      .command_lane      ('0),
      .command_lane_valid(1'b1),
      .cal_ack_sync      (cal_ack_sync),
      .cal_req           (cal_req),
      .map               (map),
      .table_ctrl        (table_ctrl),
      .hist_ctrl         (hist_ctrl),
      .solve_ctrl        (solve_ctrl),
      .build_ctrl        (build_ctrl),
      .ingress_ctrl      (ingress_ctrl),
      .state             (state),
      .lane              (lane),
      .result            (result),
      .busy              (busy),
      .events            (events),
      .command_done      (command_done),
      .command_code      (command_code)
  );

  // no commit is armed, and the slot order stays
  assign commit_select.armed = 1'b0;
  assign commit_select.policy = POLICY_IMMEDIATE;
  assign commit_select.arm_start = 1'b0;
  assign ingress_ctrl.order_apply = 1'b0;
  assign ingress_ctrl.order_pending = '0;

  assign hist_read.target_valid = target_valid;
  assign hist_read.target_addr = target_addr;
  assign hist_read.reference_valid = reference_valid;
  assign hist_read.reference_addr = reference_addr;
  assign hist_host.request = host_request;
  assign hist_host.select_reference = host_select_reference;
  assign hist_host.bin = host_bin;

  `include "ost_seq_units_env.svh"

  // environment
  logic started = 1'b0;
  logic past_rst_n = 1'b0;
  logic host_held_q;
  logic host_done_q;
  logic [CODE_W:0] host_command_q;
  logic [60:0] settings;
  logic [60:0] settings_q;

  assign settings = {
    lane_mask_in, mode_in, continuous_in, record_log2_in, lfsr_seed_in, overrange_mode_in,
    ack_timeout_in
  };

  always_ff @(posedge clk) begin
    started <= 1'b1;
    past_rst_n <= rst_n;
    host_held_q <= host_request && !hist_host.done;
    host_done_q <= hist_host.done;
    host_command_q <= {host_select_reference, host_bin};
    settings_q <= settings;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    // the register window holds a request and its bin until done and drops it for a cycle after
    if (started && past_rst_n && rst_n) begin
      if (host_held_q) begin
        assume (host_request && {host_select_reference, host_bin} == host_command_q);
      end
      if (host_done_q) begin
        assume (!host_request);
      end
    end
    // APB has one transfer at a time, so no register write meets a window read
    if (host_request) begin
      assume (command_bits == '0 && settings == settings_q);
    end
    assume ($countones(command_bits[6:0]) <= 1);
    if (command_bits[6:0] != '0) begin
      assume (command_bits[10:8] == '0);
    end
    assume (!(command.start && command.cal_reset));
    assume (record_log2_in >= 6'd10 && record_log2_in <= 6'd32);
    assume (lfsr_seed_in != '0);
  end

  // port history: words taken, cal_ack at the port and after the synchronizer, cycles since reset
  logic take;
  logic [SLOT_DELAY-1:0] presented_q;
  logic [ACK_SPAN-1:0] ack_port_q;
  logic [2*GUARD-1:0] sync_q;
  logic [AGE_W-1:0] reset_age_q;
  logic window;
  logic absolute;

  assign take = rst_n && adc_valid && !table_ctrl.init_busy;

  always_ff @(posedge clk) begin
    ack_port_q <= {ack_port_q[ACK_SPAN-2:0], cal_ack};
    if (!rst_n) begin
      presented_q <= '0;
      sync_q <= '0;
      reset_age_q <= '0;
    end else begin
      presented_q <= {presented_q[SLOT_DELAY-2:0], take};
      sync_q <= {sync_q[2*GUARD-2:0], cal_ack_sync};
      reset_age_q <= age_step(reset_age_q);
    end
  end

  // ack high at the port from c - 16 to c + 16 for the word presented in c = now - 18
  assign window = &ack_port_q[ACK_SPAN-1:1];
  assign absolute = u_seq.mode_q == MODE_ABSOLUTE;

  // the word at the slot, two cycles later at h3
  logic [2:1] eligible_taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eligible_taken_q <= '0;
    end else begin
      eligible_taken_q <= {eligible_taken_q[1],
                           u_hist.word_take && hist_ctrl.eligible_word && (!absolute || window)};
    end
  end

  // reference LFSR: the seed at the record's first word, one step after every valid word
  logic record_now;
  logic first_word;
  logic record_begun_q;
  logic [LFSR_W-1:0] lfsr_q;
  logic [LFSR_W-1:0] lfsr_word;

  assign record_now = state == SEQ_ACCUMULATE;
  assign first_word = presented_q[0] && record_now && !record_begun_q;
  assign lfsr_word  = first_word ? cfg.lfsr_seed : lfsr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_begun_q <= 1'b0;
    end else begin
      record_begun_q <= record_now && (record_begun_q || first_word);
      if (presented_q[0]) begin
        lfsr_q <= lfsr_step(lfsr_word);
      end
    end
  end

  // one word followed from the port to h3
  logic watch_busy_q;
  logic [AGE_W-1:0] watch_age_q;
  logic [LANES-1:0][CODE_W-1:0] watch_code_q;
  logic [LANES-1:0] watch_overrange_q;
  logic [LANE_W-1:0] watch_target_q;
  logic [LANE_W-1:0] watch_reference_q;
  logic watch_mode_q;
  logic watch_in_record_q;
  logic [CODE_W-1:0] expect_target;
  logic [CODE_W-1:0] expect_reference;
  logic expect_overrange;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_busy_q <= 1'b0;
      watch_age_q <= '0;
    end else if (!watch_busy_q) begin
      watch_busy_q <= take && watch_pick;
      watch_age_q <= AGE_W'(1);
    end else begin
      watch_busy_q <= watch_age_q < AGE_W'(SLOT_DELAY + 2);
      watch_age_q <= age_step(watch_age_q);
    end
    if (!watch_busy_q) begin
      watch_code_q <= adc_code;
      watch_overrange_q <= adc_overrange;
    end
    if (watch_busy_q && watch_age_q == AGE_W'(1)) begin
      watch_target_q <= lane;
      watch_reference_q <= lfsr_word[LANE_W-1:0];
      watch_mode_q <= cfg.overrange_mode;
      watch_in_record_q <= record_now;
    end
  end

  assign expect_target = handled(
      watch_code_q[watch_target_q], watch_overrange_q[watch_target_q], watch_mode_q
  );
  assign expect_reference = handled(
      watch_code_q[watch_reference_q], watch_overrange_q[watch_reference_q], watch_mode_q
  );
  assign expect_overrange = watch_overrange_q[watch_target_q];

  logic watch_at_slot;
  logic watch_at_h3;
  logic [COUNT_W-1:0] overrange_count_q;
  logic overrange_counted_q;
  logic overrange_expected_q;

  assign watch_at_slot = watch_busy_q && watch_age_q == AGE_W'(SLOT_DELAY);
  assign watch_at_h3 = watch_busy_q && watch_age_q == AGE_W'(SLOT_DELAY + 2);

  always_ff @(posedge clk) begin
    overrange_count_q <= hist_ctrl.overrange;
    overrange_counted_q <= rst_n && watch_at_h3 && u_hist.accept && !hist_ctrl.clear;
    overrange_expected_q <= expect_overrange;
  end

  // an eligible word, then one refused by the guard window, in the same absolute record
  logic guard_taken_q;
  logic guard_refused_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !hist_ctrl.record_open) begin
      guard_taken_q <= 1'b0;
      guard_refused_q <= 1'b0;
    end else begin
      if (hist_ctrl.eligible_word && absolute) begin
        guard_taken_q <= 1'b1;
      end
      if (guard_taken_q && u_hist.slot_valid && u_hist.slot_word.in_record && absolute &&
          !window) begin
        guard_refused_q <= 1'b1;
      end
    end
  end

  // window read wait from its first waiting cycle, clears included
  logic [AGE_W-1:0] clear_read_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !host_request || hist_host.done || hist_ctrl.init_busy) begin
      clear_read_wait_q <= '0;
    end else begin
      clear_read_wait_q <= age_step(clear_read_wait_q);
    end
  end

  always_ff @(posedge clk) begin
    if (started) begin
`ifdef PROOF_GUARD
`ifdef GUARD_HELPERS
      // pipeline and synchronizer against the port history, so that pdr decides in seconds
      assert (u_ingress.s1_valid == presented_q[0]);
      assert (tap.valid == presented_q[1]);
      for (int stage = 0; stage < GUARD; stage++) begin
        assert (u_hist.guard_valid[stage] == presented_q[stage+2]);
      end
      if (u_cal_ack_sync.chain[0] || reset_age_q >= AGE_W'(1)) begin
        assert (u_cal_ack_sync.chain[0] == ack_port_q[0]);
      end
      if (cal_ack_sync || reset_age_q >= AGE_W'(2)) begin
        assert (cal_ack_sync == ack_port_q[1]);
      end
      assert (u_seq.ack_run_q <= 6'(2 * GUARD));
      for (int run = 0; run < 2 * GUARD; run++) begin
        if (sync_q[run] || reset_age_q >= AGE_W'(run + 3)) begin
          assert (sync_q[run] == ack_port_q[run+2]);
        end
        assert ((u_seq.ack_run_q > 6'(run)) ==
            &(sync_q | ~({(2 * GUARD) {1'b1}} >> (2 * GUARD - 1 - run))));
      end
`endif
      if (rst_n) begin
        // a word reaches the histograms only from the port, 18 cycles after it was presented
        if (hist_ctrl.eligible_word) begin
          assert (presented_q[SLOT_DELAY-1] && u_hist.slot_word.in_record);
        end
        // in absolute mode only inside the guard window, in relative mode the gate is open
        if (hist_ctrl.eligible_word && absolute) begin
          assert (window);
        end
        if (!absolute) begin
          assert (hist_ctrl.gate);
        end
        if (absolute && reset_age_q > AGE_W'(ACK_SPAN)) begin
          assert (hist_ctrl.gate == window);
        end
        // a word enters both histograms only from such a slot
        if (u_hist.accept) begin
          assert (eligible_taken_q[2]);
        end
      end
`endif
`ifdef PROOF_TAPS
      // the reference LFSR and the followed word in every stage, for the induction
      assert (record_begun_q == u_ingress.record_started);
      if (record_begun_q) begin
        assert (lfsr_q == u_ingress.lfsr_state);
      end
      if (watch_busy_q) begin
        assert (watch_age_q >= AGE_W'(1) && watch_age_q <= AGE_W'(SLOT_DELAY + 2));
      end
      if (watch_busy_q && watch_age_q == AGE_W'(1)) begin
        assert (u_ingress.s1_valid);
        assert (u_ingress.s1_code == watch_code_q && u_ingress.s1_overrange == watch_overrange_q);
      end
      if (watch_busy_q && watch_age_q == AGE_W'(2)) begin
        assert (tap.valid && tap.in_record == watch_in_record_q);
        assert (tap.target_code == expect_target && tap.target_overrange == expect_overrange);
        if (watch_in_record_q) begin
          assert (tap.reference_code == expect_reference);
        end
      end
      for (int stage = 0; stage < GUARD; stage++) begin
        if (watch_busy_q && watch_age_q == AGE_W'(stage + 3)) begin
          assert (u_hist.guard_valid[stage]);
          assert (u_hist.guard_word[stage].in_record == watch_in_record_q);
          assert (u_hist.guard_word[stage].target_code == expect_target);
          assert (u_hist.guard_word[stage].target_overrange == expect_overrange);
          if (watch_in_record_q) begin
            assert (u_hist.guard_word[stage].reference_code == expect_reference);
          end
        end
      end
      if (watch_busy_q && watch_age_q == AGE_W'(SLOT_DELAY + 1) && u_hist.word_h2) begin
        assert (u_hist.overrange_h2 == expect_overrange);
        assert ({u_hist.u_target.h2_addr, u_hist.u_target.h2_half} == expect_target);
        assert ({u_hist.u_reference.h2_addr, u_hist.u_reference.h2_half} == expect_reference);
        assert (u_hist.u_target.h2_increment && u_hist.u_reference.h2_increment);
      end
      if (rst_n) begin
        // every eligible word is the target sub-ADC's handled code and one sample of the
        // LFSR's sub-ADC, taken into both histograms unless the slot went to a host read
        if (watch_at_slot && hist_ctrl.eligible_word) begin
          assert (u_hist.slot_word.target_code == expect_target);
          assert (u_hist.slot_word.reference_code == expect_reference);
          assert (u_hist.slot_word.target_overrange == expect_overrange);
          assert (u_hist.word_take != u_hist.host_take);
        end
        if (watch_at_slot && u_hist.word_take) begin
          assert (u_hist.target_issue && u_hist.reference_issue);
          assert ({u_hist.target_issue_addr, u_hist.target_issue_half} == expect_target);
          assert ({u_hist.reference_issue_addr, u_hist.reference_issue_half} == expect_reference);
        end
        // the accepted word is counted as overrange by its target's bit
        if (watch_at_h3 && u_hist.accept) begin
          assert (u_hist.overrange_h3 == expect_overrange);
          assert ({u_hist.u_target.h3_addr, u_hist.u_target.h3_half} == expect_target);
          assert ({u_hist.u_reference.h3_addr, u_hist.u_reference.h3_half} == expect_reference);
        end
        if (overrange_counted_q) begin
          assert (hist_ctrl.overrange == overrange_count_q + COUNT_W'(overrange_expected_q));
        end
      end
`endif
`ifdef PROOF_CLEAR_READ
      assert (clear_read_wait_q <= AGE_W'(CLEAR_READ_BOUND));
`endif
`ifdef PROOF_COVER
      if (rst_n) begin
        cover (hist_ctrl.eligible_word && absolute);
        cover (hist_ctrl.eligible_word && absolute && guard_refused_q);
        cover (hist_ctrl.eligible_word && !absolute);
        cover (u_hist.slot_valid && u_hist.slot_word.in_record && hist_ctrl.record_open &&
            absolute && !window);
        cover (watch_at_h3 && u_hist.accept && watch_mode_q && expect_overrange &&
            watch_target_q != watch_reference_q);
        cover (hist_host.done && clear_read_wait_q > AGE_W'(2 ** ADDR_W));
      end
`endif
    end
  end

endmodule
