// block under test with its flat ports, and the clock
logic clk;
logic rst_n;
logic [LANES*CODE_W-1:0] adc_code;
logic [LANES-1:0] adc_overrange;
logic adc_valid;
logic acq_boundary;
logic [LANES*ENTRY_W-1:0] m_axis_tdata;
logic [USER_W-1:0] m_axis_tuser;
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
logic cal_req;
logic cal_ack;
logic irq;

// a synthesized netlist has no parameters left, and is always the production size
ost_top
`ifndef OST_NETLIST
#(
    .LANES (LANES),
    .CODE_W(CODE_W),
    .BIN_W (BIN_W)
)
`endif
u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .adc_code     (adc_code),
    .adc_overrange(adc_overrange),
    .adc_valid    (adc_valid),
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
    .cal_req      (cal_req),
    .cal_ack      (cal_ack),
    .irq          (irq)
);

initial begin
  clk = 1'b0;
  forever #1 clk = ~clk;
end
