// FIFO proof harness

module mrm_fifo_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       in_valid,
    input logic [7:0] in_data,
    input logic       out_ready
);

  localparam int Depth = 4;

  logic       in_ready;
  logic       out_valid;
  logic [7:0] out_data;
  logic [2:0] count;
  logic       push;
  logic       pop;

  mrm_fifo #(
      .DEPTH(Depth),
      .WIDTH(8)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // Keep last-cycle values for the one-expression properties
  logic       past_valid_q = 1'b0;
  logic [2:0] past_count_q;
  logic       past_push_q;
  logic       past_pop_q;
  logic       past_flush_q;
  logic       past_stall_q;
  logic [7:0] past_data_q;
  always_ff @(posedge clk) begin
    past_valid_q <= rst_n;
    past_count_q <= count;
    past_push_q  <= push;
    past_pop_q   <= pop;
    past_flush_q <= flush;
    past_stall_q <= out_valid && !out_ready && !flush;
    past_data_q  <= out_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      assert (!in_ready && !out_valid);
    end else begin
      assert (count <= Depth);
      assert (!(push && count == Depth));
      assert (!(pop && count == 0));
      assert (!out_valid || count != 0);
      if (past_valid_q) begin
        assert (past_flush_q || count == past_count_q + past_push_q - past_pop_q);
        assert (!past_flush_q || count == 0);
        assert (!past_stall_q || (out_valid && out_data == past_data_q));
        assert (flush || count == Depth || in_ready);
      end
    end
  end

endmodule
