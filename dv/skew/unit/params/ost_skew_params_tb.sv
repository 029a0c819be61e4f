`timescale 1ns / 1ps

module ost_skew_params_tb #(
    parameter int unsigned SLOTS = 16,
    parameter int unsigned RANDOM_ACCESSES = 6000
);

  import ost_skew_pkg::*;

  localparam int unsigned KINDS = 3;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  // cases of the where-requests-meet table and other corners, counted as they happen
  typedef enum int {
    CASE_LOAD_AND_HOST_ARM,
    CASE_CANCEL_IN_SELECTION,
    CASE_RESTART_IN_SELECTION,
    CASE_RESTART_AND_LOAD,
    CASE_WRITE_AND_LOAD,
    CASE_PULSE_IN_ARMING_CYCLE,
    CASE_CLEAR_AND_EVENT,
    CASE_TIMEOUT_1,
    CASE_TIMEOUT_2,
    CASE_TIMEOUT_LARGE,
    CASE_TIMEOUT_EDGE_MISS,
    CASE_PULSE_IN_GAP,
    CASE_FENCE,
    CASE_REVERT_TWICE,
    CASE_WRITE_TAKEN,
    CASE_WRITE_REFUSED,
    CASE_MULTIPLE,
    CASE_RESTART_DISARMS,
    CASE_CANCEL_DISARMS,
    CASE_ACCESS_AFTER_RESET,
    CASE_HIGH_WORD_LATCHED,
    CASE_PULSE_ON_FENCED,
    CASE_COUNT
  } case_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  int unsigned cycle;
  int unsigned errors;
  int unsigned hits[CASE_COUNT];

  always @(posedge clk) cycle <= cycle + 1;

  // apb
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  ost_skew_commit_if #(.SLOTS(SLOTS)) commit_link ();
  ost_skew_update_if #(.SLOTS(SLOTS)) update_link ();
  ost_skew_host_if #(.SLOTS(SLOTS)) host_link ();
  ost_skew_ctrl_if ctrl_link ();
  ost_skew_block_if #(.SLOTS(SLOTS)) block_link ();

  ost_skew_params #(
      .SLOTS(SLOTS)
  ) u_params (
      .clk(clk),
      .rst_n(rst_n),
      .commit(commit_link.params),
      .update(update_link.params),
      .host(host_link.params),
      .ctrl(ctrl_link.params)
  );

  ost_skew_regs #(
      .SLOTS(SLOTS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .host(host_link.regs),
      .ctrl(ctrl_link.regs),
      .block(block_link.monitor)
  );

  // stand-in settings, varied by the tests
  int unsigned valid_percent = 80;
  int unsigned boundary_percent = 5;
  int unsigned update_percent = 10;
  int unsigned result_percent = 5;

  // correction path stand-in: words, boundary pulses and the selection rule of the correction
  // path, with the timeout flag of the unit under test
  logic word_valid;
  logic word_boundary;
  logic candidate_q;
  logic candidate_boundary_q;
  logic [INDEX_W-1:0] candidate_index_q;
  logic [INDEX_W-1:0] word_index_q;
  logic memory_q;
  int fence_q;
  logic select;
  logic select_by_timeout;

  // requests that the APB master places in a chosen cycle of its access
  localparam int MEET_NONE = 0;
  localparam int MEET_PULSE_LAST = 1;
  localparam int MEET_LOAD_LAST = 2;
  localparam int MEET_LOAD_COMMAND = 3;
  localparam int MEET_GAP_PULSE_COMMAND = 4;
  localparam int MEET_PULSE_COMMAND = 5;

  logic boundary_force = 1'b0;
  logic gap_force = 1'b0;
  logic load_force = 1'b0;

  always @(posedge clk) begin
    word_valid <= !gap_force && (boundary_force || $urandom_range(99) < valid_percent);
    word_boundary <= boundary_force || gap_force || $urandom_range(99) < boundary_percent;
  end

  always_comb begin
    select = rst_n && commit_link.armed && candidate_q && fence_q == 0 &&
        (!commit_link.policy_boundary || candidate_boundary_q || memory_q ||
         commit_link.timeout_expired);
    select_by_timeout = select && commit_link.policy_boundary && !candidate_boundary_q && !memory_q;
  end

  assign commit_link.select = select;
  assign commit_link.select_by_timeout = select_by_timeout;
  assign commit_link.select_index = candidate_index_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      candidate_q <= 1'b0;
      candidate_boundary_q <= 1'b0;
      candidate_index_q <= '0;
      // the unit only stores the index, so start it anywhere to move its high word
      word_index_q <= INDEX_W'({$urandom, $urandom});
      memory_q <= 1'b0;
      fence_q <= 0;
    end else begin
      candidate_q <= word_valid;
      candidate_boundary_q <= word_boundary;
      candidate_index_q <= word_index_q;
      if (word_valid) begin
        word_index_q <= word_index_q + 1'b1;
      end
      if (select || !commit_link.armed) begin
        memory_q <= 1'b0;
      end else if (candidate_boundary_q && (!candidate_q || fence_q != 0)) begin
        memory_q <= 1'b1;
      end
      if (select) begin
        fence_q <= COMMIT_FENCE + 1;
      end else if (fence_q != 0) begin
        fence_q <= fence_q - 1;
      end
    end
  end

  // update stand-in: busy for a few cycles, then a load while nothing is armed
  int busy_left;
  logic busy;
  logic load;
  logic [KINDS-1:0][SLOTS-1:0][PARAM_W-1:0] load_set;

  always @(posedge clk) begin
    load <= 1'b0;
    if (!rst_n) begin
      busy_left <= 0;
      busy <= 1'b0;
    end else if (load_force) begin
      busy <= 1'b1;
      busy_left <= 0;
      load <= 1'b1;
      for (int kind = 0; kind < KINDS; kind++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          load_set[kind][slot] <= PARAM_W'($urandom);
        end
      end
    end else if (busy) begin
      if (commit_link.armed || ctrl_link.restart) begin
        busy <= 1'b0;
      end else if (busy_left == 0) begin
        busy <= 1'b0;
      end else begin
        busy_left <= busy_left - 1;
        if (busy_left == 1) begin
          load <= 1'b1;
          for (int kind = 0; kind < KINDS; kind++) begin
            for (int slot = 0; slot < SLOTS; slot++) begin
              load_set[kind][slot] <= PARAM_W'($urandom);
            end
          end
        end
      end
    end else if (!commit_link.armed && $urandom_range(99) < update_percent) begin
      busy <= 1'b1;
      busy_left <= $urandom_range(6, 1);
    end
  end

  // a load is only raised while nothing is armed, as the update does
  assign update_link.load = load && !commit_link.armed;
  assign update_link.gain = load_set[PARAM_GAIN];
  assign update_link.delay = load_set[PARAM_DELAY];
  assign update_link.bw = load_set[PARAM_BW];
  assign ctrl_link.update_busy = busy;

  // block results and flags
  always @(posedge clk) begin
    ctrl_link.result_valid <= $urandom_range(99) < result_percent;
    ctrl_link.result_code <= block_code_e'($urandom_range(6));
    ctrl_link.converged_event <= $urandom_range(99) < 2;
    ctrl_link.clamp_event <= $urandom_range(99) < 2;
    if ($urandom_range(99) < 3) begin
      ctrl_link.converged <= 1'($urandom);
      ctrl_link.clamped <= 1'($urandom);
      ctrl_link.acquisition <= 1'($urandom);
    end
  end

  // statistics snapshot
  logic signed [LAGS-1:0][SLOTS-1:0][LAG_ACC_W-1:0] stats_lag;
  logic signed [SLOTS-1:0][SUM_ACC_W-1:0] stats_sum;
  logic signed [SLOTS-1:0][SUM_ACC_W-1:0] stats_parity;
  logic signed [SENS_KINDS-1:0][SENS_ACC_W-1:0] stats_sens;
  logic [CLIP_COUNT_W-1:0] stats_clip;
  logic [WORD_COUNT_W-1:0] stats_words;

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  task automatic new_snapshot();
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lag = 0; lag < LAGS; lag++) begin
        stats_lag[lag][slot] = LAG_ACC_W'(random64());
      end
      stats_sum[slot] = SUM_ACC_W'(random64());
      stats_parity[slot] = SUM_ACC_W'(random64());
    end
    for (int kind = 0; kind < SENS_KINDS; kind++) begin
      stats_sens[kind] = SENS_ACC_W'(random64());
    end
    stats_clip  = CLIP_COUNT_W'(random64());
    stats_words = WORD_COUNT_W'(random64());
  endtask

  assign block_link.lag = stats_lag;
  assign block_link.sum = stats_sum;
  assign block_link.parity_sum = stats_parity;
  assign block_link.sens = stats_sens;
  assign block_link.clip_count = stats_clip;
  assign block_link.words = stats_words;
  assign block_link.done = 1'b0;
  assign block_link.cut = 1'b0;
  assign block_link.running = 1'b0;
  assign block_link.block_log2 = '0;

  // reference model, from the interface reference

  // settings
  logic m_adapt;
  logic m_bypass;
  logic m_policy;
  logic [31:0] m_timeout;
  logic [31:0] m_block_log2;
  logic [31:0] m_loop_gain;
  logic [31:0] m_acq_blocks;
  logic [31:0] m_clip_levels;
  logic [31:0] m_ovr_ctrl;
  logic [31:0] m_lim_clip;
  logic [31:0] m_lim_activity;
  logic [31:0] m_lim_locked;
  logic [31:0] m_lim_narrow;
  logic [31:0] m_lim_converged;
  logic [31:0] m_clamp_gain;
  logic [31:0] m_clamp_delay;
  logic [31:0] m_clamp_bw;
  logic [7:0] m_irq_enable;

  // status
  logic [7:0] m_irq_status;
  logic [7:0] m_irq_raw;
  logic m_irq;
  logic [2:0] m_last_code;
  logic [1:0] m_cmd_code;
  logic [31:0] m_block_count;
  logic [31:0] m_update_count;
  logic [31:0] m_discard_count;
  logic [31:0] m_hold_count;

  // commands in their command cycle
  logic [2:0] m_command;
  logic m_command_valid;
  logic m_restart;

  // sets and commits
  logic [PARAM_W-1:0] m_live[KINDS][SLOTS];
  logic [PARAM_W-1:0] m_pending[KINDS][SLOTS];
  logic [PARAM_W-1:0] m_previous[KINDS][SLOTS];
  logic [GEN_W-1:0] m_generation;
  logic [INDEX_W-1:0] m_commit_index;
  logic m_armed;
  logic m_revert;
  logic m_armed_policy;
  logic [31:0] m_armed_timeout;
  longint m_arm_cycle;
  logic m_memory;
  longint m_last_select;
  int m_reverts_in_row;

  // word history for the selection rule
  logic m_word_valid;
  logic m_word_boundary;

  // access in progress
  logic m_in_access;
  logic [31:0] m_expected_read;
  logic m_expected_error;
  logic m_after_reset;
  logic [31:0] m_stats_high;
  logic [15:0] m_index_high;

  task automatic model_reset();
    m_adapt = 1'b0;
    m_bypass = 1'b0;
    m_policy = 1'b0;
    m_timeout = '0;
    m_block_log2 = 16;
    m_loop_gain = 32'h0002_0280;
    m_acq_blocks = 64;
    m_clip_levels = 32'hFFF0_000F;
    m_ovr_ctrl = '0;
    m_lim_clip = 32'h10;
    m_lim_activity = 256;
    m_lim_locked = 32'h500;
    m_lim_narrow = 32'h051F_0100;
    m_lim_converged = 32'h0008_0100;
    m_clamp_gain = 32'h7FFF;
    m_clamp_delay = 32'h7FFF;
    m_clamp_bw = 32'h7FFF;
    m_irq_enable = '0;
    m_irq_status = '0;
    m_irq_raw = '0;
    m_irq = 1'b0;
    m_last_code = '0;
    m_cmd_code = '0;
    m_block_count = '0;
    m_update_count = '0;
    m_discard_count = '0;
    m_hold_count = '0;
    m_command = '0;
    m_command_valid = 1'b0;
    m_restart = 1'b0;
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        m_live[kind][slot] = '0;
        m_pending[kind][slot] = '0;
        m_previous[kind][slot] = '0;
      end
    end
    m_generation = '0;
    m_commit_index = '0;
    m_armed = 1'b0;
    m_revert = 1'b0;
    m_armed_policy = 1'b0;
    m_armed_timeout = '0;
    m_arm_cycle = 0;
    m_memory = 1'b0;
    m_last_select = -100;
    m_reverts_in_row = 0;
    m_word_valid = 1'b0;
    m_word_boundary = 1'b0;
    m_in_access = 1'b0;
    m_stats_high = '0;
    m_index_high = '0;
  endtask

  function automatic logic [31:0] status_word();
    logic [31:0] word = '0;
    word[0] = m_adapt && !m_bypass;
    word[1] = m_armed;
    word[2] = busy;
    word[3] = ctrl_link.converged;
    word[4] = ctrl_link.clamped;
    word[5] = ctrl_link.acquisition;
    word[10:8] = m_last_code;
    word[13:12] = m_cmd_code;
    return word;
  endfunction

  function automatic logic [63:0] stats_value(input int offset, output logic mapped);
    int group = offset / 'h80;
    int slot = (offset % 'h80) / 8;
    mapped = 1'b1;
    if (group < 5) begin
      if (slot >= SLOTS) begin
        return '0;
      end
      case (group)
        0, 1, 2: return 64'(signed'(stats_lag[group][slot]));
        3: return 64'(signed'(stats_sum[slot]));
        default: return 64'(signed'(stats_parity[slot]));
      endcase
    end
    if (offset >= 'h280 && offset < 'h2C0) begin
      return 64'(signed'(stats_sens[(offset-'h280)/8]));
    end
    if (offset >= 'h2C0 && offset < 'h2C8) begin
      return 64'(stats_clip);
    end
    if (offset >= 'h2C8 && offset < 'h2D0) begin
      return 64'(stats_words);
    end
    mapped = 1'b0;
    return '0;
  endfunction

  // read value and refusal of an access, as decided from the register map
  task automatic decode(input logic [11:0] address, input logic write, input logic [31:0] data,
                        output logic [31:0] value, output logic error);
    int   word = int'(address) & ~3;
    logic mapped = 1'b1;
    logic writable = 1'b0;
    value = '0;
    if (word < 'h80) begin
      writable = 1'b1;
      case (word)
        'h000: begin
          value = 32'h4F53_4B57;
          writable = 1'b0;
        end
        'h004: value = {23'b0, m_policy, 6'b0, m_bypass, m_adapt};
        'h008: value = m_timeout;
        'h00C: begin
          value = m_block_log2;
          if (write && (data < 12 || data > 24)) begin
            writable = 1'b0;
          end
        end
        'h010: value = m_loop_gain;
        'h014: value = m_acq_blocks;
        'h018: value = m_clip_levels;
        'h01C: value = m_ovr_ctrl;
        'h020: value = m_lim_clip;
        'h024: value = m_lim_activity;
        'h028: value = m_lim_locked;
        'h02C: value = m_lim_narrow;
        'h030: value = m_lim_converged;
        'h034: value = m_clamp_gain;
        'h038: value = m_clamp_delay;
        'h03C: value = m_clamp_bw;
        'h040: value = '0;
        'h070: value = 32'(m_irq_status);
        'h074: value = 32'(m_irq_enable);
        default: begin
          writable = 1'b0;
          case (word)
            'h044:   value = status_word();
            'h048:   value = 32'(m_generation);
            'h050: begin
              value = m_commit_index[31:0];
              if (!write) begin
                m_index_high = m_commit_index[47:32];
              end
            end
            'h054: begin
              value = 32'(m_index_high);
              if (!write && m_index_high != m_commit_index[47:32]) begin
                hits[CASE_HIGH_WORD_LATCHED]++;
              end
            end
            'h058:   value = m_block_count;
            'h05C:   value = m_update_count;
            'h060:   value = m_discard_count;
            'h064:   value = m_hold_count;
            'h078:   value = 32'(m_irq_raw);
            default: mapped = 1'b0;
          endcase
        end
      endcase
    end else if (word >= 'h400 && word < 'h700 && (word & 'hFF) < 'hC0) begin
      int kind = (word & 'hFF) / 'h40;
      int slot = (word & 'h3F) / 4;
      writable = word >= 'h500 && word < 'h600;
      if (slot < SLOTS) begin
        case (word / 'h100)
          4: value = 32'(signed'(m_live[kind][slot]));
          5: value = 32'(signed'(m_pending[kind][slot]));
          default: value = 32'(signed'(m_previous[kind][slot]));
        endcase
      end
    end else if (word >= 'h800) begin
      logic [63:0] wide = stats_value(word - 'h800, mapped);
      if ((word & 4) == 0) begin
        value = wide[31:0];
        if (!write && mapped) begin
          m_stats_high = wide[63:32];
        end
      end else begin
        value = m_stats_high;
        if (!write && mapped && m_stats_high != wide[63:32]) begin
          hits[CASE_HIGH_WORD_LATCHED]++;
        end
      end
    end else begin
      mapped = 1'b0;
    end
    error = !mapped || (write && !writable);
  endtask

  function automatic logic write_allowed();
    return !m_adapt && !m_armed && !busy && !update_link.load;
  endfunction

  task automatic check(input logic condition, input string what);
    if (!condition) begin
      errors++;
      if (errors < 20) begin
        $error("cycle %0d: %s", cycle, what);
      end
    end
  endtask

  task automatic check_sets();
    for (int slot = 0; slot < SLOTS; slot++) begin
      check(
          host_link.live_gain[slot] == m_live[PARAM_GAIN][slot] &&
            host_link.live_delay[slot] == m_live[PARAM_DELAY][slot] &&
            host_link.live_bw[slot] == m_live[PARAM_BW][slot],
          $sformatf("live set slot %0d", slot));
      check(
          host_link.pending_gain[slot] == m_pending[PARAM_GAIN][slot] &&
            host_link.pending_delay[slot] == m_pending[PARAM_DELAY][slot] &&
            host_link.pending_bw[slot] == m_pending[PARAM_BW][slot],
          $sformatf("pending set slot %0d", slot));
      check(
          host_link.previous_gain[slot] == m_previous[PARAM_GAIN][slot] &&
            host_link.previous_delay[slot] == m_previous[PARAM_DELAY][slot] &&
            host_link.previous_bw[slot] == m_previous[PARAM_BW][slot],
          $sformatf("previous set slot %0d", slot));
      check(
          commit_link.live_gain[slot] == m_live[PARAM_GAIN][slot] &&
            update_link.live_delay[slot] == m_live[PARAM_DELAY][slot],
          $sformatf("live set to the other units, slot %0d", slot));
    end
  endtask

  // One model step a cycle, at the falling edge: the outputs of this cycle are checked against
  // the model state, then the model takes this cycle's requests.
  always @(negedge clk) begin
    logic access;
    logic last;
    logic expected_select;
    logic timeout_due;
    logic [2:0] next_command;
    logic next_command_valid;
    logic next_restart;
    logic [7:0] clear;
    logic [7:0] events;
    logic host_arm;
    logic update_arm;
    logic cancel_done;
    logic command_refused;
    logic [1:0] command_code;
    logic pending_refused;
    logic allowed;
    logic irq_next;
    logic policy_now;
    logic [31:0] timeout_now;

    access = psel && penable;
    last   = rst_n && access && m_in_access;

    if (!rst_n) begin
      check(!pready && !pslverr && !irq, "APB or irq active in reset");
      model_reset();
      m_after_reset = 1'b1;
    end else begin
      // outputs of this cycle
      check(pready == last, "pready not exactly after one wait state");
      check(irq == m_irq, "irq");
      check(host_link.armed == m_armed && commit_link.armed == m_armed, "armed");
      check(host_link.generation == m_generation && commit_link.generation == m_generation,
            "generation");
      check(host_link.commit_index == m_commit_index, "commit index");
      check(ctrl_link.adapt == m_adapt && ctrl_link.bypass == m_bypass, "adapt or bypass setting");
      check(ctrl_link.restart == m_restart, "restart not in the command cycle");
      check(
          32'(ctrl_link.block_log2) == m_block_log2 && ctrl_link.mu_acq == m_loop_gain[7:0] &&
            ctrl_link.mu_track == m_loop_gain[15:8] && ctrl_link.mu_bw == m_loop_gain[23:16] &&
            ctrl_link.acq_blocks == m_acq_blocks[15:0] &&
            {ctrl_link.clip_hi, ctrl_link.clip_lo} == m_clip_levels &&
            ctrl_link.overrange_position == m_ovr_ctrl[7:0] &&
            ctrl_link.overrange_enable == m_ovr_ctrl[8] && ctrl_link.lim_clip == m_lim_clip[15:0] &&
            ctrl_link.lim_activity == m_lim_activity &&
            ctrl_link.lim_locked == m_lim_locked[15:0] &&
            ctrl_link.lim_narrow == m_lim_narrow[15:0] &&
            ctrl_link.lim_regular == m_lim_narrow[31:16] &&
            ctrl_link.lim_converged == m_lim_converged[15:0] &&
            ctrl_link.conv_blocks == m_lim_converged[23:16] &&
            ctrl_link.clamp_gain == m_clamp_gain[15:0] &&
            ctrl_link.clamp_delay == m_clamp_delay[15:0] &&
            ctrl_link.clamp_bw == m_clamp_bw[15:0],
          "settings to the units");
      check(host_link.policy_boundary == m_policy && host_link.boundary_timeout == m_timeout,
            "commit settings");
      check(
          host_link.cmd_commit == (m_command_valid && m_command == 3'b001) &&
            host_link.cmd_revert == (m_command_valid && m_command == 3'b010) &&
            host_link.cmd_cancel == (m_command_valid && m_command == 3'b100),
          "command not in its command cycle");
      check_sets();
      allowed = write_allowed();
      irq_next = |(m_irq_status & m_irq_enable);
      policy_now = m_policy;
      timeout_now = m_timeout;
      check(host_link.write_allowed == allowed, "write allowed");

      // selection, by the rule of the interface reference
      timeout_due = m_armed_policy && m_armed_timeout != 0 &&
          longint'(cycle) - 1 >= m_arm_cycle + longint'(m_armed_timeout);
      expected_select = m_armed && m_word_valid && !(longint'(cycle) - 1 - m_last_select >= 1 &&
          longint'(cycle) - 1 - m_last_select <= longint'(COMMIT_FENCE)) &&
          (!m_armed_policy || m_word_boundary || m_memory || timeout_due);
      check(select == expected_select, $sformatf("selection: expected %0d", expected_select));
      if (select && expected_select) begin
        check(select_by_timeout == (m_armed_policy && !m_word_boundary && !m_memory), $sformatf(
              "selection by timeout: policy %0d boundary %0d memory %0d/%0d T %0d a %0d",
              m_armed_policy,
              m_word_boundary,
              m_memory,
              memory_q,
              m_armed_timeout,
              m_arm_cycle
              ));
      end
      if (select && m_armed_policy && !m_word_boundary && !m_memory && m_armed_timeout == 1) begin
        hits[CASE_TIMEOUT_1]++;
      end
      if (select && m_armed_policy && !m_word_boundary && !m_memory && m_armed_timeout == 2) begin
        hits[CASE_TIMEOUT_2]++;
      end
      if (select && m_armed_policy && !m_word_boundary && !m_memory && m_armed_timeout > 20) begin
        hits[CASE_TIMEOUT_LARGE]++;
      end
      if (m_armed && m_armed_policy && m_armed_timeout != 0 && m_word_valid && !m_word_boundary &&
          !m_memory && longint'(cycle) - 1 == m_arm_cycle + longint'(m_armed_timeout) - 1) begin
        hits[CASE_TIMEOUT_EDGE_MISS]++;
      end
      if (select && m_memory) begin
        hits[CASE_PULSE_IN_GAP]++;
      end
      if (select && m_word_boundary && longint'(cycle) - 1 == m_arm_cycle && m_armed_policy) begin
        hits[CASE_PULSE_IN_ARMING_CYCLE]++;
      end
      if (m_armed && m_word_valid && longint'(cycle) - 1 - m_last_select >= 1 &&
          longint'(cycle) - 1 - m_last_select <= longint'(COMMIT_FENCE)) begin
        hits[CASE_FENCE]++;
      end

      // commands
      host_arm = 1'b0;
      cancel_done = 1'b0;
      command_refused = 1'b0;
      command_code = 2'd0;
      if (m_command_valid) begin
        if ($countones(m_command) > 1) begin
          command_refused = 1'b1;
          command_code = 2'd3;
          hits[CASE_MULTIPLE]++;
        end else if (m_command == 3'b001 || m_command == 3'b010) begin
          if (m_armed) begin
            command_refused = 1'b1;
            command_code = 2'd1;
          end else begin
            host_arm = 1'b1;
          end
        end else if (m_command == 3'b100) begin
          if (m_armed && !select) begin
            cancel_done = 1'b1;
            hits[CASE_CANCEL_DISARMS]++;
          end else begin
            command_refused = 1'b1;
            command_code = 2'd2;
            if (select) begin
              hits[CASE_CANCEL_IN_SELECTION]++;
            end
          end
        end
      end
      update_arm = update_link.load && !m_armed && !host_arm && !m_restart;
      check(update_link.refused == (update_link.load && !update_arm), "update refused");
      check(update_link.host_arm == host_arm, "host arming to the update");
      if (update_link.load && host_arm) begin
        hits[CASE_LOAD_AND_HOST_ARM]++;
      end
      if (update_link.load && m_restart) begin
        hits[CASE_RESTART_AND_LOAD]++;
      end
      if (select && m_restart) begin
        hits[CASE_RESTART_IN_SELECTION]++;
      end

      // APB: first access cycle decodes, the second completes
      next_command = '0;
      next_command_valid = 1'b0;
      next_restart = 1'b0;
      clear = '0;
      pending_refused = 1'b0;
      if (access && !m_in_access) begin
        decode(paddr, pwrite, pwdata, m_expected_read, m_expected_error);
        m_in_access = 1'b1;
        if (m_after_reset) begin
          hits[CASE_ACCESS_AFTER_RESET]++;
        end
      end else if (last) begin
        m_in_access = 1'b0;
        pending_refused = pwrite && !m_expected_error && paddr >= 12'h500 && paddr < 12'h600 &&
            !allowed;
        if (pwrite && paddr >= 12'h500 && paddr < 12'h600 && !m_expected_error) begin
          if (allowed) begin
            hits[CASE_WRITE_TAKEN]++;
          end else begin
            hits[CASE_WRITE_REFUSED]++;
          end
          if (update_link.load) begin
            hits[CASE_WRITE_AND_LOAD]++;
          end
        end
        check(pslverr == (m_expected_error || pending_refused), $sformatf(
              "pslverr at 0x%03h write %0d: expected %0d",
              paddr,
              pwrite,
              m_expected_error || pending_refused
              ));
        if (!pwrite) begin
          check(prdata == m_expected_read, $sformatf(
                "read 0x%03h: expected 0x%08h, got 0x%08h", paddr, m_expected_read, prdata));
        end else if (!m_expected_error && !pending_refused) begin
          case (int'(paddr) & ~3)
            'h004: begin
              m_adapt = pwdata[0];
              m_bypass = pwdata[1];
              m_policy = pwdata[8];
              next_restart = pwdata[2];
            end
            'h008: m_timeout = pwdata;
            'h00C: m_block_log2 = pwdata;
            'h010: m_loop_gain = {8'b0, pwdata[23:0]};
            'h014: m_acq_blocks = {16'b0, pwdata[15:0]};
            'h018: m_clip_levels = pwdata;
            'h01C: m_ovr_ctrl = {23'b0, pwdata[8:0]};
            'h020: m_lim_clip = {16'b0, pwdata[15:0]};
            'h024: m_lim_activity = pwdata;
            'h028: m_lim_locked = {16'b0, pwdata[15:0]};
            'h02C: m_lim_narrow = pwdata;
            'h030: m_lim_converged = {8'b0, pwdata[23:0]};
            'h034: m_clamp_gain = {16'b0, pwdata[15:0]};
            'h038: m_clamp_delay = {16'b0, pwdata[15:0]};
            'h03C: m_clamp_bw = {16'b0, pwdata[15:0]};
            'h040: begin
              next_command = pwdata[2:0];
              next_command_valid = pwdata[2:0] != '0;
            end
            'h070: clear = pwdata[7:0];
            'h074: m_irq_enable = pwdata[7:0];
            default: begin
              if (paddr >= 12'h500 && paddr < 12'h600 && int'(paddr[5:2]) < SLOTS) begin
                m_pending[paddr[7:6]][paddr[5:2]] = pwdata[15:0];
              end
            end
          endcase
        end
      end
      if (!access) begin
        m_after_reset = 1'b0;
      end

      // interrupts
      events = '0;
      events[0] = ctrl_link.result_valid;
      events[1] = ctrl_link.result_valid && (ctrl_link.result_code == CODE_UPDATED ||
                                             ctrl_link.result_code == CODE_NARROWBAND);
      events[2] = select;
      events[3] = select && select_by_timeout;
      events[4] = command_refused;
      events[5] = ctrl_link.result_valid && (ctrl_link.result_code == CODE_CLIPPING ||
          ctrl_link.result_code == CODE_LOW_ACTIVITY || ctrl_link.result_code == CODE_LOCKED);
      events[6] = ctrl_link.converged_event;
      events[7] = ctrl_link.clamp_event;
      if ((clear & events) != '0) begin
        hits[CASE_CLEAR_AND_EVENT]++;
      end
      m_irq = irq_next;
      m_irq_status = (m_irq_status & ~clear) | events;
      m_irq_raw = events;
      if (m_command_valid) begin
        m_cmd_code = command_code;
      end
      if (ctrl_link.result_valid) begin
        m_last_code = ctrl_link.result_code;
        m_block_count++;
        m_update_count += 32'(events[1]);
        m_discard_count += 32'(ctrl_link.result_code == CODE_DISCARDED);
        m_hold_count += 32'(events[5]);
      end

      // sets and commits
      if (select) begin
        if (m_revert) begin
          m_reverts_in_row++;
          if (m_reverts_in_row == 2) begin
            hits[CASE_REVERT_TWICE]++;
          end
        end else begin
          m_reverts_in_row = 0;
        end
        for (int kind = 0; kind < KINDS; kind++) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            logic [PARAM_W-1:0] committed;
            committed = m_revert ? m_previous[kind][slot] : m_pending[kind][slot];
            m_previous[kind][slot] = m_live[kind][slot];
            m_live[kind][slot] = committed;
          end
        end
        m_generation++;
        m_commit_index = candidate_index_q;
        m_armed = 1'b0;
        m_memory = 1'b0;
        m_last_select = longint'(cycle);
      end else if (cancel_done || (m_restart && m_armed)) begin
        if (m_restart) begin
          hits[CASE_RESTART_DISARMS]++;
        end
        m_armed  = 1'b0;
        m_memory = 1'b0;
      end else if (host_arm || update_arm) begin
        m_armed = 1'b1;
        m_revert = host_arm && m_command == 3'b010;
        m_armed_policy = policy_now;
        m_armed_timeout = timeout_now;
        m_arm_cycle = longint'(cycle);
        m_memory = 1'b0;
      end
      if (m_armed && !select && word_boundary && (!word_valid || (longint'(cycle) - m_last_select >= 1 &&
          longint'(cycle) - m_last_select <= longint'(COMMIT_FENCE)))) begin
        m_memory = 1'b1;
        if (word_valid) begin
          hits[CASE_PULSE_ON_FENCED]++;
        end
      end
      if (update_arm) begin
        for (int kind = 0; kind < KINDS; kind++) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            m_pending[kind][slot] = load_set[kind][slot];
          end
        end
      end
      if (!m_armed) begin
        m_memory = 1'b0;
      end

      m_word_valid = word_valid;
      m_word_boundary = word_boundary;
      m_command = next_command;
      m_command_valid = next_command_valid;
      m_restart = next_restart;
    end
  end

  // APB master

  task automatic apb_access(input logic [11:0] address, input logic write, input logic [31:0] data,
                            input int meet = MEET_NONE);
    @(posedge clk);
    #1;
    paddr = address;
    pwrite = write;
    pwdata = data;
    pstrb = 4'($urandom);
    pprot = 3'($urandom);
    psel = 1'b1;
    penable = 1'b0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    boundary_force = meet == MEET_PULSE_LAST;
    load_force = meet == MEET_LOAD_LAST;
    do begin
      @(posedge clk);
      #1;
      boundary_force = 1'b0;
      load_force = 1'b0;
    end while (!(pready && rst_n));
    load_force = meet == MEET_LOAD_COMMAND;
    gap_force = meet == MEET_GAP_PULSE_COMMAND;
    boundary_force = meet == MEET_PULSE_COMMAND;
    @(posedge clk);
    #1;
    load_force = 1'b0;
    gap_force = 1'b0;
    boundary_force = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    apb_access(address, 1'b1, data);
  endtask

  task automatic apb_read(input logic [11:0] address);
    apb_access(address, 1'b0, $urandom);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic command(input logic [2:0] bits);
    apb_write(ADDR_CMD, 32'(bits));
  endtask

  function automatic logic [31:0] timeout_value();
    case ($urandom_range(
        7
    ))
      0, 1: return 0;
      2: return 1;
      3: return 2;
      4: return $urandom_range(40, 3);
      5: return 32'hFFFF_FFFF;
      default: return $urandom_range(12, 1);
    endcase
  endfunction

  function automatic logic [11:0] random_address();
    case ($urandom_range(
        9
    ))
      0, 1: return 12'($urandom_range(31) * 4);
      2: return 12'($urandom_range(32'h7F) & ~3);
      3: return 12'h400 + 12'($urandom_range(63) * 4);
      4, 5: return 12'h500 + 12'($urandom_range(63) * 4);
      6: return 12'h600 + 12'($urandom_range(63) * 4);
      7: return 12'h800 + 12'($urandom_range(32'h2FF) & ~3);
      8: return 12'($urandom) & ~12'h3;
      default: return 12'($urandom) | 12'h1;
    endcase
  endfunction

  function automatic logic [31:0] random_data(input logic [11:0] address);
    case (int'(address) & ~3)
      'h004:
      return {$urandom} & 32'h0000_0107 & ($urandom_range(3) == 0 ? 32'hFFFF_FFFF : 32'hFFFF_FFFB);
      'h008: return timeout_value();
      'h00C: return $urandom_range(3) == 0 ? $urandom_range(40) : $urandom_range(24, 12);
      'h040: return $urandom_range(3) == 0 ? $urandom : 32'(1 << $urandom_range(2));
      default: return $urandom;
    endcase
  endfunction

  // one random host operation, weighted towards commits
  task automatic random_operation();
    logic [11:0] address;
    case ($urandom_range(
        15
    ))
      0, 1, 2: command(3'(1 << $urandom_range(2)));
      3: command(3'($urandom));
      4:
      apb_write(ADDR_CTRL, 32'($urandom_range(1)) << 8 | 32'($urandom_range(3
                ) == 0) | (($urandom_range(7) == 0) ? 32'h4 : 32'h0));
      5: apb_write(ADDR_BOUNDARY_TIMEOUT, timeout_value());
      6, 7: begin
        address = 12'h500 + 12'($urandom_range(47) * 4);
        apb_write(address, $urandom);
      end
      8: apb_write(ADDR_IRQ_STATUS, $urandom);
      9: apb_write(ADDR_IRQ_ENABLE, $urandom);
      10: idle($urandom_range(20));
      default: begin
        address = random_address();
        if ($urandom_range(1) == 0) begin
          apb_read(address);
        end else if ((int'(address) & ~3) != 'h004 || $urandom_range(3) == 0) begin
          apb_write(address, random_data(address));
        end else begin
          apb_read(address);
        end
      end
    endcase
  endtask

  // a read whose setup phase is held through the end of reset or starts just after it
  task automatic read_across_reset(input logic [11:0] address, input logic held);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    if (held) begin
      paddr = address;
      pwrite = 1'b0;
      psel = 1'b1;
      penable = 1'b0;
    end
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    paddr = address;
    pwrite = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    do begin
      @(posedge clk);
      #1;
    end while (!pready);
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // reset at a random point of the traffic
  task automatic reset_pulse(input int cycles);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  // tests

  localparam logic [31:0] block_log2_edges[8] = '{11, 12, 13, 23, 24, 25, 32'h2C, 32'h8000_0010};

  initial begin
    int seed;
    // the simulator's own seed stands unless the run names one
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    new_snapshot();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    load_set = '0;
    ctrl_link.converged = 1'b0;
    ctrl_link.clamped = 1'b0;
    ctrl_link.acquisition = 1'b0;
    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;

    // reset values and the whole map
    for (int address = 0; address < 'h1000; address += 4) begin
      apb_read(12'(address));
    end

    // a high word read after its value changed returns what the low word read latched
    apb_read(12'h808);
    new_snapshot();
    apb_read(12'h80C);
    apb_read(12'hAC0);
    apb_read(12'hAC4);

    // BLOCK_LOG2 at the edges of its range
    foreach (block_log2_edges[index]) begin
      apb_write(ADDR_BLOCK_LOG2, block_log2_edges[index]);
      apb_read(ADDR_BLOCK_LOG2);
    end

    // accesses at the end of reset
    read_across_reset(ADDR_ID, 1'b1);
    read_across_reset(ADDR_CLIP_LEVELS, 1'b0);
    apb_write(ADDR_LOOP_GAIN, 32'h1234);
    read_across_reset(ADDR_LOOP_GAIN, 1'b1);

    // host load, commit, revert twice, with the immediate policy
    for (int entry = 0; entry < 3 * 16; entry++) begin
      apb_write(12'h500 + 12'(entry * 4), $urandom);
    end
    update_percent = 0;
    command(3'b001);
    idle(12);
    command(3'b010);
    idle(12);
    command(3'b010);
    idle(12);
    apb_read(ADDR_GENERATION);

    // requests that meet in one cycle
    valid_percent = 100;
    boundary_percent = 0;
    apb_write(ADDR_CTRL, 32'h100);
    apb_write(ADDR_BOUNDARY_TIMEOUT, 0);
    command(3'b001);
    idle(3);
    apb_access(ADDR_CTRL, 1'b1, 32'h104, MEET_PULSE_LAST);
    command(3'b001);
    idle(3);
    apb_access(ADDR_CMD, 1'b1, 32'h4, MEET_PULSE_LAST);
    idle(10);
    apb_access(ADDR_CMD, 1'b1, 32'h1, MEET_LOAD_COMMAND);
    command(3'b100);
    apb_access(ADDR_CTRL, 1'b1, 32'h104, MEET_LOAD_COMMAND);
    apb_access(12'h504, 1'b1, 32'h5555, MEET_LOAD_LAST);
    apb_read(12'h504);
    apb_access(ADDR_CMD, 1'b1, 32'h1, MEET_GAP_PULSE_COMMAND);
    idle(12);
    apb_access(ADDR_CMD, 1'b1, 32'h2, MEET_PULSE_COMMAND);
    idle(12);
    apb_access(ADDR_IRQ_STATUS, 1'b1, 32'hFF, MEET_LOAD_LAST);

    // boundary timeouts of 1, 2 and more cycles, with candidates around the edge
    apb_write(ADDR_CTRL, 32'h100);
    for (int round = 0; round < 120; round++) begin
      boundary_percent = round % 3 == 0 ? 0 : 3;
      valid_percent = 30 + 10 * (round % 7);
      apb_write(ADDR_BOUNDARY_TIMEOUT, 32'(round % 4));
      command(3'b001);
      idle($urandom_range(16, 2));
      command(3'b100);
    end

    boundary_percent = 0;
    valid_percent = 60;
    apb_write(ADDR_BOUNDARY_TIMEOUT, 50);
    command(3'b001);
    idle(70);
    apb_write(ADDR_BOUNDARY_TIMEOUT, 32'hFFFF_FFFF);
    command(3'b001);
    idle(100);
    command(3'b100);

    // random traffic with resets
    valid_percent = 80;
    boundary_percent = 5;
    update_percent = 10;
    fork
      begin
        for (int access = 0; access < RANDOM_ACCESSES; access ++) begin
          random_operation();
          if (access % 500 == 250) begin
            new_snapshot();
          end
        end
      end
      begin
        repeat (12) begin
          idle($urandom_range(4000, 500));
          reset_pulse($urandom_range(4, 1));
        end
      end
    join

    // adaptation running refuses host loads
    apb_write(ADDR_CTRL, 32'h1);
    apb_write(12'h500, 32'h1234);
    apb_write(ADDR_CTRL, 32'h0);
    idle(20);

    for (int index = 0; index < CASE_COUNT; index++) begin
      case_e kind;
      kind = case_e'(index);
      $display("case %s: %0d", kind.name(), hits[index]);
      if (hits[index] == 0) begin
        errors++;
        $error("case %s never occurred", kind.name());
      end
    end
    if (errors == 0) begin
      $display("PASS test=params cycles=%0d", cycle);
    end else begin
      $error("FAIL test=params errors=%0d", errors);
    end
    $finish;
  end

  initial begin
    #(10ns * WATCHDOG_CYCLES);
    $error("FAIL: watchdog");
    $finish;
  end

endmodule
