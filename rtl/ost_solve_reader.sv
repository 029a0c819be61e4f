module ost_solve_reader #(
    parameter int unsigned ADDR_W = ost_pkg::CODE_W - 1,
    parameter int unsigned DATA_W = 2 * ost_pkg::BIN_W,
    parameter int unsigned DEPTH  = 8
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic start,
    input logic stop,

    // memory side
    output logic request_valid,
    input logic request_ready,
    output logic [ADDR_W-1:0] request_addr,
    input logic response_valid,
    input logic [DATA_W-1:0] response_data,

    // word stream
    output logic [DATA_W-1:0] word,
    output logic word_valid,
    input logic word_pop,
    output logic busy
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic running;
  logic [COUNT_W-1:0] outstanding;
  logic [COUNT_W-1:0] stored;
  logic fifo_empty;
  logic accepted;
  logic response_taken;
  logic [COUNT_W:0] committed;

  // credit covers every word in flight, so responses always find room
  assign committed = (COUNT_W + 1)'(outstanding) + (COUNT_W + 1)'(stored);
  assign request_valid = running && committed < (COUNT_W + 1)'(DEPTH);
  assign accepted = request_valid && request_ready;
  assign response_taken = response_valid && outstanding != '0;
  assign word_valid = !fifo_empty;
  assign busy = running || outstanding != '0;

  // request side
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      running <= 1'b0;
      request_addr <= '0;
    end else if (start) begin
      running <= 1'b1;
      request_addr <= '0;
    end else if (running) begin
      if (accepted) begin
        request_addr <= request_addr + ADDR_W'(1);
      end
      if (accepted && request_addr == '1) begin
        running <= 1'b0;
      end else if (stop && !(request_valid && !request_ready)) begin
        running <= 1'b0;
      end
    end
  end

  // requests in flight
  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      outstanding <= '0;
    end else if (accepted && !response_taken) begin
      outstanding <= outstanding + COUNT_W'(1);
    end else if (response_taken && !accepted) begin
      outstanding <= outstanding - COUNT_W'(1);
    end
  end

  ost_solve_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(DEPTH)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort || start),
      .push     (response_taken),
      .push_data(response_data),
      .pop      (word_pop),
      .head     (word),
      .empty    (fifo_empty),
      .count    (stored)
  );

endmodule
