module ost_skew_fir_select (
    input logic clk,
    input logic rst_n,

    input logic word_valid,
    input logic word_boundary,

    ost_skew_commit_if.fir commit,

    output logic word_marker,
    output logic [ost_skew_pkg::GEN_W-1:0] word_generation
);

  import ost_skew_pkg::*;

  localparam int unsigned FENCE_W = $clog2(COMMIT_FENCE + 1);
  localparam int unsigned INDEX_LOW_W = INDEX_W / 2;

  // carry select on the upper half, to fit the cycle
  function automatic logic [INDEX_W-1:0] index_increment(input logic [INDEX_W-1:0] index);
    logic [INDEX_LOW_W-1:0] low;
    logic [INDEX_W-INDEX_LOW_W-1:0] high;
    low  = index[INDEX_LOW_W-1:0] + INDEX_LOW_W'(1);
    high = index[INDEX_W-1:INDEX_LOW_W];
    if (&index[INDEX_LOW_W-1:0]) begin
      high = high + (INDEX_W - INDEX_LOW_W)'(1);
    end
    return {high, low};
  endfunction

  logic [FENCE_W-1:0] fence_left;
  logic word_fenced;
  logic boundary_held;
  logic boundary_hit;
  logic candidate;
  logic select;
  logic [INDEX_W-1:0] word_index;

  // fence, sampled as the word enters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_left  <= '0;
      word_fenced <= 1'b0;
    end else begin
      word_fenced <= fence_left != '0;
      if (select) begin
        fence_left <= FENCE_W'(COMMIT_FENCE);
      end else if (fence_left != '0) begin
        fence_left <= fence_left - FENCE_W'(1);
      end
    end
  end

  // selection, in the cycle after the word is presented. No selection is made in a reset cycle,
  // since the word it would mark never leaves.
  assign candidate = word_valid && commit.armed && !word_fenced && rst_n;
  assign boundary_hit = word_boundary || boundary_held;

  always_comb begin
    if (commit.policy_boundary) begin
      select = candidate && (boundary_hit || commit.timeout_expired);
    end else begin
      select = candidate;
    end
  end

  assign commit.select = select;
  assign commit.select_by_timeout = select && commit.policy_boundary && !boundary_hit;
  assign commit.select_index = word_index;

  // a pulse in a gap or on a fenced word selects the next candidate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boundary_held <= 1'b0;
    end else if (!commit.armed || select) begin
      boundary_held <= 1'b0;
    end else if (word_boundary && (!word_valid || word_fenced)) begin
      boundary_held <= 1'b1;
    end
  end

  // index of the word in the input register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_index <= '0;
    end else if (word_valid) begin
      word_index <= index_increment(word_index);
    end
  end

  assign word_marker = select;
  assign word_generation = commit.generation + GEN_W'(select);

endmodule
