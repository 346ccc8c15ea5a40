// Pulse position checker bind

bind mrm_sched mrm_sched_pos_checker #(
    .DESC_W(MRM_DESC_W),
    .EV_W  (MRM_EV_W)
) pos_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .seq_desc(seq_desc),
    .seq_arm (seq_arm),
    .seq_end (seq_end),
    .valid_s2(valid_s2),
    .event_s2(event_s2)
);
