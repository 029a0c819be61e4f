interface ost_word_if #(
    parameter int unsigned LANES = ost_pkg::LANES,
    parameter int unsigned CODE_W = ost_pkg::CODE_W
) ();
  localparam int unsigned LANE_W = $clog2(LANES);

  logic valid;
  logic marker;
  logic [ost_pkg::INDEX_W-1:0] index;
  // per sub-ADC, after overrange handling
  logic [LANES-1:0][CODE_W-1:0] code;
  logic [LANES-1:0] overrange;
  // sub-ADC carried in each time slot
  logic [LANES-1:0][LANE_W-1:0] slot_lane;

  modport source(output valid, marker, index, code, overrange, slot_lane);
  modport sink(input valid, marker, index, code, overrange, slot_lane);
endinterface
