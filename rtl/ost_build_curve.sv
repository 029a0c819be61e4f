module ost_build_curve
  import ost_pkg::CURVE_W, ost_pkg::LEVEL_W;
#(
    parameter int unsigned CODE_W = ost_pkg::CODE_W
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic clear,

    // reference levels Lf(j), j = 1 to CODES-1
    input logic level_valid,
    input logic [CODE_W-1:0] level_code,
    input logic [LEVEL_W-1:0] level,
    input logic level_last,
    output logic taking,
    output logic active,

    // T(2m) and T(2m+1) into the two curve memories
    output logic write,
    output logic [CODE_W-2:0] write_addr,
    output logic [CURVE_W-1:0] write_even,
    output logic [CURVE_W-1:0] write_odd,
    output logic curve_valid,
    output logic done
);

  localparam int unsigned LEVEL_FRAC_W = 10;
  localparam int unsigned CURVE_FRAC_W = 5;
  localparam int unsigned CURVE_SHIFT = LEVEL_FRAC_W - CURVE_FRAC_W;
  localparam logic [LEVEL_W-1:0] CURVE_OFFSET = LEVEL_W'(
      2 ** (CURVE_SHIFT - 1) + 2 ** (LEVEL_FRAC_W - 1));
  localparam logic [CURVE_W-1:0] CURVE_FIRST = -CURVE_W'(2 ** (CURVE_FRAC_W - 1));

  // T(j) = floor((Lf(j) + 16) / 32) + 16 = floor((Lf(j) + 528) / 32)
  logic beat;
  logic beat_valid;
  logic [CODE_W-1:0] beat_code;
  logic [LEVEL_W-1:0] beat_level;
  logic point_valid;
  logic [CODE_W-1:0] point_code;
  logic [CURVE_W-1:0] point_level;
  logic [CURVE_W-1:0] even_point;
  logic last_write;
  // verilator lint_off UNUSEDSIGNAL
  // the rounding drops the low bits
  logic [LEVEL_W-1:0] rounded_level;
  // verilator lint_on UNUSEDSIGNAL

  assign beat = taking && level_valid;
  assign rounded_level = beat_level + CURVE_OFFSET;
  assign write = point_valid && point_code[0];
  assign write_addr = point_code[CODE_W-1:1];
  assign write_even = even_point;
  assign write_odd = point_level;
  assign last_write = write && point_code == '1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      taking <= 1'b0;
      beat_valid <= 1'b0;
      point_valid <= 1'b0;
      done <= 1'b0;
    end else begin
      beat_valid <= beat;
      point_valid <= beat_valid;
      done <= last_write;
      if (start) begin
        active <= 1'b1;
        taking <= 1'b1;
      end else begin
        if (beat && level_last) begin
          taking <= 1'b0;
        end
        if (last_write) begin
          active <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    beat_code   <= level_code;
    beat_level  <= level;
    point_code  <= beat_code;
    point_level <= CURVE_W'(rounded_level[LEVEL_W-1:CURVE_SHIFT]);
  end

  // T(0) pairs with the first level
  always_ff @(posedge clk) begin
    if (start) begin
      even_point <= CURVE_FIRST;
    end else if (point_valid && !point_code[0]) begin
      even_point <= point_level;
    end
  end

  // invalid from the start of the pass to its last pair
  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      curve_valid <= 1'b0;
    end else if (last_write) begin
      curve_valid <= 1'b1;
    end
  end

endmodule
