module ost_hist_sum_formal #(
    parameter int unsigned CODE_W = 6,
    parameter int unsigned BIN_W = 3
) (
`include "ost_hist_formal_ports.svh"
);

  import ost_pkg::COUNT_W;

  localparam int unsigned ADDR_W = CODE_W - 1;
  localparam int unsigned WORDS = 2 ** ADDR_W;
  // wide enough for every bin full, so the sums are taken at this width
  localparam int unsigned SUM_W = CODE_W + BIN_W + 1;

  // histograms under proof, their interfaces and the environment they assume
  `include "ost_hist_formal_env.svh"

  // sum of each histogram with the write in flight applied
  function automatic logic [SUM_W-1:0] histogram_sum(
      input logic [WORDS-1:0][1:0][BIN_W-1:0] content, input logic [1:0] bump,
      input logic [ADDR_W-1:0] addr, input logic [1:0][BIN_W-1:0] word);
    histogram_sum = '0;
    for (int index = 0; index < WORDS; index++) begin
      for (int bin = 0; bin < 2; bin++) begin
        if (bump[bin] && addr == ADDR_W'(index)) begin
          histogram_sum += SUM_W'(word[bin]);
        end else begin
          histogram_sum += SUM_W'(content[index][bin]);
        end
      end
    end
  endfunction

  logic [SUM_W-1:0] target_sum;
  logic [SUM_W-1:0] reference_sum;

  assign target_sum = histogram_sum(
      u_hist.u_target.u_ram.content,
      u_hist.u_target.w_bump,
      u_hist.u_target.w_addr,
      u_hist.u_target.w_word
  );
  assign reference_sum = histogram_sum(
      u_hist.u_reference.u_ram.content,
      u_hist.u_reference.w_bump,
      u_hist.u_reference.w_addr,
      u_hist.u_reference.w_word
  );

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // every histogram sums to its accepted count, outside the clear
      if (!u_hist.clear_busy) begin
        assert (COUNT_W'(target_sum) == hist_ctrl.accepted);
        assert (COUNT_W'(reference_sum) == hist_ctrl.accepted);
      end else begin
        assert (hist_ctrl.accepted == '0);
      end

      // record ops in flight, for the induction
      if (u_hist.accept) begin
        assert (u_hist.word_h3);
      end
      if (u_hist.word_h3) begin
        assert (u_hist.u_target.h3_valid && u_hist.u_target.h3_increment);
        assert (u_hist.u_reference.h3_valid && u_hist.u_reference.h3_increment);
      end else begin
        assert (!u_hist.u_target.h3_increment || !u_hist.u_target.h3_valid);
        assert (!u_hist.u_reference.h3_increment || !u_hist.u_reference.h3_valid);
      end
    end
  end

endmodule
