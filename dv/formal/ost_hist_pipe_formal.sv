module ost_hist_pipe_formal #(
    parameter int unsigned ADDR_W = 5,
    parameter int unsigned BIN_W  = 3
) (
    input logic [ADDR_W-1:0] watch_addr,
    input logic [2*BIN_W-1:0] watch_word,

`include "ost_hist_pipe_formal_ports.svh"
);

  logic started = 1'b0;
  logic [1:0][BIN_W-1:0] stored;
  logic [1:0][BIN_W-1:0] current;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // the watched word with the write in flight applied
  assign stored  = watch_word;
  assign current = w_valid && w_addr == watch_addr ? w_word : stored;

  // every op on the watched word sees the result of the last op before it
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      if (clear_write) begin
        assert (!h2_valid && !h3_valid && !w_valid && !w2_valid && w_bump == '0);
      end
      if (!w_valid) begin
        assert (w_bump == '0);
      end
      if (w_valid && w_addr == watch_addr) begin
        for (int bin = 0; bin < 2; bin++) begin
          if (!w_bump[bin]) begin
            assert (w_word[bin] == stored[bin]);
          end
        end
      end
      if (w2_valid && w2_addr == watch_addr) begin
        assert (w2_word == stored);
      end
      if (h3_valid && h3_addr == watch_addr) begin
        assert (h3_old == current);
        assert (h3_follows == (w_valid && w_addr == watch_addr));
      end
      if (h2_valid && h2_addr == watch_addr) begin
        assert (h2_word == current);
      end
    end
  end

endmodule

bind ost_hist_pipe ost_hist_pipe_formal #(
    .ADDR_W(ADDR_W),
    .BIN_W (BIN_W)
) u_pipe_formal (
    .watch_addr(u_ram.watch_addr),
    .watch_word(u_ram.watch_word),
    .*
);
