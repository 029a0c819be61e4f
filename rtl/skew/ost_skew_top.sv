module ost_skew_top
  import ost_skew_pkg::SAMPLE_W, ost_skew_pkg::GEN_W, ost_skew_pkg::APB_ADDR_W, ost_skew_pkg::APB_DATA_W;
#(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS,
    parameter int unsigned HALF_TAPS = ost_skew_pkg::HALF_TAPS,
    parameter int unsigned TUSER_W = ost_skew_pkg::TUSER_W
) (
    input logic clk,
    input logic rst_n,

    // input stream
    input logic [SLOTS*SAMPLE_W-1:0] s_axis_tdata,
    input logic [TUSER_W-1:0] s_axis_tuser,
    input logic s_axis_tvalid,
    input logic acq_boundary,

    // output stream
    output logic [SLOTS*SAMPLE_W-1:0] m_axis_tdata,
    output logic [TUSER_W+GEN_W:0] m_axis_tuser,
    output logic m_axis_tvalid,

    // APB4
    input logic [APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic [2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq
);

  ost_skew_commit_if #(.SLOTS(SLOTS)) commit_link ();
  ost_skew_word_if #(.SLOTS(SLOTS)) word_link ();
  ost_skew_block_if #(.SLOTS(SLOTS)) block_link ();
  ost_skew_update_if #(.SLOTS(SLOTS)) update_link ();
  ost_skew_host_if #(.SLOTS(SLOTS)) host_link ();
  ost_skew_ctrl_if ctrl_link ();

  // correction path
  ost_skew_fir #(
      .SLOTS(SLOTS),
      .HALF_TAPS(HALF_TAPS),
      .TUSER_W(TUSER_W)
  ) u_fir (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .acq_boundary(acq_boundary),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .commit(commit_link.fir),
      .word(word_link.source),
      .ctrl(ctrl_link.fir)
  );

  // estimation
  ost_skew_stats #(.SLOTS(SLOTS)) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .word(word_link.sink),
      .commit(commit_link.stats),
      .ctrl(ctrl_link.stats),
      .block(block_link.stats)
  );

  ost_skew_update #(.SLOTS(SLOTS)) u_update (
      .clk(clk),
      .rst_n(rst_n),
      .block(block_link.update),
      .update(update_link.update),
      .ctrl(ctrl_link.update)
  );

  // parameter sets and registers
  ost_skew_params #(.SLOTS(SLOTS)) u_params (
      .clk(clk),
      .rst_n(rst_n),
      .commit(commit_link.params),
      .update(update_link.params),
      .host(host_link.params),
      .ctrl(ctrl_link.params)
  );

  ost_skew_regs #(.SLOTS(SLOTS)) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .host(host_link.regs),
      .ctrl(ctrl_link.regs),
      .block(block_link.monitor)
  );

endmodule
