// Checker binds

bind mrm_fifo mrm_fifo_checker #(
    .DEPTH      (DEPTH),
    .WIDTH      (WIDTH),
    .ADDR_WIDTH (ADDR_WIDTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count),
    .wr_ptr_q (wr_ptr_q),
    .rd_ptr_q (rd_ptr_q)
);

bind mrm_ram_1r1w mrm_ram_checker #(
    .DEPTH     (DEPTH),
    .WIDTH     (WIDTH),
    .ADDR_WIDTH(ADDR_WIDTH),
    .HAS_RESET (1)
) ram_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .forward(forward)
);

// The single-port wrapper has no reset port and forwards nothing
bind mrm_ram_sp mrm_ram_checker #(
    .DEPTH     (DEPTH),
    .WIDTH     (WIDTH),
    .ADDR_WIDTH(ADDR_WIDTH),
    .HAS_RESET (0)
) ram_checker (
    .clk    (clk),
    .rst_n  (1'b1),
    .wr_en  (en && wr_en),
    .wr_addr(addr),
    .wr_data(wr_data),
    .rd_en  (en && !wr_en),
    .rd_addr(addr),
    .rd_data(rd_data),
    .forward(1'b0)
);

bind mrm_ram_tiles mrm_ram_tiles_checker #(
    .TWO_PORT  (TWO_PORT),
    .ROWS      (ROWS),
    .ROW_WIDTH (ROW_WIDTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) tiles_checker (
    .clk     (clk),
    .wr_en   (wr_en),
    .wr_addr (wr_addr),
    .rd_en   (rd_en),
    .rd_addr (rd_addr),
    .rd_row  (rd_row),
    .rd_row_q(rd_row_q)
);
