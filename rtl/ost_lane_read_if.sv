interface ost_lane_read_if #(
    parameter int unsigned TABLES = ost_pkg::LANES + 1,
    parameter int unsigned ADDR_W = ost_pkg::CODE_W - 1,
    parameter int unsigned DATA_W = 2 * ost_pkg::ENTRY_W
) ();
  logic [TABLES-1:0] enable;
  logic [TABLES-1:0][ADDR_W-1:0] addr;
  // one cycle after enable and addr
  logic [TABLES-1:0][DATA_W-1:0] data;

  modport correct(output enable, addr, input data);
  modport tables(input enable, addr, output data);
endinterface
