module ost_skew_stats_acc #(
    parameter int unsigned IN_W  = 24,
    parameter int unsigned ACC_W = 48,
    parameter int unsigned PARTS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic add,
    input logic first,
    input logic signed [IN_W-1:0] value,
    output logic signed [ACC_W-1:0] total
);

  function automatic int unsigned part_low(input int unsigned part);
    return part * ACC_W / PARTS;
  endfunction

  // bits of the value from the low end of a part up, or its sign alone above the value
  function automatic int unsigned upper_width(input int unsigned part);
    return part_low(part) < IN_W ? IN_W - part_low(part) : 1;
  endfunction

  // Part p adds its bits of the value p cycles after the add, with the carry that part p-1 left
  // in the cycle before, so no carry chain runs across parts. The parts agree PARTS-1 cycles
  // after the last add and hold until the next one.
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    localparam int unsigned LOW = part_low(part);
    localparam int unsigned W = part_low(part + 1) - LOW;
    localparam int unsigned SUM_W = part + 1 < PARTS ? W + 1 : W;

    logic [W-1:0] part_q;
    logic [SUM_W-1:0] sum;

    if (part == 0) begin : g_bottom
      logic [W-1:0] slice;

      assign slice = W'(value);
      assign sum = SUM_W'(part_q) + SUM_W'(slice);

      always_ff @(posedge clk) begin
        if (add) begin
          part_q <= first ? slice : sum[W-1:0];
        end
      end
    end else begin : g_above
      logic [W-1:0] addend_q;
      logic carry_q;

      // The add is folded into the addend and the part is cleared in the cycle of the first add
      // below it, so the carry chain starts at registers and the controls only select at the
      // register.
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          addend_q <= '0;
          carry_q  <= 1'b0;
        end else begin
          addend_q <= g_part[part-1].g_next.add_flag ? W'(g_part[part-1].g_next.upper) : '0;
          carry_q  <= g_part[part-1].g_next.carry;
        end
      end

      assign sum = SUM_W'(part_q) + SUM_W'(addend_q) + SUM_W'(carry_q);

      always_ff @(posedge clk) begin
        if (g_part[part-1].g_next.add_flag && g_part[part-1].g_next.first_flag) begin
          part_q <= '0;
        end else begin
          part_q <= sum[W-1:0];
        end
      end
    end

    // handed to the part above: flags, carry and the value's bits from its low end up
    if (part + 1 < PARTS) begin : g_next
      localparam int unsigned UPPER_W = upper_width(part + 1);

      logic add_flag;
      logic first_flag;
      logic signed [UPPER_W-1:0] upper;
      logic carry;

      if (part == 0) begin : g_ports
        assign add_flag = add;
        assign first_flag = first;
        assign upper = value[IN_W-1-:UPPER_W];
        assign carry = add && !first && sum[W];
      end else begin : g_delayed
        localparam int unsigned BELOW_W = upper_width(part);

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            add_flag   <= 1'b0;
            first_flag <= 1'b0;
          end else begin
            add_flag   <= g_part[part-1].g_next.add_flag;
            first_flag <= g_part[part-1].g_next.first_flag;
          end
        end

        always_ff @(posedge clk) begin
          if (g_part[part-1].g_next.add_flag) begin
            upper <= g_part[part-1].g_next.upper[BELOW_W-1-:UPPER_W];
          end
        end

        // the addend is zero without an add, and the part was cleared before its first one
        assign carry = sum[W];
      end
    end

    assign total[LOW+:W] = part_q;
  end

endmodule
