// uniform random destinations, a packet starting in a cycle with probability rate / mean length
class agr_tb_traffic;

  localparam int unsigned MeanLengthTenths = 50;

  agr_tb_host host;
  agr_tb_random random;
  int unsigned node_index;
  int unsigned destinations[$];
  agr_node_t coords[$];
  int unsigned rate_permille;
  bit enabled;
  longint unsigned offered_flits;
  longint unsigned offered_packets;
  static agr_tb_packet sent[int unsigned];

  function new(agr_tb_host host, int unsigned node_index);
    this.host = host;
    this.node_index = node_index;
    random = new({host.name, ".traffic"});
  endfunction

  // every node but this one and the failed ones
  function void set_destinations(agr_tb_torus torus, const ref bit failed[]);
    destinations.delete();
    coords.delete();
    for (int unsigned n = 0; n < torus.count; n++) begin
      if (n == node_index || failed[n]) continue;
      destinations.push_back(n);
      coords.push_back(torus.coord(n));
    end
  endfunction

  task run();
    forever begin
      @(posedge host.source.vif.clk);
      if (!enabled || destinations.size() == 0) continue;
      if (random.chance(rate_permille * 10, 1000 * MeanLengthTenths)) begin
        agr_tb_packet packet = host.send(coords[random.range(0, destinations.size() - 1)]);
        sent[packet.id] = packet;
        offered_flits += packet.length;
        offered_packets++;
      end
    end
  endtask

endclass
