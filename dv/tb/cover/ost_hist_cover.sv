module ost_hist_cover #(
    parameter int unsigned CODE_W = 12,
    parameter int unsigned BIN_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic eligible,
    input logic [CODE_W-1:0] code,
    input logic record_done,
    input logic [ost_pkg::LOG2_W-1:0] record_log2,
    input logic saturated
);

  logic same_code;
  logic have_code;
  logic [CODE_W-1:0] first_code;
  logic record_done_q;
  logic done_one_code;
  logic long_saturation;

  // one code over the whole record
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      same_code <= 1'b1;
      have_code <= 1'b0;
      first_code <= '0;
      record_done_q <= 1'b0;
    end else begin
      record_done_q <= record_done;
      if (eligible && !have_code) begin
        have_code <= 1'b1;
        first_code <= code;
      end else if (eligible && code != first_code) begin
        same_code <= 1'b0;
      end
    end
  end

  assign done_one_code = record_done && !record_done_q && same_code && have_code;

  // a record longer than a bin can count
  assign long_saturation = saturated && 32'(record_log2) >= BIN_W;

  same_code_record: cover property (@(posedge clk) rst_n && done_one_code);
  saturation_long_record: cover property (@(posedge clk) rst_n && long_saturation);

  covergroup hist_cg @(posedge clk);
    option.per_instance = 1;
    one_code: coverpoint done_one_code iff (rst_n) {bins record = {1'b1};}
    saturation: coverpoint long_saturation iff (rst_n) {bins long_record = {1'b1};}
  endgroup

  hist_cg hist = new();

endmodule

bind ost_hist ost_hist_cover #(
    .CODE_W(CODE_W),
    .BIN_W (BIN_W)
) u_hist_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (ctrl.clear),
    .eligible   (eligible_slot),
    .code       (slot_word.target_code),
    .record_done(ctrl.record_done),
    .record_log2(ctrl.record_log2),
    .saturated  (word_h3 && (target_saturated || reference_saturated))
);
