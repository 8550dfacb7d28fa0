localparam int unsigned CtrlMessageWidth = $bits(agr_link_ctrl_t) - CrcWidth;

// bitwise, most significant message bit first, no reflection and no final xor
function automatic logic [CrcWidth-1:0] link_crc(agr_link_ctrl_t ctrl, logic [FlitWidth-1:0] data);
  logic [CrcMessageWidth-1:0] message;
  logic [CrcWidth-1:0] crc = CrcInit;
  message = {ctrl[CtrlMessageWidth-1:0], data};
  for (int i = CrcMessageWidth - 1; i >= 0; i--) begin
    logic feedback = crc[CrcWidth-1] ^ message[i];
    crc = {crc[CrcWidth-2:0], 1'b0};
    if (feedback) crc ^= CrcPolynomial;
  end
  return crc;
endfunction

function automatic bit link_word_good(agr_phy_word_t word);
  return word.valid === 1'b1 && !$isunknown({word.ctrl, word.data}) &&
      link_crc(word.ctrl, word.data) == word.ctrl.crc;
endfunction

function automatic agr_phy_word_t link_word_seal(agr_phy_word_t word);
  word.ctrl.crc = link_crc(word.ctrl, word.data);
  return word;
endfunction

typedef struct {
  longint unsigned cycle;
  int unsigned node;
  int unsigned port;
  logic [VcWidth-1:0] vc;
  agr_flit_type_e ftype;
  logic poison;
  logic [SeqWidth-1:0] seq;
  logic [FlitWidth-1:0] data;
} agr_tb_flit_record_t;
