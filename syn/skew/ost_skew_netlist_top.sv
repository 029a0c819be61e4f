module ost_skew_top
  import ost_skew_pkg::SAMPLE_W, ost_skew_pkg::GEN_W, ost_skew_pkg::APB_ADDR_W, ost_skew_pkg::APB_DATA_W;
#(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS,
    parameter int unsigned HALF_TAPS = ost_skew_pkg::HALF_TAPS,
    parameter int unsigned TUSER_W = ost_skew_pkg::TUSER_W
) (
    input logic clk,
    input logic rst_n,
    input logic [SLOTS*SAMPLE_W-1:0] s_axis_tdata,
    input logic [TUSER_W-1:0] s_axis_tuser,
    input logic s_axis_tvalid,
    input logic acq_boundary,
    output logic [SLOTS*SAMPLE_W-1:0] m_axis_tdata,
    output logic [TUSER_W+GEN_W:0] m_axis_tuser,
    output logic m_axis_tvalid,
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

  // the netlist is synthesized at the production sizes alone
  if (SLOTS != ost_skew_pkg::SLOTS || HALF_TAPS != ost_skew_pkg::HALF_TAPS ||
      TUSER_W != ost_skew_pkg::TUSER_W) begin : g_size
    $error("the netlist is built for SLOTS=%0d HALF_TAPS=%0d TUSER_W=%0d", ost_skew_pkg::SLOTS,
           ost_skew_pkg::HALF_TAPS, ost_skew_pkg::TUSER_W);
  end

  ost_skew_top_netlist u_netlist (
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
endmodule
