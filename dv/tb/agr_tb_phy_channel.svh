class agr_tb_phy_channel;

  typedef enum int {
    CutNone,
    CutLossOfSignal,
    CutSilent,
    CutGarbage
  } cut_e;

  virtual agr_tb_phy_if source;
  virtual agr_tb_phy_if sink;
  string name;
  agr_tb_random random;
  int unsigned latency = 3;

  // bit errors, per valid word
  int unsigned error_numerator = 0;
  int unsigned error_denominator = 10000;
  int unsigned error_bits = 1;
  bit errors_on_data_only = 1'b0;
  int unsigned errors_injected;
  int unsigned words_carried;

  // link cut
  longint unsigned cut_cycle = 0;
  cut_e cut_kind = CutLossOfSignal;
  cut_e cut_state = CutNone;

  // a copy of the last valid word delivered again at a chosen edge, as a stale word would be
  longint unsigned repeat_edge = 0;
  local agr_phy_word_t last_valid;

  local agr_phy_word_t line[$];

  function new(virtual agr_tb_phy_if source, virtual agr_tb_phy_if sink, string name,
               int unsigned latency = 3);
    this.source = source;
    this.sink = sink;
    this.name = name;
    this.latency = latency;
    random = new({name, ".phy"});
  endfunction

  function void set_error_rate(int unsigned numerator, int unsigned denominator = 10000);
    error_numerator   = numerator;
    error_denominator = denominator;
  endfunction

  function void cut(cut_e kind = CutLossOfSignal);
    cut_state = kind;
    $display("[%0d] %s: link cut (%s)", current_cycle, name, kind.name());
  endfunction

  function void restore();
    cut_state = CutNone;
    $display("[%0d] %s: link restored", current_cycle, name);
  endfunction

  function agr_phy_word_t corrupt(agr_phy_word_t word);
    int unsigned width = errors_on_data_only ? FlitWidth : FlitWidth + $bits(agr_link_ctrl_t);
    logic [FlitWidth+$bits(agr_link_ctrl_t)-1:0] bits = {word.ctrl, word.data};
    for (int i = 0; i < error_bits; i++) bits[random.range(0, width-1)] ^= 1'b1;
    {word.ctrl, word.data} = bits;
    return word;
  endfunction

  // a word seen on the transmit interface in cycle t is on the receive interface in cycle t + latency
  task run();
    agr_phy_rsp_t  response = '0;
    agr_phy_word_t word;
    if (latency == 0) $fatal(1, "%s: latency must be at least one cycle", name);
    sink.rx = response;
    repeat (latency - 1) line.push_back('0);
    forever begin
      @(posedge source.clk);
      if (cut_cycle != 0 && current_cycle - 1 == cut_cycle) cut(cut_kind);
      word = source.tx.word;
      if (word.valid !== 1'b1) word = '0;
      if (word.valid) begin
        words_carried++;
        if (random.chance(error_numerator, error_denominator)) begin
          word = corrupt(word);
          errors_injected++;
        end
      end
      line.push_back(word);
      response.word = line.pop_front();
      response.los  = 1'b0;
      if (response.word.valid) last_valid = response.word;
      if (repeat_edge != 0 && current_cycle == repeat_edge) response.word = last_valid;
      case (cut_state)
        CutLossOfSignal: begin
          response.los  = 1'b1;
          response.word = '0;
        end
        CutSilent: response.word = '0;
        CutGarbage: begin
          response.word.valid = 1'b1;
          response.word.ctrl  = $bits(agr_link_ctrl_t)'(random.flit());
          response.word.data  = random.flit();
        end
        default:   ;
      endcase
      sink.rx <= response;
    end
  endtask

endclass
