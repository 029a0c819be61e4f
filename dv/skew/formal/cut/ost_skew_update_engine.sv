module ost_skew_update_engine
  import ost_skew_pkg::PARAM_W, ost_skew_pkg::block_code_e;
#(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic start,
    ost_skew_block_if.update block,

    input logic signed [SLOTS-1:0][PARAM_W-1:0] live_gain,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] live_delay,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] live_bw,

    input logic [15:0] lim_clip,
    input logic [31:0] lim_activity,
    input logic [15:0] lim_locked,
    input logic [15:0] lim_narrow,
    input logic [15:0] lim_regular,
    input logic [15:0] lim_converged,
    input logic [7:0] loop_gain,
    input logic [7:0] mu_bw,
    input logic [PARAM_W-1:0] clamp_gain,
    input logic [PARAM_W-1:0] clamp_delay,
    input logic [PARAM_W-1:0] clamp_bw,

    output logic ready,
    output block_code_e code,
    output logic clamped,
    output logic small_step,
    output logic signed [SLOTS-1:0][PARAM_W-1:0] next_gain,
    output logic signed [SLOTS-1:0][PARAM_W-1:0] next_delay,
    output logic signed [SLOTS-1:0][PARAM_W-1:0] next_bw
);

  // The checks and the update law are cut for the proofs. Every result of the engine is free,
  // which is all that the update's timeline may rely on.

endmodule
