interface ost_map_if #(
    parameter int unsigned LANES = ost_pkg::LANES,
    parameter int unsigned TABLES = LANES + 1
) ();
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned TABLE_W = $clog2(TABLES);

  // changes at the edge that loads the selected word into stage 2
  logic [LANES-1:0][TABLE_W-1:0] table_of_lane;
  // inverse map: the sub-ADC reading each table, none for the spare
  logic [TABLES-1:0][LANE_W-1:0] lane_of_table;
  logic [TABLES-1:0] table_live;
  logic [TABLE_W-1:0] spare_table;
  logic [ost_pkg::GEN_W-1:0] generation;
  logic [LANES-1:0][ost_pkg::GEN_W-1:0] lane_generation;

  modport source(output table_of_lane, lane_of_table, table_live, spare_table, generation,
                 lane_generation);
  modport sink(input table_of_lane, lane_of_table, table_live, spare_table, generation,
                 lane_generation);
endinterface
