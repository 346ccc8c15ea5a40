// First-path row reader checker bind

bind mrm_fp_reader mrm_fp_reader_checker reader_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .rd_req     (rd_req),
    .row_load   (row_load),
    .row_busy   (row_busy_q),
    .last_group (group_q == LAST_GROUP),
    .outstanding(outstanding_q)
);
