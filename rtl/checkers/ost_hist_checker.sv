module ost_hist_checker #(
    parameter int unsigned CODE_W = ost_pkg::CODE_W,
    parameter int unsigned BIN_W  = ost_pkg::BIN_W
) (
    input logic clk,
    input logic rst_n,
    input logic kill,

    input logic clear_busy,
    input logic accumulating,
    input logic solving,
    input logic [ost_pkg::COUNT_W-1:0] accepted,
    input logic [ost_pkg::COUNT_W-1:0] eligible,

    input logic host_request,
    input logic host_done,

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
    input logic [1:0] reference_result_bump
);

  localparam int unsigned ADDR_W = CODE_W - 1;
  localparam int unsigned HOST_WAIT_LIMIT = 24;
  localparam int unsigned PIPE_DEPTH = 4;
  localparam int unsigned FORWARD_DEPTH = 3;

  localparam int unsigned WAIT_W = $clog2(HOST_WAIT_LIMIT + 2);

  logic [WAIT_W-1:0] host_wait;
  logic [PIPE_DEPTH-1:0] solving_history;

  // cycles a host request has waited outside a clear
  always_ff @(posedge clk) begin
    if (!rst_n || clear_busy || !host_request || host_done) begin
      host_wait <= '0;
    end else if (host_wait <= WAIT_W'(HOST_WAIT_LIMIT)) begin
      host_wait <= host_wait + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      solving_history <= '0;
    end else begin
      solving_history <= {solving_history[PIPE_DEPTH-2:0], solving && !accumulating};
    end
  end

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
  assert property (@(posedge clk) disable iff (!rst_n) host_request && !host_done |=> host_request);

  a_host_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) host_done |-> host_request);

  a_host_wait :
  assert property (@(posedge clk) disable iff (!rst_n) host_wait <= WAIT_W'(HOST_WAIT_LIMIT));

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
    .clear_busy            (clear_busy),
    .accumulating          (ctrl.accumulating),
    .solving               (ctrl.solving),
    .accepted              (accepted_count),
    .eligible              (eligible_count),
    .host_request          (host.request),
    .host_done             (host_done),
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
    .reference_result_bump (reference_result_bump)
);
