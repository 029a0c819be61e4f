module ost_hist_pipe_image_formal #(
    parameter int unsigned ADDR_W = 5,
    parameter int unsigned BIN_W  = 3
) (
    input logic [ADDR_W-1:0] clear_addr,
    input logic [2**ADDR_W-1:0][1:0][BIN_W-1:0] content,

`include "ost_hist_pipe_formal_ports.svh"
);

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // word at an address with the write in flight applied
  function automatic logic [1:0][BIN_W-1:0] current(input logic [ADDR_W-1:0] addr);
    if (w_valid && w_addr == addr) begin
      return w_word;
    end
    return content[addr];
  endfunction

  // every op sees the result of the last op before it on its word, and the clear leaves zeros
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      if (clear_write) begin
        assert (!h2_valid && !h3_valid && !w_valid && !w2_valid && w_bump == '0);
        for (int word = 0; word < 2 ** ADDR_W; word++) begin
          if (ADDR_W'(word) < clear_addr) begin
            assert (content[word] == '0);
          end
        end
      end
      if (!w_valid) begin
        assert (w_bump == '0);
      end else begin
        for (int bin = 0; bin < 2; bin++) begin
          if (!w_bump[bin]) begin
            assert (w_word[bin] == content[w_addr][bin]);
          end
        end
      end
      if (w2_valid) begin
        assert (w2_word == content[w2_addr]);
      end
      if (h3_valid) begin
        assert (h3_old == current(h3_addr));
        assert (h3_follows == (w_valid && w_addr == h3_addr));
      end
      if (h2_valid) begin
        assert (h2_word == current(h2_addr));
      end
    end
  end

endmodule

bind ost_hist_pipe ost_hist_pipe_image_formal #(
    .ADDR_W(ADDR_W),
    .BIN_W (BIN_W)
) u_pipe_formal (
    .content(u_ram.content),
    .*
);
