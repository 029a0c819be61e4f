interface ost_select_if ();
  // armed since an earlier cycle, policy captured at arming
  logic armed;
  ost_pkg::commit_policy_e policy;
  // high in the arming cycle only; the selection logic restarts its timeout and boundary memory
  logic arm_start;
  // high in the cycle in which the selected word sits in stage 1
  logic select;
  logic [ost_pkg::INDEX_W-1:0] select_index;
  logic select_timeout;

  modport tables(output armed, policy, arm_start, input select, select_index, select_timeout);
  modport ingress(input armed, policy, arm_start, output select, select_index, select_timeout);
endinterface
