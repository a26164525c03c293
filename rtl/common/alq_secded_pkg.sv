package alq_secded_pkg;

  localparam int unsigned DataWidth = alq_pkg::WordW;
  localparam int unsigned CheckWidth = alq_pkg::EccW;

  // hsiao (72,64) columns: all 56 weight-3 patterns, then the eight rotations
  // of 8'h1f, which leaves 26 ones in every row. Check bit k has column 1 << k.
  // verilog_format: off
  localparam logic [CheckWidth-1:0] Column[DataWidth] = '{
      8'h07, 8'h0b, 8'h13, 8'h23, 8'h43, 8'h83, 8'h0d, 8'h15,
      8'h25, 8'h45, 8'h85, 8'h19, 8'h29, 8'h49, 8'h89, 8'h31,
      8'h51, 8'h91, 8'h61, 8'ha1, 8'hc1, 8'h0e, 8'h16, 8'h26,
      8'h46, 8'h86, 8'h1a, 8'h2a, 8'h4a, 8'h8a, 8'h32, 8'h52,
      8'h92, 8'h62, 8'ha2, 8'hc2, 8'h1c, 8'h2c, 8'h4c, 8'h8c,
      8'h34, 8'h54, 8'h94, 8'h64, 8'ha4, 8'hc4, 8'h38, 8'h58,
      8'h98, 8'h68, 8'ha8, 8'hc8, 8'h70, 8'hb0, 8'hd0, 8'he0,
      8'h1f, 8'h3e, 8'h7c, 8'hf8, 8'hf1, 8'he3, 8'hc7, 8'h8f
  };
  // verilog_format: on

  function automatic logic [CheckWidth-1:0] check_bits(logic [DataWidth-1:0] data);
    logic [CheckWidth-1:0] check = '0;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      if (data[bit_index]) begin
        check = check ^ Column[bit_index];
      end
    end
    return check;
  endfunction

endpackage
