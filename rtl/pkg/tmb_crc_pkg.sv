// IEEE 802.3 CRC-32 over one 32-bit word, least significant byte first.
package tmb_crc_pkg;

  localparam logic [31:0] CRC_POLY_REFLECTED = 32'hEDB8_8320;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // Running register form; the packet CRC is the final register inverted
  function automatic logic [31:0] crc32_word(logic [31:0] crc, logic [31:0] data);
    logic [31:0] next;
    next = crc ^ data;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      next = (next >> 1) ^ (CRC_POLY_REFLECTED & {32{next[0]}});
    end
    return next;
  endfunction

endpackage
