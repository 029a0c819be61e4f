module ost_skew_update_cover
  import ost_skew_pkg::PARAM_W, ost_skew_pkg::block_code_e, ost_skew_pkg::CODE_UPDATED;
  import ost_skew_pkg::CODE_NARROWBAND, ost_skew_pkg::CODE_DISCARDED, ost_skew_pkg::CODE_CLIPPING;
  import ost_skew_pkg::CODE_LOW_ACTIVITY, ost_skew_pkg::CODE_LOCKED;
#(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS
) (
    input logic clk,
    input logic rst_n,
    input logic result_valid,
    input block_code_e result_code,
    input logic taken,
    input block_code_e engine_code,
    input logic engine_clamped,
    input logic [PARAM_W-1:0] clamp_gain,
    input logic [PARAM_W-1:0] clamp_delay,
    input logic [PARAM_W-1:0] clamp_bw,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] next_gain,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] next_delay,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] next_bw,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] live_delay
);

  // A clamped parameter leaves the update at plus or minus its limit. A zero limit is left out,
  // because every value of a kind held at zero would match it.
  function automatic logic at_limit(input logic signed [SLOTS-1:0][PARAM_W-1:0] set,
                                    input logic [PARAM_W-1:0] limit);
    logic hit = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (limit != '0 && (set[slot] == limit || set[slot] == PARAM_W'(-limit))) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  logic recorded;
  logic clamp_taken;

  assign recorded = rst_n && result_valid;
  assign clamp_taken = rst_n && taken && engine_clamped;

  // check codes
  code_updated: cover property (@(posedge clk) recorded && result_code == CODE_UPDATED);
  code_narrowband: cover property (@(posedge clk) recorded && result_code == CODE_NARROWBAND);
  code_discarded: cover property (@(posedge clk) recorded && result_code == CODE_DISCARDED);
  code_clipping: cover property (@(posedge clk) recorded && result_code == CODE_CLIPPING);
  code_low_activity: cover property (@(posedge clk) recorded && result_code == CODE_LOW_ACTIVITY);
  code_locked: cover property (@(posedge clk) recorded && result_code == CODE_LOCKED);

  // clamps
  clamp_gain_limit: cover property (@(posedge clk) clamp_taken && at_limit(next_gain, clamp_gain));
  clamp_delay_limit: cover property (@(posedge clk) clamp_taken && at_limit(next_delay, clamp_delay));
  clamp_bw_limit: cover property (@(posedge clk) clamp_taken && at_limit(next_bw, clamp_bw));

  // gain and bandwidth held, the delay still stepping
  narrowband_delay_step: cover property (@(posedge clk)
      rst_n && taken && engine_code == CODE_NARROWBAND && next_delay != live_delay);

endmodule

bind ost_skew_update ost_skew_update_cover #(
    .SLOTS(SLOTS)
) u_update_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .result_valid  (ctrl.result_valid),
    .result_code   (ctrl.result_code),
    .taken         (taken),
    .engine_code   (engine_code),
    .engine_clamped(engine_clamped),
    .clamp_gain    (clamp_gain),
    .clamp_delay   (clamp_delay),
    .clamp_bw      (clamp_bw),
    .next_gain     (update.gain),
    .next_delay    (update.delay),
    .next_bw       (update.bw),
    .live_delay    (update.live_delay)
);
