interface ost_hist_host_if #(
    parameter int unsigned CODE_W = ost_pkg::CODE_W,
    parameter int unsigned BIN_W = ost_pkg::BIN_W
) ();
  logic request;
  logic select_reference;
  logic [CODE_W-1:0] bin;
  logic done;
  logic [BIN_W-1:0] rdata;

  modport regs(output request, select_reference, bin, input done, rdata);
  modport hist(input request, select_reference, bin, output done, rdata);
endinterface
