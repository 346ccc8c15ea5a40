// Polarity sums checker bind

bind mrm_chk_pairs mrm_chk_pairs_checker #(
    .REACH     (REACH),
    .PAIRS     (PAIRS),
    .CORRS     (CORRS),
    .SUM_W     (SUM_W),
    .PULSES_MAX(MRM_PULSES_MAX),
    .DEPTH_MAX (MRM_ALIAS_DEPTH_MAX),
    .DEPTH_W   (MRM_ALIAS_DEPTH_W),
    .PHASES    (PHASES)
) pairs_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_start       (job_start),
    .job_end         (job_end),
    .alias_depth     (alias_depth),
    .in_valid        (in_valid),
    .in_last         (in_event[MRM_EV_LAST_LSB]),
    .running_q       (running_q),
    .take            (take),
    .in_checked      (in_event[MRM_EV_CHECKED_LSB]),
    .shift           (shift),
    .load            (load),
    .busy_q          (busy_q),
    .last_phase      (phase_q == LAST_PHASE),
    .hist_entry_valid(|hist_valid_q),
    .hist_older_valid(hist_valid_q[REACH-1]),
    .draining        (draining),
    .done            (done),
    .pair_sum        (pair_sums),
    .corr_sum        (corr_sums)
);
