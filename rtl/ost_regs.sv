module ost_regs #(
    parameter int unsigned LANES  = ost_pkg::LANES,
    parameter int unsigned CODE_W = ost_pkg::CODE_W
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // byte lanes within a word are chosen by pstrb, and protection is not checked
    input logic [15:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,
    output ost_pkg::cfg_t cfg,
    output ost_pkg::command_t command,
    output logic [LANES-1:0] lane_mask,
    output logic [CODE_W:0] limit_min_span,
    output logic [$clog2(LANES)-1:0] command_lane,
    output logic command_lane_valid,
    ost_ingress_ctrl_if.regs ingress_ctrl,
    ost_table_host_if.regs table_host,
    ost_hist_host_if.regs hist_host,
    ost_table_ctrl_if.monitor table_status,
    ost_hist_ctrl_if.monitor hist_status,
    ost_map_if.sink map,
    input ost_pkg::seq_state_e seq_state,
    input logic [$clog2(LANES)-1:0] seq_lane,
    input ost_pkg::result_e seq_result,
    input logic seq_busy,
    input logic curve_valid,
    input logic cal_req,
    input logic cal_ack_sync,
    input ost_pkg::events_t seq_events,
    input logic command_done,
    input ost_pkg::command_status_e command_code
);

  import ost_pkg::*;

  localparam int unsigned TABLES = LANES + 1;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned TABLE_W = $clog2(TABLES);
  localparam int unsigned HIST_BIN_W = hist_host.BIN_W;
  localparam int unsigned TABLE_ADDR_W = table_host.ADDR_W;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned EVENT_W = $bits(events_t);

  // register offsets
  localparam logic [15:0] ADDR_ID = 16'h000;
  localparam logic [15:0] ADDR_PARAMS = 16'h004;
  localparam logic [15:0] ADDR_CTRL = 16'h008;
  localparam logic [15:0] ADDR_LANE_MASK = 16'h00C;
  localparam logic [15:0] ADDR_RECORD_LOG2 = 16'h010;
  localparam logic [15:0] ADDR_LFSR_SEED = 16'h014;
  localparam logic [15:0] ADDR_ORDER_PENDING0 = 16'h018;
  localparam logic [15:0] ADDR_ORDER_PENDING1 = 16'h01C;
  localparam logic [15:0] ADDR_ORDER_ACTIVE0 = 16'h020;
  localparam logic [15:0] ADDR_ORDER_ACTIVE1 = 16'h024;
  localparam logic [15:0] ADDR_OVR_CTRL = 16'h028;
  localparam logic [15:0] ADDR_BOUNDARY_TIMEOUT = 16'h02C;
  localparam logic [15:0] ADDR_ACK_TIMEOUT = 16'h030;
  localparam logic [15:0] ADDR_LIM_CLIP = 16'h040;
  localparam logic [15:0] ADDR_LIM_MIN_SPAN = 16'h044;
  localparam logic [15:0] ADDR_LIM_DIST = 16'h048;
  localparam logic [15:0] ADDR_LIM_MIN_BIN = 16'h04C;
  localparam logic [15:0] ADDR_LIM_INL = 16'h050;
  localparam logic [15:0] ADDR_LIM_CLAMP = 16'h054;
  localparam logic [15:0] ADDR_LIM_TAIL = 16'h058;
  localparam logic [15:0] ADDR_LIM_END = 16'h05C;
  localparam logic [15:0] ADDR_CMD = 16'h060;
  localparam logic [15:0] ADDR_CMD_STATUS = 16'h064;
  localparam logic [15:0] ADDR_STATUS = 16'h070;
  localparam logic [15:0] ADDR_FRONT_END = 16'h074;
  localparam logic [15:0] ADDR_MAP0 = 16'h080;
  localparam logic [15:0] ADDR_GENERATION = 16'h090;
  localparam logic [15:0] ADDR_LANE_GEN0 = 16'h0A0;
  localparam logic [15:0] ADDR_COMMIT_INDEX_LO = 16'h0C0;
  localparam logic [15:0] ADDR_COMMIT_INDEX_HI = 16'h0C4;
  localparam logic [15:0] ADDR_WORD_INDEX_LO = 16'h0C8;
  localparam logic [15:0] ADDR_WORD_INDEX_HI = 16'h0CC;
  localparam logic [15:0] ADDR_RECORD_INDEX_LO = 16'h0D0;
  localparam logic [15:0] ADDR_RECORD_INDEX_HI = 16'h0D4;
  localparam logic [15:0] ADDR_ACCEPTED_LO = 16'h0D8;
  localparam logic [15:0] ADDR_ACCEPTED_HI = 16'h0DC;
  localparam logic [15:0] ADDR_ELIGIBLE_LO = 16'h0E0;
  localparam logic [15:0] ADDR_ELIGIBLE_HI = 16'h0E4;
  localparam logic [15:0] ADDR_OVERRANGE_LO = 16'h0E8;
  localparam logic [15:0] ADDR_OVERRANGE_HI = 16'h0EC;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0F0;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0F4;
  localparam logic [15:0] ADDR_IRQ_RAW = 16'h0F8;
  localparam logic [15:0] ADDR_HIST_SEL = 16'h100;
  localparam logic [15:0] ADDR_TABLE_SEL = 16'h104;

  // reset values
  localparam logic [5:0] RECORD_LOG2_RESET = 6'd32;
  localparam logic [5:0] RECORD_LOG2_MIN = 6'd10;
  localparam logic [5:0] RECORD_LOG2_MAX = 6'd32;
  localparam logic [31:0] ACK_TIMEOUT_RESET = 32'h0100_0000;
  localparam logic [LIMIT_W-1:0] LIM_CLIP_RESET = 16'h0010;
  // a sixteenth of the code range, 256 in production
  localparam logic [CODE_W:0] LIM_MIN_SPAN_RESET = (CODE_W + 1)'(2 ** (CODE_W - 4));
  localparam logic [LIMIT_W-1:0] LIM_DIST_RESET = 16'h0800;
  localparam logic [BIN_W-1:0] LIM_MIN_BIN_RESET = BIN_W'(1);
  localparam logic [ENTRY_W-1:0] LIM_INL_RESET = 16'h0080;
  localparam logic [ENTRY_W-1:0] LIM_CLAMP_RESET = 16'h0004;
  localparam logic [LIMIT_W-1:0] LIM_TAIL_RESET = 16'h0040;
  localparam logic [LIMIT_W-1:0] LIM_END_RESET = 16'h0140;

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_REGISTER,
    KIND_HIST,
    KIND_TABLE
  } kind_e;

  // writable registers
  typedef enum logic [4:0] {
    TARGET_NONE,
    TARGET_CTRL,
    TARGET_LANE_MASK,
    TARGET_RECORD_LOG2,
    TARGET_LFSR_SEED,
    TARGET_ORDER_PENDING0,
    TARGET_ORDER_PENDING1,
    TARGET_OVR_CTRL,
    TARGET_BOUNDARY_TIMEOUT,
    TARGET_ACK_TIMEOUT,
    TARGET_LIM_CLIP,
    TARGET_LIM_MIN_SPAN,
    TARGET_LIM_DIST,
    TARGET_LIM_MIN_BIN,
    TARGET_LIM_INL,
    TARGET_LIM_CLAMP,
    TARGET_LIM_TAIL,
    TARGET_LIM_END,
    TARGET_CMD,
    TARGET_IRQ_STATUS,
    TARGET_IRQ_ENABLE,
    TARGET_HIST_SEL,
    TARGET_TABLE_SEL
  } target_e;

  // command bits of CMD
  localparam int unsigned CMD_ORDER_APPLY = 0;
  localparam int unsigned CMD_COMMIT = 1;
  localparam int unsigned CMD_REVERT = 2;
  localparam int unsigned CMD_CANCEL = 3;
  localparam int unsigned CMD_CLAIM = 4;
  localparam int unsigned CMD_RELEASE = 5;
  localparam int unsigned CMD_DISCARD = 6;
  localparam int unsigned CMD_CURVE_CLEAR = 7;
  localparam int unsigned CMD_BITS = 8;

  // control bits of CTRL
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_STOP = 1;
  localparam int unsigned CTRL_CONTINUOUS = 2;
  localparam int unsigned CTRL_CAL_RESET = 3;
  localparam int unsigned CTRL_MODE = 4;
  localparam int unsigned CTRL_COMMIT_POLICY = 8;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] merged;
    for (int index = 0; index < 4; index++) begin
      merged[8*index+:8] = strobe[index] ? data[8*index+:8] : old[8*index+:8];
    end
    return merged;
  endfunction

  // register state
  logic continuous_q;
  cal_mode_e mode_q;
  commit_policy_e policy_q;
  logic [LANES-1:0] lane_mask_q;
  logic [5:0] record_log2_q;
  logic [LFSR_W-1:0] lfsr_seed_q;
  logic [LANES-1:0][SLOT_W-1:0] order_pending_q;
  logic overrange_mode_q;
  logic [31:0] boundary_timeout_q;
  logic [31:0] ack_timeout_q;
  logic [LIMIT_W-1:0] limit_clip_q;
  logic [CODE_W:0] limit_min_span_q;
  logic [LIMIT_W-1:0] limit_dist_q;
  logic [BIN_W-1:0] limit_min_bin_q;
  logic [ENTRY_W-1:0] limit_inl_q;
  logic [ENTRY_W-1:0] limit_clamp_q;
  logic [LIMIT_W-1:0] limit_tail_q;
  logic [LIMIT_W-1:0] limit_end_q;
  command_status_e command_status_q;
  logic command_refused_q;
  logic [EVENT_W-1:0] irq_status_q;
  logic [EVENT_W-1:0] irq_enable_q;
  logic [EVENT_W-1:0] irq_raw_q;
  logic irq_q;
  logic hist_select_q;
  logic [TABLE_W-1:0] table_select_q;
  logic [15:0] word_index_high_q;
  logic permutation_q;

  // command cycle
  command_t command_q;
  logic local_status_q;
  command_status_e local_code_q;

  // transfer
  logic access;
  logic primed_q;
  logic capture;
  kind_e kind_q;
  kind_e kind_d;
  target_e target_q;
  target_e target_d;
  logic error_q;
  logic error_d;
  logic [31:0] read_value;
  logic read_defined;
  logic [31:0] prdata_q;
  logic window_done_q;
  logic window_error_q;
  logic window_go;
  logic register_go;
  logic write_go;
  logic refused;
  logic refused_d;
  logic refused_q;
  logic start_q;

  // write values after the strobes
  logic [31:0] ctrl_value;
  logic [LANES-1:0] lane_mask_value;
  logic [5:0] record_log2_value;
  logic [LFSR_W-1:0] lfsr_seed_value;
  logic [31:0] order_value;
  logic overrange_value;
  logic [31:0] boundary_timeout_value;
  logic [31:0] ack_timeout_value;
  logic [LIMIT_W-1:0] limit_clip_value;
  logic [CODE_W:0] limit_min_span_value;
  logic [LIMIT_W-1:0] limit_dist_value;
  logic [BIN_W-1:0] limit_min_bin_value;
  logic [ENTRY_W-1:0] limit_inl_value;
  logic [ENTRY_W-1:0] limit_clamp_value;
  logic [LIMIT_W-1:0] limit_tail_value;
  logic [LIMIT_W-1:0] limit_end_value;
  logic [EVENT_W-1:0] irq_enable_value;
  logic hist_select_value;
  logic [4:0] table_select_value;
  logic [31:0] order_old;
  logic [7:0] command_bits;
  logic [3:0] command_lane_field;
  logic [LANE_W-1:0] command_lane_q;
  logic command_lane_valid_q;

  // command result
  logic status_update;
  command_status_e status_code;
  logic [EVENT_W-1:0] events_now;
  events_t local_events;

  logic [31:0] status_word;
  logic [31:0] params_word;
  logic [LANES-1:0] lane_seen;
  logic permutation;

  assign access  = psel && penable;

  // Read data is taken in the setup phase, so every register access completes in its access phase.
  // A setup phase held for more than one cycle, which APB4 does not allow, is taken again in each
  // cycle, so one held through the end of rst_n cannot leave primed_q set with no access decoded.
  assign capture = psel && (!penable || !primed_q);

  // A setup phase in the last cycle of rst_n primes the access phase that follows it, and an
  // access phase in rst_n is abandoned.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      primed_q <= psel && !penable;
    end else begin
      primed_q <= psel && !(penable && pready);
    end
  end

  // address decode
  always_comb begin
    kind_d   = KIND_NONE;
    target_d = TARGET_NONE;
    if (paddr[15:14] == 2'b01) begin
      kind_d = KIND_HIST;
    end else if (paddr[15:13] == 3'b100) begin
      kind_d = KIND_TABLE;
    end else begin
      kind_d = KIND_REGISTER;
      case ({
        paddr[15:2], 2'b00
      })
        ADDR_CTRL: target_d = TARGET_CTRL;
        ADDR_LANE_MASK: target_d = TARGET_LANE_MASK;
        ADDR_RECORD_LOG2: target_d = TARGET_RECORD_LOG2;
        ADDR_LFSR_SEED: target_d = TARGET_LFSR_SEED;
        ADDR_ORDER_PENDING0: target_d = TARGET_ORDER_PENDING0;
        ADDR_ORDER_PENDING1: target_d = TARGET_ORDER_PENDING1;
        ADDR_OVR_CTRL: target_d = TARGET_OVR_CTRL;
        ADDR_BOUNDARY_TIMEOUT: target_d = TARGET_BOUNDARY_TIMEOUT;
        ADDR_ACK_TIMEOUT: target_d = TARGET_ACK_TIMEOUT;
        ADDR_LIM_CLIP: target_d = TARGET_LIM_CLIP;
        ADDR_LIM_MIN_SPAN: target_d = TARGET_LIM_MIN_SPAN;
        ADDR_LIM_DIST: target_d = TARGET_LIM_DIST;
        ADDR_LIM_MIN_BIN: target_d = TARGET_LIM_MIN_BIN;
        ADDR_LIM_INL: target_d = TARGET_LIM_INL;
        ADDR_LIM_CLAMP: target_d = TARGET_LIM_CLAMP;
        ADDR_LIM_TAIL: target_d = TARGET_LIM_TAIL;
        ADDR_LIM_END: target_d = TARGET_LIM_END;
        ADDR_CMD: target_d = TARGET_CMD;
        ADDR_IRQ_STATUS: target_d = TARGET_IRQ_STATUS;
        ADDR_IRQ_ENABLE: target_d = TARGET_IRQ_ENABLE;
        ADDR_HIST_SEL: target_d = TARGET_HIST_SEL;
        ADDR_TABLE_SEL: target_d = TARGET_TABLE_SEL;
        default: target_d = TARGET_NONE;
      endcase
    end
  end

  // fixed errors: unknown address, read-only register, histogram write, partial table write
  always_comb begin
    case (kind_d)
      KIND_HIST: error_d = pwrite;
      KIND_TABLE: error_d = pwrite && pstrb != 4'b1111;
      default: error_d = pwrite ? target_d == TARGET_NONE : !read_defined;
    endcase
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      kind_q   <= kind_d;
      target_q <= target_d;
      error_q  <= error_d;
    end else if (!rst_n) begin
      kind_q   <= KIND_NONE;
      target_q <= TARGET_NONE;
      error_q  <= 1'b0;
    end
  end

  // handshake
  assign register_go = access && primed_q && (kind_q == KIND_REGISTER || error_q);
  assign window_go = access && primed_q && !error_q && !window_done_q &&
      (kind_q == KIND_HIST || kind_q == KIND_TABLE);
  assign write_go = register_go && pwrite && !error_q && !refused;

  assign pready = rst_n && (register_go || (access && window_done_q));
  assign pslverr = rst_n && ((register_go && (error_q || (pwrite && refused))) ||
                             (access && window_done_q && window_error_q));
  assign prdata = prdata_q;

  // windows
  assign hist_host.request = window_go && kind_q == KIND_HIST;
  assign hist_host.select_reference = hist_select_q;
  assign hist_host.bin = paddr[2+:CODE_W];

  assign table_host.request = window_go && kind_q == KIND_TABLE;
  assign table_host.write = pwrite;
  assign table_host.table_index = table_select_q;
  assign table_host.addr = paddr[2+:TABLE_ADDR_W];
  assign table_host.wdata = pwdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_done_q  <= 1'b0;
      window_error_q <= 1'b0;
    end else begin
      window_done_q  <= (hist_host.request && hist_host.done) ||
          (table_host.request && table_host.done);
      window_error_q <= table_host.request && table_host.done && table_host.error;
    end
  end

  // values after the byte strobes
  assign ctrl_value = merge(
      32'(policy_q) << CTRL_COMMIT_POLICY | 32'(mode_q) << CTRL_MODE |
      32'(continuous_q) << CTRL_CONTINUOUS,
      pwdata,
      pstrb
  );
  assign lane_mask_value = LANES'(merge(32'(lane_mask_q), pwdata, pstrb));
  assign record_log2_value = 6'(merge(32'(record_log2_q), pwdata, pstrb));
  assign lfsr_seed_value = LFSR_W'(merge(32'(lfsr_seed_q), pwdata, pstrb));
  assign order_value = merge(order_old, pwdata, pstrb);
  assign overrange_value = 1'(merge(32'(overrange_mode_q), pwdata, pstrb));
  assign boundary_timeout_value = merge(boundary_timeout_q, pwdata, pstrb);
  assign ack_timeout_value = merge(ack_timeout_q, pwdata, pstrb);
  assign limit_clip_value = LIMIT_W'(merge(32'(limit_clip_q), pwdata, pstrb));
  assign limit_min_span_value = (CODE_W + 1)'(merge(32'(limit_min_span_q), pwdata, pstrb));
  assign limit_dist_value = LIMIT_W'(merge(32'(limit_dist_q), pwdata, pstrb));
  assign limit_min_bin_value = BIN_W'(merge(32'(limit_min_bin_q), pwdata, pstrb));
  assign limit_inl_value = ENTRY_W'(merge(32'(limit_inl_q), pwdata, pstrb));
  assign limit_clamp_value = ENTRY_W'(merge(32'(limit_clamp_q), pwdata, pstrb));
  assign limit_tail_value = LIMIT_W'(merge(32'(limit_tail_q), pwdata, pstrb));
  assign limit_end_value = LIMIT_W'(merge(32'(limit_end_q), pwdata, pstrb));
  assign irq_enable_value = EVENT_W'(merge(32'(irq_enable_q), pwdata, pstrb));
  assign hist_select_value = 1'(merge(32'(hist_select_q), pwdata, pstrb));
  assign table_select_value = 5'(merge(32'(table_select_q), pwdata, pstrb));
  assign command_bits = pstrb[0] ? pwdata[CMD_BITS-1:0] : '0;
  assign command_lane_field = pstrb[1] ? pwdata[11:8] : '0;

  always_comb begin
    order_old = '0;
    for (int slot = 0; slot < LANES; slot++) begin
      if (target_q == TARGET_ORDER_PENDING1 ? slot >= 8 : slot < 8) begin
        order_old[SLOT_W*(slot%8)+:SLOT_W] = order_pending_q[slot];
      end
    end
  end

  // refused field values, decided in the setup phase so that pslverr leaves a register
  always_comb begin
    refused_d = 1'b0;
    case (target_d)
      TARGET_CTRL: refused_d = ctrl_value[CTRL_START] && ctrl_value[CTRL_CAL_RESET];
      TARGET_RECORD_LOG2: begin
        refused_d = record_log2_value < RECORD_LOG2_MIN || record_log2_value > RECORD_LOG2_MAX;
      end
      TARGET_LFSR_SEED: refused_d = lfsr_seed_value == '0;
      TARGET_TABLE_SEL: refused_d = 32'(table_select_value) >= TABLES;
      default: refused_d = 1'b0;
    endcase
  end

  // a start is refused by the scheduler's state in the access phase, which a command cycle just
  // before it has already changed
  always_ff @(posedge clk) begin
    if (capture) begin
      refused_q <= refused_d;
      start_q   <= target_d == TARGET_CTRL && ctrl_value[CTRL_START];
    end else if (!rst_n) begin
      refused_q <= 1'b0;
      start_q   <= 1'b0;
    end
  end

  assign refused = refused_q || (start_q && seq_busy);

  // register writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      continuous_q <= 1'b0;
      mode_q <= MODE_RELATIVE;
      policy_q <= POLICY_IMMEDIATE;
      lane_mask_q <= '1;
      record_log2_q <= RECORD_LOG2_RESET;
      lfsr_seed_q <= LFSR_SEED_RESET;
      for (int slot = 0; slot < LANES; slot++) begin
        order_pending_q[slot] <= SLOT_W'(slot);
      end
      overrange_mode_q <= 1'b0;
      boundary_timeout_q <= '0;
      ack_timeout_q <= ACK_TIMEOUT_RESET;
      limit_clip_q <= LIM_CLIP_RESET;
      limit_min_span_q <= LIM_MIN_SPAN_RESET;
      limit_dist_q <= LIM_DIST_RESET;
      limit_min_bin_q <= LIM_MIN_BIN_RESET;
      limit_inl_q <= LIM_INL_RESET;
      limit_clamp_q <= LIM_CLAMP_RESET;
      limit_tail_q <= LIM_TAIL_RESET;
      limit_end_q <= LIM_END_RESET;
      irq_enable_q <= '0;
      hist_select_q <= 1'b0;
      table_select_q <= '0;
    end else if (write_go) begin
      case (target_q)
        TARGET_CTRL: begin
          continuous_q <= ctrl_value[CTRL_CONTINUOUS];
          mode_q <= cal_mode_e'(ctrl_value[CTRL_MODE]);
          policy_q <= commit_policy_e'(ctrl_value[CTRL_COMMIT_POLICY]);
        end
        TARGET_LANE_MASK: lane_mask_q <= lane_mask_value;
        TARGET_RECORD_LOG2: record_log2_q <= record_log2_value;
        TARGET_LFSR_SEED: lfsr_seed_q <= lfsr_seed_value;
        TARGET_ORDER_PENDING0, TARGET_ORDER_PENDING1: begin
          for (int slot = 0; slot < LANES; slot++) begin
            if (target_q == TARGET_ORDER_PENDING1 ? slot >= 8 : slot < 8) begin
              order_pending_q[slot] <= order_value[SLOT_W*(slot%8)+:SLOT_W];
            end
          end
        end
        TARGET_OVR_CTRL: overrange_mode_q <= overrange_value;
        TARGET_BOUNDARY_TIMEOUT: boundary_timeout_q <= boundary_timeout_value;
        TARGET_ACK_TIMEOUT: ack_timeout_q <= ack_timeout_value;
        TARGET_LIM_CLIP: limit_clip_q <= limit_clip_value;
        TARGET_LIM_MIN_SPAN: limit_min_span_q <= limit_min_span_value;
        TARGET_LIM_DIST: limit_dist_q <= limit_dist_value;
        TARGET_LIM_MIN_BIN: limit_min_bin_q <= limit_min_bin_value;
        TARGET_LIM_INL: limit_inl_q <= limit_inl_value;
        TARGET_LIM_CLAMP: limit_clamp_q <= limit_clamp_value;
        TARGET_LIM_TAIL: limit_tail_q <= limit_tail_value;
        TARGET_LIM_END: limit_end_q <= limit_end_value;
        TARGET_IRQ_ENABLE: irq_enable_q <= irq_enable_value;
        TARGET_HIST_SEL: hist_select_q <= hist_select_value;
        TARGET_TABLE_SEL: table_select_q <= TABLE_W'(table_select_value);
        default: ;
      endcase
    end
  end

  // order check, registered because ORDER_PENDING settles two cycles before any command cycle
  always_comb begin
    lane_seen   = '0;
    permutation = 1'b1;
    for (int slot = 0; slot < LANES; slot++) begin
      if (32'(order_pending_q[slot]) >= LANES) begin
        permutation = 1'b0;
      end
      for (int value = 0; value < LANES; value++) begin
        if (32'(order_pending_q[slot]) == value) begin
          lane_seen[value] = 1'b1;
        end
      end
    end
    if (!(&lane_seen)) begin
      permutation = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      permutation_q <= 1'b1;
    end else begin
      permutation_q <= permutation;
    end
  end

  // commands, one cycle after the access phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_q <= '0;
      command_lane_q <= '0;
      command_lane_valid_q <= 1'b0;
      local_status_q <= 1'b0;
      local_code_q <= COMMAND_OK;
    end else begin
      command_q <= '0;
      local_status_q <= 1'b0;
      local_code_q <= COMMAND_OK;
      if (write_go && target_q == TARGET_CTRL) begin
        command_q.start <= ctrl_value[CTRL_START];
        command_q.stop <= ctrl_value[CTRL_STOP];
        command_q.cal_reset <= ctrl_value[CTRL_CAL_RESET];
      end
      if (write_go && target_q == TARGET_CMD) begin
        if ($countones(command_bits) > 1) begin
          local_status_q <= 1'b1;
          local_code_q   <= COMMAND_MULTIPLE;
        end else if (command_bits[CMD_ORDER_APPLY]) begin
          local_status_q <= 1'b1;
          local_code_q <= permutation_q ? COMMAND_OK : COMMAND_NOT_PERMUTATION;
          command_q.order_apply <= permutation_q;
        end else begin
          command_q.commit <= command_bits[CMD_COMMIT];
          command_q.revert <= command_bits[CMD_REVERT];
          command_q.cancel <= command_bits[CMD_CANCEL];
          command_q.claim <= command_bits[CMD_CLAIM];
          command_q.release_spare <= command_bits[CMD_RELEASE];
          command_q.discard <= command_bits[CMD_DISCARD];
          command_q.curve_clear <= command_bits[CMD_CURVE_CLEAR];
        end
        command_lane_q <= LANE_W'(command_lane_field);
        command_lane_valid_q <= 32'(command_lane_field) < LANES;
      end
    end
  end

  assign command = command_q;
  assign command_lane = command_lane_q;
  assign command_lane_valid = command_lane_valid_q;
  assign ingress_ctrl.order_apply = command_q.order_apply;

  always_comb begin
    for (int slot = 0; slot < LANES; slot++) begin
      ingress_ctrl.order_pending[slot] = order_pending_q[slot][LANE_W-1:0];
    end
  end

  // command status
  always_comb begin
    status_update = local_status_q || command_done;
    status_code   = local_status_q ? local_code_q : command_code;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_status_q  <= COMMAND_OK;
      command_refused_q <= 1'b0;
    end else if (status_update) begin
      command_status_q  <= status_code;
      command_refused_q <= status_code != COMMAND_OK;
    end
  end

  // interrupts
  always_comb begin
    local_events = '0;
    local_events.command_refused = status_update && status_code != COMMAND_OK;
    events_now = seq_events | local_events;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_raw_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~((write_go && target_q == TARGET_IRQ_STATUS) ?
          pwdata[EVENT_W-1:0] & {EVENT_W{pstrb[0]}} : '0)) | events_now;
      irq_raw_q <= events_now;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // gated so that irq is low in the first cycle of rst_n too, before the synchronous reset acts
  assign irq = irq_q && rst_n;

  // configuration out
  assign lane_mask = lane_mask_q;
  assign limit_min_span = limit_min_span_q;

  always_comb begin
    cfg = '0;
    cfg.mode = mode_q;
    cfg.continuous = continuous_q;
    cfg.commit_policy = policy_q;
    cfg.record_log2 = record_log2_q;
    cfg.lfsr_seed = lfsr_seed_q;
    cfg.overrange_mode = overrange_mode_q;
    cfg.boundary_timeout = boundary_timeout_q;
    cfg.ack_timeout = ack_timeout_q;
    cfg.limit_clip = limit_clip_q;
    cfg.limit_dist = limit_dist_q;
    cfg.limit_min_bin = limit_min_bin_q;
    cfg.limit_inl = limit_inl_q;
    cfg.limit_clamp = limit_clamp_q;
    cfg.limit_tail = limit_tail_q;
    cfg.limit_end = limit_end_q;
  end

  // read words
  always_comb begin
    status_word = '0;
    status_word[3:0] = seq_state;
    status_word[7:4] = 4'(seq_lane);
    status_word[11:8] = seq_result;
    status_word[14:12] = table_status.spare_state;
    status_word[20:16] = 5'(map.spare_table);
    status_word[27:24] = 4'(table_status.spare_lane);
    status_word[28] = table_status.armed;
    status_word[29] = curve_valid;
    status_word[30] = table_status.init_busy || hist_status.init_busy;
    status_word[31] = seq_busy || seq_state == ost_pkg::SEQ_CURVE;

    params_word = '0;
    params_word[7:0] = 8'(LANES);
    params_word[15:8] = 8'(CODE_W);
    params_word[23:16] = 8'(TABLES);
    params_word[29:24] = 6'(HIST_BIN_W);
  end

  // read mux. The command status of the current command cycle is passed through.
  always_comb begin
    read_value   = '0;
    read_defined = 1'b1;
    case ({
      paddr[15:2], 2'b00
    })
      ADDR_ID: read_value = BLOCK_ID;
      ADDR_PARAMS: read_value = params_word;
      ADDR_CTRL: begin
        read_value[CTRL_CONTINUOUS] = continuous_q;
        read_value[CTRL_MODE] = mode_q;
        read_value[CTRL_COMMIT_POLICY] = policy_q;
      end
      ADDR_LANE_MASK: read_value = 32'(lane_mask_q);
      ADDR_RECORD_LOG2: read_value = 32'(record_log2_q);
      ADDR_LFSR_SEED: read_value = 32'(lfsr_seed_q);
      ADDR_ORDER_PENDING0, ADDR_ORDER_PENDING1: begin
        for (int slot = 0; slot < LANES; slot++) begin
          if (paddr[2] ? slot >= 8 : slot < 8) begin
            read_value[SLOT_W*(slot%8)+:SLOT_W] = order_pending_q[slot];
          end
        end
      end
      ADDR_ORDER_ACTIVE0, ADDR_ORDER_ACTIVE1: begin
        for (int slot = 0; slot < LANES; slot++) begin
          if (paddr[2] ? slot >= 8 : slot < 8) begin
            read_value[SLOT_W*(slot%8)+:SLOT_W] = SLOT_W'(ingress_ctrl.order_active[slot]);
          end
        end
      end
      ADDR_OVR_CTRL: read_value = 32'(overrange_mode_q);
      ADDR_BOUNDARY_TIMEOUT: read_value = boundary_timeout_q;
      ADDR_ACK_TIMEOUT: read_value = ack_timeout_q;
      ADDR_LIM_CLIP: read_value = 32'(limit_clip_q);
      ADDR_LIM_MIN_SPAN: read_value = 32'(limit_min_span_q);
      ADDR_LIM_DIST: read_value = 32'(limit_dist_q);
      ADDR_LIM_MIN_BIN: read_value = 32'(limit_min_bin_q);
      ADDR_LIM_INL: read_value = 32'(limit_inl_q);
      ADDR_LIM_CLAMP: read_value = 32'(limit_clamp_q);
      ADDR_LIM_TAIL: read_value = 32'(limit_tail_q);
      ADDR_LIM_END: read_value = 32'(limit_end_q);
      ADDR_CMD: read_value = '0;
      ADDR_CMD_STATUS: begin
        read_value[3:0] = status_update ? status_code : command_status_q;
        read_value[8]   = status_update ? status_code != COMMAND_OK : command_refused_q;
      end
      ADDR_STATUS: read_value = status_word;
      ADDR_FRONT_END: read_value = {30'b0, cal_ack_sync, cal_req};
      ADDR_GENERATION: read_value = 32'(map.generation);
      ADDR_COMMIT_INDEX_LO: read_value = table_status.commit_index[31:0];
      ADDR_COMMIT_INDEX_HI: read_value = 32'(table_status.commit_index[INDEX_W-1:32]);
      ADDR_WORD_INDEX_LO: read_value = ingress_ctrl.word_index[31:0];
      ADDR_WORD_INDEX_HI: read_value = 32'(word_index_high_q);
      ADDR_RECORD_INDEX_LO: read_value = ingress_ctrl.record_index[31:0];
      ADDR_RECORD_INDEX_HI: read_value = 32'(ingress_ctrl.record_index[INDEX_W-1:32]);
      ADDR_ACCEPTED_LO: read_value = hist_status.accepted[31:0];
      ADDR_ACCEPTED_HI: read_value = 32'(hist_status.accepted[COUNT_W-1:32]);
      ADDR_ELIGIBLE_LO: read_value = hist_status.eligible[31:0];
      ADDR_ELIGIBLE_HI: read_value = 32'(hist_status.eligible[COUNT_W-1:32]);
      ADDR_OVERRANGE_LO: read_value = hist_status.overrange[31:0];
      ADDR_OVERRANGE_HI: read_value = 32'(hist_status.overrange[COUNT_W-1:32]);
      ADDR_IRQ_STATUS: read_value = 32'(irq_status_q);
      ADDR_IRQ_ENABLE: read_value = 32'(irq_enable_q);
      ADDR_IRQ_RAW: read_value = 32'(irq_raw_q);
      ADDR_HIST_SEL: read_value = 32'(hist_select_q);
      ADDR_TABLE_SEL: read_value = 32'(table_select_q);
      default: begin
        if (paddr[15:4] == ADDR_MAP0[15:4]) begin
          for (int column = 0; column < 4; column++) begin
            if (4 * int'(paddr[3:2]) + column < LANES) begin
              read_value[8*column+:5] = 5'(map.table_of_lane[4*paddr[3:2]+column]);
            end
          end
        end else if (paddr[15:5] == ADDR_LANE_GEN0[15:5]) begin
          for (int half = 0; half < 2; half++) begin
            if (2 * int'(paddr[4:2]) + half < LANES) begin
              read_value[16*half+:16] = map.lane_generation[2*paddr[4:2]+half];
            end
          end
        end else begin
          read_defined = 1'b0;
        end
      end
    endcase
  end

  // read data, taken in a setup phase in rst_n too
  always_ff @(posedge clk) begin
    if (capture && !pwrite && kind_d == KIND_REGISTER) begin
      prdata_q <= read_value;
    end else if (!rst_n) begin
      prdata_q <= '0;
    end else if (hist_host.request && hist_host.done) begin
      prdata_q <= 32'(hist_host.rdata);
    end else if (table_host.request && table_host.done) begin
      prdata_q <= table_host.rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (capture && !pwrite && {paddr[15:2], 2'b00} == ADDR_WORD_INDEX_LO) begin
      word_index_high_q <= ingress_ctrl.word_index[INDEX_W-1:32];
    end else if (!rst_n) begin
      word_index_high_q <= '0;
    end
  end

endmodule
