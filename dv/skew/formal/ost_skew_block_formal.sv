module ost_skew_block_formal
  import ost_skew_pkg::*;
#(
    parameter int unsigned SLOTS = 4,
    parameter int unsigned HALF_TAPS = 2,
    parameter int unsigned TUSER_W = 1
) (
    input logic clk,
    input logic rst_n,

    // stream
    input logic s_axis_tvalid,
    input logic acq_boundary,

    // settings and commands, as the registers give them
    input logic adapt,
    input logic bypass,
    input logic restart,
    input logic [$clog2(BLOCK_LOG2_MAX+1)-1:0] block_log2,
    input logic [2:0] command,
    input logic policy_boundary,
    input logic [31:0] boundary_timeout,
    input logic host_write,
    input logic [$clog2(SLOTS)-1:0] host_write_slot,
    input logic [1:0] host_write_kind,
    input logic [PARAM_W-1:0] host_write_data
);

  ost_skew_commit_if #(.SLOTS(SLOTS)) commit_link ();
  ost_skew_word_if #(.SLOTS(SLOTS)) word_link ();
  ost_skew_block_if #(.SLOTS(SLOTS)) block_link ();
  ost_skew_update_if #(.SLOTS(SLOTS)) update_link ();
  ost_skew_host_if #(.SLOTS(SLOTS)) host_link ();
  ost_skew_ctrl_if ctrl_link ();

  logic [SLOTS*SAMPLE_W-1:0] s_axis_tdata;
  logic [TUSER_W-1:0] s_axis_tuser;
  logic [SLOTS*SAMPLE_W-1:0] m_axis_tdata;
  logic [TUSER_W+GEN_W:0] m_axis_tuser;
  logic m_axis_tvalid;

  ost_skew_fir #(
      .SLOTS(SLOTS),
      .HALF_TAPS(HALF_TAPS),
      .TUSER_W(TUSER_W)
  ) u_fir (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .acq_boundary(acq_boundary),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .commit(commit_link.fir),
      .word(word_link.source),
      .ctrl(ctrl_link.fir)
  );

  ost_skew_stats #(.SLOTS(SLOTS)) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .word(word_link.sink),
      .commit(commit_link.stats),
      .ctrl(ctrl_link.stats),
      .block(block_link.stats)
  );

  ost_skew_update #(.SLOTS(SLOTS)) u_update (
      .clk(clk),
      .rst_n(rst_n),
      .block(block_link.update),
      .update(update_link.update),
      .ctrl(ctrl_link.update)
  );

  ost_skew_params #(.SLOTS(SLOTS)) u_params (
      .clk(clk),
      .rst_n(rst_n),
      .commit(commit_link.params),
      .update(update_link.params),
      .host(host_link.params),
      .ctrl(ctrl_link.params)
  );

  // registers, cut
  assign ctrl_link.adapt = adapt;
  assign ctrl_link.bypass = bypass;
  assign ctrl_link.restart = restart;
  assign ctrl_link.block_log2 = block_log2;
  assign ctrl_link.clip_lo = '0;
  assign ctrl_link.clip_hi = '1;
  assign ctrl_link.overrange_enable = 1'b0;
  assign ctrl_link.overrange_position = '0;
  assign ctrl_link.lim_clip = '0;
  assign ctrl_link.lim_activity = '0;
  assign ctrl_link.lim_locked = '0;
  assign ctrl_link.lim_narrow = '0;
  assign ctrl_link.lim_converged = '0;
  assign ctrl_link.conv_blocks = '0;
  assign ctrl_link.mu_acq = '0;
  assign ctrl_link.mu_track = '0;
  assign ctrl_link.acq_blocks = '0;
  assign ctrl_link.clamp_gain = '0;
  assign ctrl_link.clamp_delay = '0;
  assign ctrl_link.clamp_bw = '0;

  assign host_link.cmd_commit = command[0];
  assign host_link.cmd_revert = command[1];
  assign host_link.cmd_cancel = command[2];
  assign host_link.policy_boundary = policy_boundary;
  assign host_link.boundary_timeout = boundary_timeout;
  assign host_link.write = host_write;
  assign host_link.write_slot = host_write_slot;
  assign host_link.write_kind = param_kind_e'(host_write_kind);
  assign host_link.write_data = host_write_data;

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume ($countones(command) <= 1);
  end

  // the word on the port and the commit state of the cycle before
  logic word_valid_q;
  logic word_bypass_q;
  logic word_current_q;
  logic armed_q;
  logic primer;
  logic dirty_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
      word_bypass_q <= 1'b0;
      word_current_q <= 1'b0;
      armed_q <= 1'b0;
    end else begin
      word_valid_q <= word_link.valid;
      word_bypass_q <= word_link.bypass;
      word_current_q <= word_link.generation == commit_link.generation;
      armed_q <= commit_link.armed;
    end
  end

  // A block is dirty once a commit is armed or selected after the port cycle of its primer. The
  // primer has the current generation, and the output generation steps only at a marked word
  // (commit task), so a clean block has one generation throughout.
  assign primer = u_stats.primer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dirty_q <= 1'b0;
    end else if (primer) begin
      dirty_q <= commit_link.armed || commit_link.select;
    end else if (commit_link.armed || commit_link.select) begin
      dirty_q <= 1'b1;
    end
  end

`ifdef PROOF_OVERLAP
  always_comb begin
    if (rst_n) begin
      // a primer is a valid, corrected word of the current generation with no commit armed
      if (primer) begin
        assert (word_valid_q && !word_bypass_q && word_current_q && !armed_q);
        assert (!u_update.working && !block_link.ending);
      end

      // no update starts or goes on while a commit is pending
      if (block_link.ending) begin
        assert (!commit_link.armed && !armed_q);
      end
      if (u_update.working) begin
        assert (!armed_q);
      end

      // a used block saw no commit from its primer to its result
      if (update_link.load) begin
        assert (!dirty_q && !commit_link.armed);
      end
      if (u_stats.running_q || block_link.ending || u_update.working) begin
        assert (!dirty_q);
      end
    end
  end
`endif

`ifdef PROOF_LATENCY
  // a whole block owes a result from the cycle after its last word, due UPDATE_LATENCY cycles
  // after that word was on the output
  localparam int unsigned AGE_W = $clog2(UPDATE_LATENCY + 1);

  logic owed_q;
  logic [AGE_W-1:0] age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= 1'b0;
      age_q <= '0;
    end else if (block_link.ending) begin
      owed_q <= !ctrl_link.result_valid;
      age_q <= AGE_W'(1);
    end else begin
      if (ctrl_link.result_valid) begin
        owed_q <= 1'b0;
      end
      if (owed_q && age_q != '1) begin
        age_q <= age_q + AGE_W'(1);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // The result comes in the cycle it is due, or DISCARDED a cycle later when that cycle holds
      // a restart, ADAPT cleared, BYPASS set or a host COMMIT or REVERT. The update is busy until
      // then, and a result other than DISCARDED comes exactly when due.
      if (owed_q) begin
        assert (age_q <= AGE_W'(UPDATE_LATENCY));
        assert (ctrl_link.update_busy);
      end
      if (owed_q && age_q == AGE_W'(UPDATE_LATENCY - 1) && !restart && adapt && !bypass &&
          command[1:0] == '0) begin
        assert (ctrl_link.result_valid);
      end
      if (owed_q && age_q == AGE_W'(UPDATE_LATENCY)) begin
        assert (ctrl_link.result_valid && ctrl_link.result_code == CODE_DISCARDED);
      end
      if (ctrl_link.result_valid && ctrl_link.result_code != CODE_DISCARDED) begin
        assert (owed_q && age_q == AGE_W'(UPDATE_LATENCY - 1));
      end
      if (update_link.load) begin
        assert (owed_q && age_q == AGE_W'(UPDATE_LATENCY - 1));
      end

      // induction helpers
      if (u_update.working) begin
        assert (owed_q && u_update.elapsed == age_q);
      end
      if (u_update.discard_next) begin
        assert (age_q != '0);
      end
      if (owed_q) begin
        assert (u_update.working || u_update.discard_next);
        assert (!u_stats.running_q);
      end
      if (u_update.discard_next) begin
        assert (owed_q);
      end
    end
  end
`endif

endmodule
