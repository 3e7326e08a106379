// Bit-serial LCRC and DLLP CRC, written from the PCIe specification's definitions.
package hnt_dll_crc_ref_pkg;

  localparam logic [31:0] LcrcPoly = 32'h04c1_1db7;
  localparam logic [15:0] Crc16Poly = 16'h100b;

  // LCRC
  // The two sequence bytes go first, {4'b0000, seq[11:8]} then seq[7:0], and
  // every byte is fed bit 0 first. The result holds LCRC byte 0 in bits 7:0.
  function automatic logic [31:0] lcrc_bitserial(logic [11:0] seq, byte unsigned bytes[$]);
    logic [31:0] crc;
    byte unsigned stream[$];
    logic [31:0] lcrc;
    logic feedback;
    crc = 32'hffff_ffff;
    stream.push_back({4'b0000, seq[11:8]});
    stream.push_back(seq[7:0]);
    foreach (bytes[k]) stream.push_back(bytes[k]);
    foreach (stream[k]) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        feedback = stream[k][bit_index] ^ crc[31];
        crc = {crc[30:0], 1'b0};
        if (feedback) crc = crc ^ LcrcPoly;
      end
    end
    for (int bit_index = 0; bit_index < 32; bit_index++) lcrc[bit_index] = !crc[31-bit_index];
    return lcrc;
  endfunction

  // DLLP CRC
  // Bytes 0 to 3, bit 0 of each first. The result holds DLLP byte 4 in bits 7:0.
  function automatic logic [15:0] crc16_bitserial(byte unsigned bytes[4]);
    logic [15:0] crc;
    logic [15:0] result;
    logic feedback;
    crc = 16'hffff;
    for (int k = 0; k < 4; k++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        feedback = bytes[k][bit_index] ^ crc[15];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc = crc ^ Crc16Poly;
      end
    end
    for (int bit_index = 0; bit_index < 16; bit_index++) result[bit_index] = !crc[15-bit_index];
    return result;
  endfunction

endpackage
