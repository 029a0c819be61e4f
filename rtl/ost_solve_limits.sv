module ost_solve_limits
  import ost_pkg::COUNT_W, ost_pkg::LIMIT_W, ost_pkg::carry_add;
#(
    parameter int unsigned LIMITS = 4,
    parameter int unsigned LIMIT_TAIL = 2
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic start,
    input logic [COUNT_W-1:0] start_accepted,
    input logic [COUNT_W-1:0] accepted,
    input logic [LIMITS-1:0][LIMIT_W-1:0] factor,

    // N times each factor, exact, and the tail count t with the bound N - t
    output logic [LIMITS-1:0][COUNT_W+LIMIT_W-1:0] product,
    output logic [COUNT_W-1:0] tail_count,
    output logic [COUNT_W-1:0] tail_ceiling,
    output logic tail_ceiling_valid,
    output logic ready
);

  localparam int unsigned PRODUCT_W = COUNT_W + LIMIT_W;
  localparam int unsigned STEP_W = $clog2(LIMIT_W + 1);
  localparam int unsigned SUM_W = COUNT_W + 1;

  function automatic logic [SUM_W-1:0] sum_add(input logic [SUM_W-1:0] augend,
                                               input logic [SUM_W-1:0] addend);
    return carry_add(augend, addend, 1'b0);
  endfunction

  // minuend - subtrahend, with the borrow in the top bit
  function automatic logic [SUM_W-1:0] count_subtract(input logic [COUNT_W-1:0] minuend,
                                                      input logic [COUNT_W-1:0] subtrahend);
    return carry_add({1'b0, minuend}, {1'b1, ~subtrahend}, 1'b1);
  endfunction

  // products by shift and add over LIMIT_W cycles at the start of the pass
  logic [STEP_W-1:0] multiply_step;
  logic multiply_active;
  logic multiply_last;
  logic [LIMITS-1:0][COUNT_W:0] product_high;
  logic [LIMITS-1:0][LIMIT_W-1:0] product_low;
  logic [LIMITS-1:0][COUNT_W-1:0] product_addend;
  logic [LIMITS-1:0][COUNT_W:0] product_sum;

  assign multiply_last = multiply_active && multiply_step == STEP_W'(LIMIT_W - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      multiply_active <= 1'b0;
      multiply_step   <= '0;
    end else if (start) begin
      multiply_active <= 1'b1;
      multiply_step   <= '0;
    end else if (multiply_active) begin
      multiply_step <= multiply_step + STEP_W'(1);
      if (multiply_last) begin
        multiply_active <= 1'b0;
      end
    end
  end

  // The addend of the next step is registered to keep the wide select off the adder path. It
  // follows the bit that becomes the low bit of the factor after this step's shift.
  for (genvar limit = 0; limit < LIMITS; limit++) begin : g_product
    assign product_sum[limit] = sum_add(product_high[limit], SUM_W'(product_addend[limit]));
    assign product[limit] = {product_high[limit][COUNT_W-1:0], product_low[limit]};

    always_ff @(posedge clk) begin
      if (start) begin
        product_high[limit] <= '0;
        product_low[limit] <= factor[limit];
        product_addend[limit] <= factor[limit][0] ? start_accepted : '0;
      end else if (multiply_active) begin
        {product_high[limit], product_low[limit]} <= {product_sum[limit], product_low[limit]} >> 1;
        product_addend[limit] <= product_low[limit][1] ? accepted : '0;
      end
    end
  end

  // tail count t and the bound N - t of the span
  logic tail_load;
  logic ceiling_load;
  logic [COUNT_W-1:0] tail_product;
  logic [SUM_W-1:0] ceiling_difference;

  assign tail_product = product[LIMIT_TAIL][PRODUCT_W-1:LIMIT_W];

  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      tail_load <= 1'b0;
      ceiling_load <= 1'b0;
      ready <= 1'b0;
    end else begin
      tail_load <= multiply_last;
      ceiling_load <= tail_load;
      if (ceiling_load) begin
        ready <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tail_load) begin
      tail_count <= tail_product == '0 ? COUNT_W'(1) : tail_product;
    end
    if (ceiling_load) begin
      tail_ceiling <= ceiling_difference[COUNT_W-1:0];
    end
  end

  assign ceiling_difference = count_subtract(accepted, tail_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_ceiling_valid <= 1'b0;
    end else if (ceiling_load) begin
      tail_ceiling_valid <= !ceiling_difference[COUNT_W];
    end
  end

endmodule
