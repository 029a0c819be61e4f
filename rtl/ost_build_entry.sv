module ost_build_entry
  import ost_pkg::ENTRY_W, ost_pkg::CURVE_W, ost_pkg::FRACTION_W;
#(
    parameter int unsigned CODE_W = ost_pkg::CODE_W,
    parameter int unsigned TAG_W  = 1
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic curve_valid,

    // reference bin and fraction of one code
    input logic in_valid,
    input logic [CODE_W-1:0] in_bin,
    input logic [FRACTION_W-1:0] in_fraction,
    input logic [TAG_W-1:0] in_tag,

    // a pair of curve levels from the curve pass
    input logic curve_write,
    input logic [CODE_W-2:0] curve_addr,
    input logic [CURVE_W-1:0] curve_even,
    input logic [CURVE_W-1:0] curve_odd,

    // n(k), five cycles later
    output logic out_valid,
    output logic [ENTRY_W-1:0] out_entry,
    output logic [TAG_W-1:0] out_tag
);

  localparam int unsigned ADDR_W = CODE_W - 1;
  localparam int unsigned WORDS = 2 ** ADDR_W;
  localparam int unsigned WIDTH_W = CURVE_W - 1;
  localparam int unsigned LEVEL_W = CURVE_W + 2;
  localparam int unsigned SUM_W = ENTRY_W + 2;
  localparam int unsigned LOW_PART_W = 8;
  localparam int unsigned HIGH_PART_W = WIDTH_W - LOW_PART_W;
  localparam int unsigned PRODUCT_W = FRACTION_W + WIDTH_W;
  localparam logic signed [CURVE_W-1:0] LEVEL_STEP = CURVE_W'(32);
  localparam logic signed [CURVE_W-1:0] LEVEL_HALF_STEP = CURVE_W'(16);
  localparam logic signed [SUM_W-1:0] ENTRY_MAX = SUM_W'(2 ** ENTRY_W - 1);

  // common curve memories, even and odd j
  logic [ ADDR_W-1:0] even_addr;
  logic [ ADDR_W-1:0] odd_addr;
  logic [CURVE_W-1:0] even_level;
  logic [CURVE_W-1:0] odd_level;

  assign even_addr = ADDR_W'((CODE_W'(in_bin) + CODE_W'(1)) >> 1);
  assign odd_addr  = in_bin[CODE_W-1:1];

  // the curve pass and the lookups never run together
  ost_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(CURVE_W)
  ) u_curve_even (
      .clk   (clk),
      .enable(in_valid || curve_write),
      .write (curve_write),
      .addr  (curve_write ? curve_addr : even_addr),
      .wdata (curve_even),
      .rdata (even_level)
  );

  ost_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(CURVE_W)
  ) u_curve_odd (
      .clk   (clk),
      .enable(in_valid || curve_write),
      .write (curve_write),
      .addr  (curve_write ? curve_addr : odd_addr),
      .wdata (curve_odd),
      .rdata (odd_level)
  );

  // stage 1: levels of bin j and its width
  logic p1_valid;
  logic [TAG_W-1:0] p1_tag;
  logic [CODE_W-1:0] p1_bin;
  logic [FRACTION_W-1:0] p1_fraction;
  logic signed [CURVE_W-1:0] level_low;
  logic signed [CURVE_W-1:0] level_high;
  logic signed [CURVE_W:0] level_difference;
  logic [WIDTH_W-1:0] level_width;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    p1_tag <= in_tag;
    p1_bin <= in_bin;
    p1_fraction <= in_fraction;
  end

  always_comb begin
    if (curve_valid) begin
      level_low  = p1_bin[0] ? odd_level : even_level;
      level_high = p1_bin[0] ? even_level : odd_level;
    end else begin
      level_low  = signed'(CURVE_W'({p1_bin, 5'b00000})) - LEVEL_HALF_STEP;
      level_high = signed'(CURVE_W'({p1_bin, 5'b00000})) + LEVEL_HALF_STEP;
    end
    level_difference = (CURVE_W + 1)'(level_high) - (CURVE_W + 1)'(level_low);
    if (p1_bin == '1) begin
      level_width = WIDTH_W'(LEVEL_STEP);
    end else if (level_difference < 0) begin
      level_width = '0;
    end else if (level_difference > signed'((CURVE_W + 1)'(2 ** WIDTH_W - 1))) begin
      level_width = '1;
    end else begin
      level_width = WIDTH_W'(level_difference);
    end
  end

  // stage 2: partial products of f * W
  logic p2_valid;
  logic [TAG_W-1:0] p2_tag;
  logic signed [LEVEL_W-1:0] p2_level;
  logic [FRACTION_W-1:0] p2_fraction;
  logic [WIDTH_W-1:0] p2_width;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= p1_valid;
    end
  end

  // the rounding offset is folded into the level here
  always_ff @(posedge clk) begin
    p2_tag <= p1_tag;
    p2_level <= LEVEL_W'(level_low) + LEVEL_W'(1);
    p2_fraction <= p1_fraction;
    p2_width <= level_width;
  end

  logic p3_valid;
  logic [TAG_W-1:0] p3_tag;
  logic signed [LEVEL_W-1:0] p3_level;
  logic [FRACTION_W+LOW_PART_W-1:0] p3_low_product;
  logic [FRACTION_W+HIGH_PART_W-1:0] p3_high_product;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      p3_valid <= 1'b0;
    end else begin
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    p3_tag <= p2_tag;
    p3_level <= p2_level;
    p3_low_product <= (FRACTION_W + LOW_PART_W)'(p2_fraction)
        * (FRACTION_W + LOW_PART_W)'(p2_width[LOW_PART_W-1:0]);
    p3_high_product <= (FRACTION_W + HIGH_PART_W)'(p2_fraction)
        * (FRACTION_W + HIGH_PART_W)'(p2_width[WIDTH_W-1:LOW_PART_W]);
  end

  // stage 3: product sum, floor(f * W / 2^20)
  logic p4_valid;
  logic [TAG_W-1:0] p4_tag;
  logic signed [LEVEL_W-1:0] p4_level;
  logic [WIDTH_W-1:0] p4_offset;
  // verilator lint_off UNUSEDSIGNAL
  // the floor division by 2^20 drops the low bits
  logic [PRODUCT_W-1:0] product;
  // verilator lint_on UNUSEDSIGNAL

  assign product = PRODUCT_W'(p3_low_product) + (PRODUCT_W'(p3_high_product) << LOW_PART_W);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      p4_valid <= 1'b0;
    end else begin
      p4_valid <= p3_valid;
    end
  end

  always_ff @(posedge clk) begin
    p4_tag <= p3_tag;
    p4_level <= p3_level;
    p4_offset <= product[PRODUCT_W-1:FRACTION_W];
  end

  // stage 4: v + 1, halved and clamped to an entry
  logic signed [LEVEL_W-1:0] level_sum;
  logic signed [LEVEL_W-1:0] level_half;
  logic [ENTRY_W-1:0] new_entry;

  assign level_sum  = p4_level + signed'(LEVEL_W'(p4_offset));
  assign level_half = level_sum >>> 1;

  always_comb begin
    if (level_half < 0) begin
      new_entry = '0;
    end else if (level_half > LEVEL_W'(ENTRY_MAX)) begin
      new_entry = '1;
    end else begin
      new_entry = ENTRY_W'(level_half);
    end
  end


  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= p4_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_tag   <= p4_tag;
    out_entry <= new_entry;
  end

endmodule
