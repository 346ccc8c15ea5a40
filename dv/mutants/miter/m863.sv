// Hold count reset value
// top: mrm_chk_alias
// cut: mrm_chk_alias_side mrm_chk_alias_form mrm_chk_mul mrm_chk_shift
// free: out_alias out_slope out_centre out_wide

// The narrower constant is zero-extended to the register's width
assert (gold_holds_used_q == gate_holds_used_q);

// The result registers hold no reset, so compare them with out_valid only
assert (!gold_out_valid || gold_out_alias == gate_out_alias);
assert (!gold_out_valid || gold_out_slope == gate_out_slope);
assert (!gold_out_valid || gold_out_centre == gate_out_centre);
assert (!gold_out_valid || gold_out_wide == gate_out_wide);

// The drain pointer of the three holds runs 0 to 2 and never reaches 3,
// where its index into the ready bits would be out of range
assert (gold_hold_drain_q != 2'd3);
