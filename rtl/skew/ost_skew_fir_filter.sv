module ost_skew_fir_filter #(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS,
    parameter int unsigned HALF_TAPS = ost_skew_pkg::HALF_TAPS,
    parameter int unsigned D_SUM_W = 32,
    parameter int unsigned E_SUM_W = 28,
    parameter int unsigned D_W = 19,
    parameter int unsigned E_W = 15
) (
    input logic clk,

    input logic [SLOTS-1:0][ost_skew_pkg::SAMPLE_W-1:0] previous_word,
    input logic [SLOTS-1:0][ost_skew_pkg::SAMPLE_W-1:0] current_word,
    input logic [SLOTS-1:0][ost_skew_pkg::SAMPLE_W-1:0] next_word,
    input logic previous_valid,
    input logic next_valid,
    input logic bypass,

    output logic [SLOTS-1:0][D_W-1:0] d_term,
    output logic [SLOTS-1:0][E_W-1:0] e_term
);

  import ost_skew_pkg::*;

  import ost_skew_coef_pkg::D_COEF;
  import ost_skew_coef_pkg::E_COEF;
  import ost_skew_coef_pkg::MAX_HALF_TAPS;
  import ost_skew_coef_pkg::COEF_FRAC_W;

  localparam int unsigned TAPS = 2 * HALF_TAPS + 1;
  localparam int unsigned SPAN = SLOTS + 2 * HALF_TAPS;
  localparam int unsigned PRE_W = SAMPLE_W + 1;
  localparam int unsigned LEVELS = 3;

  // D pairs are summed two at a time, E taps four at a time and then in pairs
  localparam int unsigned D_FAN = 2;
  localparam int unsigned D_FIRST = (HALF_TAPS + D_FAN - 1) / D_FAN;
  localparam int unsigned D_SECOND = (D_FIRST + D_FAN - 1) / D_FAN;
  localparam int unsigned E_TAP_FAN = 3;
  localparam int unsigned E_FAN = 2;
  localparam int unsigned E_FIRST = (TAPS + E_TAP_FAN - 1) / E_TAP_FAN;
  localparam int unsigned E_SECOND = (E_FIRST + E_FAN - 1) / E_FAN;
  localparam int unsigned E_THIRD = (E_SECOND + E_FAN - 1) / E_FAN;

  localparam logic signed [D_SUM_W:0] D_ROUND = (D_SUM_W + 1)'(1) <<< (COEF_FRAC_W - 1);
  localparam logic signed [E_SUM_W:0] E_ROUND = (E_SUM_W + 1)'(1) <<< (COEF_FRAC_W - 1);

  typedef logic signed [SAMPLE_W-1:0] centred_t;
  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [D_SUM_W-1:0] d_sum_t;
  typedef logic signed [E_SUM_W-1:0] e_sum_t;
  typedef logic signed [D_SUM_W:0] d_total_t;
  typedef logic signed [E_SUM_W:0] e_total_t;

  centred_t span[SPAN];
  logic [SLOTS-1:0] keep;
  logic [LEVELS-1:0][SLOTS-1:0] keep_q;

  pre_t d_pre_next[SLOTS][HALF_TAPS];
  pre_t d_pre[SLOTS][HALF_TAPS];
  d_sum_t d_first_next[SLOTS][D_FIRST];
  d_sum_t d_first[SLOTS][D_FIRST];
  d_sum_t d_second_next[SLOTS][D_SECOND];
  d_sum_t d_second[SLOTS][D_SECOND];
  d_total_t d_total[SLOTS];

  e_sum_t e_first_next[SLOTS][E_FIRST];
  e_sum_t e_first[SLOTS][E_FIRST];
  e_sum_t e_second_next[SLOTS][E_SECOND];
  e_sum_t e_second[SLOTS][E_SECOND];
  e_sum_t e_third_next[SLOTS][E_THIRD];
  e_sum_t e_third[SLOTS][E_THIRD];
  e_total_t e_total[SLOTS];

  // window of the three words, centred on mid-scale
  for (genvar index = 0; index < SPAN; index++) begin : g_span
    if (index < HALF_TAPS) begin : g_previous
      assign span[index] = centred_t'(previous_word[SLOTS-HALF_TAPS+index] ^ MID_SCALE);
    end else if (index < HALF_TAPS + SLOTS) begin : g_current
      assign span[index] = centred_t'(current_word[index-HALF_TAPS] ^ MID_SCALE);
    end else begin : g_next
      assign span[index] = centred_t'(next_word[index-HALF_TAPS-SLOTS] ^ MID_SCALE);
    end
  end

  // gap rule, and no terms for a bypassed word
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_keep
    localparam bit NEEDS_PREVIOUS = slot < HALF_TAPS;
    localparam bit NEEDS_NEXT = slot + HALF_TAPS >= SLOTS;
    assign keep[slot] = !bypass && (!NEEDS_PREVIOUS || previous_valid) &&
        (!NEEDS_NEXT || next_valid);
  end

  always_ff @(posedge clk) begin
    keep_q <= {keep_q[LEVELS-2:0], keep};
  end

  // level 0, D pre-subtract and E taps in threes
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int k = 1; k <= HALF_TAPS; k++) begin
        d_pre_next[slot][k-1] = pre_t'(span[slot+HALF_TAPS-k]) - pre_t'(span[slot+HALF_TAPS+k]);
      end
      for (int group = 0; group < E_FIRST; group++) begin
        e_first_next[slot][group] = '0;
        for (int member = 0; member < E_TAP_FAN; member++) begin
          if (group * E_TAP_FAN + member < TAPS) begin
            e_first_next[slot][group] += e_sum_t'(
                E_COEF[MAX_HALF_TAPS-HALF_TAPS+group*E_TAP_FAN+member]) *
                e_sum_t'(span[slot+2*HALF_TAPS-group*E_TAP_FAN-member]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    d_pre   <= d_pre_next;
    e_first <= e_first_next;
  end

  // level 1, D products in pairs
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int group = 0; group < D_FIRST; group++) begin
        d_first_next[slot][group] = '0;
        for (int member = 0; member < D_FAN; member++) begin
          if (group * D_FAN + member < HALF_TAPS) begin
            d_first_next[slot][group] += d_sum_t'(D_COEF[MAX_HALF_TAPS+group*D_FAN+member+1]) *
                d_sum_t'(d_pre[slot][group*D_FAN+member]);
          end
        end
      end
      for (int group = 0; group < E_SECOND; group++) begin
        e_second_next[slot][group] = '0;
        for (int member = 0; member < E_FAN; member++) begin
          if (group * E_FAN + member < E_FIRST) begin
            e_second_next[slot][group] += e_first[slot][group*E_FAN+member];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    d_first  <= d_first_next;
    e_second <= e_second_next;
  end

  // level 2
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int group = 0; group < D_SECOND; group++) begin
        d_second_next[slot][group] = '0;
        for (int member = 0; member < D_FAN; member++) begin
          if (group * D_FAN + member < D_FIRST) begin
            d_second_next[slot][group] += d_first[slot][group*D_FAN+member];
          end
        end
      end
      for (int group = 0; group < E_THIRD; group++) begin
        e_third_next[slot][group] = '0;
        for (int member = 0; member < E_FAN; member++) begin
          if (group * E_FAN + member < E_SECOND) begin
            e_third_next[slot][group] += e_second[slot][group*E_FAN+member];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    d_second <= d_second_next;
    e_third  <= e_third_next;
  end

  // level 3, last sum with the rounding constant
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      d_total[slot] = D_ROUND;
      for (int group = 0; group < D_SECOND; group++) begin
        d_total[slot] += d_total_t'(d_second[slot][group]);
      end
      e_total[slot] = E_ROUND;
      for (int group = 0; group < E_THIRD; group++) begin
        e_total[slot] += e_total_t'(e_third[slot][group]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (keep_q[LEVELS-1][slot]) begin
        d_term[slot] <= D_W'(d_total[slot] >>> COEF_FRAC_W);
        e_term[slot] <= E_W'(e_total[slot] >>> COEF_FRAC_W);
      end else begin
        d_term[slot] <= '0;
        e_term[slot] <= '0;
      end
    end
  end

endmodule
