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

  // gated sine: windows and gaps drawn between their bounds, off when gate_window_max is 0, from a
  // generator of its own that the test seeds for each record
  bit [63:0] gate_state;
  longint gate_window_min;
  longint gate_window_max;
  longint gate_gap_min;
  longint gate_gap_max;
  longint gate_next;

  // seen at the ports
  longint request_rise;
  longint request_fall;
  int requests;
  longint sine_first[$];
  longint sine_last[$];
  longint ack_rise[$];
  longint ack_fall[$];

  logic ack_at[longint];
  logic sine_at[longint];
  logic request_seen;
  logic sine_on;
  logic ack_seen;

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
    gate_window_min = 0;
    gate_window_max = 0;
    gate_gap_min = 0;
    gate_gap_max = 0;
    gate_next = -1;
  endfunction

  function automatic longint gate_draw(input longint low, input longint high);
    gate_state = gate_state * 64'd6364136223846793005 + 64'd1442695040888963407;
    return low + longint'((gate_state >> 33) % 64'(high - low + 1));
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
    if (gate_window_max > 0) gate_next = switch_in;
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

  // Each window's cal_ack rises 0 to 16 cycles before its first sine word and falls 0 to 15
  // cycles after its last, anywhere the interface allows. The sine itself runs on in the gaps.
  function automatic void plan_gate(input longint switch_in);
    longint out;
    longint back;
    out = switch_in + gate_draw(gate_window_min, gate_window_max);
    back = out + gate_draw(gate_gap_min, gate_gap_max);
    sine_at[out+latency] = 1'b0;
    ack_at[ack_edge(out)+gate_draw(0, 15)] = 1'b0;
    sine_at[back+latency] = 1'b1;
    ack_at[ack_edge(back)-gate_draw(0, 16)] = 1'b1;
    gate_next = back;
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
    gate_next = -1;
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

  // cal_ack windows whose guarded span, from rise + 16 to fall - 17, holds a word without the sine
  function automatic int unguarded_windows();
    int count;
    int window;
    longint first;
    longint last;
    count = 0;
    window = 0;
    for (int i = 0; i < ack_rise.size(); i++) begin
      first = ack_rise[i] + 16;
      last = i < ack_fall.size() ? ack_fall[i] - 17 : cycle;
      if (first > last) continue;
      while (window < sine_last.size() && sine_last[window] < first) window++;
      if (window >= sine_first.size() || sine_first[window] > first ||
          (window < sine_last.size() && sine_last[window] < last))
        count++;
    end
    return count;
  endfunction

  initial begin
    enabled = 1'b0;
    ack = 1'b0;
    request_seen = 1'b0;
    sine_on = 1'b0;
    ack_seen = 1'b0;
    requests = 0;
    request_rise = -1;
    request_fall = -1;
    defaults();
  end

  always @(posedge clk) begin
    model_ack_port(cycle, int'(cal_ack === 1'b1));
    if ((cal_ack === 1'b1) != ack_seen) begin
      if (!ack_seen) ack_rise.push_back(cycle);
      else ack_fall.push_back(cycle);
      ack_seen = cal_ack === 1'b1;
    end
  end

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
    if (request_seen && cycle == gate_next) plan_gate(cycle);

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
