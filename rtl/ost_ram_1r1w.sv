module ost_ram_1r1w #(
    parameter int unsigned WORDS = 2048,
    parameter int unsigned WIDTH = 64
) (
    input logic clk,
    input logic read,
    input logic [$clog2(WORDS)-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input logic write,
    input logic [$clog2(WORDS)-1:0] waddr,
    input logic [WIDTH-1:0] wdata,
    input logic [WIDTH-1:0] wmask
);

  localparam int unsigned TILE_WORDS = 128;
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_WORDS);

  if (WIDTH == TILE_WIDTH && WORDS % TILE_WORDS == 0 && WORDS > TILE_WORDS) begin : g_macro
    localparam int unsigned TILES = WORDS / TILE_WORDS;
    localparam int unsigned TILE_SEL_W = $clog2(TILES);

    logic [TILES-1:0][TILE_WIDTH-1:0] tile_rdata;
    logic [TILE_SEL_W-1:0] read_tile;

    // tile of the last read, to pick its output
    always_ff @(posedge clk) begin
      if (read) begin
        read_tile <= raddr[$clog2(WORDS)-1:TILE_ADDR_W];
      end
    end

    assign rdata = tile_rdata[read_tile];

    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      logic tile_read;
      logic tile_write;

      assign tile_read = read && (raddr[$clog2(WORDS)-1:TILE_ADDR_W] == TILE_SEL_W'(tile));
      assign tile_write = write && (waddr[$clog2(WORDS)-1:TILE_ADDR_W] == TILE_SEL_W'(tile));

      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (tile_read),
          .raddr_in (raddr[TILE_ADDR_W-1:0]),
          .rdata_out(tile_rdata[tile]),
          .wen_in   (tile_write),
          .waddr_in (waddr[TILE_ADDR_W-1:0]),
          .wdata_in (wdata),
          .wmask_in (wmask)
      );
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem[WORDS];

    always_ff @(posedge clk) begin
      if (read) begin
        rdata <= mem[raddr];
      end
      if (write) begin
        mem[waddr] <= (mem[waddr] & ~wmask) | (wdata & wmask);
      end
    end
  end

endmodule
