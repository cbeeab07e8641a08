// =============================================================================
// bba_code_pkg.sv : code window types and code position steps
// =============================================================================

package bba_code_pkg;

  import bba_pkg::*;

  // ===========================================================================
  // Replica word geometry
  // ===========================================================================
  localparam int unsigned WordChipWidth = 6;
  localparam int unsigned WordIndexWidth = ChipWidth - WordChipWidth;
  localparam int unsigned PreloadChips = HypCount / 2;

  // ===========================================================================
  // Window contents and positions
  // ===========================================================================
  typedef struct packed {
    logic code;
    logic sec;
  } window_cell_t;

  // Chip part of a code position, the half-chip is kept apart
  typedef struct packed {
    logic [ChipWidth-1:0]     chip;
    logic [ChipWidth-1:0]     sec_pos;
    logic [SecIndexWidth-1:0] sec_index;
  } chip_pos_t;

  // Job context of one window
  typedef struct packed {
    logic [RecordWidth-1:0]   record;
    logic [CodeSlotWidth-1:0] slot;
    logic                     half;
    chip_pos_t                start;
    logic [CodeRateWidth-1:0] code_rate;
    slot_config_t             slot_config;
  } window_ctx_t;

  typedef enum logic [1:0] {
    ShadowEmpty   = 2'd0,
    ShadowLoading = 2'd1,
    ShadowReady   = 2'd2,
    ShadowClaimed = 2'd3
  } shadow_state_e;

  // ===========================================================================
  // One chip forward, with the secondary position
  // ===========================================================================
  function automatic chip_pos_t chip_forward(
      input chip_pos_t pos, input logic [ChipWidth-1:0] code_length,
      input logic [ChipWidth-1:0] sec_chip_length, input logic [SecLengthWidth-1:0] sec_length);
    chip_pos_t                      next;
    logic      [       ChipWidth:0] chip_inc;
    logic      [       ChipWidth:0] sec_pos_inc;
    logic      [SecLengthWidth-1:0] sec_index_inc;

    chip_inc       = {1'b0, pos.chip} + 1'b1;
    sec_pos_inc    = {1'b0, pos.sec_pos} + 1'b1;
    sec_index_inc  = {1'b0, pos.sec_index} + 1'b1;

    next.chip      = (chip_inc == {1'b0, code_length}) ? '0 : chip_inc[ChipWidth-1:0];
    next.sec_pos   = sec_pos_inc[ChipWidth-1:0];
    next.sec_index = pos.sec_index;
    if (sec_pos_inc == {1'b0, sec_chip_length}) begin
      next.sec_pos   = '0;
      next.sec_index = (sec_index_inc == sec_length) ? '0 : sec_index_inc[SecIndexWidth-1:0];
    end
    return next;
  endfunction

  // ===========================================================================
  // One chip back, the exact inverse
  // ===========================================================================
  function automatic chip_pos_t chip_back(
      input chip_pos_t pos, input logic [ChipWidth-1:0] code_length,
      input logic [ChipWidth-1:0] sec_chip_length, input logic [SecLengthWidth-1:0] sec_length);
    chip_pos_t prev;

    prev.chip      = (pos.chip == '0) ? code_length - 1'b1 : pos.chip - 1'b1;
    prev.sec_pos   = pos.sec_pos - 1'b1;
    prev.sec_index = pos.sec_index;
    if (pos.sec_pos == '0) begin
      prev.sec_pos = sec_chip_length - 1'b1;
      prev.sec_index = (pos.sec_index == '0) ? SecIndexWidth'(sec_length - 1'b1)
                                             : pos.sec_index - 1'b1;
    end
    return prev;
  endfunction

endpackage
