module ost_skew_commit_formal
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
    input logic update_busy,
    input logic [2:0] command,
    input logic policy_boundary,
    input logic [31:0] boundary_timeout,
    input logic host_write,
    input logic [$clog2(SLOTS)-1:0] host_write_slot,
    input logic [1:0] host_write_kind,
    input logic [PARAM_W-1:0] host_write_data,

    // new sets of the update
    input logic update_load,
    input logic [SLOTS-1:0][PARAM_W-1:0] update_gain,
    input logic [SLOTS-1:0][PARAM_W-1:0] update_delay,
    input logic [SLOTS-1:0][PARAM_W-1:0] update_bw
);

  // the slot multiplies take their set with the word that is this many cycles past the port
  localparam int unsigned MULTIPLY_STAGE = 6;

  typedef logic [PARAM_KINDS-1:0][SLOTS-1:0][PARAM_W-1:0] set_t;

  ost_skew_commit_if #(.SLOTS(SLOTS)) commit_link ();
  ost_skew_word_if #(.SLOTS(SLOTS)) word_link ();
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

  ost_skew_params #(.SLOTS(SLOTS)) u_params (
      .clk(clk),
      .rst_n(rst_n),
      .commit(commit_link.params),
      .update(update_link.params),
      .host(host_link.params),
      .ctrl(ctrl_link.params)
  );

  // registers and update, cut
  assign ctrl_link.adapt = adapt;
  assign ctrl_link.bypass = bypass;
  assign ctrl_link.restart = restart;
  assign ctrl_link.update_busy = update_busy;
  assign ctrl_link.clip_lo = '0;
  assign ctrl_link.clip_hi = '1;
  assign ctrl_link.overrange_enable = 1'b0;
  assign ctrl_link.overrange_position = '0;

  assign host_link.cmd_commit = command[0];
  assign host_link.cmd_revert = command[1];
  assign host_link.cmd_cancel = command[2];
  assign host_link.policy_boundary = policy_boundary;
  assign host_link.boundary_timeout = boundary_timeout;
  assign host_link.write = host_write;
  assign host_link.write_slot = host_write_slot;
  assign host_link.write_kind = param_kind_e'(host_write_kind);
  assign host_link.write_data = host_write_data;

  assign update_link.load = update_load;
  assign update_link.gain = update_gain;
  assign update_link.delay = update_delay;
  assign update_link.bw = update_bw;

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume ($countones(command) <= 1);
    if (update_load) begin
      assume (!commit_link.armed);
    end
  end

  // views
  logic select;
  set_t live;
  set_t used;
  logic [GEN_W-1:0] out_generation;
  logic out_marker;
  logic [GEN_W-1:0] multiply_generation;

  assign select = commit_link.select && commit_link.armed;
  assign live = {commit_link.live_bw, commit_link.live_delay, commit_link.live_gain};
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_used
    assign used[PARAM_GAIN][slot] = u_fir.g_slot[slot].u_slot.gain;
    assign used[PARAM_DELAY][slot] = u_fir.g_slot[slot].u_slot.delay;
    assign used[PARAM_BW][slot] = u_fir.g_slot[slot].u_slot.bw;
  end
  assign out_generation = m_axis_tuser[TUSER_W+GEN_W:TUSER_W+1];
  assign out_marker = m_axis_tuser[TUSER_W];
  assign multiply_generation = u_fir.generation[MULTIPLY_STAGE];

  // the set that each selection replaced, the generation of the last output word, and the
  // selections on their way to the output
  set_t replaced_q;
  logic [GEN_W-1:0] last_generation_q;
  logic [LATENCY-1:1] select_line_q;
  logic [LATENCY-1:1][GEN_W-1:0] select_generation_q;
  logic armed_q;
  logic fresh_q;
  set_t committed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replaced_q <= '0;
      last_generation_q <= '0;
      select_line_q <= '0;
      armed_q <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      if (select) begin
        replaced_q <= live;
      end
      if (m_axis_tvalid) begin
        last_generation_q <= out_generation;
      end
      select_line_q <= {select_line_q[LATENCY-2:1], select};
      armed_q <= commit_link.armed;
      if (select) begin
        fresh_q <= 1'b0;
      end else if (commit_link.armed && !armed_q) begin
        fresh_q <= 1'b1;
      end
    end
    select_generation_q <= {select_generation_q[LATENCY-2:1], commit_link.generation};
    committed_q <= u_params.revert_q ? u_params.previous_q : u_params.pending_q;
  end

`ifdef PROOF_SWITCH
  // every word meets the set of its generation at the multiplies, and only the marked word opens
  // a generation
  always_comb begin
    if (rst_n && u_fir.valid[MULTIPLY_STAGE]) begin
      assert (multiply_generation == commit_link.generation ||
              multiply_generation == commit_link.generation - GEN_W'(1));
      if (multiply_generation == commit_link.generation) begin
        assert (used == live);
      end else begin
        assert (used == replaced_q);
      end
    end
    if (rst_n && m_axis_tvalid) begin
      assert (out_generation == last_generation_q + GEN_W'(out_marker));
    end
  end

  // induction helpers: the set registers wait for a marked word until it reaches them, and the
  // last output generation trails the current one by the markers in flight
  logic [GEN_W-1:0] markers_in_flight;
  logic load_waiting;

  always_comb begin
    markers_in_flight = '0;
    for (int stage = 2; stage <= LATENCY; stage++) begin
      markers_in_flight += GEN_W'(u_fir.marker[stage]);
    end
    load_waiting = 1'b0;
    for (int stage = 2; stage < MULTIPLY_STAGE; stage++) begin
      load_waiting |= u_fir.marker[stage];
    end
    if (rst_n) begin
      assert (used == (load_waiting ? replaced_q : live));
      assert (last_generation_q == commit_link.generation - markers_in_flight);
      assert ($countones(u_fir.marker[LATENCY-1:2]) <= 1);
      assert ($countones(u_fir.marker[LATENCY:3]) <= 1);
      for (int stage = 2; stage <= LATENCY; stage++) begin
        if (u_fir.marker[stage]) begin
          assert (u_fir.valid[stage]);
        end
      end
    end
  end
`endif

`ifdef PROOF_COMPLETE
  // a selection commits its set and reaches the output marked, and needs an arming of its own
  logic was_select_q;

  always_ff @(posedge clk) begin
    was_select_q <= rst_n && select;
  end

  always_comb begin
    if (rst_n) begin
      assert ((m_axis_tvalid && out_marker) == select_line_q[LATENCY-1]);
      if (select_line_q[LATENCY-1]) begin
        assert (out_generation == select_generation_q[LATENCY-1] + GEN_W'(1));
      end
      if (select) begin
        assert (fresh_q || (commit_link.armed && !armed_q));
      end
      if (was_select_q) begin
        assert (!commit_link.armed);
        assert (live == committed_q);
        assert (commit_link.generation == select_generation_q[1] + GEN_W'(1));
      end
    end
  end
`endif

`ifdef PROOF_TIMEOUT
  // cycles since the arming cycle and since the last selection cycle, and the sampled timeout
  localparam int unsigned SINCE_W = 34;
  localparam int unsigned FENCE_SINCE_W = 4;

  logic [SINCE_W-1:0] since_arm_q;
  logic [FENCE_SINCE_W-1:0] since_select_q;
  logic [31:0] timeout_q;
  logic timeout_on_q;
  logic fenced;
  logic due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_arm_q <= '0;
      since_select_q <= '1;
      timeout_q <= '0;
      timeout_on_q <= 1'b0;
    end else begin
      if (u_params.arm) begin
        since_arm_q <= SINCE_W'(1);
        timeout_q <= boundary_timeout;
        timeout_on_q <= policy_boundary && boundary_timeout != '0;
      end else if (!(&since_arm_q)) begin
        since_arm_q <= since_arm_q + SINCE_W'(1);
      end
      if (select) begin
        since_select_q <= FENCE_SINCE_W'(1);
      end else if (!(&since_select_q)) begin
        since_select_q <= since_select_q + FENCE_SINCE_W'(1);
      end
    end
  end

  // a word in the input register was presented in the cycle before, so it is fenced when the
  // selection was 2 to COMMIT_FENCE + 1 cycles ago, and due once T cycles have passed since the
  // arming cycle
  assign fenced = since_select_q >= FENCE_SINCE_W'(2) &&
      since_select_q <= FENCE_SINCE_W'(COMMIT_FENCE + 1);
  assign due = timeout_on_q && since_arm_q > SINCE_W'(timeout_q);

  always_comb begin
    if (rst_n) begin
      // the first candidate is taken under the immediate policy and once the timeout is due
      if (commit_link.armed && u_fir.valid[1] && !fenced &&
          (!commit_link.policy_boundary || due)) begin
        assert (select);
      end
      if (select) begin
        assert (!fenced);
      end
      if (commit_link.select_by_timeout) begin
        assert (due);
      end

      // induction helpers
      if (commit_link.armed) begin
        assert (commit_link.timeout_expired == due);
        assert (u_params.timeout_enable_q == timeout_on_q);
        assert (since_arm_q != '0);
        if (timeout_on_q) begin
          assert (u_params.timeout_left_q == (since_arm_q - SINCE_W'(1) >= SINCE_W'(timeout_q) ?
                  32'd0 : timeout_q - 32'(since_arm_q - SINCE_W'(1))));
        end
      end
      assert (u_fir.u_select.word_fenced == fenced);
      assert (u_fir.u_select.fence_left == (since_select_q <= FENCE_SINCE_W'(COMMIT_FENCE) ?
              4'(COMMIT_FENCE + 1) - 4'(since_select_q) : 4'd0));
    end
  end
`endif

endmodule
