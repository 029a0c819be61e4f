module ost_build
  import ost_pkg::ENTRY_W, ost_pkg::FRACTION_W, ost_pkg::CURVE_W, ost_pkg::LEVEL_W;
  import ost_pkg::RESULT_OK, ost_pkg::RESULT_NON_MONOTONIC, ost_pkg::RESULT_INL_LIMIT;
#(
    parameter int unsigned LANES  = ost_pkg::LANES,
    parameter int unsigned CODE_W = ost_pkg::CODE_W
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the clamp and INL limits are read here
    input ost_pkg::cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    ost_build_ctrl_if.build ctrl,
    ost_match_if.build match,
    ost_table_build_if.build table_port
);

  localparam int unsigned TABLE_W = $clog2(LANES + 1);
  localparam int unsigned ADDR_W = CODE_W - 1;
  localparam int unsigned DATA_W = 2 * ENTRY_W;
  localparam int unsigned SUM_W = ENTRY_W + 2;
  localparam int unsigned READ_DEPTH = 8;
  localparam int unsigned READ_COUNT_W = $clog2(READ_DEPTH + 1);
  localparam int unsigned WRITE_DEPTH = 8;
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam int unsigned CREDIT_W = $clog2(2 * WRITE_DEPTH + 1);
  localparam logic signed [SUM_W-1:0] ENTRY_MAX = SUM_W'(2 ** ENTRY_W - 1);

  // absolute mode: levels in units of 2^-10 LSB
  localparam int unsigned LEVEL_FRAC_W = 10;
  localparam int unsigned CENTRE_W = LEVEL_W + 2;
  localparam int unsigned CENTRE_SHIFT = LEVEL_FRAC_W + 1 - ost_pkg::ENTRY_FRAC_W;
  localparam logic signed [CENTRE_W-1:0] LEVEL_UNIT = CENTRE_W'(2 ** LEVEL_FRAC_W);
  localparam logic signed [CENTRE_W-1:0] CENTRE_ROUND = CENTRE_W'(2 ** (CENTRE_SHIFT - 1));
  localparam logic signed [CENTRE_W-1:0] CENTRE_OFFSET = LEVEL_UNIT + CENTRE_ROUND;

  typedef enum logic [2:0] {
    TOKEN_SEAM     = 3'd0,
    TOKEN_BELOW    = 3'd1,
    TOKEN_LOW_EDGE = 3'd2,
    TOKEN_SPAN     = 3'd3,
    TOKEN_ABOVE    = 3'd4
  } token_e;

  localparam int unsigned TAG_W = $bits(token_e) + CODE_W + ENTRY_W;

  logic abort;
  logic begin_build;
  logic begin_curve;
  logic active;
  logic absolute_mode;
  logic curve_active;
  logic [CODE_W-1:0] span_low;
  logic [CODE_W-1:0] span_high;
  logic [TABLE_W-1:0] current_table;
  logic [ENTRY_W-1:0] limit_clamp;
  logic [ENTRY_W-1:0] limit_inl;

  // The curve pass runs to its end, so the calibration reset is ignored once it has started. A
  // reset in the cycle of the start wins, and no pass starts.
  assign abort = ctrl.cal_reset && !curve_active;
  assign begin_build = ctrl.start && !active && !curve_active;
  assign begin_curve = ctrl.curve_start && !ctrl.cal_reset && !ctrl.start && !active
      && !curve_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      absolute_mode <= 1'b0;
    end else if (begin_build) begin
      absolute_mode <= ctrl.mode == ost_pkg::MODE_ABSOLUTE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_low <= '0;
      span_high <= '0;
      current_table <= '0;
      limit_clamp <= '0;
      limit_inl <= '0;
    end else if (begin_build) begin
      span_low <= ctrl.span_low;
      span_high <= ctrl.span_high;
      current_table <= ctrl.current_table;
      limit_clamp <= cfg.limit_clamp;
      limit_inl <= cfg.limit_inl;
    end
  end

  // curve pass
  logic curve_taking;
  logic curve_write;
  logic [CODE_W-2:0] curve_addr;
  logic [CURVE_W-1:0] curve_even;
  logic [CURVE_W-1:0] curve_odd;

  ost_build_curve #(
      .CODE_W(CODE_W)
  ) u_curve (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (begin_curve),
      .clear      (ctrl.curve_clear),
      .level_valid(match.valid),
      .level_code (match.code),
      .level      (match.level),
      .level_last (match.last),
      .taking     (curve_taking),
      .active     (curve_active),
      .write      (curve_write),
      .write_addr (curve_addr),
      .write_even (curve_even),
      .write_odd  (curve_odd),
      .curve_valid(ctrl.curve_valid),
      .done       (ctrl.curve_done)
  );

  // reads of the current table, the seam word first
  logic read_active;
  logic read_seam;
  logic [ADDR_W-1:0] read_word;
  logic [READ_COUNT_W-1:0] read_outstanding;
  logic [READ_COUNT_W-1:0] read_stored;
  logic read_accepted;
  logic read_taken;
  logic seam_response;
  logic old_push;
  logic old_empty;
  logic [DATA_W-1:0] old_head;
  logic old_pop;

  assign table_port.read_valid = read_active
      && (READ_COUNT_W + 1)'(read_outstanding) + (READ_COUNT_W + 1)'(read_stored)
      < (READ_COUNT_W + 1)'(READ_DEPTH);
  assign table_port.read_table = current_table;
  assign table_port.read_addr = read_seam ? span_low[CODE_W-1:1] : read_word;
  assign read_accepted = table_port.read_valid && table_port.read_ready;
  assign read_taken = table_port.read_data_valid && read_outstanding != '0;
  assign old_push = read_taken && !seam_response;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      read_seam <= 1'b0;
    end else if (begin_build) begin
      read_seam <= 1'b1;
    end else if (read_accepted) begin
      read_seam <= 1'b0;
    end
  end

  ost_build_walk #(
      .WIDTH(ADDR_W)
  ) u_read_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (abort),
      .start       (begin_build),
      .start_active(ctrl.mode != ost_pkg::MODE_ABSOLUTE),
      .step        (read_accepted && !read_seam),
      .active      (read_active),
      .index       (read_word)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || abort || begin_build) begin
      read_outstanding <= '0;
    end else if (read_accepted && !read_taken) begin
      read_outstanding <= read_outstanding + READ_COUNT_W'(1);
    end else if (read_taken && !read_accepted) begin
      read_outstanding <= read_outstanding - READ_COUNT_W'(1);
    end
  end

  ost_solve_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(READ_DEPTH)
  ) u_old_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort || begin_build),
      .push     (old_push),
      .push_data(table_port.read_data),
      .pop      (old_pop),
      .head     (old_head),
      .empty    (old_empty),
      .count    (read_stored)
  );

  // current entry at the low seam
  logic [ENTRY_W-1:0] seam_old;
  logic seam_old_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || begin_build) begin
      seam_response  <= 1'b1;
      seam_old_valid <= 1'b0;
    end else if (read_taken && seam_response) begin
      seam_response  <= 1'b0;
      seam_old_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_taken && seam_response) begin
      seam_old <= span_low[0] ? table_port.read_data[DATA_W-1:ENTRY_W]
          : table_port.read_data[ENTRY_W-1:0];
    end
  end

  // entry walk over every code, after one seam token for n(k_lo)
  logic seam_issued;
  logic seam_ready;
  logic walk_active;
  logic [CODE_W-1:0] walk_code;
  logic [CREDIT_W-1:0] credit;
  logic credit_free;
  logic walk_needs_match;
  logic walk_needs_seam;
  logic walk_issue;
  logic seam_issue;
  logic signed [LEVEL_W-1:0] held_level;
  logic written_word;
  token_e walk_kind;

  assign credit_free = credit < CREDIT_W'(2 * WRITE_DEPTH);
  assign seam_issue  = active && !absolute_mode && !seam_issued && match.valid;

  always_comb begin
    if (walk_code < span_low) begin
      walk_kind = TOKEN_BELOW;
    end else if (walk_code == span_low) begin
      walk_kind = TOKEN_LOW_EDGE;
    end else if (walk_code <= span_high) begin
      walk_kind = TOKEN_SPAN;
    end else begin
      walk_kind = TOKEN_ABOVE;
    end
  end

  assign walk_needs_match = walk_kind == TOKEN_SPAN;
  assign walk_needs_seam  = walk_kind == TOKEN_BELOW || walk_kind == TOKEN_LOW_EDGE;
  // In absolute mode entry k takes level k+1, and the last entry none.
  always_comb begin
    if (absolute_mode) begin
      walk_issue  = walk_active && credit_free && (walk_code == '1 || match.valid);
      match.ready = curve_taking || (walk_issue && walk_code != '1);
    end else begin
      walk_issue = walk_active && !old_empty && credit_free
          && (!walk_needs_seam || seam_ready) && (!walk_needs_match || match.valid);
      match.ready = curve_taking || seam_issue || (walk_issue && walk_needs_match);
    end
  end

  assign old_pop = walk_issue && !absolute_mode && walk_code[0];

  always_ff @(posedge clk) begin
    if (!rst_n || abort || begin_build) begin
      seam_issued <= 1'b0;
    end else if (seam_issue) begin
      seam_issued <= 1'b1;
    end
  end

  ost_build_walk #(
      .WIDTH(CODE_W)
  ) u_entry_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (abort),
      .start       (begin_build),
      .start_active(1'b1),
      .step        (walk_issue),
      .active      (walk_active),
      .index       (walk_code)
  );

  // entries between the walk and the written words
  always_ff @(posedge clk) begin
    if (!rst_n || abort || begin_build) begin
      credit <= '0;
    end else if (walk_issue && !written_word) begin
      credit <= credit + CREDIT_W'(1);
    end else if (written_word && !walk_issue) begin
      credit <= credit - CREDIT_W'(2);
    end else if (written_word && walk_issue) begin
      credit <= credit - CREDIT_W'(1);
    end
  end

  // issue register
  logic p0_valid;
  token_e p0_kind;
  logic [CODE_W-1:0] p0_code;
  logic [ENTRY_W-1:0] p0_old;
  logic [CODE_W-1:0] p0_bin;
  logic [FRACTION_W-1:0] p0_fraction;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      p0_valid <= 1'b0;
    end else begin
      p0_valid <= seam_issue || (walk_issue && !absolute_mode);
    end
  end

  always_ff @(posedge clk) begin
    if (seam_issue) begin
      p0_kind <= TOKEN_SEAM;
    end else begin
      p0_kind <= walk_kind;
    end
    p0_code <= walk_code;
    p0_old <= walk_code[0] ? old_head[DATA_W-1:ENTRY_W] : old_head[ENTRY_W-1:0];
    p0_bin <= match.reference_bin;
    p0_fraction <= match.fraction;
  end

  // absolute entries: n(k) = clamp(floor((Lf(k) + Lf(k+1) + 1088) / 128), 0, 65535), with a
  // level of nominal width added past either end
  logic level_valid;
  logic level_first;
  logic level_final;
  logic level_in_span;
  logic [CODE_W-1:0] level_code;
  logic signed [LEVEL_W-1:0] level_lower;
  logic signed [LEVEL_W-1:0] level_upper;

  always_ff @(posedge clk) begin
    if (walk_issue && absolute_mode && walk_code != '1) begin
      held_level <= match.level;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      level_valid <= 1'b0;
    end else begin
      level_valid <= walk_issue && absolute_mode;
    end
  end

  always_ff @(posedge clk) begin
    level_first <= walk_code == '0;
    level_final <= walk_code == '1;
    level_in_span <= walk_kind == TOKEN_LOW_EDGE || walk_kind == TOKEN_SPAN;
    level_code <= walk_code;
    level_lower <= held_level;
    level_upper <= match.level;
  end

  logic centre_valid;
  logic centre_in_span;
  logic [CODE_W-1:0] centre_code;
  // verilator lint_off UNUSEDSIGNAL
  // the floor division by 128 drops the low bits
  logic signed [CENTRE_W-1:0] centre_sum;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [CENTRE_W-CENTRE_SHIFT-1:0] centre_entry;
  logic signed [CENTRE_W-1:0] centre_first;
  logic signed [CENTRE_W-1:0] centre_second;
  logic signed [CENTRE_W-1:0] centre_offset;

  assign centre_sum = centre_first + centre_second + centre_offset;

  always_comb begin
    centre_first  = CENTRE_W'(level_first ? level_upper : level_lower);
    centre_second = CENTRE_W'(level_final ? level_lower : level_upper);
    if (level_first) begin
      centre_offset = CENTRE_OFFSET - LEVEL_UNIT;
    end else if (level_final) begin
      centre_offset = CENTRE_OFFSET + LEVEL_UNIT;
    end else begin
      centre_offset = CENTRE_OFFSET;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      centre_valid <= 1'b0;
    end else begin
      centre_valid <= level_valid;
    end
  end

  always_ff @(posedge clk) begin
    centre_in_span <= level_in_span;
    centre_code <= level_code;
    centre_entry <= centre_sum[CENTRE_W-1:CENTRE_SHIFT];
  end

  logic [ENTRY_W-1:0] absolute_entry;

  always_comb begin
    if (centre_entry < 0) begin
      absolute_entry = '0;
    end else if (centre_entry > (CENTRE_W - CENTRE_SHIFT)'(ENTRY_MAX)) begin
      absolute_entry = '1;
    end else begin
      absolute_entry = ENTRY_W'(centre_entry);
    end
  end

  // curve lookup and n(k)
  logic p5_valid;
  token_e p5_kind;
  logic [CODE_W-1:0] p5_code;
  logic [ENTRY_W-1:0] p5_old;
  logic [ENTRY_W-1:0] p5_new;
  logic [TAG_W-1:0] p5_tag;

  ost_build_entry #(
      .CODE_W(CODE_W),
      .TAG_W (TAG_W)
  ) u_entry (
      .clk        (clk),
      .rst_n      (rst_n),
      .abort      (abort),
      .curve_valid(ctrl.curve_valid),
      .in_valid   (p0_valid),
      .in_bin     (p0_bin),
      .in_fraction(p0_fraction),
      .in_tag     ({p0_kind, p0_code, p0_old}),
      .curve_write(curve_write),
      .curve_addr (curve_addr),
      .curve_even (curve_even),
      .curve_odd  (curve_odd),
      .out_valid  (p5_valid),
      .out_entry  (p5_new),
      .out_tag    (p5_tag)
  );

  assign {p5_kind, p5_code, p5_old} = p5_tag;

  // seam shifts and carried-over entries
  logic [ENTRY_W-1:0] seam_new;
  logic seam_new_valid;
  logic signed [SUM_W-1:0] shift_low;
  logic [ENTRY_W-1:0] high_entry;
  logic [ENTRY_W-1:0] high_old;
  logic signed [SUM_W-1:0] carried_sum;
  logic [ENTRY_W-1:0] carried;
  logic [ENTRY_W-1:0] merged;
  logic is_entry;

  assign is_entry = p5_valid && p5_kind != TOKEN_SEAM;

  // The shift above the span is summed here from its two terms, to keep a subtract off the loop
  // from one entry to the next.
  assign carried_sum = p5_kind == TOKEN_ABOVE
      ? SUM_W'(p5_old) + SUM_W'(high_entry) + ~SUM_W'(high_old) + SUM_W'(1)
      : SUM_W'(p5_old) + shift_low;

  always_comb begin
    if (carried_sum < 0) begin
      carried = '0;
    end else if (carried_sum > ENTRY_MAX) begin
      carried = '1;
    end else begin
      carried = ENTRY_W'(carried_sum);
    end
    case (p5_kind)
      TOKEN_BELOW, TOKEN_ABOVE: merged = carried;
      TOKEN_LOW_EDGE: merged = seam_new;
      default: merged = p5_new;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort || begin_build) begin
      seam_new_valid <= 1'b0;
    end else if (p5_valid && p5_kind == TOKEN_SEAM) begin
      seam_new_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (p5_valid && p5_kind == TOKEN_SEAM) begin
      seam_new <= p5_new;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort || begin_build) begin
      seam_ready <= 1'b0;
    end else if (seam_new_valid && seam_old_valid) begin
      seam_ready <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (seam_new_valid && seam_old_valid && !seam_ready) begin
      shift_low <= SUM_W'(seam_new) - SUM_W'(seam_old);
    end
    if (is_entry && p5_code == span_high) begin
      high_entry <= merged;
      high_old   <= p5_old;
    end
  end

  logic m_valid;
  logic [CODE_W-1:0] m_code;
  logic m_in_span;
  logic [ENTRY_W-1:0] m_entry;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      m_valid   <= 1'b0;
      m_in_span <= 1'b0;
    end else if (absolute_mode) begin
      m_valid   <= centre_valid;
      m_in_span <= centre_in_span;
    end else begin
      m_valid   <= is_entry;
      m_in_span <= p5_kind == TOKEN_LOW_EDGE || p5_kind == TOKEN_SPAN;
    end
  end

  always_ff @(posedge clk) begin
    m_code  <= absolute_mode ? centre_code : p5_code;
    m_entry <= absolute_mode ? absolute_entry : merged;
  end

  // clamp bound
  logic r_valid;
  logic [CODE_W-1:0] r_code;
  logic r_in_span;
  logic [ENTRY_W-1:0] r_entry;
  logic [ENTRY_W:0] r_entry_raised;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      r_valid   <= 1'b0;
      r_in_span <= 1'b0;
    end else begin
      r_valid   <= m_valid;
      r_in_span <= m_in_span;
    end
  end

  always_ff @(posedge clk) begin
    r_code <= m_code;
    r_entry <= m_entry;
    r_entry_raised <= (ENTRY_W + 1)'(m_entry) + (ENTRY_W + 1)'(limit_clamp);
  end

  // monotonic clamp
  logic [ENTRY_W-1:0] previous_entry;
  logic [ENTRY_W-1:0] clamped;
  logic non_monotonic;
  logic step_refused;

  always_comb begin
    step_refused = 1'b0;
    if (r_code == '0 || r_entry >= previous_entry) begin
      clamped = r_entry;
    end else if ((ENTRY_W + 1)'(previous_entry) <= r_entry_raised) begin
      clamped = previous_entry;
    end else begin
      clamped = r_entry;
      step_refused = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort || begin_build) begin
      non_monotonic <= 1'b0;
    end else if (r_valid && step_refused) begin
      non_monotonic <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      previous_entry <= clamped;
    end
  end

  logic c_valid;
  logic [CODE_W-1:0] c_code;
  logic c_in_span;
  logic [ENTRY_W-1:0] c_entry;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      c_valid   <= 1'b0;
      c_in_span <= 1'b0;
    end else begin
      c_valid   <= r_valid;
      c_in_span <= r_in_span;
    end
  end

  always_ff @(posedge clk) begin
    c_code  <= r_code;
    c_entry <= clamped;
  end

  // integral nonlinearity inside the span
  logic signed [SUM_W-1:0] ideal_entry;
  logic signed [SUM_W-1:0] deviation;
  logic signed [SUM_W-1:0] limit_inl_wide;
  logic inl_exceeded;

  assign ideal_entry = SUM_W'({c_code, 4'b0000});
  assign deviation = SUM_W'(c_entry) - ideal_entry;
  assign limit_inl_wide = SUM_W'(limit_inl);

  always_ff @(posedge clk) begin
    if (!rst_n || abort || begin_build) begin
      inl_exceeded <= 1'b0;
    end else if (c_valid && c_in_span && (deviation > limit_inl_wide || -deviation > limit_inl_wide))
        begin
      inl_exceeded <= 1'b1;
    end
  end

  // pairs of entries into the spare
  logic [ENTRY_W-1:0] even_entry;
  logic pair_push;
  logic write_empty;
  logic [DATA_W-1:0] write_head;
  // verilator lint_off UNUSEDSIGNAL
  // occupancy is read by the bound checker only
  logic [WRITE_COUNT_W-1:0] write_count;
  // verilator lint_on UNUSEDSIGNAL
  logic write_gap;
  logic [ADDR_W-1:0] write_word;
  logic last_written;

  assign pair_push = c_valid && c_code[0];

  always_ff @(posedge clk) begin
    if (c_valid && !c_code[0]) begin
      even_entry <= c_entry;
    end
  end

  ost_solve_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(WRITE_DEPTH)
  ) u_write_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort || begin_build),
      .push     (pair_push),
      .push_data({c_entry, even_entry}),
      .pop      (written_word),
      .head     (write_head),
      .empty    (write_empty),
      .count    (write_count)
  );

  assign table_port.write_valid = active && !write_empty && !write_gap;
  assign table_port.write_addr = write_word;
  assign table_port.write_data = write_head;
  assign written_word = table_port.write_valid && table_port.write_ready;
  assign last_written = written_word && write_word == '1;

  // a cycle between writes leaves the host copy free for reads
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      write_gap  <= 1'b0;
      write_word <= '0;
    end else if (begin_build) begin
      write_gap  <= 1'b0;
      write_word <= '0;
    end else begin
      write_gap <= written_word;
      if (written_word) begin
        write_word <= write_word + ADDR_W'(1);
      end
    end
  end

  // completion
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      active <= 1'b0;
      ctrl.done <= 1'b0;
      ctrl.result <= RESULT_OK;
    end else begin
      ctrl.done <= last_written;
      if (begin_build) begin
        active <= 1'b1;
      end else if (last_written) begin
        active <= 1'b0;
        if (non_monotonic) begin
          ctrl.result <= RESULT_NON_MONOTONIC;
        end else if (inl_exceeded) begin
          ctrl.result <= RESULT_INL_LIMIT;
        end else begin
          ctrl.result <= RESULT_OK;
        end
      end
    end
  end

  assign ctrl.busy = active || curve_active;

endmodule
