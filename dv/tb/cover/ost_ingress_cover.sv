module ost_ingress_cover (
    input logic clk,
    input logic rst_n,
    input logic order_apply,
    input logic record_open,
    input logic record_started
);

  logic order_in_record;

  assign order_in_record = order_apply && record_open && record_started;

  order_change_in_record: cover property (@(posedge clk) rst_n && order_in_record);

  covergroup order_cg @(posedge clk);
    option.per_instance = 1;
    order: coverpoint order_in_record iff (rst_n) {bins accumulating = {1'b1};}
  endgroup

  order_cg order = new();

endmodule

bind ost_ingress ost_ingress_cover u_ingress_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .order_apply   (ctrl.order_apply),
    .record_open   (ctrl.record_open),
    .record_started(record_started)
);
