// Edges are planned when cal_req changes and played out at the falling edge, so that cal_ack and
// the plant's source are settled before the rising edge that samples them.
module ost_cal_responder (
    input logic clk,
    input longint cycle,
    input logic cal_req,
    input logic cal_ack,
    output logic ack
);
  import "DPI-C" function void plant_select_calibration(input int on);
  import "DPI-C" function void model_ack_port(
    input longint cycle,
    input int level
  );

  // front-end behaviour, set by the tests
  bit enabled;
  longint rise_delay;
  longint fall_delay;
  longint latency;
  bit compensate;
  longint lead;
  longint glitch_after;
  longint drop_after;
  longint drop_length;
  longint toggle_half;
  longint toggle_count;
  longint pulse_length;

  // seen at the ports
  longint request_rise;
  longint request_fall;
  int requests;
  longint sine_first[$];
  longint sine_last[$];

  logic ack_at[longint];
  logic sine_at[longint];
  logic request_seen;
  logic sine_on;

  function automatic void defaults();
    rise_delay = 20;
    fall_delay = 10;
    latency = 0;
    compensate = 1'b1;
    lead = 8;
    glitch_after = -1;
    drop_after = -1;
    drop_length = -1;
    toggle_half = 0;
    toggle_count = 0;
    pulse_length = 0;
  endfunction

  function automatic longint ack_edge(input longint switch_cycle);
    return compensate ? switch_cycle + latency : switch_cycle;
  endfunction

  function automatic void plan_request(input longint now);
    longint switch_in;
    longint first;
    longint rise;
    longint out;
    longint back;
    switch_in = now + rise_delay;
    first = switch_in + latency;
    rise = ack_edge(switch_in) - lead;
    if (rise <= now) rise = now + 1;
    sine_at[first] = 1'b1;
    ack_at[rise] = 1'b1;
    if (pulse_length > 0) begin
      ack_at[rise+pulse_length] = 1'b0;
      sine_at[first+pulse_length+lead] = 1'b0;
    end
    if (glitch_after >= 0) begin
      ack_at[rise+glitch_after] = 1'b0;
      ack_at[rise+glitch_after+1] = 1'b1;
    end
    for (longint i = 1; i <= toggle_count; i++) ack_at[rise+i*toggle_half] = logic'(i % 2 == 0);
    if (drop_after >= 0) begin
      out = switch_in + drop_after;
      sine_at[out+latency] = 1'b0;
      ack_at[ack_edge(out)] = 1'b0;
      if (drop_length >= 0) begin
        back = out + drop_length;
        sine_at[back+latency] = 1'b1;
        ack_at[ack_edge(back)-lead] = 1'b1;
      end
    end
  endfunction

  // a fall of cal_req replaces whatever is still planned
  function automatic void plan_release(input longint now);
    longint switch_out;
    longint stale[$];
    foreach (ack_at[key]) if (key > now) stale.push_back(key);
    foreach (stale[i]) ack_at.delete(stale[i]);
    stale.delete();
    foreach (sine_at[key]) if (key > now + 1) stale.push_back(key);
    foreach (stale[i]) sine_at.delete(stale[i]);
    switch_out = now + fall_delay;
    sine_at[switch_out+latency] = 1'b0;
    ack_at[ack_edge(switch_out)] = 1'b0;
  endfunction

  function automatic bit sine_word(input longint word_cycle);
    for (int i = 0; i < sine_first.size(); i++)
      if (word_cycle >= sine_first[i] && (i >= sine_last.size() || word_cycle <= sine_last[i]))
        return 1'b1;
    return 1'b0;
  endfunction

  initial begin
    enabled = 1'b0;
    ack = 1'b0;
    request_seen = 1'b0;
    sine_on = 1'b0;
    requests = 0;
    request_rise = -1;
    request_fall = -1;
    defaults();
  end

  always @(posedge clk) model_ack_port(cycle, int'(cal_ack === 1'b1));

  always @(negedge clk) begin
    if (enabled && cal_req === 1'b1 && !request_seen) begin
      request_rise = cycle;
      requests++;
      plan_request(cycle);
    end
    if (enabled && cal_req !== 1'b1 && request_seen) begin
      request_fall = cycle;
      plan_release(cycle);
    end
    request_seen = enabled && cal_req === 1'b1;

    if (ack_at.exists(cycle)) begin
      ack = ack_at[cycle];
      ack_at.delete(cycle);
    end
    if (sine_at.exists(cycle + 1)) begin
      if (sine_at[cycle+1] && !sine_on) sine_first.push_back(cycle + 1);
      if (!sine_at[cycle+1] && sine_on) sine_last.push_back(cycle);
      sine_on = sine_at[cycle+1];
      plant_select_calibration(int'(sine_on));
      sine_at.delete(cycle + 1);
    end
  end

endmodule
