class agr_tb_packet;

  // payload layout, the routing word in bits 63:0 of the head is the router's
  localparam int unsigned IdLsb = 64;
  localparam int unsigned LengthLsb = 96;
  localparam int unsigned SourceLsb = 100;
  localparam int unsigned ChecksumLsb = 128;

  int unsigned id;
  agr_node_t src;
  agr_node_t dst;
  int unsigned length;
  logic [FlitWidth-1:0] beats[$];

  // filled in by the host and the monitors
  longint unsigned first_accept_cycle;
  longint unsigned last_accept_cycle;
  longint unsigned eject_first_cycle;
  longint unsigned eject_last_cycle;

  static int unsigned next_id = 1;

  function new();
  endfunction

  static function agr_tb_packet create(agr_tb_random random, agr_node_t src, agr_node_t dst,
                                       int unsigned length = 0);
    agr_tb_packet packet = new();
    packet.id = next_id++;
    packet.src = src;
    packet.dst = dst;
    packet.length = (length == 0) ? random.range(1, MaxPacketFlits) : length;
    for (int i = 0; i < packet.length; i++) packet.beats.push_back(random.flit());
    packet.seal();
    return packet;
  endfunction

  function void seal();
    agr_route_word_t word = '0;
    word.dst = dst;
    word.src = src;
    word.length = LengthWidth'(length);
    beats[0][RouteWordWidth-1:0] = word;
    beats[0][IdLsb+:32] = id;
    beats[0][LengthLsb+:4] = 4'(length);
    beats[0][SourceLsb+:NodeWidth] = src;
    for (int i = 1; i < length; i++) begin
      beats[i][31:0]  = id;
      beats[i][35:32] = 4'(i);
    end
    beats[0][ChecksumLsb+:32] = checksum(beats);
  endfunction

  // covers every bit but the routing word and the checksum itself
  static function bit [31:0] checksum(const ref logic [FlitWidth-1:0] data[$]);
    bit [31:0] sum = 32'h1234_5678;
    for (int beat = 0; beat < data.size(); beat++) begin
      for (int i = 0; i < FlitWidth / 32; i++) begin
        bit [31:0] value = data[beat][i*32+:32];
        if (beat == 0 && (i < 2 || i == ChecksumLsb / 32)) continue;
        sum = {sum[26:0], sum[31:27]} ^ value ^ 32'(beat * 8 + i);
      end
    end
    return sum;
  endfunction

  static function int unsigned id_of(logic [FlitWidth-1:0] head);
    return head[IdLsb+:32];
  endfunction

  // check a received frame on its own, without the sent copy
  static function string check_frame(const ref logic [FlitWidth-1:0] data[$], agr_node_t here);
    agr_route_word_t word;
    if (data.size() == 0) return "empty frame";
    word = data[0][RouteWordWidth-1:0];
    if ($isunknown(data[0])) return "unknown bits in the head";
    if (word.dst != here) return $sformatf("destination %03h at node %03h", word.dst, here);
    if (int'(word.length) != data.size()) begin
      return $sformatf("routing word length %0d, frame of %0d beats", word.length, data.size());
    end
    if (int'(data[0][LengthLsb+:4]) != data.size()) return "payload length mismatch";
    if (data[0][SourceLsb+:NodeWidth] != word.src) return "payload source mismatch";
    for (int i = 1; i < data.size(); i++) begin
      if (data[i][31:0] !== data[0][IdLsb+:32] || data[i][35:32] != 4'(i)) begin
        return $sformatf("beat %0d carries id %0d index %0d", i, data[i][31:0], data[i][35:32]);
      end
    end
    if (checksum(data) != data[0][ChecksumLsb+:32]) return "checksum mismatch";
    return "";
  endfunction

  // compare with the sent copy, the routing word fields that the network rewrites are skipped
  function string compare(const ref logic [FlitWidth-1:0] data[$]);
    agr_route_word_t word;
    if (data.size() != length) return $sformatf("%0d beats, sent %0d", data.size(), length);
    word = data[0][RouteWordWidth-1:0];
    if (word.dst != dst || word.src != src || int'(word.length) != length) begin
      return $sformatf("routing word %016h", word);
    end
    if (data[0][FlitWidth-1:RouteWordWidth] !== beats[0][FlitWidth-1:RouteWordWidth]) begin
      return "head payload differs";
    end
    for (int i = 1; i < length; i++)
    if (data[i] !== beats[i]) return $sformatf("beat %0d differs", i);
    return "";
  endfunction

  function string describe();
    return $sformatf("packet %0d %03h->%03h len %0d", id, src, dst, length);
  endfunction

endclass
