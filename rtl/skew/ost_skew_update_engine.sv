module ost_skew_update_engine
  import ost_skew_pkg::PARAM_W, ost_skew_pkg::SENS_KINDS, ost_skew_pkg::CLIP_COUNT_W;
  import ost_skew_pkg::SUM_ACC_W;
  import ost_skew_pkg::WORD_COUNT_W, ost_skew_pkg::block_code_e, ost_skew_pkg::CODE_NONE;
  import ost_skew_update_pkg::*;
#(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic start,
    ost_skew_block_if.update block,

    input logic signed [SLOTS-1:0][PARAM_W-1:0] live_gain,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] live_delay,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] live_bw,

    input logic [15:0] lim_clip,
    input logic [31:0] lim_activity,
    input logic [15:0] lim_locked,
    input logic [15:0] lim_narrow,
    input logic [15:0] lim_regular,
    input logic [15:0] lim_converged,
    input logic [7:0] loop_gain,
    input logic [7:0] mu_bw,
    input logic [PARAM_W-1:0] clamp_gain,
    input logic [PARAM_W-1:0] clamp_delay,
    input logic [PARAM_W-1:0] clamp_bw,

    output logic ready,
    output block_code_e code,
    output logic clamped,
    output logic small_step,
    output logic signed [SLOTS-1:0][PARAM_W-1:0] next_gain,
    output logic signed [SLOTS-1:0][PARAM_W-1:0] next_delay,
    output logic signed [SLOTS-1:0][PARAM_W-1:0] next_bw
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned ARRAY_W = $clog2(ARRAYS);
  localparam int unsigned RATIO_TAG_W = ARRAY_W + SLOT_W;
  // a product tag names its register and marks the first and last products of a dot product
  localparam int unsigned MUL_TAG_W = REG_W + 3;
  localparam int unsigned TAG_DOT = REG_W + 2;
  localparam int unsigned TAG_FIRST = REG_W + 1;
  localparam int unsigned TAG_LAST = REG_W;
  // twiddle index step between slots
  localparam int unsigned TWIDDLE_STEP = 16 / SLOTS;
  localparam int unsigned COUNT_W = 8;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_RUN,
    STATE_FINISHED
  } state_e;

  state_e state;

  // fetch and read stage
  logic [PC_W-1:0] pc;
  logic [PC_W-1:0] fetch_pc;
  instr_t fetched;
  instr_t fetched_target;
  instr_t instr_r;
  logic valid_r;
  logic stall;
  logic advance;
  logic taken;
  logic hazard;
  logic quiet;
  logic condition_r;
  logic [SLOT_W-1:0] slot_index;
  logic [SLOT_W-1:0] slot_r;
  logic last_index;

  // execute stage, whose register fields were consumed by the read stage
  // verilator lint_off UNUSEDSIGNAL
  instr_t instr_e;
  // verilator lint_on UNUSEDSIGNAL
  logic valid_e;
  logic [SLOT_W-1:0] slot_e;
  logic condition;
  logic signed [WORD_W-1:0] operand_a;
  logic signed [WORD_W-1:0] operand_b;
  logic signed [WORD_W-1:0] shift_value;
  logic signed [SHIFT_W-1:0] shift_amount;
  logic [ENTRY_W-1:0] store_value;
  logic shift_left;
  logic [SHIFT_W-2:0] shift_count;
  logic [WORD_W:0] total;
  logic [WORD_W:0] difference;
  logic difference_carry;
  // only the low 64 bits of a negation are kept, the top one being the operand's own sign
  // verilator lint_off UNUSEDSIGNAL
  logic [WORD_W:0] negation_a;
  logic [WORD_W:0] negation_b;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [WORD_W-1:0] negated_a;
  logic signed [WORD_W-1:0] negated_b;
  logic signed [WORD_W-1:0] alu_result;
  logic alu_condition;
  logic clamp_hit;
  logic e_writes;
  logic [6:0] length_value;

  logic [REGS-1:0][WORD_W-1:0] registers;
  logic [REGS-1:0] pending;
  // packed, so that the arrays stay flops with their many read ports
  logic [ARRAYS-1:0][SLOTS-1:0][ENTRY_W-1:0] arrays;

  logic [SLOTS-1:0][SUM_ACC_W-1:0] slot_sums;
  logic signed [WORD_W-1:0] stat_value;
  logic signed [WORD_W-1:0] setting_value;
  logic signed [PARAM_W-1:0] live_value;
  logic signed [WORD_W-1:0] read_a;
  logic signed [WORD_W-1:0] read_b;
  logic signed [WORD_W-1:0] source_a;
  logic signed [WORD_W-1:0] source_b;
  logic forward_a;
  logic forward_b;
  logic written_a;
  logic written_b;

  // Results are written back a cycle after the execute stage, from a register, so that the wide
  // fan-out into the register file does not follow the adder. Shifts take that stage for their
  // own and are not forwarded from the execute stage.
  logic write_valid;
  logic [REG_W-1:0] write_dst;
  logic signed [WORD_W-1:0] write_result;

  // products
  logic multiply_issue;
  logic signed [31:0] multiply_a;
  logic signed [31:0] multiply_b;
  logic [MUL_TAG_W-1:0] multiply_tag;
  logic product_valid;
  logic signed [63:0] product;
  logic [MUL_TAG_W-1:0] product_tag;
  logic product_write;
  logic signed [WORD_W-1:0] product_sum;
  logic sine_valid;
  logic signed [63:0] sine_product;
  logic [MUL_TAG_W-1:0] sine_tag;
  logic sine_write;
  logic signed [WORD_W-1:0] sine_sum;

  // Products are written back a cycle after they leave the multipliers, from registers, so that
  // the dot product sums do not drive the register file. A register stays pending until then.
  logic product_written;
  logic [REG_W-1:0] product_dst;
  logic signed [WORD_W-1:0] product_result;
  logic sine_written;
  logic [REG_W-1:0] sine_dst;
  logic signed [WORD_W-1:0] sine_result;

  // dot products
  logic dot_in_e;
  logic dot_busy;
  logic [ARRAY_W-1:0] dot_cosine_array;
  logic [ARRAY_W-1:0] dot_sine_array;
  logic [REG_W-1:0] dot_dst;
  logic [DOT_COUNT_W-1:0] dot_index;
  logic [DOT_COUNT_W-1:0] dot_last;
  logic [3:0] dot_angle;
  logic [3:0] dot_step;
  logic signed [WORD_W-1:0] dot_sum;
  logic signed [WORD_W-1:0] dot_sum_sine;
  // the sums stay within 64 bits, so their carry out is dropped
  // verilator lint_off UNUSEDSIGNAL
  logic [WORD_W:0] dot_total;
  logic [WORD_W:0] sine_total;
  // verilator lint_on UNUSEDSIGNAL

  // quotients
  logic ratio_issue;
  logic ratio_valid;
  logic signed [ENTRY_W-1:0] ratio_quotient;
  logic [RATIO_TAG_W-1:0] ratio_tag;
  logic [COUNT_W-1:0] ratio_inflight;

  // the program is read at the next address and at the branch target, so that the branch
  // decision only selects between them
  ost_skew_update_program #(
      .SLOTS(SLOTS)
  ) u_program (
      .pc   (pc),
      .instr(fetched)
  );

  ost_skew_update_program #(
      .SLOTS(SLOTS)
  ) u_program_target (
      .pc   (PC_W'(instr_r.imm)),
      .instr(fetched_target)
  );

  // operand sources of the read stage
  assign slot_sums = block.sum;

  assign slot_r = slot_index + SLOT_W'(instr_r.imm);

  always_comb begin
    unique case (instr_r.sel)
      FIELD_LAG0: stat_value = WORD_W'($signed(block.lag[0][slot_r]));
      FIELD_LAG1: stat_value = WORD_W'($signed(block.lag[1][slot_r]));
      FIELD_LAG2: stat_value = WORD_W'($signed(block.lag[2][slot_r]));
      FIELD_SUM: stat_value = WORD_W'($signed(slot_sums[slot_r]));
      FIELD_PARITY: stat_value = WORD_W'($signed(block.parity_sum[slot_r]));
      FIELD_SENS: stat_value = WORD_W'($signed(block.sens[instr_r.imm[$clog2(SENS_KINDS)-1:0]]));
      FIELD_CLIP: stat_value = {{(WORD_W - CLIP_COUNT_W) {1'b0}}, block.clip_count};
      FIELD_WORDS: stat_value = {{(WORD_W - WORD_COUNT_W) {1'b0}}, block.words};
      default: stat_value = '0;
    endcase
  end

  always_comb begin
    unique case (instr_r.sel)
      SET_LIM_CLIP: setting_value = WORD_W'(lim_clip);
      SET_LIM_ACTIVITY: setting_value = WORD_W'(lim_activity);
      SET_LIM_LOCKED: setting_value = WORD_W'(lim_locked);
      SET_LIM_NARROW: setting_value = WORD_W'(lim_narrow);
      SET_LIM_CONVERGED: setting_value = WORD_W'(lim_converged);
      SET_LOOP_GAIN: setting_value = WORD_W'(loop_gain);
      SET_CLAMP_GAIN: setting_value = WORD_W'(clamp_gain);
      SET_CLAMP_DELAY: setting_value = WORD_W'(clamp_delay);
      SET_CLAMP_BW: setting_value = WORD_W'(clamp_bw);
      SET_BLOCK_LOG2: setting_value = WORD_W'(block.block_log2);
      SET_LIM_REGULAR: setting_value = WORD_W'(lim_regular);
      SET_MU_BW: setting_value = WORD_W'(mu_bw);
      default: setting_value = '0;
    endcase
  end

  always_comb begin
    unique case (instr_r.sel[1:0])
      2'd0: live_value = live_gain[slot_r];
      2'd1: live_value = live_delay[slot_r];
      default: live_value = live_bw[slot_r];
    endcase
  end

  // the result of the execute stage is forwarded to the instruction behind it
  assign e_writes = valid_e && writes_register(
      instr_e.op
  ) && !(instr_e.op inside {OP_MUL, OP_DOT, OP_SRA, OP_SLL, OP_SRAV, OP_SLLV});
  // last in the select, so that the execute stage's result meets only one multiplexer
  assign forward_a = e_writes && instr_e.dst == instr_r.a
      && !(instr_r.op inside {OP_STAT, OP_LIVE, OP_SETTING, OP_CONST, OP_LOAD, OP_INDEX});
  assign forward_b = e_writes && instr_e.dst == instr_r.b && !(instr_r.op inside {OP_SRA, OP_SLL});
  assign written_a = write_valid && write_dst == instr_r.a
      && !(instr_r.op inside {OP_STAT, OP_LIVE, OP_SETTING, OP_CONST, OP_LOAD, OP_INDEX});
  assign written_b = write_valid && write_dst == instr_r.b && !(instr_r.op inside {OP_SRA, OP_SLL});
  assign read_a = forward_a ? alu_result : (written_a ? write_result : source_a);
  assign read_b = forward_b ? alu_result : (written_b ? write_result : source_b);
  assign condition_r = condition;

  always_comb begin
    source_a = registers[instr_r.a];
    source_b = registers[instr_r.b];
    unique case (instr_r.op)
      OP_STAT: source_a = stat_value;
      OP_LIVE: source_a = WORD_W'(live_value);
      OP_SETTING: source_a = setting_value;
      OP_CONST: source_a = WORD_W'(instr_r.imm) <<< instr_r.sel;
      OP_LOAD: source_a = WORD_W'($signed(arrays[instr_r.sel[ARRAY_W-1:0]][slot_r]));
      OP_INDEX: source_a = WORD_W'(slot_index) + WORD_W'(instr_r.imm);
      OP_SRA, OP_SLL: begin
        source_b = WORD_W'(instr_r.imm);
        if (instr_r.by_log2) begin
          source_b = WORD_W'(instr_r.imm) + WORD_W'(block.block_log2);
        end
      end
      default: ;
    endcase
  end

  // hazards: a register that a product will still write, the drain, a dot product running
  function automatic logic waiting(logic [REG_W-1:0] entry);
    return pending[entry] || (valid_e && instr_e.op == OP_MUL && instr_e.dst == entry)
        || (dot_in_e && (instr_e.dst | REG_W'(1)) == (entry | REG_W'(1)))
        || (valid_e && instr_e.op inside {OP_SRA, OP_SLL, OP_SRAV, OP_SLLV} && instr_e.dst == entry);
  endfunction

  assign quiet = (pending == '0) && !(valid_e && instr_e.op inside {OP_MUL, OP_DIV, OP_DOT})
      && !dot_busy && (ratio_inflight == '0);

  always_comb begin
    hazard = 1'b0;
    if (reads_a(instr_r.op) && waiting(instr_r.a)) hazard = 1'b1;
    if (reads_b(instr_r.op) && waiting(instr_r.b)) hazard = 1'b1;
    if (writes_register(instr_r.op) && waiting(instr_r.dst)) hazard = 1'b1;
    if (instr_r.op inside {OP_DRAIN, OP_END} && !quiet) hazard = 1'b1;
    // a dot product streams in the background and holds both multipliers meanwhile
    if (instr_r.op inside {OP_MUL, OP_DOT} && (dot_busy || dot_in_e)) hazard = 1'b1;
    // a store lands at the end of the execute stage, after the read stage behind it
    if (instr_r.op inside {OP_LOAD, OP_DOT} && valid_e && instr_e.op == OP_STORE) hazard = 1'b1;
    // a branch waits for the comparison in front of it to settle, which keeps the compare out of
    // the fetch path
    if (instr_r.op inside {OP_BRANCH, OP_FLAG} && valid_e && instr_e.op == OP_LESS) hazard = 1'b1;
  end

  assign dot_in_e = valid_e && instr_e.op == OP_DOT;
  assign stall = valid_r && hazard;
  assign advance = state == STATE_RUN && valid_r && !stall;
  assign last_index = slot_index == SLOT_W'(instr_r.sel[0] ? SLOTS / 2 - 1 : SLOTS - 1);

  always_comb begin
    taken = 1'b0;
    unique case (instr_r.op)
      OP_JUMP:   taken = 1'b1;
      OP_BRANCH: taken = condition_r == instr_r.sel[0];
      OP_LOOP:   taken = !last_index;
      default:   ;
    endcase
  end

  assign fetch_pc = taken ? PC_W'(instr_r.imm) : pc;

  // sequencer
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state <= STATE_IDLE;
      pc <= '0;
      valid_r <= 1'b0;
      slot_index <= '0;
      code <= CODE_NONE;
      small_step <= 1'b0;
    end else begin
      unique case (state)
        STATE_IDLE, STATE_FINISHED: begin
          if (start) begin
            state <= STATE_RUN;
            pc <= PC_W'(1);
            valid_r <= 1'b1;
            slot_index <= '0;
            code <= CODE_NONE;
            small_step <= 1'b0;
          end
        end
        STATE_RUN: begin
          if (advance) begin
            pc <= fetch_pc + PC_W'(1);
            if (instr_r.op == OP_LOOP) begin
              slot_index <= last_index ? '0 : slot_index + SLOT_W'(1);
            end
            if (instr_r.op == OP_CODE) begin
              code <= block_code_e'(instr_r.sel[2:0]);
            end
            if (instr_r.op == OP_FLAG && instr_r.sel == FLAG_SMALL_STEP) begin
              small_step <= condition_r;
            end
            if (instr_r.op == OP_END) begin
              state <= STATE_FINISHED;
              pc <= '0;
              valid_r <= 1'b0;
            end
          end
        end
        default: state <= STATE_IDLE;
      endcase
    end
  end

  assign ready = state == STATE_FINISHED;

  always_ff @(posedge clk) begin
    if (state != STATE_RUN || advance) begin
      instr_r <= (state == STATE_RUN && taken) ? fetched_target : fetched;
    end
  end

  // execute stage
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      valid_e <= 1'b0;
    end else begin
      valid_e <= advance && !(instr_r.op inside {OP_DRAIN, OP_BRANCH, OP_JUMP, OP_LOOP, OP_CODE,
          OP_FLAG, OP_END});
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      instr_e <= instr_r;
      slot_e <= slot_r;
      operand_a <= read_a;
      operand_b <= read_b;
    end
  end

  // Shifts and stores take operands of their own, loaded only for them, so that the barrel
  // shifter and the slot arrays stay off the operand flops that the ALU forwards to itself.
  always_ff @(posedge clk) begin
    if (advance && instr_r.op inside {OP_SRA, OP_SLL, OP_SRAV, OP_SLLV}) begin
      shift_value  <= read_a;
      shift_amount <= read_b[SHIFT_W-1:0];
    end
    if (advance && instr_r.op == OP_STORE) begin
      store_value <= read_a[ENTRY_W-1:0];
    end
  end

  // Shifts are decoded in the execute stage, a negative amount turning the shift around. The
  // amount can be forwarded from the ALU, which leaves no time to decode it in the read stage.

  always_comb begin
    shift_left  = instr_e.op inside {OP_SLL, OP_SLLV};
    shift_count = shift_amount[SHIFT_W-2:0];
    if (instr_e.op inside {OP_SRAV, OP_SLLV} && shift_amount[SHIFT_W-1]) begin
      shift_left  = !shift_left;
      shift_count = (SHIFT_W - 1)'(-shift_amount);
    end
  end

  // sums and differences at 65 bits, the difference taking one off for a <= b and for a > b
  assign difference_carry = !(instr_e.op == OP_CLAMP || (instr_e.op == OP_LESS && instr_e.sel[0]));
  assign total = prefix_add(
      {operand_a[WORD_W-1], operand_a}, {operand_b[WORD_W-1], operand_b}, 1'b0
  );
  assign difference = prefix_add(
      {operand_a[WORD_W-1], operand_a}, ~{operand_b[WORD_W-1], operand_b}, difference_carry
  );
  assign negation_a = prefix_add('0, ~{operand_a[WORD_W-1], operand_a}, 1'b1);
  assign negation_b = prefix_add('0, ~{operand_b[WORD_W-1], operand_b}, 1'b1);
  assign negated_a = negation_a[WORD_W-1:0];
  assign negated_b = negation_b[WORD_W-1:0];

  always_comb begin
    length_value = '0;
    for (int bit_index = 0; bit_index < WORD_W; bit_index++) begin
      if (operand_a[bit_index]) begin
        length_value = 7'(bit_index + 1);
      end
    end
  end

  always_comb begin
    alu_result = operand_a;
    alu_condition = condition;
    clamp_hit = 1'b0;
    unique case (instr_e.op)
      OP_ADD: alu_result = total[WORD_W-1:0];
      OP_SUB: alu_result = difference[WORD_W-1:0];
      OP_MAX: alu_result = difference[WORD_W] ? operand_b : operand_a;
      OP_MIN: alu_result = difference[WORD_W] ? operand_a : operand_b;
      OP_ABS: alu_result = operand_a[WORD_W-1] ? negated_a : operand_a;
      OP_CLAMP: begin
        if (!difference[WORD_W]) begin
          alu_result = operand_b;
          clamp_hit  = 1'b1;
        end else if (total[WORD_W]) begin
          alu_result = negated_b;
          clamp_hit  = 1'b1;
        end
      end
      OP_LESS: alu_condition = difference[WORD_W];
      OP_PICK: alu_result = condition ? operand_a : operand_b;
      OP_LENGTH: alu_result = WORD_W'(length_value);
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort || (state != STATE_RUN && start)) begin
      condition <= 1'b0;
      clamped   <= 1'b0;
    end else if (valid_e) begin
      condition <= alu_condition;
      if (instr_e.op == OP_CLAMP && instr_e.sel[0] && clamp_hit) begin
        clamped <= 1'b1;
      end
    end
  end

  // products as they leave the multipliers, summed for dot products
  assign product_write = product_valid && (!product_tag[TAG_DOT] || product_tag[TAG_LAST]);
  assign dot_total = prefix_add({dot_sum[WORD_W-1], dot_sum}, {product[63], product}, 1'b0);
  assign sine_total = prefix_add(
      {dot_sum_sine[WORD_W-1], dot_sum_sine}, {sine_product[63], sine_product}, 1'b0
  );
  assign product_sum = (product_tag[TAG_DOT] && !product_tag[TAG_FIRST]) ? dot_total[WORD_W-1:0]
      : product;
  assign sine_write = sine_valid && sine_tag[TAG_LAST];
  assign sine_sum = sine_tag[TAG_FIRST] ? sine_product : sine_total[WORD_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= valid_e && writes_register(instr_e.op) &&
          !(instr_e.op inside {OP_MUL, OP_DOT});
    end
  end

  always_ff @(posedge clk) begin
    write_dst <= instr_e.dst;
    if (instr_e.op inside {OP_SRA, OP_SLL, OP_SRAV, OP_SLLV}) begin
      write_result <= shift_left ? shift_value <<< shift_count : shift_value >>> shift_count;
    end else begin
      write_result <= alu_result;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      product_written <= 1'b0;
      sine_written <= 1'b0;
    end else begin
      product_written <= product_write;
      sine_written <= sine_write;
    end
  end

  always_ff @(posedge clk) begin
    product_dst <= product_tag[REG_W-1:0];
    product_result <= product_sum;
    sine_dst <= sine_tag[REG_W-1:0];
    sine_result <= sine_sum;
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      registers[write_dst] <= write_result;
    end
    if (product_written) begin
      registers[product_dst] <= product_result;
    end
    if (sine_written) begin
      registers[sine_dst] <= sine_result;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      pending <= '0;
    end else begin
      for (int entry = 0; entry < REGS; entry++) begin
        if ((valid_e && instr_e.op == OP_MUL && instr_e.dst == REG_W'(entry))
            || (dot_in_e && (instr_e.dst | REG_W'(1)) == (REG_W'(entry) | REG_W'(1)))) begin
          pending[entry] <= 1'b1;
        end else if ((product_written && product_dst == REG_W'(entry))
            || (sine_written && sine_dst == REG_W'(entry))) begin
          pending[entry] <= 1'b0;
        end
      end
    end
  end

  // slot arrays, written by stores in the execute stage and by quotients as they leave the divider
  always_ff @(posedge clk) begin
    if (valid_e && instr_e.op == OP_STORE) begin
      arrays[instr_e.sel[ARRAY_W-1:0]][slot_e] <= store_value;
    end
    if (ratio_valid) begin
      arrays[ratio_tag[RATIO_TAG_W-1:SLOT_W]][ratio_tag[SLOT_W-1:0]] <= ratio_quotient;
    end
  end

  // Dot products stream one element a cycle through both multipliers, behind the execute stage,
  // and sum as they leave them.
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      dot_busy <= 1'b0;
    end else if (dot_in_e) begin
      dot_busy <= 1'b1;
    end else if (dot_index == dot_last) begin
      dot_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dot_in_e) begin
      dot_cosine_array <= instr_e.sel[ARRAY_W-1:0];
      dot_sine_array <= instr_e.imm[DOT_SINE_ARRAY+ARRAY_W-1:DOT_SINE_ARRAY];
      dot_dst <= instr_e.dst;
      dot_index <= '0;
      dot_last <= instr_e.imm[DOT_COUNT_W-1:0] - DOT_COUNT_W'(1);
      dot_step <= 4'(operand_b[3:0] * 4'(TWIDDLE_STEP));
      dot_angle <= instr_e.imm[DOT_FIRST] ? 4'(operand_b[3:0] * 4'(TWIDDLE_STEP)) : 4'd0;
    end else if (dot_busy) begin
      dot_index <= dot_index + DOT_COUNT_W'(1);
      dot_angle <= dot_angle + dot_step;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid && product_tag[TAG_DOT]) begin
      dot_sum <= product_sum;
    end
    if (sine_valid) begin
      dot_sum_sine <= sine_sum;
    end
  end

  // products
  always_comb begin
    multiply_issue = 1'b0;
    multiply_a = operand_a[31:0];
    multiply_b = operand_b[31:0];
    multiply_tag = {3'b000, instr_e.dst};
    if (valid_e && instr_e.op == OP_MUL) begin
      multiply_issue = 1'b1;
    end else if (dot_busy) begin
      multiply_issue = 1'b1;
      multiply_a = arrays[dot_cosine_array][dot_index[SLOT_W-1:0]];
      multiply_b = 32'(COSINE[dot_angle]);
      multiply_tag = {1'b1, dot_index == '0, dot_index == dot_last, dot_dst};
    end
  end

  // the sine sums of dot products, cos(t + 12) being sin(t)
  ost_skew_update_mul #(
      .TAG_W(MUL_TAG_W)
  ) u_sine (
      .clk      (clk),
      .rst_n    (rst_n && !abort),
      .in_valid (dot_busy),
      .a        (arrays[dot_sine_array][dot_index[SLOT_W-1:0]]),
      .b        (32'(COSINE[dot_angle+4'd12])),
      .in_tag   ({1'b1, dot_index == '0, dot_index == dot_last, dot_dst | REG_W'(1)}),
      .out_valid(sine_valid),
      .product  (sine_product),
      .out_tag  (sine_tag)
  );

  ost_skew_update_mul #(
      .TAG_W(MUL_TAG_W)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n && !abort),
      .in_valid (multiply_issue),
      .a        (multiply_a),
      .b        (multiply_b),
      .in_tag   (multiply_tag),
      .out_valid(product_valid),
      .product  (product),
      .out_tag  (product_tag)
  );

  // quotients
  assign ratio_issue = valid_e && instr_e.op == OP_DIV;

  ost_skew_update_ratio #(
      .TAG_W(RATIO_TAG_W)
  ) u_ratio (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (abort),
      .in_valid (ratio_issue),
      .dividend (operand_a),
      .divisor  (operand_b),
      .in_tag   ({instr_e.sel[ARRAY_W-1:0], slot_e}),
      .flip     (instr_e.sel[DIV_FLIP] && condition),
      .out_valid(ratio_valid),
      .quotient (ratio_quotient),
      .out_tag  (ratio_tag)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      ratio_inflight <= '0;
    end else begin
      ratio_inflight <= ratio_inflight + COUNT_W'(ratio_issue) - COUNT_W'(ratio_valid);
    end
  end

  // new set
  for (genvar s = 0; s < SLOTS; s++) begin : g_next
    assign next_gain[s]  = arrays[ARRAY_NEXT_GAIN][s][PARAM_W-1:0];
    assign next_delay[s] = arrays[ARRAY_NEXT_DELAY][s][PARAM_W-1:0];
    assign next_bw[s]    = arrays[ARRAY_NEXT_BW][s][PARAM_W-1:0];
  end

endmodule
