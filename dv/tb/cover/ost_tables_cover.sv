// get_coverage() returns 0 in Verilator, so the bin counts are read from its coverage data. Every
// bin of a cross must be reachable, because binsof is ignored there.

module ost_tables_cover
  import ost_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input spare_state_e state,
    input spare_source_e source,
    input commit_policy_e policy,
    input logic armed,
    input table_op_e op,
    input logic op_accept,
    input logic commit_done
);

  covergroup spare_cg @(posedge clk);
    option.per_instance = 1;
    state: coverpoint state iff (rst_n) {
      bins free = {SPARE_FREE};
      bins previous = {SPARE_PREVIOUS};
      bins build = {SPARE_BUILD};
      bins host = {SPARE_HOST};
      bins ready = {SPARE_READY};
      bins armed = {SPARE_ARMED};
    }
  endgroup

  covergroup commit_cg @(posedge clk);
    option.per_instance = 1;
    policy: coverpoint policy iff (rst_n && commit_done) {
      bins immediate = {POLICY_IMMEDIATE};
      bins boundary = {POLICY_BOUNDARY};
    }
    source: coverpoint source iff (rst_n && commit_done) {
      bins build = {SOURCE_BUILD};
      bins host = {SOURCE_HOST};
      bins revert = {SOURCE_REVERT};
    }
    policy_source: cross policy, source;
  endgroup

  // a second commit or revert while one is armed
  covergroup pending_cg @(posedge clk);
    option.per_instance = 1;
    second: coverpoint op iff (rst_n && armed) {
      bins host_commit = {TABLE_OP_HOST_COMMIT};
      bins revert = {TABLE_OP_REVERT};
    }
  endgroup

  spare_cg spare = new();
  commit_cg commit = new();
  pending_cg pending = new();

  commit_pending: cover property (@(posedge clk) rst_n && armed && op == TABLE_OP_HOST_COMMIT && !op_accept);

endmodule

module ost_tables_read_cover #(
    parameter int unsigned TABLES = 17,
    parameter int unsigned TABLE_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic request,
    input logic write,
    input logic [TABLE_W-1:0] table_index,
    input logic [TABLES-1:0] table_live,
    input logic [TABLES-1:0] lane_enable
);

  logic live_read;

  assign live_read = request && !write && table_live[table_index] && |lane_enable;

  live_table_read: cover property (@(posedge clk) rst_n && live_read);

  covergroup read_cg @(posedge clk);
    option.per_instance = 1;
    live_read: coverpoint live_read iff (rst_n) {bins streaming = {1'b1};}
  endgroup

  read_cg read = new();

endmodule

bind ost_tables_spare ost_tables_cover u_tables_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .state      (state_q),
    .source     (source_q),
    .policy     (policy_q),
    .armed      (armed_q),
    .op         (op),
    .op_accept  (op_accept),
    .commit_done(commit_done)
);

bind ost_tables ost_tables_read_cover #(
    .TABLES (TABLES),
    .TABLE_W(TABLE_W)
) u_tables_read_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (host.request),
    .write      (host.write),
    .table_index(host.table_index),
    .table_live (map.table_live),
    .lane_enable(lane_read.enable)
);
