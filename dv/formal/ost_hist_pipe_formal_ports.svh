input logic clk,
input logic rst_n,
input logic clear_write,

// pipeline stages of one histogram
input logic h2_valid,
input logic [ADDR_W-1:0] h2_addr,
input logic [1:0][BIN_W-1:0] h2_word,
input logic h3_valid,
input logic [ADDR_W-1:0] h3_addr,
input logic h3_follows,
input logic [1:0][BIN_W-1:0] h3_old,
input logic w_valid,
input logic [ADDR_W-1:0] w_addr,
input logic [1:0][BIN_W-1:0] w_word,
input logic [1:0] w_bump,
input logic w2_valid,
input logic [ADDR_W-1:0] w2_addr,
input logic [1:0][BIN_W-1:0] w2_word
