module ost_skew_regs_formal
  import ost_skew_pkg::*;
#(
    parameter int unsigned SLOTS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_DATA_W-1:0] pwdata,

    // sets and statistics behind the windows
    input logic [PARAM_KINDS-1:0][SLOTS-1:0][PARAM_W-1:0] live,
    input logic [PARAM_KINDS-1:0][SLOTS-1:0][PARAM_W-1:0] pending,
    input logic [PARAM_KINDS-1:0][SLOTS-1:0][PARAM_W-1:0] previous,
    input logic [LAGS-1:0][SLOTS-1:0][LAG_ACC_W-1:0] lag,
    input logic [SLOTS-1:0][SUM_ACC_W-1:0] sum,
    input logic [SLOTS-1:0][SUM_ACC_W-1:0] parity_sum,
    input logic [SENS_KINDS-1:0][SENS_ACC_W-1:0] sens,
    input logic [CLIP_COUNT_W-1:0] clip_count,
    input logic [WORD_COUNT_W-1:0] words
);

  ost_skew_host_if #(.SLOTS(SLOTS)) host_link ();
  ost_skew_ctrl_if ctrl_link ();
  ost_skew_block_if #(.SLOTS(SLOTS)) block_link ();

  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // The units behind the registers are cut. A signal left undriven would be free on each side of
  // the harness on its own, so the values the windows show come from inputs.
  assign {host_link.live_bw, host_link.live_delay, host_link.live_gain} = live;
  assign {host_link.pending_bw, host_link.pending_delay, host_link.pending_gain} = pending;
  assign {host_link.previous_bw, host_link.previous_delay, host_link.previous_gain} = previous;
  assign block_link.lag = lag;
  assign block_link.sum = sum;
  assign block_link.parity_sum = parity_sum;
  assign block_link.sens = sens;
  assign block_link.clip_count = clip_count;
  assign block_link.words = words;

  ost_skew_regs #(.SLOTS(SLOTS)) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb('1),
      .pprot('0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .host(host_link.regs),
      .ctrl(ctrl_link.regs),
      .block(block_link.monitor)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // APB: a setup phase, then an access phase held with its controls until pready
  logic hold_q;
  logic [APB_ADDR_W+APB_DATA_W:0] controls_q;

  always_ff @(posedge clk) begin
    hold_q <= psel && !(penable && pready) && (rst_n || !penable);
    controls_q <= {paddr, pwrite, pwdata};
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (started && hold_q) begin
      assume (psel && penable && {paddr, pwrite, pwdata} == controls_q);
    end else begin
      assume (!penable);
    end
  end

  // window values by the offsets of the interface reference
  typedef logic [PARAM_KINDS-1:0][SLOTS-1:0][PARAM_W-1:0] set_t;

  logic access;
  logic waited_q;
  logic window_read;
  logic [31:0] window_value;
  logic stats_low;
  logic [63:0] stats_value;
  logic [31:0] expected_q;
  logic check_q;
  logic [31:0] latched_high_q;
  set_t window_set;
  logic [3:0] slot;
  logic [10:0] offset;

  assign access = rst_n && psel && penable;
  assign slot = paddr[5:2];
  assign offset = paddr[10:0];

  always_comb begin
    case (paddr[11:8])
      4'h4: window_set = live;
      4'h5: window_set = pending;
      default: window_set = previous;
    endcase
    window_read = 1'b0;
    window_value = '0;
    stats_low = 1'b0;
    stats_value = '0;
    if (paddr[11:8] >= 4'h4 && paddr[11:8] <= 4'h6 && paddr[7:6] != 2'd3) begin
      window_read = 1'b1;
      if (32'(slot) < SLOTS) begin
        window_value = 32'(signed'(window_set[paddr[7:6]][slot[$clog2(SLOTS)-1:0]]));
      end
    end else if (paddr[11] && offset < 11'h2D0) begin
      window_read = 1'b1;
      stats_low = !paddr[2];
      if (offset < 11'h180) begin
        if (32'(offset[6:3]) < SLOTS) begin
          stats_value = 64'(signed'(lag[offset[8:7]][offset[3+:$clog2(SLOTS)]]));
        end
      end else if (offset < 11'h200) begin
        if (32'(offset[6:3]) < SLOTS) begin
          stats_value = 64'(signed'(sum[offset[3+:$clog2(SLOTS)]]));
        end
      end else if (offset < 11'h280) begin
        if (32'(offset[6:3]) < SLOTS) begin
          stats_value = 64'(signed'(parity_sum[offset[3+:$clog2(SLOTS)]]));
        end
      end else if (offset < 11'h2C0) begin
        stats_value = 64'(signed'(sens[offset[5:3]]));
      end else if (offset < 11'h2C8) begin
        stats_value = 64'(clip_count);
      end else begin
        stats_value = 64'(words);
      end
      window_value = paddr[2] ? latched_high_q : stats_value[31:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited_q <= 1'b0;
      check_q <= 1'b0;
      latched_high_q <= '0;
    end else begin
      waited_q <= access && !pready;
      if (access && !waited_q) begin
        check_q <= !pwrite && window_read;
        expected_q <= window_value;
        if (!pwrite && stats_low) begin
          latched_high_q <= stats_value[63:32];
        end
      end
    end
  end

`ifdef PROOF_APB
  always_comb begin
    if (rst_n) begin
      // exactly one wait state, and a window read returns the value of its first access cycle
      if (access) begin
        assert (pready == waited_q);
      end
      if (!access) begin
        assert (!pready);
      end
      if (pready && check_q) begin
        assert (!pslverr && prdata == expected_q);
      end

      // induction helpers
      assert (u_regs.ready_q == waited_q);
      assert (u_regs.stats_high_q == latched_high_q);
    end
  end
`endif

endmodule
