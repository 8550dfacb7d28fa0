// first arrival of any new fault notice at every node, measured from the declaration
class agr_tb_flood;

  int unsigned node_count;
  bit active;
  longint unsigned declared_cycle;
  bit origin[];
  int origin_ids[$];
  bit excluded[];
  longint arrival[];
  int unsigned notices_seen;
  int unsigned acks_seen;
  int worst = -1;
  int unsigned faults_measured;

  function new(int unsigned node_count);
    this.node_count = node_count;
    origin = new[node_count];
    excluded = new[node_count];
    arrival = new[node_count];
  endfunction

  function void start(longint unsigned declared_cycle, int unsigned origins[$], int ids[$]);
    this.declared_cycle = declared_cycle;
    origin_ids = ids;
    foreach (arrival[n]) begin
      arrival[n] = -1;
      origin[n]  = 1'b0;
    end
    foreach (origins[i]) origin[origins[i]] = 1'b1;
    active = 1'b1;
  endfunction

  // only notices of the fault being measured count
  function void notice(int unsigned node, longint unsigned cycle, int origin_id);
    notices_seen++;
    if (!active || cycle < declared_cycle || arrival[node] >= 0) return;
    if (origin_ids.size() != 0 && !(origin_id inside {origin_ids})) return;
    arrival[node] = longint'(cycle);
  endfunction

  function bit complete();
    foreach (arrival[n]) begin
      if (!origin[n] && !excluded[n] && arrival[n] < 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // cycles to the last node reached, -1 when a node was never reached
  function int finish(string name);
    int result = 0;
    int unsigned last = 0;
    active = 1'b0;
    foreach (arrival[n]) begin
      if (origin[n] || excluded[n]) continue;
      if (arrival[n] < 0) begin
        fail_at_cycle($sformatf("%s: notice never reached node index %0d", name, n));
        result = -1;
        break;
      end
      if (int'(arrival[n] - longint'(declared_cycle)) > result) begin
        result = int'(arrival[n] - longint'(declared_cycle));
        last = n;
      end
    end
    $display("[%0d] %s: flood took %0d cycles, last node index %0d", current_cycle, name, result,
             last);
    if (result >= 0) faults_measured++;
    if (result < 0 || worst < 0 || result > worst) worst = (result < 0) ? 1 << 30 : result;
    return result;
  endfunction

endclass
