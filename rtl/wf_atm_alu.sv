// Atomic operation on one 64-bit word in two stages of 32 bits.
// The first stage adds, subtracts and compares the low halves and registers the carry, borrow
// and equality. The second finishes the high halves and selects the new word, which leaves
// combinationally from the register, so the result is ready one cycle after the inputs.
module wf_atm_alu
  import wf_pkg::*;
#(
    parameter type T = logic
) (
    input logic clk,
    input logic rst_n,

    input logic                     in_valid,
    input logic      [ATM_OP_W-1:0] in_op,
    input atm_word_t                in_old,
    input atm_word_t                in_operand,
    input atm_word_t                in_compare,
    input T                         in_tag,

    output logic      out_valid,
    output atm_word_t out_word,
    output T          out_tag
);

  localparam int unsigned HALF_W = ATM_WORD_W / 2;

  typedef logic [HALF_W-1:0] half_t;

  // Low half
  logic [HALF_W:0] sum_low;
  logic [HALF_W:0] diff_low;
  logic            equal_low;

  assign sum_low   = {1'b0, in_old[HALF_W-1:0]} + {1'b0, in_operand[HALF_W-1:0]};
  assign diff_low  = {1'b0, in_old[HALF_W-1:0]} - {1'b0, in_operand[HALF_W-1:0]};
  assign equal_low = (in_old[HALF_W-1:0] == in_compare[HALF_W-1:0]);

  // Stage register
  logic                     valid_q;
  logic      [ATM_OP_W-1:0] op_q;
  atm_word_t                old_q;
  atm_word_t                operand_q;
  half_t                    compare_high_q;
  half_t                    sum_low_q;
  logic                     carry_q;
  logic                     borrow_q;
  logic                     equal_low_q;
  T                         tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      op_q           <= in_op;
      old_q          <= in_old;
      operand_q      <= in_operand;
      compare_high_q <= in_compare[ATM_WORD_W-1:HALF_W];
      sum_low_q      <= sum_low[HALF_W-1:0];
      carry_q        <= sum_low[HALF_W];
      borrow_q       <= diff_low[HALF_W];
      equal_low_q    <= equal_low;
      tag_q          <= in_tag;
    end
  end

  // High half
  half_t            old_high;
  half_t            operand_high;
  half_t            sum_high;
  logic  [HALF_W:0] diff_high;
  logic             less_unsigned;
  logic             less_signed;
  logic             equal;

  assign old_high = old_q[ATM_WORD_W-1:HALF_W];
  assign operand_high = operand_q[ATM_WORD_W-1:HALF_W];
  assign sum_high = old_high + operand_high + half_t'(carry_q);
  assign diff_high = {1'b0, old_high} - {1'b0, operand_high} - (HALF_W + 1)'(borrow_q);
  assign less_unsigned = diff_high[HALF_W];
  assign less_signed   = (old_q[ATM_WORD_W-1] != operand_q[ATM_WORD_W-1]) ?
      old_q[ATM_WORD_W-1] : less_unsigned;
  assign equal = equal_low_q && (old_high == compare_high_q);

  // Result select
  always_comb begin
    case (op_q)
      ATM_ADD:  out_word = {sum_high, sum_low_q};
      ATM_SWAP: out_word = operand_q;
      ATM_CAS:  out_word = equal ? operand_q : old_q;
      ATM_SMIN: out_word = less_signed ? old_q : operand_q;
      ATM_SMAX: out_word = less_signed ? operand_q : old_q;
      ATM_UMIN: out_word = less_unsigned ? old_q : operand_q;
      ATM_UMAX: out_word = less_unsigned ? operand_q : old_q;
      default:  out_word = old_q;
    endcase
  end

  assign out_valid = valid_q;
  assign out_tag   = tag_q;

endmodule
