// Pair sum reset value
// top: mrm_seq_validate
// free: count_pair_s1

// Allow the pair sums to differ only until a start loads them for a span job
assert (gold_count_pair_s1 == gate_count_pair_s1 || !gold_depth_check_s1);
