module bdc_mac_crc32 (
    input  logic [31:0] crc_in,
    input  logic [ 7:0] data,
    output logic [31:0] crc_out
);

  // reflected ethernet polynomial, one byte least significant bit first
  localparam logic [31:0] Polynomial = 32'hEDB8_8320;

  always_comb begin
    crc_out = crc_in ^ {24'd0, data};
    for (int i = 0; i < 8; i++) begin
      crc_out = crc_out[0] ? (crc_out >> 1) ^ Polynomial : crc_out >> 1;
    end
  end

endmodule
