// =============================================================================
// kin_model_arith.svh : reference lane arithmetic wrappers
// =============================================================================

// -----------------------------------------------------------------------------
// C model entry points
// -----------------------------------------------------------------------------
import "DPI-C" function int kin_arith_tree_c(
  input  int                                  dtype,
  input  int                                  opcode,
  input  int                                  beat_bytes,
  input  int                                  present,
  input  bit [8*kin_pkg::BEAT_W-1:0]          operands,
  output bit [32*kin_pkg::KEEP_W-1:0]         wide,
  output bit [kin_pkg::KEEP_W-1:0]            wide_present
);

import "DPI-C" function int kin_arith_combine_c(
  input  int                                  dtype,
  input  int                                  opcode,
  input  int                                  beat_bytes,
  input  int                                  present,
  input  bit [4*32*kin_pkg::KEEP_W-1:0]       partials,
  input  int                                  valid_bytes,
  output bit [kin_pkg::BEAT_W-1:0]            result
);

import "DPI-C" function int kin_arith_reduce_c(
  input  int                                  dtype,
  input  int                                  opcode,
  input  int                                  beat_bytes,
  input  bit [kin_pkg::MAX_CHILDREN-1:0]      present,
  input  bit [kin_pkg::MAX_CHILDREN*kin_pkg::BEAT_W-1:0] operands,
  input  int                                  valid_bytes,
  output bit [kin_pkg::BEAT_W-1:0]            result
);

// -----------------------------------------------------------------------------
// Wrappers
// -----------------------------------------------------------------------------
// A nonzero status means the C side found a bad floating-point environment or
// an argument outside the encodings, and no result can be trusted after that.
function automatic void kin_arith_status(input string name, input int status);
  if (status != 0) begin
    $fatal(1, "%s: C model status %0d (1 rounding, 2 FTZ/DAZ, 3 encoding, 4 size)", name, status);
  end
endfunction

// Eight-input tree, binary32 or INT32 lanes before the pack
function automatic void kin_arith_tree(
  input  kin_pkg::kin_dtype_e                 dtype,
  input  kin_pkg::kin_op_e                    opcode,
  input  logic [7:0]                          present,
  input  logic [7:0][kin_pkg::BEAT_W-1:0]     operands,
  output logic [kin_pkg::KEEP_W-1:0][31:0]    wide,
  output logic [kin_pkg::KEEP_W-1:0]          wide_present
);
  bit [32*kin_pkg::KEEP_W-1:0] wide_bits;
  bit [kin_pkg::KEEP_W-1:0]    present_bits;
  int                          status;

  for (int c = 0; c < 8; c++) begin
    if (present[c] && $isunknown(operands[c])) begin
      $fatal(1, "kin_arith_tree: child %0d is present with unknown bits", c);
    end
  end

  status = kin_arith_tree_c(int'(dtype), int'(opcode), kin_pkg::KEEP_W, int'(present), operands,
                            wide_bits, present_bits);
  kin_arith_status("kin_arith_tree", status);
  wide         = wide_bits;
  wide_present = present_bits;
endfunction

// Partial combiner: ((P0+P1)+(P2+P3)) and one pack
function automatic logic [kin_pkg::BEAT_W-1:0] kin_arith_combine(
  input  kin_pkg::kin_dtype_e                       dtype,
  input  kin_pkg::kin_op_e                          opcode,
  input  logic [3:0]                                present,
  input  logic [3:0][kin_pkg::KEEP_W-1:0][31:0]     partials,
  input  int                                        valid_bytes
);
  bit [kin_pkg::BEAT_W-1:0] result;
  int                       status;

  for (int p = 0; p < 4; p++) begin
    if (present[p] && $isunknown(partials[p])) begin
      $fatal(1, "kin_arith_combine: partial %0d is present with unknown bits", p);
    end
  end

  status = kin_arith_combine_c(int'(dtype), int'(opcode), kin_pkg::KEEP_W, int'(present), partials,
                               valid_bytes, result);
  kin_arith_status("kin_arith_combine", status);
  return result;
endfunction

// Result beat of one chunk beat from up to 32 children. Children 8r to 8r+7
// form row r. With one row this is the tree and the pack alone.
function automatic logic [kin_pkg::BEAT_W-1:0] kin_arith_reduce(
  input  kin_pkg::kin_dtype_e                                 dtype,
  input  kin_pkg::kin_op_e                                    opcode,
  input  logic [kin_pkg::MAX_CHILDREN-1:0]                    present,
  input  logic [kin_pkg::MAX_CHILDREN-1:0][kin_pkg::BEAT_W-1:0] operands,
  input  int                                                  valid_bytes
);
  bit [kin_pkg::BEAT_W-1:0] result;
  int                       status;

  for (int c = 0; c < kin_pkg::MAX_CHILDREN; c++) begin
    if (present[c] && $isunknown(operands[c])) begin
      $fatal(1, "kin_arith_reduce: child %0d is present with unknown bits", c);
    end
  end

  status = kin_arith_reduce_c(int'(dtype), int'(opcode), kin_pkg::KEEP_W, present, operands,
                              valid_bytes, result);
  kin_arith_status("kin_arith_reduce", status);
  return result;
endfunction
