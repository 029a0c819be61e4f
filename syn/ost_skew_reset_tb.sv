// Every register starts unknown. rst_n is held low with every other input unknown, then released with
// the control inputs idle and the data inputs still unknown.
module ost_skew_reset_tb;
  import ost_skew_pkg::*;

  localparam int unsigned DATA_W = SLOTS * SAMPLE_W;
  localparam int unsigned OUT_USER_W = TUSER_W + GEN_W + 1;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic [DATA_W-1:0] s_axis_tdata;
  logic [TUSER_W-1:0] s_axis_tuser;
  logic s_axis_tvalid;
  logic acq_boundary;
  logic [DATA_W-1:0] m_axis_tdata;
  logic [OUT_USER_W-1:0] m_axis_tuser;
  logic m_axis_tvalid;
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  ost_skew_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .acq_boundary (acq_boundary),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // control outputs
  logic [3:0] control;
  assign control = {m_axis_tvalid, pready, pslverr, irq};

  int errors;

  // in reset every control output is low, and after it each one is known
  task automatic check(input string phase, input int cycle);
    if ($isunknown(control) || (phase == "reset" && control != '0)) begin
      errors++;
      $display("FAIL %s cycle %0d: tvalid %b pready %b pslverr %b irq %b", phase, cycle, m_axis_tvalid,
               pready, pslverr, irq);
    end
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    {s_axis_tdata, s_axis_tuser, s_axis_tvalid, acq_boundary} = 'x;
    {paddr, psel, penable, pwrite, pwdata, pstrb, pprot} = 'x;

    // reset
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check("reset", RESET_CYCLES);

    // idle after reset
    rst_n = 1'b1;
    {s_axis_tvalid, acq_boundary, psel, penable} = '0;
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
