input logic clk,
input logic rst_n,

// taps from ingress
input logic tap_valid,
input logic tap_in_record,
input logic [CODE_W-1:0] tap_target_code,
input logic tap_target_overrange,
input logic [CODE_W-1:0] tap_reference_code,

// scheduler
input logic clear,
input logic record_open,
input logic [ost_pkg::LOG2_W-1:0] record_log2,
input logic gate,
input logic accumulating,
input logic solving,
input logic cal_reset,

// solver reads
input logic target_valid,
input logic [CODE_W-2:0] target_addr,
input logic reference_valid,
input logic [CODE_W-2:0] reference_addr,

// histogram window
input logic host_request,
input logic host_select_reference,
input logic [CODE_W-1:0] host_bin
