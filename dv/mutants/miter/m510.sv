// Row written flags kept over a job end
// top: mrm_sched_evbuf
// parameters: DEPTH=8 FLOP_ROWS=2
// cut: mrm_ram_1r1w mrm_fifo
// free: row_written_q

// Allow the first row's flag to differ only in the first cycle after a job
// end, when the second row is still due and takes every read-back
assert (gold_row_written_q == gate_row_written_q ||
    (gold_row_written_q == 2'b10 && gate_row_written_q == 2'b11 && gold_row_due_q[1] &&
     gold_scrub_ptr_q == '0 && gold_wr_ptr_q == '0));
