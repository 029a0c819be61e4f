interface ost_table_build_if #(
    parameter int unsigned TABLES = ost_pkg::LANES + 1,
    parameter int unsigned ADDR_W = ost_pkg::CODE_W - 1,
    parameter int unsigned DATA_W = 2 * ost_pkg::ENTRY_W
) ();
  localparam int unsigned TABLE_W = $clog2(TABLES);

  logic write_valid;
  logic write_ready;
  logic [ADDR_W-1:0] write_addr;
  logic [DATA_W-1:0] write_data;

  logic read_valid;
  logic read_ready;
  logic [TABLE_W-1:0] read_table;
  logic [ADDR_W-1:0] read_addr;
  // in order, a few cycles after the accepted request
  logic read_data_valid;
  logic [DATA_W-1:0] read_data;

  modport build(
      output write_valid, write_addr, write_data, read_valid, read_table, read_addr,
      input write_ready, read_ready, read_data_valid, read_data
  );
  modport tables(
      input write_valid, write_addr, write_data, read_valid, read_table, read_addr,
      output write_ready, read_ready, read_data_valid, read_data
  );
endinterface
