module ost_regs_cover
  import ost_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic status_update,
    input command_status_e status_code
);

  covergroup command_cg @(posedge clk);
    option.per_instance = 1;
    outcome: coverpoint status_code iff (rst_n && status_update) {
      bins ok = {COMMAND_OK};
      bins not_allowed = {COMMAND_NOT_ALLOWED};
      bins busy = {COMMAND_BUSY};
      bins not_permutation = {COMMAND_NOT_PERMUTATION};
      bins multiple = {COMMAND_MULTIPLE};
    }
  endgroup

  command_cg command = new();

endmodule

bind ost_regs ost_regs_cover u_regs_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .status_update(status_update),
    .status_code  (status_code)
);
