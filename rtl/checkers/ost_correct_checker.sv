module ost_correct_checker #(
    parameter int unsigned LANES  = ost_pkg::LANES,
    parameter int unsigned CODE_W = ost_pkg::CODE_W
) (
    input logic clk,
    input logic rst_n,

    input logic word_valid,
    input logic word_marker,
    input logic [LANES-1:0][CODE_W-1:0] word_code,
    input logic [LANES-1:0][$clog2(LANES)-1:0] word_slot_lane,

    input logic [LANES-1:0][$clog2(LANES+1)-1:0] table_of_lane,
    input logic [LANES:0][$clog2(LANES)-1:0] lane_of_table,
    input logic [LANES:0] table_live,
    input logic [$clog2(LANES+1)-1:0] spare_table,
    input logic [ost_pkg::GEN_W-1:0] generation,

    input logic [LANES:0] lane_enable,
    input logic [LANES:0][CODE_W-2:0] lane_addr,
    input logic [LANES:0][2*ost_pkg::ENTRY_W-1:0] lane_data,

    input logic out_valid,
    input logic [LANES-1:0][ost_pkg::ENTRY_W-1:0] out_sample,
    input logic out_marker,
    input logic [ost_pkg::GEN_W-1:0] out_generation,
    input logic [LANES-1:0] out_overrange
);

  localparam int unsigned TABLES = LANES + 1;
  localparam int unsigned TABLE_W = $clog2(TABLES);
  localparam int unsigned ENTRY_W = ost_pkg::ENTRY_W;
  localparam int unsigned LATENCY = 4;
  // the table read lands two cycles after the word leaves ingress
  localparam int unsigned READ_DELAY = 2;

  logic map_consistent;
  logic [LANES*TABLE_W+TABLE_W+ost_pkg::GEN_W-1:0] map_view;
  logic [READ_DELAY:1][LANES-1:0][TABLE_W-1:0] slot_table;
  logic [READ_DELAY:1][LANES-1:0] slot_half;
  logic [LANES-1:0][ENTRY_W-1:0] read_entry;
  logic [LATENCY:READ_DELAY+1][LANES-1:0][ENTRY_W-1:0] expected_sample;
  logic [TABLES-1:0][CODE_W-2:0] table_address;
  logic [TABLES-1:0][CODE_W-2:0] table_address_q;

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

  assign map_view = {table_of_lane, spare_table, generation};

  // the entry of table map(lane, t) at the code of each slot, as read from the lane copy
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < LANES; slot++) begin
      slot_table[1][slot] <= table_of_lane[word_slot_lane[slot]];
      slot_half[1][slot]  <= word_code[word_slot_lane[slot]][0];
    end
    slot_table[READ_DELAY:2] <= slot_table[READ_DELAY-1:1];
    slot_half[READ_DELAY:2]  <= slot_half[READ_DELAY-1:1];
    expected_sample <= {expected_sample[LATENCY-1:READ_DELAY+1], read_entry};
  end

  // address of each table by the inverse map, one cycle before the read
  always_comb begin
    for (int index = 0; index < TABLES; index++) begin
      table_address[index] = word_code[lane_of_table[index]][CODE_W-1:1];
    end
  end

  always_ff @(posedge clk) begin
    table_address_q <= table_address;
  end

  always_comb begin
    for (int slot = 0; slot < LANES; slot++) begin
      read_entry[slot] = slot_half[READ_DELAY][slot] ?
          lane_data[slot_table[READ_DELAY][slot]][2*ENTRY_W-1:ENTRY_W] :
          lane_data[slot_table[READ_DELAY][slot]][ENTRY_W-1:0];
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

  // lookup: each sample is the entry of its sub-ADC's table of the word's cycle at its code
  for (genvar slot = 0; slot < LANES; slot++) begin : g_slot
    a_sample :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid |-> out_sample[slot] == expected_sample[LATENCY][slot]);
  end

  for (genvar index = 0; index < TABLES; index++) begin : g_table
    a_table_address :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_enable[index] |-> lane_addr[index] == table_address_q[index]);
  end

  // the map changes exactly at the marked word
  a_map_at_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $changed(map_view) |-> word_valid && word_marker);
  a_marker_changes_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && word_marker |-> generation == $past(generation) + 1'b1);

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
    .LANES (LANES),
    .CODE_W(CODE_W)
) u_correct_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .word_valid    (word.valid),
    .word_marker   (word.marker),
    .word_code     (word.code),
    .word_slot_lane(word.slot_lane),
    .table_of_lane (map.table_of_lane),
    .lane_of_table (map.lane_of_table),
    .table_live    (map.table_live),
    .spare_table   (map.spare_table),
    .generation    (map.generation),
    .lane_enable   (lane_read.enable),
    .lane_addr     (lane_read.addr),
    .lane_data     (lane_read.data),
    .out_valid     (out_valid),
    .out_sample    (out_sample),
    .out_marker    (out_marker),
    .out_generation(out_generation),
    .out_overrange (out_overrange)
);
