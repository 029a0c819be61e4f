// Every register starts unknown. rst_n is held low with every other input unknown, then released with
// the control inputs idle and the data inputs still unknown.
module ost_reset_tb;
  import ost_pkg::*;

  localparam int unsigned USER_W = 1 + GEN_W + LANES;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  `include "ost_tb_dut.svh"

  // control outputs
  logic [4:0] control;
  assign control = {m_axis_tvalid, pready, pslverr, cal_req, irq};

  int errors;

  // every control output low by the fourth reset cycle, and known after it
  task automatic check(input string phase, input int cycle);
    if ($isunknown(control) || (phase == "reset" && control != '0)) begin
      errors++;
      $display("FAIL %s cycle %0d: tvalid %b pready %b pslverr %b cal_req %b irq %b", phase, cycle,
               m_axis_tvalid, pready, pslverr, cal_req, irq);
    end
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    {adc_code, adc_overrange, adc_valid, acq_boundary} = 'x;
    {paddr, psel, penable, pwrite, pwdata, pstrb, pprot, cal_ack} = 'x;

    // reset
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check("reset", RESET_CYCLES);

    // idle after reset
    rst_n = 1'b1;
    {adc_valid, acq_boundary, psel, penable, cal_ack} = '0;
    for (int cycle = 1; cycle <= IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check("idle", cycle);
    end

    if (errors == 0) begin
      $display("PASS control outputs low in reset cycle %0d and known for %0d idle cycles",
               RESET_CYCLES, IDLE_CYCLES);
    end else begin
      $error("%0d checks failed", errors);
    end
    $finish;
  end
endmodule
