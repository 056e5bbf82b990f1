// Record check code, bit-serial and masked, for the equivalence miter

// Bit-serial CRC-8 as the Interface document defines it, one body bit per step
module bmb_record_check_serial
  import bmb_pkg::*;
(
    input  rec_body_t  body_i,
    output logic [7:0] check_o
);

  always_comb begin
    logic [7:0] crc;
    crc = 8'hFF;
    for (int i = $bits(rec_body_t) - 1; i >= 0; i--) begin
      crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ body_i[i]) ? CrcPoly : 8'h00);
    end
    check_o = crc ^ 8'hFF;
  end

endmodule

// The package function under test
module bmb_record_check_masked
  import bmb_pkg::*;
(
    input  rec_body_t  body_i,
    output logic [7:0] check_o
);

  assign check_o = record_check(body_i);

endmodule
