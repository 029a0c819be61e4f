`ifdef PROOF_LAG
`define ACC_IN_W (2 * ost_skew_pkg::STAT_W)
`define ACC_W ost_skew_pkg::LAG_ACC_W
`define ACC_PARTS 3
`define ACC_RANGE -64'd4192256, 64'd4194304, -64'd4192256, 64'd4194304
`define ACC_TOP(n, odd) ((n) << 22)
`define ACC_BOTTOM(n, odd) (((n) << 11) - ((n) << 22))
`elsif PROOF_SUM
`define ACC_IN_W (ost_skew_pkg::STAT_W + 1)
`define ACC_W ost_skew_pkg::SUM_ACC_W
`define ACC_PARTS 2
`define ACC_RANGE -64'd2048, 64'd2047, -64'd2048, 64'd2047
`define ACC_TOP(n, odd) (((n) << 11) - (n))
`define ACC_BOTTOM(n, odd) (-((n) << 11))
`elsif PROOF_PARITY
`define ACC_IN_W (ost_skew_pkg::STAT_W + 1)
`define ACC_W ost_skew_pkg::SUM_ACC_W
`define ACC_PARTS 2
`define ACC_RANGE -64'd2048, 64'd2047, -64'd2047, 64'd2048
`define ACC_TOP(n, odd) (((n) << 11) - ((n) - (odd)))
`define ACC_BOTTOM(n, odd) ((odd) - ((n) << 11))
`elsif PROOF_SENS
`define ACC_IN_W (2 * ost_skew_pkg::SENS_W + 1)
`define ACC_W ost_skew_pkg::SENS_ACC_W
`define ACC_PARTS 3
`define ACC_RANGE -64'd134184962, 64'd134184962, -64'd134184962, 64'd134184962
`define ACC_TOP(n, odd) (((n) << 27) - ((n) << 15) + ((n) << 1))
`define ACC_BOTTOM(n, odd) (((n) << 15) - ((n) << 27) - ((n) << 1))
`else
`define ACC_IN_W ($clog2(ost_skew_pkg::SLOTS + 1) + 1)
`define ACC_W ost_skew_pkg::CLIP_COUNT_W
`define ACC_PARTS 2
`define ACC_RANGE 64'd0, 64'(ost_skew_pkg::SLOTS), 64'd0, 64'(ost_skew_pkg::SLOTS)
`define ACC_TOP(n, odd) ((n) << $clog2(ost_skew_pkg::SLOTS))
`define ACC_BOTTOM(n, odd) (0)
`endif

module ost_skew_acc_formal
  import ost_skew_pkg::*;
#(
    parameter longint RANGE[4] = '{`ACC_RANGE},
    parameter int unsigned IN_W = `ACC_IN_W,
    parameter int unsigned ACC_W = `ACC_W,
    parameter int unsigned PARTS = `ACC_PARTS,
    // input range of the words of even and of odd index in the block, for the statistic that the
    // accumulator sums at the production size
    parameter longint EVEN_BOTTOM = RANGE[0],
    parameter longint EVEN_TOP = RANGE[1],
    parameter longint ODD_BOTTOM = RANGE[2],
    parameter longint ODD_TOP = RANGE[3],
    parameter int unsigned ADDS_MAX_LOG2 = BLOCK_LOG2_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic add,
    input logic first,
    input logic signed [IN_W-1:0] value
);

  localparam int unsigned REF_W = ACC_W + 4;
  localparam int unsigned COUNT_W = ADDS_MAX_LOG2 + 2;

  logic signed [ACC_W-1:0] total;

  ost_skew_stats_acc #(
      .IN_W (IN_W),
      .ACC_W(ACC_W),
      .PARTS(PARTS)
  ) u_acc (
      .clk  (clk),
      .rst_n(rst_n),
      .add  (add),
      .first(first),
      .value(value),
      .total(total)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // exact sum and count of the inputs since the first
  logic signed [REF_W-1:0] sum_q;
  logic [COUNT_W-1:0] adds_q;
  logic begun_q;
  logic [PARTS-1:0] add_line_q;
  logic [PARTS-1:0] first_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      begun_q <= 1'b0;
      adds_q <= '0;
      sum_q <= '0;
      add_line_q <= '0;
      first_line_q <= '0;
    end else begin
      add_line_q <= {add_line_q[PARTS-2:0], add};
      first_line_q <= {first_line_q[PARTS-2:0], add && first};
      if (add && first) begin
        begun_q <= 1'b1;
        adds_q <= COUNT_W'(1);
        sum_q <= REF_W'(value);
      end else if (add) begin
        adds_q <= adds_q + COUNT_W'(1);
        sum_q <= sum_q + REF_W'(value);
      end
    end
  end

  // a block adds at most 2^24 words, each within the range of its statistic
  logic odd;

  assign odd = !first && adds_q[0];

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (odd) begin
      assume (longint'(value) >= ODD_BOTTOM && longint'(value) <= ODD_TOP);
    end else begin
      assume (longint'(value) >= EVEN_BOTTOM && longint'(value) <= EVEN_TOP);
    end
    if (add && !first) begin
      assume (begun_q && adds_q < COUNT_W'(1) << ADDS_MAX_LOG2);
    end
  end

  // The value held by the parts, with the value bits and carries still on their way up. Each
  // part weighs 2^(its low bit), and the sum is taken modulo 2^ACC_W as the parts are.
  logic [PARTS-1:0][ACC_W-1:0] share;
  logic [ACC_W-1:0] carried;

  for (genvar part = 0; part < PARTS; part++) begin : g_share
    localparam int unsigned LOW = part * ACC_W / PARTS;
    localparam int unsigned NEXT_LOW = (part + 1) * ACC_W / PARTS;

    if (part == 0) begin : g_bottom
      assign share[part] = ACC_W'(u_acc.g_part[part].part_q);
    end else if (part + 1 < PARTS) begin : g_middle
      assign share[part] = ((ACC_W'(u_acc.g_part[part].part_q) +
          ACC_W'(u_acc.g_part[part].g_above.addend_q) +
          ACC_W'(u_acc.g_part[part].g_above.carry_q)) << LOW) +
          (u_acc.g_part[part].g_next.add_flag ?
          ACC_W'($signed(u_acc.g_part[part].g_next.upper)) << NEXT_LOW : '0);
    end else begin : g_top
      assign share[part] = (ACC_W'(u_acc.g_part[part].part_q) +
          ACC_W'(u_acc.g_part[part].g_above.addend_q) +
          ACC_W'(u_acc.g_part[part].g_above.carry_q)) << LOW;
    end
  end

  always_comb begin
    carried = '0;
    for (int part = 0; part < PARTS; part++) begin
      carried += share[part];
    end
  end

  localparam logic signed [REF_W-1:0] SUM_TOP = (REF_W'(1) <<< (ACC_W - 1)) - REF_W'(1);
  localparam logic signed [REF_W-1:0] SUM_BOTTOM = -(REF_W'(1) <<< (ACC_W - 1));

  logic signed [REF_W-1:0] odd_adds;
  logic signed [REF_W-1:0] reach_top;
  logic signed [REF_W-1:0] reach_bottom;

  // the largest and smallest sum of the words added so far, in shifts and adds of the count
  assign odd_adds = REF_W'(adds_q >> 1);
  assign reach_top = `ACC_TOP(REF_W'(adds_q), odd_adds);
  assign reach_bottom = `ACC_BOTTOM(REF_W'(adds_q), odd_adds);

  always_comb begin
    if (rst_n && begun_q) begin
      // the sum fits, and the accumulator holds it once the carries have landed
      assert (sum_q <= SUM_TOP && sum_q >= SUM_BOTTOM);
      if (first_line_q == '0 && add_line_q == '0) begin
        assert (total == ACC_W'(sum_q));
      end

      // induction helpers
      if (first_line_q == '0) begin
        assert (carried == ACC_W'(sum_q));
      end
      assert (adds_q <= COUNT_W'(1) << ADDS_MAX_LOG2);
      assert (sum_q <= reach_top && sum_q >= reach_bottom);
    end
  end

endmodule
