interface ost_hist_read_if #(
    parameter int unsigned ADDR_W = ost_pkg::CODE_W - 1,
    parameter int unsigned BIN_W = ost_pkg::BIN_W
) ();
  logic target_valid;
  logic target_ready;
  logic [ADDR_W-1:0] target_addr;
  logic target_data_valid;
  logic [1:0][BIN_W-1:0] target_data;

  logic reference_valid;
  logic reference_ready;
  logic [ADDR_W-1:0] reference_addr;
  logic reference_data_valid;
  logic [1:0][BIN_W-1:0] reference_data;

  modport solver(
      output target_valid, target_addr, reference_valid, reference_addr,
      input target_ready, target_data_valid, target_data, reference_ready, reference_data_valid,
      reference_data
  );
  modport hist(
      input target_valid, target_addr, reference_valid, reference_addr,
      output target_ready, target_data_valid, target_data, reference_ready, reference_data_valid,
      reference_data
  );
endinterface
