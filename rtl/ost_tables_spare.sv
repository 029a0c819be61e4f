module ost_tables_spare #(
    parameter int unsigned LANES   = ost_pkg::LANES,
    parameter int unsigned TABLES  = LANES + 1,
    parameter int unsigned LANE_W  = $clog2(LANES),
    parameter int unsigned TABLE_W = $clog2(TABLES)
) (
    input logic clk,
    input logic rst_n,

    // scheduler operations
    input ost_pkg::table_op_e op,
    input logic [LANE_W-1:0] op_lane,
    input ost_pkg::commit_policy_e op_policy,
    input logic cal_reset,
    input logic sweep,
    output logic op_accept,
    output logic op_refuse,

    // accepted host window write into the spare
    input logic host_write_accept,

    ost_select_if.tables select,
    ost_map_if.source map,

    output ost_pkg::spare_state_e spare_state,
    output ost_pkg::spare_source_e spare_source,
    output logic [LANE_W-1:0] spare_lane,
    output logic armed,
    output logic fence,

    output logic commit_done,
    output logic [LANE_W-1:0] commit_lane,
    output logic commit_timeout,
    output logic [ost_pkg::INDEX_W-1:0] commit_index
);

  import ost_pkg::*;

  localparam int unsigned FENCE_W = $clog2(WRITE_FENCE + 1);

  spare_state_e state_q;
  spare_state_e state_d;
  spare_source_e source_q;
  spare_source_e source_d;
  logic [LANE_W-1:0] lane_q;
  logic [LANE_W-1:0] lane_d;
  logic armed_q;
  logic armed_d;
  commit_policy_e policy_q;
  commit_policy_e policy_d;

  logic [LANES-1:0][TABLE_W-1:0] table_of_lane_q;
  logic [TABLES-1:0][LANE_W-1:0] lane_of_table_q;
  logic [TABLES-1:0] table_live_q;
  logic [TABLE_W-1:0] spare_table_q;
  logic [GEN_W-1:0] generation_q;
  logic [LANES-1:0][GEN_W-1:0] lane_generation_q;
  logic [INDEX_W-1:0] commit_index_q;
  logic [FENCE_W-1:0] fence_q;

  logic select_now;
  logic op_allowed;
  logic op_arms;
  logic [TABLE_W-1:0] retired_table;
  logic [GEN_W-1:0] generation_next;

  // operation check
  always_comb begin
    op_allowed = 1'b0;
    op_arms = 1'b0;
    case (op)
      TABLE_OP_BUILD_CLAIM: op_allowed = state_q == SPARE_FREE || state_q == SPARE_PREVIOUS;
      TABLE_OP_BUILD_DONE: op_allowed = state_q == SPARE_BUILD;
      TABLE_OP_BUILD_FAIL: op_allowed = state_q == SPARE_BUILD;
      TABLE_OP_ARM_BUILD: begin
        op_allowed = (state_q == SPARE_BUILD || state_q == SPARE_READY) && source_q == SOURCE_BUILD;
        op_arms = 1'b1;
      end
      TABLE_OP_HOST_COMMIT: begin
        op_allowed = state_q == SPARE_HOST || (state_q == SPARE_READY && lane_q == op_lane);
        op_arms = 1'b1;
      end
      TABLE_OP_REVERT: begin
        op_allowed = state_q == SPARE_PREVIOUS;
        op_arms = 1'b1;
      end
      TABLE_OP_CANCEL: op_allowed = state_q == SPARE_ARMED && !select.select;
      TABLE_OP_CLAIM:
      op_allowed = state_q == SPARE_FREE || state_q == SPARE_PREVIOUS || state_q == SPARE_HOST;
      TABLE_OP_RELEASE: op_allowed = state_q == SPARE_HOST;
      TABLE_OP_DISCARD: op_allowed = state_q == SPARE_READY;
      default: op_allowed = 1'b0;
    endcase
  end

  // the calibration reset cycle takes no operation, so the two never have to be merged
  assign op_accept  = op != TABLE_OP_NONE && op_allowed && !cal_reset && !sweep;
  assign op_refuse  = op != TABLE_OP_NONE && !op_accept;

  assign select_now = select.select && armed_q;

  // spare state
  always_comb begin
    state_d  = state_q;
    source_d = source_q;
    lane_d   = lane_q;
    armed_d  = armed_q;
    policy_d = policy_q;

    if (select_now) begin
      state_d  = SPARE_PREVIOUS;
      source_d = SOURCE_REVERT;
      armed_d  = 1'b0;
    end else if (cal_reset && (state_q == SPARE_BUILD || state_q == SPARE_READY ||
                               state_q == SPARE_ARMED)) begin
      // classified by content, so a host commit of a build result still counts as a build
      armed_d = 1'b0;
      case (source_q)
        SOURCE_REVERT: state_d = SPARE_PREVIOUS;
        SOURCE_HOST:   state_d = SPARE_HOST;
        default: begin
          state_d  = SPARE_FREE;
          source_d = SOURCE_NONE;
        end
      endcase
    end else if (op_accept) begin
      case (op)
        TABLE_OP_BUILD_CLAIM: begin
          state_d  = SPARE_BUILD;
          source_d = SOURCE_BUILD;
          lane_d   = op_lane;
        end
        TABLE_OP_BUILD_DONE: state_d = SPARE_READY;
        TABLE_OP_ARM_BUILD, TABLE_OP_REVERT: begin
          state_d  = SPARE_ARMED;
          armed_d  = 1'b1;
          policy_d = op_policy;
        end
        TABLE_OP_HOST_COMMIT: begin
          state_d  = SPARE_ARMED;
          armed_d  = 1'b1;
          policy_d = op_policy;
          if (state_q == SPARE_HOST) begin
            lane_d = op_lane;
          end
        end
        TABLE_OP_CANCEL: begin
          armed_d = 1'b0;
          case (source_q)
            SOURCE_BUILD: state_d = SPARE_READY;
            SOURCE_REVERT: state_d = SPARE_PREVIOUS;
            default: state_d = SPARE_HOST;
          endcase
        end
        TABLE_OP_CLAIM: begin
          state_d  = SPARE_HOST;
          source_d = SOURCE_HOST;
        end
        default: begin
          state_d  = SPARE_FREE;
          source_d = SOURCE_NONE;
        end
      endcase
    end else if (host_write_accept) begin
      state_d  = SPARE_HOST;
      source_d = SOURCE_HOST;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= SPARE_FREE;
      source_q <= SOURCE_NONE;
      lane_q   <= '0;
      armed_q  <= 1'b0;
      policy_q <= POLICY_IMMEDIATE;
    end else begin
      state_q  <= state_d;
      source_q <= source_d;
      lane_q   <= lane_d;
      armed_q  <= armed_d;
      policy_q <= policy_d;
    end
  end

  // map update at the selection
  assign retired_table   = table_of_lane_q[lane_q];
  assign generation_next = generation_q + GEN_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        table_of_lane_q[lane] <= TABLE_W'(lane);
      end
      for (int unsigned index = 0; index < TABLES; index++) begin
        lane_of_table_q[index] <= (index < LANES) ? LANE_W'(index) : '0;
        table_live_q[index] <= index < LANES;
      end
      spare_table_q <= TABLE_W'(LANES);
      generation_q <= '0;
      lane_generation_q <= '0;
      commit_index_q <= '0;
    end else if (select_now) begin
      table_of_lane_q[lane_q] <= spare_table_q;
      lane_of_table_q[spare_table_q] <= lane_q;
      table_live_q[spare_table_q] <= 1'b1;
      lane_of_table_q[retired_table] <= '0;
      table_live_q[retired_table] <= 1'b0;
      spare_table_q <= retired_table;
      generation_q <= generation_next;
      lane_generation_q[lane_q] <= generation_next;
      commit_index_q <= select.select_index;
    end
  end

  // write fence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_q <= '0;
    end else if (select_now) begin
      fence_q <= FENCE_W'(WRITE_FENCE);
    end else if (fence_q != '0) begin
      fence_q <= fence_q - FENCE_W'(1);
    end
  end

  assign fence = fence_q != '0;

  // outputs
  assign select.armed = armed_q;
  assign select.policy = policy_q;
  assign select.arm_start = op_accept && op_arms;

  assign map.table_of_lane = table_of_lane_q;
  assign map.lane_of_table = lane_of_table_q;
  assign map.table_live = table_live_q;
  assign map.spare_table = spare_table_q;
  assign map.generation = generation_q;
  assign map.lane_generation = lane_generation_q;

  assign spare_state = state_q;
  assign spare_source = source_q;
  assign spare_lane = lane_q;
  assign armed = armed_q;

  assign commit_done = select_now;
  assign commit_lane = lane_q;
  assign commit_timeout = select_now && select.select_timeout;
  assign commit_index = commit_index_q;

endmodule
