// New dword of an AMO or SC from the old dword and the operand.
module mfl_amo_alu
  import mfl_pkg::*;
(
    input  amo_func_e                   i_func,
    input  logic      [DWORD_BYTES-1:0] i_mask,
    input  logic      [       XLEN-1:0] i_old,
    input  logic      [       XLEN-1:0] i_operand,
    output logic      [       XLEN-1:0] o_new
);

  localparam int WORD_W = XLEN / 2;
  localparam logic [DWORD_BYTES-1:0] LOW_WORD_MASK = 8'h0F;
  localparam logic [DWORD_BYTES-1:0] HIGH_WORD_MASK = 8'hF0;

  // OPERAND SELECT
  // A word operation works on the half named by the mask, extended to 64 bits
  // so that one adder and one comparator serve both sizes.
  logic              word;
  logic              high_half;
  logic [WORD_W-1:0] old_word;
  logic [WORD_W-1:0] operand_word;
  logic [  XLEN-1:0] old_signed;
  logic [  XLEN-1:0] old_unsigned;
  logic [  XLEN-1:0] operand_signed;
  logic [  XLEN-1:0] operand_unsigned;

  assign word         = (i_mask == LOW_WORD_MASK) || (i_mask == HIGH_WORD_MASK);
  assign high_half    = i_mask == HIGH_WORD_MASK;
  assign old_word     = high_half ? i_old[XLEN-1:WORD_W] : i_old[WORD_W-1:0];
  assign operand_word = i_operand[WORD_W-1:0];

  always_comb begin
    if (word) begin
      old_signed       = {{WORD_W{old_word[WORD_W-1]}}, old_word};
      old_unsigned     = {{WORD_W{1'b0}}, old_word};
      operand_signed   = {{WORD_W{operand_word[WORD_W-1]}}, operand_word};
      operand_unsigned = {{WORD_W{1'b0}}, operand_word};
    end else begin
      old_signed       = i_old;
      old_unsigned     = i_old;
      operand_signed   = i_operand;
      operand_unsigned = i_operand;
    end
  end

  // FUNCTION
  logic            signed_less;
  logic            unsigned_less;
  logic [XLEN-1:0] result;

  assign signed_less   = $signed(old_signed) < $signed(operand_signed);
  assign unsigned_less = old_unsigned < operand_unsigned;

  always_comb begin
    unique case (i_func)
      AMO_ADD:  result = old_unsigned + operand_unsigned;
      AMO_XOR:  result = old_unsigned ^ operand_unsigned;
      AMO_AND:  result = old_unsigned & operand_unsigned;
      AMO_OR:   result = old_unsigned | operand_unsigned;
      AMO_MIN:  result = signed_less ? old_unsigned : operand_unsigned;
      AMO_MAX:  result = signed_less ? operand_unsigned : old_unsigned;
      AMO_MINU: result = unsigned_less ? old_unsigned : operand_unsigned;
      AMO_MAXU: result = unsigned_less ? operand_unsigned : old_unsigned;
      default:  result = operand_unsigned;
    endcase
  end

  // PLACEMENT AND BYTE MERGE
  logic [XLEN-1:0] placed;
  logic [XLEN-1:0] keep_new;

  always_comb begin
    placed = result;
    if (word) begin
      placed = {2{result[WORD_W-1:0]}};
    end
    for (int index = 0; index < DWORD_BYTES; index++) begin
      keep_new[index*8+:8] = {8{i_mask[index]}};
    end
  end

  assign o_new = (placed & keep_new) | (i_old & ~keep_new);

endmodule
