module ost_skew_regs #(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // accesses are to whole words, so the byte offset and strobes are not used, nor is protection
    input logic [ost_skew_pkg::APB_ADDR_W-1:0] paddr,
    input logic [ost_skew_pkg::APB_DATA_W/8-1:0] pstrb,
    input logic [2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ost_skew_pkg::APB_DATA_W-1:0] pwdata,
    output logic [ost_skew_pkg::APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,
    ost_skew_host_if.regs host,
    ost_skew_ctrl_if.regs ctrl,
    ost_skew_block_if.monitor block
);

  import ost_skew_pkg::*;

  typedef logic [PARAM_KINDS-1:0][SLOTS-1:0][PARAM_W-1:0] param_set_t;

  localparam int unsigned BLOCK_LOG2_W = $clog2(BLOCK_LOG2_MAX + 1);
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned COUNTER_W = 32;

  // CTRL and CMD bits
  localparam int unsigned CTRL_ADAPT = 0;
  localparam int unsigned CTRL_BYPASS = 1;
  localparam int unsigned CTRL_RESTART = 2;
  localparam int unsigned CTRL_POLICY = 8;
  localparam int unsigned CMD_COMMIT = 0;
  localparam int unsigned CMD_REVERT = 1;
  localparam int unsigned CMD_CANCEL = 2;
  localparam int unsigned CMD_BITS = 3;

  // statistics window groups, 0x80 bytes each
  localparam logic [3:0] STATS_LAG0 = 4'd0;
  localparam logic [3:0] STATS_SUM = 4'd3;
  localparam logic [3:0] STATS_PARITY = 4'd4;
  localparam logic [3:0] STATS_TAIL = 4'd5;

  typedef enum logic [4:0] {
    TARGET_NONE,
    TARGET_CTRL,
    TARGET_BOUNDARY_TIMEOUT,
    TARGET_BLOCK_LOG2,
    TARGET_LOOP_GAIN,
    TARGET_ACQ_BLOCKS,
    TARGET_CLIP_LEVELS,
    TARGET_OVR_CTRL,
    TARGET_LIM_CLIP,
    TARGET_LIM_ACTIVITY,
    TARGET_LIM_LOCKED,
    TARGET_LIM_NARROW,
    TARGET_LIM_CONVERGED,
    TARGET_CLAMP_GAIN,
    TARGET_CLAMP_DELAY,
    TARGET_CLAMP_BW,
    TARGET_CMD,
    TARGET_IRQ_STATUS,
    TARGET_IRQ_ENABLE,
    TARGET_PENDING
  } target_e;

  // settings
  logic adapt_q;
  logic bypass_q;
  logic policy_q;
  logic [31:0] boundary_timeout_q;
  logic [BLOCK_LOG2_W-1:0] block_log2_q;
  logic [7:0] mu_acq_q;
  logic [7:0] mu_track_q;
  logic [7:0] mu_bw_q;
  logic [15:0] acq_blocks_q;
  logic [SAMPLE_W-1:0] clip_lo_q;
  logic [SAMPLE_W-1:0] clip_hi_q;
  logic [7:0] overrange_position_q;
  logic overrange_enable_q;
  logic [15:0] lim_clip_q;
  logic [31:0] lim_activity_q;
  logic [15:0] lim_locked_q;
  logic [15:0] lim_narrow_q;
  logic [15:0] lim_regular_q;
  logic [15:0] lim_converged_q;
  logic [7:0] conv_blocks_q;
  logic [PARAM_W-1:0] clamp_gain_q;
  logic [PARAM_W-1:0] clamp_delay_q;
  logic [PARAM_W-1:0] clamp_bw_q;
  logic [IRQ_W-1:0] irq_enable_q;

  // status
  block_code_e last_code_q;
  cmd_code_e cmd_code_q;
  logic [COUNTER_W-1:0] block_count_q;
  logic [COUNTER_W-1:0] update_count_q;
  logic [COUNTER_W-1:0] discard_count_q;
  logic [COUNTER_W-1:0] hold_count_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_raw_q;
  logic irq_q;

  // command cycle
  logic [CMD_BITS-1:0] command_q;
  logic multiple_q;
  logic restart_q;
  logic command_done;
  logic command_refused;
  cmd_code_e command_code;

  // transfer
  logic access;
  logic first;
  logic last;
  logic ready_q;
  target_e target_d;
  target_e target_q;
  logic error_d;
  logic error_q;
  logic pending_refused;
  logic write_go;
  logic [APB_DATA_W-1:0] read_value;
  logic [APB_DATA_W-1:0] prdata_q;
  logic mapped;
  logic read_only;
  logic register_space;
  logic set_space;
  logic stats_space;
  logic [31:0] status_word;
  param_set_t window_set;
  logic [PARAM_W-1:0] window_entry;
  logic [63:0] stats_value;
  logic [SLOTS-1:0][SUM_ACC_W-1:0] slot_sum;
  logic stats_mapped;
  logic [31:0] stats_high_q;
  logic [INDEX_W-33:0] index_high_q;

  // events
  logic used_block;
  logic held_block;
  logic [IRQ_W-1:0] events;

  // access phases: the first cycle decodes, the second completes with pready
  assign access = psel && penable;
  assign first  = access && !ready_q;
  assign last   = rst_n && access && ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= first;
    end
  end

  // address spaces
  assign register_space = paddr[11:7] == '0;
  assign set_space = paddr[11:8] >= ADDR_LIVE[11:8] && paddr[11:8] <= ADDR_PREVIOUS[11:8] &&
      paddr[7:6] != 2'd3;
  assign stats_space = paddr[11] == ADDR_STATS[11];

  // write targets and read-only registers
  always_comb begin
    target_d  = TARGET_NONE;
    read_only = 1'b0;
    if (register_space) begin
      case ({
        paddr[APB_ADDR_W-1:2], 2'b00
      })
        ADDR_CTRL: target_d = TARGET_CTRL;
        ADDR_BOUNDARY_TIMEOUT: target_d = TARGET_BOUNDARY_TIMEOUT;
        ADDR_BLOCK_LOG2: target_d = TARGET_BLOCK_LOG2;
        ADDR_LOOP_GAIN: target_d = TARGET_LOOP_GAIN;
        ADDR_ACQ_BLOCKS: target_d = TARGET_ACQ_BLOCKS;
        ADDR_CLIP_LEVELS: target_d = TARGET_CLIP_LEVELS;
        ADDR_OVR_CTRL: target_d = TARGET_OVR_CTRL;
        ADDR_LIM_CLIP: target_d = TARGET_LIM_CLIP;
        ADDR_LIM_ACTIVITY: target_d = TARGET_LIM_ACTIVITY;
        ADDR_LIM_LOCKED: target_d = TARGET_LIM_LOCKED;
        ADDR_LIM_NARROW: target_d = TARGET_LIM_NARROW;
        ADDR_LIM_CONVERGED: target_d = TARGET_LIM_CONVERGED;
        ADDR_CLAMP_GAIN: target_d = TARGET_CLAMP_GAIN;
        ADDR_CLAMP_DELAY: target_d = TARGET_CLAMP_DELAY;
        ADDR_CLAMP_BW: target_d = TARGET_CLAMP_BW;
        ADDR_CMD: target_d = TARGET_CMD;
        ADDR_IRQ_STATUS: target_d = TARGET_IRQ_STATUS;
        ADDR_IRQ_ENABLE: target_d = TARGET_IRQ_ENABLE;
        default: read_only = 1'b1;
      endcase
    end else if (set_space && paddr[11:8] == ADDR_PENDING[11:8]) begin
      target_d = TARGET_PENDING;
    end else begin
      read_only = 1'b1;
    end
  end

  // refusals known from the address and data, taken in the first access cycle
  always_comb begin
    error_d = !mapped;
    if (pwrite && (read_only || (target_d == TARGET_BLOCK_LOG2 &&
        (pwdata < BLOCK_LOG2_MIN || pwdata > BLOCK_LOG2_MAX)))) begin
      error_d = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_q <= TARGET_NONE;
      error_q  <= 1'b0;
    end else if (first) begin
      target_q <= pwrite ? target_d : TARGET_NONE;
      error_q  <= error_d;
    end
  end

  // A pending write is checked in the cycle it completes, because an update can end or a commit
  // can arm between the two access cycles.
  assign pending_refused = target_q == TARGET_PENDING && !host.write_allowed;
  assign write_go = last && pwrite && !error_q && !pending_refused;

  assign pready = last;
  assign pslverr = last && (error_q || pending_refused);
  assign prdata = prdata_q;

  // pending window
  always_comb begin
    host.write = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (32'(paddr[5:2]) == slot) begin
        host.write = write_go && target_q == TARGET_PENDING;
      end
    end
  end

  assign host.write_slot = paddr[2+:SLOT_W];
  assign host.write_kind = param_kind_e'(paddr[7:6]);
  assign host.write_data = pwdata[PARAM_W-1:0];

  // settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adapt_q <= 1'b0;
      bypass_q <= 1'b0;
      policy_q <= 1'b0;
      boundary_timeout_q <= '0;
      block_log2_q <= BLOCK_LOG2_W'(BLOCK_LOG2_RESET);
      mu_acq_q <= MU_ACQ_RESET;
      mu_track_q <= MU_TRACK_RESET;
      mu_bw_q <= MU_BW_RESET;
      acq_blocks_q <= ACQ_BLOCKS_RESET;
      clip_lo_q <= CLIP_LO_RESET;
      clip_hi_q <= CLIP_HI_RESET;
      overrange_position_q <= '0;
      overrange_enable_q <= 1'b0;
      lim_clip_q <= LIM_CLIP_RESET;
      lim_activity_q <= LIM_ACTIVITY_RESET;
      lim_locked_q <= LIM_LOCKED_RESET;
      lim_narrow_q <= LIM_NARROW_RESET;
      lim_regular_q <= LIM_REGULAR_RESET;
      lim_converged_q <= LIM_CONVERGED_RESET;
      conv_blocks_q <= CONV_BLOCKS_RESET;
      clamp_gain_q <= CLAMP_GAIN_RESET;
      clamp_delay_q <= CLAMP_DELAY_RESET;
      clamp_bw_q <= CLAMP_BW_RESET;
      irq_enable_q <= '0;
    end else if (write_go) begin
      case (target_q)
        TARGET_CTRL: begin
          adapt_q  <= pwdata[CTRL_ADAPT];
          bypass_q <= pwdata[CTRL_BYPASS];
          policy_q <= pwdata[CTRL_POLICY];
        end
        TARGET_BOUNDARY_TIMEOUT: boundary_timeout_q <= pwdata;
        TARGET_BLOCK_LOG2: block_log2_q <= pwdata[BLOCK_LOG2_W-1:0];
        TARGET_LOOP_GAIN: begin
          mu_acq_q   <= pwdata[7:0];
          mu_track_q <= pwdata[15:8];
          mu_bw_q    <= pwdata[23:16];
        end
        TARGET_ACQ_BLOCKS: acq_blocks_q <= pwdata[15:0];
        TARGET_CLIP_LEVELS: begin
          clip_lo_q <= pwdata[15:0];
          clip_hi_q <= pwdata[31:16];
        end
        TARGET_OVR_CTRL: begin
          overrange_position_q <= pwdata[7:0];
          overrange_enable_q   <= pwdata[8];
        end
        TARGET_LIM_CLIP: lim_clip_q <= pwdata[15:0];
        TARGET_LIM_ACTIVITY: lim_activity_q <= pwdata;
        TARGET_LIM_LOCKED: lim_locked_q <= pwdata[15:0];
        TARGET_LIM_NARROW: begin
          lim_narrow_q  <= pwdata[15:0];
          lim_regular_q <= pwdata[31:16];
        end
        TARGET_LIM_CONVERGED: begin
          lim_converged_q <= pwdata[15:0];
          conv_blocks_q   <= pwdata[23:16];
        end
        TARGET_CLAMP_GAIN: clamp_gain_q <= pwdata[PARAM_W-1:0];
        TARGET_CLAMP_DELAY: clamp_delay_q <= pwdata[PARAM_W-1:0];
        TARGET_CLAMP_BW: clamp_bw_q <= pwdata[PARAM_W-1:0];
        TARGET_IRQ_ENABLE: irq_enable_q <= pwdata[IRQ_W-1:0];
        default: ;
      endcase
    end
  end

  // commands and restart, carried out in the cycle after the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_q  <= '0;
      multiple_q <= 1'b0;
      restart_q  <= 1'b0;
    end else begin
      command_q  <= '0;
      multiple_q <= 1'b0;
      restart_q  <= write_go && target_q == TARGET_CTRL && pwdata[CTRL_RESTART];
      if (write_go && target_q == TARGET_CMD) begin
        if ($countones(pwdata[CMD_BITS-1:0]) > 1) begin
          multiple_q <= 1'b1;
        end else begin
          command_q <= pwdata[CMD_BITS-1:0];
        end
      end
    end
  end

  assign host.cmd_commit = command_q[CMD_COMMIT];
  assign host.cmd_revert = command_q[CMD_REVERT];
  assign host.cmd_cancel = command_q[CMD_CANCEL];
  assign host.policy_boundary = policy_q;
  assign host.boundary_timeout = boundary_timeout_q;

  assign command_done = multiple_q || command_q != '0;
  assign command_refused = multiple_q || host.cmd_refused;
  assign command_code = multiple_q ? CMD_MULTIPLE : host.cmd_code;

  // block results
  assign used_block = ctrl.result_valid &&
      (ctrl.result_code == CODE_UPDATED || ctrl.result_code == CODE_NARROWBAND);
  assign held_block = ctrl.result_valid && (ctrl.result_code == CODE_CLIPPING ||
      ctrl.result_code == CODE_LOW_ACTIVITY || ctrl.result_code == CODE_LOCKED);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_code_q <= CODE_NONE;
      cmd_code_q <= CMD_OK;
      block_count_q <= '0;
      update_count_q <= '0;
      discard_count_q <= '0;
      hold_count_q <= '0;
    end else begin
      if (command_done) begin
        cmd_code_q <= command_code;
      end
      if (ctrl.result_valid) begin
        last_code_q   <= ctrl.result_code;
        block_count_q <= block_count_q + 1'b1;
      end
      if (used_block) begin
        update_count_q <= update_count_q + 1'b1;
      end
      if (ctrl.result_valid && ctrl.result_code == CODE_DISCARDED) begin
        discard_count_q <= discard_count_q + 1'b1;
      end
      if (held_block) begin
        hold_count_q <= hold_count_q + 1'b1;
      end
    end
  end

  // interrupts
  always_comb begin
    events = '0;
    events[IRQ_BLOCK_DONE] = ctrl.result_valid;
    events[IRQ_UPDATE] = used_block;
    events[IRQ_COMMIT] = host.commit_event;
    events[IRQ_BOUNDARY_TIMEOUT] = host.timeout_event;
    events[IRQ_CMD_REFUSED] = command_done && command_refused;
    events[IRQ_HOLD] = held_block;
    events[IRQ_CONVERGED] = ctrl.converged_event;
    events[IRQ_CLAMP] = ctrl.clamp_event;
  end

  // an event in the cycle of its clear wins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_raw_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~((write_go && target_q == TARGET_IRQ_STATUS) ?
          pwdata[IRQ_W-1:0] : '0)) | events;
      irq_raw_q <= events;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // low from the first cycle of rst_n, before the synchronous reset acts
  assign irq = irq_q && rst_n;

  // settings out
  assign ctrl.adapt = adapt_q;
  assign ctrl.bypass = bypass_q;
  assign ctrl.restart = restart_q;
  assign ctrl.block_log2 = block_log2_q;
  assign ctrl.clip_lo = clip_lo_q;
  assign ctrl.clip_hi = clip_hi_q;
  assign ctrl.overrange_enable = overrange_enable_q;
  assign ctrl.overrange_position = overrange_position_q;
  assign ctrl.lim_clip = lim_clip_q;
  assign ctrl.lim_activity = lim_activity_q;
  assign ctrl.lim_locked = lim_locked_q;
  assign ctrl.lim_narrow = lim_narrow_q;
  assign ctrl.lim_regular = lim_regular_q;
  assign ctrl.lim_converged = lim_converged_q;
  assign ctrl.conv_blocks = conv_blocks_q;
  assign ctrl.mu_acq = mu_acq_q;
  assign ctrl.mu_track = mu_track_q;
  assign ctrl.mu_bw = mu_bw_q;
  assign ctrl.acq_blocks = acq_blocks_q;
  assign ctrl.clamp_gain = clamp_gain_q;
  assign ctrl.clamp_delay = clamp_delay_q;
  assign ctrl.clamp_bw = clamp_bw_q;

  // status word
  always_comb begin
    status_word = '0;
    status_word[0] = adapt_q && !bypass_q;
    status_word[1] = host.armed;
    status_word[2] = ctrl.update_busy;
    status_word[3] = ctrl.converged;
    status_word[4] = ctrl.clamped;
    status_word[5] = ctrl.acquisition;
    status_word[10:8] = last_code_q;
    status_word[13:12] = cmd_code_q;
  end

  // set windows
  always_comb begin
    case (paddr[9:8])
      ADDR_LIVE[9:8]: window_set = {host.live_bw, host.live_delay, host.live_gain};
      ADDR_PENDING[9:8]: window_set = {host.pending_bw, host.pending_delay, host.pending_gain};
      default: window_set = {host.previous_bw, host.previous_delay, host.previous_gain};
    endcase
    window_entry = '0;
    for (int kind = 0; kind < PARAM_KINDS; kind++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (32'(paddr[7:6]) == kind && 32'(paddr[5:2]) == slot) begin
          window_entry = window_set[kind][slot];
        end
      end
    end
  end

  // statistics window, each value sign-extended to 64 bits
  assign slot_sum = block.sum;

  always_comb begin
    stats_value  = '0;
    stats_mapped = 1'b1;
    if (paddr[10:7] < STATS_SUM) begin
      for (int lag = 0; lag < LAGS; lag++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (32'(paddr[10:7] - STATS_LAG0) == lag && 32'(paddr[6:3]) == slot) begin
            stats_value = 64'(signed'(block.lag[lag][slot]));
          end
        end
      end
    end else if (paddr[10:7] == STATS_SUM || paddr[10:7] == STATS_PARITY) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (32'(paddr[6:3]) == slot && paddr[10:7] == STATS_SUM) begin
          stats_value = 64'(signed'(slot_sum[slot]));
        end else if (32'(paddr[6:3]) == slot) begin
          stats_value = 64'(signed'(block.parity_sum[slot]));
        end
      end
    end else if (paddr[10:7] == STATS_TAIL && !paddr[6]) begin
      for (int kind = 0; kind < SENS_KINDS; kind++) begin
        if (32'(paddr[5:3]) == kind) begin
          stats_value = 64'(signed'(block.sens[kind]));
        end
      end
    end else if (paddr[10:7] == STATS_TAIL && paddr[5:3] == 3'd0) begin
      stats_value = 64'(block.clip_count);
    end else if (paddr[10:7] == STATS_TAIL && paddr[5:3] == 3'd1) begin
      stats_value = 64'(block.words);
    end else begin
      stats_mapped = 1'b0;
    end
  end

  // read mux
  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    if (register_space) begin
      case ({
        paddr[APB_ADDR_W-1:2], 2'b00
      })
        ADDR_ID: read_value = BLOCK_ID;
        ADDR_CTRL: begin
          read_value[CTRL_ADAPT]  = adapt_q;
          read_value[CTRL_BYPASS] = bypass_q;
          read_value[CTRL_POLICY] = policy_q;
        end
        ADDR_BOUNDARY_TIMEOUT: read_value = boundary_timeout_q;
        ADDR_BLOCK_LOG2: read_value = 32'(block_log2_q);
        ADDR_LOOP_GAIN: read_value = {8'b0, mu_bw_q, mu_track_q, mu_acq_q};
        ADDR_ACQ_BLOCKS: read_value = 32'(acq_blocks_q);
        ADDR_CLIP_LEVELS: read_value = {clip_hi_q, clip_lo_q};
        ADDR_OVR_CTRL: read_value = {23'b0, overrange_enable_q, overrange_position_q};
        ADDR_LIM_CLIP: read_value = 32'(lim_clip_q);
        ADDR_LIM_ACTIVITY: read_value = lim_activity_q;
        ADDR_LIM_LOCKED: read_value = 32'(lim_locked_q);
        ADDR_LIM_NARROW: read_value = {lim_regular_q, lim_narrow_q};
        ADDR_LIM_CONVERGED: read_value = {8'b0, conv_blocks_q, lim_converged_q};
        ADDR_CLAMP_GAIN: read_value = 32'(clamp_gain_q);
        ADDR_CLAMP_DELAY: read_value = 32'(clamp_delay_q);
        ADDR_CLAMP_BW: read_value = 32'(clamp_bw_q);
        ADDR_CMD: read_value = '0;
        ADDR_STATUS: read_value = status_word;
        ADDR_GENERATION: read_value = 32'(host.generation);
        ADDR_COMMIT_INDEX_LO: read_value = host.commit_index[31:0];
        ADDR_COMMIT_INDEX_HI: read_value = 32'(index_high_q);
        ADDR_BLOCK_COUNT: read_value = block_count_q;
        ADDR_UPDATE_COUNT: read_value = update_count_q;
        ADDR_DISCARD_COUNT: read_value = discard_count_q;
        ADDR_HOLD_COUNT: read_value = hold_count_q;
        ADDR_IRQ_STATUS: read_value = 32'(irq_status_q);
        ADDR_IRQ_ENABLE: read_value = 32'(irq_enable_q);
        ADDR_IRQ_RAW: read_value = 32'(irq_raw_q);
        default: mapped = 1'b0;
      endcase
    end else if (set_space) begin
      read_value = 32'(signed'(window_entry));
    end else if (stats_space) begin
      read_value = paddr[2] ? stats_high_q : stats_value[31:0];
      mapped = stats_mapped;
    end else begin
      mapped = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata_q <= '0;
    end else if (first) begin
      prdata_q <= pwrite ? '0 : read_value;
    end
  end

  // A read of a low word latches the high word, which the read of the high word returns, so a
  // 64-bit value read low word first is never torn by a commit or a block end in between.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stats_high_q <= '0;
      index_high_q <= '0;
    end else if (first && !pwrite) begin
      if (stats_space && stats_mapped && !paddr[2]) begin
        stats_high_q <= stats_value[63:32];
      end
      if (register_space && {paddr[APB_ADDR_W-1:2], 2'b00} == ADDR_COMMIT_INDEX_LO) begin
        index_high_q <= host.commit_index[INDEX_W-1:32];
      end
    end
  end

endmodule
