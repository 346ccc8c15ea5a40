// Pipelined multiplier latency

// Included inside module bodies, so it carries no include guard. A module
// that instantiates mrm_chk_mul includes it to align its own pipeline with
// mrm_mul_latency(A_W, B_W).

// Carry-save levels per stage and final adder slice width
localparam integer MRM_MUL_LEVELS_PER_STAGE = 6;
localparam integer MRM_MUL_SLICE_W = 24;

// Rows left after a number of 3:2 levels
function integer mrm_mul_rows;
  input integer mul_rows_left;
  input integer mul_levels;
  integer mul_level;
  begin
    mrm_mul_rows = mul_rows_left;
    for (mul_level = 0; mul_level < mul_levels; mul_level = mul_level + 1) begin
      if (mrm_mul_rows > 2) begin
        mrm_mul_rows = 2 * (mrm_mul_rows / 3) + mrm_mul_rows % 3;
      end
    end
  end
endfunction

// Levels that take B_W + 1 rows down to two
function integer mrm_mul_levels;
  input integer mul_b_w;
  integer mul_rows_left;
  begin
    mul_rows_left = mul_b_w + 1;
    mrm_mul_levels = 0;
    while (mul_rows_left > 2) begin
      mul_rows_left = 2 * (mul_rows_left / 3) + mul_rows_left % 3;
      mrm_mul_levels = mrm_mul_levels + 1;
    end
  end
endfunction

// Slices of the final adder
function integer mrm_mul_slices;
  input integer mul_product_w;
  begin
    mrm_mul_slices = (mul_product_w + MRM_MUL_SLICE_W - 1) / MRM_MUL_SLICE_W;
  end
endfunction

// Cycles from in_valid to out_valid: operand register, carry-save stages,
// then one cycle per adder slice
function integer mrm_mul_latency;
  input integer mul_a_w;
  input integer mul_b_w;
  begin
    mrm_mul_latency = 1
        + (mrm_mul_levels(mul_b_w) + MRM_MUL_LEVELS_PER_STAGE - 1) / MRM_MUL_LEVELS_PER_STAGE
        + mrm_mul_slices(mul_a_w + mul_b_w);
  end
endfunction

// Levels that take a number of rows down to two
function integer mrm_dot_levels;
  input integer mul_rows_in;
  integer mul_rows_left;
  begin
    mul_rows_left = mul_rows_in;
    mrm_dot_levels = 0;
    while (mul_rows_left > 2) begin
      mul_rows_left = 2 * (mul_rows_left / 3) + mul_rows_left % 3;
      mrm_dot_levels = mrm_dot_levels + 1;
    end
  end
endfunction

// Cycles from the operands of mrm_chk_dot to its sum: operand register,
// carry-save stages over TERMS x B_W partial product rows, the correction row
// and the addend, then one cycle per adder slice
function integer mrm_dot_latency;
  input integer mul_terms;
  input integer mul_b_w;
  input integer mul_sum_w;
  begin
    mrm_dot_latency = 1
        + (mrm_dot_levels(mul_terms * mul_b_w + 2) + MRM_MUL_LEVELS_PER_STAGE - 1)
        / MRM_MUL_LEVELS_PER_STAGE
        + mrm_mul_slices(mul_sum_w);
  end
endfunction
