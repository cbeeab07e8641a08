// =============================================================================
// bba_apb_pkg.sv : APB register word helpers shared by the blocks
// =============================================================================

package bba_apb_pkg;

  localparam int unsigned WordWidth = 32;
  localparam int unsigned WordBytes = WordWidth / 8;

  // ===========================================================================
  // Byte strobes
  // ===========================================================================
  function automatic logic [WordWidth-1:0] strobe_mask(input logic [WordBytes-1:0] strobes);
    logic [WordWidth-1:0] mask;
    for (int unsigned byte_index = 0; byte_index < WordBytes; byte_index++) begin
      mask[8*byte_index+:8] = {8{strobes[byte_index]}};
    end
    return mask;
  endfunction

  function automatic logic [WordWidth-1:0] merge_word(input logic [WordWidth-1:0] current,
                                                      input logic [WordWidth-1:0] written,
                                                      input logic [WordWidth-1:0] mask);
    return (written & mask) | (current & ~mask);
  endfunction

endpackage
