module alq_secded_enc
  import alq_secded_pkg::*;
(
    input  logic [ DataWidth-1:0] data_i,
    input  logic                  poison_i,
    output logic [CheckWidth-1:0] check_o
);

  // poisoned words carry a check pattern that decodes as uncorrectable
  assign check_o = check_bits(data_i) ^ (poison_i ? alq_pkg::PoisonCheckFlip : '0);

endmodule
