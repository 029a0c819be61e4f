module ost_correct_checker #(
    parameter int unsigned LANES = ost_pkg::LANES
) (
    input logic clk,
    input logic rst_n,

    input logic word_valid,
    input logic word_marker,

    input logic [LANES-1:0][$clog2(LANES+1)-1:0] table_of_lane,
    input logic [LANES:0][$clog2(LANES)-1:0] lane_of_table,
    input logic [LANES:0] table_live,
    input logic [$clog2(LANES+1)-1:0] spare_table,
    input logic [ost_pkg::GEN_W-1:0] generation,

    input logic [LANES:0] lane_enable,

    input logic out_valid,
    input logic [LANES-1:0][ost_pkg::ENTRY_W-1:0] out_sample,
    input logic out_marker,
    input logic [ost_pkg::GEN_W-1:0] out_generation,
    input logic [LANES-1:0] out_overrange
);

  localparam int unsigned TABLES = LANES + 1;
  localparam int unsigned LATENCY = 4;

  logic map_consistent;

  // every sub-ADC on its own live table, the inverse map agreeing and the spare left over
  always_comb begin
    logic [TABLES-1:0] used;
    used = '0;
    map_consistent = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (32'(table_of_lane[lane]) >= TABLES || used[table_of_lane[lane]] ||
          table_of_lane[lane] == spare_table || !table_live[table_of_lane[lane]] ||
          32'(lane_of_table[table_of_lane[lane]]) != lane) begin
        map_consistent = 1'b0;
      end else begin
        used[table_of_lane[lane]] = 1'b1;
      end
    end
    if (32'(spare_table) >= TABLES || used != table_live) begin
      map_consistent = 1'b0;
    end
  end

  // latency and alignment
  // the disable sees rst_n as driven after the edge, so the reset cycle is checked through the
  // sampled rst_n, which also gates out_valid
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (rst_n && $past(
      word_valid, LATENCY
  ) && $past(
      rst_n, 1
  ) && $past(
      rst_n, 2
  ) && $past(
      rst_n, 3
  ) && $past(
      rst_n, 4
  )));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_marker == $past(
      word_marker, LATENCY
  ));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_generation == $past(
      generation, LATENCY
  ));
  // a word suppressed in the reset cycle may still have been loaded
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && !out_valid |-> $stable(
      out_sample
  ) && $stable(
      out_marker
  ) && $stable(
      out_generation
  ) && $stable(
      out_overrange
  ));

  // map and lane reads
  assert property (@(posedge clk) disable iff (!rst_n) map_consistent);
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> lane_enable == ({TABLES{$past(
      word_valid
  )}} & $past(
      table_live
  )));
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> !lane_enable[$past(
      spare_table
  )]);

  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_marker);
  cover property (@(posedge clk) disable iff (!rst_n) $changed(spare_table) && word_valid);

endmodule

bind ost_correct ost_correct_checker #(
    .LANES(LANES)
) u_correct_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .word_valid    (word.valid),
    .word_marker   (word.marker),
    .table_of_lane (map.table_of_lane),
    .lane_of_table (map.lane_of_table),
    .table_live    (map.table_live),
    .spare_table   (map.spare_table),
    .generation    (map.generation),
    .lane_enable   (lane_read.enable),
    .out_valid     (out_valid),
    .out_sample    (out_sample),
    .out_marker    (out_marker),
    .out_generation(out_generation),
    .out_overrange (out_overrange)
);
