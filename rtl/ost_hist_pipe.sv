module ost_hist_pipe #(
    parameter int unsigned ADDR_W = ost_pkg::CODE_W - 1,
    parameter int unsigned BIN_W  = ost_pkg::BIN_W
) (
    input logic clk,
    input logic rst_n,
    input logic kill,

    input logic issue,
    input logic [ADDR_W-1:0] issue_addr,
    input logic issue_half,
    input logic issue_increment,

    output logic saturated,
    input  logic accept,

    output logic result_valid,
    output logic [ADDR_W-1:0] result_addr,
    output logic [1:0][BIN_W-1:0] result_word,
    output logic [1:0] result_bump,

    input logic clear_write,
    input logic [ADDR_W-1:0] clear_addr
);

  localparam int unsigned WORDS = 2 ** ADDR_W;
  localparam int unsigned WIDTH = 2 * BIN_W;

  typedef logic [1:0][BIN_W-1:0] word_t;

  logic h2_valid;
  logic [ADDR_W-1:0] h2_addr;
  logic h2_half;
  logic h2_increment;

  logic h3_valid;
  logic [ADDR_W-1:0] h3_addr;
  logic h3_half;
  logic h3_increment;
  logic h3_follows;
  word_t h3_word;

  logic w_valid;
  logic [ADDR_W-1:0] w_addr;
  word_t w_word;
  logic [1:0] w_bump;

  logic w2_valid;
  logic [ADDR_W-1:0] w2_addr;
  word_t w2_word;

  logic [WIDTH-1:0] ram_rdata;
  logic ram_write;
  logic [ADDR_W-1:0] ram_waddr;
  logic [WIDTH-1:0] ram_wdata;
  logic [WIDTH-1:0] ram_wmask;

  word_t h2_word;
  word_t h3_old;
  word_t h3_new;
  logic [1:0] h3_bump;

  // stage valids
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h2_valid <= 1'b0;
      h3_valid <= 1'b0;
      w_valid <= 1'b0;
      w_bump <= '0;
      w2_valid <= 1'b0;
      h2_increment <= 1'b0;
      h3_increment <= 1'b0;
    end else begin
      h2_valid <= issue && !kill;
      h3_valid <= h2_valid && !kill;
      w_valid <= h3_valid && !kill;
      w_bump <= kill ? 2'b00 : h3_bump;
      w2_valid <= w_valid && !kill;
      h2_increment <= issue_increment;
      h3_increment <= h2_increment;
    end
  end

  // h1: read address
  always_ff @(posedge clk) begin
    h2_addr <= issue_addr;
    h2_half <= issue_half;
  end

  ost_ram_1r1w #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .read (issue),
      .raddr(issue_addr),
      .rdata(ram_rdata),
      .write(ram_write),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .wmask(ram_wmask)
  );

  // h2: read data, forwarding from the two writes the read could not see
  always_comb begin
    if (w_valid && w_addr == h2_addr) begin
      h2_word = w_word;
    end else if (w2_valid && w2_addr == h2_addr) begin
      h2_word = w2_word;
    end else begin
      h2_word = ram_rdata;
    end
  end

  always_ff @(posedge clk) begin
    h3_addr <= h2_addr;
    h3_half <= h2_half;
    h3_word <= h2_word;
    h3_follows <= h3_valid && h3_addr == h2_addr;
  end

  // h3: the op ahead sits in the write stage by now, so its result is a register
  assign h3_old = h3_follows ? w_word : h3_word;
  assign saturated = h3_valid && h3_increment && (&h3_old[h3_half]);

  always_comb begin
    for (int bin = 0; bin < 2; bin++) begin
      h3_bump[bin] = h3_valid && h3_increment && accept && (h3_half == bin[0]);
      h3_new[bin]  = h3_bump[bin] ? h3_old[bin] + BIN_W'(1) : h3_old[bin];
    end
  end

  // write stage
  always_ff @(posedge clk) begin
    w_addr  <= h3_addr;
    w_word  <= h3_new;
    w2_addr <= w_addr;
    w2_word <= w_word;
  end

  // the clear owns the write port, both bins a word
  always_comb begin
    if (clear_write) begin
      ram_write = 1'b1;
      ram_waddr = clear_addr;
      ram_wdata = '0;
      ram_wmask = '1;
    end else begin
      ram_write = |w_bump;
      ram_waddr = w_addr;
      ram_wdata = w_word;
      ram_wmask = {{BIN_W{w_bump[1]}}, {BIN_W{w_bump[0]}}};
    end
  end

  assign result_valid = w_valid;
  assign result_addr  = w_addr;
  assign result_word  = w_word;
  assign result_bump  = w_bump;

endmodule
