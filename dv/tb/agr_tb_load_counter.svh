// User flits that left each node where a testbench sees them: first transmissions on the PHY
// transmit interfaces, which the monitors hand to their listeners, and ejection beats, which the
// bench adds. Each is kept by the cycle it was on its interface.
class agr_tb_load_counter extends agr_tb_flit_listener;

  local int unsigned flits[int unsigned][longint unsigned];

  // Runs of intervals of one length. A run starts in the first cycle after reset or in the cycle
  // after a change of k, and the last interval before a change counts only when the change falls
  // in its last cycle.
  typedef struct {
    longint unsigned start;
    longint unsigned stop;
    int unsigned log2_length;
  } interval_run_t;
  local interval_run_t runs[int unsigned][$];

  virtual function void flit_sent(agr_tb_flit_record_t flit);
    if (flit.vc == VcControl) return;
    add(flit.node, flit.cycle);
  endfunction

  function void add(int unsigned node, longint unsigned cycle, int unsigned count = 1);
    if (flits[node].exists(cycle)) flits[node][cycle] += count;
    else flits[node][cycle] = count;
  endfunction

  // Flits of cycles from to to - 1. The cycles are stepped one by one rather than with next(),
  // because next() from a cycle that holds no flit returns 0 in some simulators instead of
  // moving to the following entry.
  function int unsigned count(int unsigned node, longint unsigned from, longint unsigned to);
    longint unsigned first;
    longint unsigned last;
    int unsigned total = 0;
    if (!flits.exists(node) || flits[node].num() == 0) return 0;
    void'(flits[node].first(first));
    void'(flits[node].last(last));
    if (from < first) from = first;
    if (to > last + 1) to = last + 1;
    for (longint unsigned cycle = from; cycle < to; cycle++)
      if (flits[node].exists(cycle)) total += flits[node][cycle];
    return total;
  endfunction

  // the node's first cycle after reset
  function void reset_node(int unsigned node, longint unsigned first_cycle, int unsigned log2_length);
    interval_run_t run = '{start: first_cycle, stop: '1, log2_length: log2_length};
    flits.delete(node);
    runs[node].delete();
    runs[node].push_back(run);
  endfunction

  // k of the settings differs from that of the cycle before in cycle change
  function void change(int unsigned node, longint unsigned change, int unsigned log2_length);
    interval_run_t run = '{start: change + 1, stop: '1, log2_length: log2_length};
    if (runs[node].size() == 0) return;
    runs[node][$].stop = change + 1;
    runs[node].push_back(run);
  endfunction

  function int unsigned log2_length(int unsigned node);
    return runs[node].size() == 0 ? 0 : runs[node][$].log2_length;
  endfunction

  // start of the interval in progress in the cycle
  function longint unsigned interval_start(int unsigned node, longint unsigned cycle);
    longint unsigned length;
    if (runs[node].size() == 0 || cycle < runs[node][$].start) return 0;
    length = longint'(1) << runs[node][$].log2_length;
    return runs[node][$].start + (cycle - runs[node][$].start) / length * length;
  endfunction

  // The last interval whose last cycle lies before the cycle, with its bounds. Returns 0 when
  // none has completed since the node's reset.
  function bit last_interval(int unsigned node, longint unsigned cycle, output longint unsigned from,
                             output longint unsigned to);
    from = 0;
    to = 0;
    if (!runs.exists(node)) return 0;
    for (int i = runs[node].size() - 1; i >= 0; i--) begin
      longint unsigned length = longint'(1) << runs[node][i].log2_length;
      longint unsigned limit = cycle < runs[node][i].stop ? cycle : runs[node][i].stop;
      longint unsigned done;
      if (limit < runs[node][i].start) continue;
      done = (limit - runs[node][i].start) / length;
      if (done == 0) continue;
      from = runs[node][i].start + (done - 1) * length;
      to = from + length;
      return 1'b1;
    end
    return 0;
  endfunction

  // count of the last completed interval, or -1 before the first
  function int last_count(int unsigned node, longint unsigned cycle);
    longint unsigned from;
    longint unsigned to;
    if (!last_interval(node, cycle, from, to)) return -1;
    return int'(count(node, from, to));
  endfunction

endclass
