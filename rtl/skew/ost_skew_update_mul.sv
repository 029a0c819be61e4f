module ost_skew_update_mul #(
    parameter int unsigned TAG_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic signed [31:0] a,
    input logic signed [31:0] b,
    input logic [TAG_W-1:0] in_tag,
    output logic out_valid,
    output logic signed [63:0] product,
    output logic [TAG_W-1:0] out_tag
);

  localparam int unsigned STAGES = 7;

  logic [STAGES-1:0] stage_valid;
  logic [TAG_W-1:0] stage_tag[STAGES];

  // 8 x 8 pieces, each byte taken as a signed 9-bit value so that the top byte keeps its sign
  logic signed [8:0] a_byte[4];
  logic signed [8:0] b_byte[4];
  logic signed [8:0] a_held[4];
  logic signed [8:0] b_held[4];
  logic signed [13:0] piece_low[4][4];
  logic signed [13:0] piece_high[4][4];
  logic signed [17:0] piece[4][4];
  logic signed [25:0] half_row[4][2];
  logic signed [41:0] row[4];
  logic signed [49:0] pair[2];

  // the wide sums, each through a parallel-prefix carry network
  localparam int unsigned SUM_W = 48;
  logic [SUM_W-1:0] row_sum[4];
  logic [SUM_W-1:0] pair_sum[2];
  logic [SUM_W-1:0] product_sum;

  function automatic logic [SUM_W-1:0] prefix_add(logic [SUM_W-1:0] x, logic [SUM_W-1:0] y);
    logic [SUM_W-1:0] group_generate;
    logic [SUM_W-1:0] group_propagate;
    group_generate  = x & y;
    group_propagate = x ^ y;
    for (int span = 1; span < SUM_W; span = span * 2) begin
      for (int bit_index = SUM_W - 1; bit_index >= span; bit_index--) begin
        group_generate[bit_index] = group_generate[bit_index]
            | (group_propagate[bit_index] & group_generate[bit_index-span]);
        group_propagate[bit_index] = group_propagate[bit_index] & group_propagate[bit_index-span];
      end
    end
    return (x ^ y) ^ {group_generate[SUM_W-2:0], 1'b0};
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[0] <= in_tag;
    for (int stage = 1; stage < STAGES; stage++) begin
      stage_tag[stage] <= stage_tag[stage-1];
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_byte
    if (i == 3) begin : g_top
      assign a_byte[i] = {a[8*i+7], a[8*i+:8]};
      assign b_byte[i] = {b[8*i+7], b[8*i+:8]};
    end else begin : g_low
      assign a_byte[i] = {1'b0, a[8*i+:8]};
      assign b_byte[i] = {1'b0, b[8*i+:8]};
    end
  end

  always_ff @(posedge clk) begin
    a_held <= a_byte;
    b_held <= b_byte;
  end

  // Each piece is formed as two 9 x 5 products in one stage and summed in the next. Every operand
  // flop drives a whole row of products (synthesis merges copies of it), and a full 9 x 9 product
  // behind that fan-out does not fit the cycle.
  always_ff @(posedge clk) begin
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        piece_low[i][j]  <= a_held[i] * $signed({1'b0, b_held[j][3:0]});
        piece_high[i][j] <= a_held[i] * $signed(b_held[j][8:4]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        piece[i][j] <= 18'(piece_low[i][j]) + (18'(piece_high[i][j]) <<< 4);
      end
    end
  end

  // each byte of a times b, in halves first
  always_ff @(posedge clk) begin
    for (int i = 0; i < 4; i++) begin
      half_row[i][0] <= 26'(piece[i][0]) + (26'(piece[i][1]) <<< 8);
      half_row[i][1] <= 26'(piece[i][2]) + (26'(piece[i][3]) <<< 8);
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_row
    assign row_sum[i] = prefix_add(SUM_W'($signed(half_row[i][0][25:16])), SUM_W'(half_row[i][1]));
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 4; i++) begin
      row[i] <= {row_sum[i][25:0], half_row[i][0][15:0]};
    end
  end

  // pairs of rows, the low byte passing straight through
  for (genvar k = 0; k < 2; k++) begin : g_pair
    assign pair_sum[k] = prefix_add(SUM_W'($signed(row[2*k][41:8])), SUM_W'(row[2*k+1]));
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      pair[k] <= {pair_sum[k][41:0], row[2*k][7:0]};
    end
  end

  // the product, the low 16 bits passing straight through
  assign product_sum = prefix_add(SUM_W'($signed(pair[0][49:16])), pair[1][47:0]);

  always_ff @(posedge clk) begin
    product <= {product_sum, pair[0][15:0]};
  end

  assign out_valid = stage_valid[STAGES-1];
  assign out_tag   = stage_tag[STAGES-1];

endmodule
