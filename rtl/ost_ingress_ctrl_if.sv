interface ost_ingress_ctrl_if #(
    parameter int unsigned LANES = ost_pkg::LANES
) ();
  localparam int unsigned LANE_W = $clog2(LANES);

  logic [LANE_W-1:0] target_lane;
  // level; the first valid word while open starts the record
  logic record_open;
  logic [LANES-1:0][LANE_W-1:0] order_pending;
  // already checked to be a permutation
  logic order_apply;

  logic [LANES-1:0][LANE_W-1:0] order_active;
  logic [ost_pkg::INDEX_W-1:0] word_index;
  logic [ost_pkg::INDEX_W-1:0] record_index;
  logic record_started;

  modport seq(output target_lane, record_open, input record_index, record_started);
  modport regs(output order_pending, order_apply, input order_active, word_index, record_index);
  modport ingress(
      input target_lane, record_open, order_pending, order_apply,
      output order_active, word_index, record_index, record_started
  );
endinterface
