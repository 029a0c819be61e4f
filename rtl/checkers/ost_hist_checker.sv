module ost_hist_checker #(
    parameter int unsigned CODE_W = ost_pkg::CODE_W,
    parameter int unsigned BIN_W  = ost_pkg::BIN_W
) (
    input logic clk,
    input logic rst_n,
    input logic kill,

    input logic clear,
    input logic clear_busy,
    input logic init_busy,
    input logic accept,
    input logic accumulating,
    input logic solving,
    input logic [ost_pkg::COUNT_W-1:0] accepted,
    input logic [ost_pkg::COUNT_W-1:0] eligible,
    input logic [ost_pkg::COUNT_W-1:0] overrange,
    input logic overrange_h3,

    // taps, the word leaving the guard delay line and its slot
    input logic tap_valid,
    input logic tap_in_record,
    input logic [CODE_W-1:0] tap_target_code,
    input logic tap_target_overrange,
    input logic [CODE_W-1:0] tap_reference_code,
    input logic gate,
    input logic eligible_word,
    input logic slot_valid,
    input logic slot_in_record,
    input logic [CODE_W-1:0] slot_target_code,
    input logic slot_target_overrange,
    input logic [CODE_W-1:0] slot_reference_code,
    input logic word_take,
    input logic host_take,
    input logic target_issue,
    input logic [CODE_W-1:0] target_issue_bin,
    input logic reference_issue,
    input logic [CODE_W-1:0] reference_issue_bin,

    input logic host_request,
    input logic host_done,
    input logic host_select_reference,
    input logic [CODE_W-1:0] host_bin,
    input logic [BIN_W-1:0] host_rdata,

    input logic target_ready,
    input logic reference_ready,
    input logic target_data_valid,
    input logic reference_data_valid,

    input logic target_result_valid,
    input logic [CODE_W-2:0] target_result_addr,
    input logic [1:0][BIN_W-1:0] target_result_word,
    input logic [1:0] target_result_bump,
    input logic reference_result_valid,
    input logic [CODE_W-2:0] reference_result_addr,
    input logic [1:0][BIN_W-1:0] reference_result_word,
    input logic [1:0] reference_result_bump,

    // accepted bin at h3 and the memory write port of each histogram
    input logic [1:0][CODE_W-1:0] accept_bin,
    input logic [1:0] ram_write,
    input logic [1:0][CODE_W-2:0] ram_waddr,
    input logic [1:0][2*BIN_W-1:0] ram_wdata,
    input logic [1:0][2*BIN_W-1:0] ram_wmask
);

  localparam int unsigned ADDR_W = CODE_W - 1;
  localparam int unsigned BINS = 2 ** CODE_W;
  localparam int unsigned SUM_W = 64;
  // bound proven by the formal harness, from the first waiting cycle outside a clear
  localparam int unsigned HOST_WAIT_LIMIT = 19;
  localparam int unsigned PIPE_DEPTH = 4;
  localparam int unsigned FORWARD_DEPTH = 3;

  localparam int unsigned WAIT_W = $clog2(HOST_WAIT_LIMIT + 2);
  // a read that meets a clear waits for its end: the clear plus 24 cycles from the access phase,
  // of which the register stage takes one
  localparam int unsigned CLEAR_WAIT_LIMIT = 2 ** ADDR_W + 23;
  localparam int unsigned CLEAR_WAIT_W = $clog2(CLEAR_WAIT_LIMIT + 2);
  localparam int unsigned GUARD_CYCLES = ost_pkg::ACK_GUARD;

  logic [WAIT_W-1:0] host_wait;
  logic [CLEAR_WAIT_W-1:0] clear_wait;
  logic [GUARD_CYCLES-1:0][2*CODE_W+2:0] tap_history;
  logic [PIPE_DEPTH-1:0] solving_history;

  // per histogram: accepted words of each bin, the memory image written so far and its sum
  logic [BIN_W:0] accepted_bins[2][BINS];
  logic [BIN_W-1:0] image[2][BINS];
  logic [1:0][SUM_W-1:0] image_sum;
  logic [1:0][1:0][BIN_W:0] written_expected;
  logic [BIN_W:0] host_expected;

  // cycles a host request has waited outside a clear
  always_ff @(posedge clk) begin
    if (!rst_n || kill || !host_request || host_done) begin
      host_wait <= '0;
    end else if (host_wait <= WAIT_W'(HOST_WAIT_LIMIT)) begin
      host_wait <= host_wait + 1'b1;
    end
  end

  // tap words of the last 16 cycles
  always_ff @(posedge clk) begin
    tap_history <= {
      tap_history[GUARD_CYCLES-2:0],
      {tap_valid, tap_in_record, tap_target_code, tap_target_overrange, tap_reference_code}
    };
  end

  // cycles a host request has waited, clears included
  always_ff @(posedge clk) begin
    if (!rst_n || init_busy || !host_request || host_done) begin
      clear_wait <= '0;
    end else if (clear_wait <= CLEAR_WAIT_W'(CLEAR_WAIT_LIMIT)) begin
      clear_wait <= clear_wait + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      solving_history <= '0;
    end else begin
      solving_history <= {solving_history[PIPE_DEPTH-2:0], solving && !accumulating};
    end
  end

  always_ff @(posedge clk) begin
    for (int memory = 0; memory < 2; memory++) begin
      if (!rst_n || clear) begin
        for (int bin = 0; bin < BINS; bin++) begin
          accepted_bins[memory][bin] <= '0;
        end
      end else if (accept) begin
        accepted_bins[memory][accept_bin[memory]] <=
            accepted_bins[memory][accept_bin[memory]] + 1'b1;
      end

      // the clear writes zeros only, so the image sum restarts from zero
      if (ram_write[memory]) begin
        for (int half = 0; half < 2; half++) begin
          if (ram_wmask[memory][half*BIN_W]) begin
            image[memory][{ram_waddr[memory], half[0]}] <= ram_wdata[memory][half*BIN_W+:BIN_W];
          end
        end
      end
      if (clear_busy) begin
        image_sum[memory] <= '0;
      end else if (ram_write[memory]) begin
        image_sum[memory] <= image_sum[memory] + sum_change(
            memory[0], ram_waddr[memory], ram_wdata[memory], ram_wmask[memory]
        );
      end
    end
  end

  function automatic logic [SUM_W-1:0] sum_change(input logic memory, input logic [CODE_W-2:0] addr,
                                                  input logic [2*BIN_W-1:0] data,
                                                  input logic [2*BIN_W-1:0] mask);
    sum_change = '0;
    for (int half = 0; half < 2; half++) begin
      if (mask[half*BIN_W]) begin
        sum_change += SUM_W'(data[half*BIN_W+:BIN_W]) - SUM_W'(image[memory][{addr, half[0]}]);
      end
    end
  endfunction

  always_comb begin
    written_expected[0][0] = accepted_bins[0][{target_result_addr, 1'b0}];
    written_expected[0][1] = accepted_bins[0][{target_result_addr, 1'b1}];
    written_expected[1][0] = accepted_bins[1][{reference_result_addr, 1'b0}];
    written_expected[1][1] = accepted_bins[1][{reference_result_addr, 1'b1}];
    host_expected = accepted_bins[host_select_reference][host_bin];
  end

  // every histogram's sum equals the accepted count, with the one write in flight
  a_sum_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    !kill |-> image_sum[0] + SUM_W'(|target_result_bump) == SUM_W'(accepted));
  a_sum_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
    !kill |-> image_sum[1] + SUM_W'(|reference_result_bump) == SUM_W'(accepted));

  // no increment is lost or doubled: a bin written holds exactly its accepted words
  for (genvar bin = 0; bin < 2; bin++) begin : g_written
    a_written_target :
    assert property (@(posedge clk) disable iff (!rst_n)
      !kill && target_result_bump[bin] |->
      {1'b0, target_result_word[bin]} == written_expected[0][bin]);
    a_written_reference :
    assert property (@(posedge clk) disable iff (!rst_n)
      !kill && reference_result_bump[bin] |->
      {1'b0, reference_result_word[bin]} == written_expected[1][bin]);
  end

  // a host read returns its bin with every increment accepted before its slot
  a_host_outside_clear :
  assert property (@(posedge clk) disable iff (!rst_n) host_done |-> !clear_busy);

  a_host_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_done && !clear_busy |-> {1'b0, host_rdata} == host_expected);

  // both histograms or neither
  a_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|target_result_bump) == (|reference_result_bump));

  a_single_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(&target_result_bump) && !(&reference_result_bump));

  a_accepted_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) accepted <= eligible);

  // nothing in flight from the record once the solve has run a pipeline length
  a_solve_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    &solving_history |-> !(|target_result_bump) && !(|reference_result_bump));

  a_solver_ready_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    accumulating || clear_busy |-> !target_ready && !reference_ready);

  a_host_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && host_request && !host_done |=> host_request);

  a_host_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) host_done |-> host_request);

  a_host_wait :
  assert property (@(posedge clk) disable iff (!rst_n) host_wait <= WAIT_W'(HOST_WAIT_LIMIT));

  a_host_wait_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_wait <= CLEAR_WAIT_W'(CLEAR_WAIT_LIMIT));

  // the word at the slot is the tap word of 16 cycles before, and reaches the histograms only
  // through the gate
  a_slot_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_valid |-> tap_history[GUARD_CYCLES-1] ==
    {1'b1, slot_in_record, slot_target_code, slot_target_overrange, slot_reference_code});

  a_eligible_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    eligible_word |-> slot_valid && slot_in_record && gate);

  // one sample per eligible word in each histogram, unless the slot went to a host read
  a_eligible_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    eligible_word && accumulating |-> word_take != host_take);

  a_word_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_take |-> eligible_word && target_issue && reference_issue &&
    target_issue_bin == slot_target_code && reference_issue_bin == slot_reference_code);

  a_accept_taken :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> $past(word_take, 2));

  // an accepted word counts as overrange by its target's bit
  a_overrange_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> overrange_h3 == $past(slot_target_overrange, 2));

  a_overrange_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && accept && !clear |=>
    overrange == $past(overrange) + ost_pkg::COUNT_W'($past(overrange_h3)));

  a_data_valid_target :
  assert property (@(posedge clk) disable iff (!rst_n) target_data_valid |-> target_result_valid);

  a_data_valid_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
    reference_data_valid |-> reference_result_valid);

  // forwarding: an op sees exactly the result of the last op on its word
  for (genvar memory = 0; memory < 2; memory++) begin : g_memory
    logic valid;
    logic [ADDR_W-1:0] addr;
    logic [1:0][BIN_W-1:0] word;
    logic [1:0] bump;
    logic [FORWARD_DEPTH:1] past_valid;
    logic [FORWARD_DEPTH:1][ADDR_W-1:0] past_addr;
    logic [FORWARD_DEPTH:1][1:0][BIN_W-1:0] past_word;
    logic [FORWARD_DEPTH:1] nearest;

    assign valid = memory == 0 ? target_result_valid : reference_result_valid;
    assign addr  = memory == 0 ? target_result_addr : reference_result_addr;
    assign word  = memory == 0 ? target_result_word : reference_result_word;
    assign bump  = memory == 0 ? target_result_bump : reference_result_bump;

    // a clear in between ends every op, so valid alone bounds the window
    always_ff @(posedge clk) begin
      if (!rst_n || kill) begin
        past_valid <= '0;
      end else begin
        past_valid <= {past_valid[FORWARD_DEPTH-1:1], valid};
      end
    end

    always_ff @(posedge clk) begin
      past_addr[1] <= addr;
      past_word[1] <= word;
      for (int distance = 2; distance <= FORWARD_DEPTH; distance++) begin
        past_addr[distance] <= past_addr[distance-1];
        past_word[distance] <= past_word[distance-1];
      end
    end

    always_comb begin
      logic seen;
      seen = 1'b0;
      for (int distance = 1; distance <= FORWARD_DEPTH; distance++) begin
        nearest[distance] = !seen && past_valid[distance] && past_addr[distance] == addr;
        seen = seen || (past_valid[distance] && past_addr[distance] == addr);
      end
    end

    for (genvar distance = 1; distance <= FORWARD_DEPTH; distance++) begin : g_distance
      for (genvar bin = 0; bin < 2; bin++) begin : g_bin
        a_forward :
        assert property (@(posedge clk) disable iff (!rst_n)
          valid && nearest[distance]
          |-> word[bin] == past_word[distance][bin] + BIN_W'(bump[bin]));
      end
    end
  end

endmodule

bind ost_hist ost_hist_checker #(
    .CODE_W(CODE_W),
    .BIN_W (BIN_W)
) u_hist_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .kill                  (kill),
    .clear                 (ctrl.clear),
    .clear_busy            (clear_busy),
    .init_busy             (init_busy),
    .accept                (accept),
    .accumulating          (ctrl.accumulating),
    .solving               (ctrl.solving),
    .accepted              (accepted_count),
    .eligible              (eligible_count),
    .overrange             (overrange_count),
    .overrange_h3          (overrange_h3),
    .tap_valid             (tap.valid),
    .tap_in_record         (tap.in_record),
    .tap_target_code       (tap.target_code),
    .tap_target_overrange  (tap.target_overrange),
    .tap_reference_code    (tap.reference_code),
    .gate                  (ctrl.gate),
    .eligible_word         (eligible_slot),
    .slot_valid            (slot_valid),
    .slot_in_record        (slot_word.in_record),
    .slot_target_code      (slot_word.target_code),
    .slot_target_overrange (slot_word.target_overrange),
    .slot_reference_code   (slot_word.reference_code),
    .word_take             (word_take),
    .host_take             (host_take),
    .target_issue          (target_issue),
    .target_issue_bin      ({target_issue_addr, target_issue_half}),
    .reference_issue       (reference_issue),
    .reference_issue_bin   ({reference_issue_addr, reference_issue_half}),
    .host_request          (host.request),
    .host_done             (host_done),
    .host_select_reference (host_select_reference),
    .host_bin              (host_bin),
    .host_rdata            (host.rdata),
    .target_ready          (read.target_ready),
    .reference_ready       (read.reference_ready),
    .target_data_valid     (read.target_data_valid),
    .reference_data_valid  (read.reference_data_valid),
    .target_result_valid   (target_result_valid),
    .target_result_addr    (target_result_addr),
    .target_result_word    (target_result_word),
    .target_result_bump    (target_result_bump),
    .reference_result_valid(reference_result_valid),
    .reference_result_addr (reference_result_addr),
    .reference_result_word (reference_result_word),
    .reference_result_bump (reference_result_bump),
    .accept_bin            ({
      {u_reference.h3_addr, u_reference.h3_half}, {u_target.h3_addr, u_target.h3_half}
    }),
    .ram_write             ({u_reference.ram_write, u_target.ram_write}),
    .ram_waddr             ({u_reference.ram_waddr, u_target.ram_waddr}),
    .ram_wdata             ({u_reference.ram_wdata, u_target.ram_wdata}),
    .ram_wmask             ({u_reference.ram_wmask, u_target.ram_wmask})
);
