class agr_tb_random;

  // one base seed for the run, every generator derives its own stream from it and its name
  static int unsigned base_seed = 1;

  local bit [63:0] state;

  function new(string name = "");
    state = {32'h9E37_79B9, base_seed} ^ hash(name);
    if (state == '0) state = 64'h1;
    void'(next());
  endfunction

  static function bit [63:0] hash(string text);
    bit [63:0] value = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < text.len(); i++) begin
      value = (value ^ 64'(text[i])) * 64'h0000_0100_0000_01B3;
    end
    return value;
  endfunction

  // xorshift64*
  function bit [63:0] next();
    bit [63:0] product;
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    product = state * 64'h2545_F491_4F6C_DD1D;
    return product;
  endfunction

  function bit [31:0] word();
    bit [63:0] value = next();
    return value[63:32];
  endfunction

  // uniform in [low, high]
  function int unsigned range(int unsigned low, int unsigned high);
    bit [63:0] span;
    if (high <= low) return low;
    span = 64'(high - low) + 1;
    return low + int'(64'(word()) % span);
  endfunction

  function bit chance(int unsigned numerator, int unsigned denominator);
    if (denominator == 0 || numerator == 0) return 1'b0;
    return (64'(word()) * 64'(denominator) >> 32) < 64'(numerator);
  endfunction

  function logic [agr_pkg::FlitWidth-1:0] flit();
    logic [agr_pkg::FlitWidth-1:0] value;
    for (int i = 0; i < agr_pkg::FlitWidth / 32; i++) value[i*32+:32] = word();
    return value;
  endfunction

endclass
