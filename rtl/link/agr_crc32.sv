module agr_crc32
  import agr_pkg::*;
#(
    parameter int unsigned MessageWidth = CrcMessageWidth
) (
    input  logic [MessageWidth-1:0] message_i,
    output logic [    CrcWidth-1:0] crc_o
);

  typedef logic [CrcWidth-1:0][MessageWidth-1:0] matrix_t;

  // serial crc, most significant bit first, from a given start value
  function automatic logic [CrcWidth-1:0] serial_crc(logic [CrcWidth-1:0] start,
                                                     logic [MessageWidth-1:0] message);
    logic [CrcWidth-1:0] crc;
    logic feedback;
    crc = start;
    for (int bit_index = MessageWidth - 1; bit_index >= 0; bit_index--) begin
      feedback = crc[CrcWidth-1] ^ message[bit_index];
      crc = {crc[CrcWidth-2:0], 1'b0} ^ (feedback ? CrcPolynomial : '0);
    end
    return crc;
  endfunction

  // the crc is linear in the message, so each output bit is the parity of a
  // constant mask of message bits plus a constant from the initial value
  function automatic matrix_t build_matrix();
    matrix_t matrix;
    logic [CrcWidth-1:0] column;
    for (int bit_index = 0; bit_index < MessageWidth; bit_index++) begin
      column = serial_crc('0, MessageWidth'(1) << bit_index);
      for (int row = 0; row < CrcWidth; row++) begin
        matrix[row][bit_index] = column[row];
      end
    end
    return matrix;
  endfunction

  localparam matrix_t Matrix = build_matrix();
  localparam logic [CrcWidth-1:0] InitTerm = serial_crc(CrcInit, '0);

  always_comb begin
    for (int row = 0; row < CrcWidth; row++) begin
      crc_o[row] = InitTerm[row] ^ (^(message_i & Matrix[row]));
    end
  end

endmodule
