module ost_hist_formal #(
    parameter int unsigned CODE_W = 6,
    parameter int unsigned BIN_W = 3,
    // cycles from the first waiting cycle outside a clear to the answer
    parameter int unsigned HOST_READ_BOUND = 19
) (
`include "ost_hist_formal_ports.svh"
);

  import ost_pkg::COUNT_W;

  localparam int unsigned ADDR_W = CODE_W - 1;
  localparam int unsigned WAIT_W = 6;
  localparam logic [BIN_W:0] SATURATED = (BIN_W + 1)'(2 ** BIN_W - 1);

  // histograms under proof, their interfaces and the environment they assume
  `include "ost_hist_formal_env.svh"

  // watched bin, the same in both histograms, which keeps its free initial value
  logic [CODE_W-1:0] watch_bin;

  always_ff @(posedge clk) begin
    watch_bin <= watch_bin;
  end

  always_comb begin
    assume (u_hist.u_target.u_ram.watch_addr == watch_bin[CODE_W-1:1]);
    assume (u_hist.u_reference.u_ram.watch_addr == watch_bin[CODE_W-1:1]);
  end

  // bin value with the write in flight applied
  function automatic logic [BIN_W-1:0] bin_value(input logic [2*BIN_W-1:0] stored,
                                                 input logic [1:0] bump,
                                                 input logic [ADDR_W-1:0] addr,
                                                 input logic [1:0][BIN_W-1:0] word,
                                                 input logic [CODE_W-1:0] bin);
    logic [1:0][BIN_W-1:0] stored_word;
    stored_word = stored;
    if (bump[bin[0]] && addr == bin[CODE_W-1:1]) begin
      return word[bin[0]];
    end
    return stored_word[bin[0]];
  endfunction

  logic [BIN_W-1:0] target_value;
  logic [BIN_W-1:0] reference_value;

  assign target_value = bin_value(
      u_hist.u_target.u_ram.watch_word,
      u_hist.u_target.w_bump,
      u_hist.u_target.w_addr,
      u_hist.u_target.w_word,
      watch_bin
  );
  assign reference_value = bin_value(
      u_hist.u_reference.u_ram.watch_word,
      u_hist.u_reference.w_bump,
      u_hist.u_reference.w_addr,
      u_hist.u_reference.w_word,
      watch_bin
  );

  // codes of the word taken two cycles ago, and the accepted words of each bin since the clear
  logic [2:1] taken;
  logic [2:1][CODE_W-1:0] taken_target;
  logic [2:1][CODE_W-1:0] taken_reference;
  logic [BIN_W:0] target_count;
  logic [BIN_W:0] reference_count;
  logic [COUNT_W-1:0] accept_count;

  always_ff @(posedge clk) begin
    taken <= {taken[1], u_hist.word_take};
    taken_target <= {taken_target[1], u_hist.slot_word.target_code};
    taken_reference <= {taken_reference[1], u_hist.slot_word.reference_code};
    if (!rst_n || clear) begin
      target_count <= '0;
      reference_count <= '0;
      accept_count <= '0;
    end else if (u_hist.accept) begin
      accept_count <= accept_count + COUNT_W'(1);
      if (taken_target[2] == watch_bin) begin
        target_count <= target_count + 1'b1;
      end
      if (taken_reference[2] == watch_bin) begin
        reference_count <= reference_count + 1'b1;
      end
    end
  end

  // host read wait outside a clear
  logic [WAIT_W-1:0] host_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !host_request || hist_host.done || clear || u_hist.clear_busy) begin
      host_wait <= '0;
    end else if (!(&host_wait)) begin
      host_wait <= host_wait + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
`ifdef PROOF_COUNT
      // every accepted word adds one to its own bin in both histograms, none is lost or doubled
      if (u_hist.accept) begin
        assert (taken[2]);
      end
      assert (hist_ctrl.accepted == accept_count);
      // the clear sweep has zeroed the watched word once it has passed it
      if (u_hist.clear_busy) begin
        assert (target_count == '0 && reference_count == '0 && accept_count == '0);
        assert (u_hist.u_target.w_bump == '0 && u_hist.u_reference.w_bump == '0);
        if (u_hist.clear_addr > watch_bin[CODE_W-1:1]) begin
          assert (u_hist.u_target.u_ram.watch_word == '0);
          assert (u_hist.u_reference.u_ram.watch_word == '0);
        end
      end
      if (!u_hist.clear_busy) begin
        assert (target_value == target_count[BIN_W-1:0] && !target_count[BIN_W]);
        assert (reference_value == reference_count[BIN_W-1:0] && !reference_count[BIN_W]);
      end
      // host and record ops in flight, for the induction
      if (u_hist.host_h2) begin
        assert (u_hist.host_select_reference ?
            u_hist.u_reference.h2_valid && u_hist.u_reference.h2_addr == u_hist.host_bin[CODE_W-1:1] :
            u_hist.u_target.h2_valid && u_hist.u_target.h2_addr == u_hist.host_bin[CODE_W-1:1]);
        assert (!u_hist.u_target.h2_increment && !u_hist.u_reference.h2_increment);
      end
      if (u_hist.host_h3) begin
        assert (u_hist.host_select_reference ?
            u_hist.u_reference.h3_valid && u_hist.u_reference.h3_addr == u_hist.host_bin[CODE_W-1:1] :
            u_hist.u_target.h3_valid && u_hist.u_target.h3_addr == u_hist.host_bin[CODE_W-1:1]);
        assert (!u_hist.u_target.h3_increment && !u_hist.u_reference.h3_increment);
        assert (!u_hist.word_h3);
      end
      if (u_hist.host_w) begin
        assert (u_hist.host_select_reference ?
            u_hist.u_reference.w_valid && u_hist.u_reference.w_addr == u_hist.host_bin[CODE_W-1:1] :
            u_hist.u_target.w_valid && u_hist.u_target.w_addr == u_hist.host_bin[CODE_W-1:1]);
        assert (u_hist.u_target.w_bump == '0 && u_hist.u_reference.w_bump == '0);
      end
      if (u_hist.host_h2 || u_hist.host_h3 || u_hist.host_w) begin
        assert (u_hist.host_state == 2'd2);
      end
      if (past_rst_n && u_hist.host_state != 2'd0) begin
        assert (host_request && {host_select_reference, host_bin} ==
            {u_hist.host_select_reference, u_hist.host_bin});
      end
      if (u_hist.word_h3) begin
        assert (taken[2]);
        assert (u_hist.u_target.h3_valid && u_hist.u_target.h3_increment);
        assert (u_hist.u_reference.h3_valid && u_hist.u_reference.h3_increment);
        assert ({u_hist.u_target.h3_addr, u_hist.u_target.h3_half} == taken_target[2]);
        assert ({u_hist.u_reference.h3_addr, u_hist.u_reference.h3_half} == taken_reference[2]);
      end
      // a host read returns the bin with every increment accepted before its slot, and one that
      // meets a clear is answered after it, or with its slot ahead of the clear
      if (hist_host.done) begin
        assert (!u_hist.clear_busy);
      end
      if (hist_host.done && host_bin == watch_bin) begin
        assert (hist_host.rdata == (host_select_reference ? reference_count[BIN_W-1:0] :
            target_count[BIN_W-1:0]));
      end
`endif
`ifdef PROOF_WAIT
      assert (host_wait <= WAIT_W'(HOST_READ_BOUND));
`endif
`ifdef PROOF_COVER
      // the proofs are not vacuous: a bin fills to saturation and a host read sees it
      cover (u_hist.accept && taken_target[2] == watch_bin && target_count == SATURATED - 1);
      cover (u_hist.word_h3 && !u_hist.accept && taken_target[2] == watch_bin &&
          target_count == SATURATED);
      cover (hist_host.done && host_bin == watch_bin && hist_host.rdata == BIN_W'(2));
      cover (host_wait == WAIT_W'(HOST_READ_BOUND));
`endif
    end
  end

endmodule
