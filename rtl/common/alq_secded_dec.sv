module alq_secded_dec
  import alq_secded_pkg::*;
(
    input logic [ DataWidth-1:0] data_i,
    input logic [CheckWidth-1:0] check_i,

    output logic [ DataWidth-1:0] data_o,
    output logic [CheckWidth-1:0] syndrome_o,
    output logic                  single_error_o,
    output logic                  double_error_o,
    output logic                  poison_o
);

  logic [CheckWidth-1:0] syndrome;
  logic [ DataWidth-1:0] flip;
  logic                  check_bit_error;
  logic                  data_bit_error;
  logic                  poison;

  assign syndrome = check_bits(data_i) ^ check_i;

  // single data bit
  for (genvar bit_index = 0; bit_index < DataWidth; bit_index++) begin : g_flip
    assign flip[bit_index] = (syndrome == Column[bit_index]);
  end

  assign data_bit_error = (flip != '0);
  assign check_bit_error = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);

  // the poison pattern is also the syndrome of check bits 0 and 7 both
  // flipped, so such a double error is reported as poison.
  assign poison = (syndrome == alq_pkg::PoisonCheckFlip);

  assign data_o = data_i ^ flip;
  assign syndrome_o = syndrome;
  assign single_error_o = data_bit_error || check_bit_error;
  assign double_error_o = (syndrome != '0) && !single_error_o && !poison;
  assign poison_o = poison;

endmodule
