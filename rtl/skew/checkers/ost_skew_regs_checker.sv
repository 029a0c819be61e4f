module ost_skew_regs_checker #(
    parameter int unsigned IRQ_W = 8,
    parameter int unsigned SETTINGS_W = 320,
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic [IRQ_W-1:0] irq_clear,
    input logic [IRQ_W-1:0] events,
    input logic [IRQ_W-1:0] irq_status,
    input logic [IRQ_W-1:0] irq_enable,
    input logic [2:0] command,
    input logic restart,
    input logic host_write,
    input logic [SETTINGS_W-1:0] settings,

    input logic [11:2] paddr,
    input logic [31:0] prdata,
    input logic [2:0][SLOTS-1:0][15:0] live,
    input logic [2:0][SLOTS-1:0][15:0] pending,
    input logic [2:0][SLOTS-1:0][15:0] previous
);

  logic access;
  logic access_cycles_q;

  assign access = psel && penable;

  // access cycles since the access phase began, counted out of reset only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_cycles_q <= 1'b0;
    end else begin
      access_cycles_q <= access && !pready;
    end
  end

  // set window entry at the address, sign-extended, and zero past the last slot
  logic set_read;
  logic [31:0] set_value;
  logic [2:0][SLOTS-1:0][15:0] window_set;

  always_comb begin
    case (paddr[11:8])
      4'h4: window_set = live;
      4'h5: window_set = pending;
      default: window_set = previous;
    endcase
    set_read = paddr[11:8] >= 4'h4 && paddr[11:8] <= 4'h6 && paddr[7:6] != 2'd3;
    set_value = '0;
    if (32'(paddr[5:2]) < SLOTS) begin
      set_value = 32'(signed'(window_set[paddr[7:6]][paddr[2+:$clog2(SLOTS)]]));
    end
  end

  // APB4 handshake
  no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && !irq);

  one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> pready == access_cycles_q);

  ready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access);

  error_only_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  refused_write_changes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) pready && pslverr && pwrite |=> $stable(
      settings
  ) && !restart && command == '0);

  refused_access_writes_no_entry :
  assert property (@(posedge clk) disable iff (!rst_n) host_write |-> pready && !pslverr);

  read_changes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) pready && !pwrite |=> $stable(
      settings
  ) && !restart && command == '0);

  // a set window read returns the entry held in its first access cycle
  set_window_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !access_cycles_q && !pwrite && set_read |=>
      pready && !pslverr && prdata == $past(set_value));

  // commands
  one_command :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(command));

  // interrupts, where an event wins over a clear in the same cycle
  for (genvar bit_index = 0; bit_index < IRQ_W; bit_index++) begin : g_irq
    event_sets :
    assert property (@(posedge clk) disable iff (!rst_n)
        events[bit_index] |=> irq_status[bit_index]);

    clear_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
        irq_clear[bit_index] && !events[bit_index] |=> !irq_status[bit_index]);

    status_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        !irq_clear[bit_index] && !events[bit_index] |=> irq_status[bit_index] == $past(
        irq_status[bit_index]
    ));
  end

  irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status & irq_enable)
  ));

endmodule

bind ost_skew_regs ost_skew_regs_checker #(
    .IRQ_W(ost_skew_pkg::IRQ_W),
    .SETTINGS_W(320),
    .SLOTS(SLOTS)
) u_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .irq_clear((write_go && target_q == TARGET_IRQ_STATUS) ? pwdata[ost_skew_pkg::IRQ_W-1:0] : '0),
    .events(events),
    .irq_status(irq_status_q),
    .irq_enable(irq_enable_q),
    .command(command_q),
    .restart(restart_q),
    .host_write(host.write),
    .settings(320'({
      adapt_q,
      bypass_q,
      policy_q,
      boundary_timeout_q,
      block_log2_q,
      mu_acq_q,
      mu_track_q,
      mu_bw_q,
      acq_blocks_q,
      clip_lo_q,
      clip_hi_q,
      overrange_position_q,
      overrange_enable_q,
      lim_clip_q,
      lim_activity_q,
      lim_locked_q,
      lim_narrow_q,
      lim_regular_q,
      lim_converged_q,
      conv_blocks_q,
      clamp_gain_q,
      clamp_delay_q,
      clamp_bw_q,
      irq_enable_q
    })),
    .paddr(paddr[11:2]),
    .prdata(prdata),
    .live({host.live_bw, host.live_delay, host.live_gain}),
    .pending({host.pending_bw, host.pending_delay, host.pending_gain}),
    .previous({host.previous_bw, host.previous_delay, host.previous_gain})
);
