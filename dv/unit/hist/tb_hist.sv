// the bench top keeps the name tb, which the unit test flow looks for
/* verilator lint_off DECLFILENAME */
module tb;

  localparam time PERIOD = 1739ps;

  logic clk;
  logic production_finished;
  logic narrow_finished;
  logic short_finished;
  int unsigned production_failures;
  int unsigned narrow_failures;
  int unsigned short_failures;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // production size on the macro models
  hist_env #(
      .CODE_W(12),
      .BIN_W (32),
      .SEED  (32'h1234_5678),
      .NAME  ("production")
  ) u_production (
      .clk     (clk),
      .finished(production_finished),
      .failures(production_failures)
  );

  // narrow bins that saturate, on flops
  hist_env #(
      .CODE_W(8),
      .BIN_W (8),
      .SEED  (32'h0BAD_CAFE),
      .NAME  ("narrow")
  ) u_narrow (
      .clk     (clk),
      .finished(narrow_finished),
      .failures(narrow_failures)
  );

  // short codes as in the formal configuration
  hist_env #(
      .CODE_W(4),
      .BIN_W (6),
      .SEED  (32'h2545_F491),
      .NAME  ("short")
  ) u_short (
      .clk     (clk),
      .finished(short_finished),
      .failures(short_failures)
  );

  initial begin
    wait (production_finished === 1'b1 && narrow_finished === 1'b1 && short_finished === 1'b1);
    if (production_failures != 0 || narrow_failures != 0 || short_failures != 0) begin
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

  initial begin
    #(PERIOD * 2_000_000);
    $fatal(1, "timeout");
  end

endmodule
