module ost_skew_update_ratio
  import ost_skew_update_pkg::WORD_W, ost_skew_update_pkg::ENTRY_W;
  import ost_skew_update_pkg::DIVISOR_W, ost_skew_update_pkg::DIVIDEND_W;
  import ost_skew_update_pkg::QUOTIENT_W, ost_skew_update_pkg::prefix_add;
#(
    parameter int unsigned TAG_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic in_valid,
    input logic signed [WORD_W-1:0] dividend,
    input logic signed [WORD_W-1:0] divisor,
    input logic [TAG_W-1:0] in_tag,
    input logic flip,
    output logic out_valid,
    output logic signed [ENTRY_W-1:0] quotient,
    output logic [TAG_W-1:0] out_tag
);

  localparam int unsigned SHIFT_W = $clog2(WORD_W + 1);
  localparam int unsigned FLAGS_W = 3;
  localparam logic [QUOTIENT_W-1:0] SATURATED = '1;

  logic [2:0] stage_valid;

  // the top bit of the negation is the dividend's own sign
  // verilator lint_off UNUSEDSIGNAL
  logic [WORD_W:0] negation;
  // verilator lint_on UNUSEDSIGNAL
  logic [WORD_W-1:0] magnitude;
  logic [WORD_W-1:0] base;
  logic negative;
  logic zero;
  logic [TAG_W-1:0] tag_1;

  logic [SHIFT_W-1:0] length;
  logic [SHIFT_W-1:0] shift;
  logic [WORD_W-1:0] magnitude_2;
  logic [WORD_W-1:0] base_2;
  logic negative_2;
  logic zero_2;
  logic [TAG_W-1:0] tag_2;

  logic [WORD_W-1:0] scaled;
  logic [WORD_W-1:0] scaled_base;
  logic negative_3;
  logic zero_3;
  logic [TAG_W-1:0] tag_3;

  logic [DIVIDEND_W-1:0] divide_dividend;
  logic [DIVISOR_W-1:0] divide_divisor;
  logic [FLAGS_W+TAG_W-1:0] divide_tag;
  logic divide_valid;
  logic fraction_valid;
  logic [QUOTIENT_W-1:0] fraction;
  logic [FLAGS_W+TAG_W-1:0] fraction_tag;
  logic [QUOTIENT_W-1:0] unsigned_quotient;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      stage_valid  <= '0;
      divide_valid <= 1'b0;
      out_valid    <= 1'b0;
    end else begin
      stage_valid  <= {stage_valid[1:0], in_valid};
      divide_valid <= stage_valid[2];
      out_valid    <= fraction_valid;
    end
  end

  // magnitude and sign
  assign negation = prefix_add('0, ~{dividend[WORD_W-1], dividend}, 1'b1);

  always_ff @(posedge clk) begin
    magnitude <= dividend[WORD_W-1] ? negation[WORD_W-1:0] : WORD_W'(dividend);
    base <= divisor;
    negative <= dividend[WORD_W-1] ^ flip;
    zero <= divisor[WORD_W-1] || (divisor == '0);
    tag_1 <= in_tag;
  end

  // both operands move right until the divisor fits the divider
  always_comb begin
    length = '0;
    for (int bit_index = 0; bit_index < WORD_W; bit_index++) begin
      if (base[bit_index]) begin
        length = SHIFT_W'(bit_index + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    shift <= (length > SHIFT_W'(DIVISOR_W)) ? length - SHIFT_W'(DIVISOR_W) : '0;
    magnitude_2 <= magnitude;
    base_2 <= base;
    negative_2 <= negative;
    zero_2 <= zero;
    tag_2 <= tag_1;
  end

  always_ff @(posedge clk) begin
    scaled <= magnitude_2 >> shift;
    scaled_base <= base_2 >> shift;
    negative_3 <= negative_2;
    zero_3 <= zero_2;
    tag_3 <= tag_2;
  end

  // a dividend of twice the divisor or more saturates instead of dividing
  always_ff @(posedge clk) begin
    divide_dividend <= scaled[DIVIDEND_W-1:0];
    divide_divisor <= scaled_base[DIVISOR_W-1:0];
    divide_tag <= {negative_3, zero_3, {1'b0, scaled} >= {scaled_base, 1'b0}, tag_3};
  end

  ost_divider #(
      .DIVISOR_W (DIVISOR_W),
      .FRACTION_W(QUOTIENT_W),
      .TAG_W     (FLAGS_W + TAG_W)
  ) u_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (abort),
      .in_valid (divide_valid),
      .dividend (divide_dividend),
      .divisor  (divide_divisor),
      .in_tag   (divide_tag),
      .out_valid(fraction_valid),
      .fraction (fraction),
      .out_tag  (fraction_tag)
  );

  always_comb begin
    unsigned_quotient = fraction;
    if (fraction_tag[TAG_W+1]) begin
      unsigned_quotient = '0;
    end else if (fraction_tag[TAG_W]) begin
      unsigned_quotient = SATURATED;
    end
  end

  always_ff @(posedge clk) begin
    quotient <= fraction_tag[TAG_W+2] ? -ENTRY_W'(unsigned_quotient) : ENTRY_W'(unsigned_quotient);
    out_tag  <= fraction_tag[TAG_W-1:0];
  end

endmodule
